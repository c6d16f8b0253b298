// Journal REPLAY path: the replay sequencer with its root search, checkpoint load, journal walk,
// snapshot load, count scan and P2L rebuild. The phases run one at a time, each with its own NAND reads on jop
// and DDR reads, so the two ports are steered by the phase that runs.
`include "bft_defs.vh"

module bft_jrnl_restore (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [                6:0] reg_geom_dies,
    input  wire [                2:0] reg_geom_planes,
    input  wire [               11:0] reg_geom_pages,
    input  wire [               10:0] reg_geom_blocks,
    input  wire [               27:0] reg_l2p_base,
    input  wire [               27:0] reg_ckpt_base,
    input  wire [               27:0] reg_p2l_base,
    input  wire [               11:0] covered_extents,

    // config unit
    input  wire                       rpl_req_valid,
    output wire                       rpl_req_ready,
    output wire                       rpl_done_valid,
    output wire [                3:0] rpl_done_status,
    output wire [               31:0] rpl_done_info,

    // journal and checkpoint
    input  wire                       journal_idle,
    output wire                       replay_busy,
    output wire                       replay_active,
    output wire                       jreset,
    output wire                       fmt_begin,
    input  wire                       clear_done,
    output wire                       fmt_round,
    output wire                       rebuild_round,
    output wire                       summary_start,
    input  wire                       summary_done,
    input  wire                       first_root_valid,
    input  wire [                3:0] first_root_status,
    input  wire                       marks_settled,
    output wire [                1:0] search_die,
    output wire [               27:0] search_seq,
    output wire [               47:0] search_next,
    output wire                       rpl_mark_busy,
    output wire                       rpl_mark_valid,
    output wire [               16:0] rpl_mark_group,
    input  wire                       mark_room,
    input  wire                       peek_ready,
    output wire                       peek_valid,
    output wire [               10:0] peek_row,
    input  wire                       peek_data_valid,
    input  wire [               63:0] peek_data,

    // superblock table format
    output wire                       fmt_start,
    input  wire                       fmt_done,

    // map operations and results
    output wire                       rpl_map_valid,
    input  wire                       rpl_map_ready,
    output wire [     `BFT_MOP_W-1:0] rpl_map_op,
    output wire [     `BFT_GMI_W-1:0] rpl_map_gmi,
    output wire [     `BFT_PUA_W-1:0] rpl_map_value,
    output wire [     `BFT_PUA_W-1:0] rpl_map_expect,
    output wire [    `BFT_MCTX_W-1:0] rpl_map_ctx,
    input  wire                       mres_valid,
    input  wire [     `BFT_MCL_W-1:0] mres_client,
    input  wire [     `BFT_MOP_W-1:0] mres_op,

    // fills: the format's or the load's
    output wire                       rpl_fill_valid,
    input  wire                       rpl_fill_ready,
    output wire [               27:0] rpl_fill_page,
    output wire [               11:0] rpl_fill_count,
    input  wire                       rpl_fill_done,

    // NAND reads
    output wire                       rpl_reads,
    output wire                       rpl_op_valid,
    output wire [     `BFT_PUA_W-1:0] rpl_op_pua,
    output wire [  `BFT_HANDLE_W-1:0] rpl_op_ref,
    output wire [    `BFT_OPID_W-1:0] rpl_op_opid,
    input  wire                       jop_ready,
    input  wire                       jst_valid,
    input  wire [    `BFT_OPID_W-1:0] jst_opid,
    input  wire [                3:0] jst_status,

    // DDR reads
    output wire                       rpl_ar_busy,
    output wire                       rpl_ar_valid,
    output wire [`BFT_DDR_ADDR_W-1:0] rpl_ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] rpl_ar_len,
    input  wire                       m_ddr_ar_ready,
    input  wire                       m_ddr_r_valid,
    input  wire [`BFT_DDR_DATA_W-1:0] m_ddr_r_data,
    input  wire                       m_ddr_r_last,
    input  wire                       m_ddr_r_err,

    // loads to bft_cfg and bft_sbt
    output wire                       cld_valid,
    input  wire                       cld_ready,
    output wire [               11:0] cld_addr,
    output wire [               63:0] cld_data,
    output wire [                7:0] cld_epoch,
    input  wire                       cld_done,
    output wire                       crep_valid,
    input  wire                       crep_ready,
    output wire [     `BFT_REC_W-1:0] crep_data,
    output wire                       sld_valid,
    input  wire                       sld_ready,
    output wire [      `BFT_SB_W-1:0] sld_sb,
    output wire [                3:0] sld_state,
    output wire [  `BFT_ECOUNT_W-1:0] sld_ecount,
    output wire                       sld_unclean,
    output wire                       sld_sum_ok,
    output wire [     `BFT_PUA_W-1:0] sld_sum_pua,
    output wire                       rcnt_valid,
    input  wire                       rcnt_ready,
    output wire [      `BFT_SB_W-1:0] rcnt_sb,
    output wire [  `BFT_VCOUNT_W-1:0] rcnt_add,

    // P2L rebuild: area writes and the rebuilt superblocks
    output wire                       p2l_aw_valid,
    input  wire                       p2l_aw_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] p2l_aw_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] p2l_aw_len,
    output wire                       p2l_w_valid,
    input  wire                       p2l_w_ready,
    output wire [`BFT_DDR_DATA_W-1:0] p2l_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] p2l_w_strb,
    output wire                       p2l_w_last,
    input  wire                       p2l_b_valid,
    output wire                       rbl_valid,
    input  wire                       rbl_ready,
    output wire [      `BFT_SB_W-1:0] rbl_sb,
    output wire [  `BFT_HANDLE_W-1:0] rbl_ref,
    output wire [  `BFT_ECOUNT_W-1:0] rbl_ecount,
    output wire                       rbl_last,
    output wire                       rbl_none,
    output wire                       bld_valid,
    input  wire                       bld_ready,
    output wire [      `BFT_SB_W-1:0] bld_sb,
    output wire [  `BFT_BADMAP_W-1:0] bld_map,
    output wire                       rmark_valid,
    input  wire                       rmark_ready,
    output wire [      `BFT_SB_W-1:0] rmark_sb,
    output wire [                7:0] rmark_index
);

  localparam [27:0] ROOT_STAGE_OFF = 28'd68;

  wire                       searching;
  wire                       loading;
  wire                       walking;
  wire                       snapping;
  wire                       scanning;
  wire                       search_start;
  wire                       search_done;
  wire                       search_found;
  wire                       search_error;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               11:0] search_page;
  wire [              767:0] search_root;
  wire [               31:0] walk_units;
  wire [               31:0] walk_records;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [             2047:0] extent_used_reg;
  reg  [             2047:0] extent_content_reg;
  wire [               10:0] probe_extent;
  wire                       load_start;
  wire                       load_done;
  wire                       load_failed;
  wire                       walk_start;
  wire                       walk_done;
  reg                        read_error_reg;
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
  wire                       srch_op_valid;
  wire                       srch_op_ready;
  wire [     `BFT_PUA_W-1:0] srch_op_pua;
  wire                       snap_op_valid;
  wire                       snap_op_ready;
  wire [     `BFT_PUA_W-1:0] snap_op_pua;
  wire [  `BFT_HANDLE_W-1:0] snap_op_ref;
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
  wire                       snap_ar_valid;
  wire                       snap_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] snap_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] snap_ar_len;
  wire                       scan_ar_valid;
  wire                       scan_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] scan_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] scan_ar_len;
  wire                       walk_map_valid;
  wire                       walk_map_ready;
  wire [     `BFT_MOP_W-1:0] walk_map_op;
  wire [     `BFT_GMI_W-1:0] walk_map_gmi;
  wire [     `BFT_PUA_W-1:0] walk_map_value;
  wire                       walk_mark_valid;
  wire [               16:0] walk_mark_group;
  wire                       load_mark_valid;
  wire [               16:0] load_mark_group;
  wire                       walk_sbrec_valid;
  wire                       walk_sbrec_ready;
  wire [     `BFT_REC_W-1:0] walk_sbrec_data;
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
  wire                       fmt_fill_valid;
  wire                       fmt_fill_ready;
  wire [               27:0] fmt_fill_page;
  wire [               11:0] fmt_fill_count;
  wire                       load_fill_valid;
  wire                       load_fill_ready;
  wire [               27:0] load_fill_page;
  wire [               11:0] load_fill_count;
  wire                       p2l_fill_valid;
  wire                       p2l_fill_ready;
  wire [               27:0] p2l_fill_page;
  wire [               11:0] p2l_fill_count;
  wire                       rebuild_start;
  wire                       rebuild_done;
  wire                       choose_start;
  wire                       pick_valid;
  wire [      `BFT_SB_W-1:0] pick_sb;
  wire                       pick_last;
  wire [                3:0] pick_state;
  wire                       pick_mj;
  wire [  `BFT_ECOUNT_W-1:0] pick_ecount;
  wire                       pick_summed;
  wire                       beat_valid;
  wire                       beat_room;
  wire [               27:0] beat_gmi;
  wire [              255:0] beat_data;

  assign search_seq = search_root[91:64];

  // root staging page, registered off the jop and DDR address paths
  reg [27:0] stage_page_reg;

  always @(posedge clk) stage_page_reg <= reg_ckpt_base + ROOT_STAGE_OFF;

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
      .journal_idle     (journal_idle),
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
      .scan_start       (rebuild_start),
      .scan_done        (rebuild_done),
      .read_error       (read_error_reg),
      .marks_settled    (marks_settled),
      .fmt_begin        (fmt_begin),
      .clear_done       (clear_done),
      .fmt_round        (fmt_round),
      .rebuild_round    (rebuild_round),
      .summary_start    (summary_start),
      .summary_done     (summary_done),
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
      .stage_page    (stage_page_reg),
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
      .sbrec_data     (walk_sbrec_data),
      .bad_valid      (rmark_valid),
      .bad_ready      (rmark_ready),
      .bad_sb         (rmark_sb),
      .bad_index      (rmark_index)
  );

  bft_jrnl_rpl_snap u_rpl_snap (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ckpt_base(reg_ckpt_base),
      .reg_geom_blocks(reg_geom_blocks),
      .load_start(snap_start),
      .sbt_pua0(search_root[351:320]),
      .sbt_pua1(search_root[383:352]),
      .sbt_pua2(search_root[511:480]),
      .cfg_pua0(search_root[415:384]),
      .cfg_pua1(search_root[447:416]),
      .bad_puas(search_root[767:512]),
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
      .choose_start(choose_start),
      .pick_valid(pick_valid),
      .pick_sb(pick_sb),
      .pick_last(pick_last),
      .pick_state(pick_state),
      .pick_mj(pick_mj),
      .pick_ecount(pick_ecount),
      .pick_summed(pick_summed),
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
      .rcnt_add(rcnt_add),
      .bld_valid(bld_valid),
      .bld_ready(bld_ready),
      .bld_sb(bld_sb),
      .bld_map(bld_map)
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
      .rcnt_add      (scan_cnt_add),
      .beat_valid    (beat_valid),
      .beat_room     (beat_room),
      .beat_gmi      (beat_gmi),
      .beat_data     (beat_data)
  );

  bft_jrnl_rpl_p2l u_rpl_p2l (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_geom_pages(reg_geom_pages),
      .reg_p2l_base  (reg_p2l_base),
      .root_sb       (search_root[119:110]),
      .start         (rebuild_start),
      .done          (rebuild_done),
      .choose_start  (choose_start),
      .pick_valid    (pick_valid),
      .pick_sb       (pick_sb),
      .pick_last     (pick_last),
      .pick_state    (pick_state),
      .pick_mj       (pick_mj),
      .pick_ecount   (pick_ecount),
      .pick_summed   (pick_summed),
      .fill_valid    (p2l_fill_valid),
      .fill_ready    (p2l_fill_ready),
      .fill_page     (p2l_fill_page),
      .fill_count    (p2l_fill_count),
      .fill_done     (rpl_fill_done),
      .scan_start    (scan_start),
      .scan_done     (scan_done),
      .beat_valid    (beat_valid),
      .beat_room     (beat_room),
      .beat_gmi      (beat_gmi),
      .beat_data     (beat_data),
      .m_ddr_aw_valid(p2l_aw_valid),
      .m_ddr_aw_ready(p2l_aw_ready),
      .m_ddr_aw_addr (p2l_aw_addr),
      .m_ddr_aw_len  (p2l_aw_len),
      .m_ddr_w_valid (p2l_w_valid),
      .m_ddr_w_ready (p2l_w_ready),
      .m_ddr_w_data  (p2l_w_data),
      .m_ddr_w_strb  (p2l_w_strb),
      .m_ddr_w_last  (p2l_w_last),
      .m_ddr_b_valid (p2l_b_valid),
      .rbl_valid     (rbl_valid),
      .rbl_ready     (rbl_ready),
      .rbl_sb        (rbl_sb),
      .rbl_ref       (rbl_ref),
      .rbl_ecount    (rbl_ecount),
      .rbl_last      (rbl_last),
      .rbl_none      (rbl_none)
  );

  // DDR read errors during REPLAY fail it
  always @(posedge clk) begin
    if (!rst_n) read_error_reg <= 1'b0;
    else if (rpl_req_valid && rpl_req_ready) read_error_reg <= 1'b0;
    else if (m_ddr_r_valid && m_ddr_r_err) read_error_reg <= 1'b1;
  end

  // fills: the format's, the load's or the P2L areas'
  assign rpl_fill_valid  = fmt_fill_valid || load_fill_valid || p2l_fill_valid;
  assign rpl_fill_page   = load_fill_valid ? load_fill_page :
                           p2l_fill_valid ? p2l_fill_page : fmt_fill_page;
  assign rpl_fill_count  = load_fill_valid ? load_fill_count :
                           p2l_fill_valid ? p2l_fill_count : fmt_fill_count;
  assign fmt_fill_ready  = rpl_fill_ready && !load_fill_valid && !p2l_fill_valid;
  assign load_fill_ready = rpl_fill_ready;
  assign p2l_fill_ready  = rpl_fill_ready && !load_fill_valid;

  // checkpoint marks of the load and the walk
  assign rpl_mark_busy  = loading || walking;
  assign rpl_mark_valid = loading ? load_mark_valid : walk_mark_valid;
  assign rpl_mark_group = loading ? load_mark_group : walk_mark_group;

  // NAND reads. Op id bit 12 marks a replay read, so its status never reaches
  // the root logic.
  assign rpl_reads = searching || loading || snapping || walking;
  assign rpl_op_pua = searching ? srch_op_pua : loading ? load_op_pua :
                      snapping ? snap_op_pua : walk_op_pua;
  assign rpl_op_ref = searching ? {4'd0, stage_page_reg} :
                      loading ? load_op_ref : snapping ? snap_op_ref : walk_op_ref;
  assign rpl_op_valid = (searching && srch_op_valid) || (loading && load_op_valid) ||
                        (snapping && snap_op_valid) || (walking && walk_op_valid);
  assign rpl_op_opid = {`BFT_OIC_JRNL, 1'b1, 6'd0, walking ? walk_op_tag : 6'd0};
  assign srch_op_ready = searching && jop_ready;
  assign load_op_ready = loading && jop_ready;
  assign walk_op_ready = walking && jop_ready;
  assign snap_op_ready = snapping && jop_ready;
  assign rpl_st_valid = jst_valid && jst_opid[12];

  // DDR reads, one phase at a time
  assign rpl_ar_busy  = searching || loading || snapping || walking || scanning;
  assign rpl_ar_valid = (searching && srch_ar_valid) || (loading && load_ar_valid) ||
                        (snapping && snap_ar_valid) || (walking && walk_ar_valid) ||
                        (scanning && scan_ar_valid);
  assign rpl_ar_addr  = searching ? srch_ar_addr : loading ? load_ar_addr :
                        snapping ? snap_ar_addr : walking ? walk_ar_addr : scan_ar_addr;
  assign rpl_ar_len   = searching ? srch_ar_len : loading ? load_ar_len :
                        snapping ? snap_ar_len : walking ? walk_ar_len : scan_ar_len;
  assign snap_ar_ready = snapping && m_ddr_ar_ready;
  assign scan_ar_ready = scanning && m_ddr_ar_ready;
  assign srch_ar_ready = searching && m_ddr_ar_ready;
  assign load_ar_ready = loading && m_ddr_ar_ready;
  assign walk_ar_ready = walking && m_ddr_ar_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_opid = &{1'b0, jst_opid[15:13], jst_opid[11:6]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
