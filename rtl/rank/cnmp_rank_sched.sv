// Deficit round robin on bursts over tenants, gated by read queue and return buffer credits.
module cnmp_rank_sched
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,

    // MAILBOX
    input  logic      [NUM_TENANTS-1:0]               mbx_sched_ready,
    input  row_cost_t [NUM_TENANTS-1:0]               mbx_sched_cost,
    input  logic                                      mbx_sched_room,
    output logic                                      sched_mbx_pick_valid,
    output logic      [   TENANT_W-1:0]               sched_mbx_pick_tenant,
    output logic      [            1:0][TENANT_W-1:0] sched_mbx_cand_tenant,
    output logic                                      sched_mbx_pick_cand,

    // CREDIT RETURNS
    input logic        [NUM_SUBCH-1:0] ds_sched_rq_free,
    input logic        [          1:0] rr_sched_rb_free,
    input logic                        ag_sched_ret_valid,
    input credit_ret_t                 ag_sched_ret,

    // READ QUEUE HOLDINGS
    // verilator lint_off UNUSEDSIGNAL
    // Only the tenant, subchannel and marker flag of an allocation are used here.
    input logic                                   ag_rr_alloc_valid,
    input rb_meta_t                               ag_rr_alloc_meta,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [ RB_IDX_W-1:0]               rr_ag_free_idx,
    input logic     [NUM_SUBCH-1:0]               ds_rr_rd_valid,
    input logic     [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_rd_idx,
    input logic     [NUM_SUBCH-1:0]               ds_rr_discard_valid,
    input logic     [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_discard_idx
);

  localparam int QuantumWidth = WEIGHT_W + 1;
  // Signed, from -16 after a first row taken on credit up to a carry of 15 plus a quantum of 30
  localparam int DeficitWidth = 7;
  localparam int RqFreeWidth = $clog2(RQ_ENTRIES + 1);
  localparam int RbFreeWidth = $clog2(RB_ENTRIES + 1);
  localparam int ReserveWidth = TENANT_W + 1;
  localparam int CountWidth = TENANT_W + 1;

  typedef logic signed [DeficitWidth-1:0] deficit_t;

  function automatic deficit_t as_deficit(logic [ROW_BURSTS_W-1:0] bursts);
    return deficit_t'({{(DeficitWidth - ROW_BURSTS_W) {1'b0}}, bursts});
  endfunction

  // LOCAL CONFIGURATION
  logic [NUM_TENANTS-1:0][QuantumWidth-1:0] quantum_q;

  // A weight of 0 is taken as 1, so a misprogrammed tenant is still served.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        quantum_q[t] <= QuantumWidth'(2);
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (regs_tenant_cfg[t].weight == '0) begin
          quantum_q[t] <= QuantumWidth'(2);
        end else begin
          quantum_q[t] <= {regs_tenant_cfg[t].weight, 1'b0};
        end
      end
    end
  end

  // CREDITS
  logic [NUM_SUBCH-1:0][RqFreeWidth-1:0] rq_free_q;
  logic [RbFreeWidth-1:0] rb_free_q;
  logic [NUM_SUBCH-1:0][ReserveWidth-1:0] rq_reserve_q;  // backlogged tenants holding none
  logic [NUM_TENANTS-1:0][NUM_SUBCH-1:0] holds_none_q;
  logic [ReserveWidth-1:0] rb_reserve_q;

  // Each read queue keeps one entry for every other backlogged tenant that holds none there,
  // and the return buffer one for every other backlogged tenant.
  function automatic logic fits(row_cost_t cost, logic [NUM_SUBCH-1:0][RqFreeWidth-1:0] rq_free,
                                logic [RbFreeWidth-1:0] rb_free,
                                logic [NUM_SUBCH-1:0][ReserveWidth-1:0] rq_reserve,
                                logic [ReserveWidth-1:0] rb_reserve);
    logic [RqFreeWidth:0] rq_need;
    logic [RbFreeWidth:0] rb_need;
    logic ok;

    rb_need = (RbFreeWidth + 1)'(cost.rb_cost) + (RbFreeWidth + 1)'(rb_reserve);
    ok = ({1'b0, rb_free} >= rb_need);
    for (int q = 0; q < NUM_SUBCH; q++) begin
      rq_need = (RqFreeWidth + 1)'(cost.rq_cost) + (RqFreeWidth + 1)'(rq_reserve[q]);
      ok = ok && ({1'b0, rq_free[q]} >= rq_need);
    end
    return ok;
  endfunction

  // TURN STATE
  logic turn_valid_q;
  logic [TENANT_W-1:0] cur_q;  // tenant holding the turn
  logic [TENANT_W-1:0] ring_q;  // last tenant given a turn in round order
  logic nxt_valid_q;
  logic nxt_new_q;
  logic [TENANT_W-1:0] nxt_q;
  logic [NUM_TENANTS-1:0] new_q;
  logic [NUM_TENANTS-1:0] new_used_q;
  logic [NUM_TENANTS-1:0] ready_prev_q;
  logic cur_credit_q;  // early turn that has not yet taken its first row
  deficit_t [NUM_TENANTS-1:0] deficit_q;

  // RESERVES OF THE TWO CANDIDATES
  logic [NUM_SUBCH-1:0][ReserveWidth-1:0] cur_rq_reserve;
  logic [NUM_SUBCH-1:0][ReserveWidth-1:0] nxt_rq_reserve;

  always_comb begin
    for (int q = 0; q < NUM_SUBCH; q++) begin
      cur_rq_reserve[q] = rq_reserve_q[q] - ReserveWidth'(holds_none_q[cur_q][q]);
      nxt_rq_reserve[q] = rq_reserve_q[q] - ReserveWidth'(holds_none_q[nxt_q][q]);
    end
  end

  // PICK
  // An early turn adds the quantum only once between two passes of the round position, and
  // it may take its first row on credit, so a tenant whose quantum is below its row cost is
  // not sent round the whole ring before its first burst. The debt is kept until repaid.
  row_cost_t cost_cur;
  row_cost_t cost_nxt;
  logic [QuantumWidth-1:0] nxt_gain;
  deficit_t nxt_deficit;
  logic nxt_covered;
  logic cur_go;
  logic switch_turn;
  logic pick_cur;
  logic pick_nxt;
  logic pick_valid;
  row_cost_t pick_cost;

  assign cost_cur = mbx_sched_cost[cur_q];
  assign cost_nxt = mbx_sched_cost[nxt_q];
  assign nxt_gain = (nxt_new_q && new_used_q[nxt_q]) ? '0 : quantum_q[nxt_q];
  assign nxt_deficit = deficit_q[nxt_q] + deficit_t'({2'b00, nxt_gain});
  assign nxt_covered = nxt_new_q ? (nxt_deficit >= 0) : (nxt_deficit >= as_deficit(
      cost_nxt.rb_cost
  ));

  // The turn holder keeps its turn while its head row waits for room, so the burst shares
  // follow the weights when the queues are the bottleneck.
  assign cur_go = turn_valid_q && mbx_sched_ready[cur_q] &&
      (cur_credit_q ? (deficit_q[cur_q] >= 0) : (deficit_q[cur_q] >= as_deficit(
      cost_cur.rb_cost
  )));
  assign switch_turn = !cur_go && nxt_valid_q && mbx_sched_ready[nxt_q];
  assign pick_cur = cur_go && mbx_sched_room &&
      fits(cost_cur, rq_free_q, rb_free_q, cur_rq_reserve, rb_reserve_q);
  assign pick_nxt = switch_turn && mbx_sched_room && nxt_covered &&
      fits(cost_nxt, rq_free_q, rb_free_q, nxt_rq_reserve, rb_reserve_q);
  assign pick_valid = pick_cur || pick_nxt;
  assign pick_cost = pick_nxt ? cost_nxt : cost_cur;

  assign sched_mbx_pick_valid = pick_valid;
  assign sched_mbx_pick_tenant = pick_nxt ? nxt_q : cur_q;
  assign sched_mbx_cand_tenant[0] = cur_q;
  assign sched_mbx_cand_tenant[1] = nxt_q;
  assign sched_mbx_pick_cand = pick_nxt;

  // NEXT TURN
  // The next turn holder is found a cycle ahead from flops. A newly backlogged tenant goes
  // first, and the round position moves only on ordinary turns.
  logic [NUM_TENANTS-1:0] new_req;
  logic [NUM_TENANTS-1:0] new_rotated;
  logic [NUM_TENANTS-1:0] ready_rotated;
  logic [TENANT_W-1:0] new_offset;
  logic [TENANT_W-1:0] ready_offset;
  logic new_found;
  logic ready_found;
  logic [TENANT_W-1:0] search_start;

  assign new_req = new_q & mbx_sched_ready;
  assign search_start = ring_q + 1'b1;

  always_comb begin
    for (int i = 0; i < NUM_TENANTS; i++) begin
      new_rotated[i]   = new_req[search_start+TENANT_W'(i)];
      ready_rotated[i] = mbx_sched_ready[search_start+TENANT_W'(i)];
    end
  end

  cnmp_prio_enc #(
      .N(NUM_TENANTS)
  ) u_new_enc (
      .in_req   (new_rotated),
      .out_idx  (new_offset),
      .out_valid(new_found)
  );

  cnmp_prio_enc #(
      .N(NUM_TENANTS)
  ) u_ready_enc (
      .in_req   (ready_rotated),
      .out_idx  (ready_offset),
      .out_valid(ready_found)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt_valid_q <= 1'b0;
      nxt_new_q <= 1'b0;
      nxt_q <= '0;
    end else begin
      nxt_valid_q <= (new_found || ready_found) && !switch_turn;
      nxt_new_q <= new_found;
      nxt_q <= search_start + (new_found ? new_offset : ready_offset);
    end
  end

  // TURN UPDATE
  logic [NUM_TENANTS-1:0] passed;
  logic [TENANT_W-1:0] nxt_distance;

  assign nxt_distance = nxt_q - search_start;

  always_comb begin
    for (int i = 0; i < NUM_TENANTS; i++) begin
      passed[i] = (TENANT_W'(i) - search_start) <= nxt_distance;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid_q <= 1'b0;
      cur_q <= '0;
      ring_q <= '1;
    end else if (switch_turn) begin
      turn_valid_q <= 1'b1;
      cur_q <= nxt_q;
      if (!nxt_new_q) begin
        ring_q <= nxt_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_credit_q <= 1'b0;
    end else if (switch_turn) begin
      cur_credit_q <= nxt_new_q && !pick_nxt;
    end else if (pick_cur) begin
      cur_credit_q <= 1'b0;
    end
  end

  // A tenant without debt that becomes backlogged takes an early turn. Only the first early
  // turn between two passes of the round position brings a quantum, and a tenant in debt
  // waits for its place in the round, so tenants that empty and refill often cannot keep
  // going ahead of the others.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_q <= '0;
      new_used_q <= '0;
      ready_prev_q <= '0;
    end else begin
      ready_prev_q <= mbx_sched_ready;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (!mbx_sched_ready[t] || (switch_turn && (nxt_q == TENANT_W'(t)))) begin
          new_q[t] <= 1'b0;
        end else if (!ready_prev_q[t] && (deficit_q[t] >= 0)) begin
          new_q[t] <= 1'b1;
        end

        if (switch_turn && nxt_new_q && (nxt_q == TENANT_W'(t))) begin
          new_used_q[t] <= 1'b1;
        end else if (switch_turn && !nxt_new_q && passed[t]) begin
          new_used_q[t] <= 1'b0;
        end
      end
    end
  end

  // DEFICITS
  // A tenant without a head row loses what it has saved but keeps its debt.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (!mbx_sched_ready[t]) begin
          if (deficit_q[t] > 0) begin
            deficit_q[t] <= '0;
          end
        end else if (switch_turn && (nxt_q == TENANT_W'(t))) begin
          deficit_q[t] <= pick_nxt ? nxt_deficit - as_deficit(cost_nxt.rb_cost) : nxt_deficit;
        end else if (pick_cur && (cur_q == TENANT_W'(t))) begin
          deficit_q[t] <= deficit_q[t] - as_deficit(cost_cur.rb_cost);
        end
      end
    end
  end

  // READ QUEUE HOLDINGS
  // The tenant of every return entry is kept from its allocation, so each read queue entry
  // that leaves (read or discarded) is charged back to its tenant.
  localparam int HeldWidth = RqFreeWidth;

  logic [RB_ENTRIES-1:0][TENANT_W-1:0] entry_tenant_q;
  logic [NUM_TENANTS-1:0][NUM_SUBCH-1:0][HeldWidth-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_tenant_q <= '0;
    end else if (ag_rr_alloc_valid) begin
      entry_tenant_q[rr_ag_free_idx] <= ag_rr_alloc_meta.tenant;
    end
  end

  for (genvar q = 0; q < NUM_SUBCH; q++) begin : g_held
    logic queued;
    logic left;
    logic [RB_IDX_W-1:0] left_idx;
    logic [TENANT_W-1:0] left_tenant;

    assign queued = ag_rr_alloc_valid && !ag_rr_alloc_meta.marker &&
        (ag_rr_alloc_meta.subch == 1'(q));
    assign left = ds_rr_rd_valid[q] || ds_rr_discard_valid[q];
    assign left_idx = ds_rr_discard_valid[q] ? ds_rr_discard_idx[q] : ds_rr_rd_idx[q];
    assign left_tenant = entry_tenant_q[left_idx];

    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
      logic added;
      logic removed;

      assign added = queued && (ag_rr_alloc_meta.tenant == TENANT_W'(t));
      assign removed = left && (left_tenant == TENANT_W'(t));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[t][q] <= '0;
        end else if (added != removed) begin
          held_q[t][q] <= added ? held_q[t][q] + 1'b1 : held_q[t][q] - 1'b1;
        end
      end
    end
  end

  // RESERVE COUNTS
  logic [CountWidth-1:0] ready_count;
  logic [NUM_SUBCH-1:0][CountWidth-1:0] none_count;

  always_comb begin
    ready_count = '0;
    none_count  = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      ready_count = ready_count + CountWidth'(mbx_sched_ready[t]);
      for (int q = 0; q < NUM_SUBCH; q++) begin
        none_count[q] = none_count[q] +
            CountWidth'(mbx_sched_ready[t] && (held_q[t][q] == '0));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_reserve_q <= '0;
      rq_reserve_q <= '0;
      holds_none_q <= '0;
    end else begin
      rb_reserve_q <= (ready_count == '0) ? '0 : ReserveWidth'(ready_count - 1'b1);
      for (int q = 0; q < NUM_SUBCH; q++) begin
        rq_reserve_q[q] <= none_count[q];
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        for (int q = 0; q < NUM_SUBCH; q++) begin
          holds_none_q[t][q] <= mbx_sched_ready[t] && (held_q[t][q] == '0);
        end
      end
    end
  end

  // FREE COUNTS
  for (genvar q = 0; q < NUM_SUBCH; q++) begin : g_rq_credit
    logic [ROW_BURSTS_W-1:0] returned;
    logic [ROW_BURSTS_W-1:0] taken;

    assign returned = !ag_sched_ret_valid ? '0 : (q == 0) ? ag_sched_ret.rq0 : ag_sched_ret.rq1;
    assign taken = pick_valid ? pick_cost.rq_cost : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rq_free_q[q] <= RqFreeWidth'(RQ_ENTRIES);
      end else begin
        rq_free_q[q] <= rq_free_q[q] + RqFreeWidth'(ds_sched_rq_free[q]) +
            RqFreeWidth'(returned) - RqFreeWidth'(taken);
      end
    end
  end

  logic [ROW_BURSTS_W-1:0] rb_returned;
  logic [ROW_BURSTS_W-1:0] rb_taken;

  assign rb_returned = ag_sched_ret_valid ? ag_sched_ret.rb : '0;
  assign rb_taken = pick_valid ? pick_cost.rb_cost : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_free_q <= RbFreeWidth'(RB_ENTRIES);
    end else begin
      rb_free_q <= rb_free_q + RbFreeWidth'(rr_sched_rb_free) + RbFreeWidth'(rb_returned) -
          RbFreeWidth'(rb_taken);
    end
  end

endmodule
