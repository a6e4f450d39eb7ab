// Credit, quota, queue and bag checks of the bag splitter.
module cnmp_host_splitter_chk
  import cnmp_pkg::*;
  import cnmp_host_sp_pkg::*;
#(
    localparam int ResvWidth = 3
) (
    input logic clk,
    input logic rst_n,

    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,

    // DESCRIPTOR FETCH
    input logic [NUM_TENANTS-1:0] df_sp_item_valid,
    input logic [NUM_TENANTS-1:0] sp_df_item_pop,

    // CHANNEL PORTS
    input logic        [NUM_CHANNELS-1:0] sp_cp_valid,
    input host_entry_t [NUM_CHANNELS-1:0] sp_cp_entry,
    input logic        [NUM_CHANNELS-1:0] cp_sp_ready,

    // CHANNEL QUEUES
    input sp_push_t [NUM_CHANNELS-1:0][      SP_LANES-1:0] pack_queue_push,
    input logic     [NUM_CHANNELS-1:0][SP_QUEUE_CNT_W-1:0] queue_pack_free,

    // RESOURCES
    input logic pack_slots_valid,
    input logic [TENANT_W-1:0] pack_slots_tenant,
    input logic [NUM_DEST-1:0] pack_slots_pick_mask,
    input logic [NUM_DEST-1:0] pack_slots_credit_mask,
    input logic [NUM_DEST-1:0] pack_slots_unreserve_mask,
    input logic [NUM_DEST-1:0] pick_any,
    input logic [NUM_DEST-1:0] link_q,
    input logic [NUM_DEST-1:0][RANK_SLOTS-1:0] pool_q,
    input logic [NUM_DEST-1:0][SP_SLOT_CNT_W-1:0] free_count_q,
    input logic [NUM_DEST-1:0][SP_SLOT_CNT_W-1:0] res_count_q,
    input logic [NUM_TENANTS-1:0][NUM_DEST-1:0][SP_SLOT_CNT_W-1:0] picked_q,
    input logic [NUM_TENANTS-1:0][NUM_DEST-1:0][ResvWidth-1:0] resv_q,
    input logic [NUM_TENANTS-1:0][NUM_DEST-1:0][CREDIT_W-1:0] used_q,
    input logic [NUM_TENANTS-1:0][SP_MQUOTA_W-1:0] merge_used_q,
    input logic [NUM_DEST-1:0] return_valid,
    input logic [NUM_DEST-1:0][TENANT_W-1:0] return_tenant,
    input logic [NUM_DEST-1:0][CREDIT_W-1:0] return_count,

    // MERGE
    // verilator lint_off UNUSEDSIGNAL
    // The checks read the slot, the tenant and a few flags of the records.
    input logic                         mg_sp_slot_valid,
    input logic                         sp_mg_slot_take,
    input logic                         sp_mg_bag_start_valid,
    input bag_start_t                   sp_mg_bag_start,
    input logic                         sp_mg_bag_end_valid,
    input bag_end_t                     sp_mg_bag_end,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [NUM_TENANTS-1:0] sp_regs_tenant_idle,

    // DESCRIPTORS AND ORDER TRACE
    input logic [NUM_TENANTS-1:0][1:0] desc_live_q,
    input logic [SP_LANES-1:0] sp_mg_trace_valid
);

  sp_push_t [NUM_CHANNELS-1:0][SP_LANES-1:0] push;

  assign push = pack_queue_push;

  // BAG TRACKING
  logic [MERGE_SLOTS-1:0] open_slot_q;
  logic [MERGE_SLOTS-1:0][TENANT_W-1:0] slot_tenant_q;
  logic [MERGE_SLOTS-1:0] start_hit;
  logic [MERGE_SLOTS-1:0] end_hit;
  logic [NUM_TENANTS-1:0] tenant_open;

  // PUSH SUMMARY
  logic [NUM_CHANNELS-1:0][SP_QUEUE_CNT_W-1:0] push_count;
  logic [NUM_DEST-1:0] packet_open_push;  // a pushed entry that takes a credit
  logic [NUM_DEST-1:0] push_dest;
  logic [NUM_DEST-1:0] push_tenant_ok;

  always_comb begin
    packet_open_push = '0;
    push_dest = '0;
    push_tenant_ok = '1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      push_count[c] = '0;
      for (int l = 0; l < SP_LANES; l++) begin
        // verilator lint_off UNUSEDSIGNAL
        host_entry_t entry;
        // verilator lint_on UNUSEDSIGNAL
        logic [DEST_W-1:0] d;
        entry = push[c][l].entry;
        d = DEST_W'(c * RANKS_PER_CHANNEL) + DEST_W'(entry.rank);
        if (push[c][l].valid) begin
          push_count[c] = push_count[c] + 1'b1;
          push_dest[d]  = 1'b1;
          if ((entry.kind == ENTRY_ROW && entry.pkt_first) || entry.kind == ENTRY_END) begin
            packet_open_push[d] = 1'b1;
            if (entry.tenant != pack_slots_tenant) begin
              push_tenant_ok[d] = 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      start_hit[s] = sp_mg_bag_start_valid && int'(sp_mg_bag_start.merge_slot) == s;
      end_hit[s]   = sp_mg_bag_end_valid && int'(sp_mg_bag_end.merge_slot) == s;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_open[t] = 1'b0;
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        if (open_slot_q[s] && int'(slot_tenant_q[s]) == t) begin
          tenant_open[t] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_slot_q   <= '0;
      slot_tenant_q <= '0;
    end else begin
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        if (start_hit[s]) begin
          open_slot_q[s]   <= 1'b1;
          slot_tenant_q[s] <= sp_mg_bag_start.tenant;
        end else if (end_hit[s]) begin
          open_slot_q[s] <= 1'b0;
        end
      end
    end
  end

  // DESCRIPTOR FETCH HANDSHAKE
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sp_df_item_pop));

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sp_df_item_pop & ~df_sp_item_valid) == '0);

  // CHANNEL QUEUES
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) push_count[c] <= queue_pack_free[c]);

    a_queue_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_pack_free[c] <= SP_QUEUE_CNT_W'(SP_QUEUE_DEPTH));

    a_entry_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_cp_valid[c] && !cp_sp_ready[c] |=> sp_cp_valid[c] && $stable(sp_cp_entry[c]));

    for (genvar l = 0; l < SP_LANES; l++) begin : g_lane
      a_offset_packed :
      assert property (@(posedge clk) disable iff (!rst_n)
          push[c][l].valid |->
          int'(push[c][l].offset) <= l);
    end
  end

  // CREDITS, LINKS AND SLOT PICKS
  for (genvar d = 0; d < NUM_DEST; d++) begin : g_dest
    a_packet_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        packet_open_push[d] |-> pack_slots_valid && pack_slots_credit_mask[d] && push_tenant_ok[d]);

    a_credit_has_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_slots_valid && pack_slots_credit_mask[d] |-> packet_open_push[d]);

    a_credit_available :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_slots_valid && pack_slots_credit_mask[d] |->
        used_q[pack_slots_tenant][d] < regs_tenant_cfg[pack_slots_tenant].mbx_credits);

    a_push_link_up :
    assert property (@(posedge clk) disable iff (!rst_n) push_dest[d] |-> link_q[d]);

    a_pick_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_slots_valid && pack_slots_pick_mask[d] |-> pick_any[d] && res_count_q[d] != '0);

    a_pick_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_slots_valid && pack_slots_pick_mask[d] |-> resv_q[pack_slots_tenant][d] != '0);

    a_unreserve_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_slots_valid && pack_slots_unreserve_mask[d] |->
        resv_q[pack_slots_tenant][d] != '0 && res_count_q[d] != '0);

    a_credit_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        return_valid[d] |-> (CREDIT_W + 1)'(used_q[return_tenant[d]][d]) +
        (CREDIT_W + 1)'(pack_slots_valid && pack_slots_credit_mask[d] &&
        pack_slots_tenant == return_tenant[d]) >= (CREDIT_W + 1)'(return_count[d]));

    a_pool_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_count_q[d] == SP_SLOT_CNT_W'($countones(
        pool_q[d]
    )));

    a_reservations_fit :
    assert property (@(posedge clk) disable iff (!rst_n) res_count_q[d] <= free_count_q[d]);

    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
      a_credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          used_q[t][d] <= regs_tenant_cfg[t].mbx_credits);

      a_rank_quota :
      assert property (@(posedge clk) disable iff (!rst_n)
          (SP_SLOT_CNT_W + 1)'(picked_q[t][d]) + (SP_SLOT_CNT_W + 1)'(resv_q[t][d]) <=
          (SP_SLOT_CNT_W + 1)'(regs_tenant_cfg[t].rank_quota));
    end
  end

  // MERGE SLOTS
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) sp_mg_slot_take |-> mg_sp_slot_valid);

  a_start_with_take :
  assert property (@(posedge clk) disable iff (!rst_n) sp_mg_bag_start_valid == sp_mg_slot_take);

  a_start_closed_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_mg_bag_start_valid |-> !open_slot_q[sp_mg_bag_start.merge_slot]);

  a_end_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_mg_bag_end_valid |-> open_slot_q[sp_mg_bag_end.merge_slot]);

  a_end_empty_no_sources :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_mg_bag_end_valid && sp_mg_bag_end.empty |->
      sp_mg_bag_end.sources == '0 && !sp_mg_bag_end.abort_bag);

  a_end_sources :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_mg_bag_end_valid && !sp_mg_bag_end.empty && !sp_mg_bag_end.abort_bag |->
      sp_mg_bag_end.sources != '0);

  for (genvar l = 1; l < SP_LANES; l++) begin : g_trace_lane
    a_trace_packed :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_mg_trace_valid[l] |-> sp_mg_trace_valid[l-1]);
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_merge_tenant
    a_two_descriptors :
    assert property (@(posedge clk) disable iff (!rst_n) desc_live_q[t] <= 2'd2);

    a_merge_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_used_q[t] <= regs_tenant_cfg[t].merge_quota);

    a_idle_no_open_bag :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_regs_tenant_idle[t] |-> !tenant_open[t]);
  end

endmodule
