import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.unit.common import CheckError, read, reset, start_clock

CLIENTS = 3
IDS = [1, 2, 3]


def beat_word(client, burst, beat):
    return (client << 24) | ((burst & 0xFFFF) << 8) | beat


class Client:
    """One write client with its own queue of bursts, whose address and data go out independently."""

    def __init__(self, index, rng, bursts, max_len, length_of=None):
        self.index = index
        self.rng = rng
        if length_of is None:
            lengths = [rng.randint(0, max_len) for _ in range(bursts)]
        else:
            lengths = [length_of(index, burst) for burst in range(bursts)]
        self.bursts = deque((burst, 0x1000 * (index + 1) + 64 * burst, lengths[burst]) for burst in range(bursts))
        self.aw_queue = deque(self.bursts)
        self.w_queue = deque((burst, beat, beat == length) for burst, _, length in self.bursts
                             for beat in range(length + 1))
        self.aw_shown = False
        self.w_shown = False
        self.responses = 0
        self.eagerness = 0.6

    def drive(self):
        # a shown address or beat stays until it is taken
        if not self.aw_shown and self.aw_queue and self.rng.random() < self.eagerness:
            self.aw_shown = True
        if not self.w_shown and self.w_queue and self.rng.random() < self.eagerness:
            self.w_shown = True


class PortRules:
    """The write channel's rules at the port: the first beat of a burst appears no later than its address,
    and a new address appears only after every beat of the bursts before it has been taken."""

    def __init__(self):
        self.aw_wait = False
        self.w_wait = False
        self.w_mid = False
        # first beats shown less addresses shown, and addresses shown less last beats taken
        self.lead = 0
        self.owed = 0
        self.addresses = 0

    def check(self, cycle, awvalid, awready, wvalid, wready, wlast):
        aw_new = awvalid and not self.aw_wait
        w_first_new = wvalid and not self.w_wait and not self.w_mid
        if aw_new:
            self.addresses += 1
            if self.owed > 0:
                raise CheckError(f"cycle {cycle}: a new address while a burst's data has not all left")
            if self.lead + int(w_first_new) < 1:
                raise CheckError(f"cycle {cycle}: an address before the first beat of its burst")
        self.lead += int(w_first_new) - int(aw_new)
        self.owed += int(aw_new) - int(wvalid and wready and wlast)
        self.aw_wait = awvalid and not awready
        self.w_wait = wvalid and not wready
        if wvalid and wready:
            self.w_mid = not wlast


class ArbiterBench:
    def __init__(self, dut, seed, bursts=60, max_len=3, length_of=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clients = [Client(index, self.rng, bursts, max_len, length_of) for index in range(CLIENTS)]
        self.aw_order = deque()
        self.w_seen = []
        self.current = None
        self.b_pending = deque()
        self.total = sum(len(client.bursts) for client in self.clients)
        self.finished = 0
        self.cycle = 0
        # a slave that raises AWREADY only once the burst's data has been offered, as AXI4 allows
        self.address_after_data = False
        self.last_beats = 0
        self.awready_rate = 0.6
        # a slave that holds WREADY low for this many cycles whenever data appears after a cycle without data
        self.wready_stall = 0
        self.stall_left = 0
        self.wvalid_before = False
        self.stalls = 0
        self.rules = PortRules()

    async def start(self):
        dut = self.dut
        for name in ("client_awvalid", "client_awaddr", "client_awlen", "client_wvalid", "client_wdata",
                     "client_wlast", "awready", "wready", "bid", "bvalid"):
            getattr(dut, name).value = 0
        dut.client_bready.value = 0b111
        await start_clock(dut)
        await reset(dut)

    def drive(self):
        dut = self.dut
        awvalid = wvalid = wlast = 0
        awaddr = awlen = wdata = 0
        for client in self.clients:
            client.drive()
            index = client.index
            if client.aw_shown:
                burst, address, length = client.aw_queue[0]
                awvalid |= 1 << index
                awaddr |= address << (64 * index)
                awlen |= length << (8 * index)
            if client.w_shown:
                burst, beat, last = client.w_queue[0]
                wvalid |= 1 << index
                wdata |= beat_word(index, burst, beat) << (32 * index)
                wlast |= int(last) << index
        dut.client_awvalid.value = awvalid
        dut.client_awaddr.value = awaddr
        dut.client_awlen.value = awlen
        dut.client_wvalid.value = wvalid
        dut.client_wdata.value = wdata
        dut.client_wlast.value = wlast
        awready = self.rng.random() < self.awready_rate
        if self.address_after_data:
            awready = awready and (read(dut.wvalid) or self.last_beats > len(self.aw_order))
        dut.awready.value = int(awready)
        if self.wready_stall:
            wvalid = read(dut.wvalid)
            if wvalid and not self.wvalid_before:
                self.stall_left = self.wready_stall
                self.stalls += 1
            self.wvalid_before = wvalid
            dut.wready.value = int(self.stall_left == 0)
            self.stall_left = max(self.stall_left - 1, 0)
        else:
            dut.wready.value = int(self.rng.random() < 0.6)
        if self.b_pending and self.rng.random() < 0.5:
            dut.bvalid.value = 1
            dut.bid.value = self.b_pending[0]
        else:
            dut.bvalid.value = 0

    def sample(self):
        dut = self.dut
        wvalid = read(dut.wvalid)
        self.rules.check(self.cycle, read(dut.awvalid), read(dut.awready), wvalid, read(dut.wready),
                         wvalid and read(dut.wlast))
        awready = read(dut.client_awready)
        wready = read(dut.client_wready)
        for client in self.clients:
            index = client.index
            if (awready >> index) & 1:
                if not client.aw_shown:
                    raise CheckError(f"client {index} got awready without awvalid")
                client.aw_queue.popleft()
                client.aw_shown = False
            if (wready >> index) & 1:
                if not client.w_shown:
                    raise CheckError(f"client {index} got wready without wvalid")
                client.w_queue.popleft()
                client.w_shown = False
        if read(dut.awvalid) and read(dut.awready):
            identity = read(dut.awid)
            client = IDS.index(identity)
            address = read(dut.awaddr)
            burst = (address - 0x1000 * (client + 1)) // 64
            _, expected, length = self.clients[client].bursts[burst]
            if address != expected or read(dut.awlen) != length:
                raise CheckError(f"address {address:#x} length {read(dut.awlen)} of client {client}")
            self.aw_order.append((client, burst, length))
            self.b_pending.append(identity)
        if read(dut.wvalid) and read(dut.wready):
            self.w_seen.append((read(dut.wdata), read(dut.wlast)))
            self.last_beats += read(dut.wlast)
        if read(dut.bvalid):
            if not read(dut.bready):
                raise CheckError("bready low")
            identity = self.b_pending.popleft()
            routed = read(dut.client_bvalid)
            if routed != 1 << IDS.index(identity) or read(dut.client_bid) != identity:
                raise CheckError(f"response of ID {identity} routed to clients {routed:03b}")
            self.clients[IDS.index(identity)].responses += 1

    def check_order(self):
        # the data beats on the channel must be the bursts' beats in the order of the addresses,
        # each burst whole and with wlast on its last beat alone
        expected = [(beat_word(client, burst, beat), int(beat == length))
                    for client, burst, length in self.aw_order for beat in range(length + 1)]
        seen = self.w_seen[:len(expected)]
        if seen != expected[:len(seen)]:
            for position, (got, want) in enumerate(zip(seen, expected)):
                if got != want:
                    raise CheckError(f"beat {position}: {got[0]:#x} last {got[1]}, expected {want[0]:#x} "
                                     f"last {want[1]}")

    async def run(self, limit=20000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()
            self.check_order()
            done = all(not client.aw_queue and not client.w_queue for client in self.clients)
            if done and len(self.aw_order) == self.total and not self.b_pending:
                return
        raise CheckError("the bursts did not all leave")


@cocotb.test()
async def bursts_leave_whole_in_address_order(dut):
    """Three clients with bursts of one to four beats and random ready: every burst leaves whole, the
    data follows the addresses, and every response returns to its client."""
    bench = ArbiterBench(dut, 21)
    await bench.start()
    await bench.run()
    bench.check_order()
    if len(bench.w_seen) != sum(length + 1 for _, _, length in bench.aw_order):
        raise CheckError("beats without an address or addresses without their beats")
    for client in bench.clients:
        if client.responses != len(client.bursts):
            raise CheckError(f"client {client.index}: {client.responses} responses for {len(client.bursts)}")


@cocotb.test()
async def single_beats_take_turns(dut):
    """Single-beat bursts offered by every client in every cycle: the channel serves them in turn."""
    bench = ArbiterBench(dut, 22, bursts=40, max_len=0)
    for client in bench.clients:
        client.eagerness = 1.0
    await bench.start()
    await bench.run()
    owners = [client for client, _, _ in bench.aw_order]
    for position in range(0, 3 * 39, 3):
        if sorted(owners[position:position + 3]) != [0, 1, 2]:
            raise CheckError(f"bursts {position} to {position + 2} went to clients "
                             f"{owners[position:position + 3]}, not one each")


@cocotb.test()
async def data_never_waits_for_the_address(dut):
    """A slave that raises AWREADY only after it has seen WVALID of the burst: the channel must offer
    the data without waiting for AWREADY, or nothing moves."""
    bench = ArbiterBench(dut, 23)
    bench.address_after_data = True
    await bench.start()
    await bench.run()
    bench.check_order()


async def run_stalled_slave(dut, seed, eagerness, length_of=None, min_stalls=1):
    bench = ArbiterBench(dut, seed, bursts=40, max_len=1, length_of=length_of)
    for client in bench.clients:
        client.eagerness = eagerness
    bench.awready_rate = 1.0
    bench.wready_stall = 5
    await bench.start()
    await bench.run()
    bench.check_order()
    if bench.rules.addresses != bench.total:
        raise CheckError(f"{bench.rules.addresses} addresses seen for {bench.total} bursts")
    if bench.stalls < min_stalls:
        raise CheckError(f"the slave held WREADY low {bench.stalls} times, fewer than {min_stalls}")


@cocotb.test()
async def next_address_waits_for_the_data(dut):
    """Single- and two-beat bursts of every client back to back, AWREADY high, and WREADY low for five
    cycles whenever data appears after a cycle without it: every address appears with or after the first
    beat of its burst, and only after the last beat of the burst before it has been taken."""
    # the first burst has one beat, so the next one is waiting while its data is held
    await run_stalled_slave(dut, 24, 1.0, lambda client, burst: (client + burst) % 2)


@cocotb.test()
async def next_address_waits_for_the_data_with_gaps(dut):
    """As above, with clients that offer their bursts in half the cycles, so that the slave stalls many
    times."""
    await run_stalled_slave(dut, 25, 0.5, min_stalls=10)
