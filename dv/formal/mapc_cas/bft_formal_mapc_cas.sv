// Relocation compare-and-swap through the map cache row buffer, for the proof
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_formal_mapc_cas (
    input wire clk,
    input wire rst_n,

    // passes
    input wire                        p_valid,
    input wire [                 1:0] p_pick,
    input wire [`BFT_MAPC_AROW_W-1:0] p_arow,
    input wire [      `BFT_MOP_W-1:0] p_op,
    input wire [                 2:0] p_entry,
    input wire [                 5:0] p_first,
    input wire [                 5:0] p_last_entry,
    input wire [      `BFT_PUA_W-1:0] p_value,
    input wire [      `BFT_PUA_W-1:0] p_expect,
    input wire                        p_last,

    // line engine; the MSHR buffer side and fill data never touch the tracked row
    input wire                        lw_valid,
    input wire [`BFT_MAPC_AROW_W-1:0] lw_arow,
    input wire                        lw_urgent,
    input wire                        la_valid,
    input wire [`BFT_MAPC_AROW_W-1:0] la_arow,
    input wire                        la_urgent,

    input wire mres_ready,
    input wire [2:0] track_bank
);

  localparam AW = `BFT_MAPC_AROW_W;
  localparam PW = `BFT_PUA_W;
  localparam SEQ_W = 4;
  localparam DEPTH = 4;

  // reset for the first cycles
  reg [1:0] init_reg = 2'd0;
  always @(posedge clk) if (init_reg != 2'd3) init_reg <= init_reg + 2'd1;
  always @(*) if (init_reg == 2'd0) assume (!rst_n);

  // tracked row: word 0 of any bank, which the RAM model keeps exactly
  reg [2:0] track_bank_reg;
  always @(posedge clk) track_bank_reg <= track_bank;
  always @(*) if (init_reg != 2'd0) assume (track_bank == track_bank_reg);
  wire [AW-1:0] track_arow = {{(AW - 3) {1'b0}}, track_bank};

  // pass kinds as the way compare builds them for a hit: entry operations,
  // segment unmaps and bare results
  wire kind_op = p_pick == 2'd0 || p_pick == 2'd3;
  wire kind_unmap = p_pick == 2'd1;
  wire op_rbw = p_op == `BFT_MOP_UPDATE || p_op == `BFT_MOP_CAS || p_op == `BFT_MOP_GC_CAS ||
      p_op == `BFT_MOP_RAW_WRITE;
  always @(*) begin
    if (kind_op) begin
      assume (op_rbw || p_op == `BFT_MOP_LOOKUP || p_op == `BFT_MOP_GC_LOOKUP);
    end
  end

  wire [`BFT_MAPC_PK_W-1:0] p_kind = kind_op ? `BFT_MAPC_PK_OP :
      kind_unmap ? `BFT_MAPC_PK_UNMAP : `BFT_MAPC_PK_RESULT;
  wire [`BFT_MAPC_RS_W-1:0] p_src = (kind_op || kind_unmap) ? `BFT_MAPC_RS_ARRAY : `BFT_MAPC_RS_NONE;
  wire p_rbw = kind_unmap || (kind_op && op_rbw);

  // the sequence number rides in the context, so result order is checked
  reg [SEQ_W-1:0] seq_in_reg;
  reg [SEQ_W-1:0] seq_out_reg;
  wire [`BFT_GMI_W-1:0] p_gmi = {{(`BFT_GMI_W - AW) {1'b0}}, p_arow[AW-1:3], p_arow[2:0], p_entry};
  wire [`BFT_MAPC_OPB_W-1:0] p_opb;
  assign p_opb[`BFT_MAPC_OPB_CTX] = {{(`BFT_MCTX_W - SEQ_W) {1'b0}}, seq_in_reg};
  assign p_opb[`BFT_MAPC_OPB_EXPECT] = p_expect;
  assign p_opb[`BFT_MAPC_OPB_VALUE] = kind_unmap ? {p_value[31:6], p_last_entry} : p_value;
  assign p_opb[`BFT_MAPC_OPB_GMI] = kind_unmap ? {p_gmi[30:6], p_first} : p_gmi;
  assign p_opb[`BFT_MAPC_OPB_OP] = kind_unmap ? `BFT_MOP_UNMAP : p_op;
  assign p_opb[`BFT_MAPC_OPB_CLIENT] = `BFT_MCL_WBUF;

  // Entry values are moved and compared for equality only, so four values
  // (0, 1, all ones less one and UNMAPPED) stand for any.
  always @(*) begin
    assume (p_value[31:2] == {30{p_value[1]}});
    assume (p_expect[31:2] == {30{p_expect[1]}});
  end

  // rows of two lines only, so that every pass meets the tracked row or
  // shares its bank
  always @(*) begin
    assume (p_arow[AW-1:4] == {(AW - 4) {1'b0}});
    assume (lw_arow[AW-1:4] == {(AW - 4) {1'b0}});
    assume (la_arow[AW-1:4] == {(AW - 4) {1'b0}});
  end

  // no fill writes the tracked line: its segment stays resident while tracked
  always @(*) assume (!(la_valid && la_arow[AW-1:3] == track_arow[AW-1:3]));

  wire p_ready;
  wire mres_valid;
  wire [`BFT_MCL_W-1:0] mres_client;
  wire [`BFT_MOP_W-1:0] mres_op;
  wire [`BFT_GMI_W-1:0] mres_gmi;
  wire [PW-1:0] mres_old;
  wire [PW-1:0] mres_new;
  wire mres_ok;
  wire [`BFT_MCTX_W-1:0] mres_ctx;
  wire [`BFT_ROW_W-1:0] mres_row;
  wire [`BFT_ROW_ENTRIES-1:0] mres_row_mask;
  wire mres_last;

  bft_mapc_data u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .p_valid      (p_valid),
      .p_ready      (p_ready),
      .p_kind       (p_kind),
      .p_src        (p_src),
      .p_arow       (p_arow),
      .p_mshr       ({`BFT_MAPC_MSHR_W{1'b0}}),
      .p_opb        (p_opb),
      .p_res        (1'b1),
      .p_last       (p_last),
      .p_rbw        (p_rbw),
      .p_wpush      (1'b0),
      .p_cpush      (1'b0),
      .p_wseg       ({`BFT_SEG_W{1'b0}}),
      .p_wrow       (3'd0),
      .p_wlen       (3'd0),
      .p_bkind      (`BFT_MAPC_BK_NA),
      .p_bidx       ({`BFT_MAPC_MSHR_W{1'b0}}),
      .p_hrel       (1'b0),
      .lw_valid     (lw_valid),
      .lw_arow      (lw_arow),
      .lw_urgent    (lw_urgent),
      .lw_grant     (),
      .lw_rdata     (),
      .lf_valid     (1'b0),
      .lf_mshr      ({`BFT_MAPC_MSHR_W{1'b0}}),
      .lf_row       (3'd0),
      .lf_grant     (),
      .lf_rdata     (),
      .la_valid     (la_valid),
      .la_arow      (la_arow),
      .la_data      ({`BFT_ROW_W{1'b0}}),
      .la_urgent    (la_urgent),
      .la_grant     (),
      .mb_we        (1'b0),
      .mb_bank      (2'd0),
      .mb_addr      (6'd0),
      .mb_wdata     ({`BFT_ROW_W{1'b0}}),
      .wq_valid     (),
      .wq_data      (),
      .wq_strb      (),
      .wq_last      (),
      .aq_valid     (),
      .aq_seg       (),
      .aq_row       (),
      .aq_len       (),
      .aq_bkind     (),
      .aq_bidx      (),
      .aq_opb       (),
      .cq_valid     (),
      .cq_data      (),
      .cq_last      (),
      .cq_opb       (),
      .hold_dec     (),
      .hold_dec_idx (),
      .cas_fail     (),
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
      .mres_ready   (mres_ready)
  );

  // passes in acceptance order, oldest first
  wire pop = mres_valid;
  wire push = p_valid && p_ready;
  reg [2:0] count_reg;
  reg q_track_reg[0:DEPTH-1];
  reg [1:0] q_kind_reg[0:DEPTH-1];
  reg [`BFT_MOP_W-1:0] q_op_reg[0:DEPTH-1];
  reg [2:0] q_entry_reg[0:DEPTH-1];
  reg [5:0] q_first_reg[0:DEPTH-1];
  reg [5:0] q_last_reg[0:DEPTH-1];
  reg [PW-1:0] q_value_reg[0:DEPTH-1];
  reg [PW-1:0] q_expect_reg[0:DEPTH-1];
  wire [2:0] push_slot = count_reg - (pop ? 3'd1 : 3'd0);
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg   <= 3'd0;
      seq_in_reg  <= {SEQ_W{1'b0}};
      seq_out_reg <= {SEQ_W{1'b0}};
    end else begin
      count_reg <= count_reg + (push ? 3'd1 : 3'd0) - (pop ? 3'd1 : 3'd0);
      if (push) seq_in_reg <= seq_in_reg + 1'b1;
      if (pop) seq_out_reg <= seq_out_reg + 1'b1;
    end
    if (pop) begin
      for (i = 0; i < DEPTH - 1; i = i + 1) begin
        q_track_reg[i]  <= q_track_reg[i+1];
        q_kind_reg[i]   <= q_kind_reg[i+1];
        q_op_reg[i]     <= q_op_reg[i+1];
        q_entry_reg[i]  <= q_entry_reg[i+1];
        q_first_reg[i]  <= q_first_reg[i+1];
        q_last_reg[i]   <= q_last_reg[i+1];
        q_value_reg[i]  <= q_value_reg[i+1];
        q_expect_reg[i] <= q_expect_reg[i+1];
      end
    end
    if (push) begin
      q_track_reg[push_slot]  <= p_arow == track_arow && !(p_pick == 2'd2);
      q_kind_reg[push_slot]   <= kind_unmap ? 2'd1 : (kind_op ? 2'd0 : 2'd2);
      q_op_reg[push_slot]     <= p_op;
      q_entry_reg[push_slot]  <= p_entry;
      q_first_reg[push_slot]  <= p_first;
      q_last_reg[push_slot]   <= (p_last_entry < p_first) ? p_first : p_last_entry;
      q_value_reg[push_slot]  <= p_value;
      q_expect_reg[push_slot] <= p_expect;
    end
  end

  // the row after the operation of a queue slot, applied to a row
  function automatic [`BFT_ROW_W-1:0] apply_op(
      input [`BFT_ROW_W-1:0] row, input [1:0] kind, input [`BFT_MOP_W-1:0] op, input [2:0] entry,
      input [5:0] first, input [5:0] last, input [PW-1:0] value, input [PW-1:0] expected,
      input [2:0] row_sel);
    integer k;
    reg [`BFT_ROW_W-1:0] next;
    begin
      next = row;
      if (kind == 2'd1) begin
        for (k = 0; k < 8; k = k + 1) begin
          if ({row_sel, k[2:0]} >= first && {row_sel, k[2:0]} <= last) begin
            next[k*32+:32] = `BFT_MAP_UNMAPPED;
          end
        end
      end
      if (kind == 2'd0 && (op == `BFT_MOP_UPDATE || op == `BFT_MOP_RAW_WRITE ||
          ((op == `BFT_MOP_CAS || op == `BFT_MOP_GC_CAS) && row[entry*32+:32] == expected))) begin
        next[entry*32+:32] = value;
      end
      apply_op = next;
    end
  endfunction

  // shadow of the tracked row, learnt from its first result row
  reg known_reg;
  reg [`BFT_ROW_W-1:0] shadow_reg;
  wire head_track = q_track_reg[0];
  wire [`BFT_MOP_W-1:0] head_op = q_op_reg[0];
  wire [2:0] head_entry = q_entry_reg[0];
  wire head_is_cas = head_op == `BFT_MOP_CAS || head_op == `BFT_MOP_GC_CAS;
  wire head_is_write = head_op == `BFT_MOP_UPDATE || head_op == `BFT_MOP_RAW_WRITE;
  wire [`BFT_ROW_W-1:0] cur_row = known_reg ? shadow_reg : mres_row;
  wire [PW-1:0] head_cur = cur_row[head_entry*32+:32];
  wire head_swap = head_is_cas && head_cur == q_expect_reg[0];
  wire [`BFT_ROW_W-1:0] head_next = apply_op(
      cur_row,
      q_kind_reg[0],
      head_op,
      head_entry,
      q_first_reg[0],
      q_last_reg[0],
      q_value_reg[0],
      q_expect_reg[0],
      track_bank
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= 1'b0;
    end else if (pop && head_track) begin
      known_reg  <= 1'b1;
      shadow_reg <= head_next;
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n && init_reg != 2'd0) begin
      // a result never comes without its pass, and comes in acceptance order
      if (pop) assert (count_reg != 3'd0);
      if (pop) assert (mres_ctx[SEQ_W-1:0] == seq_out_reg);

      // the row seen by a result of the tracked row holds every earlier update
      if (pop && head_track && known_reg) assert (mres_row == shadow_reg);

      // old value, outcome and new value of every entry operation
      if (pop && head_track && q_kind_reg[0] == 2'd0) begin
        assert (mres_old == head_cur);
        if (head_is_cas)
          assert (mres_ok == (head_cur == q_expect_reg[0]));
          else assert (mres_ok);
        if (head_is_cas || head_is_write) assert (mres_new == q_value_reg[0]);
        assert (mres_op == head_op);
        assert (mres_gmi[2:0] == head_entry);
      end
    end
  end

  // reachability of the interesting cases
  always @(posedge clk) begin
    if (rst_n && init_reg != 2'd0) begin
      cover (pop && head_track && known_reg && head_swap);
      cover (pop && head_track && known_reg && head_is_cas && !head_swap);
    end
  end

endmodule
