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
  wire [N-1:0] pool = (|masked_request) ? masked_request : request;

  // prefix OR in log depth: bit i is set when any request at or below i is
  function [N-1:0] prefix_or;
    input [N-1:0] bits;
    integer span;
    begin
      prefix_or = bits;
      for (span = 1; span < N; span = span * 2) prefix_or = prefix_or | (prefix_or << span);
    end
  endfunction

  wire [N-1:0] above = prefix_or(pool) << 1;

  assign grant       = pool & ~above;
  assign grant_valid = |request;

  // mask keeps the requesters above the last winner
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (accept && grant_valid) begin
      mask_reg <= above;
    end
  end

endmodule
