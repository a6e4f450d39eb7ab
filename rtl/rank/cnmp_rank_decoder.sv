// Expands the picked tenant's head packet into one row per cycle.
module cnmp_rank_decoder
  import cnmp_pkg::*;
  import cnmp_rank_mbx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FIFO HEADS
    input logic       [NUM_TENANTS-1:0]                mbx_dec_nonempty,
    input logic       [NUM_TENANTS-1:0][MBX_IDX_W-1:0] mbx_dec_head_ptr,
    input mbx_entry_t [NUM_TENANTS-1:0]                mbx_dec_head,
    input logic       [NUM_TENANTS-1:0]                mbx_dec_flush,
    input logic                                        mbx_dec_open_valid,
    input logic       [    RSLOT_W-1:0]                mbx_dec_open_slot,
    input logic       [ RANK_SLOTS-1:0]                mbx_dec_closed,
    input logic       [ RANK_SLOTS-1:0]                mbx_dec_queued,
    input logic       [ RANK_SLOTS-1:0]                mbx_dec_abort_hit,

    // NEXT HEADS
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot and term fields of a next head are used here.
    input mbx_entry_t [NUM_TENANTS-1:0] mbx_dec_next,        // entry after each head
    input mbx_entry_t                   mbx_dec_push_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         mbx_dec_push_first,
    input logic                         mbx_dec_push_det,
    input logic       [NUM_TENANTS-1:0] mbx_dec_count_one,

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
    output logic      [NUM_TENANTS-1:0]               mbx_sched_ready,
    output row_cost_t [NUM_TENANTS-1:0]               mbx_sched_cost,
    output logic                                      mbx_sched_room,
    input  logic                                      sched_mbx_pick_valid,
    input  logic      [   TENANT_W-1:0]               sched_mbx_pick_tenant,
    input  logic      [            1:0][TENANT_W-1:0] sched_mbx_cand_tenant,
    input  logic                                      sched_mbx_pick_cand,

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

  // ABORT MARKERS
  // Every aborted bag gets one end-only marker of its own, whether or not its end mark has
  // already left, so the result unit can free the slot once the reduction completes it. The
  // marker waits until the bag is closed and none of its packets is queued. A waiting marker
  // is dropped if its slot was freed meanwhile, because a last chunk read can free the slot
  // in the cycle the abort arrives.
  logic [RANK_SLOTS-1:0] marker_sent_q;
  logic [RANK_SLOTS-1:0] marker_due;
  logic [RSLOT_W-1:0] marker_due_slot;
  logic marker_due_valid;
  logic [TENANT_W-1:0] marker_due_tenant;
  logic marker_due_live;
  logic [NUM_TENANTS-1:0] marker_ready_q;  // one-hot tenant of the offered marker
  logic [RSLOT_W-1:0] marker_slot_q;
  logic pick_marker;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_ready_q <= '0;
      marker_slot_q  <= '0;
    end else if (pick_marker) begin
      marker_ready_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        marker_ready_q[t] <= marker_due_valid && marker_due_live &&
            (marker_due_tenant == TENANT_W'(t));
      end
      marker_slot_q <= marker_due_slot;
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
  logic [RANK_SLOTS-1:0][RingWidth-1:0] ring_freed;
  logic [RANK_SLOTS-1:0][RingWidth-1:0] ring_kept;  // next use of an open slot without a pick

  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      ring_opened[s] = mbx_dec_open_valid && (mbx_dec_open_slot == RSLOT_W'(s));
      ring_popped[s] = rd_mbx_term_free_valid && (rd_mbx_term_free_slot == RSLOT_W'(s));
      ring_freed[s]  = ring_used_q[s] - RingWidth'(term_halves_q[s]);
      ring_kept[s]   = ring_popped[s] ? ring_freed[s] : ring_used_q[s];
    end
  end

  function automatic logic term_fits(logic [COUNT_W-1:0] count, logic [TermHalvesWidth-1:0] halves,
                                     logic det, logic [RingWidth-1:0] used);
    return !det || (count == '0) || ((used + RingWidth'(halves)) <= RingWidth'(RingHalves));
  endfunction

  // HEAD STATE
  // The scheduler picks from registered head flags, so that a pick never waits for the slot
  // lookups of the heads. Each flag is prepared below for every way its head can move in
  // this cycle, from the next state of the slots and rings, and the late pick selects one.
  logic [NUM_TENANTS-1:0][EntryIdxWidth-1:0] row_idx_q;
  logic [NUM_TENANTS-1:0] head_aborted_q;  // slot of the head is aborted
  logic [NUM_TENANTS-1:0] head_fits_q;  // term of the head fits in its ring
  logic [NUM_TENANTS-1:0] head_aborted;
  logic [NUM_TENANTS-1:0] last_row;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      head_aborted[t] = mbx_dec_nonempty[t] && head_aborted_q[t];
      last_row[t] = (mbx_dec_head[t].count == '0) ||
          (COUNT_W'(row_idx_q[t]) == mbx_dec_head[t].count - 1'b1);
      mbx_sched_ready[t] = marker_ready_q[t] ||
          (mbx_dec_nonempty[t] && !head_aborted_q[t] && head_fits_q[t]);
      if (marker_ready_q[t] || (mbx_dec_head[t].count == '0)) begin
        mbx_sched_cost[t].rq_cost = '0;
        mbx_sched_cost[t].rb_cost = ROW_BURSTS_W'(1);
      end else begin
        mbx_sched_cost[t].rq_cost = mbx_dec_head[t].bursts;
        mbx_sched_cost[t].rb_cost = mbx_dec_head[t].bursts;
      end
    end
  end

  // DISCARD
  // Queued packets of an aborted slot leave one per cycle without a scheduler pick.
  cnmp_prio_enc #(
      .N(NUM_TENANTS)
  ) u_discard_enc (
      .in_req   (head_aborted),
      .out_idx  (dec_mbx_discard_tenant),
      .out_valid(dec_mbx_discard_valid)
  );

  // CANDIDATES
  // Everything a pick needs is prepared for both scheduler candidates from flops, and the
  // pick only selects between them late in the cycle.
  logic [1:0] cand_marker;
  logic [1:0] cand_end_only;
  logic [1:0] cand_end_mark;
  logic [1:0] cand_det;
  logic [1:0] cand_pops;  // a row pick pops the head packet
  logic [1:0] cand_takes;  // a row pick takes a term place
  logic [1:0][RSLOT_W-1:0] cand_slot;
  logic [1:0][EntryIdxWidth-1:0] cand_idx;
  logic [1:0][MBX_IDX_W-1:0] cand_raddr;
  logic [1:0][COPY_W-1:0] cand_copy;
  logic [1:0][TermHalvesWidth-1:0] cand_term_halves;
  logic [1:0][RingWidth-1:0] cand_ring_taken;
  logic [1:0][NUM_TENANTS-1:0] cand_row_hit;  // candidate's tenant, unless it offers a marker
  logic [1:0][RANK_SLOTS-1:0] cand_slot_hit;
  logic [RANK_SLOTS-1:0][COPY_W-1:0] copy_q;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [TENANT_W-1:0] tenant;

      tenant = sched_mbx_cand_tenant[c];
      cand_marker[c] = marker_ready_q[tenant];
      cand_end_only[c] = (mbx_dec_head[tenant].count == '0);
      cand_end_mark[c] = cand_marker[c] || (mbx_dec_head[tenant].last && last_row[tenant]);
      cand_slot[c] = cand_marker[c] ? marker_slot_q : mbx_dec_head[tenant].rank_slot;
      cand_idx[c] = row_idx_q[tenant];
      cand_raddr[c] = mbx_dec_head_ptr[tenant];
      cand_copy[c] = copy_q[cand_slot[c]];
      cand_det[c] = slots_state[cand_slot[c]].det;
      cand_term_halves[c] = mbx_dec_head[tenant].term_halves;
      cand_pops[c] = !cand_marker[c] && last_row[tenant];
      cand_takes[c] = !cand_marker[c] && !cand_end_only[c] && cand_det[c];
      cand_ring_taken[c] = ring_kept[cand_slot[c]] + RingWidth'(cand_term_halves[c]);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cand_row_hit[c][t] = !cand_marker[c] && (tenant == TENANT_W'(t));
      end
      for (int s = 0; s < RANK_SLOTS; s++) begin
        cand_slot_hit[c][s] = (cand_slot[c] == RSLOT_W'(s));
      end
    end
  end

  // PICK
  // The picked tenant is always the picked candidate's, so every per-tenant and per-slot
  // select below is made from the candidate bit rather than from the tenant number. The
  // fields of the picked candidate are selected with and-or terms, because synthesis moves
  // the select of a mux in front of the lookups that feed it, and the late pick would then
  // run through those lookups.
  typedef struct packed {
    logic marker;
    logic end_only;
    logic end_mark;
    logic det;
    logic pops;
    logic takes;
    logic [RSLOT_W-1:0] slot;
    logic [RANK_SLOTS-1:0] slot_hit;
    logic [NUM_TENANTS-1:0] row_hit;
    logic [EntryIdxWidth-1:0] idx;
    logic [MBX_IDX_W-1:0] raddr;
    logic [COPY_W-1:0] copy;
    logic [TermHalvesWidth-1:0] term_halves;
    logic [RingWidth-1:0] ring_taken;
  } pick_fields_t;

  localparam int PickFieldsWidth = $bits(pick_fields_t);

  pick_fields_t [1:0] cand_fields;
  pick_fields_t picked;
  logic pick_sel;
  logic [1:0] pick_onehot;
  logic pick_row;
  logic [NUM_TENANTS-1:0] pick_tenant_hit;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      cand_fields[c] = '{
          marker: cand_marker[c],
          end_only: cand_end_only[c],
          end_mark: cand_end_mark[c],
          det: cand_det[c],
          pops: cand_pops[c],
          takes: cand_takes[c],
          slot: cand_slot[c],
          slot_hit: cand_slot_hit[c],
          row_hit: cand_row_hit[c],
          idx: cand_idx[c],
          raddr: cand_raddr[c],
          copy: cand_copy[c],
          term_halves: cand_term_halves[c],
          ring_taken: cand_ring_taken[c]
      };
    end
  end

  assign pick_sel = sched_mbx_pick_cand;
  assign pick_onehot = {pick_sel, !pick_sel};
  assign picked = ({PickFieldsWidth{!pick_sel}} & cand_fields[0]) |
      ({PickFieldsWidth{pick_sel}} & cand_fields[1]);
  assign pick_marker = sched_mbx_pick_valid && picked.marker;
  assign pick_row = sched_mbx_pick_valid && !picked.marker;

  assign dec_ram_re = pick_row;
  assign dec_ram_raddr = picked.raddr;
  assign dec_mbx_pick_pop = sched_mbx_pick_valid && picked.pops;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      pick_tenant_hit[t] = sched_mbx_pick_valid && picked.row_hit[t];
      dec_mbx_pop[t] = pick_tenant_hit[t] && last_row[t];
    end
  end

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= '0;
      marker_sent_q <= '0;
    end else begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        if (mbx_dec_open_valid && (mbx_dec_open_slot == RSLOT_W'(s))) begin
          copy_q[s] <= '0;
          marker_sent_q[s] <= 1'b0;
        end else if (picked.slot_hit[s]) begin
          if (pick_row && !picked.end_only) begin
            copy_q[s] <= copy_q[s] + 1'b1;
          end
          if (pick_marker) begin
            marker_sent_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // A slot that opens holds no queued packet, so no pick can take a place in it in the same
  // cycle. The open still wins, and the candidates leave it out to keep the arrival checks
  // off the head flag paths.
  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_ring
    logic taken;

    assign taken = pick_row && picked.takes && picked.slot_hit[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_used_q[s]   <= '0;
        term_halves_q[s] <= '0;
      end else begin
        if (ring_opened[s]) begin
          ring_used_q[s] <= '0;
        end else if (ring_popped[s] || taken) begin
          ring_used_q[s] <= taken ? picked.ring_taken : ring_kept[s];
        end
        if (taken && !ring_opened[s]) begin
          term_halves_q[s] <= picked.term_halves;
        end
      end
    end
  end

  // NEXT HEAD FLAGS
  // Flags of the head that each tenant shows in the next cycle: its own head kept, the head
  // kept by a row pick that takes a term place, the entry after it, or the packet in the
  // input register. A row pick of one tenant never changes the slots of another. A slot that
  // a queued packet names changes in this cycle only by an abort, because it cannot open and
  // is freed only with none of its packets queued. A first packet finds its slot opening,
  // with the flags of its own header and an empty ring, whether or not it is accepted. The
  // arrival checks and the slot table next state therefore stay off these paths.
  logic [RANK_SLOTS-1:0] slot_aborted_next;
  logic [NUM_TENANTS-1:0] keep_aborted;
  logic [NUM_TENANTS-1:0] keep_fits;
  logic [1:0] stay_fits;
  logic [1:0] next_aborted;
  logic [1:0] next_fits;
  logic [1:0] push_fits_after;
  logic push_aborted;
  logic push_open_fits;
  logic push_fits;
  logic discard_aborted;
  logic discard_fits;
  logic [RSLOT_W-1:0] push_slot;
  logic [RSLOT_W-1:0] discard_slot;
  logic [COUNT_W-1:0] discard_count;
  logic [TermHalvesWidth-1:0] discard_halves;

  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      slot_aborted_next[s] = slots_state[s].aborted || mbx_dec_abort_hit[s];
    end
  end

  // PUSHED PACKET
  assign push_slot = mbx_dec_push_entry.rank_slot;
  assign push_aborted = !mbx_dec_push_first && slot_aborted_next[push_slot];
  assign push_open_fits = term_fits(
      mbx_dec_push_entry.count, mbx_dec_push_entry.term_halves, mbx_dec_push_det, '0
  );
  assign push_fits = mbx_dec_push_first ? push_open_fits : term_fits(
      mbx_dec_push_entry.count,
      mbx_dec_push_entry.term_halves,
      slots_state[push_slot].det,
      ring_kept[push_slot]
  );

  // DISCARDED HEAD
  assign discard_slot = mbx_dec_next[dec_mbx_discard_tenant].rank_slot;
  assign discard_count = mbx_dec_next[dec_mbx_discard_tenant].count;
  assign discard_halves = mbx_dec_next[dec_mbx_discard_tenant].term_halves;

  always_comb begin
    if (mbx_dec_count_one[dec_mbx_discard_tenant]) begin
      discard_aborted = push_aborted;
      discard_fits = push_fits;
    end else begin
      discard_aborted = slot_aborted_next[discard_slot];
      discard_fits = term_fits(discard_count, discard_halves, slots_state[discard_slot].det,
                               ring_kept[discard_slot]);
    end
  end

  // KEPT HEADS
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [RSLOT_W-1:0] slot;

      slot = mbx_dec_head[t].rank_slot;
      keep_aborted[t] = slot_aborted_next[slot];
      keep_fits[t] = term_fits(mbx_dec_head[t].count, mbx_dec_head[t].term_halves,
                               slots_state[slot].det, ring_kept[slot]);
    end
  end

  // PICKED HEADS
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [TENANT_W-1:0] tenant;
      logic [RSLOT_W-1:0] head_slot;
      logic [RSLOT_W-1:0] next_slot;
      logic [COUNT_W-1:0] next_count;
      logic [TermHalvesWidth-1:0] next_halves;

      tenant = sched_mbx_cand_tenant[c];
      head_slot = mbx_dec_head[tenant].rank_slot;
      next_slot = mbx_dec_next[tenant].rank_slot;
      next_count = mbx_dec_next[tenant].count;
      next_halves = mbx_dec_next[tenant].term_halves;
      stay_fits[c] = term_fits(
        mbx_dec_head[tenant].count,
        mbx_dec_head[tenant].term_halves,
        slots_state[head_slot].det,
        cand_takes[c] ? cand_ring_taken[c] : ring_kept[head_slot]
      );
      next_aborted[c] = slot_aborted_next[next_slot];
      next_fits[c] = term_fits(
        next_count,
        next_halves,
        slots_state[next_slot].det,
        (cand_takes[c] && (next_slot == cand_slot[c])) ? cand_ring_taken[c] : ring_kept[next_slot]
      );
      push_fits_after[c] = mbx_dec_push_first ? push_open_fits : term_fits(
        mbx_dec_push_entry.count,
        mbx_dec_push_entry.term_halves,
        slots_state[push_slot].det,
        (cand_takes[c] && (push_slot == cand_slot[c])) ? cand_ring_taken[c] : ring_kept[push_slot]
      );
    end
  end

  // The order of the cases follows the head entry update of the mailbox.
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_head_flags
    logic discarded;
    logic aborted_d;
    logic fits_d;

    assign discarded = dec_mbx_discard_valid && (dec_mbx_discard_tenant == TENANT_W'(t));

    always_comb begin
      if (dec_mbx_pop[t]) begin
        aborted_d = mbx_dec_count_one[t] ? push_aborted : |(pick_onehot & next_aborted);
        fits_d = mbx_dec_count_one[t] ? |(pick_onehot & push_fits_after) :
            |(pick_onehot & next_fits);
      end else if (pick_tenant_hit[t]) begin
        aborted_d = keep_aborted[t];
        fits_d = |(pick_onehot & stay_fits);
      end else if (discarded) begin
        aborted_d = discard_aborted;
        fits_d = discard_fits;
      end else if (!mbx_dec_nonempty[t]) begin
        aborted_d = push_aborted;
        fits_d = push_fits;
      end else begin
        aborted_d = keep_aborted[t];
        fits_d = keep_fits[t];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_aborted_q[t] <= 1'b0;
        head_fits_q[t] <= 1'b0;
      end else begin
        head_aborted_q[t] <= aborted_d;
        head_fits_q[t] <= fits_d;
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
      read_valid_q <= sched_mbx_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_mbx_pick_valid) begin
      read_marker_q <= pick_marker || picked.end_only;
      read_synthetic_q <= pick_marker;
      read_end_mark_q <= picked.end_mark;
      read_det_q <= picked.det;
      read_tenant_q <= sched_mbx_pick_tenant;
      read_slot_q <= picked.slot;
      read_idx_q <= picked.idx;
      read_copy_q <= picked.copy;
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
  // A pick is taken only with room for its row and for the row one stage ahead of it.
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

  assign mbx_sched_room = (row_fifo_count + RowFifoCountWidth'(read_valid_q)) <
      RowFifoCountWidth'(RowFifoDepth);

endmodule
