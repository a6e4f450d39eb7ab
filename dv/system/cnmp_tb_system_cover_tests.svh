  // RING SPACE
  // Waits until the design has fetched enough of a tenant's ring for one more descriptor.
  task automatic wait_ring_room(int unsigned tenant, int unsigned limit);
    logic [31:0] head;
    longint unsigned start = cycle;
    phase = $sformatf("room in the submission ring of tenant %0d", tenant);
    do begin
      reg_read(CNMP_SQ_HEAD(tenant), head);
      if (sq_tail[tenant] - head < (32'd1 << sq_log2[tenant])) return;
      repeat (16) @(posedge clk);
    end while (cycle - start < limit);
    tb_fail($sformatf("tenant %0d: SQ_HEAD %0d with SQ_TAIL %0d after %0d cycles, ring of %0d", tenant, head,
                      sq_tail[tenant], limit, 32'd1 << sq_log2[tenant]));
  endtask

  // Submission rings of 4 and 2 descriptors, each posted about six times over. Software writes
  // an entry again only once SQ_HEAD shows it fetched.
  task automatic test_sys_ring_wrap();
    int unsigned dests[$] = '{0, 1};
    int unsigned ring_log2[2] = '{2, 1};
    int unsigned tag = 16'h3900;
    watchdog_cycles = 400000;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < 2; t++) begin
      setup_tenant(t, t + 1);
      reg_write(CNMP_SQ_LOG2(t), ring_log2[t]);
      sq_log2[t] = ring_log2[t];
      add_table(48 + t, t, FORMATS[t+1], 32, dests, 64);
    end
    for (int n = 0; n < 12; n++)
      for (int t = 0; t < 2; t++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        wait_ring_room(t, 40000);
        random_bags(3, 6, 128, lengths, indices, 0);
        queue_desc(t, build_desc(op_e'(n % 3), FORMATS[t+1], n % 4 == 3, 48 + t, 32, 16'(tag++), lengths,
                                 indices));
        ring(t);
      end
    for (int t = 0; t < 2; t++) finish_tenant(t, 300000);
    expect_idle(4000);
  endtask

  // The host's rank quota of tenant 0 is 4 and the ranks' own is 1, so a rank drops the first
  // packet of a bag past its quota, and every later packet of that bag, as protocol errors.
  // Those bags time out. Cause 11 is counted in the rank's ERR_PROTOCOL and is never logged at
  // the host, and tenant 1 is not affected.
  task automatic test_sys_err_protocol();
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h3A00;
    int unsigned aborted;
    int unsigned dropped = 0;
    logic [31:0] value;
    watchdog_cycles = 500000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0, 1, 4, 8, 64, 64);
    setup_tenant(1, 2, 4, 8, 64, 64);

    // Rank quota set while tenant 0 is disabled and idle
    reg_write(CNMP_TCFG(0), CNMP_TCFG_WEIGHT(1));
    foreach (populated[i])
      rank_reg_write(populated[i], CNMP_RANK_TENANT_CFG(0), CNMP_RANK_TENANT_CFG_VALUE(1, 1, 0, 8));
    reg_write(CNMP_TCFG(0), CNMP_TCFG_ENABLE | CNMP_TCFG_WEIGHT(1));
    reg_write(CNMP_TIMEOUT, 4000);
    add_table(50, 0, FMT_BF16, 64, dests, 64);
    add_table(51, 1, FMT_FP32, 32, dests, 64);
    for (int d = 0; d < 2; d++)
      for (int t = 0; t < 2; t++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        random_bags(8, 10, 128, lengths, indices);
        queue_desc(t, build_desc(d ? OP_SUM : OP_WSUM, t ? FMT_FP32 : FMT_BF16, 0, 50 + t, t ? 32 : 64, 16'(tag++),
                                 lengths, indices));
      end
    for (int t = 0; t < 2; t++) ring(t);
    settle_tenant(0, 400000, 24'h3, 16'(1 << CAUSE_TIMEOUT), CAUSE_TIMEOUT, aborted);
    finish_tenant(0, 1000);
    finish_tenant(1, 300000);
    expect_idle(4000);
    reg_write(CNMP_TIMEOUT, 0);

    phase = "protocol error counts";
    foreach (populated[i]) begin
      rank_reg_value(populated[i], 16'h020C, value);
      dropped += value;
      rank_reg_value(populated[i], 16'h021C, value);
      if (value != 0) tb_fail($sformatf("rank %0d: ERR_PROTOCOL of tenant 1 is %0d", populated[i], value));
    end
    tb_measure_int("sys_err_protocol_dropped", dropped);
    tb_measure_int("sys_err_protocol_bags_timed_out", aborted);
    if (dropped == 0) tb_fail("no packet of tenant 0 was dropped at a rank");
    if (aborted == 0) tb_fail("no bag of tenant 0 timed out after its packets were dropped");

    phase = "error logs";
    reg_read(CNMP_ERR_CAUSES(0), value);
    if (value[CAUSE_PROTOCOL]) tb_fail($sformatf("tenant 0 ERR_CAUSES %h holds cause 11", value));
    if (value != 32'(1 << CAUSE_TIMEOUT)) tb_fail($sformatf("tenant 0 ERR_CAUSES %h, expected timeout only", value));
    reg_expect(CNMP_ERR_COUNT(0), aborted, "ERR_COUNT of tenant 0");
    reg_expect(CNMP_ERR_COUNT(1), 0, "ERR_COUNT of tenant 1");
    reg_expect(CNMP_ERR_CAUSES(1), 0, "ERR_CAUSES of tenant 1");
  endtask

  // One-chunk bags stream while TIMEOUT steps through the range of their round trip, so that
  // some timeouts run out as the bag's last chunk reaches the merge. Each such bag must be
  // written or aborted and counted once, and only aborted bags may be logged.
  task automatic test_sys_abort_last_chunk();
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h3C00;
    int unsigned aborted;
    int unsigned bags = 0;
    int unsigned step = 0;
    logic [31:0] value;
    bit posted;
    longint unsigned start;
    watchdog_cycles = 400000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0, 1, 8, 8, 64, 64);
    add_table(52, 0, FMT_FP32, 16, dests, 64);
    for (int d = 0; d < 24; d++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      random_bags(24, 3, 128, lengths, indices);
      queue_desc(0, build_desc(op_e'(d % 3), FMT_FP32, 0, 52, 16, 16'(tag++), lengths, indices));
      bags += lengths.size();
    end
    ring(0);

    phase = "timeout sweep";
    start = cycle;
    do begin
      reg_write(CNMP_TIMEOUT, 24 + 3 * (step % 80));
      step++;
      repeat (96) @(posedge clk);
      posted = 1;
      foreach (model.expected[0][i])
        if (model.mem.read_line(model.expected[0][i].cpl_addr)[CPL_W-1] !== model.expected[0][i].cpl_phase)
          posted = 0;
    end while (!posted && cycle - start < 300000);
    settle_tenant(0, 4000, 24'h3, 16'(1 << CAUSE_TIMEOUT), CAUSE_TIMEOUT, aborted);
    reg_write(CNMP_TIMEOUT, 0);
    finish_tenant(0, 1000);
    expect_idle(4000);
    tb_measure_int("sys_abort_last_chunk_timeout_steps", step);
    tb_measure_int("sys_abort_last_chunk_bags_aborted", aborted);
    tb_measure_int("sys_abort_last_chunk_bags_written", bags - aborted);
    if (aborted == 0 || aborted == bags)
      tb_fail($sformatf("%0d of %0d bags aborted, the sweep must leave some of each", aborted, bags));

    phase = "error logs";
    reg_expect(CNMP_ERR_COUNT(0), aborted, "ERR_COUNT of tenant 0");
    reg_read(CNMP_ERR_CAUSES(0), value);
    if (value != 32'(1 << CAUSE_TIMEOUT)) tb_fail($sformatf("tenant 0 ERR_CAUSES %h, expected timeout only", value));
  endtask

  // TEST PROCESSES
  `CNMP_SYS_TEST("sys_ring_wrap", test_sys_ring_wrap())
  `CNMP_SYS_TEST("sys_err_protocol", test_sys_err_protocol())
  `CNMP_SYS_TEST("sys_abort_last_chunk", test_sys_abort_last_chunk())
