// Pass entry between select and row read: the entry holds its pass until the
// row read takes it, and the line engine never takes the entry's row
`include "bft_mapc_defs.vh"

module bft_mapc_pass_check (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        pe_valid,
    input wire [`BFT_MAPC_AROW_W-1:0] pe_arow,
    input wire                        p_valid,
    input wire                        p_ready,
    input wire                        d_valid,
    input wire                        d_ready,
    input wire                        lw_grant,
    input wire [`BFT_MAPC_AROW_W-1:0] lw_arow,
    input wire                        la_grant,
    input wire [`BFT_MAPC_AROW_W-1:0] la_arow
);

  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) p_ready == !pe_valid);

  a_entry_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pe_valid |-> d_valid);

  a_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n) pe_valid && !d_ready |=> pe_valid && $stable(
      pe_arow
  ));

  a_entry_fills_on_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pe_valid && p_valid && !d_ready |=> pe_valid);

  a_lw_not_entry_row :
  assert property (@(posedge clk) disable iff (!rst_n) lw_grant |-> !(pe_valid && pe_arow == lw_arow));

  a_la_not_entry_row :
  assert property (@(posedge clk) disable iff (!rst_n) la_grant |-> !(pe_valid && pe_arow == la_arow));

  c_entry_used :
  cover property (@(posedge clk) disable iff (!rst_n) pe_valid && d_ready);

endmodule
