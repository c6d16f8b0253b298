// Read pool and result intake. Every read LOOKUP holds one of 1,024 pool
// entries, so its result can always be absorbed: ZERO, HIT and media outcomes
// become unit events at once, and NAND addresses wait on a linked list per die
// until that die has space on hrd. The pool entry is freed with the read
// status. WRITE acknowledgements and buffer releases from the result stream go
// through the same in-order path as HIT records. A read fence tags every NAND
// read with one of four fence generations and reports when the generations
// closed by a request have no read left before hrd.
`include "bft_defs.vh"
`include "bft_cmd_in_defs.vh"

module bft_cmd_rpool (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     init_active,
    input  wire [ `BFT_RPOOL_W-1:0] init_index,
    // reservation
    output wire                     pf_valid,
    output wire [ `BFT_RPOOL_W-1:0] pf_index,
    input  wire                     pf_pop,
    input  wire                     pinfo_wr_valid,
    input  wire [ `BFT_RPOOL_W-1:0] pinfo_wr_index,
    input  wire [   `BFT_TAG_W-1:0] pinfo_wr_tag,
    input  wire [              7:0] pinfo_wr_unit,
    input  wire [`BFT_HANDLE_W-1:0] pinfo_wr_handle,
    // map results
    input  wire                     mres_valid,
    input  wire [   `BFT_MCL_W-1:0] mres_client,
    input  wire [   `BFT_MOP_W-1:0] mres_op,
    input  wire [   `BFT_PUA_W-1:0] mres_old,
    input  wire [  `BFT_MCTX_W-1:0] mres_ctx,
    output wire                     cmd_mres_ready,
    output wire                     whrd_valid,
    output wire [  `BFT_SLOT_W-1:0] whrd_slot,
    input  wire [`BFT_HANDLE_W-1:0] whrd_handle,
    // bft_sched
    output wire                     hrd_valid,
    input  wire                     hrd_ready,
    output wire [   `BFT_PUA_W-1:0] hrd_pua,
    output wire [  `BFT_OPID_W-1:0] hrd_opid,
    output wire [`BFT_HANDLE_W-1:0] hrd_handle,
    input  wire [    `BFT_DIES-1:0] hrd_space,
    input  wire                     hrst_valid,
    output wire                     hrst_ready,
    // only the pool index is needed; the class is always HOST_READ here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `BFT_OPID_W-1:0] hrst_opid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              3:0] hrst_status,
    // unit events
    output wire                     res_valid,
    output wire [`BFT_CIN_EV_W-1:0] res_data,
    input  wire                     res_ready,
    output wire                     hst_valid,
    output wire [`BFT_CIN_EV_W-1:0] hst_data,
    input  wire                     hst_ready,
    // read fence
    input  wire                     rfence_req,
    output wire                     rfence_done
);

  localparam P_W = `BFT_RPOOL_W;
  localparam INFO_W = `BFT_TAG_W + 8 + `BFT_HANDLE_W;
  localparam FG = 4;
  localparam FG_W = 2;
  localparam NAND_W = `BFT_PUA_W + `BFT_HANDLE_W;
  localparam NEXT_W = FG_W + P_W;
  localparam D = `BFT_DIES;
  localparam D_W = `BFT_DIE_W;
  localparam CNT_W = P_W + 1;

  // -------------------------------------------------------------------------
  // Free lists with a small prefetch of reserved entries
  // -------------------------------------------------------------------------
  // Results and read status free entries in the same cycle, so each has its
  // own list and neither ever waits for the other; reads alternate between them
  reg [P_W-1:0] res_wr_ptr_reg;
  reg [P_W-1:0] res_rd_ptr_reg;
  reg [CNT_W-1:0] res_count_reg;
  reg [P_W-1:0] hst_wr_ptr_reg;
  reg [P_W-1:0] hst_rd_ptr_reg;
  reg [CNT_W-1:0] hst_count_reg;
  reg fl_inflight_reg;
  reg fl_from_hst_reg;
  reg fl_turn_hst_reg;
  reg [P_W-1:0] pf_mem_reg[0:3];
  reg [1:0] pf_wr_reg;
  reg [1:0] pf_rd_reg;
  reg [2:0] pf_count_reg;
  wire [P_W-1:0] res_rd_data;
  wire [P_W-1:0] hst_rd_data;

  wire m1_free;
  wire [P_W-1:0] m1_free_index;
  wire h1_adv;
  wire [P_W-1:0] h1_index;

  wire res_push = init_active || m1_free;
  wire [P_W-1:0] res_push_data = init_active ? init_index : m1_free_index;
  wire pf_room = ({1'b0, pf_count_reg} + {3'b000, fl_inflight_reg} <= 4'd3);
  wire res_has = (res_count_reg != {CNT_W{1'b0}});
  wire hst_has = (hst_count_reg != {CNT_W{1'b0}});
  wire res_read = pf_room && res_has && (!hst_has || !fl_turn_hst_reg);
  wire hst_read = pf_room && hst_has && (!res_has || fl_turn_hst_reg);

  assign pf_valid = (pf_count_reg != 3'd0);
  assign pf_index = pf_mem_reg[pf_rd_reg];

  bft_ram_1r1w #(
      .WIDTH(P_W),
      .DEPTH(`BFT_RPOOL)
  ) u_free_res (
      .clk    (clk),
      .rd_en  (res_read),
      .rd_addr(res_rd_ptr_reg),
      .rd_data(res_rd_data),
      .wr_en  (res_push),
      .wr_addr(res_wr_ptr_reg),
      .wr_data(res_push_data)
  );

  bft_ram_1r1w #(
      .WIDTH(P_W),
      .DEPTH(`BFT_RPOOL)
  ) u_free_hst (
      .clk    (clk),
      .rd_en  (hst_read),
      .rd_addr(hst_rd_ptr_reg),
      .rd_data(hst_rd_data),
      .wr_en  (h1_adv),
      .wr_addr(hst_wr_ptr_reg),
      .wr_data(h1_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      res_wr_ptr_reg  <= {P_W{1'b0}};
      res_rd_ptr_reg  <= {P_W{1'b0}};
      res_count_reg   <= {CNT_W{1'b0}};
      hst_wr_ptr_reg  <= {P_W{1'b0}};
      hst_rd_ptr_reg  <= {P_W{1'b0}};
      hst_count_reg   <= {CNT_W{1'b0}};
      fl_inflight_reg <= 1'b0;
      fl_from_hst_reg <= 1'b0;
      fl_turn_hst_reg <= 1'b0;
      pf_wr_reg       <= 2'd0;
      pf_rd_reg       <= 2'd0;
      pf_count_reg    <= 3'd0;
    end else begin
      if (res_push) res_wr_ptr_reg <= res_wr_ptr_reg + 1'b1;
      if (res_read) res_rd_ptr_reg <= res_rd_ptr_reg + 1'b1;
      case ({
        res_push, res_read
      })
        2'b10:   res_count_reg <= res_count_reg + 1'b1;
        2'b01:   res_count_reg <= res_count_reg - 1'b1;
        default: res_count_reg <= res_count_reg;
      endcase
      if (h1_adv) hst_wr_ptr_reg <= hst_wr_ptr_reg + 1'b1;
      if (hst_read) hst_rd_ptr_reg <= hst_rd_ptr_reg + 1'b1;
      case ({
        h1_adv, hst_read
      })
        2'b10:   hst_count_reg <= hst_count_reg + 1'b1;
        2'b01:   hst_count_reg <= hst_count_reg - 1'b1;
        default: hst_count_reg <= hst_count_reg;
      endcase
      fl_inflight_reg <= res_read || hst_read;
      fl_from_hst_reg <= hst_read;
      if (res_read || hst_read) fl_turn_hst_reg <= res_read;
      if (fl_inflight_reg) pf_wr_reg <= pf_wr_reg + 1'b1;
      if (pf_pop) pf_rd_reg <= pf_rd_reg + 1'b1;
      case ({
        fl_inflight_reg, pf_pop
      })
        2'b10:   pf_count_reg <= pf_count_reg + 1'b1;
        2'b01:   pf_count_reg <= pf_count_reg - 1'b1;
        default: pf_count_reg <= pf_count_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fl_inflight_reg) pf_mem_reg[pf_wr_reg] <= fl_from_hst_reg ? hst_rd_data : res_rd_data;
  end

  // -------------------------------------------------------------------------
  // Pool entry owner, one copy for results and one for read status
  // -------------------------------------------------------------------------
  wire [     INFO_W-1:0] pinfo_wr_data = {pinfo_wr_tag, pinfo_wr_unit, pinfo_wr_handle};
  wire [     INFO_W-1:0] info_res;
  wire [     INFO_W-1:0] info_hst;

  // -------------------------------------------------------------------------
  // Result intake: M0 classifies and reads, M1 builds the event
  // -------------------------------------------------------------------------
  wire [            3:0] res_count;
  wire                   hst_s_ready;
  // room in the result queue is reserved before a result is taken
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   res_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                    m0_valid_reg;
  reg                    m1_valid_reg;
  reg  [ `BFT_MCL_W-1:0] m0_client_reg;
  reg  [ `BFT_MOP_W-1:0] m0_op_reg;
  reg  [ `BFT_PUA_W-1:0] m0_old_reg;
  reg  [`BFT_MCTX_W-1:0] m0_ctx_reg;

  assign cmd_mres_ready = rst_n && !init_active &&
                          ({1'b0, res_count} + {4'd0, m0_valid_reg} + {4'd0, m1_valid_reg} <
                           `BFT_CIN_RESQ_DEPTH);
  wire mres_fire = mres_valid && cmd_mres_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      m0_valid_reg <= 1'b0;
    end else begin
      m0_valid_reg <= mres_fire;
    end
  end

  always @(posedge clk) begin
    if (mres_fire) begin
      m0_client_reg <= mres_client;
      m0_op_reg     <= mres_op;
      m0_old_reg    <= mres_old;
      m0_ctx_reg    <= mres_ctx;
    end
  end

  wire m0_host = (m0_client_reg == `BFT_MCL_HOST);
  wire m0_lookup = m0_valid_reg && m0_host && (m0_op_reg == `BFT_MOP_LOOKUP) &&
                   !m0_ctx_reg[`BFT_CIN_CTX_UPDATE];
  wire m0_update = m0_valid_reg && m0_host && (m0_op_reg == `BFT_MOP_UPDATE) &&
                   m0_ctx_reg[`BFT_CIN_CTX_UPDATE];
  wire m0_release = m0_valid_reg && (m0_client_reg == `BFT_MCL_WBUF) &&
                    (m0_op_reg == `BFT_MOP_CAS) && !m0_ctx_reg[`BFT_MCTX_W-1];
  wire m0_bufres = `BFT_IS_BUFRES(m0_old_reg);
  wire m0_nand = `BFT_IS_NAND(m0_old_reg);
  wire [3:0] m0_outcome = (m0_old_reg == `BFT_MAP_UNMAPPED) ? `BFT_RU_ZERO :
                          m0_bufres ? `BFT_RU_HIT :
                          m0_nand ? `BFT_RU_NAND : `BFT_RU_MEDIA;

  assign whrd_valid = (m0_lookup && m0_bufres) || m0_release;
  assign whrd_slot  = m0_release ? m0_ctx_reg[`BFT_CIN_CTX_SLOT] : `BFT_BUFRES_SLOT(m0_old_reg);

  bft_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(`BFT_RPOOL)
  ) u_info_res (
      .clk    (clk),
      .rd_en  (m0_lookup),
      .rd_addr(m0_ctx_reg[`BFT_CIN_CTX_POOL]),
      .rd_data(info_res),
      .wr_en  (pinfo_wr_valid),
      .wr_addr(pinfo_wr_index),
      .wr_data(pinfo_wr_data)
  );
  reg                  m1_lookup_reg;
  reg                  m1_update_reg;
  reg                  m1_release_reg;
  reg [           3:0] m1_outcome_reg;
  reg [`BFT_PUA_W-1:0] m1_old_reg;
  reg [       P_W-1:0] m1_index_reg;
  reg [`BFT_TAG_W-1:0] m1_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m1_valid_reg   <= 1'b0;
      m1_lookup_reg  <= 1'b0;
      m1_update_reg  <= 1'b0;
      m1_release_reg <= 1'b0;
    end else begin
      m1_valid_reg   <= m0_valid_reg;
      m1_lookup_reg  <= m0_lookup;
      m1_update_reg  <= m0_update;
      m1_release_reg <= m0_release;
    end
  end

  always @(posedge clk) begin
    m1_outcome_reg <= m0_outcome;
    m1_old_reg     <= m0_old_reg;
    m1_index_reg   <= m0_ctx_reg[`BFT_CIN_CTX_POOL];
    m1_tag_reg     <= m0_ctx_reg[`BFT_CIN_CTX_TAG];
  end

  wire [   `BFT_TAG_W-1:0] info_res_tag = info_res[INFO_W-1-:`BFT_TAG_W];
  wire [              7:0] info_res_unit = info_res[`BFT_HANDLE_W+7:`BFT_HANDLE_W];
  wire [`BFT_HANDLE_W-1:0] info_res_handle = info_res[`BFT_HANDLE_W-1:0];

  wire                     m1_is_nand = m1_lookup_reg && (m1_outcome_reg == `BFT_RU_NAND);
  wire                     m1_unit = m1_lookup_reg && (m1_outcome_reg != `BFT_RU_NAND);
  assign m1_free = m1_unit;
  assign m1_free_index = m1_index_reg;

  wire [`BFT_HANDLE_W-1:0] m1_handle = (m1_unit && (m1_outcome_reg != `BFT_RU_HIT)) ? info_res_handle :
                                       whrd_handle;
  wire [`BFT_CIN_EK_W-1:0] m1_kind = m1_unit ? `BFT_CIN_EK_UNIT_READ :
                                     m1_update_reg ? `BFT_CIN_EK_UNIT_WRITE : `BFT_CIN_EK_RELEASE;
  wire [`BFT_TAG_W-1:0] m1_tag = m1_unit ? info_res_tag : m1_tag_reg;
  wire m1_push = m1_unit || m1_update_reg || m1_release_reg;
  wire [`BFT_CIN_EV_W-1:0] m1_event = {
    m1_kind, m1_tag, info_res_unit, m1_outcome_reg, m1_handle, `BFT_OPC_READ, 2'b00, 1'b0, 1'b0
  };

  bft_fifo #(
      .WIDTH(`BFT_CIN_EV_W),
      .DEPTH(`BFT_CIN_RESQ_DEPTH)
  ) u_resq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m1_push),
      .s_ready(res_s_ready),
      .s_data (m1_event),
      .m_valid(res_valid),
      .m_ready(res_ready),
      .m_data (res_data),
      .count  (res_count)
  );

  // -------------------------------------------------------------------------
  // Per-die overflow lists and hrd dispatch
  // -------------------------------------------------------------------------
  // Per-die list state sits in separate registers per die rather than in
  // arrays, because every die updates in the same cycle and synthesis would
  // otherwise build memories with 64 write ports.
  wire [ D*P_W-1:0] head_flat;
  wire [D*FG_W-1:0] head_gen_flat;
  wire [ D*P_W-1:0] tail_flat;
  wire [     D-1:0] nonempty;
  wire [     D-1:0] last_one;
  reg  [     D-1:0] held_reg;
  reg               s1_valid_reg;
  reg  [     D-1:0] s1_grant_reg;
  reg               p1_valid_reg;
  reg  [     D-1:0] p1_grant_reg;
  reg  [   P_W-1:0] p1_index_reg;
  reg  [  FG_W-1:0] p1_gen_reg;
  reg  [  FG_W-1:0] fence_gen_reg;
  wire [NEXT_W-1:0] next_rd_data;
  wire [NAND_W-1:0] nand_rd_data;

  // an empty list's tail may name an entry that now sits in another list, so
  // the link is written only behind a live tail
  wire [   D_W-1:0] app_die = m1_old_reg[`BFT_PUA_DIE];
  wire [   P_W-1:0] app_index = m1_index_reg;
  wire [     D-1:0] app_onehot = {{(D - 1) {1'b0}}, m1_is_nand} << app_die;

  // The die is chosen in one cycle (S0) and its list popped in the next (S1),
  // so the arbiter and the head multiplexer never share a cycle with the RAM
  // address. A die in S1 is kept out of the choice until its head is reloaded.
  wire [     D-1:0] in_s1 = s1_valid_reg ? s1_grant_reg : {D{1'b0}};
  // hrd_space is a credit for one read, so a die is offered again only once its
  // previous read has left on hrd
  wire [     D-1:0] in_p1 = p1_valid_reg ? p1_grant_reg : {D{1'b0}};
  wire [     D-1:0] candidates = nonempty & hrd_space & ~held_reg & ~in_s1 & ~in_p1;
  wire [     D-1:0] grant;
  wire              grant_any;
  wire              pick = s1_valid_reg && (!p1_valid_reg || hrd_ready);
  wire              s1_free = !s1_valid_reg || pick;
  wire              choose = grant_any && s1_free;

  bft_rr_arb #(
      .N(D)
  ) u_die_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (candidates),
      .accept     (choose),
      .grant      (grant),
      .grant_valid(grant_any)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_free) begin
      s1_valid_reg <= grant_any;
    end
  end

  always @(posedge clk) begin
    if (choose) s1_grant_reg <= grant;
  end

  // head of the chosen list
  reg     [ P_W-1:0] pick_index;
  reg     [FG_W-1:0] pick_gen;
  integer            d_pick;
  always @(*) begin
    pick_index = {P_W{1'b0}};
    pick_gen   = {FG_W{1'b0}};
    for (d_pick = 0; d_pick < D; d_pick = d_pick + 1) begin
      pick_index = pick_index | ({P_W{s1_grant_reg[d_pick]}} & head_flat[d_pick*P_W+:P_W]);
      pick_gen   = pick_gen | ({FG_W{s1_grant_reg[d_pick]}} & head_gen_flat[d_pick*FG_W+:FG_W]);
    end
  end

  // each link also carries the fence generation of the entry it names
  bft_ram_1r1w #(
      .WIDTH(NEXT_W),
      .DEPTH(`BFT_RPOOL)
  ) u_next (
      .clk    (clk),
      .rd_en  (pick),
      .rd_addr(pick_index),
      .rd_data(next_rd_data),
      .wr_en  (m1_is_nand && nonempty[app_die]),
      .wr_addr(tail_flat[app_die*P_W+:P_W]),
      .wr_data({fence_gen_reg, app_index})
  );

  bft_ram_1r1w #(
      .WIDTH(NAND_W),
      .DEPTH(`BFT_RPOOL)
  ) u_nand (
      .clk    (clk),
      .rd_en  (pick),
      .rd_addr(pick_index),
      .rd_data(nand_rd_data),
      .wr_en  (m1_is_nand),
      .wr_addr(app_index),
      .wr_data({m1_old_reg, info_res_handle})
  );

  // the head after a pop of a longer list comes from the next RAM a cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {D{1'b0}};
    end else begin
      held_reg <= (pick ? s1_grant_reg : {D{1'b0}}) & ~last_one;
    end
  end

  genvar d;
  generate
    for (d = 0; d < D; d = d + 1) begin : g_die
      reg  [  P_W-1:0] head_reg;
      reg  [ FG_W-1:0] head_gen_reg;
      reg  [  P_W-1:0] tail_reg;
      reg  [CNT_W-1:0] count_reg;
      reg              nonempty_reg;
      wire             append = app_onehot[d];
      wire             pop = pick && s1_grant_reg[d];

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg    <= {CNT_W{1'b0}};
          nonempty_reg <= 1'b0;
        end else if (append && !pop) begin
          count_reg    <= count_reg + 1'b1;
          nonempty_reg <= 1'b1;
        end else if (pop && !append) begin
          count_reg    <= count_reg - 1'b1;
          nonempty_reg <= !last_one[d];
        end
      end

      always @(posedge clk) begin
        if (held_reg[d]) begin
          head_reg     <= next_rd_data[P_W-1:0];
          head_gen_reg <= next_rd_data[NEXT_W-1-:FG_W];
        end else if (append && (!nonempty_reg || (pop && last_one[d]))) begin
          head_reg     <= app_index;
          head_gen_reg <= fence_gen_reg;
        end
        if (append) tail_reg <= app_index;
      end

      assign last_one[d] = (count_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});
      assign nonempty[d] = nonempty_reg;
      assign head_flat[d*P_W+:P_W] = head_reg;
      assign head_gen_flat[d*FG_W+:FG_W] = head_gen_reg;
      assign tail_flat[d*P_W+:P_W] = tail_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else if (!p1_valid_reg || hrd_ready) begin
      p1_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      p1_grant_reg <= s1_grant_reg;
      p1_index_reg <= pick_index;
      p1_gen_reg   <= pick_gen;
    end
  end

  assign hrd_valid = rst_n && p1_valid_reg;
  assign hrd_pua = nand_rd_data[NAND_W-1-:`BFT_PUA_W];
  assign hrd_handle = nand_rd_data[`BFT_HANDLE_W-1:0];
  assign hrd_opid = {`BFT_OIC_HOST_READ, {(`BFT_OPID_W - 3 - P_W) {1'b0}}, p1_index_reg};

  // -------------------------------------------------------------------------
  // Read fence
  // -------------------------------------------------------------------------
  // A NAND read takes the open generation when it joins its die list and is
  // counted there until it moves on hrd. A request closes the open generation
  // one cycle late, so a read taken in the same cycle as the request is still
  // covered, and closed generations retire oldest first once their count is
  // zero. With three generations closed, further requests wait in a counter
  // and close a later generation, which only covers more reads.
  wire [FG-1:0] fence_empty;
  reg [FG_W-1:0] fence_oldest_reg;
  reg [FG_W:0] fence_closed_reg;
  reg [3:0] fence_wait_reg;
  reg fence_req_reg;
  reg fence_done_reg;

  wire hrd_fire = p1_valid_reg && hrd_ready;
  wire fence_close = (fence_wait_reg != 4'd0) && (fence_closed_reg != FG - 1);
  wire fence_retire = (fence_closed_reg != {(FG_W + 1) {1'b0}}) && fence_empty[fence_oldest_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_req_reg    <= 1'b0;
      fence_done_reg   <= 1'b0;
      fence_gen_reg    <= {FG_W{1'b0}};
      fence_oldest_reg <= {FG_W{1'b0}};
      fence_closed_reg <= {(FG_W + 1) {1'b0}};
      fence_wait_reg   <= 4'd0;
    end else begin
      fence_req_reg  <= rfence_req;
      fence_done_reg <= fence_retire;
      fence_wait_reg <= fence_wait_reg + {3'd0, fence_req_reg} - {3'd0, fence_close};
      if (fence_close) fence_gen_reg <= fence_gen_reg + 1'b1;
      if (fence_retire) fence_oldest_reg <= fence_oldest_reg + 1'b1;
      fence_closed_reg <= fence_closed_reg + {{FG_W{1'b0}}, fence_close} -
                          {{FG_W{1'b0}}, fence_retire};
    end
  end

  genvar g;
  generate
    for (g = 0; g < FG; g = g + 1) begin : g_fence
      reg  [CNT_W-1:0] count_reg;
      wire             join_gen = m1_is_nand && (fence_gen_reg == g);
      wire             leave_gen = hrd_fire && (p1_gen_reg == g);

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {CNT_W{1'b0}};
        end else if (join_gen && !leave_gen) begin
          count_reg <= count_reg + 1'b1;
        end else if (leave_gen && !join_gen) begin
          count_reg <= count_reg - 1'b1;
        end
      end

      assign fence_empty[g] = (count_reg == {CNT_W{1'b0}});
    end
  endgenerate

  assign rfence_done = fence_done_reg;

  // -------------------------------------------------------------------------
  // Read status: owner lookup, unit event, pool entry freed
  // -------------------------------------------------------------------------
  reg           h1_valid_reg;
  reg [    3:0] h1_status_reg;
  reg [P_W-1:0] h1_index_reg;

  assign h1_adv = h1_valid_reg && hst_s_ready;
  assign h1_index = h1_index_reg;
  assign hrst_ready = rst_n && !init_active && (!h1_valid_reg || h1_adv);
  wire hrst_fire = hrst_valid && hrst_ready;

  bft_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(`BFT_RPOOL)
  ) u_info_hst (
      .clk    (clk),
      .rd_en  (hrst_fire),
      .rd_addr(hrst_opid[P_W-1:0]),
      .rd_data(info_hst),
      .wr_en  (pinfo_wr_valid),
      .wr_addr(pinfo_wr_index),
      .wr_data(pinfo_wr_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      h1_valid_reg <= 1'b0;
    end else if (hrst_fire) begin
      h1_valid_reg <= 1'b1;
    end else if (h1_adv) begin
      h1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hrst_fire) begin
      h1_status_reg <= hrst_status;
      h1_index_reg  <= hrst_opid[P_W-1:0];
    end
  end

  wire [3:0] h1_outcome = (h1_status_reg == `BFT_NSTS_OK) ? `BFT_RU_NAND : `BFT_RU_MEDIA;
  wire [`BFT_CIN_EV_W-1:0] h1_event = {
    `BFT_CIN_EK_UNIT_READ,
    info_hst[INFO_W-1-:`BFT_TAG_W],
    info_hst[`BFT_HANDLE_W+7:`BFT_HANDLE_W],
    h1_outcome,
    info_hst[`BFT_HANDLE_W-1:0],
    `BFT_OPC_READ,
    2'b00,
    1'b0,
    1'b0
  };
  // the status queue is paced by its ready alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] hst_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(`BFT_CIN_EV_W),
      .DEPTH(`BFT_CIN_HSTQ_DEPTH)
  ) u_hstq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(h1_adv),
      .s_ready(hst_s_ready),
      .s_data (h1_event),
      .m_valid(hst_valid),
      .m_ready(hst_ready),
      .m_data (hst_data),
      .count  (hst_count)
  );

endmodule
