// Config unit rules: epoch and bank flips, translation latency, old-bank use, fills, snapshot
module bft_cfg_check #(
    parameter EPOCH_W = 8
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_cfg_ready,
    input wire               cfgrec_valid,
    input wire               cfgrec_ready,
    input wire [EPOCH_W-1:0] cfg_epoch,
    input wire               cfg_bank,
    input wire               cfg_io_enable,
    input wire               xlat_valid,
    input wire               xlat_bank,
    input wire               xlat_rsp_valid,
    input wire               build_valid,
    input wire               sync_pending,
    input wire               sync_valid,
    input wire [       11:0] free_count,
    input wire [       11:0] used_count,
    input wire [       11:0] alloc_taken,
    input wire               xfill_valid,
    input wire               xfill_ready,
    input wire [       10:0] xfill_extent,
    input wire [       10:0] xfill_first,
    input wire [       10:0] xfill_end,
    input wire               xfill_done,
    input wire               create_commit,
    input wire               clean_idle,
    input wire               csnap_valid,
    input wire [       11:0] csnap_addr,
    input wire               csnap_done
);

  wire rec_fire = cfgrec_valid && cfgrec_ready;

  // nothing is accepted while the unit is in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_cfg_ready);

  // epoch moves by one, only with a record accept, and never backwards
  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |=> cfg_epoch == $past(
      cfg_epoch
  ) + 1'b1);
  a_epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_fire |=> $stable(cfg_epoch));

  // the bank flips exactly when a record is accepted
  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |=> cfg_bank != $past(cfg_bank));
  a_bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_fire |=> $stable(cfg_bank));

  // I/O, once enabled, stays enabled until reset
  a_io_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_io_enable |=> cfg_io_enable);

  // a translation answers exactly two cycles later
  a_xlat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) xlat_valid |-> ##2 xlat_rsp_valid);
  a_xlat_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) xlat_rsp_valid |-> $past(xlat_valid, 2));

  // the old bank may be used for two cycles after a flip, no later
  a_old_bank_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xlat_valid && (xlat_bank != cfg_bank)) |-> ($past(
      rec_fire, 1
  ) || $past(
      rec_fire, 2
  )));

  // the inactive bank is rebuilt only once the previous flip is synchronised
  a_build_synced :
  assert property (@(posedge clk) disable iff (!rst_n) build_valid |-> !sync_pending);
  a_sync_late :
  assert property (@(posedge clk) disable iff (!rst_n) sync_valid |-> !$past(rec_fire, 1));
  a_no_flip_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> !sync_pending);

  // extent accounting
  a_extent_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count + used_count + alloc_taken == 12'd2048);

  // fills: a valid/ready request of a non-empty page range inside one extent,
  // one at a time, and one done for each
  bft_hs_check #(
      .WIDTH(33)
  ) u_xfill_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (xfill_valid),
      .ready  (xfill_ready),
      .payload({xfill_extent, xfill_first, xfill_end})
  );

  reg fill_open_reg;
  always @(posedge clk) begin
    if (!rst_n) fill_open_reg <= 1'b0;
    else if (xfill_valid && xfill_ready) fill_open_reg <= 1'b1;
    else if (xfill_done) fill_open_reg <= 1'b0;
  end

  a_xfill_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      xfill_valid |-> xfill_first < xfill_end && xfill_end <= 11'd1024);
  a_xfill_one :
  assert property (@(posedge clk) disable iff (!rst_n) xfill_valid |-> !fill_open_reg);
  a_xfill_done :
  assert property (@(posedge clk) disable iff (!rst_n) xfill_done |-> fill_open_reg);

  // a create commits only once every fill it asked for is done
  a_create_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      create_commit |-> clean_idle && !fill_open_reg);

  // snapshot: the requester holds the address until the answer and drops
  // valid after it; each valid period has exactly one one-cycle answer
  a_csnap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      csnap_valid && !csnap_done |=> csnap_valid && $stable(
      csnap_addr
  ));
  a_csnap_drop :
  assert property (@(posedge clk) disable iff (!rst_n) csnap_done |=> !csnap_valid);
  a_csnap_asked :
  assert property (@(posedge clk) disable iff (!rst_n) csnap_done |-> csnap_valid);
  a_csnap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csnap_done |=> !csnap_done);

  reg csnap_answered_reg;
  always @(posedge clk) begin
    if (!rst_n || !csnap_valid) csnap_answered_reg <= 1'b0;
    else if (csnap_done) csnap_answered_reg <= 1'b1;
  end
  a_csnap_once :
  assert property (@(posedge clk) disable iff (!rst_n) csnap_done |-> !csnap_answered_reg);

endmodule
