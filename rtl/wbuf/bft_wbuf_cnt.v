// Write-buffer count port: pending-flip notices ahead of flip results and trim decrements
`include "bft_defs.vh"

module bft_wbuf_cnt (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  active,
    input  wire                  flip_push,
    input  wire [ `BFT_SB_W-1:0] flip_sb,
    output wire                  flip_room,
    input  wire                  pair_push,
    input  wire                  pair_first,
    input  wire                  pair_miss,
    input  wire [ `BFT_SB_W-1:0] pair_first_sb,
    input  wire                  pair_dec,
    input  wire [ `BFT_SB_W-1:0] pair_dec_sb,
    output wire [           3:0] pair_count,
    output wire                  wcnt_valid,
    input  wire                  wcnt_ready,
    output wire [ `BFT_SB_W-1:0] wcnt_sb,
    output wire [`BFT_WCO_W-1:0] wcnt_op,
    output reg  [          15:0] flips_counted,
    output reg  [          15:0] pairs_queued,
    output reg  [          15:0] pairs_sent
);

  localparam FLIP_DEPTH = 4;
  localparam PAIR_DEPTH = 8;
  localparam PAIR_W = 3 + 2 * `BFT_SB_W;

  // A FLIP is pushed when its CAS leaves the flip queue, many cycles before
  // that CAS can return, so serving FLIPs first keeps every pending count of
  // the superblock table at or above zero. An offer that waits keeps its
  // choice, as the port must hold its payload.
  wire [`BFT_SB_W-1:0] fh_sb;
  wire                 fh_valid;
  wire [          2:0] fh_count;
  wire                 fh_push_ready;
  wire                 wcnt_fire = wcnt_valid && wcnt_ready;
  reg                  hold_reg;
  reg                  hold_flip_reg;
  wire                 take_flip = hold_reg ? hold_flip_reg : fh_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg      <= 1'b0;
      hold_flip_reg <= 1'b0;
    end else begin
      hold_reg      <= wcnt_valid && !wcnt_ready;
      hold_flip_reg <= take_flip;
    end
  end

  bft_fifo #(
      .WIDTH(`BFT_SB_W),
      .DEPTH(FLIP_DEPTH)
  ) u_flip_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(flip_push),
      .s_ready(fh_push_ready),
      .s_data (flip_sb),
      .m_valid(fh_valid),
      .m_ready(wcnt_fire && take_flip),
      .m_data (fh_sb),
      .count  (fh_count)
  );

  assign flip_room = (fh_count < FLIP_DEPTH - 1);

  // A flip result and the decrement it brings may travel as one entry.
  wire [PAIR_W-1:0] ph;
  wire              ph_valid;
  wire              ph_push_ready;
  reg               half_reg;

  wire              head_first = ph[PAIR_W-1];
  wire              head_miss = ph[PAIR_W-2];
  wire              head_dec = ph[`BFT_SB_W];
  wire              send_first = head_first && !half_reg;
  wire              pair_fire = wcnt_fire && !take_flip;
  wire              pair_pop = pair_fire && !(send_first && head_dec);

  bft_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIR_DEPTH)
  ) u_pair_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pair_push),
      .s_ready(ph_push_ready),
      .s_data ({pair_first, pair_miss, pair_first_sb, pair_dec, pair_dec_sb}),
      .m_valid(ph_valid),
      .m_ready(pair_pop),
      .m_data (ph),
      .count  (pair_count)
  );

  // running count of FLIPs taken by the superblock table
  always @(posedge clk) begin
    if (!rst_n) flips_counted <= 16'd0;
    else if (wcnt_fire && take_flip) flips_counted <= flips_counted + 16'd1;
  end

  // running counts of flip results and drops queued and fully taken by the superblock table
  always @(posedge clk) begin
    if (!rst_n) begin
      pairs_queued <= 16'd0;
      pairs_sent   <= 16'd0;
    end else begin
      if (pair_push) pairs_queued <= pairs_queued + 16'd1;
      if (pair_pop) pairs_sent <= pairs_sent + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg <= 1'b0;
    end else if (pair_fire) begin
      half_reg <= send_first && head_dec;
    end
  end

  reg [`BFT_WCO_W-1:0] pair_op;

  always @(*) begin
    if (!send_first) pair_op = `BFT_WCO_DEC;
    else if (head_miss) pair_op = `BFT_WCO_MISS;
    else pair_op = `BFT_WCO_LAND;
  end

  assign wcnt_valid = (fh_valid || ph_valid) && active;
  assign wcnt_op = take_flip ? `BFT_WCO_FLIP : pair_op;
  assign wcnt_sb = take_flip ? fh_sb : (send_first ? ph[PAIR_W-3-:`BFT_SB_W] : ph[`BFT_SB_W-1:0]);

  // push readies are covered by the room checks of the caller
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, fh_push_ready, ph_push_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
