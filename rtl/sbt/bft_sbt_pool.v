// Free pool of the superblock table.
// Free superblocks sit in four 1,024-bit bitmaps by erase count against the running mean:
// below it, at it, one above and further above. Host, hot GC and map/journal takes use the
// lowest class that holds a superblock and the cold GC stream the highest, so cold data lands
// on worn blocks from the first take on. The age sweep refiles each free superblock it passes,
// which keeps the classes right as the mean rises. A take latches the chosen class, finds its
// first superblock, marks the row taken and erases it first if it is unclean. A superblock
// that loses its last good block is retired and the take moves on to the next free one.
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
    input  wire                     swp_valid,
    input  wire [    `BFT_SB_W-1:0] swp_sb,
    input  wire                     swp_free,
    input  wire [`BFT_ECOUNT_W-1:0] swp_ecount,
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
  localparam [3:0] P_FFS = 4'd2;
  localparam [3:0] P_FWAIT = 4'd3;
  localparam [3:0] P_EMPTY = 4'd4;
  localparam [3:0] P_TAKE = 4'd5;

  // erase-count classes against the mean
  localparam [1:0] E_BELOW = 2'd0;
  localparam [1:0] E_MEAN = 2'd1;
  localparam [1:0] E_NEXT = 2'd2;
  localparam [1:0] E_ABOVE = 2'd3;

  reg  [              3:0] state_reg;
  reg  [          SBS-1:0] below_reg;
  reg  [          SBS-1:0] at_mean_reg;
  reg  [          SBS-1:0] next_reg;
  reg  [          SBS-1:0] above_reg;
  reg  [          SBS-1:0] find_reg;
  reg  [      `BFT_SB_W:0] free_count_reg;
  reg                      cold_reg;
  reg  [`BFT_ECOUNT_W-1:0] mean_reg;
  reg  [             26:0] mean_acc_reg;

  wire [             10:0] pool_size = (geom_blocks == 11'd0) ? 11'd0 : geom_blocks - 11'd1;

  // -------------------------------------------------------------------------
  // Class choice and find-first. The class is chosen from the bitmaps as they are when the
  // take starts and its bitmap is latched, so the find-first sees a registered vector. A
  // superblock refiled meanwhile is still free, and the pick clears it from every class.
  // -------------------------------------------------------------------------
  wire                     below_any = |below_reg;
  wire                     at_mean_any = |at_mean_reg;
  wire                     next_any = |next_reg;
  wire                     above_any = |above_reg;

  reg  [          SBS-1:0] class_pick;
  always @(*) begin
    if (cold_reg) begin
      class_pick = above_any ? above_reg : next_any ? next_reg :
                   at_mean_any ? at_mean_reg : below_reg;
    end else begin
      class_pick = below_any ? below_reg : at_mean_any ? at_mean_reg :
                   next_any ? next_reg : above_reg;
    end
  end

  always @(posedge clk) begin
    if (state_reg == P_FIND) find_reg <= class_pick;
  end

  wire                 pick_valid;
  wire                 pick_found;
  wire [`BFT_SB_W-1:0] pick_sb;

  bft_ffs #(
      .N(SBS)
  ) u_ffs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_reg == P_FFS),
      .in_vector(find_reg),
      .out_valid(pick_valid),
      .out_found(pick_found),
      .out_index(pick_sb)
  );

  wire                     picked = (state_reg == P_FWAIT) && pick_valid && pick_found;

  // -------------------------------------------------------------------------
  // Take sequence: the table step, and the erase of an unclean superblock
  // -------------------------------------------------------------------------
  wire                     erase_done;
  wire                     erase_retire;
  wire                     erased_now;
  /* verilator lint_off UNUSEDSIGNAL */
  // the pool keeps no erase count of its own, and starts a take only while the sequence is idle
  wire [`BFT_ECOUNT_W-1:0] erase_ecount;
  wire                     erase_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_sbt_erase #(
      .START_OP    (`BFT_STO_TAKE),
      .FINAL_OP    (`BFT_STO_ERASED),
      .OPID_KIND   (3'd0),
      .ALWAYS_ERASE(0)
  ) u_erase (
      .clk          (clk),
      .rst_n        (rst_n),
      .geom_dies    (geom_dies),
      .geom_planes  (geom_planes),
      .retired_mask (retired_mask),
      .idle         (erase_idle),
      .start_valid  (picked),
      .start_sb     (pick_sb),
      .done_valid   (erase_done),
      .done_retire  (erase_retire),
      .done_sb      (got_sb),
      .done_ecount  (erase_ecount),
      .tbl_valid    (tbl_valid),
      .tbl_ready    (tbl_ready),
      .tbl_op       (tbl_op),
      .tbl_sb       (tbl_sb),
      .res_valid    (res_valid),
      .res_op       (res_op),
      .res_sb       (res_sb),
      .res_unclean  (res_unclean),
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
        P_FIND:  state_reg <= P_FFS;
        P_FFS:   state_reg <= P_FWAIT;
        P_FWAIT: begin
          if (pick_valid) state_reg <= pick_found ? P_TAKE : P_EMPTY;
        end
        P_EMPTY: begin
          if (free_count_reg != {(`BFT_SB_W + 1) {1'b0}}) state_reg <= P_FIND;
        end
        // a superblock that lost its last good block is retired and the take moves on
        P_TAKE:  if (erase_done) state_reg <= erase_retire ? P_FIND : P_IDLE;
        default: state_reg <= P_IDLE;
      endcase
    end
  end

  // Room flags are registered from the count being written and the floors of this cycle, so
  // take_class only picks a flop on its way back as take_ready. A floor is seen a cycle late.
  // It rises only with host_need, whose margin of admitted units covers that cycle, or when the
  // map/journal stream opens its parked superblock and needs no other for a long while.
  reg host_room_reg;
  reg gc_room_reg;
  reg any_room_reg;
  reg class_room;
  always @(*) begin
    case (take_class)
      `BFT_TKC_HOST: class_room = host_room_reg;
      `BFT_TKC_GC:   class_room = gc_room_reg;
      default:       class_room = any_room_reg;
    endcase
  end

  wire take_open = enable && (state_reg == P_IDLE);
  assign take_ready = take_open && class_room;
  assign quiet = (state_reg == P_IDLE) || (state_reg == P_EMPTY);
  assign got_valid = erase_done && !erase_retire;

  // -------------------------------------------------------------------------
  // Bitmaps, free count and the running mean erase count
  // -------------------------------------------------------------------------
  // The mean is the floor of the pool's total erase count over its size. Erases and loaded
  // erase counts go into an accumulator that gives back one pool size a cycle, each time
  // raising the mean by one.
  reg [`BFT_ECOUNT_W:0] mean_next_reg;

  function [1:0] wear_class;
    input [`BFT_ECOUNT_W-1:0] ecount;
    input [`BFT_ECOUNT_W-1:0] mean;
    input [`BFT_ECOUNT_W:0] mean_next;
    begin
      if (ecount < mean) wear_class = E_BELOW;
      else if (ecount == mean) wear_class = E_MEAN;
      else if ({1'b0, ecount} == mean_next) wear_class = E_NEXT;
      else wear_class = E_ABOVE;
    end
  endfunction

  wire [1:0] ret_class = wear_class(ret_ecount, mean_reg, mean_next_reg);
  wire [1:0] ld_class = wear_class(ld_ecount, mean_reg, mean_next_reg);

  // the sweep refiles a superblock that is still in the pool; a pick of it wins
  reg swp_valid_reg;
  reg [`BFT_SB_W-1:0] swp_sb_reg;
  reg [1:0] swp_class_reg;
  always @(posedge clk) begin
    if (!rst_n) swp_valid_reg <= 1'b0;
    else swp_valid_reg <= swp_valid && swp_free;
    swp_sb_reg    <= swp_sb;
    swp_class_reg <= wear_class(swp_ecount, mean_reg, mean_next_reg);
  end
  wire swp_in_pool = below_reg[swp_sb_reg] || at_mean_reg[swp_sb_reg] || next_reg[swp_sb_reg] ||
                     above_reg[swp_sb_reg];
  wire refile = swp_valid_reg && swp_in_pool && !(picked && (pick_sb == swp_sb_reg));

  wire ld_was_free = below_reg[ld_sb] || at_mean_reg[ld_sb] || next_reg[ld_sb] || above_reg[ld_sb];
  wire [`BFT_SB_W:0] free_up = {10'd0, ret_valid} + {10'd0, ld_valid && ld_free};
  wire [`BFT_SB_W:0] free_down = {10'd0, picked} + {10'd0, ld_valid && ld_was_free};
  wire [`BFT_SB_W:0] free_count_next = fmt_apply ? pool_size : free_count_reg + free_up - free_down;

  // The flags are compared for every step the count can take this cycle, -2 to +2, and the
  // step picks one, so a load's bitmap lookup does not run into an adder and a comparator.
  function [4:0] room_by_step;
    input [`BFT_SB_W:0] count;
    input [`BFT_SB_W:0] floor;
    begin
      room_by_step[0] = {1'b0, count} > {1'b0, floor} + 12'd2;
      room_by_step[1] = {1'b0, count} > {1'b0, floor} + 12'd1;
      room_by_step[2] = count > floor;
      room_by_step[3] = {1'b0, count} + 12'd1 > {1'b0, floor};
      room_by_step[4] = {1'b0, count} + 12'd2 > {1'b0, floor};
    end
  endfunction

  wire [4:0] host_steps = room_by_step(free_count_reg, floor_host);
  wire [4:0] gc_steps = room_by_step(free_count_reg, floor_gc);
  wire [4:0] any_steps = room_by_step(free_count_reg, {(`BFT_SB_W + 1) {1'b0}});
  wire [2:0] step = 3'd2 + {1'b0, free_up[1:0]} - {1'b0, free_down[1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      host_room_reg <= 1'b0;
      gc_room_reg   <= 1'b0;
      any_room_reg  <= 1'b0;
    end else if (fmt_apply) begin
      host_room_reg <= pool_size > floor_host;
      gc_room_reg   <= pool_size > floor_gc;
      any_room_reg  <= pool_size != 11'd0;
    end else begin
      host_room_reg <= host_steps[step];
      gc_room_reg   <= gc_steps[step];
      any_room_reg  <= any_steps[step];
    end
  end

  // Erases and loaded erase counts are registered before they are added, and the wrap compares
  // with a registered pool size, which keeps the geometry and sld inputs off the 27-bit adder.
  reg [10:0] pool_size_reg;
  reg [16:0] acc_in_reg;
  wire acc_wrap = (pool_size_reg != 11'd0) && (mean_acc_reg >= {16'd0, pool_size_reg});

  always @(posedge clk) begin
    pool_size_reg <= pool_size;
    if (!rst_n || fmt_apply) acc_in_reg <= 17'd0;
    else
      acc_in_reg <= {16'd0, erased_now} + {16'd0, ret_valid} +
          (ld_valid ? {1'b0, ld_ecount} : 17'd0);
  end

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      below_reg      <= {SBS{1'b0}};
      at_mean_reg    <= {SBS{1'b0}};
      next_reg       <= {SBS{1'b0}};
      above_reg      <= {SBS{1'b0}};
      free_count_reg <= {(`BFT_SB_W + 1) {1'b0}};
      mean_reg       <= {`BFT_ECOUNT_W{1'b0}};
      mean_next_reg  <= {{`BFT_ECOUNT_W{1'b0}}, 1'b1};
      mean_acc_reg   <= 27'd0;
    end else if (fmt_apply) begin
      for (i = 0; i < SBS; i = i + 1) begin
        at_mean_reg[i] <= (i != 0) && ($unsigned(i) < {21'd0, geom_blocks});
      end
      below_reg      <= {SBS{1'b0}};
      next_reg       <= {SBS{1'b0}};
      above_reg      <= {SBS{1'b0}};
      free_count_reg <= free_count_next;
      mean_reg       <= {`BFT_ECOUNT_W{1'b0}};
      mean_next_reg  <= {{`BFT_ECOUNT_W{1'b0}}, 1'b1};
      mean_acc_reg   <= 27'd0;
    end else begin
      if (refile) begin
        below_reg[swp_sb_reg]   <= swp_class_reg == E_BELOW;
        at_mean_reg[swp_sb_reg] <= swp_class_reg == E_MEAN;
        next_reg[swp_sb_reg]    <= swp_class_reg == E_NEXT;
        above_reg[swp_sb_reg]   <= swp_class_reg == E_ABOVE;
      end
      if (picked) begin
        below_reg[pick_sb]   <= 1'b0;
        at_mean_reg[pick_sb] <= 1'b0;
        next_reg[pick_sb]    <= 1'b0;
        above_reg[pick_sb]   <= 1'b0;
      end
      if (ret_valid) begin
        below_reg[ret_sb]   <= ret_class == E_BELOW;
        at_mean_reg[ret_sb] <= ret_class == E_MEAN;
        next_reg[ret_sb]    <= ret_class == E_NEXT;
        above_reg[ret_sb]   <= ret_class == E_ABOVE;
      end
      if (ld_valid) begin
        below_reg[ld_sb]   <= ld_free && (ld_class == E_BELOW);
        at_mean_reg[ld_sb] <= ld_free && (ld_class == E_MEAN);
        next_reg[ld_sb]    <= ld_free && (ld_class == E_NEXT);
        above_reg[ld_sb]   <= ld_free && (ld_class == E_ABOVE);
      end
      free_count_reg <= free_count_next;
      mean_acc_reg   <= mean_acc_reg + {10'd0, acc_in_reg} - (acc_wrap ? {16'd0, pool_size_reg} : 27'd0);
      if (acc_wrap && mean_reg != {`BFT_ECOUNT_W{1'b1}}) begin
        mean_reg      <= mean_reg + 16'd1;
        mean_next_reg <= mean_next_reg + 17'd1;
      end
    end
  end

  assign free_count    = free_count_reg;
  assign ev_erase_done = erased_now;
  assign ev_freed      = ret_valid;

endmodule
