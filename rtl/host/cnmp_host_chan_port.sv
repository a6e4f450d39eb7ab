// Host channel port: packets, polling, credits and partial reads for the two ranks of a channel.
module cnmp_host_chan_port
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CHANNEL_W-1:0] top_cp_channel,

    // CONFIGURATION
    // verilator lint_off UNUSEDSIGNAL
    // Only the poll interval, timeout, masks of this channel and teardown bits are used here.
    input host_cfg_t                          regs_cfg,
    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    input host_table_t      [ NUM_TABLES-1:0] regs_tables,
    // verilator lint_on UNUSEDSIGNAL

    // RANK REGISTERS
    input  logic                  regs_cp_rreg_valid,
    input  logic [    DEST_W-1:0] regs_cp_rreg_dest,
    input  logic                  regs_cp_rreg_write,
    input  logic [REG_ADDR_W-1:0] regs_cp_rreg_addr,
    input  logic [REG_DATA_W-1:0] regs_cp_rreg_wdata,
    output logic                  cp_regs_rreg_done,
    output logic [REG_DATA_W-1:0] cp_regs_rreg_rdata,

    // LINK AND TEARDOWN
    output logic [RANKS_PER_CHANNEL-1:0] cp_regs_link_up,
    output logic [      NUM_TENANTS-1:0] cp_regs_tenant_idle,

    // SPLITTER
    input  logic        [      NUM_TENANTS-1:0] sp_cp_tenant_done,
    input  logic                                sp_cp_valid,
    input  host_entry_t                         sp_cp_entry,
    output logic                                cp_sp_ready,
    output logic                                cp_sp_credit_valid,
    output logic                                cp_sp_credit_rank,
    output logic        [         TENANT_W-1:0] cp_sp_credit_tenant,
    output logic        [         CREDIT_W-1:0] cp_sp_credit_count,
    output logic                                cp_sp_slot_free_valid,
    output logic                                cp_sp_slot_free_rank,
    output logic        [          RSLOT_W-1:0] cp_sp_slot_free_slot,
    output logic        [         TENANT_W-1:0] cp_sp_slot_free_tenant,
    output logic        [RANKS_PER_CHANNEL-1:0] cp_sp_link_up,

    // MERGE
    output logic               cp_mg_chunk_valid,
    output host_chunk_t        cp_mg_chunk,
    input  logic               mg_cp_chunk_ready,
    output logic               cp_mg_timeout_valid,
    output host_abort_report_t cp_mg_timeout,
    input  logic               mg_cp_timeout_ready,
    input  logic               mg_cp_abort_valid,
    input  host_abort_t        mg_cp_abort,
    output logic               cp_mg_abort_ack,

    // DETERMINISTIC TERMS
    output logic [RANKS_PER_CHANNEL-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms,
    input  logic                                                           mg_cp_term_grant_valid,
    input  logic [           DEST_W-1:0]                                   mg_cp_term_grant_dest,
    input  logic [          RSLOT_W-1:0]                                   mg_cp_term_grant_slot,

    // CHANNEL
    output logic      host_ctl_req_valid,
    input  logic      ctl_host_req_ready,
    output chan_req_t host_ctl_req,
    input  logic      ctl_host_rsp_valid,
    input  chan_rsp_t ctl_host_rsp
);

  localparam int Ranks = RANKS_PER_CHANNEL;

  // CHANNEL QUEUE
  host_entry_t queue_out_entry;
  logic queue_pop;
  logic queue_deliver;
  logic [CP_QUEUE_COUNT_W-1:0] queue_count;
  logic drop_report_valid;
  host_abort_report_t drop_report;

  // PER RANK
  logic [Ranks-1:0] present;
  logic [Ranks-1:0] pack_entry_valid;
  logic [Ranks-1:0] pack_entry_ready;
  logic [Ranks-1:0] pack_open_valid;
  logic [Ranks-1:0][RSLOT_W-1:0] pack_open_slot;
  slot_tag_t [Ranks-1:0] pack_open_tag;
  logic [Ranks-1:0] pack_pkt_valid;
  packet_t [Ranks-1:0] pack_pkt;
  logic [Ranks-1:0] pack_pkt_drop;
  logic [Ranks-1:0] link_hold;
  logic [Ranks-1:0] term_grant;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker only.
  logic [Ranks-1:0] pack_open_q;
  slot_state_e [Ranks-1:0][RANK_SLOTS-1:0] slots_state_q;
  logic [Ranks-1:0][CP_RD_COUNT_W-1:0] read_inflight_q;
  logic [CP_PLACE_W-1:0] read_place_q;
  logic read_overflow;
  // verilator lint_on UNUSEDSIGNAL

  logic [Ranks-1:0] slots_rsp_keep;
  logic [Ranks-1:0] slots_rd_valid;
  logic [Ranks-1:0][RSLOT_W-1:0] slots_rd_slot;
  logic [Ranks-1:0][CHUNK_W-1:0] slots_rd_chunk;
  logic [Ranks-1:0] slots_abort_valid;
  logic [Ranks-1:0][RSLOT_W-1:0] slots_abort_slot;
  logic [Ranks-1:0][TENANT_W-1:0] slots_abort_tenant;
  logic [Ranks-1:0] slots_free_valid;
  logic [Ranks-1:0][RSLOT_W-1:0] slots_free_slot;
  logic [Ranks-1:0][TENANT_W-1:0] slots_free_tenant;
  logic [Ranks-1:0] slots_timeout_valid;
  host_abort_report_t [Ranks-1:0] slots_timeout;
  logic [Ranks-1:0] slots_busy;
  logic [Ranks-1:0] slots_link_hold;
  logic [Ranks-1:0][NUM_TENANTS-1:0] slots_tenant_open;
  logic [NUM_TENANTS-1:0] tenant_quiet;

  logic [Ranks-1:0] poll_status_good;
  logic [Ranks-1:0] poll_drain;
  logic [Ranks-1:0] poll_link_up_q;
  logic [Ranks-1:0] poll_link_restart;
  logic [Ranks-1:0] poll_link_done;
  logic [Ranks-1:0] poll_ctl_valid;
  pkt_hdr_t [Ranks-1:0] poll_ctl_hdr;
  logic [Ranks-1:0] poll_status_valid;
  logic [Ranks-1:0] poll_tenant_fence_valid;
  logic [Ranks-1:0][TENANT_W-1:0] poll_tenant_fence_tenant;
  logic [Ranks-1:0][NUM_TENANTS-1:0] poll_tenant_idle;
  logic [Ranks-1:0] poll_credit_valid;
  logic [Ranks-1:0][TENANT_W-1:0] poll_credit_tenant;
  logic [Ranks-1:0][CREDIT_W-1:0] poll_credit_count;
  logic [Ranks-1:0] poll_rreg_done;
  logic [Ranks-1:0][REG_DATA_W-1:0] poll_rreg_rdata;

  // RESPONSES
  logic [Ranks-1:0] read_rsp_seen;
  logic [Ranks-1:0] read_status_valid;
  logic [Ranks-1:0] read_chunk_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The rank bit of the response stage is decoded inside the read unit.
  chan_rsp_t read_rsp_q;
  // verilator lint_on UNUSEDSIGNAL
  status_t read_status;
  logic [Ranks-1:0] read_room;
  logic [Ranks-1:0] read_lost;
  logic read_place;

  // REQUEST SELECT
  logic rank_idx;
  logic [Ranks-1:0] take_ctl;
  logic [Ranks-1:0] take_abort;
  logic [Ranks-1:0] take_status;
  logic [Ranks-1:0] take_read;
  logic [Ranks-1:0] take_pkt;
  logic [Ranks-1:0] send_last_valid;

  // ABORT
  logic abort_pend_q;
  abort_tag_t abort_tag_q;
  logic [Ranks-1:0] abort_ranks_q;
  logic [CP_QUEUE_COUNT_W-1:0] abort_wait_q;
  logic abort_apply;
  logic [Ranks-1:0] abort_take;

  // RANK REGISTERS
  logic [Ranks-1:0] rreg_start;
  logic rreg_absent_done_q;

  // REPORTS
  logic [Ranks-1:0] credit_grant;
  logic [Ranks-1:0] free_grant;
  logic [Ranks:0] timeout_take;

  // TIMEOUT TICKS
  logic [31:0] now_q;
  logic [4:0] timer_shift;
  logic [31:0] timer_mask;
  logic [CP_TIMER_W-1:0] timer_steps;
  logic [31:0] timer_mask_q;
  logic [CP_TIMER_W-1:0] timer_limit_q;
  logic timer_enable_q;
  logic timer_tick;

  logic [NUM_TENANTS-1:0] regs_teardown;

  assign present[0] = regs_cfg.channel_mask[top_cp_channel];
  assign present[1] = regs_cfg.channel_mask[top_cp_channel]
      && regs_cfg.second_rank_mask[top_cp_channel];

  // CHANNEL QUEUE
  cnmp_host_cp_queue u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_channel     (top_cp_channel),
      .sp_cp_valid      (sp_cp_valid),
      .sp_cp_entry      (sp_cp_entry),
      .cp_sp_ready      (cp_sp_ready),
      .sp_cp_tenant_done(sp_cp_tenant_done),
      .poll_link_up_q   (poll_link_up_q),
      .poll_link_restart(poll_link_restart),
      .pack_entry_ready (pack_entry_ready),
      .pack_entry_valid (pack_entry_valid),
      .queue_out_entry  (queue_out_entry),
      .queue_pop        (queue_pop),
      .queue_deliver    (queue_deliver),
      .queue_count      (queue_count),
      .drop_report_take (timeout_take[Ranks]),
      .drop_report_valid(drop_report_valid),
      .drop_report      (drop_report),
      .slots_tenant_open(slots_tenant_open),
      .tenant_quiet     (tenant_quiet)
  );

  // TIMEOUT TICKS
  // Slot timers count ticks of 2^k cycles, where k is the position of the highest set bit of
  // TIMEOUT less 3, and at least 0. TIMEOUT in ticks, rounded up, then needs at most 5 bits.
  always_comb begin
    timer_shift = '0;
    for (int b = CP_TIMER_STEPS_LOG2; b < 32; b++) begin
      if (regs_cfg.timeout[b]) begin
        timer_shift = 5'(b - CP_TIMER_STEPS_LOG2);
      end
    end
    timer_mask  = ~(32'hFFFF_FFFF << timer_shift);
    timer_steps = CP_TIMER_W'(regs_cfg.timeout >> timer_shift);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      timer_enable_q <= 1'b0;
      timer_mask_q <= '0;
      timer_limit_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      timer_enable_q <= regs_cfg.timeout != '0;
      timer_mask_q <= timer_mask;
      timer_limit_q <= timer_steps + CP_TIMER_W'((regs_cfg.timeout & timer_mask) != '0);
    end
  end

  assign timer_tick = (now_q & timer_mask_q) == '0;

  // RESPONSES
  cnmp_host_cp_read u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_channel      (top_cp_channel),
      .ctl_host_rsp_valid(ctl_host_rsp_valid),
      .ctl_host_rsp      (ctl_host_rsp),
      .poll_drain        (poll_drain),
      .read_rsp_seen     (read_rsp_seen),
      .read_status_valid (read_status_valid),
      .read_chunk_valid  (read_chunk_valid),
      .read_rsp_q        (read_rsp_q),
      .slots_rsp_keep    (slots_rsp_keep),
      .issue_valid       (|(take_status | take_read)),
      .issue_rank        (rank_idx),
      .issue_chunk       (|take_read),
      .read_room         (read_room),
      .read_lost         (read_lost),
      .read_place        (read_place),
      .read_inflight_q   (read_inflight_q),
      .read_place_q      (read_place_q),
      .read_overflow     (read_overflow),
      .cp_mg_chunk_valid (cp_mg_chunk_valid),
      .cp_mg_chunk       (cp_mg_chunk),
      .mg_cp_chunk_ready (mg_cp_chunk_ready)
  );

  assign read_status = status_t'(read_rsp_q.payload);

  // RANKS
  for (genvar r = 0; r < Ranks; r++) begin : g_rank
    cnmp_host_cp_pack u_pack (
        .clk             (clk),
        .rst_n           (rst_n),
        .link_flush      (poll_link_restart[r]),
        .in_entry_valid  (pack_entry_valid[r]),
        .in_entry        (queue_out_entry),
        .pack_entry_ready(pack_entry_ready[r]),
        .pack_open_valid (pack_open_valid[r]),
        .pack_open_slot  (pack_open_slot[r]),
        .pack_open_tag   (pack_open_tag[r]),
        .pack_pkt_valid  (pack_pkt_valid[r]),
        .pack_pkt        (pack_pkt[r]),
        .pack_pkt_take   (take_pkt[r] || pack_pkt_drop[r]),
        .pack_open_q     (pack_open_q[r])
    );

    cnmp_host_cp_slots u_slots (
        .clk                (clk),
        .rst_n              (rst_n),
        .port_source        ({top_cp_channel, 1'(r)}),
        .regs_tables        (regs_tables),
        .timer_enable       (timer_enable_q),
        .timer_tick         (timer_tick),
        .timer_limit        (timer_limit_q),
        .pack_open_valid    (pack_open_valid[r]),
        .pack_open_slot     (pack_open_slot[r]),
        .pack_open_tag      (pack_open_tag[r]),
        .send_last_valid    (send_last_valid[r]),
        .send_last_slot     (pack_pkt[r].hdr.rank_slot),
        .abort_apply_valid  (abort_apply && abort_ranks_q[r]),
        .abort_apply_tag    (abort_tag_q),
        .link_restart       (poll_link_restart[r]),
        .link_done          (poll_link_done[r]),
        .tenant_fence_valid (poll_tenant_fence_valid[r]),
        .tenant_fence_tenant(poll_tenant_fence_tenant[r]),
        .status_issue       (take_status[r]),
        .status_valid       (poll_status_good[r]),
        .status_complete    (read_status.slot_complete),
        .status_free        (read_status.slot_free),
        .status_terms       (read_status.term_avail),
        .slots_terms        (cp_mg_terms[r]),
        .term_grant_valid   (term_grant[r]),
        .term_grant_slot    (mg_cp_term_grant_slot),
        .rsp_valid          (read_chunk_valid[r]),
        .rsp_empty          (read_rsp_q.hdr.rsp_type != RSP_CHUNK),
        .rsp_slot           (read_rsp_q.hdr.rank_slot),
        .rsp_chunk          (read_rsp_q.hdr.chunk),
        .rsp_error          (read_rsp_q.hdr.error),
        .slots_rsp_keep     (slots_rsp_keep[r]),
        .slots_rd_valid     (slots_rd_valid[r]),
        .slots_rd_slot      (slots_rd_slot[r]),
        .slots_rd_chunk     (slots_rd_chunk[r]),
        .slots_rd_take      (take_read[r]),
        .slots_abort_valid  (slots_abort_valid[r]),
        .slots_abort_slot   (slots_abort_slot[r]),
        .slots_abort_tenant (slots_abort_tenant[r]),
        .slots_abort_take   (take_abort[r]),
        .slots_free_valid   (slots_free_valid[r]),
        .slots_free_slot    (slots_free_slot[r]),
        .slots_free_tenant  (slots_free_tenant[r]),
        .slots_free_take    (free_grant[r]),
        .slots_timeout_valid(slots_timeout_valid[r]),
        .slots_timeout      (slots_timeout[r]),
        .slots_timeout_take (timeout_take[r]),
        .slots_state_q      (slots_state_q[r]),
        .slots_busy         (slots_busy[r]),
        .slots_link_hold    (slots_link_hold[r]),
        .slots_tenant_open  (slots_tenant_open[r])
    );

    cnmp_host_cp_poll u_poll (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .present                 (present[r]),
        .regs_poll_interval      (regs_cfg.poll_interval),
        .regs_teardown           (regs_teardown),
        .slots_busy              (slots_busy[r]),
        .slots_link_hold         (link_hold[r]),
        .tenant_quiet            (tenant_quiet),
        .send_instr_valid        (take_pkt[r]),
        .send_instr_tenant       (pack_pkt[r].hdr.tenant),
        .rsp_seen                (read_rsp_seen[r]),
        .read_lost               (read_lost[r]),
        .status_valid            (read_status_valid[r]),
        .status                  (read_status),
        .poll_status_good        (poll_status_good[r]),
        .poll_drain              (poll_drain[r]),
        .poll_link_up_q          (poll_link_up_q[r]),
        .poll_link_restart       (poll_link_restart[r]),
        .poll_link_done          (poll_link_done[r]),
        .poll_ctl_valid          (poll_ctl_valid[r]),
        .poll_ctl_hdr            (poll_ctl_hdr[r]),
        .poll_ctl_take           (take_ctl[r]),
        .poll_status_valid       (poll_status_valid[r]),
        .poll_status_take        (take_status[r]),
        .poll_tenant_fence_valid (poll_tenant_fence_valid[r]),
        .poll_tenant_fence_tenant(poll_tenant_fence_tenant[r]),
        .poll_tenant_idle        (poll_tenant_idle[r]),
        .poll_credit_valid       (poll_credit_valid[r]),
        .poll_credit_tenant      (poll_credit_tenant[r]),
        .poll_credit_count       (poll_credit_count[r]),
        .poll_credit_take        (credit_grant[r]),
        .rreg_start              (rreg_start[r]),
        .rreg_write              (regs_cp_rreg_write),
        .rreg_addr               (regs_cp_rreg_addr),
        .rreg_wdata              (regs_cp_rreg_wdata),
        .poll_rreg_done          (poll_rreg_done[r]),
        .poll_rreg_rdata         (poll_rreg_rdata[r])
    );

    assign send_last_valid[r] = take_pkt[r] && pack_pkt[r].hdr.last;

    // Packets of a link that went down are dropped, and link start waits until they are gone.
    assign pack_pkt_drop[r] = pack_pkt_valid[r] && !poll_link_up_q[r];
    assign link_hold[r] = slots_link_hold[r] || pack_pkt_valid[r];

    assign term_grant[r] = mg_cp_term_grant_valid
        && mg_cp_term_grant_dest == {top_cp_channel, 1'(r)};

    assign rreg_start[r] = regs_cp_rreg_valid && regs_cp_rreg_dest == {top_cp_channel, 1'(r)}
        && present[r];
  end

  // REQUEST SELECT
  cnmp_host_cp_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .poll_link_up_q    (poll_link_up_q),
      .poll_link_restart (poll_link_restart),
      .poll_ctl_valid    (poll_ctl_valid),
      .poll_ctl_hdr      (poll_ctl_hdr),
      .poll_status_valid (poll_status_valid),
      .slots_abort_valid (slots_abort_valid),
      .slots_abort_slot  (slots_abort_slot),
      .slots_abort_tenant(slots_abort_tenant),
      .slots_rd_valid    (slots_rd_valid),
      .slots_rd_slot     (slots_rd_slot),
      .slots_rd_chunk    (slots_rd_chunk),
      .read_room         (read_room),
      .read_place        (read_place),
      .pack_pkt_valid    (pack_pkt_valid),
      .pack_pkt          (pack_pkt),
      .take_ctl          (take_ctl),
      .take_abort        (take_abort),
      .take_status       (take_status),
      .take_read         (take_read),
      .take_pkt          (take_pkt),
      .rank_idx          (rank_idx),
      .host_ctl_req_valid(host_ctl_req_valid),
      .ctl_host_req_ready(ctl_host_req_ready),
      .host_ctl_req      (host_ctl_req)
  );

  // ABORT
  // The fence waits until every entry queued before the abort has reached the slot table.
  assign abort_apply = abort_pend_q && abort_wait_q == '0;
  assign abort_take  = mg_cp_abort.sources[2*top_cp_channel+:Ranks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pend_q <= 1'b0;
      abort_wait_q <= '0;
      cp_mg_abort_ack <= 1'b0;
    end else begin
      cp_mg_abort_ack <= abort_apply;
      if (mg_cp_abort_valid && abort_take != '0) begin
        abort_pend_q <= 1'b1;
        abort_wait_q <= queue_count - CP_QUEUE_COUNT_W'(queue_pop);
      end else if (abort_apply) begin
        abort_pend_q <= 1'b0;
      end else if (abort_pend_q && queue_pop) begin
        abort_wait_q <= abort_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mg_cp_abort_valid && abort_take != '0) begin
      abort_tag_q <= '{
          tenant: mg_cp_abort.tenant,
          merge_slot: mg_cp_abort.merge_slot,
          gen: mg_cp_abort.gen
      };
      abort_ranks_q <= abort_take;
    end
  end

  // RANK REGISTER DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rreg_absent_done_q <= 1'b0;
    end else begin
      rreg_absent_done_q <= regs_cp_rreg_valid && regs_cp_rreg_dest[DEST_W-1:1] == top_cp_channel
          && !present[regs_cp_rreg_dest[0]];
    end
  end

  assign cp_regs_rreg_done = |poll_rreg_done || rreg_absent_done_q;
  assign cp_regs_rreg_rdata = poll_rreg_done[1] ? poll_rreg_rdata[1] :
      poll_rreg_done[0] ? poll_rreg_rdata[0] : '0;

  // REPORTS
  cnmp_host_cp_report u_report (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .poll_credit_valid     (poll_credit_valid),
      .poll_credit_tenant    (poll_credit_tenant),
      .poll_credit_count     (poll_credit_count),
      .credit_grant          (credit_grant),
      .cp_sp_credit_valid    (cp_sp_credit_valid),
      .cp_sp_credit_rank     (cp_sp_credit_rank),
      .cp_sp_credit_tenant   (cp_sp_credit_tenant),
      .cp_sp_credit_count    (cp_sp_credit_count),
      .slots_free_valid      (slots_free_valid),
      .slots_free_slot       (slots_free_slot),
      .slots_free_tenant     (slots_free_tenant),
      .free_grant            (free_grant),
      .cp_sp_slot_free_valid (cp_sp_slot_free_valid),
      .cp_sp_slot_free_rank  (cp_sp_slot_free_rank),
      .cp_sp_slot_free_slot  (cp_sp_slot_free_slot),
      .cp_sp_slot_free_tenant(cp_sp_slot_free_tenant),
      .slots_timeout_valid   (slots_timeout_valid),
      .slots_timeout         (slots_timeout),
      .drop_report_valid     (drop_report_valid),
      .drop_report           (drop_report),
      .timeout_take          (timeout_take),
      .cp_mg_timeout_valid   (cp_mg_timeout_valid),
      .cp_mg_timeout         (cp_mg_timeout),
      .mg_cp_timeout_ready   (mg_cp_timeout_ready)
  );

  // LINK AND TEARDOWN
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      regs_teardown[t] = regs_tenant_cfg[t].teardown;
    end
  end

  assign cp_sp_link_up   = poll_link_up_q;
  assign cp_regs_link_up = poll_link_up_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cp_regs_tenant_idle[t] = regs_teardown[t]
          && (poll_tenant_idle[0][t] || !present[0]) && (poll_tenant_idle[1][t] || !present[1]);
    end
  end

endmodule
