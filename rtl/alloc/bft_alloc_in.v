// Allocator inputs: slots from bft_wbuf, journal units, the stream map and replacement units
`include "bft_defs.vh"

module bft_alloc_in #(
    parameter RETRY_W     = 78,
    parameter RETRY_DEPTH = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     active,
    input  wire                     wa_valid,
    output wire                     wa_ready,
    input  wire [  `BFT_SLOT_W-1:0] wa_slot,
    input  wire [`BFT_STREAM_W-1:0] wa_stream,
    input  wire [`BFT_HANDLE_W-1:0] wa_handle,
    input  wire [   `BFT_GMI_W-1:0] wa_gmi,
    input  wire                     wa_gc_valid,
    output wire                     wa_gc_ready,
    input  wire [  `BFT_SLOT_W-1:0] wa_gc_slot,
    input  wire                     wa_gc_cold,
    input  wire [`BFT_HANDLE_W-1:0] wa_gc_handle,
    input  wire [   `BFT_GMI_W-1:0] wa_gc_gmi,
    input  wire                     jal_valid,
    output wire                     jal_ready,
    input  wire [`BFT_HANDLE_W-1:0] jal_ref,
    input  wire [              7:0] jal_id,
    input  wire                     jal_urgent,
    input  wire                     smap_wr_valid,
    input  wire [`BFT_STREAM_W-1:0] smap_wr_stream,
    input  wire [              1:0] smap_wr_slot,
    input  wire [`BFT_STREAM_W-1:0] adm_stream,
    output wire [              1:0] adm_osb,
    input  wire                     retry_valid,
    input  wire [      RETRY_W-1:0] retry_data,
    output wire                     wq_valid,
    input  wire                     wq_pop,
    output wire [  `BFT_SLOT_W-1:0] wq_slot,
    output wire [`BFT_HANDLE_W-1:0] wq_handle,
    output wire [   `BFT_GMI_W-1:0] wq_gmi,
    output wire [   `BFT_OSB_W-1:0] wq_osb,
    output wire                     gq_valid,
    input  wire                     gq_pop,
    output wire [  `BFT_SLOT_W-1:0] gq_slot,
    output wire [`BFT_HANDLE_W-1:0] gq_handle,
    output wire [   `BFT_GMI_W-1:0] gq_gmi,
    output wire [   `BFT_OSB_W-1:0] gq_osb,
    output wire                     jq_valid,
    input  wire                     jq_pop,
    output wire [`BFT_HANDLE_W-1:0] jq_ref,
    output wire [              7:0] jq_id,
    output wire                     jq_urgent,
    output wire                     rt_valid,
    input  wire                     rt_pop,
    output wire [              5:0] rt_count,
    output wire [   `BFT_OSB_W-1:0] rt_osb,
    output wire [  `BFT_SLOT_W-1:0] rt_slot,
    output wire [   `BFT_GMI_W-1:0] rt_gmi,
    output wire [`BFT_HANDLE_W-1:0] rt_ref
);

  localparam WA_W = `BFT_SLOT_W + `BFT_STREAM_W + `BFT_HANDLE_W + `BFT_GMI_W;
  localparam GQ_W = `BFT_SLOT_W + 1 + `BFT_HANDLE_W + `BFT_GMI_W;
  localparam JAL_W = `BFT_HANDLE_W + 8 + 1;

  // slots and journal units
  wire [ WA_W-1:0] wq_head;
  wire [      2:0] wq_count;
  wire             wq_push_ready;
  wire [JAL_W-1:0] jq_head;
  wire [      1:0] jq_count;
  wire             jq_push_ready;

  bft_fifo #(
      .WIDTH(WA_W),
      .DEPTH(4)
  ) u_wa_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wa_valid && active),
      .s_ready(wq_push_ready),
      .s_data ({wa_slot, wa_stream, wa_handle, wa_gmi}),
      .m_valid(wq_valid),
      .m_ready(wq_pop),
      .m_data (wq_head),
      .count  (wq_count)
  );

  assign wa_ready = wq_push_ready && active;

  // Relocated units have their own queue, so a host unit waiting for its
  // superblock never holds up the GC units that would free one.
  wire [GQ_W-1:0] gq_head;
  wire [     2:0] gq_count;
  wire            gq_push_ready;

  bft_fifo #(
      .WIDTH(GQ_W),
      .DEPTH(4)
  ) u_wa_gc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wa_gc_valid && active),
      .s_ready(gq_push_ready),
      .s_data ({wa_gc_slot, wa_gc_cold, wa_gc_handle, wa_gc_gmi}),
      .m_valid(gq_valid),
      .m_ready(gq_pop),
      .m_data (gq_head),
      .count  (gq_count)
  );

  assign wa_gc_ready = gq_push_ready && active;

  wire gq_cold = gq_head[`BFT_HANDLE_W+`BFT_GMI_W];

  assign gq_slot   = gq_head[GQ_W-1-:`BFT_SLOT_W];
  assign gq_handle = gq_head[`BFT_GMI_W+:`BFT_HANDLE_W];
  assign gq_gmi    = gq_head[`BFT_GMI_W-1:0];
  assign gq_osb    = gq_cold ? `BFT_OSB_GC_COLD : `BFT_OSB_GC_HOT;

  bft_fifo #(
      .WIDTH(JAL_W),
      .DEPTH(2)
  ) u_jal_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(jal_valid && active),
      .s_ready(jq_push_ready),
      .s_data ({jal_ref, jal_id, jal_urgent}),
      .m_valid(jq_valid),
      .m_ready(jq_pop),
      .m_data (jq_head),
      .count  (jq_count)
  );

  assign jal_ready = jq_push_ready && active;

  wire [`BFT_STREAM_W-1:0] wq_stream = wq_head[WA_W-1-`BFT_SLOT_W-:`BFT_STREAM_W];

  assign wq_slot   = wq_head[WA_W-1-:`BFT_SLOT_W];
  assign wq_handle = wq_head[`BFT_GMI_W+:`BFT_HANDLE_W];
  assign wq_gmi    = wq_head[`BFT_GMI_W-1:0];
  assign jq_ref    = jq_head[JAL_W-1-:`BFT_HANDLE_W];
  assign jq_id     = jq_head[8:1];
  assign jq_urgent = jq_head[0];

  // stream map
  reg     [1:0] smap_reg[0:15];

  integer       stream;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stream = 0; stream < 16; stream = stream + 1) smap_reg[stream] <= stream[1:0];
    end else if (smap_wr_valid) begin
      smap_reg[smap_wr_stream] <= smap_wr_slot;
    end
  end

  assign wq_osb  = {1'b0, smap_reg[wq_stream]};
  assign adm_osb = smap_reg[adm_stream];

  // replacement units of failed groups
  wire [RETRY_W-1:0] rt_head;
  wire               rt_push_ready;

  bft_fifo #(
      .WIDTH(RETRY_W),
      .DEPTH(RETRY_DEPTH)
  ) u_retry_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(retry_valid),
      .s_ready(rt_push_ready),
      .s_data (retry_data),
      .m_valid(rt_valid),
      .m_ready(rt_pop),
      .m_data (rt_head),
      .count  (rt_count)
  );

  assign rt_osb  = rt_head[RETRY_W-1-:`BFT_OSB_W];
  assign rt_slot = rt_head[RETRY_W-1-`BFT_OSB_W-:`BFT_SLOT_W];
  assign rt_gmi  = rt_head[`BFT_HANDLE_W+:`BFT_GMI_W];
  assign rt_ref  = rt_head[`BFT_HANDLE_W-1:0];

  // the caller keeps room in the retry queue before it starts a status
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, wq_count, gq_count, jq_count, rt_push_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
