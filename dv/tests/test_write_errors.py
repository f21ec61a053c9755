import random

import pyuvm

from dv.model import Opcode, fence, flush, map_write, nop, slot_write
from dv.model import regs as regmap
from dv.model.stats import RECORD_BYTES
from dv.model.validate import READ_LEVEL_COUNTER, READ_LEVEL_LEAF, READ_LEVEL_MAP, READ_LEVEL_OVERFLOW
from dv.tb.axil import RegAccess
from dv.tb.ext_env import PortTree
from dv.tb.export_ring import AXI_ID_CPL, AXI_ID_EXPORT, AXI_ID_READ
from dv.tb.host_mem import RESP_DECERR, RESP_SLVERR
from dv.tb.readback import ReadBuffers
from dv.tb.ring import CPL_BYTES, LOST, WRITTEN, with_phase
from dv.tb.write_errors import WriteErrorTest, fail_next_completion

FLOWS = list(range(1, 33))
RESPONSE_DELAY = 40
SLOW_RESPONSE = 200
IN_FLIGHT_RESPONSE = 300
WREADY_HOLD = 5


def rules_of(tree, flows):
    return [tree.rule(flow) for flow in flows]


def lost_problems(env):
    """Flows whose failed records or flushes carried counts that the host later saw again."""
    out = []
    for flow in sorted(env.stats.flows):
        lost = env.stats.lost_counts(flow)
        if not lost.packets:
            continue
        hits, carried = env.stats.totals(flow)
        seen = carried.packets - lost.packets
        if seen + lost.packets != hits.packets:
            out.append(f"flow {flow}: {hits.packets} packets hit, the host saw {seen} and {lost.packets} went "
                       f"with failed writes")
    return out


async def finish(env, test, flows, buffers=None):
    """Error rules off, then more commands, keys, records and reads, every count accounted for."""
    bench = env.bench
    env.mem.clear_write_errors()
    tree = test.tree
    records = len(env.export.writes)
    await env.regs.write(regmap.SWEEP_PERIOD, 200)
    env.keys(rules_of(tree, flows), rate=0.3, miss_ratio=0.1)
    await env.run_commands([tree.rewrite(flow) for flow in flows[:6]] + [fence()], limit=20_000)
    reads = []
    if buffers is not None:
        _, row, slot = tree.rules[flows[0]]
        reads = [buffers.command(0, level, target, slot if level == READ_LEVEL_LEAF else 0, lane)
                 for lane in (0, 1) for level, target in ((0, 0), (1, 1), (READ_LEVEL_LEAF, row), (READ_LEVEL_MAP, 0))]
    await bench.wait_until(lambda: len(env.export.writes) > records + 4, 30_000, "records after the errors")
    await env.regs.write(regmap.SWEEP_PERIOD, 0)
    await env.final_drain(slack=64)
    if buffers is not None:
        await env.wait_commands()
        bench.check(all(read.done and not read.error_offsets and read.data for read in reads),
                    "a read after the errors did not complete with its data")
    bench.check(not any(write.failed for write in env.export.writes[records:]), "a record failed with no rule set")
    problems = lost_problems(env)
    bench.check(not problems, "counts of failed writes came back: " + "; ".join(problems[:6]))
    await env.check_final_stamp()
    await bench.wait(200)
    env.check_ring_memory()
    state = await env.check_registers("at the end")
    test.logger.info("measured: %d completion, %d export and %d read-back write errors; %d completions and %d "
                     "records lost to the host, %d register checks", state.cpl_wr_errors, state.exp_wr_errors,
                     state.read_wr_errors, env.ring.lost, env.export.lost, env.register_checks)
    return state


@pyuvm.test()
class CompletionWriteErrorTest(WriteErrorTest):
    """Completion writes answered with SLVERR and DECERR under keys and the sweep: by ring index across two
    passes of the ring, by ID one in five, back to back, and on chosen FLUSH, FENCE, batch and rejected
    completions. CPL_TAIL, IRQ_STATUS, irq, CPL_WR_ERRORS, CPL_WR_ERR_INDEX, CMD_COUNT and CMD_ERRORS follow
    the model, failed entries keep their old contents, and the counts of a failed FLUSH never come back."""

    budget = 120_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        ring = env.ring
        mem = env.mem
        rng = random.Random(env.seed * 11 + 5)
        await env.setup(sweep=900, irq=regmap.IRQ_CPL_WRITE_ERROR)
        self.tree = tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        flows = list(FLOWS)
        env.keys(rules_of(tree, flows), rate=0.6, miss_ratio=0.1)

        # eight indices back to back in every pass, one in five by ID, and four DECERR in a row later
        window = ring.cpl_base + 40 * CPL_BYTES
        mem.fail_writes(low=window, high=window + 8 * CPL_BYTES)
        by_id = mem.fail_writes(awid=AXI_ID_CPL, skip=3, every=5, count=30)
        run = mem.fail_writes(awid=AXI_ID_CPL, skip=200, count=4, resp=RESP_DECERR)

        enables = (regmap.IRQ_CPL_WRITE_ERROR, regmap.IRQ_WRITE_ERRORS | regmap.IRQ_COMMAND_ERROR, 0,
                   regmap.IRQ_ALL)
        for round_index in range(34):
            kind = round_index % 5
            if kind == 0:
                flow = rng.choice(flows)
                fail_next_completion(env)
                env.submit([flush(flow)])
            elif kind == 1:
                fail_next_completion(env, RESP_DECERR)
                env.submit([fence()])
            elif kind == 2:
                fail_next_completion(env)
                env.submit([flush(cfg.flows)])
            elif kind == 3:
                moved = rng.sample(flows, 2)
                batch = []
                for flow in moved:
                    new = rng.choice([f for f in range(40, 200) if f not in tree.rules])
                    flows[flows.index(flow)] = new
                    command = tree.rewrite(flow, new)
                    command.chain = 1
                    batch.append(command)
                fail_next_completion(env)
                env.submit(batch + [nop()])
                env.keys(rules_of(tree, flows), rate=0.6, miss_ratio=0.1)
            else:
                env.submit([nop() for _ in range(rng.randrange(2, 8))] + [map_write(cfg.reset_live_mask)])
            env.submit([tree.rewrite(rng.choice(flows)) for _ in range(rng.randrange(4, 10))])
            await bench.wait(rng.randrange(60, 240))
            if round_index % 6 == 5:
                await env.wait_commands(limit=20_000)
                await env.check_registers(f"round {round_index}")
                await env.regs.write(regmap.IRQ_STATUS, rng.choice((regmap.IRQ_CPL_WRITE_ERROR, regmap.IRQ_ALL)))
                await env.regs.write(regmap.IRQ_ENABLE, enables[round_index // 6 % len(enables)])

        await env.wait_commands(limit=20_000)
        status = await env.regs.read(regmap.STATUS)
        bench.check(status & regmap.STATUS_CMD_IDLE, f"STATUS reads {status:#x} once every completion was answered")
        await env.check_registers("after the failing rounds")
        bench.check(len(ring.history) > ring.cpl_size + 8,
                    f"only {len(ring.history)} completions, the ring of {ring.cpl_size} never wrapped past the window")
        bench.check(len(by_id.failed) >= 20 and len(run.failed) == 4,
                    f"{len(by_id.failed)} completions failed by ID and {len(run.failed)} back to back")
        failed_flushes = [e for e in ring.history if e.write_failed and e.opcode == Opcode.FLUSH and e.status == 0]
        bench.check(failed_flushes, "no FLUSH completion failed")
        self.logger.info("%d flush completions failed, carrying %d packets", len(failed_flushes),
                         env.stats.lost_counts().packets)
        await finish(env, self, flows)


@pyuvm.test()
class ExportWriteErrorTest(WriteErrorTest):
    """Export record writes answered with error responses while the sweep runs under keys and flushes:
    one in three by ID, four ring indices back to back in every pass, five DECERR in a row, and the next
    record of a single flow, whose FLUSH must wait for that record's late error response, and the ring
    held full with failed records in it. EXP_TAIL, IRQ_STATUS, irq, EXP_WR_ERRORS and EXP_WR_ERR_FLOW
    follow the model, failed entries keep their old contents, and the counts of a failed record reappear
    in no later record or flush of its flow."""

    budget = 200_000

    async def scenario(self, env):
        bench = env.bench
        mem = env.mem
        export = env.export
        rng = random.Random(env.seed * 13 + 1)
        await env.setup(sweep=300, irq=regmap.IRQ_EXP_WRITE_ERROR)
        self.tree = tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)

        # One flow alone, its next record failed with a slow response, and a FLUSH of the flow sent once
        # the record is written. The flush must wait for that response and carry none of its counts.
        single = 5
        mem.write_latency = SLOW_RESPONSE
        env.keys([tree.rule(single)], rate=0.3)
        await bench.wait(400)
        rule = mem.fail_writes(awid=AXI_ID_EXPORT, count=1)
        await bench.wait_until(lambda: rule.failed, 20_000, "a failed record of the single flow")
        failed = export.writes[-1]
        env.stop_keys()
        done = await env.run_commands([flush(single)], limit=10_000)
        bench.check(failed.failed and failed.record.flow == single, f"the failed record is {failed}")
        bench.check(0 <= failed.response < done[0].issued,
                    f"the FLUSH completion write was issued in cycle {done[0].issued}, the failed record of its "
                    f"flow was answered in cycle {failed.response}")
        mem.write_latency = 8
        await bench.wait(100)
        env.check_answers()
        lost = env.stats.lost_counts(single)
        hits, carried = env.stats.totals(single)
        bench.check(lost.packets > 0, f"the failed record of flow {single} carried no packets")
        seen = carried.packets - lost.packets
        bench.check(carried.pair() == hits.pair(),
                    f"flow {single}: {hits.pair()} packets and bytes hit, the host saw {seen} packets in records "
                    f"and the flush, and {lost.packets} went with the failed record")
        await env.check_registers("after the single flow's failed record")

        # the whole flow set under keys, with flushes beside the sweep
        env.keys(rules_of(tree, FLOWS), rate=0.3, miss_ratio=0.05)
        window = export.base + 20 * RECORD_BYTES
        mem.fail_writes(low=window, high=window + 4 * RECORD_BYTES)
        by_id = mem.fail_writes(awid=AXI_ID_EXPORT, skip=2, every=3, count=20)
        run = mem.fail_writes(awid=AXI_ID_EXPORT, skip=60, count=5, resp=RESP_DECERR)
        for round_index in range(30):
            await bench.wait(rng.randrange(600, 1400))
            env.submit([flush(rng.choice(FLOWS)) for _ in range(rng.randrange(1, 3))])
            if round_index % 4 == 3:
                await env.check_registers(f"round {round_index}")
                await env.regs.write(regmap.IRQ_STATUS, regmap.IRQ_EXP_WRITE_ERROR | regmap.IRQ_EXPORT)
                if round_index % 8 == 7:
                    await env.regs.write(regmap.IRQ_ENABLE, rng.choice((regmap.IRQ_WRITE_ERRORS, regmap.IRQ_ALL, 0)))

        # the ring held full with failed records in it, then taken again
        export.hold = True
        held = mem.fail_writes(awid=AXI_ID_EXPORT, every=2, count=40)
        await bench.wait_until(lambda: export.full, 60_000, "a full export ring")
        await bench.wait(1500)
        await env.check_registers("with the ring held full")
        bench.check(held.failed, "no record failed while the ring filled")
        export.hold = False

        env.stop_keys()
        await env.regs.write(regmap.SWEEP_PERIOD, 1)
        await env.drain(limit=20_000)
        await bench.wait(3000)
        await env.check_registers("after the failing passes")
        bench.check(export.written > export.size, f"{export.written} records, the ring of {export.size} never "
                                                  "wrapped")
        bench.check(len(by_id.failed) >= 20 and len(run.failed) == 5,
                    f"{len(by_id.failed)} records failed by ID and {len(run.failed)} back to back")
        await finish(env, self, FLOWS)


@pyuvm.test()
class ReadWriteErrorTest(WriteErrorTest):
    """Read-back data bursts answered with error responses among keys and table writes: by buffer range,
    by ID back to back across the two bursts of overflow reads and across consecutive reads, and one in
    four. Each READ with a failed burst completes with BUS_ERROR after writing every burst,
    READ_WR_ERRORS counts bursts, and later reads return the model's rows."""

    budget = 100_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        mem = env.mem
        rng = random.Random(env.seed * 17 + 3)
        await env.setup(irq=regmap.IRQ_READ_WRITE_ERROR)
        buffers = ReadBuffers(env, base=0x200000)
        self.tree = tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys(rules_of(tree, FLOWS), rate=0.7, miss_ratio=0.1)

        def targets():
            flow = rng.choice(FLOWS)
            _, row, slot = tree.rules[flow]
            return [(0, 0, 0, 0), (0, 1, rng.randrange(2), 0), (0, READ_LEVEL_LEAF, row, slot),
                    (0, READ_LEVEL_COUNTER, flow, 0), (0, READ_LEVEL_MAP, 0, 0),
                    (0, READ_LEVEL_OVERFLOW, rng.randrange(cfg.ovf_entries), 0)]

        ranged = mem.fail_writes(low=buffers.base + 8 * buffers.stride, high=buffers.base + 12 * buffers.stride,
                                 awid=AXI_ID_READ)
        by_id = mem.fail_writes(awid=AXI_ID_READ, skip=30, every=4, count=12)
        run = mem.fail_writes(awid=AXI_ID_READ, skip=30, count=6, resp=RESP_DECERR)
        records = []
        for round_index in range(16):
            for tree_index, level, row, slot in rng.sample(targets(), 4):
                records.append(buffers.command(tree_index, level, row, slot, rng.randrange(2),
                                               odd=rng.random() < 0.5))
            env.submit([tree.rewrite(rng.choice(FLOWS)) for _ in range(3)])
            await bench.wait(rng.randrange(100, 300))
            if round_index % 4 == 3:
                await env.wait_commands(limit=20_000)
                await env.check_registers(f"round {round_index}")
                await env.regs.write(regmap.IRQ_STATUS, regmap.IRQ_READ_WRITE_ERROR)

        await env.wait_commands(limit=20_000)
        env.stop_keys()
        await env.drain(limit=8000)
        buffers.check_counters()
        failed = [record for record in records if record.error_offsets]
        bench.check(len(ranged.failed) >= 4 and len(by_id.failed) >= 8 and len(run.failed) == 6,
                    f"bursts failed by range {len(ranged.failed)}, by ID {len(by_id.failed)}, back to back "
                    f"{len(run.failed)}")
        await env.check_registers("after the failing reads")
        bench.check(sum(len(record.error_offsets) for record in records) == len(ranged.failed) + len(by_id.failed)
                    + len(run.failed), "failed bursts not all matched to their reads")

        # reads after the errors, all answered
        mem.clear_write_errors()
        env.keys(rules_of(tree, FLOWS), rate=0.7, miss_ratio=0.1)
        later = [buffers.command(*target, lane=lane) for lane in (0, 1) for target in targets()]
        await env.wait_commands(limit=20_000)
        env.stop_keys()
        await env.drain(limit=8000)
        buffers.check_counters()
        bench.check(all(record.done and not record.error_offsets for record in later),
                    "a read after the errors did not complete cleanly")
        self.logger.info("reads checked by kind: %s; %d of %d reads failed", buffers.summary(), len(failed),
                         len(records))
        await finish(env, self, FLOWS, buffers)


@pyuvm.test()
class MixedWriteErrorTest(WriteErrorTest):
    """Error responses on all three writers at once on a throttled write channel that takes addresses only
    once data waits: a run of back-to-back failures whatever the writer, one write in seven, and the
    whole completion ring window; then the block works on as before."""

    budget = 140_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        mem = env.mem
        rng = random.Random(env.seed * 19 + 7)
        mem.aw_ready_p = 0.6
        mem.w_ready_p = 0.7
        mem.aw_after_w = True
        await env.setup(sweep=200, irq=regmap.IRQ_WRITE_ERRORS)
        buffers = ReadBuffers(env, base=0x300000)
        self.tree = tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys(rules_of(tree, FLOWS), rate=0.3, miss_ratio=0.05)
        await bench.wait(1000)

        runs = [mem.fail_writes(skip=25 * index + 10, count=6, resp=(RESP_SLVERR, RESP_DECERR)[index % 2])
                for index in range(4)]
        sparse = mem.fail_writes(every=7, skip=3, count=60)
        for round_index in range(20):
            commands = [tree.rewrite(rng.choice(FLOWS)) for _ in range(rng.randrange(2, 6))]
            commands.append(rng.choice((fence(), flush(rng.choice(FLOWS)), nop(), slot_write(cfg.spare, 3, 1))))
            env.submit(commands)
            level = rng.choice((0, 1, READ_LEVEL_LEAF, READ_LEVEL_OVERFLOW, READ_LEVEL_MAP))
            row = rng.randrange(cfg.ovf_entries) if level == READ_LEVEL_OVERFLOW else 0
            buffers.command(0, level, row, 0, rng.randrange(2))
            await bench.wait(rng.randrange(150, 450))
            if round_index % 5 == 4:
                await env.check_registers(f"round {round_index}")
                await env.regs.write(regmap.IRQ_STATUS, regmap.IRQ_WRITE_ERRORS)
        await env.wait_commands(limit=20_000)
        kinds = {burst.awid for run in runs + [sparse] for burst in run.failed}
        bench.check(kinds == {AXI_ID_CPL, AXI_ID_READ, AXI_ID_EXPORT}, f"errors reached only the writers {kinds}")
        bench.check(all(len(run.failed) == 6 for run in runs), "a run of back-to-back errors was cut short")
        mem.aw_ready_p = mem.w_ready_p = 1.0
        mem.aw_after_w = False
        env.stop_keys()
        await env.drain(limit=20_000)
        buffers.check_counters()
        await finish(env, self, FLOWS, buffers)


@pyuvm.test()
class WriteErrorClearTest(WriteErrorTest):
    """Clears of IRQ_STATUS bits 4 and 5 accepted in the cycles around the cycle in which a completion or
    export write error is taken: an error taken in the clear's cycle or later sets the bit again and
    stores its own index or flow in the capture register, an earlier one is cleared with the bit."""

    budget = 120_000

    async def scenario(self, env):
        bench = env.bench
        mem = env.mem
        ring = env.ring
        regs = env.regs
        mem.write_latency = RESPONSE_DELAY
        await env.setup(irq=regmap.IRQ_CPL_WRITE_ERROR | regmap.IRQ_EXP_WRITE_ERROR)
        self.tree = tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        probe = await regs.write(regmap.IRQ_STATUS, 0)
        delay = max(probe.addr_done, probe.data_done) - probe.issued

        # completions: bit 4 is set by an earlier error, so only a clear ahead of the new error stores it
        distances = []
        for trial in range(14):
            offset = trial % 7 - 3
            fail_next_completion(env)
            await env.run_commands([nop()])
            before = len(ring.history)
            fail_next_completion(env)
            env.submit([nop()])
            expected = ring.history[before]
            await bench.wait_until(lambda: expected.written >= 0, 2000, "the completion write")
            due = expected.written + RESPONSE_DELAY
            clear = regs.post(RegAccess(True, regmap.IRQ_STATUS, regmap.IRQ_CPL_WRITE_ERROR,
                                        start=due + 1 + offset - delay))
            await clear.done.wait()
            await env.wait_commands()
            distances.append(expected.response + 1 - max(clear.addr_done, clear.data_done))
            state = await env.check_registers(f"completion trial {trial}, error taken {distances[-1]:+d} cycles "
                                              f"from the clear")
            taken = distances[-1] >= 0
            bench.check(bool(state.irq_status & regmap.IRQ_CPL_WRITE_ERROR) == taken,
                        f"trial {trial}: the model keeps bit 4 {not taken} for an error {distances[-1]:+d} cycles "
                        f"from the clear")
        self.logger.info("measured: completion errors taken at these cycles from the clear: %s", sorted(distances))
        bench.check({-1, 0, 1} <= set(distances), f"completion errors fell only {sorted(set(distances))} cycles "
                                                   "from their clears")

        # export records, one a pass from a single flow hit lightly, every one failed
        export = env.export
        env.keys([tree.rule(7)], rate=0.05, lanes=(0,))
        mem.fail_writes(awid=AXI_ID_EXPORT)
        await regs.write(regmap.SWEEP_PERIOD, 1)
        distances = []
        for trial in range(10):
            offset = trial % 5 - 2
            count = len(export.writes)
            await bench.wait_until(lambda: len(export.writes) > count, 20_000, "an export record")
            write = export.writes[-1]
            due = write.cycle + RESPONSE_DELAY
            clear = regs.post(RegAccess(True, regmap.IRQ_STATUS, regmap.IRQ_EXP_WRITE_ERROR,
                                        start=due + 1 + offset - delay))
            await clear.done.wait()
            await bench.wait_until(lambda: write.response >= 0, 400, "the export write response")
            distances.append(write.response + 1 - max(clear.addr_done, clear.data_done))
            if len(export.writes) > count + 1:
                continue
            await env.check_registers(f"export trial {trial}, error taken {distances[-1]:+d} cycles from the clear")
        env.stop_keys()
        await regs.write(regmap.SWEEP_PERIOD, 0)
        self.logger.info("measured: export errors taken at these cycles from the clear: %s", sorted(distances))
        bench.check({-1, 0, 1} <= set(distances), f"export errors fell only {sorted(set(distances))} cycles from "
                                                   "their clears")
        mem.write_latency = 8
        await finish(env, self, FLOWS)


def entries_at(writes, index):
    return [write for write in writes if write.index == index]


def passed(tail, head, index, size):
    """Whether a tail read while the host head was at `head` lies past entry `index`."""
    return (tail - head) % size > (index - head) % size


@pyuvm.test()
class IndexFailsTwiceTest(WriteErrorTest):
    """One completion index and one export index failed on two passes in a row after a good write, and a
    second completion index failed on the first two passes. At the second failure the entry holds the
    phase that the host wrote into it at the first, where the write of two passes back had left the phase
    of the pass being consumed. The host takes exactly the failed writes as lost, host memory and the
    registers follow the model, and the counts of failed writes never come back."""

    budget = 150_000

    async def scenario(self, env):
        bench = env.bench
        ring = env.ring
        export = env.export
        mem = env.mem
        await env.setup(irq=regmap.IRQ_WRITE_ERRORS)

        # indices failed on passes 1 and 2, and on passes 0 and 1
        later, first, record_index = 40, 3, 5
        cpl_rules = {}
        for index, skip in ((later, 1), (first, 0)):
            addr = ring.cpl_base + index * CPL_BYTES
            cpl_rules[index] = mem.fail_writes(low=addr, high=addr + CPL_BYTES, skip=skip, count=2)
        addr = export.base + record_index * RECORD_BYTES
        exp_rule = mem.fail_writes(low=addr, high=addr + RECORD_BYTES, skip=1, count=2)

        trees = [PortTree(tree, base_row=4 + 4 * tree) for tree in range(3)]
        flows = {}
        for tree in trees:
            flows[tree.tree] = [100 * tree.tree + index for index in range(1, 29)]
            await env.install(tree, flows[tree.tree])
        self.tree = trees[0]
        env.keys([tree.rule(flow) for tree in trees for flow in flows[tree.tree]], rate=0.2)
        await env.regs.write(regmap.SWEEP_PERIOD, 1)

        # three passes of the completion ring in NOPs, and three of the export ring in records
        env.submit([nop() for _ in range(3 * ring.cpl_size - len(ring.history) + later + 8)])
        await env.wait_commands(limit=40_000)
        await bench.wait_until(lambda: len([w for w in entries_at(export.writes, record_index) if w.judged]) >= 3,
                               80_000, f"three passes of export entry {record_index}")
        env.stop_keys()
        await env.regs.write(regmap.SWEEP_PERIOD, 0)
        await env.drain(limit=20_000)
        await bench.wait(2000)

        def judged(writes):
            return [write.judged for write in writes[:3]]

        late = entries_at(ring.history, later)
        early = entries_at(ring.history, first)
        records = entries_at(export.writes, record_index)
        bench.check(all(len(rule.failed) == 2 for rule in cpl_rules.values()) and len(exp_rule.failed) == 2,
                    "an index did not fail on two passes")
        problems = []
        for name, writes, want in ((f"completion {later}", late, [WRITTEN, LOST, LOST]),
                                   (f"completion {first}", early, [LOST, LOST, WRITTEN]),
                                   (f"export entry {record_index}", records, [WRITTEN, LOST, LOST])):
            if judged(writes) != want:
                problems.append(f"{name} judged {judged(writes)} on passes 0 to 2, its writes failed as {want}")
        bench.check(not problems, "; ".join(problems))

        # without the phase written back, the second failure would have shown this pass's phase
        for name, writes, good in ((f"completion {later}", late, late[0].sent),
                                   (f"export entry {record_index}", records, records[0].sent)):
            third = writes[2]
            phase = third.sent[3] >> 7
            bench.check(good[3] >> 7 == phase and with_phase(third.kept, phase) == good,
                        f"{name}: the entry held {third.kept.hex()} at its second failure, the write of two passes "
                        f"back was {good.hex()}")
            bench.check(third.found_phase != phase, f"{name}: found phase {third.found_phase} at its second failure")
        self.logger.info("measured: completion %d found phases %s, completion %d %s, export entry %d %s",
                         later, [w.found_phase for w in late[:3]], first, [w.found_phase for w in early[:3]],
                         record_index, [w.found_phase for w in records[:3]])
        await env.check_registers("after the repeated failures")
        env.check_ring_memory()
        await finish(env, self, flows[0])


@pyuvm.test()
class EntryInFlightTest(WriteErrorTest):
    """Completion and export entries looked at while their writes wait 300 cycles for a response, the
    host memory taking write data only with the response. Such an entry still shows the old phase while
    CPL_TAIL (EXP_TAIL) is below it, and the tail passes it once the response is given, so a host that
    read the entry before the tail would take the good write for a failed one. The host reads the tail
    first and takes each good write as written and each failed one as lost, on the first pass of each
    ring and after a wrap."""

    budget = 120_000

    async def scenario(self, env):
        bench = env.bench
        ring = env.ring
        export = env.export
        mem = env.mem
        regs = env.regs
        await env.setup(irq=regmap.IRQ_WRITE_ERRORS)
        self.tree = tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        mem.write_latency = IN_FLIGHT_RESPONSE
        bench.check(mem.land_at_response, "host memory takes write data before the response")
        trials = []

        async def in_flight(what, write, failed, head, entry_addr, size, tail_offset):
            phase = write.sent[3] >> 7
            shown = bytes(mem.read(entry_addr, len(write.sent)))
            tail = await regs.read(tail_offset)
            bench.check(write.response < 0, f"{what}: the write response came before the tail was read")
            bench.check(shown[3] >> 7 != phase, f"{what}: host memory shows phase {phase} while the write is in "
                                                 "flight")
            bench.check(not passed(tail, head, write.index, size),
                        f"{what}: the tail reads {tail} while the write of entry {write.index} waits for its response")
            await bench.wait_until(lambda: write.judged, IN_FLIGHT_RESPONSE + 400, f"{what}: the host's judgement")
            tail = await regs.read(tail_offset)
            bench.check(passed(tail, head, write.index, size), f"{what}: the tail reads {tail} after the response")
            want = LOST if failed else WRITTEN
            bench.check(write.judged == want, f"{what}: judged {write.judged} by its phase, the write was "
                                              f"{'failed' if failed else 'answered OKAY'}")
            trials.append((what, write.judged))

        async def completion_trial(fail):
            if fail:
                fail_next_completion(env)
            before = len(ring.history)
            head = ring.cpl_head
            env.submit([nop()])
            expected = ring.history[before]
            await bench.wait_until(lambda: expected.written >= 0, 2000, "the completion write")
            await in_flight(f"completion {expected.index}", expected, expected.write_failed, head,
                            ring.cpl_base + expected.index * CPL_BYTES, ring.cpl_size, regmap.CPL_TAIL)

        async def record_trial(fail):
            rule = mem.fail_writes(awid=AXI_ID_EXPORT, count=1) if fail else None
            count = len(export.writes)
            await bench.wait_until(lambda: len(export.writes) > count, 20_000, "an export record")
            write = export.writes[count]
            head = export.head
            bench.check(rule is None or rule.failed, "the failing rule missed the record")
            await in_flight(f"export entry {write.index}", write, write.failed, head,
                            export.base + write.index * RECORD_BYTES, export.size, regmap.EXP_TAIL)

        # completions on the first pass, and after a wrap
        for fail in (False, True, False, True):
            await completion_trial(fail)
        env.submit([nop() for _ in range(ring.cpl_size - len(ring.history) % ring.cpl_size + 2)])
        await env.wait_commands(limit=20_000)
        for fail in (True, False, False, True):
            await completion_trial(fail)

        # records from one flow on the first pass, then from every flow until the ring has wrapped
        env.keys([tree.rule(FLOWS[0])], rate=0.05, lanes=(0,))
        await regs.write(regmap.SWEEP_PERIOD, 1)
        for fail in (False, True):
            await record_trial(fail)
        env.keys(rules_of(tree, FLOWS), rate=0.2)
        await bench.wait_until(lambda: len(export.writes) > export.size + 8, 60_000, "a wrap of the export ring")
        env.keys([tree.rule(FLOWS[0])], rate=0.05, lanes=(0,))
        await bench.wait_until(lambda: not export.awaiting and export.backlog == 0, 5000, "the records taken")
        for fail in (True, False, False):
            await record_trial(fail)
        env.stop_keys()
        await regs.write(regmap.SWEEP_PERIOD, 0)
        self.logger.info("measured: entries judged while in flight: %s", trials)
        mem.write_latency = 8
        await env.wait_commands(limit=20_000)
        await bench.wait(1000)
        await env.check_registers("after the entries in flight")
        await finish(env, self, FLOWS)


@pyuvm.test()
class WriteChannelOrderTest(WriteErrorTest):
    """A host memory that holds WREADY low for five cycles whenever write data follows a cycle without it,
    with AWREADY high: 40 NOP completions back to back, then reads of every table among them, overflow
    entries with their two bursts included, then export records from the sweep beside completions and
    reads with random WREADY on top. The write channel checks of the host memory see every burst, and
    completions, read data, records, counts and registers follow the model."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        cfg = env.cfg
        mem = env.mem
        ring = env.ring
        rng = random.Random(env.seed * 23 + 9)
        await env.setup(irq=regmap.IRQ_ALL)
        buffers = ReadBuffers(env, base=0x200000)
        self.tree = tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        mem.w_hold = WREADY_HOLD

        # forty completions back to back
        before = len(ring.history)
        written = ring.written
        done = await env.run_commands([nop() for _ in range(40)], limit=10_000)
        bench.check(len(done) == 40 and ring.written - written == 40 and all(c.judged == WRITTEN for c in done),
                    f"{ring.written - written} of {len(done)} NOP completions written and taken")
        issued = [c.issued for c in ring.history[before:]]
        self.logger.info("measured: 40 NOP completions written in %d cycles, %d WREADY holds so far",
                         issued[-1] - issued[0], mem.w_holds)
        bench.check(mem.w_holds > 0, "WREADY was never held under 40 completions")
        await env.check_registers("after the NOPs")

        # reads of every kind, overflow entries back to back, NOPs between them
        _, row, slot = tree.rules[FLOWS[0]]
        reads = []
        for round_index in range(4):
            for entry in rng.sample(range(cfg.ovf_entries), 3):
                reads.append(buffers.command(0, READ_LEVEL_OVERFLOW, entry, 0, round_index % 2))
            reads.append(buffers.command(0, READ_LEVEL_LEAF, row, slot, round_index % 2, odd=True))
            reads.append(buffers.command(0, 1, round_index % 2, 0, 1 - round_index % 2))
            reads.append(buffers.command(0, READ_LEVEL_MAP, 0, 0, round_index % 2))
            env.submit([nop() for _ in range(rng.randrange(2, 6))])
        await env.wait_commands(limit=20_000)
        bench.check(all(read.done and not read.error_offsets and read.data for read in reads),
                    "a read under the held WREADY did not complete with its data")
        overflow = [read for read in reads if read.level == READ_LEVEL_OVERFLOW]
        bench.check(all(len(read.bursts) == 2 for read in overflow), "an overflow read did not write two bursts")
        self.logger.info("reads checked by kind: %s", buffers.summary())

        # records beside completions and reads, random WREADY on top of the holds
        mem.w_ready_p = 0.7
        env.keys(rules_of(tree, FLOWS), rate=0.5, miss_ratio=0.05)
        await env.regs.write(regmap.SWEEP_PERIOD, 1)
        records = env.export.written
        for round_index in range(12):
            env.submit([nop() for _ in range(rng.randrange(4, 12))] + [tree.rewrite(rng.choice(FLOWS))])
            buffers.command(0, READ_LEVEL_OVERFLOW, rng.randrange(cfg.ovf_entries), 0, round_index % 2)
            buffers.command(0, rng.choice((0, 1, READ_LEVEL_LEAF, READ_LEVEL_MAP)), 0, 0, round_index % 2)
            await bench.wait(rng.randrange(100, 300))
        await env.wait_commands(limit=20_000)
        await bench.wait_until(lambda: env.export.written > records + 40, 20_000, "40 records under the holds")
        await env.regs.write(regmap.SWEEP_PERIOD, 0)
        env.stop_keys()
        await env.drain(limit=8000)
        buffers.check_counters()
        bench.check(not buffers.outstanding(), f"{len(buffers.outstanding())} reads not completed")
        self.logger.info("measured: %d completions, %d records and %d reads written, %d WREADY holds",
                         ring.written, env.export.written, len(buffers.records), mem.w_holds)
        mem.w_ready_p = 1.0
        await finish(env, self, FLOWS, buffers)
