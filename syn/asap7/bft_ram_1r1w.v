// Two-port RAM wrapper for ASAP7 synthesis: small arrays stay in flops, larger ones tile fakeregfile macros
module bft_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  localparam BITS = WIDTH * DEPTH;
  localparam USE_MACRO = (BITS > 4096);
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS <= 1) ? 1 : $clog2(ROWS);

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;
      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
        if (rd_en) rd_data_reg <= mem[rd_addr];
      end
      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [COLS*MACRO_WIDTH-1:0] wide_wdata = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      wire [COLS*MACRO_WIDTH-1:0] row_rdata[0:ROWS-1];
      wire [ROW_W-1:0] rd_row;
      wire [ROW_W-1:0] wr_row;
      reg [ROW_W-1:0] rd_row_reg;

      if (ROWS > 1) begin : g_row_sel
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign rd_row = 1'b0;
        assign wr_row = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) rd_row_reg <= rd_row;
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] macro_rd;
          if (MACRO_DEPTH == 64) begin : g_m
            fakeregfile_64x64 u_ram (
                .rclk(clk),
                .wclk(clk),
                .ren_in(rd_en && rd_row == r),
                .raddr_in(rd_addr[MACRO_ADDR_W-1:0]),
                .rdata_out(macro_rd),
                .wen_in(wr_en && wr_row == r),
                .waddr_in(wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_m
            fakeregfile_128x64 u_ram (
                .rclk(clk),
                .wclk(clk),
                .ren_in(rd_en && rd_row == r),
                .raddr_in(rd_addr[MACRO_ADDR_W-1:0]),
                .rdata_out(macro_rd),
                .wen_in(wr_en && wr_row == r),
                .waddr_in(wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
          assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;
        end
      end

      assign rd_data = row_rdata[rd_row_reg][WIDTH-1:0];
    end
  endgenerate

endmodule
