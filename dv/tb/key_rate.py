from bisect import bisect_left
from dataclasses import dataclass

import numpy as np

from .bench import Agent, Port
from .cover_probes import find_units


# Samples each lane's key handshake and result tready at the top's ports in every cycle of [start, end),
# and the token and maintenance grants at the ports of the lane's admission unit. Maintenance grants are
# read for the report only, because the admission unit may hand them out a cycle or two away from the
# key port.
class SlotRecorder(Agent):
    def __init__(self, env, start, end):
        super().__init__(env.bench)
        self.start = start
        self.end = end
        dut = env.dut
        admits = find_units(dut)["admit"]
        self.lanes = []
        for lane in (0, 1):
            ports = {
                "valid": Port(getattr(dut, f"s{lane}_key_tvalid")),
                "ready": Port(getattr(dut, f"s{lane}_key_tready")),
                "result_ready": Port(getattr(dut, f"m{lane}_res_tready")),
            }
            admit = admits.get(lane)
            if admit is not None:
                ports.update(token=Port(admit.tok_pop), scrub_valid=Port(admit.scrub_valid),
                             scrub_ready=Port(admit.scrub_ready), gap_grant=Port(admit.gap_grant))
            self.lanes.append(ports)
        self.samples = [{name: [] for name in list(ports) + ["reset"]} for ports in self.lanes]
        self.cycles = []
        env.bench.add(self)

    @property
    def done(self):
        return self.cycle >= self.end

    def sample(self):
        if not self.start <= self.cycle < self.end:
            return
        self.cycles.append(self.cycle)
        held = int(self.bench.held_in_reset)
        for ports, samples in zip(self.lanes, self.samples):
            for name, port in ports.items():
                samples[name].append(port.get())
            samples["reset"].append(held)

    def array(self, lane, name):
        return np.array(self.samples[lane][name], dtype=np.int64)

    def has_admit(self, lane):
        return "token" in self.samples[lane]


@dataclass
class Window:
    lane: int
    start: int
    end: int
    keys: int
    bound: int
    tokens: int = 0
    edge: int = 0
    maintenance: int = -1

    @property
    def cycles(self):
        return self.end - self.start

    @property
    def margin(self):
        return self.keys - self.bound

    @property
    def rate(self):
        return self.keys / self.cycles

    # slots that held neither a key nor a token, counted from the stamps between the window's first and
    # last key; the edge cycles before the first and after the last key are left out
    @property
    def other(self):
        return self.cycles - self.keys - self.tokens - self.edge

    def describe(self):
        text = (f"lane {self.lane} cycles {self.start} to {self.end - 1} ({self.cycles}): {self.keys} keys, "
                f"{self.rate:.4f} per cycle, bound {self.bound}, margin {self.margin:+d}, {self.tokens} tokens "
                f"by stamp, {self.other} slots neither key nor token, {self.edge} edge cycles")
        if self.maintenance >= 0:
            text += f", {self.maintenance} maintenance grants at the admission unit"
        return text


# Fewest keys that the specification allows in W cycles with keys offered in every cycle: tokens and
# maintenance take at most ceil(W/N) + B + 1 slots.
def key_bound(cycles, share, batch):
    return cycles - -(-cycles // share) - batch - 1


# Per lane, every window of a multiple of N cycles that lies inside the recorded span, each held to
# key_bound. Returns the span's own window, the span less its first sixth, long after any credit
# saved before the span is spent, the window of least margin, the windows checked and failing,
# the shortest failing window and the cycles in which no key was offered or the output was stalled.
def check_windows(recorder, lane, board, share, batch):
    valid = recorder.array(lane, "valid")
    ready = recorder.array(lane, "ready")
    accepted = valid & ready
    holes = np.flatnonzero((valid == 0) | (recorder.array(lane, "result_ready") == 0)
                           | (recorder.array(lane, "reset") == 1))
    span = len(accepted)
    prefix = np.concatenate(([0], np.cumsum(accepted)))
    first = recorder.cycles[0]

    worst = None
    checked = 0
    failing = 0
    shortest_failure = None
    for length in range(share, span + 1, share):
        counts = prefix[length:] - prefix[:-length]
        margins = counts - key_bound(length, share, batch)
        index = int(np.argmin(margins))
        checked += len(margins)
        failing += int(np.count_nonzero(margins < 0))
        if shortest_failure is None and margins[index] < 0:
            shortest_failure = (first + index, length)
        if worst is None or margins[index] < worst[0]:
            worst = (int(margins[index]), first + index, length)

    def window(start, length):
        offset = start - first
        keys = int(prefix[offset + length] - prefix[offset])
        result = Window(lane, start, start + length, keys, key_bound(length, share, batch))
        result.tokens, result.edge = stamp_tokens(board, start, start + length)
        if recorder.has_admit(lane):
            scrubs = recorder.array(lane, "scrub_valid") & recorder.array(lane, "scrub_ready")
            grants = scrubs + recorder.array(lane, "gap_grant")
            result.maintenance = int(grants[offset:offset + length].sum())
        return result

    whole = window(first, span - span % share)
    settle = span // 6 - span // 6 % share
    later = window(first + settle, whole.cycles - settle)
    tightest = window(worst[1], worst[2])
    failure = window(*shortest_failure) if shortest_failure else None
    return whole, later, tightest, checked, failing, failure, [recorder.cycles[index] for index in holes]


# Tokens between the first and the last key accepted in [start, end), from their stamps. A token takes a
# slot between the keys around it, so these are exact. The cycles before the first key and after the last
# one are returned apart, because their tokens may lie on either side of the window's edge.
def stamp_tokens(board, start, end):
    accepted = board.accepted_log
    low = bisect_left(accepted, start)
    high = bisect_left(accepted, end) - 1
    if high < low:
        return 0, end - start
    tokens = board.stamp_log[high] - board.stamp_log[low]
    return tokens, (accepted[low] - start) + (end - 1 - accepted[high])
