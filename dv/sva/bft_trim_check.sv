// Trim engine rules: range arguments, row-buffer bound, done pulses
module bft_trim_check #(
    parameter DEPTH = 16,
    parameter CNT_W = 5
) (
    input wire             clk,
    input wire             rst_n,
    input wire             trq_valid,
    input wire             trq_ready,
    input wire [     16:0] trq_count,
    input wire [CNT_W-1:0] buf_count,
    input wire [CNT_W-1:0] reserved,
    input wire             take,
    input wire             buf_ready,
    input wire             trim_mres_ready,
    input wire             trdone_valid,
    input wire             nsdone_valid,
    input wire             done_wait,
    input wire             ns_wait,
    input wire             issue_ns,
    input wire             fence_clear
);

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !trq_ready);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      trq_valid |-> (trq_count != 17'd0) && (trq_count <= 17'h10000));

  // rows held plus rows reserved by operations in flight never pass the depth
  a_row_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, buf_count} + {1'b0, reserved} <= DEPTH);
  a_row_push :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> buf_ready);
  a_row_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> reserved != {CNT_W{1'b0}});
  a_mres_ready :
  assert property (@(posedge clk) rst_n |-> trim_mres_ready);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) trdone_valid |=> !trdone_valid);
  a_done_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) trdone_valid |-> $past(done_wait));
  a_nsdone_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) nsdone_valid |=> !nsdone_valid);
  a_nsdone_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) nsdone_valid |-> $past(done_wait));
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(trdone_valid && nsdone_valid));

  // a namespace range issues nothing while its fence holds
  a_fence_holds :
  assert property (@(posedge clk) disable iff (!rst_n) issue_ns |-> !ns_wait);
  a_fence_waits :
  assert property (@(posedge clk) disable iff (!rst_n) ns_wait && !fence_clear |=> ns_wait);

endmodule
