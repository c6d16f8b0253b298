// Register block rules: APB response, interrupt line, debug pulses
module bft_csr_check #(
    parameter IRQS = 8
) (
    input wire            clk,
    input wire            rst_n,
    input wire            psel,
    input wire            penable,
    input wire            pready,
    input wire            pslverr,
    input wire            irq,
    input wire [IRQS-1:0] irq_status,
    input wire [IRQS-1:0] irq_mask,
    input wire            dbg_sbt_valid,
    input wire            sbt_busy,
    input wire            bad_wr_valid,
    input wire            clean_busy,
    input wire            csr_map_valid,
    input wire            cfgc_ready
);

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);
  a_pready_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> pready);
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_mask));
  a_sbt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_sbt_valid |=> !dbg_sbt_valid);
  a_sbt_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_sbt_valid |-> sbt_busy);
  a_bad_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bad_wr_valid |=> !bad_wr_valid);
  a_clean_busy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_map_valid |-> clean_busy);
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !cfgc_ready);

endmodule
