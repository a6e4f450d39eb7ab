// Binds the common library checkers.
bind cnmp_fifo_flop cnmp_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .out_count(out_count)
);

bind cnmp_fifo_ram cnmp_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .out_count(out_count)
);

bind cnmp_fifo_ram cnmp_fifo_ram_chk #(
    .DEPTH(DEPTH)
) u_fifo_ram_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ram_read        (ram_read),
    .ram_write       (ram_write),
    .bypass          (bypass),
    .ram_count_q     (ram_count_q),
    .buffer_count_q  (buffer_count_q),
    .ram_read_valid_q(ram_read_valid_q),
    .count_q         (count_q)
);

// A waiting requester sees every other requester served once.
bind cnmp_arb_rr cnmp_arb_chk #(
    .N       (N),
    .MAX_WAIT(N - 1)
) u_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_req       (in_req),
    .in_advance   (in_advance),
    .out_grant    (out_grant),
    .out_grant_idx(out_grant_idx),
    .out_valid    (out_valid)
);

// A waiting requester sees every other requester take at most one full turn.
bind cnmp_arb_wrr cnmp_arb_chk #(
    .N       (N),
    .MAX_WAIT((N - 1) * (2 ** WEIGHT_W - 1))
) u_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_req       (in_req),
    .in_advance   (in_advance),
    .out_grant    (out_grant),
    .out_grant_idx(out_grant_idx),
    .out_valid    (out_valid)
);

bind cnmp_ram_1rw cnmp_ram_chk #(
    .DEPTH(DEPTH)
) u_ram_chk (
    .clk          (clk),
    .in_read      (in_en && !in_we),
    .in_read_addr (in_addr),
    .in_write     (in_en && in_we),
    .in_write_addr(in_addr)
);

bind cnmp_ram_1r1w cnmp_ram_chk #(
    .DEPTH(DEPTH)
) u_ram_chk (
    .clk          (clk),
    .in_read      (in_re),
    .in_read_addr (in_raddr),
    .in_write     (in_we),
    .in_write_addr(in_waddr)
);
