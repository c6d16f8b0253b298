// Allocator: eight open superblocks, die and plane striping, program groups and P2L logging.
// One unit a cycle is placed at the cursor of its open superblock, written to the group table
// and logged to the P2L area. A group that fills, or is padded, goes to bft_sched and the cursor
// moves to the next good die of the page. Program status returns through the walker, which sends
// flips, replaces the units of a failed group and releases the group.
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
    input  wire                        wa_gc,
    input  wire [   `BFT_HANDLE_W-1:0] wa_handle,
    input  wire [      `BFT_GMI_W-1:0] wa_gmi,
    output wire                        flip_valid,
    input  wire                        flip_ready,
    output wire [     `BFT_SLOT_W-1:0] flip_slot,
    output wire [      `BFT_PUA_W-1:0] flip_pua,
    input  wire                        smap_wr_valid,
    input  wire [   `BFT_STREAM_W-1:0] smap_wr_stream,
    input  wire [                 1:0] smap_wr_slot,
    input  wire                        flush_pad,
    input  wire                        pace_stop,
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
    input  wire                        got_valid,
    input  wire [       `BFT_SB_W-1:0] got_sb,
    output reg                         close_valid,
    output reg  [       `BFT_SB_W-1:0] close_sb,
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
    output reg  [`BFT_ALLOC_EVT_W-1:0] alloc_events
);

  localparam OSBS = 8;
  localparam TRACKERS = 16;
  localparam ISSUE_DEPTH = 8;
  localparam RETRY_DEPTH = 16;

  localparam MJ_INDEX = 6;

  localparam OS_CLOSED = 2'd0;
  localparam OS_OPENING = 2'd1;
  localparam OS_OPEN = 2'd2;

  localparam KIND_DATA = 2'd0;
  localparam KIND_PAD = 2'd1;
  localparam KIND_MJ = 2'd2;

  // P2L words for units that hold no host data
  localparam P2L_PAD = 32'hFFFF_FFFF;
  localparam P2L_MJ = 32'hFFFF_FFFE;

  localparam HDR_W = 111;
  localparam UNIT_W = 78;
  localparam RETRY_W = `BFT_OSB_W + `BFT_SLOT_W + `BFT_GMI_W + `BFT_HANDLE_W;
  localparam WA_W = `BFT_SLOT_W + `BFT_STREAM_W + 1 + `BFT_HANDLE_W + `BFT_GMI_W;
  localparam JAL_W = `BFT_HANDLE_W + 8 + 1;
  localparam ISSUE_W = `BFT_DIE_W + `BFT_PLANES + `BFT_BLOCK_W + `BFT_PAGE_W + `BFT_GROUP_W +
      `BFT_PCLS_W + 1 + 5 + 32;

  // No port takes a transfer while reset is asserted. The state behind every
  // port is already reset in the first cycle after it, so that cycle accepts.
  wire             active = rst_n;

  // -------------------------------------------------------------------------
  // Input queues
  // -------------------------------------------------------------------------
  wire [ WA_W-1:0] wq_head;
  wire             wq_valid;
  wire             wq_pop;
  wire [      2:0] wq_count;
  wire             wq_push_ready;
  wire [JAL_W-1:0] jq_head;
  wire             jq_valid;
  wire             jq_pop;
  wire [      1:0] jq_count;
  wire             jq_push_ready;

  bft_fifo #(
      .WIDTH(WA_W),
      .DEPTH(4)
  ) u_wa_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wa_valid && active),
      .s_ready(wq_push_ready),
      .s_data ({wa_slot, wa_stream, wa_gc, wa_handle, wa_gmi}),
      .m_valid(wq_valid),
      .m_ready(wq_pop),
      .m_data (wq_head),
      .count  (wq_count)
  );

  assign wa_ready = wq_push_ready && active;

  bft_fifo #(
      .WIDTH(JAL_W),
      .DEPTH(2)
  ) u_jal_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(jal_valid && active),
      .s_ready(jq_push_ready),
      .s_data ({jal_ref, jal_id, jal_urgent}),
      .m_valid(jq_valid),
      .m_ready(jq_pop),
      .m_data (jq_head),
      .count  (jq_count)
  );

  assign jal_ready = jq_push_ready && active;

  wire    [  `BFT_SLOT_W-1:0] wq_slot = wq_head[WA_W-1-:`BFT_SLOT_W];
  wire    [`BFT_STREAM_W-1:0] wq_stream = wq_head[WA_W-1-`BFT_SLOT_W-:`BFT_STREAM_W];
  wire                        wq_gc = wq_head[`BFT_HANDLE_W+`BFT_GMI_W];
  wire    [`BFT_HANDLE_W-1:0] wq_handle = wq_head[`BFT_GMI_W+:`BFT_HANDLE_W];
  wire    [   `BFT_GMI_W-1:0] wq_gmi = wq_head[`BFT_GMI_W-1:0];
  wire    [`BFT_HANDLE_W-1:0] jq_ref = jq_head[JAL_W-1-:`BFT_HANDLE_W];
  wire    [              7:0] jq_id = jq_head[8:1];
  wire                        jq_urgent = jq_head[0];

  // stream map
  reg     [              1:0] smap_reg                                               [0:15];

  integer                     s_1;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s_1 = 0; s_1 < 16; s_1 = s_1 + 1) smap_reg[s_1] <= s_1[1:0];
    end else if (smap_wr_valid) begin
      smap_reg[smap_wr_stream] <= smap_wr_slot;
    end
  end

  // GC units pick their stream with bit 0 of the stream number
  wire [`BFT_OSB_W-1:0] wq_osb = wq_gc ? (wq_stream[0] ? `BFT_OSB_GC_COLD : `BFT_OSB_GC_HOT) :
      {1'b0, smap_reg[wq_stream]};

  // replacement units of failed groups
  wire rt_push;
  wire [RETRY_W-1:0] rt_push_data;
  wire [RETRY_W-1:0] rt_head;
  wire rt_valid;
  wire rt_pop;
  wire [4:0] rt_count;
  wire rt_push_ready;

  bft_fifo #(
      .WIDTH(RETRY_W),
      .DEPTH(RETRY_DEPTH)
  ) u_retry_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rt_push),
      .s_ready(rt_push_ready),
      .s_data (rt_push_data),
      .m_valid(rt_valid),
      .m_ready(rt_pop),
      .m_data (rt_head),
      .count  (rt_count)
  );

  wire [   `BFT_OSB_W-1:0] rt_osb = rt_head[RETRY_W-1-:`BFT_OSB_W];
  wire [  `BFT_SLOT_W-1:0] rt_slot = rt_head[RETRY_W-1-`BFT_OSB_W-:`BFT_SLOT_W];
  wire [   `BFT_GMI_W-1:0] rt_gmi = rt_head[`BFT_HANDLE_W+:`BFT_GMI_W];
  wire [`BFT_HANDLE_W-1:0] rt_ref = rt_head[`BFT_HANDLE_W-1:0];

  // -------------------------------------------------------------------------
  // Open superblock contexts
  // -------------------------------------------------------------------------
  reg  [              1:0] osb_state_reg                                        [0:OSBS-1];
  reg  [    `BFT_SB_W-1:0] osb_sb_reg                                           [0:OSBS-1];
  reg  [              3:0] osb_trk_reg                                          [0:OSBS-1];
  reg  [`BFT_BADMAP_W-1:0] osb_good_reg                                         [0:OSBS-1];
  reg  [  `BFT_PAGE_W-1:0] osb_page_reg                                         [0:OSBS-1];
  reg  [   `BFT_DIE_W-1:0] osb_die_reg                                          [0:OSBS-1];
  reg  [  `BFT_PLANES-1:0] osb_pmask_reg                                        [0:OSBS-1];
  reg  [ `BFT_PLANE_W-1:0] osb_plane_reg                                        [0:OSBS-1];
  reg  [  `BFT_UNIT_W-1:0] osb_unit_reg                                         [0:OSBS-1];
  reg  [   `BFT_DIE_W-1:0] osb_next_die_reg                                     [0:OSBS-1];
  reg  [  `BFT_PLANES-1:0] osb_next_pmask_reg                                   [0:OSBS-1];
  reg  [   `BFT_DIE_W-1:0] osb_first_die_reg                                    [0:OSBS-1];
  reg  [  `BFT_PLANES-1:0] osb_first_pmask_reg                                  [0:OSBS-1];
  reg  [ `BFT_GROUP_W-1:0] osb_grp_reg                                          [0:OSBS-1];
  reg  [              4:0] osb_mjcnt_reg                                        [0:OSBS-1];
  reg  [             31:0] osb_posfirst_reg                                     [0:OSBS-1];
  reg  [             23:0] osb_timer_reg                                        [0:OSBS-1];
  reg  [         OSBS-1:0] osb_next_valid_reg;
  reg  [         OSBS-1:0] osb_look_valid_reg;
  reg  [         OSBS-1:0] osb_look_pend_reg;
  reg  [         OSBS-1:0] osb_grp_valid_reg;
  reg  [         OSBS-1:0] osb_started_reg;
  reg  [         OSBS-1:0] osb_urgent_reg;
  reg  [         OSBS-1:0] flush_req_reg;
  reg                      mj_copies_reg;
  reg  [             31:0] mj_orig_reg;
  reg  [              2:0] flush_hold_reg;

  function [`BFT_PLANE_W-1:0] low_plane;
    input [`BFT_PLANES-1:0] mask;
    integer j;
    begin
      low_plane = {`BFT_PLANE_W{1'b0}};
      for (j = `BFT_PLANES - 1; j >= 0; j = j - 1) begin
        if (mask[j]) low_plane = j[`BFT_PLANE_W-1:0];
      end
    end
  endfunction

  // per-context readiness
  reg [OSBS-1:0] osb_open;
  reg [OSBS-1:0] osb_completes;
  reg [OSBS-1:0] osb_ready;
  reg [OSBS-1:0] osb_timer_hit;
  reg [`BFT_PLANES-1:0] above_mask;

  integer o_2;
  integer k_2;
  always @(*) begin
    for (o_2 = 0; o_2 < OSBS; o_2 = o_2 + 1) begin
      for (k_2 = 0; k_2 < `BFT_PLANES; k_2 = k_2 + 1) above_mask[k_2] = (k_2 > osb_plane_reg[o_2]);
      osb_open[o_2] = (osb_state_reg[o_2] == OS_OPEN);
      osb_completes[o_2] = (osb_unit_reg[o_2] == 2'd3) && !(|(osb_pmask_reg[o_2] & above_mask));
      osb_ready[o_2] = osb_open[o_2] && osb_grp_valid_reg[o_2] &&
          (osb_look_valid_reg[o_2] || !osb_completes[o_2]);
      osb_timer_hit[o_2] = osb_started_reg[o_2] && (reg_group_timeout != 24'd0) &&
          (osb_timer_reg[o_2] == 24'd0);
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

  reg     [         OSBS-1:0] pad_want;

  integer                     o_3;
  always @(*) begin
    for (o_3 = 0; o_3 < OSBS; o_3 = o_3 + 1) begin
      pad_want[o_3] = osb_started_reg[o_3] && (osb_timer_hit[o_3] || flush_req_reg[o_3] ||
          ((o_3 < MJ_INDEX) && pace_stop) || ((o_3 == MJ_INDEX) && mj_urgent));
    end
  end

  wire [OSBS-1:0] pad_cand = pad_want & osb_ready;
  reg [`BFT_OSB_W-1:0] pad_osb;

  integer o_4;
  always @(*) begin
    pad_osb = {`BFT_OSB_W{1'b0}};
    for (o_4 = OSBS - 1; o_4 >= 0; o_4 = o_4 - 1) begin
      if (pad_cand[o_4]) pad_osb = o_4[`BFT_OSB_W-1:0];
    end
  end

  wire place_ok = active && issue_room && p2l_room;
  wire go_retry = place_ok && rt_valid && osb_ready[rt_osb];
  wire go_pad = place_ok && !go_retry && (|pad_cand);
  wire go_copy = place_ok && !go_retry && !go_pad && cp_valid && mj_copy_ok &&
      osb_ready[`BFT_OSB_MJ];
  wire go_jal = place_ok && !go_retry && !go_pad && !go_copy && jq_valid && mj_jal_ok &&
      osb_ready[`BFT_OSB_MJ];
  wire go_wa = place_ok && !go_retry && !go_pad && !go_copy && !go_jal && wq_valid &&
      osb_ready[wq_osb];
  wire go = go_retry || go_pad || go_copy || go_jal || go_wa;

  assign rt_pop = go_retry;
  assign jq_pop = go_jal;
  assign wq_pop = go_wa;

  reg [   `BFT_OSB_W-1:0] sel_osb;
  reg [              1:0] sel_kind;
  reg [  `BFT_SLOT_W-1:0] sel_slot;
  reg [   `BFT_GMI_W-1:0] sel_gmi;
  reg [`BFT_HANDLE_W-1:0] sel_ref;
  reg [              7:0] sel_id;
  reg                     sel_urgent;
  reg                     sel_copy;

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

  integer                    k_5;
  always @(*) begin
    np = {`BFT_PLANE_W{1'b0}};
    for (k_5 = `BFT_PLANES - 1; k_5 >= 0; k_5 = k_5 - 1) begin
      if (cur_pmask[k_5] && (k_5 > cur_plane)) np = k_5[`BFT_PLANE_W-1:0];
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
    end
  end

  wire [`BFT_PUA_W-1:0] p1_pua = {p1_die_reg, p1_plane_reg, p1_sb_reg, p1_page_reg, p1_unit_reg};
  wire [3:0] p1_index = {p1_plane_reg, p1_unit_reg};
  wire p1_mj = (p1_kind_reg == KIND_MJ);
  wire p1_issue = p1_valid_reg && p1_completes_reg;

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
      .wr_en  (p1_valid_reg),
      .wr_addr({p1_grp_reg, p1_index}),
      .wr_data({p1_mj, p1_ref_reg})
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
      .wr_en  (p1_valid_reg),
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
  // P2L log
  // -------------------------------------------------------------------------
  reg [31:0] p1_p2l_entry;

  always @(*) begin
    case (p1_kind_reg)
      KIND_DATA: p1_p2l_entry = {1'b0, p1_gmi_reg};
      KIND_MJ:   p1_p2l_entry = P2L_MJ;
      default:   p1_p2l_entry = P2L_PAD;
    endcase
  end

  bft_alloc_p2l u_p2l (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .reg_p2l_base  (reg_p2l_base),
      .in_room       (p2l_room),
      .in_valid      (p1_valid_reg),
      .in_osb        (p1_osb_reg),
      .in_index      ({p1_page_reg, p1_die_reg, p1_plane_reg, p1_unit_reg}),
      .in_entry      (p1_p2l_entry),
      .in_beat_end   (p1_beat_end_reg),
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
  // Issue queue to bft_sched
  // -------------------------------------------------------------------------
  wire [ISSUE_W-1:0] iq_head;
  wire               iq_valid;
  wire [        3:0] iq_count;
  wire               iq_push_ready;
  wire               ann_room;

  bft_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(p1_issue),
      .s_ready(iq_push_ready),
      .s_data({
        p1_die_reg,
        p1_pmask_reg,
        p1_sb_reg,
        p1_page_reg,
        p1_grp_reg,
        p1_class_reg,
        p1_urgent_reg,
        p1_mjcnt_reg,
        p1_posfirst_reg
      }),
      .m_valid(iq_valid),
      .m_ready(prg_valid && prg_ready),
      .m_data(iq_head),
      .count(iq_count)
  );

  assign issue_room = (iq_count < ISSUE_DEPTH - 1);

  wire [ 4:0] iq_mjcnt = iq_head[36:32];
  wire [31:0] iq_posfirst = iq_head[31:0];
  wire        iq_announce = (iq_mjcnt != 5'd0);

  assign prg_valid  = iq_valid && active && (!iq_announce || ann_room);
  assign prg_die    = iq_head[ISSUE_W-1-:`BFT_DIE_W];
  assign prg_pmask  = iq_head[ISSUE_W-1-`BFT_DIE_W-:`BFT_PLANES];
  assign prg_block  = iq_head[ISSUE_W-1-`BFT_DIE_W-`BFT_PLANES-:`BFT_BLOCK_W];
  assign prg_page   = iq_head[ISSUE_W-1-`BFT_DIE_W-`BFT_PLANES-`BFT_BLOCK_W-:`BFT_PAGE_W];
  assign prg_group  = iq_head[38+`BFT_PCLS_W+:`BFT_GROUP_W];
  assign prg_class  = iq_head[38+:`BFT_PCLS_W];
  assign prg_urgent = iq_head[37];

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
      .ann_valid     (prg_valid && prg_ready && (prg_class == `BFT_PCLS_MJ) && iq_announce),
      .ann_room      (ann_room),
      .ann_pos       (iq_posfirst),
      .ann_count     (iq_mjcnt),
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
  wire                    release_valid;
  wire [`BFT_GROUP_W-1:0] release_group;
  wire [             3:0] release_tracker;
  wire                    bad_valid;
  wire [   `BFT_SB_W-1:0] bad_sb;
  wire [  `BFT_DIE_W-1:0] bad_die;
  wire [`BFT_PLANE_W-1:0] bad_plane;
  wire                    walk_fail_event;

  // the walker may still push two units after a read it starts now
  wire                    retry_room = (rt_count < RETRY_DEPTH - 3);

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
      .badmark_valid  (badmark_valid),
      .badmark_ready  (badmark_ready),
      .badmark_sb     (badmark_sb),
      .badmark_index  (badmark_index),
      .release_valid  (release_valid),
      .release_group  (release_group),
      .release_tracker(release_tracker),
      .bad_valid      (bad_valid),
      .bad_sb         (bad_sb),
      .bad_die        (bad_die),
      .bad_plane      (bad_plane),
      .fail_event     (walk_fail_event)
  );

  // -------------------------------------------------------------------------
  // Group ids: fresh after reset, then recycled
  // -------------------------------------------------------------------------
  reg     [  `BFT_GROUP_W:0] fresh_grp_reg;
  wire                       gq_valid;
  wire    [`BFT_GROUP_W-1:0] gq_head;
  wire    [  `BFT_GROUP_W:0] gq_count;
  wire                       gq_push_ready;
  wire                       fresh_grp_left = (fresh_grp_reg != `BFT_GROUPS);
  wire                       grp_avail = fresh_grp_left || gq_valid;
  wire    [`BFT_GROUP_W-1:0] grp_next = fresh_grp_left ? fresh_grp_reg[`BFT_GROUP_W-1:0] : gq_head;

  reg     [        OSBS-1:0] need_grp;
  reg     [  `BFT_OSB_W-1:0] assign_osb;

  integer                    o_6;
  always @(*) begin
    for (o_6 = 0; o_6 < OSBS; o_6 = o_6 + 1) begin
      need_grp[o_6] = osb_open[o_6] && !osb_grp_valid_reg[o_6];
    end
    assign_osb = {`BFT_OSB_W{1'b0}};
    for (o_6 = OSBS - 1; o_6 >= 0; o_6 = o_6 - 1) begin
      if (need_grp[o_6]) assign_osb = o_6[`BFT_OSB_W-1:0];
    end
  end

  wire grp_assign = active && (|need_grp) && grp_avail;

  bft_fifo #(
      .WIDTH(`BFT_GROUP_W),
      .DEPTH(`BFT_GROUPS)
  ) u_group_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(release_valid),
      .s_ready(gq_push_ready),
      .s_data (release_group),
      .m_valid(gq_valid),
      .m_ready(grp_assign && !fresh_grp_left),
      .m_data (gq_head),
      .count  (gq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) fresh_grp_reg <= {(`BFT_GROUP_W + 1) {1'b0}};
    else if (grp_assign && fresh_grp_left) fresh_grp_reg <= fresh_grp_reg + 1'b1;
  end

  // -------------------------------------------------------------------------
  // Superblock trackers: a full superblock closes once its groups are back
  // -------------------------------------------------------------------------
  reg     [ TRACKERS-1:0] trk_valid_reg;
  reg     [ TRACKERS-1:0] trk_full_reg;
  reg     [`BFT_SB_W-1:0] trk_sb_reg      [0:TRACKERS-1];
  reg     [          8:0] trk_out_reg     [0:TRACKERS-1];
  reg                     trk_free_found;
  reg     [          3:0] trk_free;
  reg                     trk_close_found;
  reg     [          3:0] trk_close;

  integer                 t_7;
  always @(*) begin
    trk_free_found  = 1'b0;
    trk_free        = 4'd0;
    trk_close_found = 1'b0;
    trk_close       = 4'd0;
    for (t_7 = TRACKERS - 1; t_7 >= 0; t_7 = t_7 - 1) begin
      if (!trk_valid_reg[t_7]) begin
        trk_free_found = 1'b1;
        trk_free       = t_7[3:0];
      end
      if (trk_valid_reg[t_7] && trk_full_reg[t_7] && (trk_out_reg[t_7] == 9'd0)) begin
        trk_close_found = 1'b1;
        trk_close       = t_7[3:0];
      end
    end
  end

  // records: closes go ahead of opens
  wire                  open_rec_valid;
  wire [`BFT_REC_W-1:0] open_rec_data;
  wire                  rq_push_ready;
  wire [           1:0] rq_count;
  wire                  close_go = active && trk_close_found && rq_push_ready;
  wire                  open_rec_ready = rq_push_ready && !close_go;
  wire [`BFT_REC_W-1:0] close_rec = {1'b0, `BFT_RT_SB_CLOSE, {48{1'b0}}, trk_sb_reg[trk_close]};
  wire                  arec_fifo_valid;

  bft_fifo #(
      .WIDTH(`BFT_REC_W),
      .DEPTH(2)
  ) u_rec_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(close_go || open_rec_valid),
      .s_ready(rq_push_ready),
      .s_data (close_go ? close_rec : open_rec_data),
      .m_valid(arec_fifo_valid),
      .m_ready(arec_ready && active),
      .m_data (arec_data),
      .count  (rq_count)
  );

  assign arec_valid = arec_fifo_valid && active;

  // -------------------------------------------------------------------------
  // Opener
  // -------------------------------------------------------------------------
  wire                        start_valid;
  wire    [   `BFT_OSB_W-1:0] start_osb;
  wire                        commit_valid;
  wire    [   `BFT_OSB_W-1:0] commit_osb;
  wire    [    `BFT_SB_W-1:0] commit_sb;
  wire    [`BFT_BADMAP_W-1:0] commit_good;
  wire    [   `BFT_DIE_W-1:0] commit_first_die;
  wire    [  `BFT_PLANES-1:0] commit_first_pmask;
  wire                        commit_empty;
  reg     [         OSBS-1:0] open_request;
  reg                         opener_busy_reg;

  integer                     o_8;
  always @(*) begin
    for (o_8 = 0; o_8 < OSBS; o_8 = o_8 + 1) open_request[o_8] = 1'b0;
    if (!opener_busy_reg && !start_valid) begin
      if (rt_valid && (osb_state_reg[rt_osb] == OS_CLOSED)) open_request[rt_osb] = 1'b1;
      if (wq_valid && (osb_state_reg[wq_osb] == OS_CLOSED)) open_request[wq_osb] = 1'b1;
      if ((jq_valid || cp_valid) && (osb_state_reg[`BFT_OSB_MJ] == OS_CLOSED))
        open_request[`BFT_OSB_MJ] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) opener_busy_reg <= 1'b0;
    else if (start_valid) opener_busy_reg <= 1'b1;
    else if (commit_valid) opener_busy_reg <= 1'b0;
  end

  bft_alloc_open u_open (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .reg_geom_dies     (reg_geom_dies),
      .reg_geom_planes   (reg_geom_planes),
      .open_request      (open_request),
      .tracker_free      (trk_free_found),
      .start_valid       (start_valid),
      .start_osb         (start_osb),
      .take_valid        (take_valid),
      .take_ready        (take_ready),
      .take_cold         (take_cold),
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
      .commit_empty      (commit_empty)
  );

  // -------------------------------------------------------------------------
  // Lookahead: next good die after the cursor and first good die of a page
  // -------------------------------------------------------------------------
  reg                      look_pick_found;
  reg     [`BFT_OSB_W-1:0] look_pick;

  integer                  o_9;
  always @(*) begin
    look_pick_found = 1'b0;
    look_pick       = {`BFT_OSB_W{1'b0}};
    for (o_9 = OSBS - 1; o_9 >= 0; o_9 = o_9 - 1) begin
      if (osb_look_pend_reg[o_9] && osb_open[o_9]) begin
        look_pick_found = 1'b1;
        look_pick       = o_9[`BFT_OSB_W-1:0];
      end
    end
  end

  reg                         l1_valid_reg;
  reg     [   `BFT_OSB_W-1:0] l1_osb_reg;
  reg     [`BFT_BADMAP_W-1:0] l1_good_reg;
  reg     [   `BFT_DIE_W-1:0] l1_die_reg;
  reg                         l2_valid_reg;
  reg     [   `BFT_OSB_W-1:0] l2_osb_reg;
  reg     [`BFT_BADMAP_W-1:0] l2_good_reg;
  reg                         l2_next_found_reg;
  reg     [   `BFT_DIE_W-1:0] l2_next_die_reg;
  reg     [   `BFT_DIE_W-1:0] l2_first_die_reg;

  reg     [    `BFT_DIES-1:0] l1_gdie;
  reg                         l1_next_found;
  reg     [   `BFT_DIE_W-1:0] l1_next_die;
  reg     [   `BFT_DIE_W-1:0] l1_first_die;

  integer                     d_10;
  always @(*) begin
    for (d_10 = 0; d_10 < `BFT_DIES; d_10 = d_10 + 1) l1_gdie[d_10] = |l1_good_reg[d_10*4+:4];
    l1_next_found = 1'b0;
    l1_next_die   = {`BFT_DIE_W{1'b0}};
    l1_first_die  = {`BFT_DIE_W{1'b0}};
    for (d_10 = `BFT_DIES - 1; d_10 >= 0; d_10 = d_10 - 1) begin
      if (l1_gdie[d_10] && (d_10 > l1_die_reg)) begin
        l1_next_found = 1'b1;
        l1_next_die   = d_10[`BFT_DIE_W-1:0];
      end
      if (l1_gdie[d_10]) l1_first_die = d_10[`BFT_DIE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_reg <= 1'b0;
      l2_valid_reg <= 1'b0;
    end else begin
      l1_valid_reg <= look_pick_found;
      l2_valid_reg <= l1_valid_reg;
    end
  end

  always @(posedge clk) begin
    l1_osb_reg        <= look_pick;
    l1_good_reg       <= osb_good_reg[look_pick];
    l1_die_reg        <= osb_die_reg[look_pick];
    l2_osb_reg        <= l1_osb_reg;
    l2_good_reg       <= l1_good_reg;
    l2_next_found_reg <= l1_next_found;
    l2_next_die_reg   <= l1_next_die;
    l2_first_die_reg  <= l1_first_die;
  end

  // -------------------------------------------------------------------------
  // Context updates
  // -------------------------------------------------------------------------
  wire pad_flush_idle = (flush_hold_reg == 3'd0) && !wa_valid && !wq_valid;

  integer o_11;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (o_11 = 0; o_11 < OSBS; o_11 = o_11 + 1) begin
        osb_state_reg[o_11] <= OS_CLOSED;
        osb_timer_reg[o_11] <= 24'd0;
        osb_mjcnt_reg[o_11] <= 5'd0;
      end
      osb_next_valid_reg <= {OSBS{1'b0}};
      osb_look_valid_reg <= {OSBS{1'b0}};
      osb_look_pend_reg  <= {OSBS{1'b0}};
      osb_grp_valid_reg  <= {OSBS{1'b0}};
      osb_started_reg    <= {OSBS{1'b0}};
      osb_urgent_reg     <= {OSBS{1'b0}};
      flush_req_reg      <= {OSBS{1'b0}};
      flush_hold_reg     <= 3'd0;
      mj_copies_reg      <= 1'b0;
    end else begin
      // flush requests hold until the units already on their way are placed
      if (flush_pad) flush_hold_reg <= 3'd7;
      else if (flush_hold_reg != 3'd0) flush_hold_reg <= flush_hold_reg - 1'b1;
      for (o_11 = 0; o_11 < OSBS; o_11 = o_11 + 1) begin
        if (flush_pad && (o_11 < MJ_INDEX)) flush_req_reg[o_11] <= 1'b1;
        else if (!osb_started_reg[o_11] && pad_flush_idle) flush_req_reg[o_11] <= 1'b0;
        if (osb_started_reg[o_11] && (osb_timer_reg[o_11] != 24'd0))
          osb_timer_reg[o_11] <= osb_timer_reg[o_11] - 1'b1;
      end

      // opener
      if (start_valid) osb_state_reg[start_osb] <= OS_OPENING;
      if (commit_valid) begin
        osb_state_reg[commit_osb]      <= commit_empty ? OS_CLOSED : OS_OPEN;
        osb_page_reg[commit_osb]       <= {`BFT_PAGE_W{1'b0}};
        osb_die_reg[commit_osb]        <= commit_first_die;
        osb_pmask_reg[commit_osb]      <= commit_first_pmask;
        osb_plane_reg[commit_osb]      <= low_plane(commit_first_pmask);
        osb_unit_reg[commit_osb]       <= {`BFT_UNIT_W{1'b0}};
        osb_look_valid_reg[commit_osb] <= 1'b0;
        osb_look_pend_reg[commit_osb]  <= 1'b1;
        osb_started_reg[commit_osb]    <= 1'b0;
        osb_urgent_reg[commit_osb]     <= 1'b0;
        osb_mjcnt_reg[commit_osb]      <= 5'd0;
      end

      // lookahead pick and result
      if (look_pick_found) osb_look_pend_reg[look_pick] <= 1'b0;
      if (l2_valid_reg && !osb_look_pend_reg[l2_osb_reg]) begin
        osb_look_valid_reg[l2_osb_reg]  <= 1'b1;
        osb_next_valid_reg[l2_osb_reg]  <= l2_next_found_reg;
        osb_next_die_reg[l2_osb_reg]    <= l2_next_die_reg;
        osb_next_pmask_reg[l2_osb_reg]  <= l2_good_reg[l2_next_die_reg*4+:4];
        osb_first_die_reg[l2_osb_reg]   <= l2_first_die_reg;
        osb_first_pmask_reg[l2_osb_reg] <= l2_good_reg[l2_first_die_reg*4+:4];
      end

      // group id
      if (grp_assign) begin
        osb_grp_valid_reg[assign_osb] <= 1'b1;
        osb_grp_reg[assign_osb]       <= grp_next;
      end

      // a failed block leaves the good map; later groups see it after a fresh lookahead
      if (bad_valid) begin
        for (o_11 = 0; o_11 < OSBS; o_11 = o_11 + 1) begin
          if ((osb_state_reg[o_11] == OS_OPEN) && (osb_sb_reg[o_11] == bad_sb)) begin
            osb_good_reg[o_11][{bad_die, bad_plane}] <= 1'b0;
            osb_look_valid_reg[o_11]                 <= 1'b0;
            osb_look_pend_reg[o_11]                  <= 1'b1;
          end
        end
      end

      // recovery copies of the open map/journal group
      if (commit_valid && (commit_osb == `BFT_OSB_MJ)) mj_copies_reg <= 1'b0;
      if (go && (sel_osb == `BFT_OSB_MJ)) begin
        mj_copies_reg <= new_copies && !cur_completes;
        mj_orig_reg   <= new_orig;
      end

      // placement
      if (go) begin
        if (!osb_started_reg[sel_osb]) osb_timer_reg[sel_osb] <= reg_group_timeout;
        if (!cur_completes) begin
          osb_started_reg[sel_osb]  <= 1'b1;
          osb_urgent_reg[sel_osb]   <= new_urgent;
          osb_mjcnt_reg[sel_osb]    <= new_mjcnt;
          osb_posfirst_reg[sel_osb] <= new_posfirst;
          if (cur_unit != 2'd3) begin
            osb_unit_reg[sel_osb] <= cur_unit + 1'b1;
          end else begin
            osb_unit_reg[sel_osb]  <= {`BFT_UNIT_W{1'b0}};
            osb_plane_reg[sel_osb] <= np;
          end
        end else begin
          osb_started_reg[sel_osb]    <= 1'b0;
          osb_urgent_reg[sel_osb]     <= 1'b0;
          osb_mjcnt_reg[sel_osb]      <= 5'd0;
          osb_grp_valid_reg[sel_osb]  <= 1'b0;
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
          end else begin
            osb_state_reg[sel_osb] <= OS_CLOSED;
          end
          flush_req_reg[sel_osb] <= 1'b0;
        end
      end
    end
  end

  // data-only context fields
  always @(posedge clk) begin
    if (commit_valid) begin
      osb_sb_reg[commit_osb]   <= commit_sb;
      osb_trk_reg[commit_osb]  <= trk_free;
      osb_good_reg[commit_osb] <= commit_good;
    end
  end

  // -------------------------------------------------------------------------
  // Trackers and close
  // -------------------------------------------------------------------------
  wire [TRACKERS-1:0] trk_up = p1_issue ? (16'd1 << p1_trk_reg) : 16'd0;
  wire [TRACKERS-1:0] trk_down = release_valid ? (16'd1 << release_tracker) : 16'd0;

  integer t_12;
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_valid_reg <= {TRACKERS{1'b0}};
      trk_full_reg  <= {TRACKERS{1'b0}};
      close_valid   <= 1'b0;
      for (t_12 = 0; t_12 < TRACKERS; t_12 = t_12 + 1) trk_out_reg[t_12] <= 9'd0;
    end else begin
      close_valid <= close_go;
      for (t_12 = 0; t_12 < TRACKERS; t_12 = t_12 + 1) begin
        if (trk_up[t_12] && !trk_down[t_12]) trk_out_reg[t_12] <= trk_out_reg[t_12] + 1'b1;
        else if (!trk_up[t_12] && trk_down[t_12]) trk_out_reg[t_12] <= trk_out_reg[t_12] - 1'b1;
      end
      if (p1_issue && p1_sb_full_reg) trk_full_reg[p1_trk_reg] <= 1'b1;
      if (close_go) trk_valid_reg[trk_close] <= 1'b0;
      if (commit_valid) begin
        trk_valid_reg[trk_free] <= 1'b1;
        trk_full_reg[trk_free]  <= commit_empty;
        trk_out_reg[trk_free]   <= 9'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (commit_valid) trk_sb_reg[trk_free] <= commit_sb;
    if (close_go) close_sb <= trk_sb_reg[trk_close];
  end

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_events <= {`BFT_ALLOC_EVT_W{1'b0}};
    end else begin
      alloc_events[`BFT_AEV_PROGRAM_FAIL] <= walk_fail_event;
      alloc_events[`BFT_AEV_PAD_UNIT]     <= p1_valid_reg && (p1_kind_reg == KIND_PAD);
      alloc_events[`BFT_AEV_SB_OPEN]      <= commit_valid && !commit_empty;
      alloc_events[`BFT_AEV_SB_CLOSE]     <= close_go;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, wq_count, jq_count, rt_push_ready, iq_push_ready, gq_count,
      gq_push_ready, rq_count, mj_hold, orig_diff[30:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
