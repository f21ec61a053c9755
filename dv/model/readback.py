from dataclasses import dataclass
from typing import Optional

from .elog import SOURCE_READ, Location
from .secded import NODE_CODE, OVF_CODE, RULE_CODE, EccState, Secded
from .validate import READ_LEVEL_COUNTER, READ_LEVEL_LEAF, READ_LEVEL_MAP, READ_LEVEL_OVERFLOW

COUNTER_CODE = Secded(129)
assert COUNTER_CODE.width == 138

READ_BYTES = 64
READ_ENTRIES = 4
OVERFLOW_READ_BYTES = 128
BANK1_BIT = 256
STATUS_BYTES = 4

CLASS_CLEAN = 0
CLASS_CORRECTABLE = 1
CLASS_UNCORRECTABLE = 2
CLASS_NAMES = ("clean", "correctable", "uncorrectable", "class 3")

PACKETS_MASK = (1 << 32) - 1
BYTES_MASK = (1 << 64) - 1


def read_size(level):
    return OVERFLOW_READ_BYTES if level == READ_LEVEL_OVERFLOW else READ_BYTES


def row_class(code, codeword):
    state = code.decode(codeword).state
    if state == EccState.CLEAN:
        return CLASS_CLEAN
    if state == EccState.SINGLE:
        return CLASS_CORRECTABLE
    return CLASS_UNCORRECTABLE


def image(size, payload, status):
    """The bytes of a read's data write: payload from bit 0 and the status word in the last 32 bits."""
    body = payload.to_bytes(size - STATUS_BYTES, "little")
    return body + status.to_bytes(STATUS_BYTES, "little")


def split_image(data):
    size = len(data)
    return int.from_bytes(data[:size - STATUS_BYTES], "little"), int.from_bytes(data[size - STATUS_BYTES:], "little")


@dataclass(frozen=True)
class ReadExpect:
    """What a read of one table row must write: the whole image and the error log event, if any."""

    level: int
    lane: int
    data: bytes
    row_class: int
    event: Optional[Location]
    # the image once a scrub has corrected a single error in the lane, else None
    scrubbed: Optional[bytes] = None

    def problems(self, data):
        if len(data) != len(self.data):
            return [f"{len(data)} bytes written, expected {len(self.data)}"]
        if data == self.data:
            return []
        got, got_status = split_image(data)
        want, want_status = split_image(self.data)
        out = []
        if got != want:
            diff = got ^ want
            out.append(f"data {got:#x}, expected {want:#x} (bits differing {diff:#x})")
        if got_status != want_status:
            out.append(f"status word {got_status:#x}, expected {want_status:#x}")
        return out


def expect_read(state, token):
    """The model's answer to a READ token of a table row, from the lane's tables just ahead of the token.

    Counter reads depend on the hits ahead of the token and are checked by `counter_problems`.
    """
    cfg = state.cfg
    level, lane = token.level, token.lane
    if level == READ_LEVEL_COUNTER:
        raise ValueError("a counter read has no fixed image, see counter_problems")
    if level == READ_LEVEL_MAP:
        return ReadExpect(level, lane, image(READ_BYTES, state.live_mask, CLASS_CLEAN), CLASS_CLEAN, None)

    if level == READ_LEVEL_OVERFLOW:
        code, codeword, tree, slot = OVF_CODE, state.overflow_codewords[token.row], 0, 0
    elif level == READ_LEVEL_LEAF:
        code, tree, slot = RULE_CODE, token.tree, token.slot
        codeword = state.slot_codewords[state.slot_index(tree, token.row, slot)]
    elif level <= cfg.levels:
        code, tree, slot = NODE_CODE, token.tree, 0
        codeword = state.node_codewords[tree][level][token.row]
    else:
        raise ValueError(f"read of level {level} at the {cfg.name} size")

    found = row_class(code, codeword)
    event = None
    scrubbed = None
    if found != CLASS_CLEAN:
        event = Location(SOURCE_READ, int(found == CLASS_UNCORRECTABLE), lane, tree, level, slot, token.row)
    if found == CLASS_CORRECTABLE:
        scrubbed = image(read_size(level), code.encode(code.decode(codeword).data), CLASS_CLEAN)
    return ReadExpect(level, lane, image(read_size(level), codeword, found), found, event, scrubbed)


@dataclass(frozen=True)
class CounterRead:
    codewords: tuple
    classes: tuple
    packets: int
    bytes: int
    error: int
    pad: int
    status_pad: int

    @staticmethod
    def unpack(data):
        payload, status = split_image(data)
        mask = (1 << COUNTER_CODE.width) - 1
        codewords = (payload & mask, (payload >> BANK1_BIT) & mask)
        pad = payload & ~(mask | mask << BANK1_BIT)
        packets = total_bytes = error = 0
        for codeword in codewords:
            data_bits = COUNTER_CODE.decode(codeword).data
            packets += data_bits & PACKETS_MASK
            total_bytes += (data_bits >> 32) & BYTES_MASK
            error |= (data_bits >> 128) & 1
        return CounterRead(codewords, (status & 3, (status >> 2) & 3), packets, total_bytes, error, pad,
                           status >> 4)


def counter_problems(data, packets, total_bytes):
    """A counter read against the lane's counts of the flow ahead of the token, with both banks clean.

    Hits split between the banks by slot parity, so only the sums over the banks are checked.
    """
    if len(data) != READ_BYTES:
        return [f"{len(data)} bytes written, expected {READ_BYTES}"]
    read = CounterRead.unpack(data)
    out = []
    for bank, (codeword, found) in enumerate(zip(read.codewords, read.classes)):
        want = row_class(COUNTER_CODE, codeword)
        if found != want:
            out.append(f"bank {bank} class {CLASS_NAMES[found]}, its codeword is {CLASS_NAMES[want]}")
        if want != CLASS_CLEAN:
            out.append(f"bank {bank} codeword {codeword:#x} is {CLASS_NAMES[want]}")
    if read.pad or read.status_pad:
        out.append(f"bits outside the two codewords set ({read.pad:#x}, status bits [31:4] {read.status_pad:#x})")
    if read.error:
        out.append("error bit set")
    if (read.packets, read.bytes) != (packets, total_bytes):
        out.append(f"banks sum to {read.packets} packets and {read.bytes} bytes, expected {packets} and "
                   f"{total_bytes}")
    return out


def counter_event(lane, flow, bank, found):
    return Location(SOURCE_READ, int(found == CLASS_UNCORRECTABLE), lane, 0, READ_LEVEL_COUNTER, bank, flow)
