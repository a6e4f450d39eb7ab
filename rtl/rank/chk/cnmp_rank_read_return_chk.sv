// Assertions on the read return: beat capture, entry life cycle and the release stream.
module cnmp_rank_read_return_chk
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Subchannel assembly
    input logic [NUM_SUBCH-1:0] burst_done,
    input logic [NUM_SUBCH-1:0] burst_held,
    input logic [NUM_SUBCH-1:0] burst_taken,
    input logic [NUM_SUBCH-1:0] ds_rr_rd_valid,
    input logic [NUM_SUBCH-1:0] issue_in_ready,
    input logic [NUM_SUBCH-1:0] issue_out_valid,
    input logic [NUM_SUBCH-1:0] half_valid,

    // Entries
    input logic        [RB_ENTRIES-1:0]               busy,
    input logic        [RB_ENTRIES-1:0]               filled,
    input logic        [RB_ENTRIES-1:0]               param_ready,
    input logic        [RB_ENTRIES-1:0]               needs_param,
    input logic                                       ag_rr_alloc_valid,
    input logic                                       rr_ag_free_valid,
    input logic        [  RB_IDX_W-1:0]               rr_ag_free_idx,
    input logic                                       wr_valid,
    input logic        [  RB_IDX_W-1:0]               wr_idx,
    input rb_meta_t    [RB_ENTRIES-1:0]               meta,
    input logic        [ NUM_SUBCH-1:0]               ds_rr_discard_valid,
    input logic        [ NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_discard_idx,
    input slot_state_t [RANK_SLOTS-1:0]               slots_state,
    input logic                                       pick,
    input logic        [  RB_IDX_W-1:0]               pick_idx,
    input logic                                       handover_valid,
    input logic                                       handover_ready,

    // Release stream
    input logic      rr_rd_valid,
    input logic      rd_rr_ready,
    input rr_burst_t rr_rd_burst
);

  // CYCLES SINCE RESET
  localparam int StrayWindow = 64;  // well past the device read latency

  localparam int SinceWidth = $clog2(StrayWindow + 1);

  logic [SinceWidth-1:0] since_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q < SinceWidth'(StrayWindow)) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // BEATS
  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_subch
    a_no_beat_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        burst_done[subch] |-> !burst_held[subch] || burst_taken[subch]);

    a_issue_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        ds_rr_rd_valid[subch] |-> issue_in_ready[subch]);

    a_data_after_rd :
    assert property (@(posedge clk) disable iff (!rst_n)
        burst_done[subch] |-> issue_out_valid[subch]);

    // The assembly drops a half with no issued read, which only data of reads issued before
    // a rank reset may be.
    a_stray_half_after_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        half_valid[subch] && !issue_out_valid[subch] |-> since_reset_q < SinceWidth'(StrayWindow));
  end

  // ENTRIES
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ag_rr_alloc_valid |-> rr_ag_free_valid && !busy[rr_ag_free_idx]);

  a_fill_busy_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> busy[wr_idx] && !filled[wr_idx]);

  a_release_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> busy[pick_idx] && filled[pick_idx]);

  a_release_after_param :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick && needs_param[pick_idx] |-> param_ready[pick_idx]);

  // An entry is held only for an open slot, so every entry is free once no slot is open.
  logic [RB_ENTRIES-1:0] held_for_closed;

  always_comb begin
    for (int entry = 0; entry < RB_ENTRIES; entry++) begin
      held_for_closed[entry] = busy[entry] && !slots_state[meta[entry].rank_slot].active;
    end
  end

  a_entry_of_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n) held_for_closed == '0);

  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_discard
    a_discard_unread :
    assert property (@(posedge clk) disable iff (!rst_n)
        ds_rr_discard_valid[subch] |-> busy[ds_rr_discard_idx[subch]]
            && !filled[ds_rr_discard_idx[subch]]
            && slots_state[meta[ds_rr_discard_idx[subch]].rank_slot].aborted);

    a_discard_not_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        ds_rr_discard_valid[subch] && wr_valid |-> ds_rr_discard_idx[subch] != wr_idx);
  end

  a_discard_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      &ds_rr_discard_valid |-> ds_rr_discard_idx[0] != ds_rr_discard_idx[1]);

  a_handover_room :
  assert property (@(posedge clk) disable iff (!rst_n) handover_valid |-> handover_ready);

  // RELEASE STREAM
  a_release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_rd_valid && !rd_rr_ready |=> rr_rd_valid && $stable(
      rr_rd_burst
  ));

endmodule
