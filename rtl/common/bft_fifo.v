// Synchronous FIFO, first-word fall-through: flops, or a two-port RAM past 4,096 bits
module bft_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] count
);

  // Arrays over 4,096 bits must sit in RAM macros. The RAM version adds one
  // cycle from an empty FIFO to m_valid and keeps the same capacity.
  localparam USE_RAM = (WIDTH * DEPTH > 4096) && (DEPTH > 2) && ((DEPTH & (DEPTH - 1)) == 0);

  generate
    if (USE_RAM) begin : g_ram
      wire [ADDR_W+1:0] ram_count;

      bft_fifo_ram #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (ram_count)
      );

      // the count never passes DEPTH, so its top bit is always clear
      assign count = ram_count[ADDR_W:0];
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_top = ram_count[ADDR_W+1];
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [ADDR_W-1:0] wr_ptr_reg;
      reg [ADDR_W-1:0] rd_ptr_reg;
      reg [ADDR_W:0] count_reg;

      wire push = s_valid && s_ready;
      wire pop = m_valid && m_ready;

      assign s_ready = (count_reg != DEPTH[ADDR_W:0]);
      assign m_valid = (count_reg != {(ADDR_W + 1) {1'b0}});
      assign m_data  = mem_reg[rd_ptr_reg];
      assign count   = count_reg;

      function [ADDR_W-1:0] next_ptr;
        input [ADDR_W-1:0] ptr;
        begin
          if (ptr == DEPTH[ADDR_W-1:0] - 1'b1 || DEPTH == 1) next_ptr = {ADDR_W{1'b0}};
          else next_ptr = ptr + 1'b1;
        end
      endfunction

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg <= {ADDR_W{1'b0}};
          rd_ptr_reg <= {ADDR_W{1'b0}};
          count_reg  <= {(ADDR_W + 1) {1'b0}};
        end else begin
          if (push) wr_ptr_reg <= next_ptr(wr_ptr_reg);
          if (pop) rd_ptr_reg <= next_ptr(rd_ptr_reg);
          if (push && !pop) count_reg <= count_reg + 1'b1;
          else if (pop && !push) count_reg <= count_reg - 1'b1;
        end
      end

      // storage holds data only, so it needs no reset
      always @(posedge clk) begin
        if (push) mem_reg[wr_ptr_reg] <= s_data;
      end
    end
  endgenerate

endmodule
