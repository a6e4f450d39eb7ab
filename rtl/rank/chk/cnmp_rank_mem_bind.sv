// Binds the checkers of the rank memory path.
bind cnmp_rank_addr_gen cnmp_rank_addr_gen_chk u_addr_gen_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .mbx_ag_row_valid        (mbx_ag_row_valid),
    .mbx_ag_row              (mbx_ag_row),
    .ag_mbx_row_ready        (ag_mbx_row_ready),
    .rr_ag_free_valid        (rr_ag_free_valid),
    .rr_ag_free_idx          (rr_ag_free_idx),
    .ag_rr_alloc_valid       (ag_rr_alloc_valid),
    .ag_rr_alloc_meta        (ag_rr_alloc_meta),
    .ag_rd_slot_alloc_valid  (ag_rd_slot_alloc_valid),
    .ag_rd_slot_alloc_slot   (ag_rd_slot_alloc_slot),
    .ag_ds_req_valid         (ag_ds_req_valid),
    .ag_ds_req               (ag_ds_req),
    .ag_regs_bounds_err_valid(ag_regs_bounds_err_valid)
);

bind cnmp_rank_dram_sched cnmp_rank_dram_sched_chk u_dram_sched_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_cfg           (regs_cfg),
    .ag_ds_req_valid    (ag_ds_req_valid),
    .entry_valid_q      (entry_valid_q),
    .older_q            (older_q),
    .ds_sched_rq_free   (ds_sched_rq_free),
    .ds_rr_rd_valid     (ds_rr_rd_valid),
    .ds_rr_discard_valid(ds_rr_discard_valid),
    .rank_dram_cmd_valid(rank_dram_cmd_valid),
    .rank_dram_cmd      (rank_dram_cmd),
    .win_ds_open        (win_ds_open),
    .win_ds_act_allow   (win_ds_act_allow),
    .win_ds_prea_req    (win_ds_prea_req),
    .issue_rd           (issue_rd),
    .issue_act          (issue_act),
    .issue_pre          (issue_pre),
    .issue_prea         (issue_prea)
);

bind cnmp_rank_window cnmp_rank_window_chk u_window_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_cfg             (regs_cfg),
    .ctl_rank_win_grant   (ctl_rank_win_grant),
    .ctl_rank_win_close   (ctl_rank_win_close),
    .rank_ctl_win_released(rank_ctl_win_released),
    .win_ds_open          (win_ds_open),
    .win_ds_act_allow     (win_ds_act_allow),
    .win_ds_prea_req      (win_ds_prea_req),
    .ds_win_prea_ready    (ds_win_prea_ready),
    .ds_win_prea_issued   (ds_win_prea_issued)
);
