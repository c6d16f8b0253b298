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
`include "bft_cfg_states.vh"

module bft_cfg (
    input wire clk,
    input wire rst_n,

    // config queue
    input  wire                   s_cfg_valid,
    output wire                   s_cfg_ready,
    input  wire [`BFT_CFGD_W-1:0] s_cfg_data,
    input  wire [           30:0] reg_user_capacity,

    // capacity rule: geometry, pool counts of the superblock table, limits
    input  wire [ 6:0] reg_geom_dies,
    input  wire [ 2:0] reg_geom_planes,
    input  wire [10:0] reg_geom_blocks,
    input  wire [11:0] reg_geom_pages,
    input  wire [ 3:0] reg_mj_reclaim,
    input  wire [17:0] pool_bad_blocks,
    input  wire [10:0] pool_retired,
    output wire [31:0] cap_limit,
    output wire [31:0] cap_floor,
    output wire [31:0] cap_active,
    output wire [ 3:0] cap_status,
    output wire        cfg_host_enable,
    output wire        cfg_write_protect,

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
  localparam QUEUE_DEPTH = 4;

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

  // operation state
  wire [`BFT_CFG_ST_W-1:0] ctl_state;
  wire [7:0] op;
  wire [15:0] seq;
  wire [`BFT_NS_W-1:0] ns;
  wire [31:0] arg0;
  wire [31:0] arg1;
  wire [3:0] status;
  wire [31:0] info;
  wire [2:0] kind;
  wire replay;
  wire release_path;
  wire [`BFT_EPOCH_W-1:0] rec_epoch;
  wire is_gc;
  wire is_smap;
  wire is_retire;
  wire q_active;
  wire [31:0] q_size;
  wire [EXT_W-1:0] q_base;
  wire [EXT_W:0] q_count;
  wire [EXT_W:0] new_base;
  wire [EXT_W:0] new_count;
  wire [EXT_W:0] wr_index;
  wire [EXT_W+1:0] need;
  wire [10:0] last_pages;
  wire [EXT_W:0] used_count;
  wire [EXT_W:0] live;
  wire compact;
  wire [31:0] size_total;
  wire flip;
  wire replay_flip;
  wire commit;
  wire durable;
  wire rel_go;
  wire take_release;
  wire rpl_start;
  wire rpl_active;
  wire io_set;
  wire unmap_event;
  wire cld_apply;
  wire cld_is_ns;
  wire cld_is_ext;
  wire cld_is_end;
  wire cld_is_gc;
  wire cld_is_retired;
  wire cld_is_smap;
  wire [EXT_W-1:0] cld_index;
  wire [EXT_W-1:0] cld_extent;
  wire [63:0] cld_entry;
  wire [`BFT_EPOCH_W-1:0] cld_entry_epoch;

  // committed state
  wire [`BFT_EPOCH_W-1:0] epoch;
  wire [`BFT_EPOCH_W-1:0] epoch_next;
  wire bank;
  wire io_enable;
  wire fatal;
  wire [31:0] total_size;
  wire sync_pending;
  wire sync_do;
  wire [31:0] smap;
  wire commit_pulse;

  // namespace query
  wire ns_active;
  wire ns_unmap;
  wire [31:0] ns_size;
  wire [EXT_W-1:0] ns_base;
  wire [EXT_W:0] ns_count;
  wire [31:0] ns_end;

  // extents and walks
  wire [`BFT_EXTENTS-1:0] free_map;
  wire [EXT_W:0] free_count;
  wire find_done;
  wire [EXT_W-1:0] take_extent;
  wire group_empty_next;
  wire [`BFT_NS_W:0] pack_ns;
  wire pack_active;
  wire [31:0] pack_size;
  wire [EXT_W-1:0] pack_base;
  wire [EXT_W:0] pack_query_count;
  wire pack_build;
  wire [EXT_W:0] pack_out;
  wire [EXT_W:0] pack_count;
  wire list_last;
  wire pack_last;
  wire used_last;
  wire last_extent;
  wire [EXT_W-1:0] old_last;
  wire walk_data;
  wire seq_rd_valid;
  wire [EXT_W-1:0] seq_rd_index;
  wire seq_rd_grant;
  wire snap_ext_free;
  wire snap_req_en;
  wire [EXT_W-1:0] snap_req_index;
  wire rd_en;
  wire [EXT_W-1:0] rd_index;
  wire [EXT_W-1:0] rd_extent;
  wire ext_wr_valid;
  wire [EXT_W-1:0] ext_wr_index;
  wire [EXT_W-1:0] ext_wr_extent;
  wire ref_hit;

  // clean marks
  wire clean_take_ready;
  wire clean_idle;
  wire clean_sweeping;
  wire mark_rd_valid;
  wire mark_rd_ready;
  wire [EXT_W-1:0] mark_rd_extent;
  wire [10:0] mark_rd_mark;

  // unmap sequencer
  wire [`BFT_NAMESPACES-1:0] unmap_pending;
  wire [`BFT_NAMESPACES-1:0] active_all;
  wire [`BFT_NS_W-1:0] seq_ns;
  wire [31:0] seq_size;
  wire [EXT_W-1:0] seq_base;
  wire [31:0] seq_end;
  wire release_valid;
  wire [`BFT_NS_W-1:0] release_ns;

  // completions
  wire post_op;
  wire root_busy;
  wire retire_busy;

  // capacity rule
  wire cap_check_done;
  wire [31:0] cap_check_limit;
  wire cap_valid;
  wire user_over;
  wire spare_low;
  wire write_protect;

  bft_cfg_ctl u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .queue_valid       (queue_valid),
      .queue_data        (queue_data),
      .queue_pop         (queue_pop),
      .reg_user_capacity (reg_user_capacity),
      .io_enable         (io_enable),
      .fatal             (fatal),
      .total_size        (total_size),
      .sync_pending      (sync_pending),
      .epoch_next        (epoch_next),
      .cfgrec_valid      (cfgrec_valid),
      .cfgrec_ready      (cfgrec_ready),
      .jrnl_append_count (jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .rpl_req_valid     (rpl_req_valid),
      .rpl_req_ready     (rpl_req_ready),
      .rpl_done_valid    (rpl_done_valid),
      .rpl_done_status   (rpl_done_status),
      .ckpt_req_valid    (ckpt_req_valid),
      .ckpt_req_ready    (ckpt_req_ready),
      .ckpt_start_valid  (ckpt_start_valid),
      .ckpt_start_count  (ckpt_start_count),
      .cld_valid         (cld_valid),
      .cld_ready         (cld_ready),
      .cld_addr          (cld_addr),
      .cld_data          (cld_data),
      .cld_epoch         (cld_epoch),
      .cld_done          (cld_done),
      .crep_valid        (crep_valid),
      .crep_ready        (crep_ready),
      .crep_data         (crep_data),
      .mapc_fatal        (mapc_fatal),
      .ns_active         (ns_active),
      .ns_unmap          (ns_unmap),
      .ns_size           (ns_size),
      .ns_base           (ns_base),
      .ns_count          (ns_count),
      .free_count        (free_count),
      .find_done         (find_done),
      .group_empty_next  (group_empty_next),
      .clean_take_ready  (clean_take_ready),
      .clean_idle        (clean_idle),
      .clean_sweeping    (clean_sweeping),
      .list_last         (list_last),
      .pack_last         (pack_last),
      .used_last         (used_last),
      .last_extent       (last_extent),
      .pack_done         (pack_ns[`BFT_NS_W]),
      .pack_build        (pack_build),
      .pack_out          (pack_out),
      .pack_count        (pack_count),
      .release_valid     (release_valid),
      .release_ns        (release_ns),
      .unmap_pending     (unmap_pending),
      .active_all        (active_all),
      .post_op           (post_op),
      .root_busy         (root_busy),
      .retire_busy       (retire_busy),
      .ret_chk_done      (ret_chk_done),
      .ret_chk_status    (ret_chk_status),
      .cap_done          (cap_check_done),
      .cap_limit         (cap_check_limit),
      .state             (ctl_state),
      .op                (op),
      .seq               (seq),
      .ns                (ns),
      .arg0              (arg0),
      .arg1              (arg1),
      .status            (status),
      .info              (info),
      .kind              (kind),
      .replay            (replay),
      .release_path      (release_path),
      .rec_epoch         (rec_epoch),
      .is_gc             (is_gc),
      .is_smap           (is_smap),
      .is_retire         (is_retire),
      .q_active          (q_active),
      .q_size            (q_size),
      .q_base            (q_base),
      .q_count           (q_count),
      .new_base          (new_base),
      .new_count         (new_count),
      .wr_index          (wr_index),
      .need              (need),
      .last_pages        (last_pages),
      .used              (used_count),
      .live              (live),
      .compact           (compact),
      .size_total        (size_total),
      .flip              (flip),
      .replay_flip       (replay_flip),
      .commit            (commit),
      .durable           (durable),
      .rel_go            (rel_go),
      .take_release      (take_release),
      .rpl_start         (rpl_start),
      .rpl_active        (rpl_active),
      .io_set            (io_set),
      .unmap_event       (unmap_event),
      .cld_apply         (cld_apply),
      .cld_is_ns         (cld_is_ns),
      .cld_is_ext        (cld_is_ext),
      .cld_is_end        (cld_is_end),
      .cld_is_gc         (cld_is_gc),
      .cld_is_retired    (cld_is_retired),
      .cld_is_smap       (cld_is_smap),
      .cld_index         (cld_index),
      .cld_extent        (cld_extent),
      .cld_entry         (cld_entry),
      .cld_entry_epoch   (cld_entry_epoch)
  );

  bft_cfg_epoch u_epoch (
      .clk             (clk),
      .rst_n           (rst_n),
      .flip            (flip),
      .commit          (commit),
      .replay          (replay),
      .rec_epoch       (rec_epoch),
      .is_gc           (is_gc),
      .is_smap         (is_smap),
      .is_retire       (is_retire),
      .size_change     (kind != `BFT_CFG_K_NONE),
      .size_total      (size_total),
      .arg0            (arg0),
      .arg1_bit        (arg1[0]),
      .arg1_slot       (arg1[1:0]),
      .cld_apply       (cld_apply),
      .cld_is_gc       (cld_is_gc),
      .cld_is_smap     (cld_is_smap),
      .cld_is_ns       (cld_is_ns),
      .cld_data        (cld_entry),
      .cld_epoch       (cld_entry_epoch),
      .size_clear      (rpl_start),
      .io_set          (io_set),
      .mapc_fatal      (mapc_fatal),
      .xlat_old_wait   (xlat_old_wait),
      .epoch           (epoch),
      .epoch_next      (epoch_next),
      .bank            (bank),
      .io_enable       (io_enable),
      .fatal           (fatal),
      .total_size      (total_size),
      .sync_pending    (sync_pending),
      .sync_do         (sync_do),
      .gc_low          (gc_low),
      .gc_high         (gc_high),
      .gc_reserve      (gc_reserve),
      .gc_policy       (gc_policy),
      .smap            (smap),
      .smap_wr_valid   (smap_wr_valid),
      .smap_wr_stream  (smap_wr_stream),
      .smap_wr_slot    (smap_wr_slot),
      .commit_pulse    (commit_pulse),
      .ret_commit_pulse(ret_commit),
      .dret_pulse      (dret_valid)
  );

  bft_cfg_cap u_cap (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_geom_dies    (reg_geom_dies),
      .reg_geom_planes  (reg_geom_planes),
      .reg_geom_blocks  (reg_geom_blocks),
      .reg_geom_pages   (reg_geom_pages),
      .reg_mj_reclaim   (reg_mj_reclaim),
      .reg_user_capacity(reg_user_capacity),
      .retired_mask     (retired_mask),
      .gc_high          (gc_high),
      .gc_reserve       (gc_reserve),
      .pool_bad_blocks  (pool_bad_blocks),
      .pool_retired     (pool_retired),
      .active_units     (total_size),
      .tune_write       (commit && is_gc && !replay),
      .replay_active    (rpl_active),
      .check_valid      (ctl_state == `BFT_CFG_ST_CAP),
      .check_high       (is_gc ? arg0[15:8] : gc_high),
      .check_reserve    (is_gc ? arg0[23:16] : gc_reserve),
      .check_retire     (is_retire),
      .check_die        (arg0[`BFT_DIE_W-1:0]),
      .check_done       (cap_check_done),
      .check_limit      (cap_check_limit),
      .cap_valid        (cap_valid),
      .cap_limit        (cap_limit),
      .cap_floor        (cap_floor),
      .user_over        (user_over),
      .spare_low        (spare_low),
      .write_protect    (write_protect)
  );

  assign cap_active = total_size;
  assign cap_status = {cap_valid, write_protect, spare_low, user_over};
  assign cfg_host_enable = io_enable && cap_valid && !user_over;
  assign cfg_write_protect = write_protect;

  bft_cfg_walk u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .state           (ctl_state),
      .kind            (kind),
      .ns              (ns),
      .is_release      (release_path),
      .sync_pending    (sync_pending),
      .flip            (flip),
      .rel_go          (rel_go),
      .q_base          (q_base),
      .q_count         (q_count),
      .used            (used_count),
      .live            (live),
      .wr_index        (wr_index),
      .need            (need),
      .clean_take_ready(clean_take_ready),
      .pack_ns         (pack_ns),
      .pack_query_count(pack_query_count),
      .pack_query_base (pack_base),
      .pack_build      (pack_build),
      .pack_out        (pack_out),
      .pack_count      (pack_count),
      .list_last       (list_last),
      .pack_last       (pack_last),
      .used_last       (used_last),
      .last_extent     (last_extent),
      .old_last        (old_last),
      .walk_data       (walk_data),
      .seq_rd_valid    (seq_rd_valid),
      .seq_rd_index    (seq_rd_index),
      .seq_rd_grant    (seq_rd_grant),
      .snap_rd_en      (snap_req_en),
      .snap_rd_index   (snap_req_index),
      .snap_ext_free   (snap_ext_free),
      .rd_en           (rd_en),
      .rd_index        (rd_index),
      .rd_extent       (rd_extent),
      .take_extent     (take_extent),
      .cld_is_ext      (cld_is_ext),
      .cld_index       (cld_index),
      .cld_extent      (cld_extent),
      .ext_wr_valid    (ext_wr_valid),
      .ext_wr_index    (ext_wr_index),
      .ext_wr_extent   (ext_wr_extent)
  );

  // clean marks
  wire take_old = (ctl_state == `BFT_CFG_ST_OLD_TAKE);
  wire grow_more = (need != {(EXT_W + 2) {1'b0}});

  bft_cfg_clean u_clean (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_start   (rpl_req_valid && rpl_req_ready),
      .sweeping      (clean_sweeping),
      .load_valid    (cld_apply && cld_is_ext),
      .load_extent   (cld_index),
      .load_mark     (cld_entry[42:32]),
      .take_valid    ((ctl_state == `BFT_CFG_ST_DRAIN) || take_old),
      .take_ready    (clean_take_ready),
      .take_extent   (take_old ? old_last : take_extent),
      .take_pages    (((take_old && grow_more) || (!take_old && !last_extent)) ? 11'd1024 :
                      last_pages),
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

  // free extents
  bft_cfg_extents u_extents (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_all       (rpl_start),
      .find_start      (ctl_state == `BFT_CFG_ST_FIND),
      .find_done       (find_done),
      .take            ((ctl_state == `BFT_CFG_ST_DRAIN) && clean_take_ready),
      .take_extent     (take_extent),
      .group_empty_next(group_empty_next),
      .release_valid   (walk_data && release_path),
      .release_extent  (rd_extent),
      .load_valid      (cld_apply && cld_is_ext && ref_hit),
      .load_extent     (cld_extent),
      .free_map        (free_map),
      .free_count      (free_count)
  );

  // unmap sequencer
  wire unmap_table_change;

  bft_cfg_unmap u_unmap (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (io_enable && !(fatal || mapc_fatal)),
      .pending      (unmap_pending),
      .ns           (seq_ns),
      .ns_size      (seq_size),
      .ns_base      (seq_base),
      .ns_end       (seq_end),
      .table_change (unmap_table_change),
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
      .release_ready((ctl_state == `BFT_CFG_ST_REL_DONE) && !replay),
      .release_ns   (release_ns)
  );

  // completions
  wire retire_arm = flip && is_retire && !replay;
  wire in_durable = (ctl_state == `BFT_CFG_ST_DURABLE);
  wire retire_durable = in_durable && durable && is_retire;
  wire retire_cancel = in_durable && !durable && (fatal || mapc_fatal) && is_retire;
  // the end of an operation in the unit: its completion, or a retire leaving for its drain
  wire op_leave = post_op || retire_durable;

  bft_cfg_cpl u_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_done        ((ctl_state == `BFT_CFG_ST_DONE) && !replay),
      .op_info        (info),
      .op_status      (status),
      .op_code        (op),
      .op_seq         (seq),
      .post_op        (post_op),
      .root_arm       ((ctl_state == `BFT_CFG_ST_CKPT_REQ) && ckpt_req_valid && ckpt_req_ready),
      .root_seq       (seq),
      .ckpt_root_valid(ckpt_root_valid),
      .ckpt_root_info (ckpt_root_info),
      .root_busy      (root_busy),
      .retire_arm     (retire_arm),
      .retire_seq     (seq),
      .retire_info    ({{(32 - `BFT_EPOCH_W) {1'b0}}, epoch_next}),
      .retire_durable (retire_durable),
      .retire_cancel  (retire_cancel),
      .drain_done     (drain_done),
      .retire_busy    (retire_busy),
      .cfgc_valid     (cfgc_valid),
      .cfgc_ready     (cfgc_ready),
      .cfgc_data      (cfgc_data)
  );

  // config record
  reg [30:0] rec_arg;
  always @(*) begin
    case (op)
      `BFT_CFGOP_NS_CREATE, `BFT_CFGOP_NS_RESIZE: rec_arg = arg0[30:0];
      `BFT_CFGOP_NS_DELETE: rec_arg = 31'd0;
      `BFT_CFGOP_GC_TUNE: rec_arg = {6'd0, arg1[0], arg0[23:0]};
      `BFT_CFGOP_UNMAPPED: rec_arg = q_active ? q_size[30:0] : 31'd0;
      `BFT_CFGOP_DIE_RETIRE: rec_arg = {25'd0, arg0[`BFT_DIE_W-1:0]};
      default: rec_arg = {25'd0, arg0[3:0], arg1[1:0]};
    endcase
  end

  wire [`BFT_EPOCH_W-1:0] record_epoch = release_path ? epoch : epoch_next;
  assign cfgrec_data = {1'b0, `BFT_RT_CONFIG, op[3:0], record_epoch, ns, seq[9:0], rec_arg};

  assign cfg_epoch = epoch;
  assign cfg_bank = bank;
  assign cfg_io_enable = io_enable;

  assign cfg_events = {unmap_event, commit_pulse};

  assign ret_chk_valid = (ctl_state == `BFT_CFG_ST_RET_CHECK);
  assign ret_chk_die = arg0;
  assign dret_die = arg0[`BFT_DIE_W-1:0];
  assign ret_load_valid = cld_apply && cld_is_retired;
  assign ret_load_mask = cld_entry[`BFT_DIES-1:0];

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
  wire [1:0] inactive_bank = bank ? 2'b01 : 2'b10;

  always @(*) begin
    build_valid  = 1'b0;
    build_ns     = ns;
    build_banks  = inactive_bank;
    build_active = 1'b1;
    build_size   = arg0;
    build_base   = new_base[EXT_W-1:0];
    build_count  = new_count;
    build_end_en = 1'b1;
    build_end    = 32'd0;
    if (ctl_state == `BFT_CFG_ST_BUILD) begin
      build_valid = 1'b1;
      if ((kind == `BFT_CFG_K_SHRINK) || (kind == `BFT_CFG_K_DELETE)) build_end = q_size;
      if (kind == `BFT_CFG_K_DELETE) begin
        build_active = 1'b0;
        build_size   = 32'd0;
      end
    end else if (ctl_state == `BFT_CFG_ST_REL_BUILD) begin
      build_valid  = 1'b1;
      build_banks  = 2'b11;
      build_active = q_active;
      build_size   = q_size;
      build_base   = q_active ? q_base : {EXT_W{1'b0}};
      build_count  = live;
    end else if (pack_build) begin
      build_valid  = 1'b1;
      build_ns     = pack_ns[`BFT_NS_W-1:0];
      build_active = pack_active;
      build_size   = pack_size;
      build_base   = pack_out[EXT_W-1:0];
      build_count  = pack_query_count;
      build_end_en = 1'b0;
    end else if (cld_apply && cld_is_ns) begin
      build_valid  = 1'b1;
      build_banks  = 2'b11;
      build_active = cld_entry[63];
      build_size   = cld_entry[31:0];
      build_base   = cld_entry[42:32];
      build_count  = cld_entry[55:44];
      build_end_en = 1'b0;
    end else if (cld_apply && cld_is_end) begin
      build_valid  = 1'b1;
      build_banks  = 2'b11;
      build_active = ns_active;
      build_size   = ns_size;
      build_base   = ns_base;
      build_count  = ns_count;
      build_end    = cld_entry[31:0];
    end
  end

  assign unmap_table_change = flip || build_valid || sync_do || rpl_start;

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
      .query_bank        (bank),
      .query_ns          (ns),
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
      .pack_ns           (pack_ns[`BFT_NS_W-1:0]),
      .pack_active       (pack_active),
      .pack_size         (pack_size),
      .pack_base         (pack_base),
      .pack_count        (pack_query_count),
      .ref_index         (cld_index),
      .ref_hit           (ref_hit),
      .clear_all         (rpl_start),
      .ext_wr_valid      (ext_wr_valid),
      .ext_wr_banks      (compact ? inactive_bank : 2'b11),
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
      .sync_from         (bank),
      .snap_bank         (bank),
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
      .gc_entry      ({39'd0, gc_policy, gc_reserve, gc_high, gc_low}),
      .retired_entry (retired_mask),
      .smap_entry    (smap),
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
  // yet. The free bitmap, the flips and the end of an operation are brought
  // out for the bound checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{free_map, op_leave, queue_count, cld_entry[62:56], cld_entry[43],
                          new_base[EXT_W], ns_end, arg1[31:2], replay_flip, take_release};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
