// Region and order checks of the mailbox FIFOs, as proved in its formal harness.
module cnmp_rank_mailbox_formal_chk
  import cnmp_pkg::*;
#(
    localparam int LimitWidth = MBX_DEPTH_W + 1
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                wr_push,
    input logic             [   TENANT_W-1:0]                  wr_tenant,
    input logic             [  MBX_IDX_W-1:0]                  wr_addr,
    input logic                                                wr_refused_room,
    input logic             [NUM_TENANTS-1:0][  MBX_IDX_W-1:0] base,
    input logic             [NUM_TENANTS-1:0][ LimitWidth-1:0] limit,
    input logic             [NUM_TENANTS-1:0][MBX_DEPTH_W-1:0] count_q,
    input logic             [NUM_TENANTS-1:0][  MBX_IDX_W-1:0] head_ptr_q,
    input logic             [NUM_TENANTS-1:0]                  pop,
    input logic             [NUM_TENANTS-1:0]                  flush
);

  localparam int SeqWidth = 16;

  // REGIONS
  a_push_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_push |-> (wr_addr >= base[wr_tenant]) && (LimitWidth'(wr_addr) < limit[wr_tenant]));

  a_refuse_own_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_refused_room |-> LimitWidth'(count_q[wr_tenant]) >=
      (limit[wr_tenant] - LimitWidth'(base[wr_tenant])));

  // ORDER
  // Every entry records its tenant and push number. A pop must find the oldest push of its
  // tenant not yet popped at the head, which rules out loss, duplication and reordering.
  logic [MBX_ENTRIES-1:0][TENANT_W-1:0] entry_tenant_q;
  logic [MBX_ENTRIES-1:0][SeqWidth-1:0] entry_seq_q;
  logic [NUM_TENANTS-1:0][SeqWidth-1:0] pushed_q;
  logic [NUM_TENANTS-1:0][SeqWidth-1:0] popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_tenant_q <= '0;
      entry_seq_q <= '0;
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (wr_push) begin
        entry_tenant_q[wr_addr] <= wr_tenant;
        entry_seq_q[wr_addr] <= pushed_q[wr_tenant];
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (flush[t]) begin
          pushed_q[t] <= pushed_q[t] + SeqWidth'(wr_push && (wr_tenant == TENANT_W'(t)));
          popped_q[t] <= pushed_q[t] + SeqWidth'(wr_push && (wr_tenant == TENANT_W'(t)));
        end else begin
          if (wr_push && (wr_tenant == TENANT_W'(t))) begin
            pushed_q[t] <= pushed_q[t] + 1'b1;
          end
          if (pop[t]) begin
            popped_q[t] <= popped_q[t] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    a_queued_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        SeqWidth'(count_q[t]) == pushed_q[t] - popped_q[t]);

    a_pop_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pop[t] && !flush[t]) |->
        (entry_tenant_q[head_ptr_q[t]] == TENANT_W'(t)) &&
        (entry_seq_q[head_ptr_q[t]] == popped_q[t]));
  end

endmodule
