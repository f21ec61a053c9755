import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.unit.common import CheckError, parameter, read, reset, start_clock

MASK_BITS = 336
# entries of the mask FIFO at the full and the reduced size, as the configuration struct sets them
DEPTHS = {0: 64, 1: 16}
# a committed entry reaches an empty head within this many cycles
HEAD_LATENCY = 3


class MaskFifoBench:
    """Drives pushes, commits, rollbacks and pops at random rates against a list of committed masks."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.depth = DEPTHS[parameter(dut, "SIZE", 1)]
        self.rng = random.Random(seed)
        self.committed = deque()
        self.pending = []
        self.popped = 0
        self.pushed = 0
        self.rolled_back = 0
        self.peak = 0
        self.waiting = 0
        self.pops = 0
        self.edge = 0

    async def start(self):
        dut = self.dut
        for name in ("push_valid", "push_mask", "commit", "rollback", "pop"):
            getattr(dut, name).value = 0
        await start_clock(dut)
        await reset(dut)

    async def cycle(self, push_rate=0.0, end_rate=0.0, rollback_share=0.0, pop_rate=1.0):
        dut = self.dut
        await FallingEdge(dut.clk)
        used = len(self.committed) + len(self.pending)
        push = used < self.depth and self.rng.random() < push_rate
        mask = self.rng.getrandbits(MASK_BITS)
        end = self.rng.random() < end_rate
        rollback = end and not push and self.rng.random() < rollback_share
        commit = end and not rollback
        # the lane pops only a valid head, and head_valid is a register output
        pop = self.rng.random() < pop_rate and read(dut.head_valid)
        dut.push_valid.value = int(push)
        dut.push_mask.value = mask
        dut.commit.value = int(commit)
        dut.rollback.value = int(rollback)
        dut.pop.value = int(pop)
        await ReadOnly()
        self.edge += 1

        if read(dut.push_ready) != int(used < self.depth):
            raise CheckError(f"edge {self.edge}: push_ready {read(dut.push_ready)} with {used} of {self.depth} used")
        if read(dut.head_valid):
            if not self.committed:
                raise CheckError(f"edge {self.edge}: head valid with nothing committed")
            if read(dut.head) != self.committed[0]:
                raise CheckError(f"edge {self.edge}: head {read(dut.head):#x}, expected {self.committed[0]:#x}")
            self.waiting = 0
        elif self.committed:
            self.waiting += 1
            if self.waiting > HEAD_LATENCY:
                raise CheckError(f"edge {self.edge}: {len(self.committed)} committed entries and no head for "
                                 f"{self.waiting} cycles")
        await RisingEdge(dut.clk)

        if pop:
            self.committed.popleft()
            self.popped += 1
        if push:
            self.pending.append(mask)
            self.pushed += 1
        if rollback:
            self.rolled_back += len(self.pending)
            self.pending = []
        if commit:
            self.committed.extend(self.pending)
            self.pending = []
        self.peak = max(self.peak, len(self.committed) + len(self.pending))

    async def run(self, cycles, **rates):
        for _ in range(cycles):
            await self.cycle(**rates)

    async def drain(self):
        await self.run(4 * self.depth + 10, end_rate=1.0)
        if self.committed or self.pending:
            raise CheckError(f"{len(self.committed)} committed entries left after the drain")


@cocotb.test()
async def commits_and_rollbacks(dut):
    """Random batches committed or rolled back while the lane pops at random, down to a full FIFO."""
    bench = MaskFifoBench(dut, 51)
    await bench.start()
    for push_rate, end_rate, rollback_share, pop_rate in ((0.7, 0.3, 0.3, 0.5), (0.9, 0.1, 0.2, 0.1),
                                                         (0.5, 0.5, 0.5, 0.9), (1.0, 0.05, 0.0, 0.02)):
        await bench.run(1500, push_rate=push_rate, end_rate=end_rate, rollback_share=rollback_share,
                        pop_rate=pop_rate)
    await bench.drain()
    if bench.peak != bench.depth or bench.rolled_back < 100 or bench.popped < 1000:
        raise CheckError(f"peak {bench.peak} of {bench.depth}, {bench.rolled_back} rolled back, {bench.popped} popped")
    dut._log.info("%d pushed, %d popped, %d rolled back", bench.pushed, bench.popped, bench.rolled_back)


@cocotb.test()
async def largest_batch_uncommitted(dut):
    """A whole FIFO of uncommitted entries shows no head; its commit shows all of them, in order."""
    bench = MaskFifoBench(dut, 52)
    await bench.start()
    for end_with_rollback in (True, False):
        for _ in range(bench.depth):
            await bench.cycle(push_rate=1.0, pop_rate=1.0)
            if read(dut.head_valid):
                raise CheckError("head valid before the commit")
        await bench.cycle(end_rate=1.0, rollback_share=1.0 if end_with_rollback else 0.0)
    await bench.drain()
    if bench.popped != bench.depth or bench.rolled_back != bench.depth:
        raise CheckError(f"{bench.popped} popped and {bench.rolled_back} rolled back of {bench.depth}")


@cocotb.test()
async def one_pop_per_cycle(dut):
    """Entries committed every cycle leave at one a cycle once the head is filled."""
    bench = MaskFifoBench(dut, 53)
    await bench.start()
    await bench.run(HEAD_LATENCY + 1, push_rate=1.0, end_rate=1.0, pop_rate=0.0)
    popped = bench.popped
    await bench.run(400, push_rate=1.0, end_rate=1.0, pop_rate=1.0)
    if bench.popped - popped != 400:
        raise CheckError(f"{bench.popped - popped} pops in 400 cycles")


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with entries committed and pending leaves the FIFO empty, and it works at once after."""
    bench = MaskFifoBench(dut, 54)
    await bench.start()
    await bench.run(200, push_rate=0.8, end_rate=0.2, rollback_share=0.3, pop_rate=0.3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.push_valid.value = 0
    dut.commit.value = 0
    dut.pop.value = 0
    for _ in range(3):
        await ReadOnly()
        if read(dut.head_valid):
            raise CheckError("head valid in reset")
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    fresh = MaskFifoBench(dut, 55)
    await fresh.run(600, push_rate=0.8, end_rate=0.3, rollback_share=0.3, pop_rate=0.6)
    await fresh.drain()
