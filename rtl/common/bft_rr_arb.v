// Round-robin arbiter: one-hot grant, pointer moves past the winner on accept
module bft_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         accept,
    output wire [N-1:0] grant,
    output wire         grant_valid
);

  reg  [N-1:0] mask_reg;
  wire [N-1:0] masked_request = request & mask_reg;
  wire [N-1:0] masked_grant = masked_request & (~masked_request + 1'b1);
  wire [N-1:0] plain_grant = request & (~request + 1'b1);

  assign grant       = (|masked_request) ? masked_grant : plain_grant;
  assign grant_valid = |request;

  // mask keeps the requesters above the last winner
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (accept && grant_valid) begin
      mask_reg <= ~((grant << 1) - 1'b1) & ~grant;
    end
  end

endmodule
