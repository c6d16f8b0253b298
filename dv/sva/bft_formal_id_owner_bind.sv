// Ownership checkers of the slot free lists and the free superblock pool
bind bft_wbuf_free bft_formal_slot_owner_check #(
    .BASE (BASE),
    .COUNT(COUNT),
    .PTR_W(PTR_W)
) u_formal_owner_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_id        (out_id),
    .free_valid    (free_valid),
    .free_id       (free_id),
    .fresh         (fresh_reg),
    .recycle_count (recycle_count_reg),
    .fetch_valid   (fetch_valid_reg),
    .prefetch_count(prefetch_count)
);

bind bft_sbt_pool bft_formal_pool_owner_check u_formal_owner_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .geom_blocks    (geom_blocks),
    .fmt_apply      (fmt_apply),
    .holding        (state_reg == P_TAKE),
    .sb             (got_sb),
    .pool           (below_reg | at_mean_reg | next_reg | above_reg),
    .classes_overlap(((below_reg | at_mean_reg) & (next_reg | above_reg)) != {SBS{1'b0}} ||
                     (below_reg & at_mean_reg) != {SBS{1'b0}} ||
                     (next_reg & above_reg) != {SBS{1'b0}}),
    .free_count     (free_count_reg),
    .got_valid      (got_valid),
    .got_sb         (got_sb),
    .retire         (erase_done && erase_retire),
    .ret_valid      (ret_valid),
    .ret_sb         (ret_sb),
    .ld_valid       (ld_valid),
    .ld_sb          (ld_sb),
    .ld_free        (ld_free)
);
