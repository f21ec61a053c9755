import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dv.unit.common import CheckError, reset, read, start_clock

ENTRY_BYTES = 16
ID_CPL = 1
OP_FENCE = 0x06
OP_READ = 0x07
OP_FLUSH = 0x08
OPCODES = [op for op in range(0x80) if op not in (OP_FENCE, OP_READ, OP_FLUSH)]
STATUSES = list(range(0x13))
ST_OK = 0x00
ST_BUS_ERROR = 0x11
ST_COUNT_ERROR = 0x12
TOKEN_FENCE = 4
TOKEN_FLUSH = 6
CPL_ENTRIES = 128
WATCHDOG_CYCLES = 3000
SEED_OFFSET = 1000 * (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1)


def entry_of(record, phase):
    cmd_id, status, opcode = record[:3]
    packets, count_bytes = record[3:] if len(record) > 3 else (0, 0)
    return cmd_id | (status << 16) | (opcode << 24) | (phase << 31) | (packets << 32) | (count_bytes << 64)


class CompletionBench:
    """Pushes completion records faster than the host consumes them, with a write slave behind the writer."""

    def __init__(self, dut, seed, base, size_log2, latency):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.base = base
        self.size = 1 << size_log2
        self.size_log2 = size_log2
        self.latency = latency
        self.memory = {}
        self.records = []
        self.written = 0
        self.consumed = 0
        self.responded = 0
        self.written_pulses = 0
        self.peak_unconsumed = 0
        self.addresses = deque()
        self.data = deque()
        self.responses = deque()
        self.cycle = 0
        self.read_rate = 0.0
        self.pair_rate = 0.0
        self.read_delay = (1, 1)
        self.reads_due = []
        self.reads_done = set()
        self.reads = 0
        self.read_errors = 0
        self.pairs = 0
        self.accepted_pulses = 0
        self.barrier_rate = 0.0
        self.barrier_delay = (1, 1)
        self.barrier_open = None
        self.barrier_events = []
        self.barrier_due = {}
        self.barriers = 0
        self.barrier_done_pulses = 0
        # responses draw from their own generator, so that the other traffic does not depend on the error rate
        self.error_rng = random.Random(seed + SEED_OFFSET + 500)
        self.error_rate = 0.0
        self.error_due = None
        self.error_pulses = 0
        self.error_responses = 0

    async def start(self):
        dut = self.dut
        dut.cpl_base.value = self.base
        dut.cpl_size_log2.value = self.size_log2
        dut.cpl_head.value = 0
        dut.cpl_valid.value = 0
        dut.cpl_cmd_id.value = 0
        dut.cpl_status.value = 0
        dut.cpl_opcode.value = 0
        dut.cpl_pair.value = 0
        dut.read_done_valid.value = 0
        dut.read_done_tag.value = 0
        dut.read_done_error.value = 0
        dut.release_valid.value = 0
        dut.release_op.value = TOKEN_FENCE
        dut.flush_done_valid.value = 0
        dut.flush_error.value = 0
        dut.flush_packets.value = 0
        dut.flush_bytes.value = 0
        dut.awready.value = 0
        dut.wready.value = 0
        dut.bid.value = ID_CPL
        dut.bresp.value = 0
        dut.bvalid.value = 0
        await start_clock(dut)
        await reset(dut)

    def phase_of(self, number):
        return int((number // self.size) % 2 == 0)

    # write slave
    def take_address(self):
        dut = self.dut
        address = read(dut.awaddr)
        if read(dut.awid) != ID_CPL or read(dut.awlen) != 0 or read(dut.awsize) != 4 or read(dut.awburst) != 1:
            raise CheckError(f"completion write at {address:#x} has id {read(dut.awid)}, len {read(dut.awlen)}, "
                             f"size {read(dut.awsize)}, burst {read(dut.awburst)}")
        self.addresses.append(address)

    def take_data(self):
        dut = self.dut
        if not read(dut.wlast):
            raise CheckError("completion write beat without wlast")
        self.data.append((read(dut.wdata), read(dut.wstrb)))

    def land(self):
        while self.addresses and self.data:
            address = self.addresses.popleft()
            data, strobes = self.data.popleft()
            number = self.written
            index = number % self.size
            expected_address = self.base + index * ENTRY_BYTES
            if address != expected_address:
                raise CheckError(f"completion {number} written at {address:#x}, expected {expected_address:#x}")
            if number >= len(self.records):
                raise CheckError(f"completion {number} written, only {len(self.records)} pushed")
            if self.records[number][2] == OP_READ and self.records[number][1] in (ST_OK, ST_BUS_ERROR) \
                    and number not in self.reads_done:
                raise CheckError(f"read completion {number} written before its read-back answered")
            if self.barrier_due.get(number, 0):
                raise CheckError(f"fence or flush completion {number} written with {self.barrier_due[number]} "
                                 f"releases or counts still due")

            # full when one more entry would make CPL_TAIL equal CPL_HEAD
            unconsumed = number - self.consumed
            if unconsumed > self.size - 2:
                raise CheckError(f"completion {number} written to entry {index} with the host at "
                                 f"{self.consumed % self.size}, the ring is full")
            self.peak_unconsumed = max(self.peak_unconsumed, unconsumed + 1)

            low = address & ENTRY_BYTES
            expected_strobes = 0xFFFF0000 if low else 0x0000FFFF
            if strobes != expected_strobes:
                raise CheckError(f"completion {number} at {address:#x} has strobes {strobes:#010x}")
            expected = entry_of(self.records[number], self.phase_of(number))
            halves = (data & ((1 << 128) - 1), data >> 128)
            if halves != (expected, expected):
                raise CheckError(f"completion {number} has data {data:#066x}, expected {expected:#034x} in both halves")

            self.memory[index] = halves[1 if low else 0]
            self.written += 1
            self.responses.append(self.cycle + self.latency)

    def drive_response(self):
        """Answer the oldest due write, SLVERR or DECERR at the error rate and OKAY or EXOKAY otherwise."""
        dut = self.dut
        self.error_due = None
        if self.responses and self.responses[0] <= self.cycle:
            self.responses.popleft()
            error = self.error_rng.random() < self.error_rate
            dut.bvalid.value = 1
            dut.bresp.value = self.error_rng.choice((2, 3) if error else (0, 1))
            if error:
                self.error_due = self.responded % self.size
                self.error_responses += 1
            self.responded += 1
        else:
            dut.bvalid.value = 0
            dut.bresp.value = self.error_rng.choice((0, 2))

    def check_write_error(self):
        """An error response shows as cpl_write_error one cycle later, with the ring index of its entry."""
        dut = self.dut
        error = read(dut.cpl_write_error)
        if error != (self.error_due is not None):
            raise CheckError(f"cpl_write_error is {error} in cycle {self.cycle}, expected an error for entry "
                             f"{self.error_due}")
        if error and read(dut.cpl_write_error_index) != self.error_due:
            raise CheckError(f"cpl_write_error_index is {read(dut.cpl_write_error_index)}, expected "
                             f"{self.error_due}")
        self.error_pulses += error

    def drive_read_done(self):
        """Answer one due read per cycle, in the random order that the delays give."""
        dut = self.dut
        due = [entry for entry in self.reads_due if entry[0] <= self.cycle]
        if not due:
            dut.read_done_valid.value = 0
            return
        entry = self.rng.choice(due)
        self.reads_due.remove(entry)
        _, number, error = entry
        dut.read_done_valid.value = 1
        dut.read_done_tag.value = number % CPL_ENTRIES
        dut.read_done_error.value = int(error)
        self.reads_done.add(number)

    def drive_barrier_events(self):
        """Lane releases and flush counts of the open fence or flush, each in its own due cycle."""
        dut = self.dut
        release = [0, 0]
        flush = None
        for event in [event for event in self.barrier_events if event[0] <= self.cycle]:
            _, number, kind, value = event
            if kind == "release" and not release[value]:
                release[value] = 1
            elif kind == "flush" and flush is None:
                flush = value
            else:
                continue
            self.barrier_events.remove(event)
            self.barrier_due[number] -= 1
        dut.release_valid.value = release[0] | release[1] << 1
        dut.flush_done_valid.value = int(flush is not None)
        if flush is not None:
            dut.flush_error.value, dut.flush_packets.value, dut.flush_bytes.value = flush

    def next_barrier(self, number):
        """A fence or flush whose releases and counts come at random, before or after it reaches the head."""
        flush = self.rng.random() < 0.5
        low, high = self.barrier_delay
        events = [(self.cycle + self.rng.randint(low, high), number, "release", lane) for lane in (0, 1)]
        packets, count_bytes, error = 0, 0, False
        if flush:
            packets, count_bytes = self.rng.getrandbits(32), self.rng.getrandbits(64)
            error = self.rng.random() < 0.3
            events.append((self.cycle + self.rng.randint(low, high), number, "flush", (int(error), packets,
                                                                                         count_bytes)))
        self.barrier_events += events
        self.barrier_due[number] = len(events)
        self.barrier_open = number
        self.barriers += 1
        self.dut.release_op.value = TOKEN_FLUSH if flush else TOKEN_FENCE
        record = (self.rng.getrandbits(16), ST_OK, OP_FLUSH if flush else OP_FENCE)
        final = (record[0], ST_COUNT_ERROR if error else ST_OK, record[2], packets, count_bytes)
        return record, final

    def next_record(self):
        """A random record, or a read whose final status depends on its read-back answer."""
        number = len(self.records)
        if self.barrier_open is None and self.rng.random() < self.barrier_rate:
            record, final = self.next_barrier(number)
            return record, final, 0
        if self.rng.random() < self.read_rate:
            error = self.rng.random() < 0.3
            self.reads += 1
            self.read_errors += error
            self.reads_due.append((self.cycle + self.rng.randint(*self.read_delay), number, error))
            record = (self.rng.getrandbits(16), ST_OK, OP_READ)
            return record, (record[0], ST_BUS_ERROR if error else ST_OK, OP_READ), 0
        record = (self.rng.getrandbits(16), self.rng.choice(STATUSES), self.rng.choice(OPCODES))
        pair = int(self.rng.random() < self.pair_rate)
        return record, record, pair

    # host consumer
    def consume(self, count):
        for _ in range(count):
            index = self.consumed % self.size
            entry = self.memory.get(index)
            if entry is None or (entry >> 31) & 1 != self.phase_of(self.consumed):
                break
            if entry != entry_of(self.records[self.consumed], self.phase_of(self.consumed)):
                raise CheckError(f"entry {index} holds {entry:#034x} when the host reads completion {self.consumed}")
            self.consumed += 1
        self.dut.cpl_head.value = self.consumed % self.size

    async def run(self, total, hold_range, consume_range, push_rate):
        dut = self.dut
        hold = 0
        last_progress = 0

        while self.consumed < total:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.written_pulses += read(dut.cpl_written)
            self.accepted_pulses += read(dut.cpl_accepted)
            self.check_write_error()
            if read(dut.barrier_done):
                if self.barrier_open is None or self.barrier_due[self.barrier_open]:
                    raise CheckError(f"barrier_done with fence or flush {self.barrier_open} still waiting for "
                                     f"its releases or counts")
                self.barrier_open = None
                self.barrier_done_pulses += 1
            written_before = self.written

            # producer ignores the credit
            push = len(self.records) < total and read(dut.cpl_ready) and self.rng.random() < push_rate
            dut.cpl_valid.value = int(push)
            if push:
                record, final, pair = self.next_record()
                dut.cpl_cmd_id.value = record[0]
                dut.cpl_status.value = record[1]
                dut.cpl_opcode.value = record[2]
                dut.cpl_pair.value = pair
                self.pairs += pair
                self.records.append(final)
            self.drive_read_done()
            self.drive_barrier_events()

            awready = int(self.rng.random() < 0.7)
            wready = int(self.rng.random() < 0.7)
            if awready and read(dut.awvalid):
                self.take_address()
            if wready and read(dut.wvalid):
                self.take_data()
            dut.awready.value = awready
            dut.wready.value = wready
            self.land()
            self.drive_response()

            if hold:
                hold -= 1
            else:
                self.consume(self.rng.randint(*consume_range))
                hold = self.rng.randint(*hold_range)

            if self.written != written_before:
                last_progress = self.cycle
            if self.cycle - last_progress > WATCHDOG_CYCLES + hold_range[1]:
                raise CheckError(f"no completion written for {WATCHDOG_CYCLES} cycles after {self.written}")

        # the drain keeps driving the write responses from its first cycle, so that a response raised in
        # the last cycle above is held for exactly one cycle
        for _ in range(self.latency + 20):
            await FallingEdge(dut.clk)
            dut.cpl_valid.value = 0
            self.cycle += 1
            self.written_pulses += read(dut.cpl_written)
            self.accepted_pulses += read(dut.cpl_accepted)
            self.check_write_error()
            self.drive_response()
            self.drive_read_done()
            self.drive_barrier_events()

        if self.written != total or self.responded != total or self.written_pulses != total:
            raise CheckError(f"{self.written} written, {self.responded} answered, {self.written_pulses} "
                             f"cpl_written pulses for {total} completions")
        if read(dut.cpl_tail) != total % self.size or not read(dut.idle):
            raise CheckError(f"CPL_TAIL is {read(dut.cpl_tail)} after {total} completions, idle {read(dut.idle)}")
        if self.barrier_done_pulses != self.barriers:
            raise CheckError(f"{self.barrier_done_pulses} barrier_done pulses for {self.barriers} fences and flushes")
        if self.accepted_pulses != total + self.pairs:
            raise CheckError(f"{self.accepted_pulses} cpl_accepted pulses for {total} records, {self.pairs} of them "
                             f"overflow pairs")
        if self.error_pulses != self.error_responses:
            raise CheckError(f"{self.error_pulses} cpl_write_error pulses for {self.error_responses} error responses")
        dut._log.info(f"{total} completions, at most {self.peak_unconsumed} unconsumed, "
                      f"{self.error_responses} error responses")


@cocotb.test()
async def test_cpl_full_ring(dut):
    """a 16-entry ring with the host holding CPL_HEAD back while the buffer fills"""
    bench = CompletionBench(dut, seed=21, base=0x4000_0000, size_log2=4, latency=20)
    await bench.start()
    await bench.run(total=800, hold_range=(50, 400), consume_range=(1, 16), push_rate=0.9)
    if bench.peak_unconsumed != bench.size - 1:
        raise CheckError(f"at most {bench.peak_unconsumed} entries unconsumed, the ring was never full")


@cocotb.test()
async def test_cpl_page_carry(dut):
    """a 512-entry ring across a 1 MB line, with slow responses and long host stalls"""
    bench = CompletionBench(dut, seed=22, base=0x2_000F_F000, size_log2=9, latency=60)
    await bench.start()
    await bench.run(total=2000, hold_range=(300, 1200), consume_range=(50, 300), push_rate=0.95)
    if bench.peak_unconsumed != bench.size - 1:
        raise CheckError(f"at most {bench.peak_unconsumed} entries unconsumed, the ring was never full")


@cocotb.test()
async def test_cpl_reads(dut):
    """reads answered out of order, some with an error response, mixed with overflow pairs"""
    bench = CompletionBench(dut, seed=23, base=0x8000_0000, size_log2=8, latency=10)
    bench.read_rate = 0.3
    bench.pair_rate = 0.3
    bench.read_delay = (1, 200)
    await bench.start()
    await bench.run(total=1500, hold_range=(0, 50), consume_range=(10, 60), push_rate=0.9)
    if bench.reads < 300 or bench.read_errors < 50 or bench.pairs < 300:
        raise CheckError(f"{bench.reads} reads, {bench.read_errors} with errors, {bench.pairs} pairs")


@cocotb.test()
async def test_cpl_read_answered_late(dut):
    """a read at the head holds every completion behind it until its answer comes"""
    bench = CompletionBench(dut, seed=24, base=0x1000, size_log2=8, latency=5)
    bench.read_rate = 0.05
    bench.read_delay = (500, 800)
    await bench.start()
    await bench.run(total=300, hold_range=(0, 5), consume_range=(20, 60), push_rate=0.5)


@cocotb.test()
async def test_cpl_reset_forgets_reads(dut):
    """a read answer taken before a reset does not complete the read that takes its entry after the reset"""
    bench = CompletionBench(dut, seed=25, base=0x3000, size_log2=8, latency=1)
    await bench.start()
    written = []
    responses = deque()

    async def step(record=None, read_done=None):
        await FallingEdge(dut.clk)
        dut.cpl_valid.value = int(record is not None)
        if record is not None:
            dut.cpl_cmd_id.value, dut.cpl_status.value, dut.cpl_opcode.value = record
        dut.cpl_pair.value = 0
        dut.read_done_valid.value = int(read_done is not None)
        dut.read_done_tag.value = read_done or 0
        dut.read_done_error.value = 0
        dut.awready.value = 1
        dut.wready.value = 1
        dut.bvalid.value = int(bool(responses))
        if responses:
            responses.popleft()
        if read(dut.rst_n) and read(dut.awvalid) and read(dut.wvalid):
            written.append(read(dut.wdata) & 0xFFFF)
            responses.append(1)

    await step((0x10, ST_OK, OP_READ))
    await step(read_done=1)
    for _ in range(20):
        await step()
    if written:
        raise CheckError(f"completions {written} written before the read at the head was answered")

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        if read(dut.awvalid) or read(dut.wvalid) or read(dut.bready):
            raise CheckError("a write or bready in reset")
    dut.rst_n.value = 1

    await step((0x20, ST_OK, 0x01))
    await step((0x21, ST_OK, OP_READ))
    for _ in range(40):
        await step()
    if written != [0x20]:
        raise CheckError(f"completions {[hex(w) for w in written]} written, expected 0x20 alone before the answer")
    await step(read_done=1)
    for _ in range(20):
        await step()
    if written != [0x20, 0x21]:
        raise CheckError(f"completions {[hex(w) for w in written]} written after the read's answer")


@cocotb.test()
async def test_cpl_fences_and_flushes(dut):
    """fences and flushes released by both lanes and counted before or after they reach the head"""
    bench = CompletionBench(dut, seed=26, base=0x5000, size_log2=8, latency=8)
    bench.barrier_rate = 0.2
    bench.barrier_delay = (0, 60)
    bench.read_rate = 0.1
    bench.read_delay = (1, 100)
    await bench.start()
    await bench.run(total=2000, hold_range=(0, 30), consume_range=(10, 60), push_rate=0.8)
    if bench.barriers < 10:
        raise CheckError(f"only {bench.barriers} fences and flushes")


@cocotb.test()
async def test_cpl_write_errors(dut):
    """error responses on completion writes, across ring wraps, with fences, flushes and reads behind them"""
    bench = CompletionBench(dut, seed=27, base=0x6000, size_log2=8, latency=12)
    bench.error_rate = 0.3
    bench.barrier_rate = 0.1
    bench.barrier_delay = (0, 40)
    bench.read_rate = 0.1
    bench.read_delay = (1, 100)
    await bench.start()
    await bench.run(total=1500, hold_range=(0, 30), consume_range=(10, 60), push_rate=0.9)
    if bench.error_responses < 300:
        raise CheckError(f"only {bench.error_responses} error responses")
