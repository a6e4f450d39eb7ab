// Splitter resources: rank slot pools, slot quotas, mailbox credits and merge quotas.
module cnmp_host_sp_slots
  import cnmp_pkg::*;
  import cnmp_host_sp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // verilator lint_off UNUSEDSIGNAL
    // Only the quotas and mailbox credits are used here.
    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // CHANNEL PORTS
    input logic [NUM_CHANNELS-1:0]                        cp_sp_credit_valid,
    input logic [NUM_CHANNELS-1:0]                        cp_sp_credit_rank,
    input logic [NUM_CHANNELS-1:0][         TENANT_W-1:0] cp_sp_credit_tenant,
    input logic [NUM_CHANNELS-1:0][         CREDIT_W-1:0] cp_sp_credit_count,
    input logic [NUM_CHANNELS-1:0]                        cp_sp_slot_free_valid,
    input logic [NUM_CHANNELS-1:0]                        cp_sp_slot_free_rank,
    input logic [NUM_CHANNELS-1:0][          RSLOT_W-1:0] cp_sp_slot_free_slot,
    input logic [NUM_CHANNELS-1:0][         TENANT_W-1:0] cp_sp_slot_free_tenant,
    input logic [NUM_CHANNELS-1:0][RANKS_PER_CHANNEL-1:0] cp_sp_link_up,

    // MERGE
    input logic                mg_sp_release_valid,
    input logic [TENANT_W-1:0] mg_sp_release_tenant,

    // SELECTION
    input  logic                                      sel_slots_reserve_valid,
    input  logic [   TENANT_W-1:0]                    sel_slots_reserve_tenant,
    input  logic                                      sel_slots_reserve_rank,
    input  logic [   NUM_DEST-1:0]                    sel_slots_reserve_mask,
    input  logic [NUM_TENANTS-1:0][SP_INFLIGHT_W-1:0] sel_slots_inflight,
    input  logic [NUM_TENANTS-1:0][     NUM_DEST-1:0] pack_slots_table_mask,
    output logic [NUM_TENANTS-1:0]                    slots_sel_idx_ok,
    output logic [NUM_TENANTS-1:0]                    slots_sel_bag_ok,
    output logic [NUM_TENANTS-1:0]                    slots_sel_merge_ok,

    // COMMIT
    input  logic                             pack_slots_valid,
    input  logic [TENANT_W-1:0]              pack_slots_tenant,
    input  logic [NUM_DEST-1:0]              pack_slots_pick_mask,
    input  logic [NUM_DEST-1:0]              pack_slots_credit_mask,
    input  logic [NUM_DEST-1:0]              pack_slots_unreserve_mask,
    output logic [NUM_DEST-1:0][RSLOT_W-1:0] slots_pack_pick_slot,
    output logic [NUM_DEST-1:0]              slots_link_up,
    output logic [NUM_DEST-1:0]              slots_pack_link_fall
);

  localparam int ResvWidth = 3;  // reservations of one tenant at one destination

  logic [NUM_DEST-1:0] link_now;
  logic [NUM_DEST-1:0] link_q;
  logic [NUM_DEST-1:0] link_rise;

  logic [NUM_DEST-1:0][RANK_SLOTS-1:0] pool_q;  // slot is free
  logic [NUM_DEST-1:0][SP_SLOT_CNT_W-1:0] free_count_q;
  logic [NUM_DEST-1:0][SP_SLOT_CNT_W-1:0] res_count_q;
  logic [NUM_TENANTS-1:0][NUM_DEST-1:0][SP_SLOT_CNT_W-1:0] picked_q;
  logic [NUM_TENANTS-1:0][NUM_DEST-1:0][ResvWidth-1:0] resv_q;
  logic [NUM_TENANTS-1:0][NUM_DEST-1:0][CREDIT_W-1:0] used_q;  // credits held
  logic [NUM_TENANTS-1:0][SP_MQUOTA_W-1:0] merge_used_q;

  logic [NUM_DEST-1:0] free_valid;
  logic [NUM_DEST-1:0][RSLOT_W-1:0] free_slot;
  logic [NUM_DEST-1:0][TENANT_W-1:0] free_tenant;
  logic [NUM_DEST-1:0] return_valid;
  logic [NUM_DEST-1:0][TENANT_W-1:0] return_tenant;
  logic [NUM_DEST-1:0][CREDIT_W-1:0] return_count;
  // verilator lint_off UNUSEDSIGNAL
  // A pick always finds a free slot because the bag reserved one, as the checker asserts.
  logic [NUM_DEST-1:0] pick_any;
  // verilator lint_on UNUSEDSIGNAL

  // LINK STATE
  always_comb begin
    for (int d = 0; d < NUM_DEST; d++) begin
      link_now[d] = cp_sp_link_up[d/RANKS_PER_CHANNEL][d%RANKS_PER_CHANNEL];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
    end else begin
      link_q <= link_now;
    end
  end

  assign link_rise = link_now & ~link_q;
  assign slots_pack_link_fall = link_q & ~link_now;
  assign slots_link_up = link_q;

  // RETURNS PER DESTINATION
  // Returns of a rank that is down belong to the old link and are dropped.
  always_comb begin
    for (int d = 0; d < NUM_DEST; d++) begin
      int c;
      c = d / RANKS_PER_CHANNEL;
      free_valid[d] = cp_sp_slot_free_valid[c] && link_q[d] &&
          (int'(cp_sp_slot_free_rank[c]) == d % RANKS_PER_CHANNEL);
      free_slot[d] = cp_sp_slot_free_slot[c];
      free_tenant[d] = cp_sp_slot_free_tenant[c];
      return_valid[d] = cp_sp_credit_valid[c] && link_q[d] &&
          (int'(cp_sp_credit_rank[c]) == d % RANKS_PER_CHANNEL);
      return_tenant[d] = cp_sp_credit_tenant[c];
      return_count[d] = cp_sp_credit_count[c];
    end
  end

  // SLOT PICK
  for (genvar d = 0; d < NUM_DEST; d++) begin : g_pick
    cnmp_prio_enc #(
        .N(RANK_SLOTS)
    ) u_pick_enc (
        .in_req   (pool_q[d]),
        .out_idx  (slots_pack_pick_slot[d]),
        .out_valid(pick_any[d])
    );
  end

  // POOLS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= '0;
      free_count_q <= '0;
    end else begin
      for (int d = 0; d < NUM_DEST; d++) begin
        logic pick;
        logic free;
        pick = pack_slots_valid && pack_slots_pick_mask[d];
        free = free_valid[d] && !pool_q[d][free_slot[d]];
        if (link_rise[d]) begin
          pool_q[d] <= '1;
          free_count_q[d] <= SP_SLOT_CNT_W'(RANK_SLOTS);
        end else if (pick || free) begin
          if (pick) begin
            pool_q[d][slots_pack_pick_slot[d]] <= 1'b0;
          end
          if (free) begin
            pool_q[d][free_slot[d]] <= 1'b1;
          end
          free_count_q[d] <= free_count_q[d] + SP_SLOT_CNT_W'(free) - SP_SLOT_CNT_W'(pick);
        end
      end
    end
  end

  // RESERVATIONS
  // A bag reserves a slot at every destination of its table when it is selected. The first
  // index for a destination turns the reservation into a picked slot, and the bag end returns
  // the reservations it did not use.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_count_q <= '0;
      resv_q <= '0;
      picked_q <= '0;
    end else begin
      for (int d = 0; d < NUM_DEST; d++) begin
        logic reserve;
        logic pick;
        logic unreserve;
        reserve = sel_slots_reserve_valid && sel_slots_reserve_rank && sel_slots_reserve_mask[d];
        pick = pack_slots_valid && pack_slots_pick_mask[d];
        unreserve = pack_slots_valid && pack_slots_unreserve_mask[d];
        if (reserve || pick || unreserve) begin
          res_count_q[d] <= res_count_q[d] + SP_SLOT_CNT_W'(reserve) - SP_SLOT_CNT_W'(pick)
              - SP_SLOT_CNT_W'(unreserve);
        end
        for (int t = 0; t < NUM_TENANTS; t++) begin
          logic t_reserve;
          logic t_pick;
          logic t_unreserve;
          logic t_free;
          t_reserve = reserve && int'(sel_slots_reserve_tenant) == t;
          t_pick = pick && int'(pack_slots_tenant) == t;
          t_unreserve = unreserve && int'(pack_slots_tenant) == t;
          t_free = free_valid[d] && int'(free_tenant[d]) == t && picked_q[t][d] != '0;
          if (t_reserve || t_pick || t_unreserve) begin
            resv_q[t][d] <= resv_q[t][d] + ResvWidth'(t_reserve) - ResvWidth'(t_pick)
                - ResvWidth'(t_unreserve);
          end
          if (link_rise[d]) begin
            picked_q[t][d] <= '0;
          end else if (t_pick || t_free) begin
            picked_q[t][d] <= picked_q[t][d] + SP_SLOT_CNT_W'(t_pick) - SP_SLOT_CNT_W'(t_free);
          end
        end
      end
    end
  end

  // CREDITS
  // Credits are kept as the number held, so MBX_CREDITS may be programmed after link up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      for (int d = 0; d < NUM_DEST; d++) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          logic take;
          logic give;
          take = pack_slots_valid && pack_slots_credit_mask[d] && int'(pack_slots_tenant) == t;
          give = return_valid[d] && int'(return_tenant[d]) == t;
          if (link_rise[d]) begin
            used_q[t][d] <= '0;
          end else if (take || give) begin
            used_q[t][d] <= used_q[t][d] + CREDIT_W'(take) - (give ? return_count[d] : '0);
          end
        end
      end
    end
  end

  // MERGE QUOTA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_used_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic take;
        logic give;
        take = sel_slots_reserve_valid && int'(sel_slots_reserve_tenant) == t;
        give = mg_sp_release_valid && int'(mg_sp_release_tenant) == t;
        if (take || give) begin
          merge_used_q[t] <= merge_used_q[t] + SP_MQUOTA_W'(take) - SP_MQUOTA_W'(give);
        end
      end
    end
  end

  // SELECTION CHECKS
  // An item makes at most one new packet per destination, counting its bag end, and one
  // credit per tenant and destination stays back for an end-only packet.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic idx_ok;
      logic bag_ok;
      idx_ok = 1'b1;
      bag_ok = 1'b1;
      for (int d = 0; d < NUM_DEST; d++) begin
        logic [CREDIT_W+1:0] need;
        logic [SP_SLOT_CNT_W:0] held;
        need = (CREDIT_W + 2)'(used_q[t][d]) + (CREDIT_W + 2)'(sel_slots_inflight[t]) +
            (CREDIT_W + 2)'(2);
        held = (SP_SLOT_CNT_W + 1)'(picked_q[t][d]) + (SP_SLOT_CNT_W + 1)'(resv_q[t][d]);
        if (pack_slots_table_mask[t][d]) begin
          if (!link_q[d] || need > (CREDIT_W + 2)'(regs_tenant_cfg[t].mbx_credits)) begin
            idx_ok = 1'b0;
          end
          if (!link_q[d] || free_count_q[d] <= res_count_q[d] ||
              held >= (SP_SLOT_CNT_W + 1)'(regs_tenant_cfg[t].rank_quota)) begin
            bag_ok = 1'b0;
          end
        end
      end
      slots_sel_idx_ok[t]   = idx_ok;
      slots_sel_bag_ok[t]   = bag_ok;
      slots_sel_merge_ok[t] = merge_used_q[t] < regs_tenant_cfg[t].merge_quota;
    end
  end

endmodule
