from dv.model import regs as regmap
from dv.model.host_writes import COMPLETION, READ_DATA, RECORD, HostWriteModel, RingImage
from dv.model.stats import RECORD_BYTES

from .axil import RegAccess
from .export_ring import AXI_ID_READ
from .ext_env import ExtEnv, ExtTest
from .host_mem import RESP_SLVERR
from .reg_probes import LevelTrace
from .ring import CPL_BYTES

IRQ_SLACK = 2
QUIET = 8

REGISTERS = {
    "irq_status": regmap.IRQ_STATUS,
    "irq_enable": regmap.IRQ_ENABLE,
    "cmd_count": regmap.CMD_COUNT,
    "cmd_errors": regmap.CMD_ERRORS,
    "cpl_wr_errors": regmap.CPL_WR_ERRORS,
    "exp_wr_errors": regmap.EXP_WR_ERRORS,
    "read_wr_errors": regmap.READ_WR_ERRORS,
    "cpl_wr_err_index": regmap.CPL_WR_ERR_INDEX,
    "exp_wr_err_flow": regmap.EXP_WR_ERR_FLOW,
    "cpl_tail": regmap.CPL_TAIL,
    "exp_tail": regmap.EXP_TAIL,
}
CAPTURES = {"cpl_wr_err_index": regmap.IRQ_CPL_WRITE_ERROR, "exp_wr_err_flow": regmap.IRQ_EXP_WRITE_ERROR}


# a rule that fails the completion of the next command submitted, found by its place in ring order
def fail_next_completion(env, resp=RESP_SLVERR):
    ring = env.ring
    index = len(ring.history) % ring.cpl_size
    addr = ring.cpl_base + index * CPL_BYTES
    return env.mem.fail_writes(low=addr, high=addr + CPL_BYTES, count=1, resp=resp)


def level_at(changes, cycle):
    level = 0
    for changed, value in changes:
        if changed > cycle:
            break
        level = value
    return level


def irq_problems(expected, seen, first, last, slack=IRQ_SLACK):
    """Spans of cycles in which `irq` differs from the model, outside `slack` cycles of a due change."""
    points = sorted({cycle for cycle, _ in expected + seen if first < cycle < last} | {first, last})
    due = [cycle for cycle, _ in expected]
    out = []
    for start, end in zip(points, points[1:]):
        want, got = level_at(expected, start), level_at(seen, start)
        if want == got:
            continue
        if any(cycle - slack <= start and end <= cycle + slack + 1 for cycle in due):
            continue
        out.append(f"irq {got} in cycles {start} to {end - 1}, the model gives {want}")
    return out


# Replays every write response of the AXI4 master and every write to IRQ_STATUS and IRQ_ENABLE through the
# host write model, and compares the registers and the irq output with it.
class WriteErrorEnv(ExtEnv):
    def build_phase(self):
        super().build_phase()
        self.irq_trace = self.bench.add(LevelTrace(self.bench, self.dut.irq))
        self.read_responses = []
        self.mem.response_hooks.append(self._read_response)
        self.register_checks = 0

    def _read_response(self, awid, addr, resp, cycle):
        if awid == AXI_ID_READ:
            self.read_responses.append((cycle, resp >> 1 & 1))

    def host_model(self):
        model = HostWriteModel(self.ring.cpl_size, self.export.size)
        for expected in self.ring.history:
            if expected.response >= 0:
                model.response(expected.response, COMPLETION, expected.write_failed, expected.status != 0,
                               expected.index)
        for write in self.export.writes:
            if write.response >= 0:
                model.response(write.response, RECORD, write.failed, index=write.record.flow)
        for cycle, error in self.read_responses:
            model.response(cycle, READ_DATA, error)
        for access in self.regs.log:
            if not access.write or access.resp != 0:
                continue
            accepted = max(access.addr_done, access.data_done)
            if access.addr & ~3 == regmap.IRQ_STATUS:
                model.clear(accepted, access.data, access.strb)
            elif access.addr & ~3 == regmap.IRQ_ENABLE:
                model.enable(accepted, access.data, access.strb)
        return model

    def last_response(self):
        cycles = [expected.response for expected in self.ring.history]
        cycles += [write.response for write in self.export.writes]
        cycles += [cycle for cycle, _ in self.read_responses]
        return max(cycles, default=-1)

    async def check_registers(self, what, tries=6):
        """Reads the registers in a span with no write response near it and compares them with the model."""
        for _ in range(tries):
            accesses = [self.regs.post(RegAccess(False, offset)) for offset in REGISTERS.values()]
            for access in accesses:
                await access.done.wait()
            first = min(access.issued for access in accesses)
            if self.bench.cycle - self.last_response() > self.bench.cycle - first + QUIET:
                break
            await self.bench.wait(QUIET)
        else:
            self.bench.fail(f"{what}: no quiet span to read the registers in")
        state = self.host_model().state(first)
        problems = []
        for (name, offset), access in zip(REGISTERS.items(), accesses):
            if name in CAPTURES and not state.capture_known(CAPTURES[name]):
                continue
            want = getattr(state, name)
            if access.data != want:
                problems.append(f"{regmap.BY_OFFSET[offset].name} reads {access.data:#x}, the model gives {want:#x}")
        problems += self.irq_problems()
        self.register_checks += 1
        if problems:
            self.bench.fail(f"{what}: " + "; ".join(problems[:10]))
        return state

    def irq_problems(self):
        return irq_problems(self.host_model().irq_changes(), self.irq_trace.changes, self.bench.release_cycle + 2,
                            self.bench.cycle - IRQ_SLACK - 1)

    # host memory of both rings against the writes that received a good response
    def check_ring_memory(self):
        problems = []
        image = RingImage(self.ring.cpl_size, CPL_BYTES)
        for expected in self.ring.history:
            if expected.written >= 0:
                image.write(expected.index, expected.sent, expected.write_failed)
            if expected.phase_written >= 0:
                image.set_phase(expected.index, expected.phase_written)
        for index in range(self.ring.cpl_size):
            got = bytes(self.mem.read(self.ring.cpl_base + index * CPL_BYTES, CPL_BYTES))
            if got != image.expected(index):
                problems.append(f"completion entry {index} holds {got.hex()}, expected {image.expected(index).hex()}")
        image = RingImage(self.export.size, RECORD_BYTES)
        for write in self.export.writes:
            image.write(write.index, write.record.to_bytes(), write.failed)
            if write.phase_written >= 0:
                image.set_phase(write.index, write.phase_written)
        for index in range(self.export.size):
            got = bytes(self.mem.read(self.export.base + index * RECORD_BYTES, RECORD_BYTES))
            if got != image.expected(index):
                problems.append(f"export entry {index} holds {got.hex()}, expected {image.expected(index).hex()}")
        if problems:
            self.bench.fail(f"{len(problems)} ring entries wrong in host memory: " + "; ".join(problems[:6]))


class WriteErrorTest(ExtTest):
    def build_phase(self):
        self.env = WriteErrorEnv("env", self)
