// Die queue pick checker
bind bft_sched_dieq bft_sched_pick_check u_pick_check (
    .clk   (clk),
    .rst_n (rst_n),
    .pick  (pick),
    .dec_ok(dec_ok)
);
