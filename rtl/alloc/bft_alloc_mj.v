// Map/journal stream positions: assignment, announcement, durable prefix and failure recovery.
// Positions are counted at placement, which is also the hand-off order because map/journal
// groups leave in placement order, and are announced on jpos once the group is handed to
// bft_sched. A failed program opens a recovery round that copies every unit from the first
// failed position on, and the durable prefix stays at that position until the round programs.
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
    input  wire                     wr_valid,
    input  wire [             31:0] wr_pos,
    input  wire [`BFT_HANDLE_W-1:0] wr_ref,
    input  wire [              7:0] wr_id,
    input  wire                     wr_copy,
    input  wire [             31:0] wr_orig,
    input  wire [   `BFT_PUA_W-1:0] wr_pua,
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
    input  wire [              4:0] fail_count,
    output reg  [             31:0] mj_durable_pos
);

  localparam RING = 512;
  localparam JAL_LIMIT = 10'd128;
  localparam COPY_LIMIT = 10'd500;
  localparam CONTENT_W = `BFT_HANDLE_W + 8 + 32;
  localparam ANN_W = 8 + `BFT_PUA_W;
  localparam COPY_W = `BFT_HANDLE_W + 8 + 32 + 1 + 4;
  localparam COPY_DEPTH = 4;

  localparam FS_IDLE = 2'd0;
  localparam FS_LOOK = 2'd1;
  localparam FS_GOT = 2'd2;

  reg [    31:0] next_reg;
  reg [    31:0] ptr_reg;
  reg [RING-1:0] done_reg;
  reg            hold_reg;
  reg [    31:0] hold_pos_reg;
  reg [    31:0] round_base_reg;
  reg [    31:0] read_ptr_reg;
  reg            reading_reg;
  reg [     9:0] round_end_reg;
  reg            round_end_valid_reg;
  reg [     3:0] gen_reg;
  reg [     1:0] fstate_reg;
  reg [     8:0] fail_pos_reg;

  assign next_pos = next_reg;
  assign hold     = hold_reg;

  // distance back from the next position; the window keeps it under 512
  function [9:0] distance;
    input [9:0] pos;
    begin
      distance = next_reg[9:0] - pos;
    end
  endfunction

  wire        ptr_before_hold = distance(ptr_reg[9:0]) > distance(hold_pos_reg[9:0]);
  wire [31:0] base = (hold_reg && !ptr_before_hold) ? hold_pos_reg : ptr_reg;
  wire [ 9:0] occupancy = distance(base[9:0]);

  assign jal_ok  = active && !hold_reg && (occupancy < JAL_LIMIT);
  assign copy_ok = active && (occupancy < COPY_LIMIT);

  // -------------------------------------------------------------------------
  // Ring of stream contents and of announcements
  // -------------------------------------------------------------------------
  wire [CONTENT_W-1:0] content_rdata;
  wire [ANN_W-1:0] ann_rdata;
  wire [2:0] copy_count;
  wire copy_push_ready;
  reg rr_valid_reg;
  reg [31:0] rr_orig_reg;
  reg rr_last_reg;
  reg [3:0] rr_gen_reg;

  wire read_go = reading_reg && (fstate_reg == FS_IDLE) &&
      (({1'b0, copy_count} + {3'b000, rr_valid_reg}) < COPY_DEPTH - 1);
  wire look_go = (fstate_reg == FS_LOOK);

  bft_ram_1r1w #(
      .WIDTH(CONTENT_W),
      .DEPTH(RING)
  ) u_content_ram (
      .clk    (clk),
      .rd_en  (read_go || look_go),
      .rd_addr(look_go ? fail_pos_reg : read_ptr_reg[8:0]),
      .rd_data(content_rdata),
      .wr_en  (wr_valid),
      .wr_addr(wr_pos[8:0]),
      .wr_data({wr_ref, wr_id, wr_copy ? wr_orig : wr_pos})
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
  wire [COPY_W-1:0] copy_head;

  bft_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(COPY_DEPTH)
  ) u_copy_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rr_valid_reg),
      .s_ready(copy_push_ready),
      .s_data ({content_rdata[CONTENT_W-1-:`BFT_HANDLE_W+8], rr_orig_reg, rr_last_reg, rr_gen_reg}),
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

  // -------------------------------------------------------------------------
  // Positions, durable prefix and recovery rounds
  // -------------------------------------------------------------------------
  wire advance = (ptr_reg != next_reg) && done_reg[ptr_reg[8:0]];
  wire fail_take = fail_valid && fail_ready;
  // During a round every position from the round base on is a copy. A failed
  // group that holds a copy restarts the round from that copy's original.
  wire [9:0] fail_last = fail_pos[9:0] + {5'd0, fail_count} - 10'd1;
  wire fail_first_original = distance(fail_pos[9:0]) > distance(round_base_reg[9:0]);
  wire fail_all_original = distance(fail_last) > distance(round_base_reg[9:0]);

  // Groups finish out of order across dies, so a failure can land ahead of
  // the round. The round then starts again from there.
  wire fail_before_hold = distance(fail_pos[9:0]) > distance(hold_pos_reg[9:0]);
  wire [31:0] look_orig = content_rdata[31:0];
  wire look_restart = (fstate_reg == FS_GOT) && (distance(
      look_orig[9:0]
  ) > distance(
      read_ptr_reg[9:0]
  ));
  wire release_hold = hold_reg && !reading_reg && round_end_valid_reg &&
      (fstate_reg == FS_IDLE) && !fail_valid && (distance(
      ptr_reg[9:0]
  ) <= distance(
      round_end_reg
  ));

  assign fail_ready = active && (fstate_reg == FS_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      next_reg            <= 32'd0;
      ptr_reg             <= 32'd0;
      done_reg            <= {RING{1'b0}};
      hold_reg            <= 1'b0;
      reading_reg         <= 1'b0;
      round_end_valid_reg <= 1'b0;
      gen_reg             <= 4'd0;
      fstate_reg          <= FS_IDLE;
      rr_valid_reg        <= 1'b0;
      mj_durable_pos      <= 32'd0;
    end else begin
      mj_durable_pos <= base;
      rr_valid_reg   <= read_go;
      if (place) next_reg <= next_reg + 1'b1;
      if (advance) begin
        done_reg[ptr_reg[8:0]] <= 1'b0;
        ptr_reg                <= ptr_reg + 1'b1;
      end
      if (done_valid) done_reg[done_pos] <= 1'b1;

      if (read_go) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
        if (read_ptr_reg + 1'b1 == round_base_reg) reading_reg <= 1'b0;
      end

      if (wr_valid && wr_copy && wr_last && (wr_gen == gen_reg)) begin
        round_end_reg       <= wr_pos[9:0] + 1'b1;
        round_end_valid_reg <= 1'b1;
      end

      if (release_hold) hold_reg <= 1'b0;

      case (fstate_reg)
        FS_IDLE: begin
          if (fail_take) begin
            if (!hold_reg) begin
              hold_reg            <= 1'b1;
              hold_pos_reg        <= fail_pos;
              round_base_reg      <= next_reg;
              read_ptr_reg        <= fail_pos;
              reading_reg         <= 1'b1;
              round_end_valid_reg <= 1'b0;
              gen_reg             <= gen_reg + 1'b1;
            end else if (fail_before_hold) begin
              hold_pos_reg        <= fail_pos;
              read_ptr_reg        <= fail_pos;
              reading_reg         <= 1'b1;
              round_end_valid_reg <= 1'b0;
              gen_reg             <= gen_reg + 1'b1;
            end else if (!fail_all_original) begin
              fstate_reg <= FS_LOOK;
            end
          end
        end
        FS_LOOK: fstate_reg <= FS_GOT;
        FS_GOT: begin
          fstate_reg <= FS_IDLE;
          if (look_restart) begin
            read_ptr_reg        <= look_orig;
            reading_reg         <= 1'b1;
            round_end_valid_reg <= 1'b0;
            gen_reg             <= gen_reg + 1'b1;
          end
        end
        default: fstate_reg <= FS_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fail_take) fail_pos_reg <= fail_first_original ? round_base_reg[8:0] : fail_pos[8:0];
    if (read_go) begin
      rr_orig_reg <= read_ptr_reg;
      rr_last_reg <= (read_ptr_reg + 1'b1 == round_base_reg);
      rr_gen_reg  <= gen_reg;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, copy_push_ready, aq_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
