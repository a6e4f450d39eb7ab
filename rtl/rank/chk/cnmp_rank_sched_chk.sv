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
    input rank_tenant_cfg_t [NUM_TENANTS-1:0]             regs_tenant_cfg,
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
    input logic      [ NUM_TENANTS-1:0][DeficitWidth-1:0] deficit,
    input logic                                           switch_turn,
    input logic                                           nxt_new_q,
    input logic      [    TENANT_W-1:0]                   nxt_q,
    input logic      [    TENANT_W-1:0]                   ring_q,
    input logic                                           cur_early_q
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

  // SHADOW DEFICIT
  // The deficit rules applied with the charge taken in the pick cycle. The turn decisions
  // come from the scheduler, and the arithmetic is redone here, so the effective deficit
  // of every tenant must equal its shadow in every cycle.
  localparam int ShadowWidth = DeficitWidth + 3;

  typedef logic signed [ShadowWidth-1:0] shadow_t;

  shadow_t [NUM_TENANTS-1:0] shadow_q;
  shadow_t shadow_flight_q;  // charge of the pick in flight
  shadow_t [NUM_TENANTS-1:0] quantum_q;
  shadow_t pick_charge_rule;
  logic pick_early;
  logic [TENANT_W-1:0] search_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        quantum_q[t] <= shadow_t'(2);
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        quantum_q[t] <= (regs_tenant_cfg[t].weight == '0) ? shadow_t'(2) :
            shadow_t'(2 * int'(regs_tenant_cfg[t].weight));
      end
    end
  end

  // An early pick of a marker is free, every other pick costs its rb_cost.
  assign pick_early = pick_first || (pick_nxt && nxt_new_q) || (pick_cur && cur_early_q);
  assign pick_charge_rule = (pick_early && (pick_cost.rq_cost == '0)) ? '0 :
      shadow_t'(pick_cost.rb_cost);
  assign search_start = ring_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      shadow_flight_q <= '0;
    end else begin
      shadow_flight_q <= pick_valid ? pick_charge_rule : '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        shadow_t base;
        shadow_t repaid;
        logic passed;

        base = shadow_q[t];
        passed = (TENANT_W'(t) - search_start) <= (nxt_q - search_start);
        if (!ready[t]) begin
          if (mbx_sched_cancel && (pick_tenant_q == TENANT_W'(t))) begin
            base = base + shadow_flight_q;
          end
          repaid = base + quantum_q[t];
          if (base > 0) begin
            shadow_q[t] <= '0;
          end else if (switch_turn && !nxt_new_q && passed && (nxt_q != TENANT_W'(t)) &&
                       (base < 0)) begin
            shadow_q[t] <= (repaid > 0) ? '0 : repaid;
          end else begin
            shadow_q[t] <= base;
          end
        end else begin
          if (switch_turn && (nxt_q == TENANT_W'(t)) && !nxt_new_q) begin
            base = base + quantum_q[t];
          end
          if (pick_valid && (pick_tenant == TENANT_W'(t))) begin
            base = base - pick_charge_rule;
          end
          shadow_q[t] <= base;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_shadow
    a_deficit_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_t'($signed(deficit[t])) == shadow_q[t]);
  end

endmodule
