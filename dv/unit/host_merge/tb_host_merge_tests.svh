  // SCENARIO HELPERS
  const op_e AllOps[3] = '{OP_SUM, OP_WSUM, OP_MEAN};

  function automatic void expect_abort(mg_bag b, cause_e cause, int dest);
    /* verilator no_inline_task */
    b.want_written = 1'b0;
    b.abort_causes[cause] = 1'b1;
    b.want_dest = dest;
  endfunction

  function automatic int pick_source(mg_bag b);
    /* verilator no_inline_task */
    int d;
    do d = $urandom_range(NUM_DEST - 1, 0); while (!b.force_sources[d]);
    return d;
  endfunction

  function automatic logic [NUM_DEST-1:0] random_sources(int count);
    /* verilator no_inline_task */
    logic [NUM_DEST-1:0] srcs = '0;
    while ($countones(srcs) < count) srcs[$urandom_range(NUM_DEST - 1, 0)] = 1'b1;
    return srcs;
  endfunction

  function automatic void set_out_ptr(mg_desc dd, longint unsigned ptr);
    /* verilator no_inline_task */
    dd.out_ptr = ptr;
    foreach (dd.bags[j]) dd.bags[j].out_addr = ptr + 4 * longint'(j) * longint'(dd.dim);
  endfunction

  task automatic wait_cycles_of(int count);
    run_until(cycle + longint'(count));
  endtask

  // Default and deterministic bags of every op and several dims, one and two sources
  // (bit-exact) and more (within the bound), empty bags among them.
  task automatic run_basic();
    int dims[5] = '{16, 48, 128, 208, 256};
    do_reset();
    for (int det = 0; det < 2; det++) begin
      foreach (AllOps[o]) begin
        foreach (dims[k]) begin
          int t = det * 8 + o * 2 + k % 2;
          mg_desc dd = add_desc(t, AllOps[o], det[0], dims[k], 5);
          foreach (dd.bags[j]) begin
            mg_bag b = dd.bags[j];
            b.want_sources = j == 4 && k % 2 == 0 ? 0 : j < 2 ? j + 1 : $urandom_range(8, 3);
            b.max_terms = det ? 12 : 5;
            b.special_pml = k == 2 ? 4 : 0;
          end
        end
      end
    end
    run_until_done(400000);
  endtask

  // One bag's chunks from up to 24 sources, in any order over the ports.
  task automatic run_sources();
    int counts[6] = '{24, 24, 12, 23, 17, 2};
    int dims[6] = '{256, 16, 64, 128, 32, 256};
    src_delay_max = 120;
    port_offer_pct = 60;
    merge_quota[2] = 8;
    do_reset();
    foreach (counts[k]) begin
      mg_desc dd = add_desc(2, AllOps[k % 3], 1'b0, dims[k], 4);
      foreach (dd.bags[j]) begin
        dd.bags[j].force_sources = counts[k] == 24 ? '1 : random_sources(counts[k]);
        dd.bags[j].max_terms = 3;
      end
    end
    begin
      mg_desc dd = add_desc(3, OP_SUM, 1'b1, 64, 3);
      foreach (dd.bags[j]) begin
        dd.bags[j].force_sources = '1;
        dd.bags[j].min_terms = 24;
        dd.bags[j].max_terms = 40;
      end
    end
    run_until_done(400000);
  endtask

  // Stale chunks after slot reuse: every other slot is held, so the quota-1 tenant reuses one
  // slot and its generation wraps. Older generations, another tenant's tags, a source outside
  // the set, a stale timeout report and a chunk ahead of the bag end are each dropped.
  task automatic run_stale();
    mg_desc hold;
    int reuse_slot;
    merge_quota[1] = 255;
    merge_quota[0] = 1;
    do_reset();
    hold = add_desc(1, OP_SUM, 1'b0, 16, 255);
    foreach (hold.bags[j]) begin
      hold.bags[j].want_sources = 1;
      hold.bags[j].hold_streams = 1'b1;
    end
    while (!(sp_taken[1] == 255 && sp_open[1] == null)) wait_cycles_of(1);
    wait_cycles_of(20);

    for (int k = 0; k < 3; k++) begin
      mg_desc dd = add_desc(0, k == 1 ? OP_MEAN : OP_SUM, 1'b0, 32, 14);
      foreach (dd.bags[j]) begin
        mg_bag b = dd.bags[j];
        b.want_sources = 2;
        b.stale_before = 1'b1;
        b.early_chunk = j % 4 == 1;
        if (j % 5 == 3) begin
          b.timeout_source = -2;  // chosen once the sources are known
        end
      end
    end
    // timeout sources need the bag's sources, so they are set as each bag starts
    while (sp_desc_ptr[0] < prog[0].size() || sp_open[0] != null) begin
      mg_bag b = sp_open[0];
      if (b != null && b.timeout_source == -2) begin
        for (int d = 0; d < NUM_DEST; d++) if (b.sources[d]) b.timeout_source = d;
        b.timeout_cause = CAUSE_TIMEOUT;
        expect_abort(b, CAUSE_TIMEOUT, b.timeout_source);
      end
      if (b != null && b.number % 3 == 0 && b.timeout_source < 0 && !b.ended)
        for (int d = 0; d < NUM_DEST; d++) if (b.sources[d]) begin
          queue_timeout(b, d, cycle + 2, 1'b1);
          break;
        end
      wait_cycles_of(1);
    end
    reuse_slot = prog[0][0].bags[0].slot;
    foreach (prog[0][i]) foreach (prog[0][i].bags[j])
      if (prog[0][i].bags[j].slot != reuse_slot)
        fail($sformatf("quota-1 tenant moved from slot %0d to %0d", reuse_slot, prog[0][i].bags[j].slot));
    $display("stale: slot %0d reused by %0d bags, last generation %0d", reuse_slot, prog[0].size() * 14, last_gen[reuse_slot]);
    foreach (hold.bags[j]) release_streams(hold.bags[j]);
    run_until_done(400000);
  endtask

  // A repeated chunk is dropped and counted, in default mode (first and last chunk of a
  // source, the last after the source is complete) and for a deterministic term, and a
  // partial sent again after its bag was written is dropped too.
  task automatic run_repeat();
    mg_desc a;
    mg_desc c;
    mg_desc d1;
    do_reset();
    a = add_desc(3, OP_SUM, 1'b0, 64, 10);
    foreach (a.bags[j]) begin
      a.bags[j].want_sources = 2;
      a.bags[j].repeat_chunks = 1'b1;
    end
    c = add_desc(3, OP_WSUM, 1'b0, 16, 6);
    foreach (c.bags[j]) begin
      c.bags[j].want_sources = 1;
      c.bags[j].repeat_chunks = 1'b1;
    end
    d1 = add_desc(5, OP_MEAN, 1'b1, 32, 6);
    foreach (d1.bags[j]) begin
      d1.bags[j].want_sources = 3;
      d1.bags[j].max_terms = 8;
      d1.bags[j].repeat_chunks = 1'b1;
    end
    run_until_done(400000);

    // the same partials again, after their slots were freed
    for (int j = 0; j < 4; j++) begin
      mg_bag b = a.bags[j];
      for (int d = 0; d < NUM_DEST; d++) if (b.sources[d]) begin
        mg_stream s = new;
        s.bag = b;
        s.source = d;
        s.ready_at = cycle + 1;
        for (int k = 0; k < b.dim / CHUNK_FP32; k++) begin
          port_chunk_t pc;
          pc.chunk = chunk_of(b, d, k, 1'b0, 0, b.partial[d]);
          pc.stale = 1'b1;
          s.chunks.push_back(pc);
        end
        push_stream(s);
      end
    end
    c = add_desc(3, OP_SUM, 1'b0, 64, 6);
    foreach (c.bags[j]) c.bags[j].want_sources = 2;
    run_until_done(400000);
  endtask

  // Flagged chunks and timeout reports abort only their bag.
  task automatic run_flagged();
    cause_e flags[4] = '{CAUSE_BOUNDS, CAUSE_ECC, CAUSE_OWNER, CAUSE_ABORT};
    mg_desc dd;
    mg_desc dt;
    ack_delay_max = 60;
    do_reset();
    dd = add_desc(6, OP_SUM, 1'b0, 64, 12);
    foreach (dd.bags[j]) dd.bags[j].force_sources = random_sources($urandom_range(6, 3));
    for (int j = 1; j < 12; j += 3) begin
      mg_bag b = dd.bags[j];
      b.flag_source = pick_source(b);
      b.flag_chunk = j % 4;
      b.flag_cause = flags[(j / 3) % 4];
      expect_abort(b, b.flag_cause, b.flag_source);
    end
    dd.bags[2].timeout_source = pick_source(dd.bags[2]);
    dd.bags[2].timeout_cause = CAUSE_TIMEOUT;
    expect_abort(dd.bags[2], CAUSE_TIMEOUT, dd.bags[2].timeout_source);
    dd.bags[9].timeout_source = pick_source(dd.bags[9]);
    dd.bags[9].timeout_cause = CAUSE_LINK;
    expect_abort(dd.bags[9], CAUSE_LINK, dd.bags[9].timeout_source);

    // deterministic: a flagged last term after the bag end, and a timeout
    dt = add_desc(7, OP_SUM, 1'b1, 32, 4);
    foreach (dt.bags[j]) begin
      dt.bags[j].force_sources = random_sources(3);
      dt.bags[j].min_terms = 6;
      dt.bags[j].max_terms = 6;
    end
    dt.bags[1].flag_term = 5;
    dt.bags[1].flag_chunk = 1;
    dt.bags[1].flag_cause = CAUSE_ECC;
    expect_abort(dt.bags[1], CAUSE_ECC, -1);
    dt.bags[2].timeout_source = pick_source(dt.bags[2]);
    dt.bags[2].timeout_cause = CAUSE_TIMEOUT;
    dt.bags[2].timeout_after_terms = 2;
    expect_abort(dt.bags[2], CAUSE_TIMEOUT, dt.bags[2].timeout_source);

    // a neighbour tenant that must not notice
    dd = add_desc(8, OP_MEAN, 1'b0, 128, 10);
    foreach (dd.bags[j]) dd.bags[j].want_sources = $urandom_range(5, 1);
    run_until_done(400000);
  endtask

  // The splitter ends open bags with an abort, in default and deterministic mode, and answers
  // the merge's stop request for a deterministic bag with a flagged term.
  task automatic run_stop();
    mg_desc dd;
    mg_desc refused;
    do_reset();
    dd = add_desc(4, OP_SUM, 1'b0, 48, 5);
    foreach (dd.bags[j]) dd.bags[j].want_sources = 3;
    dd.bags[1].split_abort = 1'b1;
    dd.bags[1].split_cause = CAUSE_OFFSETS;
    expect_abort(dd.bags[1], CAUSE_OFFSETS, -1);
    dd.bags[2].split_abort = 1'b1;
    dd.bags[2].split_cause = CAUSE_LINK;
    dd.bags[2].force_sources = 24'h00_0C03;
    dd.bags[2].split_dest = 10;
    expect_abort(dd.bags[2], CAUSE_LINK, 10);
    dd.bags[3].split_abort = 1'b1;
    dd.bags[3].want_sources = 0;
    dd.bags[3].split_cause = CAUSE_BAG_LEN;
    expect_abort(dd.bags[3], CAUSE_BAG_LEN, -1);
    refused = add_desc(4, OP_SUM, 1'b0, 48, 3);
    refused.refused = 1'b1;

    // deterministic: an abort-marked end in the middle of the trace on an AXI read error
    dd = add_desc(5, OP_WSUM, 1'b1, 64, 5);
    foreach (dd.bags[j]) begin
      dd.bags[j].want_sources = 4;
      dd.bags[j].min_terms = 10;
      dd.bags[j].max_terms = 20;
    end
    dd.axi_rd = 1'b1;
    dd.stop_after = 3;
    dd.bags[2].min_terms = 40;
    dd.bags[2].max_terms = 40;
    dd.bags[2].trace_period = 4;
    dd.bags[2].split_abort = 1'b1;
    dd.bags[2].split_cause = CAUSE_AXI_RD;
    dd.bags[2].split_after_trace = 9;
    expect_abort(dd.bags[2], CAUSE_AXI_RD, -1);

    // deterministic: a flagged term while the bag is open, so the merge asks for a stop. The
    // tenant has no other bags, so its terms are granted while the trace is still written.
    dd = add_desc(7, OP_SUM, 1'b1, 32, 3);
    foreach (dd.bags[j]) begin
      dd.bags[j].want_sources = 5;
      dd.bags[j].max_terms = 12;
    end
    dd.bags[0].max_terms = 5;
    dd.bags[1].min_terms = 150;
    dd.bags[1].max_terms = 150;
    dd.bags[1].trace_period = 6;
    dd.bags[1].flag_term = 3;
    dd.bags[1].flag_chunk = 0;
    dd.bags[1].flag_cause = CAUSE_BOUNDS;
    expect_abort(dd.bags[1], CAUSE_BOUNDS, -1);
    run_until_done(400000);
    if (stops_seen != 1) fail($sformatf("%0d stop requests, expected 1", stops_seen));
  endtask

  // AXI write errors on a vector (single burst, either burst of a split one) and on a
  // completion entry.
  task automatic run_axi_err();
    mg_desc dd;
    aw_ready_pct = 50;
    w_ready_pct = 50;
    do_reset();
    dd = add_desc(2, OP_SUM, 1'b0, 256, 6);
    set_out_ptr(dd, out_next + 4096 - 512);
    out_next = (dd.out_ptr + 4 * 256 * 6 + 4095) & ~64'hFFF;
    foreach (dd.bags[j]) dd.bags[j].want_sources = 2;
    dd.bags[0].bresp_burst = 0;
    expect_abort(dd.bags[0], CAUSE_AXI_WR, -1);
    dd.bags[3].bresp_burst = 0;
    expect_abort(dd.bags[3], CAUSE_AXI_WR, -1);
    dd.bags[4].bresp_burst = 1;
    expect_abort(dd.bags[4], CAUSE_AXI_WR, -1);
    dd = add_desc(2, OP_MEAN, 1'b0, 64, 3);
    foreach (dd.bags[j]) dd.bags[j].want_sources = 3;
    dd = add_desc(2, OP_SUM, 1'b0, 16, 2);
    foreach (dd.bags[j]) dd.bags[j].want_sources = 1;
    cpl_err_number[2] = 1;

    dd = add_desc(3, OP_SUM, 1'b1, 32, 3);
    foreach (dd.bags[j]) dd.bags[j].want_sources = 2;
    dd.bags[1].bresp_burst = 0;
    expect_abort(dd.bags[1], CAUSE_AXI_WR, -1);
    run_until_done(400000);
  endtask

  // Teardown of a tenant with bags collecting, one bag open and a completion waiting on a
  // full ring, next to a tenant that runs on.
  task automatic run_teardown();
    mg_desc d0;
    mg_desc d1;
    mg_desc d2;
    mg_desc other;
    mg_desc again;
    longint torn_at;
    cq_log2[4] = 0;
    cq_consume_delay[4] = 1;
    cq_consumer_on[4] = 1'b0;
    do_reset();
    d0 = add_desc(4, OP_SUM, 1'b0, 32, 2);
    foreach (d0.bags[j]) d0.bags[j].want_sources = 2;
    d1 = add_desc(4, OP_SUM, 1'b0, 64, 3);
    foreach (d1.bags[j]) d1.bags[j].want_sources = 3;
    d2 = add_desc(4, OP_MEAN, 1'b1, 32, 6);
    foreach (d2.bags[j]) begin
      d2.bags[j].want_sources = 3;
      d2.bags[j].max_terms = 8;
      d2.bags[j].hold_streams = j < 3;
    end
    d2.bags[3].min_terms = 300;
    d2.bags[3].max_terms = 300;
    d2.bags[3].trace_period = 8;
    other = add_desc(6, OP_WSUM, 1'b0, 128, 40);
    foreach (other.bags[j]) other.bags[j].want_sources = $urandom_range(6, 1);

    while (!(d2.dispatched == 4 && d2.bags[3].trace_written > 40)) wait_cycles_of(1);
    torn_at = cycle;
    sp_teardown[4] = 1'b1;
    allow_buffered_drops(4);
    regs_tenant_cfg[4].teardown = 1'b1;
    while (prog[4].size() > sp_desc_ptr[4] + 1) void'(prog[4].pop_back());
    foreach (bags_all[i]) begin
      mg_bag b = bags_all[i];
      if (b.tenant != 4 || !b.started || b.resolved) continue;
      b.abort_causes[CAUSE_TEARDOWN] = 1'b1;
      if (b.trigger < 0) b.trigger = cycle;
      if (b.hold_streams || !b.ended) b.want_written = 1'b0;
    end
    wait_cycles_of(3000);
    if (mg_regs_tenant_idle[4]) fail("torn-down tenant idle while its completions wait on a full ring");
    if (cq_b[4] != 1) fail($sformatf("tenant 4 posted %0d entries into a ring of one", cq_b[4]));
    cq_consumer_on[4] = 1'b1;
    while (!mg_regs_tenant_idle[4]) wait_cycles_of(1);
    $display("teardown: tenant 4 idle %0d cycles after the request", cycle - torn_at);
    sp_teardown[4] = 1'b0;
    regs_tenant_cfg[4].teardown = 1'b0;
    wait_cycles_of(4);
    again = add_desc(4, OP_SUM, 1'b0, 16, 3);
    foreach (again.bags[j]) again.bags[j].want_sources = 2;
    run_until_done(400000);
  endtask

  // Completion rings of one and two entries with slow consumers, and a tenant with room that
  // keeps posting meanwhile.
  task automatic run_cq();
    int held_posts;
    int prev_b2;
    cq_log2[0] = 0;
    cq_consume_delay[0] = 400;
    cq_log2[1] = 1;
    cq_consume_delay[1] = 300;
    cq_log2[2] = 4;
    cq_consume_delay[2] = 2;
    do_reset();
    for (int k = 0; k < 10; k++) begin
      for (int t = 0; t < 3; t++) begin
        mg_desc dd = add_desc(t, AllOps[k % 3], k % 4 == 3, 16 * $urandom_range(4, 1), $urandom_range(3, 1));
        foreach (dd.bags[j]) dd.bags[j].want_sources = $urandom_range(3, 0);
      end
    end
    held_posts = 0;
    prev_b2 = 0;
    while (!all_done() && cycle < 400000) begin
      bit held0 = cq_b[0] - cq_head[0] >= 1;
      wait_cycles_of(1);
      if (held0 && cq_b[2] > prev_b2) held_posts++;
      prev_b2 = cq_b[2];
    end
    run_until_done(400000);
    $display("cq: tenant 2 posted %0d entries while the ring of tenant 0 was full", held_posts);
    if (held_posts == 0) fail("no completion of tenant 2 posted while tenant 0 waited on its ring");
  endtask

  // Random mix of tenants, ops, modes, dims, faults and backpressure.
  task automatic run_random();
    int tenants[6] = '{0, 3, 6, 9, 12, 15};
    aw_ready_pct = $urandom_range(90, 30);
    w_ready_pct = $urandom_range(90, 30);
    port_offer_pct = $urandom_range(100, 40);
    ack_delay_max = $urandom_range(60, 1);
    foreach (tenants[i]) begin
      int t = tenants[i];
      merge_quota[t] = $urandom_range(40, 2);
      cq_log2[t] = $urandom_range(5, 0);
      cq_consume_delay[t] = $urandom_range(200, 1);
    end
    do_reset();
    foreach (tenants[i]) begin
      int t = tenants[i];
      int ndesc = $urandom_range(8, 4);
      for (int k = 0; k < ndesc; k++) begin
        bit det = $urandom_range(9, 0) < 3;
        mg_desc dd = add_desc(t, AllOps[$urandom_range(2, 0)], det, 16 * $urandom_range(16, 1),
                              $urandom_range(10, 1));
        if ($urandom_range(19, 0) == 0) dd.refused = 1'b1;
        else if ($urandom_range(29, 0) == 0) begin
          dd.axi_rd = 1'b1;
          dd.stop_after = $urandom_range(dd.total - 1, 0);
        end
        foreach (dd.bags[j]) begin
          mg_bag b = dd.bags[j];
          int r = $urandom_range(99, 0);
          b.want_sources = $urandom_range(9, 0) == 0 ? $urandom_range(24, 0) : $urandom_range(5, 0);
          b.max_terms = det ? 10 : 4;
          b.special_pml = 2;
          if (b.want_sources > 0) b.force_sources = random_sources(b.want_sources);
          if (b.want_sources == 0) begin
            if (r < 5) begin
              b.split_abort = 1'b1;
              b.split_cause = CAUSE_OFFSETS;
              expect_abort(b, CAUSE_OFFSETS, -1);
            end
            continue;
          end
          if (r < 4) begin
            if (det) begin
              b.flag_term = 0;
              b.flag_chunk = 0;
            end else begin
              b.flag_source = pick_source(b);
              b.flag_chunk = $urandom_range(b.dim / CHUNK_FP32 - 1, 0);
            end
            b.flag_cause = CAUSE_ECC;
            expect_abort(b, CAUSE_ECC, det ? -1 : b.flag_source);
          end else if (r < 7) begin
            b.timeout_source = pick_source(b);
            b.timeout_cause = CAUSE_TIMEOUT;
            b.timeout_after_terms = 1;
            expect_abort(b, CAUSE_TIMEOUT, b.timeout_source);
          end else if (r < 9) begin
            b.split_abort = 1'b1;
            b.split_cause = CAUSE_OFFSETS;
            b.split_after_trace = 1;
            expect_abort(b, CAUSE_OFFSETS, -1);
          end else if (r < 11) begin
            b.bresp_burst = 0;
            expect_abort(b, CAUSE_AXI_WR, -1);
          end else if (r < 16 && !det) begin
            b.stale_before = 1'b1;
          end else if (r < 21) begin
            b.repeat_chunks = 1'b1;
          end else if (r < 24 && !det) begin
            b.early_chunk = 1'b1;
          end
        end
      end
    end
    run_until_done(1000000);
  endtask

  // Throughput: 16 tenants of default-mode bags of 8 to 64 indices over 24 sources, every port
  // offering a chunk each cycle.
  task automatic run_rate();
    int dims[4] = '{16, 32, 64, 128};
    port_offer_pct = 100;
    src_delay_min = 1;
    src_delay_max = 4;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 2;
    sp_gap_max = 0;
    sp_end_delay_max = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cq_log2[t] = 5;
      cq_consume_delay[t] = 1;
    end
    do_reset();
    for (int k = 0; k < 12; k++) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        mg_desc dd = add_desc(t, k % 3 == 2 ? OP_MEAN : OP_SUM, 1'b0, dims[(t + k) % 4], 16);
        foreach (dd.bags[j]) dd.bags[j].indices = $urandom_range(64, 8);
      end
    end
    rate_from = 2000;
    rate_to = 24000;
    rate_on = 1'b1;
    dispatch_stop = rate_to;
    run_until_done(2000000);
    $display("RATE chunks_per_cycle %0.3f design_point 4 over %0d cycles", real'(rate_chunks) /
             real'(rate_to - rate_from), rate_to - rate_from);
    $display("RATE port_wait_cycles %0d same_address_wait_cycles %0d idle_port_cycles %0d",
             rate_waits, rate_same_addr, rate_idle_ports);
    $display("RATE lane_cycles %0d lost %0d lost_behind_same_address %0d", 4 * (rate_to - rate_from),
             rate_lane_lost, rate_lane_same);
  endtask

  // One tenant's deterministic call of many short bags, for cycles per term.
  task automatic run_det_rate();
    mg_desc dd;
    longint first;
    longint last;
    int terms;
    merge_quota[0] = 64;
    port_offer_pct = 100;
    grant_delay_max = 0;
    term_delay_max = 0;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 2;
    sp_gap_max = 0;
    do_reset();
    dd = add_desc(0, OP_SUM, 1'b1, 128, 300);
    foreach (dd.bags[j]) dd.bags[j].indices = $urandom_range(16, 1);
    run_until_done(2000000);
    first = -1;
    last = 0;
    terms = 0;
    foreach (dd.bags[j]) begin
      if (first < 0 || dd.bags[j].start_cycle < first) first = dd.bags[j].start_cycle;
      terms += dd.bags[j].length;
    end
    last = cycle - 10;
    $display("DET_RATE cycles_per_term %0.2f terms %0d bags %0d cycles %0d", real'(last - first) /
             real'(terms), terms, dd.bags.size(), last - first);
  endtask

  // One tenant's deterministic bags of zero to three terms at dim 16, with terms made ready at
  // random, so bags finish out of start order, the eight bag windows fill, later bags wait in
  // the list and enter the ring while others end.
  task automatic run_det_window();
    mg_desc dd;
    merge_quota[2] = 64;
    port_offer_pct = 100;
    grant_delay_max = 2;
    term_delay_max = 40;
    sp_gap_max = 3;
    do_reset();
    for (int k = 0; k < 2; k++) begin
      dd = add_desc(2, k ? OP_MEAN : OP_SUM, 1'b1, 16, 250);
      foreach (dd.bags[j]) begin
        dd.bags[j].indices = $urandom_range(3, 0);
        dd.bags[j].trace_period = $urandom_range(3, 1);
      end
    end
    run_until_done(2000000);
  endtask

  // One tenant's deterministic bags. Seven of the first eight read only from a destination
  // that makes no term for 3,000 cycles, as a rank behind a closed window, and the eighth reads
  // 40 terms from another destination. While the seven wait, each later term of the eighth
  // must be granted within 4 cycles of its count turning nonzero or of its previous term's
  // last chunk (registered flags, wake, offer, check and registered grant).
  task automatic run_det_park();
    mg_desc dd;
    merge_quota[1] = 64;
    port_offer_pct = 100;
    grant_delay_max = 2;
    term_delay_max = 12;
    sp_gap_max = 0;
    do_reset();
    dest_closed_until[5] = 3000;
    wait_watch_dest = 9;
    wait_watch_to = 3000;
    dd = add_desc(1, OP_SUM, 1'b1, 128, 24);
    foreach (dd.bags[j]) begin
      dd.bags[j].force_sources = '0;
      dd.bags[j].force_sources[j == 7 ? 9 : 5] = 1'b1;
      dd.bags[j].min_terms = j == 7 ? 40 : 3;
      dd.bags[j].max_terms = j == 7 ? 40 : 6;
    end
    run_until_done(2000000);
    $display("DET_PARK longest wait of a ready term %0d cycles", ready_wait_max);
    if (ready_wait_max > 4)
      fail($sformatf("a ready term waited %0d cycles for its grant", ready_wait_max));
  endtask

  // Deterministic bags whose terms come from two or three sources, and every term after the
  // first at a source is preceded at its last chunk by the last chunk of that source's term
  // before. The repeat carries the tags and chunk index the merge waits for, with the older
  // term number, and must be dropped and counted as stale.
  task automatic run_det_repeat();
    int dims[3] = '{16, 64, 256};
    do_reset();
    foreach (dims[k]) begin
      mg_desc dd = add_desc(4 + k, AllOps[k], 1'b1, dims[k], 6);
      foreach (dd.bags[j]) begin
        dd.bags[j].force_sources = random_sources(j % 2 == 0 ? 2 : 3);
        dd.bags[j].min_terms = 6;
        dd.bags[j].max_terms = 12;
        dd.bags[j].repeat_last_term = 1'b1;
      end
    end
    run_until_done(400000);
    if (chunks_stale_sent == 0) fail("no repeated term chunk was sent");
  endtask
