// Checkpoint round control, round start only
//
// A CHECKPOINT appends a CKPT_START record, whose unit is forced out, and
// reports the append count that makes it durable. The page copy, directory
// and root writes of the round are not built, so once the start record is
// durable we answer the root report with UNSUPPORTED and no root sequence.
`include "bft_defs.vh"

module bft_jrnl_ckpt (
    input wire clk,
    input wire rst_n,
    input wire blocked,

    input  wire        ckpt_req_valid,
    output wire        ckpt_req_ready,
    output reg         ckpt_start_valid,
    output reg  [31:0] ckpt_start_count,
    output reg         ckpt_root_valid,
    output reg  [31:0] ckpt_root_info,

    output wire                  ckrec_valid,
    input  wire                  ckrec_ready,
    output wire [`BFT_REC_W-1:0] ckrec_data,

    input  wire [31:0] append_count,
    input  wire [31:0] durable_count,
    output wire        busy
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RECORD = 3'd1;
  localparam [2:0] ST_COUNT = 3'd2;
  localparam [2:0] ST_DURABLE = 3'd3;

  reg [ 2:0] state_reg;
  reg [31:0] round_reg;

  assign busy = (state_reg != ST_IDLE);
  assign ckpt_req_ready = rst_n && (state_reg == ST_IDLE) && !blocked;
  assign ckrec_valid = (state_reg == ST_RECORD);
  assign ckrec_data = {1'b0, `BFT_RT_CKPT_START, 16'd0, round_reg, `BFT_SB_W'd0};

  // only the sign of the wrapping distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] durable_gap = durable_count - ckpt_start_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      round_reg        <= 32'd0;
      ckpt_start_valid <= 1'b0;
      ckpt_start_count <= 32'd0;
      ckpt_root_valid  <= 1'b0;
      ckpt_root_info   <= 32'd0;
    end else begin
      ckpt_start_valid <= 1'b0;
      ckpt_root_valid  <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (ckpt_req_valid && ckpt_req_ready) state_reg <= ST_RECORD;
        end
        ST_RECORD: begin
          if (ckrec_ready) state_reg <= ST_COUNT;
        end
        // the append count moves the cycle after the record was taken
        ST_COUNT: begin
          ckpt_start_valid <= 1'b1;
          ckpt_start_count <= append_count;
          round_reg        <= round_reg + 32'd1;
          state_reg        <= ST_DURABLE;
        end
        ST_DURABLE: begin
          if (!durable_gap[31]) begin
            ckpt_root_valid <= 1'b1;
            ckpt_root_info  <= {`BFT_CFGS_UNSUPPORTED, 28'd0};
            state_reg       <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
