import copy
import random

import pyuvm

from dv.builder import Builder
from dv.gen.mixes import generate
from dv.model import CmdStatus, Key, Lengths, Node, NodeKind, Opcode, Result, Rule
from dv.model import fence, map_write, node_write, nop, slot_write
from dv.model import regs as regmap
from dv.tb import EryTest
from dv.tb.stream import ReadyPattern
from dv.tb.traffic import InRuleKeys, RuleKeys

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


# Exact source-port rules on leaf row 0 of every live tree, whose root points at that row. Every write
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
    alone and behind a fence that waits on stalled outputs while the commands behind it fill the
    completion buffer."""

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
        await self.finish(env)


@pyuvm.test()
class LargestBatchesTest(UpdateTest):
    """Back-to-back batches of the largest size under keys in every cycle of both lanes, with lane 0
    stalled at its output for a while so that it runs ahead of lane 1."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.ring.configure()
        env.ring.strict_status = False
        table = await install_ports(env)
        largest = env.cfg.max_batch
        await bench.wait(4 * env.latency)
        for board in env.scoreboards:
            board.check_answers()
            board.kept = []

        start = env.host.tokens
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
        await bench.wait(4 * env.latency)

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
    fetch are dropped whole in both lanes, with committed tokens ahead of them and good batches behind."""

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

        # a failed fetch ends the batch as if its chain flag were clear, so the commands after it commit
        # as a batch of their own
        start = len(env.ring.history)
        held = drafts(4)
        for command in held:
            command.chain = 1
        env.submit(held[:3])
        env.ring.submit(held[3].to_bytes(), error_beats=(0,))
        env.submit(chain(table.rewrites(2, rng)))
        await env.wait_commands()
        statuses = [c.status for c in env.ring.history[start:]]
        planned = [int(status) for status in [ABORTED] * 3 + [CmdStatus.BUS_ERROR, OK, OK]]
        bench.check(statuses == planned, f"model statuses {statuses}, the plan expects {planned}")
        rejected += 4

        await self.finish(env)
        errors = await env.regs.read(regmap.CMD_ERRORS) - errors_before
        bench.check(errors == rejected, f"CMD_ERRORS rose by {errors}, {rejected} commands were refused")


# Inserts from `candidates` until one splits a leaf in at most `limit` commands. Other inserts, and
# longer splits, are submitted one token at a time, and inserts that need a tree swap are rolled back.
def next_split(env, builder, candidates, installed, limit):
    while candidates:
        rule = candidates.pop()
        saved = copy.deepcopy(builder)
        before = dict(builder.location)
        update = builder.insert(rule)
        if not update.ok or any(command.opcode == Opcode.MAP_WR for command in update.commands):
            builder = saved
            continue
        installed.append(rule)
        if update.how == "leaf split" and len(update.commands) <= limit:
            moved = [builder.rules[rule_id] for rule_id, place in builder.location.items()
                     if rule_id in before and place[:2] != before[rule_id][:2]]
            return builder, rule, update.commands, moved
        env.submit(update.commands)
    env.bench.fail(f"no insert split a leaf in {limit} commands or fewer")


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
