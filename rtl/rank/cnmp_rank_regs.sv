// Rank register block with per-tenant error counters.
module cnmp_rank_regs
  import cnmp_pkg::*;
#(
    localparam int EccCountWidth = 5,
    localparam int ErrCountWidth = 32,
    localparam int RdSeqWidth = 8
) (
    input logic clk,
    input logic rst_n,

    // REGISTER PACKETS
    input logic                  mbx_regs_wr_valid,
    input logic                  mbx_regs_rd_valid,
    input logic [REG_ADDR_W-1:0] mbx_regs_addr,
    input logic [REG_DATA_W-1:0] mbx_regs_wdata,

    // ERROR EVENTS
    input logic                     mbx_regs_proto_err_valid,
    input logic [     TENANT_W-1:0] mbx_regs_proto_err_tenant,
    input logic                     ag_regs_bounds_err_valid,
    input logic [     TENANT_W-1:0] ag_regs_bounds_err_tenant,
    input logic                     rr_regs_ecc_corr_valid,
    input logic [     TENANT_W-1:0] rr_regs_ecc_corr_tenant,
    input logic [EccCountWidth-1:0] rr_regs_ecc_corr_count,
    input logic                     rr_regs_ecc_uncorr_valid,
    input logic [     TENANT_W-1:0] rr_regs_ecc_uncorr_tenant,

    // CONFIGURATION
    output rank_cfg_t                          regs_cfg,
    output rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    output rank_table_t      [ NUM_TABLES-1:0] regs_tables,

    // LAST FINISHED READ
    output logic [RdSeqWidth-1:0] regs_res_rd_seq,
    output logic [REG_ADDR_W-1:0] regs_res_rd_addr,
    output logic [REG_DATA_W-1:0] regs_res_rd_data
);

  // ADDRESS MAP
  localparam logic [REG_ADDR_W-1:0] AddrRankId = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] AddrTiming0 = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] AddrTiming1 = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] AddrTiming2 = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] AddrAddrMap = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] AddrTenantCfg = 16'h0100;  // 4 bytes per tenant
  localparam logic [REG_ADDR_W-1:0] AddrErr = 16'h0200;  // 16 bytes per tenant
  localparam logic [REG_ADDR_W-1:0] AddrTable = 16'h1000;  // 16 bytes per table

  localparam int TenantCfgLsb = 2;
  localparam int ErrLsb = 4;
  localparam int TableLsb = 4;
  localparam int FieldLsb = 2;
  localparam int FieldWidth = 2;

  // Error counter kinds, in address order within a tenant's block.
  localparam int ErrKinds = 4;
  localparam int ErrEccCorr = 0;
  localparam int ErrEccUncorr = 1;
  localparam int ErrBounds = 2;
  localparam int ErrProtocol = 3;

  localparam logic [FieldWidth-1:0] FieldTableCfg = 2'd0;
  localparam logic [FieldWidth-1:0] FieldTableBase = 2'd1;
  localparam logic [FieldWidth-1:0] FieldTableRows = 2'd2;

  localparam logic [2:0] ResetColBits = 3'd5;
  localparam logic [WEIGHT_W-1:0] ResetWeight = 4'd1;
  localparam logic [QUOTA_W-1:0] ResetQuota = 6'd2;
  localparam logic [MBX_DEPTH_W-1:0] ResetMbxDepth = 8'd8;
  localparam int ResetMbxStride = 8;

  typedef struct packed {
    logic                     valid;
    logic [TENANT_W-1:0]      tenant;
    logic [EccCountWidth-1:0] count;
  } err_event_t;

  // Address decode of one access.
  typedef struct packed {
    logic                  global_hit;
    logic                  tenant_hit;
    logic                  err_hit;
    logic                  table_hit;
    logic [TENANT_W-1:0]   tenant;
    logic [TABLE_W-1:0]    table_id;
    logic [FieldWidth-1:0] field;
  } decode_t;

  function automatic decode_t decode(input logic [REG_ADDR_W-1:0] addr);
    decode_t result;
    logic aligned;
    aligned = (addr[1:0] == 2'b00);
    result.global_hit = aligned && (addr == AddrRankId || addr == AddrTiming0 ||
                                    addr == AddrTiming1 || addr == AddrTiming2 ||
                                    addr == AddrAddrMap);
    result.tenant_hit = aligned && (addr[REG_ADDR_W-1:TenantCfgLsb+TENANT_W] ==
                                    AddrTenantCfg[REG_ADDR_W-1:TenantCfgLsb+TENANT_W]);
    result.err_hit = aligned && (addr[REG_ADDR_W-1:ErrLsb+TENANT_W] ==
                                 AddrErr[REG_ADDR_W-1:ErrLsb+TENANT_W]);
    result.table_hit = aligned && (addr[REG_ADDR_W-1:TableLsb+TABLE_W] ==
                                   AddrTable[REG_ADDR_W-1:TableLsb+TABLE_W]) &&
        (addr[FieldLsb+:FieldWidth] != 2'd3);
    result.tenant = result.tenant_hit ? addr[TenantCfgLsb+:TENANT_W] : addr[ErrLsb+:TENANT_W];
    result.table_id = addr[TableLsb+:TABLE_W];
    result.field = addr[FieldLsb+:FieldWidth];
    return result;
  endfunction

  // Register images of the configuration structs.
  function automatic logic [REG_DATA_W-1:0] tenant_word(input rank_tenant_cfg_t cfg);
    logic [REG_DATA_W-1:0] word;
    word = '0;
    word[3:0] = cfg.weight;
    word[13:8] = cfg.slot_quota;
    word[22:16] = cfg.mbx_base;
    word[31:24] = cfg.mbx_depth;
    return word;
  endfunction

  function automatic logic [REG_DATA_W-1:0] table_word(input rank_table_t entry,
                                                       input logic [FieldWidth-1:0] field);
    logic [REG_DATA_W-1:0] word;
    word = '0;
    case (field)
      FieldTableCfg: begin
        word[0] = entry.valid;
        word[7:4] = entry.owner;
        word[11:8] = entry.fmt;
        word[20:12] = entry.dim;
        word[28:24] = entry.row_bursts;
      end
      FieldTableBase: word[BURST_ADDR_W-1:0] = entry.base;
      FieldTableRows: word = entry.rows;
      default: word = '0;
    endcase
    return word;
  endfunction

  decode_t addr_decode;

  rank_cfg_t cfg_q;
  rank_tenant_cfg_t [NUM_TENANTS-1:0] tenant_cfg_q;
  rank_table_t [NUM_TABLES-1:0] tables_q;

  err_event_t [ErrKinds-1:0] err_event_s1_q;
  logic [NUM_TENANTS-1:0][ErrKinds-1:0][ErrCountWidth-1:0] err_count_q;

  logic [REG_DATA_W-1:0] rd_global_word;
  logic [REG_DATA_W-1:0] rd_word;
  logic [RdSeqWidth-1:0] rd_seq_q;
  logic [REG_ADDR_W-1:0] rd_addr_q;
  logic [REG_DATA_W-1:0] rd_data_q;

  // Writes and reads share the packet address, and at most one arrives per cycle.
  assign addr_decode = decode(mbx_regs_addr);

  // GLOBAL REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.rank_id  <= '0;
      cfg_q.col_bits <= ResetColBits;
      cfg_q.timing   <= DEFAULT_TIMING;
    end else if (mbx_regs_wr_valid && addr_decode.global_hit) begin
      case (mbx_regs_addr)
        AddrRankId: cfg_q.rank_id <= mbx_regs_wdata[DEST_W-1:0];
        AddrTiming0: begin
          cfg_q.timing.t_rcd <= mbx_regs_wdata[7:0];
          cfg_q.timing.t_rp  <= mbx_regs_wdata[15:8];
          cfg_q.timing.t_ras <= mbx_regs_wdata[23:16];
          cfg_q.timing.t_rc  <= mbx_regs_wdata[31:24];
        end
        AddrTiming1: begin
          cfg_q.timing.t_ccd_s <= mbx_regs_wdata[7:0];
          cfg_q.timing.t_ccd_l <= mbx_regs_wdata[15:8];
          cfg_q.timing.t_rrd_s <= mbx_regs_wdata[23:16];
          cfg_q.timing.t_rrd_l <= mbx_regs_wdata[31:24];
        end
        AddrTiming2: cfg_q.timing.t_faw <= mbx_regs_wdata[7:0];
        AddrAddrMap: cfg_q.col_bits <= mbx_regs_wdata[2:0];
        default: ;
      endcase
    end
  end

  // TENANT CONFIGURATION
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tenant_cfg_q[t].weight <= ResetWeight;
        tenant_cfg_q[t].slot_quota <= ResetQuota;
        tenant_cfg_q[t].mbx_base <= MBX_IDX_W'(ResetMbxStride * t);
        tenant_cfg_q[t].mbx_depth <= ResetMbxDepth;
      end else if (mbx_regs_wr_valid && addr_decode.tenant_hit &&
                   addr_decode.tenant == TENANT_W'(t)) begin
        tenant_cfg_q[t].weight <= mbx_regs_wdata[3:0];
        tenant_cfg_q[t].slot_quota <= mbx_regs_wdata[13:8];
        tenant_cfg_q[t].mbx_base <= mbx_regs_wdata[22:16];
        tenant_cfg_q[t].mbx_depth <= mbx_regs_wdata[31:24];
      end
    end
  end

  // TABLE DESCRIPTORS
  for (genvar n = 0; n < NUM_TABLES; n++) begin : g_table
    logic table_wr;

    assign table_wr = mbx_regs_wr_valid && addr_decode.table_hit &&
        addr_decode.table_id == TABLE_W'(n);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tables_q[n].valid <= 1'b0;
        tables_q[n].owner <= '0;
        tables_q[n].fmt <= FMT_FP32;
        tables_q[n].dim <= '0;
        tables_q[n].row_bursts <= '0;
      end else if (table_wr && addr_decode.field == FieldTableCfg) begin
        tables_q[n].valid <= mbx_regs_wdata[0];
        tables_q[n].owner <= mbx_regs_wdata[7:4];
        tables_q[n].fmt <= fmt_e'(mbx_regs_wdata[11:8]);
        tables_q[n].dim <= mbx_regs_wdata[20:12];
        tables_q[n].row_bursts <= mbx_regs_wdata[28:24];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tables_q[n].base <= '0;
      end else if (table_wr && addr_decode.field == FieldTableBase) begin
        tables_q[n].base <= mbx_regs_wdata[BURST_ADDR_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tables_q[n].rows <= '0;
      end else if (table_wr && addr_decode.field == FieldTableRows) begin
        tables_q[n].rows <= mbx_regs_wdata;
      end
    end
  end

  assign regs_cfg = cfg_q;
  assign regs_tenant_cfg = tenant_cfg_q;
  assign regs_tables = tables_q;

  // ERROR COUNTERS
  // Events are registered once so that the counter update starts from a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_event_s1_q <= '0;
    end else begin
      err_event_s1_q[ErrEccCorr] <= '{
          valid: rr_regs_ecc_corr_valid,
          tenant: rr_regs_ecc_corr_tenant,
          count: rr_regs_ecc_corr_count
      };
      err_event_s1_q[ErrEccUncorr] <= '{
          valid: rr_regs_ecc_uncorr_valid,
          tenant: rr_regs_ecc_uncorr_tenant,
          count: EccCountWidth'(1)
      };
      err_event_s1_q[ErrBounds] <= '{
          valid: ag_regs_bounds_err_valid,
          tenant: ag_regs_bounds_err_tenant,
          count: EccCountWidth'(1)
      };
      err_event_s1_q[ErrProtocol] <= '{
          valid: mbx_regs_proto_err_valid,
          tenant: mbx_regs_proto_err_tenant,
          count: EccCountWidth'(1)
      };
    end
  end

  // One adder per kind, shared by the tenants.
  for (genvar k = 0; k < ErrKinds; k++) begin : g_err_kind
    logic [ErrCountWidth-1:0] err_sum;

    assign err_sum = err_count_q[err_event_s1_q[k].tenant][k] +
        ErrCountWidth'(err_event_s1_q[k].count);

    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_err_tenant
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          err_count_q[t][k] <= '0;
        end else if (err_event_s1_q[k].valid && err_event_s1_q[k].tenant == TENANT_W'(t)) begin
          err_count_q[t][k] <= err_sum;
        end
      end
    end
  end

  // READ
  always_comb begin
    case (mbx_regs_addr)
      AddrRankId: rd_global_word = REG_DATA_W'(cfg_q.rank_id);
      AddrTiming0:
      rd_global_word = {
        cfg_q.timing.t_rc, cfg_q.timing.t_ras, cfg_q.timing.t_rp, cfg_q.timing.t_rcd
      };
      AddrTiming1:
      rd_global_word = {
        cfg_q.timing.t_rrd_l, cfg_q.timing.t_rrd_s, cfg_q.timing.t_ccd_l, cfg_q.timing.t_ccd_s
      };
      AddrTiming2: rd_global_word = REG_DATA_W'(cfg_q.timing.t_faw);
      AddrAddrMap: rd_global_word = REG_DATA_W'(cfg_q.col_bits);
      default: rd_global_word = '0;
    endcase
  end

  always_comb begin
    rd_word = '0;
    if (addr_decode.global_hit) begin
      rd_word = rd_global_word;
    end else if (addr_decode.tenant_hit) begin
      rd_word = tenant_word(tenant_cfg_q[addr_decode.tenant]);
    end else if (addr_decode.err_hit) begin
      rd_word = err_count_q[addr_decode.tenant][addr_decode.field];
    end else if (addr_decode.table_hit) begin
      rd_word = table_word(tables_q[addr_decode.table_id], addr_decode.field);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_seq_q  <= '0;
      rd_addr_q <= '0;
      rd_data_q <= '0;
    end else if (mbx_regs_rd_valid) begin
      rd_seq_q  <= rd_seq_q + 1'b1;
      rd_addr_q <= mbx_regs_addr;
      rd_data_q <= rd_word;
    end
  end

  assign regs_res_rd_seq  = rd_seq_q;
  assign regs_res_rd_addr = rd_addr_q;
  assign regs_res_rd_data = rd_data_q;

endmodule
