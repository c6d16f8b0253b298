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
    input wire [ 3:0] reg_mj_reclaim,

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
    output wire                     mj_pad,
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
    output wire [31:0] rpl_done_info,
    input  wire        ckpt_req_valid,
    output wire        ckpt_req_ready,
    output wire        ckpt_start_valid,
    output wire [31:0] ckpt_start_count,
    output wire        ckpt_root_valid,
    output wire [31:0] ckpt_root_info,

    // full round for a die drain, and root candidates on retired dies
    input  wire                  wl_ckpt_req,
    input  wire [`BFT_DIE_W-1:0] wl_ckpt_die,
    output wire                  wl_ckpt_done,
    output wire                  wl_ckpt_fail,
    input  wire [           3:0] root_retired,

    // map/journal closes seen on their way to bft_sbt, and the release of a
    // reclaimed map/journal superblock
    input  wire                 mjc_valid,
    input  wire                 mjc_mj,
    input  wire [`BFT_SB_W-1:0] mjc_sb,
    output wire                 mjrel_valid,
    input  wire                 mjrel_ready,
    output wire [`BFT_SB_W-1:0] mjrel_sb,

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
    output reg                        jrnl_fatal,

    // REPLAY loads: config snapshot and records to bft_cfg, superblocks and
    // rebuilt counts to bft_sbt
    output wire                     cld_valid,
    input  wire                     cld_ready,
    output wire [             11:0] cld_addr,
    output wire [             63:0] cld_data,
    output wire [              7:0] cld_epoch,
    input  wire                     cld_done,
    output wire                     crep_valid,
    input  wire                     crep_ready,
    output wire [   `BFT_REC_W-1:0] crep_data,
    output wire                     sld_valid,
    input  wire                     sld_ready,
    output wire [    `BFT_SB_W-1:0] sld_sb,
    output wire [              3:0] sld_state,
    output wire [`BFT_ECOUNT_W-1:0] sld_ecount,
    output wire                     sld_unclean,
    output wire                     sld_sum_ok,
    output wire [   `BFT_PUA_W-1:0] sld_sum_pua,
    output wire                     rcnt_valid,
    input  wire                     rcnt_ready,
    output wire [    `BFT_SB_W-1:0] rcnt_sb,
    output wire [`BFT_VCOUNT_W-1:0] rcnt_add,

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
  // Extents covered by the directory and the checkpoint scan. Every namespace
  // can end in a partial extent and bft_cfg takes the lowest free extent, so
  // no extent at or above ceil(USER_CAPACITY / 2^20) + 32 is ever in use.
  // -------------------------------------------------------------------------
  localparam [12:0] PARTIAL_EXTENTS = 13'd32;
  localparam [12:0] ALL_EXTENTS = 13'd2048;

  wire [31:0] capacity_up = {1'b0, reg_user_capacity} + 32'h000F_FFFF;
  wire [12:0] covered_sum = {1'b0, capacity_up[31:20]} + PARTIAL_EXTENTS;
  reg  [11:0] covered_extents;

  always @(posedge clk) begin
    if (!rst_n) covered_extents <= 12'd0;
    else if (covered_sum > ALL_EXTENTS) covered_extents <= ALL_EXTENTS[11:0];
    else covered_extents <= covered_sum[11:0];
  end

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
  wire                       units_pad;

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

  wire                       ck_jop_valid;
  wire                       ck_jop_ready;
  wire [                3:0] ck_jop_kind;
  wire [     `BFT_PUA_W-1:0] ck_jop_pua;
  wire [    `BFT_PLANES-1:0] ck_jop_pmask;
  wire [  `BFT_HANDLE_W-1:0] ck_jop_ref;
  wire [    `BFT_OPID_W-1:0] ck_jop_opid;
  wire                       ck_jop_urgent;
  wire                       ck_jst_valid;
  wire                       ck_jst_ready;

  localparam [27:0] ROOT_STAGE_OFF = 28'd68;
  wire                       search_start;
  wire                       search_done;
  wire                       search_found;
  wire                       search_error;
  wire [                1:0] search_die;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               11:0] search_page;
  wire [              511:0] search_root;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               47:0] search_next;
  wire                       searching;
  reg  [             2047:0] extent_used_reg;
  reg  [             2047:0] extent_content_reg;
  wire [               10:0] probe_extent;
  wire                       loading;
  wire                       walking;
  wire                       load_start;
  wire                       load_done;
  wire                       load_failed;
  wire                       walk_start;
  wire                       walk_done;
  reg                        read_error_reg;
  wire                       rebuild_round;
  wire                       rpl_st_valid;
  wire                       load_op_valid;
  wire                       load_op_ready;
  wire [     `BFT_PUA_W-1:0] load_op_pua;
  wire [  `BFT_HANDLE_W-1:0] load_op_ref;
  wire                       load_op_dir;
  wire [               10:0] load_op_extent;
  wire                       walk_op_valid;
  wire                       walk_op_ready;
  wire [     `BFT_PUA_W-1:0] walk_op_pua;
  wire [  `BFT_HANDLE_W-1:0] walk_op_ref;
  wire [                5:0] walk_op_tag;
  wire                       srch_ar_valid;
  wire                       srch_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] srch_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] srch_ar_len;
  wire                       load_ar_valid;
  wire                       load_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] load_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] load_ar_len;
  wire                       walk_ar_valid;
  wire                       walk_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] walk_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] walk_ar_len;
  wire                       walk_map_valid;
  wire                       walk_map_ready;
  wire [     `BFT_MOP_W-1:0] walk_map_op;
  wire [     `BFT_GMI_W-1:0] walk_map_gmi;
  wire [     `BFT_PUA_W-1:0] walk_map_value;
  wire                       walk_mark_valid;
  wire                       load_mark_valid;
  wire                       marks_settled;
  wire                       full_mark_start;
  wire                       full_mark_reclaim;
  wire                       reclaim_req;
  wire [      `BFT_SB_W-1:0] reclaim_sb;
  wire                       reclaim_rounds;
  wire                       reclaim_walk;
  wire                       round_begin;
  wire                       round_end;
  wire                       round_ok;
  // queue depth and drops are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                5:0] reclaim_waiting;
  wire                       reclaim_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       full_mark_done;
  wire                       full_busy;
  wire                       full_mark_valid;
  wire [               16:0] full_mark_group;
  wire                       full_ar_valid;
  wire                       full_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] full_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] full_ar_len;
  wire [                3:0] root_avoid;
  wire                       peek_valid;
  wire                       peek_ready;
  wire [               10:0] peek_row;
  wire                       peek_data_valid;
  wire [               63:0] peek_data;
  wire [               16:0] load_mark_group;
  wire [               16:0] walk_mark_group;
  wire                       walk_sbrec_ready;
  wire                       snapping;
  wire                       scanning;
  wire                       snap_start;
  wire                       cld_start;
  wire                       cld_over;
  wire                       used_valid;
  wire [               10:0] used_extent;
  wire                       snap_done;
  wire                       snap_failed;
  wire                       sweep_start;
  wire                       sweep_done;
  wire                       scan_start;
  wire                       scan_done;
  wire                       scan_cnt_valid;
  wire                       scan_cnt_ready;
  wire [      `BFT_SB_W-1:0] scan_cnt_sb;
  wire [  `BFT_VCOUNT_W-1:0] scan_cnt_add;
  wire                       snap_op_valid;
  wire                       snap_op_ready;
  wire [     `BFT_PUA_W-1:0] snap_op_pua;
  wire [  `BFT_HANDLE_W-1:0] snap_op_ref;
  wire                       snap_ar_valid;
  wire                       snap_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] snap_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] snap_ar_len;
  wire                       scan_ar_valid;
  wire                       scan_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] scan_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] scan_ar_len;
  wire                       walk_sbrec_valid;
  wire [     `BFT_REC_W-1:0] walk_sbrec_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               31:0] walk_units;
  wire [               31:0] walk_records;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       fmt_fill_valid;
  wire                       fmt_fill_ready;
  wire [               27:0] fmt_fill_page;
  wire [               11:0] fmt_fill_count;
  wire                       load_fill_valid;
  wire                       load_fill_ready;
  wire [               27:0] load_fill_page;
  wire [               11:0] load_fill_count;
  wire                       srch_op_valid;
  wire                       srch_op_ready;
  wire [     `BFT_PUA_W-1:0] srch_op_pua;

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
      .mj_pad          (units_pad),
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
      .covered_extents  (covered_extents),
      .rpl_req_valid    (rpl_req_valid),
      .rpl_req_ready    (rpl_req_ready),
      .rpl_done_valid   (rpl_done_valid),
      .rpl_done_status  (rpl_done_status),
      .rpl_done_info    (rpl_done_info),
      .journal_idle     (collect_idle && ring_idle && !ckpt_busy && !cfgrec_valid),
      .busy             (replay_busy),
      .active           (replay_active),
      .jreset           (jreset),
      .searching        (searching),
      .loading          (loading),
      .walking          (walking),
      .search_start     (search_start),
      .search_done      (search_done),
      .search_found     (search_found),
      .search_error     (search_error),
      .search_seq       (search_root[87:64]),
      .load_start       (load_start),
      .load_done        (load_done),
      .load_failed      (load_failed),
      .walk_start       (walk_start),
      .walk_done        (walk_done),
      .snapping         (snapping),
      .scanning         (scanning),
      .snap_start       (snap_start),
      .cld_start        (cld_start),
      .cld_over         (cld_over),
      .snap_done        (snap_done),
      .snap_failed      (snap_failed),
      .sweep_start      (sweep_start),
      .sweep_done       (sweep_done),
      .scan_start       (scan_start),
      .scan_done        (scan_done),
      .read_error       (read_error_reg),
      .marks_settled    (marks_settled),
      .fmt_begin        (fmt_begin),
      .clear_done       (clear_done),
      .fmt_round        (fmt_round),
      .rebuild_round    (rebuild_round),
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
      .walk_map_valid   (walk_map_valid),
      .walk_map_ready   (walk_map_ready),
      .walk_map_op      (walk_map_op),
      .walk_map_gmi     (walk_map_gmi),
      .walk_map_value   (walk_map_value),
      .mres_valid       (mres_valid),
      .mres_client      (mres_client),
      .mres_op          (mres_op),
      .fill_valid       (fmt_fill_valid),
      .fill_ready       (fmt_fill_ready),
      .fill_page        (fmt_fill_page),
      .fill_count       (fmt_fill_count),
      .fill_done        (rpl_fill_done)
  );

  bft_jrnl_rpl_roots u_rpl_roots (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_geom_dies (reg_geom_dies),
      .reg_geom_pages(reg_geom_pages),
      .stage_page    (reg_ckpt_base + ROOT_STAGE_OFF),
      .start         (search_start),
      .done          (search_done),
      .found         (search_found),
      .found_die     (search_die),
      .found_page    (search_page),
      .found_root    (search_root),
      .cand_next     (search_next),
      .read_error    (search_error),
      .op_valid      (srch_op_valid),
      .op_ready      (srch_op_ready),
      .op_pua        (srch_op_pua),
      .st_valid      (rpl_st_valid && searching),
      .st_status     (jst_status),
      .ar_valid      (srch_ar_valid),
      .ar_ready      (srch_ar_ready),
      .ar_addr       (srch_ar_addr),
      .ar_len        (srch_ar_len),
      .r_valid       (m_ddr_r_valid && searching),
      .r_data        (m_ddr_r_data),
      .r_last        (m_ddr_r_last),
      .r_err         (m_ddr_r_err)
  );

  bft_jrnl_rpl_load u_rpl_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_ckpt_base(reg_ckpt_base),
      .reg_l2p_base (reg_l2p_base),
      .start        (load_start),
      .extents      (search_root[235:224]),
      .index_pua0   (search_root[287:256]),
      .index_pua1   (search_root[319:288]),
      .done         (load_done),
      .failed       (load_failed),
      .op_valid     (load_op_valid),
      .op_ready     (load_op_ready),
      .op_pua       (load_op_pua),
      .op_ref       (load_op_ref),
      .op_dir       (load_op_dir),
      .op_extent    (load_op_extent),
      .st_valid     (rpl_st_valid && loading),
      .st_status    (jst_status),
      .ar_valid     (load_ar_valid),
      .ar_ready     (load_ar_ready),
      .ar_addr      (load_ar_addr),
      .ar_len       (load_ar_len),
      .r_valid      (m_ddr_r_valid && loading),
      .r_data       (m_ddr_r_data),
      .fill_valid   (load_fill_valid),
      .fill_ready   (load_fill_ready),
      .fill_page    (load_fill_page),
      .fill_count   (load_fill_count),
      .fill_done    (rpl_fill_done),
      .probe_used   (extent_used_reg[load_op_extent]),
      .mark_valid   (load_mark_valid),
      .mark_group   (load_mark_group),
      .mark_room    (mark_room)
  );

  bft_jrnl_rpl_walk u_rpl_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .reg_geom_pages (reg_geom_pages),
      .reg_ckpt_base  (reg_ckpt_base),
      .start          (walk_start),
      .start_pua      (search_root[127:96]),
      .start_seq      (search_root[159:128]),
      .start_record   (search_root[191:160]),
      .done           (walk_done),
      .units_applied  (walk_units),
      .records_applied(walk_records),
      .op_valid       (walk_op_valid),
      .op_ready       (walk_op_ready),
      .op_pua         (walk_op_pua),
      .op_ref         (walk_op_ref),
      .op_tag         (walk_op_tag),
      .st_valid       (rpl_st_valid && walking),
      .st_tag         (jst_opid[5:0]),
      .st_status      (jst_status),
      .ar_valid       (walk_ar_valid),
      .ar_ready       (walk_ar_ready),
      .ar_addr        (walk_ar_addr),
      .ar_len         (walk_ar_len),
      .r_valid        (m_ddr_r_valid && walking),
      .r_data         (m_ddr_r_data),
      .map_valid      (walk_map_valid),
      .map_ready      (walk_map_ready),
      .map_op         (walk_map_op),
      .map_gmi        (walk_map_gmi),
      .map_value      (walk_map_value),
      .mark_valid     (walk_mark_valid),
      .mark_group     (walk_mark_group),
      .mark_room      (mark_room),
      .crep_valid     (crep_valid),
      .crep_ready     (crep_ready),
      .crep_data      (crep_data),
      .sbrec_valid    (walk_sbrec_valid),
      .sbrec_ready    (walk_sbrec_ready),
      .sbrec_data     (walk_sbrec_data)
  );

  bft_jrnl_rpl_snap u_rpl_snap (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ckpt_base(reg_ckpt_base),
      .load_start(snap_start),
      .sbt_pua0(search_root[351:320]),
      .sbt_pua1(search_root[383:352]),
      .cfg_pua0(search_root[415:384]),
      .cfg_pua1(search_root[447:416]),
      .load_done(snap_done),
      .failed(snap_failed),
      .cld_start(cld_start),
      .cld_over(cld_over),
      .used_valid(used_valid),
      .used_extent(used_extent),
      .mark_full     (extent_used_reg[cld_addr[10:0] - 11'd32] ||
                      extent_content_reg[cld_addr[10:0] - 11'd32]),
      .sweep_start(sweep_start),
      .sweep_done(sweep_done),
      .op_valid(snap_op_valid),
      .op_ready(snap_op_ready),
      .op_pua(snap_op_pua),
      .op_ref(snap_op_ref),
      .st_valid(rpl_st_valid && snapping),
      .st_status(jst_status),
      .ar_valid(snap_ar_valid),
      .ar_ready(snap_ar_ready),
      .ar_addr(snap_ar_addr),
      .ar_len(snap_ar_len),
      .r_valid(m_ddr_r_valid && snapping),
      .r_data(m_ddr_r_data),
      .sbrec_valid(walk_sbrec_valid),
      .sbrec_ready(walk_sbrec_ready),
      .sbrec_data(walk_sbrec_data),
      .cld_valid(cld_valid),
      .cld_ready(cld_ready),
      .cld_addr(cld_addr),
      .cld_data(cld_data),
      .cld_epoch(cld_epoch),
      .cld_done(cld_done),
      .sld_valid(sld_valid),
      .sld_ready(sld_ready),
      .sld_sb(sld_sb),
      .sld_state(sld_state),
      .sld_ecount(sld_ecount),
      .sld_unclean(sld_unclean),
      .sld_sum_ok(sld_sum_ok),
      .sld_sum_pua(sld_sum_pua),
      .cnt_valid(scan_cnt_valid),
      .cnt_ready(scan_cnt_ready),
      .cnt_sb(scan_cnt_sb),
      .cnt_add(scan_cnt_add),
      .rcnt_valid(rcnt_valid),
      .rcnt_ready(rcnt_ready),
      .rcnt_sb(rcnt_sb),
      .rcnt_add(rcnt_add)
  );

  // Extents that a namespace of the config snapshot uses: the load fills them
  // even without a directory unit.
  always @(posedge clk) begin
    if (!rst_n || search_start) extent_used_reg <= 2048'd0;
    else if (used_valid) extent_used_reg[used_extent] <= 1'b1;
  end

  // Extents with NAND entries after the walk: a directory unit, or a map set.
  // The count rebuild reads only these.
  always @(posedge clk) begin
    if (!rst_n || search_start) begin
      extent_content_reg <= 2048'd0;
    end else begin
      if (loading && load_op_valid && load_op_ready && load_op_dir)
        extent_content_reg[load_op_extent] <= 1'b1;
      if (walk_map_valid && walk_map_ready && walk_map_op == `BFT_MOP_RAW_WRITE)
        extent_content_reg[walk_map_gmi[30:20]] <= 1'b1;
    end
  end

  bft_jrnl_rpl_scan u_rpl_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_l2p_base  (reg_l2p_base),
      .start         (scan_start),
      .extents       (search_root[235:224]),
      .probe_extent  (probe_extent),
      .probe_content (extent_content_reg[probe_extent]),
      .done          (scan_done),
      .row_valid     (peek_valid),
      .row_ready     (peek_ready),
      .row_index     (peek_row),
      .row_data_valid(peek_data_valid),
      .row_data      (peek_data),
      .ar_valid      (scan_ar_valid),
      .ar_ready      (scan_ar_ready),
      .ar_addr       (scan_ar_addr),
      .ar_len        (scan_ar_len),
      .r_valid       (m_ddr_r_valid && scanning),
      .r_data        (m_ddr_r_data),
      .rcnt_valid    (scan_cnt_valid),
      .rcnt_ready    (scan_cnt_ready),
      .rcnt_sb       (scan_cnt_sb),
      .rcnt_add      (scan_cnt_add)
  );

  // the superblock that the map/journal stream opens next, as last recorded
  reg       next_map_valid_reg;
  reg [9:0] next_map_sb_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      next_map_valid_reg <= 1'b0;
      next_map_sb_reg    <= 10'd0;
    end else if (arec_valid && arec_ready && !arec_data[63] &&
                 (arec_data[62:58] == `BFT_RT_NEXT_MAP_SB)) begin
      next_map_valid_reg <= 1'b1;
      next_map_sb_reg    <= arec_data[9:0];
    end
  end

  // DDR read errors during REPLAY fail it
  always @(posedge clk) begin
    if (!rst_n) read_error_reg <= 1'b0;
    else if (rpl_req_valid && rpl_req_ready) read_error_reg <= 1'b0;
    else if (m_ddr_r_valid && m_ddr_r_err) read_error_reg <= 1'b1;
  end

  // -------------------------------------------------------------------------
  // jop: REPLAY's reads while it runs, the rounds otherwise. Op id bit 12
  // marks a replay read, so its status never reaches the root logic.
  // -------------------------------------------------------------------------
  wire rpl_reads = searching || loading || snapping || walking;
  wire [`BFT_PUA_W-1:0] rpl_op_pua = searching ? srch_op_pua : loading ? load_op_pua :
                                     snapping ? snap_op_pua : walk_op_pua;
  wire [`BFT_HANDLE_W-1:0] rpl_op_ref = searching ? {4'd0, reg_ckpt_base + ROOT_STAGE_OFF} :
                                        loading ? load_op_ref : snapping ? snap_op_ref : walk_op_ref;
  wire rpl_op_valid = (searching && srch_op_valid) || (loading && load_op_valid) ||
                      (snapping && snap_op_valid) || (walking && walk_op_valid);

  assign jop_valid = rpl_reads ? rpl_op_valid : ck_jop_valid;
  assign jop_kind = rpl_reads ? `BFT_NK_READ : ck_jop_kind;
  assign jop_pua = rpl_reads ? rpl_op_pua : ck_jop_pua;
  assign jop_pmask = rpl_reads ? 4'b0001 : ck_jop_pmask;
  assign jop_ref = rpl_reads ? rpl_op_ref : ck_jop_ref;
  assign jop_opid      = rpl_reads ? {`BFT_OIC_JRNL, 1'b1, 6'd0, walking ? walk_op_tag : 6'd0} : ck_jop_opid;
  assign jop_urgent = !rpl_reads && ck_jop_urgent;
  assign srch_op_ready = searching && jop_ready;
  assign load_op_ready = loading && jop_ready;
  assign walk_op_ready = walking && jop_ready;
  assign snap_op_ready = snapping && jop_ready;
  assign ck_jop_ready = !rpl_reads && jop_ready;
  assign rpl_st_valid = jst_valid && jst_opid[12];
  assign ck_jst_valid = jst_valid && !jst_opid[12];
  assign jst_ready = ck_jst_ready;

  // DDR reads: one REPLAY phase at a time, or the marks of a full round,
  // which never runs during REPLAY
  assign m_ddr_ar_valid = (searching && srch_ar_valid) || (loading && load_ar_valid) ||
                          (snapping && snap_ar_valid) || (walking && walk_ar_valid) ||
                          (scanning && scan_ar_valid) || (full_busy && full_ar_valid);
  assign m_ddr_ar_addr  = searching ? srch_ar_addr : loading ? load_ar_addr :
                          snapping ? snap_ar_addr : walking ? walk_ar_addr :
                          scanning ? scan_ar_addr : full_ar_addr;
  assign m_ddr_ar_len   = searching ? srch_ar_len : loading ? load_ar_len :
                          snapping ? snap_ar_len : walking ? walk_ar_len :
                          scanning ? scan_ar_len : full_ar_len;
  assign full_ar_ready = full_busy && !replay_active && m_ddr_ar_ready;

  // full rounds: the retired candidates and, while a drain asks, its die
  assign root_avoid = root_retired |
                      ((wl_ckpt_req && (wl_ckpt_die < `BFT_DIE_W'd4)) ? (4'd1 << wl_ckpt_die[1:0]) : 4'd0);

  bft_jrnl_ckpt_full u_full (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_ckpt_base(reg_ckpt_base),
      .extents      (covered_extents),
      .start        (full_mark_start),
      .reclaim      (full_mark_reclaim),
      .target       (reclaim_sb),
      .done         (full_mark_done),
      .busy         (full_busy),
      .ar_valid     (full_ar_valid),
      .ar_ready     (full_ar_ready),
      .ar_addr      (full_ar_addr),
      .ar_len       (full_ar_len),
      .r_valid      (m_ddr_r_valid && full_busy && !replay_active),
      .r_data       (m_ddr_r_data),
      .mark_valid   (full_mark_valid),
      .mark_group   (full_mark_group),
      .mark_room    (mark_room),
      .mark_other   (mark_valid)
  );
  // closed map/journal superblocks waiting for a reclaim
  bft_jrnl_reclaim u_reclaim (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_mj_reclaim(reg_mj_reclaim),
      .clear         (rpl_req_valid && rpl_req_ready),
      .close_valid   (mjc_valid),
      .close_mj      (mjc_mj),
      .close_sb      (mjc_sb),
      .req           (reclaim_req),
      .target        (reclaim_sb),
      .walk_start    (full_mark_start && full_mark_reclaim),
      .walk_done     (full_mark_done && reclaim_walk),
      .rounds_wanted (reclaim_rounds),
      .round_begin   (round_begin),
      .round_end     (round_end),
      .round_ok      (round_ok),
      .rel_valid     (mjrel_valid),
      .rel_ready     (mjrel_ready),
      .rel_sb        (mjrel_sb),
      .waiting       (reclaim_waiting),
      .overflow      (reclaim_overflow)
  );

  assign snap_ar_ready   = snapping && m_ddr_ar_ready;
  assign scan_ar_ready   = scanning && m_ddr_ar_ready;
  assign srch_ar_ready   = searching && m_ddr_ar_ready;
  assign load_ar_ready   = loading && m_ddr_ar_ready;
  assign walk_ar_ready   = walking && m_ddr_ar_ready;

  // fills: the format's or the load's
  assign rpl_fill_valid  = fmt_fill_valid || load_fill_valid;
  assign rpl_fill_page   = load_fill_valid ? load_fill_page : fmt_fill_page;
  assign rpl_fill_count  = load_fill_valid ? load_fill_count : fmt_fill_count;
  assign fmt_fill_ready  = rpl_fill_ready && !load_fill_valid;
  assign load_fill_ready = rpl_fill_ready;

  bft_jrnl_ckpt u_ckpt (
      .clk(clk),
      .rst_n(rst_n),
      .reg_geom_dies(reg_geom_dies),
      .reg_geom_pages(reg_geom_pages),
      .reg_ckpt_base(reg_ckpt_base),
      .reg_ckpt_length(reg_ckpt_length),
      .covered_extents(covered_extents),
      .rpl_active(replay_active),
      .fmt_begin(fmt_begin),
      .clear_done(clear_done),
      .fmt_round(fmt_round),
      .resume(rebuild_round),
      .next_map_valid(next_map_valid_reg),
      .next_map_sb(next_map_sb_reg),
      .resume_die(search_die),
      .resume_seq(search_root[91:64]),
      .resume_next(search_next),
      .first_root_valid(first_root_valid),
      .first_root_status(first_root_status),
      .marks_settled(marks_settled),
      .peek_valid(peek_valid),
      .peek_ready(peek_ready),
      .peek_row(peek_row),
      .peek_data_valid(peek_data_valid),
      .peek_data(peek_data),
      .full_req(wl_ckpt_req),
      .root_avoid(root_avoid),
      .full_mark_start(full_mark_start),
      .full_mark_reclaim(full_mark_reclaim),
      .full_mark_done(full_mark_done),
      .full_done(wl_ckpt_done),
      .full_fail(wl_ckpt_fail),
      .reclaim_req(reclaim_req),
      .reclaim_rounds(reclaim_rounds),
      .reclaim_walk(reclaim_walk),
      .round_begin(round_begin),
      .round_end(round_end),
      .round_ok(round_ok),
      .ckpt_req_valid(ckpt_req_valid),
      .ckpt_req_ready(ckpt_req_ready),
      .ckpt_start_valid(ckpt_start_valid),
      .ckpt_start_count(ckpt_start_count),
      .ckpt_root_valid(ckpt_root_valid),
      .ckpt_root_info(ckpt_root_info),
      .ckrec_valid(ckrec_valid),
      .ckrec_ready(ckrec_ready),
      .ckrec_data(ckrec_data),
      .append_count(jrnl_append_count),
      .durable_count(jrnl_durable_count),
      .open_slot(open_slot),
      .open_seq(open_seq),
      .mark_valid       (loading ? load_mark_valid : walking ? walk_mark_valid :
                         (mark_valid || full_mark_valid)),
      .mark_group       (loading ? load_mark_group : walking ? walk_mark_group :
                         mark_valid ? mres_gmi[30:14] : full_mark_group),
      .mark_room(mark_room),
      .force_out(force_ckpt),
      .busy(ckpt_busy),
      .pad_request(ckpt_pad_request),
      .root_event(root_event),
      .map_valid(ck_map_valid),
      .map_ready(ck_map_ready),
      .map_op(ck_map_op),
      .map_gmi(ck_map_gmi),
      .map_value(ck_map_value),
      .map_expect(ck_map_expect),
      .map_ctx(ck_map_ctx),
      .mres_valid(mres_valid),
      .mres_client(mres_client),
      .mres_op(mres_op),
      .mres_gmi(mres_gmi),
      .jal_valid(c_jal_valid),
      .jal_ready(c_jal_ready),
      .jal_ref(c_jal_ref),
      .jal_id(c_jal_id),
      .jpos_valid(jpos_valid),
      .jpos_id(jpos_id),
      .jpos_pos(jpos_pos),
      .jpos_pua(jpos_pua),
      .mj_durable_pos(mj_durable_pos),
      .jop_valid(ck_jop_valid),
      .jop_ready(ck_jop_ready),
      .jop_kind(ck_jop_kind),
      .jop_pua(ck_jop_pua),
      .jop_pmask(ck_jop_pmask),
      .jop_ref(ck_jop_ref),
      .jop_opid(ck_jop_opid),
      .jop_urgent(ck_jop_urgent),
      .jst_valid(ck_jst_valid),
      .jst_ready(ck_jst_ready),
      .jst_opid(jst_opid),
      .jst_status(jst_status),
      .ssnap_valid(ssnap_valid),
      .ssnap_sb(ssnap_sb),
      .ssnap_done(ssnap_done),
      .ssnap_data(ssnap_data),
      .csnap_valid(csnap_valid),
      .csnap_addr(csnap_addr),
      .csnap_done(csnap_done),
      .csnap_data(csnap_data),
      .m_ddr_aw_valid(ck_aw_valid),
      .m_ddr_aw_ready(ck_aw_ready),
      .m_ddr_aw_addr(ck_aw_addr),
      .m_ddr_aw_len(ck_aw_len),
      .m_ddr_w_valid(ck_w_valid),
      .m_ddr_w_ready(ck_w_ready),
      .m_ddr_w_data(ck_w_data),
      .m_ddr_w_strb(ck_w_strb),
      .m_ddr_w_last(ck_w_last),
      .m_ddr_b_valid(ck_b_valid)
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
  // A round copies whole 16-page groups and the count rebuild reads them
  // whole, so a fill runs to the end of the group that holds its last page,
  // and pages past the namespace's end never reach NAND with what DDR held
  // at power-up. During REPLAY those pages hold what DDR held after the cut,
  // so a fill then runs to the end of the extent.
  wire [10:0] xfill_group_end = {xfill_end[10:4] + {6'd0, |xfill_end[3:0]}, 4'd0};
  wire [10:0] xfill_last = replay_busy ? 11'd1024 : xfill_group_end;
  wire [11:0] xfill_count = {1'b0, xfill_last - xfill_first};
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

  // the root search takes every read beat as it comes
  assign m_ddr_r_ready = rst_n;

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

  // DDR errors are fatal, as they are for the map cache
  always @(posedge clk) begin
    if (!rst_n) jrnl_fatal <= 1'b0;
    else if (m_ddr_b_valid && m_ddr_b_ready && m_ddr_b_err) jrnl_fatal <= 1'b1;
    else if (m_ddr_r_valid && m_ddr_r_ready && m_ddr_r_err) jrnl_fatal <= 1'b1;
  end

  // Inputs not used until the rebuild from a root is built.
  wire unused_inputs = &{1'b0, capacity_up[19:0], reg_geom_planes, mres_old, mres_ctx, mres_row, mres_row_mask,
                        take_cfg, take_any, in_use, tail_slot, issue_slot,
                        issued_in_use};

  // forced journal units and the tail of a checkpoint round both need their
  // partial map/journal group padded and issued
  assign mj_urgent = units_urgent || ckpt_pad_request;
  assign mj_pad = units_pad || ckpt_pad_request;

endmodule
