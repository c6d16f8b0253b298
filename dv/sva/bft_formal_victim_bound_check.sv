// Progress of a victim selection: every request taken is answered within the
// bound of the specification, and within the idle bound when nothing waits
module bft_formal_victim_bound_check #(
    parameter BOUND      = 80,
    parameter IDLE_BOUND = 16,
    parameter PRIO_EXTRA = 5
) (
    input wire clk,
    input wire rst_n,
    input wire vic_req_valid,
    input wire vic_req_ready,
    input wire vic_req_prio,
    input wire vic_req_named,
    input wire vic_rsp_valid,
    input wire index_idle,
    input wire table_busy,
    input wire table_issue,
    input wire closes_queued,
    input wire close_push
);

  wire req_fire = vic_req_valid && vic_req_ready;
  wire idle_now = index_idle && !table_busy && !table_issue && !closes_queued;

  reg waiting_reg;
  reg [7:0] count_reg;
  reg idle_start_reg;
  reg prio_reg;
  reg close_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= 1'b0;
      count_reg   <= 8'd0;
    end else if (req_fire) begin
      waiting_reg <= 1'b1;
      count_reg   <= 8'd1;
    end else if (vic_rsp_valid) begin
      waiting_reg <= 1'b0;
    end else if (waiting_reg && count_reg != 8'hFF) begin
      count_reg <= count_reg + 8'd1;
    end
    if (req_fire) begin
      idle_start_reg <= idle_now;
      prio_reg       <= vic_req_prio || vic_req_named;
      close_seen_reg <= close_push;
    end else if (close_push) begin
      close_seen_reg <= 1'b1;
    end
  end

  wire [7:0] idle_limit = IDLE_BOUND[7:0] + (prio_reg ? PRIO_EXTRA[7:0] : 8'd0);

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_reg |-> count_reg <= BOUND[7:0]);
  a_idle_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_reg && idle_start_reg && !close_seen_reg |-> count_reg <= idle_limit);
  a_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) vic_rsp_valid |-> waiting_reg);
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !waiting_reg || vic_rsp_valid);

endmodule
