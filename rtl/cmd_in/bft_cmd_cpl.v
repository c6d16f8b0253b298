// Completion merge. Unit events, error completions and TRIM and FLUSH
// completions are taken one a cycle in round robin. A per-tag count of unit
// events read and written back in the same two-stage loop tells which event is
// the last of its command, so the final READ record carries LAST and a WRITE
// gets its DONE with its last UPDATE result. Records leave in merge order.
`include "bft_defs.vh"
`include "bft_cmd_in_defs.vh"

module bft_cmd_cpl (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     init_active,
    input  wire [   `BFT_TAG_W-1:0] init_index,
    // command facts written at decode
    input  wire                     tinfo_wr_valid,
    input  wire [   `BFT_TAG_W-1:0] tinfo_wr_tag,
    input  wire [              7:0] tinfo_wr_last,
    input  wire [   `BFT_GEN_W-1:0] tinfo_wr_gen,
    // sources
    input  wire                     err_valid,
    input  wire [`BFT_CIN_EV_W-1:0] err_event,
    output wire [              3:0] errq_count,
    input  wire                     res_valid,
    input  wire [`BFT_CIN_EV_W-1:0] res_data,
    output wire                     res_ready,
    input  wire                     hst_valid,
    input  wire [`BFT_CIN_EV_W-1:0] hst_data,
    output wire                     hst_ready,
    input  wire                     trim_done_valid,
    input  wire [   `BFT_TAG_W-1:0] trim_done_tag,
    input  wire [   `BFT_GEN_W-1:0] trim_done_gen,
    output wire                     trim_done_ready,
    input  wire                     flush_done_valid,
    input  wire [   `BFT_TAG_W-1:0] flush_done_tag,
    output wire                     flush_done_ready,
    // completions
    output wire                     m_cpl_valid,
    input  wire                     m_cpl_ready,
    output wire [   `BFT_CPL_W-1:0] m_cpl_data,
    // effects
    output wire                     infl_clr_valid,
    output wire [   `BFT_TAG_W-1:0] infl_clr_tag,
    output wire                     wdec_valid,
    output wire [   `BFT_GEN_W-1:0] wdec_gen,
    output wire                     tdec_valid,
    output wire [   `BFT_GEN_W-1:0] tdec_gen,
    output wire                     ev_unit_read,
    output wire                     ev_unit_written,
    output wire                     ev_error,
    output wire                     ev_dup
);

  localparam SRC = 5;
  localparam INFO_W = 8 + `BFT_GEN_W;

  wire [          SRC-1:0] grant_fire;

  // error completions
  wire                     errq_valid;
  // decode reserves room for every error before the command enters translation
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     errq_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BFT_CIN_EV_W-1:0] errq_data;

  bft_fifo #(
      .WIDTH(`BFT_CIN_EV_W),
      .DEPTH(`BFT_CIN_ERRQ_DEPTH)
  ) u_errq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(err_valid),
      .s_ready(errq_s_ready),
      .s_data (err_event),
      .m_valid(errq_valid),
      .m_ready(grant_fire[2]),
      .m_data (errq_data),
      .count  (errq_count)
  );

  // -------------------------------------------------------------------------
  // E0: pick a source and read the tag's unit count
  // -------------------------------------------------------------------------
  wire [2:0] cpl_count;
  reg e1_valid_reg;
  wire e_go = ({1'b0, cpl_count} + {3'd0, e1_valid_reg} < `BFT_CIN_CPLQ_DEPTH);
  wire [SRC-1:0] request = {flush_done_valid, trim_done_valid, errq_valid, hst_valid, res_valid} &
                           {SRC{e_go}};
  wire [SRC-1:0] grant;
  wire grant_any;
  assign grant_fire = grant & {SRC{grant_any}};

  bft_rr_arb #(
      .N(SRC)
  ) u_src_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .accept     (grant_any),
      .grant      (grant),
      .grant_valid(grant_any)
  );

  assign res_ready = grant_fire[0];
  assign hst_ready = grant_fire[1];
  assign trim_done_ready = grant_fire[3];
  assign flush_done_ready = grant_fire[4];

  wire [`BFT_CIN_EV_W-1:0] trim_event = {
    `BFT_CIN_EK_DONE,
    trim_done_tag,
    8'd0,
    `BFT_ST_OK,
    {`BFT_HANDLE_W{1'b0}},
    `BFT_OPC_TRIM,
    trim_done_gen,
    1'b0,
    1'b1
  };
  wire [`BFT_CIN_EV_W-1:0] flush_event = {
    `BFT_CIN_EK_DONE,
    flush_done_tag,
    8'd0,
    `BFT_ST_OK,
    {`BFT_HANDLE_W{1'b0}},
    `BFT_OPC_FLUSH,
    2'b00,
    1'b0,
    1'b0
  };
  wire [`BFT_CIN_EV_W-1:0] sel_event = ({`BFT_CIN_EV_W{grant[0]}} & res_data) |
                                       ({`BFT_CIN_EV_W{grant[1]}} & hst_data) |
                                       ({`BFT_CIN_EV_W{grant[2]}} & errq_data) |
                                       ({`BFT_CIN_EV_W{grant[3]}} & trim_event) |
                                       ({`BFT_CIN_EV_W{grant[4]}} & flush_event);
  wire [`BFT_CIN_EK_W-1:0] sel_kind = sel_event[`BFT_CIN_EV_KIND];
  wire [`BFT_TAG_W-1:0] sel_tag = sel_event[`BFT_CIN_EV_TAG];
  wire sel_unit = (sel_kind == `BFT_CIN_EK_UNIT_READ) || (sel_kind == `BFT_CIN_EK_UNIT_WRITE);
  wire count_rd = grant_any && sel_unit;

  reg [`BFT_CIN_EV_W-1:0] e1_event_reg;
  reg e1_bypass_reg;
  reg [7:0] e1_bypass_count_reg;
  wire [7:0] count_rd_data;
  wire [INFO_W-1:0] info_rd_data;

  // E1 outputs used by E0 for the bypass
  wire e1_count_wr;
  wire [7:0] e1_count_next;
  wire [`BFT_TAG_W-1:0] e1_tag = e1_event_reg[`BFT_CIN_EV_TAG];

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg  <= 1'b0;
      e1_bypass_reg <= 1'b0;
    end else begin
      e1_valid_reg  <= grant_any;
      e1_bypass_reg <= count_rd && e1_count_wr && (e1_tag == sel_tag);
    end
  end

  always @(posedge clk) begin
    if (grant_any) e1_event_reg <= sel_event;
    e1_bypass_count_reg <= e1_count_next;
  end

  bft_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(`BFT_TAGS)
  ) u_unit_count (
      .clk    (clk),
      .rd_en  (count_rd),
      .rd_addr(sel_tag),
      .rd_data(count_rd_data),
      .wr_en  (init_active || e1_count_wr),
      .wr_addr(init_active ? init_index : e1_tag),
      .wr_data(init_active ? 8'd0 : e1_count_next)
  );

  bft_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(`BFT_TAGS)
  ) u_tag_info (
      .clk    (clk),
      .rd_en  (count_rd),
      .rd_addr(sel_tag),
      .rd_data(info_rd_data),
      .wr_en  (tinfo_wr_valid),
      .wr_addr(tinfo_wr_tag),
      .wr_data({tinfo_wr_last, tinfo_wr_gen})
  );

  // -------------------------------------------------------------------------
  // E1: count, build the record, retire the tag
  // -------------------------------------------------------------------------
  wire [`BFT_CIN_EK_W-1:0] e1_kind = e1_event_reg[`BFT_CIN_EV_KIND];
  wire [3:0] e1_status = e1_event_reg[`BFT_CIN_EV_STATUS];
  wire [`BFT_OPC_W-1:0] e1_opc = e1_event_reg[`BFT_CIN_EV_OPC];
  wire e1_dup = e1_event_reg[`BFT_CIN_EV_DUP];
  wire e1_counted = e1_event_reg[`BFT_CIN_EV_COUNTED];
  wire e1_unit_read = e1_valid_reg && (e1_kind == `BFT_CIN_EK_UNIT_READ);
  wire e1_unit_write = e1_valid_reg && (e1_kind == `BFT_CIN_EK_UNIT_WRITE);
  wire e1_release = e1_valid_reg && (e1_kind == `BFT_CIN_EK_RELEASE);
  wire e1_done = e1_valid_reg && (e1_kind == `BFT_CIN_EK_DONE);

  wire [7:0] e1_count = e1_bypass_reg ? e1_bypass_count_reg : count_rd_data;
  wire [7:0] e1_last = info_rd_data[INFO_W-1:`BFT_GEN_W];
  wire [`BFT_GEN_W-1:0] e1_info_gen = info_rd_data[`BFT_GEN_W-1:0];
  wire e1_final = (e1_count == e1_last);

  assign e1_count_wr   = e1_unit_read || e1_unit_write;
  assign e1_count_next = e1_final ? 8'd0 : e1_count + 1'b1;

  reg [`BFT_CPL_W-1:0] record;
  always @(*) begin
    record = {`BFT_CPL_W{1'b0}};
    if (e1_kind == `BFT_CIN_EK_UNIT_READ) begin
      record[`BFT_CPL_TYPE]   = `BFT_CPLT_UNIT;
      record[`BFT_CPL_STATUS] = e1_status;
      record[`BFT_CPL_LAST]   = e1_final;
      record[`BFT_CPL_OPC]    = `BFT_OPC_READ;
      record[`BFT_CPL_TAG]    = e1_tag;
      record[`BFT_CPL_UNIT]   = e1_event_reg[`BFT_CIN_EV_UNIT];
      record[`BFT_CPL_HANDLE] = e1_event_reg[`BFT_CIN_EV_HANDLE];
    end else if (e1_kind == `BFT_CIN_EK_UNIT_WRITE) begin
      record[`BFT_CPL_TYPE]   = `BFT_CPLT_DONE;
      record[`BFT_CPL_STATUS] = `BFT_ST_OK;
      record[`BFT_CPL_OPC]    = `BFT_OPC_WRITE;
      record[`BFT_CPL_TAG]    = e1_tag;
    end else if (e1_kind == `BFT_CIN_EK_RELEASE) begin
      record[`BFT_CPL_TYPE]   = `BFT_CPLT_RELEASE;
      record[`BFT_CPL_HANDLE] = e1_event_reg[`BFT_CIN_EV_HANDLE];
    end else begin
      record[`BFT_CPL_TYPE]   = `BFT_CPLT_DONE;
      record[`BFT_CPL_STATUS] = e1_status;
      record[`BFT_CPL_OPC]    = e1_opc;
      record[`BFT_CPL_TAG]    = e1_tag;
    end
  end

  wire cpl_push = e1_unit_read || (e1_unit_write && e1_final) || e1_release || e1_done;
  // e_go keeps room for the record in E1
  /* verilator lint_off UNUSEDSIGNAL */
  wire cpl_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cpl_m_valid;

  bft_fifo #(
      .WIDTH(`BFT_CPL_W),
      .DEPTH(`BFT_CIN_CPLQ_DEPTH)
  ) u_cplq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cpl_push),
      .s_ready(cpl_s_ready),
      .s_data (record),
      .m_valid(cpl_m_valid),
      .m_ready(m_cpl_ready),
      .m_data (m_cpl_data),
      .count  (cpl_count)
  );

  assign m_cpl_valid = rst_n && cpl_m_valid;

  assign infl_clr_valid = ((e1_unit_read || e1_unit_write) && e1_final) || (e1_done && !e1_dup);
  assign infl_clr_tag = e1_tag;
  assign wdec_valid = (e1_unit_write && e1_final) ||
                      (e1_done && e1_counted && (e1_opc == `BFT_OPC_WRITE));
  assign wdec_gen = e1_unit_write ? e1_info_gen : e1_event_reg[`BFT_CIN_EV_GEN];
  assign tdec_valid = e1_done && e1_counted && (e1_opc == `BFT_OPC_TRIM);
  assign tdec_gen = e1_event_reg[`BFT_CIN_EV_GEN];

  assign ev_unit_read = e1_unit_read;
  assign ev_unit_written = e1_unit_write;
  assign ev_error = e1_done && (e1_status != `BFT_ST_OK);
  assign ev_dup = e1_done && e1_dup;

endmodule
