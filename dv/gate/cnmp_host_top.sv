// Host netlist in place of the RTL top, built with every channel and the absent ones idle.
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

  localparam int AllChannels = cnmp_pkg::NUM_CHANNELS;

  logic [AllChannels-1:0] host_ctl_req_valid_all;
  logic [AllChannels-1:0] ctl_host_req_ready_all;
  chan_req_t [AllChannels-1:0] host_ctl_req_all;
  logic [AllChannels-1:0] ctl_host_rsp_valid_all;
  chan_rsp_t [AllChannels-1:0] ctl_host_rsp_all;

  // A channel without a controller is never ready and never responds.
  for (genvar c = 0; c < AllChannels; c++) begin : g_chan
    if (c < NUM_CHANNELS) begin : g_fitted
      assign host_ctl_req_valid[c] = host_ctl_req_valid_all[c];
      assign host_ctl_req[c] = host_ctl_req_all[c];
      assign ctl_host_req_ready_all[c] = ctl_host_req_ready[c];
      assign ctl_host_rsp_valid_all[c] = ctl_host_rsp_valid[c];
      assign ctl_host_rsp_all[c] = ctl_host_rsp[c];
    end else begin : g_absent
      assign ctl_host_req_ready_all[c] = 1'b0;
      assign ctl_host_rsp_valid_all[c] = 1'b0;
      assign ctl_host_rsp_all[c] = '0;
    end
  end

  cnmp_host_top_gate u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_axi_db_awid(s_axi_db_awid),
      .s_axi_db_awaddr(s_axi_db_awaddr),
      .s_axi_db_awlen(s_axi_db_awlen),
      .s_axi_db_awsize(s_axi_db_awsize),
      .s_axi_db_awburst(s_axi_db_awburst),
      .s_axi_db_awvalid(s_axi_db_awvalid),
      .s_axi_db_awready(s_axi_db_awready),
      .s_axi_db_wdata(s_axi_db_wdata),
      .s_axi_db_wstrb(s_axi_db_wstrb),
      .s_axi_db_wlast(s_axi_db_wlast),
      .s_axi_db_wvalid(s_axi_db_wvalid),
      .s_axi_db_wready(s_axi_db_wready),
      .s_axi_db_bid(s_axi_db_bid),
      .s_axi_db_bresp(s_axi_db_bresp),
      .s_axi_db_bvalid(s_axi_db_bvalid),
      .s_axi_db_bready(s_axi_db_bready),
      .s_axi_db_arid(s_axi_db_arid),
      .s_axi_db_araddr(s_axi_db_araddr),
      .s_axi_db_arlen(s_axi_db_arlen),
      .s_axi_db_arsize(s_axi_db_arsize),
      .s_axi_db_arburst(s_axi_db_arburst),
      .s_axi_db_arvalid(s_axi_db_arvalid),
      .s_axi_db_arready(s_axi_db_arready),
      .s_axi_db_rid(s_axi_db_rid),
      .s_axi_db_rdata(s_axi_db_rdata),
      .s_axi_db_rresp(s_axi_db_rresp),
      .s_axi_db_rlast(s_axi_db_rlast),
      .s_axi_db_rvalid(s_axi_db_rvalid),
      .s_axi_db_rready(s_axi_db_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .host_ctl_req_valid(host_ctl_req_valid_all),
      .ctl_host_req_ready(ctl_host_req_ready_all),
      .host_ctl_req(host_ctl_req_all),
      .ctl_host_rsp_valid(ctl_host_rsp_valid_all),
      .ctl_host_rsp(ctl_host_rsp_all),
      .irq(irq)
  );

endmodule
