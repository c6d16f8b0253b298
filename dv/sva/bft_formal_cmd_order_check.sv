// Ordering properties of the host front end: map operations on one unit leave
// in acceptance order, and a FLUSH completes after every earlier WRITE that
// succeeds
`include "bft_defs.vh"
`include "bft_cmd_in_defs.vh"

module bft_formal_cmd_order_check (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    d_advance,
    input wire [  `BFT_TAG_W-1:0] d_tag,
    input wire                    d_dup,
    input wire                    d_write,
    input wire                    d_flush_ok,
    input wire                    host_map_valid,
    input wire                    host_map_ready,
    input wire [  `BFT_MOP_W-1:0] host_map_op,
    input wire [  `BFT_GMI_W-1:0] host_map_gmi,
    input wire [ `BFT_MCTX_W-1:0] host_map_ctx,
    input wire [  `BFT_TAG_W-1:0] rq_head_tag,
    input wire                    flush_done_valid,
    input wire                    flush_done_ready,
    input wire                    m_cpl_valid,
    input wire                    m_cpl_ready,
    input wire [  `BFT_CPL_W-1:0] m_cpl_data
);

  localparam TAGS = `BFT_TAGS;
  localparam GENS = `BFT_GENS;
  // FLUSHes whose DONE has not left on m_cpl: those holding a generation, plus DONEs in the
  // completion path, which holds at most its queue depth of records
  localparam FLUSH_LIST = GENS + `BFT_CIN_CPLQ_DEPTH;

  // acceptance order: decode takes commands in s_cmd order
  longint unsigned seq_counter;
  longint unsigned tag_seq[TAGS];
  longint unsigned unit_seq[int unsigned];

  wire map_fire = host_map_valid && host_map_ready;
  wire [`BFT_TAG_W-1:0] op_tag = (host_map_op == `BFT_MOP_LOOKUP) ? rq_head_tag :
      host_map_ctx[`BFT_CIN_CTX_TAG];
  longint unsigned op_seq;
  assign op_seq = tag_seq[op_tag];

  // The unit table is a dynamic array, which takes blocking writes only, so
  // each comparison is registered and checked one cycle later.
  reg order_check_reg;
  reg order_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_counter <= 64'd1;
      order_check_reg <= 1'b0;
      unit_seq.delete();
    end else begin
      if (d_advance && !d_dup) begin
        tag_seq[d_tag] <= seq_counter;
        seq_counter    <= seq_counter + 64'd1;
      end
      order_check_reg <= map_fire && unit_seq.exists(int'(host_map_gmi));
      order_ok_reg    <= !unit_seq.exists(int'(host_map_gmi)) ||
          (op_seq >= unit_seq[int'(host_map_gmi)]);
      if (map_fire) unit_seq[int'(host_map_gmi)] = op_seq;
    end
  end

  a_unit_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_check_reg |-> order_ok_reg);

  // WRITEs past decode whose DONE has not yet left on m_cpl
  wire cpl_fire = m_cpl_valid && m_cpl_ready;
  wire cpl_done = cpl_fire && (m_cpl_data[`BFT_CPL_TYPE] == `BFT_CPLT_DONE);
  wire [`BFT_TAG_W-1:0] cpl_tag = m_cpl_data[`BFT_CPL_TAG];
  wire cpl_write = cpl_done && (m_cpl_data[`BFT_CPL_OPC] == `BFT_OPC_WRITE) &&
      (m_cpl_data[`BFT_CPL_STATUS] != `BFT_ST_DUP_TAG);
  wire cpl_flush = cpl_done && (m_cpl_data[`BFT_CPL_OPC] == `BFT_OPC_FLUSH) &&
      (m_cpl_data[`BFT_CPL_STATUS] == `BFT_ST_OK);

  reg [TAGS-1:0] write_open_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      write_open_reg <= {TAGS{1'b0}};
    end else begin
      if (cpl_write) write_open_reg[cpl_tag] <= 1'b0;
      if (d_advance && d_write && !d_dup) write_open_reg[d_tag] <= 1'b1;
    end
  end

  // A FLUSH holds its generation from acceptance until bft_cmd_flush hands its DONE to the
  // completion path, so a host that holds m_cpl back can see the generation free before the DONE.
  wire gen_take = d_advance && d_flush_ok;
  wire gen_release = flush_done_valid && flush_done_ready;
  reg [2:0] gen_used_reg;

  always @(posedge clk) begin
    if (!rst_n) gen_used_reg <= 3'd0;
    else gen_used_reg <= gen_used_reg + {2'd0, gen_take} - {2'd0, gen_release};
  end

  // FLUSHes not yet completed on m_cpl, oldest first, each with the WRITEs before it
  reg [TAGS-1:0] flush_writes_reg[FLUSH_LIST];
  reg [`BFT_TAG_W-1:0] flush_tag_reg[FLUSH_LIST];
  reg [2:0] flush_head_reg;
  reg [3:0] flush_count_reg;
  wire [2:0] flush_tail = flush_head_reg + flush_count_reg[2:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_head_reg  <= 3'd0;
      flush_count_reg <= 4'd0;
    end else begin
      // a WRITE leaves every list when its DONE goes out, so a reused tag
      // is never taken for the older command
      for (int g = 0; g < FLUSH_LIST; g++) begin
        if (cpl_write) flush_writes_reg[g][cpl_tag] <= 1'b0;
      end
      if (d_advance && d_flush_ok) begin
        flush_writes_reg[flush_tail] <= write_open_reg & ~(cpl_write ? ({{(TAGS - 1) {1'b0}}, 1'b1} << cpl_tag) : {TAGS{1'b0}});
        flush_tag_reg[flush_tail]    <= d_tag;
      end
      if (cpl_flush && flush_count_reg != 4'd0) flush_head_reg <= flush_head_reg + 3'd1;
      flush_count_reg <= flush_count_reg + {3'd0, d_advance && d_flush_ok} -
          {3'd0, cpl_flush && flush_count_reg != 4'd0};
    end
  end

  // A WRITE that was still open when a later FLUSH completed may only finish
  // with an error, which leaves nothing to make durable.
  reg [TAGS-1:0] late_reg;
  wire cpl_write_ok = cpl_write && (m_cpl_data[`BFT_CPL_STATUS] == `BFT_ST_OK);
  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg <= {TAGS{1'b0}};
    end else begin
      if (cpl_write) late_reg[cpl_tag] <= 1'b0;
      if (cpl_flush) late_reg <= late_reg | flush_writes_reg[flush_head_reg];
    end
  end

  a_flush_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_flush |-> flush_count_reg != 4'd0 && flush_tag_reg[flush_head_reg] == cpl_tag);
  a_flush_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_write_ok |-> !late_reg[cpl_tag]);
  a_flush_room :
  assert property (@(posedge clk) disable iff (!rst_n) gen_take |-> gen_used_reg < GENS);
  a_flush_release :
  assert property (@(posedge clk) disable iff (!rst_n) gen_release |-> gen_used_reg != 3'd0);
  a_flush_list :
  assert property (@(posedge clk) disable iff (!rst_n) gen_take |-> flush_count_reg < FLUSH_LIST);

endmodule
