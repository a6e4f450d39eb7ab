// Host registers on APB, tenant configuration, error logs and the doorbell slave.
module cnmp_host_regs
  import cnmp_pkg::*;
  import cnmp_host_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    // verilator lint_off UNUSEDSIGNAL
    // Protection and the byte offset within a register are ignored.
    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [  APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic [  APB_DATA_W-1:0] s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,
    // verilator lint_on UNUSEDSIGNAL

    // AXI4 DOORBELL SLAVE
    input  logic [            3:0] s_axi_db_awid,
    input  logic [  DB_ADDR_W-1:0] s_axi_db_awaddr,
    input  logic [            7:0] s_axi_db_awlen,
    input  logic [            2:0] s_axi_db_awsize,
    input  logic [            1:0] s_axi_db_awburst,
    input  logic                   s_axi_db_awvalid,
    output logic                   s_axi_db_awready,
    input  logic [  DB_DATA_W-1:0] s_axi_db_wdata,
    input  logic [DB_DATA_W/8-1:0] s_axi_db_wstrb,
    input  logic                   s_axi_db_wlast,
    input  logic                   s_axi_db_wvalid,
    output logic                   s_axi_db_wready,
    output logic [            3:0] s_axi_db_bid,
    output logic [            1:0] s_axi_db_bresp,
    output logic                   s_axi_db_bvalid,
    input  logic                   s_axi_db_bready,
    input  logic [            3:0] s_axi_db_arid,
    input  logic [  DB_ADDR_W-1:0] s_axi_db_araddr,
    input  logic [            7:0] s_axi_db_arlen,
    input  logic [            2:0] s_axi_db_arsize,
    input  logic [            1:0] s_axi_db_arburst,
    input  logic                   s_axi_db_arvalid,
    output logic                   s_axi_db_arready,
    output logic [            3:0] s_axi_db_rid,
    output logic [  DB_DATA_W-1:0] s_axi_db_rdata,
    output logic [            1:0] s_axi_db_rresp,
    output logic                   s_axi_db_rlast,
    output logic                   s_axi_db_rvalid,
    input  logic                   s_axi_db_rready,

    // INTERRUPT
    output logic irq,

    // CONFIGURATION
    output host_cfg_t                              regs_cfg,
    output host_tenant_cfg_t [    NUM_TENANTS-1:0] regs_tenant_cfg,
    output pattern_entry_t   [PATTERN_ENTRIES-1:0] regs_pattern,
    output host_table_t      [     NUM_TABLES-1:0] regs_tables,

    // RINGS
    output logic [NUM_TENANTS-1:0][31:0] regs_df_sq_tail,
    input  logic [NUM_TENANTS-1:0][31:0] df_regs_sq_head,
    input  logic [NUM_TENANTS-1:0][31:0] mg_regs_cq_tail,

    // ERRORS AND COUNTERS
    input logic                     mg_regs_err_valid,
    input host_err_t                mg_regs_err,
    input logic                     df_regs_err_valid,
    input host_err_t                df_regs_err,
    input logic                     mg_regs_cpl_valid,
    input logic      [TENANT_W-1:0] mg_regs_cpl_tenant,
    input logic                     mg_regs_bag_done_valid,
    input logic                     mg_regs_bag_abort_valid,
    input logic      [TENANT_W-1:0] mg_regs_bag_tenant,
    input logic                     mg_regs_unsent_valid,
    input logic      [TENANT_W-1:0] mg_regs_unsent_tenant,
    input logic      [        31:0] mg_regs_unsent_bags,
    input cause_e                   mg_regs_unsent_cause,
    input logic      [         2:0] mg_regs_stale_drop,
    input logic                     sp_regs_desc_valid,
    input logic      [TENANT_W-1:0] sp_regs_desc_tenant,
    input logic                     sp_regs_desc_slot,
    input logic      [        31:0] sp_regs_desc_index,

    // RANK REGISTER ACCESS
    output logic                                           regs_cp_rreg_valid,
    output logic [      DEST_W-1:0]                        regs_cp_rreg_dest,
    output logic                                           regs_cp_rreg_write,
    output logic [  REG_ADDR_W-1:0]                        regs_cp_rreg_addr,
    output logic [  REG_DATA_W-1:0]                        regs_cp_rreg_wdata,
    input  logic [NUM_CHANNELS-1:0]                        cp_regs_rreg_done,
    input  logic [NUM_CHANNELS-1:0][       REG_DATA_W-1:0] cp_regs_rreg_rdata,
    input  logic [NUM_CHANNELS-1:0][RANKS_PER_CHANNEL-1:0] cp_regs_link_up,

    // TENANT IDLE
    input logic [ NUM_TENANTS-1:0]                  df_regs_tenant_idle,
    input logic [ NUM_TENANTS-1:0]                  sp_regs_tenant_idle,
    input logic [ NUM_TENANTS-1:0]                  mg_regs_tenant_idle,
    input logic [NUM_CHANNELS-1:0][NUM_TENANTS-1:0] cp_regs_tenant_idle
);

  localparam int PatternShift = $clog2(HREG_PATTERN_STRIDE);
  localparam int TableShift = $clog2(HREG_HTABLE_STRIDE);
  localparam int TenantShift = $clog2(HREG_TENANT_STRIDE);
  localparam hreg_addr_t TableMapOffset = HREG_HTABLE_MAP - HREG_HTABLE_CFG;
  localparam logic [15:0] PollIntervalReset = 16'd16;
  localparam logic [WEIGHT_W-1:0] WeightReset = WEIGHT_W'(1);
  localparam int SettleCycles = 3;  // idle bits sampled this long after a teardown request
  localparam int SettleW = 2;

  // STATE
  host_cfg_t cfg_q;
  host_tenant_cfg_t [NUM_TENANTS-1:0] tcfg_q;
  pattern_entry_t [PATTERN_ENTRIES-1:0] pattern_q;
  host_table_t [NUM_TABLES-1:0] tables_q;
  logic [NUM_TENANTS-1:0] td_done_q;
  logic [NUM_TENANTS-1:0][SettleW-1:0] td_settle_q;
  logic [31:0] irq_enable_q;
  logic [31:0] rd_data_q;

  logic rreg_busy_q;
  logic rreg_valid_q;
  logic [DEST_W-1:0] rreg_dest_q;
  logic rreg_write_q;
  logic [REG_ADDR_W-1:0] rreg_addr_q;
  logic [REG_DATA_W-1:0] rreg_wdata_q;
  logic [REG_DATA_W-1:0] rreg_rdata_q;

  logic [NUM_TENANTS-1:0][31:0] db_regs_sq_tail;
  hreg_log_t [NUM_TENANTS-1:0] log_tenant;
  logic [31:0] log_irq_status;
  logic [31:0] log_stale_drops;

  // DECODE
  hreg_addr_t apb_addr;
  // verilator lint_off UNUSEDSIGNAL
  // Only the index and word bits of an offset are used.
  hreg_addr_t pattern_offset;
  hreg_addr_t table_offset;
  hreg_addr_t tenant_offset;
  // verilator lint_on UNUSEDSIGNAL
  logic global_hit;
  logic pattern_hit;
  logic table_hit;
  logic tenant_hit;
  logic [PATTERN_W-1:0] pattern_idx;
  logic [TABLE_W-1:0] table_idx;
  logic table_map;
  logic [TENANT_W-1:0] tenant_idx;
  hreg_page_t tenant_page;
  logic apb_setup;
  logic apb_write;
  logic [31:0] byte_mask;
  logic [31:0] write_value;
  logic [31:0] write_ones;
  logic [31:0] rd_value;

  assign apb_setup = s_apb_psel && !s_apb_penable;
  assign apb_write = s_apb_psel && s_apb_penable && s_apb_pwrite;
  assign apb_addr = {s_apb_paddr[HREG_ADDR_W-1:2], 2'b00};

  assign global_hit = apb_addr < HREG_GLOBAL_END;
  assign pattern_hit = apb_addr >= HREG_PATTERN && apb_addr < HREG_PATTERN_END;
  assign table_hit = apb_addr >= HREG_HTABLE_CFG && apb_addr < HREG_HTABLE_END;
  assign tenant_hit = apb_addr >= HREG_TENANT && apb_addr < HREG_TENANT_END;

  assign pattern_offset = apb_addr - HREG_PATTERN;
  assign table_offset = apb_addr - HREG_HTABLE_CFG;
  assign tenant_offset = apb_addr - HREG_TENANT;
  assign pattern_idx = pattern_offset[PatternShift+:PATTERN_W];
  assign table_idx = table_offset[TableShift+:TABLE_W];
  assign table_map = table_offset[TableShift-1:0] == TableMapOffset[TableShift-1:0];
  assign tenant_idx = tenant_offset[TenantShift+:TENANT_W];
  assign tenant_page = tenant_offset[HREG_PAGE_W-1:0];

  // Writes merge the strobed bytes into the value read in the setup cycle.
  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{s_apb_pstrb[b]}};
    end
  end

  assign write_value = (s_apb_pwdata & byte_mask) | (rd_data_q & ~byte_mask);
  assign write_ones  = s_apb_pwdata & byte_mask;

  // STATUS
  logic [NUM_TENANTS-1:0] tenant_idle;
  logic all_idle;
  logic link_up;

  always_comb begin
    link_up = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cfg_q.channel_mask[c]) begin
        link_up = link_up && cp_regs_link_up[c][0] &&
            (!cfg_q.second_rank_mask[c] || cp_regs_link_up[c][1]);
      end
    end
    // The ports report a tenant idle only once its abort tenant has been answered, so
    // their flags count only while the tenant is being torn down.
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_idle[t] = df_regs_tenant_idle[t] && sp_regs_tenant_idle[t] && mg_regs_tenant_idle[t];
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        tenant_idle[t] = tenant_idle[t] && (!tcfg_q[t].teardown || cp_regs_tenant_idle[c][t]);
      end
    end
  end

  assign all_idle = &tenant_idle;

  // READ DATA
  function automatic logic [31:0] global_read(
      input hreg_addr_t addr, input host_cfg_t cfg, input logic idle, input logic up,
      input logic [31:0] irq_status, input logic [31:0] irq_enable, input logic busy,
      input logic write, input logic [DEST_W-1:0] dest, input logic [REG_ADDR_W-1:0] raddr,
      input logic [REG_DATA_W-1:0] wdata, input logic [REG_DATA_W-1:0] rdata,
      input logic [31:0] stale_drops);
    global_read = '0;
    case (addr)
      HREG_CTRL: global_read[HREG_CTRL_ENABLE_BIT] = cfg.enable;
      HREG_STATUS: begin
        global_read[HREG_STATUS_IDLE_BIT] = idle;
        global_read[HREG_STATUS_LINK_UP_BIT] = up;
      end
      HREG_IRQ_STATUS: global_read = irq_status;
      HREG_IRQ_ENABLE: global_read = irq_enable;
      HREG_POLL_INTERVAL: global_read[HREG_POLL_INTERVAL_W-1:0] = cfg.poll_interval;
      HREG_TIMEOUT: global_read = cfg.timeout;
      HREG_CHANNEL_MASK: begin
        global_read[HREG_CHANNEL_MASK_LSB+:HREG_CHANNEL_MASK_W] = cfg.channel_mask;
        global_read[HREG_SECOND_RANK_LSB+:HREG_CHANNEL_MASK_W]  = cfg.second_rank_mask;
      end
      HREG_RANK_REG_CTRL: begin
        global_read[HREG_RANK_REG_DEST_LSB+:HREG_RANK_REG_DEST_W] = dest;
        global_read[HREG_RANK_REG_WRITE_BIT] = write;
        global_read[HREG_RANK_REG_BUSY_BIT] = busy;
      end
      HREG_RANK_REG_ADDR: global_read[HREG_RANK_REG_ADDR_W-1:0] = raddr;
      HREG_RANK_REG_WDATA: global_read = wdata;
      HREG_RANK_REG_RDATA: global_read = rdata;
      HREG_STALE_DROPS: global_read = stale_drops;
      default: global_read = '0;
    endcase
  endfunction

  function automatic logic [31:0] pattern_read(input pattern_entry_t entry);
    pattern_read = '0;
    pattern_read[HREG_PATTERN_VALID_BIT] = entry.valid;
    pattern_read[HREG_PATTERN_CHANNEL_LSB+:HREG_PATTERN_CHANNEL_W] = entry.channel;
    pattern_read[HREG_PATTERN_RANK_BIT] = entry.rank;
    pattern_read[HREG_PATTERN_ORDINAL_LSB+:HREG_PATTERN_ORDINAL_W] = entry.ordinal;
    pattern_read[HREG_PATTERN_COUNT_LSB+:HREG_PATTERN_COUNT_W] = entry.count;
  endfunction

  function automatic logic [31:0] table_read(input host_table_t table_desc, input logic map);
    table_read = '0;
    if (map) begin
      table_read[HREG_HTABLE_BASE_LSB+:HREG_HTABLE_BASE_W] = table_desc.pattern_base;
      table_read[HREG_HTABLE_LOG2_LSB+:HREG_HTABLE_LOG2_W] = table_desc.pattern_log2;
    end else begin
      table_read[HREG_HTABLE_VALID_BIT] = table_desc.valid;
      table_read[HREG_HTABLE_OWNER_LSB+:HREG_HTABLE_OWNER_W] = table_desc.owner;
      table_read[HREG_HTABLE_FMT_LSB+:HREG_HTABLE_FMT_W] = table_desc.fmt;
      table_read[HREG_HTABLE_DIM_LSB+:HREG_HTABLE_DIM_W] = table_desc.dim;
    end
  endfunction

  function automatic logic [31:0] tenant_read(
      input host_tenant_cfg_t tcfg, input hreg_log_t log, input logic done, input logic idle,
      input logic [31:0] sq_head, input logic [31:0] sq_tail, input logic [31:0] cq_tail,
      input hreg_page_t page);
    tenant_read = '0;
    case (page)
      HREG_TCFG: begin
        tenant_read[HREG_TCFG_ENABLE_BIT] = tcfg.enable;
        tenant_read[HREG_TCFG_TEARDOWN_BIT] = tcfg.teardown;
        tenant_read[HREG_TCFG_WEIGHT_LSB+:HREG_TCFG_WEIGHT_W] = tcfg.weight;
      end
      HREG_TSTATUS: begin
        tenant_read[HREG_TSTATUS_DONE_BIT] = done;
        tenant_read[HREG_TSTATUS_IDLE_BIT] = idle;
      end
      HREG_MERGE_QUOTA: tenant_read[HREG_MERGE_QUOTA_W-1:0] = tcfg.merge_quota;
      HREG_RANK_QUOTA: tenant_read[HREG_RANK_QUOTA_W-1:0] = tcfg.rank_quota;
      HREG_MBX_CREDITS: tenant_read[HREG_MBX_CREDITS_W-1:0] = tcfg.mbx_credits;
      HREG_PREFETCH: begin
        tenant_read[HREG_PREFETCH_BASE_LSB+:HREG_PREFETCH_W] = tcfg.pf_base;
        tenant_read[HREG_PREFETCH_SIZE_LSB+:HREG_PREFETCH_W] = tcfg.pf_size;
      end
      HREG_AXI_RD_CAP: tenant_read[HREG_AXI_RD_CAP_W-1:0] = tcfg.axi_rd_cap;
      HREG_SQ_BASE_LO: tenant_read = tcfg.sq_base[31:0];
      HREG_SQ_BASE_HI: tenant_read = tcfg.sq_base[63:32];
      HREG_SQ_LOG2: tenant_read[HREG_RING_LOG2_W-1:0] = tcfg.sq_log2;
      HREG_SQ_HEAD: tenant_read = sq_head;
      HREG_SQ_TAIL: tenant_read = sq_tail;
      HREG_CQ_BASE_LO: tenant_read = tcfg.cq_base[31:0];
      HREG_CQ_BASE_HI: tenant_read = tcfg.cq_base[63:32];
      HREG_CQ_LOG2: tenant_read[HREG_RING_LOG2_W-1:0] = tcfg.cq_log2;
      HREG_CQ_HEAD: tenant_read = tcfg.cq_head;
      HREG_CQ_TAIL: tenant_read = cq_tail;
      HREG_ERR_COUNT: tenant_read = log.count;
      HREG_ERR_LAST: begin
        tenant_read[HREG_ERR_LAST_CAUSE_LSB+:HREG_ERR_LAST_CAUSE_W] = log.cause;
        tenant_read[HREG_ERR_LAST_SLOT_LSB+:HREG_ERR_LAST_SLOT_W] = log.slot;
        tenant_read[HREG_ERR_LAST_BAG_LSB+:HREG_ERR_LAST_BAG_W] = log.bag;
      end
      HREG_ERR_CAUSES: tenant_read[HREG_ERR_CAUSES_W-1:0] = log.causes;
      HREG_ERR_DESC: tenant_read = log.desc_index;
      HREG_ERR_INFO: begin
        tenant_read[HREG_ERR_INFO_DEST_LSB+:HREG_ERR_INFO_DEST_W] = log.dest;
        tenant_read[HREG_ERR_INFO_DEST_VALID_BIT] = log.dest_valid;
        tenant_read[HREG_ERR_INFO_DESC_VALID_BIT] = log.desc_valid;
        tenant_read[HREG_ERR_INFO_BAG_VALID_BIT] = log.bag_valid;
      end
      HREG_BAGS_DONE: tenant_read = log.bags_done;
      HREG_BAGS_ABORTED: tenant_read = log.bags_aborted;
      default: tenant_read = '0;
    endcase
  endfunction

  always_comb begin
    rd_value = '0;
    if (global_hit) begin
      rd_value = global_read(
        apb_addr,
        cfg_q,
        all_idle,
        link_up,
        log_irq_status,
        irq_enable_q,
        rreg_busy_q,
        rreg_write_q,
        rreg_dest_q,
        rreg_addr_q,
        rreg_wdata_q,
        rreg_rdata_q,
        log_stale_drops
      );
    end else if (pattern_hit) begin
      rd_value = pattern_read(pattern_q[pattern_idx]);
    end else if (table_hit) begin
      rd_value = table_read(tables_q[table_idx], table_map);
    end else if (tenant_hit) begin
      rd_value = tenant_read(
        tcfg_q[tenant_idx],
        log_tenant[tenant_idx],
        td_done_q[tenant_idx],
        tenant_idle[tenant_idx],
        df_regs_sq_head[tenant_idx],
        db_regs_sq_tail[tenant_idx],
        mg_regs_cq_tail[tenant_idx],
        tenant_page
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= '0;
    end else if (apb_setup) begin
      rd_data_q <= rd_value;
    end
  end

  assign s_apb_prdata  = rd_data_q;
  assign s_apb_pready  = 1'b1;
  assign s_apb_pslverr = 1'b0;

  // GLOBAL REGISTERS
  logic global_write;
  logic pattern_write;
  logic table_write;
  logic tenant_write;

  assign global_write  = apb_write && global_hit;
  assign pattern_write = apb_write && pattern_hit;
  assign table_write   = apb_write && table_hit;
  assign tenant_write  = apb_write && tenant_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      cfg_q.poll_interval <= PollIntervalReset;
      irq_enable_q <= '0;
    end else if (global_write) begin
      case (apb_addr)
        HREG_CTRL: cfg_q.enable <= write_value[HREG_CTRL_ENABLE_BIT];
        HREG_IRQ_ENABLE: irq_enable_q <= write_value;
        HREG_POLL_INTERVAL: cfg_q.poll_interval <= write_value[HREG_POLL_INTERVAL_W-1:0];
        HREG_TIMEOUT: cfg_q.timeout <= write_value;
        HREG_CHANNEL_MASK: begin
          cfg_q.channel_mask <= write_value[HREG_CHANNEL_MASK_LSB+:HREG_CHANNEL_MASK_W];
          cfg_q.second_rank_mask <= write_value[HREG_SECOND_RANK_LSB+:HREG_CHANNEL_MASK_W];
        end
        default: begin
        end
      endcase
    end
  end

  // RANK REGISTER ACCESS
  // A destination past the last channel finishes at once with data 0, as an unpopulated
  // rank does at its port, so busy never sticks.
  logic [DEST_W-2:0] rreg_channel;
  logic rreg_absent;
  logic rreg_done;
  logic rreg_go;

  assign rreg_channel = rreg_dest_q[DEST_W-1:1];
  assign rreg_absent = int'(rreg_channel) >= NUM_CHANNELS;
  assign rreg_done = rreg_busy_q && !rreg_valid_q && (rreg_absent || cp_regs_rreg_done[rreg_channel]);
  assign rreg_go = s_apb_pstrb[HREG_RANK_REG_GO_BIT/8] && s_apb_pwdata[HREG_RANK_REG_GO_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rreg_busy_q  <= 1'b0;
      rreg_valid_q <= 1'b0;
      rreg_dest_q  <= '0;
      rreg_write_q <= 1'b0;
      rreg_addr_q  <= '0;
      rreg_wdata_q <= '0;
      rreg_rdata_q <= '0;
    end else begin
      rreg_valid_q <= 1'b0;
      if (global_write && !rreg_busy_q) begin
        case (apb_addr)
          HREG_RANK_REG_CTRL: begin
            rreg_dest_q  <= write_value[HREG_RANK_REG_DEST_LSB+:HREG_RANK_REG_DEST_W];
            rreg_write_q <= write_value[HREG_RANK_REG_WRITE_BIT];
            if (rreg_go) begin
              rreg_busy_q  <= 1'b1;
              rreg_valid_q <= 1'b1;
            end
          end
          HREG_RANK_REG_ADDR:  rreg_addr_q <= write_value[HREG_RANK_REG_ADDR_W-1:0];
          HREG_RANK_REG_WDATA: rreg_wdata_q <= write_value;
          default: begin
          end
        endcase
      end
      if (rreg_done) begin
        rreg_busy_q <= 1'b0;
        if (!rreg_write_q) begin
          rreg_rdata_q <= rreg_absent ? '0 : cp_regs_rreg_rdata[rreg_channel];
        end
      end
    end
  end

  assign regs_cp_rreg_valid = rreg_valid_q;
  assign regs_cp_rreg_dest  = rreg_dest_q;
  assign regs_cp_rreg_write = rreg_write_q;
  assign regs_cp_rreg_addr  = rreg_addr_q;
  assign regs_cp_rreg_wdata = rreg_wdata_q;

  // INTERLEAVE AND TABLES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_q <= '0;
    end else if (pattern_write) begin
      pattern_q[pattern_idx].valid <= write_value[HREG_PATTERN_VALID_BIT];
      pattern_q[pattern_idx].channel <= write_value[HREG_PATTERN_CHANNEL_LSB+:HREG_PATTERN_CHANNEL_W];
      pattern_q[pattern_idx].rank <= write_value[HREG_PATTERN_RANK_BIT];
      pattern_q[pattern_idx].ordinal <= write_value[HREG_PATTERN_ORDINAL_LSB+:HREG_PATTERN_ORDINAL_W];
      pattern_q[pattern_idx].count <= write_value[HREG_PATTERN_COUNT_LSB+:HREG_PATTERN_COUNT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tables_q <= '0;
    end else if (table_write) begin
      if (table_map) begin
        tables_q[table_idx].pattern_base <= write_value[HREG_HTABLE_BASE_LSB+:HREG_HTABLE_BASE_W];
        tables_q[table_idx].pattern_log2 <= write_value[HREG_HTABLE_LOG2_LSB+:HREG_HTABLE_LOG2_W];
      end else begin
        tables_q[table_idx].valid <= write_value[HREG_HTABLE_VALID_BIT];
        tables_q[table_idx].owner <= write_value[HREG_HTABLE_OWNER_LSB+:HREG_HTABLE_OWNER_W];
        tables_q[table_idx].fmt   <= fmt_e'(write_value[HREG_HTABLE_FMT_LSB+:HREG_HTABLE_FMT_W]);
        tables_q[table_idx].dim   <= write_value[HREG_HTABLE_DIM_LSB+:HREG_HTABLE_DIM_W];
      end
    end
  end

  // TENANT CONFIGURATION
  // A teardown request is cleared by a TCFG write only once the teardown is done.
  logic teardown_set;
  logic teardown_strobe;

  assign teardown_strobe = s_apb_pstrb[HREG_TCFG_TEARDOWN_BIT/8];
  assign teardown_set = teardown_strobe && s_apb_pwdata[HREG_TCFG_TEARDOWN_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcfg_q <= '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tcfg_q[t].weight <= WeightReset;
      end
    end else if (tenant_write) begin
      case (tenant_page)
        HREG_TCFG: begin
          tcfg_q[tenant_idx].enable <= write_value[HREG_TCFG_ENABLE_BIT];
          tcfg_q[tenant_idx].weight <= write_value[HREG_TCFG_WEIGHT_LSB+:HREG_TCFG_WEIGHT_W];
          if (teardown_set) begin
            tcfg_q[tenant_idx].teardown <= 1'b1;
          end else if (teardown_strobe && td_done_q[tenant_idx]) begin
            tcfg_q[tenant_idx].teardown <= 1'b0;
          end
        end
        HREG_MERGE_QUOTA: tcfg_q[tenant_idx].merge_quota <= write_value[HREG_MERGE_QUOTA_W-1:0];
        HREG_RANK_QUOTA: tcfg_q[tenant_idx].rank_quota <= write_value[HREG_RANK_QUOTA_W-1:0];
        HREG_MBX_CREDITS: tcfg_q[tenant_idx].mbx_credits <= write_value[HREG_MBX_CREDITS_W-1:0];
        HREG_PREFETCH: begin
          tcfg_q[tenant_idx].pf_base <= write_value[HREG_PREFETCH_BASE_LSB+:HREG_PREFETCH_W];
          tcfg_q[tenant_idx].pf_size <= write_value[HREG_PREFETCH_SIZE_LSB+:HREG_PREFETCH_W];
        end
        HREG_AXI_RD_CAP: tcfg_q[tenant_idx].axi_rd_cap <= write_value[HREG_AXI_RD_CAP_W-1:0];
        HREG_SQ_BASE_LO: tcfg_q[tenant_idx].sq_base[31:0] <= write_value;
        HREG_SQ_BASE_HI: tcfg_q[tenant_idx].sq_base[63:32] <= write_value;
        HREG_SQ_LOG2: tcfg_q[tenant_idx].sq_log2 <= write_value[HREG_RING_LOG2_W-1:0];
        HREG_CQ_BASE_LO: tcfg_q[tenant_idx].cq_base[31:0] <= write_value;
        HREG_CQ_BASE_HI: tcfg_q[tenant_idx].cq_base[63:32] <= write_value;
        HREG_CQ_LOG2: tcfg_q[tenant_idx].cq_log2 <= write_value[HREG_RING_LOG2_W-1:0];
        HREG_CQ_HEAD: tcfg_q[tenant_idx].cq_head <= write_value;
        default: begin
        end
      endcase
    end
  end

  // TEARDOWN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      td_done_q   <= '0;
      td_settle_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (!tcfg_q[t].teardown) begin
          td_done_q[t]   <= 1'b0;
          td_settle_q[t] <= '0;
        end else begin
          if (int'(td_settle_q[t]) < SettleCycles) begin
            td_settle_q[t] <= td_settle_q[t] + 1'b1;
          end else if (tenant_idle[t]) begin
            td_done_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // ERROR LOG AND COUNTERS
  logic log_irq_clear_valid;
  logic log_causes_clear_valid;

  assign log_irq_clear_valid = global_write && apb_addr == HREG_IRQ_STATUS;
  assign log_causes_clear_valid = tenant_write && tenant_page == HREG_ERR_CAUSES;

  cnmp_host_regs_log u_log (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .log_irq_clear_valid    (log_irq_clear_valid),
      .log_irq_clear          (write_ones),
      .log_irq_enable         (irq_enable_q),
      .log_causes_clear_valid (log_causes_clear_valid),
      .log_causes_clear_tenant(tenant_idx),
      .log_causes_clear       (write_ones[HREG_ERR_CAUSES_W-1:0]),
      .df_regs_err_valid      (df_regs_err_valid),
      .df_regs_err            (df_regs_err),
      .mg_regs_err_valid      (mg_regs_err_valid),
      .mg_regs_err            (mg_regs_err),
      .sp_regs_desc_valid     (sp_regs_desc_valid),
      .sp_regs_desc_tenant    (sp_regs_desc_tenant),
      .sp_regs_desc_slot      (sp_regs_desc_slot),
      .sp_regs_desc_index     (sp_regs_desc_index),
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
      .log_tenant             (log_tenant),
      .log_irq_status         (log_irq_status),
      .log_stale_drops        (log_stale_drops),
      .irq                    (irq)
  );

  // OUTPUTS
  assign regs_cfg = cfg_q;
  assign regs_tenant_cfg = tcfg_q;
  assign regs_pattern = pattern_q;
  assign regs_tables = tables_q;
  assign regs_df_sq_tail = db_regs_sq_tail;

  // DOORBELL
  cnmp_host_regs_db u_db (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axi_db_awid   (s_axi_db_awid),
      .s_axi_db_awaddr (s_axi_db_awaddr),
      .s_axi_db_awlen  (s_axi_db_awlen),
      .s_axi_db_awsize (s_axi_db_awsize),
      .s_axi_db_awburst(s_axi_db_awburst),
      .s_axi_db_awvalid(s_axi_db_awvalid),
      .s_axi_db_awready(s_axi_db_awready),
      .s_axi_db_wdata  (s_axi_db_wdata),
      .s_axi_db_wstrb  (s_axi_db_wstrb),
      .s_axi_db_wlast  (s_axi_db_wlast),
      .s_axi_db_wvalid (s_axi_db_wvalid),
      .s_axi_db_wready (s_axi_db_wready),
      .s_axi_db_bid    (s_axi_db_bid),
      .s_axi_db_bresp  (s_axi_db_bresp),
      .s_axi_db_bvalid (s_axi_db_bvalid),
      .s_axi_db_bready (s_axi_db_bready),
      .s_axi_db_arid   (s_axi_db_arid),
      .s_axi_db_araddr (s_axi_db_araddr),
      .s_axi_db_arlen  (s_axi_db_arlen),
      .s_axi_db_arsize (s_axi_db_arsize),
      .s_axi_db_arburst(s_axi_db_arburst),
      .s_axi_db_arvalid(s_axi_db_arvalid),
      .s_axi_db_arready(s_axi_db_arready),
      .s_axi_db_rid    (s_axi_db_rid),
      .s_axi_db_rdata  (s_axi_db_rdata),
      .s_axi_db_rresp  (s_axi_db_rresp),
      .s_axi_db_rlast  (s_axi_db_rlast),
      .s_axi_db_rvalid (s_axi_db_rvalid),
      .s_axi_db_rready (s_axi_db_rready),
      .db_regs_sq_tail (db_regs_sq_tail)
  );

endmodule
