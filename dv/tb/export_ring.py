from collections import deque
from dataclasses import dataclass

from dv.model.regs import INDEX_MASK
from dv.model.stats import EXP_BASE_HI, EXP_BASE_LO, EXP_HEAD, EXP_SIZE, EXP_TAIL, RECORD_BYTES, Record

from .axil import RegAccess
from .bench import Agent, Port
from .ring import LOST, WRITTEN, TailReader, with_phase

AXI_ID_CPL = 1
AXI_ID_READ = 2
AXI_ID_EXPORT = 3
SIZE_CPL = 4
SIZE_EXPORT = 5
SIZE_READ = 5
FULL_STROBE = (1 << RECORD_BYTES) - 1
TAIL_INTERVAL = 16


@dataclass
class RecordWrite:
    index: int
    record: Record
    cycle: int
    failed: bool = False
    sent: bytes = b""
    kept: bytes = b""
    response: int = -1
    judged: str = ""
    found_phase: int = -1
    phase_written: int = -1


# The host side of the export ring, which takes records by the rules of the completion ring: EXP_TAIL
# first, then the entries below it by their phase. It reads EXP_TAIL every 16 cycles, because records
# come without a request, and writes EXP_HEAD back every `head_batch` records or once it has taken all
# that were written. With `hold` set the host takes nothing, so the ring fills.
class ExportRing(Agent):
    def __init__(self, bench, regs, mem, base=0x80000, log2=7, head_batch=8):
        super().__init__(bench)
        self.regs = regs
        self.mem = mem
        self.base = base
        self.log2 = log2
        self.head_batch = head_batch
        self.tail_reader = TailReader(self, EXP_TAIL, interval=TAIL_INTERVAL)
        self.hold = False
        self.on_record = None
        self.enabled = False
        self.records = []
        self.writes = []
        self._reset_state()
        mem.response_hooks.append(self._response)

    def _reset_state(self):
        self.head = 0
        self.phase = 1
        self.head_reg = 0
        self.write_index = 0
        self.write_phase = 1
        self.taken_since_head = 0
        self.head_access = None
        self.taken = 0
        self.written = 0
        self.lost = 0
        self.awaiting = deque()
        self.pending = {}
        # records that `release` still lets the host take while it holds the ring
        self.allowance = 0
        self.tail_reader.reset()

    @property
    def size(self):
        return 1 << self.log2

    def contains(self, addr):
        return self.base <= addr < self.base + self.size * RECORD_BYTES

    def configure_accesses(self):
        writes = [(EXP_BASE_LO, self.base & 0xFFFFFFFF), (EXP_BASE_HI, self.base >> 32), (EXP_SIZE, self.log2)]
        return [RegAccess(True, addr, data) for addr, data in writes]

    async def configure(self):
        self._reset_state()
        self.mem.write(self.base, bytes(self.size * RECORD_BYTES))
        for access in [self.regs.post(access) for access in self.configure_accesses()]:
            await access.done.wait()
        self.enabled = True

    def on_reset(self):
        self._reset_state()
        self.enabled = False

    @property
    def backlog(self):
        return (self.write_index - self.head) % self.size

    @property
    def full(self):
        return (self.write_index + 1) % self.size == self.head_reg

    # every write that lands in the ring, checked before it is stored
    def check_write(self, addr, strb, raw, cycle):
        index = (addr - self.base) // RECORD_BYTES
        if strb != FULL_STROBE:
            self.fail(f"export record at index {index} written with strobe {strb:#010x}")
        if index != self.write_index:
            self.fail(f"export record written at index {index}, expected {self.write_index}")
        if self.full:
            self.fail(f"export record written at index {index} while the ring was full (EXP_HEAD {self.head_reg})")
        record = Record.from_bytes(raw)
        if record.phase != self.write_phase:
            self.fail(f"export record at index {index} has phase {record.phase}, expected {self.write_phase}")
        if record.pad:
            self.fail(f"export record at index {index} has nonzero reserved bits {record.pad:#x}")
        write = RecordWrite(index, record, cycle, failed=self.mem.write_response != 0, sent=bytes(raw))
        if write.failed:
            write.kept = bytes(self.mem.read(addr, RECORD_BYTES))
        self.writes.append(write)
        self.awaiting.append(write)
        self.pending[index] = write
        self.write_index = (self.write_index + 1) % self.size
        if self.write_index == 0:
            self.write_phase ^= 1
        self.written += 1
        self.records.append((cycle, record))
        if self.on_record is not None:
            self.on_record(record, cycle)

    def sample(self):
        if not self.enabled or self.bench.in_reset:
            return
        taking = not self.hold or self.allowance > 0
        access = self.tail_reader.step(self.cycle, taking)
        if access is not None:
            self._tail_read(access.data & INDEX_MASK)
        while taking and self.head != self.tail_reader.value:
            self._take()
            if self.hold:
                self.allowance -= 1
                taking = self.allowance > 0
        self._update_head()

    def _tail_read(self, tail):
        ahead = (tail - self.head) % self.size
        for offset in range(ahead):
            index = (self.head + offset) % self.size
            write = self.pending.get(index)
            if write is None or write.response < 0:
                self.fail(f"EXP_TAIL reads {tail:#x}, past export entry {index}, whose write "
                          + ("was not seen" if write is None else "has had no response"))
        self.tail_reader.value = tail

    def _take(self):
        write = self.pending.pop(self.head)
        addr = self.base + self.head * RECORD_BYTES
        data = bytes(self.mem.read(addr, RECORD_BYTES))
        where = f"export record {self.head} of flow {write.record.flow}"
        write.found_phase = data[3] >> 7
        if write.found_phase == self.phase:
            if write.failed:
                self.fail(f"{where}: shows the phase of this pass below EXP_TAIL, but its write was answered with "
                          f"an error, so the host took an old entry for a new one")
            if data != write.sent:
                self.fail(f"{where}: host memory holds {data.hex()}, the write carried {write.sent.hex()}")
            write.judged = WRITTEN
        else:
            if not write.failed:
                self.fail(f"{where}: shows the old phase below EXP_TAIL, but its write was answered OKAY")
            if data != write.kept:
                self.fail(f"{where}: its write failed, but host memory changed from {write.kept.hex()} to "
                          f"{data.hex()}")
            write.judged = LOST
            self.mem.write(addr, with_phase(data, self.phase))
            write.phase_written = self.phase
            self.lost += 1
        self.head = (self.head + 1) % self.size
        if self.head == 0:
            self.phase ^= 1
        self.taken += 1
        self.taken_since_head += 1

    def _update_head(self):
        if self.head_access is not None:
            if self.head_access.data_done >= 0:
                self.head_reg = self.head_access.data
            if not self.head_access.done.is_set():
                return
            self.head_access = None
        if self.taken_since_head == 0:
            return
        if self.taken_since_head >= self.head_batch or self.backlog == 0 or self.hold:
            self.taken_since_head = 0
            self.head_access = self.regs.post(RegAccess(True, EXP_HEAD, self.head))

    def _response(self, awid, addr, resp, cycle):
        if not self.contains(addr):
            return
        if not self.awaiting:
            self.fail(f"write response for {addr:#x} with no export record waiting for it")
        write = self.awaiting.popleft()
        if (addr - self.base) // RECORD_BYTES != write.index:
            self.fail(f"write response for export record {(addr - self.base) // RECORD_BYTES}, record {write.index} "
                      f"was written first")
        write.response = cycle

    def release(self, count=None):
        """Take `count` more records (all written, when None) while holding the rest."""
        if count is None:
            self.hold = False
            self.allowance = 0
            return
        self.allowance = min(self.allowance + count, self.backlog)


# The write address and response channels of the AXI4 master. Export records are single 32-byte beats
# with ID 3, completions single 16-byte beats with ID 1 and read-back data two 32-byte beats with ID 2.
class WriteChannelMonitor(Agent):
    def __init__(self, bench, export):
        super().__init__(bench)
        dut = bench.dut
        self.export = export
        self.aw = {name: Port(getattr(dut, f"m_axi_aw{name}")) for name in ("id", "addr", "len", "size", "valid",
                                                                            "ready")}
        self.b = {name: Port(getattr(dut, f"m_axi_b{name}")) for name in ("id", "valid", "ready")}
        self.issued = {AXI_ID_CPL: [], AXI_ID_READ: [], AXI_ID_EXPORT: []}
        self.responses = {AXI_ID_CPL: [], AXI_ID_READ: [], AXI_ID_EXPORT: []}

    def sample(self):
        if self.bench.in_reset:
            return
        if self.aw["valid"].get() and self.aw["ready"].get():
            awid, addr, length, size = (self.aw[name].get() for name in ("id", "addr", "len", "size"))
            if awid == AXI_ID_EXPORT:
                if length != 0 or size != SIZE_EXPORT:
                    self.fail(f"export write with awlen {length} awsize {size}")
                if not self.export.contains(addr) or addr % RECORD_BYTES:
                    self.fail(f"export write at {addr:#x}, outside the export ring or unaligned")
            elif awid == AXI_ID_CPL:
                if length != 0 or size != SIZE_CPL:
                    self.fail(f"completion write with awlen {length} awsize {size}")
            elif awid == AXI_ID_READ:
                if length != 1 or size != SIZE_READ:
                    self.fail(f"read-back write with awlen {length} awsize {size}")
            else:
                self.fail(f"write with awid {awid}, which this build never issues")
            self.issued[awid].append(self.cycle)
        if self.b["valid"].get() and self.b["ready"].get():
            bid = self.b["id"].get()
            if bid in self.responses:
                self.responses[bid].append(self.cycle)
