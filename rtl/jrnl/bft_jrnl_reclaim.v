// Closed map/journal superblocks, oldest first, and their release
//
// Every map/journal superblock that bft_alloc closes joins a queue here. While
// more than MJ_RECLAIM of them are not yet being reclaimed, we ask for a
// marking walk of the oldest such one. Each walked entry takes a stamp of the
// rounds started so far, and the head leaves the queue for bft_sbt once two
// rounds started after its walk have written their roots. Any round counts, a
// CHECKPOINT as well as our own, so the walks of later entries overlap the
// rounds of earlier ones. REPLAY empties the queue, because its closing round
// replaces every older map/journal superblock.
`include "bft_defs.vh"

module bft_jrnl_reclaim #(
    parameter DEPTH_W = 5
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] reg_mj_reclaim,
    input wire       clear,

    // map/journal closes, as bft_alloc sends them to bft_sbt
    input wire                 close_valid,
    input wire                 close_mj,
    input wire                 close_dead,
    input wire [`BFT_SB_W-1:0] close_sb,

    // summaries held by the target copied forward, then its marking walk
    output wire                 copy_valid,
    input  wire                 copy_done,
    output wire                 req,
    output wire [`BFT_SB_W-1:0] target,
    input  wire                 walk_start,
    input  wire                 walk_done,

    // rounds: start, and end with or without a root
    output wire rounds_wanted,
    output wire dead_wait,
    input  wire round_begin,
    input  wire round_end,
    input  wire round_ok,

    // release to bft_sbt
    output reg                  rel_valid,
    input  wire                 rel_ready,
    output reg  [`BFT_SB_W-1:0] rel_sb,
    output reg                  rel_dead,

    output wire [DEPTH_W:0] waiting,
    output wire             overflow
);

  localparam DEPTH = 1 << DEPTH_W;
  localparam STAMP_W = 8;

  reg [`BFT_SB_W-1:0] queue_reg[0:DEPTH-1];
  reg [STAMP_W-1:0] stamp_reg[0:DEPTH-1];
  reg [DEPTH-1:0] dead_mem_reg;
  reg [DEPTH_W-1:0] head_reg;
  reg [DEPTH_W-1:0] tail_reg;
  reg [DEPTH_W:0] count_reg;
  reg [DEPTH_W:0] marked_reg;
  reg walking_reg;
  reg copied_reg;
  reg [DEPTH_W-1:0] walk_index_reg;
  reg [STAMP_W-1:0] started_reg;
  reg [STAMP_W-1:0] last_ok_reg;

  wire full = count_reg[DEPTH_W];
  wire push = close_valid && close_mj && !full;
  wire [DEPTH_W-1:0] next_index = head_reg + marked_reg[DEPTH_W-1:0];
  wire [DEPTH_W:0] unmarked = count_reg - marked_reg;

  // The head is released once the last OK root belongs to the second round
  // or a later one started after its walk. A failed round drops every mark.
  wire [STAMP_W-1:0] head_age = last_ok_reg - stamp_reg[head_reg];
  wire                 head_ready = (marked_reg != {(DEPTH_W + 1) {1'b0}}) && !head_age[STAMP_W-1] &&
                                    (head_age >= 8'd2);
  wire pop = head_ready && !rel_valid;
  wire fail = round_end && !round_ok;

  // A walk counts only if its entry is still the next one to mark. A round
  // that starts in the cycle the walk ends does not count for it.
  wire walk_taken = walk_done && walking_reg && !fail && (walk_index_reg == next_index);
  wire [STAMP_W-1:0] walk_stamp = started_reg + {{(STAMP_W - 1) {1'b0}}, round_begin};

  // A close that finds the queue full is dropped, and its superblock stays
  // MAPJ until the next REPLAY. The checker reports it.
  assign overflow = close_valid && close_mj && full;
  assign waiting  = count_reg;
  assign target   = queue_reg[next_index];
  // A superblock that lost every block is reclaimed whatever MJ_RECLAIM says, and the entries
  // ahead of it with it, so that it is retired instead of being kept as MAPJ.
  reg dead_reg;
  reg [DEPTH_W-1:0] dead_index_reg;
  wire [DEPTH_W-1:0] dead_lead = dead_index_reg - head_reg;
  wire dead_unmarked = dead_reg && ({1'b0, dead_lead} >= marked_reg);
  assign dead_wait = dead_unmarked;
  wire want = ((unmarked > {{(DEPTH_W - 3) {1'b0}}, reg_mj_reclaim}) || dead_unmarked) &&
      !walking_reg;
  assign copy_valid = want && !copied_reg;
  assign req = want && copied_reg;
  assign rounds_wanted = (marked_reg != {(DEPTH_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_reg       <= {DEPTH_W{1'b0}};
      tail_reg       <= {DEPTH_W{1'b0}};
      count_reg      <= {(DEPTH_W + 1) {1'b0}};
      marked_reg     <= {(DEPTH_W + 1) {1'b0}};
      walking_reg    <= 1'b0;
      copied_reg     <= 1'b0;
      walk_index_reg <= {DEPTH_W{1'b0}};
      started_reg    <= {STAMP_W{1'b0}};
      last_ok_reg    <= {STAMP_W{1'b0}};
    end else begin
      if (push) tail_reg <= tail_reg + 1'b1;
      if (pop) head_reg <= head_reg + 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;

      // The summaries of the next entry move before its walk, so the two
      // rounds counted after the walk snapshot their new addresses.
      if (walk_start) copied_reg <= 1'b0;
      else if (copy_done) copied_reg <= 1'b1;

      // walks
      if (walk_start) begin
        walking_reg    <= 1'b1;
        walk_index_reg <= next_index;
      end else if (walk_done) begin
        walking_reg <= 1'b0;
      end

      // marked entries
      if (fail) marked_reg <= {(DEPTH_W + 1) {1'b0}};
      else if (walk_taken && !pop) marked_reg <= marked_reg + 1'b1;
      else if (pop && !walk_taken) marked_reg <= marked_reg - 1'b1;

      // round numbers
      if (round_begin) started_reg <= started_reg + 1'b1;
      if (round_end && round_ok) last_ok_reg <= started_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      dead_reg <= 1'b0;
    end else if (push && close_dead) begin
      dead_reg       <= 1'b1;
      dead_index_reg <= tail_reg;
    end else if (pop && (head_reg == dead_index_reg)) begin
      dead_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (push) queue_reg[tail_reg] <= close_sb;
    if (push) dead_mem_reg[tail_reg] <= close_dead;
    if (walk_taken) stamp_reg[walk_index_reg] <= walk_stamp;
  end

  // release
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rel_valid <= 1'b0;
      rel_sb    <= {`BFT_SB_W{1'b0}};
      rel_dead  <= 1'b0;
    end else if (pop) begin
      rel_valid <= 1'b1;
      rel_sb    <= queue_reg[head_reg];
      rel_dead  <= dead_mem_reg[head_reg];
    end else if (rel_ready) begin
      rel_valid <= 1'b0;
    end
  end

endmodule
