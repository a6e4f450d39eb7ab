module cnmp_tb_rank;
  import cnmp_pkg::*;
  import cnmp_model_pkg::*;
  import cnmp_tb_pkg::*;
  import cnmp_tb_rank_pkg::*;

  localparam int READ_LATENCY = 12;
  localparam int FAIL_LIMIT = 20;

  logic clk = 1'b0;
  logic rst_n;

  logic ctl_rank_pkt_wr_valid;
  pkt_hdr_t ctl_rank_pkt_wr_hdr;
  logic [PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload;
  logic ctl_rank_pkt_rd_valid;
  pkt_rd_req_t ctl_rank_pkt_rd_req;
  logic rank_ctl_pkt_rsp_valid;
  rsp_hdr_t rank_ctl_pkt_rsp_hdr;
  logic [PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload;
  logic ctl_rank_win_grant;
  logic ctl_rank_win_close;
  logic rank_ctl_win_released;
  logic [NUM_SUBCH-1:0] rank_dram_cmd_valid;
  dram_cmd_t [NUM_SUBCH-1:0] rank_dram_cmd;
  logic [NUM_SUBCH-1:0] dram_rank_rd_valid;
  logic [NUM_SUBCH-1:0][DRAM_DATA_W-1:0] dram_rank_rd_data;

  dram_timing_t dram_timing = DEFAULT_TIMING;
  logic [2:0] dram_col_bits = 3'd5;

  string test_name;
  int unsigned seed;
  longint unsigned watchdog_cycles = 200000;  // each test sets its own
  bit ended;

  // CLOCK, CYCLE COUNT AND DEVICE SETTINGS
  always #2 clk = ~clk;

  // The falling edge before the first clock edge lets every asynchronous reset act at once.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always @(negedge clk) begin
    cycle++;
    if (model != null) begin
      dram_timing = model.timing;
      dram_col_bits = model.col_bits;
    end
    if (!ended && cycle > watchdog_cycles) begin
      tb_fail($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
      $display("window state %s, %0d senders", u_ctl.win_state.name(), senders);
      $display("subchannel 0: %0d ACT %0d RD %0d PRE %0d PREA, last RD at cycle %0d", g_dram[0].u_dram.act_count,
               g_dram[0].u_dram.rd_count, g_dram[0].u_dram.pre_count, g_dram[0].u_dram.prea_count, u_mon.last_rd_cycle[0]);
      $display("subchannel 1: %0d ACT %0d RD %0d PRE %0d PREA, last RD at cycle %0d", g_dram[1].u_dram.act_count,
               g_dram[1].u_dram.rd_count, g_dram[1].u_dram.pre_count, g_dram[1].u_dram.prea_count, u_mon.last_rd_cycle[1]);
      dump_state();
      end_test();
    end
    if (!ended && fail_count >= FAIL_LIMIT) end_test();
  end

  // DESIGN AND MODELS
  cnmp_rank_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_rank_pkt_wr_valid(ctl_rank_pkt_wr_valid),
      .ctl_rank_pkt_wr_hdr(ctl_rank_pkt_wr_hdr),
      .ctl_rank_pkt_wr_payload(ctl_rank_pkt_wr_payload),
      .ctl_rank_pkt_rd_valid(ctl_rank_pkt_rd_valid),
      .ctl_rank_pkt_rd_req(ctl_rank_pkt_rd_req),
      .rank_ctl_pkt_rsp_valid(rank_ctl_pkt_rsp_valid),
      .rank_ctl_pkt_rsp_hdr(rank_ctl_pkt_rsp_hdr),
      .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload),
      .ctl_rank_win_grant(ctl_rank_win_grant),
      .ctl_rank_win_close(ctl_rank_win_close),
      .rank_ctl_win_released(rank_ctl_win_released),
      .rank_dram_cmd_valid(rank_dram_cmd_valid),
      .rank_dram_cmd(rank_dram_cmd),
      .dram_rank_rd_valid(dram_rank_rd_valid),
      .dram_rank_rd_data(dram_rank_rd_data)
  );

  cnmp_tb_ctl_model u_ctl (
      .clk(clk),
      .ctl_rank_pkt_wr_valid(ctl_rank_pkt_wr_valid),
      .ctl_rank_pkt_wr_hdr(ctl_rank_pkt_wr_hdr),
      .ctl_rank_pkt_wr_payload(ctl_rank_pkt_wr_payload),
      .ctl_rank_pkt_rd_valid(ctl_rank_pkt_rd_valid),
      .ctl_rank_pkt_rd_req(ctl_rank_pkt_rd_req),
      .rank_ctl_pkt_rsp_valid(rank_ctl_pkt_rsp_valid),
      .rank_ctl_pkt_rsp_hdr(rank_ctl_pkt_rsp_hdr),
      .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload),
      .ctl_rank_win_grant(ctl_rank_win_grant),
      .ctl_rank_win_close(ctl_rank_win_close),
      .rank_ctl_win_released(rank_ctl_win_released)
  );

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_dram
    cnmp_tb_dram_model #(
        .SUBCH(s),
        .STORE_ID(STORE_ID),
        .READ_LATENCY(READ_LATENCY)
    ) u_dram (
        .clk(clk),
        .rank_rst_n(rst_n),
        .ctl_rank_win_grant(ctl_rank_win_grant),
        .rank_ctl_win_released(rank_ctl_win_released),
        .timing(dram_timing),
        .col_bits(dram_col_bits),
        .rank_dram_cmd_valid(rank_dram_cmd_valid[s]),
        .rank_dram_cmd(rank_dram_cmd[s]),
        .dram_rank_rd_valid(dram_rank_rd_valid[s]),
        .dram_rank_rd_data(dram_rank_rd_data[s])
    );
  end

  cnmp_tb_rank_monitor u_mon (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_rank_win_grant(ctl_rank_win_grant),
      .ctl_rank_win_close(ctl_rank_win_close),
      .rank_ctl_win_released(rank_ctl_win_released),
      .rank_dram_cmd_valid(rank_dram_cmd_valid),
      .rank_dram_cmd(rank_dram_cmd),
      .dram_rank_rd_valid(dram_rank_rd_valid)
  );

  // Closes the window when the monitor sees an RD inside a row, while a test asks for it.
  int unsigned mid_row_closes;

  always @(posedge clk)
    if (u_mon.mid_row_seen && u_mon.mid_row_arm && u_ctl.win_state == u_ctl.WIN_OPEN && !u_ctl.win_close_request) begin
      u_ctl.win_close_request = 1;
      mid_row_closes++;
    end

  // CONTROLLER COMMANDS BETWEEN WINDOWS
  // After each release the controller opens a few rows of its own on both subchannels and closes
  // them again. It grants the next window only once its own tRP, tRC, tRRD and tFAW have run out,
  // so the device models check both owners' commands together.
  int unsigned handovers;

  task automatic controller_handover();
    while (!ended) begin
      dram_timing_t timing = model.timing;
      longint ready = 0;
      int unsigned spacing = timing.t_rrd_l > (timing.t_faw + 3) / 4 ? timing.t_rrd_l : (timing.t_faw + 3) / 4;
      int unsigned acts = $urandom_range(1, 6);
      int unsigned banks[NUM_SUBCH][$];
      longint act_edges[$];
      dram_cmd_t cmd;
      @(negedge clk);
      if (!u_ctl.win_hold) continue;

      // Activates from the release edge on
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int b = 0; b < BANKS_PER_SUBCH; b++) banks[s].push_back(b);
        banks[s].shuffle();
      end
      for (int k = 0; k < acts; k++) begin
        if (k != 0) repeat (spacing) @(negedge clk);
        act_edges.push_back(g_dram[0].u_dram.now);
        for (int s = 0; s < NUM_SUBCH; s++) begin
          cmd = '0;
          cmd.op = DRAM_ACT;
          {cmd.bg, cmd.bank} = (BG_W + BANK_W)'(banks[s][k]);
          cmd.row = DRAM_ROW_W'($urandom);
          if (s == 0) g_dram[0].u_dram.controller_command(cmd);
          else g_dram[1].u_dram.controller_command(cmd);
        end
      end

      // Precharge after tRAS, by PREA or bank by bank
      repeat (timing.t_ras + $urandom_range(0, 20)) @(negedge clk);
      if ($urandom_range(0, 1) == 0) begin
        cmd = '0;
        cmd.op = DRAM_PREA;
        g_dram[0].u_dram.controller_command(cmd);
        g_dram[1].u_dram.controller_command(cmd);
      end else
        for (int k = 0; k < acts; k++) begin
          if (k != 0) @(negedge clk);
          for (int s = 0; s < NUM_SUBCH; s++) begin
            cmd = '0;
            cmd.op = DRAM_PRE;
            {cmd.bg, cmd.bank} = (BG_W + BANK_W)'(banks[s][k]);
            if (s == 0) g_dram[0].u_dram.controller_command(cmd);
            else g_dram[1].u_dram.controller_command(cmd);
          end
        end

      // Grant once an ACT at the first granted edge meets every rule
      ready = g_dram[0].u_dram.now + timing.t_rp;
      if (act_edges[$] + timing.t_rc > ready) ready = act_edges[$] + timing.t_rc;
      if (act_edges.size() >= 4 && act_edges[act_edges.size()-4] + timing.t_faw > ready)
        ready = act_edges[act_edges.size()-4] + timing.t_faw;
      while (g_dram[0].u_dram.now + 1 < ready && !ended) @(negedge clk);
      handovers++;
      u_ctl.win_hold = 0;
    end
  endtask

  // END OF TEST
  function automatic void end_test();
    if (ended) return;
    ended = 1;
    foreach (model.notes[i]) if (i < 20) $display("model note: %s", model.notes[i]);
    $display("%s: %0d cycles, %0d bags done, %0d reads, read latency max %0d, failures %0d", test_name,
             cycle, bags_done, u_ctl.reads_done, u_ctl.read_latency_max, fail_count);
    if (fail_count != 0) begin
      $display("first failure: %s", first_failure);
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
    $display("TEST PASSED");
    $finish;
  endfunction

  // SET-UP
  int unsigned tenant_used[NUM_TENANTS];
  int unsigned senders;
  bit senders_halt;
  bit senders_busy[NUM_TENANTS];
  cnmp_tb_bag plan[NUM_TENANTS][$];
  bit det_rows_only;

  task automatic rank_reset_pulse(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    // The monitors take the command and responses of this edge first, as they left the rank
    // before its reset.
    @(negedge clk);
    u_ctl.rank_reset_seen();
    g_dram[0].u_dram.controller_precharge();
    g_dram[1].u_dram.controller_precharge();
    host_reset();
    model.reset();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    u_ctl.rank_held = 0;
  endtask

  // Link start with a new nonzero tag, as the host does before it sends any instruction.
  task automatic link_start();
    logic [EPOCH_W-1:0] tag;
    do tag = EPOCH_W'($urandom_range(1, 255)); while (tag == model.epoch);
    u_ctl.reset_rank(tag);
  endtask

  task automatic start_rank(bit link = 1);
    init();
    foreach (tenant_used[t]) tenant_used[t] = 0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    u_ctl.rank_held = 0;
    u_ctl.poll_enable = 1;
    u_ctl.reg_write(16'h0000, 32'($urandom_range(1, 31)));
    if (link) link_start();
  endtask

  // Device read latency of both subchannels, set before any RD
  function automatic void set_read_latency(int unsigned latency);
    g_dram[0].u_dram.set_read_latency(latency);
    g_dram[1].u_dram.set_read_latency(latency);
    data_latency = latency;
  endfunction

  task automatic set_tenant(int unsigned tenant, int unsigned weight, int unsigned quota,
                            int unsigned mbx_base, int unsigned depth, int unsigned first_slot,
                            int unsigned slots);
    u_ctl.reg_write(16'(16'h0100 + 4 * tenant), tenant_cfg_word(weight, quota, mbx_base, depth));
    slot_pool[tenant].delete();
    for (int s = 0; s < slots; s++) slot_pool[tenant].push_back(first_slot + s);
    tenant_used[tenant] = 1;
  endtask

  task automatic add_table(int unsigned table_id, int unsigned owner, fmt_e fmt, int unsigned dim,
                           int unsigned row_bursts, int unsigned rows, int unsigned base);
    u_ctl.reg_write(16'(16'h1000 + 16 * table_id), table_cfg_word(1, owner, fmt, dim, row_bursts));
    u_ctl.reg_write(16'(16'h1004 + 16 * table_id), base);
    u_ctl.reg_write(16'(16'h1008 + 16 * table_id), rows);
    foreach (table_list[i]) if (table_list[i] == table_id) return;
    table_list.push_back(table_id);
  endtask

  // Table in the next free region of burst addresses.
  task automatic add_table_auto(int unsigned table_id, int unsigned owner, fmt_e fmt, int unsigned dim,
                                int unsigned row_bursts, int unsigned rows);
    add_table(table_id, owner, fmt, dim, row_bursts, rows, alloc_region(rows * row_bursts));
  endtask

  // Smallest row for a format and dim, in bursts.
  function automatic int unsigned min_row_bursts(fmt_e fmt, int unsigned dim);
    int unsigned bytes;
    case (fmt)
      FMT_FP32: bytes = 4 * dim;
      FMT_FP16, FMT_BF16: bytes = 2 * dim;
      FMT_INT8: bytes = dim + 8;
      default: bytes = dim / 2 + 4;
    endcase
    return (bytes + 63) / 64;
  endfunction

  // BAG TRAFFIC
  task automatic send_bag(cnmp_tb_bag bag, int unsigned gap = 0);
    cnmp_tb_packet packets[$];
    int unsigned pick;
    while (slot_pool[bag.tenant].size() == 0) @(posedge clk);
    pick = $urandom_range(0, slot_pool[bag.tenant].size() - 1);
    bag.slot = slot_pool[bag.tenant][pick];
    slot_pool[bag.tenant].delete(pick);
    bag.started = 1;
    active[bag.slot] = bag;
    packets_of(bag, packets);
    foreach (packets[i]) begin
      u_ctl.send_instr(packets[i]);
      if (gap != 0) repeat ($urandom_range(0, gap)) @(posedge clk);
    end
    bag.sent_cycle = packets[packets.size()-1].sample_cycle;
    bag.sent_all = 1;
  endtask

  task automatic run_tenant(int unsigned tenant, int unsigned gap);
    while (plan[tenant].size() != 0 && !senders_halt) begin
      cnmp_tb_bag bag = plan[tenant].pop_front();
      senders_busy[tenant] = 1;
      send_bag(bag, gap);
      senders_busy[tenant] = 0;
      if (gap != 0) repeat ($urandom_range(0, gap)) @(posedge clk);
    end
  endtask

  // +det_rows_only keeps deterministic bags away from packets without rows, to look past that
  // failure while it stands. No test in the suite sets it.
  function automatic void plan_bag(cnmp_tb_bag bag);
    if (det_rows_only && bag.det) begin
      bag.trailing_end = 0;
      if (bag.rows.size() == 0) bag.det = 0;
    end
    plan[bag.tenant].push_back(bag);
  endfunction

  // Starts one sender per tenant with planned bags.
  task automatic start_senders(int unsigned gap = 0);
    for (int t = 0; t < NUM_TENANTS; t++)
      if (plan[t].size() != 0) begin
        automatic int unsigned tenant = t;
        senders++;
        fork
          begin
            run_tenant(tenant, gap);
            senders--;
          end
        join_none
      end
  endtask

  task automatic wait_senders();
    while (senders != 0) @(posedge clk);
  endtask

  // Every started bag finished, read out or freed after an abort.
  task automatic wait_bags_done();
    bit busy;
    do begin
      @(posedge clk);
      busy = senders != 0;
      foreach (active[s]) if (active[s] != null) busy = 1;
    end while (busy && !ended);
  endtask

  task automatic run_plan(int unsigned gap = 0);
    start_senders(gap);
    wait_senders();
    wait_bags_done();
  endtask

  // Senders stop at a bag boundary, so that no bag is left half sent.
  task automatic halt_senders();
    bit busy;
    senders_halt = 1;
    do begin
      @(posedge clk);
      busy = 0;
      foreach (senders_busy[t]) if (senders_busy[t]) busy = 1;
    end while (busy);
    wait_senders();
    foreach (plan[t]) plan[t].delete();
    senders_halt = 0;
  endtask

  // END-OF-TEST CHECKS
  task automatic final_checks();
    u_ctl.wait_writes_done();
    u_ctl.settle(4000, "end of traffic");
    void'(check_reads());
    for (int t = 0; t < NUM_TENANTS; t++)
      if (tenant_used[t] != 0) begin
        u_ctl.reg_check(16'(16'h0200 + 16 * t), $sformatf("ERR_ECC_CORR[%0d]", t));
        u_ctl.reg_check(16'(16'h0204 + 16 * t), $sformatf("ERR_ECC_UNCORR[%0d]", t));
        u_ctl.reg_check(16'(16'h0208 + 16 * t), $sformatf("ERR_BOUNDS[%0d]", t));
        u_ctl.reg_check(16'(16'h020C + 16 * t), $sformatf("ERR_PROTOCOL[%0d]", t));
      end
  endtask

  function automatic void require(bit condition, string what);
    if (!condition) tb_fail(what);
  endfunction

  `include "cnmp_tb_rank_tests.svh"

  // Set-up shared by every test, run by the process of the test named by +test.
  function automatic bit test_selected(string name);
    string hsiao;
    string wanted;
    if (!$value$plusargs("test=%s", wanted) || wanted != name) return 0;
    test_name = name;
    verbose = $test$plusargs("verbose");
    data_latency = READ_LATENCY;
    det_rows_only = $test$plusargs("det_rows_only");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    hsiao = hsiao_self_check();
    if (hsiao != "") tb_fail({"Hsiao table: ", hsiao});
    $display("%s seed %0d", test_name, seed);
    return 1;
  endfunction

  initial begin
    string wanted;
    if (!$value$plusargs("test=%s", wanted) || !known_test(wanted)) begin
      test_name = wanted;
      tb_fail($sformatf("no test named '%s'", wanted));
      end_test();
    end
  end

endmodule
