package cnmp_model_pkg;
  import cnmp_pkg::*;

  // TYPES
  typedef logic [FP32_W-1:0] fp32_t;
  typedef fp32_t fp32_vec_t[];
  typedef real real_vec_t[];
  typedef byte unsigned byte_vec_t[];
  typedef logic [PAYLOAD_W-1:0] line_t;

  localparam fp32_t FP32_CANON_NAN = 32'h7FC0_0000;
  localparam fp32_t FP32_POS_INF = 32'h7F80_0000;
  localparam fp32_t FP32_NEG_INF = 32'hFF80_0000;
  localparam real TWO_M24 = 5.9604644775390625e-08;
  localparam real TWO_M150 = 7.006492321624085e-46;
  localparam real FP32_MAX_REAL = 3.4028234663852886e+38;
  localparam int ROW_BURSTS_MAX = 16;  // TABLE_CFG row bursts hold up to 31

  // C FLOAT ARITHMETIC
  import "DPI-C" pure function int unsigned cnmp_dpi_fp32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" pure function int unsigned cnmp_dpi_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" pure function int unsigned cnmp_dpi_fp32_fma(
    input int unsigned a,
    input int unsigned b,
    input int unsigned c
  );
  import "DPI-C" pure function int unsigned cnmp_dpi_fp32_div(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" pure function int unsigned cnmp_dpi_u32_to_fp32(input int unsigned n);
  import "DPI-C" pure function real cnmp_dpi_fp32_to_real(input int unsigned a);

  // FP32 HELPERS
  function automatic bit fp32_is_nan(fp32_t a);
    return a[30:23] == 8'hFF && a[22:0] != 23'd0;
  endfunction

  function automatic bit fp32_is_inf(fp32_t a);
    return a[30:0] == FP32_POS_INF[30:0];
  endfunction

  function automatic fp32_t fp32_canon(fp32_t a);
    return fp32_is_nan(a) ? FP32_CANON_NAN : a;
  endfunction

  function automatic fp32_t fp32_add(fp32_t a, fp32_t b);
    return cnmp_dpi_fp32_add(a, b);
  endfunction

  function automatic fp32_t fp32_mul(fp32_t a, fp32_t b);
    return cnmp_dpi_fp32_mul(a, b);
  endfunction

  function automatic fp32_t fp32_dequant(fp32_t scale, int unsigned q, fp32_t bias);
    return cnmp_dpi_fp32_fma(scale, cnmp_dpi_u32_to_fp32(q), bias);
  endfunction

  // An empty bag gives +0.0 for every op, MEAN included.
  function automatic fp32_t fp32_div_len(fp32_t sum, int unsigned len);
    if (len == 0) return 32'h0;
    return cnmp_dpi_fp32_div(sum, cnmp_dpi_u32_to_fp32(len));
  endfunction

  function automatic real fp32_to_real(fp32_t a);
    return cnmp_dpi_fp32_to_real(a);
  endfunction

  function automatic fp32_t fp16_to_fp32(logic [15:0] h);
    logic [4:0] exponent;
    logic [9:0] mantissa;
    int lead;
    exponent = h[14:10];
    mantissa = h[9:0];
    if (exponent == 5'h1F) return mantissa != 0 ? FP32_CANON_NAN : {h[15], 31'h7F80_0000};
    if (exponent != 0) return {h[15], 8'(exponent + 8'd112), mantissa, 13'd0};
    if (mantissa == 0) return {h[15], 31'd0};

    lead = 0;
    for (int i = 0; i < 10; i++) if (mantissa[i]) lead = i;
    return {h[15], 8'(103 + lead), 23'((23'(mantissa) << (23 - lead)) & 23'h7F_FFFF)};
  endfunction

  function automatic fp32_t bf16_to_fp32(logic [15:0] b);
    return fp32_canon({b, 16'd0});
  endfunction

  function automatic string fp32_str(fp32_t a);
    return $sformatf("%08h (%g)", a, fp32_to_real(a));
  endfunction

  // ROW DECODE
  function automatic logic [15:0] le16(byte_vec_t data, int unsigned offset);
    return {data[offset+1], data[offset]};
  endfunction

  function automatic logic [31:0] le32(byte_vec_t data, int unsigned offset);
    return {data[offset+3], data[offset+2], data[offset+1], data[offset]};
  endfunction

  function automatic void row_params(fmt_e fmt, int unsigned row_bytes, byte_vec_t row,
                                     output fp32_t scale, output fp32_t bias);
    scale = 32'h0;
    bias = 32'h0;
    if (fmt == FMT_INT8) begin
      scale = le32(row, row_bytes - 8);
      bias = le32(row, row_bytes - 4);
    end else if (fmt == FMT_INT4) begin
      scale = fp16_to_fp32(le16(row, row_bytes - 4));
      bias = fp16_to_fp32(le16(row, row_bytes - 2));
    end
  endfunction

  function automatic int unsigned row_quant(fmt_e fmt, byte_vec_t row, int unsigned e);
    if (fmt == FMT_INT8) return row[e];
    return e % 2 == 0 ? row[e/2] & 8'h0F : row[e/2] >> 4;
  endfunction

  // Element values x of one row as FP32 bit patterns.
  function automatic fp32_vec_t row_decode(fmt_e fmt, int unsigned dim, int unsigned row_bytes,
                                           byte_vec_t row);
    fp32_vec_t x = new[dim];
    fp32_t scale, bias;
    row_params(fmt, row_bytes, row, scale, bias);
    foreach (x[e]) begin
      case (fmt)
        FMT_FP32: x[e] = fp32_canon(le32(row, 4 * e));
        FMT_FP16: x[e] = fp16_to_fp32(le16(row, 2 * e));
        FMT_BF16: x[e] = bf16_to_fp32(le16(row, 2 * e));
        FMT_INT8, FMT_INT4: x[e] = fp32_dequant(scale, row_quant(fmt, row, e), bias);
        default: x[e] = FP32_CANON_NAN;
      endcase
    end
    return x;
  endfunction

  // Element values before the dequantization rounding, for the float64 reference.
  function automatic real_vec_t row_decode_real(fmt_e fmt, int unsigned dim,
                                                int unsigned row_bytes, byte_vec_t row);
    real_vec_t x = new[dim];
    fp32_vec_t rounded;
    fp32_t scale, bias;
    rounded = row_decode(fmt, dim, row_bytes, row);
    row_params(fmt, row_bytes, row, scale, bias);
    foreach (x[e]) begin
      if (fmt == FMT_INT8 || fmt == FMT_INT4)
        x[e] = fp32_to_real(scale) * real'(row_quant(fmt, row, e)) + fp32_to_real(bias);
      else x[e] = fp32_to_real(rounded[e]);
    end
    return x;
  endfunction

  // MEMORY IMAGES
  class cnmp_dram_image;
    line_t bursts[int unsigned];

    function void write_burst(int unsigned addr, line_t data);
      bursts[addr] = data;
    endfunction

    function line_t read_burst(int unsigned addr);
      if (bursts.exists(addr)) return bursts[addr];
      return '0;
    endfunction

    function void write_bytes(int unsigned burst_addr, byte_vec_t data);
      foreach (data[i]) begin
        int unsigned addr = burst_addr + i / 64;
        line_t line = read_burst(addr);
        line[8*(i%64)+:8] = data[i];
        bursts[addr] = line;
      end
    endfunction

    function byte_vec_t read_bytes(int unsigned burst_addr, int unsigned count);
      byte_vec_t data = new[count];
      foreach (data[i]) begin
        line_t line = read_burst(burst_addr + i / 64);
        data[i] = line[8*(i%64)+:8];
      end
      return data;
    endfunction
  endclass

  class cnmp_axi_image;
    byte unsigned bytes[longint unsigned];

    function void write8(longint unsigned addr, byte unsigned data);
      bytes[addr] = data;
    endfunction

    function byte unsigned read8(longint unsigned addr);
      if (bytes.exists(addr)) return bytes[addr];
      return 8'h00;
    endfunction

    function bit written(longint unsigned addr);
      return bytes.exists(addr);
    endfunction

    function void write32(longint unsigned addr, logic [31:0] data);
      for (int i = 0; i < 4; i++) bytes[addr+i] = data[8*i+:8];
    endfunction

    function logic [31:0] read32(longint unsigned addr);
      logic [31:0] data;
      for (int i = 0; i < 4; i++) data[8*i+:8] = read8(addr + i);
      return data;
    endfunction

    function void write64(longint unsigned addr, logic [63:0] data);
      for (int i = 0; i < 8; i++) bytes[addr+i] = data[8*i+:8];
    endfunction

    function logic [63:0] read64(longint unsigned addr);
      logic [63:0] data;
      for (int i = 0; i < 8; i++) data[8*i+:8] = read8(addr + i);
      return data;
    endfunction

    function void write_line(longint unsigned addr, line_t data);
      for (int i = 0; i < 64; i++) bytes[addr+i] = data[8*i+:8];
    endfunction

    function line_t read_line(longint unsigned addr);
      line_t data;
      for (int i = 0; i < 64; i++) data[8*i+:8] = read8(addr + i);
      return data;
    endfunction
  endclass

  // TERMS AND SUMS
  // One row of a bag: its place, its elements x and its term p = w*x or x.
  class cnmp_term;
    int unsigned position;  // index position in the bag
    int unsigned dest;
    logic [LROW_W-1:0] local_row;
    bit weighted;
    fp32_t weight;
    bit poison;
    cause_e cause;
    fp32_vec_t x;
    fp32_vec_t p;
    real_vec_t exact;  // w*x in float64, x before its dequantization rounding
  endclass

  typedef cnmp_term cnmp_term_q[$];

  // Index-order FP32 chain s = p0, s = s + p1, ...
  function automatic fp32_vec_t chain_terms(cnmp_term_q terms, int unsigned dim);
    fp32_vec_t s = new[dim];
    foreach (s[e]) s[e] = 32'h0;
    foreach (terms[j]) foreach (s[e]) s[e] = j == 0 ? terms[j].p[e] : fp32_add(s[e], terms[j].p[e]);
    return s;
  endfunction

  // Four copies fed in index order, folded as (c0 + c1) + (c2 + c3) with empty copies skipped.
  function automatic fp32_vec_t fold_terms(cnmp_term_q terms, int unsigned dim);
    fp32_t copy[ACC_COPIES][];
    bit present[ACC_COPIES];
    fp32_vec_t left, right, result;
    bit left_present, right_present;
    for (int c = 0; c < ACC_COPIES; c++) begin
      copy[c] = new[dim];
      present[c] = 0;
    end

    foreach (terms[j]) begin
      int c = j % ACC_COPIES;
      foreach (copy[c][e]) copy[c][e] = present[c] ? fp32_add(copy[c][e], terms[j].p[e]) : terms[j].p[e];
      present[c] = 1;
    end

    left = new[dim];
    right = new[dim];
    result = new[dim];
    foreach (result[e]) begin
      left[e] = present[1] ? (present[0] ? fp32_add(copy[0][e], copy[1][e]) : copy[1][e]) : copy[0][e];
      right[e] = present[3] ? (present[2] ? fp32_add(copy[2][e], copy[3][e]) : copy[3][e]) : copy[2][e];
    end
    left_present = present[0] || present[1];
    right_present = present[2] || present[3];
    foreach (result[e]) begin
      if (left_present && right_present) result[e] = fp32_add(left[e], right[e]);
      else if (left_present) result[e] = left[e];
      else if (right_present) result[e] = right[e];
      else result[e] = 32'h0;
    end
    return result;
  endfunction

  // Float64 reference of one vector, with what the default-mode check needs.
  class cnmp_sum_ref;
    int unsigned dim;
    int unsigned count;  // n of the error bound
    int unsigned divisor;  // bag length for MEAN, else 1
    real sum[];
    real abs_sum[];
    bit has_nan[];
    bit has_pos_inf[];
    bit has_neg_inf[];
    fp32_vec_t reach;  // one value the default-mode order can produce

    function new(cnmp_term_q terms, int unsigned dim, int unsigned divisor = 1);
      this.dim = dim;
      this.count = terms.size();
      this.divisor = divisor == 0 ? 1 : divisor;
      sum = new[dim];
      abs_sum = new[dim];
      has_nan = new[dim];
      has_pos_inf = new[dim];
      has_neg_inf = new[dim];
      for (int e = 0; e < dim; e++) begin
        sum[e] = 0.0;
        abs_sum[e] = 0.0;
        has_nan[e] = 0;
        has_pos_inf[e] = 0;
        has_neg_inf[e] = 0;
      end
      foreach (terms[j]) begin
        for (int e = 0; e < dim; e++) begin
          fp32_t p = terms[j].p[e];
          if (fp32_is_nan(p)) has_nan[e] = 1;
          else if (p == FP32_POS_INF) has_pos_inf[e] = 1;
          else if (p == FP32_NEG_INF) has_neg_inf[e] = 1;
          sum[e] += terms[j].exact[e];
          abs_sum[e] += terms[j].exact[e] < 0.0 ? -terms[j].exact[e] : terms[j].exact[e];
        end
      end
      for (int e = 0; e < dim; e++) begin
        sum[e] = sum[e] / real'(this.divisor);
        abs_sum[e] = abs_sum[e] / real'(this.divisor);
      end
    endfunction

    function real bound(int unsigned e);
      return real'(count + 1) * TWO_M24 * abs_sum[e] + real'(count + 1) * TWO_M150;
    endfunction

    // Empty string when seen is within the bound, else the reason.
    function string check(int unsigned e, fp32_t seen);
      real value, error;
      if (reach.size() == dim && seen === reach[e]) return "";
      if (count == 0) return seen === 32'h0 ? "" : "empty bag must be +0.0";
      if (has_nan[e] || (has_pos_inf[e] && has_neg_inf[e]))
        return seen === FP32_CANON_NAN ? "" : "expected canonical NaN";
      if (has_pos_inf[e]) return seen === FP32_POS_INF ? "" : "expected +inf";
      if (has_neg_inf[e]) return seen === FP32_NEG_INF ? "" : "expected -inf";
      if (fp32_is_nan(seen) || fp32_is_inf(seen)) begin
        if (abs_sum[e] >= FP32_MAX_REAL && (fp32_is_inf(seen) || seen === FP32_CANON_NAN)) return "";
        return "unexpected NaN or inf";
      end
      value = fp32_to_real(seen);
      error = value > sum[e] ? value - sum[e] : sum[e] - value;
      if (error <= bound(e)) return "";
      return $sformatf("error %g over bound %g", error, bound(e));
    endfunction
  endclass

  // RANK MODEL
  typedef enum int {
    SLOT_FREE,
    SLOT_OPEN,  // first packet seen, last not yet
    SLOT_DONE,  // last packet seen, partial or terms to read
    SLOT_ABORTING  // abort slot seen, waiting for the last packet
  } slot_phase_e;

  class cnmp_rank_slot;
    slot_phase_e phase = SLOT_FREE;
    bit lenient;  // freed by an abort, so a late chunk or empty response is accepted
    logic [TENANT_W-1:0] tenant;
    logic [MSLOT_W-1:0] merge_slot;
    logic [GEN_W-1:0] gen;
    logic [TABLE_W-1:0] table_id;
    bit weighted;
    bit det;
    int unsigned dim;
    cnmp_term_q terms;
    int unsigned popped;  // deterministic terms read out
    bit abort_marked;
    logic [15:0] cause_mask;
    cause_e first_cause;
    int unsigned bounds_rows;  // counter contributions, released on abort
    int unsigned ecc_corr_beats;
    int unsigned ecc_uncorr_bursts;

    function bit error();
      return cause_mask != 16'd0;
    endfunction

    function int unsigned chunks();
      return dim / CHUNK_FP32 == 0 ? 1 : dim / CHUNK_FP32;
    endfunction

    function void add_cause(cause_e cause);
      if (cause_mask == 16'd0) first_cause = cause;
      cause_mask[cause] = 1'b1;
    endfunction
  endclass

  typedef struct {
    int unsigned corrected_beats;
    bit uncorrectable;
  } ecc_inject_t;

  typedef enum int {
    ERR_CORR,
    ERR_UNCORR,
    ERR_BOUNDS_ROWS,
    ERR_PROTO
  } err_kind_e;

  class cnmp_rank_model;
    cnmp_dram_image dram;
    ecc_inject_t ecc[int unsigned];  // by burst address, applied to every read of it
    string notes[$];  // stimulus that the specification leaves undefined

    // REGISTERS
    logic [DEST_W-1:0] rank_id;
    dram_timing_t timing;
    logic [2:0] col_bits;
    rank_tenant_cfg_t tenant_cfg[NUM_TENANTS];
    rank_table_t tables[NUM_TABLES];
    int unsigned err_max[4][NUM_TENANTS];  // as if every row already handled
    int unsigned err_min[4][NUM_TENANTS];  // rows of aborted slots left out

    // STATUS
    logic [EPOCH_W-1:0] epoch;
    logic [7:0] reg_rd_seq;
    logic [REG_ADDR_W-1:0] reg_rd_addr;
    logic [REG_DATA_W-1:0] reg_rd_data;
    logic [CREDIT_W-1:0] credits[NUM_TENANTS];
    cnmp_rank_slot slots[RANK_SLOTS];

    function new(cnmp_dram_image dram = null);
      if (dram == null) this.dram = new;
      else this.dram = dram;
      for (int s = 0; s < RANK_SLOTS; s++) slots[s] = new;
      reset();
    endfunction

    // Power-on or rst_n reset of the rank.
    function void reset();
      rank_id = '0;
      timing = DEFAULT_TIMING;
      col_bits = 3'd5;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tenant_cfg[t].weight = 4'd1;
        tenant_cfg[t].slot_quota = 6'd2;
        tenant_cfg[t].mbx_base = 7'(8 * t);
        tenant_cfg[t].mbx_depth = 8'd8;
        credits[t] = '0;
        for (int k = 0; k < 4; k++) begin
          err_max[k][t] = 0;
          err_min[k][t] = 0;
        end
      end
      for (int n = 0; n < NUM_TABLES; n++) tables[n] = '0;
      for (int s = 0; s < RANK_SLOTS; s++) begin
        slots[s].phase = SLOT_FREE;
        slots[s].lenient = 0;
      end
      epoch = '0;
      reg_rd_seq = '0;
      reg_rd_addr = '0;
      reg_rd_data = '0;
    endfunction

    function void set_burst_ecc(int unsigned burst_addr, int unsigned corrected_beats,
                                bit uncorrectable);
      ecc[burst_addr] = '{corrected_beats: corrected_beats, uncorrectable: uncorrectable};
    endfunction

    function void clear_burst_ecc(int unsigned burst_addr);
      ecc.delete(burst_addr);
    endfunction

    // ADDRESS MAP
    function int unsigned burst_address(int unsigned table_id, logic [LROW_W-1:0] local_row,
                                        int unsigned burst);
      longint unsigned addr;
      addr = longint'(tables[table_id].base) + longint'(local_row) * tables[table_id].row_bursts + burst;
      return int'(addr % (64'd1 << BURST_ADDR_W));
    endfunction

    function void burst_location(int unsigned addr, output bit subch, output logic [BG_W-1:0] bg,
                                 output logic [BANK_W-1:0] bank,
                                 output logic [DRAM_ROW_W-1:0] row,
                                 output logic [DRAM_COL_W-1:0] col);
      int unsigned c = col_bits;
      col = DRAM_COL_W'(addr & ((1 << c) - 1));
      subch = addr[c];
      bg = BG_W'(addr >> (c + 1));
      bank = BANK_W'(addr >> (c + 4));
      row = DRAM_ROW_W'(addr >> (c + 6));
    endfunction

    function byte_vec_t read_row(int unsigned table_id, logic [LROW_W-1:0] local_row);
      int unsigned bursts = tables[table_id].row_bursts;
      byte_vec_t row = new[64 * bursts];
      for (int b = 0; b < bursts; b++) begin
        line_t line = dram.read_burst(burst_address(table_id, local_row, b));
        for (int i = 0; i < 64; i++) row[64*b+i] = line[8*i+:8];
      end
      return row;
    endfunction

    function void write_row(int unsigned table_id, logic [LROW_W-1:0] local_row, byte_vec_t row);
      for (int b = 0; b < tables[table_id].row_bursts; b++) begin
        line_t line = '0;
        for (int i = 0; i < 64; i++) if (64 * b + i < row.size()) line[8*i+:8] = row[64*b+i];
        dram.write_burst(burst_address(table_id, local_row, b), line);
      end
    endfunction

    // Term of one row as the rank produces it. Counters move only when count is set.
    function cnmp_term make_term(logic [TENANT_W-1:0] tenant, int unsigned table_id,
                                 logic [LROW_W-1:0] local_row, bit weighted, fp32_t weight,
                                 int unsigned dim, bit count = 1'b0, cnmp_rank_slot slot = null);
      cnmp_term term = new;
      rank_table_t table_cfg = tables[table_id];
      term.local_row = local_row;
      term.weighted = weighted;
      term.weight = weight;
      term.poison = 0;
      term.cause = CAUSE_NONE;
      term.x = new[dim];
      term.p = new[dim];
      term.exact = new[dim];

      if (!table_cfg.valid || table_cfg.owner != tenant || table_cfg.row_bursts == 0 ||
          table_cfg.row_bursts > ROW_BURSTS_MAX) begin
        term.poison = 1;
        term.cause = CAUSE_OWNER;
      end else if (local_row >= table_cfg.rows) begin
        term.poison = 1;
        term.cause = CAUSE_BOUNDS;
      end
      if (term.poison) begin
        if (count) bump(ERR_BOUNDS_ROWS, tenant, slot);
        foreach (term.p[e]) begin
          term.x[e] = 32'h0;
          term.p[e] = 32'h0;
          term.exact[e] = 0.0;
        end
        return term;
      end

      // ECC on every burst of the row
      for (int b = 0; b < table_cfg.row_bursts; b++) begin
        int unsigned addr = burst_address(table_id, local_row, b);
        if (ecc.exists(addr)) begin
          if (count) for (int i = 0; i < ecc[addr].corrected_beats; i++) bump(ERR_CORR, tenant, slot);
          if (ecc[addr].uncorrectable) begin
            if (count) bump(ERR_UNCORR, tenant, slot);
            if (!term.poison) begin
              term.poison = 1;
              term.cause = CAUSE_ECC;
            end
          end
        end
      end

      begin
        byte_vec_t row = read_row(table_id, local_row);
        real_vec_t x_real;
        int unsigned row_bytes = 64 * table_cfg.row_bursts;
        fp32_vec_t x_full = row_decode(table_cfg.fmt, table_cfg.dim, row_bytes, row);
        x_real = row_decode_real(table_cfg.fmt, table_cfg.dim, row_bytes, row);
        for (int e = 0; e < dim; e++) begin
          term.x[e] = e < x_full.size() ? x_full[e] : 32'h0;
          term.p[e] = weighted ? fp32_mul(weight, term.x[e]) : term.x[e];
          term.exact[e] = (e < x_real.size() ? x_real[e] : 0.0) * (weighted ? fp32_to_real(weight) : 1.0);
        end
      end
      return term;
    endfunction

    function void bump(err_kind_e kind, logic [TENANT_W-1:0] tenant, cnmp_rank_slot slot);
      err_max[kind][tenant]++;
      err_min[kind][tenant]++;
      if (slot != null)
        case (kind)
          ERR_CORR: slot.ecc_corr_beats++;
          ERR_UNCORR: slot.ecc_uncorr_bursts++;
          ERR_BOUNDS_ROWS: slot.bounds_rows++;
          default: ;
        endcase
    endfunction

    // Rows of an aborted slot may never be checked or read, so their counts become a range.
    function void release_slot(cnmp_rank_slot slot);
      err_min[ERR_CORR][slot.tenant] -= slot.ecc_corr_beats;
      err_min[ERR_UNCORR][slot.tenant] -= slot.ecc_uncorr_bursts;
      err_min[ERR_BOUNDS_ROWS][slot.tenant] -= slot.bounds_rows;
      slot.ecc_corr_beats = 0;
      slot.ecc_uncorr_bursts = 0;
      slot.bounds_rows = 0;
      slot.phase = SLOT_FREE;
      slot.lenient = 1;
    endfunction

    function int unsigned open_slots(logic [TENANT_W-1:0] tenant);
      int unsigned count = 0;
      foreach (slots[s]) if (slots[s].phase != SLOT_FREE && slots[s].tenant == tenant) count++;
      return count;
    endfunction

    // PACKETS
    // Applies one packet in arrival order. no_room states that the testbench forced a full FIFO.
    function void write_packet(pkt_hdr_t hdr, line_t payload, bit no_room = 1'b0);
      // Until a reset rank sets a link tag, instructions are dropped and aborts ignored.
      if (epoch == 0 && hdr.pkt_type inside {PKT_INSTR, PKT_ABORT_SLOT, PKT_ABORT_TENANT}) begin
        if (hdr.pkt_type == PKT_INSTR) begin
          credits[hdr.tenant]++;
          protocol_drop(hdr, "link tag 0");
        end
        return;
      end
      case (hdr.pkt_type)
        PKT_INSTR: instruction(hdr, payload, no_room);
        PKT_REG_WR: reg_write(hdr.reg_addr, hdr.reg_data);
        PKT_REG_RD: begin
          reg_rd_addr = hdr.reg_addr;
          reg_rd_data = reg_read(hdr.reg_addr);
          reg_rd_seq++;
        end
        PKT_ABORT_SLOT: abort_slot(hdr.tenant, hdr.rank_slot);
        PKT_ABORT_TENANT: abort_tenant(hdr.tenant);
        PKT_RESET_RANK: reset_rank(hdr.epoch);
        default: notes.push_back($sformatf("packet type %0d is not defined", hdr.pkt_type));
      endcase
    endfunction

    function void protocol_drop(pkt_hdr_t hdr, string reason);
      err_max[ERR_PROTO][hdr.tenant]++;
      err_min[ERR_PROTO][hdr.tenant]++;
      notes.push_back($sformatf("dropped instruction of tenant %0d slot %0d: %s", hdr.tenant,
                                hdr.rank_slot, reason));
    endfunction

    function void instruction(pkt_hdr_t hdr, line_t payload, bit no_room);
      cnmp_rank_slot slot = slots[hdr.rank_slot];
      int unsigned limit = hdr.weighted ? WEIGHTED_ENTRIES : PLAIN_ENTRIES;
      credits[hdr.tenant]++;

      if (no_room || tenant_cfg[hdr.tenant].mbx_depth == 0) begin
        protocol_drop(hdr, "no room in the mailbox FIFO");
        return;
      end
      if (hdr.count > limit) notes.push_back($sformatf("count %0d over %0d", hdr.count, limit));
      if (hdr.count == 0 && !hdr.last) notes.push_back("count 0 without last");

      if (hdr.first) begin
        if (slot.phase != SLOT_FREE) begin
          protocol_drop(hdr, "first for a slot in use");
          return;
        end
        if (open_slots(hdr.tenant) >= tenant_cfg[hdr.tenant].slot_quota) begin
          protocol_drop(hdr, "slot quota");
          return;
        end
        slot.phase = SLOT_OPEN;
        slot.lenient = 0;
        slot.tenant = hdr.tenant;
        slot.merge_slot = hdr.merge_slot;
        slot.gen = hdr.gen;
        slot.table_id = hdr.table_id;
        slot.weighted = hdr.weighted;
        slot.det = hdr.det;
        slot.dim = tables[hdr.table_id].dim;
        slot.terms.delete();
        slot.popped = 0;
        slot.abort_marked = 0;
        slot.cause_mask = '0;
        slot.first_cause = CAUSE_NONE;
        slot.bounds_rows = 0;
        slot.ecc_corr_beats = 0;
        slot.ecc_uncorr_bursts = 0;
      end else if (slot.phase == SLOT_FREE || slot.phase == SLOT_DONE || slot.tenant != hdr.tenant) begin
        protocol_drop(hdr, "slot not open for the tenant");
        return;
      end

      if (slot.phase == SLOT_ABORTING) begin
        if (hdr.last) release_slot(slot);
        return;
      end

      if (hdr.table_id != slot.table_id || hdr.weighted != slot.weighted || hdr.det != slot.det ||
          hdr.merge_slot != slot.merge_slot || hdr.gen != slot.gen)
        notes.push_back($sformatf("slot %0d packet tags differ from its first packet", hdr.rank_slot));

      for (int k = 0; k < hdr.count && k < limit; k++) begin
        logic [LROW_W-1:0] local_row;
        fp32_t weight;
        cnmp_term term;
        if (slot.weighted) begin
          local_row = payload[64*k+:32];
          weight = payload[64*k+32+:32];
        end else begin
          local_row = payload[32*k+:32];
          weight = 32'h3F80_0000;
        end
        term = make_term(slot.tenant, slot.table_id, local_row, slot.weighted, weight, slot.dim, 1,
                         slot);
        term.position = slot.terms.size();
        if (term.poison) slot.add_cause(term.cause);
        slot.terms.push_back(term);
      end

      if (hdr.last) begin
        if (hdr.abort_bag) begin
          slot.abort_marked = 1;
          slot.add_cause(CAUSE_ABORT);
        end
        slot.phase = SLOT_DONE;
        if (slot.det && slot.terms.size() == 0) begin
          slot.phase = SLOT_FREE;
          slot.lenient = 0;
        end
      end
    endfunction

    function void abort_slot(logic [TENANT_W-1:0] tenant, int unsigned rank_slot);
      cnmp_rank_slot slot = slots[rank_slot];
      if (slot.phase == SLOT_FREE || slot.tenant != tenant) begin
        notes.push_back($sformatf("abort slot %0d of tenant %0d finds no bag", rank_slot, tenant));
        return;
      end
      if (slot.phase == SLOT_OPEN) slot.phase = SLOT_ABORTING;
      else if (slot.phase == SLOT_DONE) release_slot(slot);
    endfunction

    function void abort_tenant(logic [TENANT_W-1:0] tenant);
      foreach (slots[s]) if (slots[s].phase != SLOT_FREE && slots[s].tenant == tenant) release_slot(slots[s]);
    endfunction

    function void reset_rank(logic [EPOCH_W-1:0] new_epoch);
      foreach (slots[s]) if (slots[s].phase != SLOT_FREE) release_slot(slots[s]);
      epoch = new_epoch;
    endfunction

    // REGISTERS
    function void reg_write(logic [REG_ADDR_W-1:0] addr, logic [REG_DATA_W-1:0] data);
      int unsigned a = addr;
      if (a == 'h0000) rank_id = data[4:0];
      else if (a == 'h0004) {timing.t_rc, timing.t_ras, timing.t_rp, timing.t_rcd} = data;
      else if (a == 'h0008) {timing.t_rrd_l, timing.t_rrd_s, timing.t_ccd_l, timing.t_ccd_s} = data;
      else if (a == 'h000C) timing.t_faw = data[7:0];
      else if (a == 'h0010) col_bits = data[2:0];
      else if (a >= 'h0100 && a < 'h0140 && a % 4 == 0) begin
        int t = (a - 'h0100) / 4;
        tenant_cfg[t].weight = data[3:0];
        tenant_cfg[t].slot_quota = data[13:8];
        tenant_cfg[t].mbx_base = data[22:16];
        tenant_cfg[t].mbx_depth = data[31:24];
      end else if (a >= 'h1000 && a < 'h1400 && a % 16 < 12 && a % 4 == 0) begin
        int n = (a - 'h1000) / 16;
        case (a % 16)
          0: begin
            tables[n].valid = data[0];
            tables[n].owner = data[7:4];
            tables[n].fmt = fmt_e'(data[11:8]);
            tables[n].dim = data[20:12];
            tables[n].row_bursts = data[28:24];
          end
          4: tables[n].base = data[26:0];
          default: tables[n].rows = data;
        endcase
      end
    endfunction

    function logic [REG_DATA_W-1:0] reg_read(logic [REG_ADDR_W-1:0] addr);
      int unsigned a = addr;
      if (a == 'h0000) return 32'(rank_id);
      if (a == 'h0004) return {timing.t_rc, timing.t_ras, timing.t_rp, timing.t_rcd};
      if (a == 'h0008) return {timing.t_rrd_l, timing.t_rrd_s, timing.t_ccd_l, timing.t_ccd_s};
      if (a == 'h000C) return 32'(timing.t_faw);
      if (a == 'h0010) return 32'(col_bits);
      if (a >= 'h0100 && a < 'h0140 && a % 4 == 0) begin
        rank_tenant_cfg_t cfg = tenant_cfg[(a-'h0100)/4];
        return {cfg.mbx_depth, 1'b0, cfg.mbx_base, 2'b0, cfg.slot_quota, 4'b0, cfg.weight};
      end
      if (a >= 'h0200 && a < 'h0300 && a % 4 == 0) return err_max[(a%16)/4][(a-'h0200)/16];
      if (a >= 'h1000 && a < 'h1400 && a % 16 < 12 && a % 4 == 0) begin
        rank_table_t t = tables[(a-'h1000)/16];
        case (a % 16)
          0: return {3'b0, t.row_bursts, 3'b0, t.dim, t.fmt, t.owner, 3'b0, t.valid};
          4: return {5'b0, t.base};
          default: return t.rows;
        endcase
      end
      return 32'h0;
    endfunction

    // Lowest value a counter register can read, where aborted rows leave it uncertain.
    function logic [REG_DATA_W-1:0] reg_read_min(logic [REG_ADDR_W-1:0] addr);
      int unsigned a = addr;
      if (a >= 'h0200 && a < 'h0300 && a % 4 == 0) return err_min[(a%16)/4][(a-'h0200)/16];
      return reg_read(addr);
    endfunction

    // STATUS
    function int unsigned term_capacity(cnmp_rank_slot slot);
      // A table of dim 0 gives each term one place of 16 elements.
      return (ACC_WORDS_PER_COPY * ACC_COPIES * LANES) / (slot.dim < CHUNK_FP32 ? CHUNK_FP32 : slot.dim);
    endfunction

    function int unsigned terms_left(int unsigned rank_slot);
      cnmp_rank_slot slot = slots[rank_slot];
      if (!slot.det || slot.phase == SLOT_FREE) return 0;
      return slot.terms.size() - slot.popped;
    endfunction

    // Status once every packet written so far has been handled and every FIFO has drained.
    function status_t status();
      status_t st = '0;
      st.epoch = epoch;
      st.reg_rd_seq = reg_rd_seq;
      st.reg_rd_addr = reg_rd_addr;
      st.reg_rd_data = reg_rd_data;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        st.credits[t] = credits[t];
        st.fifo_empty[t] = 1'b1;
        st.tenant_idle[t] = open_slots(t) == 0;
      end
      foreach (slots[s]) begin
        st.slot_free[s] = slots[s].phase == SLOT_FREE;
        if (slots[s].det) begin
          int unsigned left = terms_left(s);
          int unsigned cap = term_capacity(slots[s]);
          st.term_avail[s] = TERM_COUNT_W'(left < cap ? left : cap);
          st.slot_complete[s] = left != 0;
        end else begin
          st.slot_complete[s] = slots[s].phase == SLOT_DONE;
        end
      end
      return st;
    endfunction

    function string check_status(status_t seen);
      status_t want = status();
      string msg = "";
      if (seen.epoch !== want.epoch) msg = {msg, $sformatf(" epoch %0d/%0d", want.epoch, seen.epoch)};
      if (seen.reg_rd_seq !== want.reg_rd_seq || seen.reg_rd_addr !== want.reg_rd_addr)
        msg = {msg, $sformatf(" reg_rd seq/addr %0d %04h / %0d %04h", want.reg_rd_seq,
                              want.reg_rd_addr, seen.reg_rd_seq, seen.reg_rd_addr)};
      if (seen.reg_rd_data !== want.reg_rd_data &&
          !(seen.reg_rd_data <= want.reg_rd_data && seen.reg_rd_data >= reg_read_min(want.reg_rd_addr)))
        msg = {msg, $sformatf(" reg_rd_data %08h/%08h", want.reg_rd_data, seen.reg_rd_data)};
      if (seen.slot_complete !== want.slot_complete)
        msg = {msg, $sformatf(" slot_complete %08h/%08h", want.slot_complete, seen.slot_complete)};
      if (seen.slot_free !== want.slot_free)
        msg = {msg, $sformatf(" slot_free %08h/%08h", want.slot_free, seen.slot_free)};
      if (seen.tenant_idle !== want.tenant_idle)
        msg = {msg, $sformatf(" tenant_idle %04h/%04h", want.tenant_idle, seen.tenant_idle)};
      if (seen.fifo_empty !== want.fifo_empty)
        msg = {msg, $sformatf(" fifo_empty %04h/%04h", want.fifo_empty, seen.fifo_empty)};
      for (int t = 0; t < NUM_TENANTS; t++)
        if (seen.credits[t] !== want.credits[t])
          msg = {msg, $sformatf(" credits[%0d] %0d/%0d", t, want.credits[t], seen.credits[t])};
      for (int s = 0; s < RANK_SLOTS; s++)
        if (seen.term_avail[s] !== want.term_avail[s])
          msg = {msg, $sformatf(" term_avail[%0d] %0d/%0d", s, want.term_avail[s], seen.term_avail[s])};
      return msg == "" ? "" : {"status (expected/seen):", msg};
    endfunction

    // CHUNK READS
    // A slot whose table is not valid when it is read has no chunk count. Every chunk read of it
    // is flagged, and none frees the slot or pops a term, so only an abort frees it.
    function bit sized(cnmp_rank_slot slot);
      return tables[slot.table_id].valid && tables[slot.table_id].dim >= CHUNK_FP32;
    endfunction

    // One value the rank can return for a chunk read, with its header. Returns 0 for an empty response.
    function bit chunk_expect(int unsigned rank_slot, int unsigned chunk, output rsp_hdr_t hdr,
                              output line_t payload);
      cnmp_rank_slot slot = slots[rank_slot];
      fp32_vec_t value;
      hdr = '0;
      payload = '0;
      hdr.rank_id = rank_id;
      hdr.rank_slot = RSLOT_W'(rank_slot);
      if (slot.phase != SLOT_DONE && !(slot.det && slot.phase != SLOT_FREE && terms_left(rank_slot) != 0)) begin
        hdr.rsp_type = RSP_EMPTY;
        return 0;
      end
      if (slot.det && terms_left(rank_slot) == 0) begin
        hdr.rsp_type = RSP_EMPTY;
        return 0;
      end
      hdr.rsp_type = RSP_CHUNK;
      hdr.det = slot.det;
      hdr.tenant = slot.tenant;
      hdr.merge_slot = slot.merge_slot;
      hdr.gen = slot.gen;
      hdr.chunk = CHUNK_W'(chunk);
      hdr.term = slot.det;
      hdr.error = slot.error() || !sized(slot);
      hdr.cause = slot.error() || sized(slot) ? slot.first_cause : CAUSE_OWNER;
      if (slot.det) begin
        cnmp_term head = slot.terms[slot.popped];
        hdr.term_seq = TERM_SEQ_W'(slot.popped);
        value = head.p;
      end else begin
        value = fold_terms(slot.terms, slot.dim);
      end
      for (int k = 0; k < CHUNK_FP32; k++)
        if (CHUNK_FP32 * chunk + k < value.size()) payload[32*k+:32] = value[CHUNK_FP32*chunk+k];
      return 1;
    endfunction

    // Checks one response against the model and applies the read. A read with settled clear
    // may find the slot not yet complete, and then an empty response is accepted.
    function string check_response(pkt_rd_req_t req, rsp_hdr_t hdr, line_t payload,
                                   bit settled = 1'b1);
      if (req.kind == RD_STATUS) begin
        if (hdr.rsp_type !== RSP_STATUS || hdr.rank_id !== rank_id)
          return $sformatf("status read: expected rsp_type 1 rank_id %0d, seen rsp_type %0d rank_id %0d",
                           rank_id, hdr.rsp_type, hdr.rank_id);
        return settled ? check_status(status_t'(payload)) : "";
      end
      return check_chunk(req.rank_slot, req.chunk, hdr, payload, settled);
    endfunction

    function string check_chunk(int unsigned rank_slot, int unsigned chunk, rsp_hdr_t hdr,
                                line_t payload, bit settled);
      cnmp_rank_slot slot = slots[rank_slot];
      rsp_hdr_t want;
      line_t want_payload;
      string where = $sformatf("chunk read slot %0d chunk %0d", rank_slot, chunk);
      string msg = "";
      bit has_data;

      if (hdr.rsp_type === RSP_EMPTY) begin
        if (hdr.rank_id !== rank_id || hdr.rank_slot !== RSLOT_W'(rank_slot))
          return $sformatf("%s: empty response tags rank_id %0d slot %0d, expected %0d %0d", where,
                           hdr.rank_id, hdr.rank_slot, rank_id, rank_slot);
        if (slot.lenient || slot.phase == SLOT_ABORTING || slot.phase == SLOT_OPEN || !settled) return "";
        has_data = chunk_expect(rank_slot, chunk, want, want_payload);
        return has_data ? {where, ": empty response, expected a chunk"} : "";
      end
      if (hdr.rsp_type !== RSP_CHUNK) return $sformatf("%s: rsp_type %0d", where, hdr.rsp_type);

      // Late chunk of an aborted slot
      if (slot.lenient || slot.phase == SLOT_ABORTING) begin
        if (hdr.tenant !== slot.tenant || hdr.merge_slot !== slot.merge_slot || hdr.gen !== slot.gen)
          return $sformatf("%s: chunk of an aborted slot with tags %0d/%0d/%0d, expected %0d/%0d/%0d",
                           where, hdr.tenant, hdr.merge_slot, hdr.gen, slot.tenant,
                           slot.merge_slot, slot.gen);
        return "";
      end

      has_data = chunk_expect(rank_slot, chunk, want, want_payload);
      if (!has_data) return {where, ": chunk response, expected empty"};
      if (sized(slot) && chunk >= slot.chunks())
        msg = {msg, $sformatf(" chunk %0d past dim %0d", chunk, slot.dim)};
      if (hdr.det !== want.det) msg = {msg, $sformatf(" det %0d/%0d", want.det, hdr.det)};
      if (hdr.tenant !== want.tenant) msg = {msg, $sformatf(" tenant %0d/%0d", want.tenant, hdr.tenant)};
      if (hdr.merge_slot !== want.merge_slot)
        msg = {msg, $sformatf(" merge_slot %0d/%0d", want.merge_slot, hdr.merge_slot)};
      if (hdr.gen !== want.gen) msg = {msg, $sformatf(" gen %0d/%0d", want.gen, hdr.gen)};
      if (hdr.rank_id !== want.rank_id) msg = {msg, $sformatf(" rank_id %0d/%0d", want.rank_id, hdr.rank_id)};
      if (hdr.rank_slot !== want.rank_slot)
        msg = {msg, $sformatf(" rank_slot %0d/%0d", want.rank_slot, hdr.rank_slot)};
      if (hdr.chunk !== want.chunk) msg = {msg, $sformatf(" chunk %0d/%0d", want.chunk, hdr.chunk)};
      if (hdr.term !== want.term) msg = {msg, $sformatf(" term %0d/%0d", want.term, hdr.term)};
      if (slot.det && hdr.term_seq !== want.term_seq)
        msg = {msg, $sformatf(" term_seq %0d/%0d", want.term_seq, hdr.term_seq)};
      msg = {msg, check_flags(slot, hdr)};

      if (slot.det) begin
        cnmp_term head = slot.terms[slot.popped];
        if (!head.poison)
          for (int k = 0; k < CHUNK_FP32; k++)
            if (payload[32*k+:32] !== want_payload[32*k+:32])
              msg = {msg, $sformatf(" elem %0d term %s seen %s", CHUNK_FP32 * chunk + k,
                                    fp32_str(want_payload[32*k+:32]), fp32_str(payload[32*k+:32]))};
      end else if (!slot.error() && sized(slot)) begin
        cnmp_sum_ref ref_sum = new(slot.terms, slot.dim);
        ref_sum.reach = fold_terms(slot.terms, slot.dim);
        for (int k = 0; k < CHUNK_FP32; k++) begin
          int unsigned e = CHUNK_FP32 * chunk + k;
          if (e < slot.dim) begin
            string reason = ref_sum.check(e, payload[32*k+:32]);
            if (reason != "")
              msg = {msg, $sformatf(" elem %0d f64 %g seen %s (%s)", e, ref_sum.sum[e],
                                    fp32_str(payload[32*k+:32]), reason)};
          end
        end
      end

      apply_chunk_read(rank_slot, chunk);
      return msg == "" ? "" : {where, " (expected/seen):", msg};
    endfunction

    // The flag must be set for a poisoned term or bag and clear for a clean bag. A deterministic
    // term of a bag poisoned only at a later row may carry either flag value.
    function string check_flags(cnmp_rank_slot slot, rsp_hdr_t hdr);
      bit must, may;
      if (slot.det) begin
        must = 0;
        for (int j = 0; j <= slot.popped; j++) if (slot.terms[j].poison) must = 1;
        may = slot.error();
      end else begin
        must = slot.error();
        may = must;
      end
      if (!sized(slot)) begin
        if (hdr.error !== 1'b1) return " error 1/0 (table not valid)";
        if (!slot.error() && hdr.cause !== CAUSE_OWNER) return $sformatf(" cause %0d/%0d", CAUSE_OWNER, hdr.cause);
        if (slot.error() && !slot.cause_mask[hdr.cause])
          return $sformatf(" cause in %04h/%0d", slot.cause_mask, hdr.cause);
        return "";
      end
      if (must && hdr.error !== 1'b1) return " error 1/0";
      if (!may && hdr.error !== 1'b0) return " error 0/1";
      if (hdr.error === 1'b1 && !slot.cause_mask[hdr.cause])
        return $sformatf(" cause in %04h/%0d", slot.cause_mask, hdr.cause);
      if (hdr.error === 1'b0 && hdr.cause !== CAUSE_NONE) return $sformatf(" cause 0/%0d", hdr.cause);
      return "";
    endfunction

    function void apply_chunk_read(int unsigned rank_slot, int unsigned chunk);
      cnmp_rank_slot slot = slots[rank_slot];
      if (!sized(slot) || chunk != slot.chunks() - 1) return;
      if (!slot.det) begin
        slot.phase = SLOT_FREE;
        slot.lenient = 0;
      end else begin
        slot.popped++;
        if (slot.phase == SLOT_DONE && slot.popped == slot.terms.size()) begin
          slot.phase = SLOT_FREE;
          slot.lenient = 0;
        end
      end
    endfunction
  endclass

  // SYSTEM MODEL
  class cnmp_packet;
    int unsigned dest;
    pkt_hdr_t hdr;
    line_t payload;
  endclass

  typedef cnmp_packet cnmp_packet_q[$];

  class cnmp_bag_expect;
    int unsigned bag;
    int unsigned first;  // index position of the bag's first index
    int unsigned length;
    bit aborted;
    logic [15:0] cause_mask;
    cause_e cause;  // first cause in index order
    cnmp_term_q terms;
    fp32_vec_t det_value;  // index-order chain, through the MEAN division
    cnmp_sum_ref sum_ref;  // float64 reference and default-mode bound

    function void add_cause(cause_e new_cause);
      if (!aborted) cause = new_cause;
      aborted = 1;
      cause_mask[new_cause] = 1'b1;
    endfunction
  endclass

  class cnmp_desc_expect;
    int unsigned tenant;
    desc_t desc;
    int unsigned desc_index;  // submission ring position
    int unsigned cpl_count;  // completions of the tenant before this one
    longint unsigned cpl_addr;
    bit cpl_phase;
    bit refused;
    bit axi_read_error;
    bit desc_unread;  // the descriptor line itself came back with an error
    cnmp_bag_expect bags[$];

    function cpl_status_e status();
      if (refused) return CPL_DESC;
      if (axi_read_error) return CPL_AXI;
      foreach (bags[b]) if (bags[b].aborted) return CPL_ABORTED;
      return CPL_OK;
    endfunction

    // Every bag that was not written, dispatched or not. A descriptor whose own line could not
    // be read names no bag.
    function int unsigned bags_aborted();
      int unsigned count = 0;
      if (refused) return desc.bags;
      if (desc_unread) return 0;
      foreach (bags[b]) if (bags[b].aborted) count++;
      return count;
    endfunction

    // First cause among the aborted bags, in bag order.
    function cause_e first_cause();
      if (refused) return CAUSE_DESC;
      if (axi_read_error) return CAUSE_AXI_RD;
      foreach (bags[b]) if (bags[b].aborted) return bags[b].cause;
      return CAUSE_NONE;
    endfunction

    function logic [15:0] cause_mask();
      logic [15:0] mask = '0;
      if (refused) mask[CAUSE_DESC] = 1'b1;
      if (axi_read_error) mask[CAUSE_AXI_RD] = 1'b1;
      foreach (bags[b]) mask |= bags[b].cause_mask;
      return mask;
    endfunction

    // Error log entries: one per bag counted as aborted, and one more for a refusal or an AXI
    // read error of the descriptor.
    function int unsigned errors_logged();
      if (refused || axi_read_error) return 1 + bags_aborted();
      return bags_aborted();
    endfunction

    function cpl_t completion();
      cpl_t cpl = '0;
      cpl.tag = desc.tag;
      cpl.status = status();
      cpl.first_cause = first_cause();
      cpl.desc_index = desc_index;
      cpl.bags_aborted = bags_aborted();
      cpl.bags_written = desc_unread ? 0 : desc.bags - cpl.bags_aborted;
      cpl.phase = cpl_phase;
      return cpl;
    endfunction
  endclass

  // Register reset values. A logic member left without one starts random under
  // --x-initial unique, and a random SQ_HEAD sends fetch() round the whole 32-bit count.
  class cnmp_host_tenant;
    bit enable = 1'b0;
    logic [3:0] weight = 4'd1;
    logic [8:0] merge_quota = '0;
    logic [5:0] rank_quota = '0;
    logic [7:0] mbx_credits = '0;
    logic [31:0] prefetch = '0;
    logic [5:0] axi_rd_cap = '0;
    logic [63:0] sq_base = '0;
    logic [4:0] sq_log2 = '0;
    logic [31:0] sq_head = '0;
    logic [31:0] sq_tail = '0;
    logic [63:0] cq_base = '0;
    logic [4:0] cq_log2 = '0;
    logic [31:0] cq_head = '0;
    logic [31:0] cq_tail = '0;
    logic [31:0] bags_done = '0;
    logic [31:0] bags_aborted = '0;
    logic [31:0] err_count = '0;
    logic [15:0] err_causes = '0;
    int unsigned settled = 0;  // expected descriptors already counted in the registers above
  endclass

  class cnmp_system_model;
    cnmp_axi_image mem;
    cnmp_rank_model ranks[NUM_DEST];  // destination 2*channel + rank
    pattern_entry_t pattern[PATTERN_ENTRIES];
    host_table_t htables[NUM_TABLES];
    cnmp_host_tenant tenants[NUM_TENANTS];
    cnmp_desc_expect expected[NUM_TENANTS][$];  // fetched, in completion order
    string notes[$];  // stimulus that the specification leaves undefined
    logic [31:0] ctrl;
    logic [31:0] irq_status;
    logic [31:0] irq_enable;
    logic [31:0] stale_drops;
    logic [31:0] stale_max;  // chunks of aborted bags that can still reach the tag check
    logic [15:0] poll_interval;
    logic [31:0] timeout;
    logic [23:0] channel_mask;
    logic [31:0] rank_reg_ctrl;
    logic [15:0] rank_reg_addr;
    logic [31:0] rank_reg_wdata;
    logic [31:0] rank_reg_rdata;

    function new(cnmp_axi_image mem = null);
      if (mem == null) this.mem = new;
      else this.mem = mem;
      for (int d = 0; d < NUM_DEST; d++) ranks[d] = new;
      for (int t = 0; t < NUM_TENANTS; t++) tenants[t] = new;
      reset();
    endfunction

    // Host rst_n. Rank engines keep their state, as they do in the system.
    function void reset();
      ctrl = '0;
      irq_status = '0;
      irq_enable = '0;
      stale_drops = '0;
      stale_max = '0;
      poll_interval = 16'd16;
      timeout = '0;
      channel_mask = '0;
      rank_reg_ctrl = '0;
      rank_reg_addr = '0;
      rank_reg_wdata = '0;
      rank_reg_rdata = '0;
      foreach (pattern[e]) pattern[e] = '0;
      foreach (htables[n]) htables[n] = '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tenants[t] = new;
        expected[t].delete();
      end
    endfunction

    // APB REGISTERS
    function void apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
      int unsigned a = addr;
      if (a == 'h0000) ctrl = {31'd0, data[0]};
      else if (a == 'h0008) irq_status &= ~data;
      else if (a == 'h000C) irq_enable = data;
      else if (a == 'h0010) poll_interval = data[15:0];
      else if (a == 'h0014) timeout = data;
      else if (a == 'h0018) channel_mask = data[23:0];
      else if (a == 'h001C) begin
        rank_reg_ctrl = data & 32'h0000_011F;
        if (data[9]) rank_register_access();
      end else if (a == 'h0020) rank_reg_addr = data[15:0];
      else if (a == 'h0024) rank_reg_wdata = data;
      else if (a >= 'h0400 && a < 'h0800 && a % 4 == 0) begin
        int e = (a - 'h0400) / 4;
        pattern[e].valid = data[0];
        pattern[e].channel = data[4:1];
        pattern[e].rank = data[5];
        pattern[e].ordinal = data[15:8];
        pattern[e].count = data[24:16];
      end else if (a >= 'h0800 && a < 'h0A00 && a % 4 == 0) begin
        int n = (a - 'h0800) / 8;
        if (a % 8 == 0) begin
          htables[n].valid = data[0];
          htables[n].owner = data[7:4];
          htables[n].fmt = fmt_e'(data[11:8]);
          htables[n].dim = data[24:16];
        end else begin
          htables[n].pattern_base = data[7:0];
          htables[n].pattern_log2 = data[11:8];
        end
      end else if (a >= 'h1000 && a < 'h2000) begin
        cnmp_host_tenant tc = tenants[(a-'h1000)/'h100];
        case (a % 'h100)
          'h00: begin
            tc.enable = data[0];
            tc.weight = data[7:4];
          end
          'h08: tc.merge_quota = data[8:0];
          'h0C: tc.rank_quota = data[5:0];
          'h10: tc.mbx_credits = data[7:0];
          'h14: tc.prefetch = data & 32'h01FF_01FF;
          'h18: tc.axi_rd_cap = data[5:0];
          'h20: tc.sq_base[31:0] = data;
          'h24: tc.sq_base[63:32] = data;
          'h28: tc.sq_log2 = data[4:0];
          'h40: tc.cq_base[31:0] = data;
          'h44: tc.cq_base[63:32] = data;
          'h48: tc.cq_log2 = data[4:0];
          'h4C: tc.cq_head = data;
          'h68: tc.err_causes &= ~data[15:0];
          default: ;
        endcase
      end
    endfunction

    function logic [APB_DATA_W-1:0] apb_read(logic [APB_ADDR_W-1:0] addr);
      int unsigned a = addr;
      if (a == 'h0000) return ctrl;
      if (a == 'h0008) return irq_status;
      if (a == 'h000C) return irq_enable;
      if (a == 'h0010) return 32'(poll_interval);
      if (a == 'h0014) return timeout;
      if (a == 'h0018) return 32'(channel_mask);
      if (a == 'h001C) return rank_reg_ctrl;
      if (a == 'h0020) return 32'(rank_reg_addr);
      if (a == 'h0024) return rank_reg_wdata;
      if (a == 'h0028) return rank_reg_rdata;
      if (a == 'h002C) return stale_drops;
      if (a >= 'h0400 && a < 'h0800 && a % 4 == 0) begin
        pattern_entry_t p = pattern[(a-'h0400)/4];
        return {7'd0, p.count, p.ordinal, 2'd0, p.rank, p.channel, p.valid};
      end
      if (a >= 'h0800 && a < 'h0A00 && a % 4 == 0) begin
        host_table_t h = htables[(a-'h0800)/8];
        if (a % 8 == 0) return {7'd0, h.dim, 4'd0, h.fmt, h.owner, 3'd0, h.valid};
        return {20'd0, h.pattern_log2, h.pattern_base};
      end
      if (a >= 'h1000 && a < 'h2000) begin
        cnmp_host_tenant tc = tenants[(a-'h1000)/'h100];
        case (a % 'h100)
          'h00: return {24'd0, tc.weight, 3'd0, tc.enable};
          'h08: return 32'(tc.merge_quota);
          'h0C: return 32'(tc.rank_quota);
          'h10: return 32'(tc.mbx_credits);
          'h14: return tc.prefetch;
          'h18: return 32'(tc.axi_rd_cap);
          'h20: return tc.sq_base[31:0];
          'h24: return tc.sq_base[63:32];
          'h28: return 32'(tc.sq_log2);
          'h2C: return tc.sq_head;
          'h30: return tc.sq_tail;
          'h40: return tc.cq_base[31:0];
          'h44: return tc.cq_base[63:32];
          'h48: return 32'(tc.cq_log2);
          'h4C: return tc.cq_head;
          'h50: return tc.cq_tail;
          'h60: return tc.err_count;
          'h68: return 32'(tc.err_causes);
          'h70: return tc.bags_done;
          'h74: return tc.bags_aborted;
          default: return 32'h0;
        endcase
      end
      return 32'h0;
    endfunction

    function bit rank_populated(int unsigned dest);
      return dest < NUM_DEST && channel_mask[dest/2] && (dest % 2 == 0 || channel_mask[12+dest/2]);
    endfunction

    // An access to a rank that CHANNEL_MASK does not populate reaches nothing and reads 0.
    function void rank_register_access();
      int unsigned dest = rank_reg_ctrl[4:0];
      if (!rank_populated(dest)) begin
        if (!rank_reg_ctrl[8]) rank_reg_rdata = '0;
        return;
      end
      if (rank_reg_ctrl[8]) ranks[dest].reg_write(rank_reg_addr, rank_reg_wdata);
      else rank_reg_rdata = ranks[dest].reg_read(rank_reg_addr);
    endfunction

    // INTERLEAVE
    function bit map_index(int unsigned table_id, logic [INDEX_W-1:0] index, output int unsigned dest,
                           output logic [LROW_W-1:0] local_row);
      host_table_t h = htables[table_id];
      int unsigned k = h.pattern_log2;
      pattern_entry_t entry = pattern[(h.pattern_base+(index&((1<<k)-1)))%PATTERN_ENTRIES];
      dest = 2 * entry.channel + entry.rank;
      local_row = LROW_W'(longint'(index >> k) * entry.count + entry.ordinal);
      return entry.valid;
    endfunction

    // DESCRIPTORS
    function void doorbell(int unsigned tenant, logic [31:0] tail);
      tenants[tenant].sq_tail = tail;
    endfunction

    // Predicts every descriptor between the tenant's head and tail, in ring order. A tail
    // more than one ring ahead of the head is a software error, so at most one ring is taken.
    function int unsigned fetch(int unsigned tenant);
      cnmp_host_tenant tc = tenants[tenant];
      int unsigned fetched = 0;
      if (tc.sq_tail - tc.sq_head > (32'd1 << tc.sq_log2))
        notes.push_back($sformatf("tenant %0d tail %0d is more than a ring past head %0d", tenant,
                                  tc.sq_tail, tc.sq_head));
      while (tc.sq_head != tc.sq_tail && fetched < (32'd1 << tc.sq_log2)) begin
        int unsigned position = tc.sq_head & ((1 << tc.sq_log2) - 1);
        desc_t desc = desc_t'(mem.read_line(tc.sq_base + 64 * position));
        cnmp_desc_expect e = predict_descriptor(tenant, desc, position);
        e.cpl_count = tc.cq_tail;
        e.cpl_addr = tc.cq_base + 64 * (tc.cq_tail & ((1 << tc.cq_log2) - 1));
        e.cpl_phase = ~tc.cq_tail[tc.cq_log2];
        expected[tenant].push_back(e);
        tc.sq_head++;
        tc.cq_tail++;
        fetched++;
      end
      return fetched;
    endfunction

    function bit desc_malformed(int unsigned tenant, desc_t desc);
      host_table_t h = htables[desc.table_id];
      if (desc.op > OP_MEAN) return 1;
      if (!h.valid || h.owner != tenant) return 1;
      if (desc.fmt != h.fmt || desc.fmt > FMT_INT4) return 1;
      if (desc.dim != 16'(h.dim) || desc.dim < 16 || desc.dim > MAX_DIM || desc.dim % 16 != 0) return 1;
      if (desc.idx_ptr[1:0] != 0 || desc.off_ptr[1:0] != 0 || desc.out_ptr[5:0] != 0) return 1;
      if (desc.op == OP_WSUM && desc.wgt_ptr[1:0] != 0) return 1;
      return 0;
    endfunction

    function cnmp_desc_expect predict_descriptor(int unsigned tenant, desc_t desc,
                                                 int unsigned desc_index);
      cnmp_desc_expect e = new;
      e.tenant = tenant;
      e.desc = desc;
      e.desc_index = desc_index;
      e.refused = desc_malformed(tenant, desc);
      if (e.refused) return e;
      for (int unsigned b = 0; b < desc.bags; b++) e.bags.push_back(predict_bag(e, b));
      return e;
    endfunction

    function cnmp_bag_expect predict_bag(cnmp_desc_expect e, int unsigned bag);
      cnmp_bag_expect be = new;
      logic [31:0] start, stop;
      int unsigned dim = e.desc.dim;
      bit weighted = e.desc.op == OP_WSUM;
      be.bag = bag;
      be.aborted = 0;
      be.cause_mask = '0;
      be.cause = CAUSE_NONE;
      start = mem.read32(e.desc.off_ptr + 4 * bag);
      stop = mem.read32(e.desc.off_ptr + 4 * (bag + 1));
      be.first = start;
      be.length = stop >= start ? stop - start : 0;
      if (stop < start) be.add_cause(CAUSE_OFFSETS);
      else if (stop - start > BAG_LEN_MAX) be.add_cause(CAUSE_BAG_LEN);

      if (!be.aborted) begin
        for (int unsigned i = 0; i < be.length; i++) begin
          longint unsigned position = longint'(start) + i;
          logic [INDEX_W-1:0] index = mem.read32(e.desc.idx_ptr + 4 * position);
          fp32_t weight = weighted ? mem.read32(e.desc.wgt_ptr + 4 * position) : 32'h3F80_0000;
          int unsigned dest;
          logic [LROW_W-1:0] local_row;
          cnmp_term term;
          if (!map_index(e.desc.table_id, index, dest, local_row) || dest >= NUM_DEST) begin
            be.add_cause(CAUSE_BOUNDS);
            dest = NUM_DEST;
            term = new;
            term.poison = 1;
            term.cause = CAUSE_BOUNDS;
            term.p = new[dim];
            term.x = new[dim];
            term.exact = new[dim];
            foreach (term.p[k]) begin
              term.p[k] = 32'h0;
              term.x[k] = 32'h0;
              term.exact[k] = 0.0;
            end
          end else begin
            term = ranks[dest].make_term(e.tenant, e.desc.table_id, local_row, weighted, weight, dim);
            if (term.poison) be.add_cause(term.cause);
          end
          term.position = i;
          term.dest = dest;
          be.terms.push_back(term);
        end
      end

      be.det_value = chain_terms(be.terms, dim);
      if (e.desc.op == OP_MEAN) foreach (be.det_value[k]) be.det_value[k] = fp32_div_len(be.det_value[k], be.length);
      be.sum_ref = new(be.terms, dim, e.desc.op == OP_MEAN ? be.length : 1);
      be.sum_ref.reach = merge_reach(be.terms, dim, e.desc.op == OP_MEAN ? be.length : 0);
      return be;
    endfunction

    // Rank partials folded from index-order copies, merged in order of first appearance.
    function fp32_vec_t merge_reach(cnmp_term_q terms, int unsigned dim, int unsigned mean_len);
      fp32_vec_t result = new[dim];
      int unsigned order[$];
      bit seen[int unsigned];
      foreach (result[k]) result[k] = 32'h0;
      foreach (terms[j]) if (!seen.exists(terms[j].dest)) begin
        seen[terms[j].dest] = 1;
        order.push_back(terms[j].dest);
      end
      foreach (order[r]) begin
        cnmp_term_q local_terms;
        fp32_vec_t partial;
        foreach (terms[j]) if (terms[j].dest == order[r]) local_terms.push_back(terms[j]);
        partial = fold_terms(local_terms, dim);
        foreach (result[k]) result[k] = r == 0 ? partial[k] : fp32_add(result[k], partial[k]);
      end
      if (mean_len != 0) foreach (result[k]) result[k] = fp32_div_len(result[k], mean_len);
      return result;
    endfunction

    // Instruction packets of one bag in a fixed packing, per destination in order of first index.
    function cnmp_packet_q bag_packets(cnmp_desc_expect e, int unsigned bag, int unsigned rank_slot,
                                       int unsigned merge_slot, int unsigned gen);
      cnmp_packet_q packets;
      cnmp_bag_expect be = e.bags[bag];
      bit weighted = e.desc.op == OP_WSUM;
      int unsigned limit = weighted ? WEIGHTED_ENTRIES : PLAIN_ENTRIES;
      int unsigned order[$];
      bit seen[int unsigned];
      foreach (be.terms[j])
        if (be.terms[j].dest < NUM_DEST && !seen.exists(be.terms[j].dest)) begin
          seen[be.terms[j].dest] = 1;
          order.push_back(be.terms[j].dest);
        end
      foreach (order[r]) begin
        cnmp_term_q local_terms;
        int unsigned sent = 0;
        foreach (be.terms[j]) if (be.terms[j].dest == order[r]) local_terms.push_back(be.terms[j]);
        while (sent < local_terms.size()) begin
          cnmp_packet packet = new;
          packet.dest = order[r];
          packet.hdr = '0;
          packet.payload = '0;
          packet.hdr.pkt_type = PKT_INSTR;
          packet.hdr.tenant = TENANT_W'(e.tenant);
          packet.hdr.rank_slot = RSLOT_W'(rank_slot);
          packet.hdr.merge_slot = MSLOT_W'(merge_slot);
          packet.hdr.gen = GEN_W'(gen);
          packet.hdr.table_id = e.desc.table_id;
          packet.hdr.weighted = weighted;
          packet.hdr.det = e.desc.det;
          packet.hdr.first = sent == 0;
          for (int k = 0; k < limit && sent < local_terms.size(); k++) begin
            if (weighted) packet.payload[64*k+:64] = {local_terms[sent].weight, local_terms[sent].local_row};
            else packet.payload[32*k+:32] = local_terms[sent].local_row;
            packet.hdr.count++;
            sent++;
          end
          packet.hdr.last = sent == local_terms.size();
          packets.push_back(packet);
        end
      end
      return packets;
    endfunction

    // Counters, error log and interrupt bits once every completion expected so far is posted.
    function void settle(int unsigned tenant);
      cnmp_host_tenant tc = tenants[tenant];
      for (int i = tc.settled; i < expected[tenant].size(); i++) begin
        cnmp_desc_expect e = expected[tenant][i];
        cpl_t cpl = e.completion();
        tc.bags_done += cpl.bags_written;
        tc.bags_aborted += cpl.bags_aborted;
        irq_status[tenant] = 1'b1;
        foreach (e.bags[b])
          if (e.bags[b].aborted) stale_max += (2 * e.bags[b].terms.size() + 1) * (e.desc.dim / CHUNK_FP32);
        if (e.errors_logged() != 0) begin
          tc.err_count += e.errors_logged();
          tc.err_causes |= e.cause_mask();
          irq_status[16+tenant] = 1'b1;
        end
      end
      tc.settled = expected[tenant].size();
    endfunction

    // Rank error counters moved by the rows of a descriptor. Rows of a bag that aborts may never
    // be checked or read, so they raise only the upper end of each counter's range.
    function void count_rank_rows(cnmp_desc_expect e);
      foreach (e.bags[b])
        foreach (e.bags[b].terms[j]) begin
          cnmp_term term = e.bags[b].terms[j];
          if (term.dest < NUM_DEST) begin
            cnmp_rank_model rank = ranks[term.dest];
            cnmp_rank_slot scratch = new;
            scratch.tenant = TENANT_W'(e.tenant);
            void'(rank.make_term(TENANT_W'(e.tenant), e.desc.table_id, term.local_row, term.weighted,
                                 term.weight, e.desc.dim, 1, scratch));
            if (e.bags[b].aborted) rank.release_slot(scratch);
          end
        end
    endfunction

    // EVENTS THE TESTBENCH CAUSES
    function void note_bag_abort(cnmp_desc_expect e, int unsigned bag, cause_e cause);
      e.bags[bag].add_cause(cause);
    endfunction

    function void note_axi_read_error(cnmp_desc_expect e);
      e.axi_read_error = 1;
    endfunction

    // Nothing of the descriptor is known to the design, so no bag can have been written.
    function void note_desc_read_error(cnmp_desc_expect e);
      e.axi_read_error = 1;
      e.desc_unread = 1;
    endfunction

    // CHECKS
    function string check_output(cnmp_desc_expect e, int unsigned bag, fp32_vec_t seen);
      cnmp_bag_expect be = e.bags[bag];
      string where = $sformatf("tenant %0d desc %0d tag %04h bag %0d (len %0d)", e.tenant,
                               e.desc_index, e.desc.tag, bag, be.length);
      string msg = "";
      int unsigned shown = 0;
      if (be.aborted) return {where, ": written, but the bag aborts"};
      if (seen.size() != e.desc.dim) return $sformatf("%s: %0d elements, expected %0d", where, seen.size(), e.desc.dim);
      foreach (seen[k]) begin
        string reason = "";
        if (e.desc.det) begin
          if (seen[k] !== be.det_value[k]) reason = "not bit-exact";
        end else begin
          reason = be.sum_ref.check(k, seen[k]);
        end
        if (reason != "" && shown < 8) begin
          msg = {msg, $sformatf("\n  elem %0d expected %s f64 %g bound %g seen %s: %s", k,
                                fp32_str(be.det_value[k]), be.sum_ref.sum[k], be.sum_ref.bound(k),
                                fp32_str(seen[k]), reason)};
          shown++;
        end
      end
      return msg == "" ? "" : {where, msg};
    endfunction

    // Every bag of a descriptor in an output image prefilled with fill, aborted bags untouched.
    function string check_outputs(cnmp_desc_expect e, cnmp_axi_image image, fp32_t fill);
      string msg = "";
      foreach (e.bags[b]) begin
        fp32_vec_t seen = new[e.desc.dim];
        longint unsigned base = e.desc.out_ptr + 4 * longint'(b) * e.desc.dim;
        foreach (seen[k]) seen[k] = image.read32(base + 4 * k);
        if (e.axi_read_error && !e.desc_unread && seen[0] === fill) begin
          foreach (seen[k]) if (seen[k] !== fill) begin
            msg = {msg, $sformatf("bag %0d after an AXI read error is written in part, element %0d\n", b, k)};
            break;
          end
        end else if (e.bags[b].aborted || e.desc_unread) begin
          foreach (seen[k]) if (seen[k] !== fill) begin
            msg = {msg, $sformatf("bag %0d aborts but element %0d was written\n", b, k)};
            break;
          end
        end else begin
          string reason = check_output(e, b, seen);
          if (reason != "") msg = {msg, reason, "\n"};
        end
      end
      return msg;
    endfunction

    function string check_completion(cnmp_desc_expect e, cpl_t seen);
      cpl_t want = e.completion();
      string msg = "";
      if (seen.tag !== want.tag && !e.desc_unread) msg = {msg, $sformatf(" tag %04h/%04h", want.tag, seen.tag)};
      if (seen.status !== want.status) msg = {msg, $sformatf(" status %0d/%0d", want.status, seen.status)};
      if (want.status != CPL_OK && !e.cause_mask()[seen.first_cause])
        msg = {msg, $sformatf(" first_cause %0d (of %04h)/%0d", want.first_cause, e.cause_mask(), seen.first_cause)};
      if (want.status == CPL_OK && seen.first_cause !== CAUSE_NONE)
        msg = {msg, $sformatf(" first_cause 0/%0d", seen.first_cause)};
      if (seen.desc_index !== want.desc_index)
        msg = {msg, $sformatf(" desc_index %0d/%0d", want.desc_index, seen.desc_index)};
      if (e.desc_unread) begin
        if (seen.bags_written !== 0) msg = {msg, $sformatf(" bags_written 0/%0d", seen.bags_written)};
      end else if (e.axi_read_error) begin
        if (seen.bags_written + seen.bags_aborted !== e.desc.bags)
          msg = {msg, $sformatf(" bags written+aborted %0d/%0d", e.desc.bags, seen.bags_written + seen.bags_aborted)};
      end else begin
        if (seen.bags_written !== want.bags_written)
          msg = {msg, $sformatf(" bags_written %0d/%0d", want.bags_written, seen.bags_written)};
        if (seen.bags_aborted !== want.bags_aborted)
          msg = {msg, $sformatf(" bags_aborted %0d/%0d", want.bags_aborted, seen.bags_aborted)};
      end
      if (seen.phase !== want.phase) msg = {msg, $sformatf(" phase %0d/%0d", want.phase, seen.phase)};
      return msg == "" ? "" : $sformatf("completion tenant %0d desc %0d (expected/seen):%s", e.tenant,
                                        e.desc_index, msg);
    endfunction
  endclass

endpackage
