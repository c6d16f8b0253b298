// Checkers of the config unit, the register block and the trim engine
`include "bft_defs.vh"
bind bft_cfg bft_cfg_check #(
    .EPOCH_W(`BFT_EPOCH_W)
) u_cfg_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_cfg_ready   (s_cfg_ready),
    .cfgrec_valid  (cfgrec_valid),
    .cfgrec_ready  (cfgrec_ready),
    .flip          (flip),
    .replay_flip   (replay_flip),
    .cld_apply     (cld_apply),
    .cfg_epoch     (cfg_epoch),
    .cfg_bank      (cfg_bank),
    .cfg_io_enable (cfg_io_enable),
    .xlat_valid    (xlat_valid),
    .xlat_bank     (xlat_bank),
    .xlat_rsp_valid(xlat_rsp_valid),
    .xlat_old_wait (xlat_old_wait),
    .build_valid   (build_valid),
    .sync_pending  (sync_pending),
    .sync_valid    (sync_do),
    .free_count    (free_count),
    .free_map      (free_map),
    .used_count    (used_count),
    .xfill_valid   (xfill_valid),
    .xfill_ready   (xfill_ready),
    .xfill_extent  (xfill_extent),
    .xfill_first   (xfill_first),
    .xfill_end     (xfill_end),
    .xfill_done    (xfill_done),
    .create_commit (flip && ((kind == 3'd1) || (kind == 3'd2))),
    .clean_idle    (clean_idle),
    .csnap_valid   (csnap_valid),
    .csnap_addr    (csnap_addr),
    .csnap_done    (csnap_done),
    .nsq_valid     (nsq_valid),
    .nsq_ready     (nsq_ready),
    .nsq_count     (nsq_count),
    .nsq_fence     (nsq_fence),
    .release_fire  (take_release),
    .release_pending(unmap_pending[release_ns]),
    .cld_valid     (cld_valid),
    .cld_ready     (cld_ready),
    .cld_done      (cld_done),
    .gc_low        (gc_low),
    .gc_high       (gc_high),
    .gc_reserve    (gc_reserve),
    .ret_chk_valid (ret_chk_valid),
    .ret_chk_done  (ret_chk_done),
    .ret_commit    (ret_commit),
    .dret_valid    (dret_valid),
    .retire_flip   (flip && is_retire),
    .retire_busy   (retire_busy)
);

bind bft_cfg bft_hs_check #(
    .WIDTH(`BFT_CFGD_W)
) u_s_cfg_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (s_cfg_valid),
    .ready  (s_cfg_ready),
    .payload(s_cfg_data)
);

bind bft_cfg bft_hs_check #(
    .WIDTH(`BFT_REC_W)
) u_cfgrec_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (cfgrec_valid),
    .ready  (cfgrec_ready),
    .payload(cfgrec_data)
);

bind bft_cfg bft_hs_check #(
    .WIDTH(`BFT_CFGC_W)
) u_cfgc_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (cfgc_valid),
    .ready  (cfgc_ready),
    .payload(cfgc_data)
);

bind bft_cfg bft_hs_check #(
    .WIDTH(1)
) u_rpl_req_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (rpl_req_valid),
    .ready  (rpl_req_ready),
    .payload(1'b0)
);

bind bft_cfg bft_hs_check #(
    .WIDTH(1)
) u_ckpt_req_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (ckpt_req_valid),
    .ready  (ckpt_req_ready),
    .payload(1'b0)
);

bind bft_csr bft_csr_check #(
    .IRQS(14)
) u_csr_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (s_apb_psel),
    .penable      (s_apb_penable),
    .pready       (s_apb_pready),
    .pslverr      (s_apb_pslverr),
    .irq          (irq),
    .irq_status   (irq_status_reg),
    .irq_mask     (irq_mask_reg),
    .dbg_sbt_valid(dbg_sbt_valid),
    .sbt_busy     (sbt_busy_reg),
    .bad_wr_valid (bad_wr_valid),
    .clean_busy   (clean_busy_reg),
    .csr_map_valid(csr_map_valid),
    .cfgc_ready   (cfgc_ready)
);

bind bft_csr bft_hs_check #(
    .WIDTH(`BFT_CFGC_W)
) u_cfgc_in_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (cfgc_valid),
    .ready  (cfgc_ready),
    .payload(cfgc_data)
);

bind bft_csr bft_hs_check #(
    .WIDTH(`BFT_MOP_W)
) u_csr_map_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (csr_map_valid),
    .ready  (csr_map_ready),
    .payload(csr_map_op)
);

bind bft_trim bft_trim_check #(
    .DEPTH(16),
    .CNT_W(5)
) u_trim_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .trq_valid      (trq_valid),
    .trq_ready      (trq_ready),
    .trq_count      (trq_count),
    .buf_count      (buf_count),
    .reserved       (reserved_reg),
    .take           (take),
    .buf_ready      (buf_ready),
    .trim_mres_ready(trim_mres_ready),
    .trdone_valid   (trdone_valid),
    .nsdone_valid   (nsdone_valid),
    .done_wait      (done_wait_reg),
    .ns_wait        (ns_wait_reg),
    .issue_ns       (issue_ns),
    .fence_clear    (fence_clear)
);

bind bft_trim bft_hs_check #(
    .WIDTH(`BFT_TRIM_ID_W + `BFT_GMI_W + 17)
) u_trq_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (trq_valid),
    .ready  (trq_ready),
    .payload({trq_id, trq_gmi, trq_count})
);

bind bft_trim bft_hs_check #(
    .WIDTH(`BFT_GMI_W + `BFT_PUA_W + `BFT_MCTX_W)
) u_trim_map_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (trim_map_valid),
    .ready  (trim_map_ready),
    .payload({trim_map_gmi, trim_map_value, trim_map_ctx})
);

bind bft_trim bft_hs_check #(
    .WIDTH(`BFT_GMI_W + 22)
) u_nsq_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (nsq_valid),
    .ready  (nsq_ready),
    .payload({nsq_gmi, nsq_count, nsq_fence})
);

bind bft_trim bft_hs_check #(
    .WIDTH(`BFT_SB_W)
) u_tcnt_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (tcnt_valid),
    .ready  (tcnt_ready),
    .payload(tcnt_sb)
);

bind bft_trim bft_hs_check #(
    .WIDTH(`BFT_SLOT_W)
) u_tdrop_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (tdrop_valid),
    .ready  (tdrop_ready),
    .payload(tdrop_slot)
);
