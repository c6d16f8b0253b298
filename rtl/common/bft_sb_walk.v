// Placement walk of a superblock: the position of each unit in turn
//
// The cursor steps through the placement order of the superblock named by the
// block field of the start PUA: page by page, every good die in die order,
// every good plane, units 0 to 3. We keep the next good die one cycle ahead of
// the cursor. A die always holds at least four positions, so the lookahead is
// ready before the cursor needs it, and the walk is ready two cycles after its
// start. The summary writer and the GC summary reads both walk with it.
`include "bft_defs.vh"

module bft_sb_walk (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] reg_geom_dies,
    input  wire [              2:0] reg_geom_planes,
    input  wire                     start,
    input  wire [   `BFT_PUA_W-1:0] start_pua,
    input  wire [`BFT_BADMAP_W-1:0] start_bad,
    input  wire                     step,
    output wire                     ready,
    output wire [   `BFT_PUA_W-1:0] pua
);

  reg [              1:0] warm_reg;
  reg [`BFT_BADMAP_W-1:0] good_reg;
  reg [    `BFT_DIES-1:0] die_good_reg;
  reg [ `BFT_BLOCK_W-1:0] block_reg;
  reg [   `BFT_DIE_W-1:0] die_reg;
  reg [ `BFT_PLANE_W-1:0] plane_reg;
  reg [  `BFT_PAGE_W-1:0] page_reg;
  reg [  `BFT_UNIT_W-1:0] unit_reg;
  reg [   `BFT_DIE_W-1:0] next_die_reg;
  reg                     next_die_ok_reg;
  reg [   `BFT_DIE_W-1:0] first_die_reg;

  // good planes from the bad map and the geometry
  reg [`BFT_BADMAP_W-1:0] good_next;
  integer die, plane;
  always @(*) begin
    for (die = 0; die < `BFT_DIES; die = die + 1) begin
      for (plane = 0; plane < `BFT_PLANES; plane = plane + 1) begin
        good_next[die*4+plane] = !start_bad[die*4+plane] && (die < reg_geom_dies) &&
            (plane < reg_geom_planes);
      end
    end
  end

  // lookahead: next good die after the cursor and the first good die
  reg     [`BFT_DIE_W-1:0] look_next;
  reg                      look_ok;
  reg     [`BFT_DIE_W-1:0] look_first;
  integer                  look_die;
  always @(*) begin
    look_next  = {`BFT_DIE_W{1'b0}};
    look_ok    = 1'b0;
    look_first = {`BFT_DIE_W{1'b0}};
    for (look_die = `BFT_DIES - 1; look_die >= 0; look_die = look_die - 1) begin
      if (die_good_reg[look_die] && (look_die > die_reg)) begin
        look_next = look_die[`BFT_DIE_W-1:0];
        look_ok   = 1'b1;
      end
      if (die_good_reg[look_die]) look_first = look_die[`BFT_DIE_W-1:0];
    end
  end

  // next good plane above the cursor on this die
  wire    [ `BFT_PLANES-1:0] cur_planes = good_reg[die_reg*4+:4];
  reg     [`BFT_PLANE_W-1:0] plane_up;
  reg                        plane_up_ok;
  integer                    up_plane;
  always @(*) begin
    plane_up    = {`BFT_PLANE_W{1'b0}};
    plane_up_ok = 1'b0;
    for (up_plane = `BFT_PLANES - 1; up_plane >= 0; up_plane = up_plane - 1) begin
      if (cur_planes[up_plane] && (up_plane > plane_reg)) begin
        plane_up    = up_plane[`BFT_PLANE_W-1:0];
        plane_up_ok = 1'b1;
      end
    end
  end

  function [`BFT_PLANE_W-1:0] low_plane;
    input [`BFT_PLANES-1:0] mask;
    begin
      if (mask[0]) low_plane = 2'd0;
      else if (mask[1]) low_plane = 2'd1;
      else if (mask[2]) low_plane = 2'd2;
      else if (mask[3]) low_plane = 2'd3;
      else low_plane = 2'd0;
    end
  endfunction

  assign ready = (warm_reg == 2'd0);
  assign pua   = {die_reg, plane_reg, block_reg, page_reg, unit_reg};

  always @(posedge clk) begin
    if (!rst_n) warm_reg <= 2'd0;
    else if (start) warm_reg <= 2'd2;
    else if (warm_reg != 2'd0) warm_reg <= warm_reg - 2'd1;
  end

  integer good_die;
  always @(posedge clk) begin
    if (start) begin
      good_reg  <= good_next;
      block_reg <= start_pua[`BFT_PUA_BLOCK];
      die_reg   <= start_pua[`BFT_PUA_DIE];
      plane_reg <= start_pua[`BFT_PUA_PLANE];
      page_reg  <= start_pua[`BFT_PUA_PAGE];
      unit_reg  <= start_pua[`BFT_PUA_UNIT];
    end else if (step) begin
      if (unit_reg != 2'd3) begin
        unit_reg <= unit_reg + 1'b1;
      end else if (plane_up_ok) begin
        unit_reg  <= 2'd0;
        plane_reg <= plane_up;
      end else if (next_die_ok_reg) begin
        unit_reg  <= 2'd0;
        die_reg   <= next_die_reg;
        plane_reg <= low_plane(good_reg[next_die_reg*4+:4]);
      end else begin
        unit_reg  <= 2'd0;
        page_reg  <= page_reg + 1'b1;
        die_reg   <= first_die_reg;
        plane_reg <= low_plane(good_reg[first_die_reg*4+:4]);
      end
    end
    for (good_die = 0; good_die < `BFT_DIES; good_die = good_die + 1) begin
      die_good_reg[good_die] <= |good_reg[good_die*4+:4];
    end
    next_die_reg    <= look_next;
    next_die_ok_reg <= look_ok;
    first_die_reg   <= look_first;
  end

endmodule
