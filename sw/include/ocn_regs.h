#ifndef OCN_REGS_H
#define OCN_REGS_H

#include <stdint.h>

/* sizes, overridden by the same defines as the RTL for a reduced build */
#ifndef OCN_NUM_FUNC
#define OCN_NUM_FUNC 64u
#endif
#ifndef OCN_NUM_IOQ
#define OCN_NUM_IOQ 1024u
#endif
#ifndef OCN_NUM_VEC
#define OCN_NUM_VEC 1024u
#endif
#ifndef OCN_NUM_NS
#define OCN_NUM_NS 256u
#endif
#ifndef OCN_NUM_TAG
#define OCN_NUM_TAG 4096u
#endif
#define OCN_MAX_QUEUE_ENTRIES 4096u
#define OCN_MDTS_BYTES (2u * 1024u * 1024u)
#define OCN_SQE_BYTES 64u
#define OCN_CQE_BYTES 16u

/* bar0 function windows */
#define OCN_BAR_SIZE ((uint32_t)OCN_NUM_FUNC << 16)
#define OCN_FUNC_SHIFT 16
#define OCN_FUNC_WINDOW 0x10000u
#define OCN_FUNC_BASE(f) ((uint32_t)(f) << OCN_FUNC_SHIFT)

#define OCN_REGS_BASE 0x0000u
#define OCN_DB_BASE 0x1000u
#define OCN_DB_END 0x8000u
#define OCN_MSIX_TABLE_BASE 0x8000u
#define OCN_MSIX_PBA_BASE 0xC000u

/* controller registers */
#define OCN_REG_CAP 0x00u
#define OCN_REG_VS 0x08u
#define OCN_REG_INTMS 0x0Cu
#define OCN_REG_INTMC 0x10u
#define OCN_REG_CC 0x14u
#define OCN_REG_CSTS 0x1Cu
#define OCN_REG_NSSR 0x20u
#define OCN_REG_AQA 0x24u
#define OCN_REG_ASQ 0x28u
#define OCN_REG_ACQ 0x30u

/* cap */
#define OCN_CAP_MQES_SHIFT 0
#define OCN_CAP_MQES_MASK 0xFFFFull
#define OCN_CAP_CQR_SHIFT 16
#define OCN_CAP_CQR_MASK 0x1ull
#define OCN_CAP_AMS_SHIFT 17
#define OCN_CAP_AMS_MASK 0x3ull
#define OCN_CAP_AMS_WRR 0x1ull
#define OCN_CAP_TO_SHIFT 24
#define OCN_CAP_TO_MASK 0xFFull
#define OCN_CAP_DSTRD_SHIFT 32
#define OCN_CAP_DSTRD_MASK 0xFull
#define OCN_CAP_NSSRS_SHIFT 36
#define OCN_CAP_NSSRS_MASK 0x1ull
#define OCN_CAP_CSS_SHIFT 37
#define OCN_CAP_CSS_MASK 0xFFull
#define OCN_CAP_CSS_NVM 0x1ull
#define OCN_CAP_MPSMIN_SHIFT 48
#define OCN_CAP_MPSMIN_MASK 0xFull
#define OCN_CAP_MPSMAX_SHIFT 52
#define OCN_CAP_MPSMAX_MASK 0xFull

#define OCN_CAP_MQES 4095ull
#define OCN_CAP_TO 20ull
#define OCN_CAP_MPSMIN 0ull
#define OCN_CAP_MPSMAX 4ull
#define OCN_CAP_VALUE                                                        \
  ((OCN_CAP_MQES << OCN_CAP_MQES_SHIFT) | (1ull << OCN_CAP_CQR_SHIFT) |      \
   (OCN_CAP_AMS_WRR << OCN_CAP_AMS_SHIFT) | (OCN_CAP_TO << OCN_CAP_TO_SHIFT) | \
   (OCN_CAP_CSS_NVM << OCN_CAP_CSS_SHIFT) |                                  \
   (OCN_CAP_MPSMIN << OCN_CAP_MPSMIN_SHIFT) |                                \
   (OCN_CAP_MPSMAX << OCN_CAP_MPSMAX_SHIFT))

/* vs */
#define OCN_VS_VALUE 0x00010400u

/* cc */
#define OCN_CC_EN_SHIFT 0
#define OCN_CC_EN_MASK 0x1u
#define OCN_CC_CSS_SHIFT 4
#define OCN_CC_CSS_MASK 0x7u
#define OCN_CC_MPS_SHIFT 7
#define OCN_CC_MPS_MASK 0xFu
#define OCN_CC_AMS_SHIFT 11
#define OCN_CC_AMS_MASK 0x7u
#define OCN_CC_SHN_SHIFT 14
#define OCN_CC_SHN_MASK 0x3u
#define OCN_CC_IOSQES_SHIFT 16
#define OCN_CC_IOSQES_MASK 0xFu
#define OCN_CC_IOCQES_SHIFT 20
#define OCN_CC_IOCQES_MASK 0xFu

#define OCN_CC_AMS_RR 0x0u
#define OCN_CC_AMS_WRR 0x1u
#define OCN_CC_SHN_NONE 0x0u
#define OCN_CC_SHN_NORMAL 0x1u
#define OCN_CC_SHN_ABRUPT 0x2u

/* csts */
#define OCN_CSTS_RDY_SHIFT 0
#define OCN_CSTS_RDY_MASK 0x1u
#define OCN_CSTS_CFS_SHIFT 1
#define OCN_CSTS_CFS_MASK 0x1u
#define OCN_CSTS_SHST_SHIFT 2
#define OCN_CSTS_SHST_MASK 0x3u

#define OCN_CSTS_SHST_NORMAL 0x0u
#define OCN_CSTS_SHST_OCCURRING 0x1u
#define OCN_CSTS_SHST_COMPLETE 0x2u

/* aqa, asq, acq */
#define OCN_AQA_ASQS_SHIFT 0
#define OCN_AQA_ASQS_MASK 0xFFFu
#define OCN_AQA_ACQS_SHIFT 16
#define OCN_AQA_ACQS_MASK 0xFFFu
#define OCN_AQ_BASE_MASK 0xFFFFFFFFFFFFF000ull

/* field access */
#define OCN_FIELD_GET(reg, name) \
  (((reg) >> OCN_##name##_SHIFT) & OCN_##name##_MASK)
#define OCN_FIELD_PUT(name, value) \
  (((value) & OCN_##name##_MASK) << OCN_##name##_SHIFT)

/* doorbells, stride 4 */
#define OCN_SQ_TAIL_DB(qid) (OCN_DB_BASE + 8u * (uint32_t)(qid))
#define OCN_CQ_HEAD_DB(qid) (OCN_DB_BASE + 8u * (uint32_t)(qid) + 4u)
#define OCN_DB_VALUE_MASK 0xFFFFu

/* msix table entry */
#define OCN_MSIX_ENTRY_BYTES 16u
#define OCN_MSIX_ENTRY(v) \
  (OCN_MSIX_TABLE_BASE + OCN_MSIX_ENTRY_BYTES * (uint32_t)(v))
#define OCN_MSIX_ADDR_LO 0x0u
#define OCN_MSIX_ADDR_HI 0x4u
#define OCN_MSIX_DATA 0x8u
#define OCN_MSIX_VCTRL 0xCu
#define OCN_MSIX_ADDR_LO_MASK 0xFFFFFFFCu
#define OCN_MSIX_VCTRL_MASK_BIT 0x1u

/* msix pba, one bit per vector */
#define OCN_MSIX_PBA_QWORD(v) (OCN_MSIX_PBA_BASE + 8u * ((uint32_t)(v) / 64u))
#define OCN_MSIX_PBA_BIT(v) (1ull << ((uint32_t)(v) % 64u))

/* whole bar0 offset of a function's register */
#define OCN_BAR_REG(f, offset) (OCN_FUNC_BASE(f) + (uint32_t)(offset))

#endif
