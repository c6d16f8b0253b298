// Completion slot of the config unit. An operation posts one completion when
// it is done. A CHECKPOINT posts a second one when its root is written, long
// after the first, and that root completion goes ahead of the current
// operation's. A DIE_RETIRE leaves the queue once its record is durable and
// posts its only completion from a slot of its own when the drain is done.
`include "bft_defs.vh"

module bft_cfg_cpl (
    input wire clk,
    input wire rst_n,

    // the current operation is done and offers its completion
    input  wire        op_done,
    input  wire [31:0] op_info,
    input  wire [ 3:0] op_status,
    input  wire [ 7:0] op_code,
    input  wire [15:0] op_seq,
    output wire        post_op,

    // a checkpoint request was taken; its root is reported later
    input  wire        root_arm,
    input  wire [15:0] root_seq,
    input  wire        ckpt_root_valid,
    input  wire [31:0] ckpt_root_info,
    output wire        root_busy,

    // a DIE_RETIRE committed; it completes once durable and drained
    input  wire        retire_arm,
    input  wire [15:0] retire_seq,
    input  wire [31:0] retire_info,
    input  wire        retire_durable,
    input  wire        retire_cancel,
    input  wire        drain_done,
    output wire        retire_busy,

    output wire                   cfgc_valid,
    input  wire                   cfgc_ready,
    output wire [`BFT_CFGC_W-1:0] cfgc_data
);

  reg root_wait_reg;
  reg root_post_reg;
  reg [15:0] root_seq_reg;
  reg [31:0] root_info_reg;
  reg cfgc_valid_reg;
  reg [`BFT_CFGC_W-1:0] cfgc_data_reg;

  reg retire_wait_reg;
  reg retire_durable_reg;
  reg retire_drained_reg;
  reg [15:0] retire_seq_reg;
  reg [31:0] retire_info_reg;

  wire cfgc_free = !cfgc_valid_reg || cfgc_ready;
  wire post_root = cfgc_free && root_post_reg;
  wire retire_ripe = retire_wait_reg && retire_durable_reg && retire_drained_reg;
  wire post_retire = cfgc_free && !root_post_reg && retire_ripe;
  assign post_op = cfgc_free && !root_post_reg && !retire_ripe && op_done;

  // retire slot
  always @(posedge clk) begin
    if (!rst_n) begin
      retire_wait_reg    <= 1'b0;
      retire_durable_reg <= 1'b0;
      retire_drained_reg <= 1'b0;
      retire_seq_reg     <= 16'd0;
      retire_info_reg    <= 32'd0;
    end else begin
      if (retire_arm) begin
        retire_wait_reg    <= 1'b1;
        retire_durable_reg <= 1'b0;
        retire_drained_reg <= 1'b0;
        retire_seq_reg     <= retire_seq;
        retire_info_reg    <= retire_info;
      end else if (post_retire || retire_cancel) begin
        retire_wait_reg <= 1'b0;
      end else begin
        if (retire_durable) retire_durable_reg <= 1'b1;
        if (drain_done && retire_wait_reg) retire_drained_reg <= 1'b1;
      end
    end
  end

  // root of a checkpoint round
  always @(posedge clk) begin
    if (!rst_n) begin
      root_wait_reg <= 1'b0;
      root_post_reg <= 1'b0;
      root_seq_reg  <= 16'd0;
      root_info_reg <= 32'd0;
    end else begin
      if (root_arm) begin
        root_wait_reg <= 1'b1;
        root_seq_reg  <= root_seq;
      end else if (root_wait_reg && ckpt_root_valid) begin
        root_wait_reg <= 1'b0;
      end

      if (root_wait_reg && ckpt_root_valid) begin
        root_post_reg <= 1'b1;
        root_info_reg <= ckpt_root_info;
      end else if (post_root) begin
        root_post_reg <= 1'b0;
      end
    end
  end

  // completion register
  always @(posedge clk) begin
    if (!rst_n) begin
      cfgc_valid_reg <= 1'b0;
      cfgc_data_reg  <= {`BFT_CFGC_W{1'b0}};
    end else if (post_root) begin
      cfgc_valid_reg <= 1'b1;
      cfgc_data_reg <= {
        root_info_reg, 3'b000, 1'b1, `BFT_CFGS_OK, `BFT_CFGOP_CHECKPOINT, root_seq_reg
      };
    end else if (post_retire) begin
      cfgc_valid_reg <= 1'b1;
      cfgc_data_reg <= {
        retire_info_reg, 3'b000, 1'b0, `BFT_CFGS_OK, `BFT_CFGOP_DIE_RETIRE, retire_seq_reg
      };
    end else if (post_op) begin
      cfgc_valid_reg <= 1'b1;
      cfgc_data_reg  <= {op_info, 3'b000, 1'b0, op_status, op_code, op_seq};
    end else if (cfgc_ready) begin
      cfgc_valid_reg <= 1'b0;
    end
  end

  assign root_busy   = root_wait_reg || root_post_reg;
  assign retire_busy = retire_wait_reg;
  assign cfgc_valid  = cfgc_valid_reg;
  assign cfgc_data   = cfgc_data_reg;

endmodule
