import random

import pyuvm

from dv.builder import Builder
from dv.gen.mixes import generate
from dv.model import CmdStatus, Key, Lengths, Node, NodeKind, OverflowEntry, Rule, SlotData
from dv.model import fence, flush, map_write, node_write, nop, ovf_write, slot_write
from dv.model import regs as regmap
from dv.model.elog import ECC_UNCORRECTED, IRQ_ECC, SOURCE_READ
from dv.model.formats import pack_key
from dv.model.secded import RULE_CODE
from dv.model.readback import (CLASS_CORRECTABLE, CLASS_UNCORRECTABLE, COUNTER_CODE, READ_BYTES, CounterRead,
                               counter_event, read_size, split_image)
from dv.model.validate import READ_LEVEL_COUNTER, READ_LEVEL_LEAF, READ_LEVEL_MAP, READ_LEVEL_OVERFLOW
from dv.tb.axil import RegAccess
from dv.tb.ext_env import ExtTest, PortTree, counter_banks
from dv.tb.readback import ReadBuffers
from dv.tb.stream import ReadyPattern
from dv.tb.traffic import RuleKeys

FLOWS = [5, 6, 7, 8, 9, 10, 11, 12]
HOT_FLOWS = 3


def chained(command):
    command.chain = 1
    return command


class ReadTest(ExtTest):
    budget = 60_000

    async def begin(self, env, base=0x100000, **setup):
        await env.setup(**setup)
        self.buffers = ReadBuffers(env, base=base)
        return self.buffers

    async def finish(self, env):
        buffers = self.buffers
        await env.drain(limit=8000)
        left = buffers.outstanding()
        env.bench.check(not left, f"{len(left)} reads never completed, first {left[0].name() if left else ''}")
        buffers.check_counters()
        await env.check_final_stamp()
        self.logger.info("reads checked by kind: %s", buffers.summary())

    # read-back entries, exact repeats
    async def check_read_log(self, env, expected, others=False):
        entries, dropped = await env.read_log()
        held = {entry.location: entry.count for entry in entries
                if not others or entry.location.source == SOURCE_READ}
        problems = [f"{dropped} events dropped"] if dropped else []
        for location, events in expected.items():
            if location not in held:
                problems.append(f"no entry for {events} events at {location}")
            elif held[location] != events - 1:
                problems.append(f"{location}: repeat count {held[location]}, {events} reads")
        for location in held:
            if location not in expected:
                problems.append(f"entry for {location}, which no read gave")

        # an entry's time is two cycles after its first event, which comes before the read's data write
        times = {entry.location: entry.time for entry in entries}
        for location, record in self.buffers.first_reads.items():
            if location in held:
                low, high = env.stamp_of(record.submitted), env.stamp_of(min(cycle for _, cycle in
                                                                               record.bursts.values())) + 2
                if not low <= times[location] <= high:
                    problems.append(f"{location}: ELOG_TIME {times[location]}, the first read ran from {low} "
                                    f"to {high}")
        if problems:
            env.bench.fail("error log: " + "; ".join(problems))
        return entries


def every_kind(cfg, builder, rng, hot):
    """One read target (tree, level, row, slot) of every table kind, rows that hold data where there are any."""
    live = [tree for tree in builder.live_trees() if builder.images[tree].nodes]
    tree = rng.choice(live)
    image = builder.images[tree]
    targets = [(tree, 0, 0, 0)]
    for level in range(1, cfg.levels + 1):
        rows = [row for (at, row) in image.nodes if at == level]
        targets.append((tree, level, rng.choice(rows) if rows else rng.randrange(cfg.rows(level)), 0))
    slot_tree, row, slot = rng.choice(sorted(builder.location.values()))
    targets.append((slot_tree, READ_LEVEL_LEAF, row, slot))
    targets.append((rng.randrange(16), READ_LEVEL_COUNTER, rng.choice(hot).flow, rng.randrange(8)))
    targets.append((rng.randrange(16), READ_LEVEL_MAP, 0, 0))
    targets.append((0, READ_LEVEL_OVERFLOW, rng.randrange(cfg.ovf_entries), 0))
    return targets


@pyuvm.test()
class ReadEveryTableTest(ReadTest):
    """Reads of the root, every node level, a rule slot, a flow's counters, the tree map and an overflow
    entry in both lanes, among keys, flow rewrites, tree-map writes and flushes, each checked at its token."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        rng = random.Random(env.seed * 3 + 1)
        buffers = await self.begin(env)
        builder = Builder(cfg)
        result = builder.build(generate("fw", 5, 160, max_flows=cfg.flows).rules)
        await env.load(result.commands)
        placed = [entry[0] for entry in result.placed]
        bench.check(len(placed) > 60, f"only {len(placed)} rules placed")
        hot = rng.sample(placed, HOT_FLOWS)

        env.sources[0].make_key = RuleKeys(placed, hit_ratio=0.4, focus=hot, focus_ratio=0.5)
        env.sources[0].saturate = True
        env.sources[1].make_key = RuleKeys(placed, hit_ratio=0.4, focus=hot, focus_ratio=0.5)
        env.sources[1].rate = 0.7
        env.monitors[1].pattern = ReadyPattern(env.seed, probability=0.9)

        spare_live = cfg.reset_live_mask | 1 << cfg.spare
        rules = list(placed)
        for round_index in range(12):
            for _ in range(2):
                index = rng.randrange(len(rules))
                old = rules[index]
                moved = Rule(rng.randrange(1, cfg.flows), old.value, old.lengths)
                if moved in builder.rule_id:
                    continue
                rules[index] = moved
                if old in hot:
                    hot[hot.index(old)] = moved
                update = builder.rewrite(old, moved)
                env.submit(update.commands)
                tree, row, slot = update.location
                buffers.command(tree, READ_LEVEL_LEAF, row, slot, rng.randrange(2))
            commands = []
            if round_index % 3 == 1:
                commands.append(map_write(spare_live if round_index % 2 else cfg.reset_live_mask))
            if round_index % 4 == 3:
                commands.append(flush(rng.choice(hot).flow))
            env.submit(commands)
            for lane in (0, 1):
                for tree, level, row, slot in every_kind(cfg, builder, rng, hot):
                    buffers.command(tree, level, row, slot, lane, odd=rng.random() < 0.5)
            await bench.wait(rng.randrange(50, 250))
            if round_index == 6:
                env.monitors[0].pattern.stall(bench.cycle + 10, 120)
            env.sources[0].make_key.focus = hot
            env.sources[1].make_key.focus = hot

        await env.wait_commands(limit=20_000)
        await self.finish(env)
        await env.final_drain()
        kinds = buffers.checked
        bench.check(all(kinds[level] >= 24 for level in range(cfg.levels + 1)) and kinds[READ_LEVEL_COUNTER] >= 24,
                    f"reads checked by kind: {buffers.summary()}")


@pyuvm.test()
class ReadRandomTest(ReadTest):
    """Random steps of reads, single writes, batches with reads beside them, failing batches that a READ
    ends, fences, flushes, tree-map writes, failed data writes and a held completion ring, on a write
    channel that throttles and takes addresses only once data waits, into buffers above 2^63."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        rng = random.Random(env.seed * 5 + 7)
        buffers = await self.begin(env, base=0xF3C5_A001_2340_0000)
        builder = Builder(cfg)
        result = builder.build(generate("acl", 7, 120, max_flows=cfg.flows).rules)
        await env.load(result.commands)
        rules = [entry[0] for entry in result.placed]
        hot = rng.sample(rules, HOT_FLOWS)
        for lane, source in enumerate(env.sources):
            source.make_key = RuleKeys(rules, hit_ratio=0.5, focus=hot, focus_ratio=0.3)
            source.rate = (1.0, 0.6)[lane]
            source.saturate = lane == 0
            env.monitors[lane].pattern = ReadyPattern(env.seed + lane, probability=0.92)
        env.mem.aw_ready_p = 0.7
        env.mem.w_ready_p = 0.8
        env.mem.aw_after_w = True

        def random_read(failing=False):
            tree, level, row, slot = rng.choice(every_kind(cfg, builder, rng, hot))
            parts = (rng.randrange(read_size(level) // READ_BYTES),) if failing else ()
            return buffers.command(tree, level, row, slot, rng.randrange(2), write_error=parts,
                                   odd=rng.random() < 0.5)

        def rewrite():
            index = rng.randrange(len(rules))
            old = rules[index]
            moved = Rule(rng.randrange(1, cfg.flows), old.value, old.lengths)
            if moved in builder.rule_id:
                return []
            rules[index] = moved
            if old in hot:
                hot[hot.index(old)] = moved
            return builder.rewrite(old, moved).commands

        spare_live = cfg.reset_live_mask | 1 << cfg.spare
        steps = {"read": 0, "write": 0, "batch": 0, "failing": 0, "fence": 0, "flush": 0, "map": 0, "error": 0,
                 "held": 0}
        for _ in range(140):
            kind = rng.choices(list(steps), weights=(6, 4, 4, 2, 1, 1, 1, 1, 1))[0]
            steps[kind] += 1
            if kind == "read":
                for _ in range(rng.randint(1, 4)):
                    random_read()
            elif kind == "write":
                env.submit(rewrite())
                if rng.random() < 0.5:
                    random_read()
            elif kind == "batch":
                batch = [command for _ in range(rng.randint(2, 6)) for command in rewrite()]
                for command in batch[:-1]:
                    command.chain = 1
                random_read()
                env.submit(batch)
                random_read()
            elif kind == "failing":
                tree, row, slot = rng.choice(sorted(builder.location.values()))
                bait = Rule(rng.randrange(1, cfg.flows), Key(), Lengths())
                env.submit([chained(slot_write(tree, row, slot, bait)) for _ in range(rng.randint(1, 3))])
                random_read()
            elif kind == "fence":
                env.submit([fence()])
            elif kind == "flush":
                env.submit([flush(rng.choice(hot).flow)])
            elif kind == "map":
                env.submit([map_write(spare_live if rng.random() < 0.5 else cfg.reset_live_mask)])
            elif kind == "error":
                random_read(failing=True)
            else:
                env.ring.hold_cpl_head = True
                await bench.wait(rng.randrange(100, 400))
                env.ring.hold_cpl_head = False
            if rng.random() < 0.1:
                env.monitors[rng.randrange(2)].pattern.stall(bench.cycle + 3, rng.randrange(20, 200))
            await bench.wait(rng.randrange(0, 60))

        await env.wait_commands(limit=30_000)
        self.logger.info("steps: %s", steps)
        await self.finish(env)
        await env.final_drain()


@pyuvm.test()
class ReadBesideBatchTest(ReadTest):
    """Reads right before and right after a batch, in each lane, see none and all of it. Every table kind
    takes the places next to a batch in turn: a rule slot, the tree map, a flow's counters, the spare's
    root and a node, and an overflow entry, all of which the batch rewrites."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        spare = cfg.spare
        buffers = await self.begin(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=1.0)

        next_flow = 40
        pairs = []
        for round_index in range(12):
            lane = round_index % 2
            row = tree.leaf_row(round_index % 4)
            flows = [flow for flow, (_, at, _) in tree.rules.items() if at == row]
            _, _, slot = tree.rules[flows[0]]
            node_row = round_index % 4
            entry_index = 8 + round_index % 4

            # no key reaches the spare's node or matches the overflow entry, so only the flows change answers
            batch = [chained(tree.rewrite(old, next_flow + index)) for index, old in enumerate(flows)]
            next_flow += len(flows)
            batch.append(chained(map_write(cfg.reset_live_mask ^ (1 - round_index % 2) << spare)))
            batch.append(chained(node_write(spare, 0, 0, Node(NodeKind.LEAF, 0, 0, round_index))))
            batch.append(chained(node_write(spare, 2, node_row, Node(NodeKind.SPLIT_LEAF, 9, 100 + round_index, 10))))
            entry = OverflowEntry(1, 300 + round_index, pack_key(Key(src_port=0x3000 + round_index)),
                                  pack_key(Key(src_port=0xFFFF)))
            overflow = ovf_write(entry_index, entry, chain=1)
            batch += overflow
            batch.append(map_write(cfg.reset_live_mask ^ (round_index % 2) << spare))

            kinds = [(0, READ_LEVEL_LEAF, row, slot), (0, READ_LEVEL_MAP, 0, 0),
                     (0, READ_LEVEL_COUNTER, flows[0], 0), (spare, 0, 0, 0), (spare, 2, node_row, 0),
                     (0, READ_LEVEL_OVERFLOW, entry_index, 0)]
            turn = round_index % len(kinds)
            kinds = kinds[turn + 1:] + kinds[:turn + 1]
            before = [buffers.command(*place, lane) for place in kinds]
            env.submit(batch)
            after = [buffers.command(*place, lane) for place in reversed(kinds)]
            buffers.command(*kinds[-1], 1 - lane)
            pairs.append((before[-1], after[0]))
            if round_index == 5:
                env.monitors[lane].pattern.stall(bench.cycle + 5, 150)
            await bench.wait(300)

        await env.wait_commands(limit=20_000)
        await self.finish(env)
        for first, second in pairs:
            bench.check(second.expected.position == first.expected.position + len(batch),
                        f"{first.name()} and {second.name()} are not next to one batch")
            if first.level != READ_LEVEL_COUNTER:
                bench.check(first.data != second.data, f"{first.name()} and the read after the batch agree")
        await env.final_drain()


@pyuvm.test()
class ReadCounterTest(ReadTest):
    """Counter reads right before and right after each FLUSH of a flow, in both lanes, while keys of
    other flows take every slot of both lanes, so that each read waits for gaps in the banks."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 53)
        buffers = await self.begin(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = FLOWS[4]
        busy = [tree.rule(other) for other in FLOWS if other != flow]
        env.keys(busy + [tree.rule(flow)] * 3, rate=1.0)
        await bench.wait(300)

        reads = []
        for round_index in range(6):
            lane = round_index % 2
            reads.append(buffers.command(0, READ_LEVEL_COUNTER, flow, 0, lane))
            env.submit([flush(flow)])
            reads += [buffers.command(0, READ_LEVEL_COUNTER, flow, 0, each) for each in (lane, 1 - lane)]
            start = bench.cycle
            await bench.wait_until(lambda: all(record.done for record in reads), 6000, "the counter reads")
            self.logger.info("round %d: reads done %d cycles after the flush was submitted", round_index,
                             bench.cycle - start)
            await bench.wait(rng.randrange(50, 300))
        await env.wait_commands(limit=20_000)
        await self.finish(env)
        await env.final_drain()
        bench.check(buffers.checked[READ_LEVEL_COUNTER] == len(reads), f"reads checked: {buffers.summary()}")


@pyuvm.test()
class ReadStallTest(ReadTest):
    """Reads are no barriers: with both outputs stalled and their result buffers full, reads of every kind
    complete before the stall ends, and counter reads already count the hits held in the buffers."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        buffers = await self.begin(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS[:2]], rate=1.0)
        await bench.wait(200)

        start = bench.cycle + 5
        end = start + 800
        for monitor in env.monitors:
            monitor.pattern.stall(start, end - start)
        await bench.wait(100)
        held = [board.outstanding for board in env.scoreboards]
        reads = []
        for lane in (0, 1):
            for place in ((0, 0, 0, 0), (0, 1, 0, 0), (0, READ_LEVEL_LEAF, 4, 0), (0, READ_LEVEL_MAP, 0, 0),
                          (0, READ_LEVEL_OVERFLOW, 1, 0)):
                reads.append(buffers.command(*place, lane))
            for flow in FLOWS[:2]:
                reads.append(buffers.command(0, READ_LEVEL_COUNTER, flow, 0, lane))
        env.submit([tree.rewrite(FLOWS[3], 33)])
        await bench.wait_until(lambda: all(record.done for record in reads), end - bench.cycle - 10,
                               "completion of every read during the stall")
        bench.check(all(count >= env.latency for count in held), f"results held in the outputs: {held}")
        bench.check(all(record.expected.completed < end for record in reads), "a read completed after the stall")
        await self.finish(env)
        await env.final_drain()


@pyuvm.test()
class ReadErrorTest(ReadTest):
    """Rows planted with single and double errors read back unchanged with their class, and each read logs a
    read-back event, while keys run on other rows of the lanes."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        buffers = await self.begin(env, inject=True)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)

        # tree 2 is live and empty, so keys stop at its root and never read these rows
        quiet = 2
        rule = Rule(900, Key(src_port=0x1234), Lengths(src_port=16))
        split = Node(NodeKind.SPLIT_LEAF, 9, 0x7FFF, 10)
        plants = [
            (node_write(quiet, 1, 1, split, inject=[12]), (quiet, 1, 1, 0), CLASS_CORRECTABLE),
            (node_write(quiet, 3, 5, split, inject=[0, 55]), (quiet, 3, 5, 0), CLASS_UNCORRECTABLE),
            (slot_write(quiet, 9, 3, rule, inject=[400]), (quiet, READ_LEVEL_LEAF, 9, 3), CLASS_CORRECTABLE),
            (slot_write(quiet, 9, 4, rule, inject=[1, 392]), (quiet, READ_LEVEL_LEAF, 9, 4), CLASS_UNCORRECTABLE),
            (slot_write(quiet, 9, 5, rule, inject=[402]), (quiet, READ_LEVEL_LEAF, 9, 5), CLASS_CORRECTABLE),
        ]
        await env.load([command for command, _, _ in plants])

        reads = []
        for command, place, found in plants:
            tree_index, level, row, slot = place
            for lane in (0, 0, 1):
                reads.append((buffers.command(tree_index, level, row, slot, lane), found))
        await env.wait_commands()
        await bench.wait(100)
        self.check_classes(env, reads)
        uncorrectable = sum(1 for record, found in reads if found == CLASS_UNCORRECTABLE)

        # live root, keys stopped
        env.stop_keys()
        await env.drain()
        root = Node(NodeKind.LEAF, 0, 0, 20)
        await env.load([node_write(1, 0, 0, root, inject=[48]), node_write(3, 0, 0, root, inject=[2, 3])])
        extra = [(buffers.command(tree_index, 0, 0, 0, lane), found)
                 for tree_index, found in ((1, CLASS_CORRECTABLE), (3, CLASS_UNCORRECTABLE)) for lane in (0, 1)]
        await env.wait_commands()
        await bench.wait(100)
        self.check_classes(env, extra)
        reads += extra
        uncorrectable += 2

        env.check_answers()
        bench.check(all(board.causes.get(1, 0) == 0 for board in env.scoreboards), "a key met a planted row")
        irq = await env.regs.read(regmap.IRQ_STATUS)
        bench.check(irq & IRQ_ECC, f"IRQ_STATUS {irq:#x} lacks the ECC event bit")
        count = await env.regs.read(ECC_UNCORRECTED)
        bench.check(count == uncorrectable, f"ECC_UNCORRECTED reads {count}, {uncorrectable} reads were uncorrectable")
        await self.check_read_log(env, buffers.events)

        # clean rewrites
        buffers.clear_events()
        await env.load([node_write(quiet, 1, 1, split), slot_write(quiet, 9, 4, rule), node_write(1, 0, 0, root),
                        node_write(3, 0, 0, Node())])
        for place in ((quiet, 1, 1, 0), (quiet, READ_LEVEL_LEAF, 9, 4), (1, 0, 0, 0)):
            for lane in (0, 1):
                buffers.command(*place, lane)
        await env.wait_commands()
        await bench.wait(100)
        await self.check_read_log(env, {})
        await self.finish(env)

    def check_classes(self, env, reads):
        for record, found in reads:
            env.bench.check(record.done and record.data, f"{record.name()} has not completed")
            _, status = split_image(record.data)
            env.bench.check(status == found, f"{record.name()}: status word {status:#x}, planted class {found}")
        for location in self.buffers.events:
            env.bench.check(location.source == SOURCE_READ, f"read-back event {location}")


@pyuvm.test()
class ReadScrubTest(ReadTest):
    """Reads of a node, a rule slot and an overflow entry with a single error while the scrubber corrects
    them: each read returns the planted codeword with its event or the corrected one, never the planted
    one again in that lane, and the reads leave the scrubber's corrections and counts alone."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 41)
        buffers = await self.begin(env, inject=True)
        buffers.scrubbing = True
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)

        quiet = 2
        rule = Rule(901, Key(src_port=0x2345), Lengths(src_port=16))
        split = Node(NodeKind.SPLIT_LEAF, 9, 0x7FFF, 12)
        places = [(quiet, 1, 1, 0), (quiet, READ_LEVEL_LEAF, 9, 3)]
        await env.load([node_write(quiet, 1, 1, split, inject=[30]), slot_write(quiet, 9, 3, rule, inject=[200])])
        for index in range(70):
            if index == 12:
                await env.set_scrub(6)
            place = rng.choice(places)
            buffers.command(*place, rng.randrange(2))
            await bench.wait(rng.randrange(10, 60))
        await env.set_scrub(0)
        await env.wait_commands()
        await bench.wait(200)

        last = [buffers.command(*place, lane) for place in places for lane in (0, 1)]
        await env.wait_commands()
        await bench.wait(100)
        for record in last:
            _, status = split_image(record.data)
            bench.check(status == 0, f"{record.name()}: status word {status:#x} after the scrubber ran")
        self.logger.info("reads checked by kind: %s", buffers.summary())
        bench.check(buffers.checked["scrubbed"] >= 4 and sum(buffers.events.values()) >= 8,
                    f"reads that found the rows with and without the error: {buffers.summary()}")
        corrected, _ = await env.ecc_counts()
        bench.check(corrected == 4, f"ECC_CORRECTED reads {corrected}, two rows in two lanes")
        await self.check_read_log(env, buffers.events, others=True)

        # an overflow entry is corrected in place, and its error fails every key, so keys stop first
        buffers.clear_events()
        env.stop_keys()
        await env.drain()
        entry_index = 9
        entry = OverflowEntry(1, 902, pack_key(Key(src_port=0x2346)), pack_key(Key(src_port=0xFFFF)))
        await env.load(ovf_write(entry_index, entry, inject=[500]))
        scrubbed = buffers.checked["scrubbed"]
        for index in range(30):
            if index == 6:
                await env.set_scrub(6)
            buffers.command(0, READ_LEVEL_OVERFLOW, entry_index, 0, rng.randrange(2))
            await bench.wait(rng.randrange(10, 60))
        await env.set_scrub(0)
        last = [buffers.command(0, READ_LEVEL_OVERFLOW, entry_index, 0, lane) for lane in (0, 1)]
        await env.wait_commands()
        await bench.wait(100)
        for record in last:
            _, status = split_image(record.data)
            bench.check(status == 0, f"{record.name()}: status word {status:#x} after the scrubber ran")
        bench.check(buffers.checked["scrubbed"] - scrubbed >= 2 and buffers.events,
                    f"overflow reads with and without the error: {buffers.summary()}")
        corrected, _ = await env.ecc_counts()
        bench.check(corrected == 6, f"ECC_CORRECTED reads {corrected}, the overflow entry corrected in two lanes")
        await self.check_read_log(env, buffers.events, others=True)
        await env.load(ovf_write(entry_index, entry))
        await self.finish(env)


@pyuvm.test()
class ReadLaneTest(ReadTest):
    """A rule slot with a single error that only lane 0's keys meet, so only lane 0's scrubber corrects it:
    reads named lane 0 return the corrected codeword and reads named lane 1 the planted one."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        buffers = await self.begin(env, inject=True)
        buffers.scrubbing = True
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        rule, row, slot = tree.rules[FLOWS[1]]
        await env.load([tree.rewrite(FLOWS[1], inject=[300])])
        place = (0, READ_LEVEL_LEAF, row, slot)
        codeword = RULE_CODE.inject(RULE_CODE.encode(SlotData.of_rule(rule).pack()), [300])

        env.keys([rule], rate=0.3, lanes=(0,))
        board = env.scoreboards[0]
        start = bench.cycle
        while ((0, READ_LEVEL_LEAF, slot, row), codeword) not in board.corrected:
            bench.check(bench.cycle - start < 6000, "the row was not read corrected in lane 0 within 6,000 cycles")
            await bench.wait(100)
            board.check_answers()
        env.stop_keys()
        await env.drain()
        reads = [buffers.command(*place, lane) for lane in (0, 1, 0, 1)]
        await env.wait_commands()
        statuses = [split_image(record.data)[1] for record in reads]
        bench.check(statuses == [0, CLASS_CORRECTABLE] * 2, f"status words by lane 0, 1, 0, 1: {statuses}")
        bench.check(reads[0].data != reads[1].data, "lane 0 and lane 1 returned the same codeword")
        await self.finish(env)


@pyuvm.test()
class ReadCounterErrorTest(ReadTest):
    """A flow's counter rows in lane 0, planted with a single error in bank 0 and a double error in bank 1,
    read back raw with the class of each bank, logged once per bank and read, while lane 1 reads clean."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        buffers = await self.begin(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flow = FLOWS[2]
        banks = counter_banks(env.dut, 0)
        bench.check(len(banks) == 2, "the counter banks of lane 0 were not found below the top")

        env.keys([tree.rule(flow)], rate=0.3)
        await bench.wait(600)
        env.stop_keys()
        await env.drain()
        await bench.wait(4 * env.latency)
        clean = [bank.read(flow) for bank in banks]
        planted = [COUNTER_CODE.inject(clean[0], [40]), COUNTER_CODE.inject(clean[1], [3, 130])]
        for bank, codeword in zip(banks, planted):
            bank.write(flow, codeword)

        reads = [buffers.command(0, READ_LEVEL_COUNTER, flow, 0, lane) for lane in (0, 0, 1)]
        await env.wait_commands()
        await bench.wait(100)
        for record in reads[:2]:
            got = CounterRead.unpack(record.data)
            bench.check(got.codewords == tuple(planted), f"{record.name()}: codewords {got.codewords}, planted "
                                                        f"{tuple(planted)}")
            bench.check(got.classes == (CLASS_CORRECTABLE, CLASS_UNCORRECTABLE),
                        f"{record.name()}: classes {got.classes} for a single and a double error")
        buffers.counter_reads.remove(reads[0])
        buffers.counter_reads.remove(reads[1])
        expected = {counter_event(0, flow, bank, found): 2
                    for bank, found in ((0, CLASS_CORRECTABLE), (1, CLASS_UNCORRECTABLE))}
        count = await env.regs.read(ECC_UNCORRECTED)
        bench.check(count == 2, f"ECC_UNCORRECTED reads {count}, two reads found an uncorrectable bank")
        await self.check_read_log(env, expected)

        # rows put back
        await bench.wait(1)
        for bank, codeword in zip(banks, clean):
            bank.write(flow, codeword)
        env.keys([tree.rule(flow)], rate=0.3)
        await bench.wait(300)
        for lane in (0, 1):
            buffers.command(0, READ_LEVEL_COUNTER, flow, 0, lane)
        await env.wait_commands()
        await self.check_read_log(env, {})
        await self.finish(env)
        await env.final_drain()


@pyuvm.test()
class ReadOverflowTest(ReadTest):
    """Overflow entries read back in both lanes around overflow writes, clean, with a single and with a
    double error, and 128 bytes from an address that is not 128-byte aligned."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        buffers = await self.begin(env, inject=True)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)

        rng = random.Random(env.seed + 17)
        last = cfg.ovf_entries - 1
        for index, entry_index in enumerate((0, 3, last)):
            value = pack_key(Key(src_port=0x4000 + index, ctx=rng.getrandbits(32)))
            mask = pack_key(Key(src_port=0xFFFF, ctx=0xFFFFFFFF))
            entry = OverflowEntry(1, 60 + index, value, mask)
            for lane in (0, 1):
                buffers.command(0, READ_LEVEL_OVERFLOW, entry_index, 0, lane, odd=lane == 1)
            env.submit(ovf_write(entry_index, entry))
            for lane in (0, 1):
                buffers.command(7, READ_LEVEL_OVERFLOW, entry_index, 5, lane, odd=lane == 0)
        await env.wait_commands()

        # errors make every key of the lane an error, so keys stop first
        env.stop_keys()
        await env.drain()
        planted = [(5, [650], CLASS_CORRECTABLE), (6, [3, 699], CLASS_UNCORRECTABLE), (7, [688], CLASS_CORRECTABLE)]
        for entry_index, positions, _ in planted:
            entry = OverflowEntry(1, 70 + entry_index, entry_index, (1 << 336) - 1)
            env.submit(ovf_write(entry_index, entry, inject=positions))
        reads = [(buffers.command(0, READ_LEVEL_OVERFLOW, entry_index, 0, lane), found)
                 for entry_index, _, found in planted for lane in (0, 1)]
        await env.wait_commands()
        await bench.wait(100)
        for record, found in reads:
            _, status = split_image(record.data)
            bench.check(status == found, f"{record.name()}: status word {status:#x}, planted class {found}")
        await self.check_read_log(env, buffers.events)

        buffers.clear_events()
        env.submit([item for entry_index, _, _ in planted for item in ovf_write(entry_index, OverflowEntry())])
        for entry_index, _, _ in planted:
            buffers.command(0, READ_LEVEL_OVERFLOW, entry_index, 0, entry_index % 2)
        await env.wait_commands()
        await bench.wait(100)
        await self.check_read_log(env, {})
        await self.finish(env)


@pyuvm.test()
class ReadBusErrorTest(ReadTest):
    """A data write answered with an error response completes its READ with BUS_ERROR, its own command id
    and opcode, after the response, and reads around it complete as usual."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        buffers = await self.begin(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=1.0)
        errors_before = await env.regs.read(regmap.CMD_ERRORS)
        await env.regs.write(regmap.IRQ_STATUS, 0xF)

        failing = [
            buffers.command(0, 1, 0, 0, 0, write_error=(0,)),
            buffers.command(0, READ_LEVEL_LEAF, 4, 0, 1, write_error=(0,)),
            buffers.command(0, READ_LEVEL_COUNTER, 5, 0, 0, write_error=(0,)),
            buffers.command(0, READ_LEVEL_MAP, 0, 0, 1, write_error=(0,)),
            buffers.command(0, READ_LEVEL_OVERFLOW, 2, 0, 0, write_error=(1,)),
            buffers.command(0, READ_LEVEL_OVERFLOW, 3, 0, 1, write_error=(0,)),
            buffers.command(0, READ_LEVEL_OVERFLOW, 4, 0, 0, write_error=(0, 1)),
        ]
        good = []
        for record in failing:
            good.append(buffers.command(0, 0, 0, 0, record.lane))
            env.submit([tree.rewrite(FLOWS[len(good)], 100 + len(good))])
        await env.wait_commands()
        await bench.wait(100)

        for record in failing:
            bench.check(record.done, f"{record.name()} did not complete")
        for record in good:
            bench.check(record.done and record.data, f"{record.name()} after a failed read has no data")
        errors = await env.regs.read(regmap.CMD_ERRORS)
        bench.check(errors - errors_before == len(failing),
                    f"CMD_ERRORS rose by {errors - errors_before}, {len(failing)} reads failed")
        irq = await env.regs.read(regmap.IRQ_STATUS)
        bench.check(irq & regmap.IRQ_COMMAND_ERROR, f"IRQ_STATUS {irq:#x} lacks the command error bit")
        await self.finish(env)
        await env.final_drain()


@pyuvm.test()
class ReadResetTest(ReadTest):
    """Reset while reads wait for their data write responses, with register accesses, a doorbell and keys
    in the first cycle after it: no write of an abandoned read afterwards, and reads of every kind from
    the first commands on."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        rng = random.Random(env.seed + 29)
        buffers = await self.begin(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        rules = [tree.rule(flow) for flow in FLOWS]
        env.keys(rules, rate=0.5)

        env.mem.write_latency = 300
        targets = [(0, 0, 0, 0), (0, 1, 1, 0), (0, READ_LEVEL_LEAF, 5, 0), (0, READ_LEVEL_COUNTER, FLOWS[0], 0),
                   (0, READ_LEVEL_MAP, 0, 0), (0, READ_LEVEL_OVERFLOW, 2, 0)]
        before = [buffers.command(*place, lane) for place in targets for lane in (0, 1)]
        await bench.wait_until(lambda: any(record.bursts for record in before), 2000, "a read-back data write")
        await bench.wait(rng.randrange(40))
        bench.check(any(not record.done for record in before), "every read completed before the reset")

        _, release, released = bench.schedule_reset(12)
        await bench.wait_until(lambda: bench.in_reset, 4, "reset assertion")
        env.mem.write_latency = 8
        env.ring.prepare()
        env.export._reset_state()
        env.mem.write(env.export.base, bytes(env.export.size * 32))
        status = env.regs.post(RegAccess(False, regmap.STATUS, start=release))
        for access in env.export.configure_accesses():
            access.start = release
            env.regs.post(access)
        setup = [env.regs.post(access) for access in env.ring.configure_accesses(start=release)]
        env.keys(rules, rate=0.5)
        await released.wait()
        env.ring.enabled = True
        env.submit(tree.node_commands() + [slot_write(0, row, slot, rule) for rule, row, slot in tree.rules.values()])
        for lane in (0, 1):
            for place in targets:
                buffers.command(*place, lane)
        for access in [status] + setup:
            await access.done.wait()
        bench.check(status.issued == release, f"STATUS read issued in cycle {status.issued}, the reset ended "
                                              f"in cycle {release}")
        bench.check(not status.data & regmap.STATUS_INIT_DONE, f"STATUS {status.data:#x} right after the reset")
        abandoned = sum(1 for record in before if record.abandoned)
        self.logger.info("%d of %d reads abandoned by the reset", abandoned, len(before))

        await env.wait_init()
        await env.wait_commands(limit=20_000)
        await bench.wait(1000)
        after = [record for record in buffers.records if record not in before]
        bench.check(all(record.done and not record.abandoned for record in after), "a read after the reset "
                                                                                   "did not complete")
        await self.finish(env)
        await env.final_drain()


@pyuvm.test()
class ReadBatchTest(ReadTest):
    """A READ that carries the chain flag or follows a chained command fails with BAD_BATCH and aborts its
    batch in both lanes, while a READ right before or after a batch is served."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        buffers = await self.begin(env)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)

        # tree 1 sends every key to an empty leaf row, so that any bait slot that lands turns the keys of
        # its rule into conflicts
        bait_row = 20
        await env.load([node_write(1, 0, 0, Node(NodeKind.LEAF, 0, 0, bait_row))])
        env.keys([tree.rule(flow) for flow in FLOWS], rate=1.0)

        def bait(index):
            rule = tree.rule(FLOWS[index % len(FLOWS)])
            return chained(slot_write(1, bait_row, index % 8, Rule(500 + index, rule.value, rule.lengths)))

        def last(command):
            command.chain = 0
            return command

        errors_before = await env.regs.read(regmap.CMD_ERRORS)
        tokens_before = env.host.tokens
        statuses = []
        aborted, bad = "BATCH_ABORTED", "BAD_BATCH"
        expected = [
            [aborted, bad],
            [aborted, aborted, bad, "OK"],
            [bad, aborted],
            [bad, aborted, aborted, "OK"],
            [aborted, bad, aborted, aborted],
            [aborted] * cfg.max_batch + [bad],
        ]

        async def step(entries):
            start = len(env.ring.history)
            for entry in entries:
                if isinstance(entry, tuple):
                    buffers.command(*entry)
                else:
                    env.submit([entry])
            await env.wait_commands()
            await bench.wait(20)
            statuses.append([CmdStatus(item.status).name for item in env.ring.history[start:]])
            errors = await env.regs.read(regmap.CMD_ERRORS)
            self.logger.info("step %d: %s, CMD_ERRORS %d", len(statuses), statuses[-1], errors)

        await step([bait(0), (0, 1, 0, 0, 0)])
        await step([bait(1), bait(2), (0, READ_LEVEL_LEAF, 4, 0, 1), nop()])
        await step([(0, 0, 0, 0, 1, (), False, 1), last(bait(3))])
        env.monitors[0].pattern.stall(bench.cycle + 5, 200)
        await step([(0, READ_LEVEL_MAP, 0, 0, 0, (), False, 1), bait(4), last(bait(5)), nop()])
        await step([bait(6), (0, READ_LEVEL_COUNTER, 6, 0, 1, (), False, 1), bait(7), last(bait(8))])
        await step([bait(index) for index in range(cfg.max_batch)] + [(0, READ_LEVEL_OVERFLOW, 1, 0, 0)])
        bench.check(statuses == expected, f"statuses by step {statuses}")
        bench.check(env.host.tokens == tokens_before,
                    f"the model took {env.host.tokens - tokens_before} tokens from failing batches")
        failed = sum(1 for step_statuses in statuses for status in step_statuses if status != "OK")
        errors = await env.regs.read(regmap.CMD_ERRORS)
        bench.check(errors - errors_before == failed, f"CMD_ERRORS rose by {errors - errors_before}, {failed} "
                                                      f"commands failed")

        # good batch between reads
        _, row, slot = tree.rules[FLOWS[0]]
        rewrites = [chained(tree.rewrite(flow, 200 + flow)) for flow in FLOWS[:3]]
        await step([(0, READ_LEVEL_LEAF, row, slot, 0)] + rewrites[:-1] + [last(rewrites[-1]),
                    (0, READ_LEVEL_LEAF, row, slot, 1), (0, 1, 0, 0, 0)])
        bench.check(statuses[-1] == ["OK"] * 6, f"statuses {statuses[-1]} around a good batch")
        self.logger.info("statuses by step: %s", statuses)
        await self.finish(env)
