// Map cache way compare and select. The compare stage matches the tags of the
// set, the line state, the MSHRs and the write-back table against the
// operation and registers the result. The select stage decides what the
// operation does (hit, join an MSHR list, allocate, produce a result, or apply
// a landed fill or a release) and turns it into zero or more row passes. Only
// the select stage changes tags, line state and MSHRs, one operation a cycle,
// and the change it makes in the cycle an operation moves from compare to
// select is forwarded into that operation's registers.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc_way (
    input wire clk,
    input wire rst_n,

    // operation from the tag read stage
    input  wire                        in_valid,
    input  wire [ `BFT_MAPC_SRC_W-1:0] in_src,
    input  wire [ `BFT_MAPC_OPB_W-1:0] in_opb,
    input  wire [`BFT_MAPC_MSHR_W-1:0] in_mshr,
    input  wire [ `BFT_MAPC_WAY_W-1:0] in_way,
    output wire                        cmp_free,
    output wire                        cmp_client,
    output wire                        cmp_walk,
    output wire [ `BFT_MAPC_SET_W-1:0] cmp_set,
    output wire [      `BFT_SEG_W-1:0] cmp_seg,
    output wire [`BFT_MAPC_MSHR_W-1:0] cmp_mshr,
    output wire                        sel_load,
    output wire                        sel_client,
    output wire                        sel_walk,
    output wire [ `BFT_MAPC_SET_W-1:0] sel_set,
    output wire [      `BFT_SEG_W-1:0] sel_seg,
    output wire [ `BFT_MAPC_OPB_W-1:0] sel_opb,

    // tags and line state of the compare set, writes of the select stage
    input  wire [`BFT_MAPC_TAGWORD_W-1:0] tagword,
    input  wire [                    7:0] set_valid,
    input  wire [                    7:0] set_dirty,
    input  wire [                    7:0] set_pending,
    input  wire [                    6:0] set_plru,
    input  wire                           wbt_hit,
    input  wire [    `BFT_MAPC_WBT_W-1:0] wbt_hit_idx,
    input  wire                           wbt_any_free,
    input  wire [    `BFT_MAPC_WBT_W-1:0] wbt_free_pick,
    input  wire [      `BFT_MAPC_WBT-1:0] wbt_live,
    output wire                           tag_we,
    output reg  [`BFT_MAPC_TAGWORD_W-1:0] tag_wdata,
    output wire                           state_we,
    output reg  [                    7:0] new_valid,
    output reg  [                    7:0] new_dirty,
    output reg  [                    7:0] new_pending,
    output wire [                    6:0] new_plru,
    output wire                           wbt_alloc,
    output wire [         `BFT_SEG_W-1:0] wbt_alloc_seg,

    // MSHRs
    input  wire                          cam_hit,
    input  wire [  `BFT_MAPC_MSHR_W-1:0] cam_idx,
    input  wire [    `BFT_MAPC_MM_W-1:0] q_mode,
    input  wire [   `BFT_MAPC_WAY_W-1:0] q_way,
    input  wire                          q_loaded,
    input  wire [`BFT_MAPC_ROWSEL_W-1:0] q_first,
    input  wire [`BFT_MAPC_ROWSEL_W-1:0] q_last,
    input  wire                          q_landed,
    input  wire                          q_freeable,
    input  wire [  `BFT_MAPC_MSHR_W-1:0] free_idx,
    output wire                          cmd_alloc,
    output reg  [    `BFT_MAPC_MM_W-1:0] alloc_mode,
    output wire [   `BFT_MAPC_WAY_W-1:0] alloc_way,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] alloc_first,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] alloc_last,
    output wire                          alloc_none,
    output wire                          alloc_wbw,
    output wire                          alloc_dep,
    output wire [   `BFT_MAPC_WBT_W-1:0] alloc_dep_idx,
    output wire                          cmd_append,
    output reg  [  `BFT_MAPC_MSHR_W-1:0] append_idx,
    output wire [  `BFT_MAPC_MSHR_W-1:0] verdict_idx,
    output wire                          cmd_verdict,
    output reg                           verdict_consumed,
    output wire                          cmd_rearm,
    output wire                          cmd_upgrade,
    output wire                          cmd_wait,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] cmd_first,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] cmd_last,
    output wire                          cmd_none,
    output wire                          cmd_unload,
    output wire                          cmd_hold,
    output wire                          cmd_filled,
    output wire                          cmd_release,
    output wire                          ev_done,

    // write-back jobs of the line engine
    output wire                        wbj_valid,
    output wire [      `BFT_SEG_W-1:0] wbj_seg,
    output wire [ `BFT_MAPC_WAY_W-1:0] wbj_way,
    output wire [ `BFT_MAPC_WBT_W-1:0] wbj_wbt,
    output wire [`BFT_MAPC_MSHR_W-1:0] wbj_mshr,

    // write credits
    input  wire w_pop,
    input  wire b_done,
    input  wire cas_fail,
    input  wire copy_done,
    output wire writes_idle,

    // walk start
    output wire walk_start,
    output wire walk_clean,

    // passes to the data path
    output wire                          p_valid,
    input  wire                          p_ready,
    output wire [    `BFT_MAPC_PK_W-1:0] p_kind,
    output wire [    `BFT_MAPC_RS_W-1:0] p_src,
    output wire [  `BFT_MAPC_AROW_W-1:0] p_arow,
    output wire [  `BFT_MAPC_MSHR_W-1:0] p_mshr,
    output wire                          p_res,
    output wire                          p_last,
    output wire                          p_rbw,
    output wire                          p_wpush,
    output wire                          p_cpush,
    output wire [        `BFT_SEG_W-1:0] p_wseg,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] p_wrow,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] p_wlen,
    output wire [    `BFT_MAPC_BK_W-1:0] p_bkind,
    output wire [  `BFT_MAPC_MSHR_W-1:0] p_bidx,
    output wire                          p_hrel,

    // events
    output wire hit_event,
    output wire miss_event,
    output wire wb_event
);

  localparam OW = `BFT_MAPC_OPB_W;
  localparam MW = `BFT_MAPC_MSHR_W;
  localparam RW = `BFT_MAPC_ROWSEL_W;
  localparam TW = `BFT_MAPC_TAG_W;
  localparam WAYW = `BFT_MAPC_WAY_W;
  localparam CRW = `BFT_MAPC_CRED_W;
  localparam WBTW = `BFT_MAPC_WBT_W;

  integer i;

  // pseudo-LRU among candidate ways; a set bit prefers the upper half
  function [WAYW-1:0] plru_pick;
    input [6:0] bits;
    input [7:0] choice;
    reg       upper;
    reg [3:0] half;
    reg       pair_hi;
    reg [1:0] pair;
    reg       leaf;
    begin
      upper   = bits[0] ? (|choice[7:4]) : !(|choice[3:0]);
      half    = upper ? choice[7:4] : choice[3:0];
      pair_hi = (upper ? bits[2] : bits[1]) ? (|half[3:2]) : !(|half[1:0]);
      pair    = pair_hi ? half[3:2] : half[1:0];
      leaf    = bits[3+{upper, pair_hi}] ? pair[1] : !pair[0];
      plru_pick = {upper, pair_hi, leaf};
    end
  endfunction

  function [6:0] plru_touch;
    input [6:0] bits;
    input [WAYW-1:0] way;
    begin
      plru_touch = bits;
      plru_touch[0] = !way[2];
      if (way[2]) plru_touch[2] = !way[1];
      else plru_touch[1] = !way[1];
      plru_touch[3+way[2:1]] = !way[0];
    end
  endfunction

  // -------------------------------------------------------------------------
  // Compare stage
  // -------------------------------------------------------------------------
  reg                       cmp_valid_reg;
  reg [`BFT_MAPC_SRC_W-1:0] cmp_src_reg;
  reg [             OW-1:0] cmp_opb_reg;
  reg [             MW-1:0] cmp_mshr_reg;
  reg [           WAYW-1:0] cmp_way_reg;

  wire                      sel_free;
  assign cmp_free = !cmp_valid_reg || sel_free;

  always @(posedge clk) begin
    if (!rst_n) cmp_valid_reg <= 1'b0;
    else if (cmp_free) cmp_valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid && cmp_free) begin
      cmp_src_reg  <= in_src;
      cmp_opb_reg  <= in_opb;
      cmp_mshr_reg <= in_mshr;
      cmp_way_reg  <= in_way;
    end
  end

  wire [TW-1:0] cmp_tag = cmp_opb_reg[`BFT_MAPC_OPB_TAG];
  assign cmp_seg = cmp_opb_reg[`BFT_MAPC_OPB_SEG];
  assign cmp_set = cmp_opb_reg[`BFT_MAPC_OPB_SET];
  assign cmp_client = cmp_valid_reg && cmp_src_reg == `BFT_MAPC_SRC_CLIENT;
  assign cmp_walk = cmp_valid_reg && cmp_src_reg == `BFT_MAPC_SRC_WALK;
  assign cmp_mshr = cmp_mshr_reg;

  reg [7:0] cmp_eq;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) cmp_eq[i] = tagword[i*TW+:TW] == cmp_tag;
  end

  // -------------------------------------------------------------------------
  // Select stage registers
  // -------------------------------------------------------------------------
  reg                       sel_valid_reg;
  reg                       sel_exp_reg;
  reg [`BFT_MAPC_SRC_W-1:0] sel_src_reg;
  reg [             OW-1:0] sel_opb_reg;
  reg [             MW-1:0] sel_mshr_reg;
  reg [           WAYW-1:0] sel_way_reg;
  reg [`BFT_MAPC_TAGWORD_W-1:0] sel_word_reg;
  reg [                7:0] sel_eq_reg;
  reg [                7:0] sel_lvalid_reg;
  reg [                7:0] sel_ldirty_reg;
  reg [                7:0] sel_lpending_reg;
  reg [                6:0] sel_plru_reg;
  reg                       sel_cam_hit_reg;
  reg [             MW-1:0] sel_cam_idx_reg;
  reg                       sel_wbt_hit_reg;
  reg [           WBTW-1:0] sel_wbt_idx_reg;

  wire [`BFT_MOP_W-1:0] sel_op = sel_opb_reg[`BFT_MAPC_OPB_OP];
  wire [TW-1:0] sel_tag = sel_opb_reg[`BFT_MAPC_OPB_TAG];
  wire [RW-1:0] sel_row = sel_opb_reg[`BFT_MAPC_OPB_ROW];
  wire [5:0] sel_first6 = sel_opb_reg[`BFT_MAPC_OPB_FIRST];
  wire [5:0] sel_last6_in = sel_opb_reg[`BFT_MAPC_OPB_LAST];
  wire [RW-1:0] sel_last_row = (sel_last6_in < sel_first6) ? sel_first6[5:3] : sel_last6_in[5:3];

  assign sel_seg = sel_opb_reg[`BFT_MAPC_OPB_SEG];
  assign sel_set = sel_opb_reg[`BFT_MAPC_OPB_SET];
  assign sel_opb = sel_opb_reg;
  assign sel_client = sel_valid_reg && !sel_exp_reg && sel_src_reg == `BFT_MAPC_SRC_CLIENT;
  assign sel_walk = sel_valid_reg && sel_src_reg == `BFT_MAPC_SRC_WALK;

  // tag compare
  reg [WAYW-1:0] hit_way;
  reg [7:0] free_ways;
  reg [WAYW-1:0] free_way;
  always @(*) begin
    free_ways = ~sel_lpending_reg & ~sel_lvalid_reg;
    hit_way   = {WAYW{1'b0}};
    free_way  = {WAYW{1'b0}};
    for (i = 7; i >= 0; i = i - 1) begin
      if (sel_lvalid_reg[i] && sel_eq_reg[i]) hit_way = i[WAYW-1:0];
      if (free_ways[i]) free_way = i[WAYW-1:0];
    end
  end

  wire [7:0] hit_vec = sel_lvalid_reg & sel_eq_reg;
  wire hit = |hit_vec;
  wire [7:0] cand = ~sel_lpending_reg;
  wire any_cand = |cand;
  wire [WAYW-1:0] victim = (|free_ways) ? free_way : plru_pick(sel_plru_reg, cand);
  wire victim_dirty = sel_lvalid_reg[victim] && sel_ldirty_reg[victim];
  wire [`BFT_SEG_W-1:0] victim_seg = {sel_word_reg[victim*TW+:TW], sel_set};

  // operation classes
  wire op_modify = sel_op == `BFT_MOP_UPDATE || sel_op == `BFT_MOP_CAS ||
      sel_op == `BFT_MOP_RAW_WRITE || sel_op == `BFT_MOP_GC_CAS || sel_op == `BFT_MOP_UNMAP;
  wire op_na = sel_op == `BFT_MOP_GC_LOOKUP || sel_op == `BFT_MOP_GC_CAS ||
      sel_op == `BFT_MOP_UNMAP || sel_op == `BFT_MOP_COPY || sel_op == `BFT_MOP_CLEAN;
  wire op_global = sel_op == `BFT_MOP_CLEAN_ALL || sel_op == `BFT_MOP_INVAL_ALL;
  wire op_bad = sel_op > `BFT_MOP_GC_CAS;

  // rows an operation that does not allocate needs from DDR
  reg [RW-1:0] na_first;
  reg [RW-1:0] na_last;
  always @(*) begin
    na_first = sel_row;
    na_last  = sel_row;
    if (sel_op == `BFT_MOP_UNMAP) begin
      na_first = sel_first6[5:3];
      na_last  = sel_last_row;
    end else if (sel_op == `BFT_MOP_COPY) begin
      na_first = 3'd0;
      na_last  = 3'd7;
    end
  end
  wire na_none = sel_op == `BFT_MOP_CLEAN;
  wire na_covered = na_none || (q_loaded && na_first >= q_first && na_last <= q_last);

  // action
  reg a_hit;
  reg [WAYW-1:0] a_way;
  reg a_na;
  reg a_alloc;
  reg a_append;
  reg a_evict;
  reg a_upgrade;
  reg a_rearm;
  reg a_stay;
  reg a_verdict;
  reg a_result;
  reg a_wclean;
  reg a_global;
  reg a_filled;
  reg a_release;
  reg a_hit_event;
  reg a_miss_event;

  always @(*) begin
    a_hit            = 1'b0;
    a_way            = sel_way_reg;
    a_na             = 1'b0;
    a_alloc          = 1'b0;
    alloc_mode       = `BFT_MAPC_MM_WAIT;
    a_append         = 1'b0;
    append_idx       = sel_cam_idx_reg;
    a_evict          = 1'b0;
    a_upgrade        = 1'b0;
    a_rearm          = 1'b0;
    a_stay           = 1'b0;
    a_verdict        = 1'b0;
    verdict_consumed = 1'b0;
    a_result         = 1'b0;
    a_wclean         = 1'b0;
    a_global         = 1'b0;
    a_filled         = 1'b0;
    a_release        = 1'b0;
    a_hit_event      = 1'b0;
    a_miss_event     = 1'b0;
    case (sel_src_reg)
      `BFT_MAPC_SRC_DONE: a_result = 1'b1;
      `BFT_MAPC_SRC_WALK: a_wclean = 1'b1;
      `BFT_MAPC_SRC_FILL: a_filled = q_landed;
      `BFT_MAPC_SRC_FREE: a_release = q_freeable;
      `BFT_MAPC_SRC_REPLAY: begin
        a_verdict = 1'b1;
        if (q_mode == `BFT_MAPC_MM_FILLED) begin
          a_hit            = 1'b1;
          a_way            = q_way;
          verdict_consumed = 1'b1;
        end else if (op_na && na_covered) begin
          a_na             = 1'b1;
          verdict_consumed = 1'b1;
        end else if (op_na) begin
          a_rearm = 1'b1;
        end else if (any_cand) begin
          a_upgrade = 1'b1;
          a_evict   = 1'b1;
        end else begin
          a_stay = 1'b1;
        end
      end
      default: begin
        if (op_global) begin
          a_global = 1'b1;
        end else if (op_bad) begin
          a_result = 1'b1;
        end else if (sel_cam_hit_reg) begin
          a_append     = 1'b1;
          a_miss_event = 1'b1;
        end else if (hit) begin
          a_hit       = 1'b1;
          a_way       = hit_way;
          a_hit_event = 1'b1;
        end else begin
          a_miss_event = 1'b1;
          a_alloc      = 1'b1;
          a_append     = 1'b1;
          append_idx   = free_idx;
          if (op_na) begin
            alloc_mode = `BFT_MAPC_MM_NA_FETCH;
          end else if (any_cand) begin
            alloc_mode = `BFT_MAPC_MM_FILL_FETCH;
            a_evict    = 1'b1;
          end
        end
      end
    endcase
  end

  // pass template of the action
  reg t_pass;
  reg [`BFT_MAPC_PK_W-1:0] t_kind;
  reg [`BFT_MAPC_RS_W-1:0] t_src;
  reg [RW-1:0] t_first;
  reg [RW-1:0] t_last;
  reg t_res;
  reg t_rbw;
  reg t_wpush;
  reg t_cpush;
  reg [`BFT_SEG_W-1:0] t_wseg;
  reg [RW-1:0] t_wrow;
  reg [`BFT_MAPC_BK_W-1:0] t_bkind;
  reg t_hrel;
  reg [3:0] need_beats;
  reg need_burst;
  reg need_wbt;
  reg need_copy;
  reg t_hold;
  reg t_unload;
  reg t_wb_event;

  wire way_dirty = sel_lvalid_reg[a_way] && sel_ldirty_reg[a_way];
  wire evict_wb = a_evict && victim_dirty;
  wire clean_wb = (a_wclean || (a_hit && sel_op == `BFT_MOP_CLEAN)) && way_dirty;

  always @(*) begin
    t_pass     = 1'b0;
    t_kind     = `BFT_MAPC_PK_RESULT;
    t_src      = `BFT_MAPC_RS_NONE;
    t_first    = sel_row;
    t_last     = sel_row;
    t_res      = 1'b0;
    t_rbw      = 1'b0;
    t_wpush    = 1'b0;
    t_cpush    = 1'b0;
    t_wseg     = sel_seg;
    t_wrow     = 3'd0;
    t_bkind    = `BFT_MAPC_BK_NA;
    t_hrel     = 1'b0;
    need_beats = 4'd0;
    need_burst = 1'b0;
    need_wbt   = 1'b0;
    need_copy  = 1'b0;
    t_hold     = 1'b0;
    t_unload   = 1'b0;
    t_wb_event = 1'b0;

    if (a_result) begin
      t_pass = 1'b1;
      t_res  = 1'b1;
    end

    // The line engine reads an evicted dirty line, so the eviction costs no pass
    // here; it only reserves the burst and the write-back table entry.
    if (evict_wb) begin
      need_burst = 1'b1;
      need_wbt   = 1'b1;
      t_wb_event = 1'b1;
    end

    // dirty line write-back by passes: CLEAN of a dirty line, walk step
    if (clean_wb) begin
      t_pass     = 1'b1;
      t_kind     = `BFT_MAPC_PK_WB;
      t_src      = `BFT_MAPC_RS_ARRAY;
      t_first    = 3'd0;
      t_last     = 3'd7;
      t_wpush    = 1'b1;
      need_beats = 4'd8;
      need_burst = 1'b1;
      t_wb_event = 1'b1;
      t_wseg     = a_wclean ? {sel_word_reg[a_way*TW+:TW], sel_set} : sel_seg;
      t_bkind    = a_wclean ? `BFT_MAPC_BK_WALK : `BFT_MAPC_BK_CLEAN;
    end else if (a_hit) begin
      t_pass    = 1'b1;
      t_src     = `BFT_MAPC_RS_ARRAY;
      case (sel_op)
        `BFT_MOP_LOOKUP, `BFT_MOP_GC_LOOKUP: begin
          t_kind = `BFT_MAPC_PK_OP;
          t_res  = 1'b1;
        end
        `BFT_MOP_UNMAP: begin
          t_kind  = `BFT_MAPC_PK_UNMAP;
          t_first = na_first;
          t_last  = na_last;
          t_res   = 1'b1;
          t_rbw   = 1'b1;
        end
        `BFT_MOP_CLEAN: begin
          t_kind = `BFT_MAPC_PK_RESULT;
          t_src  = `BFT_MAPC_RS_NONE;
          t_res  = 1'b1;
        end
        `BFT_MOP_COPY: begin
          t_kind     = `BFT_MAPC_PK_COPY;
          t_first    = 3'd0;
          t_last     = 3'd7;
          t_cpush    = 1'b1;
          need_burst = 1'b1;
          need_copy  = 1'b1;
        end
        default: begin
          t_kind = `BFT_MAPC_PK_OP;
          t_res  = 1'b1;
          t_rbw  = 1'b1;
        end
      endcase
    end else if (a_na) begin
      t_pass   = 1'b1;
      t_src    = `BFT_MAPC_RS_MBUF;
      t_first  = na_first;
      t_last   = na_last;
      t_hold   = !na_none;
      t_unload = sel_op == `BFT_MOP_GC_CAS || sel_op == `BFT_MOP_UNMAP;
      t_wrow   = na_first;
      case (sel_op)
        `BFT_MOP_GC_LOOKUP: begin
          t_kind = `BFT_MAPC_PK_OP;
          t_res  = 1'b1;
        end
        `BFT_MOP_GC_CAS: begin
          t_kind     = `BFT_MAPC_PK_OP;
          t_res      = 1'b1;
          t_wpush    = 1'b1;
          need_beats = 4'd1;
          need_burst = 1'b1;
        end
        `BFT_MOP_UNMAP: begin
          t_kind     = `BFT_MAPC_PK_UNMAP;
          t_res      = 1'b1;
          t_wpush    = 1'b1;
          need_beats = {1'b0, na_last - na_first} + 4'd1;
          need_burst = 1'b1;
        end
        `BFT_MOP_COPY: begin
          t_kind     = `BFT_MAPC_PK_COPY;
          t_cpush    = 1'b1;
          t_hrel     = 1'b1;
          need_burst = 1'b1;
          need_copy  = 1'b1;
        end
        default: begin
          t_kind = `BFT_MAPC_PK_RESULT;
          t_src  = `BFT_MAPC_RS_NONE;
          t_res  = 1'b1;
        end
      endcase
    end
  end

  // write credits
  reg [CRW-1:0] beat_cred_reg;
  reg [CRW-1:0] burst_cred_reg;
  reg copy_busy_reg;

  wire res_ok = {1'b0, need_beats} <= beat_cred_reg &&
      {{(CRW - 1) {1'b0}}, need_burst} <= burst_cred_reg &&
      (!need_wbt || wbt_any_free) && (!need_copy || !copy_busy_reg);

  // pass expansion
  reg [`BFT_MAPC_PK_W-1:0] exp_kind_reg;
  reg [`BFT_MAPC_RS_W-1:0] exp_src_reg;
  reg [WAYW-1:0] exp_way_reg;
  reg [RW-1:0] exp_row_reg;
  reg [RW-1:0] exp_last_reg;
  reg exp_res_reg;
  reg exp_rbw_reg;
  reg exp_wpush_reg;
  reg exp_cpush_reg;
  reg [`BFT_SEG_W-1:0] exp_wseg_reg;
  reg [RW-1:0] exp_wrow_reg;
  reg [`BFT_MAPC_BK_W-1:0] exp_bkind_reg;
  reg exp_hrel_reg;

  wire commit = sel_valid_reg && !sel_exp_reg && res_ok && (!t_pass || p_ready);
  wire commit_more = commit && t_pass && t_first != t_last;
  wire exp_end = sel_exp_reg && p_ready && exp_row_reg == exp_last_reg;
  assign sel_free = !sel_valid_reg || (commit && !commit_more) || exp_end;
  assign sel_load = cmp_valid_reg && sel_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg <= 1'b0;
      sel_exp_reg   <= 1'b0;
    end else begin
      if (sel_free) sel_valid_reg <= cmp_valid_reg;
      if (commit_more) sel_exp_reg <= 1'b1;
      else if (exp_end) sel_exp_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (commit_more) begin
      exp_kind_reg  <= t_kind;
      exp_src_reg   <= t_src;
      exp_way_reg   <= a_way;
      exp_row_reg   <= t_first + 3'd1;
      exp_last_reg  <= t_last;
      exp_res_reg   <= t_res;
      exp_rbw_reg   <= t_rbw;
      exp_wpush_reg <= t_wpush;
      exp_cpush_reg <= t_cpush;
      exp_wseg_reg  <= t_wseg;
      exp_wrow_reg  <= t_wrow;
      exp_bkind_reg <= t_bkind;
      exp_hrel_reg  <= t_hrel;
    end else if (sel_exp_reg && p_ready) begin
      exp_row_reg <= exp_row_reg + 3'd1;
    end
  end

  wire [  RW-1:0] p_row = sel_exp_reg ? exp_row_reg : t_first;
  wire [  RW-1:0] p_end = sel_exp_reg ? exp_last_reg : t_last;
  wire [WAYW-1:0] p_way = sel_exp_reg ? exp_way_reg : a_way;

  assign p_valid = sel_valid_reg && (sel_exp_reg || (!sel_exp_reg && res_ok && t_pass));
  assign p_kind = sel_exp_reg ? exp_kind_reg : t_kind;
  assign p_src = sel_exp_reg ? exp_src_reg : t_src;
  assign p_arow = {sel_set, p_way, p_row};
  assign p_mshr = sel_mshr_reg;
  assign p_res = sel_exp_reg ? exp_res_reg : t_res;
  assign p_last = p_row == p_end;
  assign p_rbw = sel_exp_reg ? exp_rbw_reg : t_rbw;
  assign p_wpush = sel_exp_reg ? exp_wpush_reg : t_wpush;
  assign p_cpush = sel_exp_reg ? exp_cpush_reg : t_cpush;
  assign p_wseg = sel_exp_reg ? exp_wseg_reg : t_wseg;
  assign p_wrow = sel_exp_reg ? exp_wrow_reg : t_wrow;
  assign p_wlen = p_end - p_wrow;
  assign p_bkind = sel_exp_reg ? exp_bkind_reg : t_bkind;
  assign p_bidx = sel_mshr_reg;
  assign p_hrel = (sel_exp_reg ? exp_hrel_reg : t_hrel) && p_row == p_end;

  // line state of the set after this operation, written as one row of flags
  wire line_touch = a_hit || a_evict;
  wire [WAYW-1:0] touch_way = a_evict ? victim : a_way;
  always @(*) begin
    new_valid   = sel_lvalid_reg;
    new_dirty   = sel_ldirty_reg;
    new_pending = sel_lpending_reg;
    if (a_hit && op_modify) new_dirty[a_way] = 1'b1;
    if (clean_wb) new_dirty[a_way] = 1'b0;
    if (a_evict) begin
      new_valid[victim]   = 1'b0;
      new_dirty[victim]   = 1'b0;
      new_pending[victim] = 1'b1;
    end
    if (a_filled) begin
      new_valid[q_way] = 1'b1;
      new_dirty[q_way] = 1'b0;
    end
    if (a_release && q_mode == `BFT_MAPC_MM_FILLED) new_pending[q_way] = 1'b0;
  end
  assign new_plru = line_touch ? plru_touch(sel_plru_reg, touch_way) : sel_plru_reg;
  assign state_we = commit && (line_touch || clean_wb || a_filled || a_release);

  // tags and write-back table
  assign tag_we = commit && a_evict;
  always @(*) begin
    tag_wdata = sel_word_reg;
    tag_wdata[victim*TW+:TW] = sel_tag;
  end
  assign wbt_alloc = commit && need_wbt;
  assign wbt_alloc_seg = victim_seg;

  // MSHR commands
  assign cmd_alloc = commit && a_alloc;
  assign alloc_way = victim;
  assign alloc_first = op_na ? na_first : 3'd0;
  assign alloc_last = op_na ? na_last : 3'd7;
  assign alloc_none = op_na && na_none;
  assign alloc_wbw = evict_wb;
  // an entry freed while the operation waited here no longer orders its read
  assign alloc_dep = sel_wbt_hit_reg && wbt_live[sel_wbt_idx_reg];
  assign alloc_dep_idx = sel_wbt_idx_reg;
  assign cmd_append = commit && a_append;
  assign verdict_idx = sel_mshr_reg;
  assign cmd_verdict = commit && a_verdict;
  assign cmd_rearm = commit && a_rearm;
  assign cmd_upgrade = commit && a_upgrade;
  assign cmd_wait = commit && a_stay;
  assign cmd_first = a_upgrade ? 3'd0 : na_first;
  assign cmd_last = a_upgrade ? 3'd7 : na_last;
  assign cmd_none = a_rearm && na_none;
  assign cmd_unload = commit && a_na && t_unload;
  assign cmd_hold = commit && a_na && t_hold;
  assign cmd_filled = commit && a_filled;
  assign cmd_release = commit && a_release;
  assign ev_done = commit && (sel_src_reg == `BFT_MAPC_SRC_FILL || sel_src_reg == `BFT_MAPC_SRC_FREE);

  // line engine job
  assign wbj_valid = commit && evict_wb;
  assign wbj_seg = victim_seg;
  assign wbj_way = victim;
  assign wbj_wbt = wbt_free_pick;
  assign wbj_mshr = a_alloc ? free_idx : sel_mshr_reg;

  // write credits
  wire [CRW-1:0] beats_taken = commit ? {1'b0, need_beats} : {CRW{1'b0}};
  wire burst_taken = commit && need_burst;
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_cred_reg  <= `BFT_MAPC_WBEATS;
      burst_cred_reg <= `BFT_MAPC_WBURSTS;
      copy_busy_reg  <= 1'b0;
    end else begin
      beat_cred_reg <= beat_cred_reg - beats_taken + {{(CRW - 1) {1'b0}}, w_pop}
                     + {{(CRW - 1) {1'b0}}, cas_fail};
      burst_cred_reg <= burst_cred_reg - {{(CRW - 1) {1'b0}}, burst_taken}
                      + {{(CRW - 1) {1'b0}}, b_done} + {{(CRW - 1) {1'b0}}, cas_fail};
      if (commit && need_copy) copy_busy_reg <= 1'b1;
      else if (copy_done) copy_busy_reg <= 1'b0;
    end
  end

  assign writes_idle = beat_cred_reg == `BFT_MAPC_WBEATS &&
      burst_cred_reg == `BFT_MAPC_WBURSTS && !copy_busy_reg;

  // walk start and events
  assign walk_start = commit && a_global;
  assign walk_clean = sel_op == `BFT_MOP_CLEAN_ALL;
  assign hit_event = commit && a_hit_event;
  assign miss_event = commit && a_miss_event;
  assign wb_event = commit && t_wb_event;

  // -------------------------------------------------------------------------
  // Compare to select, with the select stage's own change of this cycle
  // -------------------------------------------------------------------------
  // The compare stage reads tags, line state, MSHRs and the write-back table
  // as they are at the start of the cycle. The operation in select changes
  // them at the end of the same cycle, so that change is merged here as the
  // next operation moves on. Nothing else changes them, because fills and
  // releases pass the select stage as well.
  wire same_set = cmp_set == sel_set;
  wire same_seg = cmp_seg == sel_seg;
  wire same_tag = cmp_tag == sel_tag;
  wire fwd_state = state_we && same_set;
  wire fwd_tag = tag_we && same_set;
  wire fwd_alloc = cmd_alloc && same_seg;
  wire fwd_release = cmd_release && cam_idx == sel_mshr_reg;
  wire fwd_wbt = wbt_alloc && same_set && cmp_eq[victim];

  always @(posedge clk) begin
    if (cmp_valid_reg && sel_free) begin
      sel_src_reg  <= cmp_src_reg;
      sel_opb_reg  <= cmp_opb_reg;
      sel_mshr_reg <= cmp_mshr_reg;
      sel_way_reg  <= cmp_way_reg;

      sel_word_reg <= fwd_tag ? tag_wdata : tagword;
      for (i = 0; i < 8; i = i + 1) begin
        sel_eq_reg[i] <= (fwd_tag && victim == i[WAYW-1:0]) ? same_tag : cmp_eq[i];
      end
      sel_lvalid_reg   <= fwd_state ? new_valid : set_valid;
      sel_ldirty_reg   <= fwd_state ? new_dirty : set_dirty;
      sel_lpending_reg <= fwd_state ? new_pending : set_pending;
      sel_plru_reg     <= fwd_state ? new_plru : set_plru;

      sel_cam_hit_reg  <= fwd_alloc || (cam_hit && !fwd_release);
      sel_cam_idx_reg  <= fwd_alloc ? free_idx : cam_idx;
      sel_wbt_hit_reg  <= fwd_wbt || wbt_hit;
      sel_wbt_idx_reg  <= fwd_wbt ? wbt_free_pick : wbt_hit_idx;
    end
  end

endmodule
