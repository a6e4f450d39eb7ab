module tb_model_golden;
  import cnmp_pkg::*;
  import cnmp_model_pkg::*;

  typedef logic [1023:0] dline_t;  // 16 doubles

  int unsigned checks;
  int unsigned failures;
  string golden_dir;

  // GOLDEN CASE
  string case_name;
  int unsigned tenant;
  int unsigned op, fmt, det, dim, bag_count, table_id;
  line_t desc_line;
  longint unsigned desc_addr;
  line_t x_line[string];
  line_t det_line[string];
  dline_t f64_line[string];
  dline_t bound_line[string];
  line_t part_line[string];
  int unsigned bag_aborted[int unsigned];
  int unsigned bag_cause[int unsigned];
  int unsigned bag_length[int unsigned];
  int unsigned cpl_fields[4];
  int unsigned dest_used[int unsigned];

  cnmp_system_model sys;

  function automatic string key2(int unsigned a, int unsigned b);
    return $sformatf("%0d.%0d", a, b);
  endfunction

  function automatic string key3(int unsigned a, int unsigned b, int unsigned c);
    return $sformatf("%0d.%0d.%0d", a, b, c);
  endfunction

  function automatic void fail(string what);
    failures++;
    $display("FAIL %s: %s", case_name, what);
  endfunction

  function automatic void expect_pass(string what, string result);
    checks++;
    if (result != "") fail({what, ": ", result});
  endfunction

  function automatic void expect_fail(string what, string result);
    checks++;
    if (result == "") fail({what, ": a wrong value passed the check"});
  endfunction

  function automatic bit same_double(logic [63:0] golden, real value);
    logic [63:0] bits = $realtobits(value);
    if (golden[62:52] == 11'h7FF && golden[51:0] != 0) return bits[62:52] == 11'h7FF && bits[51:0] != 0;
    return bits === golden;
  endfunction

  // LOADING
  task automatic load_case(string path);
    int fd;
    string line, word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    x_line.delete();
    det_line.delete();
    f64_line.delete();
    bound_line.delete();
    part_line.delete();
    bag_aborted.delete();
    bag_cause.delete();
    bag_length.delete();
    dest_used.delete();
    sys = new;

    // Link start at every rank, as the host does before it sends any instruction
    foreach (sys.ranks[d]) begin
      pkt_hdr_t reset_hdr = '0;
      reset_hdr.pkt_type = PKT_RESET_RANK;
      reset_hdr.epoch = 8'h01;
      sys.ranks[d].write_packet(reset_hdr, '0);
    end

    while ($fgets(line, fd) > 0) begin
      int unsigned a, b, c, d;
      logic [31:0] w0, w1, w2;
      longint unsigned addr;
      line_t value;
      dline_t wide;
      if (line.len() == 0 || line.getc(0) == "#") continue;
      void'($sscanf(line, "%s", word));
      case (word)
        "case": void'($sscanf(line, "case %s", case_name));
        "tenant": void'($sscanf(line, "tenant %d", tenant));
        "op": void'($sscanf(line, "op %d fmt %d det %d dim %d bags %d table %d", op, fmt, det, dim,
                            bag_count, table_id));
        "htable": begin
          void'($sscanf(line, "htable %d %h %h", a, w0, w1));
          sys.apb_write(16'('h0800 + 8 * a), w0);
          sys.apb_write(16'('h0804 + 8 * a), w1);
        end
        "pattern": begin
          void'($sscanf(line, "pattern %d %h", a, w0));
          sys.apb_write(16'('h0400 + 4 * a), w0);
        end
        "rtable": begin
          void'($sscanf(line, "rtable %d %d %h %h %h", a, b, w0, w1, w2));
          sys.ranks[a].reg_write(16'h0000, a);
          sys.ranks[a].reg_write(16'('h1000 + 16 * b), w0);
          sys.ranks[a].reg_write(16'('h1004 + 16 * b), w1);
          sys.ranks[a].reg_write(16'('h1008 + 16 * b), w2);
          dest_used[a] = 1;
        end
        "burst": begin
          void'($sscanf(line, "burst %d %h %h", a, b, value));
          sys.ranks[a].dram.write_burst(b, value);
        end
        "ecc": begin
          void'($sscanf(line, "ecc %d %h %d %d", a, b, c, d));
          sys.ranks[a].set_burst_ecc(b, c, d[0]);
        end
        "desc": begin
          void'($sscanf(line, "desc %h %h", desc_addr, desc_line));
          sys.mem.write_line(desc_addr, desc_line);
        end
        "mem": begin
          void'($sscanf(line, "mem %h %h", addr, value));
          sys.mem.write_line(addr, value);
        end
        "x": begin
          void'($sscanf(line, "x %d %d %d %d %h", a, b, c, d, value));
          x_line[$sformatf("%0d.%0d.%0d.%0d", a, b, c, d)] = value;
        end
        "bag": begin
          void'($sscanf(line, "bag %d %d %d %d", a, b, c, d));
          bag_aborted[a] = b;
          bag_cause[a] = c;
          bag_length[a] = d;
        end
        "det": begin
          void'($sscanf(line, "det %d %d %h", a, b, value));
          det_line[key2(a, b)] = value;
        end
        "f64": begin
          void'($sscanf(line, "f64 %d %d %h", a, b, wide));
          f64_line[key2(a, b)] = wide;
        end
        "bound": begin
          void'($sscanf(line, "bound %d %d %h", a, b, wide));
          bound_line[key2(a, b)] = wide;
        end
        "part": begin
          void'($sscanf(line, "part %d %d %d %h", a, b, c, value));
          part_line[key3(a, b, c)] = value;
        end
        "cpl": void'($sscanf(line, "cpl %d %d %d %d", cpl_fields[0], cpl_fields[1], cpl_fields[2],
                             cpl_fields[3]));
        "end": ;
        default: fail({"unknown golden line: ", line});
      endcase
    end
    $fclose(fd);
  endtask

  // ROW DECODE
  task automatic check_rows();
    foreach (x_line[key]) begin
      int unsigned dest, table_n, local_row, chunk;
      byte_vec_t row;
      fp32_vec_t x;
      rank_table_t t;
      void'($sscanf(key, "%d.%d.%d.%d", dest, table_n, local_row, chunk));
      t = sys.ranks[dest].tables[table_n];
      row = sys.ranks[dest].read_row(table_n, local_row);
      x = row_decode(t.fmt, t.dim, 64 * t.row_bursts, row);
      for (int k = 0; k < CHUNK_FP32; k++) begin
        checks++;
        if (x[CHUNK_FP32*chunk+k] !== x_line[key][32*k+:32])
          fail($sformatf("row dest %0d row %0d elem %0d: decode %s, golden %s", dest, local_row,
                         CHUNK_FP32 * chunk + k, fp32_str(x[CHUNK_FP32*chunk+k]),
                         fp32_str(x_line[key][32*k+:32])));
      end
    end
  endtask

  // BAGS AND OUTPUTS
  function automatic fp32_vec_t golden_vector(int unsigned bag);
    fp32_vec_t v = new[dim];
    foreach (v[e]) v[e] = det_line[key2(bag, e / CHUNK_FP32)][32*(e%CHUNK_FP32)+:32];
    return v;
  endfunction

  // A value just outside the default-mode bound, found by stepping away from the chain value.
  function automatic bit outside_bound(cnmp_sum_ref sum_ref, int unsigned e, fp32_t start,
                                       output fp32_t value);
    logic [31:0] step = 1;
    if (fp32_is_nan(start) || fp32_is_inf(start) || sum_ref.count == 0) return 0;
    for (int i = 0; i < 28; i++) begin
      real v;
      value = start[31] ? start - step : start + step;
      v = fp32_to_real(value);
      if (!fp32_is_nan(value) && !fp32_is_inf(value) && value !== sum_ref.reach[e] &&
          (v - sum_ref.sum[e] > sum_ref.bound(e) || sum_ref.sum[e] - v > sum_ref.bound(e)))
        return 1;
      step = step << 1;
    end
    return 0;
  endfunction

  task automatic check_bags(cnmp_desc_expect e);
    checks++;
    if (e.bags.size() != bag_count) fail($sformatf("%0d bags predicted, golden %0d", e.bags.size(), bag_count));
    foreach (e.bags[b]) begin
      cnmp_bag_expect be = e.bags[b];
      checks++;
      if (be.aborted != bag_aborted[b] || (be.aborted && be.cause != bag_cause[b]) || be.length != bag_length[b]) begin
        fail($sformatf("bag %0d: aborted %0d cause %0d length %0d, golden %0d %0d %0d", b, be.aborted,
                       be.cause, be.length, bag_aborted[b], bag_cause[b], bag_length[b]));
        continue;
      end
      if (be.aborted) begin
        fp32_vec_t junk = new[dim];
        expect_fail($sformatf("bag %0d aborted output", b), sys.check_output(e, b, junk));
        continue;
      end

      for (int k = 0; k < dim; k++) begin
        string key = key2(b, k / CHUNK_FP32);
        int unsigned lane = k % CHUNK_FP32;
        checks += 3;
        if (be.det_value[k] !== det_line[key][32*lane+:32])
          fail($sformatf("bag %0d elem %0d: chain %s, golden %s", b, k, fp32_str(be.det_value[k]),
                         fp32_str(det_line[key][32*lane+:32])));
        if (!same_double(f64_line[key][64*lane+:64], be.sum_ref.sum[k]))
          fail($sformatf("bag %0d elem %0d: float64 sum %h, golden %h", b, k,
                         $realtobits(be.sum_ref.sum[k]), f64_line[key][64*lane+:64]));
        if (!same_double(bound_line[key][64*lane+:64], be.sum_ref.bound(k)))
          fail($sformatf("bag %0d elem %0d: bound %h, golden %h", b, k, $realtobits(be.sum_ref.bound(k)),
                         bound_line[key][64*lane+:64]));
      end

      // CHECKER SELF-TEST
      begin
        fp32_vec_t golden = golden_vector(b);
        fp32_vec_t wrong = new[dim];
        fp32_t value;
        expect_pass($sformatf("bag %0d golden output", b), sys.check_output(e, b, golden));
        wrong = golden;
        if (e.desc.det) begin
          wrong[0] = fp32_is_nan(golden[0]) ? 32'h3F80_0000 : golden[0] ^ 32'h1;
          expect_fail($sformatf("bag %0d output one ulp off", b), sys.check_output(e, b, wrong));
        end else begin
          for (int k = 0; k < dim; k++)
            if (outside_bound(be.sum_ref, k, golden[k], value)) begin
              wrong[k] = value;
              expect_fail($sformatf("bag %0d elem %0d output outside the bound", b, k),
                          sys.check_output(e, b, wrong));
              break;
            end
        end
      end
    end
  endtask

  task automatic check_completion(cnmp_desc_expect e);
    cpl_t want = e.completion();
    cpl_t wrong;
    checks++;
    if (want.status != cpl_fields[0] || want.first_cause != cpl_fields[1] ||
        want.bags_written != cpl_fields[2] || want.bags_aborted != cpl_fields[3] || want.phase != 1'b1 ||
        want.tag != e.desc.tag)
      fail($sformatf("completion status %0d cause %0d written %0d aborted %0d phase %0d, golden %0d %0d %0d %0d 1",
                     want.status, want.first_cause, want.bags_written, want.bags_aborted, want.phase,
                     cpl_fields[0], cpl_fields[1], cpl_fields[2], cpl_fields[3]));
    expect_pass("completion", sys.check_completion(e, want));
    wrong = want;
    wrong.bags_written++;
    expect_fail("completion with one more bag written", sys.check_completion(e, wrong));
    wrong = want;
    wrong.phase = ~want.phase;
    expect_fail("completion with the wrong phase", sys.check_completion(e, wrong));
  endtask

  // RANK LEVEL
  // Drives each bag's packets into the rank models and reads every partial or term back.
  task automatic check_ranks(cnmp_desc_expect e);
    int unsigned packets_sent[int unsigned];
    foreach (e.bags[b]) begin
      cnmp_bag_expect be = e.bags[b];
      cnmp_packet_q packets;
      int unsigned slot = b % RANK_SLOTS;
      bit host_abort = 0;
      int unsigned order[$];
      bit seen_dest[int unsigned];
      foreach (be.terms[j]) if (be.terms[j].dest >= NUM_DEST) host_abort = 1;
      if (be.aborted && (be.cause_mask[CAUSE_OFFSETS] || be.cause_mask[CAUSE_BAG_LEN])) host_abort = 1;
      if (host_abort || be.length == 0) continue;

      packets = sys.bag_packets(e, b, slot, b, b % 16);
      foreach (packets[i]) begin
        sys.ranks[packets[i].dest].write_packet(packets[i].hdr, packets[i].payload);
        packets_sent[packets[i].dest]++;
      end
      foreach (be.terms[j]) if (!seen_dest.exists(be.terms[j].dest)) begin
        seen_dest[be.terms[j].dest] = 1;
        order.push_back(be.terms[j].dest);
      end

      foreach (order[r]) begin
        cnmp_rank_model rank = sys.ranks[order[r]];
        status_t st = rank.status();
        checks++;
        if (!st.slot_complete[slot] || st.slot_free[slot])
          fail($sformatf("bag %0d dest %0d: slot %0d not complete", b, order[r], slot));
      end

      if (e.desc.det) check_rank_terms(e, b, slot);
      else check_rank_partials(e, b, slot, order);

      foreach (order[r]) begin
        cnmp_rank_model rank = sys.ranks[order[r]];
        status_t st = rank.status();
        checks++;
        if (!st.slot_free[slot] || st.slot_complete[slot] || !st.tenant_idle[tenant] ||
            st.credits[tenant] != CREDIT_W'(packets_sent[order[r]]))
          fail($sformatf("bag %0d dest %0d: status after the reads, free %0d complete %0d credits %0d/%0d",
                         b, order[r], st.slot_free[slot], st.slot_complete[slot], st.credits[tenant],
                         packets_sent[order[r]]));
        expect_pass($sformatf("bag %0d dest %0d status", b, order[r]), rank.check_status(st));
        st.credits[tenant]++;
        expect_fail($sformatf("bag %0d dest %0d status with a wrong credit", b, order[r]),
                    rank.check_status(st));
      end
    end
  endtask

  task automatic check_rank_partials(cnmp_desc_expect e, int unsigned b, int unsigned slot,
                                     int unsigned order[$]);
    foreach (order[r]) begin
      cnmp_rank_model rank = sys.ranks[order[r]];
      for (int c = 0; c < dim / CHUNK_FP32; c++) begin
        rsp_hdr_t hdr, wrong;
        line_t payload;
        pkt_rd_req_t req;
        string where = $sformatf("bag %0d dest %0d chunk %0d", b, order[r], c);
        req.kind = RD_CHUNK;
        req.rank_slot = RSLOT_W'(slot);
        req.chunk = CHUNK_W'(c);
        checks++;
        if (!rank.chunk_expect(slot, c, hdr, payload)) begin
          fail({where, ": no partial"});
          continue;
        end
        if (hdr.error !== e.bags[b].aborted || hdr.rank_id !== order[r] || hdr.tenant !== tenant ||
            hdr.merge_slot !== b || hdr.gen !== b % 16)
          fail($sformatf("%s: header error %0d rank_id %0d tenant %0d merge_slot %0d gen %0d", where,
                         hdr.error, hdr.rank_id, hdr.tenant, hdr.merge_slot, hdr.gen));
        if (hdr.error && hdr.cause !== e.bags[b].cause)
          fail($sformatf("%s: cause %0d, golden %0d", where, hdr.cause, e.bags[b].cause));
        if (!e.bags[b].aborted) begin
          checks++;
          if (payload !== part_line[key3(b, order[r], c)])
            fail($sformatf("%s: fold %h, golden %h", where, payload, part_line[key3(b, order[r], c)]));
        end
        if (c + 1 < dim / CHUNK_FP32) begin
          wrong = hdr;
          wrong.gen = hdr.gen + 1;
          expect_fail({where, " with a wrong generation"}, rank.check_response(req, wrong, payload));
          wrong = hdr;
          wrong.error = ~hdr.error;
          expect_fail({where, " with a wrong error flag"}, rank.check_response(req, wrong, payload));
        end
        expect_pass(where, rank.check_response(req, hdr, payload));
      end
      begin
        rsp_hdr_t hdr;
        line_t payload;
        checks++;
        if (rank.chunk_expect(slot, 0, hdr, payload) || hdr.rsp_type != RSP_EMPTY)
          fail($sformatf("bag %0d dest %0d: slot still readable after its last chunk", b, order[r]));
      end
    end
  endtask

  // Terms read in index order from the rank that holds each one, then chained as the merge does.
  task automatic check_rank_terms(cnmp_desc_expect e, int unsigned b, int unsigned slot);
    cnmp_bag_expect be = e.bags[b];
    fp32_vec_t sum = new[dim];
    int unsigned seq[int unsigned];
    foreach (be.terms[j]) begin
      cnmp_rank_model rank = sys.ranks[be.terms[j].dest];
      if (!seq.exists(be.terms[j].dest)) seq[be.terms[j].dest] = 0;
      for (int c = 0; c < dim / CHUNK_FP32; c++) begin
        rsp_hdr_t hdr;
        line_t payload;
        pkt_rd_req_t req;
        string where = $sformatf("bag %0d term %0d dest %0d chunk %0d", b, j, be.terms[j].dest, c);
        req.kind = RD_CHUNK;
        req.rank_slot = RSLOT_W'(slot);
        req.chunk = CHUNK_W'(c);
        checks++;
        if (!rank.chunk_expect(slot, c, hdr, payload)) begin
          fail({where, ": no term"});
          continue;
        end
        if (!hdr.term || !hdr.det || hdr.term_seq !== seq[be.terms[j].dest])
          fail($sformatf("%s: term %0d det %0d term_seq %0d", where, hdr.term, hdr.det, hdr.term_seq));
        if (be.terms[j].poison && (!hdr.error || hdr.cause !== be.terms[j].cause))
          fail($sformatf("%s: poisoned term with error %0d cause %0d", where, hdr.error, hdr.cause));
        for (int k = 0; k < CHUNK_FP32; k++) begin
          int unsigned el = CHUNK_FP32 * c + k;
          sum[el] = j == 0 ? payload[32*k+:32] : fp32_add(sum[el], payload[32*k+:32]);
        end
        expect_pass(where, rank.check_response(req, hdr, payload));
      end
      seq[be.terms[j].dest]++;
    end
    if (e.desc.op == OP_MEAN) foreach (sum[k]) sum[k] = fp32_div_len(sum[k], be.length);
    if (!be.aborted) begin
      fp32_vec_t golden = golden_vector(b);
      foreach (sum[k]) begin
        checks++;
        if (sum[k] !== golden[k])
          fail($sformatf("bag %0d elem %0d: chain of rank terms %s, golden %s", b, k, fp32_str(sum[k]),
                         fp32_str(golden[k])));
      end
    end
  endtask

  // DESIGN REVIEW R1
  task automatic check_r1(cnmp_desc_expect e);
    checks++;
    if (e.bags[0].det_value[0] !== 32'h3F80_0000)
      fail($sformatf("R1 chain %s, expected 3f800000", fp32_str(e.bags[0].det_value[0])));
    if (case_name == "r1_one_rank_default") begin
      checks += 2;
      if (part_line[key3(0, 0, 0)][31:0] !== 32'h3F80_0001)
        fail("R1 fold of four copies should give 3f800001");
      if (sys.check_output(e, 0, golden_vector(0)) != "") fail("R1 chain rejected in default mode");
    end
  endtask

  task automatic run_case(string name);
    cnmp_desc_expect e;
    int unsigned failures_before = failures;
    load_case({golden_dir, "/", name, ".txt"});
    check_rows();

    sys.apb_write(16'('h1020 + 'h100 * tenant), 32'(desc_addr));
    sys.apb_write(16'('h1024 + 'h100 * tenant), 32'(desc_addr >> 32));
    sys.apb_write(16'('h1028 + 'h100 * tenant), 0);
    sys.apb_write(16'('h1040 + 'h100 * tenant), 32'h0080_0000);
    sys.apb_write(16'('h1048 + 'h100 * tenant), 2);
    sys.doorbell(tenant, 1);
    checks++;
    if (sys.fetch(tenant) != 1 || sys.expected[tenant].size() != 1) begin
      fail("descriptor not fetched");
      return;
    end
    e = sys.expected[tenant][0];
    checks++;
    if (e.refused || e.desc.dim != dim || e.cpl_addr != 64'h0080_0000) fail("descriptor fields");

    check_bags(e);
    check_completion(e);
    check_ranks(e);
    if (name.substr(0, 2) == "r1_") check_r1(e);
    if (name == "ecc_last_burst_det") begin
      checks += 2;
      if (sys.ranks[0].reg_read(16'('h0200 + 16 * tenant)) != 2) fail("ERR_ECC_CORR of dest 0");
      if (sys.ranks[0].reg_read(16'('h0204 + 16 * tenant)) != 1) fail("ERR_ECC_UNCORR of dest 0");
    end
    $display("%-28s %s", name, failures == failures_before ? "ok" : "FAILED");
  endtask

  initial begin
    string names[$];
    string line, name;
    int fd;
    if (!$value$plusargs("golden=%s", golden_dir)) golden_dir = "dv/tests/cases/golden";
    fd = $fopen({golden_dir, "/index.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/index.txt", golden_dir);
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(line, "%s", name) == 1) names.push_back(name);
    end
    $fclose(fd);

    foreach (names[i]) run_case(names[i]);

    $display("%0d cases, %0d checks, %0d failures", names.size(), checks, failures);
    if (names.size() == 0 || failures != 0) begin
      $display("TEST FAILED");
      $fatal(1, "model_golden failed");
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
