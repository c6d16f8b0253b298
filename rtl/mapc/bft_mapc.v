// Map cache: the one place where map entries are read and changed. One
// operation a cycle passes arbitration, tag read and the way compare, where it
// either hits, joins the list of the MSHR that owns its segment, or allocates
// an MSHR. The way compare turns each operation into row passes for the data
// path (one per row touched, eight for a fill, write-back or copy), and
// results leave the data path in pipeline order.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_l2p_base,

    input  wire                   host_map_valid,
    output wire                   host_map_ready,
    input  wire [ `BFT_MOP_W-1:0] host_map_op,
    input  wire [ `BFT_GMI_W-1:0] host_map_gmi,
    input  wire [ `BFT_PUA_W-1:0] host_map_value,
    input  wire [ `BFT_PUA_W-1:0] host_map_expect,
    input  wire [`BFT_MCTX_W-1:0] host_map_ctx,
    input  wire                   wbuf_map_valid,
    output wire                   wbuf_map_ready,
    input  wire [ `BFT_MOP_W-1:0] wbuf_map_op,
    input  wire [ `BFT_GMI_W-1:0] wbuf_map_gmi,
    input  wire [ `BFT_PUA_W-1:0] wbuf_map_value,
    input  wire [ `BFT_PUA_W-1:0] wbuf_map_expect,
    input  wire [`BFT_MCTX_W-1:0] wbuf_map_ctx,
    input  wire                   trim_map_valid,
    output wire                   trim_map_ready,
    input  wire [ `BFT_MOP_W-1:0] trim_map_op,
    input  wire [ `BFT_GMI_W-1:0] trim_map_gmi,
    input  wire [ `BFT_PUA_W-1:0] trim_map_value,
    input  wire [ `BFT_PUA_W-1:0] trim_map_expect,
    input  wire [`BFT_MCTX_W-1:0] trim_map_ctx,
    input  wire                   jrnl_map_valid,
    output wire                   jrnl_map_ready,
    input  wire [ `BFT_MOP_W-1:0] jrnl_map_op,
    input  wire [ `BFT_GMI_W-1:0] jrnl_map_gmi,
    input  wire [ `BFT_PUA_W-1:0] jrnl_map_value,
    input  wire [ `BFT_PUA_W-1:0] jrnl_map_expect,
    input  wire [`BFT_MCTX_W-1:0] jrnl_map_ctx,
    input  wire                   gc_map_valid,
    output wire                   gc_map_ready,
    input  wire [ `BFT_MOP_W-1:0] gc_map_op,
    input  wire [ `BFT_GMI_W-1:0] gc_map_gmi,
    input  wire [ `BFT_PUA_W-1:0] gc_map_value,
    input  wire [ `BFT_PUA_W-1:0] gc_map_expect,
    input  wire [`BFT_MCTX_W-1:0] gc_map_ctx,
    input  wire                   csr_map_valid,
    output wire                   csr_map_ready,
    input  wire [ `BFT_MOP_W-1:0] csr_map_op,
    input  wire [ `BFT_GMI_W-1:0] csr_map_gmi,
    input  wire [ `BFT_PUA_W-1:0] csr_map_value,
    input  wire [ `BFT_PUA_W-1:0] csr_map_expect,
    input  wire [`BFT_MCTX_W-1:0] csr_map_ctx,

    output wire                        mres_valid,
    output wire [      `BFT_MCL_W-1:0] mres_client,
    output wire [      `BFT_MOP_W-1:0] mres_op,
    output wire [      `BFT_GMI_W-1:0] mres_gmi,
    output wire [      `BFT_PUA_W-1:0] mres_old,
    output wire [      `BFT_PUA_W-1:0] mres_new,
    output wire                        mres_ok,
    output wire [     `BFT_MCTX_W-1:0] mres_ctx,
    output wire [      `BFT_ROW_W-1:0] mres_row,
    output wire [`BFT_ROW_ENTRIES-1:0] mres_row_mask,
    output wire                        mres_last,
    input  wire                        cmd_mres_ready,
    input  wire                        wbuf_mres_ready,
    input  wire                        trim_mres_ready,
    input  wire                        jrnl_mres_ready,
    input  wire                        gc_mres_ready,
    input  wire                        csr_mres_ready,

    output wire                   pv_rd_valid,
    output wire [`BFT_SLOT_W-1:0] pv_rd_slot,
    input  wire [ `BFT_PUA_W-1:0] pv_rd_value,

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
    input  wire                       m_ddr_aw_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                       m_ddr_w_valid,
    input  wire                       m_ddr_w_ready,
    output wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                       m_ddr_w_last,
    input  wire                       m_ddr_b_valid,
    output wire                       m_ddr_b_ready,
    input  wire                       m_ddr_b_err,

    output reg                       mapc_fatal,
    output reg [`BFT_MAPC_EVT_W-1:0] mapc_events
);

  localparam OW = `BFT_MAPC_OPB_W;
  localparam MW = `BFT_MAPC_MSHR_W;
  localparam RW = `BFT_MAPC_ROWSEL_W;
  localparam TW = `BFT_MAPC_TAG_W;
  localparam SETW = `BFT_MAPC_SET_W;
  localparam WAYW = `BFT_MAPC_WAY_W;
  localparam CRW = `BFT_MAPC_CRED_W;

  localparam WALK_IDLE = 3'd0;
  localparam WALK_DRAIN = 3'd1;
  localparam WALK_SCAN = 3'd2;
  localparam WALK_WAITB = 3'd3;
  localparam WALK_RESULT = 3'd4;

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
  // Ports are closed during reset and for the cycle after it
  // -------------------------------------------------------------------------
  reg run_reg;
  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  // -------------------------------------------------------------------------
  // Submodule wires
  // -------------------------------------------------------------------------
  wire cam_hit;
  wire [MW-1:0] cam_idx;
  wire [`BFT_MAPC_MM_W-1:0] q_mode;
  wire [WAYW-1:0] q_way;
  wire q_loaded;
  wire [RW-1:0] q_first;
  wire [RW-1:0] q_last;
  wire [MW-1:0] free_idx;
  wire [MW:0] free_count;
  wire [`BFT_MAPC_POOL_W:0] pool_count;
  wire mshr_busy;
  wire arq_valid;
  wire arq_ready;
  wire [MW-1:0] arq_idx;
  wire [`BFT_SEG_W-1:0] arq_seg;
  wire [RW-1:0] arq_first;
  wire [RW-1:0] arq_last;
  wire fq_valid;
  wire [MW-1:0] fq_idx;
  wire [`BFT_SEG_W-1:0] fq_seg;
  wire [WAYW-1:0] fq_way;
  wire rep_valid;
  wire [MW-1:0] rep_idx;
  wire [OW-1:0] rep_opb;
  wire line_free;
  wire [SETW-1:0] line_free_set;
  wire [WAYW-1:0] line_free_way;
  wire mb_we;
  wire [1:0] mb_bank;
  wire [5:0] mb_addr;
  wire [`BFT_ROW_W-1:0] mb_wdata;
  wire data_done;
  wire [MW-1:0] data_done_idx;
  wire wq_valid;
  wire [`BFT_ROW_W-1:0] wq_data;
  wire [`BFT_DDR_STRB_W-1:0] wq_strb;
  wire wq_last;
  wire aq_valid;
  wire [`BFT_SEG_W-1:0] aq_seg;
  wire [RW-1:0] aq_row;
  wire [RW-1:0] aq_len;
  wire [`BFT_MAPC_BK_W-1:0] aq_bkind;
  wire [MW-1:0] aq_bidx;
  wire [OW-1:0] aq_opb;
  wire cq_valid;
  wire [`BFT_ROW_W-1:0] cq_data;
  wire cq_last;
  wire [OW-1:0] cq_opb;
  wire hold_dec;
  wire [MW-1:0] hold_dec_idx;
  wire cas_fail;
  wire w_pop;
  wire b_done;
  wire wbt_free;
  wire [`BFT_MAPC_WBT_W-1:0] wbt_free_idx;
  wire na_done;
  wire [MW-1:0] na_done_idx;
  wire copy_done;
  wire done_valid;
  wire done_ready;
  wire [OW-1:0] done_opb;
  wire axi_err;

  // -------------------------------------------------------------------------
  // Arbitration
  // -------------------------------------------------------------------------
  wire [5:0] client_valid = {
    csr_map_valid, gc_map_valid, jrnl_map_valid, trim_map_valid, wbuf_map_valid, host_map_valid
  };
  wire [OW-1:0] client_opb[0:5];
  assign client_opb[0] = {
    `BFT_MCL_HOST, host_map_op, host_map_gmi, host_map_value, host_map_expect, host_map_ctx
  };
  assign client_opb[1] = {
    `BFT_MCL_WBUF, wbuf_map_op, wbuf_map_gmi, wbuf_map_value, wbuf_map_expect, wbuf_map_ctx
  };
  assign client_opb[2] = {
    `BFT_MCL_TRIM, trim_map_op, trim_map_gmi, trim_map_value, trim_map_expect, trim_map_ctx
  };
  assign client_opb[3] = {
    `BFT_MCL_JRNL, jrnl_map_op, jrnl_map_gmi, jrnl_map_value, jrnl_map_expect, jrnl_map_ctx
  };
  assign client_opb[4] = {
    `BFT_MCL_GC, gc_map_op, gc_map_gmi, gc_map_value, gc_map_expect, gc_map_ctx
  };
  assign client_opb[5] = {
    `BFT_MCL_CSR, csr_map_op, csr_map_gmi, csr_map_value, csr_map_expect, csr_map_ctx
  };

  reg s1_valid_reg;
  reg [`BFT_MAPC_SRC_W-1:0] s1_src_reg;
  reg [OW-1:0] s1_opb_reg;
  reg [MW-1:0] s1_mshr_reg;
  reg [WAYW-1:0] s1_way_reg;
  reg s2_valid_reg;
  reg [`BFT_MAPC_SRC_W-1:0] s2_src_reg;
  reg s2_exp_reg;
  reg barrier_reg;
  reg [2:0] walk_state_reg;
  reg [OW-1:0] walk_opb_reg;
  reg walk_op_valid;
  reg [WAYW-1:0] walk_way;
  reg [SETW-1:0] walk_set_reg;
  wire s1_adv;
  wire s1_free = !s1_valid_reg || s1_adv;

  wire walk_res_valid = walk_state_reg == WALK_RESULT;
  wire take_done = s1_free && done_valid;
  wire take_wres = s1_free && !done_valid && walk_res_valid;
  wire take_fill = s1_free && !done_valid && !walk_res_valid && fq_valid;
  wire take_rep = s1_free && !done_valid && !walk_res_valid && !fq_valid && rep_valid;
  wire take_walk = s1_free && !done_valid && !walk_res_valid && !fq_valid && !rep_valid &&
      walk_op_valid;
  wire internal_req = done_valid || walk_res_valid || fq_valid || rep_valid || walk_op_valid;

  // every client operation ahead of the way compare may still need an MSHR and a list entry
  wire [1:0] client_need = 2'd1 + {1'b0, s1_valid_reg && s1_src_reg == `BFT_MAPC_SRC_CLIENT}
                         + {1'b0, s2_valid_reg && !s2_exp_reg && s2_src_reg == `BFT_MAPC_SRC_CLIENT};
  wire client_open = rst_n && run_reg && !barrier_reg && s1_free && !internal_req &&
      free_count >= {{(MW - 1) {1'b0}}, client_need} &&
      pool_count >= {{(`BFT_MAPC_POOL_W - 1) {1'b0}}, client_need};

  wire [5:0] client_grant;
  wire client_any;

  bft_rr_arb #(
      .N(6)
  ) u_client_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (client_valid),
      .accept     (client_open),
      .grant      (client_grant),
      .grant_valid(client_any)
  );

  wire take_client = client_open && client_any;
  assign host_map_ready = client_open && client_grant[0];
  assign wbuf_map_ready = client_open && client_grant[1];
  assign trim_map_ready = client_open && client_grant[2];
  assign jrnl_map_ready = client_open && client_grant[3];
  assign gc_map_ready   = client_open && client_grant[4];
  assign csr_map_ready  = client_open && client_grant[5];

  reg [OW-1:0] client_pick;
  always @(*) begin
    client_pick = client_opb[0];
    for (i = 5; i >= 0; i = i - 1) begin
      if (client_grant[i]) client_pick = client_opb[i];
    end
  end

  wire [`BFT_MOP_W-1:0] client_op = client_pick[`BFT_MAPC_OPB_OP];
  wire client_global = client_op == `BFT_MOP_CLEAN_ALL || client_op == `BFT_MOP_INVAL_ALL;
  wire s0_take = take_done || take_wres || take_fill || take_rep || take_walk || take_client;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_free) begin
      s1_valid_reg <= s0_take;
    end
  end

  always @(posedge clk) begin
    if (s1_free && s0_take) begin
      s1_way_reg  <= fq_way;
      s1_mshr_reg <= take_fill ? fq_idx : rep_idx;
      if (take_done) begin
        s1_src_reg <= `BFT_MAPC_SRC_DONE;
        s1_opb_reg <= done_opb;
      end else if (take_wres) begin
        s1_src_reg <= `BFT_MAPC_SRC_DONE;
        s1_opb_reg <= walk_opb_reg;
      end else if (take_fill) begin
        s1_src_reg <= `BFT_MAPC_SRC_FILL;
        s1_opb_reg <= {{(OW - 31 - 88) {1'b0}}, fq_seg, 6'd0, 88'd0};
      end else if (take_rep) begin
        s1_src_reg <= `BFT_MAPC_SRC_REPLAY;
        s1_opb_reg <= rep_opb;
      end else if (take_walk) begin
        s1_src_reg <= `BFT_MAPC_SRC_WALK;
        s1_opb_reg <= {{(OW - 88 - 13) {1'b0}}, walk_set_reg, 6'd0, 88'd0};
        s1_way_reg <= walk_way;
      end else begin
        s1_src_reg <= `BFT_MAPC_SRC_CLIENT;
        s1_opb_reg <= client_pick;
      end
    end
  end

  assign done_ready = take_done;

  // -------------------------------------------------------------------------
  // Tag read
  // -------------------------------------------------------------------------
  wire s2_free;
  assign s1_adv = s1_valid_reg && s2_free;

  wire                           tag_we;
  wire [`BFT_MAPC_TAGWORD_W-1:0] tag_wdata;

  reg  [                 OW-1:0] s2_opb_reg;
  reg  [                 MW-1:0] s2_mshr_reg;
  reg  [               WAYW-1:0] s2_way_reg;

  always @(posedge clk) begin
    if (s1_adv) begin
      s2_src_reg  <= s1_src_reg;
      s2_opb_reg  <= s1_opb_reg;
      s2_mshr_reg <= s1_mshr_reg;
      s2_way_reg  <= s1_way_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Way compare with MSHR match
  // -------------------------------------------------------------------------
  reg [CRW-1:0] beat_cred_reg;
  reg [CRW-1:0] burst_cred_reg;
  reg copy_busy_reg;

  wire [`BFT_MOP_W-1:0] s2_op = s2_opb_reg[`BFT_MAPC_OPB_OP];
  wire [`BFT_SEG_W-1:0] s2_seg = s2_opb_reg[`BFT_MAPC_OPB_SEG];
  wire [SETW-1:0] s2_set = s2_opb_reg[`BFT_MAPC_OPB_SET];
  wire [TW-1:0] s2_tag = s2_opb_reg[`BFT_MAPC_OPB_TAG];
  wire [RW-1:0] s2_row = s2_opb_reg[`BFT_MAPC_OPB_ROW];
  wire [5:0] s2_first6 = s2_opb_reg[`BFT_MAPC_OPB_FIRST];
  wire [5:0] s2_last6_in = s2_opb_reg[`BFT_MAPC_OPB_LAST];
  wire [RW-1:0] s2_last_row = (s2_last6_in < s2_first6) ? s2_first6[5:3] : s2_last6_in[5:3];

  wire [`BFT_MAPC_TAGWORD_W-1:0] tagword;
  wire [7:0] set_valid;
  wire [7:0] set_dirty;
  wire [7:0] set_pending;
  wire [6:0] set_plru;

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

  // outstanding write-backs
  wire wbt_hit;
  wire [`BFT_MAPC_WBT_W-1:0] wbt_hit_idx;
  wire wbt_any_free;
  wire [`BFT_MAPC_WBT_W-1:0] wbt_free_pick;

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
  reg [`BFT_MAPC_MM_W-1:0] a_alloc_mode;
  reg a_append;
  reg [MW-1:0] a_append_idx;
  reg a_evict;
  reg a_upgrade;
  reg a_rearm;
  reg a_stay;
  reg a_verdict;
  reg a_consumed;
  reg a_fill;
  reg a_result;
  reg a_wclean;
  reg a_global;
  reg a_hit_event;
  reg a_miss_event;

  always @(*) begin
    a_hit        = 1'b0;
    a_way        = s2_way_reg;
    a_na         = 1'b0;
    a_alloc      = 1'b0;
    a_alloc_mode = `BFT_MAPC_MM_WAIT;
    a_append     = 1'b0;
    a_append_idx = cam_idx;
    a_evict      = 1'b0;
    a_upgrade    = 1'b0;
    a_rearm      = 1'b0;
    a_stay       = 1'b0;
    a_verdict    = 1'b0;
    a_consumed   = 1'b0;
    a_fill       = 1'b0;
    a_result     = 1'b0;
    a_wclean     = 1'b0;
    a_global     = 1'b0;
    a_hit_event  = 1'b0;
    a_miss_event = 1'b0;
    case (s2_src_reg)
      `BFT_MAPC_SRC_DONE: a_result = 1'b1;
      `BFT_MAPC_SRC_FILL: a_fill = 1'b1;
      `BFT_MAPC_SRC_WALK: a_wclean = 1'b1;
      `BFT_MAPC_SRC_REPLAY: begin
        a_verdict = 1'b1;
        if (q_mode == `BFT_MAPC_MM_FILLED) begin
          a_hit      = 1'b1;
          a_way      = q_way;
          a_consumed = 1'b1;
        end else if (op_na && na_covered) begin
          a_na       = 1'b1;
          a_consumed = 1'b1;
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
          a_append_idx = free_idx;
          if (op_na) begin
            a_alloc_mode = `BFT_MAPC_MM_NA_FETCH;
          end else if (any_cand) begin
            a_alloc_mode = `BFT_MAPC_MM_FILL_FETCH;
            a_evict      = 1'b1;
          end
        end
      end
    endcase
  end

  // pass template of the action
  reg                       t_pass;
  reg  [`BFT_MAPC_PK_W-1:0] t_kind;
  reg  [`BFT_MAPC_RS_W-1:0] t_src;
  reg  [          WAYW-1:0] t_way;
  reg  [            RW-1:0] t_first;
  reg  [            RW-1:0] t_last;
  reg                       t_res;
  reg                       t_rbw;
  reg                       t_wpush;
  reg                       t_cpush;
  reg  [    `BFT_SEG_W-1:0] t_wseg;
  reg  [            RW-1:0] t_wrow;
  reg  [`BFT_MAPC_BK_W-1:0] t_bkind;
  reg  [            MW-1:0] t_bidx;
  reg                       t_hrel;
  reg  [               3:0] need_beats;
  reg                       need_burst;
  reg                       need_wbt;
  reg                       need_copy;
  reg                       t_dirty_clear;
  reg                       t_dirty_set;
  reg                       t_hold;
  reg                       t_unload;
  reg                       wb_event;

  wire                      way_dirty = set_valid[a_way] && set_dirty[a_way];

  always @(*) begin
    t_pass        = 1'b0;
    t_kind        = `BFT_MAPC_PK_RESULT;
    t_src         = `BFT_MAPC_RS_NONE;
    t_way         = a_way;
    t_first       = s2_row;
    t_last        = s2_row;
    t_res         = 1'b0;
    t_rbw         = 1'b0;
    t_wpush       = 1'b0;
    t_cpush       = 1'b0;
    t_wseg        = s2_seg;
    t_wrow        = 3'd0;
    t_bkind       = `BFT_MAPC_BK_NA;
    t_bidx        = s2_mshr_reg;
    t_hrel        = 1'b0;
    need_beats    = 4'd0;
    need_burst    = 1'b0;
    need_wbt      = 1'b0;
    need_copy     = 1'b0;
    t_dirty_clear = 1'b0;
    t_dirty_set   = 1'b0;
    t_hold        = 1'b0;
    t_unload      = 1'b0;
    wb_event      = 1'b0;

    if (a_result) begin
      t_pass = 1'b1;
      t_res  = 1'b1;
    end

    if (a_fill) begin
      t_pass  = 1'b1;
      t_kind  = `BFT_MAPC_PK_FILL;
      t_src   = `BFT_MAPC_RS_MBUF;
      t_first = 3'd0;
      t_last  = 3'd7;
      t_rbw   = 1'b1;
    end

    // dirty line write-back: eviction, CLEAN of a dirty line, walk step
    if ((a_evict && victim_dirty) || (a_wclean && way_dirty) ||
        (a_hit && s2_op == `BFT_MOP_CLEAN && way_dirty)) begin
      t_pass     = 1'b1;
      t_kind     = `BFT_MAPC_PK_WB;
      t_src      = `BFT_MAPC_RS_ARRAY;
      t_first    = 3'd0;
      t_last     = 3'd7;
      t_wpush    = 1'b1;
      need_beats = 4'd8;
      need_burst = 1'b1;
      wb_event   = 1'b1;
      if (a_evict) begin
        t_way    = victim;
        t_wseg   = victim_seg;
        t_bkind  = `BFT_MAPC_BK_EVICT;
        t_bidx   = {1'b0, wbt_free_pick};
        need_wbt = 1'b1;
      end else begin
        t_wseg        = a_wclean ? {tagword[a_way*TW+:TW], s2_set} : s2_seg;
        t_bkind       = a_wclean ? `BFT_MAPC_BK_WALK : `BFT_MAPC_BK_CLEAN;
        t_dirty_clear = 1'b1;
      end
    end else if (a_hit) begin
      t_pass      = 1'b1;
      t_src       = `BFT_MAPC_RS_ARRAY;
      t_dirty_set = op_modify;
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

  wire res_ok = {1'b0, need_beats} <= beat_cred_reg &&
      {{(CRW - 1) {1'b0}}, need_burst} <= burst_cred_reg &&
      (!need_wbt || wbt_any_free) && (!need_copy || !copy_busy_reg);

  // pass expansion
  wire p_ready;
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
  reg [MW-1:0] exp_bidx_reg;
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
      if (s2_free) s2_valid_reg <= s1_adv;
      if (commit_more) s2_exp_reg <= 1'b1;
      else if (exp_end) s2_exp_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (commit_more) begin
      exp_kind_reg  <= t_kind;
      exp_src_reg   <= t_src;
      exp_way_reg   <= t_way;
      exp_row_reg   <= t_first + 3'd1;
      exp_last_reg  <= t_last;
      exp_res_reg   <= t_res;
      exp_rbw_reg   <= t_rbw;
      exp_wpush_reg <= t_wpush;
      exp_cpush_reg <= t_cpush;
      exp_wseg_reg  <= t_wseg;
      exp_wrow_reg  <= t_wrow;
      exp_bkind_reg <= t_bkind;
      exp_bidx_reg  <= t_bidx;
      exp_hrel_reg  <= t_hrel;
    end else if (s2_exp_reg && p_ready) begin
      exp_row_reg <= exp_row_reg + 3'd1;
    end
  end

  wire p_valid = s2_valid_reg && (s2_exp_reg || (!s2_exp_reg && res_ok && t_pass));
  wire [RW-1:0] p_row = s2_exp_reg ? exp_row_reg : t_first;
  wire [RW-1:0] p_end = s2_exp_reg ? exp_last_reg : t_last;
  wire [`BFT_MAPC_PK_W-1:0] p_kind = s2_exp_reg ? exp_kind_reg : t_kind;
  wire [`BFT_MAPC_RS_W-1:0] p_src = s2_exp_reg ? exp_src_reg : t_src;
  wire [WAYW-1:0] p_way = s2_exp_reg ? exp_way_reg : t_way;
  wire p_res = s2_exp_reg ? exp_res_reg : t_res;
  wire p_rbw = s2_exp_reg ? exp_rbw_reg : t_rbw;
  wire p_wpush = s2_exp_reg ? exp_wpush_reg : t_wpush;
  wire p_cpush = s2_exp_reg ? exp_cpush_reg : t_cpush;
  wire [`BFT_SEG_W-1:0] p_wseg = s2_exp_reg ? exp_wseg_reg : t_wseg;
  wire [RW-1:0] p_wrow = s2_exp_reg ? exp_wrow_reg : t_wrow;
  wire [`BFT_MAPC_BK_W-1:0] p_bkind = s2_exp_reg ? exp_bkind_reg : t_bkind;
  wire [MW-1:0] p_bidx = s2_exp_reg ? exp_bidx_reg : t_bidx;
  wire p_hrel = (s2_exp_reg ? exp_hrel_reg : t_hrel) && p_row == p_end;
  wire [RW-1:0] p_wlen = p_end - p_wrow;

  // -------------------------------------------------------------------------
  // Line state, pseudo-LRU, tags and write-back table
  // -------------------------------------------------------------------------
  wire line_we = commit && (a_hit || a_evict || a_fill || a_wclean);
  wire [WAYW-1:0] line_way = a_evict ? victim : a_way;
  reg walk_inval;

  assign tag_we = commit && a_evict;
  reg [`BFT_MAPC_TAGWORD_W-1:0] tag_new_word;
  always @(*) begin
    tag_new_word = tagword;
    tag_new_word[victim*TW+:TW] = s2_tag;
  end
  assign tag_wdata = tag_new_word;

  wire [7:0] walk_set_dirty;

  bft_mapc_tag u_tag (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (s1_adv),
      .rd_set       (s1_opb_reg[`BFT_MAPC_OPB_SET]),
      .set          (s2_set),
      .seg          (s2_seg),
      .tag_we       (tag_we),
      .tag_wdata    (tag_wdata),
      .tagword      (tagword),
      .set_valid    (set_valid),
      .set_dirty    (set_dirty),
      .set_pending  (set_pending),
      .set_plru     (set_plru),
      .line_we      (line_we),
      .line_way     (line_way),
      .line_evict   (a_evict),
      .line_fill    (a_fill),
      .dirty_clear  (t_dirty_clear),
      .dirty_set    (t_dirty_set),
      .plru_we      (commit && (a_hit || a_evict)),
      .plru_next    (plru_touch(set_plru, line_way)),
      .line_free    (line_free),
      .line_free_set(line_free_set),
      .line_free_way(line_free_way),
      .inval        (walk_inval),
      .walk_set     (walk_set_reg),
      .walk_dirty   (walk_set_dirty),
      .wbt_hit      (wbt_hit),
      .wbt_hit_idx  (wbt_hit_idx),
      .wbt_any_free (wbt_any_free),
      .wbt_free_pick(wbt_free_pick),
      .wbt_alloc    (commit && need_wbt),
      .wbt_alloc_seg(victim_seg),
      .wbt_free     (wbt_free),
      .wbt_free_idx (wbt_free_idx)
  );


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

  // -------------------------------------------------------------------------
  // Walk for CLEAN_ALL and INVAL_ALL
  // -------------------------------------------------------------------------
  reg [7:0] walk_mask_reg;
  reg walk_loaded_reg;
  reg walk_clean_reg;
  wire walk_start = commit && a_global;
  wire       walk_in_pipe = (s1_valid_reg && s1_src_reg == `BFT_MAPC_SRC_WALK) ||
      (s2_valid_reg && s2_src_reg == `BFT_MAPC_SRC_WALK);
  wire       writes_idle = beat_cred_reg == `BFT_MAPC_WBEATS &&
      burst_cred_reg == `BFT_MAPC_WBURSTS && !copy_busy_reg;

  always @(*) begin
    walk_op_valid = walk_state_reg == WALK_SCAN && walk_loaded_reg && walk_mask_reg != 8'd0;
    walk_way = 3'd0;
    for (i = 7; i >= 0; i = i - 1) begin
      if (walk_mask_reg[i]) walk_way = i[WAYW-1:0];
    end
    walk_inval = walk_state_reg == WALK_DRAIN && !mshr_busy && !walk_clean_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_state_reg  <= WALK_IDLE;
      walk_loaded_reg <= 1'b0;
      walk_clean_reg  <= 1'b0;
      walk_set_reg    <= {SETW{1'b0}};
      walk_mask_reg   <= 8'd0;
      barrier_reg     <= 1'b0;
    end else begin
      if (take_client && client_global) barrier_reg <= 1'b1;
      case (walk_state_reg)
        WALK_IDLE: begin
          if (walk_start) begin
            walk_state_reg <= WALK_DRAIN;
            walk_clean_reg <= s2_op == `BFT_MOP_CLEAN_ALL;
          end
        end
        WALK_DRAIN: begin
          if (!mshr_busy) begin
            walk_state_reg  <= walk_clean_reg ? WALK_SCAN : WALK_WAITB;
            walk_set_reg    <= {SETW{1'b0}};
            walk_loaded_reg <= 1'b0;
          end
        end
        WALK_SCAN: begin
          if (!walk_loaded_reg) begin
            walk_mask_reg   <= walk_set_dirty;
            walk_loaded_reg <= 1'b1;
          end else if (walk_mask_reg != 8'd0) begin
            if (take_walk) walk_mask_reg[walk_way] <= 1'b0;
          end else if (walk_set_reg == {SETW{1'b1}}) begin
            walk_state_reg <= WALK_WAITB;
          end else begin
            walk_set_reg    <= walk_set_reg + 1'b1;
            walk_loaded_reg <= 1'b0;
          end
        end
        WALK_WAITB: begin
          if (writes_idle && !walk_in_pipe) walk_state_reg <= WALK_RESULT;
        end
        default: begin
          if (take_wres) begin
            walk_state_reg <= WALK_IDLE;
            barrier_reg    <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_start) walk_opb_reg <= s2_opb_reg;
  end

  // -------------------------------------------------------------------------
  // Events and fatal status
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      mapc_fatal  <= 1'b0;
      mapc_events <= {`BFT_MAPC_EVT_W{1'b0}};
    end else begin
      if (axi_err) mapc_fatal <= 1'b1;
      mapc_events[`BFT_MEV_HIT]       <= commit && a_hit_event;
      mapc_events[`BFT_MEV_MISS]      <= commit && a_miss_event;
      mapc_events[`BFT_MEV_WRITEBACK] <= commit && wb_event;
      mapc_events[`BFT_MEV_AXI_ERROR] <= axi_err;
    end
  end

  // -------------------------------------------------------------------------
  // Submodules
  // -------------------------------------------------------------------------
  bft_mapc_mshr u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cam_seg         (s2_seg),
      .cam_hit         (cam_hit),
      .cam_idx         (cam_idx),
      .q_idx           (s2_mshr_reg),
      .q_mode          (q_mode),
      .q_way           (q_way),
      .q_loaded        (q_loaded),
      .q_first         (q_first),
      .q_last          (q_last),
      .free_idx        (free_idx),
      .free_count      (free_count),
      .pool_count      (pool_count),
      .busy            (mshr_busy),
      .cmd_alloc       (commit && a_alloc),
      .alloc_seg       (s2_seg),
      .alloc_mode      (a_alloc_mode),
      .alloc_way       (victim),
      .alloc_first     (op_na ? na_first : 3'd0),
      .alloc_last      (op_na ? na_last : 3'd7),
      .alloc_none      (op_na && na_none),
      .alloc_dep       (wbt_hit),
      .alloc_dep_idx   (wbt_hit_idx),
      .cmd_append      (commit && a_append),
      .append_idx      (a_append_idx),
      .append_opb      (s2_opb_reg),
      .cmd_verdict     (commit && a_verdict),
      .verdict_idx     (s2_mshr_reg),
      .verdict_consumed(a_consumed),
      .cmd_rearm       (commit && a_rearm),
      .cmd_upgrade     (commit && a_upgrade),
      .cmd_wait        (commit && a_stay),
      .cmd_way         (victim),
      .cmd_first       (a_upgrade ? 3'd0 : na_first),
      .cmd_last        (a_upgrade ? 3'd7 : na_last),
      .cmd_none        (a_rearm && na_none),
      .cmd_unload      (commit && a_na && t_unload),
      .cmd_hold        (commit && a_na && t_hold),
      .cmd_fill        (commit && a_fill),
      .fill_idx        (s2_mshr_reg),
      .hold_dec_a      (hold_dec),
      .hold_dec_a_idx  (hold_dec_idx),
      .hold_dec_b      (na_done),
      .hold_dec_b_idx  (na_done_idx),
      .wbt_free        (wbt_free),
      .wbt_free_idx    (wbt_free_idx),
      .data_done       (data_done),
      .data_done_idx   (data_done_idx),
      .arq_valid       (arq_valid),
      .arq_ready       (arq_ready),
      .arq_idx         (arq_idx),
      .arq_seg         (arq_seg),
      .arq_first       (arq_first),
      .arq_last        (arq_last),
      .fq_valid        (fq_valid),
      .fq_accept       (take_fill),
      .fq_idx          (fq_idx),
      .fq_seg          (fq_seg),
      .fq_way          (fq_way),
      .rep_valid       (rep_valid),
      .rep_accept      (take_rep),
      .rep_idx         (rep_idx),
      .rep_opb         (rep_opb),
      .line_free       (line_free),
      .line_free_set   (line_free_set),
      .line_free_way   (line_free_way)
  );

  wire all_mres_ready = cmd_mres_ready && wbuf_mres_ready && trim_mres_ready &&
      jrnl_mres_ready && gc_mres_ready && csr_mres_ready;

  bft_mapc_data u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .p_valid      (p_valid),
      .p_ready      (p_ready),
      .p_kind       (p_kind),
      .p_src        (p_src),
      .p_arow       ({s2_set, p_way, p_row}),
      .p_mshr       (s2_mshr_reg),
      .p_opb        (s2_opb_reg),
      .p_res        (p_res),
      .p_last       (p_row == p_end),
      .p_rbw        (p_rbw),
      .p_wpush      (p_wpush),
      .p_cpush      (p_cpush),
      .p_wseg       (p_wseg),
      .p_wrow       (p_wrow),
      .p_wlen       (p_wlen),
      .p_bkind      (p_bkind),
      .p_bidx       (p_bidx),
      .p_hrel       (p_hrel),
      .mb_we        (mb_we),
      .mb_bank      (mb_bank),
      .mb_addr      (mb_addr),
      .mb_wdata     (mb_wdata),
      .wq_valid     (wq_valid),
      .wq_data      (wq_data),
      .wq_strb      (wq_strb),
      .wq_last      (wq_last),
      .aq_valid     (aq_valid),
      .aq_seg       (aq_seg),
      .aq_row       (aq_row),
      .aq_len       (aq_len),
      .aq_bkind     (aq_bkind),
      .aq_bidx      (aq_bidx),
      .aq_opb       (aq_opb),
      .cq_valid     (cq_valid),
      .cq_data      (cq_data),
      .cq_last      (cq_last),
      .cq_opb       (cq_opb),
      .hold_dec     (hold_dec),
      .hold_dec_idx (hold_dec_idx),
      .cas_fail     (cas_fail),
      .mres_valid   (mres_valid),
      .mres_client  (mres_client),
      .mres_op      (mres_op),
      .mres_gmi     (mres_gmi),
      .mres_old     (mres_old),
      .mres_new     (mres_new),
      .mres_ok      (mres_ok),
      .mres_ctx     (mres_ctx),
      .mres_row     (mres_row),
      .mres_row_mask(mres_row_mask),
      .mres_last    (mres_last),
      .mres_ready   (all_mres_ready)
  );

  bft_mapc_axi u_axi (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_l2p_base  (reg_l2p_base),
      .arq_valid     (arq_valid),
      .arq_ready     (arq_ready),
      .arq_idx       (arq_idx),
      .arq_seg       (arq_seg),
      .arq_first     (arq_first),
      .arq_last      (arq_last),
      .mb_we         (mb_we),
      .mb_bank       (mb_bank),
      .mb_addr       (mb_addr),
      .mb_wdata      (mb_wdata),
      .data_done     (data_done),
      .data_done_idx (data_done_idx),
      .wq_valid      (wq_valid),
      .wq_data       (wq_data),
      .wq_strb       (wq_strb),
      .wq_last       (wq_last),
      .aq_valid      (aq_valid),
      .aq_seg        (aq_seg),
      .aq_row        (aq_row),
      .aq_len        (aq_len),
      .aq_bkind      (aq_bkind),
      .aq_bidx       (aq_bidx),
      .aq_opb        (aq_opb),
      .cq_valid      (cq_valid),
      .cq_data       (cq_data),
      .cq_last       (cq_last),
      .cq_opb        (cq_opb),
      .pv_rd_valid   (pv_rd_valid),
      .pv_rd_slot    (pv_rd_slot),
      .pv_rd_value   (pv_rd_value),
      .w_pop         (w_pop),
      .b_done        (b_done),
      .wbt_free      (wbt_free),
      .wbt_free_idx  (wbt_free_idx),
      .na_done       (na_done),
      .na_done_idx   (na_done_idx),
      .copy_done     (copy_done),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_opb      (done_opb),
      .m_ddr_ar_valid(m_ddr_ar_valid),
      .m_ddr_ar_ready(m_ddr_ar_ready),
      .m_ddr_ar_addr (m_ddr_ar_addr),
      .m_ddr_ar_len  (m_ddr_ar_len),
      .m_ddr_r_valid (m_ddr_r_valid),
      .m_ddr_r_ready (m_ddr_r_ready),
      .m_ddr_r_data  (m_ddr_r_data),
      .m_ddr_r_last  (m_ddr_r_last),
      .m_ddr_r_err   (m_ddr_r_err),
      .m_ddr_aw_valid(m_ddr_aw_valid),
      .m_ddr_aw_ready(m_ddr_aw_ready),
      .m_ddr_aw_addr (m_ddr_aw_addr),
      .m_ddr_aw_len  (m_ddr_aw_len),
      .m_ddr_w_valid (m_ddr_w_valid),
      .m_ddr_w_ready (m_ddr_w_ready),
      .m_ddr_w_data  (m_ddr_w_data),
      .m_ddr_w_strb  (m_ddr_w_strb),
      .m_ddr_w_last  (m_ddr_w_last),
      .m_ddr_b_valid (m_ddr_b_valid),
      .m_ddr_b_ready (m_ddr_b_ready),
      .m_ddr_b_err   (m_ddr_b_err),
      .axi_err       (axi_err)
  );

endmodule
