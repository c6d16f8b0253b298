// Superblock table: one 64-bit row per superblock in a two-port RAM, updated by a
// read-modify-write pipeline that takes one operation a cycle. The row is read in the issue
// cycle, lands in stage one and is modified and written in stage two. An operation that
// follows another on the same superblock within two cycles takes the newer row from stage
// two or from the row just written instead of the stale RAM data. Rows never written since
// reset or the last format read as their format value, held as a 1,024-bit live mask.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_sbt_table (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          10:0] geom_blocks,
    input  wire                  formatted,
    input  wire                  fmt_clear,
    input  wire                  op_valid,
    input  wire [`BFT_STO_W-1:0] op_code,
    input  wire [ `BFT_SB_W-1:0] op_sb,
    input  wire [          15:0] op_arg,
    output wire                  res_valid,
    output wire [`BFT_STO_W-1:0] res_op,
    output wire [ `BFT_SB_W-1:0] res_sb,
    output wire [`BFT_SBE_W-1:0] res_old,
    output wire [`BFT_SBE_W-1:0] res_new,
    output wire                  busy
);

  localparam SBS = `BFT_SBS;

  reg  [       SBS-1:0] live_reg;

  reg                   s1_valid_reg;
  reg  [`BFT_STO_W-1:0] s1_op_reg;
  reg  [ `BFT_SB_W-1:0] s1_sb_reg;
  reg  [          15:0] s1_arg_reg;

  reg                   s2_valid_reg;
  reg  [`BFT_STO_W-1:0] s2_op_reg;
  reg  [ `BFT_SB_W-1:0] s2_sb_reg;
  reg  [          15:0] s2_arg_reg;
  reg  [`BFT_SBE_W-1:0] s2_old_reg;

  reg                   s3_valid_reg;
  reg  [ `BFT_SB_W-1:0] s3_sb_reg;
  reg  [`BFT_SBE_W-1:0] s3_row_reg;

  wire [`BFT_SBE_W-1:0] ram_row;
  reg  [`BFT_SBE_W-1:0] s2_new;
  wire                  s2_write = s2_valid_reg && (s2_op_reg != `BFT_STO_READ);

  bft_ram_1r1w #(
      .WIDTH(`BFT_SBE_W),
      .DEPTH(SBS)
  ) u_rows (
      .clk    (clk),
      .rd_en  (op_valid),
      .rd_addr(op_sb),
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
  always @(*) begin
    s2_new = s2_old_reg;
    case (s2_op_reg)
      `BFT_STO_INC: begin
        if (s2_old_reg[`BFT_SBE_VCOUNT] != {`BFT_VCOUNT_W{1'b1}})
          s2_new[`BFT_SBE_VCOUNT] = s2_old_reg[`BFT_SBE_VCOUNT] + 20'd1;
      end
      `BFT_STO_DEC: begin
        if (s2_old_reg[`BFT_SBE_VCOUNT] != {`BFT_VCOUNT_W{1'b0}})
          s2_new[`BFT_SBE_VCOUNT] = s2_old_reg[`BFT_SBE_VCOUNT] - 20'd1;
      end
      `BFT_STO_CLOSE: begin
        s2_new[`BFT_SBE_STATE] = `BFT_SBS_CLOSED;
        s2_new[`BFT_SBE_CLOSE] = s2_arg_reg;
      end
      `BFT_STO_TAKE: begin
        s2_new[`BFT_SBE_STATE] = s2_old_reg[`BFT_SBE_UNCLEAN] ? `BFT_SBS_ERASING : `BFT_SBS_OPEN;
      end
      `BFT_STO_ERASED: begin
        s2_new[`BFT_SBE_STATE]   = `BFT_SBS_OPEN;
        s2_new[`BFT_SBE_UNCLEAN] = 1'b0;
        if (s2_old_reg[`BFT_SBE_ECOUNT] != {`BFT_ECOUNT_W{1'b1}})
          s2_new[`BFT_SBE_ECOUNT] = s2_old_reg[`BFT_SBE_ECOUNT] + 16'd1;
      end
      `BFT_STO_RETIRE: begin
        s2_new[`BFT_SBE_STATE]   = `BFT_SBS_RETIRED;
        s2_new[`BFT_SBE_UNCLEAN] = 1'b0;
      end
      default: s2_new = s2_old_reg;
    endcase
  end

  // -------------------------------------------------------------------------
  // Pipeline registers
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      live_reg     <= {SBS{1'b0}};
    end else begin
      s1_valid_reg <= op_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_write;
      if (fmt_clear) live_reg <= {SBS{1'b0}};
      else if (s2_write) live_reg[s2_sb_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    s1_op_reg  <= op_code;
    s1_sb_reg  <= op_sb;
    s1_arg_reg <= op_arg;
    s2_op_reg  <= s1_op_reg;
    s2_sb_reg  <= s1_sb_reg;
    s2_arg_reg <= s1_arg_reg;
    s2_old_reg <= s1_row;
    s3_sb_reg  <= s2_sb_reg;
    s3_row_reg <= s2_new;
  end

  assign res_valid = s2_valid_reg;
  assign res_op    = s2_op_reg;
  assign res_sb    = s2_sb_reg;
  assign res_old   = s2_old_reg;
  assign res_new   = s2_new;
  assign busy      = s1_valid_reg || s2_valid_reg;

endmodule
