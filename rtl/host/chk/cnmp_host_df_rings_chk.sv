// Descriptor store checks of the submission rings.
module cnmp_host_df_rings_chk
  import cnmp_pkg::*;
  import cnmp_host_df_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CHECK WRITES
    input logic                    check_valid_q,
    input logic     [TENANT_W-1:0] check_tenant_q,
    input logic                    check_slot_q,
    input df_desc_t                check_rec,
    input logic                    check_current,

    // SLOTS
    input logic [NUM_TENANTS-1:0][1:0] held_q,
    input logic [NUM_TENANTS-1:0]      rd_slot_q,
    input logic                        items_rings_retire_valid,
    input logic [   TENANT_W-1:0]      items_rings_retire_tenant,

    // MOVES
    input logic                move_re,
    input logic                move_valid_q,
    input logic [TENANT_W-1:0] move_tenant_q,

    // OFFERED
    input logic     [NUM_TENANTS-1:0] rings_items_valid,
    input df_desc_t [NUM_TENANTS-1:0] rings_items_desc
);

  // REFERENCE SLOTS
  // Both slots of every tenant are kept here as written, so the offered descriptor must be
  // the one of the read slot whichever store it came through.
  df_desc_t [NUM_TENANTS-1:0][1:0] slot_q;

  always_ff @(posedge clk) begin
    if (check_valid_q) begin
      slot_q[check_tenant_q][check_slot_q] <= check_rec;
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    a_offer_read_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rings_items_valid[t] |-> rings_items_desc[t] == slot_q[t][rd_slot_q[t]])
    else $error("tenant %0d offered a descriptor other than that of its read slot", t);

    a_offer_after_move :
    assert property (@(posedge clk) disable iff (!rst_n)
        move_valid_q && move_tenant_q == TENANT_W'(t) |=> rings_items_valid[t])
    else $error("tenant %0d descriptor moved out of the RAM and not offered", t);
  end

  a_check_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q |-> !held_q[check_tenant_q][check_slot_q])
  else $error("descriptor check written over a held slot of tenant %0d", check_tenant_q);

  a_move_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_re |-> items_rings_retire_valid
      && held_q[items_rings_retire_tenant][!rd_slot_q[items_rings_retire_tenant]]);

  a_move_no_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_valid_q && items_rings_retire_valid |-> items_rings_retire_tenant != move_tenant_q)
  else $error("tenant %0d retired while its next descriptor is moving", move_tenant_q);

  a_move_no_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_valid_q && check_valid_q && check_current |-> check_tenant_q != move_tenant_q)
  else $error("tenant %0d descriptor checked into the flops during its move", move_tenant_q);

endmodule
