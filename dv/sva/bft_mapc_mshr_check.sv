// MSHR invariants: one MSHR per segment, lists replay in append order, free only when drained
module bft_mapc_mshr_check (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] valid,
    input wire [24:0] seg          [0:31],
    input wire [ 6:0] count        [0:31],
    input wire [ 4:0] hold         [0:31],
    input wire        cmd_alloc,
    input wire [ 4:0] free_idx,
    input wire        free_ok,
    input wire        cmd_append,
    input wire [ 4:0] append_idx,
    input wire [ 5:0] pool_idx,
    input wire        consume,
    input wire [ 4:0] verdict_idx,
    input wire [ 5:0] consume_entry,
    input wire        free_valid,
    input wire [ 4:0] free_pick,
    input wire [63:0] pool_free,
    input wire [ 6:0] pool_count,
    input wire [ 5:0] free_count,
    input wire [ 2:0] mode         [0:31],
    input wire [ 2:0] way          [0:31],
    input wire [ 2:0] first        [0:31],
    input wire [ 2:0] last         [0:31],
    input wire [31:0] loaded,
    input wire [31:0] landed,
    input wire [31:0] freeable,
    input wire [ 2:0] q_mode,
    input wire [ 2:0] q_way,
    input wire [ 2:0] q_first,
    input wire [ 2:0] q_last,
    input wire        q_loaded,
    input wire        q_landed,
    input wire        q_freeable
);

  integer i;
  integer j;

  // no two MSHRs for one segment
  reg dup;
  always @(*) begin
    dup = 1'b0;
    for (i = 0; i < 32; i = i + 1) begin
      for (j = i + 1; j < 32; j = j + 1) begin
        if (valid[i] && valid[j] && seg[i] == seg[j]) dup = 1'b1;
      end
    end
  end
  a_unique_segment :
  assert property (@(posedge clk) disable iff (!rst_n) !dup);

  // an MSHR frees only after its list drained and every hold released
  a_free_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> count[free_pick] == 7'd0 && hold[free_pick] == 5'd0);

  // allocation takes a free MSHR and appends go to live ones
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_alloc |-> free_ok && !valid[free_idx]);
  a_append_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_append && !(cmd_alloc && append_idx == free_idx) |-> valid[append_idx]);
  a_append_space :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_append |-> pool_free[pool_idx]);
  a_consume_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> count[verdict_idx] != 7'd0);

  // replay order: every list is consumed in the order it was appended
  reg [31:0] stamp_reg [0:63];
  reg [31:0] last_reg  [0:31];
  reg [31:0] clock_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      clock_reg <= 32'd1;
      for (i = 0; i < 32; i = i + 1) last_reg[i] <= 32'd0;
    end else begin
      clock_reg <= clock_reg + 32'd1;
      if (cmd_append) stamp_reg[pool_idx] <= clock_reg;
      if (cmd_alloc) last_reg[free_idx] <= 32'd0;
      if (consume) last_reg[verdict_idx] <= stamp_reg[consume_entry];
    end
  end
  a_list_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume |-> stamp_reg[consume_entry] > last_reg[verdict_idx]);

  // the select-stage copy equals the MSHR it stands for, and never frees early
  a_copy_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_mode == mode[verdict_idx] && q_loaded == loaded[verdict_idx] &&
      q_landed == landed[verdict_idx]);
  a_copy_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_way == way[verdict_idx] && q_first == first[verdict_idx] && q_last == last[verdict_idx]);
  a_copy_freeable :
  assert property (@(posedge clk) disable iff (!rst_n) q_freeable |-> freeable[verdict_idx]);

  // counters agree with the state they count
  a_pool_count :
  assert property (@(posedge clk) disable iff (!rst_n) {25'd0, pool_count} == $countones(
      pool_free
  ));
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) {26'd0, free_count} == 32 - $countones(
      valid
  ));

endmodule
