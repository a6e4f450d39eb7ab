  // REGISTER MAP
  typedef struct {
    reg_addr_t addr;
    string name;
  } regs_reg_entry_t;

  function automatic void regs_writable_registers(ref regs_reg_entry_t list[$]);
    list.delete();
    list.push_back('{CNMP_IRQ_ENABLE, "IRQ_ENABLE"});
    list.push_back('{CNMP_POLL_INTERVAL, "POLL_INTERVAL"});
    list.push_back('{CNMP_TIMEOUT, "TIMEOUT"});
    list.push_back('{CNMP_CHANNEL_MASK, "CHANNEL_MASK"});
    list.push_back('{CNMP_RANK_REG_CTRL, "RANK_REG_CTRL"});
    list.push_back('{CNMP_RANK_REG_ADDR, "RANK_REG_ADDR"});
    list.push_back('{CNMP_RANK_REG_WDATA, "RANK_REG_WDATA"});
    for (int e = 0; e < PATTERN_ENTRIES; e++)
      list.push_back('{CNMP_PATTERN(e), $sformatf("PATTERN[%0d]", e)});
    for (int n = 0; n < NUM_TABLES; n++) begin
      list.push_back('{CNMP_HTABLE_CFG(n), $sformatf("HTABLE_CFG[%0d]", n)});
      list.push_back('{CNMP_HTABLE_MAP(n), $sformatf("HTABLE_MAP[%0d]", n)});
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      list.push_back('{CNMP_TCFG(t), $sformatf("TCFG[%0d]", t)});
      list.push_back('{CNMP_MERGE_QUOTA(t), $sformatf("MERGE_QUOTA[%0d]", t)});
      list.push_back('{CNMP_RANK_QUOTA(t), $sformatf("RANK_QUOTA[%0d]", t)});
      list.push_back('{CNMP_MBX_CREDITS(t), $sformatf("MBX_CREDITS[%0d]", t)});
      list.push_back('{CNMP_PREFETCH(t), $sformatf("PREFETCH[%0d]", t)});
      list.push_back('{CNMP_AXI_RD_CAP(t), $sformatf("AXI_RD_CAP[%0d]", t)});
      list.push_back('{CNMP_SQ_BASE_LO(t), $sformatf("SQ_BASE_LO[%0d]", t)});
      list.push_back('{CNMP_SQ_BASE_HI(t), $sformatf("SQ_BASE_HI[%0d]", t)});
      list.push_back('{CNMP_SQ_LOG2(t), $sformatf("SQ_LOG2[%0d]", t)});
      list.push_back('{CNMP_CQ_BASE_LO(t), $sformatf("CQ_BASE_LO[%0d]", t)});
      list.push_back('{CNMP_CQ_BASE_HI(t), $sformatf("CQ_BASE_HI[%0d]", t)});
      list.push_back('{CNMP_CQ_LOG2(t), $sformatf("CQ_LOG2[%0d]", t)});
      list.push_back('{CNMP_CQ_HEAD(t), $sformatf("CQ_HEAD[%0d]", t)});
    end
  endfunction

  // Read-only registers and the write-1-to-clear ones, which read 0 until something is logged.
  function automatic void regs_status_registers(ref regs_reg_entry_t list[$]);
    list.delete();
    list.push_back('{CNMP_STATUS, "STATUS"});
    list.push_back('{CNMP_IRQ_STATUS, "IRQ_STATUS"});
    list.push_back('{CNMP_RANK_REG_RDATA, "RANK_REG_RDATA"});
    list.push_back('{CNMP_STALE_DROPS, "STALE_DROPS"});
    for (int t = 0; t < NUM_TENANTS; t++) begin
      list.push_back('{CNMP_TSTATUS(t), $sformatf("TSTATUS[%0d]", t)});
      list.push_back('{CNMP_SQ_HEAD(t), $sformatf("SQ_HEAD[%0d]", t)});
      list.push_back('{CNMP_SQ_TAIL(t), $sformatf("SQ_TAIL[%0d]", t)});
      list.push_back('{CNMP_CQ_TAIL(t), $sformatf("CQ_TAIL[%0d]", t)});
      list.push_back('{CNMP_ERR_COUNT(t), $sformatf("ERR_COUNT[%0d]", t)});
      list.push_back('{CNMP_ERR_LAST(t), $sformatf("ERR_LAST[%0d]", t)});
      list.push_back('{CNMP_ERR_CAUSES(t), $sformatf("ERR_CAUSES[%0d]", t)});
      list.push_back('{CNMP_ERR_DESC(t), $sformatf("ERR_DESC[%0d]", t)});
      list.push_back('{CNMP_ERR_INFO(t), $sformatf("ERR_INFO[%0d]", t)});
      list.push_back('{CNMP_BAGS_DONE(t), $sformatf("BAGS_DONE[%0d]", t)});
      list.push_back('{CNMP_BAGS_ABORTED(t), $sformatf("BAGS_ABORTED[%0d]", t)});
    end
  endfunction

  function automatic bit regs_host_mapped(reg_addr_t addr);
    int unsigned a = addr;
    int unsigned offset = a % 'h100;
    if (a % 4 != 0) return 0;
    if (a <= 'h002C) return 1;
    if (a >= 'h0400 && a < 'h0400 + 4 * PATTERN_ENTRIES) return 1;
    if (a >= 'h0800 && a < 'h0800 + 8 * NUM_TABLES) return 1;
    if (a >= 'h1000 && a < 'h2000)
      return offset <= 'h18 || (offset >= 'h20 && offset <= 'h30) || (offset >= 'h40 && offset <= 'h50) ||
          (offset >= 'h60 && offset <= 'h78);
    return 0;
  endfunction

  // Value a settled register must read: the model, with the idle bits of a quiet block. Link up
  // reads 1 while CHANNEL_MASK is 0 and is left out otherwise.
  function automatic reg_data_t regs_expected_register(reg_addr_t addr);
    if (addr == CNMP_STATUS) return CNMP_STATUS_IDLE | (model.channel_mask == 0 ? CNMP_STATUS_LINK_UP : '0);
    if (addr >= 16'h1000 && addr < 16'h2000 && addr % 16'h100 == TSTATUS_OFFSET) return CNMP_TSTATUS_IDLE;
    return model.apb_read(addr);
  endfunction

  function automatic reg_data_t regs_settled_bits(reg_addr_t addr);
    if (addr == CNMP_STATUS && model.channel_mask != 0) return ~CNMP_STATUS_LINK_UP;
    return '1;
  endfunction

  // HELPERS
  // The package against the software header, name by name.
  import "DPI-C" function longint cnmp_tb_header_value(
    input string name,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c,
    input int unsigned d
  );

  function automatic void regs_header_expect(string name, longint unsigned value, int unsigned a = 0,
                                        int unsigned b = 0, int unsigned c = 0, int unsigned d = 0);
    longint header = cnmp_tb_header_value(name, a, b, c, d);
    if (header < 0) tb_fail($sformatf("header has no %s", name));
    else if (longint'(value) != header)
      tb_fail($sformatf("%s(%0d, %0d, %0d, %0d): header %h, testbench package %h", name, a, b, c, d, header, value));
  endfunction

  function automatic void regs_check_header();
    int unsigned t = $urandom_range(NUM_TENANTS - 1, 1);
    int unsigned e = $urandom_range(PATTERN_ENTRIES - 1, 1);
    int unsigned n = $urandom_range(NUM_TABLES - 1, 1);
    regs_header_expect("CNMP_CTRL", CNMP_CTRL);
    regs_header_expect("CNMP_CTRL_ENABLE", CNMP_CTRL_ENABLE);
    regs_header_expect("CNMP_STATUS", CNMP_STATUS);
    regs_header_expect("CNMP_STATUS_IDLE", CNMP_STATUS_IDLE);
    regs_header_expect("CNMP_STATUS_LINK_UP", CNMP_STATUS_LINK_UP);
    regs_header_expect("CNMP_IRQ_STATUS", CNMP_IRQ_STATUS);
    regs_header_expect("CNMP_IRQ_ENABLE", CNMP_IRQ_ENABLE);
    regs_header_expect("CNMP_IRQ_CPL", CNMP_IRQ_CPL(t), t);
    regs_header_expect("CNMP_IRQ_ERR", CNMP_IRQ_ERR(t), t);
    regs_header_expect("CNMP_POLL_INTERVAL", CNMP_POLL_INTERVAL);
    regs_header_expect("CNMP_TIMEOUT", CNMP_TIMEOUT);
    regs_header_expect("CNMP_CHANNEL_MASK", CNMP_CHANNEL_MASK);
    regs_header_expect("CNMP_CHANNEL_MASK_VALUE", CNMP_CHANNEL_MASK_VALUE(12'hABC, 12'h123), 12'hABC, 12'h123);
    regs_header_expect("CNMP_RANK_REG_CTRL", CNMP_RANK_REG_CTRL);
    regs_header_expect("CNMP_RANK_REG_CTRL_DEST", CNMP_RANK_REG_CTRL_DEST(23), 23);
    regs_header_expect("CNMP_RANK_REG_CTRL_WRITE", CNMP_RANK_REG_CTRL_WRITE);
    regs_header_expect("CNMP_RANK_REG_CTRL_GO", CNMP_RANK_REG_CTRL_GO);
    regs_header_expect("CNMP_RANK_REG_CTRL_BUSY", CNMP_RANK_REG_CTRL_BUSY);
    regs_header_expect("CNMP_RANK_REG_ADDR", CNMP_RANK_REG_ADDR);
    regs_header_expect("CNMP_RANK_REG_WDATA", CNMP_RANK_REG_WDATA);
    regs_header_expect("CNMP_RANK_REG_RDATA", CNMP_RANK_REG_RDATA);
    regs_header_expect("CNMP_STALE_DROPS", CNMP_STALE_DROPS);
    regs_header_expect("CNMP_PATTERN", CNMP_PATTERN(e), e);
    regs_header_expect("CNMP_PATTERN_VALUE", CNMP_PATTERN_VALUE(11, 1, 200, 256), 11, 1, 200, 256);
    regs_header_expect("CNMP_HTABLE_CFG", CNMP_HTABLE_CFG(n), n);
    regs_header_expect("CNMP_HTABLE_MAP", CNMP_HTABLE_MAP(n), n);
    regs_header_expect("CNMP_HTABLE_CFG_VALUE", CNMP_HTABLE_CFG_VALUE(15, 4, 256), 15, 4, 256);
    regs_header_expect("CNMP_HTABLE_MAP_VALUE", CNMP_HTABLE_MAP_VALUE(255, 8), 255, 8);
    regs_header_expect("CNMP_TENANT", CNMP_TENANT(t), t);
    regs_header_expect("CNMP_TCFG", CNMP_TCFG(t), t);
    regs_header_expect("CNMP_TCFG_ENABLE", CNMP_TCFG_ENABLE);
    regs_header_expect("CNMP_TCFG_TEARDOWN", CNMP_TCFG_TEARDOWN);
    regs_header_expect("CNMP_TCFG_WEIGHT", CNMP_TCFG_WEIGHT(15), 15);
    regs_header_expect("CNMP_TSTATUS", CNMP_TSTATUS(t), t);
    regs_header_expect("CNMP_TSTATUS_TEARDOWN_DONE", CNMP_TSTATUS_TEARDOWN_DONE);
    regs_header_expect("CNMP_TSTATUS_IDLE", CNMP_TSTATUS_IDLE);
    regs_header_expect("CNMP_MERGE_QUOTA", CNMP_MERGE_QUOTA(t), t);
    regs_header_expect("CNMP_RANK_QUOTA", CNMP_RANK_QUOTA(t), t);
    regs_header_expect("CNMP_MBX_CREDITS", CNMP_MBX_CREDITS(t), t);
    regs_header_expect("CNMP_PREFETCH", CNMP_PREFETCH(t), t);
    regs_header_expect("CNMP_PREFETCH_VALUE", CNMP_PREFETCH_VALUE(511, 256), 511, 256);
    regs_header_expect("CNMP_AXI_RD_CAP", CNMP_AXI_RD_CAP(t), t);
    regs_header_expect("CNMP_SQ_BASE_LO", CNMP_SQ_BASE_LO(t), t);
    regs_header_expect("CNMP_SQ_BASE_HI", CNMP_SQ_BASE_HI(t), t);
    regs_header_expect("CNMP_SQ_LOG2", CNMP_SQ_LOG2(t), t);
    regs_header_expect("CNMP_SQ_HEAD", CNMP_SQ_HEAD(t), t);
    regs_header_expect("CNMP_SQ_TAIL", CNMP_SQ_TAIL(t), t);
    regs_header_expect("CNMP_CQ_BASE_LO", CNMP_CQ_BASE_LO(t), t);
    regs_header_expect("CNMP_CQ_BASE_HI", CNMP_CQ_BASE_HI(t), t);
    regs_header_expect("CNMP_CQ_LOG2", CNMP_CQ_LOG2(t), t);
    regs_header_expect("CNMP_CQ_HEAD", CNMP_CQ_HEAD(t), t);
    regs_header_expect("CNMP_CQ_TAIL", CNMP_CQ_TAIL(t), t);
    regs_header_expect("CNMP_ERR_COUNT", CNMP_ERR_COUNT(t), t);
    regs_header_expect("CNMP_ERR_LAST", CNMP_ERR_LAST(t), t);
    regs_header_expect("CNMP_ERR_CAUSES", CNMP_ERR_CAUSES(t), t);
    regs_header_expect("CNMP_ERR_DESC", CNMP_ERR_DESC(t), t);
    regs_header_expect("CNMP_ERR_INFO", CNMP_ERR_INFO(t), t);
    regs_header_expect("CNMP_ERR_LAST_CAUSE", CNMP_ERR_LAST_CAUSE(32'hA5C3_7E69), 32'hA5C3_7E69);
    regs_header_expect("CNMP_ERR_LAST_SLOT", CNMP_ERR_LAST_SLOT(32'hA5C3_7E69), 32'hA5C3_7E69);
    regs_header_expect("CNMP_ERR_LAST_BAG", CNMP_ERR_LAST_BAG(32'hA5C3_7E69), 32'hA5C3_7E69);
    regs_header_expect("CNMP_ERR_INFO_DEST", CNMP_ERR_INFO_DEST(32'h0000_07F7), 32'h0000_07F7);
    regs_header_expect("CNMP_ERR_INFO_DEST_VALID", CNMP_ERR_INFO_DEST_VALID);
    regs_header_expect("CNMP_ERR_INFO_DESC_VALID", CNMP_ERR_INFO_DESC_VALID);
    regs_header_expect("CNMP_ERR_INFO_BAG_VALID", CNMP_ERR_INFO_BAG_VALID);
    regs_header_expect("CNMP_BAGS_DONE", CNMP_BAGS_DONE(t), t);
    regs_header_expect("CNMP_BAGS_ABORTED", CNMP_BAGS_ABORTED(t), t);
    regs_header_expect("CNMP_DOORBELL", CNMP_DOORBELL(t), t);
    regs_header_expect("CNMP_RANK_ID", CNMP_RANK_ID);
    regs_header_expect("CNMP_RANK_TIMING0", CNMP_RANK_TIMING0);
    regs_header_expect("CNMP_RANK_TIMING1", CNMP_RANK_TIMING1);
    regs_header_expect("CNMP_RANK_TIMING2", CNMP_RANK_TIMING2);
    regs_header_expect("CNMP_RANK_ADDRMAP", CNMP_RANK_ADDRMAP);
    regs_header_expect("CNMP_RANK_TENANT_CFG", CNMP_RANK_TENANT_CFG(t), t);
    regs_header_expect("CNMP_RANK_TENANT_CFG_VALUE", CNMP_RANK_TENANT_CFG_VALUE(15, 32, 120, 8), 15, 32, 120, 8);
    regs_header_expect("CNMP_RANK_ERR_ECC_CORR", CNMP_RANK_ERR_ECC_CORR(t), t);
    regs_header_expect("CNMP_RANK_ERR_ECC_UNCORR", CNMP_RANK_ERR_ECC_UNCORR(t), t);
    regs_header_expect("CNMP_RANK_ERR_BOUNDS", CNMP_RANK_ERR_BOUNDS(t), t);
    regs_header_expect("CNMP_RANK_ERR_PROTOCOL", CNMP_RANK_ERR_PROTOCOL(t), t);
    regs_header_expect("CNMP_RANK_TABLE_CFG", CNMP_RANK_TABLE_CFG(n), n);
    regs_header_expect("CNMP_RANK_TABLE_BASE", CNMP_RANK_TABLE_BASE(n), n);
    regs_header_expect("CNMP_RANK_TABLE_ROWS", CNMP_RANK_TABLE_ROWS(n), n);
    regs_header_expect("CNMP_RANK_TABLE_CFG_VALUE", CNMP_RANK_TABLE_CFG_VALUE(15, 4, 256, 16), 15, 4, 256, 16);
  endfunction

  // Reads a register and compares the given bits with an expected value.
  task automatic regs_field_expect(reg_addr_t addr, reg_data_t fields, reg_data_t expected, string what);
    reg_data_t seen;
    reg_read(addr, seen);
    if ((seen & fields) !== (expected & fields))
      tb_fail($sformatf("%s (apb %h): expected %h, seen %h under mask %h", what, addr, expected & fields,
                        seen & fields, fields));
  endtask

  task automatic regs_release_reset();
    phase = "reset";
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
  endtask

  // Resets the host and every rank engine, and the model with them.
  task automatic regs_reset_all();
    phase = "second reset";
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    model.reset();
    foreach (model.ranks[d]) model.ranks[d].reset();
    regs_release_reset();
  endtask

  // Random over every bit, reserved ones too, which must read 0. Teardown and go stay clear, and
  // a weight is never 0.
  function automatic reg_data_t regs_random_field_value(regs_reg_entry_t entry);
    reg_data_t value = $urandom;
    if (entry.addr >= 16'h1000 && entry.addr % 16'h100 == TCFG_OFFSET)
      value = (value & ~CNMP_TCFG_WEIGHT(15) & ~CNMP_TCFG_TEARDOWN) | CNMP_TCFG_WEIGHT($urandom_range(15, 1));
    if (entry.addr == CNMP_RANK_REG_CTRL) value &= ~CNMP_RANK_REG_CTRL_GO;
    return value;
  endfunction

  // Indirect access to one rank register. Returns 0 if busy never cleared.
  task automatic regs_rank_access(int unsigned dest, bit write_access, reg_addr_t addr, reg_data_t data,
                             output reg_data_t rdata, output bit done);
    reg_data_t ctrl;
    longint unsigned start;
    done = 0;
    rdata = '0;
    reg_write(CNMP_RANK_REG_ADDR, 32'(addr));
    if (write_access) reg_write(CNMP_RANK_REG_WDATA, data);
    reg_write(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_DEST(dest) | (write_access ? CNMP_RANK_REG_CTRL_WRITE : '0) |
              CNMP_RANK_REG_CTRL_GO);
    start = cycle;
    do begin
      reg_read(CNMP_RANK_REG_CTRL, ctrl);
      if (ctrl & CNMP_RANK_REG_CTRL_GO) tb_fail($sformatf("RANK_REG_CTRL %h: go reads back set", ctrl));
      if ((ctrl & 32'h11F) !== (CNMP_RANK_REG_CTRL_DEST(dest) | (write_access ? CNMP_RANK_REG_CTRL_WRITE : '0)))
        tb_fail($sformatf("RANK_REG_CTRL %h: destination %0d write %0d not held", ctrl, dest, write_access));
      if (!(ctrl & CNMP_RANK_REG_CTRL_BUSY)) begin
        done = 1;
        break;
      end
    end while (cycle - start < 4000);
    if (!done) begin
      tb_fail($sformatf("rank %0d register %s %h: busy after %0d cycles", dest, write_access ? "write" : "read",
                        addr, cycle - start));
      return;
    end
    reg_read(CNMP_RANK_REG_RDATA, rdata);
    if (write_access && rdata !== model.rank_reg_rdata)
      tb_fail($sformatf("RANK_REG_RDATA %h after a write, expected %h kept from the last read", rdata,
                        model.rank_reg_rdata));
  endtask

  // A rank register read through the host, held to the model's value or counter range.
  task automatic regs_rank_expect(int unsigned dest, reg_addr_t addr, string what);
    reg_data_t seen;
    bit done;
    regs_rank_access(dest, 0, addr, '0, seen, done);
    if (!done) return;
    if (model.rank_populated(dest)) begin
      reg_data_t high = model.rank_reg_rdata;
      reg_data_t low = model.ranks[dest].reg_read_min(addr);
      if (seen > high || seen < low)
        tb_fail($sformatf("rank %0d %s (%h): expected %0d to %0d, seen %0d (%h)", dest, what, addr, low, high, seen,
                          seen));
    end else if (seen !== model.rank_reg_rdata) begin
      tb_fail($sformatf("rank %0d %s (%h): expected %h, seen %h", dest, what, addr, model.rank_reg_rdata, seen));
    end
  endtask

  task automatic regs_rank_write(int unsigned dest, reg_addr_t addr, reg_data_t data);
    reg_data_t unused;
    bit done;
    regs_rank_access(dest, 1, addr, data, unused, done);
  endtask

  // Every expected completion of the tenant posted and checked, then the model's counters moved.
  task automatic regs_settle_tenant(int unsigned tenant, int unsigned limit);
    finish_tenant(tenant, limit);
    model.settle(tenant);
  endtask

  // Error log, counters and interrupt bits of every tenant against the model.
  task automatic regs_check_logs(string when);
    reg_data_t stale;
    phase = $sformatf("error logs %s", when);
    regs_field_expect(CNMP_IRQ_STATUS, '1, model.irq_status, $sformatf("IRQ_STATUS %s", when));
    reg_read(CNMP_STALE_DROPS, stale);
    if (stale < model.stale_drops || stale > model.stale_drops + model.stale_max)
      tb_fail($sformatf("STALE_DROPS %0d %s, expected %0d to %0d", stale, when, model.stale_drops,
                        model.stale_drops + model.stale_max));
    for (int t = 0; t < NUM_TENANTS; t++) begin
      regs_field_expect(CNMP_ERR_COUNT(t), '1, model.apb_read(CNMP_ERR_COUNT(t)), $sformatf("tenant %0d ERR_COUNT %s", t,
                                                                                    when));
      regs_field_expect(CNMP_ERR_CAUSES(t), '1, model.apb_read(CNMP_ERR_CAUSES(t)),
                   $sformatf("tenant %0d ERR_CAUSES %s", t, when));
      regs_field_expect(CNMP_BAGS_DONE(t), '1, model.apb_read(CNMP_BAGS_DONE(t)), $sformatf("tenant %0d BAGS_DONE %s", t,
                                                                                    when));
      regs_field_expect(CNMP_BAGS_ABORTED(t), '1, model.apb_read(CNMP_BAGS_ABORTED(t)),
                   $sformatf("tenant %0d BAGS_ABORTED %s", t, when));
    end
  endtask

  // The interrupt line follows IRQ_STATUS and IRQ_ENABLE after a short delay.
  task automatic regs_irq_expect(string when);
    bit want = (model.irq_status & model.irq_enable) != 0;
    repeat (4) @(posedge clk);
    if (irq !== want)
      tb_fail($sformatf("irq %0d with IRQ_STATUS %h and IRQ_ENABLE %h, %s", irq, model.irq_status, model.irq_enable,
                        when));
  endtask

  localparam reg_addr_t REGS_RANK_HOLES[11] = '{16'h0014, 16'h00FC, 16'h0140, 16'h01FC, 16'h0300, 16'h0FFC, 16'h100C,
                                            16'h13FC, 16'h1400, 16'h8000, 16'hFFFC};
  localparam int unsigned REGS_ABSENT_DESTS[4] = '{2, 3, 24, 31};

  // TESTS
  // Reset values from random initial state, every writable field, read-only and unmapped
  // addresses, byte strobes, write-1-to-clear bits and a second reset.
  task automatic test_sys_reg_map();
    regs_reg_entry_t writable[$];
    regs_reg_entry_t status[$];
    reg_addr_t unmapped[$];
    int unsigned dests[$] = '{0};
    int unsigned lengths[$] = '{2, 3};
    logic [31:0] indices[$] = '{1, 2, 3, 4, 5};
    reg_data_t seen;
    watchdog_cycles = 200000;
    regs_writable_registers(writable);
    regs_status_registers(status);
    regs_release_reset();

    phase = "header";
    regs_check_header();

    phase = "reset values";
    foreach (writable[i]) regs_field_expect(writable[i].addr, '1, model.apb_read(writable[i].addr),
                                       {writable[i].name, " reset value"});
    regs_field_expect(CNMP_CTRL, '1, model.apb_read(CNMP_CTRL), "CTRL reset value");
    foreach (status[i])
      regs_field_expect(status[i].addr, regs_settled_bits(status[i].addr),
                   regs_expected_register(status[i].addr), {status[i].name, " reset value"});
    if (irq !== 1'b0) tb_fail("irq set out of reset");
    reg_write(CNMP_CTRL, CNMP_CTRL_ENABLE);
    regs_field_expect(CNMP_CTRL, '1, CNMP_CTRL_ENABLE, "CTRL read back");
    reg_write(CNMP_CTRL, 32'h0);
    regs_field_expect(CNMP_CTRL, '1, 32'h0, "CTRL read back");

    // Every field written, then every register read, twice over
    for (int pass = 0; pass < 2; pass++) begin
      phase = $sformatf("write and read back, pass %0d", pass);
      foreach (writable[i]) reg_write(writable[i].addr, regs_random_field_value(writable[i]));
      foreach (writable[i]) regs_field_expect(writable[i].addr, '1, model.apb_read(writable[i].addr),
                                         {writable[i].name, " read back"});
    end

    // Byte strobes merge into the old value
    phase = "byte strobes";
    foreach (writable[i]) begin
      logic [3:0] strobe = 4'($urandom);
      reg_data_t data = regs_random_field_value(writable[i]);
      reg_data_t old_value = model.apb_read(writable[i].addr);
      reg_data_t merged;
      if (writable[i].addr >= CNMP_PATTERN(0) && writable[i].addr < CNMP_TCFG(0) && i % 8 != 0) continue;
      for (int k = 0; k < 4; k++) merged[8*k+:8] = strobe[k] ? data[8*k+:8] : old_value[8*k+:8];
      if (writable[i].addr >= 16'h1000 && writable[i].addr % 16'h100 == TCFG_OFFSET && merged[7:4] == 0) continue;
      u_apb.write_strobed(writable[i].addr, data, strobe);
      if (u_apb.last_error) tb_fail($sformatf("apb write %h: pslverr", writable[i].addr));
      model.apb_write(writable[i].addr, merged);
      regs_field_expect(writable[i].addr, '1, model.apb_read(writable[i].addr),
                   $sformatf("%s after a write with strobes %b", writable[i].name, strobe));
    end

    // Read-only registers ignore writes, and writes of 1 to a clear bit change nothing
    phase = "read-only registers";
    foreach (status[i]) reg_write(status[i].addr, $urandom);
    foreach (status[i])
      regs_field_expect(status[i].addr, regs_settled_bits(status[i].addr),
                   regs_expected_register(status[i].addr), {status[i].name, " after a write"});

    // Unmapped words read 0 without an error and ignore writes
    phase = "unmapped addresses";
    for (int a = 0; a < 'h2000; a += 4) if (!regs_host_mapped(16'(a))) unmapped.push_back(16'(a));
    for (int k = 0; k < 64; k++) unmapped.push_back(16'(4 * $urandom_range(16'h3FFF, 16'h0800)));
    unmapped.push_back(16'h8000 | CNMP_IRQ_ENABLE);
    unmapped.push_back(16'h2000 | CNMP_TIMEOUT);
    unmapped.push_back(16'hFFFC);
    foreach (unmapped[i]) begin
      reg_write(unmapped[i], $urandom);
      reg_read(unmapped[i], seen);
      if (seen !== 32'h0) tb_fail($sformatf("unmapped apb %h reads %h", unmapped[i], seen));
    end
    foreach (writable[i]) regs_field_expect(writable[i].addr, '1, model.apb_read(writable[i].addr),
                                       {writable[i].name, " after writes to unmapped addresses"});
    foreach (status[i])
      regs_field_expect(status[i].addr, regs_settled_bits(status[i].addr),
                   regs_expected_register(status[i].addr), {status[i].name, " after writes to unmapped addresses"});
    if (u_apb.errors != 0) tb_fail($sformatf("%0d transfers answered with pslverr", u_apb.errors));

    // Write-1-to-clear bits, set by two completions and one error
    regs_reset_all();
    u_apb.random_pprot = 1;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0);
    setup_tenant(1);
    add_table(3, 0, FMT_FP32, 16, dests, 16);
    add_table(4, 1, FMT_FP32, 16, dests, 16);
    queue_desc(0, build_desc(OP_SUM, FMT_FP32, 0, 3, 16, 16'h3A00, lengths, indices));
    indices[4] = 40;
    queue_desc(1, build_desc(OP_SUM, FMT_FP32, 0, 4, 16, 16'h3A01, lengths, indices));
    ring(0);
    ring(1);
    regs_settle_tenant(0, 50000);
    regs_settle_tenant(1, 50000);
    expect_idle(4000);
    phase = "write-1-to-clear bits";
    regs_check_logs("after the completions");
    reg_write(CNMP_IRQ_STATUS, CNMP_IRQ_CPL(1) | CNMP_IRQ_ERR(0));
    regs_field_expect(CNMP_IRQ_STATUS, '1, model.irq_status, "IRQ_STATUS after clearing the tenant 1 completion bit");
    reg_write(CNMP_ERR_CAUSES(1), 32'h0000_FFFF & ~(32'h1 << CAUSE_BOUNDS));
    regs_field_expect(CNMP_ERR_CAUSES(1), '1, model.apb_read(CNMP_ERR_CAUSES(1)), "ERR_CAUSES after clearing other bits");
    reg_write(CNMP_ERR_CAUSES(1), 32'h1 << CAUSE_BOUNDS);
    regs_field_expect(CNMP_ERR_CAUSES(1), '1, 32'h0, "ERR_CAUSES after clearing the bounds bit");
    regs_field_expect(CNMP_ERR_COUNT(1), '1, model.apb_read(CNMP_ERR_COUNT(1)), "ERR_COUNT after ERR_CAUSES is cleared");
    reg_write(CNMP_IRQ_STATUS, '1);
    regs_field_expect(CNMP_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after clearing every bit");

    // A second reset restores every written register
    regs_reset_all();
    u_apb.random_pprot = 0;
    phase = "values after the second reset";
    foreach (writable[i]) regs_field_expect(writable[i].addr, '1, model.apb_read(writable[i].addr),
                                       {writable[i].name, " after the second reset"});
    foreach (status[i])
      regs_field_expect(status[i].addr, regs_settled_bits(status[i].addr),
                   regs_expected_register(status[i].addr), {status[i].name, " after the second reset"});
    tb_measure_int("sys_reg_map_apb_transfers", u_apb.transfers);
    tb_measure_int("sys_reg_map_apb_wait_states", u_apb.wait_states);
  endtask

  // Every rank register of both ranks through RANK_REG_*, with tenant 0 running on table 3.
  task automatic test_sys_reg_rank_indirect();
    int unsigned dests[$] = '{0, 1};
    reg_data_t seen;
    bit registers_done;
    int unsigned descriptors = 0;
    watchdog_cycles = 900000;
    stall_cycles = 40000;
    bring_up(12'h001, SECOND_RANK);
    setup_tenant(0);
    add_table(3, 0, FMT_BF16, 64, dests, 64);

    // Identity, timing and address map while no traffic is queued. Timing values stay at or
    // above the defaults, and the device models follow the new timing and column bits.
    phase = "rank identity and timing";
    foreach (populated[i]) begin
      int unsigned d = populated[i];
      dram_timing_t slow;
      regs_rank_write(d, CNMP_RANK_ID, $urandom);
      regs_rank_expect(d, CNMP_RANK_ID, "RANK_ID");
      regs_rank_write(d, CNMP_RANK_ID, d);
      regs_rank_expect(d, CNMP_RANK_ID, "RANK_ID");
      slow = DEFAULT_TIMING;
      slow.t_rcd += 8'($urandom_range(4, 0));
      slow.t_rp += 8'($urandom_range(4, 0));
      slow.t_ras += 8'($urandom_range(4, 0));
      slow.t_rc = slow.t_ras + slow.t_rp + 8'($urandom_range(2, 0));
      slow.t_ccd_s += 8'($urandom_range(2, 0));
      slow.t_ccd_l += 8'($urandom_range(2, 0));
      slow.t_rrd_s += 8'($urandom_range(2, 0));
      slow.t_rrd_l += 8'($urandom_range(2, 0));
      slow.t_faw += 8'($urandom_range(6, 0));
      regs_rank_write(d, CNMP_RANK_TIMING0, {slow.t_rc, slow.t_ras, slow.t_rp, slow.t_rcd});
      regs_rank_write(d, CNMP_RANK_TIMING1, {slow.t_rrd_l, slow.t_rrd_s, slow.t_ccd_l, slow.t_ccd_s});
      regs_rank_write(d, CNMP_RANK_TIMING2, 32'(slow.t_faw));
      regs_rank_write(d, CNMP_RANK_ADDRMAP, 32'($urandom_range(5, 1)));
      regs_rank_expect(d, CNMP_RANK_TIMING0, "TIMING0");
      regs_rank_expect(d, CNMP_RANK_TIMING1, "TIMING1");
      regs_rank_expect(d, CNMP_RANK_TIMING2, "TIMING2");
      regs_rank_expect(d, CNMP_RANK_ADDRMAP, "ADDRMAP");
    end

    // Tenant 0 runs while the registers of the other tenants and tables are exercised
    fork
      begin
        while (!registers_done && descriptors < 48) begin
          int unsigned lengths[$];
          logic [31:0] indices[$];
          random_bags(16, 12, 128, lengths, indices);
          queue_desc(0, build_desc(op_e'(descriptors % 3), FMT_BF16, descriptors % 2, 3, 64, 16'(16'h3B00 + descriptors),
                                   lengths, indices));
          ring(0);
          descriptors++;
          repeat (3000) @(posedge clk);
        end
        if (!registers_done) tb_fail("register accesses outlasted 48 descriptors of traffic");
        regs_settle_tenant(0, 600000);
      end
      begin
        foreach (populated[i]) begin
          int unsigned d = populated[i];
          phase = $sformatf("rank %0d tenant configuration", d);
          for (int t = 0; t < NUM_TENANTS; t++) begin
            if (t != 0)
              regs_rank_write(d, CNMP_RANK_TENANT_CFG(t), CNMP_RANK_TENANT_CFG_VALUE($urandom_range(15, 1), $urandom_range(
                         32, 0), 8 * t, $urandom_range(8, 0)));
            regs_rank_expect(d, CNMP_RANK_TENANT_CFG(t), $sformatf("TENANT_CFG[%0d]", t));
          end

          phase = $sformatf("rank %0d table descriptors", d);
          for (int n = 0; n < NUM_TABLES; n++) begin
            if (n != 3) begin
              regs_rank_write(d, CNMP_RANK_TABLE_CFG(n), CNMP_RANK_TABLE_CFG_VALUE($urandom_range(15, 0), $urandom_range(4, 0),
                         16 * $urandom_range(16, 1), $urandom_range(16, 1)) & ~32'($urandom_range(1, 0)));
              regs_rank_write(d, CNMP_RANK_TABLE_BASE(n), $urandom & 32'h07FF_FFFF);
              regs_rank_write(d, CNMP_RANK_TABLE_ROWS(n), $urandom);
            end
            regs_rank_expect(d, CNMP_RANK_TABLE_CFG(n), $sformatf("TABLE_CFG[%0d]", n));
            regs_rank_expect(d, CNMP_RANK_TABLE_BASE(n), $sformatf("TABLE_BASE[%0d]", n));
            regs_rank_expect(d, CNMP_RANK_TABLE_ROWS(n), $sformatf("TABLE_ROWS[%0d]", n));
          end

          phase = $sformatf("rank %0d counters and unmapped registers", d);
          for (int t = 0; t < NUM_TENANTS; t++) begin
            reg_addr_t counters[4] = '{CNMP_RANK_ERR_ECC_CORR(t), CNMP_RANK_ERR_ECC_UNCORR(t), CNMP_RANK_ERR_BOUNDS(t),
                                       CNMP_RANK_ERR_PROTOCOL(t)};
            foreach (counters[k]) begin
              regs_rank_write(d, counters[k], $urandom);
              regs_rank_expect(d, counters[k], $sformatf("counter %h of tenant %0d", counters[k], t));
            end
          end
          foreach (REGS_RANK_HOLES[k]) begin
            regs_rank_write(d, REGS_RANK_HOLES[k], $urandom);
            regs_rank_expect(d, REGS_RANK_HOLES[k], "unmapped rank register");
          end
        end

        // Writes of RANK_REG_* while busy are ignored, so the read in flight completes with its own
        // address and the dropped write go reaches no rank
        phase = "go while busy";
        reg_write(CNMP_RANK_REG_ADDR, 32'(CNMP_RANK_TENANT_CFG(5)));
        reg_write(CNMP_RANK_REG_WDATA, CNMP_RANK_TENANT_CFG_VALUE(3, 1, 40, 2));
        reg_write(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_DEST(1) | CNMP_RANK_REG_CTRL_GO);
        u_apb.write(CNMP_RANK_REG_ADDR, 32'(CNMP_RANK_TENANT_CFG(6)));
        u_apb.write(CNMP_RANK_REG_WDATA, CNMP_RANK_TENANT_CFG_VALUE(4, 1, 48, 3));
        u_apb.write(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_DEST(0) | CNMP_RANK_REG_CTRL_WRITE | CNMP_RANK_REG_CTRL_GO);
        reg_read(CNMP_RANK_REG_CTRL, seen);
        if (!(seen & CNMP_RANK_REG_CTRL_BUSY))
          tb_fail($sformatf("RANK_REG_CTRL %h: the read finished before the writes meant for its busy time", seen));
        reg_poll(CNMP_RANK_REG_CTRL, CNMP_RANK_REG_CTRL_BUSY, 32'h0, 4000, "busy after a go while busy");
        regs_field_expect(CNMP_RANK_REG_RDATA, '1, model.rank_reg_rdata, "RANK_REG_RDATA of the read that was busy");
        regs_field_expect(CNMP_RANK_REG_CTRL, '1, model.apb_read(CNMP_RANK_REG_CTRL), "RANK_REG_CTRL kept while busy");
        regs_field_expect(CNMP_RANK_REG_ADDR, '1, model.apb_read(CNMP_RANK_REG_ADDR), "RANK_REG_ADDR kept while busy");
        regs_field_expect(CNMP_RANK_REG_WDATA, '1, model.apb_read(CNMP_RANK_REG_WDATA), "RANK_REG_WDATA kept while busy");
        regs_rank_expect(0, CNMP_RANK_TENANT_CFG(6), "TENANT_CFG[6] after a write go while busy");
        regs_rank_expect(1, CNMP_RANK_TENANT_CFG(5), "TENANT_CFG[5] after a write go while busy");

        // Destinations without a rank finish and read 0
        phase = "destinations without a rank";
        foreach (REGS_ABSENT_DESTS[k]) begin
          regs_rank_write(REGS_ABSENT_DESTS[k], CNMP_RANK_TIMING0, $urandom);
          regs_rank_expect(REGS_ABSENT_DESTS[k], CNMP_RANK_TIMING0, $sformatf("TIMING0 of absent rank %0d", REGS_ABSENT_DESTS[k]));
        end
        foreach (populated[i]) regs_rank_expect(populated[i], CNMP_RANK_TIMING0, "TIMING0 after writes to absent ranks");
        registers_done = 1;
      end
    join
    tb_measure_int("sys_reg_rank_indirect_descriptors", descriptors);
    expect_idle(4000);
    foreach (populated[i]) regs_rank_expect(populated[i], CNMP_RANK_ERR_PROTOCOL(0), "ERR_PROTOCOL of tenant 0");
  endtask

  // The last record of a tenant's log. A bag of -1 is not checked, and neither is its number for
  // a destination of -2. A destination of -1 and a descriptor of -1 must be absent.
  task automatic regs_error_phase(int unsigned tenant, cause_e cause, bit bag_valid, int bag, int dest,
                                  int desc_index, string what);
    reg_data_t last;
    reg_data_t info;
    reg_data_t desc_seen;
    reg_data_t info_want;
    reg_data_t info_bits;
    regs_settle_tenant(tenant, 300000);
    expect_idle(20000);
    regs_check_logs(what);
    phase = $sformatf("last error record after %s", what);
    reg_read(CNMP_ERR_LAST(tenant), last);
    reg_read(CNMP_ERR_INFO(tenant), info);
    reg_read(CNMP_ERR_DESC(tenant), desc_seen);
    // An AXI read error logs the descriptor and the bag it stopped, in either order
    if (cause == CAUSE_AXI_RD && (info & CNMP_ERR_INFO_BAG_VALID)) begin
      bag_valid = 1;
      bag = 0;
    end
    if (CNMP_ERR_LAST_CAUSE(last) !== cause)
      tb_fail($sformatf("tenant %0d ERR_LAST %h after %s: cause %0d, expected %0d", tenant, last, what,
                        CNMP_ERR_LAST_CAUSE(last), cause));
    if (!bag_valid && last !== 32'(cause))
      tb_fail($sformatf("tenant %0d ERR_LAST %h after %s: slot and bag set for an error without a bag", tenant, last,
                        what));
    if (bag_valid && bag >= 0 && CNMP_ERR_LAST_BAG(last) !== 32'(bag))
      tb_fail($sformatf("tenant %0d ERR_LAST %h after %s: bag %0d, expected %0d", tenant, last, what,
                        CNMP_ERR_LAST_BAG(last), bag));
    info_want = (bag_valid ? CNMP_ERR_INFO_BAG_VALID : '0) | (desc_index >= 0 ? CNMP_ERR_INFO_DESC_VALID : '0) |
        (dest != -1 ? CNMP_ERR_INFO_DEST_VALID : '0) | (dest >= 0 ? 32'(dest) : '0);
    info_bits = dest == -2 ? ~32'h1F : '1;
    if ((info & info_bits) !== info_want)
      tb_fail($sformatf("tenant %0d ERR_INFO %h after %s, expected %h under mask %h", tenant, info, what, info_want,
                        info_bits));
    if (desc_seen !== (desc_index >= 0 ? 32'(desc_index) : 32'h0))
      tb_fail($sformatf("tenant %0d ERR_DESC %0d after %s, expected %0d", tenant, desc_seen, what, desc_index));
    regs_irq_expect(what);
  endtask

  // A clean descriptor ahead of the one under test, so the error names ring position 1. Its
  // indices are multiples of 4, which keeps it on rank 0 and off every row given an error.
  task automatic regs_clean_desc(int unsigned tenant, int unsigned table_id);
    int unsigned lengths[$];
    logic [31:0] indices[$];
    random_bags(2, 3, 64, lengths, indices);
    foreach (indices[i]) indices[i] = indices[i] & ~32'h3;
    queue_desc(tenant, build_desc(OP_SUM, FMT_FP32, 0, table_id, 16, 16'(16'h3CF0 + tenant), lengths, indices));
  endtask

  task automatic test_sys_reg_error_log();
    int unsigned dests[$] = '{0, 1};
    int unsigned lengths[$];
    logic [31:0] indices[$];
    cnmp_desc_expect e;
    desc_t desc;
    reg_data_t seen;
    int unsigned first;
    watchdog_cycles = 900000;
    stall_cycles = 60000;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 1; t <= 11; t++) begin
      setup_tenant(t, 1, 2, 8, 16, 32);
      add_table(t, t, FMT_FP32, 16, dests, 64);
    end
    reg_write(CNMP_IRQ_ENABLE, CNMP_IRQ_ERR(1));
    regs_irq_expect("before any traffic");

    // Bounds at the rank, bag 3
    phase = "bounds at the rank";
    random_bags(6, 5, 128, lengths, indices);
    indices[lengths[0] + lengths[1] + lengths[2]] = 129;
    regs_clean_desc(1, 1);
    queue_desc(1, build_desc(OP_SUM, FMT_FP32, 0, 1, 16, 16'h3C01, lengths, indices));
    ring(1);
    regs_error_phase(1, CAUSE_BOUNDS, 1, 3, 1, 1, "a bounds error at the rank");
    reg_write(CNMP_IRQ_STATUS, CNMP_IRQ_ERR(1));
    regs_irq_expect("after the error bit is cleared");
    reg_write(CNMP_IRQ_ENABLE, CNMP_IRQ_ERR(1) | CNMP_IRQ_CPL(1));
    regs_irq_expect("with the completion bit enabled");
    reg_write(CNMP_IRQ_STATUS, CNMP_IRQ_CPL(1));
    regs_irq_expect("after the completion bit is cleared");
    reg_write(CNMP_ERR_CAUSES(1), 32'h1 << CAUSE_BOUNDS);
    regs_field_expect(CNMP_ERR_CAUSES(1), '1, 32'h0, "ERR_CAUSES after write 1 to clear");
    reg_write(CNMP_IRQ_ENABLE, 32'h0);

    // Bounds at the host: odd indices meet an invalid pattern entry, bag 2
    phase = "bounds at the host";
    reg_write(CNMP_PATTERN(model.htables[2].pattern_base + 1), 32'h0);
    random_bags(5, 5, 64, lengths, indices);
    foreach (indices[i]) indices[i] = indices[i] & ~32'h1;
    indices[lengths[0] + lengths[1]] = 7;
    regs_clean_desc(2, 2);
    queue_desc(2, build_desc(OP_SUM, FMT_FP32, 0, 2, 16, 16'h3C02, lengths, indices));
    ring(2);
    regs_error_phase(2, CAUSE_BOUNDS, 1, 2, -1, 1, "a bounds error at the host");

    // Owner: rank 1 holds table 3 for another tenant, bag 4 has the only odd index
    phase = "owner at the rank";
    rank_reg_write(1, CNMP_RANK_TABLE_CFG(3), CNMP_RANK_TABLE_CFG_VALUE(4, FMT_FP32, 16, 1));
    random_bags(6, 5, 128, lengths, indices);
    foreach (indices[i]) indices[i] = indices[i] & ~32'h1;
    indices[lengths[0] + lengths[1] + lengths[2] + lengths[3]] = 9;
    regs_clean_desc(3, 3);
    queue_desc(3, build_desc(OP_WSUM, FMT_FP32, 0, 3, 16, 16'h3C03, lengths, indices));
    ring(3);
    regs_error_phase(3, CAUSE_OWNER, 1, 4, 1, 1, "an owner error at the rank");

    // Uncorrectable ECC in the row of index 10 (rank 0, local row 5), the last row of
    // deterministic bag 1 and used by no other bag
    phase = "uncorrectable ECC";
    begin
      int unsigned addr = model.ranks[0].burst_address(4, 5, 0);
      dram_store(0).flip(addr, 3, 40'h0_0000_0011);
      model.ranks[0].set_burst_ecc(addr, 0, 1);
    end
    random_bags(4, 5, 128, lengths, indices);
    foreach (indices[i]) if (indices[i] == 10) indices[i] = 12;
    indices[lengths[0] + lengths[1] - 1] = 10;
    regs_clean_desc(4, 4);
    queue_desc(4, build_desc(OP_SUM, FMT_FP32, 1, 4, 16, 16'h3C04, lengths, indices));
    ring(4);
    regs_error_phase(4, CAUSE_ECC, 1, 1, 0, 1, "an uncorrectable ECC error");

    // Timeout: both windows of channel 0 stay closed for longer than TIMEOUT, so every bag with a
    // row times out. The empty bag completes.
    phase = "timeout";
    reg_write(CNMP_TIMEOUT, 3000);
    g_chan[0].u_ctl.hold_closed[0] = 1;
    g_chan[0].u_ctl.hold_closed[1] = 1;
    repeat (200) @(posedge clk);
    lengths = '{3, 0, 2};
    indices = '{1, 2, 3, 4, 5};
    first = model.expected[5].size();
    queue_desc(5, build_desc(OP_SUM, FMT_FP32, 0, 5, 16, 16'h3C05, lengths, indices));
    ring(5);
    e = model.expected[5][first];
    model.note_bag_abort(e, 0, CAUSE_TIMEOUT);
    model.note_bag_abort(e, 2, CAUSE_TIMEOUT);
    repeat (12000) @(posedge clk);
    g_chan[0].u_ctl.hold_closed[0] = 0;
    g_chan[0].u_ctl.hold_closed[1] = 0;
    reg_write(CNMP_TIMEOUT, 0);
    regs_error_phase(5, CAUSE_TIMEOUT, 1, -1, -2, 0, "timeouts");

    // AXI read error on the first line of offsets, so no bag can be formed
    phase = "AXI read error";
    random_bags(4, 5, 128, lengths, indices);
    desc = build_desc(OP_SUM, FMT_FP32, 0, 6, 16, 16'h3C06, lengths, indices);
    u_mem.inject_error(desc.off_ptr);
    regs_clean_desc(6, 6);
    first = model.expected[6].size() + 1;
    queue_desc(6, desc);
    ring(6);
    e = model.expected[6][first];
    model.note_axi_read_error(e);
    foreach (e.bags[b]) model.note_bag_abort(e, b, CAUSE_AXI_RD);
    regs_error_phase(6, CAUSE_AXI_RD, 0, -1, -1, 1, "an AXI read error");
    u_mem.clear_errors();

    // AXI write error on the vector of bag 2
    phase = "AXI write error";
    random_bags(4, 5, 128, lengths, indices);
    desc = build_desc(OP_SUM, FMT_FP32, 0, 7, 16, 16'h3C07, lengths, indices);
    u_mem.inject_error(desc.out_ptr + 64 * 2);
    regs_clean_desc(7, 7);
    first = model.expected[7].size() + 1;
    queue_desc(7, desc);
    ring(7);
    model.note_bag_abort(model.expected[7][first], 2, CAUSE_AXI_WR);
    regs_error_phase(7, CAUSE_AXI_WR, 1, 2, -1, 1, "an AXI write error");
    u_mem.clear_errors();

    // Decreasing offsets at bag 2
    phase = "decreasing offsets";
    random_bags(5, 5, 128, lengths, indices, 2);
    desc = build_desc(OP_SUM, FMT_FP32, 0, 8, 16, 16'h3C08, lengths, indices);
    model.mem.write32(desc.off_ptr + 4 * 3, model.mem.read32(desc.off_ptr + 4 * 2) - 1);
    regs_clean_desc(8, 8);
    queue_desc(8, desc);
    ring(8);
    regs_error_phase(8, CAUSE_OFFSETS, 1, 2, -1, 1, "decreasing offsets");

    // Bag over 65,535 indices, the last of four
    phase = "bag over the length limit";
    random_bags(4, 5, 128, lengths, indices);
    desc = build_desc(OP_SUM, FMT_FP32, 0, 9, 16, 16'h3C09, lengths, indices);
    model.mem.write32(desc.off_ptr + 4 * 4, model.mem.read32(desc.off_ptr + 4 * 3) + BAG_LEN_MAX + 1);
    regs_clean_desc(9, 9);
    queue_desc(9, desc);
    ring(9);
    regs_error_phase(9, CAUSE_BAG_LEN, 1, 3, -1, 1, "a bag over the length limit");

    // Malformed descriptor: dim differs from the table
    phase = "malformed descriptor";
    random_bags(3, 5, 128, lengths, indices);
    regs_clean_desc(10, 10);
    queue_desc(10, build_desc(OP_SUM, FMT_FP32, 0, 10, 32, 16'h3C0A, lengths, indices));
    ring(10);
    regs_error_phase(10, CAUSE_DESC, 0, -1, -1, 1, "a malformed descriptor");

    // Teardown with every window closed, so no bag can finish first
    phase = "teardown";
    g_chan[0].u_ctl.hold_closed[0] = 1;
    g_chan[0].u_ctl.hold_closed[1] = 1;
    repeat (200) @(posedge clk);
    random_bags(6, 5, 128, lengths, indices);
    first = model.expected[11].size();
    queue_desc(11, build_desc(OP_SUM, FMT_FP32, 0, 11, 16, 16'h3C0B, lengths, indices));
    ring(11);
    e = model.expected[11][first];
    foreach (e.bags[b]) model.note_bag_abort(e, b, CAUSE_TEARDOWN);
    repeat (2000) @(posedge clk);
    reg_write(CNMP_TCFG(11), CNMP_TCFG_ENABLE | CNMP_TCFG_TEARDOWN | CNMP_TCFG_WEIGHT(1));
    reg_poll(CNMP_TSTATUS(11), CNMP_TSTATUS_TEARDOWN_DONE, CNMP_TSTATUS_TEARDOWN_DONE, 40000, "teardown done");
    g_chan[0].u_ctl.hold_closed[0] = 0;
    g_chan[0].u_ctl.hold_closed[1] = 0;
    regs_error_phase(11, CAUSE_TEARDOWN, 1, -1, -1, 0, "a teardown");

    // Every enable bit alone drives the line only for a set status bit
    phase = "interrupt enables";
    for (int k = 0; k < 32; k++) begin
      reg_write(CNMP_IRQ_ENABLE, 32'h1 << k);
      regs_irq_expect($sformatf("with only enable bit %0d", k));
    end
    reg_write(CNMP_IRQ_ENABLE, 32'h0);
    regs_irq_expect("with every enable bit clear");
  endtask

  // A mixed run of three tenants, then every host counter and rank counter against the model.
  task automatic test_sys_reg_counters();
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h3D00;
    int unsigned first[3];
    watchdog_cycles = 900000;
    bring_up(12'h001, SECOND_RANK);
    for (int t = 0; t < 3; t++) begin
      setup_tenant(t, t + 1, 4, 8, 32, 64);
      add_table(20 + t, t, FORMATS[t+1], 64, dests, 64);
    end

    // Corrected single-bit errors in rows of tenants 0 and 1, and one uncorrectable row in tenant 2
    for (int t = 0; t < 3; t++)
      foreach (dests[i])
        for (int row = 0; row < 8; row++) begin
          int unsigned addr = model.ranks[dests[i]].burst_address(20 + t, row, 0);
          bit uncorrectable = t == 2 && row == 7;
          dram_store(dests[i]).flip(addr, row % 16, uncorrectable ? 40'h0_0000_0101 : 40'h1 << (row % 39));
          model.ranks[dests[i]].set_burst_ecc(addr, uncorrectable ? 0 : 1, uncorrectable);
        end

    for (int t = 0; t < 3; t++) first[t] = model.expected[t].size();
    for (int k = 0; k < 3; k++)
      for (int t = 0; t < 3; t++) begin
        int unsigned lengths[$];
        logic [31:0] indices[$];
        random_bags(12, 10, 128, lengths, indices, 0);
        if (t == 1 && k == 1) indices[0] = 128 + 5;
        queue_desc(t, build_desc(op_e'((t + k) % 3), FORMATS[t+1], (t + k) % 2, 20 + t, 64, 16'(tag++), lengths,
                                 indices));
      end
    for (int t = 0; t < 3; t++) ring(t);
    for (int t = 0; t < 3; t++)
      for (int i = first[t]; i < model.expected[t].size(); i++) model.count_rank_rows(model.expected[t][i]);
    for (int t = 0; t < 3; t++) regs_settle_tenant(t, 600000);
    expect_idle(4000);

    // Host counters and error logs
    regs_check_logs("after the mixed run");
    for (int t = 0; t < NUM_TENANTS; t++) begin
      regs_field_expect(CNMP_SQ_HEAD(t), '1, model.apb_read(CNMP_SQ_HEAD(t)), $sformatf("tenant %0d SQ_HEAD", t));
      regs_field_expect(CNMP_SQ_TAIL(t), '1, model.apb_read(CNMP_SQ_TAIL(t)), $sformatf("tenant %0d SQ_TAIL", t));
      regs_field_expect(CNMP_CQ_TAIL(t), '1, model.apb_read(CNMP_CQ_TAIL(t)), $sformatf("tenant %0d CQ_TAIL", t));
    end

    // Rank counters of every tenant through the host
    phase = "rank counters";
    foreach (populated[i])
      for (int t = 0; t < NUM_TENANTS; t++) begin
        regs_rank_expect(populated[i], CNMP_RANK_ERR_ECC_CORR(t), $sformatf("ERR_ECC_CORR[%0d]", t));
        regs_rank_expect(populated[i], CNMP_RANK_ERR_ECC_UNCORR(t), $sformatf("ERR_ECC_UNCORR[%0d]", t));
        regs_rank_expect(populated[i], CNMP_RANK_ERR_BOUNDS(t), $sformatf("ERR_BOUNDS[%0d]", t));
        regs_rank_expect(populated[i], CNMP_RANK_ERR_PROTOCOL(t), $sformatf("ERR_PROTOCOL[%0d]", t));
      end

    // A completion ring of two entries holds tenant 3 back until software consumes entries,
    // while tenant 1 runs on
    phase = "completion ring of two entries";
    setup_tenant(3, 1, 4, 8, 32, 64);
    add_table(23, 3, FMT_FP16, 64, dests, 64);
    reg_write(CNMP_TCFG(3), CNMP_TCFG_WEIGHT(1));
    reg_write(CNMP_CQ_LOG2(3), 1);
    reg_write(CNMP_TCFG(3), CNMP_TCFG_ENABLE | CNMP_TCFG_WEIGHT(1));
    for (int k = 0; k < 6; k++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      random_bags(4, 6, 128, lengths, indices);
      queue_desc(3, build_desc(OP_SUM, FMT_FP16, 0, 23, 64, 16'(tag++), lengths, indices));
    end
    ring(3);
    for (int k = 0; k < 3; k++) begin
      int unsigned lengths[$];
      logic [31:0] indices[$];
      random_bags(6, 6, 128, lengths, indices);
      queue_desc(1, build_desc(OP_WSUM, FORMATS[2], 0, 21, 64, 16'(tag++), lengths, indices));
    end
    ring(1);
    regs_settle_tenant(1, 300000);
    for (int k = 0; k < 3; k++) begin
      reg_data_t tail;
      reg_poll(CNMP_CQ_TAIL(3), '1, 2 * k + 2, 100000, "tenant 3 CQ_TAIL up to the full ring");
      repeat (3000) @(posedge clk);
      reg_read(CNMP_CQ_TAIL(3), tail);
      if (tail !== 2 * k + 2)
        tb_fail($sformatf("tenant 3 CQ_TAIL %0d with CQ_HEAD %0d and a ring of 2", tail, 2 * k));
      for (int j = 0; j < 2; j++) begin
        cnmp_desc_expect ex = model.expected[3][2*k+j];
        string msg = model.check_completion(ex, cpl_t'(model.mem.read_line(ex.cpl_addr)));
        if (msg != "") tb_fail(msg);
        msg = model.check_outputs(ex, model.mem, FILL);
        if (msg != "") tb_fail(msg);
      end
      reg_write(CNMP_CQ_HEAD(3), 2 * k + 2);
    end
    model.settle(3);
    expect_idle(4000);
    regs_check_logs("after the ring of two");
    regs_field_expect(CNMP_CQ_TAIL(3), '1, 6, "tenant 3 CQ_TAIL after the ring of two");
    regs_field_expect(CNMP_CQ_HEAD(3), '1, 6, "tenant 3 CQ_HEAD after the ring of two");
  endtask

  // WRAP DOORBELL WRITES
  // A WRAP burst of n beats of 4 bytes wraps at 4n bytes, so from offset 4s beat n - s lands on
  // offset 0 and carries the tail. Every other beat carries other + k.
  task automatic regs_wrap_ring(int unsigned tenant, int unsigned beats, int unsigned start, logic [31:0] tail,
                                logic [31:0] other, bit count_beats);
    logic [31:0] data[$];
    for (int k = 0; k < beats; k++) data.push_back(k == beats - start ? tail : other + (count_beats ? k : 0));
    u_db.write_burst(CNMP_DOORBELL(tenant) + 16'(4 * start), 2'b10, data);
  endtask

  // Names the beat whose value reached SQ_TAIL.
  function automatic string regs_wrap_beat(logic [31:0] seen, logic [31:0] tail, logic [31:0] old_tail,
                                           logic [31:0] other, int unsigned beats);
    if (seen === old_tail) return "left unchanged";
    for (int k = 0; k < beats; k++) if (seen === other + k) return $sformatf("from beat %0d", k);
    return $sformatf("%h, from no beat", seen);
  endfunction

  // Every length and start offset of a WRAP burst to a doorbell page. Pages of tenants that are
  // never enabled show which beat set the tail, and tenant 0 then rings one descriptor per burst.
  task automatic test_sys_reg_db_wrap();
    int unsigned lengths[3] = '{4, 8, 16};
    int unsigned dests[$] = '{0, 1};
    int unsigned tag = 16'h3F00;
    int unsigned trials = 0;
    int unsigned wrong = 0;
    logic [31:0] page_tail[NUM_TENANTS];
    logic [31:0] seen;
    watchdog_cycles = 200000;
    bring_up(12'h001, SECOND_RANK);

    phase = "wrap bursts to idle pages";
    foreach (page_tail[t]) page_tail[t] = '0;
    foreach (lengths[i])
      for (int s = 1; s < lengths[i]; s++) begin
        int unsigned page = 1 + trials % (NUM_TENANTS - 1);
        logic [31:0] tail = 32'h0000_1000 | 32'(lengths[i] << 4) | 32'(s);
        logic [31:0] other = 32'h00C0_0000 | 32'(lengths[i] << 12) | 32'(s << 8);
        regs_wrap_ring(page, lengths[i], s, tail, other, 1);
        reg_read(CNMP_SQ_TAIL(page), seen);
        if (seen !== tail) begin
          wrong++;
          $display("ERROR wrap of %0d beats from offset %0d to page %0d: SQ_TAIL %s, expected beat %0d", lengths[i],
                   4 * s, page, regs_wrap_beat(seen, tail, page_tail[page], other, lengths[i]), lengths[i] - s);
        end
        page_tail[page] = seen;
        trials++;
      end
    for (int t = 1; t < NUM_TENANTS; t++) u_db.write(CNMP_DOORBELL(t), '0);
    tb_measure_int("sys_reg_db_wrap_bursts", trials);
    if (wrong != 0) tb_fail($sformatf("%0d of %0d WRAP bursts to idle pages set SQ_TAIL from the wrong beat", wrong,
                                      trials));

    // One descriptor per burst, every other beat holding the old tail
    phase = "wrap bursts that ring tenant 0";
    setup_tenant(0);
    add_table(6, 0, FMT_FP16, 32, dests, 32);
    wrong = 0;
    foreach (lengths[i])
      for (int s = 1; s < lengths[i]; s++) begin
        int unsigned bag[$] = '{3};
        logic [31:0] indices[$];
        logic [31:0] old_tail = sq_tail[0];
        for (int k = 0; k < 3; k++) indices.push_back($urandom_range(63, 0));
        queue_desc(0, build_desc(op_e'(s % 3), FMT_FP16, s % 2, 6, 32, 16'(tag++), bag, indices));
        if (traffic_start == 0) traffic_start = cycle;
        model.doorbell(0, sq_tail[0]);
        void'(model.fetch(0));
        regs_wrap_ring(0, lengths[i], s, sq_tail[0], old_tail, 0);
        reg_read(CNMP_SQ_TAIL(0), seen);
        if (seen !== sq_tail[0]) begin
          wrong++;
          $display("ERROR wrap of %0d beats from offset %0d rings tenant 0: SQ_TAIL %0d, expected %0d", lengths[i],
                   4 * s, seen, sq_tail[0]);
          u_db.write(CNMP_DOORBELL(0), sq_tail[0]);
        end
        reg_poll(CNMP_SQ_HEAD(0), '1, sq_tail[0], 4000, $sformatf("descriptor %0d fetched", sq_tail[0] - 1));
      end
    if (wrong != 0) tb_fail($sformatf("%0d WRAP bursts did not ring tenant 0", wrong));
    finish_tenant(0, 100000);
    expect_idle(4000);
  endtask

  // TEST PROCESSES
  `CNMP_SYS_TEST("sys_reg_map", test_sys_reg_map())
  `CNMP_SYS_TEST("sys_reg_rank_indirect", test_sys_reg_rank_indirect())
  `CNMP_SYS_TEST("sys_reg_error_log", test_sys_reg_error_log())
  `CNMP_SYS_TEST("sys_reg_counters", test_sys_reg_counters())
  `CNMP_SYS_TEST("sys_reg_db_wrap", test_sys_reg_db_wrap())
