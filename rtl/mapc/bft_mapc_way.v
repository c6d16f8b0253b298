// Map cache way compare: the stage after the tag read. It compares the set's
// eight tags, matches the segment against the MSHRs and the write-back table,
// and decides what the operation does: hit, join an MSHR list, allocate, or
// produce a result. Each decision becomes zero or more row passes for the
// data path. An eviction of a dirty line becomes a job for the line engine,
// not a pass, so misses cost the pipeline one slot here and one replay.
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
    output wire                        s2_free,
    output wire                        s2_client,
    output wire [ `BFT_MAPC_SET_W-1:0] s2_set,
    output wire [      `BFT_SEG_W-1:0] s2_seg,
    output wire [ `BFT_MAPC_OPB_W-1:0] s2_opb,
    output wire                        s2_walk,

    // tags and line state of the set
    input  wire [`BFT_MAPC_TAGWORD_W-1:0] tagword,
    input  wire [                    7:0] set_valid,
    input  wire [                    7:0] set_dirty,
    input  wire [                    7:0] set_pending,
    input  wire [                    6:0] set_plru,
    input  wire                           wbt_any_free,
    input  wire [    `BFT_MAPC_WBT_W-1:0] wbt_free_pick,
    output wire                           tag_we,
    output reg  [`BFT_MAPC_TAGWORD_W-1:0] tag_wdata,
    output wire                           line_we,
    output wire [    `BFT_MAPC_WAY_W-1:0] line_way,
    output wire                           line_evict,
    output wire                           dirty_clear,
    output reg                            dirty_set,
    output wire                           plru_we,
    output wire [                    6:0] plru_next,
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
    input  wire [  `BFT_MAPC_MSHR_W-1:0] free_idx,
    output wire                          cmd_alloc,
    output reg  [    `BFT_MAPC_MM_W-1:0] alloc_mode,
    output wire [   `BFT_MAPC_WAY_W-1:0] alloc_way,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] alloc_first,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] alloc_last,
    output wire                          alloc_none,
    output wire                          alloc_wbw,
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

  // stage registers
  reg                       s2_valid_reg;
  reg                       s2_exp_reg;
  reg [`BFT_MAPC_SRC_W-1:0] s2_src_reg;
  reg [             OW-1:0] s2_opb_reg;
  reg [             MW-1:0] s2_mshr_reg;
  reg [           WAYW-1:0] s2_way_reg;

  always @(posedge clk) begin
    if (in_valid && s2_free) begin
      s2_src_reg  <= in_src;
      s2_opb_reg  <= in_opb;
      s2_mshr_reg <= in_mshr;
      s2_way_reg  <= in_way;
    end
  end

  wire [`BFT_MOP_W-1:0] s2_op = s2_opb_reg[`BFT_MAPC_OPB_OP];
  wire [TW-1:0] s2_tag = s2_opb_reg[`BFT_MAPC_OPB_TAG];
  wire [RW-1:0] s2_row = s2_opb_reg[`BFT_MAPC_OPB_ROW];
  wire [5:0] s2_first6 = s2_opb_reg[`BFT_MAPC_OPB_FIRST];
  wire [5:0] s2_last6_in = s2_opb_reg[`BFT_MAPC_OPB_LAST];
  wire [RW-1:0] s2_last_row = (s2_last6_in < s2_first6) ? s2_first6[5:3] : s2_last6_in[5:3];

  assign s2_seg = s2_opb_reg[`BFT_MAPC_OPB_SEG];
  assign s2_set = s2_opb_reg[`BFT_MAPC_OPB_SET];
  assign s2_opb = s2_opb_reg;
  assign s2_client = s2_valid_reg && !s2_exp_reg && s2_src_reg == `BFT_MAPC_SRC_CLIENT;
  assign s2_walk = s2_valid_reg && s2_src_reg == `BFT_MAPC_SRC_WALK;

  // tag compare
  reg [7:0] tag_eq;
  reg [WAYW-1:0] hit_way;
  reg [7:0] free_ways;
  reg [WAYW-1:0] free_way;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) tag_eq[i] = tagword[i*TW+:TW] == s2_tag;
    free_ways = ~set_pending & ~set_valid;
    hit_way   = {WAYW{1'b0}};
    free_way  = {WAYW{1'b0}};
    for (i = 7; i >= 0; i = i - 1) begin
      if (set_valid[i] && tag_eq[i]) hit_way = i[WAYW-1:0];
      if (free_ways[i]) free_way = i[WAYW-1:0];
    end
  end

  wire [7:0] hit_vec = set_valid & tag_eq;
  wire hit = |hit_vec;
  wire [7:0] cand = ~set_pending;
  wire any_cand = |cand;
  wire [WAYW-1:0] victim = (|free_ways) ? free_way : plru_pick(set_plru, cand);
  wire victim_dirty = set_valid[victim] && set_dirty[victim];
  wire [`BFT_SEG_W-1:0] victim_seg = {tagword[victim*TW+:TW], s2_set};

  // operation classes
  wire op_modify = s2_op == `BFT_MOP_UPDATE || s2_op == `BFT_MOP_CAS ||
      s2_op == `BFT_MOP_RAW_WRITE || s2_op == `BFT_MOP_GC_CAS || s2_op == `BFT_MOP_UNMAP;
  wire op_na = s2_op == `BFT_MOP_GC_LOOKUP || s2_op == `BFT_MOP_GC_CAS ||
      s2_op == `BFT_MOP_UNMAP || s2_op == `BFT_MOP_COPY || s2_op == `BFT_MOP_CLEAN;
  wire op_global = s2_op == `BFT_MOP_CLEAN_ALL || s2_op == `BFT_MOP_INVAL_ALL;
  wire op_bad = s2_op > `BFT_MOP_GC_CAS;

  // rows an operation that does not allocate needs from DDR
  reg [RW-1:0] na_first;
  reg [RW-1:0] na_last;
  always @(*) begin
    na_first = s2_row;
    na_last  = s2_row;
    if (s2_op == `BFT_MOP_UNMAP) begin
      na_first = s2_first6[5:3];
      na_last  = s2_last_row;
    end else if (s2_op == `BFT_MOP_COPY) begin
      na_first = 3'd0;
      na_last  = 3'd7;
    end
  end
  wire na_none = s2_op == `BFT_MOP_CLEAN;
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
  reg a_hit_event;
  reg a_miss_event;

  always @(*) begin
    a_hit            = 1'b0;
    a_way            = s2_way_reg;
    a_na             = 1'b0;
    a_alloc          = 1'b0;
    alloc_mode       = `BFT_MAPC_MM_WAIT;
    a_append         = 1'b0;
    append_idx       = cam_idx;
    a_evict          = 1'b0;
    a_upgrade        = 1'b0;
    a_rearm          = 1'b0;
    a_stay           = 1'b0;
    a_verdict        = 1'b0;
    verdict_consumed = 1'b0;
    a_result         = 1'b0;
    a_wclean         = 1'b0;
    a_global         = 1'b0;
    a_hit_event      = 1'b0;
    a_miss_event     = 1'b0;
    case (s2_src_reg)
      `BFT_MAPC_SRC_DONE: a_result = 1'b1;
      `BFT_MAPC_SRC_WALK: a_wclean = 1'b1;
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
        end else if (cam_hit) begin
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

  wire way_dirty = set_valid[a_way] && set_dirty[a_way];
  wire evict_wb = a_evict && victim_dirty;
  wire clean_wb = (a_wclean || (a_hit && s2_op == `BFT_MOP_CLEAN)) && way_dirty;

  assign dirty_clear = clean_wb;

  always @(*) begin
    t_pass     = 1'b0;
    t_kind     = `BFT_MAPC_PK_RESULT;
    t_src      = `BFT_MAPC_RS_NONE;
    t_first    = s2_row;
    t_last     = s2_row;
    t_res      = 1'b0;
    t_rbw      = 1'b0;
    t_wpush    = 1'b0;
    t_cpush    = 1'b0;
    t_wseg     = s2_seg;
    t_wrow     = 3'd0;
    t_bkind    = `BFT_MAPC_BK_NA;
    t_hrel     = 1'b0;
    need_beats = 4'd0;
    need_burst = 1'b0;
    need_wbt   = 1'b0;
    need_copy  = 1'b0;
    dirty_set  = 1'b0;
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
      t_wseg     = a_wclean ? {tagword[a_way*TW+:TW], s2_set} : s2_seg;
      t_bkind    = a_wclean ? `BFT_MAPC_BK_WALK : `BFT_MAPC_BK_CLEAN;
    end else if (a_hit) begin
      t_pass    = 1'b1;
      t_src     = `BFT_MAPC_RS_ARRAY;
      dirty_set = op_modify;
      case (s2_op)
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
      t_unload = s2_op == `BFT_MOP_GC_CAS || s2_op == `BFT_MOP_UNMAP;
      t_wrow   = na_first;
      case (s2_op)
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

  wire commit = s2_valid_reg && !s2_exp_reg && res_ok && (!t_pass || p_ready);
  wire commit_more = commit && t_pass && t_first != t_last;
  wire exp_end = s2_exp_reg && p_ready && exp_row_reg == exp_last_reg;
  assign s2_free = !s2_valid_reg || (commit && !commit_more) || exp_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_exp_reg   <= 1'b0;
    end else begin
      if (s2_free) s2_valid_reg <= in_valid;
      if (commit_more) s2_exp_reg <= 1'b1;
      else if (exp_end) s2_exp_reg <= 1'b0;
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
    end else if (s2_exp_reg && p_ready) begin
      exp_row_reg <= exp_row_reg + 3'd1;
    end
  end

  wire [  RW-1:0] p_row = s2_exp_reg ? exp_row_reg : t_first;
  wire [  RW-1:0] p_end = s2_exp_reg ? exp_last_reg : t_last;
  wire [WAYW-1:0] p_way = s2_exp_reg ? exp_way_reg : a_way;

  assign p_valid = s2_valid_reg && (s2_exp_reg || (!s2_exp_reg && res_ok && t_pass));
  assign p_kind = s2_exp_reg ? exp_kind_reg : t_kind;
  assign p_src = s2_exp_reg ? exp_src_reg : t_src;
  assign p_arow = {s2_set, p_way, p_row};
  assign p_mshr = s2_mshr_reg;
  assign p_res = s2_exp_reg ? exp_res_reg : t_res;
  assign p_last = p_row == p_end;
  assign p_rbw = s2_exp_reg ? exp_rbw_reg : t_rbw;
  assign p_wpush = s2_exp_reg ? exp_wpush_reg : t_wpush;
  assign p_cpush = s2_exp_reg ? exp_cpush_reg : t_cpush;
  assign p_wseg = s2_exp_reg ? exp_wseg_reg : t_wseg;
  assign p_wrow = s2_exp_reg ? exp_wrow_reg : t_wrow;
  assign p_wlen = p_end - p_wrow;
  assign p_bkind = s2_exp_reg ? exp_bkind_reg : t_bkind;
  assign p_bidx = s2_mshr_reg;
  assign p_hrel = (s2_exp_reg ? exp_hrel_reg : t_hrel) && p_row == p_end;

  // line state, pseudo-LRU, tags and write-back table
  assign line_we = commit && (a_hit || a_evict || a_wclean);
  assign line_way = a_evict ? victim : a_way;
  assign line_evict = a_evict;
  assign plru_we = commit && (a_hit || a_evict);
  assign plru_next = plru_touch(set_plru, line_way);
  assign tag_we = commit && a_evict;
  always @(*) begin
    tag_wdata = tagword;
    tag_wdata[victim*TW+:TW] = s2_tag;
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
  assign cmd_append = commit && a_append;
  assign verdict_idx = s2_mshr_reg;
  assign cmd_verdict = commit && a_verdict;
  assign cmd_rearm = commit && a_rearm;
  assign cmd_upgrade = commit && a_upgrade;
  assign cmd_wait = commit && a_stay;
  assign cmd_first = a_upgrade ? 3'd0 : na_first;
  assign cmd_last = a_upgrade ? 3'd7 : na_last;
  assign cmd_none = a_rearm && na_none;
  assign cmd_unload = commit && a_na && t_unload;
  assign cmd_hold = commit && a_na && t_hold;

  // line engine job
  assign wbj_valid = commit && evict_wb;
  assign wbj_seg = victim_seg;
  assign wbj_way = victim;
  assign wbj_wbt = wbt_free_pick;
  assign wbj_mshr = a_alloc ? free_idx : s2_mshr_reg;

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
  assign walk_clean = s2_op == `BFT_MOP_CLEAN_ALL;
  assign hit_event = commit && a_hit_event;
  assign miss_event = commit && a_miss_event;
  assign wb_event = commit && t_wb_event;

endmodule
