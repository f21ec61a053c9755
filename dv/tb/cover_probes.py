import re
from bisect import bisect_left

from cocotb.handle import HierarchyArrayObject, HierarchyObject

from dv.model import regs as regmap
from dv.model.commands import CmdStatus, Opcode
from dv.model.formats import NodeKind

from . import coverage_points as points
from .bench import Agent, Port

ELOG_STATUS = 0x200
ELOG_LOC = 0x208
ELOG_COUNT = 0x20C
LOG_ENTRIES = 16
COUNT_MAX = 0xFFFF
SOURCE_SCRUB = 1

# internal units, told apart by the names of their ports
SIGNATURES = {
    "token_fifo": ("push_token", "commit", "rollback", "push_ready"),
    "mask_fifo": ("push_mask", "commit", "rollback", "push_ready"),
    "cpl": ("cpl_credit", "barrier_done", "cpl_ready"),
    "read_back": ("read_req_ready", "read_done_tag", "counter_read_valid"),
    "admit": ("gap_grant", "scrub_ready", "phase_o", "tok_pop"),
    "lane": ("scrub_corrected", "stats_op_o", "live_mask_o"),
    "regs": ("lane_events_i", "cmd_doorbell", "elog_pop"),
    "err_log": ("event_loc", "corrected", "status_o", "pop"),
    "stats": ("stats_op_i", "sweep_req_ready", "flush_gap_bank", "counter_read"),
}

# bins hit in this process, whose probes are no longer read
_seen = set()
_units = {}


def find_units(dut, depth=3):
    if "found" in _units:
        return _units["found"]
    found = {name: {} for name in SIGNATURES}
    level = [(dut, "")]
    for _ in range(depth):
        below = []
        for handle, path in level:
            for child in handle:
                if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                    continue
                name = f"{path}.{child._name}"
                if isinstance(child, HierarchyObject):
                    for unit, ports in SIGNATURES.items():
                        if all(hasattr(child, port) for port in ports):
                            lane = re.search(r"\[(\d+)\]", name)
                            found[unit][int(lane.group(1)) if lane else 0] = child
                below.append((child, name))
        level = below
    _units["found"] = found
    return found


def outputs_state(monitors, start, end):
    stalled = sum(monitor.stalled_between(start, end) for monitor in monitors)
    return points.OUTPUTS[stalled]


# Samples what the top-level bench sees: the full states and maintenance grants from the ports of internal
# units, and the rest from the host side, the results and the model once a test has run.
class CoverProbes(Agent):
    def __init__(self, env):
        super().__init__(env.bench)
        self.env = env
        self.cfg = env.cfg
        self.probes = []
        self.lane_state = [None, None]
        self.batches = [[], []]
        self.submits = []
        units = find_units(env.dut)
        self.units = units
        for lane in (0, 1):
            self._level("token_fifo", units["token_fifo"].get(lane), "push_ready", 0)
            self._level("mask_fifo", units["mask_fifo"].get(lane), "push_ready", 0)
        self._level("read_entries", units["read_back"].get(0), "read_req_ready", 0)
        cpl = units["cpl"].get(0)
        self.cpl_credit = Port(cpl.cpl_credit) if cpl is not None else None
        self.admits = []
        for lane, admit in sorted(units["admit"].items()):
            self.admits.append({name: Port(getattr(admit, name))
                                for name in ("scrub_valid", "scrub_ready", "gap_req", "gap_grant", "gap_bank",
                                             "phase_o")})
        lanes = [lane for _, lane in sorted(units["lane"].items())]
        self.corrected = [Port(lane.scrub_corrected) for lane in lanes]
        self.scrub_events = [(Port(lane.scrub_event_valid), Port(lane.scrub_event_loc)) for lane in lanes]
        self.finding = [None] * len(lanes)
        self.missing = [name for name, lanes in units.items() if not lanes]

    def _level(self, state, unit, name, level):
        if unit is not None:
            self.probes.append((state, Port(getattr(unit, name)), level))

    # per cycle

    def sample(self):
        bench = self.bench
        if bench.held_in_reset:
            return
        for state, port, level in self.probes:
            if state not in _seen and port.get() == level:
                self._full(state)
        env = self.env
        ring = env.ring
        if ring.enabled and (ring.cpl_write_index + 1) % ring.cpl_size == ring.cpl_head_reg:
            self._full("cpl_ring")
        elif "cpl_buffer" not in _seen and self.cpl_credit is not None and ring.enabled \
                and self.cpl_credit.get() == 0:
            self._full("cpl_buffer")
        export = getattr(env, "export", None)
        if export is not None and export.enabled and export.full:
            self._full("export_ring")
        if "result_credits" not in _seen:
            if any(board.outstanding >= self.cfg.latency + 1 for board in env.scoreboards):
                self._full("result_credits")
        if len(_seen & {"grant_scrub_0", "grant_scrub_1", "grant_gap_0", "grant_gap_1"}) < 4:
            for ports in self.admits:
                if ports["scrub_valid"].get() and ports["scrub_ready"].get():
                    self._grant("scrub", ports["phase_o"].get())
                if ports["gap_req"].get() and ports["gap_grant"].get():
                    self._grant("gap", ports["gap_bank"].get())
        if "scrub_cancelled" not in _seen or "scrub_corrected" not in _seen:
            self._scrubs()

    # A scrub that found a correctable tree row and gave no correction within the time of a scrub write
    # was cancelled by a token to that row.
    def _scrubs(self):
        limit = 4 * self.cfg.latency + 32
        for lane, (port, (valid, location)) in enumerate(zip(self.corrected, self.scrub_events)):
            if port.get():
                self.finding[lane] = None
                _seen.add("scrub_corrected")
                points.sample_scrub("corrected")
            if valid.get():
                word = location.get()
                tree_row = (word >> 8) & 0xF != points.LEVEL_OVERFLOW
                if tree_row and not (word >> 2) & 1 and self.finding[lane] is None:
                    self.finding[lane] = self.cycle
            if self.finding[lane] is not None and self.cycle - self.finding[lane] > limit:
                self.finding[lane] = None
                _seen.add("scrub_cancelled")
                points.sample_scrub("cancelled")

    def _full(self, state):
        _seen.add(state)
        points.sample_full(state)

    def _grant(self, kind, parity):
        _seen.add(f"grant_{kind}_{parity}")
        points.sample_grant(kind, parity)

    # commands

    def submitted(self, entry, completions, positions):
        tokens = [position for position in positions if position is not None]
        statuses = [completion.status for completion in completions]
        if CmdStatus.BATCH_TOO_LONG in statuses:
            for lane in (0, 1):
                self.batches[lane].append((self.env.host.tokens, "too_long"))
        elif tokens and all(status == CmdStatus.OK for status in statuses):
            count = len(tokens)
            if count == self.cfg.max_batch:
                length = "largest"
            elif count <= 2:
                length = count
            else:
                length = "between"
            for lane in (0, 1):
                self.batches[lane].append((tokens[-1] + 1, length))

    def completed(self, command):
        end = command.written if command.written >= 0 else self.bench.cycle
        points.sample_command_outputs(command.opcode, outputs_state(self.env.monitors, command.submitted, end))

    # results

    def result(self, lane, record, res):
        points.sample_lane_result(lane, res.status, res.cause)
        points.sample_profile_result(lane, record.profile, points.result_kind(res.status, res.cause))
        if res.status == 2 and res.cause == 2:
            points.sample_double_hit("two_indices")
        pending = self.batches[lane]
        while pending and pending[0][0] <= res.stamp:
            points.sample_batch(lane, pending.pop(0)[1])
        previous = self.lane_state[lane]
        self.lane_state[lane] = (res.stamp, record.accepted, res.status)
        if previous is None or previous[0] >= res.stamp:
            return
        stamp, accepted, status = previous
        tokens = self.env.host.model.tokens[stamp:res.stamp]
        adjacent = record.accepted - accepted <= len(tokens) + 1
        if not adjacent:
            return
        if any(token.op == Opcode.MAP_WR for token in tokens):
            points.sample_swap(lane)
        split = any(token.op == Opcode.NODE_WR and token.node is not None
                    and token.node.kind == NodeKind.SPLIT_LEAF for token in tokens)
        if split and status == 1 and res.status == 1 and self._keys_every_cycle(lane, accepted, 4):
            points.sample_split(lane)

    def _keys_every_cycle(self, lane, last, cycles):
        log = self.env.scoreboards[lane].accepted_log
        index = bisect_left(log, last - cycles)
        return len([cycle for cycle in log[index:] if cycle <= last]) >= cycles + 1

    def answers(self, pending, expects):
        for (record, res), expect in zip(pending, expects):
            if res.status == 1 and expect.matches >= 2:
                points.sample_double_hit("one_index")
            if res.status == 1 and res.flow in expect.overflow:
                points.sample_profile_overflow(record.lane, record.profile)

    def on_reset(self):
        self.finding = [None] * len(self.finding)
        self.lane_state = [None, None]
        self.batches = [[], []]

    # once a test has run

    def finish(self):
        for access in self.env.regs.log:
            if access.write or access.resp < 0:
                continue
            if access.addr == ELOG_LOC and access.data:
                points.sample_ecc(*points.ecc_location(access.data))
                if access.data & 3 == SOURCE_SCRUB and (access.data >> 2) & 1 \
                        and (access.data >> 8) & 0xF == points.LEVEL_OVERFLOW:
                    points.sample_scrub("marked_bad")
            elif access.addr == ELOG_STATUS:
                if access.data & 0x1F == LOG_ENTRIES:
                    points.sample_elog("full")
                if access.data >> 16:
                    points.sample_elog("dropped")
            elif access.addr == ELOG_COUNT and access.data == COUNT_MAX:
                points.sample_elog("count_saturated")
            elif access.addr == regmap.IRQ_STATUS:
                for bit in range(7):
                    if access.data >> bit & 1:
                        points.sample_irq(bit)
        export = getattr(self.env, "export", None)
        if export is None:
            return
        for _, record in export.records:
            points.sample_record("error" if record.error else "counts")
        flows = getattr(self.env, "flush_flows", {})
        cycles = sorted((cycle, record.flow) for cycle, record in export.records)
        for command in self.env.ring.history:
            if command.opcode != Opcode.FLUSH or command.status != 0 or command.written < 0:
                continue
            flow = flows.get(command.cmd_id)
            index = bisect_left(cycles, (command.submitted, -1))
            if any(other == flow for cycle, other in cycles[index:] if cycle <= command.written):
                points.sample_flush_sweep(True)
