// Deterministic merge order: bag windows per tenant, trace positions and term grants.
module cnmp_host_mg_det
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int Contexts   = NUM_TENANTS * MG_DET_BAGS,
    localparam int CtxWidth   = $clog2(Contexts),
    localparam int PosWidth   = MG_TRACE_POS_W,
    localparam int CountWidth = MG_DET_BAG_W + 1,
    localparam int ListWidth  = MSLOT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // ORDER TRACE
    input  logic            [NUM_TENANTS-1:0][PosWidth-1:0] trace_det_wpos,
    input  logic            [NUM_TENANTS-1:0][PosWidth-1:0] trace_det_wpos_next,
    output logic                                            det_trace_rd_valid,
    output logic            [   TENANT_W-1:0]               det_trace_rd_tenant,
    output logic            [   PosWidth-1:0]               det_trace_rd_pos,
    input  mg_trace_entry_t                                 trace_det_rd_entry,
    output logic            [NUM_TENANTS-1:0]               mg_sp_trace_full,

    // BAGS
    input logic                   slots_det_start_valid,
    input logic [   TENANT_W-1:0] slots_det_start_tenant,
    input logic [    MSLOT_W-1:0] slots_det_start_slot,
    input logic [    CHUNK_W-1:0] slots_det_start_last_chunk,
    input logic                   slots_det_end_valid,
    input logic [   TENANT_W-1:0] slots_det_end_tenant,
    input logic [    MSLOT_W-1:0] slots_det_end_slot,
    input logic [MERGE_SLOTS-1:0] slots_det_cancel,            // bag aborted or stopped

    output logic               det_slots_pop_valid,
    output logic [MSLOT_W-1:0] det_slots_pop_slot,
    output logic               det_slots_pop_done,   // every term added, else skipped

    // CHUNK LANES, s1
    input  logic     [MG_LANES-1:0]             in_lane_valid_s1,
    input  logic     [MG_LANES-1:0][DEST_W-1:0] in_slots_source_s1,
    input  rsp_hdr_t [MG_LANES-1:0]             in_slots_hdr_s1,
    output logic     [MG_LANES-1:0]             det_slots_match_s1,
    input  logic     [MG_LANES-1:0]             slots_det_take_s1,
    input  logic     [MG_LANES-1:0]             slots_det_last_s1,

    // TERM GRANTS
    input  logic [NUM_DEST-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms,
    output logic                                                  mg_cp_term_grant_valid,
    output logic [  DEST_W-1:0]                                   mg_cp_term_grant_dest,
    output logic [ RSLOT_W-1:0]                                   mg_cp_term_grant_slot
);

  // The full flag leaves room for every index between splitter selection and the trace write.
  localparam int FullMargin = 64;

  function automatic int tenant_of(int ctx);
    return ctx >> MG_DET_BAG_W;
  endfunction

  function automatic logic [MG_DET_BAG_W-1:0] ring_index(logic [MG_DET_BAG_W-1:0] head,
                                                         logic [MG_DET_BAG_W-1:0] offset);
    return head + offset;
  endfunction

  // CONTEXTS
  logic [Contexts-1:0] cx_active_q;  // holds a bag of the ring
  logic [Contexts-1:0][MSLOT_W-1:0] cx_slot_q;
  logic [Contexts-1:0][PosWidth-1:0] cx_pos_q;  // next trace position to read
  logic [Contexts-1:0][PosWidth-1:0] cx_limit_q;  // end position, or the write position
  logic [Contexts-1:0] cx_ended_q;
  logic [Contexts-1:0] cx_cancel_q;
  logic [Contexts-1:0] cx_popped_q;  // handed back to the slots, waiting to retire
  logic [Contexts-1:0] cx_ent_valid_q;  // entry read, its term not yet granted
  mg_trace_entry_t [Contexts-1:0] cx_ent_q;
  logic [Contexts-1:0] cx_rd_pend_q;  // trace read issued, data in the next cycle
  logic [Contexts-1:0] cx_out_valid_q;  // term granted, chunks still due
  logic [Contexts-1:0][DEST_W-1:0] cx_out_dest_q;
  logic [Contexts-1:0][CHUNK_W-1:0] cx_out_chunk_q;
  logic [Contexts-1:0][CHUNK_W-1:0] cx_last_chunk_q;
  logic [Contexts-1:0] cx_parked_q;  // found with no term ready, out of the offers

  // TENANT RINGS AND LISTS
  // Bags enter the ring of eight in start order. A bag that starts while the ring is full
  // waits in the tenant's list, linked over slot numbers.
  logic [NUM_TENANTS-1:0][MG_DET_BAG_W-1:0] ring_head_q;
  logic [NUM_TENANTS-1:0][CountWidth-1:0] ring_count_q;
  logic [NUM_TENANTS-1:0][PosWidth-1:0] retired_pos_q;  // end of the last bag retired
  logic [NUM_TENANTS-1:0][ListWidth-1:0] list_count_q;
  logic [NUM_TENANTS-1:0][MSLOT_W-1:0] list_head_q;
  logic [NUM_TENANTS-1:0][MSLOT_W-1:0] list_tail_q;
  logic [MSLOT_W-1:0] next_q[MERGE_SLOTS];
  logic [PosWidth-1:0] end_pos_q[MERGE_SLOTS];
  logic [CHUNK_W-1:0] last_chunk_q[MERGE_SLOTS];
  logic [MERGE_SLOTS-1:0] ended_q;

  // BAG ENDS, one cycle late like the trace write
  logic end_valid_q;
  logic [TENANT_W-1:0] end_tenant_q;
  logic [MSLOT_W-1:0] end_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= slots_det_end_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (slots_det_end_valid) begin
      end_tenant_q <= slots_det_end_tenant;
      end_slot_q   <= slots_det_end_slot;
    end
  end

  // The end position includes every entry written before the end, because the trace and the
  // end are both delayed by one cycle and the splitter sends no row in a bag-end cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
    end else begin
      if (slots_det_start_valid) begin
        ended_q[slots_det_start_slot] <= 1'b0;
      end
      if (end_valid_q) begin
        ended_q[end_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid_q) begin
      end_pos_q[end_slot_q] <= trace_det_wpos_next[end_tenant_q];
    end
    if (slots_det_start_valid) begin
      last_chunk_q[slots_det_start_slot] <= slots_det_start_last_chunk;
    end
  end

  // ADMISSION
  // One bag per cycle moves from a list into its ring, which keeps the slot records behind a
  // single read. The tenant is picked one cycle ahead and registered, so the pick and the slot
  // record reads sit in separate cycles. A picked tenant is not picked again in the next cycle,
  // and only an admission lowers its list count or raises its ring count, so its request
  // still holds when the admission is made. The list head is registered with the pick, since
  // neither an admission nor a push into an empty list can move it in between.
  logic [NUM_TENANTS-1:0] admit_req;
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_TENANTS-1:0] admit_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [TENANT_W-1:0] admit_pick_tenant;
  logic admit_pick_any;
  logic admit_pick_q;
  logic [TENANT_W-1:0] admit_pick_tenant_q;
  logic [MSLOT_W-1:0] admit_pick_slot_q;
  logic [TENANT_W-1:0] admit_tenant;
  logic admit_any;
  logic [MSLOT_W-1:0] admit_slot;
  logic admit_ended;
  logic [PosWidth-1:0] admit_pos;
  logic [PosWidth-1:0] admit_limit;
  logic [CtxWidth-1:0] admit_ctx;
  logic [MSLOT_W-1:0] admit_next;
  logic [CHUNK_W-1:0] admit_last_chunk;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      admit_req[t] = list_count_q[t] != '0 && ring_count_q[t] != CountWidth'(MG_DET_BAGS) &&
          !(admit_pick_q && int'(admit_pick_tenant_q) == t);
    end
  end

  cnmp_arb_rr #(
      .N(NUM_TENANTS)
  ) u_admit_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (admit_req),
      .in_advance   (admit_pick_any),
      .out_grant    (admit_grant),
      .out_grant_idx(admit_pick_tenant),
      .out_valid    (admit_pick_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_pick_q <= 1'b0;
      admit_pick_tenant_q <= '0;
      admit_pick_slot_q <= '0;
    end else begin
      admit_pick_q <= admit_pick_any;
      if (admit_pick_any) begin
        admit_pick_tenant_q <= admit_pick_tenant;
        admit_pick_slot_q   <= list_head_q[admit_pick_tenant];
      end
    end
  end

  assign admit_any = admit_pick_q;
  assign admit_tenant = admit_pick_tenant_q;

  // A new context starts where the ring's newest bag ends. That bag has ended, because a
  // younger one has started, and its limit has stopped at its end position.
  always_comb begin
    logic [MG_DET_BAG_W-1:0] newest;
    newest =
        ring_index(ring_head_q[admit_tenant], ring_count_q[admit_tenant][MG_DET_BAG_W-1:0] - 1'b1);
    admit_slot = admit_pick_slot_q;
    admit_ended = ended_q[admit_slot] || (end_valid_q && end_slot_q == admit_slot);
    admit_pos = (ring_count_q[admit_tenant] == '0) ? retired_pos_q[admit_tenant] :
        cx_limit_q[{admit_tenant, newest}];
    admit_limit = ended_q[admit_slot] ? end_pos_q[admit_slot] : trace_det_wpos_next[admit_tenant];
    admit_ctx = {
      admit_tenant,
      ring_index(ring_head_q[admit_tenant], ring_count_q[admit_tenant][MG_DET_BAG_W-1:0])
    };
    admit_next = next_q[admit_slot];
    admit_last_chunk = last_chunk_q[admit_slot];
  end

  // CANCEL SAMPLING
  // Each tenant looks at the cancel flag of one context per cycle, so every context sees a
  // stop or abort of its bag within eight cycles, behind one slot lookup per tenant.
  logic [NUM_TENANTS-1:0][MG_DET_BAG_W-1:0] cancel_ptr_q;
  logic [Contexts-1:0] cx_cancel_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_ptr_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cancel_ptr_q[t] <= cancel_ptr_q[t] + 1'b1;
      end
    end
  end

  always_comb begin
    cx_cancel_seen = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [CtxWidth-1:0] ctx;
      ctx = {TENANT_W'(t), cancel_ptr_q[t]};
      cx_cancel_seen[ctx] = cx_active_q[ctx] && !cx_popped_q[ctx] &&
          slots_det_cancel[cx_slot_q[ctx]];
    end
  end

  // TRACE READS
  // The pick over 128 contexts is registered and the read is issued from it in the next
  // cycle, so the pick and the position multiplexer sit in separate cycles. A context holds
  // its read pending from the pick until the entry returns, and its position moves at issue.
  logic [Contexts-1:0] read_req;
  // verilator lint_off UNUSEDSIGNAL
  logic [Contexts-1:0] read_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxWidth-1:0] read_ctx;
  logic read_any;
  logic read_issue_q;
  logic [CtxWidth-1:0] read_issue_ctx_q;
  logic rd_valid_q;
  logic [CtxWidth-1:0] rd_ctx_q;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      read_req[c] = cx_active_q[c] && !cx_popped_q[c] && !cx_cancel_q[c] && !cx_ent_valid_q[c] &&
          !cx_rd_pend_q[c] && cx_pos_q[c] != cx_limit_q[c];
    end
  end

  cnmp_arb_rr #(
      .N(Contexts)
  ) u_read_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (read_req),
      .in_advance   (read_any),
      .out_grant    (read_grant),
      .out_grant_idx(read_ctx),
      .out_valid    (read_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_q <= 1'b0;
      read_issue_ctx_q <= '0;
      rd_valid_q <= 1'b0;
      rd_ctx_q <= '0;
    end else begin
      read_issue_q <= read_any;
      rd_valid_q   <= read_issue_q;
      if (read_any) begin
        read_issue_ctx_q <= read_ctx;
      end
      if (read_issue_q) begin
        rd_ctx_q <= read_issue_ctx_q;
      end
    end
  end

  assign det_trace_rd_valid  = read_issue_q;
  assign det_trace_rd_tenant = read_issue_ctx_q[CtxWidth-1:MG_DET_BAG_W];
  assign det_trace_rd_pos    = cx_pos_q[read_issue_ctx_q];

  // TERM OFFERS
  // Each tenant offers one context with an entry and no term outstanding per cycle. Its term
  // count is looked up in the next cycle, and the context is checked again there, so a grant
  // in between is never repeated. The offered bag's cancel flag is checked there too, so no
  // term of a stopped bag is granted while the sampler has not reached its context.
  // The offered entry and slot are registered with the offer. A context keeps both while it
  // stays offerable, because only a grant or a cancel ends its entry.
  // A context whose term count was zero at its check is parked and not offered until a term
  // flag of its destination rises, so a ready term does not wait behind contexts that are
  // stuck on a closed window.
  // A context whose granted term is down to its last chunk is offered early, when no other
  // context of the tenant is offerable, and the check in the next cycle grants it only once
  // that chunk has been taken. The port buffers add a cycle between a chunk's handshake and
  // its take, and the early offer wins that cycle back.
  logic [Contexts-1:0] cx_offer;
  logic [Contexts-1:0] cx_offer_early;
  logic [NUM_TENANTS-1:0] offer_valid_q;
  logic [NUM_TENANTS-1:0][MG_DET_BAGS-1:0] offer_hot_q;  // offered context, one-hot
  mg_trace_entry_t [NUM_TENANTS-1:0] offer_ent_q;
  logic [NUM_TENANTS-1:0][MSLOT_W-1:0] offer_slot_q;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      cx_offer[c] = cx_active_q[c] && !cx_popped_q[c] && !cx_cancel_q[c] && cx_ent_valid_q[c] &&
          !cx_out_valid_q[c];
      cx_offer_early[c] = cx_active_q[c] && !cx_popped_q[c] && !cx_cancel_q[c] &&
          cx_ent_valid_q[c] && cx_out_valid_q[c] && cx_out_chunk_q[c] == cx_last_chunk_q[c];
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_offer
    logic [MG_DET_BAGS-1:0] offer_now;
    logic [MG_DET_BAGS-1:0] offer_req;
    logic [MG_DET_BAGS-1:0] offer_grant;
    logic [MG_DET_BAG_W-1:0] offer_idx;
    logic offer_any;

    assign offer_now = cx_offer[t*MG_DET_BAGS+:MG_DET_BAGS] &
        ~cx_parked_q[t*MG_DET_BAGS+:MG_DET_BAGS];
    assign offer_req = (offer_now != '0) ? offer_now : cx_offer_early[t*MG_DET_BAGS+:MG_DET_BAGS];

    cnmp_arb_rr #(
        .N(MG_DET_BAGS)
    ) u_offer_arb (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_req       (offer_req),
        .in_advance   (offer_any),
        .out_grant    (offer_grant),
        .out_grant_idx(offer_idx),
        .out_valid    (offer_any)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_valid_q[t] <= 1'b0;
        offer_hot_q[t]   <= '0;
        offer_ent_q[t]   <= '0;
        offer_slot_q[t]  <= '0;
      end else begin
        offer_valid_q[t] <= offer_any;
        if (offer_any) begin
          offer_hot_q[t]  <= offer_grant;
          offer_ent_q[t]  <= cx_ent_q[t*MG_DET_BAGS+int'(offer_idx)];
          offer_slot_q[t] <= cx_slot_q[t*MG_DET_BAGS+int'(offer_idx)];
        end
      end
    end
  end

  // TERM GRANTS
  // Nonzero term counts, registered. A grant lowers its count before the same bag can ask for
  // that rank slot again, because the term's chunks have to arrive first, and no other bag
  // holds the rank slot.
  logic [NUM_DEST-1:0][RANK_SLOTS-1:0] terms_nz;
  logic [NUM_DEST-1:0][RANK_SLOTS-1:0] terms_nz_q;
  logic [NUM_DEST-1:0] terms_rise_q;  // a flag of the destination was raised
  logic [NUM_TENANTS-1:0] term_ready;
  logic [NUM_TENANTS-1:0] park_req;
  logic [Contexts-1:0] cx_park;
  logic [Contexts-1:0] cx_wake;
  logic [NUM_TENANTS-1:0] offer_still;  // offered context still offerable
  logic [NUM_TENANTS-1:0] grant_req;
  logic [NUM_TENANTS-1:0] grant_tenants;
  logic [TENANT_W-1:0] grant_tenant;
  logic grant_any;
  logic [Contexts-1:0] cx_grant;

  always_comb begin
    for (int d = 0; d < NUM_DEST; d++) begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        terms_nz[d][s] = cp_mg_terms[d][s] != '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terms_nz_q   <= '0;
      terms_rise_q <= '0;
    end else begin
      terms_nz_q <= terms_nz;
      for (int d = 0; d < NUM_DEST; d++) begin
        terms_rise_q[d] <= |(terms_nz[d] & ~terms_nz_q[d]);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      offer_still[t] = offer_valid_q[t] &&
          (cx_offer[t*MG_DET_BAGS+:MG_DET_BAGS] & offer_hot_q[t]) != '0;
      term_ready[t] = terms_nz_q[offer_ent_q[t].dest][offer_ent_q[t].rank_slot];
      grant_req[t] = offer_still[t] && !slots_det_cancel[offer_slot_q[t]] && term_ready[t];
      park_req[t] = offer_still[t] && !term_ready[t];
    end
  end

  // A flag that rises in the cycle of the check is seen as a rise one cycle later, and a wake
  // wins over a park, so no rise is missed.
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      cx_park[c] = park_req[tenant_of(c)] && offer_hot_q[tenant_of(c)][c%MG_DET_BAGS];
      cx_wake[c] = terms_rise_q[cx_ent_q[c].dest];
    end
  end

  cnmp_arb_rr #(
      .N(NUM_TENANTS)
  ) u_grant_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (grant_req),
      .in_advance   (grant_any),
      .out_grant    (grant_tenants),
      .out_grant_idx(grant_tenant),
      .out_valid    (grant_any)
  );

  // The context update takes the one-hot grant and offer, which skips an index decode.
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      cx_grant[c] = grant_tenants[tenant_of(c)] && offer_hot_q[tenant_of(c)][c%MG_DET_BAGS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_cp_term_grant_valid <= 1'b0;
      mg_cp_term_grant_dest  <= '0;
      mg_cp_term_grant_slot  <= '0;
    end else begin
      mg_cp_term_grant_valid <= grant_any;
      if (grant_any) begin
        mg_cp_term_grant_dest <= offer_ent_q[grant_tenant].dest;
        mg_cp_term_grant_slot <= offer_ent_q[grant_tenant].rank_slot;
      end
    end
  end

  // CHUNK MATCH
  // A bag has one term granted, from one source, so at most one lane of a cycle matches a
  // context. Only contexts that have not popped hold their slot.
  logic [MG_LANES-1:0][Contexts-1:0] lane_hit;
  logic [Contexts-1:0] cx_take;
  logic [Contexts-1:0] cx_take_last;

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      for (int c = 0; c < Contexts; c++) begin
        lane_hit[l][c] = in_lane_valid_s1[l] && in_slots_hdr_s1[l].term &&
            int'(in_slots_hdr_s1[l].tenant) == tenant_of(c) && cx_active_q[c] && !cx_popped_q[c] &&
            cx_out_valid_q[c] && cx_slot_q[c] == in_slots_hdr_s1[l].merge_slot && cx_out_dest_q[
            c] == in_slots_source_s1[l] && cx_out_chunk_q[c] == in_slots_hdr_s1[l].chunk;
      end
      det_slots_match_s1[l] = |lane_hit[l];
    end
  end

  always_comb begin
    cx_take = '0;
    cx_take_last = '0;
    for (int l = 0; l < MG_LANES; l++) begin
      for (int c = 0; c < Contexts; c++) begin
        if (lane_hit[l][c] && slots_det_take_s1[l]) begin
          cx_take[c] = 1'b1;
          cx_take_last[c] = slots_det_last_s1[l];
        end
      end
    end
  end

  // BAG POPS
  // The context is marked popped at its pick, and the pop leaves from the registered pick in
  // the next cycle. A popped context is no longer sampled for cancels, so the done flag read
  // then is final.
  logic [Contexts-1:0] pop_req;
  // verilator lint_off UNUSEDSIGNAL
  logic [Contexts-1:0] pop_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [CtxWidth-1:0] pop_ctx;
  logic pop_any;
  logic pop_pick_q;
  logic [CtxWidth-1:0] pop_pick_ctx_q;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      pop_req[c] = cx_active_q[c] && !cx_popped_q[c] && cx_ended_q[c] && !cx_rd_pend_q[c] &&
          (cx_cancel_q[c] || (cx_pos_q[c] == cx_limit_q[c] && !cx_ent_valid_q[c] &&
          !cx_out_valid_q[c]));
    end
  end

  cnmp_arb_rr #(
      .N(Contexts)
  ) u_pop_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (pop_req),
      .in_advance   (pop_any),
      .out_grant    (pop_grant),
      .out_grant_idx(pop_ctx),
      .out_valid    (pop_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_pick_q <= 1'b0;
      pop_pick_ctx_q <= '0;
      det_slots_pop_valid <= 1'b0;
      det_slots_pop_slot <= '0;
      det_slots_pop_done <= 1'b0;
    end else begin
      pop_pick_q <= pop_any;
      if (pop_any) begin
        pop_pick_ctx_q <= pop_ctx;
      end
      det_slots_pop_valid <= pop_pick_q;
      if (pop_pick_q) begin
        det_slots_pop_slot <= cx_slot_q[pop_pick_ctx_q];
        det_slots_pop_done <= !cx_cancel_q[pop_pick_ctx_q];
      end
    end
  end

  // RETIREMENT
  // The ring head retires once popped, so trace space is given back in start order.
  logic [NUM_TENANTS-1:0] retire;
  logic [NUM_TENANTS-1:0][CtxWidth-1:0] head_ctx;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      head_ctx[t] = {TENANT_W'(t), ring_head_q[t]};
      retire[t]   = ring_count_q[t] != '0 && cx_popped_q[head_ctx[t]];
    end
  end

  // CONTEXT UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_active_q <= '0;
      cx_slot_q <= '0;
      cx_pos_q <= '0;
      cx_limit_q <= '0;
      cx_ended_q <= '0;
      cx_cancel_q <= '0;
      cx_popped_q <= '0;
      cx_ent_valid_q <= '0;
      cx_ent_q <= '0;
      cx_rd_pend_q <= '0;
      cx_out_valid_q <= '0;
      cx_out_dest_q <= '0;
      cx_out_chunk_q <= '0;
      cx_last_chunk_q <= '0;
      cx_parked_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        int   t;
        logic admit;
        t = tenant_of(c);
        admit = admit_any && admit_ctx == CtxWidth'(c);

        if (admit) begin
          cx_active_q[c] <= 1'b1;
          cx_slot_q[c] <= admit_slot;
          cx_last_chunk_q[c] <= admit_last_chunk;
          cx_pos_q[c] <= admit_pos;
          cx_limit_q[c] <= admit_limit;
          cx_ended_q[c] <= admit_ended;
          cx_cancel_q[c] <= 1'b0;
          cx_popped_q[c] <= 1'b0;
          cx_ent_valid_q[c] <= 1'b0;
          cx_rd_pend_q[c] <= 1'b0;
          cx_out_valid_q[c] <= 1'b0;
          cx_parked_q[c] <= 1'b0;
        end else if (cx_active_q[c]) begin
          // Ends and the write position
          if (!cx_ended_q[c]) begin
            cx_limit_q[c] <= trace_det_wpos_next[t];
            if (end_valid_q && int'(end_tenant_q) == t && end_slot_q == cx_slot_q[c] &&
                !cx_popped_q[c]) begin
              cx_ended_q[c] <= 1'b1;
            end
          end

          // Trace reads
          if (read_any && read_ctx == CtxWidth'(c)) begin
            cx_rd_pend_q[c] <= 1'b1;
          end else if (rd_valid_q && rd_ctx_q == CtxWidth'(c)) begin
            cx_rd_pend_q[c] <= 1'b0;
          end
          if (read_issue_q && read_issue_ctx_q == CtxWidth'(c)) begin
            cx_pos_q[c] <= cx_pos_q[c] + 1'b1;
          end

          // A cancelled bag drops its entry and its term and reads nothing more.
          if (cx_cancel_q[c] || cx_cancel_seen[c]) begin
            cx_cancel_q[c] <= 1'b1;
            cx_ent_valid_q[c] <= 1'b0;
            cx_out_valid_q[c] <= 1'b0;
            cx_parked_q[c] <= 1'b0;
          end else begin
            if (rd_valid_q && rd_ctx_q == CtxWidth'(c)) begin
              cx_ent_valid_q[c] <= 1'b1;
              cx_ent_q[c] <= trace_det_rd_entry;
            end
            if (cx_wake[c] || cx_grant[c]) begin
              cx_parked_q[c] <= 1'b0;
            end else if (cx_park[c]) begin
              cx_parked_q[c] <= 1'b1;
            end
            if (cx_grant[c]) begin
              cx_ent_valid_q[c] <= 1'b0;
              cx_out_valid_q[c] <= 1'b1;
              cx_out_dest_q[c]  <= cx_ent_q[c].dest;
              cx_out_chunk_q[c] <= '0;
            end
            if (cx_take[c]) begin
              cx_out_chunk_q[c] <= cx_out_chunk_q[c] + 1'b1;
              if (cx_take_last[c]) begin
                cx_out_valid_q[c] <= 1'b0;
              end
            end
          end

          // Pops and retirement
          if (pop_any && pop_ctx == CtxWidth'(c)) begin
            cx_popped_q[c] <= 1'b1;
          end
          if (retire[t] && head_ctx[t] == CtxWidth'(c)) begin
            cx_active_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  // RING AND LIST UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q   <= '0;
      ring_count_q  <= '0;
      retired_pos_q <= '0;
      list_count_q  <= '0;
      list_head_q   <= '0;
      list_tail_q   <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic push;
        logic admit;
        push  = slots_det_start_valid && int'(slots_det_start_tenant) == t;
        admit = admit_any && int'(admit_tenant) == t;

        if (admit || retire[t]) begin
          ring_count_q[t] <= ring_count_q[t] + CountWidth'(admit) - CountWidth'(retire[t]);
        end
        if (retire[t]) begin
          ring_head_q[t]   <= ring_head_q[t] + 1'b1;
          retired_pos_q[t] <= cx_limit_q[head_ctx[t]];
        end

        if (push || admit) begin
          list_count_q[t] <= list_count_q[t] + ListWidth'(push) - ListWidth'(admit);
        end
        if (push) begin
          list_tail_q[t] <= slots_det_start_slot;
        end
        if (admit) begin
          list_head_q[t] <= (list_count_q[t] == ListWidth'(1)) ? slots_det_start_slot : admit_next;
        end else if (push && list_count_q[t] == '0) begin
          list_head_q[t] <= slots_det_start_slot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slots_det_start_valid && list_count_q[slots_det_start_tenant] != '0) begin
      next_q[list_tail_q[slots_det_start_tenant]] <= slots_det_start_slot;
    end
  end

  // TRACE SPACE
  // The oldest position is the head's read position, or its limit once it has popped or been
  // cancelled, so a cancelled head skips its entries as they are written.
  logic [NUM_TENANTS-1:0][PosWidth-1:0] oldest_pos;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (ring_count_q[t] == '0) begin
        oldest_pos[t] = retired_pos_q[t];
      end else if (cx_popped_q[head_ctx[t]] || cx_cancel_q[head_ctx[t]]) begin
        oldest_pos[t] = cx_limit_q[head_ctx[t]];
      end else begin
        oldest_pos[t] = cx_pos_q[head_ctx[t]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_sp_trace_full <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        mg_sp_trace_full[t] <= (trace_det_wpos[t] - oldest_pos[t]) >=
            PosWidth'(MG_TRACE_DEPTH - FullMargin);
      end
    end
  end

endmodule
