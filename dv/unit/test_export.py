import os
import random
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.unit.common import CheckError, configuration, parameter, read, reset, start_clock

RESPONSE_DELAY = 6
STATS_DELAY = {0: 42, 1: 21}
BASE = 0x1234_5000
SIZE_LOG2 = 7
COUNTS_W = 129
RSP_W = 1 + 16 + COUNTS_W
FLUSH_W = 97
MASK32 = (1 << 32) - 1
# each test's own seed is offset by the suite seed, so that SEED reruns every test on new traffic
SEED_OFFSET = 1000 * (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1)


def pack_counts(packets, octets, last_hit, error):
    return packets | (octets << 32) | (last_hit << 96) | (int(error) << 128)


def pack_response(bank, flow, counts):
    return counts | (flow << COUNTS_W) | (bank << (COUNTS_W + 16))


def pack_flush(packets, octets, error):
    return octets | (packets << 64) | (int(error) << 96)


class Bank:
    def __init__(self):
        self.rows = defaultdict(lambda: [0, 0, 0, False])

    def hit(self, flow, length, now):
        row = self.rows[flow]
        row[0] += 1
        row[1] += length
        row[2] = now
        return row

    def clear(self, flow):
        packets, octets, last_hit, error = self.rows.pop(flow, [0, 0, 0, False])
        return packets, octets, last_hit, error


class ExportBench:
    """Plays both lanes' counters, admission's gaps and the host's export ring around ery_export.

    Every hit is counted in the model's banks. The bench checks that each hit ends up in exactly
    one export record or flush completion, or is still in a bank at the end.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = configuration(dut)
        self.size = parameter(dut, "SIZE", 1)
        self.random = random.Random(seed + SEED_OFFSET)
        self.flows = self.cfg.flows
        self.banks = [[Bank(), Bank()] for _ in range(2)]
        self.cycle = 0
        self.hits = defaultdict(lambda: [0, 0])
        self.exported = defaultdict(lambda: [0, 0])
        self.flushed = defaultdict(lambda: [0, 0])
        self.responses = [deque(), deque()]
        self.hit_rate = 0.3
        self.hot_flows = list(range(0, self.flows, max(1, self.flows // 16)))
        self.silent = set()
        self.head = 0
        self.consume = True
        self.records = 0
        self.record_flows = []
        self.next_index = 0
        self.phase_bit = 1
        self.aw = deque()
        self.w = deque()
        self.b_pending = deque()
        self.b_ready_cycle = 0
        self.flush = None
        self.accepts = []
        self.gap_req = 0
        self.gap_bank = 0
        self.gap = [None, None]
        self.gap_slots = [set(), set()]
        self.gap_delay = (2, 12)
        self.period_writes = {}
        self.errors = 0
        # write responses draw from their own generator, so that the other traffic does not depend on the error rate
        self.error_random = random.Random(seed + SEED_OFFSET + 500)
        self.error_rate = 0.0
        self.b_error = False
        self.error_due = None
        self.error_responses = 0
        self.error_flows = []
        self.flagged_flows = set()

    # helpers

    def drive_idle(self):
        dut = self.dut
        dut.enable.value = 0
        dut.init_done.value = 0
        dut.sweep_period.value = 0
        dut.exp_base.value = BASE
        dut.exp_size_log2.value = SIZE_LOG2
        dut.exp_head.value = 0
        dut.sweep_req_ready.value = 0
        dut.sweep_rsp_valid.value = 0
        dut.sweep_rsp.value = 0
        dut.flush_busy.value = 0
        dut.flush_flow.value = 0
        dut.flush_rsp_valid.value = 0
        dut.flush_rsp.value = 0
        dut.flush_gap_req.value = 0
        dut.flush_gap_bank.value = 0
        dut.gap_grant.value = 0
        dut.awready.value = 0
        dut.wready.value = 0
        dut.bvalid.value = 0
        dut.bid.value = 0
        dut.bresp.value = 0

    async def start(self):
        self.drive_idle()
        await start_clock(self.dut)
        await reset(self.dut)
        self.dut.init_done.value = 1

    def field(self, name, lane, width):
        return (read(getattr(self.dut, name)) >> (lane * width)) & ((1 << width) - 1)

    # one cycle: inputs are driven at the falling edge, and the handshakes that the next rising
    # edge will take are read once they have settled

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()

    def sample(self):
        dut = self.dut
        if read(dut.awvalid) and read(dut.awready):
            if read(dut.awid) != 3 or read(dut.awlen) != 0 or read(dut.awsize) != 5:
                raise CheckError("export write is not one 32-byte beat with ID 3")
            self.aw.append(read(dut.awaddr))
        if read(dut.wvalid) and read(dut.wready):
            if read(dut.wstrb) != MASK32 or not read(dut.wlast):
                raise CheckError("export beat without every strobe or wlast")
            self.w.append(read(dut.wdata))
        while self.aw and self.w:
            self.record(self.aw.popleft(), self.w.popleft())
        self.check_write_error()
        if read(dut.bvalid):
            _, flow = self.b_pending.popleft()
            if self.b_error:
                self.error_due = flow
                self.error_responses += 1
        if read(dut.flush_done_valid):
            self.flush_complete(read(dut.flush_done_counts))
        self.accepts = []
        valid = read(dut.sweep_req_valid)
        ready = read(dut.sweep_req_ready)
        for lane in range(2):
            if (valid >> lane) & 1 and (ready >> lane) & 1:
                bank = (read(dut.sweep_req_bank) >> lane) & 1
                flow = self.field("sweep_req_flow", lane, 16)
                self.accepts.append((lane, bank, flow))
        self.gap_req = read(dut.gap_req)
        self.gap_bank = read(dut.gap_bank)

    def check_write_error(self):
        """An error response shows as write_error one cycle after its handshake, with the record's flow."""
        dut = self.dut
        error = read(dut.write_error)
        if error != (self.error_due is not None):
            raise CheckError(f"write_error is {error} in cycle {self.cycle}, expected an error for flow "
                             f"{self.error_due}")
        if error:
            if read(dut.write_error_flow) != self.error_due:
                raise CheckError(f"write_error_flow is {read(dut.write_error_flow)}, expected {self.error_due}")
            self.error_flows.append(self.error_due)
        self.error_due = None

    def record(self, address, data):
        expected = BASE + 32 * self.next_index
        if address != expected:
            raise CheckError(f"record at {address:#x}, expected {expected:#x}")
        flow = data & 0xFFFF
        error = (data >> 16) & 1
        zero = (data >> 17) & 0x3FFF
        phase = (data >> 31) & 1
        packets = (data >> 32) & MASK32
        octets = (data >> 64) & ((1 << 64) - 1)
        stamp = (data >> 128) & MASK32
        if zero or data >> 160:
            raise CheckError(f"record of flow {flow} has nonzero reserved bits")
        if phase != self.phase_bit:
            raise CheckError(f"record {self.next_index} has phase {phase}")
        if packets == 0 and not error:
            raise CheckError(f"record of flow {flow} with a zero delta")
        if packets and stamp == 0:
            raise CheckError(f"record of flow {flow} has no last-hit time")
        self.exported[flow][0] += packets
        self.exported[flow][1] += octets
        if error:
            self.flagged_flows.add(flow)
        self.next_index = (self.next_index + 1) % (1 << SIZE_LOG2)
        if self.next_index == 0:
            self.phase_bit ^= 1
        self.records += 1
        self.record_flows.append(flow)
        self.b_pending.append((self.cycle + self.random.randint(1, 40), flow))

    def flush_complete(self, value):
        if self.flush is None or self.flush["done"]:
            raise CheckError("flush completion without an open flush")
        if not all(self.flush["returned"]):
            raise CheckError("flush completed before both lanes returned their counts")
        octets = value & ((1 << 64) - 1)
        packets = (value >> 64) & MASK32
        flow = self.flush["flow"]
        outstanding = [f for _, f in self.b_pending if f == flow]
        if outstanding:
            raise CheckError(f"flush of {flow} completed before a record write of it was answered")
        self.flushed[flow][0] += packets
        self.flushed[flow][1] += octets
        self.flush["done"] = True
        hits = self.hits[flow]
        seen = [self.exported[flow][i] + self.flushed[flow][i] for i in range(2)]
        if seen != hits:
            raise CheckError(f"flow {flow}: {hits} hit before the flush, {seen} exported and flushed")
        self.silent.discard(flow)

    def drive(self):
        dut = self.dut
        phase = self.cycle & 1
        if self.cycle in self.period_writes:
            dut.sweep_period.value = self.period_writes.pop(self.cycle)

        # sweep reads accepted in the last cycle clear their bank and answer later
        for lane, bank, flow in self.accepts:
            packets, octets, last_hit, error = self.banks[lane][bank].clear(flow)
            self.responses[lane].append(
                (self.cycle - 1 + RESPONSE_DELAY, pack_response(bank, flow, pack_counts(packets, octets, last_hit, error)))
            )

        # gaps: the granted slot reaches the counters as an idle read phase of the bank
        grant = 0
        for lane in range(2):
            if (self.gap_req >> lane) & 1 and self.gap[lane] is None:
                bank = (self.gap_bank >> lane) & 1
                delay = self.random.randint(*self.gap_delay)
                arrival = self.cycle + delay + STATS_DELAY[self.size]
                if (arrival & 1) != bank:
                    delay += 1
                self.gap[lane] = self.cycle + delay
            if self.gap[lane] is not None and self.gap[lane] == self.cycle:
                grant |= 1 << lane
                self.gap_slots[lane].add(self.cycle + STATS_DELAY[self.size])
                self.gap[lane] = None
        dut.gap_grant.value = grant

        # counters: a hit in this cycle's read phase, or an idle phase the sweep or a flush may use
        ready = 0
        busy = 0
        flush_flows = 0
        flush_valid = 0
        flush_data = 0
        for lane in range(2):
            gap = self.cycle in self.gap_slots[lane]
            self.gap_slots[lane].discard(self.cycle)
            idle = self.random.random() >= self.hit_rate or gap
            flush = self.flush
            arriving = flush is not None and not flush["done"] and flush["arrival"][lane] == self.cycle
            if arriving:
                idle = False
                flush["first"][lane] = phase
                self.flush_take(lane, phase)
            elif not idle:
                candidates = [f for f in self.hot_flows if f not in self.silent]
                if candidates:
                    flow = self.random.choice(candidates)
                    length = self.random.randint(64, 9000)
                    self.banks[lane][phase].hit(flow, length, self.cycle)
                    self.hits[flow][0] += 1
                    self.hits[flow][1] += length
            if flush is not None and not flush["done"] and flush["arrival"][lane] <= self.cycle:
                if not flush["returned"][lane]:
                    busy |= 1 << lane
                    flush_flows |= flush["flow"] << (16 * lane)
                second = flush["first"][lane] ^ 1
                if flush["second"][lane] is None and not arriving and idle and second == phase:
                    self.flush_take(lane, phase)
                    flush["second"][lane] = self.cycle
                    flush["answer"][lane] = self.cycle + 3
                    idle = False
                if flush["answer"][lane] == self.cycle:
                    flush_valid |= 1 << lane
                    packets, octets, error = flush["counts"][lane]
                    flush_data |= pack_flush(packets, octets, error) << (FLUSH_W * lane)
                    flush["returned"][lane] = True
            if idle:
                ready |= 1 << lane
        # the request's bank decides whether this read phase serves it
        bank_now = read(dut.sweep_req_bank)
        ready &= ~sum(1 << lane for lane in range(2) if ((bank_now >> lane) & 1) != phase)
        dut.sweep_req_ready.value = ready
        dut.flush_busy.value = busy
        dut.flush_flow.value = flush_flows
        dut.flush_rsp_valid.value = flush_valid
        dut.flush_rsp.value = flush_data

        # sweep responses
        valid = 0
        data = 0
        for lane in range(2):
            if self.responses[lane] and self.responses[lane][0][0] == self.cycle:
                valid |= 1 << lane
                data |= self.responses[lane].popleft()[1] << (RSP_W * lane)
        dut.sweep_rsp_valid.value = valid
        dut.sweep_rsp.value = data

        # host ring: random ready, in-order responses after a delay, and the consumer index
        dut.awready.value = int(self.random.random() < 0.7)
        dut.wready.value = int(self.random.random() < 0.7)
        self.b_error = False
        if self.b_pending and self.b_pending[0][0] <= self.cycle:
            dut.bvalid.value = 1
            dut.bid.value = 3
            if self.error_rate:
                self.b_error = self.error_random.random() < self.error_rate
                dut.bresp.value = self.error_random.choice((2, 3) if self.b_error else (0, 1))
        else:
            dut.bvalid.value = 0
            if self.error_rate:
                dut.bresp.value = self.error_random.choice((0, 2))
        if self.consume and self.random.random() < 0.3:
            self.head = read(dut.exp_tail)
        dut.exp_head.value = self.head

    def flush_take(self, lane, bank):
        flow = self.flush["flow"]
        packets, octets, _, error = self.banks[lane][bank].clear(flow)
        counts = self.flush["counts"][lane]
        self.flush["counts"][lane] = (counts[0] + packets, counts[1] + octets, counts[2] or error)

    def open_flush(self, flow, lanes_apart, first=None, lane_first=None):
        self.silent.add(flow)
        first = self.cycle + 3 if first is None else first
        if lane_first is None:
            lane_first = int(self.random.random() < 0.5)
        self.flush = {
            "flow": flow,
            "arrival": [first, first + lanes_apart] if lane_first == 0 else [first + lanes_apart, first],
            "first": [None, None],
            "second": [None, None],
            "answer": [None, None],
            "returned": [False, False],
            "counts": [(0, 0, False), (0, 0, False)],
            "done": False,
        }

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        self.hit_rate = 0.0
        self.consume = True
        for _ in range(limit):
            await self.step()
            if (read(self.dut.idle) and not self.b_pending and not any(self.responses)
                    and all(not bank.rows for lane in self.banks for bank in lane)):
                return
        raise CheckError("export did not drain")

    def check_totals(self):
        for flow, (packets, octets) in self.hits.items():
            left = [0, 0]
            for lane in self.banks:
                for bank in lane:
                    row = bank.rows.get(flow)
                    if row:
                        left[0] += row[0]
                        left[1] += row[1]
            seen = [self.exported[flow][i] + self.flushed[flow][i] + left[i] for i in range(2)]
            if seen != [packets, octets]:
                raise CheckError(f"flow {flow}: {packets} packets and {octets} bytes hit, {seen} accounted")


async def bench(dut, seed):
    tb = ExportBench(dut, seed)
    await tb.start()
    dut.sweep_period.value = 64
    dut.enable.value = 1
    return tb


@cocotb.test()
async def sweep_exports_every_hit(dut):
    """Random hits in both lanes, ring space random, then a drain: every hit is exported once."""
    tb = await bench(dut, 11)
    await tb.run(4000)
    await tb.drain()
    tb.check_totals()
    assert tb.records > 0, "no export record was written"


@cocotb.test()
async def ring_full_holds_records(dut):
    """The host stops consuming, the sweep waits with the ring full, then resumes."""
    tb = await bench(dut, 12)
    tb.consume = False
    await tb.run(3000)
    written = tb.records
    if written >= (1 << SIZE_LOG2):
        raise CheckError(f"{written} records written into a ring of {1 << SIZE_LOG2}")
    await tb.drain()
    tb.check_totals()


@cocotb.test()
async def flush_takes_over_sweep_counts(dut):
    """Flushes of hot flows while the sweep runs, the lanes apart by various distances."""
    tb = await bench(dut, 13)
    for round_index in range(12):
        await tb.run(tb.random.randint(50, 400))
        flow = tb.random.choice(tb.hot_flows)
        tb.open_flush(flow, tb.random.choice([0, 1, 3, 7, 40, 300]))
        for _ in range(5000):
            await tb.step()
            if tb.flush["done"]:
                break
        else:
            raise CheckError(f"flush {round_index} of flow {flow} never completed")
    await tb.drain()
    tb.check_totals()


async def flush_when_swept(tb, flow, lanes_apart, offset):
    """Opens the flush as the sweep asks for flow + offset, so the flow's record is in flight."""
    target = (flow + offset) % tb.flows
    for _ in range(20000):
        await tb.step()
        valid = read(tb.dut.sweep_req_valid)
        if valid and any(tb.field("sweep_req_flow", lane, 16) == target for lane in range(2)
                         if (valid >> lane) & 1):
            break
    else:
        raise CheckError(f"the sweep never reached flow {target}")
    tb.open_flush(flow, lanes_apart)
    for _ in range(5000):
        await tb.step()
        if tb.flush["done"]:
            return
    raise CheckError(f"flush of flow {flow} never completed")


@cocotb.test()
async def flush_meets_sweep(dut):
    """Flushes timed to meet the sweep's read of the same flow, before, during and after it."""
    tb = await bench(dut, 16)
    tb.hit_rate = 0.6
    for round_index in range(24):
        flow = tb.random.choice(tb.hot_flows)
        await flush_when_swept(tb, flow, tb.random.choice([0, 1, 2, 5, 30]), tb.random.randint(-6, 3))
    await tb.drain()
    tb.check_totals()


@cocotb.test()
async def flush_with_ring_full(dut):
    """The sweep holds a record of the flow on a full ring when the flush arrives."""
    tb = await bench(dut, 14)
    tb.consume = False
    flow = tb.hot_flows[1]
    tb.hot_flows = [flow]
    await tb.run(2500)
    tb.open_flush(flow, 20)
    for _ in range(5000):
        await tb.step()
        if tb.flush["done"]:
            break
    else:
        raise CheckError("flush never completed with the ring full")
    await tb.drain()
    tb.check_totals()


@cocotb.test()
async def saturated_lanes_use_gaps(dut):
    """Hits in every read phase of both lanes: the sweep advances only through granted gaps."""
    tb = await bench(dut, 15)
    tb.hit_rate = 1.0
    flows = 0
    for _ in range(6000):
        await tb.step()
        flows += sum(1 for lane, bank, _ in tb.accepts if lane == 0 and bank == 1)
    dut._log.info(f"{flows} flows swept in 6000 cycles of saturated hits")
    if tb.records == 0:
        raise CheckError("no record written while the lanes were saturated")
    await tb.drain()
    tb.check_totals()


@cocotb.test()
async def sweep_pace_on_idle_lanes(dut):
    """With no hits every read phase is free, so the sweep starts a flow every other cycle."""
    tb = await bench(dut, 17)
    tb.hit_rate = 0.0
    dut.sweep_period.value = 1
    first = None
    flows = 0
    for _ in range(4 * tb.flows):
        await tb.step()
        for lane, bank, flow in tb.accepts:
            if lane == 0 and bank == 1:
                flows += 1
                if first is None:
                    first = tb.cycle
        if flows == tb.flows:
            break
    cycles = tb.cycle - first
    dut._log.info(f"{flows} flows swept in {cycles} cycles")
    if cycles > 5 * tb.flows // 2:
        raise CheckError(f"{flows} flows took {cycles} cycles, more than 2.5 cycles a flow")


@cocotb.test()
async def flush_opens_beside_sweep_actions(dut):
    """The flush of F reaches the counters at every cycle from the sweep's first read of F to past the
    record's ring index: a read taken in the opening cycle is an answer due, and a record that takes its
    index in the opening cycle is waited for."""
    tb = await bench(dut, 18)
    tb.hit_rate = 0.5
    cases = [(delay, apart, lane) for delay in range(1, 16) for apart, lane in ((0, 0), (1, 0), (1, 1))]
    for delay, apart, lane in cases:
        flow = tb.random.choice(tb.hot_flows)
        read_cycle = None
        for _ in range(20000):
            await tb.step()
            if any(accept == (0, 0, flow) for accept in tb.accepts):
                read_cycle = tb.cycle
                break
        if read_cycle is None:
            raise CheckError(f"the sweep never read flow {flow}")
        tb.open_flush(flow, apart, first=read_cycle + delay, lane_first=lane)
        for _ in range(5000):
            await tb.step()
            if tb.flush["done"]:
                break
        else:
            raise CheckError(f"flush of flow {flow} opened {delay} cycles after its read never completed")
    await tb.drain()
    tb.check_totals()


@cocotb.test()
async def large_counts_carry_between_chunks(dut):
    """Bank rows with packet and byte counts past 16 and 32 bits, so that every level of the sum carries
    between its 16-bit chunks, and a flow whose packet sum reaches the largest value without passing it."""
    tb = await bench(dut, 19)
    tb.hit_rate = 0.0
    rows = [
        ((0xFFFF, 0x1, 0xFFFF, 0x1), (0xFFFF_FFFF_FFFF, 0x1, 0xFFFF, 0x1_0000_0000_0000)),
        ((0x7FFF_FFFF, 0x1, 0x7FFF_FFFE, 0x0), (0xFFFF, 0xFFFF, 0xFFFF_FFFF, 0xFFFF_FFFF)),
        ((0x1_FFFF, 0xFFFF, 0x8001, 0x7FFF), (0x7FFF_FFFF_FFFF_FFFF, 0x7FFF_FFFF_FFFF_FFFF, 0x1, 0x0)),
        ((0xFFFF_FFFE, 0x1, 0x0, 0x0), (0x1_0000, 0xFFFF_0000, 0x1_FFFF_0000, 0xFFFF_FFFF_0000)),
    ]
    flows = [3, 77, tb.flows // 2 + 1, tb.flows - 2]
    for flow, (packets, octets) in zip(flows, rows):
        for index in range(4):
            lane, bank = divmod(index, 2)
            tb.banks[lane][bank].rows[flow] = [packets[index], octets[index], 100 + index, False]
        tb.hits[flow][0] += sum(packets)
        tb.hits[flow][1] += sum(octets)
    await tb.run(3 * tb.flows)
    await tb.drain()
    tb.check_totals()
    for flow in flows:
        if tb.exported[flow] != tb.hits[flow]:
            raise CheckError(f"flow {flow}: exported {tb.exported[flow]}, the rows held {tb.hits[flow]}")


@cocotb.test()
async def write_errors_name_their_flows(dut):
    """SLVERR and DECERR on record writes, with flushes: each error names its record's flow, and the
    ring and the flushes move on as after a good response."""
    tb = await bench(dut, 18)
    tb.error_rate = 0.5
    tb.hit_rate = 0.5
    for round_index in range(10):
        await tb.run(tb.random.randint(200, 600))
        flow = tb.random.choice(tb.hot_flows)
        tb.open_flush(flow, tb.random.choice([0, 3, 40]))
        for _ in range(5000):
            await tb.step()
            if tb.flush["done"]:
                break
        else:
            raise CheckError(f"flush {round_index} of flow {flow} never completed after error responses")
    await tb.drain()
    tb.check_totals()
    await tb.step()
    if read(dut.exp_tail) != tb.records % (1 << SIZE_LOG2):
        raise CheckError(f"EXP_TAIL is {read(dut.exp_tail)} after {tb.records} records")
    if tb.error_responses < 10 or len(tb.error_flows) != tb.error_responses:
        raise CheckError(f"{len(tb.error_flows)} write_error pulses for {tb.error_responses} error responses")


@cocotb.test()
async def record_sums_saturate(dut):
    """Bank rows whose packet sum passes 2^32 - 1 or whose byte sum passes 2^64 - 1. The record holds the
    largest value of that field and sets its error, and a flow beside them with small counts is exact."""
    tb = await bench(dut, 20)
    tb.hit_rate = 0.0
    mask64 = (1 << 64) - 1
    rows = [
        ((MASK32, 0x1, 0x0, 0x0), (0x10, 0x10, 0x0, 0x0)),
        ((0x8000_0000, 0x8000_0000, 0x8000_0000, 0x8000_0000), (0x1, 0x1, 0x1, 0x1)),
        ((0x1, 0x1, 0x1, 0x1), (mask64, 0x1, 0x0, 0x0)),
        ((0x2, 0x0, 0x1, 0x0), (0x80, 0x0, 0x40, 0x0)),
    ]
    flows = [5, 90, tb.flows // 2 + 3, tb.flows - 3]
    expected = {}
    for flow, (packets, octets) in zip(flows, rows):
        for index in range(4):
            lane, bank = divmod(index, 2)
            tb.banks[lane][bank].rows[flow] = [packets[index], octets[index], 200 + index, False]
        expected[flow] = ([min(sum(packets), MASK32), min(sum(octets), mask64)],
                          sum(packets) > MASK32 or sum(octets) > mask64)
    await tb.run(3 * tb.flows)
    await tb.drain()
    for flow, (counts, error) in expected.items():
        if tb.exported[flow] != counts or (flow in tb.flagged_flows) != error:
            raise CheckError(f"flow {flow}: exported {tb.exported[flow]} with error {flow in tb.flagged_flows}, "
                             f"expected {counts} with error {error}")


def plant_rows(tb, flows):
    """One packet of every flow in each of the four banks, so that every flow swept gives a record."""
    for flow in flows:
        for lane in range(2):
            for bank in range(2):
                tb.banks[lane][bank].rows[flow] = [1, 64, 300, False]
        tb.hits[flow][0] += 4
        tb.hits[flow][1] += 4 * 64


async def sweep_period_blip(tb):
    """SWEEP_PERIOD written 0 and then 1 again four cycles later, as seen at the block's input."""
    tb.period_writes = {tb.cycle + 1: 0, tb.cycle + 5: 1}
    await tb.run(5)


async def reads_after_stop(tb, limit):
    """The sweep reads accepted from now until the first read of flow 0, or until the limit."""
    reads = []
    for _ in range(limit):
        await tb.step()
        for _, _, flow in tb.accepts:
            reads.append(flow)
            if flow == 0:
                return reads
    return reads


def pending_reads(tb, flow):
    valid = read(tb.dut.sweep_req_valid)
    return [lane for lane in range(2) if (valid >> lane) & 1 and tb.field("sweep_req_flow", lane, 16) == flow]


@cocotb.test()
async def sweep_stop_ends_pass_at_flow_read(dut):
    """Saturated hits and slow gaps: SWEEP_PERIOD goes 1, 0, 1 within four cycles while a flow's reads are
    pending. The pass ends after that flow, whose record is still written, and the next pass starts again
    at flow 0."""
    tb = await bench(dut, 21)
    tb.hit_rate = 1.0
    tb.gap_delay = (60, 80)
    dut.sweep_period.value = 1
    stop_flow = 6
    plant_rows(tb, range(3 * stop_flow))
    for _ in range(40 * 160 * stop_flow):
        await tb.step()
        if (0, 0, stop_flow) in tb.accepts:
            break
    else:
        raise CheckError(f"the sweep never read flow {stop_flow}")
    await sweep_period_blip(tb)
    if not pending_reads(tb, stop_flow):
        raise CheckError(f"the reads of flow {stop_flow} ended within the four cycles of zero")
    reads = await reads_after_stop(tb, 4000)
    later = sorted({flow for flow in reads if flow != stop_flow and flow != 0})
    if later:
        raise CheckError(f"flows {later} read after SWEEP_PERIOD was written 0 during flow {stop_flow}")
    if not reads or reads[-1] != 0:
        raise CheckError(f"no read of flow 0 within 4000 cycles of the stop, reads {reads}")
    await tb.run(1000)
    stop_at = tb.record_flows.index(stop_flow) if stop_flow in tb.record_flows else None
    if stop_at is None:
        raise CheckError(f"no record of flow {stop_flow}, the flow being read when the pass was stopped")
    following = tb.record_flows[stop_at + 1:stop_at + 2]
    if following != [0]:
        raise CheckError(f"records after flow {stop_flow}: {tb.record_flows[stop_at + 1:stop_at + 6]}, "
                         "expected the next pass from flow 0")
    await tb.drain()
    tb.check_totals()


@cocotb.test()
async def sweep_stop_while_ring_full(dut):
    """The ring is full and the sweep waits with no flow being read when SWEEP_PERIOD goes 1, 0, 1. The
    records held are written once the host consumes, and the next read is flow 0 of a new pass."""
    tb = await bench(dut, 22)
    tb.hit_rate = 0.0
    tb.consume = False
    dut.sweep_period.value = 1
    ring = (1 << SIZE_LOG2) - 1
    plant_rows(tb, range(ring + 40))
    quiet = 0
    for _ in range(20 * ring):
        await tb.step()
        quiet = 0 if tb.accepts else quiet + 1
        if tb.records == ring and quiet == 50:
            break
    else:
        raise CheckError(f"the sweep did not fill the ring and wait, {tb.records} records")
    held = max(flow for flow in tb.hits if tb.banks[0][1].rows.get(flow) is None)
    await sweep_period_blip(tb)
    tb.consume = True
    reads = await reads_after_stop(tb, 4000)
    if reads != [0]:
        raise CheckError(f"reads {reads[:8]} after the stop with the ring full, expected flow 0 first")
    await tb.run(200)
    if tb.record_flows[ring:] != list(range(ring, held + 1)):
        raise CheckError(f"records after the ring drained: {tb.record_flows[ring:]}, expected flows {ring} "
                         f"to {held}")
    await tb.drain()
    tb.check_totals()


# a pass that may start in the cycle in which a new SWEEP_PERIOD reaches the block shows as a read of flow 0
# within this many cycles
START_SLACK = 3


def flow_zero_requested(tb):
    valid = read(tb.dut.sweep_req_valid)
    return any((valid >> lane) & 1 and tb.field("sweep_req_flow", lane, 16) == 0 for lane in range(2))


async def pass_start(tb, limit):
    """The cycle of the next pass's request for flow 0, or None within the limit."""
    for _ in range(limit):
        await tb.step()
        if flow_zero_requested(tb):
            return tb.cycle
    return None


async def pass_end(tb, limit):
    for _ in range(limit):
        await tb.step()
        if read(tb.dut.idle):
            return
    raise CheckError(f"the pass did not end within {limit} cycles")


async def write_period(tb, value):
    """Writes SWEEP_PERIOD at the next falling edge and returns that cycle."""
    cycle = tb.cycle + 1
    tb.period_writes = {cycle: value}
    await tb.step()
    return cycle


async def lowered_period_starts_pass(dut, seed, lowered):
    """SWEEP_PERIOD 100,000 while a pass runs to its end, then a smaller value: the next pass starts as soon
    as the cycles since the previous start reach the new value. lowered(cycles) gives that value from the
    cycles since the first read of the previous pass."""
    tb = await bench(dut, seed)
    tb.hit_rate = 0.0
    dut.sweep_period.value = 100_000
    first = await pass_start(tb, 100)
    if first is None:
        raise CheckError("the first pass did not start after reset")
    await pass_end(tb, 5 * tb.flows)
    await tb.run(300)
    value = lowered(tb.cycle - first)
    written = await write_period(tb, value)
    started = await pass_start(tb, 2000)
    if started is None:
        raise CheckError(f"no pass within 2000 cycles of SWEEP_PERIOD {value}, written {written - first} cycles "
                         "after the previous pass started")
    dut._log.info(f"pass started {started - written} cycles after SWEEP_PERIOD {value} was written")
    if started - written > START_SLACK:
        raise CheckError(f"the pass started {started - written} cycles after SWEEP_PERIOD {value} was written, "
                         f"more than {START_SLACK}")
    await tb.drain()
    tb.check_totals()


@cocotb.test()
async def period_lowered_to_one_starts_pass(dut):
    """SWEEP_PERIOD goes from 100,000 to 1 after a pass has ended."""
    await lowered_period_starts_pass(dut, 23, lambda cycles: 1)


@cocotb.test()
async def period_lowered_below_elapsed_starts_pass(dut):
    """SWEEP_PERIOD goes from 100,000 to half the cycles since the previous pass started."""
    await lowered_period_starts_pass(dut, 24, lambda cycles: cycles // 2)


@cocotb.test()
async def period_raised_during_pass_delays_next(dut):
    """SWEEP_PERIOD goes from 64 to 8,000 early in a pass that takes about 2,600 cycles. The next pass starts
    8,000 cycles after the previous one, and not when the old value has passed."""
    tb = await bench(dut, 25)
    tb.hit_rate = 0.0
    raised = 8000
    first = await pass_start(tb, 100)
    if first is None:
        raise CheckError("the first pass did not start after reset")
    await tb.run(10)
    await write_period(tb, raised)
    await pass_end(tb, 5 * tb.flows)
    started = await pass_start(tb, raised + 2000)
    if started is None:
        raise CheckError(f"no second pass within {raised + 2000} cycles of the first")
    apart = started - first
    dut._log.info(f"passes started {apart} cycles apart")
    if not raised <= apart <= raised + START_SLACK:
        raise CheckError(f"passes started {apart} cycles apart with SWEEP_PERIOD {raised}")
    await tb.drain()
    tb.check_totals()
