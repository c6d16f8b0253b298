// Two-way weighted arbiter: side A gets weight_a grants to each grant of side B
module bft_wrr_arb #(
    parameter WEIGHT_W = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [WEIGHT_W-1:0] weight_a,
    input  wire                request_a,
    input  wire                request_b,
    input  wire                accept,
    output wire                grant_a,
    output wire                grant_b
);

  reg [WEIGHT_W-1:0] credit_reg;

  wire a_turn = (credit_reg != {WEIGHT_W{1'b0}}) || !request_b;

  assign grant_a = request_a && (a_turn || !request_b);
  assign grant_b = request_b && !grant_a;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {WEIGHT_W{1'b0}};
    end else if (accept) begin
      if (grant_b) credit_reg <= weight_a;
      else if (grant_a && credit_reg != {WEIGHT_W{1'b0}}) credit_reg <= credit_reg - 1'b1;
    end
  end

endmodule
