// Allocator superblock trackers: a full superblock closes once its groups are back.
// A data superblock whose summary failed or came out short first asks for a rewrite of its P2L
// area on srw and closes with the address that comes back on srw_done. Answers come in request
// order, so a small queue of tracker numbers pairs each answer with its superblock.
`include "bft_defs.vh"

module bft_alloc_trk (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     active,
    input  wire [             27:0] reg_p2l_base,
    input  wire                     commit_valid,
    input  wire [    `BFT_SB_W-1:0] commit_sb,
    input  wire                     commit_empty,
    input  wire [              3:0] commit_area,
    output reg                      free_found,
    output reg  [              3:0] free_index,
    input  wire                     issue_valid,
    input  wire [              3:0] issue_tracker,
    input  wire                     issue_full,
    input  wire                     release_valid,
    input  wire [              3:0] release_tracker,
    input  wire [             15:0] flips_queued,
    input  wire [             15:0] flips_counted,
    input  wire                     sum_first_valid,
    input  wire [              3:0] sum_first_tracker,
    input  wire [   `BFT_PUA_W-1:0] sum_first_pua,
    input  wire                     sum_bad_valid,
    input  wire [              3:0] sum_bad_tracker,
    input  wire                     sum_fail_valid,
    input  wire [              3:0] sum_fail_tracker,
    input  wire                     dead_valid,
    input  wire [              3:0] dead_tracker,
    output reg                      srw_valid,
    input  wire                     srw_ready,
    output reg  [    `BFT_SB_W-1:0] srw_sb,
    output reg  [`BFT_HANDLE_W-1:0] srw_ref,
    input  wire                     srw_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `BFT_SB_W-1:0] srw_done_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     srw_done_ok,
    input  wire [   `BFT_PUA_W-1:0] srw_done_pua,
    input  wire                     open_rec_valid,
    output wire                     open_rec_ready,
    input  wire [   `BFT_REC_W-1:0] open_rec_data,
    output wire                     arec_valid,
    input  wire                     arec_ready,
    output wire [   `BFT_REC_W-1:0] arec_data,
    output reg                      close_valid,
    output reg  [    `BFT_SB_W-1:0] close_sb,
    output reg                      close_sum_ok,
    output reg  [   `BFT_PUA_W-1:0] close_sum_pua,
    output reg                      close_dead,
    output reg  [              3:0] close_area
);

  localparam TRACKERS = 16;

  reg     [  TRACKERS-1:0] trk_valid_reg;
  reg     [  TRACKERS-1:0] trk_full_reg;
  reg     [  TRACKERS-1:0] trk_sum_seen_reg;
  reg     [  TRACKERS-1:0] trk_sum_bad_reg;
  reg     [  TRACKERS-1:0] trk_srw_sent_reg;
  reg     [  TRACKERS-1:0] trk_srw_done_reg;
  reg     [  TRACKERS-1:0] trk_srw_need;
  reg     [  TRACKERS-1:0] trk_dead_reg;
  reg     [ `BFT_SB_W-1:0] trk_sb_reg       [0:TRACKERS-1];
  reg     [           3:0] trk_area_reg     [0:TRACKERS-1];
  reg     [`BFT_PUA_W-1:0] trk_sum_pua_reg  [0:TRACKERS-1];
  reg     [           8:0] trk_out_reg      [0:TRACKERS-1];
  reg     [          15:0] trk_flips_reg    [0:TRACKERS-1];
  reg     [          15:0] flips_behind;
  reg                      close_found;
  reg     [           3:0] close_index;
  reg                      srw_found;
  reg     [           3:0] srw_index;
  reg                      trk_done;

  integer                  tracker;
  always @(*) begin
    free_found  = 1'b0;
    free_index  = 4'd0;
    close_found = 1'b0;
    close_index = 4'd0;
    srw_found   = 1'b0;
    srw_index   = 4'd0;
    for (tracker = TRACKERS - 1; tracker >= 0; tracker = tracker - 1) begin
      if (!trk_valid_reg[tracker]) begin
        free_found = 1'b1;
        free_index = tracker[3:0];
      end
      // A close waits until the table has taken the FLIP of every flip sent
      // for the superblock, so it never sees the close ahead of a FLIP.
      flips_behind = flips_counted - trk_flips_reg[tracker];
      trk_done = trk_valid_reg[tracker] && trk_full_reg[tracker] &&
          (trk_out_reg[tracker] == 9'd0) && !flips_behind[15];
      // Every group is back, so no summary failure can still arrive. A data superblock
      // without a good summary closes only once its rewrite has answered.
      trk_srw_need[tracker] = trk_sum_bad_reg[tracker] && (trk_area_reg[tracker][3:1] < `BFT_OSB_MJ);
      if (trk_done && (!trk_srw_need[tracker] || trk_srw_done_reg[tracker])) begin
        close_found = 1'b1;
        close_index = tracker[3:0];
      end
      if (trk_done && trk_srw_need[tracker] && !trk_srw_sent_reg[tracker]) begin
        srw_found = 1'b1;
        srw_index = tracker[3:0];
      end
    end
  end

  // records: closes go ahead of opens
  wire rq_push_ready;
  wire [1:0] rq_count;
  wire close_go = active && close_found && rq_push_ready;
  wire close_has_sum = trk_sum_seen_reg[close_index] && !trk_sum_bad_reg[close_index];
  wire [`BFT_PUA_W-1:0] close_rec_pua = close_has_sum ? trk_sum_pua_reg[close_index] :
                                                        `BFT_MAP_UNMAPPED;
  wire [`BFT_REC_W-1:0] close_rec = {
    1'b0, `BFT_RT_SB_CLOSE, 16'd0, close_rec_pua, trk_sb_reg[close_index]
  };
  wire arec_fifo_valid;

  assign open_rec_ready = rq_push_ready && !close_go;

  bft_fifo #(
      .WIDTH(`BFT_REC_W),
      .DEPTH(2)
  ) u_rec_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(close_go || open_rec_valid),
      .s_ready(rq_push_ready),
      .s_data (close_go ? close_rec : open_rec_data),
      .m_valid(arec_fifo_valid),
      .m_ready(arec_ready && active),
      .m_data (arec_data),
      .count  (rq_count)
  );

  assign arec_valid = arec_fifo_valid && active;

  // summary rewrite requests, answered in order
  wire       srw_load = active && srw_found && (!srw_valid || srw_ready);
  wire       srw_wait_valid;
  wire [3:0] srw_wait_head;
  wire [4:0] srw_wait_count;
  wire       srw_wait_ready;
  wire       srw_answer = active && srw_done_valid && srw_wait_valid;

  bft_fifo #(
      .WIDTH(4),
      .DEPTH(TRACKERS)
  ) u_srw_wait (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(srw_load),
      .s_ready(srw_wait_ready),
      .s_data (srw_index),
      .m_valid(srw_wait_valid),
      .m_ready(srw_answer),
      .m_data (srw_wait_head),
      .count  (srw_wait_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      srw_valid <= 1'b0;
    end else if (srw_load) begin
      srw_valid <= 1'b1;
    end else if (srw_ready) begin
      srw_valid <= 1'b0;
    end
  end

  // area {context, copy} gives unit 0 of the P2L copy in 4 KiB units
  always @(posedge clk) begin
    if (srw_load) begin
      srw_sb  <= trk_sb_reg[srw_index];
      srw_ref <= {4'd0, reg_p2l_base + {12'd0, trk_area_reg[srw_index], 12'd0}};
    end
  end

  wire [TRACKERS-1:0] trk_up = issue_valid ? (16'd1 << issue_tracker) : 16'd0;
  wire [TRACKERS-1:0] trk_down = release_valid ? (16'd1 << release_tracker) : 16'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_valid_reg <= {TRACKERS{1'b0}};
      trk_full_reg <= {TRACKERS{1'b0}};
      trk_srw_sent_reg <= {TRACKERS{1'b0}};
      trk_srw_done_reg <= {TRACKERS{1'b0}};
      close_valid <= 1'b0;
      for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) trk_out_reg[tracker] <= 9'd0;
    end else begin
      close_valid <= close_go;
      for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
        if (trk_up[tracker] && !trk_down[tracker])
          trk_out_reg[tracker] <= trk_out_reg[tracker] + 1'b1;
        else if (!trk_up[tracker] && trk_down[tracker])
          trk_out_reg[tracker] <= trk_out_reg[tracker] - 1'b1;
      end
      if (issue_valid && issue_full) trk_full_reg[issue_tracker] <= 1'b1;
      if (dead_valid) trk_full_reg[dead_tracker] <= 1'b1;
      if (close_go) trk_valid_reg[close_index] <= 1'b0;
      if (release_valid) trk_flips_reg[release_tracker] <= flips_queued;
      if (srw_load) trk_srw_sent_reg[srw_index] <= 1'b1;
      if (srw_answer) trk_srw_done_reg[srw_wait_head] <= 1'b1;
      if (commit_valid) begin
        trk_srw_sent_reg[free_index] <= 1'b0;
        trk_srw_done_reg[free_index] <= 1'b0;
        trk_valid_reg[free_index] <= 1'b1;
        trk_full_reg[free_index] <= commit_empty;
        trk_out_reg[free_index] <= 9'd0;
        trk_flips_reg[free_index] <= flips_queued;
      end
    end
  end

  // summary state of each tracked superblock
  always @(posedge clk) begin
    if (sum_first_valid) begin
      trk_sum_seen_reg[sum_first_tracker] <= 1'b1;
      trk_sum_pua_reg[sum_first_tracker]  <= sum_first_pua;
    end
    if (sum_bad_valid) trk_sum_bad_reg[sum_bad_tracker] <= 1'b1;
    if (sum_fail_valid) trk_sum_bad_reg[sum_fail_tracker] <= 1'b1;
    if (dead_valid) begin
      trk_sum_bad_reg[dead_tracker] <= 1'b1;
      trk_dead_reg[dead_tracker]    <= 1'b1;
    end
    if (srw_answer) begin
      trk_sum_seen_reg[srw_wait_head] <= 1'b1;
      trk_sum_bad_reg[srw_wait_head]  <= !srw_done_ok;
      trk_sum_pua_reg[srw_wait_head]  <= srw_done_pua;
    end
    if (commit_valid) begin
      trk_sb_reg[free_index]       <= commit_sb;
      trk_area_reg[free_index]     <= commit_area;
      trk_sum_seen_reg[free_index] <= 1'b0;
      trk_sum_bad_reg[free_index]  <= 1'b0;
      trk_dead_reg[free_index]     <= 1'b0;
    end
    if (close_go) begin
      close_sb      <= trk_sb_reg[close_index];
      close_area    <= trk_area_reg[close_index];
      close_sum_ok  <= close_has_sum;
      close_sum_pua <= trk_sum_pua_reg[close_index];
      close_dead    <= trk_dead_reg[close_index];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, rq_count, flips_behind[14:0], srw_wait_count, srw_wait_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
