// Line engine rules: one access per data bank a cycle, and engine rows that no pass or buffer entry holds
module bft_mapc_line_check (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] s3_bank,
    input wire       s3_rd_array,
    input wire       drain_valid,
    input wire [2:0] drain_bank,
    input wire       lw_grant,
    input wire [2:0] lw_bank,
    input wire       lw_busy,
    input wire       la_grant,
    input wire [2:0] la_bank,
    input wire       la_busy,
    input wire       lf_grant,
    input wire [1:0] lf_bank,
    input wire       mb_we,
    input wire [1:0] mb_bank
);

  a_lw_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) lw_grant |-> !lw_busy);

  a_la_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) la_grant |-> !la_busy);

  a_lw_bank_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      lw_grant |-> !(s3_rd_array && s3_bank == lw_bank) && !(drain_valid && drain_bank == lw_bank));

  a_la_bank_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      la_grant |-> !(s3_rd_array && s3_bank == la_bank) && !(drain_valid && drain_bank == la_bank) &&
      !(lw_grant && lw_bank == la_bank));

  a_drain_bank_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && s3_rd_array |-> drain_bank != s3_bank);

  a_lf_bank_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      lf_grant |-> !(mb_we && mb_bank == lf_bank));

endmodule
