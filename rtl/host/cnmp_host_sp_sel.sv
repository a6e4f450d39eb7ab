// Splitter tenant selection: weighted round robin over bags and the pop of head items.
module cnmp_host_sp_sel
  import cnmp_pkg::*;
  import cnmp_host_sp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // verilator lint_off UNUSEDSIGNAL
    // Only the weight and the teardown request are used here.
    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // DESCRIPTOR FETCH
    input  logic       [NUM_TENANTS-1:0] df_sp_item_valid,
    input  host_item_t [NUM_TENANTS-1:0] df_sp_item,
    output logic       [NUM_TENANTS-1:0] sp_df_item_pop,

    // COMPLETIONS
    input logic                mg_sp_cpl_valid,
    input logic [TENANT_W-1:0] mg_sp_cpl_tenant,

    // RESOURCES
    input  logic [NUM_TENANTS-1:0]                    slots_sel_idx_ok,
    input  logic [NUM_TENANTS-1:0]                    slots_sel_bag_ok,
    input  logic [NUM_TENANTS-1:0]                    slots_sel_merge_ok,
    input  logic [NUM_TENANTS-1:0][     NUM_DEST-1:0] pack_sel_table_mask,
    input  logic [NUM_TENANTS-1:0]                    pack_sel_det,
    input  logic [NUM_TENANTS-1:0]                    pack_sel_doom,
    input  logic [NUM_TENANTS-1:0][ SP_BAG_SEQ_W-1:0] pack_sel_doom_seq,
    input  logic [NUM_TENANTS-1:0]                    mg_sp_trace_full,
    output logic                                      sel_slots_reserve_valid,
    output logic [   TENANT_W-1:0]                    sel_slots_reserve_tenant,
    output logic                                      sel_slots_reserve_rank,
    output logic [   NUM_DEST-1:0]                    sel_slots_reserve_mask,
    output logic [NUM_TENANTS-1:0][SP_INFLIGHT_W-1:0] sel_slots_inflight,

    // PIPELINE
    input  logic                        pipe_advance,
    input  logic                        pack_sel_retire_valid,
    input  logic         [TENANT_W-1:0] pack_sel_retire_tenant,
    input  logic                        pack_sel_desc_done_valid,
    input  logic         [TENANT_W-1:0] pack_sel_desc_done_tenant,
    output logic                        sel_map_valid_s1,
    output sp_sel_item_t                sel_map_item_s1
);

  logic [NUM_TENANTS-1:0] desc_pending_q;  // descriptor selected and not yet committed
  logic [NUM_TENANTS-1:0][1:0] desc_live_q;  // descriptors selected and not yet completed
  logic [NUM_TENANTS-1:0] bag_live_q;  // bag selected and its last index not yet
  logic [NUM_TENANTS-1:0][SP_INFLIGHT_W-1:0] inflight_q;
  logic [NUM_TENANTS-1:0][SP_BAG_SEQ_W-1:0] bag_seq_q;
  logic [TENANT_W-1:0] cur_q;  // tenant of the last pop
  logic close_sent_q;
  logic [SP_STALL_W-1:0] stall_q;  // cycles since the last pop
  logic [NUM_TENANTS-1:0] doomed;  // the merge stopped the live bag

  logic [NUM_TENANTS-1:0] ready;
  logic [NUM_TENANTS-1:0] bag_skip;  // bag that takes no rank slot
  logic [NUM_TENANTS-1:0] bag_ends;  // item ends the bag at selection
  logic [NUM_TENANTS-1:0] arb_req;
  logic [NUM_TENANTS-1:0] arb_grant;
  logic [TENANT_W-1:0] arb_idx;
  logic arb_valid;
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] arb_weight;
  logic cur_lock;
  logic pop;
  host_item_t pop_item;

  logic [NUM_TENANTS-1:0] abort_req;
  logic [TENANT_W-1:0] abort_idx;
  logic abort_any;
  logic abort_token;
  logic close_token;
  logic token;
  logic [TENANT_W-1:0] token_tenant;

  // HEAD ITEM CHECKS
  // Items of a bag that the merge has stopped pass without credits or trace space, because
  // the commit stage ends the bag at the first of them.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      doomed[t] = pack_sel_doom[t] && pack_sel_doom_seq[t] == bag_seq_q[t] && bag_live_q[t];
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      // verilator lint_off UNUSEDSIGNAL
      host_item_t head;
      bag_info_t bag;
      // verilator lint_on UNUSEDSIGNAL
      logic teardown;
      head = df_sp_item[t];
      bag = bag_info_t'(head.info);
      teardown = regs_tenant_cfg[t].teardown;
      bag_skip[t] = head.error || bag.length == '0 || bag.length > 17'(BAG_LEN_MAX) || teardown;
      bag_ends[t] = 1'b0;
      ready[t] = 1'b0;
      case (head.kind)
        ITEM_DESC: begin
          ready[t] = !desc_pending_q[t] && desc_live_q[t] != 2'd2;
        end
        ITEM_BAG: begin
          ready[t] = !desc_pending_q[t] && slots_sel_merge_ok[t] &&
              (bag_skip[t] || slots_sel_bag_ok[t]);
          bag_ends[t] = bag_skip[t];
        end
        ITEM_IDX: begin
          ready[t] = !bag_live_q[t] || teardown || head.error || doomed[t] ||
              (slots_sel_idx_ok[t] && !(pack_sel_det[t] && mg_sp_trace_full[t]));
          bag_ends[t] = head.last || head.error || doomed[t];
        end
        default: begin
          ready[t] = 1'b1;
        end
      endcase
      ready[t] = ready[t] && df_sp_item_valid[t] && inflight_q[t] != '1;
      arb_weight[t] = regs_tenant_cfg[t].weight;
    end
  end

  // ARBITRATION
  // The tenant in the middle of a bag keeps the grant while it can go on, and a turn counts
  // bags, so the weighted arbiter advances only on items that end a bag.
  assign cur_lock = bag_live_q[cur_q] && ready[cur_q];

  always_comb begin
    arb_req = ready;
    if (cur_lock) begin
      arb_req = '0;
      arb_req[cur_q] = 1'b1;
    end
  end

  cnmp_arb_wrr #(
      .N       (NUM_TENANTS),
      .WEIGHT_W(WEIGHT_W)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (arb_req),
      .in_weight    (arb_weight),
      .in_advance   (pipe_advance && bag_ends[arb_idx]),
      .out_grant    (arb_grant),
      .out_grant_idx(arb_idx),
      .out_valid    (arb_valid)
  );

  assign pop = arb_valid && pipe_advance;
  assign sp_df_item_pop = pop ? arb_grant : '0;
  assign pop_item = df_sp_item[arb_idx];

  // TOKENS
  // With no item to take, a stalled tenant's open packets are closed so that they can be
  // sent and their credits come back, and a tenant under teardown gets its bag aborted.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      abort_req[t] = (regs_tenant_cfg[t].teardown || doomed[t]) && bag_live_q[t] &&
          inflight_q[t] != '1;
    end
  end

  cnmp_prio_enc #(
      .N(NUM_TENANTS)
  ) u_abort_enc (
      .in_req   (abort_req),
      .out_idx  (abort_idx),
      .out_valid(abort_any)
  );

  assign abort_token = !arb_valid && pipe_advance && abort_any;
  // A bag held up for any reason has its open packets closed, at once when its next item waits
  // for resources and after a few cycles when the item has not arrived.
  assign close_token = !arb_valid && pipe_advance && !abort_any && !close_sent_q &&
      bag_live_q[cur_q] && (df_sp_item_valid[cur_q] || stall_q == '1) &&
      inflight_q[cur_q] != '1;
  assign token = abort_token || close_token;
  assign token_tenant = abort_token ? abort_idx : cur_q;

  // RESERVATIONS
  assign sel_slots_reserve_valid = pop && pop_item.kind == ITEM_BAG;
  assign sel_slots_reserve_tenant = arb_idx;
  assign sel_slots_reserve_rank = !bag_skip[arb_idx];
  assign sel_slots_reserve_mask = pack_sel_table_mask[arb_idx];
  assign sel_slots_inflight = inflight_q;

  // TENANT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_pending_q <= '0;
      desc_live_q <= '0;
      bag_live_q <= '0;
      bag_seq_q <= '0;
      inflight_q <= '0;
      cur_q <= '0;
      close_sent_q <= 1'b0;
      stall_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic enter;
        logic leave;
        logic desc_in;
        logic desc_out;
        enter = (pop && int'(arb_idx) == t) || (token && int'(token_tenant) == t);
        leave = pack_sel_retire_valid && int'(pack_sel_retire_tenant) == t;
        if (enter || leave) begin
          inflight_q[t] <= inflight_q[t] + SP_INFLIGHT_W'(enter) - SP_INFLIGHT_W'(leave);
        end
        desc_in = pop && int'(arb_idx) == t && pop_item.kind == ITEM_DESC;
        desc_out = mg_sp_cpl_valid && int'(mg_sp_cpl_tenant) == t;
        if (desc_in || desc_out) begin
          desc_live_q[t] <= desc_live_q[t] + 2'(desc_in) - 2'(desc_out);
        end
        if (desc_in) begin
          desc_pending_q[t] <= 1'b1;
        end else if (pack_sel_desc_done_valid && int'(pack_sel_desc_done_tenant) == t) begin
          desc_pending_q[t] <= 1'b0;
        end
        if (pop && int'(arb_idx) == t && pop_item.kind == ITEM_BAG) begin
          bag_seq_q[t]  <= bag_seq_q[t] + 1'b1;
          bag_live_q[t] <= !bag_skip[t];
        end else if (pop && int'(arb_idx) == t && bag_ends[t]) begin
          bag_live_q[t] <= 1'b0;
        end else if (abort_token && int'(abort_idx) == t) begin
          bag_live_q[t] <= 1'b0;
        end
      end
      if (pop) begin
        cur_q <= arb_idx;
        close_sent_q <= 1'b0;
      end else if (close_token) begin
        close_sent_q <= 1'b1;
      end
      if (pop) begin
        stall_q <= '0;
      end else if (stall_q != '1) begin
        stall_q <= stall_q + 1'b1;
      end
    end
  end

  // STAGE 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_map_valid_s1 <= 1'b0;
    end else if (pipe_advance) begin
      sel_map_valid_s1 <= pop || token;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance && (pop || token)) begin
      sel_map_item_s1.ctrl.op <= pop ? sp_op_e'({1'b0, pop_item.kind}) :
          (abort_token ? SP_OP_ABORT : SP_OP_CLOSE);
      sel_map_item_s1.ctrl.tenant <= pop ? arb_idx : token_tenant;
      sel_map_item_s1.ctrl.error <= pop && pop_item.error;
      sel_map_item_s1.ctrl.cause <= pop ? pop_item.cause : CAUSE_TEARDOWN;
      sel_map_item_s1.ctrl.count <= pop ? pop_item.count : '0;
      sel_map_item_s1.ctrl.last <= pop && pop_item.last;
      sel_map_item_s1.ctrl.bag_seq <= (pop && pop_item.kind == ITEM_BAG) ? bag_seq_q[arb_idx] + 1'b1 :
          bag_seq_q[pop ? arb_idx : token_tenant];
      sel_map_item_s1.ctrl.reserved <= sel_slots_reserve_valid && sel_slots_reserve_rank;
      sel_map_item_s1.ctrl.res_mask <= (sel_slots_reserve_valid && sel_slots_reserve_rank) ?
          sel_slots_reserve_mask : '0;
      sel_map_item_s1.index <= pop_item.index;
      sel_map_item_s1.weight <= pop_item.weight;
      sel_map_item_s1.info <= pop_item.info;
    end
  end

endmodule
