// One-port RAM of the bucket rows for the proof: a read returns free values
// in the bits of superblocks 0 to 7 and zero above, which covers any row
// that the index can build from those superblocks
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
    output reg  [ WIDTH-1:0] rdata
);

  (* anyseq *) reg [7:0] any_data;

  always @(posedge clk) begin
    if (en && !we) rdata <= {{(WIDTH - 8) {1'b0}}, any_data};
  end

endmodule
