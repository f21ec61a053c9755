import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dv.unit.common import CheckError, configuration, read, reset, start_clock

CMD_BYTES = 64
BEAT_BYTES = 32
BURST_CMDS = 8
GROUP_BYTES = 512
ID_FETCH = 0
WATCHDOG_CYCLES = 4000
SEED_OFFSET = 1000 * (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1)


class FetchBench:
    """Host memory with a command ring, a read slave with a set latency, and a stalling parser."""

    def __init__(self, dut, seed, base, size_log2, latency, credit):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.buffer_entries = configuration(dut).cmd_buf_entries
        self.base = base
        self.size = 1 << size_log2
        self.size_log2 = size_log2
        self.latency = latency
        self.credit = credit
        self.memory = {}
        self.commands = []
        self.tail = 0
        self.requested = 0
        self.delivered = 0
        self.peak_held = 0
        self.reads = deque()
        self.beat = None
        self.cycle = 0
        self.accept_next = 0

    async def start(self):
        dut = self.dut
        dut.enable.value = 0
        dut.init_done.value = 0
        dut.cmd_base.value = self.base
        dut.cmd_size_log2.value = self.size_log2
        dut.cmd_tail.value = 0
        dut.cpl_credit.value = self.credit
        dut.cpl_accepted.value = 0
        dut.arready.value = 0
        dut.rid.value = 0
        dut.rdata.value = 0
        dut.rresp.value = 0
        dut.rlast.value = 0
        dut.rvalid.value = 0
        dut.cmd_ready.value = 0
        await start_clock(dut)
        await reset(dut)
        dut.enable.value = 1
        dut.init_done.value = 1

    # host side
    def produce(self, limit, head):
        while len(self.commands) < limit and (self.tail + 1) % self.size != head:
            index = len(self.commands)
            data = self.rng.getrandbits(8 * CMD_BYTES)
            self.commands.append(data)
            self.memory[self.tail] = (index, data)
            self.tail = (self.tail + 1) % self.size
        self.dut.cmd_tail.value = self.tail

    # read address channel
    def take_request(self):
        dut = self.dut
        address = read(dut.araddr)
        length = read(dut.arlen) + 1
        if read(dut.arid) != ID_FETCH or read(dut.arsize) != 5 or read(dut.arburst) != 1:
            raise CheckError(f"read at {address:#x} has id {read(dut.arid)}, size {read(dut.arsize)}, "
                             f"burst {read(dut.arburst)}")
        if length % 2 or length // 2 > BURST_CMDS:
            raise CheckError(f"read at {address:#x} has {length} beats")
        if address % GROUP_BYTES + length * BEAT_BYTES > GROUP_BYTES:
            raise CheckError(f"read at {address:#x} of {length} beats leaves its 512-byte group")

        first = (self.requested) % self.size
        expected = self.base + first * CMD_BYTES
        if address != expected:
            raise CheckError(f"read at {address:#x}, expected entry {first} at {expected:#x}")
        count = length // 2
        for offset in range(count):
            slot = (first + offset) % self.size
            index, _ = self.memory.get(slot, (None, None))
            if index != self.requested + offset:
                raise CheckError(f"read of entry {slot} beyond CMD_TAIL {self.tail}")

        self.requested += count
        held = self.requested - self.delivered
        self.peak_held = max(self.peak_held, held)
        if held > self.buffer_entries:
            raise CheckError(f"{held} commands requested or held, buffer holds {self.buffer_entries}")

        beats = []
        for offset in range(count):
            _, data = self.memory[(first + offset) % self.size]
            beats.append(data & ((1 << 256) - 1))
            beats.append(data >> 256)
        self.reads.append((self.cycle + self.latency, deque(beats)))

    # read data channel
    def drive_read_data(self):
        dut = self.dut
        if self.beat is None and self.reads and self.reads[0][0] <= self.cycle and self.rng.random() < 0.8:
            beats = self.reads[0][1]
            self.beat = beats.popleft()
            dut.rdata.value = self.beat
            dut.rlast.value = int(not beats)
            dut.rvalid.value = 1
            if not beats:
                self.reads.popleft()
        elif self.beat is None:
            dut.rvalid.value = 0
            dut.rlast.value = 0

    def check_command(self):
        dut = self.dut
        index = self.delivered
        if index >= len(self.commands):
            raise CheckError(f"command {index} delivered but the host wrote only {len(self.commands)}")
        if read(dut.cmd_index) != index % self.size:
            raise CheckError(f"command {index} delivered with index {read(dut.cmd_index)}")
        if read(dut.cmd_bus_error):
            raise CheckError(f"command {index} delivered with a bus error")
        if read(dut.cmd_data) != self.commands[index]:
            raise CheckError(f"command {index} delivered with wrong data")
        self.delivered += 1

    async def run(self, total, stall_range, take_range):
        dut = self.dut
        stall = 0
        burst_left = 0
        last_progress = 0
        head = 0

        while self.delivered < total:
            await FallingEdge(dut.clk)
            self.cycle += 1

            # edge just passed
            if self.beat is not None and read(dut.rready):
                self.beat = None
            head = read(dut.cmd_head)
            self.produce(total, head)

            # parser
            if burst_left == 0 and stall == 0:
                stall = self.rng.randint(*stall_range)
                burst_left = self.rng.randint(*take_range)
            ready = 0
            if stall:
                stall -= 1
            elif burst_left:
                ready = int(self.rng.random() < 0.7)
            dut.cmd_ready.value = ready

            # completion credit pulses one cycle after each command is taken
            dut.cpl_accepted.value = self.accept_next
            self.accept_next = 0
            if ready and read(dut.cmd_valid):
                self.check_command()
                burst_left -= 1
                self.accept_next = 1
                last_progress = self.cycle

            arready = int(self.rng.random() < 0.6)
            dut.arready.value = arready
            if arready and read(dut.arvalid):
                self.take_request()
            self.drive_read_data()

            if self.cycle - last_progress > WATCHDOG_CYCLES + stall_range[1]:
                raise CheckError(f"no command delivered for {WATCHDOG_CYCLES} cycles after {self.delivered}")

        await FallingEdge(dut.clk)
        dut.cmd_ready.value = 0
        dut.cpl_accepted.value = self.accept_next
        await FallingEdge(dut.clk)
        dut.cpl_accepted.value = 0
        await ClockCycles(dut.clk, 40)
        await FallingEdge(dut.clk)
        if read(dut.cmd_head) != total % self.size:
            raise CheckError(f"CMD_HEAD is {read(dut.cmd_head)} after {total} commands")
        if self.requested != total or read(dut.cmd_valid):
            raise CheckError(f"{self.requested} commands requested for {total} written")
        dut._log.info(f"{total} commands, at most {self.peak_held} requested or held")


@cocotb.test()
async def test_fetch_parser_stalls(dut):
    """the parser stalls for long stretches while the ring holds more than the buffer"""
    bench = FetchBench(dut, seed=11, base=0x1_003F_C000, size_log2=9, latency=12, credit=4000)
    await bench.start()
    await bench.run(total=2000, stall_range=(200, 700), take_range=(20, 300))
    if bench.peak_held != bench.buffer_entries:
        raise CheckError(f"at most {bench.peak_held} commands held, the buffer was never filled")


@cocotb.test()
async def test_fetch_slow_memory(dut):
    """a slow memory and short parser stalls, with the largest credit"""
    bench = FetchBench(dut, seed=12, base=0x8000_0000, size_log2=8, latency=90, credit=0xFFFF)
    await bench.start()
    await bench.run(total=1200, stall_range=(0, 150), take_range=(1, 60))
