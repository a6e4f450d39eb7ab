// Credit and pick checks of the tenant scheduler.
module cnmp_rank_sched_chk
  import cnmp_pkg::*;
#(
    localparam int RqFreeWidth  = $clog2(RQ_ENTRIES + 1),
    localparam int RbFreeWidth  = $clog2(RB_ENTRIES + 1),
    localparam int DeficitWidth = 7
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic      [ NUM_TENANTS-1:0]                   mbx_sched_ready,
    input logic      [ NUM_TENANTS-1:0]                   mbx_sched_ready_after,
    input logic                                           mbx_sched_room,
    input logic                                           mbx_sched_cancel,
    input logic                                           pick_valid,
    input logic      [    TENANT_W-1:0]                   pick_tenant,
    input logic                                           pick_valid_q,
    input logic      [    TENANT_W-1:0]                   pick_tenant_q,
    input logic                                           pick_cur,
    input logic                                           pick_nxt,
    input logic                                           pick_first,
    input row_cost_t                                      pick_cost,
    input row_cost_t                                      pick_cost_q,
    input logic      [DeficitWidth-1:0]                   pick_charge_q,
    input logic      [   NUM_SUBCH-1:0][ RqFreeWidth-1:0] rq_free_q,
    input logic      [ RbFreeWidth-1:0]                   rb_free_q,
    input logic      [ NUM_TENANTS-1:0][DeficitWidth-1:0] deficit_q,
    input logic      [   NUM_SUBCH-1:0][ RqFreeWidth-1:0] rq_free,
    input logic      [ RbFreeWidth-1:0]                   rb_free,
    input logic      [ NUM_TENANTS-1:0][DeficitWidth-1:0] deficit
);

  // A carry below the largest row cost plus the largest quantum, and a debt of two rows.
  localparam int MaxRowCost = 16;
  localparam int DeficitHigh = (MaxRowCost - 1) + 2 * (2 ** WEIGHT_W - 1);
  localparam int DeficitLow = -2 * MaxRowCost;

  // The tenant of the pick in flight is offered through its flags after one more row.
  logic [NUM_TENANTS-1:0] ready;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      ready[t] = (pick_valid_q && (pick_tenant_q == TENANT_W'(t))) ? mbx_sched_ready_after[t] :
          mbx_sched_ready[t];
    end
  end

  // ONE PICK PER CYCLE
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({pick_cur, pick_nxt, pick_first}));

  a_pick_backlogged :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> ready[pick_tenant] && mbx_sched_room);

  a_cancel_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) mbx_sched_cancel |-> pick_valid_q);

  // CHARGE IN FLIGHT
  // The stored counts and deficit lack exactly the charge of the pick in flight, and every
  // decision is taken on the charged values.
  for (genvar q = 0; q < NUM_SUBCH; q++) begin : g_rq_flight
    a_rq_charge_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(rq_free_q[q]) == int'(rq_free[q]) + (pick_valid_q ? int'(pick_cost_q.rq_cost) : 0));
  end

  a_rb_charge_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rb_free_q) == int'(rb_free) + (pick_valid_q ? int'(pick_cost_q.rb_cost) : 0));

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_deficit_flight
    logic in_flight;
    logic [DeficitWidth:0] stored_wide;  // one bit wider, so that a wrap shows
    logic [DeficitWidth:0] charged_wide;

    assign in_flight = pick_valid_q && (pick_tenant_q == TENANT_W'(t));
    assign stored_wide = {deficit_q[t][DeficitWidth-1], deficit_q[t]};
    assign charged_wide = {deficit[t][DeficitWidth-1], deficit[t]} +
        (in_flight ? {pick_charge_q[DeficitWidth-1], pick_charge_q} : '0);

    a_deficit_charge_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) stored_wide == charged_wide);
  end

  // Read unsigned, so that a negative charge fails too.
  a_charge_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q |-> pick_charge_q <= DeficitWidth'(MaxRowCost));

  // CREDITS
  for (genvar q = 0; q < NUM_SUBCH; q++) begin : g_rq
    a_rq_capacity :
    assert property (@(posedge clk) disable iff (!rst_n) rq_free_q[q] <= RqFreeWidth'(RQ_ENTRIES));

    a_rq_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid |-> rq_free[q] >= RqFreeWidth'(pick_cost.rq_cost));
  end

  a_rb_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) rb_free_q <= RbFreeWidth'(RB_ENTRIES));

  a_rb_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> rb_free >= RbFreeWidth'(pick_cost.rb_cost));

  // DEFICITS
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_deficit
    a_deficit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) (int'($signed(
        deficit[t]
    )) <= DeficitHigh) && (int'($signed(
        deficit[t]
    )) >= DeficitLow));

    a_idle_no_saving :
    assert property (@(posedge clk) disable iff (!rst_n) !ready[t] |=> ($signed(
        deficit[t]
    ) <= 0) || ready[t]);
  end

endmodule
