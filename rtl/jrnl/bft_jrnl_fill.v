// UNMAPPED fill of a run of 4 KiB DDR pages
//
// One request names a first page and a page count. We write every page with
// all ones as four 32-beat (1 KiB) bursts and pulse done once the last write
// response is back. We send the next address only once the data of the last
// burst is out, so a journal burst waits behind at most 32 fill beats and the
// journal keeps its full record rate during a long fill. The format uses it for the
// checkpoint index and directory, and bft_cfg's map page fills use it for
// the map region.
`include "bft_defs.vh"

module bft_jrnl_fill (
    input wire clk,
    input wire rst_n,

    input  wire        req_valid,
    output wire        req_ready,
    input  wire [27:0] req_page,
    input  wire [11:0] req_count,
    output reg         done,

    // DDR writes
    output wire                       m_ddr_aw_valid,
    input  wire                       m_ddr_aw_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                       m_ddr_w_valid,
    input  wire                       m_ddr_w_ready,
    output wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                       m_ddr_w_last,
    input  wire                       m_ddr_b_valid
);

  // bursts are counted, four to a page
  reg        busy_reg;
  reg [13:0] total_reg;
  reg [13:0] aw_sent_reg;
  reg [13:0] w_sent_reg;
  reg [13:0] b_seen_reg;
  reg [ 4:0] beat_reg;
  reg [27:0] page_reg;
  reg [ 1:0] quarter_reg;

  assign req_ready      = rst_n && !busy_reg;

  assign m_ddr_aw_valid = busy_reg && (aw_sent_reg != total_reg) && (aw_sent_reg == w_sent_reg);
  assign m_ddr_aw_addr  = {page_reg, quarter_reg, 10'd0};
  assign m_ddr_aw_len   = 8'd31;
  assign m_ddr_w_valid  = busy_reg && (w_sent_reg != aw_sent_reg);
  assign m_ddr_w_data   = {`BFT_DDR_DATA_W{1'b1}};
  assign m_ddr_w_strb   = {`BFT_DDR_STRB_W{1'b1}};
  assign m_ddr_w_last   = (beat_reg == 5'd31);

  wire aw_fire = m_ddr_aw_valid && m_ddr_aw_ready;
  wire w_fire = m_ddr_w_valid && m_ddr_w_ready;
  wire all_back = (aw_sent_reg == total_reg) && (b_seen_reg == total_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= 1'b0;
      total_reg   <= 14'd0;
      aw_sent_reg <= 14'd0;
      w_sent_reg  <= 14'd0;
      b_seen_reg  <= 14'd0;
      beat_reg    <= 5'd0;
      page_reg    <= 28'd0;
      quarter_reg <= 2'd0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      if (req_valid && req_ready) begin
        busy_reg    <= 1'b1;
        total_reg   <= {req_count, 2'b00};
        aw_sent_reg <= 14'd0;
        w_sent_reg  <= 14'd0;
        b_seen_reg  <= 14'd0;
        beat_reg    <= 5'd0;
        page_reg    <= req_page;
        quarter_reg <= 2'd0;
      end else if (busy_reg) begin
        if (aw_fire) begin
          aw_sent_reg <= aw_sent_reg + 14'd1;
          quarter_reg <= quarter_reg + 2'd1;
          if (quarter_reg == 2'd3) page_reg <= page_reg + 28'd1;
        end
        if (w_fire) begin
          beat_reg <= beat_reg + 5'd1;
          if (m_ddr_w_last) w_sent_reg <= w_sent_reg + 14'd1;
        end
        if (m_ddr_b_valid) b_seen_reg <= b_seen_reg + 14'd1;
        if (all_back) begin
          busy_reg <= 1'b0;
          done     <= 1'b1;
        end
      end
    end
  end

endmodule
