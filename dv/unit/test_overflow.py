import random
from collections import defaultdict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.model.formats import KEY_WIDTH, OverflowEntry
from dv.model.secded import OVF_CODE, EccState
from dv.unit import layouts
from dv.unit.common import CheckError, configuration, parameter, read, reset, start_clock

OVF_WR = 2
READ = 5
LEVEL_OVERFLOW = 15
KEY_MASK = (1 << KEY_WIDTH) - 1
SCRUB_DECODE = 3


class OverflowBench:
    """Drives the slot stream of one lane into the overflow unit and checks each key's result, each read
    capture and each scrub report against a table model that applies the slots in order."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = configuration(dut)
        self.entries = self.cfg.ovf_entries
        self.lane = parameter(dut, "LANE", 0)
        self.delay = parameter(dut, "RESULT_DELAY", 4)
        self.rng = random.Random(seed)
        self.table = [0] * self.entries
        self.bad = [False] * self.entries
        self.masks = []
        self.pending = []
        self.scrub = None
        self.write_positions = []
        self.marked_positions = []
        self.cycle = 0
        self.expect_res = {}
        self.expect_read = {}
        self.expect_check = {}
        self.seen = defaultdict(int)

    # slot words
    def write_slot(self, index, entry, flips=()):
        codeword = OVF_CODE.inject(OVF_CODE.encode(entry.pack()), flips)
        word = layouts.token_word(OVF_WR, row=index, data=codeword >> KEY_WIDTH)
        return ("write", layouts.token_slot(word), index, codeword)

    def key_slot(self, key, profile=0, expected=None):
        """A key of the given profile; `expected` is the hit and flow that the test itself expects."""
        payload = layouts.pack_fields([(profile, layouts.PROFILE_W), (key, KEY_WIDTH), (64, 14), (0, 16), (0, 32)])
        return ("key", layouts.slot(layouts.SLOT_KEY, payload), (key, profile), expected)

    def read_slot(self, index, lane, tag):
        word = layouts.token_word(READ, level=LEVEL_OVERFLOW, row=index, data=lane << 16, cpl_tag=tag)
        return ("read", layouts.token_slot(word), index, (lane, tag))

    def scrub_slot(self, row):
        return ("scrub", layouts.scrub_read_slot(row), row, None)

    def init_slot(self, row):
        return ("init", layouts.init_slot(row), row, None)

    def bubble(self):
        return ("bubble", layouts.slot(layouts.SLOT_BUBBLE), None, None)

    # stimulus helpers
    def random_entry(self, flow=None, density=None, profile=None):
        # sparse masks match most keys, so the large table draws fewer of them to keep single hits common
        densities = (0.005, 0.03, 0.1, 0.5) if self.entries <= 16 else (0.03, 0.05, 0.1, 0.5)
        density = self.rng.choice(densities) if density is None else density
        mask = 0
        for bit in range(KEY_WIDTH):
            if self.rng.random() < density:
                mask |= 1 << bit
        flow = self.rng.randrange(1 << 16) if flow is None else flow
        valid = int(self.rng.random() < 0.9)
        profile = self.random_profile() if profile is None else profile
        return OverflowEntry(valid, flow, self.rng.getrandbits(KEY_WIDTH), mask, profile)

    def random_profile(self):
        # entries of one profile share keys, so most entries stay in profile 0 to keep conflicts common
        return 0 if self.rng.random() < 0.95 else self.rng.randrange(1, 4)

    def key_near(self, index):
        """A key and profile that the stored data of entry `index` matches, now and then of another profile."""
        data = self.table[index] & ((1 << OVF_CODE.k) - 1)
        entry = OverflowEntry.unpack(data)
        key = (entry.value & entry.mask) | (self.rng.getrandbits(KEY_WIDTH) & ~entry.mask & KEY_MASK)
        profile = entry.profile if self.rng.random() < 0.9 else self.rng.randrange(4)
        return key, profile

    def random_key(self):
        if self.rng.random() < 0.8:
            return self.key_near(self.rng.randrange(self.entries))
        return self.rng.getrandbits(KEY_WIDTH), self.rng.randrange(4)

    # model
    def lookup(self, key, profile):
        flows = []
        failed = []
        for index, codeword in enumerate(self.table):
            entry = OverflowEntry.unpack(codeword & ((1 << OVF_CODE.k) - 1))
            if entry.hits(key, profile):
                flows.append(entry.flow)
            if not OVF_CODE.is_clean(codeword) or self.bad[index]:
                failed.append(index)
        flow_or = 0
        for flow in flows:
            flow_or |= flow
        return {"hit": int(bool(flows)), "flow": flow_or, "conflict": int(len(set(flows)) > 1),
                "ecc_err": int(bool(failed)), "err_row": failed[0] if failed else None,
                "err_uncorrectable": int(bool(failed) and (self.bad[failed[0]] or self.uncorrectable(failed[0])))}

    def uncorrectable(self, index):
        return OVF_CODE.decode(self.table[index]).state in (EccState.DOUBLE, EccState.UNCORRECTABLE)

    def writes(self, kind, row):
        return (kind == "write") or (kind == "init" and row < self.entries)

    def apply(self, slot, position):
        """The slot is at the overflow position in cycle `position`; the table changes at its end."""
        kind, _, row, extra = slot
        marked = list(self.bad)
        if kind == "key":
            self.expect_res[position + self.delay] = self.lookup(*row)
            if extra is not None and any(self.expect_res[position + self.delay][name] != value
                                         for name, value in extra.items()):
                raise CheckError(f"bench: the model answers key {row[0]:#x} of profile {row[1]} with "
                                 f"{self.expect_res[position + self.delay]}, the test expects {extra}")
            if self.expect_res[position + self.delay]["err_uncorrectable"]:
                self.marked_positions.append(position)
        elif kind == "write":
            self.write_positions.append(position)
        elif kind == "read" and extra[0] == self.lane:
            self.expect_read[position + 1] = (extra[1], self.table[row])
        elif kind == "scrub":
            if self.scrub is not None:
                raise CheckError(f"bench: scrub read at {position} while one is in progress")
            codeword = self.table[row] if row < self.entries else 0
            self.scrub = {"row": row, "start": position, "state": OVF_CODE.decode(codeword),
                          "codeword": codeword, "cancel": False, "pending": False}
        if self.writes(kind, row):
            self.table[row] = extra if kind == "write" else 0
            self.bad[row] = False
        self.step_scrub(kind, row, position, marked)

    def step_scrub(self, kind, row, position, marked):
        scrub = self.scrub
        if scrub is None:
            return
        wrote_row = self.writes(kind, row) and row == scrub["row"]
        if position > scrub["start"] and wrote_row:
            scrub["cancel"] = True
        in_table = scrub["row"] < self.entries
        state = scrub["state"].state if in_table else EccState.CLEAN
        if position == scrub["start"] + SCRUB_DECODE:
            # a marked entry is never corrected
            was_marked = in_table and marked[scrub["row"]]
            single = state == EccState.SINGLE and not was_marked
            unc = state in (EccState.DOUBLE, EccState.UNCORRECTABLE) or was_marked
            if single and not scrub["cancel"]:
                scrub["pending"] = True
                return
            if unc and not scrub["cancel"]:
                self.bad[scrub["row"]] = True
            self.expect_check[position + 1] = (1, int(single), int(unc), 0)
            self.scrub = None
        elif scrub["pending"]:
            if wrote_row:
                self.expect_check[position + 1] = (1, 1, 0, 0)
                self.scrub = None
            elif not self.writes(kind, row):
                self.table[scrub["row"]] = OVF_CODE.encode(scrub["state"].data)
                self.expect_check[position + 1] = (1, 1, 0, 1)
                self.scrub = None

    # run
    async def start(self):
        dut = self.dut
        layouts.fit_slot_width(len(dut.slot_i))
        dut.slot_i.value = layouts.slot(layouts.SLOT_BUBBLE)
        dut.mask_valid.value = 0
        dut.mask_i.value = 0
        await start_clock(dut)
        await reset(dut)
        for row in range(self.entries + 2):
            self.pending.append(self.init_slot(row))
        await self.drain()

    async def reset(self):
        """Reset in mid-traffic: everything in flight is dropped and the table is initialized again."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.slot_i.value = layouts.slot(layouts.SLOT_BUBBLE)
        dut.mask_valid.value = 0
        self.pending.clear()
        self.masks.clear()
        self.scrub = None
        self.expect_res.clear()
        self.expect_read.clear()
        self.expect_check.clear()
        self.bad = [False] * self.entries
        for _ in range(3):
            await ReadOnly()
            self.observe()
            await RisingEdge(dut.clk)
            self.cycle += 1
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for row in range(self.entries):
            self.pending.append(self.init_slot(row))
        await self.drain()

    def queue(self, slot):
        self.pending.append(slot)

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            slot = self.pending.pop(0) if self.pending else self.bubble()
            dut.slot_i.value = slot[1]
            if slot[0] == "write":
                self.masks.append(slot[3] & KEY_MASK)
            dut.mask_valid.value = int(bool(self.masks))
            dut.mask_i.value = self.masks[0] if self.masks else 0
            self.apply(slot, self.cycle + 1)
            await ReadOnly()
            self.observe()
            if read(dut.mask_pop):
                if not self.masks:
                    raise CheckError(f"cycle {self.cycle}: mask popped from an empty fifo")
                self.masks.pop(0)
            await RisingEdge(dut.clk)
            self.cycle += 1

    async def drain(self):
        while self.pending or self.scrub is not None:
            await self.run(1)
        await self.run(self.delay + 4)

    def observe(self):
        dut = self.dut
        cycle = self.cycle
        res = layouts.tree_res(read(dut.res))
        want = self.expect_res.pop(cycle, None)
        if want is None:
            if res["hit"] or res["ecc_err"] or res["conflict"]:
                raise CheckError(f"cycle {cycle}: result {res} with no key")
        else:
            self.seen["keys"] += 1
            self.seen["hits"] += want["hit"]
            self.seen["conflicts"] += want["conflict"]
            self.seen["clean_hits"] += want["hit"] and not want["conflict"] and not want["ecc_err"]
            self.seen["errors"] += want["ecc_err"]
            self.seen["bad"] += want["err_uncorrectable"]
            got = {name: res[name] for name in ("hit", "flow", "conflict", "ecc_err")}
            expected = {name: want[name] for name in ("hit", "flow", "conflict", "ecc_err")}
            if want["ecc_err"]:
                got.update(err_level=res["err_level"], err_row=res["err_row"],
                           err_uncorrectable=res["err_uncorrectable"])
                expected.update(err_level=LEVEL_OVERFLOW, err_row=want["err_row"],
                                err_uncorrectable=want["err_uncorrectable"])
            if got != expected:
                raise CheckError(f"cycle {cycle}: key result {got}, expected {expected}")

        want_read = self.expect_read.pop(cycle, None)
        valid = read(dut.read_valid)
        if want_read is None and valid:
            raise CheckError(f"cycle {cycle}: read capture with no read token of lane {self.lane}")
        if want_read is not None:
            word = read(dut.read_data)
            got_read = (word >> OVF_CODE.width, word & ((1 << OVF_CODE.width) - 1))
            if not valid or got_read != want_read:
                raise CheckError(f"cycle {cycle}: read capture valid {valid} {got_read[0]}/{got_read[1]:#x}, "
                                 f"expected tag {want_read[0]} codeword {want_read[1]:#x}")
            self.seen["reads"] += 1

        check = read(dut.check)
        got_check = (check >> 3 & 1, check >> 2 & 1, check >> 1 & 1, check & 1)
        want_check = self.expect_check.pop(cycle, (0, 0, 0, 0))
        if got_check != want_check:
            raise CheckError(f"cycle {cycle}: scrub report (valid, single, uncorrectable, corrected) "
                             f"{got_check}, expected {want_check}")
        if want_check[0]:
            self.seen["scrubs"] += 1
            self.seen["corrected"] += want_check[3]
            self.seen["cancelled"] += want_check[1] and not want_check[3]
            self.seen["marked"] += want_check[2]

    def finish(self, **least):
        for name, count in least.items():
            if self.seen[name] < count:
                raise CheckError(f"only {self.seen[name]} {name}, at least {count} wanted ({dict(self.seen)})")
        self.dut._log.info("%s", dict(self.seen))


def flips_for(rng, kind):
    count = {"clean": 0, "single": 1, "double": 2, "triple": 3}[kind]
    return rng.sample(range(OVF_CODE.width), count)


@cocotb.test()
async def keys_against_random_entries(dut):
    """Keys against valid and invalid entries with sparse and dense masks, written back to back between
    them, give the hits, flows and conflicts of a linear search, and odd parity fails every key."""
    bench = OverflowBench(dut, 11)
    await bench.start()
    rng = bench.rng
    for index in range(bench.entries):
        bench.queue(bench.write_slot(index, bench.random_entry()))
    await bench.drain()
    for step in range(3000):
        roll = rng.random()
        # planted errors are rewritten now and then, so that clean answers stay common
        if step % 100 == 99:
            for index in range(bench.entries):
                if not OVF_CODE.is_clean(bench.table[index]):
                    bench.queue(bench.write_slot(index, bench.random_entry()))
        if roll < 0.55:
            bench.queue(bench.key_slot(*bench.random_key()))
        elif roll < 0.75:
            flips = flips_for(rng, rng.choice(("clean",) * 24 + ("single", "double")))
            flow = rng.choice((None, 5, 5, 9))
            bench.queue(bench.write_slot(rng.randrange(bench.entries), bench.random_entry(flow), flips))
        elif roll < 0.85:
            bench.queue(bench.read_slot(rng.randrange(bench.entries), rng.randrange(2), rng.randrange(128)))
        if len(bench.pending) > 4:
            await bench.run(len(bench.pending) - 2)
    await bench.drain()
    bench.finish(keys=1500, hits=800, conflicts=100, errors=100, reads=100, clean_hits=300)


@cocotb.test()
async def scrub_corrects_single_and_marks_double(dut):
    """A scrub read of each index corrects a single error in place, marks a double or wrong-column error
    bad so that keys report it uncorrectable, and reports a clean entry or an index past the table as
    clean; a later write clears the mark."""
    bench = OverflowBench(dut, 12)
    await bench.start()
    rng = bench.rng
    kinds = ("clean", "single", "double", "triple")
    for index in range(bench.entries):
        bench.queue(bench.write_slot(index, bench.random_entry(), flips_for(rng, kinds[index % 4])))
    await bench.drain()
    for row in range(bench.entries + 4):
        bench.queue(bench.scrub_slot(row))
        for _ in range(rng.randrange(8)):
            bench.queue(rng.choice((bench.key_slot(*bench.random_key()), bench.bubble())))
        await bench.drain()
    for _ in range(200):
        bench.queue(bench.key_slot(*bench.random_key()))
    await bench.drain()
    for index in range(bench.entries):
        if bench.bad[index]:
            bench.queue(bench.write_slot(index, bench.random_entry()))
            bench.queue(bench.key_slot(*bench.random_key()))
    await bench.drain()
    if any(bench.bad) or any(codeword.bit_count() & 1 for codeword in bench.table):
        raise CheckError("entries still failing after the scrub pass and the rewrites")
    bench.finish(scrubs=bench.entries + 4, corrected=bench.entries // 4, marked=bench.entries // 4, bad=50)


@cocotb.test()
async def writes_cancel_correction(dut):
    """Writes behind a scrub read delay its correction while they write other entries and cancel it, or
    the bad mark, when they write the scrubbed entry; runs of writes and keys around the landing cycle
    see the entry as the slot order says."""
    bench = OverflowBench(dut, 13)
    await bench.start()
    rng = bench.rng
    for index in range(bench.entries):
        bench.queue(bench.write_slot(index, bench.random_entry()))
    await bench.drain()
    for _ in range(300):
        row = rng.randrange(bench.entries)
        kind = rng.choice(("single", "single", "double", "clean"))
        bench.queue(bench.write_slot(row, bench.random_entry(), flips_for(rng, kind)))
        bench.queue(bench.scrub_slot(row))
        for _ in range(rng.randrange(10)):
            roll = rng.random()
            if roll < 0.4:
                target = row if rng.random() < 0.3 else rng.randrange(bench.entries)
                bench.queue(bench.write_slot(target, bench.random_entry()))
            elif roll < 0.8:
                bench.queue(bench.key_slot(*bench.key_near(row)))
            else:
                bench.queue(bench.read_slot(row, bench.lane, rng.randrange(128)))
        await bench.drain()
    bench.finish(scrubs=300, corrected=40, cancelled=20, marked=20, reads=50)


@cocotb.test()
async def reset_during_scrub(dut):
    """A reset while a scrub of a single or double error is decoding, or while its correction waits behind
    overflow writes, leaves no report, mark or stale result, and the table initialized again answers
    every key clean."""
    bench = OverflowBench(dut, 14)
    await bench.start()
    rng = bench.rng
    for trial in range(12):
        for index in range(bench.entries):
            kind = rng.choice(("clean", "single", "double"))
            bench.queue(bench.write_slot(index, bench.random_entry(), flips_for(rng, kind)))
        await bench.drain()
        row = rng.randrange(bench.entries)
        bench.queue(bench.scrub_slot(row))
        for _ in range(6):
            target = rng.choice([index for index in range(bench.entries) if index != row])
            bench.queue(bench.write_slot(target, bench.random_entry()))
            bench.queue(bench.key_slot(*bench.random_key()))
        await bench.run(1 + trial % 8)
        await bench.reset()
        for _ in range(20):
            bench.queue(bench.key_slot(*bench.random_key()))
        await bench.drain()
    bench.finish(keys=200)


@cocotb.test()
async def correction_waits_for_free_slot(dut):
    """A correction due behind a run of overflow writes to other entries lands after the first slot that
    writes nothing, and keys inside the run still see the single error."""
    bench = OverflowBench(dut, 15)
    await bench.start()
    rng = bench.rng
    for run in range(24):
        row = rng.randrange(bench.entries)
        for index in range(bench.entries):
            flips = flips_for(rng, "single") if index == row else ()
            bench.queue(bench.write_slot(index, bench.random_entry(), flips))
        bench.queue(bench.scrub_slot(row))
        for _ in range(run):
            target = rng.choice([index for index in range(bench.entries) if index != row])
            bench.queue(bench.write_slot(target, bench.random_entry()))
        bench.queue(bench.key_slot(*bench.key_near(row)))
        bench.queue(bench.key_slot(*bench.key_near(row)))
        await bench.drain()
        if bench.table[row].bit_count() & 1:
            raise CheckError(f"run of {run} writes: entry {row} still has odd parity in the model")
    bench.finish(corrected=24, errors=24)


@cocotb.test()
async def double_error_fails_keys_at_once(dut):
    """A double error written into any entry, with no scrub read at all, fails the key right behind the
    write as uncorrectable, also when the entry no longer matches or newly matches the key."""
    bench = OverflowBench(dut, 16)
    await bench.start()
    rng = bench.rng
    for trial in range(40):
        for index in range(bench.entries):
            bench.queue(bench.write_slot(index, bench.random_entry()))
        await bench.drain()
        bench.marked_positions.clear()
        row = rng.randrange(bench.entries)
        bench.queue(bench.write_slot(row, bench.random_entry(), flips_for(rng, "double")))
        for _ in range(4):
            bench.queue(bench.key_slot(*bench.random_key()))
        await bench.drain()
        written = bench.write_positions[-1]
        if bench.marked_positions[:1] != [written + 1]:
            raise CheckError(f"trial {trial}: the key behind the double error in entry {row} at {written} "
                             f"was not failed as uncorrectable ({bench.marked_positions[:4]})")
    bench.finish(bad=160)


@cocotb.test()
async def marked_entry_never_corrected(dut):
    """An entry marked bad for a double error takes a third upset through the testbench's back door, so
    that its syndrome names a single bit. Its scrub must report it uncorrectable, leave the entry as it
    is and keep the mark, and only a write clears the mark."""
    bench = OverflowBench(dut, 17)
    await bench.start()
    rng = bench.rng
    done = 0
    for trial in range(40):
        for index in range(bench.entries):
            bench.queue(bench.write_slot(index, bench.random_entry()))
        await bench.drain()
        row = rng.randrange(bench.entries)
        bench.queue(bench.write_slot(row, bench.random_entry(), flips_for(rng, "double")))
        bench.queue(bench.scrub_slot(row))
        await bench.drain()
        if not bench.bad[row]:
            raise CheckError(f"trial {trial}: the double error in entry {row} was not marked")
        third = [bit for bit in range(OVF_CODE.width)
                 if OVF_CODE.decode(bench.table[row] ^ (1 << bit)).state == EccState.SINGLE]
        if not third:
            continue
        upset = bench.table[row] ^ (1 << rng.choice(third))
        await FallingEdge(dut.clk)
        dut.dut.table_q[row].value = upset
        bench.table[row] = upset
        bench.queue(bench.scrub_slot(row))
        for _ in range(4):
            bench.queue(bench.key_slot(*bench.key_near(row)))
        await bench.drain()
        if not bench.bad[row] or bench.table[row] != upset:
            raise CheckError(f"trial {trial}: the model corrected or cleared the marked entry {row}")
        bench.queue(bench.read_slot(row, bench.lane, trial))
        await bench.drain()
        done += 1
    if done < 20:
        raise CheckError(f"only {done} marked entries took a third upset that looks like a single error")
    bench.finish(marked=40)


@cocotb.test()
async def entries_hit_only_their_own_profile(dut):
    """Entries of one value and mask in profiles 0 to 2, and an invalid one in profile 3, each hit only the
    keys of their own profile, with no conflict."""
    bench = OverflowBench(dut, 18)
    await bench.start()
    rng = bench.rng
    value = rng.getrandbits(KEY_WIDTH)
    mask = bench.random_entry(density=0.1).mask
    flows = {profile: 0x100 + profile for profile in range(3)}
    for profile, flow in flows.items():
        bench.queue(bench.write_slot(profile, OverflowEntry(1, flow, value, mask, profile)))
    bench.queue(bench.write_slot(3, OverflowEntry(0, 0x103, value, mask, 3)))
    for index in range(4, bench.entries):
        bench.queue(bench.write_slot(index, OverflowEntry(0, index, value, mask, index % 4)))
    await bench.drain()
    for _ in range(200):
        profile = rng.randrange(4)
        key = (value & mask) | (rng.getrandbits(KEY_WIDTH) & ~mask & KEY_MASK)
        if rng.random() < 0.2:
            key ^= 1 << rng.choice([bit for bit in range(KEY_WIDTH) if mask >> bit & 1])
            expected = {"hit": 0, "flow": 0, "conflict": 0}
        elif profile in flows:
            expected = {"hit": 1, "flow": flows[profile], "conflict": 0}
        else:
            expected = {"hit": 0, "flow": 0, "conflict": 0}
        bench.queue(bench.key_slot(key, profile, expected))
        if rng.random() < 0.3:
            bench.queue(bench.bubble())
        if len(bench.pending) > 4:
            await bench.run(len(bench.pending) - 2)
    await bench.drain()
    bench.finish(keys=200, hits=100, clean_hits=100)
