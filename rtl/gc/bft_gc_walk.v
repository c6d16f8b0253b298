// Summary walker: issues the summary-unit reads of one victim into its GC staging half.
// Summary unit k sits k positions after summary unit 0 in placement order, which fills page p
// on every good die and plane, four units each, before page p + 1. We keep the next good die
// one cycle ahead of the cursor. A die always holds at least four positions, so the lookahead
// is ready before the cursor needs it, and the start waits two cycles for the first one.
`include "bft_defs.vh"

module bft_gc_walk (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] reg_geom_dies,
    input  wire [              2:0] reg_geom_planes,
    input  wire [             11:0] reg_geom_pages,
    // start of a victim
    input  wire                     start_valid,
    input  wire                     start_victim,
    input  wire [    `BFT_SB_W-1:0] start_sb,
    /* verilator lint_off UNUSEDSIGNAL */
    // the block of the summary PUA comes in as start_sb
    input  wire [   `BFT_PUA_W-1:0] start_pua,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BFT_BADMAP_W-1:0] start_bad,
    input  wire [             27:0] start_stage,
    output wire                     busy,
    // in-flight limit from the owner
    input  wire                     hold,
    // summary reads
    output wire                     rd_valid,
    input  wire                     rd_ready,
    output wire [   `BFT_PUA_W-1:0] rd_pua,
    output wire [  `BFT_OPID_W-1:0] rd_opid,
    output wire [`BFT_HANDLE_W-1:0] rd_ref
);

  localparam ST_IDLE = 2'd0;
  localparam ST_WARM = 2'd1;
  localparam ST_LOOK = 2'd3;
  localparam ST_RUN = 2'd2;

  reg [              1:0] state_reg;
  reg                     victim_reg;
  reg [    `BFT_SB_W-1:0] sb_reg;
  reg [`BFT_BADMAP_W-1:0] good_reg;
  reg [    `BFT_DIES-1:0] die_good_reg;
  reg [   `BFT_DIE_W-1:0] die_reg;
  reg [ `BFT_PLANE_W-1:0] plane_reg;
  reg [  `BFT_PAGE_W-1:0] page_reg;
  reg [  `BFT_UNIT_W-1:0] unit_reg;
  reg [             11:0] index_reg;
  reg [             27:0] ref_reg;
  reg [   `BFT_DIE_W-1:0] next_die_reg;
  reg                     next_die_ok_reg;
  reg [   `BFT_DIE_W-1:0] first_die_reg;

  // good planes of every block, from the bad map and the geometry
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
  reg                      first_ok;
  integer                  look_die;
  always @(*) begin
    look_next  = {`BFT_DIE_W{1'b0}};
    look_ok    = 1'b0;
    look_first = {`BFT_DIE_W{1'b0}};
    first_ok   = 1'b0;
    for (look_die = `BFT_DIES - 1; look_die >= 0; look_die = look_die - 1) begin
      if (die_good_reg[look_die] && (look_die > die_reg)) begin
        look_next = look_die[`BFT_DIE_W-1:0];
        look_ok   = 1'b1;
      end
      if (die_good_reg[look_die]) begin
        look_first = look_die[`BFT_DIE_W-1:0];
        first_ok   = 1'b1;
      end
    end
  end

  // next good plane above the cursor on this die, and the lowest good plane of a die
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

  wire last = (index_reg == reg_geom_pages - 1'b1);
  wire fire = rd_valid && rd_ready;

  assign busy     = (state_reg != ST_IDLE);
  assign rd_valid = (state_reg == ST_RUN) && !hold;
  assign rd_pua   = {die_reg, plane_reg, sb_reg, page_reg, unit_reg};
  assign rd_opid  = {`BFT_OIC_GC_READ, 1'b1, victim_reg, index_reg[10:0]};
  assign rd_ref   = {4'd0, ref_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (start_valid) state_reg <= ST_WARM;
        ST_WARM: state_reg <= ST_LOOK;
        ST_LOOK: state_reg <= ST_RUN;
        ST_RUN:  if (fire && last) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  integer good_die;
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && start_valid) begin
      victim_reg <= start_victim;
      sb_reg     <= start_sb;
      good_reg   <= good_next;
      die_reg    <= start_pua[`BFT_PUA_DIE];
      plane_reg  <= start_pua[`BFT_PUA_PLANE];
      page_reg   <= start_pua[`BFT_PUA_PAGE];
      unit_reg   <= start_pua[`BFT_PUA_UNIT];
      index_reg  <= 12'd0;
      ref_reg    <= start_stage;
    end else if (fire) begin
      index_reg <= index_reg + 1'b1;
      ref_reg   <= ref_reg + 1'b1;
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

  // a superblock with a summary has at least one good die
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_walk = first_ok;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
