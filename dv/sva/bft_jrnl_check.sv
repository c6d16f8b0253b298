// Journal invariants: handshakes, record order, durable bound, ring ownership
// Wrapping distances are compared by their sign or low bits only.
/* verilator lint_off UNUSEDSIGNAL */
`include "bft_defs.vh"

module bft_jrnl_check #(
    parameter RING_W = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [27:0] reg_jrnl_base,
    input wire        replay_busy,

    input wire                       jal_valid,
    input wire                       jal_ready,
    input wire [  `BFT_HANDLE_W-1:0] jal_ref,
    input wire [                7:0] jal_id,
    input wire                       jal_urgent,
    input wire                       jrnl_map_valid,
    input wire                       jrnl_map_ready,
    input wire [     `BFT_MOP_W-1:0] jrnl_map_op,
    input wire [     `BFT_GMI_W-1:0] jrnl_map_gmi,
    input wire                       m_ddr_aw_valid,
    input wire                       m_ddr_aw_ready,
    input wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    input wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    input wire                       m_ddr_w_valid,
    input wire                       m_ddr_w_ready,
    input wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    input wire                       m_ddr_w_last,
    input wire                       jop_valid,
    input wire                       jop_ready,
    input wire [                3:0] jop_kind,
    input wire [     `BFT_PUA_W-1:0] jop_pua,
    input wire [    `BFT_OPID_W-1:0] jop_opid,
    input wire [    `BFT_PLANES-1:0] jop_pmask,
    input wire                       jrnl_fatal,
    input wire                       jst_valid,
    input wire                       jst_ready,
    input wire                       col_aw_valid,
    input wire [`BFT_DDR_ADDR_W-1:0] col_aw_addr,

    input wire                  cfgrec_valid,
    input wire                  cfgrec_ready,
    input wire [`BFT_REC_W-1:0] cfgrec_data,
    input wire                  arec_valid,
    input wire                  arec_ready,
    input wire [`BFT_REC_W-1:0] arec_data,
    input wire                  srec_valid,
    input wire                  srec_ready,
    input wire [`BFT_REC_W-1:0] srec_data,
    input wire                  rpl_req_valid,
    input wire                  rpl_req_ready,
    input wire                  ckpt_req_valid,
    input wire                  ckpt_req_ready,
    input wire                  wl_ckpt_req,
    input wire                  wl_ckpt_done,
    input wire                  mjrel_valid,
    input wire                  mjrel_ready,
    input wire [ `BFT_SB_W-1:0] mjrel_sb,
    input wire                  round_end,
    input wire                  round_ok,
    input wire                  reclaim_overflow,
    input wire [           3:0] root_avoid,
    input wire                  peek_valid,
    input wire                  pages_scan_valid,
    input wire                  jpos_valid,
    input wire [           7:0] jpos_id,

    input wire [          31:0] append_count,
    input wire [          31:0] durable_count,
    input wire [          31:0] reach_count,
    input wire                  reach_hold,
    input wire                  round_want,
    input wire                  take_cfg,
    input wire                  take_any,
    input wire                  rec_valid,
    input wire                  rec_real,
    input wire [`BFT_REC_W-1:0] rec_data,
    input wire                  close_valid,
    input wire [    RING_W-1:0] open_slot,
    input wire [      RING_W:0] in_use,
    input wire [    RING_W-1:0] tail_slot,
    input wire [      RING_W:0] issued_in_use,
    input wire                  beat_push,
    input wire                  beat_in_ready,
    input wire                  aw_push,
    input wire                  aw_in_ready,

    // checkpoint
    input wire        ck_captured,
    input wire [31:0] ck_capture,
    input wire [ 3:0] cand_good,
    input wire        newest_valid,
    input wire [ 1:0] newest,
    input wire        ck_map_fire,
    input wire [27:0] ck_map_page,
    input wire [27:0] stage_base,
    input wire        ring_load_page,
    input wire [ 6:0] ring_load_at,
    input wire [ 5:0] ring_load_stage,
    input wire        ring_retire_page,
    input wire [ 6:0] ring_tail_at,
    input wire        ssnap_valid,
    input wire        ssnap_done,
    input wire        csnap_valid,
    input wire        csnap_done,

    // map page fills and the fill engine
    input wire        xfill_valid,
    input wire        xfill_ready,
    input wire [10:0] xfill_extent,
    input wire [10:0] xfill_first,
    input wire [10:0] xfill_end,
    input wire        xfill_done,
    input wire        fill_take,
    input wire [27:0] fill_page,
    input wire [11:0] fill_count,
    input wire        fill_aw_valid,
    input wire [39:0] fill_aw_addr,
    input wire        fill_done
);

  localparam RING = 1 << RING_W;

  // -------------------------------------------------------------------------
  // Handshakes
  // -------------------------------------------------------------------------
  bft_hs_check #(
      .WIDTH(`BFT_HANDLE_W + 9)
  ) u_jal_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (jal_valid),
      .ready  (jal_ready),
      .payload({jal_ref, jal_id, jal_urgent})
  );

  bft_hs_check #(
      .WIDTH(`BFT_MOP_W + `BFT_GMI_W)
  ) u_map_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (jrnl_map_valid),
      .ready  (jrnl_map_ready),
      .payload({jrnl_map_op, jrnl_map_gmi})
  );

  bft_hs_check #(
      .WIDTH(`BFT_DDR_ADDR_W + `BFT_DDR_LEN_W)
  ) u_aw_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_ddr_aw_valid),
      .ready  (m_ddr_aw_ready),
      .payload({m_ddr_aw_addr, m_ddr_aw_len})
  );

  bft_hs_check #(
      .WIDTH(`BFT_DDR_DATA_W + 1)
  ) u_w_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_ddr_w_valid),
      .ready  (m_ddr_w_ready),
      .payload({m_ddr_w_data, m_ddr_w_last})
  );

  bft_hs_check #(
      .WIDTH(`BFT_REC_W)
  ) u_cfgrec_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cfgrec_valid),
      .ready  (cfgrec_ready),
      .payload(cfgrec_data)
  );

  bft_hs_check #(
      .WIDTH(`BFT_REC_W)
  ) u_arec_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (arec_valid),
      .ready  (arec_ready),
      .payload(arec_data)
  );

  bft_hs_check #(
      .WIDTH(`BFT_REC_W)
  ) u_srec_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (srec_valid),
      .ready  (srec_ready),
      .payload(srec_data)
  );

  bft_hs_check #(
      .WIDTH(1)
  ) u_rpl_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rpl_req_valid),
      .ready  (rpl_req_ready),
      .payload(1'b0)
  );

  bft_hs_check #(
      .WIDTH(1)
  ) u_ckpt_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ckpt_req_valid),
      .ready  (ckpt_req_ready),
      .payload(1'b0)
  );

  bft_hs_check #(
      .WIDTH(4 + `BFT_PUA_W)
  ) u_jop_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (jop_valid),
      .ready  (jop_ready),
      .payload({jop_kind, jop_pua})
  );

  a_jst_ready :
  assert property (@(posedge clk) disable iff (!rst_n) jst_valid |-> jst_ready);

  // a snapshot request holds until its answer and is never answered twice
  a_ssnap_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ssnap_valid && !ssnap_done |=> ssnap_valid);
  a_ssnap_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ssnap_done |=> !ssnap_valid);
  a_csnap_hold :
  assert property (@(posedge clk) disable iff (!rst_n) csnap_valid && !csnap_done |=> csnap_valid);
  a_csnap_drop :
  assert property (@(posedge clk) disable iff (!rst_n) csnap_done |=> !csnap_valid);

  // -------------------------------------------------------------------------
  // Map page fills: a held request of a non-empty range, one at a time, one
  // done for each, and the engine writes only inside the pages it was given
  // -------------------------------------------------------------------------
  bft_hs_check #(
      .WIDTH(33)
  ) u_xfill_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (xfill_valid),
      .ready  (xfill_ready),
      .payload({xfill_extent, xfill_first, xfill_end})
  );

  reg xfill_open_reg;
  always @(posedge clk) begin
    if (!rst_n) xfill_open_reg <= 1'b0;
    else if (xfill_valid && xfill_ready) xfill_open_reg <= 1'b1;
    else if (xfill_done) xfill_open_reg <= 1'b0;
  end

  a_xfill_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      xfill_valid |-> xfill_first < xfill_end && xfill_end <= 11'd1024);
  a_xfill_one :
  assert property (@(posedge clk) disable iff (!rst_n) xfill_valid |-> !xfill_open_reg);
  a_xfill_done :
  assert property (@(posedge clk) disable iff (!rst_n) xfill_done |-> xfill_open_reg);
  a_fill_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |=> !fill_done);

  reg [27:0] fill_lo_reg;
  reg [27:0] fill_hi_reg;
  always @(posedge clk) begin
    if (fill_take) begin
      fill_lo_reg <= fill_page;
      fill_hi_reg <= fill_page + {16'd0, fill_count};
    end
  end
  wire [27:0] fill_aw_page = fill_aw_addr[39:12];
  a_fill_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_aw_valid |-> fill_aw_page >= fill_lo_reg && fill_aw_page < fill_hi_reg &&
      fill_aw_addr[9:0] == 10'd0);

  // -------------------------------------------------------------------------
  // Record order and counts
  // -------------------------------------------------------------------------
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) take_any |=> append_count == $past(
      append_count
  ) + 32'd1);
  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !take_any |=> append_count == $past(
      append_count
  ));

  // the config record is the only one taken in its cycle and is next in line
  a_cfg_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_cfg |=> rec_valid && rec_real && rec_data == $past(
      cfgrec_data
  ));
  a_cfg_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_cfg |-> !(arec_valid && arec_ready) && !(srec_valid && srec_ready));

  wire [31:0] count_gap = append_count - durable_count;
  a_durable_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !count_gap[31]);
  a_durable_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (durable_count - $past(
      durable_count
  )) <= `BFT_JRNL_RECS);

  // the count that FLUSH sees trails the ring's, never moves back, and moves past it only
  // once no hold is left
  wire [31:0] reach_gap = durable_count - reach_count;
  a_reach_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !reach_gap[31]);
  a_reach_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (reach_count - $past(
      reach_count
  )) < 32'h8000_0000);
  a_reach_round :
  assert property (@(posedge clk) disable iff (!rst_n) round_want |-> reach_hold);

  // -------------------------------------------------------------------------
  // Ring ownership
  // -------------------------------------------------------------------------
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_use <= RING);
  a_issued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issued_in_use <= in_use);
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) take_any |-> in_use < RING);

  wire [RING_W:0] open_at = {1'b0, tail_slot} + in_use;
  a_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !close_valid && !replay_busy |-> open_slot == open_at[RING_W-1:0]);

  // a staging write never lands in a unit that bft_alloc may still read
  wire [      27:0] aw_page = col_aw_addr[39:12] - reg_jrnl_base;
  wire [RING_W-1:0] aw_lead = aw_page[RING_W-1:0] - tail_slot;
  a_ring_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_aw_valid && !replay_busy |-> {1'b0, aw_lead} >= issued_in_use);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_in_ready);
  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> aw_in_ready);

  // positions come only for units that were handed over and not yet retired
  wire [RING_W-1:0] jpos_lead = jpos_id[RING_W-1:0] - tail_slot;
  a_jpos_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      jpos_valid && jpos_id[7:RING_W] == 0 |-> {1'b0, jpos_lead} < issued_in_use);

  // -------------------------------------------------------------------------
  // Checkpoint
  // -------------------------------------------------------------------------
  // Rule 7: a root program only once the journal is durable past the
  // records appended before the round's last capture.
  wire [31:0] rule7_gap = durable_count - ck_capture;
  wire        jop_fire = jop_valid && jop_ready;
  a_root_rule7 :
  assert property (@(posedge clk) disable iff (!rst_n)
      jop_fire && jop_kind == `BFT_NK_PROGRAM |-> ck_captured && !rule7_gap[31]);

  // a root candidate is erased only while another good one holds the newest root
  wire [1:0] erase_die = jop_pua[27:26];
  a_root_erase :
  assert property (@(posedge clk) disable iff (!rst_n)
      jop_fire && jop_kind == `BFT_NK_ERASE |->
      !newest_valid || (cand_good[newest] && newest != erase_die));
  a_root_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      jop_valid && jop_kind != `BFT_NK_READ |->
      jop_pua[31:28] == 4'd0 && jop_pua[25:14] == 12'd0 && jop_pua[1:0] == 2'd0);

  // a DDR error stays reported until reset
  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) jrnl_fatal |=> jrnl_fatal);

  // REPLAY and summary reads are marked in the op id and read one unit
  a_read_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      jop_valid && jop_kind == `BFT_NK_READ |-> (jop_opid[12] != jop_opid[11]) && jop_pmask == 4'b0001);

  // a staging page is copied into only when no unit handed over from it is
  // still waiting to be durable
  reg [63:0] stage_held_reg;
  reg [5:0] stage_of_reg[0:127];
  wire [27:0] copy_stage = ck_map_page - stage_base;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_held_reg <= 64'd0;
    end else begin
      if (ring_retire_page) stage_held_reg[stage_of_reg[ring_tail_at]] <= 1'b0;
      if (ring_load_page) stage_held_reg[ring_load_stage] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ring_load_page) stage_of_reg[ring_load_at] <= ring_load_stage;
  end

  a_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ck_map_fire |-> copy_stage < 28'd64 && !stage_held_reg[copy_stage[5:0]]);

  // full rounds: a held request, one done pulse, no root on an avoided candidate
  a_wl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wl_ckpt_req && !wl_ckpt_done |=> wl_ckpt_req);
  a_wl_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wl_ckpt_done |=> !wl_ckpt_done);
  a_root_avoided :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(jop_valid) && jop_kind == `BFT_NK_PROGRAM |-> !root_avoid[jop_pua[27:26]]);

  // reclaims: a release only after two roots in a row, held until taken
  reg [1:0] ok_run_reg;
  always @(posedge clk) begin
    if (!rst_n) ok_run_reg <= 2'd0;
    else if (round_end && !round_ok) ok_run_reg <= 2'd0;
    else if (round_end && ok_run_reg != 2'd3) ok_run_reg <= ok_run_reg + 2'd1;
  end
  a_mjrel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mjrel_valid && !mjrel_ready |=> mjrel_valid && $stable(mjrel_sb));
  a_mjrel_after_roots :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(mjrel_valid) |-> ok_run_reg >= 2'd2);
  // a full queue drops the close, which only delays that superblock to the next REPLAY
  c_reclaim_drop :
  cover property (@(posedge clk) disable iff (!rst_n) reclaim_overflow);

  // the count rebuild and a round never scan the bitmap together
  a_peek_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(peek_valid && pages_scan_valid));

endmodule
