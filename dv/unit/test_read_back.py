import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.model.formats import FIELD_WIDTHS, Key, Lengths, OverflowEntry, SlotData
from dv.model.secded import NODE_CODE, OVF_CODE, RULE_CODE, EccState, Secded
from dv.unit.common import CheckError, configuration, read, start_clock

COUNTER_CODE = Secded(129)

ENTRIES = 4
READ_ID = 2
TAGS = 128
LEAF_LEVEL = 12
COUNTER_LEVEL = 13
MAP_LEVEL = 14
OVERFLOW_LEVEL = 15
READ_SOURCE = 2

# packed widths of the package structs on the testbench ports
TOKEN_EXIT_W = 3 + 7 + RULE_CODE.width
OVF_READ_W = 7 + OVF_CODE.width
EXIT_OP_LSB = 7 + RULE_CODE.width
COUNTER_READ_W = 7 + 2 * 138


def row_class(code, codeword):
    state = code.decode(codeword).state
    if state == EccState.CLEAN:
        return 0
    return 1 if state == EccState.SINGLE else 2


def flip(codeword, width, rng, errors):
    """Flips a number of random bits, or the listed positions, counted from the top when negative."""
    positions = rng.sample(range(width), errors) if isinstance(errors, int) else errors
    for position in positions:
        codeword ^= 1 << (position % width)
    return codeword


class Read:
    """One READ with its expected data image, events and completion."""

    def __init__(self, tag, lane, level, tree, row, slot, addr):
        self.tag = tag
        self.lane = lane
        self.level = level
        self.tree = tree
        self.row = row
        self.slot = slot
        self.addr = addr
        self.payload = 0
        self.classes = [0, 0]
        self.error = False
        self.bursts_left = 2 if level == OVERFLOW_LEVEL else 1

    def request(self):
        return (
            (self.tag << 92)
            | (self.lane << 91)
            | (self.tree << 87)
            | (self.level << 83)
            | (self.row << 67)
            | (self.slot << 64)
            | self.addr
        )

    def image(self):
        size = 128 if self.level == OVERFLOW_LEVEL else 64
        status = self.classes[0] | (self.classes[1] << 2)
        return self.payload | (status << (8 * size - 32))

    def events(self):
        found = []
        for bank, value in enumerate(self.classes):
            if value == 0:
                continue
            tree = self.tree if self.level < COUNTER_LEVEL else 0
            slot = self.slot if self.level == LEAF_LEVEL else (bank if self.level == COUNTER_LEVEL else 0)
            found.append(
                (self.row << 16)
                | (slot << 12)
                | (self.level << 8)
                | (tree << 4)
                | (self.lane << 3)
                | (int(value == 2) << 2)
                | READ_SOURCE
            )
        return found


class ReadBackBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = configuration(dut)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.outstanding = {}
        self.sources = []
        self.aw_seen = deque()
        self.data_seen = deque()
        self.beats = []
        self.responses = deque()
        self.expect_events = []
        self.done = 0
        self.aw_ready_rate = 1.0
        self.w_ready_rate = 1.0
        self.b_delay = (1, 4)
        self.error_rate = 0.0
        self.forced_responses = deque()
        self.write_error_due = False
        self.write_errors = 0
        self.error_responses = 0
        self.next_tag = 5
        self.next_addr = 0x1_0000_0000

    async def start(self):
        dut = self.dut
        for name in (
            "read_req_valid",
            "read_req",
            "read_exit_valid",
            "read_exit",
            "ovf_read_valid",
            "ovf_read",
            "counter_read_valid",
            "counter_read",
            "awready",
            "wready",
            "bid",
            "bresp",
            "bvalid",
        ):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await start_clock(dut)
        await self.reset()

    async def reset(self, cycles=4):
        for _ in range(cycles):
            await self.step(reset=True)
        self.outstanding.clear()
        self.sources = []
        self.aw_seen.clear()
        self.data_seen.clear()
        self.beats = []
        self.responses.clear()
        self.expect_events = []
        # every port is quiet in the first cycle after reset
        await self.step()

    def new_read(self, lane, level, errors=0, tree=None, row=None, slot=None, codeword=None):
        rng = self.rng
        tag = self.next_tag
        self.next_tag = (self.next_tag + 29) % TAGS
        addr = self.next_addr
        self.next_addr += 0x80 + 0x40 * rng.randint(0, 3)
        tree = rng.randint(0, self.cfg.trees - 1) if tree is None else tree
        row = rng.randint(0, 0xFFFF) if row is None else row
        slot = rng.randint(0, 7) if slot is None else slot
        read_op = Read(tag, lane, level, tree, row, slot, addr)
        if level == COUNTER_LEVEL:
            words = []
            for bank in (0, 1):
                word = COUNTER_CODE.encode(rng.getrandbits(129))
                word = flip(word, COUNTER_CODE.width, rng, errors[bank] if isinstance(errors, tuple) else errors)
                read_op.classes[bank] = row_class(COUNTER_CODE, word)
                words.append(word)
            read_op.payload = words[0] | (words[1] << 256)
            read_op.source = ("counter", (tag << 276) | (words[1] << 138) | words[0])
        elif level == OVERFLOW_LEVEL:
            if codeword is None:
                codeword = OVF_CODE.encode(rng.getrandbits(OVF_CODE.k))
            word = flip(codeword, OVF_CODE.width, rng, errors)
            read_op.classes[0] = row_class(OVF_CODE, word)
            read_op.payload = word
            read_op.source = ("overflow", (tag << OVF_CODE.width) | word)
        elif level == MAP_LEVEL:
            read_op.tree = tree
            read_op.payload = rng.getrandbits(9)
            read_op.source = ("exit", (5 << EXIT_OP_LSB) | (tag << RULE_CODE.width) | read_op.payload)
        else:
            code = RULE_CODE if level == LEAF_LEVEL else NODE_CODE
            if codeword is None:
                codeword = code.encode(rng.getrandbits(code.k))
            word = flip(codeword, code.width, rng, errors)
            read_op.classes[0] = row_class(code, word)
            read_op.payload = word
            read_op.source = ("exit", (5 << EXIT_OP_LSB) | (tag << RULE_CODE.width) | word)
        return read_op

    async def issue(self, read_op, delay):
        """Pushes the request and schedules its data after delay cycles."""
        if read_op.tag in self.outstanding:
            raise CheckError("testbench reused an outstanding tag")
        for _ in range(500):
            if await self.step(request=read_op):
                break
        else:
            raise CheckError("read_req_ready stayed low")
        self.outstanding[read_op.tag] = read_op
        self.sources.append((self.cycle + delay, read_op))
        # an overflow read's exit leaves the lane after its data
        if read_op.level == OVERFLOW_LEVEL:
            self.sources.append((self.cycle + delay + 20, ("late exit", read_op)))
        if read_op.level == COUNTER_LEVEL:
            self.sources.append((self.cycle + max(delay - 5, 1), ("late exit", read_op)))

    async def step(self, request=None, reset=False):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle += 1
        dut.rst_n.value = int(not reset)
        # read_req_ready comes from a register, so its value at the falling edge holds for the cycle
        if request is not None and not read(dut.read_req_ready):
            request = None
        dut.read_req_valid.value = int(request is not None)
        dut.read_req.value = 0 if request is None else request.request()

        exits = [None, None]
        ovf = [None, None]
        counters = [None, None]
        due = [entry for entry in self.sources if entry[0] <= self.cycle]
        for entry in due:
            _, item = entry
            if isinstance(item, tuple):
                read_op = item[1]
                if exits[read_op.lane] is None:
                    exits[read_op.lane] = (5 << EXIT_OP_LSB) | (read_op.tag << RULE_CODE.width) | rng.getrandbits(64)
                    self.sources.remove(entry)
                continue
            kind, value = item.source
            slots = {"exit": exits, "overflow": ovf, "counter": counters}[kind]
            if slots[item.lane] is None:
                slots[item.lane] = value
                self.sources.remove(entry)
                self.expect_events.extend(item.events())
        dut.read_exit_valid.value = sum(1 << lane for lane in (0, 1) if exits[lane] is not None)
        dut.read_exit.value = sum((exits[lane] or 0) << (TOKEN_EXIT_W * lane) for lane in (0, 1))
        dut.ovf_read_valid.value = sum(1 << lane for lane in (0, 1) if ovf[lane] is not None)
        dut.ovf_read.value = sum((ovf[lane] or 0) << (OVF_READ_W * lane) for lane in (0, 1))
        dut.counter_read_valid.value = sum(1 << lane for lane in (0, 1) if counters[lane] is not None)
        dut.counter_read.value = sum((counters[lane] or 0) << (COUNTER_READ_W * lane) for lane in (0, 1))

        awready = int(rng.random() < self.aw_ready_rate)
        wready = int(rng.random() < self.w_ready_rate)
        dut.awready.value = awready
        dut.wready.value = wready
        response = None
        if self.responses and self.responses[0][0] <= self.cycle:
            response = self.responses[0]
        dut.bvalid.value = int(response is not None)
        dut.bid.value = READ_ID
        dut.bresp.value = 0 if response is None else response[2]

        await ReadOnly()
        if reset:
            for name in ("awvalid", "wvalid", "bready", "read_done_valid", "err_valid", "write_error"):
                if read(getattr(dut, name)):
                    raise CheckError(f"{name} high during reset")
            self.write_error_due = False
            return False
        # an error response of the last cycle shows as write_error in this one
        if read(dut.write_error) != int(self.write_error_due):
            raise CheckError(f"cycle {self.cycle}: write_error {read(dut.write_error)}, expected "
                             f"{int(self.write_error_due)}")
        self.write_errors += read(dut.write_error)
        self.write_error_due = False
        if read(dut.awvalid) and awready:
            self.take_address()
        if read(dut.wvalid) and wready:
            self.take_beat()
        if response is not None and read(dut.bready):
            self.responses.popleft()
            _, read_op, resp, last = response
            read_op.error |= bool(resp & 2)
            self.write_error_due = bool(resp & 2)
            self.error_responses += bool(resp & 2)
            if last:
                read_op.done_due = True
        if read(dut.read_done_valid):
            self.finish_read()
        if read(dut.err_valid):
            location = read(dut.err_loc)
            if location not in self.expect_events:
                raise CheckError(f"cycle {self.cycle}: unexpected read-back event {location:#x}")
            self.expect_events.remove(location)
        return request is not None

    def take_address(self):
        dut = self.dut
        fields = (read(dut.awid), read(dut.awlen), read(dut.awsize), read(dut.awburst), read(dut.awcache))
        if fields != (READ_ID, 1, 5, 1, 3):
            raise CheckError(f"cycle {self.cycle}: address fields {fields}")
        self.aw_seen.append(read(dut.awaddr))
        self.match_bursts()

    def take_beat(self):
        dut = self.dut
        if read(dut.wstrb) != (1 << 32) - 1:
            raise CheckError(f"cycle {self.cycle}: strobes not all set")
        self.beats.append((read(dut.wdata), read(dut.wlast)))
        if len(self.beats) < 2:
            if self.beats[0][1]:
                raise CheckError(f"cycle {self.cycle}: first beat of a burst carries wlast")
            return
        (low, _), (high, last) = self.beats
        self.beats = []
        if not last:
            raise CheckError(f"cycle {self.cycle}: second beat lacks wlast")
        self.data_seen.append(low | (high << 256))
        self.match_bursts()

    def match_bursts(self):
        # a burst's data may be taken before its address
        if not self.aw_seen or not self.data_seen:
            return
        addr = self.aw_seen.popleft()
        data = self.data_seen.popleft()
        owner = None
        for read_op in self.outstanding.values():
            if read_op.addr <= addr < read_op.addr + (128 if read_op.level == OVERFLOW_LEVEL else 64):
                owner = read_op
        if owner is None:
            raise CheckError(f"cycle {self.cycle}: burst to {addr:#x} belongs to no read")
        offset = addr - owner.addr
        expected = (owner.image() >> (8 * offset)) & ((1 << 512) - 1)
        if data != expected:
            raise CheckError(f"cycle {self.cycle}: data of read {owner.tag} at offset {offset} differs")
        owner.bursts_left -= 1
        if self.forced_responses:
            resp = self.forced_responses.popleft()
        else:
            resp = 2 if self.rng.random() < self.error_rate else 0
        delay = self.rng.randint(*self.b_delay)
        self.responses.append((self.cycle + delay, owner, resp, owner.bursts_left == 0))

    def finish_read(self):
        tag = read(self.dut.read_done_tag)
        if tag not in self.outstanding:
            raise CheckError(f"cycle {self.cycle}: read_done for unknown tag {tag}")
        read_op = self.outstanding.pop(tag)
        if not getattr(read_op, "done_due", False):
            raise CheckError(f"cycle {self.cycle}: read {tag} done before its last response")
        if read(self.dut.read_done_error) != int(read_op.error):
            raise CheckError(f"cycle {self.cycle}: read {tag} error flag {int(read_op.error)} expected")
        self.done += 1

    async def drain(self, limit=2000):
        for _ in range(limit):
            if not self.outstanding and not self.sources:
                break
            await self.step()
        else:
            raise CheckError(f"reads never finished: {sorted(self.outstanding)}")
        for _ in range(8):
            await self.step()
        if self.expect_events:
            raise CheckError(f"events never logged: {[hex(event) for event in self.expect_events]}")
        if self.done == 0:
            raise CheckError("no read was checked")


async def bench_of(dut, seed):
    bench = ReadBackBench(dut, seed)
    await bench.start()
    return bench


def levels_of(cfg):
    return list(range(cfg.levels + 1)) + [LEAF_LEVEL, COUNTER_LEVEL, MAP_LEVEL, OVERFLOW_LEVEL]


@cocotb.test()
async def every_table_clean_and_in_error(dut):
    """Reads of every level in both lanes, clean, with a single error and with a double error."""
    bench = await bench_of(dut, 1)
    for errors in (0, 1, 2):
        for lane in (0, 1):
            for level in levels_of(bench.cfg):
                await bench.issue(bench.new_read(lane, level, 0 if level == MAP_LEVEL else errors), 6)
                await bench.drain()
    # counter banks of different classes, and both failing, which gives two events
    for errors in ((1, 0), (0, 2), (2, 1), (1, 1)):
        await bench.issue(bench.new_read(1, COUNTER_LEVEL, errors), 4)
        await bench.drain()
    # single errors in the first and last data bit, a check bit and the overall parity bit, and double
    # errors among them, in every kind of row
    for positions in ([0], [-2], [-1], [-3], [0, -1], [-2, -3], [5, 6], [0, -2]):
        for level in (3, LEAF_LEVEL, OVERFLOW_LEVEL):
            await bench.issue(bench.new_read(0, level, positions), 5)
        await bench.issue(bench.new_read(0, COUNTER_LEVEL, (positions, [])), 5)
        await bench.drain()


@cocotb.test()
async def profile_bits_as_stored(dut):
    """A rule slot and an overflow entry of each profile read back with their profile bits, clean and with
    a single error on a profile bit."""
    bench = await bench_of(dut, 7)
    rng = bench.rng
    checked = 0
    for profile in range(4):
        for lane in (0, 1):
            value = Key(*(rng.getrandbits(width) for width in FIELD_WIDTHS))
            slot_data = SlotData(1, rng.randrange(bench.cfg.flows), value, Lengths(32, 64, 0, 16, 0, 8, 0), profile)
            entry = OverflowEntry(1, rng.randrange(1 << 16), rng.getrandbits(336), rng.getrandbits(336), profile)
            rule_word = RULE_CODE.encode(slot_data.pack())
            entry_word = OVF_CODE.encode(entry.pack())
            if (rule_word >> 393) & 3 != profile or (entry_word >> 689) & 3 != profile:
                raise CheckError(f"profile {profile} is not in codeword bits [394:393] and [690:689]")
            for errors in (0, [393 + profile % 2]):
                await bench.issue(bench.new_read(lane, LEAF_LEVEL, errors, codeword=rule_word), 4)
                await bench.drain()
                checked += 1
            for errors in (0, [689 + profile % 2]):
                await bench.issue(bench.new_read(lane, OVERFLOW_LEVEL, errors, codeword=entry_word), 4)
                await bench.drain()
                checked += 1
    if bench.done != checked:
        raise CheckError(f"{bench.done} reads finished, {checked} issued")


@cocotb.test()
async def entries_out_of_order_under_backpressure(dut):
    """Four reads at once whose data arrives in any order, with a slow slave and error responses."""
    bench = await bench_of(dut, int(cocotb.RANDOM_SEED) + 3)
    rng = bench.rng
    bench.aw_ready_rate = 0.4
    bench.w_ready_rate = 0.5
    bench.b_delay = (1, 30)
    bench.error_rate = 0.2
    levels = levels_of(bench.cfg)
    for _ in range(60):
        for _ in range(rng.randint(1, ENTRIES)):
            read_op = bench.new_read(rng.randint(0, 1), rng.choice(levels), rng.choice((0, 0, 1, 2)))
            await bench.issue(read_op, rng.randint(3, 40))
        for _ in range(rng.randint(0, 30)):
            await bench.step()
    await bench.drain()


@cocotb.test()
async def ready_only_with_a_free_entry(dut):
    """read_req_ready falls with four reads outstanding and rises once one completes."""
    bench = await bench_of(dut, 5)
    bench.b_delay = (40, 40)
    for _ in range(ENTRIES):
        await bench.issue(bench.new_read(0, OVERFLOW_LEVEL, 0), 3)
    await bench.step()
    if read(dut.read_req_ready):
        raise CheckError("read_req_ready high with every entry taken")
    waited = 0
    while not read(dut.read_req_ready):
        await bench.step()
        waited += 1
        if waited > 500:
            raise CheckError("no entry freed")
    if len(bench.outstanding) != ENTRIES - 1:
        raise CheckError("an entry was freed before its read completed")
    await bench.issue(bench.new_read(1, 1, 1), 3)
    await bench.drain()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with reads and bursts in flight, then reads from the first cycle after reset."""
    bench = await bench_of(dut, 7)
    bench.w_ready_rate = 0.3
    for level in (OVERFLOW_LEVEL, COUNTER_LEVEL, LEAF_LEVEL, 2):
        await bench.issue(bench.new_read(level & 1, level, 1), 5)
    for _ in range(12):
        await bench.step()
    await bench.reset(3)
    bench.w_ready_rate = 1.0
    await bench.issue(bench.new_read(1, OVERFLOW_LEVEL, 2), 2)
    await bench.issue(bench.new_read(0, COUNTER_LEVEL, (2, 2)), 2)
    await bench.drain()


@cocotb.test()
async def bus_error_on_either_burst(dut):
    """An error response on the first or the second burst of an overflow read, or on a single burst."""
    bench = await bench_of(dut, 9)
    for responses in ((2, 0), (0, 2), (2, 2), (0, 0)):
        bench.forced_responses.extend(responses)
        await bench.issue(bench.new_read(1, OVERFLOW_LEVEL, 0), 5)
        await bench.drain()
    for resp in (2, 3, 1):
        bench.forced_responses.append(resp)
        await bench.issue(bench.new_read(0, COUNTER_LEVEL, 0), 5)
        await bench.drain()
    bench.forced_responses.clear()
    await bench.step()
    if bench.write_errors != 6 or bench.error_responses != 6:
        raise CheckError(f"{bench.write_errors} write_error pulses and {bench.error_responses} error responses, "
                         f"expected 6 bursts with bit 1 of bresp set")
