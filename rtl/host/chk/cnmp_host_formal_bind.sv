// Binds the host checkers whose properties are also proved in the formal harnesses.
bind cnmp_host_mg_slots cnmp_host_mg_slots_formal_chk u_mg_slots_formal_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sp_mg_bag_start_valid(sp_mg_bag_start_valid),
    .sp_mg_bag_start      (sp_mg_bag_start),
    .wr_slots_free_valid  (wr_slots_free_valid),
    .wr_slots_free_slot   (wr_slots_free_slot),
    .ab_slots_free_valid  (ab_slots_free_valid),
    .ab_slots_free_slot   (ab_slots_free_slot),
    .slots_add_accept_s1  (slots_add_accept_s1),
    .slots_det_take_s1    (slots_det_take_s1),
    .in_slots_hdr_s1      (in_slots_hdr_s1)
);

bind cnmp_host_cp_poll cnmp_host_cp_poll_formal_chk u_cp_poll_formal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_q           (link_q),
    .target_q         (target_q),
    .seen_q           (seen_q),
    .sent_q           (sent_q),
    .poll_credit_valid(poll_credit_valid),
    .poll_credit_count(poll_credit_count)
);
