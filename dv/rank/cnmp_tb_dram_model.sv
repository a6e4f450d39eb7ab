module cnmp_tb_dram_model
  import cnmp_pkg::*;
  import cnmp_tb_pkg::*;
#(
    parameter int SUBCH = 0,
    parameter int STORE_ID = 0,  // rank whose coded contents this device serves
    parameter int READ_LATENCY = 12
) (
    input logic clk,
    input logic rank_rst_n,  // only to tell a reset from a window release
    input logic ctl_rank_win_grant,
    input logic rank_ctl_win_released,
    input dram_timing_t timing,
    input logic [2:0] col_bits,
    input logic rank_dram_cmd_valid,
    input dram_cmd_t rank_dram_cmd,
    output logic dram_rank_rd_valid,
    output logic [DRAM_DATA_W-1:0] dram_rank_rd_data
);

  localparam longint NEVER = -64'sd1000000;
  localparam int BANKS = BANKS_PER_SUBCH;
  localparam int GROUPS = 1 << BG_W;

  cnmp_tb_beat_store store;
  string name;
  int unsigned read_latency = READ_LATENCY;  // a test may set another value before traffic

  // BANK AND TIMING STATE
  longint now;
  bit bank_open[BANKS];
  logic [DRAM_ROW_W-1:0] open_row[BANKS];
  longint last_act[BANKS];
  longint last_pre[BANKS];
  longint last_act_group[GROUPS];
  longint last_rd_group[GROUPS];
  longint last_act_any;
  longint last_rd_any;
  longint last_prea;
  longint act_history[$];
  bit prea_in_window;
  bit released_q;
  bit grant_q;

  // READ DATA IN FLIGHT
  logic [DRAM_DATA_W-1:0] data_due[longint];  // by the edge at which the rank samples it

  // COUNTS
  int unsigned act_count;
  int unsigned rd_count;
  int unsigned pre_count;
  int unsigned prea_count;

  function automatic void device_error(string msg);
    tb_fail($sformatf("%s: %s", name, msg));
  endfunction

  function automatic void check_gap(string rule, longint from, int unsigned minimum, string scope);
    if (now - from < longint'(minimum))
      device_error($sformatf("%s violated (%s): %0d cycles, minimum %0d", rule, scope, now - from, minimum));
  endfunction

  // The controller closes every bank itself when the rank is reset with a window open.
  function automatic void controller_precharge();
    for (int b = 0; b < BANKS; b++) begin
      bank_open[b] = 0;
      last_pre[b] = now;
    end
    last_prea = now;
  endfunction

  function automatic int unsigned open_banks();
    int unsigned count = 0;
    foreach (bank_open[b]) if (bank_open[b]) count++;
    return count;
  endfunction

  initial begin
    name = $sformatf("dram%0d", SUBCH);
    store = dram_store(STORE_ID);
    now = 0;
    foreach (bank_open[b]) begin
      bank_open[b] = 0;
      open_row[b] = '0;
      last_act[b] = NEVER;
      last_pre[b] = NEVER;
    end
    foreach (last_act_group[g]) begin
      last_act_group[g] = NEVER;
      last_rd_group[g] = NEVER;
    end
    last_act_any = NEVER;
    last_rd_any = NEVER;
    last_prea = NEVER;
    prea_in_window = 0;
    released_q = 1;
    grant_q = 0;
    check_read_latency();
  end

  function automatic void check_read_latency();
    if (read_latency < 2 || read_latency > DRAM_RL_MAX)
      device_error($sformatf("read latency %0d outside 2 to %0d", read_latency, DRAM_RL_MAX));
  endfunction

  function automatic void set_read_latency(int unsigned latency);
    if (data_due.size() != 0) device_error("read latency changed with read data in flight");
    read_latency = latency;
    check_read_latency();
  endfunction

  // COMMANDS
  function automatic void do_act(int unsigned b, int unsigned group, logic [DRAM_ROW_W-1:0] row);
    if (bank_open[b]) device_error($sformatf("ACT to open bank bg %0d bank %0d", group, b % 4));
    check_gap("tRP", last_pre[b], timing.t_rp, $sformatf("bank %0d", b));
    check_gap("tRC", last_act[b], timing.t_rc, $sformatf("bank %0d", b));
    check_gap("tRRD_L", last_act_group[group], timing.t_rrd_l, $sformatf("bg %0d", group));
    check_gap("tRRD_S", last_act_any, timing.t_rrd_s, "subchannel");
    if (act_history.size() >= 4) check_gap("tFAW", act_history[act_history.size()-4], timing.t_faw, "subchannel");
    bank_open[b] = 1;
    open_row[b] = row;
    last_act[b] = now;
    last_act_group[group] = now;
    last_act_any = now;
    act_history.push_back(now);
    if (act_history.size() > 4) void'(act_history.pop_front());
    act_count++;
  endfunction

  function automatic void do_rd(int unsigned b, int unsigned group, logic [DRAM_COL_W-1:0] col);
    int unsigned addr;
    coded_burst_t coded;
    if (!bank_open[b]) begin
      device_error($sformatf("RD to closed bank bg %0d bank %0d", group, b % 4));
      return;
    end
    if (col_bits < 1 || col_bits > DRAM_COL_W) device_error($sformatf("col_bits %0d", col_bits));
    if ((32'(col) >> col_bits) != 0)
      device_error($sformatf("RD column %0d has bits above col_bits %0d", col, col_bits));
    check_gap("tRCD", last_act[b], timing.t_rcd, $sformatf("bank %0d", b));
    check_gap("tCCD_L", last_rd_group[group], timing.t_ccd_l, $sformatf("bg %0d", group));
    check_gap("tCCD_S", last_rd_any, timing.t_ccd_s, "subchannel");
    last_rd_group[group] = now;
    last_rd_any = now;
    rd_count++;

    // Data follows on two consecutive cycles
    addr = burst_address_of(col_bits, SUBCH[0], BG_W'(group), BANK_W'(b % 4), open_row[b], col);
    coded = store.read(addr);
    store.count_rd(addr);
    if (data_due.exists(now + read_latency) || data_due.exists(now + read_latency + 1))
      device_error("read data of two RD commands overlap on the data bus");
    data_due[now+read_latency] = coded[0+:DRAM_DATA_W];
    data_due[now+read_latency+1] = coded[DRAM_DATA_W+:DRAM_DATA_W];
  endfunction

  function automatic void do_pre(int unsigned b);
    pre_count++;
    if (!bank_open[b]) return;
    check_gap("tRAS", last_act[b], timing.t_ras, $sformatf("bank %0d", b));
    bank_open[b] = 0;
    last_pre[b] = now;
  endfunction

  function automatic void do_prea();
    prea_count++;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_open[b]) check_gap("tRAS", last_act[b], timing.t_ras, $sformatf("bank %0d at PREA", b));
      bank_open[b] = 0;
      last_pre[b] = now;
    end
    last_prea = now;
    prea_in_window = 1;
  endfunction

  // A command of the host controller while the rank holds no window, called at the falling edge
  // after the rising edge it belongs to. Controller reads are not modelled, because their data
  // would reach the rank.
  function automatic void controller_command(dram_cmd_t cmd);
    int unsigned b = 32'({cmd.bg, cmd.bank});
    if (ctl_rank_win_grant || !rank_ctl_win_released)
      device_error($sformatf("controller %s while the rank holds a window", cmd.op.name()));
    case (cmd.op)
      DRAM_ACT: do_act(b, 32'(cmd.bg), cmd.row);
      DRAM_PRE: do_pre(b);
      DRAM_PREA: begin
        for (int k = 0; k < BANKS; k++) begin
          if (bank_open[k]) check_gap("tRAS", last_act[k], timing.t_ras, $sformatf("bank %0d at PREA", k));
          bank_open[k] = 0;
          last_pre[k] = now;
        end
      end
      default: device_error($sformatf("controller command op %0d", cmd.op));
    endcase
  endfunction

  always @(posedge clk) begin
    int unsigned b;
    int unsigned group;
    now = now + 1;
    b = 32'({rank_dram_cmd.bg, rank_dram_cmd.bank});
    group = 32'(rank_dram_cmd.bg);

    // Window rule
    if (rank_dram_cmd_valid && rank_dram_cmd.op != DRAM_NOP) begin
      if (!ctl_rank_win_grant || rank_ctl_win_released)
        device_error($sformatf("%s outside a window (grant %0d released %0d)", rank_dram_cmd.op.name(),
                               ctl_rank_win_grant, rank_ctl_win_released));
      case (rank_dram_cmd.op)
        DRAM_ACT: do_act(b, group, rank_dram_cmd.row);
        DRAM_RD: do_rd(b, group, rank_dram_cmd.col);
        DRAM_PRE: do_pre(b);
        DRAM_PREA: do_prea();
        default: device_error($sformatf("undefined command op %0d", rank_dram_cmd.op));
      endcase
    end

    // Release of a window
    if (ctl_rank_win_grant && !grant_q) prea_in_window = 0;
    if (rank_ctl_win_released && !released_q && rank_rst_n) begin
      if (open_banks() != 0) device_error($sformatf("window released with %0d banks open", open_banks()));
      if (!prea_in_window) device_error("window released without a PREA");
      else if (now - last_prea < longint'(timing.t_rp))
        device_error($sformatf("released %0d cycles after PREA, tRP %0d", now - last_prea, timing.t_rp));
    end
    released_q = rank_ctl_win_released;
    grant_q = ctl_rank_win_grant;

    // Data for the next edge; garbage while idle
    if (data_due.exists(now + 1)) begin
      dram_rank_rd_valid <= 1'b1;
      dram_rank_rd_data <= data_due[now+1];
      data_due.delete(now + 1);
    end else begin
      logic [DRAM_DATA_W-1:0] noise;
      for (int i = 0; i < DRAM_DATA_W / 32; i++) noise[32*i+:32] = $urandom;
      dram_rank_rd_valid <= 1'b0;
      dram_rank_rd_data <= noise;
    end
  end

endmodule
