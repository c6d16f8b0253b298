// Checkpoint round control
//
// A round appends a CKPT_START record, copies every map page group dirtied
// since the previous round into staging and onto the map/journal stream,
// writes the SBT and config snapshots, the changed directory units and the
// index, and finally a root that names them all. The root goes out only once
// the journal is durable past every record appended before the last capture
// of the round (the architecture, Ordering, rule 7).
`include "bft_defs.vh"

module bft_jrnl_ckpt (
    input wire clk,
    input wire rst_n,

    input wire [ 6:0] reg_geom_dies,
    input wire [10:0] reg_geom_blocks,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] reg_ckpt_base,
    input wire [23:0] reg_ckpt_length,
    input wire [11:0] covered_extents,

    // REPLAY
    input  wire        rpl_active,
    input  wire        fmt_begin,
    output wire        clear_done,
    input  wire        fmt_round,
    input  wire        resume,
    input  wire        next_map_valid,
    input  wire [ 9:0] next_map_sb,
    input  wire [ 1:0] resume_die,
    input  wire [27:0] resume_seq,
    input  wire [47:0] resume_next,
    output reg         first_root_valid,
    output reg  [ 3:0] first_root_status,
    output wire        marks_settled,

    // full rounds: marks of every named page first, then two rounds whose
    // roots avoid the candidates in root_avoid
    input  wire       full_req,
    input  wire [3:0] root_avoid,
    output reg        full_mark_start,
    output reg        full_mark_reclaim,
    input  wire       full_mark_done,
    output reg        full_done,
    output reg        full_fail,

    // reclaim walks of closed map/journal superblocks, and rounds for them
    input  wire        reclaim_req,
    input  wire        reclaim_rounds,
    output reg         reclaim_walk,
    output wire        round_begin,
    output reg         round_end,
    output reg         round_ok,
    input  wire        peek_valid,
    output wire        peek_ready,
    input  wire [10:0] peek_row,
    output wire        peek_data_valid,
    output wire [63:0] peek_data,

    // CHECKPOINT
    input  wire        ckpt_req_valid,
    output wire        ckpt_req_ready,
    output reg         ckpt_start_valid,
    output reg  [31:0] ckpt_start_count,
    output reg         ckpt_root_valid,
    output reg  [31:0] ckpt_root_info,

    // journal
    output wire                  ckrec_valid,
    input  wire                  ckrec_ready,
    output wire [`BFT_REC_W-1:0] ckrec_data,
    input  wire [          31:0] append_count,
    input  wire [          31:0] durable_count,
    input  wire [          31:0] reach_count,
    input  wire                  reach_round,
    input  wire                  reach_hold,
    output wire [          31:0] round_next,
    output wire                  formatted,
    output wire [          31:0] root_round,
    input  wire [           5:0] open_slot,
    input  wire [          31:0] open_seq,
    input  wire                  mark_valid,
    input  wire [          16:0] mark_group,
    output wire                  mark_room,
    output reg                   force_out,
    output wire                  busy,
    output wire                  pad_request,
    output reg                   root_event,

    // map operations
    output wire                   map_valid,
    input  wire                   map_ready,
    output wire [ `BFT_MOP_W-1:0] map_op,
    output wire [ `BFT_GMI_W-1:0] map_gmi,
    output wire [ `BFT_PUA_W-1:0] map_value,
    output wire [ `BFT_PUA_W-1:0] map_expect,
    output wire [`BFT_MCTX_W-1:0] map_ctx,
    input  wire                   mres_valid,
    input  wire [ `BFT_MCL_W-1:0] mres_client,
    input  wire [ `BFT_MOP_W-1:0] mres_op,
    // only the group of a COPY result is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `BFT_GMI_W-1:0] mres_gmi,
    /* verilator lint_on UNUSEDSIGNAL */

    // map/journal stream
    output wire                     jal_valid,
    input  wire                     jal_ready,
    output wire [`BFT_HANDLE_W-1:0] jal_ref,
    output wire [              7:0] jal_id,
    input  wire                     jpos_valid,
    input  wire [              7:0] jpos_id,
    input  wire [             31:0] jpos_pos,
    input  wire [   `BFT_PUA_W-1:0] jpos_pua,
    input  wire [             31:0] mj_durable_pos,

    // root operations
    output wire                     jop_valid,
    input  wire                     jop_ready,
    output wire [              3:0] jop_kind,
    output wire [   `BFT_PUA_W-1:0] jop_pua,
    output wire [  `BFT_PLANES-1:0] jop_pmask,
    output wire [`BFT_HANDLE_W-1:0] jop_ref,
    output wire [  `BFT_OPID_W-1:0] jop_opid,
    output wire                     jop_urgent,
    input  wire                     jst_valid,
    output wire                     jst_ready,
    input  wire [  `BFT_OPID_W-1:0] jst_opid,
    input  wire [              3:0] jst_status,

    // snapshots
    output wire                     ssnap_valid,
    output wire [    `BFT_SB_W-1:0] ssnap_sb,
    input  wire                     ssnap_done,
    input  wire [             63:0] ssnap_data,
    input  wire [             31:0] ssnap_sum,
    output wire                     bsnap_valid,
    output wire [    `BFT_SB_W-1:0] bsnap_sb,
    input  wire                     bsnap_done,
    input  wire [`BFT_BADMAP_W-1:0] bsnap_map,
    output wire                     csnap_valid,
    output wire [             11:0] csnap_addr,
    input  wire                     csnap_done,
    input  wire [             63:0] csnap_data,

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
    input  wire                       m_ddr_b_valid
);

  // checkpoint area, in 4 KiB pages from CKPT_BASE
  localparam STAGE_W = 2;
  localparam [27:0] SNAP_OFF = 28'd64;
  localparam [27:0] ROOT_OFF = 28'd68;
  localparam [27:0] INDEX_OFF = 28'd126;
  localparam [27:0] DIR_OFF = 28'd128;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_RECORD = 4'd1;
  localparam [3:0] ST_COUNT = 4'd2;
  localparam [3:0] ST_NOFMT = 4'd3;
  localparam [3:0] ST_BARRIER = 4'd4;
  localparam [3:0] ST_PAGES = 4'd5;
  localparam [3:0] ST_INDEX = 4'd6;
  localparam [3:0] ST_INDEX_WAIT = 4'd7;
  localparam [3:0] ST_ROOT = 4'd8;
  localparam [3:0] ST_ROOT_WAIT = 4'd9;

  reg [ 3:0] state_reg;
  reg [31:0] round_reg;
  // round and first record of the root, registered to keep their decrements off the root CRC
  reg [31:0] root_round_reg;
  reg [31:0] root_record_reg;
  reg        requested_reg;
  reg        fmt_round_reg;
  reg        rebuilt_reg;
  reg        fmt_pending_reg;
  reg        formatted_reg;
  reg [ 5:0] start_slot_reg;
  reg [31:0] start_seq_reg;
  reg [31:0] start_pua_reg;
  reg        start_snoop_reg;
  reg [31:0] mark_fence_reg;
  reg [31:0] capture_reg;
  reg        captured_reg;
  reg [11:0] extents_reg;
  reg [31:0] last_root_reg;
  reg        length_hit_reg;
  reg [ 1:0] snap_step_reg;
  reg [ 3:0] snap_unit_reg;
  reg [15:0] snap_fence_reg;
  reg        index_unit_reg;
  reg        report_pend_reg;
  reg        report_ripe_reg;
  reg [31:0] report_info_reg;
  reg [31:0] report_count_reg;

  reg [27:0] stage_base_reg;
  reg [27:0] snap_base_reg;
  reg [27:0] root_base_reg;
  reg [27:0] index_base_reg;
  reg [27:0] dir_base_reg;

  always @(posedge clk) begin
    stage_base_reg <= reg_ckpt_base;
    snap_base_reg  <= reg_ckpt_base + SNAP_OFF;
    root_base_reg  <= reg_ckpt_base + ROOT_OFF;
    index_base_reg <= reg_ckpt_base + INDEX_OFF;
    dir_base_reg   <= reg_ckpt_base + DIR_OFF;
  end

  // -------------------------------------------------------------------------
  // Interconnect
  // -------------------------------------------------------------------------
  wire [31:0] mark_count;
  wire [31:0] mark_done_count;
  wire scan_valid;
  wire scan_ready;
  wire [10:0] scan_row;
  wire scan_data_valid;
  wire [63:0] scan_data;
  wire barrier_met;
  wire pages_start = (state_reg == ST_BARRIER) && barrier_met;
  wire pages_scanned;
  wire pages_done;
  wire copy_result = mres_valid && (mres_client == `BFT_MCL_JRNL) && (mres_op == `BFT_MOP_COPY);

  wire page_valid;
  wire page_ready;
  wire [16:0] page_group;
  wire [3:0] page_index;
  wire page_last;
  wire [STAGE_W+3:0] page_stage;
  wire stage_free;
  wire snap_push = (snap_step_reg == 2'd2);
  wire snap_ready;
  wire index_push = (state_reg == ST_INDEX);
  wire index_ready;
  wire ring_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] ring_held;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BFT_PUA_W-1:0] snap_pua0;
  wire [`BFT_PUA_W-1:0] snap_pua1;
  wire [`BFT_PUA_W-1:0] snap_pua2;
  wire [`BFT_PUA_W-1:0] snap_pua3;
  wire [`BFT_PUA_W-1:0] snap_pua4;
  wire [255:0] snap_bad_puas;
  wire [`BFT_PUA_W-1:0] index_pua0;
  wire [`BFT_PUA_W-1:0] index_pua1;

  wire snap_start = (state_reg == ST_COUNT) && formatted_reg;
  wire snap_read_done;
  wire snap_write_done;
  wire root_write = (state_reg == ST_ROOT);
  wire root_done;
  wire [3:0] root_status;
  wire [27:0] root_seq;
  wire root_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] cand_good;
  wire newest_valid;
  wire [1:0] newest;
  /* verilator lint_on UNUSEDSIGNAL */

  // write producers
  wire ring_w_valid;
  wire ring_w_ready;
  wire [34:0] ring_w_addr;
  wire [`BFT_DDR_DATA_W-1:0] ring_w_data;
  wire [`BFT_DDR_STRB_W-1:0] ring_w_strb;
  wire root_w_valid;
  wire root_w_ready;
  wire [34:0] root_w_addr;
  wire [`BFT_DDR_DATA_W-1:0] root_w_data;
  wire [`BFT_DDR_STRB_W-1:0] root_w_strb;
  wire snap_w_valid;
  wire snap_w_ready;
  wire [34:0] snap_w_addr;
  wire [`BFT_DDR_DATA_W-1:0] snap_w_data;
  wire [`BFT_DDR_STRB_W-1:0] snap_w_strb;
  reg [15:0] push_count_reg;
  reg [15:0] ack_count_reg;

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------
  // REPLAY's count rebuild peeks at rows while no round runs
  wire bitmap_scan_ready;
  wire bitmap_data_valid;
  reg peek_owner_reg;
  assign scan_ready      = bitmap_scan_ready && !peek_valid;
  assign scan_data_valid = bitmap_data_valid && !peek_owner_reg;
  assign peek_ready      = bitmap_scan_ready && peek_valid;
  assign peek_data_valid = bitmap_data_valid && peek_owner_reg;
  assign peek_data       = scan_data;
  assign marks_settled   = (mark_done_count == mark_count);

  always @(posedge clk) begin
    if (!rst_n) peek_owner_reg <= 1'b0;
    else if (peek_valid && bitmap_scan_ready) peek_owner_reg <= 1'b1;
    else if (bitmap_data_valid) peek_owner_reg <= 1'b0;
  end

  bft_jrnl_ckpt_dirty u_dirty (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_start    (fmt_begin),
      .clear_done     (clear_done),
      .mark_valid     (mark_valid),
      .mark_row       (mark_group[16:6]),
      .mark_bit       (mark_group[5:0]),
      .mark_room      (mark_room),
      .mark_count     (mark_count),
      .mark_done_count(mark_done_count),
      .scan_valid     (scan_valid || peek_valid),
      .scan_ready     (bitmap_scan_ready),
      .scan_row       (peek_valid ? peek_row : scan_row),
      .scan_keep      (peek_valid),
      .scan_data_valid(bitmap_data_valid),
      .scan_data      (scan_data)
  );

  bft_jrnl_ckpt_pages #(
      .STAGE_W(STAGE_W)
  ) u_pages (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (pages_start),
      .extents        (extents_reg),
      .stage_base     (stage_base_reg),
      .scan_valid     (scan_valid),
      .scan_ready     (scan_ready),
      .scan_row       (scan_row),
      .scan_data_valid(scan_data_valid),
      .scan_data      (scan_data),
      .map_valid      (map_valid),
      .map_ready      (map_ready),
      .map_gmi        (map_gmi),
      .map_value      (map_value),
      .copy_result    (copy_result),
      .copy_group     (mres_gmi[30:14]),
      .push_valid     (page_valid),
      .push_ready     (page_ready),
      .push_group     (page_group),
      .push_page      (page_index),
      .push_last      (page_last),
      .push_stage     (page_stage),
      .stage_free     (stage_free),
      .scanned        (pages_scanned),
      .done           (pages_done)
  );

  assign map_op     = `BFT_MOP_COPY;
  assign map_expect = {`BFT_PUA_W{1'b0}};
  assign map_ctx    = {`BFT_MCTX_W{1'b0}};

  bft_jrnl_ckpt_ring #(
      .STAGE_W(STAGE_W)
  ) u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .stage_base    (stage_base_reg),
      .snap_base     (snap_base_reg),
      .index_base    (index_base_reg),
      .dir_base      (dir_base_reg),
      .page_valid    (page_valid),
      .page_ready    (page_ready),
      .page_group    (page_group),
      .page_index    (page_index),
      .page_last     (page_last),
      .page_stage    (page_stage),
      .stage_free    (stage_free),
      .snap_valid    (snap_push),
      .snap_ready    (snap_ready),
      .snap_index    (snap_unit_reg),
      .index_valid   (index_push),
      .index_ready   (index_ready),
      .index_index   (index_unit_reg),
      .jal_valid     (jal_valid),
      .jal_ready     (jal_ready),
      .jal_ref       (jal_ref),
      .jal_id        (jal_id),
      .jpos_valid    (jpos_valid),
      .jpos_id       (jpos_id),
      .jpos_pos      (jpos_pos),
      .jpos_pua      (jpos_pua),
      .mj_durable_pos(mj_durable_pos),
      .w_valid       (ring_w_valid),
      .w_ready       (ring_w_ready),
      .w_addr        (ring_w_addr),
      .w_data        (ring_w_data),
      .w_strb        (ring_w_strb),
      .w_push_count  (push_count_reg),
      .w_ack_count   (ack_count_reg),
      .snap_pua0     (snap_pua0),
      .snap_pua1     (snap_pua1),
      .snap_pua2     (snap_pua2),
      .snap_pua3     (snap_pua3),
      .snap_pua4     (snap_pua4),
      .snap_bad_puas (snap_bad_puas),
      .index_pua0    (index_pua0),
      .index_pua1    (index_pua1),
      .idle          (ring_idle),
      .held          (ring_held)
  );

  bft_jrnl_ckpt_snap u_snap (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (snap_start),
      .snap_base  (snap_base_reg),
      .geom_blocks(reg_geom_blocks),
      .ssnap_valid(ssnap_valid),
      .ssnap_sb   (ssnap_sb),
      .ssnap_done (ssnap_done),
      .ssnap_data (ssnap_data),
      .ssnap_sum  (ssnap_sum),
      .bsnap_valid(bsnap_valid),
      .bsnap_sb   (bsnap_sb),
      .bsnap_done (bsnap_done),
      .bsnap_map  (bsnap_map),
      .csnap_valid(csnap_valid),
      .csnap_addr (csnap_addr),
      .csnap_done (csnap_done),
      .csnap_data (csnap_data),
      .w_valid    (snap_w_valid),
      .w_ready    (snap_w_ready),
      .w_addr     (snap_w_addr),
      .w_data     (snap_w_data),
      .w_strb     (snap_w_strb),
      .read_done  (snap_read_done),
      .write_done (snap_write_done)
  );

  // only the sign of a wrapping distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rule7_gap = durable_count - capture_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_jrnl_ckpt_root u_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_geom_dies (reg_geom_dies),
      .reg_geom_pages(reg_geom_pages),
      .root_base     (root_base_reg),
      .avoid         (root_avoid),
      .format        (fmt_round && !resume),
      .resume        (resume),
      .resume_die    (resume_die),
      .resume_seq    (resume_seq),
      .resume_next   (resume_next),
      .prep          (snap_start),
      .write         (root_write),
      .go            (captured_reg && !rule7_gap[31]),
      .journal_pua   (start_pua_reg),
      .journal_seq   (start_seq_reg),
      .start_record  (root_record_reg),
      .round         (root_round_reg),
      .extents       ({20'd0, extents_reg}),
      .index_pua0    (index_pua0),
      .index_pua1    (index_pua1),
      .sbt_pua0      (snap_pua0),
      .sbt_pua1      (snap_pua1),
      .cfg_pua0      (snap_pua2),
      .cfg_pua1      (snap_pua3),
      .sbt_pua2      (snap_pua4),
      .bad_puas      (snap_bad_puas),
      .flags         ({31'd0, fmt_round_reg && !rebuilt_reg}),
      .done          (root_done),
      .done_status   (root_status),
      .done_seq      (root_seq),
      .idle          (root_idle),
      .jop_valid     (jop_valid),
      .jop_ready     (jop_ready),
      .jop_kind      (jop_kind),
      .jop_pua       (jop_pua),
      .jop_pmask     (jop_pmask),
      .jop_ref       (jop_ref),
      .jop_opid      (jop_opid),
      .jop_urgent    (jop_urgent),
      .jst_valid     (jst_valid),
      .jst_ready     (jst_ready),
      .jst_opid      (jst_opid),
      .jst_status    (jst_status),
      .w_valid       (root_w_valid),
      .w_ready       (root_w_ready),
      .w_addr        (root_w_addr),
      .w_data        (root_w_data),
      .w_strb        (root_w_strb),
      .w_push_count  (push_count_reg),
      .w_ack_count   (ack_count_reg),
      .cand_good     (cand_good),
      .newest_valid  (newest_valid),
      .newest        (newest)
  );

  // -------------------------------------------------------------------------
  // DDR writes: single-beat bursts, address before data
  // -------------------------------------------------------------------------
  localparam WQ_W = 35 + `BFT_DDR_DATA_W + `BFT_DDR_STRB_W;

  wire wq_in_valid = ring_w_valid || root_w_valid || snap_w_valid;
  wire wq_in_ready;
  wire [WQ_W-1:0] wq_in = ring_w_valid ? {ring_w_addr, ring_w_data, ring_w_strb} :
                          root_w_valid ? {root_w_addr, root_w_data, root_w_strb} :
                                         {snap_w_addr, snap_w_data, snap_w_strb};
  wire wq_valid;
  wire [WQ_W-1:0] wq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg aw_sent_reg;

  assign ring_w_ready = wq_in_ready;
  assign root_w_ready = wq_in_ready && !ring_w_valid;
  assign snap_w_ready = wq_in_ready && !ring_w_valid && !root_w_valid;

  bft_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(2)
  ) u_write_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wq_in_valid),
      .s_ready(wq_in_ready),
      .s_data (wq_in),
      .m_valid(wq_valid),
      .m_ready(m_ddr_w_valid && m_ddr_w_ready),
      .m_data (wq_data),
      .count  (wq_count)
  );

  assign m_ddr_aw_valid = wq_valid && !aw_sent_reg;
  assign m_ddr_aw_addr  = {wq_data[WQ_W-1-:35], 5'd0};
  assign m_ddr_aw_len   = {`BFT_DDR_LEN_W{1'b0}};
  assign m_ddr_w_valid  = wq_valid && aw_sent_reg;
  assign m_ddr_w_data   = wq_data[`BFT_DDR_STRB_W+:`BFT_DDR_DATA_W];
  assign m_ddr_w_strb   = wq_data[`BFT_DDR_STRB_W-1:0];
  assign m_ddr_w_last   = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_sent_reg    <= 1'b0;
      push_count_reg <= 16'd0;
      ack_count_reg  <= 16'd0;
    end else begin
      if (m_ddr_aw_valid && m_ddr_aw_ready) aw_sent_reg <= 1'b1;
      else if (m_ddr_w_valid && m_ddr_w_ready) aw_sent_reg <= 1'b0;
      if (wq_in_valid && wq_in_ready) push_count_reg <= push_count_reg + 16'd1;
      if (m_ddr_b_valid) ack_count_reg <= ack_count_reg + 16'd1;
    end
  end

  wire writes_idle = !wq_valid && (push_count_reg == ack_count_reg);

  // -------------------------------------------------------------------------
  // Round control
  // -------------------------------------------------------------------------
  // only the sign of a wrapping distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] mark_gap = mark_done_count - mark_fence_reg;
  assign barrier_met = !mark_gap[31];
  wire [31:0] start_gap = durable_count - ckpt_start_count;
  wire start_durable = !start_gap[31];
  wire [31:0] report_gap = reach_count - report_count_reg;
  wire [31:0] since_root = append_count - last_root_reg;
  wire [15:0] snap_gap = ack_count_reg - snap_fence_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire snaps_in = (snap_step_reg == 2'd3);
  // the bad-map units past the geometry are not written, and the root names them UNMAPPED
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] blocks_last = reg_geom_blocks - 11'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] snap_last = 4'd5 + {1'b0, blocks_last[9:7]};
  wire round_work_done = pages_done && snaps_in && captured_reg && ring_idle && writes_idle;

  // full round requests: 0 idle, 1 marking, 2 first round, 3 second round,
  // 4 done until the request drops
  localparam [2:0] FS_IDLE = 3'd0;
  localparam [2:0] FS_MARK = 3'd1;
  localparam [2:0] FS_FIRST = 3'd2;
  localparam [2:0] FS_SECOND = 3'd3;
  localparam [2:0] FS_HOLD = 3'd4;
  reg [2:0] full_state_reg;
  reg full_pend_reg;
  reg round_full_reg;

  wire start_fmt = (state_reg == ST_IDLE) && fmt_pending_reg;
  wire start_req = (state_reg == ST_IDLE) && !fmt_pending_reg && ckpt_req_valid && ckpt_req_ready;
  wire walk_open = formatted_reg && !rpl_active && !fmt_pending_reg;
  wire full_open = walk_open && (state_reg == ST_IDLE);
  wire        start_full = (state_reg == ST_IDLE) && !fmt_pending_reg && !ckpt_req_valid &&
                           !rpl_active && full_pend_reg;
  wire        start_auto = (state_reg == ST_IDLE) && !fmt_pending_reg && !ckpt_req_valid &&
                           !rpl_active && formatted_reg &&
                           (length_hit_reg || reclaim_rounds || (reach_round && round_ok)) &&
                           !full_pend_reg;

  // A reclaim walk may run during a round, so it only waits for a drain, which
  // goes first, and for the walker.
  wire start_walk = walk_open && reclaim_req && !full_req && (full_state_reg != FS_MARK) &&
                    !reclaim_walk && !full_mark_start;
  assign round_begin = (state_reg == ST_IDLE) && (start_req || start_full || start_auto) && !start_fmt;

  assign ckpt_req_ready = rst_n && (state_reg == ST_IDLE) && !rpl_active && !fmt_pending_reg;
  assign ckrec_valid = (state_reg == ST_RECORD);
  // the round-start record carries the superblock most recently named by
  // NEXT_MAP_SB, so a walk from it can leave the superblock it starts in
  assign ckrec_data = {1'b0, `BFT_RT_CKPT_START, 15'd0, next_map_valid, round_reg, next_map_sb};
  assign round_next = round_reg;
  assign formatted = formatted_reg;
  assign root_round = root_round_reg;
  assign busy = (state_reg != ST_IDLE) || !root_idle || fmt_pending_reg ||
                ((full_state_reg != FS_IDLE) && (full_state_reg != FS_HOLD));

  // The round waits for its staged units to become durable at the end of the
  // page phase, before the root and when staging is nearly full. Their last
  // group may be partial, so ask the allocator to pad it out rather than wait
  // for the partial-group timeout. The request waits until no unit was handed
  // over for 64 cycles, because the allocator pads its group on every unit
  // that arrives while we ask, which would cost a whole group per page. While
  // FLUSH waits for a root (a hold of the durable count), every quiet spell
  // asks, since the partial-group timeout would add to every FLUSH.
  reg [6:0] handoff_quiet_reg;
  always @(posedge clk) begin
    if (!rst_n || (jal_valid && jal_ready)) handoff_quiet_reg <= 7'd0;
    else if (!handoff_quiet_reg[6]) handoff_quiet_reg <= handoff_quiet_reg + 7'd1;
  end

  assign pad_request    = !ring_idle && handoff_quiet_reg[6] && ((state_reg == ST_INDEX_WAIT) ||
      ((state_reg == ST_PAGES) && pages_done && snaps_in && captured_reg) ||
      (ring_held >= 8'd48) || reach_hold);

  always @(posedge clk) begin
    length_hit_reg <= (reg_ckpt_length != 24'd0) && (since_root >= {8'd0, reg_ckpt_length});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      round_reg         <= 32'd0;
      root_round_reg    <= 32'hFFFF_FFFF;
      root_record_reg   <= 32'hFFFF_FFFF;
      requested_reg     <= 1'b0;
      fmt_round_reg     <= 1'b0;
      rebuilt_reg       <= 1'b0;
      fmt_pending_reg   <= 1'b0;
      formatted_reg     <= 1'b0;
      start_slot_reg    <= 6'd0;
      start_seq_reg     <= 32'd0;
      start_pua_reg     <= 32'd0;
      start_snoop_reg   <= 1'b0;
      mark_fence_reg    <= 32'd0;
      capture_reg       <= 32'd0;
      captured_reg      <= 1'b0;
      extents_reg       <= 12'd0;
      last_root_reg     <= 32'd0;
      snap_step_reg     <= 2'd0;
      snap_unit_reg     <= 4'd0;
      snap_fence_reg    <= 16'd0;
      index_unit_reg    <= 1'b0;
      force_out         <= 1'b0;
      root_event        <= 1'b0;
      first_root_valid  <= 1'b0;
      first_root_status <= `BFT_CFGS_OK;
      ckpt_start_valid  <= 1'b0;
      ckpt_start_count  <= 32'd0;
      ckpt_root_valid   <= 1'b0;
      ckpt_root_info    <= 32'd0;
      full_state_reg    <= FS_IDLE;
      full_pend_reg     <= 1'b0;
      round_full_reg    <= 1'b0;
      full_mark_start   <= 1'b0;
      full_mark_reclaim <= 1'b0;
      full_done         <= 1'b0;
      full_fail         <= 1'b0;
      reclaim_walk      <= 1'b0;
      round_end         <= 1'b0;
      round_ok          <= 1'b0;
      report_pend_reg   <= 1'b0;
      report_ripe_reg   <= 1'b0;
    end else begin
      full_mark_start <= 1'b0;
      full_done       <= 1'b0;
      round_end       <= 1'b0;

      // reclaim walks
      if (start_walk) begin
        full_mark_start   <= 1'b1;
        full_mark_reclaim <= 1'b1;
        reclaim_walk      <= 1'b1;
      end else if (full_mark_done) begin
        reclaim_walk <= 1'b0;
      end

      // full round requests
      case (full_state_reg)
        FS_IDLE: begin
          if (full_open && full_req && !reclaim_walk && !full_mark_start) begin
            full_mark_start   <= 1'b1;
            full_mark_reclaim <= 1'b0;
            full_state_reg    <= FS_MARK;
          end
        end
        FS_MARK: begin
          if (full_mark_done) begin
            full_pend_reg  <= 1'b1;
            full_state_reg <= FS_FIRST;
          end
        end
        FS_HOLD: begin
          if (!full_req) full_state_reg <= FS_IDLE;
        end
        default: ;
      endcase

      ckpt_start_valid <= 1'b0;
      ckpt_root_valid  <= 1'b0;
      first_root_valid <= 1'b0;
      force_out        <= 1'b0;
      root_event       <= 1'b0;

      // The root of a CHECKPOINT is reported only once its first completion can have been
      // posted, that is once the round-start record counts as durable, and a cycle later. A
      // root that ends a hold of the reach count comes before that.
      report_ripe_reg  <= report_pend_reg && !report_gap[31];
      if (report_ripe_reg) begin
        ckpt_root_valid <= 1'b1;
        ckpt_root_info  <= report_info_reg;
        report_pend_reg <= 1'b0;
        report_ripe_reg <= 1'b0;
      end

      if (fmt_round) begin
        fmt_pending_reg <= 1'b1;
        formatted_reg   <= 1'b1;
        rebuilt_reg     <= resume;
      end

      // the round-start unit's PUA, until that unit is durable
      if (start_snoop_reg && jpos_valid && (jpos_id == {2'b00, start_slot_reg}))
        start_pua_reg <= jpos_pua;
      if ((state_reg != ST_RECORD) && (state_reg != ST_COUNT) && start_durable)
        start_snoop_reg <= 1'b0;

      // snapshot units go on the stream once their beats are written
      case (snap_step_reg)
        2'd0: begin
          if ((state_reg == ST_PAGES) && snap_write_done) begin
            snap_step_reg  <= 2'd1;
            snap_fence_reg <= push_count_reg;
          end
        end
        2'd1: begin
          if (!snap_gap[15]) begin
            snap_step_reg <= 2'd2;
            snap_unit_reg <= 4'd0;
          end
        end
        2'd2: begin
          if (snap_ready) begin
            snap_unit_reg <= snap_unit_reg + 4'd1;
            if (snap_unit_reg == snap_last) snap_step_reg <= 2'd3;
          end
        end
        default: ;
      endcase

      case (state_reg)
        ST_IDLE: begin
          if (start_fmt || start_req || start_full || start_auto) begin
            state_reg      <= ST_RECORD;
            requested_reg  <= start_req;
            round_full_reg <= start_full && !start_fmt && !start_req;
            if (start_full && !start_fmt && !start_req) full_pend_reg <= 1'b0;
            fmt_round_reg   <= start_fmt;
            fmt_pending_reg <= 1'b0;
          end
        end
        ST_RECORD: begin
          if (ckrec_ready) begin
            state_reg       <= ST_COUNT;
            start_slot_reg  <= open_slot;
            start_seq_reg   <= open_seq;
            start_snoop_reg <= 1'b1;
          end
        end
        // the append count moves the cycle after the record was taken
        ST_COUNT: begin
          ckpt_start_valid <= requested_reg;
          ckpt_start_count <= append_count;
          round_reg        <= round_reg + 32'd1;
          root_round_reg   <= round_reg;
          root_record_reg  <= append_count - 32'd1;
          mark_fence_reg   <= mark_count;
          extents_reg      <= covered_extents;
          captured_reg     <= 1'b0;
          snap_step_reg    <= 2'd0;
          state_reg        <= formatted_reg ? ST_BARRIER : ST_NOFMT;
        end
        ST_NOFMT: begin
          if (start_durable) begin
            round_end       <= !fmt_round_reg;
            round_ok        <= 1'b0;
            ckpt_root_valid <= requested_reg;
            ckpt_root_info  <= {`BFT_CFGS_BAD_STATE, 28'd0};
            state_reg       <= ST_IDLE;
          end
        end
        ST_BARRIER: begin
          if (barrier_met) state_reg <= ST_PAGES;
        end
        ST_PAGES: begin
          // everything captured: snapshots read and every COPY answered
          if (!captured_reg && pages_scanned && snap_read_done) begin
            captured_reg <= 1'b1;
            capture_reg  <= append_count;
            force_out    <= 1'b1;
          end
          if (round_work_done) begin
            state_reg      <= ST_INDEX;
            index_unit_reg <= 1'b0;
          end
        end
        ST_INDEX: begin
          if (index_ready) begin
            index_unit_reg <= 1'b1;
            if (index_unit_reg) state_reg <= ST_INDEX_WAIT;
          end
        end
        ST_INDEX_WAIT: begin
          if (ring_idle) state_reg <= ST_ROOT;
        end
        ST_ROOT: state_reg <= ST_ROOT_WAIT;
        ST_ROOT_WAIT: begin
          if (root_done) begin
            if (requested_reg) begin
              report_pend_reg  <= 1'b1;
              report_info_reg  <= {root_status, root_seq};
              report_count_reg <= ckpt_start_count;
            end
            first_root_valid  <= fmt_round_reg;
            first_root_status <= root_status;
            root_event        <= (root_status == `BFT_CFGS_OK);
            round_end         <= !fmt_round_reg;
            round_ok          <= (root_status == `BFT_CFGS_OK);
            last_root_reg     <= ckpt_start_count;
            // the second round moves the older root off the avoided candidates too
            if (round_full_reg) begin
              if ((full_state_reg == FS_FIRST) && (root_status == `BFT_CFGS_OK)) begin
                full_pend_reg  <= 1'b1;
                full_state_reg <= FS_SECOND;
              end else begin
                full_done      <= 1'b1;
                full_fail      <= (root_status != `BFT_CFGS_OK);
                full_state_reg <= FS_HOLD;
              end
            end
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
