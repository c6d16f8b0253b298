// GC erase of an emptied victim.
// bft_gc hands over a VICTIM whose count is zero. The superblock goes to ERASING and is erased
// as a take erases an unclean one, but with op id {ERASE, 1, sb} so that its statuses are told
// apart from a take's. With good blocks left it is counted erased, journalled with SB_ERASE,
// made FREE and returned to the pool once the record has left; with none left it is retired.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_sbt_gce (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] geom_dies,
    input  wire [              2:0] geom_planes,
    input  wire [    `BFT_DIES-1:0] retired_mask,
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

  localparam [2:0] G_IDLE = 3'd0;
  localparam [2:0] G_START = 3'd1;
  localparam [2:0] G_SRES = 3'd2;
  localparam [2:0] G_ERASE = 3'd3;
  localparam [2:0] G_RET = 3'd4;

  reg [2:0] state_reg;
  reg [`BFT_SB_W-1:0] sb_reg;

  wire res_start = res_valid && (res_sb == sb_reg) && (res_op == `BFT_STO_GC_START);
  wire erase_start = (state_reg == G_SRES) && res_start;
  wire erase_done;
  wire erase_retire;
  wire erase_tbl_valid;
  wire [`BFT_STO_W-1:0] erase_tbl_op;

  bft_sbt_erase #(
      .FINAL_OP (`BFT_STO_GC_FREE),
      .OPID_KIND(3'd1)
  ) u_erase (
      .clk          (clk),
      .rst_n        (rst_n),
      .geom_dies    (geom_dies),
      .geom_planes  (geom_planes),
      .retired_mask (retired_mask),
      .start_valid  (erase_start),
      .start_sb     (sb_reg),
      .done_valid   (erase_done),
      .done_retire  (erase_retire),
      .done_ecount  (ret_ecount),
      .tbl_valid    (erase_tbl_valid),
      .tbl_ready    (tbl_ready),
      .tbl_op       (erase_tbl_op),
      .res_valid    (res_valid),
      .res_op       (res_op),
      .res_sb       (res_sb),
      .res_ecount   (res_ecount),
      .brd_valid    (brd_valid),
      .brd_ready    (brd_ready),
      .brd_sb       (brd_sb),
      .brd_map      (brd_map),
      .ers_valid    (ers_valid),
      .ers_ready    (ers_ready),
      .ers_die      (ers_die),
      .ers_block    (ers_block),
      .ers_pmask    (ers_pmask),
      .ers_opid     (ers_opid),
      .est_valid    (est_valid),
      .est_ready    (est_ready),
      .est_status   (est_status),
      .est_die      (est_die),
      .est_plane    (est_plane),
      .fail_valid   (fail_valid),
      .fail_ready   (fail_ready),
      .fail_sb      (fail_sb),
      .fail_index   (fail_index),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_data     (rec_data),
      .rec_empty    (rec_empty),
      .ev_erase_fail(ev_erase_fail),
      .ev_erase_done(ev_erase_done)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= G_IDLE;
    end else begin
      case (state_reg)
        G_IDLE:  if (gce_valid && gce_ready) state_reg <= G_START;
        G_START: if (tbl_ready) state_reg <= G_SRES;
        G_SRES:  if (res_start) state_reg <= G_ERASE;
        G_ERASE: if (erase_done) state_reg <= erase_retire ? G_IDLE : G_RET;
        default: state_reg <= G_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (gce_valid && gce_ready) sb_reg <= gce_sb;
  end

  assign gce_ready = enable && (state_reg == G_IDLE);
  assign quiet     = state_reg == G_IDLE;
  assign tbl_valid = (state_reg == G_START) || erase_tbl_valid;
  assign tbl_op    = (state_reg == G_START) ? `BFT_STO_GC_START : erase_tbl_op;
  assign tbl_sb    = sb_reg;
  assign ret_valid = state_reg == G_RET;
  assign ret_sb    = sb_reg;

endmodule
