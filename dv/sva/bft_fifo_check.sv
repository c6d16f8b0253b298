// FIFO invariants: no push when full, no pop when empty, count within depth
module bft_fifo_check #(
    parameter DEPTH = 4,
    parameter COUNT_W = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_valid,
    input wire               s_ready,
    input wire               m_valid,
    input wire               m_ready,
    input wire [COUNT_W-1:0] count
);

  a_count_bound: assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_full_ready: assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !s_ready);
  a_empty_valid: assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !m_valid);
  a_count_step: assert property (@(posedge clk) disable iff (!rst_n)
      (s_valid && s_ready && !(m_valid && m_ready)) |=> count == $past(count) + 1);

endmodule
