from dataclasses import dataclass

from .commands import CmdStatus, Command, Opcode, byte_mask, field_mask
from .formats import DIM_MAX, FIELD_WIDTHS, NUM_DIMS, NodeKind
from .secded import NODE_CODE, OVF_CODE, RULE_CODE


@dataclass(frozen=True)
class Build:
    """What an RTL build implements; everything else is rejected with NOT_SUPPORTED.

    pair_overflow takes the entry after an OVF_WR as its OVF_MASK half. Without it every ring entry is a
    command of its own, and an OVF_MASK straight after an OVF_WR is NOT_SUPPORTED rather than BAD_OPCODE.
    """

    opcodes: frozenset
    batches: bool
    pair_overflow: bool = True


BUILD_COMPLETE = Build(frozenset(Opcode) - {Opcode.OVF_MASK}, batches=True)
BUILD_NOW = BUILD_COMPLETE

TOKEN_OPCODES = frozenset(
    {Opcode.NODE_WR, Opcode.SLOT_WR, Opcode.OVF_WR, Opcode.MAP_WR, Opcode.FENCE, Opcode.READ, Opcode.FLUSH}
)
UNCHAINABLE = frozenset({Opcode.NOP, Opcode.FENCE, Opcode.READ, Opcode.FLUSH})

# read-back level codes besides the node levels, the same at every size
READ_LEVEL_LEAF = 12
READ_LEVEL_COUNTER = 13
READ_LEVEL_MAP = 14
READ_LEVEL_OVERFLOW = 15


def read_level_leaf(cfg):
    return READ_LEVEL_LEAF


_COMMON = field_mask(0, 7, 0) | field_mask(0, 8, 8) | field_mask(0, 31, 16)
_TREE = field_mask(1, 3, 0)
_LEVEL = field_mask(1, 7, 4)
_ROW = field_mask(1, 23, 8)
_SLOT = field_mask(1, 26, 24)
_LANE = field_mask(1, 27, 27)
_INJECT = field_mask(2, 9, 0) | field_mask(2, 25, 16) | field_mask(2, 31, 30)
_FLOW_VALID = field_mask(3, 16, 0)
_FLOW = field_mask(3, 15, 0)
_PROFILE = field_mask(3, 18, 17)
_NODE = field_mask(4, 31, 0) | field_mask(5, 1, 0) | field_mask(5, 7, 4) | field_mask(5, 26, 16)
_RULE = byte_mask(16, 62)
_VALUE = byte_mask(16, 57)

USED_BITS = {
    Opcode.NOP: _COMMON,
    Opcode.FENCE: _COMMON,
    Opcode.NODE_WR: _COMMON | _TREE | _LEVEL | _ROW | _INJECT | _NODE,
    Opcode.SLOT_WR: _COMMON | _TREE | _LEVEL | _ROW | _SLOT | _INJECT | _FLOW_VALID | _PROFILE | _RULE,
    Opcode.OVF_WR: _COMMON | _ROW | _INJECT | _FLOW_VALID | _PROFILE | _VALUE,
    Opcode.OVF_MASK: field_mask(0, 7, 0) | _VALUE,
    Opcode.MAP_WR: _COMMON | field_mask(4, 8, 0),
    Opcode.READ: _COMMON | _TREE | _LEVEL | _ROW | _SLOT | _LANE | field_mask(4, 31, 6) | field_mask(5, 31, 0),
    Opcode.FLUSH: _COMMON | _FLOW,
}

CODE_WIDTH = {Opcode.NODE_WR: NODE_CODE.width, Opcode.SLOT_WR: RULE_CODE.width, Opcode.OVF_WR: OVF_CODE.width}


def _as_command(command):
    return command if isinstance(command, Command) else Command.from_bytes(bytes(command))


def _node_status(command, cfg):
    payload = int.from_bytes(command.payload, "little")
    kind = payload >> 32 & 3
    dim = payload >> 36 & 0xF
    threshold = payload & 0xFFFFFFFF
    child = payload >> 48 & 0x7FF
    if kind == NodeKind.EMPTY:
        if dim or threshold or child:
            return CmdStatus.BAD_NODE
        return None
    if kind == NodeKind.LEAF:
        if dim or threshold:
            return CmdStatus.BAD_NODE
    else:
        if dim >= NUM_DIMS or threshold > DIM_MAX[dim]:
            return CmdStatus.BAD_NODE
        if kind == NodeKind.SPLIT_NODE and command.level == cfg.levels:
            return CmdStatus.BAD_NODE
    if kind == NodeKind.LEAF and child >= cfg.leaf_rows:
        return CmdStatus.BAD_CHILD
    if kind == NodeKind.SPLIT_LEAF and child + 1 >= cfg.leaf_rows:
        return CmdStatus.BAD_CHILD
    if kind == NodeKind.SPLIT_NODE and child + 1 >= cfg.rows(command.level + 1):
        return CmdStatus.BAD_CHILD
    return None


def _inject_status(command, inject_en):
    opcode = command.opcode
    if command.inject_count == 3:
        return CmdStatus.BAD_INJECT
    if command.inject_count and not inject_en:
        return CmdStatus.BAD_INJECT
    positions = [command.inject_pos0, command.inject_pos1][: command.inject_count]
    if any(position >= CODE_WIDTH[opcode] for position in positions):
        return CmdStatus.BAD_INJECT
    return None


def _field_status(command, cfg, inject_en):
    """Rules BAD_TREE to BAD_INJECT, in order; None when all pass."""
    opcode = command.opcode

    if opcode == Opcode.NODE_WR:
        if command.tree >= cfg.trees:
            return CmdStatus.BAD_TREE
        if command.level > cfg.levels:
            return CmdStatus.BAD_LEVEL
        if command.row >= cfg.rows(command.level):
            return CmdStatus.BAD_ROW
        status = _node_status(command, cfg)
        if status is not None:
            return status
        return _inject_status(command, inject_en)

    if opcode == Opcode.SLOT_WR:
        if command.tree >= cfg.trees:
            return CmdStatus.BAD_TREE
        if command.level != 0:
            return CmdStatus.BAD_LEVEL
        if command.row >= cfg.leaf_rows:
            return CmdStatus.BAD_ROW
        if command.slot >= cfg.leaf_slots:
            return CmdStatus.BAD_SLOT
        lengths = command.slot_data().lengths
        if any(length > width for length, width in zip(lengths, FIELD_WIDTHS)):
            return CmdStatus.BAD_PREFIX
        if command.valid and command.flow >= cfg.flows:
            return CmdStatus.BAD_FLOW
        return _inject_status(command, inject_en)

    if opcode == Opcode.OVF_WR:
        if command.row >= cfg.ovf_entries:
            return CmdStatus.BAD_ROW
        if command.valid and command.flow >= cfg.flows:
            return CmdStatus.BAD_FLOW
        return _inject_status(command, inject_en)

    if opcode == Opcode.MAP_WR:
        if command.live_mask() >> cfg.trees:
            return CmdStatus.BAD_TREE
        return None

    if opcode == Opcode.READ:
        if command.level == READ_LEVEL_COUNTER:
            if command.row >= cfg.flows:
                return CmdStatus.BAD_FLOW
            return None
        if command.level == READ_LEVEL_MAP:
            if command.row != 0:
                return CmdStatus.BAD_ROW
            return None
        if command.level == READ_LEVEL_OVERFLOW:
            if command.row >= cfg.ovf_entries:
                return CmdStatus.BAD_ROW
            return None
        if command.tree >= cfg.trees:
            return CmdStatus.BAD_TREE
        leaf = command.level == READ_LEVEL_LEAF
        if command.level > cfg.levels and not leaf:
            return CmdStatus.BAD_LEVEL
        if command.row >= (cfg.leaf_rows if leaf else cfg.rows(command.level)):
            return CmdStatus.BAD_ROW
        if leaf and command.slot >= cfg.leaf_slots:
            return CmdStatus.BAD_SLOT
        return None

    if opcode == Opcode.FLUSH:
        if command.flow >= cfg.flows:
            return CmdStatus.BAD_FLOW
        return None

    return None


def _opcode_status(command, build, second, follows_ovf_wr):
    """BAD_OPCODE, then NOT_SUPPORTED; None when both pass."""
    opcode = command.opcode
    if opcode not in Opcode._value2member_map_:
        return CmdStatus.BAD_OPCODE
    if opcode == Opcode.OVF_MASK and (build.pair_overflow or not follows_ovf_wr):
        return CmdStatus.BAD_OPCODE
    if opcode == Opcode.OVF_WR and build.pair_overflow:
        if second is None:
            raise ValueError("an overflow write needs its second entry")
        if second.opcode != Opcode.OVF_MASK:
            return CmdStatus.BAD_OPCODE
    if opcode not in build.opcodes or (command.chain and not build.batches):
        return CmdStatus.NOT_SUPPORTED
    return None


def check_command(command, cfg, inject_en=False, build=BUILD_NOW, second=None, *, follows_ovf_wr=False,
                  bus_error=False, batch_tokens=None):
    """Status of one command: the first rule it breaks, in the table's order.

    An overflow write of a pairing build passes its OVF_MASK entry as `second`. `follows_ovf_wr` says
    that the entry before this one in the ring was an OVF_WR (it decides an OVF_MASK of a build without
    pairing), `bus_error` that the fetch of the entry (either entry of a pair) returned an error, and
    `batch_tokens` the tokens already held by the open batch, for BATCH_TOO_LONG and for a READ inside a
    batch.
    """
    if bus_error:
        return CmdStatus.BUS_ERROR
    command = _as_command(command)
    second = None if second is None else _as_command(second)
    opcode = command.opcode

    status = _opcode_status(command, build, second, follows_ovf_wr)
    if status is not None:
        return status

    if command.entry() & ~USED_BITS[opcode]:
        return CmdStatus.RESERVED
    if second is not None and second.entry() & ~USED_BITS[Opcode.OVF_MASK]:
        return CmdStatus.RESERVED

    status = _field_status(command, cfg, inject_en)
    if status is not None:
        return status

    # A read never joins a batch, so it is never too long for one. Only writes can be chained, so an
    # open batch always holds a token.
    if opcode == Opcode.READ and (command.chain or batch_tokens):
        return CmdStatus.BAD_BATCH
    if batch_tokens is not None and opcode in TOKEN_OPCODES and batch_tokens + 1 > cfg.max_batch:
        return CmdStatus.BATCH_TOO_LONG
    if command.chain and opcode in UNCHAINABLE:
        return CmdStatus.BAD_BATCH
    if opcode == Opcode.READ and command.lane >= cfg.lanes:
        return CmdStatus.BAD_LANE
    return CmdStatus.OK
