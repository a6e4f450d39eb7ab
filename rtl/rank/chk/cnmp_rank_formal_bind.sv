// Binds the rank checkers whose properties are also proved in the formal harnesses.
bind cnmp_rank_sched cnmp_rank_sched_formal_chk u_sched_formal_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mbx_sched_ready      (tenant_ready),
    .sched_mbx_pick_valid (pick_valid),
    .sched_mbx_pick_tenant(pick_tenant),
    .pick_cost            (pick_cost),
    .ready_prev_q         (ready_prev_q),
    .deficit              (deficit)
);

bind cnmp_rank_mailbox cnmp_rank_mailbox_formal_chk u_mailbox_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_push        (wr_push),
    .wr_tenant      (wr_tenant),
    .wr_addr        (wr_addr),
    .wr_refused_room(is_instr && link_up && wr_form_ok && wr_slot_ok && !wr_discard && !wr_room),
    .base           (base),
    .limit          (limit),
    .count_q        (count_q),
    .head_ptr_q     (head_ptr_q),
    .pop            (pop),
    .flush          (flush)
);

bind cnmp_rank_rr_release cnmp_rank_rr_release_formal_chk u_rr_release_formal_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ag_rr_alloc_valid   (ag_rr_alloc_valid),
    .ag_rr_alloc_meta    (ag_rr_alloc_meta),
    .alloc_idx           (alloc_idx),
    .wr_rel_fill_valid   (wr_rel_fill_valid),
    .wr_rel_fill_idx     (wr_rel_fill_idx),
    .wr_rel_fill_uncorr  (wr_rel_fill_uncorr),
    .ds_rel_discard_valid(ds_rel_discard_valid),
    .ds_rel_discard_idx  (ds_rel_discard_idx),
    .pick_valid_q        (pick_valid_q),
    .pick_idx_q          (pick_idx_q),
    .out_burst           (out_burst)
);

bind cnmp_rank_dram_sched cnmp_rank_dram_sched_formal_chk u_dram_sched_formal_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .insert             (insert),
    .ag_ds_req          (ag_ds_req),
    .rank_dram_cmd_valid(rank_dram_cmd_valid),
    .rank_dram_cmd      (rank_dram_cmd),
    .rd_cand_sel_q      (rd_cand_sel_q),
    .entry_valid_q      (entry_valid_q)
);
