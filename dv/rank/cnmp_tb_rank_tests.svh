  // COMMON STIMULUS
  function automatic void random_shape(output fmt_e fmt, output int unsigned dim,
                                       output int unsigned row_bursts);
    fmt = fmt_e'($urandom_range(0, 4));
    dim = 16 * $urandom_range(1, 16);
    row_bursts = min_row_bursts(fmt, dim) + $urandom_range(0, 2);
    if (row_bursts > 16) row_bursts = 16;
  endfunction

  function automatic cnmp_tb_bag random_bag(int unsigned tenant, int unsigned table_id, int unsigned max_rows,
                                            int unsigned weighted_pct = 50, int unsigned det_pct = 25);
    cnmp_tb_bag bag;
    bit det = $urandom_range(0, 99) < det_pct;
    bag = new_bag(tenant, table_id, $urandom_range(0, max_rows), $urandom_range(0, 99) < weighted_pct, det);
    return bag;
  endfunction

  // Plain tenants: weight 1, the given quota and depth, mailbox regions and slots packed in order.
  task automatic plain_tenants(int unsigned count, int unsigned quota, int unsigned depth);
    for (int t = 0; t < count; t++) set_tenant(t, 1, quota, depth * t, depth, quota * t, quota);
  endtask

  task automatic open_and_run(int unsigned gap = 0);
    u_ctl.wait_writes_done();
    u_ctl.window_open();
    run_plan(gap);
  endtask

  // Bags generated on the fly until stop_traffic is set.
  bit stop_traffic;
  int unsigned traffic_rows;

  task automatic stream_tenant(int unsigned tenant, int unsigned tables[$], int unsigned rows,
                               int unsigned row_stride = 1, int unsigned row_range = 0);
    senders++;
    fork
      begin
        while (!stop_traffic && !ended) begin
          cnmp_tb_bag bag;
          bag = new_bag(tenant, tables[$urandom_range(0, tables.size() - 1)], 0);
          for (int i = 0; i < rows; i++) begin
            int unsigned range = row_range != 0 ? row_range : model.tables[bag.table_id].rows / row_stride;
            add_row(bag, LROW_W'(row_stride * $urandom_range(0, range - 1)));
          end
          bag.random_split = 0;
          senders_busy[tenant] = 1;
          send_bag(bag);
          senders_busy[tenant] = 0;
        end
        senders--;
      end
    join_none
  endtask

  // SMOKE, ONE BAG, FORMATS
  task automatic test_smoke();
    watchdog_cycles = 10000;
    start_rank();
    set_tenant(0, 1, 2, 0, 8, 0, 2);
    add_table_auto(1, 0, FMT_FP32, 32, 2, 64);
    u_ctl.wait_writes_done();
    for (int i = 0; i < 20; i++) plan_bag(new_bag(0, 1, $urandom_range(1, 8)));
    open_and_run();
    final_checks();
  endtask

  task automatic test_one_bag();
    watchdog_cycles = 10000;
    start_rank();
    set_tenant(0, 1, 2, 0, 8, 0, 2);
    add_table_auto(3, 0, FMT_FP32, 64, 4, 32);
    u_ctl.wait_writes_done();
    plan_bag(new_bag(0, 3, 6));
    open_and_run();
    final_checks();
  endtask

  task automatic test_formats();
    int unsigned owner[$];
    watchdog_cycles = 40000;
    start_rank();
    plain_tenants(4, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 16, 1, 200);
    add_table_auto(2, 1, FMT_FP32, 256, 16, 100);
    add_table_auto(3, 2, FMT_FP16, 128, 4, 200);
    add_table_auto(4, 3, FMT_FP16, 48, 2, 200);
    add_table_auto(5, 0, FMT_BF16, 256, 8, 200);
    add_table_auto(6, 1, FMT_BF16, 16, 1, 200);
    add_table_auto(7, 2, FMT_INT8, 240, 4, 200);
    add_table_auto(8, 3, FMT_INT8, 32, 1, 200);
    add_table_auto(9, 0, FMT_INT4, 256, 3, 200);
    add_table_auto(10, 1, FMT_INT4, 96, 1, 200);
    u_ctl.wait_writes_done();
    for (int n = 1; n <= 10; n++)
      for (int weighted = 0; weighted < 2; weighted++)
        for (int det = 0; det < 2; det++)
          for (int i = 0; i < 3; i++)
            plan_bag(new_bag(model.tables[n].owner, n, $urandom_range(0, 10), weighted[0], det[0]));
    u_ctl.window_random(300, 1500, 5, 200);
    run_plan(4);
    u_ctl.window_hold_open();
    final_checks();
  endtask

  task automatic test_row_sizes();
    watchdog_cycles = 30000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 16, 1, 300);
    add_table_auto(2, 1, FMT_BF16, 32, 1, 300);
    add_table_auto(3, 0, FMT_INT4, 16, 1, 300);
    add_table_auto(4, 1, FMT_FP32, 256, 16, 100);
    add_table_auto(5, 0, FMT_INT8, 256, 16, 100);
    add_table_auto(6, 1, FMT_BF16, 256, 16, 100);
    add_table_auto(7, 0, FMT_INT4, 64, 16, 100);
    u_ctl.wait_writes_done();
    for (int n = 1; n <= 7; n++)
      for (int i = 0; i < 8; i++) plan_bag(random_bag(model.tables[n].owner, n, 8));
    open_and_run(2);
    final_checks();
  endtask

  // ADDRESS MAP
  // Rows start one burst short of a page end, so that every row crosses a page or a subchannel.
  task automatic test_page_cross();
    int unsigned col_bits[3] = '{1, 2, 3};
    watchdog_cycles = 30000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table(1, 0, FMT_FP32, 256, 16, 60, alloc_region(60 * 16, 8, 7));
    add_table(2, 1, FMT_INT8, 112, 3, 200, alloc_region(200 * 3, 8, 5));
    add_table(3, 0, FMT_BF16, 64, 2, 200, alloc_region(200 * 2, 8, 1));
    u_ctl.wait_writes_done();
    foreach (col_bits[i]) begin
      u_ctl.reg_write(16'h0010, col_bits[i]);
      u_ctl.wait_writes_done();
      for (int n = 1; n <= 3; n++)
        for (int k = 0; k < 6; k++) plan_bag(random_bag(model.tables[n].owner, n, 6));
      open_and_run(2);
      u_ctl.window_close();
      u_ctl.settle(2000, $sformatf("col_bits %0d", col_bits[i]));
    end
    u_ctl.window_open();
    final_checks();
  endtask

  // Design review R2: one-row bags whose second burst sits behind a full queue on the other
  // subchannel. With col_bits 1, row 64k of table 1 is read from subchannel 0 and then from bank 0
  // of subchannel 1, where table 2's rows 128j all miss in the same bank.
  task automatic test_one_row_bags();
    watchdog_cycles = 40000;
    start_rank();
    u_ctl.reg_write(16'h0010, 1);
    set_tenant(0, 1, 4, 0, 16, 0, 4);
    set_tenant(1, 1, 4, 16, 16, 4, 4);
    add_table(1, 0, FMT_FP32, 32, 2, 64 * 48, 1);
    add_table(2, 1, FMT_FP32, 16, 1, 128 * 256, 2 + 128 * 64);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    for (int i = 0; i < 12; i++) begin
      cnmp_tb_bag bag = new_bag(1, 2, 0);
      for (int k = 0; k < 16; k++) add_row(bag, LROW_W'(128 * $urandom_range(0, 255)));
      plan_bag(bag);
    end
    for (int i = 0; i < 48; i++) begin
      cnmp_tb_bag bag = new_bag(0, 1, 0, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
      add_row(bag, i % 4 == 3 ? LROW_W'($urandom_range(0, 64 * 48 - 1)) : LROW_W'(64 * $urandom_range(0, 47)));
      plan_bag(bag);
    end
    u_ctl.window_open();
    start_senders();
    wait_senders();
    wait_bags_done();
    final_checks();
  endtask

  // Design review R2 with the slow read queue full. With col_bits 1, tenant 1's rows 128j of table
  // 2 all miss in bank 0 of bank group 0 on subchannel 1 and keep that queue backlogged. Tenant 0's
  // one-row bags use row 64k of table 1, read on subchannel 0 and then in that bank, or row 64k+1,
  // read in the opposite order. Their rows are distinct, so each completion can be held against
  // the reads of its own bursts.
  task automatic test_one_row_full_queue();
    int unsigned tables[$];
    cnmp_tb_bag bags[$];
    int unsigned behind_full = 0;
    longint backlog_min = -1;
    longint wait_max = 0;
    watchdog_cycles = 80000;
    start_rank();
    u_ctl.reg_write(16'h0010, 1);
    set_tenant(0, 1, 4, 0, 16, 0, 4);
    set_tenant(1, 8, 8, 16, 32, 4, 8);
    add_table(1, 0, FMT_FP32, 32, 2, 64 * 48, 1);
    add_table(2, 1, FMT_FP32, 16, 1, 128 * 256, 2 + 128 * 64);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    tables.push_back(2);
    u_ctl.window_open();
    stream_tenant(1, tables, 16, 128, 256);
    repeat (1500) @(posedge clk);

    for (int i = 0; i < 48; i++) begin
      cnmp_tb_bag bag = new_bag(0, 1, 0, $urandom_range(0, 1), i % 4 == 3);
      add_row(bag, LROW_W'(64 * i + i % 2));
      bag.random_split = 0;
      bag.distinct_rows = 1;
      plan_bag(bag);
      bags.push_back(bag);
    end
    start_senders();
    foreach (bags[i]) while (!bags[i].done && !ended) @(posedge clk);
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();

    foreach (bags[i]) begin
      int unsigned first = model.burst_address(1, bags[i].rows[0], 0);
      longint gap = read_last_cycle[first + 1] - read_last_cycle[first];
      if (gap < 0) gap = -gap;
      if (gap > wait_max) wait_max = gap;
      if (backlog_min < 0 || longint'(bags[i].backlog[1]) < backlog_min) backlog_min = bags[i].backlog[1];
      if (bags[i].backlog[1] >= RQ_ENTRIES) behind_full++;
    end
    tb_measure_int("rank_one_row_full_queue_bags_behind_full_queue", behind_full);
    tb_measure_int("rank_one_row_full_queue_backlog_min", backlog_min);
    tb_measure_int("rank_one_row_full_queue_burst_gap_max", wait_max);
    require(behind_full >= 40, $sformatf("only %0d of 48 bags started with %0d bursts ahead on subchannel 1",
                                         behind_full, RQ_ENTRIES));
  endtask

  // BAG SHAPES
  task automatic test_bags32();
    watchdog_cycles = 30000;
    start_rank();
    set_tenant(0, 3, 32, 0, 64, 0, 32);
    add_table_auto(1, 0, FMT_BF16, 64, 2, 1000);
    u_ctl.wait_writes_done();
    collect_enable = 0;
    for (int i = 0; i < 32; i++) begin
      bit det = $urandom_range(0, 3) == 0;
      plan_bag(new_bag(0, 1, $urandom_range(1, det ? 16 : 24), $urandom_range(0, 1), det));
    end
    u_ctl.window_open();
    start_senders();
    wait_senders();
    foreach (active[s]) require(active[s] != null, $sformatf("slot %0d holds no bag with 32 in flight", s));
    u_ctl.settle(6000, "32 bags in flight");
    collect_enable = 1;
    wait_bags_done();
    for (int i = 0; i < 32; i++) plan_bag(random_bag(0, 1, 16));
    run_plan();
    final_checks();
  endtask

  task automatic test_repeat_index();
    watchdog_cycles = 20000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 32, 2, 100);
    add_table_auto(2, 0, FMT_INT8, 48, 1, 50);
    add_table_auto(3, 1, FMT_BF16, 64, 2, 30);
    u_ctl.wait_writes_done();
    for (int i = 0; i < 30; i++) begin
      int unsigned table_id = $urandom_range(1, 3);
      int unsigned tenant = model.tables[table_id].owner;
      int unsigned rows = model.tables[table_id].rows;
      logic [LROW_W-1:0] pool[3];
      cnmp_tb_bag bag = new_bag(tenant, table_id, 0, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
      foreach (pool[k]) pool[k] = $urandom_range(0, rows - 1);
      case (i % 4)
        0: repeat (2) add_row(bag, pool[0]);
        1: begin
          add_row(bag, pool[0]);
          add_row(bag, pool[1]);
          add_row(bag, pool[0]);
        end
        2: repeat (20) add_row(bag, pool[0]);
        default: repeat ($urandom_range(3, 12)) add_row(bag, pool[$urandom_range(0, 2)]);
      endcase
      plan_bag(bag);
    end
    open_and_run(3);
    final_checks();
  endtask

  task automatic test_empty_bags();
    watchdog_cycles = 20000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 16, 1, 100);
    add_table_auto(2, 1, FMT_BF16, 128, 4, 100);
    u_ctl.wait_writes_done();
    for (int t = 0; t < 2; t++)
      for (int i = 0; i < 30; i++) begin
        int unsigned pick = $urandom_range(0, 9);
        cnmp_tb_bag bag = new_bag(t, t + 1, pick < 4 ? 0 : $urandom_range(1, 5), $urandom_range(0, 1),
                                  $urandom_range(0, 2) == 0);
        bag.trailing_end = pick >= 4 && pick < 7;
        plan_bag(bag);
      end
    open_and_run(2);
    final_checks();
  endtask

  task automatic test_tenants16();
    watchdog_cycles = 50000;
    start_rank();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      fmt_e fmt;
      int unsigned dim, row_bursts;
      set_tenant(t, $urandom_range(1, 15), 2, 8 * t, 8, 2 * t, 2);
      random_shape(fmt, dim, row_bursts);
      add_table_auto(t + 1, t, fmt, dim, row_bursts, 200);
    end
    u_ctl.wait_writes_done();
    for (int t = 0; t < NUM_TENANTS; t++) for (int i = 0; i < 6; i++) plan_bag(random_bag(t, t + 1, 12));
    u_ctl.window_random(400, 2000, 5, 100);
    run_plan(8);
    u_ctl.window_hold_open();
    final_checks();
  endtask

  // ECC
  task automatic test_ecc_single();
    watchdog_cycles = 20000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 64, 4, 40);
    add_table_auto(2, 1, FMT_INT8, 48, 1, 40);
    add_table_auto(3, 0, FMT_BF16, 256, 8, 20);
    u_ctl.wait_writes_done();

    // Every beat position, then check bits, two beats of one burst and the unused bit 39
    for (int beat = 0; beat < 16; beat++) u_ctl.inject_ecc(1, beat, beat % 4, beat, 1);
    for (int k = 0; k < 7; k++) u_ctl.inject_ecc_bit(1, 20 + k, k % 4, 2 * k, 32 + k);
    u_ctl.inject_ecc(1, 30, 1, 3, 1);
    u_ctl.inject_ecc(1, 30, 1, 12, 1);
    for (int r = 0; r < 8; r++) u_ctl.inject_ecc(2, r, 0, 8 + r, 1);
    u_ctl.inject_ecc(2, 8, 0, 5, 0, 1);
    for (int r = 0; r < 4; r++) u_ctl.inject_ecc(3, r, 2 * r + 1, $urandom_range(0, 15), 1);

    for (int i = 0; i < 12; i++) begin
      cnmp_tb_bag bag = new_bag(0, 1, 0, $urandom_range(0, 1), i % 3 == 0);
      repeat ($urandom_range(1, 5)) add_row(bag, LROW_W'($urandom_range(0, 39)));
      plan_bag(bag);
    end
    for (int i = 0; i < 8; i++) plan_bag(new_bag(1, 2, $urandom_range(1, 6), $urandom_range(0, 1), i % 4 == 0));
    for (int i = 0; i < 4; i++) plan_bag(new_bag(0, 3, $urandom_range(1, 4), 0, 0));
    open_and_run(3);
    final_checks();
  endtask

  // Uncorrectable beats in a middle burst, an INT8 parameter burst and the last burst of a
  // deterministic bag, with clean bags of both tenants around them.
  task automatic test_ecc_double();
    cnmp_tb_bag bag;
    watchdog_cycles = 20000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 64, 4, 40);
    add_table_auto(2, 0, FMT_INT8, 112, 2, 40);
    add_table_auto(3, 1, FMT_FP16, 64, 2, 40);
    u_ctl.wait_writes_done();
    u_ctl.inject_ecc(1, 5, 2, 7, 2);
    u_ctl.inject_ecc(1, 6, 0, 0, 2);
    u_ctl.inject_ecc(1, 6, 0, 1, 1);
    u_ctl.inject_ecc(2, 3, 1, 15, 2);
    u_ctl.inject_ecc(3, 9, 1, 2, 2);

    for (int i = 0; i < 24; i++) begin
      int unsigned table_id = 1 + i % 3;
      bag = new_bag(model.tables[table_id].owner, table_id, 0, $urandom_range(0, 1), $urandom_range(0, 3) == 0);
      repeat ($urandom_range(1, 6)) add_row(bag, LROW_W'($urandom_range(10, 39)));
      case (i)
        4: begin
          bag.rows.delete();
          bag.weights.delete();
          add_row(bag, 1);
          add_row(bag, 2);
          add_row(bag, 5);
          add_row(bag, 7);
        end
        5: add_row(bag, 3);
        9: begin
          bag.det = 1;
          bag.rows.delete();
          bag.weights.delete();
          add_row(bag, 10);
          add_row(bag, 11);
          add_row(bag, 9);
        end
        12: begin
          bag.weighted = 1;
          bag.rows.delete();
          bag.weights.delete();
          add_row(bag, 6);
          add_row(bag, 12);
        end
        15: begin
          bag.det = 1;
          bag.rows.delete();
          bag.weights.delete();
          add_row(bag, 9);
          add_row(bag, 12);
        end
        default: ;
      endcase
      plan_bag(bag);
    end
    open_and_run(3);
    final_checks();
  endtask

  // BOUNDS AND OWNER
  task automatic test_bounds();
    cnmp_tb_bag bag;
    logic [LROW_W-1:0] bad_rows[4] = '{50, 51, 1000, 32'hFFFF_FFFF};
    watchdog_cycles = 20000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 32, 2, 50);
    add_table_auto(2, 1, FMT_BF16, 64, 2, 50);
    u_ctl.reg_write(16'h1000 + 16 * 9, table_cfg_word(0, 0, FMT_FP32, 32, 2));
    u_ctl.wait_writes_done();
    for (int i = 0; i < 30; i++) begin
      int unsigned tenant = i % 2;
      bag = new_bag(tenant, tenant + 1, $urandom_range(1, 5), $urandom_range(0, 1), $urandom_range(0, 3) == 0);
      case (i)
        2: add_row(bag, bad_rows[0]);
        4: begin
          bag.rows.delete();
          bag.weights.delete();
          add_row(bag, bad_rows[3]);
        end
        6: begin
          bag.det = 1;
          bag.rows.delete();
          bag.weights.delete();
          add_row(bag, 4);
          add_row(bag, bad_rows[1]);
          add_row(bag, 5);
        end
        8: bag = new_bag(0, 2, 3);
        10: bag = new_bag(0, 9, 2);
        12: begin
          bag.rows.delete();
          bag.weights.delete();
          add_row(bag, 49);
          add_row(bag, bad_rows[2]);
          add_row(bag, 0);
        end
        default: ;
      endcase
      plan_bag(bag);
    end
    open_and_run(3);
    final_checks();
  endtask

  // WINDOWS
  // Random closes plus closes triggered by an RD inside a 1 KiB row, default timing.
  task automatic test_window();
    int unsigned latency_max = 0;
    int unsigned open_max = 0;
    watchdog_cycles = 60000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 256, 16, 400);
    add_table_auto(2, 1, FMT_BF16, 128, 4, 2000);
    u_ctl.wait_writes_done();
    u_ctl.window_random(120, 500, 5, 60);
    fork
      begin
        while (!stop_traffic && !ended) begin
          repeat ($urandom_range(100, 400)) @(posedge clk);
          u_mon.mid_row_arm = !stop_traffic;
          while (u_mon.mid_row_arm && !ctl_rank_win_close && !ended) @(posedge clk);
          u_mon.mid_row_arm = 0;
        end
      end
    join_none
    while (u_mon.close_latency.size() < 30 && !ended) begin
      for (int i = 0; i < 20; i++) begin
        plan_bag(random_bag(0, 1, 6, 50, 20));
        plan_bag(random_bag(1, 2, 10, 50, 20));
      end
      run_plan(2);
    end
    stop_traffic = 1;
    u_mon.mid_row_arm = 0;
    u_ctl.window_hold_open();
    final_checks();

    foreach (u_mon.close_latency[i]) if (u_mon.close_latency[i] > latency_max) latency_max = u_mon.close_latency[i];
    foreach (u_mon.banks_open_at_release[i])
      if (u_mon.banks_open_at_release[i] > open_max) open_max = u_mon.banks_open_at_release[i];
    tb_measure_int("rank_window_closes", u_mon.close_latency.size());
    tb_measure_int("rank_close_to_last_command_max", latency_max);
    tb_measure_int("rank_banks_open_at_release_max", open_max);
    tb_measure_int("rank_window_mid_row_closes", mid_row_closes);
    tb_measure_int("rank_rows_across_windows", u_mon.rows_across_windows);
    require(mid_row_closes >= 5, $sformatf("only %0d closes inside a row", mid_row_closes));
    require(u_mon.rows_across_windows != 0, "no row was read across two windows");
    require(u_mon.close_latency.size() >= 20, $sformatf("only %0d window closes", u_mon.close_latency.size()));
    require(latency_max <= 48, $sformatf("last command %0d cycles after close, target 48", latency_max));
    require(open_max == 0, $sformatf("%0d banks open at release", open_max));
  endtask

  // Streams of 1 KiB rows from three tenants under random windows with the default timing set.
  task automatic test_window_close();
    int unsigned tables[NUM_TENANTS][$];
    int unsigned closes = 60;
    int unsigned latency_max = 0;
    int unsigned open_max = 0;
    int unsigned gap_min = 32'hFFFF_FFFF;
    watchdog_cycles = 80000;
    start_rank();
    plain_tenants(3, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 256, 16, 2000);
    add_table_auto(2, 1, FMT_BF16, 256, 16, 2000);
    add_table_auto(3, 2, FMT_INT8, 256, 16, 2000);
    for (int t = 0; t < 3; t++) tables[t].push_back(t + 1);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    reread_chunks = 0;

    // Bank state of both devices at every release
    fork
      begin
        bit released_q = 1;
        while (!ended) begin
          @(posedge clk);
          if (rank_ctl_win_released && !released_q) begin
            int unsigned open = g_dram[0].u_dram.open_banks() + g_dram[1].u_dram.open_banks();
            if (open > open_max) open_max = open;
          end
          released_q = rank_ctl_win_released;
        end
      end
    join_none

    u_ctl.window_random(150, 600, 5, 60);
    for (int t = 0; t < 3; t++) stream_tenant(t, tables[t], 4);
    while (u_mon.close_latency.size() < closes && !ended) @(posedge clk);
    stop_traffic = 1;
    u_ctl.window_hold_open();
    wait_senders();
    wait_bags_done();
    final_checks();

    foreach (u_mon.close_latency[i]) if (u_mon.close_latency[i] > latency_max) latency_max = u_mon.close_latency[i];
    foreach (u_mon.prea_to_release[i]) if (u_mon.prea_to_release[i] < gap_min) gap_min = u_mon.prea_to_release[i];
    tb_measure_int("rank_window_close_closes", u_mon.close_latency.size());
    tb_measure_int("rank_window_close_last_command_max", latency_max);
    tb_measure_int("rank_window_close_open_banks_max", open_max);
    tb_measure_int("rank_window_close_prea_to_release_min", gap_min);
    require(u_mon.close_latency.size() >= closes, $sformatf("only %0d window closes", u_mon.close_latency.size()));
    require(latency_max <= 48, $sformatf("last command %0d cycles after close, target 48", latency_max));
    require(open_max == 0, $sformatf("%0d banks open in the devices at release", open_max));
    require(gap_min >= DEFAULT_TIMING.t_rp, $sformatf("released %0d cycles after the later PREA, tRP %0d", gap_min,
                                                      DEFAULT_TIMING.t_rp));
  endtask

  // Corner case of the requirements: a window closing in the middle of a 1 KiB row. Every close
  // follows an RD of a middle burst of a 16-burst row.
  task automatic test_window_mid_row();
    int unsigned latency_max = 0;
    int unsigned open_max = 0;
    watchdog_cycles = 60000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 256, 16, 400);
    add_table_auto(2, 1, FMT_INT8, 256, 16, 400);
    u_ctl.wait_writes_done();
    u_mon.mid_row_min_bursts = 16;
    for (int i = 0; i < 30; i++) begin
      plan_bag(random_bag(0, 1, 4, 50, 30));
      plan_bag(random_bag(1, 2, 4, 50, 30));
    end

    fork
      while (!stop_traffic && !ended) begin
        u_ctl.window_open();
        repeat ($urandom_range(0, 200)) @(posedge clk);
        if (stop_traffic) break;
        u_mon.mid_row_arm = 1;
        while (u_ctl.win_state == u_ctl.WIN_OPEN && !stop_traffic && !ended) @(posedge clk);
        u_mon.mid_row_arm = 0;
        while (u_ctl.win_state == u_ctl.WIN_CLOSING && !ended) @(posedge clk);
        repeat ($urandom_range(1, 80)) @(posedge clk);
      end
    join_none
    run_plan(2);
    stop_traffic = 1;
    u_mon.mid_row_arm = 0;
    u_ctl.window_hold_open();
    final_checks();

    foreach (u_mon.close_latency[i]) if (u_mon.close_latency[i] > latency_max) latency_max = u_mon.close_latency[i];
    foreach (u_mon.banks_open_at_release[i])
      if (u_mon.banks_open_at_release[i] > open_max) open_max = u_mon.banks_open_at_release[i];
    tb_measure_int("rank_window_mid_row_closes", mid_row_closes);
    tb_measure_int("rank_window_mid_row_rows_across_windows", u_mon.rows_across_windows);
    tb_measure_int("rank_window_mid_row_last_command_max", latency_max);
    require(mid_row_closes >= 20, $sformatf("only %0d closes inside a row", mid_row_closes));
    require(u_mon.rows_across_windows >= 10, $sformatf("only %0d rows read across two windows",
                                                       u_mon.rows_across_windows));
    require(latency_max <= 48, $sformatf("last command %0d cycles after close, target 48", latency_max));
    require(open_max == 0, $sformatf("%0d banks open at release", open_max));
  endtask

  // Random windows with the controller's own activates and precharges between them. The default
  // timing set has tRC equal to tRAS plus tRP, so the controller may activate from the release on.
  task automatic test_window_handover();
    int unsigned wanted = 40;
    watchdog_cycles = 60000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_BF16, 128, 4, 2000);
    add_table_auto(2, 1, FMT_FP32, 256, 16, 400);
    u_ctl.wait_writes_done();
    u_ctl.handover_enable = 1;
    fork
      controller_handover();
    join_none
    u_ctl.window_random(100, 400, 1, 30);
    while (handovers < wanted && !ended) begin
      for (int i = 0; i < 10; i++) begin
        plan_bag(random_bag(0, 1, 8));
        plan_bag(random_bag(1, 2, 4));
      end
      run_plan(2);
    end
    u_ctl.handover_enable = 0;
    u_ctl.window_hold_open();
    final_checks();
    tb_measure_int("rank_window_handover_handovers", handovers);
    require(handovers >= wanted, $sformatf("only %0d handovers", handovers));
  endtask

  // RESET
  task automatic setup_reset_traffic();
    plain_tenants(2, 4, 16);
    add_table(1, 0, FMT_FP32, 64, 4, 200, 1000);
    add_table(2, 1, FMT_INT8, 112, 2, 200, 5000);
    u_ctl.wait_writes_done();
  endtask

  task automatic plan_reset_traffic(int unsigned bags);
    for (int i = 0; i < bags; i++) begin
      plan_bag(random_bag(0, 1, 10));
      plan_bag(random_bag(1, 2, 10));
    end
  endtask

  task automatic test_reset();
    status_t st;
    watchdog_cycles = 60000;
    start_rank();
    setup_reset_traffic();
    u_ctl.window_open();

    // Reset rank in the middle of traffic
    plan_reset_traffic(30);
    start_senders(2);
    repeat (1500) @(posedge clk);
    halt_senders();
    u_ctl.reset_rank(8'h5A);
    u_ctl.settle(4000, "after reset rank");
    wait_bags_done();
    plan_reset_traffic(10);
    run_plan(2);
    u_ctl.settle(4000, "traffic after reset rank");

    // rst_n in the middle of traffic, with the window open
    plan_reset_traffic(30);
    start_senders(2);
    repeat (1200) @(posedge clk);
    halt_senders();
    rank_reset_pulse(6);
    u_ctl.status_read(st);
    require(st.epoch == 0, $sformatf("epoch %0d after rst_n", st.epoch));
    u_ctl.reg_write(16'h0000, 32'($urandom_range(1, 31)));
    link_start();
    setup_reset_traffic();
    u_ctl.settle(2000, "after rst_n");
    plan_reset_traffic(15);
    open_and_run(2);
    final_checks();
  endtask

  // ABORTS
  task automatic begin_manual_bag(cnmp_tb_bag bag, ref cnmp_tb_packet packets[$]);
    while (slot_pool[bag.tenant].size() == 0) @(posedge clk);
    bag.slot = slot_pool[bag.tenant].pop_front();
    bag.started = 1;
    bag.manual = 1;
    active[bag.slot] = bag;
    packets_of(bag, packets);
  endtask

  task automatic end_manual_sends(cnmp_tb_bag bag, cnmp_tb_packet packets[$]);
    bag.sent_cycle = packets[packets.size()-1].sample_cycle;
    bag.sent_all = 1;
  endtask

  // Waits for a status that shows the slot complete, requested after the bag was sent.
  task automatic wait_complete(cnmp_tb_bag bag);
    status_t st;
    do begin
      repeat (8) @(posedge clk);
      u_ctl.status_read(st);
    end while (!st.slot_complete[bag.slot] && !ended);
  endtask

  task automatic test_abort();
    cnmp_tb_bag bag;
    cnmp_tb_packet packets[$];
    cnmp_tb_read rec;
    status_t st;
    watchdog_cycles = 40000;
    start_rank();
    plain_tenants(3, 4, 16);
    add_table_auto(1, 0, FMT_FP32, 32, 2, 100);
    add_table_auto(2, 1, FMT_BF16, 64, 2, 100);
    add_table_auto(3, 2, FMT_FP32, 16, 1, 100);
    u_ctl.wait_writes_done();
    u_ctl.window_open();
    for (int i = 0; i < 40; i++) plan_bag(random_bag(2, 3, 8));
    start_senders(20);

    // Abort slot between the first and the last packet
    bag = new_bag(0, 1, 40);
    begin_manual_bag(bag, packets);
    u_ctl.send_instr(packets[0]);
    u_ctl.abort_slot(0, bag.slot);
    for (int i = 1; i < packets.size(); i++) u_ctl.send_instr(packets[i]);
    end_manual_sends(bag, packets);

    // Abort slot after the last packet, before any read
    bag = new_bag(0, 1, 12, 1);
    begin_manual_bag(bag, packets);
    foreach (packets[i]) u_ctl.send_instr(packets[i]);
    end_manual_sends(bag, packets);
    u_ctl.abort_slot(0, bag.slot);

    // Abort tenant with rows in flight and a bag without its last packet
    for (int i = 0; i < 2; i++) begin
      bag = new_bag(1, 2, 16);
      begin_manual_bag(bag, packets);
      foreach (packets[i]) u_ctl.send_instr(packets[i]);
      end_manual_sends(bag, packets);
    end
    bag = new_bag(1, 2, 30);
    begin_manual_bag(bag, packets);
    u_ctl.send_instr(packets[0]);
    bag.sent_all = 1;
    bag.sent_cycle = packets[0].sample_cycle;
    u_ctl.abort_tenant(1);
    do begin
      repeat (16) @(posedge clk);
      u_ctl.status_read(st);
    end while (!st.tenant_idle[1] && !ended);

    // Abort slot in the cycle of a chunk read of the complete slot
    bag = new_bag(1, 2, 6);
    begin_manual_bag(bag, packets);
    foreach (packets[i]) u_ctl.send_instr(packets[i]);
    end_manual_sends(bag, packets);
    wait_complete(bag);
    begin
      cnmp_tb_packet abort_packet = new;
      abort_packet.hdr = control_hdr(PKT_ABORT_SLOT, 1, bag.slot);
      @(posedge clk);
      issue_chunk_read(bag, 0, 0, 0);
      pkt_queue.push_back(abort_packet);
      while (!abort_packet.sent) @(posedge clk);
    end

    wait_senders();
    wait_bags_done();
    u_ctl.settle(3000, "after aborts");
    for (int i = 0; i < 10; i++) begin
      plan_bag(random_bag(0, 1, 8));
      plan_bag(random_bag(1, 2, 8));
    end
    run_plan(2);
    final_checks();
  endtask

  // TABLES THAT ARE NOT VALID
  // Reads every chunk of a manual bag on a table that is not valid, a few past any count and
  // some twice. Each must be flagged and checked against the model, and the slot must stay in
  // use with its partial or head term until abort slot frees it.
  task automatic hold_until_abort(cnmp_tb_bag bag, int unsigned reads);
    status_t st;
    status_t after;
    int unsigned terms;
    longint start;
    wait_complete(bag);
    repeat (100) @(posedge clk);
    u_ctl.status_read(st);
    terms = st.term_avail[bag.slot];
    for (int i = 0; i < reads; i++) begin
      pkt_rd_req_t req = '0;
      rsp_hdr_t hdr;
      line_t payload;
      string msg;
      req.kind = RD_CHUNK;
      req.rank_slot = RSLOT_W'(bag.slot);
      req.chunk = CHUNK_W'(i < 16 ? i : $urandom_range(0, 15));
      u_ctl.read_chunk(bag.slot, req.chunk, hdr, payload);
      msg = model.check_response(req, hdr, payload);
      if (msg != "") tb_fail($sformatf("%s: %s", bag.describe(), msg));
      require(hdr.rsp_type == RSP_CHUNK && hdr.error && hdr.cause == CAUSE_OWNER,
              $sformatf("%s: read %0d of chunk %0d gave type %0d error %0d cause %0d, expected a chunk flagged with cause %0d",
                        bag.describe(), i, req.chunk, hdr.rsp_type, hdr.error, hdr.cause, CAUSE_OWNER));
      if (bag.det) require(hdr.term_seq == 0, $sformatf("%s: term %0d read, no term may be popped", bag.describe(),
                                                         hdr.term_seq));
    end
    repeat (20) @(posedge clk);
    u_ctl.status_read(after);
    require(!after.slot_free[bag.slot] && after.slot_complete[bag.slot],
            $sformatf("%s: slot free %0d complete %0d after %0d reads, expected still in use and complete",
                      bag.describe(), after.slot_free[bag.slot], after.slot_complete[bag.slot], reads));
    require(after.term_avail[bag.slot] == terms, $sformatf("%s: %0d terms after the reads, %0d before", bag.describe(),
                                                           after.term_avail[bag.slot], terms));
    require(!after.tenant_idle[bag.tenant], $sformatf("%s: tenant idle while its slot is in use", bag.describe()));

    start = cycle;
    u_ctl.abort_slot(bag.tenant, bag.slot);
    do begin
      repeat (4) @(posedge clk);
      u_ctl.status_read(after);
    end while (!after.slot_free[bag.slot] && cycle - start < 400 && !ended);
    require(after.slot_free[bag.slot], $sformatf("%s: slot not free %0d cycles after abort slot", bag.describe(),
                                                 cycle - start));
    tb_measure_int("rank_invalid_table_free_cycles", int'(cycle - start));
  endtask

  task automatic test_invalid_table();
    cnmp_tb_bag bag;
    cnmp_tb_packet packets[$];
    int unsigned never = 20;
    int unsigned cleared = 21;
    watchdog_cycles = 60000;
    start_rank();
    plain_tenants(2, 4, 16);
    add_table_auto(1, 0, FMT_BF16, 64, 2, 100);
    add_table_auto(2, 1, FMT_FP32, 32, 2, 100);
    u_ctl.reg_write(16'h1000 + 16 * cleared, table_cfg_word(0, 1, FMT_FP16, 64, 2));
    u_ctl.wait_writes_done();
    u_ctl.window_open();

    // Traffic on valid tables all along
    for (int i = 0; i < 12; i++) plan_bag(random_bag(0, 1, 8));
    for (int i = 0; i < 12; i++) plan_bag(random_bag(1, 2, 8));
    start_senders(8);

    // Default bag on a table never written, read past its host length and twice
    bag = new_bag(0, never, 0);
    for (int r = 0; r < 5; r++) add_row(bag, r);
    begin_manual_bag(bag, packets);
    foreach (packets[i]) u_ctl.send_instr(packets[i]);
    end_manual_sends(bag, packets);
    hold_until_abort(bag, 20);

    // Deterministic bag: the head term is read again and again and never popped
    bag = new_bag(1, never, 0, 1, 1);
    for (int r = 0; r < 3; r++) add_row(bag, 7 * r);
    begin_manual_bag(bag, packets);
    foreach (packets[i]) u_ctl.send_instr(packets[i]);
    end_manual_sends(bag, packets);
    hold_until_abort(bag, 12);

    // A bag of one end-only packet has no row to refuse, and is flagged all the same
    bag = new_bag(0, never, 0);
    begin_manual_bag(bag, packets);
    foreach (packets[i]) u_ctl.send_instr(packets[i]);
    end_manual_sends(bag, packets);
    hold_until_abort(bag, 3);

    // Default bag on a table written with its valid bit clear, whose dim is not used
    bag = new_bag(1, cleared, 0, 1);
    for (int r = 0; r < 4; r++) add_row(bag, r);
    begin_manual_bag(bag, packets);
    foreach (packets[i]) u_ctl.send_instr(packets[i]);
    end_manual_sends(bag, packets);
    hold_until_abort(bag, 6);

    // The collector gives such bags up with abort slot, next to exact ones
    wait_senders();
    for (int i = 0; i < 6; i++) plan_bag(random_bag(0, never, 6));
    for (int i = 0; i < 6; i++) plan_bag(random_bag(1, cleared, 6));
    for (int i = 0; i < 6; i++) plan_bag(random_bag(0, 1, 8));
    run_plan(4);
    u_ctl.settle(3000, "after the bags on tables that are not valid");

    // Once software writes the table, its bags are exact again on the same slots
    add_table_auto(never, 0, FMT_INT8, 48, 1, 80);
    u_ctl.wait_writes_done();
    for (int i = 0; i < 10; i++) plan_bag(random_bag(0, never, 8));
    for (int i = 0; i < 10; i++) plan_bag(random_bag(1, 2, 8));
    run_plan(2);
    final_checks();
  endtask

  // PROTOCOL ERRORS
  task automatic test_errors();
    cnmp_tb_bag bag;
    cnmp_tb_packet packets[$];
    cnmp_tb_packet extra;
    longint stable;
    watchdog_cycles = 30000;
    start_rank();
    set_tenant(0, 1, 1, 0, 16, 0, 2);
    set_tenant(2, 1, 2, 16, 2, 2, 2);
    set_tenant(5, 1, 2, 24, 8, 4, 2);
    set_tenant(9, 1, 2, 32, 0, 6, 2);
    add_table_auto(1, 0, FMT_FP32, 32, 2, 100);
    add_table_auto(2, 2, FMT_FP32, 256, 16, 64);
    add_table_auto(3, 5, FMT_FP32, 16, 1, 100);
    add_table_auto(4, 9, FMT_FP32, 16, 1, 100);
    u_ctl.wait_writes_done();
    u_ctl.window_open();

    // Quota 1: a second first packet of the tenant is dropped
    bag = new_bag(0, 1, 20);
    begin_manual_bag(bag, packets);
    bag.manual = 0;
    u_ctl.send_instr(packets[0]);
    extra = new;
    extra.hdr = packets[0].hdr;
    extra.hdr.rank_slot = 1;
    extra.hdr.count = 1;
    extra.hdr.last = 1;
    extra.payload = 32'd3;
    u_ctl.send_instr(extra);

    // Packets without first for a free slot and for another tenant's slot
    extra = new;
    extra.hdr = packets[0].hdr;
    extra.hdr.rank_slot = 9;
    extra.hdr.first = 0;
    extra.hdr.count = 1;
    extra.payload = 32'd4;
    u_ctl.send_instr(extra);
    extra = new;
    extra.hdr = packets[0].hdr;
    extra.hdr.tenant = 5;
    extra.hdr.table_id = 3;
    extra.hdr.first = 0;
    extra.hdr.count = 1;
    extra.hdr.last = 1;
    extra.payload = 32'd5;
    u_ctl.send_instr(extra);
    for (int i = 1; i < packets.size(); i++) u_ctl.send_instr(packets[i]);
    end_manual_sends(bag, packets);

    // Depth 0
    extra = new;
    extra.hdr = control_hdr(PKT_INSTR, 9, 6);
    extra.hdr.table_id = 4;
    extra.hdr.first = 1;
    extra.hdr.last = 1;
    extra.hdr.count = 1;
    extra.payload = 32'd1;
    u_ctl.send_instr(extra, 1);
    wait_bags_done();
    u_ctl.settle(3000, "after dropped packets");

    // No room: with the window closed the rank stops taking rows and the FIFO of depth 2 fills
    u_ctl.window_close();
    for (int i = 0; i < 2; i++) begin
      bag = new_bag(2, 2, 48);
      bag.random_split = 0;
      plan_bag(bag);
    end
    start_senders();
    stable = cycle;
    while (cycle - stable < 600 && !ended) begin
      @(posedge clk);
      if (credits_free(2) != 0 || pkt_queue.size() != 0) stable = cycle;
    end
    extra = new;
    extra.hdr = control_hdr(PKT_INSTR, 2, 2);
    foreach (active[s]) if (active[s] != null && active[s].tenant == 2) extra.hdr.rank_slot = RSLOT_W'(s);
    extra.hdr.table_id = 2;
    extra.hdr.count = 1;
    extra.payload = 32'd7;
    extra.no_room = 1;
    u_ctl.send_instr(extra, 1);
    u_ctl.window_open();
    wait_senders();
    wait_bags_done();
    plan_bag(random_bag(5, 3, 6));
    plan_bag(random_bag(0, 1, 6));
    run_plan();
    final_checks();
  endtask

  // RANDOM
  task automatic test_random();
    int unsigned tenants = $urandom_range(2, 16);
    int unsigned mbx_next = 0;
    int unsigned slot_next = 0;
    int unsigned table_next = 1;
    int unsigned owned[NUM_TENANTS][$];
    int unsigned det_pct = probe_arg("det_pct", 25);
    watchdog_cycles = 80000;
    start_rank();
    specials = seed % 3 == 0;

    if (seed % 3 == 2) begin
      dram_timing_t timing;
      timing.t_rcd = 8'($urandom_range(6, 14));
      timing.t_rp = 8'($urandom_range(6, 14));
      timing.t_ras = 8'($urandom_range(12, 24));
      timing.t_rc = 8'(timing.t_ras + timing.t_rp + $urandom_range(0, 3));
      timing.t_ccd_s = 8'($urandom_range(2, 3));
      timing.t_ccd_l = 8'(timing.t_ccd_s + $urandom_range(0, 2));
      timing.t_rrd_s = 8'($urandom_range(2, 4));
      timing.t_rrd_l = 8'(timing.t_rrd_s + $urandom_range(0, 2));
      timing.t_faw = 8'($urandom_range(8, 20));
      u_ctl.reg_write(16'h0004, {timing.t_rc, timing.t_ras, timing.t_rp, timing.t_rcd});
      u_ctl.reg_write(16'h0008, {timing.t_rrd_l, timing.t_rrd_s, timing.t_ccd_l, timing.t_ccd_s});
      u_ctl.reg_write(16'h000C, 32'(timing.t_faw));
    end
    u_ctl.reg_write(16'h0010, $urandom_range(1, 5));
    u_ctl.poll_interval = $urandom_range(4, 32);

    for (int t = 0; t < tenants; t++) begin
      int unsigned depth = $urandom_range(4, 128 / tenants < 12 ? 128 / tenants : 12);
      int unsigned quota = $urandom_range(1, 32 / tenants < 3 ? 32 / tenants : 3);
      int unsigned table_count = $urandom_range(1, 2);
      set_tenant(t, $urandom_range(1, 15), quota, mbx_next, depth, slot_next, quota);
      mbx_next += depth;
      slot_next += quota;
      for (int k = 0; k < table_count; k++) begin
        fmt_e fmt;
        int unsigned dim, row_bursts;
        random_shape(fmt, dim, row_bursts);
        add_table_auto(table_next, t, fmt, dim, row_bursts, $urandom_range(20, 500));
        owned[t].push_back(table_next++);
      end
    end
    u_ctl.wait_writes_done();

    // ECC errors on a few rows
    for (int i = 0; i < 12; i++) begin
      int unsigned table_id = $urandom_range(1, table_next - 1);
      u_ctl.inject_ecc(table_id, $urandom_range(0, model.tables[table_id].rows - 1),
                       $urandom_range(0, model.tables[table_id].row_bursts - 1), $urandom_range(0, 15),
                       i < 10 ? 1 : 2);
    end

    for (int t = 0; t < tenants; t++) begin
      int unsigned bag_count = $urandom_range(6, 14);
      for (int i = 0; i < bag_count; i++) begin
        int unsigned table_id = owned[t][$urandom_range(0, owned[t].size() - 1)];
        int unsigned pick = $urandom_range(0, 9);
        cnmp_tb_bag bag = new_bag(t, table_id, pick == 0 ? 0 : pick < 5 ? $urandom_range(1, 4) : $urandom_range(5, 30),
                                  $urandom_range(0, 1), $urandom_range(0, 99) < det_pct);
        if (bag.rows.size() > 1 && $urandom_range(0, 4) == 0) bag.rows[bag.rows.size()-1] = bag.rows[0];
        if ($urandom_range(0, 29) == 0) add_row(bag, model.tables[table_id].rows + $urandom_range(0, 9));
        bag.abort_mark = $urandom_range(0, 29) == 0;
        bag.trailing_end = $urandom_range(0, 9) == 0;
        plan_bag(bag);
      end
    end

    if ($urandom_range(0, 9) < 7) u_ctl.window_random(200, 3000, 5, 300);
    else u_ctl.window_open();
    run_plan($urandom_range(0, 8));
    u_ctl.window_hold_open();
    final_checks();
  endtask

  // TARGETS
  // Random indices over 16 tables of 256-byte BF16 rows, window open.
  task automatic test_bus_busy();
    int unsigned tables[NUM_TENANTS][$];
    real busy[NUM_SUBCH];
    watchdog_cycles = 300000;
    start_rank();
    plain_tenants(4, 8, 32);
    for (int n = 0; n < 16; n++) begin
      add_table_auto(n + 1, n / 4, FMT_BF16, 128, 4, 16384);
      tables[n/4].push_back(n + 1);
    end
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    reread_chunks = 0;
    u_ctl.window_open();
    for (int t = 0; t < 4; t++) stream_tenant(t, tables[t], 32);
    repeat (3000) @(posedge clk);
    u_mon.busy_start();
    repeat (200000) @(posedge clk);
    u_mon.busy_stop();
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      busy[s] = u_mon.busy_fraction(s);
      tb_measure($sformatf("rank_bus_busy_subch%0d", s), busy[s]);
      require(busy[s] >= 0.70, $sformatf("subchannel %0d data bus busy %0.3f, target 0.70", s, busy[s]));
    end
  endtask

  // Sixteen tenants with one table each, every mailbox FIFO kept full with 256-row bags, status
  // polls two to four cycles apart and device read latency 20. +bag_rows gives other bag lengths.
  task automatic test_bus_busy_long();
    localparam int SPAN = 200000;
    int unsigned bag_rows = probe_arg("bag_rows", 256);
    int unsigned tables[NUM_TENANTS][$];
    real busy[NUM_SUBCH];
    longint unsigned samples = 0;
    longint unsigned full_samples[NUM_TENANTS];
    longint unsigned backlog_sum[NUM_SUBCH];
    longint unsigned span_cycles = 0;
    int unsigned polls_before;
    int unsigned bags_before;
    real full_min = 1.0;
    watchdog_cycles = 320000;
    start_rank();
    plain_tenants(NUM_TENANTS, 2, 8);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      add_table_auto(t + 1, t, FMT_BF16, 128, 4, 65536);
      tables[t].push_back(t + 1);
    end
    u_ctl.wait_writes_done();
    set_read_latency(20);
    reread_chunks = 0;
    u_ctl.window_open();
    for (int t = 0; t < NUM_TENANTS; t++) stream_tenant(t, tables[t], bag_rows);

    // Poll spacing, and samples of the load at every status
    foreach (full_samples[t]) full_samples[t] = 0;
    foreach (backlog_sum[s]) backlog_sum[s] = 0;
    fork
      begin
        int unsigned seen_seq = last_status_seq;
        while (!stop_traffic && !ended) begin
          u_ctl.poll_interval = $urandom_range(1, 3);
          @(posedge clk);
          if (u_mon.busy_on) begin
            span_cycles++;
            for (int s = 0; s < NUM_SUBCH; s++) backlog_sum[s] += subch_sent[s] - subch_read[s];
            if (last_status_seq != seen_seq) begin
              samples++;
              for (int t = 0; t < NUM_TENANTS; t++) if (credits_free(t) == 0) full_samples[t]++;
            end
          end
          seen_seq = last_status_seq;
        end
      end
    join_none

    repeat (3000) @(posedge clk);
    polls_before = u_ctl.polls;
    bags_before = bags_done;
    u_mon.busy_start();
    repeat (SPAN) @(posedge clk);
    u_mon.busy_stop();
    stop_traffic = 1;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      busy[s] = u_mon.busy_fraction(s);
      tb_measure($sformatf("rank_bus_busy_long_subch%0d", s), busy[s]);
    end
    tb_measure("rank_bus_busy_long_poll_gap", real'(SPAN) / real'(u_ctl.polls - polls_before));
    tb_measure_int("rank_bus_busy_long_bags_done", bags_done - bags_before);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      real full = samples == 0 ? 0.0 : real'(full_samples[t]) / real'(samples);
      if (full < full_min) full_min = full;
    end
    tb_measure("rank_bus_busy_long_fifo_full_min", full_min);
    // The ports do not show read queue or return buffer occupancy. This mean counts bursts of
    // rows the mailbox has taken and not yet read, wherever they wait in the rank.
    for (int s = 0; s < NUM_SUBCH; s++)
      tb_measure($sformatf("rank_bus_busy_long_bursts_unread_subch%0d", s),
                 span_cycles == 0 ? 0.0 : real'(backlog_sum[s]) / real'(span_cycles));
    for (int s = 0; s < NUM_SUBCH; s++)
      require(busy[s] >= 0.70, $sformatf("subchannel %0d data bus busy %0.3f, target 0.70", s, busy[s]));
    wait_senders();
    wait_bags_done();
    final_checks();
  endtask

  // Design review R6: one- and two-row bags keep the accumulator banks busiest, because every
  // bag is folded and read back by the host while the next bursts are added.
  task automatic test_full_rate();
    int unsigned tables[NUM_TENANTS][$];
    real busy[NUM_SUBCH];
    watchdog_cycles = 300000;
    start_rank();
    plain_tenants(4, 8, 32);
    for (int n = 0; n < 16; n++) begin
      add_table_auto(n + 1, n / 4, FMT_BF16, 128, 4, 16384);
      tables[n/4].push_back(n + 1);
    end
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    reread_chunks = 0;
    u_ctl.window_open();
    for (int t = 0; t < 4; t++) stream_tenant(t, tables[t], t < 2 ? 1 : 2);
    repeat (3000) @(posedge clk);
    u_mon.busy_start();
    repeat (200000) @(posedge clk);
    u_mon.busy_stop();
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      busy[s] = u_mon.busy_fraction(s);
      tb_measure($sformatf("rank_full_rate_subch%0d", s), busy[s]);
      require(busy[s] >= 0.70, $sformatf("subchannel %0d data bus busy %0.3f, target 0.70", s, busy[s]));
    end
  endtask

  // Four tenants at weights 1, 2, 4 and 8, each streaming 48-row bags of 256-byte BF16 rows.
  task automatic start_weighted_streams(int unsigned weights[4]);
    int unsigned tables[NUM_TENANTS][$];
    start_rank();
    for (int t = 0; t < 4; t++) begin
      set_tenant(t, weights[t], 8, 32 * t, 32, 8 * t, 8);
      for (int k = 0; k < 2; k++) begin
        add_table_auto(1 + 2 * t + k, t, FMT_BF16, 128, 4, 16384);
        tables[t].push_back(1 + 2 * t + k);
      end
    end
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    reread_chunks = 0;
    u_ctl.window_open();
    for (int t = 0; t < 4; t++) stream_tenant(t, tables[t], 48);
    repeat (4000) @(posedge clk);
  endtask

  // Two back-to-back 65,536-cycle windows.
  task automatic test_fairness();
    int unsigned weights[4] = '{1, 2, 4, 8};
    real error_max = 0.0;
    watchdog_cycles = 260000;
    start_weighted_streams(weights);
    u_mon.share_start(65536);
    repeat (2 * 65536 + 2) @(posedge clk);
    u_mon.share_stop();
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();
    require(u_mon.share_windows.size() == 2, "fewer than two share windows");
    foreach (u_mon.share_windows[w]) begin
      int unsigned total = 0;
      for (int t = 0; t < 4; t++) total += u_mon.share_windows[w][t];
      for (int t = 0; t < 4; t++) begin
        real share = total == 0 ? 0.0 : real'(u_mon.share_windows[w][t]) / real'(total);
        real error = share - real'(weights[t]) / 15.0;
        if (error < 0.0) error = -error;
        if (error > error_max) error_max = error;
        tb_measure($sformatf("rank_fairness_window%0d_tenant%0d_share", w, t), share);
      end
    end
    tb_measure("rank_fairness_error_max", error_max);
    require(error_max <= 0.03, $sformatf("burst share off its weight share by %0.4f, target 0.03", error_max));
  endtask

  // Every 65,536-cycle window that starts on a 1,024-cycle step, over four windows' length.
  task automatic test_fairness_sliding();
    localparam int STEP = 1024;
    localparam int STEPS_PER_WINDOW = 65536 / STEP;
    localparam int SPAN_STEPS = 4 * STEPS_PER_WINDOW;
    int unsigned weights[4] = '{1, 2, 4, 8};
    longint unsigned sums[4];
    real error_max = 0.0;
    int unsigned worst_start = 0;
    int unsigned worst_tenant = 0;
    int unsigned windows = 0;
    watchdog_cycles = 300000;
    start_weighted_streams(weights);
    u_mon.share_start(STEP);
    repeat (SPAN_STEPS * STEP + 2) @(posedge clk);
    u_mon.share_stop();
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();

    require(u_mon.share_windows.size() >= SPAN_STEPS, $sformatf("only %0d steps of %0d cycles recorded",
                                                              u_mon.share_windows.size(), STEP));
    foreach (sums[t]) sums[t] = 0;
    foreach (u_mon.share_windows[k]) begin
      for (int t = 0; t < 4; t++) begin
        sums[t] += u_mon.share_windows[k][t];
        if (k >= STEPS_PER_WINDOW) sums[t] -= u_mon.share_windows[k-STEPS_PER_WINDOW][t];
      end
      if (k + 1 >= STEPS_PER_WINDOW) begin
        longint unsigned total = sums[0] + sums[1] + sums[2] + sums[3];
        windows++;
        for (int t = 0; t < 4; t++) begin
          real share = total == 0 ? 0.0 : real'(sums[t]) / real'(total);
          real error = share - real'(weights[t]) / 15.0;
          if (error < 0.0) error = -error;
          if (total == 0) error = 1.0;
          if (error > error_max) begin
            error_max = error;
            worst_start = (k + 1 - STEPS_PER_WINDOW) * STEP;
            worst_tenant = t;
          end
        end
      end
    end
    tb_measure_int("rank_fairness_sliding_windows", windows);
    tb_measure("rank_fairness_sliding_error_max", error_max);
    $display("worst window starts %0d cycles into the measurement, tenant %0d", worst_start, worst_tenant);
    require(windows >= 3 * STEPS_PER_WINDOW + 1, $sformatf("only %0d windows checked", windows));
    require(error_max <= 0.03, $sformatf("burst share off its weight share by %0.4f in the window at %0d, target 0.03",
                                         error_max, worst_start));
  endtask

  // Tenant 0 reads 64-byte rows and tenant 1 reads 1 KiB rows, both at weight 4 and backlogged.
  task automatic test_large_row_share();
    localparam int STEP = 8192;
    int unsigned small_tables[$];
    int unsigned large_tables[$];
    longint unsigned counts[2];
    int unsigned starved = 0;
    real share;
    real error;
    watchdog_cycles = 90000;
    start_rank();
    set_tenant(0, 4, 8, 0, 32, 0, 8);
    set_tenant(1, 4, 8, 32, 32, 8, 8);
    add_table_auto(1, 0, FMT_BF16, 32, 1, 16384);
    add_table_auto(2, 1, FMT_FP32, 256, 16, 4096);
    small_tables.push_back(1);
    large_tables.push_back(2);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    reread_chunks = 0;
    u_ctl.window_open();
    stream_tenant(0, small_tables, 32);
    stream_tenant(1, large_tables, 4);
    repeat (4000) @(posedge clk);
    u_mon.share_start(STEP);
    repeat (8 * STEP + 2) @(posedge clk);
    u_mon.share_stop();
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();

    counts[0] = 0;
    counts[1] = 0;
    foreach (u_mon.share_windows[k]) begin
      counts[0] += u_mon.share_windows[k][0];
      counts[1] += u_mon.share_windows[k][1];
      if (u_mon.share_windows[k][1] == 0) starved++;
    end
    share = counts[0] + counts[1] == 0 ? 0.0 : real'(counts[1]) / real'(counts[0] + counts[1]);
    error = share > 0.5 ? share - 0.5 : 0.5 - share;
    tb_measure("rank_large_row_share", share);
    tb_measure_int("rank_large_row_share_starved_steps", starved);
    require(u_mon.share_windows.size() == 8, "fewer than eight share steps");
    require(starved == 0, $sformatf("large-row tenant got no burst in %0d steps of %0d cycles", starved, STEP));
    require(error <= 0.03, $sformatf("large-row tenant's burst share %0.4f, weight share 0.5, target within 0.03",
                                     share));
  endtask

  // Tenant 0 streams all the time. Tenants 1 and 2 hold at most one packet each, so each of them
  // becomes backlogged again during the other's turn and is placed next in the round. Tenant 0
  // must still get at least its weight share among the three.
  task automatic test_reentry();
    localparam int WINDOW = 65536;
    int unsigned tables[3][$];
    longint unsigned total = 0;
    real share[3];
    watchdog_cycles = 90000;
    start_rank();
    set_tenant(0, 1, 8, 0, 16, 0, 8);
    set_tenant(1, 1, 8, 16, 1, 8, 8);
    set_tenant(2, 1, 8, 24, 1, 16, 8);
    for (int t = 0; t < 3; t++) begin
      add_table_auto(t + 1, t, FMT_BF16, 128, 4, 16384);
      tables[t].push_back(t + 1);
    end
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 4;
    reread_chunks = 0;
    u_ctl.window_open();
    stream_tenant(0, tables[0], 48);
    stream_tenant(1, tables[1], 2);
    stream_tenant(2, tables[2], 2);
    repeat (4000) @(posedge clk);
    u_mon.share_start(WINDOW);
    repeat (WINDOW + 2) @(posedge clk);
    u_mon.share_stop();
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();

    require(u_mon.share_windows.size() == 1, "no share window recorded");
    if (u_mon.share_windows.size() != 0) begin
      for (int t = 0; t < 3; t++) total += u_mon.share_windows[0][t];
      for (int t = 0; t < 3; t++) begin
        share[t] = total == 0 ? 0.0 : real'(u_mon.share_windows[0][t]) / real'(total);
        tb_measure($sformatf("rank_reentry_tenant%0d_share", t), share[t]);
      end
      require(share[0] >= 1.0 / 3.0 - 0.03, $sformatf("backlogged tenant's burst share %0.4f, weight share 0.3333",
                                                      share[0]));
    end
  endtask

  // Fifteen tenants backlogged at weight 15, then tenant 15 becomes active four times.
  typedef enum int {
    FIRST_BF16,
    FIRST_INT4,
    FIRST_ONE_BANK,  // tenant 0's rows all in one bank, the others random
    FIRST_ALL_ONE_BANK,  // every backlogged tenant's rows in that one bank
    FIRST_LARGE_ROWS  // 1 KiB rows for the others, and the new tenant's rows past its quantum
  } first_case_e;

  task automatic test_first_burst(first_case_e kind);
    int unsigned tables[NUM_TENANTS][$];
    longint latency_max = 0;
    string label;
    int unsigned arrivals = kind == FIRST_ALL_ONE_BANK ? 2 : 4;
    watchdog_cycles = kind == FIRST_ALL_ONE_BANK ? 250000 : 150000;
    start_rank();
    for (int t = 0; t < NUM_TENANTS; t++) set_tenant(t, t < 15 ? 15 : 1, 2, 8 * t, 8, 2 * t, 2);
    for (int t = 0; t < 15; t++) begin
      case (kind)
        FIRST_INT4: add_table_auto(t + 1, t, FMT_INT4, 256, 3, 4096);
        FIRST_LARGE_ROWS: add_table_auto(t + 1, t, FMT_FP32, 256, 16, 1024);
        FIRST_ALL_ONE_BANK: add_table(t + 1, t, FMT_BF16, 32, 1, 2048 * 64, 2048 * 64 * t);
        FIRST_ONE_BANK:
        if (t == 0) add_table(t + 1, t, FMT_BF16, 32, 1, 2048 * 64, 0);
        else add_table(t + 1, t, FMT_BF16, 128, 4, 4096, 2048 * 64 + 4096 * 4 * t);
        default: add_table_auto(t + 1, t, FMT_BF16, 128, 4, 4096);
      endcase
      tables[t].push_back(t + 1);
    end
    if (kind == FIRST_ALL_ONE_BANK) next_base = 2048 * 64 * 15;
    if (kind == FIRST_ONE_BANK) next_base = 2048 * 64 + 4096 * 4 * 16;
    // Eight-burst rows at weight 1 need four quanta, so four rounds without the early row.
    if (kind == FIRST_LARGE_ROWS) add_table_auto(16, 15, FMT_BF16, 256, 8, 2048);
    else add_table_auto(16, 15, FMT_BF16, 128, 4, 4096);
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = 8;
    u_ctl.window_open();
    for (int t = 0; t < 15; t++)
      if (kind == FIRST_ALL_ONE_BANK || (kind == FIRST_ONE_BANK && t == 0)) stream_tenant(t, tables[t], 8, 2048, 64);
      else stream_tenant(t, tables[t], 16);
    repeat (3000) @(posedge clk);

    for (int arrival = 0; arrival < arrivals; arrival++) begin
      cnmp_tb_bag bag = new_bag(15, 16, 4);
      first_armed[15] = 1;
      senders_busy[15] = 1;
      send_bag(bag);
      senders_busy[15] = 0;
      while (!bag.done && !ended) @(posedge clk);
      if (first_latency[15].size() != arrival + 1) tb_fail("new tenant's first burst not seen");
      else begin
        $display("arrival %0d: first burst after %0d cycles, bag done after %0d cycles", arrival,
                 first_latency[15][arrival], cycle - first_arm_cycle[15]);
        if (first_latency[15][arrival] > latency_max) latency_max = first_latency[15][arrival];
      end
      repeat ($urandom_range(1000, 2500)) @(posedge clk);
    end
    stop_traffic = 1;
    wait_senders();
    wait_bags_done();
    final_checks();
    case (kind)
      FIRST_INT4: label = "int4";
      FIRST_ONE_BANK: label = "one_bank";
      FIRST_ALL_ONE_BANK: label = "all_one_bank";
      FIRST_LARGE_ROWS: label = "large_rows";
      default: label = "bf16";
    endcase
    tb_measure_int({"rank_first_burst_", label, "_max"}, latency_max);
    require(latency_max <= 1500, $sformatf("first burst %0d cycles after the first packet, target 1500", latency_max));
  endtask

  // LINK TAG
  // Before the first reset rank the link tag is 0, and the rank drops instructions (credited
  // and counted as protocol errors) and ignores aborts. After link start the same traffic runs.
  task automatic test_link_tag();
    cnmp_tb_bag bag;
    cnmp_tb_packet packets[$];
    status_t st;
    int unsigned sent[2];
    logic [31:0] errors;
    watchdog_cycles = 40000;
    start_rank(0);
    plain_tenants(2, 2, 8);
    add_table_auto(1, 0, FMT_BF16, 64, 2, 100);
    add_table_auto(2, 1, FMT_FP32, 32, 2, 100);
    u_ctl.wait_writes_done();
    u_ctl.window_open();

    for (int i = 0; i < 6; i++) begin
      bag = new_bag(i % 2, i % 2 + 1, $urandom_range(1, 40), i >= 3);
      bag.slot = slot_pool[bag.tenant][i/2%2];
      packets_of(bag, packets);
      foreach (packets[k]) u_ctl.send_instr(packets[k]);
      sent[i%2] += packets.size();
    end
    u_ctl.abort_slot(0, slot_pool[0][0]);
    u_ctl.abort_tenant(1);
    u_ctl.wait_writes_done();
    repeat (300) @(posedge clk);
    u_ctl.status_read(st);
    require(st.epoch == 0, $sformatf("epoch %0d before link start", st.epoch));
    require(st.slot_free == '1, $sformatf("slots in use before link start: %08h", ~st.slot_free));
    require(reads_seen.size() == 0, $sformatf("%0d bursts read before link start", reads_seen.size()));
    u_ctl.settle(2000, "packets at link tag 0");
    for (int t = 0; t < 2; t++) begin
      u_ctl.reg_read(16'(16'h020C + 16 * t), errors);
      require(errors == sent[t], $sformatf("ERR_PROTOCOL[%0d] %0d after %0d packets at link tag 0", t,
                                           errors, sent[t]));
      require(st.credits[t] == CREDIT_W'(sent[t]), $sformatf("tenant %0d credits %0d after %0d packets",
                                                             t, st.credits[t], sent[t]));
    end

    link_start();
    u_ctl.settle(2000, "after link start");
    for (int i = 0; i < 12; i++) plan_bag(random_bag(i % 2, i % 2 + 1, 20));
    run_plan();
    final_checks();
  endtask

  // REGISTERS
  // Every register is read at its reset value, every writable one is written with random
  // data (reserved bits included) and read back, and writes to read-only and unmapped
  // addresses must change nothing. Expected values come from the model.
  function automatic void register_map(ref logic [15:0] writable[$], ref logic [15:0] read_only[$]);
    writable = {16'h0000, 16'h0004, 16'h0008, 16'h000C, 16'h0010};
    read_only.delete();
    for (int t = 0; t < NUM_TENANTS; t++) writable.push_back(16'(16'h0100 + 4 * t));
    for (int n = 0; n < NUM_TABLES; n++)
      for (int f = 0; f < 3; f++) writable.push_back(16'(16'h1000 + 16 * n + 4 * f));
    for (int t = 0; t < NUM_TENANTS; t++)
      for (int k = 0; k < 4; k++) read_only.push_back(16'(16'h0200 + 16 * t + 4 * k));
  endfunction

  task automatic check_registers(logic [15:0] addrs[$], string what);
    foreach (addrs[i]) u_ctl.reg_check(addrs[i], $sformatf("%s %04h", what, addrs[i]));
  endtask

  task automatic test_registers();
    logic [15:0] writable[$];
    logic [15:0] read_only[$];
    logic [15:0] unmapped[$];
    logic [31:0] value;
    watchdog_cycles = 200000;
    start_rank();
    register_map(writable, read_only);
    unmapped = {16'h0001, 16'h0002, 16'h0014, 16'h00FC, 16'h0140, 16'h01FC, 16'h0102, 16'h0300,
                16'h0FFC, 16'h100C, 16'h13FC, 16'h1400, 16'h8000, 16'hFFFC};

    // Status polls stop, so that no response is in flight when RANK_ID changes.
    u_ctl.poll_enable = 0;
    repeat (64) @(posedge clk);

    // Reset values, apart from RANK_ID which start_rank has set
    check_registers(writable, "reset value of");
    check_registers(read_only, "reset value of");

    // Two rounds of random data, read back after each
    for (int round = 0; round < 2; round++) begin
      foreach (writable[i]) u_ctl.reg_write(writable[i], $urandom);
      u_ctl.wait_writes_done();
      check_registers(writable, "read back of");
    end

    // Read-only and unmapped addresses
    foreach (read_only[i]) u_ctl.reg_write(read_only[i], $urandom);
    foreach (unmapped[i]) u_ctl.reg_write(unmapped[i], $urandom);
    u_ctl.wait_writes_done();
    check_registers(writable, "after writes elsewhere,");
    check_registers(read_only, "after a write to");
    foreach (unmapped[i]) begin
      u_ctl.reg_read(unmapped[i], value);
      require(value == 0, $sformatf("unmapped address %04h reads %08h", unmapped[i], value));
    end

    // Working settings again, then traffic with out-of-range rows so that counters move
    u_ctl.reg_write(16'h0004, {8'd27, 8'd18, 8'd9, 8'd9});
    u_ctl.reg_write(16'h0008, {8'd3, 8'd2, 8'd3, 8'd2});
    u_ctl.reg_write(16'h000C, 32'd10);
    u_ctl.reg_write(16'h0010, 32'd5);
    for (int n = 0; n < NUM_TABLES; n++) u_ctl.reg_write(16'(16'h1000 + 16 * n), 32'h0);
    plain_tenants(4, 2, 8);
    for (int t = 4; t < NUM_TENANTS; t++) set_tenant(t, 1, 0, 32 + 4 * t, 0, 0, 0);
    for (int t = 0; t < 4; t++) add_table_auto(t + 1, t, FMT_FP16, 32, 1, 50);
    u_ctl.wait_writes_done();
    u_ctl.poll_enable = 1;
    for (int i = 0; i < 24; i++) begin
      cnmp_tb_bag bag = new_bag(i % 4, i % 4 + 1, 0);
      int unsigned count = $urandom_range(1, 10);
      for (int k = 0; k < count; k++) add_row(bag, LROW_W'($urandom_range(0, 59)));
      plan_bag(bag);
    end
    open_and_run();
    final_checks();
    check_registers(read_only, "counter");
  endtask

  // PROBE
  // COVER POINTS
  // With the window closed the rank stops taking rows, so every tenant's FIFO fills to its
  // reserved depth and both read queues fill with the rows picked before.
  task automatic test_mailbox_depths();
    longint stable;
    longint start;
    watchdog_cycles = 60000;
    start_rank();
    plain_tenants(NUM_TENANTS, 2, 8);
    for (int t = 0; t < NUM_TENANTS; t++) add_table_auto(t + 1, t, FMT_FP32, 64, 4, 200);
    u_ctl.wait_writes_done();
    for (int t = 0; t < NUM_TENANTS; t++)
      for (int i = 0; i < 2; i++) begin
        cnmp_tb_bag bag = new_bag(t, t + 1, 96, i[0], t % 4 == 3);
        bag.random_split = 0;
        plan_bag(bag);
      end
    start_senders();

    // Full once no tenant has a credit left and nothing has moved for 600 cycles
    stable = cycle;
    start = cycle;
    while (cycle - stable < 600 && cycle - start < 20000 && !ended) begin
      @(posedge clk);
      if (pkt_queue.size() != 0) stable = cycle;
      for (int t = 0; t < NUM_TENANTS; t++) if (credits_free(t) != 0) stable = cycle;
    end
    for (int t = 0; t < NUM_TENANTS; t++)
      require(credits_free(t) == 0, $sformatf("tenant %0d holds %0d credits with the window closed", t,
                                              credits_free(t)));
    u_ctl.window_open();
    wait_senders();
    wait_bags_done();
    final_checks();
  endtask

  // One deterministic bag per dim, two rows longer than its term FIFO, read only once every
  // FIFO has filled.
  task automatic test_term_full();
    cnmp_tb_bag bags[$];
    longint start;
    bit full;
    watchdog_cycles = 60000;
    start_rank();
    plain_tenants(NUM_TENANTS, 2, 8);
    for (int t = 0; t < NUM_TENANTS; t++) add_table_auto(t + 1, t, FMT_FP32, 16 * (t + 1), t + 1, 100);
    u_ctl.wait_writes_done();
    collect_enable = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cnmp_tb_bag bag = new_bag(t, t + 1, 1024 / (16 * (t + 1)) + 2, t % 2 == 1, 1);
      bag.random_split = 0;
      plan_bag(bag);
      bags.push_back(bag);
    end
    u_ctl.window_open();
    start_senders();
    wait_senders();
    start = cycle;
    do begin
      repeat (64) @(posedge clk);
      full = 1;
      foreach (bags[i])
        if (last_status.term_avail[bags[i].slot] != TERM_COUNT_W'(1024 / (16 * (i + 1)))) full = 0;
    end while (!full && cycle - start < 20000 && !ended);
    foreach (bags[i])
      require(last_status.term_avail[bags[i].slot] == TERM_COUNT_W'(1024 / (16 * (i + 1))),
              $sformatf("dim %0d: term_avail %0d, expected a full FIFO of %0d", 16 * (i + 1),
                        last_status.term_avail[bags[i].slot], 1024 / (16 * (i + 1))));
    collect_enable = 1;
    wait_bags_done();
    final_checks();
  endtask

  // Rows of special values for each format. Kind 0 holds both zeros, 1 subnormals, 2
  // infinities, 3 NaNs (quiet and signaling) and 4 finite values that overflow once added,
  // weighted or dequantized.
  localparam logic [31:0] HUGE_WEIGHT = 32'h7F00_0000;  // 2^127
  localparam fmt_e FMT_ALL[5] = '{FMT_FP32, FMT_FP16, FMT_BF16, FMT_INT8, FMT_INT4};

  function automatic byte_vec_t special_row(fmt_e fmt, int unsigned dim, int unsigned row_bytes,
                                            int unsigned kind);
    byte_vec_t row = random_row(fmt, dim, row_bytes);
    logic [31:0] words32[4][4] = '{'{32'h0000_0000, 32'h8000_0000, 32'h0000_0000, 32'h8000_0000},
                                  '{32'h0000_0001, 32'h807F_FFFF, 32'h0040_0000, 32'h8000_0010},
                                  '{32'h7F80_0000, 32'hFF80_0000, 32'h7F80_0000, 32'hFF80_0000},
                                  '{32'h7FC0_0001, 32'h7F80_0001, 32'hFFC0_0000, 32'h7FA0_0000}};
    logic [15:0] words16[4][4] = '{'{16'h0000, 16'h8000, 16'h0000, 16'h8000},
                                  '{16'h0001, 16'h83FF, 16'h0200, 16'h8010},
                                  '{16'h7C00, 16'hFC00, 16'h7C00, 16'hFC00},
                                  '{16'h7E00, 16'h7C01, 16'hFE00, 16'h7D00}};
    logic [15:0] bwords[4][4] = '{'{16'h0000, 16'h8000, 16'h0000, 16'h8000},
                                 '{16'h0001, 16'h807F, 16'h0040, 16'h8010},
                                 '{16'h7F80, 16'hFF80, 16'h7F80, 16'hFF80},
                                 '{16'h7FC1, 16'h7F81, 16'hFFC0, 16'h7FA0}};
    case (fmt)
      FMT_FP32:
        for (int e = 0; e < dim; e++) begin
          logic [31:0] value = kind == 4 ? 32'h7F00_0000 : (e < 8 ? words32[kind][e%4] : {row[4*e+3], row[4*e+2], row[4*e+1], row[4*e]});
          for (int i = 0; i < 4; i++) row[4*e+i] = value[8*i+:8];
        end
      FMT_FP16, FMT_BF16:
        for (int e = 0; e < dim; e++) begin
          logic [15:0] value = {row[2*e+1], row[2*e]};
          if (kind == 4) value = fmt == FMT_FP16 ? 16'h7BFF : 16'h7F00;
          else if (e < 8) value = fmt == FMT_FP16 ? words16[kind][e%4] : bwords[kind][e%4];
          row[2*e] = value[7:0];
          row[2*e+1] = value[15:8];
        end
      FMT_INT8: begin
        logic [31:0] scale = {row[row_bytes-5], row[row_bytes-6], row[row_bytes-7], row[row_bytes-8]};
        logic [31:0] bias = {row[row_bytes-1], row[row_bytes-2], row[row_bytes-3], row[row_bytes-4]};
        case (kind)
          0: begin
            scale = 32'h0000_0000;
            bias = 32'h8000_0000;
          end
          1: scale = 32'h0000_0010;
          2: scale = 32'h7F80_0000;
          3: bias = 32'h7FC0_0001;
          default: begin
            scale = 32'h7F00_0000;
            for (int e = 0; e < dim; e++) row[e] = 8'hFF;
          end
        endcase
        for (int i = 0; i < 4; i++) begin
          row[row_bytes-8+i] = scale[8*i+:8];
          row[row_bytes-4+i] = bias[8*i+:8];
        end
      end
      default: begin
        logic [15:0] scale = {row[row_bytes-3], row[row_bytes-4]};
        logic [15:0] bias = {row[row_bytes-1], row[row_bytes-2]};
        case (kind)
          0: begin
            scale = 16'h0000;
            bias = 16'h8000;
          end
          1: scale = 16'h0003;
          2: bias = 16'hFC00;
          3: scale = 16'h7E00;
          default: begin
            scale = 16'h7BFF;
            for (int e = 0; e < dim / 2; e++) row[e] = 8'hFF;
          end
        endcase
        row[row_bytes-4] = scale[7:0];
        row[row_bytes-3] = scale[15:8];
        row[row_bytes-2] = bias[7:0];
        row[row_bytes-1] = bias[15:8];
      end
    endcase
    return row;
  endfunction

  // Every special kind in every format, in both modes. Rows 0 to 4 are the kinds above and
  // rows from 5 on are ordinary. FP16 and INT4 rows reach infinity only through a weight.
  task automatic test_fp_specials();
    watchdog_cycles = 40000;
    start_rank();
    plain_tenants(5, 4, 16);
    foreach (FMT_ALL[f]) begin
      fmt_e fmt = FMT_ALL[f];
      int unsigned row_bursts = min_row_bursts(fmt, 32);
      add_table_auto(f + 1, f, fmt, 32, row_bursts, 40);
      for (int kind = 0; kind < 5; kind++)
        write_row_bytes(f + 1, LROW_W'(kind), special_row(fmt, 32, 64 * row_bursts, kind));
    end
    u_ctl.wait_writes_done();
    foreach (FMT_ALL[f])
      for (int det = 0; det < 2; det++) begin
        fmt_e fmt = FMT_ALL[f];
        bit by_weight = fmt == FMT_FP16 || fmt == FMT_INT4;
        for (int kind = 0; kind < 4; kind++) begin
          cnmp_tb_bag bag = new_bag(f, f + 1, 0, kind % 2 == 1, det[0]);
          add_row(bag, LROW_W'(kind));
          add_row(bag, LROW_W'(5 + kind));
          if (kind == 0) add_row(bag, LROW_W'(0));
          plan_bag(bag);
        end
        begin
          cnmp_tb_bag bag = new_bag(f, f + 1, 0, by_weight || det[0], det[0]);
          add_row(bag, LROW_W'(4));
          add_row(bag, LROW_W'(4));
          if (bag.weighted) foreach (bag.weights[i]) bag.weights[i] = by_weight ? HUGE_WEIGHT : 32'h4080_0000;
          plan_bag(bag);
        end
      end
    open_and_run(2);
    final_checks();
  endtask

  // The host chooses every link tag, so the tags 254, 255 and then 1 show a wrap of the
  // status epoch that skips 0.
  task automatic test_epoch_wrap();
    logic [EPOCH_W-1:0] tags[3] = '{8'd254, 8'd255, 8'd1};
    watchdog_cycles = 30000;
    start_rank(0);
    plain_tenants(2, 2, 8);
    add_table_auto(1, 0, FMT_BF16, 64, 2, 100);
    add_table_auto(2, 1, FMT_INT8, 48, 1, 100);
    u_ctl.wait_writes_done();
    u_ctl.window_open();
    foreach (tags[i]) begin
      status_t st;
      u_ctl.reset_rank(tags[i]);
      u_ctl.wait_writes_done();
      u_ctl.settle(2000, $sformatf("link tag %0d", tags[i]));
      u_ctl.status_read(st);
      require(st.epoch == tags[i], $sformatf("status epoch %0d after reset rank with tag %0d", st.epoch, tags[i]));
      for (int k = 0; k < 6; k++) plan_bag(random_bag(k % 2, k % 2 + 1, 8));
      run_plan(2);
    end
    final_checks();
  endtask

  // Tables of tenants 0 and 1 over the same rows, as for one model's table shared by two
  // tenants. Both read the same few rows at once, in both modes.
  task automatic test_shared_rows();
    int unsigned base;
    watchdog_cycles = 30000;
    start_rank();
    plain_tenants(2, 4, 16);
    base = alloc_region(64 * 4);
    add_table(1, 0, FMT_BF16, 128, 4, 64, base);
    add_table(2, 1, FMT_BF16, 128, 4, 64, base);
    u_ctl.wait_writes_done();
    for (int r = 0; r < 64; r++) begin
      ensure_row(1, LROW_W'(r));
      write_row_bytes(2, LROW_W'(r), model.read_row(1, LROW_W'(r)));
    end
    for (int i = 0; i < 40; i++) begin
      int unsigned tenant = i % 2;
      cnmp_tb_bag bag = new_bag(tenant, tenant + 1, 0, $urandom_range(0, 1), i % 4 >= 2);
      repeat ($urandom_range(1, 6)) add_row(bag, LROW_W'($urandom_range(0, 7)));
      plan_bag(bag);
    end
    open_and_run();
    final_checks();
  endtask

  // One shape of bag on every tenant, set by plusargs, to narrow down a failure.
  function automatic int unsigned probe_arg(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic bit probe_flag(string name, int unsigned fallback);
    int unsigned value = probe_arg(name, fallback);
    return value == 2 ? bit'($urandom_range(0, 1)) : value[0];
  endfunction

  task automatic test_probe();
    int unsigned tenants = probe_arg("tenants", 1);
    fmt_e fmt = fmt_e'(probe_arg("fmt", 0));
    int unsigned dim = probe_arg("dim", 32);
    int unsigned row_bursts = probe_arg("rb", min_row_bursts(fmt, dim));
    int unsigned rows = probe_arg("rows", 200);
    int unsigned bags = probe_arg("bags", 10);
    int unsigned len_min = probe_arg("len_min", 1);
    int unsigned len_max = probe_arg("len_max", 8);
    int unsigned stride = probe_arg("stride", 1);
    watchdog_cycles = probe_arg("watchdog", 100000);
    start_rank();
    if (probe_arg("col_bits", 5) != 5) u_ctl.reg_write(16'h0010, probe_arg("col_bits", 5));
    plain_tenants(tenants, probe_arg("quota", 2), probe_arg("depth", 8));
    for (int t = 0; t < tenants; t++) begin
      if (probe_arg("mixed", 0) != 0) random_shape(fmt, dim, row_bursts);
      add_table_auto(t + 1, t, fmt, dim, row_bursts, rows * stride);
    end
    u_ctl.wait_writes_done();
    u_ctl.poll_interval = probe_arg("poll", 16);
    for (int t = 0; t < tenants; t++)
      for (int i = 0; i < bags; i++) begin
        cnmp_tb_bag bag = new_bag(t, t + 1, 0, probe_flag("weighted", 0), probe_flag("det", 0));
        int unsigned count = $urandom_range(len_min, len_max);
        for (int k = 0; k < count; k++) add_row(bag, LROW_W'(stride * $urandom_range(0, rows - 1)));
        bag.trailing_end = probe_flag("trailing", 0);
        bag.random_split = probe_flag("split", 0);
        bag.abort_mark = probe_flag("abort_mark", 0);
        plan_bag(bag);
      end
    // Faults planted in the testbench's own expectations, each of which a check must report
    case (probe_arg("plant", 0))
      1: model.timing.t_rcd = 8'(model.timing.t_rcd + 3);
      2: begin
        int unsigned addr = model.burst_address(1, plan[0][0].rows[0], 0);
        store.flip(addr, 3, 40'h3);
      end
      3: reads_seen[model.burst_address(1, plan[0][0].rows[0], 0)] = 1;
      4: model.tenant_cfg[0].slot_quota = 1;
      default: ;
    endcase
    if (probe_arg("window", 0) != 0) u_ctl.window_random(200, 1500, 5, 200);
    else u_ctl.window_open();
    run_plan(probe_arg("gap", 0));
    u_ctl.window_hold_open();
    final_checks();
  endtask

  `include "cnmp_tb_rank_pick_tests.svh"

  // TEST SELECTION
  // Each test runs in its own process, which keeps every generated coroutine small.
  function automatic bit known_test(string name);
    case (name)
      "rank_probe",
      "rank_smoke",
      "rank_one_bag",
      "rank_formats",
      "rank_row_sizes",
      "rank_page_cross",
      "rank_one_row_bags",
      "rank_bags32",
      "rank_repeat_index",
      "rank_empty_bags",
      "rank_tenants16",
      "rank_ecc_single",
      "rank_ecc_double",
      "rank_bounds",
      "rank_window",
      "rank_window_close",
      "rank_window_mid_row",
      "rank_one_row_full_queue",
      "rank_fairness_sliding",
      "rank_large_row_share",
      "rank_window_handover",
      "rank_reentry",
      "rank_reset",
      "rank_abort",
      "rank_errors",
      "rank_invalid_table",
      "rank_random",
      "rank_bus_busy",
      "rank_bus_busy_long",
      "rank_full_rate",
      "rank_fairness",
      "rank_first_burst",
      "rank_first_burst_int4",
      "rank_first_burst_one_bank",
      "rank_first_burst_all_one_bank",
      "rank_first_burst_large_rows",
      "rank_link_tag",
      "rank_registers",
      "rank_mailbox_depths",
      "rank_term_full",
      "rank_fp_specials",
      "rank_epoch_wrap",
      "rank_shared_rows",
      "rank_pick_rate",
      "rank_pick_next_packet",
      "rank_pick_alternate",
      "rank_pick_term_ring",
      "rank_pick_abort",
      "rank_pick_abort_tenant",
      "rank_pick_flush_first_burst",
      "rank_pick_end_only",
      "rank_pick_quota",
      "rank_pick_mailbox_limit",
      "rank_pick_queue_room",
      "rank_pick_buffer_room",
      "rank_ecc_param_burst": return 1;
      default: return 0;
    endcase
  endfunction

  initial
    if (test_selected("rank_probe")) begin
      test_probe();
      end_test();
    end

  initial
    if (test_selected("rank_smoke")) begin
      test_smoke();
      end_test();
    end

  initial
    if (test_selected("rank_one_bag")) begin
      test_one_bag();
      end_test();
    end

  initial
    if (test_selected("rank_formats")) begin
      test_formats();
      end_test();
    end

  initial
    if (test_selected("rank_row_sizes")) begin
      test_row_sizes();
      end_test();
    end

  initial
    if (test_selected("rank_page_cross")) begin
      test_page_cross();
      end_test();
    end

  initial
    if (test_selected("rank_one_row_bags")) begin
      test_one_row_bags();
      end_test();
    end

  initial
    if (test_selected("rank_bags32")) begin
      test_bags32();
      end_test();
    end

  initial
    if (test_selected("rank_repeat_index")) begin
      test_repeat_index();
      end_test();
    end

  initial
    if (test_selected("rank_empty_bags")) begin
      test_empty_bags();
      end_test();
    end

  initial
    if (test_selected("rank_tenants16")) begin
      test_tenants16();
      end_test();
    end

  initial
    if (test_selected("rank_ecc_single")) begin
      test_ecc_single();
      end_test();
    end

  initial
    if (test_selected("rank_ecc_double")) begin
      test_ecc_double();
      end_test();
    end

  initial
    if (test_selected("rank_bounds")) begin
      test_bounds();
      end_test();
    end

  initial
    if (test_selected("rank_window")) begin
      test_window();
      end_test();
    end

  initial
    if (test_selected("rank_window_close")) begin
      test_window_close();
      end_test();
    end

  initial
    if (test_selected("rank_window_mid_row")) begin
      test_window_mid_row();
      end_test();
    end

  initial
    if (test_selected("rank_one_row_full_queue")) begin
      test_one_row_full_queue();
      end_test();
    end

  initial
    if (test_selected("rank_fairness_sliding")) begin
      test_fairness_sliding();
      end_test();
    end

  initial
    if (test_selected("rank_large_row_share")) begin
      test_large_row_share();
      end_test();
    end

  initial
    if (test_selected("rank_window_handover")) begin
      test_window_handover();
      end_test();
    end

  initial
    if (test_selected("rank_reentry")) begin
      test_reentry();
      end_test();
    end

  initial
    if (test_selected("rank_reset")) begin
      test_reset();
      end_test();
    end

  initial
    if (test_selected("rank_abort")) begin
      test_abort();
      end_test();
    end

  initial
    if (test_selected("rank_invalid_table")) begin
      test_invalid_table();
      end_test();
    end

  initial
    if (test_selected("rank_errors")) begin
      test_errors();
      end_test();
    end

  initial
    if (test_selected("rank_random")) begin
      test_random();
      end_test();
    end

  initial
    if (test_selected("rank_bus_busy")) begin
      test_bus_busy();
      end_test();
    end

  initial
    if (test_selected("rank_bus_busy_long")) begin
      test_bus_busy_long();
      end_test();
    end

  initial
    if (test_selected("rank_full_rate")) begin
      test_full_rate();
      end_test();
    end

  initial
    if (test_selected("rank_fairness")) begin
      test_fairness();
      end_test();
    end

  initial
    if (test_selected("rank_first_burst")) begin
      test_first_burst(FIRST_BF16);
      end_test();
    end

  initial
    if (test_selected("rank_first_burst_int4")) begin
      test_first_burst(FIRST_INT4);
      end_test();
    end

  initial
    if (test_selected("rank_first_burst_one_bank")) begin
      test_first_burst(FIRST_ONE_BANK);
      end_test();
    end

  initial
    if (test_selected("rank_first_burst_all_one_bank")) begin
      test_first_burst(FIRST_ALL_ONE_BANK);
      end_test();
    end

  initial
    if (test_selected("rank_first_burst_large_rows")) begin
      test_first_burst(FIRST_LARGE_ROWS);
      end_test();
    end

  initial
    if (test_selected("rank_link_tag")) begin
      test_link_tag();
      end_test();
    end

  initial
    if (test_selected("rank_registers")) begin
      test_registers();
      end_test();
    end

  initial
    if (test_selected("rank_mailbox_depths")) begin
      test_mailbox_depths();
      end_test();
    end

  initial
    if (test_selected("rank_term_full")) begin
      test_term_full();
      end_test();
    end

  initial
    if (test_selected("rank_fp_specials")) begin
      test_fp_specials();
      end_test();
    end

  initial
    if (test_selected("rank_epoch_wrap")) begin
      test_epoch_wrap();
      end_test();
    end

  initial
    if (test_selected("rank_shared_rows")) begin
      test_shared_rows();
      end_test();
    end

  initial
    if (test_selected("rank_pick_rate")) begin
      test_pick_rate();
      end_test();
    end

  initial
    if (test_selected("rank_pick_next_packet")) begin
      test_pick_next_packet();
      end_test();
    end

  initial
    if (test_selected("rank_pick_alternate")) begin
      test_pick_alternate();
      end_test();
    end

  initial
    if (test_selected("rank_pick_term_ring")) begin
      test_pick_term_ring();
      end_test();
    end

  initial
    if (test_selected("rank_pick_abort")) begin
      test_pick_abort();
      end_test();
    end

  initial
    if (test_selected("rank_pick_end_only")) begin
      test_pick_end_only();
      end_test();
    end

  initial
    if (test_selected("rank_pick_quota")) begin
      test_pick_quota();
      end_test();
    end

  initial
    if (test_selected("rank_pick_abort_tenant")) begin
      test_pick_abort_tenant();
      end_test();
    end

  initial
    if (test_selected("rank_pick_flush_first_burst")) begin
      test_pick_flush_first_burst();
      end_test();
    end

  initial
    if (test_selected("rank_pick_mailbox_limit")) begin
      test_pick_mailbox_limit();
      end_test();
    end

  initial
    if (test_selected("rank_pick_queue_room")) begin
      test_pick_queue_room();
      end_test();
    end

  initial
    if (test_selected("rank_pick_buffer_room")) begin
      test_pick_buffer_room();
      end_test();
    end

  initial
    if (test_selected("rank_ecc_param_burst")) begin
      test_ecc_param_burst();
      end_test();
    end
