// Allocator lookahead: next good die after the cursor and first good die of a page
`include "bft_defs.vh"

module bft_alloc_look (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     pick_valid,
    input  wire [   `BFT_OSB_W-1:0] pick_osb,
    input  wire [`BFT_BADMAP_W-1:0] pick_good,
    input  wire [   `BFT_DIE_W-1:0] pick_die,
    input  wire [              7:0] restart,
    output reg                      result_valid,
    output reg  [   `BFT_OSB_W-1:0] result_osb,
    output reg                      result_next_found,
    output reg  [   `BFT_DIE_W-1:0] result_next_die,
    output wire [  `BFT_PLANES-1:0] result_next_pmask,
    output reg  [   `BFT_DIE_W-1:0] result_first_die,
    output wire [  `BFT_PLANES-1:0] result_first_pmask
);

  reg                         l1_valid_reg;
  reg     [   `BFT_OSB_W-1:0] l1_osb_reg;
  reg     [`BFT_BADMAP_W-1:0] l1_good_reg;
  reg     [   `BFT_DIE_W-1:0] l1_die_reg;
  reg     [`BFT_BADMAP_W-1:0] l2_good_reg;

  reg     [    `BFT_DIES-1:0] l1_gdie;
  reg                         l1_next_found;
  reg     [   `BFT_DIE_W-1:0] l1_next_die;
  reg     [   `BFT_DIE_W-1:0] l1_first_die;

  integer                     die;
  always @(*) begin
    for (die = 0; die < `BFT_DIES; die = die + 1) l1_gdie[die] = |l1_good_reg[die*4+:4];
    l1_next_found = 1'b0;
    l1_next_die   = {`BFT_DIE_W{1'b0}};
    l1_first_die  = {`BFT_DIE_W{1'b0}};
    for (die = `BFT_DIES - 1; die >= 0; die = die - 1) begin
      if (l1_gdie[die] && (die > l1_die_reg)) begin
        l1_next_found = 1'b1;
        l1_next_die   = die[`BFT_DIE_W-1:0];
      end
      if (l1_gdie[die]) l1_first_die = die[`BFT_DIE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_reg <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      // a context whose cursor or good map changes drops the answers in flight
      l1_valid_reg <= pick_valid && !restart[pick_osb];
      result_valid <= l1_valid_reg && !restart[l1_osb_reg];
    end
  end

  always @(posedge clk) begin
    l1_osb_reg        <= pick_osb;
    l1_good_reg       <= pick_good;
    l1_die_reg        <= pick_die;
    result_osb        <= l1_osb_reg;
    l2_good_reg       <= l1_good_reg;
    result_next_found <= l1_next_found;
    result_next_die   <= l1_next_die;
    result_first_die  <= l1_first_die;
  end

  assign result_next_pmask  = l2_good_reg[result_next_die*4+:4];
  assign result_first_pmask = l2_good_reg[result_first_die*4+:4];

endmodule
