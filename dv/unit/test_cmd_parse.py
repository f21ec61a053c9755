import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.builder import Builder
from dv.gen import generate, random_key, table1_build
from dv.model import Model
from dv.model.cases import sequence_cases, validator_cases
from dv.model.validate import BUILD_COMPLETE
from dv.model.commands import (CmdStatus, Command, Opcode, fence, flush, map_write, node_write, nop, ovf_write,
                               slot_write)
from dv.model.commands import read as read_command
from dv.model.formats import Key, Lengths, Node, NodeKind, OverflowEntry, SlotData, pack_key, pack_lengths
from dv.model.secded import NODE_CODE, OVF_CODE, RULE_CODE, Secded
from dv.unit import layouts
from dv.unit.common import CheckError, configuration, read, reset, start_clock

WATCHDOG_CYCLES = 2000
TRACE = bool(os.environ.get("ERY_TRACE"))
ISSUING = {Opcode.NODE_WR, Opcode.SLOT_WR, Opcode.OVF_WR, Opcode.MAP_WR, Opcode.FENCE, Opcode.READ, Opcode.FLUSH}
BARRIER_OPS = {layouts.TOKEN_OPS[Opcode.FENCE], layouts.TOKEN_OPS[Opcode.FLUSH]}
OVF_OP = layouts.TOKEN_OPS[Opcode.OVF_WR]
READ_OP = layouts.TOKEN_OPS[Opcode.READ]
MASK_BITS = 336
READ_LEVEL_LEAF, READ_LEVEL_COUNTER = 12, 13
READ_REQ = (("cpl_tag", 7), ("lane", 1), ("tree", 4), ("level", 4), ("row", 16), ("slot", 3), ("addr", 64))


class ParseBench:
    """Feeds ring entries, plays the token FIFO and the completion writer, and checks both against the model.

    As the completion writer it keeps held records until the record that ends their batch, and it
    answers the open fence or flush with barrier_done `barrier_delay` cycles after taking its completion.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cfg = configuration(dut)
        self.model = Model(self.cfg, build=BUILD_COMPLETE)
        self.entries = deque()
        self.index = 0
        self.expected_completions = deque()
        self.expected_tokens = deque()
        self.pending = []
        self.committed = 0
        self.completed = 0
        self.edge = 0
        self.quiet = 0
        self.space_rate = 1.0
        self.ready_rate = 1.0
        self.mask_rate = 1.0
        self.read_rate = 1.0
        self.fed = 0
        self.records = 0
        self.record_entries = 0
        self.overflow_tokens = 0
        self.read_tokens = 0
        self.push_edges = []
        self.rng = random.Random(5)
        self.held = []
        self.pushes = 0
        self.rollbacks = 0
        self.barrier_open = False
        self.barrier_delay = (0, 0)
        self.release_edge = None
        self.pushes_while_open = 0
        self.barriers = 0
        self.barrier_edges = []
        self.release_edges = []
        self.pushes_at_release = []
        self.completions_at_release = []
        self.checked_tokens = []
        self.checked_completions = []

    async def start(self):
        dut = self.dut
        layouts.fit_token_width(len(dut.tok_token))
        dut.cmd_valid.value = 0
        dut.cmd_data.value = 0
        dut.cmd_index.value = 0
        dut.cmd_bus_error.value = 0
        dut.inject_en.value = 0
        dut.barrier_done.value = 0
        dut.tok_space.value = 1
        dut.cpl_ready.value = 1
        dut.mask_space.value = 1
        dut.read_req_ready.value = 1
        await start_clock(dut)
        await reset(dut)

    def queue(self, commands, bus_errors=None):
        errors = bus_errors or [False] * len(commands)
        for command, error in zip(commands, errors, strict=True):
            raw = command.to_bytes() if isinstance(command, Command) else bytes(command)
            self.entries.append((raw, bool(error)))

    def accept(self, entry, bus_error):
        tokens_before = len(self.model.tokens)
        for completion in self.model.submit(entry, bus_error=bus_error):
            self.expected_completions.append(completion)
        for token in self.model.tokens[tokens_before:]:
            self.expected_tokens.append(token)

    def check_token(self, word, mask=None, request=None):
        if not self.expected_tokens:
            raise CheckError(f"edge {self.edge}: token committed that no accepted command issues: "
                             f"{layouts.token_fields(word)}")
        want = self.expected_tokens.popleft()
        got = layouts.token_fields(word)
        fields = {"op": layouts.TOKEN_OPS[want.op], "tree": want.tree, "row": want.row, "data": want.codeword}
        if want.op == Opcode.NODE_WR:
            fields["level"] = want.level
        if want.op == Opcode.SLOT_WR:
            fields["slot"] = want.slot
        if want.op == Opcode.MAP_WR:
            fields["data"] = want.live_mask
        if want.op == Opcode.FLUSH:
            fields["data"] = want.flow
        if want.op == Opcode.OVF_WR:
            fields["data"] = want.codeword >> MASK_BITS
            if mask is None or mask != want.codeword & ((1 << MASK_BITS) - 1):
                raise CheckError(f"edge {self.edge}: overflow write {want.cmd_id}: mask part "
                                 f"{'missing' if mask is None else hex(mask)}, expected "
                                 f"{want.codeword & ((1 << MASK_BITS) - 1):#x}")
            self.overflow_tokens += 1
        elif mask is not None:
            raise CheckError(f"edge {self.edge}: mask pushed with the token of command {want.cmd_id}")
        if want.op == Opcode.READ:
            self.check_read(want, got, request)
            fields = {"op": READ_OP, "level": want.level,
                      "data": want.lane << 16 | (want.row if want.level == READ_LEVEL_COUNTER else 0)}
            if want.level != READ_LEVEL_COUNTER:
                fields["row"] = want.row
        elif request is not None:
            raise CheckError(f"edge {self.edge}: read request with the token of command {want.cmd_id}")
        self.checked_tokens.append((want.cmd_id, got, mask))
        wrong = {name: (got[name], value) for name, value in fields.items() if got[name] != value}
        if wrong:
            detail = ", ".join(f"{name} {g:#x} (expected {w:#x})" for name, (g, w) in wrong.items())
            history = "; ".join(f"{c.cmd_id}:{c.status:#x}" for c in self.model.completions[-6:])
            raise CheckError(f"edge {self.edge}: token of command {want.cmd_id}: {detail} "
                             f"(got {dict((k, hex(v)) for k, v in got.items() if k != 'data')}; "
                             f"last statuses {history})")

    def check_read(self, want, got, request):
        """A read goes out with its request; tree and slot count only where the level uses them."""
        if request is None:
            raise CheckError(f"edge {self.edge}: read {want.cmd_id} pushed without a read request")
        pairs = {"lane": want.lane, "level": want.level, "row": want.row, "addr": want.address,
                 "cpl_tag": got["cpl_tag"]}
        if want.level <= self.cfg.levels or want.level == READ_LEVEL_LEAF:
            pairs["tree"] = want.tree
            if got["tree"] != want.tree:
                raise CheckError(f"edge {self.edge}: read {want.cmd_id} token tree {got['tree']}")
        if want.level == READ_LEVEL_LEAF:
            pairs["slot"] = want.slot
            if got["slot"] != want.slot:
                raise CheckError(f"edge {self.edge}: read {want.cmd_id} token slot {got['slot']}")
        wrong = {name: (request[name], value) for name, value in pairs.items() if request[name] != value}
        if wrong:
            detail = ", ".join(f"{name} {g:#x} (expected {w:#x})" for name, (g, w) in wrong.items())
            raise CheckError(f"edge {self.edge}: read request of command {want.cmd_id}: {detail}")
        self.read_tokens += 1

    def take_completion(self, word, pair=0):
        """Play the completion writer: a held record waits for the record that ends its batch."""
        got = layouts.cpl_fields(word)
        got["pair"] = pair
        self.records += 1
        self.record_entries += 1 + pair
        if got["batch_held"]:
            if got["status"] != CmdStatus.OK or got["batch_abort"]:
                raise CheckError(f"edge {self.edge}: held record of command {got['cmd_id']} with status "
                                 f"{got['status']:#x} and abort {got['batch_abort']}")
            self.held.append(got)
            if len(self.held) > self.cfg.max_batch:
                raise CheckError(f"edge {self.edge}: {len(self.held)} held records, more than the largest batch")
            return
        if got["batch_abort"] and not self.held:
            raise CheckError(f"edge {self.edge}: command {got['cmd_id']} aborts a batch that holds nothing")
        for held in self.held:
            if got["batch_abort"]:
                held = dict(held, status=int(CmdStatus.BATCH_ABORTED))
            self.check_completion(held)
        self.held = []
        self.check_completion(got)

    def check_completion(self, got):
        if not self.expected_completions:
            raise CheckError(f"edge {self.edge}: completion that no command asked for: {got}")
        want = self.expected_completions.popleft()
        pairs = {"cmd_id": want.cmd_id, "status": want.status, "opcode": want.opcode, "packets": 0, "bytes": 0}
        # only a pair whose OVF_MASK fetch failed completes without its opcode
        if want.status != CmdStatus.BUS_ERROR:
            pairs["pair"] = int(want.opcode == Opcode.OVF_WR)
        if want.status == CmdStatus.OK and want.opcode in (Opcode.FENCE, Opcode.FLUSH):
            low, high = self.barrier_delay
            self.release_edge = self.edge + self.rng.randint(low, high)
        wrong = {name: (got[name], value) for name, value in pairs.items() if got[name] != value}
        if wrong:
            detail = ", ".join(f"{name} {g:#x} (expected {w:#x})" for name, (g, w) in wrong.items())
            raise CheckError(f"edge {self.edge}: completion of command {want.cmd_id} (opcode {want.opcode:#x}): {detail}")
        self.checked_completions.append((want.cmd_id, got["status"]))
        issued = sum(1 for c in self.model.completions[: self.completed + 1] if c.status == 0 and c.opcode in ISSUING)
        if self.committed < issued:
            raise CheckError(f"edge {self.edge}: command {want.cmd_id} completed before its token was committed")
        self.completed += 1

    def busy(self):
        return bool(self.entries or self.expected_completions or self.expected_tokens or self.pending
                    or self.barrier_open)

    async def cycle(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        if self.entries:
            raw, error = self.entries[0]
            dut.cmd_valid.value = 1
            dut.cmd_data.value = int.from_bytes(raw, "little")
            dut.cmd_index.value = self.index & 0xFFFF
            dut.cmd_bus_error.value = int(error)
        else:
            dut.cmd_valid.value = 0
            dut.cmd_bus_error.value = 0
        space = int(self.rng.random() < self.space_rate)
        ready = int(self.rng.random() < self.ready_rate)
        mask_space = int(self.rng.random() < self.mask_rate)
        read_ready = int(self.rng.random() < self.read_rate)
        dut.tok_space.value = space
        dut.cpl_ready.value = ready
        dut.mask_space.value = mask_space
        dut.read_req_ready.value = read_ready
        release = self.barrier_open and self.release_edge is not None and self.edge + 1 >= self.release_edge
        dut.barrier_done.value = int(release)

        # sample the handshakes before the edge that takes them
        await ReadOnly()
        self.edge += 1
        progress = False
        if self.entries and read(dut.cmd_ready):
            if TRACE:
                command = Command.from_bytes(self.entries[0][0])
                dut._log.info("edge %d accept id %d op %d tree %d level %d row %d slot %d", self.edge,
                              command.cmd_id, command.opcode, command.tree, command.level, command.row, command.slot)
            self.accept(*self.entries.popleft())
            self.index += 1
            self.fed += 1
            progress = True
        if TRACE and (read(dut.tok_push) or read(dut.tok_commit) or read(dut.tok_rollback)):
            fields = layouts.token_fields(read(dut.tok_token))
            dut._log.info("edge %d push %d commit %d rollback %d space %d: tree %d level %d row %d slot %d tag %d",
                          self.edge, read(dut.tok_push), read(dut.tok_commit), read(dut.tok_rollback), space,
                          fields["tree"], fields["level"], fields["row"], fields["slot"], fields["cpl_tag"])
        push, commit, rollback = read(dut.tok_push), read(dut.tok_commit), read(dut.tok_rollback)
        mask_push, read_valid = read(dut.mask_push), read(dut.read_req_valid)
        if (mask_push or read_valid) and not push:
            raise CheckError(f"edge {self.edge}: mask push {mask_push} or read request {read_valid} without a token")
        if commit and rollback:
            raise CheckError(f"edge {self.edge}: commit and rollback together")
        if rollback and (push or not self.pending):
            raise CheckError(f"edge {self.edge}: rollback with a push or with no uncommitted token")
        if commit and not (push or self.pending):
            raise CheckError(f"edge {self.edge}: commit with no uncommitted token")
        if push:
            if not space:
                raise CheckError(f"edge {self.edge}: token pushed while tok_space was low")
            word = read(dut.tok_token)
            fields = layouts.token_fields(word)
            if (fields["op"] == OVF_OP) != bool(mask_push) or (mask_push and not mask_space):
                raise CheckError(f"edge {self.edge}: token op {fields['op']} with mask push {mask_push} "
                                 f"and mask space {mask_space}")
            request = None
            if read_valid:
                if fields["op"] != READ_OP or not read_ready or not commit or self.pending:
                    raise CheckError(f"edge {self.edge}: read request with token op {fields['op']}, "
                                     f"ready {read_ready}, commit {commit}, {len(self.pending)} uncommitted")
                request = layouts.unpack_fields(read(dut.read_req), READ_REQ)
                if request["cpl_tag"] != fields["cpl_tag"]:
                    raise CheckError(f"edge {self.edge}: read request tag {request['cpl_tag']}, token tag "
                                     f"{fields['cpl_tag']}")
            elif fields["op"] == READ_OP:
                raise CheckError(f"edge {self.edge}: read token without a read request")
            tag = (self.records + read(dut.cpl_valid)) % self.cfg.cpl_entries
            if fields["cpl_tag"] != tag:
                raise CheckError(f"edge {self.edge}: token tag {fields['cpl_tag']}, its record is number {tag} "
                                 f"of the completion buffer")
            self.pending.append((word, read(dut.mask_data) if mask_push else None, request))
            self.push_edges.append(self.edge)
            self.pushes += 1
            if len(self.pending) > self.cfg.max_batch:
                raise CheckError(f"edge {self.edge}: {len(self.pending)} uncommitted tokens, more than the largest batch")
            if layouts.token_fields(word)["op"] in BARRIER_OPS:
                if self.barrier_open:
                    raise CheckError(f"edge {self.edge}: fence or flush pushed while another is open")
                if not commit:
                    raise CheckError(f"edge {self.edge}: fence or flush pushed without a commit")
                self.barrier_open = True
                self.release_edge = None
                self.barriers += 1
                self.barrier_edges.append(self.edge)
            elif self.barrier_open:
                self.pushes_while_open += 1
            if layouts.token_fields(word)["last"] != commit:
                raise CheckError(f"edge {self.edge}: token last flag {layouts.token_fields(word)['last']} "
                                 f"on a push with commit {commit}")
        if rollback:
            self.pending.clear()
            self.rollbacks += 1
        if commit:
            for word, mask, request in self.pending:
                self.check_token(word, mask, request)
                self.committed += 1
            self.pending.clear()
            progress = True
        if ready and read(dut.cpl_valid):
            self.take_completion(read(dut.cpl_data), read(dut.cpl_pair))
            progress = True
        if release:
            self.release_edges.append(self.edge)
            self.pushes_at_release.append(self.pushes)
            self.completions_at_release.append(self.completed)
            self.barrier_open = False
            self.release_edge = None
            progress = True
        waiting = self.release_edge is not None and self.edge < self.release_edge
        self.quiet = 0 if progress or waiting or not self.busy() else self.quiet + 1
        if self.quiet > WATCHDOG_CYCLES:
            raise CheckError(f"watchdog: no progress for {WATCHDOG_CYCLES} cycles with "
                             f"{len(self.entries)} entries queued and {len(self.expected_completions)} completions due")
        await RisingEdge(dut.clk)

    async def drain(self):
        while self.busy():
            await self.cycle()
        for _ in range(8):
            await self.cycle()
        if not read(self.dut.idle):
            raise CheckError("idle is low after every command completed")
        if self.record_entries != self.fed:
            raise CheckError(f"{self.records} records stand for {self.record_entries} ring entries, "
                             f"{self.fed} were fed")

    async def set_inject(self, enabled):
        await self.drain()
        await FallingEdge(self.dut.clk)
        self.dut.inject_en.value = int(enabled)
        self.model.inject_en = enabled


def random_write(cfg, rng, pool):
    if rng.random() < 0.5:
        level = rng.randrange(cfg.levels + 1)
        kind = NodeKind(rng.randrange(4))
        dim = rng.randrange(14)
        threshold = rng.getrandbits((32, 32, 32, 32, 32, 32, 32, 32, 32, 16, 16, 8, 8, 2)[dim])
        child = rng.randrange(cfg.rows(min(level + 1, cfg.levels)) - 1)
        if kind == NodeKind.EMPTY:
            node = Node()
        elif kind == NodeKind.LEAF:
            node = Node(kind, 0, 0, child)
        else:
            node = Node(kind, dim, threshold, child)
        if kind == NodeKind.SPLIT_NODE and level == cfg.levels:
            node = Node(NodeKind.SPLIT_LEAF, dim, threshold, rng.randrange(cfg.leaf_rows - 1))
        return node_write(rng.randrange(cfg.trees), level, rng.randrange(cfg.rows(level)), node)
    rule = rng.choice(pool)
    data = SlotData.of_rule(rule) if rng.random() < 0.85 else SlotData(0, 0, random_key(rng), Lengths())
    data = SlotData(data.valid, data.flow, data.value, data.lengths, rng.randrange(4))
    return slot_write(rng.randrange(cfg.trees), rng.randrange(cfg.leaf_rows), rng.randrange(cfg.leaf_slots), data)


def corrupt(command, rng):
    """Flip one to three bits, mostly in the header and the node or length fields."""
    entry = command.entry()
    for _ in range(rng.choice((1, 1, 2, 3))):
        region = rng.random()
        if region < 0.6:
            bit = rng.randrange(0, 192)
        elif region < 0.8:
            bit = rng.randrange(128, 192) if command.opcode == Opcode.NODE_WR else rng.randrange(464, 512)
        else:
            bit = rng.randrange(512)
        entry ^= 1 << bit
    return entry.to_bytes(64, "little")


def rule_pool(cfg):
    rules = []
    for mix in ("acl", "fw", "ipc"):
        rules += generate(mix, 3, 100, max_flows=cfg.flows).rules
    return rules


@cocotb.test()
async def validation_rules_in_order(dut):
    """Every validation case of the reference table, with and without injection enabled."""
    bench = ParseBench(dut)
    await bench.start()
    for enabled in (False, True):
        await bench.set_inject(enabled)
        cases = [case for case in validator_cases() if case[2] == enabled]
        bench.queue([command.with_id(number) for number, (_, command, _, _) in enumerate(cases)])
        await bench.drain()
    first, second = ovf_write(3, OverflowEntry(1, 7, 1, 1), cmd_id=77)
    bench.queue([first, second, nop(78), Command(Opcode.OVF_MASK, 79), nop(80)])
    await bench.drain()
    dut._log.info("%d completions checked", bench.completed)


@cocotb.test()
async def entry_order_and_bus_errors(dut):
    """Outcomes that depend on the entry before, and entries whose fetch returned an error response."""
    bench = ParseBench(dut)
    await bench.start()
    for _, entries, _ in sequence_cases():
        bench.queue([entry for entry, _ in entries], [error for _, error in entries])
    await bench.drain()

    rng = random.Random(26)
    pool = rule_pool(bench.cfg)
    commands, errors = [], []
    for number in range(400):
        choice = rng.random()
        if choice < 0.1:
            commands += ovf_write(rng.randrange(16), OverflowEntry(1, 7, 1, 1), cmd_id=number)
            errors += [rng.random() < 0.2, rng.random() < 0.2]
            continue
        command = Command(Opcode.OVF_MASK, number) if choice < 0.15 else random_write(bench.cfg, rng, pool)
        commands.append(command.with_id(number))
        errors.append(rng.random() < 0.15)
    bench.queue(commands, errors)
    await bench.drain()
    statuses = [c.status for c in bench.model.completions]
    for status in (CmdStatus.BUS_ERROR, CmdStatus.BATCH_ABORTED, CmdStatus.BAD_OPCODE, CmdStatus.OK):
        if status not in statuses:
            raise CheckError(f"no completion with status {status.name}")
    dut._log.info("%d completions checked, %d bus errors", bench.completed, statuses.count(CmdStatus.BUS_ERROR))


@cocotb.test()
async def builder_streams(dut):
    """Whole command streams of the tree builder: every command accepted, every token exact."""
    bench = ParseBench(dut)
    await bench.start()
    _, result = table1_build(bench.cfg)
    bench.queue(result.commands)
    for mix in ("acl", "ipc"):
        build = Builder(bench.cfg, first_id=0x8000).build(generate(mix, 4, 120, max_flows=bench.cfg.flows).rules)
        bench.queue(build.commands)
    await bench.drain()
    if bench.committed < 200:
        raise CheckError(f"only {bench.committed} tokens checked")


@cocotb.test()
async def malformed_commands(dut):
    """Random writes with flipped bits and random backpressure; statuses and tokens from the model."""
    bench = ParseBench(dut)
    await bench.start()
    rng = random.Random(21)
    pool = rule_pool(bench.cfg)
    statuses = set()
    for phase in range(6):
        await bench.set_inject(phase % 2 == 1)
        bench.space_rate = rng.choice((1.0, 0.7, 0.3))
        bench.ready_rate = rng.choice((1.0, 0.7, 0.3))
        batch = []
        for number in range(500):
            command = random_write(bench.cfg, rng, pool).with_id(phase << 12 | number)
            if rng.random() < 0.3:
                command.inject_count = rng.randrange(4)
                command.inject_pos0 = rng.randrange(410)
                command.inject_pos1 = rng.randrange(410)
            batch.append(corrupt(command, rng) if rng.random() < 0.6 else command.to_bytes())
        # a flipped chain flag may leave the last batch open, so a NOP closes the phase
        batch.append(nop(phase << 12 | 0xFFF))
        bench.queue(batch)
        await bench.drain()
        statuses |= {c.status for c in bench.model.completions}
    dut._log.info("statuses seen: %s", sorted(statuses))
    if len(statuses) < 10:
        raise CheckError(f"only statuses {sorted(statuses)} were exercised")


@cocotb.test()
async def injection_positions(dut):
    """Injected bits land on the codeword positions the command names, at both ends of each codeword."""
    bench = ParseBench(dut)
    await bench.start()
    await bench.set_inject(True)
    rng = random.Random(22)
    pool = rule_pool(bench.cfg)
    commands = []
    for width, make in ((NODE_CODE.width, lambda: random_write(bench.cfg, rng, pool)), (RULE_CODE.width, None)):
        for position in (0, 1, 48, 49, width - 8, width - 1, width):
            for second in (None, position, rng.randrange(width)):
                while True:
                    command = make() if make else slot_write(0, rng.randrange(bench.cfg.leaf_rows),
                                                             rng.randrange(8), rng.choice(pool))
                    if (command.opcode == Opcode.NODE_WR) == (width == NODE_CODE.width):
                        break
                inject = [position] if second is None else [position, second]
                command.inject_count = len(inject)
                command.inject_pos0 = inject[0]
                command.inject_pos1 = inject[-1]
                commands.append(command.with_id(len(commands)))
    bench.queue(commands)
    await bench.drain()


@cocotb.test()
async def stalls_on_tokens_and_completions(dut):
    """Long stretches without FIFO space or completion space: nothing is lost, duplicated or reordered."""
    bench = ParseBench(dut)
    await bench.start()
    rng = random.Random(23)
    pool = rule_pool(bench.cfg)
    for space_rate, ready_rate in ((0.05, 1.0), (1.0, 0.05), (0.1, 0.1)):
        bench.space_rate, bench.ready_rate = space_rate, ready_rate
        bench.queue([random_write(bench.cfg, rng, pool).with_id(n) if n % 5 else nop(n) for n in range(150)])
        await bench.drain()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset mid-stream: no push, commit or completion in reset, nothing from before it after, new commands work."""
    bench = ParseBench(dut)
    await bench.start()
    rng = random.Random(24)
    pool = rule_pool(bench.cfg)
    bench.space_rate = bench.ready_rate = 0.5
    bench.queue([random_write(bench.cfg, rng, pool).with_id(n) for n in range(80)])
    for _ in range(60):
        await bench.cycle()

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.cmd_valid.value = 0
    dut.barrier_done.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("tok_push", "tok_commit", "mask_push", "read_req_valid", "cpl_valid"):
            if read(getattr(dut, name)):
                raise CheckError(f"{name} asserted in reset")
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    fresh = ParseBench(dut)
    fresh.rng = random.Random(25)
    fresh.space_rate = fresh.ready_rate = 0.7
    fresh.queue([random_write(fresh.cfg, rng, pool).with_id(0x4000 + n) for n in range(120)])
    await fresh.drain()



def chained(command):
    return Command(**{**command.__dict__, "chain": 1})


def legal_write(cfg, rng, pool):
    """A random write that the model accepts on its own."""
    while True:
        command = random_write(cfg, rng, pool)
        if Model(cfg, build=BUILD_COMPLETE).submit(command)[0].status == CmdStatus.OK:
            return command


def numbered(commands, first=0):
    return [command.with_id(first + number) for number, command in enumerate(commands)]


@cocotb.test()
async def batches_commit_and_roll_back(dut):
    """Largest batch, one token too long, failures in the middle and at the end, and BAD_BATCH flags."""
    bench = ParseBench(dut)
    await bench.start()
    cfg = bench.cfg
    rng = random.Random(31)
    pool = rule_pool(cfg)
    largest = cfg.max_batch

    def writes(count):
        return [chained(random_write(cfg, rng, pool)) for _ in range(count)]

    def legal():
        return legal_write(cfg, rng, pool)

    def closing(count):
        return [chained(legal()) for _ in range(count - 1)] + [legal()]

    streams = [
        closing(largest),
        closing(largest + 1),
        closing(largest) + [nop()],
        [chained(legal()) for _ in range(largest)] + [nop()],
        [chained(legal()) for _ in range(largest)] + [fence()],
        [chained(legal()) for _ in range(largest - 1)] + [fence()],
        closing(3) + [chained(node_write(cfg.trees, 1, 0, Node()))] + closing(4),
        closing(5)[:-1] + [slot_write(0, cfg.leaf_rows, 0)] + [nop()],
        [chained(legal()), chained(nop()), legal(), legal()],
        [chained(legal()), chained(fence()), chained(legal()), legal()],
        [chained(legal()), chained(flush(1)), legal()],
        [chained(legal()), chained(read_command(0, 1, 0, 0, 0, 0x1000)), legal()],
        [chained(map_write(0b011)), chained(legal()), map_write(0b101)],
        [chained(map_write(0b011)), map_write(1 << cfg.trees), legal()],
        [chained(legal()), chained(legal()), Command(0x09), legal(), legal()],
        writes(largest + 4) + [nop()],
    ]
    for number, stream in enumerate(streams):
        bench.queue(numbered(stream, number << 8))
        bench.space_rate = bench.ready_rate = (1.0, 0.6)[number % 2]
        await bench.drain()
    statuses = {c.status for c in bench.model.completions}
    for status in (CmdStatus.BATCH_TOO_LONG, CmdStatus.BATCH_ABORTED, CmdStatus.BAD_BATCH, CmdStatus.OK):
        if status not in statuses:
            raise CheckError(f"no completion with status {status.name}")
    if bench.rollbacks < 6:
        raise CheckError(f"only {bench.rollbacks} rollbacks seen")
    dut._log.info("%d completions, %d tokens committed, %d rollbacks", bench.completed, bench.committed,
                  bench.rollbacks)


@cocotb.test()
async def batch_bus_errors(dut):
    """A fetch error fails its batch and the commands after it up to the next chain-clear one."""
    bench = ParseBench(dut)
    await bench.start()
    rng = random.Random(32)
    pool = rule_pool(bench.cfg)
    for _ in range(40):
        length = rng.randrange(1, bench.cfg.max_batch + 3)
        commands = [chained(random_write(bench.cfg, rng, pool)) for _ in range(length)]
        commands.append(random_write(bench.cfg, rng, pool))
        errors = [rng.random() < 0.08 for _ in commands]
        bench.queue(numbered(commands, len(bench.model.completions)), errors)
    bench.space_rate, bench.ready_rate = 0.5, 0.5
    await bench.drain()
    statuses = [c.status for c in bench.model.completions]
    if CmdStatus.BUS_ERROR not in statuses or CmdStatus.BATCH_ABORTED not in statuses:
        raise CheckError("no bus error or no aborted command in the batch streams")


@cocotb.test()
async def map_fence_flush_validation(dut):
    """Tree-map writes, fences and flushes, malformed and legal, alone and ending batches."""
    bench = ParseBench(dut)
    await bench.start()
    bench.barrier_delay = (1, 30)
    cfg = bench.cfg
    commands = []
    for mask in (0, 1, (1 << cfg.trees) - 1, 1 << (cfg.trees - 1), 1 << cfg.trees, 0x100, 0x1FF):
        commands.append(map_write(mask))
    for dword, bit in ((0, 9), (1, 0), (2, 30), (3, 0), (4, 9), (4, 31), (5, 0), (15, 31)):
        commands.append(Command(**{**map_write(0b11).__dict__, "extra": 1 << (32 * dword + bit)}))
        commands.append(Command(**{**fence().__dict__, "extra": 1 << (32 * dword + bit)}))
        commands.append(Command(**{**flush(5).__dict__, "extra": 1 << (32 * dword + bit)}))
    for flow in (0, cfg.flows - 1, cfg.flows, 0xFFFF):
        commands.append(flush(flow))
    commands += [fence(), fence(), nop(), fence(), Command(Opcode.FENCE, tree=1), fence()]
    bench.queue(numbered(commands, 0x100))
    await bench.drain()
    if bench.barriers < 4:
        raise CheckError(f"only {bench.barriers} fences issued")


@cocotb.test()
async def fence_holds_the_next(dut):
    """A second fence, and every command behind it, waits until the open one is done."""
    bench = ParseBench(dut)
    await bench.start()
    rng = random.Random(33)
    pool = rule_pool(bench.cfg)
    bench.barrier_delay = (300, 300)

    def legal():
        return legal_write(bench.cfg, rng, pool)

    between = [legal() for _ in range(6)]
    after = [legal() for _ in range(6)]
    bench.queue(numbered([fence()] + between + [fence()] + after, 0x200))
    await bench.drain()
    first, second = bench.barrier_edges[:2]
    if second - first < 300 or second <= bench.release_edges[0]:
        raise CheckError(f"fences pushed at edges {first} and {second}, the first done at {bench.release_edges[0]}")
    if bench.pushes_at_release[0] != 1 + len(between) or bench.completions_at_release[0] != 1 + len(between):
        raise CheckError(f"{bench.pushes_at_release[0]} tokens and {bench.completions_at_release[0]} completions "
                         f"before the first fence was done, expected {1 + len(between)}")
    if bench.completed != 2 + len(between) + len(after):
        raise CheckError(f"{bench.completed} completions")

    # the same under random backpressure, with batches ended by fences
    bench.barrier_delay = (0, 40)
    bench.space_rate = bench.ready_rate = 0.6
    commands = []
    for _ in range(30):
        length = rng.randrange(0, 5)
        commands += [chained(legal()) for _ in range(length)]
        commands.append(fence() if rng.random() < 0.6 else legal())
    bench.queue(numbered(commands, 0x300))
    await bench.drain()


@cocotb.test()
async def random_batches(dut):
    """Random streams of batches, singles, fences and malformed commands under backpressure."""
    bench = ParseBench(dut)
    await bench.start()
    rng = random.Random(34)
    pool = rule_pool(bench.cfg)
    for phase in range(4):
        bench.space_rate = rng.choice((1.0, 0.7, 0.3))
        bench.ready_rate = rng.choice((1.0, 0.7, 0.3))
        bench.barrier_delay = rng.choice(((0, 0), (0, 20), (10, 80)))
        commands = []
        for _ in range(200):
            choice = rng.random()
            if choice < 0.01:
                length = bench.cfg.max_batch + rng.randrange(-1, 3)
                commands += [chained(legal_write(bench.cfg, rng, pool)) for _ in range(length)]
                continue
            if choice < 0.08:
                command = fence()
            elif choice < 0.14:
                command = map_write(rng.getrandbits(bench.cfg.trees + (rng.random() < 0.2)))
            elif choice < 0.17:
                command = nop()
            elif choice < 0.19:
                command = flush(rng.randrange(2 * bench.cfg.flows))
            else:
                command = random_write(bench.cfg, rng, pool)
            if rng.random() < 0.7:
                command = chained(command)
            raw = corrupt(command, rng) if rng.random() < 0.05 else command.to_bytes()
            commands.append(Command.from_bytes(raw).with_id(phase << 12 | len(commands)))
        commands.append(nop(phase << 12 | len(commands)))
        bench.queue(commands)
        await bench.drain()
    statuses = {c.status for c in bench.model.completions}
    dut._log.info("statuses seen: %s, %d rollbacks, %d fences", sorted(statuses), bench.rollbacks, bench.barriers)
    for status in (CmdStatus.BATCH_TOO_LONG, CmdStatus.BATCH_ABORTED, CmdStatus.BAD_BATCH):
        if status not in statuses:
            raise CheckError(f"no completion with status {status.name}")


def random_overflow(cfg, rng, cmd_id=0, chain=0, inject=None):
    entry = OverflowEntry(int(rng.random() < 0.9), rng.randrange(min(cfg.flows + (cfg.flows >> 4), 1 << 16)),
                          rng.getrandbits(MASK_BITS), rng.getrandbits(MASK_BITS), rng.randrange(4))
    row = rng.randrange(cfg.ovf_entries + 2)
    return ovf_write(row, entry, cmd_id=cmd_id, chain=chain, inject=inject)


def random_read(cfg, rng, cmd_id=0):
    level = rng.choice(list(range(cfg.levels + 1)) + [5, 11, 12, 12, 13, 13, 14, 14, 15, 15])
    if level <= cfg.levels:
        row = rng.randrange(cfg.rows(level) + 1)
    elif level == READ_LEVEL_LEAF:
        row = rng.randrange(cfg.leaf_rows + 1)
    elif level == READ_LEVEL_COUNTER:
        rows = [rng.randrange(cfg.flows), cfg.flows - 1]
        if cfg.flows < 1 << 16:
            rows += [cfg.flows, rng.randrange(cfg.flows, 1 << 16)]
        row = rng.choice(rows)
    elif level == 14:
        row = rng.choice((0, 0, 0, 1))
    else:
        row = rng.randrange(cfg.ovf_entries + 1)
    tree = rng.randrange(cfg.trees + 1) if rng.random() < 0.3 else rng.randrange(16)
    if rng.random() < 0.6:
        tree = rng.randrange(cfg.trees)
    address = rng.getrandbits(64) & ~0x3F
    if rng.random() < 0.05:
        address |= 0x20
    return read_command(tree, level, row, rng.randrange(8), rng.randrange(2), address, cmd_id=cmd_id)


@cocotb.test()
async def overflow_writes(dut):
    """Overflow pairs alone and in batches, with injection at both ends of the 702-bit codeword."""
    bench = ParseBench(dut)
    await bench.start()
    cfg = bench.cfg
    rng = random.Random(41)
    pool = rule_pool(cfg)
    for phase, (enabled, mask_rate, space_rate) in enumerate(((False, 1.0, 1.0), (True, 0.3, 1.0),
                                                               (True, 1.0, 0.5), (False, 0.5, 0.5))):
        await bench.set_inject(enabled)
        bench.mask_rate, bench.space_rate = mask_rate, space_rate
        entries, errors = [], []
        for number in range(120):
            cmd_id = phase << 12 | number
            choice = rng.random()
            if choice < 0.15:
                entries.append(random_write(cfg, rng, pool).with_id(cmd_id))
                errors.append(False)
                continue
            inject = None
            if rng.random() < 0.4:
                positions = (0, 1, 335, 336, 688, 689, 690, 691, 700, 701, 702, rng.randrange(702))
                inject = [rng.choice(positions) for _ in range(rng.choice((1, 2)))]
            pair = random_overflow(cfg, rng, cmd_id=cmd_id, chain=int(rng.random() < 0.4), inject=inject)
            if rng.random() < 0.05:
                pair[1] = Command.from_bytes(corrupt(pair[1], rng))
            entries += pair
            errors += [rng.random() < 0.03, rng.random() < 0.03]
        entries.append(nop(phase << 12 | 0xFFF))
        errors.append(False)
        bench.queue(entries, errors)
        await bench.drain()

    # the largest batch made only of overflow writes, then one pair too many
    bench.mask_rate = bench.space_rate = 1.0
    await bench.set_inject(False)
    for length in (cfg.max_batch, cfg.max_batch + 1):
        entries = []
        for number in range(length):
            entry = OverflowEntry(1, number, rng.getrandbits(MASK_BITS), rng.getrandbits(MASK_BITS))
            entries += ovf_write(number % cfg.ovf_entries, entry, cmd_id=number, chain=int(number < length - 1))
        bench.queue(entries)
        await bench.drain()
    statuses = {c.status for c in bench.model.completions}
    for status in (CmdStatus.OK, CmdStatus.BAD_ROW, CmdStatus.BAD_FLOW, CmdStatus.BAD_INJECT, CmdStatus.BATCH_ABORTED,
                   CmdStatus.BATCH_TOO_LONG, CmdStatus.BUS_ERROR):
        # every 16-bit flow index is legal at the full size
        if status not in statuses and not (status == CmdStatus.BAD_FLOW and cfg.flows == 1 << 16):
            raise CheckError(f"no completion with status {status.name}")
    if bench.overflow_tokens < 150:
        raise CheckError(f"only {bench.overflow_tokens} overflow tokens checked")
    dut._log.info("%d overflow tokens checked, statuses %s", bench.overflow_tokens, sorted(statuses))


@cocotb.test()
async def reads(dut):
    """Reads of every level, alone, chained and behind open batches, with the read-back unit full at times."""
    bench = ParseBench(dut)
    await bench.start()
    cfg = bench.cfg
    rng = random.Random(42)
    pool = rule_pool(cfg)
    for phase, read_rate in enumerate((1.0, 0.2, 0.6)):
        bench.read_rate = read_rate
        bench.space_rate = 0.7 if phase == 2 else 1.0
        commands = []
        for _ in range(150):
            choice = rng.random()
            if choice < 0.55:
                command = random_read(cfg, rng)
            elif choice < 0.65:
                command = chained(random_read(cfg, rng))
            elif choice < 0.9:
                command = chained(legal_write(cfg, rng, pool))
            else:
                command = legal_write(cfg, rng, pool)
            commands.append(command)
        commands.append(nop())
        bench.queue(numbered(commands, phase << 12))
        await bench.drain()

    # a read behind the largest batch, and reads on both sides of a batch
    largest = [chained(legal_write(cfg, rng, pool)) for _ in range(cfg.max_batch)]
    around = [read_command(0, 1, 0, 0, 1, 0x1000), chained(legal_write(cfg, rng, pool)), legal_write(cfg, rng, pool),
              read_command(1, READ_LEVEL_LEAF, 3, 5, 0, 0x2000)]
    bench.queue(numbered(largest + [read_command(0, 0, 0, 0, 0, 0x40), nop()] + around, 0x4000))
    await bench.drain()
    statuses = {c.status for c in bench.model.completions}
    required = {CmdStatus.OK, CmdStatus.BAD_TREE, CmdStatus.BAD_ROW, CmdStatus.RESERVED, CmdStatus.BAD_BATCH,
                CmdStatus.BATCH_ABORTED}
    # at the full size every level code is a table and every 16-bit flow index is legal
    if cfg.levels < READ_LEVEL_LEAF - 1:
        required.add(CmdStatus.BAD_LEVEL)
    if cfg.flows < 1 << 16:
        required.add(CmdStatus.BAD_FLOW)
    for status in sorted(required):
        if status not in statuses:
            raise CheckError(f"no completion with status {status.name}")
    if bench.read_tokens < 60:
        raise CheckError(f"only {bench.read_tokens} read tokens checked")
    dut._log.info("%d reads checked, statuses %s", bench.read_tokens, sorted(statuses))


@cocotb.test()
async def token_rates(dut):
    """With every port ready, writes and reads leave at one token a cycle and overflow writes at one in two."""
    bench = ParseBench(dut)
    await bench.start()
    cfg = bench.cfg
    rng = random.Random(43)
    pool = rule_pool(cfg)
    count = 200
    streams = (
        ("writes", [legal_write(cfg, rng, pool) for _ in range(count)], 1),
        ("reads", [read_command(rng.randrange(cfg.trees), READ_LEVEL_LEAF, rng.randrange(cfg.leaf_rows), 0, 0,
                                0x1000) for _ in range(count)], 1),
        ("overflow writes", [entry for number in range(count)
                             for entry in ovf_write(number % cfg.ovf_entries,
                                                    OverflowEntry(1, number, number, ~number % (1 << 336)))], 2),
    )
    for name, entries, cycles in streams:
        bench.push_edges = []
        bench.queue(numbered(entries) if cycles == 1 else entries)
        await bench.drain()
        span = bench.push_edges[-1] - bench.push_edges[0]
        if len(bench.push_edges) != count or span > cycles * (count - 1):
            raise CheckError(f"{name}: {len(bench.push_edges)} tokens over {span} cycles, "
                             f"expected {count} over {cycles * (count - 1)}")
        dut._log.info("%s: %d tokens in %d cycles", name, count, span + 1)


async def hold_reset(dut, cycles=4):
    """Reset from the next falling edge, checking that nothing leaves the parser meanwhile."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.cmd_valid.value = 0
    dut.barrier_done.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("tok_push", "tok_commit", "mask_push", "read_req_valid", "cpl_valid"):
            if read(getattr(dut, name)):
                raise CheckError(f"{name} asserted in reset")
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def reset_between_pair_entries(dut):
    """A reset while an OVF_WR waits for its second entry forgets it, and overflow writes and reads work after."""
    bench = ParseBench(dut)
    await bench.start()
    rng = random.Random(44)
    cfg = bench.cfg
    first, _ = random_overflow(cfg, rng)
    bench.queue([first])
    for _ in range(10):
        await bench.cycle()
    if read(dut.idle) or read(dut.cpl_valid):
        raise CheckError("an OVF_WR alone completed or left the parser idle")
    await hold_reset(dut)

    # the entry after the reset is a lone OVF_MASK, in the first cycle after reset
    fresh = ParseBench(dut)
    fresh.rng = random.Random(45)
    fresh.read_rate = fresh.mask_rate = 0.6
    entries = [Command(Opcode.OVF_MASK, 1)]
    for number in range(60):
        if rng.random() < 0.5:
            entries += random_overflow(cfg, rng, cmd_id=0x100 + number, chain=int(rng.random() < 0.3))
        else:
            entries.append(random_read(cfg, rng, cmd_id=0x100 + number))
    entries.append(nop(0x1FF))
    fresh.queue(entries)
    await fresh.drain()
    if fresh.model.completions[0].status != CmdStatus.BAD_OPCODE:
        raise CheckError(f"the OVF_MASK after reset completed with {fresh.model.completions[0].status:#x}")

    # reset with pairs, reads and batches in every stage
    busy = ParseBench(dut)
    busy.records = fresh.records
    busy.rng = random.Random(46)
    busy.space_rate = busy.ready_rate = busy.read_rate = busy.mask_rate = 0.5
    entries = []
    for number in range(40):
        entries += random_overflow(cfg, rng, cmd_id=number, chain=1) if number % 3 else [random_read(cfg, rng)]
    busy.queue(entries)
    for _ in range(45):
        await busy.cycle()
    await hold_reset(dut)
    after = ParseBench(dut)
    after.queue([random_read(cfg, rng, cmd_id=0x200)] + random_overflow(cfg, rng, cmd_id=0x201) + [nop(0x202)])
    await after.drain()



# rule and overflow data as the specification lays them out, to check the profile apart from the model's
# packers
SPEC_RULE_CODE = Secded(395)
SPEC_OVF_CODE = Secded(691)
PROFILE_SHIFT = 96 + 17
ANY_TOKEN = "any token"


def spec_rule_data(profile, valid, flow, value, lengths):
    return (profile << 393) | (valid << 392) | (flow << 376) | (pack_key(value) << 40) | pack_lengths(lengths)


def spec_ovf_data(profile, valid, flow, value, mask):
    return (profile << 689) | (valid << 688) | (flow << 672) | (value << 336) | mask


def with_profile(command, profile):
    command.profile = profile
    if (command.entry() >> PROFILE_SHIFT) & 3 != profile:
        raise CheckError(f"profile {profile} is not in dw3 [18:17] of the command image")
    return command


def with_dw3_bit(command, bit):
    command.extra |= 1 << (96 + bit)
    return command


async def run_directed(bench, cases):
    """Feed (entries, status, codeword) cases and check every status and token against the values given.

    A codeword of None means that the command leaves no token, and ANY_TOKEN that it leaves one. The bench
    checks both against the model as well.
    """
    tokens_before = len(bench.checked_tokens)
    completions_before = len(bench.checked_completions)
    entries = []
    for number, (commands, _, _) in enumerate(cases):
        entries += [command.with_id(number) if index == 0 else command for index, command in enumerate(commands)]
    bench.queue(entries)
    await bench.drain()
    completions = bench.checked_completions[completions_before:]
    tokens = {cmd_id: (fields, mask) for cmd_id, fields, mask in bench.checked_tokens[tokens_before:]}
    if len(completions) != len(cases):
        raise CheckError(f"{len(completions)} completions for {len(cases)} commands")
    for number, ((_, status, codeword), (cmd_id, got_status)) in enumerate(zip(cases, completions)):
        if cmd_id != number or got_status != status:
            raise CheckError(f"command {number}: completion {cmd_id} with status {got_status:#x}, "
                             f"expected {int(status):#x}")
        if codeword is None:
            if number in tokens:
                raise CheckError(f"command {number} with status {int(status):#x} left a token")
            continue
        if number not in tokens:
            raise CheckError(f"command {number} left no token")
        if codeword is ANY_TOKEN:
            continue
        fields, mask = tokens[number]
        got = fields["data"] if mask is None else (fields["data"] << MASK_BITS) | mask
        if got != codeword:
            raise CheckError(f"command {number}: codeword {got:#x}, expected {codeword:#x} "
                             f"(differs in {got ^ codeword:#x})")


@cocotb.test()
async def profile_in_slot_and_entry_data(dut):
    """Rule-slot and overflow writes of every profile carry it in their data, valid or deleted."""
    bench = ParseBench(dut)
    await bench.start()
    cfg = bench.cfg
    rng = random.Random(61)
    cases = []
    for profile in range(4):
        for valid in (1, 0):
            value = random_key(rng)
            lengths = Lengths(rng.randrange(33), rng.randrange(129), rng.randrange(129), rng.randrange(17),
                              rng.randrange(17), rng.randrange(9), rng.randrange(9))
            flow = rng.randrange(cfg.flows)
            data = SlotData(valid, flow, value, lengths, profile)
            command = slot_write(rng.randrange(cfg.trees), rng.randrange(cfg.leaf_rows), rng.randrange(8), data)
            expected = SPEC_RULE_CODE.encode(spec_rule_data(profile, valid, flow, value, lengths))
            cases.append(([with_profile(command, profile)], CmdStatus.OK, expected))

            entry_value, entry_mask = rng.getrandbits(MASK_BITS), rng.getrandbits(MASK_BITS)
            first, second = ovf_write(rng.randrange(cfg.ovf_entries),
                                      OverflowEntry(valid, flow, entry_value, entry_mask, profile))
            expected = SPEC_OVF_CODE.encode(spec_ovf_data(profile, valid, flow, entry_value, entry_mask))
            cases.append(([with_profile(first, profile), second], CmdStatus.OK, expected))
    await run_directed(bench, cases)


@cocotb.test()
async def profile_reserved_elsewhere(dut):
    """The profile field on every other opcode, and dw3 bits 19 and up on every opcode, are RESERVED."""
    bench = ParseBench(dut)
    await bench.start()
    cfg = bench.cfg
    leaf = Node(NodeKind.LEAF, 0, 0, 1)
    others = (
        (lambda: nop(), None),
        (lambda: node_write(0, 1, 0, leaf), ANY_TOKEN),
        (lambda: map_write((1 << (cfg.trees - 1)) - 1), ANY_TOKEN),
        (lambda: read_command(0, 1, 0, 0, 1, 0x1000), ANY_TOKEN),
        (lambda: flush(3), ANY_TOKEN),
        (lambda: fence(), ANY_TOKEN),
    )
    rule = SlotData(1, 5, Key(), Lengths(), 2)
    entry = OverflowEntry(1, 6, 1, 1, 1)
    cases = []
    for make, token in others:
        for profile in (1, 2, 3):
            cases.append(([with_profile(make(), profile)], CmdStatus.RESERVED, None))
        cases.append(([make()], CmdStatus.OK, token))
    for bit in (19, 20, 31):
        cases.append(([with_dw3_bit(slot_write(0, 1, 2, rule), bit)], CmdStatus.RESERVED, None))
        first, second = ovf_write(2, entry)
        cases.append(([with_dw3_bit(first, bit), second], CmdStatus.RESERVED, None))
        cases.append(([with_dw3_bit(node_write(0, 1, 0, leaf), bit)], CmdStatus.RESERVED, None))
    # the OVF_MASK half of a pair carries nothing but its mask
    first, second = ovf_write(2, entry)
    cases.append(([first, with_profile(second, 1)], CmdStatus.RESERVED, None))
    cases.append(([slot_write(0, 1, 2, rule)], CmdStatus.OK, ANY_TOKEN))
    await run_directed(bench, cases)


@cocotb.test()
async def profile_splits(dut):
    """A split on dimension 13 takes a threshold of at most 3. Dimensions 14 and 15 are BAD_NODE."""
    bench = ParseBench(dut)
    await bench.start()
    cases = []
    for kind in (NodeKind.SPLIT_NODE, NodeKind.SPLIT_LEAF):
        for dim, threshold, status in ((13, 0, CmdStatus.OK), (13, 3, CmdStatus.OK), (13, 4, CmdStatus.BAD_NODE),
                                       (13, 0x80000000, CmdStatus.BAD_NODE), (14, 0, CmdStatus.BAD_NODE),
                                       (14, 3, CmdStatus.BAD_NODE), (15, 1, CmdStatus.BAD_NODE),
                                       (12, 0xFF, CmdStatus.OK)):
            for level in (0, 1):
                node = Node(kind, dim, threshold, 0)
                data = (int(kind) << 47) | (dim << 43) | (threshold << 11)
                expected = NODE_CODE.encode(data) if status == CmdStatus.OK else None
                if node.pack() != data:
                    raise CheckError(f"node {node} packs to {node.pack():#x}, the specification gives {data:#x}")
                cases.append(([node_write(1, level, 0, node)], status, expected))
    await run_directed(bench, cases)


@cocotb.test()
async def injection_at_the_new_widths(dut):
    """Injection at the last bit of the 405-bit rule and 702-bit overflow codewords, and one past it."""
    bench = ParseBench(dut)
    await bench.start()
    await bench.set_inject(True)
    rng = random.Random(62)
    cases = []
    for profile in (0, 3):
        value = random_key(rng)
        lengths = Lengths(8, 24, 0, 0, 16, 8, 0)
        data = SlotData(1, 9, value, lengths, profile)
        clean = SPEC_RULE_CODE.encode(spec_rule_data(profile, 1, 9, value, lengths))
        for inject, status, flips in (([404], CmdStatus.OK, 1 << 404), ([393, 404], CmdStatus.OK, 1 << 393 | 1 << 404),
                                      ([405], CmdStatus.BAD_INJECT, None), ([0, 405], CmdStatus.BAD_INJECT, None)):
            command = slot_write(1, 3, 4, data, inject=inject)
            cases.append(([command], status, None if flips is None else clean ^ flips))

        entry_value, entry_mask = rng.getrandbits(MASK_BITS), rng.getrandbits(MASK_BITS)
        entry = OverflowEntry(1, 10, entry_value, entry_mask, profile)
        clean = SPEC_OVF_CODE.encode(spec_ovf_data(profile, 1, 10, entry_value, entry_mask))
        for inject, status, flips in (([701], CmdStatus.OK, 1 << 701), ([689, 701], CmdStatus.OK, 1 << 689 | 1 << 701),
                                      ([702], CmdStatus.BAD_INJECT, None), ([1, 702], CmdStatus.BAD_INJECT, None)):
            cases.append((ovf_write(1, entry, inject=inject), status, None if flips is None else clean ^ flips))
    await run_directed(bench, cases)
