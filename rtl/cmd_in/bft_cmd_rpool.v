// Read pool and result intake. Every read LOOKUP holds one of 1,024 pool
// entries, so its result can always be absorbed: ZERO, HIT and media outcomes
// become unit events at once, and NAND addresses wait on a linked list per die
// until that die has space on hrd. The pool entry is freed with the read
// status. WRITE acknowledgements and buffer releases from the result stream go
// through the same in-order path as HIT records.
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
    input  wire                     hst_ready
);

  localparam P_W = `BFT_RPOOL_W;
  localparam INFO_W = `BFT_TAG_W + 8 + `BFT_HANDLE_W;
  localparam NAND_W = `BFT_PUA_W + `BFT_HANDLE_W;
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
  reg  [   P_W-1:0] head_reg                                          [0:D-1];
  reg  [   P_W-1:0] tail_reg                                          [0:D-1];
  reg  [ CNT_W-1:0] cnt_reg                                           [0:D-1];
  reg  [     D-1:0] nonempty_reg;
  reg  [     D-1:0] held_reg;
  reg               p1_valid_reg;
  reg  [   P_W-1:0] p1_index_reg;
  wire [   P_W-1:0] next_rd_data;
  wire [NAND_W-1:0] nand_rd_data;

  // an empty list's tail may name an entry that now sits in another list, so
  // the link is written only behind a live tail
  wire [   D_W-1:0] app_die = m1_old_reg[`BFT_PUA_DIE];
  wire [   P_W-1:0] app_index = m1_index_reg;

  wire [     D-1:0] candidates = nonempty_reg & hrd_space & ~held_reg;
  wire [     D-1:0] grant;
  wire              grant_any;
  wire              pick = grant_any && (!p1_valid_reg || hrd_ready);

  bft_rr_arb #(
      .N(D)
  ) u_die_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (candidates),
      .accept     (pick),
      .grant      (grant),
      .grant_valid(grant_any)
  );

  reg [D_W-1:0] pick_die;
  integer d_pick;
  integer d_count;
  integer d_head;
  always @(*) begin
    pick_die = {D_W{1'b0}};
    for (d_pick = 0; d_pick < D; d_pick = d_pick + 1) begin
      if (grant[d_pick]) pick_die = pick_die | d_pick[D_W-1:0];
    end
  end
  wire [P_W-1:0] pick_index = head_reg[pick_die];

  bft_ram_1r1w #(
      .WIDTH(P_W),
      .DEPTH(`BFT_RPOOL)
  ) u_next (
      .clk    (clk),
      .rd_en  (pick),
      .rd_addr(pick_index),
      .rd_data(next_rd_data),
      .wr_en  (m1_is_nand && nonempty_reg[app_die]),
      .wr_addr(tail_reg[app_die]),
      .wr_data(app_index)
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

  always @(posedge clk) begin
    if (!rst_n) begin
      nonempty_reg <= {D{1'b0}};
      held_reg     <= {D{1'b0}};
      for (d_count = 0; d_count < D; d_count = d_count + 1) cnt_reg[d_count] <= {CNT_W{1'b0}};
    end else begin
      for (d_count = 0; d_count < D; d_count = d_count + 1) begin
        case ({
          m1_is_nand && (app_die == d_count[D_W-1:0]), pick && (pick_die == d_count[D_W-1:0])
        })
          2'b10: begin
            cnt_reg[d_count]      <= cnt_reg[d_count] + 1'b1;
            nonempty_reg[d_count] <= 1'b1;
          end
          2'b01: begin
            cnt_reg[d_count]      <= cnt_reg[d_count] - 1'b1;
            nonempty_reg[d_count] <= (cnt_reg[d_count] != {{(CNT_W - 1) {1'b0}}, 1'b1});
          end
          default: cnt_reg[d_count] <= cnt_reg[d_count];
        endcase
        // the head after a pop of a longer list comes from the next RAM a cycle later
        held_reg[d_count] <= pick && (pick_die == d_count[D_W-1:0]) &&
                       (cnt_reg[d_count] != {{(CNT_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

  always @(posedge clk) begin
    for (d_head = 0; d_head < D; d_head = d_head + 1) begin
      if (held_reg[d_head]) begin
        head_reg[d_head] <= next_rd_data;
      end else if (m1_is_nand && (app_die == d_head[D_W-1:0]) &&
                   (!nonempty_reg[d_head] ||
                    (pick && (pick_die == d_head[D_W-1:0]) && (cnt_reg[d_head] == {{(CNT_W - 1) {1'b0}}, 1'b1})))) begin
        head_reg[d_head] <= app_index;
      end
      if (m1_is_nand && (app_die == d_head[D_W-1:0])) tail_reg[d_head] <= app_index;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else if (!p1_valid_reg || hrd_ready) begin
      p1_valid_reg <= grant_any;
    end
  end

  always @(posedge clk) begin
    if (pick) p1_index_reg <= pick_index;
  end

  assign hrd_valid = rst_n && p1_valid_reg;
  assign hrd_pua = nand_rd_data[NAND_W-1-:`BFT_PUA_W];
  assign hrd_handle = nand_rd_data[`BFT_HANDLE_W-1:0];
  assign hrd_opid = {`BFT_OIC_HOST_READ, {(`BFT_OPID_W - 3 - P_W) {1'b0}}, p1_index_reg};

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
