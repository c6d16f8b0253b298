// Map-delta journal: record collection, journal units, FLUSH durability, checkpoint start, REPLAY
//
// Records from the map results and the side sources are packed into 4 KiB
// units in a DDR ring and handed to bft_alloc for the map/journal stream. A
// unit leaves the ring when its stream position is durable, which is what
// jrnl_durable_count reports. REPLAY formats for now, and a CHECKPOINT only
// appends and forces its round-start record.
`include "bft_defs.vh"

module bft_jrnl (
    input wire clk,
    input wire rst_n,

    // registers
    input wire [ 6:0] reg_geom_dies,
    input wire [ 2:0] reg_geom_planes,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] reg_l2p_base,
    input wire [27:0] reg_jrnl_base,
    input wire [27:0] reg_ckpt_base,
    input wire [23:0] reg_ckpt_length,
    input wire [30:0] reg_user_capacity,

    // map results
    input  wire                        mres_valid,
    input  wire [      `BFT_MCL_W-1:0] mres_client,
    input  wire [      `BFT_MOP_W-1:0] mres_op,
    input  wire [      `BFT_GMI_W-1:0] mres_gmi,
    input  wire [      `BFT_PUA_W-1:0] mres_old,
    input  wire [      `BFT_PUA_W-1:0] mres_new,
    input  wire                        mres_ok,
    input  wire [     `BFT_MCTX_W-1:0] mres_ctx,
    input  wire [      `BFT_ROW_W-1:0] mres_row,
    input  wire [`BFT_ROW_ENTRIES-1:0] mres_row_mask,
    input  wire                        mres_last,
    output wire                        jrnl_mres_ready,

    // side records
    input  wire                  cfgrec_valid,
    output wire                  cfgrec_ready,
    input  wire [`BFT_REC_W-1:0] cfgrec_data,
    input  wire                  arec_valid,
    output wire                  arec_ready,
    input  wire [`BFT_REC_W-1:0] arec_data,
    input  wire                  srec_valid,
    output wire                  srec_ready,
    input  wire [`BFT_REC_W-1:0] srec_data,

    // flush
    input  wire        jforce_host,
    output wire [31:0] jrnl_append_count,
    output wire [31:0] jrnl_durable_count,

    // map operations
    output wire                   jrnl_map_valid,
    input  wire                   jrnl_map_ready,
    output wire [ `BFT_MOP_W-1:0] jrnl_map_op,
    output wire [ `BFT_GMI_W-1:0] jrnl_map_gmi,
    output wire [ `BFT_PUA_W-1:0] jrnl_map_value,
    output wire [ `BFT_PUA_W-1:0] jrnl_map_expect,
    output wire [`BFT_MCTX_W-1:0] jrnl_map_ctx,

    // map/journal stream
    output wire                     jal_valid,
    input  wire                     jal_ready,
    output wire [`BFT_HANDLE_W-1:0] jal_ref,
    output wire [              7:0] jal_id,
    output wire                     jal_urgent,
    output wire                     mj_urgent,
    input  wire                     jpos_valid,
    input  wire [              7:0] jpos_id,
    input  wire [             31:0] jpos_pos,
    input  wire [   `BFT_PUA_W-1:0] jpos_pua,
    input  wire [             31:0] mj_durable_pos,

    // root block operations
    output wire                     jop_valid,
    input  wire                     jop_ready,
    output wire [              3:0] jop_kind,
    output wire [   `BFT_PUA_W-1:0] jop_pua,
    output wire [  `BFT_PLANES-1:0] jop_pmask,
    output wire [`BFT_HANDLE_W-1:0] jop_ref,
    output wire [  `BFT_OPID_W-1:0] jop_opid,
    output wire                     jop_urgent,
    input  wire                     jst_valid,
    output wire                     jst_ready,
    input  wire [  `BFT_OPID_W-1:0] jst_opid,
    input  wire [              3:0] jst_status,

    // config unit
    input  wire        rpl_req_valid,
    output wire        rpl_req_ready,
    output wire        rpl_done_valid,
    output wire [ 3:0] rpl_done_status,
    input  wire        ckpt_req_valid,
    output wire        ckpt_req_ready,
    output wire        ckpt_start_valid,
    output wire [31:0] ckpt_start_count,
    output wire        ckpt_root_valid,
    output wire [31:0] ckpt_root_info,

    // superblock table format
    output wire fmt_start,
    input  wire fmt_done,

    // DDR
    output wire                       m_ddr_ar_valid,
    input  wire                       m_ddr_ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_ar_len,
    input  wire                       m_ddr_r_valid,
    output wire                       m_ddr_r_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] m_ddr_r_data,
    input  wire                       m_ddr_r_last,
    input  wire                       m_ddr_r_err,
    output wire                       m_ddr_aw_valid,
    input  wire                       m_ddr_aw_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                       m_ddr_w_valid,
    input  wire                       m_ddr_w_ready,
    output wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                       m_ddr_w_last,
    input  wire                       m_ddr_b_valid,
    output wire                       m_ddr_b_ready,
    input  wire                       m_ddr_b_err,

    output wire [`BFT_JRNL_EVT_W-1:0] jrnl_events
);

  localparam RING_W = 6;

  // -------------------------------------------------------------------------
  // Interconnect
  // -------------------------------------------------------------------------
  wire                       replay_busy;
  wire                       jreset;
  wire                       collect_idle;
  wire                       ring_free;
  wire                       ring_idle;
  wire                       ckpt_busy;

  wire                       ckrec_valid;
  wire                       ckrec_ready;
  wire [     `BFT_REC_W-1:0] ckrec_data;

  wire                       close_valid;
  wire [         RING_W-1:0] close_slot;
  wire [                9:0] close_count;
  wire                       close_forced;
  wire [               11:0] close_burst;
  wire                       urgent_last;
  wire [               11:0] burst_done_count;
  wire                       record_pulse;
  wire [         RING_W-1:0] open_slot;
  wire                       take_cfg;
  wire                       take_any;
  wire [           RING_W:0] in_use;
  wire [         RING_W-1:0] tail_slot;
  wire [         RING_W-1:0] issue_slot;
  wire [           RING_W:0] issued_in_use;

  wire                       col_aw_valid;
  wire                       col_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] col_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] col_aw_len;
  wire                       col_w_valid;
  wire                       col_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] col_w_data;
  wire [`BFT_DDR_STRB_W-1:0] col_w_strb;
  wire                       col_w_last;
  wire                       col_b_valid;
  wire                       col_b_ready;

  wire                       rpl_aw_valid;
  wire                       rpl_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] rpl_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] rpl_aw_len;
  wire                       rpl_w_valid;
  wire                       rpl_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] rpl_w_data;
  wire [`BFT_DDR_STRB_W-1:0] rpl_w_strb;
  wire                       rpl_w_last;
  wire                       rpl_b_valid;

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------
  bft_jrnl_collect #(
      .RING_W(RING_W)
  ) u_collect (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_jrnl_base   (reg_jrnl_base),
      .mres_valid      (mres_valid),
      .mres_client     (mres_client),
      .mres_op         (mres_op),
      .mres_gmi        (mres_gmi),
      .mres_new        (mres_new),
      .mres_ok         (mres_ok),
      .mres_last       (mres_last),
      .mres_ready      (jrnl_mres_ready),
      .cfgrec_valid    (cfgrec_valid),
      .cfgrec_ready    (cfgrec_ready),
      .cfgrec_data     (cfgrec_data),
      .ckrec_valid     (ckrec_valid),
      .ckrec_ready     (ckrec_ready),
      .ckrec_data      (ckrec_data),
      .arec_valid      (arec_valid),
      .arec_ready      (arec_ready),
      .arec_data       (arec_data),
      .srec_valid      (srec_valid),
      .srec_ready      (srec_ready),
      .srec_data       (srec_data),
      .discard         (replay_busy),
      .force_host      (jforce_host),
      .ring_free       (ring_free),
      .jreset          (jreset),
      .close_valid     (close_valid),
      .close_slot      (close_slot),
      .close_count     (close_count),
      .close_forced    (close_forced),
      .close_burst     (close_burst),
      .urgent_last     (urgent_last),
      .burst_done_count(burst_done_count),
      .append_count    (jrnl_append_count),
      .record_pulse    (record_pulse),
      .idle            (collect_idle),
      .open_slot       (open_slot),
      .take_cfg_out    (take_cfg),
      .take_any_out    (take_any),
      .m_ddr_aw_valid  (col_aw_valid),
      .m_ddr_aw_ready  (col_aw_ready),
      .m_ddr_aw_addr   (col_aw_addr),
      .m_ddr_aw_len    (col_aw_len),
      .m_ddr_w_valid   (col_w_valid),
      .m_ddr_w_ready   (col_w_ready),
      .m_ddr_w_data    (col_w_data),
      .m_ddr_w_strb    (col_w_strb),
      .m_ddr_w_last    (col_w_last),
      .m_ddr_b_valid   (col_b_valid),
      .m_ddr_b_ready   (col_b_ready)
  );

  bft_jrnl_units #(
      .RING_W(RING_W)
  ) u_units (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_jrnl_base   (reg_jrnl_base),
      .jreset          (jreset),
      .close_valid     (close_valid),
      .close_slot      (close_slot),
      .close_count     (close_count),
      .close_forced    (close_forced),
      .close_burst     (close_burst),
      .urgent_last     (urgent_last),
      .burst_done_count(burst_done_count),
      .ring_free       (ring_free),
      .ring_idle       (ring_idle),
      .jal_valid       (jal_valid),
      .jal_ready       (jal_ready),
      .jal_ref         (jal_ref),
      .jal_id          (jal_id),
      .jal_urgent      (jal_urgent),
      .mj_urgent       (mj_urgent),
      .jpos_valid      (jpos_valid),
      .jpos_id         (jpos_id),
      .jpos_pos        (jpos_pos),
      .mj_durable_pos  (mj_durable_pos),
      .durable_count   (jrnl_durable_count),
      .in_use          (in_use),
      .tail_slot       (tail_slot),
      .issue_slot      (issue_slot),
      .issued_in_use   (issued_in_use)
  );

  bft_jrnl_replay u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_l2p_base     (reg_l2p_base),
      .reg_user_capacity(reg_user_capacity),
      .rpl_req_valid    (rpl_req_valid),
      .rpl_req_ready    (rpl_req_ready),
      .rpl_done_valid   (rpl_done_valid),
      .rpl_done_status  (rpl_done_status),
      .journal_idle     (collect_idle && ring_idle && !ckpt_busy && !cfgrec_valid),
      .busy             (replay_busy),
      .jreset           (jreset),
      .fmt_start        (fmt_start),
      .fmt_done         (fmt_done),
      .map_valid        (jrnl_map_valid),
      .map_ready        (jrnl_map_ready),
      .map_op           (jrnl_map_op),
      .map_gmi          (jrnl_map_gmi),
      .map_value        (jrnl_map_value),
      .map_expect       (jrnl_map_expect),
      .map_ctx          (jrnl_map_ctx),
      .mres_valid       (mres_valid),
      .mres_client      (mres_client),
      .mres_op          (mres_op),
      .m_ddr_aw_valid   (rpl_aw_valid),
      .m_ddr_aw_ready   (rpl_aw_ready),
      .m_ddr_aw_addr    (rpl_aw_addr),
      .m_ddr_aw_len     (rpl_aw_len),
      .m_ddr_w_valid    (rpl_w_valid),
      .m_ddr_w_ready    (rpl_w_ready),
      .m_ddr_w_data     (rpl_w_data),
      .m_ddr_w_strb     (rpl_w_strb),
      .m_ddr_w_last     (rpl_w_last),
      .m_ddr_b_valid    (rpl_b_valid)
  );

  bft_jrnl_ckpt u_ckpt (
      .clk             (clk),
      .rst_n           (rst_n),
      .blocked         (replay_busy),
      .ckpt_req_valid  (ckpt_req_valid),
      .ckpt_req_ready  (ckpt_req_ready),
      .ckpt_start_valid(ckpt_start_valid),
      .ckpt_start_count(ckpt_start_count),
      .ckpt_root_valid (ckpt_root_valid),
      .ckpt_root_info  (ckpt_root_info),
      .ckrec_valid     (ckrec_valid),
      .ckrec_ready     (ckrec_ready),
      .ckrec_data      (ckrec_data),
      .append_count    (jrnl_append_count),
      .durable_count   (jrnl_durable_count),
      .busy            (ckpt_busy)
  );

  // -------------------------------------------------------------------------
  // DDR port: the format owns the writes while REPLAY runs, and REPLAY
  // starts only with no journal write outstanding
  // -------------------------------------------------------------------------
  assign m_ddr_aw_valid = replay_busy ? rpl_aw_valid : col_aw_valid;
  assign m_ddr_aw_addr  = replay_busy ? rpl_aw_addr : col_aw_addr;
  assign m_ddr_aw_len   = replay_busy ? rpl_aw_len : col_aw_len;
  assign m_ddr_w_valid  = replay_busy ? rpl_w_valid : col_w_valid;
  assign m_ddr_w_data   = replay_busy ? rpl_w_data : col_w_data;
  assign m_ddr_w_strb   = replay_busy ? rpl_w_strb : col_w_strb;
  assign m_ddr_w_last   = replay_busy ? rpl_w_last : col_w_last;
  assign m_ddr_b_ready  = col_b_ready;
  assign col_aw_ready   = !replay_busy && m_ddr_aw_ready;
  assign col_w_ready    = !replay_busy && m_ddr_w_ready;
  assign col_b_valid    = !replay_busy && m_ddr_b_valid;
  assign rpl_aw_ready   = replay_busy && m_ddr_aw_ready;
  assign rpl_w_ready    = replay_busy && m_ddr_w_ready;
  assign rpl_b_valid    = replay_busy && m_ddr_b_valid;

  // reads are for the root and the rebuild, which are not built
  assign m_ddr_ar_valid = 1'b0;
  assign m_ddr_ar_addr  = {`BFT_DDR_ADDR_W{1'b0}};
  assign m_ddr_ar_len   = {`BFT_DDR_LEN_W{1'b0}};
  assign m_ddr_r_ready  = rst_n;

  // root programs and erases are not built
  assign jop_valid  = 1'b0;
  assign jop_kind   = 4'd0;
  assign jop_pua    = {`BFT_PUA_W{1'b0}};
  assign jop_pmask  = {`BFT_PLANES{1'b0}};
  assign jop_ref    = {`BFT_HANDLE_W{1'b0}};
  assign jop_opid   = {`BFT_OPID_W{1'b0}};
  assign jop_urgent = 1'b0;
  assign jst_ready  = rst_n;

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  reg [`BFT_JRNL_EVT_W-1:0] events_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`BFT_JRNL_EVT_W{1'b0}};
    end else begin
      events_reg                       <= {`BFT_JRNL_EVT_W{1'b0}};
      events_reg[`BFT_JEV_UNIT]        <= close_valid;
      events_reg[`BFT_JEV_RECORD]      <= record_pulse;
      events_reg[`BFT_JEV_REPLAY_DONE] <= rpl_done_valid;
    end
  end

  assign jrnl_events = events_reg;

  // Inputs and status not used until the checkpoint round and the rebuild
  // from a root are built.
  wire unused_inputs = &{1'b0, reg_geom_dies, reg_geom_planes, reg_geom_pages, reg_ckpt_base,
                        reg_ckpt_length, mres_old, mres_ctx, mres_row, mres_row_mask, jpos_pua,
                        jop_ready, jst_valid, jst_opid, jst_status, m_ddr_ar_ready, m_ddr_r_valid,
                        m_ddr_r_data, m_ddr_r_last, m_ddr_r_err, m_ddr_b_err, open_slot, take_cfg,
                        take_any, in_use, tail_slot, issue_slot, issued_in_use};

endmodule
