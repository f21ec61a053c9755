import yaml
from cocotb_coverage.coverage import CoverPoint, coverage_db

OPCODES = list(range(0x09)) + ["other"]
STATUSES = [0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x11]
CAUSES = [0, 1, 2, 3]
STALLS = [1, 7, 200]

# bins left out of the cover points, with the reason that each cannot be reached in this build
EXCLUDED = {
    "top.command.status": {
        0x06: "BAD_SLOT, the slot field is no wider than the eight slots of a leaf row",
        0x0F: "BAD_LANE, the lane field of a READ is no wider than the two lanes",
        0x10: "NOT_SUPPORTED, the complete block never returns it",
        0x12: "COUNT_ERROR, only a counter row error planted through the macro models gives it, and the test "
              "that plants one reports the error in an export record",
    },
}


def _opcode_bin(opcode):
    return opcode if opcode <= 0x08 else "other"


@CoverPoint("top.result.status", xf=lambda res, latency, clear: res.status, bins=[0, 1, 2])
@CoverPoint("top.result.cause", xf=lambda res, latency, clear: res.cause, bins=CAUSES)
@CoverPoint("top.result.latency_checked", xf=lambda res, latency, clear: clear, bins=[True, False])
def sample_result(res, latency, clear):
    pass


@CoverPoint("top.command.opcode", xf=lambda opcode, status: _opcode_bin(opcode), bins=OPCODES)
@CoverPoint("top.command.status", xf=lambda opcode, status: status, bins=STATUSES)
def sample_command(opcode, status):
    pass


@CoverPoint("top.output.stall", xf=lambda length: length, bins=STALLS)
def sample_stall(length):
    pass


@CoverPoint("top.reset.phase", xf=lambda phase: phase,
            bins=["traffic", "first_cycle_key", "first_cycle_cmd", "first_cycle_reg"])
def sample_reset(phase):
    pass


@CoverPoint("top.fence.outputs", xf=lambda outputs: outputs, bins=["stalled", "free"])
def sample_fence(outputs):
    pass


def report(log, filename=None):
    coverage_db.report_coverage(log, bins=False)
    if filename:
        coverage_db.export_to_yaml(filename)
        with open(filename) as stream:
            data = yaml.safe_load(stream) or {}
        data["excluded"] = EXCLUDED
        with open(filename, "w") as stream:
            yaml.safe_dump(data, stream, sort_keys=False)
