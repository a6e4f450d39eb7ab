// Binds the channel port checker.
bind cnmp_host_chan_port cnmp_host_chan_port_chk #(
    .CHANNEL(CHANNEL)
) u_chan_port_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_ctl_req_valid   (host_ctl_req_valid),
    .ctl_host_req_ready   (ctl_host_req_ready),
    .host_ctl_req         (host_ctl_req),
    .ctl_host_rsp_valid   (ctl_host_rsp_valid),
    .ctl_host_rsp         (ctl_host_rsp),
    .cp_mg_chunk_valid    (cp_mg_chunk_valid),
    .mg_cp_chunk_ready    (mg_cp_chunk_ready),
    .cp_mg_chunk          (cp_mg_chunk),
    .cp_mg_timeout_valid  (cp_mg_timeout_valid),
    .mg_cp_timeout_ready  (mg_cp_timeout_ready),
    .cp_mg_timeout        (cp_mg_timeout),
    .mg_cp_abort_valid    (mg_cp_abort_valid),
    .mg_cp_abort          (mg_cp_abort),
    .queue_pop            (queue_deliver),
    .queue_out_entry      (queue_out_entry),
    .pack_open_q          (pack_open_q),
    .link_up              (poll_link_up_q),
    .drain                (poll_drain),
    .read_inflight_q      (read_inflight_q),
    .read_place_q         (read_place_q),
    .read_overflow        (read_overflow),
    .read_lost            (read_lost),
    .abort_pend_q         (abort_pend_q),
    .term_grant           (term_grant),
    .mg_cp_term_grant_slot(mg_cp_term_grant_slot),
    .cp_mg_terms          (cp_mg_terms)
);
