// DRAM scheduler and window controller unit test with an independent timing checker.
module cnmp_rank_dram_sched_tb;
  import cnmp_pkg::*;

  localparam int Subch = NUM_SUBCH;
  localparam int Banks = BANKS_PER_SUBCH;
  localparam int Groups = 2 ** BG_W;
  localparam int Tags = RB_ENTRIES;
  localparam int QueueDepth = RQ_ENTRIES;
  localparam int CloseBound = 48;
  localparam int DrainLimit = 20000;
  localparam longint Never = -1000000;

  // PLUSARGS
  string test_name;
  int measure_cycles;
  int hot_banks;
  int hot_rows;
  int abort_slot;  // requests of this slot are aborted and must leave by discard or RD

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  rank_cfg_t cfg;
  logic [Subch-1:0] ag_ds_req_valid;
  rq_req_t [Subch-1:0] ag_ds_req;
  logic [Subch-1:0] ds_sched_rq_free;
  logic [Subch-1:0] ds_rr_rd_valid;
  logic [Subch-1:0][RB_IDX_W-1:0] ds_rr_rd_idx;
  logic [Subch-1:0] ds_rr_discard_valid;
  logic [Subch-1:0][RB_IDX_W-1:0] ds_rr_discard_idx;
  slot_state_t [RANK_SLOTS-1:0] slots_state;
  logic [Subch-1:0] rank_dram_cmd_valid;
  dram_cmd_t [Subch-1:0] rank_dram_cmd;
  logic ctl_rank_win_grant;
  logic ctl_rank_win_close;
  logic rank_ctl_win_released;
  logic [Subch-1:0] win_ds_open;
  logic [Subch-1:0] win_ds_act_allow;
  logic [Subch-1:0] win_ds_prea_req;
  logic [Subch-1:0] ds_win_prea_ready;
  logic [Subch-1:0] ds_win_prea_issued;

  always #5 clk = ~clk;

  cnmp_rank_window u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_cfg             (cfg),
      .ctl_rank_win_grant   (ctl_rank_win_grant),
      .ctl_rank_win_close   (ctl_rank_win_close),
      .rank_ctl_win_released(rank_ctl_win_released),
      .win_ds_open          (win_ds_open),
      .win_ds_act_allow     (win_ds_act_allow),
      .win_ds_prea_req      (win_ds_prea_req),
      .ds_win_prea_ready    (ds_win_prea_ready),
      .ds_win_prea_issued   (ds_win_prea_issued)
  );

  for (genvar s = 0; s < Subch; s++) begin : g_subch
    cnmp_rank_dram_sched u_dram_sched (
        .clk                (clk),
        .rst_n              (rst_n),
        .regs_cfg           (cfg),
        .ag_ds_req_valid    (ag_ds_req_valid[s]),
        .ag_ds_req          (ag_ds_req[s]),
        .ds_sched_rq_free   (ds_sched_rq_free[s]),
        .slots_state        (slots_state),
        .ds_rr_rd_valid     (ds_rr_rd_valid[s]),
        .ds_rr_rd_idx       (ds_rr_rd_idx[s]),
        .ds_rr_discard_valid(ds_rr_discard_valid[s]),
        .ds_rr_discard_idx  (ds_rr_discard_idx[s]),
        .rank_dram_cmd_valid(rank_dram_cmd_valid[s]),
        .rank_dram_cmd      (rank_dram_cmd[s]),
        .win_ds_open        (win_ds_open[s]),
        .win_ds_act_allow   (win_ds_act_allow[s]),
        .win_ds_prea_req    (win_ds_prea_req[s]),
        .ds_win_prea_ready  (ds_win_prea_ready[s]),
        .ds_win_prea_issued (ds_win_prea_issued[s])
    );
  end

  // MEASUREMENT
  longint cycle;
  longint measure_start;
  longint measure_end;
  longint measure_rd[Subch];
  longint rd_count[Subch];
  longint act_count[Subch];

  // ERRORS
  int errors;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // REQUEST MODEL
  // A tag stands for a return buffer entry and names one request until its RD.
  typedef struct {
    bit valid;
    int subch;
    int bank;  // {bg, bank}
    int row;
    int col;
    longint seq;  // arrival order
  } request_t;

  typedef struct {
    int subch;
    int bank;
    int row;
    int col;
  } burst_t;

  request_t requests[Tags];
  int free_tags[$];
  int credits[Subch];
  burst_t next_row[$];  // row waiting for its reservation
  burst_t row_bursts[$];  // bursts of the row being split
  longint arrivals;
  longint issued_total;
  longint discarded_total;
  longint generated_total;
  bit generate_on;

  // Burst address map of the interface specification, section "Address map".
  function automatic burst_t map_address(longint address, int col_bits);
    burst_t burst;
    longint above;
    above = address >> col_bits;
    burst.col = int'(address & ((64'd1 << col_bits) - 1));
    burst.subch = int'(above & 1);
    burst.bank = int'((above >> 1) & 31);  // bg in bits 4:2, bank in 1:0
    burst.row = int'((above >> 6) & 16'hffff);
    return burst;
  endfunction

  // Sixteen tables of 256-byte rows at 4 Mi-burst spacing, 1 Mi rows each.
  task automatic new_row_random();
    longint table_base;
    longint local_row;
    table_base = longint'($urandom_range(15)) << 22;
    local_row  = longint'($urandom_range((1 << 20) - 1));
    for (int b = 0; b < 4; b++) begin
      next_row.push_back(map_address(table_base + local_row * 4 + b, int'(cfg.col_bits)));
    end
  endtask

  // Few banks and rows, so rows conflict and hits compete with older misses.
  task automatic new_row_hot();
    int length;
    burst_t burst;
    length = $urandom_range(1, 16);
    burst.subch = $urandom_range(1);
    burst.bank = $urandom_range(hot_banks - 1) * 5 % Banks;
    burst.row = $urandom_range(hot_rows - 1);
    for (int b = 0; b < length; b++) begin
      burst.col = $urandom_range(31);
      if ($urandom_range(3) == 0) burst.subch = 1 - burst.subch;
      next_row.push_back(burst);
    end
  endtask

  task automatic new_row();
    if (test_name == "hot") new_row_hot();
    else new_row_random();
  endtask

  // WINDOW MODEL
  typedef enum {
    CTL_IDLE,
    CTL_OPEN,
    CTL_CLOSE
  } ctl_state_e;

  ctl_state_e ctl_state;
  int ctl_wait;
  longint close_cycle;
  longint last_cmd_cycle;
  longint prea_cycle[Subch];
  bit close_seen;
  int window_count;
  int worst_close_latency;
  bit window_forced_open;

  // REFERENCE DEVICE STATE
  bit bank_open[Subch][Banks];
  int bank_row[Subch][Banks];
  longint last_act[Subch][Banks];
  longint last_pre[Subch][Banks];
  longint last_group_rd[Subch][Groups];
  longint last_group_act[Subch][Groups];
  longint last_rd[Subch];
  longint last_act_any[Subch];
  longint act_history[Subch][4];  // last four ACTs, newest first
  int hits_over_older[Subch][Banks];

  // Requests still queued at a reset are dropped with the queue.
  task automatic reset_models();
    generated_total = 0;
    issued_total = 0;
    discarded_total = 0;
    foreach (requests[t]) requests[t].valid = 1'b0;
    free_tags.delete();
    for (int t = 0; t < Tags; t++) free_tags.push_back(t);
    free_tags.shuffle();
    for (int s = 0; s < Subch; s++) begin
      credits[s] = QueueDepth;
      last_rd[s] = Never;
      last_act_any[s] = Never;
      for (int k = 0; k < 4; k++) act_history[s][k] = Never;
      for (int g = 0; g < Groups; g++) begin
        last_group_rd[s][g]  = Never;
        last_group_act[s][g] = Never;
      end
      for (int b = 0; b < Banks; b++) begin
        bank_open[s][b] = 1'b0;
        bank_row[s][b] = 0;
        last_act[s][b] = Never;
        last_pre[s][b] = Never;
        hits_over_older[s][b] = 0;
      end
      prea_cycle[s] = Never;
    end
    row_bursts.delete();
    next_row.delete();
    ctl_state  = CTL_IDLE;
    ctl_wait   = 4;
    close_seen = 1'b0;
  endtask

  // COMMAND CHECK
  task automatic check_command(int s);
    dram_cmd_t cmd;
    int bank;
    int group;
    dram_timing_t t;
    cmd = rank_dram_cmd[s];
    bank = int'({cmd.bg, cmd.bank});
    group = int'(cmd.bg);
    t = cfg.timing;

    if (!ctl_rank_win_grant || rank_ctl_win_released)
      fail($sformatf("subch %0d command outside the window", s));
    last_cmd_cycle = cycle;

    case (cmd.op)
      DRAM_ACT: begin
        act_count[s]++;
        if (ctl_rank_win_close || close_seen) fail($sformatf("subch %0d ACT after close", s));
        if (bank_open[s][bank]) fail($sformatf("subch %0d ACT to open bank %0d", s, bank));
        if (cycle - last_act[s][bank] < longint'(t.t_rc))
          fail($sformatf("subch %0d tRC bank %0d", s, bank));
        if (cycle - last_pre[s][bank] < longint'(t.t_rp))
          fail($sformatf("subch %0d tRP bank %0d", s, bank));
        if (cycle - last_group_act[s][group] < longint'(t.t_rrd_l))
          fail($sformatf("subch %0d tRRD_L", s));
        if (cycle - last_act_any[s] < longint'(t.t_rrd_s)) fail($sformatf("subch %0d tRRD_S", s));
        if (cycle - act_history[s][3] < longint'(t.t_faw)) fail($sformatf("subch %0d tFAW", s));
        bank_open[s][bank] = 1'b1;
        bank_row[s][bank] = int'(cmd.row);
        last_act[s][bank] = cycle;
        last_group_act[s][group] = cycle;
        last_act_any[s] = cycle;
        for (int k = 3; k > 0; k--) act_history[s][k] = act_history[s][k-1];
        act_history[s][0] = cycle;
        hits_over_older[s][bank] = 0;
      end
      DRAM_RD: begin
        int tag;
        tag = int'(ds_rr_rd_idx[s]);
        rd_count[s]++;
        if (cycle >= measure_start && cycle < measure_end) measure_rd[s]++;
        if (!ds_rr_rd_valid[s] || !ds_sched_rq_free[s])
          fail($sformatf("subch %0d RD not reported", s));
        if (!bank_open[s][bank]) fail($sformatf("subch %0d RD to closed bank %0d", s, bank));
        if (cycle - last_act[s][bank] < longint'(t.t_rcd))
          fail($sformatf("subch %0d tRCD bank %0d", s, bank));
        if (cycle - last_group_rd[s][group] < longint'(t.t_ccd_l))
          fail($sformatf("subch %0d tCCD_L", s));
        if (cycle - last_rd[s] < longint'(t.t_ccd_s)) fail($sformatf("subch %0d tCCD_S", s));
        last_group_rd[s][group] = cycle;
        last_rd[s] = cycle;
        if (!requests[tag].valid || requests[tag].subch != s) begin
          fail($sformatf("subch %0d RD for tag %0d that is not queued here", s, tag));
        end else begin
          bit older_waits;
          if (requests[tag].bank != bank || requests[tag].col != int'(cmd.col)) begin
            fail($sformatf("subch %0d RD address differs from request %0d", s, tag));
          end
          if (bank_row[s][bank] != requests[tag].row) begin
            fail($sformatf("subch %0d RD of tag %0d to a different open row", s, tag));
          end
          // Row hit cap
          older_waits = 1'b0;
          for (int o = 0; o < Tags; o++) begin
            if (requests[o].valid && requests[o].subch == s && requests[o].bank == bank
                && requests[o].row != bank_row[s][bank] && requests[o].seq < requests[tag].seq) begin
              older_waits = 1'b1;
            end
          end
          if (older_waits) begin
            hits_over_older[s][bank]++;
            if (hits_over_older[s][bank] > 4) begin
              fail($sformatf(
                   "subch %0d bank %0d served %0d hits over an older request",
                   s,
                   bank,
                   hits_over_older[s][bank]
                   ));
            end
          end
          requests[tag].valid = 1'b0;
          free_tags.push_back(tag);
          issued_total++;
        end
      end
      DRAM_PRE: begin
        if (bank_open[s][bank] && cycle - last_act[s][bank] < longint'(t.t_ras))
          fail($sformatf("subch %0d tRAS bank %0d", s, bank));
        bank_open[s][bank] = 1'b0;
        last_pre[s][bank] = cycle;
        hits_over_older[s][bank] = 0;
      end
      DRAM_PREA: begin
        for (int b = 0; b < Banks; b++) begin
          if (bank_open[s][b] && cycle - last_act[s][b] < longint'(t.t_ras))
            fail($sformatf("subch %0d tRAS at PREA bank %0d", s, b));
          bank_open[s][b] = 1'b0;
          last_pre[s][b] = cycle;
          hits_over_older[s][b] = 0;
        end
        if (!close_seen) fail($sformatf("subch %0d PREA without close", s));
        if (prea_cycle[s] > close_cycle) fail($sformatf("subch %0d second PREA in one close", s));
        prea_cycle[s] = cycle;
      end
      default: fail($sformatf("subch %0d command with op %0d", s, cmd.op));
    endcase
  endtask

  // RELEASE CHECK
  task automatic check_release();
    longint later_prea;
    int latency;
    later_prea = (prea_cycle[0] > prea_cycle[1]) ? prea_cycle[0] : prea_cycle[1];
    for (int s = 0; s < Subch; s++) begin
      if (prea_cycle[s] < close_cycle) fail($sformatf("released without PREA on subch %0d", s));
      for (int b = 0; b < Banks; b++) begin
        if (bank_open[s][b]) fail($sformatf("released with subch %0d bank %0d open", s, b));
      end
    end
    if (cfg.timing.t_rp != 0 && cycle - later_prea != longint'(cfg.timing.t_rp)) begin
      fail($sformatf(
           "released %0d cycles after the later PREA, tRP is %0d",
           cycle - later_prea,
           cfg.timing.t_rp
           ));
    end
    latency = int'(last_cmd_cycle - close_cycle);
    if (latency > worst_close_latency) worst_close_latency = latency;
    if (cfg.timing == DEFAULT_TIMING && latency > CloseBound) begin
      fail($sformatf("last command %0d cycles after close", latency));
    end
    window_count++;
  endtask

  // CONTROLLER
  // Grant and close change right after a clock edge, from what was sampled at it.
  task automatic drive_window();
    case (ctl_state)
      CTL_IDLE: begin
        if (ctl_wait > 0) begin
          ctl_wait--;
        end else begin
          ctl_rank_win_grant <= 1'b1;
          ctl_state = CTL_OPEN;
          if (window_forced_open) ctl_wait = measure_cycles + 2000;
          else ctl_wait = $urandom_range(30, 3000);
        end
      end
      CTL_OPEN: begin
        if (ctl_wait > 0) begin
          ctl_wait--;
        end else begin
          ctl_rank_win_close <= 1'b1;
          ctl_state = CTL_CLOSE;
        end
      end
      CTL_CLOSE: begin
        if (rank_ctl_win_released && ctl_rank_win_grant) begin
          ctl_rank_win_grant <= 1'b0;
          ctl_rank_win_close <= 1'b0;
          ctl_state = CTL_IDLE;
          ctl_wait  = $urandom_range(1, 100);
        end
      end
      default: ;
    endcase
  endtask

  // REQUEST STREAM
  // A row enters only with its bursts reserved in both queues, and each burst gives the
  // other subchannel's entry back, as the tenant scheduler and address generator do.
  task automatic drive_requests();
    ag_ds_req_valid <= '0;
    if (next_row.size() == 0 && generate_on) new_row();
    if (row_bursts.size() == 0 && next_row.size() != 0) begin
      if (credits[0] >= next_row.size() && credits[1] >= next_row.size()) begin
        for (int s = 0; s < Subch; s++) credits[s] -= next_row.size();
        row_bursts = next_row;
        next_row.delete();
      end
    end
    if (row_bursts.size() != 0 && free_tags.size() != 0) begin
      burst_t burst;
      int tag;
      rq_req_t req;
      burst = row_bursts.pop_front();
      tag = free_tags.pop_front();
      req.bg = BG_W'(burst.bank >> BANK_W);
      req.bank = BANK_W'(burst.bank);
      req.row = DRAM_ROW_W'(burst.row);
      req.col = DRAM_COL_W'(burst.col);
      req.rb_idx = RB_IDX_W'(tag);
      req.rank_slot = RSLOT_W'(tag % RANK_SLOTS);
      ag_ds_req_valid[burst.subch] <= 1'b1;
      ag_ds_req[burst.subch] <= req;
      credits[1-burst.subch]++;
      requests[tag] = '{
          valid: 1'b1,
          subch: burst.subch,
          bank: burst.bank,
          row: burst.row,
          col: burst.col,
          seq: arrivals
      };
      arrivals++;
      generated_total++;
    end
  endtask

  // MAIN LOOP
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_models();
      ag_ds_req_valid <= '0;
      ctl_rank_win_grant <= 1'b0;
      ctl_rank_win_close <= 1'b0;
    end else begin
      cycle++;

      // Sampled values belong to the cycle that just ended.
      if (ctl_rank_win_close && !close_seen) begin
        close_seen  = 1'b1;
        close_cycle = cycle;
      end
      for (int s = 0; s < Subch; s++) begin
        if (rank_dram_cmd_valid[s]) check_command(s);
        else if (ds_rr_rd_valid[s] || (ds_sched_rq_free[s] && !ds_rr_discard_valid[s]))
          fail("RD report without RD");
        if (ds_rr_discard_valid[s]) begin
          int tag;
          tag = int'(ds_rr_discard_idx[s]);
          if (rank_dram_cmd_valid[s] && rank_dram_cmd[s].op == DRAM_RD) fail("discard with an RD");
          if (!ds_sched_rq_free[s]) fail("discard not reported as a free entry");
          if (!requests[tag].valid || requests[tag].subch != s || tag % RANK_SLOTS != abort_slot) begin
            fail($sformatf("subch %0d discard of tag %0d that is not an aborted request here", s, tag));
          end else begin
            requests[tag].valid = 1'b0;
            free_tags.push_back(tag);
            issued_total++;
            discarded_total++;
          end
        end
        if (ds_sched_rq_free[s]) credits[s]++;
      end
      if (rank_ctl_win_released && close_seen) begin
        check_release();
        close_seen = 1'b0;
      end
      if (ctl_rank_win_close && !ctl_rank_win_grant) fail("close without grant");

      drive_window();
      drive_requests();
    end
  end

  // RUN
  function automatic int outstanding();
    int count;
    count = 0;
    for (int t = 0; t < Tags; t++) count += int'(requests[t].valid);
    return count;
  endfunction

  initial begin
    int seed_timing;
    int reset_at;
    if (!$value$plusargs("test=%s", test_name)) test_name = "perf";
    if (!$value$plusargs("cycles=%d", measure_cycles)) measure_cycles = 200000;
    if (!$value$plusargs("hot_banks=%d", hot_banks)) hot_banks = 3;
    if (!$value$plusargs("hot_rows=%d", hot_rows)) hot_rows = 3;
    if (!$value$plusargs("random_timing=%d", seed_timing)) seed_timing = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("abort_slot=%d", abort_slot)) abort_slot = -1;
    for (int slot = 0; slot < RANK_SLOTS; slot++) begin
      slots_state[slot] = '0;
      slots_state[slot].active = 1'b1;
      slots_state[slot].aborted = slot == abort_slot;
      slots_state[slot].tenant = TENANT_W'(slot);  // so that some bursts are placed first
    end

    cfg = '0;
    cfg.col_bits = 3'd5;
    cfg.timing = DEFAULT_TIMING;
    if (seed_timing != 0) begin
      cfg.timing.t_rcd = TIMING_W'($urandom_range(1, 16));
      cfg.timing.t_rp = TIMING_W'($urandom_range(1, 16));
      cfg.timing.t_ras = TIMING_W'($urandom_range(1, 32));
      cfg.timing.t_rc = TIMING_W'($urandom_range(1, 48));
      cfg.timing.t_ccd_s = TIMING_W'($urandom_range(1, 4));
      cfg.timing.t_ccd_l = cfg.timing.t_ccd_s + TIMING_W'($urandom_range(0, 3));
      cfg.timing.t_rrd_s = TIMING_W'($urandom_range(1, 4));
      cfg.timing.t_rrd_l = cfg.timing.t_rrd_s + TIMING_W'($urandom_range(0, 3));
      cfg.timing.t_faw = TIMING_W'($urandom_range(1, 40));
    end
    $display(
        "test %s timing rcd %0d rp %0d ras %0d rc %0d ccd_s %0d ccd_l %0d rrd_s %0d rrd_l %0d faw %0d",
        test_name, cfg.timing.t_rcd, cfg.timing.t_rp, cfg.timing.t_ras, cfg.timing.t_rc,
        cfg.timing.t_ccd_s, cfg.timing.t_ccd_l, cfg.timing.t_rrd_s, cfg.timing.t_rrd_l,
        cfg.timing.t_faw);

    window_forced_open = test_name == "perf";
    measure_start = 1000;
    measure_end = measure_start + longint'(measure_cycles);
    generate_on = 1'b1;
    errors = 0;

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Reset in the middle of traffic, inside an open window or during a close.
    if (reset_at != 0) begin
      wait (cycle >= longint'(reset_at));
      #2 rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      #1 rst_n = 1'b1;
      $display("reset at cycle %0d", reset_at);
    end

    // Traffic with windows closing and reopening, then a drain with the stream stopped.
    if (window_forced_open) begin
      wait (cycle >= measure_end);
    end else begin
      wait (cycle >= longint'(measure_cycles));
    end
    generate_on = 1'b0;
    window_forced_open = 1'b0;
    wait (row_bursts.size() == 0);
    for (int c = 0; c < DrainLimit && outstanding() != 0; c++) @(posedge clk);
    if (outstanding() != 0) fail($sformatf("%0d requests never issued", outstanding()));

    // End with a closed window.
    wait (ctl_state == CTL_IDLE);
    repeat (10) @(posedge clk);
    if (generated_total != issued_total) begin
      fail($sformatf("%0d requests queued, %0d issued", generated_total, issued_total));
    end

    $display("windows %0d worst close-to-last-command %0d cycles", window_count,
             worst_close_latency);
    if (abort_slot >= 0) begin
      $display("%0d requests of slot %0d discarded", discarded_total, abort_slot);
      if (discarded_total == 0) fail("no request was discarded");
    end
    for (int s = 0; s < Subch; s++) begin
      $display("subch %0d RD %0d ACT %0d", s, rd_count[s], act_count[s]);
    end
    if (test_name == "perf") begin
      for (int s = 0; s < Subch; s++) begin
        real busy;
        busy = 2.0 * real'(measure_rd[s]) / real'(measure_cycles);
        $display("subch %0d data bus busy %0.2f%% over %0d cycles", s, 100.0 * busy,
                 measure_cycles);
        if (busy < 0.70) fail($sformatf("subch %0d data bus busy below 70%%", s));
      end
    end
    if (window_count == 0) fail("no window closed");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
