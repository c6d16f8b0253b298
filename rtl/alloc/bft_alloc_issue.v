// Allocator group issue: group ids, and the queues of full groups to bft_sched. Map/journal
// groups have a queue and a port of their own, so host and GC groups that wait for a full die
// never hold up the journal unit that a FLUSH or a commit waits on.
`include "bft_defs.vh"

module bft_alloc_issue (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    active,
    input  wire [             7:0] need_group,
    output wire                    assign_valid,
    output reg  [  `BFT_OSB_W-1:0] assign_osb,
    output wire [`BFT_GROUP_W-1:0] assign_group,
    input  wire                    release_valid,
    input  wire [`BFT_GROUP_W-1:0] release_group,
    output wire                    data_room,
    output wire                    mj_room,
    input  wire                    issue_valid,
    input  wire [  `BFT_DIE_W-1:0] issue_die,
    input  wire [ `BFT_PLANES-1:0] issue_pmask,
    input  wire [   `BFT_SB_W-1:0] issue_sb,
    input  wire [ `BFT_PAGE_W-1:0] issue_page,
    input  wire [`BFT_GROUP_W-1:0] issue_group,
    input  wire [ `BFT_PCLS_W-1:0] issue_class,
    input  wire [  `BFT_OSB_W-1:0] issue_osb,
    input  wire                    issue_urgent,
    input  wire [             4:0] issue_mjcnt,
    input  wire [            31:0] issue_posfirst,
    input  wire                    ann_room,
    output wire                    ann_valid,
    output wire [            31:0] ann_pos,
    output wire [             4:0] ann_count,
    output wire                    prg_valid,
    input  wire                    prg_ready,
    output wire [  `BFT_DIE_W-1:0] prg_die,
    output wire [ `BFT_PLANES-1:0] prg_pmask,
    output wire [`BFT_BLOCK_W-1:0] prg_block,
    output wire [ `BFT_PAGE_W-1:0] prg_page,
    output wire [`BFT_GROUP_W-1:0] prg_group,
    output wire [ `BFT_PCLS_W-1:0] prg_class,
    output wire [  `BFT_OSB_W-1:0] prg_osb,
    output wire                    prg_urgent,
    output wire                    mjp_valid,
    input  wire                    mjp_ready,
    output wire [  `BFT_DIE_W-1:0] mjp_die,
    output wire [ `BFT_PLANES-1:0] mjp_pmask,
    output wire [`BFT_BLOCK_W-1:0] mjp_block,
    output wire [ `BFT_PAGE_W-1:0] mjp_page,
    output wire [`BFT_GROUP_W-1:0] mjp_group,
    output wire                    mjp_urgent
);

  localparam OSBS = 8;
  localparam ISSUE_DEPTH = 8;
  localparam ISSUE_W = `BFT_OSB_W + `BFT_DIE_W + `BFT_PLANES + `BFT_BLOCK_W + `BFT_PAGE_W +
      `BFT_GROUP_W + `BFT_PCLS_W + 1 + 5 + 32;
  localparam DIE_MSB = ISSUE_W - 1 - `BFT_OSB_W;

  // -------------------------------------------------------------------------
  // Group ids: fresh after reset, then recycled
  // -------------------------------------------------------------------------
  reg  [  `BFT_GROUP_W:0] fresh_grp_reg;
  wire                    gq_valid;
  wire [`BFT_GROUP_W-1:0] gq_head;
  wire [  `BFT_GROUP_W:0] gq_count;
  wire                    gq_push_ready;
  wire                    fresh_grp_left = (fresh_grp_reg != `BFT_GROUPS);
  wire                    grp_avail = fresh_grp_left || gq_valid;

  assign assign_group = fresh_grp_left ? fresh_grp_reg[`BFT_GROUP_W-1:0] : gq_head;

  integer osb;
  always @(*) begin
    assign_osb = {`BFT_OSB_W{1'b0}};
    for (osb = OSBS - 1; osb >= 0; osb = osb - 1) begin
      if (need_group[osb]) assign_osb = osb[`BFT_OSB_W-1:0];
    end
  end

  assign assign_valid = active && (|need_group) && grp_avail;

  bft_fifo #(
      .WIDTH(`BFT_GROUP_W),
      .DEPTH(`BFT_GROUPS)
  ) u_group_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(release_valid),
      .s_ready(gq_push_ready),
      .s_data (release_group),
      .m_valid(gq_valid),
      .m_ready(assign_valid && !fresh_grp_left),
      .m_data (gq_head),
      .count  (gq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) fresh_grp_reg <= {(`BFT_GROUP_W + 1) {1'b0}};
    else if (assign_valid && fresh_grp_left) fresh_grp_reg <= fresh_grp_reg + 1'b1;
  end

  // -------------------------------------------------------------------------
  // Issue queues to bft_sched
  // -------------------------------------------------------------------------
  wire               issue_mj = (issue_class == `BFT_PCLS_MJ);
  wire [ISSUE_W-1:0] issue_word = {
    issue_osb,
    issue_die,
    issue_pmask,
    issue_sb,
    issue_page,
    issue_group,
    issue_class,
    issue_urgent,
    issue_mjcnt,
    issue_posfirst
  };

  wire [ISSUE_W-1:0] iq_head;
  wire               iq_valid;
  wire [        3:0] iq_count;
  wire               iq_push_ready;

  bft_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_valid && !issue_mj),
      .s_ready(iq_push_ready),
      .s_data (issue_word),
      .m_valid(iq_valid),
      .m_ready(prg_valid && prg_ready),
      .m_data (iq_head),
      .count  (iq_count)
  );

  wire [ISSUE_W-1:0] mq_head;
  wire               mq_valid;
  wire [        3:0] mq_count;
  wire               mq_push_ready;

  bft_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_mj_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_valid && issue_mj),
      .s_ready(mq_push_ready),
      .s_data (issue_word),
      .m_valid(mq_valid),
      .m_ready(mjp_valid && mjp_ready),
      .m_data (mq_head),
      .count  (mq_count)
  );

  assign data_room  = (iq_count < ISSUE_DEPTH - 1);
  assign mj_room    = (mq_count < ISSUE_DEPTH - 1);

  // host and GC groups
  assign prg_valid  = iq_valid && active;
  assign prg_osb    = iq_head[ISSUE_W-1-:`BFT_OSB_W];
  assign prg_die    = iq_head[DIE_MSB-:`BFT_DIE_W];
  assign prg_pmask  = iq_head[DIE_MSB-`BFT_DIE_W-:`BFT_PLANES];
  assign prg_block  = iq_head[DIE_MSB-`BFT_DIE_W-`BFT_PLANES-:`BFT_BLOCK_W];
  assign prg_page   = iq_head[DIE_MSB-`BFT_DIE_W-`BFT_PLANES-`BFT_BLOCK_W-:`BFT_PAGE_W];
  assign prg_group  = iq_head[38+`BFT_PCLS_W+:`BFT_GROUP_W];
  assign prg_class  = iq_head[38+:`BFT_PCLS_W];
  assign prg_urgent = iq_head[37];

  // map/journal groups, announced as they are handed over
  wire [4:0] mq_mjcnt = mq_head[36:32];
  wire       mq_announce = (mq_mjcnt != 5'd0);

  assign mjp_valid  = mq_valid && active && (!mq_announce || ann_room);
  assign mjp_die    = mq_head[DIE_MSB-:`BFT_DIE_W];
  assign mjp_pmask  = mq_head[DIE_MSB-`BFT_DIE_W-:`BFT_PLANES];
  assign mjp_block  = mq_head[DIE_MSB-`BFT_DIE_W-`BFT_PLANES-:`BFT_BLOCK_W];
  assign mjp_page   = mq_head[DIE_MSB-`BFT_DIE_W-`BFT_PLANES-`BFT_BLOCK_W-:`BFT_PAGE_W];
  assign mjp_group  = mq_head[38+`BFT_PCLS_W+:`BFT_GROUP_W];
  assign mjp_urgent = mq_head[37];

  assign ann_valid  = mjp_valid && mjp_ready && mq_announce;
  assign ann_pos    = mq_head[31:0];
  assign ann_count  = mq_mjcnt;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{
    1'b0,
    gq_count,
    gq_push_ready,
    iq_push_ready,
    mq_push_ready,
    iq_head[36:0],
    mq_head[38+:`BFT_PCLS_W],
    mq_head[ISSUE_W-1-:`BFT_OSB_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
