// Host register testbench: register map, error log, interrupts, rank access and doorbells.
module tb_host_regs;

  import cnmp_pkg::*;
  import cnmp_host_regs_pkg::*;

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


  // LOG MODEL
  // The model follows the error log and interrupt rules of the interface specification. It
  // samples the unit pulses and APB writes at the clock edge the DUT does, and takes the
  // expected value of each read at its setup edge.
  typedef struct {
    int unsigned count;
    logic [15:0] causes;
    logic [3:0] cause;
    logic [7:0] slot;
    logic [15:0] bag;
    logic [31:0] desc_index;
    logic bag_valid;
    logic desc_valid;
    logic dest_valid;
    logic [4:0] dest;
    int unsigned bags_done;
    int unsigned bags_aborted;
  } log_model_t;

  bit model_on = 1'b0;
  log_model_t model_log[NUM_TENANTS];
  logic [31:0] model_desc[NUM_TENANTS][2];
  logic [31:0] model_irq_status;
  logic [31:0] model_irq_enable;
  int unsigned model_stale;
  bit model_irq_next;
  logic [31:0] model_read;
  int unsigned irq_checks = 0;

  function automatic void model_reset();
    foreach (model_log[t]) begin
      model_log[t] = '{default: 0};
      model_desc[t][0] = '0;
      model_desc[t][1] = '0;
    end
    model_irq_status = '0;
    model_irq_enable = '0;
    model_stale = 0;
    model_irq_next = 1'b0;
  endfunction

  function automatic logic [31:0] model_value(logic [15:0] addr);
    int unsigned t;
    log_model_t  m;
    if (addr == 16'h0008) return model_irq_status;
    if (addr == 16'h000C) return model_irq_enable;
    if (addr == 16'h002C) return model_stale;
    t = (addr - 16'h1000) / 16'h100;
    m = model_log[t];
    case (addr[7:0])
      8'h60:   return m.count;
      8'h64:   return {m.bag, m.slot, 4'd0, m.cause};
      8'h68:   return 32'(m.causes);
      8'h6C:   return m.desc_index;
      8'h70:   return m.bags_done;
      8'h74:   return m.bags_aborted;
      8'h78:   return {21'd0, m.bag_valid, m.desc_valid, m.dest_valid, 3'd0, m.dest};
      default: return 32'hX;
    endcase
  endfunction

  function automatic void model_record(int unsigned t, host_err_t err, bit from_merge);
    log_model_t m;
    m = model_log[t];
    m.cause = err.cause;
    m.bag_valid = err.bag_valid;
    m.slot = err.bag_valid ? err.merge_slot : '0;
    m.bag = err.bag_valid ? err.bag : '0;
    m.desc_valid = err.desc_valid;
    m.desc_index = !err.desc_valid ? '0 : from_merge ? model_desc[t][err.desc_slot] : err.desc_index;
    m.dest_valid = err.dest_valid;
    m.dest = err.dest_valid ? err.dest : '0;
    model_log[t] = m;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !model_on) begin
      model_reset();
    end else begin
      logic [31:0] mask;
      logic [31:0] ones;
      logic [31:0] set;
      logic [15:0] addr;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{s_apb_pstrb[b]}};
      ones = s_apb_pwdata & mask;
      addr = {s_apb_paddr[15:2], 2'b00};

      // Read value at the setup edge, and irq against the previous edge
      if (s_apb_psel && !s_apb_penable && !s_apb_pwrite) model_read = model_value(addr);
      if (irq !== model_irq_next) fail($sformatf("irq %b, expected %b", irq, model_irq_next));
      irq_checks++;
      model_irq_next = |(model_irq_status & model_irq_enable);

      // Software writes
      set = '0;
      if (s_apb_psel && s_apb_penable && s_apb_pwrite) begin
        if (addr == 16'h0008) model_irq_status &= ~ones;
        if (addr == 16'h000C) model_irq_enable = (s_apb_pwdata & mask) | (model_irq_enable & ~mask);
        if (addr >= 16'h1000 && addr < 16'h2000 && addr[7:0] == 8'h68) begin
          model_log[addr[11:8]].causes &= ~ones[15:0];
        end
      end

      // Unit events
      if (df_regs_err_valid) begin
        model_log[df_regs_err.tenant].count++;
        model_log[df_regs_err.tenant].causes[df_regs_err.cause] = 1'b1;
        set[16+df_regs_err.tenant] = 1'b1;
      end
      if (mg_regs_err_valid) begin
        model_log[mg_regs_err.tenant].count++;
        model_log[mg_regs_err.tenant].causes[mg_regs_err.cause] = 1'b1;
        set[16+mg_regs_err.tenant] = 1'b1;
      end
      if (df_regs_err_valid && !(mg_regs_err_valid && mg_regs_err.tenant == df_regs_err.tenant)) begin
        model_record(df_regs_err.tenant, df_regs_err, 1'b0);
      end
      if (mg_regs_err_valid) model_record(mg_regs_err.tenant, mg_regs_err, 1'b1);
      if (sp_regs_desc_valid)
        model_desc[sp_regs_desc_tenant][sp_regs_desc_slot] = sp_regs_desc_index;
      if (mg_regs_cpl_valid) set[mg_regs_cpl_tenant] = 1'b1;
      if (mg_regs_bag_done_valid) model_log[mg_regs_bag_tenant].bags_done++;
      if (mg_regs_bag_abort_valid) model_log[mg_regs_bag_tenant].bags_aborted++;
      if (mg_regs_unsent_valid) begin
        model_log[mg_regs_unsent_tenant].bags_aborted += mg_regs_unsent_bags;
        model_log[mg_regs_unsent_tenant].count += mg_regs_unsent_bags;
        model_log[mg_regs_unsent_tenant].causes[mg_regs_unsent_cause] = 1'b1;
        set[16+mg_regs_unsent_tenant] = 1'b1;
      end
      model_stale += mg_regs_stale_drop;
      model_irq_status |= set;
    end
  end

  task automatic expect_model(logic [15:0] addr, string what);
    logic [31:0] got;
    apb_read(addr, got);
    if (got !== model_read) begin
      fail($sformatf("%s at %h reads %h, model %h", what, addr, got, model_read));
    end
  endtask

  // PULSES FROM THE UNITS
  function automatic host_err_t random_err(int unsigned tenant);
    host_err_t err;
    err = '{
        tenant: TENANT_W'(tenant),
        cause: cause_e'($urandom_range(13, 1)),
        merge_slot: 8'($urandom),
        bag: 16'($urandom),
        bag_valid: 1'($urandom),
        desc_valid: 1'($urandom),
        desc_slot: 1'($urandom),
        desc_index: $urandom,
        dest_valid: 1'($urandom),
        dest: 5'($urandom)
    };
    return err;
  endfunction

  task automatic pulse_err(bit from_df, host_err_t err);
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

  task automatic pulse_desc(int unsigned tenant, bit slot, logic [31:0] index);
    sp_regs_desc_tenant <= TENANT_W'(tenant);
    sp_regs_desc_slot   <= slot;
    sp_regs_desc_index  <= index;
    sp_regs_desc_valid  <= 1'b1;
    @(posedge clk);
    sp_regs_desc_valid <= 1'b0;
  endtask

  // Random unit events for a number of cycles, mostly on three tenants so that they meet.
  bit events_run;

  function automatic int unsigned random_tenant();
    int unsigned pick;
    pick = $urandom_range(5);
    return pick == 0 ? 0 : pick == 1 ? 5 : pick == 2 ? 15 : pick == 3 ? 5 : $urandom_range(15);
  endfunction

  task automatic random_events(int unsigned cycles, int unsigned err_percent);
    for (int unsigned k = 0; k < cycles && events_run; k++) begin
      df_regs_err_valid <= $urandom_range(99) < err_percent;
      df_regs_err <= random_err(random_tenant());
      mg_regs_err_valid <= $urandom_range(99) < err_percent;
      mg_regs_err <= random_err(random_tenant());
      sp_regs_desc_valid <= $urandom_range(99) < 20;
      sp_regs_desc_tenant <= TENANT_W'(random_tenant());
      sp_regs_desc_slot <= 1'($urandom);
      sp_regs_desc_index <= $urandom;
      mg_regs_cpl_valid <= $urandom_range(99) < 15;
      mg_regs_cpl_tenant <= TENANT_W'(random_tenant());
      mg_regs_bag_done_valid <= $urandom_range(99) < 30;
      mg_regs_bag_abort_valid <= $urandom_range(99) < 10;
      mg_regs_bag_tenant <= TENANT_W'(random_tenant());
      mg_regs_unsent_valid <= $urandom_range(99) < 5;
      mg_regs_unsent_tenant <= TENANT_W'(random_tenant());
      mg_regs_unsent_bags <= $urandom_range(99) < 10 ? $urandom : 32'($urandom_range(40, 1));
      mg_regs_unsent_cause <= cause_e'($urandom_range(10, 5));
      mg_regs_stale_drop <= $urandom_range(99) < 10 ? 3'($urandom_range(4, 1)) : 3'd0;
      @(posedge clk);
    end
    events_run = 1'b0;
    df_regs_err_valid <= 1'b0;
    mg_regs_err_valid <= 1'b0;
    sp_regs_desc_valid <= 1'b0;
    mg_regs_cpl_valid <= 1'b0;
    mg_regs_bag_done_valid <= 1'b0;
    mg_regs_bag_abort_valid <= 1'b0;
    mg_regs_unsent_valid <= 1'b0;
    mg_regs_stale_drop <= 3'd0;
    @(posedge clk);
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
      for (int o = 16'h08; o <= 16'h78; o += 4) begin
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
    host_err_t err;
    err = '{
        tenant: 4'd5,
        cause: CAUSE_DESC,
        desc_valid: 1'b1,
        desc_index: 32'h0000_0103,
        bag: 16'h0003,
        default: '0
    };
    pulse_err(1'b1, err);
    expect_read(Tenant5 + 16'h64, {16'h0, 8'h00, 4'h0, 4'(CAUSE_DESC)}, "ERR_LAST of a refusal");
    expect_read(Tenant5 + 16'h6C, 32'h0000_0103, "ERR_DESC of a refusal");
    expect_read(Tenant5 + 16'h78, 32'h200, "ERR_INFO of a refusal");
    pulse_desc(5, 1'b1, 32'h0000_0077);
    err = '{
        tenant: 4'd5,
        cause: CAUSE_TIMEOUT,
        merge_slot: 8'h42,
        bag: 16'hBEEF,
        bag_valid: 1'b1,
        desc_valid: 1'b1,
        desc_slot: 1'b1,
        desc_index: 32'hDEAD,
        dest_valid: 1'b1,
        dest: 5'd19
    };
    pulse_err(1'b0, err);
    expect_read(Tenant5 + 16'h60, 32'd2, "ERR_COUNT");
    expect_read(Tenant5 + 16'h64, {16'hBEEF, 8'h42, 4'h0, 4'(CAUSE_TIMEOUT)}, "ERR_LAST");
    expect_read(Tenant5 + 16'h68, (32'h1 << CAUSE_DESC) | (32'h1 << CAUSE_TIMEOUT), "ERR_CAUSES");
    expect_read(Tenant5 + 16'h6C, 32'h0000_0077, "ERR_DESC from the descriptor slot");
    expect_read(Tenant5 + 16'h78, 32'h713, "ERR_INFO of a timeout");
    df_regs_err <= '{
        tenant: 4'd5,
        cause: CAUSE_AXI_RD,
        desc_valid: 1'b1,
        desc_index: 32'h55,
        default: '0
    };
    mg_regs_err <= '{
        tenant: 4'd5,
        cause: CAUSE_ECC,
        merge_slot: 8'h7,
        bag: 16'h2,
        bag_valid: 1'b1,
        default: '0
    };
    df_regs_err_valid <= 1'b1;
    mg_regs_err_valid <= 1'b1;
    @(posedge clk);
    df_regs_err_valid <= 1'b0;
    mg_regs_err_valid <= 1'b0;
    expect_read(Tenant5 + 16'h60, 32'd4, "ERR_COUNT after two in one cycle");
    expect_read(Tenant5 + 16'h64, {16'h2, 8'h7, 4'h0, 4'(CAUSE_ECC)},
                "ERR_LAST keeps the merge one");
    expect_read(Tenant5 + 16'h6C, 32'h0, "ERR_DESC of a bag without descriptor");
    expect_read(Tenant5 + 16'h78, 32'h400, "ERR_INFO of the merge error");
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

  // DOORBELL BURSTS
  // Beat addresses follow the AXI4 rules, computed here apart from the slave. The tail takes
  // the strobed bytes of every beat that lands in word 0 of its page.
  function automatic int unsigned axi_beat_addr(int unsigned start, int unsigned beats,
                                                int unsigned bytes, logic [1:0] burst,
                                                int unsigned k);
    int unsigned aligned;
    int unsigned container;
    int unsigned boundary;
    int unsigned addr;
    aligned = (start / bytes) * bytes;
    if (burst == 2'b00) return start;
    if (k == 0) return start;
    addr = aligned + k * bytes;
    if (burst == 2'b10) begin
      container = beats * bytes;
      boundary  = (start / container) * container;
      if (addr >= boundary + container) addr -= container;
    end
    return addr;
  endfunction

  function automatic logic [3:0] axi_beat_lanes(int unsigned addr, int unsigned bytes);
    logic [3:0] lanes;
    int unsigned low;
    int unsigned high;
    low   = addr % 4;
    high  = ((addr / bytes) * bytes + bytes - 1) % 4;
    lanes = '0;
    for (int b = 0; b < 4; b++) lanes[b] = b >= low && b <= high;
    return lanes;
  endfunction

  task automatic db_burst(logic [15:0] addr, logic [2:0] size, logic [1:0] burst,
                          logic [31:0] data[], logic [3:0] strb[]);
    @(negedge clk);
    s_axi_db_awid = 4'd5;
    s_axi_db_awaddr = addr;
    s_axi_db_awlen = 8'(data.size() - 1);
    s_axi_db_awsize = size;
    s_axi_db_awburst = burst;
    s_axi_db_awvalid = 1'b1;
    while (!s_axi_db_awready) @(negedge clk);
    @(negedge clk);
    s_axi_db_awvalid = 1'b0;
    for (int k = 0; k < data.size(); k++) begin
      if ($urandom_range(2) == 0) @(negedge clk);
      s_axi_db_wdata  = data[k];
      s_axi_db_wstrb  = strb[k];
      s_axi_db_wlast  = k == data.size() - 1;
      s_axi_db_wvalid = 1'b1;
      while (!s_axi_db_wready) @(negedge clk);
      @(negedge clk);
      s_axi_db_wvalid = 1'b0;
    end
    s_axi_db_bready = $urandom_range(1);
    while (!(s_axi_db_bvalid && s_axi_db_bready)) begin
      @(negedge clk);
      s_axi_db_bready = 1'b1;
    end
    if (s_axi_db_bresp != 2'b00 || s_axi_db_bid != 4'd5) fail("doorbell burst B response");
    @(negedge clk);
    s_axi_db_bready = 1'b0;
  endtask

  // One burst to page t, the expected tail updated from the beat addresses.
  task automatic db_burst_check(int unsigned t, int unsigned offset, int unsigned beats,
                                int unsigned bytes, logic [1:0] burst, ref logic [31:0] tail[],
                                input string what);
    logic [31:0] data [];
    logic [ 3:0] strb [];
    logic [ 2:0] size;
    size = bytes == 4 ? 3'd2 : bytes == 2 ? 3'd1 : 3'd0;
    data = new[beats];
    strb = new[beats];
    for (int k = 0; k < int'(beats); k++) begin
      int unsigned addr;
      addr = axi_beat_addr(offset, beats, bytes, burst, k);
      data[k] = $urandom();
      strb[k] = axi_beat_lanes(addr, bytes);
      if ($urandom_range(7) == 0) strb[k] &= 4'($urandom());
      if (addr / 4 == 0) begin
        for (int b = 0; b < 4; b++) if (strb[k][b]) tail[t][8*b+:8] = data[k][8*b+:8];
      end
    end
    db_burst(16'(t * 16'h1000 + offset), size, burst, data, strb);
    @(posedge clk);
    if (regs_df_sq_tail[t] !== tail[t]) begin
      fail($sformatf(
           "%s: page %0d offset %0d, %0d beats of %0d bytes, tail %h, expected %h",
           what,
           t,
           offset,
           beats,
           bytes,
           regs_df_sq_tail[t],
           tail[t]
           ));
    end
  endtask

  task automatic test_doorbell_bursts();
    logic [31:0] tail[] = new[NUM_TENANTS];
    logic [31:0] got[];
    int unsigned lengths[] = '{2, 4, 8, 16};
    int unsigned checks;
    foreach (tail[t]) tail[t] = '0;
    checks = 0;

    // WRAP of words at every start offset of the container
    foreach (lengths[i]) begin
      for (int s = 0; s < int'(lengths[i]); s++) begin
        int unsigned t;
        t = $urandom_range(NUM_TENANTS - 1);
        db_burst_check(t, 4 * s, lengths[i], 4, 2'b10, tail, "WRAP");
        checks++;
      end
    end

    // WRAP reads return the tail on the beat at offset 0
    foreach (lengths[i]) begin
      for (int s = 0; s < int'(lengths[i]); s++) begin
        int unsigned t;
        t = $urandom_range(NUM_TENANTS - 1);
        @(negedge clk);
        s_axi_db_arid = 4'd9;
        s_axi_db_araddr = 16'(t * 16'h1000 + 4 * s);
        s_axi_db_arlen = 8'(lengths[i] - 1);
        s_axi_db_arsize = 3'd2;
        s_axi_db_arburst = 2'b10;
        s_axi_db_arvalid = 1'b1;
        while (!s_axi_db_arready) @(negedge clk);
        @(negedge clk);
        s_axi_db_arvalid = 1'b0;
        for (int k = 0; k < int'(lengths[i]); k++) begin
          logic [31:0] want;
          s_axi_db_rready = 1'b1;
          while (!s_axi_db_rvalid) @(negedge clk);
          want = axi_beat_addr(4 * s, lengths[i], 4, 2'b10, k) / 4 == 0 ? tail[t] : '0;
          if (s_axi_db_rdata !== want) begin
            fail($sformatf(
                 "WRAP read page %0d offset %0d beat %0d: %h, expected %h",
                 t,
                 4 * s,
                 k,
                 s_axi_db_rdata,
                 want
                 ));
          end
          if (s_axi_db_rlast != (k == int'(lengths[i]) - 1)) fail("WRAP read rlast");
          @(negedge clk);
          s_axi_db_rready = 1'b0;
        end
        checks++;
      end
    end

    // INCR, FIXED and narrow bursts of every type
    for (int n = 0; n < 120; n++) begin
      int unsigned t;
      int unsigned bytes;
      int unsigned beats;
      int unsigned offset;
      logic [1:0] burst;
      t = $urandom_range(NUM_TENANTS - 1);
      bytes = 1 << $urandom_range(2);
      burst = 2'($urandom_range(2));
      if (burst == 2'b10) begin
        beats  = lengths[$urandom_range(3)];
        offset = bytes * $urandom_range(beats - 1);
      end else begin
        beats  = $urandom_range(1, 12);
        offset = bytes * $urandom_range(3);
      end
      db_burst_check(t, offset, beats, bytes, burst, tail, "mixed");
      checks++;
    end

    // Every tail by APB and by a single read
    for (int t = 0; t < NUM_TENANTS; t++) begin
      expect_read(16'h1030 + 16'(t * 256), tail[t], "SQ_TAIL after bursts");
      db_read(16'(t * 16'h1000), 1, got);
      if (got[0] !== tail[t]) fail($sformatf("doorbell read of tail %0d", t));
    end
    $display("doorbell_bursts: %0d bursts checked", checks);
  endtask


  // ERROR LOG UNDER RANDOM EVENTS
  function automatic logic [15:0] log_addr(int unsigned tenant);
    logic [7:0] words[] = '{8'h60, 8'h64, 8'h68, 8'h6C, 8'h70, 8'h74, 8'h78};
    return 16'h1000 + 16'(tenant * 256) + 16'(words[$urandom_range(words.size()-1)]);
  endfunction

  task automatic check_all_logs(string what);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int o = 16'h60; o <= 16'h78; o += 4) begin
        expect_model(16'h1000 + 16'(t * 256) + 16'(o), what);
      end
    end
    expect_model(16'h0008, what);
    expect_model(16'h002C, what);
  endtask

  task automatic test_errlog();
    host_err_t df_err;
    host_err_t mg_err;
    logic [31:0] got;

    // Two errors of one tenant in one cycle, then of two tenants
    pulse_desc(9, 1'b0, 32'h0000_1234);
    df_err = '{
        tenant: 4'd9,
        cause: CAUSE_DESC,
        desc_valid: 1'b1,
        desc_index: 32'h0000_4321,
        default: '0
    };
    mg_err = '{
        tenant: 4'd9,
        cause: CAUSE_BOUNDS,
        merge_slot: 8'hA5,
        bag: 16'h0102,
        bag_valid: 1'b1,
        desc_valid: 1'b1,
        desc_slot: 1'b0,
        desc_index: 32'hFFFF_FFFF,
        dest_valid: 1'b1,
        dest: 5'd23
    };
    df_regs_err <= df_err;
    mg_regs_err <= mg_err;
    df_regs_err_valid <= 1'b1;
    mg_regs_err_valid <= 1'b1;
    @(posedge clk);
    df_regs_err_valid <= 1'b0;
    mg_regs_err_valid <= 1'b0;
    expect_read(16'h1960, 32'd2, "ERR_COUNT counts both errors of one cycle");
    expect_read(16'h1968, (32'h1 << CAUSE_DESC) | (32'h1 << CAUSE_BOUNDS), "ERR_CAUSES of both");
    expect_read(16'h1964, {16'h0102, 8'hA5, 4'd0, 4'(CAUSE_BOUNDS)}, "ERR_LAST of the merge");
    expect_read(16'h196C, 32'h0000_1234, "ERR_DESC of the merge error's slot");
    expect_read(16'h1978, 32'h0000_0717, "ERR_INFO of the merge error");
    df_err.tenant = 4'd2;
    mg_err.tenant = 4'd3;
    df_regs_err <= df_err;
    mg_regs_err <= mg_err;
    df_regs_err_valid <= 1'b1;
    mg_regs_err_valid <= 1'b1;
    @(posedge clk);
    df_regs_err_valid <= 1'b0;
    mg_regs_err_valid <= 1'b0;
    expect_read(16'h1264, {16'h0, 8'h0, 4'd0, 4'(CAUSE_DESC)}, "ERR_LAST of tenant 2");
    expect_read(16'h126C, 32'h0000_4321, "ERR_DESC of tenant 2");
    expect_read(16'h1364, {16'h0102, 8'hA5, 4'd0, 4'(CAUSE_BOUNDS)}, "ERR_LAST of tenant 3");
    expect_read(16'h1060, 32'd0, "ERR_COUNT of tenant 0");

    // A clear in the cycle an error of the same cause arrives leaves the bit set
    fork
      apb_write(16'h1968, 32'h1 << CAUSE_BOUNDS);
      begin
        @(posedge clk);
        mg_regs_err <= mg_err;
        mg_regs_err.tenant <= 4'd9;
        mg_regs_err_valid <= 1'b1;
        @(posedge clk);
        mg_regs_err_valid <= 1'b0;
      end
    join
    expect_read(16'h1968, (32'h1 << CAUSE_DESC) | (32'h1 << CAUSE_BOUNDS),
                "ERR_CAUSES set against its clear");
    apb_write(16'h1968, 32'hFFFF_FFFF);
    expect_read(16'h1968, 32'h0, "ERR_CAUSES cleared");
    apb_write(16'h1960, 32'hFFFF_FFFF);
    apb_write(16'h1964, 32'hFFFF_FFFF);
    apb_write(16'h196C, 32'hFFFF_FFFF);
    apb_write(16'h1978, 32'hFFFF_FFFF);
    expect_read(16'h1960, 32'd3, "ERR_COUNT read-only");
    expect_model(16'h1964, "ERR_LAST read-only");
    expect_model(16'h196C, "ERR_DESC read-only");
    expect_model(16'h1978, "ERR_INFO read-only");

    // Random events against random reads and clears
    for (int round = 0; round < 6; round++) begin
      events_run = 1'b1;
      fork
        random_events(3000, round < 3 ? 30 : 70);
        begin
          while (events_run) begin
            int unsigned t;
            t = random_tenant();
            case ($urandom_range(
                9
            ))
              0: apb_write(16'h1068 + 16'(t * 256), $urandom & $urandom);
              1: apb_write(16'h0008, $urandom & $urandom);
              2: apb_write(16'h000C, $urandom);
              3: expect_model(16'h0008, "IRQ_STATUS");
              4: expect_model(16'h002C, "STALE_DROPS");
              default: expect_model(log_addr(t), "log register");
            endcase
            if ($urandom_range(999) == 0) events_run = 1'b0;
          end
        end
      join
      check_all_logs($sformatf("log after round %0d", round));
    end
    apb_read(16'h1560, got);
    if (got < 100) fail($sformatf("only %0d errors logged for tenant 5", got));
  endtask

  // INTERRUPTS
  task automatic test_irq();
    logic [31:0] got;

    // One bit per source, masked until enabled
    mg_regs_cpl_tenant <= 4'd7;
    mg_regs_cpl_valid  <= 1'b1;
    @(posedge clk);
    mg_regs_cpl_valid <= 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (irq) fail("irq with the bit masked");
    expect_read(16'h0008, 32'h0000_0080, "IRQ_STATUS completion of tenant 7");
    apb_write(16'h000C, 32'h0000_0080);
    @(negedge clk);
    if (!irq) fail("irq not raised once enabled");
    apb_write(16'h000C, 32'h0);
    @(negedge clk);
    if (irq) fail("irq held after masking");
    apb_write(16'h000C, 32'hFFFF_FFFF);
    apb_write(16'h0008, 32'h0000_0080);
    @(negedge clk);
    if (irq) fail("irq held after clear");
    pulse_err(1'b1, '{tenant: 4'd15, cause: CAUSE_AXI_RD, default: '0});
    @(posedge clk);
    @(negedge clk);
    if (!irq) fail("irq of an error");
    expect_read(16'h0008, 32'h8000_0000, "IRQ_STATUS error of tenant 15");

    // A set in the cycle of its clear wins
    fork
      apb_write(16'h0008, 32'h8000_0000);
      begin
        @(posedge clk);
        mg_regs_err <= '{tenant: 4'd15, cause: CAUSE_ECC, default: '0};
        mg_regs_err_valid <= 1'b1;
        @(posedge clk);
        mg_regs_err_valid <= 1'b0;
      end
    join
    expect_read(16'h0008, 32'h8000_0000, "IRQ_STATUS set against its clear");
    apb_write(16'h0008, 32'hFFFF_FFFF);
    expect_read(16'h0008, 32'h0, "IRQ_STATUS cleared");
    apb_write(16'h0008, 32'h0);

    // Random events, masks and clears, with irq checked on every cycle by the model
    for (int round = 0; round < 8; round++) begin
      events_run = 1'b1;
      fork
        random_events(2000, 8);
        begin
          while (events_run) begin
            case ($urandom_range(
                3
            ))
              0: apb_write(16'h0008, $urandom);
              1: apb_write(16'h000C, $urandom & $urandom);
              2: apb_write(16'h000C, $urandom, 4'($urandom));
              default: expect_model(16'h0008, "IRQ_STATUS");
            endcase
            repeat ($urandom_range(4)) @(posedge clk);
            if ($urandom_range(299) == 0) events_run = 1'b0;
          end
        end
      join
      expect_model(16'h0008, "IRQ_STATUS after a round");
      expect_model(16'h000C, "IRQ_ENABLE after a round");
    end
    apb_read(16'h000C, got);
    if (irq_checks < 4000) fail($sformatf("irq checked on only %0d cycles", irq_checks));
  endtask

  // RANK REGISTER HANDSHAKE
  // Each channel answers a request after a random delay, and may raise done for a request
  // that is not its own, which must not finish the access.
  int unsigned rreg_delay_max = 12;
  logic [31:0] rreg_answer[NUM_CHANNELS];
  int unsigned rreg_requests = 0;
  bit rreg_hold = 1'b0;  // answers wait while the test writes to a busy access

  task automatic rank_responder();
    forever begin
      @(posedge clk);
      if (regs_cp_rreg_valid) begin
        int unsigned channel;
        channel = regs_cp_rreg_dest / 2;
        rreg_requests++;
        if (channel < NUM_CHANNELS) begin
          fork
            begin
              int unsigned delay;
              logic [31:0] value;
              delay = $urandom_range(rreg_delay_max, 1);
              value = $urandom;
              repeat (delay - 1) @(posedge clk);
              while (rreg_hold) @(posedge clk);
              rreg_answer[channel] = value;
              cp_regs_rreg_rdata[channel] <= value;
              cp_regs_rreg_done[channel]  <= 1'b1;
              @(posedge clk);
              cp_regs_rreg_done[channel]  <= 1'b0;
              cp_regs_rreg_rdata[channel] <= $urandom;
            end
          join_none
        end
      end
    end
  endtask

  task automatic rank_access(int unsigned dest, bit write, logic [15:0] addr, logic [31:0] wdata);
    logic [31:0] ctrl;
    logic [31:0] rdata_before;
    int unsigned requests;
    int unsigned polls;
    apb_read(16'h0028, rdata_before);
    apb_write(16'h0020, 32'(addr) | ($urandom & 32'hFFFF_0000));
    apb_write(16'h0024, wdata);
    requests = rreg_requests;
    apb_write(16'h001C, 32'(dest) | (32'(write) << 8) | (32'h1 << 9) | ($urandom & 32'h7FFF_FC00));
    @(posedge clk);
    if (rreg_requests != requests + 1) fail("go gave no request");
    if (regs_cp_rreg_dest != 5'(dest) || regs_cp_rreg_write != write ||
        regs_cp_rreg_addr != addr || regs_cp_rreg_wdata != wdata) begin
      fail($sformatf(
           "request fields %0d %0d %h %h",
           regs_cp_rreg_dest,
           regs_cp_rreg_write,
           regs_cp_rreg_addr,
           regs_cp_rreg_wdata
           ));
    end

    // Writes while busy are dropped, and so is a done from another channel
    if (rreg_hold) begin
      for (int k = 0; k < 4; k++) begin
        apb_read(16'h001C, ctrl);
        if (ctrl != (32'h8000_0000 | 32'(dest) | (32'(write) << 8))) begin
          fail($sformatf("RANK_REG_CTRL %h while busy with destination %0d", ctrl, dest));
        end
        case ($urandom_range(
            3
        ))
          0: apb_write(16'h001C, 32'h0000_0200 | 32'($urandom_range(31)));
          1: apb_write(16'h0020, $urandom);
          2: apb_write(16'h0024, $urandom);
          default: begin
            int unsigned other;
            other = (dest / 2 + 1 + $urandom_range(NUM_CHANNELS - 2)) % NUM_CHANNELS;
            cp_regs_rreg_done[other] <= 1'b1;
            @(posedge clk);
            cp_regs_rreg_done[other] <= 1'b0;
          end
        endcase
      end
      rreg_hold = 1'b0;
    end
    polls = 0;
    do begin
      apb_read(16'h001C, ctrl);
      if ((ctrl & 32'h7FFF_FFFF) != (32'(dest) | (32'(write) << 8))) begin
        fail($sformatf("RANK_REG_CTRL %h with destination %0d", ctrl, dest));
      end
      polls++;
    end while (ctrl[31] && polls < 100);
    if (ctrl[31]) fail("busy never cleared");
    if (rreg_requests != requests + 1) fail("a write while busy gave a request");
    expect_read(16'h0020, 32'(addr), "RANK_REG_ADDR kept while busy");
    expect_read(16'h0024, wdata, "RANK_REG_WDATA kept while busy");
    if (write) expect_read(16'h0028, rdata_before, "RANK_REG_RDATA after a write");
    else if (dest / 2 >= NUM_CHANNELS) expect_read(16'h0028, 32'h0, "RANK_REG_RDATA of no rank");
    else expect_read(16'h0028, rreg_answer[dest/2], "RANK_REG_RDATA");
  endtask

  task automatic test_rank_random();
    fork
      rank_responder();
    join_none
    // Fast answers first, so the first poll may already see busy clear
    rreg_delay_max = 2;
    for (int k = 0; k < 20; k++) begin
      rank_access($urandom_range(23), 1'($urandom), 16'($urandom), $urandom);
    end
    rreg_delay_max = 40;
    for (int k = 0; k < 60; k++) begin
      int unsigned dest;
      dest = $urandom_range(31);
      rreg_hold = dest < 2 * NUM_CHANNELS && $urandom_range(1);
      rank_access(dest, 1'($urandom), 16'($urandom), $urandom);
    end
    for (int d = 24; d < 32; d++) rank_access(d, 1'b0, 16'h0004, 32'h0);
  endtask

  // REGISTER HEADER
  // The C file reports every macro of include/cnmp_regs.h at a few arguments, named by its
  // source text. The expected values come from the register package and cnmp_pkg.
  import "DPI-C" function int cnmp_hdr_count();
  import "DPI-C" function string cnmp_hdr_name(input int index);
  import "DPI-C" function longint cnmp_hdr_value(input int index);

  longint header_expected[string];

  function automatic longint tenant_addr(int unsigned t, hreg_page_t page);
    return longint'(HREG_TENANT) + longint'(t * HREG_TENANT_STRIDE) + longint'(page);
  endfunction

  function automatic longint field(longint value, int lsb, int width);
    return (value & ((64'h1 << width) - 1)) << lsb;
  endfunction

  function automatic longint extract(longint value, int lsb, int width);
    return (value >> lsb) & ((64'h1 << width) - 1);
  endfunction

  function automatic int lowest_bit(logic [511:0] value);
    for (int b = 0; b < 512; b++) if (value[b]) return b;
    return -1;
  endfunction

  function automatic void expected_tenant(string name, hreg_page_t page);
    header_expected[{name, "(0)"}]  = tenant_addr(0, page);
    header_expected[{name, "(15)"}] = tenant_addr(15, page);
  endfunction

  function automatic void build_header_expected();
    desc_t desc;
    cpl_t  cpl;

    // Global registers
    header_expected["CNMP_CTRL"] = HREG_CTRL;
    header_expected["CNMP_CTRL_ENABLE"] = 1 << HREG_CTRL_ENABLE_BIT;
    header_expected["CNMP_STATUS"] = HREG_STATUS;
    header_expected["CNMP_STATUS_IDLE"] = 1 << HREG_STATUS_IDLE_BIT;
    header_expected["CNMP_STATUS_LINK_UP"] = 1 << HREG_STATUS_LINK_UP_BIT;
    header_expected["CNMP_IRQ_STATUS"] = HREG_IRQ_STATUS;
    header_expected["CNMP_IRQ_ENABLE"] = HREG_IRQ_ENABLE;
    header_expected["CNMP_IRQ_CPL(0)"] = 64'h1 << HREG_IRQ_CPL_LSB;
    header_expected["CNMP_IRQ_CPL(15)"] = 64'h1 << (HREG_IRQ_CPL_LSB + 15);
    header_expected["CNMP_IRQ_ERR(0)"] = 64'h1 << HREG_IRQ_ERR_LSB;
    header_expected["CNMP_IRQ_ERR(15)"] = 64'h1 << (HREG_IRQ_ERR_LSB + 15);
    header_expected["CNMP_POLL_INTERVAL"] = HREG_POLL_INTERVAL;
    header_expected["CNMP_TIMEOUT"] = HREG_TIMEOUT;
    header_expected["CNMP_CHANNEL_MASK"] = HREG_CHANNEL_MASK;
    header_expected["CNMP_CHANNEL_MASK_VALUE(0xFFF,0xFFF)"] =
        field('hFFF, HREG_CHANNEL_MASK_LSB, HREG_CHANNEL_MASK_W) |
        field('hFFF, HREG_SECOND_RANK_LSB, HREG_CHANNEL_MASK_W);
    header_expected["CNMP_CHANNEL_MASK_VALUE(0x5A3,0x00C)"] =
        field('h5A3, HREG_CHANNEL_MASK_LSB, HREG_CHANNEL_MASK_W) |
        field('h00C, HREG_SECOND_RANK_LSB, HREG_CHANNEL_MASK_W);
    header_expected["CNMP_RANK_REG_CTRL"] = HREG_RANK_REG_CTRL;
    header_expected["CNMP_RANK_REG_CTRL_DEST(0)"] = 0;
    header_expected["CNMP_RANK_REG_CTRL_DEST(23)"] =
        field(23, HREG_RANK_REG_DEST_LSB, HREG_RANK_REG_DEST_W);
    header_expected["CNMP_RANK_REG_CTRL_DEST(31)"] =
        field(31, HREG_RANK_REG_DEST_LSB, HREG_RANK_REG_DEST_W);
    header_expected["CNMP_RANK_REG_CTRL_WRITE"] = 64'h1 << HREG_RANK_REG_WRITE_BIT;
    header_expected["CNMP_RANK_REG_CTRL_GO"] = 64'h1 << HREG_RANK_REG_GO_BIT;
    header_expected["CNMP_RANK_REG_CTRL_BUSY"] = 64'h1 << HREG_RANK_REG_BUSY_BIT;
    header_expected["CNMP_RANK_REG_ADDR"] = HREG_RANK_REG_ADDR;
    header_expected["CNMP_RANK_REG_WDATA"] = HREG_RANK_REG_WDATA;
    header_expected["CNMP_RANK_REG_RDATA"] = HREG_RANK_REG_RDATA;
    header_expected["CNMP_STALE_DROPS"] = HREG_STALE_DROPS;

    // Interleave and tables
    header_expected["CNMP_PATTERN(0)"] = HREG_PATTERN;
    header_expected["CNMP_PATTERN(255)"] = HREG_PATTERN + 255 * HREG_PATTERN_STRIDE;
    header_expected["CNMP_PATTERN_VALUE(11,1,255,256)"] = field(1, HREG_PATTERN_VALID_BIT, 1) |
        field(11, HREG_PATTERN_CHANNEL_LSB, HREG_PATTERN_CHANNEL_W) |
        field(1, HREG_PATTERN_RANK_BIT, 1) |
        field(255, HREG_PATTERN_ORDINAL_LSB, HREG_PATTERN_ORDINAL_W) |
        field(256, HREG_PATTERN_COUNT_LSB, HREG_PATTERN_COUNT_W);
    header_expected["CNMP_PATTERN_VALUE(3,0,17,5)"] = field(1, HREG_PATTERN_VALID_BIT, 1) |
        field(3, HREG_PATTERN_CHANNEL_LSB, HREG_PATTERN_CHANNEL_W) |
        field(17, HREG_PATTERN_ORDINAL_LSB, HREG_PATTERN_ORDINAL_W) |
        field(5, HREG_PATTERN_COUNT_LSB, HREG_PATTERN_COUNT_W);
    header_expected["CNMP_HTABLE_CFG(0)"] = HREG_HTABLE_CFG;
    header_expected["CNMP_HTABLE_CFG(63)"] = HREG_HTABLE_CFG + 63 * HREG_HTABLE_STRIDE;
    header_expected["CNMP_HTABLE_MAP(0)"] = HREG_HTABLE_MAP;
    header_expected["CNMP_HTABLE_MAP(63)"] = HREG_HTABLE_MAP + 63 * HREG_HTABLE_STRIDE;
    header_expected["CNMP_HTABLE_CFG_VALUE(15,4,256)"] = field(1, HREG_HTABLE_VALID_BIT, 1) |
        field(15, HREG_HTABLE_OWNER_LSB, HREG_HTABLE_OWNER_W) |
        field(4, HREG_HTABLE_FMT_LSB, HREG_HTABLE_FMT_W) |
        field(256, HREG_HTABLE_DIM_LSB, HREG_HTABLE_DIM_W);
    header_expected["CNMP_HTABLE_CFG_VALUE(6,2,128)"] = field(1, HREG_HTABLE_VALID_BIT, 1) |
        field(6, HREG_HTABLE_OWNER_LSB, HREG_HTABLE_OWNER_W) |
        field(2, HREG_HTABLE_FMT_LSB, HREG_HTABLE_FMT_W) |
        field(128, HREG_HTABLE_DIM_LSB, HREG_HTABLE_DIM_W);
    header_expected["CNMP_HTABLE_MAP_VALUE(255,8)"] =
        field(255, HREG_HTABLE_BASE_LSB, HREG_HTABLE_BASE_W) |
        field(8, HREG_HTABLE_LOG2_LSB, HREG_HTABLE_LOG2_W);
    header_expected["CNMP_HTABLE_MAP_VALUE(32,3)"] =
        field(32, HREG_HTABLE_BASE_LSB, HREG_HTABLE_BASE_W) |
        field(3, HREG_HTABLE_LOG2_LSB, HREG_HTABLE_LOG2_W);

    // Tenant pages
    header_expected["CNMP_TENANT(0)"] = HREG_TENANT;
    header_expected["CNMP_TENANT(15)"] = HREG_TENANT + 15 * HREG_TENANT_STRIDE;
    expected_tenant("CNMP_TCFG", HREG_TCFG);
    header_expected["CNMP_TCFG_ENABLE"] = 1 << HREG_TCFG_ENABLE_BIT;
    header_expected["CNMP_TCFG_TEARDOWN"] = 1 << HREG_TCFG_TEARDOWN_BIT;
    header_expected["CNMP_TCFG_WEIGHT(15)"] = field(15, HREG_TCFG_WEIGHT_LSB, HREG_TCFG_WEIGHT_W);
    header_expected["CNMP_TCFG_WEIGHT(6)"] = field(6, HREG_TCFG_WEIGHT_LSB, HREG_TCFG_WEIGHT_W);
    expected_tenant("CNMP_TSTATUS", HREG_TSTATUS);
    header_expected["CNMP_TSTATUS_TEARDOWN_DONE"] = 1 << HREG_TSTATUS_DONE_BIT;
    header_expected["CNMP_TSTATUS_IDLE"] = 1 << HREG_TSTATUS_IDLE_BIT;
    expected_tenant("CNMP_MERGE_QUOTA", HREG_MERGE_QUOTA);
    expected_tenant("CNMP_RANK_QUOTA", HREG_RANK_QUOTA);
    expected_tenant("CNMP_MBX_CREDITS", HREG_MBX_CREDITS);
    expected_tenant("CNMP_PREFETCH", HREG_PREFETCH);
    header_expected["CNMP_PREFETCH_VALUE(511,511)"] =
        field(511, HREG_PREFETCH_BASE_LSB, HREG_PREFETCH_W) |
        field(511, HREG_PREFETCH_SIZE_LSB, HREG_PREFETCH_W);
    header_expected["CNMP_PREFETCH_VALUE(64,32)"] =
        field(64, HREG_PREFETCH_BASE_LSB, HREG_PREFETCH_W) |
        field(32, HREG_PREFETCH_SIZE_LSB, HREG_PREFETCH_W);
    expected_tenant("CNMP_AXI_RD_CAP", HREG_AXI_RD_CAP);
    expected_tenant("CNMP_SQ_BASE_LO", HREG_SQ_BASE_LO);
    expected_tenant("CNMP_SQ_BASE_HI", HREG_SQ_BASE_HI);
    expected_tenant("CNMP_SQ_LOG2", HREG_SQ_LOG2);
    expected_tenant("CNMP_SQ_HEAD", HREG_SQ_HEAD);
    expected_tenant("CNMP_SQ_TAIL", HREG_SQ_TAIL);
    expected_tenant("CNMP_CQ_BASE_LO", HREG_CQ_BASE_LO);
    expected_tenant("CNMP_CQ_BASE_HI", HREG_CQ_BASE_HI);
    expected_tenant("CNMP_CQ_LOG2", HREG_CQ_LOG2);
    expected_tenant("CNMP_CQ_HEAD", HREG_CQ_HEAD);
    expected_tenant("CNMP_CQ_TAIL", HREG_CQ_TAIL);
    expected_tenant("CNMP_ERR_COUNT", HREG_ERR_COUNT);
    expected_tenant("CNMP_ERR_LAST", HREG_ERR_LAST);
    header_expected["CNMP_ERR_LAST_CAUSE(0xFFFFFFFFu)"] =
        extract('hFFFF_FFFF, HREG_ERR_LAST_CAUSE_LSB, HREG_ERR_LAST_CAUSE_W);
    header_expected["CNMP_ERR_LAST_SLOT(0xFFFFFFFFu)"] =
        extract('hFFFF_FFFF, HREG_ERR_LAST_SLOT_LSB, HREG_ERR_LAST_SLOT_W);
    header_expected["CNMP_ERR_LAST_BAG(0xFFFFFFFFu)"] =
        extract('hFFFF_FFFF, HREG_ERR_LAST_BAG_LSB, HREG_ERR_LAST_BAG_W);
    header_expected["CNMP_ERR_LAST_CAUSE(0x1234A5C3u)"] =
        extract('h1234_A5C3, HREG_ERR_LAST_CAUSE_LSB, HREG_ERR_LAST_CAUSE_W);
    header_expected["CNMP_ERR_LAST_SLOT(0x1234A5C3u)"] =
        extract('h1234_A5C3, HREG_ERR_LAST_SLOT_LSB, HREG_ERR_LAST_SLOT_W);
    header_expected["CNMP_ERR_LAST_BAG(0x1234A5C3u)"] =
        extract('h1234_A5C3, HREG_ERR_LAST_BAG_LSB, HREG_ERR_LAST_BAG_W);
    expected_tenant("CNMP_ERR_CAUSES", HREG_ERR_CAUSES);
    expected_tenant("CNMP_ERR_DESC", HREG_ERR_DESC);
    expected_tenant("CNMP_BAGS_DONE", HREG_BAGS_DONE);
    expected_tenant("CNMP_BAGS_ABORTED", HREG_BAGS_ABORTED);
    expected_tenant("CNMP_ERR_INFO", HREG_ERR_INFO);
    header_expected["CNMP_ERR_INFO_DEST(0xFFFFFFFFu)"] =
        extract('hFFFF_FFFF, HREG_ERR_INFO_DEST_LSB, HREG_ERR_INFO_DEST_W);
    header_expected["CNMP_ERR_INFO_DEST(0x00000717u)"] =
        extract('h717, HREG_ERR_INFO_DEST_LSB, HREG_ERR_INFO_DEST_W);
    header_expected["CNMP_ERR_INFO_DEST_VALID"] = 64'h1 << HREG_ERR_INFO_DEST_VALID_BIT;
    header_expected["CNMP_ERR_INFO_DESC_VALID"] = 64'h1 << HREG_ERR_INFO_DESC_VALID_BIT;
    header_expected["CNMP_ERR_INFO_BAG_VALID"] = 64'h1 << HREG_ERR_INFO_BAG_VALID_BIT;

    // Doorbell pages
    header_expected["CNMP_DOORBELL(0)"] = HREG_DOORBELL_TAIL;
    header_expected["CNMP_DOORBELL(15)"] = 15 * HREG_DOORBELL_STRIDE + HREG_DOORBELL_TAIL;

    // Rank registers
    header_expected["CNMP_RANK_ID"] = RREG_RANK_ID;
    header_expected["CNMP_RANK_TIMING0"] = RREG_TIMING0;
    header_expected["CNMP_RANK_TIMING1"] = RREG_TIMING1;
    header_expected["CNMP_RANK_TIMING2"] = RREG_TIMING2;
    header_expected["CNMP_RANK_ADDRMAP"] = RREG_ADDRMAP;
    header_expected["CNMP_RANK_TENANT_CFG(0)"] = RREG_TENANT_CFG;
    header_expected["CNMP_RANK_TENANT_CFG(15)"] = RREG_TENANT_CFG + 15 * RREG_TENANT_CFG_STRIDE;
    header_expected["CNMP_RANK_TENANT_CFG_VALUE(15,32,120,8)"] =
        (15 << RREG_TENANT_WEIGHT_LSB) | (32 << RREG_TENANT_QUOTA_LSB) |
        (120 << RREG_TENANT_MBX_BASE_LSB) | (longint'(8) << RREG_TENANT_MBX_DEPTH_LSB);
    header_expected["CNMP_RANK_TENANT_CFG_VALUE(3,2,16,4)"] =
        (3 << RREG_TENANT_WEIGHT_LSB) | (2 << RREG_TENANT_QUOTA_LSB) |
        (16 << RREG_TENANT_MBX_BASE_LSB) | (longint'(4) << RREG_TENANT_MBX_DEPTH_LSB);
    header_expected["CNMP_RANK_ERR_ECC_CORR(0)"] = RREG_ERR_ECC_CORR;
    header_expected["CNMP_RANK_ERR_ECC_CORR(15)"] = RREG_ERR_ECC_CORR + 15 * RREG_ERR_STRIDE;
    header_expected["CNMP_RANK_ERR_ECC_UNCORR(0)"] = RREG_ERR_ECC_UNCORR;
    header_expected["CNMP_RANK_ERR_ECC_UNCORR(15)"] = RREG_ERR_ECC_UNCORR + 15 * RREG_ERR_STRIDE;
    header_expected["CNMP_RANK_ERR_BOUNDS(0)"] = RREG_ERR_BOUNDS;
    header_expected["CNMP_RANK_ERR_BOUNDS(15)"] = RREG_ERR_BOUNDS + 15 * RREG_ERR_STRIDE;
    header_expected["CNMP_RANK_ERR_PROTOCOL(0)"] = RREG_ERR_PROTOCOL;
    header_expected["CNMP_RANK_ERR_PROTOCOL(15)"] = RREG_ERR_PROTOCOL + 15 * RREG_ERR_STRIDE;
    header_expected["CNMP_RANK_TABLE_CFG(0)"] = RREG_TABLE_CFG;
    header_expected["CNMP_RANK_TABLE_CFG(63)"] = RREG_TABLE_CFG + 63 * RREG_TABLE_STRIDE;
    header_expected["CNMP_RANK_TABLE_BASE(0)"] = RREG_TABLE_BASE;
    header_expected["CNMP_RANK_TABLE_BASE(63)"] = RREG_TABLE_BASE + 63 * RREG_TABLE_STRIDE;
    header_expected["CNMP_RANK_TABLE_ROWS(0)"] = RREG_TABLE_ROWS;
    header_expected["CNMP_RANK_TABLE_ROWS(63)"] = RREG_TABLE_ROWS + 63 * RREG_TABLE_STRIDE;
    header_expected["CNMP_RANK_TABLE_CFG_VALUE(15,4,256,16)"] =
        (1 << RREG_TABLE_VALID_BIT) | (15 << RREG_TABLE_OWNER_LSB) | (4 << RREG_TABLE_FMT_LSB) |
        (256 << RREG_TABLE_DIM_LSB) | (longint'(16) << RREG_TABLE_BURSTS_LSB);
    header_expected["CNMP_RANK_TABLE_CFG_VALUE(2,1,64,3)"] =
        (1 << RREG_TABLE_VALID_BIT) | (2 << RREG_TABLE_OWNER_LSB) | (1 << RREG_TABLE_FMT_LSB) |
        (64 << RREG_TABLE_DIM_LSB) | (longint'(3) << RREG_TABLE_BURSTS_LSB);

    // Codes
    header_expected["CNMP_OP_SUM"] = OP_SUM;
    header_expected["CNMP_OP_WSUM"] = OP_WSUM;
    header_expected["CNMP_OP_MEAN"] = OP_MEAN;
    header_expected["CNMP_FMT_FP32"] = FMT_FP32;
    header_expected["CNMP_FMT_FP16"] = FMT_FP16;
    header_expected["CNMP_FMT_BF16"] = FMT_BF16;
    header_expected["CNMP_FMT_INT8"] = FMT_INT8;
    header_expected["CNMP_FMT_INT4"] = FMT_INT4;
    header_expected["CNMP_CPL_OK"] = CPL_OK;
    header_expected["CNMP_CPL_ABORTED"] = CPL_ABORTED;
    header_expected["CNMP_CPL_DESC"] = CPL_DESC;
    header_expected["CNMP_CPL_AXI"] = CPL_AXI;
    header_expected["CNMP_CAUSE_NONE"] = CAUSE_NONE;
    header_expected["CNMP_CAUSE_BOUNDS"] = CAUSE_BOUNDS;
    header_expected["CNMP_CAUSE_OWNER"] = CAUSE_OWNER;
    header_expected["CNMP_CAUSE_ECC"] = CAUSE_ECC;
    header_expected["CNMP_CAUSE_TIMEOUT"] = CAUSE_TIMEOUT;
    header_expected["CNMP_CAUSE_AXI_RD"] = CAUSE_AXI_RD;
    header_expected["CNMP_CAUSE_AXI_WR"] = CAUSE_AXI_WR;
    header_expected["CNMP_CAUSE_OFFSETS"] = CAUSE_OFFSETS;
    header_expected["CNMP_CAUSE_BAG_LEN"] = CAUSE_BAG_LEN;
    header_expected["CNMP_CAUSE_TEARDOWN"] = CAUSE_TEARDOWN;
    header_expected["CNMP_CAUSE_DESC"] = CAUSE_DESC;
    header_expected["CNMP_CAUSE_PROTOCOL"] = CAUSE_PROTOCOL;
    header_expected["CNMP_CAUSE_LINK"] = CAUSE_LINK;
    header_expected["CNMP_CAUSE_ABORT"] = CAUSE_ABORT;

    // Descriptor and completion layouts
    desc = '0;
    desc.op = OP_WSUM;
    desc.fmt = FMT_BF16;
    desc.det = 1'b1;
    desc.table_id = 6'd63;
    desc.dim = 16'd256;
    desc.tag = 16'hBEEF;
    header_expected["CNMP_DESC_Q0(1,2,1,63,256,0xBEEF)"] = longint'(desc[63:0]);
    desc = '0;
    desc.op = OP_MEAN;
    desc.fmt = FMT_INT4;
    desc.table_id = 6'd7;
    desc.dim = 16'd16;
    desc.tag = 16'h0001;
    header_expected["CNMP_DESC_Q0(2,4,0,7,16,0x0001)"] = longint'(desc[63:0]);
    header_expected["sizeof(cnmp_desc)"] = $bits(desc_t) / 8;
    header_expected["offsetof(cnmp_desc,q0)"] = 0;
    desc = '0;
    desc.bags = '1;
    header_expected["offsetof(cnmp_desc,bags)"] = lowest_bit(desc) / 8;
    desc = '0;
    desc.idx_ptr = '1;
    header_expected["offsetof(cnmp_desc,idx_ptr)"] = lowest_bit(desc) / 8;
    desc = '0;
    desc.off_ptr = '1;
    header_expected["offsetof(cnmp_desc,off_ptr)"] = lowest_bit(desc) / 8;
    desc = '0;
    desc.wgt_ptr = '1;
    header_expected["offsetof(cnmp_desc,wgt_ptr)"] = lowest_bit(desc) / 8;
    desc = '0;
    desc.out_ptr = '1;
    header_expected["offsetof(cnmp_desc,out_ptr)"] = lowest_bit(desc) / 8;
    header_expected["sizeof(cnmp_cpl)"] = $bits(cpl_t) / 8;
    cpl = '0;
    cpl.tag = '1;
    header_expected["offsetof(cnmp_cpl,tag)"] = lowest_bit(cpl) / 8;
    cpl = '0;
    cpl.status = cpl_status_e'(4'hF);
    header_expected["offsetof(cnmp_cpl,status_cause)"] = lowest_bit(cpl) / 8;
    cpl = '0;
    cpl.desc_index = '1;
    header_expected["offsetof(cnmp_cpl,desc_index)"] = lowest_bit(cpl) / 8;
    cpl = '0;
    cpl.bags_written = '1;
    header_expected["offsetof(cnmp_cpl,bags_written)"] = lowest_bit(cpl) / 8;
    cpl = '0;
    cpl.bags_aborted = '1;
    header_expected["offsetof(cnmp_cpl,bags_aborted)"] = lowest_bit(cpl) / 8;
    cpl = '0;
    cpl.phase = 1'b1;
    header_expected["offsetof(cnmp_cpl,phase)"] = lowest_bit(cpl) / 8;
  endfunction

  function automatic bit name_char(byte c);
    return (c >= "A" && c <= "Z") || (c >= "a" && c <= "z") || (c >= "0" && c <= "9") || c == "_";
  endfunction

  // Macros defined on a header line, and enumerators (a name followed by "=").
  function automatic void header_symbols(string line, ref string symbols[$]);
    bit define;
    define = line.len() > 8 && line.substr(0, 7) == "#define ";
    for (int k = 0; k + 5 <= line.len(); k++) begin
      int stop;
      int next;
      string word;
      if (k > 0 && name_char(line[k-1])) continue;
      if (line.substr(k, k + 4) != "CNMP_") continue;
      stop = k;
      while (stop < line.len() && name_char(line[stop])) stop++;
      word = line.substr(k, stop - 1);
      next = stop;
      while (next < line.len() && (line[next] == " " || line[next] == "\t")) next++;
      if (define && k == 8 && word != "CNMP_REGS_H") symbols.push_back(word);
      else if (next < line.len() && line[next] == "=") symbols.push_back(word);
      k = stop;
    end
  endfunction

  task automatic test_header();
    string path;
    bit names[string];
    int file;
    int checked;
    int symbols;

    build_header_expected();
    checked = 0;
    for (int k = 0; k < cnmp_hdr_count(); k++) begin
      string  name;
      longint value;
      name = cnmp_hdr_name(k);
      value = cnmp_hdr_value(k);
      names[name] = 1;
      if (!header_expected.exists(name)) begin
        fail($sformatf("header entry %s has no expected value", name));
      end else if (header_expected[name] != value) begin
        fail($sformatf(
             "%s is %h in the header, %h in the package", name, value, header_expected[name]));
      end else begin
        checked++;
      end
    end
    foreach (header_expected[name]) begin
      if (!names.exists(name)) fail($sformatf("%s is not reported by the header file", name));
    end

    // Every macro and enumerator of the header must be among the checked entries.
    if (!$value$plusargs("header=%s", path)) path = "include/cnmp_regs.h";
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    symbols = 0;
    while (!$feof(
        file
    )) begin
      string line;
      string found_symbols[$];
      void'($fgets(line, file));
      header_symbols(line, found_symbols);
      foreach (found_symbols[i]) begin
        string symbol;
        bit found;
        symbol = found_symbols[i];
        symbols++;
        found = 1'b0;
        foreach (names[name]) begin
          if (name == symbol || (name.len() > symbol.len() && name.substr(
                  0, symbol.len()
              ) == {symbol, "("})) begin
            found = 1'b1;
          end
        end
        if (!found) fail($sformatf("header symbol %s is not checked", symbol));
      end
    end
    $fclose(file);
    $display("header: %0d entries checked, %0d symbols in %s", checked, symbols, path);
    if (symbols < 100) fail("too few header symbols found");
  endtask

  // MAIN
  string test_name;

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
    mg_regs_unsent_valid = 1'b0;
    mg_regs_unsent_tenant = '0;
    mg_regs_unsent_bags = '0;
    mg_regs_unsent_cause = CAUSE_NONE;
    mg_regs_stale_drop = '0;
    cp_regs_rreg_done = '0;
    cp_regs_rreg_rdata = '0;
    cp_regs_link_up = '0;
    df_regs_tenant_idle = '1;
    sp_regs_tenant_idle = '1;
    mg_regs_tenant_idle = '1;
    cp_regs_tenant_idle = '1;
    sp_regs_desc_valid = 1'b0;
    sp_regs_desc_tenant = '0;
    sp_regs_desc_slot = 1'b0;
    sp_regs_desc_index = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    model_on = test_name == "errlog" || test_name == "irq";
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "directed": begin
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
      end
      "errlog": test_errlog();
      "irq": test_irq();
      "rank_access": test_rank_random();
      "header": test_header();
      "doorbell_bursts": test_doorbell_bursts();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  localparam int WatchdogCycles = 400000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display(
        "doorbell state: wr_active %0d wr_resp %0d rd_active %0d awvalid %0d wvalid %0d arvalid %0d",
        u_dut.u_db.wr_active_q, u_dut.u_db.wr_resp_q, u_dut.u_db.rd_active_q, s_axi_db_awvalid,
        s_axi_db_wvalid, s_axi_db_arvalid);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
