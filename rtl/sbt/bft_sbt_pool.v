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
  localparam [3:0] P_BADRD = 4'd6;
  localparam [3:0] P_BADCAP = 4'd7;
  localparam [3:0] P_WALK = 4'd8;
  localparam [3:0] P_COLLECT = 4'd9;
  localparam [3:0] P_FINAL = 4'd10;
  localparam [3:0] P_FRES = 4'd11;
  localparam [3:0] P_REC = 4'd12;
  localparam [3:0] P_DRAIN = 4'd13;
  localparam [3:0] P_GOT = 4'd14;

  reg  [              3:0] state_reg;
  reg  [          SBS-1:0] low_reg;
  reg  [          SBS-1:0] high_reg;
  reg  [      `BFT_SB_W:0] free_count_reg;
  reg                      cold_reg;
  reg  [    `BFT_SB_W-1:0] sb_reg;
  reg  [`BFT_BADMAP_W-1:0] walk_map_reg;
  reg  [              6:0] walk_die_reg;
  reg  [              6:0] outstanding_reg;
  reg  [              8:0] good_reg;
  reg                      fail_pend_reg;
  reg  [              7:0] fail_index_reg;
  reg                      retire_reg;
  reg  [`BFT_ECOUNT_W-1:0] ecount_reg;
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

  wire                 use_high = cold_reg ? high_found : !low_found;
  wire                 pick_found = low_found || high_found;
  wire [`BFT_SB_W-1:0] pick_sb = use_high ? high_index : low_index;
  wire                 picked = (state_reg == P_FWAIT) && low_out_valid && pick_found;

  // -------------------------------------------------------------------------
  // Erase walk over the dies of the superblock
  // -------------------------------------------------------------------------
  reg  [          3:0] plane_mask;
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
  wire walk_issue = (state_reg == P_WALK) && !walk_end && (walk_mask != 4'd0);
  wire walk_step = (state_reg == P_WALK) && !walk_end && (!walk_issue || ers_ready);
  wire erasing = (state_reg == P_WALK) || (state_reg == P_COLLECT);
  wire est_take = est_valid && est_ready;
  wire est_fail = est_take && (est_status == `BFT_NSTS_ERASE_FAIL);
  wire res_mine = res_valid && (res_sb == sb_reg);
  wire res_take = res_mine && (res_op == `BFT_STO_TAKE);
  wire res_final = res_mine && ((res_op == `BFT_STO_ERASED) || (res_op == `BFT_STO_RETIRE));

  assign ers_valid = walk_issue;
  assign ers_die   = walk_die_reg[`BFT_DIE_W-1:0];
  assign ers_block = sb_reg;
  assign ers_pmask = walk_mask;
  assign ers_opid  = {`BFT_OIC_ERASE, 3'd0, sb_reg};
  assign est_ready = erasing && !fail_pend_reg;

  // -------------------------------------------------------------------------
  // Take sequence
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= P_IDLE;
      cold_reg        <= 1'b0;
      outstanding_reg <= 7'd0;
      good_reg        <= 9'd0;
      walk_die_reg    <= 7'd0;
      fail_pend_reg   <= 1'b0;
      retire_reg      <= 1'b0;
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
        P_TAKE: begin
          if (tbl_ready) state_reg <= P_TRES;
        end
        P_TRES: begin
          if (res_take) state_reg <= res_unclean ? P_BADRD : P_GOT;
        end
        P_BADRD: begin
          if (brd_ready) state_reg <= P_BADCAP;
        end
        P_BADCAP: begin
          walk_die_reg    <= 7'd0;
          outstanding_reg <= 7'd0;
          good_reg        <= 9'd0;
          state_reg       <= P_WALK;
        end
        P_WALK: begin
          if (walk_end) state_reg <= P_COLLECT;
        end
        P_COLLECT: begin
          if (outstanding_reg == 7'd0 && !fail_pend_reg) begin
            retire_reg <= good_reg == 9'd0;
            state_reg  <= P_FINAL;
          end
        end
        P_FINAL: begin
          if (tbl_ready) state_reg <= P_FRES;
        end
        P_FRES: begin
          if (res_final) state_reg <= retire_reg ? P_FIND : P_REC;
        end
        P_REC: begin
          if (rec_ready) state_reg <= P_DRAIN;
        end
        P_DRAIN: begin
          if (rec_empty) state_reg <= P_GOT;
        end
        default: state_reg <= P_IDLE;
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
    if (picked) sb_reg <= pick_sb;
    if (state_reg == P_BADCAP) walk_map_reg <= brd_map;
    else if (walk_step) walk_map_reg <= walk_map_reg >> `BFT_PLANES;
    if (est_fail) fail_index_reg <= {est_die, est_plane};
    if (res_final) ecount_reg <= res_ecount;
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
  assign tbl_valid = (state_reg == P_TAKE) || (state_reg == P_FINAL);
  assign tbl_op     = (state_reg == P_TAKE) ? `BFT_STO_TAKE :
                      (retire_reg ? `BFT_STO_RETIRE : `BFT_STO_ERASED);
  assign tbl_sb = sb_reg;
  assign brd_valid = state_reg == P_BADRD;
  assign brd_sb = sb_reg;
  assign fail_valid = fail_pend_reg;
  assign fail_sb = sb_reg;
  assign fail_index = fail_index_reg;
  assign rec_valid = state_reg == P_REC;
  assign rec_data = {1'b0, `BFT_RT_SB_ERASE, 32'd0, ecount_reg, sb_reg};

  // -------------------------------------------------------------------------
  // Bitmaps, free count and the running mean erase count
  // -------------------------------------------------------------------------
  // The mean is the floor of the pool's total erase count over its size. Erases and loaded
  // erase counts go into an accumulator that gives back one pool size a cycle, each time
  // raising the mean by one.
  wire erased_now = res_final && !retire_reg && (state_reg == P_FRES);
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
  assign ev_erase_fail = est_fail;
  assign ev_erase_done = erased_now;
  assign ev_freed      = ret_valid;

endmodule
