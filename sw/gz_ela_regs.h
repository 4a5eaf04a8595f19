#ifndef GZ_ELA_REGS_H
#define GZ_ELA_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define GZ_ELA_ID                0x000u
#define GZ_ELA_VERSION           0x004u
#define GZ_ELA_CMD               0x008u
#define GZ_ELA_STATUS            0x00Cu
#define GZ_ELA_IRQ_STATUS        0x010u
#define GZ_ELA_IRQ_ENABLE        0x014u
#define GZ_ELA_ERROR             0x018u

#define GZ_ELA_LANE_SEL_LO       0x020u
#define GZ_ELA_LANE_SEL_HI       0x024u
#define GZ_ELA_VEC_MASK_LO       0x028u
#define GZ_ELA_VEC_MASK_HI       0x02Cu
#define GZ_ELA_IDLE_VALUE_LO     0x030u
#define GZ_ELA_IDLE_VALUE_HI     0x034u
#define GZ_ELA_IDLE_CARE_LO      0x038u
#define GZ_ELA_IDLE_CARE_HI      0x03Cu
#define GZ_ELA_IDLE_CFG          0x040u
#define GZ_ELA_COMP_CFG          0x044u
#define GZ_ELA_TRIG_ENABLE       0x048u
#define GZ_ELA_EVT_ENABLE        0x04Cu

#define GZ_ELA_TBL_CTRL          0x060u
#define GZ_ELA_TBL_INDEX         0x064u
#define GZ_ELA_TBL_STATUS        0x068u
#define GZ_ELA_TBL_DATA(n)       (0x070u + 4u * (uint32_t)(n)) /* n = 0 to 7 */
#define GZ_ELA_TBL_DATA_WORDS    8u
#define GZ_ELA_PRE_FROM_LO       0x090u
#define GZ_ELA_PRE_FROM_HI       0x094u
#define GZ_ELA_PRE_TO_LO         0x098u
#define GZ_ELA_PRE_TO_HI         0x09Cu
#define GZ_ELA_PRE_FLAGS         0x0A0u
#define GZ_ELA_PRE_COUNT_LO      0x0A4u
#define GZ_ELA_PRE_COUNT_HI      0x0A8u

#define GZ_ELA_EVT_DATA(n)       (0x0B0u + 4u * (uint32_t)(n)) /* n = 0 to 3 */
#define GZ_ELA_EVT_DATA_WORDS    4u
#define GZ_ELA_EVT_STATUS        0x0C0u

#define GZ_ELA_SAMPLES_LO        0x100u
#define GZ_ELA_SAMPLES_HI        0x104u
#define GZ_ELA_UNARMED_LO        0x108u
#define GZ_ELA_UNARMED_HI        0x10Cu
#define GZ_ELA_TIMESTAMP_LO      0x110u
#define GZ_ELA_TIMESTAMP_HI      0x114u
#define GZ_ELA_STATES_USED       0x118u
#define GZ_ELA_TRANS_USED        0x11Cu
#define GZ_ELA_STATE_OVF_LO      0x120u
#define GZ_ELA_STATE_OVF_HI      0x124u
#define GZ_ELA_TRANS_OVF_LO      0x128u
#define GZ_ELA_TRANS_OVF_HI      0x12Cu
#define GZ_ELA_TRIG_MERGED       0x130u
#define GZ_ELA_EVT_DROPS         0x134u

#define GZ_ELA_TXN_USED          0x140u
#define GZ_ELA_TXN_NEW           0x144u
#define GZ_ELA_TXN_KNOWN         0x148u
#define GZ_ELA_TXN_EMPTY         0x14Cu
#define GZ_ELA_TXN_ABANDON       0x150u
#define GZ_ELA_TXN_RUNAWAY       0x154u
#define GZ_ELA_DROP_JOBQ         0x158u
#define GZ_ELA_DROP_RING         0x15Cu
#define GZ_ELA_DROP_DIR          0x160u
#define GZ_ELA_DROP_POOL         0x164u
#define GZ_ELA_TXN_LATE          0x168u
#define GZ_ELA_POOL_FREE         0x16Cu
#define GZ_ELA_IDLE_ID(n)        (0x180u + 4u * (uint32_t)(n)) /* n = 0 to 7 */
#define GZ_ELA_IDLE_ID_WORDS     8u

#define GZ_ELA_TRACE_CTRL        0x1C0u
#define GZ_ELA_TRACE_BASE_LO     0x1C4u
#define GZ_ELA_TRACE_BASE_HI     0x1C8u
#define GZ_ELA_TRACE_SIZE        0x1CCu
#define GZ_ELA_TRACE_RDPTR       0x1D0u
#define GZ_ELA_TRACE_WRPTR       0x1D4u
#define GZ_ELA_TRACE_WMARK       0x1D8u
#define GZ_ELA_TRACE_LOST        0x1DCu
#define GZ_ELA_TRACE_STATUS      0x1E0u
#define GZ_ELA_SWEEP_CTRL        0x1E4u
#define GZ_ELA_SWEEP_STATUS      0x1E8u

/* RESET VALUES */
#define GZ_ELA_ID_VALUE          0x475A4C41u
#define GZ_ELA_VERSION_VALUE     0x00010000u
#define GZ_ELA_LANE_SEL_LO_RESET 0x03020100u
#define GZ_ELA_LANE_SEL_HI_RESET 0x07060504u
#define GZ_ELA_VEC_MASK_RESET    0xFFFFFFFFu
#define GZ_ELA_IDLE_CFG_RESET    0x00020010u
#define GZ_ELA_COMP_CFG_RESET    0x00000008u
#define GZ_ELA_TRIG_ENABLE_RESET 0x0000003Fu
#define GZ_ELA_EVT_ENABLE_RESET  0x000000FFu
#define GZ_ELA_POOL_FREE_RESET   2048u
#define GZ_ELA_TRACE_SIZE_RESET  0x00001000u
#define GZ_ELA_TRACE_WMARK_RESET 0x00000800u
#define GZ_ELA_TRACE_STATUS_RESET 0x00000001u

/* CMD BITS, one per write */
#define GZ_ELA_CMD_ARM_SHIFT            0u
#define GZ_ELA_CMD_DISARM_SHIFT         1u
#define GZ_ELA_CMD_CLEAR_SHIFT          2u
#define GZ_ELA_CMD_PRELOAD_SHIFT        3u
#define GZ_ELA_CMD_TBL_READ_SHIFT       4u
#define GZ_ELA_CMD_EVT_POP_SHIFT        5u
#define GZ_ELA_CMD_SWEEP_START_SHIFT    6u
#define GZ_ELA_CMD_SWEEP_CANCEL_SHIFT   7u
#define GZ_ELA_CMD_TRACE_ERR_CLR_SHIFT  8u

#define GZ_ELA_CMD_ARM            (1u << GZ_ELA_CMD_ARM_SHIFT)
#define GZ_ELA_CMD_DISARM         (1u << GZ_ELA_CMD_DISARM_SHIFT)
#define GZ_ELA_CMD_CLEAR          (1u << GZ_ELA_CMD_CLEAR_SHIFT)
#define GZ_ELA_CMD_PRELOAD        (1u << GZ_ELA_CMD_PRELOAD_SHIFT)
#define GZ_ELA_CMD_TBL_READ       (1u << GZ_ELA_CMD_TBL_READ_SHIFT)
#define GZ_ELA_CMD_EVT_POP        (1u << GZ_ELA_CMD_EVT_POP_SHIFT)
#define GZ_ELA_CMD_SWEEP_START    (1u << GZ_ELA_CMD_SWEEP_START_SHIFT)
#define GZ_ELA_CMD_SWEEP_CANCEL   (1u << GZ_ELA_CMD_SWEEP_CANCEL_SHIFT)
#define GZ_ELA_CMD_TRACE_ERR_CLR  (1u << GZ_ELA_CMD_TRACE_ERR_CLR_SHIFT)

/* STATUS */
#define GZ_ELA_STATUS_STATE_SHIFT       0u
#define GZ_ELA_STATUS_STATE_MASK        0x00000003u
#define GZ_ELA_STATUS_DICT_FULL_SHIFT   2u
#define GZ_ELA_STATUS_DICT_FULL         0x00000004u
#define GZ_ELA_STATUS_TRANS_FULL_SHIFT  3u
#define GZ_ELA_STATUS_TRANS_FULL        0x00000008u
#define GZ_ELA_STATUS_DIR_FULL_SHIFT    4u
#define GZ_ELA_STATUS_DIR_FULL          0x00000010u
#define GZ_ELA_STATUS_TBL_BUSY_SHIFT    5u
#define GZ_ELA_STATUS_TBL_BUSY          0x00000020u
#define GZ_ELA_STATUS_SWEEP_BUSY_SHIFT  6u
#define GZ_ELA_STATUS_SWEEP_BUSY        0x00000040u
#define GZ_ELA_STATUS_TRACE_IDLE_SHIFT  7u
#define GZ_ELA_STATUS_TRACE_IDLE        0x00000080u
#define GZ_ELA_STATUS_TRACE_ERROR_SHIFT 8u
#define GZ_ELA_STATUS_TRACE_ERROR       0x00000100u
#define GZ_ELA_STATUS_TXN_SAT_SHIFT     9u
#define GZ_ELA_STATUS_TXN_SAT           0x00000200u
#define GZ_ELA_STATUS_EVT_LEVEL_SHIFT   16u
#define GZ_ELA_STATUS_EVT_LEVEL_MASK    0x007F0000u

/* run states in STATUS.state */
#define GZ_ELA_STATE_DISARMED  0u
#define GZ_ELA_STATE_ARMED     1u
#define GZ_ELA_STATE_DRAINING  2u
#define GZ_ELA_STATE_HALTED    3u

/* IRQ_STATUS AND IRQ_ENABLE BITS */
#define GZ_ELA_IRQ_SRC_SHIFT           0u  /* sources 0 to 7 */
#define GZ_ELA_IRQ_SRC_MASK            0x000000FFu
#define GZ_ELA_IRQ_NEW_STATE_SHIFT     0u
#define GZ_ELA_IRQ_NEW_TRANS_SHIFT     1u
#define GZ_ELA_IRQ_FORBIDDEN_SHIFT     2u
#define GZ_ELA_IRQ_STATE_SAT_SHIFT     3u
#define GZ_ELA_IRQ_TRANS_SAT_SHIFT     4u
#define GZ_ELA_IRQ_NEW_TXN_SHIFT       5u
#define GZ_ELA_IRQ_LATE_TXN_SHIFT      6u
#define GZ_ELA_IRQ_TXN_SAT_SHIFT       7u
#define GZ_ELA_IRQ_DICT_FULL_SHIFT     8u
#define GZ_ELA_IRQ_TRANS_FULL_SHIFT    9u
#define GZ_ELA_IRQ_DIR_FULL_SHIFT      10u
#define GZ_ELA_IRQ_CMD_ERR_SHIFT       11u
#define GZ_ELA_IRQ_TBL_DONE_SHIFT      12u
#define GZ_ELA_IRQ_HALTED_SHIFT        13u
#define GZ_ELA_IRQ_DISARMED_SHIFT      14u
#define GZ_ELA_IRQ_EVT_DROP_SHIFT      15u
#define GZ_ELA_IRQ_TRIG_MERGED_SHIFT   16u
#define GZ_ELA_IRQ_TXN_DROP_SHIFT      17u
#define GZ_ELA_IRQ_TRACE_ERR_SHIFT     18u
#define GZ_ELA_IRQ_TRACE_WMARK_SHIFT   19u
#define GZ_ELA_IRQ_SWEEP_DONE_SHIFT    20u

#define GZ_ELA_IRQ_NEW_STATE     (1u << GZ_ELA_IRQ_NEW_STATE_SHIFT)
#define GZ_ELA_IRQ_NEW_TRANS     (1u << GZ_ELA_IRQ_NEW_TRANS_SHIFT)
#define GZ_ELA_IRQ_FORBIDDEN     (1u << GZ_ELA_IRQ_FORBIDDEN_SHIFT)
#define GZ_ELA_IRQ_STATE_SAT     (1u << GZ_ELA_IRQ_STATE_SAT_SHIFT)
#define GZ_ELA_IRQ_TRANS_SAT     (1u << GZ_ELA_IRQ_TRANS_SAT_SHIFT)
#define GZ_ELA_IRQ_NEW_TXN       (1u << GZ_ELA_IRQ_NEW_TXN_SHIFT)
#define GZ_ELA_IRQ_LATE_TXN      (1u << GZ_ELA_IRQ_LATE_TXN_SHIFT)
#define GZ_ELA_IRQ_TXN_SAT       (1u << GZ_ELA_IRQ_TXN_SAT_SHIFT)
#define GZ_ELA_IRQ_DICT_FULL     (1u << GZ_ELA_IRQ_DICT_FULL_SHIFT)
#define GZ_ELA_IRQ_TRANS_FULL    (1u << GZ_ELA_IRQ_TRANS_FULL_SHIFT)
#define GZ_ELA_IRQ_DIR_FULL      (1u << GZ_ELA_IRQ_DIR_FULL_SHIFT)
#define GZ_ELA_IRQ_CMD_ERR       (1u << GZ_ELA_IRQ_CMD_ERR_SHIFT)
#define GZ_ELA_IRQ_TBL_DONE      (1u << GZ_ELA_IRQ_TBL_DONE_SHIFT)
#define GZ_ELA_IRQ_HALTED        (1u << GZ_ELA_IRQ_HALTED_SHIFT)
#define GZ_ELA_IRQ_DISARMED      (1u << GZ_ELA_IRQ_DISARMED_SHIFT)
#define GZ_ELA_IRQ_EVT_DROP      (1u << GZ_ELA_IRQ_EVT_DROP_SHIFT)
#define GZ_ELA_IRQ_TRIG_MERGED   (1u << GZ_ELA_IRQ_TRIG_MERGED_SHIFT)
#define GZ_ELA_IRQ_TXN_DROP      (1u << GZ_ELA_IRQ_TXN_DROP_SHIFT)
#define GZ_ELA_IRQ_TRACE_ERR     (1u << GZ_ELA_IRQ_TRACE_ERR_SHIFT)
#define GZ_ELA_IRQ_TRACE_WMARK   (1u << GZ_ELA_IRQ_TRACE_WMARK_SHIFT)
#define GZ_ELA_IRQ_SWEEP_DONE    (1u << GZ_ELA_IRQ_SWEEP_DONE_SHIFT)
#define GZ_ELA_IRQ_ALL           0x001FFFFFu

/* ERROR, write one to clear */
#define GZ_ELA_ERROR_CMD_REFUSED_SHIFT  0u
#define GZ_ELA_ERROR_CMD_REFUSED        0x00000001u
#define GZ_ELA_ERROR_POP_EMPTY_SHIFT    1u
#define GZ_ELA_ERROR_POP_EMPTY          0x00000002u

/* LANE_SEL_LO and _HI: lane of vector byte i in bits 8i+4:8i */
#define GZ_ELA_LANE_SEL_SHIFT(i)        (8u * ((uint32_t)(i) & 3u))
#define GZ_ELA_LANE_SEL_MASK(i)         (0x1Fu << GZ_ELA_LANE_SEL_SHIFT(i))
#define GZ_ELA_LANE_SEL_FIELD_MASK      0x1Fu
#define GZ_ELA_LANES                    32u

/* IDLE_CFG */
#define GZ_ELA_IDLE_CFG_THRESHOLD_SHIFT     0u
#define GZ_ELA_IDLE_CFG_THRESHOLD_MASK      0x000003FFu
#define GZ_ELA_IDLE_CFG_THRESHOLD_MIN       2u
#define GZ_ELA_IDLE_CFG_THRESHOLD_MAX       1023u
#define GZ_ELA_IDLE_CFG_USER_IDLE_EN_SHIFT  16u
#define GZ_ELA_IDLE_CFG_USER_IDLE_EN        0x00010000u
#define GZ_ELA_IDLE_CFG_LEARN_EN_SHIFT      17u
#define GZ_ELA_IDLE_CFG_LEARN_EN            0x00020000u

/* COMP_CFG */
#define GZ_ELA_COMP_CFG_MAX_DEPTH_SHIFT     0u
#define GZ_ELA_COMP_CFG_MAX_DEPTH_MASK      0x0000000Fu
#define GZ_ELA_COMP_CFG_MAX_DEPTH_MIN       2u
#define GZ_ELA_COMP_CFG_MAX_DEPTH_MAX       8u

/* TRIG_ENABLE and EVT_ENABLE */
#define GZ_ELA_TRIG_ENABLE_MASK             0x0000003Fu
#define GZ_ELA_EVT_ENABLE_MASK              0x000000FFu

/* TBL_CTRL and SWEEP_CTRL table codes. SWEEP_CTRL refuses GZ_ELA_TABLE_CHUNK
   with PSLVERR, because the directory sweep writes the chunks. */
#define GZ_ELA_TBL_CTRL_TABLE_SHIFT         0u
#define GZ_ELA_TBL_CTRL_TABLE_MASK          0x00000003u
#define GZ_ELA_SWEEP_CTRL_TABLE_SHIFT       0u
#define GZ_ELA_SWEEP_CTRL_TABLE_MASK        0x00000003u
#define GZ_ELA_TABLE_STATE                  0u
#define GZ_ELA_TABLE_TRANS                  1u
#define GZ_ELA_TABLE_DIR                    2u
#define GZ_ELA_TABLE_CHUNK                  3u

/* TBL_INDEX and the valid indexes of each table */
#define GZ_ELA_TBL_INDEX_MASK               0x00001FFFu
#define GZ_ELA_STATE_INDEX_LAST             1039u
#define GZ_ELA_STATE_OVERFLOW_ID            2047u
#define GZ_ELA_TRANS_INDEX_LAST             4127u
#define GZ_ELA_DIR_INDEX_LAST               2063u
#define GZ_ELA_CHUNK_INDEX_LAST             2047u

/* TBL_STATUS */
#define GZ_ELA_TBL_STATUS_BUSY_SHIFT        0u
#define GZ_ELA_TBL_STATUS_BUSY              0x00000001u
#define GZ_ELA_TBL_STATUS_DONE_SHIFT        1u
#define GZ_ELA_TBL_STATUS_DONE              0x00000002u
#define GZ_ELA_TBL_STATUS_ERROR_SHIFT       2u
#define GZ_ELA_TBL_STATUS_ERROR             0x00000004u
#define GZ_ELA_TBL_STATUS_CODE_SHIFT        4u
#define GZ_ELA_TBL_STATUS_CODE_MASK         0x00000030u
#define GZ_ELA_TBL_CODE_RANGE               1u  /* index outside the table */
#define GZ_ELA_TBL_CODE_DICT_FULL           2u  /* preload vector not inserted */
#define GZ_ELA_TBL_CODE_TRANS_FULL          3u  /* preload transition not inserted */

/* TBL_DATA of a state entry */
#define GZ_ELA_STATE_VEC_LO_WORD            0u
#define GZ_ELA_STATE_VEC_HI_WORD            1u
#define GZ_ELA_STATE_COUNT_LO_WORD          2u
#define GZ_ELA_STATE_COUNT_HI_WORD          3u  /* bits 15:0 */
#define GZ_ELA_STATE_VALID_WORD             4u
#define GZ_ELA_STATE_VALID                  0x00000001u

/* TBL_DATA of a transition entry */
#define GZ_ELA_TRANS_IDS_WORD               0u
#define GZ_ELA_TRANS_FROM_ID_SHIFT          0u
#define GZ_ELA_TRANS_FROM_ID_MASK           0x000007FFu
#define GZ_ELA_TRANS_TO_ID_SHIFT            16u
#define GZ_ELA_TRANS_TO_ID_MASK             0x07FF0000u
#define GZ_ELA_TRANS_FLAGS_WORD             1u
#define GZ_ELA_TRANS_FORBIDDEN              0x00000001u
#define GZ_ELA_TRANS_REQUIRED               0x00000002u
#define GZ_ELA_TRANS_VALID                  0x80000000u
#define GZ_ELA_TRANS_COUNT_LO_WORD          2u
#define GZ_ELA_TRANS_COUNT_HI_WORD          3u  /* bits 15:0 */

/* TBL_DATA of a directory entry */
#define GZ_ELA_DIR_SIG_LO_WORD              0u
#define GZ_ELA_DIR_SIG_HI_WORD              1u  /* bits 11:0 */
#define GZ_ELA_DIR_SIG_HI_MASK              0x00000FFFu
#define GZ_ELA_DIR_CHAIN_WORD               2u
#define GZ_ELA_DIR_HEAD_SHIFT               0u
#define GZ_ELA_DIR_HEAD_MASK                0x000007FFu
#define GZ_ELA_DIR_LENGTH_M1_SHIFT          16u
#define GZ_ELA_DIR_LENGTH_M1_MASK           0x00FF0000u
#define GZ_ELA_DIR_RUNAWAY                  0x40000000u
#define GZ_ELA_DIR_VALID                    0x80000000u
#define GZ_ELA_DIR_COUNT_LO_WORD            3u
#define GZ_ELA_DIR_COUNT_HI_WORD            4u  /* bits 15:0 */

/* TBL_DATA of a chunk, token 0 in DATA0 bits 15:0 */
#define GZ_ELA_CHUNK_TOKENS01_WORD          0u
#define GZ_ELA_CHUNK_TOKENS23_WORD          1u
#define GZ_ELA_CHUNK_NEXT_WORD              2u
#define GZ_ELA_CHUNK_NEXT_MASK              0x000007FFu

/* PRE_FLAGS and PRE_COUNT_HI */
#define GZ_ELA_PRE_FLAGS_FORBIDDEN          0x00000001u
#define GZ_ELA_PRE_FLAGS_REQUIRED           0x00000002u
#define GZ_ELA_PRE_COUNT_HI_MASK            0x0000FFFFu

/* EVT_STATUS */
#define GZ_ELA_EVT_STATUS_VALID_SHIFT       0u
#define GZ_ELA_EVT_STATUS_VALID             0x00000001u
#define GZ_ELA_EVT_STATUS_LEVEL_SHIFT       8u
#define GZ_ELA_EVT_STATUS_LEVEL_MASK        0x00007F00u

/* event record fields, by word of EVT_DATA */
#define GZ_ELA_EVT_TIMESTAMP_LO_WORD        0u
#define GZ_ELA_EVT_TIMESTAMP_HI_WORD        1u
#define GZ_ELA_EVT_INFO_WORD                2u  /* record bits 95:64 */
#define GZ_ELA_EVT_FIRST                    0x00020000u
#define GZ_ELA_EVT_RUNAWAY                  0x00010000u
#define GZ_ELA_EVT_DIR_INDEX_SHIFT          18u
#define GZ_ELA_EVT_DIR_INDEX_MASK           0x3FFC0000u
#define GZ_ELA_EVT_HEAD_WORD                3u  /* record bits 127:96 */
#define GZ_ELA_EVT_TYPE_SHIFT               28u
#define GZ_ELA_EVT_TYPE_MASK                0xF0000000u
#define GZ_ELA_EVT_SOURCES_SHIFT            20u
#define GZ_ELA_EVT_SOURCES_MASK             0x0FF00000u
#define GZ_ELA_EVT_FROM_ID_SHIFT            9u
#define GZ_ELA_EVT_FROM_ID_MASK             0x000FFE00u
/* the to ID spans words 3 and 2: record bits 104:94 */
#define GZ_ELA_EVT_TO_ID_HI_SHIFT           0u
#define GZ_ELA_EVT_TO_ID_HI_MASK            0x000001FFu  /* word 3, ID bits 10:2 */
#define GZ_ELA_EVT_TO_ID_LO_SHIFT           30u
#define GZ_ELA_EVT_TO_ID_LO_MASK            0xC0000000u  /* word 2, ID bits 1:0 */
#define GZ_ELA_REC_TYPE_EVENT               1u

/* IDLE_ID0 to 7 */
#define GZ_ELA_IDLE_ID_MASK                 0x000007FFu
#define GZ_ELA_IDLE_ID_VALID                0x80000000u

/* TRACE_CTRL */
#define GZ_ELA_TRACE_CTRL_ENABLE            0x00000001u
#define GZ_ELA_TRACE_CTRL_DEST_STREAM       0x00000002u  /* clear for memory; taken at the enable */

/* TRACE_BASE_LO bits 3:0 read as zero, TRACE_BASE_HI bits 15:0 */
#define GZ_ELA_TRACE_BASE_LO_MASK           0xFFFFFFF0u
#define GZ_ELA_TRACE_BASE_HI_MASK           0x0000FFFFu
#define GZ_ELA_TRACE_SIZE_ALIGN             16u
#define GZ_ELA_TRACE_SIZE_MIN               256u

/* TRACE_STATUS */
#define GZ_ELA_TRACE_STATUS_IDLE            0x00000001u
#define GZ_ELA_TRACE_STATUS_ERROR           0x00000002u
#define GZ_ELA_TRACE_STATUS_RESP_SHIFT      2u
#define GZ_ELA_TRACE_STATUS_RESP_MASK       0x0000000Cu
#define GZ_ELA_TRACE_STATUS_FULL            0x00000010u

/* SWEEP_STATUS */
#define GZ_ELA_SWEEP_STATUS_BUSY            0x00000001u
#define GZ_ELA_SWEEP_STATUS_DONE            0x00000002u
#define GZ_ELA_SWEEP_STATUS_CANCELLED       0x00000004u

#endif /* GZ_ELA_REGS_H */
