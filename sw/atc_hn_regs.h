/* APB register map of the atacamite-slc home node: byte offsets, fields, reset values and error codes */

#ifndef ATC_HN_REGS_H
#define ATC_HN_REGS_H

#include <stdint.h>

/* Identification and build */
#define ATC_HN_ID_OFFSET                  0x000u
#define ATC_HN_ID_RESET                   0x41544E01u

#define ATC_HN_CONFIG_OFFSET              0x004u
#define ATC_HN_CONFIG_RESET_FULL          0x000F3F0Au
#define ATC_HN_CONFIG_RESET_LAYOUT        0x000F3F07u
#define ATC_HN_CONFIG_RESET_SET_W_2       0x000F3F02u
#define ATC_HN_CONFIG_SET_W_SHIFT         0u
#define ATC_HN_CONFIG_SET_W_MASK          0x0000000Fu
#define ATC_HN_CONFIG_TRACKERS_M1_SHIFT   8u
#define ATC_HN_CONFIG_TRACKERS_M1_MASK    0x00003F00u
#define ATC_HN_CONFIG_BIB_M1_SHIFT        16u
#define ATC_HN_CONFIG_BIB_M1_MASK         0x001F0000u

/* Status */
#define ATC_HN_STATUS_OFFSET              0x00Cu
#define ATC_HN_STATUS_RESET               0x00000000u
#define ATC_HN_STATUS_READY_SHIFT         0u
#define ATC_HN_STATUS_READY_MASK          0x00000001u
#define ATC_HN_STATUS_IDLE_SHIFT          1u
#define ATC_HN_STATUS_IDLE_MASK           0x00000002u

/* Interrupts: IRQ_STATUS is write 1 to clear, IRQ_MASK has the same bits */
#define ATC_HN_IRQ_STATUS_OFFSET          0x010u
#define ATC_HN_IRQ_STATUS_RESET           0x00000000u
#define ATC_HN_IRQ_MASK_OFFSET            0x014u
#define ATC_HN_IRQ_MASK_RESET             0x00000000u
#define ATC_HN_IRQ_ERROR_SHIFT            0u
#define ATC_HN_IRQ_ERROR_MASK             0x00000001u
#define ATC_HN_IRQ_ECC_CORR_SHIFT         1u
#define ATC_HN_IRQ_ECC_CORR_MASK          0x00000002u

/* Error log, captured from the first error after a clear */
#define ATC_HN_ERR_COUNT_OFFSET           0x018u
#define ATC_HN_ERR_COUNT_RESET            0x00000000u

#define ATC_HN_ERR_INFO_OFFSET            0x01Cu
#define ATC_HN_ERR_INFO_RESET             0x00000000u
#define ATC_HN_ERR_INFO_CODE_SHIFT        0u
#define ATC_HN_ERR_INFO_CODE_MASK         0x0000000Fu
#define ATC_HN_ERR_INFO_NODE_SHIFT        8u
#define ATC_HN_ERR_INFO_NODE_MASK         0x00001F00u
#define ATC_HN_ERR_INFO_ID_SHIFT          16u
#define ATC_HN_ERR_INFO_ID_MASK           0x00FF0000u
#define ATC_HN_ERR_INFO_VALID_SHIFT       31u
#define ATC_HN_ERR_INFO_VALID_MASK        0x80000000u

/* Address bits [8:0] of the logged line always read zero */
#define ATC_HN_ERR_ADDR_LO_OFFSET         0x020u
#define ATC_HN_ERR_ADDR_LO_RESET          0x00000000u

#define ATC_HN_ERR_ADDR_HI_OFFSET         0x024u
#define ATC_HN_ERR_ADDR_HI_RESET          0x00000000u
#define ATC_HN_ERR_ADDR_HI_ADDR_SHIFT     0u
#define ATC_HN_ERR_ADDR_HI_ADDR_MASK      0x0000FFFFu
#define ATC_HN_ERR_ADDR_HI_CLEAR_SHIFT    31u
#define ATC_HN_ERR_ADDR_HI_CLEAR_MASK     0x80000000u

/* Filter ECC: corrected rows, error injection, lookups with an
   uncorrectable way. The counters saturate and any write clears them. */
#define ATC_HN_ECC_CORR_OFFSET            0x040u
#define ATC_HN_ECC_CORR_RESET             0x00000000u

/* SINGLE and DOUBLE clear when the injection is applied */
#define ATC_HN_FILTER_INJECT_OFFSET       0x044u
#define ATC_HN_FILTER_INJECT_RESET        0x00000000u
#define ATC_HN_FILTER_INJECT_SINGLE_SHIFT 0u
#define ATC_HN_FILTER_INJECT_SINGLE_MASK  0x00000001u
#define ATC_HN_FILTER_INJECT_DOUBLE_SHIFT 1u
#define ATC_HN_FILTER_INJECT_DOUBLE_MASK  0x00000002u
#define ATC_HN_FILTER_INJECT_WAY_SHIFT    4u
#define ATC_HN_FILTER_INJECT_WAY_MASK     0x000000F0u

#define ATC_HN_ECC_UNCORR_OFFSET          0x048u
#define ATC_HN_ECC_UNCORR_RESET           0x00000000u

/* Event counters, 32 bits, saturating, cleared by any write. REQ[k] counts
   the requests of opcode k (0 to 7) accepted on s_req. */
#define ATC_HN_REQ_OFFSET(k)              (0x080u + 4u * (uint32_t)(k))
#define ATC_HN_FILTER_HIT_OFFSET          0x0A0u
#define ATC_HN_FILTER_MISS_OFFSET         0x0A4u
#define ATC_HN_SNOOP_OFFSET               0x0A8u
#define ATC_HN_BACK_INV_OFFSET            0x0ACu
#define ATC_HN_DIRTY_RSP_OFFSET           0x0B0u
#define ATC_HN_COUNTER_RESET              0x00000000u

/* Per-class quotas, c from 0 to 15. A write that makes MAX zero or larger
   than the entry count, RESERVE larger than MAX, or the sum of all RESERVE
   fields larger than RESERVE_SUM_MAX is refused with PSLVERR. */
#define ATC_HN_TRK_QUOTA_OFFSET(c)        (0x100u + 4u * (uint32_t)(c))
#define ATC_HN_TRK_QUOTA_RESET            0x00004001u
#define ATC_HN_TRK_QUOTA_RESERVE_SHIFT    0u
#define ATC_HN_TRK_QUOTA_RESERVE_MASK     0x0000007Fu
#define ATC_HN_TRK_QUOTA_MAX_SHIFT        8u
#define ATC_HN_TRK_QUOTA_MAX_MASK         0x00007F00u
#define ATC_HN_TRK_QUOTA_ENTRIES          64u
#define ATC_HN_TRK_QUOTA_RESERVE_SUM_MAX  63u

#define ATC_HN_BIB_QUOTA_OFFSET(c)        (0x140u + 4u * (uint32_t)(c))
#define ATC_HN_BIB_QUOTA_RESET            0x00001000u
#define ATC_HN_BIB_QUOTA_RESERVE_SHIFT    0u
#define ATC_HN_BIB_QUOTA_RESERVE_MASK     0x0000001Fu
#define ATC_HN_BIB_QUOTA_MAX_SHIFT        8u
#define ATC_HN_BIB_QUOTA_MAX_MASK         0x00001F00u
#define ATC_HN_BIB_QUOTA_ENTRIES          16u
#define ATC_HN_BIB_QUOTA_RESERVE_SUM_MAX  15u

/* Error codes in ERR_INFO.CODE */
#define ATC_HN_ERR_NONE                   0u
#define ATC_HN_ERR_WRONG_SLICE            1u
#define ATC_HN_ERR_BAD_OPCODE             2u
#define ATC_HN_ERR_SLICE_READ             3u
#define ATC_HN_ERR_SLICE_WRITE            4u
#define ATC_HN_ERR_SRSP_UNEXPECTED        5u
#define ATC_HN_ERR_SRSP_DIRTY_TWICE       6u
#define ATC_HN_ERR_SRSP_DIRTY_SHARED      7u
#define ATC_HN_ERR_ACK_UNEXPECTED         8u
#define ATC_HN_ERR_FILTER_UNCORR          9u

/* Field helpers */
#define ATC_HN_FIELD_GET(value, name) \
  (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define ATC_HN_FIELD_PUT(value, name) \
  (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

#endif /* ATC_HN_REGS_H */
