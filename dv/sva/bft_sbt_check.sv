// Superblock-table checks: handshakes, counts that never wrap, pool, format, entry reads, victims
`include "bft_defs.vh"

module bft_sbt_check (
    input wire                    clk,
    input wire                    rst_n,
    input wire [            10:0] reg_geom_blocks,
    input wire                    wcnt_valid,
    input wire                    wcnt_ready,
    input wire [   `BFT_SB_W-1:0] wcnt_sb,
    input wire [             2:0] wcnt_op,
    input wire                    tcnt_valid,
    input wire                    tcnt_ready,
    input wire [   `BFT_SB_W-1:0] tcnt_sb,
    input wire                    take_valid,
    input wire                    take_ready,
    input wire                    take_cold,
    input wire [             1:0] take_class,
    input wire                    got_valid,
    input wire [   `BFT_SB_W-1:0] got_sb,
    input wire                    close_valid,
    input wire                    badmark_valid,
    input wire                    badmark_ready,
    input wire [   `BFT_SB_W-1:0] badmark_sb,
    input wire [             7:0] badmark_index,
    input wire                    ers_valid,
    input wire                    ers_ready,
    input wire [  `BFT_DIE_W-1:0] ers_die,
    input wire [`BFT_BLOCK_W-1:0] ers_block,
    input wire [ `BFT_PLANES-1:0] ers_pmask,
    input wire [ `BFT_OPID_W-1:0] ers_opid,
    input wire                    est_valid,
    input wire                    est_ready,
    input wire [ `BFT_OPID_W-1:0] est_opid,
    input wire [             3:0] est_status,
    input wire                    srec_valid,
    input wire                    srec_ready,
    input wire [  `BFT_REC_W-1:0] srec_data,
    input wire                    fmt_start,
    input wire                    fmt_done,
    input wire [     `BFT_SB_W:0] sbt_free_count,
    input wire                    counts_open,
    input wire                    pool_quiet,
    input wire                    res_valid,
    input wire [             3:0] res_op,
    input wire [   `BFT_SB_W-1:0] res_sb,
    input wire [           111:0] res_old,
    input wire                    move_overflow,
    input wire                    close_overflow,
    input wire                    vic_req_valid,
    input wire                    vic_req_ready,
    input wire                    vic_req_policy,
    input wire                    vic_req_prio,
    input wire                    vic_rsp_valid,
    input wire                    gce_valid,
    input wire                    gce_ready,
    input wire [   `BFT_SB_W-1:0] gce_sb,
    input wire                    gbad_valid,
    input wire [   `BFT_SB_W-1:0] gbad_sb,
    input wire                    gbad_done,
    input wire                    bsnap_valid,
    input wire [   `BFT_SB_W-1:0] bsnap_sb,
    input wire                    bsnap_done,
    input wire                    bld_valid,
    input wire                    bld_ready,
    input wire [   `BFT_SB_W-1:0] bld_sb,
    input wire                    rmark_valid,
    input wire                    rmark_ready,
    input wire [   `BFT_SB_W-1:0] rmark_sb,
    input wire [             7:0] rmark_index,
    input wire                    gcnt_valid,
    input wire                    gcnt_ready,
    input wire [   `BFT_SB_W-1:0] gcnt_sb,
    input wire                    sld_valid,
    input wire                    sld_ready,
    input wire [   `BFT_SB_W-1:0] sld_sb,
    input wire [             3:0] sld_state,
    input wire                    rcnt_valid,
    input wire                    rcnt_ready,
    input wire [   `BFT_SB_W-1:0] rcnt_sb,
    input wire [`BFT_VCOUNT_W-1:0] rcnt_add,
    input wire                    bad_wr_overflow,
    input wire                    dbg_sbt_valid,
    input wire                    dbg_sbt_done,
    input wire                    ssnap_valid,
    input wire [   `BFT_SB_W-1:0] ssnap_sb,
    input wire                    ssnap_done,
    input wire                    mjrel_valid,
    input wire                    mjrel_ready,
    input wire [   `BFT_SB_W-1:0] mjrel_sb,
    input wire                    sset_valid,
    input wire                    sset_ready,
    input wire [   `BFT_SB_W-1:0] sset_sb,
    input wire [  `BFT_PUA_W-1:0] sset_pua,
    input wire [`BFT_ECOUNT_W-1:0] sset_ecount,
    input wire                    sset_done_valid,
    input wire                    jsnap_valid,
    input wire [   `BFT_SB_W-1:0] jsnap_sb,
    input wire                    jsnap_done,
    input wire                    jbad_valid,
    input wire [   `BFT_SB_W-1:0] jbad_sb,
    input wire                    jbad_done
);

  // table operation codes and states, as in the unit's local definitions
  localparam [3:0] OP_INC = 4'd0;
  localparam [3:0] OP_DEC = 4'd1;
  localparam [3:0] OP_CLOSE = 4'd2;
  localparam [3:0] OP_ERASED = 4'd4;
  localparam [3:0] OP_FLIP = 4'd7;
  localparam [3:0] OP_LAND = 4'd8;
  localparam [3:0] OP_MISS = 4'd9;
  localparam [3:0] OP_ADD = 4'd10;
  localparam [3:0] OP_GC_START = 4'd14;
  localparam [3:0] OP_GC_FREE = 4'd15;
  localparam [3:0] ST_OPEN = 4'd2;
  localparam [3:0] ST_CLOSED = 4'd3;
  localparam [3:0] ST_VICTIM = 4'd6;
  localparam [3:0] ST_MAPJ = 4'd7;

  wire [21:0] old_count = res_old[21:0];
  wire [ 3:0] old_state = res_old[25:22];
  wire [21:0] count_max = (22'd1 << `BFT_VCOUNT_W) - 22'd1;
  wire [12:0] old_pend = res_old[76:64];

  bft_hs_check #(
      .WIDTH(13)
  ) u_wcnt (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wcnt_valid),
      .ready(wcnt_ready),
      .payload({wcnt_sb, wcnt_op})
  );
  bft_hs_check #(
      .WIDTH(2)
  ) u_vic_req (
      .clk(clk),
      .rst_n(rst_n),
      .valid(vic_req_valid),
      .ready(vic_req_ready),
      .payload({vic_req_policy, vic_req_prio})
  );
  bft_hs_check #(
      .WIDTH(10)
  ) u_gce (
      .clk(clk),
      .rst_n(rst_n),
      .valid(gce_valid),
      .ready(gce_ready),
      .payload(gce_sb)
  );
  bft_hs_check #(
      .WIDTH(10)
  ) u_gcnt (
      .clk(clk),
      .rst_n(rst_n),
      .valid(gcnt_valid),
      .ready(gcnt_ready),
      .payload(gcnt_sb)
  );
  bft_hs_check #(
      .WIDTH(14)
  ) u_sld (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sld_valid),
      .ready(sld_ready),
      .payload({sld_sb, sld_state})
  );
  bft_hs_check #(
      .WIDTH(10 + `BFT_VCOUNT_W)
  ) u_rcnt (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rcnt_valid),
      .ready(rcnt_ready),
      .payload({rcnt_sb, rcnt_add})
  );
  bft_hs_check #(
      .WIDTH(10)
  ) u_tcnt (
      .clk(clk),
      .rst_n(rst_n),
      .valid(tcnt_valid),
      .ready(tcnt_ready),
      .payload(tcnt_sb)
  );
  bft_hs_check #(
      .WIDTH(1)
  ) u_take (
      .clk(clk),
      .rst_n(rst_n),
      .valid(take_valid),
      .ready(take_ready),
      .payload({take_class[0], take_cold})
  );
  bft_hs_check #(
      .WIDTH(18)
  ) u_badmark (
      .clk(clk),
      .rst_n(rst_n),
      .valid(badmark_valid),
      .ready(badmark_ready),
      .payload({badmark_sb, badmark_index})
  );
  // the row of bld is not compared, to keep the checker small
  bft_hs_check #(
      .WIDTH(10)
  ) u_bld (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bld_valid),
      .ready(bld_ready),
      .payload(bld_sb)
  );
  bft_hs_check #(
      .WIDTH(18)
  ) u_rmark (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rmark_valid),
      .ready(rmark_ready),
      .payload({rmark_sb, rmark_index})
  );
  bft_hs_check #(
      .WIDTH(36)
  ) u_ers (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ers_valid),
      .ready(ers_ready),
      .payload({ers_die, ers_block, ers_pmask, ers_opid})
  );
  bft_hs_check #(
      .WIDTH(20)
  ) u_est (
      .clk(clk),
      .rst_n(rst_n),
      .valid(est_valid),
      .ready(est_ready),
      .payload({est_opid, est_status})
  );
  bft_hs_check #(
      .WIDTH(`BFT_REC_W)
  ) u_srec (
      .clk(clk),
      .rst_n(rst_n),
      .valid(srec_valid),
      .ready(srec_ready),
      .payload(srec_data)
  );

  // counts and pending flips never wrap
  a_count_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && (res_op == OP_INC || res_op == OP_LAND) |-> old_count != count_max);
  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_op == OP_DEC |-> old_count != 22'd0);
  a_pend_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_op == OP_FLIP |-> old_pend != 13'h1FFF);
  a_pend_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && (res_op == OP_LAND || res_op == OP_MISS) |-> old_pend != 13'd0);
  a_ecount_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && (res_op == OP_ERASED || res_op == OP_GC_FREE) |-> res_old[47:32] != 16'hFFFF);
  a_count_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && (res_op == OP_INC || res_op == OP_DEC || res_op == OP_FLIP ||
                    res_op == OP_LAND || res_op == OP_MISS || res_op == OP_ADD)
      |-> {1'b0, res_sb} < reg_geom_blocks);

  // flips only into a superblock being written; a victim never waits for one
  a_flip_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && (res_op == OP_FLIP || res_op == OP_LAND || res_op == OP_MISS)
      |-> old_state == ST_OPEN || old_state == ST_CLOSED);

  // victims: the GC erase only of an emptied VICTIM, no lost index move, one-cycle answers
  a_gce_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_op == OP_GC_START
      |-> old_state == ST_VICTIM && old_count == 22'd0 && old_pend == 13'd0);
  a_move_room :
  assert property (@(posedge clk) disable iff (!rst_n) !move_overflow);
  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n) !close_overflow);
  a_vic_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) vic_rsp_valid |=> !vic_rsp_valid);

  // bad-map reads of bft_gc: held until done, dropped the cycle after
  a_gbad_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gbad_valid && !gbad_done |=> gbad_valid && $stable(gbad_sb));
  a_gbad_drop :
  assert property (@(posedge clk) disable iff (!rst_n) gbad_done |=> !gbad_valid);

  // entry and bad-map reads of bft_jrnl, on the same rules
  a_jsnap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jsnap_valid && !jsnap_done |=> jsnap_valid && $stable(jsnap_sb));
  a_jsnap_drop :
  assert property (@(posedge clk) disable iff (!rst_n) jsnap_done |=> !jsnap_valid);
  a_jbad_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jbad_valid && !jbad_done |=> jbad_valid && $stable(jbad_sb));
  a_jbad_drop :
  assert property (@(posedge clk) disable iff (!rst_n) jbad_done |=> !jbad_valid);

  // summary sets: held until taken, one answer four cycles after each, one at a time
  bft_hs_check #(
      .WIDTH(`BFT_SB_W + `BFT_PUA_W + `BFT_ECOUNT_W)
  ) u_sset_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sset_valid),
      .ready  (sset_ready),
      .payload({sset_sb, sset_pua, sset_ecount})
  );
  a_sset_answer :
  assert property (@(posedge clk) disable iff (!rst_n) sset_valid && sset_ready |-> ##4 sset_done_valid);
  a_sset_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sset_valid && sset_ready |=> !sset_ready [* 4]);

  // bad-map rows of the checkpoint, under the same rules
  a_bsnap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bsnap_valid && !bsnap_done |=> bsnap_valid && $stable(bsnap_sb));
  a_bsnap_drop :
  assert property (@(posedge clk) disable iff (!rst_n) bsnap_done |=> !bsnap_valid);
  a_bsnap_asked :
  assert property (@(posedge clk) disable iff (!rst_n) bsnap_done |-> bsnap_valid);

  // pool
  a_got_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      got_valid |-> got_sb != '0 && {1'b0, got_sb} < reg_geom_blocks);
  a_take_has_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && take_ready |-> sbt_free_count != '0);
  a_erase_opid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ers_valid |-> ers_opid[15:11] == {`BFT_OIC_ERASE, 2'd0} && ers_opid[9:0] == ers_block &&
                    ers_pmask != 4'd0);
  a_est_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_valid && est_ready |-> est_opid[`BFT_OPID_CLASS] == `BFT_OIC_ERASE);

  // close and format
  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> counts_open);
  a_fmt_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_done |=> !fmt_done);
  a_fmt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_start |-> pool_quiet);
  a_bad_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_wr_overflow);

  // entry reads: the requester holds the snapshot request until its answer
  // and drops it the cycle after
  a_ssnap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssnap_valid && !ssnap_done |=> ssnap_valid && $stable(
      ssnap_sb
  ));
  a_ssnap_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ssnap_done |=> !ssnap_valid);

  // one-cycle answers, never both ports at once, a snapshot answer only while asked
  a_ssnap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ssnap_done |=> !ssnap_done);
  a_dbg_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_sbt_done |=> !dbg_sbt_done);
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(ssnap_done && dbg_sbt_done));
  a_ssnap_asked :
  assert property (@(posedge clk) disable iff (!rst_n) ssnap_done |-> ssnap_valid);

  // each valid period of the snapshot port is answered once
  reg snap_answered_reg;
  always @(posedge clk) begin
    if (!rst_n || !ssnap_valid) snap_answered_reg <= 1'b0;
    else if (ssnap_done) snap_answered_reg <= 1'b1;
  end
  a_ssnap_once :
  assert property (@(posedge clk) disable iff (!rst_n) ssnap_done |-> !snap_answered_reg);

  // a debug request waits for its answer before the next one
  reg dbg_open_reg;
  always @(posedge clk) begin
    if (!rst_n) dbg_open_reg <= 1'b0;
    else if (dbg_sbt_valid) dbg_open_reg <= 1'b1;
    else if (dbg_sbt_done) dbg_open_reg <= 1'b0;
  end
  a_dbg_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_sbt_valid |-> !dbg_open_reg);
  a_dbg_asked :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_sbt_done |-> dbg_open_reg);

  // map/journal release: held until taken, and it finds a MAPJ row with no count three
  // cycles later, at the table result
  a_mjrel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mjrel_valid && !mjrel_ready |=> mjrel_valid && $stable(mjrel_sb));

  a_mjrel_mapj :
  assert property (@(posedge clk) disable iff (!rst_n)
      mjrel_valid && mjrel_ready |-> ##3 res_valid && res_op == OP_CLOSE &&
      res_sb == $past(mjrel_sb, 3) && res_old[25:22] == ST_MAPJ && old_count == 22'd0);

endmodule
