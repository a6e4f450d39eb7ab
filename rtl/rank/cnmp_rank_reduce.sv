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
  // The enable of every pipeline register is one flop, decided a cycle ahead from the steps
  // that will then be at the read and done stages. A result read then holds a step that
  // wants its accumulator read, and a sum that finds the write-back buffer full with no
  // entry of its own address holds the pipeline until a bank drains one.
  rd_step_t [STAGE_DONE:1] step_q;
  logic advance_q;
  logic advance;
  logic read_next;
  logic done_next;  // step at the done stage next cycle pushes a sum
  logic [COPY_W-1:0] done_next_bank;
  logic [ACC_ADDR_W-1:0] done_next_addr;
  logic acc_pipe_wb_stall_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic acc_pipe_res_busy;  // read by the checker
  /* verilator lint_on UNUSEDSIGNAL */

  assign advance = advance_q;
  assign read_next = advance ? step_q[STAGE_READ-1].valid && step_q[STAGE_READ-1].read
      : step_q[STAGE_READ].valid && step_q[STAGE_READ].read;

  always_comb begin
    if (advance) begin
      done_next = step_q[STAGE_DONE-1].valid && (step_q[STAGE_DONE-1].halves != '0);
      done_next_bank = step_q[STAGE_DONE-1].bank;
      done_next_addr = {step_q[STAGE_DONE-1].slot, step_q[STAGE_DONE-1].word};
    end else begin
      done_next = step_q[STAGE_DONE].valid && (step_q[STAGE_DONE].halves != '0);
      done_next_bank = step_q[STAGE_DONE].bank;
      done_next_addr = {step_q[STAGE_DONE].slot, step_q[STAGE_DONE].word};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q <= 1'b1;
    end else begin
      advance_q <= !(res_rd_acc_rd_valid && read_next) && !(done_next && acc_pipe_wb_stall_next);
    end
  end

  // BURST INTAKE AND PASSES
  logic [RSLOT_W-1:0] step_slots_slot;
  slot_row_t slots_step_row;
  logic step_slots_write_valid;
  logic [RSLOT_W-1:0] step_slots_write_slot;
  slot_row_t step_slots_write_row;
  logic step_slots_term_valid;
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
      .slots_step_row        (slots_step_row),
      .step_slots_write_valid(step_slots_write_valid),
      .step_slots_write_slot (step_slots_write_slot),
      .step_slots_write_row  (step_slots_write_row),
      .step_slots_term_valid (step_slots_term_valid),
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
  // The bank of a step is placed from the registered stage 1 record, which keeps the sum off
  // the issue path. Nothing reads it before the accumulator read at stage 6.
  rd_step_t placed_step;

  always_comb begin
    placed_step = step_q[1];
    placed_step.bank =
        acc_bank(step_q[1].copy, step_q[1].word[COPY_W-1:0], step_q[1].slot[COPY_W-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (advance) begin
      step_q[1] <= step_pipe_valid ? step_pipe_step : '0;
      step_q[2] <= placed_step;
      for (int stage = 3; stage <= STAGE_DONE; stage++) begin
        step_q[stage] <= step_q[stage-1];
      end
    end
  end

  // RAW BURST
  logic [PAYLOAD_W-1:0] raw_q[STAGE_DEQ:STAGE_RAW_LAST];

  always_ff @(posedge clk) begin
    if (advance) begin
      raw_q[STAGE_DEQ] <= step_pipe_raw;
      for (int stage = STAGE_DEQ + 1; stage <= STAGE_RAW_LAST; stage++) begin
        raw_q[stage] <= raw_q[stage-1];
      end
    end
  end

  // SUM FORWARDING
  // Decided for the step about to enter the add stage against the one about to be done.
  logic same_word_next;
  logic [HALVES-1:0] forward_next;

  assign same_word_next = step_q[STAGE_DONE-1].valid
      && step_q[STAGE_DONE-1].slot == step_q[STAGE_ADD-1].slot
      && step_q[STAGE_DONE-1].bank == step_q[STAGE_ADD-1].bank
      && step_q[STAGE_DONE-1].word == step_q[STAGE_ADD-1].word;
  assign forward_next = same_word_next ? step_q[STAGE_DONE-1].halves : '0;

  // LANES
  logic [LANES-1:0][FP32_W-1:0] sum;
  logic [ACC_WORD_W-1:0] acc_pipe_rd_data;
  logic [PAYLOAD_W-1:0] raw_unpack;

  // Lane valids run alongside the step records and are compared with them by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] deq_valid;
  logic [LANES-1:0] mul_valid;
  logic [LANES-1:0] add_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign raw_unpack = raw_q[STAGE_RAW_LAST];

  // Lane l holds element l of the pass, or element l^16 when the halves are swapped. An FP32
  // burst fills one half of the lanes with its 16 elements.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int Half = lane / HALF_LANES;
    localparam int Other = lane ^ HALF_LANES;

    cnmp_rank_rd_lane u_lane (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .pipe_lane_advance      (advance),
        .pipe_lane_issue_valid  (step_pipe_valid),
        .pipe_lane_issue_q      (step_pipe_q[lane]),
        .pipe_lane_issue_scale  (step_pipe_scale),
        .pipe_lane_issue_bias   (step_pipe_bias),
        .pipe_lane_unpack_fmt   (step_q[STAGE_RAW_LAST-1].fmt),
        .pipe_lane_unpack_swap  (step_q[STAGE_RAW_LAST-1].swap),
        .pipe_lane_raw_half     (raw_unpack[16*lane+:16]),
        .pipe_lane_raw_half_swap(raw_unpack[16*Other+:16]),
        .pipe_lane_raw_word     (raw_unpack[FP32_W*(lane%HALF_LANES)+:FP32_W]),
        .pipe_lane_mul_fmt      (step_q[STAGE_MUL-1].fmt),
        .pipe_lane_mul_weight   (step_q[STAGE_MUL-1].weight),
        .pipe_lane_add_first    (step_q[STAGE_ADD-1].first[Half]),
        .pipe_lane_add_forward  (forward_next[Half]),
        .acc_lane_value         (acc_pipe_rd_data[FP32_W*lane+:FP32_W]),
        .lane_pipe_deq_valid    (deq_valid[lane]),
        .lane_pipe_mul_valid    (mul_valid[lane]),
        .lane_pipe_add_valid    (add_valid[lane]),
        .lane_pipe_sum          (sum[lane])
    );
  end

  // ACCUMULATORS
  logic [HALVES-1:0][HALF_W-1:0] done_data;

  assign done_data = sum;

  cnmp_rank_acc u_acc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .res_rd_acc_rd_valid   (res_rd_acc_rd_valid),
      .res_rd_acc_rd_slot    (res_rd_acc_rd_slot),
      .res_rd_acc_rd_word    (res_rd_acc_rd_word),
      .rd_res_acc_rd_valid   (rd_res_acc_rd_valid),
      .rd_res_acc_rd_data    (rd_res_acc_rd_data),
      .acc_pipe_res_busy     (acc_pipe_res_busy),
      .pipe_acc_rd_valid     (advance && step_q[STAGE_READ].valid && step_q[STAGE_READ].read),
      .pipe_acc_rd_bank      (step_q[STAGE_READ].bank),
      .pipe_acc_rd_addr      ({step_q[STAGE_READ].slot, step_q[STAGE_READ].word}),
      .pipe_acc_advance      (advance),
      .acc_pipe_rd_data      (acc_pipe_rd_data),
      .pipe_acc_done_valid   (step_q[STAGE_DONE].valid && (step_q[STAGE_DONE].halves != '0)),
      .pipe_acc_done_bank    (step_q[STAGE_DONE].bank),
      .pipe_acc_done_addr    ({step_q[STAGE_DONE].slot, step_q[STAGE_DONE].word}),
      .pipe_acc_done_halves  (step_q[STAGE_DONE].halves),
      .pipe_acc_done_data    (done_data),
      .pipe_acc_next_bank    (done_next_bank),
      .pipe_acc_next_addr    (done_next_addr),
      .acc_pipe_wb_stall_next(acc_pipe_wb_stall_next)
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
      .slots_step_row          (slots_step_row),
      .step_slots_write_valid  (step_slots_write_valid),
      .step_slots_write_slot   (step_slots_write_slot),
      .step_slots_write_row    (step_slots_write_row),
      .step_slots_term_valid   (step_slots_term_valid),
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
