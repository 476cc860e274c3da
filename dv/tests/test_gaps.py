import collections
import random
import warnings

import cocotb

from env.grant_monitor import GrantMonitor
from env.testbench import Testbench, wait_until
from model import Config, defs
from tests.test_incast import finish_directed, learn_engine, retransmission_figures
from tests.test_loss import completions_per_message
from tests.test_recovery import copies_by_message, early_probes_by_message, overtake_reached, run_probe_overtakes

warnings.filterwarnings("ignore", category=DeprecationWarning)

LATE_LENGTH = 400 * 1024
SMALL_LENGTH = 4000
GUARD_TICKS = 32
READY_PERCENT = 85
# the descriptor output paces the engine's smaller messages while the large one is held
HOLD_DESC_PERCENT = 5
HOLD_BACKLOG = 48
MAX_PASSES = 8
# the smaller messages still queued at the engine take up to about 400 cycles to leave once the hold ends
DRAIN_SPREAD = 420
# room for the engine's own latency on either side of a planned cycle
MARGIN = 60

# TICK_CYCLES 40 with every timer scaled by 107 / 40 and rounded up, so each keeps at least its default time. The
# send guard stays at 32 ticks (1,280 cycles), below a 2 us round trip plus 7 ticks.
SHORT_TICK = {"TICK_CYCLES": 40, "RESEND_TIMEOUT": 268, "PROBE_TIMEOUT": 41, "BACKOFF": 27, "TOMBSTONE": 985,
              "HOLE_TIMEOUT": 1028}
# 2 us round trip at 533 MHz, every packet delayed by half of it
TWO_US_ONE_WAY = 533


def engine_sent_twice(tb):
    sent = collections.Counter()
    lengths = {}
    for _, h in tb.tx.log:
        if h.type == defs.DATA and not h.probe:
            key = (h.dst_id, h.dst_inc, h.msn)
            sent[key] += h.length
            lengths[key] = h.msg_len
    return {key: sent[key] - lengths[key] for key in sent if sent[key] > lengths[key]}


async def start_engine_sender(dut, seed, registers=None, config=None, delay=200, jitter=200):
    tb = Testbench(dut, seed=seed, peer_count=2, ready_percent=READY_PERCENT, axi_ready_percent=80, delay=delay,
                   jitter=jitter, watchdog_cycles=60000, config=config)
    monitor = GrantMonitor(dut)
    release = []
    await tb.start(registers=registers, on_release=lambda: release.append(tb.cycle))
    if monitor.available():
        cocotb.start_soon(monitor.run(lambda: tb.cycle))
    learn_engine(tb)

    # first contact, so that the large message is not restarted once the peer's incarnation is known
    for peer_id in tb.peers:
        tb.post_rtl(peer_id, 100)
    await tb.drain()
    # the timebase shows 0 in the first cycle after reset and steps every TICK_CYCLES cycles from there
    return tb, monitor, release[0] + 1


class Stretches:
    """Holds the engine's header output low for random stretches of 1 to 15 ticks."""

    def __init__(self, tb, seed, tick):
        self.tb = tb
        self.random = random.Random(seed)
        self.tick = tick
        self.active = False
        self.low = False
        self.start = 0
        self.until = 0
        self.runs = []

    def __call__(self, cycle):
        if not self.active or cycle < self.until:
            return
        if self.low:
            self.runs.append((cycle - self.start, self.start))
            self.low = False
            self.until = cycle + self.random.randint(2, 20) * self.tick
            self.tb.tx.hdr_ready.percent = READY_PERCENT
        else:
            self.low = True
            self.start = cycle
            self.until = cycle + self.random.randint(1, 15) * self.tick
            self.tb.tx.hdr_ready.percent = 0

    def pause(self, cycle):
        if self.low:
            self.runs.append((cycle - self.start, self.start))
        self.active = False
        self.low = False
        self.tb.tx.hdr_ready.percent = READY_PERCENT

    def resume(self, cycle):
        self.active = True
        self.until = cycle + self.random.randint(2, 20) * self.tick


class LateSend:
    """The engine's large message to peer 1 is held back by smaller messages to peer 2 until a planned cycle
    ahead of a resend pass of peer 1, then sent. With a stall, the header output is held low for that long from
    the moment the last smaller message leaves, so the first packets of the large message wait in the transmit
    path while the pass is issued."""

    def __init__(self, tb, reset_end, stall_ticks=0, stretches=None):
        self.tb = tb
        self.tick = tb.config.tick_cycles
        self.reset_end = reset_end
        self.stall = stall_ticks * self.tick
        self.stretches = stretches
        self.peer = tb.peers[1]
        self.state = "burst"
        self.seen = 0
        self.posted = 0
        self.left = 0
        self.planned_due = None
        self.stop_at = None
        self.plan = None
        self.stall_start = None
        self.stall_end = None
        self.first_late = None
        self.stopped = None
        self.plan_due = None
        self.errors = []

    def epoch_start(self, index):
        return self.reset_end + 1 + (GUARD_TICKS * index - 1) * self.tick

    def message(self):
        return next((m for m in self.peer.inbound.values() if m.length == LATE_LENGTH), None)

    def scan(self, cycle):
        unscheduled = min(LATE_LENGTH, self.tb.config.unsched_bytes)
        for sent, h in self.tb.tx.log[self.seen:]:
            if h.type != defs.DATA or h.probe or h.retransmit:
                continue
            if h.msg_len == SMALL_LENGTH:
                self.left += 1
            elif h.msg_len == LATE_LENGTH and h.offset >= unscheduled and self.first_late is None:
                self.first_late = (sent, h.offset)
            elif h.msg_len == LATE_LENGTH and h.offset + defs.MTU == unscheduled and self.state == "burst":
                self.state = "hold"
                self.tb.log.info(f"hold from cycle {cycle}")
                self.saved_desc = self.tb.tx.desc_ready.percent
                self.tb.tx.desc_ready.percent = HOLD_DESC_PERCENT
        self.seen = len(self.tb.tx.log)

    def choose(self, due):
        """Plans the cycle that ends the hold for a pass at cycle due, or returns None if none fits."""
        delay = self.tb.fabric.delay
        if not self.stall:
            # the pass must leave while the first late packet is on its way
            return (due - delay, None)
        guard = GUARD_TICKS * self.tick
        # the stall must still hold the packets back when the pass leaves peer 1
        low = due - self.stall - delay + 2 * MARGIN
        first = (low - self.reset_end) // guard
        for index in range(max(first, 1), first + 3):
            boundary = self.epoch_start(index)
            # packets recorded before the boundary are settled from the next one, which the pass must follow
            if boundary + guard > due + delay - MARGIN:
                continue
            high = boundary - MARGIN
            if high - low >= DRAIN_SPREAD:
                return (low - MARGIN, (low, high, boundary))
        return None

    def __call__(self, cycle):
        self.scan(cycle)
        if self.state == "hold":
            passes = sum(1 for h in self.peer.sent_log if h.type == defs.RESEND and h.msg_len == LATE_LENGTH)
            while self.posted - self.left < HOLD_BACKLOG:
                self.tb.post_rtl(2, SMALL_LENGTH)
                self.posted += 1
            message = self.message()
            unscheduled = min(LATE_LENGTH, self.tb.config.unsched_bytes)
            if message is not None and message.received >= unscheduled and message.resend_due != self.planned_due:
                self.planned_due = message.resend_due
                due = message.resend_due * self.peer.config.tick_cycles
                choice = self.choose(due)
                if choice is not None and choice[0] > cycle + 200:
                    self.tb.log.info(f"cycle {cycle}: the hold ends at cycle {choice[0]} for the pass due at {due}")
                    self.stop_at, self.plan = choice
                    self.plan_due = due
                elif passes >= MAX_PASSES:
                    self.errors.append(f"no pass of {passes} left room for the planned stall, so the case did not run")
                    self.stop_at = cycle
                else:
                    self.stop_at = None
            if self.stop_at is not None and cycle >= self.stop_at:
                self.state = "drain"
                self.stopped = cycle
                self.tb.tx.desc_ready.percent = self.saved_desc
                if self.stretches:
                    self.stretches.pause(cycle)
        elif self.state == "drain" and self.left >= self.posted:
            if not self.stall:
                self.state = "done"
                return
            # the ready of the next cycle is already driven, so it is taken back here
            self.stall_start = cycle
            self.stall_end = cycle + self.stall
            self.tb.tx.hdr_ready.percent = 0
            self.tb.tx.hdr_ready_driven = 0
            self.tb.dut.m_axis_tx_hdr_tready.value = 0
            self.state = "stalled"
        elif self.state == "stalled" and cycle >= self.stall_end:
            self.tb.tx.hdr_ready.percent = READY_PERCENT
            self.state = "done"
            if self.stretches:
                self.stretches.resume(cycle)


def record_peer_sends(tb):
    """Cycle of every header peer 1 sends."""
    log = []
    peer = tb.peers[1]
    poll = peer.poll

    def recording(now):
        packet = poll(now)
        if packet is not None:
            log.append((now, packet.header))
        return packet

    peer.poll = recording
    return log


def accepted_resends(tb):
    return [(cycle, h) for cycle, h in tb.rx.accept_log if h.type == defs.RESEND and h.msg_len == LATE_LENGTH]


def crossings(tb, peer_log, delay):
    """RESENDs of the large message that left peer 1 while a packet of their range was on its way, each with
    the cycles from that packet's departure at the engine to the RESEND's acceptance by the engine."""
    departures = {}
    for cycle, h in tb.tx.log:
        if h.type == defs.DATA and not h.probe and h.msg_len == LATE_LENGTH:
            departures.setdefault(h.offset, cycle)
    accepted = collections.deque(accepted_resends(tb))
    found = []
    for sent, h in peer_log:
        if h.type != defs.RESEND or h.msg_len != LATE_LENGTH:
            continue
        taken = accepted.popleft()[0] if accepted else None
        for offset in range(h.offset, h.offset + h.length, defs.MTU):
            left = departures.get(offset)
            if left is not None and left + delay > sent and taken is not None and taken > left:
                found.append((sent, taken, offset, taken - left))
    return found


def held_in_path(late, peer_log):
    """RESENDs of the large message that left peer 1 after the stall began and before the held packets could
    reach it."""
    if late.stall_start is None or late.first_late is None:
        return []
    left, offset = late.first_late
    return [(sent, h.offset // defs.MTU, h.length // defs.MTU) for sent, h in peer_log
            if h.type == defs.RESEND and h.msg_len == LATE_LENGTH and late.stall_start <= sent
            and sent < left + late.tb.fabric.delay and h.offset <= offset < h.offset + h.length]


def probe_leads(tb, keys):
    """Cycles from the first DATA of each message among keys to its first PROBE, negative when the PROBE left
    the engine first."""
    first_data = {}
    first_probe = {}
    for cycle, h in tb.tx.log:
        if h.type != defs.DATA:
            continue
        key = (h.dst_id, h.dst_inc, h.msn)
        (first_probe if h.probe else first_data).setdefault(key, cycle)
    return sorted(first_probe[key] - first_data[key] for key in keys if key in first_probe and key in first_data)


async def run_late_send(dut, name, seed, registers=None, config=None, delay=200, jitter=200, stall_ticks=0,
                        with_stretches=False):
    tb, monitor, reset_end = await start_engine_sender(dut, seed, registers, config, delay, jitter)
    tick = tb.config.tick_cycles
    peer_log = record_peer_sends(tb)
    stretches = Stretches(tb, seed + 1, tick) if with_stretches else None
    late = LateSend(tb, reset_end, stall_ticks, stretches)
    tb.cycle_hooks.append(late)
    if stretches:
        tb.cycle_hooks.append(stretches)
        stretches.active = True
    tb.post_rtl(1, LATE_LENGTH)
    await wait_until(dut.clk, lambda: late.state == "done" or late.errors, "the large message sent late",
                     max_cycles=(MAX_PASSES + 2) * (tb.config.resend_timeout + 40) * tick, step=16)
    cycles = await tb.drain(max_cycles=3_000_000)

    errors = list(late.errors)
    late_sends = [cycle for cycle, h in tb.tx.log if h.type == defs.DATA and h.msg_len == LATE_LENGTH
                  and not h.probe and not h.retransmit]
    gap = max(later - earlier for earlier, later in zip(late_sends, late_sends[1:]))
    if gap <= tb.config.resend_timeout * tick:
        errors.append(f"the message was held back only {gap} cycles, so the case did not run")
    crossed = crossings(tb, peer_log, delay)
    held = held_in_path(late, peer_log)
    if late.stall and not held:
        errors.append("no RESEND of peer 1 named the packets held in the stall, so the case did not run")
    if not late.stall and not crossed:
        errors.append("no RESEND of peer 1 met a packet on its way, so the case did not run")
    twice = engine_sent_twice(tb)
    twice_bytes = sum(twice.values())
    large = sum(extra for key, extra in twice.items() if key[0] == 1)
    smaller = [key for key in twice if key[0] != 1]
    leads = probe_leads(tb, smaller)
    dropped = tb.fabric.stats["dropped_bytes"]
    if dropped:
        errors.append(f"the fabric dropped {dropped} bytes, so the case is not the one with nothing dropped")
    if twice_bytes:
        errors.append(f"the engine sent {twice_bytes} bytes twice with nothing dropped: {twice}")
    resends = [(cycle, h.offset // defs.MTU, h.length // defs.MTU) for cycle, h in peer_log if h.type == defs.RESEND]
    answers = collections.Counter(f"{defs.TYPE_NAMES[h.type]} {h.code}" + (" RETRANSMIT" if h.retransmit else "")
                                  for _, h in tb.tx.log if h.msg_len == LATE_LENGTH and (h.type != defs.DATA
                                                                                        or h.retransmit))
    closest = max((entry[3] for entry in crossed), default=None)
    extra = (f"engine sent {twice_bytes} bytes twice ({len(twice)} messages: {large} bytes of the large one, "
             f"{twice_bytes - large} bytes of {len(smaller)} smaller ones, {len(leads)} of them probed, "
             f"{sum(1 for lead in leads if lead < 0)} before their DATA left, PROBE after DATA by {leads[:1]} to "
             f"{leads[-1:]} cycles), fabric dropped {dropped}; held back "
             f"{gap} cycles ({gap / tick:.0f} ticks of {tick}), first late packet {late.first_late}, hold ended at "
             f"cycle {late.stopped} for the pass at cycle {late.plan_due}, "
             f"smaller messages {late.posted}, RESENDs of peer 1 (cycle, packet, packets) {resends[:8]}, engine "
             f"answers {dict(answers)}, RESENDs that met a packet on its way {len(crossed)} (closest: RESEND taken "
             f"{closest} cycles after the packet left, guard {GUARD_TICKS * tick} cycles)")
    if late.stall:
        extra += (f", stall from cycle {late.stall_start} to {late.stall_end} planned in {late.plan}, reset end "
                  f"{reset_end}, RESENDs naming the held packets {held}")
    if stretches:
        extra += (f", random stretches {len(stretches.runs)} (longest {max((r[0] for r in stretches.runs), default=0)}"
                  f" cycles)")
    await finish_directed(tb, monitor, name, cycles, errors, replay=False, bound=False, extra=extra)


@cocotb.test()
async def test_short_tick_late_send(dut):
    config = Config(**{name.lower(): value for name, value in SHORT_TICK.items()})
    await run_late_send(dut, "late send at a 40-cycle tick", seed=5101, registers=SHORT_TICK, config=config,
                        delay=TWO_US_ONE_WAY, jitter=0)


@cocotb.test()
async def test_late_send_backpressure(dut):
    await run_late_send(dut, "late send with header backpressure", seed=5201, stall_ticks=40, with_stretches=True)


@cocotb.test()
async def test_early_probes_under_loss(dut):
    tb, monitor, cycles = await run_probe_overtakes(dut, seed=5301, drop_rate=0.01)

    errors = completions_per_message(tb)
    first_probe, first_data = overtake_reached(tb, errors)
    early = early_probes_by_message(tb)
    copies = copies_by_message(tb)
    flagged, sent_again, dropped = retransmission_figures(tb)
    ratio = flagged / dropped if dropped else float("inf") if flagged else 0.0
    answered = sum(min(extra, defs.MTU * early.get(key, 0)) for key, extra in copies.items())
    await finish_directed(tb, monitor, "early PROBEs under 1% drops", cycles, errors, replay=False, bound=True,
                          extra=f"retransmitted {flagged} bytes for {dropped} dropped bytes (ratio {ratio:.2f}, "
                                f"bound 1.25), {answered} bytes sent again within one packet for each early PROBE, "
                                f"{sum(early.values())} early PROBEs, fabric {tb.fabric.stats}, first PROBE {first_probe}, first DATA "
                                f"{first_data}, early PROBEs by message {dict(sorted(early.items()))}, bytes sent "
                                f"again by message {dict(sorted(copies.items()))}")
