// One-port RAM wrapper for ASAP7 synthesis: small arrays stay in flops, larger ones tile fakeram macros
module bft_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // macro shapes: 0 flops, 1 256x256, 2 64x256, 3 2048x39, 4 256x34, 5 128x64
  localparam BITS = WIDTH * DEPTH;
  localparam KIND = (BITS <= 4096) ? 0 :
                    (DEPTH >= 2048 && WIDTH <= 80) ? 3 :
                    (WIDTH >= 128 && DEPTH <= 64) ? 2 :
                    (WIDTH >= 128) ? 1 :
                    (WIDTH <= 34) ? 4 : 5;
  localparam MACRO_DEPTH = (KIND == 1) ? 256 : (KIND == 2) ? 64 : (KIND == 3) ? 2048 :
                           (KIND == 4) ? 256 : 128;
  localparam MACRO_WIDTH = (KIND == 1) ? 256 : (KIND == 2) ? 256 : (KIND == 3) ? 39 :
                           (KIND == 4) ? 34 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS <= 1) ? 1 : $clog2(ROWS);

  generate
    if (KIND == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      always @(posedge clk) begin
        if (en) begin
          if (we) mem[addr] <= wdata;
          else rdata_reg <= mem[addr];
        end
      end
      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [COLS*MACRO_WIDTH-1:0] wide_wdata = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
      wire [COLS*MACRO_WIDTH-1:0] row_rdata[0:ROWS-1];
      wire [ROW_W-1:0] row_sel;
      reg [ROW_W-1:0] row_sel_reg;

      if (ROWS > 1) begin : g_row_sel
        assign row_sel = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign row_sel = 1'b0;
      end

      // output mux follows the row read in the previous cycle
      always @(posedge clk) begin
        if (en && !we) row_sel_reg <= row_sel;
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_ce = en && (row_sel == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [ MACRO_WIDTH-1:0] macro_rd;
          wire [ MACRO_WIDTH-1:0] macro_wd = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_ADDR_W-1:0] macro_addr = addr[MACRO_ADDR_W-1:0];
          if (KIND == 1) begin : g_m
            fakeram7_256x256 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wd),
                .rd_out(macro_rd)
            );
          end else if (KIND == 2) begin : g_m
            fakeram7_64x256 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wd),
                .rd_out(macro_rd)
            );
          end else if (KIND == 3) begin : g_m
            fakeram7_2048x39 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wd),
                .rd_out(macro_rd)
            );
          end else if (KIND == 4) begin : g_m
            fakeram7_256x34 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wd),
                .rd_out(macro_rd)
            );
          end else begin : g_m
            fakeram7_128x64 u_ram (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wd),
                .rd_out(macro_rd)
            );
          end
          assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;
        end
      end

      assign rdata = row_rdata[row_sel_reg][WIDTH-1:0];
    end
  endgenerate

endmodule
