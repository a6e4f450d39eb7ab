// Rank slot table, timeouts, fences and chunk read sequencing for one rank of a channel.
module cnmp_host_cp_slots
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [DEST_W-1:0] port_source,

    // CONFIGURATION
    input host_table_t [NUM_TABLES-1:0] regs_tables,

    // TIMEOUT TICKS
    input logic                  timer_enable,
    input logic                  timer_tick,
    input logic [CP_TIMER_W-1:0] timer_limit,

    // PACKER AND SEND
    input logic                    pack_open_valid,
    input logic      [RSLOT_W-1:0] pack_open_slot,
    input slot_tag_t               pack_open_tag,
    input logic                    send_last_valid,
    input logic      [RSLOT_W-1:0] send_last_slot,

    // ABORT FROM THE MERGE
    input logic       abort_apply_valid,
    input abort_tag_t abort_apply_tag,

    // LINK AND TEARDOWN
    input logic                link_restart,        // every held slot is fenced
    input logic                link_done,           // clean status taken, fenced slots are free
    input logic                tenant_fence_valid,  // abort tenant sent
    input logic [TENANT_W-1:0] tenant_fence_tenant,

    // STATUS
    input logic                                    status_issue,
    input logic                                    status_valid,
    input logic [RANK_SLOTS-1:0]                   status_complete,
    input logic [RANK_SLOTS-1:0]                   status_free,
    input logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] status_terms,

    // DETERMINISTIC TERMS
    output logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] slots_terms,
    input  logic                                    term_grant_valid,
    input  logic [   RSLOT_W-1:0]                   term_grant_slot,

    // CHUNK RESPONSES
    input  logic               rsp_valid,
    input  logic               rsp_empty,
    input  logic [RSLOT_W-1:0] rsp_slot,
    input  logic [CHUNK_W-1:0] rsp_chunk,
    input  logic               rsp_error,
    output logic               slots_rsp_keep,

    // CHUNK READS
    output logic               slots_rd_valid,
    output logic [RSLOT_W-1:0] slots_rd_slot,
    output logic [CHUNK_W-1:0] slots_rd_chunk,
    input  logic               slots_rd_take,

    // ABORT SLOT PACKETS
    output logic                slots_abort_valid,
    output logic [ RSLOT_W-1:0] slots_abort_slot,
    output logic [TENANT_W-1:0] slots_abort_tenant,
    input  logic                slots_abort_take,

    // SLOT FREE REPORTS
    output logic                slots_free_valid,
    output logic [ RSLOT_W-1:0] slots_free_slot,
    output logic [TENANT_W-1:0] slots_free_tenant,
    input  logic                slots_free_take,

    // TIMEOUT REPORTS
    output logic               slots_timeout_valid,
    output host_abort_report_t slots_timeout,
    input  logic               slots_timeout_take,

    // STATE
    output slot_state_e [ RANK_SLOTS-1:0] slots_state_q,
    output logic                          slots_busy,
    output logic                          slots_link_hold,
    output logic        [NUM_TENANTS-1:0] slots_tenant_open
);


  typedef logic [RANK_SLOTS-1:0] slot_mask_t;

  // SLOT TABLE
  slot_tag_t [RANK_SLOTS-1:0] tag_q;
  logic [RANK_SLOTS-1:0][CHUNK_W-1:0] last_chunk_q;
  logic [RANK_SLOTS-1:0][CP_TIMER_W-1:0] timer_count_q;
  slot_mask_t armed_q;  // a status was issued after the event
  slot_mask_t abort_req_q;  // aborted while its packets go out
  slot_mask_t fence_send_q;  // abort slot packet due
  slot_mask_t timer_on_q;
  slot_mask_t timeout_pend_q;
  slot_mask_t free_pend_q;
  slot_mask_t drain_q;  // fenced while complete, read out instead
  slot_mask_t drain_pend_q;  // drain read due
  slot_mask_t flagged_q;  // a flagged chunk came back
  slot_mask_t link_report_q;  // bag lost to a link start

  // STATE MASKS
  slot_mask_t is_free;
  slot_mask_t is_open;
  slot_mask_t is_ended;
  slot_mask_t is_ready;
  slot_mask_t is_reading;
  slot_mask_t is_fenced;
  slot_mask_t is_det;
  slot_mask_t det_live;
  slot_mask_t tenant_hit;
  slot_mask_t abort_hit;

  // TERMS
  // Terms granted but not yet popped are owed, and pops issued after the status read in
  // flight are recent. Both still count in that status, so they are taken off its figure.
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] avail_q;
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] owed_q;
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] recent_q;
  logic pop_issue;
  logic grant_live;
  logic [TERM_COUNT_W-1:0] grant_avail;
  logic [TERM_COUNT_W-1:0] grant_owed;
  logic [TERM_COUNT_W-1:0] pop_owed;
  logic [TERM_COUNT_W-1:0] pop_recent;

  // READ SEQUENCER
  logic cur_valid_q;
  logic cur_det_q;  // reading one deterministic term
  logic [RSLOT_W-1:0] cur_slot_q;
  logic [CHUNK_W-1:0] cur_chunk_q;
  logic [CHUNK_W-1:0] cur_last_q;
  logic cur_live;
  logic cur_done;
  logic cur_load;
  slot_mask_t term_mask;
  slot_mask_t pick_mask;
  logic [RSLOT_W-1:0] pick_slot;
  logic pick_valid;
  logic [RSLOT_W-1:0] drain_idx;
  logic drain_valid;
  // verilator lint_off UNUSEDSIGNAL
  // dim is a multiple of 16, so its low bits never count a chunk.
  logic [DIM_W-1:0] open_dim;
  // verilator lint_on UNUSEDSIGNAL
  logic [CHUNK_W:0] open_chunks;
  logic [CHUNK_W-1:0] open_last;

  // REPORT PICKS
  logic [RSLOT_W-1:0] fence_idx;
  logic [RSLOT_W-1:0] free_idx;
  logic [RSLOT_W-1:0] timeout_idx;
  slot_mask_t report_mask;

  // EVENTS, one bit per slot
  slot_mask_t open_hit;
  slot_mask_t last_hit;
  slot_mask_t grant_hit;
  slot_mask_t pop_hit;
  slot_mask_t pick_hit;
  slot_mask_t rsp_hit;
  slot_mask_t fence_take_hit;
  slot_mask_t drain_take_hit;
  slot_mask_t free_take_hit;
  slot_mask_t timeout_take_hit;
  logic rsp_fence;
  logic rsp_live;
  logic rsp_last;
  logic drain_back;
  logic last_back;
  logic rsp_flagged;
  logic back_free;
  slot_mask_t flagged;
  slot_mask_t held_back;

  // STATE MASKS
  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      is_free[s] = slots_state_q[s] == SLOT_FREE;
      is_open[s] = slots_state_q[s] == SLOT_OPEN;
      is_ended[s] = slots_state_q[s] == SLOT_ENDED;
      is_ready[s] = slots_state_q[s] == SLOT_READY;
      is_reading[s] = slots_state_q[s] == SLOT_READING;
      is_fenced[s] = slots_state_q[s] == SLOT_FENCED;
      is_det[s] = tag_q[s].det;
      tenant_hit[s] = tag_q[s].tenant == tenant_fence_tenant;
      abort_hit[s] = abort_tag_t'({tag_q[s].tenant, tag_q[s].merge_slot, tag_q[s].gen})
          == abort_apply_tag;
    end
  end

  assign det_live = is_det & (is_open | is_ended) & ~abort_req_q;

  // ABORT MATCH
  // A slot that is free, fenced or already waiting to abort takes no abort.
  slot_mask_t abort_now;
  assign abort_now = {RANK_SLOTS{abort_apply_valid}} & abort_hit & ~is_free & ~is_fenced
      & ~abort_req_q;

  // EVENT DECODE
  assign open_hit = {RANK_SLOTS{pack_open_valid}} & (slot_mask_t'(1) << pack_open_slot);
  assign last_hit = {RANK_SLOTS{send_last_valid}} & (slot_mask_t'(1) << send_last_slot);
  assign grant_live = term_grant_valid && det_live[term_grant_slot];
  assign grant_hit = {RANK_SLOTS{grant_live}} & (slot_mask_t'(1) << term_grant_slot);
  assign pop_hit = {RANK_SLOTS{pop_issue}} & (slot_mask_t'(1) << cur_slot_q);
  assign pick_hit = {RANK_SLOTS{cur_load && pick_valid}} & (slot_mask_t'(1) << pick_slot);
  assign rsp_hit = {RANK_SLOTS{rsp_valid}} & (slot_mask_t'(1) << rsp_slot);
  assign fence_take_hit = {RANK_SLOTS{slots_abort_take}} & (slot_mask_t'(1) << fence_idx);
  assign drain_take_hit = {RANK_SLOTS{slots_rd_take && drain_valid}}
      & (slot_mask_t'(1) << drain_idx);
  assign free_take_hit = {RANK_SLOTS{slots_free_take}} & (slot_mask_t'(1) << free_idx);
  assign timeout_take_hit = {RANK_SLOTS{slots_timeout_take}} & (slot_mask_t'(1) << timeout_idx);

  // CHUNK RESPONSE
  assign rsp_fence = tenant_fence_valid && tenant_hit[rsp_slot];
  assign rsp_live = rsp_valid && (is_reading[rsp_slot] || det_live[rsp_slot])
      && !abort_now[rsp_slot] && !link_restart && !rsp_fence;
  assign slots_rsp_keep = rsp_live && !rsp_empty;
  assign rsp_last = rsp_chunk == last_chunk_q[rsp_slot];

  // A drain read back, or one that found the slot already freed by an earlier last chunk
  assign drain_back = rsp_valid && is_fenced[rsp_slot] && drain_q[rsp_slot]
      && !drain_pend_q[rsp_slot] && (rsp_empty || rsp_last) && !link_restart && !rsp_fence;
  assign last_back = rsp_live && !rsp_empty && rsp_last && !is_det[rsp_slot];

  // A flagged chunk does not show whether the rank let the slot go, because a slot whose table
  // is not valid at the rank is never freed by a read. A slot that has returned one, even a
  // response that was dropped, is fenced and given back through abort slot, and a status
  // shows when the rank has freed it.
  assign rsp_flagged = !rsp_empty && rsp_error;
  assign flagged = flagged_q | (rsp_hit & {RANK_SLOTS{rsp_flagged}});
  assign back_free = (drain_back || last_back) && !flagged[rsp_slot];

  // READ SEQUENCER
  // A drain read of the last chunk goes ahead of the sequence, and the sequence holds meanwhile.
  assign cur_live = cur_valid_q && (cur_det_q ? det_live[cur_slot_q] : is_reading[cur_slot_q]);
  assign slots_rd_valid = drain_valid || cur_live;
  assign slots_rd_slot = drain_valid ? drain_idx : cur_slot_q;
  assign slots_rd_chunk = drain_valid ? last_chunk_q[drain_idx] : cur_chunk_q;
  assign cur_done = slots_rd_take && !drain_valid && cur_chunk_q == cur_last_q;
  assign cur_load = !cur_live || cur_done;
  assign pop_issue = cur_done && cur_det_q;

  // The slot being read waits a cycle before its next term, so its owed count is current.
  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      term_mask[s] = det_live[s] && owed_q[s] != '0;
    end
    if (cur_valid_q) begin
      term_mask[cur_slot_q] = 1'b0;
    end
  end

  assign pick_mask = is_ready | term_mask;

  cnmp_prio_enc #(
      .N(RANK_SLOTS)
  ) u_ready_pick (
      .in_req   (pick_mask),
      .out_idx  (pick_slot),
      .out_valid(pick_valid)
  );

  cnmp_prio_enc #(
      .N(RANK_SLOTS)
  ) u_drain_pick (
      .in_req   (drain_pend_q),
      .out_idx  (drain_idx),
      .out_valid(drain_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (cur_load) begin
      cur_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cur_load && pick_valid) begin
      cur_slot_q  <= pick_slot;
      cur_det_q   <= term_mask[pick_slot];
      cur_chunk_q <= '0;
      cur_last_q  <= last_chunk_q[pick_slot];
    end else if (slots_rd_take && !drain_valid) begin
      cur_chunk_q <= cur_chunk_q + 1'b1;
    end
  end

  // The chunk count is taken when the bag opens, because a table may change only while idle.
  assign open_dim = regs_tables[pack_open_tag.table_id].dim;
  assign open_chunks = open_dim[DIM_W-1:4];
  assign open_last = (open_chunks == '0) ? '0 : CHUNK_W'(open_chunks - 1'b1);

  // SLOT EVENTS
  // The events of a slot are taken in this order of priority: link restart, link done,
  // tenant fence, bag open, last packet sent, abort, status.
  slot_mask_t ev_link;
  slot_mask_t ev_done;
  slot_mask_t ev_fence;
  slot_mask_t ev_open;
  slot_mask_t ev_last;
  slot_mask_t ev_abort;
  slot_mask_t ev_status;
  slot_mask_t below_fence;
  slot_mask_t last_fence;
  slot_mask_t last_end;
  slot_mask_t abort_open;
  slot_mask_t abort_done;
  slot_mask_t abort_drain;
  slot_mask_t abort_fence;
  slot_mask_t status_fence_free;
  slot_mask_t flag_hold;
  slot_mask_t status_let_go;
  slot_mask_t status_flag_fence;
  slot_mask_t status_ready;
  slot_mask_t status_det_free;
  slot_mask_t chain_clear;
  slot_mask_t arm_set;
  slot_mask_t expire;
  slot_mask_t det_hold;
  slot_mask_t go_free;
  slot_mask_t go_fenced;
  slot_mask_t dead;
  slot_state_e [RANK_SLOTS-1:0] state_d;

  assign ev_link = {RANK_SLOTS{link_restart}};
  assign ev_done = {RANK_SLOTS{!link_restart && link_done}};
  assign below_fence = {RANK_SLOTS{!link_restart && !link_done}};
  assign ev_fence = below_fence & {RANK_SLOTS{tenant_fence_valid}} & tenant_hit & ~is_free;
  assign ev_open = below_fence & ~ev_fence & open_hit;
  assign ev_last = below_fence & ~ev_fence & ~open_hit & last_hit & is_open;
  assign ev_abort = below_fence & ~ev_fence & ~open_hit & ~ev_last & abort_now;
  assign ev_status = below_fence & ~ev_fence & ~open_hit & ~ev_last & ~abort_now
      & {RANK_SLOTS{status_valid}};

  // The abort slot packet follows the bag's last packet, so the rank sees the slot open. A
  // complete slot is read out instead, since reading its last chunk frees it, unless it has
  // returned a flagged chunk.
  assign last_fence = ev_last & (abort_req_q | abort_now);
  assign last_end = ev_last & ~(abort_req_q | abort_now);
  assign abort_open = ev_abort & is_open;
  assign abort_done = ev_abort & ~is_open;
  assign abort_drain = abort_done & ~is_ended & ~flagged;
  assign abort_fence = abort_done & (is_ended | flagged);
  assign status_ready = ev_status & is_ended & ~is_det & status_complete;

  // A slot that has returned a flagged chunk is freed only by a status after its abort slot.
  // A slot being read out, or a deterministic slot whose last term is popped, can show free
  // before then, because its reads let it go at the rank, so it is fenced and aborted instead.
  // A status never arrives with a chunk, so the registered flag is enough here.
  assign flag_hold = flagged_q & ((is_fenced & drain_q) | (is_ended & is_det));
  assign status_let_go = ev_status & armed_q & status_free & (is_fenced | (is_ended & is_det));
  assign status_flag_fence = status_let_go & flag_hold;
  assign status_fence_free = status_let_go & is_fenced & ~flag_hold;
  assign status_det_free = status_let_go & is_ended & is_det & ~flag_hold;

  assign held_back = rsp_hit & {RANK_SLOTS{(drain_back || last_back) && flagged[rsp_slot]}}
      & ~status_fence_free;
  assign go_free = (ev_done & is_fenced) | status_fence_free | status_det_free
      | (rsp_hit & {RANK_SLOTS{back_free}});
  assign go_fenced = (ev_link & ~is_free) | ev_fence | last_fence | abort_done | held_back
      | status_flag_fence;

  // A report for a slot that has been fenced or freed is stale, and so are its terms.
  assign dead = go_free | go_fenced | ((is_free | is_fenced) & ~ev_open);

  // Bag-level flags that a link restart, a tenant fence and a new bag all clear
  assign chain_clear = ev_link | ev_fence | ev_open;

  // The merge takes a bag's terms in index order over every rank, so a deterministic slot
  // can wait long with terms ready. Its timer runs only while it has none to offer.
  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      det_hold[s] = det_live[s] && (avail_q[s] != '0 || owed_q[s] != '0);
      expire[s]   = timer_on_q[s] && timer_enable && timer_tick && timer_count_q[s] >= timer_limit;
    end
  end

  assign arm_set = {RANK_SLOTS{status_issue}} & (is_ended | (is_fenced & ~fence_send_q));

  // SLOT STATE
  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      state_d[s] = slots_state_q[s];
      if (go_free[s]) begin
        state_d[s] = SLOT_FREE;
      end else if (go_fenced[s]) begin
        state_d[s] = SLOT_FENCED;
      end else if (ev_open[s]) begin
        state_d[s] = SLOT_OPEN;
      end else if (last_end[s]) begin
        state_d[s] = SLOT_ENDED;
      end else if (status_ready[s]) begin
        state_d[s] = SLOT_READY;
      end else if (pick_hit[s] && is_ready[s]) begin
        state_d[s] = SLOT_READING;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_state_q <= {RANK_SLOTS{SLOT_FREE}};
      armed_q <= '0;
      abort_req_q <= '0;
      fence_send_q <= '0;
      timer_on_q <= '0;
      timeout_pend_q <= '0;
      free_pend_q <= '0;
      drain_q <= '0;
      drain_pend_q <= '0;
      flagged_q <= '0;
      link_report_q <= '0;
    end else begin
      slots_state_q <= state_d;
      armed_q <= (armed_q | arm_set)
          & ~(chain_clear | ev_last | abort_done | held_back | status_flag_fence);
      abort_req_q <= (abort_req_q | abort_open) & ~(chain_clear | last_fence);
      fence_send_q <= ((fence_send_q & ~chain_clear) | last_fence | abort_fence | held_back
          | status_flag_fence) & ~fence_take_hit;
      timer_on_q <= ((timer_on_q & ~expire) | (last_end & {RANK_SLOTS{timer_enable}}))
          & ~(chain_clear | abort_done | status_det_free | status_flag_fence
          | (rsp_hit & {RANK_SLOTS{last_back}}));
      timeout_pend_q <= (timeout_pend_q | expire) & ~(ev_link | ev_open | abort_done
          | status_det_free | dead | (rsp_hit & {RANK_SLOTS{last_back}}) | timeout_take_hit);
      free_pend_q <= ((free_pend_q & ~ev_link) | status_fence_free | status_det_free
          | (rsp_hit & {RANK_SLOTS{back_free}})) & ~free_take_hit;
      drain_q <= (drain_q | abort_drain) & ~(chain_clear | status_fence_free | status_flag_fence
          | (rsp_hit & {RANK_SLOTS{drain_back}}));
      drain_pend_q <= (drain_pend_q | abort_drain)
          & ~(chain_clear | status_fence_free | status_flag_fence | drain_take_hit);
      flagged_q <= flagged & ~chain_clear;
      link_report_q <= (link_report_q | (ev_link & ~is_free & ~is_fenced & ~abort_req_q))
          & ~timeout_take_hit;
    end
  end

  // TIMERS
  // A timer counts shared ticks from the bag's last packet and expires past the limit.
  always_ff @(posedge clk) begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      if (last_end[s] || det_hold[s]) begin
        timer_count_q[s] <= '0;
      end else if (timer_on_q[s] && timer_tick && timer_count_q[s] != '1) begin
        timer_count_q[s] <= timer_count_q[s] + 1'b1;
      end
    end
  end

  // TERM COUNTS
  // A grant and a pop touch one slot each, so their new counts are formed once.
  assign grant_avail = avail_q[term_grant_slot] - 1'b1;
  assign grant_owed = owed_q[term_grant_slot] + 1'b1 - TERM_COUNT_W'(pop_hit[term_grant_slot]);
  assign pop_owed = owed_q[cur_slot_q] - 1'b1 + TERM_COUNT_W'(grant_hit[cur_slot_q]);
  assign pop_recent = (status_issue ? '0 : recent_q[cur_slot_q]) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q  <= '0;
      owed_q   <= '0;
      recent_q <= '0;
    end else begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        logic [TERM_COUNT_W+1:0] held;
        held = (TERM_COUNT_W + 2)'(owed_q[s]) + (TERM_COUNT_W + 2)'(recent_q[s])
            + (TERM_COUNT_W + 2)'(grant_hit[s]);

        if (ev_open[s] || dead[s]) begin
          avail_q[s] <= '0;
        end else if (status_valid && det_live[s]) begin
          avail_q[s] <= ((TERM_COUNT_W + 2)'(status_terms[s]) > held) ?
              TERM_COUNT_W'((TERM_COUNT_W + 2)'(status_terms[s]) - held) : '0;
        end else if (grant_hit[s]) begin
          avail_q[s] <= grant_avail;
        end

        if (ev_open[s] || dead[s]) begin
          owed_q[s] <= '0;
        end else if (grant_hit[s]) begin
          owed_q[s] <= grant_owed;
        end else if (pop_hit[s]) begin
          owed_q[s] <= pop_owed;
        end

        if (ev_open[s]) begin
          recent_q[s] <= '0;
        end else if (pop_hit[s]) begin
          recent_q[s] <= pop_recent;
        end else if (status_issue) begin
          recent_q[s] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      slots_terms[s] = det_live[s] ? avail_q[s] : '0;
    end
  end

  // TAGS
  always_ff @(posedge clk) begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      if (ev_open[s]) begin
        tag_q[s] <= pack_open_tag;
        last_chunk_q[s] <= open_last;
      end
    end
  end

  // ABORT SLOT PACKETS
  cnmp_prio_enc #(
      .N(RANK_SLOTS)
  ) u_fence_pick (
      .in_req   (fence_send_q),
      .out_idx  (fence_idx),
      .out_valid(slots_abort_valid)
  );

  assign slots_abort_slot   = fence_idx;
  assign slots_abort_tenant = tag_q[fence_idx].tenant;

  // SLOT FREE REPORTS
  cnmp_prio_enc #(
      .N(RANK_SLOTS)
  ) u_free_pick (
      .in_req   (free_pend_q),
      .out_idx  (free_idx),
      .out_valid(slots_free_valid)
  );

  assign slots_free_slot = free_idx;
  assign slots_free_tenant = tag_q[free_idx].tenant;

  // TIMEOUT AND LINK REPORTS
  assign report_mask = timeout_pend_q | link_report_q;
  assign slots_link_hold = |link_report_q;

  cnmp_prio_enc #(
      .N(RANK_SLOTS)
  ) u_timeout_pick (
      .in_req   (report_mask),
      .out_idx  (timeout_idx),
      .out_valid(slots_timeout_valid)
  );

  assign slots_timeout = '{
          tenant: tag_q[timeout_idx].tenant,
          merge_slot: tag_q[timeout_idx].merge_slot,
          gen: tag_q[timeout_idx].gen,
          source: port_source,
          cause: link_report_q[timeout_idx] ? CAUSE_LINK : CAUSE_TIMEOUT
      };

  // WORK
  // Registered, because the poll decision that it feeds goes on into the request select and
  // the read places in the same cycle. A poll then starts or stops one cycle late.
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !(&is_free);
    end
  end

  assign slots_busy = busy_q;

  always_comb begin
    slots_tenant_open = '0;
    for (int s = 0; s < RANK_SLOTS; s++) begin
      if (is_open[s]) begin
        slots_tenant_open[tag_q[s].tenant] = 1'b1;
      end
    end
  end

endmodule
