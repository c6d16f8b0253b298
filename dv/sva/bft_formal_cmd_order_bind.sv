// Ordering checker of the host front end
`include "bft_cmd_in_defs.vh"
bind bft_cmd_in bft_formal_cmd_order_check u_formal_order_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .d_advance        (d_advance),
    .d_tag            (d_tag),
    .d_dup            (d_dup),
    .d_write          (d_write),
    .d_flush_ok       (d_flush_ok),
    .host_map_valid   (host_map_valid),
    .host_map_ready   (host_map_ready),
    .host_map_op      (host_map_op),
    .host_map_gmi     (host_map_gmi),
    .host_map_ctx     (host_map_ctx),
    .rq_head_tag      (rq_data[`BFT_CIN_Q_TAG]),
    .flush_done_valid (flush_done_valid),
    .flush_done_ready (flush_done_ready),
    .m_cpl_valid      (m_cpl_valid),
    .m_cpl_ready      (m_cpl_ready),
    .m_cpl_data       (m_cpl_data)
);
