// Row stream, allocation and read queue request rules of the address generator.
module cnmp_rank_addr_gen_chk
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     mbx_ag_row_valid,
    input row_req_t                 mbx_ag_row,
    input logic                     ag_mbx_row_ready,
    input logic                     rr_ag_free_valid,
    input logic     [ RB_IDX_W-1:0] rr_ag_free_idx,
    input logic                     ag_rr_alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_meta_t                 ag_rr_alloc_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     ag_rd_slot_alloc_valid,
    input logic     [  RSLOT_W-1:0] ag_rd_slot_alloc_slot,
    input logic     [NUM_SUBCH-1:0] ag_ds_req_valid,
    input rq_req_t  [NUM_SUBCH-1:0] ag_ds_req,
    input logic                     ag_regs_bounds_err_valid
);

  // Entries allocated for a read and not yet queued.
  logic [RB_ENTRIES-1:0] pending_q;
  logic data_alloc;

  assign data_alloc = ag_rr_alloc_valid && !ag_rr_alloc_meta.marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (ag_ds_req_valid[s]) pending_q[ag_ds_req[s].rb_idx] <= 1'b0;
      end
      if (data_alloc) pending_q[rr_ag_free_idx] <= 1'b1;
    end
  end

  // ROW STREAM
  a_row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mbx_ag_row_valid && !ag_mbx_row_ready) |=> mbx_ag_row_valid && $stable(
      mbx_ag_row
  ));

  // ALLOCATION
  a_alloc_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ag_rr_alloc_valid |-> rr_ag_free_valid);

  a_slot_with_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ag_rd_slot_alloc_valid == ag_rr_alloc_valid)
      && (!ag_rr_alloc_valid || (ag_rd_slot_alloc_slot == ag_rr_alloc_meta.rank_slot)));

  a_alloc_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) data_alloc |-> !pending_q[rr_ag_free_idx]);

  a_marker_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ag_rr_alloc_valid && ag_rr_alloc_meta.marker) |=> (ag_ds_req_valid == '0));

  a_poison_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ag_rr_alloc_valid && ag_rr_alloc_meta.poison
       && (ag_rr_alloc_meta.cause inside {CAUSE_OWNER, CAUSE_BOUNDS}))
      |-> ag_rr_alloc_meta.marker);

  a_bounds_err_with_marker :
  assert property (@(posedge clk) disable iff (!rst_n) ag_regs_bounds_err_valid |-> $past(
      ag_rr_alloc_valid && ag_rr_alloc_meta.marker && ag_rr_alloc_meta.poison
  ));

  // READ QUEUE REQUESTS
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ag_ds_req_valid));

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    a_allocated_before_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        ag_ds_req_valid[s] |-> pending_q[ag_ds_req[s].rb_idx]);

    a_queued_on_subch :
    assert property (@(posedge clk) disable iff (!rst_n)
        (data_alloc && (ag_rr_alloc_meta.subch == 1'(s))) |=> ag_ds_req_valid[s]);
  end

endmodule
