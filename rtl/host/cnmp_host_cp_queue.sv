// Channel queue of a channel port, with the drop of entries for a link that went down.
module cnmp_host_cp_queue
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CHANNEL_W-1:0] port_channel,

    // SPLITTER
    input  logic                          sp_cp_valid,
    input  host_entry_t                   sp_cp_entry,
    output logic                          cp_sp_ready,
    input  logic        [NUM_TENANTS-1:0] sp_cp_tenant_done,

    // LINK
    input logic [RANKS_PER_CHANNEL-1:0] poll_link_up_q,
    input logic [RANKS_PER_CHANNEL-1:0] poll_link_restart,

    // PACKETS
    input  logic        [RANKS_PER_CHANNEL-1:0] pack_entry_ready,
    output logic        [RANKS_PER_CHANNEL-1:0] pack_entry_valid,
    output host_entry_t                         queue_out_entry,
    output logic                                queue_pop,
    output logic                                queue_deliver,
    output logic        [ CP_QUEUE_COUNT_W-1:0] queue_count,

    // DROP REPORTS
    input  logic               drop_report_take,
    output logic               drop_report_valid,
    output host_abort_report_t drop_report,

    // TEARDOWN
    input  logic [RANKS_PER_CHANNEL-1:0][NUM_TENANTS-1:0] slots_tenant_open,
    output logic [      NUM_TENANTS-1:0]                  tenant_quiet
);

  localparam int Ranks = RANKS_PER_CHANNEL;

  logic queue_out_valid;
  logic [NUM_TENANTS-1:0][CP_QUEUE_COUNT_W-1:0] queue_tenant_q;
  logic [Ranks-1:0][CP_QUEUE_COUNT_W-1:0] queue_rank_q;
  logic [Ranks-1:0][CP_QUEUE_COUNT_W-1:0] stale_q;  // entries queued for a link that went down
  logic [Ranks-1:0] queue_push_rank;
  logic [Ranks-1:0] queue_pop_rank;
  logic queue_drop;
  logic drop_opens;
  logic drop_report_ready;
  host_abort_report_t drop_report_in;
  // verilator lint_off UNUSEDSIGNAL
  // Room is taken from in_ready.
  logic [$clog2(CP_DROP_DEPTH+1)-1:0] drop_report_count;
  // verilator lint_on UNUSEDSIGNAL

  // CHANNEL QUEUE
  cnmp_fifo_flop #(
      .WIDTH($bits(host_entry_t)),
      .DEPTH(CP_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sp_cp_valid),
      .in_ready (cp_sp_ready),
      .in_data  (sp_cp_entry),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out_entry),
      .out_count(queue_count)
  );

  // The head waits only for its own rank's packet queue, never for an open packet. An entry
  // queued for a link that has gone down is dropped, and one that opens a bag is reported to
  // the merge, because the splitter may already have ended that bag there.
  assign queue_drop = stale_q[queue_out_entry.rank] != '0 || !poll_link_up_q[queue_out_entry.rank]
      || poll_link_restart[queue_out_entry.rank];
  assign drop_opens = queue_out_entry.bag_first
      && (queue_out_entry.kind == ENTRY_END
      || (queue_out_entry.kind == ENTRY_ROW && queue_out_entry.pkt_first));
  assign queue_pop = queue_out_valid
      && (queue_drop ? (drop_report_ready || !drop_opens) : pack_entry_ready[queue_out_entry.rank]);
  assign queue_deliver = queue_pop && !queue_drop;

  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      pack_entry_valid[r] = queue_deliver && queue_out_entry.rank == 1'(r);
      queue_push_rank[r]  = sp_cp_valid && cp_sp_ready && sp_cp_entry.rank == 1'(r);
      queue_pop_rank[r]   = queue_pop && queue_out_entry.rank == 1'(r);
    end
  end

  // Entries per rank, and those of them that belong to a link that went down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rank_q <= '0;
      stale_q <= '0;
    end else begin
      for (int r = 0; r < Ranks; r++) begin
        logic [CP_QUEUE_COUNT_W-1:0] after;
        after = queue_rank_q[r] + CP_QUEUE_COUNT_W'(queue_push_rank[r])
            - CP_QUEUE_COUNT_W'(queue_pop_rank[r]);
        queue_rank_q[r] <= after;
        if (poll_link_restart[r]) begin
          stale_q[r] <= after;
        end else begin
          stale_q[r] <= stale_q[r]
              + CP_QUEUE_COUNT_W'(queue_push_rank[r] && !poll_link_up_q[r])
              - CP_QUEUE_COUNT_W'(queue_pop_rank[r] && stale_q[r] != '0);
        end
      end
    end
  end

  // DROP REPORTS
  assign drop_report_in = '{
          tenant: queue_out_entry.tenant,
          merge_slot: queue_out_entry.merge_slot,
          gen: queue_out_entry.gen,
          source: {port_channel, queue_out_entry.rank},
          cause: CAUSE_LINK
      };

  cnmp_fifo_flop #(
      .WIDTH($bits(host_abort_report_t)),
      .DEPTH(CP_DROP_DEPTH)
  ) u_drop_reports (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_pop && queue_drop && drop_opens),
      .in_ready (drop_report_ready),
      .in_data  (drop_report_in),
      .out_valid(drop_report_valid),
      .out_ready(drop_report_take),
      .out_data (drop_report),
      .out_count(drop_report_count)
  );

  // TEARDOWN
  // Entries per tenant in the queue, for the teardown order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_tenant_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        queue_tenant_q[t] <= queue_tenant_q[t]
            + CP_QUEUE_COUNT_W'(sp_cp_valid && cp_sp_ready && sp_cp_entry.tenant == TENANT_W'(t))
            - CP_QUEUE_COUNT_W'(queue_pop && queue_out_entry.tenant == TENANT_W'(t));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_quiet[t] = sp_cp_tenant_done[t] && queue_tenant_q[t] == '0
          && !slots_tenant_open[0][t] && !slots_tenant_open[1][t];
    end
  end

endmodule
