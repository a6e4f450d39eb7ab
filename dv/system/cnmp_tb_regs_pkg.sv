// Host and rank register map for the testbench, named as in the software header.
package cnmp_tb_regs_pkg;

  typedef logic [15:0] reg_addr_t;
  typedef logic [31:0] reg_data_t;

  // APB REGISTERS
  localparam reg_addr_t CNMP_CTRL = 16'h0000;
  localparam reg_data_t CNMP_CTRL_ENABLE = 32'h1 << 0;
  localparam reg_addr_t CNMP_STATUS = 16'h0004;
  localparam reg_data_t CNMP_STATUS_IDLE = 32'h1 << 0;
  localparam reg_data_t CNMP_STATUS_LINK_UP = 32'h1 << 1;
  localparam reg_addr_t CNMP_IRQ_STATUS = 16'h0008;
  localparam reg_addr_t CNMP_IRQ_ENABLE = 16'h000C;
  localparam reg_addr_t CNMP_POLL_INTERVAL = 16'h0010;
  localparam reg_addr_t CNMP_TIMEOUT = 16'h0014;
  localparam reg_addr_t CNMP_CHANNEL_MASK = 16'h0018;
  localparam reg_addr_t CNMP_RANK_REG_CTRL = 16'h001C;
  localparam reg_data_t CNMP_RANK_REG_CTRL_WRITE = 32'h1 << 8;
  localparam reg_data_t CNMP_RANK_REG_CTRL_GO = 32'h1 << 9;
  localparam reg_data_t CNMP_RANK_REG_CTRL_BUSY = 32'h1 << 31;
  localparam reg_addr_t CNMP_RANK_REG_ADDR = 16'h0020;
  localparam reg_addr_t CNMP_RANK_REG_WDATA = 16'h0024;
  localparam reg_addr_t CNMP_RANK_REG_RDATA = 16'h0028;
  localparam reg_addr_t CNMP_STALE_DROPS = 16'h002C;

  function automatic reg_data_t CNMP_IRQ_CPL(int unsigned t);
    return 32'h1 << t;
  endfunction

  function automatic reg_data_t CNMP_IRQ_ERR(int unsigned t);
    return 32'h1 << (16 + t);
  endfunction

  function automatic reg_data_t CNMP_CHANNEL_MASK_VALUE(int unsigned populated, int unsigned second);
    return (populated & 32'hFFF) | ((second & 32'hFFF) << 12);
  endfunction

  function automatic reg_data_t CNMP_RANK_REG_CTRL_DEST(int unsigned d);
    return d & 32'h1F;
  endfunction

  // PATTERN TABLE AND HOST TABLE DESCRIPTORS
  function automatic reg_addr_t CNMP_PATTERN(int unsigned e);
    return 16'(32'h0400 + 4 * e);
  endfunction

  function automatic reg_data_t CNMP_PATTERN_VALUE(int unsigned channel, int unsigned rank,
                                                   int unsigned ordinal, int unsigned count);
    return 32'h1 | (channel << 1) | (rank << 5) | (ordinal << 8) | (count << 16);
  endfunction

  function automatic reg_addr_t CNMP_HTABLE_CFG(int unsigned n);
    return 16'(32'h0800 + 8 * n);
  endfunction

  function automatic reg_addr_t CNMP_HTABLE_MAP(int unsigned n);
    return 16'(32'h0804 + 8 * n);
  endfunction

  function automatic reg_data_t CNMP_HTABLE_CFG_VALUE(int unsigned owner, int unsigned fmt,
                                                      int unsigned dim);
    return 32'h1 | (owner << 4) | (fmt << 8) | (dim << 16);
  endfunction

  function automatic reg_data_t CNMP_HTABLE_MAP_VALUE(int unsigned base, int unsigned log2);
    return base | (log2 << 8);
  endfunction

  // TENANT REGISTERS
  function automatic reg_addr_t CNMP_TENANT(int unsigned t);
    return 16'(32'h1000 + 32'h100 * t);
  endfunction

  localparam reg_data_t CNMP_TCFG_ENABLE = 32'h1 << 0;
  localparam reg_data_t CNMP_TCFG_TEARDOWN = 32'h1 << 1;
  localparam reg_data_t CNMP_TSTATUS_TEARDOWN_DONE = 32'h1 << 0;
  localparam reg_data_t CNMP_TSTATUS_IDLE = 32'h1 << 1;

  function automatic reg_data_t CNMP_TCFG_WEIGHT(int unsigned w);
    return (w & 32'hF) << 4;
  endfunction

  function automatic reg_data_t CNMP_PREFETCH_VALUE(int unsigned base, int unsigned size);
    return base | (size << 16);
  endfunction

  // Offsets within a tenant's block
  localparam int unsigned TCFG_OFFSET = 'h00;
  localparam int unsigned TSTATUS_OFFSET = 'h04;
  localparam int unsigned MERGE_QUOTA_OFFSET = 'h08;
  localparam int unsigned RANK_QUOTA_OFFSET = 'h0C;
  localparam int unsigned MBX_CREDITS_OFFSET = 'h10;
  localparam int unsigned PREFETCH_OFFSET = 'h14;
  localparam int unsigned AXI_RD_CAP_OFFSET = 'h18;
  localparam int unsigned SQ_BASE_LO_OFFSET = 'h20;
  localparam int unsigned SQ_BASE_HI_OFFSET = 'h24;
  localparam int unsigned SQ_LOG2_OFFSET = 'h28;
  localparam int unsigned SQ_HEAD_OFFSET = 'h2C;
  localparam int unsigned SQ_TAIL_OFFSET = 'h30;
  localparam int unsigned CQ_BASE_LO_OFFSET = 'h40;
  localparam int unsigned CQ_BASE_HI_OFFSET = 'h44;
  localparam int unsigned CQ_LOG2_OFFSET = 'h48;
  localparam int unsigned CQ_HEAD_OFFSET = 'h4C;
  localparam int unsigned CQ_TAIL_OFFSET = 'h50;
  localparam int unsigned ERR_COUNT_OFFSET = 'h60;
  localparam int unsigned ERR_LAST_OFFSET = 'h64;
  localparam int unsigned ERR_CAUSES_OFFSET = 'h68;
  localparam int unsigned ERR_DESC_OFFSET = 'h6C;
  localparam int unsigned BAGS_DONE_OFFSET = 'h70;
  localparam int unsigned BAGS_ABORTED_OFFSET = 'h74;
  localparam int unsigned ERR_INFO_OFFSET = 'h78;

  function automatic reg_addr_t CNMP_TCFG(int unsigned t);
    return CNMP_TENANT(t) + TCFG_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_TSTATUS(int unsigned t);
    return CNMP_TENANT(t) + TSTATUS_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_MERGE_QUOTA(int unsigned t);
    return CNMP_TENANT(t) + MERGE_QUOTA_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_RANK_QUOTA(int unsigned t);
    return CNMP_TENANT(t) + RANK_QUOTA_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_MBX_CREDITS(int unsigned t);
    return CNMP_TENANT(t) + MBX_CREDITS_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_PREFETCH(int unsigned t);
    return CNMP_TENANT(t) + PREFETCH_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_AXI_RD_CAP(int unsigned t);
    return CNMP_TENANT(t) + AXI_RD_CAP_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_SQ_BASE_LO(int unsigned t);
    return CNMP_TENANT(t) + SQ_BASE_LO_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_SQ_BASE_HI(int unsigned t);
    return CNMP_TENANT(t) + SQ_BASE_HI_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_SQ_LOG2(int unsigned t);
    return CNMP_TENANT(t) + SQ_LOG2_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_SQ_HEAD(int unsigned t);
    return CNMP_TENANT(t) + SQ_HEAD_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_SQ_TAIL(int unsigned t);
    return CNMP_TENANT(t) + SQ_TAIL_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_CQ_BASE_LO(int unsigned t);
    return CNMP_TENANT(t) + CQ_BASE_LO_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_CQ_BASE_HI(int unsigned t);
    return CNMP_TENANT(t) + CQ_BASE_HI_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_CQ_LOG2(int unsigned t);
    return CNMP_TENANT(t) + CQ_LOG2_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_CQ_HEAD(int unsigned t);
    return CNMP_TENANT(t) + CQ_HEAD_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_CQ_TAIL(int unsigned t);
    return CNMP_TENANT(t) + CQ_TAIL_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_ERR_COUNT(int unsigned t);
    return CNMP_TENANT(t) + ERR_COUNT_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_ERR_LAST(int unsigned t);
    return CNMP_TENANT(t) + ERR_LAST_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_ERR_CAUSES(int unsigned t);
    return CNMP_TENANT(t) + ERR_CAUSES_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_ERR_DESC(int unsigned t);
    return CNMP_TENANT(t) + ERR_DESC_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_ERR_INFO(int unsigned t);
    return CNMP_TENANT(t) + ERR_INFO_OFFSET;
  endfunction

  function automatic reg_data_t CNMP_ERR_LAST_CAUSE(reg_data_t v);
    return v & 32'hF;
  endfunction

  function automatic reg_data_t CNMP_ERR_LAST_SLOT(reg_data_t v);
    return (v >> 8) & 32'hFF;
  endfunction

  function automatic reg_data_t CNMP_ERR_LAST_BAG(reg_data_t v);
    return (v >> 16) & 32'hFFFF;
  endfunction

  function automatic reg_data_t CNMP_ERR_INFO_DEST(reg_data_t v);
    return v & 32'h1F;
  endfunction

  localparam reg_data_t CNMP_ERR_INFO_DEST_VALID = 32'h1 << 8;
  localparam reg_data_t CNMP_ERR_INFO_DESC_VALID = 32'h1 << 9;
  localparam reg_data_t CNMP_ERR_INFO_BAG_VALID = 32'h1 << 10;

  function automatic reg_addr_t CNMP_BAGS_DONE(int unsigned t);
    return CNMP_TENANT(t) + BAGS_DONE_OFFSET;
  endfunction

  function automatic reg_addr_t CNMP_BAGS_ABORTED(int unsigned t);
    return CNMP_TENANT(t) + BAGS_ABORTED_OFFSET;
  endfunction

  // DOORBELL PAGES
  function automatic reg_addr_t CNMP_DOORBELL(int unsigned t);
    return 16'(32'h1000 * t);
  endfunction

  // RANK REGISTERS
  localparam reg_addr_t CNMP_RANK_ID = 16'h0000;
  localparam reg_addr_t CNMP_RANK_TIMING0 = 16'h0004;
  localparam reg_addr_t CNMP_RANK_TIMING1 = 16'h0008;
  localparam reg_addr_t CNMP_RANK_TIMING2 = 16'h000C;
  localparam reg_addr_t CNMP_RANK_ADDRMAP = 16'h0010;

  function automatic reg_addr_t CNMP_RANK_TENANT_CFG(int unsigned t);
    return 16'(32'h0100 + 4 * t);
  endfunction

  function automatic reg_data_t CNMP_RANK_TENANT_CFG_VALUE(int unsigned weight, int unsigned quota,
                                                           int unsigned base, int unsigned depth);
    return weight | (quota << 8) | (base << 16) | (depth << 24);
  endfunction

  function automatic reg_addr_t CNMP_RANK_ERR_ECC_CORR(int unsigned t);
    return 16'(32'h0200 + 16 * t);
  endfunction

  function automatic reg_addr_t CNMP_RANK_ERR_ECC_UNCORR(int unsigned t);
    return 16'(32'h0204 + 16 * t);
  endfunction

  function automatic reg_addr_t CNMP_RANK_ERR_BOUNDS(int unsigned t);
    return 16'(32'h0208 + 16 * t);
  endfunction

  function automatic reg_addr_t CNMP_RANK_ERR_PROTOCOL(int unsigned t);
    return 16'(32'h020C + 16 * t);
  endfunction

  function automatic reg_addr_t CNMP_RANK_TABLE_CFG(int unsigned n);
    return 16'(32'h1000 + 16 * n);
  endfunction

  function automatic reg_addr_t CNMP_RANK_TABLE_BASE(int unsigned n);
    return 16'(32'h1004 + 16 * n);
  endfunction

  function automatic reg_addr_t CNMP_RANK_TABLE_ROWS(int unsigned n);
    return 16'(32'h1008 + 16 * n);
  endfunction

  function automatic reg_data_t CNMP_RANK_TABLE_CFG_VALUE(int unsigned owner, int unsigned fmt,
                                                          int unsigned dim, int unsigned bursts);
    return 32'h1 | (owner << 4) | (fmt << 8) | (dim << 12) | (bursts << 24);
  endfunction

endpackage
