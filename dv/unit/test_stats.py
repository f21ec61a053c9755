import random
import re
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.model.secded import Secded
from dv.unit.common import CheckError, configuration, parameter, read, start_clock

PACKETS_MAX = (1 << 32) - 1
BYTES_MAX = (1 << 64) - 1
LENGTH_MAX = (1 << 14) - 1
# rows of a bank written in parallel by the initialization walk
PART_ROWS = 2048
COUNTER_CODE = Secded(129)
# counter reads the unit holds at once, as many as read-back has entries
READ_ENTRIES = 4

# error log location fields
STATS_SOURCE = 3
COUNTER_LEVEL = 13


def pack_op(flow, length=0, flush=False, read_tag=None):
    op = (1 << 31) | (int(flush) << 30) | (flow << 14) | length
    if read_tag is not None:
        op |= (1 << 39) | (read_tag << 32)
    return op


def pack_row(packets, nbytes, last, error):
    return (error << 128) | (last << 96) | (nbytes << 32) | packets


def unpack_row(value):
    mask32 = PACKETS_MAX
    return (value & mask32, (value >> 32) & BYTES_MAX, (value >> 96) & mask32, (value >> 128) & 1)


def pack_location(lane, bank, flow, uncorrectable):
    return (flow << 16) | (bank << 12) | (COUNTER_LEVEL << 8) | (lane << 3) | (uncorrectable << 2) | STATS_SOURCE


class StatsModel:
    """Counters of one lane, two banks, updated in slot order."""

    def __init__(self):
        self.rows = defaultdict(lambda: [0, 0, 0, 0])
        self.planted = {}

    def _read(self, key):
        kind = self.planted.pop(key, None)
        if kind == "double":
            self.rows[key] = [0, 0, 0, 1]
        return kind

    def hit(self, bank, flow, length, stamp):
        kind = self._read((bank, flow))
        row = self.rows[(bank, flow)]
        if row[0] == PACKETS_MAX:
            row[3] = 1
        else:
            row[0] += 1
        if row[1] + length > BYTES_MAX:
            row[1] = BYTES_MAX
            row[3] = 1
        else:
            row[1] += length
        row[2] = stamp
        return kind

    def clear(self, bank, flow):
        kind = self._read((bank, flow))
        counts = tuple(self.rows.pop((bank, flow), (0, 0, 0, 0)))
        return counts, kind

    def flush(self, flow):
        (p0, b0, _, e0), kind0 = self.clear(0, flow)
        (p1, b1, _, e1), kind1 = self.clear(1, flow)
        packets = p0 + p1
        nbytes = b0 + b1
        error = e0 | e1 | (packets > PACKETS_MAX) | (nbytes > BYTES_MAX)
        return (min(packets, PACKETS_MAX), min(nbytes, BYTES_MAX), error), {0: kind0, 1: kind1}


class CounterRam:
    """Backdoor to one bank's macros, for planting errors and large counts."""

    def __init__(self, bank, part_rows=PART_ROWS):
        self.bank = bank
        self.part_rows = part_rows
        self.parts = {}
        self.tiles = {}

    # takes a bank built of parts, or one RAM wrapper alone
    def _wrapper(self, part):
        if hasattr(self.bank, "g_part"):
            return self.bank.g_part[part].u_counters
        if hasattr(self.bank, "u_counters"):
            return self.bank.u_counters
        return self.bank

    def _part(self, part):
        if part not in self.parts:
            macros = self._wrapper(part).g_macros
            self.parts[part] = (macros, int(macros.TILE_W.value), int(macros.TILE_D.value), int(macros.COLS.value))
        return self.parts[part]

    def _mem(self, part, row, col):
        if (part, row, col) not in self.tiles:
            tile = self._part(part)[0].g_row[row].g_col[col]
            wrapper = next(child for child in tile if re.match(r"g_fake", child._name))
            self.tiles[(part, row, col)] = wrapper.u_macro.u_model.mem
        return self.tiles[(part, row, col)]

    def _place(self, addr):
        part, offset = divmod(addr, self.part_rows)
        _, tile_w, tile_d, cols = self._part(part)
        row, index = divmod(offset, tile_d)
        return part, row, index, tile_w, cols

    def read(self, addr):
        part, row, index, tile_w, cols = self._place(addr)
        word = 0
        for col in range(cols):
            word |= read(self._mem(part, row, col)[index]) << (col * tile_w)
        return word & ((1 << COUNTER_CODE.width) - 1)

    def write(self, addr, codeword):
        part, row, index, tile_w, cols = self._place(addr)
        for col in range(cols):
            self._mem(part, row, col)[index].value = (codeword >> (col * tile_w)) & ((1 << tile_w) - 1)


class StatsBench:
    """Drives one slot's statistics operation per cycle and checks every response against StatsModel."""

    def __init__(self, dut):
        self.dut = dut
        self.cfg = configuration(dut)
        self.lane = parameter(dut, "LANE", 1)
        # the operation's bank is the phase of its slot at admission, stats_delay cycles earlier
        self.flip = (self.cfg.latency - 3) & 1
        self.model = StatsModel()
        self.cycle = 0
        self.sweeps = deque()
        self.expect_sweep = deque()
        self.expect_flush = deque()
        self.expect_events = []
        self.last_touch = {}
        self.flush_open = False
        self.checked = 0
        self.rams = None
        self.backdoor = []
        self.expect_reads = {}
        self.planted_at = {}
        self.next_tag = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.phase_i.value = 0
        dut.timestamp_i.value = 0
        dut.stats_op_i.value = 0
        dut.sweep_req_valid.value = 0
        dut.sweep_req.value = 0
        await start_clock(dut)
        await self.reset()

    async def reset(self, cycles=5, first=None):
        """Reset for `cycles` cycles with a sweep request held from the first cycle after it. `first` is an
        operation issued in the first cycle that can take one, the cycle in which init_done rises."""
        for _ in range(cycles):
            await self.step(rst_n=0)
        self.model = StatsModel()
        self.sweeps.clear()
        self.expect_sweep.clear()
        self.expect_flush.clear()
        self.expect_events = []
        self.expect_reads = {}
        self.planted_at = {}
        self.flush_open = False
        # a request held through initialization must wait for init_done
        self.sweeps.append((0, 1))
        expected = min(self.cfg.flows, PART_ROWS)
        init_cycles = 0
        while True:
            await self.step(first if init_cycles == expected else None)
            if read(self.dut.init_done):
                break
            init_cycles += 1
            if init_cycles > self.cfg.flows + 10:
                raise CheckError("init_done never set")
        if init_cycles != expected:
            raise CheckError(f"initialization took {init_cycles} cycles, expected {expected}")
        while self.sweeps:
            await self.step()
        return init_cycles

    def bank_of(self, cycle):
        return (cycle & 1) ^ self.flip

    def next_bank(self):
        return self.bank_of(self.cycle + 1)

    def ram(self, bank):
        if self.rams is None:
            self.rams = [CounterRam(self.dut.dut.g_bank[b], PART_ROWS) for b in range(2)]
        return self.rams[bank]

    def quiet(self, key):
        if self.cycle - self.last_touch.get(key, -100) < 10:
            raise CheckError(f"backdoor access to {key} with an operation in flight")

    # backdoor writes wait for the next falling edge, because the bench stops each cycle in the
    # read-only phase
    def plant(self, bank, flow, positions):
        self.quiet((bank, flow))
        ram = self.ram(bank)
        self.backdoor.append(lambda: ram.write(flow, COUNTER_CODE.inject(ram.read(flow), positions)))
        self.model.planted[(bank, flow)] = "double" if len(positions) == 2 else "single"
        self.planted_at[(bank, flow)] = positions

    def preload(self, bank, flow, packets, nbytes, last=0, error=0):
        self.quiet((bank, flow))
        ram = self.ram(bank)
        codeword = COUNTER_CODE.encode(pack_row(packets, nbytes, last, error))
        self.backdoor.append(lambda: ram.write(flow, codeword))
        self.model.rows[(bank, flow)] = [packets, nbytes, last, error]

    def model_check(self, enable):
        self.backdoor.append(lambda: setattr(self.dut.dut.model_check_en, "value", int(enable)))

    def expect_event(self, bank, flow, kind):
        if kind is not None:
            self.expect_events.append(pack_location(self.lane, bank, flow, int(kind == "double")))

    async def step(self, op=None, sweep=None, rst_n=1):
        """One cycle. op is ("hit", flow, length), ("flush", flow) or ("read", flow); sweep forces a request
        this cycle."""
        dut = self.dut
        await FallingEdge(dut.clk)
        for action in self.backdoor:
            action()
        self.backdoor = []
        self.cycle += 1
        bank = self.bank_of(self.cycle)
        stamp = (self.cycle * 7) & PACKETS_MAX
        dut.rst_n.value = rst_n
        dut.phase_i.value = self.cycle & 1
        dut.timestamp_i.value = stamp
        if op is None:
            dut.stats_op_i.value = 0
        elif op[0] == "hit":
            dut.stats_op_i.value = pack_op(op[1], op[2])
        elif op[0] == "read":
            tag = self.next_tag
            self.next_tag = (self.next_tag + 37) % 128
            dut.stats_op_i.value = pack_op(op[1], read_tag=tag)
        else:
            dut.stats_op_i.value = pack_op(op[1], flush=True)
        request = sweep if sweep is not None else (self.sweeps[0] if self.sweeps else None)
        dut.sweep_req_valid.value = int(request is not None and rst_n == 1)
        dut.sweep_req.value = 0 if request is None else (request[0] << 16) | request[1]
        await ReadOnly()
        if not rst_n:
            return
        self.collect()

        if op is not None:
            self.last_touch[(bank, op[1])] = self.cycle
            if op[0] == "hit":
                self.expect_event(bank, op[1], self.model.hit(bank, op[1], op[2], stamp))
                self.planted_at.pop((bank, op[1]), None)
            elif op[0] == "read":
                if len(self.expect_reads) >= READ_ENTRIES or tag in self.expect_reads:
                    raise CheckError("testbench issued more counter reads than the unit holds")
                words = []
                for read_bank in (0, 1):
                    codeword = COUNTER_CODE.encode(pack_row(*self.model.rows.get((read_bank, op[1]), (0, 0, 0, 0))))
                    positions = self.planted_at.get((read_bank, op[1]))
                    words.append(COUNTER_CODE.inject(codeword, positions) if positions else codeword)
                self.expect_reads[tag] = (op[1], words, self.cycle)
            else:
                if self.flush_open:
                    raise CheckError("testbench issued a second flush while one is open")
                self.flush_open = True
                counts, kinds = self.model.flush(op[1])
                self.expect_flush.append((op[1], counts))
                for flush_bank, kind in kinds.items():
                    self.expect_event(flush_bank, op[1], kind)
                    self.planted_at.pop((flush_bank, op[1]), None)
                    self.last_touch[(flush_bank, op[1])] = self.cycle + 50

        ready = read(dut.sweep_req_ready)
        if ready and not read(dut.init_done):
            raise CheckError(f"cycle {self.cycle}: sweep accepted before init_done")
        if ready:
            if request is None or op is not None or request[0] != bank:
                raise CheckError(f"cycle {self.cycle}: sweep accepted in a slot that is not free for it")
            counts, kind = self.model.clear(*request)
            self.expect_event(request[0], request[1], kind)
            self.planted_at.pop(request, None)
            self.expect_sweep.append((request, counts))
            self.last_touch[request] = self.cycle
            if sweep is None:
                self.sweeps.popleft()
        elif sweep is not None:
            raise CheckError(f"cycle {self.cycle}: forced sweep {sweep} not accepted")

    def collect(self):
        dut = self.dut
        if read(dut.sweep_rsp_valid):
            if not self.expect_sweep:
                raise CheckError(f"cycle {self.cycle}: sweep response without a request")
            (bank, flow), counts = self.expect_sweep.popleft()
            value = read(dut.sweep_rsp)
            seen = ((value >> 145) & 1, (value >> 129) & 0xFFFF, unpack_row(value & ((1 << 129) - 1)))
            if seen != (bank, flow, counts):
                raise CheckError(f"cycle {self.cycle}: sweep of bank {bank} flow {flow} gave {seen}, expected {counts}")
            self.checked += 1
        if read(dut.flush_rsp_valid):
            if not self.expect_flush:
                raise CheckError(f"cycle {self.cycle}: flush response without a flush")
            flow, (packets, nbytes, error) = self.expect_flush.popleft()
            value = read(dut.flush_rsp)
            seen = ((value >> 64) & PACKETS_MAX, value & BYTES_MAX, (value >> 96) & 1)
            if seen != (packets, nbytes, error):
                raise CheckError(f"cycle {self.cycle}: flush of flow {flow} gave {seen}, expected {(packets, nbytes, error)}")
            if read(dut.flush_flow) != flow:
                raise CheckError(f"cycle {self.cycle}: flush_flow is not {flow}")
            self.flush_open = False
            self.checked += 1
        if read(dut.counter_read_valid):
            value = read(dut.counter_read)
            tag = value >> (2 * COUNTER_CODE.width)
            mask = (1 << COUNTER_CODE.width) - 1
            words = [value & mask, (value >> COUNTER_CODE.width) & mask]
            if tag not in self.expect_reads:
                raise CheckError(f"cycle {self.cycle}: counter read with unknown tag {tag}")
            flow, expected, _ = self.expect_reads.pop(tag)
            if words != expected:
                raise CheckError(
                    f"cycle {self.cycle}: read of flow {flow} gave {[hex(w) for w in words]}, "
                    f"expected {[hex(w) for w in expected]}"
                )
            self.checked += 1
        if read(dut.err_valid):
            location = read(dut.err_loc)
            if location not in self.expect_events:
                raise CheckError(f"cycle {self.cycle}: unexpected error event {location:#x}")
            self.expect_events.remove(location)
            self.checked += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_flush(self, limit=200):
        for _ in range(limit):
            if not self.flush_open:
                return
            await self.step()
        raise CheckError("flush response missing")

    async def wait_reads(self, limit=200):
        for _ in range(limit):
            if not self.expect_reads:
                return
            await self.step()
        raise CheckError(f"counter reads missing: {sorted(self.expect_reads)}")

    async def audit(self, flows):
        """Sweeps every row of the flows and checks that nothing is left over."""
        for flow in flows:
            for bank in (0, 1):
                self.sweeps.append((bank, flow))
        for _ in range(4 * len(self.sweeps) + 20):
            await self.step()
            if not self.sweeps and not self.expect_sweep and not self.expect_flush:
                break
        await self.idle(10)
        self.finish()

    def finish(self):
        left = [
            len(self.sweeps),
            len(self.expect_sweep),
            len(self.expect_flush),
            len(self.expect_events),
            len(self.expect_reads),
        ]
        if any(left):
            raise CheckError(f"requests, sweep, flush, events or reads still expected: {left}")
        if self.checked == 0:
            raise CheckError("no response was checked")


async def bench_of(dut):
    bench = StatsBench(dut)
    await bench.start()
    return bench


async def same_bank_sequence(bench, ops):
    """Puts each operation in consecutive read phases of one bank, with nothing in the other bank."""
    if bench.next_bank() != 0:
        await bench.step()
    for op in ops:
        if op is not None and op[0] == "sweep":
            await bench.step(sweep=(bench.next_bank(), op[1]))
        else:
            await bench.step(op)
        await bench.step()


@cocotb.test()
async def hits_every_cycle(dut):
    """One flow hit in every cycle of both banks, a flush in the middle, then the other flows."""
    bench = await bench_of(dut)
    rng = random.Random(11)
    flow = 5
    for cycle in range(600):
        if cycle == 300:
            await bench.step(("flush", flow))
        else:
            await bench.step(("hit", flow, rng.randint(64, 1518)))
    await bench.wait_flush()
    await bench.audit([flow])


@cocotb.test()
async def forward_same_flow(dut):
    """Hits on one flow in read phases 0, 2 and 4 of one bank."""
    bench = await bench_of(dut)
    await same_bank_sequence(bench, [("hit", 3, 100), ("hit", 3, 200), ("hit", 3, 300)])
    await bench.audit([3])


@cocotb.test()
async def forward_across_other_flow(dut):
    """Hit on A, an operation on B and a hit on A in consecutive read phases, then the same with gaps."""
    bench = await bench_of(dut)
    await same_bank_sequence(bench, [("hit", 1, 64), ("hit", 2, 64), ("hit", 1, 64)])
    await same_bank_sequence(bench, [("hit", 1, 70), ("sweep", 2), ("hit", 1, 80)])
    await same_bank_sequence(bench, [("hit", 1, 90), None, ("hit", 1, 100), None, None, ("hit", 1, 110)])
    await bench.audit([1, 2])


@cocotb.test()
async def clear_takes_hit_in_flight(dut):
    """Hits on F1 and F0 then a clear of F0 in consecutive read phases, as flush and as sweep."""
    bench = await bench_of(dut)
    await same_bank_sequence(bench, [("hit", 1, 64), ("hit", 0, 128), ("flush", 0)])
    await bench.wait_flush()
    await same_bank_sequence(bench, [("hit", 0, 128), ("hit", 1, 64), ("flush", 0)])
    await bench.wait_flush()
    await same_bank_sequence(bench, [("hit", 1, 64), ("hit", 0, 128), ("sweep", 0), ("hit", 0, 256)])
    await same_bank_sequence(bench, [("hit", 0, 32), ("hit", 1, 64), ("sweep", 0), ("sweep", 0)])
    await bench.audit([0, 1])


@cocotb.test()
async def flush_second_bank(dut):
    """The second bank of a flush waits for a free read phase, or goes with a hit on the flushed flow."""
    bench = await bench_of(dut)
    for _ in range(20):
        await bench.step(("hit", 9, 100))
    # other flows in every slot hold the second clear back
    await bench.step(("flush", 9))
    other_bank = 1 - bench.bank_of(bench.cycle)
    # a sweep of the waiting bank must come after the clear
    bench.sweeps.append((other_bank, 9))
    for cycle in range(40):
        await bench.step(("hit", 10 + (cycle & 3), 60))
        if not read(dut.flush_gap_req) or read(dut.flush_gap_bank) != other_bank:
            raise CheckError("no gap request for the second bank while its clear waits")
    await bench.step()
    await bench.step()
    await bench.wait_flush()
    await bench.step()
    if read(dut.flush_gap_req) or read(dut.flush_busy):
        raise CheckError("flush still busy after its response")
    # hits behind the flush on the flushed flow count towards the next use
    for _ in range(10):
        await bench.step(("hit", 9, 100))
    await bench.step(("flush", 9))
    for _ in range(10):
        await bench.step(("hit", 9, 50))
    await bench.wait_flush()
    await bench.audit([9, 10, 11, 12, 13])


@cocotb.test()
async def random_clears_against_hits(dut):
    """Hits on a few flows with random gaps, sweeps in the free slots and flushes."""
    bench = await bench_of(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED) + 7)
    flows = [0, 1, 2, 3, bench.cfg.flows // 2 + 5, bench.cfg.flows - 1]
    for _ in range(4000):
        roll = rng.random()
        op = None
        if roll < 0.7:
            op = ("hit", rng.choice(flows), rng.randint(0, LENGTH_MAX))
        elif roll < 0.72 and not bench.flush_open:
            op = ("flush", rng.choice(flows))
        if rng.random() < 0.1 and len(bench.sweeps) < 4:
            bench.sweeps.append((rng.randint(0, 1), rng.choice(flows)))
        await bench.step(op)
    await bench.wait_flush()
    await bench.audit(flows)


@cocotb.test()
async def poison_and_correction(dut):
    """Double and single errors planted in counter rows, found by hits and by clears."""
    bench = await bench_of(dut)
    for _ in range(8):
        await bench.step(("hit", 4, 1000))
        await bench.step(("hit", 6, 10))
    await bench.idle(12)

    # a hit restarts a double-error row with the poison bit
    bench.plant(bench.next_bank(), 4, [3, 77])
    await bench.step(("hit", 4, 500))
    await bench.step(("hit", 4, 500))
    await bench.step(("hit", 4, 500))
    await bench.idle(12)

    # a single error is corrected and its counts kept
    bench.plant(bench.next_bank(), 6, [40])
    await bench.step(("hit", 6, 20))
    await bench.idle(12)
    bench.plant(bench.next_bank(), 6, [130])
    await bench.step(("hit", 6, 20))
    await bench.idle(12)

    # a clear of a double-error row returns no counts and the error
    bank = bench.next_bank()
    bench.plant(bank, 6, [0, 137])
    await bench.step(sweep=(bank, 6))
    await bench.idle(12)

    # a flush finds a double error in its second bank
    bank = bench.next_bank()
    bench.plant(1 - bank, 4, [5, 6])
    await bench.step(("flush", 4))
    await bench.wait_flush()

    # the poison is sticky until the row is cleared
    await bench.audit([4, 6])
    for _ in range(4):
        await bench.step(("hit", 4, 10))
    await bench.audit([4])


@cocotb.test()
async def error_overwritten_in_flight(dut):
    """An error planted in a row that is rewritten before any unforwarded read is never seen."""
    bench = await bench_of(dut)
    if bench.next_bank() != 0:
        await bench.step()
    for index in range(60):
        if index == 30:
            ram = bench.ram(0)
            bench.backdoor.append(lambda: ram.write(12, COUNTER_CODE.inject(ram.read(12), [1, 2])))
        await bench.step(("hit", 12, 100 + index))
        await bench.step()
    await bench.audit([12])


@cocotb.test()
async def saturation(dut):
    """Counters preloaded near their largest values stop there and report an error."""
    bench = await bench_of(dut)
    await bench.idle(4)
    # the unit's own packet model cannot see backdoor writes
    bench.model_check(False)
    bench.preload(0, 7, PACKETS_MAX - 1, 100, 0, 0)
    bench.preload(1, 7, 5, BYTES_MAX - 1000, 0, 0)
    bench.preload(0, 8, PACKETS_MAX, BYTES_MAX - 1, 9, 0)
    bench.preload(1, 8, PACKETS_MAX, 2, 9, 0)
    await bench.idle(12)
    for _ in range(6):
        await bench.step(("hit", 7, 600))
    await bench.idle(12)
    await bench.audit([7])

    # a flush sum past the largest value saturates
    await bench.step(("flush", 8))
    await bench.wait_flush()

    # carry into the upper half of the byte counter
    bench.preload(0, 2, 0, (1 << 32) - 10, 0, 0)
    bench.preload(1, 2, 0, (5 << 32) - 1, 0, 0)
    await bench.idle(12)
    for _ in range(8):
        await bench.step(("hit", 2, 9))
    await bench.audit([2])

    # carry between the halves of a flush sum
    bench.preload(0, 2, 3, (3 << 32) + 0xFFFFFF00, 0, 0)
    bench.preload(1, 2, 4, (1 << 32) + 0x200, 0, 0)
    await bench.idle(12)
    await bench.step(("flush", 2))
    await bench.wait_flush()
    bench.model_check(True)
    for _ in range(20):
        await bench.step(("hit", 2, 9))
    await bench.audit([2])


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with operations in flight, then operations from the first cycle after initialization."""
    bench = await bench_of(dut)
    for cycle in range(30):
        await bench.step(("hit", cycle & 3, 64))
        if cycle == 10:
            bench.sweeps.append((0, 1))
    await bench.step(("flush", 2))
    await bench.step(("hit", 2, 64))
    await bench.reset(3)
    for _ in range(40):
        await bench.step(("hit", 2, 64))
    bench.sweeps.append((1, 3))
    await bench.step(("flush", 2))
    await bench.wait_flush()
    await bench.audit([0, 1, 2, 3])


@cocotb.test()
async def first_cycle_after_reset(dut):
    """Resets of one and three cycles with writes in flight in every forwarding stage, a sweep request held
    from the first cycle after each, then hits and a read from the first cycle that takes an operation."""
    bench = await bench_of(dut)
    for cycles in (1, 3):
        for index in range(12):
            await bench.step(("hit", 6 + (index & 1), 100 + index))
        await bench.reset(cycles, first=("hit", 6, 64))
        await bench.step(("hit", 6, 65))
        await bench.step(("read", 6))
        await bench.step(("hit", 6, 66))
        await bench.step(("hit", 7, 67))
        await bench.wait_reads()
    await bench.audit([1, 6, 7])


@cocotb.test()
async def reads_see_hits_ahead(dut):
    """Counter reads among hits on their flow in every slot, so each read's second bank rides on a hit."""
    bench = await bench_of(dut)
    rng = random.Random(23)
    for index in range(200):
        if index % 9 == 4 and len(bench.expect_reads) < READ_ENTRIES:
            await bench.step(("read", 3))
        else:
            await bench.step(("hit", 3, rng.randint(64, 1518)))
    await bench.wait_reads()
    await same_bank_sequence(bench, [("hit", 5, 100), ("read", 5), ("hit", 5, 200), ("read", 5)])
    await same_bank_sequence(bench, [("hit", 5, 300), ("hit", 6, 10), ("read", 5)])
    await bench.wait_reads()
    await bench.audit([3, 5, 6])


@cocotb.test()
async def read_waits_for_other_bank(dut):
    """Hits on other flows hold a read's second bank back, and hits on its flow behind it are not seen."""
    bench = await bench_of(dut)
    for _ in range(12):
        await bench.step(("hit", 20, 64))
    await bench.step(("read", 20))
    other_bank = 1 - bench.bank_of(bench.cycle)
    bench.sweeps.append((other_bank, 21))
    for cycle in range(30):
        await bench.step(("hit", 21 + (cycle & 1), 60))
        if not read(dut.flush_gap_req) or read(dut.flush_gap_bank) != other_bank:
            raise CheckError("no gap request for the bank that a read waits for")
        if read(dut.sweep_req_ready):
            raise CheckError("sweep took the bank that a read waits for")
    if not bench.expect_reads:
        raise CheckError("read answered before its second bank was free")
    await bench.step()
    await bench.step()
    await bench.wait_reads()
    if read(dut.flush_gap_req):
        raise CheckError("gap request left after the read")

    # four reads at once, two of one flow, each waiting on the other bank
    await bench.step(("read", 20))
    await bench.step(("hit", 23, 64))
    await bench.step(("read", 21))
    await bench.step(("read", 20))
    await bench.step(("hit", 20, 500))
    await bench.step(("read", 22))
    for _ in range(10):
        await bench.step(("hit", 20, 7))
    await bench.wait_reads()
    await bench.audit([20, 21, 22, 23])


@cocotb.test()
async def reads_around_flush(dut):
    """Reads ahead of a flush see the old counts, and reads behind it see the cleared rows."""
    bench = await bench_of(dut)
    for _ in range(10):
        await bench.step(("hit", 30, 100))
        await bench.step(("hit", 31, 100))
    # read, then flush in the bank the read waits for
    await bench.step(("read", 30))
    await bench.step(("flush", 30))
    await bench.wait_flush()
    await bench.wait_reads()
    for _ in range(6):
        await bench.step(("hit", 30, 100))
    # flush, then reads in both banks while its second clear waits behind other flows
    await bench.step(("flush", 30))
    await bench.step(("read", 30))
    await bench.step(("hit", 31, 10))
    await bench.step(("read", 30))
    await bench.step(("hit", 31, 10))
    await bench.step(("hit", 31, 10))
    await bench.wait_flush()
    await bench.wait_reads()
    for _ in range(6):
        await bench.step(("hit", 30, 100))
    # flush, read in the other bank, then a hit that carries both
    await bench.step(("flush", 30))
    await bench.step(("hit", 31, 10))
    await bench.step(("read", 30))
    await bench.step(("hit", 30, 55))
    await bench.wait_flush()
    await bench.wait_reads()
    await bench.audit([30, 31])


@cocotb.test()
async def read_returns_stored_row(dut):
    """A read returns a row with an error as stored and logs nothing, and a forwarded row re-encoded."""
    bench = await bench_of(dut)
    for _ in range(6):
        await bench.step(("hit", 40, 100))
        await bench.step(("hit", 41, 100))
    await bench.idle(12)
    bench.plant(bench.next_bank(), 40, [17])
    bench.plant(1 - bench.next_bank(), 40, [2, 90])
    await bench.step(("read", 40))
    await bench.wait_reads()
    await bench.idle(12)
    await bench.step(("read", 40))
    await bench.wait_reads()
    # the hits then find both errors, correct one and poison the other
    await bench.step(("hit", 40, 1))
    await bench.step(("hit", 40, 1))
    await bench.idle(12)
    await bench.step(("read", 40))
    await bench.wait_reads()

    # a single error under a hit in flight is never stored, so the read sees the corrected row
    bench.plant(bench.next_bank(), 41, [5])
    await bench.step(("hit", 41, 9))
    await bench.step()
    await bench.step(("read", 41))
    await bench.wait_reads()
    await bench.audit([40, 41])


@cocotb.test()
async def random_reads_hits_and_clears(dut):
    """Reads, hits, sweeps and flushes at random on a few flows."""
    bench = await bench_of(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED) + 13)
    flows = [0, 1, 2, bench.cfg.flows - 1]
    for _ in range(4000):
        roll = rng.random()
        op = None
        if roll < 0.6:
            op = ("hit", rng.choice(flows), rng.randint(0, LENGTH_MAX))
        elif roll < 0.66 and len(bench.expect_reads) < READ_ENTRIES:
            op = ("read", rng.choice(flows))
        elif roll < 0.68 and not bench.flush_open:
            op = ("flush", rng.choice(flows))
        if rng.random() < 0.1 and len(bench.sweeps) < 4:
            bench.sweeps.append((rng.randint(0, 1), rng.choice(flows)))
        await bench.step(op)
    await bench.wait_flush()
    await bench.wait_reads()
    await bench.audit(flows)
