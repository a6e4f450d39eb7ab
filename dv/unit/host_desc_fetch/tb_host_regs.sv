// Host register test: APB map, reset values, counters, teardown, rank access and doorbells.
module tb_host_regs;

  import cnmp_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [APB_ADDR_W-1:0] s_apb_paddr;
  logic [APB_DATA_W-1:0] s_apb_pwdata;
  logic [APB_DATA_W/8-1:0] s_apb_pstrb;
  logic [APB_DATA_W-1:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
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
  logic irq;
  host_cfg_t regs_cfg;
  host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg;
  pattern_entry_t [PATTERN_ENTRIES-1:0] regs_pattern;
  host_table_t [NUM_TABLES-1:0] regs_tables;
  logic [NUM_TENANTS-1:0][31:0] regs_df_sq_tail;
  logic [NUM_TENANTS-1:0][31:0] df_regs_sq_head;
  logic [NUM_TENANTS-1:0][31:0] mg_regs_cq_tail;
  logic mg_regs_err_valid;
  host_err_t mg_regs_err;
  logic df_regs_err_valid;
  host_err_t df_regs_err;
  logic mg_regs_cpl_valid;
  logic [TENANT_W-1:0] mg_regs_cpl_tenant;
  logic mg_regs_bag_done_valid;
  logic mg_regs_bag_abort_valid;
  logic [TENANT_W-1:0] mg_regs_bag_tenant;
  logic [2:0] mg_regs_stale_drop;
  logic regs_cp_rreg_valid;
  logic [DEST_W-1:0] regs_cp_rreg_dest;
  logic regs_cp_rreg_write;
  logic [REG_ADDR_W-1:0] regs_cp_rreg_addr;
  logic [REG_DATA_W-1:0] regs_cp_rreg_wdata;
  logic [NUM_CHANNELS-1:0] cp_regs_rreg_done;
  logic [NUM_CHANNELS-1:0][REG_DATA_W-1:0] cp_regs_rreg_rdata;
  logic [NUM_CHANNELS-1:0][RANKS_PER_CHANNEL-1:0] cp_regs_link_up;
  logic [NUM_TENANTS-1:0] df_regs_tenant_idle;
  logic [NUM_TENANTS-1:0] sp_regs_tenant_idle;
  logic [NUM_TENANTS-1:0] mg_regs_tenant_idle;
  logic [NUM_CHANNELS-1:0][NUM_TENANTS-1:0] cp_regs_tenant_idle;

  cnmp_host_regs u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pprot            (3'd0),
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
      .mg_regs_err_valid      (mg_regs_err_valid),
      .mg_regs_err            (mg_regs_err),
      .df_regs_err_valid      (df_regs_err_valid),
      .df_regs_err            (df_regs_err),
      .mg_regs_cpl_valid      (mg_regs_cpl_valid),
      .mg_regs_cpl_tenant     (mg_regs_cpl_tenant),
      .mg_regs_bag_done_valid (mg_regs_bag_done_valid),
      .mg_regs_bag_abort_valid(mg_regs_bag_abort_valid),
      .mg_regs_bag_tenant     (mg_regs_bag_tenant),
      .mg_regs_stale_drop     (mg_regs_stale_drop),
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

  int unsigned errors = 0;
  int unsigned rreg_pulses = 0;

  function automatic void fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endfunction

  // APB MASTER
  task automatic apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    s_apb_psel <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b1;
    s_apb_paddr <= addr;
    s_apb_pwdata <= data;
    s_apb_pstrb <= strb;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    do @(posedge clk); while (!s_apb_pready);
    if (s_apb_pslverr) fail($sformatf("pslverr on write %h", addr));
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic apb_read(logic [15:0] addr, output logic [31:0] data);
    s_apb_psel <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b0;
    s_apb_paddr <= addr;
    s_apb_pstrb <= 4'h0;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    do @(posedge clk); while (!s_apb_pready);
    data = s_apb_prdata;
    if (s_apb_pslverr) fail($sformatf("pslverr on read %h", addr));
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] got;
    apb_read(addr, got);
    if (got !== want) fail($sformatf("%s at %h reads %h, expected %h", what, addr, got, want));
  endtask

  // DOORBELL MASTER
  // Signals change on the falling edge. A ready seen there is the one the rising edge samples,
  // because the slave drives its ready from flops only.
  task automatic db_write(logic [15:0] addr, logic [31:0] data[], logic [3:0] strb = 4'hF,
                          logic [3:0] id = 4'd3);
    @(negedge clk);
    s_axi_db_awid = id;
    s_axi_db_awaddr = addr;
    s_axi_db_awlen = 8'(data.size() - 1);
    s_axi_db_awsize = 3'd2;
    s_axi_db_awburst = 2'b01;
    s_axi_db_awvalid = 1'b1;
    while (!s_axi_db_awready) @(negedge clk);
    @(negedge clk);
    s_axi_db_awvalid = 1'b0;
    for (int k = 0; k < data.size(); k++) begin
      if ($urandom_range(1)) @(negedge clk);
      s_axi_db_wdata  = data[k];
      s_axi_db_wstrb  = strb;
      s_axi_db_wlast  = k == data.size() - 1;
      s_axi_db_wvalid = 1'b1;
      while (!s_axi_db_wready) @(negedge clk);
      @(negedge clk);
      s_axi_db_wvalid = 1'b0;
    end
    repeat ($urandom_range(3)) @(negedge clk);
    s_axi_db_bready = 1'b1;
    while (!s_axi_db_bvalid) @(negedge clk);
    if (s_axi_db_bresp != 2'b00 || s_axi_db_bid != id) fail("doorbell B response");
    @(negedge clk);
    s_axi_db_bready = 1'b0;
  endtask

  task automatic db_read(logic [15:0] addr, int unsigned beats, output logic [31:0] data[]);
    @(negedge clk);
    s_axi_db_arid = 4'd9;
    s_axi_db_araddr = addr;
    s_axi_db_arlen = 8'(beats - 1);
    s_axi_db_arsize = 3'd2;
    s_axi_db_arburst = 2'b01;
    s_axi_db_arvalid = 1'b1;
    while (!s_axi_db_arready) @(negedge clk);
    @(negedge clk);
    s_axi_db_arvalid = 1'b0;
    data = new[beats];
    for (int k = 0; k < int'(beats); k++) begin
      repeat ($urandom_range(2)) @(negedge clk);
      s_axi_db_rready = 1'b1;
      while (!s_axi_db_rvalid) @(negedge clk);
      data[k] = s_axi_db_rdata;
      if (s_axi_db_rresp != 2'b00 || s_axi_db_rid != 4'd9) fail("doorbell R response");
      if (s_axi_db_rlast != (k == int'(beats) - 1)) fail("doorbell rlast");
      @(negedge clk);
      s_axi_db_rready = 1'b0;
    end
  endtask

  always @(posedge clk) if (rst_n && regs_cp_rreg_valid) rreg_pulses++;


  // PULSES FROM THE UNITS
  task automatic pulse_err(bit from_df, int unsigned tenant, cause_e cause, logic [7:0] slot,
                           logic [15:0] bag);
    host_err_t err;
    err = '{tenant: TENANT_W'(tenant), cause: cause, merge_slot: slot, bag: bag};
    if (from_df) begin
      df_regs_err <= err;
      df_regs_err_valid <= 1'b1;
    end else begin
      mg_regs_err <= err;
      mg_regs_err_valid <= 1'b1;
    end
    @(posedge clk);
    df_regs_err_valid <= 1'b0;
    mg_regs_err_valid <= 1'b0;
  endtask

  // TESTS
  localparam logic [15:0] Tenant5 = 16'h1500;

  task automatic test_reset_values();
    expect_read(16'h0000, 32'h0, "CTRL");
    expect_read(16'h0004, 32'h3, "STATUS idle and link up");
    expect_read(16'h0008, 32'h0, "IRQ_STATUS");
    expect_read(16'h000C, 32'h0, "IRQ_ENABLE");
    expect_read(16'h0010, 32'd16, "POLL_INTERVAL");
    expect_read(16'h0014, 32'h0, "TIMEOUT");
    expect_read(16'h0018, 32'h0, "CHANNEL_MASK");
    expect_read(16'h001C, 32'h0, "RANK_REG_CTRL");
    expect_read(16'h002C, 32'h0, "STALE_DROPS");
    for (int t = 0; t < NUM_TENANTS; t += 5) begin
      logic [15:0] b;
      b = 16'h1000 + 16'(t * 256);
      expect_read(b + 16'h00, 32'h10, "TCFG weight 1");
      expect_read(b + 16'h04, 32'h2, "TSTATUS idle");
      for (int o = 16'h08; o <= 16'h74; o += 4) begin
        if (o == 16'h2C || o == 16'h50) continue;
        expect_read(b + 16'(o), 32'h0, "tenant register");
      end
      expect_read(b + 16'h2C, df_regs_sq_head[t], "SQ_HEAD");
      expect_read(b + 16'h50, mg_regs_cq_tail[t], "CQ_TAIL");
    end
    expect_read(16'h0400, 32'h0, "PATTERN[0]");
    expect_read(16'h07FC, 32'h0, "PATTERN[255]");
    expect_read(16'h0800, 32'h0, "HTABLE_CFG[0]");
    expect_read(16'h09FC, 32'h0, "HTABLE_MAP[63]");
  endtask

  task automatic test_unmapped();
    logic [15:0] addrs[] = '{
        16'h0030,
        16'h03FC,
        16'h0A00,
        16'h0BFC,
        16'h0C00,
        16'h0FFC,
        16'h101C,
        16'h1034,
        16'h1058,
        16'h107C,
        16'h10FC,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    foreach (addrs[i]) begin
      apb_write(addrs[i], 32'hFFFF_FFFF);
      expect_read(addrs[i], 32'h0, "unmapped");
    end
  endtask

  task automatic test_read_write();
    logic [31:0] v;
    // Global registers with their field masks
    v = $urandom;
    apb_write(16'h0010, v);
    expect_read(16'h0010, v & 32'hFFFF, "POLL_INTERVAL");
    if (regs_cfg.poll_interval != v[15:0]) fail("poll_interval output");
    v = $urandom;
    apb_write(16'h0014, v);
    expect_read(16'h0014, v, "TIMEOUT");
    v = $urandom;
    apb_write(16'h0018, v);
    expect_read(16'h0018, v & 32'h00FF_FFFF, "CHANNEL_MASK");
    if (regs_cfg.channel_mask != v[11:0] || regs_cfg.second_rank_mask != v[23:12]) begin
      fail("channel mask output");
    end
    apb_write(16'h0018, 32'h0);
    apb_write(16'h0000, 32'hFFFF_FFFF);
    expect_read(16'h0000, 32'h1, "CTRL");
    if (!regs_cfg.enable) fail("enable output");

    // Byte strobes
    apb_write(16'h0014, 32'h1122_3344);
    apb_write(16'h0014, 32'hAABB_CCDD, 4'b0101);
    expect_read(16'h0014, 32'h11BB_33DD, "TIMEOUT with strobes");

    // Read-only registers ignore writes
    apb_write(16'h0004, 32'h0);
    expect_read(16'h0004, 32'h3, "STATUS");
    apb_write(16'h002C, 32'h1234);
    expect_read(16'h002C, 32'h0, "STALE_DROPS");

    // Pattern and table descriptors
    for (int k = 0; k < 8; k++) begin
      int unsigned e;
      int unsigned n;
      e = $urandom_range(255);
      n = $urandom_range(63);
      v = $urandom;
      apb_write(16'h0400 + 16'(4 * e), v);
      expect_read(16'h0400 + 16'(4 * e), v & 32'h01FF_FF3F, "PATTERN");
      if (regs_pattern[e].valid != v[0] || regs_pattern[e].channel != v[4:1] ||
          regs_pattern[e].rank != v[5] || regs_pattern[e].ordinal != v[15:8] ||
          regs_pattern[e].count != v[24:16]) begin
        fail("pattern output");
      end
      v = $urandom;
      apb_write(16'h0800 + 16'(8 * n), v);
      expect_read(16'h0800 + 16'(8 * n), v & 32'h01FF_0FF1, "HTABLE_CFG");
      apb_write(16'h0804 + 16'(8 * n), v);
      expect_read(16'h0804 + 16'(8 * n), v & 32'h0000_0FFF, "HTABLE_MAP");
      if (regs_tables[n].valid != v[0] || regs_tables[n].owner != v[7:4] ||
          regs_tables[n].fmt != fmt_e'(v[11:8]) || regs_tables[n].dim != v[24:16] ||
          regs_tables[n].pattern_base != v[7:0] || regs_tables[n].pattern_log2 != v[11:8]) begin
        fail("table output");
      end
    end

    // Tenant registers
    for (int t = 0; t < NUM_TENANTS; t += 3) begin
      logic [15:0] b;
      logic [31:0] w [8];
      b = 16'h1000 + 16'(t * 256);
      foreach (w[i]) w[i] = $urandom;
      apb_write(b + 16'h00, w[0] & ~32'h2);
      apb_write(b + 16'h08, w[1]);
      apb_write(b + 16'h0C, w[2]);
      apb_write(b + 16'h10, w[3]);
      apb_write(b + 16'h14, w[4]);
      apb_write(b + 16'h18, w[5]);
      apb_write(b + 16'h20, w[6]);
      apb_write(b + 16'h24, w[7]);
      apb_write(b + 16'h28, w[1]);
      apb_write(b + 16'h40, w[2]);
      apb_write(b + 16'h44, w[3]);
      apb_write(b + 16'h48, w[4]);
      apb_write(b + 16'h4C, w[5]);
      apb_write(b + 16'h30, 32'hDEAD);
      apb_write(b + 16'h50, 32'hDEAD);
      expect_read(b + 16'h00, w[0] & 32'hF1, "TCFG");
      expect_read(b + 16'h08, w[1] & 32'h1FF, "MERGE_QUOTA");
      expect_read(b + 16'h0C, w[2] & 32'h3F, "RANK_QUOTA");
      expect_read(b + 16'h10, w[3] & 32'hFF, "MBX_CREDITS");
      expect_read(b + 16'h14, w[4] & 32'h01FF_01FF, "PREFETCH");
      expect_read(b + 16'h18, w[5] & 32'h3F, "AXI_RD_CAP");
      expect_read(b + 16'h20, w[6], "SQ_BASE_LO");
      expect_read(b + 16'h24, w[7], "SQ_BASE_HI");
      expect_read(b + 16'h28, w[1] & 32'h1F, "SQ_LOG2");
      expect_read(b + 16'h30, 32'h0, "SQ_TAIL read-only");
      expect_read(b + 16'h40, w[2], "CQ_BASE_LO");
      expect_read(b + 16'h44, w[3], "CQ_BASE_HI");
      expect_read(b + 16'h48, w[4] & 32'h1F, "CQ_LOG2");
      expect_read(b + 16'h4C, w[5], "CQ_HEAD");
      expect_read(b + 16'h50, mg_regs_cq_tail[t], "CQ_TAIL read-only");
      if (regs_tenant_cfg[t].enable != w[0][0] || regs_tenant_cfg[t].weight != w[0][7:4] ||
          regs_tenant_cfg[t].merge_quota != w[1][8:0] ||
          regs_tenant_cfg[t].rank_quota != w[2][5:0] ||
          regs_tenant_cfg[t].mbx_credits != w[3][7:0] ||
          regs_tenant_cfg[t].pf_base != w[4][8:0] || regs_tenant_cfg[t].pf_size != w[4][24:16] ||
          regs_tenant_cfg[t].axi_rd_cap != w[5][5:0] ||
          regs_tenant_cfg[t].sq_base != {w[7], w[6]} ||
          regs_tenant_cfg[t].sq_log2 != w[1][4:0] || regs_tenant_cfg[t].cq_base != {w[3], w[2]} ||
          regs_tenant_cfg[t].cq_log2 != w[4][4:0] || regs_tenant_cfg[t].cq_head != w[5] ||
          regs_tenant_cfg[t].teardown) begin
        fail($sformatf("tenant %0d configuration output", t));
      end
    end
  endtask

  task automatic test_counters();
    // Error log from both sources, in separate cycles and in one cycle
    pulse_err(1'b1, 5, CAUSE_DESC, 8'h00, 16'h0003);
    pulse_err(1'b0, 5, CAUSE_TIMEOUT, 8'h42, 16'hBEEF);
    expect_read(Tenant5 + 16'h60, 32'd2, "ERR_COUNT");
    expect_read(Tenant5 + 16'h64, {16'hBEEF, 8'h42, 4'h0, 4'(CAUSE_TIMEOUT)}, "ERR_LAST");
    expect_read(Tenant5 + 16'h68, (32'h1 << CAUSE_DESC) | (32'h1 << CAUSE_TIMEOUT), "ERR_CAUSES");
    df_regs_err <= '{tenant: 4'd5, cause: CAUSE_AXI_RD, merge_slot: 8'h0, bag: 16'h1};
    mg_regs_err <= '{tenant: 4'd5, cause: CAUSE_ECC, merge_slot: 8'h7, bag: 16'h2};
    df_regs_err_valid <= 1'b1;
    mg_regs_err_valid <= 1'b1;
    @(posedge clk);
    df_regs_err_valid <= 1'b0;
    mg_regs_err_valid <= 1'b0;
    expect_read(Tenant5 + 16'h60, 32'd4, "ERR_COUNT after two in one cycle");
    apb_write(Tenant5 + 16'h68, 32'h1 << CAUSE_DESC);
    expect_read(Tenant5 + 16'h68,
                (32'h1 << CAUSE_TIMEOUT) | (32'h1 << CAUSE_AXI_RD) | (32'h1 << CAUSE_ECC),
                "ERR_CAUSES after write 1 to clear");
    apb_write(Tenant5 + 16'h60, 32'h0);
    expect_read(Tenant5 + 16'h60, 32'd4, "ERR_COUNT read-only");
    expect_read(16'h1060, 32'd0, "ERR_COUNT of tenant 0 untouched");

    // Interrupts
    expect_read(16'h0008, 32'h1 << 21, "IRQ_STATUS error bit");
    if (irq) fail("irq without enable");
    apb_write(16'h000C, 32'h1 << 21);
    repeat (2) @(posedge clk);
    if (!irq) fail("irq with enabled error bit");
    mg_regs_cpl_tenant <= 4'd2;
    mg_regs_cpl_valid  <= 1'b1;
    @(posedge clk);
    mg_regs_cpl_valid <= 1'b0;
    expect_read(16'h0008, (32'h1 << 21) | 32'h4, "IRQ_STATUS completion bit");
    apb_write(16'h0008, 32'h1 << 21);
    repeat (2) @(posedge clk);
    if (irq) fail("irq after clear");
    expect_read(16'h0008, 32'h4, "IRQ_STATUS after write 1 to clear");
    apb_write(16'h0008, 32'h4);
    apb_write(16'h000C, 32'h0);

    // Bag counters and stale drops
    for (int k = 0; k < 5; k++) begin
      mg_regs_bag_tenant <= 4'd5;
      mg_regs_bag_done_valid <= 1'b1;
      mg_regs_bag_abort_valid <= k < 2;
      mg_regs_stale_drop <= 3'(k);
      @(posedge clk);
    end
    mg_regs_bag_done_valid <= 1'b0;
    mg_regs_bag_abort_valid <= 1'b0;
    mg_regs_stale_drop <= 3'd0;
    expect_read(Tenant5 + 16'h70, 32'd5, "BAGS_DONE");
    expect_read(Tenant5 + 16'h74, 32'd2, "BAGS_ABORTED");
    expect_read(16'h002C, 32'd10, "STALE_DROPS");

    // Ring positions from the units
    df_regs_sq_head[5] <= 32'h1234_5678;
    mg_regs_cq_tail[5] <= 32'h0BAD_F00D;
    @(posedge clk);
    expect_read(Tenant5 + 16'h2C, 32'h1234_5678, "SQ_HEAD");
    expect_read(Tenant5 + 16'h50, 32'h0BAD_F00D, "CQ_TAIL");
  endtask

  task automatic test_status_teardown();
    // Link up needs every populated rank
    apb_write(16'h0018, 32'h0000_1005);  // channels 0 and 2, channel 0 with two ranks
    cp_regs_link_up = '0;
    cp_regs_link_up[0] = 2'b01;
    cp_regs_link_up[2] = 2'b01;
    @(posedge clk);
    expect_read(16'h0004, 32'h1, "STATUS link down on rank 1 of channel 0");
    cp_regs_link_up[0] = 2'b11;
    @(posedge clk);
    expect_read(16'h0004, 32'h3, "STATUS link up");

    // Teardown is done once every idle bit is set after the request
    df_regs_tenant_idle[5] = 1'b0;
    cp_regs_tenant_idle[7][5] = 1'b0;
    @(posedge clk);
    expect_read(16'h0004, 32'h2, "STATUS not idle");
    expect_read(Tenant5 + 16'h04, 32'h0, "TSTATUS busy");
    apb_write(Tenant5 + 16'h00, 32'h13);
    if (!regs_tenant_cfg[5].teardown) fail("teardown output");
    repeat (6) @(posedge clk);
    expect_read(Tenant5 + 16'h04, 32'h0, "TSTATUS before idle");
    df_regs_tenant_idle[5] = 1'b1;
    repeat (6) @(posedge clk);
    expect_read(Tenant5 + 16'h04, 32'h0, "TSTATUS with a channel busy");
    apb_write(Tenant5 + 16'h00, 32'h11);
    if (!regs_tenant_cfg[5].teardown) fail("teardown cleared before done");
    cp_regs_tenant_idle[7][5] = 1'b1;
    repeat (6) @(posedge clk);
    expect_read(Tenant5 + 16'h04, 32'h3, "TSTATUS done and idle");
    apb_write(Tenant5 + 16'h00, 32'h11);
    if (regs_tenant_cfg[5].teardown) fail("teardown not cleared after done");
    expect_read(Tenant5 + 16'h04, 32'h2, "TSTATUS after clearing");
  endtask

  task automatic test_rank_access();
    int unsigned pulses;
    pulses = rreg_pulses;
    apb_write(16'h0020, 32'h0000_1004);
    apb_write(16'h0024, 32'hCAFE_0001);
    apb_write(16'h001C, 32'h0000_0307);  // destination 7, write, go
    @(posedge clk);
    if (rreg_pulses != pulses + 1) fail("no rank register request");
    if (regs_cp_rreg_dest != 5'd7 || !regs_cp_rreg_write || regs_cp_rreg_addr != 16'h1004 ||
        regs_cp_rreg_wdata != 32'hCAFE_0001) begin
      fail("rank register request fields");
    end
    expect_read(16'h001C, 32'h8000_0107, "RANK_REG_CTRL busy");
    apb_write(16'h001C, 32'h0000_0205);  // ignored while busy
    if (rreg_pulses != pulses + 1) fail("second request while busy");
    cp_regs_rreg_done[3] <= 1'b1;
    @(posedge clk);
    cp_regs_rreg_done[3] <= 1'b0;
    @(posedge clk);
    expect_read(16'h001C, 32'h0000_0107, "RANK_REG_CTRL done");

    // Read from destination 20, channel 10
    apb_write(16'h001C, 32'h0000_0214);
    repeat (5) @(posedge clk);
    cp_regs_rreg_rdata[10] <= 32'h7654_3210;
    cp_regs_rreg_done[10]  <= 1'b1;
    @(posedge clk);
    cp_regs_rreg_done[10] <= 1'b0;
    @(posedge clk);
    expect_read(16'h0028, 32'h7654_3210, "RANK_REG_RDATA");
    expect_read(16'h001C, 32'h0000_0014, "RANK_REG_CTRL after read");
  endtask

  task automatic test_doorbell();
    logic [31:0] data[];
    logic [31:0] got [];
    data = new[1];
    data[0] = 32'h0000_0011;
    db_write(16'h3000, data);
    @(posedge clk);
    if (regs_df_sq_tail[3] != 32'h11) fail("tail of tenant 3");
    expect_read(16'h1330, 32'h11, "SQ_TAIL");
    db_read(16'h3000, 1, got);
    if (got[0] != 32'h11) fail("doorbell read of the tail");
    db_read(16'h3004, 1, got);
    if (got[0] != 32'h0) fail("doorbell read of another offset");

    // A burst that starts at offset 0 sets the tail from its first beat
    data = new[4];
    foreach (data[i]) data[i] = 32'h100 + i;
    db_write(16'hF000, data, 4'hF, 4'd12);
    @(posedge clk);
    if (regs_df_sq_tail[15] != 32'h100) fail("tail of tenant 15 after a burst");
    // Writes to other offsets leave the tail alone
    data = new[3];
    foreach (data[i]) data[i] = 32'hFFFF_0000 + i;
    db_write(16'hF004, data);
    @(posedge clk);
    if (regs_df_sq_tail[15] != 32'h100) fail("write to another offset changed the tail");

    // Byte strobes
    data = new[1];
    data[0] = 32'hAABB_CCDD;
    db_write(16'h3000, data, 4'b1000);
    @(posedge clk);
    if (regs_df_sq_tail[3] != 32'hAA00_0011) fail("doorbell strobes");
    db_read(16'hF000, 2, got);
    if (got[0] != 32'h100 || got[1] != 32'h0) fail("doorbell burst read");
  endtask

  // MAIN
  initial begin
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_axi_db_awvalid = 1'b0;
    s_axi_db_wvalid = 1'b0;
    s_axi_db_bready = 1'b0;
    s_axi_db_arvalid = 1'b0;
    s_axi_db_rready = 1'b0;
    s_axi_db_awid = '0;
    s_axi_db_awaddr = '0;
    s_axi_db_awlen = '0;
    s_axi_db_awsize = '0;
    s_axi_db_awburst = '0;
    s_axi_db_wdata = '0;
    s_axi_db_wstrb = '0;
    s_axi_db_wlast = 1'b0;
    s_axi_db_arid = '0;
    s_axi_db_araddr = '0;
    s_axi_db_arlen = '0;
    s_axi_db_arsize = '0;
    s_axi_db_arburst = '0;
    df_regs_sq_head = '0;
    mg_regs_cq_tail = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      df_regs_sq_head[t] = 32'(t * 3);
      mg_regs_cq_tail[t] = 32'(t * 7);
    end
    mg_regs_err_valid = 1'b0;
    mg_regs_err = '0;
    df_regs_err_valid = 1'b0;
    df_regs_err = '0;
    mg_regs_cpl_valid = 1'b0;
    mg_regs_cpl_tenant = '0;
    mg_regs_bag_done_valid = 1'b0;
    mg_regs_bag_abort_valid = 1'b0;
    mg_regs_bag_tenant = '0;
    mg_regs_stale_drop = '0;
    cp_regs_rreg_done = '0;
    cp_regs_rreg_rdata = '0;
    cp_regs_link_up = '0;
    df_regs_tenant_idle = '1;
    sp_regs_tenant_idle = '1;
    mg_regs_tenant_idle = '1;
    cp_regs_tenant_idle = '1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    $display("reset_values");
    test_reset_values();
    $display("unmapped");
    test_unmapped();
    $display("read_write");
    test_read_write();
    $display("counters");
    test_counters();
    $display("status_teardown");
    test_status_teardown();
    $display("rank_access");
    test_rank_access();
    $display("doorbell");
    test_doorbell();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #1000000;
    $display(
        "doorbell state: wr_active %0d wr_resp %0d rd_active %0d awvalid %0d wvalid %0d arvalid %0d",
        u_dut.u_db.wr_active_q, u_dut.u_db.wr_resp_q, u_dut.u_db.rd_active_q, s_axi_db_awvalid,
        s_axi_db_wvalid, s_axi_db_arvalid);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
