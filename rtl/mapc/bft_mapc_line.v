// Map cache line engine: moves whole lines between the data array and DDR
// without pipeline passes. The write-back side reads the eight rows of an
// evicted dirty line into its own beat buffer and queues the burst. The fill
// side copies a fetched segment from the MSHR buffer into its way. Both take a
// bank only in a cycle when no pass and no row-buffer drain needs it, and only
// for a row that no pass or buffer entry holds.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc_line (
    input wire clk,
    input wire rst_n,

    // write-back jobs from the way compare
    input  wire                        wbj_valid,
    input  wire [      `BFT_SEG_W-1:0] wbj_seg,
    input  wire [ `BFT_MAPC_WAY_W-1:0] wbj_way,
    input  wire [ `BFT_MAPC_WBT_W-1:0] wbj_wbt,
    input  wire [`BFT_MAPC_MSHR_W-1:0] wbj_mshr,
    output wire                        wb_done,
    output wire [`BFT_MAPC_MSHR_W-1:0] wb_done_idx,

    // fills of the MSHRs
    input  wire                        fq_valid,
    input  wire [`BFT_MAPC_MSHR_W-1:0] fq_idx,
    input  wire [ `BFT_MAPC_SET_W-1:0] fq_set,
    input  wire [ `BFT_MAPC_WAY_W-1:0] fq_way,
    output wire                        fq_accept,
    output wire                        fill_done,
    output wire [`BFT_MAPC_MSHR_W-1:0] fill_done_idx,

    // array reads of the write-back side
    output wire                        lw_valid,
    output wire [`BFT_MAPC_AROW_W-1:0] lw_arow,
    output wire                        lw_urgent,
    input  wire                        lw_grant,
    input  wire [      `BFT_ROW_W-1:0] lw_rdata,

    // MSHR buffer reads and array writes of the fill side
    output wire                          lf_valid,
    output wire [  `BFT_MAPC_MSHR_W-1:0] lf_mshr,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] lf_row,
    input  wire                          lf_grant,
    input  wire [        `BFT_ROW_W-1:0] lf_rdata,
    output wire                          la_valid,
    output wire [  `BFT_MAPC_AROW_W-1:0] la_arow,
    output wire [        `BFT_ROW_W-1:0] la_data,
    output wire                          la_urgent,
    input  wire                          la_grant,

    // write-back beats and bursts
    output wire                       ew_valid,
    input  wire                       ew_pop,
    output wire [     `BFT_ROW_W-1:0] ew_data,
    output wire                       ew_last,
    output wire                       ea_valid,
    input  wire                       ea_ready,
    output wire [     `BFT_SEG_W-1:0] ea_seg,
    output wire [`BFT_MAPC_WBT_W-1:0] ea_wbt
);

  localparam DW = `BFT_ROW_W;
  localparam MW = `BFT_MAPC_MSHR_W;
  localparam RW = `BFT_MAPC_ROWSEL_W;
  localparam SETW = `BFT_MAPC_SET_W;
  localparam WAYW = `BFT_MAPC_WAY_W;
  localparam WBTW = `BFT_MAPC_WBT_W;
  localparam JOB_W = `BFT_SEG_W + WAYW + WBTW + MW;

  // -------------------------------------------------------------------------
  // Write-back side
  // -------------------------------------------------------------------------
  // The job queue never fills: a job holds a write-back table entry until its response.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  job_s_ready;
  wire [           4:0] job_level;
  wire                  beat_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  job_valid;
  wire [     JOB_W-1:0] job_data;
  wire [           4:0] beat_level;
  wire                  wb_start;

  reg                   wb_active_reg;
  reg                   wb_burst_reg;
  reg  [          RW:0] wb_row_reg;
  reg                   wb_cap_reg;
  reg  [        RW-1:0] wb_cap_row_reg;
  reg  [           1:0] wb_wait_reg;
  reg  [`BFT_SEG_W-1:0] wb_seg_reg;
  reg  [      WAYW-1:0] wb_way_reg;
  reg  [      WBTW-1:0] wb_wbt_reg;
  reg  [        MW-1:0] wb_mshr_reg;

  bft_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(`BFT_MAPC_WBT)
  ) u_job (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wbj_valid),
      .s_ready(job_s_ready),
      .s_data ({wbj_seg, wbj_way, wbj_wbt, wbj_mshr}),
      .m_valid(job_valid),
      .m_ready(wb_start),
      .m_data (job_data),
      .count  (job_level)
  );

  // a job starts with room for its whole burst
  assign wb_start  = job_valid && !wb_active_reg && !wb_burst_reg && beat_level <= 5'd8;

  assign lw_valid  = wb_active_reg && !wb_row_reg[RW];
  assign lw_arow   = {wb_seg_reg[SETW-1:0], wb_way_reg, wb_row_reg[RW-1:0]};
  assign lw_urgent = wb_wait_reg == 2'd3;

  wire wb_cap_last = wb_cap_reg && wb_cap_row_reg == 3'd7;
  assign wb_done = wb_cap_last;
  assign wb_done_idx = wb_mshr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_active_reg <= 1'b0;
      wb_burst_reg  <= 1'b0;
      wb_cap_reg    <= 1'b0;
      wb_wait_reg   <= 2'd0;
    end else begin
      wb_cap_reg <= lw_valid && lw_grant;
      if (wb_start) wb_active_reg <= 1'b1;
      else if (wb_cap_last) wb_active_reg <= 1'b0;
      if (wb_cap_last) wb_burst_reg <= 1'b1;
      else if (ea_ready) wb_burst_reg <= 1'b0;
      if (!lw_valid || lw_grant) wb_wait_reg <= 2'd0;
      else if (wb_wait_reg != 2'd3) wb_wait_reg <= wb_wait_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (wb_start) begin
      {wb_seg_reg, wb_way_reg, wb_wbt_reg, wb_mshr_reg} <= job_data;
      wb_row_reg <= {(RW + 1) {1'b0}};
    end else if (lw_valid && lw_grant) begin
      wb_row_reg <= wb_row_reg + 1'b1;
    end
    if (lw_valid && lw_grant) wb_cap_row_reg <= wb_row_reg[RW-1:0];
  end

  bft_fifo #(
      .WIDTH(DW + 1),
      .DEPTH(16)
  ) u_beat (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wb_cap_reg),
      .s_ready(beat_s_ready),
      .s_data ({wb_cap_last, lw_rdata}),
      .m_valid(ew_valid),
      .m_ready(ew_pop),
      .m_data ({ew_last, ew_data}),
      .count  (beat_level)
  );

  assign ea_valid = wb_burst_reg;
  assign ea_seg   = wb_seg_reg;
  assign ea_wbt   = wb_wbt_reg;

  // -------------------------------------------------------------------------
  // Fill side
  // -------------------------------------------------------------------------
  // The read side moves on to the next fill once it has issued eight reads, so
  // every captured row carries its own MSHR, set, way and row.
  localparam TAG_W = MW + SETW + WAYW + RW;

  reg fl_active_reg;
  reg [MW-1:0] fl_idx_reg;
  reg [SETW-1:0] fl_set_reg;
  reg [WAYW-1:0] fl_way_reg;
  reg [RW:0] fl_rd_row_reg;
  reg fl_cap_reg;
  reg [TAG_W-1:0] fl_cap_tag_reg;
  reg [1:0] fl_wait_reg;

  // rows read from the MSHR buffer that could not be written at once
  reg [DW-1:0] park_data_reg[0:1];
  reg [TAG_W-1:0] park_tag_reg[0:1];
  reg park_head_reg;
  reg [1:0] park_count_reg;

  assign fq_accept = fq_valid && !fl_active_reg;

  assign lf_valid = fl_active_reg && ({1'b0, park_count_reg} + {2'd0, fl_cap_reg}) < 3'd2;
  assign lf_mshr = fl_idx_reg;
  assign lf_row = fl_rd_row_reg[RW-1:0];
  wire lf_take = lf_valid && lf_grant;

  wire from_park = park_count_reg != 2'd0;
  wire [TAG_W-1:0] wr_tag = from_park ? park_tag_reg[park_head_reg] : fl_cap_tag_reg;
  wire [MW-1:0] wr_idx = wr_tag[TAG_W-1-:MW];
  wire [RW-1:0] wr_row = wr_tag[RW-1:0];
  assign la_valid  = from_park || fl_cap_reg;
  assign la_arow   = wr_tag[SETW+WAYW+RW-1:0];
  assign la_data   = from_park ? park_data_reg[park_head_reg] : lf_rdata;
  assign la_urgent = fl_wait_reg == 2'd3;

  // rows are written in the order they were read, so row 7 is the last of its line
  wire park_pop = la_grant && from_park;
  wire park_push = fl_cap_reg && !(la_grant && !from_park);

  assign fill_done = la_grant && wr_row == 3'd7;
  assign fill_done_idx = wr_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      fl_active_reg  <= 1'b0;
      fl_cap_reg     <= 1'b0;
      fl_wait_reg    <= 2'd0;
      park_head_reg  <= 1'b0;
      park_count_reg <= 2'd0;
    end else begin
      fl_cap_reg <= lf_take;
      if (fq_accept) fl_active_reg <= 1'b1;
      else if (lf_take && fl_rd_row_reg == 4'd7) fl_active_reg <= 1'b0;
      if (park_pop) park_head_reg <= !park_head_reg;
      park_count_reg <= park_count_reg + {1'b0, park_push} - {1'b0, park_pop};
      if (!la_valid || la_grant) fl_wait_reg <= 2'd0;
      else if (fl_wait_reg != 2'd3) fl_wait_reg <= fl_wait_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (fq_accept) begin
      fl_idx_reg    <= fq_idx;
      fl_set_reg    <= fq_set;
      fl_way_reg    <= fq_way;
      fl_rd_row_reg <= {(RW + 1) {1'b0}};
    end else if (lf_take) begin
      fl_rd_row_reg <= fl_rd_row_reg + 1'b1;
    end
    if (lf_take) fl_cap_tag_reg <= {fl_idx_reg, fl_set_reg, fl_way_reg, fl_rd_row_reg[RW-1:0]};
    if (park_push) begin
      park_data_reg[park_head_reg^park_count_reg[0]] <= lf_rdata;
      park_tag_reg[park_head_reg^park_count_reg[0]]  <= fl_cap_tag_reg;
    end
  end

endmodule
