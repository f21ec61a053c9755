from dataclasses import dataclass, field, replace
from enum import IntEnum

from .formats import (
    KEY_WIDTH,
    EMPTY_SLOT,
    Node,
    NodeKind,
    SlotData,
    pack_key,
    pack_lengths,
    unpack_key,
    unpack_lengths,
)

ENTRY_BYTES = 64
COMPLETION_BYTES = 16


class Opcode(IntEnum):
    NOP = 0x00
    NODE_WR = 0x01
    SLOT_WR = 0x02
    OVF_WR = 0x03
    OVF_MASK = 0x04
    MAP_WR = 0x05
    FENCE = 0x06
    READ = 0x07
    FLUSH = 0x08


class CmdStatus(IntEnum):
    OK = 0x00
    BAD_OPCODE = 0x01
    RESERVED = 0x02
    BAD_TREE = 0x03
    BAD_LEVEL = 0x04
    BAD_ROW = 0x05
    BAD_SLOT = 0x06
    BAD_NODE = 0x07
    BAD_CHILD = 0x08
    BAD_PREFIX = 0x09
    BAD_FLOW = 0x0A
    BAD_INJECT = 0x0B
    BATCH_TOO_LONG = 0x0C
    BATCH_ABORTED = 0x0D
    BAD_BATCH = 0x0E
    BAD_LANE = 0x0F
    NOT_SUPPORTED = 0x10
    BUS_ERROR = 0x11
    COUNT_ERROR = 0x12


def field_mask(dword, msb, lsb):
    """Mask of dword bits [msb:lsb] within the 512-bit entry."""
    return ((1 << (msb - lsb + 1)) - 1) << (32 * dword + lsb)


def byte_mask(first, last):
    return ((1 << (8 * (last - first + 1))) - 1) << (8 * first)


def get_bits(entry, dword, msb, lsb):
    return (entry >> (32 * dword + lsb)) & ((1 << (msb - lsb + 1)) - 1)


def get_bytes(entry, first, last):
    return (entry >> (8 * first)) & ((1 << (8 * (last - first + 1))) - 1)


@dataclass
class Command:
    """One 64-byte command ring entry, field by field; `extra` is OR-ed in to set any other bit."""

    opcode: int
    cmd_id: int = 0
    chain: int = 0
    tree: int = 0
    level: int = 0
    row: int = 0
    slot: int = 0
    lane: int = 0
    inject_count: int = 0
    inject_pos0: int = 0
    inject_pos1: int = 0
    flow: int = 0
    valid: int = 0
    payload: bytes = field(default_factory=lambda: bytes(48))
    extra: int = 0
    profile: int = 0

    def entry(self):
        if len(self.payload) != 48:
            raise ValueError("payload is bytes 16..63, 48 bytes")
        word = (self.opcode & 0xFF) | ((self.chain & 1) << 8) | ((self.cmd_id & 0xFFFF) << 16)
        word |= (
            (self.tree & 0xF) | ((self.level & 0xF) << 4) | ((self.row & 0xFFFF) << 8)
            | ((self.slot & 7) << 24) | ((self.lane & 1) << 27)
        ) << 32
        word |= (
            (self.inject_pos0 & 0x3FF) | ((self.inject_pos1 & 0x3FF) << 16) | ((self.inject_count & 3) << 30)
        ) << 64
        word |= ((self.flow & 0xFFFF) | ((self.valid & 1) << 16) | ((self.profile & 3) << 17)) << 96
        word |= int.from_bytes(self.payload, "little") << 128
        return word | self.extra

    def to_bytes(self):
        return self.entry().to_bytes(ENTRY_BYTES, "little")

    @staticmethod
    def from_bytes(data):
        if len(data) != ENTRY_BYTES:
            raise ValueError("a command entry is 64 bytes")
        entry = int.from_bytes(data, "little")
        command = Command(
            opcode=get_bits(entry, 0, 7, 0),
            chain=get_bits(entry, 0, 8, 8),
            cmd_id=get_bits(entry, 0, 31, 16),
            tree=get_bits(entry, 1, 3, 0),
            level=get_bits(entry, 1, 7, 4),
            row=get_bits(entry, 1, 23, 8),
            slot=get_bits(entry, 1, 26, 24),
            lane=get_bits(entry, 1, 27, 27),
            inject_pos0=get_bits(entry, 2, 9, 0),
            inject_pos1=get_bits(entry, 2, 25, 16),
            inject_count=get_bits(entry, 2, 31, 30),
            flow=get_bits(entry, 3, 15, 0),
            valid=get_bits(entry, 3, 16, 16),
            profile=get_bits(entry, 3, 18, 17),
            payload=data[16:],
        )
        command.extra = entry & ~Command(**{**command.__dict__, "extra": 0}).entry()
        return command

    def injection(self):
        return [self.inject_pos0, self.inject_pos1][: self.inject_count if self.inject_count < 3 else 0]

    # payload views

    def node(self):
        payload = int.from_bytes(self.payload, "little")
        dw5 = (payload >> 32) & 0xFFFFFFFF
        return Node(NodeKind(dw5 & 3), (dw5 >> 4) & 0xF, payload & 0xFFFFFFFF, (dw5 >> 16) & 0x7FF)

    def slot_data(self):
        return SlotData(self.valid, self.flow, unpack_key(self.value()), unpack_lengths(self.lengths_word()),
                        self.profile)

    def value(self):
        return int.from_bytes(self.payload[0:42], "little")

    def lengths_word(self):
        return int.from_bytes(self.payload[42:47], "little")

    def live_mask(self):
        return int.from_bytes(self.payload[0:4], "little") & 0x1FF

    def with_id(self, cmd_id):
        return replace(self, cmd_id=cmd_id & 0xFFFF)


def _inject_fields(inject):
    positions = list(inject or [])
    if len(positions) > 2:
        raise ValueError("at most two injected bits")
    return {
        "inject_count": len(positions),
        "inject_pos0": positions[0] if positions else 0,
        "inject_pos1": positions[1] if len(positions) > 1 else 0,
    }


def node_payload(node):
    dw5 = int(node.kind) | (node.dim << 4) | (node.child << 16)
    return ((node.threshold & 0xFFFFFFFF) | (dw5 << 32)).to_bytes(48, "little")


def slot_payload(slot):
    return pack_key(slot.value).to_bytes(42, "little") + pack_lengths(slot.lengths).to_bytes(5, "little") + bytes(1)


def node_write(tree, level, row, node, cmd_id=0, chain=0, inject=None):
    return Command(
        Opcode.NODE_WR, cmd_id, chain, tree=tree, level=level, row=row,
        payload=node_payload(node), **_inject_fields(inject),
    )


def slot_write(tree, row, slot, data=EMPTY_SLOT, cmd_id=0, chain=0, inject=None):
    """Rule-slot write; `data` is a SlotData or a Rule (written valid)."""
    if not isinstance(data, SlotData):
        data = SlotData.of_rule(data)
    return Command(
        Opcode.SLOT_WR, cmd_id, chain, tree=tree, row=row, slot=slot,
        flow=data.flow, valid=data.valid, profile=data.profile, payload=slot_payload(data),
        **_inject_fields(inject),
    )


def nop(cmd_id=0):
    return Command(Opcode.NOP, cmd_id)


def fence(cmd_id=0):
    return Command(Opcode.FENCE, cmd_id)


def map_write(live_mask, cmd_id=0, chain=0):
    return Command(Opcode.MAP_WR, cmd_id, chain, payload=(live_mask & 0x1FF).to_bytes(48, "little"))


def flush(flow, cmd_id=0):
    return Command(Opcode.FLUSH, cmd_id, flow=flow)


def read(tree, level, row, slot, lane, address, cmd_id=0):
    return Command(
        Opcode.READ, cmd_id, tree=tree, level=level, row=row, slot=slot, lane=lane,
        payload=(address & ((1 << 64) - 1)).to_bytes(48, "little"),
    )


def ovf_write(entry_index, entry, cmd_id=0, chain=0, inject=None):
    """Overflow write: two ring entries, one token and one completion."""
    first = Command(
        Opcode.OVF_WR, cmd_id, chain, row=entry_index, flow=entry.flow, valid=entry.valid, profile=entry.profile,
        payload=entry.value.to_bytes(42, "little") + bytes(6), **_inject_fields(inject),
    )
    second = Command(Opcode.OVF_MASK, payload=entry.mask.to_bytes(42, "little") + bytes(6))
    return [first, second]


def encode_stream(commands):
    return [command.to_bytes() for command in commands]


@dataclass(frozen=True)
class Completion:
    cmd_id: int
    status: int
    opcode: int
    phase: int = 1
    packets: int = 0
    bytes: int = 0

    def to_bytes(self):
        dw0 = (self.cmd_id & 0xFFFF) | ((self.status & 0xFF) << 16) | ((self.opcode & 0x7F) << 24) | ((self.phase & 1) << 31)
        return (dw0 | ((self.packets & 0xFFFFFFFF) << 32) | ((self.bytes & ((1 << 64) - 1)) << 64)).to_bytes(16, "little")

    @staticmethod
    def from_bytes(data):
        if len(data) != COMPLETION_BYTES:
            raise ValueError("a completion entry is 16 bytes")
        word = int.from_bytes(data, "little")
        return Completion(
            cmd_id=word & 0xFFFF,
            status=(word >> 16) & 0xFF,
            opcode=(word >> 24) & 0x7F,
            phase=(word >> 31) & 1,
            packets=(word >> 32) & 0xFFFFFFFF,
            bytes=(word >> 64) & ((1 << 64) - 1),
        )

    def __str__(self):
        try:
            status = CmdStatus(self.status).name
        except ValueError:
            status = f"{self.status:#x}"
        return f"id={self.cmd_id} op={self.opcode:#x} status={status} phase={self.phase}"


assert KEY_WIDTH == 42 * 8
