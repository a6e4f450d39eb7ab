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

    // Entries
    input logic [RB_ENTRIES-1:0] busy,
    input logic [RB_ENTRIES-1:0] filled,
    input logic [RB_ENTRIES-1:0] param_ready,
    input logic [RB_ENTRIES-1:0] needs_param,
    input logic                  ag_rr_alloc_valid,
    input logic                  rr_ag_free_valid,
    input logic [  RB_IDX_W-1:0] rr_ag_free_idx,
    input logic                  wr_valid,
    input logic [  RB_IDX_W-1:0] wr_idx,
    input logic                  pick,
    input logic [  RB_IDX_W-1:0] pick_idx,
    input logic                  handover_valid,
    input logic                  handover_ready,

    // Release stream
    input logic      rr_rd_valid,
    input logic      rd_rr_ready,
    input rr_burst_t rr_rd_burst
);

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

  a_handover_room :
  assert property (@(posedge clk) disable iff (!rst_n) handover_valid |-> handover_ready);

  // RELEASE STREAM
  a_release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_rd_valid && !rd_rr_ready |=> rr_rd_valid && $stable(
      rr_rd_burst
  ));

endmodule
