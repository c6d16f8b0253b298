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
    input wire [10:0] reg_geom_blocks,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] reg_l2p_base,
    input wire [27:0] reg_p2l_base,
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
    input  wire                 mjc_dead,
    input  wire [`BFT_SB_W-1:0] mjc_sb,
    output wire                 mjrel_valid,
    input  wire                 mjrel_ready,
    output wire [`BFT_SB_W-1:0] mjrel_sb,
    output wire                 mjrel_dead,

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
    input  wire [         31:0] ssnap_sum,
    output wire                 csnap_valid,
    output wire [         11:0] csnap_addr,
    input  wire                 csnap_done,
    input  wire [         63:0] csnap_data,

    // bad maps: checkpoint row reads, REPLAY row loads and walk marks
    output wire                     bsnap_valid,
    output wire [    `BFT_SB_W-1:0] bsnap_sb,
    input  wire                     bsnap_done,
    input  wire [`BFT_BADMAP_W-1:0] bsnap_map,
    output wire                     bld_valid,
    input  wire                     bld_ready,
    output wire [    `BFT_SB_W-1:0] bld_sb,
    output wire [`BFT_BADMAP_W-1:0] bld_map,
    output wire                     rmark_valid,
    input  wire                     rmark_ready,
    output wire [    `BFT_SB_W-1:0] rmark_sb,
    output wire [              7:0] rmark_index,

    // map page fills for bft_cfg
    input  wire                     xfill_valid,
    output wire                     xfill_ready,
    input  wire [`BFT_EXTENT_W-1:0] xfill_extent,
    input  wire [             10:0] xfill_first,
    input  wire [             10:0] xfill_end,
    output wire                     xfill_done,

    // summary rewrite of a failed summary for bft_alloc
    input  wire                     srw_valid,
    output wire                     srw_ready,
    input  wire [    `BFT_SB_W-1:0] srw_sb,
    input  wire [`BFT_HANDLE_W-1:0] srw_ref,
    output wire                     srw_done_valid,
    output wire [    `BFT_SB_W-1:0] srw_done_sb,
    output wire                     srw_done_ok,
    output wire [   `BFT_PUA_W-1:0] srw_done_pua,

    // summary address set, table entries on the snapshot data and the bad
    // map of a summary's holder
    output wire                     sset_valid,
    input  wire                     sset_ready,
    output wire [    `BFT_SB_W-1:0] sset_sb,
    output wire [   `BFT_PUA_W-1:0] sset_pua,
    output wire [`BFT_ECOUNT_W-1:0] sset_ecount,
    input  wire                     sset_done_valid,
    input  wire                     sset_done_ok,
    output wire                     jsnap_valid,
    output wire [    `BFT_SB_W-1:0] jsnap_sb,
    input  wire                     jsnap_done,
    output wire                     jbad_valid,
    output wire [    `BFT_SB_W-1:0] jbad_sb,
    input  wire                     jbad_done,
    input  wire [`BFT_BADMAP_W-1:0] jbad_map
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
  wire [               31:0] ring_durable_count;
  wire                       unit_retired;
  wire                       reach_hold;
  wire [               31:0] reach_hold_pos;
  wire                       reach_round;
  wire [               31:0] round_next;
  wire                       ckpt_formatted;
  wire [               31:0] root_round;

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

  wire [                1:0] search_die;
  wire [               47:0] search_next;
  wire                       rebuild_round;
  wire                       marks_settled;
  wire                       full_mark_start;
  wire                       full_mark_reclaim;
  wire                       reclaim_req;
  wire [      `BFT_SB_W-1:0] reclaim_sb;
  wire                       reclaim_rounds;
  wire                       reclaim_dead_wait;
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

  wire                       rpl_fill_valid;
  wire                       rpl_fill_ready;
  wire [               27:0] rpl_fill_page;
  wire [               11:0] rpl_fill_count;
  wire                       rpl_fill_done;

  wire                       rpl_reads;
  wire                       rpl_op_valid;
  wire [     `BFT_PUA_W-1:0] rpl_op_pua;
  wire [  `BFT_HANDLE_W-1:0] rpl_op_ref;
  wire [    `BFT_OPID_W-1:0] rpl_op_opid;
  wire                       rpl_ar_busy;
  wire                       rpl_ar_valid;
  wire [`BFT_DDR_ADDR_W-1:0] rpl_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] rpl_ar_len;
  wire                       rpl_mark_busy;
  wire                       rpl_mark_valid;
  wire [               16:0] rpl_mark_group;
  wire [               27:0] search_seq;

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

  // P2L rebuild of REPLAY
  wire                       p2l_aw_valid;
  wire                       p2l_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] p2l_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] p2l_aw_len;
  wire                       p2l_w_valid;
  wire                       p2l_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] p2l_w_data;
  wire [`BFT_DDR_STRB_W-1:0] p2l_w_strb;
  wire                       p2l_w_last;
  wire                       p2l_b_valid;

  // summary writer
  wire                       summary_start;
  wire                       summary_done;
  wire                       sumw_busy;
  wire                       seq_busy;
  wire                       swrec_valid;
  wire                       swrec_ready;
  wire [     `BFT_REC_W-1:0] swrec_data;
  wire                       side_valid;
  wire                       side_ready;
  wire [     `BFT_REC_W-1:0] side_data;
  wire                       sw_jal_want;
  wire                       sw_jal_valid;
  wire                       sw_jal_ready;
  wire [  `BFT_HANDLE_W-1:0] sw_jal_ref;
  wire [                7:0] sw_jal_id;
  wire                       sw_pad;
  wire                       sw_rd_valid;
  wire                       sw_rd_ready;
  wire [     `BFT_PUA_W-1:0] sw_rd_pua;
  wire [  `BFT_HANDLE_W-1:0] sw_rd_ref;
  wire [    `BFT_OPID_W-1:0] sw_rd_opid;
  wire                       sw_ev_write;
  wire                       sw_ev_retry;
  wire                       reclaim_copy_valid;
  wire                       reclaim_copy_done;
  wire                       drain_copied;
  wire                       rbl_valid;
  wire                       rbl_ready;
  wire [      `BFT_SB_W-1:0] rbl_sb;
  wire [  `BFT_HANDLE_W-1:0] rbl_ref;
  wire [  `BFT_ECOUNT_W-1:0] rbl_ecount;
  wire                       rbl_last;
  wire                       rbl_none;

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
      .srec_valid      (side_valid),
      .srec_ready      (side_ready),
      .srec_data       (side_data),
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
      .reach_hold      (reach_hold),
      .reach_hold_pos  (reach_hold_pos),
      .retired         (unit_retired),
      .durable_count   (ring_durable_count),
      .reach_count     (jrnl_durable_count),
      .in_use          (in_use),
      .tail_slot       (tail_slot),
      .issue_slot      (issue_slot),
      .issued_in_use   (issued_in_use)
  );

  bft_jrnl_restore u_restore (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_geom_dies    (reg_geom_dies),
      .reg_geom_planes  (reg_geom_planes),
      .reg_geom_pages   (reg_geom_pages),
      .reg_geom_blocks  (reg_geom_blocks),
      .reg_l2p_base     (reg_l2p_base),
      .reg_ckpt_base    (reg_ckpt_base),
      .reg_p2l_base     (reg_p2l_base),
      .covered_extents  (covered_extents),
      .rpl_req_valid    (rpl_req_valid),
      .rpl_req_ready    (rpl_req_ready),
      .rpl_done_valid   (rpl_done_valid),
      .rpl_done_status  (rpl_done_status),
      .rpl_done_info    (rpl_done_info),
      .journal_idle     (collect_idle && ring_idle && !ckpt_busy && !cfgrec_valid && !seq_busy &&
                         !sumw_busy),
      .replay_busy      (replay_busy),
      .replay_active    (replay_active),
      .jreset           (jreset),
      .fmt_begin        (fmt_begin),
      .clear_done       (clear_done),
      .fmt_round        (fmt_round),
      .rebuild_round    (rebuild_round),
      .summary_start    (summary_start),
      .summary_done     (summary_done),
      .first_root_valid (first_root_valid),
      .first_root_status(first_root_status),
      .marks_settled    (marks_settled),
      .search_die       (search_die),
      .search_seq       (search_seq),
      .search_next      (search_next),
      .rpl_mark_busy    (rpl_mark_busy),
      .rpl_mark_valid   (rpl_mark_valid),
      .rpl_mark_group   (rpl_mark_group),
      .mark_room        (mark_room),
      .peek_ready       (peek_ready),
      .peek_valid       (peek_valid),
      .peek_row         (peek_row),
      .peek_data_valid  (peek_data_valid),
      .peek_data        (peek_data),
      .fmt_start        (fmt_start),
      .fmt_done         (fmt_done),
      .rpl_map_valid    (rpl_map_valid),
      .rpl_map_ready    (rpl_map_ready),
      .rpl_map_op       (rpl_map_op),
      .rpl_map_gmi      (rpl_map_gmi),
      .rpl_map_value    (rpl_map_value),
      .rpl_map_expect   (rpl_map_expect),
      .rpl_map_ctx      (rpl_map_ctx),
      .mres_valid       (mres_valid),
      .mres_client      (mres_client),
      .mres_op          (mres_op),
      .rpl_fill_valid   (rpl_fill_valid),
      .rpl_fill_ready   (rpl_fill_ready),
      .rpl_fill_page    (rpl_fill_page),
      .rpl_fill_count   (rpl_fill_count),
      .rpl_fill_done    (rpl_fill_done),
      .rpl_reads        (rpl_reads),
      .rpl_op_valid     (rpl_op_valid),
      .rpl_op_pua       (rpl_op_pua),
      .rpl_op_ref       (rpl_op_ref),
      .rpl_op_opid      (rpl_op_opid),
      .jop_ready        (jop_ready),
      .jst_valid        (jst_valid),
      .jst_opid         (jst_opid),
      .jst_status       (jst_status),
      .rpl_ar_busy      (rpl_ar_busy),
      .rpl_ar_valid     (rpl_ar_valid),
      .rpl_ar_addr      (rpl_ar_addr),
      .rpl_ar_len       (rpl_ar_len),
      .m_ddr_ar_ready   (m_ddr_ar_ready),
      .m_ddr_r_valid    (m_ddr_r_valid),
      .m_ddr_r_data     (m_ddr_r_data),
      .m_ddr_r_last     (m_ddr_r_last),
      .m_ddr_r_err      (m_ddr_r_err),
      .cld_valid        (cld_valid),
      .cld_ready        (cld_ready),
      .cld_addr         (cld_addr),
      .cld_data         (cld_data),
      .cld_epoch        (cld_epoch),
      .cld_done         (cld_done),
      .crep_valid       (crep_valid),
      .crep_ready       (crep_ready),
      .crep_data        (crep_data),
      .sld_valid        (sld_valid),
      .sld_ready        (sld_ready),
      .sld_sb           (sld_sb),
      .sld_state        (sld_state),
      .sld_ecount       (sld_ecount),
      .sld_unclean      (sld_unclean),
      .sld_sum_ok       (sld_sum_ok),
      .sld_sum_pua      (sld_sum_pua),
      .rcnt_valid       (rcnt_valid),
      .rcnt_ready       (rcnt_ready),
      .rcnt_sb          (rcnt_sb),
      .rcnt_add         (rcnt_add),
      .p2l_aw_valid     (p2l_aw_valid),
      .p2l_aw_ready     (p2l_aw_ready),
      .p2l_aw_addr      (p2l_aw_addr),
      .p2l_aw_len       (p2l_aw_len),
      .p2l_w_valid      (p2l_w_valid),
      .p2l_w_ready      (p2l_w_ready),
      .p2l_w_data       (p2l_w_data),
      .p2l_w_strb       (p2l_w_strb),
      .p2l_w_last       (p2l_w_last),
      .p2l_b_valid      (p2l_b_valid),
      .rbl_valid        (rbl_valid),
      .rbl_ready        (rbl_ready),
      .rbl_sb           (rbl_sb),
      .rbl_ref          (rbl_ref),
      .rbl_ecount       (rbl_ecount),
      .rbl_last         (rbl_last),
      .rbl_none         (rbl_none),
      .bld_valid        (bld_valid),
      .bld_ready        (bld_ready),
      .bld_sb           (bld_sb),
      .bld_map          (bld_map),
      .rmark_valid      (rmark_valid),
      .rmark_ready      (rmark_ready),
      .rmark_sb         (rmark_sb),
      .rmark_index      (rmark_index)
  );


  // the superblock that the map/journal stream opens next, as last recorded
  wire next_map_take = arec_valid && arec_ready && !arec_data[63] &&
      (arec_data[62:58] == `BFT_RT_NEXT_MAP_SB);

  reg next_map_valid_reg;
  reg [9:0] next_map_sb_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      next_map_valid_reg <= 1'b0;
      next_map_sb_reg    <= 10'd0;
    end else if (next_map_take) begin
      next_map_valid_reg <= 1'b1;
      next_map_sb_reg    <= arec_data[9:0];
    end
  end

  // reach of the replay walk, and the hold of the durable count that FLUSH sees
  bft_jrnl_reach #(
      .RING_W(RING_W)
  ) u_reach (
      .clk         (clk),
      .rst_n       (rst_n),
      .jreset      (jreset),
      .formatted   (ckpt_formatted),
      .jpos_valid  (jpos_valid),
      .jpos_id     (jpos_id),
      .jpos_pos    (jpos_pos),
      .jpos_pua    (jpos_pua),
      .name_valid  (next_map_take),
      .name_sb     (arec_data[9:0]),
      .name_slot   (open_slot),
      .retire_valid(unit_retired),
      .retire_slot (tail_slot),
      .round_next  (round_next),
      .root_valid  (root_event),
      .root_round  (root_round),
      .hold        (reach_hold),
      .hold_pos    (reach_hold_pos),
      .round_want  (reach_round)
  );

  // -------------------------------------------------------------------------
  // jop: REPLAY's reads while it runs, the rounds otherwise
  // -------------------------------------------------------------------------
  // The summary writer's reads share the port with the rounds: an offer that
  // was not taken keeps the port, and the rounds go first otherwise.
  reg  jop_lock_reg;
  reg  jop_sw_reg;
  wire jop_sw = jop_lock_reg ? jop_sw_reg : !ck_jop_valid;
  wire sw_reads = !rpl_reads && jop_sw;

  assign jop_valid    = rpl_reads ? rpl_op_valid : jop_sw ? sw_rd_valid : ck_jop_valid;
  assign jop_kind     = (rpl_reads || jop_sw) ? `BFT_NK_READ : ck_jop_kind;
  assign jop_pua      = rpl_reads ? rpl_op_pua : jop_sw ? sw_rd_pua : ck_jop_pua;
  assign jop_pmask    = (rpl_reads || jop_sw) ? 4'b0001 : ck_jop_pmask;
  assign jop_ref      = rpl_reads ? rpl_op_ref : jop_sw ? sw_rd_ref : ck_jop_ref;
  assign jop_opid     = rpl_reads ? rpl_op_opid : jop_sw ? sw_rd_opid : ck_jop_opid;
  assign jop_urgent   = !rpl_reads && !jop_sw && ck_jop_urgent;
  assign ck_jop_ready = !rpl_reads && !jop_sw && jop_ready;
  assign sw_rd_ready  = sw_reads && jop_ready;
  // op id bit 11 marks a summary read
  assign ck_jst_valid = jst_valid && !jst_opid[12] && !jst_opid[11];
  assign jst_ready    = ck_jst_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      jop_lock_reg <= 1'b0;
      jop_sw_reg   <= 1'b0;
    end else begin
      jop_lock_reg <= !rpl_reads && jop_valid && !jop_ready;
      jop_sw_reg   <= jop_sw;
    end
  end

  // DDR reads: one REPLAY phase at a time, or the marks of a full round,
  // which never runs during REPLAY
  assign m_ddr_ar_valid = rpl_ar_valid || (full_busy && full_ar_valid);
  assign m_ddr_ar_addr  = rpl_ar_busy ? rpl_ar_addr : full_ar_addr;
  assign m_ddr_ar_len   = rpl_ar_busy ? rpl_ar_len : full_ar_len;
  assign full_ar_ready  = full_busy && !replay_active && m_ddr_ar_ready;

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
      .close_dead    (mjc_dead),
      .close_sb      (mjc_sb),
      .copy_valid    (reclaim_copy_valid),
      .copy_done     (reclaim_copy_done),
      .req           (reclaim_req),
      .target        (reclaim_sb),
      .walk_start    (full_mark_start && full_mark_reclaim),
      .walk_done     (full_mark_done && reclaim_walk),
      .rounds_wanted (reclaim_rounds),
      .dead_wait     (reclaim_dead_wait),
      .round_begin   (round_begin),
      .round_end     (round_end),
      .round_ok      (round_ok),
      .rel_valid     (mjrel_valid),
      .rel_ready     (mjrel_ready),
      .rel_sb        (mjrel_sb),
      .rel_dead      (mjrel_dead),
      .waiting       (reclaim_waiting),
      .overflow      (reclaim_overflow)
  );

  bft_jrnl_ckpt u_ckpt (
      .clk(clk),
      .rst_n(rst_n),
      .reg_geom_dies(reg_geom_dies),
      .reg_geom_blocks(reg_geom_blocks),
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
      .resume_seq(search_seq),
      .resume_next(search_next),
      .first_root_valid(first_root_valid),
      .first_root_status(first_root_status),
      .marks_settled(marks_settled),
      .peek_valid(peek_valid),
      .peek_ready(peek_ready),
      .peek_row(peek_row),
      .peek_data_valid(peek_data_valid),
      .peek_data(peek_data),
      .full_req(wl_ckpt_req && drain_copied),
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
      .durable_count(ring_durable_count),
      .reach_count(jrnl_durable_count),
      .reach_round(reach_round && !reclaim_dead_wait),
      .reach_hold(reach_hold),
      .round_next(round_next),
      .formatted(ckpt_formatted),
      .root_round(root_round),
      .open_slot(open_slot),
      .open_seq(open_seq),
      .mark_valid       (rpl_mark_busy ? rpl_mark_valid : (mark_valid || full_mark_valid)),
      .mark_group       (rpl_mark_busy ? rpl_mark_group :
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
      .ssnap_sum(ssnap_sum),
      .bsnap_valid(bsnap_valid),
      .bsnap_sb(bsnap_sb),
      .bsnap_done(bsnap_done),
      .bsnap_map(bsnap_map),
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
  // jal: journal units first, an offer is held until taken. A summary run
  // takes the port once no offer is pending and keeps it to its last unit,
  // so its units take consecutive positions.
  // -------------------------------------------------------------------------
  reg  jal_lock_reg;
  reg  jal_owner_reg;
  reg  jal_sw_reg;
  wire jal_owner = jal_lock_reg ? jal_owner_reg : !u_jal_valid;

  assign jal_valid    = jal_sw_reg ? sw_jal_valid : jal_owner ? c_jal_valid : u_jal_valid;
  assign jal_ref      = jal_sw_reg ? sw_jal_ref : jal_owner ? c_jal_ref : u_jal_ref;
  assign jal_id       = jal_sw_reg ? sw_jal_id : jal_owner ? c_jal_id : u_jal_id;
  assign jal_urgent   = !jal_sw_reg && !jal_owner && u_jal_urgent;
  assign u_jal_ready  = jal_ready && !jal_sw_reg && !jal_owner;
  assign c_jal_ready  = jal_ready && !jal_sw_reg && jal_owner;
  assign sw_jal_ready = jal_ready && jal_sw_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      jal_lock_reg  <= 1'b0;
      jal_owner_reg <= 1'b0;
      jal_sw_reg    <= 1'b0;
    end else begin
      jal_lock_reg  <= !jal_sw_reg && jal_valid && !jal_ready;
      jal_owner_reg <= jal_owner;
      if (!jal_sw_reg) jal_sw_reg <= sw_jal_want && !(jal_valid && !jal_ready);
      else jal_sw_reg <= sw_jal_want;
    end
  end

  // -------------------------------------------------------------------------
  // DDR writes
  // -------------------------------------------------------------------------
  bft_jrnl_ddr_wr u_ddr_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .col_aw_valid  (col_aw_valid),
      .col_aw_ready  (col_aw_ready),
      .col_aw_addr   (col_aw_addr),
      .col_aw_len    (col_aw_len),
      .col_w_valid   (col_w_valid),
      .col_w_ready   (col_w_ready),
      .col_w_data    (col_w_data),
      .col_w_strb    (col_w_strb),
      .col_w_last    (col_w_last),
      .col_b_valid   (col_b_valid),
      .col_b_ready   (col_b_ready),
      .ck_aw_valid   (ck_aw_valid),
      .ck_aw_ready   (ck_aw_ready),
      .ck_aw_addr    (ck_aw_addr),
      .ck_aw_len     (ck_aw_len),
      .ck_w_valid    (ck_w_valid),
      .ck_w_ready    (ck_w_ready),
      .ck_w_data     (ck_w_data),
      .ck_w_strb     (ck_w_strb),
      .ck_w_last     (ck_w_last),
      .ck_b_valid    (ck_b_valid),
      .fill_aw_valid (fill_aw_valid),
      .fill_aw_ready (fill_aw_ready),
      .fill_aw_addr  (fill_aw_addr),
      .fill_aw_len   (fill_aw_len),
      .fill_w_valid  (fill_w_valid),
      .fill_w_ready  (fill_w_ready),
      .fill_w_data   (fill_w_data),
      .fill_w_strb   (fill_w_strb),
      .fill_w_last   (fill_w_last),
      .fill_b_valid  (fill_b_valid),
      .p2l_aw_valid  (p2l_aw_valid),
      .p2l_aw_ready  (p2l_aw_ready),
      .p2l_aw_addr   (p2l_aw_addr),
      .p2l_aw_len    (p2l_aw_len),
      .p2l_w_valid   (p2l_w_valid),
      .p2l_w_ready   (p2l_w_ready),
      .p2l_w_data    (p2l_w_data),
      .p2l_w_strb    (p2l_w_strb),
      .p2l_w_last    (p2l_w_last),
      .p2l_b_valid   (p2l_b_valid),
      .m_ddr_aw_valid(m_ddr_aw_valid),
      .m_ddr_aw_ready(m_ddr_aw_ready),
      .m_ddr_aw_addr (m_ddr_aw_addr),
      .m_ddr_aw_len  (m_ddr_aw_len),
      .m_ddr_w_valid (m_ddr_w_valid),
      .m_ddr_w_ready (m_ddr_w_ready),
      .m_ddr_w_data  (m_ddr_w_data),
      .m_ddr_w_strb  (m_ddr_w_strb),
      .m_ddr_w_last  (m_ddr_w_last),
      .m_ddr_b_valid (m_ddr_b_valid),
      .m_ddr_b_ready (m_ddr_b_ready)
  );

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
      events_reg[`BFT_JEV_SUMMARY]     <= sw_ev_write;
      events_reg[`BFT_JEV_SUMMARY_RETRY] <= sw_ev_retry;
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
  // and a summary run, once placed, needs its group issued, while no pad may
  // fall inside the run
  assign mj_urgent = units_urgent || ckpt_pad_request || sw_pad;
  assign mj_pad = ((units_pad || ckpt_pad_request) && !jal_sw_reg) || sw_pad;

  // -------------------------------------------------------------------------
  // Summary rewrites
  // -------------------------------------------------------------------------
  // side records: bft_sbt's first, then the SUMMARY_SET records
  assign side_valid  = srec_valid || swrec_valid;
  assign side_data   = srec_valid ? srec_data : swrec_data;
  assign srec_ready  = side_ready;
  assign swrec_ready = side_ready && !srec_valid;


  wire                     wr_valid;
  wire                     wr_ready;
  wire [    `BFT_SB_W-1:0] wr_sb;
  wire [`BFT_ECOUNT_W-1:0] wr_ecount;
  wire                     wr_nand;
  wire [   `BFT_PUA_W-1:0] wr_addr;
  wire                     wr_return;
  wire                     wr_filter;
  wire [   `BFT_DIE_W-1:0] wr_die;
  wire                     wr_done_valid;
  wire                     wr_done_ok;
  wire [   `BFT_PUA_W-1:0] wr_done_pua;

  bft_jrnl_sumw_seq u_sumw_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_blocks(reg_geom_blocks),
      .srw_valid     (srw_valid),
      .srw_ready     (srw_ready),
      .srw_sb        (srw_sb),
      .srw_ref       (srw_ref),
      .srw_done_valid(srw_done_valid),
      .srw_done_sb   (srw_done_sb),
      .srw_done_ok   (srw_done_ok),
      .srw_done_pua  (srw_done_pua),
      .rpl_start     (summary_start),
      .rpl_done      (summary_done),
      .drain_req     (wl_ckpt_req),
      .drain_die     (wl_ckpt_die),
      .drain_copied  (drain_copied),
      .reclaim_valid (reclaim_copy_valid && !replay_active),
      .reclaim_sb    (reclaim_sb),
      .reclaim_done  (reclaim_copy_done),
      .rbl_valid     (rbl_valid),
      .rbl_ready     (rbl_ready),
      .rbl_sb        (rbl_sb),
      .rbl_ref       (rbl_ref),
      .rbl_ecount    (rbl_ecount),
      .rbl_last      (rbl_last),
      .rbl_none      (rbl_none),
      .snap_valid    (jsnap_valid),
      .snap_sb       (jsnap_sb),
      .snap_done     (jsnap_done),
      .snap_data     (ssnap_data),
      .snap_sum      (ssnap_sum),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_sb         (wr_sb),
      .wr_ecount     (wr_ecount),
      .wr_nand       (wr_nand),
      .wr_addr       (wr_addr),
      .wr_return     (wr_return),
      .wr_filter     (wr_filter),
      .wr_die        (wr_die),
      .wr_done_valid (wr_done_valid),
      .wr_done_ok    (wr_done_ok),
      .wr_done_pua   (wr_done_pua),
      .busy          (seq_busy)
  );

  bft_jrnl_sumw u_sumw (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .reg_geom_pages (reg_geom_pages),
      .reg_p2l_base   (reg_p2l_base),
      .req_valid      (wr_valid),
      .req_ready      (wr_ready),
      .req_sb         (wr_sb),
      .req_ecount     (wr_ecount),
      .req_nand       (wr_nand),
      .req_addr       (wr_addr),
      .req_return     (wr_return),
      .req_filter     (wr_filter),
      .req_die        (wr_die),
      .done_valid     (wr_done_valid),
      .done_ok        (wr_done_ok),
      .done_pua       (wr_done_pua),
      .jbad_valid     (jbad_valid),
      .jbad_sb        (jbad_sb),
      .jbad_done      (jbad_done),
      .jbad_map       (jbad_map),
      .rd_valid       (sw_rd_valid),
      .rd_ready       (sw_rd_ready),
      .rd_pua         (sw_rd_pua),
      .rd_ref         (sw_rd_ref),
      .rd_opid        (sw_rd_opid),
      .st_valid       (jst_valid && !jst_opid[12] && jst_opid[11]),
      .st_status      (jst_status),
      .jal_want       (sw_jal_want),
      .jal_valid      (sw_jal_valid),
      .jal_ready      (sw_jal_ready),
      .jal_ref        (sw_jal_ref),
      .jal_id         (sw_jal_id),
      .pad            (sw_pad),
      .jpos_valid     (jpos_valid),
      .jpos_id        (jpos_id),
      .jpos_pos       (jpos_pos),
      .jpos_pua       (jpos_pua),
      .mj_durable_pos (mj_durable_pos),
      .sset_valid     (sset_valid),
      .sset_ready     (sset_ready),
      .sset_sb        (sset_sb),
      .sset_pua       (sset_pua),
      .sset_ecount    (sset_ecount),
      .sset_done_valid(sset_done_valid),
      .sset_done_ok   (sset_done_ok),
      .rec_valid      (swrec_valid),
      .rec_ready      (swrec_ready),
      .rec_data       (swrec_data),
      .ev_write       (sw_ev_write),
      .ev_retry       (sw_ev_retry),
      .busy           (sumw_busy)
  );

endmodule
