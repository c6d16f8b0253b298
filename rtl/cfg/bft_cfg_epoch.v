// Committed configuration state of the config unit: epoch, bank select, the
// bank synchronisation after a flip, the GC tuning, the stream map, the active
// size total and the pulses that go out in the cycle after a commit. A
// snapshot load of the stream map is passed on to bft_alloc as 16 writes, one
// a cycle, on the port that a STREAM_MAP uses.
`include "bft_defs.vh"

module bft_cfg_epoch (
    input wire clk,
    input wire rst_n,

    // a flip, and the commit of the current operation in that flip
    input wire                    flip,
    input wire                    commit,
    input wire                    replay,
    input wire [`BFT_EPOCH_W-1:0] rec_epoch,
    input wire                    is_gc,
    input wire                    is_smap,
    input wire                    is_retire,
    input wire                    size_change,
    input wire [            31:0] size_total,
    input wire [            31:0] arg0,
    input wire                    arg1_bit,
    input wire [             1:0] arg1_slot,

    // snapshot loads, the replay start and the end of a good replay
    input wire                    cld_apply,
    input wire                    cld_is_gc,
    input wire                    cld_is_smap,
    input wire                    cld_is_ns,
    input wire [            63:0] cld_data,
    input wire [`BFT_EPOCH_W-1:0] cld_epoch,
    input wire                    size_clear,
    input wire                    io_set,

    input wire mapc_fatal,
    input wire xlat_old_wait,

    output wire [`BFT_EPOCH_W-1:0] epoch,
    output wire [`BFT_EPOCH_W-1:0] epoch_next,
    output wire                    bank,
    output wire                    io_enable,
    output wire                    fatal,
    output wire [            31:0] total_size,
    output wire                    sync_pending,
    output wire                    sync_do,

    output wire [7:0] gc_low,
    output wire [7:0] gc_high,
    output wire [7:0] gc_reserve,
    output wire       gc_policy,

    output wire [             31:0] smap,
    output wire                     smap_wr_valid,
    output wire [`BFT_STREAM_W-1:0] smap_wr_stream,
    output wire [              1:0] smap_wr_slot,

    output wire commit_pulse,
    output wire ret_commit_pulse,
    output wire dret_pulse
);

  // the old bank stays unchanged for this many cycles after a flip, for
  // translations of commands accepted just before it
  localparam [1:0] OLD_BANK_HOLD = 2'd2;

  reg [`BFT_EPOCH_W-1:0] epoch_reg;
  reg bank_reg;
  reg io_enable_reg;
  reg fatal_reg;
  reg [31:0] total_size_reg;
  reg [7:0] gc_low_reg;
  reg [7:0] gc_high_reg;
  reg [7:0] gc_reserve_reg;
  reg gc_policy_reg;
  reg smap_valid_reg;
  reg [31:0] smap_reg;
  reg smap_restore_reg;
  reg [`BFT_STREAM_W-1:0] smap_restore_stream_reg;
  reg commit_event_reg;
  reg ret_commit_reg;
  reg dret_valid_reg;
  reg sync_pending_reg;
  reg [1:0] sync_age_reg;

  assign epoch_next = replay ? rec_epoch : epoch_reg + 1'b1;

  // stream s on host open superblock s mod 4 after reset
  localparam [31:0] SMAP_RESET = 32'hE4E4_E4E4;

  // epoch, bank and tuning
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg        <= {`BFT_EPOCH_W{1'b0}};
      bank_reg         <= 1'b0;
      io_enable_reg    <= 1'b0;
      fatal_reg        <= 1'b0;
      total_size_reg   <= 32'd0;
      gc_low_reg       <= `BFT_GC_LOW_RESET;
      gc_high_reg      <= `BFT_GC_HIGH_RESET;
      gc_reserve_reg   <= `BFT_GC_RESERVE_RESET;
      gc_policy_reg    <= 1'b0;
      smap_valid_reg   <= 1'b0;
      commit_event_reg <= 1'b0;
      ret_commit_reg   <= 1'b0;
      dret_valid_reg   <= 1'b0;
    end else begin
      smap_valid_reg   <= commit && is_smap;
      commit_event_reg <= commit && !replay;
      ret_commit_reg   <= commit && is_retire;
      dret_valid_reg   <= commit && is_retire && !replay;
      if (mapc_fatal) fatal_reg <= 1'b1;
      if (io_set) io_enable_reg <= 1'b1;

      if (commit) begin
        epoch_reg <= epoch_next;
        bank_reg  <= !bank_reg;
        if (size_change) total_size_reg <= size_total;
        if (is_gc) begin
          gc_low_reg     <= arg0[7:0];
          gc_high_reg    <= arg0[15:8];
          gc_reserve_reg <= arg0[23:16];
          gc_policy_reg  <= arg1_bit;
        end
      end

      if (size_clear) total_size_reg <= 32'd0;

      if (cld_apply) begin
        epoch_reg <= cld_epoch;
        if (cld_is_ns && cld_data[63]) total_size_reg <= total_size_reg + cld_data[31:0];
        if (cld_is_gc) begin
          gc_low_reg     <= cld_data[7:0];
          gc_high_reg    <= cld_data[15:8];
          gc_reserve_reg <= cld_data[23:16];
          gc_policy_reg  <= cld_data[24];
        end
      end
    end
  end

  // Stream map. A STREAM_MAP write takes the port ahead of the restore, which
  // then writes the copy's value of its stream a cycle later, so bft_alloc
  // ends up with the copy whatever the order of the two.
  wire smap_restore_step = smap_restore_reg && !smap_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      smap_reg                <= SMAP_RESET;
      smap_restore_reg        <= 1'b0;
      smap_restore_stream_reg <= {`BFT_STREAM_W{1'b0}};
    end else begin
      if (commit && is_smap) smap_reg[{arg0[`BFT_STREAM_W-1:0], 1'b0}+:2] <= arg1_slot;

      if (cld_apply && cld_is_smap) begin
        smap_reg                <= cld_data[31:0];
        smap_restore_reg        <= 1'b1;
        smap_restore_stream_reg <= {`BFT_STREAM_W{1'b0}};
      end else if (smap_restore_step) begin
        smap_restore_stream_reg <= smap_restore_stream_reg + 1'b1;
        if (&smap_restore_stream_reg) smap_restore_reg <= 1'b0;
      end
    end
  end

  assign smap = smap_reg;
  assign smap_wr_valid = smap_valid_reg || smap_restore_reg;
  assign smap_wr_stream = smap_valid_reg ? arg0[`BFT_STREAM_W-1:0] : smap_restore_stream_reg;
  assign smap_wr_slot = smap_valid_reg ? arg1_slot : smap_reg[{smap_restore_stream_reg, 1'b0}+:2];

  // bank synchronisation after a flip; the old bank is kept as long as the
  // front end still holds a command of the old bank that is not translated
  wire sync_ripe = sync_pending_reg && (sync_age_reg == OLD_BANK_HOLD - 2'd1);
  assign sync_do = sync_ripe && !xlat_old_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_pending_reg <= 1'b0;
      sync_age_reg     <= 2'd0;
    end else if (flip) begin
      sync_pending_reg <= 1'b1;
      sync_age_reg     <= 2'd0;
    end else if (sync_do) begin
      sync_pending_reg <= 1'b0;
    end else if (sync_pending_reg && !sync_ripe) begin
      sync_age_reg <= sync_age_reg + 2'd1;
    end
  end

  assign epoch = epoch_reg;
  assign bank = bank_reg;
  assign io_enable = io_enable_reg;
  assign fatal = fatal_reg;
  assign total_size = total_size_reg;
  assign sync_pending = sync_pending_reg;
  assign gc_low = gc_low_reg;
  assign gc_high = gc_high_reg;
  assign gc_reserve = gc_reserve_reg;
  assign gc_policy = gc_policy_reg;
  assign commit_pulse = commit_event_reg;
  assign ret_commit_pulse = ret_commit_reg;
  assign dret_pulse = dret_valid_reg;

  // the argument bits above the tuning fields belong to other operations
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_arg = &{arg0[31:24], cld_data[62:32]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
