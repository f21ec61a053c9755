import os

import cocotb
from pyuvm import uvm_analysis_port, uvm_env, uvm_subscriber, uvm_test

from dv.model import regs as regmap
from dv.model.config import config_of
from dv.model.formats import Key

from . import coverage_points
from .axil import RegAccess, RegMaster
from .bench import Bench, LevelMonitor, ResetHook, ResetLevels, TestbenchError
from .cover_probes import CoverProbes, outputs_state
from .host_mem import HostMemory
from .oracle import HostModel
from .ring import RingDriver
from .scoreboard import FenceLog, Scoreboard, TokenLedger
from .stream import KeySource, ResultMonitor

INIT_SLACK = 256


def top_size(dut):
    if "ERY_SIZE" in os.environ:
        return int(os.environ["ERY_SIZE"])
    try:
        return int(dut.SIZE.value)
    except (AttributeError, ValueError) as error:
        raise TestbenchError("the top's SIZE is not visible, set ERY_SIZE") from error


class CoverageCollector(uvm_subscriber):
    def write(self, item):
        kind, payload = item
        sample = getattr(coverage_points, f"sample_{kind}")
        if kind in ("result", "command"):
            sample(*payload)
        else:
            sample(payload)


# coverage of one lane's results
class LaneCoverage:
    def __init__(self, env, lane):
        self.env = env
        self.lane = lane

    def result(self, res, latency, clear):
        self.env.result(res, latency, clear)
        self.env.probes.result(self.lane, self.env.scoreboards[self.lane].last_result[0], res)

    def answers(self, pending, expects):
        self.env.probes.answers(pending, expects)


class EryEnv(uvm_env):
    # SCRUB_PERIOD is written to zero while the tables initialize, because the walk from reset takes
    # slots that the tests of exact slot timing count. A test that keeps the reset value sets scrub_walk.
    scrub_walk = False

    def build_phase(self):
        self.dut = cocotb.top
        self.size = top_size(self.dut)
        self.cfg = config_of(self.size)
        self.latency = self.cfg.latency
        self.seed = cocotb.RANDOM_SEED
        self.bench = Bench(self.dut)
        self.ledger = TokenLedger()
        self.fences = FenceLog(self.bench)
        self.host = HostModel(self.cfg)
        self.bench.add(ResetHook(self.bench, self.on_block_reset))
        self.reset_levels = self.bench.add(ResetLevels(self.bench))
        self.regs = self.bench.add(RegMaster(self.bench))
        self.mem = self.bench.add(HostMemory(self.bench, seed=self.seed + 11))
        self.ring = self.bench.add(RingDriver(self.bench, self.regs, self.mem, self.ledger, self.host))
        self.sources = []
        self.monitors = []
        self.scoreboards = []
        for lane in range(2):
            monitor = ResultMonitor(self.bench, lane)
            board = Scoreboard(self.bench, lane, self.latency, self.host, self.ledger, monitor, fences=self.fences)
            monitor.on_result = board.result
            source = KeySource(self.bench, lane, self._no_key, self.seed * 4 + lane, on_accept=board.expect)
            self.bench.add(source)
            self.bench.add(monitor)
            self.sources.append(source)
            self.monitors.append(monitor)
            self.scoreboards.append(board)
        self.irq = self.bench.add(LevelMonitor(self.bench, self.dut.irq))
        self.probes = self.bench.add(CoverProbes(self))
        self.analysis = uvm_analysis_port("analysis", self)
        self.coverage = CoverageCollector("coverage", self)

    def connect_phase(self):
        self.analysis.connect(self.coverage.analysis_export)
        for lane, board in enumerate(self.scoreboards):
            board.coverage = LaneCoverage(self, lane)
        self.ring.on_complete = self.on_complete
        self.ring.on_written = self.on_written
        self.ring.on_submit = self.probes.submitted

    def on_written(self, command):
        if command.fence:
            self.fences.fence_written(command.position, command.written)
            self.analysis.write(("fence", outputs_state(self.monitors, command.submitted, command.written)))

    def on_complete(self, command):
        if command.fence:
            self.ledger.fence_done(command.completed, command.position)
        self.analysis.write(("command", (command.opcode, command.status)))
        self.probes.completed(command)

    # coverage fan-out from the scoreboards
    def result(self, res, latency, clear):
        self.analysis.write(("result", (res, latency, clear)))

    @staticmethod
    def _no_key(rng):
        raise AssertionError("key source started without a key generator")

    # bring-up

    async def start(self, budget=None, reset_cycles=8):
        self.logger.info("seed %d, SIZE %d (%s), latency %d", self.seed, self.size, self.cfg.name, self.latency)
        self.bench.budget = budget
        await self.bench.start()
        await self.bench.reset(reset_cycles)
        if not self.scrub_walk:
            await self.regs.write(regmap.SCRUB_PERIOD, 0)
        await self.wait_init()
        latency = await self.regs.read(regmap.LATENCY)
        self.bench.check(latency == self.latency, f"LATENCY reads {latency}, the fixed latency is {self.latency}")

    async def wait_init(self):
        limit = self.cfg.init_rows + INIT_SLACK
        start = self.bench.cycle
        clear = start
        while True:
            access = self.regs.post(RegAccess(False, regmap.STATUS))
            await access.done.wait()
            if access.data & regmap.STATUS_INIT_DONE:
                # init_done rose after the last read that found it clear and by this read
                self.init_window = (clear + 1, access.addr_done)
                return self.bench.cycle - start
            clear = access.addr_done
            if self.bench.cycle - start > limit:
                self.bench.fail(f"STATUS.init_done not set {limit} cycles after reset")

    def on_block_reset(self):
        for board in self.scoreboards:
            board.flush()
        self.ledger.reset()
        self.fences.reset()
        self.host.reset()

    # commands

    def submit(self, commands):
        return [self.ring.submit(command.to_bytes() if hasattr(command, "to_bytes") else command)
                for command in commands]

    async def run_commands(self, commands, limit=None):
        start = len(self.ring.history)
        self.submit(commands)
        await self.wait_commands(limit)
        return self.ring.history[start:]

    async def load(self, commands, limit=None):
        done = await self.run_commands(commands, limit)
        bad = [c for c in done if c.status != 0]
        if bad:
            self.bench.fail(f"{len(bad)} of {len(done)} table commands rejected by the model, "
                            f"first {bad[0].completion}")
        return done

    def push_keys(self, keys, lane=0):
        for key in keys:
            self.sources[lane].push(key)

    async def wait_commands(self, limit=None):
        limit = limit or 2000 + 200 * self.ring.outstanding
        ring = self.ring
        if await self.bench.wait_until(lambda: ring.idle, limit, "completion of every command", fail=False) is None:
            head = ring.expected[0] if ring.expected else None
            waiting = f"the next is id {head.cmd_id:#06x} opcode {head.opcode:#x}" if head else "none waits"
            self.bench.fail(f"completion of every command not seen within {limit} cycles: "
                            f"{len(ring.expected)} completions outstanding, {waiting}, "
                            f"{ring.written} written and {ring.completed} read since reset, "
                            f"{len(ring.pending)} entries not yet in the ring")

    # traffic

    async def drain(self, limit=None):
        for source in self.sources:
            source.stop()
        limit = limit or 4000
        await self.bench.wait_until(
            lambda: all(source.idle for source in self.sources)
            and all(board.outstanding == 0 for board in self.scoreboards) and self.ring.idle,
            limit, "drain of keys and commands")

    async def probe(self, key, lane=0, limit=2000):
        board = self.scoreboards[lane]
        before = board.results
        self.sources[lane].push(key)
        await self.bench.wait_until(lambda: board.results > before, limit, "probe key result")
        return board.last_result

    # every committed token must have been admitted in both lanes once they have gone quiet
    async def check_final_stamp(self, key=Key(), settle=None):
        await self.bench.wait(settle or 2 * self.cfg.token_fifo_depth + 64)
        expected = self.ring.expected_tokens()
        results = []
        for lane in range(2):
            record, res, _ = await self.probe(key, lane)
            if res.stamp != expected:
                self.bench.fail(f"lane {lane} probe stamp {res.stamp}, {expected} tokens were committed")
            results.append(res)
        return results[0]

    async def read_counter(self, lane, name):
        return await self.regs.read(regmap.lane_counter(lane, name))


class EryTest(uvm_test):
    budget = 200_000

    scrub_walk = False

    def build_phase(self):
        self.env = EryEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        self.bench = env.bench
        env.scrub_walk = self.scrub_walk
        await env.start(self.budget)
        await self.scenario(env)
        for board in env.scoreboards:
            board.check_answers()
        env.fences.check_pairs(env.scoreboards)
        self.report(env)
        self.drop_objection()

    async def scenario(self, env):
        raise NotImplementedError

    def report(self, env):
        env.probes.finish()
        coverage_points.report(self.logger.debug, os.environ.get("ERY_COVERAGE_FILE", "coverage_top.yml"))
        for board in env.scoreboards:
            latency = board.latencies
            self.logger.info(
                "lane %d: %d results (%d miss, %d hit, %d error), latency checked on %d, "
                "after a stall on %d, latencies seen %s",
                board.lane, board.results, board.answers.get(0, 0), board.answers.get(1, 0),
                board.answers.get(2, 0), latency.checked, latency.stalled, sorted(latency.values.items()))
        self.logger.info("%d commands, %d fences, %d fence pairs checked; %d cycles",
                         len(env.ring.history), len(env.fences.positions), env.fences.checked_pairs,
                         env.bench.cycle)
