// Host front end. Commands are accepted one a cycle, checked and given a tag
// table entry at decode, translated by bft_cfg, ordered by the granule
// tracker, the active-trim table and the flush filters, and issued per unit to
// bft_mapc from a read and a write queue. Results, read status and TRIM and
// FLUSH completions merge into completion records on m_cpl. A read fence
// reports when every NAND read translated before it has moved on hrd.
`include "bft_defs.vh"
`include "bft_cmd_in_defs.vh"

module bft_cmd_in (
    input  wire                      clk,
    input  wire                      rst_n,
    // host commands
    input  wire                      s_cmd_valid,
    output wire                      s_cmd_ready,
    input  wire [    `BFT_CMD_W-1:0] s_cmd_data,
    // completions
    output wire                      m_cpl_valid,
    input  wire                      m_cpl_ready,
    output wire [    `BFT_CPL_W-1:0] m_cpl_data,
    // configuration
    // the epoch is carried as the bank select captured at acceptance
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `BFT_EPOCH_W-1:0] cfg_epoch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      cfg_bank,
    input  wire                      cfg_io_enable,
    input  wire                      cfg_write_protect,
    input  wire                      mapc_fatal,
    // translation
    output wire                      xlat_valid,
    output wire                      xlat_bank,
    output wire                      xlat_old_wait,
    output wire [     `BFT_NS_W-1:0] xlat_ns,
    output wire [    `BFT_LBA_W-1:0] xlat_lba_first,
    output wire [    `BFT_LBA_W-1:0] xlat_lba_last,
    input  wire                      xlat_rsp_valid,
    input  wire [               3:0] xlat_rsp_status,
    input  wire [    `BFT_GMI_W-1:0] xlat_rsp_gmi_first,
    input  wire [    `BFT_GMI_W-1:0] xlat_rsp_gmi_last,
    // map operations
    output wire                      host_map_valid,
    input  wire                      host_map_ready,
    output wire [    `BFT_MOP_W-1:0] host_map_op,
    output wire [    `BFT_GMI_W-1:0] host_map_gmi,
    output wire [    `BFT_PUA_W-1:0] host_map_value,
    output wire [    `BFT_PUA_W-1:0] host_map_expect,
    output wire [   `BFT_MCTX_W-1:0] host_map_ctx,
    input  wire                      mres_valid,
    input  wire [    `BFT_MCL_W-1:0] mres_client,
    input  wire [    `BFT_MOP_W-1:0] mres_op,
    // results are matched by context, and a WBUF CAS releases its buffer whatever its outcome
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `BFT_GMI_W-1:0] mres_gmi,
    input  wire [    `BFT_PUA_W-1:0] mres_old,
    input  wire [    `BFT_PUA_W-1:0] mres_new,
    input  wire                      mres_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `BFT_MCTX_W-1:0] mres_ctx,
    output wire                      cmd_mres_ready,
    // write buffer
    input  wire                      wslot_valid,
    output wire                      wslot_ready,
    input  wire [   `BFT_SLOT_W-1:0] wslot_id,
    output wire                      wsinit_valid,
    output wire [   `BFT_SLOT_W-1:0] wsinit_slot,
    output wire [    `BFT_GMI_W-1:0] wsinit_gmi,
    output wire [ `BFT_HANDLE_W-1:0] wsinit_handle,
    output wire [    `BFT_GEN_W-1:0] wsinit_gen,
    output wire [ `BFT_STREAM_W-1:0] wsinit_stream,
    output wire                      whrd_valid,
    output wire [   `BFT_SLOT_W-1:0] whrd_slot,
    input  wire [ `BFT_HANDLE_W-1:0] whrd_handle,
    input  wire [     `BFT_GENS-1:0] wbuf_gen_busy,
    input  wire                      pace_allow,
    output wire                      pace_wait,
    // host reads
    output wire                      hrd_valid,
    input  wire                      hrd_ready,
    output wire [    `BFT_PUA_W-1:0] hrd_pua,
    output wire [   `BFT_OPID_W-1:0] hrd_opid,
    output wire [ `BFT_HANDLE_W-1:0] hrd_handle,
    input  wire [     `BFT_DIES-1:0] hrd_space,
    input  wire                      hrst_valid,
    output wire                      hrst_ready,
    input  wire [   `BFT_OPID_W-1:0] hrst_opid,
    input  wire [               3:0] hrst_status,
    // trims
    output wire                      trq_valid,
    input  wire                      trq_ready,
    output wire [`BFT_TRIM_ID_W-1:0] trq_id,
    output wire [    `BFT_GMI_W-1:0] trq_gmi,
    output wire [              16:0] trq_count,
    input  wire                      trdone_valid,
    input  wire [`BFT_TRIM_ID_W-1:0] trdone_id,
    // flush
    output wire                      flush_pad,
    output wire                      jforce_host,
    input  wire [              31:0] jrnl_append_count,
    input  wire [              31:0] jrnl_durable_count,
    // read fence
    input  wire                      rfence_req,
    output wire                      rfence_done,
    // counters
    output wire [`BFT_CMD_EVT_W-1:0] cmd_events
);

  localparam QA_W = 3;

  // -------------------------------------------------------------------------
  // Table initialisation after reset
  // -------------------------------------------------------------------------
  reg                  init_active_reg;
  reg [`BFT_TAG_W-1:0] init_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_index_reg  <= {`BFT_TAG_W{1'b0}};
    end else if (init_active_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == {`BFT_TAG_W{1'b1}}) init_active_reg <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Internal connections
  // -------------------------------------------------------------------------
  wire [    `BFT_GEN_W-1:0] cur_gen;
  wire                      gen_free;
  wire [     `BFT_GENS-1:0] gen_pend;
  wire                      flush_done_valid;
  wire [    `BFT_TAG_W-1:0] flush_done_tag;
  wire                      flush_done_ready;
  wire                      fdone_valid;
  wire [    `BFT_GEN_W-1:0] fdone_gen;
  wire                      flush_jforce;

  wire                      trim_alloc_ok;
  wire [`BFT_TRIM_ID_W-1:0] trim_alloc_id0;
  wire [`BFT_TRIM_ID_W-1:0] trim_alloc_id1;
  wire                      rel0_valid;
  wire [`BFT_TRIM_ID_W-1:0] rel0_id;
  wire                      rel1_valid;
  wire [`BFT_TRIM_ID_W-1:0] rel1_id;
  wire                      arm_valid;
  wire                      arm_split;
  wire [`BFT_TRIM_ID_W-1:0] arm_id0;
  wire [`BFT_TRIM_ID_W-1:0] arm_id1;
  wire [    `BFT_GMI_W-1:0] arm_lo0;
  wire [    `BFT_GMI_W-1:0] arm_hi0;
  wire [              16:0] arm_count0;
  wire [    `BFT_GMI_W-1:0] arm_lo1;
  wire [    `BFT_GMI_W-1:0] arm_hi1;
  wire [              16:0] arm_count1;
  wire [     `BFT_GENS-1:0] arm_flush_wait;
  wire                      chk_split;
  wire [    `BFT_GMI_W-1:0] chk_lo0;
  wire [    `BFT_GMI_W-1:0] chk_hi0;
  wire [    `BFT_GMI_W-1:0] chk_lo1;
  wire [    `BFT_GMI_W-1:0] chk_hi1;
  wire [    `BFT_TRIMS-1:0] trim_overlap;
  wire                      trim_done_valid;
  wire [    `BFT_TAG_W-1:0] trim_done_tag;
  wire [    `BFT_GEN_W-1:0] trim_done_gen;
  wire                      trim_done_ready;

  wire                      err_valid;
  wire [ `BFT_CIN_EV_W-1:0] err_event;
  wire                      err_read;
  wire                      err_write;
  wire [               3:0] errq_count;
  wire                      rq_push;
  wire [ `BFT_CIN_RQ_W-1:0] rq_push_data;
  wire                      wq_push;
  wire [ `BFT_CIN_WQ_W-1:0] wq_push_data;
  wire [               1:0] q_dep_valid;
  wire [    `BFT_TAG_W-1:0] q_dep_tag0;
  wire [    `BFT_TAG_W-1:0] q_dep_tag1;
  wire [    `BFT_TRIMS-1:0] q_trim_wait;
  wire [     `BFT_GENS-1:0] q_flush_wait;

  wire                      rq_valid;
  wire                      rq_clear;
  wire [ `BFT_CIN_RQ_W-1:0] rq_data;
  wire                      rq_pop;
  wire [            QA_W:0] rq_count;
  wire                      wq_valid;
  wire                      wq_clear;
  wire [ `BFT_CIN_WQ_W-1:0] wq_data;
  wire                      wq_pop;
  wire [            QA_W:0] wq_count;

  wire                      fin_valid;
  wire [    `BFT_TAG_W-1:0] fin_tag;
  wire                      fin_read;
  wire                      fin_write;
  wire                      pf_valid;
  wire [  `BFT_RPOOL_W-1:0] pf_index;
  wire                      pf_pop;
  wire                      pinfo_wr_valid;
  wire [  `BFT_RPOOL_W-1:0] pinfo_wr_index;
  wire [    `BFT_TAG_W-1:0] pinfo_wr_tag;
  wire [               7:0] pinfo_wr_unit;
  wire [ `BFT_HANDLE_W-1:0] pinfo_wr_handle;

  wire                      res_valid;
  wire [ `BFT_CIN_EV_W-1:0] res_data;
  wire                      res_ready;
  wire                      hst_valid;
  wire [ `BFT_CIN_EV_W-1:0] hst_data;
  wire                      hst_ready;

  wire                      infl_clr_valid;
  wire [    `BFT_TAG_W-1:0] infl_clr_tag;
  wire                      wdec_valid;
  wire [    `BFT_GEN_W-1:0] wdec_gen;
  wire                      tdec_valid;
  wire [    `BFT_GEN_W-1:0] tdec_gen;
  wire                      ev_unit_read;
  wire                      ev_unit_written;
  wire                      ev_error;
  wire                      ev_dup;

  // -------------------------------------------------------------------------
  // Stage A: acceptance register
  // -------------------------------------------------------------------------
  reg                       a_valid_reg;
  // reserved descriptor bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [    `BFT_CMD_W-1:0] a_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                       a_bank_reg;
  wire                      d_advance;

  // A READ or WRITE is taken only while its queue has room behind every command of its kind
  // already past A, so one that waits for pacing or for an older command waits on s_cmd. In A
  // it would keep the old bank after a flip and hold up the bank copy, and with it the next
  // commit.
  reg write_room_reg;
  reg read_room_reg;
  wire s_cmd_write = (s_cmd_data[`BFT_CMD_OPC] == `BFT_OPC_WRITE);
  wire s_cmd_read = (s_cmd_data[`BFT_CMD_OPC] == `BFT_OPC_READ);
  assign s_cmd_ready = rst_n && !init_active_reg && cfg_io_enable && (!a_valid_reg || d_advance) &&
                       (!s_cmd_write || write_room_reg) && (!s_cmd_read || read_room_reg);
  wire cmd_fire = s_cmd_valid && s_cmd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else if (cmd_fire) begin
      a_valid_reg <= 1'b1;
    end else if (d_advance) begin
      a_valid_reg <= 1'b0;
    end
  end

  // the bank select at the handshake is the epoch the command belongs to
  always @(posedge clk) begin
    if (cmd_fire) begin
      a_data_reg <= s_cmd_data;
      a_bank_reg <= cfg_bank;
    end
  end


  // -------------------------------------------------------------------------
  // Stage D: checks, tag table, reservations
  // -------------------------------------------------------------------------
  reg [`BFT_TAGS-1:0] inflight_reg;

  wire [`BFT_OPC_W-1:0] d_opc = a_data_reg[`BFT_CMD_OPC];
  wire [`BFT_TAG_W-1:0] d_tag = a_data_reg[`BFT_CMD_TAG];
  wire [`BFT_LBA_W-1:0] d_lba = a_data_reg[`BFT_CMD_LBA];
  wire [`BFT_CNT_W-1:0] d_cnt = a_data_reg[`BFT_CMD_CNT];
  wire d_read = (d_opc == `BFT_OPC_READ);
  wire d_write = (d_opc == `BFT_OPC_WRITE);
  wire d_trim = (d_opc == `BFT_OPC_TRIM);
  wire d_flush = (d_opc == `BFT_OPC_FLUSH);
  wire d_dup = inflight_reg[d_tag];
  wire d_bad_count = (d_read || d_write) && (d_cnt[`BFT_CNT_W-1:8] != 8'd0);
  wire [3:0] d_status = d_dup ? `BFT_ST_DUP_TAG :
                        mapc_fatal ? `BFT_ST_FATAL :
                        !(d_read || d_write || d_trim || d_flush) ? `BFT_ST_BAD_OPCODE :
                        (cfg_write_protect && (d_write || d_trim)) ? `BFT_ST_WRITE_PROTECT :
                        d_bad_count ? `BFT_ST_BAD_COUNT : `BFT_ST_OK;
  wire d_ok = (d_status == `BFT_ST_OK);
  wire d_flush_ok = d_ok && d_flush;

  reg [QA_W:0] resv_err_reg;
  reg [QA_W:0] resv_read_reg;
  reg [QA_W:0] resv_write_reg;

  wire credit_err = ({1'b0, errq_count} + {1'b0, resv_err_reg} < `BFT_CIN_ERRQ_DEPTH);
  wire credit_read = (rq_count + resv_read_reg < `BFT_CIN_QDEPTH);
  wire credit_write = (wq_count + resv_write_reg < `BFT_CIN_QDEPTH);
  wire d_room = d_flush_ok ? gen_free :
                credit_err && (!d_ok || (d_read && credit_read) || (d_write && credit_write) ||
                               (d_trim && trim_alloc_ok));
  assign d_advance = a_valid_reg && d_room;

  wire d_pipe = d_advance && !d_flush_ok;
  wire d_xlat = d_advance && d_ok && !d_flush;
  wire [`BFT_LBA_W:0] d_lba_sum = {1'b0, d_lba} + {{(`BFT_LBA_W - `BFT_CNT_W + 1) {1'b0}}, d_cnt};

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {`BFT_TAGS{1'b0}};
    end else begin
      if (infl_clr_valid) inflight_reg[infl_clr_tag] <= 1'b0;
      if (d_advance && !d_dup) inflight_reg[d_tag] <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Stage X: translation request
  // -------------------------------------------------------------------------
  reg                      x_valid_reg;
  reg                      xlat_valid_reg;
  reg                      xlat_bank_reg;
  reg [     `BFT_NS_W-1:0] xlat_ns_reg;
  reg [    `BFT_LBA_W-1:0] xlat_lba_first_reg;
  reg [    `BFT_LBA_W-1:0] xlat_lba_last_reg;
  reg [    `BFT_TAG_W-1:0] x_tag_reg;
  reg [    `BFT_OPC_W-1:0] x_opc_reg;
  reg [    `BFT_CNT_W-1:0] x_cnt_reg;
  reg [ `BFT_HANDLE_W-1:0] x_buf_reg;
  reg [ `BFT_STREAM_W-1:0] x_stream_reg;
  reg [    `BFT_GEN_W-1:0] x_gen_reg;
  reg [`BFT_TRIM_ID_W-1:0] x_trim_id0_reg;
  reg [`BFT_TRIM_ID_W-1:0] x_trim_id1_reg;
  reg [               3:0] x_status_reg;
  reg                      x_dup_reg;
  reg                      x_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg    <= 1'b0;
      xlat_valid_reg <= 1'b0;
    end else begin
      x_valid_reg    <= d_pipe;
      xlat_valid_reg <= d_xlat;
    end
  end

  always @(posedge clk) begin
    if (d_advance) begin
      xlat_bank_reg      <= a_bank_reg;
      xlat_ns_reg        <= a_data_reg[`BFT_CMD_NS];
      xlat_lba_first_reg <= d_lba;
      xlat_lba_last_reg  <= d_lba_sum[`BFT_LBA_W-1:0];
      x_tag_reg          <= d_tag;
      x_opc_reg          <= d_opc;
      x_cnt_reg          <= d_cnt;
      x_buf_reg          <= a_data_reg[`BFT_CMD_BUF];
      x_stream_reg       <= a_data_reg[`BFT_CMD_STREAM];
      x_gen_reg          <= cur_gen;
      x_trim_id0_reg     <= trim_alloc_id0;
      x_trim_id1_reg     <= trim_alloc_id1;
      x_status_reg       <= d_status;
      x_dup_reg          <= d_dup;
      x_overflow_reg     <= d_lba_sum[`BFT_LBA_W];
    end
  end

  assign xlat_valid = xlat_valid_reg;
  assign xlat_bank = xlat_bank_reg;

  // an old-bank command not yet past its translation request keeps the old bank
  assign xlat_old_wait = (a_valid_reg && (a_bank_reg != cfg_bank)) ||
                         (xlat_valid_reg && (xlat_bank_reg != cfg_bank));
  assign xlat_ns = xlat_ns_reg;
  assign xlat_lba_first = xlat_lba_first_reg;
  assign xlat_lba_last = xlat_lba_last_reg;

  // -------------------------------------------------------------------------
  // Stage X1: extent crossing and trim piece sizes while bft_cfg answers
  // -------------------------------------------------------------------------
  localparam XS = `BFT_EXTENT_SHIFT;

  wire x_cross = (xlat_lba_first_reg[`BFT_LBA_W-1:XS] != xlat_lba_last_reg[`BFT_LBA_W-1:XS]);
  // a crossing TRIM has at most 65,535 units on either side, so 17 bits hold both pieces
  wire [16:0] x_head_units = 17'd0 - xlat_lba_first_reg[16:0];
  wire [16:0] x_tail_units = {1'b0, xlat_lba_last_reg[15:0]} + 1'b1;
  wire [16:0] x_all_units = {1'b0, x_cnt_reg} + 1'b1;

  reg x1_valid_reg;
  reg [`BFT_TAG_W-1:0] x1_tag_reg;
  reg [`BFT_OPC_W-1:0] x1_opc_reg;
  reg [7:0] x1_last_reg;
  reg [`BFT_HANDLE_W-1:0] x1_buf_reg;
  reg [`BFT_STREAM_W-1:0] x1_stream_reg;
  reg [`BFT_GEN_W-1:0] x1_gen_reg;
  reg [`BFT_TRIM_ID_W-1:0] x1_trim_id0_reg;
  reg [`BFT_TRIM_ID_W-1:0] x1_trim_id1_reg;
  reg [3:0] x1_status_reg;
  reg x1_dup_reg;
  reg x1_overflow_reg;
  reg x1_cross_reg;
  reg [16:0] x1_count0_reg;
  reg [16:0] x1_count1_reg;
  reg r_stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x1_valid_reg <= 1'b0;
      r_stage_reg  <= 1'b0;
    end else begin
      x1_valid_reg <= x_valid_reg;
      r_stage_reg  <= x1_valid_reg;
    end
  end

  always @(posedge clk) begin
    x1_tag_reg      <= x_tag_reg;
    x1_opc_reg      <= x_opc_reg;
    x1_last_reg     <= x_cnt_reg[7:0];
    x1_buf_reg      <= x_buf_reg;
    x1_stream_reg   <= x_stream_reg;
    x1_gen_reg      <= x_gen_reg;
    x1_trim_id0_reg <= x_trim_id0_reg;
    x1_trim_id1_reg <= x_trim_id1_reg;
    x1_status_reg   <= x_status_reg;
    x1_dup_reg      <= x_dup_reg;
    x1_overflow_reg <= x_overflow_reg;
    x1_cross_reg    <= x_cross && !x_overflow_reg;
    x1_count0_reg   <= x_cross ? x_head_units : x_all_units;
    x1_count1_reg   <= x_tail_units;
  end

  // queue room for the next cycle's acceptance, counting the command in A and the one taken now
  wire [QA_W+1:0] write_held = {1'b0, wq_count} + {1'b0, resv_write_reg} +
      {{(QA_W + 1) {1'b0}}, a_valid_reg && d_write} + {{(QA_W + 1) {1'b0}}, cmd_fire && s_cmd_write};
  wire [QA_W+1:0] read_held = {1'b0, rq_count} + {1'b0, resv_read_reg} +
      {{(QA_W + 1) {1'b0}}, a_valid_reg && d_read} + {{(QA_W + 1) {1'b0}}, cmd_fire && s_cmd_read};
  always @(posedge clk) begin
    if (!rst_n) begin
      write_room_reg <= 1'b0;
      read_room_reg  <= 1'b0;
    end else begin
      write_room_reg <= (write_held < `BFT_CIN_QDEPTH);
      read_room_reg  <= (read_held < `BFT_CIN_QDEPTH);
    end
  end

  // queue and error-queue reservations held from decode to the tracker
  always @(posedge clk) begin
    if (!rst_n) begin
      resv_err_reg   <= {(QA_W + 1) {1'b0}};
      resv_read_reg  <= {(QA_W + 1) {1'b0}};
      resv_write_reg <= {(QA_W + 1) {1'b0}};
    end else begin
      resv_err_reg <= resv_err_reg + {{QA_W{1'b0}}, d_pipe} - {{QA_W{1'b0}}, r_stage_reg};
      resv_read_reg <= resv_read_reg + {{QA_W{1'b0}}, d_xlat && d_read} -
                       {{QA_W{1'b0}}, err_read} - {{QA_W{1'b0}}, rq_push};
      resv_write_reg <= resv_write_reg + {{QA_W{1'b0}}, d_xlat && d_write} -
                        {{QA_W{1'b0}}, err_write} - {{QA_W{1'b0}}, wq_push};
    end
  end

  // -------------------------------------------------------------------------
  // Flush generations
  // -------------------------------------------------------------------------
  bft_cmd_flush u_flush (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (d_advance && d_flush_ok),
      .alloc_tag         (d_tag),
      .winc_valid        (d_xlat && d_write),
      .tinc_valid        (d_xlat && d_trim),
      .wdec_valid        (wdec_valid),
      .wdec_gen          (wdec_gen),
      .tdec_valid        (tdec_valid),
      .tdec_gen          (tdec_gen),
      .wbuf_gen_busy     (wbuf_gen_busy),
      .jrnl_append_count (jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .done_ready        (flush_done_ready),
      .cur_gen           (cur_gen),
      .gen_free          (gen_free),
      .gen_pend          (gen_pend),
      .flush_pad         (flush_pad),
      .jforce_host       (flush_jforce),
      .done_valid        (flush_done_valid),
      .done_tag          (flush_done_tag),
      .fdone_valid       (fdone_valid),
      .fdone_gen         (fdone_gen)
  );

  // -------------------------------------------------------------------------
  // Active-trim table
  // -------------------------------------------------------------------------
  bft_cmd_trim u_trim (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (d_xlat && d_trim),
      .alloc_tag     (d_tag),
      .alloc_gen     (cur_gen),
      .alloc_ok      (trim_alloc_ok),
      .alloc_id0     (trim_alloc_id0),
      .alloc_id1     (trim_alloc_id1),
      .rel0_valid    (rel0_valid),
      .rel0_id       (rel0_id),
      .rel1_valid    (rel1_valid),
      .rel1_id       (rel1_id),
      .arm_valid     (arm_valid),
      .arm_split     (arm_split),
      .arm_id0       (arm_id0),
      .arm_id1       (arm_id1),
      .arm_lo0       (arm_lo0),
      .arm_hi0       (arm_hi0),
      .arm_count0    (arm_count0),
      .arm_lo1       (arm_lo1),
      .arm_hi1       (arm_hi1),
      .arm_count1    (arm_count1),
      .arm_flush_wait(arm_flush_wait),
      .chk_split     (chk_split),
      .chk_lo0       (chk_lo0),
      .chk_hi0       (chk_hi0),
      .chk_lo1       (chk_lo1),
      .chk_hi1       (chk_hi1),
      .overlap       (trim_overlap),
      .rq_push       (rq_push),
      .wq_push       (wq_push),
      .fin_read      (fin_read),
      .fin_write     (fin_write),
      .fdone_valid   (fdone_valid),
      .fdone_gen     (fdone_gen),
      .trq_valid     (trq_valid),
      .trq_ready     (trq_ready),
      .trq_id        (trq_id),
      .trq_gmi       (trq_gmi),
      .trq_count     (trq_count),
      .trdone_valid  (trdone_valid),
      .trdone_id     (trdone_id),
      .done_valid    (trim_done_valid),
      .done_tag      (trim_done_tag),
      .done_gen      (trim_done_gen),
      .done_ready    (trim_done_ready)
  );

  // -------------------------------------------------------------------------
  // Translation result and tracker
  // -------------------------------------------------------------------------
  bft_cmd_tracker u_tracker (
      .clk               (clk),
      .rst_n             (rst_n),
      .c_valid           (x1_valid_reg),
      .c_tag             (x1_tag_reg),
      .c_opc             (x1_opc_reg),
      .c_last            (x1_last_reg),
      .c_buf             (x1_buf_reg),
      .c_stream          (x1_stream_reg),
      .c_gen             (x1_gen_reg),
      .c_trim_id0        (x1_trim_id0_reg),
      .c_trim_id1        (x1_trim_id1_reg),
      .c_status          (x1_status_reg),
      .c_dup             (x1_dup_reg),
      .c_overflow        (x1_overflow_reg),
      .c_cross           (x1_cross_reg),
      .c_count0          (x1_count0_reg),
      .c_count1          (x1_count1_reg),
      .xlat_rsp_valid    (xlat_rsp_valid),
      .xlat_rsp_status   (xlat_rsp_status),
      .xlat_rsp_gmi_first(xlat_rsp_gmi_first),
      .xlat_rsp_gmi_last (xlat_rsp_gmi_last),
      .fin_valid         (fin_valid),
      .fin_tag           (fin_tag),
      .trdone_valid      (trdone_valid),
      .trdone_id         (trdone_id),
      .fdone_valid       (fdone_valid),
      .fdone_gen         (fdone_gen),
      .gen_pend          (gen_pend),
      .err_valid         (err_valid),
      .err_event         (err_event),
      .err_read          (err_read),
      .err_write         (err_write),
      .rq_push           (rq_push),
      .rq_data           (rq_push_data),
      .wq_push           (wq_push),
      .wq_data           (wq_push_data),
      .q_dep_valid       (q_dep_valid),
      .q_dep_tag0        (q_dep_tag0),
      .q_dep_tag1        (q_dep_tag1),
      .q_trim_wait       (q_trim_wait),
      .q_flush_wait      (q_flush_wait),
      .rel0_valid        (rel0_valid),
      .rel0_id           (rel0_id),
      .rel1_valid        (rel1_valid),
      .rel1_id           (rel1_id),
      .arm_valid         (arm_valid),
      .arm_split         (arm_split),
      .arm_id0           (arm_id0),
      .arm_id1           (arm_id1),
      .arm_lo0           (arm_lo0),
      .arm_hi0           (arm_hi0),
      .arm_count0        (arm_count0),
      .arm_lo1           (arm_lo1),
      .arm_hi1           (arm_hi1),
      .arm_count1        (arm_count1),
      .arm_flush_wait    (arm_flush_wait),
      .chk_split         (chk_split),
      .chk_lo0           (chk_lo0),
      .chk_hi0           (chk_hi0),
      .chk_lo1           (chk_lo1),
      .chk_hi1           (chk_hi1),
      .trim_overlap      (trim_overlap)
  );

  // -------------------------------------------------------------------------
  // Wait queues
  // -------------------------------------------------------------------------
  bft_cmd_queue #(
      .WIDTH (`BFT_CIN_RQ_W),
      .DEPTH (`BFT_CIN_QDEPTH),
      .ADDR_W(QA_W)
  ) u_read_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (rq_push),
      .push_data      (rq_push_data),
      .push_dep_valid (q_dep_valid),
      .push_dep_tag0  (q_dep_tag0),
      .push_dep_tag1  (q_dep_tag1),
      .push_trim_wait (q_trim_wait),
      .push_flush_wait(q_flush_wait),
      .pop            (rq_pop),
      .fin_valid      (fin_valid),
      .fin_tag        (fin_tag),
      .trdone_valid   (trdone_valid),
      .trdone_id      (trdone_id),
      .fdone_valid    (fdone_valid),
      .fdone_gen      (fdone_gen),
      .head_valid     (rq_valid),
      .head_clear     (rq_clear),
      .head_data      (rq_data),
      .count          (rq_count)
  );

  bft_cmd_queue #(
      .WIDTH (`BFT_CIN_WQ_W),
      .DEPTH (`BFT_CIN_QDEPTH),
      .ADDR_W(QA_W)
  ) u_write_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (wq_push),
      .push_data      (wq_push_data),
      .push_dep_valid (q_dep_valid),
      .push_dep_tag0  (q_dep_tag0),
      .push_dep_tag1  (q_dep_tag1),
      .push_trim_wait (q_trim_wait),
      .push_flush_wait(q_flush_wait),
      .pop            (wq_pop),
      .fin_valid      (fin_valid),
      .fin_tag        (fin_tag),
      .trdone_valid   (trdone_valid),
      .trdone_id      (trdone_id),
      .fdone_valid    (fdone_valid),
      .fdone_gen      (fdone_gen),
      .head_valid     (wq_valid),
      .head_clear     (wq_clear),
      .head_data      (wq_data),
      .count          (wq_count)
  );

  // -------------------------------------------------------------------------
  // Unit issue
  // -------------------------------------------------------------------------
  bft_cmd_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .rq_valid       (rq_valid),
      .rq_clear       (rq_clear),
      .rq_data        (rq_data),
      .rq_pop         (rq_pop),
      .wq_valid       (wq_valid),
      .wq_clear       (wq_clear),
      .wq_data        (wq_data),
      .wq_pop         (wq_pop),
      .pf_valid       (pf_valid),
      .pf_index       (pf_index),
      .pf_pop         (pf_pop),
      .pinfo_wr_valid (pinfo_wr_valid),
      .pinfo_wr_index (pinfo_wr_index),
      .pinfo_wr_tag   (pinfo_wr_tag),
      .pinfo_wr_unit  (pinfo_wr_unit),
      .pinfo_wr_handle(pinfo_wr_handle),
      .pace_allow     (pace_allow),
      .pace_wait      (pace_wait),
      .wslot_valid    (wslot_valid),
      .wslot_ready    (wslot_ready),
      .wslot_id       (wslot_id),
      .wsinit_valid   (wsinit_valid),
      .wsinit_slot    (wsinit_slot),
      .wsinit_gmi     (wsinit_gmi),
      .wsinit_handle  (wsinit_handle),
      .wsinit_gen     (wsinit_gen),
      .wsinit_stream  (wsinit_stream),
      .host_map_valid (host_map_valid),
      .host_map_ready (host_map_ready),
      .host_map_op    (host_map_op),
      .host_map_gmi   (host_map_gmi),
      .host_map_value (host_map_value),
      .host_map_expect(host_map_expect),
      .host_map_ctx   (host_map_ctx),
      .fin_valid      (fin_valid),
      .fin_tag        (fin_tag),
      .fin_read       (fin_read),
      .fin_write      (fin_write)
  );

  // -------------------------------------------------------------------------
  // Read pool, result intake and read dispatch
  // -------------------------------------------------------------------------
  bft_cmd_rpool u_rpool (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active_reg),
      .init_index     (init_index_reg),
      .pf_valid       (pf_valid),
      .pf_index       (pf_index),
      .pf_pop         (pf_pop),
      .pinfo_wr_valid (pinfo_wr_valid),
      .pinfo_wr_index (pinfo_wr_index),
      .pinfo_wr_tag   (pinfo_wr_tag),
      .pinfo_wr_unit  (pinfo_wr_unit),
      .pinfo_wr_handle(pinfo_wr_handle),
      .mres_valid     (mres_valid),
      .mres_client    (mres_client),
      .mres_op        (mres_op),
      .mres_old       (mres_old),
      .mres_ctx       (mres_ctx),
      .cmd_mres_ready (cmd_mres_ready),
      .whrd_valid     (whrd_valid),
      .whrd_slot      (whrd_slot),
      .whrd_handle    (whrd_handle),
      .hrd_valid      (hrd_valid),
      .hrd_ready      (hrd_ready),
      .hrd_pua        (hrd_pua),
      .hrd_opid       (hrd_opid),
      .hrd_handle     (hrd_handle),
      .hrd_space      (hrd_space),
      .hrst_valid     (hrst_valid),
      .hrst_ready     (hrst_ready),
      .hrst_opid      (hrst_opid),
      .hrst_status    (hrst_status),
      .res_valid      (res_valid),
      .res_data       (res_data),
      .res_ready      (res_ready),
      .hst_valid      (hst_valid),
      .hst_data       (hst_data),
      .hst_ready      (hst_ready),
      .rfence_req     (rfence_req),
      .rfence_done    (rfence_done)
  );

  // -------------------------------------------------------------------------
  // Completion merge
  // -------------------------------------------------------------------------
  bft_cmd_cpl u_cpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_active     (init_active_reg),
      .init_index      (init_index_reg),
      .tinfo_wr_valid  (d_xlat && (d_read || d_write)),
      .tinfo_wr_tag    (d_tag),
      .tinfo_wr_last   (d_cnt[7:0]),
      .tinfo_wr_gen    (cur_gen),
      .err_valid       (err_valid),
      .err_event       (err_event),
      .errq_count      (errq_count),
      .res_valid       (res_valid),
      .res_data        (res_data),
      .res_ready       (res_ready),
      .hst_valid       (hst_valid),
      .hst_data        (hst_data),
      .hst_ready       (hst_ready),
      .trim_done_valid (trim_done_valid),
      .trim_done_tag   (trim_done_tag),
      .trim_done_gen   (trim_done_gen),
      .trim_done_ready (trim_done_ready),
      .flush_done_valid(flush_done_valid),
      .flush_done_tag  (flush_done_tag),
      .flush_done_ready(flush_done_ready),
      .m_cpl_valid     (m_cpl_valid),
      .m_cpl_ready     (m_cpl_ready),
      .m_cpl_data      (m_cpl_data),
      .infl_clr_valid  (infl_clr_valid),
      .infl_clr_tag    (infl_clr_tag),
      .wdec_valid      (wdec_valid),
      .wdec_gen        (wdec_gen),
      .tdec_valid      (tdec_valid),
      .tdec_gen        (tdec_gen),
      .ev_unit_read    (ev_unit_read),
      .ev_unit_written (ev_unit_written),
      .ev_error        (ev_error),
      .ev_dup          (ev_dup)
  );

  // A completed read fence also forces the open journal unit out, because the
  // erase it gates waits for records that nothing else may close.
  assign jforce_host = flush_jforce || rfence_done;

  // -------------------------------------------------------------------------
  // Event pulses
  // -------------------------------------------------------------------------
  reg [`BFT_CMD_EVT_W-1:0] events_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`BFT_CMD_EVT_W{1'b0}};
    end else begin
      events_reg[`BFT_CEV_READ]         <= d_xlat && d_read;
      events_reg[`BFT_CEV_WRITE]        <= d_xlat && d_write;
      events_reg[`BFT_CEV_TRIM]         <= d_xlat && d_trim;
      events_reg[`BFT_CEV_FLUSH]        <= d_advance && d_flush_ok;
      events_reg[`BFT_CEV_UNIT_READ]    <= ev_unit_read;
      events_reg[`BFT_CEV_UNIT_WRITTEN] <= ev_unit_written;
      events_reg[`BFT_CEV_ERROR]        <= ev_error;
      events_reg[`BFT_CEV_DUP_TAG]      <= ev_dup;
    end
  end

  assign cmd_events = events_reg;

endmodule
