// Reach of the replay walk over the map/journal stream
//
// The walk can only leave superblock X for the one that a NEXT_MAP_SB record inside X names. We
// watch the stream on jpos, and when it enters a superblock that no NEXT_MAP_SB programmed in the
// one before names, the units from that position on are held out of the reach count and a
// checkpoint round is asked for. A root written by a round that started after the entry was seen
// has its CKPT_START past it, so the walk from that root reaches every later unit and the hold ends.
`include "bft_defs.vh"

module bft_jrnl_reach #(
    parameter RING_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire jreset,
    // REPLAY has started the journal of this life, so a walk from a root can reach it
    input wire formatted,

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

  localparam TAGS = 4;

  // positions, registered
  reg                  seen_valid_reg;
  reg  [         31:0] seen_pos_reg;
  reg  [`BFT_SB_W-1:0] seen_sb_reg;
  reg  [     TAGS-1:0] seen_tag_reg;

  wire [`BFT_SB_W-1:0] jpos_sb = jpos_pua[23:14];

  // The superblock the stream is in, and the latest NEXT_MAP_SB records with their units, in a
  // ring. Several are kept because on a small geometry the stream can name the successor of a
  // superblock before its first position there has come back on jpos, and the unit that names
  // a superblock can still be on its way to NAND when the stream enters it. An entry then waits
  // on its record's tag until that unit retires.
  reg                  cur_valid_reg;
  reg  [`BFT_SB_W-1:0] cur_sb_reg;
  reg  [     TAGS-1:0] tag_live_reg;
  reg  [     TAGS-1:0] tag_placed_reg;
  reg  [     TAGS-1:0] tag_done_reg;
  reg  [     TAGS-1:0] tag_ok_reg;
  reg  [     TAGS-1:0] tag_wait_reg;
  reg  [          9:0] tag_sb_reg                [0:TAGS-1];
  reg  [   RING_W-1:0] tag_slot_reg              [0:TAGS-1];
  reg  [`BFT_SB_W-1:0] tag_block_reg             [0:TAGS-1];
  reg  [         31:0] tag_round_reg             [0:TAGS-1];
  reg  [         31:0] tag_pos_reg               [0:TAGS-1];
  reg  [          1:0] tag_next_reg;

  // entries no walk reaches, and the hold
  reg                  orphan_reg;
  reg  [         31:0] orphan_round_reg;
  reg  [         31:0] orphan_pos_reg;
  reg                  hold_reg;
  reg  [         31:0] hold_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_valid_reg <= 1'b0;
    end else begin
      seen_valid_reg <= jpos_valid;
    end
  end

  // a unit slot names one unit from its close until it retires, so at most one live tag matches
  integer t;
  always @(posedge clk) begin
    if (jpos_valid) begin
      seen_pos_reg <= jpos_pos;
      seen_sb_reg  <= jpos_sb;
      for (t = 0; t < TAGS; t = t + 1) begin
        seen_tag_reg[t] <= (jpos_id == {{(8 - RING_W) {1'b0}}, tag_slot_reg[t]});
      end
    end
  end

  // A NEXT_MAP_SB unit that retires in a superblock other than the one it names was programmed
  // in the superblock that the stream leaves, so the walk takes it there.
  wire enter = seen_valid_reg && cur_valid_reg && (seen_sb_reg != cur_sb_reg) && formatted;
  wire [TAGS-1:0] tag_take = name_valid && !jreset ? ({{(TAGS - 1) {1'b0}}, 1'b1} << tag_next_reg) :
      {TAGS{1'b0}};
  reg [TAGS-1:0] tag_retire;
  reg [TAGS-1:0] tag_ok;
  reg [TAGS-1:0] tag_names;
  always @(*) begin
    for (t = 0; t < TAGS; t = t + 1) begin
      tag_retire[t] = tag_live_reg[t] && !tag_done_reg[t] && retire_valid &&
          (retire_slot == tag_slot_reg[t]);
      tag_ok[t] = tag_placed_reg[t] && (tag_block_reg[t] != tag_sb_reg[t]);
      tag_names[t] = tag_live_reg[t] && (tag_sb_reg[t] == seen_sb_reg);
    end
  end

  // a unit that retires in the cycle of the entry is judged at once
  wire [TAGS-1:0] done_now = tag_done_reg | tag_retire;
  wire [TAGS-1:0] ok_now = (tag_done_reg & tag_ok_reg) | (tag_retire & tag_ok);
  wire [TAGS-1:0] names_safe = tag_names & done_now & ok_now;
  wire [TAGS-1:0] names_wait = tag_names & ~done_now & ~tag_take & {TAGS{!jreset}};
  wire enter_safe = enter && (names_safe != {TAGS{1'b0}});
  wire enter_wait = enter && !enter_safe && (names_wait != {TAGS{1'b0}});
  wire enter_lost = enter && !enter_safe && !enter_wait;

  // A waiting entry is lost when its unit retires in the superblock it names, and also when its
  // tag is taken by a newer record or dropped at a journal restart, since we follow it no further.
  wire [TAGS-1:0] wait_retire = tag_wait_reg & tag_retire;
  wire [TAGS-1:0] wait_lost = (wait_retire & ~tag_ok) | (tag_wait_reg & tag_take) |
      (tag_wait_reg & {TAGS{jreset}});
  wire [TAGS-1:0] wait_next = ((tag_wait_reg & ~wait_retire & ~wait_lost) |
                               (enter_wait ? names_wait : {TAGS{1'b0}}));

  // The newest lost entry decides which round ends the hold. Its round is the one stored with
  // its tag, or the round about to start when more than one entry is lost in a cycle. Its
  // position is that of the oldest one, counted from the next tag to be written. Both are
  // registered before they join the orphan state.
  integer age;
  reg [1:0] lost_index;
  reg lost_one;
  reg lost_many;
  reg [31:0] lost_round;
  reg [31:0] lost_pos;
  always @(*) begin
    lost_one   = 1'b0;
    lost_many  = enter_lost;
    lost_round = round_next;
    lost_pos   = seen_pos_reg;
    for (t = 0; t < TAGS; t = t + 1) begin
      if (wait_lost[t]) begin
        lost_many  = lost_many || lost_one;
        lost_one   = 1'b1;
        lost_round = tag_round_reg[t];
      end
    end
    for (age = TAGS - 1; age >= 0; age = age - 1) begin
      lost_index = tag_next_reg + age[1:0];
      if (wait_lost[lost_index]) lost_pos = tag_pos_reg[lost_index];
    end
    if (lost_many) lost_round = round_next;
  end

  wire        lost_any = enter_lost || lost_one;
  reg         lost_reg;
  reg  [31:0] lost_round_reg;
  reg  [31:0] lost_pos_reg;

  wire        release_root = orphan_reg && root_valid && !older(root_round, orphan_round_reg);
  wire        orphan_kept = orphan_reg && !release_root;
  wire        orphan_next = orphan_kept || lost_reg;
  wire        hold_next = orphan_next || lost_any || (wait_next != {TAGS{1'b0}});

  // The hold starts at the oldest entry that waits or is lost. Entries come in stream order and
  // take tags in record order, so the oldest waiting tag, counted from the next one to be
  // written, has the oldest position. The position is two stages behind the state, each with
  // one compare, and every stage sees a waiting entry that turns lost in one of its two places.
  // A hold that rises meets no unit at or past its position for far longer than that.
  reg         wait_old_any;
  reg  [31:0] wait_old_pos;
  reg  [ 1:0] wait_index;
  always @(*) begin
    wait_old_any = 1'b0;
    wait_old_pos = seen_pos_reg;
    wait_index   = 2'd0;
    for (age = TAGS - 1; age >= 0; age = age - 1) begin
      wait_index = tag_next_reg + age[1:0];
      if (tag_wait_reg[wait_index]) begin
        wait_old_any = 1'b1;
        wait_old_pos = tag_pos_reg[wait_index];
      end
    end
  end

  reg         pos_wait_any_reg;
  reg  [31:0] pos_wait_reg;
  reg         pos_lost_any_reg;
  reg  [31:0] pos_lost_reg;
  wire        lost_first = lost_reg && (!orphan_reg || older(lost_pos_reg, orphan_pos_reg));

  always @(posedge clk) begin
    pos_wait_any_reg <= wait_old_any;
    pos_wait_reg <= wait_old_pos;
    pos_lost_any_reg <= orphan_reg || lost_reg;
    pos_lost_reg <= lost_first ? lost_pos_reg : orphan_pos_reg;
    hold_pos_reg <= (pos_wait_any_reg && (!pos_lost_any_reg || older(
        pos_wait_reg, pos_lost_reg
    ))) ? pos_wait_reg : pos_lost_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg  <= 1'b0;
      tag_live_reg   <= {TAGS{1'b0}};
      tag_placed_reg <= {TAGS{1'b0}};
      tag_done_reg   <= {TAGS{1'b0}};
      tag_ok_reg     <= {TAGS{1'b0}};
      tag_wait_reg   <= {TAGS{1'b0}};
      tag_next_reg   <= 2'd0;
      orphan_reg     <= 1'b0;
      lost_reg       <= 1'b0;
      hold_reg       <= 1'b0;
    end else begin
      // the first position after reset lies in the superblock that REPLAY's own round starts in
      if (seen_valid_reg) begin
        cur_valid_reg <= 1'b1;
        cur_sb_reg    <= seen_sb_reg;
      end

      for (t = 0; t < TAGS; t = t + 1) begin
        if (seen_valid_reg && seen_tag_reg[t] && tag_live_reg[t] && !tag_done_reg[t]) begin
          tag_placed_reg[t] <= 1'b1;
          tag_block_reg[t]  <= seen_sb_reg;
        end
        if (tag_retire[t]) begin
          tag_done_reg[t] <= 1'b1;
          tag_ok_reg[t]   <= tag_ok[t];
        end
        if (enter_wait && names_wait[t]) begin
          tag_round_reg[t] <= round_next;
          tag_pos_reg[t]   <= seen_pos_reg;
        end
        // Slots start over at a journal restart. A record whose unit has retired stays known,
        // since the closing round's CKPT_START repeats the latest one.
        if (jreset && !tag_done_reg[t]) tag_live_reg[t] <= 1'b0;
        if (tag_take[t]) begin
          tag_live_reg[t]   <= 1'b1;
          tag_placed_reg[t] <= 1'b0;
          tag_done_reg[t]   <= 1'b0;
          tag_sb_reg[t]     <= name_sb;
          tag_slot_reg[t]   <= name_slot;
        end
      end
      if (name_valid && !jreset) tag_next_reg <= tag_next_reg + 2'd1;
      tag_wait_reg   <= wait_next;

      lost_reg       <= lost_any;
      lost_round_reg <= lost_round;
      lost_pos_reg   <= lost_pos;

      // the hold ends only with a round that started after the newest lost entry
      orphan_reg     <= orphan_next;
      if (lost_reg && (!orphan_kept || older(orphan_round_reg, lost_round_reg)))
        orphan_round_reg <= lost_round_reg;
      if (lost_reg && (!orphan_kept || lost_first)) orphan_pos_reg <= lost_pos_reg;

      hold_reg <= hold_next;
    end
  end

  assign hold       = hold_reg;
  assign hold_pos   = hold_pos_reg;
  assign round_want = orphan_reg;

endmodule
