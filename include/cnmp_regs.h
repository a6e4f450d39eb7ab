#ifndef CNMP_REGS_H
#define CNMP_REGS_H

#include <stdint.h>

/* APB REGISTERS */
#define CNMP_CTRL                 0x0000u
#define CNMP_CTRL_ENABLE          (1u << 0)
#define CNMP_STATUS               0x0004u
#define CNMP_STATUS_IDLE          (1u << 0)
#define CNMP_STATUS_LINK_UP       (1u << 1)
#define CNMP_IRQ_STATUS           0x0008u
#define CNMP_IRQ_ENABLE           0x000Cu
#define CNMP_IRQ_CPL(t)           (1u << (t))
#define CNMP_IRQ_ERR(t)           (1u << (16 + (t)))
#define CNMP_POLL_INTERVAL        0x0010u
#define CNMP_TIMEOUT              0x0014u
#define CNMP_CHANNEL_MASK         0x0018u
#define CNMP_CHANNEL_MASK_VALUE(populated, second) \
  (((uint32_t)(populated) & 0xFFFu) | (((uint32_t)(second) & 0xFFFu) << 12))
#define CNMP_RANK_REG_CTRL        0x001Cu
#define CNMP_RANK_REG_CTRL_DEST(d) ((uint32_t)(d) & 0x1Fu)
#define CNMP_RANK_REG_CTRL_WRITE  (1u << 8)
#define CNMP_RANK_REG_CTRL_GO     (1u << 9)
#define CNMP_RANK_REG_CTRL_BUSY   (1u << 31)
#define CNMP_RANK_REG_ADDR        0x0020u
#define CNMP_RANK_REG_WDATA       0x0024u
#define CNMP_RANK_REG_RDATA       0x0028u
#define CNMP_STALE_DROPS          0x002Cu

/* Pattern table entry e */
#define CNMP_PATTERN(e)           (0x0400u + 4u * (e))
#define CNMP_PATTERN_VALUE(ch, rank, ordinal, count) \
  (1u | ((uint32_t)(ch) << 1) | ((uint32_t)(rank) << 5) | \
   ((uint32_t)(ordinal) << 8) | ((uint32_t)(count) << 16))

/* Host table descriptor n */
#define CNMP_HTABLE_CFG(n)        (0x0800u + 8u * (n))
#define CNMP_HTABLE_MAP(n)        (0x0804u + 8u * (n))
#define CNMP_HTABLE_CFG_VALUE(owner, fmt, dim) \
  (1u | ((uint32_t)(owner) << 4) | ((uint32_t)(fmt) << 8) | ((uint32_t)(dim) << 16))
#define CNMP_HTABLE_MAP_VALUE(base, log2) \
  ((uint32_t)(base) | ((uint32_t)(log2) << 8))

/* Tenant t */
#define CNMP_TENANT(t)            (0x1000u + 0x100u * (t))
#define CNMP_TCFG(t)              (CNMP_TENANT(t) + 0x00u)
#define CNMP_TCFG_ENABLE          (1u << 0)
#define CNMP_TCFG_TEARDOWN        (1u << 1)
#define CNMP_TCFG_WEIGHT(w)       (((uint32_t)(w) & 0xFu) << 4)
#define CNMP_TSTATUS(t)           (CNMP_TENANT(t) + 0x04u)
#define CNMP_TSTATUS_TEARDOWN_DONE (1u << 0)
#define CNMP_TSTATUS_IDLE         (1u << 1)
#define CNMP_MERGE_QUOTA(t)       (CNMP_TENANT(t) + 0x08u)
#define CNMP_RANK_QUOTA(t)        (CNMP_TENANT(t) + 0x0Cu)
#define CNMP_MBX_CREDITS(t)       (CNMP_TENANT(t) + 0x10u)
#define CNMP_PREFETCH(t)          (CNMP_TENANT(t) + 0x14u)
#define CNMP_PREFETCH_VALUE(base, size) \
  ((uint32_t)(base) | ((uint32_t)(size) << 16))
#define CNMP_AXI_RD_CAP(t)        (CNMP_TENANT(t) + 0x18u)
#define CNMP_SQ_BASE_LO(t)        (CNMP_TENANT(t) + 0x20u)
#define CNMP_SQ_BASE_HI(t)        (CNMP_TENANT(t) + 0x24u)
#define CNMP_SQ_LOG2(t)           (CNMP_TENANT(t) + 0x28u)
#define CNMP_SQ_HEAD(t)           (CNMP_TENANT(t) + 0x2Cu)
#define CNMP_SQ_TAIL(t)           (CNMP_TENANT(t) + 0x30u)
#define CNMP_CQ_BASE_LO(t)        (CNMP_TENANT(t) + 0x40u)
#define CNMP_CQ_BASE_HI(t)        (CNMP_TENANT(t) + 0x44u)
#define CNMP_CQ_LOG2(t)           (CNMP_TENANT(t) + 0x48u)
#define CNMP_CQ_HEAD(t)           (CNMP_TENANT(t) + 0x4Cu)
#define CNMP_CQ_TAIL(t)           (CNMP_TENANT(t) + 0x50u)
#define CNMP_ERR_COUNT(t)         (CNMP_TENANT(t) + 0x60u)
#define CNMP_ERR_LAST(t)          (CNMP_TENANT(t) + 0x64u)
#define CNMP_ERR_LAST_CAUSE(v)    ((uint32_t)(v) & 0xFu)
#define CNMP_ERR_LAST_SLOT(v)     (((uint32_t)(v) >> 8) & 0xFFu)
#define CNMP_ERR_LAST_BAG(v)      (((uint32_t)(v) >> 16) & 0xFFFFu)
#define CNMP_ERR_CAUSES(t)        (CNMP_TENANT(t) + 0x68u)
#define CNMP_ERR_DESC(t)          (CNMP_TENANT(t) + 0x6Cu)
#define CNMP_BAGS_DONE(t)         (CNMP_TENANT(t) + 0x70u)
#define CNMP_BAGS_ABORTED(t)      (CNMP_TENANT(t) + 0x74u)
#define CNMP_ERR_INFO(t)          (CNMP_TENANT(t) + 0x78u)
#define CNMP_ERR_INFO_DEST(v)     ((uint32_t)(v) & 0x1Fu)
#define CNMP_ERR_INFO_DEST_VALID  (1u << 8)
#define CNMP_ERR_INFO_DESC_VALID  (1u << 9)
#define CNMP_ERR_INFO_BAG_VALID   (1u << 10)

/* Doorbell page of tenant t on the doorbell slave */
#define CNMP_DOORBELL(t)          (0x1000u * (t))

/* RANK REGISTERS, through RANK_REG_* */
#define CNMP_RANK_ID              0x0000u
#define CNMP_RANK_TIMING0         0x0004u
#define CNMP_RANK_TIMING1         0x0008u
#define CNMP_RANK_TIMING2         0x000Cu
#define CNMP_RANK_ADDRMAP         0x0010u
#define CNMP_RANK_TENANT_CFG(t)   (0x0100u + 4u * (t))
#define CNMP_RANK_TENANT_CFG_VALUE(weight, quota, base, depth) \
  ((uint32_t)(weight) | ((uint32_t)(quota) << 8) | \
   ((uint32_t)(base) << 16) | ((uint32_t)(depth) << 24))
#define CNMP_RANK_ERR_ECC_CORR(t)   (0x0200u + 16u * (t))
#define CNMP_RANK_ERR_ECC_UNCORR(t) (0x0204u + 16u * (t))
#define CNMP_RANK_ERR_BOUNDS(t)     (0x0208u + 16u * (t))
#define CNMP_RANK_ERR_PROTOCOL(t)   (0x020Cu + 16u * (t))
#define CNMP_RANK_TABLE_CFG(n)    (0x1000u + 16u * (n))
#define CNMP_RANK_TABLE_BASE(n)   (0x1004u + 16u * (n))
#define CNMP_RANK_TABLE_ROWS(n)   (0x1008u + 16u * (n))
#define CNMP_RANK_TABLE_CFG_VALUE(owner, fmt, dim, bursts) \
  (1u | ((uint32_t)(owner) << 4) | ((uint32_t)(fmt) << 8) | \
   ((uint32_t)(dim) << 12) | ((uint32_t)(bursts) << 24))

/* CODES */
enum cnmp_op { CNMP_OP_SUM = 0, CNMP_OP_WSUM = 1, CNMP_OP_MEAN = 2 };
enum cnmp_fmt {
  CNMP_FMT_FP32 = 0,
  CNMP_FMT_FP16 = 1,
  CNMP_FMT_BF16 = 2,
  CNMP_FMT_INT8 = 3,
  CNMP_FMT_INT4 = 4
};
enum cnmp_cpl_status {
  CNMP_CPL_OK = 0,
  CNMP_CPL_ABORTED = 1,
  CNMP_CPL_DESC = 2,
  CNMP_CPL_AXI = 3
};
enum cnmp_cause {
  CNMP_CAUSE_NONE = 0,
  CNMP_CAUSE_BOUNDS = 1,
  CNMP_CAUSE_OWNER = 2,
  CNMP_CAUSE_ECC = 3,
  CNMP_CAUSE_TIMEOUT = 4,
  CNMP_CAUSE_AXI_RD = 5,
  CNMP_CAUSE_AXI_WR = 6,
  CNMP_CAUSE_OFFSETS = 7,
  CNMP_CAUSE_BAG_LEN = 8,
  CNMP_CAUSE_TEARDOWN = 9,
  CNMP_CAUSE_DESC = 10,
  CNMP_CAUSE_PROTOCOL = 11,
  CNMP_CAUSE_LINK = 12,
  CNMP_CAUSE_ABORT = 13
};

/* DESCRIPTOR AND COMPLETION */
struct cnmp_desc {
  uint64_t q0;  /* op[3:0] fmt[7:4] det[8] table[21:16] dim[47:32] tag[63:48] */
  uint32_t bags;
  uint32_t reserved0;
  uint64_t idx_ptr;
  uint64_t off_ptr;
  uint64_t wgt_ptr;
  uint64_t out_ptr;
  uint64_t reserved1[2];
};

#define CNMP_DESC_Q0(op, fmt, det, table, dim, tag) \
  ((uint64_t)(op) | ((uint64_t)(fmt) << 4) | ((uint64_t)(det) << 8) | \
   ((uint64_t)(table) << 16) | ((uint64_t)(dim) << 32) | ((uint64_t)(tag) << 48))

struct cnmp_cpl {
  uint16_t tag;
  uint8_t status_cause; /* status[3:0] first_cause[7:4] */
  uint8_t reserved0;
  uint32_t desc_index;
  uint32_t bags_written;
  uint32_t bags_aborted;
  uint8_t reserved1[47];
  uint8_t phase; /* bit 7 */
};

#endif
