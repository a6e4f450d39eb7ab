// Bag splitter unit test against a model of the interleave, packets, credits and slots.
module tb_host_splitter;

  import cnmp_pkg::*;

  localparam int TraceLanes = 4;
  localparam int MaxCycles = 400000;
  localparam int NoBag = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  host_cfg_t regs_cfg;
  host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg;
  pattern_entry_t [PATTERN_ENTRIES-1:0] regs_pattern;
  host_table_t [NUM_TABLES-1:0] regs_tables;
  logic [NUM_TENANTS-1:0] sp_regs_tenant_idle;
  logic [NUM_TENANTS-1:0] df_sp_item_valid;
  host_item_t [NUM_TENANTS-1:0] df_sp_item;
  logic [NUM_TENANTS-1:0] sp_df_item_pop;
  logic [NUM_CHANNELS-1:0] sp_cp_valid;
  host_entry_t [NUM_CHANNELS-1:0] sp_cp_entry;
  logic [NUM_CHANNELS-1:0] cp_sp_ready;
  logic [NUM_CHANNELS-1:0] cp_sp_credit_valid;
  logic [NUM_CHANNELS-1:0] cp_sp_credit_rank;
  logic [NUM_CHANNELS-1:0][TENANT_W-1:0] cp_sp_credit_tenant;
  logic [NUM_CHANNELS-1:0][CREDIT_W-1:0] cp_sp_credit_count;
  logic [NUM_CHANNELS-1:0] cp_sp_slot_free_valid;
  logic [NUM_CHANNELS-1:0] cp_sp_slot_free_rank;
  logic [NUM_CHANNELS-1:0][RSLOT_W-1:0] cp_sp_slot_free_slot;
  logic [NUM_CHANNELS-1:0][TENANT_W-1:0] cp_sp_slot_free_tenant;
  logic [NUM_CHANNELS-1:0][RANKS_PER_CHANNEL-1:0] cp_sp_link_up;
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
  logic [TraceLanes-1:0] sp_mg_trace_valid;
  logic [TraceLanes-1:0][TENANT_W-1:0] sp_mg_trace_tenant;
  logic [TraceLanes-1:0][DEST_W-1:0] sp_mg_trace_dest;
  logic [TraceLanes-1:0][RSLOT_W-1:0] sp_mg_trace_slot;
  logic [NUM_TENANTS-1:0] mg_sp_trace_full;
  logic mg_sp_stop_valid;
  logic [TENANT_W-1:0] mg_sp_stop_tenant;
  logic [MSLOT_W-1:0] mg_sp_stop_slot;
  logic mg_sp_cpl_valid;
  logic [TENANT_W-1:0] mg_sp_cpl_tenant;

  cnmp_host_splitter u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cfg              (regs_cfg),
      .regs_tenant_cfg       (regs_tenant_cfg),
      .regs_pattern          (regs_pattern),
      .regs_tables           (regs_tables),
      .sp_regs_tenant_idle   (sp_regs_tenant_idle),
      .df_sp_item_valid      (df_sp_item_valid),
      .df_sp_item            (df_sp_item),
      .sp_df_item_pop        (sp_df_item_pop),
      .sp_cp_valid           (sp_cp_valid),
      .sp_cp_entry           (sp_cp_entry),
      .cp_sp_ready           (cp_sp_ready),
      .cp_sp_credit_valid    (cp_sp_credit_valid),
      .cp_sp_credit_rank     (cp_sp_credit_rank),
      .cp_sp_credit_tenant   (cp_sp_credit_tenant),
      .cp_sp_credit_count    (cp_sp_credit_count),
      .cp_sp_slot_free_valid (cp_sp_slot_free_valid),
      .cp_sp_slot_free_rank  (cp_sp_slot_free_rank),
      .cp_sp_slot_free_slot  (cp_sp_slot_free_slot),
      .cp_sp_slot_free_tenant(cp_sp_slot_free_tenant),
      .cp_sp_link_up         (cp_sp_link_up),
      .mg_sp_slot_valid      (mg_sp_slot_valid),
      .mg_sp_slot            (mg_sp_slot),
      .mg_sp_gen             (mg_sp_gen),
      .sp_mg_slot_take       (sp_mg_slot_take),
      .sp_mg_bag_start_valid (sp_mg_bag_start_valid),
      .sp_mg_bag_start       (sp_mg_bag_start),
      .sp_mg_bag_end_valid   (sp_mg_bag_end_valid),
      .sp_mg_bag_end         (sp_mg_bag_end),
      .sp_mg_desc_valid      (sp_mg_desc_valid),
      .sp_mg_desc            (sp_mg_desc),
      .mg_sp_release_valid   (mg_sp_release_valid),
      .mg_sp_release_tenant  (mg_sp_release_tenant),
      .mg_sp_stop_valid      (mg_sp_stop_valid),
      .mg_sp_stop_tenant     (mg_sp_stop_tenant),
      .mg_sp_stop_slot       (mg_sp_stop_slot),
      .mg_sp_cpl_valid       (mg_sp_cpl_valid),
      .mg_sp_cpl_tenant      (mg_sp_cpl_tenant),
      .sp_mg_trace_valid     (sp_mg_trace_valid),
      .sp_mg_trace_tenant    (sp_mg_trace_tenant),
      .sp_mg_trace_dest      (sp_mg_trace_dest),
      .sp_mg_trace_slot      (sp_mg_trace_slot),
      .mg_sp_trace_full      (mg_sp_trace_full)
  );

  // SCENARIO KNOBS
  string scenario;
  bit model_on;
  int errors;
  longint cycle;
  int ready_pct;  // channel port ready probability
  int gap_pct;  // descriptor fetch gap probability per head item
  int credit_delay_min;
  int credit_delay_max;
  int free_delay_max;
  int release_delay_max;
  int link_delay_max;
  bit full_items;  // four indices in every item but a bag's last
  longint hold_until[NUM_TENANTS];  // credit returns of the tenant held back until this cycle

  // INTERLEAVE MODEL
  // Written from the interleave rules: entry base + (i mod 2^k), local row
  // (i >> k) * count + ordinal, ordinals counted in ascending entry order per destination.
  int pat_dest[PATTERN_ENTRIES];  // -1 marks an invalid entry
  int pat_ordinal[PATTERN_ENTRIES];
  int pat_count[PATTERN_ENTRIES];
  int tbl_base[NUM_TABLES];
  int tbl_log2[NUM_TABLES];

  task automatic set_region(int table_id, int base, int log2, int dests[$]);
    int size;
    size = 1 << log2;
    tbl_base[table_id] = base;
    tbl_log2[table_id] = log2;
    for (int i = 0; i < size; i++) begin
      int d;
      int ordinal;
      int count;
      d = dests[i];
      ordinal = 0;
      count = 0;
      for (int j = 0; j < size; j++) begin
        if (dests[j] == d) begin
          count++;
          if (j < i) ordinal++;
        end
      end
      pat_dest[base+i] = d;
      pat_ordinal[base+i] = ordinal;
      pat_count[base+i] = count;
      regs_pattern[base+i] = '0;
      regs_pattern[base+i].valid = d >= 0;
      if (d >= 0) begin
        regs_pattern[base+i].channel = 4'(d / 2);
        regs_pattern[base+i].rank = 1'(d % 2);
        regs_pattern[base+i].ordinal = 8'(ordinal);
        regs_pattern[base+i].count = 9'(count);
      end
    end
    regs_tables[table_id] = '0;
    regs_tables[table_id].valid = 1'b1;
    regs_tables[table_id].fmt = FMT_BF16;
    regs_tables[table_id].dim = DIM_W'(128);
    regs_tables[table_id].pattern_base = PATTERN_W'(base);
    regs_tables[table_id].pattern_log2 = 4'(log2);
  endtask

  function automatic bit map_index(int table_id, int unsigned index, output int dest,
                                   output int unsigned row);
    int e;
    e = tbl_base[table_id] + int'(index & ((32'd1 << tbl_log2[table_id]) - 1));
    dest = pat_dest[e];
    row = (index >> tbl_log2[table_id]) * pat_count[e] + pat_ordinal[e];
    return pat_dest[e] >= 0;
  endfunction

  task automatic setup_pattern();
    int dests[$];
    regs_pattern = '0;
    regs_tables  = '0;
    for (int e = 0; e < PATTERN_ENTRIES; e++) pat_dest[e] = -1;

    // Table 0: 32 entries over all 24 destinations, eight of them twice
    dests.delete();
    for (int i = 0; i < 32; i++) dests.push_back((i * 7) % NUM_DEST);
    set_region(0, 0, 5, dests);

    // Table 1: one rank
    dests.delete();
    dests.push_back(17);
    set_region(1, 32, 0, dests);

    // Table 2: three destinations and one invalid entry
    dests = '{5, 5, 20, 9, 5, -1, 20, 9};
    set_region(2, 40, 3, dests);

    // Table 3: both ranks of channel 3, uneven
    dests = '{6, 7, 6, 6, 7, 6, 6, 6, 7, 6, 6, 7, 6, 6, 6, 6};
    set_region(3, 48, 4, dests);

    // Table 4: every destination once, in a scrambled order
    dests.delete();
    for (int i = 0; i < 32; i++) dests.push_back((i < NUM_DEST) ? (i * 5) % NUM_DEST : i % 3);
    set_region(4, 64, 5, dests);
  endtask

  // STIMULUS AND EXPECTED BAGS
  typedef struct {
    int tenant;
    int table_id;
    op_e op;
    bit det;
    int dim;
    longint unsigned out_ptr;
    int number;
    int length;
    bit weighted;
    bit desc_slot;
    bit exp_abort;
    cause_e exp_cause;
    bit exp_empty;
    bit teardown_any;  // may end aborted by teardown or complete
    bit stop_any;  // stopped by the merge, may end aborted or complete
    bit link_any;  // may end aborted by a link loss or complete
    bit bounded;  // stops at an invalid pattern entry
    int bounds_at;  // position of the first invalid index
    int merge_slot;
    int gen;
    bit started;
    bit ended;
    bit released;
    bit end_abort;
    cause_e end_cause;
    logic [NUM_DEST-1:0] end_sources;
    logic [NUM_DEST-1:0] exp_sources;
    logic [NUM_DEST-1:0] touched;
    logic [NUM_DEST-1:0] finished;
    logic [NUM_DEST-1:0][RSLOT_W-1:0] rank_slot;
  } bag_t;

  typedef struct {
    int tenant;
    int bags;
    bit refused;
    bit axi_error;
    cause_e cause;
    bit desc_slot;
    int tag;
    int desc_index;
    bit seen;
  } desc_t;

  bag_t bag[$];
  desc_t desc[$];
  host_item_t items[NUM_TENANTS][$];
  int tenant_bags[NUM_TENANTS][$];  // bag ids in start order
  int tenant_descs[NUM_TENANTS][$];  // descriptor ids in completion order
  bit tenant_slot_toggle[NUM_TENANTS];
  int unsigned exp_row[int][$];  // key bag * 32 + destination
  int unsigned exp_weight[int][$];
  int got_rows[int];
  longint idx_total;

  // ORDER TRACE MODEL
  // Trace entries must follow each deterministic bag's indices in order and name the rank slot
  // of the bag at the destination. The merge side consumes them at a programmed pace.
  bit det_next;  // descriptors added next are deterministic
  int exp_trace[int][$];  // destinations in index order, per bag
  int trace_slot[int];  // rank slot named by the trace, key bag * 32 + destination
  int trace_occ[NUM_TENANTS];
  int trace_max;
  int trace_pct;  // chance per cycle that the merge takes one entry of a tenant
  longint trace_hold_until;
  int stops_sent;
  longint stop_at[$];  // cycles at which the merge stops an open deterministic bag

  // COMPLETION MODEL
  // A descriptor's completion posts once every bag started for it has been released.
  typedef struct {
    longint due;
    int bags;  // bags released of the tenant when it may post
  } cpl_wait_t;

  cpl_wait_t cpl_wait[NUM_TENANTS][$];
  int cpl_cum[NUM_TENANTS];
  int released_bags[NUM_TENANTS];
  int live_descs[NUM_TENANTS];
  int dead_entries;

  function automatic int key(int b, int d);
    return b * 32 + d;
  endfunction

  // One descriptor of the tenant. Error kinds: 0 none, 1 bag with bad offsets, 2 bag over
  // 65,535, 3 AXI read error in the middle of a bag.
  task automatic add_desc(int t, int table_id, op_e op, int nbags, int max_len, int empty_pct,
                          int error_kind);
    host_item_t it;
    desc_info_t info;
    desc_t dr;
    int did;
    int dim;
    longint unsigned out_ptr;
    int error_bag;

    dim = 16 * $urandom_range(16, 1);
    out_ptr = {$urandom, 6'b0};
    did = desc.size();
    error_bag = (error_kind != 0) ? $urandom_range(nbags - 1, 0) : -1;

    dr = '{
        tenant: t,
        bags: 0,
        refused: 1'b0,
        axi_error: 1'b0,
        cause: CAUSE_NONE,
        desc_slot: tenant_slot_toggle[t],
        tag: $urandom_range(65535, 0),
        desc_index: did,
        seen: 1'b0
    };
    tenant_slot_toggle[t] = !tenant_slot_toggle[t];

    info = '0;
    info.out_ptr = out_ptr;
    info.bags = nbags;
    info.desc_index = did;
    info.tag = 16'(dr.tag);
    info.dim = DIM_W'(dim);
    info.table_id = TABLE_W'(table_id);
    info.det = det_next;
    info.fmt = FMT_BF16;
    info.op = op;
    it = '0;
    it.kind = ITEM_DESC;
    it.info = 192'(info);
    items[t].push_back(it);

    for (int b = 0; b < nbags; b++) begin
      bag_t bg;
      bag_info_t bi;
      int len;
      int bid;
      int pos;
      bit stop;
      len = ($urandom_range(99, 0) < empty_pct) ? 0 : $urandom_range(max_len, 1);
      bid = bag.size();
      bg = '{
          tenant: t,
          table_id: table_id,
          op: op,
          det: det_next,
          dim: dim,
          out_ptr: out_ptr,
          number: b,
          length: len,
          weighted: op == OP_WSUM,
          desc_slot: dr.desc_slot,
          exp_abort: 1'b0,
          exp_cause: CAUSE_NONE,
          exp_empty: len == 0,
          teardown_any: 1'b0,
          stop_any: 1'b0,
          link_any: 1'b0,
          bounded: 1'b0,
          bounds_at: 0,
          merge_slot: -1,
          gen: 0,
          started: 1'b0,
          ended: 1'b0,
          released: 1'b0,
          end_abort: 1'b0,
          end_cause: CAUSE_NONE,
          end_sources: '0,
          exp_sources: '0,
          touched: '0,
          finished: '0,
          rank_slot: '0
      };
      bi = '0;
      bi.length = 17'(len);
      bi.number = b;
      it = '0;
      it.kind = ITEM_BAG;
      it.info = 192'(bi);
      stop = 1'b0;

      if (b == error_bag && error_kind == 1) begin
        it.error = 1'b1;
        it.cause = CAUSE_OFFSETS;
        bg.exp_abort = 1'b1;
        bg.exp_cause = CAUSE_OFFSETS;
        bg.exp_empty = 1'b0;
        stop = 1'b1;
      end else if (b == error_bag && error_kind == 2) begin
        bi.length = 17'(BAG_LEN_MAX + 1 + $urandom_range(1000, 0));
        it.info = 192'(bi);
        it.error = 1'b1;
        it.cause = CAUSE_BAG_LEN;
        bg.length = BAG_LEN_MAX;
        bg.exp_abort = 1'b1;
        bg.exp_cause = CAUSE_BAG_LEN;
        bg.exp_empty = 1'b0;
        stop = 1'b1;
      end
      items[t].push_back(it);
      dr.bags++;
      tenant_bags[t].push_back(bid);

      pos = 0;
      while (!stop && pos < len) begin
        int n;
        n = full_items ? 4 : $urandom_range(4, 1);
        if (n > len - pos) n = len - pos;
        it = '0;
        it.kind = ITEM_IDX;
        it.count = 3'(n);
        if (b == error_bag && error_kind == 3 && pos + n < len && pos > 0) begin
          it.error = 1'b1;
          it.cause = CAUSE_AXI_RD;
          it.count = '0;
          items[t].push_back(it);
          if (!bg.bounded) begin
            bg.exp_abort = 1'b1;
            bg.exp_cause = CAUSE_AXI_RD;
          end
          dr.axi_error = 1'b1;
          stop = 1'b1;
          break;
        end
        for (int l = 0; l < n; l++) begin
          int unsigned index;
          int d;
          int unsigned row;
          index = $urandom_range(1 << 20, 0);
          it.index[l] = index;
          it.weight[l] = $urandom;
          if (!bg.bounded) begin
            if (map_index(table_id, index, d, row)) begin
              if (det_next) exp_trace[bid].push_back(d);
              exp_row[key(bid, d)].push_back(row);
              exp_weight[key(bid, d)].push_back(it.weight[l]);
              bg.exp_sources[d] = 1'b1;
            end else begin
              bg.bounded   = 1'b1;
              bg.bounds_at = pos + l;
              bg.exp_abort = 1'b1;
              bg.exp_cause = CAUSE_BOUNDS;
            end
          end
        end
        pos += n;
        it.last = pos == len;
        items[t].push_back(it);
        idx_total += n;
      end
      bag.push_back(bg);
      if (dr.axi_error) break;
    end

    it = '0;
    it.kind = ITEM_END;
    if (dr.axi_error) begin
      it.error = 1'b1;
      it.cause = CAUSE_AXI_RD;
      dr.cause = CAUSE_AXI_RD;
    end
    items[t].push_back(it);
    desc.push_back(dr);
    tenant_descs[t].push_back(did);
  endtask

  task automatic add_refused_desc(int t);
    host_item_t it;
    desc_info_t info;
    desc_t dr;
    int did;
    did = desc.size();
    dr = '{
        tenant: t,
        bags: 0,
        refused: 1'b1,
        axi_error: 1'b0,
        cause: CAUSE_DESC,
        desc_slot: tenant_slot_toggle[t],
        tag: $urandom_range(65535, 0),
        desc_index: did,
        seen: 1'b0
    };
    tenant_slot_toggle[t] = !tenant_slot_toggle[t];
    info = '0;
    info.desc_index = did;
    info.tag = 16'(dr.tag);
    info.dim = DIM_W'(64);
    it = '0;
    it.kind = ITEM_DESC;
    it.error = 1'b1;
    it.cause = CAUSE_DESC;
    it.info = 192'(info);
    items[t].push_back(it);
    desc.push_back(dr);
    tenant_descs[t].push_back(did);
  endtask

  // DESCRIPTOR FETCH MODEL
  // Head items are held in flops. A tenant may show a gap before its next head.
  int head_gap[NUM_TENANTS];
  bit teardown_drop[NUM_TENANTS];  // fetch stopped by teardown
  longint first_pop_cycle;
  longint last_pop_cycle;

  task automatic drive_df();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      df_sp_item_valid[t] = items[t].size() > 0 && head_gap[t] == 0 && !teardown_drop[t];
      df_sp_item[t] = (items[t].size() > 0) ? items[t][0] : '0;
    end
  endtask

  task automatic sample_df();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (head_gap[t] > 0) head_gap[t]--;
      if (sp_df_item_pop[t]) begin
        if (!df_sp_item_valid[t]) begin
          $display("ERROR: cycle %0d pop of tenant %0d without a valid head", cycle, t);
          errors++;
        end else begin
          if (first_pop_cycle < 0) first_pop_cycle = cycle;
          last_pop_cycle = cycle;
          if (items[t][0].kind == ITEM_DESC) begin
            live_descs[t]++;
            if (live_descs[t] > 2) fail($sformatf("tenant %0d has a third descriptor in progress", t));
          end
          void'(items[t].pop_front());
          if ($urandom_range(99, 0) < gap_pct) head_gap[t] = $urandom_range(12, 1);
        end
      end
    end
  endtask

  // CHANNEL PORT MODEL
  // Each rank's entry stream is cut into packets, checked against the bag model, and the
  // rank returns credits and frees slots after a delay.
  typedef struct {
    longint due;
    int tenant;
    int count;
  } credit_ret_t;

  typedef struct {
    longint due;
    int tenant;
    int slot;
  } slot_free_t;

  int open_bag[NUM_DEST];  // bag of the open packet, or NoBag
  int open_count[NUM_DEST];
  int credits[NUM_TENANTS][NUM_DEST];
  int slot_owner[NUM_DEST][RANK_SLOTS];  // bag, or NoBag
  int slots_held[NUM_TENANTS][NUM_DEST];
  bit link_up[NUM_DEST];
  longint link_at[NUM_DEST];
  credit_ret_t credit_q[NUM_DEST][$];
  slot_free_t free_q[NUM_DEST][$];
  longint drop_at[$];  // link losses of the link scenario
  int drop_dest[$];
  int drop_len[$];
  int packets_sent;
  int close_markers;
  int end_markers;

  function automatic int bag_of_slot(int merge_slot, int gen);
    for (int b = bag.size() - 1; b >= 0; b--) begin
      if (bag[b].started && !bag[b].released && bag[b].merge_slot == merge_slot &&
          bag[b].gen == gen) begin
        return b;
      end
    end
    return NoBag;
  endfunction

  task automatic fail(string msg);
    $display("ERROR: cycle %0d %s", cycle, msg);
    errors++;
  endtask

  task automatic close_packet(int d, int t);
    int delay;
    packets_sent++;
    delay = $urandom_range(credit_delay_max, credit_delay_min);
    credit_q[d].push_back('{due: cycle + longint'(delay), tenant: t, count: 1});
  endtask

  task automatic finish_bag_at(int b, int d, bit abort_bag);
    if (bag[b].finished[d]) fail($sformatf("bag %0d ended twice at destination %0d", b, d));
    bag[b].finished[d] = 1'b1;
    if (abort_bag ? !(bag[b].exp_abort || bag[b].teardown_any || bag[b].link_any ||
                      bag[b].stop_any) :
        (bag[b].exp_abort && !bag[b].teardown_any && !bag[b].link_any && !bag[b].stop_any)) begin
      fail($sformatf("bag %0d at destination %0d ends with abort_bag %0d", b, d, abort_bag));
    end
    if (!abort_bag && got_rows[key(b, d)] != exp_row[key(b, d)].size()) begin
      fail($sformatf(
           "bag %0d at destination %0d ends after %0d of %0d rows",
           b,
           d,
           got_rows[key(
               b, d
           )],
           exp_row[key(
               b, d
           )].size()
           ));
    end
    free_q[d].push_back('{due: cycle + longint'($urandom_range(free_delay_max, 1)),
                        tenant: bag[b].tenant, slot: int'(bag[b].rank_slot[d])});
  endtask

  task automatic take_entry(int c, host_entry_t e);
    int d;
    int b;
    int t;
    int cap;
    d = 2 * c + int'(e.rank);
    t = int'(e.tenant);
    // The channel port discards entries for a rank whose link is down.
    if (!link_up[d]) begin
      dead_entries++;
      return;
    end
    b = bag_of_slot(int'(e.merge_slot), int'(e.gen));
    if (b == NoBag) begin
      fail($sformatf(
           "entry for destination %0d names no open bag (slot %0d gen %0d)", d, e.merge_slot, e.gen
           ));
      return;
    end
    if (bag[b].tenant != t) fail($sformatf("bag %0d entry carries tenant %0d", b, t));
    if (e.table_id != TABLE_W'(bag[b].table_id)) fail($sformatf("bag %0d entry table", b));
    if (e.weighted != bag[b].weighted) fail($sformatf("bag %0d entry weighted flag", b));
    if (e.det != bag[b].det) fail($sformatf("bag %0d entry det flag", b));
    if (bag[b].finished[d]) fail($sformatf("bag %0d entry after its end at %0d", b, d));
    cap = bag[b].weighted ? WEIGHTED_ENTRIES : PLAIN_ENTRIES;

    case (e.kind)
      ENTRY_ROW: begin
        int k;
        k = key(b, d);
        if (e.pkt_first) begin
          if (open_bag[d] != NoBag) fail($sformatf("packet opened at %0d over an open one", d));
          if (credits[t][d] <= 0) fail($sformatf("tenant %0d packet at %0d without credit", t, d));
          credits[t][d]--;
          open_bag[d]   = b;
          open_count[d] = 0;
          if (e.bag_first) begin
            if (bag[b].touched[d]) fail($sformatf("bag %0d second bag_first at %0d", b, d));
            if (slot_owner[d][e.rank_slot] != NoBag) begin
              fail($sformatf("rank slot %0d at %0d given while in use", e.rank_slot, d));
            end
            slot_owner[d][e.rank_slot] = b;
            slots_held[t][d]++;
            if (slots_held[t][d] > int'(regs_tenant_cfg[t].rank_quota)) begin
              fail($sformatf("tenant %0d over its rank quota at %0d", t, d));
            end
            bag[b].touched[d]   = 1'b1;
            bag[b].rank_slot[d] = e.rank_slot;
          end else if (!bag[b].touched[d]) begin
            fail($sformatf("bag %0d first packet at %0d without bag_first", b, d));
          end
        end else if (open_bag[d] != b) begin
          fail($sformatf("row of bag %0d at %0d outside its packet", b, d));
        end
        if (bag[b].touched[d] && e.rank_slot != bag[b].rank_slot[d]) begin
          fail($sformatf("bag %0d rank slot changes at %0d", b, d));
        end
        open_count[d]++;
        if (open_count[d] > cap) fail($sformatf("packet at %0d over %0d entries", d, cap));
        if (got_rows[k] >= exp_row[k].size()) begin
          fail($sformatf("bag %0d extra row at destination %0d", b, d));
        end else begin
          if (e.local_row != exp_row[k][got_rows[k]]) begin
            fail($sformatf(
                 "bag %0d destination %0d row %0d is %0d, expected %0d",
                 b,
                 d,
                 got_rows[k],
                 e.local_row,
                 exp_row[k][got_rows[k]]
                 ));
          end
          if (bag[b].weighted && e.weight != exp_weight[k][got_rows[k]]) begin
            fail($sformatf("bag %0d destination %0d weight mismatch", b, d));
          end
          got_rows[k]++;
        end
        if (e.abort_bag) fail($sformatf("bag %0d row entry with abort_bag", b));
        if (e.pkt_last) begin
          open_bag[d] = NoBag;
          close_packet(d, t);
          if (e.bag_last) finish_bag_at(b, d, 1'b0);
        end else if (e.bag_last) begin
          fail($sformatf("bag %0d bag_last without pkt_last", b));
        end
      end
      ENTRY_CLOSE: begin
        close_markers++;
        if (open_bag[d] != b)
          fail($sformatf("close at %0d of a packet bag %0d does not own", d, b));
        if (!e.pkt_last) fail("close marker without pkt_last");
        open_bag[d] = NoBag;
        close_packet(d, t);
        if (e.bag_last) finish_bag_at(b, d, e.abort_bag);
        else if (e.abort_bag) fail("abort_bag on a close without bag_last");
      end
      ENTRY_END: begin
        end_markers++;
        if (open_bag[d] != NoBag) fail($sformatf("end-only packet at %0d over an open one", d));
        if (!e.pkt_first || !e.pkt_last || !e.bag_last) fail("end-only packet flags");
        if (!bag[b].touched[d]) fail($sformatf("end of bag %0d at untouched %0d", b, d));
        if (credits[t][d] <= 0) fail($sformatf("tenant %0d end at %0d without credit", t, d));
        credits[t][d]--;
        close_packet(d, t);
        finish_bag_at(b, d, e.abort_bag);
      end
      default: fail("unknown entry kind");
    endcase
  endtask

  // The rank's state and everything in flight to it are lost. Bags that may have touched it
  // can end aborted, and ended bags no longer wait for its last packet.
  task automatic link_drop(int d);
    link_up[d]  = 1'b0;
    open_bag[d] = NoBag;
    credit_q[d].delete();
    free_q[d].delete();
    for (int s = 0; s < RANK_SLOTS; s++) slot_owner[d][s] = NoBag;
    for (int t = 0; t < NUM_TENANTS; t++) slots_held[t][d] = 0;
    for (int b = 0; b < bag.size(); b++) begin
      if (!bag[b].ended) begin
        if (bag[b].exp_sources[d]) bag[b].link_any = 1'b1;
        bag[b].touched[d]  = 1'b0;
        bag[b].finished[d] = 1'b0;
      end else if (!bag[b].released && bag[b].end_sources[d]) begin
        bag[b].touched[d]  = 1'b1;
        bag[b].finished[d] = 1'b1;
      end
    end
  endtask

  task automatic drive_cp();
    for (int i = 0; i < drop_at.size(); i++) begin
      if (drop_at[i] == cycle) begin
        link_drop(drop_dest[i]);
        link_at[drop_dest[i]] = cycle + longint'(drop_len[i]);
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cp_sp_ready[c] = $urandom_range(99, 0) < ready_pct;
      cp_sp_credit_valid[c] = 1'b0;
      cp_sp_credit_rank[c] = 1'b0;
      cp_sp_credit_tenant[c] = '0;
      cp_sp_credit_count[c] = '0;
      cp_sp_slot_free_valid[c] = 1'b0;
      cp_sp_slot_free_rank[c] = 1'b0;
      cp_sp_slot_free_slot[c] = '0;
      cp_sp_slot_free_tenant[c] = '0;
      for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
        int d;
        d = 2 * c + r;
        if (!link_up[d] && cycle >= link_at[d]) begin
          link_up[d] = 1'b1;
          for (int t = 0; t < NUM_TENANTS; t++)
          credits[t][d] = int'(regs_tenant_cfg[t].mbx_credits);
        end
        cp_sp_link_up[c][r] = link_up[d];
      end
      // One credit return and one slot free per channel and cycle, returns of one tenant and
      // rank that are due being summed.
      for (int r = 0; r < RANKS_PER_CHANNEL && !cp_sp_credit_valid[c]; r++) begin
        int d;
        d = 2 * c + r;
        for (int i = 0; i < credit_q[d].size(); i++) begin
          int t;
          t = credit_q[d][i].tenant;
          if (credit_q[d][i].due <= cycle && cycle >= hold_until[t]) begin
            int sum;
            sum = 0;
            for (int j = credit_q[d].size() - 1; j >= 0; j--) begin
              if (credit_q[d][j].tenant == t && credit_q[d][j].due <= cycle) begin
                sum += credit_q[d][j].count;
                credit_q[d].delete(j);
              end
            end
            cp_sp_credit_valid[c]  = 1'b1;
            cp_sp_credit_rank[c]   = 1'(r);
            cp_sp_credit_tenant[c] = TENANT_W'(t);
            cp_sp_credit_count[c]  = CREDIT_W'(sum);
            credits[t][d] += sum;
            break;
          end
        end
      end
      for (int r = 0; r < RANKS_PER_CHANNEL && !cp_sp_slot_free_valid[c]; r++) begin
        int d;
        d = 2 * c + r;
        if (free_q[d].size() > 0 && free_q[d][0].due <= cycle) begin
          slot_free_t f;
          f = free_q[d].pop_front();
          cp_sp_slot_free_valid[c] = 1'b1;
          cp_sp_slot_free_rank[c] = 1'(r);
          cp_sp_slot_free_slot[c] = RSLOT_W'(f.slot);
          cp_sp_slot_free_tenant[c] = TENANT_W'(f.tenant);
          slot_owner[d][f.slot] = NoBag;
          slots_held[f.tenant][d]--;
        end
      end
    end
  endtask

  task automatic sample_cp();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (sp_cp_valid[c] && cp_sp_ready[c]) take_entry(c, sp_cp_entry[c]);
    end
  endtask

  // MERGE MODEL
  // A slot is released a random delay after its bag has ended at the merge and its last
  // packet has left for every source, as a merge frees it only after reading the partials.
  typedef struct {
    longint due;
    int bag_id;
  } release_t;

  int mslot_free[$];
  int mslot_gen[MERGE_SLOTS];
  bit offer_valid;
  int offer_slot;
  release_t release_q[$];
  int merge_held[NUM_TENANTS];

  task automatic drive_mg();
    mg_sp_cpl_valid = 1'b0;
    mg_sp_cpl_tenant = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (cpl_wait[t].size() > 0 && cpl_wait[t][0].due <= cycle &&
          released_bags[t] >= cpl_wait[t][0].bags) begin
        void'(cpl_wait[t].pop_front());
        mg_sp_cpl_valid = 1'b1;
        mg_sp_cpl_tenant = TENANT_W'(t);
        live_descs[t]--;
        break;
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (cycle >= trace_hold_until && trace_occ[t] > 0 && $urandom_range(99, 0) < trace_pct) begin
        trace_occ[t]--;
      end
      mg_sp_trace_full[t] = trace_occ[t] >= 1024 - 64;
    end
    mg_sp_stop_valid = 1'b0;
    if (stop_at.size() > 0 && stop_at[0] <= cycle) begin
      int pick;
      void'(stop_at.pop_front());
      pick = NoBag;
      for (int b = 0; b < bag.size() && pick == NoBag; b++) begin
        if (bag[b].det && bag[b].started && !bag[b].ended && bag[b].touched != '0) pick = b;
      end
      if (pick != NoBag) begin
        bag[pick].stop_any = 1'b1;
        mg_sp_stop_valid = 1'b1;
        mg_sp_stop_tenant = TENANT_W'(bag[pick].tenant);
        mg_sp_stop_slot = MSLOT_W'(bag[pick].merge_slot);
        stops_sent++;
      end else begin
        // A stop for a slot that holds no open bag of the tenant changes nothing.
        for (int b = 0; b < bag.size() && pick == NoBag; b++) begin
          if (bag[b].released) pick = b;
        end
        if (pick != NoBag) begin
          mg_sp_stop_valid = 1'b1;
          mg_sp_stop_tenant = TENANT_W'(bag[pick].tenant);
          mg_sp_stop_slot = MSLOT_W'(bag[pick].merge_slot);
        end
      end
    end
    mg_sp_slot_valid = offer_valid;
    mg_sp_slot = MSLOT_W'(offer_slot);
    mg_sp_gen = GEN_W'(mslot_gen[offer_slot]);
    mg_sp_release_valid = 1'b0;
    mg_sp_release_tenant = '0;
    for (int i = 0; i < release_q.size(); i++) begin
      int b;
      b = release_q[i].bag_id;
      if (release_q[i].due <= cycle && (bag[b].finished & bag[b].end_sources) == bag[b].end_sources) begin
        release_q.delete(i);
        bag[b].released = 1'b1;
        released_bags[bag[b].tenant]++;
        mg_sp_release_valid = 1'b1;
        mg_sp_release_tenant = TENANT_W'(bag[b].tenant);
        mslot_gen[bag[b].merge_slot] = (mslot_gen[bag[b].merge_slot] + 1) % (1 << GEN_W);
        mslot_free.push_back(bag[b].merge_slot);
        merge_held[bag[b].tenant]--;
        break;
      end
    end
  endtask

  task automatic sample_trace();
    for (int l = 0; l < TraceLanes; l++) begin
      int t;
      int b;
      int d;
      if (!sp_mg_trace_valid[l]) continue;
      t = int'(sp_mg_trace_tenant[l]);
      d = int'(sp_mg_trace_dest[l]);
      if (l > 0 && !sp_mg_trace_valid[l-1]) fail("order trace lanes not packed");
      b = NoBag;
      for (int i = bag.size() - 1; i >= 0 && b == NoBag; i--) begin
        if (bag[i].tenant == t && bag[i].started && !bag[i].ended) b = i;
      end
      if (b == NoBag || !bag[b].det) begin
        fail($sformatf("order trace entry of tenant %0d outside a deterministic bag", t));
        continue;
      end
      trace_occ[t]++;
      if (trace_occ[t] > trace_max) trace_max = trace_occ[t];
      if (trace_occ[t] > 1024) fail($sformatf("tenant %0d order trace overrun", t));
      if (exp_trace[b].size() == 0) begin
        fail($sformatf("bag %0d extra order trace entry", b));
      end else if (exp_trace[b].pop_front() != d) begin
        fail($sformatf("bag %0d order trace names destination %0d out of order", b, d));
      end
      if (trace_slot.exists(key(b, d)) && trace_slot[key(b, d)] != int'(sp_mg_trace_slot[l])) begin
        fail($sformatf("bag %0d order trace changes rank slot at %0d", b, d));
      end
      trace_slot[key(b, d)] = int'(sp_mg_trace_slot[l]);
    end
  endtask

  task automatic sample_mg();
    if (sp_mg_slot_take && !offer_valid) fail("merge slot taken while none offered");
    if (sp_mg_bag_start_valid) begin
      int t;
      int b;
      t = int'(sp_mg_bag_start.tenant);
      if (tenant_bags[t].size() == 0) begin
        fail($sformatf("bag start of tenant %0d with no bag expected", t));
      end else begin
        longint unsigned addr;
        b = tenant_bags[t].pop_front();
        bag[b].started = 1'b1;
        bag[b].merge_slot = int'(sp_mg_bag_start.merge_slot);
        bag[b].gen = int'(sp_mg_bag_start.gen);
        if (sp_mg_bag_start.merge_slot != MSLOT_W'(offer_slot) ||
            sp_mg_bag_start.gen != GEN_W'(mslot_gen[offer_slot])) begin
          fail($sformatf("bag %0d start does not carry the offered slot", b));
        end
        addr = bag[b].out_ptr + 64'(4 * bag[b].number * bag[b].dim);
        if (sp_mg_bag_start.out_addr != addr) begin
          fail($sformatf("bag %0d out_addr %h, expected %h", b, sp_mg_bag_start.out_addr, addr));
        end
        if (sp_mg_bag_start.bag != 32'(bag[b].number) ||
            sp_mg_bag_start.length != BAG_LEN_W'(bag[b].length) ||
            sp_mg_bag_start.op != bag[b].op || sp_mg_bag_start.dim != DIM_W'(bag[b].dim) ||
            sp_mg_bag_start.desc_slot != bag[b].desc_slot || sp_mg_bag_start.det != bag[b].det) begin
          fail($sformatf("bag %0d start fields", b));
        end
        merge_held[t]++;
        if (merge_held[t] > int'(regs_tenant_cfg[t].merge_quota)) begin
          fail($sformatf("tenant %0d over its merge quota", t));
        end
      end
    end
    if (sp_mg_slot_take || !offer_valid) begin
      offer_valid = mslot_free.size() > 0;
      if (offer_valid) offer_slot = mslot_free.pop_front();
    end
    if (sp_mg_bag_end_valid) begin
      int b;
      b = NoBag;
      for (int i = bag.size() - 1; i >= 0; i--) begin
        if (bag[i].started && !bag[i].ended && bag[i].merge_slot == int'(sp_mg_bag_end.merge_slot)) begin
          b = i;
        end
      end
      if (b == NoBag) begin
        fail($sformatf("bag end for slot %0d that holds no open bag", sp_mg_bag_end.merge_slot));
      end else begin
        bag[b].ended = 1'b1;
        bag[b].end_abort = sp_mg_bag_end.abort_bag;
        bag[b].end_cause = sp_mg_bag_end.cause;
        bag[b].end_sources = sp_mg_bag_end.sources;
        release_q.push_back('{due: cycle + longint'($urandom_range(release_delay_max, 1)),
                            bag_id: b});
        if (bag[b].teardown_any && sp_mg_bag_end.abort_bag) begin
          bag[b].exp_abort = 1'b1;
          bag[b].exp_cause = CAUSE_TEARDOWN;
          bag[b].exp_empty = 1'b0;
        end
        if (bag[b].stop_any && sp_mg_bag_end.abort_bag && !bag[b].exp_abort) begin
          bag[b].exp_abort = 1'b1;
          bag[b].exp_cause = CAUSE_ABORT;
          bag[b].exp_empty = 1'b0;
        end
        if (bag[b].link_any && sp_mg_bag_end.abort_bag && !bag[b].exp_abort) begin
          bag[b].exp_abort = 1'b1;
          bag[b].exp_cause = CAUSE_LINK;
        end
        if (sp_mg_bag_end.empty != bag[b].exp_empty) fail($sformatf("bag %0d empty flag", b));
        if (sp_mg_bag_end.abort_bag != bag[b].exp_abort) begin
          fail($sformatf(
               "bag %0d abort_bag %0d, expected %0d", b, sp_mg_bag_end.abort_bag, bag[b].exp_abort
               ));
        end else if (bag[b].exp_abort && sp_mg_bag_end.cause != bag[b].exp_cause) begin
          fail($sformatf("bag %0d cause %0d, expected %0d", b, sp_mg_bag_end.cause, bag[b].exp_cause
               ));
        end
        if (!bag[b].exp_abort && sp_mg_bag_end.sources != bag[b].exp_sources) begin
          fail($sformatf(
               "bag %0d sources %h, expected %h", b, sp_mg_bag_end.sources, bag[b].exp_sources));
        end
      end
    end
    if (sp_mg_desc_valid) begin
      int t;
      t = int'(sp_mg_desc.tenant);
      cpl_cum[t] += int'(sp_mg_desc.bags);
      cpl_wait[t].push_back('{due: cycle + longint'($urandom_range(release_delay_max, 1)),
                              bags: cpl_cum[t]});
      if (tenant_descs[t].size() == 0) begin
        fail($sformatf("descriptor record of tenant %0d with none expected", t));
      end else begin
        int di;
        di = tenant_descs[t].pop_front();
        desc[di].seen = 1'b1;
        if (sp_mg_desc.desc_slot != desc[di].desc_slot || sp_mg_desc.tag != 16'(desc[di].tag) ||
            sp_mg_desc.desc_index != 32'(desc[di].desc_index) ||
            sp_mg_desc.bags != 32'(desc[di].bags)) begin
          fail($sformatf(
               "descriptor %0d record fields (bags %0d, expected %0d)",
               di,
               sp_mg_desc.bags,
               desc[di].bags
               ));
        end
        if (desc[di].refused && (sp_mg_desc.status != CPL_DESC || sp_mg_desc.cause != CAUSE_DESC)) begin
          fail($sformatf("descriptor %0d refusal status", di));
        end
        if (desc[di].axi_error && (sp_mg_desc.status != CPL_AXI || sp_mg_desc.cause != CAUSE_AXI_RD)) begin
          fail($sformatf("descriptor %0d AXI status", di));
        end
        if (!desc[di].refused && !desc[di].axi_error && sp_mg_desc.status != CPL_OK) begin
          fail($sformatf("descriptor %0d status", di));
        end
      end
    end
  endtask

  // CONFIGURATION
  task automatic config_tenant(int t, int weight, int merge_quota, int rank_quota, int credits_max);
    regs_tenant_cfg[t] = '0;
    regs_tenant_cfg[t].enable = 1'b1;
    regs_tenant_cfg[t].weight = WEIGHT_W'(weight);
    regs_tenant_cfg[t].merge_quota = 9'(merge_quota);
    regs_tenant_cfg[t].rank_quota = QUOTA_W'(rank_quota);
    regs_tenant_cfg[t].mbx_credits = CREDIT_W'(credits_max);
  endtask

  task automatic model_reset();
    bag.delete();
    desc.delete();
    exp_row.delete();
    exp_weight.delete();
    got_rows.delete();
    idx_total = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      items[t].delete();
      tenant_bags[t].delete();
      tenant_descs[t].delete();
      tenant_slot_toggle[t] = 1'b0;
      head_gap[t] = 0;
      teardown_drop[t] = 1'b0;
      hold_until[t] = 0;
      merge_held[t] = 0;
      trace_occ[t] = 0;
      cpl_wait[t].delete();
      cpl_cum[t] = 0;
      released_bags[t] = 0;
      live_descs[t] = 0;
      for (int d = 0; d < NUM_DEST; d++) begin
        credits[t][d] = 0;
        slots_held[t][d] = 0;
      end
    end
    for (int d = 0; d < NUM_DEST; d++) begin
      open_bag[d] = NoBag;
      open_count[d] = 0;
      link_up[d] = 1'b0;
      link_at[d] = longint'($urandom_range(link_delay_max, 2));
      credit_q[d].delete();
      free_q[d].delete();
      for (int s = 0; s < RANK_SLOTS; s++) slot_owner[d][s] = NoBag;
    end
    mslot_free.delete();
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      mslot_free.push_back(s);
      mslot_gen[s] = s % (1 << GEN_W);
    end
    offer_valid = 1'b0;
    offer_slot  = 0;
    release_q.delete();
    exp_trace.delete();
    trace_slot.delete();
    trace_max = 0;
    trace_pct = 100;
    trace_hold_until = 0;
    stops_sent = 0;
    stop_at.delete();
    dead_entries = 0;
    det_next = 1'b0;
    packets_sent = 0;
    close_markers = 0;
    end_markers = 0;
    first_pop_cycle = -1;
    last_pop_cycle = -1;
    drop_at.delete();
    drop_dest.delete();
    drop_len.delete();
  endtask

  task automatic drive_idle();
    regs_cfg = '0;
    regs_cfg.enable = 1'b1;
    df_sp_item_valid = '0;
    df_sp_item = '0;
    cp_sp_ready = '0;
    cp_sp_credit_valid = '0;
    cp_sp_credit_rank = '0;
    cp_sp_credit_tenant = '0;
    cp_sp_credit_count = '0;
    cp_sp_slot_free_valid = '0;
    cp_sp_slot_free_rank = '0;
    cp_sp_slot_free_slot = '0;
    cp_sp_slot_free_tenant = '0;
    cp_sp_link_up = '0;
    mg_sp_slot_valid = 1'b0;
    mg_sp_slot = '0;
    mg_sp_gen = '0;
    mg_sp_release_valid = 1'b0;
    mg_sp_release_tenant = '0;
    mg_sp_trace_full = '0;
    mg_sp_stop_valid = 1'b0;
    mg_sp_stop_tenant = '0;
    mg_sp_stop_slot = '0;
    mg_sp_cpl_valid = 1'b0;
    mg_sp_cpl_tenant = '0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    #2;
    model_on = 1'b0;
    rst_n = 1'b0;
    drive_idle();
    for (int t = 0; t < NUM_TENANTS; t++) config_tenant(t, 1, 0, 0, 0);
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    model_on = 1'b1;
  endtask

  // One cycle of the models: drive at the falling edge, sample what the splitter takes and
  // gives just before the rising edge. The models run in this one process so that their
  // code is built once.
  always @(negedge clk) begin
    if (model_on) begin
      drive_df();
      drive_cp();
      drive_mg();
      #1;
      sample_trace();
      sample_df();
      sample_cp();
      sample_mg();
      cycle++;
    end
  end

  task automatic step();
    @(negedge clk);
    #2;
  endtask

  function automatic bit all_done();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (items[t].size() > 0 && !teardown_drop[t]) return 1'b0;
      if (!sp_regs_tenant_idle[t]) return 1'b0;
    end
    for (int b = 0; b < bag.size(); b++) begin
      if (bag[b].started && !bag[b].ended) return 1'b0;
      if (bag[b].ended && bag[b].finished != bag[b].touched) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic run_until_done(longint limit);
    while (!all_done() && cycle < limit) step();
    repeat (4) step();
    if (!all_done()) fail("traffic did not drain");
  endtask

  // FINAL CHECKS
  task automatic check_bags();
    for (int b = 0; b < bag.size(); b++) begin
      int t;
      t = bag[b].tenant;
      if (teardown_drop[t] && !bag[b].started) continue;
      if (!bag[b].started) begin
        fail($sformatf("bag %0d of tenant %0d never started", b, t));
        continue;
      end
      if (!bag[b].ended) begin
        fail($sformatf("bag %0d of tenant %0d never ended", b, t));
        continue;
      end
      if (bag[b].finished != bag[b].touched) begin
        fail($sformatf(
             "bag %0d has destinations %h without a last packet",
             b,
             bag[b].touched & ~bag[b].finished
             ));
      end
      if (bag[b].det && !bag[b].exp_abort && exp_trace[b].size() != 0) begin
        fail($sformatf("bag %0d is missing %0d order trace entries", b, exp_trace[b].size()));
      end
      for (int d = 0; d < NUM_DEST; d++) begin
        if (bag[b].det && bag[b].touched[d] && trace_slot.exists(key(b, d)) &&
            trace_slot[key(b, d)] != int'(bag[b].rank_slot[d])) begin
          fail($sformatf("bag %0d order trace names rank slot %0d at %0d, packets use %0d", b,
                         trace_slot[key(b, d)], d, bag[b].rank_slot[d]));
        end
      end
      if (!bag[b].exp_abort && bag[b].touched != bag[b].exp_sources) begin
        fail($sformatf("bag %0d touched %h, expected %h", b, bag[b].touched, bag[b].exp_sources));
      end
      if (bag[b].exp_abort && bag[b].exp_cause == CAUSE_BOUNDS) begin
        for (int d = 0; d < NUM_DEST; d++) begin
          if (got_rows.exists(key(b, d)) && got_rows[key(b, d)] > exp_row[key(b, d)].size()) begin
            fail($sformatf("bag %0d sent rows past its bound at %0d", b, d));
          end
        end
      end
    end
    for (int di = 0; di < desc.size(); di++) begin
      if (!desc[di].seen && !teardown_drop[desc[di].tenant]) begin
        fail($sformatf("descriptor %0d record never sent", di));
      end
    end
    for (int d = 0; d < NUM_DEST; d++) begin
      if (open_bag[d] != NoBag) fail($sformatf("packet left open at destination %0d", d));
    end
  endtask

  // SCENARIOS
  task automatic defaults();
    ready_pct = 70;
    gap_pct = 10;
    credit_delay_min = 8;
    credit_delay_max = 40;
    free_delay_max = 60;
    release_delay_max = 80;
    link_delay_max = 60;
    full_items = 1'b0;
  endtask

  task automatic run_basic();
    config_tenant(3, 2, 4, 2, 4);
    for (int i = 0; i < 4; i++) begin
      add_desc(3, (i % 2 == 0) ? 0 : 4, (i % 3 == 1) ? OP_WSUM : OP_SUM, 6, 40, 15, 0);
    end
    run_until_done(MaxCycles);
  endtask

  task automatic run_random();
    run_random_for(MaxCycles);
  endtask

  task automatic run_random_for(longint limit);
    int tenants[$];
    tenants = '{0, 2, 5, 7, 11, 15};
    foreach (tenants[i]) begin
      config_tenant(tenants[i], $urandom_range(4, 1), $urandom_range(6, 1), $urandom_range(3, 1),
                    $urandom_range(6, 2));
    end
    ready_pct = 50;
    gap_pct   = 25;
    for (int n = 0; n < 5; n++) begin
      foreach (tenants[i]) begin
        int  table_id;
        op_e op;
        table_id = $urandom_range(4, 0);
        op = op_e'($urandom_range(2, 0));
        if ($urandom_range(9, 0) == 0) add_refused_desc(tenants[i]);
        add_desc(tenants[i], table_id, op, $urandom_range(8, 1), 30, 10, 0);
      end
    end
    if (limit < MaxCycles) begin
      while (cycle < limit) step();
    end else begin
      run_until_done(limit);
    end
  endtask

  task automatic run_errors();
    config_tenant(1, 1, 3, 2, 3);
    config_tenant(9, 3, 3, 1, 2);
    add_desc(1, 0, OP_SUM, 8, 30, 20, 1);
    add_desc(9, 2, OP_WSUM, 10, 20, 10, 0);
    add_refused_desc(1);
    add_desc(1, 3, OP_MEAN, 8, 30, 0, 2);
    add_desc(9, 4, OP_SUM, 6, 40, 0, 3);
    add_desc(1, 2, OP_SUM, 8, 12, 0, 0);
    add_desc(9, 0, OP_WSUM, 6, 40, 0, 3);
    run_until_done(MaxCycles);
  endtask

  // Tenant 4's credits are held back, so it stalls in the middle of its bags while tenant 8
  // shares every rank with it and must still finish.
  task automatic run_stall();
    longint done_8;
    config_tenant(4, 1, 4, 2, 3);
    config_tenant(8, 1, 4, 2, 3);
    hold_until[4] = 6000;
    gap_pct = 5;
    ready_pct = 90;
    for (int i = 0; i < 3; i++) add_desc(4, 0, OP_SUM, 8, 60, 0, 0);
    for (int i = 0; i < 3; i++) add_desc(8, 0, OP_WSUM, 8, 60, 0, 0);
    done_8 = -1;
    while (!all_done() && cycle < MaxCycles) begin
      step();
      if (done_8 < 0 && items[8].size() == 0 && sp_regs_tenant_idle[8]) done_8 = cycle;
    end
    repeat (4) step();
    if (!all_done()) fail("traffic did not drain");
    $display("tenant 8 finished at cycle %0d while tenant 4 was held until %0d", done_8,
             hold_until[4]);
    if (done_8 < 0 || done_8 >= hold_until[4]) fail("tenant 8 waited for tenant 4");
    if (close_markers == 0) fail("no close marker after the mid-bag switches");
  endtask

  // Long bags over every destination with a ready channel side, for the index rate.
  task automatic run_rate();
    real rate;
    config_tenant(6, 1, 8, 4, 16);
    ready_pct = 100;
    gap_pct = 0;
    credit_delay_min = 4;
    credit_delay_max = 12;
    link_delay_max = 2;
    full_items = 1'b1;
    for (int i = 0; i < 2; i++) add_desc(6, 4, (i == 0) ? OP_SUM : OP_WSUM, 12, 512, 0, 0);
    rate_tenant = 6;
    rate_on = 1'b1;
    run_until_done(MaxCycles);
    rate_on = 1'b0;
    rate = real'(idx_total) / real'(last_pop_cycle - first_pop_cycle + 1);
    $display("index rate %0.2f per cycle over %0d indices", rate, idx_total);
    foreach (lost_cycles[c]) $display("  %0d cycles without a pop: %s", lost_cycles[c], c);
    if (rate < 3.0) fail("index rate below 3.0 per cycle");
  endtask

  // Deterministic bags write the order trace. The merge takes nothing at first, so a long bag
  // stalls on a full trace, and later it stops some open bags, which must end aborted.
  task automatic run_det();
    int stopped;
    config_tenant(5, 1, 6, 3, 6);
    config_tenant(9, 2, 4, 2, 4);
    trace_pct = 40;
    trace_hold_until = 2500;
    stop_at = '{3000, 3400, 3900, 4500, 5200};
    det_next = 1'b1;
    add_desc(5, 0, OP_SUM, 3, 1500, 0, 0);
    add_desc(5, 4, OP_WSUM, 8, 60, 20, 0);
    add_desc(5, 2, OP_SUM, 6, 40, 10, 1);
    det_next = 1'b0;
    add_desc(9, 0, OP_SUM, 6, 60, 0, 0);
    det_next = 1'b1;
    add_desc(9, 4, OP_MEAN, 6, 200, 10, 0);
    add_desc(9, 0, OP_WSUM, 6, 200, 0, 3);
    det_next = 1'b0;
    run_until_done(MaxCycles);
    stopped = 0;
    for (int b = 0; b < bag.size(); b++) begin
      if (bag[b].stop_any && bag[b].end_abort && bag[b].end_cause == CAUSE_ABORT) stopped++;
    end
    $display("order trace held %0d entries at most, %0d stops sent, %0d bags ended by a stop",
             trace_max, stops_sent, stopped);
    if (trace_max < 1024 - 64 - 8) fail("the order trace never filled");
    if (stops_sent == 0 || stopped == 0) fail("no bag was ended by a stop");
  endtask

  // Teardown of a tenant in the middle of a bag, with fetch stopping for it.
  task automatic run_teardown();
    config_tenant(12, 1, 4, 2, 4);
    config_tenant(13, 1, 4, 2, 4);
    add_desc(12, 0, OP_SUM, 6, 200, 0, 0);
    add_desc(13, 0, OP_SUM, 6, 60, 0, 0);
    while (cycle < 200) step();
    regs_tenant_cfg[12].teardown = 1'b1;
    teardown_drop[12] = 1'b1;
    for (int i = bag.size() - 1; i >= 0; i--) begin
      if (bag[i].tenant == 12 && !bag[i].ended) bag[i].teardown_any = 1'b1;
    end
    run_until_done(MaxCycles);
    if (!sp_regs_tenant_idle[12]) fail("torn-down tenant not idle");
  endtask

  // Ranks lose their link under traffic, some for long and some briefly. Descriptors wait for
  // their completions, so there are drops at several points of the run.
  task automatic run_link();
    int link_aborts;
    config_tenant(2, 2, 4, 2, 4);
    config_tenant(10, 1, 4, 2, 4);
    drop_at   = '{700, 1500, 2100, 2700};
    drop_dest = '{9, 16, 4, 21};
    drop_len  = '{400, 40, 300, 40};
    for (int i = 0; i < 4; i++) begin
      add_desc(2, 0, OP_SUM, 8, 60, 0, 0);
      add_desc(10, 4, OP_WSUM, 8, 60, 0, 0);
    end
    run_until_done(MaxCycles);
    link_aborts = 0;
    for (int b = 0; b < bag.size(); b++) begin
      if (bag[b].end_abort && bag[b].end_cause == CAUSE_LINK) link_aborts++;
    end
    $display("%0d bags aborted by the link losses", link_aborts);
    if (link_aborts == 0) fail("no bag met a link loss");
  endtask

  // Two mailbox credits per rank and no returns, so the tenant runs out in the middle of a
  // bag. Its teardown must still end the bag on both ranks with the credit held back.
  task automatic run_credit();
    config_tenant(14, 1, 2, 2, 2);
    hold_until[14] = 4000;
    gap_pct = 100;
    add_desc(14, 3, OP_WSUM, 3, 200, 0, 0);
    while (cycle < 1500) step();
    regs_tenant_cfg[14].teardown = 1'b1;
    teardown_drop[14] = 1'b1;
    for (int i = bag.size() - 1; i >= 0; i--) begin
      if (!bag[i].ended) bag[i].teardown_any = 1'b1;
    end
    run_until_done(MaxCycles);
    if (end_markers == 0) fail("no end-only packet after the teardown");
  endtask


  // RATE ACCOUNTING
  // Each cycle in which the rate tenant has items left and pops none is counted by its cause.
  bit rate_on;
  int rate_tenant;
  int lost_cycles[string];

  always @(posedge clk) begin
    if (rate_on && rst_n && first_pop_cycle >= 0 && items[rate_tenant].size() > 0 &&
        !sp_df_item_pop[rate_tenant]) begin
      string cause;
      if (!df_sp_item_valid[rate_tenant]) cause = "no item from fetch";
      else if (!u_dut.pipe_advance && u_dut.u_pack.end_phase) cause = "bag end";
      else if (!u_dut.pipe_advance && !(&u_dut.u_pack.row_room)) cause = "channel queue full";
      else if (!u_dut.pipe_advance) cause = "commit held";
      else if (df_sp_item[rate_tenant].kind == ITEM_DESC) cause = "descriptor";
      else if (df_sp_item[rate_tenant].kind == ITEM_BAG && !u_dut.slots_sel_bag_ok[rate_tenant])
        cause = "rank slots";
      else if (df_sp_item[rate_tenant].kind == ITEM_BAG && !u_dut.slots_sel_merge_ok[rate_tenant])
        cause = "merge quota";
      else if (df_sp_item[rate_tenant].kind == ITEM_IDX) cause = "credits";
      else cause = "other";
      if (lost_cycles.exists(cause)) lost_cycles[cause]++;
      else lost_cycles[cause] = 1;
    end
  end

  initial begin
    model_on = 1'b0;
    errors = 0;
    cycle = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    defaults();
    drive_idle();
    setup_pattern();
    do_reset();
    case (scenario)
      "basic": run_basic();
      "random": run_random();
      "errors": run_errors();
      "stall": run_stall();
      "rate": run_rate();
      "det": run_det();
      "teardown": run_teardown();
      "link": run_link();
      "credit": run_credit();
      "reset": begin
        run_random_for(1500);
        defaults();
        do_reset();
        run_basic();
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    check_bags();
    $display("%s: %0d bags, %0d indices, %0d packets, %0d close and %0d end markers, %0d cycles",
             scenario, bag.size(), idx_total, packets_sent, close_markers, end_markers, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
