// Cover points of the test plan, one checker per unit
`include "bft_defs.vh"

// Host front end: READ outcomes, DONE statuses, TRIM sizes, the read pool and backpressure
module bft_cover_cmd_in_check (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  s_cmd_valid,
    input wire                  s_cmd_ready,
    input wire [`BFT_CMD_W-1:0] s_cmd_data,
    input wire                  m_cpl_valid,
    input wire                  m_cpl_ready,
    input wire [`BFT_CPL_W-1:0] m_cpl_data,
    input wire                  xlat_old_wait,
    input wire                  trq_valid,
    input wire                  trq_ready,
    input wire                  flush_pad,
    input wire                  pace_allow,
    input wire                  wslot_valid,
    input wire                  wslot_ready,
    input wire                  write_paced
);

  wire        cmd_fire = s_cmd_valid && s_cmd_ready;
  wire [ 3:0] cmd_opc = s_cmd_data[`BFT_CMD_OPC];
  wire [15:0] cmd_cnt = s_cmd_data[`BFT_CMD_CNT];
  wire        cpl_fire = m_cpl_valid && m_cpl_ready;
  wire [ 3:0] cpl_type = m_cpl_data[`BFT_CPL_TYPE];
  wire [ 3:0] cpl_status = m_cpl_data[`BFT_CPL_STATUS];
  wire        done = cpl_fire && (cpl_type == `BFT_CPLT_DONE);
  wire        unit = cpl_fire && (cpl_type == `BFT_CPLT_UNIT);

  // read outcomes
  c_read_nand :
  cover property (@(posedge clk) disable iff (!rst_n) unit && (cpl_status == `BFT_RU_NAND));
  c_read_hit :
  cover property (@(posedge clk) disable iff (!rst_n) unit && (cpl_status == `BFT_RU_HIT));
  c_read_zero :
  cover property (@(posedge clk) disable iff (!rst_n) unit && (cpl_status == `BFT_RU_ZERO));
  c_read_media :
  cover property (@(posedge clk) disable iff (!rst_n) unit && (cpl_status == `BFT_RU_MEDIA));
  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && (cpl_type == `BFT_CPLT_RELEASE));

  // command statuses
  c_done_ok :
  cover property (@(posedge clk) disable iff (!rst_n) done && (cpl_status == `BFT_ST_OK));
  c_done_bad_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) done && (cpl_status == `BFT_ST_BAD_OPCODE));
  c_done_ns_inactive :
  cover property (@(posedge clk) disable iff (!rst_n) done && (cpl_status == `BFT_ST_NS_INACTIVE));
  c_done_lba_range :
  cover property (@(posedge clk) disable iff (!rst_n) done && (cpl_status == `BFT_ST_LBA_RANGE));
  c_done_bad_count :
  cover property (@(posedge clk) disable iff (!rst_n) done && (cpl_status == `BFT_ST_BAD_COUNT));
  c_done_dup_tag :
  cover property (@(posedge clk) disable iff (!rst_n) done && (cpl_status == `BFT_ST_DUP_TAG));
  c_done_fatal :
  cover property (@(posedge clk) disable iff (!rst_n) done && (cpl_status == `BFT_ST_FATAL));

  // TRIM of one unit and of the largest count
  c_trim_one_unit :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_fire && (cmd_opc == `BFT_OPC_TRIM) && (cmd_cnt == 16'd0));
  c_trim_max_units :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_fire && (cmd_opc == `BFT_OPC_TRIM) && (cmd_cnt == 16'hFFFF));
  c_write_max_units :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_fire && (cmd_opc == `BFT_OPC_WRITE) && (cmd_cnt == 16'd255));

  // waits
  c_old_bank_translating :
  cover property (@(posedge clk) disable iff (!rst_n) xlat_old_wait);
  c_trim_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) trq_valid && !trq_ready);
  c_flush_pad :
  cover property (@(posedge clk) disable iff (!rst_n) flush_pad);
  c_pacing_holds_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_paced);
  c_slots_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) wslot_ready && !wslot_valid);

  // backpressure at the ports
  c_cmd_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_cmd_valid && !s_cmd_ready);
  c_cpl_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_cpl_valid && !m_cpl_ready);

endmodule

// Read pool: overwrite of a buffered unit, reads parked on a full die queue
module bft_cover_rpool_check #(
    parameter DIES = 64
) (
    input wire            clk,
    input wire            rst_n,
    input wire            update,
    input wire            old_bufres,
    input wire [DIES-1:0] parked,
    input wire [DIES-1:0] space
);

  c_overwrite_buffered :
  cover property (@(posedge clk) disable iff (!rst_n) update && old_bufres);
  c_read_parked_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) |(parked & ~space));

endmodule

// Configuration: completion statuses and operations, commits and their waits
module bft_cover_cfg_check (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_cfg_valid,
    input wire                   s_cfg_ready,
    input wire                   cfgc_valid,
    input wire                   cfgc_ready,
    input wire [`BFT_CFGC_W-1:0] cfgc_data,
    input wire                   flip,
    input wire                   old_wait,
    input wire                   unmap_done,
    input wire                   nsq_valid,
    input wire                   nsq_ready
);

  wire       cpl = cfgc_valid && cfgc_ready;
  wire [3:0] status = cfgc_data[`BFT_CFGC_STATUS];
  wire [7:0] op = cfgc_data[`BFT_CFGC_OP];
  wire       ok = cpl && (status == `BFT_CFGS_OK) && !cfgc_data[`BFT_CFGC_SECOND];

  // statuses
  c_cfg_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cpl && (status == `BFT_CFGS_OK));
  c_cfg_bad_op :
  cover property (@(posedge clk) disable iff (!rst_n) cpl && (status == `BFT_CFGS_BAD_OP));
  c_cfg_bad_arg :
  cover property (@(posedge clk) disable iff (!rst_n) cpl && (status == `BFT_CFGS_BAD_ARG));
  c_cfg_no_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) cpl && (status == `BFT_CFGS_NO_CAPACITY));
  c_cfg_bad_state :
  cover property (@(posedge clk) disable iff (!rst_n) cpl && (status == `BFT_CFGS_BAD_STATE));
  c_cfg_busy :
  cover property (@(posedge clk) disable iff (!rst_n) cpl && (status == `BFT_CFGS_BUSY));

  // operations completed OK
  c_ok_ns_create :
  cover property (@(posedge clk) disable iff (!rst_n) ok && (op == `BFT_CFGOP_NS_CREATE));
  c_ok_ns_resize :
  cover property (@(posedge clk) disable iff (!rst_n) ok && (op == `BFT_CFGOP_NS_RESIZE));
  c_ok_ns_delete :
  cover property (@(posedge clk) disable iff (!rst_n) ok && (op == `BFT_CFGOP_NS_DELETE));
  c_ok_gc_tune :
  cover property (@(posedge clk) disable iff (!rst_n) ok && (op == `BFT_CFGOP_GC_TUNE));
  c_ok_die_retire :
  cover property (@(posedge clk) disable iff (!rst_n) ok && (op == `BFT_CFGOP_DIE_RETIRE));
  c_ok_stream_map :
  cover property (@(posedge clk) disable iff (!rst_n) ok && (op == `BFT_CFGOP_STREAM_MAP));
  c_ok_checkpoint :
  cover property (@(posedge clk) disable iff (!rst_n) ok && (op == `BFT_CFGOP_CHECKPOINT));
  c_ok_replay :
  cover property (@(posedge clk) disable iff (!rst_n) ok && (op == `BFT_CFGOP_REPLAY));
  c_checkpoint_root :
  cover property (@(posedge clk) disable iff (!rst_n) cpl && cfgc_data[`BFT_CFGC_SECOND]);

  // commits and background unmap
  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) flip);
  c_commit_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) flip ##[1:2000] flip);
  c_bank_sync_waits_old :
  cover property (@(posedge clk) disable iff (!rst_n) old_wait);
  c_unmap_queued :
  cover property (@(posedge clk) disable iff (!rst_n) nsq_valid && nsq_ready);
  c_unmap_done :
  cover property (@(posedge clk) disable iff (!rst_n) unmap_done);

  // backpressure
  c_cfg_in_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_cfg_valid && !s_cfg_ready);
  c_cfgc_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) cfgc_valid && !cfgc_ready);

endmodule

// Map cache: misses, write-back, MSHR lists, checkpoint copies, stalls
module bft_cover_mapc_check (
    input wire                       clk,
    input wire                       rst_n,
    input wire [`BFT_MAPC_EVT_W-1:0] events,
    input wire                       mshr_append,
    input wire                       mshr_full,
    input wire                       writeback_hit,
    input wire                       copy_bufres,
    input wire                       result_stall
);

  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_MEV_HIT]);
  c_miss :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_MEV_MISS]);
  c_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_MEV_WRITEBACK]);
  c_axi_error :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_MEV_AXI_ERROR]);
  c_mshr_append :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_append);
  c_mshr_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_full);
  c_request_meets_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) writeback_hit);
  c_copy_of_bufres :
  cover property (@(posedge clk) disable iff (!rst_n) copy_bufres);
  c_result_stream_stall :
  cover property (@(posedge clk) disable iff (!rst_n) result_stall);

endmodule

// Write buffer: flips that win and flips that a later write or trim beat
module bft_cover_wbuf_check (
    input wire                       clk,
    input wire                       rst_n,
    input wire [`BFT_WBUF_EVT_W-1:0] events,
    input wire                       trim_drop,
    input wire                       gc_init
);

  c_flip_ok :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_WEV_FLIP_OK]);
  c_flip_dead :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_WEV_FLIP_DEAD]);
  c_trim_drops_slot :
  cover property (@(posedge clk) disable iff (!rst_n) trim_drop);
  c_gc_slot :
  cover property (@(posedge clk) disable iff (!rst_n) gc_init);

endmodule

// Allocator: program failures, padding, superblocks, partial plane groups
module bft_cover_alloc_check (
    input wire                        clk,
    input wire                        rst_n,
    input wire [`BFT_ALLOC_EVT_W-1:0] events,
    input wire                        prg_fire,
    input wire                        prg_urgent,
    input wire [     `BFT_PCLS_W-1:0] prg_class,
    input wire [     `BFT_PLANES-1:0] prg_pmask,
    input wire [                 2:0] planes,
    input wire                        take_fire,
    input wire [      `BFT_TKC_W-1:0] take_class,
    input wire                        flip_stall
);

  wire [3:0] all_planes = (4'd1 << planes) - 4'd1;

  c_program_fail :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_AEV_PROGRAM_FAIL]);
  c_pad_unit :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_AEV_PAD_UNIT]);
  c_sb_open :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_AEV_SB_OPEN]);
  c_sb_close :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_AEV_SB_CLOSE]);
  c_group_host :
  cover property (@(posedge clk) disable iff (!rst_n) prg_fire && (prg_class == `BFT_PCLS_HOST));
  c_group_gc :
  cover property (@(posedge clk) disable iff (!rst_n) prg_fire && (prg_class == `BFT_PCLS_GC));
  c_group_mj :
  cover property (@(posedge clk) disable iff (!rst_n) prg_fire && (prg_class == `BFT_PCLS_MJ));
  c_group_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) prg_fire && prg_urgent);
  c_group_bad_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      prg_fire && (prg_pmask != all_planes[`BFT_PLANES-1:0]));
  c_take_gc :
  cover property (@(posedge clk) disable iff (!rst_n) take_fire && (take_class == `BFT_TKC_GC));
  c_take_mj :
  cover property (@(posedge clk) disable iff (!rst_n) take_fire && (take_class == `BFT_TKC_MJ));
  c_flip_stall :
  cover property (@(posedge clk) disable iff (!rst_n) flip_stall);

endmodule

// Allocator padding: the reason a partial group is padded
module bft_cover_alloc_pad_check (
    input wire       clk,
    input wire       rst_n,
    input wire       pad_any,
    input wire [7:0] candidates,
    input wire [7:0] flush_req,
    input wire       pace_idle,
    input wire       gc_pad,
    input wire       mj_urgent
);

  wire [7:0] pace_osb = pace_idle ? 8'h0F : 8'h00;
  wire [7:0] gc_osb = gc_pad ? 8'h30 : 8'h00;
  wire [7:0] mj_osb = mj_urgent ? 8'h40 : 8'h00;

  c_pad_flush :
  cover property (@(posedge clk) disable iff (!rst_n) |(candidates & flush_req));
  c_pad_pacing_stop :
  cover property (@(posedge clk) disable iff (!rst_n) |(candidates & pace_osb & ~flush_req));
  c_pad_gc :
  cover property (@(posedge clk) disable iff (!rst_n) |(candidates & gc_osb));
  c_pad_urgent_journal :
  cover property (@(posedge clk) disable iff (!rst_n) |(candidates & mj_osb));
  c_pad_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      pad_any && |(candidates & ~flush_req & ~pace_osb & ~gc_osb & ~mj_osb));

endmodule

// Map/journal stream: failed programs and their recovery rounds
module bft_cover_alloc_mj_check (
    input wire clk,
    input wire rst_n,
    input wire fail_take,
    input wire fail_copies
);

  c_mj_program_fail_reissue :
  cover property (@(posedge clk) disable iff (!rst_n) fail_take);
  c_mj_recovery_copy_fails :
  cover property (@(posedge clk) disable iff (!rst_n) fail_take && fail_copies);

endmodule

// Superblock table: erases, bad blocks, victims
module bft_cover_sbt_check (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`BFT_SBT_EVT_W-1:0] events,
    input wire                      vic_rsp_valid,
    input wire                      vic_rsp_none,
    input wire                      vic_rsp_cold,
    input wire                      vzero_valid,
    input wire                      mjrel_fire
);

  c_erase_fail :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_BEV_ERASE_FAIL]);
  c_sb_freed :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_BEV_SB_FREED]);
  c_erase_done :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_BEV_ERASE_DONE]);
  c_bad_mark :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_BEV_BAD_MARK]);
  c_sb_retired :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_BEV_SB_RETIRED]);
  c_no_victim :
  cover property (@(posedge clk) disable iff (!rst_n) vic_rsp_valid && vic_rsp_none);
  c_cold_victim :
  cover property (@(posedge clk) disable iff (!rst_n) vic_rsp_valid && !vic_rsp_none && vic_rsp_cold);
  c_victim_emptied :
  cover property (@(posedge clk) disable iff (!rst_n) vzero_valid);
  c_map_sb_reclaimed :
  cover property (@(posedge clk) disable iff (!rst_n) mjrel_fire);
endmodule

// Garbage collector: victims, relocation outcomes, pacing and the rule 6 gate
module bft_cover_gc_check (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`BFT_GC_EVT_W-1:0] events,
    input wire                     vic_req_fire,
    input wire                     vic_req_policy,
    input wire                     vic_req_prio,
    input wire                     vic_req_named,
    input wire                     read_uncorrectable,
    input wire                     summary_bad,
    input wire                     held_count,
    input wire                     held_relocations,
    input wire                     held_reads,
    input wire                     held_journal
);

  c_victim :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_GEV_VICTIM]);
  c_relocated :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_GEV_RELOCATED]);
  c_relocation_cas_fail :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_GEV_CAS_FAIL]);
  c_lost :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_GEV_LOST]);
  c_pace_stall :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_GEV_PACE_STALL]);
  c_erase :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_GEV_ERASE]);
  c_victim_greedy :
  cover property (@(posedge clk) disable iff (!rst_n) vic_req_fire && !vic_req_policy);
  c_victim_cost_benefit :
  cover property (@(posedge clk) disable iff (!rst_n) vic_req_fire && vic_req_policy);
  c_victim_priority :
  cover property (@(posedge clk) disable iff (!rst_n) vic_req_fire && vic_req_prio);
  c_victim_named :
  cover property (@(posedge clk) disable iff (!rst_n) vic_req_fire && vic_req_named);
  c_gc_read_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) read_uncorrectable);
  c_summary_unreadable :
  cover property (@(posedge clk) disable iff (!rst_n) summary_bad);

  // erase held by ordering rule 6
  c_erase_held_count :
  cover property (@(posedge clk) disable iff (!rst_n) held_count);
  c_erase_held_relocations :
  cover property (@(posedge clk) disable iff (!rst_n) held_relocations);
  c_erase_held_reads :
  cover property (@(posedge clk) disable iff (!rst_n) held_reads);
  c_erase_held_journal :
  cover property (@(posedge clk) disable iff (!rst_n) held_journal);

endmodule

// Scheduler ports: NAND statuses per source, SUSPEND and RESUME beats, backpressure
module bft_cover_sched_check (
    input wire                               clk,
    input wire                               rst_n,
    input wire [          `BFT_CHANNELS-1:0] m_nand_valid,
    input wire [          `BFT_CHANNELS-1:0] m_nand_ready,
    input wire [`BFT_CHANNELS*`BFT_NB_W-1:0] m_nand_data,
    input wire [          `BFT_CHANNELS-1:0] s_nstat_valid,
    input wire [          `BFT_CHANNELS-1:0] s_nstat_ready,
    input wire                               hrst_fire,
    input wire [                        3:0] hrst_status,
    input wire                               pst_fire,
    input wire [                        3:0] pst_status,
    input wire                               est_fire,
    input wire [                        3:0] est_status,
    input wire                               jst_fire,
    input wire [                        3:0] jst_status,
    input wire                               gst_fire,
    input wire [                        3:0] gst_status,
    input wire                               jop_urgent_fire,
    input wire                               hrd_wait
);

  reg [`BFT_CHANNELS-1:0] beat_suspend;
  reg [`BFT_CHANNELS-1:0] beat_resume;
  integer ch;
  always @(*) begin
    for (ch = 0; ch < `BFT_CHANNELS; ch = ch + 1) begin
      beat_suspend[ch] = m_nand_valid[ch] && m_nand_ready[ch] &&
          (m_nand_data[ch*`BFT_NB_W+60+:4] == `BFT_NK_SUSPEND);
      beat_resume[ch] = m_nand_valid[ch] && m_nand_ready[ch] &&
          (m_nand_data[ch*`BFT_NB_W+60+:4] == `BFT_NK_RESUME);
    end
  end

  c_nand_suspend :
  cover property (@(posedge clk) disable iff (!rst_n) |beat_suspend);
  c_nand_resume :
  cover property (@(posedge clk) disable iff (!rst_n) |beat_resume);
  c_host_read_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      hrst_fire && (hrst_status == `BFT_NSTS_UNCORRECTABLE));
  c_program_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      pst_fire && (pst_status == `BFT_NSTS_PROGRAM_FAIL));
  c_erase_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      est_fire && (est_status == `BFT_NSTS_ERASE_FAIL));
  c_journal_op_fail :
  cover property (@(posedge clk) disable iff (!rst_n) jst_fire && (jst_status != `BFT_NSTS_OK));
  c_gc_read_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      gst_fire && (gst_status == `BFT_NSTS_UNCORRECTABLE));
  c_journal_op_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) jop_urgent_fire);
  c_host_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) hrd_wait);
  c_nand_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(m_nand_valid & ~m_nand_ready));
  c_nstat_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(s_nstat_valid & ~s_nstat_ready));

endmodule

// One die queue: full queue, suspend and resume, urgent map/journal work, shares, erase fence
module bft_cover_dieq_check (
    input wire clk,
    input wire rst_n,
    input wire queue_full,
    input wire pick_suspend,
    input wire run_erase,
    input wire urgent_head,
    input wire pick_resume,
    input wire suspend_over,
    input wire read_in_suspend,
    input wire mj_in_suspend,
    input wire urgent_over_reads,
    input wire urgent_no_suspend,
    input wire starved_write,
    input wire erase_fenced,
    input wire gc_share,
    input wire map_share
);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);
  c_suspend_program :
  cover property (@(posedge clk) disable iff (!rst_n) pick_suspend && !run_erase);
  c_suspend_erase :
  cover property (@(posedge clk) disable iff (!rst_n) pick_suspend && run_erase);
  c_suspend_erase_for_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) pick_suspend && run_erase && urgent_head);
  c_resume :
  cover property (@(posedge clk) disable iff (!rst_n) pick_resume);
  c_resume_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) pick_resume && suspend_over);
  c_read_in_suspend :
  cover property (@(posedge clk) disable iff (!rst_n) read_in_suspend);
  c_journal_in_suspended_erase :
  cover property (@(posedge clk) disable iff (!rst_n) mj_in_suspend);
  c_urgent_ahead_of_reads :
  cover property (@(posedge clk) disable iff (!rst_n) urgent_over_reads);
  c_urgent_suspend_limit :
  cover property (@(posedge clk) disable iff (!rst_n) urgent_no_suspend);
  c_starved_write_first :
  cover property (@(posedge clk) disable iff (!rst_n) starved_write);
  c_erase_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) erase_fenced);
  c_gc_share_turn :
  cover property (@(posedge clk) disable iff (!rst_n) gc_share);
  c_map_share_turn :
  cover property (@(posedge clk) disable iff (!rst_n) map_share);

endmodule

// Journal: units, urgency, failed journal programs, checkpoint and REPLAY outcomes
module bft_cover_jrnl_check (
    input wire                       clk,
    input wire                       rst_n,
    input wire [`BFT_JRNL_EVT_W-1:0] events,
    input wire                       jal_urgent_fire,
    input wire                       mj_urgent,
    input wire                       jst_fail,
    input wire                       ckpt_root,
    input wire                       wl_ckpt_req,
    input wire                       mjrel_fire
);

  c_journal_unit :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_JEV_UNIT]);
  c_ckpt_done :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_JEV_CKPT_DONE]);
  c_replay_done :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_JEV_REPLAY_DONE]);
  c_urgent_journal_unit :
  cover property (@(posedge clk) disable iff (!rst_n) jal_urgent_fire);
  c_urgent_stream :
  cover property (@(posedge clk) disable iff (!rst_n) mj_urgent);
  c_journal_program_fail :
  cover property (@(posedge clk) disable iff (!rst_n) jst_fail);
  c_ckpt_root :
  cover property (@(posedge clk) disable iff (!rst_n) ckpt_root);
  c_retire_checkpoint :
  cover property (@(posedge clk) disable iff (!rst_n) wl_ckpt_req);
  c_map_sb_release :
  cover property (@(posedge clk) disable iff (!rst_n) mjrel_fire);

endmodule

// REPLAY: formatted or recovered
module bft_cover_replay_check (
    input wire       clk,
    input wire       rst_n,
    input wire       done,
    input wire [3:0] outcome
);

  c_replay_formatted :
  cover property (@(posedge clk) disable iff (!rst_n) done && (outcome == 4'd0));
  c_replay_recovered :
  cover property (@(posedge clk) disable iff (!rst_n) done && (outcome == 4'd1));

endmodule

// REPLAY journal walk: how positions are judged
module bft_cover_rpl_walk_check (
    input wire clk,
    input wire rst_n,
    input wire unreadable,
    input wire foreign,
    input wire out_of_sequence,
    input wire accepted,
    input wire stop_erased
);

  c_walk_skip_unreadable :
  cover property (@(posedge clk) disable iff (!rst_n) unreadable);
  c_walk_skip_foreign :
  cover property (@(posedge clk) disable iff (!rst_n) foreign);
  c_walk_skip_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) out_of_sequence);
  c_walk_unit_applied :
  cover property (@(posedge clk) disable iff (!rst_n) accepted);
  c_walk_stop_erased :
  cover property (@(posedge clk) disable iff (!rst_n) stop_erased);

endmodule

// Background unmap
module bft_cover_trim_check (
    input wire                       clk,
    input wire                       rst_n,
    input wire [`BFT_TRIM_EVT_W-1:0] events,
    input wire                       nsq_fire,
    input wire                       nsq_fence,
    input wire                       tdrop_fire,
    input wire                       tcnt_fire
);

  c_trim_segment :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_TEV_SEGMENT]);
  c_trim_done :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_TEV_DONE]);
  c_ns_unmap :
  cover property (@(posedge clk) disable iff (!rst_n) nsq_fire);
  c_ns_unmap_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) nsq_fire && nsq_fence);
  c_trim_drops_slot :
  cover property (@(posedge clk) disable iff (!rst_n) tdrop_fire);
  c_trim_count :
  cover property (@(posedge clk) disable iff (!rst_n) tcnt_fire);

endmodule

// Wear leveling, grown bad blocks and DIE_RETIRE
module bft_cover_wl_check (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`BFT_WL_EVT_W-1:0] events,
    input wire                     ret_chk_done,
    input wire [              3:0] ret_chk_status
);

  c_wl_move :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_LEV_WL_MOVE]);
  c_grown_bad :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_LEV_GROWN_BAD]);
  c_drain_unit :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_LEV_DRAIN_UNIT]);
  c_sb_retired :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_LEV_SB_RETIRED]);
  c_drain_done :
  cover property (@(posedge clk) disable iff (!rst_n) events[`BFT_LEV_DRAIN_DONE]);
  c_retire_check_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
      ret_chk_done && (ret_chk_status == `BFT_CFGS_OK));
  c_retire_check_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      ret_chk_done && (ret_chk_status != `BFT_CFGS_OK));

endmodule

// Registers: interrupts, error responses, bad-block loads
module bft_cover_csr_check (
    input wire clk,
    input wire rst_n,
    input wire irq,
    input wire pslverr,
    input wire bad_wr_valid,
    input wire dbg_sbt_valid,
    input wire csr_map_valid
);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  c_pslverr :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);
  c_bad_block_load :
  cover property (@(posedge clk) disable iff (!rst_n) bad_wr_valid);
  c_debug_sbt :
  cover property (@(posedge clk) disable iff (!rst_n) dbg_sbt_valid);
  c_debug_clean :
  cover property (@(posedge clk) disable iff (!rst_n) csr_map_valid);

endmodule

// Whole block: events that meet across units, AXI backpressure and reset in traffic
module bft_cover_top_check (
    input wire clk,
    input wire rst_n,
    input wire commit,
    input wire writes_live,
    input wire gc_busy,
    input wire axi_ar_wait,
    input wire axi_aw_wait,
    input wire axi_w_wait,
    input wire axi_r_wait,
    input wire axi_b_wait
);

  c_commit_writes_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) commit && writes_live);
  c_commit_during_gc :
  cover property (@(posedge clk) disable iff (!rst_n) commit && gc_busy);
  c_axi_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_ar_wait);
  c_axi_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_aw_wait);
  c_axi_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_w_wait);
  c_axi_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_r_wait);
  c_axi_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_b_wait);

  // no disable here, because the point is the reset itself
  c_reset_in_traffic :
  cover property (@(posedge clk) rst_n && writes_live ##1 !rst_n);

endmodule

// A take that the pool holds at its floor. The opener offers a host or GC take only while
// take_ready is high, so the wait is seen in the opener's take state, not on the handshake.
module bft_cover_take_check (
    input wire clk,
    input wire rst_n,
    input wire take_held
);

  c_take_waits :
  cover property (@(posedge clk) disable iff (!rst_n) take_held);

endmodule
