// Rank slot table, timeouts, fences and chunk read sequencing for one rank of a channel.
module cnmp_host_cp_slots
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
#(
    parameter int CHANNEL = 0,
    parameter int RANK = 0
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic        [          31:0] regs_timeout,
    input host_table_t [NUM_TABLES-1:0] regs_tables,
    input logic        [          31:0] now,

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

  localparam logic [DEST_W-1:0] Source = DEST_W'(2 * CHANNEL + RANK);

  // SLOT TABLE
  slot_tag_t [RANK_SLOTS-1:0] tag_q;
  logic [RANK_SLOTS-1:0] armed_q;  // a status was issued after the event
  logic [RANK_SLOTS-1:0] abort_req_q;  // aborted while its packets go out
  logic [RANK_SLOTS-1:0] fence_send_q;  // abort slot packet due
  logic [RANK_SLOTS-1:0] timer_on_q;
  logic [RANK_SLOTS-1:0][31:0] deadline_q;
  logic [RANK_SLOTS-1:0] timeout_pend_q;
  logic [RANK_SLOTS-1:0] free_pend_q;
  logic [RANK_SLOTS-1:0][CHUNK_W-1:0] last_chunk_q;
  logic [RANK_SLOTS-1:0] drain_q;  // fenced while complete, read out instead
  logic [RANK_SLOTS-1:0] drain_pend_q;  // drain read due
  logic [RANK_SLOTS-1:0] link_report_q;  // bag lost to a link start
  logic [RANK_SLOTS-1:0] abort_hit;
  logic [RANK_SLOTS-1:0] ready_mask;
  logic [RANK_SLOTS-1:0] term_mask;
  logic [RANK_SLOTS-1:0] pick_mask;
  logic [RANK_SLOTS-1:0] report_mask;
  logic [31:0] deadline_value;

  // TERMS
  // Terms granted but not yet popped are owed, and pops issued after the status read in
  // flight are recent. Both still count in that status, so they are taken off its figure.
  logic [RANK_SLOTS-1:0] det_live;
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] avail_q;
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] owed_q;
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] recent_q;
  logic pop_issue;

  // READ SEQUENCER
  logic cur_valid_q;
  logic cur_det_q;  // reading one deterministic term
  logic [RSLOT_W-1:0] cur_slot_q;
  logic [CHUNK_W-1:0] cur_chunk_q;
  logic [CHUNK_W-1:0] cur_last_q;
  logic cur_live;
  logic cur_done;
  logic cur_load;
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

  logic rsp_live;

  // ABORT MATCH
  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      abort_hit[s] = abort_apply_valid && slots_state_q[s] != SLOT_FREE
          && slots_state_q[s] != SLOT_FENCED && !abort_req_q[s]
          && tag_q[s].tenant == abort_apply_tag.tenant
          && tag_q[s].merge_slot == abort_apply_tag.merge_slot
          && tag_q[s].gen == abort_apply_tag.gen;
    end
  end

  // DETERMINISTIC SLOTS
  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      det_live[s] = tag_q[s].det
          && (slots_state_q[s] == SLOT_OPEN || slots_state_q[s] == SLOT_ENDED) && !abort_req_q[s];
      slots_terms[s] = det_live[s] ? avail_q[s] : '0;
    end
  end

  // CHUNK RESPONSE
  assign rsp_live = rsp_valid && (slots_state_q[rsp_slot] == SLOT_READING || det_live[rsp_slot])
      && !abort_hit[rsp_slot] && !link_restart && !tenant_fence_valid;
  assign slots_rsp_keep = rsp_live && !rsp_empty;

  // READ SEQUENCER
  // A drain read of the last chunk goes ahead of the sequence, and the sequence holds meanwhile.
  assign cur_live = cur_valid_q
      && (cur_det_q ? det_live[cur_slot_q] : slots_state_q[cur_slot_q] == SLOT_READING);
  assign slots_rd_valid = drain_valid || cur_live;
  assign slots_rd_slot = drain_valid ? drain_idx : cur_slot_q;
  assign slots_rd_chunk = drain_valid ? last_chunk_q[drain_idx] : cur_chunk_q;
  assign cur_done = slots_rd_take && !drain_valid && cur_chunk_q == cur_last_q;
  assign cur_load = !cur_live || cur_done;
  assign pop_issue = cur_done && cur_det_q;

  // The slot being read waits a cycle before its next term, so its owed count is current.
  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      ready_mask[s] = slots_state_q[s] == SLOT_READY;
      term_mask[s]  = det_live[s] && owed_q[s] != '0 && !(cur_valid_q && cur_slot_q == RSLOT_W'(s));
    end
  end

  assign pick_mask = ready_mask | term_mask;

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

  // SLOT NEXT STATE
  assign deadline_value = now + regs_timeout;

  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_slot
    slot_state_e state_d;
    slot_tag_t tag_d;
    logic armed_d;
    logic abort_req_d;
    logic fence_send_d;
    logic timer_on_d;
    logic timeout_pend_d;
    logic free_pend_d;
    logic drain_d;
    logic drain_pend_d;
    logic link_report_d;
    logic [TERM_COUNT_W-1:0] avail_d;
    logic [TERM_COUNT_W-1:0] owed_d;
    logic [TERM_COUNT_W-1:0] recent_d;
    logic deadline_load;
    logic grant_here;
    logic pop_here;
    logic [TERM_COUNT_W+1:0] held;

    assign grant_here = term_grant_valid && term_grant_slot == RSLOT_W'(s) && det_live[s];
    assign pop_here = pop_issue && cur_slot_q == RSLOT_W'(s);
    assign held = (TERM_COUNT_W + 2)'(owed_q[s]) + (TERM_COUNT_W + 2)'(recent_q[s])
        + (TERM_COUNT_W + 2)'(grant_here);

    always_comb begin
      state_d = slots_state_q[s];
      tag_d = tag_q[s];
      armed_d = armed_q[s];
      abort_req_d = abort_req_q[s];
      fence_send_d = fence_send_q[s];
      timer_on_d = timer_on_q[s];
      timeout_pend_d = timeout_pend_q[s];
      free_pend_d = free_pend_q[s];
      drain_d = drain_q[s];
      drain_pend_d = drain_pend_q[s];
      link_report_d = link_report_q[s];
      avail_d = avail_q[s];
      owed_d = owed_q[s];
      recent_d = recent_q[s];
      deadline_load = 1'b0;

      // Term counts
      if (status_issue) begin
        recent_d = '0;
      end
      if (pop_here) begin
        owed_d = owed_d - 1'b1;
        recent_d = recent_d + 1'b1;
      end

      // The merge takes a bag's terms in index order over every rank, so a deterministic slot
      // can wait long with terms ready. Its timer runs only while it has none to offer.
      if (det_live[s] && timer_on_q[s] && (avail_q[s] != '0 || owed_q[s] != '0)) begin
        deadline_load = 1'b1;
      end
      if (grant_here) begin
        owed_d  = owed_d + 1'b1;
        avail_d = avail_q[s] - 1'b1;
      end
      if (status_valid && det_live[s]) begin
        avail_d = ((TERM_COUNT_W + 2)'(status_terms[s]) > held) ?
            TERM_COUNT_W'((TERM_COUNT_W + 2)'(status_terms[s]) - held) : '0;
      end

      // Status arming
      if (status_issue && (slots_state_q[s] == SLOT_ENDED
          || (slots_state_q[s] == SLOT_FENCED && !fence_send_q[s]))) begin
        armed_d = 1'b1;
      end

      // Timer expiry
      if (timer_on_q[s] && deadline_q[s] == now) begin
        timer_on_d = 1'b0;
        timeout_pend_d = 1'b1;
      end

      if (link_restart) begin
        // A bag that the merge has not aborted yet is reported, and the slot is freed at
        // the rank by reset rank, so no free report follows.
        if (slots_state_q[s] != SLOT_FREE) begin
          state_d = SLOT_FENCED;
        end
        if (slots_state_q[s] != SLOT_FREE && slots_state_q[s] != SLOT_FENCED
            && !abort_req_q[s]) begin
          link_report_d = 1'b1;
        end
        free_pend_d = 1'b0;
        drain_d = 1'b0;
        drain_pend_d = 1'b0;
        armed_d = 1'b0;
        abort_req_d = 1'b0;
        fence_send_d = 1'b0;
        timer_on_d = 1'b0;
        timeout_pend_d = 1'b0;
      end else if (link_done) begin
        if (slots_state_q[s] == SLOT_FENCED) begin
          state_d = SLOT_FREE;
        end
      end else if (tenant_fence_valid && tag_q[s].tenant == tenant_fence_tenant
          && slots_state_q[s] != SLOT_FREE) begin
        state_d = SLOT_FENCED;
        drain_d = 1'b0;
        drain_pend_d = 1'b0;
        armed_d = 1'b0;
        abort_req_d = 1'b0;
        fence_send_d = 1'b0;
        timer_on_d = 1'b0;
      end else if (pack_open_valid && pack_open_slot == RSLOT_W'(s)) begin
        state_d = SLOT_OPEN;
        tag_d = pack_open_tag;
        drain_d = 1'b0;
        drain_pend_d = 1'b0;
        armed_d = 1'b0;
        abort_req_d = 1'b0;
        fence_send_d = 1'b0;
        timer_on_d = 1'b0;
        timeout_pend_d = 1'b0;
        avail_d = '0;
        owed_d = '0;
        recent_d = '0;
      end else if (send_last_valid && send_last_slot == RSLOT_W'(s)
          && slots_state_q[s] == SLOT_OPEN) begin
        armed_d = 1'b0;
        if (abort_req_q[s] || abort_hit[s]) begin
          // The abort slot packet follows the bag's last packet, so the rank sees the slot open.
          state_d = SLOT_FENCED;
          fence_send_d = 1'b1;
          abort_req_d = 1'b0;
        end else begin
          state_d = SLOT_ENDED;
          timer_on_d = regs_timeout != '0;
          deadline_load = 1'b1;
        end
      end else if (abort_hit[s]) begin
        if (slots_state_q[s] == SLOT_OPEN) begin
          abort_req_d = 1'b1;
        end else begin
          // A complete slot is read out, since reading its last chunk frees it without an
          // abort slot packet.
          state_d = SLOT_FENCED;
          fence_send_d = slots_state_q[s] == SLOT_ENDED;
          drain_d = slots_state_q[s] != SLOT_ENDED;
          drain_pend_d = slots_state_q[s] != SLOT_ENDED;
          armed_d = 1'b0;
          timer_on_d = 1'b0;
          timeout_pend_d = 1'b0;
        end
      end else if (status_valid) begin
        if (slots_state_q[s] == SLOT_FENCED && armed_q[s] && status_free[s]) begin
          state_d = SLOT_FREE;
          free_pend_d = 1'b1;
          drain_d = 1'b0;
          drain_pend_d = 1'b0;
        end else if (slots_state_q[s] == SLOT_ENDED && !tag_q[s].det && status_complete[s]) begin
          state_d = SLOT_READY;
        end else if (slots_state_q[s] == SLOT_ENDED && tag_q[s].det && armed_q[s]
            && status_free[s]) begin
          state_d = SLOT_FREE;
          free_pend_d = 1'b1;
          timer_on_d = 1'b0;
          timeout_pend_d = 1'b0;
        end
      end

      // Sequencer pick
      if (cur_load && pick_valid && pick_slot == RSLOT_W'(s) && state_d == SLOT_READY) begin
        state_d = SLOT_READING;
      end

      // Drain read back, or found the slot already freed by an earlier last chunk
      if (rsp_valid && rsp_slot == RSLOT_W'(s) && slots_state_q[s] == SLOT_FENCED && drain_q[s]
          && !drain_pend_q[s] && (rsp_empty || rsp_chunk == last_chunk_q[s])
          && !link_restart && !tenant_fence_valid) begin
        state_d = SLOT_FREE;
        free_pend_d = 1'b1;
        drain_d = 1'b0;
      end

      // Last chunk read back
      if (rsp_live && !rsp_empty && rsp_slot == RSLOT_W'(s) && rsp_chunk == last_chunk_q[s]
          && !tag_q[s].det) begin
        state_d = SLOT_FREE;
        free_pend_d = 1'b1;
        timer_on_d = 1'b0;
        timeout_pend_d = 1'b0;
      end

      // A report for a slot that has been fenced or freed is stale, and so are its terms.
      if (state_d == SLOT_FENCED || state_d == SLOT_FREE) begin
        timeout_pend_d = 1'b0;
        avail_d = '0;
        owed_d = '0;
      end

      // Report takes
      if (slots_abort_take && fence_idx == RSLOT_W'(s)) begin
        fence_send_d = 1'b0;
      end
      if (slots_rd_take && drain_valid && drain_idx == RSLOT_W'(s)) begin
        drain_pend_d = 1'b0;
      end
      if (slots_free_take && free_idx == RSLOT_W'(s)) begin
        free_pend_d = 1'b0;
      end
      if (slots_timeout_take && timeout_idx == RSLOT_W'(s)) begin
        timeout_pend_d = 1'b0;
        link_report_d  = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slots_state_q[s] <= SLOT_FREE;
        armed_q[s] <= 1'b0;
        abort_req_q[s] <= 1'b0;
        fence_send_q[s] <= 1'b0;
        timer_on_q[s] <= 1'b0;
        timeout_pend_q[s] <= 1'b0;
        free_pend_q[s] <= 1'b0;
        drain_q[s] <= 1'b0;
        drain_pend_q[s] <= 1'b0;
        link_report_q[s] <= 1'b0;
        avail_q[s] <= '0;
        owed_q[s] <= '0;
        recent_q[s] <= '0;
      end else begin
        slots_state_q[s] <= state_d;
        armed_q[s] <= armed_d;
        abort_req_q[s] <= abort_req_d;
        fence_send_q[s] <= fence_send_d;
        timer_on_q[s] <= timer_on_d;
        timeout_pend_q[s] <= timeout_pend_d;
        free_pend_q[s] <= free_pend_d;
        drain_q[s] <= drain_d;
        drain_pend_q[s] <= drain_pend_d;
        link_report_q[s] <= link_report_d;
        avail_q[s] <= avail_d;
        owed_q[s] <= owed_d;
        recent_q[s] <= recent_d;
      end
    end

    always_ff @(posedge clk) begin
      tag_q[s] <= tag_d;
      if (deadline_load) begin
        deadline_q[s] <= deadline_value;
      end
      if (pack_open_valid && pack_open_slot == RSLOT_W'(s)) begin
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
          source: Source,
          cause: link_report_q[timeout_idx] ? CAUSE_LINK : CAUSE_TIMEOUT
      };

  // WORK
  always_comb begin
    slots_busy = 1'b0;
    slots_tenant_open = '0;
    for (int s = 0; s < RANK_SLOTS; s++) begin
      slots_busy = slots_busy || slots_state_q[s] != SLOT_FREE;
      if (slots_state_q[s] == SLOT_OPEN) begin
        slots_tenant_open[tag_q[s].tenant] = 1'b1;
      end
    end
  end

endmodule
