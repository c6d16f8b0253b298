// Victim selection of the superblock table, for the proof: the table pipeline
// and the victim index with free row contents, behind the arbitration of
// bft_sbt (the selection first, then queued closes, then any other operation
// while no selection runs and the index has room)
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_formal_victim_bound #(
    parameter BOUND      = 80,
    parameter IDLE_BOUND = 16,
    parameter PRIO_EXTRA = 5,
    parameter CLOSES     = 8
) (
    input wire                     clk,
    input wire [             10:0] geom_blocks,
    input wire                     formatted,
    input wire                     enable,
    input wire                     fmt_apply,
    input wire [             15:0] now,
    input wire                     close_valid,
    input wire [              2:0] close_sb_low,
    input wire [`BFT_STA_W-1:0]    close_arg,
    input wire                     other_valid,
    input wire [   `BFT_STO_W-1:0] other_code,
    input wire [              2:0] other_sb_low,
    input wire [`BFT_STA_W-1:0]    other_arg,
    input wire                     vic_req_valid,
    input wire                     vic_req_policy,
    input wire                     vic_req_prio,
    input wire                     vic_req_named,
    input wire [              2:0] vic_req_sb_low,
    input wire [`BFT_VCOUNT_W-1:0] vic_req_gain,
    input wire                     gprio_valid,
    input wire [              2:0] gprio_sb_low
);

  // Superblocks 0 to 7 only, so that rows and masks fold to eight bits
  wire [`BFT_SB_W-1:0] close_sb = {7'd0, close_sb_low};
  wire [`BFT_SB_W-1:0] other_sb = {7'd0, other_sb_low};
  wire [`BFT_SB_W-1:0] vic_req_sb = {7'd0, vic_req_sb_low};
  wire [`BFT_SB_W-1:0] gprio_sb = {7'd0, gprio_sb_low};

  // the small geometry (8 dies, 4 planes, 16 pages: 2,048 units per superblock)
  wire [6:0] geom_dies = 7'd8;
  wire [2:0] geom_planes = 3'd4;
  wire [11:0] geom_pages = 12'd16;

  // reset in the first cycle
  reg init_reg = 1'b0;
  always @(posedge clk) init_reg <= 1'b1;
  wire rst_n = init_reg;

  wire table_busy;
  wire res_valid;
  wire [`BFT_STO_W-1:0] res_op;
  wire [`BFT_SB_W-1:0] res_sb;
  wire [`BFT_SBE_W-1:0] res_old;
  wire [`BFT_SBE_W-1:0] res_new;
  wire wb_valid;
  wire [`BFT_SB_W-1:0] wb_sb;
  wire [`BFT_SBE_W-1:0] wb_old;
  wire [`BFT_SBE_W-1:0] wb_new;
  wire vix_idle;
  wire vix_room;
  wire vix_freeze;
  wire vix_tbl_valid;
  wire [`BFT_SB_W-1:0] vix_tbl_sb;
  wire vic_req_ready;
  wire vic_rsp_valid;

  // closes wait in their queue for room in the index
  wire cq_valid;
  wire cq_in_ready;
  wire [`BFT_SB_W-1:0] cq_sb;
  wire [`BFT_STA_W-1:0] cq_arg;
  wire [3:0] cq_count;

  wire sel_vix = vix_tbl_valid;
  wire sel_close = !sel_vix && cq_valid && vix_room;
  wire issue_open = !vix_freeze && vix_room;
  wire sel_other = !sel_vix && !sel_close && other_valid && issue_open;
  wire op_valid = sel_vix || sel_close || sel_other;
  wire [`BFT_STO_W-1:0] op_code = sel_vix ? `BFT_STO_SELECT : sel_close ? `BFT_STO_CLOSE : other_code;
  wire [`BFT_SB_W-1:0] op_sb = sel_vix ? vix_tbl_sb : sel_close ? cq_sb : other_sb;
  wire [`BFT_STA_W-1:0] op_arg = sel_close ? cq_arg : other_arg;

  bft_fifo #(
      .WIDTH(`BFT_SB_W + `BFT_STA_W),
      .DEPTH(8)
  ) u_closes (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(close_valid),
      .s_ready(cq_in_ready),
      .s_data ({close_sb, close_arg}),
      .m_valid(cq_valid),
      .m_ready(sel_close),
      .m_data ({cq_sb, cq_arg}),
      .count  (cq_count)
  );

  bft_sbt_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .geom_blocks(geom_blocks),
      .formatted  (formatted),
      .fmt_clear  (fmt_apply),
      .now        (now),
      .op_valid   (op_valid),
      .op_code    (op_code),
      .op_sb      (op_sb),
      .op_arg     (op_arg),
      .res_valid  (res_valid),
      .res_op     (res_op),
      .res_sb     (res_sb),
      .res_old    (res_old),
      .res_new    (res_new),
      .wb_valid   (wb_valid),
      .wb_op      (),
      .wb_sb      (wb_sb),
      .wb_old     (wb_old),
      .wb_new     (wb_new),
      .busy       (table_busy)
  );

  bft_sbt_vix u_vix (
      .clk            (clk),
      .rst_n          (rst_n),
      .geom_dies      (geom_dies),
      .geom_planes    (geom_planes),
      .geom_pages     (geom_pages),
      .enable         (enable),
      .fmt_apply      (fmt_apply),
      .idle           (vix_idle),
      .room           (vix_room),
      .freeze         (vix_freeze),
      .table_busy     (table_busy),
      .wb_valid       (wb_valid),
      .wb_sb          (wb_sb),
      .wb_old         (wb_old),
      .wb_new         (wb_new),
      .res_valid      (res_valid),
      .res_op         (res_op),
      .res_sb         (res_sb),
      .res_old        (res_old),
      .res_new        (res_new),
      .tbl_valid      (vix_tbl_valid),
      .tbl_ready      (sel_vix),
      .tbl_sb         (vix_tbl_sb),
      .vic_req_valid  (vic_req_valid),
      .vic_req_ready  (vic_req_ready),
      .vic_req_policy (vic_req_policy),
      .vic_req_prio   (vic_req_prio),
      .vic_req_named  (vic_req_named),
      .vic_req_sb     (vic_req_sb),
      .vic_req_gain   (vic_req_gain),
      .vic_rsp_valid  (vic_rsp_valid),
      .vic_rsp_none   (),
      .vic_rsp_sb     (),
      .vic_rsp_count  (),
      .vic_rsp_cold   (),
      .vic_rsp_sum_ok (),
      .vic_rsp_sum_pua(),
      .vzero_valid    (),
      .vzero_sb       (),
      .gprio_valid    (gprio_valid),
      .gprio_sb       (gprio_sb),
      .move_overflow  ()
  );

  // -------------------------------------------------------------------------
  // Selection timing
  // -------------------------------------------------------------------------
  wire req_fire = vic_req_valid && vic_req_ready;
  wire idle_now = vix_idle && !table_busy && !op_valid && !cq_valid;

  reg waiting_reg;
  reg [7:0] count_reg;
  reg idle_start_reg;
  reg prio_reg;
  reg close_seen_reg;
  reg [3:0] budget_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= 1'b0;
      count_reg   <= 8'd0;
    end else if (req_fire) begin
      waiting_reg <= 1'b1;
      count_reg   <= 8'd1;
    end else if (vic_rsp_valid) begin
      waiting_reg <= 1'b0;
    end else if (waiting_reg && count_reg != 8'hFF) begin
      count_reg <= count_reg + 8'd1;
    end
    if (req_fire) begin
      idle_start_reg <= idle_now;
      prio_reg       <= vic_req_prio || vic_req_named;
      close_seen_reg <= close_valid;
      budget_reg     <= CLOSES[3:0] - cq_count - {3'd0, close_valid};
    end else begin
      if (close_valid) close_seen_reg <= 1'b1;
      if (close_valid && budget_reg != 4'd0) budget_reg <= budget_reg - 4'd1;
    end
  end

  // Neighbours. A close never finds its queue full, and at most eight closes
  // are queued or arrive while a selection runs, one for each open superblock,
  // because no superblock can be taken and filled meanwhile. The table is
  // formatted only while the index and the table are idle, and the other
  // operations never include SELECT. The index is not enabled
  // while a format is pending.
  always @(*) begin
    if (close_valid) assume (cq_in_ready);
    if (close_valid && waiting_reg && !req_fire) assume (budget_reg != 4'd0);
    if (req_fire) assume ({1'b0, cq_count} + {4'd0, close_valid} <= CLOSES);
    if (fmt_apply) assume (vix_idle && !table_busy && !cq_valid && !waiting_reg && !enable);
    if (other_valid) assume (other_code != `BFT_STO_SELECT);
  end

  wire [7:0] idle_limit = IDLE_BOUND[7:0] + (prio_reg ? PRIO_EXTRA[7:0] : 8'd0);

  always @(*) begin
    if (rst_n) begin
      assert (!waiting_reg || count_reg <= BOUND[7:0]);
      assert (!(waiting_reg && idle_start_reg && !close_seen_reg) || count_reg <= idle_limit);
      assert (!vic_rsp_valid || waiting_reg);
    end
  end

endmodule
