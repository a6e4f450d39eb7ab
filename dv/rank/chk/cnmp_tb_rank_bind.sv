bind cnmp_rank_top cnmp_tb_rank_port_chk u_tb_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_rank_pkt_wr_valid(ctl_rank_pkt_wr_valid),
    .ctl_rank_pkt_wr_hdr(ctl_rank_pkt_wr_hdr),
    .ctl_rank_pkt_rd_valid(ctl_rank_pkt_rd_valid),
    .ctl_rank_pkt_rd_req(ctl_rank_pkt_rd_req),
    .rank_ctl_pkt_rsp_valid(rank_ctl_pkt_rsp_valid),
    .rank_ctl_pkt_rsp_hdr(rank_ctl_pkt_rsp_hdr),
    .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload)
);

bind cnmp_rank_top cnmp_tb_rank_window_chk u_tb_window_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_rank_win_grant(ctl_rank_win_grant),
    .ctl_rank_win_close(ctl_rank_win_close),
    .rank_ctl_win_released(rank_ctl_win_released),
    .rank_dram_cmd_valid(rank_dram_cmd_valid),
    .rank_dram_cmd(rank_dram_cmd)
);

bind cnmp_rank_top cnmp_tb_rank_read_chk u_tb_read_chk (
    .clk(clk),
    .rank_dram_cmd_valid(rank_dram_cmd_valid),
    .rank_dram_cmd(rank_dram_cmd)
);
