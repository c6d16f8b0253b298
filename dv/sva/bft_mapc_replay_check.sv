// Replay engine: an MSHR is taken for replay only with a list to replay and its data in
module bft_mapc_replay_check (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] valid,
    input wire [ 2:0] mode     [0:31],
    input wire [ 6:0] count    [0:31],
    input wire        eng_valid,
    input wire [ 4:0] eng_idx
);

  localparam [2:0] MODE_WAIT = 3'd0;
  localparam [2:0] MODE_FILLED = 3'd4;
  localparam [2:0] MODE_NA_READY = 3'd6;

  integer i;

  // MSHRs that may be replayed, as of the cycle before
  reg [31:0] ready_reg;
  always @(posedge clk) begin
    for (i = 0; i < 32; i = i + 1) begin
      ready_reg[i] <= valid[i] && count[i] != 7'd0 &&
          (mode[i] == MODE_FILLED || mode[i] == MODE_NA_READY || mode[i] == MODE_WAIT);
    end
  end

  reg eng_valid_reg;
  always @(posedge clk) begin
    if (!rst_n) eng_valid_reg <= 1'b0;
    else eng_valid_reg <= eng_valid;
  end

  a_replay_has_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_valid && !eng_valid_reg |-> ready_reg[eng_idx]);

endmodule
