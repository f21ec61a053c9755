import pyuvm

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
