/* APB register map of one atacamite-slc slice: byte offsets, fields and reset values */

#ifndef ATC_SLC_REGS_H
#define ATC_SLC_REGS_H

#include <stdint.h>

#define ATC_SLC_CLASSES 16u

/* Identification and build */
#define ATC_SLC_ID_OFFSET                 0x000u
#define ATC_SLC_ID_RESET                  0x41544301u

#define ATC_SLC_CONFIG_OFFSET             0x004u
#define ATC_SLC_CONFIG_RESET_FULL         0x0F1F0F0Au
#define ATC_SLC_CONFIG_RESET_128K         0x0F1F0F07u
#define ATC_SLC_CONFIG_SET_W_SHIFT        0u
#define ATC_SLC_CONFIG_SET_W_MASK         0x0000000Fu
#define ATC_SLC_CONFIG_WAYS_M1_SHIFT      8u
#define ATC_SLC_CONFIG_WAYS_M1_MASK       0x00001F00u
#define ATC_SLC_CONFIG_MSHRS_M1_SHIFT     16u
#define ATC_SLC_CONFIG_MSHRS_M1_MASK      0x001F0000u
#define ATC_SLC_CONFIG_CLASSES_M1_SHIFT   24u
#define ATC_SLC_CONFIG_CLASSES_M1_MASK    0x0F000000u

/* Control and status */
#define ATC_SLC_CTRL_OFFSET               0x008u
#define ATC_SLC_CTRL_RESET                0x00000000u
#define ATC_SLC_CTRL_POLICY_SHIFT         0u
#define ATC_SLC_CTRL_POLICY_MASK          0x00000007u
#define ATC_SLC_CTRL_QUIESCE_SHIFT        8u
#define ATC_SLC_CTRL_QUIESCE_MASK         0x00000100u

#define ATC_SLC_POLICY_LRU                0u
#define ATC_SLC_POLICY_SRRIP              1u
#define ATC_SLC_POLICY_BRRIP              2u
#define ATC_SLC_POLICY_DRRIP              3u
#define ATC_SLC_POLICY_PDP                4u

#define ATC_SLC_STATUS_OFFSET             0x00Cu
#define ATC_SLC_STATUS_RESET              0x00000000u
#define ATC_SLC_STATUS_READY_SHIFT        0u
#define ATC_SLC_STATUS_READY_MASK         0x00000001u
#define ATC_SLC_STATUS_IDLE_SHIFT         1u
#define ATC_SLC_STATUS_IDLE_MASK          0x00000002u
#define ATC_SLC_STATUS_STATE_RESET_SHIFT  2u
#define ATC_SLC_STATUS_STATE_RESET_MASK   0x00000004u
#define ATC_SLC_STATUS_MAINT_BUSY_SHIFT   3u
#define ATC_SLC_STATUS_MAINT_BUSY_MASK    0x00000008u

/* Interrupts: IRQ_STATUS is write 1 to clear, IRQ_MASK has the same bits */
#define ATC_SLC_IRQ_STATUS_OFFSET         0x010u
#define ATC_SLC_IRQ_STATUS_RESET          0x00000000u
#define ATC_SLC_IRQ_MASK_OFFSET           0x014u
#define ATC_SLC_IRQ_MASK_RESET            0x00000000u
#define ATC_SLC_IRQ_MAINT_DONE_SHIFT      0u
#define ATC_SLC_IRQ_MAINT_DONE_MASK       0x00000001u
#define ATC_SLC_IRQ_ECC_CORR_SHIFT        1u
#define ATC_SLC_IRQ_ECC_CORR_MASK         0x00000002u
#define ATC_SLC_IRQ_ECC_UNCORR_SHIFT      2u
#define ATC_SLC_IRQ_ECC_UNCORR_MASK       0x00000004u
#define ATC_SLC_IRQ_FILL_ERR_SHIFT        3u
#define ATC_SLC_IRQ_FILL_ERR_MASK         0x00000008u
#define ATC_SLC_IRQ_WB_ERR_SHIFT          4u
#define ATC_SLC_IRQ_WB_ERR_MASK           0x00000010u
#define ATC_SLC_IRQ_POISON_LOST_SHIFT     5u
#define ATC_SLC_IRQ_POISON_LOST_MASK      0x00000020u

/* Replacement settings */
#define ATC_SLC_EPSILON_OFFSET            0x018u
#define ATC_SLC_EPSILON_RESET             0x00000001u
#define ATC_SLC_EPSILON_VALUE_SHIFT       0u
#define ATC_SLC_EPSILON_VALUE_MASK        0x00000003u
#define ATC_SLC_EPSILON_1_16              0u
#define ATC_SLC_EPSILON_1_32              1u
#define ATC_SLC_EPSILON_1_64              2u
#define ATC_SLC_EPSILON_1_128             3u

#define ATC_SLC_PDP_CFG_OFFSET            0x01Cu
#define ATC_SLC_PDP_CFG_RESET             0x1000000Eu
#define ATC_SLC_PDP_CFG_COVER_SHIFT       0u
#define ATC_SLC_PDP_CFG_COVER_MASK        0x0000000Fu
#define ATC_SLC_PDP_CFG_EPOCH_SHIFT       16u
#define ATC_SLC_PDP_CFG_EPOCH_MASK        0xFFFF0000u
#define ATC_SLC_PDP_CFG_EPOCH_MIN         1024u

/* Write-back buffer split: 2 * WB_CAP + WB_MAINT <= 16, neither zero */
#define ATC_SLC_WB_ENTRIES                16u

#define ATC_SLC_WB_CAP_OFFSET             0x020u
#define ATC_SLC_WB_CAP_RESET              0x00000007u
#define ATC_SLC_WB_CAP_VALUE_SHIFT        0u
#define ATC_SLC_WB_CAP_VALUE_MASK         0x0000001Fu

#define ATC_SLC_WB_MAINT_OFFSET           0x038u
#define ATC_SLC_WB_MAINT_RESET            0x00000002u
#define ATC_SLC_WB_MAINT_VALUE_SHIFT      0u
#define ATC_SLC_WB_MAINT_VALUE_MASK       0x0000001Fu

/* Maintenance */
#define ATC_SLC_MAINT_CMD_OFFSET          0x024u
#define ATC_SLC_MAINT_CMD_RESET           0x00000000u
#define ATC_SLC_MAINT_CMD_OP_SHIFT        0u
#define ATC_SLC_MAINT_CMD_OP_MASK         0x00000003u
#define ATC_SLC_MAINT_CMD_RANGE_SHIFT     4u
#define ATC_SLC_MAINT_CMD_RANGE_MASK      0x00000010u
#define ATC_SLC_MAINT_CMD_START_SHIFT     31u
#define ATC_SLC_MAINT_CMD_START_MASK      0x80000000u
#define ATC_SLC_MAINT_OP_CLEAN            1u
#define ATC_SLC_MAINT_OP_INVALIDATE       2u
#define ATC_SLC_MAINT_OP_CLEAN_INVALIDATE 3u

/* Set bits above SET_W - 1 are ignored */
#define ATC_SLC_MAINT_SETWAY_OFFSET       0x028u
#define ATC_SLC_MAINT_SETWAY_RESET        0x00000000u
#define ATC_SLC_MAINT_SETWAY_SET_SHIFT    0u
#define ATC_SLC_MAINT_SETWAY_SET_MASK     0x0000FFFFu
#define ATC_SLC_MAINT_SETWAY_WAY_SHIFT    16u
#define ATC_SLC_MAINT_SETWAY_WAY_MASK     0x000F0000u

#define ATC_SLC_MAINT_ADDR_LO_OFFSET      0x02Cu
#define ATC_SLC_MAINT_ADDR_LO_RESET       0x00000000u
#define ATC_SLC_MAINT_ADDR_LO_ADDR_SHIFT  6u
#define ATC_SLC_MAINT_ADDR_LO_ADDR_MASK   0xFFFFFFC0u

#define ATC_SLC_MAINT_ADDR_HI_OFFSET      0x030u
#define ATC_SLC_MAINT_ADDR_HI_RESET       0x00000000u
#define ATC_SLC_MAINT_ADDR_HI_ADDR_SHIFT  0u
#define ATC_SLC_MAINT_ADDR_HI_ADDR_MASK   0x0000FFFFu

#define ATC_SLC_MAINT_COUNT_OFFSET        0x034u
#define ATC_SLC_MAINT_COUNT_RESET         0x00000000u

/* Error counters and log */
#define ATC_SLC_ECC_CORR_OFFSET           0x040u
#define ATC_SLC_ECC_CORR_RESET            0x00000000u

#define ATC_SLC_ECC_UNCORR_OFFSET         0x044u
#define ATC_SLC_ECC_UNCORR_RESET          0x00000000u

#define ATC_SLC_ERR_ADDR_LO_OFFSET        0x048u
#define ATC_SLC_ERR_ADDR_LO_RESET         0x00000000u

/* Address bits are read only, writing 1 to VALID clears it */
#define ATC_SLC_ERR_ADDR_HI_OFFSET        0x04Cu
#define ATC_SLC_ERR_ADDR_HI_RESET         0x00000000u
#define ATC_SLC_ERR_ADDR_HI_ADDR_SHIFT    0u
#define ATC_SLC_ERR_ADDR_HI_ADDR_MASK     0x0000FFFFu
#define ATC_SLC_ERR_ADDR_HI_VALID_SHIFT   31u
#define ATC_SLC_ERR_ADDR_HI_VALID_MASK    0x80000000u

#define ATC_SLC_POISON_LOST_OFFSET        0x054u
#define ATC_SLC_POISON_LOST_RESET         0x00000000u

/* DOUBLE wins when both are set */
#define ATC_SLC_ERR_INJECT_OFFSET         0x058u
#define ATC_SLC_ERR_INJECT_RESET          0x00000000u
#define ATC_SLC_ERR_INJECT_SINGLE_SHIFT   0u
#define ATC_SLC_ERR_INJECT_SINGLE_MASK    0x00000001u
#define ATC_SLC_ERR_INJECT_DOUBLE_SHIFT   1u
#define ATC_SLC_ERR_INJECT_DOUBLE_MASK    0x00000002u
#define ATC_SLC_ERR_INJECT_WORD_SHIFT     4u
#define ATC_SLC_ERR_INJECT_WORD_MASK      0x00000070u

/* Poison table, one entry at a time through POISON_IDX */
#define ATC_SLC_POISON_IDX_OFFSET         0x060u
#define ATC_SLC_POISON_IDX_RESET          0x00000000u
#define ATC_SLC_POISON_IDX_ENTRY_SHIFT    0u
#define ATC_SLC_POISON_IDX_ENTRY_MASK     0x00000007u

#define ATC_SLC_POISON_ADDR_LO_OFFSET     0x064u
#define ATC_SLC_POISON_ADDR_LO_RESET      0x00000000u

#define ATC_SLC_POISON_ADDR_HI_OFFSET     0x068u
#define ATC_SLC_POISON_ADDR_HI_RESET      0x00000000u
#define ATC_SLC_POISON_ADDR_HI_ADDR_SHIFT 0u
#define ATC_SLC_POISON_ADDR_HI_ADDR_MASK  0x0000FFFFu
#define ATC_SLC_POISON_ADDR_HI_VALID_SHIFT 31u
#define ATC_SLC_POISON_ADDR_HI_VALID_MASK 0x80000000u

#define ATC_SLC_POISON_CLEAR_OFFSET       0x06Cu
#define ATC_SLC_POISON_CLEAR_RESET        0x00000000u
#define ATC_SLC_POISON_CLEAR_ENTRY_SHIFT  0u
#define ATC_SLC_POISON_CLEAR_ENTRY_MASK   0x00000001u

/* Per-class registers, c from 0 to 15 */
#define ATC_SLC_PDP_PD_OFFSET(c)          (0x080u + 4u * (uint32_t)(c))
#define ATC_SLC_PDP_PD_RESET              0x00000010u
#define ATC_SLC_PDP_PD_VALUE_SHIFT        0u
#define ATC_SLC_PDP_PD_VALUE_MASK         0x0000007Fu

#define ATC_SLC_WAY_MASK_OFFSET(c)        (0x100u + 4u * (uint32_t)(c))
#define ATC_SLC_WAY_MASK_RESET            0x0000FFFFu
#define ATC_SLC_WAY_MASK_WAYS_SHIFT       0u
#define ATC_SLC_WAY_MASK_WAYS_MASK        0x0000FFFFu

#define ATC_SLC_MSHR_QUOTA_OFFSET(c)      (0x140u + 4u * (uint32_t)(c))
#define ATC_SLC_MSHR_QUOTA_RESET          0x00001001u
#define ATC_SLC_MSHR_QUOTA_RESERVE_SHIFT  0u
#define ATC_SLC_MSHR_QUOTA_RESERVE_MASK   0x0000003Fu
#define ATC_SLC_MSHR_QUOTA_MAX_SHIFT      8u
#define ATC_SLC_MSHR_QUOTA_MAX_MASK       0x00003F00u
#define ATC_SLC_MSHR_QUOTA_RESERVE_SUM_MAX 31u

/* Read and write tracker quotas: MAX from 1 to the tracker count */
#define ATC_SLC_RD_QUOTA_OFFSET(c)        (0x180u + 4u * (uint32_t)(c))
#define ATC_SLC_RD_QUOTA_RESET            0x00004001u
#define ATC_SLC_RD_QUOTA_RESERVE_SHIFT    0u
#define ATC_SLC_RD_QUOTA_RESERVE_MASK     0x0000007Fu
#define ATC_SLC_RD_QUOTA_MAX_SHIFT        8u
#define ATC_SLC_RD_QUOTA_MAX_MASK         0x00007F00u
#define ATC_SLC_RD_QUOTA_TRACKERS         64u
#define ATC_SLC_RD_QUOTA_RESERVE_SUM_MAX  63u

#define ATC_SLC_WR_QUOTA_OFFSET(c)        (0x1C0u + 4u * (uint32_t)(c))
#define ATC_SLC_WR_QUOTA_RESET            0x00002001u
#define ATC_SLC_WR_QUOTA_RESERVE_SHIFT    0u
#define ATC_SLC_WR_QUOTA_RESERVE_MASK     0x0000003Fu
#define ATC_SLC_WR_QUOTA_MAX_SHIFT        8u
#define ATC_SLC_WR_QUOTA_MAX_MASK         0x00003F00u
#define ATC_SLC_WR_QUOTA_TRACKERS         32u
#define ATC_SLC_WR_QUOTA_RESERVE_SUM_MAX  31u

/* Lookup counters, 32 bits, cleared by any write */
#define ATC_SLC_HIT_OFFSET(c)             (0x200u + 16u * (uint32_t)(c))
#define ATC_SLC_MISS_OFFSET(c)            (0x204u + 16u * (uint32_t)(c))
#define ATC_SLC_BYPASS_OFFSET(c)          (0x208u + 16u * (uint32_t)(c))
#define ATC_SLC_EVICT_OFFSET(c)           (0x20Cu + 16u * (uint32_t)(c))
#define ATC_SLC_COUNTER_RESET             0x00000000u

/* Field helpers */
#define ATC_SLC_FIELD_GET(value, name) \
  (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define ATC_SLC_FIELD_PUT(value, name) \
  (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

#endif /* ATC_SLC_REGS_H */
