// Allocator open control: which context asks the opener for a superblock, the map/journal
// successor, the bad marks and the retire finish. A context opens only once the P2L area it is
// due to use is free. Data superblocks open when the retired mask changes are padded to their
// close, and open_clear tells the drain when every one of them has closed.
`include "bft_defs.vh"

module bft_alloc_start (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     active,
    input  wire [  `BFT_PAGE_W-1:0] geom_pages,
    input  wire [   `BFT_DIE_W-1:0] geom_die_last,
    input  wire [    `BFT_DIES-1:0] geom_die_mask,
    input  wire [  `BFT_PLANES-1:0] geom_plane_mask,
    input  wire [    `BFT_DIES-1:0] retired_mask,
    // requests
    input  wire                     rt_valid,
    input  wire [   `BFT_OSB_W-1:0] rt_osb,
    input  wire                     wq_valid,
    input  wire [   `BFT_OSB_W-1:0] wq_osb,
    input  wire                     gq_valid,
    input  wire [   `BFT_OSB_W-1:0] gq_osb,
    input  wire                     jq_valid,
    input  wire                     cp_valid,
    // contexts
    input  wire                     mj_open,
    input  wire [              7:0] osb_closed,
    input  wire [              7:0] osb_copy,
    input  wire [              7:0] osb_padable,
    input  wire [             15:0] area_busy,
    input  wire [              3:0] host_empty,
    input  wire                     mj_half,
    // retired planes taken out of the open map/journal superblock
    output wire                     strip_allow,
    input  wire                     mj_strip,
    input  wire [    `BFT_SB_W-1:0] mj_strip_sb,
    input  wire [`BFT_BADMAP_W-1:0] mj_strip_planes,
    input  wire                     mj_retired_busy,
    input  wire                     mj_retired_pad,
    // trackers
    input  wire                     trk_free_found,
    input  wire [              3:0] trk_free,
    input  wire                     close_valid,
    input  wire [              3:0] close_area,
    // opener
    output wire                     start_valid,
    output wire [   `BFT_OSB_W-1:0] start_osb,
    output wire                     mj_pre_start,
    output wire                     open_abort,
    output wire                     commit_valid,
    output wire [   `BFT_OSB_W-1:0] commit_osb,
    output wire [    `BFT_SB_W-1:0] commit_sb,
    output wire                     commit_empty,
    output wire [             23:0] commit_data_units,
    output wire [              3:0] commit_area,
    output wire                     take_valid,
    input  wire                     take_ready,
    output wire                     take_cold,
    output wire [   `BFT_TKC_W-1:0] take_class,
    input  wire                     got_valid,
    input  wire [    `BFT_SB_W-1:0] got_sb,
    output wire                     badrd_valid,
    output wire [    `BFT_SB_W-1:0] badrd_sb,
    input  wire [`BFT_BADMAP_W-1:0] badrd_map,
    output wire                     open_rec_valid,
    input  wire                     open_rec_ready,
    output wire [   `BFT_REC_W-1:0] open_rec_data,
    // context commit: an open, or a parked successor taking over
    output wire                     ctx_commit,
    output wire [   `BFT_OSB_W-1:0] ctx_osb,
    output wire [    `BFT_SB_W-1:0] ctx_sb,
    output wire [              3:0] ctx_trk,
    output wire [`BFT_BADMAP_W-1:0] ctx_good,
    output wire [   `BFT_DIE_W-1:0] ctx_first_die,
    output wire [  `BFT_PLANES-1:0] ctx_first_pmask,
    output wire                     ctx_empty,
    output wire [             23:0] ctx_data_units,
    output wire                     mj_parked,
    // bad marks
    input  wire                     walk_mark_valid,
    output wire                     walk_mark_ready,
    input  wire [    `BFT_SB_W-1:0] walk_mark_sb,
    input  wire [              7:0] walk_mark_index,
    output wire                     badmark_valid,
    input  wire                     badmark_ready,
    output wire [    `BFT_SB_W-1:0] badmark_sb,
    output wire [              7:0] badmark_index,
    output wire                     retire_mark,
    // retire finish
    output wire                     finish_any,
    output reg  [   `BFT_OSB_W-1:0] finish_osb,
    output wire                     open_clear
);

  localparam OSBS = 8;
  localparam HOSTS = 4;
  localparam MJ_INDEX = 6;

  wire [`BFT_BADMAP_W-1:0] commit_good;
  wire [   `BFT_DIE_W-1:0] commit_first_die;
  wire [  `BFT_PLANES-1:0] commit_first_pmask;
  wire                     open_mark_valid;
  wire                     open_mark_ready;
  wire [    `BFT_SB_W-1:0] open_mark_sb;
  wire [              7:0] open_mark_index;
  reg  [         OSBS-1:0] open_request;
  reg  [         OSBS-1:0] area_free;
  reg                      opener_busy_reg;

  assign commit_area = {commit_osb, !osb_copy[commit_osb]};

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
  wire mj_is_open = mj_open;
  wire mj_park = commit_valid && (commit_osb == `BFT_OSB_MJ) && mj_pre_reg && mj_is_open;
  wire mj_unpark = mj_park_reg && !commit_valid && osb_closed[`BFT_OSB_MJ];

  assign mj_pre_start    = start_valid && (start_osb == `BFT_OSB_MJ) && mj_is_open;
  assign mj_parked       = mj_park_reg;

  assign ctx_commit      = (commit_valid && !mj_park) || mj_unpark;
  assign ctx_osb         = mj_unpark ? `BFT_OSB_MJ : commit_osb;
  assign ctx_sb          = mj_unpark ? mj_park_sb_reg : commit_sb;
  assign ctx_trk         = mj_unpark ? mj_park_trk_reg : trk_free;
  assign ctx_good        = mj_unpark ? mj_park_good_reg : commit_good;
  assign ctx_first_die   = mj_unpark ? mj_park_first_die_reg : commit_first_die;
  assign ctx_first_pmask = mj_unpark ? mj_park_first_pmask_reg : commit_first_pmask;
  assign ctx_empty       = mj_unpark ? mj_park_empty_reg : commit_empty;
  assign ctx_data_units  = mj_unpark ? 24'd0 : commit_data_units;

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

  // open requests
  integer osb;
  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      open_request[osb] = 1'b0;
      area_free[osb] = !area_busy[{osb[2:0], !osb_copy[osb]}];
    end
    if (!opener_busy_reg && !start_valid) begin
      if (rt_valid && osb_closed[rt_osb]) open_request[rt_osb] = 1'b1;
      if (wq_valid && osb_closed[wq_osb]) open_request[wq_osb] = 1'b1;
      if (gq_valid && osb_closed[gq_osb]) open_request[gq_osb] = 1'b1;
      if ((jq_valid || cp_valid) && osb_closed[`BFT_OSB_MJ] && !mj_park_reg)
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
      .geom_pages        (geom_pages),
      .geom_die_last     (geom_die_last),
      .geom_die_mask     (geom_die_mask),
      .geom_plane_mask   (geom_plane_mask),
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

  // Retired planes that left the open map/journal superblock are marked like the opener's, one
  // die at a time. A new strip waits until the marks of the last one are out.
  reg  [`BFT_BADMAP_W-1:0] strip_marks_reg;
  reg  [    `BFT_SB_W-1:0] strip_sb_reg;
  reg  [   `BFT_DIE_W-1:0] strip_die_reg;
  reg                      strip_busy_reg;
  wire [  `BFT_PLANES-1:0] strip_planes = strip_marks_reg[strip_die_reg*4+:4];
  wire [ `BFT_PLANE_W-1:0] strip_plane = strip_planes[0] ? 2'd0 : strip_planes[1] ? 2'd1 :
      strip_planes[2] ? 2'd2 : 2'd3;
  wire                     strip_die_end = (strip_die_reg >= geom_die_last);
  wire                     strip_mark_valid = strip_busy_reg && (strip_planes != 4'd0);
  wire                     strip_mark_ready;

  assign strip_allow = !strip_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      strip_busy_reg <= 1'b0;
    end else if (mj_strip) begin
      strip_busy_reg <= 1'b1;
    end else if (strip_busy_reg && (strip_planes == 4'd0) && strip_die_end) begin
      strip_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mj_strip) begin
      strip_marks_reg <= mj_strip_planes;
      strip_sb_reg    <= mj_strip_sb;
      strip_die_reg   <= {`BFT_DIE_W{1'b0}};
    end else if (strip_busy_reg) begin
      if (strip_mark_valid && strip_mark_ready)
        strip_marks_reg[{strip_die_reg, strip_plane}] <= 1'b0;
      else if ((strip_planes == 4'd0) && !strip_die_end) strip_die_reg <= strip_die_reg + 1'b1;
    end
  end

  // Bad marks: a failed block first, then the retired planes of a new superblock, then those of
  // the open map/journal superblock. A mark already offered keeps the port until it is taken, so
  // the payload holds under a stall.
  reg  open_mark_hold_reg;
  reg  strip_mark_hold_reg;
  wire opener_mark_sel = open_mark_valid && !strip_mark_hold_reg &&
      (!walk_mark_valid || open_mark_hold_reg);
  wire strip_mark_sel = strip_mark_valid && !open_mark_hold_reg &&
      (strip_mark_hold_reg || (!walk_mark_valid && !open_mark_valid));
  wire open_mark_sel = opener_mark_sel || strip_mark_sel;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_mark_hold_reg  <= 1'b0;
      strip_mark_hold_reg <= 1'b0;
    end else begin
      open_mark_hold_reg  <= opener_mark_sel && !badmark_ready;
      strip_mark_hold_reg <= strip_mark_sel && !badmark_ready;
    end
  end

  assign walk_mark_ready = badmark_ready && !open_mark_sel;
  assign open_mark_ready  = badmark_ready && opener_mark_sel;
  assign strip_mark_ready = badmark_ready && strip_mark_sel;
  assign badmark_valid    = walk_mark_valid || open_mark_valid || strip_mark_valid;
  assign badmark_sb       = opener_mark_sel ? open_mark_sb : strip_mark_sel ? strip_sb_reg :
      walk_mark_sb;
  assign badmark_index    = opener_mark_sel ? open_mark_index : strip_mark_sel ?
      {strip_die_reg, strip_plane} : walk_mark_index;
  assign retire_mark      = (open_mark_valid && open_mark_ready) ||
      (strip_mark_valid && strip_mark_ready);

  // A data superblock open when the retired mask changes may hold units on the new die. It is
  // padded to its close, so the drain can take it as CLOSED even when no traffic comes.
  //
  // Pacing let host units in against the room of their open superblock, so a host context is
  // padded only while no admitted unit waits for it. Units that come meanwhile fill the
  // superblock instead, and the pad stops within the cycles that the room margin covers.
  reg     [`BFT_DIES-1:0] retired_seen_reg;
  reg     [     OSBS-1:0] finish_reg;
  reg     [     OSBS-1:0] finish_go_reg;
  wire                    retired_change = retired_mask != retired_seen_reg;
  wire    [     OSBS-1:0] finish_pad = (finish_go_reg | {1'b0, mj_retired_pad, {MJ_INDEX{1'b0}}}) &
      osb_padable;

  assign finish_any = (finish_pad != {OSBS{1'b0}});

  integer                 finish_pick;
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
      finish_go_reg    <= {OSBS{1'b0}};
    end else begin
      retired_seen_reg <= retired_mask;
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        if (retired_change && (osb < MJ_INDEX) && !osb_closed[osb]) finish_reg[osb] <= 1'b1;
        else if (osb_closed[osb]) finish_reg[osb] <= 1'b0;
        finish_go_reg[osb] <= finish_reg[osb] && !osb_closed[osb] &&
            ((osb >= HOSTS) || host_empty[osb%HOSTS]);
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
        else if ((area < 2 * MJ_INDEX) && ((retired_change && area_busy[area]) ||
                 (commit_hit[area] && (retired_change || finish_reg[area/2]))))
          finish_area_reg[area] <= 1'b1;
      end
    end
  end

  // The drain's checkpoint round must not start while map/journal units can still land on a
  // retired die.
  assign open_clear = (finish_reg == {OSBS{1'b0}}) && (finish_area_reg == {(2 * OSBS) {1'b0}}) &&
      !retired_change && !mj_retired_busy;

endmodule
