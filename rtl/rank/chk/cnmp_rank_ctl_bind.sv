// Binds the mailbox, decoder, scheduler and slot table checkers.
bind cnmp_rank_mailbox cnmp_rank_mailbox_chk u_mailbox_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_tenant_cfg      (regs_tenant_cfg),
    .count_q              (count_q),
    .head_ptr_q           (head_ptr_q),
    .head_next_ptr        (head_next_ptr),
    .head_entry_q         (head_entry_q),
    .next_entry_q         (next_entry_q),
    .entry_q              (entry_q),
    .push                 (push),
    .pick_pop             (pick_pop),
    .discard_pop          (discard_pop),
    .flush                (flush),
    .wr_accept            (wr_accept),
    .wr_drop              (wr_drop),
    .mbx_sched_ready      (mbx_sched_ready),
    .mbx_sched_room       (mbx_sched_room),
    .sched_mbx_pick_valid (sched_mbx_pick_valid),
    .sched_mbx_pick_tenant(sched_mbx_pick_tenant),
    .read_valid_q         (u_decoder.read_valid_q),
    .row_fifo_in_ready    (u_decoder.row_fifo_in_ready),
    .mbx_ag_row_valid     (mbx_ag_row_valid),
    .ag_mbx_row_ready     (ag_mbx_row_ready),
    .mbx_ag_row           (mbx_ag_row)
);

bind cnmp_rank_sched cnmp_rank_sched_chk u_sched_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mbx_sched_ready      (mbx_sched_ready),
    .mbx_sched_room       (mbx_sched_room),
    .sched_mbx_pick_valid (sched_mbx_pick_valid),
    .sched_mbx_pick_tenant(sched_mbx_pick_tenant),
    .pick_cur             (pick_cur),
    .pick_nxt             (pick_nxt),
    .pick_first           (pick_first),
    .pick_cost            (pick_cost),
    .rq_free_q            (rq_free_q),
    .rb_free_q            (rb_free_q),
    .deficit_q            (deficit_q)
);

bind cnmp_rank_slots cnmp_rank_slots_chk u_slots_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_tenant_cfg      (regs_tenant_cfg),
    .state_q              (state_q),
    .open_count_q         (open_count_q),
    .mbx_slots_open_valid (mbx_slots_open_valid),
    .mbx_slots_open_slot  (mbx_slots_open_slot),
    .mbx_slots_open_tenant(mbx_slots_open_state.tenant),
    .res_slots_free_valid (res_slots_free_valid),
    .res_slots_free_slot  (res_slots_free_slot),
    .slots_res_free       (slots_res_free)
);

bind cnmp_rank_decoder cnmp_rank_decoder_chk u_decoder_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mbx_dec_nonempty     (mbx_dec_nonempty),
    .mbx_dec_head         (mbx_dec_head),
    .slots_state          (slots_state),
    .ring_used_q          (ring_used_q),
    .marker_sent_q        (marker_sent_q),
    .marker_due_valid     (marker_due_valid),
    .marker_due_slot      (marker_due_slot),
    .marker_slot_q        (marker_slot_q),
    .pick_marker          (pick_marker),
    .marker_ready_q       (marker_ready_q),
    .head_aborted         (head_aborted),
    .mbx_sched_ready      (mbx_sched_ready),
    .sched_mbx_pick_valid (sched_mbx_pick_valid),
    .sched_mbx_pick_tenant(sched_mbx_pick_tenant),
    .sched_mbx_cand_tenant(sched_mbx_cand_tenant),
    .sched_mbx_pick_cand  (sched_mbx_pick_cand)
);
