import re
import shutil
import subprocess
import tempfile
from pathlib import Path
from types import SimpleNamespace

import pyuvm

from dv.model import (DIM_PROFILE, EMPTY_NODE, FULL, PROFILE_ETH, PROFILE_IP, PROFILE_TUNNEL, REDUCED, CmdStatus,
                      Command, Completion, Key, Lengths, NodeKind, Opcode, Rule, fence, flush, map_write, node_write,
                      nop, read, slot_write)
from dv.model import readback as readmap
from dv.model import validate
from dv.model.commands import node_payload
from dv.model.formats import KEY_WIDTH, LENGTHS_WIDTH, NODE_DATA_WIDTH, Node
from dv.model import elog as elogmap
from dv.model import regs as regmap
from dv.model.elog import Location
from dv.model.stats import RECORD_BYTES, Record
from dv.tb.axil import RegAccess
from dv.tb.ext_env import PortTree
from dv.tb.readback import ReadBuffers
from dv.tb.reg_probes import RegsTest
from dv.tb.ring import CMD_BYTES, CPL_BYTES
from dv.tb.stream import ReadyPattern
from dv.tb.write_errors import fail_next_completion

HEADER = Path(__file__).resolve().parents[2] / "include" / "ery_pce_regs.h"
PREFIX = "ERY_PCE_"

AXI_ID_CPL = 1
AXI_ID_EXPORT = 3
FLOWS = [5, 6, 7, 8, 9, 10, 11, 12]
PATTERNS = (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000001)

ACCESS_CODES = ("RO", "RW", "W1C", "WO")
# the interrupt bits whose events InterruptTest makes, those of write errors excluded
EVENT_BITS = regmap.IRQ_COMPLETION | regmap.IRQ_COMMAND_ERROR | regmap.IRQ_ECC | regmap.IRQ_EXPORT
SIZES = (FULL, REDUCED)


def record_dw0(**fields):
    record = Record(**{"flow": 0, "error": 0, "phase": 0, "packets": 0, "bytes": 0, "last_hit": 0, **fields})
    return int.from_bytes(record.to_bytes()[:4], "little")


# command words and their fields in the model's packer
COMMAND_FIELDS = {
    "CMD_DW0_OPCODE": (0, "opcode"),
    "CMD_DW0_CHAIN": (0, "chain"),
    "CMD_DW0_ID": (0, "cmd_id"),
    "CMD_DW1_TREE": (1, "tree"),
    "CMD_DW1_LEVEL": (1, "level"),
    "CMD_DW1_ROW": (1, "row"),
    "CMD_DW1_SLOT": (1, "slot"),
    "CMD_DW1_LANE": (1, "lane"),
    "CMD_DW2_INJECT0": (2, "inject_pos0"),
    "CMD_DW2_INJECT1": (2, "inject_pos1"),
    "CMD_DW2_INJECT_COUNT": (2, "inject_count"),
    "CMD_DW3_FLOW": (3, "flow"),
    "CMD_DW3_VALID": (3, "valid"),
    "CMD_DW3_PROFILE": (3, "profile"),
}
COMPLETION_FIELDS = {"CPL_DW0_ID": "cmd_id", "CPL_DW0_STATUS": "status", "CPL_DW0_OPCODE": "opcode",
                     "CPL_DW0_PHASE": "phase"}
NODE_FIELDS = {"NODE_DW5_KIND": "kind", "NODE_DW5_DIM": "dim", "NODE_DW5_CHILD": "child"}
PAYLOAD_OFFSET = 16


def dword(data, index):
    return int.from_bytes(data[4 * index:4 * index + 4], "little")


def layout_values():
    """Shift and mask of every command, node and completion field, taken from the model's packers."""
    masks = {}
    for name, (index, attribute) in COMMAND_FIELDS.items():
        masks[name] = dword(Command(**{"opcode": 0, attribute: -1}).to_bytes(), index)
    for name, attribute in COMPLETION_FIELDS.items():
        fields = {"cmd_id": 0, "status": 0, "opcode": 0, "phase": 0, attribute: -1}
        masks[name] = dword(Completion(**fields).to_bytes(), 0)
    widest = Node.unpack((1 << NODE_DATA_WIDTH) - 1)
    for name, attribute in NODE_FIELDS.items():
        node = SimpleNamespace(**{"kind": 0, "dim": 0, "threshold": 0, "child": 0,
                                  attribute: int(getattr(widest, attribute))})
        masks[name] = dword(node_payload(node), 1)
    for field in regmap.READ_STATUS_FIELDS:
        masks[f"READ_STATUS_{field.name.upper()}"] = field.mask
    values = {}
    for name, mask in masks.items():
        values[f"{name}_SHIFT"] = (mask & -mask).bit_length() - 1
        values[f"{name}_MASK"] = mask
    return values


def header_values():
    """Constants of the header that belong to no single register, from the model."""
    values = {
        **layout_values(),
        "NODE_DIM_PROFILE": DIM_PROFILE,
        "PROFILE_IP": PROFILE_IP,
        "PROFILE_ETH": PROFILE_ETH,
        "PROFILE_TUNNEL": PROFILE_TUNNEL,
        "MAP_DW4_LIVE_MASK": dword(map_write(-1).payload, 0),
        "READ_DW4_ADDR_MASK": dword(read(0, 0, 0, 0, 0, -1).payload, 0) & ~(readmap.READ_BYTES - 1),
        "VALUE_OFFSET": PAYLOAD_OFFSET,
        "VALUE_BYTES": KEY_WIDTH // 8,
        "LENGTHS_OFFSET": PAYLOAD_OFFSET + KEY_WIDTH // 8,
        "LENGTHS_BYTES": LENGTHS_WIDTH // 8,
        "READ_LEVEL_LEAF": validate.READ_LEVEL_LEAF,
        "READ_LEVEL_COUNTERS": validate.READ_LEVEL_COUNTER,
        "READ_LEVEL_TREE_MAP": validate.READ_LEVEL_MAP,
        "READ_LEVEL_OVERFLOW": validate.READ_LEVEL_OVERFLOW,
        "READ_BUFFER_ALIGN": readmap.READ_BYTES,
        "READ_BYTES": readmap.READ_BYTES,
        "READ_OVERFLOW_BYTES": readmap.OVERFLOW_READ_BYTES,
        "READ_BANK1_BIT": readmap.BANK1_BIT,
        "READ_CLASS_CLEAN": readmap.CLASS_CLEAN,
        "READ_CLASS_CORRECTABLE": readmap.CLASS_CORRECTABLE,
        "READ_CLASS_UNCORRECTABLE": readmap.CLASS_UNCORRECTABLE,
        "CMD_ENTRY_BYTES": CMD_BYTES,
        "CPL_ENTRY_BYTES": CPL_BYTES,
        "EXP_ENTRY_BYTES": RECORD_BYTES,
        "LANES": REDUCED.lanes,
        "LANE_STRIDE": regmap.LANE_STRIDE,
        "ELOG_SRC_LOOKUP": elogmap.SOURCE_LOOKUP,
        "ELOG_SRC_SCRUB": elogmap.SOURCE_SCRUB,
        "ELOG_SRC_READ": elogmap.SOURCE_READ,
        "ELOG_SRC_STATS": elogmap.SOURCE_STATS,
        "ELOG_CLASS_CORRECTABLE": 0,
        "ELOG_CLASS_UNCORRECTABLE": 1,
        "ELOG_LEVEL_LEAF": elogmap.LEVEL_LEAF,
        "ELOG_LEVEL_COUNTER": elogmap.LEVEL_COUNTER,
        "ELOG_LEVEL_OVERFLOW": elogmap.LEVEL_OVERFLOW,
        "EXP_DW0_FLOW_MASK": record_dw0(flow=0xFFFF),
        "EXP_DW0_ERROR": record_dw0(error=1),
        "EXP_DW0_PHASE": record_dw0(phase=1),
    }
    for kind in NodeKind:
        values[f"NODE_{kind.name}"] = int(kind)
    for opcode in Opcode:
        values[f"OP_{opcode.name}"] = int(opcode)
    for status in CmdStatus:
        values[f"ST_{status.name}"] = int(status)
    return values


# #define lines of a C header. Object-like macros become integers and function-like ones functions of
# their single argument, after other macros and the C suffixes of literals are resolved.
class CHeader:
    DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(?:\((\w+)\))?(?:\s+(.*?))?\s*$")
    LITERAL = re.compile(r"\b(0[xX][0-9a-fA-F]+|[0-9]+)[uUlL]*\b")
    NAME = re.compile(r"\b[A-Za-z_]\w*\b")
    SAFE = re.compile(r"^[0-9a-fA-FxX\s()+\-*<>|&~^]*$")

    def __init__(self, path):
        text = re.sub(r"/\*.*?\*/", " ", Path(path).read_text(), flags=re.S)
        text = re.sub(r"//[^\n]*", " ", text)
        self.bodies = {}
        self.params = {}
        for line in text.splitlines():
            match = self.DEFINE.match(line)
            if match and match.group(3):
                name, param, body = match.groups()
                self.bodies[name] = body
                if param:
                    self.params[name] = param

    def _expand(self, body, bound, depth=0):
        if depth > 16:
            raise ValueError(f"macro nesting too deep in {body}")
        body = self.LITERAL.sub(r"\1", body)

        def name(match):
            word = match.group(0)
            if word in bound:
                return f"({bound[word]})"
            if word in self.bodies and word not in self.params:
                return f"({self._expand(self.bodies[word], {}, depth + 1)})"
            raise ValueError(f"unknown name {word}")
        return self.NAME.sub(name, body)

    def _evaluate(self, text):
        if not self.SAFE.match(text):
            raise ValueError(f"not an integer expression: {text}")
        return int(eval(text, {"__builtins__": {}}, {})) & 0xFFFFFFFF

    def value(self, name):
        return self._evaluate(self._expand(self.bodies[name], {}))

    def call(self, name, argument):
        return self._evaluate(self._expand(self.bodies[name], {self.params[name]: argument}))

    def names(self):
        return [name for name in self.bodies if name.startswith(PREFIX)]


def check_header(header):
    """Problems between the C header and the register table of the model, at both sizes."""
    problems = []
    claimed = set()

    def take(name, required=True):
        macro = PREFIX + name
        if macro not in header.bodies:
            if required:
                problems.append(f"{macro} is missing")
            return None
        claimed.add(macro)
        try:
            return header.call(macro, 0) if macro in header.params else header.value(macro)
        except (ValueError, SyntaxError) as error:
            problems.append(f"{macro}: {error}")
            return None

    def expect(name, got, value):
        if got is not None and got != value:
            problems.append(f"{PREFIX}{name} is {got:#x}, the model gives {value:#x}")

    codes = {access: take(f"ACCESS_{access}") for access in ACCESS_CODES}
    if len(set(codes.values())) != len(codes):
        problems.append(f"access codes {codes} are not distinct")

    for register in regmap.REGISTERS:
        name = register.name
        if name.startswith("LANE_"):
            name, lane = name[:-1], int(name[-1])
            if PREFIX + name not in header.params:
                problems.append(f"{PREFIX}{name} is missing or takes no lane argument")
            else:
                claimed.add(PREFIX + name)
                expect(f"{name}({lane})", header.call(PREFIX + name, lane), register.offset)
        else:
            expect(name, take(name), register.offset)
        expect(f"{name}_ACCESS", take(f"{name}_ACCESS"), codes[register.access])

        # one reset value, or one for each size where they differ
        resets = {cfg.name: register.reset_value(cfg) for cfg in SIZES}
        if register.reset is None:
            expect(f"{name}_RESET", take(f"{name}_RESET", required=False), 0)
        elif len(set(resets.values())) == 1:
            expect(f"{name}_RESET", take(f"{name}_RESET"), resets[REDUCED.name])
        else:
            for cfg in SIZES:
                expect(f"{name}_RESET_{cfg.name.upper()}", take(f"{name}_RESET_{cfg.name.upper()}"),
                       resets[cfg.name])

        for field in register.fields:
            prefix = f"{name}_{field.name.upper()}"
            required = field.width < 32
            expect(f"{prefix}_SHIFT", take(f"{prefix}_SHIFT", required), field.lsb)
            expect(f"{prefix}_MASK", take(f"{prefix}_MASK", required), field.mask)
            if register.offset in regmap.WRITE_RANGES:
                low, high = regmap.WRITE_RANGES[register.offset]
                expect(f"{prefix}_MIN", take(f"{prefix}_MIN"), low)
                expect(f"{prefix}_MAX", take(f"{prefix}_MAX"), high)

    for name, value in header_values().items():
        expect(name, take(name), value)

    for name in header.names():
        if name not in claimed:
            problems.append(f"{name} is not in the register table of the model")
    return problems


def compile_header(header):
    """Problems found when a C compiler builds the header and prints every macro, against the parse."""
    compiler = shutil.which("cc")
    if compiler is None:
        return ["no C compiler to build the header with"]
    lines = ["#include <stdio.h>", f'#include "{HEADER}"', "int main(void) {"]
    expected = {}

    def parsed(evaluate, *arguments):
        try:
            return evaluate(*arguments)
        except (ValueError, SyntaxError):
            return None

    for name in header.names():
        if name in header.params:
            for lane in (0, 1):
                lines.append(f'  printf("{name}({lane}) %llu\\n", (unsigned long long)({name}({lane})));')
                expected[f"{name}({lane})"] = parsed(header.call, name, lane)
        else:
            lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({name}));')
            expected[name] = parsed(header.value, name)
    lines += ["  return 0;", "}"]
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "header.c"
        program = Path(folder) / "header"
        source.write_text("\n".join(lines) + "\n")
        build = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-o", str(program),
                                str(source)], capture_output=True, text=True)
        if build.returncode:
            return [f"the header does not build as C: {build.stderr.strip()[:400]}"]
        run = subprocess.run([str(program)], capture_output=True, text=True, check=True)
    printed = dict(line.rsplit(" ", 1) for line in run.stdout.splitlines())
    return [f"{name} is {printed.get(name)} in C, {value} as parsed" for name, value in expected.items()
            if printed.get(name) != str(value)]


# the location word of the error log against the field table of ELOG_LOC
def check_location_fields():
    problems = []
    for field in regmap.ELOG_LOC_FIELDS:
        ones = (1 << field.width) - 1
        values = {"source": 0, "uncorrectable": 0, "lane": 0, "tree": 0, "level": 0, "slot": 0, "row": 0}
        values[{"class": "uncorrectable"}.get(field.name, field.name)] = ones
        if Location(**values).pack() != field.mask:
            problems.append(f"ELOG_LOC {field.name}: the error log model packs it at {Location(**values).pack():#x}")
    return problems


def compare(problems, got, expected, what):
    for offset, value in expected.items():
        if got[offset] != value:
            name = regmap.BY_OFFSET[offset].name
            problems.append(f"{what}: {name} reads {got[offset]:#x}, expected {value:#x}")


@pyuvm.test()
class HeaderTest(RegsTest):
    """The C header against the register table, and every register of the block at its offset: reset
    value, access type, strobes, low address bits and unmapped offsets."""

    budget = 40_000
    scrub_walk = True

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        cfg = env.cfg
        header = CHeader(HEADER)
        problems = check_header(header) + compile_header(header) + check_location_fields()
        self.logger.info("header: %d problems", len(problems))

        idle = regmap.idle_values(cfg)
        compare(problems, await env.read_all(), idle, "after initialization")

        async def write_read(offset, data, strb=0xF):
            await regs.write(offset, data, strb)
            return await regs.read(offset)

        # access type of every register
        for register in regmap.REGISTERS:
            offset = register.offset
            start = idle[offset]
            seen = []
            if register.access == "RO":
                for data in (start ^ 0xFFFFFFFF, 0xFFFFFFFF, 0):
                    seen.append((data, await write_read(offset, data), start))
            elif register.access == "W1C":
                seen.append((0xFFFFFFFF, await write_read(offset, 0xFFFFFFFF), 0))
            elif register.access == "WO":
                seen.append((1, await write_read(offset, 1), 0))
                status = await regs.read(regmap.ELOG_STATUS)
                if status != 0:
                    problems.append(f"ELOG_STATUS reads {status:#x} after a pop of the empty log")
            elif offset in regmap.DOORBELLS:
                entries = 1 << idle[regmap.DOORBELL_SIZE[offset]]
                stored = start
                for data in (entries, 0xFFFF, entries - 1, 3, entries + 3, 0):
                    if data < entries:
                        stored = data
                    seen.append((data, await write_read(offset, data), stored))
            elif offset in regmap.WRITE_RANGES:
                low, high = regmap.WRITE_RANGES[offset]
                stored = start
                for data in (low - 1, low, high, high + 1, 0, 1, low + 1, start):
                    if regmap.accepts(offset, data):
                        stored = data
                    seen.append((data, await write_read(offset, data), stored))
            else:
                for data in PATTERNS:
                    seen.append((data, await write_read(offset, data), data & register.mask))
                seen.append((start, await write_read(offset, start), start))
            for data, got, value in seen:
                if got != value:
                    problems.append(f"{register.access} {register.name}: write of {data:#x} reads back {got:#x}, "
                                    f"expected {value:#x}")

        # A range applies to the whole word written, so bits above the field put a value out of range.
        for offset, data in ((regmap.CMD_TAIL, 0xFFFF0005), (regmap.TOKEN_SHARE, 0xFFFFFF05),
                             (regmap.CMD_SIZE, 0xFFFFFFE7), (regmap.CPL_HEAD, 0x00010001)):
            got = await write_read(offset, data)
            if got != idle[offset]:
                problems.append(f"{regmap.BY_OFFSET[offset].name}: write of {data:#x}, out of range by its bits "
                                f"above the field, reads back {got:#x}, expected {idle[offset]:#x}")

        # byte strobes and the ignored address bits
        period = regmap.SCRUB_PERIOD
        value = idle[period]
        for data, strb in ((0x11223344, 0x5), (0xAABBCCDD, 0xA), (0x55555555, 0x0), (0x00000077, 0x1)):
            bytes_written = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
            value = value & ~bytes_written | data & bytes_written
            got = await write_read(period, data, strb)
            if got != value:
                problems.append(f"SCRUB_PERIOD: write of {data:#x} with strobes {strb:#x} reads {got:#x}, "
                                f"expected {value:#x}")
        for low in (1, 2, 3):
            await regs.write(period + low, 0x100 + low)
            got = await regs.read(period + (low ^ 3))
            if got != 0x100 + low:
                problems.append(f"SCRUB_PERIOD: write at {period + low:#x} read at {period + (low ^ 3):#x} gives "
                                f"{got:#x}, expected {0x100 + low:#x}")
            got = await regs.read(regmap.ID + low)
            if got != idle[regmap.ID]:
                problems.append(f"ID read at {low:#x} gives {got:#x}")
        await regs.write(period, idle[period])

        # unmapped offsets read zero and take no write
        unmapped = [offset for offset in range(0, regmap.ADDRESS_SPACE, 4) if offset not in regmap.BY_OFFSET]
        writes = [regs.post(RegAccess(True, offset, 0xFFFFFFFF)) for offset in unmapped]
        for access in writes:
            await access.done.wait()
        reads = [regs.post(RegAccess(False, offset)) for offset in unmapped]
        for access in reads:
            await access.done.wait()
        nonzero = [(access.addr, access.data) for access in reads if access.data]
        if nonzero:
            problems.append(f"{len(nonzero)} unmapped offsets read nonzero, first "
                            + ", ".join(f"{addr:#05x}={data:#x}" for addr, data in nonzero[:6]))
        bad = [access.addr for access in writes + reads if access.resp != 0]
        if bad:
            problems.append(f"{len(bad)} unmapped accesses answered other than OKAY, first at {bad[0]:#05x}")
        compare(problems, await env.read_all(), idle, "after writes to every unmapped offset")

        irq = await env.irq_level()
        if irq:
            problems.append("irq high with IRQ_STATUS clear")
        self.logger.info("%d registers, %d unmapped offsets, %d problems", len(regmap.REGISTERS), len(unmapped),
                         len(problems))
        bench.check(not problems, f"{len(problems)} register problems: " + "; ".join(problems))


async def poll(env, offset, done, limit, what, step=100):
    start = env.bench.cycle
    while True:
        value = await env.regs.read(offset)
        if done(value):
            return value
        if env.bench.cycle - start > limit:
            env.bench.fail(f"{what} not seen within {limit} cycles, {regmap.BY_OFFSET[offset].name} reads {value:#x}")
        await env.bench.wait(step)


@pyuvm.test()
class SameCycleAccessTest(RegsTest):
    """A read and a write of one register accepted in the same cycle: the read returns the value from
    before the write, for each kind of writable register."""

    budget = 20_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        problems = []
        together = 0
        cases = ((regmap.SCRUB_PERIOD, (0x11, 0x2222, 0x0)), (regmap.TS_PRESCALE, (0x7, 0x0)),
                 (regmap.IRQ_ENABLE, (0x5, 0xA, 0x0)), (regmap.TOKEN_SHARE, (3, 200, 1, 8)),
                 (regmap.CMD_BASE_LO, (0x5000, 0x0)), (regmap.CMD_TAIL, (7, 0)))
        for offset, values in cases:
            name = regmap.BY_OFFSET[offset].name
            for value in values:
                old = await regs.read(offset)
                start = bench.cycle + 2
                read = regs.post(RegAccess(False, offset, start=start))
                write = regs.post(RegAccess(True, offset, value, start=start))
                await read.done.wait()
                await write.done.wait()
                if read.addr_done != max(write.addr_done, write.data_done):
                    continue
                together += 1
                if read.data != old:
                    problems.append(f"{name}: read beside a write of {value:#x} returns {read.data:#x}, the value "
                                    f"before the write is {old:#x}")
                stored = value if regmap.accepts(offset, value) else old
                after = await regs.read(offset)
                if after != stored:
                    problems.append(f"{name}: reads {after:#x} after the write of {value:#x}, expected {stored:#x}")
        bench.check(together >= 10, f"only {together} reads were accepted in the cycle of their write")
        bench.check(not problems, f"{len(problems)} problems: " + "; ".join(problems[:10]))


@pyuvm.test()
class RegisterHandshakeTest(RegsTest):
    """Writes whose address and data arrive in different cycles, responses held by bready and rready,
    and reads and writes that overlap on the two channels."""

    budget = 20_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        problems = []
        cases = ((0, 0, 0), (0, 2, 0), (3, 0, 0), (0, 0, 4), (1, 4, 2), (5, 1, 1), (0, 0, 9))
        for index, (aw_delay, w_delay, hold) in enumerate(cases):
            value = 0x100 * index + 0x11
            write = RegAccess(True, regmap.SCRUB_PERIOD, value)
            write.aw_delay, write.w_delay, write.hold = aw_delay, w_delay, hold
            read = RegAccess(False, regmap.SCRUB_PERIOD, start=bench.cycle + 40)
            read.hold = hold
            regs.post(write)
            regs.post(read)
            await write.done.wait()
            await read.done.wait()
            where = f"address after {aw_delay}, data after {w_delay}, ready held {hold}"
            if write.addr_done != write.data_done:
                problems.append(f"{where}: address taken in cycle {write.addr_done - write.issued}, data in "
                                f"{write.data_done - write.issued}")
            if write.done_cycle - max(write.addr_done, write.data_done) < hold:
                problems.append(f"{where}: write response taken before bready rose")
            if read.data != value:
                problems.append(f"{where}: SCRUB_PERIOD reads {read.data:#x}, expected {value:#x}")

        # both channels busy at once, each response held
        for hold in (0, 3):
            accesses = []
            for index in range(6):
                value = 0x7000 + index
                write = regs.post(RegAccess(True, regmap.TS_PRESCALE, value))
                read = regs.post(RegAccess(False, regmap.ID))
                write.hold = read.hold = hold
                accesses.append((write, read, value))
            for write, read, value in accesses:
                await write.done.wait()
                await read.done.wait()
                if read.data != regmap.BY_NAME["ID"].reset_value():
                    problems.append(f"ID read beside writes reads {read.data:#x} with ready held {hold}")
            got = await regs.read(regmap.TS_PRESCALE)
            if got != accesses[-1][2]:
                problems.append(f"TS_PRESCALE reads {got:#x} after a run of writes, the last wrote {accesses[-1][2]:#x}")
        await regs.write(regmap.SCRUB_PERIOD, 0)
        await regs.write(regmap.TS_PRESCALE, 0)
        bench.check(not problems, f"{len(problems)} handshake problems: " + "; ".join(problems[:10]))


@pyuvm.test()
class InterruptTest(RegsTest):
    """IRQ_STATUS bits 0 to 3 each set by its own event and cleared only by a one written to it, irq
    following IRQ_STATUS and IRQ_ENABLE, and clears placed in the cycles around a completion's write
    response."""

    budget = 80_000
    response_delay = 48

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        cfg = env.cfg
        problems = []
        env.mem.write_latency = self.response_delay
        await env.setup(inject=True)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        await bench.wait(self.response_delay + 8)

        async def status():
            return await regs.read(regmap.IRQ_STATUS)

        def expect(got, value, what):
            if got != value:
                problems.append(f"{what}: IRQ_STATUS reads {got:#x}, expected {value:#x}")

        # completion, then a rejected command
        expect(await status(), regmap.IRQ_COMPLETION, "after the table was loaded")
        done = await env.run_commands([flush(cfg.flows)])
        bench.check(done[0].status == CmdStatus.BAD_FLOW, f"flush of flow {cfg.flows} completed {done[0].status}")
        await bench.wait(self.response_delay + 8)
        expect(await status(), regmap.IRQ_COMPLETION | regmap.IRQ_COMMAND_ERROR, "after a rejected command")

        # export record
        env.keys([tree.rule(5)], rate=0.2, lanes=(0,))
        await regs.write(regmap.SWEEP_PERIOD, 200)
        await bench.wait_until(lambda: env.export.records, 20_000, "an export record")
        env.stop_keys()
        await regs.write(regmap.SWEEP_PERIOD, 0)
        await env.drain()
        await bench.wait(400)
        expect(await status(), regmap.IRQ_COMPLETION | regmap.IRQ_COMMAND_ERROR | regmap.IRQ_EXPORT,
               "after an export record")

        # error log entry from a scrub
        await env.load([node_write(cfg.spare, 1, 0, EMPTY_NODE, inject=[3])])
        await env.set_scrub(2)
        await poll(env, regmap.ECC_CORRECTED, lambda value: value >= 2, 12_000, "correction in both lanes")
        await env.set_scrub(0)
        await bench.wait(200)
        expect(await status(), EVENT_BITS, "after a scrub event")
        entries, _ = await env.read_log()
        bench.check(len(entries) == 2, f"{len(entries)} log entries for one corrected row")

        # irq takes a write to either register in the cycle after it is accepted
        def follows(access, before, after, what):
            accepted = max(access.addr_done, access.data_done)
            seen = (env.irq_trace.level_at(accepted), env.irq_trace.level_at(accepted + 1))
            if seen != (before, after):
                problems.append(f"{what}: irq {seen[0]} in the cycle the write was accepted and {seen[1]} in the "
                                f"next, expected {before} and {after}")

        # enables and the irq level
        if await env.irq_level():
            problems.append("irq high with IRQ_ENABLE clear")
        for bit in range(4):
            follows(await regs.write(regmap.IRQ_ENABLE, 1 << bit), 0, 1, f"IRQ_ENABLE {1 << bit:#x}")
            follows(await regs.write(regmap.IRQ_ENABLE, 0), 1, 0, "IRQ_ENABLE 0")
        if await env.irq_level():
            problems.append("irq high once IRQ_ENABLE was cleared")

        # write one to clear
        await regs.write(regmap.IRQ_STATUS, 0)
        expect(await status(), EVENT_BITS, "after a write of zero")
        await regs.write(regmap.IRQ_STATUS, regmap.IRQ_ALL, strb=0)
        expect(await status(), EVENT_BITS, "after a write with no strobe")
        left = EVENT_BITS
        for bit in (2, 0, 3, 1):
            await regs.write(regmap.IRQ_ENABLE, 1 << bit)
            follows(await regs.write(regmap.IRQ_STATUS, 1 << bit), 1, 0, f"clear of bit {bit}")
            left &= ~(1 << bit)
            expect(await status(), left, f"after a write of {1 << bit:#x}")
            if await env.irq_level():
                problems.append(f"irq high after bit {bit} was cleared with only that bit enabled")
            await regs.write(regmap.IRQ_ENABLE, EVENT_BITS)
            if await env.irq_level() != bool(left):
                problems.append(f"irq {env.irq.level} with IRQ_STATUS {left:#x} and every bit enabled")

        # Clears around a completion's write response. The response comes a fixed delay after the
        # completion's data, so the clear can be placed on any cycle near it.
        probe = await regs.write(regmap.IRQ_ENABLE, 0)
        delay = max(probe.addr_done, probe.data_done) - probe.issued
        outcomes = []
        for offset in range(-3, 6):
            for command, mask in ((nop(), regmap.IRQ_COMPLETION),
                                  (flush(cfg.flows), regmap.IRQ_COMPLETION | regmap.IRQ_COMMAND_ERROR)):
                before = len(env.ring.history)
                env.submit([command])
                expected = env.ring.history[before]
                await bench.wait_until(lambda: expected.written >= 0, 2000, "completion write")
                due = expected.written + self.response_delay
                clear = regs.post(RegAccess(True, regmap.IRQ_STATUS, mask, start=due + offset - delay))
                busy = await regs.read(regmap.STATUS)
                if busy & regmap.STATUS_CMD_IDLE and bench.cycle < due:
                    problems.append(f"STATUS reads {busy:#x} while a completion waits for its write response")
                await clear.done.wait()
                await bench.wait_until(lambda: env.responses.cycles(AXI_ID_CPL, expected.written), 400,
                                       "completion write response")
                await bench.wait(4)
                got = await status() & mask
                event = env.responses.cycles(AXI_ID_CPL, expected.written)[0]
                distance = event - max(clear.addr_done, clear.data_done)
                outcomes.append((distance, mask, got))
                # the bits take the event in the cycle after the response
                if distance >= -1 and got != mask:
                    problems.append(f"a completion response {distance:+d} cycles from the clear of {mask:#x} "
                                    f"was lost, IRQ_STATUS bits read {got:#x}")
                if distance < -1 and got:
                    problems.append(f"IRQ_STATUS bits {got:#x} still set by a completion response {-distance} "
                                    f"cycles before the clear was accepted")
                await env.wait_commands()
                await regs.write(regmap.IRQ_STATUS, regmap.IRQ_ALL)
        kept = sorted({distance for distance, mask, got in outcomes if got == mask})
        self.logger.info("measured: completion responses at these cycles from the clear leave the bit set: %s",
                         kept)
        for mask in (regmap.IRQ_COMPLETION, regmap.IRQ_COMPLETION | regmap.IRQ_COMMAND_ERROR):
            for near in (-2, -1, 0):
                if not any(distance == near and bits == mask for distance, bits, _ in outcomes):
                    problems.append(f"no completion response fell {near:+d} cycles from a clear of {mask:#x}")

        # the same for export records, one a pass from a single flow hit lightly
        export = env.export
        env.keys([tree.rule(5)], rate=0.05, lanes=(0,))
        await regs.write(regmap.SWEEP_PERIOD, 1)
        distances = []
        for offset in range(-2, 4):
            count = len(export.records)
            await bench.wait_until(lambda: len(export.records) > count, 20_000, "an export record")
            written = export.records[-1][0]
            due = written + self.response_delay
            clear = regs.post(RegAccess(True, regmap.IRQ_STATUS, regmap.IRQ_EXPORT, start=due + offset - delay))
            await clear.done.wait()
            await bench.wait_until(lambda: env.responses.cycles(AXI_ID_EXPORT, written), 400, "export write response")
            await bench.wait(4)
            got = await status() & regmap.IRQ_EXPORT
            distance = env.responses.cycles(AXI_ID_EXPORT, written)[0] - max(clear.addr_done, clear.data_done)
            distances.append(distance)
            if distance >= -1 and not got:
                problems.append(f"an export write response {distance:+d} cycles from the clear was lost")
            if distance < -1 and got:
                problems.append(f"IRQ_STATUS bit 3 still set by an export write response {-distance} cycles before "
                                f"the clear was accepted")
            if len(export.records) > count + 1:
                problems.append("two export records in one trial, so the clear was placed against the wrong one")
            await regs.write(regmap.IRQ_STATUS, regmap.IRQ_ALL)
        env.stop_keys()
        await regs.write(regmap.SWEEP_PERIOD, 0)
        if not {-2, -1, 0} <= set(distances):
            problems.append(f"export write responses fell only {sorted(distances)} cycles from their clears")

        await env.drain()
        bench.check(not problems, f"{len(problems)} interrupt problems: " + "; ".join(problems[:10]))


@pyuvm.test()
class WriteErrorRegisterTest(RegsTest):
    """IRQ_STATUS bits 4 to 6 each set by its own write error, cleared only by a one written to it, and irq
    following each of them; the error counters, and the capture registers held while their bit is set
    and taken again by the first error after a clear; all of them zero after a reset."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        mem = env.mem
        ring = env.ring
        problems = []
        await env.setup()
        buffers = ReadBuffers(env, base=0x200000)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        await regs.write(regmap.IRQ_STATUS, regmap.IRQ_ALL)

        async def check(values, what):
            got = await env.read_all([regmap.BY_OFFSET[offset] for offset in values])
            for offset, value in values.items():
                if got[offset] != value:
                    problems.append(f"{what}: {regmap.BY_OFFSET[offset].name} reads {got[offset]:#x}, expected "
                                    f"{value:#x}")

        async def fail_completion():
            index = len(ring.history) % ring.cpl_size
            fail_next_completion(env)
            await env.run_commands([nop()])
            await bench.wait(40)
            return index

        # a completion write error
        first = await fail_completion()
        await check({regmap.IRQ_STATUS: regmap.IRQ_COMPLETION | regmap.IRQ_CPL_WRITE_ERROR,
                     regmap.CPL_WR_ERRORS: 1, regmap.CPL_WR_ERR_INDEX: first, regmap.EXP_WR_ERRORS: 0,
                     regmap.READ_WR_ERRORS: 0}, "after a completion write error")

        # a second one while bit 4 is set keeps the first index
        await fail_completion()
        await check({regmap.CPL_WR_ERRORS: 2, regmap.CPL_WR_ERR_INDEX: first}, "after a second completion error")

        # an export record write error, from a flow hit alone
        flow = FLOWS[2]
        rule = mem.fail_writes(awid=AXI_ID_EXPORT, count=1)
        env.keys([tree.rule(flow)], rate=0.2, lanes=(0,))
        await regs.write(regmap.SWEEP_PERIOD, 100)
        await bench.wait_until(lambda: rule.failed, 20_000, "a failed export record")
        env.stop_keys()
        await regs.write(regmap.SWEEP_PERIOD, 0)
        await env.drain()
        await bench.wait(400)
        records = len(env.export.writes)
        await check({regmap.EXP_WR_ERRORS: 1, regmap.EXP_WR_ERR_FLOW: flow, regmap.EXP_TAIL: records % env.export.size},
                    "after an export write error")

        # a read-back data burst error, on the second burst of an overflow read
        buffers.command(0, validate.READ_LEVEL_OVERFLOW, 1, 0, 1, write_error=(1,))
        await env.wait_commands()
        await bench.wait(40)
        status = regmap.IRQ_COMPLETION | regmap.IRQ_COMMAND_ERROR | regmap.IRQ_EXPORT | regmap.IRQ_WRITE_ERRORS
        await check({regmap.IRQ_STATUS: status, regmap.READ_WR_ERRORS: 1, regmap.CPL_WR_ERRORS: 2},
                    "after a read-back write error")

        # irq follows each enable, and each bit clears only by its own one
        def follows(access, before, after, what):
            accepted = max(access.addr_done, access.data_done)
            seen = (env.irq_trace.level_at(accepted), env.irq_trace.level_at(accepted + 1))
            if seen != (before, after):
                problems.append(f"{what}: irq {seen[0]} in the cycle the write was accepted and {seen[1]} in the "
                                f"next, expected {before} and {after}")

        for bit in (4, 5, 6):
            follows(await regs.write(regmap.IRQ_ENABLE, 1 << bit), 0, 1, f"IRQ_ENABLE {1 << bit:#x}")
            follows(await regs.write(regmap.IRQ_ENABLE, 0), 1, 0, "IRQ_ENABLE 0")
        await regs.write(regmap.IRQ_STATUS, regmap.IRQ_WRITE_ERRORS, strb=0)
        await regs.write(regmap.IRQ_STATUS, 0)
        await check({regmap.IRQ_STATUS: status}, "after writes of zero and with no strobe")
        left = status
        for bit in (5, 6, 4):
            await regs.write(regmap.IRQ_ENABLE, 1 << bit)
            follows(await regs.write(regmap.IRQ_STATUS, 1 << bit), 1, 0, f"clear of bit {bit}")
            left &= ~(1 << bit)
            await check({regmap.IRQ_STATUS: left}, f"after a write of {1 << bit:#x}")
        await regs.write(regmap.IRQ_ENABLE, 0)

        # the first error after the clear is captured
        second = await fail_completion()
        await check({regmap.CPL_WR_ERRORS: 3, regmap.CPL_WR_ERR_INDEX: second,
                     regmap.IRQ_STATUS: left | regmap.IRQ_CPL_WRITE_ERROR}, "after an error that follows a clear")
        bench.check(second != first, f"both captured errors are at ring index {first}")

        # a reset clears them all
        _, release, released = bench.schedule_reset(8)
        await released.wait()
        await env.wait_init()
        await check({offset: 0 for offset in (regmap.IRQ_STATUS, regmap.CPL_WR_ERRORS, regmap.EXP_WR_ERRORS,
                                              regmap.READ_WR_ERRORS, regmap.CPL_WR_ERR_INDEX, regmap.EXP_WR_ERR_FLOW)},
                    "after a reset")
        bench.check(not problems, f"{len(problems)} write error register problems: " + "; ".join(problems[:10]))


@pyuvm.test()
class CounterTest(RegsTest):
    """Lane, command and ECC counters against the results, completions and error events of a small
    workload with a double error planted, and the lane counters between the two ends of the lane while
    keys run."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        cfg = env.cfg
        problems = []
        await env.setup(inject=True)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        await env.load([tree.rewrite(6, inject=[10, 200])])
        env.submit([flush(cfg.flows), nop(), flush(cfg.flows + 5), nop()])
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.6, miss_ratio=0.2)

        # while keys run, the count lies between the results given and the keys taken
        previous = [0, 0]
        for _ in range(8):
            await bench.wait(120)
            for lane in (0, 1):
                given = env.monitors[lane].count
                value = await regs.read(regmap.lane_counter(lane, "keys"))
                taken = env.sources[lane].stats.accepted
                if not given <= value <= taken or value < previous[lane]:
                    problems.append(f"lane {lane}: LANE_KEYS reads {value} with {given} results given, {taken} keys "
                                    f"taken and {previous[lane]} read before")
                previous[lane] = value

        await env.drain()
        await bench.wait(2 * cfg.token_fifo_depth + 64)
        env.check_answers()
        got = await env.read_all()
        history = env.ring.history
        expected = {
            regmap.CMD_COUNT: len(history),
            regmap.CMD_ERRORS: sum(1 for command in history if command.status != 0),
            regmap.ECC_CORRECTED: 0,
            regmap.ECC_UNCORRECTED: sum(env.elog.lookups.values()),
        }
        for lane, board in enumerate(env.scoreboards):
            expected[regmap.lane_counter(lane, "keys")] = board.results
            expected[regmap.lane_counter(lane, "hits")] = board.answers.get(1, 0)
            expected[regmap.lane_counter(lane, "misses")] = board.answers.get(0, 0)
            expected[regmap.lane_counter(lane, "errors")] = board.answers.get(2, 0)
            expected[regmap.lane_counter(lane, "tokens")] = env.ring.expected_tokens()
            bench.check(all(board.answers.get(status, 0) for status in (0, 1, 2)),
                        f"lane {lane} answers {board.answers} lack a miss, hit or error")
        compare(problems, got, expected, "after the workload")
        self.logger.info("measured: counters %s", {regmap.BY_OFFSET[offset].name: got[offset] for offset in expected})

        entries, dropped = await env.read_log()
        problems += env.elog.check_entries(entries, dropped)
        env.elog.reset()

        # a correction in each lane
        await env.load([tree.rewrite(6), node_write(cfg.spare, 2, 1, EMPTY_NODE, inject=[40])])
        uncorrected = await regs.read(regmap.ECC_UNCORRECTED)
        await env.set_scrub(3)
        await poll(env, regmap.ECC_CORRECTED, lambda value: value >= 2, 12_000, "correction in both lanes")
        await env.set_scrub(0)
        await bench.wait(300)
        counts = await env.ecc_counts()
        if counts != (2, uncorrected):
            problems.append(f"ECC_CORRECTED and ECC_UNCORRECTED read {counts} after one correction per lane, "
                            f"expected {(2, uncorrected)}")
        await env.check_final_stamp()
        bench.check(not problems, f"{len(problems)} counter problems: " + "; ".join(problems[:10]))


@pyuvm.test()
class ElogWindowTest(RegsTest):
    """The error log read through its window: entries in arrival order with location, repeats and time,
    ELOG_POP removing the oldest and ignored on an empty log, and a full log counting dropped events."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        problems = []
        await env.setup(inject=True, prescale=3)

        # one correctable row at walk index 0 and one uncorrectable row at index 3
        single = (1, 1, 0, 0)
        double = (2, elogmap.LEVEL_LEAF, 1, 3)
        start = bench.cycle
        await env.load([node_write(1, 1, 0, EMPTY_NODE, inject=[5]), slot_write(2, 3, 1, inject=[7, 300])])
        await env.set_scrub(2)
        await poll(env, regmap.ECC_UNCORRECTED, lambda value: value >= 6, 20_000, "three scrub passes")
        await env.set_scrub(0)
        await bench.wait(400)
        irq = await regs.read(regmap.IRQ_STATUS)
        if not irq & regmap.IRQ_ECC:
            problems.append(f"IRQ_STATUS reads {irq:#x} without the ECC event bit")

        # repeats add no entry, so they leave the ECC event bit clear
        await regs.write(regmap.IRQ_STATUS, regmap.IRQ_ECC)
        await self.scrub_pass(env, 2)
        irq = await regs.read(regmap.IRQ_STATUS)
        if irq & regmap.IRQ_ECC:
            problems.append(f"IRQ_STATUS reads {irq:#x} after a pass that only repeated logged events")
        corrected, uncorrected = await env.ecc_counts()
        if corrected != 2:
            problems.append(f"ECC_CORRECTED reads {corrected}, one correction per lane was due")

        status = await regs.read(regmap.ELOG_STATUS)
        if status != 4:
            problems.append(f"ELOG_STATUS reads {status:#x}, expected 4 entries and no drop")

        entries = []
        for index in range(status & 0x1F):
            location = Location.unpack(await regs.read(regmap.ELOG_LOC))
            count = await regs.read(regmap.ELOG_COUNT)
            time = await regs.read(regmap.ELOG_TIME)
            pop = await regs.write(regmap.ELOG_POP, 0, strb=index & 1)
            entries.append((location, count, time, pop.done_cycle))
            left = await regs.read(regmap.ELOG_STATUS)
            if left & 0x1F != (status & 0x1F) - index - 1:
                problems.append(f"ELOG_STATUS reads {left:#x} after {index + 1} pops of {status & 0x1F} entries")
        for name, offset in (("ELOG_LOC", regmap.ELOG_LOC), ("ELOG_COUNT", regmap.ELOG_COUNT),
                             ("ELOG_TIME", regmap.ELOG_TIME), ("ELOG_POP", regmap.ELOG_POP)):
            value = await regs.read(offset)
            if value:
                problems.append(f"{name} reads {value:#x} with the log empty")
        await regs.write(regmap.ELOG_POP, 0xFFFFFFFF)
        value = await regs.read(regmap.ELOG_STATUS)
        if value:
            problems.append(f"ELOG_STATUS reads {value:#x} after a pop of the empty log")

        def place(location):
            return (location.tree, location.level, location.slot, location.row)

        expected = {Location(elogmap.SOURCE_SCRUB, int(row == double), lane, *row) for lane in (0, 1)
                    for row in (single, double)}
        seen = {location for location, _, _, _ in entries}
        if seen != expected:
            problems.append("log entries at " + ", ".join(map(str, sorted(seen - expected, key=str)))
                            + " not planted, none at " + ", ".join(map(str, sorted(expected - seen, key=str))))
        low, high = env.stamp_of(start), env.stamp_of(bench.cycle)
        for lane in (0, 1):
            order = [(place(location), count, time) for location, count, time, _ in entries if location.lane == lane]
            if [row for row, _, _ in order] != [single, double]:
                problems.append(f"lane {lane}: entries for rows {[row for row, _, _ in order]}, the walk reaches "
                                f"{single} first")
                continue
            (_, single_count, single_time), (_, double_count, double_time) = order
            if single_count != 0:
                problems.append(f"lane {lane}: the corrected row repeats {single_count} times")
            if double_count < 1:
                problems.append(f"lane {lane}: the uncorrectable row repeats {double_count} times over three passes")
            if not low <= single_time <= double_time <= high:
                problems.append(f"lane {lane}: ELOG_TIME {single_time} and {double_time}, expected rising within "
                                f"{low} to {high}")
        logged = sum(count + 1 for location, count, _, _ in entries if location.uncorrectable)
        if uncorrected != logged:
            problems.append(f"ECC_UNCORRECTED reads {uncorrected}, the log holds {logged} uncorrectable events")

        # 20 uncorrectable rows in two lanes overflow the log of 16
        rows = list(range(10, 19))
        await env.load([slot_write(2, row, 0, inject=[11, 12]) for row in rows])
        planted = {Location(elogmap.SOURCE_SCRUB, 1, lane, 2, elogmap.LEVEL_LEAF, slot, row)
                   for lane in (0, 1) for slot, row in [(1, 3)] + [(0, row) for row in rows]}
        await self.scrub_pass(env, 2 * len(planted))
        status = await regs.read(regmap.ELOG_STATUS)
        if status & 0x1F != elogmap.LOG_ENTRIES or not status >> 16:
            problems.append(f"ELOG_STATUS reads {status:#x} after two passes over {len(planted)} locations, "
                            f"expected a full log with drops")

        # a drop alone sets the ECC event bit
        await regs.write(regmap.IRQ_STATUS, regmap.IRQ_ECC)
        await self.scrub_pass(env, len(planted))
        irq = await regs.read(regmap.IRQ_STATUS)
        if not irq & regmap.IRQ_ECC:
            problems.append(f"IRQ_STATUS reads {irq:#x} after a pass that dropped events from a full log")

        # a pop makes room for the next new location
        popped = await regs.read(regmap.ELOG_COUNT) + 1
        await regs.write(regmap.ELOG_POP, 0)
        held = await regs.read(regmap.ELOG_STATUS) & 0x1F
        if held != elogmap.LOG_ENTRIES - 1:
            problems.append(f"{held} entries after a pop of a full log")
        await self.scrub_pass(env, len(planted))
        status = await regs.read(regmap.ELOG_STATUS)
        held, dropped = status & 0x1F, status >> 16
        if held != elogmap.LOG_ENTRIES:
            problems.append(f"{held} entries after a pass that followed a pop of a full log")

        total = await regs.read(regmap.ECC_UNCORRECTED) - uncorrected
        logged = popped
        seen = set()
        for _ in range(held):
            location = Location.unpack(await regs.read(regmap.ELOG_LOC))
            logged += await regs.read(regmap.ELOG_COUNT) + 1
            seen.add(location)
            await regs.write(regmap.ELOG_POP, 1)
        if len(seen) != held or not seen <= planted:
            problems.append(f"{len(seen)} distinct locations in {held} entries, "
                            f"{len(seen - planted)} of them not planted")
        if logged + dropped != total:
            problems.append(f"{logged} events in the entries and {dropped} dropped, ECC_UNCORRECTED rose by {total}")

        await env.drain()
        bench.check(not problems, f"{len(problems)} error log problems: " + "; ".join(problems[:10]))

    # walks until ECC_UNCORRECTED has risen by `events`, then stops the walk and lets the last scrub finish
    @staticmethod
    async def scrub_pass(env, events, limit=30_000):
        mark = await env.regs.read(regmap.ECC_UNCORRECTED)
        await env.set_scrub(1)
        await poll(env, regmap.ECC_UNCORRECTED, lambda value: value >= mark + events, limit,
                   f"{events} uncorrectable events")
        await env.set_scrub(0)
        await env.bench.wait(400)


@pyuvm.test()
class RingRulesTest(RegsTest):
    """Doorbells out of range ring nothing, ring base and size writes are ignored while enabled, while a
    command is held or a sweep pass runs, and a size must hold the ring's indices."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        ring = env.ring
        problems = []
        await env.setup()

        async def expect(offset, value, what):
            got = await regs.read(offset)
            if got != value:
                problems.append(f"{what}: {regmap.BY_OFFSET[offset].name} reads {got:#x}, expected {value:#x}")

        # CMD_TAIL out of range
        ring.hold_doorbell = True
        env.submit([nop(), nop(), nop()])
        await bench.wait(4)
        fetches = len(env.mem.ar_cycles)
        for data in (ring.cmd_size, 0xFFFF, 0x10003):
            await regs.write(regmap.CMD_TAIL, data)
            await expect(regmap.CMD_TAIL, 0, f"doorbell {data:#x}")
        await bench.wait(200)
        if len(env.mem.ar_cycles) != fetches or ring.written:
            problems.append(f"{len(env.mem.ar_cycles) - fetches} fetches and {ring.written} completions after "
                            f"ignored doorbells")
        await expect(regmap.CMD_HEAD, 0, "after ignored doorbells")
        ring.mark_doorbell()
        await regs.write(regmap.CMD_TAIL, ring.tail)
        ring.hold_doorbell = False
        await env.wait_commands()

        # writes to the read-only indices while commands run
        env.submit([nop() for _ in range(40)])
        for data in (0x33, 0xFFFF, 0x1):
            for offset in (regmap.CMD_HEAD, regmap.CPL_TAIL, regmap.EXP_TAIL):
                await regs.write(offset, data)
        await env.wait_commands()
        await bench.wait(32)
        await expect(regmap.CMD_HEAD, ring.tail, "after writes to the read-only indices")
        await expect(regmap.CPL_TAIL, ring.cpl_write_index, "after writes to the read-only indices")
        await expect(regmap.EXP_TAIL, 0, "after writes to the read-only indices")

        # CPL_HEAD out of range while the completion ring is full
        await bench.wait_until(lambda: ring.head_access is None, 200, "the host's last CPL_HEAD write")
        ring.hold_cpl_head = True
        head = await regs.read(regmap.CPL_HEAD)
        ring.cpl_head_reg = head
        env.submit([nop() for _ in range(ring.cpl_size + 8)])
        await bench.wait_until(lambda: (ring.cpl_write_index + 1) % ring.cpl_size == head, 20_000,
                               "a full completion ring")
        await bench.wait(200)
        written = ring.written
        for data in (ring.cpl_size, 0x1FFFF, (head + 8) | 0x10000):
            await regs.write(regmap.CPL_HEAD, data)
            await expect(regmap.CPL_HEAD, head, f"doorbell {data:#x}")
        await bench.wait(200)
        if ring.written != written:
            problems.append(f"{ring.written - written} completions written into a full ring after ignored doorbells")
        ring.cpl_head_reg = (head + 8) % ring.cpl_size
        await regs.write(regmap.CPL_HEAD, ring.cpl_head_reg)
        await expect(regmap.CPL_HEAD, ring.cpl_head_reg, "doorbell within the ring")
        if await bench.wait_until(lambda: ring.written >= written + 8, 2000, "", fail=False) is None:
            tail = await regs.read(regmap.CPL_TAIL)
            problems.append(f"{ring.written - written} completions written in 2000 cycles after CPL_HEAD moved "
                            f"from {head} to {ring.cpl_head_reg}, CPL_TAIL reads {tail}, "
                            f"{len(ring.expected)} completions outstanding")
            bench.fail("; ".join(problems))
        ring.hold_cpl_head = False
        await env.wait_commands()

        # base and size while a fence waits for a stalled output
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        stall = ReadyPattern(env.seed)
        stall.stall(bench.cycle + 20, 1500)
        env.monitors[1].pattern = stall
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)
        await bench.wait(120)
        env.submit([fence()])
        await env.wait_status(regmap.STATUS_CMD_IDLE, 0, 400, "cmd_idle clear behind a fence")
        await regs.write(regmap.CTRL, 0)
        setup = [offset for offsets in regmap.RING_SETUP.values() for offset in offsets]
        before = await env.read_all([regmap.BY_OFFSET[offset] for offset in setup])
        for offset in setup:
            changed = before[offset] + 1 if offset in regmap.WRITE_RANGES else before[offset] ^ 0x5000
            await regs.write(offset, changed)
            await expect(offset, before[offset], "write while a fence is held")
        status = await regs.read(regmap.STATUS)
        if status & regmap.STATUS_CMD_IDLE:
            problems.append("STATUS.cmd_idle set while the fence was held, so the ignored writes proved nothing")
        env.stop_keys()
        await env.wait_commands(limit=4000)
        await env.wait_status(regmap.STATUS_CMD_IDLE, regmap.STATUS_CMD_IDLE, 400, "cmd_idle after the fence")
        for offset in (regmap.CMD_SIZE, regmap.CPL_SIZE, regmap.EXP_SIZE):
            await regs.write(offset, before[offset] + 1)
            await expect(offset, before[offset] + 1, "write once idle and disabled")
            await regs.write(offset, before[offset])

        # no fetch while disabled, however the doorbell rings
        fetches = len(env.mem.ar_cycles)
        env.submit([nop(), nop()])
        await bench.wait(300)
        if len(env.mem.ar_cycles) != fetches:
            problems.append(f"{len(env.mem.ar_cycles) - fetches} fetches with CTRL.enable clear")

        # export ring while enabled and while a pass runs
        await regs.write(regmap.CTRL, regmap.CTRL_ENABLE)
        await regs.write(regmap.EXP_SIZE, 8)
        await expect(regmap.EXP_SIZE, 7, "write while enabled")
        await regs.write(regmap.SWEEP_PERIOD, 1)
        await regs.write(regmap.CTRL, 0)
        await regs.write(regmap.EXP_SIZE, 8)
        await expect(regmap.EXP_SIZE, 7, "write while a sweep pass runs")
        start = bench.cycle
        while await regs.read(regmap.EXP_SIZE) != 8:
            if bench.cycle - start > 12_000:
                problems.append("EXP_SIZE write never taken once the sweep pass had ended")
                break
            await bench.wait(100)
            await regs.write(regmap.EXP_SIZE, 8)
        self.logger.info("measured: EXP_SIZE taken %d cycles after enable was cleared in a pass", bench.cycle - start)
        await regs.write(regmap.SWEEP_PERIOD, 0)

        # a zero SWEEP_PERIOD ends the pass after the flow being read
        await regs.write(regmap.CTRL, regmap.CTRL_ENABLE)
        await regs.write(regmap.SWEEP_PERIOD, 1)
        await regs.write(regmap.CTRL, 0)
        await regs.write(regmap.EXP_SIZE, 7)
        await expect(regmap.EXP_SIZE, 8, "write while a second sweep pass runs")
        await regs.write(regmap.SWEEP_PERIOD, 0)
        await bench.wait(64)
        await regs.write(regmap.EXP_SIZE, 7)
        await expect(regmap.EXP_SIZE, 7, "write 64 cycles after SWEEP_PERIOD was cleared in a pass")
        await regs.write(regmap.EXP_SIZE, 8)

        # a size that cannot hold the consumer index
        await regs.write(regmap.EXP_HEAD, 200)
        await expect(regmap.EXP_HEAD, 200, "doorbell within a ring of 256")
        await regs.write(regmap.EXP_SIZE, 7)
        await expect(regmap.EXP_SIZE, 8, "size below the consumer index")
        await regs.write(regmap.EXP_HEAD, 0)
        await regs.write(regmap.EXP_SIZE, 7)
        await expect(regmap.EXP_SIZE, 7, "size once the consumer index is back at 0")

        await regs.write(regmap.CTRL, regmap.CTRL_ENABLE)
        done = await env.run_commands([nop(), nop()])
        bench.check([command.status for command in done] == [0, 0], "commands after re-enable")
        await env.drain()
        await env.check_final_stamp()
        bench.check(not problems, f"{len(problems)} ring register problems: " + "; ".join(problems[:10]))


@pyuvm.test()
class ExportDoorbellTest(RegsTest):
    """EXP_TAIL and EXP_HEAD on a full export ring: doorbells out of range release nothing, and one in
    range lets exactly that many records more be written. LIVE_MASK0 and LIVE_MASK1 follow tree-map
    writes."""

    budget = 120_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        export = env.export
        problems = []
        await env.setup()

        # live masks
        spare = env.cfg.spare
        for mask in (0x5, 1 << spare, env.cfg.reset_live_mask):
            await env.load([map_write(mask)])
            await bench.wait(2 * env.latency)
            for offset in (regmap.LIVE_MASK0, regmap.LIVE_MASK1):
                got = await regs.read(offset)
                if got != mask:
                    problems.append(f"{regmap.BY_OFFSET[offset].name} reads {got:#x} after a tree-map write of "
                                    f"{mask:#x}")

        # 32 flows hit while the host takes no record
        tree = PortTree(0, base_row=4)
        flows = list(range(100, 132))
        await env.install(tree, flows)
        export.hold = True
        env.keys([tree.rule(flow) for flow in flows], rate=0.1)
        await regs.write(regmap.SWEEP_PERIOD, 1)
        await bench.wait_until(lambda: export.full, 80_000, "a full export ring")
        await bench.wait(1000)
        written = export.written
        tail = await regs.read(regmap.EXP_TAIL)
        if tail != export.write_index:
            problems.append(f"EXP_TAIL reads {tail}, {export.write_index} records were written")
        for data in (export.size, 0x1FFFF, 0x10000 | 10):
            await regs.write(regmap.EXP_HEAD, data)
            got = await regs.read(regmap.EXP_HEAD)
            if got != 0:
                problems.append(f"EXP_HEAD reads {got:#x} after a doorbell of {data:#x} on a ring of {export.size}")
        await bench.wait(1000)
        if export.written != written:
            problems.append(f"{export.written - written} records written into a full ring after ignored doorbells")

        # ten entries freed, ten records more
        export.release(10)
        await bench.wait_until(lambda: export.written >= written + 10, 20_000, "records after EXP_HEAD moved")
        await bench.wait(1000)
        if export.written != written + 10:
            problems.append(f"{export.written - written} records written after EXP_HEAD freed 10 entries")
        tail = await regs.read(regmap.EXP_TAIL)
        if tail != export.write_index:
            problems.append(f"EXP_TAIL reads {tail}, {export.write_index} records were written")

        export.release()
        env.stop_keys()
        await regs.write(regmap.SWEEP_PERIOD, 0)
        await env.final_drain(flows)
        bench.check(not problems, f"{len(problems)} export ring problems: " + "; ".join(problems[:10]))


@pyuvm.test()
class TokenShareTest(RegsTest):
    """TOKEN_SHARE sets the share of slots that waiting tokens take from saturated keys, within the
    bounds of the slot scheduling rules, and a write out of range leaves the share in force."""

    budget = 40_000
    window = 1200

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        cfg = env.cfg
        problems = []
        await env.setup()
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=1.0)
        spare = cfg.spare
        for share, written in ((16, 16), (10, 10), (10, 1), (6, 6)):
            await regs.write(regmap.TOKEN_SHARE, written)
            count = 2 * self.window // share + 64
            env.submit([slot_write(spare, index % cfg.leaf_rows, index % 8, Rule(index % 512 + 1, Key(), Lengths()))
                        for index in range(count)])
            await bench.wait(300)

            start = [await regs.read(regmap.lane_counter(lane, "tokens")) for lane in (0, 1)]
            first = bench.cycle
            await bench.wait(self.window)
            end = [await regs.read(regmap.lane_counter(lane, "tokens")) for lane in (0, 1)]
            cycles = bench.cycle - first
            waiting = env.ring.outstanding
            low = cycles // share - 2
            high = -(-cycles // share) + cfg.max_batch + 1
            for lane in (0, 1):
                tokens = end[lane] - start[lane]
                keys = env.sources[lane].accepted_between(first, bench.cycle)
                if not low <= tokens <= high:
                    problems.append(f"N {share} (written {written}), lane {lane}: {tokens} tokens in {cycles} cycles, "
                                    f"expected {low} to {high}")
                if keys < cycles - high:
                    problems.append(f"N {share}, lane {lane}: {keys} keys in {cycles} cycles, at least "
                                    f"{cycles - high} are due")
                self.logger.info("measured: N %d, lane %d: %d tokens and %d keys in %d cycles", share, lane, tokens,
                                 keys, cycles)
            if not waiting:
                problems.append(f"N {share}: the token backlog ran out inside the window")
            await env.wait_commands(limit=20_000)

        await env.drain()
        await env.check_final_stamp()
        bench.check(not problems, f"{len(problems)} token share problems: " + "; ".join(problems[:10]))


@pyuvm.test()
class MaintShareTest(RegsTest):
    """MAINT_SHARE paces overdue scrubs under saturated keys: with no free slot, the walk takes one
    reserved slot in every M ticks, so a pass over the indices takes about indices · N · M cycles."""

    budget = 60_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        cfg = env.cfg
        problems = []
        share = 8
        indices = max(cfg.leaf_rows, cfg.rows(cfg.levels))
        await env.setup(inject=True, token_share=share)
        tree = PortTree(0, base_row=4)
        await env.install(tree, FLOWS)
        await env.load([slot_write(2, 5, 0, inject=[11, 12])])
        env.keys([tree.rule(flow) for flow in FLOWS], rate=1.0)
        await bench.wait(200)

        for maint in (8, 16):
            await regs.write(regmap.MAINT_SHARE, maint)
            await env.set_scrub(1)
            rises = []
            last = await regs.read(regmap.ECC_UNCORRECTED)
            start = bench.cycle
            while len(rises) < 3:
                value = await regs.read(regmap.ECC_UNCORRECTED)
                if value >= last + 2:
                    rises.append(bench.cycle)
                    last = value
                if bench.cycle - start > 8 * indices * share * maint:
                    problems.append(f"M {maint}: only {len(rises)} scrub passes in {bench.cycle - start} cycles")
                    break
                await bench.wait(16)
            await env.set_scrub(0)
            if len(rises) == 3:
                taken = (rises[2] - rises[0]) / 2
                due = indices * share * maint
                self.logger.info("measured: M %d, a scrub pass in %d cycles, %d by the reserved share", maint, taken,
                                 due)
                if not 0.9 * due <= taken <= 1.1 * due + 64:
                    problems.append(f"M {maint}: a scrub pass took {taken:.0f} cycles under saturated keys, "
                                    f"{due} are due at one reserved slot in {maint} ticks of {share} cycles")
            await bench.wait(400)

        await env.drain()
        await env.check_final_stamp()
        bench.check(not problems, f"{len(problems)} maintenance share problems: " + "; ".join(problems[:10]))


# values written before a reset, all different from the reset values
BEFORE_RESET = {
    regmap.TOKEN_SHARE: 5,
    regmap.MAINT_SHARE: 6,
    regmap.IRQ_ENABLE: 0xF,
    regmap.SCRUB_PERIOD: 0x99,
    regmap.SWEEP_PERIOD: 300,
    regmap.TS_PRESCALE: 3,
}


async def start_traffic(env, tree, stall_lane=None):
    await env.setup(inject=True, exp_log2=env.export.log2)
    await env.install(tree, FLOWS)
    await env.load([tree.rewrite(6, inject=[10, 200])])
    env.keys([tree.rule(flow) for flow in FLOWS], rate=0.7, miss_ratio=0.1)
    for offset, value in BEFORE_RESET.items():
        await env.regs.write(offset, value)
    env.submit([flush(env.cfg.flows)] + [tree.rewrite(flow) for flow in FLOWS for _ in range(8)] + [fence()])
    if stall_lane is not None:
        stall = ReadyPattern(env.seed)
        stall.stall(env.bench.cycle + 10, 300)
        env.monitors[stall_lane].pattern = stall
    await env.bench.wait(150)
    for board in env.scoreboards:
        env.bench.check(board.outstanding > 0, f"lane {board.lane} had no key in flight at the reset")
    env.bench.check(env.ring.outstanding or env.ring.expected, "every command had completed before the reset")


@pyuvm.test()
class FirstCycleAccessTest(RegsTest):
    """A register read and a write presented together after a reset in mid-traffic: in the cycle rst_n
    rises, in the first cycle after the internal reset is released, and held through the reset."""

    budget = 80_000
    first_answer = 16

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        problems = []
        tree = PortTree(0, base_row=4)
        cases = ((1, 0, False), (12, 2, False), (6, -3, True))
        aborted = 0
        for index, (cycles, offset, held) in enumerate(cases):
            await start_traffic(env, tree, stall_lane=index % 2)
            env.analysis.write(("reset", "traffic"))

            # a read and a write cut by the reset, whose responses must never come
            cut = [regs.post(RegAccess(False, regmap.CMD_HEAD)), regs.post(RegAccess(True, regmap.SCRUB_PERIOD, 0x77))]
            await bench.wait(index + 1)
            _, release, released = bench.schedule_reset(cycles)
            await bench.wait_until(lambda: bench.in_reset, 4, "reset assertion")
            regs.drive_in_reset = held
            value = 0x1234_0000 | index
            read = regs.post(RegAccess(False, regmap.TOKEN_SHARE, start=release + offset))
            write = regs.post(RegAccess(True, regmap.SCRUB_PERIOD, value, start=release + offset))
            await released.wait()
            await read.done.wait()
            await write.done.wait()
            regs.drive_in_reset = False
            env.analysis.write(("reset", "first_cycle_reg"))
            where = f"reset of {cycles} cycles, accesses from cycle {offset:+d} of the release"
            if any(access.resp not in (0, -2) for access in cut):
                problems.append(f"{where}: an access sent before the reset answered {[a.resp for a in cut]}")
            aborted += sum(access.resp == -2 for access in cut)

            for access in (read, write):
                accepted = max(access.addr_done, access.data_done)
                if access.issued != release + offset:
                    problems.append(f"{where}: access presented in cycle {access.issued - release:+d}")
                if access.resp != 0 or accepted < release + 2:
                    problems.append(f"{where}: {'write' if access.write else 'read'} accepted in cycle "
                                    f"{accepted - release:+d} with response {access.resp}")
                if access.done_cycle - release > self.first_answer:
                    problems.append(f"{where}: {'write' if access.write else 'read'} answered in cycle "
                                    f"{access.done_cycle - release:+d}")
            if read.data != 8:
                problems.append(f"{where}: TOKEN_SHARE reads {read.data} in the first cycles, the reset value is 8")

            # keys run on through the reset, so the lane counters are left out
            await env.wait_init()
            got = await env.read_all()
            expected = {offset: reset for offset, reset in regmap.idle_values(env.cfg).items()
                        if not regmap.BY_OFFSET[offset].name.startswith("LANE_")}
            expected[regmap.SCRUB_PERIOD] = value
            compare(problems, got, expected, f"{where}, after initialization")
            if env.irq.level:
                problems.append(f"{where}: irq high after the reset")
            await regs.write(regmap.SCRUB_PERIOD, 0)

        bench.check(aborted > 0, "no register access was in flight at any of the resets")
        await env.setup()
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)
        await bench.wait(300)
        await env.drain()
        await env.check_final_stamp()
        self.logger.info("measured: AXI4-Lite ready first high at these cycles after rst_n rose: %s",
                         {name: age for (release, name), age in env.release_watch.first_high.items()
                          if name.startswith("s_axil") and release == env.release_watch.releases[-2]})
        bench.check(not problems, f"{len(problems)} problems with accesses after a reset: " + "; ".join(problems[:10]))


@pyuvm.test()
class ResetValuesTest(RegsTest):
    """A reset in mid-traffic with every register away from its reset value, then every register read
    while the tables initialize and again once they are done."""

    budget = 80_000

    async def scenario(self, env):
        bench = env.bench
        regs = env.regs
        problems = []
        ring = env.ring
        ring.cmd_base, ring.cmd_log2 = (1 << 32) | 0x10000, 7
        ring.cpl_base, ring.cpl_log2 = (3 << 32) | 0x40000, 9
        env.export.base, env.export.log2 = (2 << 32) | 0x80000, 8
        tree = PortTree(0, base_row=4)
        await start_traffic(env, tree, stall_lane=1)
        await bench.wait_until(lambda: env.export.records, 20_000, "an export record")
        await env.set_scrub(1)
        await bench.wait(600)

        # registers away from their reset values
        before = await env.read_all()
        resets = regmap.reset_values(env.cfg)
        changed = {regmap.BY_OFFSET[offset].name for offset, value in before.items() if value != resets[offset]}
        needed = {"CTRL", "TOKEN_SHARE", "MAINT_SHARE", "CMD_BASE_LO", "CMD_BASE_HI", "CMD_SIZE", "CMD_TAIL",
                  "CMD_HEAD", "CPL_BASE_HI", "CPL_SIZE", "CPL_TAIL", "EXP_BASE_HI", "EXP_SIZE", "EXP_TAIL",
                  "IRQ_STATUS", "IRQ_ENABLE", "SCRUB_PERIOD", "SWEEP_PERIOD", "TS_PRESCALE", "LANE_KEYS0",
                  "LANE_KEYS1", "LANE_TOKENS0", "LANE_TOKENS1", "LANE_ERRORS0", "CMD_COUNT", "CMD_ERRORS",
                  "ECC_UNCORRECTED", "ELOG_STATUS", "ELOG_LOC", "ELOG_TIME"}
        bench.check(needed <= changed, f"registers still at their reset values before the reset: "
                                       f"{sorted(needed - changed)}")
        self.logger.info("%d registers away from their reset values before the reset", len(changed))

        env.analysis.write(("reset", "traffic"))
        _, release, released = bench.schedule_reset(12)
        await released.wait()
        if env.irq.level:
            problems.append("irq high in the release cycle")

        # during initialization, STATUS included
        reads = [regs.post(RegAccess(False, register.offset, start=release)) for register in regmap.REGISTERS]
        for access in reads:
            await access.done.wait()
        got = {access.addr: access.data for access in reads}
        if bench.cycle - release >= env.cfg.init_rows // 2:
            problems.append(f"reads during initialization took until cycle {bench.cycle - release} after the release")
        compare(problems, got, resets, "while the tables initialize")

        # keys run on through the reset, so the lane counters are left out
        await env.wait_init()
        idle = {offset: value for offset, value in regmap.idle_values(env.cfg).items()
                if not regmap.BY_OFFSET[offset].name.startswith("LANE_")}
        compare(problems, await env.read_all(), idle, "after initialization")

        await env.setup()
        await env.install(tree, FLOWS)
        env.keys([tree.rule(flow) for flow in FLOWS], rate=0.5)
        await bench.wait(300)
        await env.drain()
        await env.check_final_stamp()
        bench.check(not problems, f"{len(problems)} registers wrong after a reset: " + "; ".join(problems[:12]))
