from dataclasses import dataclass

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
EXP_BASE_LO = 0x080
EXP_BASE_HI = 0x084
EXP_SIZE = 0x088
EXP_HEAD = 0x08C
EXP_TAIL = 0x090
IRQ_STATUS = 0x0A0
IRQ_ENABLE = 0x0A4
SCRUB_PERIOD = 0x0C0
SWEEP_PERIOD = 0x0C4
TS_PRESCALE = 0x0C8
CMD_COUNT = 0x140
CMD_ERRORS = 0x144
ECC_CORRECTED = 0x148
ECC_UNCORRECTED = 0x14C
CPL_WR_ERRORS = 0x150
EXP_WR_ERRORS = 0x154
READ_WR_ERRORS = 0x158
CPL_WR_ERR_INDEX = 0x15C
EXP_WR_ERR_FLOW = 0x160
ELOG_STATUS = 0x200
ELOG_POP = 0x204
ELOG_LOC = 0x208
ELOG_COUNT = 0x20C
ELOG_TIME = 0x210

LANE_BASE = 0x100
LANE_STRIDE = 0x20
LANE_COUNTERS = ("keys", "hits", "misses", "errors", "tokens")

CTRL_ENABLE = 1 << 0
CTRL_INJECT_EN = 1 << 1
STATUS_INIT_DONE = 1 << 0
STATUS_CMD_IDLE = 1 << 1
IRQ_COMPLETION = 1 << 0
IRQ_COMMAND_ERROR = 1 << 1
IRQ_ECC = 1 << 2
IRQ_EXPORT = 1 << 3
IRQ_CPL_WRITE_ERROR = 1 << 4
IRQ_EXP_WRITE_ERROR = 1 << 5
IRQ_READ_WRITE_ERROR = 1 << 6
IRQ_WRITE_ERRORS = IRQ_CPL_WRITE_ERROR | IRQ_EXP_WRITE_ERROR | IRQ_READ_WRITE_ERROR
IRQ_ALL = 0x7F

INDEX_MASK = 0xFFFF
BASE_MASK = 0xFFFFF000
ADDRESS_SPACE = 0x1000

# inclusive range of values that a write may set; writes outside it are ignored
WRITE_RANGES = {
    TOKEN_SHARE: (2, 255),
    MAINT_SHARE: (2, 255),
    CMD_SIZE: (6, 16),
    CPL_SIZE: (8, 16),
    EXP_SIZE: (7, 16),
}

DOORBELLS = (CMD_TAIL, CPL_HEAD, EXP_HEAD)

# doorbell and the size register of its ring
DOORBELL_SIZE = {CMD_TAIL: CMD_SIZE, CPL_HEAD: CPL_SIZE, EXP_HEAD: EXP_SIZE}

RING_SETUP = {
    "cmd": (CMD_BASE_LO, CMD_BASE_HI, CMD_SIZE),
    "cpl": (CPL_BASE_LO, CPL_BASE_HI, CPL_SIZE),
    "exp": (EXP_BASE_LO, EXP_BASE_HI, EXP_SIZE),
}


@dataclass(frozen=True)
class Field:
    name: str
    lsb: int
    width: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb

    def get(self, word):
        return (word >> self.lsb) & ((1 << self.width) - 1)


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    fields: tuple
    # an int, a function of the configuration, or None for a register without a reset value
    reset: object = 0

    @property
    def mask(self):
        mask = 0
        for field in self.fields:
            mask |= field.mask
        return mask

    def field(self, name):
        return next(field for field in self.fields if field.name == name)

    def reset_value(self, cfg=REDUCED):
        if self.reset is None:
            return 0
        return self.reset(cfg) if callable(self.reset) else self.reset


def _word(name="value"):
    return (Field(name, 0, 32),)


def _index():
    return (Field("index", 0, 16),)


def _base_lo():
    return (Field("base", 12, 20),)


def _size():
    return (Field("log2_entries", 0, 5),)


def _config0(cfg):
    return cfg.trees | (cfg.levels << 4) | (cfg.leaf_slots << 8) | (cfg.leaf_rows << 16)


def _config1(cfg):
    return (cfg.flows.bit_length() - 1) | (cfg.max_batch << 8) | (cfg.ovf_entries << 16)


IRQ_FIELDS = (Field("cpl_written", 0, 1), Field("cmd_error", 1, 1), Field("ecc_event", 2, 1),
              Field("exp_written", 3, 1), Field("cpl_wr_error", 4, 1), Field("exp_wr_error", 5, 1),
              Field("read_wr_error", 6, 1))

ELOG_LOC_FIELDS = (Field("source", 0, 2), Field("class", 2, 1), Field("lane", 3, 1), Field("tree", 4, 4),
                   Field("level", 8, 4), Field("slot", 12, 3), Field("row", 16, 16))

REGISTERS = (
    Register("ID", ID, "RO", _word(), 0x45525950),
    Register("VERSION", VERSION, "RO", _word(), 0x00010000),
    Register("CONFIG0", CONFIG0, "RO", (Field("trees", 0, 4), Field("levels", 4, 4), Field("leaf_slots", 8, 8),
                                         Field("leaf_rows", 16, 16)), _config0),
    Register("CONFIG1", CONFIG1, "RO", (Field("log2_flows", 0, 5), Field("max_batch", 8, 8),
                                         Field("ovf_entries", 16, 16)), _config1),
    Register("CTRL", CTRL, "RW", (Field("enable", 0, 1), Field("inject_en", 1, 1))),
    Register("STATUS", STATUS, "RO", (Field("init_done", 0, 1), Field("cmd_idle", 1, 1)), STATUS_CMD_IDLE),
    Register("TOKEN_SHARE", TOKEN_SHARE, "RW", (Field("n", 0, 8),), 8),
    Register("MAINT_SHARE", MAINT_SHARE, "RW", (Field("m", 0, 8),), 8),
    Register("LIVE_MASK0", LIVE_MASK0, "RO", (Field("live", 0, 9),), lambda cfg: cfg.reset_live_mask),
    Register("LIVE_MASK1", LIVE_MASK1, "RO", (Field("live", 0, 9),), lambda cfg: cfg.reset_live_mask),
    Register("LATENCY", LATENCY, "RO", (Field("lat", 0, 8),), lambda cfg: cfg.latency),
    Register("CMD_BASE_LO", CMD_BASE_LO, "RW", _base_lo()),
    Register("CMD_BASE_HI", CMD_BASE_HI, "RW", _word("base")),
    Register("CMD_SIZE", CMD_SIZE, "RW", _size(), 6),
    Register("CMD_TAIL", CMD_TAIL, "RW", _index()),
    Register("CMD_HEAD", CMD_HEAD, "RO", _index()),
    Register("CPL_BASE_LO", CPL_BASE_LO, "RW", _base_lo()),
    Register("CPL_BASE_HI", CPL_BASE_HI, "RW", _word("base")),
    Register("CPL_SIZE", CPL_SIZE, "RW", _size(), 8),
    Register("CPL_HEAD", CPL_HEAD, "RW", _index()),
    Register("CPL_TAIL", CPL_TAIL, "RO", _index()),
    Register("EXP_BASE_LO", EXP_BASE_LO, "RW", _base_lo()),
    Register("EXP_BASE_HI", EXP_BASE_HI, "RW", _word("base")),
    Register("EXP_SIZE", EXP_SIZE, "RW", _size(), 7),
    Register("EXP_HEAD", EXP_HEAD, "RW", _index()),
    Register("EXP_TAIL", EXP_TAIL, "RO", _index()),
    Register("IRQ_STATUS", IRQ_STATUS, "W1C", IRQ_FIELDS),
    Register("IRQ_ENABLE", IRQ_ENABLE, "RW", IRQ_FIELDS),
    Register("SCRUB_PERIOD", SCRUB_PERIOD, "RW", _word("cycles"), 0x400),
    Register("SWEEP_PERIOD", SWEEP_PERIOD, "RW", _word("cycles")),
    Register("TS_PRESCALE", TS_PRESCALE, "RW", _word("cycles")),
    *(Register(f"LANE_{name.upper()}{lane}", LANE_BASE + LANE_STRIDE * lane + 4 * index, "RO", _word("count"))
      for lane in (0, 1) for index, name in enumerate(LANE_COUNTERS)),
    Register("CMD_COUNT", CMD_COUNT, "RO", _word("count")),
    Register("CMD_ERRORS", CMD_ERRORS, "RO", _word("count")),
    Register("ECC_CORRECTED", ECC_CORRECTED, "RO", _word("count")),
    Register("ECC_UNCORRECTED", ECC_UNCORRECTED, "RO", _word("count")),
    Register("CPL_WR_ERRORS", CPL_WR_ERRORS, "RO", _word("count")),
    Register("EXP_WR_ERRORS", EXP_WR_ERRORS, "RO", _word("count")),
    Register("READ_WR_ERRORS", READ_WR_ERRORS, "RO", _word("count")),
    Register("CPL_WR_ERR_INDEX", CPL_WR_ERR_INDEX, "RO", _index()),
    Register("EXP_WR_ERR_FLOW", EXP_WR_ERR_FLOW, "RO", (Field("flow", 0, 16),)),
    Register("ELOG_STATUS", ELOG_STATUS, "RO", (Field("entries", 0, 5), Field("dropped", 16, 16))),
    # ELOG_POP has no reset value and no field, so it reads as zero
    Register("ELOG_POP", ELOG_POP, "WO", (), None),
    Register("ELOG_LOC", ELOG_LOC, "RO", ELOG_LOC_FIELDS),
    Register("ELOG_COUNT", ELOG_COUNT, "RO", (Field("repeats", 0, 16),)),
    Register("ELOG_TIME", ELOG_TIME, "RO", _word("time")),
)

# status word at the end of a read's data: class of the row, or of counter bank 0, and class of bank 1
READ_STATUS_FIELDS = (Field("class0", 0, 2), Field("class1", 2, 2))

BY_NAME = {register.name: register for register in REGISTERS}
BY_OFFSET = {register.offset: register for register in REGISTERS}


def apply_strobes(old, data, strb):
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


def lane_counter(lane, name):
    return LANE_BASE + LANE_STRIDE * lane + 4 * LANE_COUNTERS.index(name)


def accepts(offset, value):
    """Whether a write of `value` to a range-checked register takes effect."""
    low, high = WRITE_RANGES.get(offset, (0, 0xFFFFFFFF))
    return low <= value <= high


def reset_values(cfg=REDUCED):
    """Read value of every register after reset."""
    return {register.offset: register.reset_value(cfg) for register in REGISTERS}


def idle_values(cfg=REDUCED):
    """Read values once initialization is done, with no command issued since reset."""
    return {**reset_values(cfg), STATUS: STATUS_INIT_DONE | STATUS_CMD_IDLE}
