module cnmp_tb_rank_monitor
  import cnmp_pkg::*;
  import cnmp_tb_pkg::*;
  import cnmp_tb_rank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_rank_win_grant,
    input logic ctl_rank_win_close,
    input logic rank_ctl_win_released,
    input logic [NUM_SUBCH-1:0] rank_dram_cmd_valid,
    input dram_cmd_t [NUM_SUBCH-1:0] rank_dram_cmd,
    input logic [NUM_SUBCH-1:0] dram_rank_rd_valid
);

  typedef int unsigned tenant_counts_t[NUM_TENANTS];

  logic [DRAM_ROW_W-1:0] open_row[NUM_SUBCH][BANKS_PER_SUBCH];
  bit bank_open[NUM_SUBCH][BANKS_PER_SUBCH];

  // DATA BUS BUSY
  bit busy_on;
  longint unsigned busy_cycles[NUM_SUBCH];
  longint unsigned busy_span;

  // BURST SHARES
  bit share_on;
  int unsigned share_period;
  int unsigned share_elapsed;
  tenant_counts_t share_count;
  tenant_counts_t share_windows[$];

  // WINDOW CLOSE
  bit close_q;
  bit released_q;
  bit close_pending;
  longint close_edge;
  longint last_command_edge;
  int unsigned close_latency[$];
  int unsigned banks_open_at_release[$];
  longint prea_edge[NUM_SUBCH];
  bit prea_seen[NUM_SUBCH];
  int unsigned prea_to_release[$];  // from the later PREA, 0 when a subchannel had none

  // MID-ROW CLOSE TRIGGER
  longint last_rd_cycle[NUM_SUBCH];

  // ROWS ACROSS WINDOWS
  bit grant_q;
  int unsigned grants;
  int unsigned row_window[longint unsigned];  // window of a row's first burst, by table and row
  int unsigned rows_across_windows;
  bit mid_row_arm;
  bit mid_row_seen;
  int unsigned mid_row_min_bursts = 3;

  function automatic void busy_start();
    busy_on = 1;
    busy_span = 0;
    foreach (busy_cycles[s]) busy_cycles[s] = 0;
  endfunction

  function automatic void busy_stop();
    busy_on = 0;
  endfunction

  function automatic real busy_fraction(int unsigned s);
    return busy_span == 0 ? 0.0 : real'(busy_cycles[s]) / real'(busy_span);
  endfunction

  function automatic void share_start(int unsigned period);
    share_on = 1;
    share_period = period;
    share_elapsed = 0;
    share_windows.delete();
    foreach (share_count[t]) share_count[t] = 0;
  endfunction

  function automatic void share_stop();
    share_on = 0;
  endfunction

  function automatic int unsigned total_open_banks();
    int unsigned count = 0;
    foreach (bank_open[s, b]) if (bank_open[s][b]) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    mid_row_seen = 0;

    if (busy_on) begin
      busy_span++;
      for (int s = 0; s < NUM_SUBCH; s++) if (dram_rank_rd_valid[s]) busy_cycles[s]++;
    end

    if (share_on) begin
      share_elapsed++;
      if (share_elapsed == share_period) begin
        share_windows.push_back(share_count);
        foreach (share_count[t]) share_count[t] = 0;
        share_elapsed = 0;
      end
    end

    // Commands
    for (int s = 0; s < NUM_SUBCH; s++)
      if (rank_dram_cmd_valid[s] && rank_dram_cmd[s].op != DRAM_NOP) begin
        int unsigned bank;
        bank = 32'({rank_dram_cmd[s].bg, rank_dram_cmd[s].bank});
        if (close_pending) last_command_edge = cycle;
        last_command_cycle[s] = cycle;
        case (rank_dram_cmd[s].op)
          DRAM_ACT: begin
            open_row[s][bank] = rank_dram_cmd[s].row;
            bank_open[s][bank] = 1;
          end
          DRAM_PRE: bank_open[s][bank] = 0;
          DRAM_PREA: begin
            foreach (bank_open[s][b]) bank_open[s][b] = 0;
            if (close_pending) begin
              prea_edge[s] = cycle;
              prea_seen[s] = 1;
            end
          end
          DRAM_RD: begin
            int unsigned addr, table_id, tenant, burst;
            logic [LROW_W-1:0] row;
            addr = burst_address_of(model.col_bits, s[0], rank_dram_cmd[s].bg, rank_dram_cmd[s].bank,
                                    open_row[s][bank], rank_dram_cmd[s].col);
            last_rd_cycle[s] = cycle;
            if (map_burst(addr, table_id, tenant, row, burst)) begin
              longint unsigned key = (longint'(table_id) << 32) | longint'(row);
              if (burst == 0) row_window[key] = grants;
              else if (row_window.exists(key) && row_window[key] != grants) begin
                rows_across_windows++;
                row_window.delete(key);
              end
              if (share_on) share_count[tenant]++;
              if (first_waiting[tenant]) begin
                first_waiting[tenant] = 0;
                first_latency[tenant].push_back(cycle - first_arm_cycle[tenant]);
              end
              if (mid_row_arm && model.tables[table_id].row_bursts >= mid_row_min_bursts && burst != 0 &&
                  burst != model.tables[table_id].row_bursts - 1)
                mid_row_seen = 1;
            end
          end
          default: ;
        endcase
      end

    // Close request to last command
    if (!rst_n) begin
      close_pending = 0;
      foreach (bank_open[s, b]) bank_open[s][b] = 0;
    end else begin
      if (ctl_rank_win_close && !close_q && ctl_rank_win_grant && !rank_ctl_win_released) begin
        close_pending = 1;
        close_edge = cycle;
        last_command_edge = cycle;
        foreach (prea_seen[s]) prea_seen[s] = 0;
      end
      if (close_pending && rank_ctl_win_released && !released_q) begin
        longint later_prea;
        later_prea = prea_edge[0] > prea_edge[1] ? prea_edge[0] : prea_edge[1];
        close_pending = 0;
        close_latency.push_back(32'(last_command_edge - close_edge));
        banks_open_at_release.push_back(total_open_banks());
        prea_to_release.push_back(prea_seen[0] && prea_seen[1] ? 32'(cycle - later_prea) : 0);
      end
    end
    if (ctl_rank_win_grant && !grant_q) grants++;
    grant_q = ctl_rank_win_grant;
    close_q = ctl_rank_win_close;
    released_q = rank_ctl_win_released;
  end

endmodule
