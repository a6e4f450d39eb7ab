  // ERROR TEST STATE
  localparam int ERR_NO_BAG = -1;
  localparam logic [1:0] ERR_SLVERR = 2'b10;
  localparam logic [1:0] ERR_DECERR = 2'b11;

  longint unsigned err_instr_sent[NUM_DEST][NUM_TENANTS];  // instruction packets by rank and tenant
  status_t err_last_status[NUM_DEST];
  longint unsigned err_status_count[NUM_DEST];
  logic [TENANT_W-1:0] err_slot_tenant[MERGE_SLOTS];  // newest bag given each merge slot
  logic [GEN_W-1:0] err_slot_gen[MERGE_SLOTS];
  bit err_slot_used[MERGE_SLOTS];
  int unsigned err_reuse_same;  // merge slot given again to the same tenant
  int unsigned err_reuse_other;  // merge slot given to another tenant
  int unsigned err_gen_wraps;
  int unsigned err_late_chunks;  // chunks of a bag whose merge slot was already given to a newer bag
  int unsigned err_abort_slots;
  int unsigned err_abort_slot_count[NUM_DEST][RANK_SLOTS];
  pkt_hdr_t err_first_hdr[NUM_DEST];  // newest first packet to each rank
  int unsigned err_first_count[NUM_DEST];

  // Merge slot of a held bag part, followed from its first packet on
  bit err_watch;
  int unsigned err_watch_dest;
  pkt_hdr_t err_watch_hdr;
  logic [TENANT_W-1:0] err_watch_tenant;  // newest bag given the slot
  logic [GEN_W-1:0] err_watch_gen;
  int unsigned err_watch_uses;  // bags given the slot since the held bag
  int unsigned err_watch_same;
  int unsigned err_watch_other;
  int unsigned err_watch_same_gen;  // given out again with the held bag's generation
  int unsigned err_watch_same_tag;  // with its generation and to its tenant
  int unsigned err_watch_chunks;  // chunks with the held part's tag from its rank
  longint unsigned err_watch_bursts;  // bursts of the held rank when the watch was armed

  // Per tag of a descriptor
  int err_axi_first_bag[int unsigned];  // first bag that needs an errored line
  bit err_cpl_lost[int unsigned];  // completion entry write answered with an error
  bit err_timeout_free[int unsigned];  // any bag may time out

  // Tables of the test, by tenant, for the fresh round after the errors
  int unsigned err_table[NUM_TENANTS];
  fmt_e err_fmt[NUM_TENANTS];
  int unsigned err_dim[NUM_TENANTS];
  int unsigned err_limit[NUM_TENANTS];
  logic [31:0] err_avoid[NUM_TENANTS][$];  // indices left out of the fresh round

  task automatic err_reset();
    foreach (err_instr_sent[d, t]) err_instr_sent[d][t] = 0;
    foreach (err_status_count[d]) err_status_count[d] = 0;
    foreach (err_slot_used[s]) err_slot_used[s] = 0;
    err_reuse_same = 0;
    err_reuse_other = 0;
    err_gen_wraps = 0;
    err_late_chunks = 0;
    err_abort_slots = 0;
    foreach (err_abort_slot_count[d, r]) err_abort_slot_count[d][r] = 0;
    foreach (err_first_count[d]) err_first_count[d] = 0;
    err_watch = 0;
  endtask

  // Follows the merge slot of the newest first packet to rank dest from now on.
  function automatic void err_watch_arm(int unsigned dest);
    err_watch_dest = dest;
    err_watch_hdr = err_first_hdr[dest];
    err_watch_tenant = err_watch_hdr.tenant;
    err_watch_gen = err_watch_hdr.gen;
    err_watch_uses = 0;
    err_watch_same = 0;
    err_watch_other = 0;
    err_watch_same_gen = 0;
    err_watch_same_tag = 0;
    err_watch_chunks = 0;
    err_watch_bursts = rank_bursts[dest];
    err_watch = 1;
    $display("%0d held part at rank %0d: tenant %0d rank slot %0d merge slot %0d generation %0d", cycle, dest,
             err_watch_hdr.tenant, err_watch_hdr.rank_slot, err_watch_hdr.merge_slot, err_watch_hdr.gen);
  endfunction

  // PORT MONITOR
  always @(posedge clk) begin
    pkt_hdr_t hdr;
    rsp_hdr_t rsp;
    int unsigned d;
    int unsigned ms;
    for (int c = 0; c < CHANNELS; c++) begin
      if (host_ctl_req_valid[c] && ctl_host_req_ready[c] && host_ctl_req[c].write) begin
        hdr = host_ctl_req[c].hdr;
        d = 2 * c + int'(host_ctl_req[c].rank);
        if (hdr.pkt_type == PKT_INSTR) begin
          err_instr_sent[d][hdr.tenant]++;
          if (hdr.first) begin
            ms = hdr.merge_slot;
            err_first_hdr[d] = hdr;
            err_first_count[d]++;
            if (err_watch && ms == err_watch_hdr.merge_slot &&
                (hdr.tenant != err_watch_tenant || hdr.gen != err_watch_gen)) begin
              err_watch_uses++;
              if (hdr.tenant == err_watch_hdr.tenant) err_watch_same++;
              else err_watch_other++;
              if (hdr.gen == err_watch_hdr.gen) begin
                err_watch_same_gen++;
                if (hdr.tenant == err_watch_hdr.tenant) err_watch_same_tag++;
              end
              err_watch_tenant = hdr.tenant;
              err_watch_gen = hdr.gen;
              if (verbose)
                $display("%0d merge slot %0d given to tenant %0d generation %0d, use %0d", cycle, ms, hdr.tenant,
                         hdr.gen, err_watch_uses);
            end
            if (!err_slot_used[ms] || err_slot_tenant[ms] != hdr.tenant || err_slot_gen[ms] != hdr.gen) begin
              if (err_slot_used[ms]) begin
                if (err_slot_tenant[ms] == hdr.tenant) err_reuse_same++;
                else err_reuse_other++;
                if (hdr.gen < err_slot_gen[ms]) err_gen_wraps++;
              end
              err_slot_used[ms] = 1;
              err_slot_tenant[ms] = hdr.tenant;
              err_slot_gen[ms] = hdr.gen;
            end
          end
        end
        if (hdr.pkt_type == PKT_ABORT_SLOT) begin
          err_abort_slots++;
          err_abort_slot_count[d][hdr.rank_slot]++;
        end
      end
      if (ctl_host_rsp_valid[c]) begin
        rsp = ctl_host_rsp[c].hdr;
        d = 2 * c + int'(ctl_host_rsp[c].rank);
        if (rsp.rsp_type == RSP_STATUS) begin
          err_last_status[d] = status_t'(ctl_host_rsp[c].payload);
          err_status_count[d]++;
        end
        if (err_watch && rsp.rsp_type == RSP_CHUNK && d == err_watch_dest && rsp.tenant == err_watch_hdr.tenant &&
            rsp.rank_slot == err_watch_hdr.rank_slot && rsp.merge_slot == err_watch_hdr.merge_slot &&
            rsp.gen == err_watch_hdr.gen)
          err_watch_chunks++;
        if (rsp.rsp_type == RSP_CHUNK && err_slot_used[rsp.merge_slot] &&
            (err_slot_tenant[rsp.merge_slot] != rsp.tenant || err_slot_gen[rsp.merge_slot] != rsp.gen))
          err_late_chunks++;
      end
    end
  end

  // SET-UP HELPERS
  task automatic err_backpressure();
    u_mem.ar_ready_percent = $urandom_range(90, 30);
    u_mem.r_valid_percent = $urandom_range(90, 30);
    u_mem.aw_ready_percent = $urandom_range(90, 30);
    u_mem.w_ready_percent = $urandom_range(90, 30);
    u_mem.b_valid_percent = $urandom_range(90, 30);
    $display("axi backpressure: ar %0d r %0d aw %0d w %0d b %0d percent", u_mem.ar_ready_percent,
             u_mem.r_valid_percent, u_mem.aw_ready_percent, u_mem.w_ready_percent, u_mem.b_valid_percent);
  endtask

  task automatic err_add_table(int unsigned tenant, int unsigned table_id, fmt_e fmt, int unsigned dim,
                               int unsigned entries[$], int unsigned index_limit);
    add_spread_table(table_id, tenant, fmt, dim, entries, index_limit);
    err_table[tenant] = table_id;
    err_fmt[tenant] = fmt;
    err_dim[tenant] = dim;
    err_limit[tenant] = index_limit;
  endtask

  // Holds a rank's window closed, and waits until the rank has released it.
  task automatic err_hold_window(int unsigned rank, bit hold);
    g_chan[0].u_ctl.hold_closed[rank] = hold;
    if (hold) begin
      longint unsigned start = cycle;
      while (g_chan[0].u_ctl.ctl_rank_win_grant[rank] && cycle - start < 2000) @(posedge clk);
      if (g_chan[0].u_ctl.ctl_rank_win_grant[rank])
        tb_fail($sformatf("rank %0d window still granted %0d cycles after the hold", rank, cycle - start));
    end
  endtask

  // Flips bits of one beat of a row's burst in the device store and tells the model, which must
  // happen before the descriptor that reads the row is rung.
  function automatic void err_flip(int unsigned dest, int unsigned table_id, int unsigned local_row,
                                   int unsigned burst, int unsigned beat, int unsigned bits, int unsigned first_bit);
    cnmp_tb_beat_store store = dram_store(dest);
    int unsigned addr = model.ranks[dest].burst_address(table_id, local_row, burst);
    int unsigned corrected;
    bit uncorrectable;
    beat_t mask = '0;
    for (int i = 0; i < bits; i++) mask[(first_bit+3*i)%(BEAT_W-1)] = 1'b1;
    store.flip(addr, beat, mask);
    store.flip_summary(addr, corrected, uncorrectable);
    model.ranks[dest].set_burst_ecc(addr, corrected, uncorrectable);
  endfunction

  // Bags of random indices below limit, none of them in avoid.
  function automatic void err_bags(int unsigned bags, int unsigned max_length, int unsigned limit,
                                   logic [31:0] avoid[$], ref int unsigned lengths[$], ref logic [31:0] indices[$],
                                   input int unsigned min_length = 1, input int unsigned step = 1);
    lengths.delete();
    indices.delete();
    for (int b = 0; b < bags; b++) begin
      int unsigned length = $urandom_range(max_length, min_length);
      lengths.push_back(length);
      for (int i = 0; i < length; i++) begin
        logic [31:0] index;
        do index = step * $urandom_range(limit / step - 1, 0); while (err_listed(index, avoid));
        indices.push_back(index);
      end
    end
  endfunction

  function automatic bit err_listed(logic [31:0] index, logic [31:0] list[$]);
    foreach (list[i]) if (list[i] == index) return 1;
    return 0;
  endfunction

  function automatic cnmp_desc_expect err_find(int unsigned tenant, logic [15:0] tag);
    foreach (model.expected[tenant][i]) if (model.expected[tenant][i].desc.tag == tag) return model.expected[tenant][i];
    tb_fail($sformatf("tenant %0d: no expected descriptor with tag %04h", tenant, tag));
    return null;
  endfunction

  // First bag that needs a word of the 64-byte line at addr, in an array of 4-byte words at base
  // where bag b needs words from[b] to to[b] - 1.
  function automatic int err_first_bag(desc_t desc, longint unsigned base, longint unsigned addr, bit offsets);
    longint unsigned line = addr & ~64'h3F;
    for (int unsigned b = 0; b < desc.bags; b++) begin
      longint unsigned first_word, last_word;
      if (offsets) begin
        first_word = b;
        last_word = b + 1;
      end else begin
        first_word = model.mem.read32(desc.off_ptr + 4 * b);
        last_word = longint'(model.mem.read32(desc.off_ptr + 4 * (b + 1)));
        if (last_word == first_word) continue;
        last_word--;
      end
      if (((base + 4 * last_word) & ~64'h3F) >= line && ((base + 4 * first_word) & ~64'h3F) <= line) return b;
    end
    return ERR_NO_BAG;
  endfunction

  // REGISTER HELPERS
  task automatic err_rank_reg_read(int unsigned dest, logic [15:0] addr, output logic [31:0] value);
    reg_write(CNMP_RANK_REG_ADDR, 32'(addr));
    reg_write(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_DEST(dest) | CNMP_RANK_REG_CTRL_GO);
    reg_poll(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_BUSY, 32'h0, 4000, $sformatf("rank %0d register read %h", dest,
                                                                                 addr));
    reg_read(CNMP_RANK_REG_RDATA, value);
  endtask

  task automatic err_rank_counter(int unsigned dest, logic [15:0] addr, int unsigned low, int unsigned high,
                                  string what);
    logic [31:0] seen;
    err_rank_reg_read(dest, addr, seen);
    if (seen < low || seen > high)
      tb_fail($sformatf("rank %0d %s (%h): expected %0d to %0d, seen %0d", dest, what, addr, low, high, seen));
  endtask

  // Corrected beats and uncorrectable bursts a tenant's rows can show at one rank, from the model's
  // bags. Rows of an aborted bag may be discarded unread, so they count only toward the maximum.
  function automatic void err_ecc_range(int unsigned tenant, int unsigned dest, output int unsigned corr_min,
                                        output int unsigned corr_max, output int unsigned uncorr_min,
                                        output int unsigned uncorr_max);
    corr_min = 0;
    corr_max = 0;
    uncorr_min = 0;
    uncorr_max = 0;
    foreach (model.expected[tenant][i]) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      if (e.refused) continue;
      foreach (e.bags[b])
        foreach (e.bags[b].terms[j]) begin
          cnmp_term term = e.bags[b].terms[j];
          int unsigned bursts = model.ranks[dest].tables[e.desc.table_id].row_bursts;
          if (term.dest != dest || (term.poison && term.cause != CAUSE_ECC)) continue;
          for (int k = 0; k < bursts; k++) begin
            int unsigned addr = model.ranks[dest].burst_address(e.desc.table_id, term.local_row, k);
            if (!model.ranks[dest].ecc.exists(addr)) continue;
            corr_max += model.ranks[dest].ecc[addr].corrected_beats;
            uncorr_max += model.ranks[dest].ecc[addr].uncorrectable;
            if (!e.bags[b].aborted && !e.axi_read_error) begin
              corr_min += model.ranks[dest].ecc[addr].corrected_beats;
              uncorr_min += model.ranks[dest].ecc[addr].uncorrectable;
            end
          end
        end
    end
  endfunction

  // ERR_COUNT, ERR_CAUSES and the error interrupt bit of one tenant. A count below zero asks only
  // for at least one entry, and last_cause and last_bag are checked when given.
  task automatic err_expect_log(int unsigned tenant, int count, logic [15:0] causes, int last_cause = -1,
                                int last_bag = ERR_NO_BAG);
    logic [15:0] base = 16'(16'h1000 + 16'h100 * tenant);
    logic [31:0] seen;
    reg_read(base + 16'h60, seen);
    if (count >= 0 && seen != count)
      tb_fail($sformatf("tenant %0d ERR_COUNT: expected %0d, seen %0d", tenant, count, seen));
    if (count < 0 && seen == 0) tb_fail($sformatf("tenant %0d ERR_COUNT: expected an entry, seen 0", tenant));
    reg_read(base + 16'h68, seen);
    if (seen !== 32'(causes))
      tb_fail($sformatf("tenant %0d ERR_CAUSES: expected %04h, seen %08h", tenant, causes, seen));
    if (last_cause >= 0) begin
      reg_read(base + 16'h64, seen);
      if (seen[3:0] != last_cause)
        tb_fail($sformatf("tenant %0d ERR_LAST cause: expected %0d, seen %0d", tenant, last_cause, seen[3:0]));
      if (last_bag != ERR_NO_BAG && seen[31:16] != 16'(last_bag))
        tb_fail($sformatf("tenant %0d ERR_LAST bag: expected %0d, seen %0d", tenant, last_bag, seen[31:16]));
    end
    reg_read(CNMP_IRQ_STATUS, seen);
    if (seen[16+tenant] !== (causes != 0))
      tb_fail($sformatf("tenant %0d IRQ_STATUS error bit %0d with ERR_CAUSES %04h", tenant, seen[16+tenant],
                        causes));
  endtask

  // Reads a register of every rank through the host, so a fresh status comes back, and checks
  // that every slot is free, every FIFO empty and every credit returned.
  task automatic err_check_ranks(string when);
    phase = $sformatf("rank state %s", when);
    foreach (populated[i]) begin
      int unsigned d = populated[i];
      longint unsigned polls_before = err_status_count[d];
      logic [31:0] value;
      status_t st;
      err_rank_reg_read(d, 16'h0000, value);
      repeat (16) @(posedge clk);
      if (err_status_count[d] == polls_before) begin
        tb_fail($sformatf("rank %0d: no status read for the register read %s", d, when));
        continue;
      end
      st = err_last_status[d];
      if (st.slot_free !== '1 || st.slot_complete !== '0)
        tb_fail($sformatf("rank %0d %s: slot_free %08h slot_complete %08h, expected every slot free", d, when,
                          st.slot_free, st.slot_complete));
      if (st.tenant_idle !== '1 || st.fifo_empty !== '1)
        tb_fail($sformatf("rank %0d %s: tenant_idle %04h fifo_empty %04h, expected all", d, when, st.tenant_idle,
                          st.fifo_empty));
      for (int t = 0; t < NUM_TENANTS; t++)
        if (st.credits[t] !== CREDIT_W'(err_instr_sent[d][t]))
          tb_fail($sformatf("rank %0d %s: credits[%0d] %0d after %0d instruction packets", d, when, t,
                            st.credits[t], err_instr_sent[d][t]));
    end
  endtask

  task automatic err_expect_quiet(int unsigned tenants[$]);
    phase = "idle";
    expect_idle(8000);
    foreach (tenants[i])
      reg_poll(16'(16'h1004 + 16'h100 * tenants[i]), 32'h2, 32'h2, 4000, $sformatf("TSTATUS idle of tenant %0d",
                                                                                  tenants[i]));
  endtask

  // COMPLETION CHECKS
  // Like finish_tenant, with the freedoms of AXI errors, lost completion entries and timeouts.
  task automatic err_finish_tenant(int unsigned tenant, int unsigned limit);
    longint unsigned start = cycle;
    int unsigned bags_written = 0;
    int unsigned bags_aborted = 0;
    foreach (model.expected[tenant][i]) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      if (err_cpl_lost.exists(e.desc.tag)) continue;
      phase = $sformatf("wait for completion of tenant %0d desc %0d tag %04h", tenant, e.desc_index, e.desc.tag);
      while (model.mem.read_line(e.cpl_addr)[CPL_W-1] !== e.cpl_phase && cycle - start < limit)
        repeat (16) @(posedge clk);
      if (model.mem.read_line(e.cpl_addr)[CPL_W-1] !== e.cpl_phase) begin
        tb_fail($sformatf("tenant %0d desc %0d tag %04h: no completion entry after %0d cycles", tenant,
                          e.desc_index, e.desc.tag, limit));
        return;
      end
    end
    repeat (64) @(posedge clk);

    phase = $sformatf("checks of tenant %0d", tenant);
    foreach (model.expected[tenant][i]) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      cpl_t seen = cpl_t'(model.mem.read_line(e.cpl_addr));
      string msg;

      // A bag left unwritten under a timeout-free descriptor is taken as timed out
      if (err_timeout_free.exists(e.desc.tag))
        foreach (e.bags[b])
          if (!e.bags[b].aborted && model.mem.read32(e.desc.out_ptr + 4 * longint'(b) * e.desc.dim) === FILL)
            model.note_bag_abort(e, b, CAUSE_TIMEOUT);

      msg = model.check_outputs(e, model.mem, FILL);
      if (msg != "") tb_fail($sformatf("tenant %0d desc %0d tag %04h vectors:\n%s", tenant, e.desc_index,
                                       e.desc.tag, msg));
      if (e.axi_read_error) err_check_axi_outputs(e, seen);
      else check_accuracy(e);

      if (err_cpl_lost.exists(e.desc.tag)) begin
        // The entry may be missing or, if the design retries, correct
        if (seen.phase === e.cpl_phase) begin
          msg = model.check_completion(e, seen);
          if (msg != "") tb_fail({"retried ", msg});
        end
        bags_written += e.completion().bags_written;
        bags_aborted += e.completion().bags_aborted;
        continue;
      end
      msg = model.check_completion(e, seen);
      if (msg != "") tb_fail(msg);
      if (e.axi_read_error) begin
        bags_written += seen.bags_written;
        bags_aborted += seen.bags_aborted;
      end else begin
        bags_written += e.completion().bags_written;
        bags_aborted += e.completion().bags_aborted;
      end
    end

    reg_expect(CNMP_SQ_HEAD(tenant), model.tenants[tenant].sq_head, "SQ_HEAD");
    reg_expect(CNMP_SQ_TAIL(tenant), model.tenants[tenant].sq_tail, "SQ_TAIL");
    reg_expect(CNMP_CQ_TAIL(tenant), model.tenants[tenant].cq_tail, "CQ_TAIL");
    reg_expect(CNMP_BAGS_DONE(tenant), bags_written, "BAGS_DONE");
    reg_expect(CNMP_BAGS_ABORTED(tenant), bags_aborted, "BAGS_ABORTED");
    $display("tenant %0d: %0d descriptors, %0d bags written, %0d aborted, cycle %0d", tenant,
             model.expected[tenant].size(), bags_written, bags_aborted, cycle);
  endtask

  // After an AXI read error, the bag that needs the errored line and every later bag must stay
  // unwritten, and the entry must count exactly the vectors that were written.
  function automatic void err_check_axi_outputs(cnmp_desc_expect e, cpl_t seen);
    int first = err_axi_first_bag.exists(e.desc.tag) ? err_axi_first_bag[e.desc.tag] : 0;
    int unsigned written = 0;
    foreach (e.bags[b]) begin
      bit unwritten = model.mem.read32(e.desc.out_ptr + 4 * longint'(b) * e.desc.dim) === FILL;
      if (!unwritten) written++;
      if (!unwritten && (e.desc_unread || (first != ERR_NO_BAG && b >= first)))
        tb_fail($sformatf("tenant %0d tag %04h: bag %0d written after the AXI read error at bag %0d", e.tenant,
                          e.desc.tag, b, first));
    end
    if (seen.bags_written !== written)
      tb_fail($sformatf("tenant %0d tag %04h: bags_written %0d with %0d vectors written", e.tenant, e.desc.tag,
                        seen.bags_written, written));
  endfunction

  // One short descriptor per tenant on its table, rung and checked, to show progress after the errors.
  task automatic err_fresh_round(int unsigned tenants[$], logic [15:0] tag_base);
    foreach (tenants[i]) begin
      int unsigned t = tenants[i];
      int unsigned lengths[$];
      logic [31:0] indices[$];
      err_bags(4, 6, err_limit[t], err_avoid[t], lengths, indices);
      queue_desc(t, build_desc(err_fmt[t] == FMT_INT4 ? OP_MEAN : OP_WSUM, err_fmt[t], 0, err_table[t], err_dim[t],
                               16'(tag_base + t), lengths, indices));
      ring(t);
    end
    foreach (tenants[i]) err_finish_tenant(tenants[i], 200000);
    err_expect_quiet(tenants);
  endtask

  // Waits for every expected completion entry of a tenant, without the checks.
  task automatic err_wait_completions(int unsigned tenant, int unsigned limit);
    longint unsigned start = cycle;
    foreach (model.expected[tenant][i]) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      if (err_cpl_lost.exists(e.desc.tag)) continue;
      while (model.mem.read_line(e.cpl_addr)[CPL_W-1] !== e.cpl_phase && cycle - start < limit)
        repeat (16) @(posedge clk);
      if (model.mem.read_line(e.cpl_addr)[CPL_W-1] !== e.cpl_phase) begin
        tb_fail($sformatf("tenant %0d desc %0d tag %04h: no completion entry after %0d cycles", tenant,
                          e.desc_index, e.desc.tag, limit));
        return;
      end
    end
  endtask

  // One descriptor of one-index bags for each tenant, every index even so that it lands on rank 0
  // of a table over both ranks, rung together and waited for.
  task automatic err_flood(int unsigned tenants[$], int unsigned bags[$], ref logic [15:0] tag);
    logic [31:0] none[$];
    foreach (tenants[i]) begin
      int unsigned t = tenants[i];
      int unsigned lengths[$];
      logic [31:0] indices[$];
      err_bags(bags[i], 1, err_limit[t], none, lengths, indices, 1, 2);
      queue_desc(t, build_desc(tag[0] ? OP_SUM : OP_WSUM, err_fmt[t], 0, err_table[t], err_dim[t], tag, lengths,
                               indices));
      tag++;
      ring(t);
    end
    foreach (tenants[i]) err_wait_completions(tenants[i], 400000);
  endtask

  // Opens the held rank again once its bag's merge slot has been reused, and checks that nothing
  // of the held part comes back and that the merge tag check dropped nothing meanwhile.
  task automatic err_release_held(logic [31:0] stale_before);
    logic [31:0] stale;
    phase = "held rank opened";
    if (rank_bursts[err_watch_dest] != err_watch_bursts)
      tb_fail($sformatf("rank %0d read %0d bursts while its window was held closed", err_watch_dest,
                        rank_bursts[err_watch_dest] - err_watch_bursts));
    if (err_abort_slot_count[err_watch_dest][err_watch_hdr.rank_slot] == 0)
      tb_fail($sformatf("no abort slot reached rank %0d slot %0d of the aborted part", err_watch_dest,
                        err_watch_hdr.rank_slot));
    err_hold_window(err_watch_dest, 0);
    repeat (4000) @(posedge clk);
    reg_read(CNMP_STALE_DROPS, stale);
    tb_measure_int("sys_err_held_part_chunks", err_watch_chunks);
    tb_measure_int("sys_err_stale_drops_after_hold", stale - stale_before);
    if (err_watch_chunks != 0)
      tb_fail($sformatf("%0d chunks of the aborted part came back from rank %0d", err_watch_chunks, err_watch_dest));
    if (stale != stale_before)
      tb_fail($sformatf("STALE_DROPS moved from %0d to %0d with no chunk of an aborted bag in flight", stale_before,
                        stale));
    err_watch = 0;
  endtask

  task automatic err_report();
    logic [31:0] stale;
    reg_read(CNMP_STALE_DROPS, stale);
    tb_measure_int("sys_err_stale_drops", stale);
    tb_measure_int("sys_err_abort_slot_packets", err_abort_slots);
    tb_measure_int("sys_err_late_chunks_after_reuse", err_late_chunks);
    tb_measure_int("sys_err_merge_slot_reuse_same_tenant", err_reuse_same);
    tb_measure_int("sys_err_merge_slot_reuse_other_tenant", err_reuse_other);
    tb_measure_int("sys_err_generation_wraps", err_gen_wraps);
  endtask

  // TESTS
  // Sixteen tenants at once. Tenant 3 reads past its table, tenant 7 hits an uncorrectable row and
  // tenant 11 has a bag whose rank 1 part is held behind a closed window past TIMEOUT. Each loses
  // only its own bag, every other vector stays exact, and every tenant runs again afterwards.
  task automatic test_sys_err_isolation();
    localparam int BOUNDS_TENANT = 3;
    localparam int ECC_TENANT = 7;
    localparam int TIMEOUT_TENANT = 11;
    localparam int BAD_BAG = 2;
    localparam logic [31:0] ECC_INDEX = 10;  // rank 0, local row 5
    localparam logic [31:0] BOUNDS_INDEX = 66;  // rank 0, local row 33 of 32
    int unsigned both[$] = '{0, 1};
    int unsigned everyone[$];
    int unsigned corr_min, corr_max, uncorr_min, uncorr_max;
    watchdog_cycles = 400000;
    bring_up(12'h001, SECOND_RANK);
    reg_write(CNMP_TIMEOUT, 5000);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      everyone.push_back(t);
      setup_tenant(t, 1 + t % 15, 2, 8, 16, 32);
    end
    for (int t = 0; t < NUM_TENANTS; t++) err_add_table(t, t, FORMATS[t%5], 32, both, 64);
    err_flip(0, ECC_TENANT, ECC_INDEX / 2, 0, 5, 2, 4);
    err_avoid[ECC_TENANT].push_back(ECC_INDEX);

    // Rank 1 is held closed, so every bag but the timeout bag stays on rank 0 (even indices)
    phase = "hold rank 1";
    err_hold_window(1, 1);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      int unsigned bad_start;
      err_bags(6, 8, 64, err_avoid[t], lengths, indices, 2, 2);
      bad_start = lengths[0] + lengths[1];
      if (t == BOUNDS_TENANT) indices[bad_start+1] = BOUNDS_INDEX;
      if (t == ECC_TENANT) indices[bad_start] = ECC_INDEX;
      if (t == TIMEOUT_TENANT) indices[bad_start+1] = 2 * $urandom_range(31, 0) + 1;
      queue_desc(t, build_desc(t % 3 == 2 ? OP_MEAN : OP_WSUM, FORMATS[t%5], 0, t, 32, 16'(16'h6000 + t), lengths,
                               indices));
    end
    for (int t = 0; t < NUM_TENANTS; t++) ring(t);
    model.note_bag_abort(err_find(TIMEOUT_TENANT, 16'h6000 + TIMEOUT_TENANT), BAD_BAG, CAUSE_TIMEOUT);
    foreach (model.expected[BOUNDS_TENANT][i])
      if (!model.expected[BOUNDS_TENANT][i].bags[BAD_BAG].aborted) tb_fail("model: the bounds bag does not abort");
    foreach (model.expected[ECC_TENANT][i])
      if (!model.expected[ECC_TENANT][i].bags[BAD_BAG].aborted) tb_fail("model: the ECC bag does not abort");

    // The window opens again only after the timeout has aborted the bag
    phase = "wait for the timeout";
    begin
      cnmp_desc_expect e = err_find(TIMEOUT_TENANT, 16'h6000 + TIMEOUT_TENANT);
      longint unsigned start = cycle;
      while (model.mem.read_line(e.cpl_addr)[CPL_W-1] !== e.cpl_phase && cycle - start < 60000)
        repeat (16) @(posedge clk);
    end
    err_hold_window(1, 0);
    foreach (everyone[i]) err_finish_tenant(everyone[i], 100000);
    err_expect_quiet(everyone);

    phase = "error logs";
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [15:0] causes = '0;
      if (t == BOUNDS_TENANT) causes[CAUSE_BOUNDS] = 1'b1;
      if (t == ECC_TENANT) causes[CAUSE_ECC] = 1'b1;
      if (t == TIMEOUT_TENANT) causes[CAUSE_TIMEOUT] = 1'b1;
      err_expect_log(t, causes != 0, causes, causes != 0 ? int'($clog2(causes)) : -1,
                     causes != 0 ? BAD_BAG : ERR_NO_BAG);
    end

    phase = "rank counters";
    for (int t = 0; t < NUM_TENANTS; t++) begin
      err_ecc_range(t, 0, corr_min, corr_max, uncorr_min, uncorr_max);
      if (t == ECC_TENANT && uncorr_min == 0) uncorr_min = 1;  // the poisoned row was read to be found
      err_rank_counter(0, 16'(16'h0204 + 16 * t), uncorr_min, uncorr_max, $sformatf("ERR_ECC_UNCORR[%0d]", t));
      err_rank_counter(0, 16'(16'h0208 + 16 * t), t == BOUNDS_TENANT, t == BOUNDS_TENANT,
                       $sformatf("ERR_BOUNDS[%0d]", t));
    end
    foreach (populated[i])
      foreach (everyone[t]) err_rank_counter(populated[i], 16'(16'h020C + 16 * t), 0, 0,
                                             $sformatf("ERR_PROTOCOL[%0d]", t));
    err_check_ranks("after the errors");

    phase = "fresh round";
    err_fresh_round(everyone, 16'h6100);
    err_check_ranks("after the fresh round");
    err_report();
  endtask

  // Single-bit errors in every beat position, in data and check bits, on both ranks and in an INT8
  // parameter burst. Every vector is exact and each rank counts the corrected beats of the tenant
  // whose row they hit.
  task automatic test_sys_err_ecc_single();
    int unsigned both[$] = '{0, 1};
    int unsigned tenants[$] = '{0, 1};
    logic [15:0] tag = 16'h6200;
    watchdog_cycles = 300000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0, 2);
    setup_tenant(1, 3);
    err_add_table(0, 50, FMT_FP32, 64, both, 64);
    err_add_table(1, 51, FMT_INT8, 64, both, 64);

    // Row r at rank r % 2 gets a flip in beat r, burst r % 4, at a bit that walks data and check bits
    for (int beat = 0; beat < 16; beat++) err_flip(beat % 2, 50, beat, beat % 4, beat, 1, (7 * beat) % 39);
    for (int beat = 0; beat < 4; beat++) err_flip(beat % 2, 51, 2 + beat, 1, beat, 1, 32 + beat);
    err_flip(0, 51, 9, 0, 15, 1, 38);

    for (int round = 0; round < 2; round++)
      foreach (tenants[i]) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        logic [31:0] none[$];
        err_bags(8, 12, 64, none, lengths, indices);
        queue_desc(i, build_desc(round == 0 ? OP_WSUM : OP_SUM, err_fmt[i], round[0], err_table[i], 64, tag++, lengths,
                                 indices));
      end
    foreach (tenants[i]) ring(i);
    foreach (tenants[i]) err_finish_tenant(i, 250000);
    err_expect_quiet(tenants);

    phase = "corrected counts";
    foreach (tenants[t])
      foreach (populated[i]) begin
        int unsigned corr_min, corr_max, uncorr_min, uncorr_max;
        err_ecc_range(t, populated[i], corr_min, corr_max, uncorr_min, uncorr_max);
        if (corr_min == 0) tb_fail($sformatf("tenant %0d rank %0d: no corrected beat read", t, populated[i]));
        err_rank_counter(populated[i], 16'(16'h0200 + 16 * t), corr_min, corr_max, $sformatf("ERR_ECC_CORR[%0d]", t));
        err_rank_counter(populated[i], 16'(16'h0204 + 16 * t), 0, 0, $sformatf("ERR_ECC_UNCORR[%0d]", t));
        tb_measure_int($sformatf("sys_err_corrected_beats_t%0d_rank%0d", t, populated[i]), corr_min);
      end
    foreach (tenants[t]) err_expect_log(t, 0, '0);
    err_check_ranks("after corrected errors");
    err_fresh_round(tenants, 16'h6280);
  endtask

  // AXI read errors on a descriptor, an index, an offset and a weight line, and on an index line in
  // the middle of a 3,000-index bag, under random backpressure on every AXI channel.
  task automatic test_sys_err_axi_read();
    localparam int CLEAN_TENANT = 5;
    int unsigned both[$] = '{0, 1};
    int unsigned tenants[$] = '{0, 1, 2, 3, 4, 5};
    logic [31:0] none[$];
    watchdog_cycles = 600000;
    err_backpressure();
    bring_up(12'h001, SECOND_RANK);
    foreach (tenants[t]) setup_tenant(t, 1 + t, 4, 8, 32, 16);
    foreach (tenants[t]) err_add_table(t, 20 + t, FORMATS[t%5], 32, both, 128);

    foreach (tenants[t]) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      desc_t desc;
      longint unsigned line = 0;
      int first = ERR_NO_BAG;
      logic [1:0] resp = t % 2 ? ERR_DECERR : ERR_SLVERR;
      logic [15:0] tag = 16'(16'h6300 + 16 * t);

      // A clean descriptor ahead of the errored one
      err_bags(5, 6, 128, none, lengths, indices);
      queue_desc(t, build_desc(OP_WSUM, err_fmt[t], 0, err_table[t], 32, tag, lengths, indices));

      if (t == 0) begin
        line = model.tenants[t].sq_base + 64 * (sq_tail[t] & ((1 << SQ_LOG2_USED) - 1));
        err_bags(6, 6, 128, none, lengths, indices);
        desc = build_desc(OP_WSUM, err_fmt[t], 0, err_table[t], 32, tag + 1, lengths, indices);
      end else if (t == 1) begin
        err_bags(8, 8, 128, none, lengths, indices, 2);
        desc = build_desc(OP_SUM, err_fmt[t], 0, err_table[t], 32, tag + 1, lengths, indices);
        line = desc.idx_ptr + 4 * (lengths[0] + lengths[1] + lengths[2] + lengths[3] + 1);
        first = err_first_bag(desc, desc.idx_ptr, line, 0);
      end else if (t == 2) begin
        err_bags(40, 3, 128, none, lengths, indices, 0);
        desc = build_desc(OP_SUM, err_fmt[t], 0, err_table[t], 32, tag + 1, lengths, indices);
        line = desc.off_ptr + 64;
        first = err_first_bag(desc, desc.off_ptr, line, 1);
      end else if (t == 3) begin
        err_bags(8, 8, 128, none, lengths, indices, 2);
        desc = build_desc(OP_WSUM, err_fmt[t], 0, err_table[t], 32, tag + 1, lengths, indices);
        line = desc.wgt_ptr + 4 * (lengths[0] + lengths[1] + lengths[2] + 1);
        first = err_first_bag(desc, desc.wgt_ptr, line, 0);
      end else if (t == 4) begin
        // Design review R8: the error lands while the long bag is split over both ranks
        err_bags(3, 4, 128, none, lengths, indices);
        lengths.insert(1, 3000);
        for (int i = 0; i < 3000; i++) indices.insert(lengths[0], $urandom_range(127, 0));
        desc = build_desc(OP_WSUM, err_fmt[t], 0, err_table[t], 32, tag + 1, lengths, indices);
        line = desc.idx_ptr + 4 * (lengths[0] + 1500);
        first = err_first_bag(desc, desc.idx_ptr, line, 0);
      end else begin
        err_bags(8, 8, 128, none, lengths, indices);
        desc = build_desc(OP_WSUM, err_fmt[t], 0, err_table[t], 32, tag + 1, lengths, indices);
      end
      if (t != CLEAN_TENANT) begin
        u_mem.inject_read_error(line, resp);
        err_axi_first_bag[tag+1] = first;
        $display("tenant %0d tag %04h: read error %0d on line %h, first bag that needs it %0d", t, tag + 1, resp,
                 line, first);
      end
      queue_desc(t, desc);

      // Clean descriptors behind it
      err_bags(5, 6, 128, none, lengths, indices);
      queue_desc(t, build_desc(OP_SUM, err_fmt[t], 0, err_table[t], 32, tag + 2, lengths, indices));
      err_bags(3, 6, 128, none, lengths, indices);
      queue_desc(t, build_desc(OP_MEAN, err_fmt[t], 0, err_table[t], 32, tag + 3, lengths, indices));
    end
    foreach (tenants[t]) ring(t);
    foreach (tenants[t])
      if (t != CLEAN_TENANT) begin
        cnmp_desc_expect e = err_find(t, 16'(16'h6300 + 16 * t + 1));
        if (t == 0) model.note_desc_read_error(e);
        else model.note_axi_read_error(e);
      end
    foreach (tenants[t]) err_finish_tenant(t, 500000);
    err_expect_quiet(tenants);
    if (u_mem.read_errors == 0) tb_fail("no AXI read error was answered");
    tb_measure_int("sys_err_axi_read_error_beats", u_mem.read_errors);

    phase = "error logs";
    foreach (tenants[t]) begin
      logic [15:0] causes = '0;
      if (t != CLEAN_TENANT) causes[CAUSE_AXI_RD] = 1'b1;
      err_expect_log(t, t != CLEAN_TENANT ? -1 : 0, causes, t != CLEAN_TENANT ? CAUSE_AXI_RD : -1);
    end
    err_check_ranks("after the read errors");
    u_mem.clear_errors();
    err_fresh_round(tenants, 16'h6380);
    err_check_ranks("after the fresh round");
    err_report();
  endtask

  // AXI write errors on one output line and on one completion entry.
  task automatic test_sys_err_axi_write();
    localparam int BAD_BAG = 3;
    int unsigned both[$] = '{0, 1};
    int unsigned tenants[$] = '{0, 1, 2};
    logic [31:0] none[$];
    desc_t desc;
    watchdog_cycles = 300000;
    err_backpressure();
    bring_up(12'h001, SECOND_RANK);
    foreach (tenants[t]) setup_tenant(t, 2 + t);
    foreach (tenants[t]) err_add_table(t, 30 + t, FORMATS[(2*t)%5], 16, both, 64);

    foreach (tenants[t])
      for (int d = 0; d < 3; d++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        logic [15:0] tag = 16'(16'h6400 + 16 * t + d);
        err_bags(8, 6, 64, none, lengths, indices);
        desc = build_desc(d == 1 ? OP_SUM : OP_WSUM, err_fmt[t], 0, err_table[t], 16, tag, lengths, indices);
        if (t == 0 && d == 0) u_mem.inject_write_error(desc.out_ptr + 4 * BAD_BAG * 16, ERR_SLVERR);
        if (t == 1 && d == 1) begin
          u_mem.inject_write_error(model.tenants[t].cq_base + 64 * d, ERR_DECERR);
          err_cpl_lost[tag] = 1;
        end
        queue_desc(t, desc);
      end
    foreach (tenants[t]) ring(t);
    model.note_bag_abort(err_find(0, 16'h6400), BAD_BAG, CAUSE_AXI_WR);
    foreach (tenants[t]) err_finish_tenant(t, 250000);
    err_expect_quiet(tenants);
    if (u_mem.write_errors < 2) tb_fail($sformatf("%0d AXI write errors answered, expected 2", u_mem.write_errors));

    phase = "error logs";
    err_expect_log(0, 1, 16'(1 << CAUSE_AXI_WR), CAUSE_AXI_WR, BAD_BAG);
    err_expect_log(1, -1, 16'(1 << CAUSE_AXI_WR), CAUSE_AXI_WR);
    err_expect_log(2, 0, '0);
    err_check_ranks("after the write errors");
    u_mem.clear_errors();
    err_fresh_round(tenants, 16'h6480);
  endtask

  // Tenants 0 and 1 at a merge quota of 1 and tenants 2 and 3 at 16, the last two with tables on
  // rank 0 only, so that one-index bags go round the merge slots quickly.
  task automatic err_slot_tenants();
    int unsigned both[$] = '{0, 1};
    int unsigned rank0[$] = '{0};
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < 4; t++) setup_tenant(t, t < 2 ? 1 : 2, t < 2 ? 4 : 8, 8, t < 2 ? 1 : 16, 32);
    err_add_table(0, 36, FMT_FP16, 16, both, 64);
    err_add_table(1, 37, FMT_BF16, 16, both, 64);
    err_add_table(2, 38, FMT_FP32, 16, rank0, 64);
    err_add_table(3, 39, FMT_INT8, 16, rank0, 64);
  endtask

  // Tenant 0 rings bags 0 to 2 with rank 1 held closed. Bag 1 has one index on rank 1 and one on
  // rank 0, which is out of range when bounds is set, and the other bags stay on rank 0.
  task automatic err_held_bag(bit bounds, logic [15:0] tag);
    int unsigned lengths[$] = '{2, 2, 3};
    logic [31:0] indices[$];
    logic [31:0] none[$];
    int unsigned unused[$];
    phase = "bag held at rank 1";
    err_hold_window(1, 1);
    err_bags(3, 1, 64, none, unused, indices, 1, 2);
    indices.insert(0, 2 * $urandom_range(31, 0));
    indices.insert(2, bounds ? 64 + 2 * $urandom_range(15, 0) : 2 * $urandom_range(31, 0));
    indices.insert(3, 2 * $urandom_range(31, 0) + 1);
    indices.push_back(2 * $urandom_range(31, 0));
    queue_desc(0, build_desc(OP_WSUM, FMT_FP16, 0, 36, 16, tag, lengths, indices));
    ring(0);
    if (bounds && !model.expected[0][0].bags[1].aborted) tb_fail("model: the bounds bag does not abort");
    if (!bounds) model.note_bag_abort(model.expected[0][0], 1, CAUSE_TIMEOUT);
    err_wait_completions(0, 100000);
    if (err_first_count[1] != 1)
      tb_fail($sformatf("%0d bags opened at rank 1, expected only the held one", err_first_count[1]));
    err_watch_arm(1);
  endtask

  // Design review R9 with a timeout. Bag 1 of tenant 0 times out while its rank 1 part waits behind
  // a window held closed. With rank 1 still held, one-index bags of four tenants run on rank 0
  // until the bag's merge slot has gone to another tenant and back to tenant 0. Then rank 1 opens,
  // and no chunk of the old part may come back.
  task automatic test_sys_err_stale_reuse();
    int unsigned tenants[$] = '{0, 1, 2, 3};
    int unsigned mixed[$] = '{8, 8, 96, 96};
    int unsigned only0[$] = '{0};
    int unsigned serial[$] = '{64};
    logic [15:0] tag = 16'h6500;
    logic [31:0] stale_before;
    int unsigned rounds = 0;
    watchdog_cycles = 100000;
    err_slot_tenants();
    reg_write(CNMP_TIMEOUT, 3000);
    err_held_bag(0, tag);
    tag++;
    if (err_abort_slot_count[1][err_watch_hdr.rank_slot] == 0)
      tb_fail("no abort slot reached rank 1 for the timed-out part");
    reg_read(CNMP_STALE_DROPS, stale_before);

    phase = "merge slot to another tenant";
    while (err_watch_other == 0 && rounds < 4) begin
      err_flood(tenants, mixed, tag);
      rounds++;
    end
    phase = "merge slot back to tenant 0";
    while (err_watch_same == 0 && rounds < 10) begin
      err_flood(only0, serial, tag);
      rounds++;
    end
    tb_measure_int("sys_err_flood_rounds", rounds);
    tb_measure_int("sys_err_held_slot_uses", err_watch_uses);
    if (err_watch_other == 0 || err_watch_same == 0)
      tb_fail($sformatf("merge slot %0d given again %0d times to tenant 0 and %0d to others, expected both",
                        err_watch_hdr.merge_slot, err_watch_same, err_watch_other));
    err_release_held(stale_before);

    foreach (tenants[t]) err_finish_tenant(t, 400000);
    err_expect_quiet(tenants);
    phase = "error logs";
    err_expect_log(0, 1, 16'(1 << CAUSE_TIMEOUT), CAUSE_TIMEOUT, 1);
    for (int t = 1; t < 4; t++) err_expect_log(t, 0, '0);
    reg_write(CNMP_TIMEOUT, 0);
    err_check_ranks("after the reuse");
    err_fresh_round(tenants, tag);
    err_report();
  endtask

  // Design review R9. At a merge quota of 1, bag 1 of tenant 0 reads past its table on rank 0
  // while its rank 1 part waits behind a window held closed. With rank 1 still held, one-index bags
  // run on rank 0 until the bag's merge slot has been given out 16 more times, the last time to
  // tenant 0 again, so tenant, slot and generation all match the old part. Then rank 1 opens, no
  // chunk of the old part may come back, and every vector is exact.
  task automatic test_sys_err_gen_wrap();
    int unsigned tenants[$] = '{0, 1, 2, 3};
    int unsigned mixed[$] = '{12, 12, 96, 96};
    int unsigned only0[$] = '{0};
    int unsigned serial[$] = '{64};
    logic [15:0] tag = 16'h6600;
    logic [31:0] stale_before;
    int unsigned rounds = 0;
    watchdog_cycles = 180000;
    err_slot_tenants();
    err_held_bag(1, tag);
    tag++;
    reg_read(CNMP_STALE_DROPS, stale_before);

    // Each round hands out fewer than 256 slots, so the slot comes round at most once per round
    phase = "fifteen rounds of the merge slots";
    while (err_watch_uses < 15 && err_watch_same_gen == 0 && rounds < 26) begin
      err_flood(tenants, mixed, tag);
      rounds++;
    end
    phase = "merge slot back to tenant 0";
    while (err_watch_same_gen == 0 && rounds < 34) begin
      err_flood(only0, serial, tag);
      rounds++;
    end
    tb_measure_int("sys_err_flood_rounds", rounds);
    tb_measure_int("sys_err_held_slot_uses", err_watch_uses);
    tb_measure_int("sys_err_held_slot_same_tag", err_watch_same_tag);
    if (err_watch_same_tag == 0 || err_watch_other == 0)
      tb_fail($sformatf("merge slot %0d: %0d uses, %0d by other tenants, %0d back at tenant 0 with generation %0d",
                        err_watch_hdr.merge_slot, err_watch_uses, err_watch_other, err_watch_same_tag,
                        err_watch_hdr.gen));
    err_release_held(stale_before);

    foreach (tenants[t]) err_finish_tenant(t, 400000);
    err_expect_quiet(tenants);
    phase = "error logs";
    err_expect_log(0, 1, 16'(1 << CAUSE_BOUNDS), CAUSE_BOUNDS, 1);
    for (int t = 1; t < 4; t++) err_expect_log(t, 0, '0);
    err_check_ranks("after the generation wrap");
    err_fresh_round(tenants, tag);
    err_report();
  endtask

  // Second review S1. Term 0 of a 2,000-index deterministic bag is uncorrectable, so it comes back
  // poisoned while the bag is still being split. Only that bag aborts, and tenant 1, whose default
  // bags run at the same time, stays exact.
  task automatic test_sys_err_poison_splitting();
    localparam logic [31:0] POISON_INDEX = 2;  // rank 0, local row 1
    int unsigned both[$] = '{0, 1};
    int unsigned tenants[$] = '{0, 1};
    int unsigned lengths[$];
    logic [31:0] indices[$];
    int unsigned corr_min, corr_max, uncorr_min, uncorr_max;
    watchdog_cycles = 500000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0, 1, 4, 8, 2, 16);
    setup_tenant(1, 4, 4, 8, 4, 16);
    err_add_table(0, 38, FMT_FP32, 16, both, 256);
    err_add_table(1, 39, FMT_BF16, 32, both, 128);
    err_flip(0, 38, POISON_INDEX / 2, 0, 9, 2, 11);
    err_avoid[0].push_back(POISON_INDEX);

    err_bags(3, 6, 256, err_avoid[0], lengths, indices);
    lengths.insert(0, 2000);
    for (int i = 0; i < 2000; i++) begin
      logic [31:0] index;
      do index = $urandom_range(255, 0); while (index == POISON_INDEX);
      indices.insert(i, i == 0 ? POISON_INDEX : index);
    end
    queue_desc(0, build_desc(OP_SUM, FMT_FP32, 1, 38, 16, 16'h6700, lengths, indices));
    err_bags(6, 8, 256, err_avoid[0], lengths, indices);
    queue_desc(0, build_desc(OP_WSUM, FMT_FP32, 1, 38, 16, 16'h6701, lengths, indices));
    for (int d = 0; d < 3; d++) begin
      err_bags(12, 8, 128, err_avoid[1], lengths, indices);
      queue_desc(1, build_desc(OP_WSUM, FMT_BF16, 0, 39, 32, 16'(16'h6710 + d), lengths, indices));
    end
    ring(0);
    ring(1);
    if (!model.expected[0][0].bags[0].aborted) tb_fail("model: the poisoned bag does not abort");
    foreach (tenants[t]) err_finish_tenant(t, 400000);
    err_expect_quiet(tenants);

    phase = "error logs";
    err_expect_log(0, 1, 16'(1 << CAUSE_ECC), CAUSE_ECC, 0);
    err_expect_log(1, 0, '0);
    err_ecc_range(0, 0, corr_min, corr_max, uncorr_min, uncorr_max);
    err_rank_counter(0, 16'h0204, 1, 1, "ERR_ECC_UNCORR[0]");
    err_check_ranks("after the poisoned term");
    err_fresh_round(tenants, 16'h6780);
    err_report();
  endtask

  // Design review R2 at system level. Every row of tenant 0 has its two bursts on different
  // subchannels, because col_bits is 1 and the table starts at an odd burst, while tenant 1 keeps
  // subchannel 1 of rank 0 backlogged with misses on one bank. One-row bags must stay exact.
  task automatic test_sys_err_r2();
    int unsigned rank0[$] = '{0};
    int unsigned tenants[$] = '{0, 1};
    logic [31:0] none[$];
    logic [31:0] flood_rows[$];
    watchdog_cycles = 500000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0, 1, 8, 8, 32, 16);
    setup_tenant(1, 4, 8, 8, 32, 16);

    // The address map changes only with the windows closed
    phase = "col_bits 1";
    err_hold_window(0, 1);
    err_hold_window(1, 1);
    foreach (populated[i]) rank_reg_write(populated[i], 16'h0010, 1);
    err_hold_window(0, 0);
    err_hold_window(1, 0);

    table_bases[0] = 1;
    err_add_table(0, 44, FMT_FP32, 32, rank0, 64);
    table_bases[0] = 256;
    err_add_table(1, 45, FMT_BF16, 32, rank0, 2048);

    // Subchannel 1, bank group 0, bank 0 of rank 0, one row per 128 bursts
    for (int j = 0; j < 16; j++) begin
      flood_rows.push_back(128 * j + 2);
      flood_rows.push_back(128 * j + 3);
    end
    for (int d = 0; d < 2; d++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      for (int b = 0; b < 12; b++) begin
        lengths.push_back(16);
        for (int i = 0; i < 16; i++) indices.push_back(flood_rows[$urandom_range(flood_rows.size() - 1, 0)]);
      end
      queue_desc(1, build_desc(OP_SUM, FMT_BF16, 0, 45, 32, 16'(16'h6810 + d), lengths, indices));
    end
    for (int d = 0; d < 4; d++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      err_bags(24, 1, 64, none, lengths, indices);
      queue_desc(0, build_desc(d % 2 ? OP_WSUM : OP_SUM, FMT_FP32, d >= 2, 44, 32, 16'(16'h6800 + d), lengths,
                               indices));
    end
    ring(1);
    repeat (200) @(posedge clk);
    ring(0);
    foreach (tenants[t]) err_finish_tenant(t, 400000);
    err_expect_quiet(tenants);
    err_check_ranks("after the split rows");
    err_avoid[1] = '{};
    err_fresh_round(tenants, 16'h6880);
  endtask

  // FLAGGED SLOT MONITOR
  // Every rank slot whose chunk comes back flagged needs abort slot, and no first packet may
  // open it again before a status issued after that abort slot shows it free.
  typedef enum int {
    FLAG_CLEAR,
    FLAG_SEEN,  // flagged chunk seen, no abort slot yet
    FLAG_ABORTED  // abort slot sent, no later status has shown the slot free
  } flag_state_e;

  bit flag_check;
  flag_state_e flag_state[NUM_DEST][RANK_SLOTS];
  logic [TENANT_W-1:0] flag_tenant[NUM_DEST][RANK_SLOTS];
  longint unsigned flag_abort_seq[NUM_DEST][RANK_SLOTS];
  longint unsigned flag_requests[NUM_DEST];
  longint unsigned flag_reads[NUM_DEST][$];  // request number of every read in flight
  int unsigned flag_slots;  // slots seen flagged
  int unsigned flag_aborts;  // abort slot packets of flagged slots
  int unsigned flag_frees;  // flagged slots shown free after their abort slot
  int unsigned flag_reopened;  // flagged slots opened again after that status

  // Variables of a static block, so they are assigned rather than initialized.
  always @(posedge clk) begin
    chan_req_t req;
    chan_rsp_t rsp;
    status_t st;
    int unsigned d;
    int unsigned s;
    longint unsigned seq;
    if (flag_check)
      for (int c = 0; c < CHANNELS; c++) begin
        if (host_ctl_req_valid[c] && ctl_host_req_ready[c]) begin
          req = host_ctl_req[c];
          d = 2 * c + int'(req.rank);
          s = req.hdr.rank_slot;
          flag_requests[d]++;
          if (!req.write) flag_reads[d].push_back(flag_requests[d]);
          else if (req.hdr.pkt_type == PKT_ABORT_SLOT && flag_state[d][s] == FLAG_SEEN &&
                   req.hdr.tenant == flag_tenant[d][s]) begin
            flag_state[d][s] = FLAG_ABORTED;
            flag_abort_seq[d][s] = flag_requests[d];
            flag_aborts++;
          end else if (req.hdr.pkt_type == PKT_INSTR && req.hdr.first) begin
            if (flag_state[d][s] == FLAG_SEEN)
              tb_fail($sformatf("rank %0d slot %0d: opened by tenant %0d after a flagged chunk with no abort slot",
                                d, s, req.hdr.tenant));
            else if (flag_state[d][s] == FLAG_ABORTED)
              tb_fail($sformatf("rank %0d slot %0d: opened by tenant %0d before a status after its abort slot showed it free",
                                d, s, req.hdr.tenant));
            else if (flag_slots != 0) flag_reopened++;
            flag_state[d][s] = FLAG_CLEAR;
          end
        end
        if (ctl_host_rsp_valid[c]) begin
          rsp = ctl_host_rsp[c];
          d = 2 * c + int'(rsp.rank);
          s = rsp.hdr.rank_slot;
          seq = flag_reads[d].size() != 0 ? flag_reads[d].pop_front() : 0;
          if (rsp.hdr.rsp_type == RSP_CHUNK && rsp.hdr.error && flag_state[d][s] == FLAG_CLEAR) begin
            flag_state[d][s] = FLAG_SEEN;
            flag_tenant[d][s] = rsp.hdr.tenant;
            flag_slots++;
            if (verbose) $display("%0d rank %0d slot %0d: flagged chunk %0d", cycle, d, s, rsp.hdr.chunk);
          end
          if (rsp.hdr.rsp_type == RSP_STATUS) begin
            st = status_t'(rsp.payload);
            for (int k = 0; k < RANK_SLOTS; k++)
              if (flag_state[d][k] == FLAG_ABORTED && st.slot_free[k] && seq > flag_abort_seq[d][k]) begin
                flag_state[d][k] = FLAG_CLEAR;
                flag_frees++;
              end
          end
        end
      end
  end

  // Bags of tenant 0 on a dim 64 table over both ranks, every third one with an index past the
  // table at rank 0, so that rank 0 returns all four chunks of its part flagged while rank 1
  // returns its part clean. Responses reach the host 0 to 12 cycles after the rank gives them,
  // and a rank quota of 2 makes the host reuse every slot soon. Tenant 1 runs beside it on its
  // own table.
  task automatic test_sys_err_flag_reuse();
    int unsigned both[$] = '{0, 1};
    int unsigned tag = 16'h6E00;
    watchdog_cycles = 300000;
    flag_check = 1;
    g_chan[0].u_ctl.rsp_delay_max = 12;
    void'($value$plusargs("flag_delay=%d", g_chan[0].u_ctl.rsp_delay_max));
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0, 1, 2, 8, 16, 32);
    setup_tenant(1, 2, 2, 8, 16, 32);
    add_table(24, 0, FMT_FP32, 64, both, 64);
    add_table(25, 1, FMT_BF16, 32, both, 64);
    for (int i = 0; i < 4; i++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      int unsigned first = 0;
      random_bags(9, 8, 128, lengths, indices, 2);
      foreach (lengths[b]) begin
        if (b % 3 == 1) indices[first+$urandom_range(lengths[b] - 1, 0)] = 128 + 2 * $urandom_range(15, 0);
        first += lengths[b];
      end
      queue_desc(0, build_desc(op_e'(i % 3), FMT_FP32, 0, 24, 64, 16'(tag++), lengths, indices));
      random_bags(6, 8, 128, lengths, indices, 0);
      queue_desc(1, build_desc(op_e'(i % 3), FMT_BF16, i == 3, 25, 32, 16'(tag++), lengths, indices));
    end
    ring(0);
    ring(1);
    foreach (model.expected[0][i])
      foreach (model.expected[0][i].bags[b])
        if (model.expected[0][i].bags[b].aborted != (b % 3 == 1))
          tb_fail($sformatf("model: bag %0d of call %0d aborts %0d", b, i, model.expected[0][i].bags[b].aborted));
    finish_tenant(0, 200000);
    finish_tenant(1, 200000);
    expect_idle(4000);

    // The following calls complete exactly
    phase = "calls after the flagged slots";
    for (int i = 0; i < 2; i++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      random_bags(8, 8, 128, lengths, indices, 1);
      queue_desc(0, build_desc(op_e'(i % 3), FMT_FP32, i, 24, 64, 16'(tag++), lengths, indices));
    end
    ring(0);
    finish_tenant(0, 100000);
    expect_idle(4000);
    foreach (flag_state[d, s])
      if (flag_state[d][s] == FLAG_SEEN) tb_fail($sformatf("rank %0d slot %0d: flagged chunk, no abort slot", d, s));
    tb_measure_int("sys_err_flag_reuse_slots_flagged", flag_slots);
    tb_measure_int("sys_err_flag_reuse_abort_slots", flag_aborts);
    tb_measure_int("sys_err_flag_reuse_frees_after_abort", flag_frees);
    tb_measure_int("sys_err_flag_reuse_slots_reopened", flag_reopened);
    if (flag_slots == 0) tb_fail("no chunk came back flagged");
    if (flag_reopened == 0) tb_fail("no flagged slot was opened again");
    reg_expect(CNMP_ERR_COUNT(1), 0, "ERR_COUNT of tenant 1");
  endtask

  // TEST PROCESSES
  `CNMP_SYS_TEST("sys_err_isolation", begin err_reset(); test_sys_err_isolation(); end)
  `CNMP_SYS_TEST("sys_err_ecc_single", begin err_reset(); test_sys_err_ecc_single(); end)
  `CNMP_SYS_TEST("sys_err_axi_read", begin err_reset(); test_sys_err_axi_read(); end)
  `CNMP_SYS_TEST("sys_err_axi_write", begin err_reset(); test_sys_err_axi_write(); end)
  `CNMP_SYS_TEST("sys_err_stale_reuse", begin err_reset(); test_sys_err_stale_reuse(); end)
  `CNMP_SYS_TEST("sys_err_gen_wrap", begin err_reset(); test_sys_err_gen_wrap(); end)
  `CNMP_SYS_TEST("sys_err_poison_splitting", begin err_reset(); test_sys_err_poison_splitting(); end)
  `CNMP_SYS_TEST("sys_err_r2", begin err_reset(); test_sys_err_r2(); end)
  `CNMP_SYS_TEST("sys_err_flag_reuse", begin err_reset(); test_sys_err_flag_reuse(); end)
