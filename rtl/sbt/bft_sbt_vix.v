// Victim index of the superblock table.
// Every CLOSED superblock with no pending flip sits in one of 512 buckets, {count class,
// age class}, each a 1,024-bit row of a one-port RAM, with a flop per bucket saying the row
// is not empty. The table pipeline's written rows are turned into bucket moves, which a
// queue feeds to a read-modify-write engine. A selection freezes the table, lets the moves
// drain, finds the first occupied bucket of the policy's ranking, finds the first superblock
// in that row and sends a SELECT through the table, which makes it a VICTIM.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"
`include "bft_sbt_rank.vh"

module bft_sbt_vix (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] geom_dies,
    input  wire [              2:0] geom_planes,
    input  wire [             11:0] geom_pages,
    input  wire                     enable,
    input  wire                     fmt_apply,
    output wire                     idle,
    output wire                     room,
    output wire                     freeze,
    input  wire                     table_busy,
    input  wire                     wb_valid,
    input  wire [    `BFT_SB_W-1:0] wb_sb,
    /* verilator lint_off UNUSEDSIGNAL */
    // rows are whole, the index reads the count, state, age and pending fields
    input  wire [   `BFT_SBE_W-1:0] wb_old,
    input  wire [   `BFT_SBE_W-1:0] wb_new,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     res_valid,
    input  wire [   `BFT_STO_W-1:0] res_op,
    input  wire [    `BFT_SB_W-1:0] res_sb,
    /* verilator lint_off UNUSEDSIGNAL */
    // a selection reads the fields of the answer from the row
    input  wire [   `BFT_SBE_W-1:0] res_old,
    input  wire [   `BFT_SBE_W-1:0] res_new,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     tbl_valid,
    input  wire                     tbl_ready,
    output wire [    `BFT_SB_W-1:0] tbl_sb,
    input  wire                     vic_req_valid,
    output wire                     vic_req_ready,
    input  wire                     vic_req_policy,
    input  wire                     vic_req_prio,
    input  wire                     vic_req_named,
    input  wire [    `BFT_SB_W-1:0] vic_req_sb,
    // an ordinary victim must free at least this many units of the nominal capacity
    input  wire [`BFT_VCOUNT_W-1:0] vic_req_gain,
    output wire                     vic_rsp_valid,
    output wire                     vic_rsp_none,
    output wire [    `BFT_SB_W-1:0] vic_rsp_sb,
    output wire [`BFT_VCOUNT_W-1:0] vic_rsp_count,
    output wire                     vic_rsp_cold,
    output wire                     vic_rsp_sum_ok,
    output wire [   `BFT_PUA_W-1:0] vic_rsp_sum_pua,
    output wire                     vzero_valid,
    output wire [    `BFT_SB_W-1:0] vzero_sb,
    input  wire                     gprio_valid,
    input  wire [    `BFT_SB_W-1:0] gprio_sb,
    output wire                     prio_wait,
    output wire                     move_overflow
);

  localparam SBS = `BFT_SBS;
  localparam LOCS = `BFT_LOCS;
  localparam LW = `BFT_LOC_W;
  localparam MW = `BFT_SB_W + 2 * (LW + 1);
  localparam PQ = 8;
  localparam [LOCS*LW-1:0] CB_ORDER = `BFT_SBT_CB_ORDER;

  // -------------------------------------------------------------------------
  // Count step from the nominal capacity: W = 2^shift is the smallest power of
  // two with 128 W at least the capacity, and never below 8
  // -------------------------------------------------------------------------
  reg     [ 9:0] dp_reg;
  reg     [23:0] cap_reg;
  reg     [ 4:0] shift_reg;
  wire    [23:0] cap_less = cap_reg - 24'd1;
  reg     [ 4:0] cap_log;
  integer        k;
  always @(*) begin
    cap_log = 5'd0;
    for (k = 0; k < 24; k = k + 1) if (cap_less[k]) cap_log = k[4:0] + 5'd1;
  end

  always @(posedge clk) begin
    dp_reg    <= {3'd0, geom_dies} * {7'd0, geom_planes};
    cap_reg   <= {{12'd0, dp_reg} * {10'd0, geom_pages}, 2'b00};
    shift_reg <= (cap_log > 5'd10) ? cap_log - 5'd7 : 5'd3;
  end

  function [`BFT_VB_W-1:0] count_class;
    input [`BFT_VCOUNT_W-1:0] count;
    input [4:0] shift;
    reg [`BFT_VCOUNT_W-1:0] high;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [`BFT_VCOUNT_W-1:0] low;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [2:0] eighth;
    begin
      high   = count >> shift;
      low    = count >> (shift - 5'd3);
      eighth = low[2:0];
      if (high == {`BFT_VCOUNT_W{1'b0}}) count_class = {4'd0, eighth};
      else if (high >= 120) count_class = 7'd127;
      else count_class = high[6:0] + 7'd7;
    end
  endfunction

  function in_index;
    input [`BFT_SBS_W-1:0] state;
    input [`BFT_PEND_W-1:0] pend;
    begin
      in_index = (state == `BFT_SBS_CLOSED) && (pend == {`BFT_PEND_W{1'b0}});
    end
  endfunction

  // -------------------------------------------------------------------------
  // Moves from the table's written rows
  // -------------------------------------------------------------------------
  wire old_in = in_index(wb_old[`BFT_SBE_STATE], wb_old[`BFT_SBE_PEND]);
  wire new_in = in_index(wb_new[`BFT_SBE_STATE], wb_new[`BFT_SBE_PEND]);
  wire [LW-1:0] old_loc = {count_class(wb_old[`BFT_SBE_VCOUNT], shift_reg), wb_old[`BFT_SBE_AGE]};
  wire [LW-1:0] new_loc = {count_class(wb_new[`BFT_SBE_VCOUNT], shift_reg), wb_new[`BFT_SBE_AGE]};
  wire move_push = wb_valid && ((old_in != new_in) || (old_in && (old_loc != new_loc)));

  wire move_valid;
  wire move_ready;
  wire move_in_ready;
  wire [MW-1:0] move_data;
  wire [3:0] move_count;
  wire eng_busy;

  // A new move is registered, then held. The next move of the same superblock merges into
  // the held one (A to B then B to C is A to C), so a burst of updates on one superblock
  // costs the engine one move. A held move goes to the queue when a move of another
  // superblock arrives, or when the engine has nothing else to do.
  reg in_valid_reg;
  reg [MW-1:0] in_data_reg;
  reg hold_valid_reg;
  reg [MW-1:0] hold_data_reg;

  wire [`BFT_SB_W-1:0] in_sb = in_data_reg[MW-1:MW-`BFT_SB_W];
  wire [`BFT_SB_W-1:0] hold_sb = hold_data_reg[MW-1:MW-`BFT_SB_W];
  wire hold_from = hold_data_reg[2*LW+1];
  wire [LW-1:0] hold_from_loc = hold_data_reg[2*LW:LW+1];
  wire in_to = in_data_reg[LW];
  wire [LW-1:0] in_to_loc = in_data_reg[LW-1:0];
  wire hold_same = hold_valid_reg && in_valid_reg && (hold_sb == in_sb);
  wire merge_null = (hold_from == in_to) && (!hold_from || (hold_from_loc == in_to_loc));
  wire hold_flush = hold_valid_reg && (in_valid_reg ? !hold_same : (!move_valid && !eng_busy));

  always @(posedge clk) begin
    if (!rst_n || fmt_apply) begin
      in_valid_reg   <= 1'b0;
      hold_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= move_push;
      if (in_valid_reg) hold_valid_reg <= !(hold_same && merge_null);
      else if (hold_flush) hold_valid_reg <= 1'b0;
    end
    in_data_reg <= {wb_sb, old_in, old_loc, new_in, new_loc};
    if (hold_same) hold_data_reg <= {hold_data_reg[MW-1:LW+1], in_to, in_to_loc};
    else if (in_valid_reg) hold_data_reg <= in_data_reg;
  end

  bft_fifo #(
      .WIDTH(MW),
      .DEPTH(8)
  ) u_moves (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(hold_flush),
      .s_ready(move_in_ready),
      .s_data (hold_data_reg),
      .m_valid(move_valid),
      .m_ready(move_ready),
      .m_data (move_data),
      .count  (move_count)
  );

  // Each of the four operations in the table pipeline, the registered move, the held move and
  // the one being issued may each add one to the queue.
  assign room          = move_count <= 4'd1;
  assign move_overflow = hold_flush && !move_in_ready;
  wire moves_pending = in_valid_reg || hold_valid_reg || move_valid;

  wire [`BFT_SB_W-1:0] mv_sb = move_data[MW-1:MW-`BFT_SB_W];
  wire mv_from = move_data[2*LW+1];
  wire [LW-1:0] mv_from_loc = move_data[2*LW:LW+1];
  wire mv_to = move_data[LW];
  wire [LW-1:0] mv_to_loc = move_data[LW-1:0];

  // -------------------------------------------------------------------------
  // vzero: a VICTIM reaches zero, or is selected at zero
  // -------------------------------------------------------------------------
  wire old_zero_victim = (wb_old[`BFT_SBE_STATE] == `BFT_SBS_VICTIM) &&
                         (wb_old[`BFT_SBE_VCOUNT] == {`BFT_VCOUNT_W{1'b0}});
  wire new_zero_victim = (wb_new[`BFT_SBE_STATE] == `BFT_SBS_VICTIM) &&
                         (wb_new[`BFT_SBE_VCOUNT] == {`BFT_VCOUNT_W{1'b0}});
  reg vzero_reg;
  reg [`BFT_SB_W-1:0] vzero_sb_reg;
  always @(posedge clk) begin
    if (!rst_n) vzero_reg <= 1'b0;
    else vzero_reg <= wb_valid && new_zero_victim && !old_zero_victim;
    vzero_sb_reg <= wb_sb;
  end
  assign vzero_valid = vzero_reg;
  assign vzero_sb    = vzero_sb_reg;

  // -------------------------------------------------------------------------
  // Bucket rows: one-port RAM, rows never written since reset or format read as empty
  // -------------------------------------------------------------------------
  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_RD0 = 3'd1;
  localparam [2:0] E_WR0 = 3'd2;
  localparam [2:0] E_RD1 = 3'd3;
  localparam [2:0] E_WR1 = 3'd4;

  reg [2:0] eng_state_reg;
  reg [LOCS-1:0] live_reg;
  reg [LOCS-1:0] occupied_reg;
  reg rd_live_reg;
  wire [SBS-1:0] ram_rdata;
  wire [SBS-1:0] row_now = rd_live_reg ? ram_rdata : {SBS{1'b0}};

  wire eng_write = (eng_state_reg == E_WR0) || (eng_state_reg == E_WR1);
  wire sel_read;
  wire [LW-1:0] sel_loc;
  wire eng_read = ((eng_state_reg == E_RD0) || (eng_state_reg == E_RD1)) && !sel_read;
  wire [  LW-1:0] eng_loc = ((eng_state_reg == E_RD0) || (eng_state_reg == E_WR0)) ?
                            mv_from_loc : mv_to_loc;
  wire eng_set = (eng_state_reg == E_WR1);

  reg [SBS-1:0] sb_bit;
  always @(*) begin
    sb_bit        = {SBS{1'b0}};
    sb_bit[mv_sb] = 1'b1;
  end
  wire [SBS-1:0] row_write = eng_set ? (row_now | sb_bit) : (row_now & ~sb_bit);

  wire           ram_en = eng_write || eng_read || sel_read;
  wire [ LW-1:0] ram_addr = (eng_write || eng_read) ? eng_loc : sel_loc;

  bft_ram_1p #(
      .WIDTH(SBS),
      .DEPTH(LOCS)
  ) u_buckets (
      .clk  (clk),
      .en   (ram_en),
      .we   (eng_write),
      .addr (ram_addr),
      .wdata(row_write),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (ram_en && !eng_write) rd_live_reg <= live_reg[ram_addr];
  end

  // the move stays at the head of the queue until its last step
  assign move_ready = ((eng_state_reg == E_WR0) && !mv_to) || (eng_state_reg == E_WR1);

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_state_reg <= E_IDLE;
      live_reg      <= {LOCS{1'b0}};
      occupied_reg  <= {LOCS{1'b0}};
    end else if (fmt_apply) begin
      live_reg     <= {LOCS{1'b0}};
      occupied_reg <= {LOCS{1'b0}};
    end else begin
      case (eng_state_reg)
        E_IDLE: begin
          if (move_valid) eng_state_reg <= mv_from ? E_RD0 : E_RD1;
        end
        E_RD0:   if (eng_read) eng_state_reg <= E_WR0;
        E_WR0:   eng_state_reg <= mv_to ? E_RD1 : E_IDLE;
        E_RD1:   if (eng_read) eng_state_reg <= E_WR1;
        default: eng_state_reg <= E_IDLE;
      endcase
      if (eng_write) begin
        live_reg[eng_loc]     <= 1'b1;
        occupied_reg[eng_loc] <= |row_write;
      end
    end
  end

  assign eng_busy = eng_state_reg != E_IDLE;

  // -------------------------------------------------------------------------
  // Priority queue: superblocks queued for priority GC, in order, each once
  // -------------------------------------------------------------------------
  reg     [`BFT_SB_W-1:0] pq_sb_reg     [0:PQ-1];
  reg     [         PQ:0] pq_count_reg;
  reg                     pq_pop;
  reg                     pq_requeue;
  reg     [`BFT_SB_W-1:0] pq_requeue_sb;
  reg     [`BFT_SB_W-1:0] psb_reg;
  reg                     psb_live_reg;

  reg     [       PQ-1:0] pq_hit;
  integer                 q;
  always @(*) begin
    for (q = 0; q < PQ; q = q + 1)
    pq_hit[q] = ($unsigned(q) < {{(31 - PQ) {1'b0}}, pq_count_reg}) && (pq_sb_reg[q] == gprio_sb);
  end
  wire gprio_new = gprio_valid && enable && (pq_hit == {PQ{1'b0}}) &&
                   !(psb_live_reg && psb_reg == gprio_sb);

  reg [`BFT_SB_W-1:0] pq_next[0:PQ-1];
  reg [PQ:0] pq_count_next;
  always @(*) begin
    for (q = 0; q < PQ; q = q + 1) pq_next[q] = pq_sb_reg[q];
    pq_count_next = pq_count_reg;
    if (pq_pop) begin
      for (q = 0; q < PQ - 1; q = q + 1) pq_next[q] = pq_sb_reg[q+1];
      pq_count_next = pq_count_next - 1'b1;
    end
    if (pq_requeue && pq_count_next < PQ) begin
      pq_next[pq_count_next[2:0]] = pq_requeue_sb;
      pq_count_next = pq_count_next + 1'b1;
    end
    if (gprio_new && pq_count_next < PQ) begin
      pq_next[pq_count_next[2:0]] = gprio_sb;
      pq_count_next = pq_count_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fmt_apply) begin
      pq_count_reg <= {(PQ + 1) {1'b0}};
    end else begin
      pq_count_reg <= pq_count_next;
    end
    for (q = 0; q < PQ; q = q + 1) pq_sb_reg[q] <= pq_next[q];
  end

  reg prio_wait_reg;
  always @(posedge clk) begin
    if (!rst_n || fmt_apply) prio_wait_reg <= 1'b0;
    else prio_wait_reg <= pq_count_reg != {(PQ + 1) {1'b0}};
  end

  assign prio_wait = prio_wait_reg;

  // -------------------------------------------------------------------------
  // Selection
  // -------------------------------------------------------------------------
  localparam [3:0] V_IDLE = 4'd0;
  localparam [3:0] V_DRAIN = 4'd1;
  localparam [3:0] V_PISSUE = 4'd2;
  localparam [3:0] V_PRES = 4'd3;
  localparam [3:0] V_FIND = 4'd4;
  localparam [3:0] V_FWAIT = 4'd5;
  localparam [3:0] V_READ = 4'd6;
  localparam [3:0] V_RDATA = 4'd7;
  localparam [3:0] V_FFS = 4'd8;
  localparam [3:0] V_FFSWAIT = 4'd9;
  localparam [3:0] V_ISSUE = 4'd10;
  localparam [3:0] V_SRES = 4'd11;
  localparam [3:0] V_RSP = 4'd12;

  reg     [              3:0] sel_state_reg;
  reg                         policy_reg;
  reg                         prio_reg;
  // a named victim goes through the priority path with its own superblock and no fallback
  reg                         named_reg;
  reg     [    `BFT_SB_W-1:0] named_sb_reg;
  reg     [           LW-1:0] loc_reg;
  reg     [          SBS-1:0] row_reg;
  reg     [    `BFT_SB_W-1:0] cand_reg;
  reg                         rsp_none_reg;
  reg     [    `BFT_SB_W-1:0] rsp_sb_reg;
  reg     [`BFT_VCOUNT_W-1:0] rsp_count_reg;
  reg     [`BFT_VCOUNT_W-1:0] limit_reg;
  // a gain above the capacity leaves no ordinary victim, only the priority queue
  reg                         over_reg;
  reg     [`BFT_VCOUNT_W-1:0] class_low_reg;
  reg                         rsp_cold_reg;
  reg                         rsp_sum_ok_reg;
  reg     [   `BFT_PUA_W-1:0] rsp_sum_pua_reg;

  wire                        drained = !table_busy && !moves_pending && !eng_busy;

  // ranked occupancy: greedy by count class, older first; cost-benefit by the table
  reg     [         LOCS-1:0] ranked;
  integer                     r;
  always @(*) begin
    for (r = 0; r < LOCS; r = r + 1) begin
      if (policy_reg) ranked[r] = occupied_reg[CB_ORDER[r*LW+:LW]];
      else ranked[r] = occupied_reg[{r[LW-1:2], ~r[1:0]}];
    end
  end

  wire          rank_valid;
  wire          rank_found;
  wire [LW-1:0] rank_index;

  bft_ffs #(
      .N(LOCS)
  ) u_rank_ffs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sel_state_reg == V_FIND),
      .in_vector(ranked),
      .out_valid(rank_valid),
      .out_found(rank_found),
      .out_index(rank_index)
  );

  // Two half tables, so that no lookup array passes the 4,096-bit macro threshold
  localparam [LOCS/2*LW-1:0] CB_LOW = CB_ORDER[LOCS/2*LW-1:0];
  localparam [LOCS/2*LW-1:0] CB_HIGH = CB_ORDER[LOCS*LW-1:LOCS/2*LW];

  wire [LW-1:0] cb_low_loc = CB_LOW[rank_index[LW-2:0]*LW+:LW];
  wire [LW-1:0] cb_high_loc = CB_HIGH[rank_index[LW-2:0]*LW+:LW];
  wire [LW-1:0] cb_loc = rank_index[LW-1] ? cb_high_loc : cb_low_loc;
  wire [LW-1:0] rank_loc = policy_reg ? cb_loc : {rank_index[LW-1:2], ~rank_index[1:0]};

  wire sb_valid;
  wire sb_found;
  wire [`BFT_SB_W-1:0] sb_index;

  bft_ffs #(
      .N(SBS)
  ) u_row_ffs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sel_state_reg == V_FFS),
      .in_vector(row_reg),
      .out_valid(sb_valid),
      .out_found(sb_found),
      .out_index(sb_index)
  );

  // Lowest count of the chosen bucket, for the gain check. It is taken while the row is read
  // and compared when the row arrives, so the check costs no cycle.
  wire [`BFT_VB_W-1:0] loc_class = loc_reg[LW-1:2];
  wire [`BFT_VCOUNT_W-1:0] class_base = (loc_class < 7'd8) ? {{(`BFT_VCOUNT_W - 3) {1'b0}}, loc_class[2:0]} :
      {{(`BFT_VCOUNT_W - `BFT_VB_W) {1'b0}}, loc_class - 7'd7};
  wire [4:0] class_shift = (loc_class < 7'd8) ? shift_reg - 5'd3 : shift_reg;
  wire no_gain = over_reg || (class_low_reg > limit_reg);

  always @(posedge clk) begin
    class_low_reg <= class_base << class_shift;
  end

  assign sel_read = (sel_state_reg == V_READ) && !eng_write;
  assign sel_loc  = loc_reg;

  wire sel_res = res_valid && (res_op == `BFT_STO_SELECT);
  wire sel_ok = res_new[`BFT_SBE_STATE] == `BFT_SBS_VICTIM &&
                res_old[`BFT_SBE_STATE] == `BFT_SBS_CLOSED;
  // a superblock still OPEN or waiting for flips goes back to the queue
  wire sel_later = (res_old[`BFT_SBE_STATE] == `BFT_SBS_OPEN) ||
                   ((res_old[`BFT_SBE_STATE] == `BFT_SBS_CLOSED) &&
                    (res_old[`BFT_SBE_PEND] != {`BFT_PEND_W{1'b0}}));

  always @(*) begin
    pq_pop = (sel_state_reg == V_PISSUE) && tbl_ready && !named_reg;
    pq_requeue    = (sel_state_reg == V_PRES) && sel_res && (res_sb == psb_reg) && !sel_ok &&
                    sel_later && !named_reg;
    pq_requeue_sb = psb_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || fmt_apply) begin
      sel_state_reg <= V_IDLE;
      psb_live_reg  <= 1'b0;
      named_reg     <= 1'b0;
    end else begin
      case (sel_state_reg)
        V_IDLE: begin
          if (vic_req_valid && vic_req_ready) begin
            policy_reg <= vic_req_policy;
            prio_reg <= vic_req_prio;
            named_reg <= vic_req_named;
            named_sb_reg <= vic_req_sb;
            limit_reg     <= ({{(24 - `BFT_VCOUNT_W) {1'b0}}, vic_req_gain} >= cap_reg) ? {`BFT_VCOUNT_W{1'b0}} :
                             cap_reg[`BFT_VCOUNT_W-1:0] - vic_req_gain;
            over_reg <= {{(24 - `BFT_VCOUNT_W) {1'b0}}, vic_req_gain} > cap_reg;
            sel_state_reg <= V_DRAIN;
          end
        end
        V_DRAIN: begin
          if (drained) begin
            sel_state_reg <= (named_reg || (prio_reg && pq_count_reg != {(PQ + 1) {1'b0}})) ?
                             V_PISSUE : V_FIND;
          end
        end
        V_PISSUE: begin
          if (tbl_ready) begin
            psb_reg       <= named_reg ? named_sb_reg : pq_sb_reg[0];
            psb_live_reg  <= !named_reg;
            sel_state_reg <= V_PRES;
          end
        end
        V_PRES: begin
          if (sel_res && res_sb == psb_reg) begin
            psb_live_reg <= 1'b0;
            if (sel_ok) begin
              rsp_none_reg  <= 1'b0;
              rsp_sb_reg    <= res_sb;
              rsp_count_reg   <= res_new[`BFT_SBE_VCOUNT];
              rsp_cold_reg    <= res_new[`BFT_SBE_AGE] >= 2'd2;
              rsp_sum_ok_reg  <= res_new[`BFT_SBE_SUM_OK];
              rsp_sum_pua_reg <= res_new[`BFT_SBE_SUM_PUA];
              sel_state_reg <= V_RSP;
            end else if (named_reg) begin
              rsp_none_reg  <= 1'b1;
              sel_state_reg <= V_RSP;
            end else begin
              sel_state_reg <= V_FIND;
            end
          end
        end
        V_FIND:  sel_state_reg <= V_FWAIT;
        V_FWAIT: begin
          if (rank_valid) begin
            loc_reg <= rank_loc;
            if (rank_found) begin
              sel_state_reg <= V_READ;
            end else begin
              rsp_none_reg  <= 1'b1;
              sel_state_reg <= V_RSP;
            end
          end
        end
        V_READ:  if (sel_read) sel_state_reg <= V_RDATA;
        V_RDATA: begin
          row_reg <= row_now;
          if (no_gain) begin
            rsp_none_reg  <= 1'b1;
            sel_state_reg <= V_RSP;
          end else begin
            sel_state_reg <= V_FFS;
          end
        end
        V_FFS:   sel_state_reg <= V_FFSWAIT;
        V_FFSWAIT: begin
          if (sb_valid) begin
            cand_reg <= sb_index;
            if (sb_found) begin
              sel_state_reg <= V_ISSUE;
            end else begin
              rsp_none_reg  <= 1'b1;
              sel_state_reg <= V_RSP;
            end
          end
        end
        V_ISSUE: if (tbl_ready) sel_state_reg <= V_SRES;
        V_SRES: begin
          if (sel_res && res_sb == cand_reg) begin
            rsp_none_reg  <= !sel_ok;
            rsp_sb_reg    <= res_sb;
            rsp_count_reg   <= res_new[`BFT_SBE_VCOUNT];
            rsp_cold_reg    <= res_new[`BFT_SBE_AGE] >= 2'd2;
            rsp_sum_ok_reg  <= res_new[`BFT_SBE_SUM_OK];
            rsp_sum_pua_reg <= res_new[`BFT_SBE_SUM_PUA];
            sel_state_reg <= V_RSP;
          end
        end
        default: sel_state_reg <= V_IDLE;
      endcase
    end
  end

  assign vic_req_ready = enable && (sel_state_reg == V_IDLE);
  assign freeze = (sel_state_reg != V_IDLE) && (sel_state_reg != V_RSP);
  assign tbl_valid = (sel_state_reg == V_PISSUE) || (sel_state_reg == V_ISSUE);
  assign tbl_sb = (sel_state_reg == V_PISSUE) ? (named_reg ? named_sb_reg : pq_sb_reg[0]) :
                  cand_reg;

  assign vic_rsp_valid = sel_state_reg == V_RSP;
  assign vic_rsp_none = rsp_none_reg;
  assign vic_rsp_sb = rsp_sb_reg;
  assign vic_rsp_count = rsp_count_reg;
  assign vic_rsp_cold = rsp_cold_reg;
  assign vic_rsp_sum_ok = rsp_sum_ok_reg;
  assign vic_rsp_sum_pua = rsp_sum_pua_reg;

  assign idle = (sel_state_reg == V_IDLE) && !moves_pending && !eng_busy;

endmodule
