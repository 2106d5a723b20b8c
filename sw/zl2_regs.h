/* Zarasai-L2 APB register offsets and fields. */

#ifndef ZL2_REGS_H
#define ZL2_REGS_H

/* Global registers */
#define ZL2_ID                      0x000u
#define ZL2_VERSION                 0x004u
#define ZL2_CONFIG                  0x008u
#define ZL2_STATUS                  0x00Cu
#define ZL2_CTRL                    0x010u
#define ZL2_THRESH                  0x014u
#define ZL2_RATE_CAP                0x018u
#define ZL2_IRQ_STATUS              0x020u
#define ZL2_IRQ_ENABLE              0x024u
#define ZL2_ERR_INFO                0x028u
#define ZL2_ERR_ADDR_LO             0x02Cu
#define ZL2_ERR_ADDR_HI             0x030u
#define ZL2_PIN_PAGE                0x040u
#define ZL2_PIN_CMD                 0x044u
#define ZL2_PIN_STATUS              0x048u
#define ZL2_MAP_QUERY               0x04Cu
#define ZL2_MAP_RESULT              0x050u
#define ZL2_MAP_FRAME               0x054u
#define ZL2_MAINT_ADDR_LO           0x060u
#define ZL2_MAINT_ADDR_HI           0x064u
#define ZL2_MAINT_CMD               0x068u
#define ZL2_MAINT_STATUS            0x06Cu

/* Per-bank registers */
#define ZL2_BANK_BASE(b)            (0x100u + 0x40u * (unsigned)(b))
#define ZL2_BANK_LOCAL_HITS(b)      (ZL2_BANK_BASE(b) + 0x00u)
#define ZL2_BANK_REMOTE_HITS(b)     (ZL2_BANK_BASE(b) + 0x04u)
#define ZL2_BANK_MISSES(b)          (ZL2_BANK_BASE(b) + 0x08u)
#define ZL2_BANK_MIGRATIONS(b)      (ZL2_BANK_BASE(b) + 0x0Cu)
#define ZL2_BANK_CANCELS(b)         (ZL2_BANK_BASE(b) + 0x10u)
#define ZL2_BANK_ECC_CORRECTED(b)   (ZL2_BANK_BASE(b) + 0x14u)
#define ZL2_BANK_ECC_UNCORRECTABLE(b) (ZL2_BANK_BASE(b) + 0x18u)
#define ZL2_BANK_PARITY(b)          (ZL2_BANK_BASE(b) + 0x1Cu)
#define ZL2_BANK_STATUS(b)          (ZL2_BANK_BASE(b) + 0x20u)

/* Fixed values */
#define ZL2_ID_VALUE                0x5A4C3200u
#define ZL2_VERSION_VALUE           0x00010000u

/* CONFIG */
#define ZL2_CONFIG_LOG2_BANKS_SHIFT      0
#define ZL2_CONFIG_LOG2_BANKS_MASK       0x0000001Fu
#define ZL2_CONFIG_LOG2_BANK_BYTES_SHIFT 8
#define ZL2_CONFIG_LOG2_BANK_BYTES_MASK  0x00001F00u
#define ZL2_CONFIG_RING_512              (1u << 16)
#define ZL2_CONFIG_REMAP_EIGHTHS_SHIFT   20
#define ZL2_CONFIG_REMAP_EIGHTHS_MASK    0x0FF00000u

/* STATUS */
#define ZL2_STATUS_INIT_DONE        (1u << 0)
#define ZL2_STATUS_MIGRATING        (1u << 1)

/* CTRL, reset 0x0000000E */
#define ZL2_CTRL_MIGRATION_EN       (1u << 0)
#define ZL2_CTRL_SOLO_EN            (1u << 1)
#define ZL2_CTRL_SHARER_EN          (1u << 2)
#define ZL2_CTRL_SCRUB_EN           (1u << 3)
#define ZL2_CTRL_RESET              0x0000000Eu

/* THRESH, reset T1 = 8, T2 = 32 */
#define ZL2_THRESH_T1_SHIFT         0
#define ZL2_THRESH_T1_MASK          0x0000003Fu
#define ZL2_THRESH_T2_SHIFT         8
#define ZL2_THRESH_T2_MASK          0x0000FF00u
#define ZL2_THRESH_RESET            0x00002008u

/* RATE_CAP, reset 256 */
#define ZL2_RATE_CAP_MASK           0x0000FFFFu
#define ZL2_RATE_CAP_RESET          256u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE bits, also ERR_INFO causes */
#define ZL2_CAUSE_ECC_UNCORRECTABLE 0
#define ZL2_CAUSE_TAG_PARITY        1
#define ZL2_CAUSE_REMAP_PARITY      2
#define ZL2_CAUSE_AXI_READ          3
#define ZL2_CAUSE_AXI_WRITE         4
#define ZL2_CAUSE_POISON_FLUSHED    5
#define ZL2_CAUSE_PIN_FAILED        6
#define ZL2_CAUSE_MAINT_DONE        7
#define ZL2_IRQ_BIT(cause)          (1u << (cause))
#define ZL2_IRQ_ALL                 0x000000FFu

/* ERR_INFO; a write to ERR_ADDR_HI clears it */
#define ZL2_ERR_INFO_VALID          (1u << 31)
#define ZL2_ERR_INFO_MULTIPLE       (1u << 30)
#define ZL2_ERR_INFO_SOURCE_SHIFT   16
#define ZL2_ERR_INFO_SOURCE_MASK    0x001F0000u
#define ZL2_ERR_INFO_COUNT_SHIFT    8
#define ZL2_ERR_INFO_COUNT_MASK     0x0000FF00u
#define ZL2_ERR_INFO_CAUSE_MASK     0x0000000Fu
#define ZL2_ERR_SOURCE_BRIDGE(n)    (16u + (unsigned)(n))

/* ERR_ADDR_HI holds PA[43:32] */
#define ZL2_ERR_ADDR_HI_MASK        0x00000FFFu

/* BANK_STATUS */
#define ZL2_BANK_STATUS_INIT_DONE   (1u << 0)
#define ZL2_BANK_STATUS_QUARANTINED (1u << 1)

/* PIN_CMD */
#define ZL2_PIN_CMD_BANK_MASK       0x0000000Fu
#define ZL2_PIN_CMD_UNPIN           (1u << 8)

/* PIN_STATUS */
#define ZL2_PIN_STATUS_BUSY         (1u << 0)
#define ZL2_PIN_STATUS_DONE         (1u << 1)
#define ZL2_PIN_STATUS_FAILED       (1u << 2)
#define ZL2_PIN_STATUS_CAUSE_SHIFT  4
#define ZL2_PIN_STATUS_CAUSE_MASK   0x000000F0u
#define ZL2_PIN_CAUSE_BUSY_BANK     1
#define ZL2_PIN_CAUSE_NO_FRAME      2
#define ZL2_PIN_CAUSE_PINNED        3
#define ZL2_PIN_CAUSE_TABLE_FULL    4
#define ZL2_PIN_CAUSE_QUARANTINE    5
#define ZL2_PIN_CAUSE_ERROR         6

/* MAP_RESULT */
#define ZL2_MAP_RESULT_DONE         (1u << 0)
#define ZL2_MAP_RESULT_MOVED        (1u << 1)
#define ZL2_MAP_RESULT_PINNED       (1u << 2)
#define ZL2_MAP_RESULT_ERROR        (1u << 3)
#define ZL2_MAP_RESULT_PHANTOM      (1u << 16)

/* MAINT_CMD */
#define ZL2_MAINT_CMD_OP_MASK       0x00000003u
#define ZL2_MAINT_CLEAN             1u
#define ZL2_MAINT_INVALIDATE        2u
#define ZL2_MAINT_FLUSH             3u
#define ZL2_MAINT_CMD_SETWAY        (1u << 2)
#define ZL2_MAINT_CMD_WAY_SHIFT     4
#define ZL2_MAINT_CMD_WAY_MASK      0x000000F0u
#define ZL2_MAINT_CMD_BANK_SHIFT    8
#define ZL2_MAINT_CMD_BANK_MASK     0x00000F00u
#define ZL2_MAINT_CMD_SET_SHIFT     16
#define ZL2_MAINT_CMD_SET_MASK      0x07FF0000u

/* MAINT_STATUS */
#define ZL2_MAINT_STATUS_BUSY       (1u << 0)
#define ZL2_MAINT_STATUS_DONE       (1u << 1)
#define ZL2_MAINT_STATUS_ERROR      (1u << 2)
#define ZL2_MAINT_STATUS_FOUND      (1u << 3)
#define ZL2_MAINT_STATUS_WRITTEN    (1u << 4)
#define ZL2_MAINT_STATUS_POISONED   (1u << 5)
#define ZL2_MAINT_STATUS_CAUSE_SHIFT 8
#define ZL2_MAINT_STATUS_CAUSE_MASK 0x00000F00u
#define ZL2_MAINT_CAUSE_DATA        1
#define ZL2_MAINT_CAUSE_TAG_PARITY  2
#define ZL2_MAINT_CAUSE_REMAP_PARITY 3
#define ZL2_MAINT_CAUSE_AXI_WRITE   4

#endif /* ZL2_REGS_H */
