import random

import pyuvm
from cocotb.triggers import FallingEdge

from dv.gen.keys import key_in_rule
from dv.model import (EMPTY_NODE, EMPTY_SLOT, CmdStatus, Command, Key, Opcode, OverflowEntry, fence, flush, map_write,
                      node_write, nop, ovf_write, slot_write)
from dv.model import elog as elogmap
from dv.model import regs as regmap
from dv.model.elog import LEVEL_COUNTER, LEVEL_LEAF, LEVEL_OVERFLOW, SOURCE_LOOKUP, SOURCE_READ, SOURCE_SCRUB, \
    SOURCE_STATS, Location
from dv.model.readback import CLASS_CORRECTABLE, CLASS_UNCORRECTABLE, CounterRead
from dv.model.stats import BYTES_MAX, SWEEP_PERIOD, TS_PRESCALE
from dv.model.formats import pack_key
from dv.model.validate import READ_LEVEL_COUNTER, READ_LEVEL_LEAF, READ_LEVEL_OVERFLOW
from dv.tb.bench import Port
from dv.tb.cover_probes import find_units
from dv.tb.ext_env import PortTree, counter_banks
from dv.tb.readback import ReadBuffers
from dv.tb.reg_probes import RegsTest
from dv.unit.test_stats import COUNTER_CODE, PACKETS_MAX, StatsModel, pack_row, unpack_row

FLOWS = [5, 6, 7, 8, 9, 10, 11, 12]
WORD = 1 << 32
COUNT_MAX = 0xFFFF
LANE_COUNTERS = ("keys", "hits", "misses", "errors", "tokens")
CPL_BUFFER = 128
FULL_MASK = (1 << 336) - 1


def rule_keys(rule, count, rng):
    return [key_in_rule(rule, rng) for _ in range(count)]


async def settle(env, cycles=None):
    env.stop_keys()
    await env.drain()
    await env.bench.wait(cycles or 2 * env.cfg.token_fifo_depth + 64)
    env.check_answers()


class CoverTest(RegsTest):
    budget = 60_000

    def units(self, env):
        return find_units(env.dut)

    # a deposit is made at the falling edge, away from the edge at which the counter register updates
    async def deposit(self, env, *pairs):
        await FallingEdge(env.dut.clk)
        for handle, value in pairs:
            handle.value = value
        await env.bench.wait(2)


@pyuvm.test()
class CounterSaturationTest(CoverTest):
    """A flow's counter row planted a few packets and bytes below the largest values: hits carry the
    counters past them, the flush returns saturated sums with COUNT_ERROR, and a second planted row is
    exported by the sweep as a saturated record with the error set."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 71)
        await env.setup()
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        banks = counter_banks(env.dut, 0)
        bench.check(len(banks) == 2, "the counter banks of lane 0 were not found below the top")
        env.ring.strict_status = False

        # the statistics unit's own count check knows nothing of planted rows, as in its unit testbench
        units = self.units(env)["stats"]
        bench.check(len(units) == 2, "the statistics units were not found below the top")
        await self.deposit(env, *[(unit.model_check_en, 0) for unit in units.values()])
        flow = FLOWS[1]
        hits = 6
        length = 100
        planted = (PACKETS_MAX - 2, BYTES_MAX - 500)

        # hits split between the banks by slot parity, so the sums are worked out for every split
        def expected_flush():
            outcomes = set()
            for to_bank0 in range(hits + 1):
                model = StatsModel()
                model.rows[(0, flow)] = [planted[0], planted[1], 0, 0]
                for index in range(hits):
                    model.hit(0 if index < to_bank0 else 1, flow, length, 0)
                outcomes.add(model.flush(flow)[0])
            bench.check(len(outcomes) == 1, f"the flush sums depend on the bank split: {outcomes}")
            return outcomes.pop()

        banks[0].write(flow, COUNTER_CODE.encode(pack_row(*planted, 0, 0)))
        banks[1].write(flow, COUNTER_CODE.encode(pack_row(0, 0, 0, 0)))
        for key in rule_keys(tree.rule(flow), hits, rng):
            env.sources[0].push(key, length)
        await settle(env)

        seen = []
        previous = env.ring.on_complete

        def on_complete(command):
            if previous is not None:
                previous(command)
            if command.opcode == 0x08:
                index = (env.ring.cpl_head - 1) % env.ring.cpl_size
                entry = env.mem.read(env.ring.cpl_base + 16 * index, 16)
                word = int.from_bytes(entry, "little")
                seen.append(((word >> 16) & 0xFF, (word >> 32) & 0xFFFFFFFF, (word >> 64) & BYTES_MAX))

        env.ring.on_complete = on_complete
        await env.run_commands([flush(flow)])
        packets, total, error = expected_flush()
        want = (int(CmdStatus.COUNT_ERROR) if error else 0, packets, total)
        self.logger.info("flush of a saturated flow: seen %s, expected %s", seen, want)
        bench.check(seen == [want], f"flush of flow {flow} gave (status, packets, bytes) {seen}, expected {want}")
        bench.check(env.ring.status_mismatches and "status 0x12" in env.ring.status_mismatches[-1],
                    "the flush completion status was not COUNT_ERROR")
        env.ring.status_mismatches.clear()

        # the model gives OK for this flush, so the status seen and checked above is sampled here
        env.analysis.write(("command", (int(Opcode.FLUSH), seen[0][0])))

        # the same through the sweep, both lanes' banks of one flow planted near the largest byte count
        other = FLOWS[2]
        for lane in (0, 1):
            for bank in counter_banks(env.dut, lane):
                bank.write(other, COUNTER_CODE.encode(pack_row(3, BYTES_MAX // 4 + 1, 0, 0)))
        for lane in (0, 1):
            env.sources[lane].push(key_in_rule(tree.rule(other), rng), length)
        await settle(env)
        before = len(env.export.records)
        await env.regs.write(SWEEP_PERIOD, 1)
        await bench.wait_until(lambda: any(record.flow == other for _, record in env.export.records[before:]),
                               20_000, f"a record of flow {other}")
        await env.regs.write(SWEEP_PERIOD, 0)
        record = next(record for _, record in env.export.records[before:] if record.flow == other)
        model = StatsModel()
        sums = (0, 0, 0)
        for lane in (0, 1):
            for bank in (0, 1):
                model.rows[(bank, other)] = [3, BYTES_MAX // 4 + 1, 0, 0]
            model.hit(0, other, length, 0)
            counts = model.flush(other)[0]
            sums = (sums[0] + counts[0], sums[1] + counts[1], sums[2] | counts[2])
        want = (min(sums[0], PACKETS_MAX), min(sums[1], BYTES_MAX), int(sums[2] or sums[1] > BYTES_MAX))
        got = (record.packets, record.bytes, record.error)
        self.logger.info("record of a saturated flow: seen %s, expected %s", got, want)
        bench.check(got == want, f"record of flow {other} gave (packets, bytes, error) {got}, expected {want}")
        await env.check_final_stamp()
        await env.run_commands([flush(flow), flush(other)])
        await self.deposit(env, *[(unit.model_check_en, 1) for unit in units.values()])


@pyuvm.test()
class CounterReadTimeTest(CoverTest):
    """Counter reads of a flow after hits at known cycles in each lane, with and without a timestamp
    prescale: each bank's last-hit time lies within the cycles in which that bank's hits reached it."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 73)
        await env.setup()
        buffers = ReadBuffers(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = FLOWS[3]
        problems = []
        for round_index, prescale in enumerate((0, 0, 0, 3)):
            if prescale != env.prescale:
                await env.regs.write(TS_PRESCALE, prescale)
            lane = round_index % 2
            board = env.scoreboards[lane]
            first = len(board.accepted_log)
            for key in rule_keys(tree.rule(flow), 3 + round_index, rng):
                env.sources[lane].push(key, 64 + round_index)
            await settle(env, 4 * env.latency)
            accepted = board.accepted_log[first:]
            bench.check(accepted, f"round {round_index}: no key of flow {flow} accepted")
            record = buffers.command(0, READ_LEVEL_COUNTER, flow, 0, lane)
            await env.wait_commands()
            buffers.counter_reads.remove(record)
            got = CounterRead.unpack(record.data)
            times = [unpack_row(COUNTER_CODE.decode(codeword).data)[2] for codeword in got.codewords]
            counted = [unpack_row(COUNTER_CODE.decode(codeword).data)[0] for codeword in got.codewords]

            # the last hit reaches the counters within the lane latency of its handshake
            low = env.stamp_of(accepted[-1]) - 2
            high = env.stamp_of(accepted[-1] + env.latency + 4) + 2
            latest = max(times)
            self.logger.info("round %d, lane %d, prescale %d: bank times %s, packets %s, last hit accepted in "
                             "cycle %d, expected %d to %d", round_index, lane, prescale, times, counted,
                             accepted[-1], low, high)
            if not low <= latest <= high:
                problems.append(f"round {round_index}: last-hit time {latest}, expected {low} to {high}")
            for bank, (time, packets) in enumerate(zip(times, counted)):
                if packets and time < env.stamp_of(accepted[0]) - 2:
                    problems.append(f"round {round_index}: bank {bank} time {time} before the first hit")
                if not packets and time:
                    problems.append(f"round {round_index}: bank {bank} counted nothing but has time {time}")
            await env.run_commands([flush(flow)])
        buffers.check_counters()
        bench.check(not problems, "; ".join(problems))
        await env.final_drain()


@pyuvm.test()
class ElogSaturationTest(CoverTest):
    """The repeat count of a held entry planted near its largest value, then the dropped count of a full
    log planted the same way: both stop at 0xFFFF as more events of the same kind arrive."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 79)
        await env.setup(inject=True)
        log = self.units(env)["err_log"][0]
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        hot = FLOWS[0]
        await env.load([tree.rewrite(hot, inject=[3, 7])])
        rule = tree.rule(hot)

        async def lookups(count, lane=0):
            env.push_keys(rule_keys(rule, count, rng), lane)
            await settle(env, 4 * env.latency)

        async def window():
            return [await env.regs.read(offset) for offset in (elogmap.ELOG_STATUS, elogmap.ELOG_LOC,
                                                                 elogmap.ELOG_COUNT)]

        problems = []
        await lookups(1)
        status, location, count = await window()
        bench.check(status & 0x1F == 1 and count == 0, f"log status {status:#x} count {count} after one event")
        events = sum(env.elog.lookups.values())
        counts = log.entry_count_q
        await self.deposit(env, *[(counts[index], COUNT_MAX - 15) for index in range(len(counts))])
        for more in (5, 40):
            await lookups(more)
            after = sum(env.elog.lookups.values()) - events
            want = min(COUNT_MAX - 15 + after, COUNT_MAX)
            _, seen_location, count = await window()
            self.logger.info("repeats after the plant: %d, ELOG_COUNT %#x, expected %#x", after, count, want)
            if count != want or seen_location != location:
                problems.append(f"ELOG_COUNT {count:#x} at {seen_location:#x} after {after} repeats of a count "
                                f"planted at {COUNT_MAX - 15:#x}, expected {want:#x} at {location:#x}")

        # fill the log from scrubs of planted rows in the spare tree, then drop lookups of another row
        rows = list(range(10))
        await env.load([slot_write(env.cfg.spare, row, 0, EMPTY_SLOT, inject=[3, 7]) for row in rows])
        await env.set_scrub(1)
        await bench.wait(3000)
        await env.set_scrub(0)
        await bench.wait(400)
        status, _, _ = await window()
        bench.check(status & 0x1F == elogmap.LOG_ENTRIES, f"ELOG_STATUS {status:#x}, the log is not full")
        cold = FLOWS[1]
        await env.load([tree.rewrite(cold, inject=[5, 9])])
        await self.deposit(env, (log.dropped_q, COUNT_MAX - 15))
        for more in (5, 40):
            env.push_keys(rule_keys(tree.rule(cold), more, rng), 1)
            await settle(env, 4 * env.latency)
            total = dropped_events(env, tree, cold)
            want = min(COUNT_MAX - 15 + total, COUNT_MAX)
            status, _, _ = await window()
            self.logger.info("events dropped after the plant: %d, dropped count %#x, expected %#x", total,
                             status >> 16, want)
            if status >> 16 != want:
                problems.append(f"dropped count {status >> 16:#x} after {total} drops from {COUNT_MAX - 15:#x}, "
                                f"expected {want:#x}")
        bench.check(not problems, "; ".join(problems))
        await env.check_final_stamp()


def dropped_events(env, tree, flow):
    _, row, _ = tree.rules[flow]
    return sum(count for location, count in env.elog.lookups.items() if location.lane == 1 and location.row == row)


@pyuvm.test()
class CounterWrapTest(CoverTest):
    """Lane, command and uncorrectable-event counters planted a few counts below 2^32 wrap through zero
    under keys, commands and error results, and read the planted value plus the counts of the model."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 83)
        await env.setup(inject=True)
        units = self.units(env)
        regs_unit = units["regs"][0]
        log = units["err_log"][0]
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        await env.load([tree.rewrite(FLOWS[0], inject=[3, 7])])
        await settle(env)

        # which 32-bit part of the lane counter vector backs each register
        offsets = [regmap.lane_counter(lane, name) for lane in (0, 1) for name in LANE_COUNTERS]
        parts = len(regs_unit.lane_count_q) // 32
        marks = sum((index + 1) << (32 * index) for index in range(parts))
        await self.deposit(env, (regs_unit.lane_count_q, marks))
        place = {}
        for offset in offsets:
            value = await env.regs.read(offset)
            bench.check(1 <= value <= parts, f"{regmap.BY_OFFSET[offset].name} reads {value} after the plant")
            place[offset] = value - 1

        # plant every counter a few counts below the wrap
        near = WORD - 3
        vector = sum(near << (32 * place[offset]) for offset in offsets)
        snapshot = {
            "results": [board.results for board in env.scoreboards],
            "answers": [dict(board.answers) for board in env.scoreboards],
            "tokens": env.ring.expected_tokens(),
            "history": len(env.ring.history),
            "uncorrected": sum(env.elog.lookups.values()),
        }
        await self.deposit(env, (regs_unit.lane_count_q, vector), (regs_unit.cmd_count_q, near),
                           (regs_unit.cmd_errors_q, WORD - 1), (log.ecc_uncorrected_q, near))

        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5, miss_ratio=0.2)
        env.submit([tree.rewrite(FLOWS[2]), flush(env.cfg.flows), nop(), tree.rewrite(FLOWS[3]),
                    flush(env.cfg.flows + 1), slot_write(0, 40, 0), tree.rewrite(FLOWS[4])])
        await bench.wait(600)
        await settle(env)
        got = await env.read_all()
        history = env.ring.history[snapshot["history"]:]
        expected = {
            regmap.CMD_COUNT: (near + len(history)) % WORD,
            regmap.CMD_ERRORS: (WORD - 1 + sum(1 for command in history if command.status != 0)) % WORD,
            elogmap.ECC_UNCORRECTED: (near + sum(env.elog.lookups.values()) - snapshot["uncorrected"]) % WORD,
        }
        for lane, board in enumerate(env.scoreboards):
            answers = snapshot["answers"][lane]
            counts = {
                "keys": board.results - snapshot["results"][lane],
                "hits": board.answers.get(1, 0) - answers.get(1, 0),
                "misses": board.answers.get(0, 0) - answers.get(0, 0),
                "errors": board.answers.get(2, 0) - answers.get(2, 0),
                "tokens": env.ring.expected_tokens() - snapshot["tokens"],
            }
            for name, count in counts.items():
                bench.check(count >= 3, f"lane {lane} {name} counted only {count}, too few to wrap")
                expected[regmap.lane_counter(lane, name)] = (near + count) % WORD
        problems = [f"{regmap.BY_OFFSET[offset].name} reads {got[offset]:#x}, expected {value:#x}"
                    for offset, value in expected.items() if got[offset] != value]
        self.logger.info("measured: counters after the wrap %s",
                         {regmap.BY_OFFSET[offset].name: got[offset] for offset in expected})
        bench.check(not problems, f"{len(problems)} counters wrong after the wrap: " + "; ".join(problems))
        await env.check_final_stamp()


def every_opcode(env, tree, buffers, round_index):
    """One command of every opcode, a lone OVF_MASK and an undefined opcode, with a READ through the host
    buffers; the model gives each its completion."""
    flow = FLOWS[round_index % len(FLOWS)]
    entry = OverflowEntry(1, 40 + round_index, pack_key(Key(ctx=0x5000 + round_index)), FULL_MASK)
    env.submit([nop(), node_write(env.cfg.spare, 1, 0, EMPTY_NODE), tree.rewrite(flow), *ovf_write(1, entry),
                Command(Opcode.OVF_MASK), map_write(env.cfg.reset_live_mask), fence(), Command(0x1F)])
    buffers.command(0, READ_LEVEL_LEAF, tree.rules[flow][1], tree.rules[flow][2], round_index % 2)
    env.submit([flush(flow)])


@pyuvm.test()
class OpcodeOutputsTest(CoverTest):
    """Every opcode issued while both outputs are free, while lane 0's output is stalled and while both
    are stalled, with hits waiting in the stalled outputs, so that fences and flushes wait for them."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 89)
        await env.setup()
        buffers = ReadBuffers(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        rules = [tree.rule(flow) for flow in FLOWS]
        for round_index, stalled in enumerate(((), (0,), (0, 1))):
            start = bench.cycle + 2
            for lane in stalled:
                env.monitors[lane].pattern.stall(start, 400)
            await bench.wait(2)
            for lane in (0, 1):
                env.push_keys([key_in_rule(rng.choice(rules), rng) for _ in range(6)], lane)
            await bench.wait(8)
            every_opcode(env, tree, buffers, round_index)
            await env.wait_commands(limit=4000)
            await settle(env, 4 * env.latency)
        problems = [command for command in env.ring.history if command.written < 0]
        bench.check(not problems, f"{len(problems)} completions never written")
        await env.final_drain()
        buffers.check_counters()


@pyuvm.test()
class CompletionFullTest(CoverTest):
    """A fence held by a stalled output with more NOPs behind it than the completion buffer holds, so
    that the fetch stops on a full buffer, then the completion ring held full by the host, so that the
    block stops writing completions until CPL_HEAD moves. Every completion comes in ring order."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 97)
        await env.setup()
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        cpl = self.units(env)["cpl"][0]
        credit = Port(cpl.cpl_credit)

        env.monitors[0].pattern.stall(bench.cycle + 2, 10_000)
        await bench.wait(2)
        env.push_keys([key_in_rule(tree.rule(FLOWS[0]), rng) for _ in range(4)], 0)
        await bench.wait(40)
        first = len(env.ring.history)
        env.submit([fence()] + [nop() for _ in range(CPL_BUFFER + 24)])
        lowest = await watch_low(bench, credit, 3000)
        held = env.ring.history[first:]
        early = [command for command in held if command.written >= 0]
        self.logger.info("fence held: completion credit fell to %d, %d of %d completions written", lowest,
                         len(early), len(held))
        bench.check(lowest == 0, f"the completion credit never reached zero, lowest {lowest}")
        bench.check(not early, "completions at or behind the held fence were written while it was held")
        env.monitors[0].pattern.stalls.clear()
        await env.wait_commands(limit=8000)

        ring = env.ring
        ring.hold_cpl_head = True
        env.submit([nop() for _ in range(ring.cpl_size + 40)])
        await bench.wait_until(lambda: (ring.cpl_write_index + 1) % ring.cpl_size == ring.cpl_head_reg, 20_000,
                               "a full completion ring")
        written = ring.written
        await bench.wait(600)
        bench.check(ring.written == written, f"{ring.written - written} completions written into a full ring")
        ring.hold_cpl_head = False
        await env.wait_commands(limit=20_000)
        await env.final_drain()


async def watch_low(bench, port, cycles):
    lowest = None
    for _ in range(cycles):
        value = port.get()
        lowest = value if lowest is None else min(lowest, value)
        if lowest == 0:
            break
        await bench.wait(1)
    return lowest


ECC_TABLES = ("root", "node", "leaf", "overflow")
OVF_ENTRY = 2


@pyuvm.test()
class EccMatrixTest(CoverTest):
    """A single and then a double error in the root, a level-1 node, a leaf slot and an overflow entry,
    each read back in lane 0, read by one key in lane 1 and scrubbed in both lanes, then written clean.
    The log must hold the read-back, lookup and scrub event of each at its location and class. Last, a
    flow's counter rows planted with a single error in one bank and a double in the other are read back
    and hit, which logs both from read-back and from the statistics unit."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 101)
        await env.setup(inject=True)
        buffers = ReadBuffers(env)
        tree = PortTree(0, base_row=4)
        flow = FLOWS[0]
        entry = OverflowEntry(1, 60, pack_key(Key(ctx=0x7777)), FULL_MASK)
        await env.install(tree, FLOWS)
        await env.load(ovf_write(OVF_ENTRY, entry))
        _, leaf_row, leaf_slot = tree.rules[flow]
        places = {
            "root": (0, 0, 0, 0),
            "node": (0, 1, 0, 0),
            "leaf": (0, LEVEL_LEAF, leaf_slot, leaf_row),
            "overflow": (0, LEVEL_OVERFLOW, 0, OVF_ENTRY),
        }

        def rewrite(table, inject=None):
            if table == "root":
                return [node_write(0, 0, 0, tree.node(0, 0), inject=inject)]
            if table == "node":
                return [node_write(0, 1, 0, tree.node(1, 0), inject=inject)]
            if table == "leaf":
                return [tree.rewrite(flow, inject=inject)]
            return ovf_write(OVF_ENTRY, entry, inject=inject)

        problems = []
        for table in ECC_TABLES:
            for double in (0, 1):
                positions = [11, 29] if double else [11]
                await env.load(rewrite(table, positions))
                tree_index, level, slot, row = places[table]
                read_level = READ_LEVEL_OVERFLOW if table == "overflow" else level
                buffers.command(tree_index, read_level, row, slot, 0)
                await env.wait_commands()
                key = Key(ctx=0x7777) if table == "overflow" else key_in_rule(tree.rule(flow), rng)
                env.sources[1].push(key)
                await settle(env, 4 * env.latency)
                await env.set_scrub(1)
                await bench.wait(40 * (2 * env.latency + 8))
                await env.set_scrub(0)
                await bench.wait(4 * env.latency)
                await env.load(rewrite(table))
                await settle(env, 4 * env.latency)
                entries, dropped = await env.read_log()
                held = {item.location for item in entries}
                wanted = [Location(SOURCE_READ, double, 0, *places[table]),
                          Location(SOURCE_LOOKUP, double, 1, *places[table]),
                          Location(SOURCE_SCRUB, double, 0, *places[table]),
                          Location(SOURCE_SCRUB, double, 1, *places[table])]
                missing = [str(location) for location in wanted if location not in held]
                self.logger.info("%s %s error: log holds %s", table, "double" if double else "single",
                                 [str(location) for location in held])
                if missing or dropped:
                    problems.append(f"{table} {'double' if double else 'single'} error: no entry for "
                                    f"{missing}, {dropped} dropped")
                env.elog.reset()

        # counter rows of one flow in lane 0
        banks = counter_banks(env.dut, 0)
        bench.check(len(banks) == 2, "the counter banks of lane 0 were not found below the top")
        counted = FLOWS[5]
        env.push_keys(rule_keys(tree.rule(counted), 4, rng), 0)
        await settle(env, 4 * env.latency)
        await env.run_commands([flush(counted)])
        clean = [bank.read(counted) for bank in banks]
        banks[0].write(counted, COUNTER_CODE.inject(clean[0], [40]))
        banks[1].write(counted, COUNTER_CODE.inject(clean[1], [3, 130]))
        record = buffers.command(0, READ_LEVEL_COUNTER, counted, 0, 0)
        await env.wait_commands()
        buffers.counter_reads.remove(record)
        got = CounterRead.unpack(record.data)
        bench.check(got.classes == (CLASS_CORRECTABLE, CLASS_UNCORRECTABLE),
                    f"counter read classes {got.classes} for a single and a double error")
        env.push_keys(rule_keys(tree.rule(counted), 6, rng), 0)
        await settle(env, 4 * env.latency)
        entries, dropped = await env.read_log()
        held = {item.location for item in entries}
        wanted = [Location(source, bank, 0, 0, LEVEL_COUNTER, bank, counted)
                  for source in (SOURCE_READ, SOURCE_STATS) for bank in (0, 1)]
        missing = [str(location) for location in wanted if location not in held]
        if missing or dropped:
            problems.append(f"counter rows: no entry for {missing}, {dropped} dropped")
        bench.check(not problems, "; ".join(problems))
        await FallingEdge(env.dut.clk)
        for bank in banks:
            bank.write(counted, COUNTER_CODE.encode(0))
        await env.check_final_stamp()
