// Deterministic order checks of the merge: term order per bag, trace space and bag contexts.
module cnmp_host_mg_det_chk
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int TraceLanes  = 4,
    localparam int DetContexts = NUM_TENANTS * MG_DET_BAGS,
    localparam int CtxWidth    = $clog2(DetContexts),
    localparam int PosWidth    = MG_TRACE_POS_W
) (
    input logic clk,
    input logic rst_n,

    // ORDER TRACE
    input logic [TraceLanes-1:0]              sp_mg_trace_valid,
    input logic [  TENANT_W-1:0]              sp_mg_trace_tenant,  // lane 0
    input logic [TraceLanes-1:0][ DEST_W-1:0] sp_mg_trace_dest,
    input logic [TraceLanes-1:0][RSLOT_W-1:0] sp_mg_trace_slot,

    // BAGS
    input logic                   slots_det_start_valid,
    input logic [   TENANT_W-1:0] slots_det_start_tenant,
    input logic [    MSLOT_W-1:0] slots_det_start_slot,
    input logic                   slots_det_end_valid,
    input logic [   TENANT_W-1:0] slots_det_end_tenant,
    input logic [    MSLOT_W-1:0] slots_det_end_slot,
    input logic [MERGE_SLOTS-1:0] slots_det_cancel,
    input logic                   det_slots_pop_valid,
    input logic [    MSLOT_W-1:0] det_slots_pop_slot,
    input logic                   det_slots_pop_done,

    // CHUNK LANES, s1
    input logic     [MG_LANES-1:0]             in_lane_valid_s1,
    input logic     [MG_LANES-1:0][DEST_W-1:0] in_slots_source_s1,
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot and chunk index of a header are checked here.
    input rsp_hdr_t [MG_LANES-1:0]             in_slots_hdr_s1,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [MG_LANES-1:0]             slots_det_take_s1,
    input logic     [MG_LANES-1:0]             slots_det_last_s1,

    // TERM GRANTS
    input logic               mg_cp_term_grant_valid,
    input logic [ DEST_W-1:0] mg_cp_term_grant_dest,
    input logic [RSLOT_W-1:0] mg_cp_term_grant_slot,

    // ORDER UNIT STATE
    input logic [DetContexts-1:0]               det_cx_active_q,
    input logic [DetContexts-1:0]               det_cx_popped_q,
    input logic [DetContexts-1:0]               det_cx_out_valid_q,
    input logic [DetContexts-1:0]               det_cx_take,
    input logic [DetContexts-1:0][ MSLOT_W-1:0] det_cx_slot_q,
    input logic                                 det_grant_any,
    input logic [   TENANT_W-1:0]               det_grant_tenant,
    input logic [DetContexts-1:0]               det_cx_grant,
    input logic                                 det_admit_any,
    input logic [   CtxWidth-1:0]               det_admit_ctx,
    input logic                                 det_admit_end_now,   // end in the admit cycle
    input logic [NUM_TENANTS-1:0][PosWidth-1:0] det_wpos,
    input logic [NUM_TENANTS-1:0][PosWidth-1:0] det_oldest_pos,

    // REGISTERED PICKS
    input logic                                               det_read_issue_q,
    input logic            [   CtxWidth-1:0]                  det_read_issue_ctx_q,
    input logic            [DetContexts-1:0]                  det_cx_rd_pend_q,
    input logic                                               det_pop_pick_q,
    input logic            [   CtxWidth-1:0]                  det_pop_pick_ctx_q,
    input logic            [   TENANT_W-1:0]                  det_admit_tenant,
    input logic            [NUM_TENANTS-1:0][      MSLOT_W:0] det_list_count_q,
    input logic            [NUM_TENANTS-1:0][ MG_DET_BAG_W:0] det_ring_count_q,
    input logic            [NUM_TENANTS-1:0][    MSLOT_W-1:0] det_list_head_q,
    input logic            [    MSLOT_W-1:0]                  det_admit_slot,
    input logic            [NUM_TENANTS-1:0]                  det_offer_valid_q,
    input logic            [NUM_TENANTS-1:0][MG_DET_BAGS-1:0] det_offer_hot_q,
    input mg_trace_entry_t [NUM_TENANTS-1:0]                  det_offer_ent_q,
    input logic            [NUM_TENANTS-1:0][    MSLOT_W-1:0] det_offer_slot_q,
    input logic            [DetContexts-1:0]                  det_cx_offer,
    input mg_trace_entry_t [DetContexts-1:0]                  det_cx_ent_q,

    // PARKED CONTEXTS
    input logic [DetContexts-1:0]                 det_cx_parked_q,
    input logic [DetContexts-1:0]                 det_cx_ent_valid_q,
    input logic [DetContexts-1:0]                 det_cx_cancel_q,
    input logic [   NUM_DEST-1:0][RANK_SLOTS-1:0] det_terms_nz_q,
    input logic [   NUM_DEST-1:0]                 det_terms_rise_q
);

  localparam int ShadowDepth = 1 << PosWidth;

  // GRANTED TERMS
  // A term is granted only once the port shows it ready at the rank, so its chunks need no
  // DRAM access and must arrive within a bound set by the channel alone.
  localparam int TermWaitMax = 8192;
  localparam int TermWaitWidth = $clog2(TermWaitMax + 1);

  logic [DetContexts-1:0][TermWaitWidth-1:0] term_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_wait_q <= '0;
    end else begin
      for (int c = 0; c < DetContexts; c++) begin
        if (!det_cx_out_valid_q[c] || det_cx_take[c]) begin
          term_wait_q[c] <= '0;
        end else if (term_wait_q[c] != TermWaitWidth'(TermWaitMax)) begin
          term_wait_q[c] <= term_wait_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < DetContexts; c++) begin : g_term_wait
    a_granted_term_arrives :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_wait_q[c] != TermWaitWidth'(TermWaitMax))
    else $error("context %0d: granted term has had no chunk for %0d cycles", c, TermWaitMax);
  end

  // OFFERED CONTEXTS
  logic [NUM_TENANTS-1:0][MG_DET_BAG_W-1:0] offer_bag;
  logic [CtxWidth-1:0] det_grant_ctx;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      offer_bag[t] = '0;
      for (int b = 0; b < MG_DET_BAGS; b++) begin
        if (det_offer_hot_q[t][b]) begin
          offer_bag[t] = MG_DET_BAG_W'(b);
        end
      end
    end
    det_grant_ctx = {det_grant_tenant, offer_bag[det_grant_tenant]};
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_offer_hot
    a_offer_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) det_offer_valid_q[t] |-> $onehot(
        det_offer_hot_q[t]
    ));
  end

  a_grant_one_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_grant_any ? det_cx_grant == DetContexts'(1) << det_grant_ctx : det_cx_grant == '0);

  // One term of a bag in flight, and a grant only for a context that holds a bag
  a_one_term_per_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_grant_any |-> det_cx_active_q[det_grant_ctx] && !det_cx_popped_q[det_grant_ctx] &&
      !det_cx_out_valid_q[det_grant_ctx]);

  a_grant_registered :
  assert property (@(posedge clk) disable iff (!rst_n) det_grant_any |=> mg_cp_term_grant_valid);

  a_admit_free_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_admit_any |-> !det_cx_active_q[det_admit_ctx]);

  // REGISTERED PICKS
  // A pick made one cycle ahead must still be good when it is used.
  a_admit_pick_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_admit_any |-> det_list_count_q[det_admit_tenant] != '0 &&
      det_ring_count_q[det_admit_tenant] != (MG_DET_BAG_W + 1)'(MG_DET_BAGS) &&
      det_admit_slot == det_list_head_q[det_admit_tenant]);

  a_read_issue_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_read_issue_q |-> det_cx_active_q[det_read_issue_ctx_q] &&
      det_cx_rd_pend_q[det_read_issue_ctx_q] && !det_cx_popped_q[det_read_issue_ctx_q]);

  a_pop_pick_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_pop_pick_q |-> det_cx_active_q[det_pop_pick_ctx_q] &&
      det_cx_popped_q[det_pop_pick_ctx_q]);

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_offer
    logic [CtxWidth-1:0] ctx;
    assign ctx = {TENANT_W'(t), offer_bag[t]};

    a_offer_entry_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        det_offer_valid_q[t] && det_cx_offer[ctx] |->
        det_offer_ent_q[t] == det_cx_ent_q[ctx] && det_offer_slot_q[t] == det_cx_slot_q[ctx])
    else $error("tenant %0d: registered offer no longer matches context %0d", t, ctx);
  end

  // PARKED CONTEXTS
  // A parked context holds an entry whose term flag is clear, or a rise of its destination
  // is due to wake it, so no ready term stays parked.
  for (genvar c = 0; c < DetContexts; c++) begin : g_parked
    a_parked_not_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        det_cx_parked_q[c] && det_cx_active_q[c] && !det_cx_popped_q[c] && !det_cx_cancel_q[c] |->
        det_cx_ent_valid_q[c] && !det_cx_out_valid_q[c] &&
        (!det_terms_nz_q[det_cx_ent_q[c].dest][det_cx_ent_q[c].rank_slot] ||
        det_terms_rise_q[det_cx_ent_q[c].dest]))
    else $error("context %0d: parked with its term ready and no wake due", c);
  end

  // BAG CONTEXTS
  // A slot is held by at most one context that has not popped, so a chunk or an end finds one.
  logic [NUM_TENANTS-1:0] slot_twice;

  always_comb begin
    slot_twice = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int i = 0; i < MG_DET_BAGS; i++) begin
        for (int j = i + 1; j < MG_DET_BAGS; j++) begin
          int a;
          int b;
          a = t * MG_DET_BAGS + i;
          b = t * MG_DET_BAGS + j;
          if (det_cx_active_q[a] && !det_cx_popped_q[a] && det_cx_active_q[b] &&
              !det_cx_popped_q[b] && det_cx_slot_q[a] == det_cx_slot_q[b]) begin
            slot_twice[t] = 1'b1;
          end
        end
      end
    end
  end

  a_slot_one_context :
  assert property (@(posedge clk) disable iff (!rst_n) slot_twice == '0);

  // OPEN BAGS
  // Only the youngest bag of a tenant is open, and every trace entry of the tenant is its.
  logic [NUM_TENANTS-1:0] det_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_open_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (slots_det_start_valid && int'(slots_det_start_tenant) == t) begin
          det_open_q[t] <= 1'b1;
        end else if (slots_det_end_valid && int'(slots_det_end_tenant) == t) begin
          det_open_q[t] <= 1'b0;
        end
      end
    end
  end

  a_det_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      slots_det_start_valid |-> !det_open_q[slots_det_start_tenant]);

  a_trace_write_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_mg_trace_valid != '0 |-> det_open_q[sp_mg_trace_tenant]);

  // SHADOW TRACE
  // The checker keeps its own copy of every tenant's trace, indexed by position, and its own
  // count of entries written.
  mg_trace_entry_t shadow_q[NUM_TENANTS][ShadowDepth];
  logic [NUM_TENANTS-1:0][PosWidth-1:0] written_q;
  logic [PosWidth-1:0] trace_count;

  always_comb begin
    trace_count = '0;
    for (int l = 0; l < TraceLanes; l++) begin
      trace_count = trace_count + PosWidth'(sp_mg_trace_valid[l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (trace_count != '0) begin
      written_q[sp_mg_trace_tenant] <= written_q[sp_mg_trace_tenant] + trace_count;
    end
  end

  always_ff @(posedge clk) begin
    logic [PosWidth-1:0] pos;
    pos = written_q[sp_mg_trace_tenant];
    for (int l = 0; l < TraceLanes; l++) begin
      if (sp_mg_trace_valid[l]) begin
        shadow_q[sp_mg_trace_tenant][pos] <= '{
            rank_slot: sp_mg_trace_slot[l],
            dest: sp_mg_trace_dest[l]
        };
        pos = pos + 1'b1;
      end
    end
  end

  // BAG ORDER
  // Per slot, the checker follows the bag from its start position to its end position. Every
  // grant must name the entry at the bag's next position, every accepted term chunk must be
  // the next chunk of the term granted last, and a bag popped as done must have had every
  // entry granted and every chunk of it taken.
  logic [MERGE_SLOTS-1:0] bag_live_q;
  logic [MERGE_SLOTS-1:0] bag_ended_q;
  logic [MERGE_SLOTS-1:0] bag_cancel_q;
  logic [MERGE_SLOTS-1:0] term_open_q;
  logic [MERGE_SLOTS-1:0][TENANT_W-1:0] bag_tenant_q;
  logic [MERGE_SLOTS-1:0][PosWidth-1:0] bag_next_q;
  logic [MERGE_SLOTS-1:0][PosWidth-1:0] bag_end_q;
  logic [MERGE_SLOTS-1:0][DEST_W-1:0] term_dest_q;
  logic [MERGE_SLOTS-1:0][TERM_SEQ_W-1:0] term_seq_q;  // term number the open term must carry
  logic [MERGE_SLOTS-1:0][NUM_DEST-1:0][TERM_SEQ_W-1:0] dest_grants_q;  // per bag and source
  logic [MERGE_SLOTS-1:0][CHUNK_W-1:0] term_chunk_q;
  logic grant_pend_q;
  logic [MSLOT_W-1:0] grant_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_pend_q <= 1'b0;
      grant_slot_q <= '0;
    end else begin
      grant_pend_q <= det_grant_any;
      if (det_grant_any) begin
        grant_slot_q <= det_cx_slot_q[det_grant_ctx];
      end
    end
  end

  // Grant against the shadow trace
  logic grant_in_bag;
  logic grant_entry_ok;
  logic [PosWidth-1:0] grant_limit;
  mg_trace_entry_t grant_entry;

  always_comb begin
    grant_limit = bag_ended_q[grant_slot_q] ? bag_end_q[grant_slot_q] :
        written_q[bag_tenant_q[grant_slot_q]];
    grant_in_bag = bag_live_q[grant_slot_q] && bag_next_q[grant_slot_q] != grant_limit;
    grant_entry = shadow_q[bag_tenant_q[grant_slot_q]][bag_next_q[grant_slot_q]];
    grant_entry_ok = grant_entry.dest == mg_cp_term_grant_dest &&
        grant_entry.rank_slot == mg_cp_term_grant_slot;
  end

  a_grant_in_bag :
  assert property (@(posedge clk) disable iff (!rst_n)
      mg_cp_term_grant_valid |-> grant_pend_q && grant_in_bag && !term_open_q[grant_slot_q])
  else $error("term grant for slot %0d outside its bag or with a term open", grant_slot_q);

  a_grant_trace_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mg_cp_term_grant_valid && grant_pend_q |-> grant_entry_ok)
  else
    $error(
        "slot %0d granted dest %0d rank slot %0d, trace position %0d holds dest %0d rank slot %0d",
        grant_slot_q,
        mg_cp_term_grant_dest,
        mg_cp_term_grant_slot,
        bag_next_q[grant_slot_q],
        grant_entry.dest,
        grant_entry.rank_slot
    );

  // Accepted term chunks
  logic [MG_LANES-1:0] lane_order_ok;

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      logic [MSLOT_W-1:0] slot;
      slot = in_slots_hdr_s1[l].merge_slot;
      lane_order_ok[l] = term_open_q[slot] && term_dest_q[slot] == in_slots_source_s1[l] &&
          term_chunk_q[slot] == in_slots_hdr_s1[l].chunk &&
          term_seq_q[slot] == in_slots_hdr_s1[l].term_seq;
    end
  end

  for (genvar l = 0; l < MG_LANES; l++) begin : g_lane_order
    a_term_chunk_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_lane_valid_s1[l] && slots_det_take_s1[l] |-> lane_order_ok[l])
    else
      $error(
          "lane %0d took chunk %0d, term %0d, slot %0d from %0d, not the next of its granted term",
          l,
          in_slots_hdr_s1[l].chunk,
          in_slots_hdr_s1[l].term_seq,
          in_slots_hdr_s1[l].merge_slot,
          in_slots_source_s1[l]
      );
  end

  // Pops
  a_pop_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_slots_pop_valid |-> bag_live_q[det_slots_pop_slot] && bag_ended_q[det_slots_pop_slot]);

  // A bag cancelled in the eight cycles before the order unit samples its cancel flag can still
  // pop as done. Its slot is then in abort, where the done flag is not used.
  a_pop_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_slots_pop_valid && det_slots_pop_done && !bag_cancel_q[det_slots_pop_slot] |->
      bag_next_q[det_slots_pop_slot] == bag_end_q[det_slots_pop_slot] &&
      !term_open_q[det_slots_pop_slot])
  else
    $error(
        "slot %0d popped as done with terms not added (next %0d, end %0d, term open %0d)",
        det_slots_pop_slot,
        bag_next_q[det_slots_pop_slot],
        bag_end_q[det_slots_pop_slot],
        term_open_q[det_slots_pop_slot]
    );

  a_pop_skip_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_slots_pop_valid && !det_slots_pop_done |-> bag_cancel_q[det_slots_pop_slot]);

  // Bag state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_live_q   <= '0;
      bag_ended_q  <= '0;
      bag_cancel_q <= '0;
      term_open_q  <= '0;
      bag_tenant_q <= '0;
      bag_next_q   <= '0;
      bag_end_q    <= '0;
      term_dest_q  <= '0;
      term_chunk_q <= '0;
      term_seq_q <= '0;
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        dest_grants_q[s] <= '0;
      end
    end else begin
      if (mg_cp_term_grant_valid && grant_pend_q) begin
        bag_next_q[grant_slot_q] <= bag_next_q[grant_slot_q] + 1'b1;
        term_open_q[grant_slot_q] <= 1'b1;
        term_dest_q[grant_slot_q] <= mg_cp_term_grant_dest;
        term_chunk_q[grant_slot_q] <= '0;
        term_seq_q[grant_slot_q] <= dest_grants_q[grant_slot_q][mg_cp_term_grant_dest];
        dest_grants_q[grant_slot_q][mg_cp_term_grant_dest] <=
            dest_grants_q[grant_slot_q][mg_cp_term_grant_dest] + 1'b1;
      end

      for (int l = 0; l < MG_LANES; l++) begin
        if (in_lane_valid_s1[l] && slots_det_take_s1[l]) begin
          term_chunk_q[in_slots_hdr_s1[l].merge_slot] <= in_slots_hdr_s1[l].chunk + 1'b1;
          if (slots_det_last_s1[l]) begin
            term_open_q[in_slots_hdr_s1[l].merge_slot] <= 1'b0;
          end
        end
      end

      for (int s = 0; s < MERGE_SLOTS; s++) begin
        if (bag_live_q[s] && slots_det_cancel[s]) begin
          bag_cancel_q[s] <= 1'b1;
          term_open_q[s]  <= 1'b0;
        end
      end

      if (slots_det_end_valid) begin
        bag_ended_q[slots_det_end_slot] <= 1'b1;
        bag_end_q[slots_det_end_slot] <= written_q[slots_det_end_tenant] +
            ((trace_count != '0 && sp_mg_trace_tenant == slots_det_end_tenant) ? trace_count : '0);
      end

      if (det_slots_pop_valid) begin
        bag_live_q[det_slots_pop_slot] <= 1'b0;
      end

      if (slots_det_start_valid) begin
        bag_live_q[slots_det_start_slot] <= 1'b1;
        bag_ended_q[slots_det_start_slot] <= 1'b0;
        bag_cancel_q[slots_det_start_slot] <= 1'b0;
        term_open_q[slots_det_start_slot] <= 1'b0;
        bag_tenant_q[slots_det_start_slot] <= slots_det_start_tenant;
        bag_next_q[slots_det_start_slot] <= written_q[slots_det_start_tenant];
        dest_grants_q[slots_det_start_slot] <= '0;
      end
    end
  end

  // TRACE SPACE
  // Space is given back only in position order, never past the write position, and never
  // past an entry that a bag still to be added has not read. A bag holds at most one entry
  // beyond its next grant, in its context. A bag that has ended with every entry granted
  // holds none, and its pop can leave after its context has retired.
  logic [NUM_TENANTS-1:0][PosWidth-1:0] oldest_prev_q;
  logic [NUM_TENANTS-1:0] free_in_order;
  logic [NUM_TENANTS-1:0] free_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_prev_q <= '0;
    end else begin
      oldest_prev_q <= det_oldest_pos;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      free_in_order[t] = PosWidth'(det_oldest_pos[t] - oldest_prev_q[t]) <=
          PosWidth'(det_wpos[t] - oldest_prev_q[t]);
    end
    free_kept = '1;
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      logic [TENANT_W-1:0] t;
      logic [PosWidth-1:0] held;
      t = bag_tenant_q[s];
      held = PosWidth'(bag_next_q[s] - det_oldest_pos[t]);
      if (bag_live_q[s] && !bag_cancel_q[s] && !slots_det_cancel[s] &&
          !(bag_ended_q[s] && bag_next_q[s] == bag_end_q[s]) &&
          held > PosWidth'(written_q[t] - det_oldest_pos[t]) &&
          PosWidth'(det_oldest_pos[t] - bag_next_q[s]) != PosWidth'(1)) begin
        free_kept[t] = 1'b0;
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_trace
    a_trace_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        PosWidth'(det_wpos[t] - det_oldest_pos[t]) <= PosWidth'(MG_TRACE_DEPTH));

    a_trace_free_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) free_in_order[t])
    else $error("tenant %0d: trace space moved back or past the write position", t);

    a_trace_free_kept :
    assert property (@(posedge clk) disable iff (!rst_n) free_kept[t])
    else $error("tenant %0d: trace space given back ahead of a bag still being added", t);
  end


  // COVERAGE
  // Counts show that a run had bags finish out of start order, terms of several bags of one
  // tenant in flight, and a bag end met by its own admission.
  logic [NUM_TENANTS-1:0][15:0] start_seq_q;
  logic [MERGE_SLOTS-1:0][15:0] bag_seq_q;
  logic pop_early;
  int unsigned pop_early_count;
  int unsigned admit_end_count;
  int unsigned terms_max;
  int unsigned ready_wait_q[DetContexts];
  int unsigned ready_wait_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seq_q <= '0;
      bag_seq_q   <= '0;
    end else if (slots_det_start_valid) begin
      start_seq_q[slots_det_start_tenant] <= start_seq_q[slots_det_start_tenant] + 1'b1;
      bag_seq_q[slots_det_start_slot] <= start_seq_q[slots_det_start_tenant];
    end
  end

  always_comb begin
    pop_early = 1'b0;
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      logic [15:0] age;
      age = bag_seq_q[det_slots_pop_slot] - bag_seq_q[s];
      if (det_slots_pop_valid && bag_live_q[s] && s != int'(det_slots_pop_slot) &&
          bag_tenant_q[s] == bag_tenant_q[det_slots_pop_slot] && age != '0 && !age[15]) begin
        pop_early = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_early_count <= 0;
      admit_end_count <= 0;
      terms_max <= 0;
      ready_wait_max <= 0;
    end else begin
      int unsigned open_terms[NUM_TENANTS];
      open_terms = '{default: 0};
      for (int c = 0; c < DetContexts; c++) begin
        open_terms[c/MG_DET_BAGS] += det_cx_out_valid_q[c] ? 1 : 0;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (open_terms[t] > terms_max) begin
          terms_max <= open_terms[t];
        end
      end
      for (int c = 0; c < DetContexts; c++) begin
        if (ready_wait_q[c] > ready_wait_max) begin
          ready_wait_max <= ready_wait_q[c];
        end
      end
      pop_early_count <= pop_early_count + (pop_early ? 1 : 0);
      admit_end_count <= admit_end_count + ((det_admit_any && det_admit_end_now) ? 1 : 0);
    end
  end

  // Cycles that an entry whose term flag is set waits for its grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait_q <= '{default: 0};
    end else begin
      for (int c = 0; c < DetContexts; c++) begin
        if (det_cx_active_q[c] && !det_cx_popped_q[c] && !det_cx_cancel_q[c] &&
            det_cx_ent_valid_q[c] && !det_cx_out_valid_q[c] &&
            det_terms_nz_q[det_cx_ent_q[c].dest][det_cx_ent_q[c].rank_slot] &&
            !(det_grant_any && det_grant_ctx == CtxWidth'(c))) begin
          ready_wait_q[c] <= ready_wait_q[c] + 1;
        end else begin
          ready_wait_q[c] <= 0;
        end
      end
    end
  end

  c_pop_early :
  cover property (@(posedge clk) disable iff (!rst_n) pop_early);

  c_admit_meets_end :
  cover property (@(posedge clk) disable iff (!rst_n) det_admit_any && det_admit_end_now);

  final begin
    $display(
        "cnmp_host_mg_det_chk: %0d bags popped ahead of an older bag, %0d admissions met their end, up to %0d terms of one tenant in flight, longest wait of a ready term %0d cycles",
        pop_early_count, admit_end_count, terms_max, ready_wait_max);
  end

endmodule
