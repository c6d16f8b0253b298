// Valid-count rebuild of REPLAY
//
// We stream the map region of the loaded extents from DDR, eight entries a
// beat, and count the entries that point into each superblock. Counts are
// gathered in runs of one superblock and sent to the superblock sweep, which
// sums them per superblock, when the superblock changes. A beat whose NAND
// entries all extend the current run costs one cycle; a beat that changes
// superblock is taken an entry a cycle. Extents that hold no NAND entry (no
// directory unit and no map set in the walk) are skipped, and so are the
// groups of an extent whose dirty bit is clear: the load marks every group
// with a checkpointed page and the walk every group it changed, so any other
// group holds only UNMAPPED. Bursts are asked only while the beat buffer has
// room for them, so the read channel never waits on the sums. Every beat
// also leaves on the beat port with the GMI of its first entry, for the P2L
// rebuild, and the count waits while that port has no room.
`include "bft_defs.vh"

module bft_jrnl_rpl_scan (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_l2p_base,

    input  wire        start,
    input  wire [11:0] extents,
    output wire [10:0] probe_extent,
    input  wire        probe_content,
    output reg         done,

    // dirty bitmap row of the extent, read without clearing
    output wire        row_valid,
    input  wire        row_ready,
    output wire [10:0] row_index,
    input  wire        row_data_valid,
    input  wire [63:0] row_data,

    output wire                       ar_valid,
    input  wire                       ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] ar_len,
    input  wire                       r_valid,
    input  wire [`BFT_DDR_DATA_W-1:0] r_data,

    output wire                     rcnt_valid,
    input  wire                     rcnt_ready,
    output wire [    `BFT_SB_W-1:0] rcnt_sb,
    output wire [`BFT_VCOUNT_W-1:0] rcnt_add,

    // beats to the P2L rebuild, GMI bits 30:3 of entry 0
    output wire         beat_valid,
    input  wire         beat_room,
    output wire [ 27:0] beat_gmi,
    output wire [255:0] beat_data
);

  localparam [4:0] BURST = 5'd8;

  reg                      active_reg;
  reg  [             11:0] ext_reg;
  reg  [             17:0] ext_asked_reg;
  reg  [             28:0] asked_reg;
  reg  [             28:0] taken_reg;
  reg  [              4:0] inflight_reg;
  reg                      ar_pending_reg;
  reg  [              2:0] index_reg;
  reg                      run_valid_reg;
  reg  [              9:0] run_sb_reg;
  reg  [`BFT_VCOUNT_W-1:0] run_count_reg;
  reg                      flush_reg;
  reg                      emit_reg;
  reg  [              9:0] emit_sb_reg;
  reg  [`BFT_VCOUNT_W-1:0] emit_count_reg;

  wire                     fifo_valid;
  wire [            255:0] fifo_data;
  wire                     fifo_pop;
  wire [              4:0] fifo_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     fifo_room;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(256),
      .DEPTH(16)
  ) u_beats (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r_valid && active_reg),
      .s_ready(fifo_room),
      .s_data (r_data),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  // requests: bursts of eight beats in address order, group by group
  localparam [17:0] EXTENT_BEATS = 18'h20000;
  localparam [17:0] GROUP_BEATS = 18'h00800;
  reg [39:0] ar_addr_reg;
  reg row_have_reg;
  reg row_wait_reg;
  reg [63:0] row_bits_reg;
  wire ext_left = (ext_reg != extents);
  wire ext_skip = active_reg && ext_left && (!probe_content || (ext_asked_reg == EXTENT_BEATS));
  wire in_extent = active_reg && ext_left && probe_content && (ext_asked_reg != EXTENT_BEATS);
  wire group_dirty = row_bits_reg[ext_asked_reg[16:11]];
  wire group_skip = in_extent && row_have_reg && !group_dirty;
  wire        ask = in_extent && row_have_reg && group_dirty && !ar_pending_reg &&
                    ({1'b0, fifo_count} + {1'b0, inflight_reg} + {1'b0, BURST} <= 6'd16);
  assign row_valid    = in_extent && !row_have_reg && !row_wait_reg;
  assign row_index    = ext_reg[10:0];
  assign probe_extent = ext_reg[10:0];
  assign ar_valid     = ar_pending_reg;
  assign ar_len       = `BFT_DDR_LEN_W'd7;
  assign ar_addr      = ar_addr_reg;

  // the eight entries of the head beat: NAND entries and their superblocks
  reg [7:0] nand_entry;
  reg [9:0] entry_sb[0:7];
  reg [7:0] same_run;
  reg [3:0] nand_count;
  integer i;
  always @(*) begin
    nand_count = 4'd0;
    for (i = 0; i < 8; i = i + 1) begin
      nand_entry[i] = (fifo_data[32*i+2+:12] != 12'hFFF);
      entry_sb[i]   = fifo_data[32*i+14+:10];
      same_run[i]   = !nand_entry[i] || (run_valid_reg && entry_sb[i] == run_sb_reg);
      nand_count    = nand_count + {3'd0, nand_entry[i]};
    end
  end

  wire       whole_beat = (index_reg == 3'd0) && (&same_run);
  wire [9:0] cur_sb = entry_sb[index_reg];
  wire       cur_nand = nand_entry[index_reg];
  wire       cur_same = same_run[index_reg];

  // one step: a whole beat, or one entry; a new superblock closes the run
  wire       step = fifo_valid && !emit_reg && beat_room;
  wire       new_run = step && !whole_beat && cur_nand && !cur_same;
  assign fifo_pop = step && (whole_beat || (index_reg == 3'd7));

  // GMI of each burst asked, bits 30:6, until its last beat is taken
  reg  [ 2:0] beat_index_reg;
  wire [24:0] base_gmi;
  // a base is always in before its beats; the checker watches both
  /* verilator lint_off UNUSEDSIGNAL */
  wire        base_valid;
  wire        base_room;
  wire [ 2:0] base_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(25),
      .DEPTH(4)
  ) u_bases (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ask),
      .s_ready(base_room),
      .s_data ({ext_reg[10:0], ext_asked_reg[16:3]}),
      .m_valid(base_valid),
      .m_ready(fifo_pop && (beat_index_reg == 3'd7)),
      .m_data (base_gmi),
      .count  (base_count)
  );

  assign beat_valid = fifo_pop;
  assign beat_gmi   = {base_gmi, beat_index_reg};
  assign beat_data  = fifo_data;

  always @(posedge clk) begin
    if (!rst_n || start) beat_index_reg <= 3'd0;
    else if (fifo_pop) beat_index_reg <= beat_index_reg + 3'd1;
  end

  assign rcnt_valid = emit_reg;
  assign rcnt_sb    = emit_sb_reg;
  assign rcnt_add   = emit_count_reg;

  wire all_taken = !ext_left && (taken_reg == asked_reg) && !fifo_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      ext_reg        <= 12'd0;
      ext_asked_reg  <= 18'd0;
      ar_addr_reg    <= 40'd0;
      asked_reg      <= 29'd0;
      taken_reg      <= 29'd0;
      inflight_reg   <= 5'd0;
      ar_pending_reg <= 1'b0;
      index_reg      <= 3'd0;
      run_valid_reg  <= 1'b0;
      run_sb_reg     <= 10'd0;
      run_count_reg  <= {`BFT_VCOUNT_W{1'b0}};
      flush_reg      <= 1'b0;
      emit_reg       <= 1'b0;
      emit_sb_reg    <= 10'd0;
      emit_count_reg <= {`BFT_VCOUNT_W{1'b0}};
      row_have_reg   <= 1'b0;
      row_wait_reg   <= 1'b0;
      row_bits_reg   <= 64'd0;
      done           <= 1'b0;
    end else begin
      if (row_valid && row_ready) row_wait_reg <= 1'b1;
      if (row_wait_reg && row_data_valid) begin
        row_wait_reg <= 1'b0;
        row_have_reg <= 1'b1;
        row_bits_reg <= row_data;
      end

      done <= 1'b0;
      if (emit_reg && rcnt_ready) emit_reg <= 1'b0;
      if (ar_pending_reg && ar_ready) ar_pending_reg <= 1'b0;
      inflight_reg <= inflight_reg + (ask ? BURST : 5'd0) - {4'd0, r_valid && active_reg};
      if (r_valid && active_reg) taken_reg <= taken_reg + 29'd1;

      if (start) begin
        active_reg    <= 1'b1;
        ext_reg       <= 12'd0;
        ext_asked_reg <= 18'd0;
        asked_reg     <= 29'd0;
        taken_reg     <= 29'd0;
        index_reg     <= 3'd0;
        run_valid_reg <= 1'b0;
        run_count_reg <= {`BFT_VCOUNT_W{1'b0}};
        flush_reg     <= 1'b0;
        row_have_reg  <= 1'b0;
      end else if (active_reg) begin
        if (ask) begin
          ar_pending_reg <= 1'b1;
          ar_addr_reg    <= {reg_l2p_base + {6'd0, ext_reg[10:0], 10'd0}, 12'd0} +
                            {17'd0, ext_asked_reg, 5'd0};
          asked_reg <= asked_reg + {24'd0, BURST};
          ext_asked_reg <= ext_asked_reg + {13'd0, BURST};
        end else if (group_skip) begin
          ext_asked_reg <= ext_asked_reg + GROUP_BEATS;
        end else if (ext_skip) begin
          ext_reg       <= ext_reg + 12'd1;
          ext_asked_reg <= 18'd0;
          row_have_reg  <= 1'b0;
        end

        if (step) begin
          if (whole_beat) begin
            run_count_reg <= run_count_reg + {{(`BFT_VCOUNT_W - 4) {1'b0}}, nand_count};
          end else begin
            index_reg <= index_reg + 3'd1;
            if (cur_nand && cur_same) run_count_reg <= run_count_reg + 1'b1;
          end
        end
        if (new_run) begin
          if (run_valid_reg && run_count_reg != {`BFT_VCOUNT_W{1'b0}}) begin
            emit_reg       <= 1'b1;
            emit_sb_reg    <= run_sb_reg;
            emit_count_reg <= run_count_reg;
          end
          run_valid_reg <= 1'b1;
          run_sb_reg    <= cur_sb;
          run_count_reg <= {{(`BFT_VCOUNT_W - 1) {1'b0}}, 1'b1};
        end

        // the last run once every beat is counted
        if (all_taken && !emit_reg && !ar_pending_reg) begin
          if (run_valid_reg && run_count_reg != {`BFT_VCOUNT_W{1'b0}} && !flush_reg) begin
            emit_reg       <= 1'b1;
            emit_sb_reg    <= run_sb_reg;
            emit_count_reg <= run_count_reg;
            flush_reg      <= 1'b1;
          end else begin
            active_reg <= 1'b0;
            done       <= 1'b1;
          end
        end
      end
    end
  end

endmodule
