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
    output wire                        prg_urgent,
    input  wire [    `BFT_GROUP_W-1:0] gt_rd_group,
    input  wire [    `BFT_GUNIT_W-1:0] gt_rd_index,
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
  localparam RETRY_DEPTH = 16;

  localparam MJ_INDEX = 6;

  localparam OS_CLOSED = 2'd0;
  localparam OS_OPENING = 2'd1;
  localparam OS_OPEN = 2'd2;

  // summary phases of a data context
  localparam PH_DATA = 2'd0;
  localparam PH_MARK = 2'd1;
  localparam PH_WAIT = 2'd2;
  localparam PH_PLACE = 2'd3;

  localparam KIND_DATA = 2'd0;
  localparam KIND_PAD = 2'd1;
  localparam KIND_MJ = 2'd2;
  localparam KIND_SUM = 2'd3;

  // P2L words for units that hold no host data
  localparam P2L_PAD = 32'hFFFF_FFFF;
  localparam P2L_MJ = 32'hFFFF_FFFE;
  localparam P2L_SUM = 32'hFFFF_FFFD;

  localparam HDR_W = 111;
  localparam UNIT_W = 78;
  localparam RETRY_W = `BFT_OSB_W + `BFT_SLOT_W + `BFT_GMI_W + `BFT_HANDLE_W;

  // No port takes a transfer while reset is asserted. The state behind every
  // port is already reset in the first cycle after it, so that cycle accepts.
  wire                     active = rst_n;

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
  wire [              4:0] rt_count;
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
  // Open superblock contexts
  // -------------------------------------------------------------------------
  reg [              1:0] osb_state_reg      [0:OSBS-1];
  reg [    `BFT_SB_W-1:0] osb_sb_reg         [0:OSBS-1];
  reg [              3:0] osb_trk_reg        [0:OSBS-1];
  reg [`BFT_BADMAP_W-1:0] osb_good_reg       [0:OSBS-1];
  reg [  `BFT_PAGE_W-1:0] osb_page_reg       [0:OSBS-1];
  reg [   `BFT_DIE_W-1:0] osb_die_reg        [0:OSBS-1];
  reg [  `BFT_PLANES-1:0] osb_pmask_reg      [0:OSBS-1];
  reg [ `BFT_PLANE_W-1:0] osb_plane_reg      [0:OSBS-1];
  reg [  `BFT_UNIT_W-1:0] osb_unit_reg       [0:OSBS-1];
  reg [   `BFT_DIE_W-1:0] osb_next_die_reg   [0:OSBS-1];
  reg [  `BFT_PLANES-1:0] osb_next_pmask_reg [0:OSBS-1];
  reg [   `BFT_DIE_W-1:0] osb_first_die_reg  [0:OSBS-1];
  reg [  `BFT_PLANES-1:0] osb_first_pmask_reg[0:OSBS-1];
  reg [ `BFT_GROUP_W-1:0] osb_grp_reg        [0:OSBS-1];
  reg [              4:0] osb_mjcnt_reg      [0:OSBS-1];
  reg [             31:0] osb_posfirst_reg   [0:OSBS-1];
  reg [         OSBS-1:0] osb_next_valid_reg;
  reg [         OSBS-1:0] osb_look_valid_reg;
  reg [         OSBS-1:0] osb_look_pend_reg;
  reg [         OSBS-1:0] osb_grp_valid_reg;
  reg [         OSBS-1:0] osb_started_reg;
  reg [         OSBS-1:0] osb_urgent_reg;
  reg                     mj_copies_reg;
  reg [             31:0] mj_orig_reg;

  // summary state of the data contexts
  reg [              1:0] osb_phase_reg      [0:OSBS-1];
  reg [             23:0] osb_left_reg       [0:OSBS-1];
  reg [  `BFT_PAGE_W-1:0] osb_sumk_reg       [0:OSBS-1];
  reg [`BFT_HANDLE_W-1:0] osb_sumref_reg     [0:OSBS-1];
  reg [         OSBS-1:0] osb_copy_reg;
  reg [         OSBS-1:0] osb_saved_reg;
  reg [  `BFT_PAGE_W-1:0] osb_save_page_reg  [0:OSBS-1];
  reg [   `BFT_DIE_W-1:0] osb_save_die_reg   [0:OSBS-1];
  reg [  `BFT_PLANES-1:0] osb_save_pmask_reg [0:OSBS-1];
  reg [ `BFT_PLANE_W-1:0] osb_save_plane_reg [0:OSBS-1];
  reg [  `BFT_UNIT_W-1:0] osb_save_unit_reg  [0:OSBS-1];
  reg [             15:0] area_busy_reg;

  function [`BFT_PLANE_W-1:0] low_plane;
    input [`BFT_PLANES-1:0] mask;
    integer plane;
    begin
      low_plane = {`BFT_PLANE_W{1'b0}};
      for (plane = `BFT_PLANES - 1; plane >= 0; plane = plane - 1) begin
        if (mask[plane]) low_plane = plane[`BFT_PLANE_W-1:0];
      end
    end
  endfunction

  // bad marks of the status walker and of the opener
  wire                       walk_mark_valid;
  wire                       walk_mark_ready;
  wire    [   `BFT_SB_W-1:0] walk_mark_sb;
  wire    [             7:0] walk_mark_index;
  wire                       open_mark_valid;
  wire                       open_mark_ready;
  wire    [   `BFT_SB_W-1:0] open_mark_sb;
  wire    [             7:0] open_mark_index;

  // failed block reported by the status walker
  wire                       bad_valid;
  wire    [   `BFT_SB_W-1:0] bad_sb;
  wire    [  `BFT_DIE_W-1:0] bad_die;
  wire    [`BFT_PLANE_W-1:0] bad_plane;

  // per-context readiness
  reg     [        OSBS-1:0] osb_open;
  reg     [        OSBS-1:0] osb_completes;
  reg     [        OSBS-1:0] osb_ready;
  reg     [        OSBS-1:0] osb_sum_en;
  reg     [        OSBS-1:0] osb_data_ok;
  reg     [        OSBS-1:0] osb_sum_go;
  reg     [        OSBS-1:0] bad_hit;
  reg     [ `BFT_PLANES-1:0] above_mask;

  integer                    osb;
  integer                    plane_index;
  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      for (plane_index = 0; plane_index < `BFT_PLANES; plane_index = plane_index + 1) begin
        above_mask[plane_index] = (plane_index > osb_plane_reg[osb]);
      end
      osb_open[osb] = (osb_state_reg[osb] == OS_OPEN);
      osb_completes[osb] = (osb_unit_reg[osb] == 2'd3) && !(|(osb_pmask_reg[osb] & above_mask));
      // A context places nothing in the cycle a failed block leaves its map,
      // so the positions taken out are counted against a cursor at rest.
      bad_hit[osb] = bad_valid && osb_open[osb] && (osb_sb_reg[osb] == bad_sb) &&
          (osb_phase_reg[osb] == PH_DATA);
      osb_ready[osb] = osb_open[osb] && osb_grp_valid_reg[osb] && !bad_hit[osb] &&
          (osb_look_valid_reg[osb] || !osb_completes[osb]);
      osb_sum_en[osb] = (osb < MJ_INDEX);
      osb_data_ok[osb] = !osb_sum_en[osb] ||
          ((osb_phase_reg[osb] == PH_DATA) && (osb_left_reg[osb] != 24'd0));
      osb_sum_go[osb] = osb_sum_en[osb] && osb_ready[osb] &&
          ((osb_phase_reg[osb] == PH_MARK) || (osb_phase_reg[osb] == PH_PLACE));
    end
  end

  // -------------------------------------------------------------------------
  // Placement stage 0: pick one unit
  // -------------------------------------------------------------------------
  wire                        mj_jal_ok;
  wire                        mj_copy_ok;
  wire    [             31:0] mj_next_pos;
  wire                        cp_valid;
  wire    [`BFT_HANDLE_W-1:0] cp_ref;
  wire    [              7:0] cp_id;
  wire    [             31:0] cp_orig;
  wire                        cp_last;
  wire    [              3:0] cp_gen;
  wire                        issue_room;
  wire                        p2l_room;
  wire                        pad_any;
  wire    [   `BFT_OSB_W-1:0] pad_osb;
  wire                        pad_any_group;
  wire    [   `BFT_OSB_W-1:0] pad_osb_group;
  reg     [   `BFT_OSB_W-1:0] sum_osb;

  integer                     sum_pick;
  always @(*) begin
    sum_osb = {`BFT_OSB_W{1'b0}};
    for (sum_pick = OSBS - 1; sum_pick >= 0; sum_pick = sum_pick - 1) begin
      if (osb_sum_go[sum_pick]) sum_osb = sum_pick[`BFT_OSB_W-1:0];
    end
  end

  wire place_ok = active && issue_room && p2l_room;
  wire go_retry = place_ok && rt_valid && osb_ready[rt_osb] && osb_data_ok[rt_osb];
  wire go_pad = place_ok && !go_retry && pad_any;
  wire go_sum = place_ok && !go_retry && !go_pad && (|osb_sum_go);
  wire go_copy = place_ok && !go_retry && !go_pad && !go_sum && cp_valid && mj_copy_ok &&
      osb_ready[`BFT_OSB_MJ];
  wire go_jal = place_ok && !go_retry && !go_pad && !go_sum && !go_copy && jq_valid &&
      mj_jal_ok && osb_ready[`BFT_OSB_MJ];
  // Host and GC heads are taken on their own, so either may wait for its
  // superblock without holding up the other.
  wire go_gc = place_ok && !go_retry && !go_pad && !go_sum && !go_copy && !go_jal && gq_valid &&
      osb_ready[gq_osb] && osb_data_ok[gq_osb];
  wire go_wa = place_ok && !go_retry && !go_pad && !go_sum && !go_copy && !go_jal && !go_gc &&
      wq_valid && osb_ready[wq_osb] && osb_data_ok[wq_osb];
  wire go = go_retry || go_pad || go_sum || go_copy || go_jal || go_gc || go_wa;
  wire go_data = go_retry || go_pad || go_gc || go_wa;

  assign rt_pop = go_retry;
  assign jq_pop = go_jal;
  assign wq_pop = go_wa;
  assign gq_pop = go_gc;

  reg  [   `BFT_OSB_W-1:0] sel_osb;
  reg  [              1:0] sel_kind;
  reg  [  `BFT_SLOT_W-1:0] sel_slot;
  reg  [   `BFT_GMI_W-1:0] sel_gmi;
  reg  [`BFT_HANDLE_W-1:0] sel_ref;
  reg  [              7:0] sel_id;
  reg                      sel_urgent;
  reg                      sel_copy;

  wire [              1:0] sum_phase = osb_phase_reg[sum_osb];
  wire                     sum_more = (osb_sumk_reg[sum_osb] < reg_geom_pages);
  wire                     sel_mark = go_sum && (sum_phase == PH_MARK);
  wire                     sel_place = go_sum && (sum_phase == PH_PLACE);

  always @(*) begin
    sel_osb    = wq_osb;
    sel_kind   = KIND_DATA;
    sel_slot   = wq_slot;
    sel_gmi    = wq_gmi;
    sel_ref    = wq_handle;
    sel_id     = jq_id;
    sel_urgent = 1'b0;
    sel_copy   = 1'b0;
    if (go_retry) begin
      sel_osb  = rt_osb;
      sel_slot = rt_slot;
      sel_gmi  = rt_gmi;
      sel_ref  = rt_ref;
    end else if (go_pad) begin
      sel_osb  = pad_osb;
      sel_kind = KIND_PAD;
      sel_ref  = reg_pad_handle;
    end else if (go_sum) begin
      // positions past the last summary unit, if any, are padded
      sel_osb  = sum_osb;
      sel_kind = (sum_phase == PH_MARK || sum_more) ? KIND_SUM : KIND_PAD;
      sel_ref  = sum_more ? osb_sumref_reg[sum_osb] : reg_pad_handle;
    end else if (go_copy) begin
      sel_osb    = `BFT_OSB_MJ;
      sel_kind   = KIND_MJ;
      sel_ref    = cp_ref;
      sel_id     = cp_id;
      sel_urgent = 1'b1;
      sel_copy   = 1'b1;
    end else if (go_jal) begin
      sel_osb    = `BFT_OSB_MJ;
      sel_kind   = KIND_MJ;
      sel_ref    = jq_ref;
      sel_urgent = jq_urgent;
    end else if (go_gc) begin
      sel_osb  = gq_osb;
      sel_slot = gq_slot;
      sel_gmi  = gq_gmi;
      sel_ref  = gq_handle;
    end
  end

  // cursor of the chosen context
  wire    [  `BFT_DIE_W-1:0] cur_die = osb_die_reg[sel_osb];
  wire    [`BFT_PLANE_W-1:0] cur_plane = osb_plane_reg[sel_osb];
  wire    [ `BFT_UNIT_W-1:0] cur_unit = osb_unit_reg[sel_osb];
  wire    [ `BFT_PAGE_W-1:0] cur_page = osb_page_reg[sel_osb];
  wire    [ `BFT_PLANES-1:0] cur_pmask = osb_pmask_reg[sel_osb];
  wire    [   `BFT_SB_W-1:0] cur_sb = osb_sb_reg[sel_osb];
  wire    [             4:0] cur_mjcnt = osb_mjcnt_reg[sel_osb];
  wire                       cur_completes = osb_completes[sel_osb];
  wire                       cur_next_valid = osb_next_valid_reg[sel_osb];
  wire                       cur_last_page = (cur_page + 1'b1 == reg_geom_pages);

  reg     [`BFT_PLANE_W-1:0] np;

  integer                    next_plane;
  always @(*) begin
    np = {`BFT_PLANE_W{1'b0}};
    for (next_plane = `BFT_PLANES - 1; next_plane >= 0; next_plane = next_plane - 1) begin
      if (cur_pmask[next_plane] && (next_plane > cur_plane)) np = next_plane[`BFT_PLANE_W-1:0];
    end
  end

  // Close the P2L beat at the end of each plane pair that the group leaves.
  wire sel_beat_end = (cur_unit == 2'd3) &&
      (cur_plane[0] || cur_completes || (np[1] != cur_plane[1]));
  wire sel_mj = (sel_kind == KIND_MJ);
  wire [4:0] new_mjcnt = cur_mjcnt + {4'd0, sel_mj};
  wire [31:0] new_posfirst = (sel_mj && (cur_mjcnt == 5'd0)) ? mj_next_pos :
      osb_posfirst_reg[sel_osb];
  wire new_urgent = osb_urgent_reg[sel_osb] || sel_urgent ||
      ((sel_osb == `BFT_OSB_MJ) && mj_urgent);
  wire sb_full = cur_completes && !cur_next_valid && cur_last_page;

  // oldest source among the recovery copies of the group
  wire [31:0] orig_diff = cp_orig - mj_orig_reg;
  wire new_copies = mj_copies_reg || sel_copy;
  wire [31:0] new_orig = (sel_copy && (!mj_copies_reg || orig_diff[31])) ? cp_orig : mj_orig_reg;

  reg [`BFT_PCLS_W-1:0] sel_class;

  always @(*) begin
    if (sel_osb == `BFT_OSB_MJ) sel_class = `BFT_PCLS_MJ;
    else if ((sel_osb == `BFT_OSB_GC_HOT) || (sel_osb == `BFT_OSB_GC_COLD))
      sel_class = `BFT_PCLS_GC;
    else sel_class = `BFT_PCLS_HOST;
  end

  // -------------------------------------------------------------------------
  // Placement stage 1 registers
  // -------------------------------------------------------------------------
  reg                     p1_valid_reg;
  reg [   `BFT_OSB_W-1:0] p1_osb_reg;
  reg [ `BFT_GROUP_W-1:0] p1_grp_reg;
  reg [   `BFT_DIE_W-1:0] p1_die_reg;
  reg [ `BFT_PLANE_W-1:0] p1_plane_reg;
  reg [  `BFT_UNIT_W-1:0] p1_unit_reg;
  reg [  `BFT_PAGE_W-1:0] p1_page_reg;
  reg [    `BFT_SB_W-1:0] p1_sb_reg;
  reg [              1:0] p1_kind_reg;
  reg [  `BFT_SLOT_W-1:0] p1_slot_reg;
  reg [   `BFT_GMI_W-1:0] p1_gmi_reg;
  reg [`BFT_HANDLE_W-1:0] p1_ref_reg;
  reg [              7:0] p1_id_reg;
  reg                     p1_beat_end_reg;
  reg                     p1_completes_reg;
  reg                     p1_sb_full_reg;
  reg [              3:0] p1_trk_reg;
  reg [  `BFT_PCLS_W-1:0] p1_class_reg;
  reg [  `BFT_PLANES-1:0] p1_pmask_reg;
  reg                     p1_urgent_reg;
  reg [              4:0] p1_mjcnt_reg;
  reg [             31:0] p1_posfirst_reg;
  reg [             31:0] p1_pos_reg;
  reg                     p1_copy_reg;
  reg                     p1_last_reg;
  reg [              3:0] p1_gen_reg;
  reg                     p1_copies_reg;
  reg [             31:0] p1_orig_min_reg;
  reg                     p1_area_copy_reg;
  reg                     p1_mark_reg;
  reg                     p1_place_reg;
  reg                     p1_sum_first_reg;
  reg                     p1_sum_short_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= go;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      p1_osb_reg       <= sel_osb;
      p1_grp_reg       <= osb_grp_reg[sel_osb];
      p1_die_reg       <= cur_die;
      p1_plane_reg     <= cur_plane;
      p1_unit_reg      <= cur_unit;
      p1_page_reg      <= cur_page;
      p1_sb_reg        <= cur_sb;
      p1_kind_reg      <= sel_kind;
      p1_slot_reg      <= sel_slot;
      p1_gmi_reg       <= sel_gmi;
      p1_ref_reg       <= sel_ref;
      p1_id_reg        <= sel_id;
      p1_beat_end_reg  <= sel_beat_end;
      p1_completes_reg <= cur_completes;
      p1_sb_full_reg   <= sb_full;
      p1_trk_reg       <= osb_trk_reg[sel_osb];
      p1_class_reg     <= sel_class;
      p1_pmask_reg     <= cur_pmask;
      p1_urgent_reg    <= new_urgent;
      p1_mjcnt_reg     <= new_mjcnt;
      p1_posfirst_reg  <= new_posfirst;
      p1_pos_reg       <= mj_next_pos;
      p1_copy_reg      <= sel_copy;
      p1_last_reg      <= cp_last;
      p1_gen_reg       <= cp_gen;
      p1_copies_reg    <= new_copies;
      p1_orig_min_reg  <= new_orig;
      p1_area_copy_reg <= osb_copy_reg[sel_osb];
      p1_mark_reg      <= sel_mark;
      p1_place_reg     <= sel_place;
      p1_sum_first_reg <= sel_place && (osb_sumk_reg[sel_osb] == {`BFT_PAGE_W{1'b0}});
      p1_sum_short_reg <= sel_place && sb_full && (osb_sumk_reg[sel_osb] + 1'b1 < reg_geom_pages);
    end
  end

  wire [`BFT_PUA_W-1:0] p1_pua = {p1_die_reg, p1_plane_reg, p1_sb_reg, p1_page_reg, p1_unit_reg};
  wire [3:0] p1_index = {p1_plane_reg, p1_unit_reg};
  wire p1_mj = (p1_kind_reg == KIND_MJ);
  wire p1_ddr = p1_mj || (p1_kind_reg == KIND_SUM);
  // A marking pass only writes P2L words, so it leaves no unit and no group.
  wire p1_table = p1_valid_reg && !p1_mark_reg;
  wire p1_issue = p1_table && p1_completes_reg;

  // -------------------------------------------------------------------------
  // Group table, unit table and group headers
  // -------------------------------------------------------------------------
  wire [UNIT_W-1:0] unit_wdata = {
    p1_kind_reg,
    p1_mj ? {3'd0, p1_pos_reg[8:0]} : p1_slot_reg,
    p1_mj ? {23'd0, p1_id_reg} : p1_gmi_reg,
    p1_mj,
    p1_ref_reg
  };
  wire [HDR_W-1:0] hdr_wdata = {
    p1_copies_reg,
    p1_orig_min_reg,
    p1_osb_reg,
    p1_class_reg,
    p1_die_reg,
    p1_pmask_reg,
    p1_sb_reg,
    p1_page_reg,
    p1_trk_reg,
    p1_mjcnt_reg,
    p1_posfirst_reg
  };

  bft_ram_1r1w #(
      .WIDTH(`BFT_HANDLE_W + 1),
      .DEPTH(`BFT_GROUPS * `BFT_GROUP_UNITS)
  ) u_gt_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr({gt_rd_group, gt_rd_index}),
      .rd_data({gt_rd_kind, gt_rd_ref}),
      .wr_en  (p1_table),
      .wr_addr({p1_grp_reg, p1_index}),
      .wr_data({p1_ddr, p1_ref_reg})
  );

  wire              unit_rd_en;
  wire [      11:0] unit_rd_addr;
  wire [UNIT_W-1:0] unit_rd_data;
  wire              hdr_rd_en;
  wire [       7:0] hdr_rd_addr;
  wire [ HDR_W-1:0] hdr_rd_data;

  bft_ram_1r1w #(
      .WIDTH(UNIT_W),
      .DEPTH(`BFT_GROUPS * `BFT_GROUP_UNITS)
  ) u_unit_ram (
      .clk    (clk),
      .rd_en  (unit_rd_en),
      .rd_addr(unit_rd_addr),
      .rd_data(unit_rd_data),
      .wr_en  (p1_table),
      .wr_addr({p1_grp_reg, p1_index}),
      .wr_data(unit_wdata)
  );

  bft_ram_1r1w #(
      .WIDTH(HDR_W),
      .DEPTH(`BFT_GROUPS)
  ) u_hdr_ram (
      .clk    (clk),
      .rd_en  (hdr_rd_en),
      .rd_addr(hdr_rd_addr),
      .rd_data(hdr_rd_data),
      .wr_en  (p1_issue),
      .wr_addr(p1_grp_reg),
      .wr_data(hdr_wdata)
  );

  // -------------------------------------------------------------------------
  // P2L log: a placing pass writes nothing, its words went in while marking
  // -------------------------------------------------------------------------
  reg [31:0] p1_p2l_entry;

  always @(*) begin
    case (p1_kind_reg)
      KIND_DATA: p1_p2l_entry = {1'b0, p1_gmi_reg};
      KIND_MJ:   p1_p2l_entry = P2L_MJ;
      KIND_SUM:  p1_p2l_entry = P2L_SUM;
      default:   p1_p2l_entry = P2L_PAD;
    endcase
  end

  wire [OSBS-1:0] p2l_busy;
  wire            p2l_write_error;

  bft_alloc_p2l u_p2l (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .reg_p2l_base  (reg_p2l_base),
      .in_room       (p2l_room),
      .in_valid      (p1_valid_reg && !p1_place_reg),
      .in_osb        (p1_osb_reg),
      .in_copy       (p1_area_copy_reg),
      .in_index      ({p1_page_reg, p1_die_reg, p1_plane_reg, p1_unit_reg}),
      .in_entry      (p1_p2l_entry),
      .in_beat_end   (p1_beat_end_reg),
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
  wire                    grp_assign;
  wire [  `BFT_OSB_W-1:0] assign_osb;
  wire [`BFT_GROUP_W-1:0] grp_next;
  wire                    release_valid;
  wire [`BFT_GROUP_W-1:0] release_group;
  wire                    ann_room;
  wire                    ann_valid;
  wire [            31:0] ann_pos;
  wire [             4:0] ann_count;
  reg  [        OSBS-1:0] need_grp;

  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1)
    need_grp[osb] = osb_open[osb] && !osb_grp_valid_reg[osb];
  end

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
      .issue_room    (issue_room),
      .issue_valid   (p1_issue),
      .issue_die     (p1_die_reg),
      .issue_pmask   (p1_pmask_reg),
      .issue_sb      (p1_sb_reg),
      .issue_page    (p1_page_reg),
      .issue_group   (p1_grp_reg),
      .issue_class   (p1_class_reg),
      .issue_urgent  (p1_urgent_reg),
      .issue_mjcnt   (p1_mjcnt_reg),
      .issue_posfirst(p1_posfirst_reg),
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
      .prg_urgent    (prg_urgent)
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

  bft_alloc_mj u_mj (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .next_pos      (mj_next_pos),
      .place         (go && (sel_kind == KIND_MJ)),
      .jal_ok        (mj_jal_ok),
      .copy_ok       (mj_copy_ok),
      .hold          (mj_hold),
      .wr_valid      (p1_valid_reg && p1_mj),
      .wr_pos        (p1_pos_reg),
      .wr_ref        (p1_ref_reg),
      .wr_id         (p1_id_reg),
      .wr_pua        (p1_pua),
      .wr_copy       (p1_copy_reg),
      .wr_last       (p1_last_reg),
      .wr_gen        (p1_gen_reg),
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
  wire       walk_fail_event;
  wire       walk_fail_data;
  wire       walk_sumfail;
  wire       walk_flip_queued;

  // the walker may still push two units after a read it starts now
  wire       retry_room = (rt_count < RETRY_DEPTH - 3);

  bft_alloc_walk #(
      .HDR_W  (HDR_W),
      .UNIT_W (UNIT_W),
      .RETRY_W(RETRY_W)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .pst_valid      (pst_valid),
      .pst_ready      (pst_ready),
      .pst_opid       (pst_opid),
      .pst_status     (pst_status),
      .pst_die        (pst_die),
      .pst_plane      (pst_plane),
      .hdr_rd_en      (hdr_rd_en),
      .hdr_rd_addr    (hdr_rd_addr),
      .hdr_rd_data    (hdr_rd_data),
      .unit_rd_en     (unit_rd_en),
      .unit_rd_addr   (unit_rd_addr),
      .unit_rd_data   (unit_rd_data),
      .flip_valid     (flip_valid),
      .flip_ready     (flip_ready),
      .flip_slot      (flip_slot),
      .flip_pua       (flip_pua),
      .retry_room     (retry_room),
      .retry_valid    (rt_push),
      .retry_data     (rt_push_data),
      .done_valid     (walk_done_valid),
      .done_pos       (walk_done_pos),
      .mjfail_valid   (walk_mjfail_valid),
      .mjfail_ready   (walk_mjfail_ready),
      .mjfail_pos     (walk_mjfail_pos),
      .mjfail_copies  (walk_mjfail_copies),
      .mjfail_orig    (walk_mjfail_orig),
      .badmark_valid  (walk_mark_valid),
      .badmark_ready  (walk_mark_ready),
      .badmark_sb     (walk_mark_sb),
      .badmark_index  (walk_mark_index),
      .release_valid  (release_valid),
      .release_group  (release_group),
      .release_tracker(release_tracker),
      .bad_valid      (bad_valid),
      .bad_sb         (bad_sb),
      .bad_die        (bad_die),
      .bad_plane      (bad_plane),
      .fail_event     (walk_fail_event),
      .fail_data      (walk_fail_data),
      .sumfail_valid  (walk_sumfail),
      .flip_queued    (walk_flip_queued)
  );

  // running count of flips queued by the walker, in the order bft_wbuf counts them
  reg [15:0] flips_queued_reg;

  always @(posedge clk) begin
    if (!rst_n) flips_queued_reg <= 16'd0;
    else if (walk_flip_queued) flips_queued_reg <= flips_queued_reg + 16'd1;
  end

  // a program failure queues a data superblock for priority GC
  assign gprio_valid = walk_fail_data;
  assign gprio_sb    = bad_sb;

  // -------------------------------------------------------------------------
  // Trackers, close and records
  // -------------------------------------------------------------------------
  wire                  trk_free_found;
  wire [           3:0] trk_free;
  wire                  open_rec_valid;
  wire                  open_rec_ready;
  wire [`BFT_REC_W-1:0] open_rec_data;
  wire                  commit_valid;
  wire [`BFT_OSB_W-1:0] commit_osb;
  wire [ `BFT_SB_W-1:0] commit_sb;
  wire                  commit_empty;
  wire [           3:0] close_area;
  assign close_mj = close_area[3:1] == `BFT_OSB_MJ;
  wire [3:0] commit_area = {commit_osb, !osb_copy_reg[commit_osb]};

  bft_alloc_trk u_trk (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (active),
      .commit_valid     (commit_valid),
      .commit_sb        (commit_sb),
      .commit_empty     (commit_empty),
      .commit_area      (commit_area),
      .free_found       (trk_free_found),
      .free_index       (trk_free),
      .issue_valid      (p1_issue),
      .issue_tracker    (p1_trk_reg),
      .issue_full       (p1_sb_full_reg),
      .release_valid    (release_valid),
      .release_tracker  (release_tracker),
      .flips_queued     (flips_queued_reg),
      .flips_counted    (wcnt_flips),
      .sum_first_valid  (p1_table && p1_sum_first_reg),
      .sum_first_tracker(p1_trk_reg),
      .sum_first_pua    (p1_pua),
      .sum_bad_valid    (p1_table && p1_sum_short_reg),
      .sum_bad_tracker  (p1_trk_reg),
      .sum_fail_valid   (walk_sumfail),
      .sum_fail_tracker (release_tracker),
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
      .close_area       (close_area)
  );

  // -------------------------------------------------------------------------
  // Opener: a context opens only once the P2L area it is due to use is free
  // -------------------------------------------------------------------------
  wire start_valid;
  wire [`BFT_OSB_W-1:0] start_osb;
  wire open_abort;
  wire host_idle;
  wire [`BFT_BADMAP_W-1:0] commit_good;
  wire [`BFT_DIE_W-1:0] commit_first_die;
  wire [`BFT_PLANES-1:0] commit_first_pmask;
  wire [23:0] commit_data_units;
  reg [OSBS-1:0] open_request;
  reg [OSBS-1:0] area_free;
  reg opener_busy_reg;

  // Map/journal successor. Once the stream is half way through superblock X
  // we take its successor Y, append SB_OPEN(Y) and NEXT_MAP_SB(Y), and park Y
  // until X is full. bft_jrnl forces the record's unit out, so it is placed
  // with about half of X still ahead of it.
  reg mj_pre_reg;
  reg mj_park_reg;
  reg [`BFT_SB_W-1:0] mj_park_sb_reg;
  reg [3:0] mj_park_trk_reg;
  reg [`BFT_BADMAP_W-1:0] mj_park_good_reg;
  reg [`BFT_DIE_W-1:0] mj_park_first_die_reg;
  reg [`BFT_PLANES-1:0] mj_park_first_pmask_reg;
  reg mj_park_empty_reg;
  wire mj_is_open = (osb_state_reg[`BFT_OSB_MJ] == OS_OPEN);
  wire mj_half = (osb_page_reg[`BFT_OSB_MJ] >= {1'b0, reg_geom_pages[11:1]});
  wire mj_pre_start = start_valid && (start_osb == `BFT_OSB_MJ) && mj_is_open;
  wire mj_park = commit_valid && (commit_osb == `BFT_OSB_MJ) && mj_pre_reg && mj_is_open;
  wire mj_unpark = mj_park_reg && !commit_valid && (osb_state_reg[`BFT_OSB_MJ] == OS_CLOSED);

  // context commit: an open, or a parked successor taking over
  wire ctx_commit = (commit_valid && !mj_park) || mj_unpark;
  wire [`BFT_OSB_W-1:0] ctx_osb = mj_unpark ? `BFT_OSB_MJ : commit_osb;
  wire [`BFT_SB_W-1:0] ctx_sb = mj_unpark ? mj_park_sb_reg : commit_sb;
  wire [3:0] ctx_trk = mj_unpark ? mj_park_trk_reg : trk_free;
  wire [`BFT_BADMAP_W-1:0] ctx_good = mj_unpark ? mj_park_good_reg : commit_good;
  wire [`BFT_DIE_W-1:0] ctx_first_die = mj_unpark ? mj_park_first_die_reg : commit_first_die;
  wire [`BFT_PLANES-1:0] ctx_first_pmask = mj_unpark ? mj_park_first_pmask_reg : commit_first_pmask;
  wire ctx_empty = mj_unpark ? mj_park_empty_reg : commit_empty;
  wire [23:0] ctx_data_units = mj_unpark ? 24'd0 : commit_data_units;

  always @(posedge clk) begin
    if (!rst_n) begin
      mj_pre_reg  <= 1'b0;
      mj_park_reg <= 1'b0;
    end else begin
      if (mj_pre_start) mj_pre_reg <= 1'b1;
      else if (commit_valid && (commit_osb == `BFT_OSB_MJ)) mj_pre_reg <= 1'b0;
      if (mj_park) mj_park_reg <= 1'b1;
      else if (mj_unpark) mj_park_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mj_park) begin
      mj_park_sb_reg          <= commit_sb;
      mj_park_trk_reg         <= trk_free;
      mj_park_good_reg        <= commit_good;
      mj_park_first_die_reg   <= commit_first_die;
      mj_park_first_pmask_reg <= commit_first_pmask;
      mj_park_empty_reg       <= commit_empty;
    end
  end

  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      open_request[osb] = 1'b0;
      area_free[osb] = !area_busy_reg[{osb[2:0], !osb_copy_reg[osb]}];
    end
    if (!opener_busy_reg && !start_valid) begin
      if (rt_valid && (osb_state_reg[rt_osb] == OS_CLOSED)) open_request[rt_osb] = 1'b1;
      if (wq_valid && (osb_state_reg[wq_osb] == OS_CLOSED)) open_request[wq_osb] = 1'b1;
      if (gq_valid && (osb_state_reg[gq_osb] == OS_CLOSED)) open_request[gq_osb] = 1'b1;
      if ((jq_valid || cp_valid) && (osb_state_reg[`BFT_OSB_MJ] == OS_CLOSED) && !mj_park_reg)
        open_request[`BFT_OSB_MJ] = 1'b1;
      if (mj_is_open && mj_half && !mj_pre_reg && !mj_park_reg) open_request[`BFT_OSB_MJ] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) opener_busy_reg <= 1'b0;
    else if (commit_valid || open_abort) opener_busy_reg <= 1'b0;
    else if (start_valid) opener_busy_reg <= 1'b1;
  end

  bft_alloc_open u_open (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .reg_geom_dies     (reg_geom_dies),
      .reg_geom_planes   (reg_geom_planes),
      .reg_geom_pages    (reg_geom_pages),
      .retired_mask      (retired_mask),
      .open_request      (open_request & area_free),
      .tracker_free      (trk_free_found),
      .next_record       (mj_is_open),
      .start_valid       (start_valid),
      .start_osb         (start_osb),
      .abort_valid       (open_abort),
      .take_valid        (take_valid),
      .take_ready        (take_ready),
      .take_cold         (take_cold),
      .take_class        (take_class),
      .got_valid         (got_valid),
      .got_sb            (got_sb),
      .badrd_valid       (badrd_valid),
      .badrd_sb          (badrd_sb),
      .badrd_map         (badrd_map),
      .rec_valid         (open_rec_valid),
      .rec_ready         (open_rec_ready),
      .rec_data          (open_rec_data),
      .commit_valid      (commit_valid),
      .commit_osb        (commit_osb),
      .commit_sb         (commit_sb),
      .commit_good       (commit_good),
      .commit_first_die  (commit_first_die),
      .commit_first_pmask(commit_first_pmask),
      .commit_empty      (commit_empty),
      .commit_data_units (commit_data_units),
      .mark_valid        (open_mark_valid),
      .mark_ready        (open_mark_ready),
      .mark_sb           (open_mark_sb),
      .mark_index        (open_mark_index)
  );

  // Bad marks: a failed block first, then the retired planes of a new superblock. An opener
  // mark already offered keeps the port until it is taken, so the payload holds under a stall.
  reg  open_mark_hold_reg;
  wire open_mark_sel = open_mark_valid && (!walk_mark_valid || open_mark_hold_reg);

  always @(posedge clk) begin
    if (!rst_n) open_mark_hold_reg <= 1'b0;
    else open_mark_hold_reg <= open_mark_sel && !badmark_ready;
  end

  assign walk_mark_ready = badmark_ready && !open_mark_sel;
  assign open_mark_ready = badmark_ready && open_mark_sel;
  assign badmark_valid   = walk_mark_valid || open_mark_valid;
  assign badmark_sb      = open_mark_sel ? open_mark_sb : walk_mark_sb;
  assign badmark_index   = open_mark_sel ? open_mark_index : walk_mark_index;
  assign retire_mark     = open_mark_valid && open_mark_ready;

  // A data superblock open when the retired mask changes may hold units on the new die. It is
  // padded to its close, so the drain can take it as CLOSED even when no traffic comes.
  reg     [ `BFT_DIES-1:0] retired_seen_reg;
  reg     [      OSBS-1:0] finish_reg;
  wire                     retired_change = retired_mask != retired_seen_reg;
  wire    [      OSBS-1:0] finish_pad = finish_reg & osb_ready & osb_data_ok;
  reg     [`BFT_OSB_W-1:0] finish_osb;

  integer                  finish_pick;
  always @(*) begin
    finish_osb = {`BFT_OSB_W{1'b0}};
    for (finish_pick = OSBS - 1; finish_pick >= 0; finish_pick = finish_pick - 1) begin
      if (finish_pad[finish_pick]) finish_osb = finish_pick[`BFT_OSB_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retired_seen_reg <= {`BFT_DIES{1'b0}};
      finish_reg       <= {OSBS{1'b0}};
    end else begin
      retired_seen_reg <= retired_mask;
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        if (retired_change && (osb < MJ_INDEX) && (osb_state_reg[osb] != OS_CLOSED))
          finish_reg[osb] <= 1'b1;
        else if (osb_state_reg[osb] == OS_CLOSED) finish_reg[osb] <= 1'b0;
      end
    end
  end

  // The context closes at its last placement but the table row stays OPEN until the close, so
  // open_clear also waits for the close of every data area busy at the change.
  reg  [2*OSBS-1:0] finish_area_reg;
  wire [2*OSBS-1:0] close_hit = close_valid ? ({{(2 * OSBS - 1) {1'b0}}, 1'b1} << close_area) : {(2 * OSBS) {1'b0}};
  wire [2*OSBS-1:0] commit_hit = commit_valid ? ({{(2 * OSBS - 1) {1'b0}}, 1'b1} << commit_area) : {(2 * OSBS) {1'b0}};

  integer area;
  always @(posedge clk) begin
    if (!rst_n) begin
      finish_area_reg <= {(2 * OSBS) {1'b0}};
    end else begin
      for (area = 0; area < 2 * OSBS; area = area + 1) begin
        if (close_hit[area]) finish_area_reg[area] <= 1'b0;
        else if ((area < 2 * MJ_INDEX) && ((retired_change && area_busy_reg[area]) ||
                 (commit_hit[area] && (retired_change || finish_reg[area/2]))))
          finish_area_reg[area] <= 1'b1;
      end
    end
  end

  assign open_clear = (finish_reg == {OSBS{1'b0}}) && (finish_area_reg == {(2 * OSBS) {1'b0}}) &&
      !retired_change;
  assign pad_any    = pad_any_group || (finish_pad != {OSBS{1'b0}});
  assign pad_osb    = pad_any_group ? pad_osb_group : finish_osb;

  // -------------------------------------------------------------------------
  // Lookahead
  // -------------------------------------------------------------------------
  reg                       look_pick_found;
  reg     [ `BFT_OSB_W-1:0] look_pick;
  reg     [       OSBS-1:0] look_restart;
  reg     [       OSBS-1:0] sum_restore;
  wire                      look_valid;
  wire    [ `BFT_OSB_W-1:0] look_osb;
  wire                      look_next_found;
  wire    [ `BFT_DIE_W-1:0] look_next_die;
  wire    [`BFT_PLANES-1:0] look_next_pmask;
  wire    [ `BFT_DIE_W-1:0] look_first_die;
  wire    [`BFT_PLANES-1:0] look_first_pmask;

  integer                   look_index;
  always @(*) begin
    for (look_index = 0; look_index < OSBS; look_index = look_index + 1) begin
      sum_restore[look_index] = osb_sum_en[look_index] &&
          (osb_phase_reg[look_index] == PH_WAIT) && !p2l_busy[look_index];
      look_restart[look_index] = bad_hit[look_index] || sum_restore[look_index] ||
          (go && cur_completes && (sel_osb == look_index[2:0])) ||
          (ctx_commit && (ctx_osb == look_index[2:0]));
    end
  end

  always @(*) begin
    look_pick_found = 1'b0;
    look_pick       = {`BFT_OSB_W{1'b0}};
    for (look_index = OSBS - 1; look_index >= 0; look_index = look_index - 1) begin
      if (osb_look_pend_reg[look_index] && osb_open[look_index]) begin
        look_pick_found = 1'b1;
        look_pick       = look_index[`BFT_OSB_W-1:0];
      end
    end
  end

  bft_alloc_look u_look (
      .clk               (clk),
      .rst_n             (rst_n),
      .pick_valid        (look_pick_found),
      .pick_osb          (look_pick),
      .pick_good         (osb_good_reg[look_pick]),
      .pick_die          (osb_die_reg[look_pick]),
      .restart           (look_restart),
      .result_valid      (look_valid),
      .result_osb        (look_osb),
      .result_next_found (look_next_found),
      .result_next_die   (look_next_die),
      .result_next_pmask (look_next_pmask),
      .result_first_die  (look_first_die),
      .result_first_pmask(look_first_pmask)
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
      .gc_pad           (gc_pad),
      .mj_urgent        (mj_urgent),
      .wa_valid         (wa_valid || wa_gc_valid),
      .wq_valid         (wq_valid || gq_valid),
      .started          (osb_started_reg),
      .padable          (osb_ready & osb_data_ok),
      .go               (go && !sel_mark),
      .go_osb           (sel_osb),
      .go_completes     (cur_completes),
      .pad_any          (pad_any_group),
      .pad_osb          (pad_osb_group)
  );

  // -------------------------------------------------------------------------
  // Data positions left before the summary
  // -------------------------------------------------------------------------
  // A block that fails mid-superblock takes its later pages out of the
  // positions still ahead, so the summary still lands on the last ones.
  reg [23:0] left_next [0:OSBS-1];
  reg [13:0] removed;
  reg [24:0] left_diff;

  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      removed = 14'd0;
      if (bad_hit[osb] && osb_good_reg[osb][{bad_die, bad_plane}]) begin
        removed = {reg_geom_pages - 12'd1 - osb_page_reg[osb], 2'b00} +
            ((bad_die > osb_die_reg[osb]) ? 14'd4 : 14'd0);
      end
      left_diff = {1'b0, osb_left_reg[osb]} - {11'd0, removed} -
          {24'd0, go_data && (sel_osb == osb[2:0])};
      left_next[osb] = left_diff[24] ? 24'd0 : left_diff[23:0];
    end
  end

  // -------------------------------------------------------------------------
  // Host deficit for pacing
  // -------------------------------------------------------------------------
  assign mj_parked = mj_park_reg;

  reg [23:0] host_room[0:3];

  integer host;
  always @(*) begin
    for (host = 0; host < 4; host = host + 1) begin
      host_room[host] = (osb_open[host] && (osb_phase_reg[host] == PH_DATA)) ?
          osb_left_reg[host] : 24'd0;
    end
  end

  wire [`BFT_OSB_W-1:0] rt_push_osb = rt_push_data[RETRY_W-1-:`BFT_OSB_W];

  bft_alloc_room u_room (
      .clk           (clk),
      .rst_n         (rst_n),
      .adm_valid     (hadm_valid),
      .adm_osb       (hadm_osb),
      .place_valid   (go_wa),
      .place_osb     (wq_osb[1:0]),
      .retry_push    (rt_push && !rt_push_osb[2]),
      .retry_push_osb(rt_push_osb[1:0]),
      .retry_pop     (go_retry && !rt_osb[2]),
      .retry_pop_osb (rt_osb[1:0]),
      .room0         (host_room[0]),
      .room1         (host_room[1]),
      .room2         (host_room[2]),
      .room3         (host_room[3]),
      .cap_valid     (commit_valid && !commit_empty && (commit_osb < `BFT_OSB_MJ)),
      .cap_units     (commit_data_units),
      .host_idle     (host_idle),
      .host_fit      (host_fit),
      .host_need     (host_need)
  );

  // -------------------------------------------------------------------------
  // Context updates
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        osb_state_reg[osb] <= OS_CLOSED;
        osb_mjcnt_reg[osb] <= 5'd0;
        osb_phase_reg[osb] <= PH_DATA;
        osb_left_reg[osb]  <= 24'd0;
      end
      osb_next_valid_reg <= {OSBS{1'b0}};
      osb_look_valid_reg <= {OSBS{1'b0}};
      osb_look_pend_reg  <= {OSBS{1'b0}};
      osb_grp_valid_reg  <= {OSBS{1'b0}};
      osb_started_reg    <= {OSBS{1'b0}};
      osb_urgent_reg     <= {OSBS{1'b0}};
      osb_copy_reg       <= {OSBS{1'b1}};
      osb_saved_reg      <= {OSBS{1'b0}};
      area_busy_reg      <= 16'd0;
      mj_copies_reg      <= 1'b0;
    end else begin
      // opener; a successor's open leaves the open map/journal context alone
      if (start_valid && !mj_pre_start) osb_state_reg[start_osb] <= OS_OPENING;
      if (open_abort) osb_state_reg[start_osb] <= OS_CLOSED;

      // P2L areas
      if (close_valid) area_busy_reg[close_area] <= 1'b0;
      if (commit_valid) area_busy_reg[commit_area] <= 1'b1;

      // lookahead pick and result
      if (look_pick_found) osb_look_pend_reg[look_pick] <= 1'b0;
      if (look_valid && !osb_look_pend_reg[look_osb]) begin
        osb_look_valid_reg[look_osb]  <= 1'b1;
        osb_next_valid_reg[look_osb]  <= look_next_found;
        osb_next_die_reg[look_osb]    <= look_next_die;
        osb_next_pmask_reg[look_osb]  <= look_next_pmask;
        osb_first_die_reg[look_osb]   <= look_first_die;
        osb_first_pmask_reg[look_osb] <= look_first_pmask;
      end

      // group id
      if (grp_assign) begin
        osb_grp_valid_reg[assign_osb] <= 1'b1;
        osb_grp_reg[assign_osb]       <= grp_next;
      end

      // A failed block leaves the good map and later groups see it after a
      // fresh lookahead. Once the summary has started the map stays as it was,
      // so both summary passes walk the same positions.
      if (bad_valid) begin
        for (osb = 0; osb < OSBS; osb = osb + 1) begin
          if (bad_hit[osb]) begin
            osb_good_reg[osb][{bad_die, bad_plane}] <= 1'b0;
            osb_look_valid_reg[osb]                 <= 1'b0;
            osb_look_pend_reg[osb]                  <= 1'b1;
          end
        end
      end

      // summary phases: mark the P2L words, wait for their responses, place
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        if (osb_sum_en[osb]) begin
          osb_left_reg[osb] <= left_next[osb];
          if (osb_open[osb] && (osb_phase_reg[osb] == PH_DATA) && (left_next[osb] == 24'd0))
            osb_phase_reg[osb] <= PH_MARK;
          if (sum_restore[osb]) begin
            osb_phase_reg[osb] <= PH_PLACE;
            osb_page_reg[osb] <= osb_save_page_reg[osb];
            osb_die_reg[osb] <= osb_save_die_reg[osb];
            osb_pmask_reg[osb] <= osb_save_pmask_reg[osb];
            osb_plane_reg[osb] <= osb_save_plane_reg[osb];
            osb_unit_reg[osb] <= osb_save_unit_reg[osb];
            osb_look_valid_reg[osb] <= 1'b0;
            osb_look_pend_reg[osb] <= 1'b1;
            osb_sumk_reg[osb] <= {`BFT_PAGE_W{1'b0}};
            osb_sumref_reg[osb] <= {
              4'd0, reg_p2l_base + {12'd0, osb[2:0], osb_copy_reg[osb], 12'd0}
            };
          end
        end
      end

      // recovery copies of the open map/journal group
      if (ctx_commit && (ctx_osb == `BFT_OSB_MJ)) mj_copies_reg <= 1'b0;
      if (go && (sel_osb == `BFT_OSB_MJ)) begin
        mj_copies_reg <= new_copies && !cur_completes;
        mj_orig_reg   <= new_orig;
      end

      // placement: the cursor moves for every unit, marking ones included
      if (go) begin
        if (!cur_completes) begin
          if (cur_unit != 2'd3) begin
            osb_unit_reg[sel_osb] <= cur_unit + 1'b1;
          end else begin
            osb_unit_reg[sel_osb]  <= {`BFT_UNIT_W{1'b0}};
            osb_plane_reg[sel_osb] <= np;
          end
        end else begin
          osb_unit_reg[sel_osb]       <= {`BFT_UNIT_W{1'b0}};
          osb_look_valid_reg[sel_osb] <= 1'b0;
          osb_look_pend_reg[sel_osb]  <= 1'b1;
          if (cur_next_valid) begin
            osb_die_reg[sel_osb]   <= osb_next_die_reg[sel_osb];
            osb_pmask_reg[sel_osb] <= osb_next_pmask_reg[sel_osb];
            osb_plane_reg[sel_osb] <= low_plane(osb_next_pmask_reg[sel_osb]);
          end else if (!cur_last_page) begin
            osb_page_reg[sel_osb]  <= cur_page + 1'b1;
            osb_die_reg[sel_osb]   <= osb_first_die_reg[sel_osb];
            osb_pmask_reg[sel_osb] <= osb_first_pmask_reg[sel_osb];
            osb_plane_reg[sel_osb] <= low_plane(osb_first_pmask_reg[sel_osb]);
          end else if (sel_mark) begin
            osb_phase_reg[sel_osb] <= PH_WAIT;
          end else begin
            osb_state_reg[sel_osb] <= OS_CLOSED;
          end
        end

        if (!sel_mark) begin
          if (!cur_completes) begin
            osb_started_reg[sel_osb]  <= 1'b1;
            osb_urgent_reg[sel_osb]   <= new_urgent;
            osb_mjcnt_reg[sel_osb]    <= new_mjcnt;
            osb_posfirst_reg[sel_osb] <= new_posfirst;
          end else begin
            osb_started_reg[sel_osb]   <= 1'b0;
            osb_urgent_reg[sel_osb]    <= 1'b0;
            osb_mjcnt_reg[sel_osb]     <= 5'd0;
            osb_grp_valid_reg[sel_osb] <= 1'b0;
          end
        end

        // the first marked position is where summary unit 0 goes
        if (sel_mark && !osb_saved_reg[sel_osb]) begin
          osb_saved_reg[sel_osb]      <= 1'b1;
          osb_save_page_reg[sel_osb]  <= cur_page;
          osb_save_die_reg[sel_osb]   <= cur_die;
          osb_save_pmask_reg[sel_osb] <= cur_pmask;
          osb_save_plane_reg[sel_osb] <= cur_plane;
          osb_save_unit_reg[sel_osb]  <= cur_unit;
        end

        if (sel_place) begin
          osb_sumk_reg[sel_osb]   <= osb_sumk_reg[sel_osb] + 1'b1;
          osb_sumref_reg[sel_osb] <= osb_sumref_reg[sel_osb] + 1'b1;
        end
      end

      if (ctx_commit) begin
        osb_state_reg[ctx_osb]      <= ctx_empty ? OS_CLOSED : OS_OPEN;
        osb_page_reg[ctx_osb]       <= {`BFT_PAGE_W{1'b0}};
        osb_die_reg[ctx_osb]        <= ctx_first_die;
        osb_pmask_reg[ctx_osb]      <= ctx_first_pmask;
        osb_plane_reg[ctx_osb]      <= low_plane(ctx_first_pmask);
        osb_unit_reg[ctx_osb]       <= {`BFT_UNIT_W{1'b0}};
        osb_look_valid_reg[ctx_osb] <= 1'b0;
        osb_look_pend_reg[ctx_osb]  <= 1'b1;
        osb_started_reg[ctx_osb]    <= 1'b0;
        osb_urgent_reg[ctx_osb]     <= 1'b0;
        osb_mjcnt_reg[ctx_osb]      <= 5'd0;
        osb_copy_reg[ctx_osb]       <= !osb_copy_reg[ctx_osb];
        osb_phase_reg[ctx_osb]      <= PH_DATA;
        osb_left_reg[ctx_osb]       <= ctx_data_units;
        osb_saved_reg[ctx_osb]      <= 1'b0;
      end
    end
  end

  // data-only context fields
  always @(posedge clk) begin
    if (ctx_commit) begin
      osb_sb_reg[ctx_osb]   <= ctx_sb;
      osb_trk_reg[ctx_osb]  <= ctx_trk;
      osb_good_reg[ctx_osb] <= ctx_good;
    end
  end

  // -------------------------------------------------------------------------
  // Events and fatal status
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_events <= {`BFT_ALLOC_EVT_W{1'b0}};
      alloc_fatal  <= 1'b0;
    end else begin
      alloc_events[`BFT_AEV_PROGRAM_FAIL] <= walk_fail_event;
      alloc_events[`BFT_AEV_PAD_UNIT]     <= p1_table && (p1_kind_reg == KIND_PAD);
      alloc_events[`BFT_AEV_SB_OPEN]      <= commit_valid && !commit_empty;
      alloc_events[`BFT_AEV_SB_CLOSE]     <= close_valid;
      if (p2l_write_error) alloc_fatal <= 1'b1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, mj_hold, orig_diff[30:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
