// Translation result and ordering stage. The xlat answer is checked and cut
// into granules and ranges (stage R), then the granule buckets, the active-trim
// table and the flush filters are read and written in one stage (stage T), in
// acceptance order, and the command is pushed into its wait queue with the
// events it must wait for. Buckets keep the tag of the last command to touch a
// granule; a dependency is kept only on a tag still issuing in the other queue.
`include "bft_defs.vh"
`include "bft_cmd_in_defs.vh"

module bft_cmd_tracker (
    input  wire                      clk,
    input  wire                      rst_n,
    // command leaving the translation wait
    input  wire                      c_valid,
    input  wire [    `BFT_TAG_W-1:0] c_tag,
    input  wire [    `BFT_OPC_W-1:0] c_opc,
    input  wire [               7:0] c_last,
    input  wire [ `BFT_HANDLE_W-1:0] c_buf,
    input  wire [ `BFT_STREAM_W-1:0] c_stream,
    input  wire [    `BFT_GEN_W-1:0] c_gen,
    input  wire [`BFT_TRIM_ID_W-1:0] c_trim_id0,
    input  wire [`BFT_TRIM_ID_W-1:0] c_trim_id1,
    input  wire [               3:0] c_status,
    input  wire                      c_dup,
    input  wire                      c_overflow,
    input  wire                      c_cross,
    input  wire [              16:0] c_count0,
    input  wire [              16:0] c_count1,
    // bft_cfg answer
    input  wire                      xlat_rsp_valid,
    input  wire [               3:0] xlat_rsp_status,
    input  wire [    `BFT_GMI_W-1:0] xlat_rsp_gmi_first,
    input  wire [    `BFT_GMI_W-1:0] xlat_rsp_gmi_last,
    // broadcasts
    input  wire                      fin_valid,
    input  wire [    `BFT_TAG_W-1:0] fin_tag,
    input  wire                      trdone_valid,
    input  wire [`BFT_TRIM_ID_W-1:0] trdone_id,
    input  wire                      fdone_valid,
    input  wire [    `BFT_GEN_W-1:0] fdone_gen,
    input  wire [     `BFT_GENS-1:0] gen_pend,
    // error completions
    output wire                      err_valid,
    output wire [ `BFT_CIN_EV_W-1:0] err_event,
    output wire                      err_read,
    output wire                      err_write,
    // wait queues
    output wire                      rq_push,
    output wire [ `BFT_CIN_RQ_W-1:0] rq_data,
    output wire                      wq_push,
    output wire [ `BFT_CIN_WQ_W-1:0] wq_data,
    output wire [               1:0] q_dep_valid,
    output wire [    `BFT_TAG_W-1:0] q_dep_tag0,
    output wire [    `BFT_TAG_W-1:0] q_dep_tag1,
    output wire [    `BFT_TRIMS-1:0] q_trim_wait,
    output wire [     `BFT_GENS-1:0] q_flush_wait,
    // active-trim table
    output wire                      rel0_valid,
    output wire [`BFT_TRIM_ID_W-1:0] rel0_id,
    output wire                      rel1_valid,
    output wire [`BFT_TRIM_ID_W-1:0] rel1_id,
    output wire                      arm_valid,
    output wire                      arm_split,
    output wire [`BFT_TRIM_ID_W-1:0] arm_id0,
    output wire [`BFT_TRIM_ID_W-1:0] arm_id1,
    output wire [    `BFT_GMI_W-1:0] arm_lo0,
    output wire [    `BFT_GMI_W-1:0] arm_hi0,
    output wire [              16:0] arm_count0,
    output wire [    `BFT_GMI_W-1:0] arm_lo1,
    output wire [    `BFT_GMI_W-1:0] arm_hi1,
    output wire [              16:0] arm_count1,
    output wire [     `BFT_GENS-1:0] arm_flush_wait,
    output wire                      chk_split,
    output wire [    `BFT_GMI_W-1:0] chk_lo0,
    output wire [    `BFT_GMI_W-1:0] chk_hi0,
    output wire [    `BFT_GMI_W-1:0] chk_lo1,
    output wire [    `BFT_GMI_W-1:0] chk_hi1,
    input  wire [    `BFT_TRIMS-1:0] trim_overlap
);

  localparam HASH_W = `BFT_GRANULE_HASH_W;
  localparam IDX_W = HASH_W - 1;

  // -------------------------------------------------------------------------
  // Stage R: translation answer
  // -------------------------------------------------------------------------
  reg                      r_valid_reg;
  reg [    `BFT_TAG_W-1:0] r_tag_reg;
  reg [    `BFT_OPC_W-1:0] r_opc_reg;
  reg [               7:0] r_last_reg;
  reg [ `BFT_HANDLE_W-1:0] r_buf_reg;
  reg [ `BFT_STREAM_W-1:0] r_stream_reg;
  reg [    `BFT_GEN_W-1:0] r_gen_reg;
  reg [`BFT_TRIM_ID_W-1:0] r_trim_id0_reg;
  reg [`BFT_TRIM_ID_W-1:0] r_trim_id1_reg;
  reg [               3:0] r_status_reg;
  reg                      r_dup_reg;
  reg                      r_overflow_reg;
  reg                      r_cross_reg;
  reg [              16:0] r_count0_reg;
  reg [              16:0] r_count1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= c_valid;
    end
  end

  always @(posedge clk) begin
    r_tag_reg      <= c_tag;
    r_opc_reg      <= c_opc;
    r_last_reg     <= c_last;
    r_buf_reg      <= c_buf;
    r_stream_reg   <= c_stream;
    r_gen_reg      <= c_gen;
    r_trim_id0_reg <= c_trim_id0;
    r_trim_id1_reg <= c_trim_id1;
    r_status_reg   <= c_status;
    r_dup_reg      <= c_dup;
    r_overflow_reg <= c_overflow;
    r_cross_reg    <= c_cross;
    r_count0_reg   <= c_count0;
    r_count1_reg   <= c_count1;
  end

  wire r_decode_ok = (r_status_reg == `BFT_ST_OK);
  wire [3:0] r_status = !r_decode_ok ? r_status_reg :
                        r_overflow_reg ? `BFT_ST_LBA_RANGE :
                        xlat_rsp_valid ? xlat_rsp_status : `BFT_ST_NOT_READY;
  wire r_ok = r_valid_reg && (r_status == `BFT_ST_OK);
  wire r_err = r_valid_reg && (r_status != `BFT_ST_OK);
  wire r_is_read = (r_opc_reg == `BFT_OPC_READ);
  wire r_is_write = (r_opc_reg == `BFT_OPC_WRITE);
  wire r_is_trim = (r_opc_reg == `BFT_OPC_TRIM);

  assign err_valid = r_err;
  assign err_event = {
    `BFT_CIN_EK_DONE,
    r_tag_reg,
    8'd0,
    r_status,
    {`BFT_HANDLE_W{1'b0}},
    r_opc_reg,
    r_gen_reg,
    r_dup_reg,
    r_decode_ok
  };
  assign err_read = r_err && r_decode_ok && r_is_read;
  assign err_write = r_err && r_decode_ok && r_is_write;

  // a TRIM holds two entries from decode; give back what it does not need
  wire r_trim_held = r_valid_reg && r_decode_ok && r_is_trim;
  assign rel0_valid = r_trim_held && r_err;
  assign rel0_id = r_trim_id0_reg;
  assign rel1_valid = r_trim_held && (r_err || !r_cross_reg);
  assign rel1_id = r_trim_id1_reg;

  // ranges and granules
  wire [`BFT_GMI_W-1:0] gmi_first = xlat_rsp_gmi_first;
  wire [`BFT_GMI_W-1:0] gmi_last = xlat_rsp_gmi_last;
  wire [`BFT_GMI_W-1:0] r_lo0 = gmi_first;
  wire [`BFT_GMI_W-1:0] r_hi0 = r_cross_reg ? {gmi_first[`BFT_GMI_W-1:`BFT_EXTENT_SHIFT],
                                                {`BFT_EXTENT_SHIFT{1'b1}}} : gmi_last;
  wire [`BFT_GMI_W-1:0] r_lo1 = {
    gmi_last[`BFT_GMI_W-1:`BFT_EXTENT_SHIFT], {`BFT_EXTENT_SHIFT{1'b0}}
  };
  wire [`BFT_GMI_W-1:0] r_hi1 = gmi_last;

  wire [22:0] granule0 = gmi_first[`BFT_GMI_W-1:`BFT_GRANULE_SHIFT];
  wire [22:0] granule1 = gmi_last[`BFT_GMI_W-1:`BFT_GRANULE_SHIFT];
  wire r_two = (granule0 != granule1);
  wire r_bank0 = granule0[0];
  wire r_bank1 = granule1[0];
  wire [IDX_W-1:0] r_idx0 = granule0[11:1] ^ granule0[22:12];
  wire [IDX_W-1:0] r_idx1 = granule1[11:1] ^ granule1[22:12];
  wire r_rw = r_ok && (r_is_read || r_is_write);

  // -------------------------------------------------------------------------
  // Stage T: ordering tables
  // -------------------------------------------------------------------------
  reg t_valid_reg;
  reg [`BFT_TAG_W-1:0] t_tag_reg;
  reg [`BFT_OPC_W-1:0] t_opc_reg;
  reg [7:0] t_last_reg;
  reg [`BFT_HANDLE_W-1:0] t_buf_reg;
  reg [`BFT_STREAM_W-1:0] t_stream_reg;
  reg [`BFT_GEN_W-1:0] t_gen_reg;
  reg [`BFT_TRIM_ID_W-1:0] t_trim_id0_reg;
  reg [`BFT_TRIM_ID_W-1:0] t_trim_id1_reg;
  reg t_cross_reg;
  reg [16:0] t_count0_reg;
  reg [16:0] t_count1_reg;
  reg [`BFT_GMI_W-1:0] t_lo0_reg;
  reg [`BFT_GMI_W-1:0] t_hi0_reg;
  reg [`BFT_GMI_W-1:0] t_lo1_reg;
  reg [`BFT_GMI_W-1:0] t_hi1_reg;
  reg t_two_reg;
  reg t_bank0_reg;
  reg [IDX_W-1:0] t_idx0_reg;
  reg [IDX_W-1:0] t_idx1_reg;
  reg t_byp0_reg;
  reg t_byp1_reg;
  reg [`BFT_TAG_W-1:0] t_byp_tag_reg;

  wire t_is_read = (t_opc_reg == `BFT_OPC_READ);
  wire t_is_write = (t_opc_reg == `BFT_OPC_WRITE);
  wire t_is_trim = (t_opc_reg == `BFT_OPC_TRIM);
  wire t_rw = t_valid_reg && (t_is_read || t_is_write);
  wire t_bank1 = t_two_reg ? !t_bank0_reg : t_bank0_reg;

  // bucket writes of the command now in stage T, seen by stage R
  wire t_wr_even = t_rw && (!t_bank0_reg || t_two_reg);
  wire t_wr_odd = t_rw && (t_bank0_reg || t_two_reg);
  wire [IDX_W-1:0] t_idx_even = !t_bank0_reg ? t_idx0_reg : t_idx1_reg;
  wire [IDX_W-1:0] t_idx_odd = t_bank0_reg ? t_idx0_reg : t_idx1_reg;

  wire r_byp0 = r_bank0 ? (t_wr_odd && (t_idx_odd == r_idx0)) : (t_wr_even && (t_idx_even == r_idx0));
  wire r_byp1 = r_bank1 ? (t_wr_odd && (t_idx_odd == r_idx1)) : (t_wr_even && (t_idx_even == r_idx1));

  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg <= 1'b0;
    end else begin
      t_valid_reg <= r_ok;
    end
  end

  always @(posedge clk) begin
    t_tag_reg      <= r_tag_reg;
    t_opc_reg      <= r_opc_reg;
    t_last_reg     <= r_last_reg;
    t_buf_reg      <= r_buf_reg;
    t_stream_reg   <= r_stream_reg;
    t_gen_reg      <= r_gen_reg;
    t_trim_id0_reg <= r_trim_id0_reg;
    t_trim_id1_reg <= r_trim_id1_reg;
    t_cross_reg    <= r_cross_reg;
    t_count0_reg   <= r_count0_reg;
    t_count1_reg   <= r_count1_reg;
    t_lo0_reg      <= r_lo0;
    t_hi0_reg      <= r_hi0;
    t_lo1_reg      <= r_lo1;
    t_hi1_reg      <= r_hi1;
    t_two_reg      <= r_two;
    t_bank0_reg    <= r_bank0;
    t_idx0_reg     <= r_idx0;
    t_idx1_reg     <= r_idx1;
    t_byp0_reg     <= r_byp0;
    t_byp1_reg     <= r_byp1;
    t_byp_tag_reg  <= t_tag_reg;
  end

  // bucket banks: granules of one command always differ in bit 0
  wire [`BFT_TAG_W-1:0] even_rd_data;
  wire [`BFT_TAG_W-1:0] odd_rd_data;

  bft_ram_1r1w #(
      .WIDTH(`BFT_TAG_W),
      .DEPTH(1 << IDX_W)
  ) u_bucket_even (
      .clk    (clk),
      .rd_en  (r_rw),
      .rd_addr(!r_bank0 ? r_idx0 : r_idx1),
      .rd_data(even_rd_data),
      .wr_en  (t_wr_even),
      .wr_addr(t_idx_even),
      .wr_data(t_tag_reg)
  );

  bft_ram_1r1w #(
      .WIDTH(`BFT_TAG_W),
      .DEPTH(1 << IDX_W)
  ) u_bucket_odd (
      .clk    (clk),
      .rd_en  (r_rw),
      .rd_addr(r_bank0 ? r_idx0 : r_idx1),
      .rd_data(odd_rd_data),
      .wr_en  (t_wr_odd),
      .wr_addr(t_idx_odd),
      .wr_data(t_tag_reg)
  );

  wire [`BFT_TAG_W-1:0] prev_tag0 = t_byp0_reg ? t_byp_tag_reg : (t_bank0_reg ? odd_rd_data : even_rd_data);
  wire [`BFT_TAG_W-1:0] prev_tag1 = t_byp1_reg ? t_byp_tag_reg : (t_bank1 ? odd_rd_data : even_rd_data);

  // tags still issuing map operations, and their queue
  reg [`BFT_TAGS-1:0] issuing_reg;
  reg [`BFT_TAGS-1:0] is_write_reg;

  wire dep0 = t_rw && issuing_reg[prev_tag0] && (is_write_reg[prev_tag0] != t_is_write) &&
              !(fin_valid && (fin_tag == prev_tag0));
  wire dep1 = t_rw && t_two_reg && issuing_reg[prev_tag1] && (is_write_reg[prev_tag1] != t_is_write) &&
              !(fin_valid && (fin_tag == prev_tag1));

  always @(posedge clk) begin
    if (!rst_n) begin
      issuing_reg <= {`BFT_TAGS{1'b0}};
    end else begin
      if (fin_valid) issuing_reg[fin_tag] <= 1'b0;
      if (t_rw) issuing_reg[t_tag_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (t_rw) is_write_reg[t_tag_reg] <= t_is_write;
  end

  // flush filters of the open generations
  // Each filter is indexed by a fold of the granule hash to 1,024 buckets, so
  // the four filters stay in flops and clear in one cycle. A fold collision
  // only makes a write wait for a FLUSH it did not need to wait for.
  localparam FOLD_W = HASH_W - 2;
  localparam FILTER_N = 1 << FOLD_W;
  wire [HASH_W-1:0] fidx0 = {t_idx0_reg, t_bank0_reg};
  wire [HASH_W-1:0] fidx1 = {t_idx1_reg, t_bank1};
  wire [FOLD_W-1:0] fold0 = fidx0[FOLD_W-1:0] ^ {{(2 * FOLD_W - HASH_W) {1'b0}}, fidx0[HASH_W-1:FOLD_W]};
  wire [FOLD_W-1:0] fold1 = fidx1[FOLD_W-1:0] ^ {{(2 * FOLD_W - HASH_W) {1'b0}}, fidx1[HASH_W-1:FOLD_W]};
  wire [FILTER_N-1:0] fset = ({{(FILTER_N - 1) {1'b0}}, 1'b1} << fold0) |
                             ({{(FILTER_N - 1) {1'b0}}, 1'b1} << fold1);
  wire [`BFT_GENS-1:0] fclear = fdone_valid ? (`BFT_GENS'd1 << fdone_gen) : {`BFT_GENS{1'b0}};
  wire t_write_ok = t_valid_reg && t_is_write;

  wire [`BFT_GENS-1:0] written;
  wire [`BFT_GENS-1:0] filter_hit;
  reg [`BFT_GENS-1:0] flush_wait;
  integer g_wait;
  always @(*) begin
    for (g_wait = 0; g_wait < `BFT_GENS; g_wait = g_wait + 1) begin
      if (t_is_trim) begin
        flush_wait[g_wait] = written[g_wait];
      end else begin
        flush_wait[g_wait] = t_is_write && filter_hit[g_wait];
      end
      flush_wait[g_wait] = flush_wait[g_wait] && gen_pend[g_wait] && (t_gen_reg != g_wait[`BFT_GEN_W-1:0]) && !fclear[g_wait];
    end
  end

  genvar g;
  generate
    for (g = 0; g < `BFT_GENS; g = g + 1) begin : g_filter
      reg  [FILTER_N-1:0] bits_reg;
      reg                 written_reg;
      wire                mark = t_write_ok && (t_gen_reg == g);

      always @(posedge clk) begin
        if (!rst_n) begin
          bits_reg    <= {FILTER_N{1'b0}};
          written_reg <= 1'b0;
        end else if (fclear[g]) begin
          bits_reg    <= {FILTER_N{1'b0}};
          written_reg <= 1'b0;
        end else if (mark) begin
          bits_reg    <= bits_reg | fset;
          written_reg <= 1'b1;
        end
      end

      assign filter_hit[g] = bits_reg[fold0] || bits_reg[fold1];
      assign written[g] = written_reg;
    end
  endgenerate

  // pushes
  wire [`BFT_TRIMS-1:0] trclear = trdone_valid ? (`BFT_TRIMS'd1 << trdone_id) : {`BFT_TRIMS{1'b0}};
  wire [`BFT_CIN_RQ_W-1:0] q_common = {
    t_tag_reg, t_lo0_reg, t_hi1_reg[`BFT_GMI_W-1:`BFT_EXTENT_SHIFT], t_last_reg, t_buf_reg
  };

  assign rq_push = t_valid_reg && t_is_read;
  assign rq_data = q_common;
  assign wq_push = t_write_ok;
  assign wq_data = {t_stream_reg, t_gen_reg, q_common};
  assign q_dep_valid = {dep1, dep0};
  assign q_dep_tag0 = prev_tag0;
  assign q_dep_tag1 = prev_tag1;
  assign q_trim_wait = trim_overlap & ~trclear;
  assign q_flush_wait = flush_wait;

  assign arm_valid = t_valid_reg && t_is_trim;
  assign arm_split = t_cross_reg;
  assign arm_id0 = t_trim_id0_reg;
  assign arm_id1 = t_trim_id1_reg;
  assign arm_lo0 = t_lo0_reg;
  assign arm_hi0 = t_hi0_reg;
  assign arm_count0 = t_count0_reg;
  assign arm_lo1 = t_lo1_reg;
  assign arm_hi1 = t_hi1_reg;
  assign arm_count1 = t_count1_reg;
  assign arm_flush_wait = flush_wait;

  assign chk_split = t_cross_reg;
  assign chk_lo0 = t_lo0_reg;
  assign chk_hi0 = t_hi0_reg;
  assign chk_lo1 = t_lo1_reg;
  assign chk_hi1 = t_hi1_reg;

endmodule
