import random
from bisect import bisect_left
from collections import deque
from dataclasses import dataclass, field

from dv.model.formats import Key, pack_key, pack_tuser

from .bench import Agent, Port

TAG_MASK = 0xFFFF


@dataclass
class KeyRecord:
    lane: int
    tag: int
    key: Key
    word: int
    length: int
    born: int
    accepted: int = -1
    profile: int = 0

    @property
    def tuser(self):
        return pack_tuser(self.length, self.tag, self.profile)


@dataclass
class KeyStats:
    generated: int = 0
    accepted: int = 0
    peak: int = 0
    dropped: list = field(default_factory=list)

    @property
    def drop_count(self):
        return len(self.dropped)


# A key is born with probability `rate` per cycle, in bursts when burst_on and burst_off (mean lengths in
# cycles) are set, and waits in a buffer of `depth` keys. With `burst_fixed` every burst and every gap
# lasts exactly burst_on and burst_off cycles. A key born into a full buffer is dropped and recorded.
# With `saturate` a key is offered in every cycle and none is dropped.
class KeySource(Agent):
    def __init__(self, bench, lane, make_key, seed, depth=64, rate=0.0,
                 burst_on=None, burst_off=None, saturate=False, on_accept=None):
        super().__init__(bench)
        dut = bench.dut
        self.lane = lane
        self.tvalid = Port(getattr(dut, f"s{lane}_key_tvalid"))
        self.tready = Port(getattr(dut, f"s{lane}_key_tready"))
        self.tdata = Port(getattr(dut, f"s{lane}_key_tdata"))
        self.tuser = Port(getattr(dut, f"s{lane}_key_tuser"))
        self.make_key = make_key
        self.rng = random.Random(seed)
        self.depth = depth
        self.rate = rate
        self.burst_on = burst_on
        self.burst_off = burst_off
        self.burst_fixed = False
        self.burst_cycle = 0
        self.saturate = saturate
        self.on_accept = on_accept
        self.buffer = deque()
        self.stats = KeyStats()
        self.next_tag = 0
        self.bursting = True
        self.offered = False
        self.accept_cycles = []
        self.tvalid.set(0)
        self.tdata.set(0)
        self.tuser.set(0)

    # tuser carries the key's own profile unless another is given
    def push(self, key, length=64, profile=None):
        if profile is None:
            profile = getattr(key, "profile", 0)
        elif isinstance(key, Key):
            key = key._replace(profile=profile)
        record = KeyRecord(self.lane, self.next_tag, key, pack_key(key), length, self.cycle, profile=profile)
        self.next_tag = (self.next_tag + 1) & TAG_MASK
        self.buffer.append(record)
        self.stats.generated += 1
        return record

    def stop(self):
        self.rate = 0.0
        self.saturate = False

    @property
    def idle(self):
        return not self.buffer

    def _born(self):
        if self.saturate:
            return not self.buffer
        if self.rate <= 0.0:
            return False
        if self.burst_on is not None and self.burst_fixed:
            self.bursting = self.burst_cycle < self.burst_on
            self.burst_cycle = (self.burst_cycle + 1) % (self.burst_on + self.burst_off)
            if not self.bursting:
                return False
        elif self.burst_on is not None:
            if self.bursting and self.rng.random() < 1.0 / self.burst_on:
                self.bursting = False
            elif not self.bursting and self.rng.random() < 1.0 / self.burst_off:
                self.bursting = True
            if not self.bursting:
                return False
        return self.rng.random() < self.rate

    def drive(self):
        if self._born():
            key, length = self.make_key(self.rng)
            if len(self.buffer) >= self.depth:
                self.stats.generated += 1
                self.stats.dropped.append((self.cycle, key))
            else:
                self.push(key, length)
                self.stats.peak = max(self.stats.peak, len(self.buffer))
        if self.buffer:
            head = self.buffer[0]
            self.tdata.set(head.word)
            self.tuser.set(head.tuser)
            self.tvalid.set(1)
            self.offered = True
        else:
            self.tvalid.set(0)
            self.offered = False

    def sample(self):
        ready = self.tready.get()
        if self.bench.held_in_reset and ready:
            self.fail(f"lane {self.lane} tready high in reset")
        if self.offered and ready:
            record = self.buffer.popleft()
            record.accepted = self.cycle
            self.stats.accepted += 1
            self.accept_cycles.append(self.cycle)
            if self.on_accept is not None:
                self.on_accept(record)

    def accepted_between(self, start, end):
        return bisect_left(self.accept_cycles, end) - bisect_left(self.accept_cycles, start)


class ReadyPattern:
    def __init__(self, seed=0, probability=1.0):
        self.rng = random.Random(seed)
        self.probability = probability
        self.stalls = []

    def stall(self, start, length):
        self.stalls.append((start, start + length))
        self.stalls.sort()

    def __call__(self, cycle):
        while self.stalls and self.stalls[0][1] <= cycle:
            self.stalls.pop(0)
        if self.stalls and self.stalls[0][0] <= cycle:
            return 0
        if self.probability >= 1.0:
            return 1
        return int(self.rng.random() < self.probability)


# A result's first cycle is the first in which it was presented with tvalid high. Cycles with tready low
# are kept, so that the scoreboard can tell which keys saw the output ready through their whole flight.
class ResultMonitor(Agent):
    def __init__(self, bench, lane, on_result=None, pattern=None):
        super().__init__(bench)
        dut = bench.dut
        self.lane = lane
        self.tvalid = Port(getattr(dut, f"m{lane}_res_tvalid"))
        self.tready = Port(getattr(dut, f"m{lane}_res_tready"))
        self.tdata = Port(getattr(dut, f"m{lane}_res_tdata"))
        self.on_result = on_result
        self.pattern = pattern or ReadyPattern()
        self.ready = 0
        self.stall_cycles = []
        self.head_first = None
        self.head_data = None
        self.count = 0
        self.tready.set(0)

    def drive(self):
        self.ready = self.pattern(self.cycle)
        self.tready.set(self.ready)

    def sample(self):
        if not self.ready:
            self.stall_cycles.append(self.cycle)
        valid = self.tvalid.get()
        if self.bench.held_in_reset:
            if valid:
                self.fail(f"lane {self.lane} result tvalid high in reset")
            self.head_first = None
            return
        if not valid:
            if self.head_first is not None:
                self.fail(f"lane {self.lane} result tvalid dropped before the handshake")
            return
        data = self.tdata.get()
        if self.head_first is None:
            self.head_first = self.cycle
            self.head_data = data
        elif data != self.head_data:
            self.fail(f"lane {self.lane} result tdata changed while stalled "
                      f"({self.head_data:#x} to {data:#x})")
        if self.ready:
            self.count += 1
            if self.on_result is not None:
                self.on_result(data, self.head_first, self.cycle)
            self.head_first = None

    def stalled_between(self, start, end):
        index = bisect_left(self.stall_cycles, start)
        return index < len(self.stall_cycles) and self.stall_cycles[index] < end
