// Descriptor tracking checks of the merge completion unit.
module cnmp_host_mg_cpl_chk
  import cnmp_pkg::*;
#(
    localparam int DescSlots = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                                         sp_mg_desc_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tenant and slot of a record are checked.
    input desc_track_t                                  sp_mg_desc,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                         wr_cpl_done_valid,
    input logic        [   TENANT_W-1:0]                wr_cpl_done_tenant,
    input logic        [NUM_TENANTS-1:0][DescSlots-1:0] desc_valid_q
);

  // DESCRIPTORS IN PROGRESS
  // Records counted from the splitter and completions counted from the writer, so the limit of
  // two per tenant is checked end to end, independently of the unit's own order count.
  logic [NUM_TENANTS-1:0][2:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        live_q[t] <= live_q[t] + 3'(sp_mg_desc_valid && int'(sp_mg_desc.tenant) == t) -
            3'(wr_cpl_done_valid && int'(wr_cpl_done_tenant) == t);
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    a_two_in_progress :
    assert property (@(posedge clk) disable iff (!rst_n) live_q[t] <= 3'd2);

    a_posted_after_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_cpl_done_valid && int'(wr_cpl_done_tenant) == t |-> live_q[t] != '0);
  end

  a_record_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_mg_desc_valid |-> !desc_valid_q[sp_mg_desc.tenant][sp_mg_desc.desc_slot]);

endmodule
