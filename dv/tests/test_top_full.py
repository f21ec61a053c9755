import random

import pyuvm

from dv.builder import Builder
from dv.gen.keys import traffic
from dv.gen.profiles import generate_mixed
from dv.gen.table1 import table1_build, table1_keys
from dv.model import Key, Lengths, Node, NodeKind, OverflowEntry, Rule, node_write, ovf_write, slot_write
from dv.model import regs as regmap
from dv.model.formats import pack_key
from dv.model.validate import READ_LEVEL_COUNTER, READ_LEVEL_LEAF, READ_LEVEL_MAP, READ_LEVEL_OVERFLOW
from dv.tb import EryTest
from dv.tb.readback import ReadBuffers
from dv.tests.test_update import BatchTooLongTest

LATENCY_LIMIT = 48


@pyuvm.test()
class FullSizeLatencyTest(EryTest):
    """Full-size configuration: every key of both lanes sees the same latency, at most 48 cycles."""

    budget = 20_000

    async def scenario(self, env):
        env.bench.check(env.size == 0, f"this test runs at the full size, SIZE is {env.size}")
        latency = await env.regs.read(regmap.LATENCY)
        env.bench.check(latency == env.latency, f"LATENCY reads {latency}, expected {env.latency}")
        expected = regmap.reset_values(env.cfg)
        for addr in (regmap.CONFIG0, regmap.CONFIG1):
            got = await env.regs.read(addr)
            env.bench.check(got == expected[addr],
                            f"register {addr:#05x} reads {got:#x}, expected {expected[addr]:#x}")

        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        keys = table1_keys(seed=env.seed)
        for lane in range(2):
            env.push_keys(keys, lane)

        # flow rewrites while the keys run, so that tokens take slots between them
        rng = random.Random(env.seed)
        rules = [entry[0] for entry in result.placed]
        for _ in range(40):
            index = rng.randrange(len(rules))
            moved = Rule(rng.randrange(1, env.cfg.flows), rules[index].value, rules[index].lengths)
            if moved not in builder.rule_id:
                env.submit(builder.rewrite(rules[index], moved).commands)
                rules[index] = moved
        await env.drain()

        env.bench.check(env.latency <= LATENCY_LIMIT, f"latency {env.latency} above {LATENCY_LIMIT}")
        for board in env.scoreboards:
            seen = board.latencies.values
            self.logger.info("measured: lane %d full-size latency %s over %d keys", board.lane, sorted(seen),
                             board.results)
            env.bench.check(board.results == len(keys),
                            f"lane {board.lane}: {board.results} results for {len(keys)} keys")
            env.bench.check(list(seen) == [env.latency],
                            f"lane {board.lane}: latencies {sorted(seen)}, expected only {env.latency}")


@pyuvm.test()
class FullSizeReadTest(EryTest):
    """Reads at the ends of the full-size tables: the last node level and row, the last leaf row and
    slot, the last flow's counters and the last overflow entry, in both lanes."""

    budget = 20_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        bench.check(env.size == 0, f"this test runs at the full size, SIZE is {env.size}")
        await env.ring.configure()
        buffers = ReadBuffers(env)
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        env.push_keys(table1_keys(seed=env.seed), 0)

        spare = cfg.spare
        last_level, last_row, last_leaf = cfg.levels, cfg.rows(cfg.levels) - 1, cfg.leaf_rows - 1
        last_entry, last_flow = cfg.ovf_entries - 1, cfg.flows - 1
        rule = Rule(last_flow, Key(src_port=0xFEDC), Lengths(src_port=16))
        entry = OverflowEntry(1, last_flow, pack_key(Key(src_port=0xFEDC, ctx=0xFFFF0000)),
                              pack_key(Key(src_port=0xFFFF, ctx=0xFFFFFFFF)))
        places = [(spare, 0, 0, 0), (spare, last_level, last_row, 0), (spare, READ_LEVEL_LEAF, last_leaf, 7),
                  (0, READ_LEVEL_COUNTER, last_flow, 0), (0, READ_LEVEL_COUNTER, 3, 0), (0, READ_LEVEL_MAP, 0, 0),
                  (0, READ_LEVEL_OVERFLOW, last_entry, 0)]
        writes = [node_write(spare, 0, 0, Node(NodeKind.SPLIT_LEAF, 9, 0x8000, last_leaf - 1)),
                  node_write(spare, last_level, last_row, Node(NodeKind.LEAF, 0, 0, last_leaf)),
                  slot_write(spare, last_leaf, 7, rule)] + ovf_write(last_entry, entry)
        for lane in (0, 1):
            for place in places:
                buffers.command(*place, lane)
        env.submit(writes)
        for lane in (0, 1):
            for place in places:
                buffers.command(*place, lane)
        await env.wait_commands()
        await env.drain()
        buffers.check_counters()
        bench.check(not buffers.outstanding() and sum(buffers.checked.values()) == 4 * len(places),
                    f"reads checked: {buffers.summary()}")
        self.logger.info("reads checked by kind: %s", buffers.summary())


@pyuvm.test()
class FullSizeProfileTest(EryTest):
    """Full-size configuration: a small forest of IP, Ethernet-only and tunnel-outer megaflows, keys of
    every profile in both lanes among flow rewrites, every answer as the model gives it and every key at
    the fixed latency."""

    budget = 20_000

    async def scenario(self, env):
        bench = env.bench
        bench.check(env.size == 0, f"this test runs at the full size, SIZE is {env.size}")
        await env.ring.configure()
        rules = [rule for rule_set in generate_mixed(seed=env.seed, target_rules=150, max_flows=env.cfg.flows,
                                                     mixes=("acl", "eth", "tunnel"))
                 for rule in rule_set.rules]
        builder = Builder(env.cfg)
        result = builder.build(rules)
        await env.load(result.commands)
        placed = [entry[0] for entry in result.placed]
        profiles = {rule.profile for rule in placed}
        bench.check(profiles == {0, 1, 2}, f"the forest holds rules of profiles {sorted(profiles)}")

        keys = traffic(placed, 300, seed=env.seed, profiles=(0, 1, 2, 3))
        for board in env.scoreboards:
            board.kept = []
        for lane in range(2):
            env.push_keys(keys, lane)
        rng = random.Random(env.seed)
        for _ in range(20):
            index = rng.randrange(len(placed))
            old = placed[index]
            moved = Rule(rng.randrange(1, env.cfg.flows), old.value, old.lengths, old.profile)
            if moved not in builder.rule_id:
                env.submit(builder.rewrite(old, moved).commands)
                placed[index] = moved
        await env.drain()

        for board in env.scoreboards:
            board.check_answers()
            seen = board.latencies.values
            hits = {}
            for record, res in board.kept:
                if res.status == 1:
                    hits[record.profile] = hits.get(record.profile, 0) + 1
            board.kept = None
            self.logger.info("measured: lane %d full-size latency %s over %d keys, hits by profile %s", board.lane,
                             sorted(seen), board.results, sorted(hits.items()))
            bench.check(board.results == len(keys), f"lane {board.lane}: {board.results} results for {len(keys)} keys")
            bench.check(list(seen) == [env.latency],
                        f"lane {board.lane}: latencies {sorted(seen)}, expected only {env.latency}")
            bench.check(all(hits.get(profile) for profile in (0, 1, 2)),
                        f"lane {board.lane}: hits by profile {sorted(hits.items())}")
        bench.check(env.latency <= LATENCY_LIMIT, f"latency {env.latency} above {LATENCY_LIMIT}")
        await env.check_final_stamp()


# the largest batch is 64 tokens at this size, against 16 in the update suite
pyuvm.test()(BatchTooLongTest)
