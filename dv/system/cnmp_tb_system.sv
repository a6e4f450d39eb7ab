module cnmp_tb_system
  import cnmp_pkg::*;
  import cnmp_model_pkg::*;
  import cnmp_tb_pkg::*;
#(
    parameter int CHANNELS = 1,  // channel ports built in the host
    parameter logic [NUM_CHANNELS-1:0] SECOND_RANK = 12'h001  // channels fitted with rank 1
);

  localparam int READ_LATENCY = 12;
  localparam int FAIL_LIMIT = 20;

  logic clk = 1'b0;
  logic rst_n;  // testbench reset, of the controllers and of everything else with them
  logic host_reset;  // resets the host and its AXI memory alone
  logic [NUM_DEST-1:0] rank_reset;  // resets one rank engine alone
  logic host_rst_n;
  logic [NUM_DEST-1:0] rank_rst_n;
  bit rank_held[NUM_DEST];  // rank in reset, so its controller drops reads to it

  assign host_rst_n = rst_n && !host_reset;
  assign rank_rst_n = {NUM_DEST{rst_n}} & ~rank_reset;

  // HOST PORTS
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic [3:0] s_axi_db_awid;
  logic [DB_ADDR_W-1:0] s_axi_db_awaddr;
  logic [7:0] s_axi_db_awlen;
  logic [2:0] s_axi_db_awsize;
  logic [1:0] s_axi_db_awburst;
  logic s_axi_db_awvalid;
  logic s_axi_db_awready;
  logic [DB_DATA_W-1:0] s_axi_db_wdata;
  logic [DB_DATA_W/8-1:0] s_axi_db_wstrb;
  logic s_axi_db_wlast;
  logic s_axi_db_wvalid;
  logic s_axi_db_wready;
  logic [3:0] s_axi_db_bid;
  logic [1:0] s_axi_db_bresp;
  logic s_axi_db_bvalid;
  logic s_axi_db_bready;
  logic [3:0] s_axi_db_arid;
  logic [DB_ADDR_W-1:0] s_axi_db_araddr;
  logic [7:0] s_axi_db_arlen;
  logic [2:0] s_axi_db_arsize;
  logic [1:0] s_axi_db_arburst;
  logic s_axi_db_arvalid;
  logic s_axi_db_arready;
  logic [3:0] s_axi_db_rid;
  logic [DB_DATA_W-1:0] s_axi_db_rdata;
  logic [1:0] s_axi_db_rresp;
  logic s_axi_db_rlast;
  logic s_axi_db_rvalid;
  logic s_axi_db_rready;

  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [APB_ADDR_W-1:0] s_apb_paddr;
  logic [APB_DATA_W-1:0] s_apb_pwdata;
  logic [APB_DATA_W/8-1:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [APB_DATA_W-1:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;

  logic [CHANNELS-1:0] host_ctl_req_valid;
  logic [CHANNELS-1:0] ctl_host_req_ready;
  chan_req_t [CHANNELS-1:0] host_ctl_req;
  logic [CHANNELS-1:0] ctl_host_rsp_valid;
  chan_rsp_t [CHANNELS-1:0] ctl_host_rsp;
  logic irq;

  // RUN STATE
  cnmp_system_model model;
  string test_name;
  bit tests_armed = 1'b0;  // plusargs read, the model built
  bit test_claimed = 1'b0;  // a test process took the name
  int unsigned seed;
  longint unsigned watchdog_cycles = 400000;  // each test sets its own
  longint unsigned watchdog_cap;  // +watchdog=N lowers every test's budget to N, 0 for none
  longint unsigned stall_cycles = 20000;  // cycles without progress at any port
  longint unsigned last_progress;
  string phase = "reset";  // step of the test, named by the watchdog
  bit ended;
  bit reporting;
  event report_outstanding;
  dram_timing_t rank_timing[CHANNELS][RANKS_PER_CHANNEL];
  logic [2:0] rank_col_bits[CHANNELS][RANKS_PER_CHANNEL];

  // TRAFFIC COUNTS
  longint unsigned index_ranges[$];  // start and end address of every index array
  longint unsigned index_words;  // index words requested over AXI
  longint unsigned instr_packets;
  longint unsigned instr_entries;
  longint unsigned chunk_responses;
  longint unsigned rank_bursts[NUM_DEST];
  logic [CHANNELS*RANKS_PER_CHANNEL*NUM_SUBCH-1:0] rank_rd_issued;  // RD command by rank and subchannel

  // CLOCK, RESET AND WATCHDOG
  always #2 clk = ~clk;

  // The falling edge before the first clock edge lets every asynchronous reset act at once.
  initial begin
    rst_n = 1'b1;
    host_reset = 1'b0;
    rank_reset = '0;
    #1 rst_n = 1'b0;
  end

  always @(negedge clk) begin
    cycle++;
    for (int c = 0; c < CHANNELS; c++)
      for (int r = 0; r < RANKS_PER_CHANNEL; r++)
        if (model != null) begin
          rank_timing[c][r] = model.ranks[2*c+r].timing;
          rank_col_bits[c][r] = model.ranks[2*c+r].col_bits;
        end else begin
          rank_timing[c][r] = DEFAULT_TIMING;
          rank_col_bits[c][r] = 3'd5;
        end
    if (reporting) end_test();
    else if (!ended && cycle > watchdog_limit())
      watchdog_fire($sformatf("watchdog: test still running after %0d cycles", watchdog_limit()));
    else if (!ended && cycle - last_progress > stall_cycles)
      watchdog_fire($sformatf("stall watchdog: no progress at any port for %0d cycles", stall_cycles));
    if (!ended && !reporting && fail_count >= FAIL_LIMIT) end_test();
  end

  function automatic longint unsigned watchdog_limit();
    return watchdog_cap != 0 && watchdog_cap < watchdog_cycles ? watchdog_cap : watchdog_cycles;
  endfunction

  // The channel blocks print their part on the event, and the test ends one cycle later.
  function automatic void watchdog_fire(string msg);
    tb_fail($sformatf("%s, during %s", msg, phase));
    $display("outstanding at cycle %0d:%s", cycle, outstanding());
    ->report_outstanding;
    reporting = 1;
  endfunction

  function automatic string outstanding();
    string msg = "";
    if (model != null)
      for (int t = 0; t < NUM_TENANTS; t++) begin
        int unsigned posted = 0;
        foreach (model.expected[t][i])
          if (model.mem.read_line(model.expected[t][i].cpl_addr)[CPL_W-1] === model.expected[t][i].cpl_phase)
            posted++;
        if (posted != model.expected[t].size())
          msg = {msg, $sformatf("\n  tenant %0d: %0d of %0d completion entries posted", t, posted,
                                model.expected[t].size())};
      end
    msg = {msg, $sformatf("\n  axi: %0d reads outstanding, %0d write bursts without data, %0d B responses queued",
                          u_mem.reads_outstanding, u_mem.aw_queue.size(), u_mem.b_queue.size())};
    msg = {msg, $sformatf("\n  instruction packets %0d, entries %0d, chunk responses %0d, last progress at cycle %0d",
                          instr_packets, instr_entries, chunk_responses, last_progress)};
    return msg;
  endfunction

  // PROGRESS AND TRAFFIC MONITOR
  // Status polls are left out of progress, so a host that only polls still trips the stall watchdog.
  always @(posedge clk) begin
    bit moved;
    moved = (m_axi_arvalid && m_axi_arready) || (m_axi_rvalid && m_axi_rready) ||
        (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
        (m_axi_bvalid && m_axi_bready) || (s_axi_db_awvalid && s_axi_db_awready) ||
        (s_apb_psel && s_apb_penable && s_apb_pready) || rank_rd_issued != '0;
    if (m_axi_arvalid && m_axi_arready)
      for (int i = 0; i + 1 < index_ranges.size(); i += 2)
        if (m_axi_araddr >= index_ranges[i] && m_axi_araddr < index_ranges[i+1])
          index_words += 16 * (longint'(m_axi_arlen) + 1);
    for (int c = 0; c < CHANNELS; c++) begin
      if (host_ctl_req_valid[c] && ctl_host_req_ready[c] && host_ctl_req[c].write) begin
        moved = 1;
        if (host_ctl_req[c].hdr.pkt_type == PKT_INSTR) begin
          instr_packets++;
          instr_entries += host_ctl_req[c].hdr.count;
        end
      end
      if (ctl_host_rsp_valid[c] && ctl_host_rsp[c].hdr.rsp_type == RSP_CHUNK) begin
        moved = 1;
        chunk_responses++;
      end
    end
    for (int d = 0; d < CHANNELS * RANKS_PER_CHANNEL; d++)
      for (int s = 0; s < NUM_SUBCH; s++) if (rank_rd_issued[NUM_SUBCH*d+s]) rank_bursts[d]++;
    if (moved || !host_rst_n || rank_reset != '0) last_progress = cycle;
  end

  // HOST AND ITS MODELS
  cnmp_host_top #(
      .NUM_CHANNELS(CHANNELS)
  ) u_host (
      .clk(clk),
      .rst_n(host_rst_n),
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

  cnmp_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(host_rst_n),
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
      .m_axi_rready(m_axi_rready)
  );

  cnmp_tb_apb_bfm u_apb (
      .clk(clk),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  cnmp_tb_db_bfm u_db (
      .clk(clk),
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
      .s_axi_db_rready(s_axi_db_rready)
  );

  // CHANNELS, RANKS AND DEVICES
  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
    localparam int RANKS = SECOND_RANK[c] ? 2 : 1;

    logic [RANKS_PER_CHANNEL-1:0] ctl_rank_pkt_wr_valid;
    pkt_hdr_t [RANKS_PER_CHANNEL-1:0] ctl_rank_pkt_wr_hdr;
    logic [RANKS_PER_CHANNEL-1:0][PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload;
    logic [RANKS_PER_CHANNEL-1:0] ctl_rank_pkt_rd_valid;
    pkt_rd_req_t [RANKS_PER_CHANNEL-1:0] ctl_rank_pkt_rd_req;
    logic [RANKS_PER_CHANNEL-1:0] rank_ctl_pkt_rsp_valid;
    rsp_hdr_t [RANKS_PER_CHANNEL-1:0] rank_ctl_pkt_rsp_hdr;
    logic [RANKS_PER_CHANNEL-1:0][PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload;
    logic [RANKS_PER_CHANNEL-1:0] ctl_rank_win_grant;
    logic [RANKS_PER_CHANNEL-1:0] ctl_rank_win_close;
    logic [RANKS_PER_CHANNEL-1:0] rank_ctl_win_released;

    cnmp_tb_chan_ctl #(
        .CHANNEL(c),
        .RANKS(RANKS)
    ) u_ctl (
        .clk(clk),
        .rst_n(rst_n),
        .host_ctl_req_valid(host_ctl_req_valid[c]),
        .ctl_host_req_ready(ctl_host_req_ready[c]),
        .host_ctl_req(host_ctl_req[c]),
        .ctl_host_rsp_valid(ctl_host_rsp_valid[c]),
        .ctl_host_rsp(ctl_host_rsp[c]),
        .ctl_rank_pkt_wr_valid(ctl_rank_pkt_wr_valid),
        .ctl_rank_pkt_wr_hdr(ctl_rank_pkt_wr_hdr),
        .ctl_rank_pkt_wr_payload(ctl_rank_pkt_wr_payload),
        .ctl_rank_pkt_rd_valid(ctl_rank_pkt_rd_valid),
        .ctl_rank_pkt_rd_req(ctl_rank_pkt_rd_req),
        .rank_ctl_pkt_rsp_valid(rank_ctl_pkt_rsp_valid),
        .rank_ctl_pkt_rsp_hdr(rank_ctl_pkt_rsp_hdr),
        .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload),
        .ctl_rank_win_grant(ctl_rank_win_grant),
        .ctl_rank_win_close(ctl_rank_win_close),
        .rank_ctl_win_released(rank_ctl_win_released)
    );

    always @(report_outstanding)
      for (int r = 0; r < RANKS; r++)
        if (u_ctl.read_issued[r].size() != 0)
          $display("  chan %0d rank %0d: %0d packet reads in flight, oldest issued at cycle %0d", c, r,
                   u_ctl.read_issued[r].size(), u_ctl.read_issued[r][0]);

    for (genvar r = 0; r < RANKS_PER_CHANNEL; r++) begin : g_rank
      if (r < RANKS) begin : g_fitted
        logic [NUM_SUBCH-1:0] rank_dram_cmd_valid;
        dram_cmd_t [NUM_SUBCH-1:0] rank_dram_cmd;
        logic [NUM_SUBCH-1:0] dram_rank_rd_valid;
        logic [NUM_SUBCH-1:0][DRAM_DATA_W-1:0] dram_rank_rd_data;

        // The controller closes every bank itself and drops the reads in flight when one rank is
        // reset, and forwards reads again only once the rank's reset synchronizer has let go.
        always @(negedge rank_rst_n[2*c+r])
          if (rst_n) begin
            rank_held[2*c+r] = 1;
            link_reads_lost(2 * c + r, u_ctl.hold_rank(r));
            g_dram[0].u_dram.controller_precharge();
            g_dram[1].u_dram.controller_precharge();
          end

        always @(posedge rank_rst_n[2*c+r])
          if (rank_held[2*c+r]) begin
            repeat (4) @(posedge clk);
            u_ctl.release_rank(r);
            rank_held[2*c+r] = 0;
          end

        cnmp_rank_top u_rank (
            .clk(clk),
            .rst_n(rank_rst_n[2*c+r]),
            .ctl_rank_pkt_wr_valid(ctl_rank_pkt_wr_valid[r]),
            .ctl_rank_pkt_wr_hdr(ctl_rank_pkt_wr_hdr[r]),
            .ctl_rank_pkt_wr_payload(ctl_rank_pkt_wr_payload[r]),
            .ctl_rank_pkt_rd_valid(ctl_rank_pkt_rd_valid[r]),
            .ctl_rank_pkt_rd_req(ctl_rank_pkt_rd_req[r]),
            .rank_ctl_pkt_rsp_valid(rank_ctl_pkt_rsp_valid[r]),
            .rank_ctl_pkt_rsp_hdr(rank_ctl_pkt_rsp_hdr[r]),
            .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload[r]),
            .ctl_rank_win_grant(ctl_rank_win_grant[r]),
            .ctl_rank_win_close(ctl_rank_win_close[r]),
            .rank_ctl_win_released(rank_ctl_win_released[r]),
            .rank_dram_cmd_valid(rank_dram_cmd_valid),
            .rank_dram_cmd(rank_dram_cmd),
            .dram_rank_rd_valid(dram_rank_rd_valid),
            .dram_rank_rd_data(dram_rank_rd_data)
        );

        for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_dram
          assign rank_rd_issued[NUM_SUBCH*(2*c+r)+s] = rank_dram_cmd_valid[s] && rank_dram_cmd[s].op == DRAM_RD;

          cnmp_tb_dram_model #(
              .SUBCH(s),
              .STORE_ID(2 * c + r),
              .READ_LATENCY(READ_LATENCY)
          ) u_dram (
              .clk(clk),
              .rank_rst_n(rank_rst_n[2*c+r]),
              .ctl_rank_win_grant(ctl_rank_win_grant[r]),
              .rank_ctl_win_released(rank_ctl_win_released[r]),
              .timing(rank_timing[c][r]),
              .col_bits(rank_col_bits[c][r]),
              .rank_dram_cmd_valid(rank_dram_cmd_valid[s]),
              .rank_dram_cmd(rank_dram_cmd[s]),
              .dram_rank_rd_valid(dram_rank_rd_valid[s]),
              .dram_rank_rd_data(dram_rank_rd_data[s])
          );
        end
      end else begin : g_empty
        assign rank_rd_issued[NUM_SUBCH*(2*c+r)+:NUM_SUBCH] = '0;
        assign rank_ctl_pkt_rsp_valid[r] = 1'b0;
        assign rank_ctl_pkt_rsp_hdr[r] = '0;
        assign rank_ctl_pkt_rsp_payload[r] = '0;
        assign rank_ctl_win_released[r] = 1'b1;
      end
    end
  end

  // END OF TEST
  function automatic void end_test();
    if (ended) return;
    ended = 1;
    $display("%s: %0d cycles, axi %0d read bursts %0d write bursts, reads outstanding max %0d, failures %0d",
             test_name, cycle, u_mem.read_bursts, u_mem.write_bursts, u_mem.reads_max, fail_count);
    if (fail_count != 0) begin
      $display("first failure: %s", first_failure);
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
    $display("TEST PASSED");
    $finish;
  endfunction

  `include "cnmp_tb_system_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sys_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("watchdog=%d", watchdog_cap)) watchdog_cap = 0;
    void'($urandom(seed));
    model = new;
    u_mem.image = model.mem;
    tests_armed = 1'b1;
    @(posedge clk);
    if (!test_claimed) tb_fail($sformatf("unknown test %s", test_name));
  end

endmodule
