// Replay engine checker
bind bft_mapc_mshr bft_mapc_replay_check u_replay_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (valid_reg),
    .mode     (mode_reg),
    .count    (count_reg),
    .eng_valid(eng_valid_reg),
    .eng_idx  (eng_idx_reg)
);
