// Merge reducer unit test against the reference model, with splitter, port and AXI models.
module tb_host_merge;

  import cnmp_pkg::*;
  import cnmp_model_pkg::*;

  localparam int TraceLanes = 4;
  localparam int StallCycles = 20000;
  // The merge holds handed-over chunks in a buffer per port and decides an abort against a
  // chunk by the order in which it handles them, which the ports do not see. A source whose
  // last chunk was handed over this many cycles or fewer on either side of the aborting
  // chunk, or before another aborting event, may therefore count as read or unread.
  localparam int AbortSettle = 64;
  localparam longint unsigned OutBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned CqRegion = 64'h0000_0002_0000_0000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  host_cfg_t regs_cfg;
  host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg;
  logic [NUM_TENANTS-1:0][31:0] mg_regs_cq_tail;
  logic mg_regs_err_valid;
  host_err_t mg_regs_err;
  logic mg_regs_cpl_valid;
  logic [TENANT_W-1:0] mg_regs_cpl_tenant;
  logic mg_regs_bag_done_valid;
  logic mg_regs_bag_abort_valid;
  logic [TENANT_W-1:0] mg_regs_bag_tenant;
  logic mg_regs_unsent_valid;
  logic [TENANT_W-1:0] mg_regs_unsent_tenant;
  logic [31:0] mg_regs_unsent_bags;
  cause_e mg_regs_unsent_cause;
  logic [2:0] mg_regs_stale_drop;
  logic [NUM_TENANTS-1:0] mg_regs_tenant_idle;
  logic mg_sp_slot_valid;
  logic [MSLOT_W-1:0] mg_sp_slot;
  logic [GEN_W-1:0] mg_sp_gen;
  logic sp_mg_slot_take;
  logic sp_mg_bag_start_valid;
  bag_start_t sp_mg_bag_start;
  logic sp_mg_bag_end_valid;
  bag_end_t sp_mg_bag_end;
  logic sp_mg_desc_valid;
  desc_track_t sp_mg_desc;
  logic mg_sp_release_valid;
  logic [TENANT_W-1:0] mg_sp_release_tenant;
  logic mg_sp_stop_valid;
  logic [TENANT_W-1:0] mg_sp_stop_tenant;
  logic [MSLOT_W-1:0] mg_sp_stop_slot;
  logic [TraceLanes-1:0] sp_mg_trace_valid;
  logic [TraceLanes-1:0][TENANT_W-1:0] sp_mg_trace_tenant;
  logic [TraceLanes-1:0][DEST_W-1:0] sp_mg_trace_dest;
  logic [TraceLanes-1:0][RSLOT_W-1:0] sp_mg_trace_slot;
  logic [NUM_TENANTS-1:0] mg_sp_trace_full;
  logic mg_df_cpl_valid;
  logic [TENANT_W-1:0] mg_df_cpl_tenant;
  logic [NUM_CHANNELS-1:0] cp_mg_chunk_valid;
  host_chunk_t [NUM_CHANNELS-1:0] cp_mg_chunk;
  logic [NUM_CHANNELS-1:0] mg_cp_chunk_ready;
  logic [NUM_CHANNELS-1:0] cp_mg_timeout_valid;
  host_abort_report_t [NUM_CHANNELS-1:0] cp_mg_timeout;
  logic [NUM_CHANNELS-1:0] mg_cp_timeout_ready;
  logic mg_cp_abort_valid;
  host_abort_t mg_cp_abort;
  logic [NUM_CHANNELS-1:0] cp_mg_abort_ack;
  logic [NUM_DEST-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms;
  logic mg_cp_term_grant_valid;
  logic [DEST_W-1:0] mg_cp_term_grant_dest;
  logic [RSLOT_W-1:0] mg_cp_term_grant_slot;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  cnmp_host_merge u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cfg               (regs_cfg),
      .regs_tenant_cfg        (regs_tenant_cfg),
      .mg_regs_cq_tail        (mg_regs_cq_tail),
      .mg_regs_err_valid      (mg_regs_err_valid),
      .mg_regs_err            (mg_regs_err),
      .mg_regs_cpl_valid      (mg_regs_cpl_valid),
      .mg_regs_cpl_tenant     (mg_regs_cpl_tenant),
      .mg_regs_bag_done_valid (mg_regs_bag_done_valid),
      .mg_regs_bag_abort_valid(mg_regs_bag_abort_valid),
      .mg_regs_bag_tenant     (mg_regs_bag_tenant),
      .mg_regs_unsent_valid   (mg_regs_unsent_valid),
      .mg_regs_unsent_tenant  (mg_regs_unsent_tenant),
      .mg_regs_unsent_bags    (mg_regs_unsent_bags),
      .mg_regs_unsent_cause   (mg_regs_unsent_cause),
      .mg_regs_stale_drop     (mg_regs_stale_drop),
      .mg_regs_tenant_idle    (mg_regs_tenant_idle),
      .mg_sp_slot_valid       (mg_sp_slot_valid),
      .mg_sp_slot             (mg_sp_slot),
      .mg_sp_gen              (mg_sp_gen),
      .sp_mg_slot_take        (sp_mg_slot_take),
      .sp_mg_bag_start_valid  (sp_mg_bag_start_valid),
      .sp_mg_bag_start        (sp_mg_bag_start),
      .sp_mg_bag_end_valid    (sp_mg_bag_end_valid),
      .sp_mg_bag_end          (sp_mg_bag_end),
      .sp_mg_desc_valid       (sp_mg_desc_valid),
      .sp_mg_desc             (sp_mg_desc),
      .mg_sp_release_valid    (mg_sp_release_valid),
      .mg_sp_release_tenant   (mg_sp_release_tenant),
      .mg_sp_stop_valid       (mg_sp_stop_valid),
      .mg_sp_stop_tenant      (mg_sp_stop_tenant),
      .mg_sp_stop_slot        (mg_sp_stop_slot),
      .sp_mg_trace_valid      (sp_mg_trace_valid),
      .sp_mg_trace_tenant     (sp_mg_trace_tenant),
      .sp_mg_trace_dest       (sp_mg_trace_dest),
      .sp_mg_trace_slot       (sp_mg_trace_slot),
      .mg_sp_trace_full       (mg_sp_trace_full),
      .mg_df_cpl_valid        (mg_df_cpl_valid),
      .mg_df_cpl_tenant       (mg_df_cpl_tenant),
      .cp_mg_chunk_valid      (cp_mg_chunk_valid),
      .cp_mg_chunk            (cp_mg_chunk),
      .mg_cp_chunk_ready      (mg_cp_chunk_ready),
      .cp_mg_timeout_valid    (cp_mg_timeout_valid),
      .cp_mg_timeout          (cp_mg_timeout),
      .mg_cp_timeout_ready    (mg_cp_timeout_ready),
      .mg_cp_abort_valid      (mg_cp_abort_valid),
      .mg_cp_abort            (mg_cp_abort),
      .cp_mg_abort_ack        (cp_mg_abort_ack),
      .cp_mg_terms            (cp_mg_terms),
      .mg_cp_term_grant_valid (mg_cp_term_grant_valid),
      .mg_cp_term_grant_dest  (mg_cp_term_grant_dest),
      .mg_cp_term_grant_slot  (mg_cp_term_grant_slot),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready)
  );

  // RECORDS
  typedef class mg_desc;

  class mg_bag;
    int id = 0;
    mg_desc desc = null;
    int tenant = 0;
    int number = 0;
    bit desc_slot = '0;
    int slot = 0;
    int gen = 0;
    op_e op = OP_SUM;
    bit det = '0;
    int dim = 0;
    int length = 0;
    longint unsigned out_addr = 0;
    bit empty = '0;
    logic [NUM_DEST-1:0] sources = '0;

    // recipe, filled in at bag start
    int want_sources = 0;  // 0 for an empty bag
    int indices = 0;  // when not zero, this many indices on random destinations
    int min_terms = 0;
    int max_terms = 0;
    int special_pml = 0;  // special values per thousand elements
    logic [NUM_DEST-1:0] force_sources = '0;  // exactly these sources when not zero

    cnmp_term_q src_terms[NUM_DEST];
    fp32_vec_t partial[NUM_DEST];
    cnmp_term_q all_terms;
    int trace_dest[$];  // deterministic: destination of each index in order
    int rslot[NUM_DEST];
    int trace_written = 0;
    int trace_period = 0;  // cycles between trace writes
    longint trace_next = 0;
    int term_at_dest[NUM_DEST];  // terms of the bag at each destination
    int det_granted = 0;
    int det_open_chunks = 0;  // chunks of the granted term not yet handshaked
    longint det_ready_from = -1;  // first cycle its next term could be granted

    // injected events
    int flag_source = 0;
    int flag_chunk = 0;
    int flag_term = 0;  // deterministic: index position of the flagged term
    cause_e flag_cause = CAUSE_NONE;
    int timeout_source = 0;
    cause_e timeout_cause = CAUSE_NONE;
    int timeout_after_terms = 0;  // deterministic: report once this many terms are granted
    int bresp_burst = 0;
    bit split_abort = '0;
    cause_e split_cause = CAUSE_NONE;
    int split_dest = 0;
    int split_after_trace = 0;  // deterministic: end with the abort after this many entries
    bit hold_streams = '0;
    bit stale_before = '0;  // stale chunks offered ahead of the real ones
    bit repeat_chunks = '0;
    bit repeat_last_term = '0;  // deterministic: a term's last chunk again inside the next term
    bit early_chunk = '0;  // a chunk offered before the bag end, held until taken
    bit early_taken = '0;
    longint end_release = 0;

    // expectation
    bit want_written = '0;
    logic [15:0] abort_causes = '0;
    int want_dest = 0;  // destination of the error record, -1 for none
    cnmp_sum_ref sum_ref = null;
    fp32_vec_t expect_value;  // bit-exact value where the order is fixed
    bit exact_valid = '0;

    // seen
    bit started = '0;
    bit ended = '0;
    bit stopped = '0;
    bit abort_seen = '0;
    bit acks_done = '0;
    bit logged = '0;
    bit written = '0;
    bit resolved = '0;
    longint start_cycle = 0;
    longint end_cycle = 0;
    longint abort_cycle = 0;
    longint trigger = -1;  // cycle of the event that aborts the bag
    bit trigger_chunk = '0;  // the event is a flagged chunk, which waits in a buffer too
    logic [NUM_CHANNELS-1:0] acks_pending = '0;
    int chunks_left[NUM_DEST];
    longint src_done[NUM_DEST];
    int lines = 0;
    int lines_b = 0;
    bit b_error = '0;
    cause_e log_cause = CAUSE_NONE;

    function new();
      flag_source = -1;
      flag_term = -1;
      timeout_source = -1;
      timeout_after_terms = 0;
      bresp_burst = -1;
      split_dest = -1;
      split_after_trace = -1;
      want_dest = -1;
      want_written = 1'b1;
      abort_causes = '0;
      min_terms = 1;
      max_terms = 4;
      want_sources = 2;
      trace_period = 1;
      for (int d = 0; d < NUM_DEST; d++) begin
        rslot[d] = -1;
        src_done[d] = -1;
        chunks_left[d] = 0;
        term_at_dest[d] = 0;
      end
    endfunction
  endclass

  class mg_desc;
    int tenant = 0;
    int seq = 0;  // descriptor number within the tenant
    bit slot = '0;
    logic [15:0] tag = '0;
    int desc_index = 0;
    int total = 0;
    op_e op = OP_SUM;
    bit det = '0;
    int dim = 0;
    longint unsigned out_ptr = 0;
    bit refused = '0;
    bit axi_rd = '0;  // dispatch stops after bag stop_after with an AXI read error
    int stop_after = 0;
    bit torn = '0;  // ended early by a teardown
    mg_bag bags[$];  // planned bags, dispatched in order
    int dispatched = 0;
    bit record_queued = '0;
    bit record_sent = '0;
    longint record_cycle = 0;
    bit posted = '0;
    int cpl_number = 0;  // completion entry number of the tenant
    bit cpl_b_error = '0;
    bit unsent_seen = '0;
    cpl_status_e rec_status = CPL_OK;
    cause_e rec_cause = CAUSE_NONE;
    function new();
      stop_after = -1;
    endfunction
  endclass

  typedef struct {
    host_chunk_t chunk;
    bit stale;  // deliberately stale, the tag check must drop it
  } port_chunk_t;

  class mg_stream;
    mg_bag bag = null;
    int source = 0;
    bit term = '0;
    longint ready_at = 0;
    port_chunk_t chunks[$];
  endclass

  typedef struct {
    host_abort_report_t report;
    longint ready_at;
    bit stale;
  } timeout_item_t;

  typedef struct {
    int kind;  // 0 vector, 1 completion entry
    mg_bag bag;
    mg_desc desc;
    longint unsigned addr;
    int beats;
    int got;
    int burst;  // burst number within the vector
    logic [1:0] resp;
    longint due;
  } aw_item_t;

  // STATE
  string scenario;
  int seed;
  int errors;
  longint cycle;
  longint last_progress;
  bit model_on;
  mg_desc prog[NUM_TENANTS][$];
  mg_bag bags_all[$];
  mg_bag slot_bags[MERGE_SLOTS][$];  // unresolved bags per merge slot, oldest first
  int last_gen[MERGE_SLOTS];

  // splitter model
  int sp_desc_ptr[NUM_TENANTS];
  mg_bag sp_open[NUM_TENANTS];
  int sp_held[NUM_TENANTS];
  int sp_taken[NUM_TENANTS];
  int sp_released[NUM_TENANTS];
  int df_cpl_seen[NUM_TENANTS];
  int merge_quota[NUM_TENANTS];
  longint sp_next_start[NUM_TENANTS];
  int sp_gap_max;
  int sp_end_delay_max;
  int sp_rr;
  bit sp_teardown[NUM_TENANTS];
  longint dispatch_stop;
  mg_bag end_q[$];
  mg_desc record_q[$];
  int desc_index_next[NUM_TENANTS];

  // port model
  mg_stream port_q[NUM_CHANNELS][$];
  bit port_hold[NUM_CHANNELS];
  port_chunk_t port_cur[NUM_CHANNELS];
  mg_stream port_cur_stream[NUM_CHANNELS];
  longint port_recent_cycle[NUM_CHANNELS][$];  // last handshakes, newest last
  int port_recent_tenant[NUM_CHANNELS][$];
  int port_offer_pct;
  int src_delay_min;
  int src_delay_max;
  int grant_delay_max;
  int ack_delay_max;
  timeout_item_t timeout_q[NUM_CHANNELS][$];
  longint ack_due[NUM_CHANNELS];
  mg_bag ack_bag[NUM_CHANNELS];
  mg_bag fence_bag;

  // deterministic terms at the ranks
  mg_bag rs_bag[NUM_DEST][RANK_SLOTS];
  int rs_made[NUM_DEST][RANK_SLOTS];  // terms made available
  int rs_granted[NUM_DEST][RANK_SLOTS];
  int rs_read[NUM_DEST][RANK_SLOTS];  // terms fully handed to the merge
  int rs_total[NUM_DEST][RANK_SLOTS];
  longint rs_ready_at[NUM_DEST][RANK_SLOTS];
  int rs_active[$];  // dest * RANK_SLOTS + slot
  int term_delay_max;
  int rslot_next[NUM_DEST];
  longint dest_closed_until[NUM_DEST];  // no term is made before this cycle
  int wait_watch_dest;  // terms whose wait for a grant is measured, -1 for none
  longint wait_watch_to;
  longint ready_wait_max;

  // AXI model
  aw_item_t aw_q[$];
  aw_item_t b_q[$];
  logic [AXI_DATA_W-1:0] w_early[$];
  bit w_early_last[$];
  logic [AXI_DATA_W-1:0] mem[longint unsigned];
  int mem_writes[longint unsigned];
  mg_bag line_bag[longint unsigned];
  int aw_ready_pct;
  int w_ready_pct;
  int b_delay_max;
  bit b_hold;
  aw_item_t b_cur;
  int cq_log2[NUM_TENANTS];
  int cq_head[NUM_TENANTS];
  int cq_aw[NUM_TENANTS];  // completion entries whose AW was taken
  int cq_b[NUM_TENANTS];
  int cq_consume_delay[NUM_TENANTS];
  longint cq_consume_at[NUM_TENANTS];
  bit cq_consumer_on[NUM_TENANTS];
  int cpl_b_errors_pending[NUM_TENANTS];
  mg_desc cpl_bad[NUM_TENANTS][$];  // completion entries flagged for a B error
  int cpl_err_number[NUM_TENANTS];  // entry number to answer with an error, or -1

  // counters
  longint chunks_taken;
  longint chunks_stale_sent;
  longint chunks_maybe_drop;
  longint stale_drops;
  int bags_done_cnt[NUM_TENANTS];
  int bags_abort_cnt[NUM_TENANTS];
  int regs_cpl_cnt[NUM_TENANTS];
  int stops_seen;
  int aborts_seen;
  int grants_seen;
  longint wait_cycles;
  longint same_addr_wait;
  longint addr_seen[longint];  // (slot, chunk) to last handshake cycle
  bit rate_on;
  longint rate_from;
  longint rate_to;
  longint rate_chunks;
  longint rate_waits;
  longint rate_same_addr;
  longint rate_idle_ports;
  longint rate_lane_lost;
  longint rate_lane_same;

  // REPORTING
  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic string bag_name(mg_bag b);
    /* verilator no_inline_task */
    return $sformatf("bag %0d (tenant %0d desc %0d bag %0d slot %0d gen %0d %s dim %0d)", b.id,
                     b.tenant, b.desc.seq, b.number, b.slot, b.gen, b.det ? "det" : "default",
                     b.dim);
  endfunction

  // VALUES
  function automatic fp32_t rand_fp32(int special_pml);
    /* verilator no_inline_task */
    logic [31:0] v;
    if (special_pml > 0 && $urandom_range(999, 0) < special_pml) begin
      case ($urandom_range(5, 0))
        0: v = 32'h0000_0000;
        1: v = 32'h8000_0000;
        2: v = {1'($urandom), 8'h00, 23'($urandom)};
        3: v = 32'h7F80_0000;
        4: v = 32'hFF80_0000;
        default: v = 32'h7FC0_0000;
      endcase
    end else begin
      v = {1'($urandom), 8'(119 + $urandom_range(16, 0)), 23'($urandom)};
    end
    return v;
  endfunction

  function automatic cnmp_term make_term(int position, int dest, int dim, int special_pml);
    /* verilator no_inline_task */
    cnmp_term t = new;
    t.position = position;
    t.weighted = 1'b0;
    t.weight = 32'h3F80_0000;
    t.poison = 1'b0;
    t.cause = CAUSE_NONE;
    t.local_row = '0;
    t.dest = dest;
    t.x = new[dim];
    t.p = new[dim];
    t.exact = new[dim];
    for (int e = 0; e < dim; e++) begin
      t.p[e] = rand_fp32(special_pml);
      t.x[e] = t.p[e];
      t.exact[e] = fp32_to_real(t.p[e]);
    end
    return t;
  endfunction

  // Sources and terms of a bag, and the value the model expects.
  function automatic void fill_bag(mg_bag b);
    logic [NUM_DEST-1:0] srcs;
    int pos;
    b.sources = '0;
    b.all_terms.delete();
    b.trace_dest.delete();
    b.length = 0;
    if (b.want_sources == 0 && b.force_sources == '0 && b.indices == 0) begin
      b.empty = !b.split_abort;
      b.sum_ref = new(b.all_terms, b.dim, 1);
      b.expect_value = new[b.dim];
      foreach (b.expect_value[e]) b.expect_value[e] = 32'h0;
      b.exact_valid = 1'b1;
      return;
    end

    srcs = b.force_sources;
    if (b.indices > 0) begin
      for (int j = 0; j < b.indices; j++) b.trace_dest.push_back($urandom_range(NUM_DEST - 1, 0));
      foreach (b.trace_dest[j]) srcs[b.trace_dest[j]] = 1'b1;
    end else if (srcs == '0) begin
      while ($countones(srcs) < b.want_sources) srcs[$urandom_range(NUM_DEST - 1, 0)] = 1'b1;
    end
    b.sources = srcs;
    pos = 0;

    if (!b.det) begin
      for (int d = 0; d < NUM_DEST; d++) begin
        int n;
        if (!srcs[d]) continue;
        n = $urandom_range(b.max_terms, b.min_terms);
        if (b.indices > 0) begin
          n = 0;
          foreach (b.trace_dest[j]) if (b.trace_dest[j] == d) n++;
        end
        b.src_terms[d].delete();
        for (int j = 0; j < n; j++) begin
          cnmp_term t = make_term(pos, d, b.dim, b.special_pml);
          b.src_terms[d].push_back(t);
          b.all_terms.push_back(t);
          pos++;
        end
        b.partial[d] = fold_terms(b.src_terms[d], b.dim);
      end
      b.length = pos;
      b.trace_dest.delete();
    end else if (b.indices > 0) begin
      foreach (b.trace_dest[j]) begin
        cnmp_term t = make_term(j, b.trace_dest[j], b.dim, b.special_pml);
        b.all_terms.push_back(t);
      end
      b.length = b.indices;
    end else begin
      int dests[$];
      int n;
      for (int d = 0; d < NUM_DEST; d++) if (srcs[d]) dests.push_back(d);
      n = $urandom_range(b.max_terms, b.min_terms);
      if (n < dests.size()) n = dests.size();
      // every chosen destination gets at least one index
      for (int j = 0; j < n; j++) begin
        int d = j < dests.size() ? dests[j] : dests[$urandom_range(dests.size() - 1, 0)];
        b.trace_dest.push_back(d);
      end
      b.trace_dest.shuffle();
      foreach (b.trace_dest[j]) begin
        cnmp_term t = make_term(j, b.trace_dest[j], b.dim, b.special_pml);
        b.all_terms.push_back(t);
      end
      b.length = n;
    end

    b.sum_ref = new(b.all_terms, b.dim, b.op == OP_MEAN ? b.length : 1);
    b.exact_valid = 1'b0;
    if (b.det) begin
      b.expect_value = chain_terms(b.all_terms, b.dim);
      b.exact_valid = 1'b1;
    end else if ($countones(srcs) <= 2) begin
      // With one or two partials per element the result does not depend on their order.
      int first = -1;
      b.expect_value = new[b.dim];
      for (int d = 0; d < NUM_DEST; d++) begin
        if (!srcs[d]) continue;
        if (first < 0) begin
          foreach (b.expect_value[e]) b.expect_value[e] = fp32_canon(b.partial[d][e]);
          first = d;
        end else begin
          foreach (b.expect_value[e]) b.expect_value[e] = fp32_add(b.expect_value[e], b.partial[d][e]);
        end
      end
      b.exact_valid = 1'b1;
    end
    if (b.exact_valid && b.op == OP_MEAN)
      foreach (b.expect_value[e]) b.expect_value[e] = fp32_div_len(b.expect_value[e], b.length);
  endfunction

  // Vector written by the merge, against the model.
  function automatic void check_vector(mg_bag b);
    fp32_vec_t seen = new[b.dim];
    int shown = 0;
    for (int e = 0; e < b.dim; e++) begin
      longint unsigned line = (b.out_addr >> 6) + longint'(e / CHUNK_FP32);
      seen[e] = mem[line][32*(e%CHUNK_FP32)+:32];
    end
    for (int e = 0; e < b.dim; e++) begin
      string reason = "";
      if (b.exact_valid && seen[e] !== b.expect_value[e]) begin
        reason = $sformatf("expected %s exactly", fp32_str(b.expect_value[e]));
      end else if (!b.det && !b.empty) begin
        reason = b.sum_ref.check(e, seen[e]);
      end
      if (reason != "") begin
        if (shown < 4)
          fail($sformatf("%s element %0d seen %s f64 %g: %s", bag_name(b), e, fp32_str(seen[e]),
                         b.sum_ref.sum.size() > e ? b.sum_ref.sum[e] : 0.0, reason));
        shown++;
      end
    end
  endfunction

  // PORT MODEL
  function automatic host_chunk_t chunk_of(mg_bag b, int source, int chunk, bit term, int term_seq,
                                           fp32_vec_t values);
    /* verilator no_inline_task */
    host_chunk_t c = '0;
    c.source = DEST_W'(source);
    c.hdr.rsp_type = RSP_CHUNK;
    c.hdr.det = b.det;
    c.hdr.tenant = TENANT_W'(b.tenant);
    c.hdr.merge_slot = MSLOT_W'(b.slot);
    c.hdr.gen = GEN_W'(b.gen);
    c.hdr.rank_id = DEST_W'(source);
    c.hdr.rank_slot = RSLOT_W'(b.rslot[source] < 0 ? 0 : b.rslot[source]);
    c.hdr.chunk = CHUNK_W'(chunk);
    c.hdr.term = term;
    c.hdr.term_seq = TERM_SEQ_W'(term_seq);
    for (int k = 0; k < CHUNK_FP32; k++) c.payload[32*k+:32] = values[CHUNK_FP32*chunk+k];
    return c;
  endfunction

  function automatic void push_stream(mg_stream s);
    port_q[s.source/2].push_back(s);
  endfunction

  // Partial of one default-mode source, with its injected faults.
  function automatic void make_source_stream(mg_bag b, int d, longint ready_at);
    mg_stream s = new;
    int chunks = b.dim / CHUNK_FP32;
    s.bag = b;
    s.source = d;
    s.term = 1'b0;
    s.ready_at = ready_at;
    for (int c = 0; c < chunks; c++) begin
      port_chunk_t pc;
      pc.chunk = chunk_of(b, d, c, 1'b0, 0, b.partial[d]);
      pc.stale = 1'b0;
      if (d == b.flag_source && c == b.flag_chunk) begin
        pc.chunk.hdr.error = 1'b1;
        pc.chunk.hdr.cause = b.flag_cause;
      end
      s.chunks.push_back(pc);
      if (b.repeat_chunks && (c == 0 || c == chunks - 1)) begin
        pc.stale = 1'b1;
        s.chunks.push_back(pc);
      end
    end
    push_stream(s);
  endfunction

  // Chunks the tag check must drop: an older generation, another tenant and a source outside
  // the set, each carrying values that would show in the sum.
  function automatic void make_stale_streams(mg_bag b, longint ready_at);
    int d = -1;
    fp32_vec_t junk = new[b.dim];
    foreach (junk[e]) junk[e] = 32'h4B00_0000;
    for (int k = 0; k < NUM_DEST; k++) if (b.sources[k]) begin
      d = k;
      break;
    end
    if (d < 0) return;
    for (int kind = 0; kind < 3; kind++) begin
      mg_stream s = new;
      port_chunk_t pc;
      int src = d;
      if (kind == 2) begin
        src = (d + 5) % NUM_DEST;
        while (b.sources[src]) src = (src + 1) % NUM_DEST;
      end
      s.bag = b;
      s.source = src;
      s.ready_at = ready_at;
      pc.chunk = chunk_of(b, src, 0, 1'b0, 0, junk);
      pc.stale = 1'b1;
      if (kind == 0) pc.chunk.hdr.gen = GEN_W'(b.gen + $urandom_range(15, 1));
      if (kind == 1) pc.chunk.hdr.tenant = TENANT_W'(b.tenant + $urandom_range(15, 1));
      s.chunks.push_back(pc);
      push_stream(s);
    end
  endfunction

  function automatic void queue_timeout(mg_bag b, int d, longint ready_at, bit stale);
    timeout_item_t it;
    it.report = '0;
    it.report.tenant = TENANT_W'(b.tenant);
    it.report.merge_slot = MSLOT_W'(b.slot);
    it.report.gen = GEN_W'(stale ? b.gen + 1 : b.gen);
    it.report.source = DEST_W'(d);
    it.report.cause = stale ? CAUSE_TIMEOUT : b.timeout_cause;
    it.ready_at = ready_at;
    it.stale = stale;
    timeout_q[d/2].push_back(it);
  endfunction

  // Default-mode partials become readable once the bag has ended at the ranks.
  function automatic void bag_ended_at_ranks(mg_bag b);
    longint base = cycle + 1;
    if (b.det || b.empty || b.split_abort) return;
    if (b.stale_before) make_stale_streams(b, base);
    for (int d = 0; d < NUM_DEST; d++) begin
      if (!b.sources[d]) continue;
      b.chunks_left[d] = b.dim / CHUNK_FP32;
      if (d == b.timeout_source) begin
        queue_timeout(b, d, base + longint'($urandom_range(src_delay_max, src_delay_min)), 1'b0);
        continue;
      end
      if (!b.hold_streams)
        make_source_stream(b, d, base + longint'($urandom_range(src_delay_max, src_delay_min)));
    end
  endfunction

  function automatic void release_streams(mg_bag b);
    if (!b.hold_streams) return;
    b.hold_streams = 1'b0;
    if (!b.ended || b.abort_seen || b.resolved) return;
    for (int d = 0; d < NUM_DEST; d++)
      if (b.sources[d] && d != b.timeout_source)
        make_source_stream(b, d, cycle + longint'($urandom_range(src_delay_max, src_delay_min)));
  endfunction

  function automatic void drive_ports();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!port_hold[c] && port_q[c].size() > 0 && $urandom_range(99, 0) < port_offer_pct) begin
        int pick = -1;
        int seen = 0;
        for (int i = 0; i < port_q[c].size() && seen < 6; i++) begin
          if (port_q[c][i].ready_at <= cycle) begin
            seen++;
            if (pick < 0 || $urandom_range(1, 0) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          mg_stream s = port_q[c][pick];
          port_cur[c] = s.chunks.pop_front();
          port_cur_stream[c] = s;
          port_hold[c] = 1'b1;
          if (s.chunks.size() == 0) port_q[c].delete(pick);
        end
      end
      cp_mg_chunk_valid[c] = port_hold[c];
      cp_mg_chunk[c] = port_hold[c] ? port_cur[c].chunk : '0;

      if (timeout_q[c].size() > 0 && timeout_q[c][0].ready_at <= cycle) begin
        cp_mg_timeout_valid[c] = 1'b1;
        cp_mg_timeout[c] = timeout_q[c][0].report;
      end else begin
        cp_mg_timeout_valid[c] = 1'b0;
        cp_mg_timeout[c] = '0;
      end

      cp_mg_abort_ack[c] = ack_due[c] == cycle;
    end
  endfunction

  // A chunk handed over before a teardown can still wait in its port buffer or sit in s1 when
  // the merge sees the teardown, and is then dropped. Each port holds at most three such
  // chunks, two buffered and one in its lane, and the input checker bounds a buffered chunk's
  // stay to 1,024 cycles.
  function automatic void allow_buffered_drops(int t);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      foreach (port_recent_cycle[c][k]) begin
        if (port_recent_tenant[c][k] == t && cycle - port_recent_cycle[c][k] <= 1024)
          chunks_maybe_drop++;
      end
    end
  endfunction

  function automatic void sample_ports();
    int taken = 0;
    int waiting = 0;
    int same = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cp_mg_chunk_valid[c] && mg_cp_chunk_ready[c]) begin
        mg_stream s = port_cur_stream[c];
        mg_bag b = s.bag;
        host_chunk_t ch = port_cur[c].chunk;
        longint key = longint'(ch.hdr.merge_slot) * 16 + longint'(ch.hdr.chunk);
        addr_seen[key] = cycle;
        chunks_taken++;
        taken++;
        last_progress = cycle;
        if (port_cur[c].stale) begin
          chunks_stale_sent++;
        end else if (s.term) begin
          b.det_open_chunks--;
          if (b.det_open_chunks == 0) rs_read[s.source][b.rslot[s.source]]++;
          // A granted term's chunks are dropped once its bag has failed, which the merge can
          // see several cycles before the stop or the abort reaches the ports.
          if (b.abort_seen || ch.hdr.error || b.stopped || b.flag_term >= 0 ||
              b.timeout_source >= 0 || b.split_abort || sp_teardown[b.tenant])
            chunks_maybe_drop++;
        end else begin
          b.chunks_left[s.source]--;
          if (b.chunks_left[s.source] == 0) b.src_done[s.source] = cycle;
          if (ch.hdr.error && b.trigger < 0) begin
            b.trigger = cycle;
            b.trigger_chunk = 1'b1;
          end
          if (b.abort_seen || ch.hdr.error || b.flag_source >= 0 || b.timeout_source >= 0 ||
              b.split_abort || sp_teardown[b.tenant])
            chunks_maybe_drop++;
        end
        if (b.early_chunk && !b.early_taken) begin
          b.early_taken = 1'b1;
          b.end_release = cycle + 3;
        end
        port_hold[c] = 1'b0;
        port_recent_cycle[c].push_back(cycle);
        port_recent_tenant[c].push_back(int'(ch.hdr.tenant));
        if (port_recent_cycle[c].size() > 3) begin
          void'(port_recent_cycle[c].pop_front());
          void'(port_recent_tenant[c].pop_front());
        end
      end else if (cp_mg_chunk_valid[c]) begin
        longint key = longint'(cp_mg_chunk[c].hdr.merge_slot) * 16 + longint'(cp_mg_chunk[c].hdr.chunk);
        waiting++;
        if (addr_seen.exists(key) && cycle - addr_seen[key] <= 8) same++;
      end

      if (cp_mg_timeout_valid[c] && mg_cp_timeout_ready[c]) begin
        timeout_item_t it = timeout_q[c].pop_front();
        if (!it.stale) begin
          mg_bag tb = find_bag(int'(it.report.tenant), int'(it.report.merge_slot), 1'b0);
          if (tb != null && tb.trigger < 0) tb.trigger = cycle;
        end
        last_progress = cycle;
      end
      if (cp_mg_abort_ack[c]) begin
        mg_bag b = ack_bag[c];
        b.acks_pending[c] = 1'b0;
        if (b.acks_pending == '0) begin
          b.acks_done = 1'b1;
          fence_bag = null;
        end
        last_progress = cycle;
      end
    end
    wait_cycles += waiting;
    same_addr_wait += same;
    if (rate_on && cycle >= rate_from && cycle < rate_to) begin
      rate_chunks += taken;
      rate_waits += waiting;
      rate_same_addr += same;
      for (int c = 0; c < NUM_CHANNELS; c++) if (!cp_mg_chunk_valid[c]) rate_idle_ports++;
      // Ports p, p+4 and p+8 share an input lane of the merge. A group that takes nothing is a
      // lost lane cycle, charged to the same-address wait when every offered chunk had its
      // address taken in the 8 cycles before.
      for (int l = 0; l < 4; l++) begin
        bit any_taken = 1'b0;
        bit all_same = 1'b1;
        for (int c = l; c < NUM_CHANNELS; c += 4) begin
          longint key = longint'(cp_mg_chunk[c].hdr.merge_slot) * 16 + longint'(cp_mg_chunk[c].hdr.chunk);
          if (cp_mg_chunk_valid[c] && mg_cp_chunk_ready[c]) any_taken = 1'b1;
          else if (cp_mg_chunk_valid[c] && !(addr_seen.exists(key) && cycle - addr_seen[key] <= 8))
            all_same = 1'b0;
        end
        if (!any_taken) begin
          rate_lane_lost++;
          if (all_same) rate_lane_same++;
        end
      end
    end
  endfunction

  // Remove every queued chunk of the bag at the fenced sources, as the ports discard them.
  function automatic string abort_story(mg_bag b);
    return $sformatf("flag %0d chunk %0d, timeout %0d, splitter abort %0d, teardown %0d, sources %h",
                     b.flag_source, b.flag_chunk, b.timeout_source, b.split_abort,
                     sp_teardown[b.tenant], b.sources);
  endfunction

  function automatic void fence_streams(mg_bag b, logic [NUM_DEST-1:0] srcs);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int i = port_q[c].size() - 1; i >= 0; i--) begin
        if (port_q[c][i].bag == b && srcs[port_q[c][i].source]) port_q[c].delete(i);
      end
      for (int i = timeout_q[c].size() - 1; i >= 0; i--) begin
        if (timeout_q[c][i].report.merge_slot == b.slot && timeout_q[c][i].report.gen == b.gen &&
            !timeout_q[c][i].stale && srcs[timeout_q[c][i].report.source])
          timeout_q[c].delete(i);
      end
    end
    for (int d = 0; d < NUM_DEST; d++) begin
      if (srcs[d] && b.rslot[d] >= 0 && rs_bag[d][b.rslot[d]] == b) drop_rank_slot(d, b.rslot[d]);
    end
  endfunction

  // DETERMINISTIC TERMS AT THE RANKS
  function automatic int take_rank_slot(int d);
    for (int k = 0; k < RANK_SLOTS; k++) begin
      int s = (rslot_next[d] + k) % RANK_SLOTS;
      if (rs_bag[d][s] == null) begin
        rslot_next[d] = (s + 1) % RANK_SLOTS;
        return s;
      end
    end
    return -1;
  endfunction

  function automatic void drop_rank_slot(int d, int s);
    rs_bag[d][s] = null;
    rs_made[d][s] = 0;
    rs_granted[d][s] = 0;
    rs_read[d][s] = 0;
    rs_total[d][s] = 0;
    cp_mg_terms[d][s] = '0;
    foreach (rs_active[i]) if (rs_active[i] == d * RANK_SLOTS + s) begin
      rs_active.delete(i);
      break;
    end
  endfunction

  // Terms appear at the rank in index order, within the term place capacity of the slot.
  function automatic void drive_terms();
    for (int i = rs_active.size() - 1; i >= 0; i--) begin
      int d = rs_active[i] / RANK_SLOTS;
      int s = rs_active[i] % RANK_SLOTS;
      mg_bag b = rs_bag[d][s];
      int cap = 1024 / b.dim;
      if (rs_made[d][s] < b.term_at_dest[d] && rs_made[d][s] - rs_read[d][s] < cap &&
          rs_ready_at[d][s] <= cycle && dest_closed_until[d] <= cycle && !b.abort_seen &&
          !b.hold_streams) begin
        rs_made[d][s]++;
        rs_ready_at[d][s] = cycle + longint'($urandom_range(term_delay_max, 0));
      end
      cp_mg_terms[d][s] = TERM_COUNT_W'(rs_made[d][s] - rs_granted[d][s]);
      if (rs_read[d][s] == b.term_at_dest[d] && rs_read[d][s] > 0) drop_rank_slot(d, s);
    end
  endfunction

  // A watched bag's next term can be granted once it is made at the rank and every chunk of
  // the term before it has been taken. The first term of a bag is not watched, because its
  // wait includes the bag's admission and first trace read.
  function automatic void watch_term_wait();
    if (wait_watch_dest < 0) return;
    foreach (rs_active[i]) begin
      int d = rs_active[i] / RANK_SLOTS;
      int s = rs_active[i] % RANK_SLOTS;
      mg_bag b = rs_bag[d][s];
      if (d == wait_watch_dest && b.det_ready_from < 0 && b.det_granted > 0 &&
          b.det_granted < b.trace_written && rs_made[d][s] > rs_granted[d][s] &&
          b.det_open_chunks == 0 && !b.abort_seen)
        b.det_ready_from = cycle;
    end
  endfunction

  function automatic void sample_grant();
    int d;
    int s;
    mg_bag b;
    int pos;
    mg_stream st;
    int seq;
    int prev_pos;
    if (!mg_cp_term_grant_valid) return;
    grants_seen++;
    last_progress = cycle;
    d = int'(mg_cp_term_grant_dest);
    s = int'(mg_cp_term_grant_slot);
    b = d < NUM_DEST ? rs_bag[d][s] : null;
    if (b == null) begin
      fail($sformatf("term grant at destination %0d rank slot %0d, which holds no bag", d, s));
      return;
    end
    if (rs_made[d][s] - rs_granted[d][s] <= 0) begin
      fail($sformatf("%s term granted at %0d slot %0d with no term shown", bag_name(b), d, s));
      return;
    end
    if (b.det_open_chunks != 0) fail($sformatf("%s second term granted before the first arrived", bag_name(b)));
    pos = b.det_granted;
    if (pos >= b.trace_dest.size() || b.trace_dest[pos] != d) begin
      fail($sformatf("%s grant at destination %0d, index order names %0d for index %0d", bag_name(b),
                     d, pos < b.trace_dest.size() ? b.trace_dest[pos] : -1, pos));
      return;
    end
    if (pos >= b.trace_written)
      fail($sformatf("%s term %0d granted before its order trace entry", bag_name(b), pos));
    if (d == wait_watch_dest && cycle < wait_watch_to && b.det_ready_from >= 0 &&
        cycle - b.det_ready_from > ready_wait_max)
      ready_wait_max = cycle - b.det_ready_from;
    b.det_ready_from = -1;
    seq = rs_granted[d][s];
    rs_granted[d][s]++;
    b.det_granted++;
    b.det_open_chunks = b.dim / CHUNK_FP32;
    st = new;
    st.bag = b;
    st.source = d;
    st.term = 1'b1;
    st.ready_at = cycle + 1 + longint'($urandom_range(grant_delay_max, 0));
    prev_pos = -1;
    for (int k = pos - 1; k >= 0 && prev_pos < 0; k--) if (b.trace_dest[k] == d) prev_pos = k;
    for (int c = 0; c < b.dim / CHUNK_FP32; c++) begin
      port_chunk_t pc;
      // The last chunk of this source's term before, with its own term number, lands where
      // the new term's last chunk is due, so only the term number tells them apart.
      if (b.repeat_last_term && prev_pos >= 0 && c == b.dim / CHUNK_FP32 - 1) begin
        pc.chunk = chunk_of(b, d, c, 1'b1, seq - 1, b.all_terms[prev_pos].p);
        pc.stale = 1'b1;
        st.chunks.push_back(pc);
      end
      pc.chunk = chunk_of(b, d, c, 1'b1, seq, b.all_terms[pos].p);
      pc.stale = 1'b0;
      if (pos == b.flag_term && c == b.flag_chunk) begin
        pc.chunk.hdr.error = 1'b1;
        pc.chunk.hdr.cause = b.flag_cause;
      end
      st.chunks.push_back(pc);
      // Only the first chunk is repeated here. Repeats of a term's last chunk after the next
      // grant at its source come from repeat_last_term.
      if (b.repeat_chunks && c == 0 && b.dim > CHUNK_FP32) begin
        pc.stale = 1'b1;
        st.chunks.push_back(pc);
      end
    end
    push_stream(st);
    if (b.timeout_source >= 0 && b.det_granted == b.timeout_after_terms)
      queue_timeout(b, b.timeout_source, cycle + 4, 1'b0);
  endfunction

  // SPLITTER MODEL
  function automatic bit tenant_may_start(int t);
    mg_desc dd;
    if (sp_open[t] != null || sp_teardown[t] || cycle < sp_next_start[t]) return 1'b0;
    if (sp_desc_ptr[t] >= prog[t].size()) return 1'b0;
    dd = prog[t][sp_desc_ptr[t]];
    if (dd.seq > df_cpl_seen[t] + 1) return 1'b0;
    if (dispatch_stop >= 0 && cycle >= dispatch_stop && dd.dispatched == 0) return 1'b0;
    if (dd.refused || dd.dispatched >= dd.bags.size()) return 1'b0;
    if (dd.axi_rd && dd.dispatched >= dd.stop_after) return 1'b0;
    if (sp_held[t] >= merge_quota[t]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void send_record(mg_desc dd);
    dd.record_queued = 1'b1;
    record_q.push_back(dd);
  endfunction

  // Descriptors whose bags are all dispatched, or that are refused or cut, send their record.
  function automatic void advance_descs(int t);
    while (sp_desc_ptr[t] < prog[t].size()) begin
      mg_desc dd = prog[t][sp_desc_ptr[t]];
      bit done;
      if (sp_open[t] != null) return;
      if (dd.seq > df_cpl_seen[t] + 1) return;
      if (dispatch_stop >= 0 && cycle >= dispatch_stop && dd.dispatched == 0 && !dd.record_queued) begin
        void'(prog[t].pop_back());
        continue;
      end
      done = dd.refused || dd.dispatched >= dd.bags.size() || (dd.axi_rd && dd.dispatched >= dd.stop_after)
          || sp_teardown[t];
      if (!done) return;
      if (sp_teardown[t] && !dd.refused && dd.dispatched < dd.bags.size()) dd.torn = 1'b1;
      dd.rec_status = dd.refused ? CPL_DESC : dd.axi_rd ? CPL_AXI : CPL_OK;
      dd.rec_cause = dd.refused ? CAUSE_DESC : dd.axi_rd ? CAUSE_AXI_RD : dd.torn ? CAUSE_TEARDOWN :
          CAUSE_NONE;
      send_record(dd);
      sp_desc_ptr[t]++;
    end
  endfunction

  function automatic void start_bag(int t);
    mg_desc dd = prog[t][sp_desc_ptr[t]];
    mg_bag b = dd.bags[dd.dispatched];
    b.slot = int'(mg_sp_slot);
    b.gen = int'(mg_sp_gen);
    if (last_gen[b.slot] >= 0 && b.gen != (last_gen[b.slot] + 1) % 16)
      fail($sformatf("slot %0d offered with generation %0d after %0d", b.slot, b.gen, last_gen[b.slot]));
    last_gen[b.slot] = b.gen;
    foreach (slot_bags[b.slot][i])
      if (!slot_bags[b.slot][i].logged && !slot_bags[b.slot][i].acks_done &&
          slot_bags[b.slot][i].abort_seen)
        fail($sformatf("slot %0d offered again before every acknowledgment of %s", b.slot,
                       bag_name(slot_bags[b.slot][i])));
    b.started = 1'b1;
    b.start_cycle = cycle;
    dd.dispatched++;
    sp_held[t]++;
    sp_taken[t]++;
    sp_open[t] = b;
    fill_bag(b);
    slot_bags[b.slot].push_back(b);
    b.lines = b.dim / CHUNK_FP32;
    for (int l = 0; l < b.lines; l++) line_bag[(b.out_addr >> 6) + longint'(l)] = b;
    if (b.det) begin
      for (int d = 0; d < NUM_DEST; d++) begin
        if (!b.sources[d]) continue;
        b.rslot[d] = take_rank_slot(d);
        if (b.rslot[d] < 0) fail("no rank slot left in the model");
        else begin
          rs_bag[d][b.rslot[d]] = b;
          rs_made[d][b.rslot[d]] = 0;
          rs_granted[d][b.rslot[d]] = 0;
          rs_read[d][b.rslot[d]] = 0;
          rs_ready_at[d][b.rslot[d]] = cycle + 2 + longint'($urandom_range(term_delay_max, 0));
          rs_active.push_back(d * RANK_SLOTS + b.rslot[d]);
        end
      end
      foreach (b.trace_dest[j]) b.term_at_dest[b.trace_dest[j]]++;
      b.trace_next = cycle + 1;
    end else begin
      for (int d = 0; d < NUM_DEST; d++) if (b.sources[d]) b.rslot[d] = rslot_next[d]++ % RANK_SLOTS;
    end
    if (b.early_chunk) begin
      b.end_release = -1;
      for (int d = 0; d < NUM_DEST; d++) if (b.sources[d]) begin
        mg_stream s = new;
        port_chunk_t pc;
        s.bag = b;
        s.source = d;
        s.ready_at = cycle + 1;
        pc.chunk = chunk_of(b, d, 0, 1'b0, 0, b.partial[d]);
        pc.stale = 1'b1;
        s.chunks.push_back(pc);
        push_stream(s);
        break;
      end
    end

    sp_mg_slot_take = 1'b1;
    sp_mg_bag_start_valid = 1'b1;
    sp_mg_bag_start = '0;
    sp_mg_bag_start.tenant = TENANT_W'(t);
    sp_mg_bag_start.merge_slot = MSLOT_W'(b.slot);
    sp_mg_bag_start.gen = GEN_W'(b.gen);
    sp_mg_bag_start.desc_slot = b.desc_slot;
    sp_mg_bag_start.bag = 32'(b.number);
    sp_mg_bag_start.length = BAG_LEN_W'(b.length);
    sp_mg_bag_start.op = b.op;
    sp_mg_bag_start.det = b.det;
    sp_mg_bag_start.dim = DIM_W'(b.dim);
    sp_mg_bag_start.out_addr = b.out_addr;
  endfunction

  // The open bag of a tenant ends once its trace is written and its delay is over.
  function automatic bit bag_may_end(mg_bag b);
    if (b.early_chunk && (b.end_release < 0 || cycle < b.end_release)) return 1'b0;
    if (b.stopped || sp_teardown[b.tenant]) return 1'b1;
    if (b.det && b.split_abort && b.split_after_trace >= 0) return b.trace_written >= b.split_after_trace;
    if (b.det && b.trace_written < b.trace_dest.size()) return 1'b0;
    return cycle >= b.end_cycle;
  endfunction

  function automatic void drive_splitter();
    int tr_tenant = -1;
    sp_mg_slot_take = 1'b0;
    sp_mg_bag_start_valid = 1'b0;
    sp_mg_bag_start = '0;
    sp_mg_bag_end_valid = 1'b0;
    sp_mg_bag_end = '0;
    sp_mg_desc_valid = 1'b0;
    sp_mg_desc = '0;
    sp_mg_trace_valid = '0;
    sp_mg_trace_tenant = '0;
    sp_mg_trace_dest = '0;
    sp_mg_trace_slot = '0;

    // bag end, one per cycle
    for (int k = 0; k < NUM_TENANTS; k++) begin
      int t = (sp_rr + k) % NUM_TENANTS;
      mg_bag b = sp_open[t];
      if (b == null || b.end_cycle < 0 || !bag_may_end(b)) continue;
      sp_mg_bag_end_valid = 1'b1;
      sp_mg_bag_end.merge_slot = MSLOT_W'(b.slot);
      sp_mg_bag_end.empty = b.empty;
      if (b.det && (b.stopped || b.split_abort || sp_teardown[t])) begin
        logic [NUM_DEST-1:0] touched = '0;
        for (int j = 0; j < b.trace_written; j++) touched[b.trace_dest[j]] = 1'b1;
        b.sources = touched;
      end
      sp_mg_bag_end.sources = b.sources;
      if (b.stopped || b.split_abort || sp_teardown[t]) begin
        sp_mg_bag_end.abort_bag = 1'b1;
        sp_mg_bag_end.cause = b.stopped ? CAUSE_ABORT : sp_teardown[t] ? CAUSE_TEARDOWN : b.split_cause;
        if (b.split_abort && b.split_dest >= 0) begin
          sp_mg_bag_end.dest_valid = 1'b1;
          sp_mg_bag_end.dest = DEST_W'(b.split_dest);
        end
      end
      b.ended = 1'b1;
      b.end_cycle = cycle;
      if (sp_mg_bag_end.abort_bag && b.trigger < 0) b.trigger = cycle;
      sp_open[t] = null;
      sp_next_start[t] = cycle + 1 + longint'($urandom_range(sp_gap_max, 0));
      bag_ended_at_ranks(b);
      break;
    end

    // descriptor record
    for (int t = 0; t < NUM_TENANTS; t++) advance_descs(t);
    if (record_q.size() > 0) begin
      mg_desc dd = record_q.pop_front();
      sp_mg_desc_valid = 1'b1;
      sp_mg_desc.tenant = TENANT_W'(dd.tenant);
      sp_mg_desc.desc_slot = dd.slot;
      sp_mg_desc.tag = dd.tag;
      sp_mg_desc.desc_index = 32'(dd.desc_index);
      sp_mg_desc.bags = 32'(dd.dispatched);
      sp_mg_desc.total = 32'(dd.total);
      sp_mg_desc.status = dd.rec_status;
      sp_mg_desc.cause = dd.rec_cause;
      dd.record_sent = 1'b1;
      dd.record_cycle = cycle;
    end

    // bag start
    if (mg_sp_slot_valid) begin
      for (int k = 0; k < NUM_TENANTS; k++) begin
        int t = (sp_rr + k) % NUM_TENANTS;
        if (!tenant_may_start(t)) continue;
        start_bag(t);
        sp_open[t].end_cycle = cycle + 1 + longint'($urandom_range(sp_end_delay_max, 0));
        sp_rr = (t + 1) % NUM_TENANTS;
        break;
      end
    end

    // order trace, one tenant per cycle
    for (int k = 0; k < NUM_TENANTS; k++) begin
      int t = (sp_rr + k) % NUM_TENANTS;
      mg_bag b = sp_open[t];
      int lanes;
      if (b == null || !b.det || b.stopped || b.start_cycle == cycle) continue;
      if (b.trace_written >= b.trace_dest.size() || cycle < b.trace_next || mg_sp_trace_full[t]) continue;
      if (b.split_abort && b.split_after_trace >= 0 && b.trace_written >= b.split_after_trace) continue;
      lanes = $urandom_range(TraceLanes, 1);
      for (int l = 0; l < lanes && b.trace_written < b.trace_dest.size(); l++) begin
        int d = b.trace_dest[b.trace_written];
        sp_mg_trace_valid[l] = 1'b1;
        sp_mg_trace_tenant[l] = TENANT_W'(t);
        sp_mg_trace_dest[l] = DEST_W'(d);
        sp_mg_trace_slot[l] = RSLOT_W'(b.rslot[d]);
        b.trace_written++;
      end
      b.trace_next = cycle + longint'(b.trace_period);
      tr_tenant = t;
      break;
    end
  endfunction

  function automatic mg_bag find_bag(int t, int slot, bit want_axi_wr);
    mg_bag pick = null;
    foreach (slot_bags[slot][i]) begin
      mg_bag b = slot_bags[slot][i];
      if (b.tenant != t || b.logged || b.written) continue;
      if (want_axi_wr && !b.b_error) continue;
      pick = b;
    end
    return pick;
  endfunction

  function automatic void resolve(mg_bag b);
    b.resolved = 1'b1;
    if (b.det)
      for (int d = 0; d < NUM_DEST; d++)
        if (b.rslot[d] >= 0 && rs_bag[d][b.rslot[d]] == b) drop_rank_slot(d, b.rslot[d]);
    foreach (slot_bags[b.slot][i]) if (slot_bags[b.slot][i] == b) begin
      slot_bags[b.slot].delete(i);
      break;
    end
  endfunction

  function automatic void sample_merge();
    // slot release
    if (mg_sp_release_valid) begin
      int t = int'(mg_sp_release_tenant);
      sp_held[t]--;
      sp_released[t]++;
      if (sp_held[t] < 0) fail($sformatf("tenant %0d released a slot it does not hold", t));
      last_progress = cycle;
    end

    // stop request
    if (mg_sp_stop_valid) begin
      int t = int'(mg_sp_stop_tenant);
      mg_bag b = sp_open[t];
      stops_seen++;
      if (b != null && b.slot == int'(mg_sp_stop_slot) && b.det) begin
        b.stopped = 1'b1;
      end else begin
        mg_bag o = find_bag(t, int'(mg_sp_stop_slot), 1'b0);
        if (o == null || !o.det || cycle - o.end_cycle > 4)
          fail($sformatf("stop for tenant %0d slot %0d, which holds no open deterministic bag", t,
                         mg_sp_stop_slot));
      end
    end

    // abort towards the ports
    if (mg_cp_abort_valid) begin
      mg_bag b = find_bag(int'(mg_cp_abort.tenant), int'(mg_cp_abort.merge_slot), 1'b0);
      aborts_seen++;
      last_progress = cycle;
      if (b == null || b.gen != int'(mg_cp_abort.gen)) begin
        fail($sformatf("abort of tenant %0d slot %0d gen %0d names no live bag", mg_cp_abort.tenant,
                       mg_cp_abort.merge_slot, mg_cp_abort.gen));
      end else if (b.abort_seen) begin
        fail($sformatf("%s aborted twice", bag_name(b)));
      end else begin
        logic [NUM_DEST-1:0] srcs = mg_cp_abort.sources;
        if (fence_bag != null) fail("abort sent while another waits for acknowledgments");
        b.abort_seen = 1'b1;
        b.abort_cycle = cycle;
        if ((srcs & ~b.sources) != '0)
          fail($sformatf("%s abort names sources %h outside its set %h", bag_name(b), srcs, b.sources));
        if (b.det) begin
          if (srcs != b.sources)
            fail($sformatf("%s deterministic abort names %h, the bag has %h", bag_name(b), srcs, b.sources));
        end else begin
          // Chunks handled after the aborting event are dropped, so their sources stay unread.
          longint at = b.trigger >= 0 ? b.trigger : cycle;
          longint after = b.trigger_chunk ? at + AbortSettle : at;
          for (int d = 0; d < NUM_DEST; d++) begin
            bit flagged_last = d == b.flag_source && b.flag_chunk == b.dim / CHUNK_FP32 - 1;
            bit unread = b.sources[d] && !flagged_last &&
                (b.chunks_left[d] > 0 || d == b.flag_source || !b.ended || b.src_done[d] > after);
            bit read = b.sources[d] && !flagged_last && !unread && b.src_done[d] >= 0 &&
                at - b.src_done[d] > AbortSettle;
            if (unread && !srcs[d])
              fail($sformatf("%s abort leaves out unread source %0d (%0d chunks left, done %0d, event %0d: %s)",
                             bag_name(b), d, b.chunks_left[d], b.src_done[d], at, abort_story(b)));
            if (read && srcs[d])
              fail($sformatf("%s abort names source %0d, read at %0d, event %0d: %s", bag_name(b), d,
                             b.src_done[d], at, abort_story(b)));
          end
        end
        b.acks_pending = '0;
        for (int d = 0; d < NUM_DEST; d++) if (srcs[d]) b.acks_pending[d/2] = 1'b1;
        for (int c = 0; c < NUM_CHANNELS; c++) if (b.acks_pending[c]) begin
          ack_due[c] = cycle + 1 + longint'($urandom_range(ack_delay_max, 0));
          ack_bag[c] = b;
        end
        if (b.acks_pending == '0) b.acks_done = 1'b1;
        else fence_bag = b;
        fence_streams(b, srcs);
      end
    end

    // error log
    if (mg_regs_err_valid) begin
      host_err_t err = mg_regs_err;
      int t = int'(err.tenant);
      last_progress = cycle;
      if (err.bag_valid) begin
        mg_bag b = find_bag(t, int'(err.merge_slot), err.cause == CAUSE_AXI_WR);
        if (b == null) begin
          fail($sformatf("error cause %0d for tenant %0d slot %0d names no live bag", err.cause, t,
                         err.merge_slot));
        end else begin
          b.logged = 1'b1;
          b.log_cause = err.cause;
          if (!b.abort_causes[err.cause] && !(err.cause == CAUSE_AXI_WR && b.b_error))
            fail($sformatf("%s aborted with cause %0d, allowed %h", bag_name(b), err.cause, b.abort_causes));
          if (b.abort_seen && !b.acks_done)
            fail($sformatf("%s logged before every acknowledgment", bag_name(b)));
          if (err.bag != 16'(b.number)) fail($sformatf("%s logged as bag %0d", bag_name(b), err.bag));
          if (!err.desc_valid || err.desc_slot != b.desc_slot)
            fail($sformatf("%s logged with descriptor valid %0d slot %0d", bag_name(b), err.desc_valid,
                           err.desc_slot));
          if (err.cause == CAUSE_AXI_WR || err.cause == CAUSE_TEARDOWN || err.cause == CAUSE_OFFSETS ||
              err.cause == CAUSE_AXI_RD || err.cause == CAUSE_BAG_LEN) begin
            if (err.dest_valid && !(b.split_abort && b.split_dest >= 0))
              fail($sformatf("%s cause %0d logged with a destination", bag_name(b), err.cause));
          end else if (b.want_dest >= 0 && (!err.dest_valid || int'(err.dest) != b.want_dest)) begin
            fail($sformatf("%s logged destination %0d valid %0d, expected %0d", bag_name(b), err.dest,
                           err.dest_valid, b.want_dest));
          end
          if (b.written) fail($sformatf("%s written and aborted", bag_name(b)));
          resolve(b);
        end
      end else begin
        if (err.cause != CAUSE_AXI_WR || cpl_b_errors_pending[t] == 0)
          fail($sformatf("error cause %0d for tenant %0d names no bag", err.cause, t));
        else cpl_b_errors_pending[t]--;
        if (err.desc_valid || err.dest_valid)
          fail("completion write error logged with a descriptor or destination");
      end
    end

    if (mg_regs_bag_done_valid) bags_done_cnt[mg_regs_bag_tenant]++;
    if (mg_regs_bag_abort_valid) bags_abort_cnt[mg_regs_bag_tenant]++;
    if (mg_regs_bag_done_valid && mg_regs_bag_abort_valid) fail("bag written and aborted in one cycle");
    if (mg_regs_cpl_valid) regs_cpl_cnt[mg_regs_cpl_tenant]++;
    if (mg_df_cpl_valid) df_cpl_seen[mg_df_cpl_tenant]++;
    stale_drops += longint'(mg_regs_stale_drop);

    if (mg_regs_unsent_valid) begin
      int t = int'(mg_regs_unsent_tenant);
      mg_desc want = null;
      foreach (prog[t][i]) if (prog[t][i].record_sent && !prog[t][i].unsent_seen &&
                               prog[t][i].total > prog[t][i].dispatched) begin
        want = prog[t][i];
        break;
      end
      if (want == null) fail($sformatf("unsent bags reported for tenant %0d, none expected", t));
      else begin
        want.unsent_seen = 1'b1;
        if (int'(mg_regs_unsent_bags) != want.total - want.dispatched || mg_regs_unsent_cause != want.rec_cause)
          fail($sformatf("tenant %0d desc %0d unsent %0d cause %0d, expected %0d cause %0d", t, want.seq,
                         mg_regs_unsent_bags, mg_regs_unsent_cause, want.total - want.dispatched,
                         want.rec_cause));
      end
    end

    // idle must cover held slots and descriptors not yet posted
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (!mg_regs_tenant_idle[t]) continue;
      foreach (prog[t][i])
        if (prog[t][i].record_sent && !prog[t][i].posted && cycle - prog[t][i].record_cycle > 3) begin
          fail($sformatf("tenant %0d idle with descriptor %0d not posted", t, prog[t][i].seq));
          break;
        end
    end
  endfunction

  // AXI WRITE MODEL
  function automatic void drive_axi();
    m_axi_awready = $urandom_range(99, 0) < aw_ready_pct;
    m_axi_wready = $urandom_range(99, 0) < w_ready_pct;
    if (!b_hold && b_q.size() > 0 && b_q[0].due <= cycle) begin
      b_cur = b_q.pop_front();
      b_hold = 1'b1;
    end
    m_axi_bvalid = b_hold;
    m_axi_bid = '0;
    m_axi_bresp = b_hold ? b_cur.resp : RespOkay;
  endfunction

  function automatic void take_beat(logic [AXI_DATA_W-1:0] data, logic [AXI_DATA_W/8-1:0] strb, bit last);
    int k = -1;
    foreach (aw_q[i]) if (aw_q[i].got < aw_q[i].beats) begin
      k = i;
      break;
    end
    if (k < 0) begin
      w_early.push_back(data);
      w_early_last.push_back(last);
      if (strb != '1) fail("write beat without full strobes");
      return;
    end
    begin
      longint unsigned line = (aw_q[k].addr >> 6) + longint'(aw_q[k].got);
      if (strb != '1) fail($sformatf("write beat to %h without full strobes", line << 6));
      if (aw_q[k].kind == 0) begin
        if (mem_writes.exists(line)) fail($sformatf("output line %h written twice", line << 6));
      end
      mem[line] = data;
      mem_writes[line] = mem_writes.exists(line) ? mem_writes[line] + 1 : 1;
      aw_q[k].got++;
      if (last != (aw_q[k].got == aw_q[k].beats))
        fail($sformatf("wlast %0d on beat %0d of %0d", last, aw_q[k].got, aw_q[k].beats));
    end
  endfunction

  function automatic void sample_axi();
    if (m_axi_awvalid && m_axi_awready) begin
      aw_item_t it;
      longint unsigned a = m_axi_awaddr;
      last_progress = cycle;
      it.addr = a;
      it.beats = int'(m_axi_awlen) + 1;
      it.got = 0;
      it.resp = RespOkay;
      it.bag = null;
      it.desc = null;
      it.burst = 0;
      if (m_axi_awid != '0) fail("AW id other than 0");
      if (m_axi_awsize != 3'd6 || m_axi_awburst != 2'b01) fail("AW size or burst type");
      if (a[5:0] != 0) fail($sformatf("AW address %h not 64-byte aligned", a));
      if ((a >> 12) != ((a + 64 * longint'(it.beats) - 1) >> 12)) fail($sformatf("AW %h crosses 4 KiB", a));
      if (a >= CqRegion) begin
        int t = int'((a - CqRegion) >> 16);
        int n = cq_aw[t];
        mg_desc dd = null;
        it.kind = 1;
        if (t >= NUM_TENANTS) fail($sformatf("AW %h outside every ring", a));
        else begin
          foreach (prog[t][i]) if (prog[t][i].record_sent && !prog[t][i].posted && prog[t][i].cpl_number < 0) begin
            dd = prog[t][i];
            break;
          end
          if (dd == null) fail($sformatf("completion entry of tenant %0d, none expected", t));
          else begin
            dd.cpl_number = n;
            it.desc = dd;
            if (a != CqRegion + (longint'(t) << 16) + 64 * longint'(n % (1 << cq_log2[t])))
              fail($sformatf("tenant %0d entry %0d at %h", t, n, a));
            if (it.beats != 1) fail("completion entry longer than one beat");
            if (n - cq_head[t] >= (1 << cq_log2[t]))
              fail($sformatf("tenant %0d entry %0d written into a full ring (head %0d)", t, n, cq_head[t]));
            foreach (dd.bags[j]) begin
              mg_bag b = dd.bags[j];
              if (j >= dd.dispatched) break;
              if (!b.logged && b.lines_b < b.lines && !(b.abort_seen && b.acks_done))
                fail($sformatf("completion of tenant %0d desc %0d before %s finished", t, dd.seq, bag_name(b)));
            end
            if (cpl_err_number[t] == n) begin
              it.resp = RespSlverr;
              dd.cpl_b_error = 1'b1;
            end
          end
          cq_aw[t]++;
        end
      end else begin
        mg_bag b = line_bag.exists(a >> 6) ? line_bag[a>>6] : null;
        it.kind = 0;
        if (b == null) fail($sformatf("AW %h outside every bag", a));
        else begin
          it.bag = b;
          it.burst = ((a >> 6) == (b.out_addr >> 6)) ? 0 : 1;
          if ((a >> 6) + longint'(it.beats) > (b.out_addr >> 6) + longint'(b.lines))
            fail($sformatf("%s burst at %h runs past the vector", bag_name(b), a));
          if (b.logged || b.abort_seen) fail($sformatf("%s written after its abort", bag_name(b)));
          if (b.bresp_burst == it.burst) it.resp = RespSlverr;
        end
      end
      aw_q.push_back(it);
      while (w_early.size() > 0) begin
        logic [AXI_DATA_W-1:0] d = w_early.pop_front();
        bit l = w_early_last.pop_front();
        take_beat(d, '1, l);
      end
    end
    if (m_axi_wvalid && m_axi_wready) begin
      take_beat(m_axi_wdata, m_axi_wstrb, m_axi_wlast);
      last_progress = cycle;
    end
    while (aw_q.size() > 0 && aw_q[0].got == aw_q[0].beats) begin
      aw_item_t it = aw_q.pop_front();
      it.due = cycle + 1 + longint'($urandom_range(b_delay_max, 0));
      b_q.push_back(it);
    end
    if (m_axi_bvalid && m_axi_bready) begin
      aw_item_t it = b_cur;
      b_hold = 1'b0;
      last_progress = cycle;
      if (it.kind == 0 && it.bag != null) begin
        mg_bag b = it.bag;
        b.lines_b += it.beats;
        if (it.resp != RespOkay) b.b_error = 1'b1;
        if (b.lines_b == b.lines && !b.b_error) begin
          b.written = 1'b1;
          if (b.logged) fail($sformatf("%s aborted and written", bag_name(b)));
          if (!b.want_written) fail($sformatf("%s written, expected to abort", bag_name(b)));
          check_vector(b);
          resolve(b);
        end
      end else if (it.kind == 1 && it.desc != null) begin
        int t = it.desc.tenant;
        check_completion(it.desc);
        it.desc.posted = 1'b1;
        cq_b[t]++;
        if (it.resp != RespOkay) cpl_b_errors_pending[t]++;
        cq_consume_at[t] = cycle + longint'(cq_consume_delay[t]);
      end
    end
  endfunction

  // Completion entry against the model's descriptor expectation.
  function automatic void check_completion(mg_desc dd);
    cnmp_desc_expect e = new;
    cpl_t want;
    cpl_t seen;
    longint unsigned line = (CqRegion >> 6) + (longint'(dd.tenant) << 10) +
        longint'(dd.cpl_number % (1 << cq_log2[dd.tenant]));
    string msg = "";
    seen = cpl_t'(mem[line]);
    e.tenant = dd.tenant;
    e.desc = '0;
    e.desc.tag = dd.tag;
    e.desc.bags = 32'(dd.total);
    e.desc.dim = 16'(dd.dim);
    e.desc.det = dd.det;
    e.desc_index = dd.desc_index;
    e.cpl_phase = ((dd.cpl_number >> cq_log2[dd.tenant]) & 1) == 0;
    e.refused = dd.refused;
    e.axi_read_error = dd.axi_rd;
    e.desc_unread = 1'b0;
    for (int j = 0; j < dd.total; j++) begin
      cnmp_bag_expect be = new;
      be.bag = j;
      be.aborted = 1'b0;
      be.cause = CAUSE_NONE;
      be.cause_mask = '0;
      if (j >= dd.dispatched) be.add_cause(dd.rec_cause);
      else if (!dd.bags[j].written) be.add_cause(dd.bags[j].logged ? dd.bags[j].log_cause : CAUSE_NONE);
      e.bags.push_back(be);
    end
    if (dd.torn) e.bags[e.bags.size()-1].cause_mask[CAUSE_TEARDOWN] = 1'b1;
    want = e.completion();
    if (seen.tag !== want.tag) msg = {msg, $sformatf(" tag %04h/%04h", want.tag, seen.tag)};
    if (seen.status !== want.status) msg = {msg, $sformatf(" status %0d/%0d", want.status, seen.status)};
    if (want.status != CPL_OK && !e.cause_mask()[seen.first_cause])
      msg = {msg, $sformatf(" first_cause of %04h/%0d", e.cause_mask(), seen.first_cause)};
    if (want.status == CPL_OK && seen.first_cause !== CAUSE_NONE)
      msg = {msg, $sformatf(" first_cause 0/%0d", seen.first_cause)};
    if (seen.desc_index !== want.desc_index)
      msg = {msg, $sformatf(" desc_index %0d/%0d", want.desc_index, seen.desc_index)};
    if (seen.bags_written !== want.bags_written)
      msg = {msg, $sformatf(" bags_written %0d/%0d", want.bags_written, seen.bags_written)};
    if (seen.bags_aborted !== want.bags_aborted)
      msg = {msg, $sformatf(" bags_aborted %0d/%0d", want.bags_aborted, seen.bags_aborted)};
    if (seen.phase !== want.phase) msg = {msg, $sformatf(" phase %0d/%0d", want.phase, seen.phase)};
    if (seen.reserved_hi !== '0 || seen.reserved_lo !== '0) msg = {msg, " reserved bits set"};
    if (msg != "") fail($sformatf("completion tenant %0d desc %0d (expected/seen):%s", dd.tenant, dd.seq, msg));
  endfunction

  // Software consumes completion entries some time after they post.
  function automatic void drive_cq();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (cq_consumer_on[t] && cq_head[t] < cq_b[t] && cycle >= cq_consume_at[t]) begin
        cq_head[t]++;
        cq_consume_at[t] = cycle + longint'(cq_consume_delay[t]);
      end
      regs_tenant_cfg[t].cq_head = 32'(cq_head[t]);
    end
  endfunction

  // ONE CYCLE OF THE MODELS
  // Inputs are driven at the falling edge and outputs sampled just before the rising edge,
  // all in one process so that the models are built once.
  // The process is an initial block, so its code is compiled like the test program.
  initial begin
    forever begin
      @(negedge clk);
      if (model_on) begin
        drive_splitter();
        drive_ports();
        drive_terms();
        drive_axi();
        drive_cq();
        #1;
        sample_ports();
        sample_grant();
        watch_term_wait();
        sample_merge();
        sample_axi();
        cycle++;
      end
    end
  end

  task automatic step();
    @(negedge clk);
    #2;
  endtask

  // SETUP
  task automatic drive_idle();
    regs_cfg = '0;
    regs_tenant_cfg = '0;
    sp_mg_slot_take = 1'b0;
    sp_mg_bag_start_valid = 1'b0;
    sp_mg_bag_start = '0;
    sp_mg_bag_end_valid = 1'b0;
    sp_mg_bag_end = '0;
    sp_mg_desc_valid = 1'b0;
    sp_mg_desc = '0;
    sp_mg_trace_valid = '0;
    sp_mg_trace_tenant = '0;
    sp_mg_trace_dest = '0;
    sp_mg_trace_slot = '0;
    cp_mg_chunk_valid = '0;
    cp_mg_chunk = '0;
    cp_mg_timeout_valid = '0;
    cp_mg_timeout = '0;
    cp_mg_abort_ack = '0;
    cp_mg_terms = '0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
  endtask

  task automatic init_state();
    cycle = 0;
    last_progress = 0;
    errors = 0;
    sp_rr = 0;
    dispatch_stop = -1;
    fence_bag = null;
    b_hold = 1'b0;
    chunks_taken = 0;
    chunks_stale_sent = 0;
    chunks_maybe_drop = 0;
    stale_drops = 0;
    stops_seen = 0;
    aborts_seen = 0;
    grants_seen = 0;
    wait_cycles = 0;
    same_addr_wait = 0;
    rate_on = 1'b0;
    rate_chunks = 0;
    rate_waits = 0;
    rate_same_addr = 0;
    rate_idle_ports = 0;
    rate_lane_lost = 0;
    rate_lane_same = 0;
    for (int s = 0; s < MERGE_SLOTS; s++) last_gen[s] = -1;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      sp_desc_ptr[t] = 0;
      sp_open[t] = null;
      sp_held[t] = 0;
      sp_taken[t] = 0;
      sp_released[t] = 0;
      df_cpl_seen[t] = 0;
      merge_quota[t] = 16;
      sp_next_start[t] = 0;
      sp_teardown[t] = 1'b0;
      desc_index_next[t] = $urandom_range(1000, 0);
      cq_log2[t] = 4;
      cq_head[t] = 0;
      cq_aw[t] = 0;
      cq_b[t] = 0;
      cq_consume_delay[t] = 4;
      cq_consume_at[t] = 0;
      cq_consumer_on[t] = 1'b1;
      cpl_b_errors_pending[t] = 0;
      cpl_err_number[t] = -1;
      bags_done_cnt[t] = 0;
      bags_abort_cnt[t] = 0;
      regs_cpl_cnt[t] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      port_hold[c] = 1'b0;
      port_recent_cycle[c].delete();
      port_recent_tenant[c].delete();
      ack_due[c] = -1;
      ack_bag[c] = null;
    end
    for (int d = 0; d < NUM_DEST; d++) begin
      rslot_next[d] = 0;
      for (int s = 0; s < RANK_SLOTS; s++) begin
        rs_bag[d][s] = null;
        rs_made[d][s] = 0;
        rs_granted[d][s] = 0;
        rs_read[d][s] = 0;
      end
    end
    // knobs
    sp_gap_max = 3;
    sp_end_delay_max = 4;
    port_offer_pct = 70;
    src_delay_min = 2;
    src_delay_max = 40;
    grant_delay_max = 6;
    ack_delay_max = 30;
    term_delay_max = 6;
    wait_watch_dest = -1;
    wait_watch_to = 0;
    ready_wait_max = 0;
    for (int d = 0; d < NUM_DEST; d++) dest_closed_until[d] = 0;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    b_delay_max = 12;
  endtask

  task automatic apply_tenant_cfg();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      regs_tenant_cfg[t] = '0;
      regs_tenant_cfg[t].enable = 1'b1;
      regs_tenant_cfg[t].weight = 4'd1;
      regs_tenant_cfg[t].merge_quota = 9'(merge_quota[t]);
      regs_tenant_cfg[t].cq_base = CqRegion + (64'(t) << 16);
      regs_tenant_cfg[t].cq_log2 = 5'(cq_log2[t]);
      regs_tenant_cfg[t].cq_head = 32'(cq_head[t]);
      regs_tenant_cfg[t].teardown = sp_teardown[t];
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    drive_idle();
    apply_tenant_cfg();
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    model_on = 1'b1;
  endtask

  // PROGRAMS
  longint unsigned out_next;

  function automatic mg_desc add_desc(int t, op_e op, bit det, int dim, int bags);
    mg_desc dd = new;
    dd.tenant = t;
    dd.seq = prog[t].size();
    dd.slot = 1'(dd.seq % 2);
    dd.tag = 16'($urandom);
    dd.desc_index = desc_index_next[t]++;
    dd.total = bags;
    dd.op = op;
    dd.det = det;
    dd.dim = dim;
    dd.cpl_number = -1;
    // A random 64-byte offset within a page makes some vectors cross 4 KiB.
    dd.out_ptr = out_next + 64 * longint'($urandom_range(63, 0));
    out_next = (dd.out_ptr + 4 * longint'(dim) * longint'(bags) + 4095) & ~64'hFFF;
    for (int j = 0; j < bags; j++) begin
      mg_bag b = new;
      b.id = bags_all.size();
      b.desc = dd;
      b.tenant = t;
      b.number = j;
      b.desc_slot = dd.slot;
      b.op = op;
      b.det = det;
      b.dim = dim;
      b.out_addr = dd.out_ptr + 4 * longint'(j) * longint'(dim);
      b.end_cycle = 0;
      dd.bags.push_back(b);
      bags_all.push_back(b);
    end
    prog[t].push_back(dd);
    return dd;
  endfunction

  // RUN AND FINAL CHECKS
  function automatic bit all_done();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (sp_open[t] != null) return 1'b0;
      if (sp_desc_ptr[t] < prog[t].size()) return 1'b0;
      foreach (prog[t][i]) if (prog[t][i].record_sent && !prog[t][i].posted) return 1'b0;
      if (!mg_regs_tenant_idle[t]) return 1'b0;
    end
    foreach (bags_all[i]) if (bags_all[i].started && !bags_all[i].resolved) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_until(longint limit);
    while (cycle < limit) begin
      step();
      if (cycle - last_progress > StallCycles) begin
        fail($sformatf("stall watchdog: nothing moved for %0d cycles", StallCycles));
        report_stuck();
        finish_test();
      end
    end
  endtask

  task automatic run_until_done(longint limit);
    while (!all_done()) begin
      step();
      if (cycle - last_progress > StallCycles || cycle > limit) begin
        fail(cycle > limit ? $sformatf("cycle budget of %0d spent", limit) :
             $sformatf("stall watchdog: nothing moved for %0d cycles", StallCycles));
        report_stuck();
        finish_test();
      end
    end
    repeat (10) step();
  endtask

  function automatic void report_stuck();
    int shown = 0;
    foreach (bags_all[i]) begin
      mg_bag b = bags_all[i];
      if (b.started && !b.resolved && shown < 8) begin
        $display("  unfinished %s ended %0d abort %0d acks %0d lines_b %0d/%0d granted %0d/%0d",
                 bag_name(b), b.ended, b.abort_seen, b.acks_done, b.lines_b, b.lines, b.det_granted,
                 b.trace_dest.size());
        shown++;
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++)
      foreach (prog[t][i])
        if (prog[t][i].record_sent && !prog[t][i].posted)
          $display("  tenant %0d desc %0d not posted (head %0d tail %0d)", t, prog[t][i].seq, cq_head[t], cq_b[t]);
  endfunction

  function automatic void final_checks();
    int written = 0;
    int aborted = 0;
    int want_done[NUM_TENANTS];
    int want_abort[NUM_TENANTS];
    int want_cpl[NUM_TENANTS];
    for (int t = 0; t < NUM_TENANTS; t++) begin
      want_done[t] = 0;
      want_abort[t] = 0;
      want_cpl[t] = 0;
    end
    foreach (bags_all[i]) begin
      mg_bag b = bags_all[i];
      if (!b.started) continue;
      if (b.written) begin
        written++;
        want_done[b.tenant]++;
      end else if (b.logged) begin
        aborted++;
        want_abort[b.tenant]++;
        if (b.want_written && b.abort_causes == '0)
          fail($sformatf("%s aborted with cause %0d, expected written", bag_name(b), b.log_cause));
        if (!b.b_error)
          for (int l = 0; l < b.lines; l++)
            if (mem_writes.exists((b.out_addr >> 6) + longint'(l))) begin
              fail($sformatf("%s aborted but its vector was written", bag_name(b)));
              break;
            end
      end else begin
        fail($sformatf("%s never finished", bag_name(b)));
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      foreach (prog[t][i]) if (prog[t][i].record_sent) begin
        want_cpl[t]++;
        if (!prog[t][i].posted) fail($sformatf("tenant %0d desc %0d never posted", t, prog[t][i].seq));
        if (prog[t][i].total > prog[t][i].dispatched && !prog[t][i].unsent_seen)
          fail($sformatf("tenant %0d desc %0d unsent bags never reported", t, prog[t][i].seq));
      end
      if (bags_done_cnt[t] != want_done[t] || bags_abort_cnt[t] != want_abort[t])
        fail($sformatf("tenant %0d bag counters done %0d abort %0d, expected %0d and %0d", t,
                       bags_done_cnt[t], bags_abort_cnt[t], want_done[t], want_abort[t]));
      if (regs_cpl_cnt[t] != want_cpl[t] || df_cpl_seen[t] != want_cpl[t] || cq_b[t] != want_cpl[t])
        fail($sformatf("tenant %0d completions: regs %0d df %0d B %0d, expected %0d", t, regs_cpl_cnt[t],
                       df_cpl_seen[t], cq_b[t], want_cpl[t]));
      if (int'(mg_regs_cq_tail[t]) != cq_b[t])
        fail($sformatf("tenant %0d CQ_TAIL %0d, %0d entries posted", t, mg_regs_cq_tail[t], cq_b[t]));
      if (sp_held[t] != 0) fail($sformatf("tenant %0d still holds %0d slots", t, sp_held[t]));
      if (cpl_b_errors_pending[t] != 0) fail($sformatf("tenant %0d completion write error not logged", t));
      if (!mg_regs_tenant_idle[t]) fail($sformatf("tenant %0d not idle at the end", t));
    end
    if (stale_drops < chunks_stale_sent || stale_drops > chunks_stale_sent + chunks_maybe_drop)
      fail($sformatf("stale drops %0d, expected %0d to %0d", stale_drops, chunks_stale_sent,
                     chunks_stale_sent + chunks_maybe_drop));
    $display("%s: %0d bags written, %0d aborted, %0d chunks taken, %0d stale sent, %0d dropped, %0d aborts, %0d stops, %0d grants, %0d cycles",
             scenario, written, aborted, chunks_taken, chunks_stale_sent, stale_drops, aborts_seen,
             stops_seen, grants_seen, cycle);
  endfunction

  task automatic finish_test();
    final_checks();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  endtask

  `include "tb_host_merge_tests.svh"

  initial begin
    model_on = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    out_next = OutBase;
    init_state();
    drive_idle();
    case (scenario)
      "basic": run_basic();
      "sources": run_sources();
      "stale": run_stale();
      "repeat": run_repeat();
      "flagged": run_flagged();
      "stop": run_stop();
      "axi_err": run_axi_err();
      "teardown": run_teardown();
      "cq": run_cq();
      "random": run_random();
      "rate": run_rate();
      "det_rate": run_det_rate();
      "det_window": run_det_window();
      "det_park": run_det_park();
      "det_repeat": run_det_repeat();
      default: begin
        fail($sformatf("unknown scenario %s", scenario));
      end
    endcase
    finish_test();
  end

endmodule
