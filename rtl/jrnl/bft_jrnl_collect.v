// Journal record collection, unit assembly and DDR staging writes
//
// We take at most one record a cycle from the config, checkpoint, allocator,
// superblock-table and map-result sources, in that priority, and pack the
// records into 4 KiB units in the open ring slot. Data beats stream to DDR in
// bursts that end on 4-beat boundaries, and the header beat, which carries the
// final count, goes last as a one-beat burst. A close hands the slot, count and
// the burst number of its header to bft_jrnl_units.
`include "bft_defs.vh"

module bft_jrnl_collect #(
    parameter RING_W = 6
) (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_jrnl_base,

    // map results
    input  wire                  mres_valid,
    input  wire [`BFT_MCL_W-1:0] mres_client,
    input  wire [`BFT_MOP_W-1:0] mres_op,
    input  wire [`BFT_GMI_W-1:0] mres_gmi,
    input  wire [`BFT_PUA_W-1:0] mres_new,
    input  wire                  mres_ok,
    input  wire                  mres_last,
    output wire                  mres_ready,

    // record sources
    input  wire                  cfgrec_valid,
    output wire                  cfgrec_ready,
    input  wire [`BFT_REC_W-1:0] cfgrec_data,
    input  wire                  ckrec_valid,
    output wire                  ckrec_ready,
    input  wire [`BFT_REC_W-1:0] ckrec_data,
    input  wire                  arec_valid,
    output wire                  arec_ready,
    input  wire [`BFT_REC_W-1:0] arec_data,
    input  wire                  srec_valid,
    output wire                  srec_ready,
    input  wire [`BFT_REC_W-1:0] srec_data,

    // control
    input wire discard,
    input wire force_host,
    input wire force_ckpt,
    input wire mark_room,
    input wire ring_free,
    input wire jreset,

    // closed units
    output reg               close_valid,
    output reg  [RING_W-1:0] close_slot,
    output reg  [       9:0] close_count,
    output reg               close_forced,
    output reg  [      11:0] close_burst,
    output reg               urgent_last,
    output wire [      11:0] burst_done_count,

    output wire [      31:0] append_count,
    output reg               record_pulse,
    output wire              idle,
    output wire [RING_W-1:0] open_slot,
    output wire              take_cfg_out,
    output wire              take_any_out,
    output wire [      31:0] open_seq,
    output wire              mark_valid,

    // DDR writes
    output wire                       m_ddr_aw_valid,
    input  wire                       m_ddr_aw_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                       m_ddr_w_valid,
    input  wire                       m_ddr_w_ready,
    output wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                       m_ddr_w_last,
    input  wire                       m_ddr_b_valid,
    output wire                       m_ddr_b_ready
);

  localparam RECS = `BFT_JRNL_RECS;
  localparam BEAT_DEPTH = 8;
  localparam AW_DEPTH = 8;
  // A burst waits in the beat queue until its last beat, so the queue must
  // hold one whole burst plus the three pushes that can follow a room check.
  localparam [3:0] FIFO_ROOM = 4'd5;
  localparam AW_W = 28 + 7 + 3;
  localparam FLAG_FORCED = 16'h0001;
  localparam [31:0] MAGIC = `BFT_JRNL_MAGIC;

  // -------------------------------------------------------------------------
  // Source selection
  // -------------------------------------------------------------------------
  reg close_busy_reg;
  reg [9:0] fill_reg;
  reg force_pending_reg;
  reg [31:0] append_count_reg;

  wire [3:0] beat_count;
  wire [3:0] aw_count;
  wire fifo_room = (beat_count <= FIFO_ROOM) && (aw_count <= FIFO_ROOM);
  wire can_append = rst_n && !discard && !close_busy_reg && ring_free && fifo_room;

  wire mres_mapset = ((mres_client == `BFT_MCL_WBUF) || (mres_client == `BFT_MCL_GC)) &&
                     ((mres_op == `BFT_MOP_CAS) || (mres_op == `BFT_MOP_GC_CAS)) && mres_ok;
  wire mres_trim = (mres_client == `BFT_MCL_TRIM) && (mres_op == `BFT_MOP_UNMAP) && mres_last;
  wire mres_record = mres_mapset || mres_trim;
  wire side_pending = cfgrec_valid || ckrec_valid || arec_valid || srec_valid;

  assign cfgrec_ready = can_append;
  assign ckrec_ready = can_append && !cfgrec_valid;
  assign arec_ready = can_append && !cfgrec_valid && !ckrec_valid;
  assign srec_ready = can_append && !cfgrec_valid && !ckrec_valid && !arec_valid;
  assign mres_ready   = rst_n && (discard || !mres_record ||
                                  (can_append && mark_room && !side_pending));

  wire take_cfg = cfgrec_valid && cfgrec_ready;
  wire take_ck = ckrec_valid && ckrec_ready;
  wire take_a = arec_valid && arec_ready;
  wire take_s = srec_valid && srec_ready;
  wire take_m = mres_valid && mres_ready && mres_record && !discard;
  wire take_any = take_cfg || take_ck || take_a || take_s || take_m;

  assign take_cfg_out = take_cfg;
  assign take_any_out = take_any;
  assign mark_valid   = take_m;

  // trim range and map-set records
  wire [`BFT_REC_W-1:0] trim_record = {
    1'b0, `BFT_RT_TRIM, mres_gmi[30:6], 21'd0, mres_gmi[5:0], mres_new[5:0]
  };
  wire [`BFT_REC_W-1:0] mapset_record = {1'b1, mres_gmi, mres_new};

  reg [`BFT_REC_W-1:0] take_data;
  always @(*) begin
    if (take_cfg) take_data = cfgrec_data;
    else if (take_ck) take_data = ckrec_data;
    else if (take_a) take_data = arec_data;
    else if (take_s) take_data = srec_data;
    else if (mres_mapset) take_data = mapset_record;
    else take_data = trim_record;
  end

  // Forces close the open unit after the record taken in the same cycle, or
  // inject a close of their own, or, with the open unit empty, make the last
  // closed unit urgent.
  // A NEXT_MAP_SB record closes its unit too, so that the unit is handed
  // over while the stream is still in the superblock that the record leaves.
  wire force_now = force_pending_reg || force_host || force_ckpt;
  wire take_next_map = take_a && !arec_data[`BFT_REC_MAPSET] &&
                       (arec_data[`BFT_REC_TYPE] == `BFT_RT_NEXT_MAP_SB);
  wire record_force = take_cfg || take_ck || take_next_map || force_now;
  wire [9:0] fill_after = fill_reg + 10'd1;
  wire close_on_take = take_any && ((fill_after == RECS[9:0]) || record_force);
  wire inject = !take_any && force_now && !close_busy_reg && !discard && (fill_reg != 10'd0) &&
                fifo_room;
  wire to_last = !take_any && force_now && !close_busy_reg && !discard && (fill_reg == 10'd0);
  wire force_used = (take_any && force_now) || inject || to_last;

  // stage one register
  reg rec_valid_reg;
  reg rec_real_reg;
  reg rec_close_reg;
  reg rec_forced_reg;
  reg [`BFT_REC_W-1:0] rec_data_reg;

  always @(posedge clk) begin
    if (!rst_n || jreset) begin
      close_busy_reg    <= 1'b0;
      fill_reg          <= 10'd0;
      force_pending_reg <= 1'b0;
      rec_valid_reg     <= 1'b0;
      rec_real_reg      <= 1'b0;
      rec_close_reg     <= 1'b0;
      rec_forced_reg    <= 1'b0;
      urgent_last       <= 1'b0;
      record_pulse      <= 1'b0;
    end else begin
      rec_valid_reg  <= take_any || inject;
      rec_real_reg   <= take_any;
      rec_close_reg  <= close_on_take || inject;
      rec_forced_reg <= (take_any && record_force) || inject;
      urgent_last    <= to_last;
      record_pulse   <= take_any;

      if (discard) force_pending_reg <= 1'b0;
      else force_pending_reg <= force_now && !force_used;

      if (close_on_take || inject) fill_reg <= 10'd0;
      else if (take_any) fill_reg <= fill_after;

      if (close_on_take || inject) close_busy_reg <= 1'b1;
      else if (close_valid) close_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_any) rec_data_reg <= take_data;
  end

  always @(posedge clk) begin
    if (!rst_n) append_count_reg <= 32'd0;
    else if (take_any) append_count_reg <= append_count_reg + 32'd1;
  end

  assign append_count = append_count_reg;

  // -------------------------------------------------------------------------
  // Unit assembly
  // -------------------------------------------------------------------------
  reg  [         RING_W-1:0] slot_reg;
  reg  [               31:0] seq_reg;
  reg  [               31:0] first_reg;
  reg  [                9:0] idx_reg;
  reg  [                6:0] burst_start_reg;
  reg  [`BFT_DDR_DATA_W-1:0] beat_reg;
  reg  [              127:0] head_recs_reg;
  reg                        hdr_phase_reg;
  reg                        hdr_forced_reg;
  reg  [               11:0] aw_pushed_reg;
  reg  [               27:0] unit_page_reg;

  wire [                8:0] word_index = idx_reg[8:0] + 9'd2;
  wire [                6:0] beat_index = word_index[8:2];
  wire [                1:0] lane = word_index[1:0];
  wire                       in_head = (idx_reg < 10'd2);

  // beat with the new record merged in its lane
  reg  [`BFT_DDR_DATA_W-1:0] beat_merged;
  always @(*) begin
    beat_merged = beat_reg;
    if (rec_real_reg && !in_head) beat_merged[{lane, 6'd0}+:64] = rec_data_reg;
  end

  // A close without a record of its own still ends the open burst, with an
  // empty beat when the last one went out whole.
  wire partial_beat = !in_head && ((lane != 2'd0) || (burst_start_reg != beat_index));
  wire push_data = rec_valid_reg && !hdr_phase_reg &&
                   (rec_real_reg ? (!in_head && ((lane == 2'd3) || rec_close_reg))
                                 : partial_beat);
  wire [6:0] push_beat = beat_index;
  wire push_end = push_data && ((push_beat[1:0] == 2'd3) || rec_close_reg);
  wire push_head = hdr_phase_reg;

  wire [9:0] count_after = rec_real_reg ? idx_reg + 10'd1 : idx_reg;

  wire [`BFT_DDR_DATA_W-1:0] head_beat = {
    head_recs_reg, first_reg, hdr_forced_reg ? FLAG_FORCED : 16'h0000, 6'd0, idx_reg, seq_reg, MAGIC
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg        <= {RING_W{1'b0}};
      seq_reg         <= 32'd0;
      first_reg       <= 32'd0;
      idx_reg         <= 10'd0;
      burst_start_reg <= 7'd1;
      hdr_phase_reg   <= 1'b0;
      hdr_forced_reg  <= 1'b0;
      close_valid     <= 1'b0;
      close_slot      <= {RING_W{1'b0}};
      close_count     <= 10'd0;
      close_forced    <= 1'b0;
      close_burst     <= 12'd0;
    end else if (jreset) begin
      slot_reg        <= {RING_W{1'b0}};
      seq_reg         <= 32'd0;
      first_reg       <= append_count_reg;
      idx_reg         <= 10'd0;
      burst_start_reg <= 7'd1;
      hdr_phase_reg   <= 1'b0;
      hdr_forced_reg  <= 1'b0;
      close_valid     <= 1'b0;
    end else begin
      close_valid <= 1'b0;
      if (hdr_phase_reg) begin
        hdr_phase_reg   <= 1'b0;
        close_valid     <= 1'b1;
        close_slot      <= slot_reg;
        close_count     <= idx_reg;
        close_forced    <= hdr_forced_reg;
        close_burst     <= aw_pushed_reg + 12'd1;
        slot_reg        <= slot_reg + 1'b1;
        seq_reg         <= seq_reg + 32'd1;
        first_reg       <= first_reg + {22'd0, idx_reg};
        idx_reg         <= 10'd0;
        burst_start_reg <= 7'd1;
      end else if (rec_valid_reg) begin
        idx_reg <= count_after;
        if (push_end) burst_start_reg <= push_beat + 7'd1;
        if (rec_close_reg) begin
          hdr_phase_reg  <= 1'b1;
          hdr_forced_reg <= rec_forced_reg;
        end
      end
    end
  end

  // record lanes hold data only
  always @(posedge clk) begin
    if (!rst_n || jreset || hdr_phase_reg) begin
      beat_reg      <= {`BFT_DDR_DATA_W{1'b0}};
      head_recs_reg <= 128'd0;
    end else if (rec_valid_reg) begin
      if (push_data) beat_reg <= {`BFT_DDR_DATA_W{1'b0}};
      else beat_reg <= beat_merged;
      if (rec_real_reg && idx_reg == 10'd0) head_recs_reg[63:0] <= rec_data_reg;
      if (rec_real_reg && idx_reg == 10'd1) head_recs_reg[127:64] <= rec_data_reg;
    end
  end

  // unit page follows the slot one cycle late, ahead of the first push
  always @(posedge clk) begin
    unit_page_reg <= reg_jrnl_base + {{(28 - RING_W) {1'b0}}, slot_reg};
  end

  // -------------------------------------------------------------------------
  // Beat and burst queues
  // -------------------------------------------------------------------------
  wire                     beat_push = push_data || push_head;
  wire [`BFT_DDR_DATA_W:0] beat_in = push_head ? {1'b1, head_beat} : {push_end, beat_merged};
  wire                     aw_push = push_end || push_head;
  wire [              6:0] aw_beat = push_head ? 7'd0 : burst_start_reg;
  wire [              2:0] aw_len = push_head ? 3'd0 : push_beat[2:0] - burst_start_reg[2:0];
  wire [         AW_W-1:0] aw_in = {unit_page_reg, aw_beat, aw_len};

  wire                     beat_out_valid;
  wire                     beat_out_ready;
  wire [`BFT_DDR_DATA_W:0] beat_out;
  wire                     aw_out_valid;
  wire [         AW_W-1:0] aw_out;
  // Room is checked before a record is taken, so the queues never refuse a
  // push; the bound checker asserts it on these readies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     beat_in_ready;
  wire                     aw_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(`BFT_DDR_DATA_W + 1),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n && !jreset),
      .s_valid(beat_push),
      .s_ready(beat_in_ready),
      .s_data (beat_in),
      .m_valid(beat_out_valid),
      .m_ready(beat_out_ready),
      .m_data (beat_out),
      .count  (beat_count)
  );

  bft_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk    (clk),
      .rst_n  (rst_n && !jreset),
      .s_valid(aw_push),
      .s_ready(aw_in_ready),
      .s_data (aw_in),
      .m_valid(aw_out_valid),
      .m_ready(m_ddr_aw_ready),
      .m_data (aw_out),
      .count  (aw_count)
  );

  always @(posedge clk) begin
    if (!rst_n || jreset) aw_pushed_reg <= 12'd0;
    else if (aw_push) aw_pushed_reg <= aw_pushed_reg + 12'd1;
  end

  // -------------------------------------------------------------------------
  // DDR write channels
  // -------------------------------------------------------------------------
  // W beats of a burst go only after its address was accepted
  reg [3:0] w_credit_reg;
  reg [11:0] b_count_reg;

  wire aw_fire = aw_out_valid && m_ddr_aw_ready;
  wire w_fire = m_ddr_w_valid && m_ddr_w_ready;
  wire w_burst_end = w_fire && beat_out[`BFT_DDR_DATA_W];

  assign m_ddr_aw_valid = aw_out_valid;
  assign m_ddr_aw_addr  = {aw_out[AW_W-1:10], aw_out[9:3], 5'd0};
  assign m_ddr_aw_len   = {5'd0, aw_out[2:0]};
  assign m_ddr_w_valid  = beat_out_valid && (w_credit_reg != 4'd0);
  assign m_ddr_w_data   = beat_out[`BFT_DDR_DATA_W-1:0];
  assign m_ddr_w_strb   = {`BFT_DDR_STRB_W{1'b1}};
  assign m_ddr_w_last   = beat_out[`BFT_DDR_DATA_W];
  assign m_ddr_b_ready  = rst_n;
  assign beat_out_ready = m_ddr_w_ready && (w_credit_reg != 4'd0);

  always @(posedge clk) begin
    if (!rst_n || jreset) begin
      w_credit_reg <= 4'd0;
    end else if (aw_fire && !w_burst_end) begin
      w_credit_reg <= w_credit_reg + 4'd1;
    end else if (w_burst_end && !aw_fire) begin
      w_credit_reg <= w_credit_reg - 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || jreset) b_count_reg <= 12'd0;
    else if (m_ddr_b_valid) b_count_reg <= b_count_reg + 12'd1;
  end

  assign burst_done_count = b_count_reg;
  assign open_slot = slot_reg;
  assign open_seq = seq_reg;

  assign idle = (fill_reg == 10'd0) && (idx_reg == 10'd0) && !rec_valid_reg && !close_busy_reg &&
                !hdr_phase_reg && (beat_count == 4'd0) && (aw_count == 4'd0) &&
                (aw_pushed_reg == b_count_reg) && !force_pending_reg;

endmodule
