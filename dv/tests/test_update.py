import random

import pyuvm

from dv.builder import Builder
from dv.gen.mixes import generate
from dv.model import RULE_CODE, CmdStatus, Key, Lengths, Node, NodeKind, Opcode, Result, Rule, SlotData
from dv.model import fence, flush, map_write, node_write, nop, slot_write
from dv.model import regs as regmap
from dv.model.elog import ELOG_STATUS, LEVEL_LEAF, SOURCE_LOOKUP, SOURCE_SCRUB, Location
from dv.tb import EryTest
from dv.tb.ext_env import ExtTest, PortTree
from dv.tb.stream import ReadyPattern
from dv.tb.traffic import InRuleKeys, RuleKeys
from dv.tests.test_top import next_split

OK = CmdStatus.OK
ABORTED = CmdStatus.BATCH_ABORTED
LEAF_ROOT = Node(NodeKind.LEAF, 0, 0, 0)
HIT = 1
LANES = (0, 1)


def chain(commands):
    for command in commands[:-1]:
        command.chain = 1
    return commands


def port_rule(port, flow):
    return Rule(flow, Key(src_port=port), Lengths(src_port=16))


def verdict_name(verdict):
    status, cause, flow = verdict
    return {0: "miss", 1: f"hit {flow:#x}", 2: f"error cause {cause}"}[status]


# exact source-port rules on leaf row 0 of every live tree, whose root points at that row. Every write
# carries a flow index not used before, so that any token landing where it should not changes the answer
# of the keys on its port.
class PortTable:
    def __init__(self, cfg, per_tree=8):
        self.cfg = cfg
        self.trees = [tree for tree in range(cfg.trees) if cfg.reset_live_mask >> tree & 1]
        self.per_tree = per_tree
        self.held = {}
        self.flow = 0
        self.port = 0x100

    def fresh_flow(self):
        self.flow = self.flow % (self.cfg.flows - 1) + 1
        return self.flow

    def roots(self):
        return [node_write(tree, 0, 0, LEAF_ROOT) for tree in self.trees]

    def put(self, where, port, flow):
        self.held[where] = (port, flow)
        return slot_write(where[0], 0, where[1], port_rule(port, flow))

    def clear(self, where):
        self.held.pop(where, None)
        return slot_write(where[0], 0, where[1])

    def fill(self):
        commands = []
        for tree in self.trees:
            for slot in range(self.per_tree):
                self.port += 1
                commands.append(self.put((tree, slot), self.port, self.fresh_flow()))
        return commands

    def free(self, tree):
        return next(slot for slot in range(8) if (tree, slot) not in self.held)

    # new flows for `count` held rules, a rule twice only when there are too few; drafts leave the table
    # as it was, for batches meant to fail
    def rewrites(self, count, rng, draft=False):
        held = sorted(self.held)
        places = rng.sample(held, min(count, len(held)))
        places += rng.choices(held, k=count - len(places))
        if draft:
            return [slot_write(tree, 0, slot, port_rule(self.held[(tree, slot)][0], self.fresh_flow()))
                    for tree, slot in places]
        return [self.put(where, self.held[where][0], self.fresh_flow()) for where in places]

    @property
    def ports(self):
        return sorted(port for port, _ in self.held.values())


class PortKeys:
    def __init__(self, table, miss_ratio=0.1, ports=None):
        self.table = table
        self.miss_ratio = miss_ratio
        self.fixed = ports

    def __call__(self, rng):
        ports = self.fixed or self.table.ports
        port = rng.getrandbits(16) if rng.random() < self.miss_ratio else rng.choice(ports)
        key = Key(rng.getrandbits(32), rng.getrandbits(128), rng.getrandbits(128), port,
                  rng.getrandbits(16), rng.getrandbits(8), rng.getrandbits(8))
        return key, 64


# every result with its handshake cycle, by lane, beside the scoreboard's own record
def log_handshakes(env):
    log = ([], [])
    for lane, monitor in enumerate(env.monitors):
        def on_result(word, first, cycle, forward=monitor.on_result, entries=log[lane]):
            forward(word, first, cycle)
            entries.append((Result.unpack(word), cycle))
        monitor.on_result = on_result
    return log


def stall_outputs(env, lanes, start, length):
    for lane in lanes:
        env.monitors[lane].pattern.stall(start, length)
        env.analysis.write(("stall", length))


def saturate(env, make_key):
    for lane in LANES:
        env.sources[lane].make_key = make_key
        env.sources[lane].saturate = True


async def install_ports(env, per_tree=8):
    table = PortTable(env.cfg, per_tree)
    await env.load(table.roots() + table.fill())
    saturate(env, PortKeys(table))
    return table


class UpdateTest(EryTest):
    async def finish(self, env):
        bench = env.bench
        await env.wait_commands()
        await env.drain()
        await env.check_final_stamp()
        for lane in LANES:
            tokens = await env.read_counter(lane, "tokens")
            bench.check(tokens == env.host.tokens,
                        f"lane {lane} LANE_TOKENS reads {tokens}, {env.host.tokens} tokens were committed")
        bench.check(not env.ring.status_mismatches,
                    f"{len(env.ring.status_mismatches)} completions with a wrong status: "
                    + "; ".join(env.ring.status_mismatches))

    async def run_batches(self, env, cases, limit=None):
        bench = env.bench
        start = len(env.ring.history)
        for commands, _ in cases:
            env.submit(commands)
        await env.wait_commands(limit)
        bench.check(not env.ring.status_mismatches, "completions with a wrong status: "
                    + "; ".join(env.ring.status_mismatches))
        done = env.ring.history[start:]
        planned = [int(status) for _, statuses in cases for status in statuses]
        bench.check([c.status for c in done] == planned,
                    f"model statuses {[c.status for c in done]}, the plan expects {planned}")


@pyuvm.test()
class BatchTooLongTest(UpdateTest):
    """Batches of exactly the largest size pass, one token more is refused with no token in either lane,
    alone, behind a fence that waits on stalled outputs while the commands behind it fill the completion
    buffer, and with the completion ring nearly full."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)

        # a ring larger than the commands from the open fence on, so that CMD_HEAD counts them unambiguously
        env.ring.cmd_log2 = 8
        await env.ring.configure()
        env.ring.strict_status = False
        table = await install_ports(env)
        largest = env.cfg.max_batch
        too_long = [ABORTED] * largest + [CmdStatus.BATCH_TOO_LONG]
        await bench.wait(4 * env.latency)

        # the largest batch counts tokens, so a closing NOP fits and a closing FENCE does not
        cases = [
            (chain(table.rewrites(largest, rng)), [OK] * largest),
            (chain(table.rewrites(largest, rng) + [nop()]), [OK] * (largest + 1)),
            (chain(table.rewrites(1, rng) + [nop()]), [OK] * 2),
            (chain(table.rewrites(1, rng) + [fence()]), [OK] * 2),
            (chain(table.rewrites(largest + 1, rng, draft=True)), too_long),
            (chain(table.rewrites(largest, rng, draft=True) + [fence()]), too_long),
            ([nop()], [OK]),
            (chain(table.rewrites(largest - 1, rng) + [fence()]), [OK] * largest),
        ]
        tokens = env.host.tokens
        for case in cases:
            await self.run_batches(env, [case])
        bench.check(env.host.tokens == tokens + 3 * largest + 3,
                    f"the model took {env.host.tokens - tokens} tokens, the plan has {3 * largest + 3}")
        await bench.wait(4 * env.latency)

        # the same refusal parsed while a fence waits on both outputs, with NOPs behind it so that the
        # commands from the fence on ask for more entries than the completion buffer holds
        length = 600
        stall_start = bench.cycle + 2
        stall_outputs(env, LANES, stall_start, length)
        await bench.wait(env.latency + 8)
        first = len(env.ring.history)
        held = env.cfg.cpl_entries
        filler = held + 8 - len(too_long) - 2
        cases = [
            ([fence()], [OK]),
            (chain(table.rewrites(largest + 1, rng, draft=True)), too_long),
            (table.rewrites(1, rng), [OK]),
            ([nop() for _ in range(filler)], [OK] * filler),
        ]
        fence_entry = (env.ring.tail + len(env.ring.pending)) % env.ring.cmd_size
        for commands, _ in cases:
            env.submit(commands)
        await bench.wait_until(lambda: bench.cycle >= stall_start + length - 20, length, "stall end")
        head = await env.regs.read(regmap.CMD_HEAD)
        taken = (head - fence_entry) % env.ring.cmd_size
        bench.check(taken == held,
                    f"CMD_HEAD {head} near the end of the stall: {taken} commands from the open fence on were "
                    f"taken, and the completion buffer holds {held}")
        early = [c.cmd_id for c in env.ring.history[first:] if c.written >= 0]
        bench.check(not early, f"completions of commands {early} written while the fence waits on the outputs")
        await env.wait_commands()
        done = env.ring.history[first:]
        planned = [int(status) for _, statuses in cases for status in statuses]
        bench.check([c.status for c in done] == planned,
                    f"model statuses {[c.status for c in done]}, the plan expects {planned}")
        completion = env.ring.history[first].written
        bench.check(completion >= stall_start + length,
                    f"fence completion written in cycle {completion}, the outputs were stalled "
                    f"until cycle {stall_start + length}")

        # the same refusal with the completion ring nearly full, which limits the commands taken as the
        # buffer did
        ring = env.ring
        ring.hold_cpl_head = True
        await bench.wait(16)
        room = 5
        free = (ring.cpl_head_reg - ring.cpl_write_index - 1) % ring.cpl_size
        await env.run_commands([nop() for _ in range(free - room)])
        first = len(ring.history)
        entry = (ring.tail + len(ring.pending)) % ring.cmd_size
        cases = [
            (chain(table.rewrites(largest + 1, rng, draft=True)), too_long),
            (table.rewrites(1, rng), [OK]),
        ]
        for commands, _ in cases:
            env.submit(commands)
        await bench.wait(300)
        head = await env.regs.read(regmap.CMD_HEAD)
        taken = (head - entry) % ring.cmd_size
        bench.check(taken == room, f"{taken} commands taken with room for {room} completions in the ring")
        early = [c.cmd_id for c in ring.history[first:] if c.written >= 0]
        bench.check(not early, f"completions of commands {early} written into a full completion ring")
        ring.hold_cpl_head = False
        await env.wait_commands()
        statuses = [c.status for c in ring.history[first:]]
        planned = [int(status) for _, statuses in cases for status in statuses]
        bench.check(statuses == planned, f"model statuses {statuses}, the plan expects {planned}")
        await self.finish(env)


@pyuvm.test()
class LargestBatchesTest(UpdateTest):
    """Back-to-back batches of the largest size under keys in every cycle of both lanes, with lane 0
    stalled at its output for a while so that it runs ahead of lane 1. Lane 1 holds tready low for
    exactly one batch at a time."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.ring.configure()
        env.ring.strict_status = False
        table = await install_ports(env)
        largest = env.cfg.max_batch
        await bench.wait_until(lambda: env.scoreboards[1].last_stamp == env.host.tokens, 2000,
                               "lane 1 keys behind the table writes")
        for board in env.scoreboards:
            board.check_answers()
            board.kept = []

        start = env.host.tokens
        window_start = bench.cycle
        boundaries = {start}
        cases = []
        for round in range(10):
            if round == 6:
                commands = chain(table.rewrites(largest - 1, rng) + [fence()])
            else:
                commands = chain(table.rewrites(largest, rng))
            cases.append((commands, [OK] * largest))
            env.submit(commands)
            boundaries.add(env.host.tokens)
        planned = [int(status) for _, statuses in cases for status in statuses]

        stall_start = bench.cycle + 100
        stall_outputs(env, (0,), stall_start, 400)
        lead = 0
        while not env.ring.idle:
            ahead = await env.read_counter(0, "tokens")
            behind = await env.read_counter(1, "tokens")
            lead = max(lead, ahead - behind)
            bench.check(bench.cycle - stall_start < 6000, "the batches did not complete within 6,000 cycles")
        statuses = [c.status for c in env.ring.history[-len(planned):]]
        bench.check(statuses == planned, f"model statuses {statuses}, the plan expects {planned}")
        for board in env.scoreboards:
            await bench.wait_until(lambda: board.last_stamp == env.host.tokens, 2000,
                                   f"lane {board.lane} keys behind the last batch")

        inside = {}
        for lane in LANES:
            board = env.scoreboards[lane]
            board.check_answers()
            stamps = {res.stamp for _, res in board.kept if res.stamp >= start}
            board.kept = None
            inside[lane] = sorted(stamps - boundaries)
            seen = len(stamps & boundaries)
            self.logger.info("lane %d: keys at %d of %d batch boundaries", lane, seen, len(boundaries))
            bench.check(not inside[lane], f"lane {lane} answered keys at stamps {inside[lane]} inside a batch")
            bench.check(seen >= len(boundaries) // 2,
                        f"lane {lane} answered keys at only {seen} of {len(boundaries)} batch boundaries")
        self.logger.info("measured: lane 0 ran up to %d tokens ahead of lane 1", lead)
        bench.check(lead >= largest, f"lane 0 ran at most {lead} tokens ahead of lane 1 while stalled")

        # lane 1 takes a key in every cycle except the slots of each batch
        accepted = [cycle for cycle in env.sources[1].accept_cycles if cycle >= window_start]
        gaps = [later - earlier - 1 for earlier, later in zip(accepted, accepted[1:]) if later - earlier > 1]
        bench.check(gaps == [largest] * len(cases),
                    f"lane 1 held tready low for runs of {gaps} cycles, expected {len(cases)} runs of {largest}")
        await self.finish(env)


def bad_row(cfg):
    return slot_write(0, cfg.leaf_rows, 0, port_rule(1, 1))


def bad_prefix():
    return slot_write(0, 0, 0, Rule(1, Key(), Lengths(src_port=17)))


def chained_nop():
    command = nop()
    command.chain = 1
    return command


def chained_fence():
    command = fence()
    command.chain = 1
    return command


@pyuvm.test()
class BatchAbortTest(UpdateTest):
    """Batches failing at their last command, in their middle, on a chained NOP or FENCE and on a failed
    fetch are dropped whole in both lanes, with committed tokens ahead of them and good batches behind.
    A failed fetch also aborts the batch after it when it was the last entry of its own."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        cfg = env.cfg
        await env.ring.configure()
        env.ring.strict_status = False
        table = await install_ports(env)
        await bench.wait(4 * env.latency)
        errors_before = await env.regs.read(regmap.CMD_ERRORS)

        def drafts(count):
            return table.rewrites(count, rng, draft=True)

        failing = [
            (drafts(5) + [bad_row(cfg)], [ABORTED] * 5 + [CmdStatus.BAD_ROW]),
            (drafts(3) + [bad_prefix(), node_write(cfg.trees, 0, 0, LEAF_ROOT)] + drafts(2),
             [ABORTED] * 3 + [CmdStatus.BAD_PREFIX] + [ABORTED] * 3),
            (drafts(2) + [chained_nop()] + drafts(2), [ABORTED] * 2 + [CmdStatus.BAD_BATCH] + [ABORTED] * 2),
            (drafts(2) + [map_write(1 << cfg.trees)] + drafts(1),
             [ABORTED] * 2 + [CmdStatus.BAD_TREE, ABORTED]),
            (drafts(3) + [chained_fence()] + drafts(1), [ABORTED] * 3 + [CmdStatus.BAD_BATCH, ABORTED]),
            (drafts(cfg.max_batch) + [bad_row(cfg)], [ABORTED] * cfg.max_batch + [CmdStatus.BAD_ROW]),
        ]
        rejected = 0
        for index, (commands, statuses) in enumerate(failing):
            longest = index == len(failing) - 1
            if index == 2:
                stall_outputs(env, (0,), bench.cycle + 2, 200)

            # lane 1 lags a full token FIFO behind lane 0 while the longest batch is pushed and rolled back
            if longest:
                stall_outputs(env, (0,), bench.cycle + 2, 600)
            ahead = [(table.rewrites(1, rng), [OK]) for _ in range(env.cfg.token_fifo_depth if longest else 3)]
            behind = (chain(table.rewrites(4, rng)), [OK] * 4)
            await self.run_batches(env, ahead + [(chain(commands), statuses), behind])
            rejected += len(statuses)
            await bench.wait(rng.randrange(3 * env.latency))

        # a failed fetch is taken as if its chain flag were set, so the failed batch runs on to the next
        # command with the flag clear, even where the lost entry had ended its batch
        lost_inside = drafts(6)
        for command in lost_inside[:5]:
            command.chain = 1
        lost_last = drafts(3) + table.rewrites(1, rng)
        lost_last[0].chain = 1
        plan = [(command, (0,) if index == 3 else ()) for index, command in enumerate(lost_inside)]
        plan += [(command, (1,) if index == 1 else ()) for index, command in enumerate(lost_last)]
        start = len(env.ring.history)
        for command, beats in plan:
            env.ring.submit(command.to_bytes(), error_beats=beats)
        await env.wait_commands()
        statuses = [c.status for c in env.ring.history[start:]]
        lost = CmdStatus.BUS_ERROR
        planned = [int(status) for status in [ABORTED] * 3 + [lost] + [ABORTED] * 3 + [lost, ABORTED, OK]]
        bench.check(statuses == planned, f"model statuses {statuses}, the plan expects {planned}")
        rejected += len(planned) - 1

        await self.finish(env)
        errors = await env.regs.read(regmap.CMD_ERRORS) - errors_before
        bench.check(errors == rejected, f"CMD_ERRORS rose by {errors}, {rejected} commands were refused")


@pyuvm.test()
class LeafSplitTest(UpdateTest):
    """Leaf splits written as one batch while keys of the split leaf enter both lanes in every cycle."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.ring.configure()
        rules = generate("fw", 5, 300, max_flows=env.cfg.flows).rules
        rng.shuffle(rules)
        builder = Builder(env.cfg, binth=4)
        result = builder.build(rules[: len(rules) // 2])
        await env.load(result.commands)
        installed = [entry[0] for entry in result.placed]
        candidates = rules[len(rules) // 2:]
        keys = InRuleKeys(installed)
        saturate(env, keys)

        for round in range(3):
            builder, new_rule, commands, moved = next_split(env, builder, candidates, installed,
                                                            env.cfg.max_batch)
            await env.wait_commands()
            keys.rules = moved + [new_rule]
            await bench.wait(2 * env.latency)
            for board in env.scoreboards:
                board.check_answers()
                board.kept = []
            start = env.host.tokens
            if round == 2:
                stall_outputs(env, (1,), bench.cycle + 4, 100)
            env.submit(chain(commands))
            end = env.host.tokens
            await env.wait_commands()
            for board in env.scoreboards:
                await bench.wait_until(lambda: board.last_stamp >= end, 2000, f"a lane {board.lane} key behind the split")
            await bench.wait(2 * env.latency)

            for board in env.scoreboards:
                board.check_answers()
                seen = set()
                for record, res in board.kept:
                    rule = keys.rule_of[record.key]
                    want = (HIT, 0, rule.flow)
                    if rule == new_rule and res.stamp < end:
                        flows = {other.flow for other in installed
                                 if other != new_rule and other.matches(record.key)}
                        want = (HIT, 0, flows.pop()) if flows else (0, 0, 0)
                    bench.check(res.verdict() == want,
                                f"lane {board.lane} key tag {record.tag:#06x} in "
                                f"{'the new' if rule == new_rule else 'a moved'} rule at stamp {res.stamp} gave "
                                f"{verdict_name(res.verdict())}, expected {verdict_name(want)}")
                    seen.add(res.stamp)
                board.kept = None
                inside = sorted(stamp for stamp in seen if start < stamp < end)
                bench.check(not inside, f"lane {board.lane} answered keys at stamps {inside} inside the split")
                bench.check(start in seen and end in seen,
                            f"lane {board.lane} answered no key right before or right after the split "
                            f"(stamps {start} and {end}, seen {sorted(seen)})")
            self.logger.info("split of %d tokens moving %d rules as one batch", len(commands), len(moved))
            keys.rules = installed

        await self.finish(env)


@pyuvm.test()
class FenceStallTest(UpdateTest):
    """A delete and a fence issued while both outputs, then one of them, hold hits on the deleted flow,
    and last a second fence closing a batch behind the first."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.ring.configure()
        table = await install_ports(env, per_tree=4)
        handshakes = log_handshakes(env)
        length = 300

        for stalled, second in ((LANES, False), ((0,), False), ((1,), False), ((0,), True)):
            where = rng.choice(sorted(table.held))
            port, flow = table.held[where]
            saturate(env, PortKeys(table, ports=[port] + table.ports[:2]))
            await bench.wait(3 * env.latency)
            for board in env.scoreboards:
                board.check_answers()
                board.kept = []
            stall_start = bench.cycle + 2
            stall_end = stall_start + length
            stall_outputs(env, stalled, stall_start, length)
            await bench.wait(env.latency + 8)

            first = len(env.ring.history)
            env.submit([table.clear(where), fence()])
            if second:
                env.submit(chain(table.rewrites(3, rng) + [fence()]) + table.rewrites(1, rng))
            env.submit([nop()])
            await env.wait_commands()
            fences = [command for command in env.ring.history[first:] if command.fence]
            position = fences[0].position
            completion = fences[0].written
            self.logger.info("lanes %s stalled in cycles %d to %d, fence completion written in cycle %d",
                             stalled, stall_start, stall_end, completion)
            bench.check(completion >= stall_end,
                        f"fence completion written in cycle {completion}, lanes {stalled} stalled until {stall_end}")

            # the stalled lanes held hits on the deleted flow from ahead of the fence
            for lane in stalled:
                held = [res for res, cycle in handshakes[lane] if res.stamp <= position and cycle >= stall_end
                        and res.status == HIT and res.flow == flow]
                bench.check(held, f"lane {lane} held no hit on flow {flow} from ahead of the fence "
                                  f"when its stall ended")

            # a key accepted once the completion is written must see the fence, before the host polls it
            for board in env.scoreboards:
                early = [(record.accepted, res.stamp) for record, res in board.kept
                         if record.accepted > completion and res.stamp <= position]
                bench.check(not early, f"lane {board.lane} keys (accepted cycle, stamp) {early[:4]} were accepted "
                                       f"after the completion of the fence at token {position} was written "
                                       f"in cycle {completion}")

            # the batch that the second fence closes commits only once the first has completed
            if second:
                bench.check(len(fences) == 2 and fences[1].written > completion,
                            "the second fence completed before the first")
                release = max(cycle for res, cycle in handshakes[0] if res.stamp <= position)
                held_from = fences[1].position - 3
                early = [(record.accepted, res.stamp) for record, res in env.scoreboards[1].kept
                         if record.accepted <= release - 2 and res.stamp > held_from]
                bench.check(not early, f"lane 1 keys (accepted cycle, stamp) {early[:4]} passed tokens of the batch "
                                       f"closed by the second fence before the first fence was released in "
                                       f"lane 0 in cycle {release}")

            # the host reuses the flow index only now
            await env.load([table.put(where, port + 0x1000, flow)])

        for board in env.scoreboards:
            board.kept = None
        await self.finish(env)


@pyuvm.test()
class FenceAlignmentTest(UpdateTest):
    """A fence with a lone key in each lane placed at every offset around it, so that the fence leaves a
    lane in each cycle around its key's result handshake, and no key behind it to wait for."""

    budget = 20_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.ring.configure()
        table = await install_ports(env, per_tree=2)
        await env.drain()
        make_key = PortKeys(table)
        handshakes = log_handshakes(env)
        for lane in LANES:
            env.monitors[lane].pattern = ReadyPattern(env.seed + lane, probability=0.7)

        # cycles from the handshake of a result ahead of the fence to the fence's completion write
        gaps = ([], [])
        for offset in range(16, 80):
            env.submit([fence()])
            await bench.wait(offset)
            env.sources[0].push(make_key(rng)[0])
            await bench.wait(rng.randrange(3))
            env.sources[1].push(make_key(rng)[0])
            await env.wait_commands(limit=400)
            await env.drain()
            done = env.ring.history[-1]
            for lane in LANES:
                res, cycle = handshakes[lane][-1]
                if res.stamp <= done.position:
                    gaps[lane].append(done.written - cycle)
        for lane in LANES:
            self.logger.info("lane %d: %d keys ahead of their fence, completion written %s cycles after "
                             "their results", lane, len(gaps[lane]), sorted(set(gaps[lane]))[:8])
            bench.check(len(gaps[lane]) >= 8 and min(gaps[lane]) <= 8,
                        f"lane {lane} keys never met their fence's exit: gaps {sorted(gaps[lane])}")
        await self.finish(env)


@pyuvm.test()
class MoveDoubleHitTest(UpdateTest):
    """A megaflow moved between live trees by an insert and a delete in both lanes, a second flow index
    on its keys, a copy in the spare made live and dead again by tree-map writes, and the move back as
    one batch."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()
        table = await install_ports(env, per_tree=4)
        home = table.trees[0]
        port, flow = table.held[(home, 0)]
        spare = env.cfg.spare
        live = env.cfg.reset_live_mask
        other = env.cfg.flows - 1
        away = (table.trees[1], table.free(table.trees[1]))
        third = (table.trees[2], table.free(table.trees[2]))
        hit = (HIT, 0, flow)
        conflict = (2, 2, 0)
        saturate(env, PortKeys(table, miss_ratio=0.0, ports=[port]))

        steps = [
            ([slot_write(away[0], 0, away[1], port_rule(port, flow))], hit, None),
            ([slot_write(home, 0, 0)], hit, None),
            ([slot_write(home, 0, 0, port_rule(port, other))], conflict, (0,)),
            ([slot_write(home, 0, 0)], hit, None),
            ([node_write(spare, 0, 0, LEAF_ROOT), slot_write(spare, 0, 0, port_rule(port, other))], hit, (1,)),
            ([map_write(live | 1 << spare)], conflict, None),
            ([map_write(live)], hit, None),
            ([slot_write(third[0], 0, third[1], port_rule(port, other))], conflict, None),
            ([slot_write(third[0], 0, third[1])], hit, None),
            (chain([slot_write(home, 0, 0, port_rule(port, flow)), slot_write(away[0], 0, away[1])]), hit, None),
        ]
        await bench.wait(4 * env.latency)
        for board in env.scoreboards:
            board.check_answers()
            board.kept = []
        ends = [env.host.tokens]
        answers = {ends[0]: hit}
        batch = set()
        for commands, after, stalled in steps:
            if stalled:
                stall_outputs(env, stalled, bench.cycle + 2, 100)
            before = env.host.tokens
            await env.load(commands)
            for inner in range(before + 1, env.host.tokens):
                answers[inner] = answers[before]
                if commands[0].chain:
                    batch.add(inner)
            ends.append(env.host.tokens)
            answers[env.host.tokens] = after
            await bench.wait(200)
            if commands[0].opcode == Opcode.MAP_WR:
                for lane, register in zip(LANES, (regmap.LIVE_MASK0, regmap.LIVE_MASK1)):
                    mask = await env.regs.read(register)
                    bench.check(mask == commands[0].live_mask(),
                                f"LIVE_MASK{lane} reads {mask:#05x}, the tree-map write set {commands[0].live_mask():#05x}")
        await bench.wait(2 * env.latency)

        for board in env.scoreboards:
            board.check_answers()
            seen = set()
            for record, res in board.kept:
                want = answers.get(res.stamp)
                bench.check(want is not None and res.verdict() == want,
                            f"lane {board.lane} key tag {record.tag:#06x} at stamp {res.stamp} gave "
                            f"{verdict_name(res.verdict())}, expected "
                            f"{verdict_name(want) if want else 'no stamp beyond the steps'}")
                seen.add(res.stamp)
            board.kept = None
            inside = sorted(seen & batch)
            bench.check(not inside, f"lane {board.lane} answered keys at stamps {inside} inside the move batch")
            unseen = [stamp for stamp in ends if stamp not in seen]
            bench.check(not unseen, f"lane {board.lane} answered no key at stamps {unseen}")
        await self.finish(env)


@pyuvm.test()
class RebuildSwapTest(UpdateTest):
    """A live tree rebuilt into the spare under traffic and swapped in by one tree-map write, then a second
    tree rebuilt into the tree that the first swap freed, its last writes and the swap as one batch."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()
        rules = generate("acl", 7, 80, max_flows=env.cfg.flows).rules
        builder = Builder(env.cfg)
        result = builder.build(rules)
        await env.load(result.commands)
        placed = [entry[0] for entry in result.placed]
        keys = RuleKeys(placed, hit_ratio=0.3, focus_ratio=0.6)
        saturate(env, keys)

        # the second rebuild goes into the tree that the first swap freed
        for round in range(2):
            spare = builder.spare
            tree = max(builder.live_trees(), key=lambda live: len(builder.images[live].rule_ids()))
            moved = [builder.rules[rule_id] for rule_id in builder.images[tree].rule_ids()]
            keys.focus = moved
            await bench.wait(2 * env.latency)
            for board in env.scoreboards:
                board.check_answers()
                board.kept = []
            update = builder.rebuild(tree)
            bench.check(update.ok, f"tree {tree} does not fit the spare: {update.how}")
            bench.check(update.commands[-1].opcode == Opcode.MAP_WR, "the rebuild does not end with a tree-map write")
            batch = set()
            if round == 1:
                chain(update.commands[-env.cfg.max_batch:])
                end = env.host.tokens + len(update.commands)
                batch = set(range(end - env.cfg.max_batch + 1, end))
            env.submit(update.commands)
            swap = env.host.tokens
            await env.wait_commands(limit=20 * len(update.commands) + 2000)
            for board in env.scoreboards:
                await bench.wait_until(lambda: board.last_stamp >= swap, 2000, f"a lane {board.lane} key behind the swap")
            await bench.wait(2 * env.latency)

            for lane, register in zip(LANES, (regmap.LIVE_MASK0, regmap.LIVE_MASK1)):
                mask = await env.regs.read(register)
                bench.check(mask == builder.live_mask,
                            f"LIVE_MASK{lane} reads {mask:#05x} after the swap, expected {builder.live_mask:#05x}")
                board = env.scoreboards[lane]
                board.check_answers()
                before = after = 0
                inside = sorted({res.stamp for _, res in board.kept} & batch)
                bench.check(not inside, f"lane {lane} answered keys at stamps {inside} inside the swap batch")
                for record, res in board.kept:
                    rule = next((rule for rule in moved if rule.matches(record.key)), None)
                    if rule is None:
                        continue
                    bench.check(res.verdict() == (HIT, 0, rule.flow),
                                f"lane {lane} key tag {record.tag:#06x} of a rule of tree {tree} at stamp "
                                f"{res.stamp} gave {verdict_name(res.verdict())}, expected hit {rule.flow:#x}")
                    before += res.stamp < swap
                    after += res.stamp >= swap
                board.kept = None
                bench.check(before and after, f"lane {lane}: {before} keys of tree {tree} before the swap and "
                                              f"{after} after it")
            self.logger.info("tree %d rebuilt into tree %d in %d commands, live mask %#05x",
                             tree, spare, len(update.commands), builder.live_mask)
        await self.finish(env)


@pyuvm.test()
class RandomUpdatesTest(UpdateTest):
    """Single writes, batches that pass or fail, fences and spare swaps in random order, under keys and
    output stalls that differ between the lanes."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        cfg = env.cfg
        await env.ring.configure()
        env.ring.strict_status = False
        table = await install_ports(env)

        # the spare holds other flows for some ports and rules of its own, so that a swap changes answers
        spare = cfg.spare
        live = cfg.reset_live_mask
        own_ports = [0x2000 + index for index in range(4)]
        spare_rules = [port_rule(port, table.fresh_flow()) for port in rng.sample(table.ports, 4) + own_ports]
        await env.load([node_write(spare, 0, 0, LEAF_ROOT)]
                       + [slot_write(spare, 0, slot, rule) for slot, rule in enumerate(spare_rules)])
        saturate(env, PortKeys(table, ports=table.ports + own_ports))
        malformed = [
            (lambda: bad_row(cfg), CmdStatus.BAD_ROW),
            (bad_prefix, CmdStatus.BAD_PREFIX),
            (lambda: map_write(1 << cfg.trees), CmdStatus.BAD_TREE),
            (chained_nop, CmdStatus.BAD_BATCH),
            (chained_fence, CmdStatus.BAD_BATCH),
        ]
        for board in env.scoreboards:
            board.check_answers()
            board.kept = []

        first = len(env.ring.history)
        planned = []
        inside = set()
        spare_live = False
        tally = {"single": 0, "batch": 0, "failing": 0, "fence": 0, "swap": 0}
        for _ in range(120):
            choice = rng.random()
            if choice < 0.25:
                kind = "single"
                commands = table.rewrites(rng.randint(1, 3), rng)
                statuses = [OK] * len(commands)
            elif choice < 0.55:
                kind = "batch"
                size = rng.randint(2, cfg.max_batch)
                closing = rng.choice(([], [nop()], [fence()]))
                writes = size - 1 if closing and closing[0].opcode == Opcode.FENCE else size
                commands = chain(table.rewrites(writes, rng) + closing)
                statuses = [OK] * len(commands)
            elif choice < 0.75:
                kind = "failing"
                size = rng.randint(1, cfg.max_batch)
                make, status = rng.choice(malformed)
                at = rng.randrange(size)
                drafts = table.rewrites(size, rng, draft=True)
                commands = chain(drafts[:at] + [make()] + drafts[at:])
                statuses = [ABORTED] * at + [status] + [ABORTED] * (size - at)
            elif choice < 0.85:
                kind = "fence"
                commands = [fence()]
                statuses = [OK]
            else:
                kind = "swap"
                spare_live = not spare_live
                commands = [map_write(live | (1 << spare if spare_live else 0))]
                statuses = [OK]
            tally[kind] += 1
            before = env.host.tokens
            env.submit(commands)
            if kind == "batch":
                inside.update(range(before + 1, env.host.tokens))
            planned += [int(status) for status in statuses]

            if rng.random() < 0.15:
                stall_outputs(env, rng.choice(((0,), (1,), LANES)), bench.cycle + rng.randrange(20),
                              rng.randint(1, 150))
            if rng.random() < 0.2:
                source = env.sources[rng.choice(LANES)]
                source.saturate = rng.random() < 0.5
                source.rate = rng.choice((0.3, 0.7, 1.0))
            await bench.wait(rng.randrange(60))
            while env.ring.outstanding > 48:
                await bench.wait(8)

        await env.wait_commands()
        statuses = [c.status for c in env.ring.history[first:]]
        bench.check(statuses == planned, f"model statuses {statuses}, the plan expects {planned}")
        saturate(env, PortKeys(table, ports=table.ports + own_ports))
        await bench.wait(4 * env.latency)
        for board in env.scoreboards:
            board.check_answers()
            stamps = sorted({res.stamp for _, res in board.kept} & inside)
            board.kept = None
            bench.check(not stamps, f"lane {board.lane} answered keys at stamps {stamps[:8]} inside a batch")
        self.logger.info("steps %s, %d tokens", tally, env.host.tokens)
        bench.check(min(tally.values()) >= 3, f"steps {tally}: a kind of step came up fewer than three times")
        await self.finish(env)


PAIR_FLOWS = [5, 6, 7, 8, 9, 10, 11, 12]
SPARE_FLOW = 99


def slot_codeword(rule, positions):
    return RULE_CODE.inject(RULE_CODE.encode(SlotData.of_rule(rule).pack()), positions)


# keys of one lane by accepted cycle and stamp, once their results are in
def accepted_stamps(board):
    return list(zip(board.accepted_log, board.stamp_log))


def last_handshake_ahead(env, lane, position):
    return max((cycle for cycle, stamp in env.handshakes[lane] if stamp <= position), default=None)


@pyuvm.test()
class FencePairTest(ExtTest):
    """A FENCE followed by a second FENCE, then a FENCE followed by a FLUSH, each pair back to back in the
    ring with writes between and after, issued while both outputs hold results ahead of the first. Lane 1
    is stalled for a shorter time, so that it admits keys while the first is still open."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.setup()
        tree = PortTree(0, base_row=4)
        await env.install(tree, PAIR_FLOWS)
        stalls = (450, 200)
        fresh = iter(range(100, 200))

        for kind in ("FENCE", "FLUSH"):
            env.keys([tree.rule(flow) for flow in sorted(tree.rules)], rate=1.0)
            await bench.wait(3 * env.latency)
            stall_start = bench.cycle + 2
            for lane, length in zip(LANES, stalls):
                stall_outputs(env, (lane,), stall_start, length)
            await bench.wait(env.latency + 8)

            # flow rewrites ahead, between and after, so that every stamp has its own answers
            flows = sorted(tree.rules)
            victim, others = flows[0], flows[1:]
            ahead = [tree.rewrite(others[0], next(fresh))]
            between = [tree.rewrite(others[1], next(fresh)), tree.rewrite(others[2], next(fresh))]
            if kind == "FLUSH":
                between.append(tree.delete(victim))
                second = flush(victim)
            else:
                second = fence()
            after = [tree.rewrite(others[3], next(fresh)), tree.rewrite(others[4], next(fresh))]
            start = len(env.ring.history)
            env.submit(ahead + [fence()] + between + [second] + after)
            await env.wait_commands(limit=4000)
            done = env.ring.history[start:]
            first = done[len(ahead)]
            closing = done[len(ahead) + 1 + len(between)]
            env.stop_keys()
            await env.drain()
            env.check_answers()

            written = [command.written for command in done]
            bench.check(all(earlier < later for earlier, later in zip(written, written[1:])),
                        f"FENCE, {kind}: completions written in cycles {written}, not in ring order")
            bench.check(first.written >= stall_start + stalls[0],
                        f"FENCE, {kind}: first completion written in cycle {first.written}, lane 0 was stalled "
                        f"until cycle {stall_start + stalls[0]}")

            # each completes only once every result ahead of it has been accepted
            for barrier, name in ((first, "FENCE"), (closing, kind)):
                for lane in LANES:
                    last = last_handshake_ahead(env, lane, barrier.position)
                    bench.check(last is not None and last < barrier.written,
                                f"FENCE, {kind}: {name} at token {barrier.position} completion written in cycle "
                                f"{barrier.written}, lane {lane} accepted a result ahead of it in cycle {last}")
            for lane, length in zip(LANES, stalls):
                held = [cycle for cycle, stamp in env.handshakes[lane]
                        if stamp <= first.position and cycle >= stall_start + length]
                bench.check(held, f"FENCE, {kind}: lane {lane} held no result from ahead of the first FENCE when "
                                  f"its stall ended")

            # keys admitted while the first was open
            meanwhile = {}
            for lane, board in zip(LANES, env.scoreboards):
                admitted = [(accepted, stamp) for accepted, stamp in accepted_stamps(board)
                            if accepted + 2 <= first.issued]
                meanwhile[lane] = sorted({stamp for _, stamp in admitted if stamp > first.position})
            self.logger.info("FENCE, %s at tokens %d and %d, completions written in cycles %d and %d; stamps of "
                             "keys admitted while the first was open, by lane: %s", kind, first.position,
                             closing.position, first.written, closing.written, meanwhile)
            bench.check(meanwhile[1] and meanwhile[1][-1] == closing.position,
                        f"FENCE, {kind}: lane 1 admitted keys at stamps {meanwhile[1]} while the first FENCE was "
                        f"open, expected keys behind every write between, at stamp {closing.position}")
            env.check_stats(drained=False)

        await env.final_drain()
        await env.check_final_stamp()


async def wait_corrected(env, key, limit):
    start = env.bench.cycle
    while not all(key in board.corrected for board in env.scoreboards):
        if env.bench.cycle - start > limit:
            lanes = [board.lane for board in env.scoreboards if key not in board.corrected]
            env.bench.fail(f"{key[0]} not read corrected in lanes {lanes} within {limit} cycles")
        await env.bench.wait(50)
        env.check_answers()
    return env.bench.cycle - start


@pyuvm.test()
class LeafEccTest(ExtTest):
    """A double-bit error in the spare tree's leaf row at the index that keys take in tree 0, then a
    single-bit error in that row of tree 0, with a key on the row in every cycle of both lanes and the
    scrub walk stopped."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        await env.setup(inject=True)
        tree = PortTree(0, base_row=4)
        await env.install(tree, PAIR_FLOWS)
        rule, row, slot = tree.rules[6]
        spare = cfg.spare
        live_place = (0, LEVEL_LEAF, slot, row)
        spare_place = (spare, LEVEL_LEAF, slot, row)

        # the spare's nodes lead the same keys to the same leaf row, which holds the double error
        await env.load(PortTree(spare, base_row=4).node_commands()
                       + [slot_write(spare, row, slot, Rule(SPARE_FLOW, rule.value, rule.lengths), inject=[30, 300])])
        before = [dict(board.answers) for board in env.scoreboards]
        env.keys([rule], rate=1.0)
        await bench.wait(600)
        env.check_answers()
        for board, old in zip(env.scoreboards, before):
            hits = board.answers.get(1, 0) - old.get(1, 0)
            errors = board.answers.get(2, 0) - old.get(2, 0)
            bench.check(hits >= 400 and not errors,
                        f"lane {board.lane}: {hits} hits and {errors} errors with the double error in the spare")
        counts = await env.ecc_counts()
        status = await env.regs.read(ELOG_STATUS)
        bench.check(counts == (0, 0) and status == 0,
                    f"ECC counts {counts} and ELOG_STATUS {status:#x} with only the spare's double error planted")

        # the single error in tree 0 gives error results until the lookup's hint has it scrubbed
        position = 77
        codeword = slot_codeword(rule, [position])
        await env.load([tree.rewrite(6, inject=[position])])
        took = await wait_corrected(env, (live_place, codeword), 4000)
        for board in env.scoreboards:
            board.kept = []
        await bench.wait(400)
        env.stop_keys()
        await env.drain()
        env.check_answers()

        share = 8
        maint = 8
        bound = 4 * maint * (share + 1) + 2 * cfg.max_batch + 2 * env.latency + 8
        key = (live_place, codeword)
        for board in env.scoreboards:
            bench.check(key in board.first_error, f"lane {board.lane}: no error result from the single error")
            recovery = board.last_error[key] - board.first_error[key] - env.latency
            bench.check(recovery <= bound,
                        f"lane {board.lane}: a key admitted {recovery} cycles after the first error result still "
                        f"met the single error, bound {bound}")
            wrong = [(record.tag, res.verdict()) for record, res in board.kept if res.verdict() != (HIT, 0, 6)]
            bench.check(board.kept and not wrong,
                        f"lane {board.lane}: {len(wrong)} of {len(board.kept)} keys after the correction did not "
                        f"hit flow 6, first {wrong[:2]}")
            self.logger.info("measured: lane %d keys met the single error from cycle %d to %d", board.lane,
                             board.first_error[key], board.last_error[key])
            board.kept = None
        self.logger.info("measured: single error read corrected in both lanes %d cycles after its write", took)

        # one correction per lane, and the spare's row logged by the same scrubs as uncorrectable
        corrected, uncorrected = await env.ecc_counts()
        irq = await env.regs.read(regmap.IRQ_STATUS)
        entries, dropped = await env.read_log()
        self.logger.info("measured: ECC_CORRECTED %d, ECC_UNCORRECTED %d, log %s", corrected, uncorrected,
                         ", ".join(f"{entry.location} x{entry.count + 1}" for entry in entries))
        single = [Location(SOURCE_SCRUB, 0, lane, *live_place) for lane in LANES]
        double = [Location(SOURCE_SCRUB, 1, lane, *spare_place) for lane in LANES]
        problems = env.elog.check_entries(entries, dropped, expect_scrub=single + double)
        problems += [f"entry for {entry.location}" for entry in entries
                     if entry.location.source != SOURCE_LOOKUP and entry.location not in single + double]
        problems += [f"{entry.location} logged {entry.count + 1} times" for entry in entries
                     if entry.location in single and entry.count]
        bench.check(not problems, "error log: " + "; ".join(problems))
        bench.check(corrected == 2, f"ECC_CORRECTED reads {corrected}, expected one correction in each lane")
        events = sum(entry.count + 1 for entry in entries if entry.location.uncorrectable)
        bench.check(uncorrected == events, f"ECC_UNCORRECTED reads {uncorrected}, the log holds {events} events")
        bench.check(irq & regmap.IRQ_ECC, f"IRQ_STATUS {irq:#x} lacks the ECC event bit")
        env.elog.reset()
        await env.check_final_stamp()


@pyuvm.test(expect_fail=True)
class FlushRateTest(ExtTest):
    """A ring of delete and flush pairs, each flush naming the flow just deleted, with keys of every flow in
    every cycle of both lanes, both outputs ready and the sweep stopped."""

    budget = 20_000

    async def scenario(self, env):
        bench = env.bench
        env.ring.cmd_log2 = 8
        await env.setup()
        trees = [PortTree(0, base_row=4), PortTree(1, base_row=4)]
        groups = [range(16, 32), range(40, 56)]
        for tree, flows in zip(trees, groups):
            await env.install(tree, list(flows))
        env.keys([tree.rule(flow) for tree in trees for flow in tree.rules], rate=1.0)
        await bench.wait(3 * env.latency)

        commands = []
        for tree, flows in zip(trees, groups):
            for flow in flows:
                commands += [tree.delete(flow), flush(flow)]
        start = len(env.ring.history)
        env.submit(commands)
        await env.wait_commands(limit=200 * len(commands))
        env.stop_keys()
        await env.drain()
        env.check_answers()
        done = env.ring.history[start:]
        deletes = [command.position for command in done[0::2]]
        flushes = done[1::2]

        # a write is applied in a lane before the first key behind it enters, two cycles after its handshake
        warm = 4
        completions = [command.written for command in flushes[warm:]]
        self.logger.info("measured: flush completions %.1f cycles apart",
                         (completions[-1] - completions[0]) / (len(completions) - 1))
        rates = []
        for lane, board in zip(LANES, env.scoreboards):
            applied = [board.first_accept_above(position) for position in deletes[warm:]]
            bench.check(None not in applied, f"lane {lane}: no key behind some of the deletes")
            per_write = (applied[-1] - applied[0]) / (len(applied) - 1)
            gaps = [later - earlier for earlier, later in zip(applied, applied[1:])]
            self.logger.info("measured: lane %d applied %d deletes in %d cycles, %.1f cycles a write (%d to %d), "
                             "stated LAT + 20 = %d", lane, len(applied), applied[-1] - applied[0], per_write,
                             min(gaps), max(gaps), env.latency + 20)
            rates.append(per_write)

        # where a pair's cycles go, from the latest slot each flush can have taken in the later lane
        entered = [max(board.first_accept_above(command.position) for board in env.scoreboards) + 1
                   for command in flushes[warm:]]
        trip = [command.issued - enter for command, enter in zip(flushes[warm:], entered)]
        restart = [enter - command.issued for command, enter in zip(flushes[warm:], entered[1:])]
        self.logger.info("measured: flush from its admission in the later lane to its completion write %.1f "
                         "cycles, from that write to the next flush's admission %.1f",
                         sum(trip) / len(trip), sum(restart) / len(restart))

        # every flow that keys hit has been flushed once its rule was gone
        env.check_stats()
        await env.check_final_stamp()

        # about LAT + 20 is taken as at most 10 % above it
        limit = 1.1 * (env.latency + 20)
        for lane, per_write in zip(LANES, rates):
            bench.check(per_write <= limit,
                        f"lane {lane}: a delete and flush pair took {per_write:.1f} cycles, the specification "
                        f"gives about LAT + 20 = {env.latency + 20}")
