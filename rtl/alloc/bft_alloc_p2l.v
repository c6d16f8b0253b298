// P2L logging: per open superblock beat assembly, single-beat DDR writes and their responses
`include "bft_defs.vh"

module bft_alloc_p2l (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       active,
    input  wire [               27:0] reg_p2l_base,
    output wire                       in_room,
    input  wire                       in_valid,
    input  wire [     `BFT_OSB_W-1:0] in_osb,
    input  wire                       in_copy,
    input  wire [               21:0] in_index,
    input  wire [               31:0] in_entry,
    input  wire                       in_beat_end,
    output wire [                7:0] osb_busy,
    output reg                        write_error,
    output wire                       m_ddr_ar_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_ddr_ar_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_ar_len,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_ddr_r_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_ddr_r_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BFT_DDR_DATA_W-1:0] m_ddr_r_data,
    input  wire                       m_ddr_r_last,
    input  wire                       m_ddr_r_err,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_ddr_aw_valid,
    input  wire                       m_ddr_aw_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                       m_ddr_w_valid,
    input  wire                       m_ddr_w_ready,
    output wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                       m_ddr_w_last,
    input  wire                       m_ddr_b_valid,
    input  wire                       m_ddr_b_err,
    output wire                       m_ddr_b_ready
);

  localparam OSBS = 8;
  localparam LANES = 8;
  localparam OUT_DEPTH = 4;
  localparam BEAT_W = 19;
  localparam OUT_W = `BFT_DDR_ADDR_W + `BFT_DDR_DATA_W + LANES + `BFT_OSB_W;
  localparam WAIT_DEPTH = 64;

  // assembly
  reg     [`BFT_DDR_DATA_W-1:0] acc_reg              [0:OSBS-1];
  reg     [          LANES-1:0] lanes_reg            [0:OSBS-1];

  wire    [                2:0] lane = in_index[2:0];
  reg     [`BFT_DDR_DATA_W-1:0] merged;

  integer                       lane_sel;
  always @(*) begin
    merged = acc_reg[in_osb];
    for (lane_sel = 0; lane_sel < LANES; lane_sel = lane_sel + 1) begin
      if (lane == lane_sel[2:0]) merged[lane_sel*32+:32] = in_entry;
    end
  end

  reg                           e1_valid_reg;
  reg     [     `BFT_OSB_W-1:0] e1_osb_reg;
  reg                           e1_copy_reg;
  reg     [         BEAT_W-1:0] e1_beat_reg;
  reg     [`BFT_DDR_DATA_W-1:0] e1_data_reg;
  reg     [          LANES-1:0] e1_lanes_reg;


  integer                       osb;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (osb = 0; osb < OSBS; osb = osb + 1) lanes_reg[osb] <= {LANES{1'b0}};
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= in_valid && in_beat_end;
      if (in_valid) begin
        if (in_beat_end) lanes_reg[in_osb] <= {LANES{1'b0}};
        else lanes_reg[in_osb] <= lanes_reg[in_osb] | (8'd1 << lane);
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) acc_reg[in_osb][lane*32+:32] <= in_entry;
    if (in_valid && in_beat_end) begin
      e1_osb_reg   <= in_osb;
      e1_copy_reg  <= in_copy;
      e1_beat_reg  <= in_index[21:3];
      e1_data_reg  <= merged;
      e1_lanes_reg <= lanes_reg[in_osb] | (8'd1 << lane);
    end
  end

  // Each context owns two 16 MiB areas, so the beat offset is a plain
  // concatenation and only the base needs an add.
  wire [`BFT_DDR_ADDR_W-1:0] e1_addr = {reg_p2l_base, 12'h000} +
      {12'd0, e1_osb_reg, e1_copy_reg, e1_beat_reg, 5'd0};

  wire [OUT_W-1:0] out_head;
  wire out_valid;
  wire [2:0] out_count;
  wire out_push_ready;
  reg aw_done_reg;
  reg w_done_reg;
  wire aw_fire = m_ddr_aw_valid && m_ddr_aw_ready;
  wire w_fire = m_ddr_w_valid && m_ddr_w_ready;
  wire out_pop = (aw_done_reg || aw_fire) && (w_done_reg || w_fire);
  wire wait_room;

  bft_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(e1_valid_reg),
      .s_ready(out_push_ready),
      .s_data ({e1_addr, e1_data_reg, e1_lanes_reg, e1_osb_reg}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data (out_head),
      .count  (out_count)
  );

  assign in_room = active && (out_count < OUT_DEPTH - 2);

  // the beat is offered with its address, as the DDR arbiter grants whole
  // bursts, and either may be taken first
  always @(posedge clk) begin
    if (!rst_n || out_pop) begin
      aw_done_reg <= 1'b0;
      w_done_reg  <= 1'b0;
    end else begin
      if (aw_fire) aw_done_reg <= 1'b1;
      if (w_fire) w_done_reg <= 1'b1;
    end
  end

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_strb
      assign m_ddr_w_strb[lane_index*4+:4] = {4{out_head[`BFT_OSB_W+lane_index]}};
    end
  endgenerate

  wire [`BFT_OSB_W-1:0] out_osb = out_head[`BFT_OSB_W-1:0];

  assign m_ddr_aw_valid = out_valid && !aw_done_reg && active && wait_room;
  assign m_ddr_aw_addr  = out_head[OUT_W-1-:`BFT_DDR_ADDR_W];
  assign m_ddr_aw_len   = {`BFT_DDR_LEN_W{1'b0}};
  assign m_ddr_w_valid  = out_valid && !w_done_reg && active && wait_room;
  assign m_ddr_w_data   = out_head[LANES+`BFT_OSB_W+:`BFT_DDR_DATA_W];
  assign m_ddr_w_last   = 1'b1;
  assign m_ddr_b_ready  = rst_n && active;

  // Responses come back in order, so a queue of contexts tells whose write
  // each one ends. It holds enough writes to cover a 220-cycle DDR latency. A summary starts only when its context has none left.
  wire [`BFT_OSB_W-1:0] wait_head;
  wire wait_valid;
  wire [6:0] wait_count;
  wire wait_push_ready;
  wire b_fire = m_ddr_b_valid && active;

  bft_fifo #(
      .WIDTH(`BFT_OSB_W),
      .DEPTH(WAIT_DEPTH)
  ) u_wait_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_pop),
      .s_ready(wait_push_ready),
      .s_data (out_osb),
      .m_valid(wait_valid),
      .m_ready(b_fire),
      .m_data (wait_head),
      .count  (wait_count)
  );

  assign wait_room = (wait_count < WAIT_DEPTH - 1);

  reg [6:0] pend_reg[0:OSBS-1];
  wire [OSBS-1:0] pend_up = e1_valid_reg ? (8'd1 << e1_osb_reg) : 8'd0;
  wire [OSBS-1:0] pend_down = (b_fire && wait_valid) ? (8'd1 << wait_head) : 8'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (osb = 0; osb < OSBS; osb = osb + 1) pend_reg[osb] <= 7'd0;
      write_error <= 1'b0;
    end else begin
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        if (pend_up[osb] && !pend_down[osb]) pend_reg[osb] <= pend_reg[osb] + 1'b1;
        else if (!pend_up[osb] && pend_down[osb]) pend_reg[osb] <= pend_reg[osb] - 1'b1;
      end
      write_error <= b_fire && m_ddr_b_err;
    end
  end

  genvar busy_index;
  generate
    for (busy_index = 0; busy_index < OSBS; busy_index = busy_index + 1) begin : g_busy
      assign osb_busy[busy_index] = (pend_reg[busy_index] != 7'd0) ||
          (in_valid && (in_osb == busy_index)) || (e1_valid_reg && (e1_osb_reg == busy_index));
    end
  endgenerate
  assign m_ddr_ar_valid = 1'b0;
  assign m_ddr_ar_addr  = {`BFT_DDR_ADDR_W{1'b0}};
  assign m_ddr_ar_len   = {`BFT_DDR_LEN_W{1'b0}};
  assign m_ddr_r_ready  = rst_n;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, out_push_ready, wait_push_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
