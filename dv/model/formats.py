from dataclasses import dataclass
from enum import IntEnum
from typing import NamedTuple

import numpy as np

KEY_WIDTH = 336
FIELD_NAMES = ("ctx", "src_addr", "dst_addr", "src_port", "dst_port", "proto", "tclass")
FIELD_WIDTHS = (32, 128, 128, 16, 16, 8, 8)
LENGTH_WIDTHS = (6, 8, 8, 5, 5, 4, 4)
LENGTHS_WIDTH = sum(LENGTH_WIDTHS)

# bit offset of each field's lsb inside key_t
FIELD_LSB = tuple(KEY_WIDTH - sum(FIELD_WIDTHS[: i + 1]) for i in range(len(FIELD_WIDTHS)))
LENGTH_LSB = tuple(LENGTHS_WIDTH - sum(LENGTH_WIDTHS[: i + 1]) for i in range(len(LENGTH_WIDTHS)))

PROFILE_WIDTH = 2
PROFILE_MAX = (1 << PROFILE_WIDTH) - 1
PROFILE_IP = 0
PROFILE_ETH = 1
PROFILE_TUNNEL = 2
PROFILE_NAMES = ("ip", "eth", "tunnel", "profile3")
TUSER_PROFILE_SHIFT = 30
TUSER_LENGTH_SHIFT = 16


class Key(NamedTuple):
    ctx: int = 0
    src_addr: int = 0
    dst_addr: int = 0
    src_port: int = 0
    dst_port: int = 0
    proto: int = 0
    tclass: int = 0
    # travels in tuser, not in tdata
    profile: int = 0


def pack_key(key):
    word = 0
    for value, width, lsb in zip(key, FIELD_WIDTHS, FIELD_LSB):
        if not 0 <= value < (1 << width):
            raise ValueError(f"key field {value:#x} exceeds {width} bits")
        word |= value << lsb
    return word


def unpack_key(word, profile=0):
    fields = ((word >> lsb) & ((1 << width) - 1) for width, lsb in zip(FIELD_WIDTHS, FIELD_LSB))
    return Key(*fields, profile=profile)


def pack_tuser(length, tag, profile=0):
    if not 0 <= profile <= PROFILE_MAX:
        raise ValueError(f"profile {profile} exceeds {PROFILE_WIDTH} bits")
    return (profile << TUSER_PROFILE_SHIFT) | ((length & 0x3FFF) << TUSER_LENGTH_SHIFT) | (tag & 0xFFFF)


# dimensions: (field index, right shift, width); field 7 is the key's profile
DIM_PROFILE = 13
DIMS = (
    (0, 0, 32),
    (1, 96, 32), (1, 64, 32), (1, 32, 32), (1, 0, 32),
    (2, 96, 32), (2, 64, 32), (2, 32, 32), (2, 0, 32),
    (3, 0, 16),
    (4, 0, 16),
    (5, 0, 8),
    (6, 0, 8),
    (7, 0, PROFILE_WIDTH),
)
NUM_DIMS = len(DIMS)
DIM_MAX = tuple((1 << width) - 1 for _, _, width in DIMS)
DIM_NAMES = (
    "ctx",
    "src_addr[127:96]", "src_addr[95:64]", "src_addr[63:32]", "src_addr[31:0]",
    "dst_addr[127:96]", "dst_addr[95:64]", "dst_addr[63:32]", "dst_addr[31:0]",
    "src_port", "dst_port", "proto", "tclass", "profile",
)


def dim_value(key, dim):
    field, shift, width = DIMS[dim]
    value = key[field] if field < len(key) else 0
    return (value >> shift) & ((1 << width) - 1)


def key_dims(key):
    return tuple(dim_value(key, dim) for dim in range(NUM_DIMS))


def keys_to_dims(keys):
    return np.array([key_dims(key) for key in keys], dtype=np.uint32).reshape(-1, NUM_DIMS)


def prefix_mask(length, width):
    return ((1 << length) - 1) << (width - length)


class Lengths(NamedTuple):
    ctx: int = 0
    src_addr: int = 0
    dst_addr: int = 0
    src_port: int = 0
    dst_port: int = 0
    proto: int = 0
    tclass: int = 0


def pack_lengths(lengths):
    word = 0
    for value, width, lsb in zip(lengths, LENGTH_WIDTHS, LENGTH_LSB):
        if not 0 <= value < (1 << width):
            raise ValueError(f"length {value} exceeds {width} bits")
        word |= value << lsb
    return word


def unpack_lengths(word):
    return Lengths(*((word >> lsb) & ((1 << width) - 1) for width, lsb in zip(LENGTH_WIDTHS, LENGTH_LSB)))


def lengths_legal(lengths):
    return all(length <= width for length, width in zip(lengths, FIELD_WIDTHS))


@dataclass(frozen=True)
class Rule:
    """One megaflow prefix entry: per-field value and prefix length, its flow index and its profile.

    The profile is compared exactly. The profile field of `value` is not used.
    """

    flow: int
    value: Key
    lengths: Lengths
    profile: int = 0

    def canonical(self):
        """Same rule with value bits below each prefix cleared."""
        fields = (v & prefix_mask(l, w) for v, l, w in zip(self.value, self.lengths, FIELD_WIDTHS))
        return Rule(self.flow, Key(*fields), self.lengths, self.profile)

    def field_masks(self):
        return tuple(prefix_mask(l, w) for l, w in zip(self.lengths, FIELD_WIDTHS)) + (PROFILE_MAX,)

    def dim_masks(self):
        masks = self.field_masks()
        return tuple((masks[f] >> s) & ((1 << w) - 1) for f, s, w in DIMS)

    def dim_values(self):
        fields = tuple(self.value[:len(FIELD_WIDTHS)]) + (self.profile,)
        return tuple((fields[f] >> s) & ((1 << w) - 1) for f, s, w in DIMS)

    def ranges(self):
        """Per-dimension inclusive (lo, hi); a prefix is exactly this product of ranges."""
        out = []
        for value, mask, top in zip(self.dim_values(), self.dim_masks(), DIM_MAX):
            lo = value & mask
            out.append((lo, lo | (top & ~mask)))
        return tuple(out)

    def matches(self, key):
        if getattr(key, "profile", 0) != self.profile:
            return False
        return all((k ^ v) & m == 0 for k, v, m in zip(key[:7], self.value[:7], self.field_masks()))

    def overlaps(self, other):
        return all(
            a[0] <= b[1] and b[0] <= a[1] for a, b in zip(self.ranges(), other.ranges())
        )


def rule_arrays(rules):
    """Masked values and masks, shape (n, NUM_DIMS), for vectorised prefix match."""
    masks = np.array([r.dim_masks() for r in rules], dtype=np.uint32).reshape(-1, NUM_DIMS)
    values = np.array([r.dim_values() for r in rules], dtype=np.uint32).reshape(-1, NUM_DIMS) & masks
    return values, masks


class NodeKind(IntEnum):
    EMPTY = 0
    LEAF = 1
    SPLIT_NODE = 2
    SPLIT_LEAF = 3


NODE_DATA_WIDTH = 49
RULE_DATA_WIDTH = 395
OVF_DATA_WIDTH = 691
RULE_PROFILE_LSB = 393
OVF_PROFILE_LSB = 689


@dataclass(frozen=True)
class Node:
    kind: NodeKind = NodeKind.EMPTY
    dim: int = 0
    threshold: int = 0
    child: int = 0

    def pack(self):
        return (int(self.kind) << 47) | (self.dim << 43) | (self.threshold << 11) | self.child

    @staticmethod
    def unpack(data):
        return Node(NodeKind((data >> 47) & 3), (data >> 43) & 0xF, (data >> 11) & 0xFFFFFFFF, data & 0x7FF)


EMPTY_NODE = Node()


@dataclass(frozen=True)
class SlotData:
    """Contents of one rule slot as written (valid bit included)."""

    valid: int = 0
    flow: int = 0
    value: Key = Key()
    lengths: Lengths = Lengths()
    profile: int = 0

    def pack(self):
        return (
            (self.profile << RULE_PROFILE_LSB) | (self.valid << 392) | (self.flow << 376)
            | (pack_key(self.value) << 40) | pack_lengths(self.lengths)
        )

    @staticmethod
    def unpack(data):
        return SlotData(
            (data >> 392) & 1,
            (data >> 376) & 0xFFFF,
            unpack_key((data >> 40) & ((1 << KEY_WIDTH) - 1)),
            unpack_lengths(data & ((1 << LENGTHS_WIDTH) - 1)),
            (data >> RULE_PROFILE_LSB) & PROFILE_MAX,
        )

    @staticmethod
    def of_rule(rule):
        return SlotData(1, rule.flow, rule.value, rule.lengths, rule.profile)

    def rule(self):
        return Rule(self.flow, self.value, self.lengths, self.profile)


EMPTY_SLOT = SlotData()


@dataclass(frozen=True)
class OverflowEntry:
    valid: int = 0
    flow: int = 0
    value: int = 0
    mask: int = 0
    profile: int = 0

    def pack(self):
        return (
            (self.profile << OVF_PROFILE_LSB) | (self.valid << 688) | (self.flow << 672) | (self.value << 336)
            | self.mask
        )

    @staticmethod
    def unpack(data):
        key_mask = (1 << KEY_WIDTH) - 1
        return OverflowEntry((data >> 688) & 1, (data >> 672) & 0xFFFF, (data >> 336) & key_mask, data & key_mask,
                             (data >> OVF_PROFILE_LSB) & PROFILE_MAX)

    @staticmethod
    def of_fields(flow, value, mask, valid=1, profile=0):
        """Entry from a value and a mask given as Key tuples."""
        return OverflowEntry(valid, flow, pack_key(value), pack_key(mask), profile)

    def matches(self, key):
        return self.hits(pack_key(key), getattr(key, "profile", 0))

    def hits(self, packed, profile=0):
        return bool(self.valid) and self.profile == profile and (packed ^ self.value) & self.mask == 0


class Status(IntEnum):
    MISS = 0
    HIT = 1
    ERROR = 2


class Cause(IntEnum):
    NONE = 0
    ECC = 1
    CONFLICT = 2
    OVF_ECC = 3


@dataclass(frozen=True)
class Result:
    status: int
    cause: int
    flow: int
    tag: int = 0
    stamp: int = 0
    pad: int = 0

    def pack(self):
        return (
            (self.status & 3)
            | ((self.cause & 0xF) << 2)
            | ((self.pad & 3) << 6)
            | ((self.flow & 0xFFFF) << 8)
            | ((self.tag & 0xFFFF) << 24)
            | ((self.stamp & 0xFFFFFFFF) << 40)
        )

    @staticmethod
    def unpack(tdata):
        tdata = int(tdata)
        return Result(
            status=tdata & 3,
            cause=(tdata >> 2) & 0xF,
            flow=(tdata >> 8) & 0xFFFF,
            tag=(tdata >> 24) & 0xFFFF,
            stamp=(tdata >> 40) & 0xFFFFFFFF,
            pad=(tdata >> 6) & 3,
        )

    def verdict(self):
        return (self.status, self.cause, self.flow)

    def __str__(self):
        name = {0: "miss", 1: "hit", 2: "error", 3: "status3"}[self.status]
        text = f"{name} cause={self.cause} flow={self.flow} tag={self.tag} stamp={self.stamp}"
        return text + (f" pad={self.pad}" if self.pad else "")
