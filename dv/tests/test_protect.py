import pyuvm

from dv.model import Key, Lengths, Node, NodeKind, Rule, SlotData, node_write, slot_write
from dv.model.elog import (
    ECC_CORRECTED,
    ECC_UNCORRECTED,
    ELOG_STATUS,
    IRQ_ECC,
    LEVEL_LEAF,
    SCRUB_PERIOD,
    SOURCE_SCRUB,
    Location,
)
from dv.model.formats import EMPTY_SLOT
from dv.model.regs import BY_NAME, IRQ_STATUS, TOKEN_SHARE
from dv.model.secded import NODE_CODE, RULE_CODE
from dv.tb.axil import RegAccess
from dv.tb.ext_env import ExtTest, FlowKeys, PortTree, sample_scrub
from dv.tb.key_rate import SlotRecorder, check_windows

FLOWS = [5, 6, 7, 8, 9, 10, 11, 12]
SPARE_ROW = 9


def node_codeword(node, positions):
    return NODE_CODE.inject(NODE_CODE.encode(node.pack()), positions)


def slot_codeword(data, positions):
    if not isinstance(data, SlotData):
        data = SlotData.of_rule(data)
    return RULE_CODE.inject(RULE_CODE.encode(data.pack()), positions)


def location(source, uncorrectable, lane, place):
    tree, level, slot, row = place
    return Location(source, uncorrectable, lane, tree, level, slot, row)


async def until_corrected(env, key, limit):
    start = env.bench.cycle
    while not all(key in board.corrected for board in env.scoreboards):
        if env.bench.cycle - start > limit:
            lanes = [board.lane for board in env.scoreboards if key not in board.corrected]
            env.bench.fail(f"row {key[0]} not read corrected in lanes {lanes} within {limit} cycles")
        await env.bench.wait(100)
        env.check_answers()
    return env.bench.cycle - start


def check_log(env, entries, dropped, expect_scrub=(), forbid_scrub=(), since=0):
    problems = env.elog.check_entries(entries, dropped, expect_scrub, forbid_scrub)
    high = env.stamp_of(env.bench.cycle)
    low = env.stamp_of(since)
    for entry in entries:
        if not low - 8 <= entry.time <= high:
            problems.append(f"{entry.location}: ELOG_TIME {entry.time}, expected {low} to {high}")
    if problems:
        env.bench.fail(f"error log: {'; '.join(problems)}")


@pyuvm.test()
class ScrubSingleErrorTest(ExtTest):
    """Single-bit errors planted in a node row and a rule-slot row give error results until the scrubber
    rewrites them, once in each lane."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)
        node = tree.node(1, 0)
        rule, row, slot = tree.rules[6]
        cases = [
            ("node", node_write(0, 1, 0, node, inject=[20]), (0, 1, 0, 0), node_codeword(node, [20])),
            ("rule slot", slot_write(0, row, slot, rule, inject=[100]), (0, LEVEL_LEAF, slot, row),
             slot_codeword(rule, [100])),
        ]
        for name, command, place, codeword in cases:
            corrected, uncorrected = await env.ecc_counts()
            errors = [board.causes.get(1, 0) for board in env.scoreboards]
            start = bench.cycle
            await env.load([command])
            await bench.wait(400)
            env.check_answers()
            seen = [board.causes.get(1, 0) - before for board, before in zip(env.scoreboards, errors)]
            bench.check(all(seen), f"{name}: ECC error results by lane {seen} before the scrubber ran")

            await env.set_scrub(4)
            took = await until_corrected(env, (place, codeword), 8000)
            await env.set_scrub(0)
            await bench.wait(200)
            self.logger.info("measured: %s error corrected in both lanes %d cycles after the scrubber started",
                             name, took)
            sample_scrub("corrected")
            counts = await env.ecc_counts()
            bench.check(counts == (corrected + 2, uncorrected),
                        f"{name}: ECC_CORRECTED and ECC_UNCORRECTED read {counts}, expected "
                        f"{(corrected + 2, uncorrected)}")

            irq = await env.regs.read(IRQ_STATUS)
            bench.check(irq & IRQ_ECC, f"{name}: IRQ_STATUS {irq:#x} lacks the ECC event bit")
            await env.regs.write(IRQ_STATUS, IRQ_ECC)
            env.check_answers()
            entries, dropped = await env.read_log()
            scrub = [location(SOURCE_SCRUB, 0, lane, place) for lane in (0, 1)]
            check_log(env, entries, dropped, expect_scrub=scrub, since=start)
            for entry in entries:
                if entry.location in scrub:
                    bench.check(entry.count == 0, f"{name}: {entry.location} logged {entry.count + 1} times")
            env.elog.reset()

        await env.drain()
        await env.check_final_stamp()


@pyuvm.test()
class LeafDoubleErrorLogTest(ExtTest):
    """A double-bit error on a leaf row that keys read is logged by lookups and scrubs, never corrected,
    and cleared by a rewrite of the row."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True, scrub=2)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)
        rule, row, slot = tree.rules[7]
        place = (0, LEVEL_LEAF, slot, row)
        start = bench.cycle
        await env.load([slot_write(0, row, slot, rule, inject=[120, 380])])
        await bench.wait(3000)

        await env.set_scrub(0)
        await env.drain()
        await bench.wait(200)
        env.check_answers()
        errors = [board.causes.get(1, 0) for board in env.scoreboards]
        bench.check(all(errors), f"ECC error results by lane {errors}")
        corrected, uncorrected = await env.ecc_counts()
        entries, dropped = await env.read_log()
        scrub = [location(SOURCE_SCRUB, 1, lane, place) for lane in (0, 1)]
        check_log(env, entries, dropped, expect_scrub=scrub, since=start)
        bench.check(corrected == 0, f"ECC_CORRECTED reads {corrected} with only a double error planted")
        events = sum(entry.count + 1 for entry in entries if entry.location.uncorrectable)
        bench.check(uncorrected == events, f"ECC_UNCORRECTED reads {uncorrected}, the log holds {events} events")
        passes = [entry.count + 1 for entry in entries if entry.location in scrub]
        bench.check(all(count >= 2 for count in passes), f"scrub reads that found the row, by lane: {passes}")
        env.elog.reset()

        # a clean rewrite ends the error, and a later scrub pass finds nothing
        await env.load([slot_write(0, row, slot, rule)])
        await env.set_scrub(2)
        env.keys([rule], rate=0.3)
        await bench.wait(1500)
        await env.set_scrub(0)
        await env.drain()
        await bench.wait(200)
        entries, dropped = await env.read_log()
        bench.check(not entries and not dropped,
                    f"error log holds {[str(entry.location) for entry in entries]} after the rewrite")
        counts = await env.ecc_counts()
        bench.check(counts == (0, uncorrected), f"ECC counts {counts} after the rewrite")
        await env.check_final_stamp()


# Plants a single-bit error in one rule slot and rewrites the slot with another flow `filler` tokens
# later, over and over, while the scrubber runs. Every plant has its own codeword. The scoreboard fails
# on any key that sees a flow that neither the model nor a scrub of the planted codeword gives, which is
# what a scrub write landing after the rewrite would show.
async def scrub_race(test, env, cycles, key_rate, fillers, maint=None):
    bench = env.bench
    await env.setup(inject=True, scrub=1, maint=maint)
    tree = PortTree(0, base_row=4)
    await env.install(tree, FLOWS)
    rule, row, slot = tree.rules[5]
    pool = [5, 13, 17, 21]
    spare = env.cfg.spare
    if key_rate >= 1.0:
        env.keys([tree.rule(flow) for flow in FLOWS], rate=1.0)
    else:
        env.keys([rule], rate=key_rate)

    end = bench.cycle + cycles
    index = 0
    planted = 0
    while bench.cycle < end:
        first, second = pool[index % len(pool)], pool[(index + 1) % len(pool)]
        position = 40 + index % 340
        commands = [slot_write(0, row, slot, Rule(first, rule.value, rule.lengths), inject=[position])]
        commands += [slot_write(spare, SPARE_ROW, (index + k) % 8, Rule(first + k, Key(src_port=k), Lengths()))
                     for k in range(fillers)]
        commands.append(slot_write(0, row, slot, Rule(second, rule.value, rule.lengths)))
        env.submit(commands)
        planted += 1
        index += 1
        while env.ring.outstanding > 24:
            await bench.wait(4)

    # two more scrub passes over the last rewrite, then keys on the row in both lanes
    await env.wait_commands()
    await bench.wait(2000)
    await env.set_scrub(0)
    await env.drain()
    await bench.wait(200)
    for lane in (0, 1):
        env.sources[lane].make_key = FlowKeys([rule])
        for _ in range(16):
            env.sources[lane].push(*FlowKeys([rule])(env.rng))
    await env.drain()

    env.check_answers()
    corrected, _ = await env.ecc_counts()
    entries, dropped = await env.read_log()
    place = (0, LEVEL_LEAF, slot, row)
    found = sum(entry.count + 1 for entry in entries
                if entry.location.source == SOURCE_SCRUB and entry.location.place() == place)
    cancelled = found - corrected
    test.logger.info("measured: %d plants, %d scrub reads found the row, %d corrected, %d cancelled",
                     planted, found, corrected, cancelled)
    bench.check(dropped == 0, f"{dropped} error events dropped")
    bench.check(cancelled >= 0, f"{corrected} corrections for {found} scrub findings")
    if corrected:
        sample_scrub("corrected")
    if cancelled:
        sample_scrub("cancelled")
    return found, corrected, cancelled


@pyuvm.test()
class ScrubDuringReadTest(ExtTest):
    """A rewrite of a row admitted while the scrub read of that row is in flight cancels the correction,
    so the rewrite stays in both lanes."""

    budget = 40_000

    async def scenario(self, env):
        found, corrected, cancelled = await scrub_race(self, env, 5000, key_rate=0.1, fillers=6)
        env.bench.check(cancelled > 0, f"no correction was cancelled ({found} findings, {corrected} corrected)")
        await env.check_final_stamp()


@pyuvm.test()
class ScrubBeforeWriteTest(ExtTest):
    """A rewrite admitted after the scrub read has returned and before the scrub write, which keys and
    tokens in every slot hold off, cancels the correction."""

    budget = 50_000

    async def scenario(self, env):
        found, corrected, cancelled = await scrub_race(self, env, 7000, key_rate=1.0, fillers=5)
        env.bench.check(cancelled > 0, f"no correction was cancelled ({found} findings, {corrected} corrected)")
        await env.check_final_stamp()


@pyuvm.test()
class ScrubOtherRowTest(ExtTest):
    """Writes to another row index while a row is scrubbed leave the correction in place."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True)
        tree = PortTree(0, base_row=4)
        other = PortTree(1, base_row=8)
        await env.install(tree, FLOWS)
        await env.install(other, [41, 45])
        rule, row, slot = tree.rules[5]
        moving, other_row, other_slot = other.rules[41]
        place = (0, LEVEL_LEAF, slot, row)
        codeword = slot_codeword(rule, [250])
        await env.load([slot_write(0, row, slot, rule, inject=[250])])
        env.keys([rule, moving], rate=0.2)

        await env.set_scrub(1)
        end = bench.cycle + 3000
        index = 0
        while bench.cycle < end:
            flow = (41, 42, 43, 44)[index % 4]
            env.submit([slot_write(1, other_row, other_slot, Rule(flow, moving.value, moving.lengths))])
            index += 1
            await bench.wait(3)
            while env.ring.outstanding > 16:
                await bench.wait(4)
        await env.wait_commands()
        await until_corrected(env, (place, codeword), 4000)
        await env.set_scrub(0)
        await env.drain()
        await bench.wait(200)

        counts = await env.ecc_counts()
        bench.check(counts == (2, 0), f"ECC_CORRECTED and ECC_UNCORRECTED read {counts}, expected (2, 0)")
        sample_scrub("corrected")
        entries, dropped = await env.read_log()
        scrub = [location(SOURCE_SCRUB, 0, lane, place) for lane in (0, 1)]
        check_log(env, entries, dropped, expect_scrub=scrub)
        self.logger.info("%d writes to leaf row %d while row %d was scrubbed", index, other_row, row)
        await env.check_final_stamp()


@pyuvm.test()
class HotRowErrorTest(ExtTest):
    """A lasting double error on a leaf row that keys read in every cycle, and a single error at the same
    row index in another tree, which the scrubber corrects while the log merges the repeats."""

    budget = 50_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True, scrub=1, maint=2)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        rule, row, slot = tree.rules[6]
        hot = (0, LEVEL_LEAF, slot, row)
        single = (1, LEVEL_LEAF, 2, row)
        single_codeword = slot_codeword(EMPTY_SLOT, [5])
        start = bench.cycle
        await env.load([slot_write(0, row, slot, rule, inject=[100, 200]),
                        slot_write(1, row, 2, EMPTY_SLOT, inject=[5])])
        env.keys([tree.rule(6), tree.rule(10)], rate=1.0)
        await bench.wait(6000)

        await env.set_scrub(0)
        await env.drain()
        await bench.wait(200)
        env.check_answers()
        corrected, uncorrected = await env.ecc_counts()
        entries, dropped = await env.read_log()
        self.logger.info("measured: %d log entries, %s", len(entries),
                         ", ".join(f"{entry.location} x{entry.count + 1}" for entry in entries))
        expected = [location(SOURCE_SCRUB, 1, lane, hot) for lane in (0, 1)]
        expected += [location(SOURCE_SCRUB, 0, lane, single) for lane in (0, 1)]
        check_log(env, entries, dropped, expect_scrub=expected, since=start)
        bench.check(len(entries) <= 6, f"{len(entries)} log entries for two rows")
        bench.check(corrected == 2, f"ECC_CORRECTED reads {corrected}, expected one correction per lane")
        events = sum(entry.count + 1 for entry in entries if entry.location.uncorrectable)
        bench.check(uncorrected == events, f"ECC_UNCORRECTED reads {uncorrected}, the log holds {events} events")
        lookups = sum(count for location_, count in env.elog.lookups.items())
        bench.check(lookups > 4000, f"only {lookups} lookups found the hot row")
        env.elog.reset()

        # the corrected row is now put on a key path in tree 1, with the scrubber stopped
        probe = Rule(50, Key(src_port=0x4242), Lengths(src_port=16))
        await env.load([slot_write(1, row, 0, probe), node_write(1, 0, 0, Node(NodeKind.LEAF, 0, 0, row))])
        env.keys([probe], rate=0.5)
        await bench.wait(300)
        await env.drain()
        env.check_answers()
        for board in env.scoreboards:
            bench.check((single, single_codeword) in board.corrected,
                        f"lane {board.lane}: the single error in tree 1 was not corrected")
        await env.check_final_stamp()


@pyuvm.test()
class MaintenanceProgressTest(ExtTest):
    """Hits in every cycle of both lanes and a full command ring: the sweep keeps exporting, a planted
    single-bit error is corrected, and every window of W cycles holds at least 7W/8 - B - 1 keys."""

    budget = 60_000
    span = 6000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True, scrub=1, sweep=1, maint=2)
        share = await env.regs.read(TOKEN_SHARE)
        bench.check(share == 8, f"TOKEN_SHARE reads {share}, the bound takes N = 8")
        batch = env.cfg.max_batch
        tree = PortTree(0, base_row=4)
        flows = [40 + index for index in range(8)]
        await env.install(tree, [1] + flows)
        place = (1, LEVEL_LEAF, 1, 3)
        await env.load([slot_write(1, 3, 1, EMPTY_SLOT, inject=[9])])
        await env.after_marker(tree.rule(1), 20_000)
        env.keys([tree.rule(flow) for flow in flows], rate=1.0)
        spare = env.cfg.spare
        writes = (slot_write(spare, 10 + (i // 8) % 16, i % 8, Rule(i % 64 + 100, Key(), Lengths()))
                  for i in range(100_000))

        await bench.wait(200)
        start = bench.cycle
        recorder = SlotRecorder(env, start, start + self.span)
        records = env.export.written
        while not recorder.done:
            room = 40 - env.ring.outstanding
            if room > 0:
                env.submit([next(writes) for _ in range(room)])
            await bench.wait(16)
        exported = env.export.written - records
        corrected = (await env.ecc_counts())[0]

        # the keys of the span are answered LAT cycles later, and their stamps count the tokens
        await bench.wait(env.latency + 8)
        results = []
        for lane, board in enumerate(env.scoreboards):
            whole, later, tightest, checked, failing, failure, holes = check_windows(recorder, lane, board,
                                                                                     share, batch)
            results.append((lane, whole, failing, failure, holes))
            self.logger.info("measured: %s", whole.describe())
            self.logger.info("measured: %s", later.describe())
            self.logger.info("measured: %d windows of a multiple of %d cycles, %d below the bound, the tightest "
                             "%s", checked, share, failing, tightest.describe())
            if failure:
                self.logger.info("measured: %d windows below the bound, the shortest %s", failing, failure.describe())
            if holes:
                self.logger.info("lane %d: no key offered, or the output stalled, in %d cycles of the span, "
                                 "first %s", lane, len(holes), holes[:8])
        self.logger.info("measured: %d records and %d corrections in %d cycles", exported, corrected, self.span)
        bench.check(exported >= len(flows), f"{exported} export records in {self.span} cycles of saturated hits")
        bench.check(corrected == 2, f"ECC_CORRECTED reads {corrected}, the planted error was not corrected")

        await env.wait_commands(limit=20_000)
        await env.set_scrub(0)
        await env.final_drain(slack=64)
        entries, dropped = await env.read_log()
        check_log(env, entries, dropped, expect_scrub=[location(SOURCE_SCRUB, 0, lane, place) for lane in (0, 1)])

        # the bound holds only with a key offered in every cycle and the output ready
        for lane, whole, failing, failure, holes in results:
            bench.check(whole.cycles == self.span, f"lane {lane}: {whole.cycles} cycles recorded of {self.span}")
            bench.check(not holes, f"lane {lane}: no key offered, or the output stalled, in cycles {holes[:8]}")
            if failing:
                bench.fail(f"{failing} windows below 7W/8 - B - 1 keys, the shortest {failure.describe()}")
        await env.check_final_stamp()


@pyuvm.test()
class ScrubResetTest(ExtTest):
    """Reset while the scrubber logs a double error under traffic, with a register access, a doorbell and
    keys in the first cycle after it, then a scrub correction from a clean start."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True, scrub=1)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        rules = [tree.rule(flow) for flow in FLOWS]
        rule, row, slot = tree.rules[8]
        await env.load([slot_write(0, row, slot, rule, inject=[60, 61])])
        env.keys(rules, rate=0.5)
        await bench.wait(700)
        status = await env.regs.read(ELOG_STATUS)
        bench.check(status & 0x1F, "nothing logged before the reset")

        _, release, released = bench.schedule_reset(12)
        await bench.wait_until(lambda: bench.in_reset, 4, "reset assertion")
        env.ring.prepare()
        env.export._reset_state()
        env.mem.write(env.export.base, bytes(env.export.size * 32))
        reads = [env.regs.post(RegAccess(False, addr, start=release))
                 for addr in (SCRUB_PERIOD, ECC_CORRECTED, ECC_UNCORRECTED, ELOG_STATUS)]
        accesses = env.export.configure_accesses()
        for access in accesses:
            access.start = release
            env.regs.post(access)
        for access in env.ring.configure_accesses(start=release):
            env.regs.post(access)
        await released.wait()
        env.ring.enabled = True
        env.export.enabled = True
        env.submit(tree.node_commands())
        for lane in (0, 1):
            env.sources[lane].push(*FlowKeys(rules)(env.rng))
        for access in reads:
            await access.done.wait()
        bench.check(reads[0].issued == release, f"first register access issued in cycle {reads[0].issued}")
        values = [access.data for access in reads]
        expected = [BY_NAME["SCRUB_PERIOD"].reset_value(env.cfg), 0, 0, 0]
        bench.check(values == expected, f"SCRUB_PERIOD, ECC counts and ELOG_STATUS read {values} after reset, "
                                        f"expected {expected}")
        await env.wait_init()

        # tables are clean after reset, so keys miss until the rules are back
        env.submit([slot_write(0, leaf, place, rule) for rule, leaf, place in tree.rules.values()])
        await env.wait_commands()
        await bench.wait(300)
        node = tree.node(1, 1)
        codeword = node_codeword(node, [33])
        await env.load([node_write(0, 1, 1, node, inject=[33])])
        await env.set_scrub(3)
        await until_corrected(env, ((0, 1, 0, 1), codeword), 8000)
        await env.set_scrub(0)
        await bench.wait(200)
        counts = await env.ecc_counts()
        bench.check(counts == (2, 0), f"ECC counts {counts} after reset and one planted single error")
        await env.drain()
        await env.check_final_stamp()


@pyuvm.test()
class ErrorLogFullTest(ExtTest):
    """Double errors in more rows than the log holds: the log keeps sixteen entries and their repeats,
    counts every other event as dropped, and ECC_UNCORRECTED counts them all."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True, irq=IRQ_ECC)
        rows = list(range(10))
        await env.load([slot_write(1, row, 0, EMPTY_SLOT, inject=[3, 7]) for row in rows])
        await env.set_scrub(1)
        await bench.wait(3000)
        await env.set_scrub(0)
        await bench.wait(200)
        bench.check(env.irq.level, "irq low with the ECC event bit enabled")

        uncorrected = await env.regs.read(ECC_UNCORRECTED)
        entries, dropped = await env.read_log()
        places = {(1, LEVEL_LEAF, 0, row) for row in rows}
        stray = [str(entry.location) for entry in entries
                 if entry.location.source != SOURCE_SCRUB or not entry.location.uncorrectable
                 or entry.location.place() not in places]
        events = sum(entry.count + 1 for entry in entries)
        self.logger.info("measured: %d entries holding %d events, %d dropped, ECC_UNCORRECTED %d",
                         len(entries), events, dropped, uncorrected)
        bench.check(not stray, f"unexpected log entries {stray}")
        bench.check(len(entries) == 16, f"{len(entries)} entries held, the log holds 16")
        bench.check(dropped >= 4, f"{dropped} events dropped for 20 locations in a log of 16")
        bench.check(all(entry.count >= 1 for entry in entries), "an entry was never repeated over several passes")
        bench.check(uncorrected == events + dropped,
                    f"ECC_UNCORRECTED reads {uncorrected}, the log held {events} events and dropped {dropped}")
        await env.check_final_stamp()


@pyuvm.test()
class RootRecoveryTest(ExtTest):
    """A single-bit error in a tree's root, which every key reads, with the scrubber stopped and then
    with a long scrub period: keys in both lanes recover within a few maintenance opportunities."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup(inject=True)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)
        root = tree.node(0, 0)
        share = 8
        maint = 8
        bound = 4 * maint * (share + 1) + 2 * env.cfg.max_batch + 2 * env.latency + 8
        for period, position in ((0, 30), (100_000, 44)):
            await env.set_scrub(period)
            corrected, _ = await env.ecc_counts()
            place, codeword = (0, 0, 0, 0), node_codeword(root, [position])
            await env.load([node_write(0, 0, 0, root, inject=[position])])
            took = await until_corrected(env, (place, codeword), 4000)
            # the first error result leaves LAT cycles after its key, and no later key may err past the bound
            key = (place, codeword)
            recovery = [board.last_error[key] - board.first_error[key] - env.latency for board in env.scoreboards]
            self.logger.info("measured: SCRUB_PERIOD %d, last key with the error admitted %s cycles after the "
                             "first error result, by lane, bound %d", period, recovery, bound)
            bench.check(all(cycles <= bound for cycles in recovery),
                        f"SCRUB_PERIOD {period}: keys met the error {recovery} cycles after the first error "
                        f"result, bound {bound}")
            counts = await env.ecc_counts()
            bench.check(counts[0] == corrected + 2, f"SCRUB_PERIOD {period}: ECC_CORRECTED {counts[0]}, "
                                                   f"expected {corrected + 2}")
            await env.read_log()
            env.elog.reset()
        await env.set_scrub(0)
        await env.drain()
        await env.check_final_stamp()
