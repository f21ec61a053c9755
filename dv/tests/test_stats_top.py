import math
import random
from collections import deque

import pyuvm
from cocotb_coverage.coverage import CoverPoint

from dv.gen.keys import key_in_rule
from dv.model import Key, Lengths, Opcode, Rule, fence, flush, slot_write
from dv.model.config import FULL
from dv.model.regs import IRQ_COMPLETION, IRQ_ENABLE, IRQ_STATUS
from dv.model.stats import EXP_TAIL, IRQ_EXPORT, SWEEP_PERIOD, TS_PRESCALE, flush_positions
from dv.tb.axil import RegAccess
from dv.tb.bench import Agent, Port
from dv.tb.cover_probes import find_units
from dv.tb.export_ring import AXI_ID_EXPORT
from dv.model.elog import ECC_UNCORRECTED, LEVEL_COUNTER, SOURCE_STATS, Location
from dv.model.secded import Secded
from dv.tb.ext_env import ExtTest, FlowKeys, PortTree, counter_banks, sample_sweep

CLOCK_HZ = 575e6
SWEEP_SHARE = 8
SWEEP_MAINT = 2
COUNTER_CODE = Secded(129)
FLOWS = [1, 2, 3, 6, 7, 9, 12, 14]
FLOW_W = 16
LEN_W = 14
HOLE_OFFSETS = [13, 29, 21]
SPREAD = [40 + 13 * index for index in range(8)]
RESTART_FLOWS = list(range(64))
RESTART_AT = 24
ZERO_HOLDS = (300, 4)


# the sweep's pace under saturated hits: each bank waits for a maintenance opportunity of its parity
# that comes after its previous gap has reached the counters, the statistics delay (LAT - 3) plus two
def sweep_cycles_per_flow(latency):
    period = 2 * SWEEP_SHARE * SWEEP_MAINT
    return period * math.ceil((latency - 3 + 2) / period)


def push_keys(env, lane, rules, count, rng):
    keys = FlowKeys(rules)
    for _ in range(count):
        env.sources[lane].push(*keys(rng))


def record_count(env, flow, since=0):
    return sum(1 for cycle, record in env.export.records if record.flow == flow and cycle >= since)


# keeps `depth` table writes to the spare tree outstanding, row indices 10 and up
class SpareWrites:
    def __init__(self, env, depth=40):
        self.env = env
        self.depth = depth
        self.index = 0

    def top_up(self):
        room = self.depth - self.env.ring.outstanding
        commands = []
        for _ in range(max(0, room)):
            i = self.index
            commands.append(slot_write(self.env.cfg.spare, 10 + (i // 8) % 16, i % 8,
                                       Rule(i % 64 + 100, Key(), Lengths())))
            self.index += 1
        if commands:
            self.env.submit(commands)


@pyuvm.test()
class CounterInvariantTest(ExtTest):
    """Hits on one flow in every cycle of both lanes while the sweep runs and flushes are issued: every hit
    is in exactly one export record or flush completion."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(sweep=1, maint=2)
        tree = PortTree(0, base_row=4)
        flow = 40
        await env.install(tree, FLOWS + [flow])
        await env.after_marker(tree.rule(1), 20_000)
        env.keys([tree.rule(flow)], rate=1.0)
        for _ in range(3):
            await bench.wait(1000)
            await env.run_commands([flush(flow)], limit=10_000)
        await bench.wait(1000)
        await env.final_drain(slack=64)
        hits = env.stats.hit_count(flow)
        records = record_count(env, flow)
        self.logger.info("measured: %d hits on flow %d, %d export records, %d flush completions",
                         hits, flow, records, len(env.flush_log))
        bench.check(hits > 6000, f"only {hits} hits on flow {flow}")
        bench.check(records > 0, "the sweep exported nothing under saturated hits")
        await env.check_final_stamp()


@pyuvm.test()
class SweepHitTest(ExtTest):
    """Both lanes hit one flow in every cycle while the sweep reads and clears it. The sweep passes are
    timed from the records of a marker flow, and the flow is hit from just before the pass reaches it."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        period = 3500
        await env.setup(sweep=period, maint=2)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        marker, flow = 1, 3
        env.keys([tree.rule(marker)], rate=0.02, lanes=(0,))
        await bench.wait_until(lambda: record_count(env, marker) >= 2, 3 * period, "two passes of the sweep")
        starts = [cycle for cycle, record in env.export.records if record.flow == marker]
        interval = starts[-1] - starts[-2]
        self.logger.info("measured: sweep passes %d cycles apart with SWEEP_PERIOD %d", interval, period)
        await bench.wait_until(lambda: bench.cycle >= starts[-1] + interval - 300, interval, "the next pass")

        start = bench.cycle
        before = record_count(env, flow)
        env.keys([tree.rule(flow)], rate=1.0)
        await bench.wait_until(lambda: record_count(env, flow) > before, 8000, f"a record of flow {flow}")
        arrival = next(cycle for cycle, record in env.export.records[::-1] if record.flow == flow)
        end = max(start + 1, arrival - env.latency)
        both = all(source.accepted_between(start, end) * 8 >= 7 * (end - start) for source in env.sources)
        sample_sweep(both)
        self.logger.info("record of flow %d after %d cycles of hits, both lanes saturated: %s",
                         flow, arrival - start, both)
        bench.check(both, f"the record of flow {flow} came {arrival - start} cycles after its hits began, "
                          "not while both lanes hit it in every cycle")
        await bench.wait(500)
        await env.final_drain(slack=64)
        await env.check_final_stamp()


@CoverPoint("ext.sweep.read_in_hit_cycle", xf=lambda lane, bank: f"lane {lane} bank {bank}",
            bins=[f"lane {lane} bank {bank}" for lane in (0, 1) for bank in (0, 1)])
def sample_sweep_read(lane, bank):
    pass


# Watches the ports of both lanes' statistics units for the sweep's read-and-clear of `flow`. An operation
# on stats_op_i belongs to the bank of its slot's phase at admission, which is phase_i one statistics
# delay (LAT - 3) later. A read counts when the other lane's same bank takes a hit of the flow in its
# cycle and an earlier hit of the flow in its own bank, two or four cycles before, has not yet been written.
class SweepReadProbe(Agent):
    PORTS = ("phase_i", "stats_op_i", "sweep_req_valid", "sweep_req_ready", "sweep_req")

    def __init__(self, env, flow):
        super().__init__(env.bench)
        units = find_units(env.dut)["stats"]
        env.bench.check(sorted(units) == [0, 1], f"statistics units found for lanes {sorted(units)}")
        self.flow = flow
        self.flip = (env.latency - 3) & 1
        self.ports = [{name: Port(getattr(units[lane], name)) for name in self.PORTS} for lane in (0, 1)]
        self.read_bit = len(units[0].stats_op_i) - 1
        self.recent = [deque(maxlen=5), deque(maxlen=5)]
        self.env = env
        self.reads = []
        self.found = set()
        self.active = False
        self.asked = None
        self.offset = 0

    def _hit_bank(self, lane):
        ports = self.ports[lane]
        bank = ports["phase_i"].get() ^ self.flip
        op = ports["stats_op_i"].get()
        valid = op >> (FLOW_W + LEN_W + 1) & 1
        flush_bit = op >> (FLOW_W + LEN_W) & 1
        flow = op >> LEN_W & ((1 << FLOW_W) - 1)
        hit = valid and not flush_bit and not op >> self.read_bit & 1 and flow == self.flow
        return bank, hit

    def sample(self):
        if not self.active or self.bench.held_in_reset:
            return
        for lane in (0, 1):
            self.recent[lane].appendleft(self._hit_bank(lane))
        for lane in (0, 1):
            ports = self.ports[lane]
            if not (ports["sweep_req_valid"].get() and ports["sweep_req_ready"].get()):
                continue
            request = ports["sweep_req"].get()
            if request & ((1 << FLOW_W) - 1) != self.flow:
                continue
            bank = request >> FLOW_W & 1
            own = self.recent[lane]
            other = self.recent[1 - lane][0] == (bank, True)
            pending = any(len(own) > back and own[back] == (bank, True) for back in (2, 4))
            self.reads.append((self.cycle, lane, bank, own[0][0], other, pending))
            if other and pending:
                self.found.add((lane, bank))
                sample_sweep_read(lane, bank)
        self._hole()

    # Both lanes take their gaps for the sweep in the same cycle, so a saturated lane never reads in a cycle
    # in which the other lane hits. Each lane therefore leaves a two-cycle hole in its keys, timed from the
    # sweep's request for the flow before, so that it reaches the statistics unit while the request for
    # the flow waits. The lanes' holes are four cycles apart, so the other lane hits in both.
    def _hole(self):
        if self.asked is None:
            ports = self.ports[0]
            if not (ports["sweep_req_valid"].get()
                    and ports["sweep_req"].get() & ((1 << FLOW_W) - 1) == self.flow - 1):
                return
            self.asked = self.cycle
        for lane in (0, 1):
            start = self.asked + self.offset + 4 * lane
            source = self.env.sources[lane]
            if self.cycle == start:
                source.saturate = False
                source.rate = 0.0
            elif self.cycle == start + 2:
                source.saturate = True
                source.rate = 1.0


@pyuvm.test()
class SweepSameCycleTest(ExtTest):
    """Both lanes hit one flow in every cycle while the sweep passes it, each with a two-cycle hole in its
    keys once per pass. The sweep's reads of the flow's four banks are watched at the statistics units until
    every bank has been read in a cycle in which the other lane's bank of the same parity takes a hit of the
    flow and a hit of the flow is still in the bank's own pipeline. A FLUSH follows each record, and the
    record and the flush add up to the hits in both lanes."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        period = 3500
        await env.setup(sweep=period, maint=2)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        marker, flow = 1, 3
        probe = SweepReadProbe(env, flow)
        bench.add(probe)
        env.keys([tree.rule(marker)], rate=0.02, lanes=(0,))
        await bench.wait_until(lambda: record_count(env, marker) >= 2, 3 * period, "two passes of the sweep")
        starts = [cycle for cycle, record in env.export.records if record.flow == marker]
        interval = starts[-1] - starts[-2]

        passes = 0
        while len(probe.found) < 4 and passes < len(HOLE_OFFSETS):
            last = max(cycle for cycle, record in env.export.records if record.flow == marker)
            await bench.wait_until(lambda: bench.cycle >= last + interval - 300, interval, "the next pass")

            # saturated hits from just before the pass reaches the flow until its record
            reads = len(probe.reads)
            before = record_count(env, flow)
            probe.offset = HOLE_OFFSETS[passes]
            probe.asked = None
            probe.active = True
            env.keys([tree.rule(flow)], rate=1.0)
            await bench.wait_until(lambda: record_count(env, flow) > before, 8000, f"a record of flow {flow}")
            probe.active = False
            env.stop_keys()
            await env.drain()
            await env.run_commands([flush(flow)], limit=10_000)
            passes += 1

            env.check_answers()
            hits, out = env.stats.totals(flow)
            record = next(record for cycle, record in env.export.records[::-1] if record.flow == flow)
            self.logger.info("pass %d: request for flow %d in cycle %s, reads of flow %d (cycle, lane, bank, bank "
                             "of the cycle, other lane hits, hit in flight) %s, record of %d packets, flush of %d "
                             "packets", passes, flow - 1, probe.asked, flow, probe.reads[reads:], record.packets,
                             env.flush_log[-1][2])
            bench.check(all(read[2] == read[3] for read in probe.reads[reads:]),
                        "a sweep read taken outside its bank's read phase, so the probe's bank timing is wrong")
            bench.check(hits.pair() == out.pair(), f"flow {flow} after pass {passes}: {hits.pair()} hit in both "
                                                   f"lanes, {out.pair()} in records and flushes")
            bench.check(not env.stats.lost_counts(flow).packets, f"a write of flow {flow}'s counts failed")
            if len(probe.found) == 4:
                break
            env.keys([tree.rule(marker)], rate=0.02, lanes=(0,))
            await bench.wait_until(lambda: record_count(env, marker) > len(starts), 2 * interval,
                                   "a record of the marker")
            starts = [cycle for cycle, record in env.export.records if record.flow == marker]

        missing = sorted({(lane, bank) for lane in (0, 1) for bank in (0, 1)} - probe.found)
        bench.check(not missing, f"in {passes} passes no sweep read of lane and bank {missing} met a hit of "
                                 f"flow {flow} in the other lane and one in flight in its own")
        await env.final_drain(slack=64)
        await env.check_final_stamp()


@pyuvm.test()
class CounterForwardTest(ExtTest):
    """A key hitting one flow in every cycle of one lane: the records and the flush add up to every key."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.setup(sweep=1, maint=2)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = 2
        count = 3000
        push_keys(env, 0, [tree.rule(flow)], count, rng)
        await env.final_drain(slack=64)
        hits, out = env.stats.totals(flow)
        bench.check(hits.packets == count and out.packets == count,
                    f"{count} keys on flow {flow}, {hits.packets} hits, {out.packets} packets exported and flushed")
        await env.check_final_stamp()


@pyuvm.test()
class CounterForwardDeepTest(ExtTest):
    """Hits on A, B and A in consecutive read phases of one bank, with a third flow in the other bank."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 5)
        await env.setup(sweep=1, maint=2)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        first, second, other = (tree.rule(flow) for flow in (6, 9, 14))
        for lane in (0, 1):
            for index in range(2000):
                rule = rng.choice((first, second)) if index % 2 == 0 else other
                length = 64 if rng.random() < 0.3 else rng.randint(64, 9600)
                env.sources[lane].push(key_in_rule(rule, rng), length)
        await env.final_drain(slack=64)
        for flow in (6, 9, 14):
            hits, out = env.stats.totals(flow)
            bench.check(hits.pair() == out.pair(), f"flow {flow}: {hits.pair()} hit, {out.pair()} counted")
        await env.check_final_stamp()


@pyuvm.test()
class FlushHitTest(ExtTest):
    """Hits on a flow in the slots just ahead of its FLUSH go to that flush and those behind to the next,
    with the sweep stopped so that each completion must match exactly."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup()
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = 12
        env.keys([tree.rule(flow), tree.rule(3)], rate=1.0)
        for _ in range(4):
            await bench.wait(700)
            await env.run_commands([flush(flow)], limit=10_000)
        await env.final_drain()
        bench.check(not env.export.records, f"{len(env.export.records)} records written with the sweep stopped")
        positions = flush_positions(env.host.model.tokens)[flow]
        uses = env.stats.uses(flow, {flow: positions})
        self.logger.info("flushes at tokens %s carried %s packets", positions, [u[2].packets for u in uses])
        bench.check(all(u[2].packets for u in uses[:4]), "a flush under saturated hits carried no packet")
        await env.check_final_stamp()


@pyuvm.test()
class FlowReuseTest(ExtTest):
    """Hits, delete, flush, a new rule under the same flow index and more hits: the flush returns the old
    counts and the records after it only the new ones."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        env.mem.aw_after_w = True
        await env.setup(sweep=1, prescale=99)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = 9
        others = [tree.rule(1), tree.rule(14)]
        env.keys([tree.rule(flow)] + others, rate=0.5)
        await bench.wait(2000)

        env.keys(others, rate=0.5)
        await bench.wait(2 * env.latency)
        await env.load([tree.delete(flow)])
        await env.run_commands([flush(flow)])
        done = env.flush_log[-1][1]
        await env.load([tree.add(flow, quarter=3)])
        env.keys([tree.rule(flow)] + others, rate=0.5)
        await bench.wait(2000)
        env.stop_keys()
        await bench.wait_until(lambda: record_count(env, flow, done) > 0, 20_000, "a record of the second use")
        await env.final_drain()

        uses = env.stats.uses(flow, flush_positions(env.host.model.tokens))
        after = [record for cycle, record in env.export.records if record.flow == flow and cycle > done]
        self.logger.info("flow %d: first use %d hits, flush %d packets; second use %d hits, %d records after "
                         "the flush", flow, uses[0][0].packets, uses[0][2].packets, uses[1][0].packets, len(after))
        bench.check(uses[0][0].packets and uses[1][0].packets, "a use of the flow saw no hit")
        bench.check(after and after[0].last_hit, "no record with a last-hit time after the flush")
        bench.check(env.mem.aw_stalls > 0, "no write address waited for its data")
        await env.check_final_stamp()


# Fills the export ring with records of 28 flows while the host takes none, leaving room for exactly
# 28, then hits those flows once each and `flow` a few times. The sweep writes the 28 records and must
# then hold the record of `flow`, which comes next in its order.
async def hold_record(test, env):
    bench = env.bench
    rng = random.Random(env.seed + 9)
    await env.setup(sweep=1)
    tree = PortTree(0, base_row=4)
    fillers = list(range(1, 29))
    flow = 29
    await env.install(tree, fillers + [flow])
    export = env.export
    export.hold = True

    rounds = 0
    round_time = 2000
    while True:
        free = export.size - 1 - export.backlog
        if free <= len(fillers):
            break
        count = min(len(fillers), free - len(fillers))
        target = export.written + count
        for rule in [tree.rule(f) for f in fillers[:count]]:
            env.sources[0].push(key_in_rule(rule, rng), 64)
        round_time = await bench.wait_until(lambda: export.written >= target, 20_000, "records of one round")
        rounds += 1

    # the last round ended as the sweep passed the fillers, so it is let move on before the final hits
    await bench.wait(round_time // 2)
    target = export.written + free
    for f in fillers[:free]:
        env.sources[0].push(key_in_rule(tree.rule(f), rng), 64)
    push_keys(env, 0, [tree.rule(flow)], 4, rng)
    push_keys(env, 1, [tree.rule(flow)], 4, rng)
    await bench.wait_until(lambda: export.written >= target, 20_000, "the records that fill the ring")
    await bench.wait(max(2000, 2 * round_time))
    bench.check(export.full, f"export ring not full: {export.backlog} records held of {export.size}")
    tail = await env.regs.read(EXP_TAIL)
    bench.check(tail == export.write_index, f"EXP_TAIL reads {tail}, {export.write_index} records were written")
    bench.check(record_count(env, flow) == 0,
                f"flow {flow} was exported before the ring filled, so the sweep holds no record of it")
    test.logger.info("ring filled in %d rounds, %d records written", rounds, export.written)
    return tree, flow


@pyuvm.test()
class FlushHeldRecordTest(ExtTest):
    """FLUSH of a flow whose record the sweep holds while the export ring is full: the completion carries
    the held counts, and no record of the old use appears once the ring is freed."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        tree, flow = await hold_record(self, env)
        await env.run_commands([flush(flow)], limit=10_000)
        _, done, packets, length = env.flush_log[-1]
        bench.check(packets == 8, f"flush of flow {flow} carried {packets} packets, 8 keys hit it")

        env.export.hold = False
        await bench.wait(4000)
        late = [cycle for cycle, record in env.export.records if record.flow == flow]
        bench.check(not late, f"records of flow {flow} written in cycles {late} after its flush in cycle {done}")
        await env.final_drain()
        await env.check_final_stamp()


@pyuvm.test()
class FlushIssuedRecordTest(ExtTest):
    """FLUSH of a flow whose record write was issued and waits for a slow response: the completion comes
    after that response, and the record and the flush add up to the hits."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        tree, flow = await hold_record(self, env)
        env.mem.write_latency = 600
        env.export.release(1)
        await bench.wait_until(lambda: record_count(env, flow) == 1, 2000, f"the record of flow {flow}")
        env.submit([flush(flow)])
        await env.wait_commands(limit=10_000)
        env.mem.write_latency = 8

        position = next(index for index, (cycle, record) in enumerate(env.export.records) if record.flow == flow)
        await bench.wait_until(lambda: len(env.writes.responses[AXI_ID_EXPORT]) > position, 2000,
                               "the response of the record write")
        response = env.writes.responses[AXI_ID_EXPORT][position]
        _, done, packets, _ = env.flush_log[-1]
        record = env.export.records[position][1]
        self.logger.info("record of %d packets, response in cycle %d, flush of %d packets completed in cycle %d",
                         record.packets, response, packets, done)
        bench.check(done > response, f"flush completed in cycle {done}, before the record's response in "
                                     f"cycle {response}")
        bench.check(record.packets + packets == 8, f"record {record.packets} and flush {packets} packets, 8 hits")
        env.export.hold = False
        await env.final_drain()
        await env.check_final_stamp()


@pyuvm.test()
class SweepProgressTest(ExtTest):
    """Hits in every cycle of both lanes and a full command ring: every flow hit is still exported, and
    the time of one sweep pass is measured."""

    budget = 70_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(sweep=1, maint=SWEEP_MAINT)
        tree = PortTree(0, base_row=4)
        await env.install(tree, [1] + SPREAD)
        writes = SpareWrites(env)
        await env.after_marker(tree.rule(1), 20_000)
        env.keys([tree.rule(flow) for flow in SPREAD], rate=1.0)
        await bench.wait(100)
        start = bench.cycle
        accepted = [source.stats.accepted for source in env.sources]
        first = {}
        while len(first) < len(SPREAD) and bench.cycle - start < 20_000:
            writes.top_up()
            await bench.wait(32)
            for cycle, record in env.export.records[-64:]:
                if cycle >= start and record.flow in SPREAD and record.flow not in first:
                    first[record.flow] = cycle
        window = bench.cycle - start
        keys = [source.stats.accepted - before for source, before in zip(env.sources, accepted)]
        missing = sorted(set(SPREAD) - set(first))
        bench.check(not missing, f"flows {missing} not exported in {window} cycles of saturated hits")

        order = sorted(first, key=first.get)
        self.logger.info("first record of each flow, cycles after the hits began: %s",
                         ", ".join(f"{flow} {first[flow] - start}" for flow in order))
        bench.check(order == sorted(order), f"records came in the flow order {order}, not ascending")
        per_flow = (first[order[-1]] - first[order[0]]) / (order[-1] - order[0])
        stated = sweep_cycles_per_flow(env.latency)
        full = sweep_cycles_per_flow(FULL.latency) * FULL.flows
        self.logger.info("measured: the sweep takes %.1f cycles a flow under saturated hits and updates with "
                         "MAINT_SHARE 2 (flows %d to %d, %d stated), so a pass takes %d cycles at the reduced "
                         "size (%d flows); the full size takes %d cycles a flow by the same rule, %d cycles "
                         "(%.2f ms at 575 MHz) a pass; keys per cycle %s", per_flow, order[0], order[-1], stated,
                         per_flow * env.cfg.flows, env.cfg.flows, sweep_cycles_per_flow(FULL.latency), full,
                         full / CLOCK_HZ * 1e3, [round(k / window, 4) for k in keys])
        bench.check(per_flow <= stated + 1, f"{per_flow:.1f} cycles a flow, the stated pace is {stated}")
        await env.wait_commands(limit=20_000)
        await env.final_drain(slack=64)
        for lane, count in enumerate(keys):
            # the credit count may hold a largest batch saved before the window
            bench.check(count + env.cfg.max_batch + 1 >= 7 * window / 8,
                        f"lane {lane}: {count} keys in {window} cycles")
        await env.check_final_stamp()


@pyuvm.test()
class ExportFullTest(ExtTest):
    """The export ring held full for a long stretch under hits, then drained: no count lost and no record
    written twice or into a full ring."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(sweep=1)
        trees = [PortTree(tree, base_row=4 + 4 * tree) for tree in range(3)]
        rules = []
        for tree in trees:
            flows = [100 * tree.tree + index for index in range(1, 29)]
            await env.install(tree, flows)
            rules += [tree.rule(f) for f in flows]
        env.export.hold = True
        env.keys(rules, rate=0.2)
        full_since = None
        start = bench.cycle
        while bench.cycle - start < 30_000:
            await bench.wait(100)
            if env.export.full and full_since is None:
                full_since = bench.cycle
            if full_since is not None and bench.cycle - full_since >= 2000:
                break
        bench.check(full_since is not None, "the export ring never filled")
        self.logger.info("ring full from cycle %d to %d", full_since, bench.cycle)
        env.export.hold = False
        await bench.wait(1500)
        await env.final_drain(slack=64)
        tail = await env.regs.read(EXP_TAIL)
        bench.check(tail == env.export.write_index, f"EXP_TAIL reads {tail}, expected {env.export.write_index}")

        # records have been written, and the interrupt follows its enable and clear
        irq = await env.regs.read(IRQ_STATUS)
        bench.check(irq & IRQ_EXPORT, f"IRQ_STATUS {irq:#x} lacks the export record bit")
        await env.regs.write(IRQ_ENABLE, IRQ_EXPORT)
        await bench.wait(4)
        bench.check(env.irq.level, "irq low with the export record bit set and enabled")
        await env.regs.write(IRQ_STATUS, IRQ_EXPORT | IRQ_COMPLETION)
        await bench.wait(4)
        bench.check(not env.irq.level, "irq high after the export record bit was cleared")
        await env.check_final_stamp()


@pyuvm.test()
class SweepResetTest(ExtTest):
    """Reset while the sweep exports under traffic, with register accesses, a doorbell and keys in the
    first cycle after it, then counts that start again from zero."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(sweep=1)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        rules = [tree.rule(flow) for flow in FLOWS]
        env.keys(rules, rate=0.5)
        await bench.wait_until(lambda: env.export.written > 0, 20_000, "a record before the reset")
        await bench.wait(env.rng.randrange(200))

        reset_start, release, released = bench.schedule_reset(12)
        await bench.wait_until(lambda: bench.in_reset, 4, "reset assertion")
        env.ring.prepare()
        env.export._reset_state()
        env.mem.write(env.export.base, bytes(env.export.size * 32))
        reads = [env.regs.post(RegAccess(False, addr, start=release)) for addr in (EXP_TAIL, SWEEP_PERIOD)]
        for access in env.export.configure_accesses():
            access.start = release
            env.regs.post(access)
        setup = [env.regs.post(access) for access in env.ring.configure_accesses(start=release)]
        await released.wait()
        env.ring.enabled = True
        env.export.enabled = True
        env.submit(tree.node_commands() + [slot_write(0, row, slot, rule) for rule, row, slot in tree.rules.values()])
        for access in reads + setup:
            await access.done.wait()
        values = [access.data for access in reads]
        bench.check(values == [0, 0], f"EXP_TAIL and SWEEP_PERIOD read {values} in the first cycles after reset")
        bench.check(reads[0].issued == release, f"first register access issued in cycle {reads[0].issued}")
        early = [cycle for cycle in env.writes.issued[AXI_ID_EXPORT] if reset_start <= cycle <= setup[-1].done_cycle]
        bench.check(not early, f"export writes in cycles {early}, before the sweep was set up again")

        await env.wait_init()
        await env.regs.write(SWEEP_PERIOD, 1)
        await bench.wait_until(lambda: env.export.written > 0, 20_000, "a record after the reset")
        await env.final_drain(slack=64)
        await env.check_final_stamp()


# The flush of a flow with both outputs stalled, then with one, and hits on the flow in each result
# buffer: the completion comes only once those results are accepted.
@pyuvm.test()
class FlushStallTest(ExtTest):
    """FLUSH issued while the outputs hold hits on the flow: its completion waits for those results and
    counts every hit among them."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup()
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = 6
        for stalled in ((0, 1), (1,)):
            env.keys([tree.rule(flow), tree.rule(1)], rate=1.0)
            await bench.wait(200)
            stall_start = bench.cycle + 4
            for lane in stalled:
                env.monitors[lane].pattern.stall(stall_start, 300)
            await bench.wait(60)
            await env.run_commands([tree.delete(flow), flush(flow)], limit=5000)
            _, done, packets, _ = env.flush_log[-1]
            position = flush_positions(env.host.model.tokens)[flow][-1]
            for lane in (0, 1):
                ahead = [cycle for cycle, stamp in env.handshakes[lane] if stamp <= position]
                bench.check(ahead and max(ahead) < done,
                            f"lanes {stalled} stalled: flush completed in cycle {done}, lane {lane} accepted a "
                            f"result ahead of it in cycle {max(ahead) if ahead else None}")
            bench.check(done > stall_start + 300, f"flush completed in cycle {done}, inside the stall")
            self.logger.info("lanes %s stalled: flush of %d packets completed %d cycles after the stall ended",
                             stalled, packets, done - stall_start - 300)
            await env.drain()
            env.check_stats(drained=False)
            await env.load([tree.add(flow)])
        await env.final_drain()
        await env.check_final_stamp()


@pyuvm.test()
class CounterPoisonTest(ExtTest):
    """A double-bit error in both counter rows of a flow in lane 0: the next record carries the error and
    the counts since, later records are exact, and each bank's event is logged as uncorrectable."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(sweep=1)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = 3
        banks = counter_banks(env.dut, 0)
        bench.check(len(banks) == 2, "the counter banks of lane 0 were not found below the top")

        # the sweep is stopped while the rows are planted, so that no clear of the flow overwrites them
        env.keys([tree.rule(flow)], rate=0.2)
        await bench.wait(1000)
        env.stop_keys()
        await env.drain()
        await env.regs.write(SWEEP_PERIOD, 0)
        await env.run_commands([flush(flow)])
        await bench.wait(4000)
        for bank in banks:
            bank.write(flow, COUNTER_CODE.inject(bank.read(flow), [10, 70]))
        planted = bench.cycle
        await env.regs.write(SWEEP_PERIOD, 1)

        env.keys([tree.rule(flow)], rate=0.2)
        await bench.wait_until(lambda: record_count(env, flow, planted) >= 1, 20_000, "a record after the plant")
        await bench.wait(3000)
        await env.final_drain(slack=64)
        records = [record for cycle, record in env.export.records if record.flow == flow and cycle >= planted]
        self.logger.info("records of flow %d after the plant: %s", flow,
                         [(record.packets, record.error) for record in records])
        bench.check(records[0].error == 1, f"the first record after the plant has no error: {records[0]}")
        bench.check(all(record.error == 0 for record in records[1:]),
                    f"error bits {[record.error for record in records]}, only the first record may carry it")

        uncorrected = await env.regs.read(ECC_UNCORRECTED)
        entries, dropped = await env.read_log()
        stats = [entry for entry in entries if entry.location.source == SOURCE_STATS]
        expected = {Location(SOURCE_STATS, 1, 0, 0, LEVEL_COUNTER, bank, flow) for bank in (0, 1)}
        seen = {entry.location for entry in stats}
        bench.check(seen == expected, f"statistics log entries {[str(location) for location in seen]}")
        events = sum(entry.count + 1 for entry in entries if entry.location.uncorrectable)
        bench.check(uncorrected == events and not dropped,
                    f"ECC_UNCORRECTED reads {uncorrected}, the log holds {events} events, {dropped} dropped")
        await env.check_final_stamp()


@pyuvm.test()
class FlushPartialSweepTest(ExtTest):
    """Flushes of a flow issued over and over while the sweep passes it every few thousand cycles, so
    that some open while the sweep has read only part of the flow's four banks: no count is lost or
    doubled, and no record of a use is written after its flush completes."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 13)
        await env.setup(sweep=1)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = 9
        env.keys([tree.rule(flow), tree.rule(2)], rate=0.3)
        end = bench.cycle + 20_000
        flushes = 0
        while bench.cycle < end:
            await env.run_commands([flush(flow)], limit=5000)
            flushes += 1
            await bench.wait(rng.randrange(20, 200))
        await env.final_drain(slack=64)
        records = record_count(env, flow)
        self.logger.info("%d flushes and %d records of flow %d over %d hits", flushes, records, flow,
                         env.stats.hit_count(flow))
        bench.check(records > 0, f"no record of flow {flow} between its flushes")
        await env.check_final_stamp()


@pyuvm.test()
class FlushSweepTieTest(ExtTest):
    """FLUSH of a flow timed against the sweep's visit to it, over a range of offsets one step apart, so
    that the flush opens in the cycles where the sweep reads the flow's banks and issues its record."""

    budget = 120_000

    async def scenario(self, env):
        bench = env.bench
        period = 2800
        await env.setup(sweep=period)
        tree = PortTree(0, base_row=4)
        flow = 2
        await env.install(tree, [flow])
        env.keys([tree.rule(flow)], rate=0.05)
        await bench.wait_until(lambda: record_count(env, flow) >= 2, 4 * period, "two passes of the sweep")
        arrivals = [cycle for cycle, record in env.export.records if record.flow == flow]
        interval = arrivals[-1] - arrivals[-2]
        outcomes = []

        async def attempt(offset):
            last = max(cycle for cycle, record in env.export.records if record.flow == flow)
            due = last + interval - offset
            if due <= bench.cycle:
                due += interval
            await bench.wait(due - bench.cycle)
            env.submit([flush(flow)])
            await env.wait_commands(limit=5000)
            done = env.flush_log[-1][1]
            written = any(due <= cycle <= done for cycle, record in env.export.records if record.flow == flow)
            outcomes.append((offset, "record" if written else "flush", env.flush_log[-1][2]))
            await bench.wait_until(lambda: max(cycle for cycle, record in env.export.records
                                               if record.flow == flow) > due, 2 * interval,
                                   "the next record of the flow")
            return written

        # coarse steps until the flush takes the pass's counts, then single cycles across that step
        flip = None
        for offset in range(40, 200, 8):
            if not await attempt(offset):
                flip = offset
                break
        bench.check(flip is not None, f"no flush offset took the pass's counts: {outcomes}")
        for offset in range(flip - 12, flip + 6):
            await attempt(offset)
        self.logger.info("sweep passes %d cycles apart; by offset before the record's expected arrival, what "
                         "carried the pass's counts and the flush's packets: %s", interval, outcomes)
        kinds = {kind for _, kind, _ in outcomes}
        bench.check(kinds == {"record", "flush"}, f"the offsets never crossed the sweep's visit: {outcomes}")
        await env.final_drain(slack=64)
        await env.check_final_stamp()


@pyuvm.test()
class HeldFenceTokenCountTest(ExtTest):
    """A FENCE and then a FLUSH issued while both outputs are stalled with results ahead of them:
    LANE_TOKENS of both lanes counts each token once it reaches the end of the lane, while its completion
    is still held, and not again when the stall ends and the token is released."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup()
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = 6
        stall = 600

        for command in (fence(), flush(flow)):
            name = "FENCE" if command.opcode == Opcode.FENCE else "FLUSH"
            env.keys([tree.rule(flow), tree.rule(1)], rate=1.0)
            await bench.wait(200)
            stall_start = bench.cycle + 4
            stall_end = stall_start + stall
            for lane in (0, 1):
                env.monitors[lane].pattern.stall(stall_start, stall)
                env.analysis.write(("stall", stall))
            await bench.wait(env.latency + 40)
            before = [await env.read_counter(lane, "tokens") for lane in (0, 1)]
            committed = env.ring.expected_tokens()
            entry = env.submit([command])[0]
            expected = env.ring.history[-1]
            bench.check(expected.cmd_id == entry.cmd_id, f"{name}: the last completion resolved is not its own")
            tokens = env.ring.expected_tokens() - committed
            bench.check(tokens == 1, f"{name}: the model gives {tokens} tokens")
            target = [count + tokens for count in before]

            # counted at the end of the lane while the completion is held by the stall
            counts = before
            while counts != target:
                bench.check(bench.cycle < stall_end - 50,
                            f"{name}: LANE_TOKENS {counts} by cycle {bench.cycle}, expected {target} before the "
                            f"stall ends in cycle {stall_end}")
                await bench.wait(8)
                counts = [await env.read_counter(lane, "tokens") for lane in (0, 1)]
            seen = bench.cycle
            bench.check(expected.written < 0, f"{name}: completion written in cycle {expected.written}, inside "
                                              f"the stall")
            self.logger.info("measured: %s counted by LANE_TOKENS in both lanes by cycle %d, %d cycles before "
                             "the stall ends", name, seen, stall_end - seen)

            # the release counts nothing
            await env.wait_commands(limit=stall + 2000)
            bench.check(expected.written > stall_end,
                        f"{name}: completion written in cycle {expected.written}, the stall ended in {stall_end}")
            await bench.wait(4 * env.latency)
            after = [await env.read_counter(lane, "tokens") for lane in (0, 1)]
            bench.check(after == target, f"{name}: LANE_TOKENS {after} after the release, expected {target}")
            env.stop_keys()
            await env.drain()
            env.check_stats(drained=False)
        await env.final_drain()
        await env.check_final_stamp()


# One uncorrectable lookup event on an empty log. ECC_UNCORRECTED, read back to back, brackets the
# event's arrival cycle, and the entry's time must be the model's timestamp two cycles after it.
async def timed_event(env, key, push_at):
    bench = env.bench
    before = await env.regs.read(ECC_UNCORRECTED)
    await bench.wait(max(0, push_at - bench.cycle))
    record = env.sources[0].push(key)
    previous = bench.cycle
    while True:
        access = env.regs.post(RegAccess(False, ECC_UNCORRECTED))
        await access.done.wait()
        if access.data != before:
            break
        previous = access.addr_done
        if bench.cycle - record.born > 400:
            bench.fail(f"no uncorrectable event counted within 400 cycles of the key born in cycle {record.born}")
    arrival = range(previous, access.addr_done)
    entries, _ = await env.read_log()
    bench.check(len(entries) == 1, f"{len(entries)} log entries for one key")
    env.elog.reset()
    return record, arrival, entries[0].time


@pyuvm.test()
class PrescalePhaseTest(ExtTest):
    """The timestamp after TS_PRESCALE writes, taken from error log entries and compared exactly with the
    model of the prescale count: writes below and above the running count, with events placed around the
    ticks that the rule gives."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.setup(inject=True)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        rule, row, slot = tree.rules[7]
        await env.load([slot_write(0, row, slot, rule, inject=[120, 380])])
        key, _ = FlowKeys([rule])(rng)
        await env.read_log()
        env.elog.reset()
        model = env.timestamp
        problems = []
        decisive = 0

        def check(what, arrival, time):
            nonlocal decisive
            allowed = sorted({model.at(cycle + 2) for cycle in arrival})
            decisive += len(allowed) == 1
            if time not in allowed:
                problems.append(f"{what}: ELOG_TIME {time}, the model gives {allowed} for arrival in cycles "
                                f"{arrival.start} to {arrival.stop - 1}")

        # at TS_PRESCALE 0 the time names the arrival cycle, which gives the delay from handshake to arrival
        record, arrival, time = await timed_event(env, key, bench.cycle + 8)
        check("prescale 0", arrival, time)
        delay = model.start + time - 2 - record.accepted
        self.logger.info("measured: lookup event arrives %d cycles after the key's handshake", delay)

        lag = 0

        async def write(value, at):
            nonlocal lag
            await bench.wait(max(0, at - bench.cycle))
            access = await env.regs.write(TS_PRESCALE, value)
            accepted = max(access.addr_done, access.data_done)
            lag = accepted - access.issued
            return accepted

        # a write whose new value is first compared with the given count
        async def write_at_count(value, count):
            cycle = bench.cycle + 8 + lag
            while model.state(cycle + 1)[1] != count:
                cycle += 1
            accepted = await write(value, cycle - lag)
            _, seen = model.state(accepted + 1)
            self.logger.info("TS_PRESCALE %d accepted in cycle %d, first compared with a count of %d", value,
                             accepted, seen)
            return accepted, seen

        # the key is pushed so that its event's time is taken in cycle `sample`, or whole periods later
        async def sample_at(what, sample, period=None):
            while period and sample - 3 - delay < bench.cycle + 8:
                sample += period
            record, arrival, time = await timed_event(env, key, sample - 3 - delay)
            check(what, arrival, time)
            return record

        def next_tick(after):
            cycle = after + 1
            while model.at(cycle) == model.at(after):
                cycle += 1
            return cycle

        # a long period from a count of zero
        accepted = await write(999, bench.cycle + 4)
        await sample_at("999 written at a count of 0", accepted + 300)

        # a shorter period below the running count: the tick comes in the second cycle after the write
        accepted, count = await write_at_count(9, 500)
        bench.check(count > 9, f"TS_PRESCALE 9 met a count of {count}, not above it")
        first = next_tick(accepted)
        bench.check(first == accepted + 2, f"the model's first tick is in cycle {first}, write accepted in {accepted}")
        for offset in (5, 15, 45):
            await sample_at(f"9 written below the count, {offset} cycles past the first tick", first + offset, 10)

        # a longer period above the running count stretches the running interval
        accepted, count = await write_at_count(99, 5)
        bench.check(0 < count < 9, f"TS_PRESCALE 99 met a count of {count}, which does not tell a stretched "
                                   f"interval from a restarted one")
        tick = next_tick(accepted)
        bench.check(tick == accepted + 2 + 99 - count, f"the model's next tick is in cycle {tick}")
        await sample_at("99 written above the count, before the stretched tick", tick - 4)
        await sample_at("99 written above the count, after the stretched tick", tick + 4)
        await sample_at("99 written above the count, three periods on", tick + 3 * 100 + 50)

        # the count reaching a new value exactly, and zero again
        _, count = model.state(bench.cycle + 10)
        accepted = await write(count + 30, bench.cycle + 10)
        tick = next_tick(accepted)
        await sample_at("a value just above the count, after its tick", tick + 4)
        accepted = await write(0, bench.cycle + 5)
        await sample_at("0 written", accepted + 200)

        self.logger.info("%d timed events, %d with one allowed time", 10, decisive)
        bench.check(not problems, f"{len(problems)} timestamp mismatches: " + "; ".join(problems))
        bench.check(decisive >= 8, f"only {decisive} of 10 events had a single allowed time")
        await env.load([slot_write(0, row, slot, rule)])
        await env.final_drain()
        await env.check_final_stamp()


# flows of the records from `start` on, split where the flow order falls, so at a new pass
def passes_of(records, start):
    runs = [[]]
    for cycle, record in records[start:]:
        if runs[-1] and record.flow <= runs[-1][-1][1]:
            runs.append([])
        runs[-1].append((cycle, record.flow))
    return runs


@pyuvm.test()
class SweepRestartTest(ExtTest):
    """Zero written to SWEEP_PERIOD as the records of a pass reach flow 24, with every read of the pass
    waiting for its gap under hits in every cycle of both lanes, and 1 written again 300 cycles and, in
    the next pass, 4 cycles after the zero is accepted: the running pass ends after the flow being read,
    the next pass begins at flow 0 and goes up, and every count is in a record or a flush."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        export = env.export
        await env.setup()
        trees = [PortTree(tree, base_row=4 + 4 * tree) for tree in range(2)]
        for index, tree in enumerate(trees):
            await env.install(tree, RESTART_FLOWS[32 * index:32 * (index + 1)])
        env.keys([tree.rule(flow) for tree in trees for flow in tree.rules], rate=1.0)
        await bench.wait(2 * env.latency)
        probe = await regs.write(SWEEP_PERIOD, 1)
        delay = max(probe.addr_done, probe.data_done) - probe.issued
        first, last = RESTART_FLOWS[0], RESTART_AT + 1

        for hold in ZERO_HOLDS:
            count = len(export.records)
            await bench.wait_until(lambda: len(export.records) > count and export.records[-1][1].flow == RESTART_AT,
                                   20_000, f"a record of flow {RESTART_AT}")
            mark = len(export.records)

            # zero, then the period again `hold` cycles after the zero is accepted
            stop = regs.post(RegAccess(True, SWEEP_PERIOD, 0))
            await bench.wait_until(lambda: stop.addr_done >= 0 and stop.data_done >= 0, 100, "the zero accepted")
            stopped = max(stop.addr_done, stop.data_done)
            again = regs.post(RegAccess(True, SWEEP_PERIOD, 1, start=stopped + hold - delay))
            await again.done.wait()
            restarted = max(again.addr_done, again.data_done)
            bench.check(restarted - stopped == hold, f"SWEEP_PERIOD written 1 {restarted - stopped} cycles after "
                                                     f"the zero, {hold} wanted")

            def settled():
                runs = passes_of(export.records, mark)
                return len(runs) > 1 and len(runs[1]) >= 4 or any(flow > last for _, flow in runs[0])

            await bench.wait_until(settled, 20_000, "the records of the next pass")
            runs = passes_of(export.records, mark)
            ended, begun = runs[0], runs[1] if len(runs) > 1 else []
            self.logger.info("zero held %d cycles from cycle %d: records of the old pass %s, of the next %s",
                             hold, stopped, ended, begun[:6])
            bench.check(all(flow == last for _, flow in ended),
                        f"zero written to SWEEP_PERIOD in cycle {stopped} after the record of flow {RESTART_AT}, "
                        f"the pass went on with flows {[flow for _, flow in ended]}, it ends after flow {last} at "
                        f"the latest")
            bench.check(begun and begun[0][1] == first,
                        f"the pass after the zero began at flow {begun[0][1] if begun else None}, expected {first}")
            bench.check(begun[0][0] > restarted, f"a record of the next pass in cycle {begun[0][0]}, before "
                                                 f"SWEEP_PERIOD was written 1 again in cycle {restarted}")

        env.check_answers()
        await env.final_drain(slack=64)
        await env.check_final_stamp()
