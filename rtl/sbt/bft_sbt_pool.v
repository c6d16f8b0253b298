// Free pool of the superblock table.
// Free superblocks sit in two 1,024-bit bitmaps, low and high erase count, split at the
// running mean erase count; host streams take from low and the cold GC stream from high,
// each falling back to the other. A take finds the first set bit with the pipelined
// find-first, marks the row taken and, if the superblock is unclean, erases every good
// (die, plane mask) of it before handing it out with got. A superblock that loses its last
// good block is retired and the take moves on to the next free one. A host take is granted
// only above the host floor, a GC take above the GC floor, and a map/journal take while any
// superblock is free.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_sbt_pool (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] geom_dies,
    input  wire [              2:0] geom_planes,
    input  wire [    `BFT_DIES-1:0] retired_mask,
    input  wire [             10:0] geom_blocks,
    input  wire                     enable,
    input  wire                     fmt_apply,
    output wire                     quiet,
    input  wire                     take_valid,
    output wire                     take_ready,
    input  wire                     take_cold,
    input  wire [   `BFT_TKC_W-1:0] take_class,
    input  wire [      `BFT_SB_W:0] floor_host,
    input  wire [      `BFT_SB_W:0] floor_gc,
    output wire                     got_valid,
    output wire [    `BFT_SB_W-1:0] got_sb,
    input  wire                     ret_valid,
    input  wire [    `BFT_SB_W-1:0] ret_sb,
    input  wire [`BFT_ECOUNT_W-1:0] ret_ecount,
    input  wire                     ld_valid,
    input  wire [    `BFT_SB_W-1:0] ld_sb,
    input  wire                     ld_free,
    input  wire [`BFT_ECOUNT_W-1:0] ld_ecount,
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
    output wire [      `BFT_SB_W:0] free_count,
    output wire                     ev_erase_fail,
    output wire                     ev_erase_done,
    output wire                     ev_freed
);

  localparam SBS = `BFT_SBS;
  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_FIND = 4'd1;
  localparam [3:0] P_FWAIT = 4'd2;
  localparam [3:0] P_EMPTY = 4'd3;
  localparam [3:0] P_TAKE = 4'd4;
  localparam [3:0] P_TRES = 4'd5;
  localparam [3:0] P_ERASE = 4'd6;
  localparam [3:0] P_GOT = 4'd7;

  reg  [              3:0] state_reg;
  reg  [          SBS-1:0] low_reg;
  reg  [          SBS-1:0] high_reg;
  reg  [      `BFT_SB_W:0] free_count_reg;
  reg                      cold_reg;
  reg  [    `BFT_SB_W-1:0] sb_reg;
  reg  [`BFT_ECOUNT_W-1:0] mean_reg;
  reg  [             26:0] mean_acc_reg;

  wire [             10:0] pool_size = (geom_blocks == 11'd0) ? 11'd0 : geom_blocks - 11'd1;

  // -------------------------------------------------------------------------
  // Find-first over both bitmaps
  // -------------------------------------------------------------------------
  wire                     low_out_valid;
  wire                     low_found;
  wire [    `BFT_SB_W-1:0] low_index;
  // the two finders run in step, so one valid serves both
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     high_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     high_found;
  wire [    `BFT_SB_W-1:0] high_index;

  bft_ffs #(
      .N(SBS)
  ) u_low_ffs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_reg == P_FIND),
      .in_vector(low_reg),
      .out_valid(low_out_valid),
      .out_found(low_found),
      .out_index(low_index)
  );

  bft_ffs #(
      .N(SBS)
  ) u_high_ffs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_reg == P_FIND),
      .in_vector(high_reg),
      .out_valid(high_out_valid),
      .out_found(high_found),
      .out_index(high_index)
  );

  wire                     use_high = cold_reg ? high_found : !low_found;
  wire                     pick_found = low_found || high_found;
  wire [    `BFT_SB_W-1:0] pick_sb = use_high ? high_index : low_index;
  wire                     picked = (state_reg == P_FWAIT) && low_out_valid && pick_found;

  // -------------------------------------------------------------------------
  // Take sequence, with the erase of an unclean superblock
  // -------------------------------------------------------------------------
  wire                     res_take = res_valid && (res_sb == sb_reg) && (res_op == `BFT_STO_TAKE);
  wire                     erase_start = (state_reg == P_TRES) && res_take && res_unclean;
  wire                     erase_done;
  wire                     erase_retire;
  wire                     erase_tbl_valid;
  wire [   `BFT_STO_W-1:0] erase_tbl_op;
  wire                     erased_now;
  /* verilator lint_off UNUSEDSIGNAL */
  // the pool keeps no erase count of its own
  wire [`BFT_ECOUNT_W-1:0] erase_ecount;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_sbt_erase #(
      .FINAL_OP (`BFT_STO_ERASED),
      .OPID_KIND(3'd0)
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
      .done_ecount  (erase_ecount),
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
      .ev_erase_done(erased_now)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= P_IDLE;
      cold_reg  <= 1'b0;
    end else begin
      case (state_reg)
        P_IDLE: begin
          if (take_valid && take_ready) begin
            cold_reg  <= take_cold;
            state_reg <= P_FIND;
          end
        end
        P_FIND:  state_reg <= P_FWAIT;
        P_FWAIT: begin
          if (low_out_valid) state_reg <= pick_found ? P_TAKE : P_EMPTY;
        end
        P_EMPTY: begin
          if (free_count_reg != {(`BFT_SB_W + 1) {1'b0}}) state_reg <= P_FIND;
        end
        P_TAKE:  if (tbl_ready) state_reg <= P_TRES;
        P_TRES:  if (res_take) state_reg <= res_unclean ? P_ERASE : P_GOT;
        // a superblock that lost its last good block is retired and the take moves on
        P_ERASE: if (erase_done) state_reg <= erase_retire ? P_FIND : P_GOT;
        default: state_reg <= P_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (picked) sb_reg <= pick_sb;
  end

  reg [`BFT_SB_W:0] take_floor;
  always @(*) begin
    case (take_class)
      `BFT_TKC_HOST: take_floor = floor_host;
      `BFT_TKC_GC:   take_floor = floor_gc;
      default:       take_floor = {(`BFT_SB_W + 1) {1'b0}};
    endcase
  end

  assign take_ready = enable && (state_reg == P_IDLE) && (free_count_reg > take_floor);
  assign quiet = (state_reg == P_IDLE) || (state_reg == P_EMPTY);
  assign got_valid = state_reg == P_GOT;
  assign got_sb = sb_reg;
  assign tbl_valid = (state_reg == P_TAKE) || erase_tbl_valid;
  assign tbl_op = (state_reg == P_TAKE) ? `BFT_STO_TAKE : erase_tbl_op;
  assign tbl_sb = sb_reg;

  // -------------------------------------------------------------------------
  // Bitmaps, free count and the running mean erase count
  // -------------------------------------------------------------------------
  // The mean is the floor of the pool's total erase count over its size. Erases and loaded
  // erase counts go into an accumulator that gives back one pool size a cycle, each time
  // raising the mean by one.
  wire ret_high = ret_ecount > mean_reg;
  wire ld_high = ld_ecount > mean_reg;
  wire ld_was_free = low_reg[ld_sb] || high_reg[ld_sb];
  wire [26:0] acc_add = {26'd0, erased_now} + {26'd0, ret_valid} +
                        (ld_valid ? {11'd0, ld_ecount} : 27'd0);
  wire acc_wrap = (pool_size != 11'd0) && (mean_acc_reg >= {16'd0, pool_size});
  wire [`BFT_SB_W:0] free_up = {10'd0, ret_valid} + {10'd0, ld_valid && ld_free};
  wire [`BFT_SB_W:0] free_down = {10'd0, picked} + {10'd0, ld_valid && ld_was_free};

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      low_reg        <= {SBS{1'b0}};
      high_reg       <= {SBS{1'b0}};
      free_count_reg <= {(`BFT_SB_W + 1) {1'b0}};
      mean_reg       <= {`BFT_ECOUNT_W{1'b0}};
      mean_acc_reg   <= 27'd0;
    end else if (fmt_apply) begin
      for (i = 0; i < SBS; i = i + 1) begin
        low_reg[i] <= (i != 0) && ($unsigned(i) < {21'd0, geom_blocks});
      end
      high_reg       <= {SBS{1'b0}};
      free_count_reg <= pool_size;
      mean_reg       <= {`BFT_ECOUNT_W{1'b0}};
      mean_acc_reg   <= 27'd0;
    end else begin
      if (picked) begin
        if (use_high) high_reg[pick_sb] <= 1'b0;
        else low_reg[pick_sb] <= 1'b0;
      end
      if (ret_valid) begin
        if (ret_high) high_reg[ret_sb] <= 1'b1;
        else low_reg[ret_sb] <= 1'b1;
      end
      if (ld_valid) begin
        low_reg[ld_sb]  <= ld_free && !ld_high;
        high_reg[ld_sb] <= ld_free && ld_high;
      end
      free_count_reg <= free_count_reg + free_up - free_down;
      mean_acc_reg   <= mean_acc_reg + acc_add - (acc_wrap ? {16'd0, pool_size} : 27'd0);
      if (acc_wrap && mean_reg != {`BFT_ECOUNT_W{1'b1}}) mean_reg <= mean_reg + 16'd1;
    end
  end

  assign free_count    = free_count_reg;
  assign ev_erase_done = erased_now;
  assign ev_freed      = ret_valid;

endmodule
