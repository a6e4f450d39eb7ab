// Packet write side of the rank engine with per-tenant FIFOs in one shared RAM.
module cnmp_rank_mailbox
  import cnmp_pkg::*;
  import cnmp_rank_mbx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    input rank_table_t      [ NUM_TABLES-1:0] regs_tables,

    // PACKET PORT
    input logic                     ctl_rank_pkt_wr_valid,
    input pkt_hdr_t                 ctl_rank_pkt_wr_hdr,
    input logic     [PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload,

    // REGISTERS
    output logic                  mbx_regs_wr_valid,
    output logic                  mbx_regs_rd_valid,
    output logic [REG_ADDR_W-1:0] mbx_regs_addr,
    output logic [REG_DATA_W-1:0] mbx_regs_wdata,
    output logic                  mbx_regs_proto_err_valid,
    output logic [  TENANT_W-1:0] mbx_regs_proto_err_tenant,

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

    // SLOT TABLE
    input  slot_state_t [ RANK_SLOTS-1:0] slots_state,
    input  slot_state_t [ RANK_SLOTS-1:0] slots_next_state,
    input  logic        [NUM_TENANTS-1:0] slots_mbx_quota_ok,
    output logic                          mbx_slots_open_valid,
    output logic        [    RSLOT_W-1:0] mbx_slots_open_slot,
    output slot_state_t                   mbx_slots_open_state,
    output logic                          mbx_slots_abort_slot_valid,
    output logic                          mbx_slots_abort_tenant_valid,
    output logic                          mbx_slots_abort_all_valid,
    output logic        [    RSLOT_W-1:0] mbx_slots_abort_slot,
    output logic        [   TENANT_W-1:0] mbx_slots_abort_tenant,
    output logic        [NUM_TENANTS-1:0] mbx_slots_fifo_empty,

    // ROW STREAM
    output logic     mbx_ag_row_valid,
    output row_req_t mbx_ag_row,
    input  logic     ag_mbx_row_ready,

    // STATUS
    output logic [NUM_TENANTS-1:0][CREDIT_W-1:0] mbx_res_credits,
    output logic [NUM_TENANTS-1:0]               mbx_res_fifo_empty,
    output logic [    EPOCH_W-1:0]               mbx_res_epoch
);

  localparam int LimitWidth = MBX_DEPTH_W + 1;
  localparam int MaxRowBursts = 16;

  // INPUT REGISTER
  logic wr_valid_q;
  pkt_hdr_t wr_hdr_q;
  logic [PAYLOAD_W-1:0] wr_payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= ctl_rank_pkt_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_rank_pkt_wr_valid) begin
      wr_hdr_q <= ctl_rank_pkt_wr_hdr;
      wr_payload_q <= ctl_rank_pkt_wr_payload;
    end
  end

  // PACKET DECODE
  logic [TENANT_W-1:0] wr_tenant;
  logic [RSLOT_W-1:0] wr_slot;
  logic is_instr;
  logic is_reg_wr;
  logic is_reg_rd;
  logic is_abort_slot;
  logic is_abort_tenant;
  logic is_reset;
  logic link_up;  // a reset rank has set a nonzero link tag

  assign wr_tenant = wr_hdr_q.tenant;
  assign wr_slot = wr_hdr_q.rank_slot;
  assign is_instr = wr_valid_q && (wr_hdr_q.pkt_type == PKT_INSTR);
  assign is_reg_wr = wr_valid_q && (wr_hdr_q.pkt_type == PKT_REG_WR);
  assign is_reg_rd = wr_valid_q && (wr_hdr_q.pkt_type == PKT_REG_RD);
  assign is_abort_slot = wr_valid_q && (wr_hdr_q.pkt_type == PKT_ABORT_SLOT) && link_up;
  assign is_abort_tenant = wr_valid_q && (wr_hdr_q.pkt_type == PKT_ABORT_TENANT) && link_up;
  assign is_reset = wr_valid_q && (wr_hdr_q.pkt_type == PKT_RESET_RANK);

  // FIFO STATE
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] head_ptr_q;
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] tail_ptr_q;
  logic [NUM_TENANTS-1:0][MBX_DEPTH_W-1:0] count_q;
  mbx_entry_t [NUM_TENANTS-1:0] head_entry_q;
  mbx_entry_t [NUM_TENANTS-1:0] next_entry_q;  // entry after the head, once two are queued
  mbx_entry_t [NUM_TENANTS-1:0] third_entry_q;  // entry after that, once three are queued
  mbx_entry_t [NUM_TENANTS-1:0] head_entry_d;
  mbx_entry_t [NUM_TENANTS-1:0] next_entry_d;
  mbx_entry_t [NUM_TENANTS-1:0] third_entry_d;
  mbx_entry_t entry_q[MBX_ENTRIES];
  logic [NUM_TENANTS-1:0] empty_q;
  logic [NUM_TENANTS-1:0] count_one_q;
  logic [NUM_TENANTS-1:0] count_two_q;
  logic [NUM_TENANTS-1:0] count_three_q;
  logic [NUM_TENANTS-1:0] nonempty_q;  // copy for the scheduler flags only
  logic [NUM_TENANTS-1:0] several_q;  // two or more queued, for the scheduler flags only
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] base;
  logic [NUM_TENANTS-1:0][LimitWidth-1:0] limit;
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] head_next_ptr;
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] tail_next_ptr;
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] base_next_ptr;
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] fetch_ptr_q;  // three entries after the head
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] fetch_next_ptr;
  logic [NUM_TENANTS-1:0][MBX_IDX_W-1:0] base_fetch_ptr;  // three entries after the base

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_region
    logic [LimitWidth-1:0] head_step;
    logic [LimitWidth-1:0] tail_step;
    logic [LimitWidth-1:0] base_step;
    logic [LimitWidth-1:0] fetch_step;
    logic [LimitWidth-1:0] base_second_step;
    logic [ MBX_IDX_W-1:0] base_second_ptr;
    logic [LimitWidth-1:0] base_third_step;

    assign base[t] = regs_tenant_cfg[t].mbx_base;
    assign limit[t] = LimitWidth'(regs_tenant_cfg[t].mbx_base) +
        LimitWidth'(regs_tenant_cfg[t].mbx_depth);
    assign head_step = LimitWidth'(head_ptr_q[t]) + 1'b1;
    assign tail_step = LimitWidth'(tail_ptr_q[t]) + 1'b1;
    assign head_next_ptr[t] = (head_step == limit[t]) ? base[t] : head_step[MBX_IDX_W-1:0];
    assign tail_next_ptr[t] = (tail_step == limit[t]) ? base[t] : tail_step[MBX_IDX_W-1:0];
    assign base_step = LimitWidth'(base[t]) + 1'b1;
    assign base_next_ptr[t] = (base_step == limit[t]) ? base[t] : base_step[MBX_IDX_W-1:0];

    // The fetch pointer is kept in a flop beside the head, so the refill of the third copy
    // waits for one region step only. The three steps from the base feed only that flop.
    assign fetch_step = LimitWidth'(fetch_ptr_q[t]) + 1'b1;
    assign fetch_next_ptr[t] = (fetch_step == limit[t]) ? base[t] : fetch_step[MBX_IDX_W-1:0];
    assign base_second_step = LimitWidth'(base_next_ptr[t]) + 1'b1;
    assign base_second_ptr = (base_second_step == limit[t]) ? base[t] :
        base_second_step[MBX_IDX_W-1:0];
    assign base_third_step = LimitWidth'(base_second_ptr) + 1'b1;
    assign base_fetch_ptr[t] = (base_third_step == limit[t]) ? base[t] :
        base_third_step[MBX_IDX_W-1:0];
  end

  // ARRIVAL CHECKS
  logic wr_slot_active;
  logic wr_slot_aborted;
  logic [TENANT_W-1:0] wr_slot_tenant;
  logic [MBX_DEPTH_W-1:0] wr_count;
  logic [MBX_DEPTH_W-1:0] wr_depth;
  logic [COUNT_W-1:0] wr_max_entries;
  logic wr_form_ok;
  logic wr_open_for_tenant;
  logic wr_slot_ok;
  logic wr_room;
  logic wr_discard;
  logic wr_accept;
  logic wr_empty_det;
  logic wr_push;
  logic wr_empty_done;
  logic wr_drop;
  logic wr_proto_err;
  logic wr_open;
  logic wr_close;
  logic [ROW_BURSTS_W-1:0] wr_row_bursts;
  mbx_entry_t wr_entry;
  logic [MBX_IDX_W-1:0] wr_addr;
  logic [RANK_SLOTS-1:0] bag_closed_q;
  logic [RANK_SLOTS-1:0][MBX_DEPTH_W-1:0] slot_queued_q;
  logic [RANK_SLOTS-1:0] slot_queued;

  assign wr_slot_active = slots_state[wr_slot].active;
  assign wr_slot_aborted = slots_state[wr_slot].aborted;
  assign wr_slot_tenant = slots_state[wr_slot].tenant;
  assign wr_count = count_q[wr_tenant];
  assign wr_depth = regs_tenant_cfg[wr_tenant].mbx_depth;
  assign wr_max_entries = wr_hdr_q.weighted ? COUNT_W'(WEIGHTED_ENTRIES) : COUNT_W'(PLAIN_ENTRIES);
  assign wr_form_ok = (wr_hdr_q.count <= wr_max_entries) &&
      ((wr_hdr_q.count != '0) || wr_hdr_q.last);
  assign wr_open_for_tenant = wr_slot_active && (wr_slot_tenant == wr_tenant) &&
      !bag_closed_q[wr_slot];
  assign wr_slot_ok = wr_hdr_q.first ? (!wr_slot_active && slots_mbx_quota_ok[wr_tenant])
                                     : wr_open_for_tenant;
  assign wr_room = (wr_count < wr_depth);

  // Packets of an aborted bag are still counted into credits, and only its last closes it.
  assign wr_discard = is_instr && link_up && wr_form_ok && !wr_hdr_q.first &&
      wr_open_for_tenant && wr_slot_aborted;
  assign wr_accept = is_instr && link_up && wr_form_ok && wr_slot_ok && !wr_discard && wr_room;
  assign wr_drop = is_instr && !wr_accept;
  assign wr_proto_err = wr_drop && !wr_discard;

  // An empty deterministic bag has no term to deliver and is done at arrival, so it is
  // consumed here and never opens its slot. The host may reuse the slot as soon as the packet
  // is sent, before any end marker could have been reduced.
  assign wr_empty_det = wr_hdr_q.first && wr_hdr_q.last && wr_hdr_q.det && (wr_hdr_q.count == '0);
  assign wr_push = wr_accept && !wr_empty_det;
  assign wr_empty_done = wr_accept && wr_empty_det;
  assign wr_open = wr_push && wr_hdr_q.first;
  assign wr_close = (wr_push || wr_discard) && wr_hdr_q.last;

  // Row cost looked up once per packet. A table of dim 0 is given one half per term, so
  // its slot still holds at most 64 terms. A row of a table with no bursts or more than 16
  // is refused and reads nothing, so it is charged one burst.
  logic [DIM_W-5:0] wr_term_halves;

  assign wr_term_halves = (regs_tables[wr_hdr_q.table_id].dim[DIM_W-1:4] == '0) ? (DIM_W - 4)'(1)
      : regs_tables[wr_hdr_q.table_id].dim[DIM_W-1:4];

  always_comb begin
    wr_row_bursts = regs_tables[wr_hdr_q.table_id].row_bursts;
    if ((wr_row_bursts == '0) || (wr_row_bursts > ROW_BURSTS_W'(MaxRowBursts))) begin
      wr_row_bursts = ROW_BURSTS_W'(1);
    end
  end

  assign wr_entry = '{
          rank_slot: wr_slot,
          count: wr_hdr_q.count,
          last: wr_hdr_q.last,
          bursts: wr_row_bursts,
          term_halves: wr_term_halves
      };
  assign wr_addr = (wr_count == '0) ? base[wr_tenant] : tail_ptr_q[wr_tenant];

  // PUSH, POP AND FLUSH
  logic [NUM_TENANTS-1:0] dec_mbx_pop;
  logic dec_mbx_pick_pop;
  logic dec_mbx_discard_valid;
  logic [TENANT_W-1:0] dec_mbx_discard_tenant;
  logic [NUM_TENANTS-1:0] push;
  logic [NUM_TENANTS-1:0] pick_pop;
  logic [NUM_TENANTS-1:0] discard_pop;
  logic [NUM_TENANTS-1:0] pop;
  logic [NUM_TENANTS-1:0] flush;
  logic [NUM_TENANTS-1:0] drop;
  logic [NUM_TENANTS-1:0] flushed_q;  // flushed in the last cycle, so a pick in flight is dropped
  mbx_entry_t pop_fetch_entry;
  mbx_entry_t discard_fetch_entry;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      push[t] = wr_push && (wr_tenant == TENANT_W'(t));
      drop[t] = (wr_drop || wr_empty_done) && (wr_tenant == TENANT_W'(t));
      pick_pop[t] = dec_mbx_pop[t];
      discard_pop[t] = dec_mbx_discard_valid && (dec_mbx_discard_tenant == TENANT_W'(t));
      pop[t] = pick_pop[t] || discard_pop[t];
      flush[t] = is_reset || (is_abort_tenant && (wr_tenant == TENANT_W'(t)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= '0;
    end else begin
      flushed_q <= flush;
    end
  end

  // ENTRY FETCH
  // Every tenant keeps its first three entries in flops, so that no head flag waits for a
  // lookup of the 128 flop entries. A pop refills the third copy with the entry three places
  // after the head, and the refill feeds only that register.
  assign pop_fetch_entry = entry_q[fetch_ptr_q[sched_mbx_pick_tenant]];
  assign discard_fetch_entry = entry_q[fetch_ptr_q[dec_mbx_discard_tenant]];

  // Next state is prepared for both pop outcomes and selected by the late pop.
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_fifo
    logic [MBX_DEPTH_W-1:0] count_up;
    logic [MBX_DEPTH_W-1:0] count_down;
    logic [MBX_DEPTH_W-1:0] count_stay;
    logic [MBX_DEPTH_W-1:0] count_pop;
    logic empty_stay;
    logic empty_pop;
    logic [MBX_IDX_W-1:0] head_stay;
    logic [MBX_IDX_W-1:0] head_pop;
    logic [MBX_IDX_W-1:0] tail_stay;
    logic [MBX_IDX_W-1:0] tail_pop;
    logic [MBX_IDX_W-1:0] tail_pushed;
    logic [MBX_DEPTH_W-1:0] count_next;

    // The push selects between counts stepped from the flops, as it is decided late.
    assign count_up = count_q[t] + 1'b1;
    assign count_down = count_q[t] - 1'b1;
    assign count_stay = push[t] ? count_up : count_q[t];
    assign count_pop = push[t] ? count_q[t] : count_down;
    assign empty_stay = (count_q[t] == '0) && !push[t];
    assign empty_pop = (count_q[t] == MBX_DEPTH_W'(1)) && !push[t];
    assign tail_pushed = (count_q[t] == '0) ? base_next_ptr[t] : tail_next_ptr[t];

    // An empty FIFO restarts at its base, so a region moved while idle takes effect.
    assign head_stay = ((count_q[t] == '0) || empty_stay) ? base[t] : head_ptr_q[t];
    assign tail_stay = empty_stay ? base[t] : (push[t] ? tail_pushed : tail_ptr_q[t]);
    assign head_pop = empty_pop ? base[t] : head_next_ptr[t];
    assign tail_pop = empty_pop ? base[t] : (push[t] ? tail_next_ptr[t] : tail_ptr_q[t]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[t] <= '0;
        head_ptr_q[t] <= '0;
        tail_ptr_q[t] <= '0;
        fetch_ptr_q[t] <= '0;
      end else if (flush[t]) begin
        count_q[t] <= '0;
        head_ptr_q[t] <= base[t];
        tail_ptr_q[t] <= base[t];
        fetch_ptr_q[t] <= base_fetch_ptr[t];
      end else if (pop[t]) begin
        count_q[t] <= count_pop;
        head_ptr_q[t] <= head_pop;
        tail_ptr_q[t] <= tail_pop;
        fetch_ptr_q[t] <= empty_pop ? base_fetch_ptr[t] : fetch_next_ptr[t];
      end else if (push[t]) begin
        count_q[t] <= count_stay;
        head_ptr_q[t] <= head_stay;
        tail_ptr_q[t] <= tail_stay;
        fetch_ptr_q[t] <= ((count_q[t] == '0) || empty_stay) ? base_fetch_ptr[t] : fetch_ptr_q[t];
      end
    end

    // COUNT FLAGS
    // The count compares are kept in flops, loaded from the next count, because they select
    // the copy muxes of the mailbox and the decoder and are buffered widely. The scheduler
    // flags take their own pair of flops, so that they never wait behind that buffering.
    always_comb begin
      if (flush[t]) begin
        count_next = '0;
      end else if (pop[t]) begin
        count_next = count_pop;
      end else begin
        count_next = count_stay;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        empty_q[t] <= 1'b1;
        count_one_q[t] <= 1'b0;
        count_two_q[t] <= 1'b0;
        count_three_q[t] <= 1'b0;
        nonempty_q[t] <= 1'b0;
        several_q[t] <= 1'b0;
      end else begin
        empty_q[t] <= (count_next == '0);
        count_one_q[t] <= (count_next == MBX_DEPTH_W'(1));
        count_two_q[t] <= (count_next == MBX_DEPTH_W'(2));
        count_three_q[t] <= (count_next == MBX_DEPTH_W'(3));
        nonempty_q[t] <= (count_next != '0);
        several_q[t] <= (count_next > MBX_DEPTH_W'(1));
      end
    end

    // The packet in the input register is loaded into the place it would take whether or not
    // it is accepted, so that no entry register waits for the arrival checks. A refused
    // packet leaves the count unchanged, and a register beyond the count is never read.
    always_comb begin
      if (pop[t]) begin
        head_entry_d[t] = count_one_q[t] ? wr_entry : next_entry_q[t];
        next_entry_d[t] = count_two_q[t] ? wr_entry : third_entry_q[t];
        if (count_three_q[t]) begin
          third_entry_d[t] = wr_entry;
        end else begin
          third_entry_d[t] = pick_pop[t] ? pop_fetch_entry : discard_fetch_entry;
        end
      end else begin
        head_entry_d[t]  = empty_q[t] ? wr_entry : head_entry_q[t];
        next_entry_d[t]  = count_one_q[t] ? wr_entry : next_entry_q[t];
        third_entry_d[t] = count_two_q[t] ? wr_entry : third_entry_q[t];
      end
    end

    always_ff @(posedge clk) begin
      head_entry_q[t]  <= head_entry_d[t];
      next_entry_q[t]  <= next_entry_d[t];
      third_entry_q[t] <= third_entry_d[t];
    end
  end

  always_ff @(posedge clk) begin
    if (wr_push) begin
      entry_q[wr_addr] <= wr_entry;
    end
  end

  // CREDITS
  logic [NUM_TENANTS-1:0][CREDIT_W-1:0] credits_q;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_credit
    logic [CREDIT_W-1:0] credits_stay;
    logic [CREDIT_W-1:0] credits_pop;

    assign credits_stay = credits_q[t] + CREDIT_W'(drop[t]);
    assign credits_pop  = credits_stay + 1'b1;

    // A flushed FIFO returns every queued packet, including one popped in the same cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits_q[t] <= '0;
      end else if (flush[t]) begin
        credits_q[t] <= credits_q[t] + CREDIT_W'(count_q[t]);
      end else if (pop[t]) begin
        credits_q[t] <= credits_pop;
      end else if (drop[t]) begin
        credits_q[t] <= credits_stay;
      end
    end
  end

  // BAG STATE
  logic [RSLOT_W-1:0] pick_slot;
  logic [RSLOT_W-1:0] discard_slot;
  logic [RANK_SLOTS-1:0] owner_flush;
  logic [RANK_SLOTS-1:0] abort_hit;  // marked aborted by the packet of this cycle

  assign pick_slot = head_entry_q[sched_mbx_pick_tenant].rank_slot;
  assign discard_slot = head_entry_q[dec_mbx_discard_tenant].rank_slot;

  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      owner_flush[s] = slots_state[s].active && flush[slots_state[s].tenant];
      abort_hit[s] = owner_flush[s] || (is_abort_slot && (wr_slot == RSLOT_W'(s)) &&
          slots_state[s].active && (slots_state[s].tenant == wr_tenant));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_closed_q <= '0;
    end else begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        if (wr_open && (wr_slot == RSLOT_W'(s))) begin
          bag_closed_q[s] <= wr_hdr_q.last;
        end else if ((wr_close && (wr_slot == RSLOT_W'(s))) || owner_flush[s]) begin
          bag_closed_q[s] <= 1'b1;
        end
      end
    end
  end

  // Packets of each slot still queued, so an abort marker never overtakes them.
  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_slot_queued
    logic added;
    logic removed;

    assign added = wr_push && (wr_slot == RSLOT_W'(s));
    assign removed = (dec_mbx_pick_pop && (pick_slot == RSLOT_W'(s))) ||
        (dec_mbx_discard_valid && (discard_slot == RSLOT_W'(s)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_queued_q[s] <= '0;
      end else if (owner_flush[s]) begin
        slot_queued_q[s] <= '0;
      end else if (added != removed) begin
        slot_queued_q[s] <= added ? slot_queued_q[s] + 1'b1 : slot_queued_q[s] - 1'b1;
      end
    end

    assign slot_queued[s] = (slot_queued_q[s] != '0);
  end

  // EPOCH
  logic [EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (is_reset) begin
      epoch_q <= wr_hdr_q.epoch;
    end
  end

  // Instructions and aborts are dropped until the host has started the link.
  assign link_up = (epoch_q != '0);

  // PROTOCOL ERRORS
  logic proto_err_valid_q;
  logic [TENANT_W-1:0] proto_err_tenant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_err_valid_q  <= 1'b0;
      proto_err_tenant_q <= '0;
    end else begin
      proto_err_valid_q <= wr_proto_err;
      if (wr_proto_err) begin
        proto_err_tenant_q <= wr_tenant;
      end
    end
  end

  // PACKET RAM
  logic dec_ram_re;
  logic [MBX_IDX_W-1:0] dec_ram_raddr;
  logic [MBX_RAM_W-1:0] ram_dec_rdata;

  cnmp_ram_1r1w #(
      .WIDTH(MBX_RAM_W),
      .DEPTH(MBX_ENTRIES)
  ) u_ram (
      .clk      (clk),
      .in_re    (dec_ram_re),
      .in_raddr (dec_ram_raddr),
      .out_rdata(ram_dec_rdata),
      .in_we    (wr_push),
      .in_waddr (wr_addr),
      .in_wdata ({wr_hdr_q, wr_payload_q})
  );

  // DECODER
  cnmp_rank_decoder u_decoder (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbx_dec_empty         (empty_q),
      .mbx_dec_nonempty      (nonempty_q),
      .mbx_dec_several       (several_q),
      .mbx_dec_head_ptr      (head_ptr_q),
      .mbx_dec_head          (head_entry_q),
      .mbx_dec_flush         (flush),
      .mbx_dec_open_valid    (wr_open),
      .mbx_dec_open_slot     (wr_slot),
      .mbx_dec_closed        (bag_closed_q),
      .mbx_dec_queued        (slot_queued),
      .mbx_dec_abort_hit     (abort_hit),
      .mbx_dec_next          (next_entry_q),
      .mbx_dec_third         (third_entry_q),
      .mbx_dec_push_entry    (wr_entry),
      .mbx_dec_push_first    (wr_hdr_q.first),
      .mbx_dec_push_det      (wr_hdr_q.det),
      .mbx_dec_count_one     (count_one_q),
      .mbx_dec_count_two     (count_two_q),
      .mbx_dec_flushed       (flushed_q),
      .slots_state           (slots_state),
      .slots_next_state      (slots_next_state),
      .dec_mbx_pop           (dec_mbx_pop),
      .dec_mbx_pick_pop      (dec_mbx_pick_pop),
      .dec_mbx_discard_valid (dec_mbx_discard_valid),
      .dec_mbx_discard_tenant(dec_mbx_discard_tenant),
      .dec_ram_re            (dec_ram_re),
      .dec_ram_raddr         (dec_ram_raddr),
      .ram_dec_rdata         (ram_dec_rdata),
      .mbx_sched_ready       (mbx_sched_ready),
      .mbx_sched_cost        (mbx_sched_cost),
      .mbx_sched_ready_after (mbx_sched_ready_after),
      .mbx_sched_cost_after  (mbx_sched_cost_after),
      .mbx_sched_room        (mbx_sched_room),
      .mbx_sched_cancel      (mbx_sched_cancel),
      .sched_mbx_pick_valid  (sched_mbx_pick_valid),
      .sched_mbx_pick_tenant (sched_mbx_pick_tenant),
      .rd_mbx_term_free_valid(rd_mbx_term_free_valid),
      .rd_mbx_term_free_slot (rd_mbx_term_free_slot),
      .mbx_ag_row_valid      (mbx_ag_row_valid),
      .mbx_ag_row            (mbx_ag_row),
      .ag_mbx_row_ready      (ag_mbx_row_ready)
  );

  // OUTPUTS
  assign mbx_regs_wr_valid = is_reg_wr;
  assign mbx_regs_rd_valid = is_reg_rd;
  assign mbx_regs_addr = wr_hdr_q.reg_addr;
  assign mbx_regs_wdata = wr_hdr_q.reg_data;
  assign mbx_regs_proto_err_valid = proto_err_valid_q;
  assign mbx_regs_proto_err_tenant = proto_err_tenant_q;

  assign mbx_slots_open_valid = wr_open;
  assign mbx_slots_open_slot = wr_slot;
  assign mbx_slots_open_state = '{
          active: 1'b1,
          tenant: wr_tenant,
          merge_slot: wr_hdr_q.merge_slot,
          gen: wr_hdr_q.gen,
          det: wr_hdr_q.det,
          aborted: 1'b0
      };
  assign mbx_slots_abort_slot_valid = is_abort_slot;
  assign mbx_slots_abort_tenant_valid = is_abort_tenant;
  assign mbx_slots_abort_all_valid = is_reset;
  assign mbx_slots_abort_slot = wr_slot;
  assign mbx_slots_abort_tenant = wr_tenant;
  assign mbx_slots_fifo_empty = empty_q & ~push;

  assign mbx_res_credits = credits_q;
  assign mbx_res_fifo_empty = empty_q & ~push;
  assign mbx_res_epoch = epoch_q;

endmodule
