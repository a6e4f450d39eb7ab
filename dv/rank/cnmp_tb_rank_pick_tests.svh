  // PACKETS IN CONSECUTIVE CYCLES
  // Packets of a bag with the given row counts, the last one with last. A count of 0 gives an
  // end-only packet.
  function automatic void packets_sized(cnmp_tb_bag bag, int unsigned counts[$], ref cnmp_tb_packet packets[$]);
    int unsigned next = 0;
    packets.delete();
    foreach (counts[i]) begin
      cnmp_tb_packet packet = new;
      packet.bag = bag;
      packet.payload = '0;
      packet.hdr = control_hdr(PKT_INSTR, bag.tenant, bag.slot);
      packet.hdr.merge_slot = MSLOT_W'(bag.merge_slot);
      packet.hdr.gen = GEN_W'(bag.gen);
      packet.hdr.table_id = TABLE_W'(bag.table_id);
      packet.hdr.weighted = bag.weighted;
      packet.hdr.det = bag.det;
      packet.hdr.first = i == 0;
      packet.hdr.last = i == counts.size() - 1;
      packet.hdr.count = COUNT_W'(counts[i]);
      for (int k = 0; k < counts[i]; k++) begin
        if (bag.weighted) packet.payload[64*k+:64] = {bag.weights[next+k], bag.rows[next+k]};
        else packet.payload[32*k+:32] = bag.rows[next+k];
      end
      next += counts[i];
      packets.push_back(packet);
    end
    packets[packets.size()-1].hdr.abort_bag = bag.abort_mark;
    if (next != bag.rows.size()) tb_fail($sformatf("%s: packets hold %0d rows", bag.describe(), next));
  endfunction

  // Full packets for every row of a bag, then the rest, so that the first packets can be held back.
  function automatic void counts_full(cnmp_tb_bag bag, int unsigned rows, ref int unsigned counts[$]);
    int unsigned limit = bag.weighted ? WEIGHTED_ENTRIES : PLAIN_ENTRIES;
    counts.delete();
    while (rows > limit) begin
      counts.push_back(limit);
      rows -= limit;
    end
    if (rows != 0) counts.push_back(rows);
  endfunction

  // Takes a slot from the tenant's pool for a bag that the collector reads.
  task automatic claim_slot(cnmp_tb_bag bag);
    while (slot_pool[bag.tenant].size() == 0 && !ended) @(posedge clk);
    bag.slot = slot_pool[bag.tenant].pop_front();
    bag.started = 1;
    active[bag.slot] = bag;
  endtask

  // Queues the packets for consecutive cycles once every instruction among them holds a credit,
  // and waits until the last one is written. A nonzero spacing puts up to that many idle cycles
  // after each packet.
  task automatic send_together(cnmp_tb_packet packets[$], int unsigned spacing = 0);
    int unsigned need[NUM_TENANTS];
    bit ready;
    foreach (need[t]) need[t] = 0;
    foreach (packets[i]) if (packets[i].hdr.pkt_type == PKT_INSTR) need[packets[i].hdr.tenant]++;
    do begin
      ready = 1;
      foreach (need[t]) if (need[t] > credits_free(t)) ready = 0;
      if (!ready) @(posedge clk);
    end while (!ready && !ended);
    foreach (packets[i]) if (packets[i].hdr.pkt_type == PKT_INSTR) queued_count[packets[i].hdr.tenant]++;
    foreach (packets[i]) begin
      pkt_queue.push_back(packets[i]);
      if (spacing != 0) begin
        while (!packets[i].sent && !ended) @(posedge clk);
        repeat ($urandom_range(0, spacing)) @(posedge clk);
      end
    end
    while (!packets[packets.size()-1].sent && !ended) @(posedge clk);
    foreach (packets[i])
      if (packets[i].hdr.pkt_type == PKT_INSTR && packets[i].hdr.last && packets[i].bag != null) begin
        packets[i].bag.sent_cycle = packets[i].sample_cycle;
        packets[i].bag.sent_all = 1;
      end
  endtask

  // Packets of several bags, one packet of each in turn.
  function automatic void interleave(cnmp_tb_packet lists[$][$], ref cnmp_tb_packet packets[$]);
    int unsigned longest = 0;
    packets.delete();
    foreach (lists[i]) if (lists[i].size() > longest) longest = lists[i].size();
    for (int k = 0; k < longest; k++) foreach (lists[i]) if (k < lists[i].size()) packets.push_back(lists[i][k]);
  endfunction

  function automatic cnmp_tb_packet abort_packet(cnmp_tb_bag bag);
    cnmp_tb_packet packet = new;
    packet.hdr = control_hdr(PKT_ABORT_SLOT, bag.tenant, bag.slot);
    packet.payload = '0;
    return packet;
  endfunction

  task automatic finish_pick_test();
    u_ctl.wait_writes_done();
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();
  endtask

  // PICK RATE
  // Rows per cycle are counted from the RD commands, one per 64-byte row and one per sixteen for
  // a 1 KiB row, and the bus busy figure from the read data valid of each subchannel.
  task automatic measure_pick_rate(string load, int unsigned small_tenant, int unsigned span,
                                   output real rows, output real busy[NUM_SUBCH]);
    real rows_small;
    real rows_large;
    u_mon.busy_start();
    u_mon.share_start(span);
    repeat (span + 1) @(posedge clk);
    u_mon.busy_stop();
    u_mon.share_stop();
    rows = 0.0;
    foreach (busy[s]) busy[s] = u_mon.busy_fraction(s);
    require(u_mon.share_windows.size() == 1, $sformatf("%s: no span of %0d cycles recorded", load, span));
    if (u_mon.share_windows.size() == 0) return;
    rows_small = real'(u_mon.share_windows[0][small_tenant]) / span;
    rows_large = real'(u_mon.share_windows[0][small_tenant+1]) / 16.0 / span;
    rows = rows_small + rows_large;
    tb_measure($sformatf("rank_pick_rate_%s_rows_per_cycle", load), rows);
    tb_measure($sformatf("rank_pick_rate_%s_rows_per_cycle_64b", load), rows_small);
    tb_measure($sformatf("rank_pick_rate_%s_rows_per_cycle_1k", load), rows_large);
    for (int s = 0; s < NUM_SUBCH; s++) tb_measure($sformatf("rank_pick_rate_%s_bus_busy_subch%0d", load, s), busy[s]);
  endtask

  task automatic drain_streams();
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    stop_traffic = 0;
  endtask

  // Tenant 0 (weight 15) reads 64-byte rows and tenant 1 (weight 1) reads 1 KiB rows. Tenant 0's
  // 512 rows fill bank 0 of one DRAM row in every bank group of both subchannels, and tenant 1's
  // 96 rows fill banks 1 to 3 of the same DRAM row, so that after the first activates every RD is
  // a hit. The bus then carries one burst per cycle over the two subchannels, and it stays busy
  // only if tenant 0 is picked back to back, one row per cycle. With every pick in time the rows
  // per cycle are 15/16 + 1/256 (0.941). Both figures must reach 0.70.
  //
  // Tenants 2 and 3 then repeat the load at equal weight on random rows of large tables, where
  // bank timing rather than the pick bounds the rate. Its figures are reported and not checked.
  task automatic test_pick_rate();
    localparam int SPAN = 40000;
    localparam int BLOCK = 1 << 20;  // burst address of a DRAM row start on every bank
    int unsigned hit_small[$] = '{1};
    int unsigned hit_large[$] = '{2};
    int unsigned random_small[$] = '{3};
    int unsigned random_large[$] = '{4};
    real rows;
    real busy[NUM_SUBCH];
    watchdog_cycles = 130000;
    start_rank();
    set_tenant(0, 15, 8, 0, 32, 0, 8);
    set_tenant(1, 1, 8, 32, 32, 8, 8);
    set_tenant(2, 4, 8, 64, 32, 16, 8);
    set_tenant(3, 4, 8, 96, 32, 24, 8);
    add_table(1, 0, FMT_BF16, 32, 1, 512, BLOCK);
    add_table(2, 1, FMT_FP32, 256, 16, 96, BLOCK + 512);
    add_table_auto(3, 2, FMT_BF16, 32, 1, 16384);
    add_table_auto(4, 3, FMT_FP32, 256, 16, 4096);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    reread_chunks = 0;
    u_ctl.window_open();

    // Row hits, pick bound
    stream_tenant(0, hit_small, 32);
    stream_tenant(1, hit_large, 4);
    repeat (3000) @(posedge clk);
    measure_pick_rate("hits", 0, SPAN, rows, busy);
    drain_streams();
    require(rows >= 0.70, $sformatf("hits: %0.3f rows per cycle, target 0.70 (0.941 with a pick every cycle)", rows));
    for (int s = 0; s < NUM_SUBCH; s++)
      require(busy[s] >= 0.70, $sformatf("hits: subchannel %0d data bus busy %0.3f, target 0.70", s, busy[s]));

    // Random rows, bank bound
    stream_tenant(2, random_small, 32);
    stream_tenant(3, random_large, 4);
    repeat (3000) @(posedge clk);
    measure_pick_rate("random", 2, SPAN, rows, busy);
    drain_streams();
    final_checks();
  endtask

  // PICKS THAT MEET
  // Tenant 0 holds one or two 64-byte rows when the next packet of the bag, or the first of its
  // next bag, arrives in the following cycle or a few cycles later. Tenant 1 competes in the
  // second half.
  task automatic test_pick_next_packet();
    int unsigned small_tables[$] = '{3};
    watchdog_cycles = 30000;
    start_rank();
    set_tenant(0, 1, 4, 0, 24, 0, 4);
    set_tenant(1, 2, 4, 24, 16, 4, 4);
    add_table_auto(1, 0, FMT_FP32, 16, 1, 256);
    add_table_auto(2, 0, FMT_BF16, 128, 4, 128);
    add_table_auto(3, 1, FMT_FP16, 32, 1, 256);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    u_ctl.window_open();
    for (int i = 0; i < 72; i++) begin
      cnmp_tb_packet packets[$];
      cnmp_tb_packet more[$];
      cnmp_tb_bag bag;
      cnmp_tb_bag next_bag;
      int unsigned counts[$];
      int unsigned shape = i % 9;
      if (i == 36) stream_tenant(1, small_tables, 1);
      bag = new_bag(0, 1, 0, $urandom_range(0, 1), $urandom_range(0, 2) == 0);
      case (shape)
        0: counts = '{1, 1};
        1: counts = '{1, 3};
        2: counts = '{1, 0};
        3: counts = '{1, 1, 1, 1};
        4: counts = '{1};
        5: counts = '{1, bag.weighted ? WEIGHTED_ENTRIES : PLAIN_ENTRIES};
        6: counts = '{1, 2};
        7: counts = '{2};
        default: counts = '{1, 1, 3};
      endcase
      foreach (counts[k]) repeat (counts[k]) add_row(bag, LROW_W'($urandom_range(0, 255)));
      claim_slot(bag);
      packets_sized(bag, counts, packets);

      // The next bag of the tenant starts in the cycle after a bag of one or two rows, on 256-byte
      // rows too
      if (shape == 4 || shape == 7) begin
        next_bag = new_bag(0, $urandom_range(1, 2), $urandom_range(1, 3), $urandom_range(0, 1), $urandom_range(0, 1));
        claim_slot(next_bag);
        counts_full(next_bag, next_bag.rows.size(), counts);
        packets_sized(next_bag, counts, more);
        foreach (more[k]) packets.push_back(more[k]);
      end
      repeat ($urandom_range(0, 3) == 0 ? 0 : $urandom_range(10, 40)) @(posedge clk);
      send_together(packets, shape == 8 || i % 3 == 2 ? 4 : 0);
    end
    finish_pick_test();
  endtask

  // Two tenants of one-row 64-byte bags whose packets alternate cycle by cycle, as whole bags and
  // as bags of one row per packet.
  task automatic test_pick_alternate();
    watchdog_cycles = 30000;
    start_rank();
    set_tenant(0, 1, 4, 0, 24, 0, 4);
    set_tenant(1, $urandom_range(1, 3), 4, 24, 24, 4, 4);
    add_table_auto(1, 0, FMT_FP32, 16, 1, 256);
    add_table_auto(2, 1, FMT_BF16, 32, 1, 256);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    u_ctl.window_open();
    for (int i = 0; i < 40; i++) begin
      cnmp_tb_packet lists[$][$];
      cnmp_tb_packet packets[$];
      int unsigned per_packet = i % 2 == 0 ? 1 : $urandom_range(2, 4);
      for (int t = 0; t < 2; t++) begin
        int unsigned bags = i % 4 == 1 ? 2 : 1;
        for (int b = 0; b < bags; b++) begin
          cnmp_tb_bag bag = new_bag(t, t + 1, 0, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
          cnmp_tb_packet one[$];
          int unsigned counts[$];
          repeat (per_packet) begin
            add_row(bag, LROW_W'($urandom_range(0, 255)));
            counts.push_back(1);
          end
          claim_slot(bag);
          packets_sized(bag, counts, one);
          lists.push_back(one);
        end
      end
      interleave(lists, packets);
      repeat ($urandom_range(0, 1) == 0 ? 0 : $urandom_range(10, 40)) @(posedge clk);
      send_together(packets);
    end
    finish_pick_test();
  endtask

  // A deterministic slot with one or two term places left takes one row more than that in
  // consecutive cycles, in one packet or in packets of one row, at dim 256 (4 places), dim 128
  // (8 places) and dim 16 (64 places). The last row must wait until the host pops a term, and the
  // other tenant must go on meanwhile.
  task automatic test_pick_term_ring();
    int unsigned other_tables[$] = '{3};
    int unsigned dims[3] = '{256, 16, 128};
    int unsigned det_tables[3] = '{1, 2, 4};
    watchdog_cycles = 80000;
    start_rank();
    set_tenant(0, 1, 2, 0, 16, 0, 2);
    set_tenant(1, 1, 2, 16, 16, 2, 2);
    set_tenant(2, 1, 4, 32, 16, 4, 4);
    add_table_auto(1, 0, FMT_BF16, 256, 8, 128);
    add_table_auto(2, 1, FMT_FP32, 16, 1, 256);
    add_table_auto(3, 2, FMT_FP16, 64, 2, 256);
    add_table_auto(4, 0, FMT_BF16, 128, 4, 128);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    u_ctl.window_open();
    stream_tenant(2, other_tables, 3);
    for (int round = 0; round < 18; round++) begin
      int unsigned d = round % 3;
      int unsigned left = 1 + (round / 3) % 2;
      int unsigned variant = round / 6;
      int unsigned places = 1024 / dims[d];
      int unsigned table_id = det_tables[d];
      int unsigned tenant = model.tables[table_id].owner;
      int unsigned tail_packets;
      int unsigned done_before;
      cnmp_tb_bag bag = new_bag(tenant, table_id, 0, $urandom_range(0, 1), 1);
      cnmp_tb_packet packets[$];
      cnmp_tb_packet head[$];
      cnmp_tb_packet tail[$];
      int unsigned counts[$];
      status_t st;
      longint start;
      repeat (places + 1) add_row(bag, LROW_W'($urandom_range(0, model.tables[table_id].rows - 1)));
      claim_slot(bag);
      bag.manual = 1;
      counts_full(bag, places - left, counts);
      if (variant == 0) begin
        counts.push_back(left + 1);
        tail_packets = 1;
      end else begin
        repeat (left + 1) counts.push_back(1);
        if (variant == 1) counts.push_back(0);
        tail_packets = variant == 1 ? left + 2 : left + 1;
      end
      packets_sized(bag, counts, packets);
      foreach (packets[k])
        if (k < packets.size() - tail_packets) head.push_back(packets[k]);
        else tail.push_back(packets[k]);
      send_together(head);

      // Places left
      start = cycle;
      do begin
        repeat (8) @(posedge clk);
        u_ctl.status_read(st);
      end while (st.term_avail[bag.slot] < places - left && cycle - start < 4000 && !ended);
      require(st.term_avail[bag.slot] == places - left,
              $sformatf("%s: term_avail %0d before the last %0d rows, expected %0d", bag.describe(),
                        st.term_avail[bag.slot], left + 1, places - left));

      // The rows in consecutive cycles, then the FIFO held full
      send_together(tail);
      done_before = bags_done;
      start = cycle;
      while (cycle - start < 600 && !ended) begin
        repeat (16) @(posedge clk);
        u_ctl.status_read(st);
        require(st.term_avail[bag.slot] <= places, $sformatf("%s: term_avail %0d over %0d places", bag.describe(),
                                                             st.term_avail[bag.slot], places));
      end
      require(st.term_avail[bag.slot] == places, $sformatf("%s: term_avail %0d with the FIFO full, expected %0d",
                                                           bag.describe(), st.term_avail[bag.slot], places));
      require(bags_done > done_before, $sformatf("%s: no other bag finished while the term FIFO was full",
                                                 bag.describe()));
      bag.manual = 0;
      while (!bag.done && !ended) @(posedge clk);
    end
    finish_pick_test();
  endtask

  // Abort slot in the cycle after a packet of the slot, while its rows are being picked, at
  // every position from before the first packet to after the last.
  task automatic test_pick_abort();
    int unsigned other_tables[$] = '{3};
    watchdog_cycles = 40000;
    start_rank();
    set_tenant(0, 1, 4, 0, 32, 0, 4);
    set_tenant(1, 1, 4, 32, 16, 4, 4);
    add_table_auto(1, 0, FMT_FP32, 16, 1, 256);
    add_table_auto(2, 0, FMT_BF16, 128, 4, 256);
    add_table_auto(3, 1, FMT_BF16, 32, 1, 256);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    u_ctl.window_open();
    stream_tenant(1, other_tables, 2);
    for (int i = 0; i < 32; i++) begin
      cnmp_tb_bag bag = new_bag(0, 1 + i % 2, $urandom_range(2, 20), $urandom_range(0, 1), $urandom_range(0, 2) == 0);
      cnmp_tb_packet packets[$];
      cnmp_tb_packet first_part[$];
      cnmp_tb_packet second_part[$];
      int unsigned counts[$];
      int unsigned rows = bag.rows.size();
      int at;
      while (rows != 0) begin
        int unsigned take = $urandom_range(1, rows < 4 ? rows : 4);
        counts.push_back(take);
        rows -= take;
      end
      claim_slot(bag);
      packets_sized(bag, counts, packets);
      at = $urandom_range(0, packets.size());
      foreach (packets[k]) if (k < at) first_part.push_back(packets[k]);
      else second_part.push_back(packets[k]);
      if (first_part.size() != 0 && $urandom_range(0, 2) != 0) begin
        second_part.push_front(abort_packet(bag));
        send_together(first_part);
        if (second_part.size() > 1) send_together(second_part);
        else pkt_queue.push_back(second_part[0]);
      end else begin
        first_part.push_back(abort_packet(bag));
        foreach (second_part[k]) first_part.push_back(second_part[k]);
        send_together(first_part);
      end
      repeat ($urandom_range(0, 30)) @(posedge clk);
    end
    u_ctl.wait_writes_done();
    finish_pick_test();
  endtask

  // An end-only packet in the cycle after a one-row packet or alone as an empty bag, in both
  // modes, with the abort mark, and followed at once by the next bag of the same or another
  // tenant.
  task automatic test_pick_end_only();
    watchdog_cycles = 30000;
    start_rank();
    set_tenant(0, 1, 4, 0, 24, 0, 4);
    set_tenant(1, 1, 4, 24, 24, 4, 4);
    add_table_auto(1, 0, FMT_FP32, 16, 1, 256);
    add_table_auto(2, 1, FMT_BF16, 64, 2, 256);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    u_ctl.window_open();
    for (int i = 0; i < 48; i++) begin
      cnmp_tb_packet packets[$];
      cnmp_tb_packet more[$];
      int unsigned shape = i % 6;
      int unsigned tenant = shape == 5 ? 1 : 0;
      cnmp_tb_bag bag = new_bag(tenant, tenant + 1, 0, $urandom_range(0, 1), shape == 1 || $urandom_range(0, 3) == 0);
      int unsigned counts[$];
      bag.abort_mark = shape == 2;
      if (shape == 3) counts = '{3, 1, 0};
      else if (shape == 4 && i % 12 == 4) counts = '{0};
      else counts = '{1, 0};
      foreach (counts[k]) repeat (counts[k]) add_row(bag, LROW_W'($urandom_range(0, 255)));
      claim_slot(bag);
      packets_sized(bag, counts, packets);
      if (shape >= 4) begin
        int unsigned other = shape == 4 ? tenant : 1 - tenant;
        cnmp_tb_bag next_bag = new_bag(other, other + 1, 1, $urandom_range(0, 1), $urandom_range(0, 1));
        int unsigned next_counts[$] = '{1, 0};
        claim_slot(next_bag);
        packets_sized(next_bag, next_counts, more);
        foreach (more[k]) packets.push_back(more[k]);
      end
      repeat ($urandom_range(0, 3) == 0 ? 0 : $urandom_range(10, 40)) @(posedge clk);
      send_together(packets);
    end
    finish_pick_test();
  endtask

  // Tenant 0 holds its quota of 2 open slots when a first packet for a third slot arrives in the
  // cycle after the second slot's first packet, and tenant 1 (quota 1) likewise right after its
  // only bag started. Each refused packet and the rest of its bag are dropped and counted in
  // ERR_PROTOCOL, and the open bags go on untouched.
  task automatic test_pick_quota();
    localparam int REFUSED_SLOT = 20;
    int unsigned quota[2] = '{2, 1};
    watchdog_cycles = 30000;
    start_rank();
    set_tenant(0, 1, 2, 0, 32, 0, 2);
    set_tenant(1, 1, 1, 32, 32, 2, 1);
    add_table_auto(1, 0, FMT_FP32, 16, 1, 256);
    add_table_auto(2, 1, FMT_BF16, 64, 2, 256);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    u_ctl.window_open();
    for (int i = 0; i < 24; i++) begin
      int unsigned tenant = i % 2;
      cnmp_tb_bag open_bags[$];
      cnmp_tb_bag refused;
      cnmp_tb_packet heads[$];
      cnmp_tb_packet tails[$];
      cnmp_tb_packet refused_packets[$];
      cnmp_tb_packet packets[$];
      int unsigned refused_counts[$];
      for (int b = 0; b < quota[tenant]; b++) begin
        cnmp_tb_bag bag = new_bag(tenant, tenant + 1, 0, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
        cnmp_tb_packet one[$];
        int unsigned counts[$] = '{1, 1};
        repeat (2) add_row(bag, LROW_W'($urandom_range(0, 255)));
        claim_slot(bag);
        packets_sized(bag, counts, one);
        heads.push_back(one[0]);
        tails.push_back(one[1]);
        open_bags.push_back(bag);
      end

      // The refused bag is never given a slot of the pool, so nothing waits for it
      refused = new_bag(tenant, tenant + 1, 0, $urandom_range(0, 1), 0);
      refused.slot = REFUSED_SLOT;
      refused_counts = i % 4 < 2 ? '{1} : '{1, 1};
      foreach (refused_counts[k]) repeat (refused_counts[k]) add_row(refused, LROW_W'($urandom_range(0, 255)));
      packets_sized(refused, refused_counts, refused_packets);
      foreach (refused_packets[k]) refused_packets[k].bag = null;

      packets = heads;
      foreach (refused_packets[k]) packets.push_back(refused_packets[k]);
      foreach (tails[k]) packets.push_back(tails[k]);
      repeat ($urandom_range(0, 20)) @(posedge clk);
      send_together(packets);
      foreach (open_bags[b]) while (!open_bags[b].done && !ended) @(posedge clk);
      if (i == 0) begin
        u_ctl.reg_check(16'h020C, "ERR_PROTOCOL[0] after the first refusal");
        require(model.reg_read(16'h020C) == 1, $sformatf("model counts %0d protocol errors after one refusal",
                                                         model.reg_read(16'h020C)));
      end
    end
    finish_pick_test();
    require(model.reg_read(16'h020C) != 0 && model.reg_read(16'h021C) != 0, "no refusal counted for a tenant");
  endtask

  // Tenants of mailbox depth 1, 2 and 3 send bags of one-row packets as soon as a status returns
  // a credit, under random windows, so their FIFOs sit at the limit. No packet may be dropped.
  task automatic test_pick_mailbox_limit();
    int unsigned depth[3] = '{1, 2, 3};
    watchdog_cycles = 40000;
    start_rank();
    for (int t = 0; t < 3; t++) begin
      set_tenant(t, 1 + t, 3, 8 * t, depth[t], 3 * t, 3);
      add_table_auto(t + 1, t, t == 1 ? FMT_INT8 : FMT_FP32, 16 * (t + 1), t + 1, 256);
    end
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 1;
    u_ctl.window_random(100, 600, 5, 120);
    for (int t = 0; t < 3; t++) begin
      automatic int unsigned tenant = t;
      senders++;
      fork
        begin
          for (int i = 0; i < 14; i++) begin
            cnmp_tb_bag bag = new_bag(tenant, tenant + 1, 0, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
            cnmp_tb_packet packets[$];
            int unsigned counts[$];
            repeat ($urandom_range(1, 6)) begin
              add_row(bag, LROW_W'($urandom_range(0, 255)));
              counts.push_back(1);
            end
            if ($urandom_range(0, 3) == 0) counts.push_back(0);
            claim_slot(bag);
            packets_sized(bag, counts, packets);
            foreach (packets[k]) u_ctl.send_instr(packets[k]);
            bag.sent_cycle = packets[packets.size()-1].sample_cycle;
            bag.sent_all = 1;
          end
          senders--;
        end
      join_none
    end
    wait_senders();
    wait_bags_done();
    u_ctl.window_hold_open();
    final_checks();
    for (int t = 0; t < 3; t++)
      require(model.reg_read(16'(16'h020C + 16 * t)) == 0, $sformatf("model expects protocol errors of tenant %0d",
                                                                     t));
  endtask

  // ABORT TENANT AGAINST A PICK
  // Tenant 1 sends one to three bags of short packets with abort tenant right behind them, in the
  // next cycle or up to 12 cycles later, so that the flush meets a pick of tenant 1 in flight.
  // Some bags lack their last packet when the abort arrives. Tenant 0 streams 64-byte rows all the
  // while and is picked through every flush.
  task automatic test_pick_abort_tenant();
    int unsigned other_tables[$] = '{1};
    watchdog_cycles = 60000;
    start_rank();
    set_tenant(0, 1, 4, 0, 16, 0, 4);
    set_tenant(1, 1, 4, 16, 32, 4, 4);
    add_table_auto(1, 0, FMT_BF16, 32, 1, 256);
    add_table_auto(2, 1, FMT_FP32, 16, 1, 256);
    add_table_auto(3, 1, FMT_BF16, 128, 4, 256);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    u_ctl.window_open();
    stream_tenant(0, other_tables, 8);
    for (int round = 0; round < 24; round++) begin
      cnmp_tb_bag bags[$];
      cnmp_tb_packet packets[$];
      cnmp_tb_packet abort = new;
      int unsigned gap = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, 12);
      status_t st;
      longint start;
      abort.hdr = control_hdr(PKT_ABORT_TENANT, 1);
      abort.payload = '0;
      repeat ($urandom_range(1, 3)) begin
        cnmp_tb_bag bag = new_bag(1, $urandom_range(2, 3), $urandom_range(1, 8), $urandom_range(0, 1),
                                  $urandom_range(0, 3) == 0);
        cnmp_tb_packet one[$];
        int unsigned counts[$];
        int unsigned rows = bag.rows.size();
        while (rows != 0) begin
          int unsigned take = $urandom_range(1, rows < 3 ? rows : 3);
          counts.push_back(take);
          rows -= take;
        end
        if ($urandom_range(0, 3) == 0) counts.push_back(0);
        bag.abort_mark = $urandom_range(0, 5) == 0;
        claim_slot(bag);
        packets_sized(bag, counts, one);
        if (one.size() > 1 && $urandom_range(0, 3) == 0) void'(one.pop_back());
        foreach (one[k]) packets.push_back(one[k]);
        bags.push_back(bag);
      end

      if (gap == 0) packets.push_back(abort);
      repeat ($urandom_range(0, 20)) @(posedge clk);
      send_together(packets);
      if (gap != 0) begin
        repeat (gap - 1) @(posedge clk);
        pkt_queue.push_back(abort);
        while (!abort.sent && !ended) @(posedge clk);
      end
      foreach (bags[b])
        if (!bags[b].sent_all) begin
          bags[b].sent_cycle = abort.sample_cycle;
          bags[b].sent_all = 1;
        end

      // Nothing more for tenant 1 until it is idle
      start = cycle;
      do begin
        repeat (8) @(posedge clk);
        u_ctl.status_read(st);
      end while (!st.tenant_idle[1] && cycle - start < 4000 && !ended);
      require(st.tenant_idle[1], $sformatf("round %0d: tenant 1 not idle 4000 cycles after abort tenant", round));
      foreach (bags[b]) while (!bags[b].done && !ended) @(posedge clk);
    end
    finish_pick_test();
  endtask

  // FIRST BURST AFTER A FLUSH
  // Tenant 15 (weight 1, 1 KiB rows) arrives while 15 tenants at weight 15 stay backlogged. Every
  // other arrival is flushed by abort tenant 0 to 5 cycles after its packet, so that the flush
  // meets the tenant's first pick, and the next arrival follows as soon as the tenant is idle.
  // The first burst of every arrival that is not flushed must come within 1,500 cycles.
  task automatic test_pick_flush_first_burst();
    int unsigned tables[NUM_TENANTS][$];
    longint latency_max = 0;
    int unsigned measured = 0;
    watchdog_cycles = 150000;
    start_rank();
    for (int t = 0; t < NUM_TENANTS; t++) set_tenant(t, t < 15 ? 15 : 1, 2, 8 * t, 8, 2 * t, 2);
    for (int t = 0; t < 15; t++) begin
      add_table_auto(t + 1, t, FMT_BF16, 128, 4, 4096);
      tables[t].push_back(t + 1);
    end
    add_table_auto(16, 15, FMT_FP32, 256, 16, 1024);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    u_ctl.window_open();
    for (int t = 0; t < 15; t++) stream_tenant(t, tables[t], 16);
    repeat (3000) @(posedge clk);

    for (int arrival = 0; arrival < 12; arrival++) begin
      bit flush = arrival % 2 == 0;
      cnmp_tb_bag bag = new_bag(15, 16, 2);
      cnmp_tb_packet packets[$];
      int unsigned counts[$] = '{2};
      claim_slot(bag);
      packets_sized(bag, counts, packets);
      first_armed[15] = !flush;
      send_together(packets);
      if (flush) begin
        cnmp_tb_packet abort = new;
        status_t st;
        abort.hdr = control_hdr(PKT_ABORT_TENANT, 15);
        abort.payload = '0;
        repeat (arrival / 2 % 6) @(posedge clk);
        pkt_queue.push_back(abort);
        while (!abort.sent && !ended) @(posedge clk);
        do begin
          repeat (4) @(posedge clk);
          u_ctl.status_read(st);
        end while (!st.tenant_idle[15] && !ended);
        while (!bag.done && !ended) @(posedge clk);
      end else begin
        while (!bag.done && !ended) @(posedge clk);
        if (first_latency[15].size() != measured + 1) tb_fail($sformatf("arrival %0d: first burst not seen", arrival));
        else begin
          $display("arrival %0d: first burst after %0d cycles", arrival, first_latency[15][measured]);
          if (first_latency[15][measured] > latency_max) latency_max = first_latency[15][measured];
          measured++;
        end
        repeat ($urandom_range(200, 1200)) @(posedge clk);
      end
    end
    finish_pick_test();
    tb_measure_int("rank_pick_flush_first_burst_max", latency_max);
    require(latency_max <= 1500, $sformatf("first burst %0d cycles after the first packet, target 1500", latency_max));
  endtask

  // ROOM IN THE READ QUEUES AND THE RETURN BUFFER
  // Bursts of each tenant in a span, which must be nonzero for every backlogged tenant.
  task automatic require_progress(string load, int unsigned tenants[$], int unsigned span);
    u_mon.share_start(span);
    repeat (span + 1) @(posedge clk);
    u_mon.share_stop();
    require(u_mon.share_windows.size() == 1, $sformatf("%s: no span of %0d cycles recorded", load, span));
    if (u_mon.share_windows.size() == 0) return;
    foreach (tenants[i]) begin
      tb_measure_int($sformatf("rank_pick_%s_bursts_tenant%0d", load, tenants[i]),
                     u_mon.share_windows[0][tenants[i]]);
      require(u_mon.share_windows[0][tenants[i]] != 0,
              $sformatf("%s: tenant %0d got no burst in %0d cycles", load, tenants[i], span));
    end
  endtask

  // Tenant 0's rows all miss in bank 0 of bank group 0 on subchannel 0, and tenant 4's in the same
  // bank on subchannel 1, so that both read queues fill and drain one burst per tRC. A pick
  // reserves its bursts in both read queues, so tenants 1 and 2 (random rows on both
  // subchannels) and tenant 3 (one-row bags) contend for the last entries of each queue all the
  // time.
  task automatic test_pick_queue_room();
    int unsigned slow_tables[2][$] = '{'{1}, '{5}};
    int unsigned tables[3][$] = '{'{2}, '{3}, '{4}};
    int unsigned others[$] = '{0, 1, 2, 3, 4};
    watchdog_cycles = 80000;
    start_rank();
    set_tenant(0, 1, 8, 0, 16, 0, 8);
    for (int t = 1; t < 4; t++) set_tenant(t, 1 + t, 4, 16 * t, 16, 4 + 4 * t, 4);
    set_tenant(4, 1, 8, 64, 16, 20, 8);
    add_table(1, 0, FMT_BF16, 32, 1, 2048 * 64, 0);
    add_table(5, 4, FMT_BF16, 32, 1, 2048 * 64, 2048 * 64 + 32);
    next_base = 2048 * 128 + 64;
    add_table_auto(2, 1, FMT_BF16, 128, 4, 4096);
    add_table_auto(3, 2, FMT_FP32, 16, 1, 4096);
    add_table_auto(4, 3, FMT_FP16, 64, 2, 4096);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    u_ctl.window_open();
    stream_tenant(0, slow_tables[0], 16, 2048, 64);
    stream_tenant(4, slow_tables[1], 16, 2048, 64);
    stream_tenant(1, tables[0], 8);
    stream_tenant(2, tables[1], 4);
    stream_tenant(3, tables[2], 1);
    repeat (3000) @(posedge clk);
    require_progress("queue_room", others, 16384);
    finish_pick_test();
  endtask

  // Tenant 0's INT4 rows of 112 elements take four cycles each in the reduction and are all row
  // hits over both subchannels, so the return buffer fills. Tenants 1 and 2 stay backlogged on
  // FP32 and BF16 rows and tenant 3 sends one-row bags and end-only packets, each of which needs a
  // return buffer entry too.
  task automatic test_pick_buffer_room();
    localparam int BLOCK = 1 << 20;
    int unsigned slow_tables[$] = '{1};
    int unsigned tables[2][$] = '{'{2}, '{3}};
    int unsigned others[$] = '{0, 1, 2, 3};
    watchdog_cycles = 80000;
    start_rank();
    set_tenant(0, 1, 8, 0, 16, 0, 8);
    for (int t = 1; t < 4; t++) set_tenant(t, 1 + t, 4, 16 * t, 16, 4 + 4 * t, 4);
    add_table(1, 0, FMT_INT4, 112, 1, 512, BLOCK);
    add_table_auto(2, 1, FMT_FP32, 16, 1, 4096);
    add_table_auto(3, 2, FMT_BF16, 128, 4, 4096);
    add_table_auto(4, 3, FMT_FP16, 32, 1, 256);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    u_ctl.window_open();
    stream_tenant(0, slow_tables, 32);
    stream_tenant(1, tables[0], 8);
    stream_tenant(2, tables[1], 4);
    senders++;
    fork
      begin
        while (!stop_traffic && !ended) begin
          cnmp_tb_bag bag = new_bag(3, 4, $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 3) == 0);
          cnmp_tb_packet packets[$];
          int unsigned counts[$];
          counts.push_back(bag.rows.size());
          if (bag.rows.size() != 0 && $urandom_range(0, 1) == 0) counts.push_back(0);
          claim_slot(bag);
          packets_sized(bag, counts, packets);
          send_together(packets);
          repeat ($urandom_range(0, 30)) @(posedge clk);
        end
        senders--;
      end
    join_none
    repeat (3000) @(posedge clk);
    require_progress("buffer_room", others, 16384);
    finish_pick_test();
  endtask

  // ECC IN A PARAMETER BURST
  // Two flipped bits in the parameter burst of INT8 and INT4 rows of two and three bursts, in a
  // beat holding scale or bias and in one that does not. Every chunk of a default bag and every
  // term from the poisoned row on must carry error with cause 3.
  task automatic read_poisoned_bag(cnmp_tb_bag bag, int unsigned poisoned);
    status_t st;
    int unsigned popped = 0;
    longint start;
    wait_complete(bag);
    if (!bag.det) begin
      for (int c = 0; c < bag.chunks; c++) read_checked(bag, c, 1, 0);
    end else begin
      start = cycle;
      while (popped < bag.rows.size() && cycle - start < 4000 && !ended) begin
        u_ctl.status_read(st);
        for (int j = 0; j < st.term_avail[bag.slot]; j++) begin
          for (int c = 0; c < bag.chunks; c++) read_checked(bag, c, popped >= poisoned, popped);
          popped++;
        end
        repeat (8) @(posedge clk);
      end
      require(popped == bag.rows.size(), $sformatf("%s: %0d of %0d terms read", bag.describe(), popped,
                                                   bag.rows.size()));
    end
    start = cycle;
    do begin
      repeat (8) @(posedge clk);
      u_ctl.status_read(st);
    end while (!st.slot_free[bag.slot] && cycle - start < 1000 && !ended);
    require(st.slot_free[bag.slot], $sformatf("%s: slot not free after its last read", bag.describe()));
    finish_bag(bag);
  endtask

  task automatic read_checked(cnmp_tb_bag bag, int unsigned chunk, bit flagged, int unsigned term);
    pkt_rd_req_t req = '0;
    rsp_hdr_t hdr;
    line_t payload;
    string msg;
    req.kind = RD_CHUNK;
    req.rank_slot = RSLOT_W'(bag.slot);
    req.chunk = CHUNK_W'(chunk);
    u_ctl.read_chunk(bag.slot, chunk, hdr, payload);
    msg = model.check_response(req, hdr, payload);
    if (msg != "") tb_fail($sformatf("%s: %s", bag.describe(), msg));
    if (bag.det)
      require(hdr.rsp_type == RSP_CHUNK && hdr.term_seq == term, $sformatf("%s: chunk %0d gave type %0d term %0d, expected term %0d",
                                                                           bag.describe(), chunk, hdr.rsp_type, hdr.term_seq, term));
    if (flagged)
      require(hdr.rsp_type == RSP_CHUNK && hdr.error && hdr.cause == CAUSE_ECC,
              $sformatf("%s: chunk %0d of term %0d gave type %0d error %0d cause %0d, expected error with cause %0d",
                        bag.describe(), chunk, term, hdr.rsp_type, hdr.error, hdr.cause, CAUSE_ECC));
  endtask

  task automatic test_ecc_param_burst();
    int unsigned tables[4] = '{1, 2, 3, 4};
    int unsigned clean_tables[$] = '{5};
    int unsigned poisoned_rows[4][$];
    watchdog_cycles = 60000;
    start_rank();
    plain_tenants(3, 4, 16);
    add_table_auto(1, 0, FMT_INT8, 112, 2, 64);
    add_table_auto(2, 1, FMT_INT8, 64, 3, 64);
    add_table_auto(3, 0, FMT_INT4, 256, 3, 64);
    add_table_auto(4, 1, FMT_INT4, 96, 2, 64);
    add_table_auto(5, 2, FMT_INT8, 112, 2, 64);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;

    // Rows 0 to 3 poisoned in a beat of scale or bias, rows 4 to 7 in another beat
    foreach (tables[n]) begin
      int unsigned last_burst = model.tables[tables[n]].row_bursts - 1;
      for (int r = 0; r < 8; r++) begin
        int unsigned beat = $urandom_range(0, 13);
        if (r < 4) beat = model.tables[tables[n]].fmt == FMT_INT8 ? 14 + r % 2 : 15;
        u_ctl.inject_ecc(tables[n], r, last_burst, beat, 2);
        poisoned_rows[n].push_back(r);
      end
    end
    u_ctl.window_open();
    stream_tenant(2, clean_tables, 3);

    // Poisoned row first, in the middle or last, in both modes, while tenant 2 reads clean rows
    foreach (tables[n])
      for (int k = 0; k < 6; k++) begin
        cnmp_tb_bag bag;
        cnmp_tb_packet packets[$];
        int unsigned length = $urandom_range(1, 6);
        int unsigned at = k % 3 == 0 ? 0 : k % 3 == 1 ? length / 2 : length - 1;
        bag = new_bag(model.tables[tables[n]].owner, tables[n], 0, $urandom_range(0, 1), k >= 3);
        for (int j = 0; j < length; j++)
          add_row(bag, j == at ? LROW_W'(poisoned_rows[n][$urandom_range(0, 7)]) : LROW_W'($urandom_range(8, 63)));
        begin_manual_bag(bag, packets);
        foreach (packets[i]) u_ctl.send_instr(packets[i]);
        end_manual_sends(bag, packets);
        read_poisoned_bag(bag, at);
      end

    stop_traffic = 1;

    // Clean bags on the same tables afterwards
    foreach (tables[n]) for (int k = 0; k < 4; k++) begin
      cnmp_tb_bag bag = new_bag(model.tables[tables[n]].owner, tables[n], 0, $urandom_range(0, 1), k % 2 == 1);
      repeat ($urandom_range(1, 6)) add_row(bag, LROW_W'($urandom_range(8, 63)));
      plan_bag(bag);
    end
    run_plan(2);
    final_checks();
  endtask
