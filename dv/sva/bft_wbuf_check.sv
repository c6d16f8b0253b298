// Write-buffer slot invariants: single hand-out, GC share, live flips, drops and results, counts
module bft_wbuf_check (
    input wire        clk,
    input wire        rst_n,
    input wire        wslot_valid,
    input wire        wslot_ready,
    input wire [11:0] wslot_id,
    input wire        gslot_valid,
    input wire        gslot_ready,
    input wire [11:0] gslot_id,
    input wire        gsinit_valid,
    input wire        gsinit_ready,
    input wire [11:0] gsinit_slot,
    input wire        flip_valid,
    input wire        flip_ready,
    input wire [11:0] flip_slot,
    input wire        mres_valid,
    input wire [ 2:0] mres_client,
    input wire [ 3:0] mres_op,
    input wire [31:0] mres_new,
    input wire [23:0] mres_ctx,
    input wire        wbuf_mres_ready,
    input wire        tdrop_valid,
    input wire        tdrop_ready,
    input wire [11:0] tdrop_slot,
    input wire [ 3:0] wbuf_gen_busy,
    input wire [12:0] wbuf_live_count,
    input wire        free_valid,
    input wire [11:0] free_slot,
    input wire        wcnt_valid,
    input wire [ 2:0] wcnt_op,
    input wire        hq_push,
    input wire        hq_push_ready,
    input wire        wa_push,
    input wire        wa_push_ready,
    input wire        gq_push,
    input wire        gq_push_ready
);

  localparam MCL_HOST = 3'd0;
  localparam MCL_WBUF = 3'd1;
  localparam MOP_UPDATE = 4'd1;
  localparam MOP_CAS = 4'd2;
  localparam MOP_GC_CAS = 4'd10;
  localparam GC_FIRST = 12'd3840;

  // live: handed out until its CAS result; held: handed out until it is back on the free list
  bit [4095:0] live;
  bit [4095:0] held;
  int unsigned live_total;

  wire take = wslot_valid && wslot_ready;
  wire gtake = gslot_valid && gslot_ready;
  wire ginit = gsinit_valid && gsinit_ready;
  wire mres_take = mres_valid && wbuf_mres_ready;
  wire cas_result = mres_take && (mres_client == MCL_WBUF) &&
      ((mres_op == MOP_CAS) || (mres_op == MOP_GC_CAS));
  wire update_result = mres_take && (mres_client == MCL_HOST) && (mres_op == MOP_UPDATE);
  wire [11:0] cas_slot = mres_ctx[11:0];
  wire [11:0] update_slot = {mres_new[23:14], mres_new[1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      live       <= '0;
      held       <= '0;
      live_total <= 0;
    end else begin
      if (free_valid) held[free_slot] <= 1'b0;
      if (take) held[wslot_id] <= 1'b1;
      if (take) live[wslot_id] <= 1'b1;
      if (gtake) held[gslot_id] <= 1'b1;
      if (gtake) live[gslot_id] <= 1'b1;
      if (cas_result) live[cas_slot] <= 1'b0;
      live_total <= live_total + (take ? 1 : 0) + (gtake ? 1 : 0) - (cas_result ? 1 : 0);
    end
  end

  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !held[wslot_id]);
  a_gc_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) gtake |-> !held[gslot_id]);
  a_host_share :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> wslot_id < GC_FIRST);
  a_gc_share :
  assert property (@(posedge clk) disable iff (!rst_n) gtake |-> gslot_id >= GC_FIRST);
  a_gc_init_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ginit |-> live[gsinit_slot] && gsinit_slot >= GC_FIRST);
  a_gc_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_result |-> (mres_ctx[23] == (cas_slot >= GC_FIRST)));
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> held[free_slot] && !live[free_slot]);
  a_flip_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flip_valid && flip_ready) |-> live[flip_slot]);
  a_cas_live :
  assert property (@(posedge clk) disable iff (!rst_n) cas_result |-> live[cas_slot]);
  a_update_live :
  assert property (@(posedge clk) disable iff (!rst_n) update_result |-> live[update_slot]);
  a_drop_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tdrop_valid && tdrop_ready) |-> held[tdrop_slot]);
  a_live_count :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_live_count == live_total[12:0]);
  a_live_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) cas_result |-> wbuf_live_count != 13'd0);
  // increments only come with a landed flip, so INC and codes above MISS never go out
  // the map cache raises a result only with every ready up
  a_mres_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mres_valid |-> wbuf_mres_ready);
  // no wa queue, nor the host wait queue, is ever pushed while full
  a_host_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n) hq_push |-> hq_push_ready);
  a_wa_room :
  assert property (@(posedge clk) disable iff (!rst_n) wa_push |-> wa_push_ready);
  a_wa_gc_room :
  assert property (@(posedge clk) disable iff (!rst_n) gq_push |-> gq_push_ready);
  a_wcnt_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      wcnt_valid |-> (wcnt_op >= 3'd1) && (wcnt_op <= 3'd4));
  a_gen_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cas_result && !mres_ctx[23]) |-> wbuf_gen_busy[mres_ctx[13:12]]);

endmodule

// Delayed RAM writes: flip info is written a cycle after the init, and no flip reads it earlier
module bft_wbuf_order_check (
    input wire        clk,
    input wire        rst_n,
    input wire        info_write,
    input wire [11:0] info_write_slot,
    input wire        info_read,
    input wire [11:0] info_read_slot
);

  a_flipinfo_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (info_read && info_write) |-> (info_read_slot != info_write_slot));

endmodule

bind bft_wbuf bft_wbuf_order_check u_wbuf_order_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .info_write     (fi_we_reg),
    .info_write_slot(fi_addr_reg),
    .info_read      (flip_fire),
    .info_read_slot (fq_slot)
);
