import collections
import math
import random

import cocotb
import numpy
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.model.commands import Opcode
from dv.unit import layouts
from dv.unit.common import CheckError, configuration, read, reset, start_clock

# tuser: profile [31:30], length [29:16], tag [15:0]
PROFILE_SHIFT = 30
PROFILES = 4
LENGTH_SHIFT = 16
LENGTH_MAX = (1 << 14) - 1
TAG_MAX = (1 << 16) - 1


def pack_tuser(profile, length, tag):
    return (profile << PROFILE_SHIFT) | (length << LENGTH_SHIFT) | tag


class AdmitBench:
    """Keys, single tokens, a scrubber and a statistics sweep that all want slots, checked per cycle."""

    def __init__(self, dut, token_share=8, maint_share=8):
        self.dut = dut
        self.cfg = configuration(dut)
        self.token_share = token_share
        self.maint_share = maint_share
        self.key_rate = 1.0
        self.tokens = True
        self.batch_len = 1
        self.batch_lengths = None
        self.group_len = None
        self.batch_popped = 0
        self.token_rng = random.Random(47)
        self.trace = None
        self.scrub = False
        self.scrub_urgent = False
        self.gaps = False
        self.rng = random.Random(31)
        self.scrub_row = 0
        self.scrub_write = 0
        self.gap_bank = 0
        self.gap_switch = None
        self.gap_since = 0
        self.gap_wait_max = 0
        self.counts = {}
        self.cycle = 0
        self.user_rng = random.Random(53)
        self.key_user = 0
        self.keys_in_flight = collections.deque()

    def count(self, name, step=1):
        self.counts[name] = self.counts.get(name, 0) + step

    async def start(self, clock=True):
        dut = self.dut
        if not clock:
            await FallingEdge(dut.clk)
        dut.key_valid.value = 0
        dut.key_tuser.value = 0
        dut.tok_valid.value = 0
        dut.tok_op.value = layouts.TOKEN_OPS[Opcode.NODE_WR]
        dut.tok_tag.value = 0
        dut.tok_batch_len.value = 1
        dut.token_share.value = self.token_share
        dut.maint_share.value = self.maint_share
        dut.tables_init_done.value = 1
        dut.scrub_valid.value = 0
        dut.scrub_urgent.value = 0
        dut.scrub_write.value = 0
        dut.scrub_row.value = 0
        dut.gap_req.value = 0
        dut.gap_bank.value = 0
        if clock:
            await start_clock(dut)
        await reset(dut)
        while not read(dut.init_done):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            # the sweep holds its request through the grant cycle and turns to the other bank at the next edge
            if self.gap_switch is not None and self.cycle >= self.gap_switch:
                self.gap_bank ^= 1
                self.gap_switch = None
                self.gap_since = self.cycle
            dut.key_valid.value = int(self.rng.random() < self.key_rate)
            self.key_user = self.next_key_user()
            dut.key_tuser.value = pack_tuser(*self.key_user)
            dut.tok_valid.value = int(self.tokens)
            dut.tok_tag.value = self.cycle & 0xFF
            # only the head token of a batch carries its length
            if self.group_len is None:
                self.group_len = self.token_rng.choice(self.batch_lengths) if self.batch_lengths else self.batch_len
            dut.tok_batch_len.value = 0 if self.batch_popped else self.group_len
            dut.scrub_valid.value = int(self.scrub)
            dut.scrub_urgent.value = int(self.scrub_urgent)
            dut.scrub_write.value = self.scrub_write
            dut.scrub_row.value = self.scrub_row
            dut.gap_req.value = int(self.gaps)
            dut.gap_bank.value = self.gap_bank
            await ReadOnly()
            accepted = read(dut.key_valid) and read(dut.key_ready)
            taken = read(dut.scrub_valid) and read(dut.scrub_ready)
            popped = read(dut.tok_pop)
            if popped:
                self.batch_popped = (self.batch_popped + 1) % self.group_len
                if not self.batch_popped:
                    self.group_len = None
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            self.count("keys", accepted)
            if self.trace is not None:
                self.trace.append(accepted)
            if accepted:
                self.keys_in_flight.append(self.key_user)
            self.count("tokens", popped)
            self.check_slot(taken)

    def next_key_user(self):
        # the extremes of every field are drawn as often as the rest
        rng = self.user_rng
        profile = rng.randrange(PROFILES)
        length = rng.choice((0, LENGTH_MAX, rng.randrange(LENGTH_MAX + 1)))
        tag = rng.choice((0, TAG_MAX, rng.randrange(TAG_MAX + 1)))
        return profile, length, tag

    def check_key_slot(self):
        # a key slot leaves in admission order two edges after its transfer, with its tuser fields unchanged
        dut = self.dut
        if len(self.keys_in_flight) > 2:
            raise CheckError(f"cycle {self.cycle}: {len(self.keys_in_flight)} accepted keys have not left "
                             f"admission after two cycles")
        if read(dut.slot_kind) != layouts.SLOT_KEY:
            return
        if not self.keys_in_flight:
            raise CheckError(f"cycle {self.cycle}: key slot with no accepted key")
        profile, length, tag = self.keys_in_flight.popleft()
        got = (read(dut.slot_profile), read(dut.slot_length), read(dut.slot_key_tag))
        if got != (profile, length, tag):
            raise CheckError(f"cycle {self.cycle}: key slot with profile, length and tag {got}, "
                             f"accepted as {(profile, length, tag)}")
        self.count(f"profile{profile}")

    def check_slot(self, taken):
        # a scrub slot handed over in a cycle is on slot_out from the next edge on
        dut = self.dut
        self.check_key_slot()
        kind = read(dut.slot_kind)
        if taken:
            want_kind = layouts.SLOT_SCRUB_WR if self.scrub_write else layouts.SLOT_SCRUB_RD
            if kind != want_kind or read(dut.slot_row) != self.scrub_row:
                raise CheckError(f"cycle {self.cycle}: slot kind {kind} row {read(dut.slot_row)} after the scrub "
                                 f"transfer, expected kind {want_kind} row {self.scrub_row}")
            self.count("scrub_slots")
            self.scrub_row = (self.scrub_row + 1) % 32
            self.scrub_write ^= 1
        elif kind in (layouts.SLOT_SCRUB_RD, layouts.SLOT_SCRUB_WR):
            raise CheckError(f"cycle {self.cycle}: scrub slot kind {kind} that was never handed over")
        self.count("bubbles", kind == layouts.SLOT_BUBBLE)
        self.count("key_slots", kind == layouts.SLOT_KEY)
        if read(dut.gap_grant):
            if not self.gaps:
                raise CheckError(f"cycle {self.cycle}: gap granted with no request")
            if kind != layouts.SLOT_BUBBLE or read(dut.phase_o) != self.gap_bank:
                raise CheckError(f"cycle {self.cycle}: gap granted on slot kind {kind} in phase "
                                 f"{read(dut.phase_o)} for bank {self.gap_bank}")
            self.count(f"gaps{self.gap_bank}")
            self.gap_switch = self.cycle + 1
            self.gap_wait_max = max(self.gap_wait_max, self.cycle - self.gap_since)

    async def measure(self, cycles):
        before = dict(self.counts)
        await self.run(cycles)
        return {name: value - before.get(name, 0) for name, value in self.counts.items()}


@cocotb.test()
async def saturated_keys_tokens_and_maintenance(dut):
    """With keys, tokens, overdue scrubs and gap requests in every cycle, keys keep seven slots in eight
    and maintenance takes one reserved slot in M, serving both statistics banks."""
    for maint_share in (2, 8):
        bench = AdmitBench(dut, token_share=8, maint_share=maint_share)
        bench.scrub = bench.scrub_urgent = bench.gaps = True
        await bench.start(clock=maint_share == 2)
        await bench.run(500)
        window = 8000
        got = await bench.measure(window)
        ticks = window / 8
        maintenance = got.get("scrub_slots", 0) + got.get("gaps0", 0) + got.get("gaps1", 0)
        dut._log.info("M=%d: %s", maint_share, got)
        if got["keys"] + 1 < 7 * window / 8:
            raise CheckError(f"M={maint_share}: {got['keys']} keys in {window} cycles")
        if not ticks / maint_share - 2 <= maintenance <= ticks / maint_share + 2:
            raise CheckError(f"M={maint_share}: {maintenance} maintenance slots in {ticks:.0f} ticks")
        if min(got.get("gaps0", 0), got.get("gaps1", 0), got.get("scrub_slots", 0)) < maintenance / 8:
            raise CheckError(f"M={maint_share}: one maintenance kind starves: {got}")
        # a gap request waits at most 4·M ticks, a tick is at most N + 1 cycles apart, and the slot
        # lands a few cycles after its opportunity
        bound = 4 * maint_share * 9 + 8
        dut._log.info("M=%d: longest gap wait %d cycles, bound %d", maint_share, bench.gap_wait_max, bound)
        if bench.gap_wait_max > bound:
            raise CheckError(f"M={maint_share}: a gap request waited {bench.gap_wait_max} cycles")


@cocotb.test()
async def free_slots_serve_maintenance(dut):
    """Without overdue requests, scrubs and gaps take only slots that no key or token wanted."""
    bench = AdmitBench(dut, token_share=8, maint_share=8)
    bench.key_rate = 0.6
    bench.tokens = False
    bench.scrub = bench.gaps = True
    await bench.start()
    got = await bench.measure(4000)
    dut._log.info("%s", got)
    # keys are counted where they leave admission, in the same cycles as the maintenance slots
    offered_free = 4000 - got["key_slots"]
    if got.get("scrub_slots", 0) < 100 or got.get("gaps0", 0) < 100 or got.get("gaps1", 0) < 100:
        raise CheckError(f"free slots were not used for maintenance: {got}")
    if got.get("scrub_slots", 0) + got.get("gaps0", 0) + got.get("gaps1", 0) > offered_free:
        raise CheckError(f"maintenance took key slots: {got}")


@cocotb.test()
async def waits_for_every_table(dut):
    """Admission opens only when its own walk and the other tables' walks are done."""
    bench = AdmitBench(dut)
    dut.tables_init_done.value = 0
    dut.key_valid.value = 1
    dut.key_tuser.value = 0
    dut.tok_valid.value = 0
    dut.tok_op.value = layouts.TOKEN_OPS[Opcode.NODE_WR]
    dut.tok_batch_len.value = 1
    dut.token_share.value = 8
    dut.maint_share.value = 8
    dut.scrub_valid.value = 1
    dut.scrub_urgent.value = 1
    dut.scrub_write.value = 0
    dut.scrub_row.value = 0
    dut.gap_req.value = 1
    dut.gap_bank.value = 0
    await start_clock(dut)
    await reset(dut)
    for cycle in range(bench.cfg.level_rows_max + bench.cfg.leaf_rows + 200):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if read(dut.init_done) or read(dut.key_ready) or read(dut.scrub_ready) or read(dut.gap_grant):
            raise CheckError(f"cycle {cycle}: admission opened before the other tables were ready")
    await FallingEdge(dut.clk)
    dut.tables_init_done.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    await ReadOnly()
    if not read(dut.init_done) or not read(dut.key_ready):
        raise CheckError("admission did not open once every table was ready")


@cocotb.test()
async def saved_credit_bound(dut):
    """Credit saved while no token waits is spent later, so a window holds at most the largest batch in
    token slots beyond one slot in N."""
    bench = AdmitBench(dut, token_share=8, maint_share=2)
    bench.tokens = False
    bench.scrub = bench.scrub_urgent = bench.gaps = True
    await bench.start()
    await bench.run(400)
    bench.tokens = True
    window = 8000
    got = await bench.measure(window)
    dut._log.info("after a full credit: %s", got)
    if got["keys"] + 1 + bench.cfg.max_batch < 7 * window / 8:
        raise CheckError(f"{got['keys']} keys in {window} cycles, below the bound with a saved credit")


@cocotb.test()
async def odd_token_share(dut):
    """At an odd N the ticks still alternate parity, keys keep N-1 slots in N and both banks get gaps."""
    bench = AdmitBench(dut, token_share=7, maint_share=2)
    bench.scrub = bench.scrub_urgent = bench.gaps = True
    await bench.start()
    await bench.run(500)
    window = 7000
    got = await bench.measure(window)
    dut._log.info("N=7: %s", got)
    if got["keys"] + 1 < 6 * window / 7:
        raise CheckError(f"N=7: {got['keys']} keys in {window} cycles")
    if min(got.get("gaps0", 0), got.get("gaps1", 0)) < 50:
        raise CheckError(f"N=7: gaps of one bank starve: {got}")


@cocotb.test()
async def opportunities_beside_batches(dut):
    """With batches of the largest length, keys in every cycle, an overdue scrub and gap requests, an
    opportunity taken while a batch holds the reserved slot back keeps its slot: every gap request is
    granted within 4·M ticks plus one batch, and keys keep their share."""
    token_share, maint_share = 2, 2
    bench = AdmitBench(dut, token_share=token_share, maint_share=maint_share)
    bench.batch_len = bench.cfg.max_batch
    bench.scrub = bench.scrub_urgent = bench.gaps = True
    await bench.start()
    await bench.run(200)
    bench.gap_wait_max = 0
    window = 4000
    got = await bench.measure(window)
    # a tick is at most N + 1 cycles apart, the slot of a taken opportunity waits behind at most one
    # batch, and lands a few cycles after its opportunity
    bound = 4 * maint_share * (token_share + 1) + bench.cfg.max_batch + 8
    dut._log.info("N=%d M=%d batches of %d: %s, longest gap wait %d cycles, bound %d", token_share, maint_share,
                  bench.batch_len, got, bench.gap_wait_max, bound)
    if min(got.get("gaps0", 0), got.get("gaps1", 0), got.get("scrub_slots", 0)) < 50:
        raise CheckError(f"one maintenance kind starves beside batches: {got}")
    if bench.gap_wait_max > bound:
        raise CheckError(f"a gap request waited {bench.gap_wait_max} cycles beside batches, bound {bound}")
    if got["keys"] + 1 + bench.cfg.max_batch < (token_share - 1) * window / token_share:
        raise CheckError(f"{got['keys']} keys in {window} cycles beside batches at N={token_share}")


@cocotb.test()
async def unused_reservation_goes_to_token(dut):
    """A reserved maintenance slot whose scrub request has gone by the time the slot comes (served by a
    free slot or cancelled) goes to a waiting single token, so with keys and single tokens always waiting
    and no gap request, no slot leaves admission empty."""
    bench = AdmitBench(dut, token_share=8, maint_share=2)
    bench.scrub_urgent = True
    await bench.start()
    await bench.run(100)
    before = dict(bench.counts)
    for _ in range(6000):
        bench.scrub = bench.rng.random() < 0.5
        await bench.run(1)
    got = {name: value - before.get(name, 0) for name, value in bench.counts.items()}
    dut._log.info("scrub requests withdrawn at random: %s", got)
    if got.get("scrub_slots", 0) < 20:
        raise CheckError(f"too few scrub slots to show anything: {got}")
    if got.get("bubbles", 0):
        raise CheckError(f"{got['bubbles']} slots left admission empty while keys and single tokens waited")


def worst_windows(trace, widths, token_share, max_batch):
    """For each window width W, the fewest keys in any W consecutive cycles of the trace and the margin over
    W - ceil(W/N) - B - 1, the least the slot share and the batch credit leave to keys."""
    sums = numpy.concatenate(([0], numpy.cumsum(numpy.asarray(trace, dtype=numpy.int64))))
    worst = {}
    for width in widths:
        keys = sums[width:] - sums[:-width]
        start = int(numpy.argmin(keys))
        bound = width - math.ceil(width / token_share) - max_batch - 1
        worst[width] = (int(keys[start]), bound, start)
    return worst


def check_key_windows(dut, label, trace, token_share, max_batch):
    """Check the key bound on every window of a set of widths, at every start in the trace."""
    cycles = len(trace)
    widths = sorted(width for width in set(range(1, 257)) | {500, 1000, 2000, 6000, 10000, 50000, cycles}
                    if width <= cycles)
    worst = worst_windows(trace, widths, token_share, max_batch)
    for width in (6000, cycles):
        if width in worst:
            keys, bound, start = worst[width]
            dut._log.info("measured: %s worst window of %d cycles from cycle %d: %d keys (%.4f per cycle), "
                          "bound %d", label, width, start, keys, keys / width, bound)
    tightest = min(worst.items(), key=lambda item: item[1][0] - item[1][1])
    dut._log.info("%s: smallest margin over the bound %d keys, in a window of %d cycles", label,
                  tightest[1][0] - tightest[1][1], tightest[0])
    short = [(width, keys, bound, start) for width, (keys, bound, start) in worst.items() if keys < bound]
    if short:
        width, keys, bound, start = min(short, key=lambda item: item[1] - item[2])
        raise CheckError(f"{label}: {len(short)} window widths below the bound, worst {keys} keys "
                         f"in the {width} cycles from cycle {start}, bound {bound}")


@cocotb.test()
async def sustained_key_rate(dut):
    """Keys in every cycle, a token FIFO that never empties (single tokens and largest batches mixed), and an
    overdue scrub and gap requests always raised: in every window of W cycles keys keep all but
    ceil(W/N) + B + 1 slots, so seven keys in eight over a long run."""
    token_share = 8
    for maint_share in (8, 2):
        bench = AdmitBench(dut, token_share=token_share, maint_share=maint_share)
        bench.batch_lengths = (1, bench.cfg.max_batch)
        bench.scrub = bench.scrub_urgent = bench.gaps = True
        await bench.start(clock=maint_share == 8)
        await bench.run(1000)
        cycles = 100_000
        bench.trace = []
        got = await bench.measure(cycles)
        max_batch = bench.cfg.max_batch
        maintenance = got.get("scrub_slots", 0) + got.get("gaps0", 0) + got.get("gaps1", 0)
        dut._log.info("N=%d M=%d B=%d: %s", token_share, maint_share, max_batch, got)
        dut._log.info("measured: N=%d M=%d B=%d: %.4f keys per cycle over %d cycles", token_share, maint_share,
                      max_batch, got["keys"] / cycles, cycles)
        if got["tokens"] < cycles / (4 * token_share) or maintenance < cycles / (4 * token_share * maint_share):
            raise CheckError(f"M={maint_share}: tokens or maintenance hardly entered, nothing was contended: {got}")

        check_key_windows(dut, f"M={maint_share}", bench.trace, token_share, max_batch)


@cocotb.test()
async def withdrawn_reservations_keep_key_share(dut):
    """A reserved slot whose overdue scrub has gone by the time it comes, with only batches waiting, stays
    within the tick that reserved it, so keys still keep all but ceil(W/N) + B + 1 slots of every window."""
    token_share, maint_share = 8, 2
    bench = AdmitBench(dut, token_share=token_share, maint_share=maint_share)
    bench.batch_lengths = (bench.cfg.max_batch,)
    bench.scrub_urgent = True
    await bench.start()
    await bench.run(1000)
    cycles = 20_000
    bench.trace = []
    before = dict(bench.counts)
    for _ in range(cycles):
        bench.scrub = bench.rng.random() < 0.5
        await bench.run(1)
    got = {name: value - before.get(name, 0) for name, value in bench.counts.items()}
    dut._log.info("scrub requests withdrawn at random, batches of %d: %s", bench.cfg.max_batch, got)
    dut._log.info("measured: withdrawn scrubs: %.4f keys per cycle over %d cycles", got["keys"] / cycles, cycles)
    # reservations wait behind whole batches, so at the full size's B = 64 fewer scrubs get through
    if got.get("scrub_slots", 0) < cycles / (8 * token_share * maint_share) or got["tokens"] < cycles / (4 * token_share):
        raise CheckError(f"too few scrub or token slots to show anything: {got}")
    check_key_windows(dut, "withdrawn scrubs", bench.trace, token_share, bench.cfg.max_batch)


@cocotb.test()
async def random_updates_keep_key_share(dut):
    """Batches of random length, scrub requests that come and go, and gap requests of both banks beside keys
    in every cycle: keys keep all but ceil(W/N) + B + 1 slots of every window."""
    token_share, maint_share = 8, 3
    bench = AdmitBench(dut, token_share=token_share, maint_share=maint_share)
    max_batch = bench.cfg.max_batch
    bench.batch_lengths = (1, 1, 2, 3, max_batch // 2, max_batch - 1, max_batch)
    bench.scrub_urgent = bench.gaps = True
    await bench.start()
    await bench.run(1000)
    cycles = 30_000
    bench.trace = []
    before = dict(bench.counts)
    for _ in range(cycles):
        bench.scrub = bench.rng.random() < 0.7
        await bench.run(1)
    got = {name: value - before.get(name, 0) for name, value in bench.counts.items()}
    dut._log.info("random batches and scrub requests: %s", got)
    dut._log.info("measured: random updates: %.4f keys per cycle over %d cycles", got["keys"] / cycles, cycles)
    if got.get("scrub_slots", 0) < cycles / (4 * token_share * maint_share) or got["tokens"] < cycles / (4 * token_share):
        raise CheckError(f"too few scrub or token slots to show anything: {got}")
    check_key_windows(dut, "random updates", bench.trace, token_share, max_batch)


@cocotb.test()
async def key_fields_reach_slot(dut):
    """Keys of every profile, with the extreme lengths and tags, beside single tokens, batches, scrubs and
    gaps: each key slot carries the profile, length and tag that its key was accepted with."""
    bench = AdmitBench(dut, token_share=4, maint_share=2)
    bench.key_rate = 0.8
    bench.batch_lengths = (1, 2, bench.cfg.max_batch)
    bench.scrub = bench.scrub_urgent = bench.gaps = True
    await bench.start()
    got = await bench.measure(6000)
    dut._log.info("%s", got)
    checked = [got.get(f"profile{profile}", 0) for profile in range(PROFILES)]
    if min(checked) < 500:
        raise CheckError(f"too few key slots checked per profile: {checked}")
    if sum(checked) + len(bench.keys_in_flight) != got["keys"]:
        raise CheckError(f"{got['keys']} keys accepted, {sum(checked)} checked and "
                         f"{len(bench.keys_in_flight)} still in admission")


class TokenRowBench:
    """No keys and a single token waiting in every cycle, all writing one row, beside one scrub request
    whose grant is checked against the token on the slot output."""

    def __init__(self, dut, token_row, token_share=8, maint_share=2):
        self.dut = dut
        self.token_row = token_row
        self.token_share = token_share
        self.maint_share = maint_share
        self.cycle = 0
        self.against_token = 0

    async def start(self):
        bench = AdmitBench(self.dut, token_share=self.token_share, maint_share=self.maint_share)
        await bench.start()
        for _ in range(4):
            await self.step(None)
        kind, row = self.slot()
        if (kind, row) != (layouts.SLOT_TOKEN, self.token_row):
            raise CheckError(f"cycle {self.cycle}: slot kind {kind} row {row} after four cycles of single tokens "
                             f"and no keys, expected a token for row {self.token_row}")

    def slot(self):
        return read(self.dut.slot_kind), read(self.dut.slot_row)

    async def step(self, request):
        """One cycle with request None or (write, row); returns whether the request was granted."""
        dut = self.dut
        write, row = request if request is not None else (0, 0)
        await FallingEdge(dut.clk)
        dut.key_valid.value = 0
        dut.tok_valid.value = 1
        dut.tok_tag.value = self.token_row
        dut.tok_batch_len.value = 1
        dut.scrub_valid.value = int(request is not None)
        dut.scrub_urgent.value = 1
        dut.scrub_write.value = write
        dut.scrub_row.value = row
        dut.gap_req.value = 0
        await ReadOnly()
        held = self.slot()
        granted = request is not None and bool(read(dut.scrub_ready))
        popped = read(dut.tok_pop)
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.cycle += 1
        leaving = self.slot()

        # the grant decision against the token on slot_out
        same_row = request is not None and write and held == (layouts.SLOT_TOKEN, row)
        self.against_token += same_row
        if same_row and granted:
            raise CheckError(f"cycle {self.cycle}: scrub write for row {row} granted while a token writing "
                             f"row {row} was on slot_out")
        if same_row and leaving == (layouts.SLOT_SCRUB_WR, row):
            raise CheckError(f"cycle {self.cycle}: scrub write slot for row {row} directly behind a token "
                             f"writing the same row")

        # what the slot went to
        if granted and popped:
            raise CheckError(f"cycle {self.cycle}: scrub request granted and token popped for one slot")
        if granted:
            want = (layouts.SLOT_SCRUB_WR if write else layouts.SLOT_SCRUB_RD, row)
            if leaving != want:
                raise CheckError(f"cycle {self.cycle}: slot kind {leaving[0]} row {leaving[1]} after the scrub "
                                 f"transfer, expected kind {want[0]} row {want[1]}")
        elif popped:
            if leaving != (layouts.SLOT_TOKEN, self.token_row):
                raise CheckError(f"cycle {self.cycle}: slot kind {leaving[0]} row {leaving[1]} after a token "
                                 f"pop, expected a token for row {self.token_row}")
        else:
            raise CheckError(f"cycle {self.cycle}: slot kind {leaving[0]} row {leaving[1]} went to neither the "
                             f"scrub request nor the waiting single token")
        return granted, held

    async def until_granted(self, request, cycles):
        """Hold the request until it is granted, and return the slot held on slot_out at the grant."""
        for _ in range(cycles):
            granted, held = await self.step(request)
            if granted:
                return held
        raise CheckError(f"cycle {self.cycle}: scrub request (write {request[0]}, row {request[1]}) not granted "
                         f"in {cycles} cycles")


def overdue_bound(token_share, maint_share):
    # an overdue scrub has an opportunity every M ticks, ticks are at most N + 1 cycles apart, and without
    # batches its slot comes within two cycles, so this window spans at least three opportunities
    return 4 * maint_share * (token_share + 1) + 8


@cocotb.test()
async def scrub_write_held_back_by_token_on_its_row(dut):
    """An overdue scrub write whose every grant decision falls beside a single token writing its row on
    slot_out is never granted, and its reserved slots go to the waiting token. A scrub read of the same
    row, and then a write of another row, are granted beside the same tokens."""
    row = 0x5A
    bench = TokenRowBench(dut, token_row=row)
    await bench.start()
    bound = overdue_bound(bench.token_share, bench.maint_share)

    # a write for the token's row, over several opportunities
    for _ in range(3 * bound):
        granted, _ = await bench.step((1, row))
        if granted:
            raise CheckError(f"cycle {bench.cycle}: scrub write for row {row} granted beside tokens writing it")
    dut._log.info("write for row %d refused in %d decisions beside its token", row, bench.against_token)
    if bench.against_token != 3 * bound:
        raise CheckError(f"only {bench.against_token} of {3 * bound} grant decisions fell beside a token "
                         f"writing row {row}")

    # the same slots still serve a read of that row and a write of another row
    held = await bench.until_granted((0, row), bound)
    if held != (layouts.SLOT_TOKEN, row):
        raise CheckError(f"cycle {bench.cycle}: scrub read granted beside slot {held}, expected a token")
    for _ in range(2):
        await bench.step(None)
    held = await bench.until_granted((1, row ^ 1), bound)
    if held != (layouts.SLOT_TOKEN, row):
        raise CheckError(f"cycle {bench.cycle}: scrub write granted beside slot {held}, expected a token")


@cocotb.test()
async def scrub_write_granted_beside_token_on_other_row(dut):
    """An overdue scrub write for a row other than the one that the single token on slot_out writes is
    granted in that cycle, also where the two rows differ only above the token tag's eight bits."""
    row = 0x5A
    bench = TokenRowBench(dut, token_row=row)
    await bench.start()
    bound = overdue_bound(bench.token_share, bench.maint_share)
    for other in (row ^ 1, row ^ 0x80, row | 0x100, row | 0x400, 0):
        held = await bench.until_granted((1, other), bound)
        if held != (layouts.SLOT_TOKEN, row):
            raise CheckError(f"cycle {bench.cycle}: scrub write for row {other} granted beside slot {held}, "
                             f"expected a token writing row {row}")
        dut._log.info("cycle %d: write for row %d granted beside a token writing row %d", bench.cycle, other, row)
        for _ in range(2):
            await bench.step(None)


WRITING_OPS = (Opcode.NODE_WR, Opcode.SLOT_WR, Opcode.OVF_WR)
NON_WRITING_OPS = (Opcode.READ, Opcode.FENCE, Opcode.MAP_WR)
OP_CODES = {code: op for op, code in layouts.TOKEN_OPS.items()}


# what admission was offered in one cycle, the slot on slot_out then, and what it did
Cycle = collections.namedtuple("Cycle", "key head request ready granted popped held leaving")


class CancelBench:
    """Keys, a token FIFO of single tokens and one scrub request, driven cycle by cycle. Every cycle checks
    the scrub write rule against the token on slot_out, the scrub handover, the key slot two cycles after
    its handshake and the token order."""

    def __init__(self, dut, token_share=8, maint_share=2):
        self.dut = dut
        self.token_share = token_share
        self.maint_share = maint_share
        self.period = 2 * maint_share * token_share
        self.keys = True
        self.key_drops = set()
        self.supply = None
        self.token_at = None
        self.head = None
        self.request = None
        self.cycle = 0
        self.log = {}
        self.in_flight = collections.deque()
        self.beside_own_row = 0

    async def start(self):
        bench = AdmitBench(self.dut, token_share=self.token_share, maint_share=self.maint_share)
        await bench.start()

    def slot(self):
        kind = read(self.dut.slot_kind)
        if kind in (layouts.SLOT_TOKEN, layouts.SLOT_SCRUB_WR):
            return kind, OP_CODES.get(read(self.dut.slot_op)), read(self.dut.slot_row)
        if kind == layouts.SLOT_SCRUB_RD:
            return kind, None, read(self.dut.slot_row)
        return kind, None, None

    async def step(self):
        dut = self.dut
        cycle = self.cycle
        if self.head is None and self.supply is not None and self.supply(cycle):
            self.head = self.token_at(cycle)
        key = self.keys and cycle not in self.key_drops
        head = self.head
        request = self.request

        await FallingEdge(dut.clk)
        dut.key_valid.value = int(key)
        dut.key_tuser.value = 0
        dut.tok_valid.value = int(head is not None)
        dut.tok_op.value = layouts.TOKEN_OPS[head[0] if head else Opcode.NODE_WR]
        dut.tok_tag.value = head[1] if head else 0
        dut.tok_batch_len.value = 1
        dut.scrub_valid.value = int(request is not None)
        dut.scrub_urgent.value = 1
        dut.scrub_write.value = request[0] if request else 0
        dut.scrub_row.value = request[1] if request else 0
        dut.gap_req.value = 0
        await ReadOnly()
        held = self.slot()
        ready = read(dut.key_ready)
        granted = request is not None and bool(read(dut.scrub_ready))
        popped = bool(read(dut.tok_pop))
        await RisingEdge(dut.clk)
        await ReadOnly()
        leaving = self.slot()
        record = Cycle(key, head, request, ready, granted, popped, held, leaving)
        self.log[cycle] = record
        self.cycle += 1
        if popped:
            if head is None:
                raise CheckError(f"cycle {cycle}: token popped while none was offered")
            self.in_flight.append(head)
            self.head = None
        self.check(cycle, record)
        return record

    async def run_to(self, cycle):
        while self.cycle < cycle:
            await self.step()

    def check(self, cycle, record):
        held, leaving = record.held, record.leaving

        # scrub write against the token on slot_out
        if record.request and record.request[0]:
            row = record.request[1]
            if held[0] == layouts.SLOT_TOKEN and held[1] in WRITING_OPS and held[2] == row:
                self.beside_own_row += 1
                if record.granted:
                    raise CheckError(f"cycle {cycle}: scrub write of row {row} granted while a token "
                                     f"{held[1].name} of row {row} was on slot_out")

        # scrub handover
        if record.granted:
            write, row = record.request
            want = layouts.SLOT_SCRUB_WR if write else layouts.SLOT_SCRUB_RD
            if leaving[0] != want or leaving[2] != row:
                raise CheckError(f"cycle {cycle}: slot {leaving} after the grant of scrub (write {write}, "
                                 f"row {row})")
        elif leaving[0] in (layouts.SLOT_SCRUB_RD, layouts.SLOT_SCRUB_WR):
            raise CheckError(f"cycle {cycle}: scrub slot {leaving} that was never granted")

        # key slot two edges after its handshake
        before = self.log.get(cycle - 2)
        accepted = before is not None and before.key and before.ready
        if accepted != (held[0] == layouts.SLOT_KEY):
            raise CheckError(f"cycle {cycle}: slot {held} on slot_out, key accepted two cycles before: "
                             f"{accepted}")

        # tokens leave in pop order
        if leaving[0] == layouts.SLOT_TOKEN:
            if not self.in_flight:
                raise CheckError(f"cycle {cycle}: token slot {leaving} with no token popped")
            token = self.in_flight.popleft()
            if leaving[1:] != token:
                raise CheckError(f"cycle {cycle}: token slot {leaving[1:]}, expected {token} in pop order")
        if len(self.in_flight) > 1:
            raise CheckError(f"cycle {cycle}: {len(self.in_flight)} popped tokens have not left admission")

    async def sync(self, row, parity):
        """Offer an overdue scrub read of `row` beside keys until two successive grants, the first in a
        cycle of `parity`, and return the cycle in which the next opportunity of that parity is granted."""
        self.request = (0, row)
        grants = []
        for _ in range(4 * self.period):
            record = await self.step()
            if record.granted:
                grants.append(self.cycle - 1)
                if len(grants) >= 2 and grants[-2] % 2 == parity:
                    self.request = None
                    return grants[-2] + self.period
        raise CheckError(f"cycle {self.cycle}: overdue scrub read granted in cycles {grants}, not twice in "
                         f"a row starting at parity {parity}")

    def pops(self, first, last):
        return sum(self.log[cycle].popped for cycle in range(first, last + 1))

    async def single_token(self, token, limit=8):
        """Offer one token until it is popped and leave the FIFO empty after it. Returns the pop cycle."""
        self.token_at = lambda cycle: token
        self.supply = lambda cycle: True
        for _ in range(limit):
            record = await self.step()
            if record.popped:
                self.supply = None
                return self.cycle - 1
        raise CheckError(f"cycle {self.cycle}: single token {token} not popped in {limit} free slots")

    async def free_slot_trial(self, token, limit=8):
        """Pop `token` into a free slot and offer a scrub write of its row from the next cycle until it is
        granted. Returns the grant cycle and the slot held on slot_out then."""
        row = token[1]
        popped = await self.single_token(token)
        self.request = (1, row)
        for _ in range(limit):
            record = await self.step()
            if record.granted:
                self.request = None
                return self.cycle - 1, record.held
        raise CheckError(f"cycle {self.cycle}: scrub write of row {row} not granted in {limit} free slots "
                         f"after the token popped in cycle {popped}")

    async def reserved_slot_trial(self, row, beside, waiting, parity):
        """An overdue scrub write of `row` takes an opportunity beside keys, and token `beside` is placed on
        slot_out for the decision on its reserved slot by a free slot one cycle earlier. Another single
        token waits at the reserved slot, or the FIFO is empty there. Returns the decision cycle."""
        filler = (Opcode.NODE_WR, row ^ 0x55)
        self.supply = lambda cycle: True
        self.token_at = lambda cycle: filler
        reserved = await self.sync(row, parity)
        self.request = (1, row)
        self.key_drops = {reserved - 2}
        self.token_at = lambda cycle: beside if cycle <= reserved - 2 else filler
        if not waiting:
            self.supply = lambda cycle: not reserved - 1 <= cycle <= reserved

        # the scrubber drops the write after the decision
        await self.run_to(reserved + 1)
        self.request = None
        await self.run_to(reserved + 11)
        self.supply = lambda cycle: True
        self.key_drops = set()

        decision = self.log[reserved]
        if decision.held != (layouts.SLOT_TOKEN, *beside) or self.log[reserved - 1].ready:
            raise CheckError(f"cycle {reserved}: token {beside} not placed beside a reserved slot: slot_out "
                             f"{decision.held}, tready {self.log[reserved - 1].ready} in the cycle before")
        return reserved

    async def opportunity_trial(self, row, beside, parity):
        """Tokens `beside` fill free slots on slot_out over the ten cycles before the grant decision on the
        slot that an opportunity for an overdue scrub write of `row` would reserve, so that the opportunity
        itself is decided beside them. Returns that decision cycle."""
        filler = (Opcode.NODE_WR, row ^ 0x55)
        self.supply = lambda cycle: True
        self.token_at = lambda cycle: filler
        reserved = await self.sync(row, parity)
        self.request = (1, row)
        self.key_drops = set(range(reserved - 14, reserved - 3))
        self.token_at = lambda cycle: beside if cycle <= reserved - 3 else filler
        await self.run_to(reserved + 2)
        self.request = None
        await self.run_to(reserved + 11)
        self.key_drops = set()

        for cycle in range(reserved - 11, reserved - 1):
            if self.log[cycle].held != (layouts.SLOT_TOKEN, *beside):
                raise CheckError(f"cycle {cycle}: slot_out {self.log[cycle].held}, token {beside} not placed")
        return reserved

    async def withdrawn_trial(self, request, token, arrival, departure, parity):
        """With keys in every cycle and the token FIFO empty, overdue scrub `request` takes an opportunity of
        `parity`. It is withdrawn `departure` cycles before the decision on its reserved slot, and single
        token `token` arrives `arrival` cycles before that decision. Returns the decision cycle."""
        self.supply = None
        self.key_drops = set()
        reserved = await self.sync(request[1], parity)
        self.request = request
        self.token_at = lambda cycle: token
        self.supply = lambda cycle: cycle == reserved - arrival
        await self.run_to(reserved - departure)
        self.request = None
        await self.run_to(reserved + 11)
        self.supply = None
        return reserved


def check_pops(dut, label, pops, extra):
    """`pops` maps (trial, parity) to the tokens popped in each trial's window; trials of one parity differ
    only in the scrub write's row, and `extra` is the number of tokens more that the first trial pops."""
    for parity in (0, 1):
        first, second = (pops.get((trial, parity)) for trial in ("refused", "granted"))
        dut._log.info("%s, parity %d: tokens popped %s where refused, %s where granted", label, parity, first,
                      second)
        if not first or not second:
            raise CheckError(f"{label}: no trials of parity {parity} to compare")
        if set(first) != {second[0] + extra} or len(set(second)) != 1:
            raise CheckError(f"{label}, parity {parity}: {first} tokens popped where the write was refused, "
                             f"{second} where it was granted, expected {extra} more where refused")


@cocotb.test()
async def scrub_write_held_back_in_free_slot_behind_its_token(dut):
    """Without keys, a single token that writes row r takes a free slot and the token FIFO runs empty. A scrub
    write of row r offered from the next cycle is not granted while that token is on slot_out and is granted
    in the next free slot, for node, rule-slot and overflow writes at every phase of the ticks."""
    bench = CancelBench(dut)
    bench.keys = False
    await bench.start()
    rng = random.Random(67)
    trials = 0
    for op in WRITING_OPS * 16:
        token = (op, rng.randrange(256))
        await bench.run_to(bench.cycle + rng.randrange(2, 20))
        refused = bench.beside_own_row
        granted, held = await bench.free_slot_trial(token)
        if bench.beside_own_row == refused:
            raise CheckError(f"cycle {granted}: token {token} never on slot_out beside the scrub write of its row")
        if held[0] != layouts.SLOT_BUBBLE or bench.log[granted - 1].held != (layouts.SLOT_TOKEN, *token):
            raise CheckError(f"cycle {granted}: scrub write of row {token[1]} granted beside slot {held}, "
                             f"expected the empty slot that follows its token")
        trials += 1
    dut._log.info("%d trials, %d grant decisions beside a token writing the scrubbed row", trials,
                  bench.beside_own_row)


@cocotb.test()
async def scrub_write_granted_beside_non_writing_token(dut):
    """Read, fence and tree-map tokens write no row, so a scrub write of the row in their row field is granted
    while they are on slot_out, in the free slot after a token popped without keys and in a reserved slot
    beside keys."""
    bench = CancelBench(dut)
    bench.keys = False
    await bench.start()
    rng = random.Random(71)
    for op in NON_WRITING_OPS * 4:
        token = (op, rng.randrange(256))
        await bench.run_to(bench.cycle + rng.randrange(2, 20))
        popped = bench.cycle
        granted, held = await bench.free_slot_trial(token)
        if held != (layouts.SLOT_TOKEN, *token):
            raise CheckError(f"cycle {granted}: scrub write of row {token[1]} granted beside slot {held}, "
                             f"expected token {token} in the first cycle after its pop from cycle {popped}")

    bench.keys = True
    await bench.run_to(bench.cycle + 200)
    for parity in (0, 1):
        for op in NON_WRITING_OPS:
            row = rng.randrange(256)
            reserved = await bench.reserved_slot_trial(row, (op, row), waiting=True, parity=parity)
            if not bench.log[reserved].granted:
                raise CheckError(f"cycle {reserved}: scrub write of row {row} not granted in its reserved slot "
                                 f"beside a {op.name} token")


@cocotb.test()
async def reserved_slot_refused_beside_token_on_its_row(dut):
    """An overdue scrub write takes an opportunity while keys are on slot_out, and a token that writes its
    row is on slot_out when its reserved slot comes. The write is not granted there, and the slot goes to a
    waiting single token, which spends no credit, or stays empty and earns none. Keys and single tokens
    wait in every cycle but a few, so tokens otherwise enter only with credit and never save one."""
    bench = CancelBench(dut)
    await bench.start()
    bench.supply = lambda cycle: True
    bench.token_at = lambda cycle: (Opcode.NODE_WR, 0)
    await bench.run_to(200)
    rng = random.Random(73)
    pops = {"waiting": {}, "empty": {}}
    for parity in (0, 1):
        for op in WRITING_OPS:
            for waiting, label in ((True, "waiting"), (False, "empty")):
                row = rng.randrange(256)
                for trial, beside in (("refused", (op, row)), ("granted", (op, row ^ 1))):
                    reserved = await bench.reserved_slot_trial(row, beside, waiting, parity)
                    decision = bench.log[reserved]
                    if trial == "granted":
                        if not decision.granted:
                            raise CheckError(f"cycle {reserved}: scrub write of row {row} not granted in its "
                                             f"reserved slot beside token {beside}")
                    elif decision.granted:
                        raise CheckError(f"cycle {reserved}: scrub write of row {row} granted beside token "
                                         f"{beside}")
                    elif waiting and decision.leaving[:2] != (layouts.SLOT_TOKEN, Opcode.NODE_WR):
                        raise CheckError(f"cycle {reserved}: refused reserved slot left as {decision.leaving} "
                                         f"while a single token waited")
                    elif not waiting and decision.leaving[0] != layouts.SLOT_BUBBLE:
                        raise CheckError(f"cycle {reserved}: refused reserved slot left as {decision.leaving} "
                                         f"with no token waiting")
                    key = (trial, reserved % 2)
                    pops[label].setdefault(key, []).append(bench.pops(reserved - 16, reserved + 10))
    dut._log.info("%d grant decisions beside a token writing the scrubbed row", bench.beside_own_row)
    check_pops(dut, "token waiting at the reserved slot", pops["waiting"], 1)
    check_pops(dut, "no token at the reserved slot", pops["empty"], 0)


@cocotb.test()
async def opportunity_left_to_tokens_beside_token_on_its_row(dut):
    """Tokens that write row r hold slot_out through the cycles in which an opportunity for an overdue scrub
    write of row r is decided. The write takes no opportunity, so no slot is reserved for it and the tick's
    credit lets one more waiting token in, where a write of another row is granted its reserved slot."""
    bench = CancelBench(dut)
    await bench.start()
    bench.supply = lambda cycle: True
    bench.token_at = lambda cycle: (Opcode.NODE_WR, 0)
    await bench.run_to(200)
    rng = random.Random(79)
    pops = {}
    for parity in (0, 1):
        for op in WRITING_OPS:
            row = rng.randrange(256)
            for trial, beside in (("refused", (op, row)), ("granted", (op, row ^ 1))):
                start = bench.cycle
                reserved = await bench.opportunity_trial(row, beside, parity)
                grants = [cycle for cycle in range(start, bench.cycle) if bench.log[cycle].granted
                          and bench.log[cycle].request[0]]
                if trial == "granted" and grants != [reserved]:
                    raise CheckError(f"scrub write of row {row} beside tokens {beside} granted in cycles {grants}, "
                                     f"expected its reserved slot in cycle {reserved}")
                if trial == "refused":
                    if grants:
                        raise CheckError(f"scrub write of row {row} granted in cycles {grants} after an "
                                         f"opportunity decided beside tokens writing its row")
                    bubbles = [cycle for cycle in range(reserved - 16, reserved + 11)
                               if bench.log[cycle].leaving[0] == layouts.SLOT_BUBBLE]
                    if bubbles:
                        raise CheckError(f"slots left empty in cycles {bubbles} while single tokens waited")
                pops.setdefault((trial, reserved % 2), []).append(bench.pops(reserved - 16, reserved + 10))
    check_pops(dut, "opportunity beside tokens", pops, 1)


@cocotb.test()
async def withdrawn_reservation_goes_to_arriving_token(dut):
    """Keys wait in every cycle and credit is saved while the token FIFO is empty. An overdue scrub read or
    write takes an opportunity and is withdrawn 0, 1 or 2 cycles before the decision on its reserved slot,
    while a single token arrives 0, 1 or 2 cycles before that decision. The reserved slot goes to the token
    as a free slot would, so tready is held low only for the reservation itself, at both parities."""
    bench = CancelBench(dut)
    await bench.start()
    await bench.run_to(200)
    rng = random.Random(83)
    failures = []
    trials = 0
    for parity in (0, 1):
        for write in (0, 1):
            for departure in (0, 1, 2):
                for arrival in (0, 1, 2):
                    row = rng.randrange(256)
                    token = (Opcode.NODE_WR, row ^ 0x55)
                    reserved = await bench.withdrawn_trial((write, row), token, arrival, departure, parity)
                    trials += 1
                    leaving = bench.log[reserved].leaving
                    held_low = [cycle - reserved for cycle in range(reserved - 4, reserved + 11)
                                if not bench.log[cycle].ready]
                    if leaving != (layouts.SLOT_TOKEN, *token) or held_low != [-1]:
                        failures.append(f"parity {parity}, scrub {'write' if write else 'read'} withdrawn "
                                        f"{departure} and token arriving {arrival} cycles before the decision in "
                                        f"cycle {reserved}: slot {leaving}, tready low at {held_low} from it")
    for failure in failures:
        dut._log.error("%s", failure)
    dut._log.info("%d of %d trials gave the withdrawn reservation to the arriving token", trials - len(failures),
                  trials)
    if failures:
        raise CheckError(f"{len(failures)} of {trials} withdrawn reservations not given to the arriving token, "
                         f"first: {failures[0]}")
