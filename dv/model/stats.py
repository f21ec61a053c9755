from collections import defaultdict
from dataclasses import dataclass, field

from .commands import Opcode

EXP_BASE_LO = 0x080
EXP_BASE_HI = 0x084
EXP_SIZE = 0x088
EXP_HEAD = 0x08C
EXP_TAIL = 0x090
SWEEP_PERIOD = 0x0C4
TS_PRESCALE = 0x0C8
IRQ_EXPORT = 1 << 3

RECORD_BYTES = 32
BYTES_MAX = (1 << 64) - 1


@dataclass(frozen=True)
class Record:
    flow: int
    error: int
    phase: int
    packets: int
    bytes: int
    last_hit: int
    pad: int = 0

    @staticmethod
    def from_bytes(data):
        word = int.from_bytes(data, "little")
        dw0 = word & 0xFFFFFFFF
        return Record(
            flow=dw0 & 0xFFFF,
            error=(dw0 >> 16) & 1,
            phase=dw0 >> 31,
            packets=(word >> 32) & 0xFFFFFFFF,
            bytes=(word >> 64) & BYTES_MAX,
            last_hit=(word >> 128) & 0xFFFFFFFF,
            pad=((dw0 >> 17) & 0x3FFF) | (word >> 160) << 14,
        )

    def to_bytes(self):
        dw0 = (self.flow & 0xFFFF) | (self.error << 16) | (self.phase << 31)
        word = dw0 | (self.packets << 32) | (self.bytes << 64) | (self.last_hit << 128)
        return word.to_bytes(RECORD_BYTES, "little")


@dataclass(frozen=True)
class Hit:
    lane: int
    flow: int
    length: int
    stamp: int
    accepted: int


@dataclass
class Arrival:
    cycle: int
    packets: int
    bytes: int
    error: int = 0
    last_hit: int = 0
    flush: bool = False
    status: int = 0
    # written with an error response, so the host never saw the counts, which the testbench took from the bus
    lost: bool = False


@dataclass
class Counts:
    packets: int = 0
    bytes: int = 0

    def add(self, packets, length):
        self.packets += packets
        self.bytes += length

    def pair(self):
        return (self.packets, self.bytes)


@dataclass
class FlowLedger:
    hits: list = field(default_factory=list)
    records: list = field(default_factory=list)
    flushes: list = field(default_factory=list)


# The timestamp and its prescale count, from the first cycle after the internal reset is released. A
# TS_PRESCALE write accepted in cycle w is compared with the count from cycle w + 1, and a cycle whose
# count has reached the period ends with a tick.
class Timestamp:
    def __init__(self, start, prescale=0):
        self.start = start
        self.prescale = prescale
        self.writes = []

    def write(self, cycle, value, strb=0xF):
        old = self.value_at(cycle + 1) if self.writes or self.prescale else 0
        mask = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
        value = (old & ~mask | value & mask) & 0xFFFFFFFF
        self.writes.append((cycle + 1, value))
        self.writes.sort()

    def value_at(self, cycle):
        value = self.prescale
        for begin, written in self.writes:
            if begin > cycle:
                break
            value = written
        return value

    def state(self, cycle):
        """(timestamp, prescale count) in the cycle."""
        if cycle <= self.start:
            return 0, 0
        stamp, count, here = 0, 0, self.start
        edges = [(begin, value) for begin, value in self.writes if self.start < begin < cycle]
        periods = [(self.start, self.value_at(self.start))] + edges
        for index, (begin, period) in enumerate(periods):
            here = max(here, begin)
            end = periods[index + 1][0] if index + 1 < len(periods) else cycle
            first = here + max(0, period - count)
            if first >= end:
                count += end - here
            else:
                ticks = 1 + (end - 1 - first) // (period + 1)
                stamp += ticks
                count = end - (first + (ticks - 1) * (period + 1) + 1)
            here = end
        return stamp & 0xFFFFFFFF, count

    def at(self, cycle):
        return self.state(cycle)[0]


def flush_positions(tokens):
    """Token index of every FLUSH token, by flow."""
    out = defaultdict(list)
    for index, token in enumerate(tokens):
        if token.op == Opcode.FLUSH:
            out[token.flow].append(index)
    return out


# Every hit result counts one packet and its frame length in its own lane. A key with stamp s is ahead of
# the FLUSH token at index i when s <= i, so the hits of a flow fall into uses separated by its flushes.
# An export record belongs to the use in which it reached host memory, judged against the flush
# completions of the flow.
class StatsModel:
    def __init__(self, lanes=2):
        self.lanes = lanes
        self.flows = defaultdict(FlowLedger)

    def reset(self):
        self.flows.clear()

    def hit(self, lane, flow, length, stamp, accepted):
        self.flows[flow].hits.append(Hit(lane, flow, length, stamp, accepted))

    def record(self, record, cycle, lost=False):
        self.flows[record.flow].records.append(
            Arrival(cycle, record.packets, record.bytes, record.error, record.last_hit, lost=lost))

    def flush_done(self, flow, cycle, packets, length, status=0, lost=False):
        self.flows[flow].flushes.append(Arrival(cycle, packets, length, flush=True, status=status, lost=lost))

    def lost_counts(self, flow=None):
        """Packets and bytes of records and flush completions whose writes failed."""
        flows = [flow] if flow is not None else list(self.flows)
        out = Counts()
        for f in flows:
            for item in self.flows[f].records + self.flows[f].flushes:
                if item.lost:
                    out.add(item.packets, item.bytes)
        return out

    def hit_count(self, flow=None, lane=None):
        flows = [flow] if flow is not None else list(self.flows)
        return sum(1 for f in flows for h in self.flows[f].hits if lane is None or h.lane == lane)

    def hit_flows(self):
        return sorted(flow for flow, ledger in self.flows.items() if ledger.hits)

    def totals(self, flow):
        ledger = self.flows[flow]
        hits = Counts()
        for item in ledger.hits:
            hits.add(1, item.length)
        out = Counts()
        for item in ledger.records + ledger.flushes:
            out.add(item.packets, item.bytes)
        return hits, out

    def uses(self, flow, positions, late=()):
        """Hits, records and flush of each use of the flow, as (hits, exported, flush) Counts. A record
        belongs to the use in which it arrived, or to the next one when its index is in `late`."""
        ledger = self.flows[flow]
        marks = positions.get(flow, [])
        count = len(marks) + 1
        hits = [Counts() for _ in range(count)]
        for item in ledger.hits:
            hits[sum(1 for mark in marks if mark < item.stamp)].add(1, item.length)
        done = [item.cycle for item in ledger.flushes]
        exported = [Counts() for _ in range(count)]
        for index, item in enumerate(ledger.records):
            use = sum(1 for cycle in done if cycle < item.cycle) + (index in late)
            exported[min(use, count - 1)].add(item.packets, item.bytes)
        flushes = [Counts() for _ in range(count)]
        for index, item in enumerate(ledger.flushes):
            flushes[min(index, count - 1)].add(item.packets, item.bytes)
        return list(zip(hits, exported, flushes))

    def _use_problems(self, flow, positions, drained, late):
        out = []
        marks = positions.get(flow, [])
        for use, (used, exported, flushed) in enumerate(self.uses(flow, positions, late)):
            closed = use < len(marks) or drained
            carried = (exported.packets + flushed.packets, exported.bytes + flushed.bytes)
            if closed and carried != used.pair():
                out.append(f"flow {flow} use {use}: {used.pair()} hit, records {exported.pair()} and "
                           f"flush {flushed.pair()}")
        return out

    def problems(self, positions, drained=True, slack=0):
        """Mismatches against the counter invariant; with `drained` every count must be out. A record
        that reached host memory up to `slack` cycles before a flush completion of its flow may belong to
        the next use, because the completion can be written some cycles after the flush is done."""
        out = []
        for flow in sorted(self.flows):
            ledger = self.flows[flow]
            marks = positions.get(flow, [])
            if len(ledger.flushes) != len(marks):
                out.append(f"flow {flow}: {len(ledger.flushes)} flush completions for {len(marks)} FLUSH tokens")
                continue
            hits, out_total = self.totals(flow)
            if drained and hits.pair() != out_total.pair():
                out.append(f"flow {flow}: {hits.pair()} packets and bytes hit, records and flushes carry "
                           f"{out_total.pair()}")
            elif not drained and (out_total.packets > hits.packets or out_total.bytes > hits.bytes):
                out.append(f"flow {flow}: records and flushes carry {out_total.pair()}, more than the "
                           f"{hits.pair()} hit")
            done = [item.cycle for item in ledger.flushes]
            doubtful = [index for index, item in enumerate(ledger.records)
                        if any(cycle - slack <= item.cycle < cycle for cycle in done)][:6]
            strict = self._use_problems(flow, positions, drained, set())
            if strict and not any(
                    not self._use_problems(flow, positions, drained,
                                           {index for bit, index in enumerate(doubtful) if choice >> bit & 1})
                    for choice in range(1, 1 << len(doubtful))):
                out.extend(strict)
            for item in ledger.records:
                if item.packets == 0 and not item.error:
                    out.append(f"flow {flow}: record in cycle {item.cycle} with no packets and no error")
                if item.packets == 0 and item.last_hit:
                    out.append(f"flow {flow}: record in cycle {item.cycle} with a last hit time but no packets")
        return out

    def check_times(self, stamp_of, reach, slack):
        """Last-hit times against the cycles of the hits: each must lie between the first hit accepted
        up to `reach` cycles before the flow's previous record and the record's own arrival, with `slack`
        timestamp ticks either side."""
        out = []
        for flow, ledger in sorted(self.flows.items()):
            previous = -1
            for item in ledger.records:
                if not item.packets:
                    continue
                counted = [h.accepted for h in ledger.hits if previous - reach <= h.accepted < item.cycle]
                low = stamp_of(min(counted)) - slack if counted else 0
                high = stamp_of(item.cycle) + slack
                if not low <= item.last_hit <= high:
                    out.append(f"flow {flow}: record in cycle {item.cycle} has last hit {item.last_hit}, "
                               f"expected {low} to {high}")
                previous = item.cycle
        return out
