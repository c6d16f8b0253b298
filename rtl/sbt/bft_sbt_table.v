// Superblock table: one 112-bit row per superblock in a two-port RAM, updated by a
// read-modify-write pipeline that takes one operation a cycle. An operation is registered in
// stage zero, which reads the row, so the RAM address comes from a flop and not from the
// arbitration. The row lands in stage one and is modified and written in stage two. An
// operation that follows another on the same superblock within two cycles takes the newer
// row from stage two or from the row just written instead of the stale RAM data. Rows never
// written since reset or the last format read as their format value, held as a 1,024-bit
// live mask. Stage three presents each written row with its old value to the victim index.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_sbt_table #(
    parameter [15:0] AGE_T1 = 16'd16,
    parameter [15:0] AGE_T2 = 16'd128,
    parameter [15:0] AGE_T3 = 16'd1024
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          10:0] geom_blocks,
    input  wire                  formatted,
    input  wire                  fmt_clear,
    input  wire [          15:0] now,
    input  wire                  op_valid,
    input  wire [`BFT_STO_W-1:0] op_code,
    input  wire [ `BFT_SB_W-1:0] op_sb,
    input  wire [`BFT_STA_W-1:0] op_arg,
    output wire                  res_valid,
    output wire [`BFT_STO_W-1:0] res_op,
    output wire [ `BFT_SB_W-1:0] res_sb,
    output wire [`BFT_SBE_W-1:0] res_old,
    output wire [`BFT_SBE_W-1:0] res_new,
    output wire                  wb_valid,
    output wire [`BFT_STO_W-1:0] wb_op,
    output wire [ `BFT_SB_W-1:0] wb_sb,
    output wire [`BFT_SBE_W-1:0] wb_old,
    output wire [`BFT_SBE_W-1:0] wb_new,
    output wire                  busy
);

  localparam SBS = `BFT_SBS;
  localparam VW = `BFT_VCOUNT_W;
  localparam PW = `BFT_PEND_W;

  reg  [       SBS-1:0] live_reg;

  reg                   s0_valid_reg;
  reg  [`BFT_STO_W-1:0] s0_op_reg;
  reg  [ `BFT_SB_W-1:0] s0_sb_reg;
  reg  [`BFT_STA_W-1:0] s0_arg_reg;

  reg                   s1_valid_reg;
  reg  [`BFT_STO_W-1:0] s1_op_reg;
  reg  [ `BFT_SB_W-1:0] s1_sb_reg;
  reg  [`BFT_STA_W-1:0] s1_arg_reg;

  reg                   s2_valid_reg;
  reg  [`BFT_STO_W-1:0] s2_op_reg;
  reg  [ `BFT_SB_W-1:0] s2_sb_reg;
  // an argument uses only the fields of its operation
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`BFT_STA_W-1:0] s2_arg_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [`BFT_SBE_W-1:0] s2_old_reg;

  reg                   s3_valid_reg;
  reg  [`BFT_STO_W-1:0] s3_op_reg;
  reg  [ `BFT_SB_W-1:0] s3_sb_reg;
  reg  [`BFT_SBE_W-1:0] s3_old_reg;
  reg  [`BFT_SBE_W-1:0] s3_row_reg;

  wire [`BFT_SBE_W-1:0] ram_row;
  reg  [`BFT_SBE_W-1:0] s2_new;
  wire                  s2_write = s2_valid_reg && (s2_op_reg != `BFT_STO_READ);

  bft_ram_1r1w #(
      .WIDTH(`BFT_SBE_W),
      .DEPTH(SBS)
  ) u_rows (
      .clk    (clk),
      .rd_en  (s0_valid_reg),
      .rd_addr(s0_sb_reg),
      .rd_data(ram_row),
      .wr_en  (s2_write),
      .wr_addr(s2_sb_reg),
      .wr_data(s2_new)
  );

  // -------------------------------------------------------------------------
  // Stage one: row from RAM, format value or forwarding
  // -------------------------------------------------------------------------
  reg [`BFT_SBE_W-1:0] format_row;
  always @(*) begin
    format_row = {`BFT_SBE_W{1'b0}};
    if (formatted && s1_sb_reg != {`BFT_SB_W{1'b0}} && {1'b0, s1_sb_reg} < geom_blocks) begin
      format_row[`BFT_SBE_STATE]   = `BFT_SBS_FREE;
      format_row[`BFT_SBE_UNCLEAN] = 1'b1;
    end else begin
      format_row[`BFT_SBE_STATE] = `BFT_SBS_RESERVED;
    end
  end

  reg [`BFT_SBE_W-1:0] s1_row;
  always @(*) begin
    if (s2_valid_reg && s2_sb_reg == s1_sb_reg) s1_row = s2_new;
    else if (s3_valid_reg && s3_sb_reg == s1_sb_reg) s1_row = s3_row_reg;
    else if (live_reg[s1_sb_reg]) s1_row = ram_row;
    else s1_row = format_row;
  end

  // -------------------------------------------------------------------------
  // Stage two: modify
  // -------------------------------------------------------------------------
  // age class of the close time; a class only ever rises within one life of the row
  wire [15:0] age = now - s2_old_reg[`BFT_SBE_CLOSE];
  wire [`BFT_AGE_W-1:0] age_now = (age >= AGE_T3) ? 2'd3 :
                                  (age >= AGE_T2) ? 2'd2 :
                                  (age >= AGE_T1) ? 2'd1 : 2'd0;
  wire [`BFT_AGE_W-1:0] age_old = s2_old_reg[`BFT_SBE_AGE];
  wire [`BFT_AGE_W-1:0] age_max = (age_now > age_old) ? age_now : age_old;
  wire [VW-1:0] count_one = {{(VW - 1) {1'b0}}, 1'b1};

  wire [VW:0] count_sum = {1'b0, s2_old_reg[`BFT_SBE_VCOUNT]} + {1'b0, s2_arg_reg[`BFT_STA_AMOUNT]};
  wire count_max = s2_old_reg[`BFT_SBE_VCOUNT] == {VW{1'b1}};
  wire count_zero = s2_old_reg[`BFT_SBE_VCOUNT] == {VW{1'b0}};
  wire pend_max = s2_old_reg[`BFT_SBE_PEND] == {PW{1'b1}};
  wire pend_zero = s2_old_reg[`BFT_SBE_PEND] == {PW{1'b0}};
  wire ecount_max = s2_old_reg[`BFT_SBE_ECOUNT] == {`BFT_ECOUNT_W{1'b1}};
  wire [15:0] ecount_inc = s2_old_reg[`BFT_SBE_ECOUNT] + {15'd0, !ecount_max};
  wire        sset_match = ((s2_old_reg[`BFT_SBE_STATE] == `BFT_SBS_CLOSED) ||
                            (s2_old_reg[`BFT_SBE_STATE] == `BFT_SBS_VICTIM)) &&
                           (s2_old_reg[`BFT_SBE_ECOUNT] == s2_arg_reg[`BFT_STA_ECOUNT]);

  always @(*) begin
    s2_new = s2_old_reg;
    s2_new[`BFT_SBE_AGE] = age_max;
    case (s2_op_reg)
      `BFT_STO_INC: begin
        if (!count_max) s2_new[`BFT_SBE_VCOUNT] = s2_old_reg[`BFT_SBE_VCOUNT] + count_one;
      end
      `BFT_STO_DEC: begin
        if (!count_zero) s2_new[`BFT_SBE_VCOUNT] = s2_old_reg[`BFT_SBE_VCOUNT] - count_one;
      end
      `BFT_STO_FLIP: begin
        if (!pend_max) s2_new[`BFT_SBE_PEND] = s2_old_reg[`BFT_SBE_PEND] + 13'd1;
      end
      `BFT_STO_LAND: begin
        if (!count_max) s2_new[`BFT_SBE_VCOUNT] = s2_old_reg[`BFT_SBE_VCOUNT] + count_one;
        if (!pend_zero) s2_new[`BFT_SBE_PEND] = s2_old_reg[`BFT_SBE_PEND] - 13'd1;
      end
      `BFT_STO_MISS: begin
        if (!pend_zero) s2_new[`BFT_SBE_PEND] = s2_old_reg[`BFT_SBE_PEND] - 13'd1;
      end
      `BFT_STO_ADD: begin
        s2_new[`BFT_SBE_VCOUNT] = count_sum[VW] ? {VW{1'b1}} : count_sum[VW-1:0];
      end
      `BFT_STO_CLOSE: begin
        if (s2_arg_reg[`BFT_STA_SSET]) begin
          if (sset_match) begin
            s2_new[`BFT_SBE_SUM_OK]  = 1'b1;
            s2_new[`BFT_SBE_SUM_PUA] = s2_arg_reg[`BFT_STA_SUM_PUA];
          end
        end else if (s2_arg_reg[`BFT_STA_KEEP]) begin
          if (s2_old_reg[`BFT_SBE_STATE] == `BFT_SBS_VICTIM)
            s2_new[`BFT_SBE_STATE] = `BFT_SBS_CLOSED;
        end else begin
          s2_new[`BFT_SBE_STATE]   = s2_arg_reg[`BFT_STA_STATE];
          s2_new[`BFT_SBE_CLOSE]   = s2_arg_reg[`BFT_STA_TIME];
          s2_new[`BFT_SBE_AGE]     = 2'd0;
          s2_new[`BFT_SBE_SUM_OK]  = s2_arg_reg[`BFT_STA_SUM_OK];
          s2_new[`BFT_SBE_SUM_PUA] = s2_arg_reg[`BFT_STA_SUM_PUA];
        end
      end
      `BFT_STO_TAKE: begin
        s2_new[`BFT_SBE_STATE] = s2_old_reg[`BFT_SBE_UNCLEAN] ? `BFT_SBS_ERASING : `BFT_SBS_OPEN;
      end
      `BFT_STO_ERASED: begin
        s2_new[`BFT_SBE_STATE]   = `BFT_SBS_OPEN;
        s2_new[`BFT_SBE_UNCLEAN] = 1'b0;
        s2_new[`BFT_SBE_ECOUNT]  = ecount_inc;
      end
      `BFT_STO_RETIRE: begin
        s2_new[`BFT_SBE_STATE]   = `BFT_SBS_RETIRED;
        s2_new[`BFT_SBE_UNCLEAN] = 1'b0;
      end
      `BFT_STO_LOAD: begin
        s2_new = {`BFT_SBE_W{1'b0}};
        // the round that REPLAY writes replaces every older map/journal superblock
        s2_new[`BFT_SBE_STATE] = (s2_arg_reg[`BFT_STA_STATE] == `BFT_SBS_MAPJ) ? `BFT_SBS_CLOSED :
                                 s2_arg_reg[`BFT_STA_STATE];
        s2_new[`BFT_SBE_UNCLEAN] = s2_arg_reg[`BFT_STA_UNCLEAN];
        s2_new[`BFT_SBE_ECOUNT] = s2_arg_reg[`BFT_STA_ECOUNT];
        s2_new[`BFT_SBE_CLOSE] = now;
        s2_new[`BFT_SBE_SUM_OK] = s2_arg_reg[`BFT_STA_SUM_OK];
        s2_new[`BFT_SBE_SUM_PUA] = s2_arg_reg[`BFT_STA_SUM_PUA];
      end
      `BFT_STO_SELECT: begin
        if (s2_old_reg[`BFT_SBE_STATE] == `BFT_SBS_CLOSED && pend_zero)
          s2_new[`BFT_SBE_STATE] = `BFT_SBS_VICTIM;
      end
      `BFT_STO_GC_START: begin
        s2_new[`BFT_SBE_STATE] = `BFT_SBS_ERASING;
      end
      `BFT_STO_GC_FREE: begin
        s2_new[`BFT_SBE_STATE]   = `BFT_SBS_FREE;
        s2_new[`BFT_SBE_UNCLEAN] = 1'b0;
        s2_new[`BFT_SBE_VCOUNT]  = {VW{1'b0}};
        s2_new[`BFT_SBE_PEND]    = {PW{1'b0}};
        s2_new[`BFT_SBE_ECOUNT]  = ecount_inc;
      end
      default: ;
    endcase
  end

  // -------------------------------------------------------------------------
  // Pipeline registers
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      live_reg     <= {SBS{1'b0}};
    end else begin
      s0_valid_reg <= op_valid;
      s1_valid_reg <= s0_valid_reg;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_write;
      if (fmt_clear) live_reg <= {SBS{1'b0}};
      else if (s2_write) live_reg[s2_sb_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    s0_op_reg  <= op_code;
    s0_sb_reg  <= op_sb;
    s0_arg_reg <= op_arg;
    s1_op_reg  <= s0_op_reg;
    s1_sb_reg  <= s0_sb_reg;
    s1_arg_reg <= s0_arg_reg;
    s2_op_reg  <= s1_op_reg;
    s2_sb_reg  <= s1_sb_reg;
    s2_arg_reg <= s1_arg_reg;
    s2_old_reg <= s1_row;
    s3_op_reg  <= s2_op_reg;
    s3_sb_reg  <= s2_sb_reg;
    s3_old_reg <= s2_old_reg;
    s3_row_reg <= s2_new;
  end

  assign res_valid = s2_valid_reg;
  assign res_op    = s2_op_reg;
  assign res_sb    = s2_sb_reg;
  assign res_old   = s2_old_reg;
  assign res_new   = s2_new;
  assign wb_valid  = s3_valid_reg;
  assign wb_op     = s3_op_reg;
  assign wb_sb     = s3_sb_reg;
  assign wb_old    = s3_old_reg;
  assign wb_new    = s3_row_reg;
  assign busy      = s0_valid_reg || s1_valid_reg || s2_valid_reg || s3_valid_reg;

endmodule
