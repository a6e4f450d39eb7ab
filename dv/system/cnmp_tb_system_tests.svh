  import cnmp_tb_regs_pkg::*;

  // MEMORY LAYOUT
  localparam longint unsigned SQ_REGION = 64'h0000_0001_0000_0000;
  localparam longint unsigned CQ_REGION = 64'h0000_0001_1000_0000;
  localparam longint unsigned HEAP_REGION = 64'h0000_0002_0000_0000;
  localparam fp32_t FILL = 32'hDEAD_BEEF;  // output lines before the design writes them
  localparam int SQ_LOG2_USED = 6;
  localparam int CQ_LOG2_USED = 6;
  localparam int PREFETCH_LINES = 512;  // 32 KiB prefetch buffer

  longint unsigned heap_next = HEAP_REGION;
  int unsigned table_bases[NUM_DEST];  // next free burst address per rank
  int unsigned pattern_next;
  int unsigned populated[$];  // destinations with a rank engine
  logic [31:0] sq_tail[NUM_TENANTS];
  int unsigned sq_log2[NUM_TENANTS] = '{default: SQ_LOG2_USED};  // submission ring size by tenant
  longint unsigned traffic_start;

  // PEAK RATES
  // Busiest window of RATE_WINDOW cycles since the first doorbell
  localparam int RATE_WINDOW = 1024;
  longint unsigned window_cycles;
  longint unsigned window_entries;
  longint unsigned window_chunks;
  longint unsigned window_bursts;
  longint unsigned peak_entries;
  longint unsigned peak_chunks;
  longint unsigned peak_bursts;

  always @(posedge clk) begin
    longint unsigned bursts;
    if (traffic_start != 0) begin
      bursts = 0;
      for (int i = 0; i < CHANNELS * RANKS_PER_CHANNEL * NUM_SUBCH; i++) bursts += longint'(rank_rd_issued[i]);
      window_bursts += bursts;
      for (int c = 0; c < CHANNELS; c++) begin
        if (host_ctl_req_valid[c] && ctl_host_req_ready[c] && host_ctl_req[c].write &&
            host_ctl_req[c].hdr.pkt_type == PKT_INSTR)
          window_entries += host_ctl_req[c].hdr.count;
        if (ctl_host_rsp_valid[c] && ctl_host_rsp[c].hdr.rsp_type == RSP_CHUNK) window_chunks++;
      end
      window_cycles++;
      if (window_cycles == RATE_WINDOW) begin
        if (window_entries > peak_entries) peak_entries = window_entries;
        if (window_chunks > peak_chunks) peak_chunks = window_chunks;
        if (window_bursts > peak_bursts) peak_bursts = window_bursts;
        window_cycles = 0;
        window_entries = 0;
        window_chunks = 0;
        window_bursts = 0;
      end
    end
  end

  // Worst default-mode error seen, as a fraction of the bound, by format
  real accuracy_worst[5];
  int unsigned accuracy_bags[5];

  // REGISTER ACCESS
  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    u_apb.write(addr, data);
    if (u_apb.last_error) tb_fail($sformatf("apb write %h: pslverr", addr));
    model.apb_write(addr, data);
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    u_apb.read(addr, data);
    if (u_apb.last_error) tb_fail($sformatf("apb read %h: pslverr", addr));
  endtask

  task automatic reg_expect(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] expected, string what);
    logic [APB_DATA_W-1:0] seen;
    reg_read(addr, seen);
    if (seen !== expected) tb_fail($sformatf("%s (apb %h): expected %0d, seen %0d", what, addr, expected, seen));
  endtask

  // Waits for a field to reach a value, or fails after limit cycles.
  task automatic reg_poll(logic [APB_ADDR_W-1:0] addr, logic [31:0] mask, logic [31:0] value, int unsigned limit,
                          string what);
    logic [31:0] seen;
    longint unsigned start = cycle;
    do begin
      reg_read(addr, seen);
      if ((seen & mask) == value) return;
      repeat (8) @(posedge clk);
    end while (cycle - start < limit);
    tb_fail($sformatf("%s: apb %h reads %h after %0d cycles, waiting for %h under mask %h", what, addr, seen,
                      limit, value, mask));
  endtask

  // Rank registers go through the host's indirect access, so the host path is covered too.
  task automatic rank_reg_write(int unsigned dest, logic [15:0] addr, logic [31:0] data);
    reg_write(CNMP_RANK_REG_ADDR, 32'(addr));
    reg_write(CNMP_RANK_REG_WDATA, data);
    reg_write(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_DEST(dest) | CNMP_RANK_REG_CTRL_WRITE | CNMP_RANK_REG_CTRL_GO);
    reg_poll(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_BUSY, 32'h0, 4000, $sformatf("rank %0d register write %h", dest,
                                                                                 addr));
  endtask

  task automatic rank_reg_check(int unsigned dest, logic [15:0] addr);
    logic [31:0] seen;
    reg_write(CNMP_RANK_REG_ADDR, 32'(addr));
    reg_write(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_DEST(dest) | CNMP_RANK_REG_CTRL_GO);
    reg_poll(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_BUSY, 32'h0, 4000, $sformatf("rank %0d register read %h", dest,
                                                                                 addr));
    reg_read(CNMP_RANK_REG_RDATA, seen);
    if (seen !== model.rank_reg_rdata)
      tb_fail($sformatf("rank %0d register %h read through RANK_REG_RDATA: expected %h, seen %h", dest, addr,
                        model.rank_reg_rdata, seen));
  endtask

  // BRING-UP
  task automatic bring_up(logic [NUM_CHANNELS-1:0] channels, logic [NUM_CHANNELS-1:0] second);
    populated.delete();
    for (int c = 0; c < CHANNELS; c++) begin
      if (channels[c]) populated.push_back(2 * c);
      if (channels[c] && second[c]) populated.push_back(2 * c + 1);
    end
    foreach (table_bases[d]) table_bases[d] = 0;
    foreach (sq_tail[t]) sq_tail[t] = 0;
    pattern_next = 0;
    phase = "reset";
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);

    phase = "link start";
    reg_write(CNMP_CHANNEL_MASK, CNMP_CHANNEL_MASK_VALUE(channels, second));
    reg_write(CNMP_CTRL, CNMP_CTRL_ENABLE);
    reg_poll(CNMP_STATUS, CNMP_STATUS_LINK_UP, CNMP_STATUS_LINK_UP, 20000, "link up on every populated rank");
    phase = "rank id set-up";
    foreach (populated[i]) begin
      rank_reg_write(populated[i], CNMP_RANK_ID, populated[i]);
      rank_reg_check(populated[i], CNMP_RANK_ID);
    end
  endtask

  // Mailbox and prefetch regions sit at depth*tenant and lines*tenant, so every tenant set up
  // in one test must use the same depth and lines.
  task automatic setup_tenant(int unsigned tenant, int unsigned weight = 1, int unsigned rank_quota = 8,
                              int unsigned mbx_depth = 8, int unsigned merge_quota = 64,
                              int unsigned prefetch_lines = 64);
    phase = $sformatf("tenant %0d set-up", tenant);
    if (mbx_depth * (tenant + 1) > MBX_ENTRIES || prefetch_lines * (tenant + 1) > PREFETCH_LINES)
      tb_fail($sformatf("tenant %0d: mailbox depth %0d or prefetch lines %0d do not fit", tenant, mbx_depth,
                        prefetch_lines));
    foreach (populated[i])
      rank_reg_write(populated[i], CNMP_RANK_TENANT_CFG(tenant),
                     CNMP_RANK_TENANT_CFG_VALUE(weight, rank_quota, mbx_depth * tenant, mbx_depth));
    reg_write(CNMP_MERGE_QUOTA(tenant), merge_quota);
    reg_write(CNMP_RANK_QUOTA(tenant), rank_quota);
    reg_write(CNMP_MBX_CREDITS(tenant), mbx_depth);
    reg_write(CNMP_PREFETCH(tenant), CNMP_PREFETCH_VALUE(prefetch_lines * tenant, prefetch_lines));
    reg_write(CNMP_AXI_RD_CAP(tenant), 16);
    reg_write(CNMP_SQ_BASE_LO(tenant), 32'(SQ_REGION + 64'h10000 * tenant));
    reg_write(CNMP_SQ_BASE_HI(tenant), 32'((SQ_REGION + 64'h10000 * tenant) >> 32));
    reg_write(CNMP_SQ_LOG2(tenant), SQ_LOG2_USED);
    sq_log2[tenant] = SQ_LOG2_USED;
    reg_write(CNMP_CQ_BASE_LO(tenant), 32'(CQ_REGION + 64'h10000 * tenant));
    reg_write(CNMP_CQ_BASE_HI(tenant), 32'((CQ_REGION + 64'h10000 * tenant) >> 32));
    reg_write(CNMP_CQ_LOG2(tenant), CQ_LOG2_USED);
    reg_write(CNMP_TCFG(tenant), CNMP_TCFG_ENABLE | CNMP_TCFG_WEIGHT(weight));
  endtask

  // TABLES AND ROWS
  function automatic int unsigned row_bytes_of(fmt_e fmt, int unsigned dim);
    case (fmt)
      FMT_FP32: return 4 * dim;
      FMT_FP16, FMT_BF16: return 2 * dim;
      FMT_INT8: return dim + 8;
      default: return dim / 2 + 4;
    endcase
  endfunction

  function automatic logic [31:0] random_fp32();
    return {1'($urandom), 8'($urandom_range(134, 118)), 23'($urandom)};
  endfunction

  function automatic logic [15:0] random_fp16();
    return {1'($urandom), 5'($urandom_range(18, 11)), 10'($urandom)};
  endfunction

  function automatic byte_vec_t random_row(fmt_e fmt, int unsigned dim, int unsigned row_bytes);
    byte_vec_t row = new[row_bytes];
    foreach (row[i]) row[i] = 8'($urandom);
    for (int e = 0; e < dim; e++) begin
      logic [31:0] value;
      case (fmt)
        FMT_FP32: begin
          value = random_fp32();
          for (int k = 0; k < 4; k++) row[4*e+k] = value[8*k+:8];
        end
        FMT_FP16: begin
          value = 32'(random_fp16());
          for (int k = 0; k < 2; k++) row[2*e+k] = value[8*k+:8];
        end
        FMT_BF16: begin
          value = random_fp32();
          for (int k = 0; k < 2; k++) row[2*e+k] = value[16+8*k+:8];
        end
        default: ;
      endcase
    end
    if (fmt == FMT_INT8) begin
      logic [31:0] scale = {1'b0, 8'($urandom_range(122, 116)), 23'($urandom)};
      logic [31:0] bias = random_fp32();
      for (int k = 0; k < 4; k++) begin
        row[row_bytes-8+k] = scale[8*k+:8];
        row[row_bytes-4+k] = bias[8*k+:8];
      end
    end
    if (fmt == FMT_INT4) begin
      logic [15:0] scale = {1'b0, 5'($urandom_range(13, 9)), 10'($urandom)};
      logic [15:0] bias = random_fp16();
      for (int k = 0; k < 2; k++) begin
        row[row_bytes-4+k] = scale[8*k+:8];
        row[row_bytes-2+k] = bias[8*k+:8];
      end
    end
    return row;
  endfunction

  // A table over an interleave region of 2^k entries, entries[e] naming the destination of entry
  // e. Index i maps to entry i mod 2^k, so a destination that owns m entries holds
  // m * index_limit / 2^k local rows. A region_base of 0 or more reuses a region written before
  // with the same entries.
  task automatic add_spread_table(int unsigned table_id, int unsigned owner, fmt_e fmt, int unsigned dim,
                                  int unsigned entries[$], int unsigned index_limit, int region_base = -1);
    int unsigned row_bursts = (row_bytes_of(fmt, dim) + 63) / 64;
    int unsigned k = $clog2(entries.size());
    int unsigned base = region_base >= 0 ? region_base : pattern_next;
    int unsigned owned[int unsigned];
    int unsigned ordinal[$];
    phase = $sformatf("table %0d set-up", table_id);
    if (table_id >= NUM_TABLES) tb_fail($sformatf("table %0d: only %0d table descriptors", table_id, NUM_TABLES));
    if ((1 << k) != entries.size() || index_limit % entries.size() != 0 || base + entries.size() > PATTERN_ENTRIES)
      tb_fail($sformatf("table %0d: %0d entries at %0d for %0d indices", table_id, entries.size(), base,
                        index_limit));
    if (region_base < 0) pattern_next += 1 << k;

    foreach (entries[e]) begin
      if (!owned.exists(entries[e])) owned[entries[e]] = 0;
      ordinal.push_back(owned[entries[e]]);
      owned[entries[e]]++;
    end
    foreach (owned[d]) begin
      int unsigned rows = owned[d] * (index_limit >> k);
      rank_reg_write(d, CNMP_RANK_TABLE_CFG(table_id), CNMP_RANK_TABLE_CFG_VALUE(owner, fmt, dim, row_bursts));
      rank_reg_write(d, CNMP_RANK_TABLE_BASE(table_id), table_bases[d]);
      rank_reg_write(d, CNMP_RANK_TABLE_ROWS(table_id), rows);
      table_bases[d] += rows * row_bursts + 64;
    end
    if (region_base < 0)
      foreach (entries[e])
        reg_write(CNMP_PATTERN(base + e), CNMP_PATTERN_VALUE(entries[e] / 2, entries[e] % 2, ordinal[e],
                                                             owned[entries[e]]));
    reg_write(CNMP_HTABLE_CFG(table_id), CNMP_HTABLE_CFG_VALUE(owner, fmt, dim));
    reg_write(CNMP_HTABLE_MAP(table_id), CNMP_HTABLE_MAP_VALUE(base, k));

    // Rows go into the model image and, coded, into the device store of the rank
    foreach (owned[d]) begin
      cnmp_tb_beat_store store = dram_store(d);
      for (int unsigned row = 0; row < owned[d] * (index_limit >> k); row++) begin
        model.ranks[d].write_row(table_id, row, random_row(fmt, dim, 64 * row_bursts));
        for (int b = 0; b < row_bursts; b++) begin
          int unsigned addr = model.ranks[d].burst_address(table_id, row, b);
          store.write_line(addr, model.ranks[d].dram.read_burst(addr));
        end
      end
    end
  endtask

  // A table spread over the given ranks, one pattern entry per rank, rows_per_rank rows each.
  task automatic add_table(int unsigned table_id, int unsigned owner, fmt_e fmt, int unsigned dim,
                           int unsigned dests[$], int unsigned rows_per_rank);
    add_spread_table(table_id, owner, fmt, dim, dests, rows_per_rank * dests.size());
  endtask

  // DESCRIPTORS
  function automatic longint unsigned heap_alloc(longint unsigned bytes);
    longint unsigned addr = heap_next;
    heap_next += (bytes + 127) & ~64'h3F;
    return addr;
  endfunction

  // Lays out one descriptor in host memory and returns it; indices come from the caller.
  function automatic desc_t build_desc(op_e op, fmt_e fmt, bit det, int unsigned table_id, int unsigned dim,
                                       logic [15:0] tag, int unsigned lengths[$], logic [31:0] indices[$]);
    desc_t desc = '0;
    longint unsigned offset = 0;
    if (table_id >= NUM_TABLES) tb_fail($sformatf("desc %h: table %0d does not fit the descriptor", tag, table_id));
    desc.op = op;
    desc.fmt = fmt;
    desc.det = det;
    desc.table_id = TABLE_W'(table_id);
    desc.dim = 16'(dim);
    desc.tag = tag;
    desc.bags = lengths.size();
    desc.idx_ptr = heap_alloc(4 * indices.size() + 4);
    desc.off_ptr = heap_alloc(4 * lengths.size() + 4);
    desc.wgt_ptr = heap_alloc(4 * indices.size() + 4);
    desc.out_ptr = heap_alloc(4 * dim * lengths.size());
    index_ranges.push_back(desc.idx_ptr);
    index_ranges.push_back(desc.idx_ptr + 4 * indices.size());
    foreach (indices[i]) begin
      model.mem.write32(desc.idx_ptr + 4 * i, indices[i]);
      model.mem.write32(desc.wgt_ptr + 4 * i, random_fp32() & 32'hBFFF_FFFF);
    end
    foreach (lengths[b]) begin
      model.mem.write32(desc.off_ptr + 4 * b, 32'(offset));
      offset += lengths[b];
    end
    model.mem.write32(desc.off_ptr + 4 * lengths.size(), 32'(offset));
    for (longint unsigned a = 0; a < 4 * dim * lengths.size(); a += 4) model.mem.write32(desc.out_ptr + a, FILL);
    if (offset != indices.size()) tb_fail($sformatf("desc %h: %0d indices for bags of %0d", tag, indices.size(), offset));
    return desc;
  endfunction

  // Puts a descriptor at the ring tail; ring() makes the new tail visible to the design.
  function automatic void queue_desc(int unsigned tenant, desc_t desc);
    longint unsigned sq_base = model.tenants[tenant].sq_base;
    longint unsigned cq_base = model.tenants[tenant].cq_base;
    int unsigned position = sq_tail[tenant] & ((1 << sq_log2[tenant]) - 1);
    model.mem.write_line(sq_base + 64 * position, line_t'(desc));
    if (sq_tail[tenant] == 0) for (int i = 0; i < (1 << CQ_LOG2_USED); i++) model.mem.write_line(cq_base + 64 * i, '0);
    sq_tail[tenant]++;
  endfunction

  task automatic ring(int unsigned tenant);
    phase = $sformatf("doorbell of tenant %0d", tenant);
    if (traffic_start == 0) traffic_start = cycle;
    model.doorbell(tenant, sq_tail[tenant]);
    void'(model.fetch(tenant));
    foreach (model.notes[i]) tb_fail($sformatf("model: %s", model.notes[i]));
    model.notes.delete();
    u_db.write(CNMP_DOORBELL(tenant), sq_tail[tenant]);
  endtask

  // CHECKS
  // Default-mode elements against the float64 bound only, without the model's reachable value.
  function automatic void check_accuracy(cnmp_desc_expect e);
    int unsigned f = e.desc.fmt;
    if (e.desc.det || e.refused || f >= 5) return;
    foreach (e.bags[b]) begin
      cnmp_sum_ref ref_sum = e.bags[b].sum_ref;
      longint unsigned base = e.desc.out_ptr + 4 * longint'(b) * e.desc.dim;
      if (e.bags[b].aborted || ref_sum.count == 0) continue;
      for (int k = 0; k < e.desc.dim; k++) begin
        fp32_t seen = model.mem.read32(base + 4 * k);
        real error, ratio;
        if (ref_sum.has_nan[k] || ref_sum.has_pos_inf[k] || ref_sum.has_neg_inf[k]) continue;
        if (fp32_is_nan(seen) || fp32_is_inf(seen)) begin
          tb_fail($sformatf("tenant %0d tag %04h bag %0d elem %0d: %s where the float64 sum is %g", e.tenant,
                            e.desc.tag, b, k, fp32_str(seen), ref_sum.sum[k]));
          return;
        end
        error = fp32_to_real(seen) - ref_sum.sum[k];
        if (error < 0.0) error = -error;
        ratio = error / ref_sum.bound(k);
        if (ratio > accuracy_worst[f]) accuracy_worst[f] = ratio;
        if (ratio > 1.0) begin
          tb_fail($sformatf("tenant %0d tag %04h bag %0d (n %0d) elem %0d: error %g over bound %g (f64 %g, seen %s)",
                            e.tenant, e.desc.tag, b, ref_sum.count, k, error, ref_sum.bound(k), ref_sum.sum[k],
                            fp32_str(seen)));
          return;
        end
      end
      accuracy_bags[f]++;
    end
  endfunction

  function automatic void report_accuracy();
    string names[5] = '{"fp32", "fp16", "bf16", "int8", "int4"};
    foreach (accuracy_bags[f])
      if (accuracy_bags[f] != 0) begin
        tb_measure($sformatf("sys_worst_error_over_bound_%s", names[f]), accuracy_worst[f]);
        tb_measure_int($sformatf("sys_default_bags_checked_%s", names[f]), accuracy_bags[f]);
      end
  endfunction

  // Waits for the phase bit of every expected completion, then checks vectors and entries.
  task automatic finish_tenant(int unsigned tenant, int unsigned limit);
    longint unsigned start = cycle;
    int unsigned bags_written = 0;
    int unsigned bags_aborted = 0;
    foreach (model.expected[tenant][i]) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      phase = $sformatf("wait for completion of tenant %0d desc %0d tag %04h", tenant, e.desc_index, e.desc.tag);
      while (model.mem.read_line(e.cpl_addr)[CPL_W-1] !== e.cpl_phase && cycle - start < limit)
        repeat (16) @(posedge clk);
      if (model.mem.read_line(e.cpl_addr)[CPL_W-1] !== e.cpl_phase) begin
        tb_fail($sformatf("tenant %0d desc %0d tag %04h: no completion entry after %0d cycles", tenant,
                          e.desc_index, e.desc.tag, limit));
        return;
      end
    end
    phase = $sformatf("checks of tenant %0d", tenant);
    foreach (model.expected[tenant][i]) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      string msg = model.check_outputs(e, model.mem, FILL);
      cpl_t want = e.completion();
      if (msg != "") tb_fail($sformatf("tenant %0d desc %0d tag %04h vectors:\n%s", tenant, e.desc_index,
                                       e.desc.tag, msg));
      msg = model.check_completion(e, cpl_t'(model.mem.read_line(e.cpl_addr)));
      if (msg != "") tb_fail(msg);
      check_accuracy(e);
      bags_written += want.bags_written;
      bags_aborted += want.bags_aborted;
    end

    // Counters once every entry is posted
    repeat (64) @(posedge clk);
    reg_expect(CNMP_SQ_HEAD(tenant), model.tenants[tenant].sq_head, "SQ_HEAD");
    reg_expect(CNMP_SQ_TAIL(tenant), model.tenants[tenant].sq_tail, "SQ_TAIL");
    reg_expect(CNMP_CQ_TAIL(tenant), model.tenants[tenant].cq_tail, "CQ_TAIL");
    reg_expect(CNMP_BAGS_DONE(tenant), bags_written, "BAGS_DONE");
    reg_expect(CNMP_BAGS_ABORTED(tenant), bags_aborted, "BAGS_ABORTED");
    $display("tenant %0d: %0d descriptors, %0d bags written, %0d aborted, cycle %0d", tenant,
             model.expected[tenant].size(), bags_written, bags_aborted, cycle);
  endtask

  task automatic expect_idle(int unsigned limit);
    phase = "idle after the last completion";
    reg_poll(CNMP_STATUS, CNMP_STATUS_IDLE, CNMP_STATUS_IDLE, limit, "STATUS idle after the last completion");
  endtask

  // Rates from the first doorbell to now, counted at the ports.
  task automatic report_traffic();
    real cycles = real'(cycle - traffic_start);
    if (cycles <= 0.0) return;
    tb_measure_int("sys_traffic_cycles", longint'(cycle - traffic_start));
    tb_measure("sys_index_words_read_per_cycle", real'(index_words) / cycles);
    tb_measure("sys_instruction_entries_per_cycle", real'(instr_entries) / cycles);
    tb_measure("sys_chunks_per_cycle", real'(chunk_responses) / cycles);
    foreach (populated[i])
      tb_measure($sformatf("sys_bursts_per_cycle_rank%0d", populated[i]), real'(rank_bursts[populated[i]]) / cycles);
    if (peak_entries != 0 || peak_chunks != 0) begin
      tb_measure("sys_instruction_entries_per_cycle_peak_1024", real'(peak_entries) / RATE_WINDOW);
      tb_measure("sys_chunks_per_cycle_peak_1024", real'(peak_chunks) / RATE_WINDOW);
      tb_measure("sys_bursts_per_cycle_all_ranks_peak_1024", real'(peak_bursts) / RATE_WINDOW);
    end
  endtask

  // STIMULUS
  // Indices of a table spread over ranks, each below the rows the ranks hold.
  function automatic void random_bags(int unsigned bags, int unsigned max_length, int unsigned index_limit,
                                      ref int unsigned lengths[$], ref logic [31:0] indices[$],
                                      input int unsigned min_length = 1);
    lengths.delete();
    indices.delete();
    for (int b = 0; b < bags; b++) begin
      int unsigned length = $urandom_range(max_length, min_length);
      lengths.push_back(length);
      for (int i = 0; i < length; i++) indices.push_back($urandom_range(index_limit - 1, 0));
    end
  endfunction

  localparam fmt_e FORMATS[5] = '{FMT_FP32, FMT_FP16, FMT_BF16, FMT_INT8, FMT_INT4};

  // TESTS
  task automatic test_sys_smoke();
    int unsigned lengths[$] = '{3, 1, 5, 8, 2, 4};
    logic [31:0] indices[$];
    int unsigned dests[$] = '{0};
    watchdog_cycles = 200000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0);
    add_table(3, 0, FMT_BF16, 64, dests, 64);
    foreach (lengths[b]) for (int i = 0; i < lengths[b]; i++) indices.push_back($urandom_range(63, 0));
    queue_desc(0, build_desc(OP_WSUM, FMT_BF16, 0, 3, 64, 16'h5A01, lengths, indices));
    ring(0);
    finish_tenant(0, 100000);
    expect_idle(4000);
  endtask

  task automatic test_sys_example();
    int unsigned lengths[$];
    logic [31:0] indices[$];
    int unsigned dests[$] = '{0, 1};
    watchdog_cycles = 600000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0);
    add_table(7, 0, FMT_BF16, 128, dests, 512);
    random_bags(1024, 16, 1024, lengths, indices);
    queue_desc(0, build_desc(OP_WSUM, FMT_BF16, 0, 7, 128, 16'h0007, lengths, indices));
    ring(0);
    finish_tenant(0, 500000);
    expect_idle(4000);
    report_traffic();
  endtask

  task automatic test_sys_formats();
    int unsigned dests[$] = '{0, 1};
    int unsigned dims[5] = '{32, 48, 128, 256, 16};
    int unsigned tag = 16'h0F00;
    watchdog_cycles = 600000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0);
    foreach (FORMATS[f]) add_table(10 + f, 0, FORMATS[f], dims[f], dests, 64);
    foreach (FORMATS[f])
      for (int op = 0; op < 3; op++)
        for (int det = 0; det < 2; det++) begin
          int unsigned lengths[$];
          logic [31:0] indices[$];
          random_bags(6, 12, 128, lengths, indices);
          queue_desc(0, build_desc(op_e'(op), FORMATS[f], det[0], 10 + f, dims[f], 16'(tag++), lengths, indices));
        end
    ring(0);
    finish_tenant(0, 500000);
    expect_idle(4000);
  endtask

  task automatic test_sys_empty_repeat();
    int unsigned dests[$] = '{0, 1};
    int unsigned lengths[$] = '{0, 4, 0, 0, 9, 1, 0, 17, 2, 0};
    int unsigned tag = 16'h0E00;
    watchdog_cycles = 300000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0);
    add_table(5, 0, FMT_FP32, 64, dests, 32);
    for (int op = 0; op < 3; op++)
      for (int det = 0; det < 2; det++) begin
        logic [31:0] indices[$];
        int unsigned all_empty[$] = '{0, 0, 0};
        foreach (lengths[b]) begin
          logic [31:0] index = $urandom_range(63, 0);
          for (int i = 0; i < lengths[b]; i++) indices.push_back(b % 3 == 1 ? index : (i % 2 ? index : index ^ 1));
        end
        queue_desc(0, build_desc(op_e'(op), FMT_FP32, det[0], 5, 64, 16'(tag++), lengths, indices));
        indices.delete();
        queue_desc(0, build_desc(op_e'(op), FMT_FP32, det[0], 5, 64, 16'(tag++), all_empty, indices));
      end
    ring(0);
    finish_tenant(0, 250000);
    expect_idle(4000);
  endtask

  // Long default-mode bags of every format and op, each element held to the float64 bound.
  task automatic test_sys_accuracy();
    int unsigned dests[$] = '{0, 1};
    int unsigned dims[5] = '{16, 32, 16, 32, 64};
    int unsigned tag = 16'h0A00;
    watchdog_cycles = 800000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0);
    foreach (FORMATS[f]) add_table(20 + f, 0, FORMATS[f], dims[f], dests, 128);
    foreach (FORMATS[f])
      for (int op = 0; op < 3; op++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        random_bags(2, 400, 256, lengths, indices, 200);
        queue_desc(0, build_desc(op_e'(op), FORMATS[f], 0, 20 + f, dims[f], 16'(tag++), lengths, indices));
      end
    ring(0);
    finish_tenant(0, 700000);
    expect_idle(4000);
    report_accuracy();
    foreach (FORMATS[f]) if (accuracy_bags[f] != 6) tb_fail($sformatf("format %0d: %0d of 6 long bags checked", f,
                                                                         accuracy_bags[f]));
  endtask

  // Four tenants at weights 1:2:4:8, each with three descriptors in flight and a fourth rung
  // while the others run.
  task automatic test_sys_tenants();
    int unsigned dests[$] = '{0, 1};
    int unsigned weights[4] = '{1, 2, 4, 8};
    int unsigned tag = 16'h0100;
    watchdog_cycles = 600000;
    bring_up(12'h001, SECOND_RANK);
    foreach (weights[t]) setup_tenant(t, weights[t], 8, 16, 64, 128);
    foreach (weights[t]) add_table(30 + t, t, FORMATS[(t+2)%5], 64, dests, 64);
    for (int round = 0; round < 4; round++) begin
      foreach (weights[t]) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        random_bags(16, 10, 128, lengths, indices, 0);
        queue_desc(t, build_desc(op_e'((t + round) % 3), FORMATS[(t+2)%5], (t + round) % 4 == 3, 30 + t, 64,
                                 16'(tag++), lengths, indices));
      end
      if (round >= 2) foreach (weights[t]) ring(t);
    end
    foreach (weights[t]) finish_tenant(t, 500000);
    expect_idle(4000);
  endtask

  // Prefetch regions of 16 lines hold 256 indices, so every bag past that streams through.
  task automatic test_sys_long_bag();
    int unsigned dests[$] = '{0, 1};
    int unsigned lengths[$] = '{3, 3000, 5, 1200, 0, 700};
    logic [31:0] indices[$];
    int unsigned total = 0;
    watchdog_cycles = 900000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0, 1, 8, 8, 64, 16);
    add_table(9, 0, FMT_FP16, 32, dests, 128);
    foreach (lengths[b]) total += lengths[b];
    for (int i = 0; i < total; i++) indices.push_back($urandom_range(255, 0));
    queue_desc(0, build_desc(OP_WSUM, FMT_FP16, 0, 9, 32, 16'h0B01, lengths, indices));
    queue_desc(0, build_desc(OP_SUM, FMT_FP16, 1, 9, 32, 16'h0B02, lengths, indices));
    ring(0);
    finish_tenant(0, 800000);
    expect_idle(4000);
    report_traffic();
  endtask

  // Tenant 1 gets an index past its table in one default and one deterministic bag. Only those
  // bags abort, and only tenant 1 logs an error.
  task automatic test_sys_bounds_abort();
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h0C00;
    logic [31:0] seen;
    watchdog_cycles = 500000;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < 3; t++) setup_tenant(t, t + 1);
    for (int t = 0; t < 3; t++) add_table(40 + t, t, FMT_BF16, 32, dests, 64);
    for (int t = 0; t < 3; t++)
      for (int det = 0; det < 2; det++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        random_bags(8, 9, 128, lengths, indices);
        if (t == 1) indices[lengths[0] + lengths[1] + 1] = 128 + 2 * det + 1;
        queue_desc(t, build_desc(det ? OP_SUM : OP_WSUM, FMT_BF16, det[0], 40 + t, 32, 16'(tag++), lengths,
                                 indices));
      end
    for (int t = 0; t < 3; t++) ring(t);
    for (int t = 0; t < 3; t++) finish_tenant(t, 400000);
    expect_idle(4000);

    phase = "error logs";
    for (int t = 0; t < 3; t++) begin
      reg_read(CNMP_ERR_COUNT(t), seen);
      if (t != 1 && seen != 0) tb_fail($sformatf("tenant %0d ERR_COUNT %0d, expected 0", t, seen));
      if (t == 1 && seen == 0) tb_fail("tenant 1 ERR_COUNT 0 after two bounds aborts");
      reg_read(CNMP_ERR_CAUSES(t), seen);
      if (t != 1 && seen != 0) tb_fail($sformatf("tenant %0d ERR_CAUSES %h, expected 0", t, seen));
      if (t == 1 && !seen[CAUSE_BOUNDS]) tb_fail($sformatf("tenant 1 ERR_CAUSES %h without bounds", seen));
    end
  endtask

  // Every channel with both ranks, 16 tenants at mixed weights over every format and op, and
  // AXI backpressure drawn at random. Needs the build with every channel.
  task automatic test_sys_all_channels();
    int unsigned entries[$];
    int unsigned tag = 16'h2000;
    watchdog_cycles = 1500000;
    if (CHANNELS != NUM_CHANNELS || SECOND_RANK != '1) begin
      tb_fail($sformatf("sys_all_channels needs %0d channels of two ranks, this build has %0d", NUM_CHANNELS,
                        CHANNELS));
      return;
    end
    u_mem.ar_ready_percent = $urandom_range(90, 30);
    u_mem.r_valid_percent = $urandom_range(95, 40);
    u_mem.aw_ready_percent = $urandom_range(90, 30);
    u_mem.w_ready_percent = $urandom_range(90, 30);
    u_mem.b_valid_percent = $urandom_range(90, 30);
    bring_up(12'hFFF, 12'hFFF);
    for (int e = 0; e < 32; e++) entries.push_back(e % NUM_DEST);
    for (int t = 0; t < NUM_TENANTS; t++) setup_tenant(t, 1 + (7 * t) % 15, 2, 8, 16, 32);

    // Four interleave regions of 32 entries, rotated so that a different eight ranks own two
    for (int t = 0; t < NUM_TENANTS; t++) begin
      int unsigned rotated[$] = entries;
      for (int k = 0; k < 8 * (t % 4); k++) rotated.push_back(rotated.pop_front());
      add_spread_table(t, t, FORMATS[t%5], 32 + 16 * (t % 3), rotated, 256, t < 4 ? -1 : 32 * (t % 4));
    end
    for (int round = 0; round < 3; round++)
      for (int t = 0; t < NUM_TENANTS; t++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        random_bags(24, 40, 256, lengths, indices, 0);
        queue_desc(t, build_desc(op_e'((t + round) % 3), FORMATS[t%5], (t + round) % 5 == 4, t, 32 + 16 * (t % 3),
                                 16'(tag++), lengths, indices));
      end
    for (int t = 0; t < NUM_TENANTS; t++) ring(t);
    for (int t = 0; t < NUM_TENANTS; t++) finish_tenant(t, 1300000);
    expect_idle(4000);
    report_traffic();
  endtask

  // HOST DESIGN-POINT LOAD
  // Counts taken at the ports while rate_on is set, to show what bounds the index and chunk rates.
  bit rate_on;
  bit rate_ready_full;
  longint unsigned rate_cycles;
  longint unsigned rate_index_words;
  longint unsigned rate_entries;
  longint unsigned rate_chunks;
  longint unsigned rate_r_beats;
  longint unsigned rate_ar_stalls;
  longint unsigned rate_req_valid[NUM_CHANNELS];
  longint unsigned rate_req_stalls[NUM_CHANNELS];
  longint unsigned rate_req_instr[NUM_CHANNELS];
  longint unsigned rate_req_chunk[NUM_CHANNELS];
  longint unsigned rate_req_status[NUM_CHANNELS];
  longint unsigned rate_credit_waits;  // tenant and rank pairs with every credit held, summed over cycles
  longint unsigned rate_quota_waits;  // tenant and rank pairs with every rank slot of the quota open
  int unsigned rate_tenants;
  int unsigned rate_depth;
  int unsigned rate_quota;
  int unsigned rate_last_chunk;
  logic [CREDIT_W-1:0] rate_sent[NUM_DEST][NUM_TENANTS];
  logic [CREDIT_W-1:0] rate_returned[NUM_DEST][NUM_TENANTS];
  int unsigned rate_open[NUM_DEST][NUM_TENANTS];
  bit rate_slot_open[NUM_DEST][RANK_SLOTS];
  logic [TENANT_W-1:0] rate_slot_tenant[NUM_DEST][RANK_SLOTS];

  // The controller models take every request once this is set.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_rate_ready
    initial begin
      wait (rate_ready_full);
      g_chan[c].u_ctl.ready_percent = 100;
    end
  end

  always @(posedge clk) begin
    int unsigned d;
    pkt_hdr_t hdr;
    rsp_hdr_t rsp;
    status_t st;
    if (rate_tenants != 0) begin
      for (int c = 0; c < CHANNELS; c++) begin
        d = 2 * c + int'(host_ctl_req[c].rank);
        hdr = host_ctl_req[c].hdr;
        if (host_ctl_req_valid[c] && ctl_host_req_ready[c] && host_ctl_req[c].write && hdr.pkt_type == PKT_INSTR) begin
          rate_sent[d][hdr.tenant]++;
          if (hdr.first && !rate_slot_open[d][hdr.rank_slot]) begin
            rate_slot_open[d][hdr.rank_slot] = 1;
            rate_slot_tenant[d][hdr.rank_slot] = hdr.tenant;
            rate_open[d][hdr.tenant]++;
          end
        end
        if (ctl_host_rsp_valid[c]) begin
          d = 2 * c + int'(ctl_host_rsp[c].rank);
          rsp = ctl_host_rsp[c].hdr;
          if (rsp.rsp_type == RSP_STATUS) begin
            st = status_t'(ctl_host_rsp[c].payload);
            for (int t = 0; t < NUM_TENANTS; t++) rate_returned[d][t] = st.credits[t];
          end
          if (rsp.rsp_type == RSP_CHUNK && !rsp.error && 32'(rsp.chunk) == rate_last_chunk &&
              rate_slot_open[d][rsp.rank_slot]) begin
            rate_slot_open[d][rsp.rank_slot] = 0;
            rate_open[d][rate_slot_tenant[d][rsp.rank_slot]]--;
          end
        end
      end
    end
    if (rate_on) begin
      rate_cycles++;
      if (m_axi_arvalid && !m_axi_arready) rate_ar_stalls++;
      if (m_axi_rvalid && m_axi_rready) rate_r_beats++;
      if (m_axi_arvalid && m_axi_arready)
        for (int i = 0; i + 1 < index_ranges.size(); i += 2)
          if (m_axi_araddr >= index_ranges[i] && m_axi_araddr < index_ranges[i+1])
            rate_index_words += 16 * (longint'(m_axi_arlen) + 1);
      for (int c = 0; c < CHANNELS; c++) begin
        if (host_ctl_req_valid[c]) begin
          rate_req_valid[c]++;
          if (!ctl_host_req_ready[c]) rate_req_stalls[c]++;
          else if (host_ctl_req[c].write && host_ctl_req[c].hdr.pkt_type == PKT_INSTR) begin
            rate_req_instr[c]++;
            rate_entries += host_ctl_req[c].hdr.count;
          end else if (!host_ctl_req[c].write && host_ctl_req[c].rd_req.kind == RD_CHUNK) rate_req_chunk[c]++;
          else if (!host_ctl_req[c].write) rate_req_status[c]++;
        end
        if (ctl_host_rsp_valid[c] && ctl_host_rsp[c].hdr.rsp_type == RSP_CHUNK) rate_chunks++;
      end
      foreach (populated[i])
        for (int t = 0; t < rate_tenants; t++) begin
          if (32'(CREDIT_W'(rate_sent[populated[i]][t] - rate_returned[populated[i]][t])) >= rate_depth)
            rate_credit_waits++;
          if (rate_open[populated[i]][t] >= rate_quota) rate_quota_waits++;
        end
    end
  end

  function automatic void rate_report();
    real cycles = real'(rate_cycles);
    real pairs = real'(populated.size() * rate_tenants) * cycles;
    real valid_max = 0.0;
    real valid_sum = 0.0;
    real stall_sum = 0.0;
    real instr_sum = 0.0;
    real chunk_sum = 0.0;
    real status_sum = 0.0;
    if (rate_cycles == 0) begin
      tb_fail("design-point load: no cycles measured");
      return;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      real valid = real'(rate_req_valid[c]) / cycles;
      if (valid > valid_max) valid_max = valid;
      valid_sum += valid;
      stall_sum += real'(rate_req_stalls[c]) / cycles;
      instr_sum += real'(rate_req_instr[c]) / cycles;
      chunk_sum += real'(rate_req_chunk[c]) / cycles;
      status_sum += real'(rate_req_status[c]) / cycles;
    end
    tb_measure_int("sys_rate_cycles", longint'(rate_cycles));
    tb_measure("sys_rate_index_words_per_cycle", real'(rate_index_words) / cycles);
    tb_measure("sys_rate_instruction_entries_per_cycle", real'(rate_entries) / cycles);
    tb_measure("sys_rate_chunks_per_cycle", real'(rate_chunks) / cycles);
    tb_measure("sys_rate_axi_r_beats_per_cycle", real'(rate_r_beats) / cycles);
    tb_measure("sys_rate_axi_ar_stall_fraction", real'(rate_ar_stalls) / cycles);
    tb_measure("sys_rate_channel_request_fraction_mean", valid_sum / CHANNELS);
    tb_measure("sys_rate_channel_request_fraction_max", valid_max);
    tb_measure("sys_rate_channel_stall_fraction_mean", stall_sum / CHANNELS);
    tb_measure("sys_rate_channel_instructions_per_cycle_mean", instr_sum / CHANNELS);
    tb_measure("sys_rate_channel_chunk_reads_per_cycle_mean", chunk_sum / CHANNELS);
    tb_measure("sys_rate_channel_status_reads_per_cycle_mean", status_sum / CHANNELS);
    tb_measure("sys_rate_credit_wait_fraction", real'(rate_credit_waits) / pairs);
    tb_measure("sys_rate_rank_quota_wait_fraction", real'(rate_quota_waits) / pairs);
  endfunction

  // Eight tenants of SUM bags, each bag four 128-byte BF16 rows on every one of the 24 ranks, so
  // that a bag brings 96 index words and, at dim 64, 96 chunks. AXI and the channel controllers
  // take every request at once. The rates are counted from the first doorbell plus 2,000 cycles
  // until the first tenant is done, and reported with the port counts that show what holds them
  // back. They are not checked against the design points, because the splitter spends one cycle
  // on each bag's start and one on its end besides a cycle per four indices (the host splitter
  // notes), which bounds a 96-index bag at 96/26 = 3.69 index words per cycle.
  task automatic test_sys_all_channels_rate();
    localparam int TENANTS = 8;
    localparam int BAGS = 48;
    localparam int DIM = 64;
    localparam int PER_RANK = 4;
    int unsigned entries[$];
    int unsigned by_dest[NUM_DEST][$];
    int unsigned tag = 16'h2800;
    longint unsigned start;
    bit any_done;
    watchdog_cycles = 1500000;
    if (CHANNELS != NUM_CHANNELS || SECOND_RANK != '1) begin
      tb_fail($sformatf("sys_all_channels_rate needs %0d channels of two ranks, this build has %0d", NUM_CHANNELS,
                        CHANNELS));
      return;
    end
    u_mem.ar_ready_percent = 100;
    u_mem.r_valid_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.b_valid_percent = 100;
    rate_ready_full = 1;
    rate_tenants = TENANTS;
    rate_depth = 16;
    rate_quota = 4;
    rate_last_chunk = DIM / CHUNK_FP32 - 1;
    bring_up(12'hFFF, 12'hFFF);
    reg_write(CNMP_POLL_INTERVAL, 8);
    for (int e = 0; e < 32; e++) begin
      entries.push_back(e % NUM_DEST);
      by_dest[e%NUM_DEST].push_back(e);
    end
    for (int t = 0; t < TENANTS; t++) setup_tenant(t, 1, rate_quota, rate_depth, 32, 64);
    for (int t = 0; t < TENANTS; t++) add_spread_table(t, t, FMT_BF16, DIM, entries, 1024, t == 0 ? -1 : 0);

    for (int round = 0; round < 2; round++)
      for (int t = 0; t < TENANTS; t++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        for (int b = 0; b < BAGS; b++) begin
          logic [31:0] bag[$];
          for (int d = 0; d < NUM_DEST; d++)
            repeat (PER_RANK)
              bag.push_back(by_dest[d][$urandom_range(by_dest[d].size() - 1, 0)] + 32 * $urandom_range(31, 0));
          bag.shuffle();
          lengths.push_back(bag.size());
          foreach (bag[i]) indices.push_back(bag[i]);
        end
        queue_desc(t, build_desc(OP_SUM, FMT_BF16, 0, t, DIM, 16'(tag++), lengths, indices));
      end
    for (int t = 0; t < TENANTS; t++) ring(t);

    phase = "design-point load";
    start = cycle;
    repeat (2000) @(posedge clk);
    rate_on = 1;
    do begin
      repeat (16) @(posedge clk);
      any_done = 0;
      for (int t = 0; t < TENANTS; t++) begin
        cnmp_desc_expect e = model.expected[t][model.expected[t].size()-1];
        if (model.mem.read_line(e.cpl_addr)[CPL_W-1] === e.cpl_phase) any_done = 1;
      end
    end while (!any_done && cycle - start < 1200000 && !ended);
    rate_on = 0;
    rate_report();
    tb_measure("sys_rate_splitter_bound_index_words_per_cycle", real'(NUM_DEST * PER_RANK) /
                                                                 real'(NUM_DEST * PER_RANK / 4 + 2));

    for (int t = 0; t < TENANTS; t++) finish_tenant(t, 1300000);
    expect_idle(4000);
    report_traffic();
  endtask

  // Each test runs in a process of its own. Verilator inlines every task into its caller, and
  // one dispatcher calling every test grew into a single coroutine that took most of the
  // build time.
  `define CNMP_SYS_TEST(NAME, CALL) \
  initial begin \
    wait (tests_armed); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      CALL; \
      end_test(); \
    end \
  end

  // GROUPS OF TESTS
  `include "cnmp_tb_system_det_tests.svh"
  `include "cnmp_tb_system_err_tests.svh"
  `include "cnmp_tb_system_reset_tests.svh"
  `include "cnmp_tb_system_reg_tests.svh"
  `include "cnmp_tb_system_cover_tests.svh"

  // TEST PROCESSES
  `CNMP_SYS_TEST("sys_smoke", test_sys_smoke())
  `CNMP_SYS_TEST("sys_example", test_sys_example())
  `CNMP_SYS_TEST("sys_formats", test_sys_formats())
  `CNMP_SYS_TEST("sys_empty_repeat", test_sys_empty_repeat())
  `CNMP_SYS_TEST("sys_accuracy", test_sys_accuracy())
  `CNMP_SYS_TEST("sys_tenants", test_sys_tenants())
  `CNMP_SYS_TEST("sys_long_bag", test_sys_long_bag())
  `CNMP_SYS_TEST("sys_bounds_abort", test_sys_bounds_abort())
  `CNMP_SYS_TEST("sys_all_channels", test_sys_all_channels())
  `CNMP_SYS_TEST("sys_all_channels_rate", test_sys_all_channels_rate())
