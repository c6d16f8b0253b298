// One held read port of the bad maps.
// A request stays high until its done pulse and is blocked from a second answer until it drops,
// so each valid period is answered exactly once. The row is captured the cycle after the read
// and held until the next answer.
`include "bft_defs.vh"

module bft_sbt_badport (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     req_valid,
    // the port is closed or a reader ahead of this one wants the RAM
    input  wire                     req_hold,
    output wire                     brd_valid,
    input  wire                     brd_ready,
    input  wire [`BFT_BADMAP_W-1:0] brd_map,
    output wire                     done,
    output wire [`BFT_BADMAP_W-1:0] map
);

  reg                     cap_reg;
  reg                     done_reg;
  reg                     block_reg;
  reg [`BFT_BADMAP_W-1:0] map_reg;

  assign brd_valid = req_valid && !req_hold && !block_reg && !cap_reg && !done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_reg   <= 1'b0;
      done_reg  <= 1'b0;
      block_reg <= 1'b0;
    end else begin
      cap_reg  <= brd_valid && brd_ready;
      done_reg <= cap_reg;
      if (done_reg) block_reg <= 1'b1;
      else if (!req_valid) block_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cap_reg) map_reg <= brd_map;
  end

  assign done = done_reg;
  assign map  = map_reg;

endmodule
