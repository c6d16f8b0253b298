// Ordering core of the host front end, for the proof: the granule tracker,
// wait queues of two entries, unit issue and flush generations, fed by a
// decode stage of free READ and WRITE commands of one or two units and
// FLUSHes, with eight tags
`include "bft_defs.vh"
`include "bft_cmd_in_defs.vh"

module bft_formal_cmd_order (
    input wire                     clk,
    input wire [             10:0] watch_unit,
    input wire                     d_valid,
    input wire [   `BFT_OPC_W-1:0] d_opc,
    input wire [              2:0] d_tag_low,
    input wire                     d_extent,
    input wire [              9:0] d_unit,
    input wire [              7:0] d_last,
    input wire                     pf_valid,
    input wire [ `BFT_RPOOL_W-1:0] pf_index,
    input wire                     pace_allow,
    input wire                     wslot_valid,
    input wire [  `BFT_SLOT_W-1:0] wslot_id,
    input wire                     host_map_ready,
    input wire                     wdec_valid,
    input wire [              2:0] wdec_tag_low,
    input wire [    `BFT_GENS-1:0] wbuf_gen_busy,
    input wire [             31:0] jrnl_append_count,
    input wire [             31:0] jrnl_durable_count,
    input wire                     flush_done_ready
);

  localparam TAGS = 8;
  localparam QDEPTH = 2;
  localparam QA_W = 1;
  localparam FIFO = 16;

  // reset in the first cycle
  reg init_reg = 1'b0;
  always @(posedge clk) init_reg <= 1'b1;
  wire rst_n = init_reg;

  // Tags 0 to 7, and units in the first 1,024 of two extents. The granules
  // then differ in bits 0, 1 and 12, so the bucket hash still collides
  // (granules 2 and 4,096 share a bucket).
  wire [`BFT_TAG_W-1:0] d_tag = {7'd0, d_tag_low};
  wire [`BFT_TAG_W-1:0] wdec_tag = {7'd0, wdec_tag_low};
  wire [`BFT_GMI_W-1:0] d_gmi = {10'd0, d_extent, 10'd0, d_unit};
  wire [`BFT_HANDLE_W-1:0] d_buf = {`BFT_HANDLE_W{1'b0}};

  // the watched unit: free in the first cycle, then held
  reg [10:0] watch_reg;
  always @(posedge clk) watch_reg <= watch_unit;
  always @(*) if (init_reg) assume (watch_unit == watch_reg);
  wire [`BFT_GMI_W-1:0] watch_gmi = {10'd0, watch_unit[10], 10'd0, watch_unit[9:0]};

  // -------------------------------------------------------------------------
  // Decode stage and the two translation cycles
  // -------------------------------------------------------------------------
  wire d_read = d_opc == `BFT_OPC_READ;
  wire d_write = d_opc == `BFT_OPC_WRITE;
  wire d_flush = d_opc == `BFT_OPC_FLUSH;
  wire d_rw = d_valid && (d_read || d_write);
  wire d_alloc = d_valid && d_flush;

  wire [`BFT_GEN_W-1:0] cur_gen;
  wire gen_free;
  wire [`BFT_GENS-1:0] gen_pend;
  wire fdone_valid;
  wire [`BFT_GEN_W-1:0] fdone_gen;
  wire flush_done_valid;
  reg [`BFT_GEN_W-1:0] tag_gen_reg[0:TAGS-1];

  reg x_valid_reg;
  reg x1_valid_reg;
  reg r_valid_reg;
  reg [`BFT_OPC_W-1:0] x_opc_reg;
  reg [`BFT_OPC_W-1:0] x1_opc_reg;
  reg [`BFT_TAG_W-1:0] x_tag_reg;
  reg [`BFT_TAG_W-1:0] x1_tag_reg;
  reg [`BFT_GMI_W-1:0] x_gmi_reg;
  reg [`BFT_GMI_W-1:0] x1_gmi_reg;
  reg [`BFT_GMI_W-1:0] r_gmi_reg;
  reg [7:0] x_last_reg;
  reg [7:0] x1_last_reg;
  reg [7:0] r_last_reg;
  reg [`BFT_HANDLE_W-1:0] x_buf_reg;
  reg [`BFT_HANDLE_W-1:0] x1_buf_reg;
  reg [`BFT_GEN_W-1:0] x_gen_reg;
  reg [`BFT_GEN_W-1:0] x1_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg  <= 1'b0;
      x1_valid_reg <= 1'b0;
      r_valid_reg  <= 1'b0;
    end else begin
      x_valid_reg  <= d_rw;
      x1_valid_reg <= x_valid_reg;
      r_valid_reg  <= x1_valid_reg;
    end
    x_opc_reg   <= d_opc;
    x_tag_reg   <= d_tag;
    x_gmi_reg   <= d_gmi;
    x_last_reg  <= d_last;
    x_buf_reg   <= d_buf;
    x_gen_reg   <= cur_gen;
    x1_opc_reg  <= x_opc_reg;
    x1_tag_reg  <= x_tag_reg;
    x1_gmi_reg  <= x_gmi_reg;
    x1_last_reg <= x_last_reg;
    x1_buf_reg  <= x_buf_reg;
    x1_gen_reg  <= x_gen_reg;
    r_gmi_reg   <= x1_gmi_reg;
    r_last_reg  <= x1_last_reg;
  end

  // -------------------------------------------------------------------------
  // Ordering core
  // -------------------------------------------------------------------------
  wire rq_push;
  wire [`BFT_CIN_RQ_W-1:0] rq_push_data;
  wire wq_push;
  wire [`BFT_CIN_WQ_W-1:0] wq_push_data;
  wire [1:0] q_dep_valid;
  wire [`BFT_TAG_W-1:0] q_dep_tag0;
  wire [`BFT_TAG_W-1:0] q_dep_tag1;
  wire [`BFT_TRIMS-1:0] q_trim_wait;
  wire [`BFT_GENS-1:0] q_flush_wait;
  wire rq_valid;
  wire rq_clear;
  wire [`BFT_CIN_RQ_W-1:0] rq_data;
  wire rq_pop;
  wire [QA_W:0] rq_count;
  wire wq_valid;
  wire wq_clear;
  wire [`BFT_CIN_WQ_W-1:0] wq_data;
  wire wq_pop;
  wire [QA_W:0] wq_count;
  wire fin_valid;
  wire [`BFT_TAG_W-1:0] fin_tag;
  wire fin_read;
  wire fin_write;
  wire host_map_valid;
  wire [`BFT_MOP_W-1:0] host_map_op;
  wire [`BFT_GMI_W-1:0] host_map_gmi;
  wire [`BFT_MCTX_W-1:0] host_map_ctx;

  bft_cmd_tracker u_tracker (
      .clk               (clk),
      .rst_n             (rst_n),
      .c_valid           (x1_valid_reg),
      .c_tag             (x1_tag_reg),
      .c_opc             (x1_opc_reg),
      .c_last            (x1_last_reg),
      .c_buf             (x1_buf_reg),
      .c_stream          ({`BFT_STREAM_W{1'b0}}),
      .c_gen             (x1_gen_reg),
      .c_trim_id0        ({`BFT_TRIM_ID_W{1'b0}}),
      .c_trim_id1        ({`BFT_TRIM_ID_W{1'b0}}),
      .c_status          (`BFT_ST_OK),
      .c_dup             (1'b0),
      .c_overflow        (1'b0),
      .c_cross           (1'b0),
      .c_count0          (17'd0),
      .c_count1          (17'd0),
      .xlat_rsp_valid    (r_valid_reg),
      .xlat_rsp_status   (`BFT_ST_OK),
      .xlat_rsp_gmi_first(r_gmi_reg),
      .xlat_rsp_gmi_last (r_gmi_reg + {23'd0, r_last_reg}),
      .fin_valid         (fin_valid),
      .fin_tag           (fin_tag),
      .trdone_valid      (1'b0),
      .trdone_id         ({`BFT_TRIM_ID_W{1'b0}}),
      .fdone_valid       (fdone_valid),
      .fdone_gen         (fdone_gen),
      .gen_pend          (gen_pend),
      .err_valid         (),
      .err_event         (),
      .err_read          (),
      .err_write         (),
      .rq_push           (rq_push),
      .rq_data           (rq_push_data),
      .wq_push           (wq_push),
      .wq_data           (wq_push_data),
      .q_dep_valid       (q_dep_valid),
      .q_dep_tag0        (q_dep_tag0),
      .q_dep_tag1        (q_dep_tag1),
      .q_trim_wait       (q_trim_wait),
      .q_flush_wait      (q_flush_wait),
      .rel0_valid        (),
      .rel0_id           (),
      .rel1_valid        (),
      .rel1_id           (),
      .arm_valid         (),
      .arm_split         (),
      .arm_id0           (),
      .arm_id1           (),
      .arm_lo0           (),
      .arm_hi0           (),
      .arm_count0        (),
      .arm_lo1           (),
      .arm_hi1           (),
      .arm_count1        (),
      .arm_flush_wait    (),
      .chk_split         (),
      .chk_lo0           (),
      .chk_hi0           (),
      .chk_lo1           (),
      .chk_hi1           (),
      .trim_overlap      ({`BFT_TRIMS{1'b0}})
  );

  bft_cmd_queue #(
      .WIDTH (`BFT_CIN_RQ_W),
      .DEPTH (QDEPTH),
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
      .trdone_valid   (1'b0),
      .trdone_id      ({`BFT_TRIM_ID_W{1'b0}}),
      .fdone_valid    (fdone_valid),
      .fdone_gen      (fdone_gen),
      .head_valid     (rq_valid),
      .head_clear     (rq_clear),
      .head_data      (rq_data),
      .count          (rq_count)
  );

  bft_cmd_queue #(
      .WIDTH (`BFT_CIN_WQ_W),
      .DEPTH (QDEPTH),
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
      .trdone_valid   (1'b0),
      .trdone_id      ({`BFT_TRIM_ID_W{1'b0}}),
      .fdone_valid    (fdone_valid),
      .fdone_gen      (fdone_gen),
      .head_valid     (wq_valid),
      .head_clear     (wq_clear),
      .head_data      (wq_data),
      .count          (wq_count)
  );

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
      .pf_pop         (),
      .pinfo_wr_valid (),
      .pinfo_wr_index (),
      .pinfo_wr_tag   (),
      .pinfo_wr_unit  (),
      .pinfo_wr_handle(),
      .pace_allow     (pace_allow),
      .wslot_valid    (wslot_valid),
      .wslot_ready    (),
      .wslot_id       (wslot_id),
      .wsinit_valid   (),
      .wsinit_slot    (),
      .wsinit_gmi     (),
      .wsinit_handle  (),
      .wsinit_gen     (),
      .wsinit_stream  (),
      .host_map_valid (host_map_valid),
      .host_map_ready (host_map_ready),
      .host_map_op    (host_map_op),
      .host_map_gmi   (host_map_gmi),
      .host_map_value (),
      .host_map_expect(),
      .host_map_ctx   (host_map_ctx),
      .fin_valid      (fin_valid),
      .fin_tag        (fin_tag),
      .fin_read       (fin_read),
      .fin_write      (fin_write)
  );

  bft_cmd_flush u_flush (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (d_alloc),
      .alloc_tag         (d_tag),
      .winc_valid        (d_rw && d_write),
      .tinc_valid        (1'b0),
      .wdec_valid        (wdec_valid),
      .wdec_gen          (tag_gen_reg[wdec_tag[2:0]]),
      .tdec_valid        (1'b0),
      .tdec_gen          ({`BFT_GEN_W{1'b0}}),
      .wbuf_gen_busy     (wbuf_gen_busy),
      .jrnl_append_count (jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .done_ready        (flush_done_ready),
      .cur_gen           (cur_gen),
      .gen_free          (gen_free),
      .gen_pend          (gen_pend),
      .flush_pad         (),
      .jforce_host       (),
      .done_valid        (flush_done_valid),
      .done_tag          (),
      .fdone_valid       (fdone_valid),
      .fdone_gen         (fdone_gen)
  );

  // -------------------------------------------------------------------------
  // Environment
  // -------------------------------------------------------------------------
  // tag state: a READ lives until its finish, a WRITE until its completion
  reg [TAGS-1:0] live_reg;
  reg [TAGS-1:0] write_open_reg;
  reg [TAGS-1:0] write_fin_reg;
  wire [2:0] d_index = d_tag[2:0];
  wire [2:0] fin_index = fin_tag[2:0];
  wire [2:0] wdec_index = wdec_tag[2:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg       <= {TAGS{1'b0}};
      write_open_reg <= {TAGS{1'b0}};
      write_fin_reg  <= {TAGS{1'b0}};
    end else begin
      if (fin_read) live_reg[fin_index] <= 1'b0;
      if (fin_write) write_fin_reg[fin_index] <= 1'b1;
      if (wdec_valid) begin
        live_reg[wdec_index]       <= 1'b0;
        write_open_reg[wdec_index] <= 1'b0;
        write_fin_reg[wdec_index]  <= 1'b0;
      end
      if (d_rw) begin
        live_reg[d_index]       <= 1'b1;
        write_open_reg[d_index] <= d_write;
      end
    end
    if (d_rw) tag_gen_reg[d_index] <= cur_gen;
  end

  // commands on their way to each queue, for the decode credit
  wire [2:0] reads_ahead = {2'd0, x_valid_reg && x_opc_reg == `BFT_OPC_READ} +
      {2'd0, x1_valid_reg && x1_opc_reg == `BFT_OPC_READ} +
      {2'd0, r_valid_reg && u_tracker.r_opc_reg == `BFT_OPC_READ} +
      {2'd0, u_tracker.t_valid_reg && u_tracker.t_opc_reg == `BFT_OPC_READ};
  wire [2:0] writes_ahead = {2'd0, x_valid_reg && x_opc_reg == `BFT_OPC_WRITE} +
      {2'd0, x1_valid_reg && x1_opc_reg == `BFT_OPC_WRITE} +
      {2'd0, r_valid_reg && u_tracker.r_opc_reg == `BFT_OPC_WRITE} +
      {2'd0, u_tracker.t_valid_reg && u_tracker.t_opc_reg == `BFT_OPC_WRITE};

  always @(*) begin
    if (d_valid) begin
      assume (d_read || d_write || d_flush);
      if (d_flush) assume (gen_free);
      if (!d_flush) begin
        assume (!live_reg[d_index]);
        assume (d_last <= 8'd1);
        if (d_read) assume ({1'b0, rq_count} + {1'b0, reads_ahead} < QDEPTH);
        if (d_write) assume ({1'b0, wq_count} + {1'b0, writes_ahead} < QDEPTH);
      end
    end
    // a WRITE completes after its last UPDATE is accepted
    if (wdec_valid) assume (write_fin_reg[wdec_index]);
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------
  // Commands that cover the watched unit, in acceptance order, each until its
  // map operation on that unit is accepted
  reg [`BFT_TAG_W-1:0] watch_tag_reg[0:FIFO-1];
  reg [3:0] watch_head_reg;
  reg [4:0] watch_count_reg;
  wire d_covers = d_rw && (d_gmi <= watch_gmi) && (watch_gmi <= d_gmi + {23'd0, d_last});
  wire map_fire = host_map_valid && host_map_ready;
  wire map_watched = map_fire && (host_map_gmi == watch_gmi);
  wire [`BFT_TAG_W-1:0] op_tag = (host_map_op == `BFT_MOP_LOOKUP) ? rq_data[`BFT_CIN_Q_TAG] :
      host_map_ctx[`BFT_CIN_CTX_TAG];
  wire [3:0] watch_tail = watch_head_reg + watch_count_reg[3:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_head_reg  <= 4'd0;
      watch_count_reg <= 5'd0;
    end else begin
      if (map_watched) watch_head_reg <= watch_head_reg + 4'd1;
      watch_count_reg <= watch_count_reg + {4'd0, d_covers} - {4'd0, map_watched};
    end
    if (d_covers) watch_tag_reg[watch_tail] <= d_tag;
  end

  // FLUSHes in acceptance order, each with the WRITEs open before it
  reg [TAGS-1:0] flush_writes_reg[0:3];
  reg [1:0] flush_head_reg;
  reg [2:0] flush_count_reg;
  integer i;
  wire flush_fire = flush_done_valid && flush_done_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_head_reg  <= 2'd0;
      flush_count_reg <= 3'd0;
    end else begin
      if (flush_fire) flush_head_reg <= flush_head_reg + 2'd1;
      flush_count_reg <= flush_count_reg + {2'd0, d_alloc} - {2'd0, flush_fire};
    end
    // a WRITE leaves every list when it completes, so a reused tag is never
    // taken for the older command
    for (i = 0; i < 4; i = i + 1) begin
      if (wdec_valid) flush_writes_reg[i][wdec_index] <= 1'b0;
    end
    if (d_alloc) flush_writes_reg[flush_head_reg+flush_count_reg[1:0]] <= write_open_reg &
        ~(wdec_valid ? (8'd1 << wdec_index) : 8'd0);
  end

  reg after_reset_reg = 1'b0;
  always @(posedge clk) after_reset_reg <= rst_n;

  always @(*) begin
    if (rst_n && after_reset_reg) begin
      // map operations on one unit leave in acceptance order
      if (map_watched) assert (watch_count_reg != 5'd0 && op_tag == watch_tag_reg[watch_head_reg]);

      // a FLUSH completes after every WRITE accepted before it
      if (flush_fire) assert (flush_count_reg != 3'd0);
      if (flush_fire) assert (flush_writes_reg[flush_head_reg] == {TAGS{1'b0}});
    end
  end

endmodule
