from collections import deque
from dataclasses import dataclass

from dv.model import regs as regmap

from .axil import RegAccess
from .bench import Agent

CMD_BYTES = 64
CPL_BYTES = 16
OPCODE_OVF_MASK = 0x04
OPCODE_FLUSH = 0x08
OPCODE_FENCE = 0x06
STATUS_COUNT_ERROR = 0x12
PHASE_BIT = 0x80
WRITTEN = "written"
LOST = "lost"
QUIET_CYCLES = 2


@dataclass
class Entry:
    raw: bytes
    seq: int
    cmd_id: int
    opcode: int
    tokens: int
    error_beats: tuple = ()
    index: int = -1
    doorbell: int = -1


@dataclass
class Expected:
    completion: object
    seq: int
    position: object = None
    submitted: int = -1
    issued: int = -1
    written: int = -1
    completed: int = -1
    # ring index, cycle of the write response, and for a write answered with an error the entry as sent
    # and the host memory it left unchanged
    index: int = -1
    response: int = -1
    write_failed: bool = False
    sent: bytes = b""
    kept: bytes = b""
    # what the host made of the entry by its phase, the phase it found, and the phase it wrote back
    judged: str = ""
    found_phase: int = -1
    phase_written: int = -1

    @property
    def opcode(self):
        return self.completion.opcode

    @property
    def status(self):
        return self.completion.status

    @property
    def cmd_id(self):
        return self.completion.cmd_id

    @property
    def fence(self):
        return self.opcode == OPCODE_FENCE and self.status == 0


# The host's reads of a ring's producer index, through its owner's register master, which a suite may
# replace. A read is posted once the port has been idle for two cycles, so that it does not land between
# the back-to-back accesses of a test and shift the cycles that the test reasons about, or after
# `patience` cycles of waiting for such a gap.
class TailReader:
    def __init__(self, owner, offset, interval=1, patience=512):
        self.owner = owner
        self.offset = offset
        self.interval = interval
        self.patience = patience
        self.reset()

    def reset(self):
        self.access = None
        self.value = 0
        self.quiet = 0
        self.last = None
        self.blocked_since = None

    # the finished read, if any, and the next one posted when `wanted`
    def step(self, cycle, wanted):
        regs = self.owner.regs
        busy = getattr(regs, "busy", None)
        if busy is None:
            busy = regs.current is not None or bool(regs.queue)
        self.quiet = 0 if busy else self.quiet + 1
        done = None
        if self.access is not None:
            if not self.access.done.is_set():
                return None
            done, self.access = self.access, None
            if done.resp != 0:
                done = None
        due = wanted and (self.last is None or cycle - self.last >= self.interval)
        if not due:
            self.blocked_since = None
            return done
        if self.blocked_since is None:
            self.blocked_since = cycle
        if self.quiet >= QUIET_CYCLES or cycle - self.blocked_since >= self.patience:
            self.access = regs.post(RegAccess(False, self.offset))
            self.last = cycle
            self.blocked_since = None
        return done


def with_phase(entry, phase):
    entry = bytearray(entry)
    entry[3] = entry[3] & ~PHASE_BIT | phase << 7
    return bytes(entry)


# Every entry goes through the model in ring order, which gives the completions it resolves and the
# tokens it adds. The host takes completions as a driver must when writes can fail: it reads CPL_TAIL
# and then only the entries below it, takes an entry with this pass's phase as written and one with the
# old phase as lost, and writes this pass's phase into a lost entry before it moves on. What the bus
# monitor saw of each write then checks that judgement.
class RingDriver(Agent):
    def __init__(self, bench, regs, mem, ledger, host_model, cmd_base=0x10000, cmd_log2=6,
                 cpl_base=0x40000, cpl_log2=8, head_batch=4, inject_en=False):
        super().__init__(bench)
        self.regs = regs
        self.mem = mem
        self.tail_reader = TailReader(self, regmap.CPL_TAIL)
        self.ledger = ledger
        self.host_model = host_model
        self.cmd_base = cmd_base
        self.cmd_log2 = cmd_log2
        self.cpl_base = cpl_base
        self.cpl_log2 = cpl_log2
        self.head_batch = head_batch
        self.inject_en = inject_en
        self.hold_cpl_head = False
        self.hold_doorbell = False
        self.strict_status = True
        self.status_mismatches = []
        self.next_id = 1
        self.seq = 0
        self.history = []
        self.on_complete = None
        # a bench that models the flow counters takes the counts of every flush completion
        self.on_counts = None
        self.on_written = None
        self.on_submit = None
        self.enabled = False
        self._reset_state()
        mem.read_checks.append(self._check_fetch)
        mem.write_hooks.append(self._check_cpl_write)
        mem.response_hooks.append(self._cpl_response)

    def _reset_state(self):
        self.pending = deque()
        self.inflight = deque()
        self.expected = deque()
        self.tail = 0
        self.doorbelled = 0
        self.cpl_head = 0
        self.cpl_phase = 1
        self.cpl_head_reg = 0
        self.cpl_write_index = 0
        self.doorbell_access = None
        self.head_access = None
        self.cmd_head = 0
        self.cmd_head_access = None
        self.consumed_since_head = 0
        self.completed = 0
        self.written = 0
        self.lost = 0
        self.awaiting = deque()
        self.tail_reader.reset()

    @property
    def cmd_size(self):
        return 1 << self.cmd_log2

    @property
    def cpl_size(self):
        return 1 << self.cpl_log2

    # configuration

    def configure_accesses(self, start=0):
        ctrl = regmap.CTRL_ENABLE | (regmap.CTRL_INJECT_EN if self.inject_en else 0)
        writes = [
            (regmap.CMD_BASE_LO, self.cmd_base & 0xFFFFFFFF),
            (regmap.CMD_BASE_HI, self.cmd_base >> 32),
            (regmap.CMD_SIZE, self.cmd_log2),
            (regmap.CPL_BASE_LO, self.cpl_base & 0xFFFFFFFF),
            (regmap.CPL_BASE_HI, self.cpl_base >> 32),
            (regmap.CPL_SIZE, self.cpl_log2),
            (regmap.CTRL, ctrl),
        ]
        return [RegAccess(True, addr, data, start=start) for addr, data in writes]

    def prepare(self):
        self._reset_state()
        self.mem.write(self.cpl_base, bytes(self.cpl_size * CPL_BYTES))
        self.mem.write(self.cmd_base, bytes(self.cmd_size * CMD_BYTES))
        for index in range(self.cmd_size):
            self.mem.set_read_error(self.cmd_base + index * CMD_BYTES)

    async def configure(self, start=0):
        self.prepare()
        accesses = [self.regs.post(access) for access in self.configure_accesses(start)]
        for access in accesses:
            await access.done.wait()
            if access.resp != 0:
                self.fail(f"register write {access.addr:#x} answered {access.resp}")
        self.enabled = True

    def on_reset(self):
        self._reset_state()
        self.enabled = False

    # submission

    # error_beats names the beats of the entry's fetch (0, 1) that the host memory answers with SLVERR
    def submit(self, raw, keep_id=False, error_beats=()):
        raw = bytearray(raw)
        if len(raw) != CMD_BYTES:
            self.fail(f"command of {len(raw)} bytes")
        if not keep_id and raw[0] != OPCODE_OVF_MASK:
            raw[2] = self.next_id & 0xFF
            raw[3] = self.next_id >> 8
            self.next_id = (self.next_id + 1) & 0xFFFF
        raw = bytes(raw)
        completions, tokens, positions = self.host_model.submit(raw, bus_error=bool(error_beats))
        entry = Entry(raw, self.seq, raw[2] | raw[3] << 8, raw[0], tokens, tuple(error_beats))
        self.seq += 1
        self.pending.append(entry)
        for completion, position in zip(completions, positions):
            expected = Expected(completion, entry.seq, position, self.bench.cycle)
            self.expected.append(expected)
            self.history.append(expected)
        if self.on_submit is not None:
            self.on_submit(entry, completions, positions)
        return entry

    @property
    def outstanding(self):
        return len(self.pending) + len(self.inflight)

    @property
    def idle(self):
        return not self.pending and not self.inflight and not self.expected

    def expected_tokens(self):
        return self.host_model.tokens

    def statuses(self):
        return [expected.status for expected in self.history]

    def sample(self):
        if not self.enabled or self.bench.in_reset:
            return
        self._read_cpl_tail()
        self._take_completions()
        self._write_commands()
        self._ring_doorbell()
        self._update_cpl_head()

    # the host may reuse an entry once CMD_HEAD has passed it, so CMD_HEAD is read whenever the ring is full
    def _ring_room(self):
        return self.cmd_size - 1 - (self.tail - self.cmd_head) % self.cmd_size

    def _read_cmd_head(self):
        access = self.cmd_head_access
        if access is not None:
            if not access.done.is_set():
                return
            self.cmd_head_access = None
            head = access.data & regmap.INDEX_MASK
            if (head - self.cmd_head) % self.cmd_size > (self.tail - self.cmd_head) % self.cmd_size:
                self.fail(f"CMD_HEAD reads {head:#x}, outside the entries from {self.cmd_head:#x} to the tail "
                          f"{self.tail:#x}")
            self.cmd_head = head
        if self.pending and not self._ring_room():
            self.cmd_head_access = self.regs.post(RegAccess(False, regmap.CMD_HEAD))

    def _write_commands(self):
        self._read_cmd_head()
        while self.pending and self._ring_room():
            entry = self.pending.popleft()
            entry.index = self.tail
            addr = self.cmd_base + self.tail * CMD_BYTES
            self.mem.write(addr, entry.raw)
            self.mem.set_read_error(addr, entry.error_beats)
            self.tail = (self.tail + 1) % self.cmd_size
            self.inflight.append(entry)

    def _ring_doorbell(self):
        if self.doorbell_access is not None:
            if not self.doorbell_access.done.is_set():
                return
            self.doorbell_access = None
        if self.hold_doorbell or self.doorbelled == self.tail:
            return
        self.mark_doorbell()
        self.doorbell_access = self.regs.post(RegAccess(True, regmap.CMD_TAIL, self.tail))

    # a test that writes CMD_TAIL itself calls this just before, so that the ledger sees the doorbell
    def mark_doorbell(self):
        tokens = 0
        for entry in reversed(self.inflight):
            if entry.doorbell >= 0:
                break
            entry.doorbell = self.bench.cycle
            tokens += entry.tokens
        self.ledger.doorbell(self.bench.cycle, tokens)
        self.doorbelled = self.tail

    def _update_cpl_head(self):
        if self.head_access is not None:
            if not self.head_access.done.is_set():
                return
            self.cpl_head_reg = self.head_access.data
            self.head_access = None
        if self.hold_cpl_head or self.consumed_since_head == 0:
            return
        if self.consumed_since_head >= self.head_batch or not self.expected:
            self.consumed_since_head = 0
            self.head_access = self.regs.post(RegAccess(True, regmap.CPL_HEAD, self.cpl_head))

    # completions

    def _read_cpl_tail(self):
        access = self.tail_reader.step(self.cycle, bool(self.expected))
        if access is None:
            return
        tail = access.data & regmap.INDEX_MASK
        ahead = (tail - self.cpl_head) % self.cpl_size
        if ahead > len(self.expected):
            self.fail(f"CPL_TAIL reads {tail:#x}, {ahead} entries past the host head {self.cpl_head:#x}, but only "
                      f"{len(self.expected)} completions are due")
        for offset in range(ahead):
            expected = self.expected[offset]
            if expected.response < 0:
                self.fail(f"CPL_TAIL reads {tail:#x}, past completion {(self.cpl_head + offset) % self.cpl_size} "
                          f"for command {expected.cmd_id:#06x}, whose write has had no response")
        self.tail_reader.value = tail

    def _take_completions(self):
        while self.cpl_head != self.tail_reader.value:
            expected = self.expected.popleft()
            addr = self.cpl_base + self.cpl_head * CPL_BYTES
            entry = bytes(self.mem.read(addr, CPL_BYTES))
            where = f"completion {self.cpl_head} for command {expected.cmd_id:#06x}"
            expected.found_phase = entry[3] >> 7
            if expected.found_phase == self.cpl_phase:
                if expected.write_failed:
                    self.fail(f"{where}: shows the phase of this pass below CPL_TAIL, but its write was answered "
                              f"with an error, so the host took an old entry for a new one")
                expected.judged = WRITTEN
                self._check_entry(expected, entry)
            else:
                if not expected.write_failed:
                    self.fail(f"{where}: shows the old phase below CPL_TAIL, but its write was answered OKAY")
                if entry != expected.kept:
                    self.fail(f"{where}: its write failed, but host memory changed from {expected.kept.hex()} to "
                              f"{entry.hex()}")
                expected.judged = LOST
                self._check_entry(expected, expected.sent)
                self.mem.write(addr, with_phase(entry, self.cpl_phase))
                expected.phase_written = self.cpl_phase
                self.lost += 1
            self._consume(expected)

    def _check_entry(self, expected, entry):
        dw0 = int.from_bytes(entry[0:4], "little")
        cmd_id = dw0 & 0xFFFF
        status = (dw0 >> 16) & 0xFF
        opcode = (dw0 >> 24) & 0x7F
        where = f"completion {self.cpl_head} for command {expected.cmd_id:#06x}"
        if (dw0 >> 31) != self.cpl_phase:
            self.fail(f"{where}: phase {dw0 >> 31}, expected {self.cpl_phase}")
        if cmd_id != expected.cmd_id:
            self.fail(f"{where}: command id {cmd_id:#06x}, completions out of ring order")
        if opcode != expected.opcode:
            self.fail(f"{where}: opcode {opcode:#x}, command opcode {expected.opcode:#x}")
        if status != expected.status:
            message = f"{where}: status {status:#04x}, expected {expected.status:#04x}"
            if self.strict_status:
                self.fail(message)
            self.status_mismatches.append(message)
        if self.on_counts is not None and opcode == OPCODE_FLUSH and status == 0:
            self.on_counts(expected, entry)
        elif any(entry[4:]) and not (opcode == OPCODE_FLUSH and status == STATUS_COUNT_ERROR):
            self.fail(f"{where}: packets and bytes fields are not zero")

    def _consume(self, expected):
        expected.completed = self.bench.cycle
        self.completed += 1
        while self.inflight and self.inflight[0].seq <= expected.seq:
            self.inflight.popleft()
        self.cpl_head = (self.cpl_head + 1) % self.cpl_size
        if self.cpl_head == 0:
            self.cpl_phase ^= 1
        self.consumed_since_head += 1
        if self.on_complete is not None:
            self.on_complete(expected)

    def _cpl_response(self, awid, addr, resp, cycle):
        offset = addr - self.cpl_base
        if offset < 0 or offset >= self.cpl_size * CPL_BYTES:
            return
        if not self.awaiting:
            self.fail(f"write response for {addr:#x} with no completion write waiting for it")
        expected = self.awaiting.popleft()
        if offset // CPL_BYTES != expected.index:
            self.fail(f"write response for completion {offset // CPL_BYTES}, completion {expected.index} was "
                      f"written first")
        expected.response = cycle

    def _check_fetch(self, addr, length):
        end = self.cmd_base + self.cmd_size * CMD_BYTES
        if not self.enabled:
            self.fail(f"command fetch at {addr:#x} before the ring was enabled")
        if addr < self.cmd_base or addr + length > end:
            self.fail(f"fetch {addr:#x}+{length} outside the command ring")

    def _check_cpl_write(self, addr, strb, raw):
        offset = addr - self.cpl_base
        if offset < 0 or offset >= self.cpl_size * CPL_BYTES:
            self.fail(f"write at {addr:#x} outside the completion ring")
        lane = offset % 32
        index = (offset - lane) // CPL_BYTES
        ones = bin(strb).count("1")
        low = (strb & -strb).bit_length() - 1
        if ones != CPL_BYTES or low % CPL_BYTES or strb != ((1 << CPL_BYTES) - 1) << low:
            self.fail(f"completion write with strobe {strb:#010x}")
        index += low // CPL_BYTES
        if index != self.cpl_write_index:
            self.fail(f"completion written at index {index}, expected {self.cpl_write_index}")
        if (index + 1) % self.cpl_size == self.cpl_head_reg:
            self.fail(f"completion written at index {index} while the ring was full "
                      f"(CPL_HEAD {self.cpl_head_reg})")
        self.cpl_write_index = (self.cpl_write_index + 1) % self.cpl_size

        # writes come in ring order, and those not yet polled are still at the front of `expected`
        waiting = self.written - self.completed
        if waiting >= len(self.expected):
            self.fail(f"completion written at index {index} with no command waiting for it")
        expected = self.expected[waiting]
        expected.issued = self.mem.write_issued
        expected.written = self.bench.cycle
        expected.index = index
        slot = addr + low
        expected.sent = raw[low:low + CPL_BYTES]
        expected.write_failed = self.mem.write_response != 0
        if expected.write_failed:
            expected.kept = bytes(self.mem.read(slot, CPL_BYTES))
        self.awaiting.append(expected)
        self.written += 1
        if self.on_written is not None:
            self.on_written(expected)
