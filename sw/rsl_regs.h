/* Realgar-SCL register map, byte offsets from the block's APB base */
#ifndef RSL_REGS_H
#define RSL_REGS_H

/* Offsets */
#define RSL_REG_ID              0x000u
#define RSL_REG_CTRL            0x004u
#define RSL_REG_STATUS          0x008u
#define RSL_REG_IRQ_STATUS      0x00Cu
#define RSL_REG_IRQ_ENABLE      0x010u
#define RSL_REG_ERR_CAUSE       0x014u
#define RSL_REG_JOB_BASE_LO     0x020u
#define RSL_REG_JOB_BASE_HI     0x024u
#define RSL_REG_JOB_SIZE        0x028u
#define RSL_REG_JOB_PROD        0x02Cu
#define RSL_REG_JOB_CONS        0x030u
#define RSL_REG_RES_BASE_LO     0x040u
#define RSL_REG_RES_BASE_HI     0x044u
#define RSL_REG_RES_SIZE        0x048u
#define RSL_REG_RES_PROD        0x04Cu
#define RSL_REG_RES_CONS        0x050u
#define RSL_REG_REGION(r)       (0x080u + 4u * (unsigned)(r))
#define RSL_REG_CNT_DECODES     0x100u
#define RSL_REG_CNT_SHARED      0x104u
#define RSL_REG_CNT_LATE        0x108u
#define RSL_REG_CNT_DROPPED     0x10Cu
#define RSL_REG_CNT_SECOND      0x110u
#define RSL_REG_HIST_VALID      0x114u

#define RSL_REGIONS             8u
#define RSL_ID_VALUE            0x52534C01u

/* CTRL */
#define RSL_CTRL_ENABLE         (1u << 0)
#define RSL_CTRL_EARLY_TERM     (1u << 1)
#define RSL_CTRL_SOFT_RESET     (1u << 2)
#define RSL_CTRL_FAST_NODES     (1u << 3)
#define RSL_CTRL_ADAPTIVE_LIST  (1u << 4)
#define RSL_CTRL_RESET_VALUE    RSL_CTRL_FAST_NODES

/* STATUS */
#define RSL_STATUS_BUSY             (1u << 0)
#define RSL_STATUS_SOFT_RESET_BUSY  (1u << 1)
#define RSL_STATUS_JOB_HALTED       (1u << 2)
#define RSL_STATUS_RES_HALTED       (1u << 3)
#define RSL_STATUS_ENTRIES_SHIFT    8u
#define RSL_STATUS_ENTRIES_MASK     (0x7Fu << 8)
#define RSL_STATUS_OPEN_SLOTS_SHIFT 16u
#define RSL_STATUS_OPEN_SLOTS_MASK  (0x3u << 16)

/* IRQ_STATUS and IRQ_ENABLE, write 1 to clear a status bit */
#define RSL_IRQ_RESULT          (1u << 0)
#define RSL_IRQ_SLOT_DONE       (1u << 1)
#define RSL_IRQ_ERROR           (1u << 2)
#define RSL_IRQ_UCI_DONE        (1u << 3)
#define RSL_IRQ_ALL             0xFu

/* ERR_CAUSE, write 1 to clear */
#define RSL_ERR_JOB_AXI         (1u << 0)
#define RSL_ERR_RES_AXI         (1u << 1)
#define RSL_ERR_PAYLOAD_AXI     (1u << 2)
#define RSL_ERR_STREAM0_DROP    (1u << 3)
#define RSL_ERR_STREAM1_DROP    (1u << 4)
#define RSL_ERR_BAD_DESC        (1u << 5)
#define RSL_ERR_ALL             0x3Fu

/* Rings: bases are 32-byte aligned, sizes and indices count entries */
#define RSL_RING_BASE_LO_MASK   0xFFFFFFE0u
#define RSL_RING_BASE_HI_MASK   0xFFu
#define RSL_RING_INDEX_MASK     0xFFFFu

/* REGION r. The count can reach 336, but TUSER names units 0 to 255 of a
 * region only, so every unit of a candidate must stay below 256. */
#define RSL_REGION_BASE_SHIFT   0u
#define RSL_REGION_BASE_MASK    0x1FFu
#define RSL_REGION_COUNT_SHIFT  16u
#define RSL_REGION_COUNT_MASK   (0x1FFu << 16)

/* HIST_VALID */
#define RSL_HIST_ENTRIES        4u
#define RSL_HIST_VALID_MASK     0xFu

/* uci descriptor, word w holding descriptor bits 32w + 31 to 32w */
#define RSL_UCI_DESC_A_WORD         2u
#define RSL_UCI_DESC_A_SHIFT        0u
#define RSL_UCI_DESC_A_MASK         0x7FFu
#define RSL_UCI_DESC_E_WORD         2u
#define RSL_UCI_DESC_E_SHIFT        16u
#define RSL_UCI_DESC_E_MASK         (0x7FFFu << 16)
#define RSL_UCI_DESC_ADDR_LO_WORD   4u
#define RSL_UCI_DESC_ADDR_HI_WORD   5u
#define RSL_UCI_DESC_ADDR_HI_SHIFT  0u
#define RSL_UCI_DESC_ADDR_HI_MASK   0xFFu
#define RSL_UCI_ADDR_ALIGN          16u

/* UCI limits. E_MAX bounds a one-segment job's E and each segment's
 * floor(E/2), so a two-segment job takes E up to TWO_SEGMENT_E_MAX. */
#define RSL_UCI_A_MIN               12u
#define RSL_UCI_A_MAX               1706u
#define RSL_UCI_E_MAX               8192u
#define RSL_UCI_TWO_SEGMENT_E_MAX   16385u
#define RSL_UCI_SEGMENT_A           360u
#define RSL_UCI_SEGMENT_E           1088u
#define RSL_UCI_SEGMENT_A_ALWAYS    1013u

/* Code blocks of a UCI job of A payload bits and E coded bits */
static inline unsigned rsl_uci_segments(unsigned a, unsigned e)
{
    if (a >= RSL_UCI_SEGMENT_A_ALWAYS) return 2u;
    if (a >= RSL_UCI_SEGMENT_A && e >= RSL_UCI_SEGMENT_E) return 2u;
    return 1u;
}

#endif
