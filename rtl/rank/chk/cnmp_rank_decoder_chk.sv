// Head flag, marker and term place checks of the decoder.
module cnmp_rank_decoder_chk
  import cnmp_pkg::*;
  import cnmp_rank_mbx_pkg::*;
#(
    localparam int RingHalves = ACC_COPIES * ACC_WORDS_PER_COPY * 2,
    localparam int RingWidth  = $clog2(RingHalves + 1)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic        [NUM_TENANTS-1:0]                mbx_dec_nonempty,
    input mbx_entry_t  [NUM_TENANTS-1:0]                mbx_dec_head,
    input mbx_entry_t  [NUM_TENANTS-1:0]                mbx_dec_next,
    input logic        [NUM_TENANTS-1:0]                mbx_dec_count_one,
    input logic        [ RANK_SLOTS-1:0]                mbx_dec_closed,
    input logic        [ RANK_SLOTS-1:0]                mbx_dec_queued,
    input slot_state_t [ RANK_SLOTS-1:0]                slots_state,
    input logic        [ RANK_SLOTS-1:0][RingWidth-1:0] ring_used_q,
    input logic        [ RANK_SLOTS-1:0]                marker_sent_q,
    input logic        [    RSLOT_W-1:0]                marker_slot_q,
    input logic        [NUM_TENANTS-1:0]                marker_ready_q,
    input logic                                         pick_marker,
    input logic                                         pick_row,
    input logic        [NUM_TENANTS-1:0]                head_aborted_q,
    input logic        [NUM_TENANTS-1:0]                head_fits_q,
    input logic        [NUM_TENANTS-1:0]                head_fits2_q,
    input logic        [NUM_TENANTS-1:0]                next_aborted_q,
    input logic        [NUM_TENANTS-1:0]                next_fits_q,
    input logic        [NUM_TENANTS-1:0]                mbx_sched_ready,
    input row_cost_t   [NUM_TENANTS-1:0]                mbx_sched_cost,
    input logic        [NUM_TENANTS-1:0]                mbx_sched_ready_after,
    input row_cost_t   [NUM_TENANTS-1:0]                mbx_sched_cost_after,
    input logic                                         mbx_sched_cancel,
    input logic                                         sched_mbx_pick_valid,
    input logic        [   TENANT_W-1:0]                sched_mbx_pick_tenant
);

  function automatic logic ref_fits(logic [COUNT_W-1:0] count, logic [DIM_W-5:0] halves, logic det,
                                    logic [RingWidth-1:0] used);
    return !det || (count == '0) || ((used + RingWidth'(halves)) <= RingWidth'(RingHalves));
  endfunction

  // REFERENCE FLAGS
  // The flags as a lookup of the slot table and the rings gives them in this cycle. The
  // registered flags must equal them wherever the copy they describe is queued.
  logic [NUM_TENANTS-1:0] ref_head_aborted;
  logic [NUM_TENANTS-1:0] ref_head_fits;
  logic [NUM_TENANTS-1:0] ref_head_fits2;
  logic [NUM_TENANTS-1:0] ref_next_aborted;
  logic [NUM_TENANTS-1:0] ref_next_fits;
  logic [NUM_TENANTS-1:0] ref_ready;
  logic [NUM_TENANTS-1:0] two_queued;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [RSLOT_W-1:0] head_slot;
      logic [RSLOT_W-1:0] next_slot;
      logic head_takes;
      logic [RingWidth-1:0] next_used;

      head_slot = mbx_dec_head[t].rank_slot;
      next_slot = mbx_dec_next[t].rank_slot;
      head_takes = slots_state[head_slot].det && (mbx_dec_head[t].count != '0);
      next_used = ring_used_q[next_slot] +
          ((head_takes && (next_slot == head_slot)) ? RingWidth'(mbx_dec_head[t].term_halves) : '0);
      ref_head_aborted[t] = slots_state[head_slot].aborted;
      ref_head_fits[t] = ref_fits(
        mbx_dec_head[t].count,
        mbx_dec_head[t].term_halves,
        slots_state[head_slot].det,
        ring_used_q[head_slot]
      );
      ref_head_fits2[t] = ref_fits(
        mbx_dec_head[t].count,
        mbx_dec_head[t].term_halves,
        slots_state[head_slot].det,
        ring_used_q[head_slot] + RingWidth'(mbx_dec_head[t].term_halves)
      );
      ref_next_aborted[t] = slots_state[next_slot].aborted;
      ref_next_fits[t] = ref_fits(mbx_dec_next[t].count, mbx_dec_next[t].term_halves,
                                  slots_state[next_slot].det, next_used);
      ref_ready[t] = marker_ready_q[t] ||
          (mbx_dec_nonempty[t] && !ref_head_aborted[t] && ref_head_fits[t]);
      two_queued[t] = mbx_dec_nonempty[t] && !mbx_dec_count_one[t];
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    a_head_aborted_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        mbx_dec_nonempty[t] |-> head_aborted_q[t] == ref_head_aborted[t]);

    a_head_fits_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        mbx_dec_nonempty[t] |-> head_fits_q[t] == ref_head_fits[t]);

    a_head_fits2_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        mbx_dec_nonempty[t] |-> head_fits2_q[t] == ref_head_fits2[t]);

    a_next_aborted_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        two_queued[t] |-> next_aborted_q[t] == ref_next_aborted[t]);

    a_next_fits_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        two_queued[t] |-> next_fits_q[t] == ref_next_fits[t]);
  end

  a_ready_flags :
  assert property (@(posedge clk) disable iff (!rst_n) mbx_sched_ready == ref_ready);

  // OFFERED MARKER
  // A marker on offer stays valid until its pick is carried out, because the decoder must
  // find in the next cycle the marker that the scheduler picked.
  a_marker_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(marker_ready_q));

  a_marker_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (marker_ready_q != '0) |->
      slots_state[marker_slot_q].active && slots_state[marker_slot_q].aborted &&
      marker_ready_q[slots_state[marker_slot_q].tenant] && !marker_sent_q[marker_slot_q] &&
      mbx_dec_closed[marker_slot_q] && !mbx_dec_queued[marker_slot_q]);

  a_marker_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((marker_ready_q != '0) && !pick_marker) |=>
      (marker_ready_q == $past(
      marker_ready_q
  )) && (marker_slot_q == $past(
      marker_slot_q
  )));

  // PICK IN FLIGHT
  a_row_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_row |-> mbx_dec_nonempty[sched_mbx_pick_tenant]);

  a_marker_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_marker |-> sched_mbx_pick_valid && marker_ready_q[sched_mbx_pick_tenant]);

  // Every pick carried out, unless it is dropped, finds a row or marker of the cost that the
  // scheduler charged, as offered to it in the pick cycle. A deterministic row still finds
  // a place for its term.
  logic [NUM_TENANTS-1:0] offered_q;
  row_cost_t [NUM_TENANTS-1:0] offered_cost_q;
  row_cost_t carried_cost;
  logic [RSLOT_W-1:0] carried_slot;
  logic carried_takes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= '0;
      offered_cost_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (sched_mbx_pick_valid && (sched_mbx_pick_tenant == TENANT_W'(t))) begin
          offered_q[t] <= mbx_sched_ready_after[t];
          offered_cost_q[t] <= mbx_sched_cost_after[t];
        end else begin
          offered_q[t] <= mbx_sched_ready[t];
          offered_cost_q[t] <= mbx_sched_cost[t];
        end
      end
    end
  end

  always_comb begin
    carried_slot = mbx_dec_head[sched_mbx_pick_tenant].rank_slot;
    carried_takes = slots_state[carried_slot].det &&
        (mbx_dec_head[sched_mbx_pick_tenant].count != '0);
    if (pick_marker || (mbx_dec_head[sched_mbx_pick_tenant].count == '0)) begin
      carried_cost = '{rq_cost: '0, rb_cost: ROW_BURSTS_W'(1)};
    end else begin
      carried_cost = '{
          rq_cost: mbx_dec_head[sched_mbx_pick_tenant].bursts,
          rb_cost: mbx_dec_head[sched_mbx_pick_tenant].bursts
      };
    end
  end

  a_pick_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_mbx_pick_valid |-> offered_q[sched_mbx_pick_tenant]);

  a_pick_cost :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_row || pick_marker) |-> carried_cost == offered_cost_q[sched_mbx_pick_tenant]);

  a_pick_term_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_row && carried_takes) |->
      (ring_used_q[carried_slot] + RingWidth'(mbx_dec_head[sched_mbx_pick_tenant].term_halves)) <=
      RingWidth'(RingHalves));

  a_cancel_only_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_sched_cancel |-> sched_mbx_pick_valid && !pick_marker && !pick_row);

  // TERM PLACES
  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_slot
    a_ring_bound :
    assert property (@(posedge clk) disable iff (!rst_n) ring_used_q[s] <= RingWidth'(RingHalves));
  end

endmodule
