from bisect import bisect_left, bisect_right
from collections import deque

from dv.model.formats import Result

STATUS_HIT = 1
STATUS_NAMES = {0: "miss", 1: "hit", 2: "error", 3: "never"}


# A key accepted in cycle t can carry a stamp no higher than the tokens doorbelled before t, and no lower
# than the position of a fence whose completion the host had seen before t, plus one.
class TokenLedger:
    def __init__(self):
        self.cycles = []
        self.totals = []
        self.total = 0
        self.fence_cycles = []
        self.fence_floors = []

    def doorbell(self, cycle, tokens):
        self.total += tokens
        self.cycles.append(cycle)
        self.totals.append(self.total)

    def fence_done(self, cycle, position):
        self.fence_cycles.append(cycle)
        self.fence_floors.append(position + 1)

    def bound(self, cycle):
        index = bisect_right(self.cycles, cycle - 1)
        return self.totals[index - 1] if index else 0

    def floor(self, cycle):
        index = bisect_right(self.fence_cycles, cycle - 1)
        return self.fence_floors[index - 1] if index else 0

    def reset(self):
        self.cycles.clear()
        self.totals.clear()
        self.total = 0
        self.fence_cycles.clear()
        self.fence_floors.clear()


# Fences in ring order with their token positions and the cycles of their completion write. A result
# whose stamp is at or below a fence's position must be accepted before that fence's completion is
# written, so no key behind the next fence is admitted while a result ahead of the open one is waiting.
class FenceLog:
    def __init__(self, bench):
        self.bench = bench
        self.positions = []
        self.written = []
        self.checked_pairs = 0

    def reset(self):
        self.positions.clear()
        self.written.clear()

    def fence_written(self, position, cycle):
        if self.positions and position <= self.positions[-1]:
            self.bench.fail(f"fence at token {position} completed after the fence at token {self.positions[-1]}")
        self.positions.append(position)
        self.written.append(cycle)

    def check_result(self, lane, where, stamp, handshake):
        index = bisect_left(self.positions, stamp)
        if index < len(self.positions) and self.written[index] <= handshake:
            self.bench.fail(f"lane {lane} {where}: result at stamp {stamp} accepted in cycle {handshake}, "
                            f"after the completion of the fence at token {self.positions[index]} was written "
                            f"in cycle {self.written[index]}")

    # A key accepted in cycle t enters its lane in t+2, so a token ahead of it entered by t+1.
    def check_pairs(self, boards):
        for index, (first, second) in enumerate(zip(self.positions, self.positions[1:])):
            behind = [cycle for cycle in (board.first_accept_above(second) for board in boards) if cycle is not None]
            if not behind:
                continue
            last_ahead = max(board.last_handshake_at_or_below(first) for board in boards)
            if last_ahead >= min(behind) + 2:
                self.bench.fail(f"a key behind the fence at token {second} was accepted in cycle {min(behind)}, "
                                f"but a result ahead of the open fence at token {first} was accepted only in "
                                f"cycle {last_ahead}")
            self.checked_pairs += 1


class LatencyLog:
    def __init__(self):
        self.checked = 0
        self.stalled = 0
        self.values = {}

    def add(self, latency, checked):
        self.values[latency] = self.values.get(latency, 0) + 1
        if checked:
            self.checked += 1
        else:
            self.stalled += 1


# Order, tag, stamp and latency are checked as each result arrives. Answers are checked in batches,
# because the model answers many keys at one stamp far faster than one at a time.
class Scoreboard:
    batch = 128

    def __init__(self, bench, lane, latency, oracle, ledger, monitor=None, coverage=None, fences=None):
        self.bench = bench
        self.lane = lane
        self.latency = latency
        self.oracle = oracle
        self.ledger = ledger
        self.monitor = monitor
        self.coverage = coverage
        self.expected = deque()
        self.unchecked = []
        self.last_stamp = 0
        self.results = 0
        self.answers = {0: 0, 1: 0, 2: 0}
        self.causes = {}
        self.latencies = LatencyLog()
        self.last_result = None
        self.stamps = []
        self.fences = fences
        # accepted cycle, handshake cycle and stamp of every result since reset, for the fence checks
        self.accepted_log = []
        self.handshake_log = []
        self.stamp_log = []
        # a test that sets this to a list gets every result for checks of its own
        self.kept = None

    def fail(self, message):
        self.bench.fail(f"lane {self.lane} scoreboard: {message}")

    def expect(self, record):
        self.expected.append(record)

    # keys in flight are lost to a reset
    def flush(self):
        self.check_answers()
        self.expected.clear()
        self.last_stamp = 0
        self.accepted_log.clear()
        self.handshake_log.clear()
        self.stamp_log.clear()

    def last_handshake_at_or_below(self, stamp):
        index = bisect_right(self.stamp_log, stamp)
        return self.handshake_log[index - 1] if index else -1

    def first_accept_above(self, stamp):
        index = bisect_right(self.stamp_log, stamp)
        return self.accepted_log[index] if index < len(self.accepted_log) else None

    @property
    def outstanding(self):
        return len(self.expected)

    def result(self, word, first_cycle, handshake_cycle):
        if not self.expected:
            self.fail(f"result {word:#x} with no key outstanding")
        record = self.expected.popleft()
        res = Result.unpack(word)
        where = f"key tag {record.tag:#06x} accepted in cycle {record.accepted}"
        if res.status == 3:
            self.fail(f"{where}: status 3 is never returned")
        if res.pad:
            self.fail(f"{where}: bits [7:6] are {res.pad}")
        if res.tag != record.tag:
            self.fail(f"{where}: result tag {res.tag:#06x}, results out of order or lost")

        if res.stamp < self.last_stamp:
            self.fail(f"{where}: stamp {res.stamp} below the previous stamp {self.last_stamp}")
        bound = self.ledger.bound(record.accepted)
        if res.stamp > bound:
            self.fail(f"{where}: stamp {res.stamp} but only {bound} tokens were doorbelled")
        floor = self.ledger.floor(record.accepted)
        if res.stamp < floor:
            self.fail(f"{where}: stamp {res.stamp}, but a fence at token {floor - 1} had completed before")
        if self.fences is not None:
            self.fences.check_result(self.lane, where, res.stamp, handshake_cycle)
        self.last_stamp = res.stamp
        self.accepted_log.append(record.accepted)
        self.handshake_log.append(handshake_cycle)
        self.stamp_log.append(res.stamp)

        latency = first_cycle - record.accepted
        clear = self.monitor is None or not self.monitor.stalled_between(
            record.accepted, record.accepted + self.latency)
        self.latencies.add(latency, clear)
        if clear and latency != self.latency:
            self.fail(f"{where}: latency {latency}, fixed latency is {self.latency}")
        if latency < self.latency:
            self.fail(f"{where}: latency {latency} below the fixed latency {self.latency}")

        self.results += 1
        self.answers[res.status] = self.answers.get(res.status, 0) + 1
        self.causes[res.cause] = self.causes.get(res.cause, 0) + 1
        self.last_result = (record, res, first_cycle)
        self.stamps.append((first_cycle, res.stamp))
        if self.coverage is not None:
            self.coverage.result(res, latency, clear)
        self.unchecked.append((record, res))
        if self.kept is not None:
            self.kept.append((record, res))
        if len(self.unchecked) >= self.batch:
            self.check_answers()

    def check_answers(self):
        if not self.unchecked:
            return
        pending, self.unchecked = self.unchecked, []
        expects = self.oracle.expects([record.key for record, _ in pending],
                                      [res.stamp for _, res in pending], self.lane)
        if self.coverage is not None:
            self.coverage.answers(pending, expects)
        for (record, res), expect in zip(pending, expects):
            want = expect.verdict()
            if res.verdict() != tuple(want):
                detail = self.oracle.explain(record.key, res.stamp, self.lane)
                self.fail(f"key tag {record.tag:#06x} accepted in cycle {record.accepted}: "
                          f"{record.key} at stamp {res.stamp} gave (status, cause, flow) "
                          f"{res.verdict()}, expected {tuple(want)} ({detail})")
            if res.status != STATUS_HIT and res.flow:
                self.fail(f"key tag {record.tag:#06x}: flow {res.flow:#x} on a {STATUS_NAMES[res.status]}")
