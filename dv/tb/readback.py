from collections import Counter
from dataclasses import dataclass, field, replace

from cocotb_coverage.coverage import CoverPoint

from dv.model.commands import CmdStatus, Opcode, read
from dv.model.host_writes import read_status
from dv.model.readback import READ_ENTRIES, counter_problems, expect_read, read_size
from dv.model.stats import flush_positions
from dv.model.validate import READ_LEVEL_COUNTER, READ_LEVEL_LEAF, READ_LEVEL_MAP, READ_LEVEL_OVERFLOW

from .bench import Agent
from .export_ring import AXI_ID_READ, SIZE_READ

BEAT_BYTES = 32
BURST_BYTES = 64
FULL_STROBE = (1 << BEAT_BYTES) - 1
TABLES = {0: "root", READ_LEVEL_COUNTER: "counter", READ_LEVEL_LEAF: "leaf", READ_LEVEL_MAP: "map",
          READ_LEVEL_OVERFLOW: "overflow"}


@CoverPoint("read.table", xf=lambda level, outcome, found: TABLES.get(level, "node"),
            bins=["root", "node", "leaf", "counter", "map", "overflow"])
@CoverPoint("read.outcome", xf=lambda level, outcome, found: outcome, bins=["ok", "bus_error"])
@CoverPoint("read.class", xf=lambda level, outcome, found: found, bins=[0, 1, 2])
def sample_read(level, outcome, found):
    pass


@dataclass
class ReadRecord:
    command: object
    expected: object
    address: int
    size: int
    error_offsets: tuple = ()
    bursts: dict = field(default_factory=dict)
    responses: dict = field(default_factory=dict)
    data: bytes = b""
    submitted: int = -1
    done: bool = False
    abandoned: bool = False

    @property
    def level(self):
        return self.command.level

    @property
    def lane(self):
        return self.command.lane

    # validated reads write, whatever the response
    @property
    def writes(self):
        return self.expected.status == CmdStatus.OK or bool(self.error_offsets)

    def name(self):
        return (f"READ {self.expected.cmd_id:#06x} of lane {self.lane} tree {self.command.tree} level "
                f"{self.level} row {self.command.row} slot {self.command.slot}")


# Host buffers of READ commands. Every read gets a buffer of its own, so each data write is matched to its
# command by address. The checks of a read run when the host finds its completion, and those of counter
# reads once the test has all its results, because keys ahead of a read may still be in a stalled output.
class ReadBuffers(Agent):
    def __init__(self, env, base=0x100000, count=512, stride=256):
        super().__init__(env.bench)
        self.env = env
        self.base = base
        self.count = count
        self.stride = stride
        self.records = []
        self.by_buffer = {}
        self.next_buffer = 0
        self.events = Counter()
        self.first_reads = {}
        self.checked = Counter()
        self.counter_reads = []
        self.results = [[], []]
        # with the scrubber on, a row with a single error may read corrected, and from then on only so
        self.scrubbing = False
        self.scrubbed = set()

        mem = env.mem
        mem.burst_hooks.append(self._burst)
        mem.response_hooks.append(self._response)
        self._route_completion_checks()
        ring = env.ring
        previous = ring.on_complete

        def on_complete(expected):
            if previous is not None:
                previous(expected)
            self._completed(expected)

        ring.on_complete = on_complete
        for board, kept in zip(env.scoreboards, self.results):
            board.kept = kept
        env.bench.add(self)

    # buffer writes bypass the completion check
    def _route_completion_checks(self):
        ring = self.env.ring
        original = ring._check_cpl_write

        def route(addr, strb, raw):
            if not self.contains(addr):
                original(addr, strb, raw)

        hooks = self.env.mem.write_hooks
        for index, hook in enumerate(hooks):
            if hook == original:
                hooks[index] = route
        ring._check_cpl_write = route

    def contains(self, addr):
        return self.base <= addr < self.base + self.count * self.stride

    # reads in flight are abandoned, and a write to their buffers after the reset fails as unnamed
    def on_reset(self):
        for record in self.records:
            if not record.done:
                record.done = record.abandoned = True
        self.by_buffer.clear()
        self.scrubbed.clear()
        self.counter_reads.clear()
        for kept in self.results:
            kept.clear()

    # submission

    def _buffer(self, odd):
        index = self.next_buffer % self.count
        self.next_buffer += 1
        old = self.by_buffer.get(index)
        if old is not None and not old.done:
            self.fail(f"all {self.count} read buffers in use")
        return index, self.base + index * self.stride + (BURST_BYTES if odd else 0)

    def command(self, tree, level, row, slot=0, lane=0, write_error=(), odd=False, chain=0):
        """Submit a READ with a buffer of its own. `write_error` names the 64-byte parts (0, 1) of the data
        write that the host answers with SLVERR, and the READ must then complete with BUS_ERROR."""
        index, address = self._buffer(odd)
        command = read(tree, level, row, slot, lane, address)
        command.chain = chain
        return self._submit(index, command, write_error)

    def submit_command(self, command, write_error=()):
        """Submit a READ built by the test, its address replaced by a buffer of its own. Address bits [5:0]
        are kept, so that a misaligned address stays misaligned."""
        index, address = self._buffer(False)
        low = command.payload[0] & (BURST_BYTES - 1)
        command = replace(command, payload=(address | low).to_bytes(8, "little") + command.payload[8:])
        return self._submit(index, command, write_error)

    def _submit(self, index, command, write_error):
        env = self.env
        history = len(env.ring.history)
        entry = env.submit([command])[0]
        command = replace(command, cmd_id=entry.cmd_id)
        if len(env.ring.history) == history:
            self.fail(f"no completion resolved for READ {entry.cmd_id:#06x}")
        expected = env.ring.history[-1]
        if expected.cmd_id != entry.cmd_id or expected.opcode != Opcode.READ:
            self.fail(f"the last completion resolved is {expected.completion}, not READ {entry.cmd_id:#06x}")
        address = int.from_bytes(command.payload[0:8], "little")
        size = read_size(command.level)
        offsets = tuple(part * BURST_BYTES for part in write_error)
        if offsets and expected.status == CmdStatus.OK:
            for offset in offsets:
                env.mem.write_errors.add(address + offset)
            expected.completion = replace(expected.completion, status=int(CmdStatus.BUS_ERROR))
        record = ReadRecord(command, expected, address, size, offsets, submitted=self.cycle)
        self.by_buffer[index] = record
        self.records.append(record)
        env.mem.write(address, bytes(size))
        return record

    # AXI4 master

    def _record_of(self, addr):
        index = (addr - self.base) // self.stride
        record = self.by_buffer.get(index)
        if record is None or not record.address <= addr < record.address + record.size:
            self.fail(f"write at {addr:#x} into a read buffer that no READ names")
        return record

    def _burst(self, burst, beats):
        if not self.contains(burst.addr):
            if burst.awid == AXI_ID_READ:
                self.fail(f"write with the read-back ID at {burst.addr:#x}, outside every read buffer")
            return
        record = self._record_of(burst.addr)
        offset = burst.addr - record.address
        where = f"{record.name()}: burst at offset {offset}"
        if not record.writes:
            self.fail(f"{where}, but the READ completes with {CmdStatus(record.expected.status).name}")
        if burst.awid != AXI_ID_READ:
            self.fail(f"{where} with ID {burst.awid}, read-back data uses ID {AXI_ID_READ}")
        if burst.beats != 2 or burst.size != SIZE_READ:
            self.fail(f"{where} of {burst.beats} beats of size {burst.size}, expected 2 beats of size {SIZE_READ}")
        if offset % BURST_BYTES or offset >= record.size:
            self.fail(f"{where}, expected bursts at offsets {list(range(0, record.size, BURST_BYTES))}")
        if offset in record.bursts:
            self.fail(f"{where} written twice")
        if record.done:
            self.fail(f"{where} after the READ had completed")
        strobes = [strb for _, strb, _ in beats]
        if any(strb != FULL_STROBE for strb in strobes):
            self.fail(f"{where} with strobes {[hex(strb) for strb in strobes]}, every strobe must be set")
        raw = b"".join(data.to_bytes(BEAT_BYTES, "little") for data, _, _ in beats)
        record.bursts[offset] = (raw, self.cycle)

        # a burst failed by a rule of the host memory rather than named at submission
        if self.env.mem.write_response != 0 and offset not in record.error_offsets:
            record.error_offsets += (offset,)
            status = read_status(record.expected.status, [True])
            record.expected.completion = replace(record.expected.completion, status=status)
        waiting = [r for r in self.records if r.bursts and not r.done and len(r.responses) < r.size // BURST_BYTES]
        if len(waiting) > READ_ENTRIES:
            self.fail(f"{where}: {len(waiting)} reads write their data at once, at most {READ_ENTRIES} are "
                      f"outstanding")

    def _response(self, awid, addr, resp, cycle):
        if not self.contains(addr):
            return
        record = self._record_of(addr)
        record.responses[addr - record.address] = (resp, cycle)

    # completions

    def _completed(self, expected):
        if expected.opcode != Opcode.READ:
            return
        record = next((r for r in self.records if r.expected is expected), None)
        if record is None:
            return
        record.done = True
        where = record.name()
        if not record.writes:
            if record.bursts:
                self.fail(f"{where} was rejected with {CmdStatus(expected.status).name} but wrote its buffer")
            return

        # every part is written, also after an error response to an earlier one
        offsets = sorted(record.bursts)
        if offsets != list(range(0, record.size, BURST_BYTES)):
            self.fail(f"{where} completed with data parts {offsets} written")
        for offset in offsets:
            if offset not in record.responses:
                self.fail(f"{where} completed before the response to its data write at offset {offset}")
            _, cycle = record.responses[offset]
            if cycle >= expected.issued:
                self.fail(f"{where}: completion write issued in cycle {expected.issued}, but the data write at "
                          f"offset {offset} was answered only in cycle {cycle}")
        if record.error_offsets:
            self.checked["bus error"] += 1
            sample_read(record.level, "bus_error", None)
            return

        record.data = b"".join(record.bursts[offset][0] for offset in offsets)
        sample_read(record.level, "ok", int.from_bytes(record.data[-4:], "little") & 3)
        model = self.env.host.model
        token = model.tokens[expected.position]
        if token.op != Opcode.READ or token.cmd_id != expected.cmd_id:
            self.fail(f"{where}: token {expected.position} of the model is {token}")
        if record.level == READ_LEVEL_COUNTER:
            self.counter_reads.append(record)
            return
        answer = expect_read(model.state_at(expected.position, record.lane), token)
        row = (record.lane, token.tree, token.level, token.row, token.slot, answer.data)
        if self.scrubbing and answer.scrubbed is not None and record.data == answer.scrubbed:
            self.scrubbed.add(row)
            self.checked["scrubbed"] += 1
            return
        problems = answer.problems(record.data)
        if problems:
            self.fail(f"{where} at token {expected.position}: " + "; ".join(problems))
        if row in self.scrubbed:
            self.fail(f"{where} at token {expected.position}: the single error is back after a read found the "
                      f"row corrected in this lane")
        if answer.event is not None:
            self.events[answer.event] += 1
            self.first_reads.setdefault(answer.event, record)
        self.checked[record.level] += 1

    # lane counts ahead of a token
    def lane_counts(self, lane, flow, position, flushes):
        last = max((index for index in flushes.get(flow, []) if index < position), default=-1)
        packets = total_bytes = 0
        for record, res in self.results[lane]:
            if res.status == 1 and res.flow == flow and last < res.stamp <= position:
                packets += 1
                total_bytes += record.length
        return packets, total_bytes

    def check_counters(self):
        """Counter reads against the results of their lane. Call once every key ahead of them has its
        result and the sweep has been off since the flow was last flushed."""
        for board in self.env.scoreboards:
            board.check_answers()
        flushes = flush_positions(self.env.host.model.tokens)
        for record in self.counter_reads:
            position = record.expected.position
            packets, total_bytes = self.lane_counts(record.lane, record.command.row, position, flushes)
            problems = counter_problems(record.data, packets, total_bytes)
            if problems:
                self.fail(f"{record.name()} at token {position}: " + "; ".join(problems))
            self.checked[READ_LEVEL_COUNTER] += 1
        self.counter_reads.clear()

    def clear_events(self):
        self.events.clear()
        self.first_reads.clear()

    def outstanding(self):
        return [record for record in self.records if not record.done]

    def summary(self):
        return ", ".join(f"{kind}: {count}" for kind, count in sorted(self.checked.items(), key=str))

