/* Sioule-RRU register map */

#ifndef SRR_REGS_H
#define SRR_REGS_H

#include <stdint.h>

/* Register offsets */
#define SRR_ID_OFFSET                0x000u
#define SRR_CTRL_OFFSET              0x004u
#define SRR_COMMAND_OFFSET           0x008u
#define SRR_STATUS_OFFSET            0x00Cu
#define SRR_INTERVAL_OFFSET          0x010u
#define SRR_WATERMARK_OFFSET         0x014u
#define SRR_RETRY_LIMIT_OFFSET       0x018u
#define SRR_OCCUPANCY_OFFSET         0x01Cu
#define SRR_BOOT_ADDR_OFFSET(core)   (0x020u + 4u * (core))
#define SRR_REGION_BASE_OFFSET(n)    (0x040u + 8u * (n))
#define SRR_REGION_SIZE_OFFSET(n)    (0x044u + 8u * (n))
#define SRR_ERR_INFO_OFFSET          0x080u
#define SRR_ERR_ADDR_OFFSET          0x084u
#define SRR_ERR_COUNT_OFFSET         0x088u
#define SRR_IRQ_STATUS_OFFSET        0x090u
#define SRR_IRQ_ENABLE_OFFSET        0x094u
#define SRR_ST_J_PATTERN_OFFSET(n)   (0x100u + 4u * (n))
#define SRR_ST_J_FLIP_OFFSET         0x10Cu
#define SRR_ST_C_PATTERN_OFFSET      0x110u
#define SRR_ST_C_FLIP_OFFSET         0x114u
#define SRR_ST_CMP_PATTERN_OFFSET    0x118u
#define SRR_ST_CMP_FLIP_OFFSET       0x11Cu
#define SRR_ST_REQ_PATTERN_OFFSET    0x120u
#define SRR_ST_REQ_FLIP_OFFSET       0x124u
#define SRR_ST_J_RESULT_OFFSET(k)    (0x140u + 4u * (k))
#define SRR_ST_C_RESULT_OFFSET(k)    (0x160u + 4u * (k))
#define SRR_ST_CMP_RESULT_OFFSET     0x180u
#define SRR_ST_REQ_RESULT_OFFSET     0x184u
#define SRR_ST_TAG_COMMAND_OFFSET    0x188u
#define SRR_ST_TAG_STATUS_OFFSET     0x18Cu
#define SRR_CNT_COMMIT_OFFSET(ctx)   (0x200u + 4u * (ctx))
#define SRR_CNT_VP_OFFSET(trigger)   (0x210u + 4u * (trigger))
#define SRR_CNT_RB_OFFSET(cause)     (0x240u + 4u * (cause))
#define SRR_CNT_CORRECTED_OFFSET     0x280u
#define SRR_CNT_UNCORRECTABLE_OFFSET 0x284u
#define SRR_CNT_SLVERR_OFFSET        0x288u
#define SRR_CNT_FULL_STALL_OFFSET(c) (0x28Cu + 4u * (c))
#define SRR_PEAK_OCCUPANCY_OFFSET    0x294u

#define SRR_NUM_REGIONS      4u
#define SRR_ST_RESULT_SLOTS  8u

/* Reset values */
#define SRR_ID_VALUE            0x53520100u
#define SRR_INTERVAL_RESET      0x00000100u
#define SRR_WATERMARK_RESET     0x00000060u
#define SRR_RETRY_LIMIT_RESET   0x00000003u
#define SRR_IRQ_ENABLE_RESET    0x00000010u

/* Legal ranges */
#define SRR_INTERVAL_MIN   16u
#define SRR_INTERVAL_MAX   1024u
#define SRR_WATERMARK_MIN  1u
#define SRR_WATERMARK_MAX  128u

/* CTRL fields */
#define SRR_CTRL_MODE          (1u << 0)
#define SRR_CTRL_SELFTEST      (1u << 1)
#define SRR_MODE_LOCKSTEP      0u
#define SRR_MODE_SPLIT         1u

/* COMMAND bits, exactly one per write */
#define SRR_COMMAND_START      (1u << 0)
#define SRR_COMMAND_DRAIN      (1u << 1)
#define SRR_COMMAND_RESUME     (1u << 2)
#define SRR_COMMAND_FORCE_VP   (1u << 3)

/* STATUS fields */
#define SRR_STATUS_MODE        (1u << 0)
#define SRR_STATUS_DRAINED     (1u << 1)
#define SRR_STATUS_ESCALATED   (1u << 2)
#define SRR_STATUS_STARTED     (1u << 3)
#define SRR_STATUS_DRAIN_REQ   (1u << 4)
#define SRR_STATUS_CTX_STATE_SHIFT(ctx)  (8u + 4u * (ctx))
#define SRR_STATUS_CTX_STATE_MASK        0x7u
#define SRR_STATUS_CTX_STATE(status, ctx) \
  (((status) >> SRR_STATUS_CTX_STATE_SHIFT(ctx)) & SRR_STATUS_CTX_STATE_MASK)

/* Context states */
#define SRR_CTX_HALTED     0u
#define SRR_CTX_RUNNING    1u
#define SRR_CTX_ABORTING   2u
#define SRR_CTX_RESTORING  3u
#define SRR_CTX_DRAINING   4u
#define SRR_CTX_DRAINED    5u
#define SRR_CTX_ESCALATED  6u

/* Field masks of the epoch registers */
#define SRR_INTERVAL_MASK     0x000007FFu
#define SRR_WATERMARK_MASK    0x000000FFu
#define SRR_RETRY_LIMIT_MASK  0x0000000Fu
#define SRR_OCCUPANCY_MASK    0x000000FFu
#define SRR_BOOT_ADDR_MASK    0xFFFFFFFCu

/* Device regions, 4 KiB pages */
#define SRR_PAGE_SHIFT             12u
#define SRR_REGION_BASE_MASK       0xFFFFF000u
#define SRR_REGION_SIZE_MASK       0x000FFFFFu

/* ERR_INFO fields */
#define SRR_ERR_INFO_CAUSE_SHIFT          0u
#define SRR_ERR_INFO_CAUSE_MASK           0xFu
#define SRR_ERR_INFO_CONTEXT              (1u << 4)
#define SRR_ERR_INFO_VALIDATED            (1u << 5)
#define SRR_ERR_INFO_UNCORRECTABLE        (1u << 6)
#define SRR_ERR_INFO_SYNDROME_SHIFT       8u
#define SRR_ERR_INFO_SYNDROME_MASK        0xFFu
#define SRR_ERR_INFO_VALID                (1u << 31)

/* Error cause codes */
#define SRR_ERR_NONE             0u
#define SRR_ERR_COMMIT_MISMATCH  1u
#define SRR_ERR_AXI_MISMATCH     2u
#define SRR_ERR_PARITY           3u
#define SRR_ERR_STORE_CHECK      4u
#define SRR_ERR_JOURNAL_SINGLE   5u
#define SRR_ERR_JOURNAL_DOUBLE   6u
#define SRR_ERR_TAG_PARITY       7u
#define SRR_ERR_CHECKPOINT_ECC   8u
#define SRR_ERR_JOURNAL_STATE    9u
#define SRR_ERR_DRAIN_RESPONSE   10u
#define SRR_ERR_RETRY_LIMIT      11u
#define SRR_ERR_SYSTEM_WINDOW    12u
#define SRR_ERR_DEVICE_REPLAY    13u

/* Interrupt bits, IRQ_STATUS and IRQ_ENABLE */
#define SRR_IRQ_ROLLBACK    (1u << 0)
#define SRR_IRQ_CORRECTED   (1u << 1)
#define SRR_IRQ_DRAIN_ERR   (1u << 2)
#define SRR_IRQ_DRAINED     (1u << 3)
#define SRR_IRQ_ESCALATION  (1u << 4)

/* Self-test flip registers */
#define SRR_ST_J_CODE_BITS        75u
#define SRR_ST_C_CODE_BITS        39u
#define SRR_ST_CMP_RECORD_BITS    204u
#define SRR_ST_REQ_RECORD_BITS    158u
#define SRR_ST_J_PATTERN2_MASK    0x7u
#define SRR_ST_FLIP_POS0_SHIFT    0u
#define SRR_ST_FLIP_EN0           (1u << 7)
#define SRR_ST_FLIP_POS1_SHIFT    8u
#define SRR_ST_FLIP_EN1           (1u << 15)
#define SRR_ST_J_FLIP_POS_MASK    0x7Fu
#define SRR_ST_C_FLIP_POS_MASK    0x3Fu
#define SRR_ST_CMP_FLIP_POS_MASK  0xFFu
#define SRR_ST_CMP_FLIP_EN        (1u << 8)
#define SRR_ST_REQ_FLIP_POS_MASK  0xFFu
#define SRR_ST_REQ_FLIP_EN        (1u << 8)

/* Self-test result fields */
#define SRR_ST_RESULT_CLASS_MASK      0x3u
#define SRR_ST_RESULT_DATA_MATCH      (1u << 2)
#define SRR_ST_RESULT_SYNDROME_SHIFT  8u
#define SRR_ST_RESULT_SYNDROME_MASK   0xFFu
#define SRR_ST_CMP_RESULT_MISMATCH    (1u << 0)
#define SRR_ST_REQ_RESULT_MISMATCH    (1u << 0)
#define SRR_ECC_CLEAN      0u
#define SRR_ECC_CORRECTED  1u
#define SRR_ECC_DOUBLE     2u

/* Tag checker self-test, ST_TAG_COMMAND and ST_TAG_STATUS */
#define SRR_ST_TAG_START          (1u << 0)
#define SRR_ST_TAG_BUSY           (1u << 0)
#define SRR_ST_TAG_DONE           (1u << 1)
#define SRR_ST_TAG_FAIL           (1u << 2)
#define SRR_ST_TAG_FIRST_SHIFT    8u
#define SRR_ST_TAG_FIRST_MASK     0x7Fu
#define SRR_ST_TAG_COUNT_SHIFT    16u
#define SRR_ST_TAG_COUNT_MASK     0xFFu
#define SRR_ST_TAG_STEPS          49u

/* Self-test result slots */
#define SRR_ST_J_SLOT_FORWARD_BANK0  0u
#define SRR_ST_J_SLOT_FORWARD_BANK1  1u
#define SRR_ST_J_SLOT_DRAIN_BANK0    2u
#define SRR_ST_J_SLOT_DRAIN_BANK1    3u
#define SRR_ST_J_SLOT_MERGE          4u
#define SRR_ST_J_SLOT_TAG_REPAIR     5u
#define SRR_ST_C_SLOT_FILE0_WORD_A   0u
#define SRR_ST_C_SLOT_FILE0_WORD_B   1u
#define SRR_ST_C_SLOT_FILE1_WORD_A   2u
#define SRR_ST_C_SLOT_FILE1_WORD_B   3u

/* VP triggers, the index of SRR_CNT_VP_OFFSET */
#define SRR_VP_INTERVAL   0u
#define SRR_VP_WATERMARK  1u
#define SRR_VP_DEVICE     2u
#define SRR_VP_SYSTEM     3u
#define SRR_VP_DRAIN      4u
#define SRR_VP_FORCE      5u

/* Register access on a memory-mapped base */
#define SRR_REG(base, offset) (*(volatile uint32_t *)((uintptr_t)(base) + (offset)))

#endif
