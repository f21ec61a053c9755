from collections import deque

from dv.model import regs as regmap

from .axil import RegAccess, RegMaster
from .bench import Agent, Port
from .ext_env import ExtEnv, ExtTest

RESPONSE_READY = ("m_axi_bready", "m_axi_rready")


# A register master that keeps one read and one write in flight at once, so that both can start in the
# same cycle. With `drive_in_reset` an access whose start cycle falls inside a reset is presented
# during the reset, and the port must leave it unanswered until the logic behind it is out of reset.
# An access may carry `aw_delay` and `w_delay`, the cycles after its issue before its address or data is
# presented, and `hold`, the cycles that bready or rready stay low once its response is valid.
class DualRegMaster(RegMaster):
    def __init__(self, bench):
        super().__init__(bench)
        self.waiting = {True: deque(), False: deque()}
        self.active = {True: None, False: None}
        self.first_valid = {True: -1, False: -1}
        self.shown = {True: None, False: None}
        self.ready_level = {True: 1, False: 1}
        self.drive_in_reset = False

    def post(self, access):
        self.waiting[access.write].append(access)
        return access

    @property
    def busy(self):
        return any(self.waiting.values()) or any(access is not None for access in self.active.values())

    def on_reset(self):
        for write in (True, False):
            aborted = list(self.waiting[write])
            if self.active[write] is not None:
                aborted.append(self.active[write])
            self.waiting[write].clear()
            self.active[write] = None
            self.first_valid[write] = -1
            for access in aborted:
                access.resp = -2
                access.done.set()

    def _ready(self, write):
        access = self.active[write]
        hold = getattr(access, "hold", 0) if access is not None else 0
        first = self.first_valid[write]
        return int(not hold or (first >= 0 and self.cycle >= first + hold))

    def drive(self):
        for write in (True, False):
            queue = self.waiting[write]
            if self.active[write] is None and queue and queue[0].start <= self.cycle:
                self.active[write] = queue.popleft()
                self.first_valid[write] = -1
        presented = not self.bench.in_reset or self.drive_in_reset

        write = self.active[True] if presented else None
        if write is not None:
            if write.issued < 0:
                write.issued = self.cycle
            age = self.cycle - write.issued
            self.awaddr.set(write.addr)
            self.wdata.set(write.data)
            self.wstrb.set(write.strb)
            self.awvalid.set(int(write.addr_done < 0 and age >= getattr(write, "aw_delay", 0)))
            self.wvalid.set(int(write.data_done < 0 and age >= getattr(write, "w_delay", 0)))
        else:
            self.awvalid.set(0)
            self.wvalid.set(0)

        read = self.active[False] if presented else None
        if read is not None:
            if read.issued < 0:
                read.issued = self.cycle
            self.araddr.set(read.addr)
            self.arvalid.set(int(read.addr_done < 0))
        else:
            self.arvalid.set(0)

        for write, port in ((True, self.bready), (False, self.rready)):
            self.ready_level[write] = self._ready(write)
            port.set(self.ready_level[write])

    def _response(self, write, valid, payload):
        access = self.active[write]
        kind = "write" if write else "read"
        if access is None:
            if valid:
                self.fail(f"{kind} response with no {kind} outstanding")
            return
        if self.first_valid[write] >= 0 and payload != self.shown[write]:
            if not valid:
                self.fail(f"{kind} response valid dropped before its ready")
            self.fail(f"{kind} response changed from {self.shown[write]} to {payload} while held")
        if not valid:
            return
        if self.first_valid[write] < 0:
            self.first_valid[write] = self.cycle
            self.shown[write] = payload
        if self.ready_level[write]:
            access.resp = payload[0]
            if not write:
                access.data = payload[1]
            self.active[write] = None
            self._finish(access)

    def sample(self):
        awready, wready, arready = self.awready.get(), self.wready.get(), self.arready.get()
        bvalid, rvalid = self.bvalid.get(), self.rvalid.get()
        if self.bench.held_in_reset:
            if awready or wready or arready or bvalid or rvalid:
                self.fail(f"register port ready {(awready, wready, arready)} or valid {(bvalid, rvalid)} "
                          f"high in reset")
            return

        write = self.active[True]
        if write is not None:
            if write.addr_done < 0 and awready and self.awvalid.last:
                write.addr_done = self.cycle
            if write.data_done < 0 and wready and self.wvalid.last:
                write.data_done = self.cycle
            if bvalid and (write.addr_done < 0 or write.data_done < 0):
                self.fail("write response before address and data were accepted")
        self._response(True, bvalid, (self.bresp.get(),) if bvalid else None)

        read = self.active[False]
        if read is not None and read.addr_done < 0 and arready and self.arvalid.last:
            read.addr_done = self.cycle
        if rvalid and read is not None and read.addr_done < 0:
            self.fail("read response before the address was accepted")
        self._response(False, rvalid, (self.rresp.get(), self.rdata.get()) if rvalid else None)

    def _finish(self, access):
        access.done_cycle = self.cycle
        self.log.append(access)
        self.notify(access)
        access.done.set()


# Write response handshakes on the AXI4 master, by cycle and ID.
class WriteResponses(Agent):
    def __init__(self, bench):
        super().__init__(bench)
        dut = bench.dut
        self.bvalid = Port(dut.m_axi_bvalid)
        self.bready = Port(dut.m_axi_bready)
        self.bid = Port(dut.m_axi_bid)
        self.handshakes = []

    def sample(self):
        if self.bench.in_reset:
            return
        if self.bvalid.get() and self.bready.get():
            self.handshakes.append((self.cycle, self.bid.get()))

    def cycles(self, awid, since=0):
        return [cycle for cycle, bid in self.handshakes if bid == awid and cycle >= since]


# The cycles around each release of rst_n. Every handshake output must stay low in the release cycle and
# the one after it, because the synchronizer frees the logic only on the second rising edge. From
# `ready_after` cycles past the release, bready and rready must be high in every cycle of the window.
class ReleaseWatch(Agent):
    def __init__(self, bench, low_cycles=2, ready_after=3, window=64):
        super().__init__(bench)
        self.low_cycles = low_cycles
        self.ready_after = ready_after
        self.window = window
        self.release = None
        self.releases = []
        self.first_high = {}
        self.problems = []

    def on_release(self):
        self.release = self.cycle
        self.releases.append(self.cycle)

    def on_reset(self):
        self.release = None

    def sample(self):
        if self.release is None:
            return
        age = self.cycle - self.release
        levels = self.bench.handshake_levels()
        for name, bits in levels.items():
            if bits == "1":
                self.first_high.setdefault((self.release, name), age)
        if age < self.low_cycles:
            high = sorted(name for name, bits in levels.items() if bits != "0")
            if high:
                self.problems.append(f"release at cycle {self.release}: {', '.join(high)} high {age} cycles "
                                     f"after rst_n rose")
        elif self.ready_after <= age < self.ready_after + self.window:
            low = sorted(name for name in RESPONSE_READY if levels[name] != "1")
            if low:
                self.problems.append(f"release at cycle {self.release}: {', '.join(low)} low {age} cycles "
                                     f"after rst_n rose")
        elif age >= self.ready_after + self.window:
            self.release = None


# Every change of a one-bit output, so that its level can be looked up at any past cycle.
class LevelTrace(Agent):
    def __init__(self, bench, handle):
        super().__init__(bench)
        self.port = Port(handle)
        self.changes = [(-1, 0)]

    def sample(self):
        level = self.port.get()
        if level != self.changes[-1][1]:
            self.changes.append((self.cycle, level))

    def level_at(self, cycle):
        level = 0
        for changed, value in self.changes:
            if changed > cycle:
                break
            level = value
        return level


class RegsEnv(ExtEnv):
    def build_phase(self):
        super().build_phase()
        single = self.regs
        self.regs = DualRegMaster(self.bench)
        self.regs.write_hooks = single.write_hooks
        self.bench.agents[self.bench.agents.index(single)] = self.regs
        self.ring.regs = self.regs
        self.export.regs = self.regs
        self.responses = self.bench.add(WriteResponses(self.bench))
        self.release_watch = self.bench.add(ReleaseWatch(self.bench))
        self.irq_trace = self.bench.add(LevelTrace(self.bench, self.dut.irq))

    async def read_all(self, registers=regmap.REGISTERS):
        accesses = [self.regs.post(RegAccess(False, register.offset)) for register in registers]
        for access in accesses:
            await access.done.wait()
        return {register.offset: access.data for register, access in zip(registers, accesses)}

    async def wait_status(self, mask, value, limit, what):
        start = self.bench.cycle
        while (await self.regs.read(regmap.STATUS)) & mask != value:
            if self.bench.cycle - start > limit:
                self.bench.fail(f"{what} not seen within {limit} cycles")
            await self.bench.wait(8)

    async def irq_level(self, settle=6):
        await self.bench.wait(settle)
        return self.irq.level


class RegsTest(ExtTest):
    def build_phase(self):
        self.env = RegsEnv("env", self)

    def report(self, env):
        super().report(env)
        problems = env.release_watch.problems
        env.bench.check(not problems, f"{len(problems)} problems after a reset: " + "; ".join(problems[:6]))
