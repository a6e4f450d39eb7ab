// Descriptor fetch: submission rings, prefetch of offsets, indices and weights, head items.
module cnmp_host_desc_fetch
  import cnmp_pkg::*;
  import cnmp_host_df_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND STATUS
    input  host_cfg_t                                regs_cfg,
    input  host_tenant_cfg_t [NUM_TENANTS-1:0]       regs_tenant_cfg,
    input  host_table_t      [ NUM_TABLES-1:0]       regs_tables,
    input  logic             [NUM_TENANTS-1:0][31:0] regs_df_sq_tail,
    output logic             [NUM_TENANTS-1:0][31:0] df_regs_sq_head,
    output logic                                     df_regs_err_valid,
    output host_err_t                                df_regs_err,
    output logic             [NUM_TENANTS-1:0]       df_regs_tenant_idle,

    // SPLITTER
    output logic       [NUM_TENANTS-1:0] df_sp_item_valid,
    output host_item_t [NUM_TENANTS-1:0] df_sp_item,
    input  logic       [NUM_TENANTS-1:0] sp_df_item_pop,

    // COMPLETIONS
    input logic                mg_df_cpl_valid,
    input logic [TENANT_W-1:0] mg_df_cpl_tenant,

    // AXI4 READ
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  // READS
  df_rd_req_t [NUM_TENANTS-1:0] rings_axi_req;
  df_rd_req_t [NUM_TENANTS-1:0] pf_axi_req;
  logic axi_issue_valid;
  logic [TENANT_W-1:0] axi_issue_tenant;
  df_rd_req_t axi_issue_req;
  logic axi_ram_we;
  logic axi_ram_bank;
  logic [DF_ROW_W-1:0] axi_ram_row;
  logic [AXI_DATA_W-1:0] axi_ram_wdata;
  logic axi_rings_desc_valid;
  logic [TENANT_W-1:0] axi_rings_desc_tenant;
  logic axi_rings_desc_slot;
  logic axi_rings_desc_error;
  logic [AXI_DATA_W-1:0] axi_rings_desc_data;
  df_fill_t axi_pf_beat;
  df_fill_t axi_pf_pop;
  logic [NUM_TENANTS-1:0] axi_tenant_busy;

  // DESCRIPTORS
  logic [NUM_TENANTS-1:0] rings_items_valid;
  df_desc_t [NUM_TENANTS-1:0] rings_items_desc;
  logic items_rings_retire_valid;
  logic [TENANT_W-1:0] items_rings_retire_tenant;
  logic [NUM_TENANTS-1:0] rings_tenant_busy;

  // STREAMS
  logic [NUM_TENANTS-1:0][DF_STREAMS-1:0] pf_items_ready;
  logic [NUM_TENANTS-1:0][DF_STREAMS-1:0] pf_items_error;
  logic [NUM_TENANTS-1:0][DF_STREAMS-1:0][DF_ROW_W-1:0] pf_items_row;
  logic items_pf_start_valid;
  logic [TENANT_W-1:0] items_pf_start_tenant;
  logic items_pf_restart_valid;
  logic [TENANT_W-1:0] items_pf_restart_tenant;
  logic [OFFSET_W-1:0] items_pf_restart_pos;
  logic items_pf_stop_valid;
  logic [TENANT_W-1:0] items_pf_stop_tenant;
  logic [DF_STREAMS-1:0] items_pf_consume;
  logic [TENANT_W-1:0] items_pf_consume_tenant;
  logic [NUM_TENANTS-1:0][OFFSET_W-1:0] items_pf_bag_end;
  logic [NUM_TENANTS-1:0] pf_tenant_busy;
  logic [NUM_TENANTS-1:0] items_tenant_busy;

  // PREFETCH BUFFER
  logic items_ram_idx_re;
  logic [DF_ROW_W-1:0] items_ram_idx_row;
  logic [AXI_DATA_W-1:0] ram_items_idx_rdata;
  logic items_ram_ow_re;
  logic [DF_ROW_W-1:0] items_ram_ow_row;
  logic [AXI_DATA_W-1:0] ram_items_ow_rdata;

  // RINGS
  cnmp_host_df_rings u_rings (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_cfg                 (regs_cfg),
      .regs_tenant_cfg          (regs_tenant_cfg),
      .regs_tables              (regs_tables),
      .regs_df_sq_tail          (regs_df_sq_tail),
      .df_regs_sq_head          (df_regs_sq_head),
      .rings_axi_req            (rings_axi_req),
      .axi_issue_valid          (axi_issue_valid),
      .axi_issue_tenant         (axi_issue_tenant),
      .axi_issue_req            (axi_issue_req),
      .axi_rings_desc_valid     (axi_rings_desc_valid),
      .axi_rings_desc_tenant    (axi_rings_desc_tenant),
      .axi_rings_desc_slot      (axi_rings_desc_slot),
      .axi_rings_desc_error     (axi_rings_desc_error),
      .axi_rings_desc_data      (axi_rings_desc_data),
      .rings_items_valid        (rings_items_valid),
      .rings_items_desc         (rings_items_desc),
      .items_rings_retire_valid (items_rings_retire_valid),
      .items_rings_retire_tenant(items_rings_retire_tenant),
      .mg_df_cpl_valid          (mg_df_cpl_valid),
      .mg_df_cpl_tenant         (mg_df_cpl_tenant),
      .rings_tenant_busy        (rings_tenant_busy)
  );

  // AXI READS
  cnmp_host_df_axi u_axi (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_tenant_cfg      (regs_tenant_cfg),
      .rings_axi_req        (rings_axi_req),
      .pf_axi_req           (pf_axi_req),
      .axi_issue_valid      (axi_issue_valid),
      .axi_issue_tenant     (axi_issue_tenant),
      .axi_issue_req        (axi_issue_req),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .axi_ram_we           (axi_ram_we),
      .axi_ram_bank         (axi_ram_bank),
      .axi_ram_row          (axi_ram_row),
      .axi_ram_wdata        (axi_ram_wdata),
      .axi_rings_desc_valid (axi_rings_desc_valid),
      .axi_rings_desc_tenant(axi_rings_desc_tenant),
      .axi_rings_desc_slot  (axi_rings_desc_slot),
      .axi_rings_desc_error (axi_rings_desc_error),
      .axi_rings_desc_data  (axi_rings_desc_data),
      .axi_pf_beat          (axi_pf_beat),
      .axi_pf_pop           (axi_pf_pop),
      .axi_tenant_busy      (axi_tenant_busy)
  );

  // PREFETCH STREAMS
  cnmp_host_df_pf u_pf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_tenant_cfg        (regs_tenant_cfg),
      .rings_pf_desc          (rings_items_desc),
      .items_pf_start_valid   (items_pf_start_valid),
      .items_pf_start_tenant  (items_pf_start_tenant),
      .items_pf_restart_valid (items_pf_restart_valid),
      .items_pf_restart_tenant(items_pf_restart_tenant),
      .items_pf_restart_pos   (items_pf_restart_pos),
      .items_pf_stop_valid    (items_pf_stop_valid),
      .items_pf_stop_tenant   (items_pf_stop_tenant),
      .items_pf_consume       (items_pf_consume),
      .items_pf_consume_tenant(items_pf_consume_tenant),
      .items_pf_bag_end       (items_pf_bag_end),
      .pf_items_ready         (pf_items_ready),
      .pf_items_error         (pf_items_error),
      .pf_items_row           (pf_items_row),
      .pf_axi_req             (pf_axi_req),
      .axi_issue_valid        (axi_issue_valid),
      .axi_issue_tenant       (axi_issue_tenant),
      .axi_issue_req          (axi_issue_req),
      .axi_pf_beat            (axi_pf_beat),
      .axi_pf_pop             (axi_pf_pop),
      .pf_tenant_busy         (pf_tenant_busy)
  );

  // PREFETCH BUFFER BANKS
  cnmp_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DF_ROWS)
  ) u_idx_bank (
      .clk      (clk),
      .in_re    (items_ram_idx_re),
      .in_raddr (items_ram_idx_row),
      .out_rdata(ram_items_idx_rdata),
      .in_we    (axi_ram_we && axi_ram_bank == 1'(DF_BANK_IDX)),
      .in_waddr (axi_ram_row),
      .in_wdata (axi_ram_wdata)
  );

  cnmp_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DF_ROWS)
  ) u_ow_bank (
      .clk      (clk),
      .in_re    (items_ram_ow_re),
      .in_raddr (items_ram_ow_row),
      .out_rdata(ram_items_ow_rdata),
      .in_we    (axi_ram_we && axi_ram_bank == 1'(DF_BANK_OW)),
      .in_waddr (axi_ram_row),
      .in_wdata (axi_ram_wdata)
  );

  // ITEMS
  cnmp_host_df_items u_items (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_tenant_cfg          (regs_tenant_cfg),
      .rings_items_valid        (rings_items_valid),
      .rings_items_desc         (rings_items_desc),
      .items_rings_retire_valid (items_rings_retire_valid),
      .items_rings_retire_tenant(items_rings_retire_tenant),
      .pf_items_ready           (pf_items_ready),
      .pf_items_error           (pf_items_error),
      .pf_items_row             (pf_items_row),
      .items_pf_start_valid     (items_pf_start_valid),
      .items_pf_start_tenant    (items_pf_start_tenant),
      .items_pf_restart_valid   (items_pf_restart_valid),
      .items_pf_restart_tenant  (items_pf_restart_tenant),
      .items_pf_restart_pos     (items_pf_restart_pos),
      .items_pf_stop_valid      (items_pf_stop_valid),
      .items_pf_stop_tenant     (items_pf_stop_tenant),
      .items_pf_consume         (items_pf_consume),
      .items_pf_consume_tenant  (items_pf_consume_tenant),
      .items_pf_bag_end         (items_pf_bag_end),
      .items_ram_idx_re         (items_ram_idx_re),
      .items_ram_idx_row        (items_ram_idx_row),
      .ram_items_idx_rdata      (ram_items_idx_rdata),
      .items_ram_ow_re          (items_ram_ow_re),
      .items_ram_ow_row         (items_ram_ow_row),
      .ram_items_ow_rdata       (ram_items_ow_rdata),
      .df_regs_err_valid        (df_regs_err_valid),
      .df_regs_err              (df_regs_err),
      .df_sp_item_valid         (df_sp_item_valid),
      .df_sp_item               (df_sp_item),
      .sp_df_item_pop           (sp_df_item_pop),
      .items_tenant_busy        (items_tenant_busy)
  );

  // IDLE
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      df_regs_tenant_idle[t] = !items_tenant_busy[t] && !rings_tenant_busy[t] &&
          !axi_tenant_busy[t] && !pf_tenant_busy[t];
    end
  end

endmodule
