// Byte addresses and field positions of the host register map and of the rank registers.
package cnmp_host_regs_pkg;

  import cnmp_pkg::*;

  localparam int HREG_ADDR_W = 16;
  localparam int HREG_PAGE_W = 8;  // offset within a tenant page

  typedef logic [HREG_ADDR_W-1:0] hreg_addr_t;
  typedef logic [HREG_PAGE_W-1:0] hreg_page_t;

  // GLOBAL REGISTERS
  localparam hreg_addr_t HREG_CTRL = 16'h0000;
  localparam hreg_addr_t HREG_STATUS = 16'h0004;
  localparam hreg_addr_t HREG_IRQ_STATUS = 16'h0008;
  localparam hreg_addr_t HREG_IRQ_ENABLE = 16'h000C;
  localparam hreg_addr_t HREG_POLL_INTERVAL = 16'h0010;
  localparam hreg_addr_t HREG_TIMEOUT = 16'h0014;
  localparam hreg_addr_t HREG_CHANNEL_MASK = 16'h0018;
  localparam hreg_addr_t HREG_RANK_REG_CTRL = 16'h001C;
  localparam hreg_addr_t HREG_RANK_REG_ADDR = 16'h0020;
  localparam hreg_addr_t HREG_RANK_REG_WDATA = 16'h0024;
  localparam hreg_addr_t HREG_RANK_REG_RDATA = 16'h0028;
  localparam hreg_addr_t HREG_STALE_DROPS = 16'h002C;
  localparam hreg_addr_t HREG_GLOBAL_END = 16'h0400;

  // INTERLEAVE AND TABLES
  localparam hreg_addr_t HREG_PATTERN = 16'h0400;
  localparam int HREG_PATTERN_STRIDE = 4;
  localparam hreg_addr_t HREG_PATTERN_END = 16'h0800;
  localparam hreg_addr_t HREG_HTABLE_CFG = 16'h0800;
  localparam hreg_addr_t HREG_HTABLE_MAP = 16'h0804;
  localparam int HREG_HTABLE_STRIDE = 8;
  localparam hreg_addr_t HREG_HTABLE_END = 16'h0A00;

  // TENANT PAGES
  localparam hreg_addr_t HREG_TENANT = 16'h1000;
  localparam int HREG_TENANT_STRIDE = 'h100;
  localparam hreg_addr_t HREG_TENANT_END = 16'h2000;

  localparam hreg_page_t HREG_TCFG = 8'h00;
  localparam hreg_page_t HREG_TSTATUS = 8'h04;
  localparam hreg_page_t HREG_MERGE_QUOTA = 8'h08;
  localparam hreg_page_t HREG_RANK_QUOTA = 8'h0C;
  localparam hreg_page_t HREG_MBX_CREDITS = 8'h10;
  localparam hreg_page_t HREG_PREFETCH = 8'h14;
  localparam hreg_page_t HREG_AXI_RD_CAP = 8'h18;
  localparam hreg_page_t HREG_SQ_BASE_LO = 8'h20;
  localparam hreg_page_t HREG_SQ_BASE_HI = 8'h24;
  localparam hreg_page_t HREG_SQ_LOG2 = 8'h28;
  localparam hreg_page_t HREG_SQ_HEAD = 8'h2C;
  localparam hreg_page_t HREG_SQ_TAIL = 8'h30;
  localparam hreg_page_t HREG_CQ_BASE_LO = 8'h40;
  localparam hreg_page_t HREG_CQ_BASE_HI = 8'h44;
  localparam hreg_page_t HREG_CQ_LOG2 = 8'h48;
  localparam hreg_page_t HREG_CQ_HEAD = 8'h4C;
  localparam hreg_page_t HREG_CQ_TAIL = 8'h50;
  localparam hreg_page_t HREG_ERR_COUNT = 8'h60;
  localparam hreg_page_t HREG_ERR_LAST = 8'h64;
  localparam hreg_page_t HREG_ERR_CAUSES = 8'h68;
  localparam hreg_page_t HREG_ERR_DESC = 8'h6C;
  localparam hreg_page_t HREG_BAGS_DONE = 8'h70;
  localparam hreg_page_t HREG_BAGS_ABORTED = 8'h74;
  localparam hreg_page_t HREG_ERR_INFO = 8'h78;

  // GLOBAL FIELDS
  localparam int HREG_CTRL_ENABLE_BIT = 0;
  localparam int HREG_STATUS_IDLE_BIT = 0;
  localparam int HREG_STATUS_LINK_UP_BIT = 1;
  localparam int HREG_IRQ_CPL_LSB = 0;
  localparam int HREG_IRQ_ERR_LSB = 16;
  localparam int HREG_POLL_INTERVAL_W = 16;
  localparam int HREG_CHANNEL_MASK_LSB = 0;
  localparam int HREG_SECOND_RANK_LSB = 12;
  localparam int HREG_CHANNEL_MASK_W = 12;
  localparam int HREG_RANK_REG_DEST_LSB = 0;
  localparam int HREG_RANK_REG_DEST_W = 5;
  localparam int HREG_RANK_REG_WRITE_BIT = 8;
  localparam int HREG_RANK_REG_GO_BIT = 9;
  localparam int HREG_RANK_REG_BUSY_BIT = 31;
  localparam int HREG_RANK_REG_ADDR_W = 16;

  // PATTERN AND TABLE FIELDS
  localparam int HREG_PATTERN_VALID_BIT = 0;
  localparam int HREG_PATTERN_CHANNEL_LSB = 1;
  localparam int HREG_PATTERN_CHANNEL_W = 4;
  localparam int HREG_PATTERN_RANK_BIT = 5;
  localparam int HREG_PATTERN_ORDINAL_LSB = 8;
  localparam int HREG_PATTERN_ORDINAL_W = 8;
  localparam int HREG_PATTERN_COUNT_LSB = 16;
  localparam int HREG_PATTERN_COUNT_W = 9;
  localparam int HREG_HTABLE_VALID_BIT = 0;
  localparam int HREG_HTABLE_OWNER_LSB = 4;
  localparam int HREG_HTABLE_OWNER_W = 4;
  localparam int HREG_HTABLE_FMT_LSB = 8;
  localparam int HREG_HTABLE_FMT_W = 4;
  localparam int HREG_HTABLE_DIM_LSB = 16;
  localparam int HREG_HTABLE_DIM_W = 9;
  localparam int HREG_HTABLE_BASE_LSB = 0;
  localparam int HREG_HTABLE_BASE_W = 8;
  localparam int HREG_HTABLE_LOG2_LSB = 8;
  localparam int HREG_HTABLE_LOG2_W = 4;

  // TENANT FIELDS
  localparam int HREG_TCFG_ENABLE_BIT = 0;
  localparam int HREG_TCFG_TEARDOWN_BIT = 1;
  localparam int HREG_TCFG_WEIGHT_LSB = 4;
  localparam int HREG_TCFG_WEIGHT_W = 4;
  localparam int HREG_TSTATUS_DONE_BIT = 0;
  localparam int HREG_TSTATUS_IDLE_BIT = 1;
  localparam int HREG_MERGE_QUOTA_W = 9;
  localparam int HREG_RANK_QUOTA_W = 6;
  localparam int HREG_MBX_CREDITS_W = 8;
  localparam int HREG_PREFETCH_BASE_LSB = 0;
  localparam int HREG_PREFETCH_SIZE_LSB = 16;
  localparam int HREG_PREFETCH_W = 9;
  localparam int HREG_AXI_RD_CAP_W = 6;
  localparam int HREG_RING_LOG2_W = 5;
  localparam int HREG_ERR_LAST_CAUSE_LSB = 0;
  localparam int HREG_ERR_LAST_CAUSE_W = 4;
  localparam int HREG_ERR_LAST_SLOT_LSB = 8;
  localparam int HREG_ERR_LAST_SLOT_W = 8;
  localparam int HREG_ERR_LAST_BAG_LSB = 16;
  localparam int HREG_ERR_LAST_BAG_W = 16;
  localparam int HREG_ERR_CAUSES_W = 16;
  localparam int HREG_ERR_INFO_DEST_LSB = 0;
  localparam int HREG_ERR_INFO_DEST_W = 5;
  localparam int HREG_ERR_INFO_DEST_VALID_BIT = 8;
  localparam int HREG_ERR_INFO_DESC_VALID_BIT = 9;
  localparam int HREG_ERR_INFO_BAG_VALID_BIT = 10;

  // DOORBELL SLAVE
  localparam int HREG_DOORBELL_STRIDE = 'h1000;
  localparam int HREG_DOORBELL_TAIL = 0;

  // RANK REGISTERS
  localparam hreg_addr_t RREG_RANK_ID = 16'h0000;
  localparam hreg_addr_t RREG_TIMING0 = 16'h0004;
  localparam hreg_addr_t RREG_TIMING1 = 16'h0008;
  localparam hreg_addr_t RREG_TIMING2 = 16'h000C;
  localparam hreg_addr_t RREG_ADDRMAP = 16'h0010;
  localparam hreg_addr_t RREG_TENANT_CFG = 16'h0100;
  localparam int RREG_TENANT_CFG_STRIDE = 4;
  localparam hreg_addr_t RREG_ERR_ECC_CORR = 16'h0200;
  localparam hreg_addr_t RREG_ERR_ECC_UNCORR = 16'h0204;
  localparam hreg_addr_t RREG_ERR_BOUNDS = 16'h0208;
  localparam hreg_addr_t RREG_ERR_PROTOCOL = 16'h020C;
  localparam int RREG_ERR_STRIDE = 16;
  localparam hreg_addr_t RREG_TABLE_CFG = 16'h1000;
  localparam hreg_addr_t RREG_TABLE_BASE = 16'h1004;
  localparam hreg_addr_t RREG_TABLE_ROWS = 16'h1008;
  localparam int RREG_TABLE_STRIDE = 16;

  localparam int RREG_TENANT_WEIGHT_LSB = 0;
  localparam int RREG_TENANT_QUOTA_LSB = 8;
  localparam int RREG_TENANT_MBX_BASE_LSB = 16;
  localparam int RREG_TENANT_MBX_DEPTH_LSB = 24;
  localparam int RREG_TABLE_VALID_BIT = 0;
  localparam int RREG_TABLE_OWNER_LSB = 4;
  localparam int RREG_TABLE_FMT_LSB = 8;
  localparam int RREG_TABLE_DIM_LSB = 12;
  localparam int RREG_TABLE_BURSTS_LSB = 24;

  // TENANT LOG
  typedef struct packed {
    logic [31:0] count;
    cause_e cause;
    logic [MSLOT_W-1:0] slot;
    logic [15:0] bag;
    logic [HREG_ERR_CAUSES_W-1:0] causes;
    logic [31:0] desc_index;
    logic bag_valid;
    logic desc_valid;
    logic dest_valid;
    logic [DEST_W-1:0] dest;
    logic [31:0] bags_done;
    logic [31:0] bags_aborted;
  } hreg_log_t;

endpackage
