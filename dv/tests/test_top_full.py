import pyuvm

from dv.gen.table1 import table1_build, table1_keys
from dv.model import regs as regmap
from dv.tb import EryTest

LATENCY_LIMIT = 48


@pyuvm.test()
class FullSizeLatencyTest(EryTest):
    """Full-size configuration: every key sees the same latency, at most 48 cycles."""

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
        env.push_keys(keys)
        await env.drain()

        board = env.scoreboards[0]
        seen = board.latencies.values
        self.logger.info("measured: full-size latency %s over %d keys", sorted(seen), board.results)
        env.bench.check(board.results == len(keys), f"{board.results} results for {len(keys)} keys")
        env.bench.check(list(seen) == [env.latency], f"latencies {sorted(seen)}, expected only {env.latency}")
        env.bench.check(env.latency <= LATENCY_LIMIT, f"latency {env.latency} above {LATENCY_LIMIT}")
