#ifndef GZ_FUNNEL_REGS_H
#define GZ_FUNNEL_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define GZ_FUNNEL_ID                0x000u
#define GZ_FUNNEL_VERSION           0x004u
#define GZ_FUNNEL_CMD               0x008u
#define GZ_FUNNEL_STATUS            0x00Cu
#define GZ_FUNNEL_IRQ_STATUS        0x010u
#define GZ_FUNNEL_IRQ_ENABLE        0x014u
#define GZ_FUNNEL_CAPS              0x018u
#define GZ_FUNNEL_CTRL              0x01Cu
#define GZ_FUNNEL_POST_COUNT        0x020u
#define GZ_FUNNEL_INPUT_EN          0x024u
#define GZ_FUNNEL_WATERMARK         0x028u
#define GZ_FUNNEL_TRIG_ENTRY        0x02Cu
#define GZ_FUNNEL_BUF_WRPTR         0x030u
#define GZ_FUNNEL_BUF_RDPTR         0x034u
#define GZ_FUNNEL_BUF_LEVEL         0x038u

/* readout; a read of word 0 fetches the entry at BUF_RDPTR and waits for it */
#define GZ_FUNNEL_BUF_DATA(i)       (0x040u + 4u * (uint32_t)(i)) /* i = 0 to 3 */
#define GZ_FUNNEL_BUF_DATA_WORDS    4u
#define GZ_FUNNEL_BUF_TAG           0x050u

/* 48-bit counters and the timestamp: read _LO first, it latches _HI */
#define GZ_FUNNEL_ENTRY_COUNT_LO    0x060u
#define GZ_FUNNEL_ENTRY_COUNT_HI    0x064u  /* bits 15:0 */
#define GZ_FUNNEL_TIMESTAMP_LO      0x068u
#define GZ_FUNNEL_TIMESTAMP_HI      0x06Cu

/* 32-bit saturating counters */
#define GZ_FUNNEL_TRIG_MERGED       0x070u
#define GZ_FUNNEL_TRIG_REC_LOST     0x074u
#define GZ_FUNNEL_EVENTS_HALT       0x078u
#define GZ_FUNNEL_EVENTS_PULSE      0x07Cu

/* cross-trigger matrix, one word per channel */
#define GZ_FUNNEL_CHANNELS          4u
#define GZ_FUNNEL_CHAN_IN(c)        (0x080u + 4u * (uint32_t)(c)) /* c = 0 to 3 */
#define GZ_FUNNEL_CHAN_HALT(c)      (0x090u + 4u * (uint32_t)(c)) /* c = 0 to 3 */
#define GZ_FUNNEL_CHAN_OUT          0x0A0u

/* per input, n below CAPS.inputs */
#define GZ_FUNNEL_MAX_INPUTS        16u
#define GZ_FUNNEL_TAKEN_LO(n)       (0x100u + 8u * (uint32_t)(n))
#define GZ_FUNNEL_TAKEN_HI(n)       (0x104u + 8u * (uint32_t)(n))  /* bits 15:0 */
#define GZ_FUNNEL_EVENTS(n)         (0x180u + 4u * (uint32_t)(n))

/* RESET VALUES */
#define GZ_FUNNEL_ID_VALUE          0x475A4655u
#define GZ_FUNNEL_VERSION_VALUE     0x00010000u
#define GZ_FUNNEL_INPUT_EN_RESET(inputs)  ((uint32_t)((1ul << (inputs)) - 1u))

/* CMD BITS, one command per write */
#define GZ_FUNNEL_CMD_ARM_SHIFT         0u
#define GZ_FUNNEL_CMD_DISARM_SHIFT      1u
#define GZ_FUNNEL_CMD_PULSE_SHIFT       2u
#define GZ_FUNNEL_CMD_CLEAR_SHIFT       3u
#define GZ_FUNNEL_CMD_PULSE_CHAN_SHIFT  8u

#define GZ_FUNNEL_CMD_ARM           (1u << GZ_FUNNEL_CMD_ARM_SHIFT)
#define GZ_FUNNEL_CMD_DISARM        (1u << GZ_FUNNEL_CMD_DISARM_SHIFT)
#define GZ_FUNNEL_CMD_PULSE         (1u << GZ_FUNNEL_CMD_PULSE_SHIFT)
#define GZ_FUNNEL_CMD_CLEAR         (1u << GZ_FUNNEL_CMD_CLEAR_SHIFT)
#define GZ_FUNNEL_CMD_PULSE_CHAN_MASK  0x00000F00u
#define GZ_FUNNEL_CMD_PULSE_CHAN(c)    (1u << (GZ_FUNNEL_CMD_PULSE_CHAN_SHIFT + (uint32_t)(c)))

/* STATUS */
#define GZ_FUNNEL_STATUS_STATE_SHIFT      0u
#define GZ_FUNNEL_STATUS_STATE_MASK       0x00000003u
#define GZ_FUNNEL_STATUS_WRAPPED_SHIFT    2u
#define GZ_FUNNEL_STATUS_WRAPPED          0x00000004u
#define GZ_FUNNEL_STATUS_BUSY_SHIFT       3u
#define GZ_FUNNEL_STATUS_BUSY             0x00000008u
#define GZ_FUNNEL_STATUS_FIFO_SHIFT       4u
#define GZ_FUNNEL_STATUS_FIFO             0x00000010u  /* applied mode */
#define GZ_FUNNEL_STATUS_STOP_FULL_SHIFT  5u
#define GZ_FUNNEL_STATUS_STOP_FULL        0x00000020u  /* applied option */
#define GZ_FUNNEL_STATUS_REASON_SHIFT     6u
#define GZ_FUNNEL_STATUS_REASON_MASK      0x000000C0u

/* run states in STATUS.state */
#define GZ_FUNNEL_STATE_DISARMED    0u
#define GZ_FUNNEL_STATE_ARMED       1u
#define GZ_FUNNEL_STATE_POST        2u
#define GZ_FUNNEL_STATE_STOPPED     3u

/* stop reasons, in STATUS.reason and the STOP record */
#define GZ_FUNNEL_STOP_POST_COUNT   0u
#define GZ_FUNNEL_STOP_DISARM       1u
#define GZ_FUNNEL_STOP_FULL         2u

/* IRQ_STATUS AND IRQ_ENABLE */
#define GZ_FUNNEL_IRQ_STOPPED_SHIFT   0u
#define GZ_FUNNEL_IRQ_CAPTURE_SHIFT   1u
#define GZ_FUNNEL_IRQ_LEVEL_SHIFT     2u
#define GZ_FUNNEL_IRQ_REC_LOST_SHIFT  3u
#define GZ_FUNNEL_IRQ_CHANNEL_SHIFT   4u

#define GZ_FUNNEL_IRQ_STOPPED       (1u << GZ_FUNNEL_IRQ_STOPPED_SHIFT)
#define GZ_FUNNEL_IRQ_CAPTURE       (1u << GZ_FUNNEL_IRQ_CAPTURE_SHIFT)
#define GZ_FUNNEL_IRQ_LEVEL         (1u << GZ_FUNNEL_IRQ_LEVEL_SHIFT)
#define GZ_FUNNEL_IRQ_REC_LOST      (1u << GZ_FUNNEL_IRQ_REC_LOST_SHIFT)
#define GZ_FUNNEL_IRQ_CHANNEL(c)    (1u << (GZ_FUNNEL_IRQ_CHANNEL_SHIFT + (uint32_t)(c)))
#define GZ_FUNNEL_IRQ_CHANNEL_MASK  0x000000F0u
#define GZ_FUNNEL_IRQ_ALL           0x000000FFu

/* CAPS */
#define GZ_FUNNEL_CAPS_INPUTS_SHIFT        0u
#define GZ_FUNNEL_CAPS_INPUTS_MASK         0x0000001Fu
#define GZ_FUNNEL_CAPS_LOG2_ENTRIES_SHIFT  8u
#define GZ_FUNNEL_CAPS_LOG2_ENTRIES_MASK   0x00000F00u

/* CTRL, applied at ARM */
#define GZ_FUNNEL_CTRL_FIFO         0x00000001u
#define GZ_FUNNEL_CTRL_STOP_FULL    0x00000002u

/* POST_COUNT, at most Entries - 2 */
#define GZ_FUNNEL_POST_COUNT_MASK   0x00003FFFu

/* WATERMARK and BUF_LEVEL */
#define GZ_FUNNEL_LEVEL_MASK        0x00007FFFu

/* TRIG_ENTRY, BUF_WRPTR and BUF_RDPTR */
#define GZ_FUNNEL_PTR_MASK          0x00003FFFu
#define GZ_FUNNEL_TRIG_ENTRY_VALID  0x80000000u

/* CHAN_IN: inputs in bits 15:0 and halt_i */
#define GZ_FUNNEL_CHAN_IN_HALT      0x00010000u

/* CHAN_OUT */
#define GZ_FUNNEL_CHAN_OUT_CAPTURE_SHIFT  0u
#define GZ_FUNNEL_CHAN_OUT_CAPTURE_MASK   0x0000000Fu
#define GZ_FUNNEL_CHAN_OUT_UPWARD_SHIFT   8u
#define GZ_FUNNEL_CHAN_OUT_UPWARD_MASK    0x00000F00u

/* BUF_TAG */
#define GZ_FUNNEL_TAG_KIND_SHIFT    14u
#define GZ_FUNNEL_TAG_KIND_MASK     0x0000C000u
#define GZ_FUNNEL_TAG_OLD           0x00002000u
#define GZ_FUNNEL_TAG_SRC_MASK      0x0000000Fu

/* entry kinds in BUF_TAG.kind */
#define GZ_FUNNEL_KIND_MONITOR      0u
#define GZ_FUNNEL_KIND_START        1u
#define GZ_FUNNEL_KIND_TRIGGER      2u
#define GZ_FUNNEL_KIND_STOP         3u

/* funnel records, by word of BUF_DATA (record bits 32i+31:32i in word i) */
#define GZ_FUNNEL_REC_TS_LO_WORD    0u  /* timestamp bits 31:0, every funnel record */
#define GZ_FUNNEL_REC_TS_HI_WORD    1u  /* timestamp bits 63:32 */

/* START */
#define GZ_FUNNEL_START_MODE_WORD         2u
#define GZ_FUNNEL_START_FIFO              0x00000001u
#define GZ_FUNNEL_START_STOP_FULL         0x00000002u
#define GZ_FUNNEL_START_INPUT_EN_SHIFT    16u
#define GZ_FUNNEL_START_INPUT_EN_MASK     0xFFFF0000u
#define GZ_FUNNEL_START_POST_COUNT_WORD   3u
#define GZ_FUNNEL_START_POST_COUNT_MASK   0x00003FFFu

/* TRIGGER */
#define GZ_FUNNEL_TRIG_WORD               2u
#define GZ_FUNNEL_TRIG_CHANNELS_SHIFT     0u
#define GZ_FUNNEL_TRIG_CHANNELS_MASK      0x0000000Fu
#define GZ_FUNNEL_TRIG_SOURCE_SHIFT       4u
#define GZ_FUNNEL_TRIG_SOURCE_MASK        0x000001F0u
#define GZ_FUNNEL_TRIG_CAPTURE            0x00000200u

/* event sources in the TRIGGER record */
#define GZ_FUNNEL_SOURCE_HALT       16u
#define GZ_FUNNEL_SOURCE_PULSE      17u

/* STOP: entries bits 15:0 in word 2, bits 47:16 in word 3 */
#define GZ_FUNNEL_STOP_WORD               2u
#define GZ_FUNNEL_STOP_REASON_SHIFT       0u
#define GZ_FUNNEL_STOP_REASON_MASK        0x00000003u
#define GZ_FUNNEL_STOP_ENTRIES_LO_SHIFT   16u
#define GZ_FUNNEL_STOP_ENTRIES_LO_MASK    0xFFFF0000u
#define GZ_FUNNEL_STOP_ENTRIES_HI_WORD    3u

#endif /* GZ_FUNNEL_REGS_H */
