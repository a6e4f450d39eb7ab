// Command, window and timing rules of one subchannel scheduler.
module cnmp_rank_dram_sched_chk
  import cnmp_pkg::*;
#(
    localparam int Banks = BANKS_PER_SUBCH,
    localparam int Groups = 2 ** BG_W,
    localparam int BankIdxW = BG_W + BANK_W
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input rank_cfg_t regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                       ag_ds_req_valid,
    input logic      [RQ_ENTRIES-1:0] entry_valid_q,
    input logic      [RQ_ENTRIES-1:0][RQ_ENTRIES-1:0] older_q,
    input logic                       ds_sched_rq_free,
    input logic                       ds_rr_rd_valid,
    input logic                       ds_rr_discard_valid,
    input logic                       rank_dram_cmd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input dram_cmd_t                  rank_dram_cmd,        // column is free
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       win_ds_open,
    input logic                       win_ds_act_allow,
    input logic                       win_ds_prea_req,
    input logic                       issue_rd,
    input logic                       issue_act,
    input logic                       issue_pre,
    input logic                       issue_prea
);

  typedef logic [TIMING_W-1:0] since_t;

  localparam since_t Long = '1;

  function automatic since_t step(since_t value);
    return (value == Long) ? Long : value + since_t'(1);
  endfunction

  dram_timing_t timing;
  logic cmd_rd;
  logic cmd_act;
  logic cmd_pre;
  logic cmd_prea;
  logic [BankIdxW-1:0] cmd_bank;
  logic [BG_W-1:0] cmd_group;

  assign timing = regs_cfg.timing;
  assign cmd_rd = rank_dram_cmd_valid && (rank_dram_cmd.op == DRAM_RD);
  assign cmd_act = rank_dram_cmd_valid && (rank_dram_cmd.op == DRAM_ACT);
  assign cmd_pre = rank_dram_cmd_valid && (rank_dram_cmd.op == DRAM_PRE);
  assign cmd_prea = rank_dram_cmd_valid && (rank_dram_cmd.op == DRAM_PREA);
  assign cmd_bank = {rank_dram_cmd.bg, rank_dram_cmd.bank};
  assign cmd_group = rank_dram_cmd.bg;

  // REFERENCE BANK STATE
  logic [Banks-1:0] open_q;
  logic [Banks-1:0][DRAM_ROW_W-1:0] row_q;
  since_t [Banks-1:0] since_act_q;
  since_t [Banks-1:0] since_pre_q;
  since_t [Groups-1:0] since_group_rd_q;
  since_t [Groups-1:0] since_group_act_q;
  since_t since_rd_q;
  since_t since_act_all_q;
  since_t [3:0] act_history_q;  // cycles since each of the last four ACTs, newest first

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      since_act_q <= {Banks{Long}};
      since_pre_q <= {Banks{Long}};
      since_group_rd_q <= {Groups{Long}};
      since_group_act_q <= {Groups{Long}};
      since_rd_q <= Long;
      since_act_all_q <= Long;
      act_history_q <= {4{Long}};
    end else begin
      for (int b = 0; b < Banks; b++) begin
        since_act_q[b] <= (cmd_act && (cmd_bank == BankIdxW'(b))) ? since_t'(1) : step(
            since_act_q[b]
        );
        if (cmd_prea || (cmd_pre && (cmd_bank == BankIdxW'(b)))) begin
          since_pre_q[b] <= since_t'(1);
          open_q[b] <= 1'b0;
        end else begin
          since_pre_q[b] <= step(since_pre_q[b]);
          if (cmd_act && (cmd_bank == BankIdxW'(b))) open_q[b] <= 1'b1;
        end
      end
      for (int g = 0; g < Groups; g++) begin
        since_group_rd_q[g] <= (cmd_rd && (cmd_group == BG_W'(g))) ? since_t'(1) : step(
            since_group_rd_q[g]
        );
        since_group_act_q[g] <= (cmd_act && (cmd_group == BG_W'(g))) ? since_t'(1) : step(
            since_group_act_q[g]
        );
      end
      since_rd_q <= cmd_rd ? since_t'(1) : step(since_rd_q);
      since_act_all_q <= cmd_act ? since_t'(1) : step(since_act_all_q);
      for (int k = 0; k < 4; k++) begin
        if (cmd_act) begin
          act_history_q[k] <= (k == 0) ? since_t'(1) : step(act_history_q[k-1]);
        end else begin
          act_history_q[k] <= step(act_history_q[k]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      if (cmd_act && (cmd_bank == BankIdxW'(b))) row_q[b] <= rank_dram_cmd.row;
    end
  end

  logic prea_ras_met;

  always_comb begin
    prea_ras_met = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      if (open_q[b] && (since_act_q[b] < timing.t_ras)) prea_ras_met = 1'b0;
    end
  end

  // AGE ORDER
  // Of two valid entries exactly one is the older, also after an entry is placed first.
  logic age_order_ok;

  always_comb begin
    age_order_ok = 1'b1;
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      for (int j = i + 1; j < RQ_ENTRIES; j++) begin
        if (entry_valid_q[i] && entry_valid_q[j] && (older_q[i][j] == older_q[j][i])) begin
          age_order_ok = 1'b0;
        end
      end
    end
  end

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) age_order_ok);

  // QUEUE
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ag_ds_req_valid |-> !(&entry_valid_q));

  a_rd_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_rd == ds_rr_rd_valid) && ((cmd_rd || ds_rr_discard_valid) == ds_sched_rq_free));

  a_discard_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ds_rr_discard_valid |-> !cmd_rd);

  // COMMANDS AND WINDOW
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {issue_rd, issue_act, issue_pre, issue_prea}
  ));

  a_valid_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_dram_cmd_valid |-> (rank_dram_cmd.op != DRAM_NOP));

  a_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) rank_dram_cmd_valid |-> win_ds_open);

  a_act_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_act |-> win_ds_act_allow);

  a_prea_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_prea |-> win_ds_prea_req);

  // BANK STATE
  a_rd_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_rd |-> open_q[cmd_bank] && (row_q[cmd_bank] == rank_dram_cmd.row));

  // Outside an open window, before the first grant and from the PREA of a close on, every
  // bank of the subchannel is closed.
  a_closed_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n) !win_ds_open |-> open_q == '0);

  a_act_closed_bank :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_act |-> !open_q[cmd_bank]);

  // TIMING
  a_trcd :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_rd |-> since_act_q[cmd_bank] >= timing.t_rcd);

  a_tras_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_pre && open_q[cmd_bank]) |-> since_act_q[cmd_bank] >= timing.t_ras);

  a_tras_prea :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_prea |-> prea_ras_met);

  a_trc :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_act |-> since_act_q[cmd_bank] >= timing.t_rc);

  a_trp :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_act |-> since_pre_q[cmd_bank] >= timing.t_rp);

  a_tccd_l :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_rd |-> since_group_rd_q[cmd_group] >= timing.t_ccd_l);

  a_tccd_s :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_rd |-> since_rd_q >= timing.t_ccd_s);

  a_trrd_l :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_act |-> since_group_act_q[cmd_group] >= timing.t_rrd_l);

  a_trrd_s :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_act |-> since_act_all_q >= timing.t_rrd_s);

  a_tfaw :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_act |-> act_history_q[3] >= timing.t_faw);

endmodule
