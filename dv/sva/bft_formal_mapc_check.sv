// Compare-and-swap properties of the formal proof on the map cache data path:
// a shadow of one tracked row, updated in acceptance order, against the
// result stream
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_formal_mapc_check (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        p_valid,
    input wire                        p_ready,
    input wire [  `BFT_MAPC_PK_W-1:0] p_kind,
    input wire [  `BFT_MAPC_RS_W-1:0] p_src,
    input wire [`BFT_MAPC_AROW_W-1:0] p_arow,
    input wire [ `BFT_MAPC_OPB_W-1:0] p_opb,
    input wire                        p_res,
    input wire                        la_grant,
    input wire [`BFT_MAPC_AROW_W-1:0] la_arow,
    input wire                        mres_valid,
    input wire [      `BFT_MOP_W-1:0] mres_op,
    input wire [      `BFT_PUA_W-1:0] mres_old,
    input wire [      `BFT_PUA_W-1:0] mres_new,
    input wire                        mres_ok,
    input wire [     `BFT_MCTX_W-1:0] mres_ctx,
    input wire [      `BFT_ROW_W-1:0] mres_row
);

  localparam AW = `BFT_MAPC_AROW_W;
  localparam PW = `BFT_PUA_W;
  localparam DEPTH = 4;
  localparam [1:0] K_OP = 2'd0;
  localparam [1:0] K_UNMAP = 2'd1;
  localparam [1:0] K_OTHER = 2'd2;

  // tracked row: the row of the first entry operation, again after a fill
  // replaces its line
  reg track_valid_reg;
  reg [AW-1:0] track_arow_reg;
  wire array_pass = p_valid && p_ready && p_res && p_src == `BFT_MAPC_RS_ARRAY &&
      (p_kind == `BFT_MAPC_PK_OP || p_kind == `BFT_MAPC_PK_UNMAP);
  wire track_fill = la_grant && la_arow[AW-1:3] == track_arow_reg[AW-1:3];

  always @(posedge clk) begin
    if (!rst_n) begin
      track_valid_reg <= 1'b0;
    end else if (track_valid_reg && track_fill) begin
      track_valid_reg <= 1'b0;
    end else if (!track_valid_reg && array_pass && p_kind == `BFT_MAPC_PK_OP) begin
      track_valid_reg <= 1'b1;
      track_arow_reg  <= p_arow;
    end
  end

  wire p_tracked = array_pass &&
      (track_valid_reg ? p_arow == track_arow_reg : p_kind == `BFT_MAPC_PK_OP);

  // passes with a result, in acceptance order
  wire push = p_valid && p_ready && p_res;
  wire pop = mres_valid;
  reg [2:0] count_reg;
  reg q_track_reg[0:DEPTH-1];
  reg [1:0] q_kind_reg[0:DEPTH-1];
  reg [`BFT_MOP_W-1:0] q_op_reg[0:DEPTH-1];
  reg [2:0] q_entry_reg[0:DEPTH-1];
  reg [5:0] q_first_reg[0:DEPTH-1];
  reg [5:0] q_last_reg[0:DEPTH-1];
  reg [PW-1:0] q_value_reg[0:DEPTH-1];
  reg [PW-1:0] q_expect_reg[0:DEPTH-1];
  reg [`BFT_MCTX_W-1:0] q_ctx_reg[0:DEPTH-1];
  wire [2:0] push_count = count_reg - (pop ? 3'd1 : 3'd0);
  wire [1:0] push_slot = push_count[1:0];
  wire [5:0] p_first = p_opb[`BFT_MAPC_OPB_FIRST];
  wire [5:0] p_last_in = p_opb[`BFT_MAPC_OPB_LAST];
  integer i;

  always @(posedge clk) begin
    if (!rst_n) count_reg <= 3'd0;
    else count_reg <= count_reg + (push ? 3'd1 : 3'd0) - (pop ? 3'd1 : 3'd0);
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
        q_ctx_reg[i]    <= q_ctx_reg[i+1];
      end
    end
    if (push) begin
      q_track_reg[push_slot] <= p_tracked;
      q_kind_reg[push_slot]   <= p_kind == `BFT_MAPC_PK_OP ? K_OP :
          (p_kind == `BFT_MAPC_PK_UNMAP ? K_UNMAP : K_OTHER);
      q_op_reg[push_slot] <= p_opb[`BFT_MAPC_OPB_OP];
      q_entry_reg[push_slot] <= p_opb[`BFT_MAPC_OPB_ENTRY];
      q_first_reg[push_slot] <= p_first;
      q_last_reg[push_slot] <= (p_last_in < p_first) ? p_first : p_last_in;
      q_value_reg[push_slot] <= p_opb[`BFT_MAPC_OPB_VALUE];
      q_expect_reg[push_slot] <= p_opb[`BFT_MAPC_OPB_EXPECT];
      q_ctx_reg[push_slot] <= p_opb[`BFT_MAPC_OPB_CTX];
    end
  end

  // shadow of the tracked row, learnt from its first result row
  reg known_reg;
  reg [`BFT_ROW_W-1:0] shadow_reg;
  wire head_track = q_track_reg[0];
  wire [1:0] head_kind = q_kind_reg[0];
  wire [`BFT_MOP_W-1:0] head_op = q_op_reg[0];
  wire [2:0] head_entry = q_entry_reg[0];
  wire head_is_cas = head_op == `BFT_MOP_CAS || head_op == `BFT_MOP_GC_CAS;
  wire head_is_write = head_op == `BFT_MOP_UPDATE || head_op == `BFT_MOP_RAW_WRITE;
  wire [`BFT_ROW_W-1:0] cur_row = known_reg ? shadow_reg : mres_row;
  wire [PW-1:0] head_cur = cur_row[head_entry*32+:32];
  wire head_swap = head_is_cas && head_cur == q_expect_reg[0];
  wire head_writes = head_kind == K_OP && (head_is_write || head_swap);
  reg [`BFT_ROW_W-1:0] next_row;
  always @(*) begin
    next_row = cur_row;
    if (head_kind == K_UNMAP) begin
      for (i = 0; i < 8; i = i + 1) begin
        if ({track_arow_reg[2:0], i[2:0]} >= q_first_reg[0] &&
            {track_arow_reg[2:0], i[2:0]} <= q_last_reg[0]) begin
          next_row[i*32+:32] = `BFT_MAP_UNMAPPED;
        end
      end
    end
    if (head_writes) next_row[head_entry*32+:32] = q_value_reg[0];
  end

  always @(posedge clk) begin
    if (!rst_n || (track_valid_reg && track_fill)) begin
      known_reg <= 1'b0;
    end else if (pop && head_track) begin
      known_reg  <= 1'b1;
      shadow_reg <= next_row;
    end
  end

  wire res_entry = pop && head_track && head_kind == K_OP;

  // results in acceptance order
  a_result_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_reg != 3'd0);
  a_four_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 3'd4);
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> mres_ctx == q_ctx_reg[0] && mres_op == head_op);

  // no update lost through the row buffer
  a_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_track && known_reg |-> mres_row == shadow_reg);

  // old value, outcome and new value of each entry operation
  a_old_value :
  assert property (@(posedge clk) disable iff (!rst_n) res_entry |-> mres_old == head_cur);
  a_cas_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_entry && head_is_cas |-> mres_ok == (head_cur == q_expect_reg[0]));
  a_write_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_entry && (head_is_cas || head_is_write) |-> mres_new == q_value_reg[0]);

  c_cas_swap :
  cover property (@(posedge clk) disable iff (!rst_n) res_entry && known_reg && head_swap);
  c_cas_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_entry && known_reg && head_is_cas && !head_swap);

endmodule
