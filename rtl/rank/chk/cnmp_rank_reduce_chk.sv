// Assertions on the reduction: slot activity, outstanding counts, hazards and read latency.
module cnmp_rank_reduce_chk
  import cnmp_pkg::*;
#(
    parameter int OUTSTANDING_W,
    parameter int WORD_W,
    parameter int HALVES,
    parameter int RING_HALVES,
    parameter int RING_HALVES_W,
    parameter int DIM16_W
) (
    input logic clk,
    input logic rst_n,

    // Intake
    input logic                         rr_rd_valid,
    input logic                         rd_rr_ready,
    input logic        [   RSLOT_W-1:0] burst_slot,
    input slot_state_t [RANK_SLOTS-1:0] slots_state,

    // Slot counts
    input logic [RANK_SLOTS-1:0][OUTSTANDING_W-1:0] outstanding,
    input logic [RANK_SLOTS-1:0][ TERM_COUNT_W-1:0] term_avail,
    input logic                                     ag_rd_slot_alloc_valid,
    input logic [   RSLOT_W-1:0]                    ag_rd_slot_alloc_slot,
    input logic                                     slots_rd_open_valid,
    input logic [   RSLOT_W-1:0]                    slots_rd_open_slot,
    input logic                                     done_valid,
    input logic                                     done_last,
    input logic [   RSLOT_W-1:0]                    done_slot,
    input logic                                     res_rd_term_pop_valid,
    input logic [   RSLOT_W-1:0]                    res_rd_term_pop_slot,

    // First burst of a deterministic term issued into an open slot
    input logic               term_start,
    input logic [RSLOT_W-1:0] term_slot,
    input logic [DIM16_W-1:0] term_dim16,

    // Slot row write of the step unit and the write-back buffer push
    input logic               row_write_valid,
    input logic [RSLOT_W-1:0] row_write_slot,
    input logic               advance,
    input logic               stall_now,        // stall conditions of the current cycle
    input logic               wb_push,
    input logic               wb_place,

    // Read-modify-write gap: the step in the add stage and the two steps after it
    input logic                                                        add_valid,
    input logic                                                        add_read,
    input logic [RSLOT_W+COPY_W+WORD_W-1:0]                            add_addr,
    input logic [               HALVES-1:0]                            add_halves,
    input logic [                      1:0]                            next_valid,
    input logic [                      1:0][RSLOT_W+COPY_W+WORD_W-1:0] next_addr,
    input logic [                      1:0][               HALVES-1:0] next_halves,

    // Newest sum of every half: buffer pushes, and the operands of the step in the add stage
    input logic                                                    push_valid,
    input logic [RSLOT_W+COPY_W+WORD_W-1:0]                        push_index,   // slot, copy, word
    input logic [               HALVES-1:0]                        push_halves,
    input logic [               HALVES-1:0][ACC_WORD_W/HALVES-1:0] push_data,
    input logic [RSLOT_W+COPY_W+WORD_W-1:0]                        add_index,
    input logic [               HALVES-1:0]                        add_first,
    input logic [               HALVES-1:0]                        add_forward,  // lane selects
    input logic [               HALVES-1:0][ACC_WORD_W/HALVES-1:0] add_data,

    // Lane pipeline alignment
    input logic             step_mul_valid,
    input logic             step_add_valid,
    input logic             step_done_valid,
    input logic [LANES-1:0] deq_valid,
    input logic [LANES-1:0] mul_valid,
    input logic [LANES-1:0] lane_add_valid,

    // Accumulator port
    input logic res_busy,
    input logic acc_rd_valid,
    input logic res_rd_acc_rd_valid,
    input logic rd_res_acc_rd_valid
);

  // SLOTS
  a_burst_slot_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_rd_valid && rd_rr_ready |-> slots_state[burst_slot].active);

  a_outstanding_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_last |-> outstanding[done_slot] != '0);

  a_outstanding_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ag_rd_slot_alloc_valid |-> outstanding[ag_rd_slot_alloc_slot] != '1);

  a_open_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slots_rd_open_valid |-> outstanding[slots_rd_open_slot] == '0
          && !(ag_rd_slot_alloc_valid && ag_rd_slot_alloc_slot == slots_rd_open_slot));

  a_pop_available_term :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_rd_term_pop_valid |-> term_avail[res_rd_term_pop_slot] != '0);

  // TERM PLACES
  // Reference count of ring halves held by started, unpopped terms. The scheduler admits a
  // deterministic row only with a place free, so a starting term always fits.
  logic [RANK_SLOTS-1:0][RING_HALVES_W-1:0] ring_used_q;
  logic [RANK_SLOTS-1:0][DIM16_W-1:0] ring_dim16_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_used_q  <= '0;
      ring_dim16_q <= '0;
    end else begin
      for (int slot = 0; slot < RANK_SLOTS; slot++) begin
        logic start_here;
        logic pop_here;
        start_here = term_start && term_slot == RSLOT_W'(slot);
        pop_here   = res_rd_term_pop_valid && res_rd_term_pop_slot == RSLOT_W'(slot);
        if (slots_rd_open_valid && slots_rd_open_slot == RSLOT_W'(slot)) begin
          ring_used_q[slot] <= '0;
        end else if (start_here || pop_here) begin
          ring_used_q[slot] <= ring_used_q[slot]
              + (start_here ? RING_HALVES_W'(term_dim16) : '0)
              - (pop_here ? RING_HALVES_W'(ring_dim16_q[slot]) : '0);
        end
        if (start_here) ring_dim16_q[slot] <= term_dim16;
      end
    end
  end

  a_term_place_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_start |-> ring_used_q[term_slot] + RING_HALVES_W'(term_dim16)
          <= RING_HALVES_W'(RING_HALVES));

  // A row is written back one cycle after its issue, and an open comes only once every
  // burst of the slot is done, so the two never meet.
  a_row_write_not_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_write_valid && slots_rd_open_valid |-> row_write_slot != slots_rd_open_slot);

  // The registered enable equals the stall conditions of its own cycle.
  a_advance_exact :
  assert property (@(posedge clk) disable iff (!rst_n) advance == !stall_now);

  a_wb_push_place :
  assert property (@(posedge clk) disable iff (!rst_n) wb_push |-> wb_place);

  // HAZARDS
  for (genvar ahead = 0; ahead < 2; ahead++) begin : g_gap
    a_read_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid && add_read && next_valid[ahead] && next_addr[ahead] == add_addr
        |-> (next_halves[ahead] & add_halves) == '0);
  end

  // NEWEST VALUE
  // The shadow is indexed by slot, copy and word, not by bank, so a placement that puts two
  // copies in one place reads a value other than the newest. The shadow is written at the
  // push, so a sum pushed in the cycle of the add is taken from the push itself. The operand
  // is rebuilt from the lane's own forward select, which catches a missed and a false forward.
  localparam int HalfWidth = ACC_WORD_W / HALVES;
  localparam int Places = 2 ** (RSLOT_W + COPY_W + WORD_W);

  logic [HalfWidth-1:0] newest_q[Places][HALVES];
  logic [HALVES-1:0][HalfWidth-1:0] newest_expected;
  logic [HALVES-1:0][HalfWidth-1:0] newest_used;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      for (int half = 0; half < HALVES; half++) begin
        if (push_halves[half]) newest_q[push_index][half] <= push_data[half];
      end
    end
  end

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      newest_expected[half] = push_valid && push_halves[half] && push_index == add_index
          ? push_data[half] : newest_q[add_index][half];
      newest_used[half] = add_forward[half] ? push_data[half] : add_data[half];
    end
  end

  for (genvar half = 0; half < HALVES; half++) begin : g_newest
    a_read_newest :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance && add_valid && add_read && add_halves[half] && !add_first[half]
        |-> newest_used[half] == newest_expected[half]);
  end

  // LANES
  a_dequant_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid == {LANES{step_mul_valid}});

  a_mul_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mul_valid == {LANES{step_add_valid}});

  a_add_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) lane_add_valid == {LANES{step_done_valid}});

  // ACCUMULATOR PORT
  a_read_not_during_result :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rd_valid |-> !res_busy);

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_rd_acc_rd_valid |-> ##3 rd_res_acc_rd_valid);

  a_result_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) rd_res_acc_rd_valid |-> $past(
      res_rd_acc_rd_valid, 3
  ));

endmodule
