// Checkers of the garbage collector
`include "bft_defs.vh"
bind bft_gc bft_gc_check u_gc_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .io_enable    (cfg_io_enable),
    .vic_req_valid(vic_req_valid),
    .vic_req_ready(vic_req_ready),
    .vic_req_gain (vic_req_gain),
    .gst_ready    (gst_ready),
    .gc_mres_ready(gc_mres_ready),
    .rfence_req   (rfence_req),
    .gbad_valid   (gbad_valid),
    .gbad_done    (gbad_done),
    .gbad_sb      (gbad_sb),
    .gce_valid    (gce_valid),
    .gce_pick     (erase_pick),
    .busy         (~in_idle),
    .sb0          (sb_reg[0]),
    .sb1          (sb_reg[1]),
    .zero         (zero_vec),
    .durable      (durable),
    .lk_cnt0      (lk_cnt_reg[0]),
    .lk_cnt1      (lk_cnt_reg[1]),
    .rl_cnt0      (rl_cnt_reg[0]),
    .rl_cnt1      (rl_cnt_reg[1]),
    .lk_up        (lk_up),
    .lk_down      (lk_down),
    .rl_up        (rl_up),
    .rl_down      (rl_down),
    .sum_out0     (sum_out_reg[0]),
    .sum_out1     (sum_out_reg[1]),
    .sum_up       (sum_out_up),
    .sum_down     (sum_out_down),
    .net_fault    (net_fault)
);

bind bft_gc_reloc bft_gc_reloc_check #(
    .LQ_DEPTH(32)
) u_gc_reloc_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .lk_out        (lk_out_reg),
    .lq_count      (lq_count),
    .r1_live       (r1_live),
    .lq_ready      (lq_ready),
    .free_push     (free_push),
    .free_ready    (free_ready),
    .lost_push     (c_lost_ok),
    .lost_ready    (lost_fifo_ready),
    .gsinit_valid  (gsinit_valid),
    .gslot_take    (slot_take),
    .slot_write    (slot_we_reg),
    .slot_write_id (slot_addr_reg),
    .slot_result   (slot_res),
    .slot_result_id(mres_ctx[11:0])
);

bind bft_gc_scan bft_gc_scan_check u_gc_scan_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .r_valid   (m_ddr_r_valid),
    .fifo_ready(fifo_ready),
    .reserved  (reserved_reg)
);

bind bft_gc bft_hs_check #(
    .WIDTH(1)
) u_vic_req_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (vic_req_valid),
    .ready  (vic_req_ready),
    .payload(vic_req_prio)
);

bind bft_gc bft_hs_check #(
    .WIDTH(`BFT_SB_W)
) u_gce_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (gce_valid),
    .ready  (gce_ready),
    .payload(gce_sb)
);

bind bft_gc bft_hs_check #(
    .WIDTH(`BFT_SB_W)
) u_gcnt_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (gcnt_valid),
    .ready  (gcnt_ready),
    .payload(gcnt_sb)
);

bind bft_gc bft_hs_check #(
    .WIDTH(`BFT_SLOT_W + `BFT_GMI_W + `BFT_HANDLE_W + `BFT_PUA_W + 1)
) u_gsinit_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (gsinit_valid),
    .ready  (gsinit_ready),
    .payload({gsinit_slot, gsinit_gmi, gsinit_handle, gsinit_expect, gsinit_cold})
);

bind bft_gc bft_hs_check #(
    .WIDTH(`BFT_MOP_W + `BFT_GMI_W + `BFT_PUA_W + `BFT_PUA_W + `BFT_MCTX_W)
) u_gc_map_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (gc_map_valid),
    .ready  (gc_map_ready),
    .payload({gc_map_op, gc_map_gmi, gc_map_value, gc_map_expect, gc_map_ctx})
);

bind bft_gc bft_hs_check #(
    .WIDTH(`BFT_PUA_W + `BFT_OPID_W + `BFT_HANDLE_W + 1)
) u_gcr_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (gcr_valid),
    .ready  (gcr_ready),
    .payload({gcr_pua, gcr_opid, gcr_ref, gcr_kind})
);

bind bft_gc bft_hs_check #(
    .WIDTH(`BFT_DDR_ADDR_W + `BFT_DDR_LEN_W)
) u_gc_ar_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (m_ddr_ar_valid),
    .ready  (m_ddr_ar_ready),
    .payload({m_ddr_ar_addr, m_ddr_ar_len})
);
