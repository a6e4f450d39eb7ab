// First-pick bound of the tenant scheduler, as proved in its formal harness.
module cnmp_rank_sched_formal_chk
  import cnmp_pkg::*;
#(
    localparam int DeficitWidth = 7
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic      [NUM_TENANTS-1:0]                   mbx_sched_ready,
    input logic                                          sched_mbx_pick_valid,
    input logic      [   TENANT_W-1:0]                   sched_mbx_pick_tenant,
    // Only the read queue cost tells a row from a marker.
    /* verilator lint_off UNUSEDSIGNAL */
    input row_cost_t                                     pick_cost,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_TENANTS-1:0]                   ready_prev_q,
    input logic      [NUM_TENANTS-1:0][DeficitWidth-1:0] deficit
);

  // Rows of other tenants picked while one waits for the first row of a backlog it started
  // with at most one row of debt. The turn holder and a tenant already chosen as next in the
  // round may each finish a turn (a carry of 15 and a quantum of 30 bursts), and every other
  // tenant may take one early row. Markers are not counted, as any number may go out of turn.
  localparam int OtherRowsMax = 112;
  localparam int CountWidth = 8;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    logic waiting_q;
    logic [CountWidth-1:0] others_q;
    logic starts;
    logic picked;
    logic other_row;

    assign starts = mbx_sched_ready[t] && !ready_prev_q[t] && ($signed(deficit[t]) >= -16);
    assign picked = sched_mbx_pick_valid && (sched_mbx_pick_tenant == TENANT_W'(t));
    assign other_row = sched_mbx_pick_valid && (pick_cost.rq_cost != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
        others_q  <= '0;
      end else if (!mbx_sched_ready[t] || picked) begin
        waiting_q <= 1'b0;
        others_q  <= '0;
      end else if (starts) begin
        waiting_q <= 1'b1;
        others_q  <= CountWidth'(other_row);
      end else if (waiting_q && other_row && (others_q != '1)) begin
        others_q <= others_q + 1'b1;
      end
    end

    a_first_pick_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q |-> others_q <= CountWidth'(OtherRowsMax));
  end

endmodule
