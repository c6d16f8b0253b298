// Cover points of the test plan bound into the units
`include "bft_defs.vh"
`include "bft_sched_defs.vh"

bind bft_cmd_in bft_cover_cmd_in_check u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_cmd_valid  (s_cmd_valid),
    .s_cmd_ready  (s_cmd_ready),
    .s_cmd_data   (s_cmd_data),
    .m_cpl_valid  (m_cpl_valid),
    .m_cpl_ready  (m_cpl_ready),
    .m_cpl_data   (m_cpl_data),
    .xlat_old_wait(xlat_old_wait),
    .trq_valid    (trq_valid),
    .trq_ready    (trq_ready),
    .flush_pad    (flush_pad),
    .pace_allow   (pace_allow),
    .wslot_valid  (wslot_valid),
    .wslot_ready  (wslot_ready),
    .write_paced  (u_issue.wq_valid && u_issue.wq_clear && u_issue.wop_s_ready && !pace_allow)
);

bind bft_cmd_rpool bft_cover_rpool_check #(
    .DIES(`BFT_DIES)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .update    (m0_update),
    .old_bufres(m0_bufres),
    .parked    (nonempty),
    .space     (hrd_space)
);

bind bft_cfg bft_cover_cfg_check u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_cfg_valid(s_cfg_valid),
    .s_cfg_ready(s_cfg_ready),
    .cfgc_valid (cfgc_valid),
    .cfgc_ready (cfgc_ready),
    .cfgc_data  (cfgc_data),
    .flip       (flip),
    .old_wait   (sync_ripe && xlat_old_wait),
    .unmap_done (cfg_events[`BFT_FEV_UNMAP_DONE]),
    .nsq_valid  (nsq_valid),
    .nsq_ready  (nsq_ready)
);

bind bft_mapc bft_cover_mapc_check u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .events(mapc_events),
    .mshr_append(cmd_append),
    .mshr_full(free_count == 0),
    .writeback_hit(wbt_hit),
    .copy_bufres(pv_rd_valid),
    .result_stall (mres_valid && !(cmd_mres_ready && wbuf_mres_ready && trim_mres_ready &&
                                   jrnl_mres_ready && gc_mres_ready && csr_mres_ready))
);

bind bft_wbuf bft_cover_wbuf_check u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .events   (wbuf_events),
    .trim_drop(tdrop_valid && tdrop_ready),
    .gc_init  (gsinit_valid && gsinit_ready)
);

bind bft_alloc bft_cover_alloc_check u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .events    (alloc_events),
    .prg_fire  ((prg_valid && prg_ready) || (mjp_valid && mjp_ready)),
    .prg_urgent((mjp_valid && mjp_ready) ? mjp_urgent : prg_urgent),
    .prg_class ((mjp_valid && mjp_ready) ? `BFT_PCLS_MJ : prg_class),
    .prg_pmask ((mjp_valid && mjp_ready) ? mjp_pmask : prg_pmask),
    .planes    (reg_geom_planes),
    .take_fire (take_valid && take_ready),
    .take_class(take_class),
    .flip_stall(flip_valid && !flip_ready)
);

bind bft_alloc_pad bft_cover_alloc_pad_check u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .pad_any   (pad_any),
    .candidates(pad_cand),
    .flush_req (flush_req_reg),
    .pace_idle (pace_stop && host_idle),
    .gc_pad    (gc_pad),
    .mj_urgent (mj_urgent)
);

bind bft_alloc_mj bft_cover_alloc_mj_check u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .fail_take  (fail_valid && fail_ready),
    .fail_copies(fail_copies)
);

bind bft_sbt bft_cover_sbt_check u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .events       (sbt_events),
    .vic_rsp_valid(vic_rsp_valid),
    .vic_rsp_none (vic_rsp_none),
    .vic_rsp_cold (vic_rsp_cold),
    .vzero_valid  (vzero_valid),
    .mjrel_fire   (mjrel_valid && mjrel_ready)
);

bind bft_alloc_open bft_cover_take_check u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .take_held((state_reg == ST_TAKE) && !take_ready)
);

bind bft_gc bft_cover_gc_check u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .events(gc_events),
    .vic_req_fire(vic_req_valid && vic_req_ready),
    .vic_req_policy(vic_req_policy),
    .vic_req_prio(vic_req_prio),
    .vic_req_named(vic_req_named),
    .read_uncorrectable(gst_valid && gst_ready && !gst_sum &&
                        (gst_status == `BFT_NSTS_UNCORRECTABLE)),
    .summary_bad(sum_back && (gst_status != `BFT_NSTS_OK)),
    .held_count        (((state_reg[0] == V_DRAIN) && !zero_vec[0] && !ctx_drain_reg[0] &&
                         (lk_cnt_reg[0] == 0) && (rl_cnt_reg[0] == 0)) ||
                        ((state_reg[1] == V_DRAIN) && !zero_vec[1] && !ctx_drain_reg[1] &&
                         (lk_cnt_reg[1] == 0) && (rl_cnt_reg[1] == 0))),
    .held_relocations  (((state_reg[0] == V_DRAIN) && zero_vec[0] &&
                         ((lk_cnt_reg[0] != 0) || (rl_cnt_reg[0] != 0))) ||
                        ((state_reg[1] == V_DRAIN) && zero_vec[1] &&
                         ((lk_cnt_reg[1] != 0) || (rl_cnt_reg[1] != 0)))),
    .held_reads((state_reg[0] == V_FENCE) || (state_reg[1] == V_FENCE)),
    .held_journal      (((state_reg[0] == V_DURABLE) && !durable[0]) ||
                        ((state_reg[1] == V_DURABLE) && !durable[1]))
);

bind bft_sched bft_cover_sched_check u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_nand_valid   (m_nand_valid),
    .m_nand_ready   (m_nand_ready),
    .m_nand_data    (m_nand_data),
    .s_nstat_valid  (s_nstat_valid),
    .s_nstat_ready  (s_nstat_ready),
    .hrst_fire      (hrst_valid && hrst_ready),
    .hrst_status    (hrst_status),
    .pst_fire       (pst_valid && pst_ready),
    .pst_status     (pst_status),
    .est_fire       (est_valid && est_ready),
    .est_status     (est_status),
    .jst_fire       (jst_valid && jst_ready),
    .jst_status     (jst_status),
    .gst_fire       (gst_valid && gst_ready),
    .gst_status     (gst_status),
    .jop_urgent_fire(jop_valid && jop_ready && jop_urgent),
    .hrd_wait       (hrd_valid && !hrd_ready)
);

bind bft_sched_dieq bft_cover_dieq_check u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .queue_full       (&slot_valid_reg),
    .pick_suspend     (pick_suspend),
    .run_erase        (run_erase_reg),
    .urgent_head      (mj_urgent_head),
    .pick_resume      (pick_resume),
    .suspend_over     (susp_over),
    .read_in_suspend  (pick_read && susp_valid_reg),
    .mj_in_suspend    (pick && (dec_kind_reg == `BFT_SQ_MJ) && susp_valid_reg),
    .urgent_over_reads(idle && mj_urgent_head && read_ne),
    .urgent_no_suspend(run_write && !susp_valid_reg && wait_over && !may_suspend),
    .starved_write    (idle && !mj_urgent_head && starved && write_valid && read_ne),
    .erase_fenced     (fence),
    .gc_share         (pick && (dec_kind_reg == `BFT_SQ_GC) && host_ne),
    .map_share        (pick && (dec_kind_reg == `BFT_SQ_MJ) && host_ne)
);

bind bft_jrnl bft_cover_jrnl_check u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .events         (jrnl_events),
    .jal_urgent_fire(jal_valid && jal_ready && jal_urgent),
    .mj_urgent      (mj_urgent),
    .jst_fail       (jst_valid && jst_ready && (jst_status != `BFT_NSTS_OK)),
    .ckpt_root      (ckpt_root_valid),
    .wl_ckpt_req    (wl_ckpt_req),
    .mjrel_fire     (mjrel_valid && mjrel_ready)
);

bind bft_jrnl_replay bft_cover_replay_check u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .done   (rpl_done_valid),
    .outcome(rpl_done_info[31:28])
);

bind bft_jrnl_rpl_walk bft_cover_rpl_walk_check u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .unreadable     ((head_state_reg == HS_WAIT) && head_ready && !head_ok && !stop_reg &&
                     !chain_end_reg),
    .foreign((head_state_reg == HS_JUDGE) && !hdr_erased && (hdr_magic != JOURNAL_MAGIC)),
    .out_of_sequence((head_state_reg == HS_JUDGE) && (hdr_magic == JOURNAL_MAGIC) &&
                     (hdr_seq != expect_seq_reg)),
    .accepted(head_accept),
    .stop_erased(stop_now)
);

bind bft_trim bft_cover_trim_check u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .events    (trim_events),
    .nsq_fire  (nsq_valid && nsq_ready),
    .nsq_fence (nsq_fence),
    .tdrop_fire(tdrop_valid && tdrop_ready),
    .tcnt_fire (tcnt_valid && tcnt_ready)
);

bind bft_wl bft_cover_wl_check u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .events        (wl_events),
    .ret_chk_done  (ret_chk_done),
    .ret_chk_status(ret_chk_status)
);

bind bft_csr bft_cover_csr_check u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .irq          (irq),
    .pslverr      (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr),
    .bad_wr_valid (bad_wr_valid),
    .dbg_sbt_valid(dbg_sbt_valid),
    .csr_map_valid(csr_map_valid)
);

bind bft_top bft_cover_top_check u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .commit     (cfg_events[`BFT_FEV_COMMIT]),
    .writes_live(wbuf_live_count != 0),
    .gc_busy    (sbt_free_count < {3'd0, gc_low}),
    .axi_ar_wait(m_axi_arvalid && !m_axi_arready),
    .axi_aw_wait(m_axi_awvalid && !m_axi_awready),
    .axi_w_wait (m_axi_wvalid && !m_axi_wready),
    .axi_r_wait (m_axi_rvalid && !m_axi_rready),
    .axi_b_wait (m_axi_bvalid && !m_axi_bready)
);
