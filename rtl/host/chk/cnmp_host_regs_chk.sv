// APB and doorbell handshake checks of the host registers.
module cnmp_host_regs_chk
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic s_apb_pslverr,

    // AXI4 DOORBELL SLAVE
    input logic [          3:0] s_axi_db_bid,
    input logic [          1:0] s_axi_db_bresp,
    input logic                 s_axi_db_bvalid,
    input logic                 s_axi_db_bready,
    input logic                 s_axi_db_wready,
    input logic                 s_axi_db_awvalid,
    input logic                 s_axi_db_awready,
    input logic [          3:0] s_axi_db_rid,
    input logic [DB_DATA_W-1:0] s_axi_db_rdata,
    input logic [          1:0] s_axi_db_rresp,
    input logic                 s_axi_db_rlast,
    input logic                 s_axi_db_rvalid,
    input logic                 s_axi_db_rready,

    // INTERRUPT AND RANK REGISTER ACCESS
    input logic        irq,
    input logic [31:0] irq_status_q,
    input logic [31:0] irq_enable_q,
    input logic        regs_cp_rreg_valid,
    input logic        rreg_busy_q,
    input logic        rreg_done,

    // EVENTS
    input logic                df_regs_err_valid,
    input logic [TENANT_W-1:0] df_regs_err_tenant,
    input logic                mg_regs_err_valid,
    input logic [TENANT_W-1:0] mg_regs_err_tenant,
    input logic                mg_regs_cpl_valid,
    input logic [TENANT_W-1:0] mg_regs_cpl_tenant
);

  localparam int IrqErrLsb = 16;

  // APB
  a_apb_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> $past(
      s_apb_psel
  ));

  a_apb_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready && !s_apb_pslverr);

  // DOORBELL WRITE
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_db_bvalid && !s_axi_db_bready |=> s_axi_db_bvalid && $stable(
      s_axi_db_bid
  ));

  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_db_bvalid |-> s_axi_db_bresp == 2'b00);

  a_w_only_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_db_wready |-> !s_axi_db_awready && !s_axi_db_bvalid);

  a_aw_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_db_awvalid && s_axi_db_awready |=> !s_axi_db_awready);

  // DOORBELL READ
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_db_rvalid && !s_axi_db_rready |=> s_axi_db_rvalid && $stable(
      s_axi_db_rid
  ) && $stable(
      s_axi_db_rdata
  ) && $stable(
      s_axi_db_rlast
  ));

  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_db_rvalid |-> s_axi_db_rresp == 2'b00);

  // INTERRUPT
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(irq_status_q & irq_enable_q)
  ));

  // An event sets its interrupt bit, whatever a clear of the same cycle asks.
  a_irq_df_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      df_regs_err_valid |=> irq_status_q[IrqErrLsb+int'($past(
      df_regs_err_tenant
  ))]);

  a_irq_mg_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      mg_regs_err_valid |=> irq_status_q[IrqErrLsb+int'($past(
      mg_regs_err_tenant
  ))]);

  a_irq_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      mg_regs_cpl_valid |=> irq_status_q[int'($past(
      mg_regs_cpl_tenant
  ))]);

  // RANK REGISTER ACCESS
  a_rreg_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cp_rreg_valid |-> rreg_busy_q ##1 !regs_cp_rreg_valid);

  a_rreg_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_cp_rreg_valid |-> $past(!rreg_busy_q));

  a_rreg_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) rreg_busy_q && !rreg_done |=> rreg_busy_q);

  a_rreg_done_clears :
  assert property (@(posedge clk) disable iff (!rst_n) rreg_done |=> !rreg_busy_q);

endmodule
