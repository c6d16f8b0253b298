// Wait queue of translated commands. Each entry keeps the tags it depends on,
// the active trims it overlaps and the flush generations it waits for, and
// clears them from broadcasts every cycle, so an entry never misses the event
// it waits for even while it is not at the head.
`include "bft_defs.vh"

module bft_cmd_queue #(
    parameter WIDTH  = 92,
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      push_valid,
    input  wire [         WIDTH-1:0] push_data,
    input  wire [               1:0] push_dep_valid,
    input  wire [    `BFT_TAG_W-1:0] push_dep_tag0,
    input  wire [    `BFT_TAG_W-1:0] push_dep_tag1,
    input  wire [    `BFT_TRIMS-1:0] push_trim_wait,
    input  wire [     `BFT_GENS-1:0] push_flush_wait,
    input  wire                      pop,
    input  wire                      fin_valid,
    input  wire [    `BFT_TAG_W-1:0] fin_tag,
    input  wire                      trdone_valid,
    input  wire [`BFT_TRIM_ID_W-1:0] trdone_id,
    input  wire                      fdone_valid,
    input  wire [    `BFT_GEN_W-1:0] fdone_gen,
    output wire                      head_valid,
    output wire                      head_clear,
    output wire [         WIDTH-1:0] head_data,
    output wire [          ADDR_W:0] count
);

  reg [WIDTH-1:0] data_reg[0:DEPTH-1];
  reg [`BFT_TAG_W-1:0] dep_tag0_reg[0:DEPTH-1];
  reg [`BFT_TAG_W-1:0] dep_tag1_reg[0:DEPTH-1];
  reg [1:0] dep_wait_reg[0:DEPTH-1];
  reg [`BFT_TRIMS-1:0] trim_wait_reg[0:DEPTH-1];
  reg [`BFT_GENS-1:0] flush_wait_reg[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W:0] count_reg;

  wire [`BFT_TRIMS-1:0] trim_clear = trdone_valid ? (`BFT_TRIMS'd1 << trdone_id) : {`BFT_TRIMS{1'b0}};
  wire [`BFT_GENS-1:0] flush_clear = fdone_valid ? (`BFT_GENS'd1 << fdone_gen) : {`BFT_GENS{1'b0}};

  assign head_valid = (count_reg != {(ADDR_W + 1) {1'b0}});
  assign head_data = data_reg[rd_ptr_reg];
  assign head_clear = (dep_wait_reg[rd_ptr_reg] == 2'b00) &&
                      (trim_wait_reg[rd_ptr_reg] == {`BFT_TRIMS{1'b0}}) &&
                      (flush_wait_reg[rd_ptr_reg] == {`BFT_GENS{1'b0}});
  assign count = count_reg;

  // pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push_valid) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      if (push_valid && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push_valid) count_reg <= count_reg - 1'b1;
    end
  end

  // wait flags, cleared by broadcasts on entry and while queued
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        dep_wait_reg[i]   <= 2'b00;
        trim_wait_reg[i]  <= {`BFT_TRIMS{1'b0}};
        flush_wait_reg[i] <= {`BFT_GENS{1'b0}};
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (push_valid && (wr_ptr_reg == i[ADDR_W-1:0])) begin
          dep_wait_reg[i][0] <= push_dep_valid[0] && !(fin_valid && (fin_tag == push_dep_tag0));
          dep_wait_reg[i][1] <= push_dep_valid[1] && !(fin_valid && (fin_tag == push_dep_tag1));
          trim_wait_reg[i]   <= push_trim_wait & ~trim_clear;
          flush_wait_reg[i]  <= push_flush_wait & ~flush_clear;
        end else begin
          if (fin_valid && (fin_tag == dep_tag0_reg[i])) dep_wait_reg[i][0] <= 1'b0;
          if (fin_valid && (fin_tag == dep_tag1_reg[i])) dep_wait_reg[i][1] <= 1'b0;
          trim_wait_reg[i]  <= trim_wait_reg[i] & ~trim_clear;
          flush_wait_reg[i] <= flush_wait_reg[i] & ~flush_clear;
        end
      end
    end
  end

  // payload
  always @(posedge clk) begin
    if (push_valid) begin
      data_reg[wr_ptr_reg]     <= push_data;
      dep_tag0_reg[wr_ptr_reg] <= push_dep_tag0;
      dep_tag1_reg[wr_ptr_reg] <= push_dep_tag1;
    end
  end

endmodule
