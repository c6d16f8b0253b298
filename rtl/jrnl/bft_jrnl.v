// Map-delta journal: record collection, journal units, FLUSH durability, checkpoints, REPLAY
//
// Records from the map results and the side sources are packed into 4 KiB
// units in a DDR ring and handed to bft_alloc for the map/journal stream. A
// unit leaves the ring when its stream position is durable, which is what
// jrnl_durable_count reports. Checkpoint rounds share the stream and the DDR
// write port with the journal and write their roots on jop. REPLAY formats
// and then writes a first root. The fill engine writes UNMAPPED over the
// checkpoint index and directory for the format and over the map pages that
// bft_cfg asks for before it creates a namespace.
`include "bft_defs.vh"

module bft_jrnl (
    input wire clk,
    input wire rst_n,

    // registers
    input wire [ 6:0] reg_geom_dies,
    input wire [ 2:0] reg_geom_planes,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] reg_l2p_base,
    input wire [27:0] reg_jrnl_base,
    input wire [27:0] reg_ckpt_base,
    input wire [23:0] reg_ckpt_length,
    input wire [30:0] reg_user_capacity,

    // map results
    input  wire                        mres_valid,
    input  wire [      `BFT_MCL_W-1:0] mres_client,
    input  wire [      `BFT_MOP_W-1:0] mres_op,
    input  wire [      `BFT_GMI_W-1:0] mres_gmi,
    input  wire [      `BFT_PUA_W-1:0] mres_old,
    input  wire [      `BFT_PUA_W-1:0] mres_new,
    input  wire                        mres_ok,
    input  wire [     `BFT_MCTX_W-1:0] mres_ctx,
    input  wire [      `BFT_ROW_W-1:0] mres_row,
    input  wire [`BFT_ROW_ENTRIES-1:0] mres_row_mask,
    input  wire                        mres_last,
    output wire                        jrnl_mres_ready,

    // side records
    input  wire                  cfgrec_valid,
    output wire                  cfgrec_ready,
    input  wire [`BFT_REC_W-1:0] cfgrec_data,
    input  wire                  arec_valid,
    output wire                  arec_ready,
    input  wire [`BFT_REC_W-1:0] arec_data,
    input  wire                  srec_valid,
    output wire                  srec_ready,
    input  wire [`BFT_REC_W-1:0] srec_data,

    // flush
    input  wire        jforce_host,
    output wire [31:0] jrnl_append_count,
    output wire [31:0] jrnl_durable_count,

    // map operations
    output wire                   jrnl_map_valid,
    input  wire                   jrnl_map_ready,
    output wire [ `BFT_MOP_W-1:0] jrnl_map_op,
    output wire [ `BFT_GMI_W-1:0] jrnl_map_gmi,
    output wire [ `BFT_PUA_W-1:0] jrnl_map_value,
    output wire [ `BFT_PUA_W-1:0] jrnl_map_expect,
    output wire [`BFT_MCTX_W-1:0] jrnl_map_ctx,

    // map/journal stream
    output wire                     jal_valid,
    input  wire                     jal_ready,
    output wire [`BFT_HANDLE_W-1:0] jal_ref,
    output wire [              7:0] jal_id,
    output wire                     jal_urgent,
    output wire                     mj_urgent,
    input  wire                     jpos_valid,
    input  wire [              7:0] jpos_id,
    input  wire [             31:0] jpos_pos,
    input  wire [   `BFT_PUA_W-1:0] jpos_pua,
    input  wire [             31:0] mj_durable_pos,

    // root block operations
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

    // config unit
    input  wire        rpl_req_valid,
    output wire        rpl_req_ready,
    output wire        rpl_done_valid,
    output wire [ 3:0] rpl_done_status,
    input  wire        ckpt_req_valid,
    output wire        ckpt_req_ready,
    output wire        ckpt_start_valid,
    output wire [31:0] ckpt_start_count,
    output wire        ckpt_root_valid,
    output wire [31:0] ckpt_root_info,

    // superblock table format
    output wire fmt_start,
    input  wire fmt_done,

    // DDR
    output wire                       m_ddr_ar_valid,
    input  wire                       m_ddr_ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_ar_len,
    input  wire                       m_ddr_r_valid,
    output wire                       m_ddr_r_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] m_ddr_r_data,
    input  wire                       m_ddr_r_last,
    input  wire                       m_ddr_r_err,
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
    output wire                       m_ddr_b_ready,
    input  wire                       m_ddr_b_err,

    output wire [`BFT_JRNL_EVT_W-1:0] jrnl_events,

    // snapshot reads
    output wire                 ssnap_valid,
    output wire [`BFT_SB_W-1:0] ssnap_sb,
    input  wire                 ssnap_done,
    input  wire [         63:0] ssnap_data,
    output wire                 csnap_valid,
    output wire [         11:0] csnap_addr,
    input  wire                 csnap_done,
    input  wire [         63:0] csnap_data,

    // map page fills for bft_cfg
    input  wire                     xfill_valid,
    output wire                     xfill_ready,
    input  wire [`BFT_EXTENT_W-1:0] xfill_extent,
    input  wire [             10:0] xfill_first,
    input  wire [             10:0] xfill_end,
    output wire                     xfill_done
);

  localparam RING_W = 6;

  // -------------------------------------------------------------------------
  // Interconnect
  // -------------------------------------------------------------------------
  wire                       replay_busy;
  wire                       replay_active;
  wire                       jreset;
  wire                       fmt_begin;
  wire                       clear_done;
  wire                       fmt_round;
  wire                       first_root_valid;
  wire [                3:0] first_root_status;
  wire                       force_ckpt;
  wire                       mark_room;
  wire                       mark_valid;
  wire [               31:0] open_seq;
  wire                       root_event;

  wire                       u_jal_valid;
  wire                       u_jal_ready;
  wire [  `BFT_HANDLE_W-1:0] u_jal_ref;
  wire [                7:0] u_jal_id;
  wire                       u_jal_urgent;
  wire                       c_jal_valid;
  wire                       c_jal_ready;
  wire [  `BFT_HANDLE_W-1:0] c_jal_ref;
  wire [                7:0] c_jal_id;

  wire                       rpl_map_valid;
  wire                       rpl_map_ready;
  wire [     `BFT_MOP_W-1:0] rpl_map_op;
  wire [     `BFT_GMI_W-1:0] rpl_map_gmi;
  wire [     `BFT_PUA_W-1:0] rpl_map_value;
  wire [     `BFT_PUA_W-1:0] rpl_map_expect;
  wire [    `BFT_MCTX_W-1:0] rpl_map_ctx;
  wire                       ck_map_valid;
  wire                       ck_map_ready;
  wire [     `BFT_MOP_W-1:0] ck_map_op;
  wire [     `BFT_GMI_W-1:0] ck_map_gmi;
  wire [     `BFT_PUA_W-1:0] ck_map_value;
  wire [     `BFT_PUA_W-1:0] ck_map_expect;
  wire [    `BFT_MCTX_W-1:0] ck_map_ctx;

  wire                       ck_aw_valid;
  wire                       ck_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] ck_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] ck_aw_len;
  wire                       ck_w_valid;
  wire                       ck_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] ck_w_data;
  wire [`BFT_DDR_STRB_W-1:0] ck_w_strb;
  wire                       ck_w_last;
  wire                       ck_b_valid;
  wire                       collect_idle;
  wire                       ring_free;
  wire                       ring_idle;
  wire                       ckpt_busy;
  wire                       ckpt_pad_request;
  wire                       units_urgent;

  wire                       ckrec_valid;
  wire                       ckrec_ready;
  wire [     `BFT_REC_W-1:0] ckrec_data;

  wire                       close_valid;
  wire [         RING_W-1:0] close_slot;
  wire [                9:0] close_count;
  wire                       close_forced;
  wire [               11:0] close_burst;
  wire                       urgent_last;
  wire [               11:0] burst_done_count;
  wire                       record_pulse;
  wire [         RING_W-1:0] open_slot;
  wire                       take_cfg;
  wire                       take_any;
  wire [           RING_W:0] in_use;
  wire [         RING_W-1:0] tail_slot;
  wire [         RING_W-1:0] issue_slot;
  wire [           RING_W:0] issued_in_use;

  wire                       col_aw_valid;
  wire                       col_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] col_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] col_aw_len;
  wire                       col_w_valid;
  wire                       col_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] col_w_data;
  wire [`BFT_DDR_STRB_W-1:0] col_w_strb;
  wire                       col_w_last;
  wire                       col_b_valid;
  wire                       col_b_ready;

  wire                       rpl_fill_valid;
  wire                       rpl_fill_ready;
  wire [               27:0] rpl_fill_page;
  wire [               11:0] rpl_fill_count;
  wire                       rpl_fill_done;

  wire                       fill_aw_valid;
  wire                       fill_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] fill_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] fill_aw_len;
  wire                       fill_w_valid;
  wire                       fill_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] fill_w_data;
  wire [`BFT_DDR_STRB_W-1:0] fill_w_strb;
  wire                       fill_w_last;
  wire                       fill_b_valid;

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------
  bft_jrnl_collect #(
      .RING_W(RING_W)
  ) u_collect (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_jrnl_base   (reg_jrnl_base),
      .mres_valid      (mres_valid),
      .mres_client     (mres_client),
      .mres_op         (mres_op),
      .mres_gmi        (mres_gmi),
      .mres_new        (mres_new),
      .mres_ok         (mres_ok),
      .mres_last       (mres_last),
      .mres_ready      (jrnl_mres_ready),
      .cfgrec_valid    (cfgrec_valid),
      .cfgrec_ready    (cfgrec_ready),
      .cfgrec_data     (cfgrec_data),
      .ckrec_valid     (ckrec_valid),
      .ckrec_ready     (ckrec_ready),
      .ckrec_data      (ckrec_data),
      .arec_valid      (arec_valid),
      .arec_ready      (arec_ready),
      .arec_data       (arec_data),
      .srec_valid      (srec_valid),
      .srec_ready      (srec_ready),
      .srec_data       (srec_data),
      .discard         (replay_busy),
      .force_host      (jforce_host),
      .force_ckpt      (force_ckpt),
      .mark_room       (mark_room),
      .ring_free       (ring_free),
      .jreset          (jreset),
      .close_valid     (close_valid),
      .close_slot      (close_slot),
      .close_count     (close_count),
      .close_forced    (close_forced),
      .close_burst     (close_burst),
      .urgent_last     (urgent_last),
      .burst_done_count(burst_done_count),
      .append_count    (jrnl_append_count),
      .record_pulse    (record_pulse),
      .idle            (collect_idle),
      .open_slot       (open_slot),
      .take_cfg_out    (take_cfg),
      .take_any_out    (take_any),
      .open_seq        (open_seq),
      .mark_valid      (mark_valid),
      .m_ddr_aw_valid  (col_aw_valid),
      .m_ddr_aw_ready  (col_aw_ready),
      .m_ddr_aw_addr   (col_aw_addr),
      .m_ddr_aw_len    (col_aw_len),
      .m_ddr_w_valid   (col_w_valid),
      .m_ddr_w_ready   (col_w_ready),
      .m_ddr_w_data    (col_w_data),
      .m_ddr_w_strb    (col_w_strb),
      .m_ddr_w_last    (col_w_last),
      .m_ddr_b_valid   (col_b_valid),
      .m_ddr_b_ready   (col_b_ready)
  );

  bft_jrnl_units #(
      .RING_W(RING_W)
  ) u_units (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_jrnl_base   (reg_jrnl_base),
      .jreset          (jreset),
      .close_valid     (close_valid),
      .close_slot      (close_slot),
      .close_count     (close_count),
      .close_forced    (close_forced),
      .close_burst     (close_burst),
      .urgent_last     (urgent_last),
      .burst_done_count(burst_done_count),
      .ring_free       (ring_free),
      .ring_idle       (ring_idle),
      .jal_valid       (u_jal_valid),
      .jal_ready       (u_jal_ready),
      .jal_ref         (u_jal_ref),
      .jal_id          (u_jal_id),
      .jal_urgent      (u_jal_urgent),
      .mj_urgent       (units_urgent),
      .jpos_valid      (jpos_valid),
      .jpos_id         (jpos_id),
      .jpos_pos        (jpos_pos),
      .mj_durable_pos  (mj_durable_pos),
      .durable_count   (jrnl_durable_count),
      .in_use          (in_use),
      .tail_slot       (tail_slot),
      .issue_slot      (issue_slot),
      .issued_in_use   (issued_in_use)
  );

  bft_jrnl_replay u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_ckpt_base    (reg_ckpt_base),
      .reg_user_capacity(reg_user_capacity),
      .rpl_req_valid    (rpl_req_valid),
      .rpl_req_ready    (rpl_req_ready),
      .rpl_done_valid   (rpl_done_valid),
      .rpl_done_status  (rpl_done_status),
      .journal_idle     (collect_idle && ring_idle && !ckpt_busy && !cfgrec_valid),
      .busy             (replay_busy),
      .active           (replay_active),
      .jreset           (jreset),
      .fmt_begin        (fmt_begin),
      .clear_done       (clear_done),
      .fmt_round        (fmt_round),
      .first_root_valid (first_root_valid),
      .first_root_status(first_root_status),
      .fmt_start        (fmt_start),
      .fmt_done         (fmt_done),
      .map_valid        (rpl_map_valid),
      .map_ready        (rpl_map_ready),
      .map_op           (rpl_map_op),
      .map_gmi          (rpl_map_gmi),
      .map_value        (rpl_map_value),
      .map_expect       (rpl_map_expect),
      .map_ctx          (rpl_map_ctx),
      .mres_valid       (mres_valid),
      .mres_client      (mres_client),
      .mres_op          (mres_op),
      .fill_valid       (rpl_fill_valid),
      .fill_ready       (rpl_fill_ready),
      .fill_page        (rpl_fill_page),
      .fill_count       (rpl_fill_count),
      .fill_done        (rpl_fill_done)
  );

  bft_jrnl_ckpt u_ckpt (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_geom_dies    (reg_geom_dies),
      .reg_geom_pages   (reg_geom_pages),
      .reg_ckpt_base    (reg_ckpt_base),
      .reg_ckpt_length  (reg_ckpt_length),
      .reg_user_capacity(reg_user_capacity),
      .rpl_active       (replay_active),
      .fmt_begin        (fmt_begin),
      .clear_done       (clear_done),
      .fmt_round        (fmt_round),
      .first_root_valid (first_root_valid),
      .first_root_status(first_root_status),
      .ckpt_req_valid   (ckpt_req_valid),
      .ckpt_req_ready   (ckpt_req_ready),
      .ckpt_start_valid (ckpt_start_valid),
      .ckpt_start_count (ckpt_start_count),
      .ckpt_root_valid  (ckpt_root_valid),
      .ckpt_root_info   (ckpt_root_info),
      .ckrec_valid      (ckrec_valid),
      .ckrec_ready      (ckrec_ready),
      .ckrec_data       (ckrec_data),
      .append_count     (jrnl_append_count),
      .durable_count    (jrnl_durable_count),
      .open_slot        (open_slot),
      .open_seq         (open_seq),
      .mark_valid       (mark_valid),
      .mark_group       (mres_gmi[30:14]),
      .mark_room        (mark_room),
      .force_out        (force_ckpt),
      .busy             (ckpt_busy),
      .pad_request      (ckpt_pad_request),
      .root_event       (root_event),
      .map_valid        (ck_map_valid),
      .map_ready        (ck_map_ready),
      .map_op           (ck_map_op),
      .map_gmi          (ck_map_gmi),
      .map_value        (ck_map_value),
      .map_expect       (ck_map_expect),
      .map_ctx          (ck_map_ctx),
      .mres_valid       (mres_valid),
      .mres_client      (mres_client),
      .mres_op          (mres_op),
      .jal_valid        (c_jal_valid),
      .jal_ready        (c_jal_ready),
      .jal_ref          (c_jal_ref),
      .jal_id           (c_jal_id),
      .jpos_valid       (jpos_valid),
      .jpos_id          (jpos_id),
      .jpos_pos         (jpos_pos),
      .jpos_pua         (jpos_pua),
      .mj_durable_pos   (mj_durable_pos),
      .jop_valid        (jop_valid),
      .jop_ready        (jop_ready),
      .jop_kind         (jop_kind),
      .jop_pua          (jop_pua),
      .jop_pmask        (jop_pmask),
      .jop_ref          (jop_ref),
      .jop_opid         (jop_opid),
      .jop_urgent       (jop_urgent),
      .jst_valid        (jst_valid),
      .jst_ready        (jst_ready),
      .jst_opid         (jst_opid),
      .jst_status       (jst_status),
      .ssnap_valid      (ssnap_valid),
      .ssnap_sb         (ssnap_sb),
      .ssnap_done       (ssnap_done),
      .ssnap_data       (ssnap_data),
      .csnap_valid      (csnap_valid),
      .csnap_addr       (csnap_addr),
      .csnap_done       (csnap_done),
      .csnap_data       (csnap_data),
      .m_ddr_aw_valid   (ck_aw_valid),
      .m_ddr_aw_ready   (ck_aw_ready),
      .m_ddr_aw_addr    (ck_aw_addr),
      .m_ddr_aw_len     (ck_aw_len),
      .m_ddr_w_valid    (ck_w_valid),
      .m_ddr_w_ready    (ck_w_ready),
      .m_ddr_w_data     (ck_w_data),
      .m_ddr_w_strb     (ck_w_strb),
      .m_ddr_w_last     (ck_w_last),
      .m_ddr_b_valid    (ck_b_valid)
  );

  // -------------------------------------------------------------------------
  // Fill engine: the format's request first, then bft_cfg's map page fills.
  // Page p of extent e is DDR page L2P_BASE + e * 1,024 + p, and a request
  // always has first below end, so {extent, first[9:0]} is the page offset.
  // -------------------------------------------------------------------------
  reg         fill_owner_reg;
  wire        fill_req_ready;
  wire        fill_done;
  wire [27:0] xfill_page = reg_l2p_base + {7'd0, xfill_extent, xfill_first[9:0]};
  wire [11:0] xfill_count = {1'b0, xfill_end - xfill_first};
  wire        fill_req_valid = rpl_fill_valid || xfill_valid;

  assign rpl_fill_ready = fill_req_ready;
  assign xfill_ready    = fill_req_ready && !rpl_fill_valid;
  assign rpl_fill_done  = fill_done && !fill_owner_reg;
  assign xfill_done     = fill_done && fill_owner_reg;

  always @(posedge clk) begin
    if (!rst_n) fill_owner_reg <= 1'b0;
    else if (fill_req_valid && fill_req_ready) fill_owner_reg <= !rpl_fill_valid;
  end

  bft_jrnl_fill u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (fill_req_valid),
      .req_ready     (fill_req_ready),
      .req_page      (rpl_fill_valid ? rpl_fill_page : xfill_page),
      .req_count     (rpl_fill_valid ? rpl_fill_count : xfill_count),
      .done          (fill_done),
      .m_ddr_aw_valid(fill_aw_valid),
      .m_ddr_aw_ready(fill_aw_ready),
      .m_ddr_aw_addr (fill_aw_addr),
      .m_ddr_aw_len  (fill_aw_len),
      .m_ddr_w_valid (fill_w_valid),
      .m_ddr_w_ready (fill_w_ready),
      .m_ddr_w_data  (fill_w_data),
      .m_ddr_w_strb  (fill_w_strb),
      .m_ddr_w_last  (fill_w_last),
      .m_ddr_b_valid (fill_b_valid)
  );

  // -------------------------------------------------------------------------
  // Map operations: INVAL_ALL of the format, COPY of the rounds
  // -------------------------------------------------------------------------
  assign jrnl_map_valid  = replay_busy ? rpl_map_valid : ck_map_valid;
  assign jrnl_map_op     = replay_busy ? rpl_map_op : ck_map_op;
  assign jrnl_map_gmi    = replay_busy ? rpl_map_gmi : ck_map_gmi;
  assign jrnl_map_value  = replay_busy ? rpl_map_value : ck_map_value;
  assign jrnl_map_expect = replay_busy ? rpl_map_expect : ck_map_expect;
  assign jrnl_map_ctx    = replay_busy ? rpl_map_ctx : ck_map_ctx;
  assign rpl_map_ready   = replay_busy && jrnl_map_ready;
  assign ck_map_ready    = !replay_busy && jrnl_map_ready;

  // -------------------------------------------------------------------------
  // jal: journal units first, an offer is held until taken
  // -------------------------------------------------------------------------
  reg  jal_lock_reg;
  reg  jal_owner_reg;
  wire jal_owner = jal_lock_reg ? jal_owner_reg : !u_jal_valid;

  assign jal_valid   = jal_owner ? c_jal_valid : u_jal_valid;
  assign jal_ref     = jal_owner ? c_jal_ref : u_jal_ref;
  assign jal_id      = jal_owner ? c_jal_id : u_jal_id;
  assign jal_urgent  = !jal_owner && u_jal_urgent;
  assign u_jal_ready = jal_ready && !jal_owner;
  assign c_jal_ready = jal_ready && jal_owner;

  always @(posedge clk) begin
    if (!rst_n) begin
      jal_lock_reg  <= 1'b0;
      jal_owner_reg <= 1'b0;
    end else begin
      jal_lock_reg  <= jal_valid && !jal_ready;
      jal_owner_reg <= jal_owner;
    end
  end

  // -------------------------------------------------------------------------
  // DDR writes, shared by the journal, the checkpoint and the fill engine in
  // that priority. The sources send W beats only after their address was
  // taken, but bft_ddr_arb takes an address only together with its first
  // beat, so addresses are taken here into a two-entry queue and leave from
  // it. W beats and B responses follow address order, which two owner queues
  // record.
  // -------------------------------------------------------------------------
  localparam ORDER_DEPTH = 32;
  localparam [1:0] OWN_COL = 2'd0;
  localparam [1:0] OWN_CK = 2'd1;
  localparam [1:0] OWN_FILL = 2'd2;

  wire [1:0] aw_owner = col_aw_valid ? OWN_COL : ck_aw_valid ? OWN_CK : OWN_FILL;
  wire       w_order_room;
  wire       b_order_room;
  wire       aw_room;
  wire       order_room = w_order_room && b_order_room && aw_room;
  reg        owner_aw_valid;
  always @(*) begin
    case (aw_owner)
      OWN_COL: owner_aw_valid = col_aw_valid;
      OWN_CK:  owner_aw_valid = ck_aw_valid;
      default: owner_aw_valid = fill_aw_valid;
    endcase
  end
  wire       share_aw_valid = order_room && owner_aw_valid;
  wire       share_aw_fire = share_aw_valid;
  wire       w_head_valid;
  wire [1:0] w_head_owner;
  wire       b_head_valid;
  wire [1:0] b_head_owner;
  reg        head_w_valid;
  reg        head_w_last;
  always @(*) begin
    case (w_head_owner)
      OWN_COL: begin
        head_w_valid = col_w_valid;
        head_w_last  = col_w_last;
      end
      OWN_CK: begin
        head_w_valid = ck_w_valid;
        head_w_last  = ck_w_last;
      end
      default: begin
        head_w_valid = fill_w_valid;
        head_w_last  = fill_w_last;
      end
    endcase
  end
  wire       share_w_valid = w_head_valid && head_w_valid;
  wire       share_w_end = share_w_valid && m_ddr_w_ready && head_w_last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] w_order_count;
  wire [5:0] b_order_count;
  wire       b_head_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH)
  ) u_w_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(share_aw_fire),
      .s_ready(w_order_room),
      .s_data (aw_owner),
      .m_valid(w_head_valid),
      .m_ready(share_w_end),
      .m_data (w_head_owner),
      .count  (w_order_count)
  );

  bft_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH)
  ) u_b_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(share_aw_fire),
      .s_ready(b_order_room),
      .s_data (aw_owner),
      .m_valid(b_head_valid),
      .m_ready(m_ddr_b_valid),
      .m_data (b_head_owner),
      .count  (b_order_count)
  );

  assign b_head_unused = b_head_valid;

  reg [`BFT_DDR_ADDR_W-1:0] share_aw_addr;
  reg [ `BFT_DDR_LEN_W-1:0] share_aw_len;
  always @(*) begin
    case (aw_owner)
      OWN_COL: begin
        share_aw_addr = col_aw_addr;
        share_aw_len  = col_aw_len;
      end
      OWN_CK: begin
        share_aw_addr = ck_aw_addr;
        share_aw_len  = ck_aw_len;
      end
      default: begin
        share_aw_addr = fill_aw_addr;
        share_aw_len  = fill_aw_len;
      end
    endcase
  end

  reg [`BFT_DDR_DATA_W-1:0] share_w_data;
  reg [`BFT_DDR_STRB_W-1:0] share_w_strb;
  always @(*) begin
    case (w_head_owner)
      OWN_COL: begin
        share_w_data = col_w_data;
        share_w_strb = col_w_strb;
      end
      OWN_CK: begin
        share_w_data = ck_w_data;
        share_w_strb = ck_w_strb;
      end
      default: begin
        share_w_data = fill_w_data;
        share_w_strb = fill_w_strb;
      end
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] aw_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(`BFT_DDR_ADDR_W + `BFT_DDR_LEN_W),
      .DEPTH(2)
  ) u_aw_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(share_aw_fire),
      .s_ready(aw_room),
      .s_data ({share_aw_addr, share_aw_len}),
      .m_valid(m_ddr_aw_valid),
      .m_ready(m_ddr_aw_ready),
      .m_data ({m_ddr_aw_addr, m_ddr_aw_len}),
      .count  (aw_queue_count)
  );

  assign m_ddr_w_valid = share_w_valid;
  assign m_ddr_w_data  = share_w_data;
  assign m_ddr_w_strb  = share_w_strb;
  assign m_ddr_w_last  = head_w_last;
  assign m_ddr_b_ready = col_b_ready;

  wire aw_grant = order_room;
  wire w_grant = m_ddr_w_ready && w_head_valid;
  assign col_aw_ready  = aw_grant && (aw_owner == OWN_COL);
  assign ck_aw_ready   = aw_grant && (aw_owner == OWN_CK);
  assign fill_aw_ready = aw_grant && (aw_owner == OWN_FILL);
  assign col_w_ready   = w_grant && (w_head_owner == OWN_COL);
  assign ck_w_ready    = w_grant && (w_head_owner == OWN_CK);
  assign fill_w_ready  = w_grant && (w_head_owner == OWN_FILL);
  assign col_b_valid   = m_ddr_b_valid && (b_head_owner == OWN_COL);
  assign ck_b_valid    = m_ddr_b_valid && (b_head_owner == OWN_CK);
  assign fill_b_valid  = m_ddr_b_valid && (b_head_owner == OWN_FILL);

  // reads are for the rebuild from a root, which is not built
  assign m_ddr_ar_valid = 1'b0;
  assign m_ddr_ar_addr  = {`BFT_DDR_ADDR_W{1'b0}};
  assign m_ddr_ar_len   = {`BFT_DDR_LEN_W{1'b0}};
  assign m_ddr_r_ready  = rst_n;

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  reg [`BFT_JRNL_EVT_W-1:0] events_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`BFT_JRNL_EVT_W{1'b0}};
    end else begin
      events_reg                       <= {`BFT_JRNL_EVT_W{1'b0}};
      events_reg[`BFT_JEV_UNIT]        <= close_valid;
      events_reg[`BFT_JEV_RECORD]      <= record_pulse;
      events_reg[`BFT_JEV_CKPT_DONE]   <= root_event;
      events_reg[`BFT_JEV_REPLAY_DONE] <= rpl_done_valid;
    end
  end

  assign jrnl_events = events_reg;

  // Inputs not used until the rebuild from a root is built.
  wire unused_inputs = &{1'b0, reg_geom_planes, mres_old, mres_ctx, mres_row, mres_row_mask,
                        m_ddr_ar_ready, m_ddr_r_valid, m_ddr_r_data, m_ddr_r_last, m_ddr_r_err,
                        m_ddr_b_err, take_cfg, take_any, in_use, tail_slot, issue_slot,
                        issued_in_use};

  // forced journal units and the tail of a checkpoint round both need their
  // partial map/journal group padded and issued
  assign mj_urgent = units_urgent || ckpt_pad_request;

endmodule
