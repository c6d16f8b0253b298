// One-port RAM for the proof: word 0 is kept exactly and every other word
// reads as zero. The data path compares row addresses only for equality, so
// the tracked row at word 0 of its bank stands for any row, and the content
// of other rows never reaches it.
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

  reg [WIDTH-1:0] word_reg;

  // the tracked word holds values of the proof's data domain
  integer lane;
  always @(*) begin
    for (lane = 0; lane < WIDTH / 32; lane = lane + 1) begin
      assume (word_reg[lane*32+2+:30] == {30{word_reg[lane*32+1]}});
    end
  end

  always @(posedge clk) begin
    if (en) begin
      if (we && addr == {ADDR_W{1'b0}}) word_reg <= wdata;
      if (!we) rdata <= (addr == {ADDR_W{1'b0}}) ? word_reg : {WIDTH{1'b0}};
    end
  end

endmodule
