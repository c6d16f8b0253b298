// Checkers of the map cache and the DDR arbiter
bind bft_mapc bft_mapc_check u_mapc_check (
    .clk(clk),
    .rst_n(rst_n),
    .client_valid(client_valid),
    .client_ready({
      csr_map_ready, gc_map_ready, jrnl_map_ready, trim_map_ready, wbuf_map_ready, host_map_ready
    }),
    .host_payload(client_opb[0]),
    .wbuf_payload(client_opb[1]),
    .trim_payload(client_opb[2]),
    .jrnl_payload(client_opb[3]),
    .gc_payload(client_opb[4]),
    .csr_payload(client_opb[5]),
    .mres_valid(u_data.s5_valid_reg),
    .mres_ready(all_mres_ready),
    .mres_payload({
      mres_client,
      mres_op,
      mres_gmi,
      mres_old,
      mres_new,
      mres_ok,
      mres_ctx,
      mres_row,
      mres_row_mask,
      mres_last
    }),
    .ar_valid(m_ddr_ar_valid),
    .ar_ready(m_ddr_ar_ready),
    .ar_payload({m_ddr_ar_addr, m_ddr_ar_len}),
    .aw_valid(m_ddr_aw_valid),
    .aw_ready(m_ddr_aw_ready),
    .aw_payload({m_ddr_aw_addr, m_ddr_aw_len}),
    .w_valid(m_ddr_w_valid),
    .w_ready(m_ddr_w_ready),
    .w_payload({m_ddr_w_data, m_ddr_w_strb, m_ddr_w_last}),
    .mapc_fatal(mapc_fatal)
);

bind bft_mapc_mshr bft_mapc_mshr_check u_mshr_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (valid_reg),
    .seg          (seg_reg),
    .count        (count_reg),
    .hold         (hold_reg),
    .cmd_alloc    (cmd_alloc),
    .free_idx     (free_idx),
    .free_ok      (free_ok_reg),
    .cmd_append   (cmd_append),
    .append_idx   (append_idx),
    .pool_idx     (pool_idx),
    .consume      (consume),
    .verdict_idx  (verdict_idx),
    .consume_entry(consume_entry),
    .free_valid   (free_valid),
    .free_pick    (free_pick),
    .pool_free    (pool_free_reg),
    .pool_count   (pool_count_reg),
    .free_count   (free_count_reg)
);

bind bft_ddr_arb bft_ddr_arb_check u_ddr_arb_check (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .ar_payload({m_axi_arid, m_axi_araddr, m_axi_arlen}),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .aw_payload({m_axi_awid, m_axi_awaddr, m_axi_awlen}),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .w_payload({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
    .wlast(m_axi_wlast),
    .grant(aw_open && aw_any),
    .grant_len (aw_pick == 2'd0 ? s0_aw_len : aw_pick == 2'd1 ? s1_aw_len :
                aw_pick == 2'd2 ? s2_aw_len : s3_aw_len),
    .awid(m_axi_awid),
    .arid(m_axi_arid)
);

bind bft_mapc_data bft_mapc_line_check u_line_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .s3_bank    (s3_bank),
    .s3_rd_array(s3_rd_array),
    .drain_valid(drain_valid),
    .drain_bank (drain_addr[2:0]),
    .lw_grant   (lw_grant),
    .lw_bank    (lw_bank),
    .lw_busy    (lw_busy),
    .la_grant   (la_grant),
    .la_bank    (la_bank),
    .la_busy    (la_busy),
    .lf_grant   (lf_grant),
    .lf_bank    (lf_row[1:0]),
    .mb_we      (mb_we),
    .mb_bank    (mb_bank)
);

bind bft_mapc bft_mapc_pass_check u_pass_check (
    .clk     (clk),
    .rst_n   (rst_n),
    .pe_valid(pe_valid_reg),
    .pe_arow (pe_arow_reg),
    .p_valid (p_valid),
    .p_ready (p_ready),
    .d_valid (d_valid),
    .d_ready (d_ready),
    .lw_grant(lw_grant),
    .lw_arow (lw_arow),
    .la_grant(la_grant),
    .la_arow (la_arow)
);
