// Cover points of the host merge reducer test plan.
module cnmp_host_cover
  import cnmp_pkg::*;
#(
    parameter int CHANNELS = cnmp_pkg::NUM_CHANNELS,
    localparam int AllChannels = cnmp_pkg::NUM_CHANNELS,
    localparam int FirstCause = 1,
    localparam int LastCause = 13
) (
    input logic clk,
    input logic rst_n,

    // Only some fields of the structures are sampled.
    /* verilator lint_off UNUSEDSIGNAL */
    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,

    // DESCRIPTORS, BAGS AND INDICES
    input logic       [NUM_TENANTS-1:0] df_sp_item_valid,
    input host_item_t [NUM_TENANTS-1:0] df_sp_item,
    input logic       [NUM_TENANTS-1:0] sp_df_item_pop,
    input logic                         sp_mg_bag_start_valid,
    input bag_start_t                   sp_mg_bag_start,
    input logic                         sp_mg_bag_end_valid,
    input bag_end_t                     sp_mg_bag_end,
    input logic                         mg_sp_slot_valid,
    input logic       [    MSLOT_W-1:0] mg_sp_slot,
    input logic       [      GEN_W-1:0] mg_sp_gen,
    input logic                         sp_mg_slot_take,

    // RINGS
    input logic [NUM_TENANTS-1:0][31:0] df_regs_sq_head,
    input logic [NUM_TENANTS-1:0][31:0] mg_regs_cq_tail,
    input logic                         mg_regs_cpl_valid,
    input logic [     TENANT_W-1:0]     mg_regs_cpl_tenant,

    // CHANNEL PORTS AND MERGE
    input logic               [AllChannels-1:0]                  cp_mg_chunk_valid,
    input host_chunk_t        [AllChannels-1:0]                  cp_mg_chunk,
    input logic               [AllChannels-1:0]                  mg_cp_chunk_ready,
    input logic               [AllChannels-1:0][NUM_TENANTS-1:0] cp_regs_tenant_idle,
    input logic               [            2:0]                  mg_regs_stale_drop,
    input logic               [AllChannels-1:0]                  cp_mg_timeout_valid,
    input host_abort_report_t [AllChannels-1:0]                  cp_mg_timeout,
    input logic               [AllChannels-1:0]                  mg_cp_timeout_ready,

    // ERROR LOG
    input logic      df_regs_err_valid,
    input host_err_t df_regs_err,
    input logic      mg_regs_err_valid,
    input host_err_t mg_regs_err,

    // AXI MASTER
    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_wlast,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_rlast,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] m_axi_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  // OPS, FORMATS AND MODES
  // At most one accepted descriptor is taken in a cycle, so the lowest tenant is sampled.
  logic desc_take;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_info_t desc_info;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    desc_take = 1'b0;
    desc_info = '0;
    for (int t = NUM_TENANTS - 1; t >= 0; t--) begin
      if (df_sp_item_valid[t] && sp_df_item_pop[t] && (df_sp_item[t].kind == ITEM_DESC)
          && !df_sp_item[t].error) begin
        desc_take = 1'b1;
        desc_info = desc_info_t'(df_sp_item[t].info);
      end
    end
  end

  // The members that Verilator adds to a covergroup show as unused.
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_host_op_format @(posedge clk iff (rst_n && desc_take));
    op: coverpoint desc_info.op {bins sum = {OP_SUM}; bins wsum = {OP_WSUM}; bins mean = {OP_MEAN};}
    fmt: coverpoint desc_info.fmt {bins fp32 = {FMT_FP32}; bins fp16 = {FMT_FP16}; bins bf16 = {FMT_BF16}; bins int8 = {FMT_INT8}; bins int4 = {FMT_INT4};}
    mode: coverpoint desc_info.det {bins default_mode = {1'b0}; bins det = {1'b1};}
    dim: coverpoint desc_info.dim {bins dim16 = {16}; bins dim256 = {256};}
    op_fmt_mode: cross op, fmt, mode;
  endgroup

  covergroup cg_host_bag_length @(posedge clk iff (rst_n && sp_mg_bag_start_valid));
    length: coverpoint sp_mg_bag_start.length {bins empty = {0}; bins one = {1}; bins four = {4}; bins five = {5}; bins over_64 = {[65:65535]};}
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */

  cg_host_op_format op_format_cover = new();
  cg_host_bag_length bag_length_cover = new();

  // EMPTY BAGS AND REPEATED INDICES
  cp_empty_bag :
  cover property (@(posedge clk) disable iff (!rst_n) sp_mg_bag_end_valid && sp_mg_bag_end.empty);

  logic [NUM_TENANTS-1:0] repeat_in_item;
  logic [NUM_TENANTS-1:0][INDEX_W-1:0] last_index_q;
  logic [NUM_TENANTS-1:0] in_bag_q;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    /* verilator lint_off UNUSEDSIGNAL */
    host_item_t item;
    /* verilator lint_on UNUSEDSIGNAL */
    logic take_idx;

    assign item = df_sp_item[t];
    assign take_idx = df_sp_item_valid[t] && sp_df_item_pop[t] && (item.kind == ITEM_IDX);

    always_comb begin
      repeat_in_item[t] = 1'b0;
      for (int i = 0; i < 4; i++) begin
        if (take_idx && (i < int'(item.count))) begin
          if (in_bag_q[t] && (i == 0) && (item.index[0] == last_index_q[t])) repeat_in_item[t] = 1'b1;
          for (int j = 0; j < i; j++) begin
            if (item.index[j] == item.index[i]) repeat_in_item[t] = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_bag_q[t] <= 1'b0;
      end else if (take_idx) begin
        in_bag_q[t] <= !item.last;
      end
    end

    always_ff @(posedge clk) begin
      if (take_idx) last_index_q[t] <= item.index[item.count-3'd1];
    end
  end

  cp_repeat_index :
  cover property (@(posedge clk) disable iff (!rst_n) repeat_in_item != '0);

  // BAG SPREAD
  logic [$clog2(NUM_DEST+1)-1:0] bag_ranks;
  logic bag_written_end;

  assign bag_ranks = $bits(bag_ranks)'($countones(sp_mg_bag_end.sources));
  assign bag_written_end = sp_mg_bag_end_valid && !sp_mg_bag_end.empty && !sp_mg_bag_end.abort_bag;

  cp_bag_ranks_1 :
  cover property (@(posedge clk) disable iff (!rst_n) bag_written_end && (bag_ranks == $bits(bag_ranks)'(1)));

  cp_bag_ranks_2 :
  cover property (@(posedge clk) disable iff (!rst_n) bag_written_end && (bag_ranks == $bits(bag_ranks)'(2)));

  cp_bag_ranks_24 :
  cover property (@(posedge clk) disable iff (!rst_n) bag_written_end && (bag_ranks == $bits(bag_ranks)'(NUM_DEST)));

  // STALE GENERATION AND GENERATION WRAP
  cp_stale_gen_after_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) mg_regs_stale_drop != '0);

  logic [MERGE_SLOTS-1:0] slot_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
    end else if (mg_sp_slot_valid && sp_mg_slot_take) begin
      slot_used_q[mg_sp_slot] <= 1'b1;
    end
  end

  cp_generation_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      mg_sp_slot_valid && sp_mg_slot_take && (mg_sp_gen == '0) && slot_used_q[mg_sp_slot]);

  // TEARDOWN
  // Every channel of the build holds bags of the tenant when its teardown is set.
  logic [NUM_TENANTS-1:0] teardown_q;
  logic [NUM_TENANTS-1:0] teardown_all_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      teardown_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) teardown_q[t] <= regs_tenant_cfg[t].teardown;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      teardown_all_busy[t] = regs_tenant_cfg[t].teardown && !teardown_q[t];
      for (int c = 0; c < CHANNELS; c++) begin
        if (cp_regs_tenant_idle[c][t]) teardown_all_busy[t] = 1'b0;
      end
    end
  end

  cp_teardown_every_channel :
  cover property (@(posedge clk) disable iff (!rst_n) teardown_all_busy != '0);

  // RINGS
  logic [NUM_TENANTS-1:0][31:0] sq_head_q;
  logic [NUM_TENANTS-1:0][31:0] cq_tail_q;
  logic [NUM_TENANTS-1:0] sq_wrap;
  logic [NUM_TENANTS-1:0] cq_wrap;
  logic [NUM_TENANTS-1:0] cq_full;

  always_ff @(posedge clk) begin
    sq_head_q <= df_regs_sq_head;
    cq_tail_q <= mg_regs_cq_tail;
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_ring
    logic [31:0] sq_mask;
    logic [31:0] cq_mask;

    assign sq_mask = (32'd1 << regs_tenant_cfg[t].sq_log2) - 32'd1;
    assign cq_mask = (32'd1 << regs_tenant_cfg[t].cq_log2) - 32'd1;
    assign sq_wrap[t] = (df_regs_sq_head[t] != sq_head_q[t]) && (df_regs_sq_head[t] != '0)
        && ((df_regs_sq_head[t] & sq_mask) == '0);
    assign cq_wrap[t] = (mg_regs_cq_tail[t] != cq_tail_q[t]) && (mg_regs_cq_tail[t] != '0)
        && ((mg_regs_cq_tail[t] & cq_mask) == '0);
    assign cq_full[t] = (mg_regs_cq_tail[t] - regs_tenant_cfg[t].cq_head) == (cq_mask + 32'd1);
  end

  cp_submission_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) sq_wrap != '0);

  cp_completion_ring_phase_flip :
  cover property (@(posedge clk) disable iff (!rst_n) cq_wrap != '0);

  logic other_tenant_full;

  always_comb begin
    other_tenant_full = 1'b0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (cq_full[t] && (mg_regs_cpl_tenant != TENANT_W'(t))) other_tenant_full = 1'b1;
    end
  end

  cp_completion_ring_full_other_posts :
  cover property (@(posedge clk) disable iff (!rst_n) mg_regs_cpl_valid && other_tenant_full);

  // MERGE INPUT
  // Two chunks of one merge chunk offered in the same cycle. The merge may take them in later
  // cycles, so ready is not sampled.
  logic same_merge_chunk;

  always_comb begin
    same_merge_chunk = 1'b0;
    for (int a = 0; a < CHANNELS; a++) begin
      for (int b = 0; b < a; b++) begin
        if (cp_mg_chunk_valid[a] && cp_mg_chunk_valid[b]
            && (cp_mg_chunk[a].hdr.merge_slot == cp_mg_chunk[b].hdr.merge_slot)
            && (cp_mg_chunk[a].hdr.chunk == cp_mg_chunk[b].hdr.chunk)) begin
          same_merge_chunk = 1'b1;
        end
      end
    end
  end

  cp_two_chunks_one_merge_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) same_merge_chunk);

  // ABORT AGAINST A LAST CHUNK
  // The unread sources of each default-mode bag are kept here, so that the chunk that
  // completes a bag is known when the merge takes it. An abort meets that chunk when the
  // merge takes a timeout report or another source's flagged chunk of the bag, or the bag's
  // tenant starts its teardown, within MeetCycles cycles of it in either order.
  localparam int MeetCycles = 2;

  typedef struct packed {
    logic valid;
    logic [MSLOT_W-1:0] slot;
    logic [TENANT_W-1:0] tenant;
    logic [DEST_W-1:0] source;
  } bag_event_t;

  logic [MERGE_SLOTS-1:0][NUM_DEST-1:0] unread_q;
  logic [MERGE_SLOTS-1:0][GEN_W-1:0] slot_gen_q;
  logic [MERGE_SLOTS-1:0][TENANT_W-1:0] slot_tenant_q;
  logic [MERGE_SLOTS-1:0][CHUNK_W-1:0] slot_last_chunk_q;
  logic [MERGE_SLOTS-1:0] slot_det_q;
  logic [CHANNELS-1:0] chunk_take;
  logic [CHANNELS-1:0] chunk_tag_ok;
  logic [CHANNELS-1:0] source_done;
  bag_event_t [CHANNELS-1:0] last_now;
  bag_event_t [CHANNELS-1:0] flag_now;
  bag_event_t [CHANNELS-1:0] report_now;
  logic [NUM_TENANTS-1:0] teardown_start;
  bag_event_t [MeetCycles-1:0][CHANNELS-1:0] last_q;
  bag_event_t [MeetCycles-1:0][CHANNELS-1:0] flag_q;
  bag_event_t [MeetCycles-1:0][CHANNELS-1:0] report_q;
  logic [MeetCycles-1:0][NUM_TENANTS-1:0] teardown_start_q;
  logic abort_meets_last;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      host_chunk_t chunk;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [MSLOT_W-1:0] slot;
      chunk = cp_mg_chunk[c];
      slot = chunk.hdr.merge_slot;
      chunk_take[c] = cp_mg_chunk_valid[c] && mg_cp_chunk_ready[c];
      chunk_tag_ok[c] = chunk_take[c] && (chunk.hdr.rsp_type == RSP_CHUNK) && !chunk.hdr.term
          && !slot_det_q[slot] && (chunk.hdr.gen == slot_gen_q[slot])
          && (chunk.hdr.tenant == slot_tenant_q[slot]) && (chunk.source < DEST_W'(NUM_DEST))
          && unread_q[slot][chunk.source];
      source_done[c] = chunk_tag_ok[c] && !chunk.hdr.error && (chunk.hdr.chunk == slot_last_chunk_q[slot]);
    end

    // Two sources can finish one bag in the same cycle.
    for (int c = 0; c < CHANNELS; c++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      host_chunk_t chunk;
      host_abort_report_t report;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [MSLOT_W-1:0] slot;
      logic [NUM_DEST-1:0] finishing;
      logic report_ok;
      chunk = cp_mg_chunk[c];
      report = cp_mg_timeout[c];
      slot = chunk.hdr.merge_slot;
      finishing = '0;
      for (int d = 0; d < CHANNELS; d++) begin
        if (source_done[d] && (cp_mg_chunk[d].hdr.merge_slot == slot))
          finishing[cp_mg_chunk[d].source] = 1'b1;
      end
      report_ok = cp_mg_timeout_valid[c] && mg_cp_timeout_ready[c] && !slot_det_q[report.merge_slot]
          && (report.gen == slot_gen_q[report.merge_slot])
          && (report.tenant == slot_tenant_q[report.merge_slot])
          && (unread_q[report.merge_slot] != '0);
      last_now[c] = '{
          valid: source_done[c] && ((unread_q[slot] & ~finishing) == '0),
          slot: slot,
          tenant: chunk.hdr.tenant,
          source: chunk.source
      };
      flag_now[c] = '{
          valid: chunk_tag_ok[c] && chunk.hdr.error,
          slot: slot,
          tenant: chunk.hdr.tenant,
          source: chunk.source
      };
      report_now[c] = '{
          valid: report_ok,
          slot: report.merge_slot,
          tenant: report.tenant,
          source: report.source
      };
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      teardown_start[t] = regs_tenant_cfg[t].teardown && !teardown_q[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_q <= '0;
      last_q <= '0;
      flag_q <= '0;
      report_q <= '0;
      teardown_start_q <= '0;
    end else begin
      if (sp_mg_bag_start_valid) unread_q[sp_mg_bag_start.merge_slot] <= '0;
      if (sp_mg_bag_end_valid) begin
        unread_q[sp_mg_bag_end.merge_slot] <= (sp_mg_bag_end.empty || sp_mg_bag_end.abort_bag) ? '0
            : sp_mg_bag_end.sources;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (source_done[c] || flag_now[c].valid) begin
          unread_q[cp_mg_chunk[c].hdr.merge_slot][cp_mg_chunk[c].source] <= 1'b0;
        end
      end
      last_q <= {last_q[MeetCycles-2:0], last_now};
      flag_q <= {flag_q[MeetCycles-2:0], flag_now};
      report_q <= {report_q[MeetCycles-2:0], report_now};
      teardown_start_q <= {teardown_start_q[MeetCycles-2:0], teardown_start};
    end
  end

  always_ff @(posedge clk) begin
    if (sp_mg_bag_start_valid) begin
      slot_gen_q[sp_mg_bag_start.merge_slot] <= sp_mg_bag_start.gen;
      slot_tenant_q[sp_mg_bag_start.merge_slot] <= sp_mg_bag_start.tenant;
      slot_last_chunk_q[sp_mg_bag_start.merge_slot] <= CHUNK_W'((sp_mg_bag_start.dim >> 4) - 1'b1);
      slot_det_q[sp_mg_bag_start.merge_slot] <= sp_mg_bag_start.det;
    end
  end

  // The tenant of an event is used only against a teardown.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic meets(bag_event_t last, bag_event_t abort, logic other_source);
    return last.valid && abort.valid && (last.slot == abort.slot)
        && (!other_source || (last.source != abort.source));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Each last chunk is paired with aborts of its own cycle and the cycles before, and each
  // abort with the last chunks of the cycles before.
  always_comb begin
    abort_meets_last = 1'b0;
    for (int a = 0; a < CHANNELS; a++) begin
      for (int b = 0; b < CHANNELS; b++) begin
        if (meets(last_now[a], report_now[b], 1'b0) || meets(last_now[a], flag_now[b], 1'b1)) begin
          abort_meets_last = 1'b1;
        end
        for (int k = 0; k < MeetCycles; k++) begin
          logic abort_first;
          logic last_first;
          abort_first = meets(last_now[a], report_q[k][b], 1'b0) ||
              meets(last_now[a], flag_q[k][b], 1'b1);
          last_first = meets(last_q[k][a], report_now[b], 1'b0) ||
              meets(last_q[k][a], flag_now[b], 1'b1);
          if (abort_first || last_first) abort_meets_last = 1'b1;
        end
      end
      if (last_now[a].valid && teardown_start[last_now[a].tenant]) abort_meets_last = 1'b1;
      for (int k = 0; k < MeetCycles; k++) begin
        if ((last_now[a].valid && teardown_start_q[k][last_now[a].tenant])
            || (last_q[k][a].valid && teardown_start[last_q[k][a].tenant])) begin
          abort_meets_last = 1'b1;
        end
      end
    end
  end

  cp_abort_last_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) abort_meets_last);

  // ERROR CAUSES
  // Cause 11 never reaches the host log, because a rank counts a dropped packet only in its
  // own ERR_PROTOCOL. The rank's cover module counts it there.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LastCause:FirstCause] cause_logged;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = FirstCause; c <= LastCause; c++) begin : g_cause
    assign cause_logged[c] = (df_regs_err_valid && (df_regs_err.cause == cause_e'(c)))
        || (mg_regs_err_valid && (mg_regs_err.cause == cause_e'(c)));
  end

  cp_cause_bounds_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[1]);

  cp_cause_owner_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[2]);

  cp_cause_ecc_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[3]);

  cp_cause_timeout_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[4]);

  cp_cause_axi_rd_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[5]);

  cp_cause_axi_wr_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[6]);

  cp_cause_offsets_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[7]);

  cp_cause_bag_len_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[8]);

  cp_cause_teardown_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[9]);

  cp_cause_desc_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[10]);

  cp_cause_link_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[12]);

  cp_cause_abort_logged :
  cover property (@(posedge clk) disable iff (!rst_n) cause_logged[13]);

  // AXI
  // The host keeps rready high, so the memory's backpressure shows as stalls on AR, AW and W
  // and as R beats that come with gaps inside a burst.
  logic r_in_burst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_in_burst_q <= 1'b0;
    end else if (m_axi_rvalid && m_axi_rready) begin
      r_in_burst_q <= !m_axi_rlast;
    end
  end

  cp_axi_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);

  cp_axi_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);

  cp_axi_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);

  cp_axi_r_valid_gap :
  cover property (@(posedge clk) disable iff (!rst_n) r_in_burst_q && !m_axi_rvalid);

  // Write bursts whose last W beat was taken and whose B response is still due
  logic [7:0] b_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_due_q <= '0;
    end else begin
      b_due_q <= b_due_q + 8'(m_axi_wvalid && m_axi_wready && m_axi_wlast) - 8'(m_axi_bvalid && m_axi_bready);
    end
  end

  cp_axi_b_delayed :
  cover property (@(posedge clk) disable iff (!rst_n) (b_due_q != '0) && !m_axi_bvalid);

  cp_axi_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready);

  cp_axi_rresp_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);

  cp_axi_bresp_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);

endmodule
