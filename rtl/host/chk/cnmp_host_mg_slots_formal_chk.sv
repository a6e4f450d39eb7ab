// Chunk ownership checks of the merge slot table, as proved in its formal harness.
module cnmp_host_mg_slots_formal_chk
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  sp_mg_bag_start_valid,
    // Only the slot and tenant of a start are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input bag_start_t                            sp_mg_bag_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  wr_slots_free_valid,
    input logic       [ MSLOT_W-1:0]             wr_slots_free_slot,
    input logic                                  ab_slots_free_valid,
    input logic       [ MSLOT_W-1:0]             ab_slots_free_slot,
    input logic       [MG_LANES-1:0]             slots_add_accept_s1,
    input logic       [MG_LANES-1:0]             slots_det_take_s1,
    /* verilator lint_off UNUSEDSIGNAL */
    input rsp_hdr_t   [MG_LANES-1:0]             in_slots_hdr_s1
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The tenant of each slot's bag and the number of times the slot was freed are kept from
  // the ports alone. A chunk may be added only while a bag holds its slot, only for that
  // bag's tenant and only with the generation that the uses give.
  logic [MERGE_SLOTS-1:0] held_q;
  logic [MERGE_SLOTS-1:0][TENANT_W-1:0] tenant_q;
  logic [MERGE_SLOTS-1:0][GEN_W-1:0] uses_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      tenant_q <= '0;
      uses_q <= '0;
    end else begin
      if (sp_mg_bag_start_valid) begin
        held_q[sp_mg_bag_start.merge_slot] <= 1'b1;
        tenant_q[sp_mg_bag_start.merge_slot] <= sp_mg_bag_start.tenant;
      end
      if (wr_slots_free_valid) begin
        held_q[wr_slots_free_slot] <= 1'b0;
        uses_q[wr_slots_free_slot] <= uses_q[wr_slots_free_slot] + 1'b1;
      end
      if (ab_slots_free_valid) begin
        held_q[ab_slots_free_slot] <= 1'b0;
        uses_q[ab_slots_free_slot] <= uses_q[ab_slots_free_slot] + 1'b1;
      end
    end
  end

  for (genvar l = 0; l < MG_LANES; l++) begin : g_lane
    logic [MSLOT_W-1:0] slot;

    assign slot = in_slots_hdr_s1[l].merge_slot;

    a_chunk_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        (slots_add_accept_s1[l] || slots_det_take_s1[l]) |->
        held_q[slot] && (in_slots_hdr_s1[l].tenant == tenant_q[slot]) &&
        (in_slots_hdr_s1[l].gen == uses_q[slot]));
  end

endmodule
