// Descriptor fetch unit test: head items checked against the descriptor and ring rules.
module tb_host_desc_fetch;

  import cnmp_pkg::*;

  localparam int MaxCycles = 3000000;
  localparam int MaxErrors = 100;
  localparam longint unsigned RingArea = 64'h0000_0000_0010_0000;
  localparam longint unsigned RingStride = 64'h0000_0000_0001_0000;
  localparam longint unsigned DataArea = 64'h0000_0010_0000_0000;
  localparam longint unsigned DataStride = 64'h0000_0001_0000_0000;
  localparam int PfLines = 512;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  host_cfg_t regs_cfg;
  host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg;
  host_table_t [NUM_TABLES-1:0] regs_tables;
  logic [NUM_TENANTS-1:0][31:0] regs_df_sq_tail;
  logic [NUM_TENANTS-1:0][31:0] df_regs_sq_head;
  logic df_regs_err_valid;
  host_err_t df_regs_err;
  logic [NUM_TENANTS-1:0] df_regs_tenant_idle;
  logic [NUM_TENANTS-1:0] df_sp_item_valid;
  host_item_t [NUM_TENANTS-1:0] df_sp_item;
  logic [NUM_TENANTS-1:0] sp_df_item_pop;
  logic mg_df_cpl_valid;
  logic [TENANT_W-1:0] mg_df_cpl_tenant;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  cnmp_host_desc_fetch u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_cfg           (regs_cfg),
      .regs_tenant_cfg    (regs_tenant_cfg),
      .regs_tables        (regs_tables),
      .regs_df_sq_tail    (regs_df_sq_tail),
      .df_regs_sq_head    (df_regs_sq_head),
      .df_regs_err_valid  (df_regs_err_valid),
      .df_regs_err        (df_regs_err),
      .df_regs_tenant_idle(df_regs_tenant_idle),
      .df_sp_item_valid   (df_sp_item_valid),
      .df_sp_item         (df_sp_item),
      .sp_df_item_pop     (sp_df_item_pop),
      .mg_df_cpl_valid    (mg_df_cpl_valid),
      .mg_df_cpl_tenant   (mg_df_cpl_tenant),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready)
  );

  tb_df_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // EXPECTATIONS
  class desc_exp;
    int unsigned tenant;
    desc_t d;
    int unsigned desc_index;
    bit refused;
    bit read_error;  // the descriptor read itself returns an error
    bit axi_error;  // some array line returns an error
    logic [31:0] off[$];
    logic [31:0] idx[int unsigned];
    logic [31:0] wgt[int unsigned];
  endclass

  typedef enum int {
    W_DESC,
    W_BAG,
    W_IDX,
    W_SKIP,    // ITEM_IDX of a flagged bag, which may be sent or left out
    W_END,
    W_END_ERR
  } chk_state_e;

  desc_exp expq[NUM_TENANTS][$];
  chk_state_e cst[NUM_TENANTS];
  int unsigned cbag[NUM_TENANTS];
  longint unsigned cpos[NUM_TENANTS];
  longint unsigned cend[NUM_TENANTS];
  int unsigned tail[NUM_TENANTS];
  longint unsigned alloc_ptr[NUM_TENANTS];
  bit torn[NUM_TENANTS];

  int unsigned errors = 0;
  int unsigned refused_seen[NUM_TENANTS];
  int unsigned axi_end_seen[NUM_TENANTS];
  int unsigned err_desc_logged[NUM_TENANTS];
  int unsigned err_axi_logged[NUM_TENANTS];
  int unsigned items_seen = 0;
  int unsigned idx_seen = 0;
  int unsigned descs_done = 0;
  longint unsigned cycle = 0;
  longint unsigned first_idx_cycle = 0;
  longint unsigned last_idx_cycle = 0;
  bit allow_strays = 1'b0;
  bit trace;
  int unsigned pop_pct = 100;
  bit [NUM_TENANTS-1:0] ar_after_idle;
  bit [NUM_TENANTS-1:0] watch_idle;
  longint unsigned idx_array_lo = 0;  // index array of the descriptor under check
  longint unsigned idx_array_hi = 0;
  longint unsigned idx_line_limit = 0;  // first line past the offsets that arrived in order

  // A failing run stops after MaxErrors, so that it ends well inside the wall-clock limit.
  function automatic void fail(string msg);
    $display("ERROR %0d: %s", cycle, msg);
    errors++;
    if (errors >= MaxErrors) begin
      $display("TEST FAILED with %0d errors, stopped", errors);
      $finish;
    end
  endfunction

  // BAG RULES
  function automatic void bag_bounds(desc_exp e, int unsigned b, output longint unsigned start,
                                     output longint unsigned stop, output bit bad,
                                     output cause_e cause);
    start = longint'(e.off[b]);
    stop  = longint'(e.off[b+1]);
    bad   = 1'b0;
    cause = CAUSE_NONE;
    if (stop < start) begin
      bad   = 1'b1;
      cause = CAUSE_OFFSETS;
    end else if (stop - start > BAG_LEN_MAX) begin
      bad   = 1'b1;
      cause = CAUSE_BAG_LEN;
    end
  endfunction

  function automatic void next_bag(int unsigned t);
    cbag[t]++;
    cst[t] = (cbag[t] == expq[t][0].d.bags) ? W_END : W_BAG;
  endfunction

  // COMPLETION MODEL
  // The merge posts a descriptor's completion some time after its last item, in order per
  // tenant. A tenant may have at most two descriptors announced and not yet completed.
  typedef struct {
    longint unsigned due;
    int unsigned tenant;
  } cpl_due_t;

  cpl_due_t cpl_q[$];
  int unsigned cpl_delay_max = 40;
  int unsigned live_descs[NUM_TENANTS];

  function automatic void finish_desc(int unsigned t);
    longint unsigned due;
    void'(expq[t].pop_front());
    cst[t] = W_DESC;
    descs_done++;
    due = cycle + longint'($urandom_range(cpl_delay_max));
    for (int i = 0; i < cpl_q.size(); i++) begin
      if (cpl_q[i].tenant == t && cpl_q[i].due > due) due = cpl_q[i].due;
    end
    cpl_q.push_back('{due: due, tenant: t});
  endfunction

  // ITEM CHECK
  function automatic void check_item(int unsigned t, host_item_t it);
    desc_exp e;
    desc_info_t info;
    bag_info_t bag;
    items_seen++;
    info = desc_info_t'(it.info);
    bag  = bag_info_t'(it.info);
    if (expq[t].size() == 0) begin
      fail($sformatf("tenant %0d item kind %0d with no descriptor expected", t, it.kind));
      return;
    end
    e = expq[t][0];
    if (trace) begin
      $display("%0d item tenant %0d desc %0d kind %0d error %0d cause %0d count %0d last %0d",
               cycle, t, e.desc_index, it.kind, it.error, it.cause, it.count, it.last);
    end

    // A torn-down tenant may end its descriptor at any item.
    if (torn[t] && it.kind == ITEM_END && cst[t] != W_DESC) begin
      finish_desc(t);
      return;
    end
    if (torn[t] && it.kind == ITEM_IDX && it.error && it.cause == CAUSE_TEARDOWN) begin
      cst[t] = W_END;
      return;
    end

    if (cst[t] == W_SKIP) begin
      if (it.kind == ITEM_IDX) begin
        if (it.last) next_bag(t);
        return;
      end
      next_bag(t);
    end

    case (cst[t])
      W_DESC: begin
        if (it.kind != ITEM_DESC) begin
          fail($sformatf("tenant %0d expected ITEM_DESC, got kind %0d", t, it.kind));
          return;
        end
        if (live_descs[t] >= 2) begin
          fail($sformatf("tenant %0d announces a third descriptor before a completion", t));
        end
        live_descs[t]++;
        if (info.desc_index != e.desc_index) begin
          fail($sformatf("tenant %0d desc_index %0d, expected %0d", t, info.desc_index, e.desc_index
               ));
        end
        if (e.read_error) begin
          if (it.error) fail($sformatf("tenant %0d refused a descriptor whose read failed", t));
          cst[t] = W_END_ERR;
          return;
        end
        if (info.tag != e.d.tag || info.bags != e.d.bags) begin
          fail($sformatf(
               "tenant %0d descriptor tag/bags %h/%0d, expected %h/%0d",
               t,
               info.tag,
               info.bags,
               e.d.tag,
               e.d.bags
               ));
        end
        if (it.error != e.refused || (e.refused && it.cause != CAUSE_DESC)) begin
          fail($sformatf(
               "tenant %0d descriptor %0d error %0d cause %0d, expected refused %0d",
               t,
               e.desc_index,
               it.error,
               it.cause,
               e.refused
               ));
        end
        if (!e.refused && (info.op != e.d.op || info.fmt != e.d.fmt || info.det != e.d.det ||
                           info.table_id != e.d.table_id || 16'(info.dim) != e.d.dim ||
                           info.out_ptr != e.d.out_ptr)) begin
          fail($sformatf("tenant %0d descriptor fields differ", t));
        end
        if (e.refused) begin
          refused_seen[t]++;
          finish_desc(t);
        end else if (e.d.bags == 0) begin
          cst[t] = W_END;
        end else begin
          cst[t]  = W_BAG;
          cbag[t] = 0;
        end
      end
      W_BAG: begin
        longint unsigned start;
        longint unsigned stop;
        bit bad;
        cause_e cause;
        if (it.kind == ITEM_BAG && it.error && it.cause == CAUSE_AXI_RD) begin
          if (!e.axi_error) fail($sformatf("tenant %0d unexpected AXI error on a bag", t));
          cst[t] = W_END_ERR;
          return;
        end
        if (it.kind != ITEM_BAG) begin
          fail($sformatf("tenant %0d expected ITEM_BAG %0d, got kind %0d", t, cbag[t], it.kind));
          return;
        end
        if (bag.number != cbag[t]) begin
          fail($sformatf("tenant %0d bag number %0d, expected %0d", t, bag.number, cbag[t]));
        end
        bag_bounds(e, cbag[t], start, stop, bad, cause);
        if (it.error != bad || (bad && it.cause != cause)) begin
          fail($sformatf(
               "tenant %0d bag %0d error %0d cause %0d, expected %0d cause %0d",
               t,
               cbag[t],
               it.error,
               it.cause,
               bad,
               cause
               ));
        end
        if (bad) begin
          cst[t] = W_SKIP;
        end else begin
          if (longint'(bag.length) != stop - start) begin
            fail($sformatf(
                 "tenant %0d bag %0d length %0d, expected %0d", t, cbag[t], bag.length, stop - start
                 ));
          end
          if (stop == start) begin
            next_bag(t);
          end else begin
            cst[t]  = W_IDX;
            cpos[t] = start;
            cend[t] = stop;
          end
        end
      end
      W_IDX: begin
        if (it.kind != ITEM_IDX) begin
          fail($sformatf("tenant %0d expected ITEM_IDX, got kind %0d", t, it.kind));
          return;
        end
        if (it.error) begin
          if (it.cause == CAUSE_AXI_RD && e.axi_error) begin
            cst[t] = W_END_ERR;
          end else begin
            fail($sformatf("tenant %0d unexpected ITEM_IDX error cause %0d", t, it.cause));
          end
          return;
        end
        if (it.count < 1 || it.count > 4) begin
          fail($sformatf("tenant %0d ITEM_IDX count %0d", t, it.count));
          return;
        end
        if (first_idx_cycle == 0) first_idx_cycle = cycle;
        last_idx_cycle = cycle;
        for (int k = 0; k < int'(it.count); k++) begin
          int unsigned p;
          p = int'(cpos[t]) + k;
          idx_seen++;
          if (longint'(p) >= cend[t]) begin
            fail($sformatf("tenant %0d index past the bag end", t));
          end else begin
            if (it.index[k] !== e.idx[p]) begin
              fail($sformatf(
                   "tenant %0d bag %0d position %0d index %h, expected %h",
                   t,
                   cbag[t],
                   p,
                   it.index[k],
                   e.idx[p]
                   ));
            end
            if (e.d.op == OP_WSUM && it.weight[k] !== e.wgt[p]) begin
              fail($sformatf(
                   "tenant %0d bag %0d position %0d weight %h, expected %h",
                   t,
                   cbag[t],
                   p,
                   it.weight[k],
                   e.wgt[p]
                   ));
            end
          end
        end
        cpos[t] += longint'(it.count);
        if (it.last != (cpos[t] == cend[t])) begin
          fail($sformatf("tenant %0d last %0d at position %0d of %0d", t, it.last, cpos[t], cend[t]
               ));
        end
        if (it.last) next_bag(t);
      end
      W_END: begin
        if (it.kind != ITEM_END || it.error) begin
          fail($sformatf(
               "tenant %0d expected clean ITEM_END, got kind %0d error %0d", t, it.kind, it.error));
          return;
        end
        finish_desc(t);
      end
      W_END_ERR: begin
        if (it.kind != ITEM_END || !it.error || it.cause != CAUSE_AXI_RD) begin
          fail($sformatf(
               "tenant %0d expected ITEM_END with AXI error, got kind %0d error %0d",
               t,
               it.kind,
               it.error
               ));
          return;
        end
        axi_end_seen[t]++;
        finish_desc(t);
      end
      default: fail("checker state");
    endcase
  endfunction

  // SPLITTER MODEL
  always @(negedge clk) begin
    sp_df_item_pop = '0;
    mg_df_cpl_valid = 1'b0;
    mg_df_cpl_tenant = '0;
    if (rst_n) begin
      int unsigned choices[$];
      for (int i = 0; i < cpl_q.size(); i++) begin
        if (cpl_q[i].due <= cycle) begin
          mg_df_cpl_valid = 1'b1;
          mg_df_cpl_tenant = TENANT_W'(cpl_q[i].tenant);
          if (live_descs[cpl_q[i].tenant] == 0) fail("completion with no descriptor live");
          else live_descs[cpl_q[i].tenant]--;
          cpl_q.delete(i);
          break;
        end
      end
      choices.delete();
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (df_sp_item_valid[t]) choices.push_back(t);
      end
      if (choices.size() != 0 && $urandom_range(99) < pop_pct) begin
        int unsigned t;
        t = choices[$urandom_range(choices.size()-1)];
        check_item(t, df_sp_item[t]);
        sp_df_item_pop[t] = 1'b1;
      end
    end
  end

  // MONITORS
  function automatic int tenant_of_addr(longint unsigned addr);
    if (addr >= DataArea) return int'((addr - DataArea) / DataStride);
    if (addr >= RingArea) return int'((addr - RingArea) / RingStride);
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (trace && rst_n && m_axi_arvalid && m_axi_arready) begin
      $display("%0d AR id %0d addr %h len %0d", cycle, m_axi_arid, m_axi_araddr, m_axi_arlen);
    end
    if (trace && rst_n && m_axi_rvalid) begin
      $display("%0d R id %0d last %0d resp %0d", cycle, m_axi_rid, m_axi_rlast, m_axi_rresp);
    end
    if (rst_n && df_regs_err_valid) begin
      int unsigned t;
      t = df_regs_err.tenant;
      if (df_regs_err.cause == CAUSE_DESC) err_desc_logged[t]++;
      else if (df_regs_err.cause == CAUSE_AXI_RD) err_axi_logged[t]++;
      else fail($sformatf("error logged with cause %0d", df_regs_err.cause));
    end
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      int tt;
      tt = tenant_of_addr(longint'(m_axi_araddr));
      if (tt >= 0 && tt < NUM_TENANTS && watch_idle[tt] && df_regs_tenant_idle[tt]) begin
        ar_after_idle[tt] = 1'b1;
      end
      if (longint'(m_axi_araddr) >= idx_array_lo && longint'(m_axi_araddr) < idx_array_hi &&
          (longint'(m_axi_araddr) >> 6) + longint'(m_axi_arlen) + 1 > idx_line_limit) begin
        fail($sformatf("index read at %h len %0d passes line %h, the end of the offsets in order",
                       m_axi_araddr, m_axi_arlen, idx_line_limit));
      end
    end
  end

  // SETUP
  function automatic void setup_tables();
    regs_tables = '0;
    for (int n = 0; n < NUM_TABLES; n++) begin
      regs_tables[n].valid = 1'b1;
      regs_tables[n].owner = TENANT_W'(n % NUM_TENANTS);
      regs_tables[n].fmt   = fmt_e'(n % 5);
      regs_tables[n].dim   = DIM_W'(16 * (1 + (n % 16)));
    end
    // Table 63 is left invalid, and table 47 holds a dim that is not a multiple of 16.
    regs_tables[63].valid = 1'b0;
    regs_tables[47].dim   = DIM_W'(40);
  endfunction

  // Tenants get equal regions of the prefetch buffer, or the sizes given.
  function automatic void setup_tenants(int unsigned count, int unsigned region, int unsigned cap,
                                        int unsigned log2, bit random_cfg);
    int unsigned base;
    base = 0;
    regs_tenant_cfg = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      int unsigned size;
      size = random_cfg ? $urandom_range(region, 4) : region;
      regs_tenant_cfg[t].enable = t < int'(count);
      regs_tenant_cfg[t].weight = random_cfg ? WEIGHT_W'($urandom_range(15, 1)) : WEIGHT_W'(1);
      regs_tenant_cfg[t].axi_rd_cap = random_cfg ? 6'($urandom_range(cap, 1)) : 6'(cap);
      regs_tenant_cfg[t].sq_base = RingArea + longint'(t) * RingStride;
      regs_tenant_cfg[t].sq_log2 = random_cfg ? 5'($urandom_range(log2, 1)) : 5'(log2);
      if (t < int'(count) && base + size <= PfLines) begin
        regs_tenant_cfg[t].pf_base = 9'(base);
        regs_tenant_cfg[t].pf_size = 9'(size);
        base += size;
      end else if (t < int'(count)) begin
        regs_tenant_cfg[t].enable = 1'b0;
      end
      alloc_ptr[t] = DataArea + longint'(t) * DataStride;
    end
  endfunction

  function automatic longint unsigned alloc(int unsigned t, longint unsigned bytes, bit misalign);
    longint unsigned addr;
    addr = alloc_ptr[t] + (misalign ? 4 * longint'($urandom_range(15)) : 0);
    alloc_ptr[t] = ((addr + bytes + 64) | 63) + 1 + 64 * longint'($urandom_range(3));
    u_mem.map_range(addr, bytes);
    return addr;
  endfunction

  // DESCRIPTORS
  // Bag lengths are drawn up to max_len, with one bag in long_pct up to long_len.
  function automatic desc_exp build(int unsigned t, int unsigned bags, int unsigned max_len,
                                    int unsigned long_pct, int unsigned long_len, op_e op,
                                    bit misalign);
    desc_exp e;
    longint unsigned total;
    int unsigned first;
    e = new();
    e.tenant = t;
    e.d = '0;
    e.d.op = op;
    e.d.table_id = TABLE_W'(t + NUM_TENANTS * $urandom_range(2));
    e.d.fmt = regs_tables[e.d.table_id].fmt;
    e.d.dim = 16'(regs_tables[e.d.table_id].dim);
    e.d.det = 1'($urandom_range(1));
    e.d.tag = 16'($urandom);
    e.d.bags = bags;
    first = $urandom_range(3) == 0 ? $urandom_range(40) : 0;
    e.off.push_back(first);
    for (int unsigned b = 0; b < bags; b++) begin
      int unsigned len;
      len = ($urandom_range(99) < long_pct) ? $urandom_range(long_len) : $urandom_range(max_len);
      e.off.push_back(e.off[b] + len);
    end
    total = longint'(e.off[bags]);
    e.d.idx_ptr = alloc(t, 4 * (total + 1), misalign);
    e.d.off_ptr = alloc(t, 4 * (longint'(bags) + 1), misalign);
    e.d.wgt_ptr = alloc(t, 4 * (total + 1), misalign);
    e.d.out_ptr = alloc(t, 64, 1'b0) & ~64'h3F;
    for (int unsigned b = 0; b <= bags; b++) begin
      u_mem.write32(e.d.off_ptr + 4 * longint'(b), e.off[b]);
    end
    for (int unsigned p = 0; p < total; p++) begin
      e.idx[p] = $urandom;
      e.wgt[p] = $urandom;
      u_mem.write32(e.d.idx_ptr + 4 * longint'(p), e.idx[p]);
      u_mem.write32(e.d.wgt_ptr + 4 * longint'(p), e.wgt[p]);
    end
    return e;
  endfunction

  function automatic bit malformed(int unsigned t, desc_t d);
    host_table_t h;
    h = regs_tables[d.table_id];
    if (d.op > OP_MEAN) return 1'b1;
    if (!h.valid || int'(h.owner) != int'(t)) return 1'b1;
    if (d.fmt != h.fmt || d.fmt > FMT_INT4) return 1'b1;
    if (d.dim != 16'(h.dim) || d.dim < 16 || d.dim > MAX_DIM || d.dim % 16 != 0) return 1'b1;
    if (d.idx_ptr[1:0] != 0 || d.off_ptr[1:0] != 0 || d.out_ptr[5:0] != 0) return 1'b1;
    if (d.op == OP_WSUM && d.wgt_ptr[1:0] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Writes the descriptor at the tail once the ring has room, then rings the doorbell.
  task automatic submit(desc_exp e);
    int unsigned t;
    int unsigned size;
    int unsigned slot;
    longint unsigned addr;
    logic [DESC_W-1:0] raw;
    t = e.tenant;
    size = 1 << regs_tenant_cfg[t].sq_log2;
    while (tail[t] - df_regs_sq_head[t] >= size) @(posedge clk);
    slot = tail[t] % size;
    addr = regs_tenant_cfg[t].sq_base + 64 * longint'(slot);
    raw  = DESC_W'(e.d);
    for (int w = 0; w < 16; w++) u_mem.write32(addr + 4 * longint'(w), raw[32*w+:32]);
    u_mem.map_range(addr, 64);
    e.desc_index = slot;
    e.refused = malformed(t, e.d);
    expq[t].push_back(e);
    if (trace) begin
      $display(
          "desc tenant %0d index %0d op %0d bags %0d idx %h off %h wgt %h refused %0d axi %0d", t,
          slot, e.d.op, e.d.bags, e.d.idx_ptr, e.d.off_ptr, e.d.wgt_ptr, e.refused, e.axi_error);
    end
    tail[t]++;
    @(posedge clk);
    regs_df_sq_tail[t] <= tail[t];
  endtask

  // Waits for every expected item and for every tenant to go idle.
  task automatic drain(int unsigned limit);
    int unsigned waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = (df_regs_tenant_idle != '1) || u_mem.outstanding != 0;
      for (int t = 0; t < NUM_TENANTS; t++) if (expq[t].size() != 0 && !torn[t]) busy = 1'b1;
    end while (busy && waited < limit);
    if (busy) begin
      fail("drain timed out");
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (expq[t].size() != 0 || !df_regs_tenant_idle[t]) begin
          $display("  tenant %0d: %0d descriptors left, state %0d, bag %0d, idle %0d", t,
                   expq[t].size(), cst[t], cbag[t], df_regs_tenant_idle[t]);
          $display("    phase %0d queue %0d outstanding %0d cap %0d req %0d",
                   u_dut.u_items.phase_q[t], u_dut.u_items.count_q[t], u_dut.u_axi.outstanding_q[t],
                   regs_tenant_cfg[t].axi_rd_cap, u_dut.u_pf.req_q[t].valid);
          for (int st = 0; st < 3; st++) begin
            $display(
                "    stream %0d: state %0d line %h end %h reserved %0d filled %0d out %0d size %0d err %0d",
                st, u_dut.u_pf.stream_q[t][st].state, u_dut.u_pf.stream_q[t][st].line,
                u_dut.u_pf.stream_q[t][st].end_line, u_dut.u_pf.stream_q[t][st].reserved,
                u_dut.u_pf.stream_q[t][st].filled, u_dut.u_pf.stream_q[t][st].outstanding,
                u_dut.u_pf.stream_q[t][st].ring.size, u_dut.u_pf.stream_q[t][st].error);
          end
        end
      end
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      expq[t].delete();
      cst[t] = W_DESC;
      tail[t] = 0;
      torn[t] = 1'b0;
      refused_seen[t] = 0;
      axi_end_seen[t] = 0;
      live_descs[t] = 0;
      err_desc_logged[t] = 0;
      err_axi_logged[t] = 0;
    end
    regs_df_sq_tail <= '0;
    cpl_q.delete();
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  function automatic void check_logs();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (!torn[t] && (err_desc_logged[t] != refused_seen[t] ||
                       err_axi_logged[t] != axi_end_seen[t])) begin
        fail($sformatf(
             "tenant %0d logged %0d refusals and %0d AXI errors, saw %0d and %0d",
             t,
             err_desc_logged[t],
             err_axi_logged[t],
             refused_seen[t],
             axi_end_seen[t]
             ));
      end
    end
  endfunction

  // SCENARIOS
  task automatic run_traffic(int unsigned tenants, int unsigned descs, int unsigned max_bags,
                             int unsigned max_len, int unsigned long_pct, int unsigned long_len);
    for (int n = 0; n < int'(descs); n++) begin
      for (int t = 0; t < int'(tenants); t++) begin
        op_e op;
        if (!regs_tenant_cfg[t].enable) continue;
        op = op_e'($urandom_range(2));
        submit(build(
               t, $urandom_range(max_bags), max_len, long_pct, long_len, op, 1'($urandom_range(1))
               ));
      end
    end
  endtask

  task automatic scenario_basic();
    setup_tenants(2, 32, 8, 3, 1'b0);
    u_mem.latency_min = 4;
    u_mem.latency_max = 20;
    run_traffic(2, 6, 6, 40, 0, 0);
    drain(200000);
  endtask

  task automatic scenario_random();
    setup_tenants(16, 32, 8, 3, 1'b1);
    u_mem.ar_ready_pct = 60;
    u_mem.r_valid_pct = 70;
    u_mem.latency_min = 4;
    u_mem.latency_max = 80;
    pop_pct = 50;
    run_traffic(16, 8, 20, 90, 5, 3000);
    drain(2000000);
  endtask

  task automatic scenario_errors();
    setup_tenants(8, 48, 6, 6, 1'b0);
    u_mem.ar_ready_pct = 70;
    u_mem.r_valid_pct = 80;
    allow_strays = 1'b1;
    for (int n = 0; n < 12; n++) begin
      for (int t = 0; t < 8; t++) begin
        desc_exp e;
        int unsigned kind;
        e = build(t, $urandom_range(8, 1), 60, 0, 0, op_e'($urandom_range(2)), 1'b1);
        kind = $urandom_range(13);
        case (kind)
          0: e.d.op = op_e'($urandom_range(15, 3));
          1: e.d.fmt = fmt_e'((int'(e.d.fmt) + 1) % 5);
          2: e.d.dim = e.d.dim + 16;
          3: e.d.table_id = 6'd63;
          4: e.d.table_id = TABLE_W'((t + 1) % NUM_TENANTS);
          5: e.d.idx_ptr[1:0] = 2'd2;
          6: e.d.off_ptr[0] = 1'b1;
          7: e.d.out_ptr[5:2] = 4'd3;
          8: e.d.wgt_ptr[1:0] = 2'd1;  // refused for WSUM only
          9: begin
            // Decreasing offset, or a bag past 65,535 indices, in the middle
            int unsigned b;
            b = $urandom_range(e.d.bags - 1);
            if ($urandom_range(1) == 0 && e.off[b] > 0) e.off[b+1] = e.off[b] - 1;
            else e.off[b+1] = e.off[b] + 70000;
            u_mem.write32(e.d.off_ptr + 4 * longint'(b + 1), e.off[b+1]);
          end
          10, 11: begin
            // AXI read error on an index line
            if (e.off[e.d.bags] > e.off[0]) begin
              int unsigned pos;
              pos = $urandom_range(e.off[e.d.bags] - 1, e.off[0]);
              if (trace)
                $display("error at index position %0d of %0d..%0d", pos, e.off[0], e.off[e.d.bags]);
              u_mem.set_error(e.d.idx_ptr + 4 * longint'(pos));
              e.axi_error = 1'b1;
            end
          end
          12: begin
            u_mem.set_error(e.d.off_ptr + 4 * longint'($urandom_range(e.d.bags)));
            e.axi_error = 1'b1;
          end
          default: begin
            // Table 47 has a dim of 40
            if (t == 15) e.d.table_id = 6'd47;
          end
        endcase
        if (e.d.op == OP_WSUM && kind == 10) begin
          u_mem.set_error(e.d.wgt_ptr + 4 * longint'(e.off[0]));
        end
        submit(e);
        if (kind == 13 && t == 3) begin
          // The next descriptor read of tenant 3 fails
          int unsigned size;
          desc_exp f;
          size = 1 << regs_tenant_cfg[3].sq_log2;
          f = build(3, 2, 10, 0, 0, OP_SUM, 1'b0);
          u_mem.set_error(regs_tenant_cfg[3].sq_base + 64 * longint'(tail[3] % size));
          f.read_error = 1'b1;
          submit(f);
        end
      end
    end
    drain(2000000);
  endtask

  // The second line of a three-line offsets read fails. The index stream may read only up to
  // the last offset of the first line, because the offsets of the third line did not arrive in
  // order. Each descriptor runs alone, so that its index reads are known by address.
  task automatic scenario_offsets_error();
    setup_tenants(1, 64, 8, 3, 1'b0);
    u_mem.ar_ready_pct = 70;
    for (int n = 0; n < 6; n++) begin
      desc_exp e;
      e = build(0, 40, 20, 0, 0, (n % 2 == 0) ? OP_SUM : OP_MEAN, 1'b0);
      u_mem.set_error(e.d.off_ptr + 64);
      e.axi_error = 1'b1;
      idx_array_lo = e.d.idx_ptr;
      idx_array_hi = e.d.idx_ptr + 4 * (longint'(e.off[40]) + 1);
      idx_line_limit = (e.d.idx_ptr + 4 * longint'(e.off[15]) + 63) >> 6;
      submit(e);
      drain(200000);
    end
    idx_array_hi = 0;
  endtask

  // The offsets start two lines before a 4 KiB boundary, so their three lines take two reads,
  // and the second line fails. The read of the third line may return before or after the
  // failed one, and neither may let the index stream pass the offsets of the first line.
  task automatic scenario_offsets_split();
    setup_tenants(1, 64, 8, 3, 1'b0);
    u_mem.ar_ready_pct = 70;
    u_mem.latency_min = 4;
    u_mem.latency_max = 60;
    for (int n = 0; n < 6; n++) begin
      desc_exp e;
      longint unsigned page;
      e = build(0, 40, 20, 0, 0, (n % 2 == 0) ? OP_SUM : OP_WSUM, 1'b0);
      page = (alloc_ptr[0] + 4095) & ~64'hFFF;
      e.d.off_ptr = page + 62 * 64;
      alloc_ptr[0] = page + 4096 + 64;
      u_mem.map_range(e.d.off_ptr, 4 * 41);
      for (int unsigned b = 0; b <= 40; b++) begin
        u_mem.write32(e.d.off_ptr + 4 * longint'(b), e.off[b]);
      end
      u_mem.set_error(e.d.off_ptr + 64);
      e.axi_error = 1'b1;
      idx_array_lo = e.d.idx_ptr;
      idx_array_hi = e.d.idx_ptr + 4 * (longint'(e.off[40]) + 1);
      idx_line_limit = (e.d.idx_ptr + 4 * longint'(e.off[15]) + 63) >> 6;
      submit(e);
      drain(200000);
    end
    idx_array_hi = 0;
  endtask

  task automatic scenario_teardown();
    setup_tenants(4, 64, 8, 2, 1'b0);
    u_mem.latency_min = 10;
    u_mem.latency_max = 60;
    pop_pct = 70;
    fork
      run_traffic(4, 4, 6, 3000, 0, 0);
      begin
        repeat (3000) @(posedge clk);
        torn[2] = 1'b1;
        regs_tenant_cfg[2].teardown <= 1'b1;
        repeat (3) @(posedge clk);
        watch_idle[2] = 1'b1;
      end
    join
    drain(2000000);
    if (ar_after_idle[2]) fail("tenant 2 read after its teardown went idle");
    if (!df_regs_tenant_idle[2]) fail("tenant 2 not idle after teardown");
  endtask

  task automatic scenario_reset();
    setup_tenants(8, 40, 8, 3, 1'b1);
    u_mem.ar_ready_pct = 80;
    pop_pct = 60;
    fork
      run_traffic(8, 4, 10, 200, 0, 0);
      begin
        repeat (4000) @(posedge clk);
      end
    join_any
    disable fork;
    do_reset(3);
    setup_tenants(8, 40, 8, 3, 1'b1);
    run_traffic(8, 4, 10, 200, 0, 0);
    drain(2000000);
  endtask

  // One tenant streams four bags of 4,000 indices while the splitter pops every cycle.
  task automatic measure_desc(op_e op, bit misalign, output real rate);
    desc_exp e;
    longint unsigned total;
    e = new();
    e.tenant = 0;
    e.d = '0;
    e.d.op = op;
    e.d.table_id = 6'd0;
    e.d.fmt = regs_tables[0].fmt;
    e.d.dim = 16'(regs_tables[0].dim);
    e.d.tag = 16'h5a5a;
    e.d.bags = 4;
    for (int b = 0; b <= 4; b++) e.off.push_back(4000 * b);
    total = 16000;
    e.d.idx_ptr = alloc(0, 4 * total, 1'b0) & ~64'h3F;
    e.d.off_ptr = alloc(0, 64, 1'b0);
    e.d.wgt_ptr = (alloc(0, 4 * total + 64, 1'b0) & ~64'h3F) + (misalign ? 64'd20 : 64'd0);
    u_mem.map_range(e.d.idx_ptr, 4 * total);
    u_mem.map_range(e.d.wgt_ptr, 4 * total);
    e.d.out_ptr = alloc(0, 64, 1'b0) & ~64'h3F;
    for (int b = 0; b <= 4; b++) u_mem.write32(e.d.off_ptr + 4 * longint'(b), e.off[b]);
    for (int unsigned p = 0; p < total; p++) begin
      e.idx[p] = $urandom;
      e.wgt[p] = $urandom;
      u_mem.write32(e.d.idx_ptr + 4 * longint'(p), e.idx[p]);
      u_mem.write32(e.d.wgt_ptr + 4 * longint'(p), e.wgt[p]);
    end
    first_idx_cycle = 0;
    idx_seen = 0;
    submit(e);
    drain(400000);
    rate = real'(idx_seen) / real'(last_idx_cycle - first_idx_cycle + 1);
  endtask

  // MAIN
  initial begin
    string scenario;
    real   rate_sum;
    real   rate_wsum;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    trace = $test$plusargs("trace");
    u_mem.trace = trace;
    regs_cfg = '0;
    regs_cfg.enable = 1'b1;
    regs_df_sq_tail = '0;
    sp_df_item_pop = '0;
    ar_after_idle = '0;
    watch_idle = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cst[t]  = W_DESC;
      tail[t] = 0;
      torn[t] = 1'b0;
    end
    setup_tables();
    setup_tenants(0, 4, 1, 1, 1'b0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (scenario)
      "basic": scenario_basic();
      "random": scenario_random();
      "errors": scenario_errors();
      "offsets_error": scenario_offsets_error();
      "offsets_split": scenario_offsets_split();
      "teardown": scenario_teardown();
      "reset": scenario_reset();
      "rate": begin
        setup_tenants(1, 256, 16, 2, 1'b0);
        u_mem.latency_min = 30;
        u_mem.latency_max = 30;
        pop_pct = 100;
        measure_desc(OP_SUM, 1'b0, rate_sum);
        measure_desc(OP_WSUM, 1'b1, rate_wsum);
        $display("rate: SUM aligned %0.2f, WSUM misaligned %0.2f indices per cycle", rate_sum,
                 rate_wsum);
        if (rate_sum < 3.6) fail("SUM index rate below 3.6 per cycle");
        if (rate_wsum < 3.0) fail("WSUM index rate below 3.0 per cycle");
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    check_logs();
    if (!allow_strays && u_mem.stray_beats != 0) begin
      fail($sformatf("%0d beats read outside every array", u_mem.stray_beats));
    end
    if (u_mem.max_outstanding > AXI_RD_OUTSTANDING) fail("more than 32 reads outstanding");
    errors += u_mem.errors;
    $display(
        "scenario %s: %0d descriptors, %0d items, %0d reads, %0d beats, %0d outstanding at most",
        scenario, descs_done, items_seen, u_mem.ar_count, u_mem.beat_count, u_mem.max_outstanding);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'd10 * MaxCycles);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
