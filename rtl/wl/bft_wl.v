// Wear leveling, grown-bad-block accounting and the DIE_RETIRE drain.
// We watch the superblock table's background sweep, one row at a time, and keep the lowest and
// highest erase count of the pass and the coldest CLOSED superblock (lowest count, then oldest
// close time). When a pass ends with the spread above the threshold, and the rate timer allows,
// the coldest one goes to bft_gc as a named victim. A drain walks the superblocks in index order
// with a pointer that moves as the sweep passes it, and asks bft_gc to drain the retired die of
// every CLOSED one, waiting out superblocks that are still OPEN or in GC. A drain also starts by
// itself when REPLAY completes with retired dies, because a cut may have stopped one.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_wl (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] reg_geom_dies,
    input  wire [              2:0] reg_geom_planes,
    input  wire [             10:0] reg_geom_blocks,
    input  wire [             11:0] reg_geom_pages,
    input  wire [             30:0] reg_user_capacity,
    input  wire [             15:0] reg_wl_threshold,
    input  wire                     reg_wl_enable,
    input  wire [             23:0] reg_wl_rate,
    input  wire                     cfg_io_enable,
    // sweep tap of bft_sbt
    input  wire                     swp_valid,
    input  wire [    `BFT_SB_W-1:0] swp_sb,
    input  wire [   `BFT_SBS_W-1:0] swp_state,
    input  wire [`BFT_ECOUNT_W-1:0] swp_ecount,
    input  wire [             15:0] swp_close,
    // grown bad blocks and retired superblocks
    input  wire                     grown_bad,
    input  wire                     retire_mark,
    input  wire                     sb_retired,
    // die drain
    // DIE_RETIRE: checks, commit and snapshot load from bft_cfg, then the drain
    input  wire                     ret_chk_valid,
    input  wire [             31:0] ret_chk_die,
    output wire                     ret_chk_done,
    output wire [              3:0] ret_chk_status,
    input  wire                     ret_commit,
    input  wire                     ret_load_valid,
    input  wire [    `BFT_DIES-1:0] ret_load_mask,
    output wire [    `BFT_DIES-1:0] retired_mask,
    input  wire                     dret_valid,
    input  wire [   `BFT_DIE_W-1:0] dret_die,
    input  wire                     open_clear,
    output wire                     drain_busy,
    output wire                     drain_done,
    // named victims to bft_gc
    output wire                     wlv_valid,
    input  wire                     wlv_ready,
    output wire [    `BFT_SB_W-1:0] wlv_sb,
    output wire                     wlv_drain,
    input  wire                     wlv_done,
    input  wire                     wlv_taken,
    input  wire                     drain_unit,
    // map/journal part of the drain
    output wire                     jdr_valid,
    output wire [   `BFT_DIE_W-1:0] jdr_die,
    input  wire                     jdr_done,
    // status
    output wire [             15:0] wl_spread,
    output wire                     drain_done_flag,
    output wire [   `BFT_DIE_W-1:0] drain_die,
    output wire [             15:0] drain_left,
    output wire [`BFT_WL_EVT_W-1:0] wl_events
);

  localparam EW = `BFT_ECOUNT_W;

  // -------------------------------------------------------------------------
  // Retired-die mask and DIE_RETIRE checks
  // -------------------------------------------------------------------------
  wire drain_busy_int;

  bft_wl_retire u_retire (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_geom_dies    (reg_geom_dies),
      .reg_geom_planes  (reg_geom_planes),
      .reg_geom_blocks  (reg_geom_blocks),
      .reg_geom_pages   (reg_geom_pages),
      .reg_user_capacity(reg_user_capacity),
      .chk_valid        (ret_chk_valid),
      .chk_die          (ret_chk_die),
      .chk_done         (ret_chk_done),
      .chk_status       (ret_chk_status),
      .commit_valid     (ret_commit),
      .commit_die       (dret_die),
      .load_valid       (ret_load_valid),
      .load_mask        (ret_load_mask),
      .drain_busy       (drain_busy_int),
      .retired_mask     (retired_mask)
  );

  // -------------------------------------------------------------------------
  // Tap register
  // -------------------------------------------------------------------------
  reg                  tap_valid_reg;
  reg [ `BFT_SB_W-1:0] tap_sb_reg;
  reg [`BFT_SBS_W-1:0] tap_state_reg;
  reg [        EW-1:0] tap_ecount_reg;
  reg [          15:0] tap_close_reg;

  always @(posedge clk) begin
    if (!rst_n) tap_valid_reg <= 1'b0;
    else tap_valid_reg <= swp_valid;
    tap_sb_reg     <= swp_sb;
    tap_state_reg  <= swp_state;
    tap_ecount_reg <= swp_ecount;
    tap_close_reg  <= swp_close;
  end

  // Superblock 0 is reserved, so the sweep always shows it first; its row ends one pass and
  // starts the next. RESERVED and RETIRED rows take no part in the counts, and neither do MAPJ
  // rows, whose erase counts stay frozen until the next REPLAY and would hold the spread up.
  wire tap_wrap = tap_valid_reg && (tap_sb_reg == {`BFT_SB_W{1'b0}});
  wire tap_counted = tap_valid_reg && (tap_state_reg != `BFT_SBS_RESERVED) &&
                     (tap_state_reg != `BFT_SBS_RETIRED) && (tap_state_reg != `BFT_SBS_MAPJ);
  wire tap_closed = tap_valid_reg && (tap_state_reg == `BFT_SBS_CLOSED);

  // -------------------------------------------------------------------------
  // Pass accumulators
  // -------------------------------------------------------------------------
  reg pass_live_reg;
  reg pass_any_reg;
  reg [EW-1:0] pass_min_reg;
  reg [EW-1:0] pass_max_reg;
  reg cold_any_reg;
  reg [`BFT_SB_W-1:0] cold_sb_reg;
  reg [EW-1:0] cold_ecount_reg;
  reg [15:0] cold_close_reg;

  // older close time by wrapped difference, as the table ages rows
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] close_diff = tap_close_reg - cold_close_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tap_older = close_diff[15];
  wire          tap_colder = !cold_any_reg || (tap_ecount_reg < cold_ecount_reg) ||
                             ((tap_ecount_reg == cold_ecount_reg) && tap_older);

  // results of the last whole pass
  reg result_valid_reg;
  reg [EW-1:0] result_min_reg;
  reg [EW-1:0] result_max_reg;
  reg result_cold_any_reg;
  reg [`BFT_SB_W-1:0] result_cold_sb_reg;
  reg [EW-1:0] result_cold_ecount_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_live_reg       <= 1'b0;
      pass_any_reg        <= 1'b0;
      cold_any_reg        <= 1'b0;
      result_valid_reg    <= 1'b0;
      result_cold_any_reg <= 1'b0;
    end else begin
      result_valid_reg <= 1'b0;
      if (tap_wrap) begin
        pass_live_reg <= 1'b1;
        pass_any_reg  <= 1'b0;
        cold_any_reg  <= 1'b0;
        if (pass_live_reg && pass_any_reg) begin
          result_valid_reg    <= 1'b1;
          result_cold_any_reg <= cold_any_reg;
        end
      end else if (pass_live_reg) begin
        if (tap_counted) pass_any_reg <= 1'b1;
        if (tap_closed && tap_colder) cold_any_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tap_wrap) begin
      result_min_reg         <= pass_min_reg;
      result_max_reg         <= pass_max_reg;
      result_cold_sb_reg     <= cold_sb_reg;
      result_cold_ecount_reg <= cold_ecount_reg;
    end
    if (tap_counted && !tap_wrap) begin
      if (!pass_any_reg || (tap_ecount_reg < pass_min_reg)) pass_min_reg <= tap_ecount_reg;
      if (!pass_any_reg || (tap_ecount_reg > pass_max_reg)) pass_max_reg <= tap_ecount_reg;
    end
    if (tap_closed && tap_colder && !tap_wrap) begin
      cold_sb_reg     <= tap_sb_reg;
      cold_ecount_reg <= tap_ecount_reg;
      cold_close_reg  <= tap_close_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Rate timer: no nomination until it has run down. A nomination that bft_sbt
  // refuses moved nothing, so it gives the timer back.
  // -------------------------------------------------------------------------
  reg  [23:0] rate_reg;
  wire        nominate;
  wire        refused;

  always @(posedge clk) begin
    if (!rst_n) rate_reg <= 24'd0;
    else if (nominate) rate_reg <= reg_wl_rate;
    else if (refused) rate_reg <= 24'd0;
    else if (rate_reg != 24'd0) rate_reg <= rate_reg - 24'd1;
  end

  // Spread of the last pass, then its comparison with the threshold. The coldest superblock must
  // itself lie more than the threshold below the highest count, or moving it gains nothing.
  reg                 spread_new_reg;
  reg [         15:0] spread_reg;
  reg [         15:0] cold_gap_reg;
  reg                 over_reg;
  reg                 cold_ok_reg;
  reg [`BFT_SB_W-1:0] cold_pick_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spread_new_reg <= 1'b0;
      spread_reg     <= 16'd0;
      over_reg       <= 1'b0;
      cold_ok_reg    <= 1'b0;
    end else begin
      spread_new_reg <= result_valid_reg;
      if (result_valid_reg) begin
        spread_reg    <= result_max_reg - result_min_reg;
        cold_gap_reg  <= result_max_reg - result_cold_ecount_reg;
        cold_ok_reg   <= result_cold_any_reg;
        cold_pick_reg <= result_cold_sb_reg;
      end
      if (spread_new_reg)
        over_reg <= (spread_reg > reg_wl_threshold) && (cold_gap_reg > reg_wl_threshold);
      else if (nominate) over_reg <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Drain walk
  // -------------------------------------------------------------------------
  localparam [1:0] D_IDLE = 2'd0;
  localparam [1:0] D_WALK = 2'd1;
  localparam [1:0] D_MAPJ = 2'd2;
  localparam [1:0] D_END = 2'd3;

  reg     [           1:0] drain_state_reg;
  reg     [`BFT_DIE_W-1:0] drain_die_reg;
  reg     [          10:0] walk_reg;
  reg                      done_flag_reg;
  reg                      done_pulse_reg;
  reg     [          15:0] left_reg;
  reg                      req_busy_reg;
  reg                      req_valid_reg;
  reg                      req_drain_reg;
  reg     [ `BFT_SB_W-1:0] req_sb_reg;
  reg                      jdr_valid_reg;

  // the end of REPLAY restarts the drain of the retired dies; the highest one is reported
  reg                      io_seen_reg;
  wire                     restart = cfg_io_enable && !io_seen_reg && (|retired_mask);
  reg     [`BFT_DIE_W-1:0] top_die;
  integer                  d;
  always @(*) begin
    top_die = {`BFT_DIE_W{1'b0}};
    for (d = 0; d < `BFT_DIES; d = d + 1) if (retired_mask[d]) top_die = d[`BFT_DIE_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) io_seen_reg <= 1'b0;
    else io_seen_reg <= cfg_io_enable;
  end

  wire walking = drain_state_reg == D_WALK;
  wire at_walk = tap_valid_reg && ({1'b0, tap_sb_reg} == walk_reg);
  wire walk_last = (walk_reg + 11'd1) >= reg_geom_blocks;

  // what the row at the pointer asks for: a drain, a later look, or nothing
  wire row_open = tap_state_reg == `BFT_SBS_OPEN;
  wire row_wait = (tap_state_reg == `BFT_SBS_VICTIM) || (row_open && !open_clear);
  wire row_drain = tap_state_reg == `BFT_SBS_CLOSED;
  wire walk_look = walking && at_walk && !req_busy_reg;
  wire walk_req = walk_look && row_drain;
  wire walk_skip = walk_look && !row_drain && !row_wait;

  // a drained superblock moves the pointer on; one that was not taken is looked at again
  wire req_back = req_busy_reg && wlv_done;
  wire drain_back = req_back && req_drain_reg;
  assign refused = req_back && !req_drain_reg && !wlv_taken;
  wire walk_step = walk_skip || (drain_back && wlv_taken);

  assign nominate = !req_busy_reg && (drain_state_reg == D_IDLE) && cfg_io_enable &&
                    reg_wl_enable && over_reg && cold_ok_reg && (rate_reg == 24'd0) &&
                    !spread_new_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_state_reg <= D_IDLE;
      drain_die_reg   <= {`BFT_DIE_W{1'b0}};
      walk_reg        <= 11'd0;
      done_flag_reg   <= 1'b0;
      done_pulse_reg  <= 1'b0;
      jdr_valid_reg   <= 1'b0;
    end else begin
      done_pulse_reg <= 1'b0;
      case (drain_state_reg)
        D_IDLE: begin
          if (dret_valid || restart) begin
            drain_die_reg   <= dret_valid ? dret_die : top_die;
            walk_reg        <= 11'd1;
            done_flag_reg   <= 1'b0;
            drain_state_reg <= (reg_geom_blocks > 11'd1) ? D_WALK : D_MAPJ;
          end
        end
        D_WALK: begin
          if (walk_step) begin
            if (walk_last) drain_state_reg <= D_MAPJ;
            else walk_reg <= walk_reg + 11'd1;
          end
        end
        D_MAPJ: begin
          // The round must not start while map/journal units can still land on the die.
          if (!req_busy_reg && (open_clear || jdr_valid_reg)) begin
            jdr_valid_reg <= 1'b1;
            if (jdr_valid_reg && jdr_done) begin
              jdr_valid_reg   <= 1'b0;
              drain_state_reg <= D_END;
            end
          end
        end
        default: begin
          done_flag_reg   <= 1'b1;
          done_pulse_reg  <= 1'b1;
          drain_state_reg <= D_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) left_reg <= 16'd0;
    else if (walking) left_reg <= {5'd0, reg_geom_blocks - walk_reg};
    else left_reg <= 16'd0;
  end

  // -------------------------------------------------------------------------
  // Named victim request: one at a time, held until taken, then its answer
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      req_busy_reg  <= 1'b0;
      req_valid_reg <= 1'b0;
      req_drain_reg <= 1'b0;
    end else begin
      if (walk_req || nominate) begin
        req_busy_reg  <= 1'b1;
        req_valid_reg <= 1'b1;
        req_drain_reg <= walk_req;
      end else begin
        if (req_valid_reg && wlv_ready) req_valid_reg <= 1'b0;
        if (req_back) req_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_req) req_sb_reg <= tap_sb_reg;
    else if (nominate) req_sb_reg <= cold_pick_reg;
  end

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  reg [`BFT_WL_EVT_W-1:0] events_reg;
  reg                     retire_mark_reg;

  // The table marks a block one cycle after it takes the mark, and the planes of a retired die
  // that a new superblock leaves out are not grown bad blocks.
  always @(posedge clk) begin
    if (!rst_n) retire_mark_reg <= 1'b0;
    else retire_mark_reg <= retire_mark;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`BFT_WL_EVT_W{1'b0}};
    end else begin
      events_reg[`BFT_LEV_WL_MOVE]    <= req_back && !req_drain_reg && wlv_taken;
      events_reg[`BFT_LEV_GROWN_BAD]  <= grown_bad && !retire_mark_reg;
      events_reg[`BFT_LEV_DRAIN_UNIT] <= drain_unit;
      events_reg[`BFT_LEV_SB_RETIRED] <= sb_retired;
      events_reg[`BFT_LEV_DRAIN_DONE] <= done_pulse_reg;
    end
  end

  assign drain_busy_int  = drain_state_reg != D_IDLE;
  assign drain_busy      = drain_busy_int;
  assign drain_done      = done_pulse_reg;
  assign wlv_valid       = req_valid_reg;
  assign wlv_sb          = req_sb_reg;
  assign wlv_drain       = req_drain_reg;
  assign jdr_valid       = jdr_valid_reg;
  assign jdr_die         = drain_die_reg;
  assign wl_spread       = spread_reg;
  assign drain_done_flag = done_flag_reg;
  assign drain_die       = drain_die_reg;
  assign drain_left      = left_reg;
  assign wl_events       = events_reg;

endmodule
