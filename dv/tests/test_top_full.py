import random

import pyuvm

from dv.gen.table1 import table1_build, table1_keys
from dv.model import Rule
from dv.model import regs as regmap
from dv.tb import EryTest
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



# the largest batch is 64 tokens at this size, against 16 in the update suite
pyuvm.test()(BatchTooLongTest)
