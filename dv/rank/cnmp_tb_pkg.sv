package cnmp_tb_pkg;
  import cnmp_pkg::*;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [BURST_CYCLES*DRAM_DATA_W-1:0] coded_burst_t;  // beat i at [40i +: 40]

  // RUN STATE
  longint unsigned cycle;  // rising edges since time 0
  int unsigned fail_count;
  bit verbose;  // +verbose prints every packet and response
  string first_failure = "";

  function automatic void tb_fail(string msg);
    if (fail_count == 0) first_failure = msg;
    fail_count++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void tb_measure(string name, real value);
    $display("MEASURE %s %0.4f", name, value);
  endfunction

  function automatic void tb_measure_int(string name, longint value);
    $display("MEASURE %s %0d", name, value);
  endfunction

  // HSIAO (39,32) ENCODER
  // Check bits fed by each data bit, typed from the Hsiao matrix of the arithmetic and ECC note
  localparam int HSIAO_CHECKS[32][3] = '{
      '{0, 1, 2}, '{0, 1, 3}, '{0, 1, 4}, '{0, 1, 6}, '{0, 2, 3}, '{0, 2, 4}, '{0, 2, 5}, '{0, 2, 6},
      '{0, 3, 4}, '{0, 3, 5}, '{0, 3, 6}, '{0, 4, 5}, '{0, 4, 6}, '{0, 5, 6}, '{1, 2, 3}, '{1, 2, 4},
      '{1, 2, 5}, '{1, 2, 6}, '{1, 3, 4}, '{1, 3, 5}, '{1, 3, 6}, '{1, 4, 5}, '{1, 4, 6}, '{1, 5, 6},
      '{2, 3, 4}, '{2, 3, 5}, '{2, 4, 5}, '{2, 4, 6}, '{2, 5, 6}, '{3, 4, 5}, '{3, 4, 6}, '{3, 5, 6}
  };

  function automatic logic [6:0] hsiao_column(int unsigned data_bit);
    logic [6:0] column = '0;
    for (int k = 0; k < 3; k++) column[HSIAO_CHECKS[data_bit][k]] = 1'b1;
    return column;
  endfunction

  function automatic logic [6:0] hsiao_check(logic [BEAT_DATA_W-1:0] data);
    logic [6:0] check = '0;
    for (int d = 0; d < BEAT_DATA_W; d++) if (data[d]) check ^= hsiao_column(d);
    return check;
  endfunction

  function automatic beat_t hsiao_beat(logic [BEAT_DATA_W-1:0] data);
    return {1'b0, hsiao_check(data), data};
  endfunction

  // The typed table must be the weight-3 columns in lexicographic order without the three
  // left out, with every check bit covering 13 or 14 data bits.
  function automatic string hsiao_self_check();
    int unsigned next = 0;
    int unsigned coverage[7];
    for (int a = 0; a < 7; a++)
      for (int b = a + 1; b < 7; b++)
        for (int c = b + 1; c < 7; c++) begin
          if ((a == 0 && b == 1 && c == 5) || (a == 2 && b == 3 && c == 6) ||
              (a == 4 && b == 5 && c == 6))
            continue;
          if (next >= 32) return "more than 32 columns";
          if (HSIAO_CHECKS[next][0] != a || HSIAO_CHECKS[next][1] != b || HSIAO_CHECKS[next][2] != c)
            return $sformatf("data bit %0d column differs from the lexicographic order", next);
          next++;
        end
    foreach (coverage[i]) coverage[i] = 0;
    for (int d = 0; d < 32; d++) for (int k = 0; k < 3; k++) coverage[HSIAO_CHECKS[d][k]]++;
    foreach (coverage[i]) if (coverage[i] < 13 || coverage[i] > 14) return $sformatf("check bit %0d covers %0d", i, coverage[i]);
    return next == 32 ? "" : "fewer than 32 columns";
  endfunction

  // Classifies a flip pattern of one stored beat: 0 none, 1 corrected, 2 uncorrectable.
  // Bit 39 is outside the code and ignored by the reader.
  function automatic int unsigned flip_class(beat_t flips);
    int unsigned count = $countones(flips[BEAT_W-2:0]);
    return count >= 2 ? 2 : count;
  endfunction

  // CODED DRAM CONTENTS
  // One store per rank, shared by the devices of its two subchannels and keyed by burst address.
  class cnmp_tb_beat_store;
    coded_burst_t bursts[int unsigned];
    beat_t flips[int unsigned][int unsigned];  // by burst address and beat, since the last write
    int unsigned rd_counts[int unsigned];  // RD commands by burst address

    function void write_line(int unsigned addr, logic [PAYLOAD_W-1:0] line);
      coded_burst_t coded;
      for (int i = 0; i < 2 * BEATS_PER_CYCLE; i++) coded[BEAT_W*i+:BEAT_W] = hsiao_beat(line[32*i+:32]);
      bursts[addr] = coded;
      if (flips.exists(addr)) flips.delete(addr);
    endfunction

    function coded_burst_t read(int unsigned addr);
      if (bursts.exists(addr)) return bursts[addr];
      return '0;
    endfunction

    function void count_rd(int unsigned addr);
      if (rd_counts.exists(addr)) rd_counts[addr]++;
      else rd_counts[addr] = 1;
    endfunction

    // RD commands to bursts first to last, both included
    function longint unsigned rd_count_range(int unsigned first, int unsigned last);
      longint unsigned total = 0;
      foreach (rd_counts[addr]) if (addr >= first && addr <= last) total += rd_counts[addr];
      return total;
    endfunction

    function void flip(int unsigned addr, int unsigned beat, beat_t mask);
      coded_burst_t coded = read(addr);
      coded[BEAT_W*beat+:BEAT_W] ^= mask;
      bursts[addr] = coded;
      if (flips.exists(addr) && flips[addr].exists(beat)) flips[addr][beat] ^= mask;
      else flips[addr][beat] = mask;
    endfunction

    // Beats of a burst that the reader must correct, and whether one is uncorrectable
    function void flip_summary(int unsigned addr, output int unsigned corrected, output bit uncorrectable);
      corrected = 0;
      uncorrectable = 0;
      if (!flips.exists(addr)) return;
      foreach (flips[addr][beat]) begin
        int unsigned kind = flip_class(flips[addr][beat]);
        if (kind == 1) corrected++;
        if (kind == 2) uncorrectable = 1;
      end
    endfunction
  endclass

  cnmp_tb_beat_store stores[int unsigned];

  function automatic cnmp_tb_beat_store dram_store(int unsigned id);
    if (!stores.exists(id)) stores[id] = new;
    return stores[id];
  endfunction

  // Burst address of a DRAM location under col_bits c
  function automatic int unsigned burst_address_of(int unsigned col_bits, bit subch,
                                                   logic [BG_W-1:0] bg, logic [BANK_W-1:0] bank,
                                                   logic [DRAM_ROW_W-1:0] row,
                                                   logic [DRAM_COL_W-1:0] col);
    int unsigned c = col_bits;
    longint unsigned addr;
    addr = (longint'(col) & ((64'd1 << c) - 1)) | (longint'(subch) << c) | (longint'(bg) << (c + 1)) |
        (longint'(bank) << (c + 4)) | (longint'(row) << (c + 6));
    return int'(addr % (64'd1 << BURST_ADDR_W));
  endfunction

endpackage
