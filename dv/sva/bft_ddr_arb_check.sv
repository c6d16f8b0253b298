// DDR arbiter rules: AXI handshakes hold, W beats match the granted burst length
module bft_ddr_arb_check (
    input wire         clk,
    input wire         rst_n,
    input wire         arvalid,
    input wire         arready,
    input wire [ 51:0] ar_payload,
    input wire         awvalid,
    input wire         awready,
    input wire [ 51:0] aw_payload,
    input wire         wvalid,
    input wire         wready,
    input wire [288:0] w_payload,
    input wire         wlast,
    input wire         grant,
    input wire [  7:0] grant_len,
    input wire [  3:0] awid,
    input wire [  3:0] arid
);

  bft_hs_check #(
      .WIDTH(52)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .payload(ar_payload)
  );
  bft_hs_check #(
      .WIDTH(52)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .payload(aw_payload)
  );
  bft_hs_check #(
      .WIDTH(289)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .payload(w_payload)
  );

  // beat count of the burst in flight
  reg [7:0] len_reg;
  reg [7:0] beat_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 8'd0;
    end else begin
      if (grant) begin
        len_reg  <= grant_len;
        beat_reg <= 8'd0;
      end else if (wvalid && wready) begin
        beat_reg <= wlast ? 8'd0 : beat_reg + 8'd1;
      end
    end
  end

  a_wlast_at_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && wready |-> wlast == (beat_reg == len_reg));
  a_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      (awvalid |-> awid < 4'd4) and (arvalid |-> arid < 4'd4));

endmodule
