from .config import REDUCED

ID = 0x000
VERSION = 0x004
CONFIG0 = 0x008
CONFIG1 = 0x00C
CTRL = 0x010
STATUS = 0x014
TOKEN_SHARE = 0x018
MAINT_SHARE = 0x01C
LIVE_MASK0 = 0x020
LIVE_MASK1 = 0x024
LATENCY = 0x028
CMD_BASE_LO = 0x040
CMD_BASE_HI = 0x044
CMD_SIZE = 0x048
CMD_TAIL = 0x04C
CMD_HEAD = 0x050
CPL_BASE_LO = 0x060
CPL_BASE_HI = 0x064
CPL_SIZE = 0x068
CPL_HEAD = 0x06C
CPL_TAIL = 0x070
IRQ_STATUS = 0x0A0
IRQ_ENABLE = 0x0A4
CMD_COUNT = 0x140
CMD_ERRORS = 0x144

CTRL_ENABLE = 1 << 0
CTRL_INJECT_EN = 1 << 1
STATUS_INIT_DONE = 1 << 0
STATUS_CMD_IDLE = 1 << 1
IRQ_COMPLETION = 1 << 0
IRQ_COMMAND_ERROR = 1 << 1

INDEX_MASK = 0xFFFF
BASE_MASK = 0xFFFFF000

# inclusive range of values that a write may set; writes outside it are ignored
WRITE_RANGES = {
    TOKEN_SHARE: (2, 255),
    MAINT_SHARE: (2, 255),
    CMD_SIZE: (6, 16),
    CPL_SIZE: (8, 16),
}


def apply_strobes(old, data, strb):
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


def lane_counter(lane, name):
    return 0x100 + 0x20 * lane + {"keys": 0x0, "hits": 0x4, "misses": 0x8, "errors": 0xC, "tokens": 0x10}[name]


def reset_values(cfg=REDUCED):
    """Read value of every register whose reset value the specification fixes."""
    return {
        ID: 0x45525950,
        VERSION: 0x00010000,
        CONFIG0: cfg.trees | (cfg.levels << 4) | (cfg.leaf_slots << 8) | (cfg.leaf_rows << 16),
        CONFIG1: (cfg.flows.bit_length() - 1) | (cfg.max_batch << 8) | (cfg.ovf_entries << 16),
        CTRL: 0,
        STATUS: STATUS_CMD_IDLE,
        TOKEN_SHARE: 8,
        MAINT_SHARE: 8,
        LIVE_MASK0: cfg.reset_live_mask,
        LIVE_MASK1: cfg.reset_live_mask,
        LATENCY: cfg.latency,
        CMD_BASE_LO: 0,
        CMD_BASE_HI: 0,
        CMD_SIZE: 6,
        CMD_TAIL: 0,
        CMD_HEAD: 0,
        CPL_BASE_LO: 0,
        CPL_BASE_HI: 0,
        CPL_SIZE: 8,
        CPL_HEAD: 0,
        CPL_TAIL: 0,
        IRQ_STATUS: 0,
        IRQ_ENABLE: 0,
        CMD_COUNT: 0,
        CMD_ERRORS: 0,
        **{lane_counter(lane, name): 0 for lane in (0, 1) for name in ("keys", "hits", "misses", "errors", "tokens")},
    }


def idle_values(cfg=REDUCED):
    """Read values once initialization is done, with no command issued since reset."""
    return {**reset_values(cfg), STATUS: STATUS_INIT_DONE | STATUS_CMD_IDLE}
