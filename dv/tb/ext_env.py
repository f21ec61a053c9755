import random

from cocotb_coverage.coverage import CoverPoint

from dv.gen.keys import key_in_rule
from dv.model import Command, Key, Lengths, Node, NodeKind, Opcode, Rule, flush, node_write, slot_write
from dv.model import elog as elogmap
from dv.model import regs as regmap
from dv.model import stats as statsmap
from dv.model.elog import ElogModel, Entry, Location, bad_rows, lookup_location
from dv.model.formats import keys_to_dims
from dv.model.model import classify
from dv.model.stats import StatsModel, Timestamp, flush_positions
from dv.model.walk import walk_tree

from .env import EryEnv, EryTest
from .export_ring import ExportRing, WriteChannelMonitor
from .oracle import HostModel
from .scoreboard import Scoreboard

DIM_SRC_PORT = 9
MIN_FRAME = 64
MAX_FRAME = 9600


@CoverPoint("ext.scrub.outcome", xf=lambda outcome: outcome, bins=["cancelled", "corrected"])
def sample_scrub(outcome):
    pass


@CoverPoint("ext.sweep.hits_in_both_lanes", xf=lambda both: both, bins=[True])
def sample_sweep(both):
    pass


class ExtHostModel(HostModel):
    # per key: the answer at its stamp, the answer once every correctable row is rewritten, and the
    # failing rows that it reads in live trees, lowest tree first
    def judge(self, keys, stamps, lane):
        model = self.model
        out = [None] * len(keys)
        order = sorted(range(len(keys)), key=lambda i: stamps[i])
        start = 0
        while start < len(order):
            stamp = stamps[order[start]]
            end = start
            while end < len(order) and stamps[order[end]] == stamp:
                end += 1
            group = order[start:end]
            expects = model.expect_many([keys[i] for i in group], [stamp] * len(group), lane)
            state = model.state_at(stamp, lane)
            dims = keys_to_dims([keys[i] for i in group])
            for index, expect, key_dims in zip(group, expects, dims):
                rows = []
                for tree in expect.ecc_trees:
                    rows.extend(bad_rows(state, walk_tree(state, tree, key_dims, model.root_checked)))
                now = expect.verdict()
                fixed = now
                if rows and all(row.correctable for row in rows):
                    flows = set(expect.linear) | set(expect.overflow)
                    fixed = tuple(int(v) for v in classify(flows, False, False))
                out[index] = (now, fixed, rows)
            start = end
        return out


# Replaces the plain answer check. A key that reads a row with a single-bit error may get the error
# result or, once the scrubber has rewritten the row in its lane, the answer without the error, and
# never the error again for that codeword. Every hit goes to the statistics model and every ECC error
# result to the error log model.
class ExtScoreboard(Scoreboard):
    def check_answers(self):
        if not self.unchecked:
            return
        pending, self.unchecked = self.unchecked, []
        judged = self.ext.host.judge([record.key for record, _ in pending], [res.stamp for _, res in pending],
                                     self.lane)
        for (record, res), (now, fixed, rows) in zip(pending, judged):
            got = res.verdict()
            where = (f"key tag {record.tag:#06x} accepted in cycle {record.accepted}: {record.key} at stamp "
                     f"{res.stamp}")
            single = {(row.place(), row.codeword) for row in rows if row.correctable}
            if got == now:
                if now != fixed and single <= self.corrected:
                    self.fail(f"{where} gave {got}, but its rows were already read corrected in this lane")
                for row in single:
                    self.first_error.setdefault(row, record.accepted)
                    self.last_error[row] = record.accepted
            elif got == fixed:
                for row in single - self.corrected:
                    self.first_fixed[row] = record.accepted
                self.corrected |= single
                self.fixed_results += 1
            else:
                self.fail(f"{where} gave (status, cause, flow) {got}, expected {now}"
                          + (f" or {fixed} once scrubbed" if fixed != now else "")
                          + f" ({self.oracle.explain(record.key, res.stamp, self.lane)})")
            if res.status != 1 and res.flow:
                self.fail(f"{where}: flow {res.flow:#x} on a result that is not a hit")
            if res.status == 1:
                self.ext.stats.hit(self.lane, res.flow, record.length, res.stamp, record.accepted)
            elif res.status == 2 and res.cause == 1:
                failing = [row for row in rows if (row.place(), row.codeword) not in self.corrected]
                self.ext.elog.lookup(lookup_location(self.lane, failing[0] if failing else rows[0]))


# Rules on exact source ports in one tree: a root split on the port, two split-leaf nodes in level 1 and
# four leaf rows from `base_row`, one per quarter of the port range.
class PortTree:
    def __init__(self, tree=0, base_row=0):
        self.tree = tree
        self.base_row = base_row
        self.rules = {}
        self.used = {}

    def nodes(self):
        return [
            (0, 0, Node(NodeKind.SPLIT_NODE, DIM_SRC_PORT, 0x7FFF, 0)),
            (1, 0, Node(NodeKind.SPLIT_LEAF, DIM_SRC_PORT, 0x3FFF, self.base_row)),
            (1, 1, Node(NodeKind.SPLIT_LEAF, DIM_SRC_PORT, 0xBFFF, self.base_row + 2)),
        ]

    def node_commands(self):
        return [node_write(self.tree, level, row, node) for level, row, node in self.nodes()]

    def node(self, level, row):
        return next(node for l, r, node in self.nodes() if (l, r) == (level, row))

    def leaf_row(self, quarter):
        return self.base_row + quarter

    def add(self, flow, quarter=None, slot=None):
        quarter = flow % 4 if quarter is None else quarter
        row = self.leaf_row(quarter)
        taken = self.used.setdefault(row, set())
        slot = min(set(range(8)) - taken) if slot is None else slot
        taken.add(slot)
        port = (quarter << 14) | 0x100 | (flow & 0xFF) << 4 | slot
        rule = Rule(flow, Key(src_port=port), Lengths(src_port=16))
        self.rules[flow] = (rule, row, slot)
        return slot_write(self.tree, row, slot, rule)

    def rewrite(self, flow, new_flow=None, inject=None):
        rule, row, slot = self.rules[flow]
        if new_flow is not None and new_flow != flow:
            rule = Rule(new_flow, rule.value, rule.lengths)
            del self.rules[flow]
            self.rules[new_flow] = (rule, row, slot)
        return slot_write(self.tree, row, slot, rule, inject=inject)

    def delete(self, flow):
        rule, row, slot = self.rules.pop(flow)
        self.used[row].discard(slot)
        return slot_write(self.tree, row, slot)

    def rule(self, flow):
        return self.rules[flow][0]


# Keys inside the given rules, frame lengths from 64 to 9,600 bytes, and a share of keys that miss.
class FlowKeys:
    def __init__(self, rules, miss_ratio=0.0):
        self.rules = list(rules)
        self.miss_ratio = miss_ratio

    def __call__(self, rng):
        length = MIN_FRAME if rng.random() < 0.3 else rng.randint(MIN_FRAME, MAX_FRAME)
        if not self.rules or rng.random() < self.miss_ratio:
            return Key(src_port=0x3FFF - rng.randrange(16), ctx=rng.getrandbits(32)), length
        return key_in_rule(rng.choice(self.rules), rng), length


class ExtEnv(EryEnv):
    def build_phase(self):
        super().build_phase()
        self.host = ExtHostModel(self.cfg)
        self.ring.host_model = self.host
        self.stats = StatsModel()
        self.elog = ElogModel()
        self.flush_flows = {}
        self.flush_log = []
        self._timestamp = None
        self.regs.write_hooks.append(self._register_write)
        self.handshakes = [[], []]
        for lane, (monitor, board) in enumerate(zip(self.monitors, self.scoreboards)):
            monitor.on_result = self._result_hook(lane, board)
        for board in self.scoreboards:
            board.__class__ = ExtScoreboard
            board.oracle = self.host
            board.ext = self
            board.corrected = set()
            board.fixed_results = 0
            board.first_error = {}
            board.last_error = {}
            board.first_fixed = {}
        self.export = self.bench.add(ExportRing(self.bench, self.regs, self.mem))
        self.writes = self.bench.add(WriteChannelMonitor(self.bench, self.export))
        self.export.on_record = self.on_record
        self.mem.write_hooks.remove(self.ring._check_cpl_write)
        self.mem.write_hooks.append(self.route_write)
        self.ring.on_counts = self.on_flush_counts
        self.rng = random.Random(self.seed * 7 + 3)

    # keeps the handshake cycle of every result with its stamp
    def _result_hook(self, lane, board):
        def hook(word, first_cycle, handshake_cycle):
            self.handshakes[lane].append((handshake_cycle, (int(word) >> 40) & 0xFFFFFFFF))
            board.result(word, first_cycle, handshake_cycle)
        return hook

    def on_block_reset(self):
        super().on_block_reset()
        self._timestamp = None
        self.stats.reset()
        self.elog.reset()
        for board in self.scoreboards:
            board.corrected = set()
            board.first_error = {}
            board.last_error = {}
            board.first_fixed = {}

    def check_lane1_idle(self):
        pass

    def route_write(self, addr, strb, raw):
        if self.export.contains(addr):
            self.export.check_write(addr, strb, raw, self.bench.cycle)
        else:
            self.ring._check_cpl_write(addr, strb, raw)

    def on_record(self, record, cycle):
        self.stats.record(record, cycle, lost=self.export.writes[-1].failed)

    def on_flush_counts(self, expected, entry):
        flow = self.flush_flows.get(expected.cmd_id)
        if flow is None:
            self.bench.fail(f"flush completion for command {expected.cmd_id:#06x}, which the bench never sent")
        word = int.from_bytes(entry, "little")
        packets = (word >> 32) & 0xFFFFFFFF
        length = (word >> 64) & ((1 << 64) - 1)
        self.stats.flush_done(flow, self.bench.cycle, packets, length, lost=expected.write_failed)
        self.flush_log.append((flow, self.bench.cycle, packets, length))

    def submit(self, commands):
        entries = super().submit(commands)
        for entry in entries:
            if entry.opcode == Opcode.FLUSH:
                self.flush_flows[entry.cmd_id] = Command.from_bytes(entry.raw).flow
        return entries

    async def drain(self, limit=None):
        for source in self.sources:
            source.stop()
        await self.bench.wait_until(
            lambda: all(source.idle for source in self.sources)
            and all(board.outstanding == 0 for board in self.scoreboards) and self.ring.idle,
            limit or 4000, "drain of keys and commands")

    # set-up

    async def setup(self, scrub=0, sweep=0, maint=None, token_share=None, inject=False, exp_log2=7, irq=0,
                    prescale=0):
        if inject:
            self.ring.inject_en = True
            self.host.set_inject(True)
        self.export.log2 = exp_log2
        await self.export.configure()
        writes = [(statsmap.SWEEP_PERIOD, sweep), (regmap.IRQ_ENABLE, irq)]
        if scrub is not None:
            writes.insert(0, (elogmap.SCRUB_PERIOD, scrub))
        if maint is not None:
            writes.append((regmap.MAINT_SHARE, maint))
        if token_share is not None:
            writes.append((regmap.TOKEN_SHARE, token_share))
        for addr, data in writes:
            await self.regs.write(addr, data)
        if prescale:
            await self.regs.write(statsmap.TS_PRESCALE, prescale)
        await self.ring.configure()

    async def install(self, tree, flows):
        await self.load(tree.node_commands() + [tree.add(flow) for flow in flows])

    def keys(self, rules, rate=1.0, lanes=(0, 1), miss_ratio=0.0):
        for lane in lanes:
            source = self.sources[lane]
            source.make_key = FlowKeys(rules, miss_ratio)
            source.saturate = rate >= 1.0
            source.rate = rate

    def stop_keys(self):
        for source in self.sources:
            source.stop()

    # the internal reset is released at the second rising edge after rst_n rises
    @property
    def timestamp(self):
        if self._timestamp is None:
            self._timestamp = Timestamp(self.bench.release_cycle + 2)
        return self._timestamp

    @property
    def prescale(self):
        return self.timestamp.value_at(self.bench.cycle)

    def _register_write(self, access):
        if access.addr & ~3 == statsmap.TS_PRESCALE:
            self.timestamp.write(max(access.addr_done, access.data_done), access.data, access.strb)

    def stamp_of(self, cycle):
        return self.timestamp.at(cycle)

    # statistics

    def check_answers(self):
        for board in self.scoreboards:
            board.check_answers()

    async def flush_all(self, flows=None):
        self.check_answers()
        flows = sorted(set(self.stats.hit_flows()) | set(flows or ()))
        await self.run_commands([flush(flow) for flow in flows], limit=20_000)
        return flows

    async def final_drain(self, flows=None, slack=0):
        await self.drain()
        await self.flush_all(flows)
        await self.bench.wait(4 * self.latency)
        self.check_stats(slack=slack)

    def check_stats(self, drained=True, slack=0):
        self.check_answers()
        positions = flush_positions(self.host.model.tokens)
        problems = self.stats.problems(positions, drained=drained, slack=slack)
        period = self.prescale + 1
        problems += self.stats.check_times(self.stamp_of, reach=4 * (self.latency + 16),
                                           slack=(self.latency + 16) // period + 2)
        if problems:
            self.bench.fail(f"{len(problems)} statistics mismatches: " + "; ".join(problems[:8]))

    # Under saturated hits the sweep moves only through maintenance slots, so a full pass is long. A test
    # that needs the sweep near the low flow indices hits `marker` lightly in lane 0 and starts once its
    # record shows that a pass has just passed it.
    async def after_marker(self, rule, limit):
        before = sum(1 for _, record in self.export.records if record.flow == rule.flow)
        self.keys([rule], rate=0.05, lanes=(0,))
        await self.bench.wait_until(
            lambda: sum(1 for _, record in self.export.records if record.flow == rule.flow) > before,
            limit, f"a record of the marker flow {rule.flow}")

    # error log

    async def read_log(self):
        entries = []
        status = await self.regs.read(elogmap.ELOG_STATUS)
        dropped = status >> 16
        while status & 0x1F:
            location = Location.unpack(await self.regs.read(elogmap.ELOG_LOC))
            count = await self.regs.read(elogmap.ELOG_COUNT)
            time = await self.regs.read(elogmap.ELOG_TIME)
            entries.append(Entry(location, count, time))
            await self.regs.write(elogmap.ELOG_POP, 1)
            status = await self.regs.read(elogmap.ELOG_STATUS)
            if len(entries) > elogmap.LOG_ENTRIES + 4:
                self.bench.fail(f"error log still holds entries after {len(entries)} pops")
        empty = await self.regs.read(elogmap.ELOG_LOC)
        self.bench.check(empty == 0, f"ELOG_LOC reads {empty:#x} with the log empty")
        return entries, dropped

    async def ecc_counts(self):
        return (await self.regs.read(elogmap.ECC_CORRECTED), await self.regs.read(elogmap.ECC_UNCORRECTED))

    async def set_scrub(self, period):
        await self.regs.write(elogmap.SCRUB_PERIOD, period)


# Counter banks have no command path, so a test reaches them through the macro models of the bank RAMs.
# The statistics unit of a lane is found by name below the top, as the instance that holds g_bank and
# carries the lane's LANE parameter.
def counter_banks(dut, lane, depth=4):
    from cocotb.handle import HierarchyArrayObject, HierarchyObject

    from dv.unit.test_stats import PART_ROWS, CounterRam

    level = [dut]
    for _ in range(depth):
        below = []
        for handle in level:
            for child in handle:
                if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                    continue
                if isinstance(child, HierarchyObject) and hasattr(child, "g_bank") and hasattr(child, "LANE") \
                        and int(child.LANE.value) == lane:
                    return [CounterRam(child.g_bank[bank], PART_ROWS) for bank in (0, 1)]
                below.append(child)
        level = below
    return []


class ExtTest(EryTest):
    budget = 100_000

    def build_phase(self):
        self.env = ExtEnv("env", self)
