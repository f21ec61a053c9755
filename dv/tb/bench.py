import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge, Timer


HANDSHAKE_OUTPUTS = (
    "s0_key_tready", "s1_key_tready", "m0_res_tvalid", "m1_res_tvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
)


class TestbenchError(AssertionError):
    pass


class XValueError(TestbenchError):
    pass


def read_int(handle):
    # the raw bit string is several times faster than building a LogicArray
    bits = handle._handle.get_signal_val_binstr()
    try:
        return int(bits, 2)
    except ValueError:
        raise XValueError(f"{handle._path} is {bits}") from None


class Port:
    def __init__(self, handle):
        self.handle = handle
        self.last = None

    def set(self, value):
        if value != self.last:
            self.handle.value = value
            self.last = value

    def get(self):
        return read_int(self.handle)


class Bench:
    def __init__(self, dut, period_ns=2, budget=None):
        self.dut = dut
        self.period_ns = period_ns
        self.cycle = 0
        self.budget = budget
        self.agents = []
        self.rst_n = Port(dut.rst_n)
        self.in_reset = True
        self.release_cycle = -1
        self._loop_task = None
        self._reset_plan = None
        self._reset_done = None
        self.levels_before_edge = None

    def add(self, agent):
        self.agents.append(agent)
        return agent

    async def start(self):
        # rst_n falls before the first clock edge, so that the asynchronous reset acts on a random start state
        self.rst_n.set(1)
        Clock(self.dut.clk, self.period_ns, unit="ns").start(start_high=False)
        await Timer(self.period_ns / 8, unit="ns")
        self.rst_n.set(0)
        await Timer(self.period_ns / 8, unit="ns")
        await ReadOnly()
        self.levels_before_edge = self.handshake_levels()
        self._loop_task = cocotb.start_soon(self._loop())

    # raw bit strings, so that an X reads as such
    def handshake_levels(self):
        return {name: getattr(self.dut, name)._handle.get_signal_val_binstr() for name in HANDSHAKE_OUTPUTS}

    def fail(self, message):
        self.dut._log.error("cycle %d: %s", self.cycle, message)
        raise TestbenchError(f"cycle {self.cycle}: {message}")

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    # Agents drive at the falling edge and sample in the read-only phase before the next rising edge,
    # so what is sampled in cycle n is exactly what that edge sees.
    async def _loop(self):
        falling = FallingEdge(self.dut.clk)
        settled = ReadOnly()
        while True:
            await falling
            if self._reset_plan is not None:
                self._step_reset()
            for agent in self.agents:
                agent.drive()
            await settled
            for agent in self.agents:
                agent.sample()
            self.cycle += 1
            if self.budget is not None and self.cycle > self.budget:
                self.fail(f"cycle budget of {self.budget} exhausted")

    # waiting

    async def wait(self, cycles=1):
        if cycles > 0:
            await ClockCycles(self.dut.clk, cycles)

    # returns the cycles waited, or None on a timeout when fail is False
    async def wait_until(self, predicate, limit, what, fail=True):
        start = self.cycle
        while not predicate():
            if self.cycle - start > limit:
                if not fail:
                    return None
                self.fail(f"{what} not seen within {limit} cycles")
            await RisingEdge(self.dut.clk)
        return self.cycle - start

    # reset

    def schedule_reset(self, cycles=8):
        start = self.cycle
        self._reset_plan = [start, start + cycles]
        self._reset_done = Event()
        return start, start + cycles, self._reset_done

    async def reset(self, cycles=8):
        _, _, done = self.schedule_reset(cycles)
        await done.wait()

    def _step_reset(self):
        start, end = self._reset_plan
        if self.cycle >= start and not self.in_reset:
            self.assert_reset()
        if self.cycle >= end:
            self.release_reset()
            self._reset_plan = None
            self._reset_done.set()

    def assert_reset(self):
        self.rst_n.set(0)
        self.in_reset = True
        for agent in self.agents:
            agent.on_reset()

    # the cycle of the release still counts, because any reset synchronizer holds it
    @property
    def held_in_reset(self):
        return self.in_reset or self.cycle == self.release_cycle

    def release_reset(self):
        self.rst_n.set(1)
        self.in_reset = False
        self.release_cycle = self.cycle
        for agent in self.agents:
            agent.on_release()


class Agent:
    def __init__(self, bench):
        self.bench = bench

    def drive(self):
        pass

    def sample(self):
        pass

    def on_reset(self):
        pass

    def on_release(self):
        pass

    @property
    def cycle(self):
        return self.bench.cycle

    def fail(self, message):
        self.bench.fail(f"{type(self).__name__}: {message}")


class ResetHook(Agent):
    def __init__(self, bench, on_reset):
        super().__init__(bench)
        self.callback = on_reset

    def on_reset(self):
        self.callback()


class LevelMonitor(Agent):
    def __init__(self, bench, handle):
        super().__init__(bench)
        self.port = Port(handle)
        self.level = 0
        self.rises = []

    def sample(self):
        level = self.port.get()
        if self.bench.in_reset and level:
            self.fail(f"{self.port.handle._path} high in reset")
        if level and not self.level:
            self.rises.append(self.cycle)
        self.level = level


# Checks every handshake output of the top in every cycle held in reset. The first sample of a reset is
# taken in the cycle that rst_n falls, before the clock rises with it low.
class ResetLevels(Agent):
    def __init__(self, bench):
        super().__init__(bench)
        self.samples = 0
        self.first_samples = 0
        self._first = False

    def on_reset(self):
        self._first = True

    def sample(self):
        if not self.bench.held_in_reset:
            return
        high = {name: bits for name, bits in self.bench.handshake_levels().items() if bits != "0"}
        if high:
            self.fail(f"handshake outputs not low in reset: {high}")
        self.samples += 1
        if self._first:
            self.first_samples += 1
            self._first = False
