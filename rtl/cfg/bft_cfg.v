// Config unit: the s_cfg queue, validation of each operation, extent
// allocation, and the epoch commit. One operation is processed at a time. A
// namespace change takes its extents from the free bitmap (lowest free first,
// so replay picks the same ones), has the map pages it needs in them made
// clean, builds the inactive bank, and commits by offering its config record
// to the journal: the bank and epoch flip in the cycle the record is accepted,
// and the operation completes once the journal is durable past that record.
// A shrink or a delete leaves the removed range flagged unmapping; the unmap
// sequencer hands it to bft_trim, and its release (a record of its own, then
// the extents back to the free bitmap) runs here between operations.
`include "bft_defs.vh"

module bft_cfg (
    input wire clk,
    input wire rst_n,

    // config queue
    input  wire                   s_cfg_valid,
    output wire                   s_cfg_ready,
    input  wire [`BFT_CFGD_W-1:0] s_cfg_data,
    input  wire [           30:0] reg_user_capacity,

    // epoch state
    output wire [`BFT_EPOCH_W-1:0] cfg_epoch,
    output wire                    cfg_bank,
    output wire                    cfg_io_enable,

    // translation
    input  wire                  xlat_valid,
    input  wire                  xlat_bank,
    input  wire [ `BFT_NS_W-1:0] xlat_ns,
    input  wire [`BFT_LBA_W-1:0] xlat_lba_first,
    input  wire [`BFT_LBA_W-1:0] xlat_lba_last,
    input  wire                  xlat_old_wait,
    output wire                  xlat_rsp_valid,
    output wire [           3:0] xlat_rsp_status,
    output wire [`BFT_GMI_W-1:0] xlat_rsp_gmi_first,
    output wire [`BFT_GMI_W-1:0] xlat_rsp_gmi_last,

    // config record to the journal
    output wire                  cfgrec_valid,
    input  wire                  cfgrec_ready,
    output wire [`BFT_REC_W-1:0] cfgrec_data,
    input  wire [          31:0] jrnl_append_count,
    input  wire [          31:0] jrnl_durable_count,

    // completions
    output wire                   cfgc_valid,
    input  wire                   cfgc_ready,
    output wire [`BFT_CFGC_W-1:0] cfgc_data,

    // stream map
    output wire                     smap_wr_valid,
    output wire [`BFT_STREAM_W-1:0] smap_wr_stream,
    output wire [              1:0] smap_wr_slot,

    // committed GC tuning
    output wire [7:0] gc_low,
    output wire [7:0] gc_high,
    output wire [7:0] gc_reserve,
    output wire       gc_policy,

    // replay and checkpoint
    output wire        rpl_req_valid,
    input  wire        rpl_req_ready,
    input  wire        rpl_done_valid,
    input  wire [ 3:0] rpl_done_status,
    output wire        ckpt_req_valid,
    input  wire        ckpt_req_ready,
    input  wire        ckpt_start_valid,
    input  wire [31:0] ckpt_start_count,
    input  wire        ckpt_root_valid,
    input  wire [31:0] ckpt_root_info,

    // snapshot loads and record replay by the replay engine
    input  wire                    cld_valid,
    output wire                    cld_ready,
    input  wire [            11:0] cld_addr,
    input  wire [            63:0] cld_data,
    input  wire [`BFT_EPOCH_W-1:0] cld_epoch,
    output wire                    cld_done,
    input  wire                    crep_valid,
    output wire                    crep_ready,
    input  wire [  `BFT_REC_W-1:0] crep_data,

    input wire mapc_fatal,

    // map page fills by the journal
    output wire                     xfill_valid,
    input  wire                     xfill_ready,
    output wire [`BFT_EXTENT_W-1:0] xfill_extent,
    output wire [             10:0] xfill_first,
    output wire [             10:0] xfill_end,
    input  wire                     xfill_done,

    // namespace unmaps through bft_trim
    output wire                  nsq_valid,
    input  wire                  nsq_ready,
    output wire [`BFT_GMI_W-1:0] nsq_gmi,
    output wire [          20:0] nsq_count,
    output wire                  nsq_fence,
    input  wire                  nsdone_valid,

    // config snapshot
    input  wire        csnap_valid,
    input  wire [11:0] csnap_addr,
    output wire        csnap_done,
    output wire [63:0] csnap_data,

    // DIE_RETIRE: check and mask in bft_wl, the drain's end
    output wire                  ret_chk_valid,
    output wire [          31:0] ret_chk_die,
    input  wire                  ret_chk_done,
    input  wire [           3:0] ret_chk_status,
    output wire                  ret_commit,
    output wire                  dret_valid,
    output wire [`BFT_DIE_W-1:0] dret_die,
    output wire                  ret_load_valid,
    output wire [ `BFT_DIES-1:0] ret_load_mask,
    input  wire [ `BFT_DIES-1:0] retired_mask,
    input  wire                  drain_done,

    output wire [`BFT_CFG_EVT_W-1:0] cfg_events
);

  localparam EXT_W = `BFT_EXTENT_W;
  localparam EXTENTS = `BFT_EXTENTS;
  localparam SHIFT = `BFT_EXTENT_SHIFT;
  localparam QUEUE_DEPTH = 4;

  // the old bank stays unchanged for this many cycles after a flip, for
  // translations of commands accepted just before it
  localparam [1:0] OLD_BANK_HOLD = 2'd2;

  localparam [5:0] ST_IDLE = 6'd0;
  localparam [5:0] ST_LOAD = 6'd1;
  localparam [5:0] ST_DECODE = 6'd2;
  localparam [5:0] ST_CHECK = 6'd3;
  localparam [5:0] ST_SYNC = 6'd4;
  localparam [5:0] ST_FIND = 6'd5;
  localparam [5:0] ST_FIND_WAIT = 6'd6;
  localparam [5:0] ST_DRAIN = 6'd7;
  localparam [5:0] ST_CLEAN = 6'd8;
  localparam [5:0] ST_BUILD = 6'd9;
  localparam [5:0] ST_COMMIT = 6'd10;
  localparam [5:0] ST_TARGET = 6'd11;
  localparam [5:0] ST_DURABLE = 6'd12;
  localparam [5:0] ST_CKPT_REQ = 6'd13;
  localparam [5:0] ST_CKPT_START = 6'd14;
  localparam [5:0] ST_RPL_REQ = 6'd15;
  localparam [5:0] ST_RPL_WAIT = 6'd16;
  localparam [5:0] ST_DONE = 6'd17;
  localparam [5:0] ST_GROW = 6'd18;
  localparam [5:0] ST_MOVE = 6'd19;
  localparam [5:0] ST_MOVE_END = 6'd20;
  localparam [5:0] ST_OLD_READ = 6'd21;
  localparam [5:0] ST_OLD_DATA = 6'd22;
  localparam [5:0] ST_OLD_TAKE = 6'd23;
  localparam [5:0] ST_REL_START = 6'd24;
  localparam [5:0] ST_REL_REC = 6'd25;
  localparam [5:0] ST_REL_TARGET = 6'd26;
  localparam [5:0] ST_REL_DURABLE = 6'd27;
  localparam [5:0] ST_REL_FREE = 6'd28;
  localparam [5:0] ST_REL_FREE_END = 6'd29;
  localparam [5:0] ST_REL_BUILD = 6'd30;
  localparam [5:0] ST_REL_DONE = 6'd31;
  localparam [5:0] ST_CLD = 6'd32;
  localparam [5:0] ST_CLD_DONE = 6'd33;
  localparam [5:0] ST_PACK_NS = 6'd34;
  localparam [5:0] ST_PACK_COPY = 6'd35;
  localparam [5:0] ST_PACK_END = 6'd36;
  localparam [5:0] ST_COPYBACK = 6'd37;
  localparam [5:0] ST_COPYBACK_END = 6'd38;
  localparam [5:0] ST_RET_CHECK = 6'd39;
  localparam [5:0] ST_RET_WAIT = 6'd40;

  // kinds of namespace change
  localparam [2:0] K_NONE = 3'd0;
  localparam [2:0] K_CREATE = 3'd1;
  localparam [2:0] K_GROW = 3'd2;
  localparam [2:0] K_SHRINK = 3'd3;
  localparam [2:0] K_DELETE = 3'd4;

  // queue
  reg                    alive_reg;
  wire                   queue_ready;
  wire                   queue_valid;
  wire [`BFT_CFGD_W-1:0] queue_data;
  wire                   queue_pop;
  wire [            2:0] queue_count;

  always @(posedge clk) begin
    if (!rst_n) alive_reg <= 1'b0;
    else alive_reg <= 1'b1;
  end

  bft_fifo #(
      .WIDTH(`BFT_CFGD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_cfg_valid && alive_reg),
      .s_ready(queue_ready),
      .s_data (s_cfg_data),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count)
  );

  assign s_cfg_ready = queue_ready && alive_reg && rst_n;

  // operation registers
  reg [5:0] state_reg;
  reg [7:0] op_reg;
  reg [15:0] seq_reg;
  reg [`BFT_NS_W-1:0] ns_reg;
  reg [31:0] arg0_reg;
  reg [31:0] arg1_reg;
  reg [3:0] status_reg;
  reg [31:0] info_reg;
  reg [32:0] sum_reg;
  reg [EXT_W+1:0] need_reg;
  reg [31:0] target_reg;
  reg [10:0] last_pages_reg;
  reg [2:0] kind_reg;
  reg replay_reg;
  reg [`BFT_EPOCH_W-1:0] rec_epoch_reg;

  // namespace entry of the operation, as committed
  reg q_active_reg;
  reg q_unmap_reg;
  reg [31:0] q_size_reg;
  reg [EXT_W-1:0] q_base_reg;
  reg [EXT_W:0] q_count_reg;

  // grow and release bookkeeping
  reg relocate_reg;
  reg [EXT_W:0] new_base_reg;
  reg [EXT_W:0] new_count_reg;
  reg [EXT_W:0] new_used_reg;
  reg [EXT_W:0] wr_index_reg;
  reg [EXT_W:0] walk_reg;
  reg walk_data_reg;
  reg [EXT_W:0] walk_dest_reg;
  reg [EXT_W-1:0] old_last_reg;
  reg [EXT_W:0] live_reg;

  // compaction of the packed table into the inactive bank
  reg compact_reg;
  reg [`BFT_NS_W:0] pack_ns_reg;
  reg [EXT_W:0] pack_out_reg;
  reg [EXT_W-1:0] pack_base_reg;
  reg [EXT_W:0] pack_count_reg;

  // epoch state
  reg [`BFT_EPOCH_W-1:0] epoch_reg;
  reg bank_reg;
  reg io_enable_reg;
  reg fatal_reg;
  reg [31:0] total_size_reg;
  reg sync_pending_reg;
  reg [1:0] sync_age_reg;

  // committed GC tuning
  reg [7:0] gc_low_reg;
  reg [7:0] gc_high_reg;
  reg [7:0] gc_reserve_reg;
  reg gc_policy_reg;

  // extents
  reg [EXT_W:0] used_reg;
  reg [EXT_W:0] taken_reg;
  wire [EXTENTS-1:0] free_map;
  wire [EXT_W:0] free_count;
  wire find_done;
  wire [EXT_W-1:0] take_extent;
  wire group_empty_next;

  // replay in progress
  reg rpl_active_reg;
  reg rpl_seen_reg;
  reg [3:0] rpl_status_reg;
  reg [15:0] rpl_seq_reg;

  // outputs
  reg cfgrec_valid_reg;
  reg smap_valid_reg;
  reg rpl_req_reg;
  reg ckpt_req_reg;
  reg cld_done_reg;
  reg commit_event_reg;
  reg unmap_event_reg;
  reg ret_commit_reg;
  reg dret_valid_reg;

  wire [7:0] q_op = queue_data[`BFT_CFGD_OP];
  reg release_path_reg;
  wire is_release = release_path_reg;
  wire is_gc = (op_reg == `BFT_CFGOP_GC_TUNE);
  wire is_smap = (op_reg == `BFT_CFGOP_STREAM_MAP);
  wire is_retire = (op_reg == `BFT_CFGOP_DIE_RETIRE);
  wire fatal_now = fatal_reg || mapc_fatal;
  wire io_ok = io_enable_reg || replay_reg;

  // namespace query
  wire ns_active;
  wire ns_unmap;
  wire [31:0] ns_size;
  wire [EXT_W-1:0] ns_base;
  wire [EXT_W:0] ns_count;
  wire [31:0] ns_end;

  // record handshake and flip; a release record does not flip
  wire rec_fire = cfgrec_valid_reg && cfgrec_ready;
  wire replay_flip = replay_reg && (state_reg == ST_COMMIT);
  wire flip = (rec_fire && !is_release) || replay_flip;
  wire [`BFT_EPOCH_W-1:0] epoch_next = replay_reg ? rec_epoch_reg : epoch_reg + 1'b1;

  // durable compare, wrapping
  wire [31:0] durable_gap = jrnl_durable_count - target_reg;
  wire durable = !durable_gap[31];

  // capacity and extent checks
  wire over_capacity = (sum_reg > {2'b00, reg_user_capacity});
  wire no_extents = (need_reg > {1'b0, free_count});
  wire    [         EXT_W+1:0] room_need = {1'b0, used_reg} + need_reg +
      ((kind_reg == K_GROW) && relocate_reg ? {1'b0, q_count_reg} : {(EXT_W + 2) {1'b0}});
  wire no_room = (need_reg != {(EXT_W + 2) {1'b0}}) && (room_need > EXTENTS[EXT_W+1:0]);

  // extents a size needs: ceil(size / 2^20)
  wire [EXT_W:0] arg_extents = arg0_reg[31:SHIFT] + {{EXT_W{1'b0}}, |arg0_reg[SHIFT-1:0]};
  wire [EXT_W:0] size_extents = q_size_reg[31:SHIFT] + {{EXT_W{1'b0}}, |q_size_reg[SHIFT-1:0]};

  wire last_extent = (taken_reg + 1'b1 == need_reg[EXT_W:0]);

  // map pages needed in the last extent: ceil(remaining units / 1,024)
  wire [10:0] last_pages = (arg0_reg[SHIFT-1:0] == 20'd0) ? 11'd1024 :
      ({1'b0, arg0_reg[19:10]} + {10'd0, |arg0_reg[9:0]});

  // extent table reads of the control side, the unmap sequencer and the
  // snapshot port share the snapshot copy, in that order
  wire copy_back_rd = (state_reg == ST_COPYBACK) && !sync_pending_reg;
  wire ctl_rd = (state_reg == ST_MOVE) || (state_reg == ST_OLD_READ) ||
      (state_reg == ST_REL_FREE) || (state_reg == ST_PACK_COPY) || copy_back_rd;
  wire seq_rd_valid;
  wire [EXT_W-1:0] seq_rd_index;
  wire seq_rd_grant = seq_rd_valid && !ctl_rd;
  wire snap_ext_free = !ctl_rd && !seq_rd_valid;
  wire snap_req_en;
  wire [EXT_W-1:0] snap_req_index;
  reg [EXT_W-1:0] ctl_rd_index;
  always @(*) begin
    case (state_reg)
      ST_OLD_READ: ctl_rd_index = q_base_reg + q_count_reg[EXT_W-1:0] - 1'b1;
      ST_PACK_COPY: ctl_rd_index = pack_base_reg + walk_reg[EXT_W-1:0];
      ST_COPYBACK: ctl_rd_index = walk_reg[EXT_W-1:0];
      default: ctl_rd_index = q_base_reg + walk_reg[EXT_W-1:0];
    endcase
  end
  wire rd_en = ctl_rd || seq_rd_grant || snap_req_en;
  wire [EXT_W-1:0] rd_index = ctl_rd ? ctl_rd_index : (seq_rd_grant ? seq_rd_index : snap_req_index);
  wire [EXT_W-1:0] rd_extent;

  // snapshot loads
  reg [11:0] cld_addr_reg;
  reg [63:0] cld_data_reg;
  reg [`BFT_EPOCH_W-1:0] cld_epoch_reg;
  wire [11:0] cld_ext_offset = cld_addr_reg - 12'd32;
  localparam [11:0] UNMAP_BASE = `BFT_CSNAP_UNMAP;
  wire cld_is_ns = (cld_addr_reg[11:5] == 7'd0);
  wire cld_is_ext = !cld_is_ns && !cld_ext_offset[11];
  wire cld_is_end = (cld_addr_reg[11:5] == UNMAP_BASE[11:5]);
  wire cld_is_gc = (cld_addr_reg == `BFT_CSNAP_GC);
  wire cld_is_retired = (cld_addr_reg == `BFT_CSNAP_RETIRED);
  wire [EXT_W-1:0] cld_extent = cld_data_reg[EXT_W-1:0];
  wire ref_hit;
  wire cld_claim = (state_reg == ST_CLD) && cld_is_ext && ref_hit;
  wire [EXT_W:0] cld_ns_end = {1'b0, cld_data_reg[42:32]} + cld_data_reg[55:44];

  // clean marks
  wire clean_take_ready;
  wire clean_idle;
  wire clean_sweeping;
  wire mark_rd_valid;
  wire mark_rd_ready;
  wire [EXT_W-1:0] mark_rd_extent;
  wire [10:0] mark_rd_mark;
  wire take_old = (state_reg == ST_OLD_TAKE);
  wire grow_more = (need_reg != {(EXT_W + 2) {1'b0}});

  bft_cfg_clean u_clean (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_start(rpl_req_reg && rpl_req_ready),
      .sweeping(clean_sweeping),
      .load_valid((state_reg == ST_CLD) && cld_is_ext),
      .load_extent(cld_ext_offset[EXT_W-1:0]),
      .load_mark(cld_data_reg[42:32]),
      .take_valid((state_reg == ST_DRAIN) || take_old),
      .take_ready(clean_take_ready),
      .take_extent(take_old ? old_last_reg : take_extent),
      .take_pages    ((take_old && grow_more) || (!take_old && !last_extent) ? 11'd1024 :
                       last_pages_reg),
      .idle(clean_idle),
      .mark_rd_valid(mark_rd_valid),
      .mark_rd_ready(mark_rd_ready),
      .mark_rd_extent(mark_rd_extent),
      .mark_rd_mark(mark_rd_mark),
      .xfill_valid(xfill_valid),
      .xfill_ready(xfill_ready),
      .xfill_extent(xfill_extent),
      .xfill_first(xfill_first),
      .xfill_end(xfill_end),
      .xfill_done(xfill_done)
  );

  // free extents
  bft_cfg_extents u_extents (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_all       ((state_reg == ST_RPL_REQ) && rpl_req_reg && rpl_req_ready),
      .find_start      (state_reg == ST_FIND),
      .find_done       (find_done),
      .take            ((state_reg == ST_DRAIN) && clean_take_ready),
      .take_extent     (take_extent),
      .group_empty_next(group_empty_next),
      .release_valid   (walk_data_reg && is_release),
      .release_extent  (rd_extent),
      .load_valid      (cld_claim),
      .load_extent     (cld_extent),
      .free_map        (free_map),
      .free_count      (free_count)
  );

  // unmap sequencer
  wire [`BFT_NAMESPACES-1:0] unmap_pending;
  wire [`BFT_NAMESPACES-1:0] active_all;
  wire pack_active;
  wire [31:0] pack_size;
  wire [EXT_W-1:0] pack_base;
  wire [EXT_W:0] pack_count;
  wire pack_build = (state_reg == ST_PACK_NS) && !pack_ns_reg[`BFT_NS_W] &&
      (pack_count != {(EXT_W + 1) {1'b0}}) &&
      !((kind_reg == K_GROW) && (pack_ns_reg[`BFT_NS_W-1:0] == ns_reg));
  wire [`BFT_NS_W-1:0] seq_ns;
  wire [31:0] seq_size;
  wire [EXT_W-1:0] seq_base;
  wire [31:0] seq_end;
  wire release_valid;
  wire [`BFT_NS_W-1:0] release_ns;
  wire release_ready = (state_reg == ST_REL_DONE) && !replay_reg;

  bft_cfg_unmap u_unmap (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (io_enable_reg && !fatal_now),
      .pending      (unmap_pending),
      .ns           (seq_ns),
      .ns_size      (seq_size),
      .ns_base      (seq_base),
      .ns_end       (seq_end),
      .ext_rd_valid (seq_rd_valid),
      .ext_rd_grant (seq_rd_grant),
      .ext_rd_index (seq_rd_index),
      .ext_rd_extent(rd_extent),
      .nsq_valid    (nsq_valid),
      .nsq_ready    (nsq_ready),
      .nsq_gmi      (nsq_gmi),
      .nsq_count    (nsq_count),
      .nsq_fence    (nsq_fence),
      .nsdone_valid (nsdone_valid),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_ns   (release_ns)
  );

  // completions
  wire post_op;
  wire root_busy;
  wire retire_busy;
  wire retire_arm = flip && is_retire && !replay_reg;
  wire retire_durable = (state_reg == ST_DURABLE) && durable && is_retire;
  wire retire_cancel = (state_reg == ST_DURABLE) && !durable && fatal_now && is_retire;
  // the end of an operation in the unit: its completion, or a retire leaving for its drain
  wire op_leave = post_op || retire_durable;

  bft_cfg_cpl u_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_done        ((state_reg == ST_DONE) && !replay_reg),
      .op_info        (info_reg),
      .op_status      (status_reg),
      .op_code        (op_reg),
      .op_seq         (seq_reg),
      .post_op        (post_op),
      .root_arm       ((state_reg == ST_CKPT_REQ) && ckpt_req_reg && ckpt_req_ready),
      .root_seq       (seq_reg),
      .ckpt_root_valid(ckpt_root_valid),
      .ckpt_root_info (ckpt_root_info),
      .root_busy      (root_busy),
      .retire_arm     (retire_arm),
      .retire_seq     (seq_reg),
      .retire_info    ({{(32 - `BFT_EPOCH_W) {1'b0}}, epoch_next}),
      .retire_durable (retire_durable),
      .retire_cancel  (retire_cancel),
      .drain_done     (drain_done),
      .retire_busy    (retire_busy),
      .cfgc_valid     (cfgc_valid),
      .cfgc_ready     (cfgc_ready),
      .cfgc_data      (cfgc_data)
  );

  // between operations: a release first, then replay work, then the queue
  wire at_rest = (state_reg == ST_IDLE) || ((state_reg == ST_RPL_WAIT) && !rpl_seen_reg &&
      !rpl_done_valid);
  wire take_release = (state_reg == ST_IDLE) && release_valid && !fatal_now;
  wire take_crep = at_rest && !take_release && crep_valid;
  wire take_cld = at_rest && !take_release && !crep_valid && cld_valid && !clean_sweeping &&
      !sync_pending_reg;
  // a resize or delete of a namespace whose shrink is still unmapping waits
  // at the head of the queue for the release, so it applies after it
  wire [`BFT_NS_W-1:0] head_ns = queue_data[`BFT_CFGD_NS];
  wire head_waits = ((q_op == `BFT_CFGOP_NS_RESIZE) || (q_op == `BFT_CFGOP_NS_DELETE)) &&
      unmap_pending[head_ns] && active_all[head_ns] && !fatal_now;
  assign queue_pop = (state_reg == ST_IDLE) && !take_release && !crep_valid && !cld_valid &&
      queue_valid && !head_waits;
  // ready does not wait for valid: the walk reads it as the end of the last record's apply
  assign crep_ready = rst_n && at_rest && !take_release;
  assign cld_ready = take_cld;
  wire [5:0] rest_state = rpl_active_reg ? ST_RPL_WAIT : ST_IDLE;
  wire rpl_end = rpl_seen_reg || rpl_done_valid;
  wire [3:0] rpl_end_status = rpl_seen_reg ? rpl_status_reg : rpl_done_status;

  // a replayed record, as the descriptor that made it
  wire [3:0] crep_op = crep_data[57:54];
  wire [30:0] crep_arg = crep_data[30:0];
  reg [31:0] crep_arg0;
  reg [31:0] crep_arg1;
  always @(*) begin
    crep_arg0 = {1'b0, crep_arg};
    crep_arg1 = 32'd0;
    if ({4'd0, crep_op} == `BFT_CFGOP_GC_TUNE) begin
      crep_arg0 = {8'd0, crep_arg[23:0]};
      crep_arg1 = {31'd0, crep_arg[24]};
    end else if ({4'd0, crep_op} == `BFT_CFGOP_STREAM_MAP) begin
      crep_arg0 = {28'd0, crep_arg[5:2]};
      crep_arg1 = {30'd0, crep_arg[1:0]};
    end
  end

  // control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      op_reg           <= 8'd0;
      seq_reg          <= 16'd0;
      ns_reg           <= {`BFT_NS_W{1'b0}};
      arg0_reg         <= 32'd0;
      arg1_reg         <= 32'd0;
      status_reg       <= `BFT_CFGS_OK;
      info_reg         <= 32'd0;
      sum_reg          <= 33'd0;
      need_reg         <= {(EXT_W + 2) {1'b0}};
      target_reg       <= 32'd0;
      last_pages_reg   <= 11'd0;
      kind_reg         <= K_NONE;
      replay_reg       <= 1'b0;
      release_path_reg <= 1'b0;
      rec_epoch_reg    <= {`BFT_EPOCH_W{1'b0}};
      relocate_reg     <= 1'b0;
      compact_reg      <= 1'b0;
      epoch_reg        <= {`BFT_EPOCH_W{1'b0}};
      bank_reg         <= 1'b0;
      io_enable_reg    <= 1'b0;
      fatal_reg        <= 1'b0;
      total_size_reg   <= 32'd0;
      gc_low_reg       <= `BFT_GC_LOW_RESET;
      gc_high_reg      <= `BFT_GC_HIGH_RESET;
      gc_reserve_reg   <= `BFT_GC_RESERVE_RESET;
      gc_policy_reg    <= 1'b0;
      used_reg         <= {(EXT_W + 1) {1'b0}};
      taken_reg        <= {(EXT_W + 1) {1'b0}};
      walk_data_reg    <= 1'b0;
      cfgrec_valid_reg <= 1'b0;
      smap_valid_reg   <= 1'b0;
      rpl_req_reg      <= 1'b0;
      ckpt_req_reg     <= 1'b0;
      rpl_active_reg   <= 1'b0;
      rpl_seen_reg     <= 1'b0;
      rpl_status_reg   <= `BFT_CFGS_OK;
      rpl_seq_reg      <= 16'd0;
      cld_done_reg     <= 1'b0;
      commit_event_reg <= 1'b0;
      unmap_event_reg  <= 1'b0;
      ret_commit_reg   <= 1'b0;
      dret_valid_reg   <= 1'b0;
    end else begin
      smap_valid_reg   <= 1'b0;
      cld_done_reg     <= 1'b0;
      commit_event_reg <= 1'b0;
      unmap_event_reg  <= 1'b0;
      ret_commit_reg   <= 1'b0;
      dret_valid_reg   <= 1'b0;
      if (mapc_fatal) fatal_reg <= 1'b1;
      walk_data_reg <= 1'b0;

      case (state_reg)
        ST_IDLE: begin
          replay_reg <= 1'b0;
          release_path_reg <= take_release ||
              (take_crep && ({4'd0, crep_op} == `BFT_CFGOP_UNMAPPED));
          if (take_release) begin
            op_reg     <= `BFT_CFGOP_UNMAPPED;
            seq_reg    <= 16'd0;
            ns_reg     <= release_ns;
            arg0_reg   <= 32'd0;
            arg1_reg   <= 32'd0;
            kind_reg   <= K_NONE;
            status_reg <= `BFT_CFGS_OK;
            state_reg  <= ST_LOAD;
          end else if (take_crep) begin
            op_reg        <= {4'd0, crep_op};
            seq_reg       <= {6'd0, crep_data[40:31]};
            ns_reg        <= crep_data[45:41];
            arg0_reg      <= crep_arg0;
            arg1_reg      <= crep_arg1;
            rec_epoch_reg <= crep_data[53:46];
            replay_reg    <= 1'b1;
            status_reg    <= `BFT_CFGS_OK;
            kind_reg      <= K_NONE;
            state_reg     <= ST_LOAD;
          end else if (take_cld) begin
            ns_reg        <= cld_addr[`BFT_NS_W-1:0];
            cld_addr_reg  <= cld_addr;
            cld_data_reg  <= cld_data;
            cld_epoch_reg <= cld_epoch;
            state_reg     <= ST_CLD;
          end else if (queue_pop) begin
            op_reg     <= q_op;
            seq_reg    <= queue_data[`BFT_CFGD_SEQ];
            ns_reg     <= queue_data[`BFT_CFGD_NS];
            arg0_reg   <= queue_data[`BFT_CFGD_ARG0];
            arg1_reg   <= queue_data[`BFT_CFGD_ARG1];
            status_reg <= `BFT_CFGS_OK;
            info_reg   <= 32'd0;
            kind_reg   <= K_NONE;
            state_reg  <= ST_LOAD;
          end
        end

        // the namespace entry of the operation, from the active bank
        ST_LOAD: begin
          compact_reg  <= 1'b0;
          q_active_reg <= ns_active;
          q_unmap_reg  <= ns_unmap;
          q_size_reg   <= ns_size;
          q_base_reg   <= ns_base;
          q_count_reg  <= ns_count;
          if (!sync_pending_reg) state_reg <= is_release ? ST_REL_START : ST_DECODE;
        end

        ST_DECODE: begin
          state_reg <= ST_DONE;
          if (fatal_now && !replay_reg) begin
            status_reg <= `BFT_CFGS_FATAL;
          end else begin
            case (op_reg)
              `BFT_CFGOP_NS_CREATE: begin
                if (!io_ok) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if (q_unmap_reg && !q_active_reg) begin
                  status_reg <= `BFT_CFGS_BUSY;
                end else if (q_active_reg || (arg0_reg == 32'd0)) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else begin
                  kind_reg      <= K_CREATE;
                  relocate_reg  <= 1'b0;
                  sum_reg       <= {1'b0, total_size_reg} + {1'b0, arg0_reg};
                  need_reg      <= {1'b0, arg_extents};
                  new_base_reg  <= used_reg;
                  new_count_reg <= arg_extents;
                  wr_index_reg  <= used_reg;
                  state_reg     <= ST_CHECK;
                end
              end
              `BFT_CFGOP_NS_RESIZE: begin
                if (!io_ok) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if (q_unmap_reg) begin
                  status_reg <= `BFT_CFGS_BUSY;
                end else if (!q_active_reg || (arg0_reg == 32'd0)) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else if (arg0_reg < q_size_reg) begin
                  kind_reg      <= K_SHRINK;
                  sum_reg       <= {1'b0, total_size_reg - q_size_reg + arg0_reg};
                  new_base_reg  <= {1'b0, q_base_reg};
                  new_count_reg <= q_count_reg;
                  new_used_reg  <= used_reg;
                  state_reg     <= ST_SYNC;
                end else begin
                  kind_reg  <= K_GROW;
                  sum_reg   <= {1'b0, total_size_reg - q_size_reg} + {1'b0, arg0_reg};
                  need_reg  <= {1'b0, arg_extents - q_count_reg};
                  state_reg <= ST_GROW;
                end
              end
              `BFT_CFGOP_NS_DELETE: begin
                if (!io_ok) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if (q_unmap_reg) begin
                  status_reg <= `BFT_CFGS_BUSY;
                end else if (!q_active_reg) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else begin
                  kind_reg      <= K_DELETE;
                  sum_reg       <= {1'b0, total_size_reg - q_size_reg};
                  new_base_reg  <= {1'b0, q_base_reg};
                  new_count_reg <= q_count_reg;
                  new_used_reg  <= used_reg;
                  state_reg     <= ST_SYNC;
                end
              end
              `BFT_CFGOP_GC_TUNE: begin
                if (!io_ok) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if ((arg0_reg[7:0] >= arg0_reg[15:8]) ||
                             (arg0_reg[23:16] >= arg0_reg[7:0]) || (arg1_reg > 32'd1)) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else begin
                  state_reg <= ST_SYNC;
                end
              end
              `BFT_CFGOP_STREAM_MAP: begin
                if (!io_ok) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if ((arg0_reg >= 32'd16) || (arg1_reg >= 32'd4)) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else begin
                  state_reg <= ST_SYNC;
                end
              end
              `BFT_CFGOP_CHECKPOINT: begin
                if (!io_enable_reg || replay_reg) status_reg <= `BFT_CFGS_BAD_STATE;
                else state_reg <= ST_CKPT_REQ;
              end
              `BFT_CFGOP_REPLAY: begin
                if (io_enable_reg || replay_reg) status_reg <= `BFT_CFGS_BAD_STATE;
                else state_reg <= ST_RPL_REQ;
              end
              // a replayed retire was checked when it was first committed
              `BFT_CFGOP_DIE_RETIRE: begin
                if (replay_reg) state_reg <= ST_SYNC;
                else if (!io_enable_reg) status_reg <= `BFT_CFGS_BAD_STATE;
                else state_reg <= ST_RET_CHECK;
              end
              default: status_reg <= `BFT_CFGS_BAD_OP;
            endcase
          end
        end

        ST_RET_CHECK: state_reg <= ST_RET_WAIT;

        // the retire completion of the previous drain still to be posted counts as a drain
        ST_RET_WAIT: begin
          if (ret_chk_done) begin
            if (ret_chk_status != `BFT_CFGS_OK) begin
              status_reg <= ret_chk_status;
              state_reg  <= ST_DONE;
            end else if (retire_busy) begin
              status_reg <= `BFT_CFGS_BUSY;
              state_reg  <= ST_DONE;
            end else begin
              state_reg <= ST_SYNC;
            end
          end
        end

        // a grow appends in place when its list ends the packed table, else
        // its list moves to the top of the table first
        ST_GROW: begin
          relocate_reg <= ({1'b0, q_base_reg} + q_count_reg != used_reg) &&
              (need_reg != {(EXT_W + 2) {1'b0}});
          state_reg <= ST_CHECK;
        end

        ST_CHECK: begin
          last_pages_reg <= last_pages;
          if (kind_reg == K_GROW) begin
            new_base_reg <= relocate_reg ? used_reg : {1'b0, q_base_reg};
            new_count_reg <= q_count_reg + need_reg[EXT_W:0];
            wr_index_reg  <= relocate_reg ? (used_reg + q_count_reg) :
                ({1'b0, q_base_reg} + q_count_reg);
            new_used_reg <= room_need[EXT_W:0];
            if (!grow_more) new_used_reg <= used_reg;
          end else begin
            new_used_reg <= room_need[EXT_W:0];
          end
          // with too few entries above the used count the table is packed
          // again, which always makes room for extents that are free
          compact_reg <= no_room;
          if (over_capacity || no_extents) begin
            status_reg <= `BFT_CFGS_NO_CAPACITY;
            state_reg  <= ST_DONE;
          end else begin
            state_reg <= ST_SYNC;
          end
        end

        ST_SYNC: begin
          if (!sync_pending_reg) begin
            taken_reg <= {(EXT_W + 1) {1'b0}};
            pack_ns_reg <= {(`BFT_NS_W + 1) {1'b0}};
            pack_out_reg <= {(EXT_W + 1) {1'b0}};
            walk_reg <= {(EXT_W + 1) {1'b0}};
            case (kind_reg)
              K_CREATE: state_reg <= compact_reg ? ST_PACK_NS : ST_FIND;
              K_GROW:
              state_reg <= compact_reg ? ST_PACK_NS : (relocate_reg ? ST_MOVE : ST_OLD_READ);
              K_SHRINK, K_DELETE: state_reg <= ST_BUILD;
              default: begin
                cfgrec_valid_reg <= !replay_reg;
                state_reg        <= ST_COMMIT;
              end
            endcase
          end
        end

        // copy the list to the top of the table, one entry a cycle
        ST_MOVE: begin
          walk_data_reg <= 1'b1;
          walk_dest_reg <= used_reg + walk_reg;
          walk_reg      <= walk_reg + 1'b1;
          if (walk_reg + 1'b1 == q_count_reg) state_reg <= ST_MOVE_END;
        end

        ST_MOVE_END: state_reg <= ST_OLD_READ;

        // compaction: every other list packed in namespace order into the
        // inactive bank, then the list of the operation's namespace
        ST_PACK_NS: begin
          walk_reg <= {(EXT_W + 1) {1'b0}};
          if (pack_ns_reg[`BFT_NS_W]) begin
            new_base_reg <= pack_out_reg;
            if (kind_reg == K_GROW) begin
              pack_base_reg  <= q_base_reg;
              pack_count_reg <= q_count_reg;
              state_reg      <= ST_PACK_COPY;
            end else begin
              wr_index_reg <= pack_out_reg;
              new_used_reg <= pack_out_reg + need_reg[EXT_W:0];
              state_reg    <= ST_FIND;
            end
          end else if (!pack_build) begin
            pack_ns_reg <= pack_ns_reg + 1'b1;
          end else begin
            pack_base_reg  <= pack_base;
            pack_count_reg <= pack_count;
            state_reg      <= ST_PACK_COPY;
          end
        end

        ST_PACK_COPY: begin
          walk_data_reg <= 1'b1;
          walk_dest_reg <= pack_out_reg + walk_reg;
          walk_reg      <= walk_reg + 1'b1;
          if (walk_reg + 1'b1 == pack_count_reg) state_reg <= ST_PACK_END;
        end

        ST_PACK_END: begin
          pack_out_reg <= pack_out_reg + pack_count_reg;
          if (pack_ns_reg[`BFT_NS_W]) begin
            wr_index_reg <= pack_out_reg + pack_count_reg;
            new_used_reg <= pack_out_reg + pack_count_reg + need_reg[EXT_W:0];
            state_reg    <= ST_OLD_READ;
          end else begin
            pack_ns_reg <= pack_ns_reg + 1'b1;
            state_reg   <= ST_PACK_NS;
          end
        end

        // the old last extent needs its pages up to the new size clean
        ST_OLD_READ: state_reg <= ST_OLD_DATA;

        ST_OLD_DATA: begin
          old_last_reg <= rd_extent;
          state_reg    <= ST_OLD_TAKE;
        end

        ST_OLD_TAKE: begin
          if (clean_take_ready) state_reg <= grow_more ? ST_FIND : ST_CLEAN;
        end

        ST_FIND: state_reg <= ST_FIND_WAIT;

        ST_FIND_WAIT: begin
          if (find_done) state_reg <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (clean_take_ready) begin
            taken_reg <= taken_reg + 1'b1;
            if (last_extent) state_reg <= ST_CLEAN;
            else if (group_empty_next) state_reg <= ST_FIND;
          end
        end

        // every fill of the namespace's pages is done before the commit
        ST_CLEAN: begin
          if (clean_idle) state_reg <= ST_BUILD;
        end

        ST_BUILD: begin
          used_reg <= ((kind_reg == K_CREATE) && !compact_reg) ? used_reg + need_reg[EXT_W:0] :
              new_used_reg;
          cfgrec_valid_reg <= !replay_reg;
          state_reg <= ST_COMMIT;
        end

        ST_COMMIT: begin
          if (flip) begin
            cfgrec_valid_reg <= 1'b0;
            epoch_reg        <= epoch_next;
            bank_reg         <= !bank_reg;
            info_reg         <= {{(32 - `BFT_EPOCH_W) {1'b0}}, epoch_next};
            commit_event_reg <= !replay_reg;
            if (kind_reg != K_NONE) total_size_reg <= sum_reg[31:0];
            if (is_smap) smap_valid_reg <= 1'b1;
            if (is_retire) begin
              ret_commit_reg <= 1'b1;
              dret_valid_reg <= !replay_reg;
            end
            if (is_gc) begin
              gc_low_reg     <= arg0_reg[7:0];
              gc_high_reg    <= arg0_reg[15:8];
              gc_reserve_reg <= arg0_reg[23:16];
              gc_policy_reg  <= arg1_reg[0];
            end
            walk_reg  <= {(EXT_W + 1) {1'b0}};
            state_reg <= replay_reg ? (compact_reg ? ST_COPYBACK : ST_DONE) : ST_TARGET;
          end
        end

        // after a compaction the bank that is now inactive takes the packed
        // table, so both banks hold the same extent entries again
        ST_COPYBACK: begin
          if (!sync_pending_reg) begin
            walk_data_reg <= 1'b1;
            walk_dest_reg <= walk_reg;
            walk_reg      <= walk_reg + 1'b1;
            if (walk_reg + 1'b1 == used_reg) state_reg <= ST_COPYBACK_END;
          end
        end

        ST_COPYBACK_END: state_reg <= ST_DONE;

        ST_TARGET: begin
          target_reg <= jrnl_append_count;
          state_reg  <= ST_DURABLE;
        end

        // a retire posts its completion when the drain is done as well
        ST_DURABLE: begin
          if (durable) begin
            if (is_retire) state_reg <= ST_IDLE;
            else state_reg <= compact_reg ? ST_COPYBACK : ST_DONE;
          end else if (fatal_now) begin
            status_reg <= `BFT_CFGS_FATAL;
            state_reg  <= ST_DONE;
          end
        end

        ST_CKPT_REQ: begin
          if (!ckpt_req_reg && !root_busy) begin
            ckpt_req_reg <= 1'b1;
          end
          if (ckpt_req_reg && ckpt_req_ready) begin
            ckpt_req_reg <= 1'b0;
            if (ckpt_start_valid) begin
              target_reg <= ckpt_start_count;
              info_reg   <= ckpt_start_count;
              state_reg  <= ST_DURABLE;
            end else begin
              state_reg <= ST_CKPT_START;
            end
          end
        end

        ST_CKPT_START: begin
          if (ckpt_start_valid) begin
            target_reg <= ckpt_start_count;
            info_reg   <= ckpt_start_count;
            state_reg  <= ST_DURABLE;
          end
        end

        // the tables restart empty; the replay engine loads and replays them
        ST_RPL_REQ: begin
          if (!rpl_req_reg) rpl_req_reg <= 1'b1;
          if (rpl_req_reg && rpl_req_ready) begin
            rpl_req_reg    <= 1'b0;
            rpl_active_reg <= 1'b1;
            rpl_seq_reg    <= seq_reg;
            used_reg       <= {(EXT_W + 1) {1'b0}};
            total_size_reg <= 32'd0;
            state_reg      <= ST_RPL_WAIT;
          end
        end

        ST_RPL_WAIT: begin
          replay_reg       <= 1'b0;
          release_path_reg <= take_crep && ({4'd0, crep_op} == `BFT_CFGOP_UNMAPPED);
          if (take_crep) begin
            op_reg        <= {4'd0, crep_op};
            seq_reg       <= {6'd0, crep_data[40:31]};
            ns_reg        <= crep_data[45:41];
            arg0_reg      <= crep_arg0;
            arg1_reg      <= crep_arg1;
            rec_epoch_reg <= crep_data[53:46];
            replay_reg    <= 1'b1;
            status_reg    <= `BFT_CFGS_OK;
            kind_reg      <= K_NONE;
            state_reg     <= ST_LOAD;
          end else if (take_cld) begin
            ns_reg        <= cld_addr[`BFT_NS_W-1:0];
            cld_addr_reg  <= cld_addr;
            cld_data_reg  <= cld_data;
            cld_epoch_reg <= cld_epoch;
            state_reg     <= ST_CLD;
          end else if (rpl_end) begin
            rpl_active_reg <= 1'b0;
            rpl_seen_reg   <= 1'b0;
            op_reg         <= `BFT_CFGOP_REPLAY;
            seq_reg        <= rpl_seq_reg;
            info_reg       <= 32'd0;
            status_reg     <= rpl_end_status;
            if (rpl_end_status == `BFT_CFGS_OK) io_enable_reg <= 1'b1;
            state_reg <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (replay_reg) state_reg <= rest_state;
          else if (post_op) state_reg <= ST_IDLE;
        end

        // release of a finished unmap: its record, durable, then the extents
        ST_REL_START: begin
          live_reg <= q_active_reg ? size_extents : {(EXT_W + 1) {1'b0}};
          if (replay_reg) begin
            state_reg <= ST_REL_DURABLE;
          end else begin
            cfgrec_valid_reg <= 1'b1;
            state_reg        <= ST_REL_REC;
          end
        end

        ST_REL_REC: begin
          if (rec_fire) begin
            cfgrec_valid_reg <= 1'b0;
            state_reg        <= ST_REL_TARGET;
          end
        end

        ST_REL_TARGET: begin
          target_reg <= jrnl_append_count;
          state_reg  <= ST_REL_DURABLE;
        end

        ST_REL_DURABLE: begin
          if (durable || replay_reg) begin
            walk_reg  <= live_reg;
            state_reg <= (live_reg == q_count_reg) ? ST_REL_BUILD : ST_REL_FREE;
          end
        end

        ST_REL_FREE: begin
          walk_data_reg <= 1'b1;
          walk_reg      <= walk_reg + 1'b1;
          if (walk_reg + 1'b1 == q_count_reg) state_reg <= ST_REL_FREE_END;
        end

        ST_REL_FREE_END: state_reg <= ST_REL_BUILD;

        ST_REL_BUILD: begin
          if ({1'b0, q_base_reg} + q_count_reg == used_reg) begin
            used_reg <= {1'b0, q_base_reg} + live_reg;
          end
          state_reg <= ST_REL_DONE;
        end

        ST_REL_DONE: begin
          unmap_event_reg <= !replay_reg;
          state_reg       <= replay_reg ? rest_state : ST_IDLE;
        end

        ST_CLD: begin
          epoch_reg <= cld_epoch_reg;
          if (cld_is_ns && cld_data_reg[63]) begin
            total_size_reg <= total_size_reg + cld_data_reg[31:0];
          end
          if (cld_is_ns && (cld_ns_end > used_reg)) used_reg <= cld_ns_end;
          if (cld_is_gc) begin
            gc_low_reg     <= cld_data_reg[7:0];
            gc_high_reg    <= cld_data_reg[15:8];
            gc_reserve_reg <= cld_data_reg[23:16];
            gc_policy_reg  <= cld_data_reg[24];
          end
          state_reg <= ST_CLD_DONE;
        end

        ST_CLD_DONE: begin
          cld_done_reg <= 1'b1;
          state_reg    <= rest_state;
        end

        default: state_reg <= ST_IDLE;
      endcase

      // the end of a replay is a pulse, kept until the current work is done
      if (rpl_active_reg && rpl_done_valid && !((state_reg == ST_RPL_WAIT) && rpl_end)) begin
        rpl_seen_reg   <= 1'b1;
        rpl_status_reg <= rpl_done_status;
      end
    end
  end

  // bank synchronisation after a flip; the old bank is kept as long as the
  // front end still holds a command of the old bank that is not translated
  wire sync_ripe = sync_pending_reg && (sync_age_reg == OLD_BANK_HOLD - 2'd1);
  wire sync_do = sync_ripe && !xlat_old_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_pending_reg <= 1'b0;
      sync_age_reg     <= 2'd0;
    end else if (flip) begin
      sync_pending_reg <= 1'b1;
      sync_age_reg     <= 2'd0;
    end else if (sync_do) begin
      sync_pending_reg <= 1'b0;
    end else if (sync_pending_reg && !sync_ripe) begin
      sync_age_reg <= sync_age_reg + 2'd1;
    end
  end

  // config record
  reg [30:0] rec_arg;
  always @(*) begin
    case (op_reg)
      `BFT_CFGOP_NS_CREATE, `BFT_CFGOP_NS_RESIZE: rec_arg = arg0_reg[30:0];
      `BFT_CFGOP_NS_DELETE: rec_arg = 31'd0;
      `BFT_CFGOP_GC_TUNE: rec_arg = {6'd0, arg1_reg[0], arg0_reg[23:0]};
      `BFT_CFGOP_UNMAPPED: rec_arg = q_active_reg ? q_size_reg[30:0] : 31'd0;
      `BFT_CFGOP_DIE_RETIRE: rec_arg = {25'd0, arg0_reg[`BFT_DIE_W-1:0]};
      default: rec_arg = {25'd0, arg0_reg[3:0], arg1_reg[1:0]};
    endcase
  end

  wire [`BFT_EPOCH_W-1:0] rec_epoch = is_release ? epoch_reg : epoch_next;
  assign cfgrec_valid = cfgrec_valid_reg;
  assign cfgrec_data = {
    1'b0, `BFT_RT_CONFIG, op_reg[3:0], rec_epoch, ns_reg, seq_reg[9:0], rec_arg
  };

  assign cfg_epoch = epoch_reg;
  assign cfg_bank = bank_reg;
  assign cfg_io_enable = io_enable_reg;

  assign smap_wr_valid = smap_valid_reg;
  assign smap_wr_stream = arg0_reg[`BFT_STREAM_W-1:0];
  assign smap_wr_slot = arg1_reg[1:0];

  assign gc_low = gc_low_reg;
  assign gc_high = gc_high_reg;
  assign gc_reserve = gc_reserve_reg;
  assign gc_policy = gc_policy_reg;

  assign rpl_req_valid = rpl_req_reg;
  assign ckpt_req_valid = ckpt_req_reg;
  assign cld_done = cld_done_reg;

  assign cfg_events = {unmap_event_reg, commit_event_reg};

  assign ret_chk_valid = (state_reg == ST_RET_CHECK);
  assign ret_chk_die = arg0_reg;
  assign ret_commit = ret_commit_reg;
  assign dret_valid = dret_valid_reg;
  assign dret_die = arg0_reg[`BFT_DIE_W-1:0];
  assign ret_load_valid = (state_reg == ST_CLD) && cld_is_retired;
  assign ret_load_mask = cld_data_reg[`BFT_DIES-1:0];


  // namespace entry writes
  reg build_valid;
  reg [`BFT_NS_W-1:0] build_ns;
  reg [1:0] build_banks;
  reg build_active;
  reg [31:0] build_size;
  reg [EXT_W-1:0] build_base;
  reg [EXT_W:0] build_count;
  reg build_end_en;
  reg [31:0] build_end;
  wire [1:0] inactive_bank = bank_reg ? 2'b01 : 2'b10;

  always @(*) begin
    build_valid  = 1'b0;
    build_ns     = ns_reg;
    build_banks  = inactive_bank;
    build_active = 1'b1;
    build_size   = arg0_reg;
    build_base   = new_base_reg[EXT_W-1:0];
    build_count  = new_count_reg;
    build_end_en = 1'b1;
    build_end    = 32'd0;
    if (state_reg == ST_BUILD) begin
      build_valid = 1'b1;
      if ((kind_reg == K_SHRINK) || (kind_reg == K_DELETE)) build_end = q_size_reg;
      if (kind_reg == K_DELETE) begin
        build_active = 1'b0;
        build_size   = 32'd0;
      end
    end else if (state_reg == ST_REL_BUILD) begin
      build_valid  = 1'b1;
      build_banks  = 2'b11;
      build_active = q_active_reg;
      build_size   = q_size_reg;
      build_base   = q_active_reg ? q_base_reg : {EXT_W{1'b0}};
      build_count  = live_reg;
    end else if (pack_build) begin
      build_valid  = 1'b1;
      build_ns     = pack_ns_reg[`BFT_NS_W-1:0];
      build_active = pack_active;
      build_size   = pack_size;
      build_base   = pack_out_reg[EXT_W-1:0];
      build_count  = pack_count;
      build_end_en = 1'b0;
    end else if ((state_reg == ST_CLD) && cld_is_ns) begin
      build_valid  = 1'b1;
      build_banks  = 2'b11;
      build_active = cld_data_reg[63];
      build_size   = cld_data_reg[31:0];
      build_base   = cld_data_reg[42:32];
      build_count  = cld_data_reg[55:44];
      build_end_en = 1'b0;
    end else if ((state_reg == ST_CLD) && cld_is_end) begin
      build_valid  = 1'b1;
      build_banks  = 2'b11;
      build_active = ns_active;
      build_size   = ns_size;
      build_base   = ns_base;
      build_count  = ns_count;
      build_end    = cld_data_reg[31:0];
    end
  end

  // extent entry writes: taken extents, moved entries and snapshot loads
  wire drain_write = (state_reg == ST_DRAIN) && clean_take_ready;
  wire move_write = walk_data_reg && !is_release;
  wire load_write = (state_reg == ST_CLD) && cld_is_ext;
  wire [EXT_W:0] drain_index = wr_index_reg + taken_reg;
  wire [EXT_W-1:0] ext_wr_index = drain_write ? drain_index[EXT_W-1:0] :
      (move_write ? walk_dest_reg[EXT_W-1:0] : cld_ext_offset[EXT_W-1:0]);
  wire [EXT_W-1:0] ext_wr_extent = drain_write ? take_extent :
      (move_write ? rd_extent : cld_extent);

  // snapshot reads
  wire [`BFT_NS_W-1:0] snap_ns;
  wire [63:0] snap_ns_entry;
  wire [31:0] snap_ns_end;

  // tables
  bft_cfg_tables u_tables (
      .clk               (clk),
      .rst_n             (rst_n),
      .xlat_valid        (xlat_valid),
      .xlat_bank         (xlat_bank),
      .xlat_ns           (xlat_ns),
      .xlat_lba_first    (xlat_lba_first),
      .xlat_lba_last     (xlat_lba_last),
      .xlat_rsp_valid    (xlat_rsp_valid),
      .xlat_rsp_status   (xlat_rsp_status),
      .xlat_rsp_gmi_first(xlat_rsp_gmi_first),
      .xlat_rsp_gmi_last (xlat_rsp_gmi_last),
      .query_bank        (bank_reg),
      .query_ns          (ns_reg),
      .query_active      (ns_active),
      .query_unmap       (ns_unmap),
      .query_size        (ns_size),
      .query_base        (ns_base),
      .query_count       (ns_count),
      .query_end         (ns_end),
      .seq_ns            (seq_ns),
      .seq_size          (seq_size),
      .seq_base          (seq_base),
      .seq_end           (seq_end),
      .unmap_pending     (unmap_pending),
      .active_all        (active_all),
      .pack_ns           (pack_ns_reg[`BFT_NS_W-1:0]),
      .pack_active       (pack_active),
      .pack_size         (pack_size),
      .pack_base         (pack_base),
      .pack_count        (pack_count),
      .ref_index         (cld_ext_offset[EXT_W-1:0]),
      .ref_hit           (ref_hit),
      .clear_all         ((state_reg == ST_RPL_REQ) && rpl_req_reg && rpl_req_ready),
      .ext_wr_valid      (drain_write || move_write || load_write),
      .ext_wr_banks      (compact_reg ? inactive_bank : 2'b11),
      .ext_wr_index      (ext_wr_index),
      .ext_wr_extent     (ext_wr_extent),
      .build_valid       (build_valid),
      .build_banks       (build_banks),
      .build_ns          (build_ns),
      .build_active      (build_active),
      .build_size        (build_size),
      .build_base        (build_base),
      .build_count       (build_count),
      .build_end_en      (build_end_en),
      .build_end         (build_end),
      .sync_valid        (sync_do),
      .sync_from         (bank_reg),
      .snap_bank         (bank_reg),
      .snap_ns           (snap_ns),
      .snap_ns_entry     (snap_ns_entry),
      .snap_ns_end       (snap_ns_end),
      .snap_rd_en        (rd_en),
      .snap_rd_index     (rd_index),
      .snap_rd_extent    (rd_extent)
  );

  // config snapshot port
  bft_cfg_snap u_snap (
      .clk           (clk),
      .rst_n         (rst_n),
      .csnap_valid   (csnap_valid),
      .csnap_addr    (csnap_addr),
      .csnap_done    (csnap_done),
      .csnap_data    (csnap_data),
      .ns_index      (snap_ns),
      .ns_entry      (snap_ns_entry),
      .ns_end        (snap_ns_end),
      .gc_entry      ({39'd0, gc_policy_reg, gc_reserve_reg, gc_high_reg, gc_low_reg}),
      .retired_entry (retired_mask),
      .ext_free      (snap_ext_free),
      .ext_rd_en     (snap_req_en),
      .ext_rd_index  (snap_req_index),
      .ext_rd_extent (rd_extent),
      .mark_rd_valid (mark_rd_valid),
      .mark_rd_ready (mark_rd_ready),
      .mark_rd_extent(mark_rd_extent),
      .mark_rd_mark  (mark_rd_mark)
  );

  // Argument 2 and the reserved descriptor bits are not used by any operation
  // yet. The free bitmap and the end of an operation are brought out for the
  // bound checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{free_map, op_leave, queue_data[`BFT_CFGD_ARG2], queue_data[31:29], queue_count,
                          durable_gap[30:0],
                          cld_data_reg[62:56], cld_data_reg[43], new_base_reg[EXT_W],
                          crep_data[63:58], q_size_reg[31], ns_end, walk_dest_reg[EXT_W],
                          drain_index[EXT_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
