// Burst intake and the split of each burst into lane passes.
module cnmp_rank_rd_step
  import cnmp_pkg::*;
  import cnmp_rank_rd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read return
    input  logic      rr_rd_valid,
    input  rr_burst_t rr_rd_burst,
    output logic      rd_rr_ready,

    input slot_state_t [RANK_SLOTS-1:0] slots_state,

    // Slot row lookup for the burst taken in
    output logic      [RSLOT_W-1:0] step_slots_slot,
    input  slot_row_t               slots_step_row,
    // Slot row write, one cycle after the issue that changed it
    output logic                    step_slots_write_valid,
    output logic      [RSLOT_W-1:0] step_slots_write_slot,
    output slot_row_t               step_slots_write_row,
    output logic                    step_slots_term_valid,   // last step of a term's burst
    output logic      [DIM16_W-1:0] step_slots_term_dim16,

    // Steps still in the first stages, for the read-after-write gap
    input rd_step_t [HAZARD_GAP-1:1] pipe_step_recent,

    // Issue into stage 1
    input  logic                          pipe_step_advance,
    output logic                          step_pipe_valid,
    output rd_step_t                      step_pipe_step,
    output logic     [PAYLOAD_W-1:0]      step_pipe_raw,
    output logic     [    LANES-1:0][7:0] step_pipe_q,
    output logic     [   FP32_W-1:0]      step_pipe_scale,
    output logic     [   FP32_W-1:0]      step_pipe_bias
);

  // BURST IN HAND
  rr_burst_t burst_q;
  logic burst_valid_q;
  logic [PASS_W-1:0] pass_q;
  logic sub_q;  // second half of a split pass

  // Tenant and parameter entry fields serve the read return only.
  /* verilator lint_off UNUSEDSIGNAL */
  rb_meta_t meta;
  /* verilator lint_on UNUSEDSIGNAL */

  assign meta = burst_q.meta;

  // SLOT ROW IN HAND
  // The row of the burst's slot is read from the table as the burst is taken in and is kept
  // here while its steps issue, so the table lookup is off the issue path. A burst of the
  // same slot takes the row on from this register, and one whose slot was written in the
  // last cycle takes that write, which reaches the table only at the end of this cycle.
  slot_row_t row_q;
  slot_row_t row_d;
  slot_row_t row_in;
  logic write_valid_q;
  logic [RSLOT_W-1:0] write_slot_q;
  slot_row_t write_row_q;
  logic [RSLOT_W-1:0] in_slot;
  logic take;

  assign in_slot = rr_rd_burst.meta.rank_slot;
  assign step_slots_slot = in_slot;
  assign take = rd_rr_ready && rr_rd_valid;

  always_comb begin
    if (burst_valid_q && in_slot == meta.rank_slot) begin
      row_in = row_d;
    end else if (write_valid_q && in_slot == write_slot_q) begin
      row_in = write_row_q;
    end else begin
      row_in = slots_step_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else begin
      row_q <= take ? row_in : row_d;
    end
  end

  // PASS GEOMETRY
  logic is_fp32;
  logic [DIM16_W:0] dim16;
  logic [JW-1:0] j_base;
  logic [JW-1:0] j_first;
  logic [JW-1:0] j_next;
  logic [PASS_W:0] passes;
  logic half0_valid;
  logic half1_valid;
  logic more;

  assign is_fp32 = meta.fmt == FMT_FP32;
  assign dim16   = {1'b0, meta.dim[DIM_W-1:4]};

  always_comb begin
    case (meta.fmt)
      FMT_FP32: begin
        j_base = JW'(meta.burst_idx);
        passes = (PASS_W + 1)'(1);
      end
      FMT_INT8: begin
        j_base = JW'(meta.burst_idx) << 2;
        passes = (PASS_W + 1)'(2);
      end
      FMT_INT4: begin
        j_base = JW'(meta.burst_idx) << 3;
        passes = (PASS_W + 1)'(4);
      end
      default: begin
        j_base = JW'(meta.burst_idx) << 1;
        passes = (PASS_W + 1)'(1);
      end
    endcase
  end

  assign j_first = j_base + (JW'(pass_q) << 1);
  assign j_next = j_first + JW'(2);
  assign half0_valid = j_first < JW'(dim16);
  assign half1_valid = !is_fp32 && (j_first + JW'(1) < JW'(dim16));
  assign more = ((PASS_W + 1)'(pass_q) + (PASS_W + 1)'(1) < passes) && (j_next < JW'(dim16));

  // DESTINATION
  // Default bursts go to copy and word of their elements. Deterministic ones go to the slot's
  // term ring, where a term may start on an odd half and a pass then spans two words.
  logic slot_ok;
  logic has_data;
  logic [TERM_POS_W-1:0] pos_first;
  logic [TERM_POS_W-1:0] pos_step;
  logic split;
  logic step_last;
  logic [HALVES-1:0] halves;
  logic [HALVES-1:0] first;
  logic read;

  assign slot_ok = slots_state[meta.rank_slot].active && !slots_state[meta.rank_slot].aborted;
  assign has_data = !meta.marker && !meta.poison && slot_ok && half0_valid;
  assign pos_first = meta.det ? row_q.tail + TERM_POS_W'(j_first) : {meta.copy, j_first[WORD_W:0]};
  assign split = meta.det && has_data && half1_valid && pos_first[0];
  // The second half is taken from sub_q alone, which keeps the slot state lookup off the
  // destination. It is set only by a split pass, and if the slot is aborted in between, the
  // step writes nothing.
  assign pos_step = sub_q ? pos_first + TERM_POS_W'(1) : pos_first;
  assign step_last = !has_data || (!more && (!split || sub_q));

  always_comb begin
    halves = '0;
    if (has_data) begin
      if (split) begin
        halves[pos_step[0]] = 1'b1;
      end else begin
        halves[pos_first[0]]  = 1'b1;
        halves[!pos_first[0]] = half1_valid;
      end
    end
  end

  logic [COPY_W-1:0] copy;
  logic [WORD_W-1:0] word;
  logic [HALFWORDS_PER_COPY-1:0] init_copy;

  assign copy = pos_step[TERM_POS_W-1-:COPY_W];
  assign word = pos_step[WORD_W:1];
  assign init_copy = row_q.init[copy];
  assign first = meta.det ? '1 : ~init_copy[{word, 1'b0}+:HALVES];
  assign read = |(halves & ~first);

  // READ AFTER WRITE GAP
  logic hazard;

  always_comb begin
    hazard = 1'b0;
    for (int stage = 1; stage < HAZARD_GAP; stage++) begin
      if (read && pipe_step_recent[stage].valid && pipe_step_recent[stage].slot == meta.rank_slot
          && pipe_step_recent[stage].copy == copy && pipe_step_recent[stage].word == word
          && |(pipe_step_recent[stage].halves & halves)) begin
        hazard = 1'b1;
      end
    end
  end

  // ISSUE
  logic issue;
  logic burst_done;
  logic term_member;
  logic row_last;

  // A term never waits for its ring place, because the tenant scheduler admits a
  // deterministic row only with a place free for it.
  assign issue = pipe_step_advance && burst_valid_q && !hazard;
  assign burst_done = issue && step_last;
  assign rd_rr_ready = !burst_valid_q || burst_done;

  // A poisoned marker stands for a refused row and keeps its term place, an end-only marker
  // (plain or abort) has none.
  assign term_member = meta.det && (!meta.marker || (meta.poison && meta.cause != CAUSE_ABORT));
  assign row_last = meta.marker || (row_q.term_bursts + ROW_BURSTS_W'(1) >= meta.row_bursts);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
      pass_q <= '0;
      sub_q <= 1'b0;
    end else if (rd_rr_ready) begin
      burst_valid_q <= rr_rd_valid;
      pass_q <= '0;
      sub_q <= 1'b0;
    end else if (issue) begin
      if (split && !sub_q) begin
        sub_q <= 1'b1;
      end else begin
        pass_q <= pass_q + PASS_W'(1);
        sub_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_rr_ready && rr_rd_valid) begin
      burst_q <= rr_rd_burst;
    end
  end

  // SLOT ROW UPDATE
  logic term_step;
  logic [DIM16_W-1:0] term_dim16;

  assign term_step  = burst_done && term_member;
  assign term_dim16 = meta.dim[DIM_W-1:4];

  always_comb begin
    row_d = row_q;
    if (issue && has_data && !meta.det) begin
      row_d.init[copy][{word, 1'b0}+:HALVES] = init_copy[{word, 1'b0}+:HALVES] | halves;
    end
    if (term_step) begin
      if (row_last) begin
        row_d.tail = row_q.tail + TERM_POS_W'(term_dim16);
        row_d.term_bursts = '0;
      end else begin
        row_d.term_bursts = row_q.term_bursts + ROW_BURSTS_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      step_slots_term_valid <= 1'b0;
    end else begin
      write_valid_q <= issue;
      step_slots_term_valid <= term_step;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      write_slot_q <= meta.rank_slot;
      write_row_q <= row_d;
      step_slots_term_dim16 <= term_dim16;
    end
  end

  assign step_slots_write_valid = write_valid_q;
  assign step_slots_write_slot  = write_slot_q;
  assign step_slots_write_row   = write_row_q;

  // STEP RECORD
  always_comb begin
    step_pipe_step = '0;
    step_pipe_step.valid = 1'b1;
    step_pipe_step.slot = meta.rank_slot;
    step_pipe_step.copy = copy;
    step_pipe_step.word = word;
    step_pipe_step.halves = halves;
    step_pipe_step.first = first;
    step_pipe_step.read = read;
    step_pipe_step.swap = pos_first[0];
    step_pipe_step.fmt = meta.fmt;
    step_pipe_step.weight = meta.weighted ? meta.weight : FP32_ONE;
    step_pipe_step.last = step_last;
    step_pipe_step.end_mark = step_last && meta.end_mark;
    step_pipe_step.poison = step_last && meta.poison;
    step_pipe_step.cause = meta.cause;
    step_pipe_step.term = step_last && term_member && row_last;
  end

  assign step_pipe_valid = issue;
  assign step_pipe_raw   = burst_q.data;
  assign step_pipe_scale = burst_q.scale;
  assign step_pipe_bias  = burst_q.bias;

  // INTEGER LANES
  // Lane l takes element l of the pass, or element l^16 when the halves are swapped.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [$clog2(LANES)-1:0] element;
      logic [5:0] byte_idx;
      logic [6:0] nibble_idx;
      element = $clog2(LANES)'(lane) ^ {step_pipe_step.swap, 4'h0};
      byte_idx = {pass_q[0], element};
      nibble_idx = {pass_q, element};
      if (meta.fmt == FMT_INT4) begin
        step_pipe_q[lane] = {4'h0, burst_q.data[4*nibble_idx+:4]};
      end else begin
        step_pipe_q[lane] = burst_q.data[8*byte_idx+:8];
      end
    end
  end

endmodule
