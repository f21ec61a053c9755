from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import Event

from .bench import Agent, Port


@dataclass
class RegAccess:
    write: bool
    addr: int
    data: int = 0
    strb: int = 0xF
    start: int = 0
    issued: int = -1
    addr_done: int = -1
    data_done: int = -1
    done_cycle: int = -1
    resp: int = -1
    done: Event = field(default_factory=Event)


# One access at a time. An access is held back until its `start` cycle, so that a test can place it in
# an exact cycle, such as the first cycle after reset.
class RegMaster(Agent):
    def __init__(self, bench):
        super().__init__(bench)
        dut = bench.dut

        def port(name):
            return Port(getattr(dut, f"s_axil_{name}"))

        names = ("awaddr", "awprot", "awvalid", "awready", "wdata", "wstrb", "wvalid", "wready", "bresp",
                 "bvalid", "bready", "araddr", "arprot", "arvalid", "arready", "rdata", "rresp", "rvalid", "rready")
        for name in names:
            setattr(self, name, port(name))
        self.queue = deque()
        self.current = None
        self.log = []
        self.write_hooks = []
        for p in (self.awaddr, self.awprot, self.awvalid, self.wdata, self.wstrb, self.wvalid,
                  self.araddr, self.arprot, self.arvalid):
            p.set(0)
        self.bready.set(1)
        self.rready.set(1)

    def post(self, access):
        self.queue.append(access)
        return access

    async def write(self, addr, data, strb=0xF):
        access = self.post(RegAccess(True, addr, data & 0xFFFFFFFF, strb))
        await access.done.wait()
        if access.resp != 0:
            self.fail(f"write {addr:#x} answered with bresp {access.resp}")
        return access

    async def read(self, addr):
        access = self.post(RegAccess(False, addr))
        await access.done.wait()
        if access.resp != 0:
            self.fail(f"read {addr:#x} answered with rresp {access.resp}")
        return access.data

    def on_reset(self):
        # accesses cut or queued at reset are never answered
        aborted = list(self.queue) + ([self.current] if self.current is not None else [])
        self.queue.clear()
        self.current = None
        for access in aborted:
            access.resp = -2
            access.done.set()

    def drive(self):
        if self.current is None and self.queue and self.queue[0].start <= self.cycle:
            self.current = self.queue.popleft()
        access = self.current
        if access is None or self.bench.in_reset:
            self.awvalid.set(0)
            self.wvalid.set(0)
            self.arvalid.set(0)
            return
        if access.issued < 0:
            access.issued = self.cycle
        if access.write:
            self.awaddr.set(access.addr)
            self.wdata.set(access.data)
            self.wstrb.set(access.strb)
            self.awvalid.set(int(access.addr_done < 0))
            self.wvalid.set(int(access.data_done < 0))
            self.arvalid.set(0)
        else:
            self.araddr.set(access.addr)
            self.arvalid.set(int(access.addr_done < 0))
            self.awvalid.set(0)
            self.wvalid.set(0)

    def sample(self):
        ready = (self.awready.get(), self.wready.get(), self.arready.get())
        valid = (self.bvalid.get(), self.rvalid.get())
        if self.bench.held_in_reset:
            if any(ready) or any(valid):
                self.fail(f"register port handshake signals {ready} {valid} high in reset")
            if self.bench.in_reset:
                return
        access = self.current
        if access is None:
            if any(valid):
                self.fail("register response with no access outstanding")
            return
        if access.write:
            if access.addr_done < 0 and ready[0]:
                access.addr_done = self.cycle
            if access.data_done < 0 and ready[1]:
                access.data_done = self.cycle
            if valid[1]:
                self.fail("read response to a write")
            if valid[0]:
                if access.addr_done < 0 or access.data_done < 0:
                    self.fail("write response before address and data were accepted")
                access.resp = self.bresp.get()
                self._finish(access)
        else:
            if access.addr_done < 0 and ready[2]:
                access.addr_done = self.cycle
            if valid[0]:
                self.fail("write response to a read")
            if valid[1]:
                if access.addr_done < 0:
                    self.fail("read response before the address was accepted")
                access.resp = self.rresp.get()
                access.data = self.rdata.get()
                self._finish(access)

    def _finish(self, access):
        access.done_cycle = self.cycle
        self.log.append(access)
        self.current = None
        self.notify(access)
        access.done.set()

    def notify(self, access):
        if access.write and access.resp == 0:
            for hook in self.write_hooks:
                hook(access)
