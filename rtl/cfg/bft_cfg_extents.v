// Free-extent bitmap of the config unit. A find loads the lowest 64-extent
// group that holds a free extent, and takes then hand out its free extents
// lowest first, so replay picks the same extents as the original operations.
// Releases and snapshot loads set and clear single bits, and a replay start
// frees everything.
`include "bft_defs.vh"

module bft_cfg_extents (
    input wire clk,
    input wire rst_n,

    // every extent free again
    input wire clear_all,

    // find the lowest group with a free extent
    input  wire find_start,
    output wire find_done,

    // take the lowest free extent of the loaded group
    input  wire                     take,
    output wire [`BFT_EXTENT_W-1:0] take_extent,
    output wire                     group_empty_next,

    // one extent back to the pool
    input wire                     release_valid,
    input wire [`BFT_EXTENT_W-1:0] release_extent,

    // one extent out of the pool by a snapshot load, if it is free
    input wire                     load_valid,
    input wire [`BFT_EXTENT_W-1:0] load_extent,

    output wire [`BFT_EXTENTS-1:0] free_map,
    output wire [ `BFT_EXTENT_W:0] free_count
);

  localparam EXT_W = `BFT_EXTENT_W;
  localparam EXTENTS = `BFT_EXTENTS;
  localparam GROUP = 64;
  localparam GROUP_W = EXT_W - 6;

  reg [EXTENTS-1:0] free_map_reg;
  reg [EXT_W:0] free_count_reg;
  reg [GROUP-1:0] word_reg;
  reg [GROUP_W-1:0] group_reg;

  // lowest set bit of the loaded group word
  reg [5:0] pick;
  integer b;
  always @(*) begin
    pick = 6'd0;
    for (b = GROUP - 1; b >= 0; b = b - 1) begin
      if (word_reg[b]) pick = b[5:0];
    end
  end

  wire [GROUP-1:0] word_left = word_reg & ~({{(GROUP - 1) {1'b0}}, 1'b1} << pick);

  // find-first over the bitmap
  wire ffs_valid;
  wire ffs_found;
  wire [EXT_W-1:0] ffs_index;

  bft_ffs #(
      .N    (EXTENTS),
      .IDX_W(EXT_W),
      .GROUP(GROUP)
  ) u_find (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (find_start),
      .in_vector(free_map_reg),
      .out_valid(ffs_valid),
      .out_found(ffs_found),
      .out_index(ffs_index)
  );

  wire [GROUP_W-1:0] found_group = ffs_index[EXT_W-1:6];

  // the control side checks the free count before a find, so a find always
  // succeeds, and only one of these updates comes in any cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      free_map_reg   <= {EXTENTS{1'b1}};
      free_count_reg <= EXTENTS[EXT_W:0];
      word_reg       <= {GROUP{1'b0}};
      group_reg      <= {GROUP_W{1'b0}};
    end else begin
      if (ffs_valid) begin
        word_reg  <= free_map_reg[found_group*GROUP+:GROUP];
        group_reg <= found_group;
      end

      if (clear_all) begin
        free_map_reg   <= {EXTENTS{1'b1}};
        free_count_reg <= EXTENTS[EXT_W:0];
      end else if (take) begin
        free_map_reg[take_extent] <= 1'b0;
        free_count_reg <= free_count_reg - 1'b1;
        word_reg <= word_left;
      end else if (load_valid && free_map_reg[load_extent]) begin
        free_map_reg[load_extent] <= 1'b0;
        free_count_reg <= free_count_reg - 1'b1;
      end else if (release_valid) begin
        free_map_reg[release_extent] <= 1'b1;
        free_count_reg <= free_count_reg + 1'b1;
      end
    end
  end

  assign find_done = ffs_valid;
  assign take_extent = {group_reg, pick};
  assign group_empty_next = (word_left == {GROUP{1'b0}});
  assign free_map = free_map_reg;
  assign free_count = free_count_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{ffs_found, ffs_index[5:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
