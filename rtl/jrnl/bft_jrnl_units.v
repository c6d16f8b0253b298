// Journal ring bookkeeping: staging, hand-off to bft_alloc, positions and durability
//
// Closed units wait until every write burst of theirs is acknowledged, then go
// to bft_alloc on jal in sequence order. bft_alloc reports each unit's stream
// position on jpos, again after a reissue, and a unit retires from the ring
// once its position lies below mj_durable_pos. Retiring adds the unit's record
// count to the durable count, so that count only ever covers whole units.
`include "bft_defs.vh"

module bft_jrnl_units #(
    parameter RING_W = 6
) (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_jrnl_base,
    input wire        jreset,

    // closed units from the collector
    input  wire              close_valid,
    input  wire [RING_W-1:0] close_slot,
    input  wire [       9:0] close_count,
    input  wire              close_forced,
    input  wire [      11:0] close_burst,
    input  wire              urgent_last,
    input  wire [      11:0] burst_done_count,
    output wire              ring_free,
    output wire              ring_idle,

    // allocator
    output reg                      jal_valid,
    input  wire                     jal_ready,
    output reg  [`BFT_HANDLE_W-1:0] jal_ref,
    output reg  [              7:0] jal_id,
    output reg                      jal_urgent,
    output wire                     mj_urgent,
    output wire                     mj_pad,
    input  wire                     jpos_valid,
    input  wire [              7:0] jpos_id,
    input  wire [             31:0] jpos_pos,
    input  wire [             31:0] mj_durable_pos,

    // durability that FLUSH and the other users see
    input  wire              reach_hold,
    input  wire [      31:0] reach_hold_pos,
    output wire              retired,
    output wire [      31:0] durable_count,
    output wire [      31:0] reach_count,
    output wire [  RING_W:0] in_use,
    output wire [RING_W-1:0] tail_slot,
    output wire [RING_W-1:0] issue_slot,
    output wire [  RING_W:0] issued_in_use
);

  localparam RING = 1 << RING_W;
  localparam PTR_W = RING_W + 1;

  // Pointers count units modulo twice the ring size, so a full ring and an
  // empty one differ.
  reg  [ PTR_W-1:0] closed_ptr_reg;
  reg  [ PTR_W-1:0] staged_ptr_reg;
  reg  [ PTR_W-1:0] issue_ptr_reg;
  reg  [ PTR_W-1:0] tail_ptr_reg;
  reg  [ PTR_W-1:0] target_ptr_reg;
  reg               urgent_reg;
  reg  [      31:0] durable_count_reg;
  reg               check_reg;

  reg  [       9:0] count_mem                                [0:RING-1];
  reg  [      11:0] burst_mem                                [0:RING-1];
  reg  [      31:0] pos_mem                                  [0:RING-1];
  reg  [  RING-1:0] pos_known_reg;

  wire [ PTR_W-1:0] used = closed_ptr_reg - tail_ptr_reg;
  wire [RING_W-1:0] staged_slot = staged_ptr_reg[RING_W-1:0];
  wire [RING_W-1:0] issue_at = issue_ptr_reg[RING_W-1:0];
  wire [RING_W-1:0] tail_at = tail_ptr_reg[RING_W-1:0];

  assign ring_free = (used != RING[PTR_W-1:0]);
  assign ring_idle = (used == {PTR_W{1'b0}});
  assign in_use = used;
  assign tail_slot = tail_at;
  assign issue_slot = issue_at;
  assign issued_in_use = issue_ptr_reg - tail_ptr_reg;
  assign durable_count = durable_count_reg;

  // -------------------------------------------------------------------------
  // Close and staging
  // -------------------------------------------------------------------------
  // only the sign of the wrapping distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] burst_gap = burst_done_count - burst_mem[staged_slot];
  /* verilator lint_on UNUSEDSIGNAL */
  wire        staged_now = (staged_ptr_reg != closed_ptr_reg) && !burst_gap[11];

  always @(posedge clk) begin
    if (close_valid) begin
      count_mem[close_slot] <= close_count;
      burst_mem[close_slot] <= close_burst;
    end
  end

  // -------------------------------------------------------------------------
  // Hand-off on jal, one unit per two cycles
  // -------------------------------------------------------------------------
  wire [PTR_W-1:0] issue_lead = target_ptr_reg - issue_ptr_reg;
  wire [PTR_W-1:0] issue_span = closed_ptr_reg - issue_ptr_reg;
  wire             issue_urgent = urgent_reg && (issue_lead < issue_span);
  wire             jal_load = !jal_valid && (issue_ptr_reg != staged_ptr_reg);

  always @(posedge clk) begin
    if (!rst_n || jreset) begin
      jal_valid  <= 1'b0;
      jal_ref    <= {`BFT_HANDLE_W{1'b0}};
      jal_id     <= 8'd0;
      jal_urgent <= 1'b0;
    end else if (jal_load) begin
      jal_valid  <= 1'b1;
      jal_ref    <= {4'd0, reg_jrnl_base + {{(28 - RING_W) {1'b0}}, issue_at}};
      jal_id     <= {{(8 - RING_W) {1'b0}}, issue_at};
      jal_urgent <= issue_urgent;
    end else if (jal_valid && jal_ready) begin
      jal_valid <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Positions and retirement
  // -------------------------------------------------------------------------
  wire jpos_journal = jpos_valid && (jpos_id[7:RING_W] == {(8 - RING_W) {1'b0}});
  wire [RING_W-1:0] jpos_slot = jpos_id[RING_W-1:0];
  wire [31:0] durable_gap = mj_durable_pos - pos_mem[tail_at];
  wire             tail_durable = (tail_ptr_reg != issue_ptr_reg) && pos_known_reg[tail_at] &&
                                  !durable_gap[31] && (durable_gap != 32'd0);
  wire retire = check_reg;

  always @(posedge clk) begin
    if (jpos_journal) pos_mem[jpos_slot] <= jpos_pos;
  end

  // The check is registered and skips the cycle after a retire, so each
  // compare sees a settled tail; a reissue of the tail cancels it.
  always @(posedge clk) begin
    if (!rst_n || jreset) begin
      check_reg     <= 1'b0;
      pos_known_reg <= {RING{1'b0}};
    end else begin
      check_reg <= tail_durable && !retire && !(jpos_journal && jpos_slot == tail_at);
      if (jpos_journal) pos_known_reg[jpos_slot] <= 1'b1;
      if (retire) pos_known_reg[tail_at] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) durable_count_reg <= 32'd0;
    else if (retire) durable_count_reg <= durable_count_reg + {22'd0, count_mem[tail_at]};
  end

  assign retired = retire;

  // Records that REPLAY can reach. While the stream holds a unit that no walk from the last root
  // reaches, units at or past the hold position retire from the ring as usual but are not counted
  // here. Units retire in stream order, so the count stops while the last retired unit lies at or
  // past the hold position and follows the ring, a cycle late, otherwise. Two retires are never
  // in adjacent cycles, so the cycle late never counts a held unit.
  reg         beyond_reg;
  reg  [31:0] last_pos_reg;
  reg         last_valid_reg;
  reg  [31:0] reach_count_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] hold_gap = pos_mem[tail_at] - reach_hold_pos;
  wire [31:0] last_gap = last_pos_reg - reach_hold_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        held = reach_hold && ((retire && beyond_reg) || (last_valid_reg && !last_gap[31]));

  always @(posedge clk) begin
    beyond_reg <= !hold_gap[31];
    if (retire) last_pos_reg <= pos_mem[tail_at];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg  <= 1'b0;
      reach_count_reg <= 32'd0;
    end else begin
      if (retire) last_valid_reg <= 1'b1;
      if (!held) reach_count_reg <= durable_count_reg;
    end
  end

  assign reach_count = reach_count_reg;

  // -------------------------------------------------------------------------
  // Pointers and urgency
  // -------------------------------------------------------------------------
  wire [PTR_W-1:0] target_lead = target_ptr_reg - tail_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n || jreset) begin
      closed_ptr_reg <= {PTR_W{1'b0}};
      staged_ptr_reg <= {PTR_W{1'b0}};
      issue_ptr_reg  <= {PTR_W{1'b0}};
      tail_ptr_reg   <= {PTR_W{1'b0}};
      target_ptr_reg <= {PTR_W{1'b0}};
      urgent_reg     <= 1'b0;
    end else begin
      if (close_valid) closed_ptr_reg <= closed_ptr_reg + 1'b1;
      if (staged_now) staged_ptr_reg <= staged_ptr_reg + 1'b1;
      if (jal_valid && jal_ready) issue_ptr_reg <= issue_ptr_reg + 1'b1;
      if (retire) tail_ptr_reg <= tail_ptr_reg + 1'b1;

      if (close_valid && close_forced) begin
        urgent_reg     <= 1'b1;
        target_ptr_reg <= closed_ptr_reg;
      end else if (urgent_last && !ring_idle) begin
        urgent_reg     <= 1'b1;
        target_ptr_reg <= closed_ptr_reg - 1'b1;
      end else if (target_lead >= used) begin
        urgent_reg <= 1'b0;
      end
    end
  end

  assign mj_urgent = urgent_reg;

  // The allocator pads its partial group only until the urgent unit has its
  // position. Past that, padding every later unit's group would cost a whole
  // group per unit while the urgent unit is still being programmed.
  assign mj_pad = urgent_reg && !pos_known_reg[target_ptr_reg[RING_W-1:0]];

endmodule
