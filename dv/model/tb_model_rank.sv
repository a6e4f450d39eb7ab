module tb_model_rank;
  import cnmp_pkg::*;
  import cnmp_model_pkg::*;

  int unsigned checks;
  int unsigned failures;
  cnmp_rank_model rank;

  function automatic void expect_equal(string what, longint unsigned seen, longint unsigned want);
    checks++;
    if (seen != want) begin
      failures++;
      $display("FAIL %s: expected %0h, seen %0h", what, want, seen);
    end
  endfunction

  function automatic void expect_empty(string what, string result);
    checks++;
    if (result != "") begin
      failures++;
      $display("FAIL %s: %s", what, result);
    end
  endfunction

  // PACKET BUILDERS
  function automatic pkt_hdr_t instr(int unsigned tenant, int unsigned slot, bit first, bit last,
                                     int unsigned count, bit det = 0, int unsigned table_id = 1);
    pkt_hdr_t hdr = '0;
    hdr.pkt_type = PKT_INSTR;
    hdr.tenant = TENANT_W'(tenant);
    hdr.rank_slot = RSLOT_W'(slot);
    hdr.merge_slot = MSLOT_W'(slot + 100);
    hdr.gen = GEN_W'(slot);
    hdr.table_id = TABLE_W'(table_id);
    hdr.det = det;
    hdr.first = first;
    hdr.last = last;
    hdr.count = COUNT_W'(count);
    return hdr;
  endfunction

  function automatic pkt_hdr_t control(pkt_type_e kind, int unsigned tenant = 0, int unsigned slot = 0);
    pkt_hdr_t hdr = '0;
    hdr.pkt_type = kind;
    hdr.tenant = TENANT_W'(tenant);
    hdr.rank_slot = RSLOT_W'(slot);
    return hdr;
  endfunction

  function automatic void reg_packet(bit write, logic [15:0] addr, logic [31:0] data = 0);
    pkt_hdr_t hdr = control(write ? PKT_REG_WR : PKT_REG_RD);
    hdr.reg_addr = addr;
    hdr.reg_data = data;
    rank.write_packet(hdr, '0);
  endfunction

  function automatic line_t rows(int unsigned first_row, int unsigned count);
    line_t payload = '0;
    for (int k = 0; k < count; k++) payload[32*k+:32] = first_row + k;
    return payload;
  endfunction

  function automatic void read_chunk(int unsigned slot, int unsigned chunk, string what);
    rsp_hdr_t hdr;
    line_t payload;
    pkt_rd_req_t req;
    void'(rank.chunk_expect(slot, chunk, hdr, payload));
    req.kind = RD_CHUNK;
    req.rank_slot = RSLOT_W'(slot);
    req.chunk = CHUNK_W'(chunk);
    expect_empty(what, rank.check_response(req, hdr, payload));
  endfunction

  // TABLE SET-UP
  // Table 1 of tenant 2: FP32, dim 32, two bursts per row, 16 rows. Row r holds r+1 in every element.
  function automatic void setup_table();
    reg_packet(1, 16'h1010, {3'b0, 5'd2, 3'b0, 9'd32, 4'(FMT_FP32), 4'd2, 3'b0, 1'b1});
    reg_packet(1, 16'h1014, 32'h40);
    reg_packet(1, 16'h1018, 16);
    for (int r = 0; r < 16; r++) begin
      byte_vec_t row = new[128];
      fp32_t value = cnmp_dpi_u32_to_fp32(r + 1);
      for (int e = 0; e < 32; e++) for (int i = 0; i < 4; i++) row[4*e+i] = value[8*i+:8];
      rank.write_row(1, r, row);
    end
  endfunction

  initial begin
    status_t st;
    rsp_hdr_t hdr;
    line_t payload;
    bit subch;
    logic [2:0] bg;
    logic [1:0] bank;
    logic [15:0] dram_row;
    logic [4:0] col;

    rank = new;

    // RESET VALUES
    expect_equal("RANK_ID", rank.reg_read(16'h0000), 0);
    expect_equal("TIMING0", rank.reg_read(16'h0004), 32'h1B12_0909);
    expect_equal("TIMING1", rank.reg_read(16'h0008), 32'h0302_0302);
    expect_equal("TIMING2", rank.reg_read(16'h000C), 10);
    expect_equal("ADDRMAP", rank.reg_read(16'h0010), 5);
    expect_equal("TENANT_CFG[3]", rank.reg_read(16'h010C), 32'h0818_0201);
    expect_equal("unmapped", rank.reg_read(16'h0014), 0);
    st = rank.status();
    expect_equal("epoch", st.epoch, 0);
    expect_equal("slot_free", st.slot_free, 32'hFFFF_FFFF);
    expect_equal("tenant_idle", st.tenant_idle, 16'hFFFF);

    // REGISTER PACKETS
    reg_packet(1, 16'h0000, 32'h0000_00E7);
    reg_packet(0, 16'h0000);
    st = rank.status();
    expect_equal("RANK_ID masked", st.reg_rd_data, 32'h07);
    expect_equal("reg_rd_addr", st.reg_rd_addr, 16'h0000);
    expect_equal("reg_rd_seq", st.reg_rd_seq, 1);
    reg_packet(1, 16'h0204, 32'h55);
    expect_equal("read-only counter", rank.reg_read(16'h0204), 0);

    // ADDRESS MAP
    rank.burst_location(27'h12_3456, subch, bg, bank, dram_row, col);
    expect_equal("col c=5", col, 27'h12_3456 & 'h1F);
    expect_equal("subch c=5", subch, (27'h12_3456 >> 5) & 1);
    expect_equal("bg c=5", bg, (27'h12_3456 >> 6) & 7);
    expect_equal("bank c=5", bank, (27'h12_3456 >> 9) & 3);
    expect_equal("row c=5", dram_row, 27'h12_3456 >> 11);
    reg_packet(1, 16'h0010, 3);
    rank.burst_location(27'h12_3456, subch, bg, bank, dram_row, col);
    expect_equal("col c=3", col, 27'h12_3456 & 'h7);
    expect_equal("subch c=3", subch, (27'h12_3456 >> 3) & 1);
    expect_equal("row c=3", dram_row, (27'h12_3456 >> 9) & 16'hFFFF);
    reg_packet(1, 16'h0010, 5);

    setup_table();
    expect_equal("TABLE_CFG[1]", rank.reg_read(16'h1010), 32'h0202_0021);

    // LINK TAG 0
    // Instructions are dropped, credited and counted, and aborts change nothing.
    rank.write_packet(instr(11, 12, 1, 1, 2), rows(0, 2));
    rank.write_packet(control(PKT_ABORT_TENANT, 11), '0);
    st = rank.status();
    expect_equal("link tag 0 drop", st.slot_free[12], 1);
    expect_equal("link tag 0 credit", st.credits[11], 1);
    expect_equal("link tag 0 error", rank.reg_read(16'h02BC), 1);
    begin
      pkt_hdr_t start_hdr = control(PKT_RESET_RANK);
      start_hdr.epoch = 8'h33;
      rank.write_packet(start_hdr, '0);
    end
    expect_equal("link start", rank.status().epoch, 8'h33);

    // ONE BAG, FOUR ROWS
    rank.write_packet(instr(2, 0, 1, 1, 4), rows(0, 4));
    st = rank.status();
    expect_equal("slot 0 complete", st.slot_complete[0], 1);
    expect_equal("tenant 2 busy", st.tenant_idle[2], 0);
    expect_equal("credits[2]", st.credits[2], 1);
    void'(rank.chunk_expect(0, 1, hdr, payload));
    expect_equal("sum of rows 1..4", payload[31:0], 32'h4120_0000);
    expect_equal("tags", {hdr.tenant, hdr.merge_slot, hdr.gen, hdr.rank_id}, {4'd2, 8'd100, 4'd0, 5'd7});
    read_chunk(0, 0, "bag 0 chunk 0");
    read_chunk(0, 0, "bag 0 chunk 0 again");
    st = rank.status();
    expect_equal("slot 0 still complete", st.slot_complete[0], 1);
    read_chunk(0, 1, "bag 0 chunk 1");
    st = rank.status();
    expect_equal("slot 0 freed", st.slot_free[0], 1);
    expect_equal("empty after free", rank.chunk_expect(0, 0, hdr, payload), 0);
    expect_equal("empty type", hdr.rsp_type, RSP_EMPTY);

    // END-ONLY BAG
    rank.write_packet(instr(2, 1, 1, 1, 0), '0);
    void'(rank.chunk_expect(1, 0, hdr, payload));
    expect_equal("end-only reads +0.0", payload, 0);
    expect_equal("end-only clean", hdr.error, 0);
    read_chunk(1, 0, "end-only chunk 0");
    read_chunk(1, 1, "end-only chunk 1");

    // PROTOCOL DROPS
    rank.write_packet(instr(2, 2, 1, 0, 1), rows(0, 1));
    rank.write_packet(instr(2, 3, 1, 0, 1), rows(0, 1));
    rank.write_packet(instr(2, 4, 1, 0, 1), rows(0, 1));
    expect_equal("quota drop", rank.reg_read(16'h022C), 1);
    expect_equal("slot 4 unused", rank.status().slot_free[4], 1);
    rank.write_packet(instr(2, 5, 0, 1, 1), rows(0, 1));
    expect_equal("unopened slot drop", rank.reg_read(16'h022C), 2);
    rank.write_packet(instr(5, 3, 0, 1, 1), rows(0, 1));
    expect_equal("other tenant drop", rank.reg_read(16'h025C), 1);
    rank.write_packet(instr(2, 2, 1, 0, 1), rows(0, 1));
    expect_equal("first on a slot in use", rank.reg_read(16'h022C), 3);
    reg_packet(1, 16'h0124, 32'h0000_0201);
    rank.write_packet(instr(9, 9, 1, 1, 1), rows(0, 1));
    expect_equal("depth 0 drop", rank.reg_read(16'h029C), 1);
    expect_equal("credits count drops", rank.status().credits[2], 7);

    // BOUNDS AND OWNER
    rank.write_packet(instr(2, 2, 0, 1, 2), rows(15, 2));
    void'(rank.chunk_expect(2, 0, hdr, payload));
    expect_equal("bounds flag", {hdr.error, hdr.cause}, {1'b1, 4'(CAUSE_BOUNDS)});
    expect_equal("ERR_BOUNDS[2]", rank.reg_read(16'h0228), 1);
    read_chunk(2, 0, "bounds chunk 0");
    read_chunk(2, 1, "bounds chunk 1");

    // ABORT SLOT
    rank.write_packet(control(PKT_ABORT_SLOT, 2, 3), '0);
    expect_equal("aborting slot not free", rank.status().slot_free[3], 0);
    rank.write_packet(instr(2, 3, 0, 0, 3), rows(0, 3));
    rank.write_packet(instr(2, 3, 0, 1, 3), rows(0, 3));
    st = rank.status();
    expect_equal("aborted slot free", st.slot_free[3], 1);
    expect_equal("aborted slot not complete", st.slot_complete[3], 0);
    expect_equal("discards are not drops", rank.reg_read(16'h022C), 3);
    expect_equal("tenant 2 idle", st.tenant_idle[2], 1);
    expect_equal("credits after discards", st.credits[2], 10);

    // ABORT-MARKED BAG END
    begin
      pkt_hdr_t end_hdr = instr(2, 6, 0, 1, 0);
      end_hdr.abort_bag = 1;
      rank.write_packet(instr(2, 6, 1, 0, 2), rows(1, 2));
      rank.write_packet(end_hdr, '0);
      void'(rank.chunk_expect(6, 0, hdr, payload));
      expect_equal("abort mark flag", {hdr.error, hdr.cause}, {1'b1, 4'(CAUSE_ABORT)});
      read_chunk(6, 0, "abort mark chunk 0");
      read_chunk(6, 1, "abort mark chunk 1");
    end

    // DETERMINISTIC TERMS
    rank.write_packet(instr(2, 7, 1, 0, 3, 1), rows(2, 3));
    st = rank.status();
    expect_equal("term_avail while open", st.term_avail[7], 3);
    rank.write_packet(instr(2, 7, 0, 1, 2, 1), rows(9, 2));
    st = rank.status();
    expect_equal("term_avail", st.term_avail[7], 5);
    for (int j = 0; j < 5; j++) begin
      void'(rank.chunk_expect(7, 0, hdr, payload));
      expect_equal($sformatf("term %0d seq", j), hdr.term_seq, j);
      expect_equal($sformatf("term %0d value", j), payload[31:0],
                   cnmp_dpi_u32_to_fp32(j < 3 ? j + 3 : j + 7));
      read_chunk(7, 0, "term chunk 0");
      read_chunk(7, 1, "term chunk 1");
    end
    st = rank.status();
    expect_equal("det slot free", st.slot_free[7], 1);
    expect_equal("det slot not complete", st.slot_complete[7], 0);

    // ABORT TENANT
    rank.write_packet(instr(2, 8, 1, 0, 1), rows(0, 1));
    rank.write_packet(instr(2, 9, 1, 1, 1), rows(0, 1));
    rank.write_packet(control(PKT_ABORT_TENANT, 2), '0);
    st = rank.status();
    expect_equal("abort tenant frees", st.slot_free[9:8], 2'b11);
    expect_equal("abort tenant idle", st.tenant_idle[2], 1);
    expect_equal("uncertain counter floor", rank.reg_read_min(16'h0228), 1);

    // RESET RANK
    rank.write_packet(instr(2, 10, 1, 0, 1), rows(0, 1));
    begin
      pkt_hdr_t reset_hdr = control(PKT_RESET_RANK);
      reset_hdr.epoch = 8'h5A;
      rank.write_packet(reset_hdr, '0);
    end
    st = rank.status();
    expect_equal("epoch", st.epoch, 8'h5A);
    expect_equal("reset rank frees", st.slot_free, 32'hFFFF_FFFF);
    expect_equal("credits keep counting", st.credits[2], 17);
    expect_equal("registers kept", rank.reg_read(16'h0000), 7);
    expect_empty("status check", rank.check_status(st));

    // HARDWARE RESET
    rank.reset();
    st = rank.status();
    expect_equal("reset epoch", st.epoch, 0);
    expect_equal("reset credits", st.credits[2], 0);
    expect_equal("reset table", rank.reg_read(16'h1010), 0);

    foreach (rank.notes[i]) $display("note: %s", rank.notes[i]);
    $display("%0d checks, %0d failures", checks, failures);
    if (failures != 0) begin
      $display("TEST FAILED");
      $fatal(1, "model_rank failed");
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
