import ast

import yaml
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

OPCODES = list(range(0x09)) + ["other"]
STATUSES = [0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x11, 0x12]
CAUSES = [0, 1, 2, 3]
STALLS = [1, 7, 200]
LANES = [0, 1]
OUTPUTS = ["free", "one_stalled", "both_stalled"]
BATCHES = [1, 2, "between", "largest", "too_long"]
FULL_STATES = ["token_fifo", "mask_fifo", "cpl_buffer", "cpl_ring", "export_ring", "read_entries",
               "result_credits"]
ECC_TABLES = ["root", "node", "leaf", "overflow", "counter"]
ECC_CLASSES = ["single", "double"]
ECC_FINDERS = ["lookup", "scrub", "read_back", "statistics"]
LEVEL_LEAF = 12
LEVEL_COUNTER = 13
LEVEL_OVERFLOW = 15
PROFILES = [0, 1, 2, 3]
RESULT_KINDS = ["hit", "miss", "error", "conflict"]

# bins left out of the cover points, with the reason that each cannot be reached in this build
EXCLUDED = {
    "top.command.status": {
        0x06: "BAD_SLOT, the slot field is no wider than the eight slots of a leaf row",
        0x0F: "BAD_LANE, the lane field of a READ is no wider than the two lanes",
        0x10: "NOT_SUPPORTED, the complete block never returns it",
    },
    "top.ecc.found": {
        "('counter', 'single', 'lookup')": "a lookup reads no counter row, the statistics unit finds its errors",
        "('counter', 'double', 'lookup')": "a lookup reads no counter row, the statistics unit finds its errors",
        "('counter', 'single', 'scrub')": "the scrubber walks the lookup tables and never a counter bank",
        "('counter', 'double', 'scrub')": "the scrubber walks the lookup tables and never a counter bank",
        "('root', 'single', 'statistics')": "the statistics unit logs counter rows only",
        "('root', 'double', 'statistics')": "the statistics unit logs counter rows only",
        "('node', 'single', 'statistics')": "the statistics unit logs counter rows only",
        "('node', 'double', 'statistics')": "the statistics unit logs counter rows only",
        "('leaf', 'single', 'statistics')": "the statistics unit logs counter rows only",
        "('leaf', 'double', 'statistics')": "the statistics unit logs counter rows only",
        "('overflow', 'single', 'statistics')": "the statistics unit logs counter rows only",
        "('overflow', 'double', 'statistics')": "the statistics unit logs counter rows only",
    },
}


def _opcode_bin(opcode):
    return opcode if opcode <= 0x08 else "other"


# results and commands

@CoverPoint("top.result.status", xf=lambda res, latency, clear: res.status, bins=[0, 1, 2])
@CoverPoint("top.result.cause", xf=lambda res, latency, clear: res.cause, bins=CAUSES)
@CoverPoint("top.result.latency_checked", xf=lambda res, latency, clear: clear, bins=[True, False])
def sample_result(res, latency, clear):
    pass


@CoverPoint("top.lane.lane", xf=lambda lane, status, cause: lane, bins=LANES)
@CoverPoint("top.lane.status", xf=lambda lane, status, cause: status, bins=[0, 1, 2])
@CoverPoint("top.lane.cause", xf=lambda lane, status, cause: cause, bins=CAUSES)
@CoverCross("top.lane.status_by_lane", items=["top.lane.lane", "top.lane.status"])
@CoverCross("top.lane.cause_by_lane", items=["top.lane.lane", "top.lane.cause"])
def sample_lane_result(lane, status, cause):
    pass


def result_kind(status, cause):
    if status == 2:
        return "conflict" if cause == 2 else "error"
    return "hit" if status == 1 else "miss"


# key profiles

@CoverPoint("top.profile.lane", xf=lambda lane, profile, kind: lane, bins=LANES)
@CoverPoint("top.profile.profile", xf=lambda lane, profile, kind: profile, bins=PROFILES)
@CoverPoint("top.profile.kind", xf=lambda lane, profile, kind: kind, bins=RESULT_KINDS)
@CoverCross("top.profile.kind_by_lane", items=["top.profile.lane", "top.profile.profile", "top.profile.kind"])
def sample_profile_result(lane, profile, kind):
    pass


@CoverPoint("top.profile.overflow_lane", xf=lambda lane, profile: lane, bins=LANES)
@CoverPoint("top.profile.overflow_profile", xf=lambda lane, profile: profile, bins=PROFILES)
@CoverCross("top.profile.overflow_hit", items=["top.profile.overflow_lane", "top.profile.overflow_profile"])
def sample_profile_overflow(lane, profile):
    pass


@CoverPoint("top.command.opcode", xf=lambda opcode, status: _opcode_bin(opcode), bins=OPCODES)
@CoverPoint("top.command.status", xf=lambda opcode, status: status, bins=STATUSES)
def sample_command(opcode, status):
    pass


@CoverPoint("top.command.op", xf=lambda opcode, outputs: _opcode_bin(opcode), bins=OPCODES)
@CoverPoint("top.command.outputs", xf=lambda opcode, outputs: outputs, bins=OUTPUTS)
@CoverCross("top.command.opcode_by_outputs", items=["top.command.op", "top.command.outputs"])
def sample_command_outputs(opcode, outputs):
    pass


@CoverPoint("top.batch.lane", xf=lambda lane, length: lane, bins=LANES)
@CoverPoint("top.batch.length", xf=lambda lane, length: length, bins=BATCHES)
@CoverCross("top.batch.length_by_lane", items=["top.batch.lane", "top.batch.length"])
def sample_batch(lane, length):
    pass


@CoverPoint("top.output.stall", xf=lambda length: length, bins=STALLS)
def sample_stall(length):
    pass


@CoverPoint("top.reset.phase", xf=lambda phase: phase,
            bins=["traffic", "first_cycle_key", "first_cycle_cmd", "first_cycle_reg"])
def sample_reset(phase):
    pass


@CoverPoint("top.fence.outputs", xf=lambda outputs: outputs, bins=OUTPUTS)
def sample_fence(outputs):
    pass


# full queues, credits and rings

@CoverPoint("top.full.state", xf=lambda state: state, bins=FULL_STATES)
def sample_full(state):
    pass


# memory protection, where the export names a cross bin by the text of its tuple and the exclusions use
# the same text

@CoverPoint("top.ecc.table", xf=lambda table, found, finder: table, bins=ECC_TABLES)
@CoverPoint("top.ecc.class", xf=lambda table, found, finder: found, bins=ECC_CLASSES)
@CoverPoint("top.ecc.finder", xf=lambda table, found, finder: finder, bins=ECC_FINDERS)
@CoverCross("top.ecc.found", items=["top.ecc.table", "top.ecc.class", "top.ecc.finder"],
            ign_bins=[ast.literal_eval(name) for name in EXCLUDED["top.ecc.found"]])
def sample_ecc(table, found, finder):
    pass


def ecc_location(location):
    """Table, class and finder of an error log location word."""
    source = location & 3
    level = (location >> 8) & 0xF
    if level == LEVEL_OVERFLOW:
        table = "overflow"
    elif level == LEVEL_COUNTER:
        table = "counter"
    elif level == LEVEL_LEAF:
        table = "leaf"
    elif level == 0:
        table = "root"
    else:
        table = "node"
    found = "double" if (location >> 2) & 1 else "single"
    return table, found, ECC_FINDERS[source]


@CoverPoint("top.scrub.outcome", xf=lambda outcome: outcome, bins=["corrected", "cancelled", "marked_bad"])
def sample_scrub(outcome):
    pass


@CoverPoint("top.maint.kind", xf=lambda kind, parity: kind, bins=["scrub", "gap"])
@CoverPoint("top.maint.parity", xf=lambda kind, parity: parity, bins=[0, 1])
@CoverCross("top.maint.grant", items=["top.maint.kind", "top.maint.parity"])
def sample_grant(kind, parity):
    pass


@CoverPoint("top.elog.state", xf=lambda state: state, bins=["full", "dropped", "count_saturated"])
def sample_elog(state):
    pass


@CoverPoint("top.irq.bit", xf=lambda bit: bit, bins=list(range(7)))
def sample_irq(bit):
    pass


@CoverPoint("top.export.record", xf=lambda kind: kind, bins=["counts", "error"])
def sample_record(kind):
    pass


# corner cases of the requirements

@CoverPoint("top.move.double_hit", xf=lambda indices: indices, bins=["one_index", "two_indices"])
def sample_double_hit(indices):
    pass


@CoverPoint("top.map.swap_in_flight", xf=lambda lane: lane, bins=LANES)
def sample_swap(lane):
    pass


@CoverPoint("top.leaf.split_under_keys", xf=lambda lane: lane, bins=LANES)
def sample_split(lane):
    pass


@CoverPoint("top.flush.meets_sweep", xf=lambda met: met, bins=[True])
def sample_flush_sweep(met):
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
