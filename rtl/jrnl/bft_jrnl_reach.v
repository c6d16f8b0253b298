// Reach of the replay walk over the map/journal stream
//
// The walk can only leave superblock X for the one that a NEXT_MAP_SB record inside X names. We
// watch the stream on jpos, and when it enters a superblock that no durable NEXT_MAP_SB in the one
// before names, the units from that position on are held out of the reach count and a checkpoint
// round is asked for. A root written by a round that started after the entry was seen has its
// CKPT_START past it, so the walk from that root reaches every later unit and the hold ends.
`include "bft_defs.vh"

module bft_jrnl_reach #(
    parameter RING_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire jreset,

    // stream positions
    input wire                  jpos_valid,
    input wire [           7:0] jpos_id,
    input wire [          31:0] jpos_pos,
    // only the block field names the superblock
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BFT_PUA_W-1:0] jpos_pua,
    /* verilator lint_on UNUSEDSIGNAL */

    // NEXT_MAP_SB taken into the open unit, and journal units leaving the ring
    input wire              name_valid,
    input wire [       9:0] name_sb,
    input wire [RING_W-1:0] name_slot,
    input wire              retire_valid,
    input wire [RING_W-1:0] retire_slot,

    // checkpoint rounds: the number the next CKPT_START takes, and each root written
    input wire [31:0] round_next,
    input wire        root_valid,
    input wire [31:0] root_round,

    output wire        hold,
    output wire [31:0] hold_pos,
    output wire        round_want
);

  // "a older than b" for numbers less than 2^31 apart
  function older;
    input [31:0] a;
    input [31:0] b;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] diff;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      diff  = a - b;
      older = diff[31];
    end
  endfunction

  // positions, registered
  reg                  seen_valid_reg;
  reg  [         31:0] seen_pos_reg;
  reg  [`BFT_SB_W-1:0] seen_sb_reg;
  reg                  seen_named_slot_reg;

  wire [`BFT_SB_W-1:0] jpos_sb = jpos_pua[23:14];

  // the superblock the stream is in, and the latest NEXT_MAP_SB with its unit
  reg                  cur_valid_reg;
  reg  [`BFT_SB_W-1:0] cur_sb_reg;
  reg                  name_live_reg;
  reg  [          9:0] name_sb_reg;
  reg  [   RING_W-1:0] name_slot_reg;
  reg                  name_placed_reg;
  reg  [`BFT_SB_W-1:0] name_block_reg;
  reg                  name_done_reg;
  reg                  name_ok_reg;

  // entries waiting for their NEXT_MAP_SB unit, entries no walk reaches, and the hold
  reg                  pend_reg;
  reg  [         31:0] pend_round_reg;
  reg                  orphan_reg;
  reg  [         31:0] orphan_round_reg;
  reg                  hold_reg;
  reg  [         31:0] hold_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_valid_reg <= 1'b0;
    end else begin
      seen_valid_reg <= jpos_valid;
    end
  end

  always @(posedge clk) begin
    if (jpos_valid) begin
      seen_pos_reg        <= jpos_pos;
      seen_sb_reg         <= jpos_sb;
      seen_named_slot_reg <= (jpos_id == {{(8 - RING_W) {1'b0}}, name_slot_reg});
    end
  end

  // A NEXT_MAP_SB unit that retires in a superblock other than the one it names was programmed
  // in the superblock that the stream leaves, so the walk takes it there.
  wire enter = seen_valid_reg && cur_valid_reg && (seen_sb_reg != cur_sb_reg);
  wire named = name_live_reg && (name_sb_reg == seen_sb_reg);
  wire enter_safe = enter && named && name_done_reg && name_ok_reg;
  wire enter_wait = enter && named && !name_done_reg;
  wire enter_lost = enter && !enter_safe && !enter_wait;
  wire name_retire = name_live_reg && !name_done_reg && retire_valid &&
      (retire_slot == name_slot_reg);
  wire name_ok = name_placed_reg && (name_block_reg != name_sb_reg);

  // A waiting entry whose record unit landed in the new superblock is lost too. So is one whose
  // unit is replaced by a newer NEXT_MAP_SB before it retires, which we do not follow.
  wire pend_lost = pend_reg && (name_valid || jreset || (name_retire && !name_ok));
  wire pend_safe = pend_reg && name_retire && name_ok && !name_valid && !jreset;
  wire release_root = orphan_reg && root_valid && !older(root_round, orphan_round_reg);

  wire pend_newer = !orphan_reg || release_root || older(orphan_round_reg, pend_round_reg);
  wire pend_next = (pend_reg && !pend_lost && !pend_safe) || enter_wait;
  wire orphan_next = (orphan_reg && !release_root) || pend_lost || enter_lost;
  wire hold_next = pend_next || orphan_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg   <= 1'b0;
      name_live_reg   <= 1'b0;
      name_placed_reg <= 1'b0;
      name_done_reg   <= 1'b0;
      name_ok_reg     <= 1'b0;
      pend_reg        <= 1'b0;
      orphan_reg      <= 1'b0;
      hold_reg        <= 1'b0;
    end else begin
      // the first position after reset lies in the superblock that REPLAY's own round starts in
      if (seen_valid_reg) begin
        cur_valid_reg <= 1'b1;
        cur_sb_reg    <= seen_sb_reg;
      end

      if (jreset) begin
        name_live_reg <= 1'b0;
      end else if (name_valid) begin
        name_live_reg   <= 1'b1;
        name_sb_reg     <= name_sb;
        name_slot_reg   <= name_slot;
        name_placed_reg <= 1'b0;
        name_done_reg   <= 1'b0;
      end else begin
        if (seen_valid_reg && seen_named_slot_reg && name_live_reg && !name_done_reg) begin
          name_placed_reg <= 1'b1;
          name_block_reg  <= seen_sb_reg;
        end
        if (name_retire) begin
          name_done_reg <= 1'b1;
          name_ok_reg   <= name_ok;
        end
      end

      pend_reg <= pend_next;
      if (enter_wait) pend_round_reg <= round_next;

      // the hold ends only with a round that started after the newest lost entry
      orphan_reg <= orphan_next;
      if (enter_lost) orphan_round_reg <= round_next;
      else if (pend_lost && pend_newer) orphan_round_reg <= pend_round_reg;

      hold_reg <= hold_next;
      if (!hold_reg) hold_pos_reg <= seen_pos_reg;
    end
  end

  assign hold       = hold_reg;
  assign hold_pos   = hold_pos_reg;
  assign round_want = orphan_reg;

endmodule
