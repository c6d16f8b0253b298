// Checker of the summary writer
`include "bft_defs.vh"

module bft_jrnl_sumw_check (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     req_valid,
    input wire                     req_ready,
    input wire                     done_valid,
    input wire                     jbad_valid,
    input wire [    `BFT_SB_W-1:0] jbad_sb,
    input wire                     jbad_done,
    input wire                     rd_valid,
    input wire                     rd_ready,
    input wire [   `BFT_PUA_W-1:0] rd_pua,
    input wire [`BFT_HANDLE_W-1:0] rd_ref,
    input wire [              5:0] reads,
    input wire                     jal_want,
    input wire                     jal_valid,
    input wire                     jal_ready,
    input wire [`BFT_HANDLE_W-1:0] jal_ref,
    input wire [              7:0] jal_id,
    input wire                     sset_valid,
    input wire                     sset_ready,
    input wire                     rec_valid,
    input wire                     rec_ready,
    input wire [   `BFT_REC_W-1:0] rec_data,
    input wire                     busy
);

  // one request at a time, one answer each
  reg open_reg;
  always @(posedge clk) begin
    if (!rst_n) open_reg <= 1'b0;
    else if (req_valid && req_ready) open_reg <= 1'b1;
    else if (done_valid) open_reg <= 1'b0;
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready |-> !busy && (!open_reg || done_valid));
  a_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> open_reg);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);

  // bad map request held until done and dropped after
  a_jbad_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jbad_valid && !jbad_done |=> jbad_valid && $stable(
      jbad_sb
  ));
  a_jbad_drop :
  assert property (@(posedge clk) disable iff (!rst_n) jbad_done |=> !jbad_valid);

  // reads, run units, the address set and the record hold until taken
  bft_hs_check #(
      .WIDTH(`BFT_PUA_W + `BFT_HANDLE_W)
  ) u_rd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rd_valid),
      .ready  (rd_ready),
      .payload({rd_pua, rd_ref})
  );
  bft_hs_check #(
      .WIDTH(`BFT_HANDLE_W + 8)
  ) u_jal_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (jal_valid),
      .ready  (jal_ready),
      .payload({jal_ref, jal_id})
  );
  bft_hs_check #(
      .WIDTH(`BFT_REC_W)
  ) u_rec_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rec_valid),
      .ready  (rec_ready),
      .payload(rec_data)
  );
  a_sset_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sset_valid && !sset_ready |=> sset_valid);

  // at most 32 reads in flight, run units only while the port is wanted and
  // with ids of the summary range, and every record a SUMMARY_SET
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= 6'd32);
  a_jal_owned :
  assert property (@(posedge clk) disable iff (!rst_n) jal_valid |-> jal_want && jal_id[7:6] == 2'b01);
  a_record_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> !rec_data[63] && rec_data[62:58] == `BFT_RT_SUMMARY_SET);

endmodule
