#ifndef GZ_LAT_REGS_H
#define GZ_LAT_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define GZ_LAT_ID                0x000u
#define GZ_LAT_VERSION           0x004u
#define GZ_LAT_CMD               0x008u
#define GZ_LAT_STATUS            0x00Cu
#define GZ_LAT_IRQ_STATUS        0x010u
#define GZ_LAT_IRQ_ENABLE        0x014u
#define GZ_LAT_ERROR             0x018u
#define GZ_LAT_SETTLE            0x01Cu
#define GZ_LAT_TRIG_ENABLE       0x020u
#define GZ_LAT_EVT_ENABLE        0x024u
#define GZ_LAT_REC_CTRL          0x028u
#define GZ_LAT_CAPS              0x02Cu
#define GZ_LAT_EVT_STATUS        0x030u
#define GZ_LAT_EVT_DATA(n)       (0x040u + 4u * (uint32_t)(n)) /* n = 0 to 3 */
#define GZ_LAT_EVT_DATA_WORDS    4u

#define GZ_LAT_SLOT_INDEX        0x050u
#define GZ_LAT_SLOT_STATUS       0x054u
#define GZ_LAT_SLOT_INFO         0x058u
#define GZ_LAT_SLOT_START        0x05Cu
#define GZ_LAT_SLOT_AGE          0x060u
#define GZ_LAT_SLOT_ADDR_LO      0x064u
#define GZ_LAT_SLOT_ADDR_HI      0x068u

#define GZ_LAT_CLASS_MAP(k)      (0x080u + 4u * (uint32_t)(k)) /* k = 0 to 15 */
#define GZ_LAT_CLASS_MAP_WORDS   16u

/* class configuration, one block of 0x20 per class */
#define GZ_LAT_CLASSES           8u
#define GZ_LAT_CLASS_CFG(c)      (0x100u + 0x20u * (uint32_t)(c))
#define GZ_LAT_TIMEOUT(c)        (GZ_LAT_CLASS_CFG(c) + 0x00u)
#define GZ_LAT_SLOW(c)           (GZ_LAT_CLASS_CFG(c) + 0x04u)
#define GZ_LAT_LIMIT(c)          (GZ_LAT_CLASS_CFG(c) + 0x08u)
#define GZ_LAT_BIN_CFG(c)        (GZ_LAT_CLASS_CFG(c) + 0x0Cu)
#define GZ_LAT_BIN_BASE(c)       (GZ_LAT_CLASS_CFG(c) + 0x10u)

/* statistics, one block of 0x40 per class and one for the block totals */
#define GZ_LAT_CLASS_STAT(c)     (0x200u + 0x40u * (uint32_t)(c))
#define GZ_LAT_TOTAL_STAT        0x400u
#define GZ_LAT_STAT_COMPL_LO     0x00u
#define GZ_LAT_STAT_COMPL_HI     0x04u  /* bits 15:0 */
#define GZ_LAT_STAT_LAT_SUM_LO   0x08u
#define GZ_LAT_STAT_LAT_SUM_HI   0x0Cu
#define GZ_LAT_STAT_LAT_MIN      0x10u
#define GZ_LAT_STAT_LAT_MAX      0x14u
#define GZ_LAT_STAT_ERRORS       0x18u
#define GZ_LAT_STAT_RETRIES      0x1Cu
#define GZ_LAT_STAT_ABANDONED    0x20u
#define GZ_LAT_STAT_REQUESTS_LO  0x24u
#define GZ_LAT_STAT_REQUESTS_HI  0x28u  /* bits 15:0 */
#define GZ_LAT_STAT_OUTSTANDING  0x2Cu
#define GZ_LAT_STAT_OUT_HWM      0x30u
#define GZ_LAT_CLASS_STAT_REG(c, off)  (GZ_LAT_CLASS_STAT(c) + (uint32_t)(off))
#define GZ_LAT_TOTAL_STAT_REG(off)     (GZ_LAT_TOTAL_STAT + (uint32_t)(off))

/* block counters */
#define GZ_LAT_UNTRACKED         0x440u
#define GZ_LAT_DUPLICATES        0x444u
#define GZ_LAT_ORPHANS           0x448u
#define GZ_LAT_STALE             0x44Cu
#define GZ_LAT_UNMATCHED         0x450u
#define GZ_LAT_TIMEOUTS          0x454u
#define GZ_LAT_EVT_DROPS         0x458u
#define GZ_LAT_TRIG_MERGED       0x45Cu
#define GZ_LAT_TIMESTAMP_LO      0x460u
#define GZ_LAT_TIMESTAMP_HI      0x464u

/* histogram bins, word 32c + b; a read has one wait state */
#define GZ_LAT_BINS              32u
#define GZ_LAT_HIST(c, b)        (0x800u + 4u * (GZ_LAT_BINS * (uint32_t)(c) + (uint32_t)(b)))

/* RESET VALUES */
#define GZ_LAT_ID_VALUE          0x475A4C54u
#define GZ_LAT_VERSION_VALUE     0x00010000u
#define GZ_LAT_STATUS_RESET      0x00000004u
#define GZ_LAT_SETTLE_RESET      0x0000FFFFu
#define GZ_LAT_TRIG_ENABLE_RESET 0x0000007Fu
#define GZ_LAT_EVT_ENABLE_RESET  0x0000007Fu
#define GZ_LAT_SLOW_RESET        0xFFFFFFFFu
#define GZ_LAT_LIMIT_RESET       0x000007FFu
#define GZ_LAT_LAT_MIN_RESET     0xFFFFFFFFu

/* CMD BITS, one per write */
#define GZ_LAT_CMD_ARM_SHIFT        0u
#define GZ_LAT_CMD_DISARM_SHIFT     1u
#define GZ_LAT_CMD_CLEAR_SHIFT      2u
#define GZ_LAT_CMD_EVT_POP_SHIFT    3u
#define GZ_LAT_CMD_SLOT_READ_SHIFT  4u

#define GZ_LAT_CMD_ARM           (1u << GZ_LAT_CMD_ARM_SHIFT)
#define GZ_LAT_CMD_DISARM        (1u << GZ_LAT_CMD_DISARM_SHIFT)
#define GZ_LAT_CMD_CLEAR         (1u << GZ_LAT_CMD_CLEAR_SHIFT)
#define GZ_LAT_CMD_EVT_POP       (1u << GZ_LAT_CMD_EVT_POP_SHIFT)
#define GZ_LAT_CMD_SLOT_READ     (1u << GZ_LAT_CMD_SLOT_READ_SHIFT)

/* STATUS */
#define GZ_LAT_STATUS_STATE_SHIFT          0u
#define GZ_LAT_STATUS_STATE_MASK           0x00000003u
#define GZ_LAT_STATUS_SETTLING_SHIFT       2u
#define GZ_LAT_STATUS_SETTLING             0x00000004u
#define GZ_LAT_STATUS_SLOT_BUSY_SHIFT      3u
#define GZ_LAT_STATUS_SLOT_BUSY            0x00000008u
#define GZ_LAT_STATUS_REC_PRESENTED_SHIFT  4u
#define GZ_LAT_STATUS_REC_PRESENTED        0x00000010u
#define GZ_LAT_STATUS_EVT_LEVEL_SHIFT      16u
#define GZ_LAT_STATUS_EVT_LEVEL_MASK       0x01FF0000u

/* run states in STATUS.state */
#define GZ_LAT_STATE_DISARMED    0u
#define GZ_LAT_STATE_ARMED       1u
#define GZ_LAT_STATE_HALTED      3u

/* sources, in IRQ_STATUS, IRQ_ENABLE, TRIG_ENABLE and EVT_ENABLE */
#define GZ_LAT_SRC_ORPHAN_SHIFT     0u
#define GZ_LAT_SRC_DUPLICATE_SHIFT  1u
#define GZ_LAT_SRC_ERROR_SHIFT      2u
#define GZ_LAT_SRC_SLOW_SHIFT       3u
#define GZ_LAT_SRC_LIMIT_SHIFT      4u
#define GZ_LAT_SRC_FULL_SHIFT       5u
#define GZ_LAT_SRC_TIMEOUT_SHIFT    6u

#define GZ_LAT_SRC_ORPHAN        (1u << GZ_LAT_SRC_ORPHAN_SHIFT)
#define GZ_LAT_SRC_DUPLICATE     (1u << GZ_LAT_SRC_DUPLICATE_SHIFT)
#define GZ_LAT_SRC_ERROR         (1u << GZ_LAT_SRC_ERROR_SHIFT)
#define GZ_LAT_SRC_SLOW          (1u << GZ_LAT_SRC_SLOW_SHIFT)
#define GZ_LAT_SRC_LIMIT         (1u << GZ_LAT_SRC_LIMIT_SHIFT)
#define GZ_LAT_SRC_FULL          (1u << GZ_LAT_SRC_FULL_SHIFT)
#define GZ_LAT_SRC_TIMEOUT       (1u << GZ_LAT_SRC_TIMEOUT_SHIFT)
#define GZ_LAT_SRC_ALL           0x0000007Fu

/* IRQ_STATUS AND IRQ_ENABLE BITS above the sources */
#define GZ_LAT_IRQ_CMD_ERR_SHIFT      8u
#define GZ_LAT_IRQ_HALTED_SHIFT       9u
#define GZ_LAT_IRQ_EVT_DROP_SHIFT     10u
#define GZ_LAT_IRQ_TRIG_MERGED_SHIFT  11u
#define GZ_LAT_IRQ_SLOT_DONE_SHIFT    12u

#define GZ_LAT_IRQ_CMD_ERR       (1u << GZ_LAT_IRQ_CMD_ERR_SHIFT)
#define GZ_LAT_IRQ_HALTED        (1u << GZ_LAT_IRQ_HALTED_SHIFT)
#define GZ_LAT_IRQ_EVT_DROP      (1u << GZ_LAT_IRQ_EVT_DROP_SHIFT)
#define GZ_LAT_IRQ_TRIG_MERGED   (1u << GZ_LAT_IRQ_TRIG_MERGED_SHIFT)
#define GZ_LAT_IRQ_SLOT_DONE     (1u << GZ_LAT_IRQ_SLOT_DONE_SHIFT)
#define GZ_LAT_IRQ_ALL           0x00001F7Fu

/* ERROR, write one to clear */
#define GZ_LAT_ERROR_CMD_REFUSED_SHIFT  0u
#define GZ_LAT_ERROR_CMD_REFUSED        0x00000001u
#define GZ_LAT_ERROR_POP_EMPTY_SHIFT    1u
#define GZ_LAT_ERROR_POP_EMPTY          0x00000002u

/* SETTLE */
#define GZ_LAT_SETTLE_MASK       0x0000FFFFu

/* REC_CTRL */
#define GZ_LAT_REC_CTRL_STREAM_EN      0x00000001u

/* CAPS */
#define GZ_LAT_CAPS_ID_W_SHIFT         0u
#define GZ_LAT_CAPS_ID_W_MASK          0x0000000Fu
#define GZ_LAT_CAPS_LOG2_SLOTS_SHIFT   8u
#define GZ_LAT_CAPS_LOG2_SLOTS_MASK    0x00000F00u
#define GZ_LAT_CAPS_ADDR_W_SHIFT       16u
#define GZ_LAT_CAPS_ADDR_W_MASK        0x007F0000u

/* EVT_STATUS */
#define GZ_LAT_EVT_STATUS_VALID        0x00000001u

/* event record, by word of EVT_DATA (record bits 32i+31:32i in word i) */
#define GZ_LAT_EVT_VALUE_WORD          0u  /* latency or age */
#define GZ_LAT_EVT_TS_LO_WORD          1u  /* timestamp bits 31:0 */
#define GZ_LAT_EVT_TS_HI_WORD          2u  /* timestamp bits 55:32 in bits 23:0 */
#define GZ_LAT_EVT_TS_HI_MASK          0x00FFFFFFu
#define GZ_LAT_EVT_ID_SHIFT            24u /* ID bits 7:0 in word 2 */
#define GZ_LAT_EVT_ID_LO_MASK          0xFF000000u
#define GZ_LAT_EVT_HEAD_WORD           3u  /* record bits 127:96 */
#define GZ_LAT_EVT_ID_HI_SHIFT         0u  /* ID bits 11:8 */
#define GZ_LAT_EVT_ID_HI_MASK          0x0000000Fu
#define GZ_LAT_EVT_SLOT_SHIFT          4u
#define GZ_LAT_EVT_SLOT_MASK           0x00003FF0u
#define GZ_LAT_EVT_CLASS_SHIFT         14u
#define GZ_LAT_EVT_CLASS_MASK          0x0001C000u
#define GZ_LAT_EVT_OPCODE_SHIFT        17u
#define GZ_LAT_EVT_OPCODE_MASK         0x00FE0000u
#define GZ_LAT_EVT_SOURCES_SHIFT       24u /* sources 5 to 0 */
#define GZ_LAT_EVT_SOURCES_MASK        0x3F000000u
#define GZ_LAT_EVT_CHANNEL_SHIFT       30u
#define GZ_LAT_EVT_CHANNEL_MASK        0xC0000000u
#define GZ_LAT_CHANNEL_RSP0            0u
#define GZ_LAT_CHANNEL_RSP1            1u
#define GZ_LAT_CHANNEL_REQ             2u
#define GZ_LAT_CHANNEL_SCAN            3u  /* a timeout */

/* SLOT_INDEX */
#define GZ_LAT_SLOT_INDEX_MASK         0x000003FFu  /* log2(Slots) bits used */

/* SLOT_STATUS */
#define GZ_LAT_SLOT_STATUS_BUSY        0x00000001u
#define GZ_LAT_SLOT_STATUS_DONE        0x00000002u

/* SLOT_INFO */
#define GZ_LAT_SLOT_INFO_VALID         0x00000001u
#define GZ_LAT_SLOT_INFO_REPORTED      0x00000002u
#define GZ_LAT_SLOT_INFO_OLD           0x00000004u
#define GZ_LAT_SLOT_INFO_CHANGED       0x00000008u
#define GZ_LAT_SLOT_INFO_CLASS_SHIFT   4u
#define GZ_LAT_SLOT_INFO_CLASS_MASK    0x00000070u
#define GZ_LAT_SLOT_INFO_OPCODE_SHIFT  8u
#define GZ_LAT_SLOT_INFO_OPCODE_MASK   0x00007F00u
#define GZ_LAT_SLOT_INFO_ID_SHIFT      16u
#define GZ_LAT_SLOT_INFO_ID_MASK       0x0FFF0000u

/* CLASS_MAP: class of opcode 8k+j in bits 4j+2:4j of word k */
#define GZ_LAT_OPCODES                 128u
#define GZ_LAT_CLASS_MAP_WORD(op)      ((uint32_t)(op) >> 3)
#define GZ_LAT_CLASS_MAP_SHIFT(op)     (4u * ((uint32_t)(op) & 7u))
#define GZ_LAT_CLASS_MAP_MASK(op)      (0x7u << GZ_LAT_CLASS_MAP_SHIFT(op))
#define GZ_LAT_CLASS_MAP_FIELD_MASK    0x7u

/* LIMIT and BIN_CFG */
#define GZ_LAT_LIMIT_MASK              0x000007FFu
#define GZ_LAT_BIN_CFG_LINEAR          0x00000001u
#define GZ_LAT_BIN_CFG_SHIFT_SHIFT     8u
#define GZ_LAT_BIN_CFG_SHIFT_MASK      0x00001F00u

/* statistics high words and counts */
#define GZ_LAT_STAT_HI16_MASK          0x0000FFFFu  /* COMPL_HI, REQUESTS_HI */
#define GZ_LAT_OUTSTANDING_MASK        0x000007FFu

#endif /* GZ_LAT_REGS_H */
