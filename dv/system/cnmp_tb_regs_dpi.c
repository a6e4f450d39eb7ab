#include <stdint.h>
#include <string.h>

#include "../../include/cnmp_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

// Value of a header name, with up to four macro arguments, or -1 for a name the header lacks.
int64_t cnmp_tb_header_value(const char *name, uint32_t a, uint32_t b, uint32_t c, uint32_t d) {
  struct entry {
    const char *name;
    uint32_t value;
  };
  const struct entry entries[] = {
      // Host registers
      {"CNMP_CTRL", CNMP_CTRL},
      {"CNMP_CTRL_ENABLE", CNMP_CTRL_ENABLE},
      {"CNMP_STATUS", CNMP_STATUS},
      {"CNMP_STATUS_IDLE", CNMP_STATUS_IDLE},
      {"CNMP_STATUS_LINK_UP", CNMP_STATUS_LINK_UP},
      {"CNMP_IRQ_STATUS", CNMP_IRQ_STATUS},
      {"CNMP_IRQ_ENABLE", CNMP_IRQ_ENABLE},
      {"CNMP_IRQ_CPL", CNMP_IRQ_CPL(a)},
      {"CNMP_IRQ_ERR", CNMP_IRQ_ERR(a)},
      {"CNMP_POLL_INTERVAL", CNMP_POLL_INTERVAL},
      {"CNMP_TIMEOUT", CNMP_TIMEOUT},
      {"CNMP_CHANNEL_MASK", CNMP_CHANNEL_MASK},
      {"CNMP_CHANNEL_MASK_VALUE", CNMP_CHANNEL_MASK_VALUE(a, b)},
      {"CNMP_RANK_REG_CTRL", CNMP_RANK_REG_CTRL},
      {"CNMP_RANK_REG_CTRL_DEST", CNMP_RANK_REG_CTRL_DEST(a)},
      {"CNMP_RANK_REG_CTRL_WRITE", CNMP_RANK_REG_CTRL_WRITE},
      {"CNMP_RANK_REG_CTRL_GO", CNMP_RANK_REG_CTRL_GO},
      {"CNMP_RANK_REG_CTRL_BUSY", CNMP_RANK_REG_CTRL_BUSY},
      {"CNMP_RANK_REG_ADDR", CNMP_RANK_REG_ADDR},
      {"CNMP_RANK_REG_WDATA", CNMP_RANK_REG_WDATA},
      {"CNMP_RANK_REG_RDATA", CNMP_RANK_REG_RDATA},
      {"CNMP_STALE_DROPS", CNMP_STALE_DROPS},
      {"CNMP_PATTERN", CNMP_PATTERN(a)},
      {"CNMP_PATTERN_VALUE", CNMP_PATTERN_VALUE(a, b, c, d)},
      {"CNMP_HTABLE_CFG", CNMP_HTABLE_CFG(a)},
      {"CNMP_HTABLE_MAP", CNMP_HTABLE_MAP(a)},
      {"CNMP_HTABLE_CFG_VALUE", CNMP_HTABLE_CFG_VALUE(a, b, c)},
      {"CNMP_HTABLE_MAP_VALUE", CNMP_HTABLE_MAP_VALUE(a, b)},

      // Tenant registers
      {"CNMP_TENANT", CNMP_TENANT(a)},
      {"CNMP_TCFG", CNMP_TCFG(a)},
      {"CNMP_TCFG_ENABLE", CNMP_TCFG_ENABLE},
      {"CNMP_TCFG_TEARDOWN", CNMP_TCFG_TEARDOWN},
      {"CNMP_TCFG_WEIGHT", CNMP_TCFG_WEIGHT(a)},
      {"CNMP_TSTATUS", CNMP_TSTATUS(a)},
      {"CNMP_TSTATUS_TEARDOWN_DONE", CNMP_TSTATUS_TEARDOWN_DONE},
      {"CNMP_TSTATUS_IDLE", CNMP_TSTATUS_IDLE},
      {"CNMP_MERGE_QUOTA", CNMP_MERGE_QUOTA(a)},
      {"CNMP_RANK_QUOTA", CNMP_RANK_QUOTA(a)},
      {"CNMP_MBX_CREDITS", CNMP_MBX_CREDITS(a)},
      {"CNMP_PREFETCH", CNMP_PREFETCH(a)},
      {"CNMP_PREFETCH_VALUE", CNMP_PREFETCH_VALUE(a, b)},
      {"CNMP_AXI_RD_CAP", CNMP_AXI_RD_CAP(a)},
      {"CNMP_SQ_BASE_LO", CNMP_SQ_BASE_LO(a)},
      {"CNMP_SQ_BASE_HI", CNMP_SQ_BASE_HI(a)},
      {"CNMP_SQ_LOG2", CNMP_SQ_LOG2(a)},
      {"CNMP_SQ_HEAD", CNMP_SQ_HEAD(a)},
      {"CNMP_SQ_TAIL", CNMP_SQ_TAIL(a)},
      {"CNMP_CQ_BASE_LO", CNMP_CQ_BASE_LO(a)},
      {"CNMP_CQ_BASE_HI", CNMP_CQ_BASE_HI(a)},
      {"CNMP_CQ_LOG2", CNMP_CQ_LOG2(a)},
      {"CNMP_CQ_HEAD", CNMP_CQ_HEAD(a)},
      {"CNMP_CQ_TAIL", CNMP_CQ_TAIL(a)},
      {"CNMP_ERR_COUNT", CNMP_ERR_COUNT(a)},
      {"CNMP_ERR_LAST", CNMP_ERR_LAST(a)},
      {"CNMP_ERR_LAST_CAUSE", CNMP_ERR_LAST_CAUSE(a)},
      {"CNMP_ERR_LAST_SLOT", CNMP_ERR_LAST_SLOT(a)},
      {"CNMP_ERR_LAST_BAG", CNMP_ERR_LAST_BAG(a)},
      {"CNMP_ERR_CAUSES", CNMP_ERR_CAUSES(a)},
      {"CNMP_ERR_DESC", CNMP_ERR_DESC(a)},
      {"CNMP_ERR_INFO", CNMP_ERR_INFO(a)},
      {"CNMP_ERR_INFO_DEST", CNMP_ERR_INFO_DEST(a)},
      {"CNMP_ERR_INFO_DEST_VALID", CNMP_ERR_INFO_DEST_VALID},
      {"CNMP_ERR_INFO_DESC_VALID", CNMP_ERR_INFO_DESC_VALID},
      {"CNMP_ERR_INFO_BAG_VALID", CNMP_ERR_INFO_BAG_VALID},
      {"CNMP_BAGS_DONE", CNMP_BAGS_DONE(a)},
      {"CNMP_BAGS_ABORTED", CNMP_BAGS_ABORTED(a)},
      {"CNMP_DOORBELL", CNMP_DOORBELL(a)},

      // Rank registers
      {"CNMP_RANK_ID", CNMP_RANK_ID},
      {"CNMP_RANK_TIMING0", CNMP_RANK_TIMING0},
      {"CNMP_RANK_TIMING1", CNMP_RANK_TIMING1},
      {"CNMP_RANK_TIMING2", CNMP_RANK_TIMING2},
      {"CNMP_RANK_ADDRMAP", CNMP_RANK_ADDRMAP},
      {"CNMP_RANK_TENANT_CFG", CNMP_RANK_TENANT_CFG(a)},
      {"CNMP_RANK_TENANT_CFG_VALUE", CNMP_RANK_TENANT_CFG_VALUE(a, b, c, d)},
      {"CNMP_RANK_ERR_ECC_CORR", CNMP_RANK_ERR_ECC_CORR(a)},
      {"CNMP_RANK_ERR_ECC_UNCORR", CNMP_RANK_ERR_ECC_UNCORR(a)},
      {"CNMP_RANK_ERR_BOUNDS", CNMP_RANK_ERR_BOUNDS(a)},
      {"CNMP_RANK_ERR_PROTOCOL", CNMP_RANK_ERR_PROTOCOL(a)},
      {"CNMP_RANK_TABLE_CFG", CNMP_RANK_TABLE_CFG(a)},
      {"CNMP_RANK_TABLE_BASE", CNMP_RANK_TABLE_BASE(a)},
      {"CNMP_RANK_TABLE_ROWS", CNMP_RANK_TABLE_ROWS(a)},
      {"CNMP_RANK_TABLE_CFG_VALUE", CNMP_RANK_TABLE_CFG_VALUE(a, b, c, d)},
  };
  for (size_t i = 0; i < sizeof entries / sizeof entries[0]; i++)
    if (strcmp(entries[i].name, name) == 0) return entries[i].value;
  return -1;
}

#ifdef __cplusplus
}
#endif
