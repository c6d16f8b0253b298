// Allocator geometry: registered copies of the geometry inputs and every value derived from them.
// The geometry changes only while I/O is disabled, so we register the inputs and then the derived
// values, and no geometry input starts a path into the contexts or the opener. Both stages load in
// every cycle, reset included, so they settle two cycles after a register write.
`include "bft_defs.vh"

module bft_alloc_geom (
    input  wire                   clk,
    input  wire [            6:0] reg_geom_dies,
    input  wire [            2:0] reg_geom_planes,
    input  wire [           11:0] reg_geom_pages,
    output reg  [`BFT_PAGE_W-1:0] geom_pages,
    output reg  [`BFT_PAGE_W-1:0] geom_pages_last,
    output reg  [`BFT_PAGE_W-1:0] geom_pages_half,
    output reg  [ `BFT_DIE_W-1:0] geom_die_last,
    output reg  [  `BFT_DIES-1:0] geom_die_mask,
    output reg  [`BFT_PLANES-1:0] geom_plane_mask
);

  // input stage
  reg [ 6:0] dies_reg;
  reg [ 2:0] planes_reg;
  reg [11:0] pages_reg;

  always @(posedge clk) begin
    dies_reg   <= reg_geom_dies;
    planes_reg <= reg_geom_planes;
    pages_reg  <= reg_geom_pages;
  end

  // derived values
  reg     [  `BFT_DIES-1:0] die_mask;
  reg     [`BFT_PLANES-1:0] plane_mask;

  integer                   index;
  always @(*) begin
    for (index = 0; index < `BFT_DIES; index = index + 1) begin
      die_mask[index] = (index < dies_reg);
    end
    for (index = 0; index < `BFT_PLANES; index = index + 1) begin
      plane_mask[index] = (index < planes_reg);
    end
  end

  // A zero die count is out of range and keeps the last die at 0, so a walk over the dies
  // still ends.
  always @(posedge clk) begin
    geom_pages      <= pages_reg;
    geom_pages_last <= pages_reg - 1'b1;
    geom_pages_half <= {1'b0, pages_reg[11:1]};
    geom_die_last   <= (dies_reg == 7'd0) ? {`BFT_DIE_W{1'b0}} : dies_reg[5:0] - 1'b1;
    geom_die_mask   <= die_mask;
    geom_plane_mask <= plane_mask;
  end

endmodule
