import random
from collections import OrderedDict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.model.elog import LOG_ENTRIES, Location
from dv.unit.common import CheckError, read, reset, start_clock

COUNT_MAX = 0xFFFF
# the log takes an event two cycles after the edge that samples it, and a pop one cycle after
EVENT_DELAY = 2
POP_DELAY = 1
# a new entry shows in the register view from the third cycle after its event's arrival
SHOWN_DELAY = 3
# the scrubber registers a correction on its way to the log, one cycle after the scrub write leaves the
# lane and two cycles after an overflow entry's in-place correction lands
SCRUB_EXIT_TO_LOG = 1
OVERFLOW_LANDING_TO_LOG = 2
# ECC_CORRECTED counts a tree row from slot t + LAT - 1, three cycles after the scrub write leaves the lane
# in t + LAT - 4, and an overflow entry from slot t + 7, four cycles after it lands behind slot t in t + 3
SCRUB_EXIT_TO_COUNT = 3
OVERFLOW_LANDING_TO_COUNT = 4


class LogModel:
    """The error log in event order: a pop sampled at an edge goes ahead of the events of that edge."""

    def __init__(self):
        self.entries = OrderedDict()
        self.dropped = 0
        self.uncorrected = 0
        self.corrected = 0

    def pop(self):
        if self.entries:
            self.entries.popitem(last=False)

    def events(self, edge, locations):
        weights = OrderedDict()
        for location in locations:
            weights[location] = weights.get(location, 0) + 1
        changed = False
        for location, weight in weights.items():
            if location in self.entries:
                count, time = self.entries[location]
                self.entries[location] = (min(count + weight, COUNT_MAX), time)
            elif len(self.entries) < LOG_ENTRIES:
                self.entries[location] = (weight - 1, edge + 1)
                changed = True
            else:
                self.dropped = min(self.dropped + weight, COUNT_MAX)
                changed = True
        self.uncorrected += sum(location.uncorrectable for location in locations)
        return changed

    def view(self):
        if not self.entries:
            return {"entries": 0, "dropped": self.dropped, "head_loc": 0, "head_count": 0, "head_time": 0}
        location, (count, time) = next(iter(self.entries.items()))
        return {"entries": len(self.entries), "dropped": self.dropped, "head_loc": location.pack(),
                "head_count": count, "head_time": time}


class LogBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = LogModel()
        self.edge = 0
        self.schedule = {}
        self.views = {}
        self.counters = {}
        self.irq = {}
        self.sizes = {}
        self.pops = set()
        self.checked = 0

    async def start(self):
        self.idle()
        await start_clock(self.dut)
        await reset(self.dut)

    def idle(self):
        self.dut.event_valid.value = 0
        self.dut.event_loc.value = 0
        self.dut.corrected.value = 0
        self.dut.pop.value = 0
        self.dut.timestamp.value = self.edge

    def size_before(self, edge):
        return self.sizes.get(edge, 0)

    def drive(self, events, corrected=0, pop=False):
        """Drive one cycle; `events` maps a port to a Location."""
        sample = self.edge + 1
        valid = 0
        word = 0
        for port, location in events.items():
            valid |= 1 << port
            word |= location.pack() << (32 * port)
        self.dut.event_valid.value = valid
        self.dut.event_loc.value = word
        self.dut.corrected.value = corrected
        # the pop input is the write accepted one cycle earlier, and that write removes an entry only
        # if a read in its cycle counted one that no earlier pop takes
        self.dut.pop.value = int(pop)
        accepted = sample - POP_DELAY
        pending = sum(1 for edge in range(accepted - POP_DELAY - 1, sample) if edge in self.pops)
        pop = pop and self.size_before(accepted - SHOWN_DELAY) - pending > 0
        self.dut.timestamp.value = self.edge
        if pop:
            self.model.pop()
            self.pops.add(sample)
        # what the block shows one edge later: the pops up to this one and the events up to the one before
        self.views[sample + POP_DELAY] = self.model.view()
        ordered = [events[port] for port in sorted(events)]
        changed = self.model.events(sample, ordered)
        self.model.corrected += bin(corrected).count("1")
        self.sizes[sample] = len(self.model.entries)
        # an uncorrectable event is counted in its arrival cycle, a correction one cycle later
        self.counters.setdefault(sample, [None, None])[1] = self.model.uncorrected
        self.counters.setdefault(sample + 1, [None, None])[0] = self.model.corrected
        self.irq[sample + EVENT_DELAY] = changed
        return pop

    def check(self):
        want = self.views.pop(self.edge, None)
        if want is not None:
            got = {name: read(getattr(self.dut, name)) for name in want}
            wrong = {name: (got[name], value) for name, value in want.items() if got[name] != value}
            if wrong:
                detail = ", ".join(f"{name} {g:#x} (expected {w:#x})" for name, (g, w) in wrong.items())
                raise CheckError(f"edge {self.edge}: {detail}")
            self.checked += 1
        counts = self.counters.pop(self.edge, None)
        if counts is not None:
            got = (read(self.dut.ecc_corrected), read(self.dut.ecc_uncorrected))
            if any(want is not None and value != want for value, want in zip(got, counts)):
                raise CheckError(f"edge {self.edge}: ECC counters {got}, expected {counts}")
        irq = self.irq.pop(self.edge, None)
        if irq is not None and read(self.dut.irq_event) != int(irq):
            raise CheckError(f"edge {self.edge}: irq_event {read(self.dut.irq_event)}, expected {int(irq)}")

    async def step(self, events=None, corrected=0, pop=False):
        await FallingEdge(self.dut.clk)
        popped = self.drive(events or {}, corrected, pop)
        await RisingEdge(self.dut.clk)
        self.edge += 1
        await ReadOnly()
        self.check()
        return popped

    async def drain(self):
        for _ in range(EVENT_DELAY + 3):
            await self.step()


def port_of(location):
    """Each port carries one source of one lane, as the block wires them, and read-back last."""
    return 6 if location.source == 2 else (0, 2, None, 4)[location.source] + location.lane


def pick(rng, pool, rate):
    events = {}
    for location in rng.sample(pool, len(pool)):
        if rng.random() < rate:
            events.setdefault(port_of(location), location)
    return events


def location_pool(rng, count):
    pool = set()
    while len(pool) < count:
        pool.add(Location(rng.randrange(4), rng.randrange(2), rng.randrange(2), rng.randrange(9),
                          rng.choice((0, 1, 4, 11, 12, 13, 15)), rng.randrange(8), rng.randrange(1 << 11)))
    return sorted(pool, key=Location.pack)


@cocotb.test()
async def repeats_merge_and_order_holds(dut):
    """Events of a few locations on their ports merge into one entry each, oldest first, with exact counts."""
    bench = LogBench(dut)
    await bench.start()
    rng = random.Random(21)
    pool = location_pool(rng, 10)
    for _ in range(600):
        await bench.step(pick(rng, pool, 0.3), corrected=rng.randrange(4))
    await bench.drain()
    if read(dut.entries) != 10 or read(dut.dropped) != 0:
        raise CheckError(f"{read(dut.entries)} entries and {read(dut.dropped)} drops for 10 locations")


@cocotb.test()
async def full_log_drops_and_counts(dut):
    """Past 16 locations every new event is dropped and counted, repeats of held ones still merge."""
    bench = LogBench(dut)
    await bench.start()
    rng = random.Random(22)
    pool = location_pool(rng, 40)
    for _ in range(400):
        await bench.step(pick(rng, pool, 0.2))
    await bench.drain()
    if read(dut.dropped) == 0:
        raise CheckError("no event was dropped with 40 locations")


@cocotb.test()
async def pops_against_traffic(dut):
    """Pops at any distance from events of the head's location, including back to back pops."""
    bench = LogBench(dut)
    await bench.start()
    rng = random.Random(23)
    pool = location_pool(rng, 24)
    pops = 0
    for cycle in range(3000):
        hot = list(bench.model.entries)[:2]
        events = {}
        for location in hot:
            if rng.random() < 0.5:
                events[port_of(location)] = location
        for port, location in pick(rng, pool, 0.1).items():
            events.setdefault(port, location)
        burst = cycle % 200 > 190
        popped = await bench.step(events, pop=burst or rng.random() < 0.15)
        pops += int(popped)
    await bench.drain()
    dut._log.info("%d pops, %d views checked, %d dropped", pops, bench.checked, bench.model.dropped)
    if pops < 300:
        raise CheckError(f"only {pops} pops")


@cocotb.test()
async def pops_near_empty(dut):
    """Sparse events and frequent pops keep the log at zero to two entries, so pops meet entries that the
    register view does not count yet."""
    bench = LogBench(dut)
    await bench.start()
    rng = random.Random(27)
    pool = location_pool(rng, 8)
    pops = 0
    for _ in range(3000):
        popped = await bench.step(pick(rng, pool, 0.02), pop=rng.random() < 0.3)
        pops += int(popped)
    await bench.drain()
    dut._log.info("%d pops, %d views checked", pops, bench.checked)
    if pops < 200:
        raise CheckError(f"only {pops} pops")


@cocotb.test()
async def hot_location_after_full(dut):
    """A location repeated every cycle while the log is full gets an entry once a pop frees one."""
    bench = LogBench(dut)
    await bench.start()
    rng = random.Random(24)
    pool = location_pool(rng, 17)
    for location in pool[:16]:
        await bench.step({port_of(location): location})
    hot = pool[16]
    for _ in range(20):
        await bench.step({port_of(hot): hot})
    await bench.step({port_of(hot): hot}, pop=True)
    for _ in range(20):
        await bench.step({port_of(hot): hot})
    await bench.drain()
    if hot not in bench.model.entries:
        raise CheckError("the model did not take the hot location")


@cocotb.test()
async def reset_clears_everything(dut):
    """A reset in traffic empties the log and clears every count."""
    bench = LogBench(dut)
    await bench.start()
    rng = random.Random(25)
    pool = location_pool(rng, 30)
    for _ in range(100):
        await bench.step(pick(rng, pool, 0.3), corrected=3)
    await FallingEdge(dut.clk)
    bench.idle()
    await reset(dut)
    bench.model = LogModel()
    bench.views.clear()
    bench.counters.clear()
    bench.irq.clear()
    bench.sizes.clear()
    for _ in range(3):
        await bench.step()
    for name in ("entries", "dropped", "head_loc", "head_count", "head_time", "ecc_corrected", "ecc_uncorrected"):
        if read(getattr(dut, name)) != 0:
            raise CheckError(f"{name} is {read(getattr(dut, name))} after reset")
    for _ in range(100):
        await bench.step(pick(rng, pool, 0.2), corrected=1)
    await bench.drain()


@cocotb.test()
async def counts_saturate(dut):
    """A held location repeated in every cycle of a full log, beside new locations that are all dropped,
    until the entry's count and the dropped count both stay at their largest value."""
    bench = LogBench(dut)
    await bench.start()
    rng = random.Random(26)
    pool = location_pool(rng, LOG_ENTRIES + 400)
    held, fresh = pool[:LOG_ENTRIES], pool[LOG_ENTRIES:]
    for location in held:
        await bench.step({port_of(location): location})
    hot = held[0]
    for _ in range(COUNT_MAX + 16):
        events = {port_of(hot): hot}
        for location in rng.sample(fresh, 8):
            events.setdefault(port_of(location), location)
        await bench.step(events)
    await bench.drain()
    if bench.model.dropped != COUNT_MAX or bench.model.entries[hot][0] != COUNT_MAX:
        raise CheckError(f"the model holds {bench.model.entries[hot][0]} repeats and {bench.model.dropped} drops")
    if read(dut.head_count) != COUNT_MAX or read(dut.dropped) != COUNT_MAX:
        raise CheckError(f"head count {read(dut.head_count):#x} and dropped {read(dut.dropped):#x} after saturation")


async def pop_after_arrival(dut, gap, repeat=False):
    """One event at an empty log, a pop accepted `gap` cycles after its arrival, and optionally a repeat of
    the event after the pop. Returns the entry count seen in each cycle and the view at the end."""
    await start_clock(dut)
    dut.event_valid.value = 0
    dut.event_loc.value = 0
    dut.corrected.value = 0
    dut.pop.value = 0
    dut.timestamp.value = 0
    await reset(dut)
    location = Location(0, 0, 0, 3, 4, 0, 78)
    arrival = 2
    shown = []
    for step in range(16):
        await FallingEdge(dut.clk)
        shown.append(read(dut.entries))
        valid = step == arrival or (repeat and step == arrival + gap + 4)
        dut.event_valid.value = int(valid)
        dut.event_loc.value = location.pack() if valid else 0
        # the pop reaches the log in the cycle after its write is accepted
        dut.pop.value = int(step == arrival + gap + POP_DELAY)
    await ReadOnly()
    view = {name: read(getattr(dut, name)) for name in ("entries", "head_loc", "head_count")}
    return location, shown[arrival:], view


async def check_pop_ignored(dut, gap):
    location, shown, view = await pop_after_arrival(dut, gap)
    if shown[gap] != 0:
        raise CheckError(f"ELOG_STATUS counts {shown[gap]} entries {gap} cycles after the only event arrived")
    if view != {"entries": 1, "head_loc": location.pack(), "head_count": 0}:
        raise CheckError(f"{view} after a pop accepted {gap} cycles after the only event arrived, which the "
                         "register view did not yet count")


@cocotb.test()
async def pop_in_arrival_cycle(dut):
    """A pop accepted in the arrival cycle of an event at an empty log is ignored and the entry stays."""
    await check_pop_ignored(dut, 0)


@cocotb.test()
async def pop_one_cycle_after_arrival(dut):
    """A pop accepted in the cycle after an event arrived at an empty log is ignored and the entry stays."""
    await check_pop_ignored(dut, 1)


@cocotb.test()
async def pop_of_entry_not_yet_shown(dut):
    """A pop accepted in the last cycle before the register view counts an event's entry is ignored, and a
    repeat that arrives after the pop extends the entry."""
    location, shown, view = await pop_after_arrival(dut, SHOWN_DELAY - 1, repeat=True)
    if shown[SHOWN_DELAY - 1] != 0:
        raise CheckError(f"ELOG_STATUS counts {shown[SHOWN_DELAY - 1]} entries in the cycle of the pop")
    if view != {"entries": 1, "head_loc": location.pack(), "head_count": 1}:
        raise CheckError(f"{view} after an ignored pop and one repeat")


@cocotb.test()
async def pop_in_first_cycle_shown(dut):
    """A pop accepted in the first cycle in which the register view counts an event's entry removes it."""
    location, shown, view = await pop_after_arrival(dut, SHOWN_DELAY)
    if shown[SHOWN_DELAY - 1:SHOWN_DELAY + 1] != [0, 1]:
        raise CheckError(f"ELOG_STATUS counts {shown[:SHOWN_DELAY + 1]} entries from the arrival cycle on, "
                         f"expected the entry from cycle {SHOWN_DELAY}")
    if view != {"entries": 0, "head_loc": 0, "head_count": 0}:
        raise CheckError(f"{view} after a pop of the only entry, which the register view counted")


@cocotb.test()
async def corrections_counted_in_the_register_cycle(dut):
    """Scrub writes and overflow corrections of either lane, alone, together and back to back, show in
    ECC_CORRECTED exactly from the cycle that the register rule gives, beside uncorrectable events that
    ECC_UNCORRECTED counts in their arrival cycle."""
    await start_clock(dut)
    dut.event_valid.value = 0
    dut.event_loc.value = 0
    dut.corrected.value = 0
    dut.pop.value = 0
    dut.timestamp.value = 0
    await reset(dut)

    scrub_exits = {0: (10, 11, 13, 40, 41), 1: (10, 12, 13, 40, 50)}
    overflow_landings = {0: (20, 30, 52), 1: (21, 30, 38)}
    uncorrectable_arrivals = (11, 12, 22, 32, 43)

    inputs = {}
    counted_from = []
    for lane in (0, 1):
        for exit_cycle in scrub_exits[lane]:
            inputs.setdefault(exit_cycle + SCRUB_EXIT_TO_LOG, 0)
            inputs[exit_cycle + SCRUB_EXIT_TO_LOG] |= 1 << lane
            counted_from.append(exit_cycle + SCRUB_EXIT_TO_COUNT)
        for landing in overflow_landings[lane]:
            arrival = landing + OVERFLOW_LANDING_TO_LOG
            if inputs.get(arrival, 0) & (1 << lane):
                raise CheckError(f"two corrections of lane {lane} reach the log in cycle {arrival}")
            inputs[arrival] = inputs.get(arrival, 0) | 1 << lane
            counted_from.append(landing + OVERFLOW_LANDING_TO_COUNT)
    location = Location(1, 1, 0, 2, 5, 0, 9)

    # cycle n runs from rising edge n to rising edge n + 1, and what is driven in it arrives in it
    for cycle in range(64):
        if cycle:
            await FallingEdge(dut.clk)
        uncorrectable = cycle in uncorrectable_arrivals
        dut.corrected.value = inputs.get(cycle, 0)
        dut.event_valid.value = int(uncorrectable) << port_of(location)
        dut.event_loc.value = location.pack() << (32 * port_of(location)) if uncorrectable else 0
        await RisingEdge(dut.clk)
        await ReadOnly()
        shown = cycle + 1
        want = (sum(1 for first in counted_from if first <= shown),
                sum(1 for arrival in uncorrectable_arrivals if arrival < shown))
        got = (read(dut.ecc_corrected), read(dut.ecc_uncorrected))
        if got != want:
            raise CheckError(f"cycle {shown}: ECC_CORRECTED and ECC_UNCORRECTED read {got}, expected {want}")
    if read(dut.ecc_corrected) != len(counted_from):
        raise CheckError(f"{read(dut.ecc_corrected)} corrections counted of {len(counted_from)}")
