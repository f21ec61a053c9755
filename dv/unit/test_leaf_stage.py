import os
import random
from collections import Counter
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.gen import generate, key_beside_rule, key_in_rule, key_other_profile, random_key
from dv.model.commands import Opcode
from dv.model.formats import EMPTY_SLOT, FIELD_WIDTHS, Key, Lengths, Rule, SlotData
from dv.model.secded import RULE_CODE, EccState
from dv.model.units import expect_leaf
from dv.unit import layouts
from dv.unit.common import CheckError, configuration, parameter, read, reset, start_clock

LATENCY = 4
# a scrub read's check is reported one cycle ahead of a key's tree result, and so is a read capture
SCRUB_LATENCY = 3
READ_LATENCY = 3
# key_i and profile_i trail slot_i and walk_i by one cycle, as the lane's key register does
KEY_DELAY = int(os.environ.get("ERY_KEY_DELAY", "1"))
NODE_WR = layouts.TOKEN_OPS[Opcode.NODE_WR]
SLOT_WR = layouts.TOKEN_OPS[Opcode.SLOT_WR]
READ = layouts.TOKEN_OPS[Opcode.READ]
LEAF_LEVEL = 12
# read_here rides above the fields that layouts.walk and layouts.tree_res know
WALK_READ_HERE = 1 << sum(width for _, width in layouts.WALK)
TREE_RES_READ_HERE = 1 << sum(width for _, width in layouts.TREE_RES)


class LeafBench:
    """Drives one slot per cycle and checks each key's tree result LATENCY cycles later."""

    def __init__(self, dut):
        self.dut = dut
        self.cfg = configuration(dut)
        self.tree = parameter(dut, "TREE", 1)
        self.lane = parameter(dut, "LANE", 1)
        self.rows = {}
        self.pending = {}
        self.scrub_pending = {}
        self.read_pending = {}
        self.read_here_pending = set()
        self.scrubs = 0
        self.edge = 0
        self.checked = 0
        self.keys = 0
        self.key_line = [(0, 0)] * (KEY_DELAY + 1)
        self.outcomes = Counter()

    async def start(self):
        layouts.fit_slot_width(len(self.dut.slot_i))
        self.idle()
        await start_clock(self.dut)
        await reset(self.dut)

    def idle(self):
        self.dut.slot_i.value = layouts.slot(layouts.SLOT_BUBBLE)
        self.dut.walk_i.value = 0
        self.send_key(0)

    def send_key(self, packed, profile=0):
        self.key_line = [(packed, profile)] + self.key_line[:-1]
        self.dut.key_i.value, self.dut.profile_i.value = self.key_line[-1]

    # stimulus items

    def slot_write(self, tree, row, slot, data, flips=()):
        codeword = RULE_CODE.inject(RULE_CODE.encode(data.pack()), flips)
        word = layouts.token_word(SLOT_WR, tree=tree, row=row, slot=slot, data=codeword)
        return ("token", word, (row, slot, data, codeword) if tree == self.tree else None)

    def node_write(self, row, data):
        return ("token", layouts.token_word(NODE_WR, tree=self.tree, level=1, row=row, data=data), None)

    def init_row(self, row):
        return ("init", row)

    def contents(self, row):
        return self.rows.get(row, [(None, None)] * self.cfg.leaf_slots)

    def lookup(self, key, row=None, ecc_err=False, want=None):
        """A key on `row`. The test's own expectation `want` must agree with the model's."""
        return ("key", key, row, ecc_err, want)

    def scrub_read(self, row):
        return ("scrub", row)

    def scrub_write(self, tree, row, slot, data, flips=()):
        kind, word, info = self.slot_write(tree, row, slot, data, flips)
        return ("scrub_write", word, info)

    def read_token(self, row, slot, tree=None, level=LEAF_LEVEL, lane=None, flow=0):
        tree = self.tree if tree is None else tree
        lane = self.lane if lane is None else lane
        word = layouts.token_word(READ, tree=tree, level=level, row=row, slot=slot, data=(lane << 16) | flow,
                                  cpl_tag=row & 0x7F)
        return ("read", word, lane == self.lane, (tree, level) == (self.tree, LEAF_LEVEL), row, slot)

    def expected_read(self, row, slot):
        contents = self.rows.get(row)
        if contents is None or contents[slot][1] is None:
            raise CheckError(f"row {row} slot {slot} was read back before it was written")
        return contents[slot][1]

    def expected_scrub(self, row):
        if row >= self.cfg.leaf_rows:
            return None
        contents = self.rows.get(row)
        if contents is None or any(codeword is None for _, codeword in contents):
            raise CheckError(f"row {row} was scrubbed before every slot of it was written")
        single = uncorrectable = 0
        fix_slot = None
        for slot, (_, codeword) in enumerate(contents):
            state = RULE_CODE.decode(codeword).state
            if state == EccState.SINGLE:
                single |= 1 << slot
                if fix_slot is None:
                    fix_slot = slot
            elif state != EccState.CLEAN:
                uncorrectable |= 1 << slot
        want = {"valid": 1, "single": single, "uncorrectable": uncorrectable, "fix": int(fix_slot is not None)}
        if fix_slot is not None:
            want["fix_slot"] = fix_slot
            want["fix_codeword"] = contents[fix_slot][1]
        return want

    def expected(self, key, row, ecc_err, err_uncorrectable=False):
        if ecc_err:
            return {"ecc_err": 1, "err_uncorrectable": int(err_uncorrectable)}
        if row is None:
            return {"hit": 0, "conflict": 0, "ecc_err": 0}
        contents = self.rows.get(row)
        if contents is None or any(data is None for data, _ in contents):
            raise CheckError(f"row {row} was read before every slot of it was written")
        result = expect_leaf(key, [data for data, _ in contents], [codeword for _, codeword in contents])
        if result.ecc:
            first_bad = next(slot for slot, (_, codeword) in enumerate(contents) if not RULE_CODE.is_clean(codeword))
            state = RULE_CODE.decode(contents[first_bad][1]).state
            return {"ecc_err": 1, "err_slot": first_bad, "err_uncorrectable": int(state != EccState.SINGLE)}
        flows = set(result.flows)
        if len(flows) > 1:
            return {"conflict": 1, "ecc_err": 0}
        if flows:
            return {"hit": 1, "flow": flows.pop(), "conflict": 0, "ecc_err": 0}
        return {"hit": 0, "conflict": 0, "ecc_err": 0}

    def drive(self, item):
        sample_edge = self.edge + 1
        if item is None:
            self.idle()
            return
        if item[0] == "scrub":
            self.scrubs += 1
            self.dut.slot_i.value = layouts.scrub_read_slot(item[1])
            self.dut.walk_i.value = 0
            self.send_key(0)
            want = self.expected_scrub(item[1])
            if want is not None:
                self.scrub_pending[sample_edge + SCRUB_LATENCY - 1] = (item[1], want)
            return
        if item[0] == "read":
            _, word, here, captures, row, slot = item
            self.dut.slot_i.value = layouts.token_slot(word)
            self.dut.walk_i.value = WALK_READ_HERE if here else 0
            self.send_key(0)
            if here:
                self.read_here_pending.add(sample_edge + LATENCY - 1)
            if here and captures:
                self.read_pending[sample_edge + READ_LATENCY - 1] = (row, slot, self.expected_read(row, slot))
            return
        if item[0] in ("token", "scrub_write"):
            make = layouts.token_slot if item[0] == "token" else layouts.scrub_write_slot
            self.dut.slot_i.value = make(item[1])
            self.dut.walk_i.value = 0
            self.send_key(0)
            if item[2] is not None:
                row, slot, data, codeword = item[2]
                self.rows.setdefault(row, [(None, None)] * self.cfg.leaf_slots)[slot] = (data, codeword)
            return
        if item[0] == "init":
            self.dut.slot_i.value = layouts.init_slot(item[1])
            self.dut.walk_i.value = 0
            self.send_key(0)
            if item[1] < self.cfg.leaf_rows:
                self.rows[item[1]] = [(EMPTY_SLOT, 0)] * self.cfg.leaf_slots
            return
        _, key, row, ecc_err, own = item
        self.keys += 1
        self.dut.slot_i.value = layouts.key_slot(key, tag=self.keys & 0xFFFF, stamp=self.keys, profile=key.profile)
        self.send_key(layouts.pack_key(key), key.profile)
        uncorrectable = bool(ecc_err) and self.keys % 2 == 1
        self.dut.walk_i.value = layouts.walk(at_leaf=row is not None, row=row or 0, ecc_err=ecc_err,
                                             err_level=1 if ecc_err else 0, err_uncorrectable=uncorrectable)
        want = self.expected(key, row, ecc_err, uncorrectable)
        if own is not None and any(want.get(name) != value for name, value in own.items()):
            raise CheckError(f"key {key} on row {row}: the model expects {want}, the test {own}")
        self.pending[sample_edge + LATENCY - 1] = (key, row, want)

    def compare_scrub(self):
        # only the valid bit is reset, so the other fields are read only when a check is due
        valid = self.dut.scrub_check_o._handle.get_signal_val_binstr()[0]
        entry = self.scrub_pending.pop(self.edge, None)
        if entry is None:
            if valid != "0":
                raise CheckError(f"edge {self.edge}: scrub check valid is {valid} with no scrub read of this tree's rows")
            return
        got = layouts.scrub_check(read(self.dut.scrub_check_o))
        row, want = entry
        wrong = {name: (got[name], value) for name, value in want.items() if got[name] != value}
        if wrong:
            detail = ", ".join(f"{name} {g:#x} (expected {w:#x})" for name, (g, w) in wrong.items())
            raise CheckError(f"edge {self.edge}: scrub of row {row}: {detail}")
        self.outcomes["scrub_fix" if want["fix"] else "scrub"] += 1

    def compare_read(self):
        word = read(self.dut.read_capture_o)
        valid, codeword = word >> layouts.RULE_CW_W, word & ((1 << layouts.RULE_CW_W) - 1)
        entry = self.read_pending.pop(self.edge, None)
        if entry is None:
            if word:
                raise CheckError(f"edge {self.edge}: read capture valid {valid} codeword {codeword:#x} with no read due")
            return
        row, slot, want = entry
        if not valid or codeword != want:
            raise CheckError(f"edge {self.edge}: read of row {row} slot {slot}: valid {valid} codeword "
                             f"{codeword:#x}, expected {want:#x}")
        self.outcomes["read"] += 1

    def compare(self):
        self.compare_scrub()
        self.compare_read()
        word = read(self.dut.tree_res_o)
        here = bool(word & TREE_RES_READ_HERE)
        if here != (self.edge in self.read_here_pending):
            raise CheckError(f"edge {self.edge}: tree result read_here is {int(here)}")
        self.read_here_pending.discard(self.edge)
        entry = self.pending.pop(self.edge, None)
        if entry is None:
            return
        key, row, want = entry
        got = layouts.tree_res(word)
        wrong = {name: (got[name], value) for name, value in want.items() if got[name] != value}
        if wrong:
            detail = ", ".join(f"{name} {g} (expected {w})" for name, (g, w) in wrong.items())
            raise CheckError(f"edge {self.edge}: key {key} on row {row}: {detail}")
        self.checked += 1
        if want.get("ecc_err"):
            self.outcomes["ecc"] += 1
        elif want.get("conflict"):
            self.outcomes["conflict"] += 1
        else:
            self.outcomes["hit" if want["hit"] else "miss"] += 1

    async def run(self, items, drain=True):
        """Drive `items` one per cycle; a generator sees the rows as of the item it yields."""
        source = iter(items)
        more = True
        while more or (drain and (self.pending or self.scrub_pending or self.read_pending)):
            await FallingEdge(self.dut.clk)
            item = next(source, StopIteration) if more else None
            if item is StopIteration:
                more, item = False, None
            self.drive(item)
            await RisingEdge(self.dut.clk)
            self.edge += 1
            await ReadOnly()
            self.compare()

    async def init_all(self):
        await self.run([self.init_row(row) for row in range(self.cfg.leaf_rows)])


def rule_pool(cfg, seed):
    rules = []
    for mix in ("acl", "fw", "ipc"):
        rules += generate(mix, seed, 120, max_flows=cfg.flows).rules
    rng = random.Random(seed)
    for _ in range(60):
        lengths = Lengths(*(rng.choice((0, 1, width // 2, width - 1, width)) for width in FIELD_WIDTHS))
        rules.append(Rule(rng.randrange(cfg.flows), random_key(rng), lengths))
    return rules


@cocotb.test()
async def latency_and_single_hit(dut):
    """A written rule is hit by the next key on its row, exactly LATENCY cycles after the key enters."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rule = Rule(7, Key(src_port=0x5000), Lengths(src_port=4))
    await bench.run([bench.slot_write(bench.tree, 3, 5, SlotData.of_rule(rule))])

    await FallingEdge(dut.clk)
    key = Key(src_port=0x5ABC)
    dut.slot_i.value = layouts.key_slot(key)
    bench.send_key(layouts.pack_key(key))
    dut.walk_i.value = layouts.walk(at_leaf=True, row=3)
    seen = []
    for offset in range(1, 9):
        await RisingEdge(dut.clk)
        await ReadOnly()
        result = layouts.tree_res(read(dut.tree_res_o))
        if result["hit"]:
            seen.append((offset, result["flow"]))
        await FallingEdge(dut.clk)
        bench.idle()
    if seen != [(LATENCY, 7)]:
        raise CheckError(f"hit seen at (cycle, flow) {seen}; expected flow 7 at cycle {LATENCY} only")


@cocotb.test()
async def prefix_match_per_field(dut):
    """Each field at lengths 0, 1, half, width-1 and width: the last prefix bit decides, lower bits never."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(11)
    items = []
    row = 0
    for field, width in enumerate(FIELD_WIDTHS):
        for length in sorted({0, 1, width // 2, width - 1, width}):
            lengths = [0] * 7
            lengths[field] = length
            rule = Rule(rng.randrange(bench.cfg.flows), random_key(rng), Lengths(*lengths))
            slot = rng.randrange(bench.cfg.leaf_slots)
            for other in range(bench.cfg.leaf_slots):
                items.append(bench.slot_write(bench.tree, row, other, SlotData.of_rule(rule) if other == slot else EMPTY_SLOT))
            for _ in range(3):
                inside = list(key_in_rule(rule, rng))
                items.append(bench.lookup(Key(*inside), row))
                if length:
                    last = list(inside)
                    last[field] ^= 1 << (width - length)
                    items.append(bench.lookup(Key(*last), row))
                if length < width:
                    below = list(inside)
                    below[field] ^= 1 << (width - length - 1)
                    items.append(bench.lookup(Key(*below), row))
            row = (row + 1) % bench.cfg.leaf_rows
    await bench.run(items)
    dut._log.info("%d keys checked", bench.checked)


@cocotb.test()
async def eight_slots_and_valid_bits(dut):
    """Eight rules in one row each hit on their own; cleared slots never hit; two flows in one row conflict."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(12)
    row = bench.cfg.leaf_rows - 1
    rules = [Rule(100 + slot, Key(dst_port=slot << 13), Lengths(dst_port=3)) for slot in range(8)]
    items = [bench.slot_write(bench.tree, row, slot, SlotData.of_rule(rule)) for slot, rule in enumerate(rules)]
    items += [bench.lookup(key_in_rule(rule, rng), row) for rule in rules for _ in range(2)]
    for slot in (1, 6):
        data = SlotData(0, rules[slot].flow, rules[slot].value, rules[slot].lengths)
        items.append(bench.slot_write(bench.tree, row, slot, data))
    items += [bench.lookup(key_in_rule(rule, rng), row) for rule in rules]
    items.append(bench.slot_write(bench.tree, row, 1, SlotData(1, 555, Key(), Lengths())))
    items += [bench.lookup(key_in_rule(rule, rng), row) for rule in rules]
    items.append(bench.slot_write(bench.tree, row, 1, SlotData(1, rules[3].flow, Key(), Lengths())))
    items += [bench.lookup(key_in_rule(rules[3], rng), row), bench.lookup(key_in_rule(rules[4], rng), row)]
    await bench.run(items)


@cocotb.test()
async def writes_against_reads_back_to_back(dut):
    """A key right behind a write to its row sees it; a key right ahead of it never does."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(13)
    pool = rule_pool(bench.cfg, 13)
    items = []
    for _ in range(300):
        row = rng.randrange(2)
        slot = rng.randrange(bench.cfg.leaf_slots)
        rule = rng.choice(pool)
        key = key_in_rule(rule, rng)
        pattern = rng.randrange(4)
        if pattern == 0:
            items += [bench.slot_write(bench.tree, row, slot, SlotData.of_rule(rule)), bench.lookup(key, row)]
        elif pattern == 1:
            items += [bench.lookup(key, row), bench.slot_write(bench.tree, row, slot, SlotData.of_rule(rule)),
                      bench.lookup(key, row)]
        elif pattern == 2:
            items += [bench.slot_write(bench.tree, row, slot, SlotData.of_rule(rule)), None, bench.lookup(key, row),
                      bench.slot_write(bench.tree, row, slot, EMPTY_SLOT), bench.lookup(key, row)]
        else:
            items += [bench.slot_write(bench.tree ^ 1, row, slot, SlotData.of_rule(rule)), bench.lookup(key, row),
                      bench.node_write(row, rng.getrandbits(56)), bench.lookup(key, row)]
    await bench.run(items)
    dut._log.info("%d keys checked", bench.checked)


def random_items(bench, rng, pool, count):
    hot = [0, 1, 2, bench.cfg.leaf_rows - 1]
    for _ in range(count):
        choice = rng.random()
        row = rng.choice(hot)
        if choice < 0.5:
            written = [data for data, _ in bench.contents(row) if data is not None and data.valid]
            if written and rng.random() < 0.6:
                key = key_in_rule(rng.choice(written).rule(), rng)
            elif written and rng.random() < 0.5:
                key = key_beside_rule(rng.choice(written).rule(), rng)
            else:
                key = random_key(rng)
            yield bench.lookup(key, row if rng.random() < 0.9 else None, rng.random() < 0.03)
        elif choice < 0.8:
            slot = rng.randrange(bench.cfg.leaf_slots)
            tree = bench.tree if rng.random() < 0.85 else (bench.tree + 1) % bench.cfg.trees
            flips = rng.sample(range(RULE_CODE.width), rng.choice((1, 2))) if rng.random() < 0.04 else ()
            pick = rng.random()
            if pick < 0.75:
                data = SlotData.of_rule(rng.choice(pool))
            elif pick < 0.82:
                data = SlotData(1, rng.randrange(bench.cfg.flows), random_key(rng), Lengths())
            else:
                data = EMPTY_SLOT
            yield bench.slot_write(tree, row, slot, data, flips)
        elif choice < 0.82:
            yield bench.init_row(row)
        elif choice < 0.85:
            yield bench.node_write(row, rng.getrandbits(56))
        else:
            yield None


@cocotb.test()
async def random_stream_with_errors(dut):
    """Random keys, writes, clears, init slots and injected codeword errors on a few hot rows."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(14 + int(getattr(cocotb, "RANDOM_SEED", 0) or 0))
    await bench.run(random_items(bench, rng, rule_pool(bench.cfg, 14), 4000))
    dut._log.info("%d keys checked: %s", bench.checked, dict(bench.outcomes))
    if bench.checked < 1500 or min(bench.outcomes[name] for name in ("hit", "miss", "conflict", "ecc")) < 20:
        raise CheckError(f"too few outcomes of some kind: {dict(bench.outcomes)}")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of a stream, then init and a fresh stream behave as from the start."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(15)
    pool = rule_pool(bench.cfg, 15)
    items = []
    for _ in range(60):
        row = rng.randrange(4)
        rule = rng.choice(pool)
        items += [bench.slot_write(bench.tree, row, rng.randrange(8), SlotData.of_rule(rule)),
                  bench.lookup(key_in_rule(rule, rng), row)]
    await bench.run(items, drain=False)
    await FallingEdge(dut.clk)
    await reset(dut)
    bench.pending.clear()
    bench.read_here_pending.clear()
    bench.rows.clear()
    await bench.init_all()
    items = []
    for _ in range(200):
        row = rng.randrange(4)
        rule = rng.choice(pool)
        items += [bench.slot_write(bench.tree, row, rng.randrange(8), SlotData.of_rule(rule)),
                  bench.lookup(key_in_rule(rule, rng), row), bench.lookup(random_key(rng), row)]
    await bench.run(items)


@cocotb.test()
async def scrub_read_check_and_write(dut):
    """Scrub reads report every slot's error class and carry the lowest correctable codeword; scrub writes land like tokens."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(16)
    pool = rule_pool(bench.cfg, 16)
    items = []
    for _ in range(250):
        row = rng.randrange(4)
        for slot in rng.sample(range(bench.cfg.leaf_slots), rng.randrange(1, 4)):
            flips = rng.sample(range(RULE_CODE.width), rng.choice((0, 1, 1, 2, 3)))
            items.append(bench.slot_write(bench.tree, row, slot, SlotData.of_rule(rng.choice(pool)), flips))
        items.append(bench.scrub_read(row))
        if rng.random() < 0.3:
            items.append(bench.scrub_read(bench.cfg.leaf_rows + rng.randrange(8)))
        rule = rng.choice(pool)
        target = rng.randrange(bench.cfg.leaf_slots)
        pattern = rng.randrange(3)
        if pattern == 0:
            items += [bench.scrub_write(bench.tree, row, target, SlotData.of_rule(rule)),
                      bench.lookup(key_in_rule(rule, rng), row), bench.scrub_read(row)]
        elif pattern == 1:
            items += [bench.lookup(key_in_rule(rule, rng), row), bench.scrub_write(bench.tree ^ 1, row, target,
                      SlotData.of_rule(rule)), bench.scrub_read(row), bench.lookup(random_key(rng), row)]
        else:
            items += [bench.scrub_read(row), bench.slot_write(bench.tree, row, target, SlotData.of_rule(rule)),
                      bench.scrub_read(row), bench.lookup(key_in_rule(rule, rng), row)]
    await bench.run(items)
    dut._log.info("%d keys checked: %s", bench.checked, dict(bench.outcomes))
    if bench.outcomes["scrub_fix"] < 50 or bench.outcomes["scrub"] < 10 or bench.outcomes["ecc"] < 20:
        raise CheckError(f"too few scrub outcomes of some kind: {dict(bench.outcomes)}")


@cocotb.test()
async def read_tokens_capture_raw_codewords(dut):
    """A read of this lane, tree and slot returns the raw codeword in force at its slot, errors included, and writes nothing."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(17)
    pool = rule_pool(bench.cfg, 17)
    items = []
    for _ in range(300):
        row = rng.randrange(3)
        slot = rng.randrange(bench.cfg.leaf_slots)
        rule = rng.choice(pool)
        flips = rng.sample(range(RULE_CODE.width), rng.choice((0, 0, 1, 2)))
        write = bench.slot_write(bench.tree, row, slot, SlotData.of_rule(rule), flips)
        pattern = rng.randrange(6)
        if pattern == 0:
            items += [write, bench.read_token(row, slot), bench.lookup(key_in_rule(rule, rng), row)]
        elif pattern == 1:
            items += [bench.read_token(row, slot), write, bench.read_token(row, slot)]
        elif pattern == 2:
            other = rng.randrange(bench.cfg.leaf_slots)
            items += [write, bench.read_token(row, slot), bench.read_token(row, other), bench.read_token(row, slot)]
        elif pattern == 3:
            items += [write, bench.scrub_read(row), bench.read_token(row, slot), bench.scrub_read(row)]
        elif pattern == 4:
            # reads that name another lane, tree or level must neither capture nor write
            strangers = [bench.read_token(row, slot, lane=bench.lane ^ 1),
                         bench.read_token(row, slot, tree=(bench.tree + 1) % bench.cfg.trees),
                         bench.read_token(row, slot, level=rng.randrange(1, bench.cfg.levels + 1))]
            items += [write] + rng.sample(strangers, 3) + [bench.lookup(key_in_rule(rule, rng), row),
                                                           bench.read_token(row, slot)]
        else:
            items += [write, bench.lookup(key_in_rule(rule, rng), row), bench.read_token(row, slot), None,
                      bench.read_token(bench.cfg.leaf_rows - 1, slot)]
    await bench.run(items)
    dut._log.info("%d keys checked: %s", bench.checked, dict(bench.outcomes))
    if bench.outcomes["read"] < 400 or bench.outcomes["ecc"] < 20:
        raise CheckError(f"too few reads or errors: {dict(bench.outcomes)}")


PROFILES = range(4)


def miss():
    return {"hit": 0, "conflict": 0}


def hit(flow):
    return {"hit": 1, "flow": flow, "conflict": 0}


@cocotb.test()
async def profile_selects_slot(dut):
    """One container under two profiles, then under all four: a key hits only the slot of its own profile."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(18)
    row = 5
    value = random_key(rng)
    lengths = Lengths(*(rng.randrange(width // 2, width + 1) for width in FIELD_WIDTHS))

    # profiles 1 and 2 in slots 2 and 6, the others empty
    pair = {1: Rule(21, value, lengths, 1), 2: Rule(22, value, lengths, 2)}
    items = [bench.slot_write(bench.tree, row, slot, EMPTY_SLOT) for slot in range(bench.cfg.leaf_slots)]
    items += [bench.slot_write(bench.tree, row, 2, SlotData.of_rule(pair[1])),
              bench.slot_write(bench.tree, row, 6, SlotData.of_rule(pair[2]))]
    for _ in range(4):
        key = key_in_rule(pair[1], rng)
        for profile in PROFILES:
            want = hit(pair[profile].flow) if profile in pair else miss()
            items.append(bench.lookup(key._replace(profile=profile), row, want=want))

    # every profile in its own slot, with the same container bits
    slots = {0: 0, 1: 3, 2: 4, 3: 7}
    rules = {profile: Rule(40 + profile, value, lengths, profile) for profile in PROFILES}
    items += [bench.slot_write(bench.tree, row, slots[profile], SlotData.of_rule(rules[profile]))
              for profile in PROFILES]
    items += [bench.slot_write(bench.tree, row, slot, EMPTY_SLOT) for slot in (2, 6)]
    for _ in range(4):
        key = key_in_rule(rules[0], rng)
        items += [bench.lookup(key._replace(profile=profile), row, want=hit(rules[profile].flow))
                  for profile in PROFILES]
        items += [bench.lookup(key_other_profile(rules[profile], rng), row) for profile in PROFILES]

    # a cleared slot takes only its own profile's keys away
    items.append(bench.slot_write(bench.tree, row, slots[2], EMPTY_SLOT))
    key = key_in_rule(rules[0], rng)
    for profile in PROFILES:
        want = miss() if profile == 2 else hit(rules[profile].flow)
        items.append(bench.lookup(key._replace(profile=profile), row, want=want))
    await bench.run(items)
    if bench.outcomes != Counter(hit=43, miss=9):
        raise CheckError(f"outcomes {dict(bench.outcomes)}, expected 43 hits and 9 misses")


@cocotb.test()
async def conflict_within_profile(dut):
    """Two flows of one profile on a key still conflict, and a slot of another profile neither adds nor hides one."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(19)
    row = bench.cfg.leaf_rows - 2
    value = random_key(rng)
    wide = Lengths(ctx=8)
    narrow = Lengths(ctx=16, src_port=4)
    items = [bench.slot_write(bench.tree, row, slot, EMPTY_SLOT) for slot in range(bench.cfg.leaf_slots)]
    items += [bench.slot_write(bench.tree, row, 1, SlotData.of_rule(Rule(31, value, wide, 3))),
              bench.slot_write(bench.tree, row, 5, SlotData.of_rule(Rule(32, value, narrow, 3))),
              bench.slot_write(bench.tree, row, 2, SlotData.of_rule(Rule(30, value, narrow, 0)))]
    for _ in range(6):
        key = key_in_rule(Rule(0, value, narrow, 3), rng)
        items += [bench.lookup(key, row, want={"conflict": 1}),
                  bench.lookup(key._replace(profile=0), row, want=hit(30)),
                  bench.lookup(key._replace(profile=1), row, want=miss())]
        # outside the narrow rule and inside the wide one, profile 3 alone hits
        outside = key._replace(src_port=key.src_port ^ 0x8000)
        items += [bench.lookup(outside, row, want=hit(31)),
                  bench.lookup(outside._replace(profile=0), row, want=miss())]

    # the same flow in both slots of profile 3 is one answer, not a conflict
    items.append(bench.slot_write(bench.tree, row, 5, SlotData.of_rule(Rule(31, value, narrow, 3))))
    key = key_in_rule(Rule(0, value, narrow, 3), rng)
    items += [bench.lookup(key, row, want=hit(31)), bench.lookup(key._replace(profile=0), row, want=hit(30))]
    await bench.run(items)
    if bench.outcomes["conflict"] < 6:
        raise CheckError(f"too few conflicts: {dict(bench.outcomes)}")


def profile_items(bench, rng, pool, count, seen):
    for _ in range(count):
        row = rng.randrange(3)
        if rng.random() < 0.35:
            rule = replace(rng.choice(pool), profile=rng.choice(PROFILES))
            yield bench.slot_write(bench.tree, row, rng.randrange(bench.cfg.leaf_slots), SlotData.of_rule(rule))
            continue
        written = [data.rule() for data, _ in bench.contents(row) if data is not None and data.valid]
        pick = rng.random()
        if written and pick < 0.5:
            key = key_in_rule(rng.choice(written), rng)
        elif written and pick < 0.8:
            key = key_other_profile(rng.choice(written), rng)
        else:
            key = random_key(rng, rng.choice(PROFILES))
        seen[key.profile] += 1
        yield bench.lookup(key, row)


@cocotb.test()
async def random_profiles(dut):
    """Random rules and keys of every profile on a few rows, with keys of a written rule under another profile."""
    bench = LeafBench(dut)
    await bench.start()
    await bench.init_all()
    rng = random.Random(20 + int(getattr(cocotb, "RANDOM_SEED", 0) or 0))
    seen = Counter()
    await bench.run(profile_items(bench, rng, rule_pool(bench.cfg, 20), 1500, seen))
    dut._log.info("%d keys checked: %s, by profile %s", bench.checked, dict(bench.outcomes), dict(seen))
    if min(seen[profile] for profile in PROFILES) < 50 or bench.outcomes["hit"] < 100 or bench.outcomes["miss"] < 100:
        raise CheckError(f"too few keys of some kind: {dict(bench.outcomes)}, by profile {dict(seen)}")
