// Unit issue. The read side sends one LOOKUP per unit of the command at the
// head of the read queue, each holding a reserved read-pool entry. The write
// side takes a write-buffer slot per unit while pacing allows, announces it on
// wsinit and queues the UPDATE. Both share host_map; the last operation of a
// command accepted by bft_mapc is broadcast as its finish.
`include "bft_defs.vh"
`include "bft_cmd_in_defs.vh"

module bft_cmd_issue (
    input  wire                     clk,
    input  wire                     rst_n,
    // read queue head
    input  wire                     rq_valid,
    input  wire                     rq_clear,
    input  wire [`BFT_CIN_RQ_W-1:0] rq_data,
    output wire                     rq_pop,
    // write queue head
    input  wire                     wq_valid,
    input  wire                     wq_clear,
    input  wire [`BFT_CIN_WQ_W-1:0] wq_data,
    output wire                     wq_pop,
    // read-pool reservation
    input  wire                     pf_valid,
    input  wire [ `BFT_RPOOL_W-1:0] pf_index,
    output wire                     pf_pop,
    output wire                     pinfo_wr_valid,
    output wire [ `BFT_RPOOL_W-1:0] pinfo_wr_index,
    output wire [   `BFT_TAG_W-1:0] pinfo_wr_tag,
    output wire [              7:0] pinfo_wr_unit,
    output wire [`BFT_HANDLE_W-1:0] pinfo_wr_handle,
    // write-buffer slots
    input  wire                     pace_allow,
    // a write unit would take its slot now but for pacing
    output wire                     pace_wait,
    input  wire                     wslot_valid,
    output wire                     wslot_ready,
    input  wire [  `BFT_SLOT_W-1:0] wslot_id,
    output wire                     wsinit_valid,
    output wire [  `BFT_SLOT_W-1:0] wsinit_slot,
    output wire [   `BFT_GMI_W-1:0] wsinit_gmi,
    output wire [`BFT_HANDLE_W-1:0] wsinit_handle,
    output wire [   `BFT_GEN_W-1:0] wsinit_gen,
    output wire [`BFT_STREAM_W-1:0] wsinit_stream,
    // bft_mapc
    output wire                     host_map_valid,
    input  wire                     host_map_ready,
    output wire [   `BFT_MOP_W-1:0] host_map_op,
    output wire [   `BFT_GMI_W-1:0] host_map_gmi,
    output wire [   `BFT_PUA_W-1:0] host_map_value,
    output wire [   `BFT_PUA_W-1:0] host_map_expect,
    output wire [  `BFT_MCTX_W-1:0] host_map_ctx,
    // finish broadcast
    output wire                     fin_valid,
    output wire [   `BFT_TAG_W-1:0] fin_tag,
    output wire                     fin_read,
    output wire                     fin_write
);

  localparam XS = `BFT_EXTENT_SHIFT;
  localparam WOP_W = `BFT_SLOT_W + `BFT_GMI_W + `BFT_TAG_W + 1;

  // next unit's GMI: step inside the extent, or jump to the last extent
  function [`BFT_GMI_W-1:0] next_gmi;
    input [`BFT_GMI_W-1:0] gmi;
    input [`BFT_GMI_W-XS-1:0] hi;
    begin
      if (gmi[XS-1:0] == {XS{1'b1}}) next_gmi = {hi, {XS{1'b0}}};
      else next_gmi = {gmi[`BFT_GMI_W-1:XS], gmi[XS-1:0] + 1'b1};
    end
  endfunction

  // -------------------------------------------------------------------------
  // Read side
  // -------------------------------------------------------------------------
  wire [   `BFT_TAG_W-1:0] rq_tag = rq_data[`BFT_CIN_Q_TAG];
  wire [   `BFT_GMI_W-1:0] rq_gmi = rq_data[`BFT_CIN_Q_GMI];
  wire [`BFT_GMI_W-XS-1:0] rq_hi = rq_data[`BFT_CIN_Q_HI];
  wire [              7:0] rq_last = rq_data[`BFT_CIN_Q_LAST];
  wire [`BFT_HANDLE_W-1:0] rq_buf = rq_data[`BFT_CIN_Q_BUF];

  reg  [              7:0] rd_unit_reg;
  reg  [   `BFT_GMI_W-1:0] rd_gmi_reg;
  reg  [`BFT_HANDLE_W-1:0] rd_handle_reg;

  wire                     rd_first = (rd_unit_reg == 8'd0);
  wire [   `BFT_GMI_W-1:0] rd_gmi = rd_first ? rq_gmi : rd_gmi_reg;
  wire [`BFT_HANDLE_W-1:0] rd_handle = rd_first ? rq_buf : rd_handle_reg;
  wire                     rd_last = (rd_unit_reg == rq_last);
  wire                     rd_req = rq_valid && rq_clear && pf_valid;

  // -------------------------------------------------------------------------
  // Write side
  // -------------------------------------------------------------------------
  wire [   `BFT_TAG_W-1:0] wq_tag = wq_data[`BFT_CIN_Q_TAG];
  wire [   `BFT_GMI_W-1:0] wq_gmi = wq_data[`BFT_CIN_Q_GMI];
  wire [`BFT_GMI_W-XS-1:0] wq_hi = wq_data[`BFT_CIN_Q_HI];
  wire [              7:0] wq_last = wq_data[`BFT_CIN_Q_LAST];
  wire [`BFT_HANDLE_W-1:0] wq_buf = wq_data[`BFT_CIN_Q_BUF];

  reg  [              7:0] wr_unit_reg;
  reg  [   `BFT_GMI_W-1:0] wr_gmi_reg;
  reg  [`BFT_HANDLE_W-1:0] wr_handle_reg;

  wire                     wr_first = (wr_unit_reg == 8'd0);
  wire [   `BFT_GMI_W-1:0] wr_gmi = wr_first ? wq_gmi : wr_gmi_reg;
  wire [`BFT_HANDLE_W-1:0] wr_handle = wr_first ? wq_buf : wr_handle_reg;
  wire                     wr_last = (wr_unit_reg == wq_last);

  wire                     wop_s_ready;
  wire                     wop_valid;
  wire [        WOP_W-1:0] wop_data;
  // the UPDATE queue is paced by its ready alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              1:0] wop_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wslot_ready = rst_n && wq_valid && wq_clear && pace_allow && wop_s_ready;
  assign pace_wait = rst_n && wq_valid && wq_clear && wop_s_ready && wslot_valid;
  wire take = wslot_valid && wslot_ready;

  wire [`BFT_SLOT_W-1:0] wop_slot = wop_data[WOP_W-1-:`BFT_SLOT_W];
  wire [`BFT_GMI_W-1:0] wop_gmi = wop_data[`BFT_GMI_W+`BFT_TAG_W:`BFT_TAG_W+1];
  wire [`BFT_TAG_W-1:0] wop_tag = wop_data[`BFT_TAG_W:1];
  wire wop_last = wop_data[0];

  // -------------------------------------------------------------------------
  // host_map arbitration; a presented operation is locked until accepted
  // -------------------------------------------------------------------------
  reg lock_reg;
  reg lock_read_reg;
  reg prefer_read_reg;

  wire sel_read = lock_reg ? lock_read_reg : (rd_req && (!wop_valid || prefer_read_reg));
  wire map_fire = host_map_valid && host_map_ready;
  wire rd_fire = map_fire && sel_read;
  wire wr_fire = map_fire && !sel_read;

  assign host_map_valid = rst_n && (rd_req || wop_valid);
  assign host_map_op = sel_read ? `BFT_MOP_LOOKUP : `BFT_MOP_UPDATE;
  assign host_map_gmi = sel_read ? rd_gmi : wop_gmi;
  assign host_map_value = sel_read ? {`BFT_PUA_W{1'b0}} : `BFT_BUFRES(wop_slot);
  assign host_map_expect = {`BFT_PUA_W{1'b0}};
  assign host_map_ctx = sel_read ? {{(`BFT_MCTX_W - `BFT_RPOOL_W) {1'b0}}, pf_index} :
                                   {1'b0, 1'b1, wop_tag, wop_slot};

  assign fin_valid = (rd_fire && rd_last) || (wr_fire && wop_last);
  assign fin_tag = sel_read ? rq_tag : wop_tag;
  assign fin_read = rd_fire && rd_last;
  assign fin_write = wr_fire && wop_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg        <= 1'b0;
      lock_read_reg   <= 1'b0;
      prefer_read_reg <= 1'b1;
    end else begin
      lock_reg      <= host_map_valid && !host_map_ready;
      lock_read_reg <= sel_read;
      if (map_fire) prefer_read_reg <= !sel_read;
    end
  end

  // read unit stepping
  assign rq_pop = rd_fire && rd_last;
  assign pf_pop = rd_fire;
  assign pinfo_wr_valid = rd_fire;
  assign pinfo_wr_index = pf_index;
  assign pinfo_wr_tag = rq_tag;
  assign pinfo_wr_unit = rd_unit_reg;
  assign pinfo_wr_handle = rd_handle;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_unit_reg <= 8'd0;
    end else if (rd_fire) begin
      rd_unit_reg <= rd_last ? 8'd0 : rd_unit_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rd_fire) begin
      rd_gmi_reg    <= next_gmi(rd_gmi, rq_hi);
      rd_handle_reg <= rd_handle + 1'b1;
    end
  end

  // write unit stepping
  assign wq_pop = take && wr_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_unit_reg <= 8'd0;
    end else if (take) begin
      wr_unit_reg <= wr_last ? 8'd0 : wr_unit_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      wr_gmi_reg    <= next_gmi(wr_gmi, wq_hi);
      wr_handle_reg <= wr_handle + 1'b1;
    end
  end

  bft_fifo #(
      .WIDTH(WOP_W),
      .DEPTH(2)
  ) u_wop (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take),
      .s_ready(wop_s_ready),
      .s_data ({wslot_id, wr_gmi, wq_tag, wr_last}),
      .m_valid(wop_valid),
      .m_ready(wr_fire),
      .m_data (wop_data),
      .count  (wop_count)
  );

  // slot announcement, one cycle after the take and never after its UPDATE
  reg                     wsinit_valid_reg;
  reg [  `BFT_SLOT_W-1:0] wsinit_slot_reg;
  reg [   `BFT_GMI_W-1:0] wsinit_gmi_reg;
  reg [`BFT_HANDLE_W-1:0] wsinit_handle_reg;
  reg [   `BFT_GEN_W-1:0] wsinit_gen_reg;
  reg [`BFT_STREAM_W-1:0] wsinit_stream_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wsinit_valid_reg <= 1'b0;
    end else begin
      wsinit_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      wsinit_slot_reg   <= wslot_id;
      wsinit_gmi_reg    <= wr_gmi;
      wsinit_handle_reg <= wr_handle;
      wsinit_gen_reg    <= wq_data[`BFT_CIN_Q_GEN];
      wsinit_stream_reg <= wq_data[`BFT_CIN_Q_STREAM];
    end
  end

  assign wsinit_valid = wsinit_valid_reg;
  assign wsinit_slot = wsinit_slot_reg;
  assign wsinit_gmi = wsinit_gmi_reg;
  assign wsinit_handle = wsinit_handle_reg;
  assign wsinit_gen = wsinit_gen_reg;
  assign wsinit_stream = wsinit_stream_reg;

endmodule
