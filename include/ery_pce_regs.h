#ifndef ERY_PCE_REGS_H
#define ERY_PCE_REGS_H

/* register offsets, bytes from the slave base */
#define ERY_PCE_ID                  0x000u
#define ERY_PCE_VERSION             0x004u
#define ERY_PCE_CONFIG0             0x008u
#define ERY_PCE_CONFIG1             0x00Cu
#define ERY_PCE_CTRL                0x010u
#define ERY_PCE_STATUS              0x014u
#define ERY_PCE_TOKEN_SHARE         0x018u
#define ERY_PCE_MAINT_SHARE         0x01Cu
#define ERY_PCE_LIVE_MASK0          0x020u
#define ERY_PCE_LIVE_MASK1          0x024u
#define ERY_PCE_LATENCY             0x028u
#define ERY_PCE_CMD_BASE_LO         0x040u
#define ERY_PCE_CMD_BASE_HI         0x044u
#define ERY_PCE_CMD_SIZE            0x048u
#define ERY_PCE_CMD_TAIL            0x04Cu
#define ERY_PCE_CMD_HEAD            0x050u
#define ERY_PCE_CPL_BASE_LO         0x060u
#define ERY_PCE_CPL_BASE_HI         0x064u
#define ERY_PCE_CPL_SIZE            0x068u
#define ERY_PCE_CPL_HEAD            0x06Cu
#define ERY_PCE_CPL_TAIL            0x070u
#define ERY_PCE_EXP_BASE_LO         0x080u
#define ERY_PCE_EXP_BASE_HI         0x084u
#define ERY_PCE_EXP_SIZE            0x088u
#define ERY_PCE_EXP_HEAD            0x08Cu
#define ERY_PCE_EXP_TAIL            0x090u
#define ERY_PCE_IRQ_STATUS          0x0A0u
#define ERY_PCE_IRQ_ENABLE          0x0A4u
#define ERY_PCE_SCRUB_PERIOD        0x0C0u
#define ERY_PCE_SWEEP_PERIOD        0x0C4u
#define ERY_PCE_TS_PRESCALE         0x0C8u
#define ERY_PCE_CMD_COUNT           0x140u
#define ERY_PCE_CMD_ERRORS          0x144u
#define ERY_PCE_ECC_CORRECTED       0x148u
#define ERY_PCE_ECC_UNCORRECTED     0x14Cu
#define ERY_PCE_ELOG_STATUS         0x200u
#define ERY_PCE_ELOG_POP            0x204u
#define ERY_PCE_ELOG_LOC            0x208u
#define ERY_PCE_ELOG_COUNT          0x20Cu
#define ERY_PCE_ELOG_TIME           0x210u

/* per-lane counters */
#define ERY_PCE_LANE_STRIDE         0x020u
#define ERY_PCE_LANE_KEYS(lane)     (0x100u + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_HITS(lane)     (0x104u + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_MISSES(lane)   (0x108u + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_ERRORS(lane)   (0x10Cu + ERY_PCE_LANE_STRIDE * (lane))
#define ERY_PCE_LANE_TOKENS(lane)   (0x110u + ERY_PCE_LANE_STRIDE * (lane))

/* fixed values */
#define ERY_PCE_ID_VALUE            0x45525950u
#define ERY_PCE_VERSION_VALUE       0x00010000u

/* CONFIG0 */
#define ERY_PCE_CONFIG0_TREES_SHIFT       0
#define ERY_PCE_CONFIG0_TREES_MASK        0x0000000Fu
#define ERY_PCE_CONFIG0_LEVELS_SHIFT      4
#define ERY_PCE_CONFIG0_LEVELS_MASK       0x000000F0u
#define ERY_PCE_CONFIG0_LEAF_SLOTS_SHIFT  8
#define ERY_PCE_CONFIG0_LEAF_SLOTS_MASK   0x0000FF00u
#define ERY_PCE_CONFIG0_LEAF_ROWS_SHIFT   16
#define ERY_PCE_CONFIG0_LEAF_ROWS_MASK    0xFFFF0000u

/* CONFIG1 */
#define ERY_PCE_CONFIG1_LOG2_FLOWS_SHIFT  0
#define ERY_PCE_CONFIG1_LOG2_FLOWS_MASK   0x0000001Fu
#define ERY_PCE_CONFIG1_MAX_BATCH_SHIFT   8
#define ERY_PCE_CONFIG1_MAX_BATCH_MASK    0x0000FF00u
#define ERY_PCE_CONFIG1_OVF_ENTRIES_SHIFT 16
#define ERY_PCE_CONFIG1_OVF_ENTRIES_MASK  0xFFFF0000u

/* CTRL */
#define ERY_PCE_CTRL_ENABLE         0x00000001u
#define ERY_PCE_CTRL_INJECT_EN      0x00000002u

/* STATUS */
#define ERY_PCE_STATUS_INIT_DONE    0x00000001u
#define ERY_PCE_STATUS_CMD_IDLE     0x00000002u

/* share, mask and latency fields */
#define ERY_PCE_TOKEN_SHARE_MASK    0x000000FFu
#define ERY_PCE_TOKEN_SHARE_MIN     2u
#define ERY_PCE_TOKEN_SHARE_RESET   8u
#define ERY_PCE_MAINT_SHARE_MASK    0x000000FFu
#define ERY_PCE_MAINT_SHARE_MIN     2u
#define ERY_PCE_MAINT_SHARE_RESET   8u
#define ERY_PCE_LIVE_MASK_MASK      0x000001FFu
#define ERY_PCE_LATENCY_MASK        0x000000FFu

/* rings */
#define ERY_PCE_RING_BASE_ALIGN     0x1000u
#define ERY_PCE_RING_BASE_LO_MASK   0xFFFFF000u
#define ERY_PCE_RING_SIZE_MASK      0x0000001Fu
#define ERY_PCE_RING_INDEX_MASK     0x0000FFFFu
#define ERY_PCE_CMD_SIZE_MIN        6u
#define ERY_PCE_CMD_SIZE_MAX        16u
#define ERY_PCE_CPL_SIZE_MIN        8u
#define ERY_PCE_CPL_SIZE_MAX        16u
#define ERY_PCE_EXP_SIZE_MIN        7u
#define ERY_PCE_EXP_SIZE_MAX        16u
#define ERY_PCE_CMD_ENTRY_BYTES     64u
#define ERY_PCE_CPL_ENTRY_BYTES     16u
#define ERY_PCE_EXP_ENTRY_BYTES     32u

/* IRQ_STATUS and IRQ_ENABLE */
#define ERY_PCE_IRQ_CPL_WRITTEN     0x00000001u
#define ERY_PCE_IRQ_CMD_ERROR       0x00000002u
#define ERY_PCE_IRQ_ECC_EVENT       0x00000004u
#define ERY_PCE_IRQ_EXPORT          0x00000008u

/* ELOG_STATUS */
#define ERY_PCE_ELOG_ENTRIES_SHIFT  0
#define ERY_PCE_ELOG_ENTRIES_MASK   0x0000001Fu
#define ERY_PCE_ELOG_DROPPED_SHIFT  16
#define ERY_PCE_ELOG_DROPPED_MASK   0xFFFF0000u

/* ELOG_LOC */
#define ERY_PCE_ELOG_SOURCE_SHIFT   0
#define ERY_PCE_ELOG_SOURCE_MASK    0x00000003u
#define ERY_PCE_ELOG_UNCORRECTABLE  0x00000004u
#define ERY_PCE_ELOG_LANE           0x00000008u
#define ERY_PCE_ELOG_TREE_SHIFT     4
#define ERY_PCE_ELOG_TREE_MASK      0x000000F0u
#define ERY_PCE_ELOG_LEVEL_SHIFT    8
#define ERY_PCE_ELOG_LEVEL_MASK     0x00000F00u
#define ERY_PCE_ELOG_SLOT_SHIFT     12
#define ERY_PCE_ELOG_SLOT_MASK      0x00007000u
#define ERY_PCE_ELOG_ROW_SHIFT      16
#define ERY_PCE_ELOG_ROW_MASK       0xFFFF0000u
#define ERY_PCE_ELOG_SRC_LOOKUP     0u
#define ERY_PCE_ELOG_SRC_SCRUB      1u
#define ERY_PCE_ELOG_SRC_READ       2u
#define ERY_PCE_ELOG_SRC_STATS      3u
#define ERY_PCE_ELOG_LEVEL_LEAF     12u
#define ERY_PCE_ELOG_LEVEL_COUNTER  13u
#define ERY_PCE_ELOG_LEVEL_OVERFLOW 15u

/* export record, 32 bytes */
#define ERY_PCE_EXP_DW0_FLOW_MASK   0x0000FFFFu
#define ERY_PCE_EXP_DW0_ERROR       0x00010000u
#define ERY_PCE_EXP_DW0_PHASE       0x80000000u

/* command opcodes, dw0 bits 7:0 */
#define ERY_PCE_OP_NOP              0x00u
#define ERY_PCE_OP_NODE_WR          0x01u
#define ERY_PCE_OP_SLOT_WR          0x02u
#define ERY_PCE_OP_OVF_WR           0x03u
#define ERY_PCE_OP_OVF_MASK         0x04u
#define ERY_PCE_OP_MAP_WR           0x05u
#define ERY_PCE_OP_FENCE            0x06u
#define ERY_PCE_OP_READ             0x07u
#define ERY_PCE_OP_FLUSH            0x08u

/* completion status, dw0 bits 23:16 */
#define ERY_PCE_ST_OK               0x00u
#define ERY_PCE_ST_BAD_OPCODE       0x01u
#define ERY_PCE_ST_RESERVED         0x02u
#define ERY_PCE_ST_BAD_TREE         0x03u
#define ERY_PCE_ST_BAD_LEVEL        0x04u
#define ERY_PCE_ST_BAD_ROW          0x05u
#define ERY_PCE_ST_BAD_SLOT         0x06u
#define ERY_PCE_ST_BAD_NODE         0x07u
#define ERY_PCE_ST_BAD_CHILD        0x08u
#define ERY_PCE_ST_BAD_PREFIX       0x09u
#define ERY_PCE_ST_BAD_FLOW         0x0Au
#define ERY_PCE_ST_BAD_INJECT       0x0Bu
#define ERY_PCE_ST_BATCH_TOO_LONG   0x0Cu
#define ERY_PCE_ST_BATCH_ABORTED    0x0Du
#define ERY_PCE_ST_BAD_BATCH        0x0Eu
#define ERY_PCE_ST_BAD_LANE         0x0Fu
#define ERY_PCE_ST_NOT_SUPPORTED    0x10u
#define ERY_PCE_ST_BUS_ERROR        0x11u
#define ERY_PCE_ST_COUNT_ERROR      0x12u

#endif
