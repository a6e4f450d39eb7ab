// Expands the picked tenant's head packet into one row per cycle.
module cnmp_rank_decoder
  import cnmp_pkg::*;
  import cnmp_rank_mbx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FIFO HEADS
    input logic       [NUM_TENANTS-1:0]                mbx_dec_empty,
    input logic       [NUM_TENANTS-1:0]                mbx_dec_nonempty,
    input logic       [NUM_TENANTS-1:0]                mbx_dec_several,
    input logic       [NUM_TENANTS-1:0][MBX_IDX_W-1:0] mbx_dec_head_ptr,
    input mbx_entry_t [NUM_TENANTS-1:0]                mbx_dec_head,
    input logic       [NUM_TENANTS-1:0]                mbx_dec_flush,
    input logic       [NUM_TENANTS-1:0]                mbx_dec_flushed,
    input logic                                        mbx_dec_open_valid,
    input logic       [    RSLOT_W-1:0]                mbx_dec_open_slot,
    input logic       [ RANK_SLOTS-1:0]                mbx_dec_closed,
    input logic       [ RANK_SLOTS-1:0]                mbx_dec_queued,
    input logic       [ RANK_SLOTS-1:0]                mbx_dec_abort_hit,

    // NEXT COPIES
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot, count, cost and term fields of a copy are used here.
    input mbx_entry_t [NUM_TENANTS-1:0] mbx_dec_next,
    input mbx_entry_t [NUM_TENANTS-1:0] mbx_dec_third,
    input mbx_entry_t                   mbx_dec_push_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         mbx_dec_push_first,
    input logic                         mbx_dec_push_det,
    input logic       [NUM_TENANTS-1:0] mbx_dec_count_one,
    input logic       [NUM_TENANTS-1:0] mbx_dec_count_two,

    // SLOT TABLE
    input slot_state_t [RANK_SLOTS-1:0] slots_state,
    input slot_state_t [RANK_SLOTS-1:0] slots_next_state,

    // POPS
    output logic [NUM_TENANTS-1:0] dec_mbx_pop,
    output logic                   dec_mbx_pick_pop,
    output logic                   dec_mbx_discard_valid,
    output logic [   TENANT_W-1:0] dec_mbx_discard_tenant,

    // PACKET RAM
    output logic                 dec_ram_re,
    output logic [MBX_IDX_W-1:0] dec_ram_raddr,
    input  logic [MBX_RAM_W-1:0] ram_dec_rdata,

    // SCHEDULER
    output logic      [NUM_TENANTS-1:0] mbx_sched_ready,
    output row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost,
    output logic      [NUM_TENANTS-1:0] mbx_sched_ready_after,
    output row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost_after,
    output logic                        mbx_sched_room,
    output logic                        mbx_sched_cancel,
    input  logic                        sched_mbx_pick_valid,
    input  logic      [   TENANT_W-1:0] sched_mbx_pick_tenant,

    // TERM PLACES GIVEN BACK
    input logic               rd_mbx_term_free_valid,
    input logic [RSLOT_W-1:0] rd_mbx_term_free_slot,

    // ROW STREAM
    output logic     mbx_ag_row_valid,
    output row_req_t mbx_ag_row,
    input  logic     ag_mbx_row_ready
);

  localparam int RowFifoDepth = 4;
  localparam int RowFifoCountWidth = $clog2(RowFifoDepth + 1);
  localparam int EntryIdxWidth = $clog2(PLAIN_ENTRIES);
  localparam int WeightedIdxWidth = $clog2(WEIGHTED_ENTRIES);
  localparam int TermHalvesWidth = DIM_W - 4;
  localparam int RingHalves = ACC_COPIES * ACC_WORDS_PER_COPY * 2;  // 16 FP32 each
  localparam int RingWidth = $clog2(RingHalves + 1);

  // PICK IN FLIGHT
  // The scheduler's pick arrives registered and is carried out here one cycle after it was
  // made. Its tenant comes from a flop, so every select below is early in the cycle.
  logic [TENANT_W-1:0] pick_tenant;
  // verilator lint_off UNUSEDSIGNAL
  // The cost fields of the picked head were used at the pick.
  mbx_entry_t pick_head;
  // verilator lint_on UNUSEDSIGNAL
  logic pick_marker;
  logic pick_marker_offered;
  logic pick_cancel;
  logic pick_row;
  logic pick_end_only;
  logic pick_last_row;
  logic pick_end_mark;
  logic pick_det;
  logic pick_takes;
  logic [RSLOT_W-1:0] pick_slot;
  logic [NUM_TENANTS-1:0] pick_tenant_hit;

  // ABORT MARKERS
  // Every aborted bag gets one end-only marker of its own, whether or not its end mark has
  // already left, so the result unit can free the slot once the reduction completes it. The
  // marker waits until the bag is closed and none of its packets is queued. A due marker is
  // dropped if its slot is freed meanwhile, because a last chunk read can free the slot in
  // the cycle the abort arrives.
  logic [RANK_SLOTS-1:0] marker_sent_q;
  logic [RANK_SLOTS-1:0] marker_due;
  logic [RSLOT_W-1:0] marker_due_slot;
  logic marker_due_valid;
  logic [TENANT_W-1:0] marker_due_tenant;
  logic marker_due_live;
  logic [NUM_TENANTS-1:0] marker_ready_q;  // one-hot tenant of the offered marker
  logic [RSLOT_W-1:0] marker_slot_q;
  logic marker_new_q;  // loaded in the last cycle, after the pick now in flight was made

  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      marker_due[s] = slots_state[s].active && slots_state[s].aborted && mbx_dec_closed[s] &&
          !mbx_dec_queued[s] && !marker_sent_q[s];
    end
  end

  cnmp_prio_enc #(
      .N(RANK_SLOTS)
  ) u_marker_enc (
      .in_req   (marker_due),
      .out_idx  (marker_due_slot),
      .out_valid(marker_due_valid)
  );

  // The slot is checked as it will be in the next cycle, when the marker is offered.
  assign marker_due_tenant = slots_state[marker_due_slot].tenant;
  assign marker_due_live = slots_next_state[marker_due_slot].active &&
      slots_next_state[marker_due_slot].aborted &&
      (!marker_sent_q[marker_due_slot] ||
       (mbx_dec_open_valid && (mbx_dec_open_slot == marker_due_slot)));

  // An offered marker is held until its pick is carried out, so the decoder finds the same
  // marker that the scheduler picked a cycle earlier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_ready_q <= '0;
      marker_slot_q  <= '0;
      marker_new_q   <= 1'b0;
    end else if (pick_marker) begin
      marker_ready_q <= '0;
      marker_new_q   <= 1'b0;
    end else if ((marker_ready_q == '0) && marker_due_valid && marker_due_live) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        marker_ready_q[t] <= (marker_due_tenant == TENANT_W'(t));
      end
      marker_slot_q <= marker_due_slot;
      marker_new_q  <= 1'b1;
    end else begin
      marker_new_q <= 1'b0;
    end
  end

  // TERM PLACES
  // A deterministic row takes the place of its whole term in its slot's ring when it is
  // picked, and the place comes back once the reduction has moved past the popped term. A
  // head row whose term does not fit is not offered, so only its own tenant waits for the
  // host to read.
  logic [RANK_SLOTS-1:0][RingWidth-1:0] ring_used_q;  // halves taken by picked, unpopped terms
  logic [RANK_SLOTS-1:0][TermHalvesWidth-1:0] term_halves_q;
  logic [RANK_SLOTS-1:0] ring_opened;
  logic [RANK_SLOTS-1:0] ring_popped;
  logic [RANK_SLOTS-1:0] ring_taken;
  logic [RANK_SLOTS-1:0][RingWidth-1:0] ring_freed;
  logic [RANK_SLOTS-1:0][RingWidth-1:0] ring_kept;
  logic [RANK_SLOTS-1:0][RingWidth-1:0] ring_after;  // next use of a slot that is not opening

  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      ring_opened[s] = mbx_dec_open_valid && (mbx_dec_open_slot == RSLOT_W'(s));
      ring_popped[s] = rd_mbx_term_free_valid && (rd_mbx_term_free_slot == RSLOT_W'(s));
      ring_taken[s] = pick_takes && (pick_slot == RSLOT_W'(s));
      ring_freed[s] = ring_used_q[s] - RingWidth'(term_halves_q[s]);
      ring_kept[s] = ring_popped[s] ? ring_freed[s] : ring_used_q[s];
      ring_after[s] = ring_taken[s] ? ring_kept[s] + RingWidth'(pick_head.term_halves) :
          ring_kept[s];
    end
  end

  function automatic logic term_fits(logic [COUNT_W-1:0] count, logic [TermHalvesWidth-1:0] halves,
                                     logic det, logic [RingWidth-1:0] used);
    return !det || (count == '0) || ((used + RingWidth'(halves)) <= RingWidth'(RingHalves));
  endfunction

  // A slot that opens holds no queued packet, so no pick can take a place in it in the same
  // cycle. The open still wins.
  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_ring
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_used_q[s]   <= '0;
        term_halves_q[s] <= '0;
      end else begin
        if (ring_opened[s]) begin
          ring_used_q[s] <= '0;
        end else if (ring_popped[s] || ring_taken[s]) begin
          ring_used_q[s] <= ring_after[s];
        end
        if (ring_taken[s] && !ring_opened[s]) begin
          term_halves_q[s] <= pick_head.term_halves;
        end
      end
    end
  end

  // HEAD STATE
  logic [NUM_TENANTS-1:0][EntryIdxWidth-1:0] row_idx_q;
  logic [NUM_TENANTS-1:0] head_aborted_q;  // slot of the head is aborted
  logic [NUM_TENANTS-1:0] head_fits_q;  // term of the head fits in its ring
  logic [NUM_TENANTS-1:0] head_fits2_q;  // two terms of the head fit
  logic [NUM_TENANTS-1:0] next_aborted_q;  // slot of the entry after the head is aborted
  logic [NUM_TENANTS-1:0] next_fits_q;  // entry after the head fits once the head has taken its place
  logic [NUM_TENANTS-1:0] head_aborted;
  logic [NUM_TENANTS-1:0] last_row;
  logic [NUM_TENANTS-1:0] fifo_ready;
  logic [NUM_TENANTS-1:0] row_after;
  row_cost_t [NUM_TENANTS-1:0] head_cost;
  row_cost_t [NUM_TENANTS-1:0] next_cost;
  row_cost_t marker_cost;

  assign marker_cost = '{rq_cost: '0, rb_cost: ROW_BURSTS_W'(1)};

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      head_aborted[t] = mbx_dec_nonempty[t] && head_aborted_q[t];
      last_row[t] = (mbx_dec_head[t].count == '0) ||
          (COUNT_W'(row_idx_q[t]) == mbx_dec_head[t].count - 1'b1);
      fifo_ready[t] = mbx_dec_nonempty[t] && !head_aborted_q[t] && head_fits_q[t];
      if (last_row[t]) begin
        row_after[t] = mbx_dec_several[t] && !next_aborted_q[t] && next_fits_q[t];
      end else begin
        row_after[t] = mbx_dec_nonempty[t] && !head_aborted_q[t] && head_fits2_q[t];
      end
      if (mbx_dec_head[t].count == '0) begin
        head_cost[t] = marker_cost;
      end else begin
        head_cost[t] = '{rq_cost: mbx_dec_head[t].bursts, rb_cost: mbx_dec_head[t].bursts};
      end
      if (mbx_dec_next[t].count == '0) begin
        next_cost[t] = marker_cost;
      end else begin
        next_cost[t] = '{rq_cost: mbx_dec_next[t].bursts, rb_cost: mbx_dec_next[t].bursts};
      end
    end
  end

  // OFFERED ROWS
  // For the tenant of the pick in flight the scheduler uses the after forms. A marker that is
  // not new was the pick in flight, and one that is new still waits behind the row in flight.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      mbx_sched_ready[t] = marker_ready_q[t] || fifo_ready[t];
      mbx_sched_cost[t]  = marker_ready_q[t] ? marker_cost : head_cost[t];
      if (marker_ready_q[t]) begin
        mbx_sched_ready_after[t] = marker_new_q || fifo_ready[t];
        mbx_sched_cost_after[t]  = marker_new_q ? marker_cost : head_cost[t];
      end else begin
        mbx_sched_ready_after[t] = row_after[t];
        mbx_sched_cost_after[t]  = last_row[t] ? next_cost[t] : head_cost[t];
      end
    end
  end

  // PICK
  assign pick_tenant = sched_mbx_pick_tenant;
  assign pick_head = mbx_dec_head[pick_tenant];
  assign pick_marker_offered = marker_ready_q[pick_tenant] && !marker_new_q;
  assign pick_marker = sched_mbx_pick_valid && pick_marker_offered;
  assign pick_cancel = sched_mbx_pick_valid && !pick_marker_offered && mbx_dec_flushed[pick_tenant];
  assign pick_row = sched_mbx_pick_valid && !pick_marker_offered && !mbx_dec_flushed[pick_tenant];
  assign pick_end_only = (pick_head.count == '0);
  assign pick_last_row = last_row[pick_tenant];
  assign pick_end_mark = pick_marker_offered || (pick_head.last && pick_last_row);
  assign pick_slot = pick_marker_offered ? marker_slot_q : pick_head.rank_slot;
  assign pick_det = slots_state[pick_slot].det;
  assign pick_takes = pick_row && !pick_end_only && pick_det;

  assign mbx_sched_cancel = pick_cancel;
  assign dec_ram_re = pick_row;
  assign dec_ram_raddr = mbx_dec_head_ptr[pick_tenant];
  assign dec_mbx_pick_pop = pick_row && pick_last_row;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      pick_tenant_hit[t] = pick_row && (pick_tenant == TENANT_W'(t));
      dec_mbx_pop[t] = pick_tenant_hit[t] && last_row[t];
    end
  end

  // DISCARD
  // Queued packets of an aborted slot leave one per cycle without a scheduler pick, never
  // from the FIFO that a pick in flight is reading.
  logic [NUM_TENANTS-1:0] discard_req;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      discard_req[t] = head_aborted[t] && !(sched_mbx_pick_valid && (pick_tenant == TENANT_W'(t)));
    end
  end

  cnmp_prio_enc #(
      .N(NUM_TENANTS)
  ) u_discard_enc (
      .in_req   (discard_req),
      .out_idx  (dec_mbx_discard_tenant),
      .out_valid(dec_mbx_discard_valid)
  );

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_row_idx
    logic discarded;

    assign discarded = dec_mbx_discard_valid && (dec_mbx_discard_tenant == TENANT_W'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_idx_q[t] <= '0;
      end else if (mbx_dec_flush[t] || discarded || dec_mbx_pop[t]) begin
        row_idx_q[t] <= '0;
      end else if (pick_tenant_hit[t]) begin
        row_idx_q[t] <= row_idx_q[t] + 1'b1;
      end
    end
  end

  // PER-SLOT ROW COUNT AND ABORT MARKER
  logic [RANK_SLOTS-1:0][COPY_W-1:0] copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= '0;
      marker_sent_q <= '0;
    end else begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        if (mbx_dec_open_valid && (mbx_dec_open_slot == RSLOT_W'(s))) begin
          copy_q[s] <= '0;
          marker_sent_q[s] <= 1'b0;
        end else if (pick_slot == RSLOT_W'(s)) begin
          if (pick_row && !pick_end_only) begin
            copy_q[s] <= copy_q[s] + 1'b1;
          end
          if (pick_marker) begin
            marker_sent_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // NEXT HEAD FLAGS
  // Flags of the head and of the entry after it as each tenant shows them in the next cycle.
  // Both outcomes of the cycle (head kept, head popped) are worked out from the copies in
  // flops, and the pop selects one at the end, so that the pick reaches these flags only
  // through its own tenant's pop and term place. A slot that a queued packet names changes
  // in this cycle only by an abort, because it cannot open and is freed only with none of its
  // packets queued. A first packet finds its slot opening, with the flags of its own header
  // and an empty ring, whether or not it is accepted. A pick of one tenant never changes the
  // ring of another tenant's slot. The arrival checks, the slot table next state and the 128
  // flop entries therefore stay off these paths.
  localparam int CandHead = 0;
  localparam int CandNext = 1;
  localparam int CandThird = 2;
  localparam int CandPush = 3;

  logic [RANK_SLOTS-1:0] slot_aborted_next;
  logic push_det;
  logic push_aborted;
  logic [RingWidth-1:0] push_kept;

  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      slot_aborted_next[s] = slots_state[s].aborted || mbx_dec_abort_hit[s];
    end
  end

  assign push_det = mbx_dec_push_first ? mbx_dec_push_det :
      slots_state[mbx_dec_push_entry.rank_slot].det;
  assign push_aborted = !mbx_dec_push_first && slot_aborted_next[mbx_dec_push_entry.rank_slot];
  assign push_kept = mbx_dec_push_first ? '0 : ring_kept[mbx_dec_push_entry.rank_slot];

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_head_flags
    // verilator lint_off UNUSEDSIGNAL
    mbx_entry_t [3:0] cand;  // cost fields unused
    // verilator lint_on UNUSEDSIGNAL
    logic [3:0] cand_det;
    logic [3:0] cand_aborted;
    logic [3:0] cand_same;  // same slot as the head copy
    logic [3:0][RingWidth-1:0] cand_kept;
    logic [3:0][RingWidth-1:0] cand_used;
    logic take;
    logic [1:0][1:0] head_sel;  // candidate of the next head, without and with a pop
    logic [1:0][1:0] next_sel;
    logic [1:0] out_head_aborted;
    logic [1:0] out_head_fits;
    logic [1:0] out_head_fits2;
    logic [1:0] out_next_aborted;
    logic [1:0] out_next_fits;
    logic popped;

    assign cand[CandHead]  = mbx_dec_head[t];
    assign cand[CandNext]  = mbx_dec_next[t];
    assign cand[CandThird] = mbx_dec_third[t];
    assign cand[CandPush]  = mbx_dec_push_entry;

    always_comb begin
      for (int c = CandHead; c <= CandThird; c++) begin
        cand_det[c] = slots_state[cand[c].rank_slot].det;
        cand_aborted[c] = slot_aborted_next[cand[c].rank_slot];
        cand_kept[c] = ring_kept[cand[c].rank_slot];
        cand_same[c] = (cand[c].rank_slot == cand[CandHead].rank_slot);
      end
      cand_det[CandPush] = push_det;
      cand_aborted[CandPush] = push_aborted;
      cand_kept[CandPush] = push_kept;
      cand_same[CandPush] = !mbx_dec_push_first &&
          (cand[CandPush].rank_slot == cand[CandHead].rank_slot);
    end

    // A row pick of this tenant carried out now takes a place in its head's ring.
    assign take = pick_tenant_hit[t] && cand_det[CandHead] && (cand[CandHead].count != '0);

    always_comb begin
      for (int c = 0; c < 4; c++) begin
        cand_used[c] = cand_kept[c] +
            ((take && cand_same[c]) ? RingWidth'(cand[CandHead].term_halves) : '0);
      end
    end

    assign head_sel[0] = mbx_dec_empty[t] ? 2'(CandPush) : 2'(CandHead);
    assign next_sel[0] = mbx_dec_count_one[t] ? 2'(CandPush) : 2'(CandNext);
    assign head_sel[1] = mbx_dec_count_one[t] ? 2'(CandPush) : 2'(CandNext);
    assign next_sel[1] = mbx_dec_count_two[t] ? 2'(CandPush) : 2'(CandThird);

    always_comb begin
      for (int o = 0; o < 2; o++) begin
        // verilator lint_off UNUSEDSIGNAL
        mbx_entry_t head;
        mbx_entry_t next;
        // verilator lint_on UNUSEDSIGNAL
        logic head_takes;
        logic next_first;
        logic [RingWidth-1:0] next_used;

        head = cand[head_sel[o]];
        next = cand[next_sel[o]];
        head_takes = cand_det[head_sel[o]] && (head.count != '0);
        next_first = (next_sel[o] == 2'(CandPush)) && mbx_dec_push_first;
        next_used = cand_used[next_sel[o]] +
            ((head_takes && !next_first && (next.rank_slot == head.rank_slot)) ?
             RingWidth'(head.term_halves) : '0);
        out_head_aborted[o] = cand_aborted[head_sel[o]];
        out_head_fits[o] =
            term_fits(head.count, head.term_halves, cand_det[head_sel[o]], cand_used[head_sel[o]]);
        out_head_fits2[o] = term_fits(
          head.count,
          head.term_halves,
          cand_det[head_sel[o]],
          cand_used[head_sel[o]] + RingWidth'(head.term_halves)
        );
        out_next_aborted[o] = cand_aborted[next_sel[o]];
        out_next_fits[o] =
            term_fits(next.count, next.term_halves, cand_det[next_sel[o]], next_used);
      end
    end

    assign popped = dec_mbx_pop[t] || (dec_mbx_discard_valid &&
        (dec_mbx_discard_tenant == TENANT_W'(t)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_aborted_q[t] <= 1'b0;
        head_fits_q[t] <= 1'b0;
        head_fits2_q[t] <= 1'b0;
        next_aborted_q[t] <= 1'b0;
        next_fits_q[t] <= 1'b0;
      end else begin
        head_aborted_q[t] <= out_head_aborted[popped];
        head_fits_q[t] <= out_head_fits[popped];
        head_fits2_q[t] <= out_head_fits2[popped];
        next_aborted_q[t] <= out_next_aborted[popped];
        next_fits_q[t] <= out_next_fits[popped];
      end
    end
  end

  // READ STAGE
  logic read_valid_q;
  logic read_marker_q;  // no row to read
  logic read_synthetic_q;  // abort marker with no packet
  logic read_end_mark_q;
  logic read_det_q;
  logic [TENANT_W-1:0] read_tenant_q;
  logic [RSLOT_W-1:0] read_slot_q;
  logic [EntryIdxWidth-1:0] read_idx_q;
  logic [COPY_W-1:0] read_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pick_row || pick_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_row || pick_marker) begin
      read_marker_q <= pick_marker || pick_end_only;
      read_synthetic_q <= pick_marker;
      read_end_mark_q <= pick_end_mark;
      read_det_q <= pick_det;
      read_tenant_q <= pick_tenant;
      read_slot_q <= pick_slot;
      read_idx_q <= row_idx_q[pick_tenant];
      read_copy_q <= copy_q[pick_slot];
    end
  end

  // ROW COMPOSE
  logic [TABLE_W-1:0] read_table_id;
  logic read_weighted_pkt;
  logic read_det_pkt;
  logic read_abort_bag;
  logic [PLAIN_ENTRIES-1:0][LROW_W-1:0] read_plain;
  weighted_entry_t [WEIGHTED_ENTRIES-1:0] read_weighted;
  weighted_entry_t read_entry;
  row_req_t read_row;

  // The RAM keeps the whole header, and only the bag fields are read back.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    pkt_hdr_t read_hdr;
    // verilator lint_on UNUSEDSIGNAL

    read_hdr = ram_dec_rdata[MBX_RAM_W-1-:HDR_W];
    read_table_id = read_hdr.table_id;
    read_weighted_pkt = read_hdr.weighted;
    read_det_pkt = read_hdr.det;
    read_abort_bag = read_hdr.abort_bag;
  end
  assign read_plain = ram_dec_rdata[PAYLOAD_W-1:0];
  assign read_weighted = ram_dec_rdata[PAYLOAD_W-1:0];

  always_comb begin
    if (read_marker_q) begin
      read_entry = '0;
    end else if (read_weighted_pkt) begin
      read_entry = read_weighted[read_idx_q[WeightedIdxWidth-1:0]];
    end else begin
      read_entry = '{weight: '0, local_row: read_plain[read_idx_q]};
    end
  end

  always_comb begin
    read_row = '0;
    read_row.tenant = read_tenant_q;
    read_row.rank_slot = read_slot_q;
    read_row.local_row = read_entry.local_row;
    read_row.weight = read_entry.weight;
    read_row.copy = read_copy_q;
    read_row.end_mark = read_end_mark_q;
    read_row.marker = read_marker_q;
    if (read_synthetic_q) begin
      read_row.det = read_det_q;
      read_row.abort_bag = 1'b1;
      read_row.abort_end = 1'b1;
    end else begin
      read_row.det = read_det_pkt;
      read_row.table_id = read_table_id;
      read_row.weighted = read_weighted_pkt;
      read_row.abort_bag = read_abort_bag;
    end
  end

  // ROW FIFO
  // A pick is taken only with room for its row and for the two rows ahead of it.
  // verilator lint_off UNUSEDSIGNAL
  logic row_fifo_in_ready;  // always high by the room rule, checked by assertion
  // verilator lint_on UNUSEDSIGNAL
  logic [RowFifoCountWidth-1:0] row_fifo_count;

  cnmp_fifo_flop #(
      .WIDTH($bits(row_req_t)),
      .DEPTH(RowFifoDepth)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_q),
      .in_ready (row_fifo_in_ready),
      .in_data  (read_row),
      .out_valid(mbx_ag_row_valid),
      .out_ready(ag_mbx_row_ready),
      .out_data (mbx_ag_row),
      .out_count(row_fifo_count)
  );

  assign mbx_sched_room = (row_fifo_count + RowFifoCountWidth'(read_valid_q) +
      RowFifoCountWidth'(sched_mbx_pick_valid)) < RowFifoCountWidth'(RowFifoDepth);

endmodule
