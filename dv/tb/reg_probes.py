from collections import deque

from dv.model import regs as regmap

from .axil import RegAccess, RegMaster
from .bench import Agent, Port
from .ext_env import ExtEnv, ExtTest

RESPONSE_READY = ("m_axi_bready", "m_axi_rready")


# A register master that keeps one read and one write in flight at once, so that both can start in the
# same cycle. With `drive_in_reset` an access whose start cycle falls inside a reset is presented
# during the reset, and the port must leave it unanswered until the logic behind it is out of reset.
class DualRegMaster(RegMaster):
    def __init__(self, bench):
        super().__init__(bench)
        self.waiting = {True: deque(), False: deque()}
        self.active = {True: None, False: None}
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
            for access in aborted:
                access.resp = -2
                access.done.set()

    def drive(self):
        for write in (True, False):
            queue = self.waiting[write]
            if self.active[write] is None and queue and queue[0].start <= self.cycle:
                self.active[write] = queue.popleft()
        presented = not self.bench.in_reset or self.drive_in_reset

        write = self.active[True] if presented else None
        if write is not None:
            if write.issued < 0:
                write.issued = self.cycle
            self.awaddr.set(write.addr)
            self.wdata.set(write.data)
            self.wstrb.set(write.strb)
            self.awvalid.set(int(write.addr_done < 0))
            self.wvalid.set(int(write.data_done < 0))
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
            if write.addr_done < 0 and awready:
                write.addr_done = self.cycle
            if write.data_done < 0 and wready:
                write.data_done = self.cycle
            if bvalid:
                if write.addr_done < 0 or write.data_done < 0:
                    self.fail("write response before address and data were accepted")
                write.resp = self.bresp.get()
                self.active[True] = None
                self._finish(write)
        elif bvalid:
            self.fail("write response with no write outstanding")

        read = self.active[False]
        if read is not None:
            if read.addr_done < 0 and arready:
                read.addr_done = self.cycle
            if rvalid:
                if read.addr_done < 0:
                    self.fail("read response before the address was accepted")
                read.resp = self.rresp.get()
                read.data = self.rdata.get()
                self.active[False] = None
                self._finish(read)
        elif rvalid:
            self.fail("read response with no read outstanding")

    def _finish(self, access):
        access.done_cycle = self.cycle
        self.log.append(access)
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


class RegsEnv(ExtEnv):
    def build_phase(self):
        super().build_phase()
        single = self.regs
        self.regs = DualRegMaster(self.bench)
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
