// Garbage collector rules: erase gate, victim bookkeeping, held requests, result bounds
module bft_gc_check (
    input wire       clk,
    input wire       rst_n,
    input wire       io_enable,
    input wire       vic_req_valid,
    input wire       vic_req_ready,
    input wire [21:0] vic_req_gain,
    input wire       gst_ready,
    input wire       gc_mres_ready,
    input wire       rfence_req,
    input wire       gbad_valid,
    input wire       gbad_done,
    input wire [9:0] gbad_sb,
    input wire       gce_valid,
    input wire       gce_pick,
    input wire [1:0] busy,
    input wire [9:0] sb0,
    input wire [9:0] sb1,
    input wire [1:0] zero,
    input wire [1:0] durable,
    input wire [6:0] lk_cnt0,
    input wire [6:0] lk_cnt1,
    input wire [9:0] rl_cnt0,
    input wire [9:0] rl_cnt1,
    input wire [1:0] lk_up,
    input wire [1:0] lk_down,
    input wire [1:0] rl_up,
    input wire [1:0] rl_down,
    input wire [6:0] sum_out0,
    input wire [6:0] sum_out1,
    input wire [1:0] sum_up,
    input wire [1:0] sum_down,
    input wire [1:0] net_fault
);

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !gst_ready && !gc_mres_ready);

  // results are never held back
  a_mres_ready :
  assert property (@(posedge clk) rst_n |-> gc_mres_ready);

  // no victim before REPLAY has rebuilt the counts
  a_req_after_io :
  assert property (@(posedge clk) disable iff (!rst_n) vic_req_valid && !$past(
      vic_req_valid
  ) |-> io_enable);

  // the gain asked of a victim holds until the request is taken
  a_req_gain_stable :
  assert property (@(posedge clk) disable iff (!rst_n) vic_req_valid && !vic_req_ready |=> $stable(
      vic_req_gain
  ));

  a_fence_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rfence_req |=> !rfence_req);

  // the bad-map request holds its superblock until the done pulse
  a_gbad_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      gbad_valid && !gbad_done |=> gbad_valid && $stable(
      gbad_sb
  ));

  // ordering rule 6 at the erase: empty, nothing in flight, journal durable
  a_gate_empty :
  assert property (@(posedge clk) disable iff (!rst_n) gce_valid |-> zero[gce_pick]);
  a_gate_lookups :
  assert property (@(posedge clk) disable iff (!rst_n)
      gce_valid |-> (gce_pick ? lk_cnt1 : lk_cnt0) == 7'd0);
  a_gate_relocations :
  assert property (@(posedge clk) disable iff (!rst_n)
      gce_valid |-> (gce_pick ? rl_cnt1 : rl_cnt0) == 10'd0);
  a_gate_durable :
  assert property (@(posedge clk) disable iff (!rst_n) gce_valid |-> durable[gce_pick]);

  // two contexts never hold one superblock
  a_distinct_victims :
  assert property (@(posedge clk) disable iff (!rst_n) (&busy) |-> sb0 != sb1);

  // no count goes below zero
  a_lk_floor0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lk_cnt0 == 7'd0) && !lk_up[0] |-> !lk_down[0]);
  a_lk_floor1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lk_cnt1 == 7'd0) && !lk_up[1] |-> !lk_down[1]);
  a_rl_floor0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rl_cnt0 == 10'd0) && !rl_up[0] |-> !rl_down[0]);
  a_rl_floor1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rl_cnt1 == 10'd0) && !rl_up[1] |-> !rl_down[1]);
  a_sum_floor0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sum_out0 == 7'd0) && !sum_up[0] |-> !sum_down[0]);
  a_sum_floor1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sum_out1 == 7'd0) && !sum_up[1] |-> !sum_down[1]);

  // A victim whose map scan is over, with every decrement of its relocations in the table and no
  // unit held by the host, is empty. A count left then belongs to no map entry.
  a_map_scan_empty :
  assert property (@(posedge clk) disable iff (!rst_n) net_fault == 2'b00);

endmodule

// Relocation engine rules: result-stage bound, handle list, slot table use
module bft_gc_reloc_check #(
    parameter LQ_DEPTH = 32
) (
    input wire        clk,
    input wire        rst_n,
    input wire [ 6:0] lk_out,
    input wire [ 5:0] lq_count,
    input wire        r1_live,
    input wire        lq_ready,
    input wire        free_push,
    input wire        free_ready,
    input wire        lost_push,
    input wire        lost_ready,
    input wire        gsinit_valid,
    input wire        gslot_take,
    input wire        slot_write,
    input wire [11:0] slot_write_id,
    input wire        slot_result,
    input wire [11:0] slot_result_id
);

  // lookups in flight and live units waiting never pass the queue depth
  a_lookup_bound :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, lk_out} + {2'd0, lq_count} <= LQ_DEPTH);
  a_live_push :
  assert property (@(posedge clk) disable iff (!rst_n) r1_live |-> lq_ready);
  a_free_push :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_ready);
  a_lost_push :
  assert property (@(posedge clk) disable iff (!rst_n) lost_push |-> lost_ready);
  // the slot table is written a cycle after the init, long before the flip result reads it
  a_slot_table_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_result && slot_write) |-> (slot_result_id != slot_write_id));
  // a slot is filled in a later cycle than it is taken
  a_slot_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) gsinit_valid |-> $past(
      gslot_take
  ) || $past(
      gsinit_valid
  ));

endmodule

// Scan engine rules: beat buffer room is reserved before a burst is asked for
module bft_gc_scan_check (
    input wire       clk,
    input wire       rst_n,
    input wire       r_valid,
    input wire       fifo_ready,
    input wire [7:0] reserved
);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> fifo_ready);
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= 8'd64);

endmodule
