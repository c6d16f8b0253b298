// Table step and erase of one superblock, shared by the take of the free pool and the GC erase.
// START_OP claims the row, and the superblock is erased when the row comes back unclean, or
// always with ALWAYS_ERASE. The bad map is read, every die with a good plane gets one erase of
// its good planes, and failures mark the block bad. A retired die is never erased, because its
// drain may still be reading it and afterwards nothing is placed on it. The table then counts
// the erase (FINAL_OP) or retires a superblock with no good block left, and an erase is
// journalled with SB_ERASE before done.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_sbt_erase #(
    parameter [`BFT_STO_W-1:0] START_OP     = `BFT_STO_TAKE,
    parameter [`BFT_STO_W-1:0] FINAL_OP     = `BFT_STO_ERASED,
    parameter [           2:0] OPID_KIND    = 3'd0,
    parameter                  ALWAYS_ERASE = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] geom_dies,
    input  wire [              2:0] geom_planes,
    input  wire [    `BFT_DIES-1:0] retired_mask,
    output wire                     idle,
    input  wire                     start_valid,
    input  wire [    `BFT_SB_W-1:0] start_sb,
    output wire                     done_valid,
    output wire                     done_retire,
    output wire [    `BFT_SB_W-1:0] done_sb,
    output wire [`BFT_ECOUNT_W-1:0] done_ecount,
    output wire                     tbl_valid,
    input  wire                     tbl_ready,
    output wire [   `BFT_STO_W-1:0] tbl_op,
    output wire [    `BFT_SB_W-1:0] tbl_sb,
    input  wire                     res_valid,
    input  wire [   `BFT_STO_W-1:0] res_op,
    input  wire [    `BFT_SB_W-1:0] res_sb,
    input  wire                     res_unclean,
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
    output wire                     ev_erase_fail,
    output wire                     ev_erase_done
);

  localparam [3:0] E_IDLE = 4'd0;
  localparam [3:0] E_START = 4'd1;
  localparam [3:0] E_SRES = 4'd2;
  localparam [3:0] E_BADRD = 4'd3;
  localparam [3:0] E_BADCAP = 4'd4;
  localparam [3:0] E_WALK = 4'd5;
  localparam [3:0] E_COLLECT = 4'd6;
  localparam [3:0] E_FINAL = 4'd7;
  localparam [3:0] E_FRES = 4'd8;
  localparam [3:0] E_REC = 4'd9;
  localparam [3:0] E_DRAIN = 4'd10;
  localparam [3:0] E_DONE = 4'd11;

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
  // Walk over the dies
  // -------------------------------------------------------------------------
  // The geometry and the retired dies are registered, so the erase port is driven from flops.
  // A die retired one cycle before the walk reaches it still gets its erase, which is harmless
  // because a superblock being erased holds no valid data for the drain to read.
  reg [              3:0] plane_mask_reg;
  reg [    `BFT_DIES-1:0] retired_reg;
  reg [              6:0] dies_reg;
  always @(posedge clk) begin
    dies_reg <= geom_dies;
    case (geom_planes)
      3'd1:    plane_mask_reg <= 4'b0001;
      3'd2:    plane_mask_reg <= 4'b0011;
      3'd3:    plane_mask_reg <= 4'b0111;
      default: plane_mask_reg <= 4'b1111;
    endcase
    retired_reg <= retired_mask;
  end

  wire walk_retired = retired_reg[walk_die_reg[`BFT_DIE_W-1:0]];
  wire [3:0] walk_mask = ~walk_map_reg[3:0] & plane_mask_reg & {4{!walk_retired}};
  wire [2:0] walk_planes = {2'd0, walk_mask[0]} + {2'd0, walk_mask[1]} + {2'd0, walk_mask[2]} +
                           {2'd0, walk_mask[3]};
  wire walk_end = walk_die_reg >= dies_reg;
  wire walk_issue = (state_reg == E_WALK) && !walk_end && (walk_mask != 4'd0);
  wire walk_step = (state_reg == E_WALK) && !walk_end && (!walk_issue || ers_ready);
  wire erasing = (state_reg == E_WALK) || (state_reg == E_COLLECT);
  wire est_take = est_valid && est_ready;
  wire est_fail = est_take && (est_status == `BFT_NSTS_ERASE_FAIL);
  wire res_start = res_valid && (res_sb == sb_reg) && (state_reg == E_SRES) && (res_op == START_OP);
  wire res_final = res_valid && (res_sb == sb_reg) && (state_reg == E_FRES) &&
      ((res_op == FINAL_OP) || (res_op == `BFT_STO_RETIRE));

  assign ers_valid = walk_issue;
  assign ers_die   = walk_die_reg[`BFT_DIE_W-1:0];
  assign ers_block = sb_reg;
  assign ers_pmask = walk_mask;
  assign ers_opid  = {`BFT_OIC_ERASE, OPID_KIND, sb_reg};
  assign est_ready = erasing && !fail_pend_reg;

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= E_IDLE;
      outstanding_reg <= 7'd0;
      good_reg        <= 9'd0;
      walk_die_reg    <= 7'd0;
      fail_pend_reg   <= 1'b0;
      retire_reg      <= 1'b0;
    end else begin
      case (state_reg)
        E_IDLE: begin
          if (start_valid) begin
            retire_reg <= 1'b0;
            state_reg  <= E_START;
          end
        end
        E_START: if (tbl_ready) state_reg <= E_SRES;
        E_SRES: begin
          if (res_start) state_reg <= (ALWAYS_ERASE != 0 || res_unclean) ? E_BADRD : E_DONE;
        end
        E_BADRD: if (brd_ready) state_reg <= E_BADCAP;
        E_BADCAP: begin
          walk_die_reg    <= 7'd0;
          outstanding_reg <= 7'd0;
          good_reg        <= 9'd0;
          state_reg       <= E_WALK;
        end
        E_WALK:  if (walk_end) state_reg <= E_COLLECT;
        E_COLLECT: begin
          if (outstanding_reg == 7'd0 && !fail_pend_reg) begin
            retire_reg <= good_reg == 9'd0;
            state_reg  <= E_FINAL;
          end
        end
        E_FINAL: if (tbl_ready) state_reg <= E_FRES;
        E_FRES:  if (res_final) state_reg <= retire_reg ? E_DONE : E_REC;
        E_REC:   if (rec_ready) state_reg <= E_DRAIN;
        E_DRAIN: if (rec_empty) state_reg <= E_DONE;
        default: state_reg <= E_IDLE;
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
    if ((state_reg == E_IDLE) && start_valid) sb_reg <= start_sb;
    if (state_reg == E_BADCAP) walk_map_reg <= brd_map;
    else if (walk_step) walk_map_reg <= walk_map_reg >> `BFT_PLANES;
    if (est_fail) fail_index_reg <= {est_die, est_plane};
    if (res_final) ecount_reg <= res_ecount;
  end

  assign idle = state_reg == E_IDLE;
  assign done_valid = state_reg == E_DONE;
  assign done_retire = retire_reg;
  assign done_sb = sb_reg;
  assign done_ecount = ecount_reg;
  assign tbl_valid = (state_reg == E_START) || (state_reg == E_FINAL);
  assign tbl_op = (state_reg == E_START) ? START_OP : retire_reg ? `BFT_STO_RETIRE : FINAL_OP;
  assign tbl_sb = sb_reg;
  assign brd_valid = state_reg == E_BADRD;
  assign brd_sb = sb_reg;
  assign fail_valid = fail_pend_reg;
  assign fail_sb = sb_reg;
  assign fail_index = fail_index_reg;
  assign rec_valid = state_reg == E_REC;
  assign rec_data = {1'b0, `BFT_RT_SB_ERASE, 32'd0, ecount_reg, sb_reg};
  assign ev_erase_fail = est_fail;
  assign ev_erase_done = res_final && !retire_reg;

endmodule
