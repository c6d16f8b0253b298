// Allocator invariants: slots held once, groups issued once, one take at a time, durable prefix
module bft_alloc_check (
    input wire        clk,
    input wire        rst_n,
    input wire        wa_valid,
    input wire        wa_ready,
    input wire [11:0] wa_slot,
    input wire        flip_valid,
    input wire        flip_ready,
    input wire [11:0] flip_slot,
    input wire        prg_valid,
    input wire        prg_ready,
    input wire [ 7:0] prg_group,
    input wire [ 3:0] prg_pmask,
    input wire        pst_valid,
    input wire        pst_ready,
    input wire [15:0] pst_opid,
    input wire        take_valid,
    input wire        take_ready,
    input wire        got_valid,
    input wire [31:0] mj_durable_pos,
    input wire        jal_ready
);

  bit  [4095:0] held;
  bit  [ 255:0] issued;
  bit           taking;

  wire          wa_take = wa_valid && wa_ready;
  wire          flip_take = flip_valid && flip_ready;
  wire          prg_take = prg_valid && prg_ready;
  wire          pst_take = pst_valid && pst_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      held   <= '0;
      issued <= '0;
      taking <= 1'b0;
    end else begin
      if (wa_take) held[wa_slot] <= 1'b1;
      if (flip_take) held[flip_slot] <= 1'b0;
      if (prg_take) issued[prg_group] <= 1'b1;
      if (pst_take) issued[pst_opid[7:0]] <= 1'b0;
      if (take_valid && take_ready) taking <= 1'b1;
      else if (got_valid) taking <= 1'b0;
    end
  end

  a_wa_new_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wa_take |-> !held[wa_slot]);
  a_flip_held :
  assert property (@(posedge clk) disable iff (!rst_n) flip_take |-> held[flip_slot]);
  a_group_once :
  assert property (@(posedge clk) disable iff (!rst_n) prg_take |-> !issued[prg_group]);
  a_status_issued :
  assert property (@(posedge clk) disable iff (!rst_n) pst_take |-> issued[pst_opid[7:0]]);
  a_pmask :
  assert property (@(posedge clk) disable iff (!rst_n) prg_valid |-> prg_pmask != 4'd0);
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) taking |-> !take_valid);
  a_durable_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (mj_durable_pos - $past(
      mj_durable_pos
  )) < 32'h8000_0000);

endmodule
