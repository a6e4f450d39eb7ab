// Host registers on APB, tenant configuration, error logs and the doorbell slave.
module cnmp_host_regs
  import cnmp_pkg::*;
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
    input logic      [         2:0] mg_regs_stale_drop,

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

  // ADDRESS MAP
  localparam logic [3:0] AreaGlobal = 4'h0;
  localparam logic [3:0] AreaTenant = 4'h1;
  localparam logic [1:0] BlockGlobal = 2'd0;
  localparam logic [1:0] BlockPattern = 2'd1;
  localparam logic [1:0] BlockTable = 2'd2;

  typedef enum logic [7:0] {
    G_CTRL           = 8'd0,
    G_STATUS         = 8'd1,
    G_IRQ_STATUS     = 8'd2,
    G_IRQ_ENABLE     = 8'd3,
    G_POLL_INTERVAL  = 8'd4,
    G_TIMEOUT        = 8'd5,
    G_CHANNEL_MASK   = 8'd6,
    G_RANK_REG_CTRL  = 8'd7,
    G_RANK_REG_ADDR  = 8'd8,
    G_RANK_REG_WDATA = 8'd9,
    G_RANK_REG_RDATA = 8'd10,
    G_STALE_DROPS    = 8'd11
  } global_reg_e;

  typedef enum logic [5:0] {
    T_TCFG         = 6'd0,
    T_TSTATUS      = 6'd1,
    T_MERGE_QUOTA  = 6'd2,
    T_RANK_QUOTA   = 6'd3,
    T_MBX_CREDITS  = 6'd4,
    T_PREFETCH     = 6'd5,
    T_AXI_RD_CAP   = 6'd6,
    T_SQ_BASE_LO   = 6'd8,
    T_SQ_BASE_HI   = 6'd9,
    T_SQ_LOG2      = 6'd10,
    T_SQ_HEAD      = 6'd11,
    T_SQ_TAIL      = 6'd12,
    T_CQ_BASE_LO   = 6'd16,
    T_CQ_BASE_HI   = 6'd17,
    T_CQ_LOG2      = 6'd18,
    T_CQ_HEAD      = 6'd19,
    T_CQ_TAIL      = 6'd20,
    T_ERR_COUNT    = 6'd24,
    T_ERR_LAST     = 6'd25,
    T_ERR_CAUSES   = 6'd26,
    T_BAGS_DONE    = 6'd28,
    T_BAGS_ABORTED = 6'd29
  } tenant_reg_e;

  localparam logic [15:0] PollIntervalReset = 16'd16;
  localparam logic [WEIGHT_W-1:0] WeightReset = WEIGHT_W'(1);
  localparam int SettleCycles = 3;  // idle bits sampled this long after a teardown request
  localparam int SettleW = 2;

  typedef struct packed {
    logic [31:0] count;
    logic [31:0] last;
    logic [15:0] causes;
    logic [31:0] bags_done;
    logic [31:0] bags_aborted;
  } tenant_log_t;

  // STATE
  host_cfg_t cfg_q;
  host_tenant_cfg_t [NUM_TENANTS-1:0] tcfg_q;
  pattern_entry_t [PATTERN_ENTRIES-1:0] pattern_q;
  host_table_t [NUM_TABLES-1:0] tables_q;
  tenant_log_t [NUM_TENANTS-1:0] log_q;
  logic [NUM_TENANTS-1:0] td_done_q;
  logic [NUM_TENANTS-1:0][SettleW-1:0] td_settle_q;
  logic [31:0] irq_status_q;
  logic [31:0] irq_enable_q;
  logic [31:0] stale_drops_q;
  logic [31:0] rd_data_q;
  logic irq_q;

  logic rreg_busy_q;
  logic rreg_valid_q;
  logic [DEST_W-1:0] rreg_dest_q;
  logic rreg_write_q;
  logic [REG_ADDR_W-1:0] rreg_addr_q;
  logic [REG_DATA_W-1:0] rreg_wdata_q;
  logic [REG_DATA_W-1:0] rreg_rdata_q;

  logic [NUM_TENANTS-1:0][31:0] db_regs_sq_tail;

  // DECODE
  logic apb_setup;
  logic apb_write;
  logic [3:0] area;
  logic [1:0] block;
  logic [7:0] global_word;
  logic [PATTERN_W-1:0] pattern_idx;
  logic [TABLE_W-1:0] table_idx;
  logic table_map;
  logic [TENANT_W-1:0] tenant_idx;
  logic [5:0] tenant_word;
  logic [31:0] byte_mask;
  logic [31:0] write_value;
  logic [31:0] write_ones;
  logic [31:0] rd_value;

  logic [NUM_TENANTS-1:0] tenant_idle;
  logic all_idle;
  logic link_up;
  logic [3:0] rreg_channel;
  logic rreg_done;

  assign apb_setup = s_apb_psel && !s_apb_penable;
  assign apb_write = s_apb_psel && s_apb_penable && s_apb_pwrite;
  assign area = s_apb_paddr[15:12];
  assign block = s_apb_paddr[11:10];
  assign global_word = s_apb_paddr[9:2];
  assign pattern_idx = s_apb_paddr[9:2];
  assign table_idx = s_apb_paddr[8:3];
  assign table_map = s_apb_paddr[2];
  assign tenant_idx = s_apb_paddr[11:8];
  assign tenant_word = s_apb_paddr[7:2];

  // Writes merge the strobed bytes into the value read in the setup cycle.
  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{s_apb_pstrb[b]}};
    end
  end

  assign write_value = (s_apb_pwdata & byte_mask) | (rd_data_q & ~byte_mask);
  assign write_ones  = s_apb_pwdata & byte_mask;

  // STATUS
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
  function automatic logic [31:0] tenant_read(
      input host_tenant_cfg_t tcfg, input tenant_log_t log, input logic done, input logic idle,
      input logic [31:0] sq_head, input logic [31:0] sq_tail, input logic [31:0] cq_tail,
      input logic [5:0] word);
    tenant_read = '0;
    case (word)
      T_TCFG: tenant_read = {24'd0, tcfg.weight, 2'd0, tcfg.teardown, tcfg.enable};
      T_TSTATUS: tenant_read = {30'd0, idle, done};
      T_MERGE_QUOTA: tenant_read = 32'(tcfg.merge_quota);
      T_RANK_QUOTA: tenant_read = 32'(tcfg.rank_quota);
      T_MBX_CREDITS: tenant_read = 32'(tcfg.mbx_credits);
      T_PREFETCH: tenant_read = {7'd0, tcfg.pf_size, 7'd0, tcfg.pf_base};
      T_AXI_RD_CAP: tenant_read = 32'(tcfg.axi_rd_cap);
      T_SQ_BASE_LO: tenant_read = tcfg.sq_base[31:0];
      T_SQ_BASE_HI: tenant_read = tcfg.sq_base[63:32];
      T_SQ_LOG2: tenant_read = 32'(tcfg.sq_log2);
      T_SQ_HEAD: tenant_read = sq_head;
      T_SQ_TAIL: tenant_read = sq_tail;
      T_CQ_BASE_LO: tenant_read = tcfg.cq_base[31:0];
      T_CQ_BASE_HI: tenant_read = tcfg.cq_base[63:32];
      T_CQ_LOG2: tenant_read = 32'(tcfg.cq_log2);
      T_CQ_HEAD: tenant_read = tcfg.cq_head;
      T_CQ_TAIL: tenant_read = cq_tail;
      T_ERR_COUNT: tenant_read = log.count;
      T_ERR_LAST: tenant_read = log.last;
      T_ERR_CAUSES: tenant_read = 32'(log.causes);
      T_BAGS_DONE: tenant_read = log.bags_done;
      T_BAGS_ABORTED: tenant_read = log.bags_aborted;
      default: tenant_read = '0;
    endcase
  endfunction

  always_comb begin
    pattern_entry_t entry;
    host_table_t table_desc;
    entry = pattern_q[pattern_idx];
    table_desc = tables_q[table_idx];
    rd_value = '0;
    if (area == AreaGlobal) begin
      case (block)
        BlockGlobal: begin
          case (global_word)
            G_CTRL: rd_value = {31'd0, cfg_q.enable};
            G_STATUS: rd_value = {30'd0, link_up, all_idle};
            G_IRQ_STATUS: rd_value = irq_status_q;
            G_IRQ_ENABLE: rd_value = irq_enable_q;
            G_POLL_INTERVAL: rd_value = {16'd0, cfg_q.poll_interval};
            G_TIMEOUT: rd_value = cfg_q.timeout;
            G_CHANNEL_MASK: rd_value = {8'd0, cfg_q.second_rank_mask, cfg_q.channel_mask};
            G_RANK_REG_CTRL: rd_value = {rreg_busy_q, 22'd0, rreg_write_q, 3'd0, rreg_dest_q};
            G_RANK_REG_ADDR: rd_value = {16'd0, rreg_addr_q};
            G_RANK_REG_WDATA: rd_value = rreg_wdata_q;
            G_RANK_REG_RDATA: rd_value = rreg_rdata_q;
            G_STALE_DROPS: rd_value = stale_drops_q;
            default: rd_value = '0;
          endcase
        end
        BlockPattern: begin
          rd_value = {
            7'd0, entry.count, entry.ordinal, 2'd0, entry.rank, entry.channel, entry.valid
          };
        end
        BlockTable: begin
          if (s_apb_paddr[9]) begin
            rd_value = '0;
          end else if (table_map) begin
            rd_value = {20'd0, table_desc.pattern_log2, table_desc.pattern_base};
          end else begin
            rd_value = {
              7'd0, table_desc.dim, 4'd0, table_desc.fmt, table_desc.owner, 3'd0, table_desc.valid
            };
          end
        end
        default: rd_value = '0;
      endcase
    end else if (area == AreaTenant) begin
      rd_value = tenant_read(
        tcfg_q[tenant_idx],
        log_q[tenant_idx],
        td_done_q[tenant_idx],
        tenant_idle[tenant_idx],
        df_regs_sq_head[tenant_idx],
        db_regs_sq_tail[tenant_idx],
        mg_regs_cq_tail[tenant_idx],
        tenant_word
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

  assign global_write  = apb_write && area == AreaGlobal && block == BlockGlobal;
  assign pattern_write = apb_write && area == AreaGlobal && block == BlockPattern;
  assign table_write   = apb_write && area == AreaGlobal && block == BlockTable && !s_apb_paddr[9];
  assign tenant_write  = apb_write && area == AreaTenant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      cfg_q.poll_interval <= PollIntervalReset;
      irq_enable_q <= '0;
    end else if (global_write) begin
      case (global_word)
        G_CTRL: cfg_q.enable <= write_value[0];
        G_IRQ_ENABLE: irq_enable_q <= write_value;
        G_POLL_INTERVAL: cfg_q.poll_interval <= write_value[15:0];
        G_TIMEOUT: cfg_q.timeout <= write_value;
        G_CHANNEL_MASK: begin
          cfg_q.channel_mask <= write_value[11:0];
          cfg_q.second_rank_mask <= write_value[23:12];
        end
        default: begin
        end
      endcase
    end
  end

  // INTERRUPTS
  logic [31:0] irq_set;

  always_comb begin
    irq_set = '0;
    if (mg_regs_cpl_valid) begin
      irq_set[{1'b0, mg_regs_cpl_tenant}] = 1'b1;
    end
    if (df_regs_err_valid) begin
      irq_set[{1'b1, df_regs_err.tenant}] = 1'b1;
    end
    if (mg_regs_err_valid) begin
      irq_set[{1'b1, mg_regs_err.tenant}] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (global_write && global_word == G_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~write_ones) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_drops_q <= '0;
    end else if (mg_regs_stale_drop != '0) begin
      stale_drops_q <= stale_drops_q + 32'(mg_regs_stale_drop);
    end
  end

  // RANK REGISTER ACCESS
  // A destination past the last channel finishes at once, so busy never sticks.
  assign rreg_channel = rreg_dest_q[DEST_W-1:1];
  assign rreg_done = rreg_busy_q && !rreg_valid_q &&
      ((int'(rreg_channel) >= NUM_CHANNELS) || cp_regs_rreg_done[rreg_channel]);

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
        case (global_word)
          G_RANK_REG_CTRL: begin
            rreg_dest_q  <= write_value[4:0];
            rreg_write_q <= write_value[8];
            if (s_apb_pstrb[1] && s_apb_pwdata[9]) begin
              rreg_busy_q  <= 1'b1;
              rreg_valid_q <= 1'b1;
            end
          end
          G_RANK_REG_ADDR:  rreg_addr_q <= write_value[15:0];
          G_RANK_REG_WDATA: rreg_wdata_q <= write_value;
          default: begin
          end
        endcase
      end
      if (rreg_done) begin
        rreg_busy_q <= 1'b0;
        if (!rreg_write_q && int'(rreg_channel) < NUM_CHANNELS) begin
          rreg_rdata_q <= cp_regs_rreg_rdata[rreg_channel];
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
      pattern_q[pattern_idx].valid <= write_value[0];
      pattern_q[pattern_idx].channel <= write_value[4:1];
      pattern_q[pattern_idx].rank <= write_value[5];
      pattern_q[pattern_idx].ordinal <= write_value[15:8];
      pattern_q[pattern_idx].count <= write_value[24:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tables_q <= '0;
    end else if (table_write) begin
      if (table_map) begin
        tables_q[table_idx].pattern_base <= write_value[7:0];
        tables_q[table_idx].pattern_log2 <= write_value[11:8];
      end else begin
        tables_q[table_idx].valid <= write_value[0];
        tables_q[table_idx].owner <= write_value[7:4];
        tables_q[table_idx].fmt   <= fmt_e'(write_value[11:8]);
        tables_q[table_idx].dim   <= write_value[24:16];
      end
    end
  end

  // TENANT CONFIGURATION
  // A teardown request is cleared by a TCFG write only once the teardown is done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcfg_q <= '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tcfg_q[t].weight <= WeightReset;
      end
    end else if (tenant_write) begin
      case (tenant_word)
        T_TCFG: begin
          tcfg_q[tenant_idx].enable <= write_value[0];
          tcfg_q[tenant_idx].weight <= write_value[7:4];
          if (s_apb_pstrb[0] && s_apb_pwdata[1]) begin
            tcfg_q[tenant_idx].teardown <= 1'b1;
          end else if (s_apb_pstrb[0] && td_done_q[tenant_idx]) begin
            tcfg_q[tenant_idx].teardown <= 1'b0;
          end
        end
        T_MERGE_QUOTA: tcfg_q[tenant_idx].merge_quota <= write_value[8:0];
        T_RANK_QUOTA: tcfg_q[tenant_idx].rank_quota <= write_value[5:0];
        T_MBX_CREDITS: tcfg_q[tenant_idx].mbx_credits <= write_value[7:0];
        T_PREFETCH: begin
          tcfg_q[tenant_idx].pf_base <= write_value[8:0];
          tcfg_q[tenant_idx].pf_size <= write_value[24:16];
        end
        T_AXI_RD_CAP: tcfg_q[tenant_idx].axi_rd_cap <= write_value[5:0];
        T_SQ_BASE_LO: tcfg_q[tenant_idx].sq_base[31:0] <= write_value;
        T_SQ_BASE_HI: tcfg_q[tenant_idx].sq_base[63:32] <= write_value;
        T_SQ_LOG2: tcfg_q[tenant_idx].sq_log2 <= write_value[4:0];
        T_CQ_BASE_LO: tcfg_q[tenant_idx].cq_base[31:0] <= write_value;
        T_CQ_BASE_HI: tcfg_q[tenant_idx].cq_base[63:32] <= write_value;
        T_CQ_LOG2: tcfg_q[tenant_idx].cq_log2 <= write_value[4:0];
        T_CQ_HEAD: tcfg_q[tenant_idx].cq_head <= write_value;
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic df_hit;
        logic mg_hit;
        logic done_hit;
        logic abort_hit;
        logic [15:0] causes;
        df_hit = df_regs_err_valid && int'(df_regs_err.tenant) == t;
        mg_hit = mg_regs_err_valid && int'(mg_regs_err.tenant) == t;
        done_hit = mg_regs_bag_done_valid && int'(mg_regs_bag_tenant) == t;
        abort_hit = mg_regs_bag_abort_valid && int'(mg_regs_bag_tenant) == t;
        if (df_hit || mg_hit) begin
          log_q[t].count <= log_q[t].count + 32'(df_hit) + 32'(mg_hit);
        end
        if (mg_hit) begin
          log_q[t].last <= {mg_regs_err.bag, mg_regs_err.merge_slot, 4'd0, mg_regs_err.cause};
        end else if (df_hit) begin
          log_q[t].last <= {df_regs_err.bag, df_regs_err.merge_slot, 4'd0, df_regs_err.cause};
        end
        causes = log_q[t].causes;
        if (tenant_write && int'(tenant_idx) == t && tenant_word == T_ERR_CAUSES) begin
          causes = causes & ~write_ones[15:0];
        end
        if (df_hit) begin
          causes[df_regs_err.cause] = 1'b1;
        end
        if (mg_hit) begin
          causes[mg_regs_err.cause] = 1'b1;
        end
        log_q[t].causes <= causes;
        if (done_hit) begin
          log_q[t].bags_done <= log_q[t].bags_done + 1'b1;
        end
        if (abort_hit) begin
          log_q[t].bags_aborted <= log_q[t].bags_aborted + 1'b1;
        end
      end
    end
  end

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
