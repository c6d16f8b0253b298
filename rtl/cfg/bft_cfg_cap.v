// Capacity limit of the config unit. A sequential pass of about 40 cycles
// computes the limit and the write-protect floor from the geometry, the
// retired dies, the pool counts of the superblock table, MJ_RECLAIM and the
// GC high level, with shift-and-add products and no divide. Passes run back
// to back on the committed state, and a check request of an operation gets a
// pass of its own with the levels or the die mask it would commit. Only a
// firmware change (a register of the rule, or the levels of a GC_TUNE from the
// queue) can set USER_OVER, and any later pass clears it once the limit covers
// USER_CAPACITY, so a limit that falls with the pool or at REPLAY never stops I/O.
`include "bft_defs.vh"

module bft_cfg_cap (
    input wire clk,
    input wire rst_n,

    input wire [             6:0] reg_geom_dies,
    input wire [             2:0] reg_geom_planes,
    input wire [            10:0] reg_geom_blocks,
    input wire [            11:0] reg_geom_pages,
    input wire [             3:0] reg_mj_reclaim,
    input wire [            30:0] reg_user_capacity,
    input wire [`BFT_DIES-1:0]    retired_mask,
    input wire [             7:0] gc_high,
    input wire [             7:0] gc_reserve,
    input wire [            17:0] pool_bad_blocks,
    input wire [            10:0] pool_retired,
    input wire [            31:0] active_units,
    input wire                    tune_write,
    input wire                    replay_active,

    // check of an operation: levels of a GC_TUNE or one more retired die
    input  wire                  check_valid,
    input  wire [           7:0] check_high,
    input  wire [           7:0] check_reserve,
    input  wire                  check_retire,
    input  wire [`BFT_DIE_W-1:0] check_die,
    output wire                  check_done,
    output wire [          31:0] check_limit,

    // limits of the committed state
    output wire        cap_valid,
    output wire [31:0] cap_limit,
    output wire [31:0] cap_floor,
    output wire        user_over,
    output wire        spare_low,
    output wire        write_protect
);

  localparam [3:0] S_START = 4'd0;
  localparam [3:0] S_DIES = 4'd1;
  localparam [3:0] S_BLOCKS = 4'd2;
  localparam [3:0] S_PAGES = 4'd3;
  localparam [3:0] S_TERMS = 4'd4;
  localparam [3:0] S_STEPS = 4'd5;
  localparam [3:0] S_SPARE = 4'd6;
  localparam [3:0] S_RESULT = 4'd7;
  localparam [3:0] S_CLAMP = 4'd8;

  // the four host streams, two GC streams, the map/journal stream, its
  // successor and two victims in flight
  localparam [9:0] HELD_FIXED = 10'd10;
  localparam [8:0] HIGH_MIN = 9'd5;
  localparam W = 35;

  reg [3:0] state_reg;
  reg [3:0] step_reg;
  reg check_pending_reg;
  reg check_pass_reg;
  reg over_pending_reg;
  reg over_pass_reg;

  // firmware settings of the rule, as last seen
  reg [67:0] registers_reg;
  reg [15:0] levels_reg;
  reg tune_write_reg;

  // inputs of the pass
  reg [6:0] dies_reg;
  reg [2:0] planes_reg;
  reg [10:0] blocks_reg;
  reg [11:0] pages_reg;
  reg [9:0] held_reg;
  reg [`BFT_DIES-1:0] mask_reg;
  reg [17:0] bad_reg;
  reg [10:0] retired_sbs_reg;

  // terms
  reg [6:0] retired_dies_reg;
  reg [20:0] row_units_reg;
  reg [29:0] bad_units_reg;
  reg [22:0] data_units_reg;
  reg [22:0] gain_reg;
  reg signed [11:0] data_sbs_reg;
  reg [W-1:0] limit_acc_reg;
  reg [W-1:0] floor_acc_reg;

  // shift-and-add operands
  reg [11:0] page_bits_reg;
  reg [20:0] row_step_reg;
  reg [29:0] bad_step_reg;
  reg [9:0] sb_bits_reg;
  reg [W-1:0] limit_step_reg;
  reg [W-1:0] floor_step_reg;

  // results
  reg check_done_reg;
  reg [31:0] check_limit_reg;
  reg cap_valid_reg;
  reg [31:0] cap_limit_reg;
  reg [31:0] cap_floor_reg;
  reg user_over_reg;
  reg spare_low_reg;
  reg write_protect_reg;

  // Losses seen by the passes. While REPLAY runs they stay as they were at its
  // start, so the settings that it restores are judged before the bad blocks,
  // retired superblocks and retired dies that it restores, whatever their order.
  reg [17:0] held_bad_reg;
  reg [10:0] held_retired_reg;
  reg [`BFT_DIES-1:0] held_mask_reg;

  always @(posedge clk) begin
    if (!replay_active) begin
      held_bad_reg     <= pool_bad_blocks;
      held_retired_reg <= pool_retired;
      held_mask_reg    <= retired_mask;
    end
  end

  wire [17:0] pass_bad = replay_active ? held_bad_reg : pool_bad_blocks;
  wire [10:0] pass_retired = replay_active ? held_retired_reg : pool_retired;
  wire [`BFT_DIES-1:0] pass_mask = replay_active ? held_mask_reg : retired_mask;

  // the high level that pacing applies: max(high, reserve + 3, 5)
  wire [7:0] pass_high = check_pending_reg ? check_high : gc_high;
  wire [7:0] pass_reserve = check_pending_reg ? check_reserve : gc_reserve;
  wire [8:0] reserve_high = {1'b0, pass_reserve} + 9'd3;
  wire [8:0] high_floor = (reserve_high > HIGH_MIN) ? reserve_high : HIGH_MIN;
  wire [8:0] high_eff = ({1'b0, pass_high} > high_floor) ? {1'b0, pass_high} : high_floor;
  wire [`BFT_DIES-1:0] check_mask = pass_mask |
      (check_retire ? ({{(`BFT_DIES - 1) {1'b0}}, 1'b1} << check_die) : {`BFT_DIES{1'b0}});

  // retired dies below GEOM_DIES, eight at a time
  reg [3:0] byte_count;
  integer i;
  always @(*) begin
    byte_count = 4'd0;
    for (i = 0; i < 8; i = i + 1) begin
      if (mask_reg[{step_reg[2:0], i[2:0]}] && ({1'b0, step_reg[2:0], i[2:0]} < dies_reg))
        byte_count = byte_count + 4'd1;
    end
  end

  wire [6:0] dies_in_service = dies_reg - retired_dies_reg;
  wire [8:0] blocks_in_service = (planes_reg[0] ? {2'd0, dies_in_service} : 9'd0) +
      (planes_reg[1] ? {1'b0, dies_in_service, 1'b0} : 9'd0) +
      (planes_reg[2] ? {dies_in_service, 2'b00} : 9'd0);
  wire [22:0] nominal_units = {row_units_reg, 2'b00};
  wire [11:0] pool_sbs = {1'b0, blocks_reg} - 12'd1 - {1'b0, retired_sbs_reg};
  wire [W-1:0] bad_total = {{(W - 32) {1'b0}}, bad_units_reg, 2'b00};
  wire [W-1:0] limit_raw = limit_acc_reg - bad_total;
  wire [W-1:0] floor_raw = floor_acc_reg - bad_total;
  wire no_data_sbs = data_sbs_reg[11] || (data_sbs_reg == 12'sd0);

  // Firmware changes. The levels count only in the cycle after a GC_TUNE
  // from the queue commits, so REPLAY's restore of them never sets USER_OVER.
  wire [67:0] registers = {
    reg_user_capacity,
    reg_mj_reclaim,
    reg_geom_dies,
    reg_geom_planes,
    reg_geom_blocks,
    reg_geom_pages
  };
  wire [15:0] levels = {gc_high, gc_reserve};
  wire settings_changed = (registers != registers_reg) ||
      (tune_write_reg && (levels != levels_reg));

  always @(posedge clk) begin
    registers_reg <= registers;
    levels_reg    <= levels;
  end

  always @(posedge clk) begin
    if (!rst_n) tune_write_reg <= 1'b0;
    else tune_write_reg <= tune_write;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= S_START;
      step_reg          <= 4'd0;
      check_pending_reg <= 1'b0;
      check_pass_reg    <= 1'b0;
      over_pending_reg  <= 1'b1;
      over_pass_reg     <= 1'b0;
      check_done_reg    <= 1'b0;
      check_limit_reg   <= 32'd0;
      cap_valid_reg     <= 1'b0;
      cap_limit_reg     <= 32'd0;
      cap_floor_reg     <= 32'd0;
    end else begin
      check_done_reg <= 1'b0;
      if (check_valid) check_pending_reg <= 1'b1;
      if (settings_changed) over_pending_reg <= 1'b1;

      case (state_reg)
        S_START: begin
          dies_reg         <= reg_geom_dies;
          planes_reg       <= reg_geom_planes;
          blocks_reg       <= reg_geom_blocks;
          pages_reg        <= reg_geom_pages;
          held_reg         <= HELD_FIXED + {6'd0, reg_mj_reclaim} + {1'b0, high_eff};
          mask_reg         <= check_pending_reg ? check_mask : pass_mask;
          bad_reg          <= pass_bad;
          retired_sbs_reg  <= pass_retired;
          check_pass_reg   <= check_pending_reg;
          retired_dies_reg <= 7'd0;
          step_reg         <= 4'd0;
          state_reg        <= S_DIES;
          if (check_pending_reg && !check_valid) check_pending_reg <= 1'b0;

          // a change after this cycle is left pending for the next pass
          over_pass_reg <= !check_pending_reg && (over_pending_reg || settings_changed);
          if (!check_pending_reg) over_pending_reg <= 1'b0;
        end

        S_DIES: begin
          retired_dies_reg <= retired_dies_reg + {3'd0, byte_count};
          step_reg         <= step_reg + 4'd1;
          if (step_reg == 4'd7) state_reg <= S_BLOCKS;
        end

        // blocks per superblock in service, planes 1 to 4
        S_BLOCKS: begin
          row_step_reg <= {12'd0, blocks_in_service};
          bad_step_reg <= {12'd0, bad_reg};
          page_bits_reg <= pages_reg;
          row_units_reg <= 21'd0;
          bad_units_reg <= 30'd0;
          step_reg <= 4'd0;
          state_reg <= S_PAGES;
        end

        // blocks x pages and bad blocks x pages, one page bit a cycle
        S_PAGES: begin
          if (page_bits_reg[0]) begin
            row_units_reg <= row_units_reg + row_step_reg;
            bad_units_reg <= bad_units_reg + bad_step_reg;
          end
          page_bits_reg <= {1'b0, page_bits_reg[11:1]};
          row_step_reg  <= {row_step_reg[19:0], 1'b0};
          bad_step_reg  <= {bad_step_reg[28:0], 1'b0};
          step_reg      <= step_reg + 4'd1;
          if (step_reg == 4'd11) state_reg <= S_TERMS;
        end

        S_TERMS: begin
          data_units_reg <= nominal_units - {11'd0, pages_reg};
          gain_reg       <= {4'd0, nominal_units[22:4]};
          data_sbs_reg   <= $signed(pool_sbs) - $signed({2'b00, held_reg});
          state_reg      <= S_STEPS;
        end

        S_STEPS: begin
          limit_step_reg <= {12'd0, data_units_reg - gain_reg};
          floor_step_reg <= {12'd0, data_units_reg - {2'd0, gain_reg[22:2]}};
          sb_bits_reg    <= data_sbs_reg[9:0];
          limit_acc_reg  <= {W{1'b0}};
          floor_acc_reg  <= {W{1'b0}};
          step_reg       <= 4'd0;
          state_reg      <= S_SPARE;
        end

        // data superblocks times the room each keeps, one bit a cycle
        S_SPARE: begin
          if (sb_bits_reg[0]) begin
            limit_acc_reg <= limit_acc_reg + limit_step_reg;
            floor_acc_reg <= floor_acc_reg + floor_step_reg;
          end
          sb_bits_reg    <= {1'b0, sb_bits_reg[9:1]};
          limit_step_reg <= {limit_step_reg[W-2:0], 1'b0};
          floor_step_reg <= {floor_step_reg[W-2:0], 1'b0};
          step_reg       <= step_reg + 4'd1;
          if (step_reg == 4'd9) state_reg <= S_RESULT;
        end

        S_RESULT: begin
          if (check_pass_reg) begin
            check_done_reg  <= 1'b1;
            check_limit_reg <= (no_data_sbs || limit_raw[W-1]) ? 32'd0 : limit_raw[31:0];
          end else begin
            cap_valid_reg <= 1'b1;
            cap_limit_reg <= (no_data_sbs || limit_raw[W-1]) ? 32'd0 : limit_raw[31:0];
            cap_floor_reg <= (no_data_sbs || floor_raw[W-1]) ? 32'd0 : floor_raw[31:0];
          end
          state_reg <= S_CLAMP;
        end

        S_CLAMP: state_reg <= S_START;

        default: state_reg <= S_START;
      endcase
    end
  end

  // committed status
  always @(posedge clk) begin
    if (!rst_n) begin
      user_over_reg     <= 1'b0;
      spare_low_reg     <= 1'b0;
      write_protect_reg <= 1'b0;
    end else begin
      // A pass that saw a firmware change decides nothing, and the next pass
      // decides with the new settings.
      if ((state_reg == S_CLAMP) && !check_pass_reg && !over_pending_reg && !settings_changed) begin
        if (over_pass_reg) user_over_reg <= ({1'b0, reg_user_capacity} > cap_limit_reg);
        else if ({1'b0, reg_user_capacity} <= cap_limit_reg) user_over_reg <= 1'b0;
      end
      spare_low_reg     <= cap_valid_reg && (active_units > cap_limit_reg);
      write_protect_reg <= cap_valid_reg && (active_units > cap_floor_reg);
    end
  end

  assign check_done = check_done_reg;
  assign check_limit = check_limit_reg;
  assign cap_valid = cap_valid_reg;
  assign cap_limit = cap_limit_reg;
  assign cap_floor = cap_floor_reg;
  assign user_over = user_over_reg;
  assign spare_low = spare_low_reg;
  assign write_protect = write_protect_reg;

  // bits above the products' reach
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_cap = &{limit_raw[W-2:32], floor_raw[W-2:32], data_sbs_reg[10], row_step_reg[20],
                     bad_step_reg[29], limit_step_reg[W-1], floor_step_reg[W-1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
