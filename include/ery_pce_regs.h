#ifndef ERY_PCE_REGS_H
#define ERY_PCE_REGS_H

/* access types */
#define ERY_PCE_ACCESS_RO                  0u
#define ERY_PCE_ACCESS_RW                  1u
#define ERY_PCE_ACCESS_W1C                 2u
#define ERY_PCE_ACCESS_WO                  3u

/* identification and configuration */
#define ERY_PCE_ID                         0x000u
#define ERY_PCE_ID_ACCESS                  ERY_PCE_ACCESS_RO
#define ERY_PCE_ID_RESET                   0x45525950u

#define ERY_PCE_VERSION                    0x004u
#define ERY_PCE_VERSION_ACCESS             ERY_PCE_ACCESS_RO
#define ERY_PCE_VERSION_RESET              0x00010000u

#define ERY_PCE_CONFIG0                    0x008u
#define ERY_PCE_CONFIG0_ACCESS             ERY_PCE_ACCESS_RO
#define ERY_PCE_CONFIG0_RESET_FULL         0x050008B9u
#define ERY_PCE_CONFIG0_RESET_REDUCED      0x00200844u
#define ERY_PCE_CONFIG0_TREES_SHIFT        0
#define ERY_PCE_CONFIG0_TREES_MASK         0x0000000Fu
#define ERY_PCE_CONFIG0_LEVELS_SHIFT       4
#define ERY_PCE_CONFIG0_LEVELS_MASK        0x000000F0u
#define ERY_PCE_CONFIG0_LEAF_SLOTS_SHIFT   8
#define ERY_PCE_CONFIG0_LEAF_SLOTS_MASK    0x0000FF00u
#define ERY_PCE_CONFIG0_LEAF_ROWS_SHIFT    16
#define ERY_PCE_CONFIG0_LEAF_ROWS_MASK     0xFFFF0000u

#define ERY_PCE_CONFIG1                    0x00Cu
#define ERY_PCE_CONFIG1_ACCESS             ERY_PCE_ACCESS_RO
#define ERY_PCE_CONFIG1_RESET_FULL         0x00804010u
#define ERY_PCE_CONFIG1_RESET_REDUCED      0x0010100Au
#define ERY_PCE_CONFIG1_LOG2_FLOWS_SHIFT   0
#define ERY_PCE_CONFIG1_LOG2_FLOWS_MASK    0x0000001Fu
#define ERY_PCE_CONFIG1_MAX_BATCH_SHIFT    8
#define ERY_PCE_CONFIG1_MAX_BATCH_MASK     0x0000FF00u
#define ERY_PCE_CONFIG1_OVF_ENTRIES_SHIFT  16
#define ERY_PCE_CONFIG1_OVF_ENTRIES_MASK   0xFFFF0000u

/* control and status */
#define ERY_PCE_CTRL                       0x010u
#define ERY_PCE_CTRL_ACCESS                ERY_PCE_ACCESS_RW
#define ERY_PCE_CTRL_RESET                 0x00000000u
#define ERY_PCE_CTRL_ENABLE_SHIFT          0
#define ERY_PCE_CTRL_ENABLE_MASK           0x00000001u
#define ERY_PCE_CTRL_INJECT_EN_SHIFT       1
#define ERY_PCE_CTRL_INJECT_EN_MASK        0x00000002u

#define ERY_PCE_STATUS                     0x014u
#define ERY_PCE_STATUS_ACCESS              ERY_PCE_ACCESS_RO
#define ERY_PCE_STATUS_RESET               0x00000002u
#define ERY_PCE_STATUS_INIT_DONE_SHIFT     0
#define ERY_PCE_STATUS_INIT_DONE_MASK      0x00000001u
#define ERY_PCE_STATUS_CMD_IDLE_SHIFT      1
#define ERY_PCE_STATUS_CMD_IDLE_MASK       0x00000002u

#define ERY_PCE_TOKEN_SHARE                0x018u
#define ERY_PCE_TOKEN_SHARE_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_TOKEN_SHARE_RESET          0x00000008u
#define ERY_PCE_TOKEN_SHARE_N_SHIFT        0
#define ERY_PCE_TOKEN_SHARE_N_MASK         0x000000FFu
#define ERY_PCE_TOKEN_SHARE_N_MIN          2u
#define ERY_PCE_TOKEN_SHARE_N_MAX          255u

#define ERY_PCE_MAINT_SHARE                0x01Cu
#define ERY_PCE_MAINT_SHARE_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_MAINT_SHARE_RESET          0x00000008u
#define ERY_PCE_MAINT_SHARE_M_SHIFT        0
#define ERY_PCE_MAINT_SHARE_M_MASK         0x000000FFu
#define ERY_PCE_MAINT_SHARE_M_MIN          2u
#define ERY_PCE_MAINT_SHARE_M_MAX          255u

#define ERY_PCE_LIVE_MASK0                 0x020u
#define ERY_PCE_LIVE_MASK0_ACCESS          ERY_PCE_ACCESS_RO
#define ERY_PCE_LIVE_MASK0_RESET_FULL      0x000000FFu
#define ERY_PCE_LIVE_MASK0_RESET_REDUCED   0x00000007u
#define ERY_PCE_LIVE_MASK0_LIVE_SHIFT      0
#define ERY_PCE_LIVE_MASK0_LIVE_MASK       0x000001FFu

#define ERY_PCE_LIVE_MASK1                 0x024u
#define ERY_PCE_LIVE_MASK1_ACCESS          ERY_PCE_ACCESS_RO
#define ERY_PCE_LIVE_MASK1_RESET_FULL      0x000000FFu
#define ERY_PCE_LIVE_MASK1_RESET_REDUCED   0x00000007u
#define ERY_PCE_LIVE_MASK1_LIVE_SHIFT      0
#define ERY_PCE_LIVE_MASK1_LIVE_MASK       0x000001FFu

#define ERY_PCE_LATENCY                    0x028u
#define ERY_PCE_LATENCY_ACCESS             ERY_PCE_ACCESS_RO
#define ERY_PCE_LATENCY_RESET_FULL         45u
#define ERY_PCE_LATENCY_RESET_REDUCED      24u
#define ERY_PCE_LATENCY_LAT_SHIFT          0
#define ERY_PCE_LATENCY_LAT_MASK           0x000000FFu

/* command ring, 64-byte entries */
#define ERY_PCE_CMD_ENTRY_BYTES            64u

#define ERY_PCE_CMD_BASE_LO                0x040u
#define ERY_PCE_CMD_BASE_LO_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_CMD_BASE_LO_RESET          0x00000000u
#define ERY_PCE_CMD_BASE_LO_BASE_SHIFT     12
#define ERY_PCE_CMD_BASE_LO_BASE_MASK      0xFFFFF000u

#define ERY_PCE_CMD_BASE_HI                0x044u
#define ERY_PCE_CMD_BASE_HI_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_CMD_BASE_HI_RESET          0x00000000u
#define ERY_PCE_CMD_BASE_HI_BASE_SHIFT     0
#define ERY_PCE_CMD_BASE_HI_BASE_MASK      0xFFFFFFFFu

#define ERY_PCE_CMD_SIZE                   0x048u
#define ERY_PCE_CMD_SIZE_ACCESS            ERY_PCE_ACCESS_RW
#define ERY_PCE_CMD_SIZE_RESET             0x00000006u
#define ERY_PCE_CMD_SIZE_LOG2_ENTRIES_SHIFT 0
#define ERY_PCE_CMD_SIZE_LOG2_ENTRIES_MASK 0x0000001Fu
#define ERY_PCE_CMD_SIZE_LOG2_ENTRIES_MIN  6u
#define ERY_PCE_CMD_SIZE_LOG2_ENTRIES_MAX  16u

#define ERY_PCE_CMD_TAIL                   0x04Cu
#define ERY_PCE_CMD_TAIL_ACCESS            ERY_PCE_ACCESS_RW
#define ERY_PCE_CMD_TAIL_RESET             0x00000000u
#define ERY_PCE_CMD_TAIL_INDEX_SHIFT       0
#define ERY_PCE_CMD_TAIL_INDEX_MASK        0x0000FFFFu

#define ERY_PCE_CMD_HEAD                   0x050u
#define ERY_PCE_CMD_HEAD_ACCESS            ERY_PCE_ACCESS_RO
#define ERY_PCE_CMD_HEAD_RESET             0x00000000u
#define ERY_PCE_CMD_HEAD_INDEX_SHIFT       0
#define ERY_PCE_CMD_HEAD_INDEX_MASK        0x0000FFFFu

/* completion ring, 16-byte entries */
#define ERY_PCE_CPL_ENTRY_BYTES            16u

#define ERY_PCE_CPL_BASE_LO                0x060u
#define ERY_PCE_CPL_BASE_LO_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_CPL_BASE_LO_RESET          0x00000000u
#define ERY_PCE_CPL_BASE_LO_BASE_SHIFT     12
#define ERY_PCE_CPL_BASE_LO_BASE_MASK      0xFFFFF000u

#define ERY_PCE_CPL_BASE_HI                0x064u
#define ERY_PCE_CPL_BASE_HI_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_CPL_BASE_HI_RESET          0x00000000u
#define ERY_PCE_CPL_BASE_HI_BASE_SHIFT     0
#define ERY_PCE_CPL_BASE_HI_BASE_MASK      0xFFFFFFFFu

#define ERY_PCE_CPL_SIZE                   0x068u
#define ERY_PCE_CPL_SIZE_ACCESS            ERY_PCE_ACCESS_RW
#define ERY_PCE_CPL_SIZE_RESET             0x00000008u
#define ERY_PCE_CPL_SIZE_LOG2_ENTRIES_SHIFT 0
#define ERY_PCE_CPL_SIZE_LOG2_ENTRIES_MASK 0x0000001Fu
#define ERY_PCE_CPL_SIZE_LOG2_ENTRIES_MIN  8u
#define ERY_PCE_CPL_SIZE_LOG2_ENTRIES_MAX  16u

#define ERY_PCE_CPL_HEAD                   0x06Cu
#define ERY_PCE_CPL_HEAD_ACCESS            ERY_PCE_ACCESS_RW
#define ERY_PCE_CPL_HEAD_RESET             0x00000000u
#define ERY_PCE_CPL_HEAD_INDEX_SHIFT       0
#define ERY_PCE_CPL_HEAD_INDEX_MASK        0x0000FFFFu

#define ERY_PCE_CPL_TAIL                   0x070u
#define ERY_PCE_CPL_TAIL_ACCESS            ERY_PCE_ACCESS_RO
#define ERY_PCE_CPL_TAIL_RESET             0x00000000u
#define ERY_PCE_CPL_TAIL_INDEX_SHIFT       0
#define ERY_PCE_CPL_TAIL_INDEX_MASK        0x0000FFFFu

/* export ring, 32-byte records */
#define ERY_PCE_EXP_ENTRY_BYTES            32u

#define ERY_PCE_EXP_BASE_LO                0x080u
#define ERY_PCE_EXP_BASE_LO_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_EXP_BASE_LO_RESET          0x00000000u
#define ERY_PCE_EXP_BASE_LO_BASE_SHIFT     12
#define ERY_PCE_EXP_BASE_LO_BASE_MASK      0xFFFFF000u

#define ERY_PCE_EXP_BASE_HI                0x084u
#define ERY_PCE_EXP_BASE_HI_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_EXP_BASE_HI_RESET          0x00000000u
#define ERY_PCE_EXP_BASE_HI_BASE_SHIFT     0
#define ERY_PCE_EXP_BASE_HI_BASE_MASK      0xFFFFFFFFu

#define ERY_PCE_EXP_SIZE                   0x088u
#define ERY_PCE_EXP_SIZE_ACCESS            ERY_PCE_ACCESS_RW
#define ERY_PCE_EXP_SIZE_RESET             0x00000007u
#define ERY_PCE_EXP_SIZE_LOG2_ENTRIES_SHIFT 0
#define ERY_PCE_EXP_SIZE_LOG2_ENTRIES_MASK 0x0000001Fu
#define ERY_PCE_EXP_SIZE_LOG2_ENTRIES_MIN  7u
#define ERY_PCE_EXP_SIZE_LOG2_ENTRIES_MAX  16u

#define ERY_PCE_EXP_HEAD                   0x08Cu
#define ERY_PCE_EXP_HEAD_ACCESS            ERY_PCE_ACCESS_RW
#define ERY_PCE_EXP_HEAD_RESET             0x00000000u
#define ERY_PCE_EXP_HEAD_INDEX_SHIFT       0
#define ERY_PCE_EXP_HEAD_INDEX_MASK        0x0000FFFFu

#define ERY_PCE_EXP_TAIL                   0x090u
#define ERY_PCE_EXP_TAIL_ACCESS            ERY_PCE_ACCESS_RO
#define ERY_PCE_EXP_TAIL_RESET             0x00000000u
#define ERY_PCE_EXP_TAIL_INDEX_SHIFT       0
#define ERY_PCE_EXP_TAIL_INDEX_MASK        0x0000FFFFu

/* interrupts */
#define ERY_PCE_IRQ_STATUS                 0x0A0u
#define ERY_PCE_IRQ_STATUS_ACCESS          ERY_PCE_ACCESS_W1C
#define ERY_PCE_IRQ_STATUS_RESET           0x00000000u
#define ERY_PCE_IRQ_STATUS_CPL_WRITTEN_SHIFT 0
#define ERY_PCE_IRQ_STATUS_CPL_WRITTEN_MASK 0x00000001u
#define ERY_PCE_IRQ_STATUS_CMD_ERROR_SHIFT 1
#define ERY_PCE_IRQ_STATUS_CMD_ERROR_MASK  0x00000002u
#define ERY_PCE_IRQ_STATUS_ECC_EVENT_SHIFT 2
#define ERY_PCE_IRQ_STATUS_ECC_EVENT_MASK  0x00000004u
#define ERY_PCE_IRQ_STATUS_EXP_WRITTEN_SHIFT 3
#define ERY_PCE_IRQ_STATUS_EXP_WRITTEN_MASK 0x00000008u

#define ERY_PCE_IRQ_ENABLE                 0x0A4u
#define ERY_PCE_IRQ_ENABLE_ACCESS          ERY_PCE_ACCESS_RW
#define ERY_PCE_IRQ_ENABLE_RESET           0x00000000u
#define ERY_PCE_IRQ_ENABLE_CPL_WRITTEN_SHIFT 0
#define ERY_PCE_IRQ_ENABLE_CPL_WRITTEN_MASK 0x00000001u
#define ERY_PCE_IRQ_ENABLE_CMD_ERROR_SHIFT 1
#define ERY_PCE_IRQ_ENABLE_CMD_ERROR_MASK  0x00000002u
#define ERY_PCE_IRQ_ENABLE_ECC_EVENT_SHIFT 2
#define ERY_PCE_IRQ_ENABLE_ECC_EVENT_MASK  0x00000004u
#define ERY_PCE_IRQ_ENABLE_EXP_WRITTEN_SHIFT 3
#define ERY_PCE_IRQ_ENABLE_EXP_WRITTEN_MASK 0x00000008u

/* maintenance */
#define ERY_PCE_SCRUB_PERIOD               0x0C0u
#define ERY_PCE_SCRUB_PERIOD_ACCESS        ERY_PCE_ACCESS_RW
#define ERY_PCE_SCRUB_PERIOD_RESET         0x00000400u
#define ERY_PCE_SCRUB_PERIOD_CYCLES_SHIFT  0
#define ERY_PCE_SCRUB_PERIOD_CYCLES_MASK   0xFFFFFFFFu

#define ERY_PCE_SWEEP_PERIOD               0x0C4u
#define ERY_PCE_SWEEP_PERIOD_ACCESS        ERY_PCE_ACCESS_RW
#define ERY_PCE_SWEEP_PERIOD_RESET         0x00000000u
#define ERY_PCE_SWEEP_PERIOD_CYCLES_SHIFT  0
#define ERY_PCE_SWEEP_PERIOD_CYCLES_MASK   0xFFFFFFFFu

#define ERY_PCE_TS_PRESCALE                0x0C8u
#define ERY_PCE_TS_PRESCALE_ACCESS         ERY_PCE_ACCESS_RW
#define ERY_PCE_TS_PRESCALE_RESET          0x00000000u
#define ERY_PCE_TS_PRESCALE_CYCLES_SHIFT   0
#define ERY_PCE_TS_PRESCALE_CYCLES_MASK    0xFFFFFFFFu

/* lane counters, 32 bits, wrapping */
#define ERY_PCE_LANES                      2u
#define ERY_PCE_LANE_STRIDE                0x020u
#define ERY_PCE_LANE_KEYS(lane)            (0x100u + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_HITS(lane)            (0x104u + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_MISSES(lane)          (0x108u + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_ERRORS(lane)          (0x10Cu + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_TOKENS(lane)          (0x110u + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_KEYS_ACCESS           ERY_PCE_ACCESS_RO
#define ERY_PCE_LANE_KEYS_RESET            0x00000000u
#define ERY_PCE_LANE_HITS_ACCESS           ERY_PCE_ACCESS_RO
#define ERY_PCE_LANE_HITS_RESET            0x00000000u
#define ERY_PCE_LANE_MISSES_ACCESS         ERY_PCE_ACCESS_RO
#define ERY_PCE_LANE_MISSES_RESET          0x00000000u
#define ERY_PCE_LANE_ERRORS_ACCESS         ERY_PCE_ACCESS_RO
#define ERY_PCE_LANE_ERRORS_RESET          0x00000000u
#define ERY_PCE_LANE_TOKENS_ACCESS         ERY_PCE_ACCESS_RO
#define ERY_PCE_LANE_TOKENS_RESET          0x00000000u

/* block counters, 32 bits, wrapping */
#define ERY_PCE_CMD_COUNT                  0x140u
#define ERY_PCE_CMD_COUNT_ACCESS           ERY_PCE_ACCESS_RO
#define ERY_PCE_CMD_COUNT_RESET            0x00000000u

#define ERY_PCE_CMD_ERRORS                 0x144u
#define ERY_PCE_CMD_ERRORS_ACCESS          ERY_PCE_ACCESS_RO
#define ERY_PCE_CMD_ERRORS_RESET           0x00000000u

#define ERY_PCE_ECC_CORRECTED              0x148u
#define ERY_PCE_ECC_CORRECTED_ACCESS       ERY_PCE_ACCESS_RO
#define ERY_PCE_ECC_CORRECTED_RESET        0x00000000u

#define ERY_PCE_ECC_UNCORRECTED            0x14Cu
#define ERY_PCE_ECC_UNCORRECTED_ACCESS     ERY_PCE_ACCESS_RO
#define ERY_PCE_ECC_UNCORRECTED_RESET      0x00000000u

/* error log window */
#define ERY_PCE_ELOG_STATUS                0x200u
#define ERY_PCE_ELOG_STATUS_ACCESS         ERY_PCE_ACCESS_RO
#define ERY_PCE_ELOG_STATUS_RESET          0x00000000u
#define ERY_PCE_ELOG_STATUS_ENTRIES_SHIFT  0
#define ERY_PCE_ELOG_STATUS_ENTRIES_MASK   0x0000001Fu
#define ERY_PCE_ELOG_STATUS_DROPPED_SHIFT  16
#define ERY_PCE_ELOG_STATUS_DROPPED_MASK   0xFFFF0000u

#define ERY_PCE_ELOG_POP                   0x204u
#define ERY_PCE_ELOG_POP_ACCESS            ERY_PCE_ACCESS_WO

#define ERY_PCE_ELOG_LOC                   0x208u
#define ERY_PCE_ELOG_LOC_ACCESS            ERY_PCE_ACCESS_RO
#define ERY_PCE_ELOG_LOC_RESET             0x00000000u
#define ERY_PCE_ELOG_LOC_SOURCE_SHIFT      0
#define ERY_PCE_ELOG_LOC_SOURCE_MASK       0x00000003u
#define ERY_PCE_ELOG_LOC_CLASS_SHIFT       2
#define ERY_PCE_ELOG_LOC_CLASS_MASK        0x00000004u
#define ERY_PCE_ELOG_LOC_LANE_SHIFT        3
#define ERY_PCE_ELOG_LOC_LANE_MASK         0x00000008u
#define ERY_PCE_ELOG_LOC_TREE_SHIFT        4
#define ERY_PCE_ELOG_LOC_TREE_MASK         0x000000F0u
#define ERY_PCE_ELOG_LOC_LEVEL_SHIFT       8
#define ERY_PCE_ELOG_LOC_LEVEL_MASK        0x00000F00u
#define ERY_PCE_ELOG_LOC_SLOT_SHIFT        12
#define ERY_PCE_ELOG_LOC_SLOT_MASK         0x00007000u
#define ERY_PCE_ELOG_LOC_ROW_SHIFT         16
#define ERY_PCE_ELOG_LOC_ROW_MASK          0xFFFF0000u

#define ERY_PCE_ELOG_COUNT                 0x20Cu
#define ERY_PCE_ELOG_COUNT_ACCESS          ERY_PCE_ACCESS_RO
#define ERY_PCE_ELOG_COUNT_RESET           0x00000000u
#define ERY_PCE_ELOG_COUNT_REPEATS_SHIFT   0
#define ERY_PCE_ELOG_COUNT_REPEATS_MASK    0x0000FFFFu

#define ERY_PCE_ELOG_TIME                  0x210u
#define ERY_PCE_ELOG_TIME_ACCESS           ERY_PCE_ACCESS_RO
#define ERY_PCE_ELOG_TIME_RESET            0x00000000u

/* ELOG_LOC values */
#define ERY_PCE_ELOG_SRC_LOOKUP            0u
#define ERY_PCE_ELOG_SRC_SCRUB             1u
#define ERY_PCE_ELOG_SRC_READ              2u
#define ERY_PCE_ELOG_SRC_STATS             3u
#define ERY_PCE_ELOG_CLASS_CORRECTABLE     0u
#define ERY_PCE_ELOG_CLASS_UNCORRECTABLE   1u
#define ERY_PCE_ELOG_LEVEL_LEAF            12u
#define ERY_PCE_ELOG_LEVEL_COUNTER         13u
#define ERY_PCE_ELOG_LEVEL_OVERFLOW        15u

/* export record, 32 bytes */
#define ERY_PCE_EXP_DW0_FLOW_MASK          0x0000FFFFu
#define ERY_PCE_EXP_DW0_ERROR              0x00010000u
#define ERY_PCE_EXP_DW0_PHASE              0x80000000u

/* command entry, 64 bytes; common words dw0 to dw3 */
#define ERY_PCE_CMD_DW0_OPCODE_SHIFT       0
#define ERY_PCE_CMD_DW0_OPCODE_MASK        0x000000FFu
#define ERY_PCE_CMD_DW0_CHAIN_SHIFT        8
#define ERY_PCE_CMD_DW0_CHAIN_MASK         0x00000100u
#define ERY_PCE_CMD_DW0_ID_SHIFT           16
#define ERY_PCE_CMD_DW0_ID_MASK            0xFFFF0000u
#define ERY_PCE_CMD_DW1_TREE_SHIFT         0
#define ERY_PCE_CMD_DW1_TREE_MASK          0x0000000Fu
#define ERY_PCE_CMD_DW1_LEVEL_SHIFT        4
#define ERY_PCE_CMD_DW1_LEVEL_MASK         0x000000F0u
#define ERY_PCE_CMD_DW1_ROW_SHIFT          8
#define ERY_PCE_CMD_DW1_ROW_MASK           0x00FFFF00u
#define ERY_PCE_CMD_DW1_SLOT_SHIFT         24
#define ERY_PCE_CMD_DW1_SLOT_MASK          0x07000000u
#define ERY_PCE_CMD_DW1_LANE_SHIFT         27
#define ERY_PCE_CMD_DW1_LANE_MASK          0x08000000u
#define ERY_PCE_CMD_DW2_INJECT0_SHIFT      0
#define ERY_PCE_CMD_DW2_INJECT0_MASK       0x000003FFu
#define ERY_PCE_CMD_DW2_INJECT1_SHIFT      16
#define ERY_PCE_CMD_DW2_INJECT1_MASK       0x03FF0000u
#define ERY_PCE_CMD_DW2_INJECT_COUNT_SHIFT 30
#define ERY_PCE_CMD_DW2_INJECT_COUNT_MASK  0xC0000000u
#define ERY_PCE_CMD_DW3_FLOW_SHIFT         0
#define ERY_PCE_CMD_DW3_FLOW_MASK          0x0000FFFFu
#define ERY_PCE_CMD_DW3_VALID_SHIFT        16
#define ERY_PCE_CMD_DW3_VALID_MASK         0x00010000u

/* payloads: node write dw4 and dw5, tree-map write dw4, read buffer dw4 and dw5 */
#define ERY_PCE_NODE_DW5_KIND_SHIFT        0
#define ERY_PCE_NODE_DW5_KIND_MASK         0x00000003u
#define ERY_PCE_NODE_DW5_DIM_SHIFT         4
#define ERY_PCE_NODE_DW5_DIM_MASK          0x000000F0u
#define ERY_PCE_NODE_DW5_CHILD_SHIFT       16
#define ERY_PCE_NODE_DW5_CHILD_MASK        0x07FF0000u
#define ERY_PCE_NODE_EMPTY                 0u
#define ERY_PCE_NODE_LEAF                  1u
#define ERY_PCE_NODE_SPLIT_NODE            2u
#define ERY_PCE_NODE_SPLIT_LEAF            3u
#define ERY_PCE_MAP_DW4_LIVE_MASK          0x000001FFu
#define ERY_PCE_READ_DW4_ADDR_MASK         0xFFFFFFC0u
#define ERY_PCE_VALUE_OFFSET               16u
#define ERY_PCE_VALUE_BYTES                42u
#define ERY_PCE_LENGTHS_OFFSET             58u
#define ERY_PCE_LENGTHS_BYTES              5u

/* read levels and the read-back buffer */
#define ERY_PCE_READ_LEVEL_LEAF            12u
#define ERY_PCE_READ_LEVEL_COUNTERS        13u
#define ERY_PCE_READ_LEVEL_TREE_MAP        14u
#define ERY_PCE_READ_LEVEL_OVERFLOW        15u
#define ERY_PCE_READ_BUFFER_ALIGN          64u
#define ERY_PCE_READ_BYTES                 64u
#define ERY_PCE_READ_OVERFLOW_BYTES        128u
#define ERY_PCE_READ_BANK1_BIT             256u
#define ERY_PCE_READ_STATUS_CLASS0_SHIFT   0
#define ERY_PCE_READ_STATUS_CLASS0_MASK    0x00000003u
#define ERY_PCE_READ_STATUS_CLASS1_SHIFT   2
#define ERY_PCE_READ_STATUS_CLASS1_MASK    0x0000000Cu
#define ERY_PCE_READ_CLASS_CLEAN           0u
#define ERY_PCE_READ_CLASS_CORRECTABLE     1u
#define ERY_PCE_READ_CLASS_UNCORRECTABLE   2u

/* completion entry, 16 bytes */
#define ERY_PCE_CPL_DW0_ID_SHIFT           0
#define ERY_PCE_CPL_DW0_ID_MASK            0x0000FFFFu
#define ERY_PCE_CPL_DW0_STATUS_SHIFT       16
#define ERY_PCE_CPL_DW0_STATUS_MASK        0x00FF0000u
#define ERY_PCE_CPL_DW0_OPCODE_SHIFT       24
#define ERY_PCE_CPL_DW0_OPCODE_MASK        0x7F000000u
#define ERY_PCE_CPL_DW0_PHASE_SHIFT        31
#define ERY_PCE_CPL_DW0_PHASE_MASK         0x80000000u

/* command opcodes, dw0 bits 7:0 */
#define ERY_PCE_OP_NOP                     0x00u
#define ERY_PCE_OP_NODE_WR                 0x01u
#define ERY_PCE_OP_SLOT_WR                 0x02u
#define ERY_PCE_OP_OVF_WR                  0x03u
#define ERY_PCE_OP_OVF_MASK                0x04u
#define ERY_PCE_OP_MAP_WR                  0x05u
#define ERY_PCE_OP_FENCE                   0x06u
#define ERY_PCE_OP_READ                    0x07u
#define ERY_PCE_OP_FLUSH                   0x08u

/* completion status, dw0 bits 23:16 */
#define ERY_PCE_ST_OK                      0x00u
#define ERY_PCE_ST_BAD_OPCODE              0x01u
#define ERY_PCE_ST_RESERVED                0x02u
#define ERY_PCE_ST_BAD_TREE                0x03u
#define ERY_PCE_ST_BAD_LEVEL               0x04u
#define ERY_PCE_ST_BAD_ROW                 0x05u
#define ERY_PCE_ST_BAD_SLOT                0x06u
#define ERY_PCE_ST_BAD_NODE                0x07u
#define ERY_PCE_ST_BAD_CHILD               0x08u
#define ERY_PCE_ST_BAD_PREFIX              0x09u
#define ERY_PCE_ST_BAD_FLOW                0x0Au
#define ERY_PCE_ST_BAD_INJECT              0x0Bu
#define ERY_PCE_ST_BATCH_TOO_LONG          0x0Cu
#define ERY_PCE_ST_BATCH_ABORTED           0x0Du
#define ERY_PCE_ST_BAD_BATCH               0x0Eu
#define ERY_PCE_ST_BAD_LANE                0x0Fu
#define ERY_PCE_ST_NOT_SUPPORTED           0x10u
#define ERY_PCE_ST_BUS_ERROR               0x11u
#define ERY_PCE_ST_COUNT_ERROR             0x12u

#endif
