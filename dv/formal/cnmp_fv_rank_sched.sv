// Formal harness of the tenant scheduler at its full size of 16 tenants.
module cnmp_fv_rank_sched
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input rank_tenant_cfg_t [NUM_TENANTS-1:0]                         regs_tenant_cfg,
    input logic             [NUM_TENANTS-1:0]                         mbx_sched_ready,
    input row_cost_t        [NUM_TENANTS-1:0]                         mbx_sched_cost,
    input logic             [NUM_TENANTS-1:0]                         mbx_sched_ready_after,
    input row_cost_t        [NUM_TENANTS-1:0]                         mbx_sched_cost_after,
    input logic                                                       mbx_sched_room,
    input logic                                                       mbx_sched_cancel,
    input logic             [  NUM_SUBCH-1:0]                         ds_sched_rq_free,
    input logic             [            1:0]                         rr_sched_rb_free,
    input logic                                                       ag_sched_ret_valid,
    input credit_ret_t                                                ag_sched_ret,
    input logic                                                       ag_rr_alloc_valid,
    input rb_meta_t                                                   ag_rr_alloc_meta,
    input logic             [   RB_IDX_W-1:0]                         rr_ag_free_idx,
    input logic             [  NUM_SUBCH-1:0]                         ds_rr_rd_valid,
    input logic             [  NUM_SUBCH-1:0][RB_IDX_W-1:0]           ds_rr_rd_idx,
    input logic             [  NUM_SUBCH-1:0]                         ds_rr_discard_valid,
    input logic             [  NUM_SUBCH-1:0][RB_IDX_W-1:0]           ds_rr_discard_idx,
    input logic             [   TENANT_W-1:0]                         watch_tenant
);

  localparam int RqFreeWidth = $clog2(RQ_ENTRIES + 1);
  localparam int RbFreeWidth = $clog2(RB_ENTRIES + 1);
  localparam int MaxRowCost = 16;
  // Cycles from a first backlog to the first pick with room and credits always back, and
  // rows of other tenants picked meanwhile, as in the bound checker
  localparam int FirstPickBound = 40;
  localparam int OtherRowsMax = 112;
  // Tenants that ever have work in the first pick proof, and their largest weight
  localparam int ActiveTenants = 3;
  localparam int MaxWeight = 7;
  localparam int WaitWidth = 8;

  logic sched_mbx_pick_valid;
  logic [TENANT_W-1:0] sched_mbx_pick_tenant;

  cnmp_rank_sched u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_tenant_cfg      (regs_tenant_cfg),
      .mbx_sched_ready      (mbx_sched_ready),
      .mbx_sched_cost       (mbx_sched_cost),
      .mbx_sched_ready_after(mbx_sched_ready_after),
      .mbx_sched_cost_after (mbx_sched_cost_after),
      .mbx_sched_room       (mbx_sched_room),
      .mbx_sched_cancel     (mbx_sched_cancel),
      .sched_mbx_pick_valid (sched_mbx_pick_valid),
      .sched_mbx_pick_tenant(sched_mbx_pick_tenant),
      .ds_sched_rq_free     (ds_sched_rq_free),
      .rr_sched_rb_free     (rr_sched_rb_free),
      .ag_sched_ret_valid   (ag_sched_ret_valid),
      .ag_sched_ret         (ag_sched_ret),
      .ag_rr_alloc_valid    (ag_rr_alloc_valid),
      .ag_rr_alloc_meta     (ag_rr_alloc_meta),
      .rr_ag_free_idx       (rr_ag_free_idx),
      .ds_rr_rd_valid       (ds_rr_rd_valid),
      .ds_rr_rd_idx         (ds_rr_rd_idx),
      .ds_rr_discard_valid  (ds_rr_discard_valid),
      .ds_rr_discard_idx    (ds_rr_discard_idx)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // CONFIGURATION AND HEAD ROWS
  // The configuration is held, and a head row keeps its cost until it is picked. A row costs
  // its burst count in both read queues and the return buffer, and a marker one return entry.
  // The registered pick is the one in flight, and for its tenant the row offered is the one
  // after it. The pick of this cycle is taken from inside the scheduler.
  logic pick_valid;
  logic [TENANT_W-1:0] pick_tenant;
  logic [NUM_TENANTS-1:0] picked;
  logic [NUM_TENANTS-1:0] offered;
  row_cost_t [NUM_TENANTS-1:0] offered_cost;

  assign pick_valid  = u_dut.pick_valid;
  assign pick_tenant = u_dut.pick_tenant;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      picked[t] = pick_valid && (pick_tenant == TENANT_W'(t));
      if (sched_mbx_pick_valid && (sched_mbx_pick_tenant == TENANT_W'(t))) begin
        offered[t] = mbx_sched_ready_after[t];
        offered_cost[t] = mbx_sched_cost_after[t];
      end else begin
        offered[t] = mbx_sched_ready[t];
        offered_cost[t] = mbx_sched_cost[t];
      end
    end
  end

  rank_tenant_cfg_t [NUM_TENANTS-1:0] cfg_prev_q;
  logic [TENANT_W-1:0] watch_prev_q;
  logic [NUM_TENANTS-1:0] ready_prev_q;
  logic [NUM_TENANTS-1:0] picked_prev_q;
  row_cost_t [NUM_TENANTS-1:0] cost_prev_q;

  always_ff @(posedge clk) begin
    cfg_prev_q <= regs_tenant_cfg;
    watch_prev_q <= watch_tenant;
    ready_prev_q <= offered;
    picked_prev_q <= picked;
    cost_prev_q <= offered_cost;
  end

  always_comb begin
    if (!init_q) begin
      assume (regs_tenant_cfg == cfg_prev_q);
      assume (watch_tenant == watch_prev_q);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (ready_prev_q[t] && !picked_prev_q[t] && offered[t]) begin
          assume (offered_cost[t] == cost_prev_q[t]);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      assume ((offered_cost[t].rb_cost >= ROW_BURSTS_W'(1)) &&
              (offered_cost[t].rb_cost <= ROW_BURSTS_W'(MaxRowCost)));
      assume ((offered_cost[t].rq_cost == offered_cost[t].rb_cost) ||
              ((offered_cost[t].rq_cost == '0) && (offered_cost[t].rb_cost == ROW_BURSTS_W'(1))));
    end
  end

  // A pick in flight can be dropped by the mailbox, which gives its credits back.
  row_cost_t flight_cost_q;

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      flight_cost_q <= offered_cost[pick_tenant];
    end
  end

  always_comb begin
    assume (!mbx_sched_cancel || sched_mbx_pick_valid);
  end

  // CREDIT LEDGER
  // Entries taken by picks and not yet given back. Returns never exceed what is held.
  logic [NUM_SUBCH-1:0][RqFreeWidth-1:0] rq_held_q;
  logic [RbFreeWidth-1:0] rb_held_q;
  logic [NUM_SUBCH-1:0][RqFreeWidth+1:0] rq_back;
  logic [RbFreeWidth+1:0] rb_back;
  row_cost_t pick_cost;

  logic [NUM_SUBCH-1:0][RqFreeWidth+1:0] rq_unit_back;
  logic [RbFreeWidth+1:0] rb_unit_back;
  logic [RqFreeWidth+1:0] rq_cancel_back;
  logic [RbFreeWidth+1:0] rb_cancel_back;

  assign pick_cost = offered_cost[pick_tenant];
  assign rq_cancel_back = mbx_sched_cancel ? (RqFreeWidth + 2)'(flight_cost_q.rq_cost) : '0;
  assign rb_cancel_back = mbx_sched_cancel ? (RbFreeWidth + 2)'(flight_cost_q.rb_cost) : '0;

  // The units never return the entries of a dropped pick, which come back on the cancel.
  always_comb begin
    rq_unit_back[0] = (RqFreeWidth + 2)'(ds_sched_rq_free[0]) +
        (ag_sched_ret_valid ? (RqFreeWidth + 2)'(ag_sched_ret.rq0) : '0);
    rq_unit_back[1] = (RqFreeWidth + 2)'(ds_sched_rq_free[1]) +
        (ag_sched_ret_valid ? (RqFreeWidth + 2)'(ag_sched_ret.rq1) : '0);
    rb_unit_back = (RbFreeWidth + 2)'(rr_sched_rb_free) +
        (ag_sched_ret_valid ? (RbFreeWidth + 2)'(ag_sched_ret.rb) : '0);
    for (int q = 0; q < NUM_SUBCH; q++) begin
      assume (rq_unit_back[q] + rq_cancel_back <= (RqFreeWidth + 2)'(rq_held_q[q]));
      rq_back[q] = rq_unit_back[q] + rq_cancel_back;
    end
    assume (rb_unit_back + rb_cancel_back <= (RbFreeWidth + 2)'(rb_held_q));
    rb_back = rb_unit_back + rb_cancel_back;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_held_q <= '0;
      rb_held_q <= '0;
    end else begin
      for (int q = 0; q < NUM_SUBCH; q++) begin
        rq_held_q[q] <= rq_held_q[q] - RqFreeWidth'(rq_back[q]) +
            (pick_valid ? RqFreeWidth'(pick_cost.rq_cost) : '0);
      end
      rb_held_q <= rb_held_q - RbFreeWidth'(rb_back) +
          (pick_valid ? RbFreeWidth'(pick_cost.rb_cost) : '0);
    end
  end

`ifdef FIRST_PICK
  // FIRST PICK ENVIRONMENT
  // Every taken credit comes back in the next cycle and the mailbox always has room, so the
  // wait measured is the scheduler's own. Three tenants have work, at weights up to 7. The
  // watched tenant is idle until its first backlog and then keeps its head row until it is
  // picked.
  logic seen_q;
  logic done_q;
  logic [WaitWidth-1:0] wait_q;
  logic [WaitWidth-1:0] others_q;

  always_comb begin
    assume (mbx_sched_room);
    assume (!mbx_sched_cancel);
    assume (ds_sched_rq_free == '0);
    assume (rr_sched_rb_free == '0);
    assume (!ag_rr_alloc_valid);
    assume (ds_rr_rd_valid == '0);
    assume (ds_rr_discard_valid == '0);
    assume (ag_sched_ret_valid);
    assume (ag_sched_ret.rq0 == ROW_BURSTS_W'(rq_held_q[0]));
    assume (ag_sched_ret.rq1 == ROW_BURSTS_W'(rq_held_q[1]));
    assume (ag_sched_ret.rb == ROW_BURSTS_W'(rb_held_q));
    assume (watch_tenant < TENANT_W'(ActiveTenants));
    for (int t = 0; t < ActiveTenants; t++) begin
      assume (regs_tenant_cfg[t].weight <= WEIGHT_W'(MaxWeight));
    end
    for (int t = ActiveTenants; t < NUM_TENANTS; t++) begin
      assume (!offered[t]);
    end
    if (done_q) begin
      assume (!offered[watch_tenant]);
    end
    if (seen_q && !done_q) begin
      assume (offered[watch_tenant]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      done_q <= 1'b0;
      wait_q <= '0;
      others_q <= '0;
    end else begin
      if (offered[watch_tenant]) begin
        seen_q <= 1'b1;
      end
      if (picked[watch_tenant]) begin
        done_q <= 1'b1;
      end
      if (offered[watch_tenant] && !picked[watch_tenant] && !done_q) begin
        wait_q <= wait_q + 1'b1;
        if (pick_valid && (pick_cost.rq_cost != '0)) begin
          others_q <= others_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_first_pick : assert (wait_q <= WaitWidth'(FirstPickBound));
      a_first_pick_bound : assert (others_q <= WaitWidth'(OtherRowsMax));
    end
  end

`elsif DEFICIT
  // DEFICIT RANGE
  // A tenant gains a quantum only as it takes the turn, and it gives the turn up with less
  // than a row of saving. Only a row taken early goes below zero, and a tenant takes a row
  // early from at most one row of debt.
  always_comb begin
    if (rst_n) begin
      if (u_dut.cur_credit_q) begin
        assert (u_dut.cur_early_q && !u_dut.new_q[u_dut.cur_q]);
      end
      if (u_dut.turn_valid_q && u_dut.cur_credit_q && offered[u_dut.cur_q] &&
          (offered_cost[u_dut.cur_q].rq_cost != '0)) begin
        assert ($signed(u_dut.deficit[u_dut.cur_q]) >= -16);
      end
      if (u_dut.nxt_valid_q && u_dut.nxt_new_q && offered[u_dut.nxt_q] &&
          (offered_cost[u_dut.nxt_q].rq_cost != '0)) begin
        assert ($signed(u_dut.deficit[u_dut.nxt_q]) >= -16);
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (!u_dut.turn_valid_q || (u_dut.cur_q != TENANT_W'(t)) || u_dut.cur_early_q ||
            u_dut.new_q[t]) begin
          assert ($signed(u_dut.deficit[t]) <= 15);
        end
        if (u_dut.new_q[t] && offered[t] && (offered_cost[t].rq_cost != '0)) begin
          assert ($signed(u_dut.deficit[t]) >= -16);
        end
        assert (($signed(u_dut.deficit[t]) <= 45) && ($signed(u_dut.deficit[t]) >= -32));
        // The stored deficit lacks exactly the charge of the pick in flight, with no wrap.
        if (sched_mbx_pick_valid) begin
          assert (($signed(u_dut.pick_charge_q) >= 0) &&
                  ($signed(u_dut.pick_charge_q) <= MaxRowCost));
        end
        if (sched_mbx_pick_valid && (sched_mbx_pick_tenant == TENANT_W'(t))) begin
          assert (int'($signed(u_dut.deficit_q[t])) ==
                  int'($signed(u_dut.deficit[t])) + int'($signed(u_dut.pick_charge_q)));
        end else begin
          assert (u_dut.deficit_q[t] == u_dut.deficit[t]);
        end
      end
    end
  end
`else
  // CREDITS AND PICKS
  // The free counts that the pick sees are the stored counts less the pick in flight. They
  // balance against every entry held, the pick in flight included, and a new pick never takes
  // the holdings past capacity.
  logic [RqFreeWidth-1:0] rq_flight;
  logic [RbFreeWidth-1:0] rb_flight;

  assign rq_flight = sched_mbx_pick_valid ? RqFreeWidth'(u_dut.pick_cost_q.rq_cost) : '0;
  assign rb_flight = sched_mbx_pick_valid ? RbFreeWidth'(u_dut.pick_cost_q.rb_cost) : '0;

  always_comb begin
    if (rst_n) begin
      for (int q = 0; q < NUM_SUBCH; q++) begin
        assert (int'(u_dut.rq_free[q]) + int'(rq_held_q[q]) == RQ_ENTRIES);
        assert (int'(u_dut.rq_free_q[q]) == int'(u_dut.rq_free[q]) + int'(rq_flight));
        if (pick_valid) begin
          assert (int'(rq_held_q[q]) + int'(pick_cost.rq_cost) <= RQ_ENTRIES);
        end
      end
      a_rb_ledger : assert (int'(u_dut.rb_free) + int'(rb_held_q) == RB_ENTRIES);
      a_rb_charge_in_flight : assert (int'(u_dut.rb_free_q) == int'(u_dut.rb_free) + int'(rb_flight));
      if (pick_valid) begin
        a_rb_pick_fits : assert (int'(rb_held_q) + int'(pick_cost.rb_cost) <= RB_ENTRIES);
      end
      if (pick_valid) begin
        a_pick_backlogged : assert (offered[pick_tenant] && mbx_sched_room);
      end
      if (mbx_sched_cancel) begin
        a_cancel_in_flight : assert (sched_mbx_pick_valid);
      end
    end
  end
`endif

endmodule
