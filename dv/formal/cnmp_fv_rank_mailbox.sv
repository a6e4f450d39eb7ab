// Formal harness of the rank mailbox and slot table, with two tenants sharing the packet RAM.
module cnmp_fv_rank_mailbox
  import cnmp_pkg::*;
  import cnmp_rank_mbx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    input rank_table_t      [ NUM_TABLES-1:0] regs_tables,
    input logic                               ctl_rank_pkt_wr_valid,
    input pkt_hdr_t                           ctl_rank_pkt_wr_hdr,
    input logic             [  PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload,
    input logic                               pick_valid,
    input logic             [   TENANT_W-1:0] pick_tenant,
    input logic                               rd_mbx_term_free_valid,
    input logic             [    RSLOT_W-1:0] rd_mbx_term_free_slot,
    input logic                               ag_mbx_row_ready,
    input logic                               res_slots_free_valid,
    input logic             [    RSLOT_W-1:0] res_slots_free_slot,
    input logic                               track_start
);

  // Tenants that send packets, and the largest reserved depth given to each
  localparam int ActiveTenants = 2;
  localparam int MaxDepth = 3;
  // Rank slots that packets name
  localparam int ActiveSlots = 4;

  logic mbx_regs_wr_valid;
  logic mbx_regs_rd_valid;
  logic [REG_ADDR_W-1:0] mbx_regs_addr;
  logic [REG_DATA_W-1:0] mbx_regs_wdata;
  logic mbx_regs_proto_err_valid;
  logic [TENANT_W-1:0] mbx_regs_proto_err_tenant;
  logic [NUM_TENANTS-1:0] mbx_sched_ready;
  row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost;
  logic [NUM_TENANTS-1:0] mbx_sched_ready_after;
  row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost_after;
  logic mbx_sched_room;
  logic mbx_sched_cancel;
  logic sched_mbx_pick_valid;
  logic [TENANT_W-1:0] sched_mbx_pick_tenant;
  slot_state_t [RANK_SLOTS-1:0] slots_state;
  slot_state_t [RANK_SLOTS-1:0] slots_next_state;
  logic [NUM_TENANTS-1:0] slots_mbx_quota_ok;
  logic mbx_slots_open_valid;
  logic [RSLOT_W-1:0] mbx_slots_open_slot;
  slot_state_t mbx_slots_open_state;
  logic mbx_slots_abort_slot_valid;
  logic mbx_slots_abort_tenant_valid;
  logic mbx_slots_abort_all_valid;
  logic [RSLOT_W-1:0] mbx_slots_abort_slot;
  logic [TENANT_W-1:0] mbx_slots_abort_tenant;
  logic [NUM_TENANTS-1:0] mbx_slots_fifo_empty;
  logic mbx_ag_row_valid;
  row_req_t mbx_ag_row;
  logic [NUM_TENANTS-1:0][CREDIT_W-1:0] mbx_res_credits;
  logic [NUM_TENANTS-1:0] mbx_res_fifo_empty;
  logic [EPOCH_W-1:0] mbx_res_epoch;
  logic slots_rd_open_valid;
  logic [RSLOT_W-1:0] slots_rd_open_slot;
  logic [RANK_SLOTS-1:0] slots_res_free;
  logic [NUM_TENANTS-1:0] slots_res_tenant_idle;

  cnmp_rank_mailbox u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_tenant_cfg             (regs_tenant_cfg),
      .regs_tables                 (regs_tables),
      .ctl_rank_pkt_wr_valid       (ctl_rank_pkt_wr_valid),
      .ctl_rank_pkt_wr_hdr         (ctl_rank_pkt_wr_hdr),
      .ctl_rank_pkt_wr_payload     (ctl_rank_pkt_wr_payload),
      .mbx_regs_wr_valid           (mbx_regs_wr_valid),
      .mbx_regs_rd_valid           (mbx_regs_rd_valid),
      .mbx_regs_addr               (mbx_regs_addr),
      .mbx_regs_wdata              (mbx_regs_wdata),
      .mbx_regs_proto_err_valid    (mbx_regs_proto_err_valid),
      .mbx_regs_proto_err_tenant   (mbx_regs_proto_err_tenant),
      .mbx_sched_ready             (mbx_sched_ready),
      .mbx_sched_cost              (mbx_sched_cost),
      .mbx_sched_ready_after       (mbx_sched_ready_after),
      .mbx_sched_cost_after        (mbx_sched_cost_after),
      .mbx_sched_room              (mbx_sched_room),
      .mbx_sched_cancel            (mbx_sched_cancel),
      .sched_mbx_pick_valid        (sched_mbx_pick_valid),
      .sched_mbx_pick_tenant       (sched_mbx_pick_tenant),
      .rd_mbx_term_free_valid      (rd_mbx_term_free_valid),
      .rd_mbx_term_free_slot       (rd_mbx_term_free_slot),
      .slots_state                 (slots_state),
      .slots_next_state            (slots_next_state),
      .slots_mbx_quota_ok          (slots_mbx_quota_ok),
      .mbx_slots_open_valid        (mbx_slots_open_valid),
      .mbx_slots_open_slot         (mbx_slots_open_slot),
      .mbx_slots_open_state        (mbx_slots_open_state),
      .mbx_slots_abort_slot_valid  (mbx_slots_abort_slot_valid),
      .mbx_slots_abort_tenant_valid(mbx_slots_abort_tenant_valid),
      .mbx_slots_abort_all_valid   (mbx_slots_abort_all_valid),
      .mbx_slots_abort_slot        (mbx_slots_abort_slot),
      .mbx_slots_abort_tenant      (mbx_slots_abort_tenant),
      .mbx_slots_fifo_empty        (mbx_slots_fifo_empty),
      .mbx_ag_row_valid            (mbx_ag_row_valid),
      .mbx_ag_row                  (mbx_ag_row),
      .ag_mbx_row_ready            (ag_mbx_row_ready),
      .mbx_res_credits             (mbx_res_credits),
      .mbx_res_fifo_empty          (mbx_res_fifo_empty),
      .mbx_res_epoch               (mbx_res_epoch)
  );

  cnmp_rank_slots u_slots (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_tenant_cfg             (regs_tenant_cfg),
      .mbx_slots_open_valid        (mbx_slots_open_valid),
      .mbx_slots_open_slot         (mbx_slots_open_slot),
      .mbx_slots_open_state        (mbx_slots_open_state),
      .mbx_slots_abort_slot_valid  (mbx_slots_abort_slot_valid),
      .mbx_slots_abort_tenant_valid(mbx_slots_abort_tenant_valid),
      .mbx_slots_abort_all_valid   (mbx_slots_abort_all_valid),
      .mbx_slots_abort_slot        (mbx_slots_abort_slot),
      .mbx_slots_abort_tenant      (mbx_slots_abort_tenant),
      .mbx_slots_fifo_empty        (mbx_slots_fifo_empty),
      .slots_mbx_quota_ok          (slots_mbx_quota_ok),
      .res_slots_free_valid        (res_slots_free_valid),
      .res_slots_free_slot         (res_slots_free_slot),
      .slots_rd_open_valid         (slots_rd_open_valid),
      .slots_rd_open_slot          (slots_rd_open_slot),
      .slots_state                 (slots_state),
      .slots_next_state            (slots_next_state),
      .slots_res_free              (slots_res_free),
      .slots_res_tenant_idle       (slots_res_tenant_idle)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // CONFIGURATION
  // Held after reset. The two tenants own disjoint regions of one to three entries, and a
  // slot quota of up to two.
  rank_tenant_cfg_t [NUM_TENANTS-1:0] cfg_prev_q;
  rank_table_t [NUM_TABLES-1:0] tables_prev_q;

  always_ff @(posedge clk) begin
    cfg_prev_q <= regs_tenant_cfg;
    tables_prev_q <= regs_tables;
  end

  always_comb begin
    if (!init_q) begin
      assume (regs_tenant_cfg == cfg_prev_q);
      assume (regs_tables == tables_prev_q);
    end
    for (int t = 0; t < ActiveTenants; t++) begin
      assume (regs_tenant_cfg[t].mbx_depth >= MBX_DEPTH_W'(1));
      assume (regs_tenant_cfg[t].mbx_depth <= MBX_DEPTH_W'(MaxDepth));
      assume ((MBX_DEPTH_W + 1)'(regs_tenant_cfg[t].mbx_base) +
              (MBX_DEPTH_W + 1)'(regs_tenant_cfg[t].mbx_depth) <= (MBX_DEPTH_W + 1)'(MBX_ENTRIES));
      assume (regs_tenant_cfg[t].slot_quota <= QUOTA_W'(2));
    end
    assume ((MBX_DEPTH_W'(regs_tenant_cfg[0].mbx_base) + regs_tenant_cfg[0].mbx_depth <=
             MBX_DEPTH_W'(regs_tenant_cfg[1].mbx_base)) ||
            (MBX_DEPTH_W'(regs_tenant_cfg[1].mbx_base) + regs_tenant_cfg[1].mbx_depth <=
             MBX_DEPTH_W'(regs_tenant_cfg[0].mbx_base)));
  end

  // PACKETS AND PICKS
  // Only the two tenants send. The scheduler picks a ready tenant while there is room, taking
  // the flags after one more row for the tenant of the pick in flight, and registers the pick.
  logic [NUM_TENANTS-1:0] offered;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      offered[t] = (sched_mbx_pick_valid && (sched_mbx_pick_tenant == TENANT_W'(t))) ?
          mbx_sched_ready_after[t] : mbx_sched_ready[t];
    end
  end

  always_comb begin
    assume (ctl_rank_pkt_wr_hdr.tenant < TENANT_W'(ActiveTenants));
    assume (ctl_rank_pkt_wr_hdr.rank_slot < RSLOT_W'(ActiveSlots));
    assume (ctl_rank_pkt_wr_hdr.table_id == '0);
    assume (ctl_rank_pkt_wr_hdr.count <= COUNT_W'(2));
    if (pick_valid) begin
      assume (offered[pick_tenant] && mbx_sched_room);
    end
  end

  row_cost_t  pick_cost_q;  // cost offered for the pick in flight
  row_cost_t  carried_cost;
  mbx_entry_t carried_head;

  assign carried_head = u_dut.head_entry_q[sched_mbx_pick_tenant];

  always_comb begin
    if (u_dut.u_decoder.pick_marker || (carried_head.count == '0)) begin
      carried_cost = '{rq_cost: '0, rb_cost: ROW_BURSTS_W'(1)};
    end else begin
      carried_cost = '{rq_cost: carried_head.bursts, rb_cost: carried_head.bursts};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_mbx_pick_valid  <= 1'b0;
      sched_mbx_pick_tenant <= '0;
      pick_cost_q           <= '0;
    end else begin
      sched_mbx_pick_valid <= pick_valid;
      sched_mbx_pick_tenant <= pick_tenant;
      pick_cost_q <= (sched_mbx_pick_valid && (sched_mbx_pick_tenant == pick_tenant)) ?
          mbx_sched_cost_after[pick_tenant] : mbx_sched_cost[pick_tenant];
    end
  end

  // TRACKED PACKET
  // One accepted packet, chosen freely, is followed with the number of packets of its tenant
  // ahead of it. It must reach the head after exactly those, at the entry it was written
  // to, unless its tenant is flushed.
  logic tracking_q;
  logic [TENANT_W-1:0] tracked_tenant_q;
  logic [MBX_IDX_W-1:0] tracked_addr_q;
  mbx_entry_t tracked_entry_q;
  logic [MBX_DEPTH_W-1:0] ahead_q;
  logic start;
  logic tracked_pop;
  logic tracked_flush;
  logic [TENANT_W-1:0] wr_tenant;

  assign wr_tenant = u_dut.wr_tenant;
  assign start = !tracking_q && track_start && u_dut.wr_push;
  assign tracked_pop = tracking_q && u_dut.pop[tracked_tenant_q];
  assign tracked_flush = tracking_q && u_dut.flush[tracked_tenant_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      tracked_tenant_q <= '0;
      tracked_addr_q <= '0;
      tracked_entry_q <= '0;
      ahead_q <= '0;
    end else if (start) begin
      tracking_q <= !u_dut.flush[wr_tenant];
      tracked_tenant_q <= wr_tenant;
      tracked_addr_q <= u_dut.wr_addr;
      tracked_entry_q <= u_dut.wr_entry;
      ahead_q <= u_dut.count_q[wr_tenant] - MBX_DEPTH_W'(u_dut.pop[wr_tenant]);
    end else if (tracked_flush || (tracked_pop && (ahead_q == '0))) begin
      tracking_q <= 1'b0;
    end else if (tracked_pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // Places two and three region steps after each head
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] second_ptr;
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] third_ptr;

  function automatic logic [MBX_IDX_W-1:0] region_step(logic [MBX_IDX_W-1:0] ptr, int t);
    logic [MBX_DEPTH_W:0] stepped;

    stepped = (MBX_DEPTH_W + 1)'(ptr) + 1'b1;
    return (stepped == u_dut.limit[t]) ? u_dut.base[t] : stepped[MBX_IDX_W-1:0];
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      second_ptr[t] = region_step(u_dut.head_next_ptr[t], t);
      third_ptr[t]  = region_step(second_ptr[t], t);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // A packet is written only inside its own tenant's region.
      if (u_dut.wr_push) begin
        a_push_in_region :
        assert ((u_dut.wr_addr >= u_dut.base[wr_tenant]) &&
                ((MBX_DEPTH_W + 1)'(u_dut.wr_addr) < u_dut.limit[wr_tenant]));
      end

      // A refusal for room means the tenant's own region is full.
      if (u_dut.is_instr && u_dut.link_up && u_dut.wr_form_ok && u_dut.wr_slot_ok &&
          !u_dut.wr_discard && !u_dut.wr_room) begin
        a_full_only_own : assert (u_dut.count_q[wr_tenant] >= u_dut.wr_depth);
      end

      for (int t = 0; t < ActiveTenants; t++) begin
        assert (u_dut.count_q[t] <= regs_tenant_cfg[t].mbx_depth);
        assert (u_slots.open_count_q[t] <= regs_tenant_cfg[t].slot_quota);

`ifdef ENTRIES
        // The head and the entry after it are kept in registers as copies of the flop entries.
        // A third queued entry is first popped at step 7, past the depth of the order proof.
        if (u_dut.count_q[t] != '0) begin
          assert (u_dut.head_entry_q[t] == u_dut.entry_q[u_dut.head_ptr_q[t]]);
          assert (u_dut.fetch_ptr_q[t] == third_ptr[t]);
        end
        if (u_dut.count_q[t] > MBX_DEPTH_W'(1)) begin
          assert (u_dut.next_entry_q[t] == u_dut.entry_q[u_dut.head_next_ptr[t]]);
        end
        if (u_dut.count_q[t] > MBX_DEPTH_W'(2)) begin
          assert (u_dut.third_entry_q[t] == u_dut.entry_q[second_ptr[t]]);
        end
`endif
      end

      if (tracking_q) begin
        // Still queued, never written over, and at the head exactly when nothing is ahead.
        a_tracked_queued : assert (u_dut.count_q[tracked_tenant_q] > ahead_q);
        if (u_dut.wr_push) begin
          a_tracked_kept : assert (u_dut.wr_addr != tracked_addr_q);
        end
        if (ahead_q == '0) begin
          a_tracked_head :
          assert ((u_dut.head_ptr_q[tracked_tenant_q] == tracked_addr_q) &&
                  (u_dut.head_entry_q[tracked_tenant_q] == tracked_entry_q));
        end
      end
    end
  end

`ifdef FLAGS
  // HEAD FLAGS
  // A slot is freed only once its bag is closed and none of its packets is queued, as the
  // result unit frees it. The registered head flags must then equal a lookup of the slot
  // table and the rings in every cycle, as in the decoder checker.
  localparam int RingHalves = ACC_COPIES * ACC_WORDS_PER_COPY * 2;
  localparam int RingWidth = $clog2(RingHalves + 1);

  logic [NUM_TENANTS-1:0] ref_head_aborted;
  logic [NUM_TENANTS-1:0] ref_head_fits;
  logic [NUM_TENANTS-1:0] ref_head_fits2;
  logic [NUM_TENANTS-1:0] ref_next_aborted;
  logic [NUM_TENANTS-1:0] ref_next_fits;
  logic [NUM_TENANTS-1:0] ref_ready;
  logic [RSLOT_W-1:0] marker_slot;

  // The result unit decides a free one cycle ahead. An aborted slot is freed only by a free
  // decided before the abort was seen, or once its marker has been picked.
  logic [RANK_SLOTS-1:0] aborted_prev_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      aborted_prev_q[s] <= slots_state[s].aborted;
    end
  end

  always_comb begin
    if (res_slots_free_valid) begin
      assume (u_dut.bag_closed_q[res_slots_free_slot] &&
              (u_dut.slot_queued_q[res_slots_free_slot] == '0));
      assume (!aborted_prev_q[res_slots_free_slot] ||
              u_dut.u_decoder.marker_sent_q[res_slots_free_slot]);
    end
  end

  function automatic logic ref_fits(logic [COUNT_W-1:0] count, logic [DIM_W-5:0] halves, logic det,
                                    logic [RingWidth-1:0] used);
    return !det || (count == '0) || ((used + RingWidth'(halves)) <= RingWidth'(RingHalves));
  endfunction

  assign marker_slot = u_dut.u_decoder.marker_slot_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [RSLOT_W-1:0] head_slot;
      logic [RSLOT_W-1:0] next_slot;
      logic head_takes;
      logic [RingWidth-1:0] head_used;
      logic [RingWidth-1:0] next_used;

      head_slot = u_dut.head_entry_q[t].rank_slot;
      next_slot = u_dut.next_entry_q[t].rank_slot;
      head_used = u_dut.u_decoder.ring_used_q[head_slot];
      head_takes = slots_state[head_slot].det && (u_dut.head_entry_q[t].count != '0);
      next_used = u_dut.u_decoder.ring_used_q[next_slot] +
          ((head_takes && (next_slot == head_slot)) ?
           RingWidth'(u_dut.head_entry_q[t].term_halves) : '0);
      ref_head_aborted[t] = slots_state[head_slot].aborted;
      ref_head_fits[t] = ref_fits(
        u_dut.head_entry_q[t].count,
        u_dut.head_entry_q[t].term_halves,
        slots_state[head_slot].det,
        head_used
      );
      ref_head_fits2[t] = ref_fits(
        u_dut.head_entry_q[t].count,
        u_dut.head_entry_q[t].term_halves,
        slots_state[head_slot].det,
        head_used + RingWidth'(u_dut.head_entry_q[t].term_halves)
      );
      ref_next_aborted[t] = slots_state[next_slot].aborted;
      ref_next_fits[t] = ref_fits(
        u_dut.next_entry_q[t].count,
        u_dut.next_entry_q[t].term_halves,
        slots_state[next_slot].det,
        next_used
      );
      ref_ready[t] = u_dut.u_decoder.marker_ready_q[t] ||
          (u_dut.nonempty_q[t] && !ref_head_aborted[t] && ref_head_fits[t]);
    end
  end

  for (genvar t = 0; t < ActiveTenants; t++) begin : g_flags
    always_comb begin
      if (rst_n) begin
        a_count_flags :
        assert ((u_dut.empty_q[t] == (u_dut.count_q[t] == '0)) &&
                (u_dut.nonempty_q[t] == (u_dut.count_q[t] != '0)) &&
                (u_dut.several_q[t] == (u_dut.count_q[t] > MBX_DEPTH_W'(1))) &&
                (u_dut.count_one_q[t] == (u_dut.count_q[t] == MBX_DEPTH_W'(1))) &&
                (u_dut.count_two_q[t] == (u_dut.count_q[t] == MBX_DEPTH_W'(2))) &&
                (u_dut.count_three_q[t] == (u_dut.count_q[t] == MBX_DEPTH_W'(3))));
      end
      if (rst_n && u_dut.nonempty_q[t]) begin
        a_head_aborted_flag : assert (u_dut.u_decoder.head_aborted_q[t] == ref_head_aborted[t]);
        a_head_fits_flag : assert (u_dut.u_decoder.head_fits_q[t] == ref_head_fits[t]);
        a_head_fits2_flag : assert (u_dut.u_decoder.head_fits2_q[t] == ref_head_fits2[t]);
        // The slot of a queued packet neither opens nor frees in this cycle.
        a_head_slot_stable :
        assert (slots_next_state[u_dut.head_entry_q[t].rank_slot].active &&
                !(u_dut.wr_open && (u_dut.wr_slot == u_dut.head_entry_q[t].rank_slot)));
      end
      if (rst_n && u_dut.several_q[t]) begin
        a_next_aborted_flag : assert (u_dut.u_decoder.next_aborted_q[t] == ref_next_aborted[t]);
        a_next_fits_flag : assert (u_dut.u_decoder.next_fits_q[t] == ref_next_fits[t]);
        a_next_slot_stable :
        assert (slots_next_state[u_dut.next_entry_q[t].rank_slot].active &&
                !(u_dut.wr_open && (u_dut.wr_slot == u_dut.next_entry_q[t].rank_slot)));
      end
    end
  end

  for (genvar s = 0; s < ActiveSlots; s++) begin : g_ring
    always_comb begin
      if (rst_n) begin
        a_ring_bound : assert (u_dut.u_decoder.ring_used_q[s] <= RingWidth'(RingHalves));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_ready_flags : assert (mbx_sched_ready == ref_ready);

      // PICK IN FLIGHT
      // No row is carried out for a tenant without a queued packet, an offered marker is
      // still live, and no ring passes its 64 halves.
      if (u_dut.u_decoder.pick_row) begin
        a_pick_has_row : assert (u_dut.count_q[sched_mbx_pick_tenant] != '0);
      end
      // The row or marker carried out costs what was offered when it was picked.
      if (u_dut.u_decoder.pick_row || u_dut.u_decoder.pick_marker) begin
        a_pick_cost : assert (carried_cost == pick_cost_q);
      end
      if (mbx_sched_cancel) begin
        a_cancel_in_flight : assert (sched_mbx_pick_valid);
      end
      if (u_dut.u_decoder.marker_ready_q != '0) begin
        a_marker_live :
        assert (slots_state[marker_slot].active && slots_state[marker_slot].aborted &&
                !u_dut.u_decoder.marker_sent_q[marker_slot] &&
                u_dut.u_decoder.marker_ready_q[slots_state[marker_slot].tenant]);
      end
    end
  end

  // Covered outside make formal, to show that markers, discards, full rings and dropped picks
  // are reached.
  always_comb begin
    if (rst_n) begin
      c_marker_pick : cover (u_dut.u_decoder.pick_marker);
      c_discard : cover (u_dut.u_decoder.dec_mbx_discard_valid);
      c_term_refused :
      cover (u_dut.nonempty_q[0] && !u_dut.u_decoder.head_aborted_q[0] &&
                              !u_dut.u_decoder.head_fits_q[0]);
      c_second_pick :
      cover (sched_mbx_pick_valid && pick_valid && (pick_tenant == sched_mbx_pick_tenant));
      c_cancel : cover (mbx_sched_cancel);
    end
  end
`endif

  // REACH
  // Covered outside make formal, to show that the assumptions leave the tracked pop reachable.
  always_comb begin
    if (rst_n) begin
      c_tracked_pop : cover (tracked_pop && (ahead_q == '0));
    end
  end

endmodule
