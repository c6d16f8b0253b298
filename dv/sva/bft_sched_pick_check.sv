// Channel pick of a die queue: only a decision that still holds is taken
module bft_sched_pick_check (
    input wire clk,
    input wire rst_n,
    input wire pick,
    input wire dec_ok
);

  a_pick_ok :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> dec_ok);

endmodule
