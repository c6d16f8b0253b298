// Allocator open superblock contexts and the unit pick: the cursor, lookahead and summary state
// of the eight streams. One unit a cycle is picked from the retry queue, a pad, a summary pass, a
// map/journal copy or unit, the GC queue or the host queue, in that priority, takes the cursor of
// its context and moves it to the next unit, plane, good die or page. A data context counts the
// positions left before its summary, then marks them, waits for the P2L responses and places it.
`include "bft_defs.vh"

module bft_alloc_ctx (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     active,
    input  wire [  `BFT_PAGE_W-1:0] geom_pages,
    input  wire [  `BFT_PAGE_W-1:0] geom_pages_last,
    input  wire [  `BFT_PAGE_W-1:0] geom_pages_half,
    input  wire [             27:0] reg_p2l_base,
    input  wire [`BFT_HANDLE_W-1:0] reg_pad_handle,
    input  wire                     data_room,
    input  wire                     mj_room,
    input  wire                     p2l_room,
    // sources
    input  wire                     rt_valid,
    input  wire [   `BFT_OSB_W-1:0] rt_osb,
    input  wire [  `BFT_SLOT_W-1:0] rt_slot,
    input  wire [   `BFT_GMI_W-1:0] rt_gmi,
    input  wire [`BFT_HANDLE_W-1:0] rt_ref,
    input  wire                     pad_any,
    input  wire [   `BFT_OSB_W-1:0] pad_osb,
    input  wire                     cp_valid,
    input  wire [`BFT_HANDLE_W-1:0] cp_ref,
    input  wire [              7:0] cp_id,
    input  wire [             31:0] cp_orig,
    input  wire                     jq_valid,
    input  wire [`BFT_HANDLE_W-1:0] jq_ref,
    input  wire [              7:0] jq_id,
    input  wire                     jq_urgent,
    input  wire                     gq_valid,
    input  wire [  `BFT_SLOT_W-1:0] gq_slot,
    input  wire [`BFT_HANDLE_W-1:0] gq_handle,
    input  wire [   `BFT_GMI_W-1:0] gq_gmi,
    input  wire [   `BFT_OSB_W-1:0] gq_osb,
    input  wire                     wq_valid,
    input  wire [  `BFT_SLOT_W-1:0] wq_slot,
    input  wire [`BFT_HANDLE_W-1:0] wq_handle,
    input  wire [   `BFT_GMI_W-1:0] wq_gmi,
    input  wire [   `BFT_OSB_W-1:0] wq_osb,
    input  wire                     mj_jal_ok,
    input  wire                     mj_copy_ok,
    input  wire [             31:0] mj_next_pos,
    input  wire                     mj_urgent,
    // opener and context commit
    input  wire                     start_valid,
    input  wire [   `BFT_OSB_W-1:0] start_osb,
    input  wire                     mj_pre_start,
    input  wire                     open_abort,
    input  wire                     commit_valid,
    input  wire [              3:0] commit_area,
    input  wire                     close_valid,
    input  wire [              3:0] close_area,
    input  wire                     ctx_commit,
    input  wire [   `BFT_OSB_W-1:0] ctx_osb,
    input  wire [    `BFT_SB_W-1:0] ctx_sb,
    input  wire [              3:0] ctx_trk,
    input  wire [`BFT_BADMAP_W-1:0] ctx_good,
    input  wire [   `BFT_DIE_W-1:0] ctx_first_die,
    input  wire [  `BFT_PLANES-1:0] ctx_first_pmask,
    input  wire                     ctx_empty,
    input  wire [             23:0] ctx_data_units,
    // group ids, failed blocks and P2L areas
    input  wire                     grp_assign,
    input  wire [   `BFT_OSB_W-1:0] assign_osb,
    input  wire [ `BFT_GROUP_W-1:0] grp_next,
    input  wire                     bad_valid,
    input  wire [    `BFT_SB_W-1:0] bad_sb,
    input  wire [   `BFT_DIE_W-1:0] bad_die,
    input  wire [ `BFT_PLANE_W-1:0] bad_plane,
    input  wire [              7:0] p2l_busy,
    // a context closed with no good block left
    output reg                      dead_close,
    output reg  [              3:0] dead_trk,
    // retired dies in the open map/journal superblock
    input  wire [    `BFT_DIES-1:0] retired_mask,
    input  wire                     strip_allow,
    output wire                     mj_strip,
    output wire [    `BFT_SB_W-1:0] mj_strip_sb,
    output wire [`BFT_BADMAP_W-1:0] mj_strip_planes,
    output wire                     mj_retired_busy,
    output wire                     mj_retired_pad,
    // context flags
    output wire                     mj_open,
    output reg  [              7:0] osb_closed,
    output reg  [              7:0] osb_ready,
    output reg  [              7:0] osb_data_ok,
    output wire [              7:0] osb_started,
    output wire [              7:0] osb_copy,
    output reg  [              7:0] need_group,
    output wire [             15:0] area_busy,
    output wire                     mj_half,
    output wire                     mj_dead_pad,
    // the unit placed this cycle
    output wire                     go,
    output wire                     go_retry,
    output wire                     go_copy,
    output wire                     go_jal,
    output wire                     go_gc,
    output wire                     go_wa,
    output wire                     go_mj,
    output reg  [   `BFT_OSB_W-1:0] sel_osb,
    output reg  [              1:0] sel_kind,
    output reg  [  `BFT_SLOT_W-1:0] sel_slot,
    output reg  [   `BFT_GMI_W-1:0] sel_gmi,
    output reg  [`BFT_HANDLE_W-1:0] sel_ref,
    output reg  [              7:0] sel_id,
    output reg                      sel_copy,
    output reg  [  `BFT_PCLS_W-1:0] sel_class,
    output wire                     sel_mark,
    output wire                     sel_place,
    output wire                     sel_beat_end,
    output wire                     sel_sum_first,
    output wire                     sel_sum_short,
    output wire                     sb_full,
    output wire                     new_urgent,
    output wire [              4:0] new_mjcnt,
    output wire [             31:0] new_posfirst,
    output wire                     new_copies,
    output wire [             31:0] new_orig,
    output wire [   `BFT_DIE_W-1:0] cur_die,
    output wire [ `BFT_PLANE_W-1:0] cur_plane,
    output wire [  `BFT_UNIT_W-1:0] cur_unit,
    output wire [  `BFT_PAGE_W-1:0] cur_page,
    output wire [  `BFT_PLANES-1:0] cur_pmask,
    output wire [    `BFT_SB_W-1:0] cur_sb,
    output wire [ `BFT_GROUP_W-1:0] cur_grp,
    output wire [              3:0] cur_trk,
    output wire                     cur_copy,
    output wire                     cur_completes,
    // data positions of the host contexts
    output reg  [             23:0] host_room0,
    output reg  [             23:0] host_room1,
    output reg  [             23:0] host_room2,
    output reg  [             23:0] host_room3
);

  localparam OSBS = 8;
  localparam MJ_INDEX = 6;

  localparam KIND_DATA = 2'd0;
  localparam KIND_PAD = 2'd1;
  localparam KIND_MJ = 2'd2;
  localparam KIND_SUM = 2'd3;

  localparam OS_CLOSED = 2'd0;
  localparam OS_OPENING = 2'd1;
  localparam OS_OPEN = 2'd2;

  // summary phases of a data context
  localparam PH_DATA = 2'd0;
  localparam PH_MARK = 2'd1;
  localparam PH_WAIT = 2'd2;
  localparam PH_PLACE = 2'd3;

  // cursor and lookahead
  reg [              1:0] osb_state_reg       [0:OSBS-1];
  reg [    `BFT_SB_W-1:0] osb_sb_reg          [0:OSBS-1];
  reg [              3:0] osb_trk_reg         [0:OSBS-1];
  reg [`BFT_BADMAP_W-1:0] osb_good_reg        [0:OSBS-1];
  reg [  `BFT_PAGE_W-1:0] osb_page_reg        [0:OSBS-1];
  reg [   `BFT_DIE_W-1:0] osb_die_reg         [0:OSBS-1];
  reg [  `BFT_PLANES-1:0] osb_pmask_reg       [0:OSBS-1];
  reg [ `BFT_PLANE_W-1:0] osb_plane_reg       [0:OSBS-1];
  reg [  `BFT_UNIT_W-1:0] osb_unit_reg        [0:OSBS-1];
  reg [   `BFT_DIE_W-1:0] osb_next_die_reg    [0:OSBS-1];
  reg [  `BFT_PLANES-1:0] osb_next_pmask_reg  [0:OSBS-1];
  reg [   `BFT_DIE_W-1:0] osb_first_die_reg   [0:OSBS-1];
  reg [  `BFT_PLANES-1:0] osb_first_pmask_reg [0:OSBS-1];
  reg [ `BFT_GROUP_W-1:0] osb_grp_reg         [0:OSBS-1];
  reg [         OSBS-1:0] osb_next_valid_reg;
  reg [         OSBS-1:0] osb_look_valid_reg;
  reg [         OSBS-1:0] osb_look_pend_reg;
  reg [         OSBS-1:0] osb_grp_valid_reg;
  reg [         OSBS-1:0] osb_started_reg;
  reg [         OSBS-1:0] osb_dead_reg;
  reg [         OSBS-1:0] osb_halt_reg;
  reg [         OSBS-1:0] dead_pick;
  reg [         OSBS-1:0] dead_done;

  // Only the map/journal context counts positions and marks its groups urgent, so the group
  // being built there has one set of these fields, off the pick's multiplexers.
  reg [              4:0] mj_grp_cnt_reg;
  reg [             31:0] mj_grp_posfirst_reg;
  reg                     mj_grp_urgent_reg;

  // summary state of the data contexts
  reg [              1:0] osb_phase_reg       [0:OSBS-1];
  reg [             23:0] osb_left_reg        [0:OSBS-1];
  reg [  `BFT_PAGE_W-1:0] osb_sumk_reg        [0:OSBS-1];
  reg [`BFT_HANDLE_W-1:0] osb_sumref_reg      [0:OSBS-1];
  reg [         OSBS-1:0] osb_copy_reg;
  reg [         OSBS-1:0] osb_saved_reg;
  reg [  `BFT_PAGE_W-1:0] osb_save_page_reg   [0:OSBS-1];
  reg [   `BFT_DIE_W-1:0] osb_save_die_reg    [0:OSBS-1];
  reg [  `BFT_PLANES-1:0] osb_save_pmask_reg  [0:OSBS-1];
  reg [ `BFT_PLANE_W-1:0] osb_save_plane_reg  [0:OSBS-1];
  reg [  `BFT_UNIT_W-1:0] osb_save_unit_reg   [0:OSBS-1];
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

  assign osb_started = osb_started_reg;
  assign osb_copy    = osb_copy_reg;
  assign area_busy   = area_busy_reg;
  assign mj_half     = (osb_page_reg[`BFT_OSB_MJ] >= geom_pages_half);
  // the group that a map/journal superblock with no good block left ends with is padded at once
  assign mj_dead_pad = osb_dead_reg[`BFT_OSB_MJ] && osb_started_reg[`BFT_OSB_MJ];

  // Retired dies in the open map/journal superblock. Their planes leave the good map like a
  // failed block, so later groups skip them. A group already started on such a die is padded
  // to its end, and a cursor that rests on one with nothing placed moves on to the next good die.
  // The mask is taken a cycle late, because it arrives late from the config unit and would
  // otherwise steer the pick. A unit placed on a die in the cycle of its retirement is then
  // handled as one placed just before it.
  reg [`BFT_DIES-1:0] retired_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) retired_mask_reg <= {`BFT_DIES{1'b0}};
    else retired_mask_reg <= retired_mask;
  end

  wire                        mj_state_open = (osb_state_reg[`BFT_OSB_MJ] == OS_OPEN);
  reg     [`BFT_BADMAP_W-1:0] retired_planes;
  integer                     retired_die;
  always @(*) begin
    for (retired_die = 0; retired_die < `BFT_DIES; retired_die = retired_die + 1) begin
      retired_planes[retired_die*4+:4] = {4{retired_mask_reg[retired_die]}};
    end
  end

  wire [`BFT_BADMAP_W-1:0] bad_onehot = {{(`BFT_BADMAP_W - 1) {1'b0}}, 1'b1} << {bad_die, bad_plane};
  wire mj_strip_want = mj_state_open &&
      ((osb_good_reg[`BFT_OSB_MJ] & retired_planes) != {`BFT_BADMAP_W{1'b0}});
  wire mj_commit = ctx_commit && (ctx_osb == `BFT_OSB_MJ);
  wire mj_cursor_retired = mj_state_open && retired_mask_reg[osb_die_reg[`BFT_OSB_MJ]];
  wire mj_last_page = (osb_page_reg[`BFT_OSB_MJ] == geom_pages_last);
  wire mj_no_next = osb_look_valid_reg[`BFT_OSB_MJ] && !osb_next_valid_reg[`BFT_OSB_MJ] &&
      mj_last_page;
  wire mj_skip_want = mj_cursor_retired && !mj_strip_want && !osb_started_reg[`BFT_OSB_MJ] &&
      osb_look_valid_reg[`BFT_OSB_MJ] && !mj_no_next && !osb_dead_reg[`BFT_OSB_MJ];
  wire mj_skip = mj_skip_want && !mj_commit;

  assign mj_strip = mj_strip_want && strip_allow && !mj_commit;
  assign mj_strip_sb = osb_sb_reg[`BFT_OSB_MJ];
  assign mj_strip_planes = osb_good_reg[`BFT_OSB_MJ] & retired_planes;
  assign mj_retired_busy = mj_strip_want || mj_cursor_retired;
  assign mj_retired_pad  = mj_cursor_retired && !mj_strip_want &&
      (osb_started_reg[`BFT_OSB_MJ] || mj_no_next);

  // per-context readiness
  reg     [       OSBS-1:0] osb_open;
  reg     [       OSBS-1:0] osb_completes;
  reg     [       OSBS-1:0] osb_sum_en;
  reg     [       OSBS-1:0] osb_sum_go;
  reg     [       OSBS-1:0] bad_hit;
  reg     [       OSBS-1:0] osb_last_page;
  reg     [       OSBS-1:0] osb_full;
  reg     [       OSBS-1:0] osb_sum_short;
  reg     [       OSBS-1:0] osb_sum_first;
  reg     [       OSBS-1:0] osb_stop;
  reg     [`BFT_PLANES-1:0] above_mask;

  integer                   osb;
  integer                   plane_index;
  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      for (plane_index = 0; plane_index < `BFT_PLANES; plane_index = plane_index + 1) begin
        above_mask[plane_index] = (plane_index > osb_plane_reg[osb]);
      end
      osb_open[osb] = (osb_state_reg[osb] == OS_OPEN);
      osb_closed[osb] = (osb_state_reg[osb] == OS_CLOSED);
      osb_completes[osb] = (osb_unit_reg[osb] == 2'd3) && !(|(osb_pmask_reg[osb] & above_mask));
      // A superblock with no good block left ends with the group being built. In the data
      // phase the cursor stays there and the context closes once that group is issued.
      osb_last_page[osb] = (osb_page_reg[osb] == geom_pages_last) || osb_dead_reg[osb];
      osb_stop[osb] = osb_dead_reg[osb] && (osb_phase_reg[osb] == PH_DATA);
      osb_full[osb] = osb_completes[osb] && !osb_next_valid_reg[osb] && osb_last_page[osb] &&
          !osb_stop[osb];
      osb_sum_short[osb] = osb_full[osb] && (osb_sumk_reg[osb] < geom_pages_last);
      osb_sum_first[osb] = (osb_sumk_reg[osb] == {`BFT_PAGE_W{1'b0}});
      // A context places nothing in the cycle a failed block leaves its map,
      // so the positions taken out are counted against a cursor at rest.
      bad_hit[osb] = bad_valid && osb_open[osb] && (osb_sb_reg[osb] == bad_sb) &&
          (osb_phase_reg[osb] == PH_DATA);
      osb_ready[osb] = osb_open[osb] && osb_grp_valid_reg[osb] && !bad_hit[osb] &&
          !osb_halt_reg[osb] && (osb_look_valid_reg[osb] || !osb_completes[osb]);
      // A commit only reaches a context that is not open, so the commit term of mj_skip,
      // which comes late from the opener, is left out here.
      if (osb == MJ_INDEX) osb_ready[osb] = osb_ready[osb] && !mj_strip_want && !mj_skip_want;
      osb_sum_en[osb] = (osb < MJ_INDEX);
      osb_data_ok[osb] = !osb_sum_en[osb] ||
          ((osb_phase_reg[osb] == PH_DATA) && (osb_left_reg[osb] != 24'd0));
      osb_sum_go[osb] = osb_sum_en[osb] && osb_ready[osb] &&
          ((osb_phase_reg[osb] == PH_MARK) || (osb_phase_reg[osb] == PH_PLACE));
      need_group[osb] = osb_open[osb] && !osb_grp_valid_reg[osb] && !osb_dead_reg[osb];
    end
  end

  assign mj_open = osb_open[`BFT_OSB_MJ];

  // summary pick
  reg     [   `BFT_OSB_W-1:0] sum_osb;
  wire                        sum_valid;
  wire                        sum_mark;
  wire                        sum_place;
  wire                        sum_more;
  wire    [`BFT_HANDLE_W-1:0] sum_ref;

  integer                     sum_pick;
  always @(*) begin
    sum_osb = {`BFT_OSB_W{1'b0}};
    for (sum_pick = OSBS - 1; sum_pick >= 0; sum_pick = sum_pick - 1) begin
      if (osb_sum_go[sum_pick]) sum_osb = sum_pick[`BFT_OSB_W-1:0];
    end
  end

  assign sum_valid = |osb_sum_go;
  assign sum_mark  = (osb_phase_reg[sum_osb] == PH_MARK);
  assign sum_place = (osb_phase_reg[sum_osb] == PH_PLACE);
  assign sum_more  = (osb_sumk_reg[sum_osb] < geom_pages);
  assign sum_ref   = osb_sumref_reg[sum_osb];

  // cursor of the chosen context
  wire                       cur_next_valid;
  wire    [             4:0] cur_mjcnt;
  wire    [            31:0] cur_posfirst;
  wire                       cur_urgent;
  wire                       sel_is_mj = (sel_osb == `BFT_OSB_MJ);
  wire                       cur_last_page;
  reg     [`BFT_PLANE_W-1:0] cur_next_plane;

  // The cursor of the picked context is an AND-OR over a one-hot pick, so each pick bit drives
  // one gate per field bit instead of a tree of multiplexers. With no pick every field is zero,
  // and nothing reads them then.
  reg     [        OSBS-1:0] sel_hot;
  reg                        hot_next_valid;
  reg     [  `BFT_DIE_W-1:0] hot_die;
  reg     [`BFT_PLANE_W-1:0] hot_plane;
  reg     [ `BFT_UNIT_W-1:0] hot_unit;
  reg     [ `BFT_PAGE_W-1:0] hot_page;
  reg     [ `BFT_PLANES-1:0] hot_pmask;
  reg     [   `BFT_SB_W-1:0] hot_sb;
  reg     [`BFT_GROUP_W-1:0] hot_grp;
  reg     [             3:0] hot_trk;
  reg                        hot_copy;
  reg                        hot_completes;
  reg                        hot_last_page;
  reg                        hot_full;
  reg                        hot_stop;

  integer                    hot;
  always @(*) begin
    hot_next_valid = 1'b0;
    hot_die        = {`BFT_DIE_W{1'b0}};
    hot_plane      = {`BFT_PLANE_W{1'b0}};
    hot_unit       = {`BFT_UNIT_W{1'b0}};
    hot_page       = {`BFT_PAGE_W{1'b0}};
    hot_pmask      = {`BFT_PLANES{1'b0}};
    hot_sb         = {`BFT_SB_W{1'b0}};
    hot_grp        = {`BFT_GROUP_W{1'b0}};
    hot_trk        = 4'd0;
    hot_copy       = 1'b0;
    hot_completes  = 1'b0;
    hot_last_page  = 1'b0;
    hot_full       = 1'b0;
    hot_stop       = 1'b0;
    for (hot = 0; hot < OSBS; hot = hot + 1) begin
      hot_next_valid = hot_next_valid | (sel_hot[hot] & osb_next_valid_reg[hot]);
      hot_die        = hot_die | ({`BFT_DIE_W{sel_hot[hot]}} & osb_die_reg[hot]);
      hot_plane      = hot_plane | ({`BFT_PLANE_W{sel_hot[hot]}} & osb_plane_reg[hot]);
      hot_unit       = hot_unit | ({`BFT_UNIT_W{sel_hot[hot]}} & osb_unit_reg[hot]);
      hot_page       = hot_page | ({`BFT_PAGE_W{sel_hot[hot]}} & osb_page_reg[hot]);
      hot_pmask      = hot_pmask | ({`BFT_PLANES{sel_hot[hot]}} & osb_pmask_reg[hot]);
      hot_sb         = hot_sb | ({`BFT_SB_W{sel_hot[hot]}} & osb_sb_reg[hot]);
      hot_grp        = hot_grp | ({`BFT_GROUP_W{sel_hot[hot]}} & osb_grp_reg[hot]);
      hot_trk        = hot_trk | ({4{sel_hot[hot]}} & osb_trk_reg[hot]);
      hot_copy       = hot_copy | (sel_hot[hot] & osb_copy_reg[hot]);
      hot_completes  = hot_completes | (sel_hot[hot] & osb_completes[hot]);
      hot_last_page  = hot_last_page | (sel_hot[hot] & osb_last_page[hot]);
      hot_full       = hot_full | (sel_hot[hot] & osb_full[hot]);
      hot_stop       = hot_stop | (sel_hot[hot] & osb_stop[hot]);
    end
  end

  assign cur_next_valid = hot_next_valid;
  assign cur_die        = hot_die;
  assign cur_plane      = hot_plane;
  assign cur_unit       = hot_unit;
  assign cur_page       = hot_page;
  assign cur_pmask      = hot_pmask;
  assign cur_sb         = hot_sb;
  assign cur_grp        = hot_grp;
  assign cur_trk        = hot_trk;
  assign cur_mjcnt      = sel_is_mj ? mj_grp_cnt_reg : 5'd0;
  assign cur_posfirst   = mj_grp_posfirst_reg;
  assign cur_urgent     = sel_is_mj && mj_grp_urgent_reg;
  assign cur_copy       = hot_copy;
  assign cur_completes  = hot_completes;
  assign cur_last_page  = hot_last_page;

  integer next_plane;
  always @(*) begin
    cur_next_plane = {`BFT_PLANE_W{1'b0}};
    for (next_plane = `BFT_PLANES - 1; next_plane >= 0; next_plane = next_plane - 1) begin
      if (cur_pmask[next_plane] && (next_plane > cur_plane))
        cur_next_plane = next_plane[`BFT_PLANE_W-1:0];
    end
  end

  // -------------------------------------------------------------------------
  // Placement: pick one unit
  // -------------------------------------------------------------------------
  // Each source needs room in the issue queue that its groups go to. A full host and GC queue
  // therefore never stops a map/journal unit, and sources of one queue keep their order.
  wire place_ok = active && p2l_room;
  wire data_ok = place_ok && data_room;
  wire mj_ok = place_ok && mj_room;
  wire pad_ok = (pad_osb == `BFT_OSB_MJ) ? mj_ok : data_ok;
  wire go_data;

  assign go_retry = data_ok && rt_valid && osb_ready[rt_osb] && osb_data_ok[rt_osb];
  wire go_pad = pad_ok && !go_retry && pad_any;
  wire go_sum = data_ok && !go_retry && !go_pad && sum_valid;
  assign go_copy = mj_ok && !go_retry && !go_pad && !go_sum && cp_valid && mj_copy_ok &&
      osb_ready[`BFT_OSB_MJ] && !mj_cursor_retired;
  assign go_jal = mj_ok && !go_retry && !go_pad && !go_sum && !go_copy && jq_valid &&
      mj_jal_ok && osb_ready[`BFT_OSB_MJ] && !mj_cursor_retired;
  // Host and GC heads are taken on their own, so either may wait for its
  // superblock without holding up the other.
  assign go_gc = data_ok && !go_retry && !go_pad && !go_sum && !go_copy && !go_jal && gq_valid &&
      osb_ready[gq_osb] && osb_data_ok[gq_osb];
  assign go_wa = data_ok && !go_retry && !go_pad && !go_sum && !go_copy && !go_jal && !go_gc &&
      wq_valid && osb_ready[wq_osb] && osb_data_ok[wq_osb];
  assign go = go_retry || go_pad || go_sum || go_copy || go_jal || go_gc || go_wa;
  assign go_data = go_retry || go_pad || go_gc || go_wa;

  reg sel_urgent;

  // The sources are exclusive, so the pick is a flat OR of their decoded contexts.
  integer hot_osb;
  always @(*) begin
    for (hot_osb = 0; hot_osb < OSBS; hot_osb = hot_osb + 1) begin
      sel_hot[hot_osb] = (go_retry && (rt_osb == hot_osb[2:0])) ||
          (go_pad && (pad_osb == hot_osb[2:0])) || (go_sum && (sum_osb == hot_osb[2:0])) ||
          ((go_copy || go_jal) && (hot_osb == MJ_INDEX)) ||
          (go_gc && (gq_osb == hot_osb[2:0])) || (go_wa && (wq_osb == hot_osb[2:0]));
    end
  end

  assign sel_mark  = go_sum && sum_mark;
  assign sel_place = go_sum && sum_place;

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
      sel_kind = (sum_mark || sum_more) ? KIND_SUM : KIND_PAD;
      sel_ref  = sum_more ? sum_ref : reg_pad_handle;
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

  // Close the P2L beat at the end of each plane pair that the group leaves.
  assign sel_beat_end = (cur_unit == 2'd3) &&
      (cur_plane[0] || cur_completes || (cur_next_plane[1] != cur_plane[1]));
  wire sel_mj = (sel_kind == KIND_MJ);
  assign go_mj        = go && sel_mj;
  assign new_mjcnt    = cur_mjcnt + {4'd0, sel_mj};
  assign new_posfirst = (sel_mj && (cur_mjcnt == 5'd0)) ? mj_next_pos : cur_posfirst;
  assign new_urgent   = cur_urgent || sel_urgent || (sel_is_mj && mj_urgent);
  assign sb_full      = hot_full;

  // oldest source among the recovery copies of the group
  reg         mj_copies_reg;
  reg  [31:0] mj_orig_reg;
  wire [31:0] orig_diff = cp_orig - mj_orig_reg;

  assign new_copies = mj_copies_reg || sel_copy;
  assign new_orig   = (sel_copy && (!mj_copies_reg || orig_diff[31])) ? cp_orig : mj_orig_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mj_copies_reg <= 1'b0;
    end else begin
      if (ctx_commit && (ctx_osb == `BFT_OSB_MJ)) mj_copies_reg <= 1'b0;
      if (go && (sel_osb == `BFT_OSB_MJ)) begin
        mj_copies_reg <= new_copies && !cur_completes;
        mj_orig_reg   <= new_orig;
      end
    end
  end

  always @(*) begin
    if (sel_osb == `BFT_OSB_MJ) sel_class = `BFT_PCLS_MJ;
    else if ((sel_osb == `BFT_OSB_GC_HOT) || (sel_osb == `BFT_OSB_GC_COLD))
      sel_class = `BFT_PCLS_GC;
    else sel_class = `BFT_PCLS_HOST;
  end

  // A summary unit is placed only from the summary pick, so its flags are taken from sum_osb,
  // which settles ahead of the full pick.
  assign sel_sum_first = sel_place && osb_sum_first[sum_osb];
  assign sel_sum_short = sel_place && osb_sum_short[sum_osb];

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
          ((look_index == MJ_INDEX) && (mj_strip || mj_skip)) ||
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
  // Data positions left before the summary
  // -------------------------------------------------------------------------
  // A block that fails mid-superblock takes its later pages out of the
  // positions still ahead, so the summary still lands on the last ones.
  // The count with and without a placed unit is ready before the pick
  // settles, and the pick only selects one of them.
  reg [    23:0] left_next      [0:OSBS-1];
  reg [OSBS-1:0] left_next_zero;
  reg [    13:0] removed;
  reg [    24:0] left_kept;
  reg [    24:0] left_taken;
  reg            left_go;

  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      removed = 14'd0;
      if (bad_hit[osb] && osb_good_reg[osb][{bad_die, bad_plane}]) begin
        removed = {geom_pages_last - osb_page_reg[osb], 2'b00} +
            ((bad_die > osb_die_reg[osb]) ? 14'd4 : 14'd0);
      end
      left_kept  = {1'b0, osb_left_reg[osb]} - {11'd0, removed};
      left_taken = {1'b0, osb_left_reg[osb]} - {11'd0, removed} - 25'd1;
      if (left_kept[24]) left_kept = 25'd0;
      if (left_taken[24]) left_taken = 25'd0;
      left_go = go_data && (sel_osb == osb[2:0]);
      left_next[osb] = left_go ? left_taken[23:0] : left_kept[23:0];
      left_next_zero[osb] = left_go ? (left_taken[23:0] == 24'd0) : (left_kept[23:0] == 24'd0);
    end
  end

  // host positions for pacing
  always @(*) begin
    host_room0 = (osb_open[0] && (osb_phase_reg[0] == PH_DATA)) ? osb_left_reg[0] : 24'd0;
    host_room1 = (osb_open[1] && (osb_phase_reg[1] == PH_DATA)) ? osb_left_reg[1] : 24'd0;
    host_room2 = (osb_open[2] && (osb_phase_reg[2] == PH_DATA)) ? osb_left_reg[2] : 24'd0;
    host_room3 = (osb_open[3] && (osb_phase_reg[3] == PH_DATA)) ? osb_left_reg[3] : 24'd0;
  end

  // -------------------------------------------------------------------------
  // Context updates
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        osb_state_reg[osb] <= OS_CLOSED;
        osb_phase_reg[osb] <= PH_DATA;
        osb_left_reg[osb]  <= 24'd0;
      end
      osb_next_valid_reg <= {OSBS{1'b0}};
      osb_look_valid_reg <= {OSBS{1'b0}};
      osb_look_pend_reg  <= {OSBS{1'b0}};
      osb_grp_valid_reg  <= {OSBS{1'b0}};
      osb_started_reg    <= {OSBS{1'b0}};
      mj_grp_cnt_reg     <= 5'd0;
      mj_grp_urgent_reg  <= 1'b0;
      osb_copy_reg       <= {OSBS{1'b1}};
      osb_saved_reg      <= {OSBS{1'b0}};
      area_busy_reg      <= 16'd0;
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

      // retired planes of the map/journal superblock, after any failed block of the same cycle
      if (mj_strip) begin
        osb_good_reg[`BFT_OSB_MJ] <= osb_good_reg[`BFT_OSB_MJ] & ~retired_planes &
            ~(bad_hit[`BFT_OSB_MJ] ? bad_onehot : {`BFT_BADMAP_W{1'b0}});
        osb_look_valid_reg[`BFT_OSB_MJ] <= 1'b0;
        osb_look_pend_reg[`BFT_OSB_MJ] <= 1'b1;
      end

      // step the idle map/journal cursor off a retired die
      if (mj_skip) begin
        osb_look_valid_reg[`BFT_OSB_MJ] <= 1'b0;
        osb_look_pend_reg[`BFT_OSB_MJ]  <= 1'b1;
        if (osb_next_valid_reg[`BFT_OSB_MJ]) begin
          osb_die_reg[`BFT_OSB_MJ]   <= osb_next_die_reg[`BFT_OSB_MJ];
          osb_pmask_reg[`BFT_OSB_MJ] <= osb_next_pmask_reg[`BFT_OSB_MJ];
          osb_plane_reg[`BFT_OSB_MJ] <= low_plane(osb_next_pmask_reg[`BFT_OSB_MJ]);
        end else begin
          osb_page_reg[`BFT_OSB_MJ]  <= osb_page_reg[`BFT_OSB_MJ] + 1'b1;
          osb_die_reg[`BFT_OSB_MJ]   <= osb_first_die_reg[`BFT_OSB_MJ];
          osb_pmask_reg[`BFT_OSB_MJ] <= osb_first_pmask_reg[`BFT_OSB_MJ];
          osb_plane_reg[`BFT_OSB_MJ] <= low_plane(osb_first_pmask_reg[`BFT_OSB_MJ]);
        end
      end

      // summary phases: mark the P2L words, wait for their responses, place
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        if (osb_sum_en[osb]) begin
          osb_left_reg[osb] <= left_next[osb];
          if (osb_open[osb] && (osb_phase_reg[osb] == PH_DATA) && left_next_zero[osb])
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

      // placement: the cursor moves for every unit, marking ones included
      if (go) begin
        if (!cur_completes) begin
          if (cur_unit != 2'd3) begin
            osb_unit_reg[sel_osb] <= cur_unit + 1'b1;
          end else begin
            osb_unit_reg[sel_osb]  <= {`BFT_UNIT_W{1'b0}};
            osb_plane_reg[sel_osb] <= cur_next_plane;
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
          end else if (!hot_stop) begin
            osb_state_reg[sel_osb] <= OS_CLOSED;
          end
        end

        if (!sel_mark) begin
          if (!cur_completes) begin
            osb_started_reg[sel_osb] <= 1'b1;
            if (sel_is_mj) begin
              mj_grp_urgent_reg   <= new_urgent;
              mj_grp_cnt_reg      <= new_mjcnt;
              mj_grp_posfirst_reg <= new_posfirst;
            end
          end else begin
            osb_started_reg[sel_osb]   <= 1'b0;
            osb_grp_valid_reg[sel_osb] <= 1'b0;
            if (sel_is_mj) begin
              mj_grp_urgent_reg <= 1'b0;
              mj_grp_cnt_reg    <= 5'd0;
            end
          end
        end

        // the first marked position is where summary unit 0 goes
        // A summary pass is picked from sum_osb, which settles ahead of sel_osb.
        if (sel_mark && !osb_saved_reg[sum_osb]) begin
          osb_saved_reg[sum_osb]      <= 1'b1;
          osb_save_page_reg[sum_osb]  <= osb_page_reg[sum_osb];
          osb_save_die_reg[sum_osb]   <= osb_die_reg[sum_osb];
          osb_save_pmask_reg[sum_osb] <= osb_pmask_reg[sum_osb];
          osb_save_plane_reg[sum_osb] <= osb_plane_reg[sum_osb];
          osb_save_unit_reg[sum_osb]  <= osb_unit_reg[sum_osb];
        end

        if (sel_place) begin
          osb_sumk_reg[sum_osb]   <= osb_sumk_reg[sum_osb] + 1'b1;
          osb_sumref_reg[sum_osb] <= osb_sumref_reg[sum_osb] + 1'b1;
        end
      end

      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        if (dead_done[osb]) osb_state_reg[osb] <= OS_CLOSED;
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
        if (ctx_osb == `BFT_OSB_MJ) begin
          mj_grp_urgent_reg <= 1'b0;
          mj_grp_cnt_reg    <= 5'd0;
        end
        osb_copy_reg[ctx_osb]  <= !osb_copy_reg[ctx_osb];
        osb_phase_reg[ctx_osb] <= PH_DATA;
        osb_left_reg[ctx_osb]  <= ctx_data_units;
        osb_saved_reg[ctx_osb] <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Superblock with no good block left
  // -------------------------------------------------------------------------
  // Both flags are flops, so the pick only sees a flop. The empty map is seen a cycle after
  // the failure that empties it, which is still ahead of any lookahead answer, so the cursor
  // never moves to a position without a plane. A halted context closes without a placement
  // and marks its tracker full with a bad summary, which asks for the rewrite. A summary pass
  // that has marked its first position walks to the end instead. The halt is a cycle late on
  // a unit placed just before it, so the close also checks that no group has started.

  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      dead_pick[osb] = osb_halt_reg[osb] && !osb_started_reg[osb] && osb_open[osb];
    end
    dead_done = dead_pick & ~(dead_pick -{{(OSBS - 1) {1'b0}}, 1'b1});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      osb_dead_reg <= {OSBS{1'b0}};
      osb_halt_reg <= {OSBS{1'b0}};
      dead_close   <= 1'b0;
    end else begin
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        osb_dead_reg[osb] <= osb_open[osb] && (osb_good_reg[osb] == {`BFT_BADMAP_W{1'b0}});
        osb_halt_reg[osb] <= osb_open[osb] && (osb_good_reg[osb] == {`BFT_BADMAP_W{1'b0}}) &&
            ((osb_phase_reg[osb] == PH_DATA) ||
             ((osb_phase_reg[osb] == PH_MARK) && !osb_saved_reg[osb])) &&
            !osb_started_reg[osb] && !dead_done[osb];
      end
      dead_close <= |dead_done;
    end
  end

  always @(posedge clk) begin
    for (osb = OSBS - 1; osb >= 0; osb = osb - 1) begin
      if (dead_done[osb]) dead_trk <= osb_trk_reg[osb];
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

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, orig_diff[30:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
