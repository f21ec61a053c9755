from dataclasses import dataclass, replace

from .commands import CmdStatus
from .regs import (INDEX_MASK, IRQ_ALL, IRQ_COMMAND_ERROR, IRQ_COMPLETION, IRQ_CPL_WRITE_ERROR, IRQ_EXP_WRITE_ERROR,
                   IRQ_EXPORT, IRQ_READ_WRITE_ERROR)

COMPLETION = "completion"
RECORD = "record"
READ_DATA = "read"

WORD = 0xFFFFFFFF


@dataclass(frozen=True)
class WriteResponse:
    cycle: int
    kind: str
    error: bool
    # a completion whose status is not OK
    status_error: bool = False
    # ring index of a completion, flow index of an export record
    index: int = 0


@dataclass(frozen=True)
class HostWriteState:
    irq_status: int = 0
    irq_enable: int = 0
    cmd_count: int = 0
    cmd_errors: int = 0
    cpl_wr_errors: int = 0
    exp_wr_errors: int = 0
    read_wr_errors: int = 0
    cpl_wr_err_index: int = 0
    exp_wr_err_flow: int = 0
    cpl_tail: int = 0
    exp_tail: int = 0

    @property
    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def capture_known(self, bit):
        """A capture register is checked only while its bit is set."""
        return bool(self.irq_status & bit)


# The registers that write responses drive, replayed from the responses and the IRQ_STATUS and IRQ_ENABLE
# writes of a run. A response whose handshake is in cycle h is taken in cycle h+1. A register write acts
# in the cycle it is accepted. Whatever acts in cycle t shows from cycle t+1, and a clear acts ahead of
# an event taken in the same cycle, so that event sets its bit again and stores its own capture.
class HostWriteModel:
    def __init__(self, cpl_entries, exp_entries):
        self.cpl_entries = cpl_entries
        self.exp_entries = exp_entries
        self.responses = []
        self.writes = []

    def response(self, cycle, kind, error, status_error=False, index=0):
        self.responses.append(WriteResponse(cycle, kind, bool(error), bool(status_error), index))

    def clear(self, cycle, value, strb=0xF):
        self.writes.append((cycle, "clear", value & IRQ_ALL if strb & 1 else 0))

    def enable(self, cycle, value, strb=0xF):
        mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
        self.writes.append((cycle, "enable", (value & mask, mask)))

    def _timeline(self):
        items = [(cycle, 0, kind, value) for cycle, kind, value in self.writes]
        items += [(response.cycle + 1, 1, "response", response) for response in self.responses]
        return sorted(items, key=lambda item: (item[0], item[1]))

    @staticmethod
    def _apply(state, kind, value):
        if kind == "clear":
            return replace(state, irq_status=state.irq_status & ~value)
        if kind == "enable":
            bits, mask = value
            return replace(state, irq_enable=(state.irq_enable & ~mask | bits) & IRQ_ALL)
        response = value
        status = state.irq_status
        changes = {}
        if response.kind == COMPLETION:
            status |= IRQ_COMPLETION | (IRQ_COMMAND_ERROR if response.status_error else 0)
            changes["cmd_count"] = (state.cmd_count + 1) & WORD
            changes["cmd_errors"] = (state.cmd_errors + response.status_error) & WORD
            changes["cpl_tail"] = (state.cpl_tail + 1) % 0x10000
            if response.error:
                if not status & IRQ_CPL_WRITE_ERROR:
                    changes["cpl_wr_err_index"] = response.index & INDEX_MASK
                status |= IRQ_CPL_WRITE_ERROR
                changes["cpl_wr_errors"] = (state.cpl_wr_errors + 1) & WORD
        elif response.kind == RECORD:
            status |= IRQ_EXPORT
            changes["exp_tail"] = (state.exp_tail + 1) % 0x10000
            if response.error:
                if not status & IRQ_EXP_WRITE_ERROR:
                    changes["exp_wr_err_flow"] = response.index & INDEX_MASK
                status |= IRQ_EXP_WRITE_ERROR
                changes["exp_wr_errors"] = (state.exp_wr_errors + 1) & WORD
        elif response.kind == READ_DATA:
            if response.error:
                status |= IRQ_READ_WRITE_ERROR
                changes["read_wr_errors"] = (state.read_wr_errors + 1) & WORD
        else:
            raise ValueError(f"unknown write kind {response.kind}")
        return replace(state, irq_status=status, **changes)

    def state(self, cycle):
        """Register values shown in `cycle`."""
        state = HostWriteState()
        for acts, _, kind, value in self._timeline():
            if acts >= cycle:
                break
            state = self._apply(state, kind, value)
        return replace(state, cpl_tail=state.cpl_tail % self.cpl_entries, exp_tail=state.exp_tail % self.exp_entries)

    def irq_changes(self):
        """(cycle, level) at every cycle in which `irq` is due to change."""
        state = HostWriteState()
        levels = {}
        for acts, _, kind, value in self._timeline():
            state = self._apply(state, kind, value)
            levels[acts + 1] = state.irq
        out = [(-1, 0)]
        for cycle in sorted(levels):
            if levels[cycle] != out[-1][1]:
                out.append((cycle, levels[cycle]))
        return out


def read_status(status, burst_errors):
    """Completion status of a READ: BUS_ERROR once any data burst had an error response."""
    return int(CmdStatus.BUS_ERROR) if status == CmdStatus.OK and any(burst_errors) else status


# Host memory of a ring: every entry holds its initial value until a write with a good response
# replaces it. A write with an error response leaves the entry as it was, and the host then writes the
# phase of the pass it consumes into bit 31 of dw0.
class RingImage:
    def __init__(self, entries, entry_bytes, initial=b""):
        self.entries = entries
        self.entry_bytes = entry_bytes
        self.contents = [bytes(initial) or bytes(entry_bytes)] * entries

    def write(self, index, data, error):
        if not error:
            self.contents[index] = bytes(data)

    def set_phase(self, index, phase):
        entry = bytearray(self.contents[index])
        entry[3] = entry[3] & 0x7F | (phase & 1) << 7
        self.contents[index] = bytes(entry)

    def expected(self, index):
        return self.contents[index]
