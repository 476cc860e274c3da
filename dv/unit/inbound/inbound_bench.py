import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from inbound_model import (ENTRY_QUEUES, KIND_GRANT, KIND_TIMER, MTU, SLOTS, TIME_MOD, Config, Model, code, due, get,
                           put)

WATCHDOG_IDLE = 4000
OUTPUTS = ("rxd", "creq", "cpl", "rel", "gev", "tarm")

# queues of the inbound state that reach outputs, and the cycles from an op's admission to the stage that writes
# its records, through which an op that reserved an entry and writes no record still holds it
COMPLETION_DEPTH = 8
QUEUE_DEPTH = dict(rxd=16, creq=8, gev=8, cpl=COMPLETION_DEPTH)
RECORD_STAGE = dict(rxd=6, creq=6, gev=3, cpl=6)
CLOSING_KINDS = (code("BLN_IOP_NEW"), code("BLN_IOP_DATA"), code("BLN_IOP_PEER_ABORT"),
                 code("BLN_IOP_PEER_UNKNOWN"), KIND_TIMER)
ANSWER_KINDS = (code("BLN_IOP_NEW"), code("BLN_IOP_DATA"), code("BLN_IOP_PROBE"), code("BLN_IOP_NOT_SENT"),
                KIND_GRANT, KIND_TIMER)
QUEUE_KINDS = dict(rxd=CLOSING_KINDS, creq=ANSWER_KINDS, gev=CLOSING_KINDS, cpl=CLOSING_KINDS)


def pack_op(op):
    word = 0
    for field, name in (
        ("kind", "BLN_IOP_KIND"), ("slot", "BLN_IOP_SLOT"), ("loc", "BLN_IOP_LOC"),
        ("src_id", "BLN_IOP_SRC_ID"), ("src_inc", "BLN_IOP_SRC_INC"), ("msn", "BLN_IOP_MSN"),
        ("handle", "BLN_IOP_HANDLE"), ("msg_len", "BLN_IOP_MSG_LEN"), ("offset", "BLN_IOP_OFFSET"),
        ("payload", "BLN_IOP_PAYLOAD"), ("pkt_handle", "BLN_IOP_PKT_HANDLE"),
        ("retransmit", "BLN_IOP_RETRANSMIT"), ("prio", "BLN_IOP_PRIO"),
        ("past_allowance", "BLN_IOP_PAST_ALLOWANCE"),
    ):
        word = put(word, name, op[field])
    return word


def gop_word(kind, slot, arrival, grant=0, prio=0):
    return kind | slot << 2 | arrival << 12 | grant << 44 | prio << 65


class Message:
    """One inbound message as the classifier would hand its headers on."""

    def __init__(self, rng, slot, length, src_id=None, msn=None):
        self.rng = rng
        self.slot = slot
        self.src_id = rng.randrange(1024) if src_id is None else src_id
        self.src_inc = rng.randrange(1, 1 << 16)
        self.msn = rng.randrange(1 << 32) if msn is None else msn
        self.handle = rng.randrange(1 << 16)
        self.loc = rng.randrange(1 << 12)
        self.length = length
        self.prio = 0
        self.started = False
        self.released = False
        self.plan = []

    def packet(self, offset, kind=None, retransmit=0, prio=None):
        if kind is None:
            kind = code("BLN_IOP_DATA") if self.started else code("BLN_IOP_NEW")
        self.started = True
        payload = min(MTU, self.length - offset)
        return dict(kind=kind, slot=self.slot, loc=self.loc if kind == code("BLN_IOP_NEW") else self.rng.randrange(1 << 12),
                    src_id=self.src_id, src_inc=self.src_inc, msn=self.msn, handle=self.handle,
                    msg_len=self.length, offset=offset, payload=payload, pkt_handle=self.rng.randrange(1 << 16),
                    retransmit=retransmit, prio=self.prio if prio is None else prio, past_allowance=0)

    def control(self, name, offset=0):
        # control headers travel at the top priority
        op = self.packet(offset, kind=code(name), prio=7)
        op["payload"] = 0
        return op

    def not_sent(self, offset, length, unsched):
        """BUSY NOT_SENT for the range (offset, length), marked as the classifier marks it."""
        op = self.control("BLN_IOP_NOT_SENT", offset)
        op["past_allowance"] = int(offset + length > min(self.length, unsched))
        return op


class Bench:
    def __init__(self, dut, seed, cfg=None, ready_rate=1.0, tick=40):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = cfg or Config()
        self.model = Model(self.cfg)
        self.ready_rate = ready_rate
        self.tick = tick
        self.cycle = 0
        self.now_base = self.rng.randrange(TIME_MOD)
        self.last_progress = 0
        self.events = 0
        self.busy_events = 0
        self.ctrl_events = 0
        self.held = set()
        # entries by queue: records owed per entry (an END shares its packet's descriptor entry), and the
        # admission cycles of ops that hold an entry without writing a record
        self.entries = {name: deque() for name in ENTRY_QUEUES}
        self.reserved = {name: [] for name in ENTRY_QUEUES}
        self.taking = {}
        self.owed_before = {}
        self.admitted = 0
        self.admit_cycles = []
        self.script = []
        self.gop_script = []
        self.generator = None
        self.pending = None
        self.gop_pending = None
        self.texp_pending = None
        self.texp_offered = 0
        self.texp_wait_max = 0
        self.linked = {}
        self.timers_on = True
        self.reset_request = 0
        self.in_reset = False
        self.ready = {name: 1 for name in OUTPUTS}
        self.log = {name: [] for name in OUTPUTS}
        self.listeners = []
        self.checked = 0
        self.expiries = 0
        self.drained = 0xFF
        self.drained_source = None

    def drained_at(self, cycle):
        return self.drained_source(cycle) if self.drained_source is not None else self.drained

    def now_at(self, cycle):
        return (self.now_base + cycle // self.tick) % TIME_MOD

    @property
    def now(self):
        return self.now_at(self.cycle)

    def wheel_offer(self):
        if not self.timers_on or self.texp_pending is not None:
            return
        ready = [slot for slot, deadline in self.linked.items() if due(self.now, deadline)]
        if ready:
            slot = min(ready, key=lambda s: (self.now - self.linked[s]) % TIME_MOD * -1)
            self.texp_pending = (slot, self.linked[slot])
            self.texp_offered = self.cycle

    async def run_cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.now.value = self.now
        dut.drained.value = self.drained_at(self.cycle)
        dut.rst.value = 1 if self.reset_request > 0 else 0
        if self.reset_request > 0:
            self.reset_request -= 1
        if self.pending is None and not self.in_reset:
            if self.script:
                self.pending = self.script.pop(0)
            elif self.generator is not None:
                self.pending = self.generator()
        if self.gop_pending is None and self.gop_script and not self.in_reset:
            self.gop_pending = self.gop_script.pop(0)
        if not self.in_reset:
            self.wheel_offer()
        dut.s_iop_valid.value = int(self.pending is not None)
        dut.s_iop_data.value = pack_op(self.pending) if self.pending is not None else 0
        dut.s_gop_valid.value = int(self.gop_pending is not None)
        dut.s_gop_data.value = gop_word(*self.gop_pending) if self.gop_pending is not None else 0
        dut.s_texp_valid.value = int(self.texp_pending is not None)
        dut.s_texp_slot.value = self.texp_pending[0] if self.texp_pending else 0
        dut.s_texp_time.value = self.texp_pending[1] if self.texp_pending else 0
        for name in OUTPUTS:
            self.ready[name] = 1 if self.rng.random() < self.ready_rate else 0
            if name in self.held:
                self.ready[name] = 0
            getattr(dut, f"m_{name}_ready").value = self.ready[name]
        await FallingEdge(dut.clk)
        if int(dut.rst.value):
            assert not int(dut.s_iop_ready.value), "ready while in reset"
            return
        self.sample()

    def reset_model(self):
        self.model.reset()
        for name in ENTRY_QUEUES:
            self.entries[name].clear()
            self.reserved[name].clear()

    def free_entries(self, kind):
        """The queues in which an op admitted in this cycle finds a free entry, counting the entries whose records
        are owed and the reservations of earlier ops still on their way to their records. Takes those entries.
        Queues that the kind never writes count as held."""
        held = set()
        self.taking = {}
        for name in ENTRY_QUEUES:
            self.reserved[name] = [cycle for cycle in self.reserved[name]
                                   if self.cycle - cycle <= RECORD_STAGE[name]]
            self.owed_before[name] = len(self.model.expected[name])
            if kind not in QUEUE_KINDS[name]:
                held.add(name)
                continue
            if len(self.entries[name]) + len(self.reserved[name]) < QUEUE_DEPTH[name]:
                held.add(name)
                self.taking[name] = True
        return held

    def settle_reservation(self):
        # an op that writes records holds its entry through them instead
        for name in self.taking:
            written = len(self.model.expected[name]) - self.owed_before[name]
            if written:
                self.entries[name].append(written)
            else:
                self.reserved[name].append(self.cycle)
        self.taking = {}

    def record_left(self, name):
        if name in self.entries:
            self.entries[name][0] -= 1
            if not self.entries[name][0]:
                self.entries[name].popleft()

    def sample(self):
        dut = self.dut
        later = self.now_at(self.cycle + 1)
        # an op taken now reads the drained levels one cycle later, with the row
        self.model.drained = self.drained_at(self.cycle + 1)
        if self.pending is not None and int(dut.s_iop_ready.value):
            assert int(dut.init_done.value), "op taken before init_done"
            held = self.free_entries(self.pending["kind"])
            # the classifier's ops enter only with room for every record but the completion
            assert {"rxd", "creq", "gev"} <= held, f"op taken without room at cycle {self.cycle}: {held}"
            self.model.apply(self.pending, later, held)
            self.settle_reservation()
            self.admit_cycles.append(self.cycle)
            self.admitted += 1
            self.pending = None
            self.last_progress = self.cycle
        if self.gop_pending is not None and int(dut.s_gop_ready.value):
            kind, slot, arrival, grant, prio = self.gop_pending
            if kind == 1:
                assert "creq" in self.free_entries(KIND_GRANT), f"GRANT taken without room at cycle {self.cycle}"
                self.model.grant(slot, arrival, grant, prio, later)
                self.settle_reservation()
            self.gop_pending = None
            self.last_progress = self.cycle
        if self.texp_pending is not None and int(dut.s_texp_ready.value):
            slot = self.texp_pending[0]
            del self.linked[slot]
            held = self.free_entries(KIND_TIMER)
            self.model.expire(slot, later, held)
            self.settle_reservation()
            self.texp_pending = None
            self.texp_wait_max = max(self.texp_wait_max, self.cycle - self.texp_offered)
            self.expiries += 1
            self.last_progress = self.cycle
        if int(dut.ev_data_dropped.value):
            self.events += 1
        if int(dut.ev_busy_sent.value):
            self.busy_events += 1
        if int(dut.ev_ctrl_dropped.value):
            self.ctrl_events += 1
        for name in OUTPUTS:
            if not (self.ready[name] and int(getattr(dut, f"m_{name}_valid").value)):
                continue
            if name == "tarm":
                actual = (int(dut.m_tarm_slot.value), int(dut.m_tarm_deadline.value))
                if actual[0] not in self.linked:
                    self.linked[actual[0]] = actual[1]
            else:
                actual = int(getattr(dut, f"m_{name}_data").value)
            if name == "creq":
                assert self.model.take_creq(actual), \
                    f"creq {actual:#x} not expected at cycle {self.cycle}: {self.describe_creq(actual)}"
            else:
                expected = self.model.expected[name]
                assert expected, f"unexpected {name} record {actual} at cycle {self.cycle}"
                want = expected.pop(0)
                assert actual == want, f"{name} mismatch at cycle {self.cycle}: got {actual}, want {want}"
            self.record_left(name)
            self.log[name].append((self.now, self.cycle, actual))
            self.checked += 1
            self.last_progress = self.cycle
            for listener in self.listeners:
                listener(name, actual)
        assert self.cycle - self.last_progress < WATCHDOG_IDLE or self.quiet_ok(), \
            f"no progress for {WATCHDOG_IDLE} cycles at {self.cycle}"

    def quiet_ok(self):
        # waiting for a timer is not a stall, but an offered expiry or grant operation that is never taken is
        return (bool(self.linked) and self.model.outstanding() == 0 and self.pending is None
                and self.texp_pending is None and self.gop_pending is None)

    def describe_creq(self, word):
        fields = ("TYPE", "CODE", "MSN", "OFFSET", "LENGTH", "HANDLE")
        head = {name: get(word, f"BLN_CREQ_{name}") for name in fields}
        pending = [{name: get(w, f"BLN_CREQ_{name}") for name in fields} for w in self.model.expected["creq"][:2]]
        return f"{head}, expected {pending}"

    async def run_until(self, condition, limit=200000):
        start = self.cycle
        while not condition():
            await self.run_cycle()
            assert self.cycle - start < limit, "cycle limit"

    async def settle(self, limit=40000):
        """Run until no op waits, no record is owed and the pipeline is empty."""
        def idle():
            return (self.pending is None and not self.script and self.gop_pending is None and not self.gop_script
                    and self.texp_pending is None and self.model.outstanding() == 0
                    and not int(self.dut.busy.value))
        await self.run_until(idle, limit)

    async def wait_ticks(self, ticks):
        target = self.cycle + ticks * self.tick
        await self.run_until(lambda: self.cycle >= target)

    def records(self, name, kind=None):
        out = []
        for now, cycle, word in self.log[name]:
            if kind is None or get(word, "BLN_CREQ_TYPE") == kind:
                out.append((now, word))
        return out


async def start(dut, bench):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst.value = 1
    cfg = bench.cfg
    dut.cfg_unsched_bytes.value = cfg.unsched
    dut.cfg_resend_timeout.value = cfg.resend_timeout
    dut.cfg_resend_rounds.value = cfg.resend_rounds
    dut.cfg_tombstone.value = cfg.tombstone
    dut.now.value = bench.now
    dut.drained.value = bench.drained
    for port in ("iop", "gop", "texp"):
        getattr(dut, f"s_{port}_valid").value = 0
    dut.s_iop_data.value = 0
    dut.s_gop_data.value = 0
    dut.s_texp_slot.value = 0
    dut.s_texp_time.value = 0
    dut.m_prom_ready.value = 1
    for name in OUTPUTS:
        getattr(dut, f"m_{name}_ready").value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst.value = 0
    cycles = 0
    while True:
        await FallingEdge(dut.clk)
        if int(dut.init_done.value):
            break
        assert not int(dut.s_iop_ready.value)
        assert not int(dut.s_texp_ready.value)
        cycles += 1
        assert cycles < 2000, "init did not finish"
    assert cycles >= SLOTS - 1, f"init took {cycles} cycles"


def set_unsched(bench, value):
    bench.cfg.unsched = value
    bench.dut.cfg_unsched_bytes.value = value
