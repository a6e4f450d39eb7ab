package cnmp_tb_rank_pkg;
  import cnmp_pkg::*;
  import cnmp_model_pkg::*;
  import cnmp_tb_pkg::*;

  localparam int STORE_ID = 0;

  cnmp_rank_model model;
  cnmp_tb_beat_store store;

  // BAGS
  class cnmp_tb_bag;
    int unsigned id;
    int unsigned tenant;
    int unsigned table_id;
    int unsigned slot;
    int unsigned merge_slot;
    int unsigned gen;
    bit weighted;
    bit det;
    bit abort_mark;  // last packet carries abort_bag
    bit trailing_end;  // rows end without last, then an end-only packet
    bit random_split;  // packets shorter than full
    bit manual;  // read by the test, not by the collector
    bit distinct_rows;  // no other bag reads its rows, so its completion is held against its reads
    logic [LROW_W-1:0] rows[$];
    fp32_t weights[$];

    int unsigned chunks;
    bit started;
    bit sent_all;
    bit reading;
    bit aborted;
    bit abort_queued;  // abort slot queued by the collector
    bit done;
    longint first_cycle;  // edge at which the rank samples the first packet
    longint sent_cycle;  // edge at which the rank samples the last packet
    longint abort_cycle;
    int unsigned reads_in_flight;
    int unsigned last_read_seq;
    int unsigned terms_popped;
    longint unsigned backlog[NUM_SUBCH];  // bursts sent and not yet read when the bag started

    function string describe();
      string flags = "";
      if (weighted) flags = {flags, " weighted"};
      if (det) flags = {flags, " det"};
      if (trailing_end) flags = {flags, " end-only last packet"};
      if (random_split) flags = {flags, " short packets"};
      if (abort_mark) flags = {flags, " abort-marked"};
      return $sformatf("bag %0d (tenant %0d slot %0d table %0d rows %0d%s)", id, tenant, slot, table_id, rows.size(),
                       flags);
    endfunction
  endclass

  // PORT TRAFFIC
  class cnmp_tb_packet;
    pkt_hdr_t hdr;
    line_t payload;
    bit no_room;
    bit sent;
    longint sample_cycle;
    cnmp_tb_bag bag;
  endclass

  typedef enum int {
    READ_PLAIN,  // checked by the caller
    READ_STATUS,
    READ_BAG  // chunk of a bag, checked against the model on arrival
  } read_kind_e;

  class cnmp_tb_read;
    read_kind_e kind;
    pkt_rd_req_t req;
    int unsigned seq;
    longint issue_cycle;  // edge at which the rank samples the request
    bit done;
    bit late_reported;
    rsp_hdr_t hdr;
    line_t payload;
    cnmp_tb_bag bag;
    bit last_of_term;
    bit last_of_bag;
  endclass

  cnmp_tb_packet pkt_queue[$];
  cnmp_tb_read read_queue[$];
  int unsigned read_seq;

  // HOST STATE
  cnmp_tb_bag active[RANK_SLOTS];
  int unsigned slot_pool[NUM_TENANTS][$];
  logic [TENANT_W-1:0] slot_owner[RANK_SLOTS];
  bit slot_owned[RANK_SLOTS];
  logic [CREDIT_W-1:0] queued_count[NUM_TENANTS];  // instruction packets queued or sent, mod 256
  logic [CREDIT_W-1:0] sent_count[NUM_TENANTS];
  logic [CREDIT_W-1:0] credits_seen[NUM_TENANTS];
  status_t last_status;
  int unsigned last_status_seq;
  bit collect_enable = 1;
  bit reread_chunks = 1;
  int unsigned bags_created;
  int unsigned bags_done;
  int unsigned flagged_chunks;  // chunk responses with error set

  // FIRST-BURST ARMING
  bit first_armed[NUM_TENANTS];
  bit first_waiting[NUM_TENANTS];
  longint first_arm_cycle[NUM_TENANTS];
  longint first_latency[NUM_TENANTS][$];

  // EXPECTED READS
  int unsigned reads_due[int unsigned];  // bursts of rows held by live bags, by burst address
  int unsigned reads_optional[int unsigned];  // bursts of rows of aborted bags
  int unsigned reads_seen[int unsigned];
  int unsigned slot_reads[RANK_SLOTS][$];

  // READ TIMING
  longint read_last_cycle[int unsigned];  // latest RD of each burst address
  longint unsigned subch_sent[NUM_SUBCH];  // bursts of rows sent, per subchannel
  longint unsigned subch_read[NUM_SUBCH];
  int unsigned data_latency = 12;  // device read latency, set by the testbench

  // ROW CONTENTS
  bit row_ready[longint unsigned];
  bit specials;  // NaN, infinities and subnormals in row data
  int unsigned table_list[$];
  int unsigned next_base;

  function automatic void init();
    store = dram_store(STORE_ID);
    model = new;
    foreach (slot_owned[s]) slot_owned[s] = 0;
    host_reset();
  endfunction

  // Host and rank state after the rank's rst_n; queued rows become optional reads.
  function automatic void host_reset();
    foreach (active[s]) begin
      if (active[s] != null) begin
        active[s].aborted = 1;
        active[s].done = 1;
      end
      active[s] = null;
      slot_reads[s].delete();
    end
    foreach (slot_pool[t]) slot_pool[t].delete();
    foreach (queued_count[t]) begin
      queued_count[t] = '0;
      sent_count[t] = '0;
      credits_seen[t] = '0;
      first_armed[t] = 0;
      first_waiting[t] = 0;
    end
    foreach (reads_due[addr]) begin
      if (!reads_optional.exists(addr)) reads_optional[addr] = 0;
      reads_optional[addr] += reads_due[addr];
      reads_due[addr] = 0;
    end
    last_status = '0;
    last_status_seq = 0;
  endfunction

  // REGISTER WORDS
  function automatic logic [31:0] tenant_cfg_word(int unsigned weight, int unsigned quota,
                                                  int unsigned mbx_base, int unsigned depth);
    return {8'(depth), 1'b0, 7'(mbx_base), 2'b0, 6'(quota), 4'b0, 4'(weight)};
  endfunction

  function automatic logic [31:0] table_cfg_word(bit valid, int unsigned owner, fmt_e fmt,
                                                 int unsigned dim, int unsigned row_bursts);
    return {3'b0, 5'(row_bursts), 3'b0, 9'(dim), 4'(fmt), 4'(owner), 3'b0, valid};
  endfunction

  function automatic pkt_hdr_t control_hdr(pkt_type_e kind, int unsigned tenant = 0,
                                           int unsigned slot = 0);
    pkt_hdr_t hdr = '0;
    hdr.pkt_type = kind;
    hdr.tenant = TENANT_W'(tenant);
    hdr.rank_slot = RSLOT_W'(slot);
    return hdr;
  endfunction

  // Next free region of burst addresses for a table, with a random gap before it.
  function automatic int unsigned alloc_region(int unsigned bursts, int unsigned align = 1,
                                               int unsigned offset = 0);
    int unsigned base;
    base = next_base + $urandom_range(0, 64);
    if (align > 1) base = (base + align - 1) / align * align + offset;
    next_base = base + bursts + 1;
    return base;
  endfunction

  // RANDOM VALUES
  function automatic logic [31:0] random_fp32();
    int unsigned pick = $urandom_range(0, 99);
    if (specials && pick < 2) return 32'h7F80_0000 | ($urandom & 32'h8000_0000);
    if (specials && pick < 3) return 32'h7F80_0001 + $urandom_range(0, 32'h3F_FFFE);
    if (specials && pick < 6) return $urandom & 32'h807F_FFFF;
    return {1'($urandom), 8'($urandom_range(118, 136)), 23'($urandom)};
  endfunction

  function automatic logic [15:0] random_fp16();
    int unsigned pick = $urandom_range(0, 99);
    if (specials && pick < 2) return 16'h7C00 | 16'($urandom & 32'h8000);
    if (specials && pick < 3) return 16'h7E00;
    if (specials && pick < 6) return 16'($urandom) & 16'h83FF;
    return {1'($urandom), 5'($urandom_range(8, 22)), 10'($urandom)};
  endfunction

  function automatic logic [15:0] random_bf16();
    logic [31:0] value = random_fp32();
    return value[31:16];
  endfunction

  function automatic fp32_t random_weight();
    return {1'($urandom), 8'($urandom_range(125, 128)), 23'($urandom)};
  endfunction

  function automatic byte_vec_t random_row(fmt_e fmt, int unsigned dim, int unsigned row_bytes);
    byte_vec_t row = new[row_bytes];
    foreach (row[i]) row[i] = 8'($urandom);
    for (int e = 0; e < dim; e++) begin
      case (fmt)
        FMT_FP32: begin
          logic [31:0] value = random_fp32();
          for (int i = 0; i < 4; i++) row[4*e+i] = value[8*i+:8];
        end
        FMT_FP16, FMT_BF16: begin
          logic [15:0] value = fmt == FMT_FP16 ? random_fp16() : random_bf16();
          row[2*e] = value[7:0];
          row[2*e+1] = value[15:8];
        end
        default: ;
      endcase
    end
    if (fmt == FMT_INT8) begin
      logic [31:0] scale = {1'b0, 8'($urandom_range(119, 123)), 23'($urandom)};
      logic [31:0] bias = {1'($urandom), 8'($urandom_range(120, 127)), 23'($urandom)};
      if (specials && $urandom_range(0, 19) == 0) scale = 32'h7FC0_0001;
      for (int i = 0; i < 4; i++) begin
        row[row_bytes-8+i] = scale[8*i+:8];
        row[row_bytes-4+i] = bias[8*i+:8];
      end
    end else if (fmt == FMT_INT4) begin
      logic [15:0] scale = {1'b0, 5'($urandom_range(9, 14)), 10'($urandom)};
      logic [15:0] bias = {1'($urandom), 5'($urandom_range(10, 15)), 10'($urandom)};
      row[row_bytes-4] = scale[7:0];
      row[row_bytes-3] = scale[15:8];
      row[row_bytes-2] = bias[7:0];
      row[row_bytes-1] = bias[15:8];
    end
    return row;
  endfunction

  // Writes a row once, into the model image and coded into the device store.
  function automatic void ensure_row(int unsigned table_id, logic [LROW_W-1:0] local_row);
    rank_table_t cfg = model.tables[table_id];
    longint unsigned key = (longint'(table_id) << 32) | longint'(local_row);
    if (!cfg.valid || cfg.row_bursts == 0 || cfg.row_bursts > ROW_BURSTS_MAX || local_row >= cfg.rows ||
        row_ready.exists(key))
      return;
    row_ready[key] = 1;
    model.write_row(table_id, local_row, random_row(cfg.fmt, cfg.dim, 64 * cfg.row_bursts));
    for (int b = 0; b < cfg.row_bursts; b++) begin
      int unsigned addr = model.burst_address(table_id, local_row, b);
      store.write_line(addr, model.dram.read_burst(addr));
    end
  endfunction

  // Row bytes through the model image, for rows that a test writes itself.
  function automatic void write_row_bytes(int unsigned table_id, logic [LROW_W-1:0] local_row,
                                          byte_vec_t row);
    rank_table_t cfg = model.tables[table_id];
    row_ready[(longint'(table_id)<<32)|longint'(local_row)] = 1;
    model.write_row(table_id, local_row, row);
    for (int b = 0; b < cfg.row_bursts; b++) begin
      int unsigned addr = model.burst_address(table_id, local_row, b);
      store.write_line(addr, model.dram.read_burst(addr));
    end
  endfunction

  // BAG CONSTRUCTION
  function automatic cnmp_tb_bag new_bag(int unsigned tenant, int unsigned table_id,
                                         int unsigned count, bit weighted = 0, bit det = 0);
    cnmp_tb_bag bag = new;
    rank_table_t cfg = model.tables[table_id];
    bag.id = bags_created++;
    bag.tenant = tenant;
    bag.table_id = table_id;
    bag.weighted = weighted;
    bag.det = det;
    bag.merge_slot = $urandom_range(0, MERGE_SLOTS - 1);
    bag.gen = $urandom_range(0, 15);
    bag.random_split = $urandom_range(0, 3) == 0;
    bag.chunks = cfg.dim / CHUNK_FP32 == 0 ? 1 : cfg.dim / CHUNK_FP32;
    for (int i = 0; i < count; i++) begin
      logic [LROW_W-1:0] row = cfg.rows == 0 ? 0 : $urandom_range(0, cfg.rows - 1);
      add_row(bag, row);
    end
    return bag;
  endfunction

  function automatic void add_row(cnmp_tb_bag bag, logic [LROW_W-1:0] row);
    ensure_row(bag.table_id, row);
    bag.rows.push_back(row);
    bag.weights.push_back(bag.weighted ? random_weight() : 32'h3F80_0000);
  endfunction

  function automatic void packets_of(cnmp_tb_bag bag, ref cnmp_tb_packet packets[$]);
    int unsigned limit = bag.weighted ? WEIGHTED_ENTRIES : PLAIN_ENTRIES;
    int unsigned total = bag.rows.size();
    int unsigned next = 0;
    packets.delete();
    do begin
      cnmp_tb_packet packet = new;
      int unsigned take = bag.random_split ? $urandom_range(1, limit) : limit;
      if (take > total - next) take = total - next;
      packet.bag = bag;
      packet.payload = '0;
      packet.hdr = control_hdr(PKT_INSTR, bag.tenant, bag.slot);
      packet.hdr.merge_slot = MSLOT_W'(bag.merge_slot);
      packet.hdr.gen = GEN_W'(bag.gen);
      packet.hdr.table_id = TABLE_W'(bag.table_id);
      packet.hdr.weighted = bag.weighted;
      packet.hdr.det = bag.det;
      packet.hdr.first = next == 0;
      packet.hdr.count = COUNT_W'(take);
      for (int k = 0; k < take; k++) begin
        if (bag.weighted) packet.payload[64*k+:64] = {bag.weights[next+k], bag.rows[next+k]};
        else packet.payload[32*k+:32] = bag.rows[next+k];
      end
      next += take;
      packet.hdr.last = next == total && !(bag.trailing_end && total != 0);
      packets.push_back(packet);
    end while (next < total);
    if (bag.trailing_end && total != 0) begin
      cnmp_tb_packet packet = new;
      packet.bag = bag;
      packet.payload = '0;
      packet.hdr = packets[0].hdr;
      packet.hdr.first = 0;
      packet.hdr.count = '0;
      packet.hdr.last = 1;
      packets.push_back(packet);
    end
    packets[packets.size()-1].hdr.abort_bag = bag.abort_mark;
  endfunction

  function automatic int unsigned subchannel_of(int unsigned addr);
    bit subch;
    logic [BG_W-1:0] bg;
    logic [BANK_W-1:0] bank;
    logic [DRAM_ROW_W-1:0] row;
    logic [DRAM_COL_W-1:0] col;
    model.burst_location(addr, subch, bg, bank, row, col);
    return 32'(subch);
  endfunction

  // PACKETS AS THEY ARE WRITTEN
  function automatic void reads_to_optional(int unsigned slot);
    foreach (slot_reads[slot][i]) begin
      int unsigned addr = slot_reads[slot][i];
      if (reads_due[addr] > 0) reads_due[addr]--;
      if (!reads_optional.exists(addr)) reads_optional[addr] = 0;
      reads_optional[addr]++;
    end
    slot_reads[slot].delete();
  endfunction

  function automatic void abort_bag_in(int unsigned slot, longint sample_cycle);
    if (active[slot] != null && !active[slot].aborted) begin
      active[slot].aborted = 1;
      active[slot].abort_cycle = sample_cycle;
    end
  endfunction

  // Applies one packet to the model in the cycle it is driven, and records the reads it causes.
  function automatic void apply_packet(cnmp_tb_packet packet);
    pkt_hdr_t hdr = packet.hdr;
    int unsigned slot = hdr.rank_slot;
    int unsigned tenant = hdr.tenant;

    case (hdr.pkt_type)
      PKT_INSTR: begin
        cnmp_rank_slot model_slot = model.slots[slot];
        slot_phase_e before_phase = model_slot.phase;
        int unsigned before_terms = model_slot.terms.size();
        int unsigned drops = model.err_max[ERR_PROTO][tenant];
        int unsigned first_term;
        model.write_packet(hdr, packet.payload, packet.no_room);
        sent_count[tenant]++;
        if (first_armed[tenant] && hdr.count != 0) begin
          first_armed[tenant] = 0;
          first_waiting[tenant] = 1;
          first_arm_cycle[tenant] = packet.sample_cycle;
        end

        // A first packet for a free slot names its owner for the quota check even when it must
        // be dropped, so that a rank that takes it anyway is caught.
        if (hdr.first && before_phase == SLOT_FREE) begin
          slot_owner[slot] = TENANT_W'(tenant);
          slot_owned[slot] = 1;
        end
        if (model.err_max[ERR_PROTO][tenant] != drops) return;
        if (hdr.first) begin
          slot_reads[slot].delete();
          first_term = 0;
          if (packet.bag != null) begin
            packet.bag.first_cycle = packet.sample_cycle;
            foreach (subch_sent[s]) packet.bag.backlog[s] = subch_sent[s] - subch_read[s];
          end
        end else begin
          if (before_phase == SLOT_ABORTING) return;
          first_term = before_terms;
        end
        for (int j = first_term; j < model_slot.terms.size(); j++) begin
          cnmp_term term = model_slot.terms[j];
          rank_table_t cfg = model.tables[model_slot.table_id];
          if (term.poison && (term.cause == CAUSE_BOUNDS || term.cause == CAUSE_OWNER)) continue;
          for (int b = 0; b < cfg.row_bursts; b++) begin
            int unsigned addr = model.burst_address(model_slot.table_id, term.local_row, b);
            if (!reads_due.exists(addr)) reads_due[addr] = 0;
            reads_due[addr]++;
            slot_reads[slot].push_back(addr);
            subch_sent[subchannel_of(addr)]++;
          end
        end
      end
      PKT_ABORT_SLOT: begin
        if (model.slots[slot].phase != SLOT_FREE && model.slots[slot].tenant == tenant) begin
          reads_to_optional(slot);
          abort_bag_in(slot, packet.sample_cycle);
        end
        model.write_packet(hdr, packet.payload);
      end
      PKT_ABORT_TENANT: begin
        foreach (model.slots[s])
          if (model.slots[s].phase != SLOT_FREE && model.slots[s].tenant == tenant) begin
            reads_to_optional(s);
            abort_bag_in(s, packet.sample_cycle);
          end
        model.write_packet(hdr, packet.payload);
      end
      PKT_RESET_RANK: begin
        foreach (model.slots[s]) begin
          reads_to_optional(s);
          abort_bag_in(s, packet.sample_cycle);
        end
        model.write_packet(hdr, packet.payload);
      end
      default: model.write_packet(hdr, packet.payload);
    endcase
  endfunction

  // CREDITS
  function automatic int unsigned credits_free(int unsigned tenant);
    int unsigned depth = model.tenant_cfg[tenant].mbx_depth;
    int unsigned held = 32'(CREDIT_W'(queued_count[tenant] - credits_seen[tenant]));
    return held >= depth ? 0 : depth - held;
  endfunction

  // RESPONSES
  function automatic void issue_read(cnmp_tb_read rec);
    rec.seq = ++read_seq;
    if (rec.bag != null) begin
      rec.bag.reads_in_flight++;
      rec.bag.last_read_seq = rec.seq;
    end
    read_queue.push_back(rec);
  endfunction

  function automatic void issue_status_read();
    cnmp_tb_read rec = new;
    rec.kind = READ_STATUS;
    rec.req = '0;
    rec.req.kind = RD_STATUS;
    issue_read(rec);
  endfunction

  function automatic void issue_chunk_read(cnmp_tb_bag bag, int unsigned chunk, bit last_of_term,
                                           bit last_of_bag);
    cnmp_tb_read rec = new;
    rec.kind = READ_BAG;
    rec.req.kind = RD_CHUNK;
    rec.req.rank_slot = RSLOT_W'(bag.slot);
    rec.req.chunk = CHUNK_W'(chunk);
    rec.bag = bag;
    rec.last_of_term = last_of_term;
    rec.last_of_bag = last_of_bag;
    issue_read(rec);
  endfunction

  // Chunks of one partial or term, the last chunk last, sometimes one read twice.
  function automatic void issue_vector_reads(cnmp_tb_bag bag, bit last_of_bag);
    int unsigned order[$];
    for (int c = 0; c < bag.chunks - 1; c++) order.push_back(c);
    order.shuffle();
    if (reread_chunks && bag.chunks > 1 && $urandom_range(0, 3) == 0)
      order.push_back($urandom_range(0, bag.chunks - 2));
    foreach (order[i]) issue_chunk_read(bag, order[i], 0, 0);
    issue_chunk_read(bag, bag.chunks - 1, 1, last_of_bag);
  endfunction

  function automatic void finish_bag(cnmp_tb_bag bag);
    if (active[bag.slot] == bag) begin
      active[bag.slot] = null;
      slot_reads[bag.slot].delete();
      slot_pool[bag.tenant].push_back(bag.slot);
    end
    bag.done = 1;
    bags_done++;
  endfunction

  // Which term of the slot, if any, holds the values a wrong chunk returned.
  function automatic void explain_chunk(cnmp_tb_bag bag, cnmp_tb_read rec);
    cnmp_rank_slot slot = model.slots[bag.slot];
    for (int k = 0; k < CHUNK_FP32; k += 5) begin
      fp32_t seen = rec.payload[32*k+:32];
      int unsigned e = CHUNK_FP32 * rec.req.chunk + k;
      foreach (slot.terms[j])
        foreach (slot.terms[j].p[f])
          if (slot.terms[j].p[f] == seen)
            $display("  element %0d seen %08h is term %0d element %0d (head %0d, popped %0d)", e, seen, j, f,
                     slot.popped, slot.popped);
    end
  endfunction

  function automatic void on_chunk(cnmp_tb_read rec);
    cnmp_tb_bag bag = rec.bag;
    string msg;
    bag.reads_in_flight--;
    if (rec.hdr.rsp_type == RSP_CHUNK && rec.hdr.error) flagged_chunks++;

    // The model compares the data of a deterministic term that is flagged only by the bag's abort
    // mark. The host discards such a bag, so only its tags and flags are compared here.
    if (rec.hdr.rsp_type == RSP_CHUNK && rec.hdr.error && model.slots[bag.slot].det &&
        model.slots[bag.slot].abort_marked) begin
      rsp_hdr_t want_hdr;
      line_t want_payload;
      if (model.chunk_expect(bag.slot, rec.req.chunk, want_hdr, want_payload)) rec.payload = want_payload;
    end
    // A one-row default bag touches copy 0 only, which a chunk returns as it is.
    if (rec.hdr.rsp_type == RSP_CHUNK && !rec.hdr.error && !bag.aborted && !bag.det &&
        model.slots[bag.slot].phase == SLOT_DONE && model.slots[bag.slot].terms.size() == 1 &&
        !model.slots[bag.slot].terms[0].poison) begin
      cnmp_term term = model.slots[bag.slot].terms[0];
      for (int k = 0; k < CHUNK_FP32; k++) begin
        int unsigned e = CHUNK_FP32 * rec.req.chunk + k;
        if (e < term.p.size() && rec.payload[32*k+:32] !== term.p[e]) begin
          tb_fail($sformatf("%s: one-row chunk %0d element %0d expected %08h exactly, seen %08h", bag.describe(),
                            rec.req.chunk, e, term.p[e], rec.payload[32*k+:32]));
          break;
        end
      end
    end
    msg = model.check_response(rec.req, rec.hdr, rec.payload, !bag.aborted);
    if (msg != "") begin
      tb_fail($sformatf("%s: %s", bag.describe(), msg));
      if (verbose) explain_chunk(bag, rec);
    end
    if (bag.aborted || bag.done) return;

    // An empty answer leaves the slot as it was, so the collector reads it again later.
    if (rec.hdr.rsp_type != RSP_CHUNK) begin
      bag.reading = 0;
      return;
    end

    // No read frees a slot whose table is not valid, so the bag is given up with abort slot, as
    // the host does on a flagged chunk.
    if (!model.sized(model.slots[bag.slot])) begin
      if (!bag.abort_queued) begin
        cnmp_tb_packet packet = new;
        packet.hdr = control_hdr(PKT_ABORT_SLOT, bag.tenant, bag.slot);
        pkt_queue.push_back(packet);
        bag.abort_queued = 1;
      end
      return;
    end
    if (rec.last_of_term) bag.terms_popped++;
    if (!bag.det && rec.last_of_bag) finish_bag(bag);
  endfunction

  // A slot that shows complete, or its last term ready, must have had every burst of its rows read
  // since its first packet and the data returned before the status read.
  function automatic void check_reads_before(cnmp_tb_bag bag, cnmp_tb_read rec);
    foreach (slot_reads[bag.slot][i]) begin
      int unsigned addr = slot_reads[bag.slot][i];
      if (!read_last_cycle.exists(addr) || read_last_cycle[addr] < bag.first_cycle) begin
        tb_fail($sformatf("%s: status at cycle %0d shows the slot complete before %s was read", bag.describe(),
                          rec.issue_cycle, read_place(addr)));
        return;
      end
      if (read_last_cycle[addr] + data_latency + 1 >= rec.issue_cycle) begin
        tb_fail($sformatf("%s: status at cycle %0d shows the slot complete, %s read at cycle %0d", bag.describe(),
                          rec.issue_cycle, read_place(addr), read_last_cycle[addr]));
        return;
      end
    end
  endfunction

  // Reads every slot that a status shows ready. A slot is looked at only with a status
  // requested after its own last read, so that the status already reflects that read.
  function automatic void collect(status_t st, cnmp_tb_read rec);
    for (int s = 0; s < RANK_SLOTS; s++) begin
      cnmp_tb_bag bag = active[s];
      if (bag == null || (bag.manual && !bag.aborted) || bag.reads_in_flight != 0 || rec.seq <= bag.last_read_seq) continue;

      if (bag.aborted) begin
        if (bag.sent_all && st.slot_free[s] && rec.issue_cycle > bag.abort_cycle) finish_bag(bag);
        continue;
      end

      if (bag.det) begin
        int unsigned avail = st.term_avail[s];
        int unsigned left = bag.rows.size() - bag.terms_popped;
        // A deterministic slot is given out again only once a status after its last packet and
        // its last pop shows it free, because the rank frees it only when both have been handled.
        if (bag.terms_popped == bag.rows.size()) begin
          if (bag.sent_all && st.slot_free[s] && rec.issue_cycle > bag.sent_cycle) finish_bag(bag);
          continue;
        end
        if (avail > left) tb_fail($sformatf("%s: status shows %0d terms, %0d left", bag.describe(), avail, left));
        if (avail > left) avail = left;
        if (avail == left && avail != 0 && bag.distinct_rows) check_reads_before(bag, rec);
        for (int j = 0; j < avail; j++) issue_vector_reads(bag, j == avail - 1 && avail == left);
        continue;
      end

      if (!st.slot_complete[s]) continue;
      if (!bag.sent_all || rec.issue_cycle <= bag.sent_cycle) begin
        tb_fail($sformatf("%s: slot complete before its last packet was written", bag.describe()));
        continue;
      end
      if (bag.reading) continue;
      if (bag.distinct_rows) check_reads_before(bag, rec);
      bag.reading = 1;
      issue_vector_reads(bag, 1);
    end
  endfunction

  function automatic void on_status(cnmp_tb_read rec);
    status_t st = status_t'(rec.payload);
    if (verbose)
      $display("%0d status complete %08h free %08h idle %04h empty %04h", cycle, st.slot_complete, st.slot_free,
               st.tenant_idle, st.fifo_empty);
    if (rec.hdr.rsp_type !== RSP_STATUS || rec.hdr.rank_id !== model.rank_id)
      tb_fail($sformatf("status read answered with rsp_type %0d rank_id %0d, expected 1 and %0d",
                        rec.hdr.rsp_type, rec.hdr.rank_id, model.rank_id));
    for (int t = 0; t < NUM_TENANTS; t++) begin
      int unsigned returned = 32'(CREDIT_W'(st.credits[t] - credits_seen[t]));
      int unsigned held = 32'(CREDIT_W'(sent_count[t] - credits_seen[t]));
      if (returned > held)
        tb_fail($sformatf("tenant %0d: status returns %0d credits with %0d packets held", t, returned, held));
      else credits_seen[t] = st.credits[t];
    end
    last_status = st;
    last_status_seq = rec.seq;
    if (collect_enable) collect(st, rec);
  endfunction

  function automatic void on_response(cnmp_tb_read rec);
    case (rec.kind)
      READ_STATUS: on_status(rec);
      READ_BAG: on_chunk(rec);
      default: ;
    endcase
  endfunction

  // State of the host side, printed when a test hangs.
  longint last_command_cycle[NUM_SUBCH];

  function automatic void dump_state();
    $display("last command on subchannel 0 at cycle %0d, subchannel 1 at cycle %0d", last_command_cycle[0],
             last_command_cycle[1]);
    $display("host state: %0d packets and %0d reads queued, last status #%0d complete %08h free %08h idle %04h empty %04h",
             pkt_queue.size(), read_queue.size(), last_status_seq, last_status.slot_complete, last_status.slot_free,
             last_status.tenant_idle, last_status.fifo_empty);
    foreach (active[s])
      if (active[s] != null)
        $display("  slot %0d: %s sent %0d reading %0d aborted %0d in flight %0d terms %0d/%0d avail %0d model phase %s",
                 s, active[s].describe(), active[s].sent_all, active[s].reading, active[s].aborted,
                 active[s].reads_in_flight, active[s].terms_popped, active[s].rows.size(), last_status.term_avail[s],
                 model.slots[s].phase.name());
    begin
      int unsigned missing = 0;
      foreach (reads_due[addr]) begin
        int unsigned seen = reads_seen.exists(addr) ? reads_seen[addr] : 0;
        if (seen < reads_due[addr]) begin
          if (missing < 8) $display("  not yet read: %s", read_place(addr));
          missing++;
        end
      end
      $display("  %0d bursts of live rows not yet read", missing);
    end
    foreach (active[s])
      if (active[s] != null) begin
        rank_table_t cfg = model.tables[active[s].table_id];
        $display("  table %0d: owner %0d %s dim %0d row bursts %0d rows %0d base %0h", active[s].table_id, cfg.owner,
                 cfg.fmt.name(), cfg.dim, cfg.row_bursts, cfg.rows, cfg.base);
      end
    for (int t = 0; t < NUM_TENANTS; t++)
      if (32'(CREDIT_W'(queued_count[t] - credits_seen[t])) != 0)
        $display("  tenant %0d: %0d packets held, %0d credits free, %0d slots in pool", t,
                 32'(CREDIT_W'(queued_count[t] - credits_seen[t])), credits_free(t), slot_pool[t].size());
  endfunction

  // READ INVARIANTS
  // Table and row that hold a burst address, over the tables the test configured.
  function automatic bit map_burst(int unsigned addr, output int unsigned table_id,
                                   output int unsigned tenant, output logic [LROW_W-1:0] row,
                                   output int unsigned burst);
    table_id = 0;
    tenant = 0;
    row = 0;
    burst = 0;
    foreach (table_list[i]) begin
      rank_table_t cfg = model.tables[table_list[i]];
      longint unsigned span = longint'(cfg.rows) * cfg.row_bursts;
      if (cfg.row_bursts != 0 && addr >= cfg.base && longint'(addr) < longint'(cfg.base) + span) begin
        table_id = table_list[i];
        tenant = cfg.owner;
        row = LROW_W'((addr - cfg.base) / cfg.row_bursts);
        burst = (addr - cfg.base) % cfg.row_bursts;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic string read_place(int unsigned addr);
    int unsigned table_id, tenant, burst;
    logic [LROW_W-1:0] row;
    if (!map_burst(addr, table_id, tenant, row, burst)) return $sformatf("burst %0h (outside every table)", addr);
    return $sformatf("burst %0h (table %0d of tenant %0d, row %0d, burst %0d)", addr, table_id, tenant, row, burst);
  endfunction

  // Counts one RD and returns a message when no live or aborted row explains it.
  function automatic string note_read(int unsigned addr);
    int unsigned allowed = 0;
    int unsigned table_id, tenant, burst;
    logic [LROW_W-1:0] row;
    if (!reads_seen.exists(addr)) reads_seen[addr] = 0;
    reads_seen[addr]++;
    read_last_cycle[addr] = longint'(cycle);
    subch_read[subchannel_of(addr)]++;
    if (reads_due.exists(addr)) allowed += reads_due[addr];
    if (reads_optional.exists(addr)) allowed += reads_optional[addr];
    if (!map_burst(addr, table_id, tenant, row, burst)) return {"RD of ", read_place(addr)};
    if (row >= model.tables[table_id].rows) return {"RD past the table bound at ", read_place(addr)};
    if (reads_seen[addr] > allowed)
      return $sformatf("RD number %0d of %s, only %0d rows sent hold it", reads_seen[addr], read_place(addr), allowed);
    return "";
  endfunction

  // Every burst of a live row was read at least once per row, and none more often than sent.
  function automatic int unsigned check_reads();
    int unsigned errors = 0;
    foreach (reads_due[addr]) begin
      int unsigned seen = reads_seen.exists(addr) ? reads_seen[addr] : 0;
      int unsigned optional = reads_optional.exists(addr) ? reads_optional[addr] : 0;
      if (seen < reads_due[addr] || seen > reads_due[addr] + optional) begin
        if (errors < 10)
          tb_fail($sformatf("%s read %0d times, rows sent hold it %0d times (%0d more of aborted bags)",
                            read_place(addr), seen, reads_due[addr], optional));
        errors++;
      end
    end
    foreach (reads_seen[addr])
      if (!reads_due.exists(addr) && !reads_optional.exists(addr)) begin
        if (errors < 10) tb_fail($sformatf("%s read but never sent", read_place(addr)));
        errors++;
      end
    return errors;
  endfunction

endpackage
