// Two-port RAM for the proof: every read returns a free value, which covers
// any content the real RAM could hold
module bft_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  (* anyseq *) reg [WIDTH-1:0] any_data;

  always @(posedge clk) begin
    if (rd_en) rd_data <= any_data;
  end

endmodule
