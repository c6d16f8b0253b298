// Checkers bound into the write buffer and the allocator
bind bft_wbuf bft_wbuf_check u_wbuf_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .wslot_valid    (wslot_valid),
    .wslot_ready    (wslot_ready),
    .wslot_id       (wslot_id),
    .gslot_valid    (gslot_valid),
    .gslot_ready    (gslot_ready),
    .gslot_id       (gslot_id),
    .gsinit_valid   (gsinit_valid),
    .gsinit_ready   (gsinit_ready),
    .gsinit_slot    (gsinit_slot),
    .flip_valid     (flip_valid),
    .flip_ready     (flip_ready),
    .flip_slot      (flip_slot),
    .mres_valid     (mres_valid),
    .mres_client    (mres_client),
    .mres_op        (mres_op),
    .mres_new       (mres_new),
    .mres_ctx       (mres_ctx),
    .wbuf_mres_ready(wbuf_mres_ready),
    .tdrop_valid    (tdrop_valid),
    .tdrop_ready    (tdrop_ready),
    .tdrop_slot     (tdrop_slot),
    .wbuf_gen_busy  (wbuf_gen_busy),
    .wbuf_live_count(wbuf_live_count),
    .free_valid     (free_push_reg),
    .free_slot      (free_slot_reg),
    .wcnt_valid     (wcnt_valid),
    .wcnt_op        (wcnt_op),
    .hq_push        (s1_update),
    .hq_push_ready  (hq_push_ready),
    .wa_push        (hq_read_reg),
    .wa_push_ready  (wa_push_ready),
    .gq_push        (s1_gcinit),
    .gq_push_ready  (gq_push_ready)
);

bind bft_wbuf bft_hs_check #(
    .WIDTH(12)
) u_wslot_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (wslot_valid),
    .ready  (wslot_ready),
    .payload(wslot_id)
);

bind bft_wbuf bft_hs_check #(
    .WIDTH(79)
) u_wa_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (wa_valid),
    .ready  (wa_ready),
    .payload({wa_slot, wa_stream, wa_handle, wa_gmi})
);

bind bft_wbuf bft_hs_check #(
    .WIDTH(76)
) u_wa_gc_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (wa_gc_valid),
    .ready  (wa_gc_ready),
    .payload({wa_gc_slot, wa_gc_cold, wa_gc_handle, wa_gc_gmi})
);

bind bft_wbuf bft_hs_check #(
    .WIDTH(123)
) u_wbuf_map_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (wbuf_map_valid),
    .ready  (wbuf_map_ready),
    .payload({wbuf_map_op, wbuf_map_gmi, wbuf_map_value, wbuf_map_expect, wbuf_map_ctx})
);

bind bft_wbuf bft_hs_check #(
    .WIDTH(13)
) u_wcnt_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (wcnt_valid),
    .ready  (wcnt_ready),
    .payload({wcnt_sb, wcnt_op})
);

bind bft_wbuf bft_hs_check #(
    .WIDTH(12)
) u_gslot_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (gslot_valid),
    .ready  (gslot_ready),
    .payload(gslot_id)
);

bind bft_alloc bft_alloc_check u_alloc_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .wa_valid      (wa_valid),
    .wa_ready      (wa_ready),
    .wa_slot       (wa_slot),
    .wa_gc_valid   (wa_gc_valid),
    .wa_gc_ready   (wa_gc_ready),
    .wa_gc_slot    (wa_gc_slot),
    .flip_valid    (flip_valid),
    .flip_ready    (flip_ready),
    .flip_slot     (flip_slot),
    .prg_valid     (prg_valid),
    .prg_ready     (prg_ready),
    .prg_group     (prg_group),
    .prg_pmask     (prg_pmask),
    .mjp_valid     (mjp_valid),
    .mjp_ready     (mjp_ready),
    .mjp_group     (mjp_group),
    .mjp_pmask     (mjp_pmask),
    .pst_valid     (pst_valid),
    .pst_ready     (pst_ready),
    .pst_opid      (pst_opid),
    .take_valid    (take_valid),
    .take_ready    (take_ready),
    .got_valid     (got_valid),
    .mj_durable_pos(mj_durable_pos),
    .jal_ready     (jal_ready),
    .prg_class     (prg_class),
    .prg_osb       (prg_osb),
    .prg_posfirst  (u_issue.ann_pos),
    .prg_mjcnt     (u_issue.ann_count),
    .pst_status    (pst_status),
    .jpos_valid    (jpos_valid),
    .jpos_pos      (jpos_pos),
    .jpos_id       (jpos_id),
    .reg_p2l_base  (reg_p2l_base),
    .srw_valid     (srw_valid),
    .srw_ready     (srw_ready),
    .srw_sb        (srw_sb),
    .srw_ref       (srw_ref),
    .srw_done_valid(srw_done_valid),
    .srw_done_sb   (srw_done_sb),
    .close_valid   (close_valid),
    .close_sb      (close_sb),
    .m_ddr_aw_valid(m_ddr_aw_valid),
    .m_ddr_aw_ready(m_ddr_aw_ready),
    .m_ddr_aw_addr (m_ddr_aw_addr),
    .retry_push    (rt_push),
    .retry_count   (rt_count),
    .park_push     (u_walk.park_push),
    .park_push_ready(u_walk.park_push_ready)
);

bind bft_alloc bft_hs_check #(
    .WIDTH(43)
) u_prg_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (prg_valid),
    .ready  (prg_ready),
    .payload({prg_die, prg_pmask, prg_block, prg_page, prg_group, prg_class, prg_urgent})
);

bind bft_alloc bft_hs_check #(
    .WIDTH(44)
) u_flip_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (flip_valid),
    .ready  (flip_ready),
    .payload({flip_slot, flip_pua})
);

bind bft_alloc bft_hs_check #(
    .WIDTH(1)
) u_take_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (take_valid),
    .ready  (take_ready),
    .payload(take_cold)
);

bind bft_alloc bft_hs_check #(
    .WIDTH(18)
) u_badmark_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (badmark_valid),
    .ready  (badmark_ready),
    .payload({badmark_sb, badmark_index})
);

bind bft_alloc bft_hs_check #(
    .WIDTH(64)
) u_arec_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (arec_valid),
    .ready  (arec_ready),
    .payload(arec_data)
);

bind bft_alloc bft_hs_check #(
    .WIDTH(42)
) u_srw_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (srw_valid),
    .ready  (srw_ready),
    .payload({srw_sb, srw_ref})
);

bind bft_alloc bft_hs_check #(
    .WIDTH(40)
) u_aw_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (m_ddr_aw_valid),
    .ready  (m_ddr_aw_ready),
    .payload(m_ddr_aw_addr)
);

bind bft_alloc bft_hs_check #(
    .WIDTH(288)
) u_w_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (m_ddr_w_valid),
    .ready  (m_ddr_w_ready),
    .payload({m_ddr_w_data, m_ddr_w_strb})
);
