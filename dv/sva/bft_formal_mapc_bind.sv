// Compare-and-swap checker of the map cache data path
bind bft_mapc_data bft_formal_mapc_check u_formal_mapc_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .p_valid   (p_valid),
    .p_ready   (p_ready),
    .p_kind    (p_kind),
    .p_src     (p_src),
    .p_arow    (p_arow),
    .p_opb     (p_opb),
    .p_res     (p_res),
    .la_grant  (la_grant),
    .la_arow   (la_arow),
    .mres_valid(mres_valid),
    .mres_op   (mres_op),
    .mres_old  (mres_old),
    .mres_new  (mres_new),
    .mres_ok   (mres_ok),
    .mres_ctx  (mres_ctx),
    .mres_row  (mres_row)
);
