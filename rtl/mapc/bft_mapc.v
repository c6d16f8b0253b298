// Map cache: the one place where map entries are read and changed. One
// operation a cycle passes arbitration, tag read and way compare into the
// select stage, where it hits, joins the list of the MSHR that owns its
// segment, or allocates one. Row passes then run through the data path, and
// results leave in pipeline order. Whole lines move between the array and DDR
// through the line engine, beside the passes, and a landed fill or an MSHR
// release comes back through arbitration to take effect.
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
  localparam SETW = `BFT_MAPC_SET_W;
  localparam WAYW = `BFT_MAPC_WAY_W;

  integer i;

  // ports are closed during reset and for the cycle after it
  reg run_reg;
  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  // -------------------------------------------------------------------------
  // Wires between the parts
  // -------------------------------------------------------------------------
  // way compare and select
  wire cmp_free;
  wire cmp_client;
  wire cmp_walk;
  wire [SETW-1:0] cmp_set;
  wire [`BFT_SEG_W-1:0] cmp_seg;
  wire [MW-1:0] cmp_mshr;
  wire sel_load;
  wire sel_client;
  wire sel_walk;
  wire [SETW-1:0] sel_set;
  wire [`BFT_SEG_W-1:0] sel_seg;
  wire [OW-1:0] sel_opb;
  wire walk_start;
  wire walk_clean;
  wire writes_idle;
  wire hit_event;
  wire miss_event;
  wire wb_event;

  // tags
  wire tag_we;
  wire [`BFT_MAPC_TAGWORD_W-1:0] tag_wdata;
  wire [`BFT_MAPC_TAGWORD_W-1:0] tagword;
  wire [7:0] set_valid;
  wire [7:0] set_dirty;
  wire [7:0] set_pending;
  wire [6:0] set_plru;
  wire state_we;
  wire [7:0] new_valid;
  wire [7:0] new_dirty;
  wire [7:0] new_pending;
  wire [6:0] new_plru;
  wire wbt_hit;
  wire [`BFT_MAPC_WBT_W-1:0] wbt_hit_idx;
  wire wbt_any_free;
  wire [`BFT_MAPC_WBT_W-1:0] wbt_free_pick;
  wire [`BFT_MAPC_WBT-1:0] wbt_live;
  wire wbt_alloc;
  wire [`BFT_SEG_W-1:0] wbt_alloc_seg;
  wire [7:0] walk_dirty;

  // MSHRs
  wire cam_hit;
  wire [MW-1:0] cam_idx;
  wire [`BFT_MAPC_MM_W-1:0] q_mode;
  wire [WAYW-1:0] q_way;
  wire q_loaded;
  wire [RW-1:0] q_first;
  wire [RW-1:0] q_last;
  wire q_landed;
  wire q_freeable;
  wire [MW-1:0] free_idx;
  wire [MW:0] free_count;
  wire [`BFT_MAPC_POOL_W:0] pool_count;
  wire mshr_busy;
  wire cmd_alloc;
  wire [`BFT_MAPC_MM_W-1:0] alloc_mode;
  wire [WAYW-1:0] alloc_way;
  wire [RW-1:0] alloc_first;
  wire [RW-1:0] alloc_last;
  wire alloc_none;
  wire alloc_wbw;
  wire alloc_dep;
  wire [`BFT_MAPC_WBT_W-1:0] alloc_dep_idx;
  wire cmd_append;
  wire [MW-1:0] append_idx;
  wire [MW-1:0] verdict_idx;
  wire cmd_verdict;
  wire verdict_consumed;
  wire cmd_rearm;
  wire cmd_upgrade;
  wire cmd_wait;
  wire [RW-1:0] cmd_first;
  wire [RW-1:0] cmd_last;
  wire cmd_none;
  wire cmd_unload;
  wire cmd_hold;
  wire cmd_filled;
  wire cmd_release;
  wire ev_valid;
  wire ev_fill;
  wire [MW-1:0] ev_idx;
  wire [`BFT_SEG_W-1:0] ev_seg;
  wire [WAYW-1:0] ev_way;
  wire ev_done;
  wire arq_valid;
  wire arq_ready;
  wire [MW-1:0] arq_idx;
  wire [`BFT_SEG_W-1:0] arq_seg;
  wire [RW-1:0] arq_first;
  wire [RW-1:0] arq_last;
  wire fq_valid;
  wire fq_accept;
  wire [MW-1:0] fq_idx;
  wire [SETW-1:0] fq_set;
  wire [WAYW-1:0] fq_way;
  wire rep_valid;
  wire [MW-1:0] rep_idx;
  wire [OW-1:0] rep_opb;

  // line engine
  wire wbj_valid;
  wire [`BFT_SEG_W-1:0] wbj_seg;
  wire [WAYW-1:0] wbj_way;
  wire [`BFT_MAPC_WBT_W-1:0] wbj_wbt;
  wire [MW-1:0] wbj_mshr;
  wire wb_done;
  wire [MW-1:0] wb_done_idx;
  wire fill_done;
  wire [MW-1:0] fill_done_idx;
  wire lw_valid;
  wire [`BFT_MAPC_AROW_W-1:0] lw_arow;
  wire lw_urgent;
  wire lw_grant;
  wire [`BFT_ROW_W-1:0] lw_rdata;
  wire lf_valid;
  wire [MW-1:0] lf_mshr;
  wire [RW-1:0] lf_row;
  wire lf_grant;
  wire [`BFT_ROW_W-1:0] lf_rdata;
  wire la_valid;
  wire [`BFT_MAPC_AROW_W-1:0] la_arow;
  wire [`BFT_ROW_W-1:0] la_data;
  wire la_urgent;
  wire la_grant;
  wire ew_valid;
  wire ew_pop;
  wire [`BFT_ROW_W-1:0] ew_data;
  wire ew_last;
  wire ea_valid;
  wire ea_ready;
  wire [`BFT_SEG_W-1:0] ea_seg;
  wire [`BFT_MAPC_WBT_W-1:0] ea_wbt;

  // passes
  wire p_valid;
  wire p_ready;
  wire [`BFT_MAPC_PK_W-1:0] p_kind;
  wire [`BFT_MAPC_RS_W-1:0] p_src;
  wire [`BFT_MAPC_AROW_W-1:0] p_arow;
  wire [MW-1:0] p_mshr;
  wire p_res;
  wire p_last;
  wire p_rbw;
  wire p_wpush;
  wire p_cpush;
  wire [`BFT_SEG_W-1:0] p_wseg;
  wire [RW-1:0] p_wrow;
  wire [RW-1:0] p_wlen;
  wire [`BFT_MAPC_BK_W-1:0] p_bkind;
  wire [MW-1:0] p_bidx;
  wire p_hrel;

  // passes into the row read stage
  wire d_valid;
  wire d_ready;
  wire [`BFT_MAPC_PK_W-1:0] d_kind;
  wire [`BFT_MAPC_RS_W-1:0] d_src;
  wire [`BFT_MAPC_AROW_W-1:0] d_arow;
  wire [MW-1:0] d_mshr;
  wire [OW-1:0] d_opb;
  wire d_res;
  wire d_last;
  wire d_rbw;
  wire d_wpush;
  wire d_cpush;
  wire [`BFT_SEG_W-1:0] d_wseg;
  wire [RW-1:0] d_wrow;
  wire [RW-1:0] d_wlen;
  wire [`BFT_MAPC_BK_W-1:0] d_bkind;
  wire [MW-1:0] d_bidx;
  wire d_hrel;
  wire lw_held;
  wire la_held;

  // data path and DDR side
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

  // walk
  wire barrier;
  wire [SETW-1:0] walk_set;
  wire walk_op_valid;
  wire [WAYW-1:0] walk_way;
  wire walk_res_valid;
  wire [OW-1:0] walk_opb;
  wire walk_inval;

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
  wire s1_adv = s1_valid_reg && cmp_free;
  wire s1_free = !s1_valid_reg || s1_adv;

  // fills and releases go ahead of replays, which they enable
  wire take_done = s1_free && done_valid;
  wire take_wres = s1_free && !done_valid && walk_res_valid;
  wire take_ev = s1_free && !done_valid && !walk_res_valid && ev_valid;
  wire take_rep = s1_free && !done_valid && !walk_res_valid && !ev_valid && rep_valid;
  wire take_walk = s1_free && !done_valid && !walk_res_valid && !ev_valid && !rep_valid &&
      walk_op_valid;
  wire internal_req = done_valid || walk_res_valid || ev_valid || rep_valid || walk_op_valid;

  // Every client port has a one-entry holding register, and its ready is the
  // empty flag of that register, so a ready never follows a valid or the
  // pipeline stall. Held requests enter the pipeline oldest first, and
  // requests accepted in the same cycle go in client order (host first), so
  // the pipeline sees requests in acceptance order. A request that arrives
  // while nothing is held and the pipeline can take it goes straight on, so
  // the registers add no latency.
  wire client_open = rst_n && run_reg;

  // every client operation ahead of the select stage may still need an MSHR and a list entry
  wire [2:0] client_need = 3'd1 + {2'b0, s1_valid_reg && s1_src_reg == `BFT_MAPC_SRC_CLIENT}
                         + {2'b0, cmp_client} + {2'b0, sel_client};
  wire client_enter = run_reg && !barrier && s1_free && !internal_req &&
      free_count >= {{(MW - 2) {1'b0}}, client_need} &&
      pool_count >= {{(`BFT_MAPC_POOL_W - 2) {1'b0}}, client_need};

  reg [5:0] held_valid_reg;
  reg [OW-1:0] held_opb_reg[0:5];
  // bit j of row k: client j's held request is older than client k's
  reg [5:0] held_older_reg[0:5];

  wire [5:0] client_ready = {6{client_open}} & ~held_valid_reg;
  wire [5:0] client_new = client_valid & client_ready;
  wire held_any = |held_valid_reg;

  assign host_map_ready = client_ready[0];
  assign wbuf_map_ready = client_ready[1];
  assign trim_map_ready = client_ready[2];
  assign jrnl_map_ready = client_ready[3];
  assign gc_map_ready   = client_ready[4];
  assign csr_map_ready  = client_ready[5];

  // head: the oldest held request, else the lowest new one
  reg [5:0] held_head;
  always @(*) begin
    for (i = 0; i < 6; i = i + 1) begin
      held_head[i] = held_valid_reg[i] && !(|(held_older_reg[i] & held_valid_reg));
    end
  end
  wire [5:0] new_head = client_new & ~(client_new - 6'd1);
  wire [5:0] head_sel = held_any ? held_head : new_head;
  wire take_client = client_enter && (held_any || |client_new);

  reg [OW-1:0] client_head;
  always @(*) begin
    client_head = {OW{1'b0}};
    for (i = 0; i < 6; i = i + 1) begin
      if (head_sel[i]) client_head = client_head | (held_any ? held_opb_reg[i] : client_opb[i]);
    end
  end

  // a new request is held unless it goes straight on
  wire [5:0] held_leave = {6{take_client && held_any}} & held_head;
  wire [5:0] held_capture = client_new & ~({6{take_client && !held_any}} & new_head);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 6'd0;
      for (i = 0; i < 6; i = i + 1) held_older_reg[i] <= 6'd0;
    end else begin
      held_valid_reg <= (held_valid_reg & ~held_leave) | held_capture;
      for (i = 0; i < 6; i = i + 1) begin
        if (client_new[i]) begin
          held_older_reg[i] <= held_valid_reg | (client_new & ((6'd1 << i) - 6'd1));
        end else begin
          held_older_reg[i] <= held_older_reg[i] & ~client_new;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 6; i = i + 1) begin
      if (client_ready[i]) held_opb_reg[i] <= client_opb[i];
    end
  end

  wire [`BFT_MOP_W-1:0] client_op = client_head[`BFT_MAPC_OPB_OP];
  wire client_global = client_op == `BFT_MOP_CLEAN_ALL || client_op == `BFT_MOP_INVAL_ALL;
  wire s0_take = take_done || take_wres || take_ev || take_rep || take_walk || take_client;

  // an event carries its MSHR's segment, so the compare stage reads the right set
  reg [OW-1:0] ev_opb;
  always @(*) begin
    ev_opb = {OW{1'b0}};
    ev_opb[`BFT_MAPC_OPB_SEG] = ev_seg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_free) begin
      s1_valid_reg <= s0_take;
    end
  end

  always @(posedge clk) begin
    if (s1_free && s0_take) begin
      s1_mshr_reg <= take_ev ? ev_idx : rep_idx;
      s1_way_reg  <= take_ev ? ev_way : walk_way;
      if (take_done) begin
        s1_src_reg <= `BFT_MAPC_SRC_DONE;
        s1_opb_reg <= done_opb;
      end else if (take_wres) begin
        s1_src_reg <= `BFT_MAPC_SRC_DONE;
        s1_opb_reg <= walk_opb;
      end else if (take_ev) begin
        s1_src_reg <= ev_fill ? `BFT_MAPC_SRC_FILL : `BFT_MAPC_SRC_FREE;
        s1_opb_reg <= ev_opb;
      end else if (take_rep) begin
        s1_src_reg <= `BFT_MAPC_SRC_REPLAY;
        s1_opb_reg <= rep_opb;
      end else if (take_walk) begin
        s1_src_reg <= `BFT_MAPC_SRC_WALK;
        s1_opb_reg <= {{(OW - 88 - 13) {1'b0}}, walk_set, 6'd0, 88'd0};
      end else begin
        s1_src_reg <= `BFT_MAPC_SRC_CLIENT;
        s1_opb_reg <= client_head;
      end
    end
  end

  assign done_ready = take_done;

  // -------------------------------------------------------------------------
  // Tag read, way compare, select and walk
  // -------------------------------------------------------------------------
  bft_mapc_way u_way (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (s1_adv),
      .in_src          (s1_src_reg),
      .in_opb          (s1_opb_reg),
      .in_mshr         (s1_mshr_reg),
      .in_way          (s1_way_reg),
      .cmp_free        (cmp_free),
      .cmp_client      (cmp_client),
      .cmp_walk        (cmp_walk),
      .cmp_set         (cmp_set),
      .cmp_seg         (cmp_seg),
      .cmp_mshr        (cmp_mshr),
      .sel_load        (sel_load),
      .sel_client      (sel_client),
      .sel_walk        (sel_walk),
      .sel_set         (sel_set),
      .sel_seg         (sel_seg),
      .sel_opb         (sel_opb),
      .tagword         (tagword),
      .set_valid       (set_valid),
      .set_dirty       (set_dirty),
      .set_pending     (set_pending),
      .set_plru        (set_plru),
      .wbt_hit         (wbt_hit),
      .wbt_hit_idx     (wbt_hit_idx),
      .wbt_any_free    (wbt_any_free),
      .wbt_free_pick   (wbt_free_pick),
      .wbt_live        (wbt_live),
      .tag_we          (tag_we),
      .tag_wdata       (tag_wdata),
      .state_we        (state_we),
      .new_valid       (new_valid),
      .new_dirty       (new_dirty),
      .new_pending     (new_pending),
      .new_plru        (new_plru),
      .wbt_alloc       (wbt_alloc),
      .wbt_alloc_seg   (wbt_alloc_seg),
      .cam_hit         (cam_hit),
      .cam_idx         (cam_idx),
      .q_mode          (q_mode),
      .q_way           (q_way),
      .q_loaded        (q_loaded),
      .q_first         (q_first),
      .q_last          (q_last),
      .q_landed        (q_landed),
      .q_freeable      (q_freeable),
      .free_idx        (free_idx),
      .cmd_alloc       (cmd_alloc),
      .alloc_mode      (alloc_mode),
      .alloc_way       (alloc_way),
      .alloc_first     (alloc_first),
      .alloc_last      (alloc_last),
      .alloc_none      (alloc_none),
      .alloc_wbw       (alloc_wbw),
      .alloc_dep       (alloc_dep),
      .alloc_dep_idx   (alloc_dep_idx),
      .cmd_append      (cmd_append),
      .append_idx      (append_idx),
      .verdict_idx     (verdict_idx),
      .cmd_verdict     (cmd_verdict),
      .verdict_consumed(verdict_consumed),
      .cmd_rearm       (cmd_rearm),
      .cmd_upgrade     (cmd_upgrade),
      .cmd_wait        (cmd_wait),
      .cmd_first       (cmd_first),
      .cmd_last        (cmd_last),
      .cmd_none        (cmd_none),
      .cmd_unload      (cmd_unload),
      .cmd_hold        (cmd_hold),
      .cmd_filled      (cmd_filled),
      .cmd_release     (cmd_release),
      .ev_done         (ev_done),
      .wbj_valid       (wbj_valid),
      .wbj_seg         (wbj_seg),
      .wbj_way         (wbj_way),
      .wbj_wbt         (wbj_wbt),
      .wbj_mshr        (wbj_mshr),
      .w_pop           (w_pop),
      .b_done          (b_done),
      .cas_fail        (cas_fail),
      .copy_done       (copy_done),
      .writes_idle     (writes_idle),
      .walk_start      (walk_start),
      .walk_clean      (walk_clean),
      .p_valid         (p_valid),
      .p_ready         (p_ready),
      .p_kind          (p_kind),
      .p_src           (p_src),
      .p_arow          (p_arow),
      .p_mshr          (p_mshr),
      .p_res           (p_res),
      .p_last          (p_last),
      .p_rbw           (p_rbw),
      .p_wpush         (p_wpush),
      .p_cpush         (p_cpush),
      .p_wseg          (p_wseg),
      .p_wrow          (p_wrow),
      .p_wlen          (p_wlen),
      .p_bkind         (p_bkind),
      .p_bidx          (p_bidx),
      .p_hrel          (p_hrel),
      .hit_event       (hit_event),
      .miss_event      (miss_event),
      .wb_event        (wb_event)
  );

  bft_mapc_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .client_global(take_client && client_global),
      .walk_start   (walk_start),
      .walk_clean   (walk_clean),
      .start_opb    (sel_opb),
      .barrier      (barrier),
      .mshr_busy    (mshr_busy),
      .writes_idle  (writes_idle),
      .walk_in_pipe ((s1_valid_reg && s1_src_reg == `BFT_MAPC_SRC_WALK) || cmp_walk || sel_walk),
      .walk_set     (walk_set),
      .walk_dirty   (walk_dirty),
      .step_valid   (walk_op_valid),
      .step_way     (walk_way),
      .step_take    (take_walk),
      .res_valid    (walk_res_valid),
      .res_take     (take_wres),
      .res_opb      (walk_opb),
      .inval        (walk_inval)
  );

  bft_mapc_tag u_tag (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (s1_adv),
      .rd_set       (s1_opb_reg[`BFT_MAPC_OPB_SET]),
      .set          (cmp_set),
      .seg          (cmp_seg),
      .tagword      (tagword),
      .set_valid    (set_valid),
      .set_dirty    (set_dirty),
      .set_pending  (set_pending),
      .set_plru     (set_plru),
      .wr_set       (sel_set),
      .tag_we       (tag_we),
      .tag_wdata    (tag_wdata),
      .state_we     (state_we),
      .new_valid    (new_valid),
      .new_dirty    (new_dirty),
      .new_pending  (new_pending),
      .new_plru     (new_plru),
      .inval        (walk_inval),
      .walk_set     (walk_set),
      .walk_dirty   (walk_dirty),
      .wbt_hit      (wbt_hit),
      .wbt_hit_idx  (wbt_hit_idx),
      .wbt_any_free (wbt_any_free),
      .wbt_free_pick(wbt_free_pick),
      .wbt_live     (wbt_live),
      .wbt_alloc    (wbt_alloc),
      .wbt_alloc_seg(wbt_alloc_seg),
      .wbt_free     (wbt_free),
      .wbt_free_idx (wbt_free_idx)
  );

  // -------------------------------------------------------------------------
  // Events and fatal status
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      mapc_fatal  <= 1'b0;
      mapc_events <= {`BFT_MAPC_EVT_W{1'b0}};
    end else begin
      if (axi_err) mapc_fatal <= 1'b1;
      mapc_events[`BFT_MEV_HIT]       <= hit_event;
      mapc_events[`BFT_MEV_MISS]      <= miss_event;
      mapc_events[`BFT_MEV_WRITEBACK] <= wb_event;
      mapc_events[`BFT_MEV_AXI_ERROR] <= axi_err;
    end
  end

  // -------------------------------------------------------------------------
  // MSHRs, line engine, data path and DDR side
  // -------------------------------------------------------------------------
  bft_mapc_mshr u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cam_seg         (cmp_seg),
      .cam_hit         (cam_hit),
      .cam_idx         (cam_idx),
      .q_load          (sel_load),
      .q_cmp_idx       (cmp_mshr),
      .q_mode          (q_mode),
      .q_way           (q_way),
      .q_loaded        (q_loaded),
      .q_first         (q_first),
      .q_last          (q_last),
      .q_landed        (q_landed),
      .q_freeable      (q_freeable),
      .free_idx        (free_idx),
      .free_count      (free_count),
      .pool_count      (pool_count),
      .busy            (mshr_busy),
      .cmd_alloc       (cmd_alloc),
      .alloc_seg       (sel_seg),
      .alloc_mode      (alloc_mode),
      .alloc_way       (alloc_way),
      .alloc_first     (alloc_first),
      .alloc_last      (alloc_last),
      .alloc_none      (alloc_none),
      .alloc_dep       (alloc_dep),
      .alloc_dep_idx   (alloc_dep_idx),
      .alloc_wbw       (alloc_wbw),
      .cmd_append      (cmd_append),
      .append_idx      (append_idx),
      .append_opb      (sel_opb),
      .cmd_verdict     (cmd_verdict),
      .verdict_idx     (verdict_idx),
      .verdict_consumed(verdict_consumed),
      .cmd_rearm       (cmd_rearm),
      .cmd_upgrade     (cmd_upgrade),
      .cmd_wait        (cmd_wait),
      .cmd_way         (alloc_way),
      .cmd_first       (cmd_first),
      .cmd_last        (cmd_last),
      .cmd_none        (cmd_none),
      .cmd_unload      (cmd_unload),
      .cmd_hold        (cmd_hold),
      .cmd_filled      (cmd_filled),
      .cmd_release     (cmd_release),
      .ev_valid        (ev_valid),
      .ev_take         (take_ev),
      .ev_fill         (ev_fill),
      .ev_idx          (ev_idx),
      .ev_seg          (ev_seg),
      .ev_way          (ev_way),
      .ev_done         (ev_done),
      .wb_done         (wb_done),
      .wb_done_idx     (wb_done_idx),
      .fill_done       (fill_done),
      .fill_done_idx   (fill_done_idx),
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
      .fq_accept       (fq_accept),
      .fq_idx          (fq_idx),
      .fq_set          (fq_set),
      .fq_way          (fq_way),
      .rep_valid       (rep_valid),
      .rep_accept      (take_rep),
      .rep_idx         (rep_idx),
      .rep_opb         (rep_opb)
  );

  bft_mapc_line u_line (
      .clk          (clk),
      .rst_n        (rst_n),
      .wbj_valid    (wbj_valid),
      .wbj_seg      (wbj_seg),
      .wbj_way      (wbj_way),
      .wbj_wbt      (wbj_wbt),
      .wbj_mshr     (wbj_mshr),
      .wb_done      (wb_done),
      .wb_done_idx  (wb_done_idx),
      .fq_valid     (fq_valid),
      .fq_idx       (fq_idx),
      .fq_set       (fq_set),
      .fq_way       (fq_way),
      .fq_accept    (fq_accept),
      .fill_done    (fill_done),
      .fill_done_idx(fill_done_idx),
      .lw_valid     (lw_valid),
      .lw_arow      (lw_arow),
      .lw_urgent    (lw_urgent),
      .lw_grant     (lw_grant),
      .lw_rdata     (lw_rdata),
      .lf_valid     (lf_valid),
      .lf_mshr      (lf_mshr),
      .lf_row       (lf_row),
      .lf_grant     (lf_grant),
      .lf_rdata     (lf_rdata),
      .la_valid     (la_valid),
      .la_arow      (la_arow),
      .la_data      (la_data),
      .la_urgent    (la_urgent),
      .la_grant     (la_grant),
      .ew_valid     (ew_valid),
      .ew_pop       (ew_pop),
      .ew_data      (ew_data),
      .ew_last      (ew_last),
      .ea_valid     (ea_valid),
      .ea_ready     (ea_ready),
      .ea_seg       (ea_seg),
      .ea_wbt       (ea_wbt)
  );

  wire all_mres_ready = cmd_mres_ready && wbuf_mres_ready && trim_mres_ready &&
      jrnl_mres_ready && gc_mres_ready && csr_mres_ready;

  // -------------------------------------------------------------------------
  // Pass entry
  // -------------------------------------------------------------------------
  // A pass that the row read stage cannot take waits in one entry, so the
  // select stage sees a registered ready and the bank grant of the row read
  // never reaches select and arbitration. The line engine treats the entry's
  // row like one in the row read stage.
  reg pe_valid_reg;
  reg [`BFT_MAPC_PK_W-1:0] pe_kind_reg;
  reg [`BFT_MAPC_RS_W-1:0] pe_src_reg;
  reg [`BFT_MAPC_AROW_W-1:0] pe_arow_reg;
  reg [MW-1:0] pe_mshr_reg;
  reg [OW-1:0] pe_opb_reg;
  reg pe_res_reg;
  reg pe_last_reg;
  reg pe_rbw_reg;
  reg pe_wpush_reg;
  reg pe_cpush_reg;
  reg [`BFT_SEG_W-1:0] pe_wseg_reg;
  reg [RW-1:0] pe_wrow_reg;
  reg [RW-1:0] pe_wlen_reg;
  reg [`BFT_MAPC_BK_W-1:0] pe_bkind_reg;
  reg [MW-1:0] pe_bidx_reg;
  reg pe_hrel_reg;

  assign p_ready = !pe_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pe_valid_reg <= 1'b0;
    end else begin
      pe_valid_reg <= (pe_valid_reg || p_valid) && !d_ready;
    end
  end

  // the entry copies every offered pass and keeps it while the row read is busy
  always @(posedge clk) begin
    if (!pe_valid_reg) begin
      pe_kind_reg  <= p_kind;
      pe_src_reg   <= p_src;
      pe_arow_reg  <= p_arow;
      pe_mshr_reg  <= p_mshr;
      pe_opb_reg   <= sel_opb;
      pe_res_reg   <= p_res;
      pe_last_reg  <= p_last;
      pe_rbw_reg   <= p_rbw;
      pe_wpush_reg <= p_wpush;
      pe_cpush_reg <= p_cpush;
      pe_wseg_reg  <= p_wseg;
      pe_wrow_reg  <= p_wrow;
      pe_wlen_reg  <= p_wlen;
      pe_bkind_reg <= p_bkind;
      pe_bidx_reg  <= p_bidx;
      pe_hrel_reg  <= p_hrel;
    end
  end

  assign d_valid = pe_valid_reg || p_valid;
  assign d_kind  = pe_valid_reg ? pe_kind_reg : p_kind;
  assign d_src   = pe_valid_reg ? pe_src_reg : p_src;
  assign d_arow  = pe_valid_reg ? pe_arow_reg : p_arow;
  assign d_mshr  = pe_valid_reg ? pe_mshr_reg : p_mshr;
  assign d_opb   = pe_valid_reg ? pe_opb_reg : sel_opb;
  assign d_res   = pe_valid_reg ? pe_res_reg : p_res;
  assign d_last  = pe_valid_reg ? pe_last_reg : p_last;
  assign d_rbw   = pe_valid_reg ? pe_rbw_reg : p_rbw;
  assign d_wpush = pe_valid_reg ? pe_wpush_reg : p_wpush;
  assign d_cpush = pe_valid_reg ? pe_cpush_reg : p_cpush;
  assign d_wseg  = pe_valid_reg ? pe_wseg_reg : p_wseg;
  assign d_wrow  = pe_valid_reg ? pe_wrow_reg : p_wrow;
  assign d_wlen  = pe_valid_reg ? pe_wlen_reg : p_wlen;
  assign d_bkind = pe_valid_reg ? pe_bkind_reg : p_bkind;
  assign d_bidx  = pe_valid_reg ? pe_bidx_reg : p_bidx;
  assign d_hrel  = pe_valid_reg ? pe_hrel_reg : p_hrel;

  assign lw_held = pe_valid_reg && pe_arow_reg == lw_arow;
  assign la_held = pe_valid_reg && pe_arow_reg == la_arow;

  bft_mapc_data u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .p_valid      (d_valid),
      .p_ready      (d_ready),
      .p_kind       (d_kind),
      .p_src        (d_src),
      .p_arow       (d_arow),
      .p_mshr       (d_mshr),
      .p_opb        (d_opb),
      .p_res        (d_res),
      .p_last       (d_last),
      .p_rbw        (d_rbw),
      .p_wpush      (d_wpush),
      .p_cpush      (d_cpush),
      .p_wseg       (d_wseg),
      .p_wrow       (d_wrow),
      .p_wlen       (d_wlen),
      .p_bkind      (d_bkind),
      .p_bidx       (d_bidx),
      .p_hrel       (d_hrel),
      .lw_valid     (lw_valid && !lw_held),
      .lw_arow      (lw_arow),
      .lw_urgent    (lw_urgent),
      .lw_grant     (lw_grant),
      .lw_rdata     (lw_rdata),
      .lf_valid     (lf_valid),
      .lf_mshr      (lf_mshr),
      .lf_row       (lf_row),
      .lf_grant     (lf_grant),
      .lf_rdata     (lf_rdata),
      .la_valid     (la_valid && !la_held),
      .la_arow      (la_arow),
      .la_data      (la_data),
      .la_urgent    (la_urgent),
      .la_grant     (la_grant),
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
      .ew_valid      (ew_valid),
      .ew_pop        (ew_pop),
      .ew_data       (ew_data),
      .ew_last       (ew_last),
      .ea_valid      (ea_valid),
      .ea_ready      (ea_ready),
      .ea_seg        (ea_seg),
      .ea_wbt        (ea_wbt),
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
