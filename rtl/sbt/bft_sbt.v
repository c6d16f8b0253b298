// Superblock table unit.
// The table pipeline takes one operation a cycle: a close, a victim selection, a step of a
// take or a GC erase, a recovery load, an entry read, a count update or an age sweep, in
// that priority, with the four count ports served round robin. Every written row is
// passed to the victim index, which keeps closed superblocks bucketed by count and age.
// The free pool hands out superblocks, erasing unclean ones first, and the GC erase
// returns emptied victims to it. Grown bad blocks and erases are journalled through srec,
// except the marks that REPLAY restores, which the journal already holds.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_sbt #(
    parameter CLOSE_SHIFT = 20,
    parameter [15:0] AGE_T1 = 16'd16,
    parameter [15:0] AGE_T2 = 16'd128,
    parameter [15:0] AGE_T3 = 16'd1024
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [               6:0] reg_geom_dies,
    input  wire [               2:0] reg_geom_planes,
    input  wire [              10:0] reg_geom_blocks,
    input  wire [              11:0] reg_geom_pages,
    input  wire [     `BFT_DIES-1:0] retired_mask,
    input  wire                      wcnt_valid,
    output wire                      wcnt_ready,
    input  wire [     `BFT_SB_W-1:0] wcnt_sb,
    input  wire [    `BFT_WCO_W-1:0] wcnt_op,
    input  wire                      tcnt_valid,
    output wire                      tcnt_ready,
    input  wire [     `BFT_SB_W-1:0] tcnt_sb,
    input  wire                      take_valid,
    output wire                      take_ready,
    input  wire                      take_cold,
    input  wire [    `BFT_TKC_W-1:0] take_class,
    input  wire [       `BFT_SB_W:0] floor_host,
    input  wire [       `BFT_SB_W:0] floor_gc,
    output wire                      got_valid,
    output wire [     `BFT_SB_W-1:0] got_sb,
    input  wire                      close_valid,
    input  wire [     `BFT_SB_W-1:0] close_sb,
    input  wire                      close_sum_ok,
    input  wire                      close_mj,
    input  wire [    `BFT_PUA_W-1:0] close_sum_pua,
    input  wire                      badrd_valid,
    input  wire [     `BFT_SB_W-1:0] badrd_sb,
    output wire [ `BFT_BADMAP_W-1:0] badrd_map,
    input  wire                      badmark_valid,
    output wire                      badmark_ready,
    input  wire [     `BFT_SB_W-1:0] badmark_sb,
    input  wire [               7:0] badmark_index,
    input  wire                      bad_wr_valid,
    input  wire [     `BFT_SB_W-1:0] bad_wr_sb,
    input  wire [               7:0] bad_wr_index,
    input  wire                      bad_wr_bad,
    output wire                      ers_valid,
    input  wire                      ers_ready,
    output wire [    `BFT_DIE_W-1:0] ers_die,
    output wire [  `BFT_BLOCK_W-1:0] ers_block,
    output wire [   `BFT_PLANES-1:0] ers_pmask,
    output wire [   `BFT_OPID_W-1:0] ers_opid,
    input  wire                      est_valid,
    output wire                      est_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // one bit of the op id tells a GC erase from a take's erase
    input  wire [   `BFT_OPID_W-1:0] est_opid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               3:0] est_status,
    input  wire [    `BFT_DIE_W-1:0] est_die,
    input  wire [  `BFT_PLANE_W-1:0] est_plane,
    output wire                      srec_valid,
    input  wire                      srec_ready,
    output wire [    `BFT_REC_W-1:0] srec_data,
    input  wire                      vic_req_valid,
    output wire                      vic_req_ready,
    input  wire                      vic_req_policy,
    input  wire                      vic_req_prio,
    // wear leveling and die drain: a named victim, its release, the sweep tap
    input  wire                      vic_req_named,
    input  wire [     `BFT_SB_W-1:0] vic_req_sb,
    input  wire [ `BFT_VCOUNT_W-1:0] vic_req_gain,
    input  wire                      vrel_valid,
    output wire                      vrel_ready,
    input  wire [     `BFT_SB_W-1:0] vrel_sb,
    // a reclaimed map/journal superblock, released to GC with no count
    input  wire                      mjrel_valid,
    output wire                      mjrel_ready,
    input  wire [     `BFT_SB_W-1:0] mjrel_sb,
    input  wire                      mjrel_dead,
    output wire                      swp_valid,
    output wire [     `BFT_SB_W-1:0] swp_sb,
    output wire [    `BFT_SBS_W-1:0] swp_state,
    output wire [ `BFT_ECOUNT_W-1:0] swp_ecount,
    output wire [              15:0] swp_close,
    output wire                      vic_rsp_valid,
    output wire                      vic_rsp_none,
    output wire [     `BFT_SB_W-1:0] vic_rsp_sb,
    output wire [ `BFT_VCOUNT_W-1:0] vic_rsp_count,
    output wire                      vic_rsp_cold,
    output wire                      vic_rsp_sum_ok,
    output wire [    `BFT_PUA_W-1:0] vic_rsp_sum_pua,
    output wire                      vzero_valid,
    output wire [     `BFT_SB_W-1:0] vzero_sb,
    input  wire                      gce_valid,
    output wire                      gce_ready,
    input  wire [     `BFT_SB_W-1:0] gce_sb,
    input  wire                      gbad_valid,
    input  wire [     `BFT_SB_W-1:0] gbad_sb,
    output wire                      gbad_done,
    output wire [ `BFT_BADMAP_W-1:0] gbad_map,
    input  wire                      gcnt_valid,
    output wire                      gcnt_ready,
    input  wire [     `BFT_SB_W-1:0] gcnt_sb,
    input  wire                      gprio_valid,
    input  wire [     `BFT_SB_W-1:0] gprio_sb,
    output wire                      prio_wait,
    input  wire                      sld_valid,
    output wire                      sld_ready,
    input  wire [     `BFT_SB_W-1:0] sld_sb,
    input  wire [    `BFT_SBS_W-1:0] sld_state,
    input  wire [ `BFT_ECOUNT_W-1:0] sld_ecount,
    input  wire                      sld_unclean,
    input  wire                      sld_sum_ok,
    input  wire [    `BFT_PUA_W-1:0] sld_sum_pua,
    input  wire                      rcnt_valid,
    output wire                      rcnt_ready,
    input  wire [     `BFT_SB_W-1:0] rcnt_sb,
    input  wire [ `BFT_VCOUNT_W-1:0] rcnt_add,
    input  wire                      fmt_start,
    output wire                      fmt_done,
    input  wire                      dbg_sbt_valid,
    input  wire [     `BFT_SB_W-1:0] dbg_sbt_sb,
    output wire                      dbg_sbt_done,
    output wire [              63:0] dbg_sbt_data,
    output wire [       `BFT_SB_W:0] sbt_free_count,
    output wire [`BFT_SBT_EVT_W-1:0] sbt_events,
    output wire [              17:0] pool_bad_blocks,
    output wire [              10:0] pool_retired,
    input  wire                      ssnap_valid,
    input  wire [     `BFT_SB_W-1:0] ssnap_sb,
    output wire                      ssnap_done,
    output wire [              63:0] ssnap_data,
    output wire [    `BFT_PUA_W-1:0] ssnap_sum,
    // summary address set by bft_jrnl, and the bad map of a summary's holder
    input  wire                      sset_valid,
    output wire                      sset_ready,
    input  wire [     `BFT_SB_W-1:0] sset_sb,
    input  wire [    `BFT_PUA_W-1:0] sset_pua,
    input  wire [ `BFT_ECOUNT_W-1:0] sset_ecount,
    output wire                      sset_done_valid,
    output wire                      sset_done_ok,
    input  wire                      jsnap_valid,
    input  wire [     `BFT_SB_W-1:0] jsnap_sb,
    output wire                      jsnap_done,
    input  wire                      jbad_valid,
    input  wire [     `BFT_SB_W-1:0] jbad_sb,
    output wire                      jbad_done,
    output wire [ `BFT_BADMAP_W-1:0] jbad_map,
    // bad maps: checkpoint row reads, REPLAY row loads and journal-walk marks
    input  wire                      bsnap_valid,
    input  wire [     `BFT_SB_W-1:0] bsnap_sb,
    output wire                      bsnap_done,
    output wire [ `BFT_BADMAP_W-1:0] bsnap_map,
    input  wire                      bld_valid,
    output wire                      bld_ready,
    input  wire [     `BFT_SB_W-1:0] bld_sb,
    input  wire [ `BFT_BADMAP_W-1:0] bld_map,
    input  wire                      rmark_valid,
    output wire                      rmark_ready,
    input  wire [     `BFT_SB_W-1:0] rmark_sb,
    input  wire [               7:0] rmark_index
);

  // The synchronous reset also closes the ports directly, so no transfer is taken in the
  // first cycle of a reset, before the registers behind them have cleared.
  wire                   port_open = rst_n;

  // -------------------------------------------------------------------------
  // Close time: a prescaler and the 16-bit time kept in the table
  // -------------------------------------------------------------------------
  reg  [CLOSE_SHIFT-1:0] prescale_reg;
  reg  [           15:0] close_time_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg   <= {CLOSE_SHIFT{1'b0}};
      close_time_reg <= 16'd0;
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
      if (&prescale_reg) close_time_reg <= close_time_reg + 16'd1;
    end
  end

  // -------------------------------------------------------------------------
  // Format
  // -------------------------------------------------------------------------
  reg formatted_reg;
  reg fmt_pend_reg;
  reg fmt_done_reg;
  wire table_busy;
  wire pool_quiet;
  wire gce_quiet;
  wire vix_idle;
  wire closes_queued;
  wire fmt_apply = fmt_pend_reg && !table_busy && pool_quiet && gce_quiet && vix_idle &&
                   !closes_queued;

  always @(posedge clk) begin
    if (!rst_n) begin
      formatted_reg <= 1'b0;
      fmt_pend_reg  <= 1'b0;
      fmt_done_reg  <= 1'b0;
    end else begin
      fmt_done_reg <= fmt_apply;
      if (fmt_apply) begin
        fmt_pend_reg  <= 1'b0;
        formatted_reg <= 1'b1;
      end else if (fmt_start && port_open) begin
        fmt_pend_reg <= 1'b1;
      end
    end
  end

  assign fmt_done = fmt_done_reg;

  // -------------------------------------------------------------------------
  // Table pipeline and its arbitration
  // -------------------------------------------------------------------------
  wire                  pool_tbl_valid;
  wire [`BFT_STO_W-1:0] pool_tbl_op;
  wire [ `BFT_SB_W-1:0] pool_tbl_sb;
  wire                  gce_tbl_valid;
  wire [`BFT_STO_W-1:0] gce_tbl_op;
  wire [ `BFT_SB_W-1:0] gce_tbl_sb;
  wire                  vix_tbl_valid;
  wire [ `BFT_SB_W-1:0] vix_tbl_sb;
  wire                  read_tbl_valid;
  wire                  vix_freeze;
  wire                  vix_room;
  wire                  res_valid;
  wire [`BFT_STO_W-1:0] res_op;
  wire [ `BFT_SB_W-1:0] res_sb;
  wire [`BFT_SBE_W-1:0] res_old;
  wire [`BFT_SBE_W-1:0] res_new;
  wire                  wb_valid;
  // the written operation is watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BFT_STO_W-1:0] wb_op;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ `BFT_SB_W-1:0] wb_sb;
  wire [`BFT_SBE_W-1:0] wb_old;
  wire [`BFT_SBE_W-1:0] wb_new;

  // Closes are pulses, so they wait in a queue for room in the victim index. Eight is enough
  // because each of the eight open superblocks closes once before it is taken again.
  wire                  counts_open = port_open && formatted_reg && !fmt_pend_reg;
  wire                  cq_valid;
  wire                  cq_ready;
  wire                  cq_in_ready;
  wire [ `BFT_SB_W-1:0] cq_sb;
  wire                  cq_sum_ok;
  wire                  cq_mj;
  wire [`BFT_PUA_W-1:0] cq_sum_pua;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           3:0] cq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(`BFT_SB_W + 2 + `BFT_PUA_W),
      .DEPTH(8)
  ) u_closes (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(close_valid && counts_open),
      .s_ready(cq_in_ready),
      .s_data ({close_sb, close_mj, close_sum_ok, close_sum_pua}),
      .m_valid(cq_valid),
      .m_ready(cq_ready),
      .m_data ({cq_sb, cq_mj, cq_sum_ok, cq_sum_pua}),
      .count  (cq_count)
  );

  // the bound checker fails a close that finds the queue full
  /* verilator lint_off UNUSEDSIGNAL */
  wire close_overflow = close_valid && counts_open && !cq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Every operation but the selection's own waits while a selection runs, and every one waits
  // while the victim index has no room for the moves it could cause.
  wire issue_open = !vix_freeze && vix_room;
  wire sel_vix = vix_tbl_valid;
  wire sel_close = !sel_vix && cq_valid && vix_room;
  assign cq_ready = sel_close;
  assign closes_queued = cq_valid;
  wire sel_pool = !sel_close && !sel_vix && pool_tbl_valid && issue_open;
  wire sel_gce = !sel_close && !sel_vix && !pool_tbl_valid && gce_tbl_valid && issue_open;
  wire pool_idle;

  // The slot is worked out from the unit's own operations first, and each port valid joins its
  // ready in the last gates, which keeps the port readies short paths from the valids.
  wire slot_base = !sel_close && !sel_vix && !pool_tbl_valid && !gce_tbl_valid && issue_open;
  wire sld_slot = slot_base && counts_open && pool_idle;
  wire sel_sld = sld_slot && sld_valid;
  wire read_want = slot_base && read_tbl_valid && !fmt_pend_reg;
  wire sel_read = read_want && !sel_sld;
  wire free_core = slot_base && counts_open && !read_want;
  wire sld_clear = !(pool_idle && sld_valid);
  wire free_slot = free_core && sld_clear;

  // Age sweep: one row every eight cycles when a slot is free, and ahead of the count ports
  // once it has waited 32 cycles, so a saturated count port never stops the ages.
  reg [`BFT_SB_W-1:0] sweep_sb_reg;
  reg [2:0] sweep_tick_reg;
  reg sweep_due_reg;
  reg [4:0] sweep_wait_reg;
  wire sweep_force = sweep_due_reg && (&sweep_wait_reg);
  // a released drain victim goes ahead of the count ports
  wire sset_busy;
  wire port_core = free_core && !sweep_force;
  wire sel_rel = port_core && sld_clear && vrel_valid;
  // a release waits while the priority request of the one before is still held
  reg mjprio_reg;
  wire mjrel_open = mjrel_valid && !mjprio_reg;
  wire sel_mjrel = port_core && sld_clear && mjrel_open && !vrel_valid;
  wire sel_sset = (port_core && !sset_busy) && sld_clear && sset_valid && !vrel_valid &&
      !mjrel_open;
  // the arbiter sees the count valids alone and the slot is applied after it
  wire count_clear = sld_clear && !vrel_valid && !mjrel_open && (!sset_valid || sset_busy);
  wire count_slot = port_core && count_clear;
  wire [3:0] count_grant;
  wire count_request;
  wire count_any = count_request && count_slot;

  bft_rr_arb #(
      .N(4)
  ) u_count_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({gcnt_valid, rcnt_valid, tcnt_valid, wcnt_valid}),
      .accept     (count_any),
      .grant      (count_grant),
      .grant_valid(count_request)
  );

  assign wcnt_ready = count_grant[0] && port_core && count_clear;
  assign tcnt_ready = count_grant[1] && port_core && count_clear;
  assign rcnt_ready = count_grant[2] && port_core && count_clear;
  assign gcnt_ready = count_grant[3] && port_core && count_clear;
  assign sld_ready  = sld_slot;
  wire                  sel_sweep = free_slot && sweep_due_reg && !count_any && !sel_rel &&
                                    !sel_mjrel && !sel_sset;
  assign vrel_ready  = sel_rel;
  assign sset_ready  = sel_sset;
  assign mjrel_ready = sel_mjrel;

  // A released map/journal superblock with no good block left goes to priority GC, whose erase
  // then retires it. The request waits a cycle when bft_alloc queues one at the same time.
  reg [`BFT_SB_W-1:0] mjprio_sb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mjprio_reg <= 1'b0;
    end else if (sel_mjrel && mjrel_dead) begin
      mjprio_reg    <= 1'b1;
      mjprio_sb_reg <= mjrel_sb;
    end else if (!gprio_valid) begin
      mjprio_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fmt_apply) begin
      sweep_sb_reg   <= {`BFT_SB_W{1'b0}};
      sweep_tick_reg <= 3'd0;
      sweep_due_reg  <= 1'b0;
      sweep_wait_reg <= 5'd0;
    end else begin
      sweep_tick_reg <= sweep_tick_reg + 3'd1;
      if (sel_sweep) begin
        sweep_due_reg <= 1'b0;
        sweep_wait_reg <= 5'd0;
        sweep_sb_reg   <= ({1'b0, sweep_sb_reg} + 11'd1 >= reg_geom_blocks) ? {`BFT_SB_W{1'b0}} :
                          sweep_sb_reg + 1'b1;
      end else if (sweep_due_reg) begin
        if (!(&sweep_wait_reg)) sweep_wait_reg <= sweep_wait_reg + 5'd1;
      end else if (&sweep_tick_reg) begin
        sweep_due_reg <= 1'b1;
      end
    end
  end

  reg [`BFT_STO_W-1:0] wcnt_code;
  always @(*) begin
    case (wcnt_op)
      `BFT_WCO_DEC:  wcnt_code = `BFT_STO_DEC;
      `BFT_WCO_FLIP: wcnt_code = `BFT_STO_FLIP;
      `BFT_WCO_LAND: wcnt_code = `BFT_STO_LAND;
      `BFT_WCO_MISS: wcnt_code = `BFT_STO_MISS;
      default:       wcnt_code = `BFT_STO_INC;
    endcase
  end

  reg                  op_valid;
  reg [`BFT_STO_W-1:0] op_code;
  reg [ `BFT_SB_W-1:0] op_sb;
  reg [`BFT_STA_W-1:0] op_arg;
  reg [ `BFT_SB_W-1:0] read_sb_reg;
  always @(*) begin
    op_valid = 1'b1;
    op_code  = `BFT_STO_READ;
    op_sb    = {`BFT_SB_W{1'b0}};
    op_arg   = {`BFT_STA_W{1'b0}};
    if (sel_vix) begin
      op_code = `BFT_STO_SELECT;
      op_sb   = vix_tbl_sb;
    end else if (sel_close) begin
      op_code                  = `BFT_STO_CLOSE;
      op_sb                    = cq_sb;
      op_arg[`BFT_STA_TIME]    = close_time_reg;
      op_arg[`BFT_STA_SUM_OK]  = cq_sum_ok;
      op_arg[`BFT_STA_STATE]   = cq_mj ? `BFT_SBS_MAPJ : `BFT_SBS_CLOSED;
      op_arg[`BFT_STA_SUM_PUA] = cq_sum_pua;
    end else if (sel_pool) begin
      op_code = pool_tbl_op;
      op_sb   = pool_tbl_sb;
    end else if (sel_gce) begin
      op_code = gce_tbl_op;
      op_sb   = gce_tbl_sb;
    end else if (sel_sld) begin
      op_code                  = `BFT_STO_LOAD;
      op_sb                    = sld_sb;
      op_arg[`BFT_STA_ECOUNT]  = sld_ecount;
      op_arg[`BFT_STA_STATE]   = sld_state;
      op_arg[`BFT_STA_UNCLEAN] = sld_unclean;
      op_arg[`BFT_STA_SUM_OK]  = sld_sum_ok;
      op_arg[`BFT_STA_SUM_PUA] = sld_sum_pua;
    end else if (sel_read) begin
      op_code = `BFT_STO_READ;
      op_sb   = read_sb_reg;
    end else if (sel_rel) begin
      op_code                = `BFT_STO_CLOSE;
      op_sb                  = vrel_sb;
      op_arg[`BFT_STA_KEEP]  = 1'b1;
      op_arg[`BFT_STA_STATE] = `BFT_SBS_CLOSED;
    end else if (sel_mjrel) begin
      // a map/journal superblock never carries a count, so the close leaves it at zero
      op_code                = `BFT_STO_CLOSE;
      op_sb                  = mjrel_sb;
      op_arg[`BFT_STA_TIME]  = close_time_reg;
      op_arg[`BFT_STA_STATE] = `BFT_SBS_CLOSED;
    end else if (sel_sset) begin
      // a close that only sets the summary, and only in the life that ecount names
      op_code                  = `BFT_STO_CLOSE;
      op_sb                    = sset_sb;
      op_arg[`BFT_STA_SSET]    = 1'b1;
      op_arg[`BFT_STA_ECOUNT]  = sset_ecount;
      op_arg[`BFT_STA_SUM_PUA] = sset_pua;
    end else if (count_any && count_grant[0]) begin
      op_code = wcnt_code;
      op_sb   = wcnt_sb;
    end else if (count_any && count_grant[1]) begin
      op_code = `BFT_STO_DEC;
      op_sb   = tcnt_sb;
    end else if (count_any && count_grant[3]) begin
      op_code = `BFT_STO_DEC;
      op_sb   = gcnt_sb;
    end else if (count_any) begin
      op_code                 = `BFT_STO_ADD;
      op_sb                   = rcnt_sb;
      op_arg[`BFT_STA_AMOUNT] = rcnt_add;
    end else if (sel_sweep) begin
      op_code = `BFT_STO_SWEEP;
      op_sb   = sweep_sb_reg;
    end else begin
      op_valid = 1'b0;
    end
  end

  bft_sbt_table #(
      .AGE_T1(AGE_T1),
      .AGE_T2(AGE_T2),
      .AGE_T3(AGE_T3)
  ) u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .geom_blocks(reg_geom_blocks),
      .formatted  (formatted_reg),
      .fmt_clear  (fmt_apply),
      .now        (close_time_reg),
      .op_valid   (op_valid),
      .op_code    (op_code),
      .op_sb      (op_sb),
      .op_arg     (op_arg),
      .res_valid  (res_valid),
      .res_op     (res_op),
      .res_sb     (res_sb),
      .res_old    (res_old),
      .res_new    (res_new),
      .wb_valid   (wb_valid),
      .wb_op      (wb_op),
      .wb_sb      (wb_sb),
      .wb_old     (wb_old),
      .wb_new     (wb_new),
      .busy       (table_busy)
  );

  // -------------------------------------------------------------------------
  // Summary set: one at a time, answered from the row it met in stage two
  // -------------------------------------------------------------------------
  reg [2:0] sset_stage_reg;
  reg [`BFT_ECOUNT_W-1:0] sset_ecount_reg;
  reg sset_done_reg;
  reg sset_ok_reg;
  wire [`BFT_SBS_W-1:0] sset_state = res_old[`BFT_SBE_STATE];
  wire                  sset_match = ((sset_state == `BFT_SBS_CLOSED) || (sset_state == `BFT_SBS_VICTIM)) &&
                                     (res_old[`BFT_SBE_ECOUNT] == sset_ecount_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      sset_stage_reg <= 3'd0;
      sset_done_reg  <= 1'b0;
      sset_ok_reg    <= 1'b0;
    end else begin
      sset_stage_reg <= {sset_stage_reg[1:0], sel_sset};
      sset_done_reg  <= sset_stage_reg[2];
      if (sset_stage_reg[2]) sset_ok_reg <= sset_match;
    end
  end

  always @(posedge clk) begin
    if (sel_sset) sset_ecount_reg <= sset_ecount;
  end

  assign sset_busy       = |sset_stage_reg || sset_done_reg;
  assign sset_done_valid = sset_done_reg;
  assign sset_done_ok    = sset_ok_reg;

  // -------------------------------------------------------------------------
  // Retired superblocks, from every written row
  // -------------------------------------------------------------------------
  reg [`BFT_SBS-1:0] retired_sbs_reg;
  reg [        10:0] retired_count_reg;
  reg                pool_change_reg;
  wire wb_was_retired = wb_old[`BFT_SBE_STATE] == `BFT_SBS_RETIRED;
  wire wb_is_retired = wb_new[`BFT_SBE_STATE] == `BFT_SBS_RETIRED;
  wire wb_retire_change = wb_valid && (wb_was_retired != wb_is_retired);

  always @(posedge clk) begin
    if (!rst_n || fmt_apply) begin
      retired_sbs_reg   <= {`BFT_SBS{1'b0}};
      retired_count_reg <= 11'd0;
    end else if (wb_retire_change) begin
      retired_sbs_reg[wb_sb] <= wb_is_retired;
      retired_count_reg      <= wb_is_retired ? retired_count_reg + 11'd1 :
                                                retired_count_reg - 11'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) pool_change_reg <= 1'b0;
    else pool_change_reg <= wb_retire_change || fmt_apply;
  end

  assign pool_retired = retired_count_reg;

  // -------------------------------------------------------------------------
  // Victim index and selection
  // -------------------------------------------------------------------------
  // a lost move would leave the index wrong; the bound checker fails it
  /* verilator lint_off UNUSEDSIGNAL */
  wire move_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_sbt_vix u_vix (
      .clk            (clk),
      .rst_n          (rst_n),
      .geom_dies      (reg_geom_dies),
      .geom_planes    (reg_geom_planes),
      .geom_pages     (reg_geom_pages),
      .enable         (counts_open),
      .fmt_apply      (fmt_apply),
      .idle           (vix_idle),
      .room           (vix_room),
      .freeze         (vix_freeze),
      .table_busy     (table_busy),
      .wb_valid       (wb_valid),
      .wb_sb          (wb_sb),
      .wb_old         (wb_old),
      .wb_new         (wb_new),
      .res_valid      (res_valid),
      .res_op         (res_op),
      .res_sb         (res_sb),
      .res_old        (res_old),
      .res_new        (res_new),
      .tbl_valid      (vix_tbl_valid),
      .tbl_ready      (sel_vix),
      .tbl_sb         (vix_tbl_sb),
      .vic_req_valid  (vic_req_valid),
      .vic_req_ready  (vic_req_ready),
      .vic_req_policy (vic_req_policy),
      .vic_req_prio   (vic_req_prio),
      .vic_req_named  (vic_req_named),
      .vic_req_sb     (vic_req_sb),
      .vic_req_gain   (vic_req_gain),
      .vic_rsp_valid  (vic_rsp_valid),
      .vic_rsp_none   (vic_rsp_none),
      .vic_rsp_sb     (vic_rsp_sb),
      .vic_rsp_count  (vic_rsp_count),
      .vic_rsp_cold   (vic_rsp_cold),
      .vic_rsp_sum_ok (vic_rsp_sum_ok),
      .vic_rsp_sum_pua(vic_rsp_sum_pua),
      .vzero_valid    (vzero_valid),
      .vzero_sb       (vzero_sb),
      .gprio_valid    (gprio_valid || mjprio_reg),
      .gprio_sb       (gprio_valid ? gprio_sb : mjprio_sb_reg),
      .prio_wait      (prio_wait),
      .move_overflow  (move_overflow)
  );

  // -------------------------------------------------------------------------
  // Bad maps: internal reads for the take, then the GC erase, then bft_gc's
  // victim reads, then entry reads
  // -------------------------------------------------------------------------
  wire pool_brd_valid;
  wire [`BFT_SB_W-1:0] pool_brd_sb;
  wire gce_brd_valid;
  wire [`BFT_SB_W-1:0] gce_brd_sb;
  wire read_brd_valid;
  wire ird_ready;

  // Three held read ports, bft_gc's first, then bft_jrnl's, then the checkpoint rows
  wire gbad_brd_valid;
  wire jbad_brd_valid;
  wire bsnap_brd_valid;
  wire own_brd_valid = pool_brd_valid || gce_brd_valid;

  bft_sbt_badport u_gbad (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(gbad_valid),
      .req_hold (!port_open || own_brd_valid),
      .brd_valid(gbad_brd_valid),
      .brd_ready(ird_ready),
      .brd_map  (badrd_map),
      .done     (gbad_done),
      .map      (gbad_map)
  );

  bft_sbt_badport u_jbad (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(jbad_valid),
      .req_hold (!port_open || own_brd_valid || gbad_brd_valid),
      .brd_valid(jbad_brd_valid),
      .brd_ready(ird_ready),
      .brd_map  (badrd_map),
      .done     (jbad_done),
      .map      (jbad_map)
  );

  bft_sbt_badport u_bsnap (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(bsnap_valid),
      .req_hold (!port_open || own_brd_valid || gbad_brd_valid || jbad_brd_valid),
      .brd_valid(bsnap_brd_valid),
      .brd_ready(ird_ready),
      .brd_map  (badrd_map),
      .done     (bsnap_done),
      .map      (bsnap_map)
  );

  wire                 mark_valid;
  wire                 mark_ready;
  wire [`BFT_SB_W-1:0] mark_sb;
  wire [          7:0] mark_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 bad_wr_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_sbt_bad u_bad (
      .clk(clk),
      .rst_n(rst_n),
      .live(port_open),
      .rd_valid(badrd_valid),
      .rd_sb(badrd_sb),
      .rd_map(badrd_map),
      .ird_valid  (pool_brd_valid || gce_brd_valid || gbad_brd_valid || jbad_brd_valid ||
                   bsnap_brd_valid || read_brd_valid),
      .ird_ready(ird_ready),
      .ird_sb     (pool_brd_valid ? pool_brd_sb : gce_brd_valid ? gce_brd_sb :
                   gbad_brd_valid ? gbad_sb : jbad_brd_valid ? jbad_sb :
                   bsnap_brd_valid ? bsnap_sb : read_sb_reg),
      .wr_valid(bad_wr_valid),
      .wr_sb(bad_wr_sb),
      .wr_index(bad_wr_index),
      .wr_bad(bad_wr_bad),
      .mark_valid(mark_valid),
      .mark_ready(mark_ready),
      .mark_sb(mark_sb),
      .mark_index(mark_index),
      .ld_valid(bld_valid && port_open),
      .ld_ready(bld_ready),
      .ld_sb(bld_sb),
      .ld_map(bld_map),
      .wr_overflow(bad_wr_overflow),
      .geom_dies(reg_geom_dies),
      .geom_planes(reg_geom_planes),
      .geom_blocks(reg_geom_blocks),
      .retired_mask(retired_mask),
      .retired_sbs(retired_sbs_reg),
      .pool_change(pool_change_reg),
      .pool_bad_blocks(pool_bad_blocks)
  );

  // -------------------------------------------------------------------------
  // Records and marks: the take first, then the GC erase, then grown bad blocks
  // -------------------------------------------------------------------------
  wire                  pool_rec_valid;
  wire [`BFT_REC_W-1:0] pool_rec_data;
  wire                  gce_rec_valid;
  wire [`BFT_REC_W-1:0] gce_rec_data;
  wire                  rec_in_ready;
  wire [           2:0] rec_count;
  wire                  pool_fail_valid;
  wire [ `BFT_SB_W-1:0] pool_fail_sb;
  wire [           7:0] pool_fail_index;
  wire                  gce_fail_valid;
  wire [ `BFT_SB_W-1:0] gce_fail_sb;
  wire [           7:0] gce_fail_index;

  wire                  rec_other = pool_rec_valid || gce_rec_valid;
  wire                  mark_room = mark_ready && rec_in_ready && !rec_other;
  wire                  pool_fail_ready = mark_room;
  wire                  gce_fail_ready = mark_room && !pool_fail_valid;
  wire                  gce_rec_ready = rec_in_ready && !pool_rec_valid;
  wire                  mark_grown = pool_fail_valid || gce_fail_valid ||
                                     (badmark_valid && port_open);
  assign badmark_ready = mark_room && !pool_fail_valid && !gce_fail_valid && port_open;
  // a restored mark needs no record room, as it makes no record
  assign rmark_ready = mark_ready && !rec_other && !mark_grown && port_open;
  assign mark_valid = mark_grown || (rmark_valid && port_open);
  assign mark_sb = pool_fail_valid ? pool_fail_sb : gce_fail_valid ? gce_fail_sb :
                   badmark_valid ? badmark_sb : rmark_sb;
  assign mark_index = pool_fail_valid ? pool_fail_index : gce_fail_valid ? gce_fail_index :
                      badmark_valid ? badmark_index : rmark_index;
  wire mark_take = mark_grown && mark_room;

  wire rec_push = rec_other || mark_take;
  wire [`BFT_REC_W-1:0] rec_push_data = pool_rec_valid ? pool_rec_data :
      gce_rec_valid ? gce_rec_data : {1'b0, `BFT_RT_BAD_BLOCK, 40'd0, mark_index, mark_sb};

  bft_fifo #(
      .WIDTH(`BFT_REC_W),
      .DEPTH(4)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rec_push),
      .s_ready(rec_in_ready),
      .s_data (rec_push_data),
      .m_valid(srec_valid),
      .m_ready(srec_ready),
      .m_data (srec_data),
      .count  (rec_count)
  );

  // -------------------------------------------------------------------------
  // Erase port: the take's erases first; statuses go back by the op id. A GC erase that
  // was offered and not taken keeps the port until it is, so the payload holds.
  // -------------------------------------------------------------------------
  wire                    pool_ers_valid;
  wire [  `BFT_DIE_W-1:0] pool_ers_die;
  wire [`BFT_BLOCK_W-1:0] pool_ers_block;
  wire [ `BFT_PLANES-1:0] pool_ers_pmask;
  wire [ `BFT_OPID_W-1:0] pool_ers_opid;
  wire                    gce_ers_valid;
  wire [  `BFT_DIE_W-1:0] gce_ers_die;
  wire [`BFT_BLOCK_W-1:0] gce_ers_block;
  wire [ `BFT_PLANES-1:0] gce_ers_pmask;
  wire [ `BFT_OPID_W-1:0] gce_ers_opid;
  wire                    pool_est_ready;
  wire                    gce_est_ready;
  wire                    est_gc = est_opid[`BFT_SB_W];

  reg                     gce_ers_hold_reg;
  wire                    pool_ers_sel = pool_ers_valid && !gce_ers_hold_reg;
  wire                    gce_ers_sel = gce_ers_valid && !pool_ers_sel;

  always @(posedge clk) begin
    if (!rst_n) gce_ers_hold_reg <= 1'b0;
    else gce_ers_hold_reg <= gce_ers_sel && !ers_ready;
  end

  assign ers_valid = pool_ers_sel || gce_ers_sel;
  assign ers_die   = pool_ers_sel ? pool_ers_die : gce_ers_die;
  assign ers_block = pool_ers_sel ? pool_ers_block : gce_ers_block;
  assign ers_pmask = pool_ers_sel ? pool_ers_pmask : gce_ers_pmask;
  assign ers_opid  = pool_ers_sel ? pool_ers_opid : gce_ers_opid;
  assign est_ready = port_open && (est_gc ? gce_est_ready : pool_est_ready);

  // -------------------------------------------------------------------------
  // Free pool
  // -------------------------------------------------------------------------
  wire                     ev_erase_fail;
  wire                     ev_erase_done;
  wire                     ev_freed;
  wire                     gce_erase_fail;
  wire                     gce_erase_done;
  wire                     ret_valid;
  wire [    `BFT_SB_W-1:0] ret_sb;
  wire [`BFT_ECOUNT_W-1:0] ret_ecount;

  bft_sbt_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .geom_dies    (reg_geom_dies),
      .geom_planes  (reg_geom_planes),
      .retired_mask (retired_mask),
      .geom_blocks  (reg_geom_blocks),
      .enable       (counts_open),
      .fmt_apply    (fmt_apply),
      .quiet        (pool_quiet),
      .take_valid   (take_valid),
      .take_ready   (take_ready),
      .take_cold    (take_cold),
      .take_class   (take_class),
      .floor_host   (floor_host),
      .floor_gc     (floor_gc),
      .got_valid    (got_valid),
      .got_sb       (got_sb),
      .ret_valid    (ret_valid),
      .ret_sb       (ret_sb),
      .ret_ecount   (ret_ecount),
      .ld_valid     (sel_sld),
      .ld_sb        (sld_sb),
      .ld_free      (sld_state == `BFT_SBS_FREE),
      .ld_ecount    (sld_ecount),
      .swp_valid    (res_valid && (res_op == `BFT_STO_SWEEP)),
      .swp_sb       (res_sb),
      .swp_free     (res_old[`BFT_SBE_STATE] == `BFT_SBS_FREE),
      .swp_ecount   (res_old[`BFT_SBE_ECOUNT]),
      .tbl_valid    (pool_tbl_valid),
      .tbl_ready    (sel_pool),
      .tbl_op       (pool_tbl_op),
      .tbl_sb       (pool_tbl_sb),
      .res_valid    (res_valid),
      .res_op       (res_op),
      .res_sb       (res_sb),
      .res_unclean  (res_old[`BFT_SBE_UNCLEAN]),
      .res_ecount   (res_new[`BFT_SBE_ECOUNT]),
      .brd_valid    (pool_brd_valid),
      .brd_ready    (ird_ready),
      .brd_sb       (pool_brd_sb),
      .brd_map      (badrd_map),
      .ers_valid    (pool_ers_valid),
      .ers_ready    (ers_ready && !gce_ers_hold_reg),
      .ers_die      (pool_ers_die),
      .ers_block    (pool_ers_block),
      .ers_pmask    (pool_ers_pmask),
      .ers_opid     (pool_ers_opid),
      .est_valid    (est_valid && !est_gc),
      .est_ready    (pool_est_ready),
      .est_status   (est_status),
      .est_die      (est_die),
      .est_plane    (est_plane),
      .fail_valid   (pool_fail_valid),
      .fail_ready   (pool_fail_ready),
      .fail_sb      (pool_fail_sb),
      .fail_index   (pool_fail_index),
      .rec_valid    (pool_rec_valid),
      .rec_ready    (rec_in_ready),
      .rec_data     (pool_rec_data),
      .rec_empty    (rec_count == 3'd0),
      .free_count   (sbt_free_count),
      .ev_erase_fail(ev_erase_fail),
      .ev_erase_done(ev_erase_done),
      .ev_freed     (ev_freed)
  );

  // the pool takes a recovery load only with no take between its find and its table step
  assign pool_idle = pool_quiet;

  // -------------------------------------------------------------------------
  // GC erase
  // -------------------------------------------------------------------------
  // The victim that bft_gc hands over is always erased, with op id {ERASE, 1, sb} so that its
  // statuses are told apart from a take's, and goes back to the pool unless it was retired.
  wire gce_done;
  wire gce_retire;

  bft_sbt_erase #(
      .START_OP    (`BFT_STO_GC_START),
      .FINAL_OP    (`BFT_STO_GC_FREE),
      .OPID_KIND   (3'd1),
      .ALWAYS_ERASE(1)
  ) u_gce (
      .clk          (clk),
      .rst_n        (rst_n),
      .geom_dies    (reg_geom_dies),
      .geom_planes  (reg_geom_planes),
      .retired_mask (retired_mask),
      .idle         (gce_quiet),
      .start_valid  (gce_valid && gce_ready),
      .start_sb     (gce_sb),
      .done_valid   (gce_done),
      .done_retire  (gce_retire),
      .done_sb      (ret_sb),
      .done_ecount  (ret_ecount),
      .tbl_valid    (gce_tbl_valid),
      .tbl_ready    (sel_gce),
      .tbl_op       (gce_tbl_op),
      .tbl_sb       (gce_tbl_sb),
      .res_valid    (res_valid),
      .res_op       (res_op),
      .res_sb       (res_sb),
      .res_unclean  (res_old[`BFT_SBE_UNCLEAN]),
      .res_ecount   (res_new[`BFT_SBE_ECOUNT]),
      .brd_valid    (gce_brd_valid),
      .brd_ready    (ird_ready && !pool_brd_valid),
      .brd_sb       (gce_brd_sb),
      .brd_map      (badrd_map),
      .ers_valid    (gce_ers_valid),
      .ers_ready    (ers_ready && !pool_ers_sel),
      .ers_die      (gce_ers_die),
      .ers_block    (gce_ers_block),
      .ers_pmask    (gce_ers_pmask),
      .ers_opid     (gce_ers_opid),
      .est_valid    (est_valid && est_gc),
      .est_ready    (gce_est_ready),
      .est_status   (est_status),
      .est_die      (est_die),
      .est_plane    (est_plane),
      .fail_valid   (gce_fail_valid),
      .fail_ready   (gce_fail_ready),
      .fail_sb      (gce_fail_sb),
      .fail_index   (gce_fail_index),
      .rec_valid    (gce_rec_valid),
      .rec_ready    (gce_rec_ready),
      .rec_data     (gce_rec_data),
      .rec_empty    (rec_count == 3'd0),
      .ev_erase_fail(gce_erase_fail),
      .ev_erase_done(gce_erase_done)
  );

  assign gce_ready = counts_open && gce_quiet;
  assign ret_valid = gce_done && !gce_retire;

  // -------------------------------------------------------------------------
  // Entry reads: table row, then the bad map and its population count. The
  // debug port sends a pulse, which waits in a flag, and the snapshot port
  // holds valid until its done pulse. When both wait, the port that did not
  // go last goes next. A snapshot request is blocked from its answer until
  // valid drops, so one valid period is answered once. The summary passes of
  // bft_jrnl read entries on a port of the same kind, taken when neither of
  // the others waits, and get the answer on the snapshot data.
  // -------------------------------------------------------------------------
  localparam [2:0] D_IDLE = 3'd0;
  localparam [2:0] D_TABLE = 3'd1;
  localparam [2:0] D_TRES = 3'd2;
  localparam [2:0] D_BAD = 3'd3;
  localparam [2:0] D_BCAP = 3'd4;
  localparam [2:0] D_SUM = 3'd5;
  localparam [2:0] D_DONE = 3'd6;

  reg  [          2:0] read_state_reg;
  reg                  read_snap_reg;
  reg                  read_jsnap_reg;
  reg                  jsnap_block_reg;
  reg                  last_snap_reg;
  reg                  dbg_pend_reg;
  reg  [`BFT_SB_W-1:0] dbg_sb_reg;
  reg                  snap_block_reg;
  reg  [         47:0] read_row_reg;
  // the row keeps 22 bits for the count, zero above the count width
  wire [         21:0] read_count = res_old[21:0];
  reg  [          4:0] read_part_reg                                                    [0:15];
  reg  [          8:0] read_bad_reg;
  reg  [         63:0] read_data_reg;
  reg  [`BFT_PUA_W-1:0] read_sum_reg;

  wire                 snap_req = ssnap_valid && !snap_block_reg && port_open;
  wire                 dbg_req = dbg_pend_reg && port_open;
  wire                 jsnap_req = jsnap_valid && !jsnap_block_reg && port_open;
  wire                 read_start = (read_state_reg == D_IDLE) && (snap_req || dbg_req || jsnap_req);
  wire                 pick_jsnap = !snap_req && !dbg_req;
  wire                 pick_snap = snap_req && (!dbg_req || !last_snap_reg);

  assign read_tbl_valid = read_state_reg == D_TABLE;
  assign read_brd_valid = (read_state_reg == D_BAD) && !pool_brd_valid && !gce_brd_valid &&
                          !gbad_brd_valid && !jbad_brd_valid &&
                          !bsnap_brd_valid;

  reg [4:0] part_next[0:15];
  reg [8:0] sum_next;
  integer p;
  integer b;
  always @(*) begin
    for (p = 0; p < 16; p = p + 1) begin
      part_next[p] = 5'd0;
      for (b = 0; b < 16; b = b + 1) part_next[p] = part_next[p] + {4'd0, badrd_map[p*16+b]};
    end
    sum_next = 9'd0;
    for (p = 0; p < 16; p = p + 1) sum_next = sum_next + {4'd0, read_part_reg[p]};
  end

  // requests
  always @(posedge clk) begin
    if (!rst_n) begin
      dbg_pend_reg    <= 1'b0;
      snap_block_reg  <= 1'b0;
      jsnap_block_reg <= 1'b0;
      last_snap_reg   <= 1'b0;
    end else begin
      if ((read_state_reg == D_DONE) && read_jsnap_reg) jsnap_block_reg <= 1'b1;
      else if (!jsnap_valid) jsnap_block_reg <= 1'b0;

      if (dbg_sbt_valid && port_open) dbg_pend_reg <= 1'b1;
      else if (read_start && !pick_snap && !pick_jsnap) dbg_pend_reg <= 1'b0;

      if ((read_state_reg == D_DONE) && read_snap_reg) snap_block_reg <= 1'b1;
      else if (!ssnap_valid) snap_block_reg <= 1'b0;

      if (read_start && !pick_jsnap) last_snap_reg <= pick_snap;
    end
  end

  always @(posedge clk) begin
    if (dbg_sbt_valid) dbg_sb_reg <= dbg_sbt_sb;
  end

  // read sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      read_state_reg <= D_IDLE;
      read_snap_reg  <= 1'b0;
      read_jsnap_reg <= 1'b0;
    end else begin
      case (read_state_reg)
        D_IDLE: begin
          if (read_start) begin
            read_state_reg <= D_TABLE;
            read_snap_reg  <= pick_snap;
            read_jsnap_reg <= pick_jsnap;
          end
        end
        D_TABLE: if (sel_read) read_state_reg <= D_TRES;
        D_TRES:  if (res_valid && res_op == `BFT_STO_READ) read_state_reg <= D_BAD;
        D_BAD:   if (read_brd_valid && ird_ready) read_state_reg <= D_BCAP;
        D_BCAP:  read_state_reg <= D_SUM;
        D_SUM:   read_state_reg <= D_DONE;
        default: read_state_reg <= D_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (read_start) read_sb_reg <= pick_snap ? ssnap_sb : pick_jsnap ? jsnap_sb : dbg_sb_reg;
    if (read_state_reg == D_TRES && res_valid)
      read_sum_reg <= res_old[`BFT_SBE_SUM_OK] ? res_old[`BFT_SBE_SUM_PUA] : `BFT_MAP_UNMAPPED;
    if (read_state_reg == D_TRES && res_valid)
      read_row_reg <= {
        res_old[`BFT_SBE_ECOUNT],
        5'd0,
        read_count[21:20],
        res_old[`BFT_SBE_UNCLEAN],
        res_old[`BFT_SBE_STATE],
        read_count[19:0]
      };
    if (read_state_reg == D_BCAP) begin
      for (p = 0; p < 16; p = p + 1) read_part_reg[p] <= part_next[p];
    end
    if (read_state_reg == D_SUM) read_bad_reg <= sum_next;
    if (read_state_reg == D_DONE)
      read_data_reg <= {8'd0, read_bad_reg[8] ? 8'hFF : read_bad_reg[7:0], read_row_reg};
  end

  // done rises with the data register loaded
  reg dbg_done_reg;
  reg snap_done_reg;
  reg jsnap_done_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      dbg_done_reg   <= 1'b0;
      snap_done_reg  <= 1'b0;
      jsnap_done_reg <= 1'b0;
    end else begin
      dbg_done_reg   <= (read_state_reg == D_DONE) && !read_snap_reg && !read_jsnap_reg;
      snap_done_reg  <= (read_state_reg == D_DONE) && read_snap_reg;
      jsnap_done_reg <= (read_state_reg == D_DONE) && read_jsnap_reg;
    end
  end

  assign jsnap_done = jsnap_done_reg;

  assign dbg_sbt_done = dbg_done_reg;
  assign dbg_sbt_data = read_data_reg;
  assign ssnap_done   = snap_done_reg;
  assign ssnap_data   = read_data_reg;
  assign ssnap_sum    = read_sum_reg;

  // -------------------------------------------------------------------------
  // Sweep tap for wear leveling: each swept row as it was read
  // -------------------------------------------------------------------------
  reg                     swp_valid_reg;
  reg [    `BFT_SB_W-1:0] swp_sb_reg;
  reg [   `BFT_SBS_W-1:0] swp_state_reg;
  reg [`BFT_ECOUNT_W-1:0] swp_ecount_reg;
  reg [             15:0] swp_close_reg;

  always @(posedge clk) begin
    if (!rst_n) swp_valid_reg <= 1'b0;
    else swp_valid_reg <= res_valid && (res_op == `BFT_STO_SWEEP);
    swp_sb_reg     <= res_sb;
    swp_state_reg  <= res_old[`BFT_SBE_STATE];
    swp_ecount_reg <= res_old[`BFT_SBE_ECOUNT];
    swp_close_reg  <= res_old[`BFT_SBE_CLOSE];
  end

  assign swp_valid  = swp_valid_reg;
  assign swp_sb     = swp_sb_reg;
  assign swp_state  = swp_state_reg;
  assign swp_ecount = swp_ecount_reg;
  assign swp_close  = swp_close_reg;

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  reg [`BFT_SBT_EVT_W-1:0] events_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`BFT_SBT_EVT_W{1'b0}};
    end else begin
      events_reg[`BFT_BEV_ERASE_FAIL] <= ev_erase_fail || gce_erase_fail;
      events_reg[`BFT_BEV_SB_FREED]   <= ev_freed;
      events_reg[`BFT_BEV_ERASE_DONE] <= ev_erase_done || gce_erase_done;
      events_reg[`BFT_BEV_BAD_MARK]   <= mark_take;
      events_reg[`BFT_BEV_SB_RETIRED] <= res_valid && (res_op == `BFT_STO_RETIRE);
    end
  end

  assign sbt_events = events_reg;

endmodule
