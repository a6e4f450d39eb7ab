// Quota and slot state checks of the slot table.
module cnmp_rank_slots_chk
  import cnmp_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input rank_tenant_cfg_t [NUM_TENANTS-1:0]              regs_tenant_cfg,
    input slot_state_t      [ RANK_SLOTS-1:0]              state_q,
    input logic             [NUM_TENANTS-1:0][QUOTA_W-1:0] open_count_q,
    input logic                                            mbx_slots_open_valid,
    input logic             [    RSLOT_W-1:0]              mbx_slots_open_slot,
    input logic             [   TENANT_W-1:0]              mbx_slots_open_tenant,
    input logic                                            res_slots_free_valid,
    input logic             [    RSLOT_W-1:0]              res_slots_free_slot,
    input logic             [ RANK_SLOTS-1:0]              slots_res_free
);

  // OPEN AND FREE
  a_open_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_slots_open_valid |-> !state_q[mbx_slots_open_slot].active);

  a_open_under_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_slots_open_valid |->
      open_count_q[mbx_slots_open_tenant] <
      regs_tenant_cfg[mbx_slots_open_tenant].slot_quota);

  // A status read in the cycle after the write of a first packet must see its slot taken.
  a_open_shows_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_slots_open_valid |-> !slots_res_free[mbx_slots_open_slot]);

  a_free_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_slots_free_valid |-> state_q[res_slots_free_slot].active);

  // QUOTA
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    logic [QUOTA_W-1:0] active_count;

    always_comb begin
      active_count = '0;
      for (int s = 0; s < RANK_SLOTS; s++) begin
        active_count = active_count +
            QUOTA_W'(state_q[s].active && (state_q[s].tenant == TENANT_W'(t)));
      end
    end

    a_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n) open_count_q[t] == active_count);

    a_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_count_q[t] <= regs_tenant_cfg[t].slot_quota);
  end

  // FLAGS
  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_slot
    a_aborted_open :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[s].aborted |-> state_q[s].active);

    a_active_shows_taken :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[s].active |-> !slots_res_free[s]);
  end

endmodule
