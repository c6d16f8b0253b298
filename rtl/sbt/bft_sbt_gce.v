// GC erase of an emptied victim.
// bft_gc hands over a VICTIM whose count is zero. The superblock goes to ERASING, its bad map
// is read and every die with a good plane gets one erase of its good planes, as a take does,
// but with op id {ERASE, 1, sb} so that its statuses are told apart from a take's. Failures
// mark the block bad. With good blocks left it is counted erased, journalled with SB_ERASE,
// made FREE and returned to the pool once the record has left; with none left it is retired.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_sbt_gce (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] geom_dies,
    input  wire [              2:0] geom_planes,
    input  wire                     enable,
    output wire                     quiet,
    input  wire                     gce_valid,
    output wire                     gce_ready,
    input  wire [    `BFT_SB_W-1:0] gce_sb,
    output wire                     tbl_valid,
    input  wire                     tbl_ready,
    output wire [   `BFT_STO_W-1:0] tbl_op,
    output wire [    `BFT_SB_W-1:0] tbl_sb,
    input  wire                     res_valid,
    input  wire [   `BFT_STO_W-1:0] res_op,
    input  wire [    `BFT_SB_W-1:0] res_sb,
    input  wire [`BFT_ECOUNT_W-1:0] res_ecount,
    output wire                     brd_valid,
    input  wire                     brd_ready,
    output wire [    `BFT_SB_W-1:0] brd_sb,
    input  wire [`BFT_BADMAP_W-1:0] brd_map,
    output wire                     ers_valid,
    input  wire                     ers_ready,
    output wire [   `BFT_DIE_W-1:0] ers_die,
    output wire [ `BFT_BLOCK_W-1:0] ers_block,
    output wire [  `BFT_PLANES-1:0] ers_pmask,
    output wire [  `BFT_OPID_W-1:0] ers_opid,
    input  wire                     est_valid,
    output wire                     est_ready,
    input  wire [              3:0] est_status,
    input  wire [   `BFT_DIE_W-1:0] est_die,
    input  wire [ `BFT_PLANE_W-1:0] est_plane,
    output wire                     fail_valid,
    input  wire                     fail_ready,
    output wire [    `BFT_SB_W-1:0] fail_sb,
    output wire [              7:0] fail_index,
    output wire                     rec_valid,
    input  wire                     rec_ready,
    output wire [   `BFT_REC_W-1:0] rec_data,
    input  wire                     rec_empty,
    output wire                     ret_valid,
    output wire [    `BFT_SB_W-1:0] ret_sb,
    output wire [`BFT_ECOUNT_W-1:0] ret_ecount,
    output wire                     ev_erase_fail,
    output wire                     ev_erase_done
);

  localparam [3:0] G_IDLE = 4'd0;
  localparam [3:0] G_START = 4'd1;
  localparam [3:0] G_SRES = 4'd2;
  localparam [3:0] G_BADRD = 4'd3;
  localparam [3:0] G_BADCAP = 4'd4;
  localparam [3:0] G_WALK = 4'd5;
  localparam [3:0] G_COLLECT = 4'd6;
  localparam [3:0] G_FINAL = 4'd7;
  localparam [3:0] G_FRES = 4'd8;
  localparam [3:0] G_REC = 4'd9;
  localparam [3:0] G_DRAIN = 4'd10;
  localparam [3:0] G_RET = 4'd11;

  reg [              3:0] state_reg;
  reg [    `BFT_SB_W-1:0] sb_reg;
  reg [`BFT_BADMAP_W-1:0] walk_map_reg;
  reg [              6:0] walk_die_reg;
  reg [              6:0] outstanding_reg;
  reg [              8:0] good_reg;
  reg                     fail_pend_reg;
  reg [              7:0] fail_index_reg;
  reg                     retire_reg;
  reg [`BFT_ECOUNT_W-1:0] ecount_reg;

  // -------------------------------------------------------------------------
  // Erase walk over the dies of the superblock
  // -------------------------------------------------------------------------
  reg [              3:0] plane_mask;
  always @(*) begin
    case (geom_planes)
      3'd1:    plane_mask = 4'b0001;
      3'd2:    plane_mask = 4'b0011;
      3'd3:    plane_mask = 4'b0111;
      default: plane_mask = 4'b1111;
    endcase
  end

  wire [3:0] walk_mask = ~walk_map_reg[3:0] & plane_mask;
  wire [2:0] walk_planes = {2'd0, walk_mask[0]} + {2'd0, walk_mask[1]} + {2'd0, walk_mask[2]} +
                           {2'd0, walk_mask[3]};
  wire walk_end = walk_die_reg >= geom_dies;
  wire walk_issue = (state_reg == G_WALK) && !walk_end && (walk_mask != 4'd0);
  wire walk_step = (state_reg == G_WALK) && !walk_end && (!walk_issue || ers_ready);
  wire erasing = (state_reg == G_WALK) || (state_reg == G_COLLECT);
  wire est_take = est_valid && est_ready;
  wire est_fail = est_take && (est_status == `BFT_NSTS_ERASE_FAIL);
  wire res_mine = res_valid && (res_sb == sb_reg);
  wire res_start = res_mine && (res_op == `BFT_STO_GC_START);
  wire res_final = res_mine && ((res_op == `BFT_STO_GC_FREE) || (res_op == `BFT_STO_RETIRE));

  assign ers_valid = walk_issue;
  assign ers_die   = walk_die_reg[`BFT_DIE_W-1:0];
  assign ers_block = sb_reg;
  assign ers_pmask = walk_mask;
  assign ers_opid  = {`BFT_OIC_ERASE, 3'd1, sb_reg};
  assign est_ready = erasing && !fail_pend_reg;

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= G_IDLE;
      outstanding_reg <= 7'd0;
      good_reg        <= 9'd0;
      walk_die_reg    <= 7'd0;
      fail_pend_reg   <= 1'b0;
      retire_reg      <= 1'b0;
    end else begin
      case (state_reg)
        G_IDLE: begin
          if (gce_valid && gce_ready) state_reg <= G_START;
        end
        G_START: if (tbl_ready) state_reg <= G_SRES;
        G_SRES:  if (res_start) state_reg <= G_BADRD;
        G_BADRD: if (brd_ready) state_reg <= G_BADCAP;
        G_BADCAP: begin
          walk_die_reg    <= 7'd0;
          outstanding_reg <= 7'd0;
          good_reg        <= 9'd0;
          state_reg       <= G_WALK;
        end
        G_WALK:  if (walk_end) state_reg <= G_COLLECT;
        G_COLLECT: begin
          if (outstanding_reg == 7'd0 && !fail_pend_reg) begin
            retire_reg <= good_reg == 9'd0;
            state_reg  <= G_FINAL;
          end
        end
        G_FINAL: if (tbl_ready) state_reg <= G_FRES;
        G_FRES:  if (res_final) state_reg <= retire_reg ? G_IDLE : G_REC;
        G_REC:   if (rec_ready) state_reg <= G_DRAIN;
        G_DRAIN: if (rec_empty) state_reg <= G_RET;
        default: state_reg <= G_IDLE;
      endcase

      if (walk_step) walk_die_reg <= walk_die_reg + 7'd1;
      if (erasing) begin
        outstanding_reg <= outstanding_reg + {6'd0, walk_issue && ers_ready} - {6'd0, est_take};
        good_reg <= good_reg + {6'd0, (walk_issue && ers_ready) ? walk_planes : 3'd0} -
                    {8'd0, est_fail};
      end
      if (est_fail) fail_pend_reg <= 1'b1;
      else if (fail_ready) fail_pend_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gce_valid && gce_ready) sb_reg <= gce_sb;
    if (state_reg == G_BADCAP) walk_map_reg <= brd_map;
    else if (walk_step) walk_map_reg <= walk_map_reg >> `BFT_PLANES;
    if (est_fail) fail_index_reg <= {est_die, est_plane};
    if (res_final) ecount_reg <= res_ecount;
  end

  assign gce_ready = enable && (state_reg == G_IDLE);
  assign quiet = state_reg == G_IDLE;
  assign tbl_valid = (state_reg == G_START) || (state_reg == G_FINAL);
  assign tbl_op        = (state_reg == G_START) ? `BFT_STO_GC_START :
                         (retire_reg ? `BFT_STO_RETIRE : `BFT_STO_GC_FREE);
  assign tbl_sb = sb_reg;
  assign brd_valid = state_reg == G_BADRD;
  assign brd_sb = sb_reg;
  assign fail_valid = fail_pend_reg;
  assign fail_sb = sb_reg;
  assign fail_index = fail_index_reg;
  assign rec_valid = state_reg == G_REC;
  assign rec_data = {1'b0, `BFT_RT_SB_ERASE, 32'd0, ecount_reg, sb_reg};
  assign ret_valid = state_reg == G_RET;
  assign ret_sb = sb_reg;
  assign ret_ecount = ecount_reg;
  assign ev_erase_fail = est_fail;
  assign ev_erase_done = res_final && !retire_reg && (state_reg == G_FRES);

endmodule
