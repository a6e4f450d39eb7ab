// Credit return checks of one rank's poll unit, as proved in its formal harness.
module cnmp_host_cp_poll_formal_chk
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input link_state_e                                 link_q,
    input logic        [NUM_TENANTS-1:0][CREDIT_W-1:0] target_q,
    input logic        [NUM_TENANTS-1:0][CREDIT_W-1:0] seen_q,
    input logic        [NUM_TENANTS-1:0][CREDIT_W-1:0] sent_q,
    input logic                                        poll_credit_valid,
    input logic        [CREDIT_W-1:0]                  poll_credit_count
);

  // Counted from what has been passed on, a status never shows more credits than packets
  // were sent, so the port never returns a credit twice and the splitter's count never goes
  // negative.
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    a_credit_within_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        (link_q == LINK_UP) |->
        CREDIT_W'(target_q[t] - seen_q[t]) <= CREDIT_W'(sent_q[t] - seen_q[t]));
  end

  a_credit_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      poll_credit_valid |-> poll_credit_count != '0);

endmodule
