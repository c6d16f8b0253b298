// DDR arbiter: four client ports onto the AXI4 master m_axi, client i on AXI
// ID i, so each client sees its own reads and writes complete in order.
// Reads are granted round robin and their beats and write responses are
// routed back by ID. A write is granted only to a client that offers both its
// address and its first beat, and the beats of that burst go out before the
// next grant, so W order always follows AW order.
`include "bft_defs.vh"

module bft_ddr_arb (
    input wire clk,
    input wire rst_n,

    input  wire                       s0_ar_valid,
    output wire                       s0_ar_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] s0_ar_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] s0_ar_len,
    output wire                       s0_r_valid,
    input  wire                       s0_r_ready,
    output wire [`BFT_DDR_DATA_W-1:0] s0_r_data,
    output wire                       s0_r_last,
    output wire                       s0_r_err,
    input  wire                       s0_aw_valid,
    output wire                       s0_aw_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] s0_aw_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] s0_aw_len,
    input  wire                       s0_w_valid,
    output wire                       s0_w_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] s0_w_data,
    input  wire [`BFT_DDR_STRB_W-1:0] s0_w_strb,
    input  wire                       s0_w_last,
    output wire                       s0_b_valid,
    input  wire                       s0_b_ready,
    output wire                       s0_b_err,

    input  wire                       s1_ar_valid,
    output wire                       s1_ar_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] s1_ar_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] s1_ar_len,
    output wire                       s1_r_valid,
    input  wire                       s1_r_ready,
    output wire [`BFT_DDR_DATA_W-1:0] s1_r_data,
    output wire                       s1_r_last,
    output wire                       s1_r_err,
    input  wire                       s1_aw_valid,
    output wire                       s1_aw_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] s1_aw_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] s1_aw_len,
    input  wire                       s1_w_valid,
    output wire                       s1_w_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] s1_w_data,
    input  wire [`BFT_DDR_STRB_W-1:0] s1_w_strb,
    input  wire                       s1_w_last,
    output wire                       s1_b_valid,
    input  wire                       s1_b_ready,
    output wire                       s1_b_err,

    input  wire                       s2_ar_valid,
    output wire                       s2_ar_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] s2_ar_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] s2_ar_len,
    output wire                       s2_r_valid,
    input  wire                       s2_r_ready,
    output wire [`BFT_DDR_DATA_W-1:0] s2_r_data,
    output wire                       s2_r_last,
    output wire                       s2_r_err,
    input  wire                       s2_aw_valid,
    output wire                       s2_aw_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] s2_aw_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] s2_aw_len,
    input  wire                       s2_w_valid,
    output wire                       s2_w_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] s2_w_data,
    input  wire [`BFT_DDR_STRB_W-1:0] s2_w_strb,
    input  wire                       s2_w_last,
    output wire                       s2_b_valid,
    input  wire                       s2_b_ready,
    output wire                       s2_b_err,

    input  wire                       s3_ar_valid,
    output wire                       s3_ar_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] s3_ar_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] s3_ar_len,
    output wire                       s3_r_valid,
    input  wire                       s3_r_ready,
    output wire [`BFT_DDR_DATA_W-1:0] s3_r_data,
    output wire                       s3_r_last,
    output wire                       s3_r_err,
    input  wire                       s3_aw_valid,
    output wire                       s3_aw_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] s3_aw_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] s3_aw_len,
    input  wire                       s3_w_valid,
    output wire                       s3_w_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] s3_w_data,
    input  wire [`BFT_DDR_STRB_W-1:0] s3_w_strb,
    input  wire                       s3_w_last,
    output wire                       s3_b_valid,
    input  wire                       s3_b_ready,
    output wire                       s3_b_err,

    output reg  [  `BFT_AXI_ID_W-1:0] m_axi_awid,
    output reg  [`BFT_DDR_ADDR_W-1:0] m_axi_awaddr,
    output reg  [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output reg                        m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`BFT_DDR_DATA_W-1:0] m_axi_wdata,
    output wire [`BFT_DDR_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `BFT_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output reg  [  `BFT_AXI_ID_W-1:0] m_axi_arid,
    output reg  [`BFT_DDR_ADDR_W-1:0] m_axi_araddr,
    output reg  [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output reg                        m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `BFT_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`BFT_DDR_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready
);

  localparam NCL = 4;
  localparam AXI_SIZE_32B = 3'd5;
  localparam AXI_BURST_INCR = 2'b01;

  assign m_axi_awsize  = AXI_SIZE_32B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_arsize  = AXI_SIZE_32B;
  assign m_axi_arburst = AXI_BURST_INCR;

  // client bundles
  wire [NCL-1:0] ar_valid = {s3_ar_valid, s2_ar_valid, s1_ar_valid, s0_ar_valid};
  wire [NCL-1:0] aw_valid = {s3_aw_valid, s2_aw_valid, s1_aw_valid, s0_aw_valid};
  wire [NCL-1:0] w_valid = {s3_w_valid, s2_w_valid, s1_w_valid, s0_w_valid};
  wire [NCL-1:0] r_ready = {s3_r_ready, s2_r_ready, s1_r_ready, s0_r_ready};
  wire [NCL-1:0] b_ready = {s3_b_ready, s2_b_ready, s1_b_ready, s0_b_ready};

  // -------------------------------------------------------------------------
  // Read address
  // -------------------------------------------------------------------------
  wire [NCL-1:0] ar_grant;
  wire           ar_any;
  wire           ar_open = !m_axi_arvalid || m_axi_arready;

  bft_rr_arb #(
      .N(NCL)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_valid),
      .accept     (ar_open),
      .grant      (ar_grant),
      .grant_valid(ar_any)
  );

  wire [NCL-1:0] ar_take = ar_grant & {NCL{ar_open}};
  assign s0_ar_ready = ar_take[0];
  assign s1_ar_ready = ar_take[1];
  assign s2_ar_ready = ar_take[2];
  assign s3_ar_ready = ar_take[3];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (ar_open) begin
      m_axi_arvalid <= ar_any;
    end
  end

  always @(posedge clk) begin
    if (ar_open && ar_any) begin
      case (1'b1)
        ar_grant[1]: begin
          m_axi_arid   <= 4'd1;
          m_axi_araddr <= s1_ar_addr;
          m_axi_arlen  <= s1_ar_len;
        end
        ar_grant[2]: begin
          m_axi_arid   <= 4'd2;
          m_axi_araddr <= s2_ar_addr;
          m_axi_arlen  <= s2_ar_len;
        end
        ar_grant[3]: begin
          m_axi_arid   <= 4'd3;
          m_axi_araddr <= s3_ar_addr;
          m_axi_arlen  <= s3_ar_len;
        end
        default: begin
          m_axi_arid   <= 4'd0;
          m_axi_araddr <= s0_ar_addr;
          m_axi_arlen  <= s0_ar_len;
        end
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Read data and write responses, routed by ID
  // -------------------------------------------------------------------------
  // Only IDs 0 to 3 are issued, and SLVERR and DECERR both have bit 1 set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BFT_AXI_ID_W-1:0] r_id = m_axi_rid;
  wire [`BFT_AXI_ID_W-1:0] b_id = m_axi_bid;
  wire [1:0] r_resp = m_axi_rresp;
  wire [1:0] b_resp = m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] r_owner = r_id[1:0];
  wire [1:0] b_owner = b_id[1:0];
  wire r_err = r_resp[1];
  wire b_err = b_resp[1];

  assign m_axi_rready = r_ready[r_owner];
  assign s0_r_valid = m_axi_rvalid && r_owner == 2'd0;
  assign s1_r_valid = m_axi_rvalid && r_owner == 2'd1;
  assign s2_r_valid = m_axi_rvalid && r_owner == 2'd2;
  assign s3_r_valid = m_axi_rvalid && r_owner == 2'd3;
  assign s0_r_data = m_axi_rdata;
  assign s1_r_data = m_axi_rdata;
  assign s2_r_data = m_axi_rdata;
  assign s3_r_data = m_axi_rdata;
  assign s0_r_last = m_axi_rlast;
  assign s1_r_last = m_axi_rlast;
  assign s2_r_last = m_axi_rlast;
  assign s3_r_last = m_axi_rlast;
  assign s0_r_err = r_err;
  assign s1_r_err = r_err;
  assign s2_r_err = r_err;
  assign s3_r_err = r_err;

  assign m_axi_bready = b_ready[b_owner];
  assign s0_b_valid = m_axi_bvalid && b_owner == 2'd0;
  assign s1_b_valid = m_axi_bvalid && b_owner == 2'd1;
  assign s2_b_valid = m_axi_bvalid && b_owner == 2'd2;
  assign s3_b_valid = m_axi_bvalid && b_owner == 2'd3;
  assign s0_b_err = b_err;
  assign s1_b_err = b_err;
  assign s2_b_err = b_err;
  assign s3_b_err = b_err;

  // -------------------------------------------------------------------------
  // Write address and data
  // -------------------------------------------------------------------------
  reg            w_active_reg;
  reg  [    1:0] w_owner_reg;
  wire [NCL-1:0] aw_grant;
  wire           aw_any;
  wire           aw_open = !w_active_reg && (!m_axi_awvalid || m_axi_awready);

  // a client whose first beat is not ready would hold every other client's W
  bft_rr_arb #(
      .N(NCL)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (aw_valid & w_valid),
      .accept     (aw_open),
      .grant      (aw_grant),
      .grant_valid(aw_any)
  );

  wire [NCL-1:0] aw_take = aw_grant & {NCL{aw_open}};
  assign s0_aw_ready = aw_take[0];
  assign s1_aw_ready = aw_take[1];
  assign s2_aw_ready = aw_take[2];
  assign s3_aw_ready = aw_take[3];

  reg [1:0] aw_pick;
  always @(*) begin
    case (1'b1)
      aw_grant[1]: aw_pick = 2'd1;
      aw_grant[2]: aw_pick = 2'd2;
      aw_grant[3]: aw_pick = 2'd3;
      default: aw_pick = 2'd0;
    endcase
  end

  wire w_fire = m_axi_wvalid && m_axi_wready;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      w_active_reg  <= 1'b0;
      w_owner_reg   <= 2'd0;
    end else begin
      if (aw_open && aw_any) begin
        m_axi_awvalid <= 1'b1;
        w_active_reg  <= 1'b1;
        w_owner_reg   <= aw_pick;
      end else begin
        if (m_axi_awready) m_axi_awvalid <= 1'b0;
        if (w_fire && m_axi_wlast) w_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_open && aw_any) begin
      m_axi_awid <= {2'd0, aw_pick};
      case (aw_pick)
        2'd1: begin
          m_axi_awaddr <= s1_aw_addr;
          m_axi_awlen  <= s1_aw_len;
        end
        2'd2: begin
          m_axi_awaddr <= s2_aw_addr;
          m_axi_awlen  <= s2_aw_len;
        end
        2'd3: begin
          m_axi_awaddr <= s3_aw_addr;
          m_axi_awlen  <= s3_aw_len;
        end
        default: begin
          m_axi_awaddr <= s0_aw_addr;
          m_axi_awlen  <= s0_aw_len;
        end
      endcase
    end
  end

  // beats of the granted burst pass straight through
  reg                       w_sel_valid;
  reg [`BFT_DDR_DATA_W-1:0] w_sel_data;
  reg [`BFT_DDR_STRB_W-1:0] w_sel_strb;
  reg                       w_sel_last;
  always @(*) begin
    case (w_owner_reg)
      2'd1: begin
        w_sel_valid = s1_w_valid;
        w_sel_data  = s1_w_data;
        w_sel_strb  = s1_w_strb;
        w_sel_last  = s1_w_last;
      end
      2'd2: begin
        w_sel_valid = s2_w_valid;
        w_sel_data  = s2_w_data;
        w_sel_strb  = s2_w_strb;
        w_sel_last  = s2_w_last;
      end
      2'd3: begin
        w_sel_valid = s3_w_valid;
        w_sel_data  = s3_w_data;
        w_sel_strb  = s3_w_strb;
        w_sel_last  = s3_w_last;
      end
      default: begin
        w_sel_valid = s0_w_valid;
        w_sel_data  = s0_w_data;
        w_sel_strb  = s0_w_strb;
        w_sel_last  = s0_w_last;
      end
    endcase
  end

  assign m_axi_wvalid = w_active_reg && w_sel_valid;
  assign m_axi_wdata  = w_sel_data;
  assign m_axi_wstrb  = w_sel_strb;
  assign m_axi_wlast  = w_sel_last;
  assign s0_w_ready   = w_active_reg && w_owner_reg == 2'd0 && m_axi_wready;
  assign s1_w_ready   = w_active_reg && w_owner_reg == 2'd1 && m_axi_wready;
  assign s2_w_ready   = w_active_reg && w_owner_reg == 2'd2 && m_axi_wready;
  assign s3_w_ready   = w_active_reg && w_owner_reg == 2'd3 && m_axi_wready;

endmodule
