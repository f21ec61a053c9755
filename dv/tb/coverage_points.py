from cocotb_coverage.coverage import CoverPoint, coverage_db

OPCODES = list(range(0x09)) + ["other"]
# BAD_SLOT, BAD_LANE and the batch statuses cannot occur in this build
STATUSES = [0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x10]
STALLS = [1, 7, 200]


def _opcode_bin(opcode):
    return opcode if opcode <= 0x08 else "other"


@CoverPoint("top.result.status", xf=lambda res, latency, clear: res.status, bins=[0, 1, 2])
@CoverPoint("top.result.cause", xf=lambda res, latency, clear: res.cause, bins=[0, 1, 2])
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


def report(log, filename=None):
    coverage_db.report_coverage(log, bins=False)
    if filename:
        coverage_db.export_to_yaml(filename)
