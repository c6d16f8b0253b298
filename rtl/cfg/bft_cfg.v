// Config unit: the s_cfg queue, validation of each operation, extent
// allocation, and the epoch commit. One operation is processed at a time. A
// namespace change takes its extents from the free bitmap (lowest free first,
// so replay picks the same ones), has the map pages it needs in them made
// clean, builds the inactive bank, and commits by offering its config record
// to the journal: the bank and epoch flip in the cycle the record is accepted,
// and the operation completes once the journal is durable past that record.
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

    input wire mapc_fatal,

    // map page fills by the journal
    output wire                     xfill_valid,
    input  wire                     xfill_ready,
    output wire [`BFT_EXTENT_W-1:0] xfill_extent,
    output wire [             10:0] xfill_first,
    output wire [             10:0] xfill_end,
    input  wire                     xfill_done,

    // config snapshot
    input  wire        csnap_valid,
    input  wire [11:0] csnap_addr,
    output wire        csnap_done,
    output wire [63:0] csnap_data
);

  localparam EXT_W = `BFT_EXTENT_W;
  localparam EXTENTS = `BFT_EXTENTS;
  localparam GROUP = 64;
  localparam GROUP_W = EXT_W - 6;
  localparam QUEUE_DEPTH = 4;

  // the old bank stays unchanged for this many cycles after a flip, for
  // translations of commands accepted just before it
  localparam [1:0] OLD_BANK_HOLD = 2'd2;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_DECODE = 5'd1;
  localparam [4:0] ST_CHECK = 5'd2;
  localparam [4:0] ST_SYNC = 5'd3;
  localparam [4:0] ST_FIND = 5'd4;
  localparam [4:0] ST_FIND_WAIT = 5'd5;
  localparam [4:0] ST_DRAIN = 5'd6;
  localparam [4:0] ST_CLEAN = 5'd7;
  localparam [4:0] ST_BUILD = 5'd8;
  localparam [4:0] ST_COMMIT = 5'd9;
  localparam [4:0] ST_TARGET = 5'd10;
  localparam [4:0] ST_DURABLE = 5'd11;
  localparam [4:0] ST_CKPT_REQ = 5'd12;
  localparam [4:0] ST_CKPT_START = 5'd13;
  localparam [4:0] ST_RPL_REQ = 5'd14;
  localparam [4:0] ST_RPL_WAIT = 5'd15;
  localparam [4:0] ST_DONE = 5'd16;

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
  reg     [             4:0] state_reg;
  reg     [             7:0] op_reg;
  reg     [            15:0] seq_reg;
  reg     [   `BFT_NS_W-1:0] ns_reg;
  reg     [            31:0] arg0_reg;
  reg     [            31:0] arg1_reg;
  reg     [             3:0] status_reg;
  reg     [            31:0] info_reg;
  reg     [            32:0] sum_reg;
  reg     [       EXT_W+1:0] need_reg;
  reg     [            31:0] target_reg;
  reg     [            10:0] last_pages_reg;

  // epoch state
  reg     [`BFT_EPOCH_W-1:0] epoch_reg;
  reg                        bank_reg;
  reg                        io_enable_reg;
  reg                        fatal_reg;
  reg     [            31:0] total_size_reg;
  reg                        sync_pending_reg;
  reg     [             1:0] sync_age_reg;

  // extents
  reg     [     EXTENTS-1:0] free_map_reg;
  reg     [         EXT_W:0] free_count_reg;
  reg     [         EXT_W:0] used_reg;
  reg     [         EXT_W:0] taken_reg;
  reg     [       GROUP-1:0] word_reg;
  reg     [     GROUP_W-1:0] group_reg;

  // checkpoint root tracking
  reg                        root_wait_reg;
  reg                        root_post_reg;
  reg     [            15:0] root_seq_reg;
  reg     [            31:0] root_info_reg;

  // outputs
  reg                        cfgrec_valid_reg;
  reg                        cfgc_valid_reg;
  reg     [ `BFT_CFGC_W-1:0] cfgc_data_reg;
  reg                        smap_valid_reg;
  reg                        rpl_req_reg;
  reg                        ckpt_req_reg;

  wire    [             7:0] q_op = queue_data[`BFT_CFGD_OP];
  wire                       is_create = (op_reg == `BFT_CFGOP_NS_CREATE);
  wire                       fatal_now = fatal_reg || mapc_fatal;

  // namespace query
  wire                       ns_active;

  // record handshake and flip
  wire                       rec_fire = cfgrec_valid_reg && cfgrec_ready;
  wire    [`BFT_EPOCH_W-1:0] epoch_next = epoch_reg + 1'b1;

  // durable compare, wrapping
  wire    [            31:0] durable_gap = jrnl_durable_count - target_reg;
  wire                       durable = !durable_gap[31];

  // capacity and extent checks
  wire                       over_capacity = (sum_reg > {2'b00, reg_user_capacity});
  wire                       no_extents = (need_reg > {1'b0, free_count_reg});

  // lowest set bit of the current group word
  reg     [             5:0] pick;
  integer                    b;
  always @(*) begin
    pick = 6'd0;
    for (b = GROUP - 1; b >= 0; b = b - 1) begin
      if (word_reg[b]) pick = b[5:0];
    end
  end

  wire [EXT_W-1:0] pick_extent = {group_reg, pick};
  wire [GROUP-1:0] word_left = word_reg & ~({{(GROUP - 1) {1'b0}}, 1'b1} << pick);
  wire             last_extent = (taken_reg + 1'b1 == need_reg[EXT_W:0]);

  // find-first over the free bitmap
  wire             ffs_valid;
  wire             ffs_found;
  wire [EXT_W-1:0] ffs_index;

  bft_ffs #(
      .N    (EXTENTS),
      .IDX_W(EXT_W),
      .GROUP(GROUP)
  ) u_find (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_reg == ST_FIND),
      .in_vector(free_map_reg),
      .out_valid(ffs_valid),
      .out_found(ffs_found),
      .out_index(ffs_index)
  );

  wire [GROUP_W-1:0] found_group = ffs_index[EXT_W-1:6];

  // map pages needed in the last extent: ceil(remaining units / 1,024)
  wire [10:0] last_pages = (arg0_reg[`BFT_EXTENT_SHIFT-1:0] == 20'd0) ? 11'd1024 :
      ({1'b0, arg0_reg[19:10]} + {10'd0, |arg0_reg[9:0]});

  // clean marks
  wire clean_take_ready;
  wire clean_idle;
  wire mark_rd_valid;
  wire mark_rd_ready;
  wire [EXT_W-1:0] mark_rd_extent;
  wire [10:0] mark_rd_mark;

  bft_cfg_clean u_clean (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_start   (rpl_req_reg && rpl_req_ready),
      .take_valid    (state_reg == ST_DRAIN),
      .take_ready    (clean_take_ready),
      .take_extent   (pick_extent),
      .take_pages    (last_extent ? last_pages_reg : 11'd1024),
      .idle          (clean_idle),
      .mark_rd_valid (mark_rd_valid),
      .mark_rd_ready (mark_rd_ready),
      .mark_rd_extent(mark_rd_extent),
      .mark_rd_mark  (mark_rd_mark),
      .xfill_valid   (xfill_valid),
      .xfill_ready   (xfill_ready),
      .xfill_extent  (xfill_extent),
      .xfill_first   (xfill_first),
      .xfill_end     (xfill_end),
      .xfill_done    (xfill_done)
  );

  // completion slot: a pending checkpoint root goes ahead of the current operation
  wire cfgc_free = !cfgc_valid_reg || cfgc_ready;
  wire post_root = cfgc_free && root_post_reg;
  wire post_op = cfgc_free && !root_post_reg && (state_reg == ST_DONE);

  assign queue_pop = (state_reg == ST_IDLE) && queue_valid;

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
      epoch_reg        <= {`BFT_EPOCH_W{1'b0}};
      bank_reg         <= 1'b0;
      io_enable_reg    <= 1'b0;
      fatal_reg        <= 1'b0;
      total_size_reg   <= 32'd0;
      free_map_reg     <= {EXTENTS{1'b1}};
      free_count_reg   <= EXTENTS[EXT_W:0];
      used_reg         <= {(EXT_W + 1) {1'b0}};
      taken_reg        <= {(EXT_W + 1) {1'b0}};
      word_reg         <= {GROUP{1'b0}};
      group_reg        <= {GROUP_W{1'b0}};
      cfgrec_valid_reg <= 1'b0;
      smap_valid_reg   <= 1'b0;
      rpl_req_reg      <= 1'b0;
      ckpt_req_reg     <= 1'b0;
      root_wait_reg    <= 1'b0;
      root_seq_reg     <= 16'd0;
    end else begin
      smap_valid_reg <= 1'b0;
      if (mapc_fatal) fatal_reg <= 1'b1;

      case (state_reg)
        ST_IDLE: begin
          if (queue_valid) begin
            op_reg     <= q_op;
            seq_reg    <= queue_data[`BFT_CFGD_SEQ];
            ns_reg     <= queue_data[`BFT_CFGD_NS];
            arg0_reg   <= queue_data[`BFT_CFGD_ARG0];
            arg1_reg   <= queue_data[`BFT_CFGD_ARG1];
            status_reg <= `BFT_CFGS_OK;
            info_reg   <= 32'd0;
            state_reg  <= ST_DECODE;
          end
        end

        ST_DECODE: begin
          state_reg <= ST_DONE;
          if (fatal_now) begin
            status_reg <= `BFT_CFGS_FATAL;
          end else begin
            case (op_reg)
              `BFT_CFGOP_NS_CREATE: begin
                if (!io_enable_reg) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if (ns_active || (arg0_reg == 32'd0)) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else begin
                  sum_reg <= {1'b0, total_size_reg} + {1'b0, arg0_reg};
                  need_reg  <= {1'b0, arg0_reg[31:`BFT_EXTENT_SHIFT]} +
                               {{(EXT_W + 1) {1'b0}}, |arg0_reg[`BFT_EXTENT_SHIFT-1:0]};
                  state_reg <= ST_CHECK;
                end
              end
              `BFT_CFGOP_STREAM_MAP: begin
                if (!io_enable_reg) begin
                  status_reg <= `BFT_CFGS_BAD_STATE;
                end else if ((arg0_reg >= 32'd16) || (arg1_reg >= 32'd4)) begin
                  status_reg <= `BFT_CFGS_BAD_ARG;
                end else begin
                  state_reg <= ST_SYNC;
                end
              end
              `BFT_CFGOP_CHECKPOINT: begin
                if (!io_enable_reg) status_reg <= `BFT_CFGS_BAD_STATE;
                else state_reg <= ST_CKPT_REQ;
              end
              `BFT_CFGOP_REPLAY: begin
                if (io_enable_reg) status_reg <= `BFT_CFGS_BAD_STATE;
                else state_reg <= ST_RPL_REQ;
              end
              `BFT_CFGOP_NS_RESIZE, `BFT_CFGOP_NS_DELETE, `BFT_CFGOP_GC_TUNE,
              `BFT_CFGOP_DIE_RETIRE: begin
                status_reg <= `BFT_CFGS_UNSUPPORTED;
              end
              default: status_reg <= `BFT_CFGS_BAD_OP;
            endcase
          end
        end

        ST_CHECK: begin
          last_pages_reg <= last_pages;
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
            state_reg <= is_create ? ST_FIND : ST_COMMIT;
            if (!is_create) cfgrec_valid_reg <= 1'b1;
          end
        end

        ST_FIND: state_reg <= ST_FIND_WAIT;

        ST_FIND_WAIT: begin
          if (ffs_valid) begin
            word_reg  <= free_map_reg[found_group*GROUP+:GROUP];
            group_reg <= found_group;
            state_reg <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (clean_take_ready) begin
            free_map_reg[pick_extent] <= 1'b0;
            free_count_reg <= free_count_reg - 1'b1;
            word_reg <= word_left;
            taken_reg <= taken_reg + 1'b1;
            if (last_extent) state_reg <= ST_CLEAN;
            else if (word_left == {GROUP{1'b0}}) state_reg <= ST_FIND;
          end
        end

        // every fill of the namespace's pages is done before the commit
        ST_CLEAN: begin
          if (clean_idle) state_reg <= ST_BUILD;
        end

        ST_BUILD: begin
          used_reg         <= used_reg + need_reg[EXT_W:0];
          cfgrec_valid_reg <= 1'b1;
          state_reg        <= ST_COMMIT;
        end

        ST_COMMIT: begin
          if (rec_fire) begin
            cfgrec_valid_reg <= 1'b0;
            epoch_reg        <= epoch_next;
            bank_reg         <= !bank_reg;
            info_reg         <= {{(32 - `BFT_EPOCH_W) {1'b0}}, epoch_next};
            if (is_create) total_size_reg <= sum_reg[31:0];
            else smap_valid_reg <= 1'b1;
            state_reg <= ST_TARGET;
          end
        end

        ST_TARGET: begin
          target_reg <= jrnl_append_count;
          state_reg  <= ST_DURABLE;
        end

        ST_DURABLE: begin
          if (durable) begin
            state_reg <= ST_DONE;
          end else if (fatal_now) begin
            status_reg <= `BFT_CFGS_FATAL;
            state_reg  <= ST_DONE;
          end
        end

        ST_CKPT_REQ: begin
          if (!ckpt_req_reg && !root_wait_reg && !root_post_reg) begin
            ckpt_req_reg <= 1'b1;
          end
          if (ckpt_req_reg && ckpt_req_ready) begin
            ckpt_req_reg  <= 1'b0;
            root_wait_reg <= 1'b1;
            root_seq_reg  <= seq_reg;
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

        ST_RPL_REQ: begin
          if (!rpl_req_reg) rpl_req_reg <= 1'b1;
          if (rpl_req_reg && rpl_req_ready) begin
            rpl_req_reg <= 1'b0;
            state_reg   <= ST_RPL_WAIT;
          end
        end

        ST_RPL_WAIT: begin
          if (rpl_done_valid) begin
            status_reg <= rpl_done_status;
            if (rpl_done_status == `BFT_CFGS_OK) io_enable_reg <= 1'b1;
            state_reg <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (post_op) state_reg <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase

      // the root of a checkpoint round arrives long after its first completion
      if (root_wait_reg && ckpt_root_valid) root_wait_reg <= 1'b0;
    end
  end

  // bank synchronisation after a flip
  wire sync_do = sync_pending_reg && (sync_age_reg == OLD_BANK_HOLD - 2'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_pending_reg <= 1'b0;
      sync_age_reg     <= 2'd0;
    end else if (rec_fire) begin
      sync_pending_reg <= 1'b1;
      sync_age_reg     <= 2'd0;
    end else if (sync_do) begin
      sync_pending_reg <= 1'b0;
    end else if (sync_pending_reg) begin
      sync_age_reg <= sync_age_reg + 2'd1;
    end
  end

  // second completion of a checkpoint
  always @(posedge clk) begin
    if (!rst_n) begin
      root_post_reg <= 1'b0;
      root_info_reg <= 32'd0;
    end else if (root_wait_reg && ckpt_root_valid) begin
      root_post_reg <= 1'b1;
      root_info_reg <= ckpt_root_info;
    end else if (post_root) begin
      root_post_reg <= 1'b0;
    end
  end

  // completion register
  always @(posedge clk) begin
    if (!rst_n) begin
      cfgc_valid_reg <= 1'b0;
      cfgc_data_reg  <= {`BFT_CFGC_W{1'b0}};
    end else if (post_root) begin
      cfgc_valid_reg <= 1'b1;
      cfgc_data_reg <= {
        root_info_reg, 3'b000, 1'b1, `BFT_CFGS_OK, `BFT_CFGOP_CHECKPOINT, root_seq_reg
      };
    end else if (post_op) begin
      cfgc_valid_reg <= 1'b1;
      cfgc_data_reg  <= {info_reg, 3'b000, 1'b0, status_reg, op_reg, seq_reg};
    end else if (cfgc_ready) begin
      cfgc_valid_reg <= 1'b0;
    end
  end

  assign cfgc_valid = cfgc_valid_reg;
  assign cfgc_data  = cfgc_data_reg;

  // config record
  wire [30:0] rec_arg = is_create ? arg0_reg[30:0] : {25'd0, arg0_reg[3:0], arg1_reg[1:0]};
  assign cfgrec_valid = cfgrec_valid_reg;
  assign cfgrec_data = {
    1'b0, `BFT_RT_CONFIG, op_reg[3:0], epoch_next, ns_reg, seq_reg[9:0], rec_arg
  };

  assign cfg_epoch = epoch_reg;
  assign cfg_bank = bank_reg;
  assign cfg_io_enable = io_enable_reg;

  assign smap_wr_valid = smap_valid_reg;
  assign smap_wr_stream = arg0_reg[`BFT_STREAM_W-1:0];
  assign smap_wr_slot = arg1_reg[1:0];

  assign rpl_req_valid = rpl_req_reg;
  assign ckpt_req_valid = ckpt_req_reg;

  // argument 2 and the reserved descriptor bits are not used by any operation
  // yet; the find always succeeds because the free count was checked first
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{queue_data[`BFT_CFGD_ARG2], queue_data[31:29], queue_count,
                          durable_gap[30:0], ffs_found, ffs_index[5:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // snapshot reads
  wire [`BFT_NS_W-1:0] snap_ns;
  wire [63:0] snap_ns_entry;
  wire snap_rd_en;
  wire [EXT_W-1:0] snap_rd_index;
  wire [EXT_W-1:0] snap_rd_extent;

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
      .ext_wr_valid      ((state_reg == ST_DRAIN) && clean_take_ready),
      .ext_wr_banks      (2'b11),
      .ext_wr_index      (used_reg[EXT_W-1:0] + taken_reg[EXT_W-1:0]),
      .ext_wr_extent     (pick_extent),
      .build_valid       (state_reg == ST_BUILD),
      .build_bank        (!bank_reg),
      .build_ns          (ns_reg),
      .build_active      (1'b1),
      .build_size        (arg0_reg),
      .build_base        (used_reg[EXT_W-1:0]),
      .build_count       (need_reg[EXT_W:0]),
      .sync_valid        (sync_do),
      .sync_from         (bank_reg),
      .snap_bank         (bank_reg),
      .snap_ns           (snap_ns),
      .snap_ns_entry     (snap_ns_entry),
      .snap_rd_en        (snap_rd_en),
      .snap_rd_index     (snap_rd_index),
      .snap_rd_extent    (snap_rd_extent)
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
      .ext_rd_en     (snap_rd_en),
      .ext_rd_index  (snap_rd_index),
      .ext_rd_extent (snap_rd_extent),
      .mark_rd_valid (mark_rd_valid),
      .mark_rd_ready (mark_rd_ready),
      .mark_rd_extent(mark_rd_extent),
      .mark_rd_mark  (mark_rd_mark)
  );

endmodule
