// One flash channel of the scheduler.
// The channel holds the queue payload RAM of its eight dies, picks round robin among the
// dies whose registered decision still holds, reads the payload in the pick cycle and sends
// the header beat the cycle after. Data beats follow without a gap when the port is ready:
// one for a READ, and for a PROGRAM one per unit, taken from the group table (read port
// shared by the channels) or counted up from the journal's DDR base.
// Programs and erases take one more cycle to check their block against the die's fences,
// which PROGRAM_FAILs set and an erase of the block clears. A group program that meets a
// fence goes to NAND without the fenced planes, and one with no plane left never reaches
// NAND and goes back as an ABORT status through the status path.
`include "bft_defs.vh"
`include "bft_sched_defs.vh"

module bft_sched_chan #(
    parameter [2:0] CHANNEL = 3'd0
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        enq_valid,
    input  wire [                 6:0] enq_addr,
    input  wire [      `BFT_SQP_W-1:0] enq_payload,
    input  wire [                 7:0] dec_ok,
    input  wire [8*`BFT_SQ_KIND_W-1:0] dec_kind,
    input  wire [8*`BFT_SQ_SLOT_W-1:0] dec_slot,
    output wire [                 7:0] pick,
    output wire                        opid_valid,
    output wire [                 2:0] opid_die,
    output wire [     `BFT_OPID_W-1:0] opid,
    output wire                        gt_req,
    output wire [    `BFT_GROUP_W-1:0] gt_group,
    output wire [    `BFT_GUNIT_W-1:0] gt_index,
    input  wire                        gt_grant,
    input  wire [   `BFT_HANDLE_W-1:0] gt_ref,
    input  wire                        gt_kind,
    output wire                        m_valid,
    input  wire                        m_ready,
    output wire [       `BFT_NB_W-1:0] m_data,
    input  wire                        fail_valid,
    input  wire [                 2:0] fail_die,
    input  wire [    `BFT_PLANE_W-1:0] fail_plane,
    output wire                        abort_valid,
    input  wire                        abort_ready,
    output wire [      `BFT_NST_W-1:0] abort_data,
    output wire [                 7:0] stripped,
    output wire                        in_program,
    output wire [`BFT_SCHED_EVT_W-1:0] events
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HEAD = 3'd1;
  localparam [2:0] ST_READ_DATA = 3'd2;
  localparam [2:0] ST_PROG_DATA = 3'd3;
  localparam [2:0] ST_CHECK = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;

  reg  [               2:0] state_reg;
  reg  [               2:0] cur_die_reg;
  reg  [`BFT_SQ_KIND_W-1:0] cur_kind_reg;
  reg  [ `BFT_HANDLE_W-1:0] cur_ref_reg;
  reg                       cur_refkind_reg;
  reg                       cur_group_reg;
  reg  [               4:0] beat_reg;
  reg  [               4:0] beats_reg;
  reg                       issued_reg;
  reg                       issued_last_reg;
  reg                       inflight_reg;
  reg                       inflight_last_reg;

  // output port register
  wire                      fifo_s_valid;
  wire                      fifo_s_ready;
  reg  [     `BFT_NB_W-1:0] fifo_s_data;
  wire [               2:0] fifo_count;

  bft_fifo #(
      .WIDTH(`BFT_NB_W),
      .DEPTH(4)
  ) u_port (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_s_valid),
      .s_ready(fifo_s_ready),
      .s_data (fifo_s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (fifo_count)
  );

  // -------------------------------------------------------------------------
  // Die pick
  // -------------------------------------------------------------------------
  wire       can_pick = (state_reg == ST_IDLE) && fifo_s_ready;
  wire [7:0] pick_request = can_pick ? dec_ok : 8'd0;
  wire [7:0] pick_grant;
  wire       pick_any;

  bft_rr_arb #(
      .N(8)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pick_request),
      .accept     (pick_any),
      .grant      (pick_grant),
      .grant_valid(pick_any)
  );

  reg     [               2:0] pick_die;
  reg     [`BFT_SQ_KIND_W-1:0] pick_kind;
  reg     [`BFT_SQ_SLOT_W-1:0] pick_slot;
  integer                      d;
  always @(*) begin
    pick_die  = 3'd0;
    pick_kind = `BFT_SQ_READ;
    pick_slot = {`BFT_SQ_SLOT_W{1'b0}};
    for (d = 0; d < 8; d = d + 1) begin
      if (pick_grant[d]) begin
        pick_die  = d[2:0];
        pick_kind = dec_kind[d*`BFT_SQ_KIND_W+:`BFT_SQ_KIND_W];
        pick_slot = dec_slot[d*`BFT_SQ_SLOT_W+:`BFT_SQ_SLOT_W];
      end
    end
  end

  assign pick = pick_any ? pick_grant : 8'd0;

  // programs and erases go through the fence check
  wire pick_write = (pick_kind == `BFT_SQ_HOST) || (pick_kind == `BFT_SQ_GC) ||
                    (pick_kind == `BFT_SQ_MJ) || (pick_kind == `BFT_SQ_ERASE);

  // -------------------------------------------------------------------------
  // Payload RAM of the channel's eight dies
  // -------------------------------------------------------------------------
  wire [`BFT_SQP_W-1:0] payload;

  bft_ram_1r1w #(
      .WIDTH(`BFT_SQP_W),
      .DEPTH(128)
  ) u_payload (
      .clk    (clk),
      .rd_en  (pick_any),
      .rd_addr({pick_die, pick_slot}),
      .rd_data(payload),
      .wr_en  (enq_valid),
      .wr_addr(enq_addr),
      .wr_data(enq_payload)
  );

  wire [3:0] pmask = payload[`BFT_SQP_PMASK];

  // -------------------------------------------------------------------------
  // Fences of the channel's dies
  // -------------------------------------------------------------------------
  // Each die keeps one fence per open superblock context: the block of the context's last
  // PROGRAM_FAIL on the die and its failed planes. A context's group programs for a die leave
  // its list in order and it never goes back to a block it has left, so by the time it fails
  // in a newer block no group for its older one is left anywhere, and that fence can go.
  // A die runs one group program at a time, so the block and context of its last one are
  // those of a PROGRAM_FAIL that comes back. The failure is applied a cycle after it shows at
  // the head of the status skid, which is safe because the die stays busy until the status is
  // taken and is picked again two cycles after that at the earliest.
  localparam CONTEXTS = 8;
  localparam FENCES = 8 * CONTEXTS;

  reg [`BFT_BLOCK_W-1:0] run_block_reg[0:7];
  reg [`BFT_OSB_W-1:0] run_context_reg[0:7];
  reg [`BFT_BLOCK_W-1:0] fence_block_reg[0:FENCES-1];
  reg [3:0] fence_planes_reg[0:FENCES-1];
  reg fail_valid_reg;
  reg [5:0] fail_entry_reg;
  reg [`BFT_BLOCK_W-1:0] fail_block_reg;
  reg [3:0] fail_planes_reg;
  reg fenced_reg;
  reg [3:0] strip_reg;
  reg [7:0] stripped_reg;
  reg [`BFT_PLANE_W-1:0] abort_plane_reg;

  wire [`BFT_BLOCK_W-1:0] check_block = payload[`BFT_PUA_BLOCK];
  wire [`BFT_OSB_W-1:0] check_context = payload[`BFT_SQP_OSB];
  wire check_group = payload[`BFT_SQP_GROUP];

  // The die's fences are selected by a flop, so only the block compares and the plane merge
  // follow the payload RAM.
  reg [CONTEXTS-1:0] check_same;
  reg [3:0] check_fence;
  integer k;
  always @(*) begin
    check_fence = 4'd0;
    for (k = 0; k < CONTEXTS; k = k + 1) begin
      check_same[k] = fence_block_reg[{cur_die_reg, k[2:0]}] == check_block;
      if (check_same[k]) check_fence = check_fence | fence_planes_reg[{cur_die_reg, k[2:0]}];
    end
  end

  wire [3:0] check_meet = check_fence & pmask;
  wire check_hit = check_group && (check_meet != 4'd0);
  wire check_left = (pmask & ~check_fence) != 4'd0;
  wire check_fenced = check_hit && !check_left;
  wire check_strip = check_hit && check_left;
  wire check_erase = cur_kind_reg == `BFT_SQ_ERASE;
  wire fail_same = (fence_planes_reg[fail_entry_reg] != 4'd0) &&
                   (fence_block_reg[fail_entry_reg] == fail_block_reg);

  reg [`BFT_PLANE_W-1:0] meet_plane;
  integer q;
  integer entry;
  always @(*) begin
    meet_plane = {`BFT_PLANE_W{1'b0}};
    for (q = 3; q >= 0; q = q - 1) begin
      if (check_meet[q]) meet_plane = q[`BFT_PLANE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_valid_reg <= 1'b0;
      stripped_reg   <= 8'd0;
      for (entry = 0; entry < FENCES; entry = entry + 1) fence_planes_reg[entry] <= 4'd0;
    end else begin
      fail_valid_reg <= fail_valid;

      // Each group program sent records whether it lost planes. The die's next one is
      // checked only after this one's status has passed the skid, so one bit a die is enough.
      if ((state_reg == ST_CHECK) && check_group && !check_fenced) begin
        stripped_reg[cur_die_reg] <= check_strip;
      end

      // an erase of a fenced block ends its fences
      if ((state_reg == ST_CHECK) && check_erase) begin
        for (k = 0; k < CONTEXTS; k = k + 1) begin
          if (check_same[k]) fence_planes_reg[{cur_die_reg, k[2:0]}] <= 4'd0;
        end
      end

      // a second failure in the block adds its plane, one in another block replaces it
      if (fail_valid_reg) begin
        if (fail_same) begin
          fence_planes_reg[fail_entry_reg] <= fence_planes_reg[fail_entry_reg] | fail_planes_reg;
        end else begin
          fence_planes_reg[fail_entry_reg] <= fail_planes_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fail_valid) begin
      fail_entry_reg  <= {fail_die, run_context_reg[fail_die]};
      fail_block_reg  <= run_block_reg[fail_die];
      fail_planes_reg <= 4'd1 << fail_plane;
    end
    if (fail_valid_reg && !fail_same) fence_block_reg[fail_entry_reg] <= fail_block_reg;
    if ((state_reg == ST_CHECK) && check_group && !check_fenced) begin
      run_block_reg[cur_die_reg]   <= check_block;
      run_context_reg[cur_die_reg] <= check_context;
    end
    if (state_reg == ST_CHECK) abort_plane_reg <= meet_plane;
  end

  // -------------------------------------------------------------------------
  // Beats
  // -------------------------------------------------------------------------
  wire [`BFT_DIE_W-1:0] cur_die_full = {cur_die_reg, CHANNEL};
  // planes sent: the payload's mask less the fenced planes of a stripped group
  wire [3:0] send_mask = pmask & ~strip_reg;
  reg [3:0] mask_reg;
  wire [2:0] planes = {2'd0, send_mask[0]} + {2'd0, send_mask[1]} + {2'd0, send_mask[2]} +
                      {2'd0, send_mask[3]};
  wire head_ctrl = (cur_kind_reg == `BFT_SQ_SUSPEND) || (cur_kind_reg == `BFT_SQ_RESUME);
  wire head_op = !head_ctrl;
  wire head_read = cur_kind_reg == `BFT_SQ_READ;
  wire head_erase = cur_kind_reg == `BFT_SQ_ERASE;
  wire head_program = head_op && !head_read && !head_erase;

  reg [3:0] head_nk;
  always @(*) begin
    case (cur_kind_reg)
      `BFT_SQ_READ:    head_nk = `BFT_NK_READ;
      `BFT_SQ_ERASE:   head_nk = `BFT_NK_ERASE;
      `BFT_SQ_SUSPEND: head_nk = `BFT_NK_SUSPEND;
      `BFT_SQ_RESUME:  head_nk = `BFT_NK_RESUME;
      default:         head_nk = `BFT_NK_PROGRAM;
    endcase
  end

  wire [`BFT_OPID_W-1:0] ctrl_opid = {`BFT_OIC_CTRL, 7'd0, cur_die_full};
  wire [`BFT_NB_W-1:0] head_beat = head_ctrl ?
      {head_nk, 4'd0, 8'd0, ctrl_opid, cur_die_full, 26'd0} :
      {head_nk, send_mask, 8'd0, payload[`BFT_SQP_OPID], payload[`BFT_SQP_PUA]};

  wire last_req = beat_reg == beats_reg - 5'd1;
  wire jrnl_beat = (state_reg == ST_PROG_DATA) && !cur_group_reg && fifo_s_ready;
  wire read_beat = (state_reg == ST_READ_DATA) && fifo_s_ready;
  wire [3:0] gt_load = {1'b0, fifo_count} + {3'd0, issued_reg} + {3'd0, inflight_reg};

  // a group-table read is issued only when its beat is sure to find room two cycles later
  assign gt_req = (state_reg == ST_PROG_DATA) && cur_group_reg && (beat_reg != beats_reg) &&
                  (gt_load <= 4'd3);
  assign gt_group = cur_ref_reg[`BFT_GROUP_W-1:0];
  // The group table holds unit u of plane p at index {p, u}, so the beat count
  // over the planes present is mapped back to the plane number.
  function [1:0] nth_plane;
    input [1:0] n;
    input [3:0] mask;
    reg [2:0] seen;
    integer p;
    begin
      nth_plane = 2'd0;
      seen = 3'd0;
      for (p = 0; p < 4; p = p + 1) begin
        if (mask[p]) begin
          if (seen == {1'b0, n}) nth_plane = p[1:0];
          seen = seen + 3'd1;
        end
      end
    end
  endfunction

  assign gt_index = {nth_plane(beat_reg[3:2], mask_reg), beat_reg[1:0]};
  wire gt_take = gt_req && gt_grant;

  wire head_send = (state_reg == ST_HEAD) && !fenced_reg;
  assign fifo_s_valid = head_send || read_beat || jrnl_beat || inflight_reg;

  always @(*) begin
    if (state_reg == ST_HEAD) fifo_s_data = head_beat;
    else if (inflight_reg) fifo_s_data = {`BFT_NK_DATA, gt_kind, inflight_last_reg, 26'd0, gt_ref};
    else if (state_reg == ST_READ_DATA)
      fifo_s_data = {`BFT_NK_DATA, cur_refkind_reg, 1'b1, 26'd0, cur_ref_reg};
    else fifo_s_data = {`BFT_NK_DATA, `BFT_REF_DDR, last_req, 26'd0, cur_ref_reg};
  end

  // -------------------------------------------------------------------------
  // Engine
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      cur_die_reg       <= 3'd0;
      cur_kind_reg      <= `BFT_SQ_READ;
      issued_reg        <= 1'b0;
      issued_last_reg   <= 1'b0;
      inflight_reg      <= 1'b0;
      inflight_last_reg <= 1'b0;
      beat_reg          <= 5'd0;
      beats_reg         <= 5'd0;
      fenced_reg        <= 1'b0;
      strip_reg         <= 4'd0;
    end else begin
      issued_reg        <= gt_take;
      issued_last_reg   <= gt_take && last_req;
      inflight_reg      <= issued_reg;
      inflight_last_reg <= issued_last_reg;
      case (state_reg)
        ST_IDLE: begin
          fenced_reg <= 1'b0;
          strip_reg  <= 4'd0;
          if (pick_any) begin
            state_reg    <= pick_write ? ST_CHECK : ST_HEAD;
            cur_die_reg  <= pick_die;
            cur_kind_reg <= pick_kind;
          end
        end
        ST_CHECK: begin
          fenced_reg <= check_fenced;
          strip_reg  <= check_strip ? check_meet : 4'd0;
          state_reg  <= ST_HEAD;
        end
        ST_ABORT: begin
          if (abort_ready) state_reg <= ST_IDLE;
        end
        ST_HEAD: begin
          beat_reg  <= 5'd0;
          beats_reg <= {planes, 2'd0};
          if (fenced_reg) state_reg <= ST_ABORT;
          else if (head_read) state_reg <= ST_READ_DATA;
          else if (head_program && planes != 3'd0) state_reg <= ST_PROG_DATA;
          else state_reg <= ST_IDLE;
        end
        ST_READ_DATA: begin
          if (read_beat) state_reg <= ST_IDLE;
        end
        default: begin
          if (jrnl_beat || gt_take) beat_reg <= beat_reg + 5'd1;
          if (jrnl_beat && last_req) state_reg <= ST_IDLE;
          if (inflight_reg && inflight_last_reg) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_HEAD) begin
      cur_ref_reg     <= payload[`BFT_SQP_REF];
      cur_refkind_reg <= payload[`BFT_SQP_REFKIND];
      cur_group_reg   <= payload[`BFT_SQP_GROUP];
      mask_reg        <= send_mask;
    end else if (jrnl_beat) begin
      cur_ref_reg <= cur_ref_reg + 32'd1;
    end
  end

  assign opid_valid = (state_reg == ST_HEAD) && head_op;
  assign opid_die = cur_die_reg;
  assign opid = payload[`BFT_SQP_OPID];
  assign in_program = (state_reg == ST_PROG_DATA) || (head_send && head_program);

  // The ABORT status carries the lowest fenced plane of the group. The payload RAM is not
  // read again before the channel returns to idle, so the op id holds.
  assign abort_valid = state_reg == ST_ABORT;
  assign abort_data = {
    4'd0, abort_plane_reg, cur_die_full, `BFT_NSTS_ABORT, payload[`BFT_SQP_OPID]
  };

  assign stripped = stripped_reg;

  wire head_push = head_send;
  assign events[`BFT_SEV_READ]    = head_push && head_read;
  assign events[`BFT_SEV_PROGRAM] = head_push && head_program;
  assign events[`BFT_SEV_ERASE]   = head_push && head_erase;
  assign events[`BFT_SEV_SUSPEND] = head_push && (cur_kind_reg == `BFT_SQ_SUSPEND);

endmodule
