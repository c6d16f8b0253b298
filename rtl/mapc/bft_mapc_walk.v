// Map cache walk for CLEAN_ALL and INVAL_ALL. The operation closes the client
// ports, waits for every MSHR to drain, then either visits each set once and
// sends every dirty line through the pipeline as a write-back step, or drops
// every line at once. Its result leaves once every write has its response.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc_walk (
    input wire clk,
    input wire rst_n,

    // start and barrier
    input  wire                       client_global,
    input  wire                       walk_start,
    input  wire                       walk_clean,
    input  wire [`BFT_MAPC_OPB_W-1:0] start_opb,
    output reg                        barrier,

    // drain and write state
    input wire mshr_busy,
    input wire writes_idle,
    input wire walk_in_pipe,

    // dirty lines of the visited set
    output reg  [`BFT_MAPC_SET_W-1:0] walk_set,
    input  wire [                7:0] walk_dirty,

    // steps and the result into arbitration
    output reg                        step_valid,
    output reg  [`BFT_MAPC_WAY_W-1:0] step_way,
    input  wire                       step_take,
    output wire                       res_valid,
    input  wire                       res_take,
    output reg  [`BFT_MAPC_OPB_W-1:0] res_opb,

    output reg inval
);

  localparam SETW = `BFT_MAPC_SET_W;
  localparam WAYW = `BFT_MAPC_WAY_W;

  localparam WALK_IDLE = 3'd0;
  localparam WALK_DRAIN = 3'd1;
  localparam WALK_SCAN = 3'd2;
  localparam WALK_WAITB = 3'd3;
  localparam WALK_RESULT = 3'd4;

  integer i;

  reg [2:0] state_reg;
  reg [7:0] mask_reg;
  reg loaded_reg;
  reg clean_reg;

  assign res_valid = state_reg == WALK_RESULT;

  always @(*) begin
    step_valid = state_reg == WALK_SCAN && loaded_reg && mask_reg != 8'd0;
    step_way   = {WAYW{1'b0}};
    for (i = 7; i >= 0; i = i - 1) begin
      if (mask_reg[i]) step_way = i[WAYW-1:0];
    end
    inval = state_reg == WALK_DRAIN && !mshr_busy && !clean_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= WALK_IDLE;
      loaded_reg <= 1'b0;
      clean_reg  <= 1'b0;
      walk_set   <= {SETW{1'b0}};
      mask_reg   <= 8'd0;
      barrier    <= 1'b0;
    end else begin
      if (client_global) barrier <= 1'b1;
      case (state_reg)
        WALK_IDLE: begin
          if (walk_start) begin
            state_reg <= WALK_DRAIN;
            clean_reg <= walk_clean;
          end
        end
        WALK_DRAIN: begin
          if (!mshr_busy) begin
            state_reg  <= clean_reg ? WALK_SCAN : WALK_WAITB;
            walk_set   <= {SETW{1'b0}};
            loaded_reg <= 1'b0;
          end
        end
        WALK_SCAN: begin
          if (!loaded_reg) begin
            mask_reg   <= walk_dirty;
            loaded_reg <= 1'b1;
          end else if (mask_reg != 8'd0) begin
            if (step_take) mask_reg[step_way] <= 1'b0;
          end else if (walk_set == {SETW{1'b1}}) begin
            state_reg <= WALK_WAITB;
          end else begin
            walk_set   <= walk_set + 1'b1;
            loaded_reg <= 1'b0;
          end
        end
        WALK_WAITB: begin
          if (writes_idle && !walk_in_pipe) state_reg <= WALK_RESULT;
        end
        default: begin
          if (res_take) begin
            state_reg <= WALK_IDLE;
            barrier   <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_start) res_opb <= start_opb;
  end

endmodule
