// Retired-die mask and the checks of a DIE_RETIRE.
// bft_cfg asks for a check when it decodes the operation, commits the die at its epoch flip and
// loads the mask from the config snapshot during REPLAY. The capacity check counts the dies left
// and multiplies them by the units of one die with a shift-and-add over a few tens of cycles, so
// no multiplier sits on a path; a DIE_RETIRE is rare and waits for it in the config queue.
`include "bft_defs.vh"

module bft_wl_retire (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           6:0] reg_geom_dies,
    input  wire [           2:0] reg_geom_planes,
    input  wire [          10:0] reg_geom_blocks,
    input  wire [          11:0] reg_geom_pages,
    input  wire [          30:0] reg_user_capacity,
    // check of a DIE_RETIRE
    input  wire                  chk_valid,
    input  wire [          31:0] chk_die,
    output wire                  chk_done,
    output wire [           3:0] chk_status,
    // commit at the epoch flip, and the snapshot load of REPLAY
    input  wire                  commit_valid,
    input  wire [`BFT_DIE_W-1:0] commit_die,
    input  wire                  load_valid,
    input  wire [ `BFT_DIES-1:0] load_mask,
    input  wire                  drain_busy,
    output wire [ `BFT_DIES-1:0] retired_mask
);

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_COUNT = 3'd1;
  localparam [2:0] C_MUL = 3'd2;
  localparam [2:0] C_CHECK = 3'd3;
  localparam [2:0] C_DONE = 3'd4;

  // units per die are at most 4 x 1,024 x 4,094 x 4, under 2^26; the product with the dies left
  // stays under 2^33
  localparam PW = 34;

  reg [`BFT_DIES-1:0] mask_reg;
  reg [2:0] state_reg;
  reg [3:0] status_reg;
  reg [2:0] count_step_reg;
  reg [6:0] retired_reg;
  reg [1:0] phase_reg;
  reg [PW-1:0] mul_a_reg;
  reg [11:0] mul_b_reg;
  reg [PW-1:0] acc_reg;
  reg [7:0] left_reg;

  // retired dies among eight mask bits a cycle
  wire [7:0] count_bits = mask_reg[count_step_reg*8+:8];
  wire [3:0] count_add = {3'd0, count_bits[0]} + {3'd0, count_bits[1]} + {3'd0, count_bits[2]} +
                         {3'd0, count_bits[3]} + {3'd0, count_bits[4]} + {3'd0, count_bits[5]} +
                         {3'd0, count_bits[6]} + {3'd0, count_bits[7]};

  wire [PW-1:0] acc_sum = acc_reg + (mul_b_reg[0] ? mul_a_reg : {PW{1'b0}});
  wire mul_last = (mul_b_reg >> 1) == 12'd0;
  wire [7:0] left_next = {1'b0, reg_geom_dies} - 8'd1 - {1'b0, retired_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg   <= {`BFT_DIES{1'b0}};
      state_reg  <= C_IDLE;
      status_reg <= `BFT_CFGS_OK;
    end else begin
      if (load_valid) mask_reg <= load_mask;
      else if (commit_valid) mask_reg[commit_die] <= 1'b1;

      case (state_reg)
        C_IDLE: begin
          if (chk_valid) begin
            state_reg <= C_DONE;
            if (chk_die >= {25'd0, reg_geom_dies}) begin
              status_reg <= `BFT_CFGS_BAD_ARG;
            end else if (mask_reg[chk_die[`BFT_DIE_W-1:0]]) begin
              status_reg <= `BFT_CFGS_BAD_STATE;
            end else begin
              status_reg     <= `BFT_CFGS_OK;
              count_step_reg <= 3'd0;
              retired_reg    <= 7'd0;
              state_reg      <= C_COUNT;
            end
          end
        end

        C_COUNT: begin
          retired_reg    <= retired_reg + {3'd0, count_add};
          count_step_reg <= count_step_reg + 3'd1;
          if (count_step_reg == 3'd7) begin
            phase_reg <= 2'd0;
            mul_a_reg <= {{(PW - 14) {1'b0}}, reg_geom_pages, 2'b00};
            mul_b_reg <= {1'b0, reg_geom_blocks};
            acc_reg   <= {PW{1'b0}};
            state_reg <= C_MUL;
          end
        end

        // pages x 4, then x blocks, x planes and x dies left, one multiplier bit a cycle
        C_MUL: begin
          if (phase_reg == 2'd0) left_reg <= left_next;
          acc_reg   <= acc_sum;
          mul_a_reg <= mul_a_reg << 1;
          mul_b_reg <= mul_b_reg >> 1;
          if (mul_last) begin
            phase_reg <= phase_reg + 2'd1;
            mul_a_reg <= acc_sum;
            acc_reg   <= {PW{1'b0}};
            if (phase_reg == 2'd0) begin
              mul_b_reg <= {9'd0, reg_geom_planes};
            end else if (phase_reg == 2'd1) begin
              mul_b_reg <= {4'd0, left_reg[7] ? 8'd0 : left_reg};
            end else begin
              acc_reg   <= acc_sum;
              state_reg <= C_CHECK;
            end
          end
        end

        // fewer than two dies left, or the user capacity past what they hold
        C_CHECK: begin
          state_reg <= C_DONE;
          if (left_reg[7] || (left_reg < 8'd2) || ({{(PW - 31) {1'b0}}, reg_user_capacity} > acc_reg))
            status_reg <= `BFT_CFGS_NO_CAPACITY;
          else if (drain_busy) status_reg <= `BFT_CFGS_BUSY;
        end

        default: state_reg <= C_IDLE;
      endcase
    end
  end

  assign chk_done     = state_reg == C_DONE;
  assign chk_status   = status_reg;
  assign retired_mask = mask_reg;

endmodule
