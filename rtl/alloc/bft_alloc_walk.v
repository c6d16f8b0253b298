// Program status walker: visits each unit of a finished group and flips, retries or retires it.
// One status is taken at a time. The walker reads the group header, then one unit entry a cycle
// over the group's good planes, and on failure marks the block bad and reports the first
// map/journal position of the group before the group id is released. A failed data group that
// does not fit in the retry queue is walked twice: first for its mark and its tracker, keeping
// its group id, and again from the parked queue once the retry queue has room for its units.
// A group that bft_sched aborted at a fenced block is walked like a failed one, without the
// mark. The fence keeps every failed plane of a block off the NAND until the block is erased,
// so each PROGRAM_FAIL names a plane that has not failed before and is marked.
`include "bft_defs.vh"

module bft_alloc_walk #(
    parameter HDR_W   = 111,
    parameter UNIT_W  = 78,
    parameter RETRY_W = 78
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    active,
    input  wire                    pst_valid,
    output wire                    pst_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `BFT_OPID_W-1:0] pst_opid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             3:0] pst_status,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `BFT_DIE_W-1:0] pst_die,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BFT_PLANE_W-1:0] pst_plane,
    output wire                    hdr_rd_en,
    output wire [`BFT_GROUP_W-1:0] hdr_rd_addr,
    input  wire [       HDR_W-1:0] hdr_rd_data,
    output wire                    unit_rd_en,
    output wire [            11:0] unit_rd_addr,
    input  wire [      UNIT_W-1:0] unit_rd_data,
    output wire                    flip_valid,
    input  wire                    flip_ready,
    output wire [ `BFT_SLOT_W-1:0] flip_slot,
    output wire [  `BFT_PUA_W-1:0] flip_pua,
    input  wire                    retry_group_room,
    output reg                     retry_valid,
    output reg                     retry_claim,
    output reg  [     RETRY_W-1:0] retry_data,
    output reg                     done_valid,
    output reg  [             8:0] done_pos,
    output wire                    mjfail_valid,
    input  wire                    mjfail_ready,
    output wire [            31:0] mjfail_pos,
    output wire                    mjfail_copies,
    output wire [            31:0] mjfail_orig,
    output wire                    badmark_valid,
    input  wire                    badmark_ready,
    output wire [   `BFT_SB_W-1:0] badmark_sb,
    output wire [             7:0] badmark_index,
    output reg                     release_valid,
    output reg  [`BFT_GROUP_W-1:0] release_group,
    output reg                     release_trk_valid,
    output reg  [             3:0] release_tracker,
    output reg                     bad_valid,
    output reg  [   `BFT_SB_W-1:0] bad_sb,
    output reg  [  `BFT_DIE_W-1:0] bad_die,
    output reg  [`BFT_PLANE_W-1:0] bad_plane,
    output reg                     fail_event,
    output reg                     fail_data,
    output reg                     sumfail_valid,
    output wire                    flip_queued
);

  localparam ST_IDLE = 3'd0;
  localparam ST_HDR = 3'd1;
  localparam ST_RUN = 3'd2;
  localparam ST_DRAIN = 3'd3;
  localparam ST_END = 3'd4;
  localparam ST_MJFAIL = 3'd5;

  // walk modes
  localparam MODE_FULL = 2'd0;
  localparam MODE_MARK = 2'd1;
  localparam MODE_RETRY = 2'd2;

  localparam KIND_DATA = 2'd0;
  localparam KIND_MJ = 2'd2;
  localparam KIND_SUM = 2'd3;

  localparam FLIP_DEPTH = 4;
  localparam FLIP_W = `BFT_SLOT_W + `BFT_PUA_W;

  // header fields
  localparam H_POS = 0;
  localparam H_MJCNT = 32;
  localparam H_TRK = 37;
  localparam H_PAGE = 41;
  localparam H_BLOCK = 53;
  localparam H_PMASK = 63;
  localparam H_DIE = 67;
  localparam H_CLASS = 73;
  localparam H_OSB = 75;
  localparam H_ORIG = 78;
  localparam H_COPIES = 110;

  // unit entry fields
  localparam U_REF = 0;
  localparam U_GMI = 33;
  localparam U_SLOT = 64;
  localparam U_KIND = 76;

  // pst queue
  wire        pq_valid;
  wire [13:0] pq_head;
  wire        pq_pop;
  wire [ 2:0] pq_count;
  wire        pq_push_ready;

  bft_fifo #(
      .WIDTH(14),
      .DEPTH(4)
  ) u_pst_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pst_valid && active),
      .s_ready(pq_push_ready),
      .s_data ({pst_opid[`BFT_GROUP_W-1:0], pst_status, pst_plane}),
      .m_valid(pq_valid),
      .m_ready(pq_pop),
      .m_data (pq_head),
      .count  (pq_count)
  );

  assign pst_ready = pq_push_ready && active;

  wire [`BFT_GROUP_W-1:0] pq_group = pq_head[13:6];
  wire                    pq_fail = (pq_head[5:2] != `BFT_NSTS_OK);
  wire                    pq_abort = (pq_head[5:2] == `BFT_NSTS_ABORT);
  wire [`BFT_PLANE_W-1:0] pq_plane = pq_head[1:0];

  // Parked groups: failed or aborted, marked and counted, with their data units still to
  // retry. Each holds its group id, so the queue never holds more than the ids.
  wire                    park_valid;
  wire [`BFT_GROUP_W-1:0] park_group;
  wire                    park_push;
  wire                    park_pop;
  wire                    park_push_ready;
  wire [             8:0] park_count;

  bft_fifo #(
      .WIDTH(`BFT_GROUP_W),
      .DEPTH(256)
  ) u_park_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(park_push),
      .s_ready(park_push_ready),
      .s_data (pq_group),
      .m_valid(park_valid),
      .m_ready(park_pop),
      .m_data (park_group),
      .count  (park_count)
  );

  // A parked group goes first once its units fit, so parked units never wait behind new ones.
  wire                       pick_park = park_valid && retry_group_room;
  reg     [             1:0] mode_reg;
  wire                       from_park = (mode_reg == MODE_RETRY);
  // The group is taken into a flop at the pick. Both queue heads hold until the walk ends, and
  // the unit RAM address then comes from flops, off the parked queue's read mux.
  reg     [`BFT_GROUP_W-1:0] group_reg;
  wire                       cur_fail = from_park || pq_fail;
  // first walk of a failed or aborted group: its units, positions and summary are redone
  wire                       cur_redo = pq_fail && !from_park;
  // a NAND failure: bad mark, record and priority GC
  wire                       cur_mark = cur_redo && !pq_abort;

  reg     [             2:0] state_reg;
  // the class field is read straight from the RAM output
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [       HDR_W-1:0] hdr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [             3:0] index_reg;
  reg                        r1_valid_reg;
  reg     [             3:0] r1_index_reg;
  reg                        badmark_done_reg;

  wire    [      FLIP_W-1:0] flip_head;
  wire                       flip_fifo_valid;
  wire    [             2:0] flip_count;
  wire                       flip_push_ready;

  // Room for this read and the one still in flight. A walk that retries units starts only with
  // room for the whole group in the retry queue, so it never waits for that queue.
  wire                       room = (flip_count < FLIP_DEPTH - 1);
  wire                       read_now = (state_reg == ST_RUN) && room;
  wire    [             1:0] hdr_class = hdr_rd_data[H_CLASS+:2];

  wire    [ `BFT_PLANES-1:0] hdr_pmask = hdr_reg[H_PMASK+:`BFT_PLANES];

  // next good plane above the current one
  reg                        next_plane_found;
  reg     [`BFT_PLANE_W-1:0] next_plane;

  integer                    plane;
  always @(*) begin
    next_plane_found = 1'b0;
    next_plane       = {`BFT_PLANE_W{1'b0}};
    for (plane = `BFT_PLANES - 1; plane >= 0; plane = plane - 1) begin
      if (hdr_pmask[plane] && (plane > index_reg[3:2])) begin
        next_plane_found = 1'b1;
        next_plane       = plane[`BFT_PLANE_W-1:0];
      end
    end
  end

  reg [`BFT_PLANE_W-1:0] first_plane;
  wire [`BFT_PLANES-1:0] rd_pmask = hdr_rd_data[H_PMASK+:`BFT_PLANES];
  // A failed map/journal group opens its recovery round before its positions
  // are released, so the durable prefix never passes them.
  wire rd_mj_need = (hdr_rd_data[H_CLASS+:2] == `BFT_PCLS_MJ) && (hdr_rd_data[H_MJCNT+:5] != 5'd0);

  integer first;
  always @(*) begin
    first_plane = {`BFT_PLANE_W{1'b0}};
    for (first = `BFT_PLANES - 1; first >= 0; first = first - 1) begin
      if (rd_pmask[first]) first_plane = first[`BFT_PLANE_W-1:0];
    end
  end

  wire last_read = (index_reg[1:0] == 2'd3) && !next_plane_found;
  wire end_fail_done = badmark_done_reg || (badmark_valid && badmark_ready);

  wire end_done = (state_reg == ST_END) && (!cur_mark || end_fail_done);

  assign pq_pop    = end_done && !from_park;
  assign park_pop  = end_done && from_park;
  assign park_push = end_done && (mode_reg == MODE_MARK);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      mode_reg         <= MODE_FULL;
      r1_valid_reg     <= 1'b0;
      badmark_done_reg <= 1'b0;
    end else begin
      r1_valid_reg <= read_now;
      case (state_reg)
        ST_IDLE: begin
          if (pick_park || pq_valid) state_reg <= ST_HDR;
          mode_reg         <= pick_park ? MODE_RETRY : MODE_FULL;
          badmark_done_reg <= 1'b0;
        end
        ST_HDR: begin
          state_reg <= (cur_redo && rd_mj_need) ? ST_MJFAIL : ST_RUN;
          // The retry queue only fills from here, so a failed data group that fits now
          // fits at every unit and the walk never waits for room in mid-group.
          if (cur_redo && (hdr_class != `BFT_PCLS_MJ) && !retry_group_room) mode_reg <= MODE_MARK;
        end
        ST_MJFAIL: if (mjfail_ready) state_reg <= ST_RUN;
        ST_RUN: if (read_now && last_read) state_reg <= ST_DRAIN;
        ST_DRAIN: state_reg <= ST_END;
        ST_END: begin
          if (badmark_valid && badmark_ready) badmark_done_reg <= 1'b1;
          if (end_done) state_reg <= ST_IDLE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE) group_reg <= hdr_rd_addr;
    if (state_reg == ST_HDR) begin
      hdr_reg   <= hdr_rd_data;
      index_reg <= {first_plane, 2'd0};
    end else if (read_now) begin
      index_reg <= (index_reg[1:0] != 2'd3) ? index_reg + 1'b1 : {next_plane, 2'd0};
    end
    if (read_now) r1_index_reg <= index_reg;
  end

  assign hdr_rd_en    = (state_reg == ST_IDLE) && (pick_park || pq_valid);
  assign hdr_rd_addr  = pick_park ? park_group : pq_group;
  assign unit_rd_en   = read_now;
  assign unit_rd_addr = {group_reg, index_reg};

  // unit results
  wire [1:0] u_kind = unit_rd_data[U_KIND+:2];
  wire [`BFT_SLOT_W-1:0] u_slot = unit_rd_data[U_SLOT+:`BFT_SLOT_W];
  wire [`BFT_PUA_W-1:0] u_pua = {
    hdr_reg[H_DIE+:`BFT_DIE_W],
    r1_index_reg[3:2],
    hdr_reg[H_BLOCK+:`BFT_BLOCK_W],
    hdr_reg[H_PAGE+:`BFT_PAGE_W],
    r1_index_reg[1:0]
  };
  wire flip_push = r1_valid_reg && (u_kind == KIND_DATA) && !cur_fail;

  bft_fifo #(
      .WIDTH(FLIP_W),
      .DEPTH(FLIP_DEPTH)
  ) u_flip_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(flip_push),
      .s_ready(flip_push_ready),
      .s_data ({u_slot, u_pua}),
      .m_valid(flip_fifo_valid),
      .m_ready(flip_ready && active),
      .m_data (flip_head),
      .count  (flip_count)
  );

  assign flip_queued = flip_push;
  assign flip_valid  = flip_fifo_valid && active;
  assign flip_slot   = flip_head[FLIP_W-1-:`BFT_SLOT_W];
  assign flip_pua    = flip_head[`BFT_PUA_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_valid       <= 1'b0;
      retry_claim       <= 1'b0;
      done_valid        <= 1'b0;
      release_valid     <= 1'b0;
      release_trk_valid <= 1'b0;
      bad_valid         <= 1'b0;
      fail_event        <= 1'b0;
      fail_data         <= 1'b0;
      sumfail_valid     <= 1'b0;
    end else begin
      retry_valid <= r1_valid_reg && (u_kind == KIND_DATA) && cur_fail && (mode_reg != MODE_MARK);
      // a unit counts for pacing when its group fails, parked or not
      retry_claim <= r1_valid_reg && (u_kind == KIND_DATA) && cur_redo;
      done_valid <= r1_valid_reg && (u_kind == KIND_MJ);
      release_valid <= end_done && (mode_reg != MODE_MARK);
      release_trk_valid <= end_done && !from_park;
      bad_valid <= end_done && cur_mark;
      // PROGRAM_FAIL counts every NAND failure
      fail_event <= end_done && cur_redo && !pq_abort;
      fail_data <= end_done && cur_mark && (hdr_reg[H_CLASS+:2] != `BFT_PCLS_MJ);
      sumfail_valid <= r1_valid_reg && (u_kind == KIND_SUM) && cur_redo;
    end
  end

  // A retried unit keeps its slot, handle and GMI and goes back to its own stream.
  always @(posedge clk) begin
    retry_data <= {
      hdr_reg[H_OSB+:`BFT_OSB_W],
      u_slot,
      unit_rd_data[U_GMI+:`BFT_GMI_W],
      unit_rd_data[U_REF+:`BFT_HANDLE_W]
    };
    done_pos <= u_slot[8:0];
    release_group <= group_reg;
    release_tracker <= hdr_reg[H_TRK+:4];
    bad_sb <= hdr_reg[H_BLOCK+:`BFT_SB_W];
    bad_die <= hdr_reg[H_DIE+:`BFT_DIE_W];
    bad_plane <= pq_plane;
  end

  assign badmark_valid = (state_reg == ST_END) && cur_mark && !badmark_done_reg;
  assign badmark_sb    = hdr_reg[H_BLOCK+:`BFT_SB_W];
  assign badmark_index = {hdr_reg[H_DIE+:`BFT_DIE_W], pq_plane};
  assign mjfail_valid  = (state_reg == ST_MJFAIL);
  assign mjfail_pos    = hdr_reg[H_POS+:32];
  assign mjfail_copies = hdr_reg[H_COPIES];
  assign mjfail_orig   = hdr_reg[H_ORIG+:32];

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{
    1'b0, pq_count, flip_push_ready, unit_rd_data[32], pst_opid[15:8], park_push_ready, park_count
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
