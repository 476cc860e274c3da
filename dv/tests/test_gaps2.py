import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.testbench import Testbench, wait_until
from model import Config, defs
from tests.test_incast import assert_clean, learn_engine
from tests.test_recovery import record_verdicts

warnings.filterwarnings("ignore", category=DeprecationWarning)

LENGTH = 2 * defs.MTU
BLOCKER_LENGTH = 2 * defs.MTU
# figures of the timer order in the specification, in ticks
WHEEL_LATENESS = 91
ROUND_TRIP = 10
SEND_GUARD = 32
LINE_RATE_BYTES_PER_NS = 50
CLOCK_NS = 1.876

# One resend round, so the engine aborts two RESEND_TIMEOUTs after the last DATA. BACKOFF outlasts that, so the
# tombstone is made while the sender backs off. HOLE_TIMEOUT and TOMBSTONE are the least the timer order allows.
RESEND_TIMEOUT = 100
BACKOFF = 220
GIVE_UP_SUM = 2 * 8 * 15 + 15 + WHEEL_LATENESS + ROUND_TRIP
REGISTERS = {"INBOUND_LIMIT": 1, "RESEND_TIMEOUT": RESEND_TIMEOUT, "RESEND_ROUNDS": 1, "BACKOFF": BACKOFF,
             "PROBE_TIMEOUT": 15, "PROBE_LIMIT": 8, "HOLE_TIMEOUT": BACKOFF + GIVE_UP_SUM + 1,
             "TOMBSTONE": BACKOFF + GIVE_UP_SUM - RESEND_TIMEOUT + 1}


def timer_order_errors(config):
    tick_ns = config.tick_cycles * CLOCK_NS
    give_up = config.probe_limit * config.probe_timeout
    whole = config.backoff + 2 * give_up + config.probe_timeout + WHEEL_LATENESS + ROUND_TRIP
    window_ticks = 2048 * 256 / LINE_RATE_BYTES_PER_NS / tick_ns
    granted_ticks = 8 * config.grant_window / LINE_RATE_BYTES_PER_NS / tick_ns
    rows = [
        ("PROBE_TIMEOUT + round trip below 2,048 messages at line rate",
         config.probe_timeout + ROUND_TRIP < window_ticks),
        ("the whole sum below HOLE_TIMEOUT", whole < config.hole_timeout),
        ("the sum without BACKOFF below TOMBSTONE", whole - config.backoff < config.tombstone),
        ("the whole sum below RESEND_TIMEOUT + TOMBSTONE", whole < config.resend_timeout + config.tombstone),
        ("give-up time at least the wheel lateness", give_up >= WHEEL_LATENESS),
        ("RESEND_TIMEOUT above eight GRANT_WINDOWs and a round trip",
         config.resend_timeout > granted_ticks + ROUND_TRIP),
        ("round trip plus 7 ticks within the send guard", ROUND_TRIP + 7 <= SEND_GUARD),
        ("RESEND_TIMEOUT at least twice the send guard", config.resend_timeout >= 2 * SEND_GUARD),
    ]
    return [f"registers break the timer order row '{name}'" for name, kept in rows if not kept]


class RefusedThenHeld:
    """Peer 2 holds the engine's only inbound slot. Packet 0 of peer 1 is refused, the slot is then freed and the
    held packet 1 allocates, and only then does the refusal reach peer 1. Everything the engine sends peer 1
    about the message afterwards is lost."""

    def __init__(self, tb, verdicts):
        self.tb = tb
        self.verdicts = verdicts
        self.state = "refusal"
        self.blocker = None
        self.held = None
        self.refusal = None
        self.msn = None
        self.released_at = None
        self.allocated_at = None
        self.taken_at = None
        self.backoff_end = None
        self.lost = []
        self.errors = []
        self.seen = 0

    def about_target(self, header):
        return header.msg_len == LENGTH and self.msn is not None and header.msn == self.msn

    def __call__(self, packet):
        header = packet.header
        local = self.tb.local_id
        data = header.type == defs.DATA and not header.probe and not header.retransmit
        if data and header.src_id == 2 and header.offset == defs.MTU and self.blocker is None:
            self.blocker = packet
            return True
        if data and header.src_id == 1 and header.msg_len == LENGTH and header.offset == defs.MTU and self.held is None:
            self.held = packet
            self.msn = header.msn
            return True
        if header.src_id != local or header.dst_id != 1 or not self.about_target(header):
            return False
        if header.type == defs.BUSY and header.code == defs.BUSY_NO_ROOM and self.refusal is None:
            self.refusal = packet
            return True
        if self.taken_at is not None:
            self.lost.append((self.tb.cycle, header))
            return True
        return False

    def step(self, cycle):
        tb = self.tb
        if self.state == "refusal" and self.refusal is not None:
            tb.rx.push(self.blocker)
            self.state = "release"
        elif self.state == "release":
            log = tb.tx.log
            for sent, header in log[self.seen:]:
                if header.type == defs.ACK and header.code == defs.ACK_OK and header.dst_id == 2:
                    self.released_at = sent
            self.seen = len(log)
            # the release deletes the lookup entry before the slot is free again
            if self.released_at is not None and cycle >= self.released_at + tb.config.tick_cycles:
                tb.rx.push(self.held)
                self.state = "allocate"
        elif self.state == "allocate":
            for when, kind, header in self.verdicts:
                if header is self.held.header:
                    self.allocated_at = when if kind == defs.RXD_STORE else None
                    self.state = "deliver"
                    if kind != defs.RXD_STORE:
                        self.errors.append(f"packet 1 got verdict {kind} after the release, so the message was "
                                           f"not held and the case was not reached")
                        self.state = "done"
        elif self.state == "deliver":
            peer = tb.peers[1]
            peer.receive(self.refusal, cycle)
            message = next((m for m in peer.outbound.values() if m.length == LENGTH), None)
            if message is not None and message.attempt == 1 and message.backoff_until is not None:
                self.taken_at = cycle
                self.backoff_end = message.backoff_until * peer.config.tick_cycles
            else:
                self.errors.append("peer 1 did not take the refusal, so the case was not reached")
            self.state = "done"


@cocotb.test()
async def test_refused_then_tombstoned(dut):
    config = Config(**{name.lower(): value for name, value in REGISTERS.items()})
    errors = timer_order_errors(config)
    tb = Testbench(dut, seed=5401, peer_count=2, ready_percent=85, axi_ready_percent=80, delay=200, jitter=200,
                   watchdog_cycles=60000, config=config)
    verdicts = record_verdicts(tb)
    case = RefusedThenHeld(tb, verdicts)
    tb.fabric.drop_filter = case
    tb.cycle_hooks.append(case.step)
    await tb.start(registers=REGISTERS)
    learn_engine(tb)
    tick = config.tick_cycles

    # the blocker takes the only slot before the message is posted
    tb.post_peer(2, BLOCKER_LENGTH)
    await wait_until(dut.clk, lambda: case.blocker is not None and any(
        h.src_id == 2 for _, h in tb.rx.accept_log), "the blocker's first packet", step=16)
    await ClockCycles(dut.clk, 4 * tick)
    cookie = tb.post_peer(1, LENGTH)
    await wait_until(dut.clk, lambda: case.state == "done", "the refusal delivered", max_cycles=40 * tick, step=16)
    cycles = await tb.drain(max_cycles=3_000_000)

    # the tombstone outlives the drain, and STATUS.IDLE shows its release
    idle_at = None
    limit = tb.cycle + (config.tombstone + 2 * WHEEL_LATENESS) * tick
    while tb.cycle < limit:
        if (await tb.host.read("STATUS")) & 2:
            idle_at = tb.cycle
            break
        await ClockCycles(dut.clk, tick)

    errors += case.errors
    peer = tb.peers[1]
    msn = case.msn
    ends = [c for c in peer.completions if c.kind == defs.CPL_KIND_TX and c.cookie == cookie]
    status = ends[0].status if len(ends) == 1 else None
    delivered = [entry for entry in tb.rx.delivered if entry[0] == 1 and entry[1] == msn]
    rx_ends = [c.status for c in tb.host.completions if c.kind == defs.CPL_KIND_RX and c.peer_id == 1 and c.msn == msn]
    sent = [(cycle, h) for cycle, h in tb.tx.log if h.dst_id == 1 and h.msn == msn and h.msg_len == LENGTH]
    acks_ok = [cycle for cycle, h in sent if h.type == defs.ACK and h.code == defs.ACK_OK]
    aborts = [cycle for cycle, h in sent if h.type == defs.ACK and h.code == defs.ACK_ABORTED]
    resends = [cycle for cycle, h in sent if h.type == defs.RESEND]
    end_index = next((index for index, d in enumerate(tb.rx.verdict_log) if d.kind == defs.RXD_END
                      and d.src_id == 1 and d.msn == msn and d.status == defs.ST_TIMEOUT), None)
    tombstone_at = tb.rx.verdict_cycles[end_index] if end_index is not None else None
    arrivals = [cycle for cycle, h in tb.rx.accept_log if h.src_id == 1 and h.msn == msn and h.msg_len == LENGTH]
    restarted = [cycle for cycle, h in tb.rx.accept_log if h.src_id == 1 and h.msn == msn and h.msg_len == LENGTH
                 and h.type == defs.DATA and not h.probe and h.attempt == 1]

    # the case: refusal taken after packet 1 allocated, tombstone made inside the backoff
    if len(ends) != 1:
        errors.append(f"peer 1 has {len(ends)} completions for the message")
    if case.allocated_at is None or case.taken_at is None:
        errors.append("the refusal was not taken after packet 1 allocated, so the case was not reached")
    elif tombstone_at is None or not case.taken_at < tombstone_at < case.backoff_end:
        errors.append(f"tombstone at cycle {tombstone_at}, outside the backoff from {case.taken_at} to "
                      f"{case.backoff_end}, so the case was not reached")
    if not restarted:
        errors.append("the restarted attempt never reached the engine, so the tombstone was not met")

    # outcomes agree
    if len(delivered) > 1:
        errors.append(f"the engine delivered MSN {msn} {len(delivered)} times")
    if (status == defs.ST_OK) != bool(delivered):
        errors.append(f"peer 1 ended {defs.STATUS_NAMES.get(status, status)} while the engine delivered the "
                      f"message {len(delivered)} times")
    if acks_ok and defs.ST_TIMEOUT in rx_ends:
        errors.append(f"ACK OK at cycles {acks_ok} for MSN {msn}, which the engine aborted")
    expect = {(1, cookie): (status, rx_ends[0] if rx_ends else None)} if status not in (None, defs.ST_OK) else None
    errors += await tb.check_outcome(replay=False, expect=expect)

    last_arrival = arrivals[-1] if arrivals else None
    release_bound = tombstone_at + config.tombstone * tick if tombstone_at is not None else None
    margin = f"{(release_bound - last_arrival) / tick:.1f}" if release_bound and last_arrival else None
    idle_ticks = f"{(idle_at - tombstone_at) / tick:.1f}" if idle_at and tombstone_at else None
    into = f"{(tombstone_at - case.taken_at) / tick:.1f}" if tombstone_at and case.taken_at else None
    reached = not any("not reached" in error for error in errors)
    tb.log.info(
        f"refused then tombstoned, case {'reached' if reached else 'not reached'}: {tb.summary(cycles)}; registers {REGISTERS}; MSN {msn}, refusal held in the "
        f"fabric until packet 1 allocated at cycle {case.allocated_at}, refusal taken at {case.taken_at}, backoff "
        f"end {case.backoff_end}; RESENDs {resends}, tombstone (END TIMEOUT) at {tombstone_at}, "
        f"{into} ticks into the "
        f"backoff of {BACKOFF}; engine ACK ABORTED at {aborts}, lost on the way to peer 1 {len(case.lost)}; restarted "
        f"DATA at the engine {restarted}; peer 1 ended {defs.STATUS_NAMES.get(status, status)}, engine RX "
        f"{[defs.STATUS_NAMES.get(s, s) for s in rx_ends]}, deliveries {len(delivered)}, ACK OK {acks_ok}; last "
        f"header of peer 1 about the message at {last_arrival}, {margin} ticks before the earliest tombstone "
        f"release; engine idle {idle_ticks} ticks after the tombstone (TOMBSTONE {config.tombstone})")
    assert_clean(tb, errors)
