// Victim selection progress checker of the superblock table
bind bft_sbt bft_formal_victim_bound_check u_formal_victim_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .vic_req_valid(vic_req_valid),
    .vic_req_ready(vic_req_ready),
    .vic_req_prio (vic_req_prio),
    .vic_req_named(vic_req_named),
    .vic_rsp_valid(vic_rsp_valid),
    .index_idle   (vix_idle),
    .table_busy   (table_busy),
    .table_issue  (op_valid),
    .closes_queued(closes_queued),
    .close_push   (close_valid && counts_open)
);
