// Superblock opener: takes a free superblock, loads its bad map and logs the open record
`include "bft_defs.vh"

module bft_alloc_open (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     active,
    input  wire [              6:0] reg_geom_dies,
    input  wire [              2:0] reg_geom_planes,
    input  wire [              7:0] open_request,
    input  wire                     tracker_free,
    output reg                      start_valid,
    output reg  [   `BFT_OSB_W-1:0] start_osb,
    output wire                     take_valid,
    input  wire                     take_ready,
    output wire                     take_cold,
    input  wire                     got_valid,
    input  wire [    `BFT_SB_W-1:0] got_sb,
    output wire                     badrd_valid,
    output wire [    `BFT_SB_W-1:0] badrd_sb,
    input  wire [`BFT_BADMAP_W-1:0] badrd_map,
    output wire                     rec_valid,
    input  wire                     rec_ready,
    output wire [   `BFT_REC_W-1:0] rec_data,
    output reg                      commit_valid,
    output reg  [   `BFT_OSB_W-1:0] commit_osb,
    output reg  [    `BFT_SB_W-1:0] commit_sb,
    output reg  [`BFT_BADMAP_W-1:0] commit_good,
    output reg  [   `BFT_DIE_W-1:0] commit_first_die,
    output reg  [  `BFT_PLANES-1:0] commit_first_pmask,
    output reg                      commit_empty
);

  localparam ST_IDLE = 3'd0;
  localparam ST_TAKE = 3'd1;
  localparam ST_GOT = 3'd2;
  localparam ST_BADRD = 3'd3;
  localparam ST_MAP = 3'd4;
  localparam ST_FIRST = 3'd5;
  localparam ST_RECORD = 3'd6;

  reg     [              2:0] state_reg;
  reg     [   `BFT_OSB_W-1:0] osb_reg;
  reg     [    `BFT_SB_W-1:0] sb_reg;
  reg     [`BFT_BADMAP_W-1:0] good_reg;
  reg     [    `BFT_DIES-1:0] gdie_reg;
  reg     [   `BFT_DIE_W-1:0] first_die_reg;
  reg                         first_found_reg;

  // map/journal first, then the lowest stream
  reg                         pick_any;
  reg     [   `BFT_OSB_W-1:0] pick;

  reg     [   `BFT_OSB_W-1:0] pick_low;

  integer                     i_1;
  always @(*) begin
    pick_any = |open_request;
    pick_low = `BFT_OSB_MJ;
    for (i_1 = 7; i_1 >= 0; i_1 = i_1 - 1) begin
      if (open_request[i_1]) pick_low = i_1[`BFT_OSB_W-1:0];
    end
    pick = open_request[`BFT_OSB_MJ] ? `BFT_OSB_MJ : pick_low;
  end

  // good planes within the programmed geometry
  reg [`BFT_BADMAP_W-1:0] good_next;

  integer d_2;
  integer p_2;
  always @(*) begin
    for (d_2 = 0; d_2 < `BFT_DIES; d_2 = d_2 + 1) begin
      for (p_2 = 0; p_2 < `BFT_PLANES; p_2 = p_2 + 1) begin
        good_next[d_2*4+p_2] = !badrd_map[d_2*4+p_2] && (d_2 < reg_geom_dies) && (p_2 < reg_geom_planes);
      end
    end
  end

  reg     [`BFT_DIE_W-1:0] first_next;
  reg                      found_next;

  integer                  d_3;
  always @(*) begin
    first_next = {`BFT_DIE_W{1'b0}};
    found_next = 1'b0;
    for (d_3 = `BFT_DIES - 1; d_3 >= 0; d_3 = d_3 - 1) begin
      if (gdie_reg[d_3]) begin
        first_next = d_3[`BFT_DIE_W-1:0];
        found_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      start_valid  <= 1'b0;
      commit_valid <= 1'b0;
    end else begin
      start_valid  <= 1'b0;
      commit_valid <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (active && pick_any && tracker_free) begin
            start_valid <= 1'b1;
            state_reg   <= ST_TAKE;
          end
        end
        ST_TAKE: begin
          if (take_ready) state_reg <= got_valid ? ST_BADRD : ST_GOT;
        end
        ST_GOT: begin
          if (got_valid) state_reg <= ST_BADRD;
        end
        ST_BADRD: state_reg <= ST_MAP;
        ST_MAP:   state_reg <= ST_FIRST;
        ST_FIRST: state_reg <= ST_RECORD;
        ST_RECORD: begin
          if (rec_ready) begin
            commit_valid <= 1'b1;
            state_reg    <= ST_IDLE;
          end
        end
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  integer d_4;
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      osb_reg   <= pick;
      start_osb <= pick;
    end
    if (((state_reg == ST_TAKE) && take_ready) || (state_reg == ST_GOT)) begin
      if (got_valid) sb_reg <= got_sb;
    end
    if (state_reg == ST_MAP) begin
      good_reg <= good_next;
      for (d_4 = 0; d_4 < `BFT_DIES; d_4 = d_4 + 1) gdie_reg[d_4] <= |good_next[d_4*4+:4];
    end
    if (state_reg == ST_FIRST) begin
      first_die_reg   <= first_next;
      first_found_reg <= found_next;
    end
    if ((state_reg == ST_RECORD) && rec_ready) begin
      commit_osb         <= osb_reg;
      commit_sb          <= sb_reg;
      commit_good        <= good_reg;
      commit_first_die   <= first_die_reg;
      commit_first_pmask <= good_reg[first_die_reg*4+:4];
      commit_empty       <= !first_found_reg;
    end
  end

  assign take_valid  = (state_reg == ST_TAKE);
  assign take_cold   = (osb_reg == `BFT_OSB_GC_COLD);
  assign badrd_valid = (state_reg == ST_BADRD);
  assign badrd_sb    = sb_reg;
  assign rec_valid   = (state_reg == ST_RECORD);
  assign rec_data    = {
    1'b0, `BFT_RT_SB_OPEN, {(48 - `BFT_OSB_W) {1'b0}}, osb_reg, sb_reg
  };

endmodule
