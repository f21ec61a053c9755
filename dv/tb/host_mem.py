import random
from collections import deque
from dataclasses import dataclass, field

from cocotbext.axi.sparse_memory import SparseMemory

from .bench import Agent, Port

DATA_BYTES = 32
BURST_INCR = 1
FETCH_BOUNDARY = 512
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class ReadBurst:
    arid: int
    addr: int
    beats: int
    size: int
    due: int
    sent: int = 0


@dataclass
class WriteBurst:
    awid: int
    addr: int
    beats: int
    size: int
    accepted: int


# Write bursts that a rule answers with an error response: those whose first address lies in [low, high)
# and whose ID is `awid` (any ID when None). The first `skip` matches pass, then one match in `every` fails
# until `count` have failed (no limit when None).
@dataclass
class WriteErrorRule:
    low: int = 0
    high: int = 1 << 64
    awid: object = None
    count: object = None
    skip: int = 0
    every: int = 1
    resp: int = RESP_SLVERR
    matched: int = 0
    failed: list = field(default_factory=list)

    @property
    def spent(self):
        return self.count is not None and len(self.failed) >= self.count

    def take(self, burst):
        if self.spent or not self.low <= burst.addr < self.high or self.awid not in (None, burst.awid):
            return None
        self.matched += 1
        if self.matched <= self.skip or (self.matched - self.skip - 1) % self.every:
            return None
        self.failed.append(burst)
        return self.resp


# Reads return in request order `read_latency` cycles after the address (an int or a (low, high) range),
# with no limit on bursts in flight, so the fetch engine sees a deep pipelined memory.
class HostMemory(Agent):
    def __init__(self, bench, seed=1, read_latency=32, write_latency=8,
                 ar_ready=1.0, aw_ready=1.0, w_ready=1.0, r_gap=0.0):
        super().__init__(bench)
        dut = bench.dut
        self.mem = SparseMemory(2 ** 64)
        self.rng = random.Random(seed)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.ar_ready_p = ar_ready
        self.aw_ready_p = aw_ready
        self.w_ready_p = w_ready
        self.r_gap = r_gap
        # with this set AWREADY rises only once write data waits, as some interconnects do
        self.aw_after_w = False
        self.aw_stalls = 0
        # with this set WREADY stays low for this many cycles whenever write data follows a cycle without it
        self.w_hold = 0
        self.w_holds = 0
        self.read_checks = []
        self.write_hooks = []
        self.ar_cycles = []
        self.error_beats = set()
        self.error_beats_sent = 0
        # bursts whose first address is named here are answered with SLVERR, as are those of the rules
        self.write_errors = set()
        self.error_rules = []
        # response of the burst that the write hooks are handed; data answered with an error is not stored
        self.write_response = RESP_OKAY
        self.failed_writes = []
        self.burst_hooks = []
        self.response_hooks = []
        # write address cycle of the burst that the write hooks are handed
        self.write_issued = -1
        # Write data reaches memory with the write response, the latest that AXI4 allows, so that an
        # entry read while its write is in flight still shows its old contents.
        self.land_at_response = True

        def port(name):
            return Port(getattr(dut, f"m_axi_{name}"))

        self.ar = {n: port(f"ar{n}") for n in ("id", "addr", "len", "size", "burst", "valid", "ready")}
        self.r = {n: port(f"r{n}") for n in ("id", "data", "resp", "last", "valid", "ready")}
        self.aw = {n: port(f"aw{n}") for n in ("id", "addr", "len", "size", "burst", "valid", "ready")}
        self.w = {n: port(f"w{n}") for n in ("data", "strb", "last", "valid", "ready")}
        self.b = {n: port(f"b{n}") for n in ("id", "resp", "valid", "ready")}
        self._idle_outputs()
        self._clear()

    def _idle_outputs(self):
        for port in (self.ar["ready"], self.aw["ready"], self.w["ready"], self.r["valid"], self.b["valid"]):
            port.set(0)
        for port in (self.r["id"], self.r["data"], self.r["resp"], self.r["last"], self.b["id"], self.b["resp"]):
            port.set(0)

    def _clear(self):
        self.reads = deque()
        self.aw_queue = deque()
        self.w_beats = deque()
        self.b_queue = deque()
        self.drive_ar = self.drive_aw = self.drive_w = 0
        self.r_shown = None
        self.b_shown = None
        self.held = {}
        self.aw_accepted = 0
        self.w_bursts = 0
        self.w_offered = -1
        self.w_beat_count = 0
        self.w_seen = 0
        self.w_hold_left = 0
        self.ar_count = 0
        self.read_beats = 0
        self.write_count = 0

    def on_reset(self):
        # The host interconnect is reset with the block, so bursts in flight are abandoned.
        self._clear()
        self._idle_outputs()

    def _latency(self):
        if isinstance(self.read_latency, tuple):
            return self.rng.randint(*self.read_latency)
        return self.read_latency

    def _pick(self, probability):
        return 1 if probability >= 1.0 else int(self.rng.random() < probability)

    def drive(self):
        if self.bench.in_reset:
            self._idle_outputs()
            return
        self.drive_ar = self._pick(self.ar_ready_p)
        self.drive_aw = self._pick(self.aw_ready_p)
        if self.aw_after_w and not self._data_waiting():
            self.drive_aw = 0
        self.drive_w = self._pick(self.w_ready_p)
        if self.w_hold:
            if not self.w_seen and self.w["valid"].get():
                self.w_hold_left = self.w_hold
                self.w_holds += 1
            if self.w_hold_left:
                self.w_hold_left -= 1
                self.drive_w = 0
        self.ar["ready"].set(self.drive_ar)
        self.aw["ready"].set(self.drive_aw)
        self.w["ready"].set(self.drive_w)

        if self.r_shown is None and self.reads and self.reads[0].due <= self.cycle:
            if not self.r_gap or self.rng.random() >= self.r_gap:
                burst = self.reads[0]
                addr = (burst.addr + burst.sent * (1 << burst.size)) & ~(DATA_BYTES - 1)
                data = int.from_bytes(self.mem.read(addr, DATA_BYTES), "little")
                resp = RESP_SLVERR if addr in self.error_beats else RESP_OKAY
                self.r_shown = (burst.arid, data, int(burst.sent == burst.beats - 1), resp)
        if self.r_shown is not None:
            arid, data, last, resp = self.r_shown
            self.r["id"].set(arid)
            self.r["data"].set(data)
            self.r["resp"].set(resp)
            self.r["last"].set(last)
            self.r["valid"].set(1)
        else:
            self.r["valid"].set(0)

        if self.b_shown is None and self.b_queue and self.b_queue[0][1] <= self.cycle:
            self.b_shown = self.b_queue[0]
        if self.b_shown is not None:
            self.b["id"].set(self.b_shown[0])
            self.b["resp"].set(self.b_shown[2])
            self.b["valid"].set(1)
        else:
            self.b["valid"].set(0)

    def _data_waiting(self):
        return "w" in self.held or len(self.w_beats) > sum(burst.beats for burst in self.aw_queue)

    def _stable(self, channel, valid, fields):
        held = self.held.get(channel)
        if held is not None:
            if not valid:
                self.fail(f"{channel}valid dropped before {channel}ready")
            if held != fields:
                self.fail(f"{channel} payload changed while waiting for {channel}ready")

    def sample(self):
        if self.bench.held_in_reset:
            for name, group in (("ar", self.ar), ("aw", self.aw), ("w", self.w)):
                if group["valid"].get():
                    self.fail(f"{name}valid high in reset")
            if self.bench.in_reset:
                return

        # read address
        arvalid = self.ar["valid"].get()
        if arvalid or "ar" in self.held:
            fields = tuple(self.ar[n].get() for n in ("id", "addr", "len", "size", "burst")) if arvalid else None
            self._stable("ar", arvalid, fields)
            if arvalid and self.drive_ar:
                self.held.pop("ar", None)
                self._accept_read(*fields)
            elif arvalid:
                self.held["ar"] = fields

        # read data
        if self.r_shown is not None and self.r["ready"].get():
            burst = self.reads[0]
            burst.sent += 1
            self.read_beats += 1
            self.error_beats_sent += self.r_shown[3] != RESP_OKAY
            self.r_shown = None
            if burst.sent == burst.beats:
                self.reads.popleft()

        # write address
        wvalid = self.w["valid"].get()
        if wvalid and self.w_offered < 0:
            self.w_offered = self.cycle
        self.w_seen = wvalid
        awvalid = self.aw["valid"].get()
        if awvalid or "aw" in self.held:
            fields = tuple(self.aw[n].get() for n in ("id", "addr", "len", "size", "burst")) if awvalid else None
            self._stable("aw", awvalid, fields)
            if awvalid and self.w_bursts + (self.w_offered >= 0) <= self.aw_accepted:
                self._early_address(fields)
            if awvalid and self.drive_aw:
                self.held.pop("aw", None)
                self.aw_accepted += 1
                self._accept_aw(*fields)
            elif awvalid:
                self.held["aw"] = fields
                self.aw_stalls += 1

        # write data
        if wvalid or "w" in self.held:
            fields = tuple(self.w[n].get() for n in ("data", "strb", "last")) if wvalid else None
            self._stable("w", wvalid, fields)
            if wvalid and self.drive_w:
                self.held.pop("w", None)
                self.w_beats.append(fields)
                self.w_beat_count += 1
                if fields[2]:
                    self.w_bursts += 1
                    self.w_offered = -1
                    self.w_beat_count = 0
            elif wvalid:
                self.held["w"] = fields
        self._complete_writes()

        # write response
        if self.b_shown is not None and self.b["ready"].get():
            awid, _, resp, addr, stores = self.b_queue.popleft()
            self.b_shown = None
            for store in stores:
                self._store(*store)
            for hook in self.response_hooks:
                hook(awid, addr, resp, self.cycle)

    # The write channel carries one burst at a time, and the first wvalid of a burst comes no later than
    # its awvalid. Bursts are counted by address handshakes and by wlast.
    def _early_address(self, fields):
        awid, addr, length = fields[:3]
        burst = self.aw_accepted
        what = f"awvalid of write burst {burst} (awid {awid}, awaddr {addr:#x}, awlen {length}) high"
        if self.w_bursts < burst:
            offered = f"first offered in cycle {self.w_offered}" if self.w_offered >= 0 else "not yet offered"
            self.fail(f"{what} while write burst {self.w_bursts} still has data to send (its data {offered}, "
                      f"{self.w_beat_count} beats accepted), so two bursts overlap on the write channel")
        self.fail(f"{what} before its first wvalid")

    def _accept_read(self, arid, addr, length, size, burst):
        beats = length + 1
        if size > 5 or burst != BURST_INCR:
            self.fail(f"read arsize {size} arburst {burst}, expected INCR bursts")
        if addr % (1 << size):
            self.fail(f"read address {addr:#x} not aligned to arsize {size}")
        if beats > 16:
            self.fail(f"read burst of {beats} beats")
        end = addr + beats * (1 << size)
        if addr // FETCH_BOUNDARY != (end - 1) // FETCH_BOUNDARY:
            self.fail(f"read burst {addr:#x}+{beats * DATA_BYTES} crosses a 512-byte boundary")
        for check in self.read_checks:
            check(addr, end - addr)
        self.ar_count += 1
        self.ar_cycles.append(self.cycle)
        self.reads.append(ReadBurst(arid, addr, beats, size, self.cycle + self._latency()))

    def _accept_aw(self, awid, addr, length, size, burst):
        if size > 5 or burst != BURST_INCR:
            self.fail(f"write awsize {size} awburst {burst}, expected INCR bursts")
        if addr % (1 << size):
            self.fail(f"write address {addr:#x} not aligned to awsize {size}")
        if addr // 4096 != (addr + (length + 1) * (1 << size) - 1) // 4096:
            self.fail(f"write burst at {addr:#x} crosses a 4 KB boundary")
        self.aw_queue.append(WriteBurst(awid, addr, length + 1, size, self.cycle))

    def _response_for(self, burst):
        if burst.addr in self.write_errors:
            return RESP_SLVERR
        for rule in self.error_rules:
            resp = rule.take(burst)
            if resp is not None:
                return resp
        return RESP_OKAY

    def _complete_writes(self):
        while self.aw_queue and len(self.w_beats) >= self.aw_queue[0].beats:
            burst = self.aw_queue.popleft()
            beats = [self.w_beats.popleft() for _ in range(burst.beats)]
            resp = self._response_for(burst)
            stores = []
            self.write_response = resp
            if resp != RESP_OKAY:
                self.failed_writes.append((burst, resp, self.cycle))
            for hook in self.burst_hooks:
                hook(burst, beats)
            for index, (data, strb, last) in enumerate(beats):
                if last != int(index == burst.beats - 1):
                    self.fail(f"wlast {last} on beat {index} of a {burst.beats}-beat burst")
                start = burst.addr + index * (1 << burst.size)
                lanes = ((1 << (1 << burst.size)) - 1) << (start % DATA_BYTES)
                if strb & ~lanes:
                    self.fail(f"write strobe {strb:#010x} outside a {1 << burst.size}-byte beat at {start:#x}")
                addr = start & ~(DATA_BYTES - 1)
                raw = data.to_bytes(DATA_BYTES, "little")
                self.write_issued = burst.accepted
                for hook in self.write_hooks:
                    hook(addr, strb, raw)
                if resp == RESP_OKAY:
                    stores.append((addr, strb, raw))
            if not self.land_at_response:
                for store in stores:
                    self._store(*store)
                stores = []
            self.write_response = RESP_OKAY
            self.write_count += 1
            self.b_queue.append((burst.awid, self.cycle + self.write_latency, resp, burst.addr, stores))

    def _store(self, addr, strb, raw):
        if strb == (1 << DATA_BYTES) - 1:
            self.mem.write(addr, raw)
            return
        start = None
        for lane in range(DATA_BYTES + 1):
            on = lane < DATA_BYTES and (strb >> lane) & 1
            if on and start is None:
                start = lane
            elif not on and start is not None:
                self.mem.write(addr + start, raw[start:lane])
                start = None

    # host side

    def fail_writes(self, **rule):
        """Answer the write bursts that match a WriteErrorRule built from `rule` with an error response."""
        rule = WriteErrorRule(**rule)
        self.error_rules.append(rule)
        return rule

    def clear_write_errors(self):
        self.error_rules.clear()
        self.write_errors.clear()

    # beats named here are answered with SLVERR, data included, until they are cleared
    def set_read_error(self, addr, beats=()):
        for beat in range(2):
            base = (addr & ~(DATA_BYTES - 1)) + beat * DATA_BYTES
            if beat in beats:
                self.error_beats.add(base)
            else:
                self.error_beats.discard(base)

    def write(self, addr, data):
        self.mem.write(addr, bytes(data))

    def read(self, addr, length):
        return self.mem.read(addr, length)
