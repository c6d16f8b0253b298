// Allocator: eight open superblocks, die and plane striping, program groups, P2L logging and
// summary units. One unit a cycle is placed at the cursor of its open superblock, written to the
// group table and logged to the P2L area. A group that fills, or is padded, goes to bft_sched and
// the cursor moves to the next good die of the page. The last positions of a data superblock get
// its summary: we first walk them writing marker words to the P2L, wait for every write response,
// then walk them again placing one summary unit per page. Program status returns through the
// walker, which sends flips, replaces the units of a failed group and releases the group.
`include "bft_defs.vh"

module bft_alloc (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                 6:0] reg_geom_dies,
    input  wire [                 2:0] reg_geom_planes,
    input  wire [                11:0] reg_geom_pages,
    input  wire [                27:0] reg_p2l_base,
    input  wire [   `BFT_HANDLE_W-1:0] reg_pad_handle,
    input  wire [                23:0] reg_group_timeout,
    input  wire                        wa_valid,
    output wire                        wa_ready,
    input  wire [     `BFT_SLOT_W-1:0] wa_slot,
    input  wire [   `BFT_STREAM_W-1:0] wa_stream,
    input  wire [   `BFT_HANDLE_W-1:0] wa_handle,
    input  wire [      `BFT_GMI_W-1:0] wa_gmi,
    input  wire                        wa_gc_valid,
    output wire                        wa_gc_ready,
    input  wire [     `BFT_SLOT_W-1:0] wa_gc_slot,
    input  wire                        wa_gc_cold,
    input  wire [   `BFT_HANDLE_W-1:0] wa_gc_handle,
    input  wire [      `BFT_GMI_W-1:0] wa_gc_gmi,
    output wire                        flip_valid,
    input  wire                        flip_ready,
    output wire [     `BFT_SLOT_W-1:0] flip_slot,
    output wire [      `BFT_PUA_W-1:0] flip_pua,
    input  wire [                15:0] wcnt_flips,
    input  wire                        smap_wr_valid,
    input  wire [   `BFT_STREAM_W-1:0] smap_wr_stream,
    input  wire [                 1:0] smap_wr_slot,
    input  wire                        flush_pad,
    input  wire                        pace_stop,
    input  wire                        gc_pad,
    // retired dies: left out of every open from now on, and the data superblocks open at a
    // change are padded to their close
    input  wire [       `BFT_DIES-1:0] retired_mask,
    output wire                        open_clear,
    output wire                        retire_mark,
    // host units admitted (the wsinit pulse) and the superblocks they still have to take
    input  wire                        hadm_valid,
    input  wire [   `BFT_STREAM_W-1:0] hadm_stream,
    output wire [                 4:0] host_need,
    output wire [                 2:0] host_owe,
    output wire                        host_fit,
    output wire                        mj_parked,
    input  wire                        jal_valid,
    output wire                        jal_ready,
    input  wire [   `BFT_HANDLE_W-1:0] jal_ref,
    input  wire [                 7:0] jal_id,
    input  wire                        jal_urgent,
    input  wire                        mj_urgent,
    output wire                        jpos_valid,
    output wire [                 7:0] jpos_id,
    output wire [                31:0] jpos_pos,
    output wire [      `BFT_PUA_W-1:0] jpos_pua,
    output wire [                31:0] mj_durable_pos,
    output wire                        prg_valid,
    input  wire                        prg_ready,
    output wire [      `BFT_DIE_W-1:0] prg_die,
    output wire [     `BFT_PLANES-1:0] prg_pmask,
    output wire [    `BFT_BLOCK_W-1:0] prg_block,
    output wire [     `BFT_PAGE_W-1:0] prg_page,
    output wire [    `BFT_GROUP_W-1:0] prg_group,
    output wire [     `BFT_PCLS_W-1:0] prg_class,
    output wire [      `BFT_OSB_W-1:0] prg_osb,
    output wire                        prg_urgent,
    output wire                        mjp_valid,
    input  wire                        mjp_ready,
    output wire [      `BFT_DIE_W-1:0] mjp_die,
    output wire [     `BFT_PLANES-1:0] mjp_pmask,
    output wire [    `BFT_BLOCK_W-1:0] mjp_block,
    output wire [     `BFT_PAGE_W-1:0] mjp_page,
    output wire [    `BFT_GROUP_W-1:0] mjp_group,
    output wire                        mjp_urgent,
    input  wire [    `BFT_GROUP_W-1:0] gt_rd_group,
    input  wire [    `BFT_GUNIT_W-1:0] gt_rd_index,
    input  wire                        gt_rd_valid,
    output wire [   `BFT_HANDLE_W-1:0] gt_rd_ref,
    output wire                        gt_rd_kind,
    input  wire                        pst_valid,
    output wire                        pst_ready,
    input  wire [     `BFT_OPID_W-1:0] pst_opid,
    input  wire [                 3:0] pst_status,
    input  wire [      `BFT_DIE_W-1:0] pst_die,
    input  wire [    `BFT_PLANE_W-1:0] pst_plane,
    output wire                        take_valid,
    input  wire                        take_ready,
    output wire                        take_cold,
    output wire [      `BFT_TKC_W-1:0] take_class,
    input  wire                        got_valid,
    input  wire [       `BFT_SB_W-1:0] got_sb,
    output wire                        close_valid,
    output wire [       `BFT_SB_W-1:0] close_sb,
    output wire                        close_sum_ok,
    output wire                        close_mj,
    output wire [      `BFT_PUA_W-1:0] close_sum_pua,
    output wire                        close_dead,
    // rewrite of a failed summary from its P2L area, answered in request order
    output wire                        srw_valid,
    input  wire                        srw_ready,
    output wire [       `BFT_SB_W-1:0] srw_sb,
    output wire [   `BFT_HANDLE_W-1:0] srw_ref,
    input  wire                        srw_done_valid,
    input  wire [       `BFT_SB_W-1:0] srw_done_sb,
    input  wire                        srw_done_ok,
    input  wire [      `BFT_PUA_W-1:0] srw_done_pua,
    output wire                        gprio_valid,
    output wire [       `BFT_SB_W-1:0] gprio_sb,
    output wire                        badrd_valid,
    output wire [       `BFT_SB_W-1:0] badrd_sb,
    input  wire [   `BFT_BADMAP_W-1:0] badrd_map,
    output wire                        badmark_valid,
    input  wire                        badmark_ready,
    output wire [       `BFT_SB_W-1:0] badmark_sb,
    output wire [                 7:0] badmark_index,
    output wire                        arec_valid,
    input  wire                        arec_ready,
    output wire [      `BFT_REC_W-1:0] arec_data,
    output wire                        m_ddr_ar_valid,
    input  wire                        m_ddr_ar_ready,
    output wire [ `BFT_DDR_ADDR_W-1:0] m_ddr_ar_addr,
    output wire [  `BFT_DDR_LEN_W-1:0] m_ddr_ar_len,
    input  wire                        m_ddr_r_valid,
    output wire                        m_ddr_r_ready,
    input  wire [ `BFT_DDR_DATA_W-1:0] m_ddr_r_data,
    input  wire                        m_ddr_r_last,
    input  wire                        m_ddr_r_err,
    output wire                        m_ddr_aw_valid,
    input  wire                        m_ddr_aw_ready,
    output wire [ `BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output wire [  `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                        m_ddr_w_valid,
    input  wire                        m_ddr_w_ready,
    output wire [ `BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [ `BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                        m_ddr_w_last,
    input  wire                        m_ddr_b_valid,
    output wire                        m_ddr_b_ready,
    input  wire                        m_ddr_b_err,
    output reg                         alloc_fatal,
    output reg  [`BFT_ALLOC_EVT_W-1:0] alloc_events
);

  localparam OSBS = 8;
  // Two whole failed groups fit in the retry queue. A failed group that finds less than a
  // group of room is parked by the walker, which never stops taking statuses, because the
  // context's next superblock may wait for an erase status queued behind them.
  localparam RETRY_DEPTH = 32;

  localparam HDR_W = 111;
  localparam UNIT_W = 78;
  localparam RETRY_W = `BFT_OSB_W + `BFT_SLOT_W + `BFT_GMI_W + `BFT_HANDLE_W;

  // No port takes a transfer while reset is asserted. The state behind every
  // port is already reset in the first cycle after it, so that cycle accepts.
  wire                     active = rst_n;

  // -------------------------------------------------------------------------
  // Geometry
  // -------------------------------------------------------------------------
  wire [  `BFT_PAGE_W-1:0] geom_pages;
  wire [  `BFT_PAGE_W-1:0] geom_pages_last;
  wire [  `BFT_PAGE_W-1:0] geom_pages_half;
  wire [   `BFT_DIE_W-1:0] geom_die_last;
  wire [    `BFT_DIES-1:0] geom_die_mask;
  wire [  `BFT_PLANES-1:0] geom_plane_mask;

  bft_alloc_geom u_geom (
      .clk            (clk),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .reg_geom_pages (reg_geom_pages),
      .geom_pages     (geom_pages),
      .geom_pages_last(geom_pages_last),
      .geom_pages_half(geom_pages_half),
      .geom_die_last  (geom_die_last),
      .geom_die_mask  (geom_die_mask),
      .geom_plane_mask(geom_plane_mask)
  );

  // -------------------------------------------------------------------------
  // Input queues
  // -------------------------------------------------------------------------
  wire                     wq_valid;
  wire                     wq_pop;
  wire [  `BFT_SLOT_W-1:0] wq_slot;
  wire [`BFT_HANDLE_W-1:0] wq_handle;
  wire [   `BFT_GMI_W-1:0] wq_gmi;
  wire [   `BFT_OSB_W-1:0] wq_osb;
  wire                     gq_valid;
  wire                     gq_pop;
  wire [  `BFT_SLOT_W-1:0] gq_slot;
  wire [`BFT_HANDLE_W-1:0] gq_handle;
  wire [   `BFT_GMI_W-1:0] gq_gmi;
  wire [   `BFT_OSB_W-1:0] gq_osb;
  wire                     jq_valid;
  wire                     jq_pop;
  wire [`BFT_HANDLE_W-1:0] jq_ref;
  wire [              7:0] jq_id;
  wire                     jq_urgent;
  wire                     rt_push;
  wire [      RETRY_W-1:0] rt_push_data;
  wire                     rt_valid;
  wire                     rt_pop;
  wire [              5:0] rt_count;
  wire [   `BFT_OSB_W-1:0] rt_osb;
  wire [  `BFT_SLOT_W-1:0] rt_slot;
  wire [   `BFT_GMI_W-1:0] rt_gmi;
  wire [`BFT_HANDLE_W-1:0] rt_ref;
  wire [              1:0] hadm_osb;

  bft_alloc_in #(
      .RETRY_W    (RETRY_W),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .wa_valid      (wa_valid),
      .wa_ready      (wa_ready),
      .wa_slot       (wa_slot),
      .wa_stream     (wa_stream),
      .wa_handle     (wa_handle),
      .wa_gmi        (wa_gmi),
      .wa_gc_valid   (wa_gc_valid),
      .wa_gc_ready   (wa_gc_ready),
      .wa_gc_slot    (wa_gc_slot),
      .wa_gc_cold    (wa_gc_cold),
      .wa_gc_handle  (wa_gc_handle),
      .wa_gc_gmi     (wa_gc_gmi),
      .jal_valid     (jal_valid),
      .jal_ready     (jal_ready),
      .jal_ref       (jal_ref),
      .jal_id        (jal_id),
      .jal_urgent    (jal_urgent),
      .smap_wr_valid (smap_wr_valid),
      .smap_wr_stream(smap_wr_stream),
      .smap_wr_slot  (smap_wr_slot),
      .adm_stream    (hadm_stream),
      .adm_osb       (hadm_osb),
      .retry_valid   (rt_push),
      .retry_data    (rt_push_data),
      .wq_valid      (wq_valid),
      .wq_pop        (wq_pop),
      .wq_slot       (wq_slot),
      .wq_handle     (wq_handle),
      .wq_gmi        (wq_gmi),
      .wq_osb        (wq_osb),
      .gq_valid      (gq_valid),
      .gq_pop        (gq_pop),
      .gq_slot       (gq_slot),
      .gq_handle     (gq_handle),
      .gq_gmi        (gq_gmi),
      .gq_osb        (gq_osb),
      .jq_valid      (jq_valid),
      .jq_pop        (jq_pop),
      .jq_ref        (jq_ref),
      .jq_id         (jq_id),
      .jq_urgent     (jq_urgent),
      .rt_valid      (rt_valid),
      .rt_pop        (rt_pop),
      .rt_count      (rt_count),
      .rt_osb        (rt_osb),
      .rt_slot       (rt_slot),
      .rt_gmi        (rt_gmi),
      .rt_ref        (rt_ref)
  );


  // -------------------------------------------------------------------------
  // Interconnect
  // -------------------------------------------------------------------------
  wire                        go;
  wire                        go_retry;
  wire                        go_copy;
  wire                        go_jal;
  wire                        go_gc;
  wire                        go_wa;
  wire                        go_mj;
  wire    [   `BFT_OSB_W-1:0] sel_osb;
  wire    [              1:0] sel_kind;
  wire    [  `BFT_SLOT_W-1:0] sel_slot;
  wire    [   `BFT_GMI_W-1:0] sel_gmi;
  wire    [`BFT_HANDLE_W-1:0] sel_ref;
  wire    [              7:0] sel_id;
  wire                        sel_copy;
  wire    [  `BFT_PCLS_W-1:0] sel_class;
  wire                        sel_mark;
  wire                        sel_place;
  wire                        sel_beat_end;
  wire                        sel_sum_first;
  wire                        dead_close;
  wire    [              3:0] dead_trk;
  wire                        sel_sum_short;
  wire                        sb_full;
  wire                        new_urgent;
  wire    [              4:0] new_mjcnt;
  wire    [             31:0] new_posfirst;
  wire                        new_copies;
  wire    [             31:0] new_orig;

  wire                        mj_open;
  wire    [         OSBS-1:0] osb_closed;
  wire    [         OSBS-1:0] osb_ready;
  wire    [         OSBS-1:0] osb_data_ok;
  wire    [         OSBS-1:0] osb_started;
  wire    [         OSBS-1:0] osb_copy;
  wire    [         OSBS-1:0] need_grp;
  wire    [             15:0] area_busy;
  wire                        mj_half;
  wire                        mj_dead_pad;
  wire    [   `BFT_DIE_W-1:0] cur_die;
  wire    [ `BFT_PLANE_W-1:0] cur_plane;
  wire    [  `BFT_UNIT_W-1:0] cur_unit;
  wire    [  `BFT_PAGE_W-1:0] cur_page;
  wire    [  `BFT_PLANES-1:0] cur_pmask;
  wire    [    `BFT_SB_W-1:0] cur_sb;
  wire    [ `BFT_GROUP_W-1:0] cur_grp;
  wire    [              3:0] cur_trk;
  wire                        cur_copy;
  wire                        cur_completes;
  wire    [             23:0] host_room0;
  wire    [             23:0] host_room1;
  wire    [             23:0] host_room2;
  wire    [             23:0] host_room3;

  wire                        p1_valid;
  wire    [   `BFT_OSB_W-1:0] p1_osb;
  wire    [ `BFT_GROUP_W-1:0] p1_grp;
  wire    [   `BFT_DIE_W-1:0] p1_die;
  wire    [ `BFT_PLANE_W-1:0] p1_plane;
  wire    [  `BFT_UNIT_W-1:0] p1_unit;
  wire    [  `BFT_PAGE_W-1:0] p1_page;
  wire    [    `BFT_SB_W-1:0] p1_sb;
  wire    [`BFT_HANDLE_W-1:0] p1_ref;
  wire    [              7:0] p1_id;
  wire                        p1_beat_end;
  wire                        p1_sb_full;
  wire    [              3:0] p1_trk;
  wire    [  `BFT_PCLS_W-1:0] p1_class;
  wire    [  `BFT_PLANES-1:0] p1_pmask;
  wire                        p1_urgent;
  wire    [              4:0] p1_mjcnt;
  wire    [             31:0] p1_posfirst;
  wire    [             31:0] p1_pos;
  wire                        p1_copy;
  wire                        p1_last;
  wire    [              3:0] p1_gen;
  wire                        p1_area_copy;
  wire                        p1_place;
  wire                        p1_sum_first;
  wire                        p1_sum_short;
  wire    [   `BFT_PUA_W-1:0] p1_pua;
  wire                        p1_mj;
  wire                        p1_table;
  wire                        p1_issue;
  wire    [             31:0] p1_p2l_entry;

  wire                        mj_jal_ok;
  wire                        mj_copy_ok;
  wire    [             31:0] mj_next_pos;
  wire                        cp_valid;
  wire    [`BFT_HANDLE_W-1:0] cp_ref;
  wire    [              7:0] cp_id;
  wire    [             31:0] cp_orig;
  wire                        cp_last;
  wire    [              3:0] cp_gen;
  wire                        data_room;
  wire                        mj_room;
  wire                        p2l_room;
  wire                        pad_any;
  wire    [   `BFT_OSB_W-1:0] pad_osb;
  wire                        pad_any_group;
  wire    [   `BFT_OSB_W-1:0] pad_osb_group;
  wire                        finish_any;
  wire    [   `BFT_OSB_W-1:0] finish_osb;

  wire                        start_valid;
  wire    [   `BFT_OSB_W-1:0] start_osb;
  wire                        mj_pre_start;
  wire                        open_abort;
  wire                        commit_valid;
  wire    [   `BFT_OSB_W-1:0] commit_osb;
  wire    [    `BFT_SB_W-1:0] commit_sb;
  wire                        commit_empty;
  wire    [             23:0] commit_data_units;
  wire    [              3:0] commit_area;
  wire                        ctx_commit;
  wire    [   `BFT_OSB_W-1:0] ctx_osb;
  wire    [    `BFT_SB_W-1:0] ctx_sb;
  wire    [              3:0] ctx_trk;
  wire    [`BFT_BADMAP_W-1:0] ctx_good;
  wire    [   `BFT_DIE_W-1:0] ctx_first_die;
  wire    [  `BFT_PLANES-1:0] ctx_first_pmask;
  wire                        ctx_empty;
  wire    [             23:0] ctx_data_units;
  wire                        host_idle;
  wire    [              3:0] host_empty;

  wire                        trk_free_found;
  wire    [              3:0] trk_free;
  wire                        open_rec_valid;
  wire                        open_rec_ready;
  wire    [   `BFT_REC_W-1:0] open_rec_data;
  wire    [              3:0] close_area;

  // bad marks and failed blocks of the status walker
  wire                        walk_mark_valid;
  wire                        walk_mark_ready;
  wire    [    `BFT_SB_W-1:0] walk_mark_sb;
  wire    [              7:0] walk_mark_index;
  wire                        bad_valid;
  wire    [    `BFT_SB_W-1:0] bad_sb;
  wire    [   `BFT_DIE_W-1:0] bad_die;
  wire    [ `BFT_PLANE_W-1:0] bad_plane;

  // -------------------------------------------------------------------------
  // Open superblock contexts and the unit pick
  // -------------------------------------------------------------------------
  wire    [         OSBS-1:0] p2l_busy;
  wire                        grp_assign;
  wire    [   `BFT_OSB_W-1:0] assign_osb;
  wire    [ `BFT_GROUP_W-1:0] grp_next;
  wire                        strip_allow;
  wire                        mj_strip;
  wire    [    `BFT_SB_W-1:0] mj_strip_sb;
  wire    [`BFT_BADMAP_W-1:0] mj_strip_planes;
  wire                        mj_retired_busy;
  wire                        mj_retired_pad;

  bft_alloc_ctx u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .geom_pages     (geom_pages),
      .geom_pages_last(geom_pages_last),
      .geom_pages_half(geom_pages_half),
      .reg_p2l_base   (reg_p2l_base),
      .reg_pad_handle (reg_pad_handle),
      .data_room      (data_room),
      .mj_room        (mj_room),
      .p2l_room       (p2l_room),
      .rt_valid       (rt_valid),
      .rt_osb         (rt_osb),
      .rt_slot        (rt_slot),
      .rt_gmi         (rt_gmi),
      .rt_ref         (rt_ref),
      .pad_any        (pad_any),
      .pad_osb        (pad_osb),
      .cp_valid       (cp_valid),
      .cp_ref         (cp_ref),
      .cp_id          (cp_id),
      .cp_orig        (cp_orig),
      .jq_valid       (jq_valid),
      .jq_ref         (jq_ref),
      .jq_id          (jq_id),
      .jq_urgent      (jq_urgent),
      .gq_valid       (gq_valid),
      .gq_slot        (gq_slot),
      .gq_handle      (gq_handle),
      .gq_gmi         (gq_gmi),
      .gq_osb         (gq_osb),
      .wq_valid       (wq_valid),
      .wq_slot        (wq_slot),
      .wq_handle      (wq_handle),
      .wq_gmi         (wq_gmi),
      .wq_osb         (wq_osb),
      .mj_jal_ok      (mj_jal_ok),
      .mj_copy_ok     (mj_copy_ok),
      .mj_next_pos    (mj_next_pos),
      .mj_urgent      (mj_urgent),
      .start_valid    (start_valid),
      .start_osb      (start_osb),
      .mj_pre_start   (mj_pre_start),
      .open_abort     (open_abort),
      .commit_valid   (commit_valid),
      .commit_area    (commit_area),
      .close_valid    (close_valid),
      .close_area     (close_area),
      .ctx_commit     (ctx_commit),
      .ctx_osb        (ctx_osb),
      .ctx_sb         (ctx_sb),
      .ctx_trk        (ctx_trk),
      .ctx_good       (ctx_good),
      .ctx_first_die  (ctx_first_die),
      .ctx_first_pmask(ctx_first_pmask),
      .ctx_empty      (ctx_empty),
      .ctx_data_units (ctx_data_units),
      .grp_assign     (grp_assign),
      .assign_osb     (assign_osb),
      .grp_next       (grp_next),
      .bad_valid      (bad_valid),
      .bad_sb         (bad_sb),
      .bad_die        (bad_die),
      .bad_plane      (bad_plane),
      .p2l_busy       (p2l_busy),
      .dead_close     (dead_close),
      .dead_trk       (dead_trk),
      .retired_mask   (retired_mask),
      .strip_allow    (strip_allow),
      .mj_strip       (mj_strip),
      .mj_strip_sb    (mj_strip_sb),
      .mj_strip_planes(mj_strip_planes),
      .mj_retired_busy(mj_retired_busy),
      .mj_retired_pad (mj_retired_pad),
      .mj_open        (mj_open),
      .osb_closed     (osb_closed),
      .osb_ready      (osb_ready),
      .osb_data_ok    (osb_data_ok),
      .osb_started    (osb_started),
      .osb_copy       (osb_copy),
      .need_group     (need_grp),
      .area_busy      (area_busy),
      .mj_half        (mj_half),
      .mj_dead_pad    (mj_dead_pad),
      .go             (go),
      .go_retry       (go_retry),
      .go_copy        (go_copy),
      .go_jal         (go_jal),
      .go_gc          (go_gc),
      .go_wa          (go_wa),
      .go_mj          (go_mj),
      .sel_osb        (sel_osb),
      .sel_kind       (sel_kind),
      .sel_slot       (sel_slot),
      .sel_gmi        (sel_gmi),
      .sel_ref        (sel_ref),
      .sel_id         (sel_id),
      .sel_copy       (sel_copy),
      .sel_class      (sel_class),
      .sel_mark       (sel_mark),
      .sel_place      (sel_place),
      .sel_beat_end   (sel_beat_end),
      .sel_sum_first  (sel_sum_first),
      .sel_sum_short  (sel_sum_short),
      .sb_full        (sb_full),
      .new_urgent     (new_urgent),
      .new_mjcnt      (new_mjcnt),
      .new_posfirst   (new_posfirst),
      .new_copies     (new_copies),
      .new_orig       (new_orig),
      .cur_die        (cur_die),
      .cur_plane      (cur_plane),
      .cur_unit       (cur_unit),
      .cur_page       (cur_page),
      .cur_pmask      (cur_pmask),
      .cur_sb         (cur_sb),
      .cur_grp        (cur_grp),
      .cur_trk        (cur_trk),
      .cur_copy       (cur_copy),
      .cur_completes  (cur_completes),
      .host_room0     (host_room0),
      .host_room1     (host_room1),
      .host_room2     (host_room2),
      .host_room3     (host_room3)
  );

  // -------------------------------------------------------------------------
  // Placement stage 1, group table, unit table and group headers
  // -------------------------------------------------------------------------
  wire              unit_rd_en;
  wire [      11:0] unit_rd_addr;
  wire [UNIT_W-1:0] unit_rd_data;
  wire              hdr_rd_en;
  wire [       7:0] hdr_rd_addr;
  wire [ HDR_W-1:0] hdr_rd_data;
  wire              gt_rd_pad;

  assign rt_pop  = go_retry;
  assign jq_pop  = go_jal;
  assign wq_pop  = go_wa;
  assign gq_pop  = go_gc;
  assign pad_any = pad_any_group || finish_any;
  assign pad_osb = pad_any_group ? pad_osb_group : finish_osb;

  bft_alloc_place #(
      .HDR_W (HDR_W),
      .UNIT_W(UNIT_W)
  ) u_place (
      .clk             (clk),
      .rst_n           (rst_n),
      .go              (go),
      .sel_osb         (sel_osb),
      .sel_kind        (sel_kind),
      .sel_slot        (sel_slot),
      .sel_gmi         (sel_gmi),
      .sel_ref         (sel_ref),
      .sel_id          (sel_id),
      .sel_copy        (sel_copy),
      .sel_class       (sel_class),
      .sel_mark        (sel_mark),
      .sel_place       (sel_place),
      .sel_beat_end    (sel_beat_end),
      .sel_sum_first   (sel_sum_first),
      .sel_sum_short   (sel_sum_short),
      .sb_full         (sb_full),
      .new_urgent      (new_urgent),
      .new_mjcnt       (new_mjcnt),
      .new_posfirst    (new_posfirst),
      .new_copies      (new_copies),
      .new_orig        (new_orig),
      .cur_die         (cur_die),
      .cur_plane       (cur_plane),
      .cur_unit        (cur_unit),
      .cur_page        (cur_page),
      .cur_pmask       (cur_pmask),
      .cur_sb          (cur_sb),
      .cur_grp         (cur_grp),
      .cur_trk         (cur_trk),
      .cur_copy        (cur_copy),
      .cur_completes   (cur_completes),
      .mj_next_pos     (mj_next_pos),
      .cp_last         (cp_last),
      .cp_gen          (cp_gen),
      .p1_valid_reg    (p1_valid),
      .p1_osb_reg      (p1_osb),
      .p1_grp_reg      (p1_grp),
      .p1_die_reg      (p1_die),
      .p1_plane_reg    (p1_plane),
      .p1_unit_reg     (p1_unit),
      .p1_page_reg     (p1_page),
      .p1_sb_reg       (p1_sb),
      .p1_ref_reg      (p1_ref),
      .p1_id_reg       (p1_id),
      .p1_beat_end_reg (p1_beat_end),
      .p1_sb_full_reg  (p1_sb_full),
      .p1_trk_reg      (p1_trk),
      .p1_class_reg    (p1_class),
      .p1_pmask_reg    (p1_pmask),
      .p1_urgent_reg   (p1_urgent),
      .p1_mjcnt_reg    (p1_mjcnt),
      .p1_posfirst_reg (p1_posfirst),
      .p1_pos_reg      (p1_pos),
      .p1_copy_reg     (p1_copy),
      .p1_last_reg     (p1_last),
      .p1_gen_reg      (p1_gen),
      .p1_area_copy_reg(p1_area_copy),
      .p1_place_reg    (p1_place),
      .p1_sum_first_reg(p1_sum_first),
      .p1_sum_short_reg(p1_sum_short),
      .p1_pua          (p1_pua),
      .p1_mj           (p1_mj),
      .p1_table        (p1_table),
      .p1_issue        (p1_issue),
      .p1_p2l_entry    (p1_p2l_entry),
      .gt_rd_group     (gt_rd_group),
      .gt_rd_index     (gt_rd_index),
      .gt_rd_ref       (gt_rd_ref),
      .gt_rd_kind      (gt_rd_kind),
      .gt_rd_pad       (gt_rd_pad),
      .unit_rd_en      (unit_rd_en),
      .unit_rd_addr    (unit_rd_addr),
      .unit_rd_data    (unit_rd_data),
      .hdr_rd_en       (hdr_rd_en),
      .hdr_rd_addr     (hdr_rd_addr),
      .hdr_rd_data     (hdr_rd_data)
  );

  // -------------------------------------------------------------------------
  // P2L log
  // -------------------------------------------------------------------------
  wire p2l_write_error;

  bft_alloc_p2l u_p2l (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .reg_p2l_base  (reg_p2l_base),
      .in_room       (p2l_room),
      .in_valid      (p1_valid && !p1_place),
      .in_osb        (p1_osb),
      .in_copy       (p1_area_copy),
      .in_index      ({p1_page, p1_die, p1_plane, p1_unit}),
      .in_entry      (p1_p2l_entry),
      .in_beat_end   (p1_beat_end),
      .osb_busy      (p2l_busy),
      .write_error   (p2l_write_error),
      .m_ddr_ar_valid(m_ddr_ar_valid),
      .m_ddr_ar_ready(m_ddr_ar_ready),
      .m_ddr_ar_addr (m_ddr_ar_addr),
      .m_ddr_ar_len  (m_ddr_ar_len),
      .m_ddr_r_valid (m_ddr_r_valid),
      .m_ddr_r_ready (m_ddr_r_ready),
      .m_ddr_r_data  (m_ddr_r_data),
      .m_ddr_r_last  (m_ddr_r_last),
      .m_ddr_r_err   (m_ddr_r_err),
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
      .m_ddr_b_err   (m_ddr_b_err),
      .m_ddr_b_ready (m_ddr_b_ready)
  );

  // -------------------------------------------------------------------------
  // Group ids and the issue queue
  // -------------------------------------------------------------------------
  wire                    release_valid;
  wire [`BFT_GROUP_W-1:0] release_group;
  wire                    ann_room;
  wire                    ann_valid;
  wire [            31:0] ann_pos;
  wire [             4:0] ann_count;

  bft_alloc_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .need_group    (need_grp),
      .assign_valid  (grp_assign),
      .assign_osb    (assign_osb),
      .assign_group  (grp_next),
      .release_valid (release_valid),
      .release_group (release_group),
      .data_room     (data_room),
      .mj_room       (mj_room),
      .issue_valid   (p1_issue),
      .issue_die     (p1_die),
      .issue_pmask   (p1_pmask),
      .issue_sb      (p1_sb),
      .issue_page    (p1_page),
      .issue_group   (p1_grp),
      .issue_class   (p1_class),
      .issue_osb     (p1_osb),
      .issue_urgent  (p1_urgent),
      .issue_mjcnt   (p1_mjcnt),
      .issue_posfirst(p1_posfirst),
      .ann_room      (ann_room),
      .ann_valid     (ann_valid),
      .ann_pos       (ann_pos),
      .ann_count     (ann_count),
      .prg_valid     (prg_valid),
      .prg_ready     (prg_ready),
      .prg_die       (prg_die),
      .prg_pmask     (prg_pmask),
      .prg_block     (prg_block),
      .prg_page      (prg_page),
      .prg_group     (prg_group),
      .prg_class     (prg_class),
      .prg_osb       (prg_osb),
      .prg_urgent    (prg_urgent),
      .mjp_valid     (mjp_valid),
      .mjp_ready     (mjp_ready),
      .mjp_die       (mjp_die),
      .mjp_pmask     (mjp_pmask),
      .mjp_block     (mjp_block),
      .mjp_page      (mjp_page),
      .mjp_group     (mjp_group),
      .mjp_urgent    (mjp_urgent)
  );

  // -------------------------------------------------------------------------
  // Map/journal positions
  // -------------------------------------------------------------------------
  wire        walk_done_valid;
  wire [ 8:0] walk_done_pos;
  wire        walk_mjfail_valid;
  wire        walk_mjfail_ready;
  wire [31:0] walk_mjfail_pos;
  wire        walk_mjfail_copies;
  wire [31:0] walk_mjfail_orig;
  wire        mj_hold;
  wire        mj_round_pad;

  bft_alloc_mj u_mj (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .next_pos      (mj_next_pos),
      .place         (go_mj),
      .jal_ok        (mj_jal_ok),
      .copy_ok       (mj_copy_ok),
      .hold          (mj_hold),
      .round_pad     (mj_round_pad),
      .wr_valid      (p1_valid && p1_mj),
      .wr_pos        (p1_pos),
      .wr_ref        (p1_ref),
      .wr_id         (p1_id),
      .wr_pua        (p1_pua),
      .wr_copy       (p1_copy),
      .wr_last       (p1_last),
      .wr_gen        (p1_gen),
      .copy_valid    (cp_valid),
      .copy_ready    (go_copy),
      .copy_ref      (cp_ref),
      .copy_id       (cp_id),
      .copy_orig     (cp_orig),
      .copy_last     (cp_last),
      .copy_gen      (cp_gen),
      .ann_valid     (ann_valid),
      .ann_room      (ann_room),
      .ann_pos       (ann_pos),
      .ann_count     (ann_count),
      .jpos_valid    (jpos_valid),
      .jpos_id       (jpos_id),
      .jpos_pos      (jpos_pos),
      .jpos_pua      (jpos_pua),
      .done_valid    (walk_done_valid),
      .done_pos      (walk_done_pos),
      .fail_valid    (walk_mjfail_valid),
      .fail_ready    (walk_mjfail_ready),
      .fail_pos      (walk_mjfail_pos),
      .fail_copies   (walk_mjfail_copies),
      .fail_orig     (walk_mjfail_orig),
      .mj_durable_pos(mj_durable_pos)
  );

  // -------------------------------------------------------------------------
  // Status walker
  // -------------------------------------------------------------------------
  wire [3:0] release_tracker;
  wire       release_trk_valid;
  wire       rt_claim;
  wire       walk_fail_event;
  wire       walk_fail_data;
  wire       walk_sumfail;
  wire       walk_flip_queued;

  wire       retry_group_room = (rt_count <= RETRY_DEPTH - 16);

  bft_alloc_walk #(
      .HDR_W  (HDR_W),
      .UNIT_W (UNIT_W),
      .RETRY_W(RETRY_W)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (active),
      .pst_valid        (pst_valid),
      .pst_ready        (pst_ready),
      .pst_opid         (pst_opid),
      .pst_status       (pst_status),
      .pst_die          (pst_die),
      .pst_plane        (pst_plane),
      .hdr_rd_en        (hdr_rd_en),
      .hdr_rd_addr      (hdr_rd_addr),
      .hdr_rd_data      (hdr_rd_data),
      .unit_rd_en       (unit_rd_en),
      .unit_rd_addr     (unit_rd_addr),
      .unit_rd_data     (unit_rd_data),
      .flip_valid       (flip_valid),
      .flip_ready       (flip_ready),
      .flip_slot        (flip_slot),
      .flip_pua         (flip_pua),
      .retry_group_room (retry_group_room),
      .retry_valid      (rt_push),
      .retry_claim      (rt_claim),
      .retry_data       (rt_push_data),
      .done_valid       (walk_done_valid),
      .done_pos         (walk_done_pos),
      .mjfail_valid     (walk_mjfail_valid),
      .mjfail_ready     (walk_mjfail_ready),
      .mjfail_pos       (walk_mjfail_pos),
      .mjfail_copies    (walk_mjfail_copies),
      .mjfail_orig      (walk_mjfail_orig),
      .badmark_valid    (walk_mark_valid),
      .badmark_ready    (walk_mark_ready),
      .badmark_sb       (walk_mark_sb),
      .badmark_index    (walk_mark_index),
      .release_valid    (release_valid),
      .release_group    (release_group),
      .release_trk_valid(release_trk_valid),
      .release_tracker  (release_tracker),
      .bad_valid        (bad_valid),
      .bad_sb           (bad_sb),
      .bad_die          (bad_die),
      .bad_plane        (bad_plane),
      .fail_event       (walk_fail_event),
      .fail_data        (walk_fail_data),
      .sumfail_valid    (walk_sumfail),
      .flip_queued      (walk_flip_queued)
  );

  // running count of flips queued by the walker, in the order bft_wbuf counts them
  reg [15:0] flips_queued_reg;
  reg [15:0] flips_counted_reg;

  always @(posedge clk) begin
    if (!rst_n) flips_queued_reg <= 16'd0;
    else if (walk_flip_queued) flips_queued_reg <= flips_queued_reg + 16'd1;
  end

  // The table's count arrives late and feeds 16 compares, so the trackers see it a cycle
  // later. A close can only wait longer for it.
  always @(posedge clk) begin
    if (!rst_n) flips_counted_reg <= 16'd0;
    else flips_counted_reg <= wcnt_flips;
  end

  // a program failure queues a data superblock for priority GC
  assign gprio_valid = walk_fail_data;
  assign gprio_sb    = bad_sb;

  // -------------------------------------------------------------------------
  // Trackers, close and records
  // -------------------------------------------------------------------------
  assign close_mj = close_area[3:1] == `BFT_OSB_MJ;

  bft_alloc_trk u_trk (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (active),
      .reg_p2l_base     (reg_p2l_base),
      .commit_valid     (commit_valid),
      .commit_sb        (commit_sb),
      .commit_empty     (commit_empty),
      .commit_area      (commit_area),
      .free_found       (trk_free_found),
      .free_index       (trk_free),
      .issue_valid      (p1_issue),
      .issue_tracker    (p1_trk),
      .issue_full       (p1_sb_full),
      .release_valid    (release_trk_valid),
      .release_tracker  (release_tracker),
      .flips_queued     (flips_queued_reg),
      .flips_counted    (flips_counted_reg),
      .sum_first_valid  (p1_table && p1_sum_first),
      .sum_first_tracker(p1_trk),
      .sum_first_pua    (p1_pua),
      .sum_bad_valid    (p1_table && p1_sum_short),
      .sum_bad_tracker  (p1_trk),
      .sum_fail_valid   (walk_sumfail),
      .sum_fail_tracker (release_tracker),
      .dead_valid       (dead_close),
      .dead_tracker     (dead_trk),
      .srw_valid        (srw_valid),
      .srw_ready        (srw_ready),
      .srw_sb           (srw_sb),
      .srw_ref          (srw_ref),
      .srw_done_valid   (srw_done_valid),
      .srw_done_sb      (srw_done_sb),
      .srw_done_ok      (srw_done_ok),
      .srw_done_pua     (srw_done_pua),
      .open_rec_valid   (open_rec_valid),
      .open_rec_ready   (open_rec_ready),
      .open_rec_data    (open_rec_data),
      .arec_valid       (arec_valid),
      .arec_ready       (arec_ready),
      .arec_data        (arec_data),
      .close_valid      (close_valid),
      .close_sb         (close_sb),
      .close_sum_ok     (close_sum_ok),
      .close_sum_pua    (close_sum_pua),
      .close_dead       (close_dead),
      .close_area       (close_area)
  );

  // -------------------------------------------------------------------------
  // Opener, map/journal successor, bad marks and retire finish
  // -------------------------------------------------------------------------
  bft_alloc_start u_start (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .geom_pages        (geom_pages),
      .geom_die_last     (geom_die_last),
      .geom_die_mask     (geom_die_mask),
      .geom_plane_mask   (geom_plane_mask),
      .retired_mask      (retired_mask),
      .rt_valid          (rt_valid),
      .rt_osb            (rt_osb),
      .wq_valid          (wq_valid),
      .wq_osb            (wq_osb),
      .gq_valid          (gq_valid),
      .gq_osb            (gq_osb),
      .jq_valid          (jq_valid),
      .cp_valid          (cp_valid),
      .mj_open           (mj_open),
      .osb_closed        (osb_closed),
      .osb_copy          (osb_copy),
      .osb_padable       (osb_ready & osb_data_ok),
      .area_busy         (area_busy),
      .host_empty        (host_empty),
      .mj_half           (mj_half),
      .strip_allow       (strip_allow),
      .mj_strip          (mj_strip),
      .mj_strip_sb       (mj_strip_sb),
      .mj_strip_planes   (mj_strip_planes),
      .mj_retired_busy   (mj_retired_busy),
      .mj_retired_pad    (mj_retired_pad),
      .trk_free_found    (trk_free_found),
      .trk_free          (trk_free),
      .close_valid       (close_valid),
      .close_area        (close_area),
      .start_valid       (start_valid),
      .start_osb         (start_osb),
      .mj_pre_start      (mj_pre_start),
      .open_abort        (open_abort),
      .commit_valid      (commit_valid),
      .commit_osb        (commit_osb),
      .commit_sb         (commit_sb),
      .commit_empty      (commit_empty),
      .commit_data_units (commit_data_units),
      .commit_area       (commit_area),
      .take_valid        (take_valid),
      .take_ready        (take_ready),
      .take_cold         (take_cold),
      .take_class        (take_class),
      .got_valid         (got_valid),
      .got_sb            (got_sb),
      .badrd_valid       (badrd_valid),
      .badrd_sb          (badrd_sb),
      .badrd_map         (badrd_map),
      .open_rec_valid    (open_rec_valid),
      .open_rec_ready    (open_rec_ready),
      .open_rec_data     (open_rec_data),
      .ctx_commit        (ctx_commit),
      .ctx_osb           (ctx_osb),
      .ctx_sb            (ctx_sb),
      .ctx_trk           (ctx_trk),
      .ctx_good          (ctx_good),
      .ctx_first_die     (ctx_first_die),
      .ctx_first_pmask   (ctx_first_pmask),
      .ctx_empty         (ctx_empty),
      .ctx_data_units    (ctx_data_units),
      .mj_parked         (mj_parked),
      .walk_mark_valid   (walk_mark_valid),
      .walk_mark_ready   (walk_mark_ready),
      .walk_mark_sb      (walk_mark_sb),
      .walk_mark_index   (walk_mark_index),
      .badmark_valid     (badmark_valid),
      .badmark_ready     (badmark_ready),
      .badmark_sb        (badmark_sb),
      .badmark_index     (badmark_index),
      .retire_mark       (retire_mark),
      .finish_any        (finish_any),
      .finish_osb        (finish_osb),
      .open_clear        (open_clear)
  );

  // -------------------------------------------------------------------------
  // Flush and pad control
  // -------------------------------------------------------------------------
  bft_alloc_pad u_pad (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_group_timeout(reg_group_timeout),
      .flush_pad        (flush_pad),
      .pace_stop        (pace_stop),
      .host_idle        (host_idle),
      .host_empty       (host_empty),
      .gc_pad           (gc_pad),
      .mj_urgent        (mj_urgent || mj_round_pad || mj_dead_pad),
      .wa_valid         (wa_valid || wa_gc_valid),
      .wq_valid         (wq_valid || gq_valid),
      .started          (osb_started),
      .padable          (osb_ready & osb_data_ok),
      .go               (go && !sel_mark),
      .go_osb           (sel_osb),
      .go_completes     (cur_completes),
      .pad_any          (pad_any_group),
      .pad_osb          (pad_osb_group)
  );

  // -------------------------------------------------------------------------
  // Host deficit for pacing
  // -------------------------------------------------------------------------
  wire [`BFT_OSB_W-1:0] rt_push_osb = rt_push_data[RETRY_W-1-:`BFT_OSB_W];

  bft_alloc_room u_room (
      .clk           (clk),
      .rst_n         (rst_n),
      .adm_valid     (hadm_valid),
      .adm_osb       (hadm_osb),
      .place_valid   (go_wa),
      .place_osb     (wq_osb[1:0]),
      .retry_push    (rt_claim && !rt_push_osb[2]),
      .retry_push_osb(rt_push_osb[1:0]),
      .retry_pop     (go_retry && !rt_osb[2]),
      .retry_pop_osb (rt_osb[1:0]),
      .room0         (host_room0),
      .room1         (host_room1),
      .room2         (host_room2),
      .room3         (host_room3),
      .cap_valid     (commit_valid && !commit_empty && (commit_osb < `BFT_OSB_MJ)),
      .cap_units     (commit_data_units),
      .host_idle     (host_idle),
      .host_empty    (host_empty),
      .host_fit      (host_fit),
      .host_need     (host_need),
      .host_owe      (host_owe)
  );

  // -------------------------------------------------------------------------
  // Events and fatal status
  // -------------------------------------------------------------------------
  // A pad unit counts when bft_sched reads it for a DATA beat, so padding that a fence keeps
  // off the NAND is not counted. The port reads one unit a cycle.
  reg gt_read_reg;

  always @(posedge clk) begin
    if (!rst_n) gt_read_reg <= 1'b0;
    else gt_read_reg <= gt_rd_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_events <= {`BFT_ALLOC_EVT_W{1'b0}};
      alloc_fatal  <= 1'b0;
    end else begin
      alloc_events[`BFT_AEV_PROGRAM_FAIL] <= walk_fail_event;
      alloc_events[`BFT_AEV_PAD_UNIT]     <= gt_read_reg && gt_rd_pad;
      alloc_events[`BFT_AEV_SB_OPEN]      <= commit_valid && !commit_empty;
      alloc_events[`BFT_AEV_SB_CLOSE]     <= close_valid;
      if (p2l_write_error) alloc_fatal <= 1'b1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, mj_hold};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
