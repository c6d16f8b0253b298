// Map cache miss handlers: 32 MSHRs, the pending-request pool with its lists,
// and the replay engine. Every request that meets a segment with an MSHR is
// appended to that MSHR's list, and the replay engine feeds the list back into
// the pipeline in append order once the MSHR's data is in. A filled MSHR
// streams its list; any other mode replays one request at a time, because
// the select stage may send the request back to wait for another fetch. A
// landed fill and the release of a drained MSHR are offered to arbitration as
// events and take effect in the select stage, like every other tag or MSHR
// change.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc_mshr (
    input wire clk,
    input wire rst_n,

    // segment match at the compare stage, and the select stage's MSHR from
    // its register copy
    input  wire [        `BFT_SEG_W-1:0] cam_seg,
    output reg                           cam_hit,
    output reg  [  `BFT_MAPC_MSHR_W-1:0] cam_idx,
    input  wire                          q_load,
    input  wire [  `BFT_MAPC_MSHR_W-1:0] q_cmp_idx,
    output wire [    `BFT_MAPC_MM_W-1:0] q_mode,
    output wire [   `BFT_MAPC_WAY_W-1:0] q_way,
    output wire                          q_loaded,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] q_first,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] q_last,
    output wire                          q_landed,
    output wire                          q_freeable,

    // free resources
    output wire [`BFT_MAPC_MSHR_W-1:0] free_idx,
    output wire [  `BFT_MAPC_MSHR_W:0] free_count,
    output wire [  `BFT_MAPC_POOL_W:0] pool_count,
    output wire                        busy,

    // commands from the way compare
    input wire                          cmd_alloc,
    input wire [        `BFT_SEG_W-1:0] alloc_seg,
    input wire [    `BFT_MAPC_MM_W-1:0] alloc_mode,
    input wire [   `BFT_MAPC_WAY_W-1:0] alloc_way,
    input wire [`BFT_MAPC_ROWSEL_W-1:0] alloc_first,
    input wire [`BFT_MAPC_ROWSEL_W-1:0] alloc_last,
    input wire                          alloc_none,
    input wire                          alloc_dep,
    input wire [   `BFT_MAPC_WBT_W-1:0] alloc_dep_idx,
    input wire                          alloc_wbw,
    input wire                          cmd_append,
    input wire [  `BFT_MAPC_MSHR_W-1:0] append_idx,
    input wire [   `BFT_MAPC_OPB_W-1:0] append_opb,
    input wire                          cmd_verdict,
    input wire [  `BFT_MAPC_MSHR_W-1:0] verdict_idx,
    input wire                          verdict_consumed,
    input wire                          cmd_rearm,
    input wire                          cmd_upgrade,
    input wire                          cmd_wait,
    input wire [   `BFT_MAPC_WAY_W-1:0] cmd_way,
    input wire [`BFT_MAPC_ROWSEL_W-1:0] cmd_first,
    input wire [`BFT_MAPC_ROWSEL_W-1:0] cmd_last,
    input wire                          cmd_none,
    input wire                          cmd_unload,
    input wire                          cmd_hold,
    input wire                          cmd_filled,
    input wire                          cmd_release,

    // events into arbitration
    output reg                         ev_valid,
    input  wire                        ev_take,
    output reg                         ev_fill,
    output reg  [`BFT_MAPC_MSHR_W-1:0] ev_idx,
    output wire [      `BFT_SEG_W-1:0] ev_seg,
    output wire [ `BFT_MAPC_WAY_W-1:0] ev_way,
    input  wire                        ev_done,

    // line engine progress
    input wire                        wb_done,
    input wire [`BFT_MAPC_MSHR_W-1:0] wb_done_idx,
    input wire                        fill_done,
    input wire [`BFT_MAPC_MSHR_W-1:0] fill_done_idx,

    // hold releases and data events
    input wire                        hold_dec_a,
    input wire [`BFT_MAPC_MSHR_W-1:0] hold_dec_a_idx,
    input wire                        hold_dec_b,
    input wire [`BFT_MAPC_MSHR_W-1:0] hold_dec_b_idx,
    input wire                        wbt_free,
    input wire [ `BFT_MAPC_WBT_W-1:0] wbt_free_idx,
    input wire                        data_done,
    input wire [`BFT_MAPC_MSHR_W-1:0] data_done_idx,

    // read requests
    output reg                           arq_valid,
    input  wire                          arq_ready,
    output reg  [  `BFT_MAPC_MSHR_W-1:0] arq_idx,
    output wire [        `BFT_SEG_W-1:0] arq_seg,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] arq_first,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] arq_last,

    // fill requests to the line engine
    output reg                         fq_valid,
    input  wire                        fq_accept,
    output reg  [`BFT_MAPC_MSHR_W-1:0] fq_idx,
    output wire [ `BFT_MAPC_SET_W-1:0] fq_set,
    output wire [ `BFT_MAPC_WAY_W-1:0] fq_way,

    // replayed requests into the pipeline
    output wire                        rep_valid,
    input  wire                        rep_accept,
    output wire [`BFT_MAPC_MSHR_W-1:0] rep_idx,
    output wire [ `BFT_MAPC_OPB_W-1:0] rep_opb
);

  localparam N = `BFT_MAPC_MSHRS;
  localparam P = `BFT_MAPC_POOL;
  localparam MW = `BFT_MAPC_MSHR_W;
  localparam PW = `BFT_MAPC_POOL_W;
  localparam CW = `BFT_MAPC_CNT_W;
  localparam HW = `BFT_MAPC_HOLD_W;
  localparam RW = `BFT_MAPC_ROWSEL_W;

  integer                       i;

  // MSHR state
  reg     [              N-1:0] valid_reg;
  reg     [     `BFT_SEG_W-1:0] seg_reg          [0:N-1];
  reg     [ `BFT_MAPC_MM_W-1:0] mode_reg         [0:N-1];
  reg     [`BFT_MAPC_WAY_W-1:0] way_reg          [0:N-1];
  reg     [             RW-1:0] first_reg        [0:N-1];
  reg     [             RW-1:0] last_reg         [0:N-1];
  reg     [              N-1:0] none_reg;
  reg     [              N-1:0] loaded_reg;
  reg     [              N-1:0] sent_reg;
  reg     [              N-1:0] dep_reg;
  reg     [              N-1:0] wbw_reg;
  reg     [`BFT_MAPC_WBT_W-1:0] dep_idx_reg      [0:N-1];
  reg     [             HW-1:0] hold_reg         [0:N-1];
  reg     [             CW-1:0] count_reg        [0:N-1];
  reg     [             PW-1:0] head_reg         [0:N-1];
  reg     [             PW-1:0] tail_reg         [0:N-1];
  reg     [              N-1:0] retry_reg;
  reg     [              N-1:0] landed_reg;
  reg     [              N-1:0] ev_sent_reg;
  reg     [               MW:0] free_count_reg;
  reg     [             MW-1:0] free_idx_reg;
  reg                           free_ok_reg;
  reg                           line_free_reg;

  // pool
  reg     [              P-1:0] pool_free_reg;
  reg     [             PW-1:0] next_reg         [0:P-1];
  reg     [               PW:0] pool_count_reg;

  // replay engine
  reg                           eng_valid_reg;
  reg     [             MW-1:0] eng_idx_reg;
  reg                           eng_stream_reg;
  reg     [             CW-1:0] eng_inflight_reg;
  reg     [             PW-1:0] eng_last_reg;
  reg                           rep_valid_reg;
  reg     [             MW-1:0] rep_idx_reg;
  reg                           pick_valid_reg;
  reg     [             MW-1:0] pick_idx_reg;

  assign free_count = free_count_reg;
  assign pool_count = pool_count_reg;
  assign busy = |valid_reg;

  // segment match
  always @(*) begin
    cam_hit = 1'b0;
    cam_idx = {MW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (valid_reg[i] && seg_reg[i] == cam_seg) begin
        cam_hit = 1'b1;
        cam_idx = i[MW-1:0];
      end
    end
  end

  // The free MSHR for the next allocation is picked a cycle ahead from the
  // registered valid flags. The second pick skips the current one, so it is
  // ready when this cycle allocates. A release shows a cycle later, which
  // the admission count covers, because a client needs three cycles to reach
  // the select stage.
  reg [MW-1:0] free_first;
  reg free_first_ok;
  reg [MW-1:0] free_second;
  reg free_second_ok;
  always @(*) begin
    free_first = {MW{1'b0}};
    free_first_ok = 1'b0;
    free_second = {MW{1'b0}};
    free_second_ok = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_first = i[MW-1:0];
        free_first_ok = 1'b1;
      end
      if (!valid_reg[i] && !(free_ok_reg && free_idx_reg == i[MW-1:0])) begin
        free_second = i[MW-1:0];
        free_second_ok = 1'b1;
      end
    end
  end

  assign free_idx = free_idx_reg;

  // free pool entry
  reg [PW-1:0] pool_idx;
  always @(*) begin
    pool_idx = {PW{1'b0}};
    for (i = P - 1; i >= 0; i = i - 1) begin
      if (pool_free_reg[i]) pool_idx = i[PW-1:0];
    end
  end

  // read request pick
  reg [N-1:0] want_ar;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      want_ar[i] = valid_reg[i] && !sent_reg[i] && !dep_reg[i] && hold_reg[i] == {HW{1'b0}} &&
          (mode_reg[i] == `BFT_MAPC_MM_FILL_FETCH ||
           (mode_reg[i] == `BFT_MAPC_MM_NA_FETCH && !none_reg[i]));
    end
    arq_valid = |want_ar;
    arq_idx   = {MW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (want_ar[i]) arq_idx = i[MW-1:0];
    end
  end

  assign arq_seg   = seg_reg[arq_idx];
  assign arq_first = first_reg[arq_idx];
  assign arq_last  = last_reg[arq_idx];

  // fill pick
  always @(*) begin
    fq_valid = 1'b0;
    fq_idx   = {MW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (valid_reg[i] && mode_reg[i] == `BFT_MAPC_MM_FILL_READY && !wbw_reg[i]) begin
        fq_valid = 1'b1;
        fq_idx   = i[MW-1:0];
      end
    end
  end

  assign fq_set = seg_reg[fq_idx][`BFT_MAPC_SET_W-1:0];
  assign fq_way = way_reg[fq_idx];

  // replay candidates
  reg [ N-1:0] replayable;
  reg          pick_valid;
  reg [MW-1:0] pick_idx;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      replayable[i] = valid_reg[i] && count_reg[i] != {CW{1'b0}} &&
          !(eng_valid_reg && eng_idx_reg == i[MW-1:0]) &&
          (mode_reg[i] == `BFT_MAPC_MM_FILLED || mode_reg[i] == `BFT_MAPC_MM_NA_READY ||
           (mode_reg[i] == `BFT_MAPC_MM_WAIT && retry_reg[i]));
    end
    pick_valid = 1'b0;
    pick_idx   = {MW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (replayable[i]) begin
        pick_valid = 1'b1;
        pick_idx   = i[MW-1:0];
      end
    end
  end

  // The engine takes a pick made a cycle before and checks the count itself.
  // The MSHR the engine serves is left out of the pick, so a replay that the
  // select stage sent back to fetch is not picked again on stale state.
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_idx_reg   <= {MW{1'b0}};
    end else begin
      pick_valid_reg <= pick_valid;
      pick_idx_reg   <= pick_idx;
    end
  end

  // replay issue
  wire [`BFT_MAPC_MM_W-1:0] eng_mode = mode_reg[eng_idx_reg];
  wire eng_mode_ok = eng_mode == `BFT_MAPC_MM_FILLED || eng_mode == `BFT_MAPC_MM_NA_READY ||
      eng_mode == `BFT_MAPC_MM_WAIT;
  wire [CW-1:0] eng_count = count_reg[eng_idx_reg];
  wire eng_more = eng_stream_reg ? (eng_count != eng_inflight_reg)
                                 : (eng_inflight_reg == {CW{1'b0}} && eng_count != {CW{1'b0}});
  wire rep_slot_free = !rep_valid_reg || rep_accept;
  wire rep_issue = eng_valid_reg && eng_mode_ok && eng_more && rep_slot_free;
  wire [PW-1:0] rep_addr = (eng_inflight_reg == {CW{1'b0}}) ? head_reg[eng_idx_reg]
                                                            : next_reg[eng_last_reg];
  wire eng_verdict = cmd_verdict && verdict_idx == eng_idx_reg && eng_valid_reg;
  wire eng_release = eng_valid_reg && eng_inflight_reg == {CW{1'b0}} && !rep_issue &&
      (eng_count == {CW{1'b0}} || !eng_mode_ok);

  assign rep_valid = rep_valid_reg;
  assign rep_idx   = rep_idx_reg;

  // An MSHR may be freed when its list is empty and every hold released. The
  // release itself is an event through the pipeline, and the select stage
  // checks the condition again, because requests may join the list meanwhile.
  reg [N-1:0] freeable;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      freeable[i] = valid_reg[i] && count_reg[i] == {CW{1'b0}} && hold_reg[i] == {HW{1'b0}} &&
          (mode_reg[i] == `BFT_MAPC_MM_FILLED || mode_reg[i] == `BFT_MAPC_MM_NA_READY) &&
          !(eng_valid_reg && eng_idx_reg == i[MW-1:0]);
    end
  end

  wire free_valid = cmd_release && freeable[verdict_idx];
  wire [MW-1:0] free_pick = verdict_idx;
  wire line_free = free_valid && mode_reg[verdict_idx] == `BFT_MAPC_MM_FILLED;

  // event offer: landed fills first, then releases, one event per MSHR in flight
  reg [N-1:0] fill_cand;
  reg [N-1:0] free_cand;
  always @(*) begin
    fill_cand = landed_reg & ~ev_sent_reg;
    free_cand = freeable & ~ev_sent_reg;
    ev_valid  = |fill_cand || |free_cand;
    ev_fill   = |fill_cand;
    ev_idx    = {MW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (ev_fill ? fill_cand[i] : free_cand[i]) ev_idx = i[MW-1:0];
    end
  end

  assign ev_seg = seg_reg[ev_idx];
  assign ev_way = way_reg[ev_idx];

  wire consume = cmd_verdict && verdict_consumed;
  wire [PW-1:0] consume_entry = head_reg[verdict_idx];

  // MSHR state update
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {N{1'b0}};
      none_reg       <= {N{1'b0}};
      loaded_reg     <= {N{1'b0}};
      sent_reg       <= {N{1'b0}};
      dep_reg        <= {N{1'b0}};
      wbw_reg        <= {N{1'b0}};
      retry_reg      <= {N{1'b0}};
      free_count_reg <= N[MW:0];
      free_idx_reg   <= {MW{1'b0}};
      free_ok_reg    <= 1'b0;
      line_free_reg  <= 1'b0;
      landed_reg     <= {N{1'b0}};
      ev_sent_reg    <= {N{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        mode_reg[i]  <= `BFT_MAPC_MM_WAIT;
        hold_reg[i]  <= {HW{1'b0}};
        count_reg[i] <= {CW{1'b0}};
      end
    end else begin
      free_count_reg <= free_count_reg + {{MW{1'b0}}, free_valid} - {{MW{1'b0}}, cmd_alloc};
      free_idx_reg   <= cmd_alloc ? free_second : free_first;
      free_ok_reg    <= cmd_alloc ? free_second_ok : free_first_ok;
      line_free_reg  <= line_free;

      for (i = 0; i < N; i = i + 1) begin
        // holds
        hold_reg[i] <= hold_reg[i]
            + {{(HW - 1) {1'b0}}, cmd_hold && verdict_idx == i[MW-1:0]}
            - {{(HW - 1) {1'b0}}, hold_dec_a && hold_dec_a_idx == i[MW-1:0]}
            - {{(HW - 1) {1'b0}}, hold_dec_b && hold_dec_b_idx == i[MW-1:0]};

        // list length
        count_reg[i] <= count_reg[i]
            + {{(CW - 1) {1'b0}}, cmd_append && append_idx == i[MW-1:0]}
            - {{(CW - 1) {1'b0}}, consume && verdict_idx == i[MW-1:0]};

        // write-back dependency
        if (wbt_free && dep_idx_reg[i] == wbt_free_idx) dep_reg[i] <= 1'b0;

        // fetch progress
        if (arq_valid && arq_ready && arq_idx == i[MW-1:0]) sent_reg[i] <= 1'b1;
        if (data_done && data_done_idx == i[MW-1:0]) begin
          if (mode_reg[i] == `BFT_MAPC_MM_FILL_FETCH) mode_reg[i] <= `BFT_MAPC_MM_FILL_READY;
          else begin
            mode_reg[i]   <= `BFT_MAPC_MM_NA_READY;
            loaded_reg[i] <= 1'b1;
          end
        end
        if (valid_reg[i] && mode_reg[i] == `BFT_MAPC_MM_NA_FETCH && none_reg[i] && !dep_reg[i] &&
            hold_reg[i] == {HW{1'b0}}) begin
          mode_reg[i] <= `BFT_MAPC_MM_NA_READY;
        end
        if (fq_accept && fq_idx == i[MW-1:0]) mode_reg[i] <= `BFT_MAPC_MM_FILL_PIPE;
        if (fill_done && fill_done_idx == i[MW-1:0]) landed_reg[i] <= 1'b1;
        if (wb_done && wb_done_idx == i[MW-1:0]) wbw_reg[i] <= 1'b0;

        // events in flight
        if (ev_take && ev_idx == i[MW-1:0]) ev_sent_reg[i] <= 1'b1;
        if (ev_done && verdict_idx == i[MW-1:0]) ev_sent_reg[i] <= 1'b0;
        if (cmd_filled && verdict_idx == i[MW-1:0]) begin
          mode_reg[i]   <= `BFT_MAPC_MM_FILLED;
          landed_reg[i] <= 1'b0;
        end

        // retry of a way-less MSHR after any line frees
        if (!eng_valid_reg && pick_valid_reg && pick_idx_reg == i[MW-1:0]) retry_reg[i] <= 1'b0;

        // decisions of the way compare
        if (verdict_idx == i[MW-1:0]) begin
          if (cmd_unload) loaded_reg[i] <= 1'b0;
          if (cmd_rearm || cmd_upgrade) begin
            mode_reg[i]   <= cmd_rearm ? `BFT_MAPC_MM_NA_FETCH : `BFT_MAPC_MM_FILL_FETCH;
            way_reg[i]    <= cmd_way;
            first_reg[i]  <= cmd_first;
            last_reg[i]   <= cmd_last;
            none_reg[i]   <= cmd_none;
            loaded_reg[i] <= 1'b0;
            sent_reg[i]   <= 1'b0;
          end
          if (cmd_upgrade) wbw_reg[i] <= alloc_wbw;
          if (cmd_wait) begin
            mode_reg[i]  <= `BFT_MAPC_MM_WAIT;
            retry_reg[i] <= 1'b0;
          end
        end

        // a line freed a cycle ago wakes every way-less MSHR, even one that waits from now
        if (line_free_reg && (mode_reg[i] == `BFT_MAPC_MM_WAIT || (cmd_wait && verdict_idx == i[MW-1:0])))
          retry_reg[i] <= 1'b1;

        if (cmd_alloc && free_idx == i[MW-1:0]) begin
          valid_reg[i]   <= 1'b1;
          seg_reg[i]     <= alloc_seg;
          mode_reg[i]    <= alloc_mode;
          way_reg[i]     <= alloc_way;
          first_reg[i]   <= alloc_first;
          last_reg[i]    <= alloc_last;
          none_reg[i]    <= alloc_none;
          loaded_reg[i]  <= 1'b0;
          sent_reg[i]    <= 1'b0;
          dep_reg[i]     <= alloc_dep && !(wbt_free && wbt_free_idx == alloc_dep_idx);
          dep_idx_reg[i] <= alloc_dep_idx;
          retry_reg[i]   <= 1'b0;
          wbw_reg[i]     <= alloc_wbw;
          landed_reg[i]  <= 1'b0;
        end

        if (free_valid && free_pick == i[MW-1:0]) valid_reg[i] <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Select-stage copy of one MSHR
  // -------------------------------------------------------------------------
  // The select stage reads the MSHR of its operation from registers, so no
  // 32-way read sits ahead of its decision. Each cycle the registers take the
  // next state of the MSHR that select holds in the next cycle: the one at the
  // compare index when the operation moves on, else the one select keeps. We
  // read both candidates from the array and apply this cycle's writes from
  // outside the select stage, then the select stage's own writes last, as the
  // array update does.
  reg [`BFT_MAPC_MM_W-1:0] cand_mode[0:1];
  reg [`BFT_MAPC_WAY_W-1:0] cand_way[0:1];
  reg [RW-1:0] cand_first[0:1];
  reg [RW-1:0] cand_last[0:1];
  reg [1:0] cand_loaded;
  reg [1:0] cand_landed;
  reg [1:0] cand_freeable;
  reg [MW-1:0] cand_idx;
  integer c;

  always @(*) begin
    for (c = 0; c < 2; c = c + 1) begin
      cand_idx = (c == 0) ? q_cmp_idx : verdict_idx;
      cand_mode[c] = mode_reg[cand_idx];
      cand_way[c] = way_reg[cand_idx];
      cand_first[c] = first_reg[cand_idx];
      cand_last[c] = last_reg[cand_idx];
      cand_loaded[c] = loaded_reg[cand_idx];
      cand_landed[c] = landed_reg[cand_idx];
      if (data_done && data_done_idx == cand_idx) begin
        if (mode_reg[cand_idx] == `BFT_MAPC_MM_FILL_FETCH) begin
          cand_mode[c] = `BFT_MAPC_MM_FILL_READY;
        end else begin
          cand_mode[c]   = `BFT_MAPC_MM_NA_READY;
          cand_loaded[c] = 1'b1;
        end
      end
      if (valid_reg[cand_idx] && mode_reg[cand_idx] == `BFT_MAPC_MM_NA_FETCH &&
          none_reg[cand_idx] && !dep_reg[cand_idx] && hold_reg[cand_idx] == {HW{1'b0}}) begin
        cand_mode[c] = `BFT_MAPC_MM_NA_READY;
      end
      if (fq_accept && fq_idx == cand_idx) cand_mode[c] = `BFT_MAPC_MM_FILL_PIPE;
      if (fill_done && fill_done_idx == cand_idx) cand_landed[c] = 1'b1;

      // Freeable only if nothing this cycle can end it. A false no only
      // sends the release event round again.
      cand_freeable[c] = freeable[cand_idx] &&
          !(!eng_valid_reg && pick_valid_reg && pick_idx_reg == cand_idx);
    end
  end

  // select-stage writes reach the copy when they target its next MSHR
  wire next_is_verdict = !q_load || q_cmp_idx == verdict_idx;
  wire next_is_free = q_load ? (q_cmp_idx == free_idx_reg) : (verdict_idx == free_idx_reg);
  wire next_is_append = q_load ? (q_cmp_idx == append_idx) : (verdict_idx == append_idx);
  wire next_pick = !q_load;

  reg [`BFT_MAPC_MM_W-1:0] sq_mode_reg;
  reg [`BFT_MAPC_WAY_W-1:0] sq_way_reg;
  reg [RW-1:0] sq_first_reg;
  reg [RW-1:0] sq_last_reg;
  reg sq_loaded_reg;
  reg sq_landed_reg;
  reg sq_freeable_reg;

  reg [`BFT_MAPC_MM_W-1:0] sq_mode;
  reg [`BFT_MAPC_WAY_W-1:0] sq_way;
  reg [RW-1:0] sq_first;
  reg [RW-1:0] sq_last;
  reg sq_loaded;
  reg sq_landed;
  reg sq_freeable;

  always @(*) begin
    sq_mode     = cand_mode[next_pick];
    sq_way      = cand_way[next_pick];
    sq_first    = cand_first[next_pick];
    sq_last     = cand_last[next_pick];
    sq_loaded   = cand_loaded[next_pick];
    sq_landed   = cand_landed[next_pick];
    sq_freeable = cand_freeable[next_pick];

    if (next_is_verdict) begin
      if (cmd_filled) begin
        sq_mode   = `BFT_MAPC_MM_FILLED;
        sq_landed = 1'b0;
      end
      if (cmd_unload) sq_loaded = 1'b0;
      if (cmd_rearm || cmd_upgrade) begin
        sq_mode   = cmd_rearm ? `BFT_MAPC_MM_NA_FETCH : `BFT_MAPC_MM_FILL_FETCH;
        sq_way    = cmd_way;
        sq_first  = cmd_first;
        sq_last   = cmd_last;
        sq_loaded = 1'b0;
      end
      if (cmd_wait) sq_mode = `BFT_MAPC_MM_WAIT;
      if (cmd_verdict || cmd_release || cmd_filled) sq_freeable = 1'b0;
    end
    if (cmd_alloc && next_is_free) begin
      sq_mode     = alloc_mode;
      sq_way      = alloc_way;
      sq_first    = alloc_first;
      sq_last     = alloc_last;
      sq_loaded   = 1'b0;
      sq_landed   = 1'b0;
      sq_freeable = 1'b0;
    end
    if (cmd_append && next_is_append) sq_freeable = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sq_mode_reg     <= `BFT_MAPC_MM_WAIT;
      sq_loaded_reg   <= 1'b0;
      sq_landed_reg   <= 1'b0;
      sq_freeable_reg <= 1'b0;
    end else begin
      sq_mode_reg     <= sq_mode;
      sq_loaded_reg   <= sq_loaded;
      sq_landed_reg   <= sq_landed;
      sq_freeable_reg <= sq_freeable;
    end
    sq_way_reg   <= sq_way;
    sq_first_reg <= sq_first;
    sq_last_reg  <= sq_last;
  end

  assign q_mode     = sq_mode_reg;
  assign q_way      = sq_way_reg;
  assign q_loaded   = sq_loaded_reg;
  assign q_first    = sq_first_reg;
  assign q_last     = sq_last_reg;
  assign q_landed   = sq_landed_reg;
  assign q_freeable = sq_freeable_reg;

  // lists
  always @(posedge clk) begin
    if (!rst_n) begin
      pool_free_reg  <= {P{1'b1}};
      pool_count_reg <= P[PW:0];
    end else begin
      pool_count_reg <= pool_count_reg + {{PW{1'b0}}, consume} - {{PW{1'b0}}, cmd_append};
      if (consume) pool_free_reg[consume_entry] <= 1'b1;
      if (cmd_append) pool_free_reg[pool_idx] <= 1'b0;
    end
  end

  // list pointers are only read while the list holds entries
  always @(posedge clk) begin
    if (cmd_append) begin
      if (count_reg[append_idx] != {CW{1'b0}}) next_reg[tail_reg[append_idx]] <= pool_idx;
      tail_reg[append_idx] <= pool_idx;
      if (count_reg[append_idx] == {CW{1'b0}}) head_reg[append_idx] <= pool_idx;
    end
    if (consume) head_reg[verdict_idx] <= next_reg[consume_entry];
  end

  bft_ram_1r1w #(
      .WIDTH(`BFT_MAPC_OPB_W),
      .DEPTH(P)
  ) u_pool (
      .clk    (clk),
      .rd_en  (rep_issue),
      .rd_addr(rep_addr),
      .rd_data(rep_opb),
      .wr_en  (cmd_append),
      .wr_addr(pool_idx),
      .wr_data(append_opb)
  );

  // replay engine
  always @(posedge clk) begin
    if (!rst_n) begin
      eng_valid_reg    <= 1'b0;
      eng_idx_reg      <= {MW{1'b0}};
      eng_stream_reg   <= 1'b0;
      eng_inflight_reg <= {CW{1'b0}};
      eng_last_reg     <= {PW{1'b0}};
      rep_valid_reg    <= 1'b0;
      rep_idx_reg      <= {MW{1'b0}};
    end else begin
      if (rep_issue) begin
        rep_valid_reg <= 1'b1;
        rep_idx_reg   <= eng_idx_reg;
        eng_last_reg  <= rep_addr;
      end else if (rep_accept) begin
        rep_valid_reg <= 1'b0;
      end

      eng_inflight_reg <= eng_inflight_reg + {{(CW - 1) {1'b0}}, rep_issue}
                        - {{(CW - 1) {1'b0}}, eng_verdict};

      if (!eng_valid_reg) begin
        if (pick_valid_reg) begin
          eng_valid_reg    <= 1'b1;
          eng_idx_reg      <= pick_idx_reg;
          eng_stream_reg   <= mode_reg[pick_idx_reg] == `BFT_MAPC_MM_FILLED;
          eng_inflight_reg <= {CW{1'b0}};
        end
      end else if ((eng_verdict && !verdict_consumed) || eng_release) begin
        eng_valid_reg <= 1'b0;
      end
    end
  end

endmodule
