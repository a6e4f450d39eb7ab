// Host merge reducer top: the host units and the nets between them.
module cnmp_host_top
  import cnmp_pkg::chan_req_t;
  import cnmp_pkg::chan_rsp_t;
#(
    parameter int NUM_CHANNELS = cnmp_pkg::NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // AXI4 MASTER
    output logic [    cnmp_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic [  cnmp_pkg::AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [                       7:0] m_axi_awlen,
    output logic [                       2:0] m_axi_awsize,
    output logic [                       1:0] m_axi_awburst,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic [  cnmp_pkg::AXI_DATA_W-1:0] m_axi_wdata,
    output logic [cnmp_pkg::AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic [    cnmp_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic [                       1:0] m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    output logic [    cnmp_pkg::AXI_ID_W-1:0] m_axi_arid,
    output logic [  cnmp_pkg::AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [                       7:0] m_axi_arlen,
    output logic [                       2:0] m_axi_arsize,
    output logic [                       1:0] m_axi_arburst,
    output logic                              m_axi_arvalid,
    input  logic                              m_axi_arready,
    input  logic [    cnmp_pkg::AXI_ID_W-1:0] m_axi_rid,
    input  logic [  cnmp_pkg::AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                       1:0] m_axi_rresp,
    input  logic                              m_axi_rlast,
    input  logic                              m_axi_rvalid,
    output logic                              m_axi_rready,

    // AXI4 DOORBELL SLAVE
    input  logic [                      3:0] s_axi_db_awid,
    input  logic [  cnmp_pkg::DB_ADDR_W-1:0] s_axi_db_awaddr,
    input  logic [                      7:0] s_axi_db_awlen,
    input  logic [                      2:0] s_axi_db_awsize,
    input  logic [                      1:0] s_axi_db_awburst,
    input  logic                             s_axi_db_awvalid,
    output logic                             s_axi_db_awready,
    input  logic [  cnmp_pkg::DB_DATA_W-1:0] s_axi_db_wdata,
    input  logic [cnmp_pkg::DB_DATA_W/8-1:0] s_axi_db_wstrb,
    input  logic                             s_axi_db_wlast,
    input  logic                             s_axi_db_wvalid,
    output logic                             s_axi_db_wready,
    output logic [                      3:0] s_axi_db_bid,
    output logic [                      1:0] s_axi_db_bresp,
    output logic                             s_axi_db_bvalid,
    input  logic                             s_axi_db_bready,
    input  logic [                      3:0] s_axi_db_arid,
    input  logic [  cnmp_pkg::DB_ADDR_W-1:0] s_axi_db_araddr,
    input  logic [                      7:0] s_axi_db_arlen,
    input  logic [                      2:0] s_axi_db_arsize,
    input  logic [                      1:0] s_axi_db_arburst,
    input  logic                             s_axi_db_arvalid,
    output logic                             s_axi_db_arready,
    output logic [                      3:0] s_axi_db_rid,
    output logic [  cnmp_pkg::DB_DATA_W-1:0] s_axi_db_rdata,
    output logic [                      1:0] s_axi_db_rresp,
    output logic                             s_axi_db_rlast,
    output logic                             s_axi_db_rvalid,
    input  logic                             s_axi_db_rready,

    // APB4 REGISTERS
    input  logic                              s_apb_psel,
    input  logic                              s_apb_penable,
    input  logic                              s_apb_pwrite,
    input  logic [  cnmp_pkg::APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [  cnmp_pkg::APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [cnmp_pkg::APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [                       2:0] s_apb_pprot,
    output logic [  cnmp_pkg::APB_DATA_W-1:0] s_apb_prdata,
    output logic                              s_apb_pready,
    output logic                              s_apb_pslverr,

    // CHANNEL PORTS
    output logic      [NUM_CHANNELS-1:0] host_ctl_req_valid,
    input  logic      [NUM_CHANNELS-1:0] ctl_host_req_ready,
    output chan_req_t [NUM_CHANNELS-1:0] host_ctl_req,
    input  logic      [NUM_CHANNELS-1:0] ctl_host_rsp_valid,
    input  chan_rsp_t [NUM_CHANNELS-1:0] ctl_host_rsp,

    // INTERRUPT
    output logic irq
);

  import cnmp_pkg::*;

  // Unit arrays keep the full channel count, and channels past NUM_CHANNELS are tied off.
  localparam int AllChannels = cnmp_pkg::NUM_CHANNELS;
  localparam int TraceLanes = 4;

  // RESET
  logic host_rst_n;

  cnmp_rst_sync u_rst_sync (
      .clk      (clk),
      .in_rst_n (rst_n),
      .out_rst_n(host_rst_n)
  );

  // CONFIGURATION AND STATUS
  host_cfg_t regs_cfg;
  host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg;
  pattern_entry_t [PATTERN_ENTRIES-1:0] regs_pattern;
  host_table_t [NUM_TABLES-1:0] regs_tables;
  logic [NUM_TENANTS-1:0][31:0] regs_df_sq_tail;
  logic [NUM_TENANTS-1:0][31:0] df_regs_sq_head;
  logic [NUM_TENANTS-1:0][31:0] mg_regs_cq_tail;
  logic df_regs_err_valid;
  host_err_t df_regs_err;
  logic mg_regs_err_valid;
  host_err_t mg_regs_err;
  logic mg_regs_cpl_valid;
  logic [TENANT_W-1:0] mg_regs_cpl_tenant;
  logic mg_regs_bag_done_valid;
  logic mg_regs_bag_abort_valid;
  logic [TENANT_W-1:0] mg_regs_bag_tenant;
  logic mg_regs_unsent_valid;
  logic [TENANT_W-1:0] mg_regs_unsent_tenant;
  logic [31:0] mg_regs_unsent_bags;
  cause_e mg_regs_unsent_cause;
  logic [2:0] mg_regs_stale_drop;
  logic sp_regs_desc_valid;
  logic [TENANT_W-1:0] sp_regs_desc_tenant;
  logic sp_regs_desc_slot;
  logic [31:0] sp_regs_desc_index;
  logic regs_cp_rreg_valid;
  logic [DEST_W-1:0] regs_cp_rreg_dest;
  logic regs_cp_rreg_write;
  logic [REG_ADDR_W-1:0] regs_cp_rreg_addr;
  logic [REG_DATA_W-1:0] regs_cp_rreg_wdata;
  logic [AllChannels-1:0] cp_regs_rreg_done;
  logic [AllChannels-1:0][REG_DATA_W-1:0] cp_regs_rreg_rdata;
  logic [AllChannels-1:0][RANKS_PER_CHANNEL-1:0] cp_regs_link_up;
  logic [NUM_TENANTS-1:0] df_regs_tenant_idle;
  logic [NUM_TENANTS-1:0] sp_regs_tenant_idle;
  logic [NUM_TENANTS-1:0] sp_cp_tenant_done;
  logic [NUM_TENANTS-1:0] mg_regs_tenant_idle;
  logic [AllChannels-1:0][NUM_TENANTS-1:0] cp_regs_tenant_idle;

  // DESCRIPTOR FETCH TO SPLITTER
  logic [NUM_TENANTS-1:0] df_sp_item_valid;
  host_item_t [NUM_TENANTS-1:0] df_sp_item;
  logic [NUM_TENANTS-1:0] sp_df_item_pop;

  // SPLITTER TO CHANNEL PORTS
  // verilator lint_off UNUSEDSIGNAL
  // A reduced build leaves the bits of channels that are not built unread.
  logic [AllChannels-1:0] sp_cp_valid;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // A reduced build leaves the bits of channels that are not built unread.
  host_entry_t [AllChannels-1:0] sp_cp_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic [AllChannels-1:0] cp_sp_ready;
  logic [AllChannels-1:0] cp_sp_credit_valid;
  logic [AllChannels-1:0] cp_sp_credit_rank;
  logic [AllChannels-1:0][TENANT_W-1:0] cp_sp_credit_tenant;
  logic [AllChannels-1:0][CREDIT_W-1:0] cp_sp_credit_count;
  logic [AllChannels-1:0] cp_sp_slot_free_valid;
  logic [AllChannels-1:0] cp_sp_slot_free_rank;
  logic [AllChannels-1:0][RSLOT_W-1:0] cp_sp_slot_free_slot;
  logic [AllChannels-1:0][TENANT_W-1:0] cp_sp_slot_free_tenant;
  logic [AllChannels-1:0][RANKS_PER_CHANNEL-1:0] cp_sp_link_up;

  // SPLITTER TO MERGE
  logic mg_sp_slot_valid;
  logic [MSLOT_W-1:0] mg_sp_slot;
  logic [GEN_W-1:0] mg_sp_gen;
  logic sp_mg_slot_take;
  logic sp_mg_bag_start_valid;
  bag_start_t sp_mg_bag_start;
  logic sp_mg_bag_end_valid;
  bag_end_t sp_mg_bag_end;
  logic sp_mg_desc_valid;
  desc_track_t sp_mg_desc;
  logic mg_sp_release_valid;
  logic [TENANT_W-1:0] mg_sp_release_tenant;
  logic [TraceLanes-1:0] sp_mg_trace_valid;
  logic [TraceLanes-1:0][TENANT_W-1:0] sp_mg_trace_tenant;
  logic [TraceLanes-1:0][DEST_W-1:0] sp_mg_trace_dest;
  logic [TraceLanes-1:0][RSLOT_W-1:0] sp_mg_trace_slot;
  logic mg_sp_stop_valid;
  logic [TENANT_W-1:0] mg_sp_stop_tenant;
  logic [MSLOT_W-1:0] mg_sp_stop_slot;

  // COMPLETIONS POSTED
  logic mg_df_cpl_valid;
  logic [TENANT_W-1:0] mg_df_cpl_tenant;
  logic [NUM_TENANTS-1:0] mg_sp_trace_full;

  // CHANNEL PORTS TO MERGE
  logic [AllChannels-1:0] cp_mg_chunk_valid;
  host_chunk_t [AllChannels-1:0] cp_mg_chunk;
  // verilator lint_off UNUSEDSIGNAL
  // A reduced build leaves the bits of channels that are not built unread.
  logic [AllChannels-1:0] mg_cp_chunk_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [AllChannels-1:0] cp_mg_timeout_valid;
  host_abort_report_t [AllChannels-1:0] cp_mg_timeout;
  // verilator lint_off UNUSEDSIGNAL
  // A reduced build leaves the bits of channels that are not built unread.
  logic [AllChannels-1:0] mg_cp_timeout_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic mg_cp_abort_valid;
  host_abort_t mg_cp_abort;
  logic [AllChannels-1:0] cp_mg_abort_ack;
  logic [NUM_DEST-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms;
  logic mg_cp_term_grant_valid;
  logic [DEST_W-1:0] mg_cp_term_grant_dest;
  logic [RSLOT_W-1:0] mg_cp_term_grant_slot;

  // REGISTERS
  cnmp_host_regs u_regs (
      .clk                    (clk),
      .rst_n                  (host_rst_n),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pprot            (s_apb_pprot),
      .s_apb_prdata           (s_apb_prdata),
      .s_apb_pready           (s_apb_pready),
      .s_apb_pslverr          (s_apb_pslverr),
      .s_axi_db_awid          (s_axi_db_awid),
      .s_axi_db_awaddr        (s_axi_db_awaddr),
      .s_axi_db_awlen         (s_axi_db_awlen),
      .s_axi_db_awsize        (s_axi_db_awsize),
      .s_axi_db_awburst       (s_axi_db_awburst),
      .s_axi_db_awvalid       (s_axi_db_awvalid),
      .s_axi_db_awready       (s_axi_db_awready),
      .s_axi_db_wdata         (s_axi_db_wdata),
      .s_axi_db_wstrb         (s_axi_db_wstrb),
      .s_axi_db_wlast         (s_axi_db_wlast),
      .s_axi_db_wvalid        (s_axi_db_wvalid),
      .s_axi_db_wready        (s_axi_db_wready),
      .s_axi_db_bid           (s_axi_db_bid),
      .s_axi_db_bresp         (s_axi_db_bresp),
      .s_axi_db_bvalid        (s_axi_db_bvalid),
      .s_axi_db_bready        (s_axi_db_bready),
      .s_axi_db_arid          (s_axi_db_arid),
      .s_axi_db_araddr        (s_axi_db_araddr),
      .s_axi_db_arlen         (s_axi_db_arlen),
      .s_axi_db_arsize        (s_axi_db_arsize),
      .s_axi_db_arburst       (s_axi_db_arburst),
      .s_axi_db_arvalid       (s_axi_db_arvalid),
      .s_axi_db_arready       (s_axi_db_arready),
      .s_axi_db_rid           (s_axi_db_rid),
      .s_axi_db_rdata         (s_axi_db_rdata),
      .s_axi_db_rresp         (s_axi_db_rresp),
      .s_axi_db_rlast         (s_axi_db_rlast),
      .s_axi_db_rvalid        (s_axi_db_rvalid),
      .s_axi_db_rready        (s_axi_db_rready),
      .irq                    (irq),
      .regs_cfg               (regs_cfg),
      .regs_tenant_cfg        (regs_tenant_cfg),
      .regs_pattern           (regs_pattern),
      .regs_tables            (regs_tables),
      .regs_df_sq_tail        (regs_df_sq_tail),
      .df_regs_sq_head        (df_regs_sq_head),
      .mg_regs_cq_tail        (mg_regs_cq_tail),
      .df_regs_err_valid      (df_regs_err_valid),
      .df_regs_err            (df_regs_err),
      .mg_regs_err_valid      (mg_regs_err_valid),
      .mg_regs_err            (mg_regs_err),
      .mg_regs_cpl_valid      (mg_regs_cpl_valid),
      .mg_regs_cpl_tenant     (mg_regs_cpl_tenant),
      .mg_regs_bag_done_valid (mg_regs_bag_done_valid),
      .mg_regs_bag_abort_valid(mg_regs_bag_abort_valid),
      .mg_regs_bag_tenant     (mg_regs_bag_tenant),
      .mg_regs_unsent_valid   (mg_regs_unsent_valid),
      .mg_regs_unsent_tenant  (mg_regs_unsent_tenant),
      .mg_regs_unsent_bags    (mg_regs_unsent_bags),
      .mg_regs_unsent_cause   (mg_regs_unsent_cause),
      .mg_regs_stale_drop     (mg_regs_stale_drop),
      .sp_regs_desc_valid     (sp_regs_desc_valid),
      .sp_regs_desc_tenant    (sp_regs_desc_tenant),
      .sp_regs_desc_slot      (sp_regs_desc_slot),
      .sp_regs_desc_index     (sp_regs_desc_index),
      .regs_cp_rreg_valid     (regs_cp_rreg_valid),
      .regs_cp_rreg_dest      (regs_cp_rreg_dest),
      .regs_cp_rreg_write     (regs_cp_rreg_write),
      .regs_cp_rreg_addr      (regs_cp_rreg_addr),
      .regs_cp_rreg_wdata     (regs_cp_rreg_wdata),
      .cp_regs_rreg_done      (cp_regs_rreg_done),
      .cp_regs_rreg_rdata     (cp_regs_rreg_rdata),
      .cp_regs_link_up        (cp_regs_link_up),
      .df_regs_tenant_idle    (df_regs_tenant_idle),
      .sp_regs_tenant_idle    (sp_regs_tenant_idle),
      .mg_regs_tenant_idle    (mg_regs_tenant_idle),
      .cp_regs_tenant_idle    (cp_regs_tenant_idle)
  );

  // DESCRIPTOR FETCH
  cnmp_host_desc_fetch u_desc_fetch (
      .clk                (clk),
      .rst_n              (host_rst_n),
      .regs_cfg           (regs_cfg),
      .regs_tenant_cfg    (regs_tenant_cfg),
      .regs_tables        (regs_tables),
      .regs_df_sq_tail    (regs_df_sq_tail),
      .df_regs_sq_head    (df_regs_sq_head),
      .df_regs_err_valid  (df_regs_err_valid),
      .df_regs_err        (df_regs_err),
      .df_regs_tenant_idle(df_regs_tenant_idle),
      .df_sp_item_valid   (df_sp_item_valid),
      .df_sp_item         (df_sp_item),
      .sp_df_item_pop     (sp_df_item_pop),
      .mg_df_cpl_valid    (mg_df_cpl_valid),
      .mg_df_cpl_tenant   (mg_df_cpl_tenant),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready)
  );

  // SPLITTER
  cnmp_host_splitter u_splitter (
      .clk                   (clk),
      .rst_n                 (host_rst_n),
      .regs_cfg              (regs_cfg),
      .regs_tenant_cfg       (regs_tenant_cfg),
      .regs_pattern          (regs_pattern),
      .regs_tables           (regs_tables),
      .sp_regs_tenant_idle   (sp_regs_tenant_idle),
      .df_sp_item_valid      (df_sp_item_valid),
      .df_sp_item            (df_sp_item),
      .sp_df_item_pop        (sp_df_item_pop),
      .sp_cp_valid           (sp_cp_valid),
      .sp_cp_entry           (sp_cp_entry),
      .cp_sp_ready           (cp_sp_ready),
      .cp_sp_credit_valid    (cp_sp_credit_valid),
      .cp_sp_credit_rank     (cp_sp_credit_rank),
      .cp_sp_credit_tenant   (cp_sp_credit_tenant),
      .cp_sp_credit_count    (cp_sp_credit_count),
      .cp_sp_slot_free_valid (cp_sp_slot_free_valid),
      .cp_sp_slot_free_rank  (cp_sp_slot_free_rank),
      .cp_sp_slot_free_slot  (cp_sp_slot_free_slot),
      .cp_sp_slot_free_tenant(cp_sp_slot_free_tenant),
      .cp_sp_link_up         (cp_sp_link_up),
      .mg_sp_slot_valid      (mg_sp_slot_valid),
      .mg_sp_slot            (mg_sp_slot),
      .mg_sp_gen             (mg_sp_gen),
      .sp_mg_slot_take       (sp_mg_slot_take),
      .sp_mg_bag_start_valid (sp_mg_bag_start_valid),
      .sp_mg_bag_start       (sp_mg_bag_start),
      .sp_mg_bag_end_valid   (sp_mg_bag_end_valid),
      .sp_mg_bag_end         (sp_mg_bag_end),
      .sp_mg_desc_valid      (sp_mg_desc_valid),
      .sp_mg_desc            (sp_mg_desc),
      .mg_sp_release_valid   (mg_sp_release_valid),
      .mg_sp_release_tenant  (mg_sp_release_tenant),
      .mg_sp_stop_valid      (mg_sp_stop_valid),
      .mg_sp_stop_tenant     (mg_sp_stop_tenant),
      .mg_sp_stop_slot       (mg_sp_stop_slot),
      .mg_sp_cpl_valid       (mg_df_cpl_valid),
      .mg_sp_cpl_tenant      (mg_df_cpl_tenant),
      .sp_mg_trace_valid     (sp_mg_trace_valid),
      .sp_mg_trace_tenant    (sp_mg_trace_tenant),
      .sp_mg_trace_dest      (sp_mg_trace_dest),
      .sp_mg_trace_slot      (sp_mg_trace_slot),
      .mg_sp_trace_full      (mg_sp_trace_full),
      .sp_regs_desc_valid    (sp_regs_desc_valid),
      .sp_regs_desc_tenant   (sp_regs_desc_tenant),
      .sp_regs_desc_slot     (sp_regs_desc_slot),
      .sp_regs_desc_index    (sp_regs_desc_index)
  );

  // CHANNEL PORTS
  // Abort tenant waits until neither fetch nor splitter holds work of the tenant.
  assign sp_cp_tenant_done = df_regs_tenant_idle & sp_regs_tenant_idle;

  for (genvar c = 0; c < AllChannels; c++) begin : g_chan
    if (c < NUM_CHANNELS) begin : g_port
      cnmp_host_chan_port u_chan_port (
          .clk                   (clk),
          .rst_n                 (host_rst_n),
          .top_cp_channel        (CHANNEL_W'(c)),
          .regs_cfg              (regs_cfg),
          .regs_tenant_cfg       (regs_tenant_cfg),
          .regs_tables           (regs_tables),
          .regs_cp_rreg_valid    (regs_cp_rreg_valid),
          .regs_cp_rreg_dest     (regs_cp_rreg_dest),
          .regs_cp_rreg_write    (regs_cp_rreg_write),
          .regs_cp_rreg_addr     (regs_cp_rreg_addr),
          .regs_cp_rreg_wdata    (regs_cp_rreg_wdata),
          .cp_regs_rreg_done     (cp_regs_rreg_done[c]),
          .cp_regs_rreg_rdata    (cp_regs_rreg_rdata[c]),
          .cp_regs_link_up       (cp_regs_link_up[c]),
          .cp_regs_tenant_idle   (cp_regs_tenant_idle[c]),
          .sp_cp_tenant_done     (sp_cp_tenant_done),
          .sp_cp_valid           (sp_cp_valid[c]),
          .sp_cp_entry           (sp_cp_entry[c]),
          .cp_sp_ready           (cp_sp_ready[c]),
          .cp_sp_credit_valid    (cp_sp_credit_valid[c]),
          .cp_sp_credit_rank     (cp_sp_credit_rank[c]),
          .cp_sp_credit_tenant   (cp_sp_credit_tenant[c]),
          .cp_sp_credit_count    (cp_sp_credit_count[c]),
          .cp_sp_slot_free_valid (cp_sp_slot_free_valid[c]),
          .cp_sp_slot_free_rank  (cp_sp_slot_free_rank[c]),
          .cp_sp_slot_free_slot  (cp_sp_slot_free_slot[c]),
          .cp_sp_slot_free_tenant(cp_sp_slot_free_tenant[c]),
          .cp_sp_link_up         (cp_sp_link_up[c]),
          .cp_mg_chunk_valid     (cp_mg_chunk_valid[c]),
          .cp_mg_chunk           (cp_mg_chunk[c]),
          .mg_cp_chunk_ready     (mg_cp_chunk_ready[c]),
          .cp_mg_timeout_valid   (cp_mg_timeout_valid[c]),
          .cp_mg_timeout         (cp_mg_timeout[c]),
          .mg_cp_timeout_ready   (mg_cp_timeout_ready[c]),
          .mg_cp_abort_valid     (mg_cp_abort_valid),
          .mg_cp_abort           (mg_cp_abort),
          .cp_mg_abort_ack       (cp_mg_abort_ack[c]),
          .cp_mg_terms           (cp_mg_terms[2*c+:RANKS_PER_CHANNEL]),
          .mg_cp_term_grant_valid(mg_cp_term_grant_valid),
          .mg_cp_term_grant_dest (mg_cp_term_grant_dest),
          .mg_cp_term_grant_slot (mg_cp_term_grant_slot),
          .host_ctl_req_valid    (host_ctl_req_valid[c]),
          .ctl_host_req_ready    (ctl_host_req_ready[c]),
          .host_ctl_req          (host_ctl_req[c]),
          .ctl_host_rsp_valid    (ctl_host_rsp_valid[c]),
          .ctl_host_rsp          (ctl_host_rsp[c])
      );
    end else begin : g_absent
      // A channel that is not built never links up and reports every tenant idle. A rank
      // register access to it finishes at once with data 0, as one to an unpopulated rank does.
      assign cp_regs_rreg_done[c] = 1'b1;
      assign cp_regs_rreg_rdata[c] = '0;
      assign cp_regs_link_up[c] = '0;
      assign cp_regs_tenant_idle[c] = '1;
      assign cp_sp_ready[c] = 1'b0;
      assign cp_sp_credit_valid[c] = 1'b0;
      assign cp_sp_credit_rank[c] = 1'b0;
      assign cp_sp_credit_tenant[c] = '0;
      assign cp_sp_credit_count[c] = '0;
      assign cp_sp_slot_free_valid[c] = 1'b0;
      assign cp_sp_slot_free_rank[c] = 1'b0;
      assign cp_sp_slot_free_slot[c] = '0;
      assign cp_sp_slot_free_tenant[c] = '0;
      assign cp_sp_link_up[c] = '0;
      assign cp_mg_chunk_valid[c] = 1'b0;
      assign cp_mg_chunk[c] = '0;
      assign cp_mg_timeout_valid[c] = 1'b0;
      assign cp_mg_timeout[c] = '0;
      assign cp_mg_abort_ack[c] = 1'b0;
      assign cp_mg_terms[2*c+:RANKS_PER_CHANNEL] = '0;
    end
  end

  // MERGE
  cnmp_host_merge u_merge (
      .clk                    (clk),
      .rst_n                  (host_rst_n),
      .regs_cfg               (regs_cfg),
      .regs_tenant_cfg        (regs_tenant_cfg),
      .mg_regs_cq_tail        (mg_regs_cq_tail),
      .mg_regs_err_valid      (mg_regs_err_valid),
      .mg_regs_err            (mg_regs_err),
      .mg_regs_cpl_valid      (mg_regs_cpl_valid),
      .mg_regs_cpl_tenant     (mg_regs_cpl_tenant),
      .mg_regs_bag_done_valid (mg_regs_bag_done_valid),
      .mg_regs_bag_abort_valid(mg_regs_bag_abort_valid),
      .mg_regs_bag_tenant     (mg_regs_bag_tenant),
      .mg_regs_unsent_valid   (mg_regs_unsent_valid),
      .mg_regs_unsent_tenant  (mg_regs_unsent_tenant),
      .mg_regs_unsent_bags    (mg_regs_unsent_bags),
      .mg_regs_unsent_cause   (mg_regs_unsent_cause),
      .mg_regs_stale_drop     (mg_regs_stale_drop),
      .mg_regs_tenant_idle    (mg_regs_tenant_idle),
      .mg_sp_slot_valid       (mg_sp_slot_valid),
      .mg_sp_slot             (mg_sp_slot),
      .mg_sp_gen              (mg_sp_gen),
      .sp_mg_slot_take        (sp_mg_slot_take),
      .sp_mg_bag_start_valid  (sp_mg_bag_start_valid),
      .sp_mg_bag_start        (sp_mg_bag_start),
      .sp_mg_bag_end_valid    (sp_mg_bag_end_valid),
      .sp_mg_bag_end          (sp_mg_bag_end),
      .sp_mg_desc_valid       (sp_mg_desc_valid),
      .sp_mg_desc             (sp_mg_desc),
      .mg_sp_release_valid    (mg_sp_release_valid),
      .mg_sp_release_tenant   (mg_sp_release_tenant),
      .mg_sp_stop_valid       (mg_sp_stop_valid),
      .mg_sp_stop_tenant      (mg_sp_stop_tenant),
      .mg_sp_stop_slot        (mg_sp_stop_slot),
      .sp_mg_trace_valid      (sp_mg_trace_valid),
      .sp_mg_trace_tenant     (sp_mg_trace_tenant),
      .sp_mg_trace_dest       (sp_mg_trace_dest),
      .sp_mg_trace_slot       (sp_mg_trace_slot),
      .mg_sp_trace_full       (mg_sp_trace_full),
      .mg_df_cpl_valid        (mg_df_cpl_valid),
      .mg_df_cpl_tenant       (mg_df_cpl_tenant),
      .cp_mg_chunk_valid      (cp_mg_chunk_valid),
      .cp_mg_chunk            (cp_mg_chunk),
      .mg_cp_chunk_ready      (mg_cp_chunk_ready),
      .cp_mg_timeout_valid    (cp_mg_timeout_valid),
      .cp_mg_timeout          (cp_mg_timeout),
      .mg_cp_timeout_ready    (mg_cp_timeout_ready),
      .mg_cp_abort_valid      (mg_cp_abort_valid),
      .mg_cp_abort            (mg_cp_abort),
      .cp_mg_abort_ack        (cp_mg_abort_ack),
      .cp_mg_terms            (cp_mg_terms),
      .mg_cp_term_grant_valid (mg_cp_term_grant_valid),
      .mg_cp_term_grant_dest  (mg_cp_term_grant_dest),
      .mg_cp_term_grant_slot  (mg_cp_term_grant_slot),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready)
  );

endmodule
