import copy
import random

import pyuvm
from cocotb.triggers import FallingEdge

from dv.builder import Builder
from dv.gen.mixes import generate
from dv.gen.table1 import table1_build, table1_keys
from dv.model import CmdStatus, Command, Key, Lengths, Node, NodeKind, Opcode, Rule, SlotData
from dv.model import fence, flush, map_write, node_write, nop, ovf_write, read, slot_write
from dv.model import regs as regmap
from dv.model.formats import OverflowEntry, pack_key
from dv.model.validate import (BUILD_COMPLETE, READ_LEVEL_COUNTER, READ_LEVEL_LEAF, READ_LEVEL_MAP,
                               READ_LEVEL_OVERFLOW, check_command)
from dv.model.tables import token_of
from dv.tb import EryTest
from dv.tb.axil import RegAccess
from dv.tb.cover_probes import find_units
from dv.tb.readback import ReadBuffers
from dv.tb.stream import ReadyPattern
from dv.tb.traffic import InRuleKeys, RuleKeys

CLOCK_HZ = 575e6
KEY_RATE = 297.6e6 / CLOCK_HZ
WRITE_TARGET = 100e6 / CLOCK_HZ


def build_mix(env, mix, seed, target_rules):
    rule_set = generate(mix, seed, target_rules, max_flows=env.cfg.flows)
    builder = Builder(env.cfg)
    result = builder.build(rule_set.rules)
    placed = [entry[0] for entry in result.placed]
    env.bench.check(len(placed) > target_rules // 2,
                    f"{mix} set {seed}: only {len(placed)} of {len(rule_set.rules)} rules placed")
    return builder, result, placed


@pyuvm.test()
class RegisterResetTest(EryTest):
    """Identification, configuration and reset values of the register block."""

    budget = 20_000
    scrub_walk = True

    async def scenario(self, env):
        for addr, value in regmap.idle_values(env.cfg).items():
            got = await env.regs.read(addr)
            env.bench.check(got == value, f"register {addr:#05x} reads {got:#x}, expected {value:#x}")

        regs = env.regs
        for value, stored in ((5, 5), (1, 5), (0, 5), (255, 255), (2, 2), (8, 8)):
            await regs.write(regmap.TOKEN_SHARE, value)
            got = await regs.read(regmap.TOKEN_SHARE)
            env.bench.check(got == stored, f"TOKEN_SHARE {got} after writing {value}, expected {stored}")


@pyuvm.test()
class RegisterAccessTest(EryTest):
    """STATUS around a batch, the end points of each range, byte strobes on the doorbells and the rules
    that ignore writes to a ring's base and size."""

    budget = 6_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        ring = env.ring
        idle = regmap.STATUS_INIT_DONE | regmap.STATUS_CMD_IDLE

        async def expect(addr, value, what):
            got = await regs.read(addr)
            bench.check(got == value, f"{what}: register {addr:#05x} reads {got:#x}, expected {value:#x}")

        async def write_and_expect(addr, data, value, what, strb=0xF):
            await regs.write(addr, data, strb)
            await expect(addr, value, what)

        await expect(regmap.STATUS, idle, "after initialization")

        # range end points, each write read back
        for addr, (low, high) in regmap.WRITE_RANGES.items():
            stored = regmap.reset_values(env.cfg)[addr]
            for value in (high, low - 1, low, high + 1, high, low):
                if low <= value <= high:
                    stored = value
                await write_and_expect(addr, value, stored, f"write of {value}")
        await regs.write(regmap.TOKEN_SHARE, 8)

        # rings of 512 entries, so that the indices pass 0xFF
        ring.cmd_log2 = 9
        ring.cpl_log2 = 9
        ring.hold_doorbell = True
        ring.hold_cpl_head = True
        await ring.configure()
        configured = {
            regmap.CMD_BASE_LO: ring.cmd_base & regmap.BASE_MASK,
            regmap.CMD_BASE_HI: ring.cmd_base >> 32,
            regmap.CMD_SIZE: ring.cmd_log2,
            regmap.CPL_BASE_LO: ring.cpl_base & regmap.BASE_MASK,
            regmap.CPL_BASE_HI: ring.cpl_base >> 32,
            regmap.CPL_SIZE: ring.cpl_log2,
        }

        written = {regmap.CMD_TAIL: 0, regmap.CPL_HEAD: 0}

        async def run_batch(count, tail_data, strb, head_data):
            start = len(ring.history)
            env.submit([nop() for _ in range(count)])
            await bench.wait(2)
            tail = regmap.apply_strobes(written[regmap.CMD_TAIL], tail_data, strb)
            written[regmap.CMD_TAIL] = tail
            bench.check(tail == ring.tail, f"doorbell value {tail:#x}, the ring tail is {ring.tail:#x}")
            ring.mark_doorbell()
            await write_and_expect(regmap.CMD_TAIL, tail_data, tail, f"CMD_TAIL strobe {strb:#x}", strb)
            if count > 8:
                await expect(regmap.STATUS, regmap.STATUS_INIT_DONE, "while the batch runs")
            await env.wait_commands()

            done = ring.history[start:]
            bench.check(len(done) == count and all(c.status == 0 and c.completed >= 0 for c in done),
                        f"{len(done)} completions for {count} commands")
            for _ in range(16):
                if await regs.read(regmap.STATUS) == idle:
                    break
            await expect(regmap.STATUS, idle, "after the batch")
            await expect(regmap.CMD_HEAD, tail, "after the batch")
            await expect(regmap.CPL_TAIL, ring.cpl_head, "after the batch")

            head = regmap.apply_strobes(written[regmap.CPL_HEAD], head_data, strb)
            written[regmap.CPL_HEAD] = head
            bench.check(head == ring.cpl_head, f"CPL_HEAD value {head:#x}, the host has read {ring.cpl_head:#x}")
            await write_and_expect(regmap.CPL_HEAD, head_data, head, f"CPL_HEAD strobe {strb:#x}", strb)
            ring.cpl_head_reg = head

        # strobes 0x3 set both bytes of an index, strobe 0x1 keeps byte 1
        await run_batch(0x101, 0x5A5A0101, 0x3, 0xC3C30101)
        for addr, value in configured.items():
            other = 10 if addr in (regmap.CMD_SIZE, regmap.CPL_SIZE) else value ^ 0x3000
            await write_and_expect(addr, other, value, "write while enabled")
        await run_batch(3, 0xFFFFFF04, 0x1, 0xFFFFFF04)

        # base and size once disabled and idle
        await regs.write(regmap.CTRL, 0)
        ring.enabled = False
        await expect(regmap.STATUS, idle, "after disable")
        for addr in (regmap.CMD_SIZE, regmap.CPL_SIZE):
            await write_and_expect(addr, 8, 9, "size that cannot hold index 0x104")
            await write_and_expect(addr, 10, 10, "larger size")
            await write_and_expect(addr, 9, 9, "size that holds index 0x104")
        for addr in (regmap.CMD_BASE_LO, regmap.CPL_BASE_LO):
            await write_and_expect(addr, 0x00020ABC, 0x00020000, "base while disabled")
            await write_and_expect(addr, configured[addr], configured[addr], "base restored")

        # the rings still run from the indices kept
        await regs.write(regmap.CTRL, regmap.CTRL_ENABLE)
        ring.enabled = True
        ring.hold_doorbell = False
        ring.hold_cpl_head = False
        done = await env.run_commands([nop(), nop()])
        bench.check([c.status for c in done] == [0, 0], f"statuses {[c.status for c in done]} after re-enable")
        await expect(regmap.CMD_HEAD, 0x106, "after re-enable")


@pyuvm.test()
class Table1Test(EryTest):
    """The ten-rule, two-field example in the top bits of the ports, bin size 2 and depth 2."""

    budget = 40_000

    async def scenario(self, env):
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        env.bench.check(not result.unplaced, f"table 1 build left {len(result.unplaced)} rules out")
        await env.load(result.commands)

        keys = table1_keys(seed=env.seed, repeat=2)
        env.push_keys(keys)
        await env.drain()
        board = env.scoreboards[0]
        env.bench.check(board.results == len(keys), f"{board.results} results for {len(keys)} keys")
        env.bench.check(board.last_stamp == env.host.tokens,
                        f"keys ran at stamp {board.last_stamp}, {env.host.tokens} tokens were loaded")
        hit_flows = {env.host.answer(key, env.host.tokens)[2] for key in keys} - {0}
        env.bench.check(hit_flows == set(range(1, 11)), f"flows hit {sorted(hit_flows)}")
        env.bench.check(board.answers[0] > 0, "no key missed")


class RandomRuleSetTest(EryTest):
    mix = None
    rate = 0.8
    burst = (None, None)
    budget = 80_000

    async def scenario(self, env):
        await env.ring.configure()
        builder, result, placed = build_mix(env, self.mix, 2, 320)
        await env.load(result.commands)

        source = env.sources[0]
        source.make_key = RuleKeys(placed, hit_ratio=0.75)
        source.rate = self.rate
        source.burst_on, source.burst_off = self.burst
        env.monitors[0].pattern = ReadyPattern(env.seed, probability=0.95)
        await env.bench.wait(6000)
        await env.drain()
        board = env.scoreboards[0]
        env.bench.check(board.answers[1] > 1000 and board.answers[0] > 200,
                        f"answers {board.answers}: the mix gave too few hits or misses")
        await env.check_final_stamp()


@pyuvm.test()
class RandomAclTest(RandomRuleSetTest):
    mix = "acl"


@pyuvm.test()
class RandomFirewallTest(RandomRuleSetTest):
    mix = "fw"
    rate = 1.0
    burst = (300, 100)


@pyuvm.test()
class RandomIpChainTest(RandomRuleSetTest):
    mix = "ipc"


@pyuvm.test()
class UpdatesUnderTrafficTest(EryTest):
    """Inserts, deletes and leaf rewrites as tokens while a key enters in every cycle."""

    budget = 120_000

    async def scenario(self, env):
        rng = random.Random(env.seed)
        await env.ring.configure()
        rule_set = generate("fw", 3, 360, max_flows=env.cfg.flows)
        rules = rule_set.rules
        rng.shuffle(rules)
        first, rest = rules[: len(rules) // 2], rules[len(rules) // 2:]
        builder = Builder(env.cfg)
        result = builder.build(first)
        await env.load(result.commands)
        installed = [entry[0] for entry in result.placed]

        keys = RuleKeys([], hit_ratio=0.5, focus_ratio=0.4)
        keys.rules = installed
        source = env.sources[0]
        source.make_key = keys
        source.saturate = True
        env.sources[1].make_key = keys
        env.sources[1].rate = 0.5

        counts = {"insert": 0, "split": 0, "rebuild": 0, "delete": 0, "rewrite": 0, "refused": 0}
        touched = []
        for step in range(320):
            choice = rng.random()
            if choice < 0.5 and rest:
                rule = rest.pop()
                saved = copy.deepcopy(builder)
                update = builder.insert(rule)
                if not update.ok:
                    builder = saved
                    counts["refused"] += 1
                    continue
                counts[{"leaf split": "split", "rebuild": "rebuild"}.get(update.how, "insert")] += 1
                installed.append(rule)
                commands = update.commands
                touched.append(rule)
            elif choice < 0.75 and len(installed) > 20:
                rule = installed.pop(rng.randrange(len(installed)))
                commands = builder.delete(rule).commands
                counts["delete"] += 1
                touched.append(rule)
            else:
                rule = rng.choice(installed)
                moved = Rule(rng.randrange(env.cfg.flows), rule.value, rule.lengths)
                commands = builder.rewrite(rule, moved).commands
                installed[installed.index(rule)] = moved
                counts["rewrite"] += 1
                touched.append(moved)
            keys.focus = touched[-16:]
            env.submit(commands)
            await env.bench.wait(rng.randrange(30))
            while env.ring.outstanding > 24:
                await env.bench.wait(8)

        await env.wait_commands()
        await env.bench.wait(200)
        await env.drain()
        self.logger.info("updates: %s, %d tokens", counts, env.host.tokens)
        env.bench.check(all(counts[kind] for kind in ("insert", "split", "delete", "rewrite")),
                        f"update kinds not all exercised: {counts}")
        env.bench.check(env.scoreboards[0].results > 4000, "too few keys under updates")
        await env.check_final_stamp()


# Each case aims at `target`, the (tree, row, slot) of an installed rule, so that a command applied by
# mistake changes answers. BAD_SLOT and BAD_LANE cannot be reached, because the slot and lane fields
# are no wider than the configuration.
def malformed_commands(cfg, target):
    tree, row, slot = target
    rule = Rule(5, Key(src_port=0x1234), Lengths(src_port=16))
    leaf = Node(NodeKind.LEAF, 0, 0, 0)
    cases = []

    def add(command, status, extra=0):
        command.extra |= extra
        cases.append((command, status))

    add(Command(0x09), CmdStatus.BAD_OPCODE)
    add(Command(0xFF), CmdStatus.BAD_OPCODE)
    add(Command(Opcode.OVF_MASK), CmdStatus.BAD_OPCODE)

    add(slot_write(tree, row, slot, rule), CmdStatus.RESERVED, extra=1 << 9)
    add(slot_write(tree, row, slot, rule), CmdStatus.RESERVED, extra=1 << 63)
    add(slot_write(tree, row, slot, rule), CmdStatus.RESERVED, extra=1 << (63 * 8))
    add(node_write(tree, 0, 0, leaf), CmdStatus.RESERVED, extra=1 << (6 * 32))
    add(node_write(tree, 0, 0, leaf), CmdStatus.RESERVED, extra=1 << (3 * 32 + 17))
    add(nop(), CmdStatus.RESERVED, extra=1 << 32)

    add(node_write(cfg.trees, 0, 0, leaf), CmdStatus.BAD_TREE)
    add(slot_write(15, row, slot, rule), CmdStatus.BAD_TREE)

    add(node_write(tree, cfg.levels + 1, 0, leaf), CmdStatus.BAD_LEVEL)
    bad_level = slot_write(tree, row, slot, rule)
    bad_level.level = 1
    add(bad_level, CmdStatus.BAD_LEVEL)

    add(node_write(tree, 0, 1, leaf), CmdStatus.BAD_ROW)
    add(node_write(tree, 2, cfg.rows(2), leaf), CmdStatus.BAD_ROW)
    add(slot_write(tree, cfg.leaf_rows, slot, rule), CmdStatus.BAD_ROW)
    add(slot_write(tree, 0x800 | row, slot, rule), CmdStatus.BAD_ROW)

    add(node_write(tree, 1, 0, Node(NodeKind.SPLIT_LEAF, 14, 0, 0)), CmdStatus.BAD_NODE)
    add(node_write(tree, 1, 0, Node(NodeKind.SPLIT_LEAF, 13, 4, 0)), CmdStatus.BAD_NODE)
    add(node_write(tree, 1, 0, Node(NodeKind.SPLIT_LEAF, 9, 0x10000, 0)), CmdStatus.BAD_NODE)
    add(node_write(tree, 1, 0, Node(NodeKind.SPLIT_LEAF, 11, 0x100, 0)), CmdStatus.BAD_NODE)
    add(node_write(tree, cfg.levels, 0, Node(NodeKind.SPLIT_NODE, 9, 5, 0)), CmdStatus.BAD_NODE)
    add(node_write(tree, 0, 0, Node(NodeKind.EMPTY, 3, 0, 0)), CmdStatus.BAD_NODE)
    add(node_write(tree, 0, 0, Node(NodeKind.EMPTY, 0, 1, 0)), CmdStatus.BAD_NODE)
    add(node_write(tree, 0, 0, Node(NodeKind.EMPTY, 0, 0, 1)), CmdStatus.BAD_NODE)

    add(node_write(tree, 0, 0, Node(NodeKind.LEAF, 0, 0, cfg.leaf_rows)), CmdStatus.BAD_CHILD)
    add(node_write(tree, 0, 0, Node(NodeKind.SPLIT_LEAF, 9, 7, cfg.leaf_rows - 1)), CmdStatus.BAD_CHILD)
    add(node_write(tree, 1, 0, Node(NodeKind.SPLIT_NODE, 9, 7, cfg.rows(2) - 1)), CmdStatus.BAD_CHILD)

    for field, length in (("ctx", 33), ("src_addr", 129), ("dst_addr", 200), ("src_port", 17),
                          ("dst_port", 31), ("proto", 9), ("tclass", 15)):
        lengths = Lengths(**{field: length})
        add(slot_write(tree, row, slot, SlotData(1, 5, Key(), lengths)), CmdStatus.BAD_PREFIX)

    add(slot_write(tree, row, slot, SlotData(1, cfg.flows, Key(), Lengths())), CmdStatus.BAD_FLOW)
    add(slot_write(tree, row, slot, SlotData(1, 0xFFFF, Key(), Lengths())), CmdStatus.BAD_FLOW)

    add(slot_write(tree, row, slot, rule, inject=[3]), CmdStatus.BAD_INJECT)
    three = slot_write(tree, row, slot, rule)
    three.inject_count = 3
    add(three, CmdStatus.BAD_INJECT)

    add(node_write(tree, 0, 0, Node(NodeKind.LEAF, 9, 0, 0)), CmdStatus.BAD_NODE)
    add(node_write(tree, 0, 0, Node(NodeKind.LEAF, 0, 5, 0)), CmdStatus.BAD_NODE)

    # a tree-map write applied by mistake would take the tree of the target out of service
    live_without_target = cfg.reset_live_mask & ~(1 << tree)
    add(map_write(live_without_target | 1 << cfg.trees), CmdStatus.BAD_TREE)
    add(map_write(live_without_target | 0x100), CmdStatus.BAD_TREE)
    add(map_write(live_without_target), CmdStatus.RESERVED, extra=1 << (4 * 32 + 9))
    add(map_write(live_without_target), CmdStatus.RESERVED, extra=1 << (1 * 32))
    add(fence(), CmdStatus.RESERVED, extra=1 << (2 * 32))
    add(fence(), CmdStatus.RESERVED, extra=1 << (4 * 32 + 31))
    add(flush(cfg.flows), CmdStatus.BAD_FLOW)
    add(flush(5), CmdStatus.RESERVED, extra=1 << 40)
    return cases


# READ commands of every level with their statuses. The host buffer address is replaced when the read is
# submitted, all but bits [5:0].
def read_commands(cfg, target):
    tree, row, slot = target
    counter, tree_map, overflow = READ_LEVEL_COUNTER, READ_LEVEL_MAP, READ_LEVEL_OVERFLOW
    buffer = 0x100000
    ok = [
        read(tree, 0, 0, 0, 0, buffer),
        read(tree, 1, 1, 5, 1, buffer),
        read(tree, cfg.levels, cfg.rows(cfg.levels) - 1, 0, 0, buffer),
        read(tree, READ_LEVEL_LEAF, row, slot, 1, buffer),
        read(tree, READ_LEVEL_LEAF, row, slot, 0, buffer),
        read(15, counter, 1, 7, 0, buffer),
        read(0, counter, cfg.flows - 1, 0, 1, buffer),
        read(9, tree_map, 0, 3, 1, buffer),
        read(0, overflow, cfg.ovf_entries - 1, 0, 0, buffer),
        read(15, overflow, 0, 6, 1, buffer),
    ]
    bad = [
        (read(tree, 1, 0, 0, 1, buffer | 0x10), CmdStatus.RESERVED),
        (read(tree, 1, 0, 0, 0, buffer | 0x20), CmdStatus.RESERVED),
        (read(tree, 1, 0, 0, 1, buffer), CmdStatus.RESERVED, 1 << (3 * 32)),
        (read(tree, 1, 0, 0, 1, buffer), CmdStatus.RESERVED, 1 << (2 * 32 + 5)),
        (read(tree, 1, 0, 0, 1, buffer), CmdStatus.RESERVED, 1 << (1 * 32 + 28)),
        (read(cfg.trees, 1, 0, 0, 0, buffer), CmdStatus.BAD_TREE),
        (read(cfg.trees, READ_LEVEL_LEAF, 0, 0, 0, buffer), CmdStatus.BAD_TREE),
        (read(tree, cfg.levels + 1, 0, 0, 0, buffer), CmdStatus.BAD_LEVEL),
        (read(tree, 11, 0, 0, 1, buffer), CmdStatus.BAD_LEVEL),
        (read(tree, 0, 1, 0, 0, buffer), CmdStatus.BAD_ROW),
        (read(tree, 2, cfg.rows(2), 0, 0, buffer), CmdStatus.BAD_ROW),
        (read(tree, READ_LEVEL_LEAF, cfg.leaf_rows, 0, 1, buffer), CmdStatus.BAD_ROW),
        (read(tree, tree_map, 1, 0, 0, buffer), CmdStatus.BAD_ROW),
        (read(tree, overflow, cfg.ovf_entries, 0, 1, buffer), CmdStatus.BAD_ROW),
        (read(tree, counter, cfg.flows, 0, 0, buffer), CmdStatus.BAD_FLOW),
    ]
    cases = [(command, CmdStatus.OK) for command in ok]
    for command, status, *extra in bad:
        command.extra |= extra[0] if extra else 0
        cases.append((command, status))
    return cases


class RejectTest(EryTest):
    """Rejected commands complete with their status and leave every answer as it was."""

    budget = 60_000

    def cases(self, cfg, target):
        raise NotImplementedError

    async def scenario(self, env):
        rng = random.Random(env.seed)
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        target = builder.location[0]
        rules = [entry[0] for entry in result.placed]

        cases = self.cases(env.cfg, target)
        for command, status in cases:
            model_status = check_command(command, env.cfg, env.host.inject_en)
            env.bench.check(model_status == status,
                            f"case {command} gives {model_status.name} in the model, meant {status.name}")

        near = [rule for rule in rules if builder.location[builder.rule_id[rule]][0] == target[0]]
        for source in env.sources:
            source.make_key = RuleKeys(rules, hit_ratio=0.4, focus=near, focus_ratio=0.4)
            source.saturate = True
        before = env.host.tokens
        await env.bench.wait(64)
        counts_before = (await env.regs.read(regmap.CMD_COUNT), await env.regs.read(regmap.CMD_ERRORS))
        env.bench.check(counts_before == (len(env.ring.history), 0),
                        f"CMD_COUNT and CMD_ERRORS read {counts_before} after {len(env.ring.history)} good commands")
        env.ring.strict_status = False

        good = 0
        for command, status in cases:
            if rng.random() < 0.3:
                env.submit([nop()])
                good += 1
            env.submit([command])
            await env.bench.wait(rng.randrange(4))
        await env.wait_commands()
        await env.bench.wait(100)
        await env.drain()

        statuses = [c.status for c in env.ring.history[-(len(cases) + good):]]
        env.bench.check(statuses.count(0) == good, f"statuses {statuses}")
        env.bench.check(not env.ring.status_mismatches,
                        f"{len(env.ring.status_mismatches)} completions with a wrong status: "
                        + "; ".join(env.ring.status_mismatches))
        env.bench.check(env.host.tokens == before, "the model took a token from a rejected command")
        await env.check_final_stamp()

        count, errors = await env.regs.read(regmap.CMD_COUNT), await env.regs.read(regmap.CMD_ERRORS)
        env.bench.check(count - counts_before[0] == len(cases) + good,
                        f"CMD_COUNT rose by {count - counts_before[0]}, {len(cases) + good} commands completed")
        env.bench.check(errors - counts_before[1] == len(cases),
                        f"CMD_ERRORS rose by {errors - counts_before[1]}, {len(cases)} commands were rejected")
        irq = await env.regs.read(regmap.IRQ_STATUS)
        env.bench.check(irq & regmap.IRQ_COMMAND_ERROR, f"IRQ_STATUS {irq:#x} lacks the command error bit")
        env.bench.check(irq & regmap.IRQ_COMPLETION, f"IRQ_STATUS {irq:#x} lacks the completion bit")
        env.bench.check(not env.irq.level, "irq high with IRQ_ENABLE clear")
        await env.regs.write(regmap.IRQ_ENABLE, regmap.IRQ_COMMAND_ERROR)
        await env.bench.wait(4)
        env.bench.check(env.irq.level, "irq low with a command error pending and enabled")
        await env.regs.write(regmap.IRQ_STATUS, regmap.IRQ_COMMAND_ERROR)
        irq = await env.regs.read(regmap.IRQ_STATUS)
        env.bench.check(not irq & regmap.IRQ_COMMAND_ERROR, f"IRQ_STATUS {irq:#x} after a write of one to clear")
        env.bench.check(irq & regmap.IRQ_COMPLETION, f"IRQ_STATUS {irq:#x}: clearing one bit cleared the other")
        await env.bench.wait(4)
        env.bench.check(not env.irq.level, "irq still high after its status bit was cleared")


@pyuvm.test()
class ValidationTest(RejectTest):
    def cases(self, cfg, target):
        return malformed_commands(cfg, target)


@pyuvm.test()
class ReadValidationTest(EryTest):
    """READ commands of every level and lane, accepted and rejected, among keys in both lanes: the status of
    each, the data of each accepted read at its token, no write for a rejected one, CMD_COUNT and
    CMD_ERRORS."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed + 5)
        await env.ring.configure()
        buffers = ReadBuffers(env)
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        target = builder.location[0]
        rules = [entry[0] for entry in result.placed]

        cases = read_commands(env.cfg, target)
        for command, status in cases:
            model_status = check_command(command, env.cfg, False, BUILD_COMPLETE)
            bench.check(model_status == status,
                        f"case {command} gives {model_status.name} in the model, meant {status.name}")
        chained_read = read(target[0], 1, 0, 0, 0, 0x100000)
        chained_read.chain = 1

        for source in env.sources:
            source.make_key = RuleKeys(rules, hit_ratio=0.7)
            source.saturate = True
        await bench.wait(64)
        counts_before = (await env.regs.read(regmap.CMD_COUNT), await env.regs.read(regmap.CMD_ERRORS))
        start = len(env.ring.history)
        tokens_before = env.host.tokens

        rng.shuffle(cases)
        for command, _ in cases:
            if rng.random() < 0.3:
                env.submit([nop()])
            buffers.submit_command(command)
            await bench.wait(rng.randrange(4))
        buffers.submit_command(chained_read)
        env.submit([nop(), nop()])
        env.monitors[1].pattern.stall(bench.cycle + 20, 150)
        await env.wait_commands(limit=20_000)
        await env.drain()

        done = env.ring.history[start:]
        statuses = [CmdStatus(c.status).name for c in done]
        accepted = sum(1 for _, status in cases if status == CmdStatus.OK)
        bench.check(statuses[-3:] == ["BAD_BATCH", "BATCH_ABORTED", "OK"], f"statuses {statuses[-3:]} after a "
                                                                        f"chained READ and two NOPs")
        bench.check(env.host.tokens - tokens_before == accepted,
                    f"{env.host.tokens - tokens_before} tokens for {accepted} accepted reads")
        bench.check(buffers.checked and not buffers.outstanding(), f"reads checked: {buffers.summary()}")
        buffers.check_counters()
        await env.check_final_stamp()

        count, errors = await env.regs.read(regmap.CMD_COUNT), await env.regs.read(regmap.CMD_ERRORS)
        failed = sum(1 for c in done if c.status != CmdStatus.OK)
        bench.check(count - counts_before[0] == len(done),
                    f"CMD_COUNT rose by {count - counts_before[0]}, {len(done)} commands completed")
        bench.check(errors - counts_before[1] == failed,
                    f"CMD_ERRORS rose by {errors - counts_before[1]}, {failed} commands failed")
        self.logger.info("reads checked by kind: %s", buffers.summary())


@pyuvm.test()
class OverflowPairTest(EryTest):
    """An overflow write's two ring entries give one completion in ring order and one token, and keys that
    the entry matches hit its flow in both lanes once the token has passed."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()
        key = Key(ctx=0xC0FFEE, src_port=0x1357)
        entry = OverflowEntry(1, 7, pack_key(key), pack_key(Key(ctx=0xFFFFFFFF, src_port=0xFFFF)))
        before = env.host.tokens
        done = await env.run_commands([nop()] + ovf_write(3, entry) + [nop()])
        seen = [(c.status, c.opcode) for c in done]
        bench.check(seen == [(CmdStatus.OK, Opcode.NOP), (CmdStatus.OK, Opcode.OVF_WR), (CmdStatus.OK, Opcode.NOP)],
                    f"completions (status, opcode) {seen}")
        bench.check(env.host.tokens == before + 1, f"{env.host.tokens - before} tokens for one overflow write")
        for lane in (0, 1):
            _, res, _ = await env.probe(key, lane)
            bench.check((res.status, res.flow) == (1, 7) and res.stamp == env.host.tokens,
                        f"lane {lane}: {res} for a key of the overflow entry")
        await env.check_final_stamp()


@pyuvm.test()
class ErrorResultsTest(EryTest):
    """Planted ECC errors and a conflict between trees give error results, and rewriting the rows clears them."""

    budget = 30_000

    async def scenario(self, env):
        env.ring.inject_en = True
        env.host.set_inject(True)
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)

        free = next(tree for tree in builder.live_trees() if not builder.images[tree].nodes)
        wildcard = Rule(env.cfg.flows - 1, Key(), Lengths())
        node_tree, level, node_row = next((tree, *place) for tree in builder.live_trees()
                                          for place in sorted(builder.images[tree].nodes) if place[0] > 0)
        node = builder.images[node_tree].nodes[(level, node_row)]
        rule_id, (tree, row, slot) = next(item for item in sorted(builder.location.items()) if item[1][0] != node_tree)
        rule = builder.rules[rule_id]
        # The slot gets a double error too, because the scrubber may correct a single one on a lookup's hint
        # at any time while the keys run, and this scoreboard does not allow for that.
        planted = [
            node_write(free, 0, 0, Node(NodeKind.LEAF, 0, 0, 5)),
            slot_write(free, 5, 0, wildcard),
            slot_write(tree, row, slot, rule, inject=[7, 9]),
            node_write(node_tree, level, node_row, node, inject=[3, 40]),
        ]
        repaired = [
            slot_write(free, 5, 0),
            slot_write(tree, row, slot, rule),
            node_write(node_tree, level, node_row, node),
        ]
        board = env.scoreboards[0]
        for commands, errors in ((planted, True), (repaired, False)):
            await env.load(commands)
            before = dict(board.causes)
            env.push_keys(table1_keys(seed=env.seed))
            await env.drain()
            seen = {cause: board.causes.get(cause, 0) - before.get(cause, 0) for cause in (1, 2)}
            if errors:
                env.bench.check(seen[1] > 0 and seen[2] > 0, f"error results by cause {seen}")
            else:
                env.bench.check(not any(seen.values()), f"error results by cause {seen} after the repair")
        await env.check_final_stamp()


def verdict_name(verdict):
    status, cause, flow = verdict
    return {0: "miss", 1: f"hit {flow:#x}", 2: f"error cause {cause}"}[status]


# Expected answers by stamp for a list of steps, each a list of commands and the answer once all of
# them are in. Stamps inside a step keep the answer from before it.
def answers_by_stamp(start, first, steps):
    answers = {start: first}
    stamp, answer = start, first
    for commands, after in steps:
        for _ in commands:
            stamp += 1
            answers[stamp] = answer
        answers[stamp] = answer = after
    return answers


def empty_live_tree(env, builder):
    tree = next((tree for tree in builder.live_trees() if not builder.images[tree].nodes), None)
    env.bench.check(tree is not None, "the ten-rule example left no live tree empty")
    return tree


@pyuvm.test()
class TreeMoveTest(EryTest):
    """A megaflow moved to another live tree by an insert and a delete while its keys enter in every
    cycle, then a second flow index on the same keys."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        rule = builder.rules[0]
        tree, row, slot = builder.location[0]
        target = empty_live_tree(env, builder)
        other = Rule(env.cfg.flows - 1 if rule.flow != env.cfg.flows - 1 else 1, rule.value, rule.lengths)
        leaf = Node(NodeKind.LEAF, 0, 0, 0)
        spare = env.cfg.spare
        hit = (1, 0, rule.flow)
        conflict = (2, 2, 0)

        # the copy goes to leaf row 0 of the target tree, the overlapping index first to the spare
        steps = [
            ([slot_write(target, 0, 0, rule), node_write(target, 0, 0, leaf)], hit),
            ([slot_write(tree, row, slot)], hit),
            ([slot_write(spare, 0, 0, other), node_write(spare, 0, 0, leaf)], hit),
            ([slot_write(tree, row, slot, other)], conflict),
            ([slot_write(tree, row, slot)], hit),
            ([slot_write(target, 0, 1, other)], conflict),
            ([slot_write(target, 0, 1)], hit),
        ]
        start = env.host.tokens
        answers = answers_by_stamp(start, hit, steps)
        board = env.scoreboards[0]
        board.kept = []
        source = env.sources[0]
        source.make_key = InRuleKeys([rule])
        source.saturate = True
        await bench.wait(100)
        for commands, _ in steps:
            await env.load(commands)
            await bench.wait(200)
        await env.drain()

        seen = {}
        for record, res in board.kept:
            want = answers.get(res.stamp)
            bench.check(want is not None and res.verdict() == want,
                        f"key tag {record.tag:#06x} at stamp {res.stamp} gave {verdict_name(res.verdict())}, "
                        f"expected {verdict_name(want) if want else 'no stamp beyond the steps'}")
            seen[res.stamp] = seen.get(res.stamp, 0) + 1
        board.kept = None
        both = start + 2
        unseen = [stamp for stamp in (both, both + 1, both + 3, both + 4, both + 5, both + 6, both + 7)
                  if not seen.get(stamp)]
        bench.check(not unseen, f"no key answered at stamps {unseen} (keys by stamp {sorted(seen.items())})")
        self.logger.info("keys by stamp: %s", sorted(seen.items()))
        await env.check_final_stamp()


# Inserts from `candidates` until one splits a leaf. Inserts that only fill a free slot, and splits of
# more than `limit` commands, are submitted as they come, and those the builder cannot place without a
# tree swap are rolled back.
def next_split(env, builder, candidates, installed, limit=None):
    while candidates:
        rule = candidates.pop()
        saved = copy.deepcopy(builder)
        before = dict(builder.location)
        update = builder.insert(rule)
        if not update.ok or any(command.opcode == Opcode.MAP_WR for command in update.commands):
            builder = saved
            continue
        installed.append(rule)
        if update.how == "leaf split" and (limit is None or len(update.commands) <= limit):
            moved = [builder.rules[rule_id] for rule_id, place in builder.location.items()
                     if rule_id in before and place[:2] != before[rule_id][:2]]
            return builder, rule, update.commands, moved
        env.submit(update.commands)
    env.bench.fail("no insert split a leaf")


@pyuvm.test()
class LeafSplitUnderTrafficTest(EryTest):
    """Two leaf splits written as single tokens while keys on the split leaf's own rules enter in every
    cycle, the first one token at a time so that keys are answered at every stamp inside it."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.ring.configure()
        rules = generate("fw", 5, 300, max_flows=env.cfg.flows).rules
        rng.shuffle(rules)
        builder = Builder(env.cfg)
        result = builder.build(rules[: len(rules) // 2])
        await env.load(result.commands)
        installed = [entry[0] for entry in result.placed]
        candidates = rules[len(rules) // 2:]

        board = env.scoreboards[0]
        source = env.sources[0]
        keys = InRuleKeys(installed)
        source.make_key = keys
        source.saturate = True
        for spread in (True, False):
            builder, new_rule, commands, moved = next_split(env, builder, candidates, installed)
            await env.wait_commands()
            await bench.wait(2 * env.latency)
            keys.rules = moved + [new_rule]
            await bench.wait(2 * env.latency)
            board.check_answers()
            board.kept = []
            start = env.host.tokens
            window_start = bench.cycle
            if spread:
                for index, command in enumerate(commands):
                    env.submit([command])
                    await bench.wait_until(lambda: board.last_stamp > start + index, 2000,
                                           f"a key behind token {index + 1} of the split")
                    await bench.wait(8)
            else:
                env.submit(commands)
                await env.wait_commands()
                await bench.wait_until(lambda: board.last_stamp >= start + len(commands), 2000,
                                       "a key behind the split")
            await bench.wait(2 * env.latency)
            window = bench.cycle - window_start
            accepted = source.accepted_between(window_start, bench.cycle)
            end = start + len(commands)

            seen = set()
            for record, res in board.kept:
                rule = keys.rule_of[record.key]
                want = (1, 0, rule.flow)
                if rule == new_rule and res.stamp < end:
                    flows = {other.flow for other in installed if other != new_rule and other.matches(record.key)}
                    want = (1, 0, flows.pop()) if flows else (0, 0, 0)
                bench.check(res.verdict() == want,
                            f"key tag {record.tag:#06x} in {'the new' if rule == new_rule else 'a moved'} rule "
                            f"at stamp {res.stamp} gave {verdict_name(res.verdict())}, expected {verdict_name(want)}")
                seen.add(res.stamp)
            board.kept = None
            unseen = sorted(set(range(start, end + 1)) - seen)
            if spread:
                bench.check(not unseen, f"no key answered at stamps {unseen} of the split")
            self.logger.info("split of %d tokens moving %d rules%s: %d keys in %d cycles, stamps unseen %s",
                             len(commands), len(moved), " token by token" if spread else "",
                             accepted, window, unseen)
            bench.check(accepted + 1 >= 7 * window / 8, f"{accepted} keys accepted in {window} cycles")
            keys.rules = installed

        await env.drain()
        await env.check_final_stamp()


@pyuvm.test()
class LeafDoubleErrorTest(EryTest):
    """Double-bit errors planted in a leaf row that keys reach, first in a rule's own slot and then in an
    empty slot of the row, each cleared by a clean rewrite."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        env.ring.inject_en = True
        env.host.set_inject(True)
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        rules = [entry[0] for entry in result.placed]
        rule = rules[0]
        tree, row, slot = builder.location[builder.rule_id[rule]]
        empty = builder.images[tree].leaves[row].index(None)
        on_row = {r for r in rules if builder.location[builder.rule_id[r]][:2] == (tree, row)}

        # a flow bit with a check bit, then data bit 0 with the overall parity bit
        steps = [
            ([slot_write(tree, row, slot, rule, inject=[384, 401])], True),
            ([slot_write(tree, row, slot, rule)], False),
            ([slot_write(tree, row, empty, inject=[0, 402])], True),
            ([slot_write(tree, row, empty)], False),
        ]
        start = env.host.tokens
        planted = answers_by_stamp(start, False, steps)
        board = env.scoreboards[0]
        board.kept = []
        source = env.sources[0]
        keys = InRuleKeys(rules + sorted(on_row, key=rules.index) * 3)
        source.make_key = keys
        source.saturate = True
        errors_before = await env.read_counter(0, "errors")
        results_before = board.answers.get(2, 0)
        await bench.wait(100)
        for commands, _ in steps:
            await env.load(commands)
            await bench.wait(250)
        await env.drain()

        tally = {"row error": 0, "row hit": 0, "other hit while planted": 0}
        for record, res in board.kept:
            rule_of_key = keys.rule_of[record.key]
            bad = planted[res.stamp] if res.stamp in planted else None
            bench.check(bad is not None, f"key tag {record.tag:#06x} at stamp {res.stamp} beyond the steps")
            if rule_of_key in on_row:
                want = (2, 1, 0) if bad else (1, 0, rule_of_key.flow)
                bench.check(res.verdict() == want,
                            f"key tag {record.tag:#06x} on the planted row at stamp {res.stamp} gave "
                            f"{verdict_name(res.verdict())}, expected {verdict_name(want)}")
                tally["row error" if bad else "row hit"] += 1
            elif bad and res.status == 1:
                tally["other hit while planted"] += 1
        board.kept = None
        bench.check(all(tally.values()), f"results {tally}")
        errors = await env.read_counter(0, "errors") - errors_before
        results = board.answers.get(2, 0) - results_before
        bench.check(errors == results, f"LANE_ERRORS rose by {errors}, {results} error results were returned")
        self.logger.info("results %s", tally)
        await env.check_final_stamp()


@pyuvm.test()
class FetchBusErrorTest(EryTest):
    """Command fetches answered with SLVERR on the first, the second or both beats of an entry."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        rules = [entry[0] for entry in result.placed]
        free = empty_live_tree(env, builder)
        wildcard = Rule(env.cfg.flows - 1, Key(), Lengths())

        # A wildcard slot write that lands would turn every key into a conflict through the root below. A
        # failed entry is taken as chained, so the command after it is aborted with its batch.
        bus_error, aborted = int(CmdStatus.BUS_ERROR), int(CmdStatus.BATCH_ABORTED)
        plan = [
            (slot_write(free, 5, 0, wildcard), (0,), bus_error),
            (nop(), (), aborted),
            (node_write(free, 0, 0, Node(NodeKind.LEAF, 0, 0, 5)), (), 0),
            (slot_write(free, 5, 1, wildcard), (1,), bus_error),
            (nop(), (0, 1), bus_error),
            (slot_write(free, 5, 2, wildcard), (), aborted),
            (nop(), (), 0),
            (slot_write(free, 5, 3, wildcard, chain=1), (), aborted),
            (slot_write(free, 5, 4, wildcard, chain=1), (0,), bus_error),
            (slot_write(free, 5, 5, wildcard), (), aborted),
            (nop(), (), 0),
        ]
        expected = [status for _, _, status in plan]
        failed = sum(1 for _, beats, _ in plan if beats)
        for source in env.sources:
            source.make_key = InRuleKeys(rules)
            source.saturate = True
        errors_before = await env.regs.read(regmap.CMD_ERRORS)
        tokens_before = env.host.tokens
        start = len(env.ring.history)
        for command, beats, _ in plan:
            env.ring.submit(command.to_bytes(), error_beats=beats)
        await env.wait_commands()
        done = env.ring.history[start:]
        bench.check([c.status for c in done] == expected,
                    f"model statuses {[c.status for c in done]}, the plan expects {expected}")
        for command, (_, beats, _) in zip(done, plan):
            if beats:
                bench.check(command.cmd_id == 0 and command.opcode == 0,
                            f"bus error completion with id {command.cmd_id} and opcode {command.opcode}")
        bench.check(env.mem.error_beats_sent >= failed + 1,
                    f"{env.mem.error_beats_sent} SLVERR beats were sent, {failed + 1} planned")

        await bench.wait(300)
        await env.drain()
        await env.check_final_stamp()
        tokens = env.host.tokens - tokens_before
        bench.check(tokens == 1, f"the model took {tokens} tokens, the plan has 1")
        errors = await env.regs.read(regmap.CMD_ERRORS) - errors_before
        lane_tokens = await env.read_counter(0, "tokens")
        rejected = sum(1 for status in expected if status)
        bench.check(errors == rejected, f"CMD_ERRORS rose by {errors}, {rejected} commands failed")
        bench.check(lane_tokens == env.host.tokens,
                    f"LANE_TOKENS reads {lane_tokens}, {env.host.tokens} tokens were accepted since reset")


@pyuvm.test()
class ResetHandshakeTest(EryTest):
    """Every ready and valid output of the top is low while rst_n is low, before the first clock edge of
    a reset and in every cycle of it, at start-up and in traffic."""

    budget = 20_000

    async def scenario(self, env):
        bench = env.bench
        monitor = env.reset_levels
        levels = bench.levels_before_edge
        bench.check(levels is not None, "no sample was taken before the first clock edge")
        high = {name: bits for name, bits in levels.items() if bits != "0"}
        bench.check(not high, f"handshake outputs before the first clock edge of reset: {high}")
        bench.check(monitor.samples >= 8, f"only {monitor.samples} cycles of the start-up reset were checked")

        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        rules = [entry[0] for entry in result.placed]
        for source in env.sources:
            source.make_key = InRuleKeys(rules)
            source.saturate = True
        for cycles in (1, 6):
            env.submit(result.commands)
            env.submit([slot_write(env.cfg.spare, row % env.cfg.leaf_rows, 0, Rule(row, Key(), Lengths()))
                        for row in range(60)])
            await bench.wait(150)
            bench.check(env.ring.outstanding > 0, "commands had all completed before the reset")
            env.regs.post(RegAccess(False, regmap.ID))
            first, samples = monitor.first_samples, monitor.samples
            env.analysis.write(("reset", "traffic"))
            await bench.reset(cycles)
            bench.check(monitor.first_samples == first + 1, "the cycle in which rst_n fell was not checked")
            bench.check(monitor.samples - samples >= cycles,
                        f"{monitor.samples - samples} cycles checked in a reset of {cycles}")
            await env.wait_init()
            await env.ring.configure()

        await env.load(result.commands)
        await bench.wait(200)
        await env.drain()
        await env.check_final_stamp()


@pyuvm.test()
class BackpressureTest(EryTest):
    """Output stalls of 1, 7 and 200 cycles under saturated keys in both lanes, those of lane 1 a few
    cycles after those of lane 0; tokens move during a stall."""

    budget = 60_000
    lane_offset = 3

    async def scenario(self, env):
        await env.ring.configure()
        builder, result, placed = build_mix(env, "acl", 3, 200)
        await env.load(result.commands)
        lat = env.latency

        patterns = []
        for source, monitor in zip(env.sources, env.monitors):
            source.make_key = RuleKeys(placed, hit_ratio=0.7)
            source.saturate = True
            patterns.append(ReadyPattern(env.seed))
            monitor.pattern = patterns[-1]
        await env.bench.wait(3 * lat)

        stalls = []
        for length in (1, 7, 200, 1, 7, 200, 7, 1):
            start = env.bench.cycle + 5
            for lane, pattern in enumerate(patterns):
                pattern.stall(start + lane * self.lane_offset, length)
            stalls.append((start, length))
            env.analysis.write(("stall", length))
            if length == 200:
                tokens_before = await lane_tokens(env)
                spare = env.cfg.spare
                env.submit([slot_write(spare, row, 0, Rule(row + 1, Key(), Lengths())) for row in range(12)])
                await env.bench.wait_until(lambda: env.bench.cycle >= start + length - 8, 400, "stall end")
                tokens_after = await lane_tokens(env)
                for lane, (before, after) in enumerate(zip(tokens_before, tokens_after)):
                    env.bench.check(after - before >= 12,
                                    f"lane {lane}: {after - before} tokens admitted during a 200-cycle output "
                                    f"stall, 12 were queued")
            await env.bench.wait(start + length + 4 * lat - env.bench.cycle)

        await env.drain()
        for source, board in zip(env.sources, env.scoreboards):
            for start, length in stalls:
                end = start + source.lane * self.lane_offset + length
                after = [c for c in source.accept_cycles if end <= c < end + lat]
                env.bench.check(len(after) > lat // 2,
                                f"lane {source.lane}: only {len(after)} keys admitted in the {lat} cycles after "
                                f"a {length}-cycle stall")
            self.logger.info("lane %d: latency checked on %d keys, %d keys saw a stall in flight", source.lane,
                             board.latencies.checked, board.latencies.stalled)
            env.bench.check(board.latencies.stalled > 0, f"no key of lane {source.lane} saw a stall in flight")
        await env.check_final_stamp()


@pyuvm.test()
class MidTrafficResetTest(EryTest):
    """Reset in mid-traffic, then a key, a command and a register access in the first cycle after it
    and in the first cycle after initialization."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        rules = [entry[0] for entry in result.placed]
        await env.regs.write(regmap.TOKEN_SHARE, 5)

        for source in env.sources:
            source.make_key = RuleKeys(rules, hit_ratio=0.8)
            source.saturate = True
        # a fence behind the first writes waits on lane 1's stalled output when the reset comes
        spare = env.cfg.spare
        writes = [slot_write(spare, row % env.cfg.leaf_rows, row % 8, Rule(row, Key(), Lengths()))
                  for row in range(400)]
        env.submit(writes[:40] + [fence()] + writes[40:])
        stall = ReadyPattern(env.seed)
        stall.stall(bench.cycle + 50, 500)
        env.monitors[1].pattern = stall
        await bench.wait(300)
        env.bench.check(env.ring.outstanding > 0, "commands had all completed before the reset")
        env.bench.check(not env.fences.positions, "the fence completed before the reset")
        for board in env.scoreboards:
            env.bench.check(board.outstanding > 0, f"lane {board.lane} had no key in flight at the reset")
        env.analysis.write(("reset", "traffic"))

        # reset in mid-traffic; the first register access, doorbell and key wait at the release
        reset_started, release, released = bench.schedule_reset(12)
        await bench.wait_until(lambda: bench.in_reset, 4, "reset assertion")
        env.ring.prepare()
        ring_writes = [env.regs.post(access) for access in env.ring.configure_accesses(start=release)]
        await released.wait()
        env.bench.check(bench.cycle == release, f"reset released in cycle {bench.cycle}, planned {release}")
        for source in env.sources:
            env.bench.check(source.offered, f"no key offered on lane {source.lane} in the first cycle after reset")
        first = ring_writes[0]
        env.ring.enabled = True
        env.submit(result.commands)
        for phase in ("first_cycle_reg", "first_cycle_cmd", "first_cycle_key"):
            env.analysis.write(("reset", phase))

        # STATUS is polled from the release until init_done
        polls = []
        while True:
            access = env.regs.post(RegAccess(False, regmap.STATUS))
            await access.done.wait()
            polls.append(access)
            if access.data & regmap.STATUS_INIT_DONE:
                break
            env.bench.check(bench.cycle - release < env.cfg.init_rows + 256, "init_done never set")
        init_seen = bench.cycle
        after_init = env.regs.post(RegAccess(False, regmap.ID))
        env.submit([nop(), fence()])
        await after_init.done.wait()
        identity = regmap.reset_values(env.cfg)[regmap.ID]
        env.bench.check(after_init.data == identity, f"ID read {after_init.data:#x} after init")

        env.bench.check(first.issued == release, f"first register access issued in cycle {first.issued}")
        env.bench.check(first.done_cycle >= 0 and first.done_cycle - release < 32,
                        f"first register access after reset took until cycle {first.done_cycle}")
        last_busy = max(p.addr_done for p in polls if not p.data & regmap.STATUS_INIT_DONE)
        await bench.wait(8)
        for source in env.sources:
            first_key = next((c for c in source.accept_cycles if c >= reset_started), None)
            env.bench.check(first_key is not None and first_key > last_busy,
                            f"lane {source.lane} key accepted in cycle {first_key}, "
                            f"STATUS read init_done 0 in cycle {last_busy}")
        first_fetch = next((c for c in env.mem.ar_cycles if c >= reset_started), None)
        env.bench.check(first_fetch is not None and first_fetch > last_busy,
                        f"command fetch in cycle {first_fetch}, STATUS read init_done 0 in cycle {last_busy}")
        env.bench.check(init_seen - release >= env.cfg.init_rows // 2,
                        f"initialization took only {init_seen - release} cycles")

        await env.wait_commands()
        await bench.wait(500)
        await env.drain()
        got = await env.regs.read(regmap.TOKEN_SHARE)
        env.bench.check(got == 8, f"TOKEN_SHARE {got} after reset")
        env.bench.check(env.fences.positions == [len(result.commands)],
                        f"fences completed since the reset at tokens {env.fences.positions}, "
                        f"expected one at token {len(result.commands)}")
        await env.check_final_stamp()


# One rule-slot write per step, each giving an installed rule a new flow index in its own slot, so that
# every write changes the answer of the keys inside that rule.
class FlowRewrites:
    def __init__(self, builder, rules, flows, rng):
        self.builder = builder
        self.rules = list(rules)
        self.flows = flows
        self.rng = rng
        self.count = 0

    def next(self):
        index = self.rng.randrange(len(self.rules))
        rule = self.rules[index]
        moved = Rule(self.rng.randrange(1, self.flows), rule.value, rule.lengths)
        while moved in self.builder.rule_id:
            moved = Rule(self.rng.randrange(1, self.flows), rule.value, rule.lengths)
        self.rules[index] = moved
        self.count += 1
        return self.builder.rewrite(rule, moved).commands


async def keep_ring_full(env, writes, outstanding, cycles):
    end = env.bench.cycle + cycles
    while env.bench.cycle < end:
        commands = []
        while env.ring.outstanding + len(commands) < outstanding:
            commands += writes.next()
        env.submit(commands)
        await env.bench.wait(4)


async def lane_tokens(env):
    return [await env.read_counter(lane, "tokens") for lane in range(2)]


@pyuvm.test()
class SaturatedUpdatesTest(EryTest):
    """Keys in every cycle of both lanes and a full command ring: each lane keeps at least seven slots in
    eight."""

    budget = 40_000

    async def scenario(self, env):
        rng = random.Random(env.seed)
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        writes = FlowRewrites(builder, [entry[0] for entry in result.placed], env.cfg.flows, rng)

        for source in env.sources:
            source.make_key = RuleKeys(writes.rules, hit_ratio=0.8)
            source.saturate = True
        await keep_ring_full(env, writes, 60, 1000)
        start = env.bench.cycle
        tokens_start = await lane_tokens(env)
        await keep_ring_full(env, writes, 60, 8000)
        tokens_end = await lane_tokens(env)
        end = env.bench.cycle

        for source, before, after in zip(env.sources, tokens_start, tokens_end):
            keys = source.accepted_between(start, end)
            tokens = after - before
            self.logger.info("measured: lane %d %.4f keys per cycle with updates saturated "
                             "(%d keys, %d tokens in %d cycles)", source.lane, keys / (end - start), keys,
                             tokens, end - start)
            env.bench.check(tokens > 0, f"lane {source.lane} admitted no token while the ring was full")
            # one slot of slack for the token tick that the window edges can split
            env.bench.check(keys + 1 >= 7 * (end - start) / 8,
                            f"lane {source.lane}: {keys} keys in {end - start} cycles with updates saturated, "
                            f"target 7 in 8")
        await env.wait_commands()
        await env.drain()
        await env.check_final_stamp()


@pyuvm.test()
class WriteRateTest(EryTest):
    """Keys at 297.6 Mpps on both lanes and a full command ring behind 256 cycles of host latency."""

    budget = 50_000
    window = 10_000

    def offer(self, source):
        source.rate = KEY_RATE

    async def scenario(self, env):
        rng = random.Random(env.seed)
        env.ring.cmd_log2 = 8
        env.mem.read_latency = 256
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        writes = FlowRewrites(builder, [entry[0] for entry in result.placed], env.cfg.flows, rng)

        for source in env.sources:
            source.make_key = RuleKeys(writes.rules, hit_ratio=0.8)
            self.offer(source)
        await keep_ring_full(env, writes, 250, 1500)
        start = env.bench.cycle
        tokens_start = await lane_tokens(env)
        await keep_ring_full(env, writes, 250, self.window)
        tokens_end = await lane_tokens(env)
        end = env.bench.cycle

        for source, before, after in zip(env.sources, tokens_start, tokens_end):
            rate = (after - before) / (end - start)
            self.logger.info("measured: lane %d %.4f table writes per cycle, %.1f M writes/s at 575 MHz, "
                             "%d keys accepted, %d dropped, source queue peak %d", source.lane, rate,
                             rate * CLOCK_HZ / 1e6, source.accepted_between(start, end), source.stats.drop_count,
                             source.stats.peak)
            env.bench.check(source.stats.drop_count == 0,
                            f"lane {source.lane}: {source.stats.drop_count} keys dropped by a full source queue "
                            f"of {source.depth}, the first in cycles "
                            f"{[cycle for cycle, _ in source.stats.dropped[:6]]}")
            env.bench.check(rate >= WRITE_TARGET,
                            f"lane {source.lane}: {rate * CLOCK_HZ / 1e6:.1f} M writes/s, "
                            f"target 100 M/s (one every 5.75 cycles)")
        await env.wait_commands(limit=20_000)
        await env.drain()
        await env.check_final_stamp()


@pyuvm.test()
class BurstyWriteRateTest(WriteRateTest):
    """The same with keys in bursts of exactly 100 cycles at the full rate and gaps of 93 cycles, which
    offer 297.6 Mpps, from a source that holds the ⌈L/N⌉ + B + 1 keys that the specification gives for
    such bursts."""

    window = 8_000
    burst_on = 100
    burst_off = 93

    def offer(self, source):
        cfg = self.env.cfg
        share = regmap.BY_NAME["TOKEN_SHARE"].reset_value(cfg)
        source.rate = 1.0
        source.burst_on, source.burst_off = self.burst_on, self.burst_off
        source.burst_fixed = True
        source.depth = -(-self.burst_on // share) + cfg.max_batch + 1
        self.env.bench.check(self.burst_off * (share - 1) >= self.burst_on,
                             f"gaps of {self.burst_off} cycles are shorter than L/(N - 1)")
        self.logger.info("lane %d: bursts of %d cycles, gaps of %d, source holds %d keys", source.lane,
                         self.burst_on, self.burst_off, source.depth)


# Rule-slot writes on the root leaf row of each live tree. Every write carries a flow index not used
# before, so that a lost, repeated or reordered token changes the answer of some probe key.
class SlotWrites:
    def __init__(self, trees, flows, rng):
        self.slots = {(tree, slot): None for tree in trees for slot in range(8)}
        self.flows = flows
        self.rng = rng
        self.flow = 0
        self.ports = []

    def fresh_flow(self):
        self.flow = self.flow % (self.flows - 1) + 1
        return self.flow

    def put(self, where, port, flow):
        self.slots[where] = (port, flow)
        rule = Rule(flow, Key(src_port=port), Lengths(src_port=16))
        return slot_write(where[0], 0, where[1], rule)

    def clear(self, where):
        self.slots[where] = None
        return slot_write(where[0], 0, where[1])

    def next(self):
        free = [where for where, held in self.slots.items() if held is None]
        used = [where for where, held in self.slots.items() if held is not None]
        choice = self.rng.random()
        if not used or (free and choice < 0.3):
            self.ports.append(len(self.ports) + 1)
            return [self.put(self.rng.choice(free), self.ports[-1], self.fresh_flow())]
        where = self.rng.choice(used)
        port, flow = self.slots[where]
        if choice < 0.6:
            return [self.put(where, port, self.fresh_flow())]
        if choice < 0.8 and free:
            return [self.put(self.rng.choice(free), port, flow), self.clear(where)]
        return [self.clear(where)]


# Keys on every port written so far, in turn, from the first port again after each restart.
class PortProbes:
    def __init__(self, writes):
        self.writes = writes
        self.index = 0

    def restart(self):
        self.index = 0

    def __call__(self, rng):
        ports = self.writes.ports or [0]
        port = ports[self.index % len(ports)]
        self.index += 1
        key = Key(rng.getrandbits(32), rng.getrandbits(128), rng.getrandbits(128), port,
                  rng.getrandbits(16), rng.getrandbits(8), rng.getrandbits(8))
        return key, 64


@pyuvm.test()
class TokenBurstTest(EryTest):
    """Tokens queued behind saturating keys enter back to back through idle slots when the keys stop."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        depth = env.cfg.token_fifo_depth
        share = regmap.reset_values(env.cfg)[regmap.TOKEN_SHARE]
        plan = [(1, 40), (1, 1), (2, 2), (2, 100), (3, 3), (3, 1), (5, 2), (5, 40), (8, 3), (8, 1),
                (13, 100), (13, 2), (21, 3), (21, 40), (depth, 1), (depth, 100), (depth, 2), (depth, 3)]
        await env.ring.configure()
        trees = [tree for tree in range(env.cfg.trees) if env.cfg.reset_live_mask >> tree & 1]
        await env.load([node_write(tree, 0, 0, Node(NodeKind.LEAF, 0, 0, 0)) for tree in trees])
        await env.probe(Key())

        writes = SlotWrites(trees, env.cfg.flows, rng)
        probes = PortProbes(writes)
        source = env.sources[0]
        source.make_key = probes
        source.saturate = True
        board = env.scoreboards[0]
        board.kept = []

        # queue estimate from the newest result, counting one token per reserved slot since its key
        async def fill(target):
            while True:
                await env.wait_commands()
                mark = bench.cycle
                await bench.wait_until(lambda: board.last_result[0].accepted >= mark, 200,
                                       "a result for a key behind the commands")
                record, res, _ = board.last_result
                queued = env.ring.expected_tokens() - res.stamp - (bench.cycle - record.accepted) // share
                if queued >= target:
                    await bench.wait((queued - target) * share)
                    return
                # overshoot by the reserved slots that pass while the commands are fetched, and by the
                # credits that idle slots may have banked, which let tokens pass keys at once
                tokens = 0
                while tokens < target - max(queued, 0) + share + env.cfg.max_batch:
                    commands = writes.next()
                    env.submit(commands)
                    tokens += len(commands)

        bursts = []
        for target, gap in plan:
            # the estimate lags by the latency, so a full FIFO reads a few short and is aimed below
            target = min(target, depth - env.latency // share - 2)
            await fill(target)
            source.saturate = False
            await bench.wait_until(lambda: source.idle, 100, "the last key before the gap")
            before = board.expected[-1]
            committed = env.ring.expected_tokens()
            await bench.wait(gap)
            probes.restart()
            source.saturate = True
            accepted = source.stats.accepted
            await bench.wait_until(lambda: source.stats.accepted > accepted, 100, "the first key after the gap")
            after = board.expected[-1]
            bursts.append((target, gap, before, after, committed))

        await env.wait_commands()
        await bench.wait(200)
        await env.drain()

        # every slot between the two keys holds a token while any is queued
        stamps = {id(record): res.stamp for record, res in board.kept}
        board.kept = None
        seen = []
        for target, gap, before, after, committed in bursts:
            slots = after.accepted - before.accepted - 1
            queued = committed - stamps[id(before)]
            entered = stamps[id(after)] - stamps[id(before)]
            seen.append(queued)
            self.logger.info("burst: aimed at %d queued, %d queued, gap of %d cycles, %d slots, %d tokens entered",
                             target, queued, gap, slots, entered)
            bench.check(entered == min(slots, queued),
                        f"keys accepted in cycles {before.accepted} and {after.accepted} around a gap of "
                        f"{gap} cycles with {queued} tokens queued: stamps {stamps[id(before)]} and "
                        f"{stamps[id(after)]}, expected {min(slots, queued)} tokens between them")
        self.logger.info("measured: queued tokens at the stops %s", sorted(seen))
        bench.check(max(seen) >= depth * 3 // 4 and min(seen) <= 1,
                    f"queued tokens at the stops {sorted(seen)} miss the ends of the token FIFO depth {depth}")

        await env.check_final_stamp()
        tokens = await env.read_counter(0, "tokens")
        bench.check(tokens == env.ring.expected_tokens(),
                    f"LANE_TOKENS reads {tokens}, {env.ring.expected_tokens()} tokens were committed")


class FencedWrites:
    def __init__(self, writes, every):
        self.writes = writes
        self.every = every
        self.fences = 0

    @property
    def rules(self):
        return self.writes.rules

    def next(self):
        commands = self.writes.next()
        if self.writes.count % self.every == 0:
            self.fences += 1
            commands.append(fence())
        return commands


# Output ready for a lane, held low for as long as the test keeps it closed.
class OutputGate:
    def __init__(self):
        self.closed = False

    def __call__(self, cycle):
        return 0 if self.closed else 1


# Stamps of keys accepted in the same cycle in both lanes differ by the tokens one lane admitted ahead of
# the other. Returns the largest such difference of each sign as (lane 0 ahead, lane 1 ahead).
def stamp_drift(boards):
    first, second = boards
    by_cycle = dict(zip(second.accepted_log, second.stamp_log))
    ahead = [0, 0]
    for cycle, stamp in zip(first.accepted_log, first.stamp_log):
        other = by_cycle.get(cycle)
        if other is not None:
            ahead[0] = max(ahead[0], stamp - other)
            ahead[1] = max(ahead[1], other - stamp)
    return tuple(ahead)


@pyuvm.test()
class LaneDriftTest(EryTest):
    """One lane stalled at its output for long stretches while the other takes a key in every cycle and
    the command ring is kept full, then the other way round, with a fence now and then."""

    budget = 30_000

    async def scenario(self, env):
        bench = env.bench
        rng = random.Random(env.seed)
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        writes = FencedWrites(FlowRewrites(builder, [entry[0] for entry in result.placed], env.cfg.flows, rng),
                              120)
        gates = [OutputGate(), OutputGate()]
        for source, monitor, gate in zip(env.sources, env.monitors, gates):
            source.make_key = InRuleKeys(writes.rules)
            source.saturate = True
            monitor.pattern = gate
        await keep_ring_full(env, writes, 60, 300)

        largest = [0, 0]
        for stalled in (1, 0, 1):
            for _ in range(3):
                gates[stalled].closed = True
                env.analysis.write(("stall", 600))
                for _ in range(6):
                    await keep_ring_full(env, writes, 60, 100)
                    tokens = await lane_tokens(env)
                    lead = tokens[stalled] - tokens[1 - stalled]
                    largest[stalled] = max(largest[stalled], lead)
                gates[stalled].closed = False
                await keep_ring_full(env, writes, 60, 200)

        await env.wait_commands()
        await env.drain()
        drift = stamp_drift(env.scoreboards)
        fences = writes.fences
        self.logger.info("measured: LANE_TOKENS lead of the stalled lane up to %s (lane 0, lane 1), stamp "
                         "difference of keys accepted in one cycle up to %s, %d writes, %d fences", largest,
                         drift, writes.writes.count, fences)
        depth = env.cfg.token_fifo_depth
        bench.check(min(largest) >= depth // 2,
                    f"the stalled lane led by at most {largest} tokens, token FIFO depth {depth}")
        bench.check(min(drift) >= depth // 4, f"keys of one cycle differ by at most {drift} in stamp")
        bench.check(fences >= 4 and len(env.fences.positions) == fences,
                    f"{fences} fences submitted, {len(env.fences.positions)} completed")
        await env.check_final_stamp()


@pyuvm.test()
class StampWrapTest(EryTest):
    """Tree-map writes admitted in both lanes during one output stall carry the token stamps past 65,536,
    the last of them a swap that changes answers, then keys checked at their 32-bit stamps."""

    tokens = 2_048
    wrap = 1 << 16

    async def scenario(self, env):
        bench = env.bench
        env.ring.cmd_log2 = 12
        env.ring.cpl_base = 0x100000
        env.ring.head_batch = 32
        await env.ring.configure()
        builder, result = table1_build(env.cfg)
        await env.load(result.commands)
        rules = [entry[0] for entry in result.placed]

        # a copy of one rule under another flow index in the spare, which conflicts once the spare is live
        rule = rules[0]
        spare = env.cfg.spare
        other = Rule(env.cfg.flows - 1, rule.value, rule.lengths)
        await env.load([slot_write(spare, 0, 0, other), node_write(spare, 0, 0, Node(NodeKind.LEAF, 0, 0, 0))])

        # Both lanes' token stamps are planted so that the stall's writes cross 65,536 halfway, and the model
        # takes as many tree-map writes that leave the live mask as it is. Issuing them all would take
        # 65,536 tokens of simulation.
        await env.bench.wait(2 * env.cfg.token_fifo_depth + 64)
        skipped = self.wrap - self.tokens // 2 - env.host.tokens
        admits = find_units(env.dut)["admit"]
        bench.check(len(admits) == 2, "the admission units of both lanes were not found below the top")
        await FallingEdge(env.dut.clk)
        for lane in range(2):
            admits[lane].stamp_q.value = env.host.tokens + skipped
        env.host.model.tokens.extend([token_of(map_write(env.cfg.reset_live_mask))] * skipped)
        env.ledger.doorbell(bench.cycle, skipped)
        await bench.wait(2)

        keys = InRuleKeys([rule])
        gates = [OutputGate(), OutputGate()]
        for source, monitor, gate in zip(env.sources, env.monitors, gates):
            source.make_key = keys
            source.saturate = True
            monitor.pattern = gate
        await bench.wait(100)

        for gate in gates:
            gate.closed = True
        await bench.wait(env.latency + 8)
        before = await lane_tokens(env)
        swapped = env.cfg.reset_live_mask | 1 << spare
        start = env.host.tokens
        env.submit([map_write(env.cfg.reset_live_mask) for _ in range(self.tokens - 1)] + [map_write(swapped)])
        total = env.host.tokens
        tokens = before
        while True:
            await bench.wait(2000)
            previous, tokens = tokens, await lane_tokens(env)
            if all(count == total - skipped for count in tokens):
                break
            bench.check(min(tokens) > min(previous),
                        f"LANE_TOKENS stuck at {tokens}, {total - skipped} tokens issued")
        during = [after - earlier for after, earlier in zip(tokens, before)]
        stuck = [board.outstanding for board in env.scoreboards]
        self.logger.info("measured: %s tokens admitted during the stall, %d cycles, keys held %s", during,
                         bench.cycle, stuck)
        bench.check(all(count == self.tokens for count in during) and total - start == self.tokens,
                    f"LANE_TOKENS rose by {during} during the stall, {self.tokens} tree-map writes were issued")
        bench.check(all(stuck), f"keys held in the lanes during the stall {stuck}")
        bench.check(start < self.wrap < total, f"the stall's writes took the stamp from {start} to {total}")
        masks = [await env.regs.read(regmap.LIVE_MASK0), await env.regs.read(regmap.LIVE_MASK1)]
        bench.check(masks == [swapped, swapped], f"LIVE_MASK0 and LIVE_MASK1 read {masks}, expected {swapped:#x}")

        for gate in gates:
            gate.closed = False
        await bench.wait(4 * env.latency)
        await env.drain()
        swap_hits = [0, 0]
        for board in env.scoreboards:
            _, res, _ = board.last_result
            bench.check(res.stamp == total and res.verdict() == (2, 2, 0),
                        f"lane {board.lane} last key at stamp {res.stamp} gave {verdict_name(res.verdict())}, "
                        f"expected a conflict at stamp {total}")
            swap_hits[board.lane] = sum(1 for stamp in board.stamp_log if stamp == total)
        bench.check(min(swap_hits) > env.latency, f"keys answered after the swap {swap_hits}")
        await env.check_final_stamp()
