// Unit testbench of the reduction datapath against a C float reference model.
module tb_rank_reduce;
  import cnmp_pkg::*;

  import "DPI-C" function int unsigned model_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned model_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned model_dequant(
    input int unsigned scale,
    input int unsigned q,
    input int unsigned bias
  );
  import "DPI-C" function int unsigned model_fp16(input int unsigned half);
  import "DPI-C" function int unsigned model_canon(input int unsigned x);

  localparam int TermPosWidth = 6;
  localparam int WordWidth = 3;
  localparam int RingHalves = 64;
  localparam int AccLatency = 3;
  localparam int StuckLimit = 200;  // cycles from the last add to completion, at most
  localparam int HalfLanes = 16;
  localparam int SkewRows = 32;  // rows of every skew test bag, a multiple of the copies
  localparam int SkewWarmRounds = RANK_SLOTS + 4;

  // PLUSARGS
  string test_name;
  int unsigned seed;
  int traffic_cycles;
  int min_bags;
  int p_valid;  // percent of cycles a burst is offered when one is ready
  int p_alloc;
  int p_read;
  int p_term;  // percent of cycles an available term starts to be read
  int p_stray_read;  // result reads of running slots, unchecked, for bank pressure
  bit allow_det;
  bit allow_poison;
  bit single_copy;  // every row in copy 0, so bursts meet on one word
  string skew_format;
  bit skew_fp32;  // skew test rows are FP32 at dim 16 instead of BF16 at dim 32
  int max_running;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #938 clk = !clk;

  // DUT
  logic rr_rd_valid;
  rr_burst_t rr_rd_burst;
  logic rd_rr_ready;
  logic ag_rd_slot_alloc_valid;
  logic [RSLOT_W-1:0] ag_rd_slot_alloc_slot;
  logic slots_rd_open_valid;
  logic [RSLOT_W-1:0] slots_rd_open_slot;
  slot_state_t [RANK_SLOTS-1:0] slots_state;
  logic [RANK_SLOTS-1:0] rd_res_complete;
  logic [RANK_SLOTS-1:0] rd_res_error;
  logic [RANK_SLOTS-1:0][CAUSE_W-1:0] rd_res_cause;
  logic [RANK_SLOTS-1:0][ACC_COPIES-1:0] rd_res_touched;
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] rd_res_term_avail;
  logic [RANK_SLOTS-1:0][TermPosWidth-1:0] rd_res_term_head;
  logic res_rd_acc_rd_valid;
  logic [RSLOT_W-1:0] res_rd_acc_rd_slot;
  logic [WordWidth-1:0] res_rd_acc_rd_word;
  logic rd_res_acc_rd_valid;
  logic [ACC_COPIES-1:0][ACC_WORD_W-1:0] rd_res_acc_rd_data;
  logic res_rd_term_pop_valid;
  logic [RSLOT_W-1:0] res_rd_term_pop_slot;

  cnmp_rank_reduce u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rr_rd_valid           (rr_rd_valid),
      .rr_rd_burst           (rr_rd_burst),
      .rd_rr_ready           (rd_rr_ready),
      .ag_rd_slot_alloc_valid(ag_rd_slot_alloc_valid),
      .ag_rd_slot_alloc_slot (ag_rd_slot_alloc_slot),
      .slots_rd_open_valid   (slots_rd_open_valid),
      .slots_rd_open_slot    (slots_rd_open_slot),
      .slots_state           (slots_state),
      .rd_res_complete       (rd_res_complete),
      .rd_res_error          (rd_res_error),
      .rd_res_cause          (rd_res_cause),
      .rd_res_touched        (rd_res_touched),
      .rd_res_term_avail     (rd_res_term_avail),
      .rd_res_term_head      (rd_res_term_head),
      .res_rd_acc_rd_valid   (res_rd_acc_rd_valid),
      .res_rd_acc_rd_slot    (res_rd_acc_rd_slot),
      .res_rd_acc_rd_word    (res_rd_acc_rd_word),
      .rd_res_acc_rd_valid   (rd_res_acc_rd_valid),
      .rd_res_acc_rd_data    (rd_res_acc_rd_data),
      .res_rd_term_pop_valid (res_rd_term_pop_valid),
      .res_rd_term_pop_slot  (res_rd_term_pop_slot)
  );

  // BAG STATE
  typedef enum int {
    SLOT_IDLE,
    SLOT_RUNNING,
    SLOT_READING,
    SLOT_DRAIN  // deterministic slot: complete, terms still to pop
  } slot_phase_e;

  typedef struct {
    rr_burst_t burst;
    int row;
  } alloc_t;

  typedef struct {
    bit poisoned;
    int unsigned value[MAX_DIM];
  } term_t;

  typedef struct {
    slot_phase_e phase;
    int serial;  // bags started in the slot
    int idle_until;
    int open_cycle;
    // shape
    fmt_e fmt;
    int dim;
    int row_bursts;
    bit weighted;
    bit det;
    int rows;
    // allocations in address generator order
    alloc_t allocs[$];
    int allocs_sent;
    int alloc_cycle[$];
    bit accepted[$];
    int accepted_count;
    bit end_accepted;
    int last_accept_cycle;
    // default-mode model
    int unsigned acc[ACC_COPIES][MAX_DIM];
    bit acc_init[ACC_COPIES][MAX_DIM];
    bit touched[ACC_COPIES];
    bit error;
    cause_e cause;
    // deterministic model
    term_t terms[$];
    int terms_allocated;
    int terms_popped;
    int term_head;
    int row_accepted[$];
    int unsigned term_work[MAX_DIM];
    bit term_work_poison;
    // result reads
    bit words_read[ACC_WORDS_PER_COPY];
    int reads_outstanding;
    int reads_left;
  } bag_t;

  bag_t bag[RANK_SLOTS];

  // STATISTICS
  int errors = 0;
  int cycle = 0;
  int bags_checked = 0;
  int reads_checked = 0;
  int terms_checked = 0;
  int bursts_accepted = 0;
  int rate_window_bursts = 0;
  int rate_window_cycles = 0;
  int hazard_pairs = 0;
  int first_negzero_checked = 0;
  int ring_full_cycles = 0;  // cycles a running deterministic slot has every place taken
  int rate_window_offered = 0;
  int rate_window_starved = 0;  // cycles with a burst due and the next one in order not ready
  int skew_off_bank = 0;
  bit traffic_on = 1'b1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // RANDOM VALUES
  function automatic int unsigned rand_range(int lo, int hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Mostly moderate normals, with zeros, subnormals, infinities and NaNs mixed in.
  function automatic logic [31:0] rand_fp32();
    int kind = $urandom % 100;
    logic [31:0] bits;
    bits = $urandom;
    if (kind < 80) begin
      bits[30:23] = 8'(rand_range(117, 137));
    end else if (kind < 85) begin
      bits[30:0] = '0;
    end else if (kind < 90) begin
      bits[30:23] = 8'h00;
    end else if (kind < 93) begin
      bits[30:0] = 31'h7F80_0000;
    end else if (kind < 95) begin
      bits[30:23] = 8'hFF;
    end
    return bits;
  endfunction

  function automatic logic [15:0] rand_bf16();
    logic [31:0] bits = rand_fp32();
    return bits[31:16];
  endfunction

  function automatic logic [15:0] rand_fp16();
    int kind = $urandom % 100;
    logic [15:0] bits;
    bits = 16'($urandom);
    if (kind < 80) begin
      bits[14:10] = 5'(rand_range(10, 20));
    end else if (kind < 85) begin
      bits[14:0] = '0;
    end else if (kind < 90) begin
      bits[14:10] = 5'h00;
    end else if (kind < 93) begin
      bits[14:0] = 15'h7C00;
    end else if (kind < 95) begin
      bits[14:10] = 5'h1F;
    end
    return bits;
  endfunction

  // A moderate value that keeps sums mostly finite.
  function automatic logic [31:0] rand_weight();
    logic [31:0] bits = $urandom;
    if (chance(95)) begin
      bits[30:23] = 8'(rand_range(120, 130));
    end else begin
      bits = rand_fp32();
    end
    return bits;
  endfunction

  // ROW SHAPE
  function automatic int row_bytes(fmt_e fmt, int dim);
    case (fmt)
      FMT_FP32: return 4 * dim;
      FMT_INT8: return dim + 8;
      FMT_INT4: return dim / 2 + 4;
      default:  return 2 * dim;
    endcase
  endfunction

  function automatic bit is_int(fmt_e fmt);
    return (fmt == FMT_INT8) || (fmt == FMT_INT4);
  endfunction

  function automatic int elements_per_burst(fmt_e fmt);
    case (fmt)
      FMT_FP32: return 16;
      FMT_INT8: return 64;
      FMT_INT4: return 128;
      default:  return 32;
    endcase
  endfunction

  // Element e of a burst, unpacked and dequantized.
  function automatic int unsigned element_value(rr_burst_t burst, int element);
    case (burst.meta.fmt)
      FMT_FP32: return model_canon(burst.data[32*element+:32]);
      FMT_FP16: return model_fp16(32'(burst.data[16*element+:16]));
      FMT_BF16: return model_canon({burst.data[16*element+:16], 16'h0000});
      FMT_INT8: return model_dequant(burst.scale, 32'(burst.data[8*element+:8]), burst.bias);
      default:  return model_dequant(burst.scale, 32'(burst.data[4*element+:4]), burst.bias);
    endcase
  endfunction

  function automatic int capacity(int dim);
    return RingHalves / (dim / 16);
  endfunction

  // BAG GENERATION
  function automatic rr_burst_t new_burst(int slot, int row, int burst_idx, logic [31:0] weight,
                                          logic [31:0] scale, logic [31:0] bias);
    rr_burst_t burst = '0;
    burst.meta.tenant = 4'(slot);
    burst.meta.rank_slot = RSLOT_W'(slot);
    burst.meta.copy = single_copy ? '0 : COPY_W'(row % ACC_COPIES);
    burst.meta.fmt = bag[slot].fmt;
    burst.meta.dim = DIM_W'(bag[slot].dim);
    burst.meta.row_bursts = ROW_BURSTS_W'(bag[slot].row_bursts);
    burst.meta.burst_idx = BURST_IDX_W'(burst_idx);
    burst.meta.weight = weight;
    burst.meta.weighted = bag[slot].weighted;
    burst.meta.det = bag[slot].det;
    burst.meta.param_burst = is_int(bag[slot].fmt) && (burst_idx == bag[slot].row_bursts - 1);
    burst.meta.cause = CAUSE_NONE;
    burst.scale = scale;
    burst.bias = bias;
    for (int element = 0; element < 32; element++) begin
      case (bag[slot].fmt)
        FMT_FP32: if (element < 16) burst.data[32*element+:32] = rand_fp32();
        FMT_FP16: burst.data[16*element+:16] = rand_fp16();
        FMT_BF16: burst.data[16*element+:16] = rand_bf16();
        default:  burst.data[16*element+:16] = 16'($urandom);
      endcase
    end
    return burst;
  endfunction

  function automatic void start_bag(int slot);
    int extra;
    int poison_row;
    int ecc_row;
    bag[slot].allocs.delete();
    bag[slot].alloc_cycle.delete();
    bag[slot].accepted.delete();
    bag[slot].terms.delete();
    bag[slot].row_accepted.delete();
    bag[slot].allocs_sent = 0;
    bag[slot].accepted_count = 0;
    bag[slot].end_accepted = 1'b0;
    bag[slot].last_accept_cycle = cycle;
    bag[slot].error = 1'b0;
    bag[slot].cause = CAUSE_NONE;
    bag[slot].terms_allocated = 0;
    bag[slot].terms_popped = 0;
    bag[slot].term_head = 0;
    bag[slot].term_work_poison = 1'b0;
    bag[slot].reads_outstanding = 0;
    bag[slot].serial++;
    for (int copy = 0; copy < ACC_COPIES; copy++) begin
      bag[slot].touched[copy] = 1'b0;
      for (int element = 0; element < MAX_DIM; element++) begin
        bag[slot].acc_init[copy][element] = 1'b0;
      end
    end
    for (int word = 0; word < ACC_WORDS_PER_COPY; word++) begin
      bag[slot].words_read[word] = 1'b0;
    end

    // shape
    if (test_name == "rate") begin
      bag[slot].fmt  = FMT_BF16;
      bag[slot].dim  = 128;
      bag[slot].rows = rand_range(1, 8);
    end else if (test_name == "skew") begin
      bag[slot].fmt  = skew_fp32 ? FMT_FP32 : FMT_BF16;
      bag[slot].dim  = skew_fp32 ? 16 : 32;
      bag[slot].rows = SkewRows;
    end else if (test_name == "hazard") begin
      bag[slot].fmt  = fmt_e'(rand_range(0, 4));
      bag[slot].dim  = 16 * rand_range(1, 2);
      bag[slot].rows = rand_range(8, 24);
    end else begin
      bag[slot].fmt  = fmt_e'(rand_range(0, 4));
      bag[slot].dim  = 16 * rand_range(1, 16);
      bag[slot].rows = chance(5) ? 0 : rand_range(1, 10);
    end
    bag[slot].weighted = chance(50);
    bag[slot].det = allow_det && chance(test_name == "det" ? 100 : 30);
    extra = (test_name == "random" && chance(20)) ? 1 : 0;
    bag[slot].row_bursts = (row_bytes(bag[slot].fmt, bag[slot].dim) + 63) / 64 + extra;
    if (bag[slot].row_bursts > 16) begin
      bag[slot].row_bursts = 16;
    end
    poison_row = (allow_poison && chance(10)) ? rand_range(0, bag[slot].rows - 1) : -1;
    ecc_row = (allow_poison && chance(10)) ? rand_range(0, bag[slot].rows - 1) : -1;

    // allocations, INT parameter burst first
    for (int row = 0; row < bag[slot].rows; row++) begin
      logic [31:0] weight = bag[slot].weighted ? rand_weight() : 32'h0;
      logic [31:0] scale = rand_weight();
      logic [31:0] bias = rand_weight();
      alloc_t entry;
      if (row == poison_row) begin
        entry.row = row;
        entry.burst = new_burst(slot, row, 0, weight, scale, bias);
        entry.burst.meta.marker = 1'b1;
        entry.burst.meta.poison = 1'b1;
        entry.burst.meta.param_burst = 1'b0;
        entry.burst.meta.cause = CAUSE_BOUNDS;
        entry.burst.data = '0;
        bag[slot].allocs.push_back(entry);
        continue;
      end
      for (int order = 0; order < bag[slot].row_bursts; order++) begin
        int burst_idx = order;
        if (is_int(bag[slot].fmt)) begin
          burst_idx = (order == 0) ? bag[slot].row_bursts - 1 : order - 1;
        end
        entry.row   = row;
        entry.burst = new_burst(slot, row, burst_idx, weight, scale, bias);
        if (row == ecc_row && order == bag[slot].row_bursts - 1) begin
          entry.burst.meta.poison = 1'b1;
          entry.burst.meta.cause  = CAUSE_ECC;
        end
        bag[slot].allocs.push_back(entry);
      end
    end
    if (bag[slot].rows == 0) begin
      alloc_t entry;
      entry.row = 0;
      entry.burst = new_burst(slot, 0, 0, 32'h0, 32'h0, 32'h0);
      entry.burst.meta.marker = 1'b1;
      entry.burst.meta.param_burst = 1'b0;
      entry.burst.data = '0;
      bag[slot].allocs.push_back(entry);
    end
    bag[slot].allocs[$].burst.meta.end_mark = 1'b1;
    for (int index = 0; index < bag[slot].allocs.size(); index++) begin
      bag[slot].accepted.push_back(1'b0);
      bag[slot].alloc_cycle.push_back(0);
    end
    for (int row = 0; row < bag[slot].rows; row++) begin
      bag[slot].row_accepted.push_back(0);
    end
  endfunction

  // MODEL UPDATE ON ACCEPT
  function automatic void record_poison(int slot, cause_e cause);
    if (!bag[slot].error) begin
      bag[slot].cause = cause;
    end
    bag[slot].error = 1'b1;
  endfunction

  function automatic void accept_burst(int slot, int index);
    rr_burst_t burst = bag[slot].allocs[index].burst;
    int row = bag[slot].allocs[index].row;
    int first_element = burst.meta.burst_idx * elements_per_burst(burst.meta.fmt);
    bag[slot].accepted[index] = 1'b1;
    bag[slot].accepted_count++;
    bag[slot].last_accept_cycle = cycle;
    if (burst.meta.end_mark) begin
      bag[slot].end_accepted = 1'b1;
    end
    if (burst.meta.poison) begin
      record_poison(slot, cause_e'(burst.meta.cause));
    end
    if (burst.meta.marker && !burst.meta.poison) begin
      return;
    end

    // deterministic term of the row
    if (bag[slot].det) begin
      if (burst.meta.poison) begin
        bag[slot].term_work_poison = 1'b1;
      end else begin
        for (int offset = 0; offset < elements_per_burst(burst.meta.fmt); offset++) begin
          int element = first_element + offset;
          if (element < bag[slot].dim) begin
            int unsigned x = element_value(burst, offset);
            bag[slot].term_work[element] = burst.meta.weighted ? model_mul(burst.meta.weight, x) :
                x;
          end
        end
      end
      bag[slot].row_accepted[row]++;
      if (burst.meta.marker || bag[slot].row_accepted[row] == bag[slot].row_bursts) begin
        term_t term;
        term.poisoned = bag[slot].term_work_poison;
        term.value = bag[slot].term_work;
        bag[slot].terms.push_back(term);
        bag[slot].term_work_poison = 1'b0;
      end
      return;
    end

    // default-mode accumulate, first term written as it is
    if (burst.meta.poison) begin
      return;
    end
    for (int offset = 0; offset < elements_per_burst(burst.meta.fmt); offset++) begin
      int element = first_element + offset;
      int copy = burst.meta.copy;
      if (element < bag[slot].dim) begin
        int unsigned x = element_value(burst, offset);
        int unsigned p = burst.meta.weighted ? model_mul(burst.meta.weight, x) : x;
        bag[slot].touched[copy] = 1'b1;
        if (bag[slot].acc_init[copy][element]) begin
          bag[slot].acc[copy][element] = model_add(bag[slot].acc[copy][element], p);
        end else begin
          bag[slot].acc[copy][element] = p;
          bag[slot].acc_init[copy][element] = 1'b1;
        end
      end
    end
  endfunction

  // RESULT READS
  typedef struct {
    bit checked;
    int slot;
    int word;
    bit term;
    int chunk;
    int copy;
    int half;
    bit last_chunk;
  } read_req_t;

  read_req_t read_queue[$];
  read_req_t read_pipe [$];

  // The accumulator port gives the four banks of one address, and copy c of word w of slot s
  // lies in bank (c + w + s) mod 4.
  function automatic int bank_of(int copy, int word, int slot);
    return (copy + word + slot) % ACC_COPIES;
  endfunction

  function automatic void check_default_word(read_req_t req);
    int slot = req.slot;
    if (bag[slot].error) return;  // a poisoned bag's data is never used
    for (int copy = 0; copy < ACC_COPIES; copy++) begin
      if (!bag[slot].touched[copy]) continue;
      for (int lane = 0; lane < LANES; lane++) begin
        int element = 32 * req.word + lane;
        logic [31:0] got = rd_res_acc_rd_data[bank_of(copy, req.word, slot)][32*lane+:32];
        if (element >= bag[slot].dim) continue;
        if (got !== bag[slot].acc[copy][element]) begin
          fail($sformatf(
               "slot %0d copy %0d element %0d fmt %0d: got %08h expected %08h",
               slot,
               copy,
               element,
               bag[slot].fmt,
               got,
               bag[slot].acc[copy][element]
               ));
        end
        if (bag[slot].acc[copy][element] == 32'h8000_0000) begin
          first_negzero_checked++;
        end
      end
    end
    reads_checked++;
  endfunction

  function automatic void check_term_chunk(read_req_t req);
    int slot = req.slot;
    term_t term = bag[slot].terms[0];
    logic [HalfLanes*32-1:0] got =
        rd_res_acc_rd_data[bank_of(req.copy, req.word, slot)][512*req.half+:512];
    if (term.poisoned) return;
    for (int lane = 0; lane < 16; lane++) begin
      int element = 16 * req.chunk + lane;
      if (got[32*lane+:32] !== term.value[element]) begin
        fail($sformatf(
             "slot %0d term %0d element %0d: got %08h expected %08h",
             slot,
             bag[slot].terms_popped,
             element,
             got[32*lane+:32],
             term.value[element]
             ));
      end
    end
    reads_checked++;
  endfunction

  // SLOT STATUS CHECKS
  function automatic void check_completion(int slot);
    if (!bag[slot].end_accepted || bag[slot].accepted_count != bag[slot].allocs.size()
        || bag[slot].allocs_sent != bag[slot].allocs.size()) begin
      fail($sformatf(
           "slot %0d complete before its end mark and every allocation (%0d of %0d)",
           slot,
           bag[slot].accepted_count,
           bag[slot].allocs.size()
           ));
    end
    if (rd_res_error[slot] !== bag[slot].error) begin
      fail($sformatf("slot %0d error %0b expected %0b", slot, rd_res_error[slot], bag[slot].error));
    end
    if (bag[slot].error && rd_res_cause[slot] !== bag[slot].cause) begin
      fail($sformatf("slot %0d cause %0d expected %0d", slot, rd_res_cause[slot], bag[slot].cause));
    end
    if (!bag[slot].det) begin
      for (int copy = 0; copy < ACC_COPIES; copy++) begin
        if (!bag[slot].error && rd_res_touched[slot][copy] !== bag[slot].touched[copy]) begin
          fail($sformatf(
               "slot %0d touched %b expected copy %0d %0b",
               slot,
               rd_res_touched[slot],
               copy,
               bag[slot].touched[copy]
               ));
        end
      end
    end
  endfunction

  // DRIVER
  int held_slot;
  int held_index;
  bit holding;

  function automatic bit burst_ready_to_offer(int slot, int index);
    return (index < bag[slot].allocs_sent) && !bag[slot].accepted[index]
        && (bag[slot].alloc_cycle[index] < cycle);
  endfunction

  function automatic bit pick_burst(output int slot_out, output int index_out);
    int candidates_slot [$];
    int candidates_index[$];
    for (int slot = 0; slot < RANK_SLOTS; slot++) begin
      if (bag[slot].phase != SLOT_RUNNING) continue;
      if (bag[slot].det) begin
        for (int index = 0; index < bag[slot].allocs.size(); index++) begin
          if (!bag[slot].accepted[index]) begin
            if (burst_ready_to_offer(slot, index)) begin
              candidates_slot.push_back(slot);
              candidates_index.push_back(index);
            end
            break;
          end
        end
      end else begin
        for (int index = 0; index < bag[slot].allocs_sent; index++) begin
          if (burst_ready_to_offer(slot, index)) begin
            candidates_slot.push_back(slot);
            candidates_index.push_back(index);
          end
        end
      end
    end
    if (candidates_slot.size() == 0) return 1'b0;
    begin
      int pick = $urandom % candidates_slot.size();
      // Hazard test offers the newest burst of a slot right after its predecessor.
      if (single_copy && holding == 1'b0 && chance(70)) begin
        pick = candidates_slot.size() - 1;
      end
      slot_out  = candidates_slot[pick];
      index_out = candidates_index[pick];
    end
    return 1'b1;
  endfunction

  // SKEWED ROUNDS
  // Round r offers row r - s of slot s for s from 0 to 31 in order, where every slot runs bags
  // of SkewRows one-word rows back to back and each bag is read once as a word when complete.
  // Row j is in copy j mod 4, so every burst of round r is placed in bank (j + 0 + s) mod 4 =
  // r mod 4. Bursts fall due at exactly the offered rate, and one that is held off stays due.
  int skew_round = 0;
  int skew_slot = 0;
  int skew_backlog = 0;  // bursts due and not yet offered
  int skew_credit = 0;  // percent of a burst towards the next one due
  int held_round;

  function automatic void skew_advance();
    skew_slot++;
    if (skew_slot == RANK_SLOTS) begin
      skew_slot = 0;
      skew_round++;
    end
  endfunction

  // Once traffic stops, a slot whose next bag will never open is passed over.
  function automatic bit skew_pick(output int slot_out, output int index_out);
    for (int tries = 0; tries < 2 * RANK_SLOTS; tries++) begin
      automatic int slot = skew_slot;
      automatic int row = skew_round - slot;
      if (row >= 0) begin
        if (bag[slot].phase == SLOT_RUNNING && bag[slot].serial == row / SkewRows) begin
          if (!burst_ready_to_offer(slot, row % SkewRows)) return 1'b0;
          slot_out   = slot;
          index_out  = row % SkewRows;
          held_round = skew_round;
          skew_advance();
          return 1'b1;
        end
        if (traffic_on) return 1'b0;
      end
      skew_advance();
    end
    return 1'b0;
  endfunction

  function automatic bit alloc_allowed(int slot);
    int index = bag[slot].allocs_sent;
    rr_burst_t burst;
    if (bag[slot].phase != SLOT_RUNNING || index >= bag[slot].allocs.size()) return 1'b0;
    burst = bag[slot].allocs[index].burst;
    if (!bag[slot].det) return 1'b1;
    // a new term needs a free place in the ring, as the tenant scheduler gives it
    if (index == 0 || bag[slot].allocs[index-1].row != bag[slot].allocs[index].row) begin
      if (burst.meta.marker && !burst.meta.poison) return 1'b1;
      return (bag[slot].terms_allocated - bag[slot].terms_popped) < capacity(bag[slot].dim);
    end
    return 1'b1;
  endfunction

  int opened_slot;
  int popped_slot;
  int running;
  int last_accept_slot = -1;
  int last_accept_word = -1;
  int last_accept_copy = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_rd_valid <= 1'b0;
      ag_rd_slot_alloc_valid <= 1'b0;
      slots_rd_open_valid <= 1'b0;
      res_rd_acc_rd_valid <= 1'b0;
      res_rd_term_pop_valid <= 1'b0;
    end else begin
      cycle++;

      // accept
      if (rr_rd_valid && rd_rr_ready) begin
        automatic rr_burst_t burst = bag[held_slot].allocs[held_index].burst;
        automatic int word = burst.meta.burst_idx * elements_per_burst(burst.meta.fmt) / 32;
        if (held_slot == last_accept_slot && word == last_accept_word
            && burst.meta.copy == last_accept_copy) begin
          hazard_pairs++;
        end
        last_accept_slot = held_slot;
        last_accept_word = word;
        last_accept_copy = burst.meta.copy;
        if (test_name == "skew"
            && bank_of(burst.meta.copy, word, held_slot) != held_round % ACC_COPIES) begin
          skew_off_bank++;
        end
        accept_burst(held_slot, held_index);
        holding = 1'b0;
        bursts_accepted++;
        rate_window_bursts++;
      end else begin
        last_accept_slot = -1;
      end
      rate_window_cycles++;
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        if (bag[slot].phase == SLOT_RUNNING && bag[slot].det
            && bag[slot].terms_allocated - bag[slot].terms_popped == capacity(bag[slot].dim)) begin
          ring_full_cycles++;
          break;
        end
      end

      // result read responses
      if (rd_res_acc_rd_valid) begin
        if (read_pipe.size() == 0) begin
          fail("result read data without a request");
        end else begin
          automatic read_req_t req = read_pipe.pop_front();
          if (req.checked) begin
            if (req.term) begin
              check_term_chunk(req);
            end else begin
              check_default_word(req);
            end
            bag[req.slot].reads_outstanding--;
          end
        end
      end

      // completion
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        if (bag[slot].phase == SLOT_RUNNING && rd_res_complete[slot]
            && cycle > bag[slot].open_cycle + 1) begin
          check_completion(slot);
          bags_checked++;
          if (bag[slot].det) begin
            bag[slot].phase = SLOT_DRAIN;
          end else begin
            bag[slot].phase = SLOT_READING;
            // each word once, as the result unit does, plus repeats outside the rate test
            bag[slot].reads_left = (bag[slot].dim + 31) / 32;
            if (test_name != "rate" && test_name != "skew") begin
              bag[slot].reads_left += rand_range(0, 3);
            end
          end
        end else if (bag[slot].phase == SLOT_RUNNING && bag[slot].end_accepted
            && bag[slot].accepted_count == bag[slot].allocs.size()
            && cycle - bag[slot].last_accept_cycle > StuckLimit) begin
          fail($sformatf("slot %0d never completed", slot));
          bag[slot].last_accept_cycle = cycle;
        end
      end

      // deterministic terms
      res_rd_term_pop_valid <= 1'b0;
      popped_slot = -1;
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        if ((bag[slot].phase == SLOT_RUNNING || bag[slot].phase == SLOT_DRAIN)
            && bag[slot].det && bag[slot].reads_outstanding == 0
            && bag[slot].reads_left == -1) begin
          // the last chunk of the head term has been checked
          res_rd_term_pop_valid <= 1'b1;
          res_rd_term_pop_slot  <= RSLOT_W'(slot);
          bag[slot].terms.pop_front();
          bag[slot].terms_popped++;
          bag[slot].term_head = (bag[slot].term_head + bag[slot].dim / 16) % RingHalves;
          terms_checked++;
          bag[slot].reads_left = 0;
          popped_slot = slot;
          break;
        end
      end
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        if ((bag[slot].phase == SLOT_RUNNING || bag[slot].phase == SLOT_DRAIN)
            && bag[slot].det && bag[slot].reads_left == 0 && bag[slot].reads_outstanding == 0
            && !(res_rd_term_pop_valid && res_rd_term_pop_slot == RSLOT_W'(slot))
            && slot != popped_slot && rd_res_term_avail[slot] != '0 && chance(
                p_term
            )) begin
          if (bag[slot].terms.size() == 0) begin
            fail($sformatf("slot %0d shows a term the model does not have", slot));
            continue;
          end
          if (int'(rd_res_term_head[slot]) != bag[slot].term_head) begin
            fail($sformatf(
                 "slot %0d term head %0d expected %0d",
                 slot,
                 rd_res_term_head[slot],
                 bag[slot].term_head
                 ));
          end
          for (int chunk = 0; chunk < bag[slot].dim / 16; chunk++) begin
            read_req_t req;
            automatic int position = (bag[slot].term_head + chunk) % RingHalves;
            req.checked = 1'b1;
            req.slot = slot;
            req.term = 1'b1;
            req.chunk = chunk;
            req.copy = position / 16;
            req.word = (position / 2) % 8;
            req.half = position % 2;
            req.last_chunk = chunk == bag[slot].dim / 16 - 1;
            read_queue.push_back(req);
            bag[slot].reads_outstanding++;
          end
          bag[slot].reads_left = -1;
        end
      end
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        if (bag[slot].phase == SLOT_DRAIN && bag[slot].reads_left == 0
            && bag[slot].reads_outstanding == 0 && bag[slot].terms.size() == 0
            && !(res_rd_term_pop_valid && res_rd_term_pop_slot == RSLOT_W'(slot))
            && slot != popped_slot) begin
          if (bag[slot].terms_popped != bag[slot].terms_allocated) begin
            fail($sformatf(
                 "slot %0d popped %0d terms of %0d",
                 slot,
                 bag[slot].terms_popped,
                 bag[slot].terms_allocated
                 ));
          end
          bag[slot].phase = SLOT_IDLE;
          bag[slot].idle_until = cycle + rand_range(1, 20);
        end
      end

      // default-mode reads, then free
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        if (bag[slot].phase == SLOT_READING && bag[slot].reads_left > 0 && chance(
                p_read
            ) && read_queue.size() < 4) begin
          read_req_t req;
          automatic int words = (bag[slot].dim + 31) / 32;
          req.checked = 1'b1;
          req.slot = slot;
          req.term = 1'b0;
          req.word = $urandom % words;
          for (int word = 0; word < words; word++) begin
            if (!bag[slot].words_read[word]) begin
              req.word = word;
              break;
            end
          end
          bag[slot].words_read[req.word] = 1'b1;
          read_queue.push_back(req);
          bag[slot].reads_outstanding++;
          bag[slot].reads_left--;
        end else if (bag[slot].phase == SLOT_READING && bag[slot].reads_left <= 0
            && bag[slot].reads_outstanding == 0) begin
          bag[slot].phase = SLOT_IDLE;
          bag[slot].idle_until = cycle + (test_name == "skew" ? 1 : rand_range(1, 20));
        end
      end
      if (chance(p_stray_read) && read_queue.size() < 4) begin
        read_req_t req;
        req.checked = 1'b0;
        req.slot = $urandom % RANK_SLOTS;
        req.word = $urandom % ACC_WORDS_PER_COPY;
        req.term = 1'b0;
        read_queue.push_back(req);
      end

      res_rd_acc_rd_valid <= 1'b0;
      if (read_queue.size() != 0) begin
        automatic read_req_t req = read_queue.pop_front();
        res_rd_acc_rd_valid <= 1'b1;
        res_rd_acc_rd_slot  <= RSLOT_W'(req.slot);
        res_rd_acc_rd_word  <= WordWidth'(req.word);
        read_pipe.push_back(req);
      end

      // open a new bag
      slots_rd_open_valid <= 1'b0;
      opened_slot = -1;
      running = 0;
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        if (bag[slot].phase == SLOT_RUNNING) running++;
      end
      if (traffic_on && running < max_running) begin
        automatic int start = $urandom % RANK_SLOTS;
        for (int step = 0; step < RANK_SLOTS; step++) begin
          automatic int slot = (start + step) % RANK_SLOTS;
          if (bag[slot].phase == SLOT_IDLE && cycle >= bag[slot].idle_until) begin
            start_bag(slot);
            bag[slot].phase = SLOT_RUNNING;
            bag[slot].open_cycle = cycle;
            opened_slot = slot;
            slots_rd_open_valid <= 1'b1;
            slots_rd_open_slot <= RSLOT_W'(slot);
            slots_state[slot].active <= 1'b1;
            slots_state[slot].det <= bag[slot].det;
            break;
          end
        end
      end
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        if (bag[slot].phase == SLOT_IDLE) begin
          slots_state[slot].active <= 1'b0;
        end
      end

      // allocation, one a cycle, never in the opening cycle of its slot
      ag_rd_slot_alloc_valid <= 1'b0;
      if (chance(p_alloc)) begin
        automatic int start = $urandom % RANK_SLOTS;
        for (int step = 0; step < RANK_SLOTS; step++) begin
          automatic int slot = (start + step) % RANK_SLOTS;
          if (alloc_allowed(slot) && slot != opened_slot) begin
            automatic int index = bag[slot].allocs_sent;
            automatic rr_burst_t burst = bag[slot].allocs[index].burst;
            if (bag[slot].det && (index == 0
                || bag[slot].allocs[index-1].row != bag[slot].allocs[index].row)
                && !(burst.meta.marker && !burst.meta.poison)) begin
              bag[slot].terms_allocated++;
            end
            ag_rd_slot_alloc_valid <= 1'b1;
            ag_rd_slot_alloc_slot  <= RSLOT_W'(slot);
            bag[slot].alloc_cycle[index] = cycle + 1;
            bag[slot].allocs_sent++;
            break;
          end
        end
      end

      // offer a burst, in skew order at a fixed rate with the bursts held off kept due
      if (test_name == "skew") begin
        if (traffic_on) begin
          skew_credit += p_valid;
          if (skew_credit >= 100) begin
            skew_credit -= 100;
            skew_backlog++;
            rate_window_offered++;
          end
        end
        if (!holding && (skew_backlog > 0 || !traffic_on)) begin
          int slot;
          int index;
          if (skew_pick(slot, index)) begin
            holding = 1'b1;
            held_slot = slot;
            held_index = index;
            if (skew_backlog > 0) skew_backlog--;
          end else if (traffic_on) begin
            rate_window_starved++;
          end
        end
      end else if (!holding && chance(p_valid)) begin
        int slot;
        int index;
        if (pick_burst(slot, index)) begin
          holding = 1'b1;
          held_slot = slot;
          held_index = index;
        end
      end
      rr_rd_valid <= holding;
      if (holding) begin
        rr_rd_burst <= bag[held_slot].allocs[held_index].burst;
      end
    end
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    traffic_cycles = 20000;
    min_bags = 200;
    p_valid = 70;
    p_alloc = 80;
    p_read = 50;
    p_stray_read = 3;
    p_term = 100;
    allow_det = 1'b1;
    allow_poison = 1'b1;
    single_copy = 1'b0;
    skew_fp32 = 1'b0;
    max_running = RANK_SLOTS;
    case (test_name)
      "rate": begin
        p_valid = 100;
        p_alloc = 100;
        p_read = 100;
        p_stray_read = 0;
        allow_det = 1'b0;
        allow_poison = 1'b0;
      end
      "skew": begin
        traffic_cycles = 4000;
        min_bags = 64;
        p_alloc = 100;
        p_read = 100;
        p_stray_read = 0;
        allow_det = 1'b0;
        allow_poison = 1'b0;
      end
      "hazard": begin
        p_valid = 100;
        p_alloc = 100;
        allow_det = 1'b0;
        allow_poison = 1'b0;
        single_copy = 1'b1;
        max_running = 2;
        min_bags = 100;
      end
      "det": begin
        min_bags = 100;
        p_term = 5;
        max_running = 3;
      end
      "default": begin
        allow_det = 1'b0;
      end
      default: ;
    endcase
    void'($value$plusargs("cycles=%d", traffic_cycles));
    void'($value$plusargs("offer=%d", p_valid));
    if ($value$plusargs("format=%s", skew_format)) skew_fp32 = skew_format == "fp32";

    holding = 1'b0;
    for (int slot = 0; slot < RANK_SLOTS; slot++) begin
      bag[slot].phase = SLOT_IDLE;
      bag[slot].serial = -1;
      bag[slot].idle_until = 0;
      bag[slot].reads_left = 0;
      slots_state[slot] = '0;
    end
    rr_rd_valid = 1'b0;
    rr_rd_burst = '0;
    res_rd_acc_rd_valid = 1'b0;
    res_rd_acc_rd_slot = '0;
    res_rd_acc_rd_word = '0;
    ag_rd_slot_alloc_valid = 1'b0;
    ag_rd_slot_alloc_slot = '0;
    slots_rd_open_valid = 1'b0;
    slots_rd_open_slot = '0;
    res_rd_term_pop_valid = 1'b0;
    res_rd_term_pop_slot = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (200) @(posedge clk);
    if (test_name == "skew") begin
      automatic int waited = 0;
      while (skew_round < SkewWarmRounds && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (skew_round < SkewWarmRounds) fail("skew rounds never filled every slot");
      // Bursts due from the warm-up are dropped, so the window accepts at most what it offers.
      skew_backlog = 0;
    end
    rate_window_bursts  = 0;
    rate_window_cycles  = 0;
    rate_window_offered = 0;
    rate_window_starved = 0;
    repeat (traffic_cycles) @(posedge clk);
    if (test_name == "rate") begin
      automatic real rate = real'(rate_window_bursts) / real'(rate_window_cycles);
      $display("rate: %0d bursts in %0d cycles, %0.3f per cycle", rate_window_bursts,
               rate_window_cycles, rate);
      if (rate < 0.8) fail($sformatf("rate %0.3f below 0.8 bursts per cycle", rate));
    end
    if (test_name == "skew") begin
      automatic real rate = real'(rate_window_bursts) / real'(rate_window_cycles);
      automatic real offered = real'(rate_window_offered) / real'(rate_window_cycles);
      $display("skew: %s dim %0d, %0.3f offered, %0d bursts in %0d cycles, %0.3f per cycle",
               skew_fp32 ? "FP32" : "BF16", skew_fp32 ? 16 : 32, offered, rate_window_bursts,
               rate_window_cycles, rate);
      $display("skew: %0d cycles with a burst due and the next in order not allocated",
               rate_window_starved);
      // The target is given to two decimals.
      if (p_valid == 70 && rate < 0.695) begin
        fail($sformatf("skew rate %0.3f below 0.70 bursts per cycle", rate));
      end
    end
    traffic_on = 1'b0;

    // drain
    begin
      automatic int waited = 0;
      automatic bit busy = 1'b1;
      while (busy && waited < 20000) begin
        @(posedge clk);
        waited++;
        busy = 1'b0;
        for (int slot = 0; slot < RANK_SLOTS; slot++) begin
          if (bag[slot].phase != SLOT_IDLE) busy = 1'b1;
        end
      end
      if (busy) fail("slots did not drain");
    end
    repeat (20) @(posedge clk);

    $display("%s: %0d bags, %0d bursts, %0d word reads, %0d terms, %0d same-word pairs, %0d -0.0",
             test_name, bags_checked, bursts_accepted, reads_checked, terms_checked, hazard_pairs,
             first_negzero_checked);
    if (bags_checked < min_bags) fail($sformatf("only %0d bags checked", bags_checked));
    if (test_name == "hazard" && hazard_pairs < 100) fail("too few back-to-back same-word bursts");
    if (skew_off_bank != 0)
      fail($sformatf("%0d skew bursts off their round's bank", skew_off_bank));
    if (test_name == "det") begin
      $display("det: %0d cycles with a full ring", ring_full_cycles);
      if (ring_full_cycles == 0) fail("no deterministic ring was ever full");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
