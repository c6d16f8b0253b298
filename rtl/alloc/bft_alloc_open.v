// Superblock opener: takes a free superblock, loads its bad map, sizes it and logs the open record.
// The planes of retired dies are left out of the layout, and once the open has committed they are
// marked bad in the table one by one, so the summary walk and the erase of bft_sbt see the layout
// we used.
`include "bft_defs.vh"

module bft_alloc_open (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     active,
    input  wire [  `BFT_PAGE_W-1:0] geom_pages,
    input  wire [   `BFT_DIE_W-1:0] geom_die_last,
    input  wire [    `BFT_DIES-1:0] geom_die_mask,
    input  wire [  `BFT_PLANES-1:0] geom_plane_mask,
    input  wire [    `BFT_DIES-1:0] retired_mask,
    input  wire [              7:0] open_request,
    input  wire                     tracker_free,
    input  wire                     next_record,
    output reg                      start_valid,
    output reg  [   `BFT_OSB_W-1:0] start_osb,
    output wire                     abort_valid,
    output wire                     take_valid,
    input  wire                     take_ready,
    output wire                     take_cold,
    output reg  [   `BFT_TKC_W-1:0] take_class,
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
    output reg                      commit_empty,
    output reg  [             23:0] commit_data_units,
    output wire                     mark_valid,
    input  wire                     mark_ready,
    output wire [    `BFT_SB_W-1:0] mark_sb,
    output wire [              7:0] mark_index
);

  localparam ST_IDLE = 4'd0;
  localparam ST_TAKE = 4'd1;
  localparam ST_GOT = 4'd2;
  localparam ST_BADRD = 4'd3;
  localparam ST_MAP = 4'd4;
  localparam ST_FIRST = 4'd5;
  localparam ST_RECORD = 4'd6;
  localparam ST_COUNT = 4'd7;
  localparam ST_MULTIPLY = 4'd8;
  localparam ST_NEXT = 4'd9;
  localparam ST_MARK = 4'd10;

  reg     [              3:0] state_reg;
  reg     [   `BFT_OSB_W-1:0] osb_reg;
  reg     [    `BFT_SB_W-1:0] sb_reg;
  reg     [`BFT_BADMAP_W-1:0] good_reg;
  reg     [    `BFT_DIES-1:0] gdie_reg;
  reg     [   `BFT_DIE_W-1:0] first_die_reg;
  reg                         first_found_reg;
  reg     [              3:0] chunk_reg;
  reg     [              8:0] planes_reg;
  reg     [             23:0] multiplicand_reg;
  reg     [             11:0] multiplier_reg;
  reg     [             23:0] units_reg;
  reg                         next_rec_reg;
  reg     [`BFT_BADMAP_W-1:0] marks_reg;
  reg                         marks_any_reg;
  reg     [   `BFT_DIE_W-1:0] mark_die_reg;
  wire                        take_mj = (take_class == `BFT_TKC_MJ);

  // map/journal first, then GC, then the lowest host stream
  reg                         pick_any;
  reg     [   `BFT_OSB_W-1:0] pick;

  reg     [   `BFT_OSB_W-1:0] pick_low;

  integer                     index;
  always @(*) begin
    pick_any = |open_request;
    pick_low = `BFT_OSB_MJ;
    for (index = 7; index >= 0; index = index - 1) begin
      if (open_request[index]) pick_low = index[`BFT_OSB_W-1:0];
    end
    if (open_request[`BFT_OSB_MJ]) pick = `BFT_OSB_MJ;
    else if (open_request[`BFT_OSB_GC_HOT]) pick = `BFT_OSB_GC_HOT;
    else if (open_request[`BFT_OSB_GC_COLD]) pick = `BFT_OSB_GC_COLD;
    else pick = pick_low;
  end

  // good planes within the programmed geometry, off the retired dies
  reg [`BFT_BADMAP_W-1:0] good_next;
  reg [`BFT_BADMAP_W-1:0] marks_next;

  integer die;
  integer plane;
  always @(*) begin
    for (die = 0; die < `BFT_DIES; die = die + 1) begin
      for (plane = 0; plane < `BFT_PLANES; plane = plane + 1) begin
        marks_next[die*4+plane] = !badrd_map[die*4+plane] && geom_die_mask[die] &&
            geom_plane_mask[plane] && retired_mask[die];
        good_next[die*4+plane] = !badrd_map[die*4+plane] && geom_die_mask[die] &&
            geom_plane_mask[plane] && !retired_mask[die];
      end
    end
  end

  // marks of one die at a time, lowest plane first
  wire [`BFT_PLANES-1:0] mark_planes = marks_reg[mark_die_reg*4+:4];
  wire [`BFT_PLANE_W-1:0] mark_plane = mark_planes[0] ? 2'd0 : mark_planes[1] ? 2'd1 :
      mark_planes[2] ? 2'd2 : 2'd3;
  wire mark_fire = (state_reg == ST_MARK) && (mark_planes != 4'd0) && mark_ready;
  wire mark_die_end = (mark_die_reg >= geom_die_last);

  // Good planes are counted 16 map bits a cycle and the unit total is built
  // by shift and add over the page count, which costs about 30 cycles an open
  // and keeps a multiplier off the path.
  reg [4:0] chunk_planes;

  integer bit_index;
  always @(*) begin
    chunk_planes = 5'd0;
    for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
      chunk_planes = chunk_planes + {4'd0, good_reg[{chunk_reg, bit_index[3:0]}]};
    end
  end

  wire [23:0] units_sum = units_reg + (multiplier_reg[0] ? multiplicand_reg : 24'd0);
  wire [23:0] data_units = (units_reg > {12'd0, geom_pages}) ?
      units_reg - {12'd0, geom_pages} : 24'd0;

  reg [`BFT_DIE_W-1:0] first_next;
  reg found_next;

  integer die_scan;
  always @(*) begin
    first_next = {`BFT_DIE_W{1'b0}};
    found_next = 1'b0;
    for (die_scan = `BFT_DIES - 1; die_scan >= 0; die_scan = die_scan - 1) begin
      if (gdie_reg[die_scan]) begin
        first_next = die_scan[`BFT_DIE_W-1:0];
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
          else if (!take_mj) state_reg <= ST_IDLE;
        end
        ST_GOT: begin
          if (got_valid) state_reg <= ST_BADRD;
        end
        ST_BADRD: state_reg <= ST_MAP;
        ST_MAP:   state_reg <= ST_COUNT;
        ST_COUNT: if (chunk_reg == 4'd15) state_reg <= ST_MULTIPLY;
        ST_MULTIPLY: if (multiplier_reg == 12'd0) state_reg <= ST_FIRST;
        ST_FIRST: state_reg <= ST_RECORD;
        ST_RECORD: begin
          if (rec_ready) begin
            commit_valid <= !next_rec_reg;
            state_reg    <= next_rec_reg ? ST_NEXT : (marks_any_reg ? ST_MARK : ST_IDLE);
          end
        end
        ST_NEXT: begin
          if (rec_ready) begin
            commit_valid <= 1'b1;
            state_reg    <= marks_any_reg ? ST_MARK : ST_IDLE;
          end
        end
        ST_MARK: begin
          if ((mark_planes == 4'd0) && mark_die_end) state_reg <= ST_IDLE;
        end
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  integer die_index;
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      osb_reg      <= pick;
      start_osb    <= pick;
      next_rec_reg <= next_record && (pick == `BFT_OSB_MJ);
    end
    if (((state_reg == ST_TAKE) && take_ready) || (state_reg == ST_GOT)) begin
      if (got_valid) sb_reg <= got_sb;
    end
    if (state_reg == ST_MAP) begin
      good_reg      <= good_next;
      marks_reg     <= marks_next;
      marks_any_reg <= |marks_next;
      mark_die_reg  <= {`BFT_DIE_W{1'b0}};
      for (die_index = 0; die_index < `BFT_DIES; die_index = die_index + 1) begin
        gdie_reg[die_index] <= |good_next[die_index*4+:4];
      end
      chunk_reg  <= 4'd0;
      planes_reg <= 9'd0;
    end
    if (state_reg == ST_COUNT) begin
      chunk_reg  <= chunk_reg + 1'b1;
      planes_reg <= planes_reg + {4'd0, chunk_planes};
      if (chunk_reg == 4'd15) begin
        multiplicand_reg <= {13'd0, planes_reg + {4'd0, chunk_planes}, 2'b00};
        multiplier_reg   <= geom_pages;
        units_reg        <= 24'd0;
      end
    end
    if (state_reg == ST_MARK) begin
      if (mark_fire) marks_reg[{mark_die_reg, mark_plane}] <= 1'b0;
      else if ((mark_planes == 4'd0) && !mark_die_end) mark_die_reg <= mark_die_reg + 1'b1;
    end
    if (state_reg == ST_MULTIPLY) begin
      units_reg        <= units_sum;
      multiplicand_reg <= {multiplicand_reg[22:0], 1'b0};
      multiplier_reg   <= {1'b0, multiplier_reg[11:1]};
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
      commit_data_units  <= data_units;
    end
  end

  // A host or GC take is offered only while the pool would grant it. One that the pool refuses
  // at its floor is dropped and picked again, so it never holds the opener while the
  // map/journal or a GC stream needs a superblock.
  assign take_valid  = (state_reg == ST_TAKE) && (take_ready || take_mj);
  assign abort_valid = (state_reg == ST_TAKE) && !take_ready && !take_mj;
  assign take_cold   = (osb_reg == `BFT_OSB_GC_COLD);

  always @(*) begin
    if (osb_reg == `BFT_OSB_MJ) take_class = `BFT_TKC_MJ;
    else if ((osb_reg == `BFT_OSB_GC_HOT) || (osb_reg == `BFT_OSB_GC_COLD))
      take_class = `BFT_TKC_GC;
    else take_class = `BFT_TKC_HOST;
  end
  assign badrd_valid = (state_reg == ST_BADRD);
  assign mark_valid = (state_reg == ST_MARK) && (mark_planes != 4'd0);
  assign mark_sb = sb_reg;
  assign mark_index = {mark_die_reg, mark_plane};
  assign badrd_sb = sb_reg;
  // A successor of the map/journal stream is named by NEXT_MAP_SB after
  // its SB_OPEN.
  assign rec_valid = (state_reg == ST_RECORD) || (state_reg == ST_NEXT);
  assign rec_data = (state_reg == ST_NEXT) ? {1'b0, `BFT_RT_NEXT_MAP_SB, 48'd0, sb_reg} :
      {1'b0, `BFT_RT_SB_OPEN, {(48 - `BFT_OSB_W) {1'b0}}, osb_reg, sb_reg};

endmodule
