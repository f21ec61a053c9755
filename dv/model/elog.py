from collections import Counter
from dataclasses import dataclass

from .secded import NODE_CODE, RULE_CODE, EccState

SCRUB_PERIOD = 0x0C0
ECC_CORRECTED = 0x148
ECC_UNCORRECTED = 0x14C
ELOG_STATUS = 0x200
ELOG_POP = 0x204
ELOG_LOC = 0x208
ELOG_COUNT = 0x20C
ELOG_TIME = 0x210
IRQ_ECC = 1 << 2

LOG_ENTRIES = 16

SOURCE_LOOKUP = 0
SOURCE_SCRUB = 1
SOURCE_READ = 2
SOURCE_STATS = 3
LEVEL_LEAF = 12
LEVEL_COUNTER = 13
LEVEL_OVERFLOW = 15


@dataclass(frozen=True)
class Location:
    source: int
    uncorrectable: int
    lane: int
    tree: int
    level: int
    slot: int
    row: int

    def pack(self):
        return (self.source | self.uncorrectable << 2 | self.lane << 3 | self.tree << 4 | self.level << 8
                | self.slot << 12 | self.row << 16)

    @staticmethod
    def unpack(word):
        return Location(word & 3, (word >> 2) & 1, (word >> 3) & 1, (word >> 4) & 0xF, (word >> 8) & 0xF,
                        (word >> 12) & 7, word >> 16)

    def place(self):
        """The row, without source, class and lane."""
        return (self.tree, self.level, self.slot, self.row)

    def __str__(self):
        source = ("lookup", "scrub", "read-back", "statistics")[self.source]
        kind = "uncorrectable" if self.uncorrectable else "correctable"
        table = {LEVEL_LEAF: f"leaf row {self.row} slot {self.slot}", LEVEL_COUNTER: f"counter bank {self.slot} "
                 f"flow {self.row}", LEVEL_OVERFLOW: f"overflow entry {self.row}"}.get(
                     self.level, f"level {self.level} row {self.row}")
        return f"{source} {kind} lane {self.lane} tree {self.tree} {table}"


@dataclass(frozen=True)
class Entry:
    location: Location
    count: int
    time: int


@dataclass(frozen=True)
class BadRow:
    """A row on a key's walk whose codeword fails its check."""

    tree: int
    level: int
    slot: int
    row: int
    codeword: int
    correctable: bool

    def place(self):
        return (self.tree, self.level, self.slot, self.row)


def node_class(codeword):
    return NODE_CODE.decode(codeword).state


def rule_class(codeword):
    return RULE_CODE.decode(codeword).state


def bad_rows(state, walk):
    """Failing rows that the walk read, in walk order (nodes, then leaf slots from slot 0)."""
    out = []
    for level, row in walk.path:
        if state.node_bad(walk.tree, level, row):
            codeword = state.node_codewords[walk.tree][level][row]
            out.append(BadRow(walk.tree, level, 0, row, codeword, node_class(codeword) == EccState.SINGLE))
    if walk.leaf_row is not None and not walk.illegal:
        first = state.slot_index(walk.tree, walk.leaf_row, 0)
        for slot in range(state.cfg.leaf_slots):
            if state.slot_bad[first + slot]:
                codeword = state.slot_codewords[first + slot]
                out.append(BadRow(walk.tree, LEVEL_LEAF, slot, walk.leaf_row, codeword,
                                  rule_class(codeword) == EccState.SINGLE))
    return out


def lookup_location(lane, row):
    return Location(SOURCE_LOOKUP, int(not row.correctable), lane, row.tree, row.level, row.slot, row.row)


def scrub_location(lane, row):
    return Location(SOURCE_SCRUB, int(not row.correctable), lane, row.tree, row.level, row.slot, row.row)


# Lookup events are known exactly from the results, one per error result at the key's first failing
# row. Scrub events depend on when the scrubber passes, so only their locations are predicted.
class ElogModel:
    def __init__(self):
        self.lookups = Counter()

    def reset(self):
        self.lookups.clear()

    def lookup(self, location):
        self.lookups[location] += 1

    def check_entries(self, entries, dropped, expect_scrub=(), forbid_scrub=()):
        """Problems with a log read to empty: lookup entries with exact repeat counts, one entry per
        location, the scrub locations expected present and those that must be absent."""
        out = []
        seen = Counter(entry.location for entry in entries)
        for location, times in seen.items():
            if times > 1:
                out.append(f"{times} entries for {location}")
        held = {entry.location: entry for entry in entries}
        if dropped:
            out.append(f"{dropped} events dropped")
        for location, events in self.lookups.items():
            entry = held.get(location)
            if entry is None:
                out.append(f"no entry for {events} events at {location}")
            elif entry.count != min(events - 1, 0xFFFF):
                out.append(f"{location}: repeat count {entry.count}, {events} events")
        for location in held:
            if location.source == SOURCE_LOOKUP and location not in self.lookups:
                out.append(f"entry for {location}, which no error result gave")
        for location in expect_scrub:
            if location not in held:
                out.append(f"no entry for {location}")
        for location in forbid_scrub:
            if location in held:
                out.append(f"entry for {location}, which must not be logged")
        return out
