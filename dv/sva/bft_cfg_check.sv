// Config unit rules: epoch and bank flips, translation latency, old-bank use,
// extent accounting, fills, snapshot, unmaps, loads, GC tuning and DIE_RETIRE
module bft_cfg_check #(
    parameter EPOCH_W = 8
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_cfg_ready,
    input wire               cfgrec_valid,
    input wire               cfgrec_ready,
    input wire               flip,
    input wire               replay_flip,
    input wire               cld_apply,
    input wire [EPOCH_W-1:0] cfg_epoch,
    input wire               cfg_bank,
    input wire               cfg_io_enable,
    input wire               xlat_valid,
    input wire               xlat_bank,
    input wire               xlat_rsp_valid,
    input wire               xlat_old_wait,
    input wire               build_valid,
    input wire               sync_pending,
    input wire               sync_valid,
    input wire [       11:0] free_count,
    input wire [     2047:0] free_map,
    input wire [       11:0] used_count,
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
    input wire               csnap_done,
    input wire               nsq_valid,
    input wire               nsq_ready,
    input wire [       20:0] nsq_count,
    input wire               nsq_fence,
    input wire               release_fire,
    input wire               release_pending,
    input wire               cld_valid,
    input wire               cld_ready,
    input wire               cld_done,
    input wire [        7:0] gc_low,
    input wire [        7:0] gc_high,
    input wire [        7:0] gc_reserve,
    input wire               ret_chk_valid,
    input wire               ret_chk_done,
    input wire               ret_commit,
    input wire               dret_valid,
    input wire               retire_flip,
    input wire               retire_busy
);

  wire rec_fire = cfgrec_valid && cfgrec_ready;

  // nothing is accepted while the unit is in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_cfg_ready);

  // a live flip comes only with a record accept; the epoch moves by one with
  // it and otherwise only by a replayed record or a snapshot load
  a_flip_record :
  assert property (@(posedge clk) disable iff (!rst_n) flip && !replay_flip |-> rec_fire);
  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip && !replay_flip |=> cfg_epoch == $past(cfg_epoch) + 1'b1);
  a_epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flip && !cld_apply |=> $stable(cfg_epoch));

  // the bank flips exactly at a flip
  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n) flip |=> cfg_bank != $past(cfg_bank));
  a_bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !flip |=> $stable(cfg_bank));

  // I/O, once enabled, stays enabled until reset
  a_io_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_io_enable |=> cfg_io_enable);

  // a translation answers exactly two cycles later
  a_xlat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) xlat_valid |-> ##2 xlat_rsp_valid);
  a_xlat_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) xlat_rsp_valid |-> $past(xlat_valid, 2));

  // the old bank may be used until the bank copy after the flip, which comes
  // two cycles after it unless the front end still holds an old-bank command
  a_old_bank_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xlat_valid && (xlat_bank != cfg_bank)) |-> sync_pending);
  a_old_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_pending && xlat_old_wait |=> sync_pending);

  // the inactive bank is rebuilt only once the previous flip is synchronised
  a_build_synced :
  assert property (@(posedge clk) disable iff (!rst_n) build_valid |-> !sync_pending);
  a_sync_late :
  assert property (@(posedge clk) disable iff (!rst_n) sync_valid |-> !$past(flip, 1));
  a_no_flip_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> !sync_pending);

  // extent accounting
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == $countones(free_map));
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_count <= 12'd2048);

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

  // a create or grow commits only once every fill it asked for is done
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

  // namespace unmaps: held pieces of 1 to 2^20 units, a release only of a
  // namespace flagged unmapping
  bft_hs_check #(
      .WIDTH(22)
  ) u_nsq_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (nsq_valid),
      .ready  (nsq_ready),
      .payload({nsq_fence, nsq_count})
  );
  a_nsq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      nsq_valid |-> (nsq_count != 21'd0) && (nsq_count <= 21'h100000));
  a_release_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) release_fire |-> release_pending);

  // loads: a handshake, then exactly one done pulse
  bft_hs_check #(
      .WIDTH(1)
  ) u_cld_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cld_valid),
      .ready  (cld_ready),
      .payload(1'b0)
  );
  reg cld_open_reg;
  always @(posedge clk) begin
    if (!rst_n) cld_open_reg <= 1'b0;
    else if (cld_valid && cld_ready) cld_open_reg <= 1'b1;
    else if (cld_done) cld_open_reg <= 1'b0;
  end
  a_cld_done :
  assert property (@(posedge clk) disable iff (!rst_n) cld_done |-> cld_open_reg);
  a_cld_one :
  assert property (@(posedge clk) disable iff (!rst_n) cld_ready |-> !cld_open_reg);

  // committed GC tuning always satisfies its checks
  a_gc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gc_reserve < gc_low) && (gc_low < gc_high));

  // DIE_RETIRE: one check at a time, answered before the next; the mask and the drain move
  // only in the cycle after the flip of a retire, and a drain starts only with a free slot
  reg chk_open_reg;
  always @(posedge clk) begin
    if (!rst_n) chk_open_reg <= 1'b0;
    else if (ret_chk_valid) chk_open_reg <= 1'b1;
    else if (ret_chk_done) chk_open_reg <= 1'b0;
  end

  a_ret_chk_one :
  assert property (@(posedge clk) disable iff (!rst_n) ret_chk_valid |-> !chk_open_reg);
  a_ret_chk_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ret_chk_valid |=> !ret_chk_valid);
  a_ret_commit_flip :
  assert property (@(posedge clk) disable iff (!rst_n) ret_commit |-> $past(retire_flip));
  a_ret_flip_commit :
  assert property (@(posedge clk) disable iff (!rst_n) retire_flip |=> ret_commit);
  a_dret_commit :
  assert property (@(posedge clk) disable iff (!rst_n) dret_valid |-> ret_commit);
  a_dret_slot :
  assert property (@(posedge clk) disable iff (!rst_n) dret_valid |-> retire_busy);

endmodule
