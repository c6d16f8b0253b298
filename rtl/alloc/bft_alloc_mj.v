// Map/journal stream positions: assignment, announcement, durable prefix and failure recovery.
// Positions are counted at placement, which is also the hand-off order, and are announced on
// jpos once the group is handed to bft_sched. A failed program opens a recovery round that
// copies every unit from the first failed position on, and the durable prefix stays at that
// position until the round programs. The round's sources are kept in their own table, so a
// round that keeps failing never pins the position ring and always retries.
`include "bft_defs.vh"

module bft_alloc_mj (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     active,
    output wire [             31:0] next_pos,
    input  wire                     place,
    output wire                     jal_ok,
    output wire                     copy_ok,
    output wire                     hold,
    output wire                     round_pad,
    input  wire                     wr_valid,
    input  wire [             31:0] wr_pos,
    input  wire [`BFT_HANDLE_W-1:0] wr_ref,
    input  wire [              7:0] wr_id,
    input  wire [   `BFT_PUA_W-1:0] wr_pua,
    input  wire                     wr_copy,
    input  wire                     wr_last,
    input  wire [              3:0] wr_gen,
    output wire                     copy_valid,
    input  wire                     copy_ready,
    output wire [`BFT_HANDLE_W-1:0] copy_ref,
    output wire [              7:0] copy_id,
    output wire [             31:0] copy_orig,
    output wire                     copy_last,
    output wire [              3:0] copy_gen,
    input  wire                     ann_valid,
    output wire                     ann_room,
    input  wire [             31:0] ann_pos,
    input  wire [              4:0] ann_count,
    output wire                     jpos_valid,
    output wire [              7:0] jpos_id,
    output wire [             31:0] jpos_pos,
    output wire [   `BFT_PUA_W-1:0] jpos_pua,
    input  wire                     done_valid,
    input  wire [              8:0] done_pos,
    input  wire                     fail_valid,
    output wire                     fail_ready,
    input  wire [             31:0] fail_pos,
    input  wire                     fail_copies,
    input  wire [             31:0] fail_orig,
    output reg  [             31:0] mj_durable_pos
);

  localparam RING = 512;
  localparam SOURCES = 256;
  localparam JAL_LIMIT = 10'd128;
  localparam COPY_LIMIT = 10'd500;
  localparam CONTENT_W = `BFT_HANDLE_W + 8;
  localparam ANN_W = 8 + `BFT_PUA_W;
  localparam COPY_W = CONTENT_W + 32 + 1 + 4;
  localparam COPY_DEPTH = 4;

  reg [    31:0] next_reg;
  reg [    31:0] next_plus_reg;
  reg [    31:0] next_inc_reg;
  reg [    31:0] next_inc2_reg;
  reg            placed_reg;
  reg [    31:0] ptr_reg;
  reg [RING-1:0] done_reg;
  reg            hold_reg;
  reg [    31:0] hold_pos_reg;
  reg [    31:0] round_base_reg;
  reg [    31:0] read_ptr_reg;
  reg            reading_reg;
  reg            from_ring_reg;
  reg            pend_reg;
  reg [    31:0] pend_orig_reg;
  reg [    31:0] round_end_reg;
  reg            round_end_valid_reg;
  reg [     3:0] gen_reg;

  assign next_pos = next_reg;
  assign hold     = hold_reg;

  // "a older than b" for positions that are less than 2^31 apart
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

  // Ring slots are needed from the first open position, and from the read
  // pointer while a round still reads its sources out of the ring.
  wire [ 9:0] open_count = next_reg[9:0] - ptr_reg[9:0];
  wire [ 9:0] read_count = next_reg[9:0] - read_ptr_reg[9:0];
  wire        ring_read = reading_reg && from_ring_reg;
  wire        ptr_before_hold = older(ptr_reg, hold_pos_reg);
  wire [31:0] base = (hold_reg && !ptr_before_hold) ? hold_pos_reg : ptr_reg;

  assign jal_ok = active && !hold_reg && (open_count < JAL_LIMIT);
  assign copy_ok = active && (open_count < COPY_LIMIT) && (!ring_read || (read_count < COPY_LIMIT));

  // -------------------------------------------------------------------------
  // Ring of stream contents, round sources and announcements
  // -------------------------------------------------------------------------
  wire [CONTENT_W-1:0] content_rdata;
  wire [CONTENT_W-1:0] source_rdata;
  wire [ANN_W-1:0] ann_rdata;
  wire [2:0] copy_count;
  wire copy_push_ready;
  reg rr_valid_reg;
  reg rr_ring_reg;
  reg [31:0] rr_orig_reg;
  reg rr_last_reg;
  reg [3:0] rr_gen_reg;

  // one cycle is left to the failure handshake so that it never meets a read
  wire read_go = reading_reg && !fail_valid &&
      (({1'b0, copy_count} + {3'b000, rr_valid_reg}) < COPY_DEPTH - 1);
  wire [31:0] read_index = read_ptr_reg - hold_pos_reg;
  wire [31:0] rr_index = rr_orig_reg - hold_pos_reg;

  bft_ram_1r1w #(
      .WIDTH(CONTENT_W),
      .DEPTH(RING)
  ) u_content_ram (
      .clk    (clk),
      .rd_en  (read_go && from_ring_reg),
      .rd_addr(read_ptr_reg[8:0]),
      .rd_data(content_rdata),
      .wr_en  (wr_valid),
      .wr_addr(wr_pos[8:0]),
      .wr_data({wr_ref, wr_id})
  );

  // sources of the round, by distance from its first position
  bft_ram_1r1w #(
      .WIDTH(CONTENT_W),
      .DEPTH(SOURCES)
  ) u_source_ram (
      .clk    (clk),
      .rd_en  (read_go && !from_ring_reg),
      .rd_addr(read_index[7:0]),
      .rd_data(source_rdata),
      .wr_en  (rr_valid_reg && rr_ring_reg),
      .wr_addr(rr_index[7:0]),
      .wr_data(content_rdata)
  );

  reg         em_busy_reg;
  reg  [31:0] em_pos_reg;
  reg  [ 4:0] em_left_reg;
  reg         e1_valid_reg;
  reg  [31:0] e1_pos_reg;
  wire        aq_valid;
  wire [36:0] aq_head;
  wire [ 2:0] aq_count;
  wire        aq_pop = aq_valid && !em_busy_reg;

  bft_ram_1r1w #(
      .WIDTH(ANN_W),
      .DEPTH(RING)
  ) u_announce_ram (
      .clk    (clk),
      .rd_en  (em_busy_reg),
      .rd_addr(em_pos_reg[8:0]),
      .rd_data(ann_rdata),
      .wr_en  (wr_valid),
      .wr_addr(wr_pos[8:0]),
      .wr_data({wr_id, wr_pua})
  );

  bft_fifo #(
      .WIDTH(37),
      .DEPTH(4)
  ) u_ann_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ann_valid),
      .s_ready(ann_room),
      .s_data ({ann_pos, ann_count}),
      .m_valid(aq_valid),
      .m_ready(aq_pop),
      .m_data (aq_head),
      .count  (aq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      em_busy_reg  <= 1'b0;
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= em_busy_reg;
      if (aq_pop) begin
        em_busy_reg <= (aq_head[4:0] != 5'd0);
      end else if (em_busy_reg && (em_left_reg == 5'd1)) begin
        em_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aq_pop) begin
      em_pos_reg  <= aq_head[36:5];
      em_left_reg <= aq_head[4:0];
    end else if (em_busy_reg) begin
      em_pos_reg  <= em_pos_reg + 1'b1;
      em_left_reg <= em_left_reg - 1'b1;
    end
    if (em_busy_reg) e1_pos_reg <= em_pos_reg;
  end

  assign jpos_valid = e1_valid_reg;
  assign jpos_id    = ann_rdata[ANN_W-1-:8];
  assign jpos_pua   = ann_rdata[`BFT_PUA_W-1:0];
  assign jpos_pos   = e1_pos_reg;

  // copies of the recovery round
  wire [   COPY_W-1:0] copy_head;
  wire [CONTENT_W-1:0] rr_content = rr_ring_reg ? content_rdata : source_rdata;

  bft_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(COPY_DEPTH)
  ) u_copy_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rr_valid_reg),
      .s_ready(copy_push_ready),
      .s_data ({rr_content, rr_orig_reg, rr_last_reg, rr_gen_reg}),
      .m_valid(copy_valid),
      .m_ready(copy_ready),
      .m_data (copy_head),
      .count  (copy_count)
  );

  assign copy_ref  = copy_head[COPY_W-1-:`BFT_HANDLE_W];
  assign copy_id   = copy_head[COPY_W-1-`BFT_HANDLE_W-:8];
  assign copy_orig = copy_head[36:5];
  assign copy_last = copy_head[4];
  assign copy_gen  = copy_head[3:0];

  // Once a round has placed its last copy, no unit can come to fill the group that holds it,
  // because new units wait for the round to end. So that group is padded at once.
  assign round_pad = hold_reg && !reading_reg && !rr_valid_reg && !copy_valid;

  // -------------------------------------------------------------------------
  // Positions, durable prefix and recovery rounds
  // -------------------------------------------------------------------------
  wire advance = (ptr_reg != next_reg) && done_reg[ptr_reg[8:0]];
  wire fail_take = fail_valid && fail_ready;
  wire read_last = (read_ptr_reg + 1'b1 == round_base_reg);

  // A failed copy needs its sources again only if the round has already read them.
  wire fail_before_hold = older(fail_pos, hold_pos_reg);
  wire orig_read = !reading_reg || older(fail_orig, read_ptr_reg);
  wire pend_older = !pend_reg || older(fail_orig, pend_orig_reg);
  wire release_hold = hold_reg && !reading_reg && round_end_valid_reg && !fail_valid && !older(
      ptr_reg, round_end_reg
  );

  assign fail_ready = active;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_reg            <= 32'd0;
      next_plus_reg       <= 32'd1;
      next_inc_reg        <= 32'd2;
      next_inc2_reg       <= 32'd3;
      placed_reg          <= 1'b0;
      ptr_reg             <= 32'd0;
      done_reg            <= {RING{1'b0}};
      hold_reg            <= 1'b0;
      hold_pos_reg        <= 32'd0;
      reading_reg         <= 1'b0;
      pend_reg            <= 1'b0;
      round_end_valid_reg <= 1'b0;
      gen_reg             <= 4'd0;
      rr_valid_reg        <= 1'b0;
      mj_durable_pos      <= 32'd0;
    end else begin
      mj_durable_pos <= base;
      rr_valid_reg   <= read_go;
      // Place settles late, so it only selects between registers. The sums lag the position
      // by a cycle, which the second one covers after a place in the cycle before.
      next_inc_reg  <= next_plus_reg + 32'd1;
      next_inc2_reg <= next_plus_reg + 32'd2;
      placed_reg    <= place;
      if (place) begin
        next_reg      <= next_plus_reg;
        next_plus_reg <= placed_reg ? next_inc2_reg : next_inc_reg;
      end
      if (advance) begin
        done_reg[ptr_reg[8:0]] <= 1'b0;
        ptr_reg                <= ptr_reg + 1'b1;
      end
      if (done_valid) done_reg[done_pos] <= 1'b1;

      // read the sources in order; a deferred restart follows the ring pass
      if (read_go) begin
        if (!read_last) begin
          read_ptr_reg <= read_ptr_reg + 1'b1;
        end else if (pend_reg) begin
          read_ptr_reg        <= pend_orig_reg;
          from_ring_reg       <= 1'b0;
          pend_reg            <= 1'b0;
          round_end_valid_reg <= 1'b0;
          gen_reg             <= gen_reg + 1'b1;
        end else begin
          read_ptr_reg <= read_ptr_reg + 1'b1;
          reading_reg  <= 1'b0;
        end
      end

      if (wr_valid && wr_copy && wr_last && (wr_gen == gen_reg)) begin
        round_end_reg       <= wr_pos + 1'b1;
        round_end_valid_reg <= 1'b1;
      end

      if (release_hold) hold_reg <= 1'b0;

      // The unit placed in this cycle takes position next_reg and belongs to
      // the round, so the round base counts it.
      if (fail_take) begin
        if (!hold_reg || fail_before_hold) begin
          hold_reg            <= 1'b1;
          hold_pos_reg        <= fail_pos;
          read_ptr_reg        <= fail_pos;
          reading_reg         <= 1'b1;
          from_ring_reg       <= 1'b1;
          pend_reg            <= 1'b0;
          round_end_valid_reg <= 1'b0;
          gen_reg             <= gen_reg + 1'b1;
          if (!hold_reg) round_base_reg <= place ? next_plus_reg : next_reg;
        end else if (fail_copies && orig_read) begin
          if (ring_read) begin
            pend_reg <= 1'b1;
            if (pend_older) pend_orig_reg <= fail_orig;
          end else begin
            read_ptr_reg        <= fail_orig;
            reading_reg         <= 1'b1;
            from_ring_reg       <= 1'b0;
            round_end_valid_reg <= 1'b0;
            gen_reg             <= gen_reg + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read_go) begin
      rr_ring_reg <= from_ring_reg;
      rr_orig_reg <= read_ptr_reg;
      rr_last_reg <= read_last && !pend_reg;
      rr_gen_reg  <= gen_reg;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, copy_push_ready, aq_count, read_index[31:8], rr_index[31:8]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
