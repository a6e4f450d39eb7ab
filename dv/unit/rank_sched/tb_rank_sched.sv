// Tenant scheduler unit test on a model of backlogged tenants and draining queues.
module tb_rank_sched;

  import cnmp_pkg::*;

  localparam int Window = 65536;
  localparam int Stride = 1024;
  localparam int AgRowsMax = 4;
  localparam int RbLatency = 24;
  localparam int RbFreeMax = 2;
  localparam int QuantumMax = 2 * 15;
  localparam real ShareTolerance = 0.03;
  localparam int FirstBurstCycles = 1500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg;
  logic [NUM_TENANTS-1:0] mbx_sched_ready;
  row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost;
  logic [NUM_TENANTS-1:0] mbx_sched_ready_after;
  row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost_after;
  logic mbx_sched_room;
  logic mbx_sched_cancel;
  logic sched_mbx_pick_valid;
  logic [TENANT_W-1:0] sched_mbx_pick_tenant;
  logic [NUM_SUBCH-1:0] ds_sched_rq_free;
  logic [1:0] rr_sched_rb_free;
  logic ag_sched_ret_valid;
  credit_ret_t ag_sched_ret;

  cnmp_rank_sched u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_tenant_cfg      (regs_tenant_cfg),
      .mbx_sched_ready      (mbx_sched_ready),
      .mbx_sched_cost       (mbx_sched_cost),
      .mbx_sched_ready_after(mbx_sched_ready_after),
      .mbx_sched_cost_after (mbx_sched_cost_after),
      .mbx_sched_room       (mbx_sched_room),
      .mbx_sched_cancel     (mbx_sched_cancel),
      .sched_mbx_pick_valid (sched_mbx_pick_valid),
      .sched_mbx_pick_tenant(sched_mbx_pick_tenant),
      .ds_sched_rq_free     (ds_sched_rq_free),
      .rr_sched_rb_free     (rr_sched_rb_free),
      .ag_sched_ret_valid   (ag_sched_ret_valid),
      .ag_sched_ret         (ag_sched_ret)
  );

  // TENANT MODEL
  int errors;
  int weight[NUM_TENANTS];
  int cost[NUM_TENANTS];
  bit backlogged[NUM_TENANTS];
  bit backlogged_prev[NUM_TENANTS];  // as driven in the cycle of the registered pick
  bit room_prev;
  longint bursts_total[NUM_TENANTS];
  longint cycle;
  int last_pick;
  int drop_tenant;  // the next pick of this tenant is dropped, as after a flush
  int drop_markers;  // abort markers of the dropped tenant, loaded in its pick cycle
  int markers[NUM_TENANTS];  // abort markers on offer ahead of the rows
  bit last_marker;  // the last pick carried out was a marker

  // DOWNSTREAM MODEL
  // Rows go through an address generator of one burst per cycle, each subchannel serves
  // one burst every drain_period cycles, and the reduction frees return entries at most
  // once every rd_period cycles, RbLatency cycles after the read.
  int drain_period;
  int rd_period;
  bit one_queue;  // every burst goes to read queue 0, as when every row is on one bank
  int refill_pct;  // chance per cycle that a backlogged tenant other than the newcomer empties
  int ag_rows[$];
  int ag_bursts_left;
  int ag_split0;
  int ag_split1;
  bit ag_ret_pending;
  credit_ret_t ag_ret_next;
  int sub_queued[NUM_SUBCH];
  int sub_timer[NUM_SUBCH];
  int rq_held[NUM_SUBCH];
  int rb_held;
  longint rb_due[$];
  int rb_ready;
  int rd_timer;

  task automatic model_reset();
    ag_rows.delete();
    ag_bursts_left = 0;
    ag_split0 = 0;
    ag_split1 = 0;
    ag_ret_pending = 1'b0;
    ag_ret_next = '0;
    for (int q = 0; q < NUM_SUBCH; q++) begin
      sub_queued[q] = 0;
      sub_timer[q] = 0;
      rq_held[q] = 0;
    end
    rb_held = 0;
    rb_due.delete();
    rb_ready = 0;
    rd_timer = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      bursts_total[t] = 0;
      backlogged[t] = 1'b0;
      markers[t] = 0;
      weight[t] = 1;
      cost[t] = 4;
    end
  endtask

  task automatic drive_config();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      regs_tenant_cfg[t] = '0;
      regs_tenant_cfg[t].weight = WEIGHT_W'(weight[t]);
      regs_tenant_cfg[t].slot_quota = QUOTA_W'(2);
      regs_tenant_cfg[t].mbx_base = MBX_IDX_W'(8 * t);
      regs_tenant_cfg[t].mbx_depth = MBX_DEPTH_W'(8);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    model_reset();
    drive_config();
    mbx_sched_ready = '0;
    mbx_sched_cost = '0;
    mbx_sched_ready_after = '0;
    mbx_sched_cost_after = '0;
    mbx_sched_room = 1'b0;
    mbx_sched_cancel = 1'b0;
    backlogged_prev = '{default: 1'b0};
    room_prev = 1'b0;
    ds_sched_rq_free = '0;
    rr_sched_rb_free = '0;
    ag_sched_ret_valid = 1'b0;
    ag_sched_ret = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
  endtask

  // One cycle: drive inputs at the falling edge, sample the registered pick before the
  // rising edge and advance the model. The pick seen was made in the previous cycle, and it
  // is checked against the inputs of that cycle. A backlogged tenant has rows without end
  // behind its markers, so its flags after one more row equal its flags once no marker is left.
  task automatic step();
    int picked;
    bit dropped;

    @(negedge clk);
    drive_config();

    // A dropped pick leaves its tenant with no row in the cycle it is carried out.
    mbx_sched_cancel = 1'b0;
    dropped = 1'b0;
    if ((drop_tenant >= 0) && sched_mbx_pick_valid &&
        (int'(sched_mbx_pick_tenant) == drop_tenant)) begin
      mbx_sched_cancel = 1'b1;
      backlogged[drop_tenant] = 1'b0;
      markers[drop_tenant] = drop_markers;
      dropped = 1'b1;
      drop_tenant = -1;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      row_cost_t row;
      row_cost_t marker;
      bit in_flight;

      row.rq_cost = ROW_BURSTS_W'(cost[t]);
      row.rb_cost = ROW_BURSTS_W'(cost[t]);
      marker.rq_cost = '0;
      marker.rb_cost = ROW_BURSTS_W'(1);
      mbx_sched_ready[t] = backlogged[t] || (markers[t] > 0);
      mbx_sched_cost[t] = (markers[t] > 0) ? marker : row;

      // A dropped pick leaves the head in place, so its flags after equal its flags.
      in_flight = sched_mbx_pick_valid && (int'(sched_mbx_pick_tenant) == t) && !dropped;
      if (in_flight && (markers[t] == 1)) begin
        mbx_sched_ready_after[t] = backlogged[t];
        mbx_sched_cost_after[t]  = row;
      end else begin
        mbx_sched_ready_after[t] = mbx_sched_ready[t];
        mbx_sched_cost_after[t]  = mbx_sched_cost[t];
      end
    end
    mbx_sched_room = (ag_rows.size() + int'(sched_mbx_pick_valid) < AgRowsMax);

    // Credit returns decided last cycle
    ag_sched_ret_valid = ag_ret_pending;
    ag_sched_ret = ag_ret_next;
    if (ag_ret_pending) begin
      rq_held[0] -= int'(ag_ret_next.rq0);
      rq_held[1] -= int'(ag_ret_next.rq1);
    end
    ag_ret_pending = 1'b0;

    for (int q = 0; q < NUM_SUBCH; q++) begin
      ds_sched_rq_free[q] = 1'b0;
      if (sub_timer[q] > 0) begin
        sub_timer[q]--;
      end
      if ((sub_queued[q] > 0) && (sub_timer[q] == 0)) begin
        sub_queued[q]--;
        rq_held[q]--;
        ds_sched_rq_free[q] = 1'b1;
        sub_timer[q] = drain_period;
        rb_due.push_back(cycle + longint'(RbLatency));
      end
    end

    while ((rb_due.size() > 0) && (rb_due[0] <= cycle)) begin
      void'(rb_due.pop_front());
      rb_ready++;
    end
    if (rd_timer > 0) begin
      rd_timer--;
    end
    rr_sched_rb_free = '0;
    if ((rb_ready > 0) && (rd_timer == 0)) begin
      int freed;

      freed = (rd_period > 1) ? 1 : ((rb_ready > RbFreeMax) ? RbFreeMax : rb_ready);
      rb_ready -= freed;
      rb_held -= freed;
      rr_sched_rb_free = 2'(freed);
      rd_timer = rd_period;
    end

    // Address generator, one burst per cycle
    if (ag_bursts_left == 0 && ag_rows.size() > 0) begin
      int row_cost;

      row_cost = ag_rows.pop_front();
      ag_split0 = one_queue ? row_cost : $urandom_range(row_cost, 0);
      ag_split1 = row_cost - ag_split0;
      ag_bursts_left = row_cost;
      ag_ret_next.rq0 = ROW_BURSTS_W'(row_cost - ag_split0);
      ag_ret_next.rq1 = ROW_BURSTS_W'(row_cost - ag_split1);
      ag_ret_next.rb = '0;
      ag_ret_pending = 1'b1;
    end
    if (ag_bursts_left > 0) begin
      if (ag_split0 > 0) begin
        ag_split0--;
        sub_queued[0]++;
      end else begin
        ag_split1--;
        sub_queued[1]++;
      end
      ag_bursts_left--;
    end

    #1;
    picked = -1;
    last_marker = 1'b0;
    if (sched_mbx_pick_valid && !mbx_sched_cancel && (markers[sched_mbx_pick_tenant] > 0)) begin
      picked = int'(sched_mbx_pick_tenant);
      markers[picked]--;
      last_marker = 1'b1;
      rb_held++;
      rb_due.push_back(cycle + longint'(RbLatency));
    end else if (sched_mbx_pick_valid && !mbx_sched_cancel) begin
      picked = int'(sched_mbx_pick_tenant);
      if (!backlogged_prev[picked]) begin
        $display("ERROR cycle %0d: pick of tenant %0d with no row", cycle, picked);
        errors++;
      end
      if (!room_prev) begin
        $display("ERROR cycle %0d: pick without room", cycle);
        errors++;
      end
      bursts_total[picked] += longint'(cost[picked]);
      ag_rows.push_back(cost[picked]);
      rq_held[0] += cost[picked];
      rq_held[1] += cost[picked];
      rb_held += cost[picked];
      if ((rq_held[0] > RQ_ENTRIES) || (rq_held[1] > RQ_ENTRIES) || (rb_held > RB_ENTRIES)) begin
        $display("ERROR cycle %0d: reservation past capacity (rq %0d %0d, rb %0d)", cycle,
                 rq_held[0], rq_held[1], rb_held);
        errors++;
      end
    end
    last_pick = picked;
    backlogged_prev = backlogged;
    room_prev = mbx_sched_room;
    cycle++;
  endtask

  // FAIRNESS
  // Shares of bursts in every window of Window cycles, sampled every Stride cycles, must be
  // within ShareTolerance of the weight shares of the backlogged tenants.
  task automatic run_fairness(string name, int windows);
    longint prefix[$][NUM_TENANTS];
    longint sample[NUM_TENANTS];
    int weight_sum;
    real worst;
    int samples;

    weight_sum = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (backlogged[t]) begin
        weight_sum += weight[t];
      end
    end

    repeat (Stride) step();
    samples = (windows * Window) / Stride;
    for (int i = 0; i <= samples; i++) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        sample[t] = bursts_total[t];
      end
      prefix.push_back(sample);
      repeat (Stride) step();
    end

    worst = 0.0;
    for (int i = 0; i + Window / Stride < prefix.size(); i++) begin
      longint window_total;
      int j;

      j = i + Window / Stride;
      window_total = 0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        window_total += prefix[j][t] - prefix[i][t];
      end
      if (window_total == 0) begin
        $display("ERROR %s: no bursts in window %0d", name, i);
        errors++;
        continue;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        real share;
        real expected;
        real deviation;

        share = real'(prefix[j][t] - prefix[i][t]) / real'(window_total);
        expected = backlogged[t] ? real'(weight[t]) / real'(weight_sum) : 0.0;
        deviation = (share > expected) ? share - expected : expected - share;
        if (deviation > worst) begin
          worst = deviation;
        end
        if (deviation > ShareTolerance) begin
          $display("ERROR %s: window at cycle %0d tenant %0d share %0.4f expected %0.4f", name,
                   i * Stride, t, share, expected);
          errors++;
        end
      end
    end
    $display("%s: worst share deviation %0.4f over %0d windows", name, worst,
             prefix.size() - Window / Stride);
  endtask

  // Other tenants empty for a few cycles now and then, so that they come back as new.
  bit refill_member[NUM_TENANTS];
  int refill_timer[NUM_TENANTS];

  task automatic refill_others(int newcomer);
    if (refill_pct == 0) return;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (t == newcomer || !refill_member[t]) continue;
      if (refill_timer[t] > 0) begin
        refill_timer[t]--;
        backlogged[t] = (refill_timer[t] == 0);
      end else if ($urandom_range(0, 999) < refill_pct) begin
        backlogged[t] = 1'b0;
        refill_timer[t] = $urandom_range(2, 40);
      end
    end
  endtask

  // FIRST PICK LATENCY
  // The newcomer is placed next in the round, so before its first pick the others take at
  // most the rest of one turn (quantum and carried deficit) and the row picked while its
  // arrival is seen.
  task automatic run_first_pick(string name, int newcomer, int trials, bit drop_first = 1'b0);
    int worst_cycles;
    int worst_bursts;
    int burst_bound;
    int max_cost;

    max_cost = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (cost[t] > max_cost) begin
        max_cost = cost[t];
      end
    end
    burst_bound  = QuantumMax + 2 * max_cost;
    worst_cycles = 0;
    worst_bursts = 0;

    repeat (4000) step();
    for (int trial = 0; trial < trials; trial++) begin
      longint others_start;
      longint others_now;
      int waited;

      repeat ($urandom_range(3000, 6000)) step();
      refill_others(newcomer);

      // The first pick is dropped, and the tenant is backlogged again a little later.
      if (drop_first) begin
        backlogged[newcomer] = 1'b1;
        drop_tenant = newcomer;
        waited = 0;
        while ((drop_tenant >= 0) && (waited < 4 * FirstBurstCycles)) begin
          step();
          refill_others(newcomer);
          waited++;
        end
        if (drop_tenant >= 0) begin
          $display("ERROR %s: trial %0d newcomer not picked for the drop", name, trial);
          errors++;
          drop_tenant = -1;
        end
        repeat ($urandom_range(1, 50)) begin
          step();
          refill_others(newcomer);
        end
      end

      others_start = 0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (t != newcomer) begin
          others_start += bursts_total[t];
        end
      end

      backlogged[newcomer] = 1'b1;
      waited = 0;
      do begin
        step();
        refill_others(newcomer);
        waited++;
      end while ((last_pick != newcomer) && (waited < 4 * FirstBurstCycles));

      others_now = 0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (t != newcomer) begin
          others_now += bursts_total[t];
        end
      end
      if (waited > worst_cycles) begin
        worst_cycles = waited;
      end
      if (int'(others_now - others_start) > worst_bursts) begin
        worst_bursts = int'(others_now - others_start);
      end
      if (last_pick != newcomer) begin
        $display("ERROR %s: trial %0d newcomer not picked in %0d cycles", name, trial, waited);
        errors++;
      end
      repeat ($urandom_range(1, 200)) step();
      backlogged[newcomer] = 1'b0;
    end

    if (worst_bursts > burst_bound) begin
      $display("ERROR %s: %0d bursts of other tenants before the first pick, bound %0d", name,
               worst_bursts, burst_bound);
      errors++;
    end
    if (worst_cycles > FirstBurstCycles) begin
      $display("ERROR %s: first pick after %0d cycles, target %0d", name, worst_cycles,
               FirstBurstCycles);
      errors++;
    end
    $display("%s: worst first pick %0d cycles, %0d bursts of others (bound %0d)", name,
             worst_cycles, worst_bursts, burst_bound);
  endtask

  // FIRST PICK AFTER A DROP WITH A MARKER
  // The newcomer takes one row on credit and empties, so it comes back new with one row of
  // debt. Its second row on credit is flushed in the pick cycle while its two abort markers
  // are loaded, so a marker is on offer in the cycle of the drop. After the markers it is
  // backlogged again, and its next row must still be picked within the first-burst target.
  // The wait is allowed to run far past the target, so that the figure is measured.
  task automatic run_first_pick_marker(string name, int newcomer, int trials);
    int worst_cycles;
    int waited;
    int limit;

    limit = 40 * FirstBurstCycles;
    worst_cycles = 0;
    drop_markers = 2;
    repeat (4000) step();
    for (int trial = 0; trial < trials; trial++) begin
      repeat ($urandom_range(3000, 6000)) step();

      // First row on credit, then empty for a few cycles
      backlogged[newcomer] = 1'b1;
      waited = 0;
      do begin
        step();
        waited++;
      end while ((last_pick != newcomer) && (waited < limit));
      backlogged[newcomer] = 1'b0;
      repeat ($urandom_range(2, 4)) step();

      // Second row on credit, dropped with the markers loaded
      backlogged[newcomer] = 1'b1;
      drop_tenant = newcomer;
      waited = 0;
      while ((drop_tenant >= 0) && (waited < limit)) begin
        step();
        waited++;
      end
      if (drop_tenant >= 0) begin
        $display("ERROR %s: trial %0d newcomer not picked for the drop", name, trial);
        errors++;
        drop_tenant = -1;
      end
      waited = 0;
      while ((markers[newcomer] > 0) && (waited < limit)) begin
        step();
        waited++;
      end
      repeat ($urandom_range(1, 50)) step();

      // Back with rows
      backlogged[newcomer] = 1'b1;
      waited = 0;
      do begin
        step();
        waited++;
      end while (((last_pick != newcomer) || last_marker) && (waited < limit));
      if (waited > worst_cycles) begin
        worst_cycles = waited;
      end
      if ((last_pick != newcomer) || last_marker) begin
        $display("ERROR %s: trial %0d newcomer not picked in %0d cycles", name, trial, waited);
        errors++;
      end
      repeat ($urandom_range(1, 200)) step();
      backlogged[newcomer] = 1'b0;
    end

    if (worst_cycles > FirstBurstCycles) begin
      $display("ERROR %s: first pick after %0d cycles, target %0d", name, worst_cycles,
               FirstBurstCycles);
      errors++;
    end
    $display("%s: worst first pick %0d cycles", name, worst_cycles);
  endtask

  // RATE
  // One-burst rows with room always available are picked every cycle, across turn changes.
  task automatic run_rate(string name);
    longint start;
    longint now;
    int cycles;
    real rate;

    repeat (1000) step();
    start = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      start += bursts_total[t];
    end
    cycles = 20000;
    repeat (cycles) step();
    now = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      now += bursts_total[t];
    end
    rate = real'(now - start) / real'(cycles);
    if (rate < 0.95) begin
      $display("ERROR %s: %0.3f rows per cycle", name, rate);
      errors++;
    end
    $display("%s: %0.3f rows per cycle", name, rate);
  endtask

  // SCENARIOS
  initial begin
    string scenario;

    errors = 0;
    last_pick = -1;
    drop_tenant = -1;
    drop_markers = 0;
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "fair";
    end
    drain_period = 1;
    rd_period = 1;
    one_queue = 0;
    refill_pct = 0;
    do_reset();

    case (scenario)
      // Four tenants at 1:2:4:8 on equal rows, the queues draining slower than the stream.
      "fair": begin
        drain_period = 3;
        for (int t = 0; t < 4; t++) begin
          backlogged[4*t+1] = 1'b1;
          weight[4*t+1] = 1 << t;
          cost[4*t+1] = 4;
        end
        drive_config();
        run_fairness("fair", 4);
      end

      // The same weights on rows of 1, 3, 8 and 16 bursts, the stream as the bottleneck.
      "fair_mixed": begin
        drain_period = 1;
        for (int t = 0; t < 4; t++) begin
          backlogged[t] = 1'b1;
          weight[t] = 8 >> t;
        end
        cost[0] = 1;
        cost[1] = 3;
        cost[2] = 8;
        cost[3] = 16;
        drive_config();
        run_fairness("fair_mixed", 4);
      end

      // Fifteen tenants at weight 15 on 256-byte rows, a sixteenth arriving now and then.
      "first_pick": begin
        drain_period = 2;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          weight[t] = 15;
          cost[t] = 4;
          backlogged[t] = (t != 9);
        end
        drive_config();
        run_first_pick("first_pick", 9, 40);
      end

      // INT4 rows, with the reduction freeing one return entry every four cycles.
      "first_pick_int4": begin
        drain_period = 2;
        rd_period = 4;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          weight[t] = 15;
          cost[t] = 3;
          backlogged[t] = (t != 0);
        end
        drive_config();
        run_first_pick("first_pick_int4", 0, 40);
      end

      // One-burst rows all in one read queue that drains one burst per row cycle, and a
      // newcomer of 4-burst rows.
      "first_pick_slow": begin
        drain_period = 27;
        one_queue = 1;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          weight[t] = 15;
          cost[t] = (t == 15) ? 4 : 1;
          backlogged[t] = (t != 15);
        end
        drive_config();
        run_first_pick("first_pick_slow", 15, 20);
      end

      // The same with the other tenants emptying and refilling, so that they come back new.
      "first_pick_refill": begin
        drain_period = 27;
        one_queue = 1;
        refill_pct = 5;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          weight[t] = 15;
          cost[t] = (t == 15) ? 4 : 1;
          backlogged[t] = (t != 15);
          refill_member[t] = 1'b1;
        end
        drive_config();
        run_first_pick("first_pick_refill", 15, 20);
      end

      // A 1 KiB newcomer at weight 1 whose first pick, taken on credit, is dropped. It must
      // come back as new and be picked within the same bound.
      "first_pick_drop": begin
        drain_period = 2;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          weight[t] = (t == 6) ? 1 : 15;
          cost[t] = (t == 6) ? 16 : 4;
          backlogged[t] = (t != 6);
        end
        drive_config();
        run_first_pick("first_pick_drop", 6, 20, 1'b1);
      end

      // The same newcomer with one row of debt, dropped while its abort markers are loaded.
      "first_pick_drop_marker": begin
        drain_period = 2;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          weight[t] = (t == 6) ? 1 : 15;
          cost[t] = (t == 6) ? 16 : 4;
          backlogged[t] = (t != 6);
        end
        drive_config();
        run_first_pick_marker("first_pick_drop_marker", 6, 8);
      end

      "rate": begin
        backlogged[0] = 1'b1;
        cost[0] = 1;
        drive_config();
        run_rate("rate");
      end

      // Every tenant at weight 1 on one-burst rows, so a turn lasts two picks.
      "rate_turns": begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          backlogged[t] = 1'b1;
          weight[t] = 1;
          cost[t] = 1;
        end
        drive_config();
        run_rate("rate_turns");
      end

      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
