// Deficit round robin on bursts over tenants, gated by read queue and return buffer credits.
module cnmp_rank_sched
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,

    // MAILBOX
    input  logic      [NUM_TENANTS-1:0] mbx_sched_ready,
    input  row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost,
    input  logic      [NUM_TENANTS-1:0] mbx_sched_ready_after,
    input  row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost_after,
    input  logic                        mbx_sched_room,
    input  logic                        mbx_sched_cancel,
    output logic                        sched_mbx_pick_valid,
    output logic      [   TENANT_W-1:0] sched_mbx_pick_tenant,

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
  // A tenant may come back as new with up to one row of debt.
  localparam int NewFloor = -16;
  localparam int RqFreeWidth = $clog2(RQ_ENTRIES + 1);
  localparam int RbFreeWidth = $clog2(RB_ENTRIES + 1);
  localparam int ReserveWidth = TENANT_W + 1;
  localparam int CountWidth = TENANT_W + 1;

  typedef logic signed [DeficitWidth-1:0] deficit_t;
  typedef logic signed [RqFreeWidth:0] rq_room_t;
  typedef logic signed [RbFreeWidth:0] rb_room_t;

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
  // and the return buffer one for every other backlogged tenant. The turn holder also leaves
  // room for the first row of a new tenant that waits next in line (ahead). The reserves are
  // taken off the free counts from flops, so only the costs arrive late.
  function automatic logic fits(row_cost_t cost, rq_room_t [NUM_SUBCH-1:0] rq_space,
                                rb_room_t rb_space, row_cost_t ahead);
    logic [ROW_BURSTS_W:0] rq_need;
    logic [ROW_BURSTS_W:0] rb_need;
    logic ok;

    rb_need = (ROW_BURSTS_W + 1)'(cost.rb_cost) + (ROW_BURSTS_W + 1)'(ahead.rb_cost);
    rq_need = (ROW_BURSTS_W + 1)'(cost.rq_cost) + (ROW_BURSTS_W + 1)'(ahead.rq_cost);
    ok = !rb_space[RbFreeWidth] && (RbFreeWidth'(rb_need) <= RbFreeWidth'(rb_space));
    for (int q = 0; q < NUM_SUBCH; q++) begin
      ok = ok && !rq_space[q][RqFreeWidth] && (RqFreeWidth'(rq_need) <= RqFreeWidth'(rq_space[q]));
    end
    return ok;
  endfunction

  // PICK IN FLIGHT
  // The mailbox carries out a pick one cycle after it is made, so its flags for that tenant
  // still show the row in flight. The flags after one more row stand in for them.
  logic pick_valid_q;
  logic [TENANT_W-1:0] pick_tenant_q;
  row_cost_t pick_cost_q;
  deficit_t pick_charge_q;  // deficit taken by the pick in flight
  logic [NUM_TENANTS-1:0] tenant_ready;
  row_cost_t [NUM_TENANTS-1:0] tenant_cost;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (pick_valid_q && (pick_tenant_q == TENANT_W'(t))) begin
        tenant_ready[t] = mbx_sched_ready_after[t];
        tenant_cost[t]  = mbx_sched_cost_after[t];
      end else begin
        tenant_ready[t] = mbx_sched_ready[t];
        tenant_cost[t]  = mbx_sched_cost[t];
      end
    end
  end

  // TURN STATE
  logic turn_valid_q;
  logic [TENANT_W-1:0] cur_q;  // tenant holding the turn
  logic [TENANT_W-1:0] ring_q;  // last tenant given a turn in round order
  logic nxt_valid_q;
  logic nxt_new_q;
  logic [TENANT_W-1:0] nxt_q;
  logic [NUM_TENANTS-1:0] new_q;
  logic [NUM_TENANTS-1:0][NUM_TENANTS-1:0] new_older_q;  // [i][j]: j became new before i
  logic [NUM_TENANTS-1:0] ready_prev_q;
  logic cur_early_q;  // the turn is an early turn, which takes one row
  logic cur_credit_q;  // early turn that has not yet taken its row
  deficit_t [NUM_TENANTS-1:0] deficit_q;  // without the charge of the pick in flight

  // CHARGE IN FLIGHT
  // The counts and the deficit take the charge of a pick one cycle late, from the pick
  // register, so that no flag reaches them through the pick and a subtract. Every decision
  // uses the stored values less the charge in flight, which equal what a charge in the pick
  // cycle would have stored.
  logic [ROW_BURSTS_W-1:0] flight_rq_cost;
  logic [ROW_BURSTS_W-1:0] flight_rb_cost;
  logic [NUM_SUBCH-1:0][RqFreeWidth-1:0] rq_free;
  logic [RbFreeWidth-1:0] rb_free;
  deficit_t [NUM_TENANTS-1:0] deficit;

  assign flight_rq_cost = pick_valid_q ? pick_cost_q.rq_cost : '0;
  assign flight_rb_cost = pick_valid_q ? pick_cost_q.rb_cost : '0;
  assign rb_free = rb_free_q - RbFreeWidth'(flight_rb_cost);

  always_comb begin
    for (int q = 0; q < NUM_SUBCH; q++) begin
      rq_free[q] = rq_free_q[q] - RqFreeWidth'(flight_rq_cost);
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (pick_valid_q && (pick_tenant_q == TENANT_W'(t))) begin
        deficit[t] = deficit_q[t] - pick_charge_q;
      end else begin
        deficit[t] = deficit_q[t];
      end
    end
  end

  // ROOM OF THE TWO CANDIDATES
  logic [NUM_SUBCH-1:0][ReserveWidth-1:0] cur_rq_reserve;
  logic [NUM_SUBCH-1:0][ReserveWidth-1:0] nxt_rq_reserve;
  rq_room_t [NUM_SUBCH-1:0] cur_rq_room;
  rq_room_t [NUM_SUBCH-1:0] nxt_rq_room;
  rb_room_t rb_room;

  always_comb begin
    for (int q = 0; q < NUM_SUBCH; q++) begin
      cur_rq_reserve[q] = rq_reserve_q[q] - ReserveWidth'(holds_none_q[cur_q][q]);
      nxt_rq_reserve[q] = rq_reserve_q[q] - ReserveWidth'(holds_none_q[nxt_q][q]);
      cur_rq_room[q] = rq_room_t'({1'b0, rq_free[q]}) - rq_room_t'({1'b0, cur_rq_reserve[q]});
      nxt_rq_room[q] = rq_room_t'({1'b0, rq_free[q]}) - rq_room_t'({1'b0, nxt_rq_reserve[q]});
    end
  end

  assign rb_room = rb_room_t'({1'b0, rb_free}) - rb_room_t'({1'b0, rb_reserve_q});

  // PICK
  // An early turn takes one row on credit and adds no quantum. The debt is repaid from later
  // quanta, in the tenant's own turns or as the round position passes it while it is idle.
  // An end-only or abort marker taken early is not charged, as it reads nothing.
  function automatic deficit_t early_charge(row_cost_t cost);
    return (cost.rq_cost == '0) ? '0 : as_deficit(cost.rb_cost);
  endfunction
  row_cost_t cost_cur;
  row_cost_t cost_nxt;
  logic [QuantumWidth-1:0] nxt_gain;
  deficit_t nxt_deficit;
  logic nxt_covered;
  logic cur_go;
  logic switch_turn;
  logic pick_cur;
  logic pick_nxt;
  logic nxt_marker;
  logic nxt_fits;
  logic first_wait;
  row_cost_t first_ahead;
  logic cur_fits;
  logic marker_first;
  logic pick_first;
  logic pick_valid;
  logic [TENANT_W-1:0] pick_tenant;
  row_cost_t pick_cost;
  logic pick_early;
  deficit_t pick_charge;

  assign cost_cur = tenant_cost[cur_q];
  assign cost_nxt = tenant_cost[nxt_q];
  assign nxt_gain = nxt_new_q ? '0 : quantum_q[nxt_q];
  assign nxt_deficit = deficit[nxt_q] + deficit_t'({2'b00, nxt_gain});
  assign nxt_covered = nxt_new_q || (nxt_deficit >= as_deficit(cost_nxt.rb_cost));

  // The turn holder keeps its turn while its head row waits for room, so the burst shares
  // follow the weights when the queues are the bottleneck.
  assign cur_go = turn_valid_q && tenant_ready[cur_q] &&
      (cur_credit_q || (!cur_early_q && (deficit[cur_q] >= as_deficit(cost_cur.rb_cost))));
  assign switch_turn = !cur_go && nxt_valid_q && tenant_ready[nxt_q];

  // A new tenant next in line may take its row out of an ordinary turn while the holder's row
  // waits for room, and until then the holder leaves room for that row as well. When the
  // queues drain slowly the newcomer therefore waits for one row of entries to drain, not
  // for the rest of the holder's turn. An early turn is never overtaken by a row, because
  // new tenants arriving one after another could otherwise hold back a large row for good.
  // A marker goes out of turn at once, even ahead of a holder whose row fits, because a
  // deterministic slot is free only once its end-only marker is through, and the host may
  // reuse the slot as soon as it has read the last term.
  assign nxt_marker = (cost_nxt.rq_cost == '0);
  // A marker needs its own return entry only, so that no reserve of others can hold it back.
  assign nxt_fits = nxt_marker ? (rb_free != '0) : fits(cost_nxt, nxt_rq_room, rb_room, '0);
  assign first_wait = nxt_valid_q && nxt_new_q && (nxt_q != cur_q) && tenant_ready[nxt_q] &&
      (!cur_early_q || nxt_marker);
  assign first_ahead = first_wait ? cost_nxt : '0;
  assign cur_fits = fits(cost_cur, cur_rq_room, rb_room, first_ahead);
  assign marker_first = first_wait && nxt_marker && nxt_fits;

  assign pick_cur = cur_go && mbx_sched_room && cur_fits && !marker_first;
  assign pick_nxt = switch_turn && mbx_sched_room && nxt_covered && nxt_fits;
  assign pick_first = first_wait && cur_go && mbx_sched_room && nxt_fits &&
      (nxt_marker || !cur_fits);
  assign pick_valid = pick_cur || pick_nxt || pick_first;
  assign pick_cost = (pick_nxt || pick_first) ? cost_nxt : cost_cur;

  assign pick_tenant = (pick_nxt || pick_first) ? nxt_q : cur_q;
  assign pick_early = pick_first || (pick_nxt && nxt_new_q) || (pick_cur && cur_early_q);
  assign pick_charge = pick_early ? early_charge(pick_cost) : as_deficit(pick_cost.rb_cost);

  // PICK REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_tenant_q <= '0;
      pick_cost_q   <= '0;
      pick_charge_q <= '0;
    end else if (pick_valid) begin
      pick_tenant_q <= pick_tenant;
      pick_cost_q   <= pick_cost;
      pick_charge_q <= pick_charge;
    end
  end

  assign sched_mbx_pick_valid  = pick_valid_q;
  assign sched_mbx_pick_tenant = pick_tenant_q;

  // NEXT TURN
  // The next turn holder is found a cycle ahead from flops. New tenants go first, in the
  // order in which they became new, and the round position moves only on ordinary turns. A
  // tenant joins the round search one cycle after it becomes backlogged, when it is already
  // marked new. Found in the same cycle, it would take an ordinary turn with a quantum that
  // may be smaller than its head row, and its first row would wait for several rounds.
  logic [NUM_TENANTS-1:0] new_req;
  logic [NUM_TENANTS-1:0] new_oldest;
  logic [NUM_TENANTS-1:0] ready_rotated;
  logic [TENANT_W-1:0] new_idx;
  logic [TENANT_W-1:0] ready_offset;
  logic new_found;
  logic ready_found;
  logic [TENANT_W-1:0] search_start;

  assign new_req = new_q & tenant_ready;
  assign search_start = ring_q + 1'b1;

  always_comb begin
    for (int i = 0; i < NUM_TENANTS; i++) begin
      new_oldest[i] = new_req[i] && !(|(new_req & new_older_q[i]));
      ready_rotated[i] = tenant_ready[search_start+TENANT_W'(i)] &&
          ready_prev_q[search_start+TENANT_W'(i)];
    end
  end

  cnmp_prio_enc #(
      .N(NUM_TENANTS)
  ) u_new_enc (
      .in_req   (new_oldest),
      .out_idx  (new_idx),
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
      nxt_valid_q <= (new_found || ready_found) && !switch_turn && !pick_first;
      nxt_new_q <= new_found;
      nxt_q <= new_found ? new_idx : search_start + ready_offset;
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
      cur_early_q  <= 1'b0;
      cur_credit_q <= 1'b0;
    end else if (switch_turn) begin
      cur_early_q  <= nxt_new_q;
      cur_credit_q <= nxt_new_q && !pick_nxt;
    end else if (pick_cur || !tenant_ready[cur_q]) begin
      // An early turn whose head leaves unpicked (aborted, or a withdrawn marker) drops its
      // credit. The credit was earned at that head's debt and must not pay for a later row.
      cur_credit_q <= 1'b0;
    end
  end

  // A tenant with at most one row of debt that becomes backlogged takes one row early, in an
  // early turn or out of turn. A tenant deeper in debt waits for its place in the round, so
  // tenants that empty and refill often cannot keep going ahead of the others. A tenant whose
  // head is a marker is new as well, unless it holds the turn.
  logic [NUM_TENANTS-1:0] new_arm;  // would become new, before the pick of the cycle
  logic [NUM_TENANTS-1:0] new_set;
  logic [NUM_TENANTS-1:0] head_marker;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      head_marker[t] = tenant_ready[t] && (tenant_cost[t].rq_cost == '0);
      new_arm[t] = tenant_ready[t] && !new_q[t] &&
          ((!ready_prev_q[t] && (deficit[t] >= deficit_t'(NewFloor))) ||
           (head_marker[t] && !(turn_valid_q && (cur_q == TENANT_W'(t)))));
      new_set[t] = new_arm[t] && !((switch_turn || pick_first) && (nxt_q == TENANT_W'(t)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_q <= '0;
      ready_prev_q <= '0;
    end else begin
      ready_prev_q <= tenant_ready;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (!tenant_ready[t] || ((switch_turn || pick_first) && (nxt_q == TENANT_W'(t)))) begin
          new_q[t] <= 1'b0;
        end else if (new_set[t]) begin
          new_q[t] <= 1'b1;
        end
      end
    end
  end

  // A tenant that becomes new is younger than every tenant already new, and of two that
  // become new together the lower number goes first. The matrix is written from the marks
  // before the pick of the cycle, to keep the pick off its 256 flops. A tenant picked as it
  // would become new only leaves bits in its own row and column, which are read while it is
  // new and are all written again when it becomes new.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_older_q <= '0;
    end else begin
      for (int i = 0; i < NUM_TENANTS; i++) begin
        for (int j = 0; j < NUM_TENANTS; j++) begin
          if (new_arm[i]) begin
            new_older_q[i][j] <= (new_q[j] && tenant_ready[j]) || (new_arm[j] && (j < i));
          end else if (new_arm[j]) begin
            new_older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // DEFICITS
  // A tenant without a head row loses what it has saved but keeps its debt. The debt is
  // repaid by one quantum, up to zero, each time an ordinary turn change passes over it.
  // A dropped pick gives its charge back, but only to a tenant without a head row, so that
  // the deficit stays between its old value and zero and the turn decisions of the cycle,
  // which were made without it, still hold. The charge of a dropped pick is still in flight,
  // so giving it back means keeping the stored value.
  logic [NUM_TENANTS-1:0] repay;
  deficit_t [NUM_TENANTS-1:0] idle_deficit;
  deficit_t [NUM_TENANTS-1:0] repaid;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      idle_deficit[t] = deficit[t];
      if (mbx_sched_cancel && (pick_tenant_q == TENANT_W'(t))) begin
        idle_deficit[t] = deficit_q[t];
      end
      repay[t] = switch_turn && !nxt_new_q && passed[t] && (nxt_q != TENANT_W'(t)) &&
          (idle_deficit[t] < 0);
      repaid[t] = idle_deficit[t] + deficit_t'({2'b00, quantum_q[t]});
      if (repaid[t] > 0) begin
        repaid[t] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (!tenant_ready[t]) begin
          if (idle_deficit[t] > 0) begin
            deficit_q[t] <= '0;
          end else if (repay[t]) begin
            deficit_q[t] <= repaid[t];
          end else begin
            deficit_q[t] <= idle_deficit[t];
          end
        end else if (switch_turn && (nxt_q == TENANT_W'(t))) begin
          deficit_q[t] <= nxt_deficit;
        end else begin
          deficit_q[t] <= deficit[t];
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
      ready_count = ready_count + CountWidth'(tenant_ready[t]);
      for (int q = 0; q < NUM_SUBCH; q++) begin
        none_count[q] = none_count[q] +
            CountWidth'(tenant_ready[t] && (held_q[t][q] == '0));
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
          holds_none_q[t][q] <= tenant_ready[t] && (held_q[t][q] == '0);
        end
      end
    end
  end

  // FREE COUNTS
  // The pick in flight is charged here unless the mailbox dropped it.
  logic charge_valid;

  assign charge_valid = pick_valid_q && !mbx_sched_cancel;

  for (genvar q = 0; q < NUM_SUBCH; q++) begin : g_rq_credit
    logic [ROW_BURSTS_W-1:0] returned;
    logic [ROW_BURSTS_W-1:0] taken;

    assign returned = !ag_sched_ret_valid ? '0 : (q == 0) ? ag_sched_ret.rq0 : ag_sched_ret.rq1;
    assign taken = charge_valid ? pick_cost_q.rq_cost : '0;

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
  assign rb_taken = charge_valid ? pick_cost_q.rb_cost : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_free_q <= RbFreeWidth'(RB_ENTRIES);
    end else begin
      rb_free_q <= rb_free_q + RbFreeWidth'(rr_sched_rb_free) + RbFreeWidth'(rb_returned) -
          RbFreeWidth'(rb_taken);
    end
  end

endmodule
