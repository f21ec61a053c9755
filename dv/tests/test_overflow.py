import random
from dataclasses import dataclass, replace

import pyuvm

from dv.builder import Builder
from dv.gen.keys import random_key
from dv.gen.megaflow import Megaflow, expand, expansion_size
from dv.gen.split import (
    generate_split,
    key_beside_megaflow,
    key_in_megaflow,
    megaflows_overlap,
    overflow_entry,
    rule_megaflow,
)
from dv.model import CmdStatus, Key, Lengths, Opcode, Rule, fence, nop, ovf_write, slot_write
from dv.model import regs as regmap
from dv.model.elog import (ECC_CORRECTED, LEVEL_LEAF, LEVEL_OVERFLOW, SOURCE_LOOKUP, SOURCE_SCRUB, BadRow, bad_rows,
                           lookup_location)
from dv.model.formats import EMPTY_SLOT, OverflowEntry, keys_to_dims
from dv.model.model import classify
from dv.model.secded import OVF_CODE
from dv.model.readback import split_image
from dv.model.validate import BUILD_COMPLETE, READ_LEVEL_LEAF, READ_LEVEL_OVERFLOW
from dv.model.walk import walk_tree
from dv.tb.axil import RegAccess
from dv.tb.ext_env import ExtEnv, ExtHostModel, ExtScoreboard, ExtTest, PortTree
from dv.tb.readback import ReadBuffers
from dv.tests.test_protect import check_log, location, until_corrected
from dv.tests.test_top import CLOCK_HZ, KEY_RATE, WRITE_TARGET, keep_ring_full, lane_tokens
from dv.tests.test_update import LANES, PortKeys, PortTable, UpdateTest, saturate, stall_outputs, verdict_name

OK = CmdStatus.OK
ABORTED = CmdStatus.BATCH_ABORTED
OVERFLOW_PORT = 0x5000
FLOWS = [5, 6, 7, 8, 9, 10, 11, 12]


def chained(commands):
    """One batch: the chain flag on every command but the last, and never on the OVF_MASK half of a pair."""
    heads = [index for index, command in enumerate(commands) if command.opcode != Opcode.OVF_MASK]
    for index in heads[:-1]:
        commands[index].chain = 1
    return commands


def fresh(counter, cfg):
    return counter % (cfg.flows - 1) + 1


# One overflow entry per exact source port, each with a random destination-port mask. Every write
# carries a flow index and a mask not used before at that entry, so that a write that is lost, applied
# twice or paired with another write's mask changes the answer of some key on its port.
class OverflowPorts:
    def __init__(self, cfg, rng, first_flow=600):
        self.cfg = cfg
        self.rng = rng
        self.flow = first_flow
        self.held = {}

    def port(self, index):
        return OVERFLOW_PORT + index

    def megaflow(self, index):
        self.flow = fresh(self.flow, self.cfg)
        dst_mask = self.rng.getrandbits(16) | 1 << self.rng.randrange(16)
        value = Key(src_port=self.port(index), dst_port=self.rng.getrandbits(16) & dst_mask)
        return Megaflow(self.flow, value, Key(src_port=0xFFFF, dst_port=dst_mask), ())

    def write(self, index, draft=False, inject=None, valid=1):
        megaflow = self.megaflow(index)
        if not draft:
            if valid:
                self.held[index] = megaflow
            else:
                self.held.pop(index, None)
        return ovf_write(index, overflow_entry(megaflow, valid), inject=inject)

    def fill(self):
        return [command for index in range(self.cfg.ovf_entries) for command in self.write(index)]

    # the entry as held, written again, for planting errors
    def rewrite(self, index, inject=None):
        return ovf_write(index, overflow_entry(self.held[index]), inject=inject)

    def codeword(self, index, positions):
        return OVF_CODE.inject(OVF_CODE.encode(overflow_entry(self.held[index]).pack()), positions)


# Keys on the overflow ports, inside an entry or on its port with any destination, on the tree ports
# of a PortTable, and random keys.
class PortEntryKeys:
    def __init__(self, ports, table=None, tree_rules=(), miss_ratio=0.1):
        self.ports = ports
        self.tree_keys = PortKeys(table, miss_ratio=0.0) if table is not None else None
        self.tree_rules = list(tree_rules)
        self.miss_ratio = miss_ratio

    def __call__(self, rng):
        draw = rng.random()
        if draw < self.miss_ratio:
            return random_key(rng), 64
        if draw < 0.35 and self.tree_keys is not None:
            return self.tree_keys(rng)
        if draw < 0.35 and self.tree_rules:
            rule = rng.choice(self.tree_rules)
            return Key(rng.getrandbits(32), src_port=rule.value.src_port), 64
        index = rng.randrange(self.ports.cfg.ovf_entries)
        megaflow = self.ports.held.get(index)
        if megaflow is not None and rng.random() < 0.6:
            return key_in_megaflow(megaflow, rng), 64
        return Key(rng.getrandbits(32), src_port=self.ports.port(index), dst_port=rng.getrandbits(16)), 64


class MegaflowKeys:
    def __init__(self, megaflows, focus=(), focus_ratio=0.0):
        self.megaflows = list(megaflows)
        self.focus = list(focus)
        self.focus_ratio = focus_ratio

    def __call__(self, rng):
        draw = rng.random()
        if self.focus and draw < self.focus_ratio:
            return key_in_megaflow(rng.choice(self.focus), rng), 64
        draw = rng.random()
        if self.megaflows and draw < 0.6:
            return key_in_megaflow(rng.choice(self.megaflows), rng), 64
        if self.megaflows and draw < 0.9:
            return key_beside_megaflow(rng.choice(self.megaflows), rng), 64
        return random_key(rng), 64


class OverflowTest(UpdateTest):
    async def begin(self, env, cmd_log2=6):
        env.host.set_build(BUILD_COMPLETE)
        env.ring.cmd_log2 = cmd_log2
        await env.ring.configure()

    async def keys_caught_up(self, env):
        for board in env.scoreboards:
            await env.bench.wait_until(lambda: board.last_stamp == env.host.tokens, 3000,
                                       f"lane {board.lane} keys behind the last token")

    def keep_results(self, env):
        for board in env.scoreboards:
            board.check_answers()
            board.kept = []

    # No key of either lane may carry a stamp between two tokens of one batch. A lane stalled at its
    # output admits no key while the batches pass, so only the other lane must show keys between them.
    def check_batches(self, env, inside, boundaries, covering=(1,)):
        for board in env.scoreboards:
            board.check_answers()
            stamps = {res.stamp for _, res in board.kept}
            board.kept = None
            within = sorted(stamps & inside)
            seen = len(stamps & boundaries)
            self.logger.info("lane %d: keys at %d of %d batch boundaries", board.lane, seen, len(boundaries))
            env.bench.check(not within, f"lane {board.lane} answered keys at stamps {within[:8]} inside a batch")
            env.bench.check(board.lane not in covering or seen >= len(boundaries) // 2,
                            f"lane {board.lane} answered keys at only {seen} of {len(boundaries)} batch boundaries")

    # until both lanes have applied every token, which at full size is long after the commands complete
    async def measure_lead(self, env, limit):
        bench = env.bench
        start = bench.cycle
        lead = 0
        while True:
            ahead = await env.read_counter(0, "tokens")
            behind = await env.read_counter(1, "tokens")
            lead = max(lead, ahead - behind)
            if env.ring.idle and behind == env.host.tokens:
                return lead
            bench.check(bench.cycle - start < limit, f"the tokens were not applied within {limit} cycles")


@pyuvm.test()
class OverflowBackToBackTest(OverflowTest):
    """Overflow writes back to back, two to one entry and two in one batch, while lane 0 is stalled at
    its output and runs ahead of lane 1, which is offered a key in every cycle."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await self.begin(env)
        table = PortTable(env.cfg, per_tree=4)
        ports = OverflowPorts(env.cfg, rng)
        await env.load(table.roots() + table.fill() + ports.fill())
        saturate(env, PortEntryKeys(ports, table))
        await self.keys_caught_up(env)
        self.keep_results(env)

        # enough writes to outrun lane 1's saved credits and fill its FIFOs, also at full size
        rounds = max(12, env.cfg.token_fifo_depth // 3)
        boundaries = {env.host.tokens}
        inside = set()
        stall_outputs(env, (0,), bench.cycle + 2, 60 * rounds)
        for _ in range(rounds):
            first, second, third, fourth = rng.sample(range(env.cfg.ovf_entries), 4)
            groups = [
                ports.write(first),
                ports.write(first),
                chained(ports.write(second) + ports.write(third)),
                chained(ports.write(fourth) + ports.write(fourth)),
                ports.write(second),
            ]
            for commands in groups:
                before = env.host.tokens
                env.submit(commands)
                inside.update(range(before + 1, env.host.tokens))
                boundaries.add(env.host.tokens)
        lead = await self.measure_lead(env, 8000)
        self.logger.info("measured: lane 0 ran up to %d tokens ahead of lane 1", lead)
        bench.check(lead >= env.cfg.max_batch // 2, f"lane 0 ran at most {lead} tokens ahead of lane 1 while stalled")
        await self.keys_caught_up(env)
        self.check_batches(env, inside, boundaries)
        await self.finish(env)


# Keys on one entry only, inside the last few megaflows written there or on its port with any
# destination, so that the keys in the slots next to each write of the entry tell its old and new data.
class EntryKeys:
    def __init__(self, ports, index, recent=3):
        self.ports = ports
        self.index = index
        self.written = []
        self.recent = recent

    def note(self):
        self.written = (self.written + [self.ports.held[self.index]])[-self.recent:]

    def __call__(self, rng):
        if self.written and rng.random() < 0.8:
            return key_in_megaflow(rng.choice(self.written), rng), 64
        return Key(src_port=self.ports.port(self.index), dst_port=rng.getrandbits(16)), 64


@pyuvm.test()
class OverflowNeighbourKeysTest(OverflowTest):
    """Single writes to one overflow entry under keys on that entry in every cycle of both lanes, so that
    a key sits in the slot just ahead of and just behind each write."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await self.begin(env)
        ports = OverflowPorts(env.cfg, rng)
        await env.load(ports.fill())
        index = 9
        keys = EntryKeys(ports, index)
        keys.note()
        saturate(env, keys)
        await self.keys_caught_up(env)
        self.keep_results(env)

        positions = []
        for _ in range(40):
            env.submit(ports.write(index))
            keys.note()
            positions.append(env.host.tokens)
            await bench.wait(rng.randrange(4, 40))
        await env.wait_commands()
        await self.keys_caught_up(env)

        for board in env.scoreboards:
            board.check_answers()
            stamps = {res.stamp for _, res in board.kept}
            board.kept = None
            both = sum(1 for position in positions if position - 1 in stamps and position in stamps)
            self.logger.info("lane %d: keys on both sides of %d of %d writes", board.lane, both, len(positions))
            bench.check(both >= len(positions) * 3 // 4,
                        f"lane {board.lane} had keys on both sides of only {both} of {len(positions)} writes")
        await self.finish(env)


@pyuvm.test()
class OverflowLargestBatchTest(OverflowTest):
    """Batches of the largest size made only of overflow writes, back to back under keys in every cycle of
    both lanes with lane 0 stalled, and batches one token longer, which are refused whole."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await self.begin(env)
        table = PortTable(env.cfg, per_tree=4)
        ports = OverflowPorts(env.cfg, rng)
        await env.load(table.roots() + table.fill() + ports.fill())
        saturate(env, PortEntryKeys(ports, table))
        await self.keys_caught_up(env)
        self.keep_results(env)
        largest = env.cfg.max_batch

        # drafts carry fresh flows too, so a refused write that lands anyway changes answers
        def writes(count, draft=False):
            order = rng.sample(range(env.cfg.ovf_entries), env.cfg.ovf_entries)
            return [command for step in range(count)
                    for command in ports.write(order[step % len(order)], draft=draft)]

        too_long = [ABORTED] * largest + [CmdStatus.BATCH_TOO_LONG]
        cases = [
            (chained(writes(largest)), [OK] * largest),
            (chained(writes(largest)), [OK] * largest),
            (chained(writes(largest - 1) + [fence()]), [OK] * largest),
            (chained(writes(largest + 1, draft=True)), too_long),
            (chained(writes(largest)), [OK] * largest),
            (chained(writes(largest, draft=True) + [fence()]), too_long),
            ([nop()], [OK]),
            (chained(writes(largest)), [OK] * largest),
        ]
        good = sum(1 for _, statuses in cases if statuses[-1] == OK and len(statuses) == largest)

        window = bench.cycle
        tokens = env.host.tokens
        boundaries = {tokens}
        inside = set()
        planned = []
        first = len(env.ring.history)
        stall_outputs(env, (0,), bench.cycle + 2, 500)
        for commands, statuses in cases:
            before = env.host.tokens
            env.submit(commands)
            inside.update(range(before + 1, env.host.tokens))
            boundaries.add(env.host.tokens)
            planned += [int(status) for status in statuses]
        lead = await self.measure_lead(env, 8000)
        statuses = [c.status for c in env.ring.history[first:]]
        bench.check(statuses == planned, f"model statuses {statuses}, the plan expects {planned}")
        bench.check(env.host.tokens - tokens == good * largest,
                    f"the model took {env.host.tokens - tokens} tokens, the plan has {good * largest}")
        self.logger.info("measured: lane 0 ran up to %d tokens ahead of lane 1", lead)
        await self.keys_caught_up(env)
        self.check_batches(env, inside, boundaries)

        # lane 1 takes a key in every cycle except the slots of each batch
        accepted = [cycle for cycle in env.sources[1].accept_cycles if cycle >= window]
        gaps = [later - earlier - 1 for earlier, later in zip(accepted, accepted[1:]) if later - earlier > 1]
        bench.check(gaps == [largest] * good,
                    f"lane 1 held tready low for runs of {gaps} cycles, expected {good} runs of {largest}")
        await self.finish(env)


def overflow_at(slots, cfg):
    return [index for index in range(cfg.ovf_entries) if index not in slots]


# The directed answer for a key inside the moved megaflow: overflow entries as (megaflow, flow), and the
# flow of its copy in the trees, if any.
def directed_answer(key, overflow, tree_flow):
    flows = {flow for megaflow, flow in overflow.values() if megaflow.matches(key)}
    if tree_flow is not None:
        flows.add(tree_flow)
    return tuple(int(v) for v in classify(flows, False, False))


@pyuvm.test()
class OverflowMegaflowTest(OverflowTest):
    """A megaflow set split between the trees and the overflow table under keys in both lanes, with
    random moves between the two, then one megaflow moved from the overflow table into a tree and back
    through its double hit, and conflicts of two flow indices in the overflow table and across it."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        rng = random.Random(env.seed)
        await self.begin(env)

        mix = ("fw", "acl", "ipc")[env.seed % 3]
        split = generate_split(mix, env.seed, target_rules=240, entries=cfg.ovf_entries, max_flows=cfg.flows)
        builder = Builder(cfg)
        result = builder.build(split.tree_rules)
        placed = {entry[0] for entry in result.placed}
        trees = [megaflow for megaflow in split.trees if all(rule in placed for rule in megaflow.entries)]
        slots = dict(enumerate(split.overflow))
        self.logger.info("%s set %d: %d megaflows in the overflow table, %d in the trees (%d rules), %d left out",
                         mix, env.seed, len(slots), len(trees), len(placed), len(split.trees) - len(trees))
        commands = list(result.commands)
        for index, megaflow in slots.items():
            commands += ovf_write(index, overflow_entry(megaflow))
        await env.load(commands)
        keys = MegaflowKeys(split.megaflows)
        saturate(env, keys)

        # random moves: overflow to tree (insert, then delete the entry), tree to overflow (entry, then
        # delete the rules), a new flow index for an entry, an entry moved to another index
        flow = cfg.flows // 2
        tally = {"to tree": 0, "to overflow": 0, "reflow": 0, "relocate": 0}
        batched = 0
        for _ in range(40):
            free = overflow_at(slots, cfg)
            feasible = [kind for kind, ready in (("to tree", slots), ("to overflow", free and trees),
                                                 ("reflow", slots), ("relocate", free and slots)) if ready]
            rarest = min(feasible, key=lambda kind: tally[kind])
            kind = rarest if rng.random() < 0.5 else rng.choice(feasible)
            commands = []
            if kind == "to tree":
                index = rng.choice(sorted(slots))
                megaflow = slots[index]
                if expansion_size(megaflow.mask) > 4:
                    continue
                inserted = []
                for rule in megaflow.entries:
                    update = builder.insert(rule)
                    if not update.ok:
                        break
                    inserted.append(rule)
                    commands += update.commands
                if len(inserted) < len(megaflow.entries):
                    for rule in inserted:
                        commands += builder.delete(rule).commands
                    env.submit(commands)
                    continue
                commands += ovf_write(index, OverflowEntry())
                del slots[index]
                trees.append(megaflow)
            elif kind == "to overflow":
                if not free or not trees:
                    continue
                megaflow = trees.pop(rng.randrange(len(trees)))
                index = rng.choice(free)
                commands += ovf_write(index, overflow_entry(megaflow))
                for rule in megaflow.entries:
                    commands += builder.delete(rule).commands
                slots[index] = megaflow
            elif kind == "reflow":
                if not slots:
                    continue
                index = rng.choice(sorted(slots))
                old = slots[index]
                flow = fresh(flow, cfg)
                slots[index] = Megaflow(flow, old.value, old.mask, expand(flow, old.value, old.mask))
                commands += ovf_write(index, overflow_entry(slots[index]))
            else:
                if not free or not slots:
                    continue
                index = rng.choice(sorted(slots))
                target = rng.choice(free)
                slots[target] = slots.pop(index)
                commands += ovf_write(target, overflow_entry(slots[target]))
                commands += ovf_write(index, OverflowEntry())
            tally[kind] += 1
            # half the moves that fit go as one batch, tree and overflow tokens together
            if kind in ("to tree", "to overflow") and rng.random() < 0.5:
                tokens = sum(1 for command in commands if command.opcode != Opcode.OVF_MASK)
                if tokens <= cfg.max_batch:
                    commands = chained(commands)
                    batched += 1
            env.submit(commands)
            if rng.random() < 0.15:
                stall_outputs(env, (rng.choice(LANES),), bench.cycle + rng.randrange(20), rng.randint(1, 150))
            await bench.wait(rng.randrange(60))
            while env.ring.outstanding > 40:
                await bench.wait(8)
        await env.wait_commands(limit=20_000)
        self.logger.info("random moves %s, %d of them as one batch", tally, batched)
        bench.check(min(tally.values()) >= 3, f"moves {tally}: a kind came up fewer than three times")

        # the directed megaflow has a holed destination-port mask, so it takes two rules in a tree and one
        # overflow entry, and overlaps none of the set
        mask = Key(ctx=0xFFFFFFFF, src_addr=0xFFFF << 112, dst_addr=0xFFFF << 112, dst_port=0xFEFF, proto=0xFF)
        for _ in range(1000):
            value = Key(ctx=rng.getrandbits(32), src_addr=rng.getrandbits(16) << 112,
                        dst_addr=rng.getrandbits(16) << 112, dst_port=0x0050, proto=47)
            moved = Megaflow(fresh(flow + 7, cfg), value, mask, expand(fresh(flow + 7, cfg), value, mask))
            if not any(megaflows_overlap(moved, other) for other in split.megaflows):
                break
        else:
            bench.fail("no region for the moved megaflow clear of the random set")
        other_flow = fresh(moved.flow + 1, cfg)
        half = rule_megaflow(moved.entries[0])
        free = overflow_at(slots, cfg)
        while len(free) < 4:
            index = rng.choice(sorted(slots))
            env.submit(ovf_write(index, OverflowEntry()))
            del slots[index]
            free = overflow_at(slots, cfg)
        home, conflict, back, pair = free[:4]
        keys.focus, keys.focus_ratio = [moved, half], 0.7

        def insert_all():
            out = []
            for rule in moved.entries:
                update = builder.insert(rule)
                bench.check(update.ok, f"the moved megaflow's rule {rule} found no place in the trees")
                out += update.commands
            return out

        def delete_all():
            return [command for rule in moved.entries for command in builder.delete(rule).commands]

        steps = [
            (lambda: ovf_write(home, overflow_entry(moved)), {home: (moved, moved.flow)}, None, None),
            (insert_all, {home: (moved, moved.flow)}, moved.flow, (0,)),
            (lambda: ovf_write(home, OverflowEntry()), {}, moved.flow, None),
            (lambda: ovf_write(conflict, replace(overflow_entry(moved), flow=other_flow)),
             {conflict: (moved, other_flow)}, moved.flow, (1,)),
            (lambda: ovf_write(conflict, OverflowEntry()), {}, moved.flow, None),
            (lambda: ovf_write(back, overflow_entry(moved)), {back: (moved, moved.flow)}, moved.flow, None),
            (delete_all, {back: (moved, moved.flow)}, None, (0, 1)),
            (lambda: ovf_write(pair, overflow_entry(half)), {back: (moved, moved.flow), pair: (half, moved.flow)},
             None, None),
            (lambda: ovf_write(pair, replace(overflow_entry(half), flow=other_flow)),
             {back: (moved, moved.flow), pair: (half, other_flow)}, None, (1,)),
            (lambda: chained(ovf_write(pair, OverflowEntry()) + ovf_write(back, OverflowEntry())), {}, None, None),
        ]
        await env.wait_commands()
        await bench.wait(2 * env.latency)
        self.keep_results(env)
        spans = []
        state = ({}, None)
        for make, overflow, tree_flow, stalled in steps:
            if stalled:
                stall_outputs(env, stalled, bench.cycle + 2, 100)
            before = env.host.tokens
            await env.load(make())
            spans.append((before, env.host.tokens, state, (overflow, tree_flow)))
            state = (overflow, tree_flow)
            await bench.wait(200)
        await bench.wait(2 * env.latency)

        # between the first and last token of a step a key may see the state before or after it
        for board in env.scoreboards:
            board.check_answers()
            checked = 0
            seen = set()
            for record, res in board.kept:
                if not moved.matches(record.key):
                    continue
                span = next((span for span in spans if span[0] < res.stamp <= span[1]), None)
                if span is None:
                    continue
                before, after, old, new = span
                want = {directed_answer(record.key, *new)}
                if res.stamp < after:
                    want.add(directed_answer(record.key, *old))
                bench.check(res.verdict() in want,
                            f"lane {board.lane} key tag {record.tag:#06x} in the moved megaflow at stamp "
                            f"{res.stamp} gave {verdict_name(res.verdict())}, expected "
                            f"{' or '.join(verdict_name(answer) for answer in sorted(want))}")
                checked += 1
                if res.stamp == after:
                    seen.add(after)
            board.kept = None
            unseen = [span[1] for span in spans if span[1] not in seen]
            self.logger.info("lane %d: %d keys of the moved megaflow checked", board.lane, checked)
            bench.check(not unseen, f"lane {board.lane} answered no key of the moved megaflow at stamps {unseen}")
        await self.finish(env)


@pyuvm.test()
class OverflowWriteRateTest(OverflowTest):
    """Keys at 297.6 Mpps on both lanes and a full command ring of overflow writes behind 256 cycles of
    host latency."""

    budget = 60_000
    window = 10_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        env.mem.read_latency = 256
        await self.begin(env, cmd_log2=8)
        table = PortTable(env.cfg, per_tree=4)
        ports = OverflowPorts(env.cfg, rng)
        await env.load(table.roots() + table.fill() + ports.fill())
        keys = PortEntryKeys(ports, table)
        for source in env.sources:
            source.make_key = keys
            source.rate = KEY_RATE

        class Writes:
            def next(self):
                return ports.write(rng.randrange(env.cfg.ovf_entries))

        writes = Writes()
        await keep_ring_full(env, writes, 250, 1500)
        start = bench.cycle
        tokens_start = await lane_tokens(env)
        await keep_ring_full(env, writes, 250, self.window)
        tokens_end = await lane_tokens(env)
        end = bench.cycle

        for source, before, after in zip(env.sources, tokens_start, tokens_end):
            rate = (after - before) / (end - start)
            self.logger.info("measured: lane %d %.4f overflow writes per cycle, %.1f M writes/s at 575 MHz, "
                             "one every %.2f cycles, %d keys accepted, %d dropped", source.lane, rate,
                             rate * CLOCK_HZ / 1e6, 1 / rate if rate else float("inf"),
                             source.accepted_between(start, end), source.stats.drop_count)
            bench.check(source.stats.drop_count == 0,
                        f"lane {source.lane}: {source.stats.drop_count} keys dropped by a full source queue")
            bench.check(rate >= WRITE_TARGET,
                        f"lane {source.lane}: {rate * CLOCK_HZ / 1e6:.1f} M overflow writes/s, "
                        f"target 100 M/s (one every 5.75 cycles)")
        await env.wait_commands(limit=20_000)
        await self.finish(env)


def with_extra(commands, index, extra):
    commands[index].extra |= extra
    return commands


@pyuvm.test()
class OverflowRollbackTest(OverflowTest):
    """Batches that mix overflow and rule-slot writes and fail at an overflow pair, at a rule-slot write
    or on a failed fetch of an OVF_MASK entry, each followed by good overflow writes. A rolled-back mask
    left in either lane's mask FIFO would pair with a later write and change its keys' answers."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        cfg = env.cfg
        await self.begin(env)
        env.ring.strict_status = False
        table = PortTable(cfg, per_tree=4)
        ports = OverflowPorts(cfg, rng)
        await env.load(table.roots() + table.fill() + ports.fill())
        saturate(env, PortEntryKeys(ports, table))

        def drafts(count):
            return [command for _ in range(count)
                    for command in ports.write(rng.randrange(cfg.ovf_entries), draft=True)]

        def good(count):
            return [command for _ in range(count) for command in ports.write(rng.randrange(cfg.ovf_entries))]

        bad_entry = ovf_write(cfg.ovf_entries, overflow_entry(ports.megaflow(0)))
        # every flow index fits at full size, so there the pair fails on injection while inject_en is clear
        if cfg.flows < 1 << 16:
            bad_pair = ovf_write(1, replace(overflow_entry(ports.megaflow(1)), flow=cfg.flows))
            bad_status = CmdStatus.BAD_FLOW
        else:
            bad_pair = ovf_write(1, overflow_entry(ports.megaflow(1)), inject=[3])
            bad_status = CmdStatus.BAD_INJECT
        reserved_mask = with_extra(drafts(1), 1, 1 << 32)
        unpaired = [ovf_write(2, overflow_entry(ports.megaflow(2)))[0], nop()]
        failing = [
            (drafts(2) + table.rewrites(1, rng, draft=True) + drafts(1) + bad_entry,
             [ABORTED] * 4 + [CmdStatus.BAD_ROW]),
            (drafts(3) + bad_pair + drafts(2), [ABORTED] * 3 + [bad_status] + [ABORTED] * 2),
            (drafts(2) + reserved_mask + table.rewrites(2, rng, draft=True),
             [ABORTED] * 2 + [CmdStatus.RESERVED] + [ABORTED] * 2),
            (drafts(cfg.max_batch - 1) + table.rewrites(1, rng, draft=True) + drafts(1),
             [ABORTED] * cfg.max_batch + [CmdStatus.BATCH_TOO_LONG]),
            (drafts(2) + unpaired + drafts(1), [ABORTED] * 2 + [CmdStatus.BAD_OPCODE, ABORTED]),
        ]
        for index, (commands, statuses) in enumerate(failing):
            if index == 3:
                stall_outputs(env, (0,), bench.cycle + 2, 300)
            await self.run_batches(env, [(good(2), [OK] * 2), (chained(commands), statuses),
                                         (chained(good(3)), [OK] * 3), (good(1), [OK])])
            await bench.wait(rng.randrange(2 * env.latency))

        # the mask entry of the second pair fails its fetch, which fails the batch and is taken as chained
        commands = chained(drafts(3))
        statuses = [ABORTED, CmdStatus.BUS_ERROR, ABORTED]
        start = len(env.ring.history)
        for position, command in enumerate(commands):
            env.ring.submit(command.to_bytes(), error_beats=(1,) if position == 3 else ())
        env.submit(chained(good(2)) + good(1))
        await env.wait_commands()
        done = [c.status for c in env.ring.history[start:]]
        planned = [int(status) for status in statuses] + [OK] * 3
        bench.check(done == planned, f"model statuses {done}, the plan expects {planned}")
        await self.keys_caught_up(env)
        await self.finish(env)


@pyuvm.test()
class OverflowResetTest(OverflowTest):
    """Reset while overflow writes wait in the token and mask FIFOs of a lane that lags the other, then
    overflow writes with new masks from the first cycle after it. No entry and no mask from before the
    reset may survive it."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await self.begin(env)
        ports = OverflowPorts(env.cfg, rng)
        await env.load(ports.fill())
        saturate(env, PortEntryKeys(ports))

        stall_outputs(env, (0,), bench.cycle + 2, 2000)
        writes = max(150, 3 * env.cfg.token_fifo_depth)
        env.submit([command for _ in range(writes) for command in ports.write(rng.randrange(env.cfg.ovf_entries))])
        lead = 0
        start = bench.cycle
        while lead < env.cfg.max_batch // 2:
            bench.check(bench.cycle - start < 1500, f"lane 1 lagged lane 0 by at most {lead} tokens")
            lead = await env.read_counter(0, "tokens") - await env.read_counter(1, "tokens")
        self.logger.info("measured: lane 0 %d tokens ahead of lane 1 at the reset", lead)
        bench.check(env.ring.outstanding > 0, "the overflow writes had all completed before the reset")

        # the first register accesses, doorbell and keys wait at the release
        _, release, released = bench.schedule_reset(12)
        await bench.wait_until(lambda: bench.in_reset, 4, "reset assertion")
        env.monitors[0].pattern.stalls.clear()
        env.ring.prepare()
        for access in env.ring.configure_accesses(start=release):
            env.regs.post(access)
        await released.wait()
        for source in env.sources:
            bench.check(source.offered, f"no key offered on lane {source.lane} in the first cycle after reset")
        env.ring.enabled = True
        ports.held.clear()
        env.submit(ports.fill())
        hits = [board.answers.get(1, 0) for board in env.scoreboards]
        await env.wait_init()
        await env.wait_commands()
        await self.keys_caught_up(env)
        await bench.wait(200)
        for board, before in zip(env.scoreboards, hits):
            board.check_answers()
            bench.check(board.answers.get(1, 0) > before, f"lane {board.lane} had no hit after the reset")
        await self.finish(env)


def overflow_row(bad):
    return BadRow(0, LEVEL_OVERFLOW, 0, bad.entry, bad.codeword, bad.correctable)


def place_of(index):
    return (0, LEVEL_OVERFLOW, 0, index)


@dataclass(frozen=True)
class Judged:
    now: tuple
    fixed: tuple
    rows: tuple
    marked: tuple
    hidden: tuple


# The protection tests' judgement of tree rows, with the overflow entries among the rows. A key may get
# the answer at its stamp or, once its lane has corrected every correctable row, the answer without the
# error. An entry with an error of even weight is compared as stored until a scrub marks it, and from then
# on every key of the lane gets the error.
class OverflowHostModel(ExtHostModel):
    def judge(self, keys, stamps, lane):
        model = self.model
        out = [None] * len(keys)
        order = sorted(range(len(keys)), key=lambda i: stamps[i])
        start = 0
        while start < len(order):
            stamp = stamps[order[start]]
            end = start
            while end < len(order) and stamps[order[end]] == stamp:
                end += 1
            group = order[start:end]
            expects = model.expect_many([keys[i] for i in group], [stamp] * len(group), lane)
            state = model.state_at(stamp, lane)
            dims = keys_to_dims([keys[i] for i in group])
            for index, expect, key_dims in zip(group, expects, dims):
                rows = []
                for tree in expect.ecc_trees:
                    rows.extend(bad_rows(state, walk_tree(state, tree, key_dims, model.root_checked)))
                rows += [overflow_row(bad) for bad in expect.overflow_rows]
                now = expect.verdict()
                fixed = now
                if rows and all(row.correctable for row in rows):
                    flows = set(expect.linear) | set(expect.overflow_fixed)
                    fixed = tuple(int(v) for v in classify(flows, False, False))
                marked = now
                hidden = tuple(overflow_row(bad) for bad in expect.overflow_hidden)
                if hidden:
                    marked = tuple(int(v) for v in classify(set(), bool(expect.ecc_trees), True))
                out[index] = Judged(now, fixed, tuple(rows), marked, hidden)
            start = end
        return out

    def overflow_rows(self, stamp, lane):
        view = self.model.state_at(stamp, lane).overflow_view(self.ovf_check)
        return [overflow_row(bad) for bad in view.failing], [overflow_row(bad) for bad in view.hidden]


def row_key(row):
    return (row.place(), row.codeword)


# Replaces the protection scoreboard's answer check. `corrected` holds the rows a lane has been seen to
# correct and `marked` the hidden entries it has been seen to mark, so that neither answer may go back.
class OverflowScoreboard(ExtScoreboard):
    def check_answers(self):
        if not self.unchecked:
            return
        pending, self.unchecked = self.unchecked, []
        judged = self.ext.host.judge([record.key for record, _ in pending], [res.stamp for _, res in pending],
                                     self.lane)
        for (record, res), judge in zip(pending, judged):
            got = res.verdict()
            where = (f"key tag {record.tag:#06x} accepted in cycle {record.accepted}: {record.key} at stamp "
                     f"{res.stamp}")
            single = {row_key(row) for row in judge.rows if row.correctable}
            hidden = {row_key(row) for row in judge.hidden}
            if hidden and hidden <= self.marked and got != judge.marked:
                self.fail(f"{where} gave {got}, but its lane had already marked the entry, so expected "
                          f"{judge.marked}")
            if got == judge.now:
                if judge.now != judge.fixed and single <= self.corrected:
                    self.fail(f"{where} gave {got}, but its rows were already read corrected in this lane")
                for row in single:
                    self.first_error.setdefault(row, record.accepted)
                    self.last_error[row] = record.accepted
            elif got == judge.fixed:
                for row in single - self.corrected:
                    self.first_fixed[row] = record.accepted
                self.corrected |= single
                self.fixed_results += 1
            elif got == judge.marked:
                for row in hidden - self.marked:
                    self.first_marked[row] = record.accepted
                self.marked |= hidden
            else:
                alternatives = [answer for answer in (judge.fixed, judge.marked) if answer != judge.now]
                self.fail(f"{where} gave (status, cause, flow) {got}, expected {judge.now}"
                          + "".join(f" or {answer}" for answer in alternatives)
                          + f" ({self.oracle.explain(record.key, res.stamp, self.lane)})")
            if res.status != 1 and res.flow:
                self.fail(f"{where}: flow {res.flow:#x} on a result that is not a hit")
            if res.status == 1:
                self.ext.stats.hit(self.lane, res.flow, record.length, res.stamp, record.accepted)
            elif res.status == 2 and res.cause == 1:
                failing = [row for row in judge.rows if row_key(row) not in self.corrected]
                self.ext.elog.lookup(lookup_location(self.lane, failing[0] if failing else judge.rows[0]))
            elif res.status == 2 and res.cause == 3:
                self.ext.elog.lookup(self.overflow_location(res.stamp))

    # the lowest entry still failing in this lane, uncorrectable only when the lane has marked it
    def overflow_location(self, stamp):
        failing, hidden = self.ext.host.overflow_rows(stamp, self.lane)
        rows = [row for row in failing if row_key(row) not in self.corrected]
        rows += [replace(row, correctable=False) for row in hidden if row_key(row) in self.marked]
        if not rows:
            self.fail(f"cause 3 at stamp {stamp} with no overflow entry failing in lane {self.lane}")
        return lookup_location(self.lane, min(rows, key=lambda row: row.row))


class OverflowEnv(ExtEnv):
    def build_phase(self):
        super().build_phase()
        self.host = OverflowHostModel(self.cfg, build=BUILD_COMPLETE, ovf_check="secded")
        self.ring.host_model = self.host
        for board in self.scoreboards:
            board.__class__ = OverflowScoreboard
            board.oracle = self.host
            board.marked = set()
            board.first_marked = {}

    def on_block_reset(self):
        super().on_block_reset()
        for board in self.scoreboards:
            board.marked = set()
            board.first_marked = {}

    def offer(self, make_key, rate):
        for source in self.sources:
            source.make_key = make_key
            source.saturate = rate >= 1.0
            source.rate = rate


class OverflowEccTest(ExtTest):
    budget = 80_000

    def build_phase(self):
        self.env = OverflowEnv("env", self)

    # a generous bound on one pass of the scrub walk, which reads every index up to the last leaf row
    def walk_cycles(self, env):
        return env.cfg.leaf_rows * (env.latency + 40) + 2000

    async def install(self, env, rng):
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        ports = OverflowPorts(env.cfg, rng)
        await env.load(ports.fill())
        keys = PortEntryKeys(ports, tree_rules=[tree.rule(flow) for flow in FLOWS])
        return tree, ports, keys

    async def wait_corrected(self, env, before, count, limit):
        start = env.bench.cycle
        while (await env.ecc_counts())[0] < before + count:
            if env.bench.cycle - start > limit:
                env.bench.fail(f"ECC_CORRECTED did not reach {before + count} within {limit} cycles")
            await env.bench.wait(100)


# (entry, codeword bit, written valid): mask, value, flow and valid bits, a check bit and the overall
# parity bit
SINGLE_CASES = ((3, 5, 1), (7, 400, 1), (12, 675, 1), (0, 688, 1), (15, 692, 1), (9, 699, 1), (10, 100, 0))


@pyuvm.test()
class OverflowSingleErrorTest(OverflowEccTest):
    """Single-bit errors planted in overflow entries make every key of a lane an error with cause 3 until
    the lookup's hint has the scrubber correct the entry, a walk scrub corrects an entry that no key met,
    and one scrub corrects an overflow entry and a tree row at the same index."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.setup(inject=True)
        _, ports, keys = await self.install(env, rng)
        env.offer(keys, 0.5)
        bound = 4 * 8 * (8 + 1) + 2 * env.cfg.max_batch + 2 * env.latency + 8

        # lookups meet the error and hint the scrubber, whose walk is stopped
        for index, position, valid in SINGLE_CASES:
            if not valid:
                await env.load(ports.write(index, valid=0))
                codeword = OVF_CODE.inject(0, [position])
                command = ovf_write(index, OverflowEntry(), inject=[position])
            else:
                codeword = ports.codeword(index, [position])
                command = ports.rewrite(index, inject=[position])
            key = (place_of(index), codeword)
            corrected, uncorrected = await env.ecc_counts()
            errors = [board.causes.get(3, 0) for board in env.scoreboards]
            start = bench.cycle
            await env.load(command)
            took = await until_corrected(env, key, 6000)
            await bench.wait(2 * env.latency)
            env.check_answers()
            seen = [board.causes.get(3, 0) - before for board, before in zip(env.scoreboards, errors)]
            recovery = [board.last_error[key] - board.first_error[key] - env.latency
                        if key in board.first_error else None for board in env.scoreboards]
            self.logger.info("measured: entry %d bit %d, %s cause-3 results by lane, corrected in both lanes "
                             "%d cycles after the write, last error key %s cycles after the first error result, "
                             "bound %d", index, position, seen, took, recovery, bound)
            bench.check(all(seen), f"entry {index} bit {position}: cause-3 results by lane {seen}")
            bench.check(all(cycles is not None and cycles <= bound for cycles in recovery),
                        f"entry {index} bit {position}: keys met the error {recovery} cycles after the first "
                        f"error result, bound {bound}")

            counts = await env.ecc_counts()
            bench.check(counts == (corrected + 2, uncorrected),
                        f"entry {index} bit {position}: ECC_CORRECTED and ECC_UNCORRECTED read {counts}, "
                        f"expected {(corrected + 2, uncorrected)}")
            env.stop_keys()
            await env.drain()
            env.check_answers()
            entries, dropped = await env.read_log()
            scrub = [location(SOURCE_SCRUB, 0, lane, place_of(index)) for lane in LANES]
            check_log(env, entries, dropped, expect_scrub=scrub, since=start)
            env.elog.reset()
            env.offer(keys, 0.5)

        # the walk finds an error that no key has met
        env.stop_keys()
        await env.drain()
        index = 6
        corrected, uncorrected = await env.ecc_counts()
        start = bench.cycle
        await env.load(ports.rewrite(index, inject=[333]))
        await env.set_scrub(4)
        env.bench.budget += 2 * self.walk_cycles(env)
        await self.wait_corrected(env, corrected, 2, self.walk_cycles(env))
        await env.set_scrub(0)
        await bench.wait(200)
        errors = [board.causes.get(3, 0) for board in env.scoreboards]
        env.offer(keys, 0.5)
        await bench.wait(500)
        env.stop_keys()
        await env.drain()
        seen = [board.causes.get(3, 0) - before for board, before in zip(env.scoreboards, errors)]
        bench.check(not any(seen), f"cause-3 results by lane {seen} after the walk corrected entry {index}")
        env.check_answers()
        entries, dropped = await env.read_log()
        check_log(env, entries, dropped, expect_scrub=[location(SOURCE_SCRUB, 0, lane, place_of(index))
                                                       for lane in LANES], since=start)
        counts = await env.ecc_counts()
        bench.check(counts == (corrected + 2, uncorrected), f"ECC counts {counts} after the walk scrub")
        env.elog.reset()

        # an overflow entry and a spare-tree leaf row at one index, both with a single error; one scrub
        # finds both, so neither location is logged twice
        index = 2
        spare = env.cfg.spare
        leaf_place = (spare, 12, 3, index)
        corrected, uncorrected = await env.ecc_counts()
        start = bench.cycle
        await env.load(ports.rewrite(index, inject=[512]) + [slot_write(spare, index, 3, EMPTY_SLOT, inject=[11])])
        await env.set_scrub(4)
        await self.wait_corrected(env, corrected, 4, self.walk_cycles(env))
        await bench.wait(1000)
        await env.set_scrub(0)
        await bench.wait(200)
        counts = await env.ecc_counts()
        bench.check(counts == (corrected + 4, uncorrected),
                    f"ECC counts {counts}, expected {(corrected + 4, uncorrected)} for two rows in two lanes")
        env.check_answers()
        entries, dropped = await env.read_log()
        expected = [location(SOURCE_SCRUB, 0, lane, place) for lane in LANES for place in (place_of(index), leaf_place)]
        check_log(env, entries, dropped, expect_scrub=expected, since=start)
        twice = [f"{entry.location} x{entry.count + 1}" for entry in entries
                 if entry.location in expected and entry.count]
        bench.check(not twice, f"rows found by more than one scrub: {twice}")
        order = [entry.location for entry in entries]
        for lane in LANES:
            first, second = (location(SOURCE_SCRUB, 0, lane, place) for place in (place_of(index), leaf_place))
            if first in order and second in order:
                bench.check(order.index(first) < order.index(second),
                            f"lane {lane}: the scrub logged the leaf row before the overflow entry")
        env.elog.reset()

        # hits on overflow entries count for their flows as tree hits do
        await env.final_drain()
        await env.check_final_stamp()


@pyuvm.test()
class OverflowCauseOrderTest(OverflowEccTest):
    """A double error on a leaf row that some keys read, a single error in an overflow entry and a
    second flow index on a tree rule from the overflow table, together: keys on the leaf row get cause 1,
    the others cause 3 until the entry is corrected, and only then the conflict shows as cause 2."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.setup(inject=True)
        tree, ports, _ = await self.install(env, rng)
        rule, row, slot = tree.rules[6]
        other = tree.rule(7)
        conflict = rule_megaflow(other)
        index = 3
        await env.load(ovf_write(8, replace(overflow_entry(conflict), flow=99)))
        ports.held.pop(8, None)
        keys = MegaflowKeys([rule_megaflow(rule), conflict] + list(ports.held.values()))
        env.offer(keys, 0.5)
        await bench.wait(200)

        before = {cause: [board.causes.get(cause, 0) for board in env.scoreboards] for cause in (1, 2, 3)}
        await env.load([slot_write(0, row, slot, rule, inject=[120, 380])] + ports.rewrite(index, inject=[44]))
        await until_corrected(env, (place_of(index), ports.codeword(index, [44])), 6000)
        await bench.wait(600)
        env.check_answers()
        seen = {cause: [board.causes.get(cause, 0) - earlier for board, earlier in zip(env.scoreboards, counts)]
                for cause, counts in before.items()}
        self.logger.info("measured: results by cause and lane %s", seen)
        bench.check(all(seen[1]) and all(seen[2]) and all(seen[3]), f"results by cause and lane {seen}")

        await env.load([slot_write(0, row, slot, rule), *ovf_write(8, OverflowEntry())])
        env.stop_keys()
        await env.drain()
        await bench.wait(200)
        env.check_answers()
        entries, dropped = await env.read_log()
        check_log(env, entries, dropped, expect_scrub=[location(SOURCE_SCRUB, 0, lane, place_of(index))
                                                       for lane in LANES])
        env.elog.reset()
        await env.check_final_stamp()


def cause3(env):
    return [board.causes.get(3, 0) for board in env.scoreboards]


def since(env, before):
    return [count - earlier for count, earlier in zip(cause3(env), before)]


@pyuvm.test()
class OverflowDoubleErrorTest(OverflowEccTest):
    """A double-bit error planted in an overflow entry makes every key of the lane an error with cause 3
    from the key behind the write on, until the host rewrites the entry. Scrubs and lookups log it as
    uncorrectable and nothing corrects it. Two equal injection positions write the entry clean, and an
    invalid entry with a double error fails keys as well."""

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.setup(inject=True)
        _, ports, keys = await self.install(env, rng)
        env.offer(keys, 0.5)
        index = 4
        place = place_of(index)

        # equal positions cancel
        before = cause3(env)
        await env.load(ports.rewrite(index, inject=[200, 200]))
        await bench.wait(400)
        env.check_answers()
        bench.check(not any(since(env, before)),
                    f"cause-3 results by lane {since(env, before)} after a write with two equal positions")

        # the lookup decodes every entry, so keys fail from the write on, before any scrub read
        start = bench.cycle
        before = cause3(env)
        await env.load(ports.rewrite(index, inject=[130, 690]))
        await bench.wait(600)
        env.check_answers()
        bench.check(all(since(env, before)), f"cause-3 results by lane {since(env, before)} with no scrub read "
                                             f"of the double error")
        await env.set_scrub(2)
        env.bench.budget += 2 * self.walk_cycles(env)
        await bench.wait(2500)
        await env.set_scrub(0)
        env.stop_keys()
        await env.drain()
        await bench.wait(200)
        env.check_answers()
        corrected, uncorrected = await env.ecc_counts()
        env.check_answers()
        entries, dropped = await env.read_log()
        scrub = [location(SOURCE_SCRUB, 1, lane, place) for lane in LANES]
        check_log(env, entries, dropped, expect_scrub=scrub, since=start)
        bench.check(corrected == 0, f"ECC_CORRECTED reads {corrected} with only a double error planted")
        events = sum(entry.count + 1 for entry in entries if entry.location.uncorrectable)
        bench.check(uncorrected == events + dropped,
                    f"ECC_UNCORRECTED reads {uncorrected}, the log holds {events} events and dropped {dropped}")
        # 2,500 cycles hold two passes of the walk over 32 indices, but not over 1,280
        passes = [entry.count + 1 for entry in entries if entry.location in scrub]
        least = 2 if env.cfg.leaf_rows <= 32 else 1
        bench.check(all(count >= least for count in passes), f"scrub reads that found the entry, by lane: {passes}")
        lookups = [entry.location for entry in entries if entry.location.source == SOURCE_LOOKUP]
        bench.check(lookups and all(loc.uncorrectable and loc.level == LEVEL_OVERFLOW and loc.row == index
                                    for loc in lookups), f"lookup entries {[str(loc) for loc in lookups]}")
        env.elog.reset()

        # keys still fail until the host rewrites the entry, and a later pass finds nothing
        before = cause3(env)
        env.offer(keys, 0.5)
        await bench.wait(300)
        await env.load(ports.rewrite(index))
        await env.set_scrub(2)
        await bench.wait(1500)
        await env.set_scrub(0)
        env.stop_keys()
        await env.drain()
        await bench.wait(200)
        env.check_answers()
        bench.check(all(since(env, before)),
                    f"cause-3 results by lane {since(env, before)} between the scrub passes and the rewrite")
        env.check_answers()
        entries, dropped = await env.read_log()
        stray = [str(entry.location) for entry in entries if entry.location.source == SOURCE_SCRUB]
        bench.check(not stray and not dropped, f"scrub entries {stray} after the rewrite, {dropped} dropped")
        check_log(env, entries, dropped)
        counts = await env.ecc_counts()
        bench.check(counts[0] == 0, f"ECC_CORRECTED reads {counts[0]} after the rewrite")
        env.elog.reset()

        # an entry written invalid, with two flips, fails keys as well
        other = 13
        await env.load(ports.write(other, valid=0))
        env.offer(keys, 0.5)
        start = bench.cycle
        before = cause3(env)
        await env.load(ovf_write(other, OverflowEntry(), inject=[0, 1]))
        await bench.wait(300)
        env.check_answers()
        bench.check(all(since(env, before)), f"cause-3 results by lane {since(env, before)} after an invalid "
                                             f"entry was written with a double error")
        await env.set_scrub(2)
        await bench.wait(self.walk_cycles(env))
        await env.set_scrub(0)
        await bench.wait(200)
        await env.load(ovf_write(other, OverflowEntry()))
        await bench.wait(200)
        env.stop_keys()
        await env.drain()
        env.check_answers()
        entries, dropped = await env.read_log()
        check_log(env, entries, dropped, expect_scrub=[location(SOURCE_SCRUB, 1, lane, place_of(other))
                                                       for lane in LANES], since=start)
        env.elog.reset()
        await env.check_final_stamp()


@pyuvm.test()
class OverflowScrubRaceTest(OverflowEccTest):
    """An entry planted with a single-bit error and rewritten with another flow a few overflow writes
    later, over and over while the scrubber runs, so that rewrites land between a scrub read of the entry
    and its correction. Keys on the entry must never see the corrected old data after the rewrite."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.setup(inject=True, scrub=1)
        _, ports, _ = await self.install(env, rng)
        index = 5
        others = [other for other in range(env.cfg.ovf_entries) if other != index]
        base = ports.held[index]
        env.offer(MegaflowKeys(ports.held.values(), focus=[base], focus_ratio=0.7), 0.2)

        # every plant has its own flow and bit, so every planted codeword differs
        end = bench.cycle + 6000
        planted = 0
        while bench.cycle < end:
            flow = 400 + planted % 200
            planted_entry = replace(overflow_entry(base), flow=flow)
            position = 10 + (planted * 37) % 680
            commands = ovf_write(index, planted_entry, inject=[position])
            for other in rng.sample(others, 3):
                commands += ports.write(other)
            commands += ovf_write(index, replace(overflow_entry(base), flow=flow + 200))
            env.submit(commands)
            planted += 1
            while env.ring.outstanding > 24:
                await bench.wait(4)
        await env.wait_commands()
        await bench.wait(1000)
        await env.set_scrub(0)
        env.stop_keys()
        await env.drain()
        await bench.wait(200)
        env.check_answers()

        corrected, _ = await env.ecc_counts()
        env.check_answers()
        entries, dropped = await env.read_log()
        found = sum(entry.count + 1 for entry in entries
                    if entry.location.source == SOURCE_SCRUB and entry.location.place() == place_of(index))
        cancelled = found - corrected
        self.logger.info("measured: %d plants, %d scrub reads found the entry, %d corrected, %d cancelled",
                         planted, found, corrected, cancelled)
        bench.check(dropped == 0, f"{dropped} error events dropped")
        bench.check(cancelled > 0, f"no correction was cancelled ({found} findings, {corrected} corrected)")
        await env.final_drain()
        await env.check_final_stamp()


@pyuvm.test()
class ScrubWalkFromResetTest(OverflowEccTest):
    """Single-bit errors planted after reset in a leaf row of the spare tree and in an overflow entry that
    no command uses, with no write to SCRUB_PERIOD: the walk corrects both rows in both lanes and logs them
    within the pass time stated for the reset value. Keys sent afterwards get the clean answers."""

    scrub_walk = True
    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        rng = random.Random(env.seed)
        period = regmap.BY_NAME["SCRUB_PERIOD"].reset_value(cfg)
        indices = max(cfg.leaf_rows, cfg.rows(cfg.levels), cfg.ovf_entries)
        pass_cycles = indices * (period + 2 * env.latency + 8)
        init_low, init_high = env.init_window
        deadline = init_low + pass_cycles
        self.logger.info("init_done rose in cycles %d to %d, one pass of %d indices takes at most %d cycles",
                         init_low, init_high, indices, pass_cycles)

        await env.setup(scrub=None, inject=True)
        buffers = ReadBuffers(env)
        buffers.scrubbing = True
        got = await env.regs.read(regmap.SCRUB_PERIOD)
        bench.check(got == period, f"SCRUB_PERIOD reads {got:#x} with no write, its reset value is {period:#x}")
        # the last leaf row of the spare tree and the last overflow entry, written by nothing else
        spare = cfg.spare
        row, slot = cfg.leaf_rows - 1, 5
        entry = cfg.ovf_entries - 1
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        ports = OverflowPorts(cfg, rng)
        await env.load([command for index in range(entry) for command in ports.write(index)])
        keys = PortEntryKeys(ports, tree_rules=[tree.rule(flow) for flow in FLOWS])
        rule = Rule(77, Key(src_port=0x2345), Lengths(src_port=16))
        leaf_place = (spare, LEVEL_LEAF, slot, row)
        corrected, uncorrected = await env.ecc_counts()
        await env.load([slot_write(spare, row, slot, rule, inject=[11])]
                       + ovf_write(entry, OverflowEntry(), inject=[rng.randrange(700)]))
        planted = bench.cycle
        earliest = init_low + entry * period
        bench.check(planted + 2 * env.latency < earliest,
                    f"the errors were planted by cycle {planted}, but the walk may read entry {entry} from cycle "
                    f"{earliest}")

        # back-to-back reads near the bound, so that the cycle of the last correction is known closely
        while True:
            access = env.regs.post(RegAccess(False, ECC_CORRECTED))
            await access.done.wait()
            if access.data >= corrected + 4:
                break
            if access.addr_done > deadline:
                bench.fail(f"ECC_CORRECTED reads {access.data} in cycle {access.addr_done}, {deadline - init_low} "
                           f"cycles after init_done, expected {corrected + 4} within one pass")
            if deadline - bench.cycle > 400:
                await bench.wait(200)
        done = access.addr_done
        self.logger.info("measured: both rows corrected in both lanes by cycle %d, %d cycles after init_done, "
                         "bound %d", done, done - init_low, pass_cycles)
        counts = await env.ecc_counts()
        bench.check(counts == (corrected + 4, uncorrected),
                    f"ECC_CORRECTED and ECC_UNCORRECTED read {counts}, expected {(corrected + 4, uncorrected)}")

        entries, dropped = await env.read_log()
        scrub = [location(SOURCE_SCRUB, 0, lane, place) for lane in LANES for place in (place_of(entry), leaf_place)]
        check_log(env, entries, dropped, expect_scrub=scrub, since=planted)
        latest = env.stamp_of(done)
        for item in entries:
            if item.location in scrub:
                bench.check(item.count == 0, f"{item.location} logged {item.count + 1} times")
                bench.check(item.time <= latest, f"{item.location}: ELOG_TIME {item.time}, after the "
                                                 f"timestamp {latest} of cycle {done}")
        env.elog.reset()

        # both lanes read back the corrected codewords
        reads = [buffers.command(spare, READ_LEVEL_LEAF, row, slot, lane) for lane in LANES]
        reads += [buffers.command(0, READ_LEVEL_OVERFLOW, entry, 0, lane) for lane in LANES]
        await env.wait_commands()
        for record in reads:
            _, status = split_image(record.data)
            bench.check(status == 0, f"{record.name()}: status word {status:#x} after the walk")
        bench.check(buffers.checked["scrubbed"] == 4, f"reads that found the rows corrected: {buffers.summary()}")

        env.offer(keys, 0.5)
        await bench.wait(1000)
        env.stop_keys()
        await env.drain()
        env.check_answers()
        causes = [dict(board.causes) for board in env.scoreboards]
        bench.check(all(board.answers.get(1, 0) for board in env.scoreboards), "no hit after the walk")
        bench.check(not any(board.answers.get(2, 0) for board in env.scoreboards),
                    f"error results after the walk corrected both rows, causes by lane {causes}")
        await env.check_final_stamp()
