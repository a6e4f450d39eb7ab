// FIFO, pick and row stream checks of the mailbox and decoder.
module cnmp_rank_mailbox_chk
  import cnmp_pkg::*;
  import cnmp_rank_mbx_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input rank_tenant_cfg_t [NUM_TENANTS-1:0]                  regs_tenant_cfg,
    input logic             [NUM_TENANTS-1:0][MBX_DEPTH_W-1:0] count_q,
    input logic             [NUM_TENANTS-1:0]                  empty_q,
    input logic             [NUM_TENANTS-1:0]                  count_one_q,
    input logic             [NUM_TENANTS-1:0]                  count_two_q,
    input logic             [NUM_TENANTS-1:0]                  count_three_q,
    input logic             [NUM_TENANTS-1:0]                  nonempty_q,
    input logic             [NUM_TENANTS-1:0]                  several_q,
    input logic             [NUM_TENANTS-1:0][  MBX_IDX_W-1:0] head_ptr_q,
    input logic             [NUM_TENANTS-1:0][  MBX_IDX_W-1:0] head_next_ptr,
    input mbx_entry_t       [NUM_TENANTS-1:0]                  head_entry_q,
    input mbx_entry_t       [NUM_TENANTS-1:0]                  next_entry_q,
    input mbx_entry_t       [NUM_TENANTS-1:0]                  third_entry_q,
    input logic             [NUM_TENANTS-1:0][  MBX_IDX_W-1:0] fetch_ptr_q,
    input mbx_entry_t                                          entry_q              [MBX_ENTRIES],
    input logic             [NUM_TENANTS-1:0]                  push,
    input logic             [NUM_TENANTS-1:0]                  pick_pop,
    input logic             [NUM_TENANTS-1:0]                  discard_pop,
    input logic             [NUM_TENANTS-1:0]                  flush,
    input logic                                                wr_accept,
    input logic                                                wr_drop,
    input logic                                                wr_open,
    input logic             [    RSLOT_W-1:0]                  wr_slot,
    input slot_state_t      [ RANK_SLOTS-1:0]                  slots_state,
    input slot_state_t      [ RANK_SLOTS-1:0]                  slots_next_state,
    input logic             [ RANK_SLOTS-1:0][MBX_DEPTH_W-1:0] slot_queued_q,
    input logic                                                sched_mbx_pick_valid,
    input logic             [   TENANT_W-1:0]                  sched_mbx_pick_tenant,
    input logic                                                pick_row,
    input logic                                                pick_marker,
    input logic                                                mbx_sched_cancel,
    input logic                                                read_valid_q,
    input logic                                                row_fifo_in_ready,
    input logic                                                mbx_ag_row_valid,
    input logic                                                ag_mbx_row_ready,
    input row_req_t                                            mbx_ag_row
);


  localparam int LimitWidth = MBX_DEPTH_W + 1;

  function automatic logic [MBX_IDX_W-1:0] region_step(logic [MBX_IDX_W-1:0] ptr,
                                                       logic [MBX_IDX_W-1:0] region_base,
                                                       logic [LimitWidth-1:0] region_limit);
    logic [LimitWidth-1:0] stepped;

    stepped = LimitWidth'(ptr) + 1'b1;
    return (stepped == region_limit) ? region_base : stepped[MBX_IDX_W-1:0];
  endfunction

  // FIFO OCCUPANCY
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    logic [MBX_DEPTH_W-1:0] depth;
    logic [ LimitWidth-1:0] limit;

    assign depth = regs_tenant_cfg[t].mbx_depth;
    assign limit = LimitWidth'(regs_tenant_cfg[t].mbx_base) + LimitWidth'(depth);

    a_count_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        (empty_q[t] == (count_q[t] == '0)) && (count_one_q[t] == (count_q[t] == MBX_DEPTH_W'(1))) &&
        (count_two_q[t] == (count_q[t] == MBX_DEPTH_W'(2))) &&
        (count_three_q[t] == (count_q[t] == MBX_DEPTH_W'(3))) &&
        (nonempty_q[t] == (count_q[t] != '0)) && (several_q[t] == (count_q[t] > MBX_DEPTH_W'(1))));

    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[t] <= depth);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) push[t] |-> count_q[t] < depth);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pick_pop[t] || discard_pop[t]) |-> count_q[t] != '0);

    a_one_pop :
    assert property (@(posedge clk) disable iff (!rst_n) !(pick_pop[t] && discard_pop[t]));

    a_head_in_region :
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[t] != '0) |->
        (head_ptr_q[t] >= regs_tenant_cfg[t].mbx_base) && (LimitWidth'(head_ptr_q[t]) < limit));

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) !flush[t] |=> count_q[t] == $past(
        count_q[t]
    ) + MBX_DEPTH_W'($past(
        push[t]
    )) - MBX_DEPTH_W'($past(
        pick_pop[t] || discard_pop[t]
    )));

    a_flush_empties :
    assert property (@(posedge clk) disable iff (!rst_n) flush[t] |=> count_q[t] == '0);

    // The two entry registers must hold copies of the flop entries they stand for.
    a_head_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[t] != '0) |-> head_entry_q[t] == entry_q[head_ptr_q[t]]);

    a_next_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[t] > MBX_DEPTH_W'(1)) |-> next_entry_q[t] == entry_q[head_next_ptr[t]]);

    // Places after the head, one region step at a time
    logic [MBX_IDX_W-1:0] second_ptr;
    logic [MBX_IDX_W-1:0] third_ptr;

    assign second_ptr = region_step(head_next_ptr[t], regs_tenant_cfg[t].mbx_base, limit);
    assign third_ptr  = region_step(second_ptr, regs_tenant_cfg[t].mbx_base, limit);

    a_third_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[t] > MBX_DEPTH_W'(2)) |-> third_entry_q[t] == entry_q[second_ptr]);

    a_fetch_ptr :
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[t] != '0) |-> fetch_ptr_q[t] == third_ptr);

    // The head flags leave out the open and free terms of the slot table, which is sound
    // only while the slot of a queued packet neither opens nor frees.
    a_head_slot_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[t] != '0) |->
        slots_state[head_entry_q[t].rank_slot].active &&
        slots_next_state[head_entry_q[t].rank_slot].active &&
        !(wr_open && (wr_slot == head_entry_q[t].rank_slot)));

    a_next_slot_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[t] > MBX_DEPTH_W'(1)) |->
        slots_state[next_entry_q[t].rank_slot].active &&
        slots_next_state[next_entry_q[t].rank_slot].active &&
        !(wr_open && (wr_slot == next_entry_q[t].rank_slot)));
  end

  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_slot
    a_queued_slot_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (slot_queued_q[s] != '0) |->
        slots_state[s].active && slots_next_state[s].active &&
        !(wr_open && (wr_slot == RSLOT_W'(s))));
  end

  a_accept_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_accept && wr_drop));

  // PICK IN FLIGHT
  // A pick carried out for a row finds a packet queued, unless the FIFO was flushed since the
  // pick was made, and then the pick is dropped and its credits given back.
  a_pick_has_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_row |-> count_q[sched_mbx_pick_tenant] != '0);

  a_pick_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) sched_mbx_pick_valid |-> $onehot(
      {pick_row, pick_marker, mbx_sched_cancel}
  ));

  logic [NUM_TENANTS-1:0] flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= '0;
    end else begin
      flushed_q <= flush;
    end
  end

  a_cancel_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_sched_cancel |-> flushed_q[sched_mbx_pick_tenant]);

  a_row_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_q |-> row_fifo_in_ready);

  // ROW STREAM
  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mbx_ag_row_valid && !ag_mbx_row_ready) |=> mbx_ag_row_valid && $stable(
      mbx_ag_row
  ));

endmodule
