import copy
import os
import random

import pyuvm

from dv.builder import Builder
from dv.gen.keys import random_key
from dv.gen.mixes import generate
from dv.gen.split import key_in_megaflow
from dv.model import CmdStatus, Key, Lengths, Opcode, Rule, fence, flush, map_write, node_write, nop, slot_write
from dv.model import regs as regmap
from dv.model import stats as statsmap
from dv.model.elog import LEVEL_OVERFLOW
from dv.model.readback import READ_BYTES, read_size
from dv.model.validate import READ_LEVEL_COUNTER, READ_LEVEL_LEAF
from dv.tb.stream import ReadyPattern
from dv.tb.traffic import RuleKeys
from dv.tests.test_overflow import OverflowEnv, OverflowPorts, OverflowScoreboard, row_key
from dv.tests.test_read import ReadTest, every_kind
from dv.tests.test_update import bad_prefix, bad_row, chained_fence, chained_nop

MIXES = ("acl", "fw", "ipc")
RULE_CODEWORD = 403
NODE_CODEWORD = 56
OVERFLOW_CODEWORD = 700
AXI_ID_CPL = 1
AXI_ID_EXPORT = 3
HOT_FLOWS = 4
FLOWS = 64
LANES = (0, 1)
STEP_KINDS = {
    "rewrite": 8, "batch": 6, "failing": 3, "insert": 3, "delete": 2, "overflow": 3, "rebuild": 1, "map": 1,
    "fence": 2, "flush": 3, "read": 6, "plant": 2, "stall": 2, "drift": 1, "export": 1, "sweep": 1, "held": 1,
    "bus": 1, "rates": 2, "shares": 1,
}


def chain(commands):
    heads = [index for index, command in enumerate(commands) if command.opcode != Opcode.OVF_MASK]
    for index in heads[:-1]:
        commands[index].chain = 1
    return commands


def tokens_of(commands):
    return sum(1 for command in commands if command.opcode not in (Opcode.OVF_MASK, Opcode.NOP))


# keys of the tree rules, of the overflow entries and random keys, with a share on a few hot rules
class SoakKeys:
    def __init__(self, rules, overflow, hot):
        self.tree_keys = RuleKeys(rules, hit_ratio=0.6, focus=hot, focus_ratio=0.25)
        self.overflow = overflow

    def __call__(self, rng):
        draw = rng.random()
        if draw < 0.15 and self.overflow.held:
            megaflow = self.overflow.held[rng.choice(sorted(self.overflow.held))]
            return key_in_megaflow(megaflow, rng), rng.choice((64, 64, 1500, 9600))
        if draw < 0.2:
            return random_key(rng), 64
        return self.tree_keys(rng)


# A key that reads a tree row with a single-bit error while an overflow entry fails its check gets
# cause 1, or cause 3 once its lane has corrected the tree row and not yet the entry. The protection
# judge takes only the answer with every row as stored or with every row corrected, because no other
# test plants errors in both tables at once, so this state is judged here and the tree rows are then
# held as corrected in the lane.
class SoakScoreboard(OverflowScoreboard):
    def check_answers(self):
        if not self.unchecked:
            return
        pending, self.unchecked = self.unchecked, []
        judged = self.ext.host.judge([record.key for record, _ in pending], [res.stamp for _, res in pending],
                                     self.lane)
        # keys in order, the others judged by the protection judge in runs between the ones judged here
        run = []
        for (record, res), judge in zip(pending, judged):
            tree_rows = [row for row in judge.rows if row.level != LEVEL_OVERFLOW]
            entry_rows = [row for row in judge.rows if row.level == LEVEL_OVERFLOW] + list(judge.hidden)
            if (res.verdict() == (2, 3, 0) and judge.now == (2, 1, 0) and entry_rows and tree_rows
                    and all(row.correctable for row in tree_rows)):
                self.unchecked = run
                super().check_answers()
                run = []
                seen = all(row_key(row) in self.corrected for row in tree_rows)
                self.corrected |= {row_key(row) for row in tree_rows}
                self.partly_fixed.append((record.accepted, res.stamp, seen))
                self.ext.elog.lookup(self.overflow_location(res.stamp))
                continue
            if (res.verdict() == judge.now == (2, 1, 0) and tree_rows
                    and all(row_key(row) in self.corrected for row in tree_rows)):
                self.fail(f"key tag {record.tag:#06x} accepted in cycle {record.accepted} at stamp {res.stamp} "
                          f"gave cause 1, but its tree rows were already read corrected in this lane")
            run.append((record, res))
        self.unchecked = run
        super().check_answers()


class SoakEnv(OverflowEnv):
    def build_phase(self):
        super().build_phase()
        for board in self.scoreboards:
            board.__class__ = SoakScoreboard
            board.partly_fixed = []


@pyuvm.test()
class RandomSoakTest(ReadTest):
    """Every kind of host command in random order under keys in both lanes, output stalls of one or both
    lanes, the scrubber and the export sweep, with the export ring and the completion ring held full at
    times. Every result, completion, read buffer, export record and flush count is checked against the
    model, and the run must finish within its cycle budget."""

    steps = int(os.environ.get("ERY_SOAK_STEPS", "24"))
    budget = 2_000 * steps + 40_000

    def build_phase(self):
        self.env = SoakEnv("env", self)

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        rng = random.Random(env.seed * 13 + 5)
        mix = rng.choice(MIXES)
        sweep = rng.choice((0, 64, 400, 2000))
        buffers = await self.begin(env, scrub=rng.choice((16, 64, 256)), sweep=sweep, maint=rng.choice((2, 4)),
                                   token_share=rng.choice((2, 4, 8)), inject=True)
        buffers.scrubbing = True

        # rule set, half of it held back for inserts
        # few flows, so that the flushes of every hit flow at the end stay short
        rules = generate(mix, rng.randrange(1000), 200, max_flows=FLOWS).rules
        rng.shuffle(rules)
        builder = Builder(cfg)
        result = builder.build(rules[: len(rules) // 2])
        await env.load(result.commands)
        placed = [entry[0] for entry in result.placed]
        spare_rules = list(result.unplaced) + rules[len(rules) // 2:]
        bench.check(len(placed) > 20, f"only {len(placed)} rules placed from the {mix} mix")
        overflow = OverflowPorts(cfg, rng)
        await env.load([command for index in range(cfg.ovf_entries // 2) for command in overflow.write(index)])
        hot = rng.sample(placed, HOT_FLOWS)
        keys = SoakKeys(placed, overflow, hot)
        for lane, source in enumerate(env.sources):
            source.make_key = keys
            source.saturate = lane == 0
            source.rate = 0.8
            env.monitors[lane].pattern = ReadyPattern(env.seed * 2 + lane, probability=rng.choice((0.8, 0.95, 1.0)))
        env.mem.aw_ready_p = 0.8
        env.mem.w_ready_p = 0.85

        state = {"sweep": sweep, "clean": set(), "planted": [], "planted_nodes": [], "planted_entries": [],
                 "held_steps": 0, "full": 0}
        failing = []
        tally = {kind: 0 for kind in STEP_KINDS}

        def fresh_flow():
            return rng.randrange(1, FLOWS)

        def rewrite(inject=None):
            live = [rule for rule in placed if rule in builder.rule_id]
            old = rng.choice(hot if rng.random() < 0.3 else live)
            moved = Rule(fresh_flow(), old.value, old.lengths)
            if moved in builder.rule_id:
                return []
            placed[placed.index(old)] = moved
            if old in hot:
                hot[hot.index(old)] = moved
            update = builder.rewrite(old, moved)
            if inject is None:
                return update.commands
            tree, row, slot = update.location
            state["planted"].append(moved)
            return [slot_write(tree, row, slot, moved, inject=inject)]

        def refresh_keys():
            live = [rule for rule in placed if rule in builder.rule_id]
            keys.tree_keys.rules = live
            keys.tree_keys.focus = [rule for rule in hot if rule in builder.rule_id] or live[:1]

        def bait():
            tree, row, slot = rng.choice(sorted(builder.location.values()))
            return slot_write(tree, row, slot, Rule(fresh_flow(), Key(), Lengths()))

        def random_read(lane=None):
            targets = every_kind(cfg, builder, rng, hot)
            allowed = [target for target in targets if target[1] != READ_LEVEL_COUNTER
                       or (not state["sweep"] and target[2] in state["clean"])]
            if not state["sweep"] and state["clean"] and rng.random() < 0.4:
                allowed.append((rng.randrange(16), READ_LEVEL_COUNTER, rng.choice(sorted(state["clean"])), 0))
            tree, level, row, slot = rng.choice(allowed)
            return buffers.command(tree, level, row, slot, rng.randrange(2) if lane is None else lane,
                                   odd=rng.random() < 0.5)

        async def set_sweep(period):
            # a counter read that a sweep clear could overtake has no exact expectation, so none is left in
            # flight when the sweep starts again
            if period:
                await bench.wait_until(lambda: not any(record.level == READ_LEVEL_COUNTER
                                                       for record in buffers.outstanding()),
                                       20_000, "the counter reads before the sweep restarts")
                state["clean"] = set()
            await env.regs.write(statsmap.SWEEP_PERIOD, period)
            state["sweep"] = period

        def stall_both(length):
            start = bench.cycle + rng.randrange(4)
            for monitor in env.monitors:
                monitor.pattern.stall(start + rng.randrange(8), length)

        for _ in range(self.steps):
            kind = rng.choices(list(STEP_KINDS), weights=list(STEP_KINDS.values()))[0]
            tally[kind] += 1
            if kind == "rewrite":
                commands = rewrite()
                if not commands:
                    continue
                command = commands[0]
                place = (command.tree, READ_LEVEL_LEAF, command.row, command.slot)
                if rng.random() < 0.5:
                    buffers.command(*place, rng.randrange(2))
                env.submit(commands)
                buffers.command(*place, rng.randrange(2))
            elif kind == "batch":
                batch = []
                size = rng.randint(2, cfg.max_batch - 3)
                while tokens_of(batch) < size:
                    batch += rewrite() if rng.random() < 0.7 else overflow.write(rng.randrange(cfg.ovf_entries))
                closing = rng.choice(([], [nop()], [fence()], [flush(rng.choice(hot).flow)]))
                if closing and closing[0].opcode == Opcode.FENCE and rng.random() < 0.5:
                    stall_both(rng.randint(20, 200))
                batch = chain(batch + closing)
                if rng.random() < 0.5:
                    random_read()
                env.submit(batch)
                if rng.random() < 0.5:
                    random_read()
            elif kind == "failing":
                # drafts are groups, so that the break never falls between the halves of an overflow write
                groups = [[bait()] if rng.random() < 0.7 else overflow.write(rng.randrange(cfg.ovf_entries), draft=True)
                          for _ in range(rng.randint(0, cfg.max_batch - 1))]
                at = rng.randint(0, len(groups))
                drafts = [command for group in groups[:at] for command in group]
                later = [command for group in groups[at:] for command in group]
                breaker = rng.choice(("row", "prefix", "map", "nop", "fence", "read", "long"))
                if breaker == "read":
                    entries = chain(drafts + [bait()])
                    entries[-1].chain = 1
                    first = len(env.ring.history)
                    env.submit(entries)
                    record = random_read()
                    failing.append((first, len(env.ring.history)))
                    bench.check(record.expected.status == CmdStatus.BAD_BATCH,
                                f"the model gave {record.expected.completion} for a READ that follows a chain")
                    continue
                if breaker == "long":
                    batch = chain([bait() for _ in range(cfg.max_batch + 1)])
                else:
                    make = {"row": lambda: bad_row(cfg), "prefix": bad_prefix,
                            "map": lambda: map_write(1 << cfg.trees), "nop": chained_nop,
                            "fence": chained_fence}[breaker]
                    # a chained NOP or FENCE never ends the batch, so that it cannot open one into the next step
                    if breaker in ("nop", "fence") and not later:
                        later.append(bait())
                    batch = chain(drafts + [make()] + later)
                first = len(env.ring.history)
                env.submit(batch)
                failing.append((first, len(env.ring.history)))
            elif kind == "insert" and spare_rules:
                saved = copy.deepcopy(builder)
                rule = spare_rules.pop()
                update = builder.insert(rule)
                if not update.ok:
                    builder = saved
                    continue
                placed.append(rule)
                commands = update.commands
                if tokens_of(commands) <= cfg.max_batch and rng.random() < 0.5:
                    commands = chain(commands)
                env.submit(commands)
                refresh_keys()
            elif kind == "delete":
                live = [rule for rule in placed if rule in builder.rule_id and rule not in hot]
                if len(live) > 20:
                    rule = rng.choice(live)
                    env.submit(builder.delete(rule).commands)
                    placed.remove(rule)
                    spare_rules.insert(0, rule)
                    refresh_keys()
            elif kind == "overflow":
                index = rng.randrange(cfg.ovf_entries)
                env.submit(overflow.write(index, valid=int(rng.random() < 0.8)))
            elif kind == "rebuild":
                saved = copy.deepcopy(builder)
                tree = rng.choice(builder.live_trees())
                update = builder.rebuild(tree)
                if not update.ok:
                    builder = saved
                    continue
                commands = update.commands
                tail = rng.randint(1, cfg.max_batch)
                if rng.random() < 0.5:
                    chain(commands[-tail:])
                env.submit(commands)
            elif kind == "map":
                # the spare goes live for a while, and any later rebuild or map step takes it out again
                env.submit([map_write(builder.live_mask | (1 << builder.spare if rng.random() < 0.5 else 0))])
            elif kind == "fence":
                if rng.random() < 0.6:
                    stall_both(rng.randint(20, 300))
                env.submit([fence()])
            elif kind == "flush":
                flow = rng.choice(hot).flow if rng.random() < 0.7 else rng.choice(placed).flow
                if rng.random() < 0.5:
                    stall_both(rng.randint(20, 300))
                env.submit([flush(flow)])
                if not state["sweep"]:
                    state["clean"].add(flow)
            elif kind == "read":
                for _ in range(rng.randint(1, 4)):
                    random_read()
            elif kind == "plant" and rng.random() < 0.4:
                positions = rng.sample(range(RULE_CODEWORD), rng.choice((1, 1, 2)))
                env.submit(rewrite(inject=positions))
            elif kind == "plant" and rng.random() < 0.4 and overflow.held:
                # every key of a lane meets an overflow entry, so a planted entry is rewritten soon
                index = rng.choice(sorted(overflow.held))
                positions = rng.sample(range(OVERFLOW_CODEWORD), rng.choice((1, 1, 1, 2)))
                env.submit(overflow.rewrite(index, inject=positions))
                state["planted_entries"].append(index)
            elif kind == "plant":
                tree = rng.choice([tree for tree in builder.live_trees() if builder.images[tree].nodes])
                (level, row), node = rng.choice(sorted(builder.images[tree].nodes.items()))
                positions = rng.sample(range(NODE_CODEWORD), rng.choice((1, 1, 2)))
                env.submit([node_write(tree, level, row, node, inject=positions)])
                state["planted_nodes"].append((tree, level, row, node))
            elif kind == "bus":
                # completions, export records and read data answered with an error now and then
                env.mem.fail_writes(awid=rng.choice((AXI_ID_CPL, AXI_ID_EXPORT)), skip=rng.randrange(4),
                                    every=rng.randint(1, 3), count=rng.randint(1, 3))
                targets = [target for target in every_kind(cfg, builder, rng, hot) if target[1] != READ_LEVEL_COUNTER]
                target = rng.choice(targets)
                buffers.command(*target, rng.randrange(2),
                                write_error=(rng.randrange(read_size(target[1]) // READ_BYTES),))
            elif kind == "drift":
                # one lane held at its output while batches pass, so that the other runs ahead by up to its
                # token FIFO, and a failing batch rolls back across the drift
                lane = rng.randrange(2)
                env.sources[lane].saturate = True
                env.monitors[lane].pattern.stall(bench.cycle, rng.randint(300, 700))
                for _ in range(rng.randint(2, 4)):
                    batch = []
                    while tokens_of(batch) < cfg.max_batch - 1:
                        batch += rewrite() if rng.random() < 0.6 else overflow.write(rng.randrange(cfg.ovf_entries))
                    env.submit(chain(batch))
                first = len(env.ring.history)
                env.submit(chain([bait() for _ in range(cfg.max_batch - 1)] + [bad_prefix()]))
                failing.append((first, len(env.ring.history)))
            elif kind == "stall":
                lanes = rng.choice(((0,), (1,), LANES))
                for lane in lanes:
                    env.monitors[lane].pattern.stall(bench.cycle + rng.randrange(10), rng.randint(10, 400))
            elif kind == "export" and not env.export.hold:
                if not state["sweep"]:
                    await set_sweep(64)
                # keys below saturation give the sweep free banks, so that the held ring fills
                env.export.hold = True
                state["held_steps"] = rng.randint(3, 20)
                for source in env.sources:
                    source.saturate = False
                    source.rate = 0.15
                start = bench.cycle
                await bench.wait_until(lambda: env.export.full, 10_000, "a full export ring", fail=False)
                state["full"] += env.export.full
                self.logger.info("export ring held from cycle %d to %d, %d records waiting", start, bench.cycle,
                                 env.export.backlog)
                # one of them may be the flow whose record the sweep holds for the full ring
                flows = {rng.choice(hot).flow for _ in range(2)} | {rng.choice(placed).flow for _ in range(2)}
                env.submit([flush(flow) for flow in sorted(flows)] + [fence()])
            elif kind == "sweep" and state["sweep"]:
                # counters of flows flushed once the sweep has stopped have exact expectations
                await set_sweep(0)
                flows = sorted({rule.flow for rule in rng.sample(hot, 2)})
                env.submit([flush(flow) for flow in flows])
                state["clean"].update(flows)
                for flow in flows:
                    for lane in LANES:
                        buffers.command(0, READ_LEVEL_COUNTER, flow, 0, lane)
            elif kind == "sweep":
                await set_sweep(rng.choice((64, 400, 2000)))
            elif kind == "held":
                # enough commands behind a held completion head to fill the completion ring
                env.ring.hold_cpl_head = True
                filler = [fence() if rng.random() < 0.03 else nop() for _ in range(env.ring.cpl_size)]
                filler[rng.randrange(len(filler))] = flush(rng.choice(hot).flow)
                env.submit(filler)
                random_read()
                env.submit(rewrite())
                await bench.wait(rng.randrange(300, 900))
                env.ring.hold_cpl_head = False
            elif kind == "rates":
                for source in env.sources:
                    source.saturate = rng.random() < 0.5
                    source.rate = rng.choice((0.2, 0.6, 0.9))
            elif kind == "shares":
                register, value = rng.choice(((regmap.TOKEN_SHARE, rng.choice((2, 3, 8, 16))),
                                              (regmap.MAINT_SHARE, rng.choice((2, 3, 4))),
                                              (statsmap.TS_PRESCALE, rng.randrange(8))))
                await env.regs.write(register, value)

            if env.export.hold:
                state["held_steps"] -= 1
                if state["held_steps"] <= 0:
                    env.export.release()

            # planted rows get a clean rewrite a few steps later, unless the builder has written them since
            if len(state["planted"]) > 2 or (state["planted"] and rng.random() < 0.2):
                rule = state["planted"].pop(0)
                if rule in builder.rule_id:
                    tree, row, slot = builder.location[builder.rule_id[rule]]
                    env.submit([slot_write(tree, row, slot, rule)])
            if state["planted_entries"] and rng.random() < 0.5:
                index = state["planted_entries"].pop(0)
                if index in overflow.held:
                    env.submit(overflow.rewrite(index))
            if len(state["planted_nodes"]) > 1 or (state["planted_nodes"] and rng.random() < 0.2):
                tree, level, row, node = state["planted_nodes"].pop(0)
                if builder.images[tree].nodes.get((level, row)) == node:
                    env.submit([node_write(tree, level, row, node)])
            await bench.wait(rng.randrange(0, 80))
            await bench.wait_until(lambda: env.ring.outstanding <= 40, 20_000, "room in the command ring")

        for rule in state["planted"]:
            if rule in builder.rule_id:
                tree, row, slot = builder.location[builder.rule_id[rule]]
                env.submit([slot_write(tree, row, slot, rule)])
        for index in state["planted_entries"]:
            if index in overflow.held:
                env.submit(overflow.rewrite(index))
        for tree, level, row, node in state["planted_nodes"]:
            if builder.images[tree].nodes.get((level, row)) == node:
                env.submit([node_write(tree, level, row, node)])
        env.export.hold = False
        env.export.release()
        await env.wait_commands(limit=40_000)
        env.mem.clear_write_errors()

        # every failing batch failed whole
        for first, end in failing:
            statuses = [entry.status for entry in env.ring.history[first:end]]
            bench.check(CmdStatus.OK not in statuses, f"a batch meant to fail completed with {statuses}")
        self.logger.info("mix %s, steps %s, %d tokens, %d commands, %d export records, %d flushes, export ring "
                         "full in %d holds", mix, tally, env.host.tokens, len(env.ring.history),
                         len(env.export.records), len(env.flush_log), state["full"])
        await set_sweep(0)
        await self.finish(env)
        await env.final_drain(slack=64)
        for lane, board in zip(LANES, env.scoreboards):
            expected = {"keys": board.results, "hits": board.answers.get(1, 0), "misses": board.answers.get(0, 0),
                        "errors": board.answers.get(2, 0), "tokens": env.host.tokens}
            for name, count in expected.items():
                value = await env.read_counter(lane, name)
                bench.check(value == count, f"lane {lane} LANE_{name.upper()} reads {value}, expected {count}")
        corrected, _ = await env.ecc_counts()
        self.logger.info("ECC_CORRECTED %d, results fixed by the scrubber %s, reads checked %s", corrected,
                         [board.fixed_results for board in env.scoreboards], buffers.summary())
        for board in env.scoreboards:
            if board.partly_fixed:
                self.logger.info("lane %d: cause 3 with a corrected tree row for keys (accepted, stamp, row seen "
                                 "corrected before) %s", board.lane, board.partly_fixed[:12])
