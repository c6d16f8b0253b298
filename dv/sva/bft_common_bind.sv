// Checkers for the shared building blocks
bind bft_fifo bft_fifo_check #(
    .DEPTH  (DEPTH),
    .COUNT_W(ADDR_W + 1)
) u_fifo_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .count  (count)
);

bind bft_skid bft_hs_check #(
    .WIDTH(WIDTH)
) u_skid_out_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (m_valid),
    .ready  (m_ready),
    .payload(m_data)
);
