// Host netlist leaving reset from X, with every control output checked for X and Z.
`timescale 1ns / 1ps
module cnmp_tb_gate_host_reset;

  // Icarus cannot read cnmp_pkg, so the packed port types are given by their widths. A width
  // that no longer matches the netlist shows as a port warning, which fails the build.
  localparam int AxiIdWidth = 6;
  localparam int AxiAddrWidth = 64;
  localparam int AxiDataWidth = 512;
  localparam int DbAddrWidth = 16;
  localparam int DbDataWidth = 32;
  localparam int ApbAddrWidth = 16;
  localparam int ApbDataWidth = 32;
  localparam int Channels = 12;
  localparam int ChanReqWidth = 653;
  localparam int ChanRspWidth = 641;

  localparam int HdrWidth = 128;

  // Fields of chan_req_t that steer a request
  localparam int ReqRankBit = ChanReqWidth - 1;
  localparam int ReqWriteBit = ChanReqWidth - 2;
  localparam int ReqPktTypeLsb = ChanReqWidth - 2 - HdrWidth;
  localparam int ReqRdKindLsb = 9;

  localparam int ResetCycles = 16;
  localparam int RunCycles = 200;

  logic clk;
  logic rst_n;

  // AXI4 MASTER
  wire [AxiIdWidth-1:0] m_axi_awid;
  wire [AxiAddrWidth-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  logic m_axi_awready;
  wire [AxiDataWidth-1:0] m_axi_wdata;
  wire [AxiDataWidth/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  logic m_axi_wready;
  logic [AxiIdWidth-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  wire m_axi_bready;
  wire [AxiIdWidth-1:0] m_axi_arid;
  wire [AxiAddrWidth-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  logic m_axi_arready;
  logic [AxiIdWidth-1:0] m_axi_rid;
  logic [AxiDataWidth-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  wire m_axi_rready;

  // AXI4 DOORBELL SLAVE
  logic [3:0] s_axi_db_awid;
  logic [DbAddrWidth-1:0] s_axi_db_awaddr;
  logic [7:0] s_axi_db_awlen;
  logic [2:0] s_axi_db_awsize;
  logic [1:0] s_axi_db_awburst;
  logic s_axi_db_awvalid;
  wire s_axi_db_awready;
  logic [DbDataWidth-1:0] s_axi_db_wdata;
  logic [DbDataWidth/8-1:0] s_axi_db_wstrb;
  logic s_axi_db_wlast;
  logic s_axi_db_wvalid;
  wire s_axi_db_wready;
  wire [3:0] s_axi_db_bid;
  wire [1:0] s_axi_db_bresp;
  wire s_axi_db_bvalid;
  logic s_axi_db_bready;
  logic [3:0] s_axi_db_arid;
  logic [DbAddrWidth-1:0] s_axi_db_araddr;
  logic [7:0] s_axi_db_arlen;
  logic [2:0] s_axi_db_arsize;
  logic [1:0] s_axi_db_arburst;
  logic s_axi_db_arvalid;
  wire s_axi_db_arready;
  wire [3:0] s_axi_db_rid;
  wire [DbDataWidth-1:0] s_axi_db_rdata;
  wire [1:0] s_axi_db_rresp;
  wire s_axi_db_rlast;
  wire s_axi_db_rvalid;
  logic s_axi_db_rready;

  // APB4 REGISTERS
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [ApbAddrWidth-1:0] s_apb_paddr;
  logic [ApbDataWidth-1:0] s_apb_pwdata;
  logic [ApbDataWidth/8-1:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  wire [ApbDataWidth-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  // CHANNEL PORTS
  wire [Channels-1:0] host_ctl_req_valid;
  logic [Channels-1:0] ctl_host_req_ready;
  wire [Channels*ChanReqWidth-1:0] host_ctl_req;
  logic [Channels-1:0] ctl_host_rsp_valid;
  logic [Channels*ChanRspWidth-1:0] ctl_host_rsp;

  wire irq;

  int unsigned cycle;
  int unsigned errors;
  int unsigned requests;

  cnmp_host_top u_dut (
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
      .host_ctl_req_valid(host_ctl_req_valid),
      .ctl_host_req_ready(ctl_host_req_ready),
      .host_ctl_req(host_ctl_req),
      .ctl_host_rsp_valid(ctl_host_rsp_valid),
      .ctl_host_rsp(ctl_host_rsp),
      .irq(irq)
  );

  // CHECKS
  task automatic check_known(input string name, input logic [63:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        errors++;
        if (errors <= 20) $display("ERROR cycle %0d: %s[%0d] is %b", cycle, name, i, value[i]);
      end
    end
  endtask

  // Outputs are sampled on the falling edge, half a cycle after the flops that drive them.
  always @(negedge clk) begin
    if (rst_n) begin
      check_known("m_axi_awvalid", m_axi_awvalid, 1);
      check_known("m_axi_wvalid", m_axi_wvalid, 1);
      check_known("m_axi_bready", m_axi_bready, 1);
      check_known("m_axi_arvalid", m_axi_arvalid, 1);
      check_known("m_axi_rready", m_axi_rready, 1);
      check_known("s_axi_db_awready", s_axi_db_awready, 1);
      check_known("s_axi_db_wready", s_axi_db_wready, 1);
      check_known("s_axi_db_bvalid", s_axi_db_bvalid, 1);
      check_known("s_axi_db_arready", s_axi_db_arready, 1);
      check_known("s_axi_db_rvalid", s_axi_db_rvalid, 1);
      check_known("s_apb_pready", s_apb_pready, 1);
      check_known("host_ctl_req_valid", host_ctl_req_valid, Channels);
      check_known("irq", irq, 1);
    end
  end

  // The host starts the link of every rank once it leaves reset, so channel requests are
  // expected here. Payload and fields that the request type leaves unused are not checked.
  always @(negedge clk) begin
    logic [ChanReqWidth-1:0] request;
    if (rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        if (host_ctl_req_valid[c] === 1'b1) begin
          requests++;
          request = host_ctl_req[c*ChanReqWidth+:ChanReqWidth];
          check_known($sformatf("host_ctl_req[%0d].rank", c), request[ReqRankBit], 1);
          check_known($sformatf("host_ctl_req[%0d].write", c), request[ReqWriteBit], 1);
          if (request[ReqWriteBit] === 1'b1) begin
            check_known($sformatf("host_ctl_req[%0d].hdr.pkt_type", c), request[ReqPktTypeLsb+:4],
                        4);
          end else if (request[ReqWriteBit] === 1'b0) begin
            check_known($sformatf("host_ctl_req[%0d].rd_req.kind", c), request[ReqRdKindLsb+:2], 2);
          end
        end
      end
    end
  end

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Every valid input is low and every ready input high, as from idle neighbours.
  initial begin
    cycle = 0;
    errors = 0;
    requests = 0;
    rst_n = 1'b0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    s_axi_db_awid = '0;
    s_axi_db_awaddr = '0;
    s_axi_db_awlen = '0;
    s_axi_db_awsize = '0;
    s_axi_db_awburst = '0;
    s_axi_db_awvalid = 1'b0;
    s_axi_db_wdata = '0;
    s_axi_db_wstrb = '0;
    s_axi_db_wlast = 1'b0;
    s_axi_db_wvalid = 1'b0;
    s_axi_db_bready = 1'b1;
    s_axi_db_arid = '0;
    s_axi_db_araddr = '0;
    s_axi_db_arlen = '0;
    s_axi_db_arsize = '0;
    s_axi_db_arburst = '0;
    s_axi_db_arvalid = 1'b0;
    s_axi_db_rready = 1'b1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
    ctl_host_req_ready = '1;
    ctl_host_rsp_valid = '0;
    ctl_host_rsp = '0;

    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);

    if (errors == 0)
      $display(
          "TEST PASSED %0d cycles after reset, every control output known, %0d channel requests",
          RunCycles,
          requests
      );
    else $display("TEST FAILED %0d unknown control output bits", errors);
    $finish;
  end

endmodule
