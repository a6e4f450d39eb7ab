// Window handshake rules of the shared window controller.
module cnmp_rank_window_chk
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input rank_cfg_t regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                 ctl_rank_win_grant,
    input logic                 ctl_rank_win_close,
    input logic                 rank_ctl_win_released,
    input logic [NUM_SUBCH-1:0] win_ds_open,
    input logic [NUM_SUBCH-1:0] win_ds_act_allow,
    input logic [NUM_SUBCH-1:0] win_ds_prea_req,
    input logic [NUM_SUBCH-1:0] ds_win_prea_ready,
    input logic [NUM_SUBCH-1:0] ds_win_prea_issued
);

  localparam int CloseToLastCommand = 48;

  typedef logic [TIMING_W-1:0] count_t;

  logic close_seen_q;  // close sampled since the window opened
  logic [NUM_SUBCH-1:0] prea_seen_q;
  logic [NUM_SUBCH-1:0] prea_seen_d;
  count_t since_prea_q;  // cycles since the later PREA
  count_t since_close_q;
  logic released_q;
  logic default_timing;

  assign prea_seen_d = prea_seen_q | ds_win_prea_issued;
  assign default_timing = regs_cfg.timing == DEFAULT_TIMING;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_seen_q <= 1'b0;
      prea_seen_q <= '0;
      since_prea_q <= '1;
      since_close_q <= '0;
      released_q <= 1'b1;
    end else begin
      released_q <= rank_ctl_win_released;
      if (rank_ctl_win_released) begin
        close_seen_q  <= 1'b0;
        prea_seen_q   <= '0;
        since_close_q <= '0;
      end else begin
        if (ctl_rank_win_close) close_seen_q <= 1'b1;
        prea_seen_q <= prea_seen_d;
        if (ctl_rank_win_close || close_seen_q) begin
          since_close_q <= (since_close_q == '1) ? since_close_q : since_close_q + count_t'(1);
        end
      end
      if (!(&prea_seen_q) && (&prea_seen_d)) begin
        since_prea_q <= count_t'(1);
      end else if (since_prea_q != '1) begin
        since_prea_q <= since_prea_q + count_t'(1);
      end
    end
  end

  // CONTROLLER SIDE
  a_close_only_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_rank_win_close |-> ctl_rank_win_grant);

  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rank_ctl_win_released |-> ctl_rank_win_grant);

  // RANK SIDE
  a_open_not_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|win_ds_open) |-> !rank_ctl_win_released && ctl_rank_win_grant);

  a_no_act_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|win_ds_act_allow) |-> !ctl_rank_win_close && !close_seen_q);

  a_prea_after_ras :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|win_ds_prea_req) |-> (&ds_win_prea_ready) && close_seen_q);

  a_prea_once :
  assert property (@(posedge clk) disable iff (!rst_n) (ds_win_prea_issued & prea_seen_q) == '0);

  a_prea_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ds_win_prea_issued & ~win_ds_prea_req) == '0);

  a_release_after_trp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!released_q && rank_ctl_win_released && (regs_cfg.timing.t_rp != '0))
      |-> (&prea_seen_q) && (since_prea_q == regs_cfg.timing.t_rp));

  a_release_only_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!released_q && rank_ctl_win_released) |-> close_seen_q);

  a_last_command_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (default_timing && (since_close_q > count_t'(CloseToLastCommand))) |-> (&prea_seen_q));

endmodule
