  // LINK AND SLOT MONITOR
  // Follows every request and response at the host's channel ports and checks the link start,
  // credit and slot rules that the host must keep. Only the tests that set link_check use it.
  typedef enum int {
    LINK_DOWN,  // host reset, nothing may be sent before reset rank and a clean status
    LINK_LOST,  // rank reset that the host has not yet found
    LINK_STARTING,  // reset rank sent, no clean status seen yet
    LINK_UP
  } link_state_e;

  typedef enum int {
    MON_IDLE,
    MON_OPEN,
    MON_FENCED  // aborted, in use until a later status shows it free
  } mon_slot_e;

  typedef struct {
    int unsigned resets;  // reset rank packets sent to the rank before this read
    longint unsigned seq;  // requests to the rank before this read
  } link_read_t;

  typedef struct {
    mon_slot_e state;
    logic [TENANT_W-1:0] tenant;
    bit det;
    bit last;
    int unsigned rows;
    int unsigned chunks;
    longint unsigned fence_seq;
  } mon_slot_t;

  typedef struct {
    int unsigned tenant;
    longint unsigned out_ptr;
    longint unsigned stride;
    int unsigned bags;
  } mon_output_t;

  bit link_check;
  link_state_e link_state[NUM_DEST];
  logic [EPOCH_W-1:0] link_tag[NUM_DEST];
  int unsigned link_resets[NUM_DEST];  // reset rank packets sent
  int unsigned link_ups[NUM_DEST];  // clean statuses that followed a reset rank
  longint unsigned link_requests[NUM_DEST];
  link_read_t link_reads[NUM_DEST][$];
  logic [CREDIT_W-1:0] link_credits[NUM_DEST][NUM_TENANTS];  // counters of the last status
  int link_outstanding[NUM_DEST][NUM_TENANTS];  // instruction packets not yet counted back
  int link_outstanding_max;
  bit link_tenant_aborted[NUM_DEST][NUM_TENANTS];  // abort tenant sent

  // A status with another tag stops instructions, aborts and chunk reads to the rank until
  // link start ends. The port samples the status at the end of its cycle T, so a request it
  // loaded at that edge is presented in T+1 and may still go. Only the tests that set
  // tag_check use it.
  bit tag_check;
  bit tag_down[NUM_DEST];  // status with another tag seen, no clean status since
  longint unsigned tag_down_cycle[NUM_DEST];
  int unsigned tag_events;  // statuses with another tag that started a link start
  int unsigned tag_next_cycle;  // requests presented in the cycle after such a status
  int unsigned tag_late;  // requests presented later, before link start ended
  longint unsigned tag_last_request[NUM_DEST];  // cycle of the last request to the rank
  longint unsigned tag_presented[NUM_CHANNELS];  // cycle the request on the port was first presented
  bit tag_waiting[NUM_CHANNELS];  // a request was on the port and not taken

  mon_slot_t mon_slots[NUM_DEST][RANK_SLOTS];
  int unsigned mon_rank_open_max[NUM_TENANTS];  // most slots of a tenant open at one rank
  longint unsigned mon_entries[NUM_TENANTS];  // instruction entries sent
  logic [GEN_W:0] mon_merge_gen[MERGE_SLOTS];  // {seen, generation} of the last bag in the slot
  int mon_merge_started[NUM_TENANTS];
  int mon_merge_written[NUM_TENANTS];
  int mon_merge_max[NUM_TENANTS];  // most bags between their first packet and their vector write
  mon_output_t mon_outputs[$];  // vectors counted for the merge quota check, which runs only when set

  function automatic void mon_clear_slots(int unsigned d);
    for (int s = 0; s < RANK_SLOTS; s++) mon_slots[d][s].state = MON_IDLE;
  endfunction

  function automatic void link_host_reset();
    for (int d = 0; d < NUM_DEST; d++) begin
      link_state[d] = LINK_DOWN;
      mon_clear_slots(d);
      for (int t = 0; t < NUM_TENANTS; t++) link_tenant_aborted[d][t] = 0;
    end
    foreach (mon_merge_gen[m]) mon_merge_gen[m] = '0;
    foreach (mon_merge_started[t]) begin
      mon_merge_started[t] = 0;
      mon_merge_written[t] = 0;
    end
    mon_outputs.delete();
  endfunction

  // Called by the controller hook when a rank is reset: its unanswered reads are lost.
  function automatic void link_reads_lost(int unsigned d, int unsigned lost);
    for (int i = 0; i < lost && link_reads[d].size() != 0; i++) void'(link_reads[d].pop_back());
    if (link_state[d] != LINK_DOWN) link_state[d] = LINK_LOST;
    mon_clear_slots(d);
  endfunction

  function automatic void link_fail(string msg);
    if (link_check) tb_fail(msg);
  endfunction

  function automatic void mon_instruction(int unsigned d, pkt_hdr_t hdr);
    int unsigned t = hdr.tenant;
    int unsigned s = hdr.rank_slot;
    case (link_state[d])
      LINK_DOWN, LINK_STARTING: begin
        link_fail($sformatf("rank %0d: instruction of tenant %0d before a clean status after reset rank", d, t));
        return;
      end
      LINK_LOST: return;
      default: ;
    endcase
    if (link_tenant_aborted[d][t])
      link_fail($sformatf("rank %0d: instruction of tenant %0d after abort tenant", d, t));
    mon_entries[t] += hdr.count;
    link_outstanding[d][t]++;
    if (link_outstanding[d][t] > link_outstanding_max) link_outstanding_max = link_outstanding[d][t];
    if (link_outstanding[d][t] > int'(model.tenants[t].mbx_credits))
      link_fail($sformatf("rank %0d tenant %0d: %0d instruction packets outstanding, %0d credits", d, t,
                          link_outstanding[d][t], model.tenants[t].mbx_credits));

    if (hdr.first) begin
      int unsigned open = 0;
      for (int k = 0; k < RANK_SLOTS; k++) if (mon_slots[d][k].state != MON_IDLE && mon_slots[d][k].tenant == t) open++;
      if (mon_slots[d][s].state != MON_IDLE)
        link_fail($sformatf("rank %0d slot %0d: given to tenant %0d while tenant %0d still holds it", d, s, t,
                            mon_slots[d][s].tenant));
      else if (open >= model.tenants[t].rank_quota)
        link_fail($sformatf("rank %0d: tenant %0d opens a slot with %0d open, quota %0d", d, t, open,
                            model.tenants[t].rank_quota));
      if (open + 1 > mon_rank_open_max[t]) mon_rank_open_max[t] = open + 1;
      mon_slots[d][s].state = MON_OPEN;
      mon_slots[d][s].tenant = hdr.tenant;
      mon_slots[d][s].det = hdr.det;
      mon_slots[d][s].last = 0;
      mon_slots[d][s].rows = 0;
      mon_slots[d][s].chunks = model.htables[hdr.table_id].dim / 16 == 0 ? 1 : model.htables[hdr.table_id].dim / 16;
      if (mon_merge_gen[hdr.merge_slot] != {1'b1, hdr.gen}) begin
        mon_merge_gen[hdr.merge_slot] = {1'b1, hdr.gen};
        mon_merge_started[t]++;
        if (mon_merge_started[t] - mon_merge_written[t] > mon_merge_max[t])
          mon_merge_max[t] = mon_merge_started[t] - mon_merge_written[t];
        if (mon_outputs.size() != 0 && mon_merge_started[t] - mon_merge_written[t] > int'(model.tenants[t].merge_quota))
          link_fail($sformatf("tenant %0d: %0d bags started and not written, merge quota %0d", t,
                              mon_merge_started[t] - mon_merge_written[t], model.tenants[t].merge_quota));
      end
    end
    if (mon_slots[d][s].state != MON_IDLE && mon_slots[d][s].tenant == t) begin
      mon_slots[d][s].rows += hdr.count;
      if (hdr.last) mon_slots[d][s].last = 1;
      if (hdr.last && mon_slots[d][s].det && mon_slots[d][s].rows == 0 && mon_slots[d][s].state == MON_OPEN)
        mon_slots[d][s].state = MON_IDLE;
    end
  endfunction

  function automatic void tag_request(int unsigned d, chan_req_t req, longint unsigned presented);
    string what;
    tag_last_request[d] = cycle;
    if (!tag_down[d]) return;
    if (req.write && req.hdr.pkt_type == PKT_INSTR) what = $sformatf("instruction of tenant %0d slot %0d",
                                                                      req.hdr.tenant, req.hdr.rank_slot);
    else if (req.write && req.hdr.pkt_type == PKT_ABORT_SLOT) what = $sformatf("abort slot %0d", req.hdr.rank_slot);
    else if (req.write && req.hdr.pkt_type == PKT_ABORT_TENANT) what = $sformatf("abort tenant %0d", req.hdr.tenant);
    else if (!req.write && req.rd_req.kind == RD_CHUNK) what = $sformatf("chunk read of slot %0d", req.rd_req.rank_slot);
    else return;
    if (presented <= tag_down_cycle[d]) return;
    if (presented == tag_down_cycle[d] + 1) begin
      tag_next_cycle++;
      return;
    end
    tag_late++;
    tb_fail($sformatf("rank %0d: %s presented %0d cycles after a status with another tag, before link start ended",
                      d, what, presented - tag_down_cycle[d]));
  endfunction

  function automatic void tag_status(int unsigned d, link_read_t rd, status_t st);
    if (link_state[d] == LINK_DOWN || rd.resets != link_resets[d]) return;
    if (st.epoch != link_tag[d] && !tag_down[d] && link_state[d] != LINK_STARTING) begin
      tag_down[d] = 1;
      tag_down_cycle[d] = cycle;
      tag_events++;
    end else if (st.epoch == link_tag[d] && &st.slot_free && &st.fifo_empty) begin
      tag_down[d] = 0;
    end
  endfunction

  function automatic void link_request(int unsigned c, chan_req_t req);
    int unsigned d = 2 * c + req.rank;
    link_requests[d]++;
    if (tag_check) tag_request(d, req, tag_presented[c]);
    if (rank_held[d]) return;
    if (!req.write) begin
      link_read_t rd;
      rd.resets = link_resets[d];
      rd.seq = link_requests[d];
      link_reads[d].push_back(rd);
      return;
    end
    case (req.hdr.pkt_type)
      PKT_RESET_RANK: begin
        if (req.hdr.epoch == '0) link_fail($sformatf("rank %0d: reset rank with link tag 0", d));
        link_tag[d] = req.hdr.epoch;
        link_resets[d]++;
        link_state[d] = LINK_STARTING;
        mon_clear_slots(d);
        for (int t = 0; t < NUM_TENANTS; t++) link_tenant_aborted[d][t] = 0;
      end
      PKT_INSTR: mon_instruction(d, req.hdr);
      PKT_ABORT_SLOT: begin
        int unsigned s = req.hdr.rank_slot;
        if (mon_slots[d][s].state == MON_OPEN && mon_slots[d][s].tenant == req.hdr.tenant) begin
          mon_slots[d][s].state = MON_FENCED;
          mon_slots[d][s].fence_seq = link_requests[d];
        end
      end
      PKT_ABORT_TENANT: begin
        link_tenant_aborted[d][req.hdr.tenant] = 1;
        for (int s = 0; s < RANK_SLOTS; s++)
          if (mon_slots[d][s].state == MON_OPEN && mon_slots[d][s].tenant == req.hdr.tenant) begin
            mon_slots[d][s].state = MON_FENCED;
            mon_slots[d][s].fence_seq = link_requests[d];
          end
      end
      default: ;
    endcase
  endfunction

  function automatic void link_response(int unsigned c, chan_rsp_t rsp);
    int unsigned d = 2 * c + rsp.rank;
    link_read_t rd;
    if (link_reads[d].size() == 0) begin
      link_fail($sformatf("rank %0d: response with no read in flight", d));
      return;
    end
    rd = link_reads[d].pop_front();
    if (rsp.hdr.rsp_type == RSP_STATUS) begin
      status_t st = status_t'(rsp.payload);
      if (tag_check) tag_status(d, rd, st);
      if (link_state[d] == LINK_STARTING && rd.resets == link_resets[d] && st.epoch == link_tag[d] &&
          &st.slot_free && &st.fifo_empty) begin
        link_state[d] = LINK_UP;
        link_ups[d]++;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          link_credits[d][t] = st.credits[t];
          link_outstanding[d][t] = 0;
        end
      end else if (link_state[d] == LINK_UP && st.epoch == link_tag[d]) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          link_outstanding[d][t] -= int'(CREDIT_W'(st.credits[t] - link_credits[d][t]));
          link_credits[d][t] = st.credits[t];
          if (link_outstanding[d][t] < 0)
            link_fail($sformatf("rank %0d tenant %0d: %0d more credits returned than packets sent", d, t,
                                -link_outstanding[d][t]));
        end
        for (int s = 0; s < RANK_SLOTS; s++)
          if (mon_slots[d][s].state == MON_FENCED && st.slot_free[s] && rd.seq > mon_slots[d][s].fence_seq)
            mon_slots[d][s].state = MON_IDLE;
      end
    end else if (rsp.hdr.rsp_type == RSP_CHUNK && link_state[d] == LINK_UP) begin
      int unsigned s = rsp.hdr.rank_slot;
      // A flagged chunk may come from a slot whose table is not valid at the rank, which no read
      // frees, so the slot stays in use until abort slot and a later status.
      if (mon_slots[d][s].state == MON_OPEN && !rsp.hdr.error &&
          int'(rsp.hdr.chunk) == mon_slots[d][s].chunks - 1) begin
        if (!mon_slots[d][s].det) mon_slots[d][s].state = MON_IDLE;
        else if (rsp.hdr.term && mon_slots[d][s].last && int'(rsp.hdr.term_seq) + 1 == mon_slots[d][s].rows)
          mon_slots[d][s].state = MON_IDLE;
      end
    end
  endfunction

  // Vector writes, counted at the write address of the bag's first byte.
  function automatic void mon_vector_write(longint unsigned addr, int unsigned beats);
    foreach (mon_outputs[i]) begin
      longint unsigned lo = mon_outputs[i].out_ptr;
      longint unsigned hi = lo + mon_outputs[i].stride * mon_outputs[i].bags;
      for (longint unsigned a = addr; a < addr + 64 * beats; a += 64)
        if (a >= lo && a < hi && (a - lo) % mon_outputs[i].stride == 0) mon_merge_written[mon_outputs[i].tenant]++;
    end
  endfunction

  always @(posedge clk)
    if (link_check) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (host_ctl_req_valid[c] && !tag_waiting[c]) tag_presented[c] = cycle;
        tag_waiting[c] = host_ctl_req_valid[c] && !ctl_host_req_ready[c];
        if (host_ctl_req_valid[c] && ctl_host_req_ready[c]) link_request(c, host_ctl_req[c]);
        if (ctl_host_rsp_valid[c]) link_response(c, ctl_host_rsp[c]);
      end
      if (m_axi_awvalid && m_axi_awready && mon_outputs.size() != 0)
        mon_vector_write(m_axi_awaddr & ~64'h3F, int'(m_axi_awlen) + 1);
    end

  // Registers every descriptor of the tenant for the merge slot count.
  function automatic void mon_watch_outputs(int unsigned tenant);
    for (int i = 0; i < model.expected[tenant].size(); i++) begin
      mon_output_t o;
      o.tenant = tenant;
      o.out_ptr = model.expected[tenant][i].desc.out_ptr;
      o.stride = 4 * longint'(model.expected[tenant][i].desc.dim);
      o.bags = model.expected[tenant][i].desc.bags;
      mon_outputs.push_back(o);
    end
  endfunction

  function automatic int unsigned mon_open_slots(int unsigned d, int unsigned tenant);
    int unsigned open = 0;
    for (int s = 0; s < RANK_SLOTS; s++) if (mon_slots[d][s].state != MON_IDLE && mon_slots[d][s].tenant == tenant) open++;
    return open;
  endfunction

  // WINDOW CLOSES IN THE MIDDLE OF A ROW
  // A close counts as mid-row when some 16-burst row of the rank has been read only in part.
  int unsigned mid_row_closes[NUM_DEST];
  int unsigned window_closes[NUM_DEST];

  for (genvar c = 0; c < CHANNELS; c++) begin : g_mid_row
    for (genvar r = 0; r < RANKS_PER_CHANNEL; r++) begin : g_rank
      if (r == 0 || SECOND_RANK[c]) begin : g_fitted
        logic [DRAM_ROW_W-1:0] open_row[NUM_SUBCH][BANKS_PER_SUBCH];
        int unsigned row_reads[int unsigned];
        bit close_q;

        // Variables of a static block, so they are assigned rather than initialized.
        dram_cmd_t cmd;
        int unsigned bank;
        int unsigned key;
        bit partial;

        always @(posedge clk) begin
          for (int s = 0; s < NUM_SUBCH; s++)
            if (g_chan[c].g_rank[r].g_fitted.rank_dram_cmd_valid[s]) begin
              cmd = g_chan[c].g_rank[r].g_fitted.rank_dram_cmd[s];
              bank = 4 * int'(cmd.bg) + int'(cmd.bank);
              if (cmd.op == DRAM_ACT) open_row[s][bank] = cmd.row;
              if (cmd.op == DRAM_RD) begin
                key = {open_row[s][bank], cmd.bank, cmd.bg, 1'(s), cmd.col[4]};
                if (!row_reads.exists(key)) row_reads[key] = 0;
                row_reads[key]++;
              end
            end
          if (g_chan[c].ctl_rank_win_close[r] && !close_q) begin
            partial = 0;
            foreach (row_reads[key]) if (row_reads[key] % 16 != 0) partial = 1;
            window_closes[2*c+r]++;
            if (partial) mid_row_closes[2*c+r]++;
          end
          close_q = g_chan[c].ctl_rank_win_close[r];
        end
      end
    end
  end

  // HELPERS
  task automatic rank_reg_value(int unsigned dest, logic [15:0] addr, output logic [31:0] value);
    reg_write(CNMP_RANK_REG_ADDR, 32'(addr));
    reg_write(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_DEST(dest) | CNMP_RANK_REG_CTRL_GO);
    reg_poll(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_BUSY, 32'h0, 4000, $sformatf("rank %0d register read %h", dest,
                                                                                 addr));
    reg_read(CNMP_RANK_REG_RDATA, value);
  endtask

  // Protocol error counters of every tenant at a rank, read through the host.
  task automatic rank_protocol_errors(int unsigned dest, int unsigned tenants, output int unsigned total);
    total = 0;
    for (int t = 0; t < tenants; t++) begin
      logic [31:0] value;
      rank_reg_value(dest, 16'(16'h020C + 16 * t), value);
      total += value;
    end
  endtask

  task automatic expect_no_protocol_errors(int unsigned tenants);
    foreach (populated[i]) begin
      int unsigned total;
      rank_protocol_errors(populated[i], tenants, total);
      if (total != 0) tb_fail($sformatf("rank %0d: %0d packets dropped as protocol errors", populated[i], total));
    end
  endtask

  // Once every rank has answered a status read issued after the last traffic, every credit
  // must be back and every slot free.
  task automatic link_final_check();
    logic [31:0] value;
    phase = "final credit and slot check";
    foreach (populated[i]) rank_reg_value(populated[i], 16'h0000, value);
    foreach (populated[i]) begin
      int unsigned d = populated[i];
      if (link_state[d] != LINK_UP) tb_fail($sformatf("rank %0d: link not up at the end (state %0d)", d, link_state[d]));
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (link_outstanding[d][t] != 0)
          tb_fail($sformatf("rank %0d tenant %0d: %0d credits not returned at the end", d, t, link_outstanding[d][t]));
        if (mon_open_slots(d, t) != 0)
          tb_fail($sformatf("rank %0d tenant %0d: %0d slots still in use at the end", d, t, mon_open_slots(d, t)));
      end
    end
    tb_measure_int("sys_link_outstanding_max", link_outstanding_max);
  endtask

  // Waits until instructions of the tenant flow and it holds a slot at the rank, then a
  // random number of cycles more.
  task automatic wait_traffic(int unsigned tenant, int unsigned dest, int unsigned limit, int unsigned extra);
    longint unsigned start = cycle;
    phase = $sformatf("wait for traffic of tenant %0d at rank %0d", tenant, dest);
    while (mon_open_slots(dest, tenant) == 0 && cycle - start < limit) @(posedge clk);
    if (mon_open_slots(dest, tenant) == 0)
      tb_fail($sformatf("tenant %0d holds no slot at rank %0d after %0d cycles", tenant, dest, limit));
    repeat ($urandom_range(extra, 0)) @(posedge clk);
  endtask

  // Host configuration that a host reset clears and software writes again.
  pattern_entry_t saved_pattern[PATTERN_ENTRIES];
  host_table_t saved_htables[NUM_TABLES];
  logic [23:0] saved_channel_mask;

  function automatic void save_host_config();
    saved_pattern = model.pattern;
    saved_htables = model.htables;
    saved_channel_mask = model.channel_mask;
  endfunction

  task automatic restore_host_config();
    phase = "host configuration after reset";
    reg_write(CNMP_CHANNEL_MASK, 32'(saved_channel_mask));
    reg_write(CNMP_CTRL, CNMP_CTRL_ENABLE);
    reg_poll(CNMP_STATUS, CNMP_STATUS_LINK_UP, CNMP_STATUS_LINK_UP, 20000,
             "link up on every populated rank after reset");
    foreach (saved_pattern[e]) begin
      pattern_entry_t p = saved_pattern[e];
      if (p.valid) reg_write(16'(16'h0400 + 4 * e), {7'd0, p.count, p.ordinal, 2'd0, p.rank, p.channel, p.valid});
    end
    foreach (saved_htables[n]) begin
      host_table_t h = saved_htables[n];
      if (h.valid) begin
        reg_write(16'(16'h0800 + 8 * n), {7'd0, h.dim, 4'd0, h.fmt, h.owner, 3'd0, h.valid});
        reg_write(16'(16'h0804 + 8 * n), {20'd0, h.pattern_log2, h.pattern_base});
      end
    end
    foreach (sq_tail[t]) sq_tail[t] = 0;
  endtask

  // Rank registers that a rank reset clears, kept from the model.
  logic [15:0] saved_rank_addr[NUM_DEST][$];
  logic [31:0] saved_rank_data[NUM_DEST][$];

  function automatic void save_rank_config(int unsigned d);
    saved_rank_addr[d].delete();
    saved_rank_data[d].delete();
    for (int a = 'h0000; a <= 'h0010; a += 4) begin
      saved_rank_addr[d].push_back(16'(a));
      saved_rank_data[d].push_back(model.ranks[d].reg_read(16'(a)));
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      saved_rank_addr[d].push_back(16'(16'h0100 + 4 * t));
      saved_rank_data[d].push_back(model.ranks[d].reg_read(16'(16'h0100 + 4 * t)));
    end
    for (int n = 0; n < NUM_TABLES; n++)
      if (model.ranks[d].tables[n].valid)
        for (int k = 0; k < 3; k++) begin
          saved_rank_addr[d].push_back(16'(16'h1000 + 16 * n + 4 * k));
          saved_rank_data[d].push_back(model.ranks[d].reg_read(16'(16'h1000 + 16 * n + 4 * k)));
        end
  endfunction

  task automatic restore_rank_config(int unsigned d);
    phase = $sformatf("rank %0d configuration after reset", d);
    for (int i = 0; i < saved_rank_addr[d].size(); i++) rank_reg_write(d, saved_rank_addr[d][i], saved_rank_data[d][i]);
  endtask

  // Asserts the resets at a falling edge, so every process sees them between two clock edges.
  task automatic reset_pulse(bit host, int unsigned rank_dest, int unsigned host_cycles, int unsigned rank_cycles);
    bit rank = rank_dest < NUM_DEST;
    phase = "reset pulse";
    @(negedge clk);
    if (host) begin
      host_reset = 1'b1;
      model.reset();
      link_host_reset();
    end
    if (rank) begin
      rank_reset[rank_dest] = 1'b1;
      model.ranks[rank_dest].reset();
    end
    $display("cycle %0d: reset of%s%s", cycle, host ? " the host" : "", rank ? $sformatf(" rank %0d", rank_dest) : "");
    for (int i = 0; i < (host_cycles > rank_cycles ? host_cycles : rank_cycles); i++) begin
      @(negedge clk);
      if (host && i + 1 == host_cycles) host_reset = 1'b0;
      if (rank && i + 1 == rank_cycles) rank_reset[rank_dest] = 1'b0;
    end
    repeat (8) @(posedge clk);
  endtask

  function automatic bit bag_written(cnmp_desc_expect e, int unsigned b);
    longint unsigned base = e.desc.out_ptr + 4 * longint'(b) * e.desc.dim;
    for (int k = 0; k < e.desc.dim; k++) if (model.mem.read32(base + 4 * k) !== FILL) return 1;
    return 0;
  endfunction

  function automatic bit bag_touches(cnmp_desc_expect e, int unsigned b, logic [NUM_DEST-1:0] dests);
    cnmp_bag_expect be = e.bags[b];
    foreach (be.terms[j]) if (be.terms[j].dest < NUM_DEST && dests[be.terms[j].dest]) return 1;
    return 0;
  endfunction

  // Waits for every completion of the tenant. A bag that touches one of the given ranks may
  // have been aborted by the event the test caused, with any of the given causes, and is noted
  // in the model as aborted when its vector was not written. finish_tenant then checks the rest.
  task automatic settle_tenant(int unsigned tenant, int unsigned limit, logic [NUM_DEST-1:0] dests,
                               logic [15:0] causes, cause_e first, output int unsigned aborted);
    longint unsigned start = cycle;
    aborted = 0;
    for (int i = 0; i < model.expected[tenant].size(); i++) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      phase = $sformatf("wait for completion of tenant %0d desc %0d tag %04h", tenant, e.desc_index, e.desc.tag);
      while (model.mem.read_line(e.cpl_addr)[CPL_W-1] !== e.cpl_phase && cycle - start < limit)
        repeat (16) @(posedge clk);
    end
    repeat (64) @(posedge clk);
    for (int i = 0; i < model.expected[tenant].size(); i++) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      if (e.refused) continue;
      foreach (e.bags[b])
        if (!e.bags[b].aborted && !bag_written(e, b) && bag_touches(e, b, dests)) begin
          model.note_bag_abort(e, b, first);
          e.bags[b].cause_mask |= causes;
          aborted++;
        end
    end
  endtask

  task automatic queue_round(int unsigned tenant, int unsigned table_id, fmt_e fmt, int unsigned dim,
                             int unsigned index_limit, int unsigned descs, int unsigned bags,
                             int unsigned max_length, ref int unsigned tag, input bit with_det = 1);
    for (int i = 0; i < descs; i++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      random_bags(bags, max_length, index_limit, lengths, indices, 0);
      queue_desc(tenant, build_desc(op_e'((tenant + i) % 3), fmt, with_det && (i % 3 == 2), table_id, dim,
                                    16'(tag++), lengths, indices));
    end
  endtask

  // TESTS
  // Host reset under traffic while the ranks keep their slots, FIFOs and credit counters.
  task automatic test_sys_rst_host();
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h3100;
    int unsigned ups[NUM_DEST];
    watchdog_cycles = 400000;
    link_check = 1;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < 3; t++) setup_tenant(t, t + 1, 2, 8, 16, 64);
    add_table(50, 0, FMT_BF16, 64, dests, 64);
    add_table(51, 1, FMT_INT8, 32, dests, 64);
    add_table(52, 2, FMT_INT4, 32, dests, 64);
    for (int t = 0; t < 3; t++) queue_round(t, 50 + t, FORMATS[(t+2)%5], t == 0 ? 64 : 32, 128, 3, 24, 24, tag);
    for (int t = 0; t < 3; t++) ring(t);
    wait_traffic(0, 0, 20000, 600);
    foreach (ups[d]) ups[d] = link_ups[d];

    save_host_config();
    reset_pulse(1, NUM_DEST, $urandom_range(30, 3), 0);
    restore_host_config();
    foreach (populated[i])
      if (link_ups[populated[i]] == ups[populated[i]]) tb_fail($sformatf("rank %0d: no link start after the host reset",
                                                                         populated[i]));

    for (int t = 0; t < 3; t++) setup_tenant(t, t + 1, 2, 8, 16, 64);
    for (int t = 0; t < 3; t++) queue_round(t, 50 + t, FORMATS[(t+2)%5], t == 0 ? 64 : 32, 128, 3, 16, 16, tag);
    for (int t = 0; t < 3; t++) ring(t);
    for (int t = 0; t < 3; t++) finish_tenant(t, 300000);
    expect_idle(4000);
    expect_no_protocol_errors(3);
    link_final_check();
  endtask

  // One rank reset under traffic. Tenant 1's table lies on the other rank only, so its bags
  // stay exact. The reset clears the rank's table descriptors, so bags of the others that
  // reach it afterwards fail the owner check until software writes them again.
  task automatic test_sys_rst_rank();
    int unsigned both[$] = '{0, 1};
    int unsigned other[$] = '{1};
    int unsigned tag = 16'h3200;
    logic [15:0] causes = '0;
    int unsigned ups[NUM_DEST];
    int unsigned resets_other;
    int unsigned errors_before;
    int unsigned errors_after;
    watchdog_cycles = 500000;
    link_check = 1;
    bring_up(12'h001, SECOND_RANK);

    // Weight 1, rank quota 2 and 8 mailbox entries at 8t are the rank's reset values.
    for (int t = 0; t < 3; t++) setup_tenant(t, 1, 2, 8, 16, 64);
    add_table(60, 0, FMT_BF16, 64, both, 64);
    add_table(61, 1, FMT_FP32, 32, other, 128);
    add_table(62, 2, FMT_FP16, 48, both, 64);
    queue_round(0, 60, FMT_BF16, 64, 128, 3, 24, 20, tag);
    queue_round(1, 61, FMT_FP32, 32, 128, 3, 24, 20, tag);
    queue_round(2, 62, FMT_FP16, 48, 128, 3, 24, 20, tag);
    for (int t = 0; t < 3; t++) ring(t);
    wait_traffic(0, 0, 20000, 400);
    foreach (ups[d]) ups[d] = link_ups[d];
    resets_other = link_resets[1];

    save_rank_config(0);
    reset_pulse(0, 0, 0, $urandom_range(30, 3));

    // Bags that touch rank 0 end written or aborted, the others written
    causes[CAUSE_LINK] = 1'b1;
    causes[CAUSE_OWNER] = 1'b1;
    causes[CAUSE_BOUNDS] = 1'b1;
    causes[CAUSE_ABORT] = 1'b1;
    for (int t = 0; t < 3; t++) begin
      int unsigned aborted;
      settle_tenant(t, 300000, 24'h1, causes, CAUSE_LINK, aborted);
      $display("tenant %0d: %0d bags aborted by the rank reset", t, aborted);
      finish_tenant(t, 1000);
    end
    if (link_ups[0] != ups[0] + 1) tb_fail($sformatf("rank 0: %0d link starts after its reset, expected one",
                                                      link_ups[0] - ups[0]));
    if (link_resets[1] != resets_other) tb_fail("rank 1 got reset rank after a reset of rank 0 alone");
    expect_idle(4000);

    // New work once software has written the rank's registers again
    restore_rank_config(0);
    rank_protocol_errors(0, 3, errors_before);
    queue_round(0, 60, FMT_BF16, 64, 128, 2, 16, 16, tag);
    queue_round(1, 61, FMT_FP32, 32, 128, 2, 16, 16, tag);
    queue_round(2, 62, FMT_FP16, 48, 128, 2, 16, 16, tag);
    for (int t = 0; t < 3; t++) ring(t);
    for (int t = 0; t < 3; t++) finish_tenant(t, 300000);
    expect_idle(4000);
    rank_protocol_errors(0, 3, errors_after);
    if (errors_after != errors_before)
      tb_fail($sformatf("rank 0: %0d protocol errors after the link restarted", errors_after - errors_before));
    begin
      int unsigned total;
      rank_protocol_errors(1, 3, total);
      if (total != 0) tb_fail($sformatf("rank 1: %0d packets dropped as protocol errors", total));
    end
    phase = "error log of tenant 1";
    reg_expect(16'(16'h1060 + 16'h100 * 1), 0, "ERR_COUNT of tenant 1, whose table is on rank 1 only");
    link_final_check();
  endtask

  // Host and one rank reset together under traffic.
  task automatic test_sys_rst_both();
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h3300;
    watchdog_cycles = 400000;
    link_check = 1;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < 2; t++) setup_tenant(t, 2 * t + 1, 2, 8, 16, 64);
    add_table(54, 0, FMT_FP32, 32, dests, 64);
    add_table(55, 1, FMT_INT4, 64, dests, 64);
    queue_round(0, 54, FMT_FP32, 32, 128, 3, 24, 20, tag);
    queue_round(1, 55, FMT_INT4, 64, 128, 3, 24, 20, tag);
    for (int t = 0; t < 2; t++) ring(t);
    wait_traffic(1, 0, 20000, 600);

    save_host_config();
    save_rank_config(0);
    reset_pulse(1, 0, $urandom_range(30, 3), $urandom_range(30, 3));
    restore_host_config();
    restore_rank_config(0);
    for (int t = 0; t < 2; t++) setup_tenant(t, 2 * t + 1, 2, 8, 16, 64);
    queue_round(0, 54, FMT_FP32, 32, 128, 3, 16, 16, tag);
    queue_round(1, 55, FMT_INT4, 64, 128, 3, 16, 16, tag);
    for (int t = 0; t < 2; t++) ring(t);
    for (int t = 0; t < 2; t++) finish_tenant(t, 300000);
    expect_idle(4000);
    expect_no_protocol_errors(2);
    link_final_check();
  endtask

  // Tenant 0 is torn down with bags in flight at every rank while the other tenants run on.
  // With det_only, every bag of tenant 0 and of the one tenant beside it is deterministic, and
  // that tenant must still have bags in flight at the teardown.
  task automatic test_sys_teardown(bit all_channels, bit det_only = 0);
    int unsigned dests[$];
    int unsigned tag = 16'h3400;
    int unsigned tenants = det_only ? 2 : all_channels ? 6 : 3;
    int unsigned rows = all_channels ? 8 : 64;
    logic [31:0] fetched;
    logic [31:0] value;
    int unsigned written = 0;
    int unsigned aborted = 0;
    longint unsigned start;
    bit every_rank;
    watchdog_cycles = all_channels ? 1200000 : 500000;
    if (all_channels && (CHANNELS != NUM_CHANNELS || SECOND_RANK != '1)) begin
      tb_fail($sformatf("sys_teardown_all needs %0d channels of two ranks, this build has %0d", NUM_CHANNELS,
                        CHANNELS));
      return;
    end
    link_check = 1;
    if (all_channels) bring_up(12'hFFF, 12'hFFF);
    else bring_up(12'h001, SECOND_RANK);
    // An interleave region has a power of two entries, so 24 ranks take 32
    if (all_channels) det_spread_entries(dests);
    else foreach (populated[i]) dests.push_back(populated[i]);
    for (int t = 0; t < tenants; t++) setup_tenant(t, t % 4 + 1, 2, 8, 16, 32);
    for (int t = 0; t < tenants; t++) add_table(30 + t, t, FORMATS[(t+1)%5], 32, dests, rows);

    // Long bags for tenant 0, so that it holds slots everywhere when it is torn down
    for (int i = 0; i < 4; i++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      random_bags(16, 24 * dests.size(), rows * dests.size(), lengths, indices, 4 * dests.size());
      queue_desc(0, build_desc(op_e'(i % 3), FORMATS[1], det_only || i == 3, 30, 32, 16'(tag++), lengths, indices));
    end
    if (det_only)
      for (int i = 0; i < 4; i++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        random_bags(16, 40, rows * dests.size(), lengths, indices, 0);
        queue_desc(1, build_desc(op_e'(i % 3), FORMATS[2], 1, 31, 32, 16'(tag++), lengths, indices));
      end
    else
      for (int t = 1; t < tenants; t++)
        queue_round(t, 30 + t, FORMATS[(t+1)%5], 32, rows * dests.size(), 3, 16, 12, tag);
    for (int t = 0; t < tenants; t++) ring(t);

    phase = "wait for tenant 0 at every rank";
    start = cycle;
    do begin
      @(posedge clk);
      every_rank = 1;
      foreach (dests[i]) if (mon_open_slots(dests[i], 0) == 0) every_rank = 0;
    end while (!every_rank && cycle - start < 100000);
    if (!every_rank) tb_fail("tenant 0 never held a slot at every rank at once");
    repeat ($urandom_range(200, 0)) @(posedge clk);
    if (det_only) begin
      bit pending = 0;
      int unsigned busy_ranks = 0;
      foreach (model.expected[1][i]) if (!det_posted(model.expected[1][i])) pending = 1;
      foreach (populated[i]) if (mon_open_slots(populated[i], 1) != 0) busy_ranks++;
      if (!pending) tb_fail("tenant 1 had finished before the teardown of tenant 0");
      tb_measure_int("sys_det_teardown_tenant1_ranks_busy", busy_ranks);
    end

    phase = "teardown of tenant 0";
    reg_write(16'h1000, {24'd0, 4'(1), 3'b001, 1'b1});
    reg_poll(16'h1004, 32'h1, 32'h1, 200000, "TSTATUS teardown done of tenant 0");
    reg_expect(16'h1004, 32'h3, "TSTATUS of tenant 0 after teardown");
    foreach (dests[i])
      if (!link_tenant_aborted[dests[i]][0]) tb_fail($sformatf("rank %0d got no abort tenant", dests[i]));

    // Every fetched descriptor of tenant 0 has its completion once teardown is done
    reg_read(16'h102C, fetched);
    if (fetched > model.expected[0].size())
      tb_fail($sformatf("SQ_HEAD %0d past the %0d descriptors queued", fetched, model.expected[0].size()));
    for (int i = 0; i < model.expected[0].size(); i++) begin
      cnmp_desc_expect e = model.expected[0][i];
      bit posted = model.mem.read_line(e.cpl_addr)[CPL_W-1] === e.cpl_phase;
      if (i < fetched && !posted) tb_fail($sformatf("descriptor %0d of tenant 0: no completion at teardown done", i));
      if (i >= fetched && posted) tb_fail($sformatf("descriptor %0d of tenant 0 not fetched, but completed", i));
      if (i >= fetched || !posted) continue;
      foreach (e.bags[b]) if (!e.bags[b].aborted && !bag_written(e, b)) model.note_bag_abort(e, b, CAUSE_TEARDOWN);
      begin
        string msg = model.check_outputs(e, model.mem, FILL);
        cpl_t want = e.completion();
        if (msg != "") tb_fail($sformatf("tenant 0 desc %0d vectors:\n%s", i, msg));
        msg = model.check_completion(e, cpl_t'(model.mem.read_line(e.cpl_addr)));
        if (msg != "") tb_fail(msg);
        written += want.bags_written;
        aborted += want.bags_aborted;
      end
    end
    while (model.expected[0].size() > fetched) void'(model.expected[0].pop_back());
    $display("tenant 0: %0d of %0d descriptors fetched, %0d bags written, %0d aborted by teardown", fetched,
             4, written, aborted);
    if (aborted == 0) tb_fail("teardown of tenant 0 aborted no bag");
    reg_expect(16'h1050, fetched, "CQ_TAIL of tenant 0");
    reg_expect(16'h1070, written, "BAGS_DONE of tenant 0");
    reg_expect(16'h1074, aborted, "BAGS_ABORTED of tenant 0");

    for (int t = 1; t < tenants; t++) finish_tenant(t, 400000);
    expect_idle(4000);
    phase = "error logs";
    for (int t = 1; t < tenants; t++) reg_expect(16'(16'h1060 + 16'h100 * t), 0, $sformatf("ERR_COUNT of tenant %0d", t));
    reg_read(16'h1068, value);
    if ((value & ~(32'(1) << CAUSE_TEARDOWN | 32'(1) << CAUSE_ABORT)) != 0)
      tb_fail($sformatf("tenant 0 ERR_CAUSES %h, expected teardown only", value));
    expect_no_protocol_errors(tenants);
    link_final_check();
  endtask

  // Tenant 1's index reads past its first lines are held in the AXI memory, so its first bag
  // stops in the middle of the split, while tenant 2 runs on the same channel.
  task automatic test_sys_mid_bag_switch();
    int unsigned dests[$] = '{0, 1};
    int unsigned lengths[$];
    logic [31:0] indices[$];
    int unsigned tag = 16'h3500;
    desc_t desc;
    longint unsigned held_from;
    longint unsigned sent_before;
    int unsigned available;
    watchdog_cycles = 400000;
    link_check = 1;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(1, 1, 8, 16, 64, 16);
    setup_tenant(2, 4, 8, 16, 64, 16);
    add_table(40, 1, FMT_BF16, 32, dests, 128);
    add_table(41, 2, FMT_FP32, 16, dests, 128);

    lengths = '{900, 5, 7, 3};
    foreach (lengths[b]) for (int i = 0; i < lengths[b]; i++) indices.push_back($urandom_range(255, 0));
    desc = build_desc(OP_WSUM, FMT_BF16, 0, 40, 32, 16'(tag++), lengths, indices);
    queue_desc(1, desc);
    u_mem.hold_lo = desc.idx_ptr + 64 * 24;
    u_mem.hold_hi = desc.idx_ptr + 4 * indices.size() + 64;
    u_mem.hold_reads = 1;
    sent_before = mon_entries[1];
    ring(1);

    phase = "tenant 1 stalls mid-bag";
    repeat (3000) @(posedge clk);
    queue_round(2, 41, FMT_FP32, 16, 256, 3, 24, 12, tag, 0);
    ring(2);
    finish_tenant(2, 200000);

    // The indices before the first held read burst are all the splitter can have
    held_from = u_mem.hold_hi;
    for (int id = 0; id < (1 << AXI_ID_W); id++)
      for (int k = 0; k < u_mem.reads[id].size(); k++)
        if (u_mem.reads[id][k].addr + 64 * (u_mem.reads[id][k].len + 1) > u_mem.hold_lo &&
            u_mem.reads[id][k].addr < u_mem.hold_hi && u_mem.reads[id][k].addr < held_from)
          held_from = u_mem.reads[id][k].addr;
    available = held_from >= desc.idx_ptr + 4 * indices.size() ? indices.size() : int'((held_from - desc.idx_ptr) / 4);
    $display("tenant 1: %0d of %0d indices of bag 0 readable, %0d entries sent while held", available, lengths[0],
             mon_entries[1] - sent_before);
    if (available == 0 || available >= lengths[0]) tb_fail($sformatf("bag 0 of tenant 1 did not stop mid-split (%0d of %0d indices)",
                                                                     available, lengths[0]));
    else if (mon_entries[1] - sent_before != available)
      tb_fail($sformatf("tenant 1: %0d entries sent while stalled, %0d indices split", mon_entries[1] - sent_before,
                        available));
    tb_measure_int("sys_mid_bag_indices_before_stall", available);

    phase = "release of tenant 1";
    u_mem.hold_reads = 0;
    finish_tenant(1, 200000);
    expect_idle(4000);
    expect_no_protocol_errors(3);
    link_final_check();
  endtask

  // Windows open and close at random while 1 KiB rows stream, so rows span windows.
  task automatic test_sys_window_mid_row();
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h3600;
    int unsigned closes = 0;
    int unsigned mid_row = 0;
    watchdog_cycles = 600000;
    g_chan[0].u_ctl.window_open_cycles = 40;
    g_chan[0].u_ctl.window_open_jitter = 400;
    g_chan[0].u_ctl.window_gap_cycles = 40;
    link_check = 1;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < 2; t++) setup_tenant(t, t + 1, 4, 8, 16, 64);
    add_table(42, 0, FMT_FP32, 256, dests, 32);
    add_table(43, 1, FMT_FP32, 256, dests, 32);
    queue_round(0, 42, FMT_FP32, 256, 64, 3, 12, 8, tag);
    queue_round(1, 43, FMT_FP32, 256, 64, 3, 12, 8, tag);
    for (int t = 0; t < 2; t++) ring(t);
    for (int t = 0; t < 2; t++) finish_tenant(t, 500000);
    expect_idle(4000);
    foreach (populated[i]) begin
      closes += window_closes[populated[i]];
      mid_row += mid_row_closes[populated[i]];
    end
    tb_measure_int("sys_window_closes", closes);
    tb_measure_int("sys_window_closes_mid_row", mid_row);
    if (mid_row < 10) tb_fail($sformatf("only %0d of %0d window closes fell inside a row", mid_row, closes));
    expect_no_protocol_errors(2);
    link_final_check();
  endtask

  // Small merge and rank slot quotas with long runs. The monitor checks both quotas at every
  // bag start, and every tenant must finish.
  task automatic test_sys_rank_quota();
    int unsigned dests[$] = '{0, 1};
    int unsigned rank_quota[4] = '{1, 1, 2, 4};
    int unsigned merge_quota[4] = '{1, 2, 3, 16};
    int unsigned tag = 16'h3700;
    longint unsigned done_at[4];
    watchdog_cycles = 600000;
    link_check = 1;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < 4; t++) setup_tenant(t, 1 + t, rank_quota[t], 8, merge_quota[t], 32);
    for (int t = 0; t < 4; t++) add_table(44 + t, t, FORMATS[t], 32, dests, 64);
    for (int t = 0; t < 4; t++) queue_round(t, 44 + t, FORMATS[t], 32, 128, 2, 40, t == 3 ? 30 : 10, tag, 0);
    for (int t = 0; t < 4; t++) begin
      ring(t);
      mon_watch_outputs(t);
    end
    for (int t = 0; t < 4; t++) begin
      finish_tenant(t, 500000);
      done_at[t] = cycle;
    end
    expect_idle(4000);
    for (int t = 0; t < 4; t++) begin
      tb_measure_int($sformatf("sys_quota_rank_slots_max_tenant%0d", t), mon_rank_open_max[t]);
      tb_measure_int($sformatf("sys_quota_merge_bags_max_tenant%0d", t), mon_merge_max[t]);
      if (mon_rank_open_max[t] != rank_quota[t] && t < 3)
        tb_fail($sformatf("tenant %0d never used its rank quota of %0d (max %0d)", t, rank_quota[t], mon_rank_open_max[t]));
    end
    expect_no_protocol_errors(4);
    link_final_check();
  endtask

  // TEARDOWN AGAINST ANOTHER TENANT'S CHUNK
  // Abort tenant packets taken at a channel port in a cycle that brings a chunk response of
  // another tenant, counted at the port.
  int unsigned cross_hits;
  int unsigned cross_term_hits;
  int unsigned cross_tenant = NUM_TENANTS;  // tenant whose chunk responses are timed
  longint unsigned cross_first_chunk;  // first and last of them since cross_tenant was set
  longint unsigned cross_last_chunk;
  longint unsigned cross_abort_taken;  // first abort tenant taken since cross_tenant was set

  always @(posedge clk)
    for (int c = 0; c < CHANNELS; c++) begin
      if (ctl_host_rsp_valid[c] && ctl_host_rsp[c].hdr.rsp_type == RSP_CHUNK &&
          32'(ctl_host_rsp[c].hdr.tenant) == cross_tenant) begin
        if (cross_first_chunk == 0) cross_first_chunk = cycle;
        cross_last_chunk = cycle;
      end
      if (host_ctl_req_valid[c] && ctl_host_req_ready[c] && host_ctl_req[c].write &&
          host_ctl_req[c].hdr.pkt_type == PKT_ABORT_TENANT && cross_abort_taken == 0)
        cross_abort_taken = cycle;
      if (host_ctl_req_valid[c] && ctl_host_req_ready[c] && host_ctl_req[c].write &&
          host_ctl_req[c].hdr.pkt_type == PKT_ABORT_TENANT && ctl_host_rsp_valid[c] &&
          ctl_host_rsp[c].hdr.rsp_type == RSP_CHUNK && ctl_host_rsp[c].hdr.tenant != host_ctl_req[c].hdr.tenant) begin
        cross_hits++;
        if (ctl_host_rsp[c].hdr.term) cross_term_hits++;
        $display("%0d chan %0d: abort tenant %0d to rank %0d taken with a chunk of tenant %0d from rank %0d slot %0d%s",
                 cycle, c, host_ctl_req[c].hdr.tenant, host_ctl_req[c].rank, ctl_host_rsp[c].hdr.tenant,
                 ctl_host_rsp[c].rank, ctl_host_rsp[c].hdr.rank_slot, ctl_host_rsp[c].hdr.term ? ", a term" : "");
      end
    end

  // Checks the fetched descriptors of a torn-down tenant, every bag not written aborted by the
  // teardown, and drops the ones not fetched from the model.
  task automatic teardown_check_tenant(int unsigned tenant, ref int unsigned written, ref int unsigned aborted);
    logic [31:0] fetched;
    reg_read(CNMP_SQ_HEAD(tenant), fetched);
    if (fetched > model.expected[tenant].size())
      tb_fail($sformatf("tenant %0d: SQ_HEAD %0d past the %0d descriptors queued", tenant, fetched,
                        model.expected[tenant].size()));
    for (int i = 0; i < model.expected[tenant].size(); i++) begin
      cnmp_desc_expect e = model.expected[tenant][i];
      bit posted = model.mem.read_line(e.cpl_addr)[CPL_W-1] === e.cpl_phase;
      if (i < fetched && !posted)
        tb_fail($sformatf("descriptor %0d of tenant %0d: no completion at teardown done", i, tenant));
      if (i >= fetched && posted) tb_fail($sformatf("descriptor %0d of tenant %0d not fetched, but completed", i, tenant));
      if (i >= fetched || !posted) continue;
      foreach (e.bags[b]) if (!e.bags[b].aborted && !bag_written(e, b)) model.note_bag_abort(e, b, CAUSE_TEARDOWN);
      begin
        string msg = model.check_outputs(e, model.mem, FILL);
        cpl_t want = e.completion();
        if (msg != "") tb_fail($sformatf("tenant %0d desc %0d vectors:\n%s", tenant, i, msg));
        msg = model.check_completion(e, cpl_t'(model.mem.read_line(e.cpl_addr)));
        if (msg != "") tb_fail(msg);
        written += want.bags_written;
        aborted += want.bags_aborted;
      end
    end
    while (model.expected[tenant].size() > fetched) void'(model.expected[tenant].pop_back());
    reg_expect(CNMP_CQ_TAIL(tenant), fetched, $sformatf("CQ_TAIL of tenant %0d", tenant));
    reg_expect(CNMP_BAGS_DONE(tenant), written, $sformatf("BAGS_DONE of tenant %0d", tenant));
    reg_expect(CNMP_BAGS_ABORTED(tenant), aborted, $sformatf("BAGS_ABORTED of tenant %0d", tenant));
  endtask

  // Each trial tears down a fresh tenant with a call of 6 bags of 12 indices in flight, while
  // tenant 15 runs a call of 4 bags of 6 indices on its own FP32 table of dim 16, deterministic
  // in every other trial. The teardown is written 100 to 400 cycles after the two doorbells,
  // and the controller holds each abort tenant for up to meet_cycles until a chunk response of
  // another tenant goes to the host in the same cycle. Tenant 15 must complete exactly in every
  // trial, and only the torn-down tenants may log errors.
  task automatic test_sys_teardown_cross();
    localparam int OTHER = NUM_TENANTS - 1;
    int unsigned trials = OTHER;
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h3E00;
    int unsigned aborted_total = 0;
    int unsigned hit_trials = 0;
    logic [31:0] value;
    if ($value$plusargs("cross_trials=%d", trials) && trials > OTHER) trials = OTHER;
    void'($value$plusargs("cross_meet=%d", g_chan[0].u_ctl.meet_cycles));
    watchdog_cycles = 400000;
    link_check = 1;
    g_chan[0].u_ctl.ready_percent = 100;
    g_chan[0].u_ctl.meet_abort_tenant = 1;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < trials; t++) setup_tenant(t, 1, 2, 8, 16, 32);
    setup_tenant(OTHER, 1, 2, 8, 16, 32);
    for (int t = 0; t < trials; t++) add_table(t, t, FMT_BF16, 64, dests, 32);
    add_table(OTHER, OTHER, FMT_FP32, 16, dests, 32);
    cross_tenant = OTHER;

    for (int trial = 0; trial < trials && fail_count == 0; trial++) begin
      int unsigned delay = trials > 1 ? 100 + 300 * trial / (trials - 1) : 100;
      bit det = trial % 2;
      int unsigned hits_before = cross_hits;
      int unsigned written = 0;
      int unsigned aborted = 0;
      int unsigned lengths[$];
      logic [31:0] indices[$];
      longint unsigned written_at;
      random_bags(6, 12, 64, lengths, indices, 12);
      queue_desc(trial, build_desc(op_e'(trial % 3), FMT_BF16, 0, trial, 64, 16'(tag++), lengths, indices));
      random_bags(4, 6, 64, lengths, indices, 6);
      queue_desc(OTHER, build_desc(det ? OP_SUM : OP_WSUM, FMT_FP32, det, OTHER, 16, 16'(tag++), lengths, indices));
      cross_first_chunk = 0;
      cross_abort_taken = 0;
      ring(trial);
      ring(OTHER);
      repeat (delay) @(posedge clk);

      phase = $sformatf("trial %0d: teardown of tenant %0d", trial, trial);
      written_at = cycle;
      reg_write(CNMP_TCFG(trial), CNMP_TCFG_ENABLE | CNMP_TCFG_TEARDOWN | CNMP_TCFG_WEIGHT(1));
      reg_poll(CNMP_TSTATUS(trial), CNMP_TSTATUS_TEARDOWN_DONE, CNMP_TSTATUS_TEARDOWN_DONE, 20000,
               $sformatf("TSTATUS teardown done of tenant %0d", trial));
      teardown_check_tenant(trial, written, aborted);
      aborted_total += aborted;
      finish_tenant(OTHER, 20000);
      if (cross_hits != hits_before) hit_trials++;
      $display("trial %0d: teardown at %0d cycles, abort tenant taken at %0d, chunks of tenant %0d (%0s) at %0d to %0d, %0d bags of tenant %0d aborted, %0d coincidences",
               trial, delay, longint'(cross_abort_taken) - longint'(written_at), OTHER, det ? "deterministic" : "default",
               longint'(cross_first_chunk) - longint'(written_at), longint'(cross_last_chunk) - longint'(written_at),
               aborted, trial, cross_hits - hits_before);
    end

    phase = "error logs";
    reg_expect(CNMP_ERR_COUNT(OTHER), 0, "ERR_COUNT of tenant 15");
    for (int t = 0; t < trials; t++) begin
      reg_read(CNMP_ERR_CAUSES(t), value);
      if ((value & ~(32'(1) << CAUSE_TEARDOWN | 32'(1) << CAUSE_ABORT)) != 0)
        tb_fail($sformatf("tenant %0d ERR_CAUSES %h, expected teardown only", t, value));
    end
    tb_measure_int("sys_teardown_cross_trials", trials);
    tb_measure_int("sys_teardown_cross_trials_hit", hit_trials);
    tb_measure_int("sys_teardown_cross_hits", cross_hits);
    tb_measure_int("sys_teardown_cross_term_hits", cross_term_hits);
    tb_measure_int("sys_teardown_cross_bags_aborted", aborted_total);
    if (cross_hits == 0) tb_fail("no abort tenant was taken in the cycle of another tenant's chunk response");
    if (cross_term_hits == 0) tb_fail("no abort tenant was taken in the cycle of another tenant's term");
    if (fail_count == 0) begin
      expect_idle(4000);
      expect_no_protocol_errors(NUM_TENANTS);
      link_final_check();
    end
  endtask

  // Rank 0 is reset for 1 to 10 cycles while the host has no work there, so no read is lost
  // and the host finds the reset by a status with tag 0. Each pulse is followed by calls of one
  // to three 24-index bags that stream to both ranks, with status polls every 1 to 3 cycles and
  // the controller ready in every cycle but those before a tag 0 status, which it holds for 12
  // cycles with ready low, so that requests back up, and lets both go together. The
  // tag monitor checks that no instruction, abort or chunk read is presented to rank 0 later
  // than the cycle after that status until link start ends, and every call after the last link
  // start must complete exactly.
  task automatic test_sys_rst_rank_tag();
    int unsigned pulses = 10;
    int unsigned both[$] = '{0, 1};
    int unsigned tag = 16'h3B00;
    logic [15:0] causes = '0;
    int unsigned ups;
    int unsigned aborted;
    longint unsigned start;
    void'($value$plusargs("tag_pulses=%d", pulses));
    watchdog_cycles = 400000;
    link_check = 1;
    tag_check = 1;
    g_chan[0].u_ctl.ready_percent = 100;
    g_chan[0].u_ctl.status_meet_rank = 0;
    bring_up(12'h001, SECOND_RANK);
    causes[CAUSE_LINK] = 1'b1;
    causes[CAUSE_OWNER] = 1'b1;
    causes[CAUSE_BOUNDS] = 1'b1;
    causes[CAUSE_ABORT] = 1'b1;

    // Weight 1, rank quota 2 and 8 mailbox entries at 8t are the rank's reset values.
    for (int t = 0; t < 3; t++) setup_tenant(t, 1, 2, 8, 16, 64);
    for (int t = 0; t < 3; t++) add_table(56 + t, t, FORMATS[t], t == 1 ? 16 : 32, both, 64);
    save_rank_config(0);
    for (int p = 0; p <= pulses; p++) begin
      if (p != 0) begin
        phase = $sformatf("rank 0 quiet before reset pulse %0d", p);
        start = cycle;
        while (cycle - tag_last_request[0] < 32 && cycle - start < 20000) @(posedge clk);
        ups = link_ups[0];
        reset_pulse(0, 0, 0, 1 + p % 10);
        reg_write(CNMP_POLL_INTERVAL, 1 + p % 3);
      end
      for (int t = 0; t < 3; t++)
        for (int i = 0; i < 2; i++) begin
          int unsigned lengths[$];
          logic [31:0] indices[$];
          random_bags($urandom_range(3, 1), 24, 128, lengths, indices, 24);
          queue_desc(t, build_desc(op_e'((t + i + p) % 3), FORMATS[t], 0, 56 + t, t == 1 ? 16 : 32, 16'(tag++),
                                   lengths, indices));
        end
      for (int t = 0; t < 3; t++) ring(t);
      if (p != 0) begin
        phase = $sformatf("link start after reset pulse %0d", p);
        start = cycle;
        while (link_ups[0] == ups && cycle - start < 20000) @(posedge clk);
        if (link_ups[0] == ups) tb_fail($sformatf("no link start within 20000 cycles of reset pulse %0d", p));
      end

      // Bags that touch rank 0 end written or aborted, the others written. A bag rung after a
      // pulse is aborted by the owner check or by the link start, whichever comes first.
      for (int t = 0; t < 3; t++) begin
        settle_tenant(t, 100000, 24'h1, causes, CAUSE_LINK, aborted);
        foreach (model.expected[t][i])
          foreach (model.expected[t][i].bags[b])
            if (model.expected[t][i].bags[b].aborted && bag_touches(model.expected[t][i], b, 24'h1))
              model.expected[t][i].bags[b].cause_mask |= causes;
      end
      if (fail_count != 0) break;
    end
    for (int t = 0; t < 3; t++) finish_tenant(t, 1000);
    expect_idle(4000);
    reg_write(CNMP_POLL_INTERVAL, 16);

    // Every later call completes exactly
    restore_rank_config(0);
    for (int t = 0; t < 3; t++)
      for (int i = 0; i < 2; i++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        random_bags($urandom_range(3, 1), 24, 128, lengths, indices, 24);
        queue_desc(t, build_desc(op_e'((t + i) % 3), FORMATS[t], i, 56 + t, t == 1 ? 16 : 32, 16'(tag++), lengths,
                                 indices));
      end
    for (int t = 0; t < 3; t++) ring(t);
    for (int t = 0; t < 3; t++) finish_tenant(t, 200000);
    expect_idle(4000);
    tb_measure_int("sys_rst_rank_tag_pulses", pulses);
    tb_measure_int("sys_rst_rank_tag_status_events", tag_events);
    tb_measure_int("sys_rst_rank_tag_requests_next_cycle", tag_next_cycle);
    tb_measure_int("sys_rst_rank_tag_requests_late", tag_late);
    if (tag_events < pulses)
      tb_fail($sformatf("%0d statuses with another tag for %0d reset pulses", tag_events, pulses));
    link_final_check();
  endtask

  // TEST PROCESSES
  `CNMP_SYS_TEST("sys_rst_host", test_sys_rst_host())
  `CNMP_SYS_TEST("sys_rst_rank", test_sys_rst_rank())
  `CNMP_SYS_TEST("sys_rst_both", test_sys_rst_both())
  `CNMP_SYS_TEST("sys_rst_rank_tag", test_sys_rst_rank_tag())
  `CNMP_SYS_TEST("sys_teardown", test_sys_teardown(0))
  `CNMP_SYS_TEST("sys_det_teardown", test_sys_teardown(0, 1))
  `CNMP_SYS_TEST("sys_teardown_all", test_sys_teardown(1))
  `CNMP_SYS_TEST("sys_teardown_cross", test_sys_teardown_cross())
  `CNMP_SYS_TEST("sys_det_teardown_all", test_sys_teardown(1, 1))
  `CNMP_SYS_TEST("sys_mid_bag_switch", test_sys_mid_bag_switch())
  `CNMP_SYS_TEST("sys_window_mid_row", test_sys_window_mid_row())
  `CNMP_SYS_TEST("sys_rank_quota", test_sys_rank_quota())
