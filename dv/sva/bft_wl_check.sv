// Wear-leveling rules: one named request at a time, drain sequencing, pulses
`include "bft_defs.vh"

module bft_wl_check (
    input wire        clk,
    input wire        rst_n,
    input wire        wlv_valid,
    input wire        wlv_ready,
    input wire        wlv_drain,
    input wire        req_busy,
    input wire        wlv_done,
    input wire        drain_busy,
    input wire        drain_done,
    input wire        nominate,
    input wire        io_enable,
    input wire        jdr_valid,
    input wire        jdr_done,
    input wire [10:0] walk,
    input wire [10:0] blocks
);

  // a request is raised only with none outstanding, and is answered before the next
  a_valid_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wlv_valid |-> req_busy);
  a_new_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) wlv_valid && !$past(
      wlv_valid
  ) |-> !$past(
      req_busy
  ));

  // no wear-leveling victim while a drain runs or before REPLAY has completed
  a_nominate_idle :
  assert property (@(posedge clk) disable iff (!rst_n) nominate |-> !drain_busy && io_enable);
  a_drain_flag :
  assert property (@(posedge clk) disable iff (!rst_n) wlv_valid && wlv_drain |-> drain_busy);

  // the pointer stays inside the geometry
  a_walk_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_busy |-> (walk != 11'd0) && ((walk < blocks) || (blocks <= 11'd1)));

  // the map/journal part is held until its done pulse, and only with no victim outstanding
  a_jdr_holds :
  assert property (@(posedge clk) disable iff (!rst_n) jdr_valid && !jdr_done |=> jdr_valid);
  a_jdr_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) jdr_valid |-> !req_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |=> !drain_done);
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> !drain_busy);

  // the answer comes only for an outstanding request
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wlv_done |-> req_busy);

endmodule

bind bft_wl bft_wl_check u_wl_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .wlv_valid (wlv_valid),
    .wlv_ready (wlv_ready),
    .wlv_drain (wlv_drain),
    .req_busy  (req_busy_reg),
    .wlv_done  (wlv_done),
    .drain_busy(drain_busy),
    .drain_done(drain_done),
    .nominate  (nominate),
    .io_enable (cfg_io_enable),
    .jdr_valid (jdr_valid),
    .jdr_done  (jdr_done),
    .walk      (walk_reg),
    .blocks    (reg_geom_blocks)
);

bind bft_wl bft_hs_check #(
    .WIDTH(`BFT_SB_W + 1)
) u_wlv_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (wlv_valid),
    .ready  (wlv_ready),
    .payload({wlv_sb, wlv_drain})
);

// DIE_RETIRE check rules: one-cycle answers, the mask only grows outside a snapshot load
module bft_wl_retire_check (
    input wire        clk,
    input wire        rst_n,
    input wire        chk_valid,
    input wire        chk_done,
    input wire        load_valid,
    input wire [63:0] mask
);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) chk_done |=> !chk_done);
  a_no_check_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) chk_valid |-> !$past(chk_valid));
  a_mask_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      load_valid
  ) && $past(
      rst_n
  ) |-> ((mask & $past(
      mask
  )) == $past(
      mask
  )));

endmodule

bind bft_wl_retire bft_wl_retire_check u_wl_retire_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .chk_valid (chk_valid),
    .chk_done  (chk_done),
    .load_valid(load_valid),
    .mask      (retired_mask)
);

// named victims and drain releases at bft_gc
bind bft_gc bft_hs_check #(
    .WIDTH(`BFT_SB_W)
) u_vrel_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (vrel_valid),
    .ready  (vrel_ready),
    .payload(vrel_sb)
);

bind bft_gc bft_hs_check #(
    .WIDTH(`BFT_SB_W + 1)
) u_vic_named_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (vic_req_valid),
    .ready  (vic_req_ready),
    .payload({vic_req_sb, vic_req_named})
);
