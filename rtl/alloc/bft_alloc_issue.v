// Allocator group issue: group ids, and the queue of full groups to bft_sched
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
    output wire                    issue_room,
    input  wire                    issue_valid,
    input  wire [  `BFT_DIE_W-1:0] issue_die,
    input  wire [ `BFT_PLANES-1:0] issue_pmask,
    input  wire [   `BFT_SB_W-1:0] issue_sb,
    input  wire [ `BFT_PAGE_W-1:0] issue_page,
    input  wire [`BFT_GROUP_W-1:0] issue_group,
    input  wire [ `BFT_PCLS_W-1:0] issue_class,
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
    output wire                    prg_urgent
);

  localparam OSBS = 8;
  localparam ISSUE_DEPTH = 8;
  localparam ISSUE_W = `BFT_DIE_W + `BFT_PLANES + `BFT_BLOCK_W + `BFT_PAGE_W + `BFT_GROUP_W +
      `BFT_PCLS_W + 1 + 5 + 32;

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
  // Issue queue to bft_sched
  // -------------------------------------------------------------------------
  wire [ISSUE_W-1:0] iq_head;
  wire               iq_valid;
  wire [        3:0] iq_count;
  wire               iq_push_ready;

  bft_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(issue_valid),
      .s_ready(iq_push_ready),
      .s_data({
        issue_die,
        issue_pmask,
        issue_sb,
        issue_page,
        issue_group,
        issue_class,
        issue_urgent,
        issue_mjcnt,
        issue_posfirst
      }),
      .m_valid(iq_valid),
      .m_ready(prg_valid && prg_ready),
      .m_data(iq_head),
      .count(iq_count)
  );

  assign issue_room = (iq_count < ISSUE_DEPTH - 1);

  wire [4:0] iq_mjcnt = iq_head[36:32];
  wire       iq_announce = (iq_mjcnt != 5'd0);

  assign prg_valid  = iq_valid && active && (!iq_announce || ann_room);
  assign prg_die    = iq_head[ISSUE_W-1-:`BFT_DIE_W];
  assign prg_pmask  = iq_head[ISSUE_W-1-`BFT_DIE_W-:`BFT_PLANES];
  assign prg_block  = iq_head[ISSUE_W-1-`BFT_DIE_W-`BFT_PLANES-:`BFT_BLOCK_W];
  assign prg_page   = iq_head[ISSUE_W-1-`BFT_DIE_W-`BFT_PLANES-`BFT_BLOCK_W-:`BFT_PAGE_W];
  assign prg_group  = iq_head[38+`BFT_PCLS_W+:`BFT_GROUP_W];
  assign prg_class  = iq_head[38+:`BFT_PCLS_W];
  assign prg_urgent = iq_head[37];

  assign ann_valid  = prg_valid && prg_ready && (prg_class == `BFT_PCLS_MJ) && iq_announce;
  assign ann_pos    = iq_head[31:0];
  assign ann_count  = iq_mjcnt;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, gq_count, gq_push_ready, iq_push_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
