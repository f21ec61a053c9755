import pyuvm

from dv.model import map_write, nop, slot_write
from dv.model import regs as regmap
from dv.tb.axil import RegAccess
from dv.tb.reg_probes import RegsTest


@pyuvm.test()
class FullSizeRegisterTest(RegsTest):
    """Reset values at the full size, read while the tables initialize and once they are done, and the
    size-dependent fields against the configuration."""

    budget = 20_000

    async def scenario(self, env):
        bench = env.bench
        problems = []
        cfg = env.cfg
        bench.check(cfg.name == "full", f"the suite runs at the {cfg.name} size")

        _, release, released = bench.schedule_reset(4)
        await released.wait()
        reads = [env.regs.post(RegAccess(False, register.offset, start=release)) for register in regmap.REGISTERS]
        for access in reads:
            await access.done.wait()
        for register, access in zip(regmap.REGISTERS, reads):
            if access.data != register.reset_value(cfg):
                problems.append(f"{register.name} reads {access.data:#x} while the tables initialize, expected "
                                f"{register.reset_value(cfg):#x}")

        took = await env.wait_init()
        self.logger.info("measured: init_done read %d cycles after the reset", took)
        got = await env.read_all()
        for offset, value in regmap.idle_values(cfg).items():
            if got[offset] != value:
                problems.append(f"{regmap.BY_OFFSET[offset].name} reads {got[offset]:#x} after initialization, "
                                f"expected {value:#x}")

        config0 = regmap.BY_NAME["CONFIG0"]
        config1 = regmap.BY_NAME["CONFIG1"]
        fields = {
            "trees": (config0, "trees", cfg.trees),
            "levels": (config0, "levels", cfg.levels),
            "leaf rows": (config0, "leaf_rows", cfg.leaf_rows),
            "flows": (config1, "log2_flows", cfg.flows.bit_length() - 1),
            "largest batch": (config1, "max_batch", cfg.max_batch),
            "overflow entries": (config1, "ovf_entries", cfg.ovf_entries),
        }
        for what, (register, name, value) in fields.items():
            seen = register.field(name).get(got[register.offset])
            if seen != value:
                problems.append(f"{register.name}.{name} gives {seen} {what}, the full size has {value}")
        bench.check(not problems, f"{len(problems)} problems at the full size: " + "; ".join(problems[:10]))


@pyuvm.test()
class FullSizeRegisterUseTest(RegsTest):
    """The register block at the full size in use: every writable register takes its patterns, ranges and
    doorbells by the full ring sizes, read-only registers ignore writes, a tree-map write of all nine trees
    shows in both live masks, and the lane and command counters match the model after keys and commands."""

    budget = 40_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        cfg = env.cfg
        problems = []
        bench.check(cfg.name == "full", f"the suite runs at the {cfg.name} size")
        idle = regmap.idle_values(cfg)

        async def write_read(offset, data):
            await regs.write(offset, data)
            return await regs.read(offset)

        # each writable register on its own, put back afterwards
        for register in regmap.REGISTERS:
            offset = register.offset
            if offset in (regmap.CTRL, regmap.IRQ_STATUS, regmap.ELOG_POP):
                continue
            start = idle[offset]
            seen = []
            if register.access == "RO":
                seen += [(data, await write_read(offset, data), start) for data in (start ^ 0xFFFFFFFF, 0)]
            elif offset in regmap.DOORBELLS:
                entries = 1 << idle[regmap.DOORBELL_SIZE[offset]]
                stored = start
                for data in (entries - 1, entries, 0xFFFF, 1, 0):
                    if data < entries:
                        stored = data
                    seen.append((data, await write_read(offset, data), stored))
            elif offset in regmap.WRITE_RANGES:
                low, high = regmap.WRITE_RANGES[offset]
                stored = start
                for data in (high, high + 1, low - 1, low, start):
                    if regmap.accepts(offset, data):
                        stored = data
                    seen.append((data, await write_read(offset, data), stored))
            else:
                for data in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, start):
                    seen.append((data, await write_read(offset, data), data & register.mask))
            problems += [f"{register.access} {register.name}: write of {data:#x} reads {got:#x}, expected {value:#x}"
                         for data, got, value in seen if got != value]
        got = await env.read_all()
        problems += [f"{regmap.BY_OFFSET[offset].name} reads {got[offset]:#x} after the access pass, expected "
                     f"{value:#x}" for offset, value in idle.items() if got[offset] != value]

        # all nine trees live, keys in both lanes and a rejected command
        await env.setup()
        full_mask = (1 << cfg.trees) - 1
        env.submit([map_write(full_mask), nop(), slot_write(0, cfg.leaf_rows, 0), map_write(cfg.reset_live_mask ^ 0x3)])
        await env.wait_commands()
        env.keys([], rate=0.5, miss_ratio=1.0)
        await bench.wait(400)
        env.stop_keys()
        await env.drain()
        await bench.wait(2 * cfg.token_fifo_depth + 64)
        env.check_answers()
        got = await env.read_all()
        history = env.ring.history
        expected = {
            regmap.LIVE_MASK0: cfg.reset_live_mask ^ 0x3,
            regmap.LIVE_MASK1: cfg.reset_live_mask ^ 0x3,
            regmap.CMD_COUNT: len(history),
            regmap.CMD_ERRORS: sum(1 for command in history if command.status != 0),
        }
        for lane, board in enumerate(env.scoreboards):
            expected[regmap.lane_counter(lane, "keys")] = board.results
            expected[regmap.lane_counter(lane, "misses")] = board.answers.get(0, 0)
            expected[regmap.lane_counter(lane, "tokens")] = env.ring.expected_tokens()
        problems += [f"{regmap.BY_OFFSET[offset].name} reads {got[offset]:#x}, expected {value:#x}"
                     for offset, value in expected.items() if got[offset] != value]
        bench.check(expected[regmap.lane_counter(0, "keys")] > 0, "no key was answered in lane 0")
        bench.check(expected[regmap.CMD_ERRORS] == 1, "the model rejected no command")
        self.logger.info("measured: %s", {regmap.BY_OFFSET[offset].name: got[offset] for offset in expected})
        bench.check(not problems, f"{len(problems)} problems at the full size: " + "; ".join(problems[:10]))
        await env.check_final_stamp()
