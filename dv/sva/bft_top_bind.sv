// Port checker of the whole block
bind bft_top bft_top_check u_top_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_axi_rready(m_axi_rready),
    .m_axi_bready(m_axi_bready)
);
