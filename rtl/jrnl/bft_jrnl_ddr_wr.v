// Journal DDR write share: the journal, the checkpoint, the fill engine and the P2L rebuild in that
// priority. The
// sources send W beats only after their address was taken, but bft_ddr_arb takes an address only
// together with its first beat, so addresses are taken here into a two-entry queue and leave from
// it. W beats and B responses follow address order, which two owner queues record.
`include "bft_defs.vh"

module bft_jrnl_ddr_wr (
    input  wire                       clk,
    input  wire                       rst_n,

    // journal units
    input  wire                       col_aw_valid,
    output wire                       col_aw_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] col_aw_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] col_aw_len,
    input  wire                       col_w_valid,
    output wire                       col_w_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] col_w_data,
    input  wire [`BFT_DDR_STRB_W-1:0] col_w_strb,
    input  wire                       col_w_last,
    output wire                       col_b_valid,
    input  wire                       col_b_ready,

    // checkpoint
    input  wire                       ck_aw_valid,
    output wire                       ck_aw_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] ck_aw_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] ck_aw_len,
    input  wire                       ck_w_valid,
    output wire                       ck_w_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] ck_w_data,
    input  wire [`BFT_DDR_STRB_W-1:0] ck_w_strb,
    input  wire                       ck_w_last,
    output wire                       ck_b_valid,

    // fill engine
    input  wire                       fill_aw_valid,
    output wire                       fill_aw_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] fill_aw_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] fill_aw_len,
    input  wire                       fill_w_valid,
    output wire                       fill_w_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] fill_w_data,
    input  wire [`BFT_DDR_STRB_W-1:0] fill_w_strb,
    input  wire                       fill_w_last,
    output wire                       fill_b_valid,

    // P2L rebuild of REPLAY
    input  wire                       p2l_aw_valid,
    output wire                       p2l_aw_ready,
    input  wire [`BFT_DDR_ADDR_W-1:0] p2l_aw_addr,
    input  wire [ `BFT_DDR_LEN_W-1:0] p2l_aw_len,
    input  wire                       p2l_w_valid,
    output wire                       p2l_w_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] p2l_w_data,
    input  wire [`BFT_DDR_STRB_W-1:0] p2l_w_strb,
    input  wire                       p2l_w_last,
    output wire                       p2l_b_valid,

    // DDR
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
    output wire                       m_ddr_b_ready
);

  localparam ORDER_DEPTH = 32;
  localparam [1:0] OWN_COL = 2'd0;
  localparam [1:0] OWN_CK = 2'd1;
  localparam [1:0] OWN_FILL = 2'd2;
  localparam [1:0] OWN_P2L = 2'd3;

  wire [1:0] aw_owner = col_aw_valid ? OWN_COL : ck_aw_valid ? OWN_CK :
                        fill_aw_valid ? OWN_FILL : OWN_P2L;
  wire       w_order_room;
  wire       b_order_room;
  wire       aw_room;
  wire       order_room = w_order_room && b_order_room && aw_room;
  reg        owner_aw_valid;
  always @(*) begin
    case (aw_owner)
      OWN_COL:  owner_aw_valid = col_aw_valid;
      OWN_CK:   owner_aw_valid = ck_aw_valid;
      OWN_FILL: owner_aw_valid = fill_aw_valid;
      default:  owner_aw_valid = p2l_aw_valid;
    endcase
  end
  wire       share_aw_valid = order_room && owner_aw_valid;
  wire       share_aw_fire = share_aw_valid;
  wire       w_head_valid;
  wire [1:0] w_head_owner;
  wire       b_head_valid;
  wire [1:0] b_head_owner;
  reg        head_w_valid;
  reg        head_w_last;
  always @(*) begin
    case (w_head_owner)
      OWN_COL: begin
        head_w_valid = col_w_valid;
        head_w_last  = col_w_last;
      end
      OWN_CK: begin
        head_w_valid = ck_w_valid;
        head_w_last  = ck_w_last;
      end
      OWN_FILL: begin
        head_w_valid = fill_w_valid;
        head_w_last  = fill_w_last;
      end
      default: begin
        head_w_valid = p2l_w_valid;
        head_w_last  = p2l_w_last;
      end
    endcase
  end
  wire       share_w_valid = w_head_valid && head_w_valid;
  wire       share_w_end = share_w_valid && m_ddr_w_ready && head_w_last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] w_order_count;
  wire [5:0] b_order_count;
  wire       b_head_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH)
  ) u_w_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(share_aw_fire),
      .s_ready(w_order_room),
      .s_data (aw_owner),
      .m_valid(w_head_valid),
      .m_ready(share_w_end),
      .m_data (w_head_owner),
      .count  (w_order_count)
  );

  bft_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH)
  ) u_b_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(share_aw_fire),
      .s_ready(b_order_room),
      .s_data (aw_owner),
      .m_valid(b_head_valid),
      .m_ready(m_ddr_b_valid),
      .m_data (b_head_owner),
      .count  (b_order_count)
  );

  assign b_head_unused = b_head_valid;

  reg [`BFT_DDR_ADDR_W-1:0] share_aw_addr;
  reg [ `BFT_DDR_LEN_W-1:0] share_aw_len;
  always @(*) begin
    case (aw_owner)
      OWN_COL: begin
        share_aw_addr = col_aw_addr;
        share_aw_len  = col_aw_len;
      end
      OWN_CK: begin
        share_aw_addr = ck_aw_addr;
        share_aw_len  = ck_aw_len;
      end
      OWN_FILL: begin
        share_aw_addr = fill_aw_addr;
        share_aw_len  = fill_aw_len;
      end
      default: begin
        share_aw_addr = p2l_aw_addr;
        share_aw_len  = p2l_aw_len;
      end
    endcase
  end

  reg [`BFT_DDR_DATA_W-1:0] share_w_data;
  reg [`BFT_DDR_STRB_W-1:0] share_w_strb;
  always @(*) begin
    case (w_head_owner)
      OWN_COL: begin
        share_w_data = col_w_data;
        share_w_strb = col_w_strb;
      end
      OWN_CK: begin
        share_w_data = ck_w_data;
        share_w_strb = ck_w_strb;
      end
      OWN_FILL: begin
        share_w_data = fill_w_data;
        share_w_strb = fill_w_strb;
      end
      default: begin
        share_w_data = p2l_w_data;
        share_w_strb = p2l_w_strb;
      end
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] aw_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(`BFT_DDR_ADDR_W + `BFT_DDR_LEN_W),
      .DEPTH(2)
  ) u_aw_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(share_aw_fire),
      .s_ready(aw_room),
      .s_data ({share_aw_addr, share_aw_len}),
      .m_valid(m_ddr_aw_valid),
      .m_ready(m_ddr_aw_ready),
      .m_data ({m_ddr_aw_addr, m_ddr_aw_len}),
      .count  (aw_queue_count)
  );

  assign m_ddr_w_valid = share_w_valid;
  assign m_ddr_w_data  = share_w_data;
  assign m_ddr_w_strb  = share_w_strb;
  assign m_ddr_w_last  = head_w_last;
  assign m_ddr_b_ready = col_b_ready;

  wire aw_grant = order_room;
  wire w_grant = m_ddr_w_ready && w_head_valid;
  assign col_aw_ready  = aw_grant && (aw_owner == OWN_COL);
  assign ck_aw_ready   = aw_grant && (aw_owner == OWN_CK);
  assign fill_aw_ready = aw_grant && (aw_owner == OWN_FILL);
  assign p2l_aw_ready  = aw_grant && (aw_owner == OWN_P2L);
  assign col_w_ready   = w_grant && (w_head_owner == OWN_COL);
  assign ck_w_ready    = w_grant && (w_head_owner == OWN_CK);
  assign fill_w_ready  = w_grant && (w_head_owner == OWN_FILL);
  assign p2l_w_ready   = w_grant && (w_head_owner == OWN_P2L);
  assign col_b_valid   = m_ddr_b_valid && (b_head_owner == OWN_COL);
  assign ck_b_valid    = m_ddr_b_valid && (b_head_owner == OWN_CK);
  assign fill_b_valid  = m_ddr_b_valid && (b_head_owner == OWN_FILL);
  assign p2l_b_valid   = m_ddr_b_valid && (b_head_owner == OWN_P2L);

endmodule
