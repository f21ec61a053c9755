import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.model.elog import LEVEL_LEAF, LEVEL_OVERFLOW, SOURCE_SCRUB, Location
from dv.model.formats import FIELD_WIDTHS, KEY_WIDTH
from dv.model.secded import NODE_CODE, OVF_CODE, RULE_CODE, EccState
from dv.unit import layouts
from dv.unit.common import CheckError, configuration, read, reset, start_clock

NODE_WR = 0
SLOT_WR = 1
OVF_WR = 2
SLOTS = 8
KEY_MASK = (1 << KEY_WIDTH) - 1
OVF_DECODE = 4


class ScrubLaneBench:
    """One lane with its scrubber: this bench plays admission, plants errors with tokens and checks every
    scrub read's events and every scrub write against its own table model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = configuration(dut)
        self.rng = random.Random(seed)
        self.overflow_rng = random.Random(seed + 1000)
        self.overflow_rate = 0.0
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
        self.masks = []
        self.event_order = []
        self.ovf_fix = None
        self.ovf_corrected = 0
        self.ovf_cancelled = 0
        self.ovf_first = 0
        self.keys = False
        self.write_cycles = []

    def places(self, row):
        """Every row at index `row`, in the order the scrub read meets them."""
        overflow = [(0, LEVEL_OVERFLOW, 0, row)] if row < self.cfg.ovf_entries else []
        return overflow + self.tree_places(row)

    def tree_places(self, row):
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
        return {LEVEL_LEAF: RULE_CODE, LEVEL_OVERFLOW: OVF_CODE}.get(place[1], NODE_CODE)

    def token(self, place, data, flips=()):
        tree, level, slot, row = place
        code = self.code(place)
        codeword = code.inject(code.encode(data), flips)
        if level == LEVEL_OVERFLOW:
            word = layouts.token_word(OVF_WR, row=row, data=codeword >> KEY_WIDTH)
        elif level == LEVEL_LEAF:
            word = layouts.token_word(SLOT_WR, tree=tree, row=row, slot=slot, data=codeword)
        else:
            word = layouts.token_word(NODE_WR, tree=tree, level=level, row=row, data=codeword)
        return (layouts.token_slot(word), place, codeword)

    def overflow_token(self, row=None, counts=(0, 1, 1, 2)):
        rng = self.overflow_rng
        row = rng.randrange(self.cfg.ovf_entries) if row is None or row >= self.cfg.ovf_entries else row
        flips = rng.sample(range(OVF_CODE.width), rng.choice(counts))
        return self.token((0, LEVEL_OVERFLOW, 0, row), rng.getrandbits(OVF_CODE.k), flips)

    def random_token(self, row=None):
        if row is None:
            row = self.rng.randrange(self.cfg.leaf_rows)
        place = self.rng.choice(self.tree_places(row))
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
        for row in range(max(self.cfg.leaf_rows, self.cfg.ovf_entries)):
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
            if place[1] == LEVEL_OVERFLOW:
                if single:
                    self.ovf_fix = {"row": place[3], "clean": OVF_CODE.encode(decoded.data), "age": 0}
            elif single and fix is None:
                fix = (place, self.code(place).encode(decoded.data))
        return events, fix

    def close_read(self):
        if self.expected_events is None:
            return
        self.logged += len(self.events)
        overflow = [event for event in self.expected_events if event.level == LEVEL_OVERFLOW]
        order = [event for _, event in self.event_order]
        if overflow and order[:1] != overflow:
            raise CheckError(f"cycle {self.cycle}: the overflow event of row {self.read} is not the first of "
                             f"its scrub: {[str(event) for event in order]}")
        self.ovf_first += bool(overflow)
        self.check_walk_order(order)
        self.event_order = []
        if self.events != self.expected_events:
            missing = sorted(map(str, self.expected_events - self.events))
            extra = sorted(map(str, self.events - self.expected_events))
            raise CheckError(f"cycle {self.cycle}: scrub events of row {self.read}: missing {missing}, extra {extra}")
        self.events = set()
        self.expected_events = None

    def check_walk_order(self, order):
        """The events of one scrub come in walk order, and those of the leaf row, which are all reported
        in one cycle, come one per cycle without a gap."""
        if self.expected_events is None or not order:
            return
        walk = [(place[0], place[1], place[2]) for place in self.places(order[0].row)]
        ranks = [walk.index((event.tree, event.level, event.slot)) if (event.tree, event.level, event.slot)
                 in walk else -1 for event in order]
        if ranks != sorted(ranks):
            raise CheckError(f"cycle {self.cycle}: scrub events of row {self.read} out of walk order: "
                             f"{[str(event) for event in order]}")
        leaf = [cycle for cycle, event in self.event_order if event.level == LEVEL_LEAF]
        if leaf and leaf[-1] - leaf[0] != len(leaf) - 1:
            raise CheckError(f"cycle {self.cycle}: {len(leaf)} leaf events of row {self.read} took "
                             f"{leaf[-1] - leaf[0] + 1} cycles")

    def step_overflow_fix(self, kind, place):
        """The overflow correction lands after the first slot from the fourth behind the scrub read that
        writes no overflow entry, unless a write to the entry comes first."""
        fix = self.ovf_fix
        if fix is None or kind == layouts.SLOT_SCRUB_RD:
            return
        fix["age"] += 1
        overflow_write = kind == layouts.SLOT_TOKEN and place[1] == LEVEL_OVERFLOW
        if overflow_write and place[3] == fix["row"]:
            self.ovf_cancelled += 1
            self.ovf_fix = None
        elif fix["age"] >= OVF_DECODE and not overflow_write:
            self.table[(0, LEVEL_OVERFLOW, 0, fix["row"])] = fix["clean"]
            self.ovf_corrected += 1
            self.ovf_fix = None

    def apply(self, slot_word, place=None, codeword=None):
        """A slot leaves admission: the table changes in slot order."""
        kind = slot_word >> layouts.PAYLOAD_W
        payload = slot_word & ((1 << layouts.PAYLOAD_W) - 1)
        if kind == layouts.SLOT_TOKEN:
            self.table[place] = codeword
            if place[1] == LEVEL_OVERFLOW:
                self.masks.append(codeword & KEY_MASK)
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
            self.write_cycles.append((self.cycle, place))
            self.fix = None
            self.read = None
        self.step_overflow_fix(kind, place)

    async def run(self, cycles, token_rate, aim=0.0):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            written_row = None
            if self.next_slot is not None:
                word = self.next_slot
                self.next_slot = None
                dut.slot_i.value = word
                self.apply(word)
            elif self.queue:
                word, place, codeword = self.queue.pop(0)
                dut.slot_i.value = word
                self.apply(word, place, codeword)
                written_row = place[3]
            elif self.keys:
                dut.slot_i.value = layouts.key_slot(tuple(self.rng.getrandbits(width) for width in FIELD_WIDTHS))
                self.step_overflow_fix(layouts.SLOT_KEY, None)
            else:
                dut.slot_i.value = layouts.slot(layouts.SLOT_BUBBLE)
                self.step_overflow_fix(layouts.SLOT_BUBBLE, None)
            dut.ovf_mask_valid.value = int(bool(self.masks))
            dut.ovf_mask.value = self.masks[0] if self.masks else 0
            if self.overflow_rng.random() < self.overflow_rate:
                aimed = self.read is not None and self.overflow_rng.random() < aim
                self.queue.append(self.overflow_token(self.read if aimed else None))
            if self.rng.random() < token_rate:
                aimed = self.read is not None and self.rng.random() < aim
                self.queue.append(self.random_token(self.read if aimed else None))
            # the bench leaves the next slot to a waiting token, as admission gives free slots to tokens first,
            # with a key in every slot only an urgent request gets one, and no scrub write is taken behind a
            # token that writes its row index
            ready = not self.queue and (not self.keys or bool(read(dut.scrub_urgent)))
            if written_row is not None and ready:
                offered = read(dut.scrub_slot)
                if offered >> layouts.PAYLOAD_W == layouts.SLOT_SCRUB_WR:
                    fields = layouts.token_fields(offered & ((1 << layouts.TOKEN_W) - 1))
                    ready = fields["row"] != written_row
            dut.scrub_ready.value = int(ready)
            await ReadOnly()
            if read(dut.scrub_valid) and read(dut.scrub_ready):
                self.next_slot = read(dut.scrub_slot)
            if read(dut.scrub_event_valid):
                self.events.add(Location.unpack(read(dut.scrub_event_loc)))
                self.event_order.append((self.cycle, Location.unpack(read(dut.scrub_event_loc))))
            if read(dut.ovf_mask_pop):
                self.masks.pop(0)
            self.corrected += read(dut.scrub_corrected)
            await RisingEdge(dut.clk)
            self.cycle += 1

    async def finish(self):
        self.dut.scrub_period.value = 0
        self.queue.clear()
        await self.run(200, 0.0)
        self.close_read()
        if self.corrected != self.writes + self.ovf_corrected:
            raise CheckError(f"{self.corrected} corrections counted for {self.writes} scrub writes and "
                             f"{self.ovf_corrected} overflow corrections")


@cocotb.test()
async def every_error_logged_and_first_corrected(dut):
    """Errors planted in every kind of table are all logged by each pass, and the first correctable row
    of each index is rewritten clean, until only uncorrectable rows are left."""
    bench = ScrubLaneBench(dut, 41)
    await bench.start()
    for _ in range(120):
        bench.queue.append(bench.random_token())
    for row in range(bench.cfg.ovf_entries):
        bench.queue.append(bench.overflow_token(row, counts=(1, 1, 1, 2)))
    await bench.run(200, 0.0)
    dut.scrub_period.value = 1
    await bench.run(14000, 0.0)
    await bench.finish()
    dut._log.info("%d scrub reads, %d events, %d scrub writes, %d overflow corrections, %d overflow events first",
                  bench.reads, bench.logged, bench.writes, bench.ovf_corrected, bench.ovf_first)
    left = [place for place, codeword in bench.table.items()
            if bench.code(place).decode(codeword).state == EccState.SINGLE]
    if left:
        raise CheckError(f"{len(left)} correctable rows left after the passes, such as {left[:3]}")
    if bench.writes < 50 or bench.ovf_corrected < 6 or bench.ovf_first < 8:
        raise CheckError(f"only {bench.writes} scrub writes, {bench.ovf_corrected} overflow corrections and "
                         f"{bench.ovf_first} overflow events")


@cocotb.test()
async def writes_to_the_row_cancel(dut):
    """Tokens aimed at the scrubbed row index, in any table, between the scrub read and the scrub write
    drop the correction; the other corrections still land."""
    bench = ScrubLaneBench(dut, 42)
    await bench.start()
    bench.overflow_rate = 0.02
    dut.scrub_period.value = 1
    for _ in range(4):
        for _ in range(200):
            bench.queue.append(bench.random_token())
        await bench.run(3000, 0.02, aim=0.6)
    await bench.finish()
    dut._log.info("%d scrub reads, %d events, %d scrub writes, %d corrections cancelled, %d overflow corrections, "
                  "%d cancelled", bench.reads, bench.logged, bench.writes, bench.cancelled, bench.ovf_corrected,
                  bench.ovf_cancelled)
    if bench.writes < 20 or bench.cancelled < 10 or bench.ovf_corrected < 10 or bench.ovf_cancelled < 3:
        raise CheckError(f"only {bench.writes} scrub writes, {bench.cancelled} cancelled corrections, "
                         f"{bench.ovf_corrected} overflow corrections and {bench.ovf_cancelled} cancelled")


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


@cocotb.test()
async def hint_overtakes_waiting_walk_read(dut):
    """With a key in every slot, a walk read that waits for an opportunity does not hold back the hint of a
    correctable row that a key met after the read began to wait: the row is corrected within the
    specification's bound from the key's error result, long before the walk read is overdue."""
    bench = ScrubLaneBench(dut, 44)
    await bench.start()
    period = 1024
    share, maint_share = 8, 8
    bound = (4 * maint_share * (share + 1) + 2 * bench.cfg.max_batch + 2 * bench.cfg.latency + 8)
    if bound >= period:
        raise CheckError(f"the bound of {bound} cycles does not separate a hint from an overdue walk read")
    dut.scrub_period.value = 1
    await bench.run(200, 0.0)
    walked = bench.reads
    bench.keys = True
    dut.scrub_period.value = period
    waiting = None
    for _ in range(period + 200):
        await bench.run(1, 0.0)
        if read(dut.scrub_valid) and not read(dut.scrub_urgent):
            waiting = bench.cycle
            break
    if waiting is None or walked < 2:
        raise CheckError(f"no walk read waiting for a slot after {walked} walk reads")
    await bench.run(4, 0.0)
    root = (0, 0, 0, 0)
    bench.queue.append(bench.token(root, 0, (5,)))
    planted = bench.cycle
    # the first key behind the token meets the row and its result leaves the lane LAT cycles later
    error_result = planted + 1 + bench.cfg.latency
    await bench.run(bound + bench.cfg.latency + 100, 0.0)
    fixed = [cycle for cycle, place in bench.write_cycles if place == root]
    dut._log.info("walk read waiting from cycle %d, row planted at %d, its scrub writes at %s, bound %d",
                  waiting, planted, fixed, bound)
    if not fixed or fixed[0] > error_result + bound:
        raise CheckError(f"root row of tree 0 written back at {fixed[:1]}, later than cycle "
                         f"{error_result + bound} ({bound} cycles after the first error result)")
    bench.keys = False
    await bench.finish()


@cocotb.test()
async def many_errors_drain_in_walk_order(dut):
    """A scrub read that meets a failing row in every level of every tree and in many leaf slots logs them
    all, in walk order, the leaf ones one per cycle."""
    bench = ScrubLaneBench(dut, 45)
    await bench.start()
    row = 1
    for place in bench.places(row):
        if place[1] == LEVEL_LEAF and bench.rng.random() < 0.3:
            continue
        flips = bench.rng.sample(range(bench.code(place).width), bench.rng.choice((1, 2)))
        bench.queue.append(bench.token(place, bench.rng.getrandbits(bench.code(place).k), flips))
    await bench.run(len(bench.queue) + 20, 0.0)
    dut.scrub_period.value = 1
    await bench.run(3000, 0.0)
    await bench.finish()
    dut._log.info("%d scrub reads, %d events, %d scrub writes", bench.reads, bench.logged, bench.writes)
    if bench.logged < len(bench.places(row)) // 2:
        raise CheckError(f"only {bench.logged} events logged")
