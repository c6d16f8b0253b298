`include "bft_defs.vh"

module miter (
  input wire clk,
  input wire rst_n,
  input wire s_cfg_valid,
  input wire [`BFT_CFGD_W-1:0] s_cfg_data,
  input wire [      30:0] reg_user_capacity,
  input wire xlat_valid,
  input wire xlat_bank,
  input wire [ `BFT_NS_W-1:0] xlat_ns,
  input wire [`BFT_LBA_W-1:0] xlat_lba_first,
  input wire [`BFT_LBA_W-1:0] xlat_lba_last,
  input wire cfgrec_ready,
  input wire [     31:0] jrnl_append_count,
  input wire [     31:0] jrnl_durable_count,
  input wire cfgc_ready,
  input wire rpl_req_ready,
  input wire rpl_done_valid,
  input wire [ 3:0] rpl_done_status,
  input wire ckpt_req_ready,
  input wire ckpt_start_valid,
  input wire [31:0] ckpt_start_count,
  input wire ckpt_root_valid,
  input wire [31:0] ckpt_root_info,
  input wire mapc_fatal,
  input wire xfill_ready,
  input wire xfill_done,
  input wire csnap_valid,
  input wire [11:0] csnap_addr
);

  wire  gold_s_cfg_ready;
  wire  gate_s_cfg_ready;
  wire [`BFT_EPOCH_W-1:0] gold_cfg_epoch;
  wire [`BFT_EPOCH_W-1:0] gate_cfg_epoch;
  wire  gold_cfg_bank;
  wire  gate_cfg_bank;
  wire  gold_cfg_io_enable;
  wire  gate_cfg_io_enable;
  wire  gold_xlat_rsp_valid;
  wire  gate_xlat_rsp_valid;
  wire [           3:0] gold_xlat_rsp_status;
  wire [           3:0] gate_xlat_rsp_status;
  wire [`BFT_GMI_W-1:0] gold_xlat_rsp_gmi_first;
  wire [`BFT_GMI_W-1:0] gate_xlat_rsp_gmi_first;
  wire [`BFT_GMI_W-1:0] gold_xlat_rsp_gmi_last;
  wire [`BFT_GMI_W-1:0] gate_xlat_rsp_gmi_last;
  wire  gold_cfgrec_valid;
  wire  gate_cfgrec_valid;
  wire [`BFT_REC_W-1:0] gold_cfgrec_data;
  wire [`BFT_REC_W-1:0] gate_cfgrec_data;
  wire  gold_cfgc_valid;
  wire  gate_cfgc_valid;
  wire [`BFT_CFGC_W-1:0] gold_cfgc_data;
  wire [`BFT_CFGC_W-1:0] gate_cfgc_data;
  wire  gold_smap_wr_valid;
  wire  gate_smap_wr_valid;
  wire [`BFT_STREAM_W-1:0] gold_smap_wr_stream;
  wire [`BFT_STREAM_W-1:0] gate_smap_wr_stream;
  wire [              1:0] gold_smap_wr_slot;
  wire [              1:0] gate_smap_wr_slot;
  wire  gold_rpl_req_valid;
  wire  gate_rpl_req_valid;
  wire  gold_ckpt_req_valid;
  wire  gate_ckpt_req_valid;
  wire  gold_xfill_valid;
  wire  gate_xfill_valid;
  wire [`BFT_EXTENT_W-1:0] gold_xfill_extent;
  wire [`BFT_EXTENT_W-1:0] gate_xfill_extent;
  wire [             10:0] gold_xfill_first;
  wire [             10:0] gate_xfill_first;
  wire [             10:0] gold_xfill_end;
  wire [             10:0] gate_xfill_end;
  wire  gold_csnap_done;
  wire  gate_csnap_done;
  wire [63:0] gold_csnap_data;
  wire [63:0] gate_csnap_data;

  bft_cfg gold (
      .clk(clk),
      .rst_n(rst_n),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(gold_s_cfg_ready),
      .s_cfg_data(s_cfg_data),
      .reg_user_capacity(reg_user_capacity),
      .cfg_epoch(gold_cfg_epoch),
      .cfg_bank(gold_cfg_bank),
      .cfg_io_enable(gold_cfg_io_enable),
      .xlat_valid(xlat_valid),
      .xlat_bank(xlat_bank),
      .xlat_ns(xlat_ns),
      .xlat_lba_first(xlat_lba_first),
      .xlat_lba_last(xlat_lba_last),
      .xlat_rsp_valid(gold_xlat_rsp_valid),
      .xlat_rsp_status(gold_xlat_rsp_status),
      .xlat_rsp_gmi_first(gold_xlat_rsp_gmi_first),
      .xlat_rsp_gmi_last(gold_xlat_rsp_gmi_last),
      .cfgrec_valid(gold_cfgrec_valid),
      .cfgrec_ready(cfgrec_ready),
      .cfgrec_data(gold_cfgrec_data),
      .jrnl_append_count(jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .cfgc_valid(gold_cfgc_valid),
      .cfgc_ready(cfgc_ready),
      .cfgc_data(gold_cfgc_data),
      .smap_wr_valid(gold_smap_wr_valid),
      .smap_wr_stream(gold_smap_wr_stream),
      .smap_wr_slot(gold_smap_wr_slot),
      .rpl_req_valid(gold_rpl_req_valid),
      .rpl_req_ready(rpl_req_ready),
      .rpl_done_valid(rpl_done_valid),
      .rpl_done_status(rpl_done_status),
      .ckpt_req_valid(gold_ckpt_req_valid),
      .ckpt_req_ready(ckpt_req_ready),
      .ckpt_start_valid(ckpt_start_valid),
      .ckpt_start_count(ckpt_start_count),
      .ckpt_root_valid(ckpt_root_valid),
      .ckpt_root_info(ckpt_root_info),
      .mapc_fatal(mapc_fatal),
      .xfill_valid(gold_xfill_valid),
      .xfill_ready(xfill_ready),
      .xfill_extent(gold_xfill_extent),
      .xfill_first(gold_xfill_first),
      .xfill_end(gold_xfill_end),
      .xfill_done(xfill_done),
      .csnap_valid(csnap_valid),
      .csnap_addr(csnap_addr),
      .csnap_done(gold_csnap_done),
      .csnap_data(gold_csnap_data)
  );

  bft_cfg_mutant gate (
      .clk(clk),
      .rst_n(rst_n),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(gate_s_cfg_ready),
      .s_cfg_data(s_cfg_data),
      .reg_user_capacity(reg_user_capacity),
      .cfg_epoch(gate_cfg_epoch),
      .cfg_bank(gate_cfg_bank),
      .cfg_io_enable(gate_cfg_io_enable),
      .xlat_valid(xlat_valid),
      .xlat_bank(xlat_bank),
      .xlat_ns(xlat_ns),
      .xlat_lba_first(xlat_lba_first),
      .xlat_lba_last(xlat_lba_last),
      .xlat_rsp_valid(gate_xlat_rsp_valid),
      .xlat_rsp_status(gate_xlat_rsp_status),
      .xlat_rsp_gmi_first(gate_xlat_rsp_gmi_first),
      .xlat_rsp_gmi_last(gate_xlat_rsp_gmi_last),
      .cfgrec_valid(gate_cfgrec_valid),
      .cfgrec_ready(cfgrec_ready),
      .cfgrec_data(gate_cfgrec_data),
      .jrnl_append_count(jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .cfgc_valid(gate_cfgc_valid),
      .cfgc_ready(cfgc_ready),
      .cfgc_data(gate_cfgc_data),
      .smap_wr_valid(gate_smap_wr_valid),
      .smap_wr_stream(gate_smap_wr_stream),
      .smap_wr_slot(gate_smap_wr_slot),
      .rpl_req_valid(gate_rpl_req_valid),
      .rpl_req_ready(rpl_req_ready),
      .rpl_done_valid(rpl_done_valid),
      .rpl_done_status(rpl_done_status),
      .ckpt_req_valid(gate_ckpt_req_valid),
      .ckpt_req_ready(ckpt_req_ready),
      .ckpt_start_valid(ckpt_start_valid),
      .ckpt_start_count(ckpt_start_count),
      .ckpt_root_valid(ckpt_root_valid),
      .ckpt_root_info(ckpt_root_info),
      .mapc_fatal(mapc_fatal),
      .xfill_valid(gate_xfill_valid),
      .xfill_ready(xfill_ready),
      .xfill_extent(gate_xfill_extent),
      .xfill_first(gate_xfill_first),
      .xfill_end(gate_xfill_end),
      .xfill_done(xfill_done),
      .csnap_valid(csnap_valid),
      .csnap_addr(csnap_addr),
      .csnap_done(gate_csnap_done),
      .csnap_data(gate_csnap_data)
  );

  // both copies leave the same reset
  reg reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  always @(*) if (!reset_seen) assume (!rst_n);

  wire same = gold_s_cfg_ready == gate_s_cfg_ready &&
      gold_cfg_epoch == gate_cfg_epoch &&
      gold_cfg_bank == gate_cfg_bank &&
      gold_cfg_io_enable == gate_cfg_io_enable &&
      gold_xlat_rsp_valid == gate_xlat_rsp_valid &&
      gold_xlat_rsp_status == gate_xlat_rsp_status &&
      gold_xlat_rsp_gmi_first == gate_xlat_rsp_gmi_first &&
      gold_xlat_rsp_gmi_last == gate_xlat_rsp_gmi_last &&
      gold_cfgrec_valid == gate_cfgrec_valid &&
      gold_cfgrec_data == gate_cfgrec_data &&
      gold_cfgc_valid == gate_cfgc_valid &&
      gold_cfgc_data == gate_cfgc_data &&
      gold_smap_wr_valid == gate_smap_wr_valid &&
      gold_smap_wr_stream == gate_smap_wr_stream &&
      gold_smap_wr_slot == gate_smap_wr_slot &&
      gold_rpl_req_valid == gate_rpl_req_valid &&
      gold_ckpt_req_valid == gate_ckpt_req_valid &&
      gold_xfill_valid == gate_xfill_valid &&
      gold_xfill_extent == gate_xfill_extent &&
      gold_xfill_first == gate_xfill_first &&
      gold_xfill_end == gate_xfill_end &&
      gold_csnap_done == gate_csnap_done &&
      gold_csnap_data == gate_csnap_data;

  always @(*) if (reset_seen) assert (same);

endmodule
