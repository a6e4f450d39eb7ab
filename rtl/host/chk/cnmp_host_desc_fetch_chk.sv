// Read limits, AXI rules, prefetch ring and item checks of the descriptor fetch.
module cnmp_host_desc_fetch_chk
  import cnmp_pkg::*;
  import cnmp_host_df_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // The checks read the read cap of each tenant and a few fields of the records.
    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,

    // AXI4 READ
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,

    // READ IDS
    input logic [     DF_IDS-1:0]               busy_q,
    input logic [     DF_IDS-1:0]               done_q,
    input logic [NUM_TENANTS-1:0][DF_OUT_W-1:0] outstanding_q,
    input logic                                 r_live,
    input logic                                 r_final,

    // PREFETCH BUFFER
    input logic                    axi_ram_we,
    input logic     [DF_ROW_W-1:0] axi_ram_row,
    input df_ring_t                r_ring,

    // SPLITTER
    input logic       [NUM_TENANTS-1:0] df_sp_item_valid,
    input host_item_t [NUM_TENANTS-1:0] df_sp_item,
    input logic       [NUM_TENANTS-1:0] sp_df_item_pop,

    // DESCRIPTOR READS AND COMPLETIONS
    input logic                      axi_issue_valid,
    input logic       [TENANT_W-1:0] axi_issue_tenant,
    input df_rd_req_t                axi_issue_req,
    input logic                      mg_df_cpl_valid,
    input logic       [TENANT_W-1:0] mg_df_cpl_tenant
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int PageLines = 64;

  // OUTSTANDING READS
  logic [DF_OUT_W:0] busy_count;
  logic [DF_OUT_W+TENANT_W:0] tenant_sum;

  always_comb begin
    busy_count = '0;
    for (int i = 0; i < DF_IDS; i++) begin
      busy_count = busy_count + (DF_OUT_W + 1)'(busy_q[i]);
    end
    tenant_sum = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_sum = tenant_sum + (DF_OUT_W + TENANT_W + 1)'(outstanding_q[t]);
    end
  end

  a_total_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_count <= (DF_OUT_W + 1)'(AXI_RD_OUTSTANDING));

  a_tenant_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      tenant_sum == (DF_OUT_W + TENANT_W + 1)'(busy_count));

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    a_tenant_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding_q[t] <= regs_tenant_cfg[t].axi_rd_cap);

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) sp_df_item_pop[t] |-> df_sp_item_valid[t]);

    a_head_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        df_sp_item_valid[t] && !sp_df_item_pop[t] |=>
        df_sp_item_valid[t] && $stable(
        df_sp_item[t]
    ));

    a_idx_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        df_sp_item_valid[t] && df_sp_item[t].kind == ITEM_IDX && !df_sp_item[t].error |->
        df_sp_item[t].count >= 3'd1 && df_sp_item[t].count <= 3'(DF_ITEM_PAIRS));
  end

  // DESCRIPTORS IN PROGRESS
  // Counted from the descriptor read to the posted completion, outside the ring bookkeeping,
  // so that a descriptor lost or dropped anywhere between fetch and merge shows up here.
  logic [NUM_TENANTS-1:0][2:0] desc_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_live_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        desc_live_q[t] <= desc_live_q[t]
            + 3'(axi_issue_valid && axi_issue_req.stream == STREAM_DESC && int'(axi_issue_tenant) == t)
            - 3'(mg_df_cpl_valid && int'(mg_df_cpl_tenant) == t);
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_desc
    a_desc_two_in_progress :
    assert property (@(posedge clk) disable iff (!rst_n) desc_live_q[t] <= 3'd2);

    a_desc_posted_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        mg_df_cpl_valid && int'(mg_df_cpl_tenant) == t |-> desc_live_q[t] != '0);
  end

  // AR CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:6]) + 32'(m_axi_arlen) < PageLines);

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 &&
      m_axi_araddr[5:0] == '0 && 32'(m_axi_arlen) < DF_BEATS_MAX);

  a_ar_id_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid < AXI_ID_W'(DF_IDS) && busy_q[m_axi_arid[DF_ID_W-1:0]]);

  // R CHANNEL
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready);

  a_r_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> m_axi_rid < AXI_ID_W'(DF_IDS) && busy_q[m_axi_rid[DF_ID_W-1:0]] &&
      !done_q[m_axi_rid[DF_ID_W-1:0]]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |=> r_live && (r_final == $past(
      m_axi_rlast
  )));

  a_ram_row_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_ram_we |-> axi_ram_row >= r_ring.lo && axi_ram_row <= r_ring.hi);

endmodule
