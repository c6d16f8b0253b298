// Port rules of the whole block in reset
module bft_top_check (
    input wire clk,
    input wire rst_n,
    input wire m_axi_rready,
    input wire m_axi_bready
);

  // The DDR controller may present any ID while we are in reset, and every ID must find its
  // response ready low.
  a_axi_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_rready && !m_axi_bready);

endmodule
