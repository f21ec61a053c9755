import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.model.elog import LEVEL_LEAF, SOURCE_SCRUB, Location
from dv.model.secded import NODE_CODE, RULE_CODE, EccState
from dv.unit import layouts
from dv.unit.common import CheckError, configuration, read, reset, start_clock

NODE_WR = 0
SLOT_WR = 1
OVF_WR = 2
SLOTS = 8


class ScrubLaneBench:
    """One lane with its scrubber: this bench plays admission, plants errors with tokens and checks every
    scrub read's events and every scrub write against its own table model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = configuration(dut)
        self.rng = random.Random(seed)
        self.table = {}
        self.queue = []
        self.next_slot = None
        self.read = None
        self.window_hit = False
        self.events = set()
        self.expected_events = None
        self.fix = None
        self.writes = 0
        self.corrected = 0
        self.reads = 0
        self.read_cycles = []
        self.cancelled = 0
        self.logged = 0
        self.cycle = 0

    def places(self, row):
        """Every row at index `row`, in the order the scrub read meets them."""
        out = []
        for level in range(self.cfg.levels + 1):
            rows = 1 if level == 0 else min(1 << level, self.cfg.level_rows_max)
            if row < rows:
                out += [(tree, level, 0, row) for tree in range(self.cfg.trees)]
        if row < self.cfg.leaf_rows:
            out += [(tree, LEVEL_LEAF, slot, row) for tree in range(self.cfg.trees) for slot in range(SLOTS)]
        return out

    @staticmethod
    def code(place):
        return RULE_CODE if place[1] == LEVEL_LEAF else NODE_CODE

    def token(self, place, data, flips=()):
        tree, level, slot, row = place
        code = self.code(place)
        codeword = code.inject(code.encode(data), flips)
        if level == LEVEL_LEAF:
            word = layouts.token_word(SLOT_WR, tree=tree, row=row, slot=slot, data=codeword)
        else:
            word = layouts.token_word(NODE_WR, tree=tree, level=level, row=row, data=codeword)
        return (layouts.token_slot(word), place, codeword)

    def random_token(self, row=None):
        if row is None:
            row = self.rng.randrange(self.cfg.leaf_rows)
        place = self.rng.choice(self.places(row))
        data = self.rng.getrandbits(self.code(place).k)
        flips = self.rng.sample(range(self.code(place).width), self.rng.choice((0, 0, 1, 1, 2, 3)))
        return self.token(place, data, flips)

    async def start(self):
        dut = self.dut
        layouts.fit_slot_width(len(dut.slot_i))
        dut.slot_i.value = layouts.slot(layouts.SLOT_BUBBLE)
        dut.scrub_period.value = 0
        dut.scrub_ready.value = 0
        await start_clock(dut)
        await reset(dut)
        for row in range(max(self.cfg.leaf_rows, 1 << self.cfg.levels)):
            await FallingEdge(dut.clk)
            dut.slot_i.value = layouts.init_slot(row)
        for row in range(self.cfg.leaf_rows):
            for place in self.places(row):
                self.table[place] = 0

    def expect_read(self, row):
        events = set()
        fix = None
        for place in self.places(row):
            codeword = self.table[place]
            decoded = self.code(place).decode(codeword)
            if decoded.state == EccState.CLEAN:
                continue
            single = decoded.state == EccState.SINGLE
            events.add(Location(SOURCE_SCRUB, int(not single), 0, *place))
            if single and fix is None:
                fix = (place, self.code(place).encode(decoded.data))
        return events, fix

    def close_read(self):
        if self.expected_events is None:
            return
        self.logged += len(self.events)
        if self.events != self.expected_events:
            missing = sorted(map(str, self.expected_events - self.events))
            extra = sorted(map(str, self.events - self.expected_events))
            raise CheckError(f"cycle {self.cycle}: scrub events of row {self.read}: missing {missing}, extra {extra}")
        self.events = set()
        self.expected_events = None

    def apply(self, slot_word, place=None, codeword=None):
        """A slot leaves admission: the table changes in slot order."""
        kind = slot_word >> layouts.PAYLOAD_W
        payload = slot_word & ((1 << layouts.PAYLOAD_W) - 1)
        if kind == layouts.SLOT_TOKEN:
            self.table[place] = codeword
            if self.read is not None and place[3] == self.read and self.fix is not None:
                self.cancelled += not self.window_hit
                self.window_hit = True
        elif kind == layouts.SLOT_SCRUB_RD:
            row = payload & ((1 << layouts.ROW_W) - 1)
            if self.fix is not None and not self.window_hit:
                raise CheckError(f"cycle {self.cycle}: no scrub write for {self.fix[0]} before the next read")
            self.read_cycles.append(self.cycle)
            self.close_read()
            self.reads += 1
            self.read = row
            self.window_hit = False
            self.expected_events, self.fix = self.expect_read(row)
            if self.fix is None:
                self.read = None
        elif kind == layouts.SLOT_SCRUB_WR:
            if self.fix is None or self.window_hit:
                raise CheckError(f"cycle {self.cycle}: scrub write with no correction due (row {self.read})")
            fields = layouts.token_fields(payload & ((1 << layouts.TOKEN_W) - 1))
            place, clean = self.fix
            tree, level, slot, row = place
            leaf = level == LEVEL_LEAF
            want = {"op": SLOT_WR if leaf else NODE_WR, "tree": tree, "level": 0 if leaf else level,
                    "row": row, "slot": slot if leaf else 0, "data": clean}
            wrong = {name: (fields[name], value) for name, value in want.items() if fields[name] != value}
            if wrong:
                raise CheckError(f"cycle {self.cycle}: scrub write of {place}: {wrong}")
            self.table[place] = clean
            self.writes += 1
            self.fix = None
            self.read = None

    async def run(self, cycles, token_rate, aim=0.0):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            if self.next_slot is not None:
                word = self.next_slot
                self.next_slot = None
                dut.slot_i.value = word
                self.apply(word)
            elif self.queue:
                word, place, codeword = self.queue.pop(0)
                dut.slot_i.value = word
                self.apply(word, place, codeword)
            else:
                dut.slot_i.value = layouts.slot(layouts.SLOT_BUBBLE)
            if self.rng.random() < token_rate:
                aimed = self.read is not None and self.rng.random() < aim
                self.queue.append(self.random_token(self.read if aimed else None))
            # the bench leaves the next slot to a waiting token, as admission gives free slots to tokens first
            dut.scrub_ready.value = int(not self.queue)
            await ReadOnly()
            if read(dut.scrub_valid) and not self.queue:
                self.next_slot = read(dut.scrub_slot)
            if read(dut.scrub_event_valid):
                self.events.add(Location.unpack(read(dut.scrub_event_loc)))
            self.corrected += read(dut.scrub_corrected)
            await RisingEdge(dut.clk)
            self.cycle += 1

    async def finish(self):
        self.dut.scrub_period.value = 0
        self.queue.clear()
        await self.run(200, 0.0)
        self.close_read()
        if self.corrected != self.writes:
            raise CheckError(f"{self.corrected} corrections counted for {self.writes} scrub writes")


@cocotb.test()
async def every_error_logged_and_first_corrected(dut):
    """Errors planted in every kind of table are all logged by each pass, and the first correctable row
    of each index is rewritten clean, until only uncorrectable rows are left."""
    bench = ScrubLaneBench(dut, 41)
    await bench.start()
    for _ in range(120):
        bench.queue.append(bench.random_token())
    await bench.run(200, 0.0)
    dut.scrub_period.value = 1
    await bench.run(14000, 0.0)
    await bench.finish()
    dut._log.info("%d scrub reads, %d events, %d scrub writes", bench.reads, bench.logged, bench.writes)
    left = [place for place, codeword in bench.table.items()
            if bench.code(place).decode(codeword).state == EccState.SINGLE]
    if left:
        raise CheckError(f"{len(left)} correctable rows left after the passes, such as {left[:3]}")
    if bench.writes < 50:
        raise CheckError(f"only {bench.writes} scrub writes")


@cocotb.test()
async def writes_to_the_row_cancel(dut):
    """Tokens aimed at the scrubbed row index, in any table, between the scrub read and the scrub write
    drop the correction; the other corrections still land."""
    bench = ScrubLaneBench(dut, 42)
    await bench.start()
    dut.scrub_period.value = 1
    for _ in range(4):
        for _ in range(200):
            bench.queue.append(bench.random_token())
        await bench.run(3000, 0.02, aim=0.6)
    await bench.finish()
    dut._log.info("%d scrub reads, %d events, %d scrub writes, %d corrections cancelled", bench.reads,
                  bench.logged, bench.writes, bench.cancelled)
    if bench.writes < 20 or bench.cancelled < 10:
        raise CheckError(f"only {bench.writes} scrub writes and {bench.cancelled} cancelled corrections")


@cocotb.test()
async def period_paces_reads(dut):
    """Scrub reads leave at least SCRUB_PERIOD cycles apart, and none after the period is cleared."""
    bench = ScrubLaneBench(dut, 43)
    await bench.start()
    period = 57
    dut.scrub_period.value = period
    await bench.run(3000, 0.0)
    gaps = [later - earlier for earlier, later in zip(bench.read_cycles, bench.read_cycles[1:])]
    if len(gaps) < 30 or min(gaps) < period:
        raise CheckError(f"{len(bench.read_cycles)} scrub reads, {min(gaps, default=None)} cycles apart at "
                         f"SCRUB_PERIOD {period}")
    dut.scrub_period.value = 0
    sent = len(bench.read_cycles)
    await bench.run(3 * period, 0.0)
    if len(bench.read_cycles) > sent:
        raise CheckError("a scrub read was sent after SCRUB_PERIOD was cleared")
