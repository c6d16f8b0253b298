// Checker of the P2L rebuild of REPLAY
/* verilator lint_off UNUSEDSIGNAL */
`include "bft_defs.vh"

module bft_jrnl_rpl_p2l_check (
    input wire        clk,
    input wire        rst_n,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] reg_p2l_base,

    input wire [2:0] state,
    input wire [4:0] members,
    input wire       done,
    input wire       fill_valid,
    input wire       scan_start,
    input wire       beat_valid,
    input wire       beat_room,
    input wire       scan_beat_pop,
    input wire       scan_base_valid,
    input wire       scan_ask,
    input wire       scan_base_room,
    input wire       emit,
    input wire [7:0] rem_next,
    input wire       merge,
    input wire [7:0] owed,

    input wire                       m_ddr_aw_valid,
    input wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    input wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    input wire                       m_ddr_w_valid,
    input wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    input wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    input wire                       m_ddr_w_last,
    input wire                       m_ddr_b_valid,

    input wire                     rbl_valid,
    input wire                     rbl_ready,
    input wire [    `BFT_SB_W-1:0] rbl_sb,
    input wire [`BFT_HANDLE_W-1:0] rbl_ref,
    input wire [`BFT_ECOUNT_W-1:0] rbl_ecount,
    input wire                     rbl_last,
    input wire                     rbl_none
);

  localparam [2:0] ST_FILL_REQ = 3'd2;
  localparam [2:0] ST_SCAN = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;
  localparam [2:0] ST_LIST = 3'd6;

  // the list stream
  bft_hs_check #(
      .WIDTH(`BFT_SB_W + `BFT_HANDLE_W + `BFT_ECOUNT_W + 1)
  ) u_rbl_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rbl_valid),
      .ready  (rbl_ready),
      .payload({rbl_sb, rbl_ref, rbl_ecount, rbl_last})
  );
  assert property (@(posedge clk) disable iff (!rst_n) !(rbl_valid && rbl_none));
  assert property (@(posedge clk) disable iff (!rst_n) done |-> ##2 (rbl_valid || rbl_none));
  assert property (@(posedge clk) disable iff (!rst_n) rbl_valid && rbl_ready && rbl_last |=> rbl_none);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rbl_valid |-> rbl_ref[27:0] - reg_p2l_base < 28'h10000 && rbl_ref[11:0] == 12'd0);

  // at most one area per member, and areas filled only before the scan
  assert property (@(posedge clk) disable iff (!rst_n) members <= 5'd16);
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> members != 5'd0);
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |=> state == ST_SCAN);

  // beats: the scan pushes only with room, and each beat has its burst's GMI
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_room);
  assert property (@(posedge clk) disable iff (!rst_n) scan_beat_pop |-> scan_base_valid);
  assert property (@(posedge clk) disable iff (!rst_n) scan_ask |-> scan_base_room);

  // area writes: single strobed beats of GMIs, inside the first reg_geom_pages units of an area
  wire [27:0] unit_offset = m_ddr_aw_addr[39:12] - reg_p2l_base;
  assert property (@(posedge clk) disable iff (!rst_n) m_ddr_aw_valid |-> state == ST_SCAN || state == ST_DRAIN);
  assert property (@(posedge clk) disable iff (!rst_n) m_ddr_aw_valid |-> m_ddr_aw_len == 8'd0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_ddr_aw_valid |-> unit_offset < 28'h10000 && unit_offset[11:0] < reg_geom_pages);
  assert property (@(posedge clk) disable iff (!rst_n) m_ddr_w_valid |-> m_ddr_w_last && m_ddr_w_strb != 32'd0);
  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_word
      assert property (@(posedge clk) disable iff (!rst_n)
                       m_ddr_w_valid && m_ddr_w_strb[4*g] |-> !m_ddr_w_data[32*g+31] &&
                       (m_ddr_w_strb[4*g+:4] == 4'hF));
    end
  endgenerate
  assert property (@(posedge clk) disable iff (!rst_n) m_ddr_b_valid |-> owed != 8'd0);
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_LIST |-> owed == 8'd0);

  // beats with two destinations, and writes merged across map beats
  cover property (@(posedge clk) disable iff (!rst_n) emit && rem_next != 8'd0);
  cover property (@(posedge clk) disable iff (!rst_n) merge);
  cover property (@(posedge clk) disable iff (!rst_n) done && members != 5'd0);
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_FILL_REQ);

endmodule
