import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from inbound_model import DRAIN_TICKS, TIME_MOD, code, put

LEVELS = 8
# cycles from an accepted beat, or from a change of now, to the output
LATENCY = 3


def header(kind, prio, probe=0, version=1):
    word = put(0, "BLN_HDR_VERSION", version)
    word = put(word, "BLN_HDR_TYPE", kind)
    word = put(word, "BLN_HDR_PRIO", prio)
    return put(word, "BLN_HDR_FLAG_PROBE", probe)


class Reference:
    """Drain evidence from the arrivals seen, at tick granularity."""

    def __init__(self):
        # one stamp per level for arrivals strictly below it, and one more for every arrival
        self.last = [None] * (LEVELS + 1)

    def arrive(self, prio, now):
        for level in range(prio + 1, LEVELS):
            self.last[level] = now
        self.last[LEVELS] = now

    def stall(self, now):
        # a cycle with the input not ready refreshes only the stamp of every arrival
        self.last[LEVELS] = now

    def recent(self, level, now):
        stamp = self.last[level]
        return stamp is not None and (now - stamp) % TIME_MOD < DRAIN_TICKS

    def drained(self, now):
        idle = not self.recent(LEVELS, now)
        return sum(1 << level for level in range(LEVELS) if idle or self.recent(level, now))

    def forget_old(self, now):
        # a stamp DRAIN_TICKS old never counts again, however far now moves on
        self.last = [stamp if stamp is not None and (now - stamp) % TIME_MOD < DRAIN_TICKS else None
                     for stamp in self.last]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.reference = Reference()
        self.now = self.rng.randrange(TIME_MOD)
        self.history = []
        self.checked = 0
        self.pending = None
        self.stalled = False

    async def cycle(self, beat=None, ready=1, step=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.now = (self.now + step) % TIME_MOD
        dut.now.value = self.now
        # the stamp takes now a cycle after the beat
        if self.pending is not None:
            self.reference.arrive(self.pending, self.now)
            self.pending = None
        if self.stalled:
            self.reference.stall(self.now)
        dut.s_axis_rx_hdr_tvalid.value = int(beat is not None)
        dut.s_axis_rx_hdr_tready.value = ready
        dut.s_axis_rx_hdr_tdata.value = beat[0] if beat is not None else 0
        await FallingEdge(dut.clk)
        if beat is not None and ready and beat[1] is not None:
            self.pending = beat[1]
        self.stalled = not ready
        self.check()

    def check(self):
        # compare once the reference has held its value for LATENCY cycles
        self.history.append(self.reference.drained(self.now))
        if len(self.history) <= LATENCY + 1:
            return
        window = self.history[-(LATENCY + 2):]
        if all(value == window[0] for value in window):
            got = int(self.dut.drained.value)
            assert got == window[0], f"drained {got:#04x}, expected {window[0]:#04x} at now {self.now}"
            self.checked += 1

    async def run(self, cycles, beat_rate=0.0, tick=4, prios=range(LEVELS), stall_rate=0.2):
        for index in range(cycles):
            step = 1 if index % tick == tick - 1 else 0
            beat = None
            if self.rng.random() < beat_rate:
                prio = self.rng.choice(list(prios))
                shape = self.rng.random()
                if shape < 0.1:
                    beat = (header(code("BLN_TYPE_DATA"), prio, probe=1), None)
                elif shape < 0.15:
                    beat = (header(code("BLN_TYPE_GRANT"), prio), None)
                elif shape < 0.2:
                    beat = (header(code("BLN_TYPE_DATA"), prio, version=2), None)
                else:
                    beat = (header(code("BLN_TYPE_DATA"), prio), prio)
            ready = 0 if self.rng.random() < stall_rate else 1
            await self.cycle(beat, ready, step)


async def start(dut, bench):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst.value = 1
    dut.now.value = bench.now
    dut.s_axis_rx_hdr_tvalid.value = 0
    dut.s_axis_rx_hdr_tready.value = 0
    dut.s_axis_rx_hdr_tdata.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst.value = 0
    dut.s_axis_rx_hdr_tready.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.drained.value) == 0xFF, "a level counts as starved before any arrival"


@cocotb.test()
async def test_random_arrivals(dut):
    bench = Bench(dut, seed=3)
    await start(dut, bench)
    # busy downlink at low levels, then sparse traffic, then quiet
    await bench.run(3000, beat_rate=0.3, prios=(0, 1, 2))
    await bench.run(3000, beat_rate=0.02)
    await bench.run(3000, beat_rate=0.3, prios=(4, 6, 7))
    await bench.run(500, stall_rate=0)
    assert int(dut.drained.value) == 0xFF
    dut._log.info(f"random_arrivals: {bench.checked} cycles checked")
    assert bench.checked > 5000


@cocotb.test()
async def test_starved_level(dut):
    bench = Bench(dut, seed=5)
    await start(dut, bench)
    # arrivals at level 5 only: levels 0 to 5 are starved, 6 and 7 drained
    await bench.run(200, beat_rate=0.5, prios=(5,))
    assert int(dut.drained.value) == 0xC0, f"{int(dut.drained.value):#04x}"
    # one arrival at level 1 drains the levels above it for DRAIN_TICKS ticks
    await bench.cycle((header(code("BLN_TYPE_DATA"), 1), 1))
    for _ in range(LATENCY):
        await bench.cycle(None)
    assert int(dut.drained.value) == 0xFC
    await bench.run(200, beat_rate=0.5, prios=(5,))
    assert int(dut.drained.value) == 0xC0
    # PROBEs are no evidence, so a downlink that carries only PROBEs counts as quiet
    for index in range(200):
        await bench.cycle((header(code("BLN_TYPE_DATA"), 0, probe=1), None), step=int(index % 4 == 3))
    assert int(dut.drained.value) == 0xFF


@cocotb.test()
async def test_time_wrap(dut):
    bench = Bench(dut, seed=7)
    bench.now = TIME_MOD - 6
    await start(dut, bench)
    # arrivals across the 16-bit wrap of now
    await bench.run(80, beat_rate=0.4, prios=(2,))
    await bench.run(40, stall_rate=0)
    assert int(dut.drained.value) == 0xFF
    # an arrival, then quiet for a whole turn of now: the old stamp must not look recent again
    await bench.cycle((header(code("BLN_TYPE_DATA"), 0), 0))
    await bench.run(40, tick=2, stall_rate=0)
    bench.reference.forget_old(bench.now)
    await bench.cycle(None, step=TIME_MOD - 20)
    for _ in range(40):
        await bench.cycle(None, step=1)
        assert int(dut.drained.value) == 0xFF, f"old stamp revived at now {bench.now}"


@cocotb.test()
async def test_stalled_input(dut):
    bench = Bench(dut, seed=11)
    await start(dut, bench)
    data = header(code("BLN_TYPE_DATA"), 3)

    # not ready with nothing offered, then with DATA offered: busy either way, and no level is drained
    for valid in (False, True):
        for index in range(60):
            await bench.cycle((data, None) if valid else None, ready=0, step=int(index % 4 == 3))
            if index > LATENCY:
                assert int(dut.drained.value) == 0x00, f"{int(dut.drained.value):#04x} while stalled"
    # ready and quiet again: idle once the last stalled cycle is DRAIN_TICKS old
    await bench.run(4 * (DRAIN_TICKS + 1), stall_rate=0)
    assert int(dut.drained.value) == 0xFF

    # a stall refreshes no level: levels above 1 drain only for DRAIN_TICKS after the arrival at level 1
    await bench.cycle((header(code("BLN_TYPE_DATA"), 1), 1))
    for _ in range(LATENCY):
        await bench.cycle(None, ready=0)
    assert int(dut.drained.value) == 0xFC
    for index in range(4 * (DRAIN_TICKS + 1)):
        await bench.cycle(None, ready=0, step=int(index % 4 == 3))
    assert int(dut.drained.value) == 0x00

    # a long stall, then random traffic with stalls against the reference
    await bench.run(400, stall_rate=1.0)
    await bench.run(3000, beat_rate=0.2, prios=(0, 2, 5), stall_rate=0.05)
    await bench.run(200, stall_rate=0)
    assert int(dut.drained.value) == 0xFF
    dut._log.info(f"stalled_input: {bench.checked} cycles checked")


@cocotb.test()
async def test_stall_through_init(dut):
    bench = Bench(dut, seed=13)
    await start(dut, bench)
    await bench.run(400, beat_rate=0.3, prios=(0, 1))
    # a reset, then the input stays not ready as it does while the units initialize
    dut.rst.value = 1
    dut.s_axis_rx_hdr_tready.value = 0
    dut.s_axis_rx_hdr_tvalid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    bench.reference = Reference()
    bench.pending = None
    bench.stalled = False
    bench.history = []
    dut.rst.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.drained.value) == 0xFF, "not drained in the cycle after reset"
    for index in range(2000):
        await bench.cycle(None, ready=0, step=int(index % 4 == 3))
    assert int(dut.drained.value) == 0x00
    # once ready, every level drains DRAIN_TICKS later, and traffic is tracked as before
    ready_at = bench.now
    for index in range(4 * (DRAIN_TICKS + 1)):
        await bench.cycle(None, step=int(index % 4 == 3))
    assert int(dut.drained.value) == 0xFF, f"undrained {bench.now - ready_at} ticks after the stall"
    await bench.run(1000, beat_rate=0.3, prios=(2, 4), stall_rate=0.1)
    await bench.run(100, stall_rate=0)
    assert int(dut.drained.value) == 0xFF
