// Valid/ready handshake rules: valid holds with stable payload until accepted
module bft_hs_check #(
    parameter WIDTH = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             valid,
    input wire             ready,
    input wire [WIDTH-1:0] payload
);

  property p_valid_holds;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_payload_stable;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload);
  endproperty

  property p_no_x;
    @(posedge clk) disable iff (!rst_n) !$isunknown(valid);
  endproperty

  a_valid_holds: assert property (p_valid_holds);
  a_payload_stable: assert property (p_payload_stable);
  a_no_x: assert property (p_no_x);

endmodule
