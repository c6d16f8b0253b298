// Operation state machine of the config unit. It takes one operation at a
// time from the queue, a release of a finished unmap or a replayed record
// first, validates it against the committed configuration, sequences the
// extent takes and fills of a namespace change, offers the config record and
// waits until the journal is durable past it. Checkpoint and replay requests
// and the snapshot loads of a replay run here too.
`include "bft_defs.vh"
`include "bft_cfg_states.vh"

module bft_cfg_ctl (
    input wire clk,
    input wire rst_n,

    // queue head
    input  wire                   queue_valid,
    input  wire [`BFT_CFGD_W-1:0] queue_data,
    output wire                   queue_pop,
    input  wire [           30:0] reg_user_capacity,

    // committed state
    input wire                    io_enable,
    input wire                    fatal,
    input wire [            31:0] total_size,
    input wire                    sync_pending,
    input wire [`BFT_EPOCH_W-1:0] epoch_next,

    // config record and journal counts
    output wire        cfgrec_valid,
    input  wire        cfgrec_ready,
    input  wire [31:0] jrnl_append_count,
    input  wire [31:0] jrnl_durable_count,

    // replay and checkpoint
    output wire        rpl_req_valid,
    input  wire        rpl_req_ready,
    input  wire        rpl_done_valid,
    input  wire [ 3:0] rpl_done_status,
    output wire        ckpt_req_valid,
    input  wire        ckpt_req_ready,
    input  wire        ckpt_start_valid,
    input  wire [31:0] ckpt_start_count,

    // snapshot loads and record replay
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

    // namespace entry of the operation, from the active bank
    input wire                     ns_active,
    input wire                     ns_unmap,
    input wire [             31:0] ns_size,
    input wire [`BFT_EXTENT_W-1:0] ns_base,
    input wire [  `BFT_EXTENT_W:0] ns_count,

    // extents, clean marks and walks
    input wire [`BFT_EXTENT_W:0] free_count,
    input wire                   find_done,
    input wire                   group_empty_next,
    input wire                   clean_take_ready,
    input wire                   clean_idle,
    input wire                   clean_sweeping,
    input wire                   list_last,
    input wire                   pack_last,
    input wire                   used_last,
    input wire                   last_extent,
    input wire                   pack_done,
    input wire                   pack_build,
    input wire [`BFT_EXTENT_W:0] pack_out,
    input wire [`BFT_EXTENT_W:0] pack_count,

    // unmap sequencer
    input wire                        release_valid,
    input wire [       `BFT_NS_W-1:0] release_ns,
    input wire [`BFT_NAMESPACES-1:0] unmap_pending,
    input wire [`BFT_NAMESPACES-1:0] active_all,

    // capacity check of the operation
    input wire        cap_done,
    input wire [31:0] cap_limit,

    // completions and the DIE_RETIRE check
    input wire       post_op,
    input wire       root_busy,
    input wire       retire_busy,
    input wire       ret_chk_done,
    input wire [3:0] ret_chk_status,

    // operation registers
    output wire [  `BFT_CFG_ST_W-1:0] state,
    output wire [                7:0] op,
    output wire [               15:0] seq,
    output wire [      `BFT_NS_W-1:0] ns,
    output wire [               31:0] arg0,
    output wire [               31:0] arg1,
    output wire [                3:0] status,
    output wire [               31:0] info,
    output wire [                2:0] kind,
    output wire                       replay,
    output wire                       release_path,
    output wire [ `BFT_EPOCH_W-1:0]   rec_epoch,
    output wire                       is_gc,
    output wire                       is_smap,
    output wire                       is_retire,
    output wire                       q_active,
    output wire [               31:0] q_size,
    output wire [`BFT_EXTENT_W-1:0]   q_base,
    output wire [  `BFT_EXTENT_W:0]   q_count,
    output wire [  `BFT_EXTENT_W:0]   new_base,
    output wire [  `BFT_EXTENT_W:0]   new_count,
    output wire [  `BFT_EXTENT_W:0]   wr_index,
    output wire [`BFT_EXTENT_W+1:0]   need,
    output wire [               10:0] last_pages,
    output wire [  `BFT_EXTENT_W:0]   used,
    output wire [  `BFT_EXTENT_W:0]   live,
    output wire                       compact,
    output wire [               31:0] size_total,

    // events of the state machine
    output wire flip,
    output wire replay_flip,
    output wire commit,
    output wire durable,
    output wire rel_go,
    output wire take_release,
    output wire rpl_start,
    output wire rpl_active,
    output wire io_set,
    output wire unmap_event,

    // the snapshot entry being loaded
    output wire                     cld_apply,
    output wire                     cld_is_ns,
    output wire                     cld_is_ext,
    output wire                     cld_is_end,
    output wire                     cld_is_gc,
    output wire                     cld_is_retired,
    output wire                     cld_is_smap,
    output wire [`BFT_EXTENT_W-1:0] cld_index,
    output wire [`BFT_EXTENT_W-1:0] cld_extent,
    output wire [             63:0] cld_entry,
    output wire [`BFT_EPOCH_W-1:0]  cld_entry_epoch
);

  localparam EXT_W = `BFT_EXTENT_W;
  localparam SHIFT = `BFT_EXTENT_SHIFT;
  localparam EXTENTS = `BFT_EXTENTS;

  reg [`BFT_CFG_ST_W-1:0] state_reg;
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
  reg release_path_reg;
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
  reg [EXT_W:0] live_reg;
  reg compact_reg;
  reg [EXT_W:0] used_reg;
  reg [31:0] cap_limit_reg;

  // replay in progress
  reg rpl_active_reg;
  reg rpl_seen_reg;
  reg [3:0] rpl_status_reg;
  reg [15:0] rpl_seq_reg;

  // outputs
  reg cfgrec_valid_reg;
  reg rpl_req_reg;
  reg ckpt_req_reg;
  reg cld_done_reg;
  reg unmap_event_reg;

  // snapshot entry being loaded
  reg [11:0] cld_addr_reg;
  reg [63:0] cld_data_reg;
  reg [`BFT_EPOCH_W-1:0] cld_epoch_reg;

  wire [7:0] q_op = queue_data[`BFT_CFGD_OP];
  wire is_release = release_path_reg;
  assign is_gc = (op_reg == `BFT_CFGOP_GC_TUNE);
  assign is_smap = (op_reg == `BFT_CFGOP_STREAM_MAP);
  assign is_retire = (op_reg == `BFT_CFGOP_DIE_RETIRE);
  wire fatal_now = fatal || mapc_fatal;
  wire io_ok = io_enable || replay_reg;

  // record handshake and flip; a release record does not flip
  wire rec_fire = cfgrec_valid_reg && cfgrec_ready;
  assign replay_flip = replay_reg && (state_reg == `BFT_CFG_ST_COMMIT);
  assign flip = (rec_fire && !is_release) || replay_flip;
  assign commit = flip && (state_reg == `BFT_CFG_ST_COMMIT);

  // durable compare, wrapping
  wire [31:0] durable_gap = jrnl_durable_count - target_reg;
  assign durable = !durable_gap[31];
  assign rel_go = durable || replay_reg;

  // capacity and extent checks
  wire over_capacity = (sum_reg > {2'b00, reg_user_capacity}) ||
      (!replay_reg && (sum_reg > {1'b0, cap_limit_reg}));
  wire over_rule = ({1'b0, reg_user_capacity} > cap_limit);
  wire no_extents = (need_reg > {1'b0, free_count});
  wire    [         EXT_W+1:0] room_need = {1'b0, used_reg} + need_reg +
      ((kind_reg == `BFT_CFG_K_GROW) && relocate_reg ? {1'b0, q_count_reg} :
       {(EXT_W + 2) {1'b0}});
  wire no_room = (need_reg != {(EXT_W + 2) {1'b0}}) && (room_need > EXTENTS[EXT_W+1:0]);
  wire grow_more = (need_reg != {(EXT_W + 2) {1'b0}});

  // extents a size needs: ceil(size / 2^20)
  wire [EXT_W:0] arg_extents = arg0_reg[31:SHIFT] + {{EXT_W{1'b0}}, |arg0_reg[SHIFT-1:0]};
  wire [EXT_W:0] size_extents = q_size_reg[31:SHIFT] + {{EXT_W{1'b0}}, |q_size_reg[SHIFT-1:0]};

  // map pages needed in the last extent: ceil(remaining units / 1,024)
  wire [10:0] last_pages_arg = (arg0_reg[SHIFT-1:0] == 20'd0) ? 11'd1024 :
      ({1'b0, arg0_reg[19:10]} + {10'd0, |arg0_reg[9:0]});

  // snapshot load decode
  wire [11:0] cld_ext_offset = cld_addr_reg - 12'd32;
  localparam [11:0] UNMAP_BASE = `BFT_CSNAP_UNMAP;
  localparam [11:0] SMAP_ADDR = `BFT_CSNAP_RETIRED + 12'd1;
  assign cld_is_ns = (cld_addr_reg[11:5] == 7'd0);
  assign cld_is_ext = !cld_is_ns && !cld_ext_offset[11];
  assign cld_is_end = (cld_addr_reg[11:5] == UNMAP_BASE[11:5]);
  assign cld_is_gc = (cld_addr_reg == `BFT_CSNAP_GC);
  assign cld_is_retired = (cld_addr_reg == `BFT_CSNAP_RETIRED);
  assign cld_is_smap = (cld_addr_reg == SMAP_ADDR);
  assign cld_apply = (state_reg == `BFT_CFG_ST_CLD);
  wire [EXT_W:0] cld_ns_end = {1'b0, cld_data_reg[42:32]} + cld_data_reg[55:44];

  // between operations: a release first, then replay work, then the queue
  wire rest_now = (state_reg == `BFT_CFG_ST_IDLE) ||
      ((state_reg == `BFT_CFG_ST_RPL_WAIT) && !rpl_seen_reg);
  wire release_hold = (state_reg == `BFT_CFG_ST_IDLE) && release_valid;
  assign take_release = release_hold && !fatal_now;

  // Loads and replayed records take turns: a load request gives the turn to
  // loads and a record request gives it back. Both readies then come from
  // registered state alone, so no input of the unit reaches them, and they
  // are never high together. A rpl_done that meets a load or a record is kept.
  reg load_turn_reg;

  always @(posedge clk) begin
    if (!rst_n) load_turn_reg <= 1'b0;
    else if (cld_valid) load_turn_reg <= 1'b1;
    else if (crep_valid) load_turn_reg <= 1'b0;
  end

  assign cld_ready = rst_n && load_turn_reg && rest_now && !release_hold && !clean_sweeping &&
      !sync_pending && !cld_done_reg;
  wire take_cld = cld_valid && cld_ready;
  wire take_crep = rest_now && !take_release && !load_turn_reg && crep_valid;
  // a resize or delete of a namespace whose shrink is still unmapping waits
  // at the head of the queue for the release, so it applies after it
  wire [`BFT_NS_W-1:0] head_ns = queue_data[`BFT_CFGD_NS];
  wire head_waits = ((q_op == `BFT_CFGOP_NS_RESIZE) || (q_op == `BFT_CFGOP_NS_DELETE)) &&
      unmap_pending[head_ns] && active_all[head_ns] && !fatal_now;
  assign queue_pop = (state_reg == `BFT_CFG_ST_IDLE) && !take_release && !crep_valid &&
      !cld_valid && queue_valid && !head_waits;
  // Ready does not wait for valid: the walk reads it as the end of the last record's apply.
  // It leaves out the fatal term of take_release, which only matters outside a replay, so
  // that mapc_fatal has no path through the unit to the journal.
  assign crep_ready = rst_n && rest_now && !release_hold && !load_turn_reg;
  wire [`BFT_CFG_ST_W-1:0] rest_state = rpl_active_reg ? `BFT_CFG_ST_RPL_WAIT : `BFT_CFG_ST_IDLE;
  wire rpl_end = rpl_seen_reg || rpl_done_valid;
  wire [3:0] rpl_end_status = rpl_seen_reg ? rpl_status_reg : rpl_done_status;
  assign rpl_start = (state_reg == `BFT_CFG_ST_RPL_REQ) && rpl_req_reg && rpl_req_ready;
  assign io_set = (state_reg == `BFT_CFG_ST_RPL_WAIT) && !take_crep && !take_cld && rpl_end &&
      (rpl_end_status == `BFT_CFGS_OK);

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

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= `BFT_CFG_ST_IDLE;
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
      kind_reg         <= `BFT_CFG_K_NONE;
      replay_reg       <= 1'b0;
      release_path_reg <= 1'b0;
      rec_epoch_reg    <= {`BFT_EPOCH_W{1'b0}};
      relocate_reg     <= 1'b0;
      compact_reg      <= 1'b0;
      used_reg         <= {(EXT_W + 1) {1'b0}};
      cap_limit_reg    <= 32'd0;
      cfgrec_valid_reg <= 1'b0;
      rpl_req_reg      <= 1'b0;
      ckpt_req_reg     <= 1'b0;
      rpl_active_reg   <= 1'b0;
      rpl_seen_reg     <= 1'b0;
      rpl_status_reg   <= `BFT_CFGS_OK;
      rpl_seq_reg      <= 16'd0;
      cld_done_reg     <= 1'b0;
      unmap_event_reg  <= 1'b0;
    end else begin
      cld_done_reg    <= 1'b0;
      unmap_event_reg <= 1'b0;

      case (state_reg)
        `BFT_CFG_ST_IDLE: begin
          replay_reg <= 1'b0;
          release_path_reg <= take_release ||
              (take_crep && ({4'd0, crep_op} == `BFT_CFGOP_UNMAPPED));
          if (take_release) begin
            op_reg     <= `BFT_CFGOP_UNMAPPED;
            seq_reg    <= 16'd0;
            ns_reg     <= release_ns;
            arg0_reg   <= 32'd0;
            arg1_reg   <= 32'd0;
            kind_reg   <= `BFT_CFG_K_NONE;
            status_reg <= `BFT_CFGS_OK;
            state_reg  <= `BFT_CFG_ST_LOAD;
          end else if (take_crep) begin
            op_reg        <= {4'd0, crep_op};
            seq_reg       <= {6'd0, crep_data[40:31]};
            ns_reg        <= crep_data[45:41];
            arg0_reg      <= crep_arg0;
            arg1_reg      <= crep_arg1;
            rec_epoch_reg <= crep_data[53:46];
            replay_reg    <= 1'b1;
            status_reg    <= `BFT_CFGS_OK;
            kind_reg      <= `BFT_CFG_K_NONE;
            state_reg     <= `BFT_CFG_ST_LOAD;
          end else if (take_cld) begin
            ns_reg        <= cld_addr[`BFT_NS_W-1:0];
            cld_addr_reg  <= cld_addr;
            cld_data_reg  <= cld_data;
            cld_epoch_reg <= cld_epoch;
            state_reg     <= `BFT_CFG_ST_CLD;
          end else if (queue_pop) begin
            op_reg     <= q_op;
            seq_reg    <= queue_data[`BFT_CFGD_SEQ];
            ns_reg     <= queue_data[`BFT_CFGD_NS];
            arg0_reg   <= queue_data[`BFT_CFGD_ARG0];
            arg1_reg   <= queue_data[`BFT_CFGD_ARG1];
            status_reg <= `BFT_CFGS_OK;
            info_reg   <= 32'd0;
            kind_reg   <= `BFT_CFG_K_NONE;
            state_reg  <= `BFT_CFG_ST_LOAD;
          end
        end

        // the namespace entry of the operation, from the active bank
        `BFT_CFG_ST_LOAD: begin
          compact_reg  <= 1'b0;
          q_active_reg <= ns_active;
          q_unmap_reg  <= ns_unmap;
          q_size_reg   <= ns_size;
          q_base_reg   <= ns_base;
          q_count_reg  <= ns_count;
          if (!sync_pending) state_reg <= is_release ? `BFT_CFG_ST_REL_START : `BFT_CFG_ST_DECODE;
        end

        `BFT_CFG_ST_DECODE: begin
          state_reg <= `BFT_CFG_ST_DONE;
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
                  kind_reg      <= `BFT_CFG_K_CREATE;
                  relocate_reg  <= 1'b0;
                  sum_reg       <= {1'b0, total_size} + {1'b0, arg0_reg};
                  need_reg      <= {1'b0, arg_extents};
                  new_base_reg  <= used_reg;
                  new_count_reg <= arg_extents;
                  wr_index_reg  <= used_reg;
                  state_reg     <= replay_reg ? `BFT_CFG_ST_CHECK : `BFT_CFG_ST_CAP;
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
                  kind_reg      <= `BFT_CFG_K_SHRINK;
                  sum_reg       <= {1'b0, total_size - q_size_reg + arg0_reg};
                  new_base_reg  <= {1'b0, q_base_reg};
                  new_count_reg <= q_count_reg;
                  new_used_reg  <= used_reg;
                  state_reg     <= `BFT_CFG_ST_SYNC;
                end else begin
                  kind_reg  <= `BFT_CFG_K_GROW;
                  sum_reg   <= {1'b0, total_size - q_size_reg} + {1'b0, arg0_reg};
                  need_reg  <= {1'b0, arg_extents - q_count_reg};
                  state_reg <= replay_reg ? `BFT_CFG_ST_GROW : `BFT_CFG_ST_CAP;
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
                  kind_reg      <= `BFT_CFG_K_DELETE;
                  sum_reg       <= {1'b0, total_size - q_size_reg};
                  new_base_reg  <= {1'b0, q_base_reg};
                  new_count_reg <= q_count_reg;
                  new_used_reg  <= used_reg;
                  state_reg     <= `BFT_CFG_ST_SYNC;
                end
              end
              `BFT_CFGOP_GC_TUNE: begin
                if (!io_ok) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if ((arg0_reg[7:0] >= arg0_reg[15:8]) ||
                             (arg0_reg[23:16] >= arg0_reg[7:0]) || (arg1_reg > 32'd1)) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else begin
                  state_reg <= replay_reg ? `BFT_CFG_ST_SYNC : `BFT_CFG_ST_CAP;
                end
              end
              `BFT_CFGOP_STREAM_MAP: begin
                if (!io_ok) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if ((arg0_reg >= 32'd16) || (arg1_reg >= 32'd4)) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else begin
                  state_reg <= `BFT_CFG_ST_SYNC;
                end
              end
              `BFT_CFGOP_CHECKPOINT: begin
                if (!io_enable || replay_reg) status_reg <= `BFT_CFGS_BAD_STATE;
                else state_reg <= `BFT_CFG_ST_CKPT_REQ;
              end
              `BFT_CFGOP_REPLAY: begin
                if (io_enable || replay_reg) status_reg <= `BFT_CFGS_BAD_STATE;
                else state_reg <= `BFT_CFG_ST_RPL_REQ;
              end
              // a replayed retire was checked when it was first committed
              `BFT_CFGOP_DIE_RETIRE: begin
                if (replay_reg) state_reg <= `BFT_CFG_ST_SYNC;
                else if (!io_enable) status_reg <= `BFT_CFGS_BAD_STATE;
                else state_reg <= `BFT_CFG_ST_RET_CHECK;
              end
              default: status_reg <= `BFT_CFGS_BAD_OP;
            endcase
          end
        end

        `BFT_CFG_ST_RET_CHECK: state_reg <= `BFT_CFG_ST_RET_WAIT;

        // the retire completion of the previous drain still to be posted counts as a drain
        `BFT_CFG_ST_RET_WAIT: begin
          if (ret_chk_done) begin
            if (ret_chk_status != `BFT_CFGS_OK) begin
              status_reg <= ret_chk_status;
              state_reg  <= `BFT_CFG_ST_DONE;
            end else if (retire_busy) begin
              status_reg <= `BFT_CFGS_BUSY;
              state_reg  <= `BFT_CFG_ST_DONE;
            end else begin
              state_reg <= `BFT_CFG_ST_CAP;
            end
          end
        end

        // a fresh capacity pass with what the operation would commit
        `BFT_CFG_ST_CAP: state_reg <= `BFT_CFG_ST_CAP_WAIT;

        `BFT_CFG_ST_CAP_WAIT: begin
          if (cap_done) begin
            cap_limit_reg <= cap_limit;
            if (kind_reg == `BFT_CFG_K_CREATE) begin
              state_reg <= `BFT_CFG_ST_CHECK;
            end else if (kind_reg == `BFT_CFG_K_GROW) begin
              state_reg <= `BFT_CFG_ST_GROW;
            end else if (over_rule) begin
              status_reg <= `BFT_CFGS_NO_CAPACITY;
              state_reg  <= `BFT_CFG_ST_DONE;
            end else begin
              state_reg <= `BFT_CFG_ST_SYNC;
            end
          end
        end

        // a grow appends in place when its list ends the packed table, else
        // its list moves to the top of the table first
        `BFT_CFG_ST_GROW: begin
          relocate_reg <= ({1'b0, q_base_reg} + q_count_reg != used_reg) && grow_more;
          state_reg <= `BFT_CFG_ST_CHECK;
        end

        `BFT_CFG_ST_CHECK: begin
          last_pages_reg <= last_pages_arg;
          if (kind_reg == `BFT_CFG_K_GROW) begin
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
            state_reg  <= `BFT_CFG_ST_DONE;
          end else begin
            state_reg <= `BFT_CFG_ST_SYNC;
          end
        end

        `BFT_CFG_ST_SYNC: begin
          if (!sync_pending) begin
            case (kind_reg)
              `BFT_CFG_K_CREATE:
              state_reg <= compact_reg ? `BFT_CFG_ST_PACK_NS : `BFT_CFG_ST_FIND;
              `BFT_CFG_K_GROW:
              state_reg <= compact_reg ? `BFT_CFG_ST_PACK_NS :
                  (relocate_reg ? `BFT_CFG_ST_MOVE : `BFT_CFG_ST_OLD_READ);
              `BFT_CFG_K_SHRINK, `BFT_CFG_K_DELETE: state_reg <= `BFT_CFG_ST_BUILD;
              default: begin
                cfgrec_valid_reg <= !replay_reg;
                state_reg        <= `BFT_CFG_ST_COMMIT;
              end
            endcase
          end
        end

        `BFT_CFG_ST_MOVE: begin
          if (list_last) state_reg <= `BFT_CFG_ST_MOVE_END;
        end

        `BFT_CFG_ST_MOVE_END: state_reg <= `BFT_CFG_ST_OLD_READ;

        `BFT_CFG_ST_PACK_NS: begin
          if (pack_done) begin
            new_base_reg <= pack_out;
            if (kind_reg == `BFT_CFG_K_GROW) begin
              state_reg <= `BFT_CFG_ST_PACK_COPY;
            end else begin
              wr_index_reg <= pack_out;
              new_used_reg <= pack_out + need_reg[EXT_W:0];
              state_reg    <= `BFT_CFG_ST_FIND;
            end
          end else if (pack_build) begin
            state_reg <= `BFT_CFG_ST_PACK_COPY;
          end
        end

        `BFT_CFG_ST_PACK_COPY: begin
          if (pack_last) state_reg <= `BFT_CFG_ST_PACK_END;
        end

        `BFT_CFG_ST_PACK_END: begin
          if (pack_done) begin
            wr_index_reg <= pack_out + pack_count;
            new_used_reg <= pack_out + pack_count + need_reg[EXT_W:0];
            state_reg    <= `BFT_CFG_ST_OLD_READ;
          end else begin
            state_reg <= `BFT_CFG_ST_PACK_NS;
          end
        end

        // the old last extent needs its pages up to the new size clean
        `BFT_CFG_ST_OLD_READ: state_reg <= `BFT_CFG_ST_OLD_DATA;

        `BFT_CFG_ST_OLD_DATA: state_reg <= `BFT_CFG_ST_OLD_TAKE;

        `BFT_CFG_ST_OLD_TAKE: begin
          if (clean_take_ready) state_reg <= grow_more ? `BFT_CFG_ST_FIND : `BFT_CFG_ST_CLEAN;
        end

        `BFT_CFG_ST_FIND: state_reg <= `BFT_CFG_ST_FIND_WAIT;

        `BFT_CFG_ST_FIND_WAIT: begin
          if (find_done) state_reg <= `BFT_CFG_ST_DRAIN;
        end

        `BFT_CFG_ST_DRAIN: begin
          if (clean_take_ready) begin
            if (last_extent) state_reg <= `BFT_CFG_ST_CLEAN;
            else if (group_empty_next) state_reg <= `BFT_CFG_ST_FIND;
          end
        end

        // every fill of the namespace's pages is done before the commit
        `BFT_CFG_ST_CLEAN: begin
          if (clean_idle) state_reg <= `BFT_CFG_ST_BUILD;
        end

        `BFT_CFG_ST_BUILD: begin
          used_reg <= ((kind_reg == `BFT_CFG_K_CREATE) && !compact_reg) ?
              used_reg + need_reg[EXT_W:0] : new_used_reg;
          cfgrec_valid_reg <= !replay_reg;
          state_reg <= `BFT_CFG_ST_COMMIT;
        end

        `BFT_CFG_ST_COMMIT: begin
          if (flip) begin
            cfgrec_valid_reg <= 1'b0;
            info_reg         <= {{(32 - `BFT_EPOCH_W) {1'b0}}, epoch_next};
            state_reg        <= replay_reg ?
                (compact_reg ? `BFT_CFG_ST_COPYBACK : `BFT_CFG_ST_DONE) : `BFT_CFG_ST_TARGET;
          end
        end

        `BFT_CFG_ST_COPYBACK: begin
          if (!sync_pending && used_last) state_reg <= `BFT_CFG_ST_COPYBACK_END;
        end

        `BFT_CFG_ST_COPYBACK_END: state_reg <= `BFT_CFG_ST_DONE;

        `BFT_CFG_ST_TARGET: begin
          target_reg <= jrnl_append_count;
          state_reg  <= `BFT_CFG_ST_DURABLE;
        end

        // a retire posts its completion when the drain is done as well
        `BFT_CFG_ST_DURABLE: begin
          if (durable) begin
            if (is_retire) state_reg <= `BFT_CFG_ST_IDLE;
            else state_reg <= compact_reg ? `BFT_CFG_ST_COPYBACK : `BFT_CFG_ST_DONE;
          end else if (fatal_now) begin
            status_reg <= `BFT_CFGS_FATAL;
            state_reg  <= `BFT_CFG_ST_DONE;
          end
        end

        `BFT_CFG_ST_CKPT_REQ: begin
          if (!ckpt_req_reg && !root_busy) begin
            ckpt_req_reg <= 1'b1;
          end
          if (ckpt_req_reg && ckpt_req_ready) begin
            ckpt_req_reg <= 1'b0;
            if (ckpt_start_valid) begin
              target_reg <= ckpt_start_count;
              info_reg   <= ckpt_start_count;
              state_reg  <= `BFT_CFG_ST_DURABLE;
            end else begin
              state_reg <= `BFT_CFG_ST_CKPT_START;
            end
          end
        end

        `BFT_CFG_ST_CKPT_START: begin
          if (ckpt_start_valid) begin
            target_reg <= ckpt_start_count;
            info_reg   <= ckpt_start_count;
            state_reg  <= `BFT_CFG_ST_DURABLE;
          end
        end

        // the tables restart empty; the replay engine loads and replays them
        `BFT_CFG_ST_RPL_REQ: begin
          if (!rpl_req_reg) rpl_req_reg <= 1'b1;
          if (rpl_start) begin
            rpl_req_reg    <= 1'b0;
            rpl_active_reg <= 1'b1;
            rpl_seq_reg    <= seq_reg;
            used_reg       <= {(EXT_W + 1) {1'b0}};
            state_reg      <= `BFT_CFG_ST_RPL_WAIT;
          end
        end

        `BFT_CFG_ST_RPL_WAIT: begin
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
            kind_reg      <= `BFT_CFG_K_NONE;
            state_reg     <= `BFT_CFG_ST_LOAD;
          end else if (take_cld) begin
            ns_reg        <= cld_addr[`BFT_NS_W-1:0];
            cld_addr_reg  <= cld_addr;
            cld_data_reg  <= cld_data;
            cld_epoch_reg <= cld_epoch;
            state_reg     <= `BFT_CFG_ST_CLD;
          end else if (rpl_end) begin
            rpl_active_reg <= 1'b0;
            rpl_seen_reg   <= 1'b0;
            op_reg         <= `BFT_CFGOP_REPLAY;
            seq_reg        <= rpl_seq_reg;
            info_reg       <= 32'd0;
            status_reg     <= rpl_end_status;
            state_reg      <= `BFT_CFG_ST_DONE;
          end
        end

        `BFT_CFG_ST_DONE: begin
          if (replay_reg) state_reg <= rest_state;
          else if (post_op) state_reg <= `BFT_CFG_ST_IDLE;
        end

        // release of a finished unmap: its record, durable, then the extents
        `BFT_CFG_ST_REL_START: begin
          live_reg <= q_active_reg ? size_extents : {(EXT_W + 1) {1'b0}};
          if (replay_reg) begin
            state_reg <= `BFT_CFG_ST_REL_DURABLE;
          end else begin
            cfgrec_valid_reg <= 1'b1;
            state_reg        <= `BFT_CFG_ST_REL_REC;
          end
        end

        `BFT_CFG_ST_REL_REC: begin
          if (rec_fire) begin
            cfgrec_valid_reg <= 1'b0;
            state_reg        <= `BFT_CFG_ST_REL_TARGET;
          end
        end

        `BFT_CFG_ST_REL_TARGET: begin
          target_reg <= jrnl_append_count;
          state_reg  <= `BFT_CFG_ST_REL_DURABLE;
        end

        `BFT_CFG_ST_REL_DURABLE: begin
          if (rel_go) begin
            state_reg <= (live_reg == q_count_reg) ? `BFT_CFG_ST_REL_BUILD :
                `BFT_CFG_ST_REL_FREE;
          end
        end

        `BFT_CFG_ST_REL_FREE: begin
          if (list_last) state_reg <= `BFT_CFG_ST_REL_FREE_END;
        end

        `BFT_CFG_ST_REL_FREE_END: state_reg <= `BFT_CFG_ST_REL_BUILD;

        `BFT_CFG_ST_REL_BUILD: begin
          if ({1'b0, q_base_reg} + q_count_reg == used_reg) begin
            used_reg <= {1'b0, q_base_reg} + live_reg;
          end
          state_reg <= `BFT_CFG_ST_REL_DONE;
        end

        `BFT_CFG_ST_REL_DONE: begin
          unmap_event_reg <= !replay_reg;
          state_reg       <= replay_reg ? rest_state : `BFT_CFG_ST_IDLE;
        end

        `BFT_CFG_ST_CLD: begin
          if (cld_is_ns && (cld_ns_end > used_reg)) used_reg <= cld_ns_end;
          state_reg <= `BFT_CFG_ST_CLD_DONE;
        end

        `BFT_CFG_ST_CLD_DONE: begin
          cld_done_reg <= 1'b1;
          state_reg    <= rest_state;
        end

        default: state_reg <= `BFT_CFG_ST_IDLE;
      endcase

      // the end of a replay is a pulse, kept until the current work is done
      if (rpl_active_reg && rpl_done_valid &&
          !((state_reg == `BFT_CFG_ST_RPL_WAIT) && rpl_end && !take_crep && !take_cld)) begin
        rpl_seen_reg   <= 1'b1;
        rpl_status_reg <= rpl_done_status;
      end
    end
  end

  assign state = state_reg;
  assign op = op_reg;
  assign seq = seq_reg;
  assign ns = ns_reg;
  assign arg0 = arg0_reg;
  assign arg1 = arg1_reg;
  assign status = status_reg;
  assign info = info_reg;
  assign kind = kind_reg;
  assign replay = replay_reg;
  assign release_path = release_path_reg;
  assign rec_epoch = rec_epoch_reg;
  assign q_active = q_active_reg;
  assign q_size = q_size_reg;
  assign q_base = q_base_reg;
  assign q_count = q_count_reg;
  assign new_base = new_base_reg;
  assign new_count = new_count_reg;
  assign wr_index = wr_index_reg;
  assign need = need_reg;
  assign last_pages = last_pages_reg;
  assign used = used_reg;
  assign live = live_reg;
  assign compact = compact_reg;
  assign size_total = sum_reg[31:0];
  assign cfgrec_valid = cfgrec_valid_reg;
  assign rpl_req_valid = rpl_req_reg;
  assign rpl_active = rpl_active_reg;
  assign ckpt_req_valid = ckpt_req_reg;
  assign cld_done = cld_done_reg;
  assign unmap_event = unmap_event_reg;
  assign cld_index = cld_ext_offset[EXT_W-1:0];
  assign cld_extent = cld_data_reg[EXT_W-1:0];
  assign cld_entry = cld_data_reg;
  assign cld_entry_epoch = cld_epoch_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ctl = &{durable_gap[30:0], sum_reg[32], q_size_reg[31], queue_data[127:96],
                      queue_data[31:29], crep_data[63:58]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
