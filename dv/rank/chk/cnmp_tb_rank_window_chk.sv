module cnmp_tb_rank_window_chk
  import cnmp_pkg::*;
  import cnmp_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_rank_win_grant,
    input logic ctl_rank_win_close,
    input logic rank_ctl_win_released,
    input logic [NUM_SUBCH-1:0] rank_dram_cmd_valid,
    input dram_cmd_t [NUM_SUBCH-1:0] rank_dram_cmd
);

  bit bank_open[NUM_SUBCH][BANKS_PER_SUBCH];
  bit prea_since_close[NUM_SUBCH];
  bit released_q;
  bit first_edge;

  function automatic int unsigned open_banks(int unsigned s);
    int unsigned count = 0;
    foreach (bank_open[s][b]) if (bank_open[s][b]) count++;
    return count;
  endfunction

  // BANK STATE AND RELEASE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (bank_open[s, b]) bank_open[s][b] = 0;
      foreach (prea_since_close[s]) prea_since_close[s] = 0;
      released_q = 1;
      first_edge = 1;
    end else begin
      if (first_edge) begin
        a_released_out_of_reset :
        assert (rank_ctl_win_released)
        else tb_fail("released low in the first cycle out of reset");
        first_edge = 0;
      end
      for (int s = 0; s < NUM_SUBCH; s++)
        if (rank_dram_cmd_valid[s])
          case (rank_dram_cmd[s].op)
            DRAM_ACT: bank_open[s][{rank_dram_cmd[s].bg, rank_dram_cmd[s].bank}] = 1;
            DRAM_PRE: bank_open[s][{rank_dram_cmd[s].bg, rank_dram_cmd[s].bank}] = 0;
            DRAM_PREA: begin
              foreach (bank_open[s][b]) bank_open[s][b] = 0;
              if (ctl_rank_win_close) prea_since_close[s] = 1;
            end
            default: ;
          endcase
      if (rank_ctl_win_released && !released_q) begin
        for (int s = 0; s < NUM_SUBCH; s++) begin
          a_banks_closed_at_release :
          assert (open_banks(s) == 0)
          else tb_fail($sformatf("window released with %0d banks open on subchannel %0d", open_banks(s), s));
          a_prea_before_release :
          assert (prea_since_close[s])
          else tb_fail($sformatf("window released without PREA on subchannel %0d", s));
        end
      end
      if (!ctl_rank_win_close) foreach (prea_since_close[s]) prea_since_close[s] = 0;
      released_q = rank_ctl_win_released;
    end
  end

  // WINDOW RULE
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    a_command_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rank_dram_cmd_valid[s] && rank_dram_cmd[s].op != DRAM_NOP |->
                     ctl_rank_win_grant && !rank_ctl_win_released)
    else tb_fail($sformatf("command on subchannel %0d outside a window", s));

    a_no_act_after_close :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $past(ctl_rank_win_close) && rank_dram_cmd_valid[s] |-> rank_dram_cmd[s].op != DRAM_ACT)
    else tb_fail($sformatf("ACT on subchannel %0d after the close request", s));

    a_known_op :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rank_dram_cmd_valid[s] |-> rank_dram_cmd[s].op <= DRAM_PREA)
    else tb_fail($sformatf("undefined command op on subchannel %0d", s));
  end

  a_released_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_rank_win_grant |-> rank_ctl_win_released)
  else tb_fail("released low while no window is granted");

  a_release_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rank_ctl_win_released) |-> $past(ctl_rank_win_close))
  else tb_fail("released raised without a close request");

  a_released_falls_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(rank_ctl_win_released) |-> $past(ctl_rank_win_grant))
  else tb_fail("released lowered before a grant was sampled");

  // Controller side of the handshake
  a_close_while_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_rank_win_close |-> ctl_rank_win_grant)
  else tb_fail("controller raised close without grant");

  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_rank_win_close && !rank_ctl_win_released |=> ctl_rank_win_close && ctl_rank_win_grant)
  else tb_fail("controller dropped close or grant before released");

endmodule
