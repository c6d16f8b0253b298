// Free superblock pool at a few superblocks, for the proof: every neighbour
// free, returns only of superblocks handed out, loads only while idle
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_formal_pool_owner (
    input wire                     clk,
    input wire [              6:0] geom_dies,
    input wire [              2:0] geom_planes,
    input wire [    `BFT_DIES-1:0] retired_mask,
    input wire                     enable,
    input wire                     fmt_apply,
    input wire                     take_valid,
    input wire                     take_cold,
    input wire [   `BFT_TKC_W-1:0] take_class,
    input wire [      `BFT_SB_W:0] floor_host,
    input wire [      `BFT_SB_W:0] floor_gc,
    input wire [              2:0] blocks_low,
    input wire                     ret_valid,
    input wire [              2:0] ret_low,
    input wire [`BFT_ECOUNT_W-1:0] ret_ecount,
    input wire                     ld_valid,
    input wire [              2:0] ld_low,
    input wire                     ld_free,
    input wire [`BFT_ECOUNT_W-1:0] ld_ecount,
    input wire                     swp_valid,
    input wire [              2:0] swp_low,
    input wire                     swp_free,
    input wire [`BFT_ECOUNT_W-1:0] swp_ecount,
    input wire                     tbl_ready,
    input wire                     res_valid,
    input wire [   `BFT_STO_W-1:0] res_op,
    input wire [    `BFT_SB_W-1:0] res_sb,
    input wire                     res_unclean,
    input wire [`BFT_ECOUNT_W-1:0] res_ecount,
    input wire                     brd_ready,
    input wire [`BFT_BADMAP_W-1:0] brd_map,
    input wire                     ers_ready,
    input wire                     est_valid,
    input wire [              3:0] est_status,
    input wire [   `BFT_DIE_W-1:0] est_die,
    input wire [ `BFT_PLANE_W-1:0] est_plane,
    input wire                     fail_ready,
    input wire                     rec_ready,
    input wire                     rec_empty
);

  localparam SBS = `BFT_SBS;
  // reset in the first cycle
  reg init_reg = 1'b0;
  always @(posedge clk) init_reg <= 1'b1;
  wire rst_n = init_reg;

  // A pool of at most six superblocks (1 to 6). Superblock numbers are
  // built from three bits, so the bitmaps above bit 7 fold away.
  reg [2:0] blocks_reg;
  always @(posedge clk) blocks_reg <= blocks_low;
  always @(*) if (init_reg) assume (blocks_low == blocks_reg);
  always @(*) assume (blocks_low >= 3'd2);
  wire [10:0] geom_blocks = {8'd0, blocks_low};
  wire [`BFT_SB_W-1:0] ret_sb = {7'd0, ret_low};
  wire [`BFT_SB_W-1:0] ld_sb = {7'd0, ld_low};
  wire [`BFT_SB_W-1:0] swp_sb = {7'd0, swp_low};

  wire quiet;
  wire got_valid;
  wire [`BFT_SB_W-1:0] got_sb;
  wire [`BFT_SB_W:0] free_count;

  bft_sbt_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .geom_dies    (geom_dies),
      .geom_planes  (geom_planes),
      .retired_mask (retired_mask),
      .geom_blocks  (geom_blocks),
      .enable       (enable),
      .fmt_apply    (fmt_apply),
      .quiet        (quiet),
      .take_valid   (take_valid),
      .take_ready   (),
      .take_cold    (take_cold),
      .take_class   (take_class),
      .floor_host   (floor_host),
      .floor_gc     (floor_gc),
      .got_valid    (got_valid),
      .got_sb       (got_sb),
      .ret_valid    (ret_valid),
      .ret_sb       (ret_sb),
      .ret_ecount   (ret_ecount),
      .ld_valid     (ld_valid),
      .ld_sb        (ld_sb),
      .ld_free      (ld_free),
      .ld_ecount    (ld_ecount),
      .swp_valid    (swp_valid),
      .swp_sb       (swp_sb),
      .swp_free     (swp_free),
      .swp_ecount   (swp_ecount),
      .tbl_valid    (),
      .tbl_ready    (tbl_ready),
      .tbl_op       (),
      .tbl_sb       (),
      .res_valid    (res_valid),
      .res_op       (res_op),
      .res_sb       (res_sb),
      .res_unclean  (res_unclean),
      .res_ecount   (res_ecount),
      .brd_valid    (),
      .brd_ready    (brd_ready),
      .brd_sb       (),
      .brd_map      (brd_map),
      .ers_valid    (),
      .ers_ready    (ers_ready),
      .ers_die      (),
      .ers_block    (),
      .ers_pmask    (),
      .ers_opid     (),
      .est_valid    (est_valid),
      .est_ready    (),
      .est_status   (est_status),
      .est_die      (est_die),
      .est_plane    (est_plane),
      .fail_valid   (),
      .fail_ready   (fail_ready),
      .fail_sb      (),
      .fail_index   (),
      .rec_valid    (),
      .rec_ready    (rec_ready),
      .rec_data     (),
      .rec_empty    (rec_empty),
      .free_count   (free_count),
      .ev_erase_fail(),
      .ev_erase_done(),
      .ev_freed     ()
  );

  // states by the unit's own names, which may be renumbered
  wire [3:0] state = u_pool.state_reg;
  wire [`BFT_SB_W-1:0] sb = u_pool.got_sb;
  wire [SBS-1:0] below = u_pool.below_reg;
  wire [SBS-1:0] at_mean = u_pool.at_mean_reg;
  wire [SBS-1:0] next = u_pool.next_reg;
  wire [SBS-1:0] above = u_pool.above_reg;
  wire [SBS-1:0] pool = below | at_mean | next | above;
  wire [SBS-1:0] overlap = (below & (at_mean | next | above)) | (at_mean & (next | above)) |
      (next & above);
  wire retire = u_pool.erase_done && u_pool.erase_retire && (state == u_pool.P_TAKE);
  wire holding = state == u_pool.P_TAKE;

  // shadow: handed out (or loaded as in use) and retired by a take
  reg [SBS-1:0] owned_reg;
  reg [SBS-1:0] retired_reg;
  reg formatted_reg;

  always @(posedge clk) begin
    if (!rst_n || fmt_apply) begin
      owned_reg   <= {SBS{1'b0}};
      retired_reg <= {SBS{1'b0}};
    end else begin
      if (got_valid) owned_reg[got_sb] <= 1'b1;
      if (retire) retired_reg[sb] <= 1'b1;
      if (ret_valid) owned_reg[ret_sb] <= 1'b0;
      if (ld_valid) begin
        owned_reg[ld_sb]   <= !ld_free;
        retired_reg[ld_sb] <= 1'b0;
      end
    end
    if (!rst_n) formatted_reg <= 1'b0;
    else if (fmt_apply) formatted_reg <= 1'b1;
  end

  // neighbours: format only while the pool is quiet, a return only of a
  // superblock handed out, loads (REPLAY) only of pool superblocks while idle,
  // one status per erase
  wire in_range_ret = (ret_sb != 0) && ({1'b0, ret_sb} < geom_blocks);
  wire in_range_ld = (ld_sb != 0) && ({1'b0, ld_sb} < geom_blocks);
  always @(*) begin
    if (fmt_apply) assume (quiet && !ret_valid && !ld_valid);
    if (ret_valid) assume (formatted_reg && in_range_ret && owned_reg[ret_sb]);
    if (ld_valid) assume (formatted_reg && in_range_ld && state == u_pool.P_IDLE && !ret_valid);
    if (est_valid) assume (u_pool.u_erase.outstanding_reg != 7'd0);
  end

  reg [SBS-1:0] held;
  reg [SBS-1:0] range;
  integer i;
  always @(*) begin
    held = {SBS{1'b0}};
    if (holding) held[sb] = 1'b1;
    for (i = 0; i < SBS; i = i + 1) range[i] = (i != 0) && ($unsigned(i) < {21'd0, geom_blocks});
  end

  reg [`BFT_SB_W:0] pool_count;
  always @(*) begin
    pool_count = {(`BFT_SB_W + 1) {1'b0}};
    for (i = 0; i < 8; i = i + 1) pool_count = pool_count + {10'd0, pool[i]};
  end

  wire check = rst_n && formatted_reg && !fmt_apply;

  // the take sequence runs exactly while the pool holds a take, formatted or not
  always @(*) begin
    if (rst_n) begin
      assert (u_pool.u_erase.state_reg <= u_pool.u_erase.E_DONE);
      assert ((u_pool.u_erase.state_reg != u_pool.u_erase.E_IDLE) == holding);
    end
  end

  always @(*) begin
    if (check) begin
      // never twice: one bitmap at a time, a hand-out of no one else's
      assert (overlap == {SBS{1'b0}});
      if (got_valid) assert (!owned_reg[got_sb] && !pool[got_sb] && !retired_reg[got_sb]);
      assert (((pool & (owned_reg | retired_reg | held)) | (owned_reg & (retired_reg | held)) |
               (retired_reg & held)) == {SBS{1'b0}});

      // none lost: every superblock of the pool range has exactly one place
      assert (((pool | owned_reg | retired_reg | held) & range) == range);
      assert ((pool & ~range) == {SBS{1'b0}});
      assert (free_count == pool_count);

      // invariants: shadow sets inside the range, and the vector latched for
      // the find-first holds only pool superblocks until the pick
      assert (((owned_reg | retired_reg | held) & ~range) == {SBS{1'b0}});
      if (state == u_pool.P_FFS || state == u_pool.P_FWAIT) assert ((u_pool.find_reg & ~pool) == {SBS{1'b0}});
      assert (state == u_pool.P_IDLE || state == u_pool.P_FIND || state == u_pool.P_FFS ||
              state == u_pool.P_FWAIT || state == u_pool.P_EMPTY || holding);

      // the find-first stages point at set bits of the latched vector
      if (u_pool.u_ffs.s1_valid_reg || u_pool.u_ffs.out_valid) assert (state == u_pool.P_FWAIT);
      for (i = 0; i < SBS / 64; i = i + 1) begin
        if (u_pool.u_ffs.s1_valid_reg && u_pool.u_ffs.s1_any_reg[i])
          assert (u_pool.find_reg[i*64+u_pool.u_ffs.s1_low_reg[i]]);
      end
      if (u_pool.u_ffs.out_valid && u_pool.u_ffs.out_found)
        assert (u_pool.find_reg[u_pool.u_ffs.out_index]);
    end
  end

endmodule
