import collections
import math
import random

import cocotb
import numpy
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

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
