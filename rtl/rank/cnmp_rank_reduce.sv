// Reduction datapath: unpack, dequantize, weight and add bursts into accumulator copies.
module cnmp_rank_reduce
  import cnmp_pkg::*;
  import cnmp_rank_rd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read return
    input  logic      rr_rd_valid,
    input  rr_burst_t rr_rd_burst,
    output logic      rd_rr_ready,

    // Address generator and slots
    input logic                         ag_rd_slot_alloc_valid,
    input logic        [   RSLOT_W-1:0] ag_rd_slot_alloc_slot,
    input logic                         slots_rd_open_valid,
    input logic        [   RSLOT_W-1:0] slots_rd_open_slot,
    input slot_state_t [RANK_SLOTS-1:0] slots_state,

    // Result unit
    output logic [RANK_SLOTS-1:0]                   rd_res_complete,
    output logic [RANK_SLOTS-1:0]                   rd_res_error,
    output logic [RANK_SLOTS-1:0][     CAUSE_W-1:0] rd_res_cause,
    output logic [RANK_SLOTS-1:0][  ACC_COPIES-1:0] rd_res_touched,
    output logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] rd_res_term_avail,
    output logic [RANK_SLOTS-1:0][  TERM_POS_W-1:0] rd_res_term_head,
    input  logic                                    res_rd_acc_rd_valid,
    input  logic [   RSLOT_W-1:0]                   res_rd_acc_rd_slot,
    input  logic [    WORD_W-1:0]                   res_rd_acc_rd_word,
    output logic                                    rd_res_acc_rd_valid,
    output logic [ACC_COPIES-1:0][  ACC_WORD_W-1:0] rd_res_acc_rd_data,
    input  logic                                    res_rd_term_pop_valid,
    input  logic [   RSLOT_W-1:0]                   res_rd_term_pop_slot,

    // Tenant scheduler
    output logic               rd_sched_term_free_valid,
    output logic [RSLOT_W-1:0] rd_sched_term_free_slot
);

  // PIPELINE CONTROL
  rd_step_t [STAGE_DONE:1] step_q;
  logic advance;
  logic stall_res;
  logic acc_pipe_wb_stall;
  logic acc_pipe_res_busy;

  // A result read takes every bank for a cycle, so a step that needs its read then waits.
  assign stall_res = acc_pipe_res_busy && step_q[STAGE_READ].valid && step_q[STAGE_READ].read;
  assign advance   = !stall_res && !acc_pipe_wb_stall;

  // BURST INTAKE AND PASSES
  logic [RSLOT_W-1:0] step_slots_slot;
  logic [COPY_W-1:0] step_slots_bank;
  logic [WORD_W-1:0] step_slots_word;
  logic [HALVES-1:0] slots_step_init;
  logic [TERM_POS_W-1:0] slots_step_tail;
  logic [ROW_BURSTS_W-1:0] slots_step_term_bursts;
  logic step_slots_init_valid;
  logic [HALVES-1:0] step_slots_init_halves;
  logic step_slots_term_valid;
  logic step_slots_term_done;
  logic [DIM16_W-1:0] step_slots_term_dim16;
  logic step_pipe_valid;
  rd_step_t step_pipe_step;
  logic [PAYLOAD_W-1:0] step_pipe_raw;
  logic [LANES-1:0][7:0] step_pipe_q;
  logic [FP32_W-1:0] step_pipe_scale;
  logic [FP32_W-1:0] step_pipe_bias;

  cnmp_rank_rd_step u_step (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rr_rd_valid           (rr_rd_valid),
      .rr_rd_burst           (rr_rd_burst),
      .rd_rr_ready           (rd_rr_ready),
      .slots_state           (slots_state),
      .step_slots_slot       (step_slots_slot),
      .step_slots_bank       (step_slots_bank),
      .step_slots_word       (step_slots_word),
      .slots_step_init       (slots_step_init),
      .slots_step_tail       (slots_step_tail),
      .slots_step_term_bursts(slots_step_term_bursts),
      .step_slots_init_valid (step_slots_init_valid),
      .step_slots_init_halves(step_slots_init_halves),
      .step_slots_term_valid (step_slots_term_valid),
      .step_slots_term_done  (step_slots_term_done),
      .step_slots_term_dim16 (step_slots_term_dim16),
      .pipe_step_recent      (step_q[HAZARD_GAP-1:1]),
      .pipe_step_advance     (advance),
      .step_pipe_valid       (step_pipe_valid),
      .step_pipe_step        (step_pipe_step),
      .step_pipe_raw         (step_pipe_raw),
      .step_pipe_q           (step_pipe_q),
      .step_pipe_scale       (step_pipe_scale),
      .step_pipe_bias        (step_pipe_bias)
  );

  // STEP RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (advance) begin
      step_q[1] <= step_pipe_valid ? step_pipe_step : '0;
      for (int stage = 2; stage <= STAGE_DONE; stage++) begin
        step_q[stage] <= step_q[stage-1];
      end
    end
  end

  // STAGE 1 LANES
  logic [PAYLOAD_W-1:0] raw_q[STAGE_DEQ:STAGE_RAW_LAST];
  logic [LANES-1:0][7:0] q_s1_q;
  logic [FP32_W-1:0] scale_s1_q;
  logic [FP32_W-1:0] bias_s1_q;

  always_ff @(posedge clk) begin
    if (advance && step_pipe_valid) begin
      raw_q[STAGE_DEQ] <= step_pipe_raw;
      q_s1_q <= step_pipe_q;
      scale_s1_q <= step_pipe_scale;
      bias_s1_q <= step_pipe_bias;
    end
    if (advance) begin
      for (int stage = STAGE_DEQ + 1; stage <= STAGE_RAW_LAST; stage++) begin
        raw_q[stage] <= raw_q[stage-1];
      end
    end
  end

  // FLOATING-POINT UNPACK
  logic [LANES-1:0][FP32_W-1:0] unpacked;
  logic [LANES-1:0][FP32_W-1:0] x_mul_q;

  cnmp_rank_unpack u_unpack (
      .in_raw   (raw_q[STAGE_RAW_LAST]),
      .in_fmt   (step_q[STAGE_RAW_LAST].fmt),
      .in_swap  (step_q[STAGE_RAW_LAST].swap),
      .out_lanes(unpacked)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      x_mul_q <= unpacked;
    end
  end

  // LANES
  logic mul_int;
  logic [LANES-1:0][FP32_W-1:0] add_operand;
  logic [LANES-1:0][FP32_W-1:0] sum;
  logic [ACC_WORD_W-1:0] acc_pipe_rd_data;

  // Lane valids run alongside the step records and are compared with them by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] deq_valid;
  logic [LANES-1:0] mul_valid;
  logic [LANES-1:0] add_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mul_int = (step_q[STAGE_MUL].fmt == FMT_INT8) || (step_q[STAGE_MUL].fmt == FMT_INT4);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int Half = lane / HALF_LANES;

    logic [FP32_W-1:0] dequantized;
    logic [FP32_W-1:0] product;
    logic [FP32_W-1:0] acc_value;

    cnmp_fp_dequant u_dequant (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (advance),
        .in_valid (step_q[STAGE_DEQ].valid),
        .in_scale (scale_s1_q),
        .in_bias  (bias_s1_q),
        .in_q     (q_s1_q[lane]),
        .out_valid(deq_valid[lane]),
        .out_value(dequantized)
    );

    cnmp_fp32_mul u_mul (
        .clk        (clk),
        .rst_n      (rst_n),
        .en         (advance),
        .in_valid   (step_q[STAGE_MUL].valid),
        .in_a       (mul_int ? dequantized : x_mul_q[lane]),
        .in_b       (step_q[STAGE_MUL].weight),
        .out_valid  (mul_valid[lane]),
        .out_product(product)
    );

    // A copy's first term is added to -0.0, which returns it unchanged. The sum of the step
    // three stages ahead is forwarded when it covers the same half.
    always_comb begin
      acc_value = acc_pipe_rd_data[FP32_W*lane+:FP32_W];
      if (step_q[STAGE_DONE].valid && step_q[STAGE_DONE].halves[Half]
          && step_q[STAGE_DONE].slot == step_q[STAGE_ADD].slot
          && step_q[STAGE_DONE].bank == step_q[STAGE_ADD].bank
          && step_q[STAGE_DONE].word == step_q[STAGE_ADD].word) begin
        acc_value = sum[lane];
      end
      add_operand[lane] = step_q[STAGE_ADD].first[Half] ? FP32_NEG_ZERO : acc_value;
    end

    cnmp_fp32_add u_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (advance),
        .in_valid (step_q[STAGE_ADD].valid),
        .in_a     (product),
        .in_b     (add_operand[lane]),
        .out_valid(add_valid[lane]),
        .out_sum  (sum[lane])
    );
  end

  // ACCUMULATORS
  logic [HALVES-1:0][HALF_W-1:0] done_data;

  assign done_data = sum;

  cnmp_rank_acc u_acc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .res_rd_acc_rd_valid (res_rd_acc_rd_valid),
      .res_rd_acc_rd_slot  (res_rd_acc_rd_slot),
      .res_rd_acc_rd_word  (res_rd_acc_rd_word),
      .rd_res_acc_rd_valid (rd_res_acc_rd_valid),
      .rd_res_acc_rd_data  (rd_res_acc_rd_data),
      .acc_pipe_res_busy   (acc_pipe_res_busy),
      .pipe_acc_rd_valid   (advance && step_q[STAGE_READ].valid && step_q[STAGE_READ].read),
      .pipe_acc_rd_bank    (step_q[STAGE_READ].bank),
      .pipe_acc_rd_addr    ({step_q[STAGE_READ].slot, step_q[STAGE_READ].word}),
      .pipe_acc_advance    (advance),
      .acc_pipe_rd_data    (acc_pipe_rd_data),
      .pipe_acc_done_valid (step_q[STAGE_DONE].valid && (step_q[STAGE_DONE].halves != '0)),
      .pipe_acc_done_bank  (step_q[STAGE_DONE].bank),
      .pipe_acc_done_addr  ({step_q[STAGE_DONE].slot, step_q[STAGE_DONE].word}),
      .pipe_acc_done_halves(step_q[STAGE_DONE].halves),
      .pipe_acc_done_data  (done_data),
      .acc_pipe_wb_stall   (acc_pipe_wb_stall)
  );

  // TERM PLACE RETURN
  // The place of a popped term is free once the head has moved, in the cycle after the pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_sched_term_free_valid <= 1'b0;
      rd_sched_term_free_slot  <= '0;
    end else begin
      rd_sched_term_free_valid <= res_rd_term_pop_valid;
      if (res_rd_term_pop_valid) begin
        rd_sched_term_free_slot <= res_rd_term_pop_slot;
      end
    end
  end

  // SLOT STATE
  logic [RANK_SLOTS-1:0] slots_active;

  always_comb begin
    for (int slot = 0; slot < RANK_SLOTS; slot++) begin
      slots_active[slot] = slots_state[slot].active;
    end
  end

  cnmp_rank_rd_slots u_slots (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slots_rd_open_valid     (slots_rd_open_valid),
      .slots_rd_open_slot      (slots_rd_open_slot),
      .ag_rd_slot_alloc_valid  (ag_rd_slot_alloc_valid),
      .ag_rd_slot_alloc_slot   (ag_rd_slot_alloc_slot),
      .res_rd_term_pop_valid   (res_rd_term_pop_valid),
      .res_rd_term_pop_slot    (res_rd_term_pop_slot),
      .slots_active            (slots_active),
      .step_slots_slot         (step_slots_slot),
      .step_slots_bank         (step_slots_bank),
      .step_slots_word         (step_slots_word),
      .slots_step_init         (slots_step_init),
      .slots_step_tail         (slots_step_tail),
      .slots_step_term_bursts  (slots_step_term_bursts),
      .step_slots_init_valid   (step_slots_init_valid),
      .step_slots_init_halves  (step_slots_init_halves),
      .step_slots_term_valid   (step_slots_term_valid),
      .step_slots_term_done    (step_slots_term_done),
      .step_slots_term_dim16   (step_slots_term_dim16),
      .pipe_slots_done_valid   (advance && step_q[STAGE_DONE].valid),
      .pipe_slots_done_slot    (step_q[STAGE_DONE].slot),
      .pipe_slots_done_last    (step_q[STAGE_DONE].last),
      .pipe_slots_done_end_mark(step_q[STAGE_DONE].end_mark),
      .pipe_slots_done_poison  (step_q[STAGE_DONE].poison),
      .pipe_slots_done_cause   (step_q[STAGE_DONE].cause),
      .pipe_slots_done_term    (step_q[STAGE_DONE].term),
      .rd_res_complete         (rd_res_complete),
      .rd_res_error            (rd_res_error),
      .rd_res_cause            (rd_res_cause),
      .rd_res_touched          (rd_res_touched),
      .rd_res_term_avail       (rd_res_term_avail),
      .rd_res_term_head        (rd_res_term_head)
  );

endmodule
