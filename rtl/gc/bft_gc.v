// Garbage collector. Two victim contexts run at once, one per half of the GC staging area.
// A victim's summary units are read into its half from the address kept in its table entry,
// streamed and looked up in the map, and each unit the map still holds at the victim address is
// read into a GC buffer and placed on a GC stream through a write-buffer slot. A victim without a
// summary address, whose summary reads UNCORRECTABLE or whose count outlives its summary pass is
// found by a scan of the map region instead. Once the victim is empty and every relocation has
// resolved, the erase waits for the host read fence and for the journal to be durable up to that
// point.
`include "bft_defs.vh"

module bft_gc (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [                6:0] reg_geom_dies,
    input  wire [                2:0] reg_geom_planes,
    input  wire [               11:0] reg_geom_pages,
    input  wire [               27:0] reg_l2p_base,
    input  wire [               27:0] reg_p2l_base,
    input  wire [  `BFT_HANDLE_W-1:0] reg_gc_buf_base,
    input  wire [               15:0] reg_gc_buf_count,
    input  wire [               30:0] reg_user_capacity,
    // victims are chosen only once REPLAY has rebuilt the counts
    input  wire                       cfg_io_enable,
    // committed GC_TUNE
    input  wire [                7:0] gc_low,
    input  wire [                7:0] gc_high,
    input  wire [                7:0] gc_reserve,
    input  wire                       gc_policy,
    // superblock table
    input  wire [        `BFT_SB_W:0] sbt_free_count,
    // a superblock waits in the priority queue
    input  wire                       prio_wait,
    output wire                       vic_req_valid,
    input  wire                       vic_req_ready,
    output wire                       vic_req_policy,
    output wire                       vic_req_prio,
    output wire                       vic_req_named,
    output wire [      `BFT_SB_W-1:0] vic_req_sb,
    output wire [  `BFT_VCOUNT_W-1:0] vic_req_gain,
    input  wire                       vic_rsp_valid,
    input  wire                       vic_rsp_none,
    input  wire [      `BFT_SB_W-1:0] vic_rsp_sb,
    input  wire [  `BFT_VCOUNT_W-1:0] vic_rsp_count,
    input  wire                       vic_rsp_cold,
    input  wire                       vic_rsp_sum_ok,
    input  wire [     `BFT_PUA_W-1:0] vic_rsp_sum_pua,
    input  wire                       vzero_valid,
    input  wire [      `BFT_SB_W-1:0] vzero_sb,
    // named victims of bft_wl, with the die filter of a drain, and the release of a drained one
    input  wire                       wlv_valid,
    output wire                       wlv_ready,
    input  wire [      `BFT_SB_W-1:0] wlv_sb,
    input  wire                       wlv_drain,
    input  wire [      `BFT_DIES-1:0] retired_mask,
    output wire                       wlv_done,
    output wire                       wlv_taken,
    output wire                       drain_unit,
    output wire                       vrel_valid,
    input  wire                       vrel_ready,
    output wire [      `BFT_SB_W-1:0] vrel_sb,
    output wire                       gce_valid,
    input  wire                       gce_ready,
    output wire [      `BFT_SB_W-1:0] gce_sb,
    output wire                       gbad_valid,
    output wire [      `BFT_SB_W-1:0] gbad_sb,
    input  wire                       gbad_done,
    input  wire [  `BFT_BADMAP_W-1:0] gbad_map,
    output wire                       gcnt_valid,
    input  wire                       gcnt_ready,
    output wire [      `BFT_SB_W-1:0] gcnt_sb,
    output wire [        `BFT_SB_W:0] floor_host,
    output wire [        `BFT_SB_W:0] floor_gc,
    // write buffer
    input  wire                       gslot_valid,
    output wire                       gslot_ready,
    input  wire [    `BFT_SLOT_W-1:0] gslot_id,
    output wire                       gsinit_valid,
    input  wire                       gsinit_ready,
    output wire [    `BFT_SLOT_W-1:0] gsinit_slot,
    output wire [     `BFT_GMI_W-1:0] gsinit_gmi,
    output wire [  `BFT_HANDLE_W-1:0] gsinit_handle,
    output wire [     `BFT_PUA_W-1:0] gsinit_expect,
    output wire                       gsinit_cold,
    // map cache
    output wire                       gc_map_valid,
    input  wire                       gc_map_ready,
    output wire [     `BFT_MOP_W-1:0] gc_map_op,
    output wire [     `BFT_GMI_W-1:0] gc_map_gmi,
    output wire [     `BFT_PUA_W-1:0] gc_map_value,
    output wire [     `BFT_PUA_W-1:0] gc_map_expect,
    output wire [    `BFT_MCTX_W-1:0] gc_map_ctx,
    input  wire                       mres_valid,
    input  wire [     `BFT_MCL_W-1:0] mres_client,
    input  wire [     `BFT_MOP_W-1:0] mres_op,
    input  wire [     `BFT_GMI_W-1:0] mres_gmi,
    input  wire [     `BFT_PUA_W-1:0] mres_old,
    input  wire                       mres_ok,
    input  wire [    `BFT_MCTX_W-1:0] mres_ctx,
    output wire                       gc_mres_ready,
    // scheduler
    output wire                       gcr_valid,
    input  wire                       gcr_ready,
    output wire [     `BFT_PUA_W-1:0] gcr_pua,
    output wire [    `BFT_OPID_W-1:0] gcr_opid,
    output wire [  `BFT_HANDLE_W-1:0] gcr_ref,
    output wire                       gcr_kind,
    input  wire                       gst_valid,
    output wire                       gst_ready,
    input  wire [    `BFT_OPID_W-1:0] gst_opid,
    input  wire [                3:0] gst_status,
    // DDR client
    output wire                       m_ddr_ar_valid,
    input  wire                       m_ddr_ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_ar_len,
    input  wire                       m_ddr_r_valid,
    output wire                       m_ddr_r_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] m_ddr_r_data,
    input  wire                       m_ddr_r_last,
    input  wire                       m_ddr_r_err,
    output wire                       m_ddr_aw_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // GC never writes DDR
    input  wire                       m_ddr_aw_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                       m_ddr_w_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_ddr_w_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                       m_ddr_w_last,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_ddr_b_valid,
    input  wire                       m_ddr_b_err,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_ddr_b_ready,
    // erase gate
    output wire                       rfence_req,
    input  wire                       rfence_done,
    input  wire [               31:0] jrnl_append_count,
    input  wire [               31:0] jrnl_durable_count,
    // running counts of the write buffer's count queue, for the settle of a victim's count
    input  wire [               15:0] wcnt_pairs_in,
    input  wire [               15:0] wcnt_pairs_out,
    // pacing
    output wire                       pace_allow,
    input  wire                       pace_spend,
    input  wire                       pace_wait,
    output wire                       pace_stop,
    // superblocks that admitted host units still have to take
    input  wire [                4:0] host_need,
    input  wire [                2:0] host_owe,
    input  wire                       host_fit,
    input  wire                       mj_parked,
    // pad the partial GC groups: every victim waits for the flips of its last relocations
    output wire                       gc_pad,
    output wire [  `BFT_GC_EVT_W-1:0] gc_events
);

  localparam V_IDLE = 4'd0;
  localparam V_WALKQ = 4'd1;
  localparam V_WALKST = 4'd2;
  localparam V_WALK = 4'd3;
  localparam V_SUMWAIT = 4'd4;
  localparam V_SCANQ = 4'd5;
  localparam V_CLEAN = 4'd6;
  localparam V_SCAN = 4'd7;
  localparam V_DRAIN = 4'd8;
  localparam V_FENCEQ = 4'd9;
  localparam V_FENCE = 4'd10;
  localparam V_DURABLE = 4'd11;
  localparam V_ERASE = 4'd12;
  localparam V_BADRD = 4'd13;
  localparam V_RELEASE = 4'd14;
  localparam V_SETTLE = 4'd15;

  localparam SUM_INFLIGHT = 32;
  // settle steps: take the mark, wait for the count queues, then cover the table pipeline
  localparam [3:0] SETTLE_MARK = 4'd0;
  localparam [3:0] SETTLE_QUEUE = 4'd1;
  localparam [3:0] SETTLE_END = 4'd10;
  // a held victim waits for a flip or drop since the start of its last pass
  localparam [3:0] SETTLE_HOLD = 4'd11;
  localparam BACKOFF = 10'd1023;
  localparam [27:0] STAGE_OFFSET = 28'h001_0000;
  localparam [27:0] STAGE_HALF = 28'h000_1000;

  // -------------------------------------------------------------------------
  // Victim contexts
  // -------------------------------------------------------------------------
  reg  [           3:0] state_reg                      [0:1];
  reg  [ `BFT_SB_W-1:0] sb_reg                         [0:1];
  reg  [`BFT_PUA_W-1:0] sum_pua_reg                    [0:1];
  reg  [           1:0] cold_reg;
  reg  [           1:0] map_scan_reg;
  reg  [           1:0] zero_reg;
  reg  [           1:0] sum_bad_reg;
  reg  [           6:0] sum_out_reg                    [0:1];
  reg  [           6:0] lk_cnt_reg                     [0:1];
  reg  [           9:0] rl_cnt_reg                     [0:1];
  reg  [          31:0] taken_reg                      [0:1];
  reg  [           3:0] settle_step_reg                [0:1];
  reg  [          15:0] settle_mark_reg                [0:1];
  reg  [          15:0] pass_mark_reg                  [0:1];
  reg  [          12:0] hold_wait_reg                  [0:1];
  // a lookup saw a write-buffer slot, or a relocation lost its entry to the host
  reg  [           1:0] held_reg;
  reg  [           1:0] rescan_reg;
  reg  [           1:0] settled_reg;

  // a victim is empty once vzero came for it, or its count was zero at selection
  wire [           1:0] zero_now;
  wire [           1:0] zero_vec = zero_reg | zero_now;

  assign zero_now[0] = vzero_valid && (vzero_sb == sb_reg[0]) && (state_reg[0] != V_IDLE);
  assign zero_now[1] = vzero_valid && (vzero_sb == sb_reg[1]) && (state_reg[1] != V_IDLE);

  wire walk_busy;
  wire scan_busy;
  wire scan_done;
  wire gc_run;

  // one owner at a time for the walker, the scan engine, the fence and the erase port
  wire [1:0] in_walkq = {state_reg[1] == V_WALKQ, state_reg[0] == V_WALKQ};
  wire [1:0] in_walkst = {state_reg[1] == V_WALKST, state_reg[0] == V_WALKST};
  wire [1:0] in_badrd = {state_reg[1] == V_BADRD, state_reg[0] == V_BADRD};
  wire [1:0] in_scanq = {state_reg[1] == V_SCANQ, state_reg[0] == V_SCANQ};
  wire [1:0] in_clean = {state_reg[1] == V_CLEAN, state_reg[0] == V_CLEAN};
  wire [1:0] in_fenceq = {state_reg[1] == V_FENCEQ, state_reg[0] == V_FENCEQ};
  wire [1:0] in_fence = {state_reg[1] == V_FENCE, state_reg[0] == V_FENCE};
  wire [1:0] in_erase = {state_reg[1] == V_ERASE, state_reg[0] == V_ERASE};
  wire [1:0] in_idle = {state_reg[1] == V_IDLE, state_reg[0] == V_IDLE};
  wire [1:0] in_release = {state_reg[1] == V_RELEASE, state_reg[0] == V_RELEASE};

  wire walk_free = !walk_busy && !(|in_walkst) && !(|in_badrd);
  wire [1:0] walk_grant = walk_free ? (in_walkq[0] ? 2'b01 : {in_walkq[1], 1'b0}) : 2'b00;
  wire scan_free = !scan_busy && !(|in_clean);
  wire [1:0] scan_grant = scan_free ? (in_scanq[0] ? 2'b01 : {in_scanq[1], 1'b0}) : 2'b00;
  wire fence_free = !(|in_fence);
  wire [1:0] fence_grant = fence_free ? (in_fenceq[0] ? 2'b01 : {in_fenceq[1], 1'b0}) : 2'b00;
  // An offered erase keeps its context until taken, even if the other one reaches V_ERASE
  reg erase_hold_reg;
  reg erase_held_reg;
  wire erase_pick = erase_hold_reg ? erase_held_reg : (in_erase[0] ? 1'b0 : 1'b1);

  // -------------------------------------------------------------------------
  // Victim requests
  // -------------------------------------------------------------------------
  reg req_valid_reg;
  reg rsp_wait_reg;
  reg [9:0] backoff_reg;
  // a cost-benefit request turned down for gain is asked again at once as greedy
  reg greedy_reg;
  reg rsp_greedy_reg;
  // no closed superblock passes the gain check
  reg starved_reg;
  wire [`BFT_VCOUNT_W-1:0] min_gain;
  wire [`BFT_VCOUNT_W-1:0] full_gain;
  reg [`BFT_VCOUNT_W-1:0] req_gain_reg;
  reg req_zero_reg;
  reg rsp_zero_reg;
  reg req_only_reg;
  reg rsp_only_reg;
  wire gc_room_two;
  wire drain_room;

  wire req_fire = vic_req_valid && vic_req_ready;
  wire got_victim = vic_rsp_valid && !vic_rsp_none;
  wire target = !in_idle[0];

  // Near the GC floor a second victim with units to move is not started, since both could
  // wait for a GC stream superblock that the pool no longer has. The free context then asks
  // with a gain of the whole capacity, which only the lowest count class passes, so an empty
  // superblock can still reach its erase.
  wire other_moving = !in_idle[!target] && !zero_vec[!target];
  wire zero_only = other_moving && !gc_room_two;

  // There is one scan engine, so a victim taken while the other context still walks or scans
  // would only wait for it, held out of the pool and chosen before the host had emptied it
  // further. Its request waits until the other context has streamed its last lookup.
  wire [1:0] scanning;
  assign scanning[0] = (state_reg[0] == V_BADRD) ||
      ((state_reg[0] != V_IDLE) && (state_reg[0] < V_DRAIN));
  assign scanning[1] = (state_reg[1] == V_BADRD) ||
      ((state_reg[1] != V_IDLE) && (state_reg[1] < V_DRAIN));
  wire scan_clear = !scanning[!target] || zero_only || prio_wait;

  // A superblock queued for priority GC is collected whatever the pool holds. Outside the
  // watermarks we ask with a gain above the capacity, which no ordinary victim meets.
  wire prio_only = prio_wait && !gc_run;

  // -------------------------------------------------------------------------
  // Named victims of bft_wl: one at a time, sent on the next victim request
  // whatever the pool, and answered when refused or when its context ends
  // -------------------------------------------------------------------------
  reg named_live_reg;
  reg named_sent_reg;
  reg named_drain_reg;
  reg [`BFT_SB_W-1:0] named_sb_reg;
  reg req_named_reg;
  reg [`BFT_SB_W-1:0] req_sb_reg;
  reg rsp_named_reg;
  reg wlv_done_reg;
  reg wlv_taken_reg;
  reg [1:0] ctx_named_reg;
  reg [1:0] ctx_drain_reg;
  // A wear-leveling victim waits while the pool needs GC. A drain victim waits only for room
  // above the reserve, and holds the host back meanwhile.
  wire drain_wait = named_live_reg && !named_sent_reg && named_drain_reg;
  wire named_want = named_live_reg && !named_sent_reg && (named_drain_reg ? drain_room : !gc_run);
  wire named_none = vic_rsp_valid && vic_rsp_none && rsp_named_reg;
  wire release_pick = !in_release[0];
  wire vrel_fire = vrel_valid && vrel_ready;
  wire gce_done = gce_valid && gce_ready;
  wire                 named_end = (vrel_fire && ctx_named_reg[release_pick]) ||
                                   (gce_done && ctx_named_reg[erase_pick]);

  assign wlv_ready = rst_n && !named_live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      named_live_reg <= 1'b0;
      named_sent_reg <= 1'b0;
      rsp_named_reg  <= 1'b0;
      rsp_greedy_reg <= 1'b0;
      wlv_done_reg   <= 1'b0;
      wlv_taken_reg  <= 1'b0;
    end else begin
      wlv_done_reg  <= named_none || named_end;
      wlv_taken_reg <= named_end;
      if (wlv_valid && wlv_ready) begin
        named_live_reg <= 1'b1;
        named_sent_reg <= 1'b0;
      end else if (named_none || named_end) begin
        named_live_reg <= 1'b0;
      end
      if (req_fire && req_named_reg) named_sent_reg <= 1'b1;
      if (req_fire) rsp_named_reg <= req_named_reg;
      if (req_fire) rsp_greedy_reg <= !vic_req_policy;
    end
  end

  always @(posedge clk) begin
    if (wlv_valid && wlv_ready) begin
      named_sb_reg    <= wlv_sb;
      named_drain_reg <= wlv_drain;
    end
  end

  assign wlv_done       = wlv_done_reg;
  assign wlv_taken      = wlv_taken_reg;
  assign vrel_valid     = |in_release;
  assign vrel_sb        = sb_reg[release_pick];

  assign vic_req_valid  = req_valid_reg;
  assign vic_req_policy = gc_policy && !greedy_reg;
  assign vic_req_gain   = req_gain_reg;
  assign vic_req_prio   = !req_zero_reg;
  assign vic_req_named  = req_named_reg;
  assign vic_req_sb     = req_sb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_named_reg <= 1'b0;
      rsp_wait_reg  <= 1'b0;
      backoff_reg   <= 10'd0;
      greedy_reg    <= 1'b0;
      starved_reg   <= 1'b0;
      req_zero_reg  <= 1'b0;
      rsp_zero_reg  <= 1'b0;
      req_only_reg  <= 1'b0;
      rsp_only_reg  <= 1'b0;
    end else begin
      if (req_fire) begin
        req_valid_reg <= 1'b0;
      end else if (!req_valid_reg && cfg_io_enable && (|in_idle) && !rsp_wait_reg &&
                   (named_want || ((gc_run || prio_wait) && (backoff_reg == 10'd0) && scan_clear))) begin
        req_valid_reg <= 1'b1;
        req_named_reg <= named_want;
        req_sb_reg    <= named_sb_reg;
        req_gain_reg  <= zero_only ? full_gain : (prio_only ? {`BFT_VCOUNT_W{1'b1}} : min_gain);
        req_zero_reg  <= zero_only && !named_want;
        req_only_reg  <= prio_only && !zero_only && !named_want;
      end
      if (req_fire) rsp_wait_reg <= 1'b1;
      else if (vic_rsp_valid) rsp_wait_reg <= 1'b0;
      if (req_fire) rsp_zero_reg <= req_zero_reg;
      if (req_fire) rsp_only_reg <= req_only_reg;
      if (vic_rsp_valid && vic_rsp_none && !rsp_named_reg && !rsp_greedy_reg && !rsp_only_reg) begin
        greedy_reg <= 1'b1;
      end else if (vic_rsp_valid) begin
        greedy_reg <= 1'b0;
      end
      if (vic_rsp_valid && vic_rsp_none && !rsp_named_reg && rsp_greedy_reg && !rsp_zero_reg &&
          !rsp_only_reg)
        starved_reg <= 1'b1;
      else if (got_victim || !gc_run) starved_reg <= 1'b0;
      if (vic_rsp_valid && vic_rsp_none && !rsp_named_reg && (rsp_greedy_reg || rsp_only_reg))
        backoff_reg <= BACKOFF;
      else if (backoff_reg != 10'd0) backoff_reg <= backoff_reg - 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Summary walker and its reads
  // -------------------------------------------------------------------------
  wire                     walk_victim = walk_grant[1];
  reg                      walk_owner_reg;
  wire                     sum_rd_valid;
  wire                     sum_rd_ready;
  wire [   `BFT_PUA_W-1:0] sum_rd_pua;
  wire [  `BFT_OPID_W-1:0] sum_rd_opid;
  wire [`BFT_HANDLE_W-1:0] sum_rd_ref;
  wire                     walk_start = |in_walkst;
  wire                     walk_start_victim = in_walkst[1];

  always @(posedge clk) begin
    if (|walk_grant) walk_owner_reg <= walk_victim;
  end

  // The summary is walked in the placement order of the superblock that holds it, named by the
  // block field of its address, so that superblock's bad map is read. The read is a held request
  // to the superblock table, answered by a done pulse.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BFT_PUA_W-1:0] badrd_pua = sum_pua_reg[in_badrd[1]];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BFT_PUA_W-1:0] walk_pua = sum_pua_reg[walk_start_victim];
  assign gbad_valid = |in_badrd;
  assign gbad_sb    = badrd_pua[`BFT_PUA_BLOCK];

  bft_gc_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .reg_geom_pages (reg_geom_pages),
      .start_valid    (walk_start),
      .start_victim   (walk_start_victim),
      .start_pua      (walk_pua),
      .start_bad      (gbad_map),
      .start_stage    (reg_p2l_base + STAGE_OFFSET + (walk_start_victim ? STAGE_HALF : 28'd0)),
      .busy           (walk_busy),
      .hold           (sum_out_reg[walk_owner_reg] >= SUM_INFLIGHT),
      .rd_valid       (sum_rd_valid),
      .rd_ready       (sum_rd_ready),
      .rd_pua         (sum_rd_pua),
      .rd_opid        (sum_rd_opid),
      .rd_ref         (sum_rd_ref)
  );

  // -------------------------------------------------------------------------
  // Scan engine
  // -------------------------------------------------------------------------
  reg [11:0] map_extents_reg;
  reg clean_req_reg;
  reg scan_owner_reg;
  wire clean_done = mres_valid && (mres_client == `BFT_MCL_GC) && (mres_op == `BFT_MOP_CLEAN_ALL);

  always @(posedge clk) begin
    map_extents_reg <= {1'b0, reg_user_capacity[30:20]} + {11'd0, |reg_user_capacity[19:0]};
  end

  // a summary scan starts from the queue, a map scan once its CLEAN_ALL is done
  wire scan_start_sum = (|scan_grant) && !map_scan_reg[scan_grant[1]] && !zero_vec[scan_grant[1]];
  wire clean_victim = in_clean[1];
  wire scan_start_map = (|in_clean) && clean_done && !clean_req_reg && !zero_vec[clean_victim];
  wire scan_start = scan_start_sum || scan_start_map;
  wire scan_victim = scan_start_map ? clean_victim : scan_grant[1];

  always @(posedge clk) begin
    if (scan_start) scan_owner_reg <= scan_victim;
  end

  wire                   lk_valid;
  wire                   lk_ready;
  wire [ `BFT_GMI_W-1:0] lk_gmi;
  wire [`BFT_MCTX_W-1:0] lk_ctx;
  wire                   lk_allow;

  bft_gc_scan u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .reg_geom_pages (reg_geom_pages),
      .reg_l2p_base   (reg_l2p_base),
      .map_extents    (map_extents_reg),
      .start_valid    (scan_start),
      .start_map      (scan_start_map),
      .start_victim   (scan_victim),
      .start_sb       (sb_reg[scan_victim]),
      .start_stage    (reg_p2l_base + STAGE_OFFSET + (scan_victim ? STAGE_HALF : 28'd0)),
      .abort          (zero_reg[scan_owner_reg]),
      .busy           (scan_busy),
      .done           (scan_done),
      .lk_allow       (lk_allow),
      .lk_valid       (lk_valid),
      .lk_ready       (lk_ready),
      .lk_gmi         (lk_gmi),
      .lk_ctx         (lk_ctx),
      .m_ddr_ar_valid (m_ddr_ar_valid),
      .m_ddr_ar_ready (m_ddr_ar_ready),
      .m_ddr_ar_addr  (m_ddr_ar_addr),
      .m_ddr_ar_len   (m_ddr_ar_len),
      .m_ddr_r_valid  (m_ddr_r_valid),
      .m_ddr_r_ready  (m_ddr_r_ready),
      .m_ddr_r_data   (m_ddr_r_data),
      .m_ddr_r_last   (m_ddr_r_last),
      .m_ddr_r_err    (m_ddr_r_err)
  );

  assign m_ddr_aw_valid = 1'b0;
  assign m_ddr_aw_addr  = {`BFT_DDR_ADDR_W{1'b0}};
  assign m_ddr_aw_len   = {`BFT_DDR_LEN_W{1'b0}};
  assign m_ddr_w_valid  = 1'b0;
  assign m_ddr_w_data   = {`BFT_DDR_DATA_W{1'b0}};
  assign m_ddr_w_strb   = {`BFT_DDR_STRB_W{1'b0}};
  assign m_ddr_w_last   = 1'b0;
  assign m_ddr_b_ready  = rst_n;

  // -------------------------------------------------------------------------
  // Relocation
  // -------------------------------------------------------------------------
  wire                     rel_rd_valid;
  wire                     rel_rd_ready;
  wire [   `BFT_PUA_W-1:0] rel_rd_pua;
  wire [  `BFT_OPID_W-1:0] rel_rd_opid;
  wire [`BFT_HANDLE_W-1:0] rel_rd_ref;
  wire                     rel_st_ready;
  wire                     cas_valid;
  wire                     cas_ready;
  wire [   `BFT_GMI_W-1:0] cas_gmi;
  wire [   `BFT_PUA_W-1:0] cas_expect;
  wire [  `BFT_MCTX_W-1:0] cas_ctx;
  wire                     lk_done_valid;
  wire                     lk_done_victim;
  wire                     live_valid;
  wire                     live_victim;
  wire                     done_valid;
  wire                     done_victim;
  wire                     done_placed;
  wire                     done_ok;
  wire                     lk_buffered;
  wire                     placed_valid;
  wire                     placed_victim;
  wire                     ev_cas_fail;
  wire                     ev_lost;
  wire                     lk_fire = lk_valid && lk_ready;
  wire                     gst_sum = gst_opid[12];

  bft_gc_reloc u_reloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_gc_buf_base (reg_gc_buf_base),
      .reg_gc_buf_count(reg_gc_buf_count),
      .victim_sb0      (sb_reg[0]),
      .victim_sb1      (sb_reg[1]),
      .victim_cold     (cold_reg),
      .victim_filter   (ctx_drain_reg),
      .drain_mask      (retired_mask),
      .mres_valid      (mres_valid),
      .mres_client     (mres_client),
      .mres_op         (mres_op),
      .mres_gmi        (mres_gmi),
      .mres_old        (mres_old),
      .mres_ok         (mres_ok),
      .mres_ctx        (mres_ctx),
      .lk_fire         (lk_fire),
      .lk_allow        (lk_allow),
      .lk_done_valid   (lk_done_valid),
      .lk_done_victim  (lk_done_victim),
      .live_valid      (live_valid),
      .live_victim     (live_victim),
      .buffered_valid  (lk_buffered),
      .rd_valid        (rel_rd_valid),
      .rd_ready        (rel_rd_ready),
      .rd_pua          (rel_rd_pua),
      .rd_opid         (rel_rd_opid),
      .rd_ref          (rel_rd_ref),
      .rst_valid       (gst_valid && !gst_sum),
      .rst_ready       (rel_st_ready),
      .rst_opid        (gst_opid),
      .rst_status      (gst_status),
      .gslot_valid     (gslot_valid),
      .gslot_ready     (gslot_ready),
      .gslot_id        (gslot_id),
      .gsinit_valid    (gsinit_valid),
      .gsinit_ready    (gsinit_ready),
      .gsinit_slot     (gsinit_slot),
      .gsinit_gmi      (gsinit_gmi),
      .gsinit_handle   (gsinit_handle),
      .gsinit_expect   (gsinit_expect),
      .gsinit_cold     (gsinit_cold),
      .cas_valid       (cas_valid),
      .cas_ready       (cas_ready),
      .cas_gmi         (cas_gmi),
      .cas_expect      (cas_expect),
      .cas_ctx         (cas_ctx),
      .gcnt_valid      (gcnt_valid),
      .gcnt_ready      (gcnt_ready),
      .gcnt_sb         (gcnt_sb),
      .done_valid      (done_valid),
      .done_victim     (done_victim),
      .done_placed     (done_placed),
      .done_ok         (done_ok),
      .placed_valid    (placed_valid),
      .placed_victim   (placed_victim),
      .ev_cas_fail     (ev_cas_fail),
      .ev_lost         (ev_lost)
  );

  // Summary statuses are counted at once and relocation statuses always enter
  // the status queue, so the ready never looks at the status itself.
  assign gst_ready     = rel_st_ready;
  assign gc_mres_ready = rst_n;

  // -------------------------------------------------------------------------
  // Scheduler reads: summary units ahead of relocations, choice held until taken
  // -------------------------------------------------------------------------
  reg  gcr_lock_reg;
  reg  gcr_sel_reg;
  wire gcr_sel = gcr_lock_reg ? gcr_sel_reg : !sum_rd_valid;

  assign gcr_valid    = gcr_sel ? rel_rd_valid : sum_rd_valid;
  assign gcr_pua      = gcr_sel ? rel_rd_pua : sum_rd_pua;
  assign gcr_opid     = gcr_sel ? rel_rd_opid : sum_rd_opid;
  assign gcr_ref      = gcr_sel ? rel_rd_ref : sum_rd_ref;
  assign gcr_kind     = gcr_sel ? `BFT_REF_HANDLE : `BFT_REF_DDR;
  assign sum_rd_ready = !gcr_sel && gcr_ready;
  assign rel_rd_ready = gcr_sel && gcr_ready;

  always @(posedge clk) begin
    if (!rst_n) gcr_lock_reg <= 1'b0;
    else gcr_lock_reg <= gcr_valid && !gcr_ready;
    gcr_sel_reg <= gcr_sel;
  end

  // -------------------------------------------------------------------------
  // Map requests: LOST CAS, then CLEAN_ALL, then lookups, choice held until taken
  // -------------------------------------------------------------------------
  reg  [1:0] map_lock_reg;
  wire [1:0] map_pick = cas_valid ? 2'd2 : (clean_req_reg ? 2'd1 : 2'd0);
  wire [1:0] map_sel = (map_lock_reg != 2'd3) ? map_lock_reg : map_pick;

  assign gc_map_valid  = (map_sel == 2'd2) ? cas_valid : (map_sel == 2'd1) ? clean_req_reg : lk_valid;
  assign gc_map_op     = (map_sel == 2'd2) ? `BFT_MOP_GC_CAS :
                         (map_sel == 2'd1) ? `BFT_MOP_CLEAN_ALL : `BFT_MOP_GC_LOOKUP;
  assign gc_map_gmi = (map_sel == 2'd2) ? cas_gmi : (map_sel == 2'd1) ? {`BFT_GMI_W{1'b0}} : lk_gmi;
  assign gc_map_value = (map_sel == 2'd2) ? `BFT_MAP_LOST : {`BFT_PUA_W{1'b0}};
  assign gc_map_expect = (map_sel == 2'd2) ? cas_expect : {`BFT_PUA_W{1'b0}};
  assign gc_map_ctx    = (map_sel == 2'd2) ? cas_ctx : (map_sel == 2'd1) ? {`BFT_MCTX_W{1'b0}} : lk_ctx;
  assign cas_ready = (map_sel == 2'd2) && gc_map_ready;
  assign lk_ready = (map_sel == 2'd0) && gc_map_ready;
  wire clean_fire = (map_sel == 2'd1) && clean_req_reg && gc_map_ready;

  always @(posedge clk) begin
    if (!rst_n) map_lock_reg <= 2'd3;
    else map_lock_reg <= (gc_map_valid && !gc_map_ready) ? map_sel : 2'd3;
  end

  always @(posedge clk) begin
    if (!rst_n) clean_req_reg <= 1'b0;
    else if (clean_fire) clean_req_reg <= 1'b0;
    else if ((|scan_grant) && map_scan_reg[scan_grant[1]] && !zero_vec[scan_grant[1]]) begin
      clean_req_reg <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Erase gate
  // -------------------------------------------------------------------------
  reg  rfence_req_reg;
  wire gce_fire = gce_valid && gce_ready;

  always @(posedge clk) begin
    if (!rst_n) rfence_req_reg <= 1'b0;
    else rfence_req_reg <= |fence_grant;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      erase_hold_reg <= 1'b0;
      erase_held_reg <= 1'b0;
    end else begin
      erase_hold_reg <= gce_valid && !gce_ready;
      erase_held_reg <= erase_pick;
    end
  end

  assign rfence_req = rfence_req_reg;
  assign gce_valid  = |in_erase;
  assign gce_sb     = sb_reg[erase_pick];

  // -------------------------------------------------------------------------
  // Context state
  // -------------------------------------------------------------------------
  wire sum_rd_fire = sum_rd_valid && sum_rd_ready;
  wire sum_back = gst_valid && gst_ready && gst_sum;

  wire [1:0] take;
  wire [1:0] durable;
  wire [1:0] sum_out_up;
  wire [1:0] sum_out_down;
  wire [1:0] lk_up;
  wire [1:0] lk_down;
  wire [1:0] rl_up;
  wire [1:0] rl_down;
  wire [1:0] held_up;
  wire [1:0] held_down;
  wire [1:0] host_held;
  wire [1:0] settle_queued;
  wire [1:0] settle_end;
  wire [1:0] settle_map;
  // a map-scanned victim still holds units that no lookup found, read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] net_fault;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ctx
      assign take[g]         = got_victim && (target == g);
      assign durable[g]      = !count_behind(jrnl_durable_count, taken_reg[g]);
      assign sum_out_up[g]   = sum_rd_fire && (sum_rd_opid[11] == g);
      assign sum_out_down[g] = sum_back && (gst_opid[11] == g);
      assign lk_up[g]        = lk_fire && (lk_ctx[22] == g);
      assign lk_down[g]      = lk_done_valid && (lk_done_victim == g);
      assign rl_up[g]        = live_valid && (live_victim == g);
      assign rl_down[g]      = done_valid && (done_victim == g);
      assign held_up[g]      = placed_valid && (placed_victim == g);
      assign held_down[g]    = done_valid && done_placed && (done_victim == g);
    end
  endgenerate

  // Summary safety net. Every decrement queued before the mark has left the write buffer, and no
  // LOST decrement waits in our own queue. The table then needs at most six cycles to show vzero.
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_net
      assign host_held[g] = (lk_buffered && (lk_done_victim == g)) ||
          (done_valid && !done_ok && (done_victim == g));
      assign settle_queued[g] = !pairs_behind(wcnt_pairs_out, settle_mark_reg[g]) && !gcnt_valid;
      assign settle_end[g] = (state_reg[g] == V_SETTLE) && (settle_step_reg[g] == SETTLE_END) &&
          !zero_vec[g];
      assign settle_map[g] = settle_end[g] && !map_scan_reg[g] && !held_reg[g];
      assign net_fault[g] = settle_end[g] && map_scan_reg[g] && !held_reg[g];
    end
  endgenerate

  integer v;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (v = 0; v < 2; v = v + 1) begin
        state_reg[v]   <= V_IDLE;
        sum_out_reg[v] <= 7'd0;
        lk_cnt_reg[v]  <= 7'd0;
        rl_cnt_reg[v]  <= 10'd0;
      end
      zero_reg    <= 2'b00;
      sum_bad_reg <= 2'b00;

      for (v = 0; v < 2; v = v + 1) settle_step_reg[v] <= SETTLE_MARK;
    end else begin
      for (v = 0; v < 2; v = v + 1) begin
        sum_out_reg[v] <= sum_out_reg[v] + {6'd0, sum_out_up[v]} - {6'd0, sum_out_down[v]};
        lk_cnt_reg[v]  <= lk_cnt_reg[v] + {6'd0, lk_up[v]} - {6'd0, lk_down[v]};
        rl_cnt_reg[v]  <= rl_cnt_reg[v] + {9'd0, rl_up[v]} - {9'd0, rl_down[v]};
        if (sum_out_down[v] && (gst_status != `BFT_NSTS_OK)) sum_bad_reg[v] <= 1'b1;
        if (zero_now[v]) zero_reg[v] <= 1'b1;

        case (state_reg[v])
          V_IDLE: begin
            if (take[v]) begin
              zero_reg[v]    <= (vic_rsp_count == {`BFT_VCOUNT_W{1'b0}}) ||
                  (vzero_valid && (vzero_sb == vic_rsp_sb));
              sum_bad_reg[v] <= 1'b0;
              if (vic_rsp_count == {`BFT_VCOUNT_W{1'b0}}) state_reg[v] <= V_DRAIN;
              else if (vic_rsp_sum_ok) state_reg[v] <= V_WALKQ;
              else state_reg[v] <= V_SCANQ;
            end
          end
          V_WALKQ:   if (walk_grant[v]) state_reg[v] <= V_BADRD;
          V_BADRD:   if (gbad_done) state_reg[v] <= V_WALKST;
          V_WALKST:  state_reg[v] <= V_WALK;
          V_WALK:    if (!walk_busy) state_reg[v] <= V_SUMWAIT;
          V_SUMWAIT: begin
            if (sum_out_reg[v] == 7'd0) state_reg[v] <= zero_vec[v] ? V_DRAIN : V_SCANQ;
          end
          V_SCANQ: begin
            if (scan_grant[v]) begin
              state_reg[v] <= zero_vec[v] ? V_DRAIN : (map_scan_reg[v] ? V_CLEAN : V_SCAN);
            end else if (zero_vec[v]) begin
              state_reg[v] <= V_DRAIN;
            end
          end
          V_CLEAN: begin
            if (clean_done && !clean_req_reg) state_reg[v] <= zero_vec[v] ? V_DRAIN : V_SCAN;
          end
          V_SCAN:    if (scan_done) state_reg[v] <= V_DRAIN;
          V_DRAIN: begin
            if (zero_vec[v] && (lk_cnt_reg[v] == 7'd0) && (rl_cnt_reg[v] == 10'd0)) begin
              state_reg[v] <= V_FENCEQ;
            end else if (ctx_drain_reg[v] && (lk_cnt_reg[v] == 7'd0) &&
                         (rl_cnt_reg[v] == 10'd0)) begin
              state_reg[v] <= V_RELEASE;
            end else if (!settled_reg[v] && (lk_cnt_reg[v] == 7'd0) &&
                         (rl_cnt_reg[v] == 10'd0)) begin
              state_reg[v]       <= V_SETTLE;
              settle_step_reg[v] <= SETTLE_MARK;
            end
          end
          // The summary pass is over and the count is not zero yet. Once every decrement that
          // the relocations queued has reached the table, a count still above zero means the
          // summary missed units, unless the host holds some of them in write-buffer slots.
          V_SETTLE: begin
            if (zero_vec[v]) begin
              state_reg[v] <= V_FENCEQ;
            end else if (settle_step_reg[v] == SETTLE_END) begin
              if (map_scan_reg[v]) state_reg[v] <= V_DRAIN;
              else if (held_reg[v]) settle_step_reg[v] <= SETTLE_HOLD;
              else state_reg[v] <= V_SCANQ;
            end else if (settle_step_reg[v] == SETTLE_HOLD) begin
              if ((wcnt_pairs_in != pass_mark_reg[v]) || hold_wait_reg[v][12]) begin
                state_reg[v] <= V_SCANQ;
              end
            end else if ((settle_step_reg[v] != SETTLE_QUEUE) || settle_queued[v]) begin
              settle_step_reg[v] <= settle_step_reg[v] + 4'd1;
            end
          end
          V_RELEASE: if (vrel_fire && (release_pick == v[0])) state_reg[v] <= V_IDLE;
          V_FENCEQ:  if (fence_grant[v]) state_reg[v] <= V_FENCE;
          V_FENCE:   if (rfence_done) state_reg[v] <= V_DURABLE;
          V_DURABLE: if (durable[v]) state_reg[v] <= V_ERASE;
          V_ERASE:   if (gce_fire && (erase_pick == v[0])) state_reg[v] <= V_IDLE;
          default:   state_reg[v] <= V_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    for (v = 0; v < 2; v = v + 1) begin
      if ((state_reg[v] == V_IDLE) && take[v]) begin
        sb_reg[v]       <= vic_rsp_sb;
        sum_pua_reg[v]  <= vic_rsp_sum_pua;
        cold_reg[v]     <= vic_rsp_cold || (rsp_named_reg && !named_drain_reg);
        map_scan_reg[v] <= !vic_rsp_sum_ok;
      end else if ((state_reg[v] == V_SUMWAIT) && (sum_out_reg[v] == 7'd0) && sum_bad_reg[v]) begin
        map_scan_reg[v] <= 1'b1;
      end else if (settle_map[v]) begin
        map_scan_reg[v] <= 1'b1;
      end
      if (fence_grant[v]) taken_reg[v] <= jrnl_append_count;
      if ((state_reg[v] == V_SETTLE) && (settle_step_reg[v] == SETTLE_MARK)) begin
        settle_mark_reg[v] <= wcnt_pairs_in;
      end
      if (scan_start_sum && (scan_victim == v[0])) pass_mark_reg[v] <= wcnt_pairs_in;

      // A slot dropped by a trim over an unmapped entry queues nothing, so a held victim also
      // passes again after 4,096 cycles.
      if ((state_reg[v] != V_SETTLE) || (settle_step_reg[v] != SETTLE_HOLD)) begin
        hold_wait_reg[v] <= 13'd0;
      end else if (!hold_wait_reg[v][12]) begin
        hold_wait_reg[v] <= hold_wait_reg[v] + 13'd1;
      end
    end
  end

  // safety net flags
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg    <= 2'b00;
      rescan_reg  <= 2'b00;
      settled_reg <= 2'b00;
    end else begin
      for (v = 0; v < 2; v = v + 1) begin
        if ((state_reg[v] == V_IDLE) && take[v]) begin
          held_reg[v]    <= 1'b0;
          rescan_reg[v]  <= 1'b0;
          settled_reg[v] <= 1'b0;
        end else begin
          if (host_held[v]) held_reg[v] <= 1'b1;
          if (settle_end[v] && map_scan_reg[v]) settled_reg[v] <= 1'b1;
          if (settle_end[v] && !map_scan_reg[v]) begin
            held_reg[v]   <= 1'b0;
            rescan_reg[v] <= held_reg[v];
          end
        end
      end
    end
  end

  // the write buffer has not yet sent every count entry up to the mark
  function pairs_behind;
    input [15:0] sent_count;
    input [15:0] mark_count;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [15:0] diff;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      diff = sent_count - mark_count;
      pairs_behind = diff[15];
    end
  endfunction

  // the durable count is behind the taken count while their difference is negative
  function count_behind;
    input [31:0] durable_count;
    input [31:0] taken_count;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] diff;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      diff = durable_count - taken_count;
      count_behind = diff[31];
    end
  endfunction

  // -------------------------------------------------------------------------
  // Pacing and floors
  // -------------------------------------------------------------------------
  wire ev_stall;

  // A victim earns host credits only until its scan ends and its lookups are back. One that
  // waits for the flips of its last relocations earns nothing, so it must not hold the host.
  wire [1:0] earning;
  // A second pass over a summary only looks for slots that have flipped since, so it earns nothing.
  assign earning[0] = !rescan_reg[0] && ((lk_cnt_reg[0] != 7'd0) || (state_reg[0] == V_BADRD) ||
      ((state_reg[0] != V_IDLE) && (state_reg[0] < V_DRAIN)));
  assign earning[1] = !rescan_reg[1] && ((lk_cnt_reg[1] != 7'd0) || (state_reg[1] == V_BADRD) ||
      ((state_reg[1] != V_IDLE) && (state_reg[1] < V_DRAIN)));

  // Only once no victim relocates any more, and after a while, so that a group the next victim
  // would fill is not padded between two victims
  wire [1:0] waiting;
  // A relocation still being read is not waiting in a group yet. A drain reads from one die
  // only, so padding before its reads are back would pad a group for every unit.
  reg [9:0] held_cnt_reg[0:1];
  integer h;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (h = 0; h < 2; h = h + 1) held_cnt_reg[h] <= 10'd0;
    end else begin
      for (h = 0; h < 2; h = h + 1)
      held_cnt_reg[h] <= held_cnt_reg[h] + {9'd0, held_up[h]} - {9'd0, held_down[h]};
    end
  end

  assign waiting[0] = (state_reg[0] == V_DRAIN) && (rl_cnt_reg[0] != 10'd0) &&
      (rl_cnt_reg[0] == held_cnt_reg[0]);
  assign waiting[1] = (state_reg[1] == V_DRAIN) && (rl_cnt_reg[1] != 10'd0) &&
      (rl_cnt_reg[1] == held_cnt_reg[1]);

  // A relocation is on its way while a context has lookups out, is in a summary pass (a second
  // pass included, which earns nothing but can still find units) or has reads not yet placed.
  wire [1:0] moving;
  assign moving[0] = (lk_cnt_reg[0] != 7'd0) || (state_reg[0] == V_BADRD) ||
      ((state_reg[0] != V_IDLE) && (state_reg[0] < V_DRAIN)) ||
      (rl_cnt_reg[0] != held_cnt_reg[0]);
  assign moving[1] = (lk_cnt_reg[1] != 7'd0) || (state_reg[1] == V_BADRD) ||
      ((state_reg[1] != V_IDLE) && (state_reg[1] < V_DRAIN)) ||
      (rl_cnt_reg[1] != held_cnt_reg[1]);

  reg [8:0] pad_wait_reg;
  always @(posedge clk) begin
    if (!rst_n || (moving != 2'b00) || (waiting == 2'b00)) pad_wait_reg <= 9'd0;
    else if (!pad_wait_reg[8]) pad_wait_reg <= pad_wait_reg + 1'b1;
  end

  assign gc_pad = pad_wait_reg[8];

  bft_gc_pace u_pace (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .reg_geom_pages (reg_geom_pages),
      .gc_low         (gc_low),
      .gc_high        (gc_high),
      .gc_reserve     (gc_reserve),
      .sbt_free_count (sbt_free_count),
      .host_need      (host_need),
      .host_owe       (host_owe),
      .host_fit       (host_fit),
      .mj_parked      (mj_parked),
      .vic_valid      (got_victim),
      .vic_slot       (target),
      .vic_count      ({{(24 - `BFT_VCOUNT_W) {1'b0}}, vic_rsp_count}),
      .placed_valid   (placed_valid),
      .placed_victim  (placed_victim),
      .gc_idle        (earning == 2'b00),
      .gc_starved     (starved_reg && (earning == 2'b00)),
      .pace_spend     (pace_spend),
      .pace_wait      (pace_wait),
      .pace_allow     (pace_allow),
      .pace_stop      (pace_stop),
      .floor_host     (floor_host),
      .floor_gc       (floor_gc),
      .gc_run         (gc_run),
      .gc_room_two    (gc_room_two),
      .drain_wait     (drain_wait),
      .drain_room     (drain_room),
      .min_gain       (min_gain),
      .full_gain      (full_gain),
      .ev_stall       (ev_stall)
  );

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  reg [`BFT_GC_EVT_W-1:0] events_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`BFT_GC_EVT_W{1'b0}};
    end else begin
      events_reg[`BFT_GEV_VICTIM]     <= got_victim;
      events_reg[`BFT_GEV_RELOCATED]  <= placed_valid;
      events_reg[`BFT_GEV_CAS_FAIL]   <= ev_cas_fail;
      events_reg[`BFT_GEV_LOST]       <= ev_lost;
      events_reg[`BFT_GEV_PACE_STALL] <= ev_stall;
      events_reg[`BFT_GEV_ERASE]      <= gce_fire;
      events_reg[`BFT_GEV_SUM_SCAN]   <= scan_start_map;
    end
  end

  // named and drain contexts
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_named_reg <= 2'b00;
      ctx_drain_reg <= 2'b00;
    end else begin
      for (v = 0; v < 2; v = v + 1) begin
        if ((state_reg[v] == V_IDLE) && take[v]) begin
          ctx_named_reg[v] <= rsp_named_reg;
          ctx_drain_reg[v] <= rsp_named_reg && named_drain_reg;
        end
      end
    end
  end

  reg drain_unit_reg;
  always @(posedge clk) begin
    if (!rst_n) drain_unit_reg <= 1'b0;
    else drain_unit_reg <= placed_valid && ctx_drain_reg[placed_victim];
  end
  assign drain_unit = drain_unit_reg;

  assign gc_events  = events_reg;

endmodule
