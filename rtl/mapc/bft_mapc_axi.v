// Map cache DDR side: segment reads into the MSHR buffer, write bursts from
// the pipeline, the line engine and the copy engine, and write responses. A burst is
// offered only once all of its beats are buffered, so our W beats never wait
// on the pipeline. Reads and writes each use one AXI ID, so responses come
// back in issue order and the read order FIFO names the MSHR of each beat.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc_axi (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_l2p_base,

    // read requests of the MSHRs
    input  wire                          arq_valid,
    output wire                          arq_ready,
    input  wire [  `BFT_MAPC_MSHR_W-1:0] arq_idx,
    input  wire [        `BFT_SEG_W-1:0] arq_seg,
    input  wire [`BFT_MAPC_ROWSEL_W-1:0] arq_first,
    input  wire [`BFT_MAPC_ROWSEL_W-1:0] arq_last,

    // MSHR buffer writes
    output reg                        mb_we,
    output reg [                 1:0] mb_bank,
    output reg [                 5:0] mb_addr,
    output reg [      `BFT_ROW_W-1:0] mb_wdata,
    output reg                        data_done,
    output reg [`BFT_MAPC_MSHR_W-1:0] data_done_idx,

    // write beats and bursts from the pipeline
    input wire                          wq_valid,
    input wire [        `BFT_ROW_W-1:0] wq_data,
    input wire [   `BFT_DDR_STRB_W-1:0] wq_strb,
    input wire                          wq_last,
    input wire                          aq_valid,
    input wire [        `BFT_SEG_W-1:0] aq_seg,
    input wire [`BFT_MAPC_ROWSEL_W-1:0] aq_row,
    input wire [`BFT_MAPC_ROWSEL_W-1:0] aq_len,
    input wire [    `BFT_MAPC_BK_W-1:0] aq_bkind,
    input wire [  `BFT_MAPC_MSHR_W-1:0] aq_bidx,
    input wire [   `BFT_MAPC_OPB_W-1:0] aq_opb,

    // write-back beats and bursts from the line engine
    input  wire                       ew_valid,
    output wire                       ew_pop,
    input  wire [     `BFT_ROW_W-1:0] ew_data,
    input  wire                       ew_last,
    input  wire                       ea_valid,
    output wire                       ea_ready,
    input  wire [     `BFT_SEG_W-1:0] ea_seg,
    input  wire [`BFT_MAPC_WBT_W-1:0] ea_wbt,

    // rows to copy
    input wire                       cq_valid,
    input wire [     `BFT_ROW_W-1:0] cq_data,
    input wire                       cq_last,
    input wire [`BFT_MAPC_OPB_W-1:0] cq_opb,

    // previous values of write-buffer slots
    output reg                    pv_rd_valid,
    output reg  [`BFT_SLOT_W-1:0] pv_rd_slot,
    input  wire [ `BFT_PUA_W-1:0] pv_rd_value,

    // releases
    output wire                        w_pop,
    output wire                        b_done,
    output reg                         wbt_free,
    output wire [ `BFT_MAPC_WBT_W-1:0] wbt_free_idx,
    output reg                         na_done,
    output wire [`BFT_MAPC_MSHR_W-1:0] na_done_idx,
    output reg                         copy_done,

    // results after a write response
    output wire                       done_valid,
    input  wire                       done_ready,
    output wire [`BFT_MAPC_OPB_W-1:0] done_opb,

    // DDR client port
    output reg                        m_ddr_ar_valid,
    input  wire                       m_ddr_ar_ready,
    output reg  [`BFT_DDR_ADDR_W-1:0] m_ddr_ar_addr,
    output reg  [ `BFT_DDR_LEN_W-1:0] m_ddr_ar_len,
    input  wire                       m_ddr_r_valid,
    output wire                       m_ddr_r_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] m_ddr_r_data,
    // beats are counted against the order FIFO, which also marks the last one
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_ddr_r_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       m_ddr_r_err,
    output wire                       m_ddr_aw_valid,
    input  wire                       m_ddr_aw_ready,
    output reg  [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output reg  [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                       m_ddr_w_valid,
    input  wire                       m_ddr_w_ready,
    output wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                       m_ddr_w_last,
    input  wire                       m_ddr_b_valid,
    output wire                       m_ddr_b_ready,
    input  wire                       m_ddr_b_err,

    output reg axi_err
);

  localparam DW = `BFT_ROW_W;
  localparam SW = `BFT_DDR_STRB_W;
  localparam OW = `BFT_MAPC_OPB_W;
  localparam MW = `BFT_MAPC_MSHR_W;
  localparam RW = `BFT_MAPC_ROWSEL_W;
  localparam ORD_W = MW + 2 * RW;
  localparam AQ_W = 1 + `BFT_SEG_W + 2 * RW + `BFT_MAPC_BK_W + MW + OW;
  localparam BI_W = `BFT_MAPC_BK_W + MW + OW;

  integer i;

  // The write credits and the MSHR count bound every FIFO here, so their
  // levels and ready flags are not needed; the FIFO checkers assert the bound.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] order_level;
  wire [4:0] wbeat_level;
  wire wbeat_space;
  wire [4:0] wburst_level;
  wire wburst_space;
  wire [3:0] copy_in_level;
  wire copy_in_space;
  wire [3:0] copy_out_level;
  wire [4:0] binfo_level;
  wire binfo_space;
  wire [4:0] done_level;
  wire done_space;
  /* verilator lint_on UNUSEDSIGNAL */

  // segment row address: the base is 4 KiB aligned, so only the upper part adds
  function [`BFT_DDR_ADDR_W-1:0] row_addr;
    input [27:0] base;
    input [`BFT_SEG_W-1:0] seg;
    input [RW-1:0] row;
    reg [27:0] upper;
    begin
      upper    = base + {7'd0, seg[`BFT_SEG_W-1:4]};
      row_addr = {upper, seg[3:0], row, 5'd0};
    end
  endfunction

  // -------------------------------------------------------------------------
  // Reads
  // -------------------------------------------------------------------------
  wire             ord_s_ready;
  wire             ord_m_valid;
  wire [ORD_W-1:0] ord_m_data;
  wire             ord_pop;

  assign arq_ready = (!m_ddr_ar_valid || m_ddr_ar_ready) && ord_s_ready;
  wire ar_take = arq_valid && arq_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_ddr_ar_valid <= 1'b0;
    end else if (ar_take) begin
      m_ddr_ar_valid <= 1'b1;
    end else if (m_ddr_ar_ready) begin
      m_ddr_ar_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      m_ddr_ar_addr <= row_addr(reg_l2p_base, arq_seg, arq_first);
      m_ddr_ar_len  <= {5'd0, arq_last - arq_first};
    end
  end

  bft_fifo #(
      .WIDTH(ORD_W),
      .DEPTH(`BFT_MAPC_MSHRS)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_take),
      .s_ready(ord_s_ready),
      .s_data ({arq_idx, arq_first, arq_last}),
      .m_valid(ord_m_valid),
      .m_ready(ord_pop),
      .m_data (ord_m_data),
      .count  (order_level)
  );

  wire [MW-1:0] ord_idx = ord_m_data[ORD_W-1-:MW];
  wire [RW-1:0] ord_first = ord_m_data[2*RW-1-:RW];
  wire [RW-1:0] ord_last = ord_m_data[RW-1:0];
  reg  [RW-1:0] beat_reg;
  wire [RW-1:0] beat_row = ord_first + beat_reg;
  wire          beat_final = beat_row == ord_last;

  // Beats are accepted only against an open read, so none arrive unasked.
  assign m_ddr_r_ready = rst_n && ord_m_valid;
  wire r_take = m_ddr_r_valid && m_ddr_r_ready;
  assign ord_pop = r_take && beat_final;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg  <= {RW{1'b0}};
      mb_we     <= 1'b0;
      data_done <= 1'b0;
    end else begin
      mb_we     <= r_take;
      data_done <= ord_pop;
      if (ord_pop) beat_reg <= {RW{1'b0}};
      else if (r_take) beat_reg <= beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      mb_bank       <= beat_row[1:0];
      mb_addr       <= {ord_idx, beat_row[2]};
      mb_wdata      <= m_ddr_r_data;
      data_done_idx <= ord_idx;
    end
  end

  // -------------------------------------------------------------------------
  // Pipeline write beats and bursts
  // -------------------------------------------------------------------------
  wire            pw_m_valid;
  wire            pw_pop;
  wire [ DW+SW:0] pw_m_data;
  wire            pa_m_valid;
  wire            pa_pop;
  wire [AQ_W-1:0] pa_m_data;

  // Bursts of the pipeline and of the line engine share one queue, so two writes
  // of one segment (a CLEAN and a later eviction) reach DDR in the order they
  // read the array. The engine waits in a cycle in which the pipeline pushes.
  assign ea_ready = !aq_valid;
  wire aq_push = aq_valid || ea_valid;
  wire [AQ_W-1:0] aq_entry = aq_valid ? {1'b0, aq_seg, aq_row, aq_len, aq_bkind, aq_bidx, aq_opb}
      : {1'b1, ea_seg, 3'd0, 3'd7, `BFT_MAPC_BK_EVICT, {(MW - `BFT_MAPC_WBT_W) {1'b0}}, ea_wbt,
         {OW{1'b0}}};

  // space is reserved when the pass leaves the way compare
  bft_fifo #(
      .WIDTH(DW + SW + 1),
      .DEPTH(`BFT_MAPC_WBEATS)
  ) u_wbeat (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wq_valid),
      .s_ready(wbeat_space),
      .s_data ({wq_last, wq_strb, wq_data}),
      .m_valid(pw_m_valid),
      .m_ready(pw_pop),
      .m_data (pw_m_data),
      .count  (wbeat_level)
  );

  bft_fifo #(
      .WIDTH(AQ_W),
      .DEPTH(`BFT_MAPC_WBURSTS)
  ) u_wburst (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aq_push),
      .s_ready(wburst_space),
      .s_data (aq_entry),
      .m_valid(pa_m_valid),
      .m_ready(pa_pop),
      .m_data (pa_m_data),
      .count  (wburst_level)
  );

  wire                  pa_evict = pa_m_data[AQ_W-1];
  wire [`BFT_SEG_W-1:0] pa_seg = pa_m_data[AQ_W-2-:`BFT_SEG_W];
  wire [        RW-1:0] pa_row = pa_m_data[AQ_W-`BFT_SEG_W-2-:RW];
  wire [        RW-1:0] pa_len = pa_m_data[AQ_W-`BFT_SEG_W-RW-2-:RW];
  wire [      BI_W-1:0] pa_binfo = pa_m_data[BI_W-1:0];

  // -------------------------------------------------------------------------
  // Copy engine: every BUFRES entry is replaced by its slot's previous value
  // -------------------------------------------------------------------------
  wire                  cr_m_valid;
  wire                  cr_pop;
  wire [          DW:0] cr_m_data;
  reg                   cur_valid_reg;
  reg  [        DW-1:0] cur_row_reg;
  reg                   cur_last_reg;
  reg  [           7:0] cur_pend_reg;
  reg                   pv_wait_reg;
  reg  [           2:0] pv_entry_reg;
  reg  [        OW-1:0] copy_opb_reg;
  reg                   copy_ready_reg;
  wire                  cw_s_ready;
  wire                  cw_m_valid;
  wire                  cw_pop;
  wire [          DW:0] cw_m_data;

  bft_fifo #(
      .WIDTH(DW + 1),
      .DEPTH(8)
  ) u_copy_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cq_valid),
      .s_ready(copy_in_space),
      .s_data ({cq_last, cq_data}),
      .m_valid(cr_m_valid),
      .m_ready(cr_pop),
      .m_data (cr_m_data),
      .count  (copy_in_level)
  );

  reg [7:0] in_bufres;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      in_bufres[i] = (cr_m_data[i*32+2+:12] == `BFT_PAGE_SPECIAL) && (cr_m_data[i*32+24+:8] == 8'd0);
    end
  end

  reg [2:0] pend_pick;
  always @(*) begin
    pend_pick = 3'd0;
    for (i = 7; i >= 0; i = i - 1) begin
      if (cur_pend_reg[i]) pend_pick = i[2:0];
    end
  end

  // The slot lookup leaves from registers, and the value that bft_wbuf
  // returns a cycle later is registered before it is merged into the row, so
  // neither side of the boundary carries logic of the other unit.
  reg                   val_valid_reg;
  reg  [           2:0] val_entry_reg;
  reg  [           2:0] pv_wait_entry_reg;
  reg  [`BFT_PUA_W-1:0] val_reg;

  wire [9:0] pick_slot_high = cur_row_reg[pend_pick*32+14+:10];
  wire [1:0] pick_slot_low = cur_row_reg[pend_pick*32+:2];
  wire pv_issue = cur_valid_reg && cur_pend_reg != 8'd0;
  wire cur_push = cur_valid_reg && cur_pend_reg == 8'd0 && !pv_rd_valid && !pv_wait_reg &&
      !val_valid_reg && cw_s_ready;
  assign cr_pop = cr_m_valid && !cur_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
      pv_rd_valid   <= 1'b0;
      pv_wait_reg   <= 1'b0;
      val_valid_reg <= 1'b0;
      cur_pend_reg  <= 8'd0;
    end else begin
      pv_rd_valid   <= pv_issue;
      pv_wait_reg   <= pv_rd_valid;
      val_valid_reg <= pv_wait_reg;
      if (cr_pop) begin
        cur_valid_reg <= 1'b1;
        cur_pend_reg  <= in_bufres;
      end else begin
        if (pv_issue) cur_pend_reg[pend_pick] <= 1'b0;
        if (cur_push) cur_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pv_issue) begin
      pv_rd_slot   <= {pick_slot_high, pick_slot_low};
      pv_entry_reg <= pend_pick;
    end
    pv_wait_entry_reg <= pv_entry_reg;
    val_entry_reg     <= pv_wait_entry_reg;
    if (pv_wait_reg) val_reg <= pv_rd_value;
  end

  always @(posedge clk) begin
    if (cr_pop) begin
      cur_row_reg  <= cr_m_data[DW-1:0];
      cur_last_reg <= cr_m_data[DW];
    end else if (val_valid_reg) begin
      cur_row_reg[val_entry_reg*32+:32] <= val_reg;
    end
    if (cq_valid && cq_last) copy_opb_reg <= cq_opb;
  end

  bft_fifo #(
      .WIDTH(DW + 1),
      .DEPTH(8)
  ) u_copy_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cur_push),
      .s_ready(cw_s_ready),
      .s_data ({cur_last_reg, cur_row_reg}),
      .m_valid(cw_m_valid),
      .m_ready(cw_pop),
      .m_data (cw_m_data),
      .count  (copy_out_level)
  );

  // -------------------------------------------------------------------------
  // Burst selection: address and beats of one burst at a time
  // -------------------------------------------------------------------------
  reg active_reg;
  reg from_copy_reg;
  reg from_evict_reg;
  reg aw_done_reg;
  reg w_done_reg;
  reg [BI_W-1:0] binfo_reg;

  wire aw_fire = m_ddr_aw_valid && m_ddr_aw_ready;
  wire w_fire = m_ddr_w_valid && m_ddr_w_ready;
  wire w_last_fire = w_fire && m_ddr_w_last;
  wire burst_end = active_reg && (aw_done_reg || aw_fire) && (w_done_reg || w_last_fire);

  wire start_copy = !active_reg && copy_ready_reg;
  wire start_pipe = !active_reg && !copy_ready_reg && pa_m_valid;

  assign m_ddr_aw_valid = active_reg && !aw_done_reg;
  assign m_ddr_w_valid = active_reg && !w_done_reg &&
      (from_copy_reg ? cw_m_valid : from_evict_reg ? ew_valid : pw_m_valid);
  assign m_ddr_w_data = from_copy_reg ? cw_m_data[DW-1:0] :
      from_evict_reg ? ew_data : pw_m_data[DW-1:0];
  assign m_ddr_w_strb = (from_copy_reg || from_evict_reg) ? {SW{1'b1}} : pw_m_data[DW+SW-1:DW];
  assign m_ddr_w_last = from_copy_reg ? cw_m_data[DW] : from_evict_reg ? ew_last : pw_m_data[DW+SW];
  assign pw_pop = w_fire && !from_copy_reg && !from_evict_reg;
  assign ew_pop = w_fire && from_evict_reg;
  assign cw_pop = w_fire && from_copy_reg;
  assign pa_pop = burst_end && !from_copy_reg;
  assign w_pop = pw_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      from_copy_reg  <= 1'b0;
      from_evict_reg <= 1'b0;
      aw_done_reg    <= 1'b0;
      w_done_reg     <= 1'b0;
      copy_ready_reg <= 1'b0;
      copy_done      <= 1'b0;
    end else begin
      copy_done <= burst_end && from_copy_reg;
      if (cur_push && cur_last_reg) copy_ready_reg <= 1'b1;
      if (start_copy) copy_ready_reg <= 1'b0;
      if (start_pipe || start_copy) begin
        active_reg    <= 1'b1;
        from_copy_reg <= start_copy;
        from_evict_reg <= start_pipe && pa_evict;
        aw_done_reg   <= 1'b0;
        w_done_reg    <= 1'b0;
      end else if (burst_end) begin
        active_reg <= 1'b0;
      end else begin
        if (aw_fire) aw_done_reg <= 1'b1;
        if (w_last_fire) w_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start_pipe) begin
      m_ddr_aw_addr <= row_addr(reg_l2p_base, pa_seg, pa_row);
      m_ddr_aw_len  <= {5'd0, pa_len};
      binfo_reg     <= pa_binfo;
    end else if (start_copy) begin
      m_ddr_aw_addr <= {
        copy_opb_reg[`BFT_MAPC_OPB_STAGE], copy_opb_reg[`BFT_MAPC_OPB_PAGESEG], 8'd0
      };
      m_ddr_aw_len <= 8'd7;
      binfo_reg <= {`BFT_MAPC_BK_COPY, {MW{1'b0}}, copy_opb_reg};
    end
  end

  // -------------------------------------------------------------------------
  // Write responses, in address issue order
  // -------------------------------------------------------------------------
  wire            bi_m_valid;
  wire [BI_W-1:0] bi_m_data;

  bft_fifo #(
      .WIDTH(BI_W),
      .DEPTH(`BFT_MAPC_WBURSTS)
  ) u_binfo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_fire),
      .s_ready(binfo_space),
      .s_data (binfo_reg),
      .m_valid(bi_m_valid),
      .m_ready(b_done),
      .m_data (bi_m_data),
      .count  (binfo_level)
  );

  assign m_ddr_b_ready = rst_n && bi_m_valid;
  assign b_done = m_ddr_b_valid && m_ddr_b_ready;

  wire [`BFT_MAPC_BK_W-1:0] b_kind = bi_m_data[BI_W-1-:`BFT_MAPC_BK_W];
  wire [MW-1:0] b_idx = bi_m_data[OW+MW-1:OW];
  wire b_result = b_done && (b_kind == `BFT_MAPC_BK_CLEAN || b_kind == `BFT_MAPC_BK_COPY);

  always @(*) begin
    wbt_free = b_done && b_kind == `BFT_MAPC_BK_EVICT;
    na_done  = b_done && b_kind == `BFT_MAPC_BK_NA;
  end

  assign wbt_free_idx = b_idx[`BFT_MAPC_WBT_W-1:0];
  assign na_done_idx  = b_idx;

  bft_fifo #(
      .WIDTH(OW),
      .DEPTH(`BFT_MAPC_WBURSTS)
  ) u_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(b_result),
      .s_ready(done_space),
      .s_data (bi_m_data[OW-1:0]),
      .m_valid(done_valid),
      .m_ready(done_ready),
      .m_data (done_opb),
      .count  (done_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_err <= 1'b0;
    end else begin
      axi_err <= (r_take && m_ddr_r_err) || (b_done && m_ddr_b_err);
    end
  end

endmodule
