import collections
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.neighbours import answer_errors, answer_key
from env.testbench import Testbench, wait_until
from model import Config, defs
from model.wire import Header, Packet
from tests.test_incast import RETRANSMIT_BOUND, assert_clean, grant_errors, resend_errors, retransmission_figures, \
    start_directed
from tests.test_loss import Refuser, start_sender
from tests.test_recovery import engine_retransmission, ticks

warnings.filterwarnings("ignore", category=DeprecationWarning)

# expiry lateness of the outbound table's timers under full load
LATENESS_CYCLES = 9732
# header latency through the transmit port and the receive input at the benches' ready percentages
PORT_SLACK_CYCLES = 64
GIVE_UP_LIMIT = 1 << 15


def engine_data(tb, length):
    return [(cycle, h) for cycle, h in tb.tx.log if h.type == defs.DATA and h.msg_len == length]


def refusal_for(tb, data, code, attempt):
    peer = tb.peers[data.dst_id]
    header = Header(type=defs.BUSY, code=code, priority=7, receiver=1, src_id=data.dst_id, dst_id=data.src_id,
                    src_inc=peer.incarnation, dst_inc=data.src_inc, msn=data.msn, handle=data.handle,
                    msg_len=data.msg_len, attempt=attempt)
    return Packet(header)


def accepted_at(tb, pushed, match):
    return next((cycle for cycle, h in tb.rx.accept_log if cycle >= pushed and match(h)), None)


# a final PROBE refused again


class FinalRefuser:
    """Refuses every attempt of one message with NO_ROOM up to BUSY_LIMIT, answers its final PROBEs with the codes
    of a plan, and lets the PROBEs after the plan reach the peer. The first final refusal is followed by a stale
    refusal of the attempt before and by a RESEND of attempt 0, as the receiver's own pass would send it."""

    def __init__(self, tb, length, limit, final_plan):
        self.tb = tb
        self.length = length
        self.limit = limit
        self.final_plan = list(final_plan)
        self.attempts = []
        self.refusals = []
        self.finals = []
        self.stray = []
        self.resends = []

    def refuse(self, data, code):
        refusal = refusal_for(self.tb, data, code, data.attempt)
        self.refusals.append((self.tb.cycle, refusal.header))
        self.tb.rx.push(refusal)

    def __call__(self, packet):
        header = packet.header
        if header.type != defs.DATA or header.src_id != self.tb.local_id or header.msg_len != self.length:
            return False
        if header.attempt >= self.limit:
            if not header.probe:
                self.stray.append((self.tb.cycle, header))
                return False
            index = len(self.finals)
            self.finals.append((self.tb.cycle, header))
            if index < len(self.final_plan):
                self.refuse(header, self.final_plan[index])
                if index == 0:
                    self.tb.rx.push(refusal_for(self.tb, header, defs.BUSY_NO_ROOM, self.limit - 1))
                    resend = refusal_for(self.tb, header, 0, 0).header.copy(type=defs.RESEND, length=4096)
                    self.resends.append((self.tb.cycle, resend))
                    self.tb.rx.push(Packet(resend))
                return True
            return False
        if header.offset == 0 and not (header.probe or header.retransmit):
            self.attempts.append((self.tb.cycle, header))
            self.refuse(header, defs.BUSY_NO_ROOM)
        return True


@cocotb.test()
async def test_final_refused_again(dut):
    # The first final PROBE is refused NO_ROOM and the second WINDOW, the only refusal a receiver gives a PROBE.
    # The third reaches the peer, whose table is full and which answers it with the stateless RESEND all the same.
    limit = 3
    backoff = 2
    length = 3 * 4096 - 5
    registers = {"BUSY_LIMIT": limit, "BACKOFF": backoff}
    tb, monitor, dropped_before = await start_sender(dut, seed=5101, registers=registers)
    tick = tb.config.tick_cycles
    plan = [defs.BUSY_NO_ROOM, defs.BUSY_WINDOW]
    tb.peers[1].config = Config(inbound_limit=0)
    refuser = FinalRefuser(tb, length, limit, plan)
    tb.fabric.drop_filter = refuser
    cookie = tb.post_rtl(1, length)
    cycles = await tb.drain(max_cycles=400_000)
    await ClockCycles(dut.clk, 300)
    tb.host.take_completions()

    errors = []
    attempts = [h.attempt for _, h in refuser.attempts]
    if attempts != list(range(limit)):
        errors.append(f"offset-0 DATA with attempts {attempts}, expected 0 to {limit - 1}")
    finals = [h.attempt for _, h in refuser.finals]
    expected_finals = list(range(limit, limit + len(plan) + 1))
    if finals != expected_finals:
        errors.append(f"final PROBEs with attempts {finals}, expected {expected_finals}: each refusal taken in the "
                      f"final state backs off and is followed by one more PROBE")
    if refuser.stray:
        errors.append(f"DATA sent in the final state: {[h.describe() for _, h in refuser.stray[:3]]}")

    # each final refusal is followed by one PROBE after BACKOFF, and nothing of the message between them
    final_refusals = [(cycle, h) for cycle, h in refuser.refusals if h.attempt >= limit]
    spacing = []
    for pushed, refusal in final_refusals:
        taken = accepted_at(tb, pushed, lambda h, r=refusal: h is r)
        later = [(cycle, h) for cycle, h in engine_data(tb, length) if taken is not None and cycle > taken]
        if taken is None or not later:
            errors.append(f"nothing of the message after the refusal {refusal.describe()} (taken at cycle {taken})")
            continue
        cycle, header = later[0]
        spacing.append(cycle - taken)
        if not header.probe or header.attempt != refusal.attempt + 1:
            errors.append(f"after the refusal taken at cycle {taken}, the message sent {header.describe()}, expected "
                          f"a PROBE of attempt {refusal.attempt + 1}")
        if cycle - taken < (backoff - 1) * tick or cycle - taken > (backoff + 1) * tick + LATENESS_CYCLES:
            errors.append(f"PROBE {cycle - taken} cycles after the refusal taken at cycle {taken}, expected BACKOFF "
                          f"({backoff * tick} cycles) plus at most the timer lateness")

    ends = [c for c in tb.rtl_completions() if c.cookie == cookie]
    aborts = [h for _, h in tb.tx.log if h.type == defs.ACK and h.code == defs.ACK_ABORTED and not h.receiver
              and h.msg_len == length]
    if [c.status for c in ends] != [defs.ST_NO_ROOM]:
        errors.append(f"TX completions {[c.describe() for c in ends]}, expected one NO_ROOM")
    if len(aborts) != 1:
        errors.append(f"{len(aborts)} ACK ABORTED from the engine for the message, expected 1")
    # the stale refusal is the only control dropped, and the RESEND of another attempt finds nothing sent
    dropped = await tb.host.read("CTRL_DROPPED") - dropped_before
    if dropped != 1:
        errors.append(f"CTRL_DROPPED rose by {dropped}, expected 1 for the stale refusal")
    resend_at = refuser.resends[0][0] if refuser.resends else None
    not_sent = [(h.offset, h.length) for cycle, h in tb.tx.log if h.type == defs.BUSY and h.code == defs.BUSY_NOT_SENT
                and h.msg_len == length and resend_at is not None and cycle > resend_at]
    if not_sent != [(0, 4096)]:
        errors.append(f"BUSY NOT_SENT ranges {not_sent} after the RESEND of attempt 0, expected [(0, 4096)]")
    engine_retransmission(tb, errors, "final PROBE refused again")
    errors += await tb.check_outcome(expect_engine={cookie: defs.ST_NO_ROOM})
    tb.log.info(f"final PROBE refused again: {tb.summary(cycles)}; attempts {attempts}, final PROBEs {finals}, "
                f"PROBE after each final refusal at {spacing} cycles, BUSY NOT_SENT {not_sent}, CTRL_DROPPED "
                f"+{dropped}, end {[c.describe() for c in ends]}")
    assert_clean(tb, errors)


# a GRANT during the final backoff


class DuplicateAtLimit:
    """Refuses every attempt of one message with NO_ROOM up to BUSY_LIMIT. Packet 0 of the last attempt is
    duplicated by the fabric: one copy is refused and the other goes on to the peer with the rest of the attempt."""

    def __init__(self, tb, length, limit):
        self.tb = tb
        self.length = length
        self.limit = limit
        self.attempts = []
        self.refusals = []

    def __call__(self, packet):
        header = packet.header
        if header.type != defs.DATA or header.src_id != self.tb.local_id or header.msg_len != self.length:
            return False
        if header.attempt >= self.limit:
            return False
        if header.offset == 0 and not (header.probe or header.retransmit):
            self.attempts.append((self.tb.cycle, header))
            refusal = refusal_for(self.tb, header, defs.BUSY_NO_ROOM, header.attempt)
            self.refusals.append((self.tb.cycle, refusal.header))
            self.tb.rx.push(refusal)
        return header.attempt < self.limit - 1 or header.probe


class LateRefusalAtLimit(DuplicateAtLimit):
    """As above, but the refusal of the last attempt comes back late and only packet 0 of that attempt reaches the
    peer, so that the PROBE sent meanwhile is answered BUSY WAITING."""

    def __init__(self, tb, length, limit, delay):
        super().__init__(tb, length, limit)
        self.delay = delay
        self.due = []

    def __call__(self, packet):
        header = packet.header
        if header.type != defs.DATA or header.src_id != self.tb.local_id or header.msg_len != self.length:
            return False
        if header.attempt != self.limit - 1:
            return super().__call__(packet)
        if header.probe:
            return False
        if header.offset == 0 and not header.retransmit:
            self.attempts.append((self.tb.cycle, header))
            refusal = refusal_for(self.tb, header, defs.BUSY_NO_ROOM, header.attempt)
            self.due.append((self.tb.cycle + self.delay, refusal))
            return False
        return True

    def on_cycle(self, cycle):
        while self.due and self.due[0][0] <= cycle:
            refusal = self.due.pop(0)[1]
            self.refusals.append((cycle, refusal.header))
            self.tb.rx.push(refusal)


def final_answer_errors(tb, refuser, cookie, backoff, answer, name):
    """The answer arrives within the final backoff, and the message then sends DATA from offset 0, is delivered
    once and ends OK."""
    tick = tb.config.tick_cycles
    length = refuser.length
    limit = refuser.limit
    errors = []
    attempts = [h.attempt for _, h in refuser.attempts]
    if attempts != list(range(limit)):
        errors.append(f"{name}: offset-0 DATA with attempts {attempts} before the final state, expected 0 to "
                      f"{limit - 1}")
    last_pushed, last_refusal = refuser.refusals[-1] if refuser.refusals else (None, None)
    final_at = accepted_at(tb, last_pushed, lambda h: h is last_refusal) if last_refusal else None
    answers = [cycle for cycle, h in tb.rx.accept_log if answer(h) and h.msg_len == length
               and final_at is not None and cycle > final_at]
    answer_at = answers[0] if answers else None
    if final_at is None or answer_at is None or answer_at - final_at >= backoff * tick:
        errors.append(f"{name}: final refusal taken at cycle {final_at}, first answer at {answer_at}, not within the "
                      f"final backoff of {backoff * tick} cycles, so the case did not run")

    # the message leaves the final state: its next packet is DATA from offset 0, never a final PROBE
    after = [(cycle, h) for cycle, h in engine_data(tb, length) if answer_at is not None and cycle > answer_at]
    restart = after[0] if after else None
    if restart is None or restart[1].probe or restart[1].offset != 0 or restart[1].attempt != limit:
        errors.append(f"{name}: first packet after the answer {restart[1].describe() if restart else None}, expected "
                      f"DATA at offset 0 of attempt {limit}")
    elif restart[0] - final_at > (backoff + 1) * tick + LATENESS_CYCLES:
        errors.append(f"{name}: restart {restart[0] - final_at} cycles after the final refusal, later than its "
                      f"backoff")
    sent = sorted({h.offset for _, h in after if not h.probe})
    if sent != list(range(0, length, 4096)):
        errors.append(f"{name}: offsets sent after the restart {sent}, expected the whole message")

    ends = [c for c in tb.rtl_completions() if c.cookie == cookie]
    msn = refuser.attempts[-1][1].msn if refuser.attempts else None
    delivered = [d for d in tb.peers[1].deliveries if d.src_id == tb.local_id and d.msn == msn]
    if [c.status for c in ends] != [defs.ST_OK] or len(delivered) != 1:
        errors.append(f"{name}: TX completions {[c.describe() for c in ends]}, peer deliveries {len(delivered)}, "
                      f"expected one OK and one delivery")
    restart_at = restart[0] if restart else None
    tb.log.info(f"{name}: attempts {attempts}, final refusal taken at {final_at}, answer at {answer_at}, restart at "
                f"{restart_at} ({restart_at - final_at if restart_at and final_at else None} cycles after the "
                f"refusal), end {[c.describe() for c in ends]}")
    return errors


@cocotb.test()
async def test_grant_in_final_backoff(dut):
    # An allowance of two packets, so that the copy that reaches the peer makes it grant the rest, and a backoff
    # of 20 ticks, longer than the round trip of that GRANT. The second message fits the allowance, and its PROBE
    # leaves 2 ticks into the last attempt, ahead of a refusal that comes back after 5 ticks. PROBE_LIMIT keeps
    # the give-up time at 120 ticks, because one shorter than BACKOFF plus PROBE_TIMEOUT would end the message
    # at the first expiry after a backoff.
    limit = 3
    backoff = 20
    unscheduled = 2 * 4096
    registers = {"BUSY_LIMIT": limit, "BACKOFF": backoff, "UNSCHED_BYTES": unscheduled}
    tb, monitor, dropped_before = await start_sender(dut, seed=5201, registers=registers)
    tick = tb.config.tick_cycles
    tb.peers[1].config = Config(unsched_bytes=unscheduled)
    errors = []

    granted = DuplicateAtLimit(tb, 5 * 4096, limit)
    tb.fabric.drop_filter = granted
    cookie = tb.post_rtl(1, granted.length)
    cycles = await tb.drain(max_cycles=400_000)
    await ClockCycles(dut.clk, 300)
    tb.host.take_completions()
    errors += final_answer_errors(tb, granted, cookie, backoff, lambda h: h.type == defs.GRANT, "GRANT")

    await tb.host.write("CTRL", 0)
    await tb.host.write("PROBE_TIMEOUT", 2)
    await tb.host.write("PROBE_LIMIT", 60)
    await tb.host.write("CTRL", 1)
    waiting = LateRefusalAtLimit(tb, unscheduled, limit, 5 * tick)
    tb.fabric.drop_filter = waiting
    tb.cycle_hooks.append(waiting.on_cycle)
    cookie = tb.post_rtl(1, waiting.length)
    cycles += await tb.drain(max_cycles=400_000)
    await ClockCycles(dut.clk, 300)
    tb.host.take_completions()
    errors += final_answer_errors(tb, waiting, cookie, backoff,
                                  lambda h: h.type == defs.BUSY and h.code == defs.BUSY_WAITING, "BUSY WAITING")

    # only answers that arrive after the ACK OK freed the slot are dropped
    stale = 0
    for refuser in (granted, waiting):
        about = [(cycle, h) for cycle, h in tb.rx.accept_log if h.receiver and h.msg_len == refuser.length]
        done = next((cycle for cycle, h in about if h.type == defs.ACK), None)
        stale += sum(1 for cycle, _ in about if done is not None and cycle > done)
    dropped = await tb.host.read("CTRL_DROPPED") - dropped_before
    if dropped != stale:
        errors.append(f"CTRL_DROPPED rose by {dropped}, expected {stale} for the answers after the ACK OK")
    engine_retransmission(tb, errors, "answers in the final backoff")
    errors += await tb.check_outcome()
    tb.log.info(f"answers in the final backoff: {tb.summary(cycles)}; CTRL_DROPPED +{dropped}, answers after the "
                f"ACK OK {stale}")
    assert_clean(tb, errors)


# the give-up time saturated at 2^15 ticks


async def give_up_run(tb, probe_timeout, probe_limit, length, errors):
    """One message to a peer that never answers, timed from its first packet to its ACK ABORTED. Returns its cookie,
    or None when it did not give up in time."""
    tick = tb.config.tick_cycles
    await tb.host.write("CTRL", 0)
    await tb.host.write("PROBE_TIMEOUT", probe_timeout)
    await tb.host.write("PROBE_LIMIT", probe_limit)
    await tb.host.write("CTRL", 1)
    cookie = tb.post_rtl(1, length)
    product = probe_timeout * probe_limit
    ceiling = (GIVE_UP_LIMIT + probe_timeout + 1) * tick + LATENESS_CYCLES + PORT_SLACK_CYCLES
    await wait_until(tb.dut.clk, lambda: engine_data(tb, length), "the first packet", step=4)
    first = engine_data(tb, length)[0][0]

    def given_up():
        return any(h.type == defs.ACK and h.msg_len == length for _, h in tb.tx.log)

    # the wrapped product ends it early and an unsaturated one never, which the ceiling catches
    try:
        await wait_until(tb.dut.clk, given_up, "the give-up", max_cycles=ceiling + 2000, step=16)
    except AssertionError as error:
        errors.append(f"PROBE_TIMEOUT {probe_timeout}, PROBE_LIMIT {probe_limit}: {error}")
        return None
    await tb.drain(max_cycles=20_000)
    abort_at = next(cycle for cycle, h in tb.tx.log if h.type == defs.ACK and h.msg_len == length)
    elapsed = abort_at - first
    floor = (GIVE_UP_LIMIT - 1) * tick - PORT_SLACK_CYCLES
    probes = [cycle for cycle, h in engine_data(tb, length) if h.probe]
    gaps = [later - earlier for earlier, later in zip([first] + probes, probes)]
    if elapsed < floor or elapsed > ceiling:
        errors.append(f"PROBE_TIMEOUT {probe_timeout}, PROBE_LIMIT {probe_limit} (product {product}, "
                      f"{product % (1 << 16)} in 16 bits): give-up {elapsed} cycles ({ticks(tb, elapsed):.1f} ticks) "
                      f"after the first packet, expected {floor} to {ceiling}")
    if gaps and min(gaps) < (probe_timeout - 1) * tick:
        errors.append(f"PROBEs {min(gaps)} cycles apart, below PROBE_TIMEOUT")
    ends = [c for c in tb.rtl_completions() if c.cookie == cookie]
    if [c.status for c in ends] != [defs.ST_TIMEOUT]:
        errors.append(f"TX completions {[c.describe() for c in ends]}, expected one TIMEOUT")
    tb.log.info(f"PROBE_TIMEOUT {probe_timeout}, PROBE_LIMIT {probe_limit} (product {product}): give-up "
                f"{elapsed} cycles ({ticks(tb, elapsed):.1f} ticks) after the first packet, {len(probes)} PROBEs "
                f"{min(gaps, default=0)} to {max(gaps, default=0)} cycles apart, window {floor} to {ceiling}")
    return cookie


@cocotb.test()
async def test_give_up_saturation(dut):
    # A tick of 4 cycles keeps 2^15 ticks within the run time. The first pair arms each deadline less than 256
    # ticks ahead, where the wheel's lateness bound holds, and its product of 51,000 is 18,232 in 15 bits. The
    # second gives 76,500, which is 10,964 in 16 bits, and an unsaturated time that a 16-bit age never reaches.
    tick = 4

    def drop(packet):
        return packet.header.dst_id == 1

    # no grant monitor, which would cost a callback in every cycle of a long run with nothing to grant
    tb = Testbench(dut, seed=5301, peer_count=1, ready_percent=85, delay=200, jitter=200, watchdog_cycles=60000)
    tb.fabric.drop_filter = drop
    await tb.start(registers={"TICK_CYCLES": tick})
    tb.config = Config(tick_cycles=tick)
    tb.tx.hdr_ready.percent = 100
    errors = []
    expect = {}
    for probe_timeout, probe_limit, length in ((200, 255, 1000), (300, 255, 2000)):
        cookie = await give_up_run(tb, probe_timeout, probe_limit, length, errors)
        if cookie is not None:
            expect[cookie] = defs.ST_TIMEOUT
    engine_retransmission(tb, errors, "give-up saturation")
    errors += await tb.check_outcome(replay=False, expect_engine=expect)
    tb.log.info(f"give-up saturation: {tb.summary(tb.cycle)}")
    assert_clean(tb, errors)


# a sender's ACK ABORTED past the window end


def replay_errors(tb):
    errors = list(tb.rx.verdict_mismatches[:10])
    sent = collections.Counter(answer_key(h) for _, h in tb.tx.log if h.receiver and h.src_inc == tb.incarnation)
    errors += answer_errors(tb.rx.expected_answers, sent, (), tb.rx.loose_answers)
    return errors


class LostAnswers:
    """Drops every packet of one message from the peer, and every answer to another."""

    def __init__(self, tb):
        self.tb = tb
        self.lost_msn = None
        self.unanswered_msn = None
        self.unanswered_data = None

    def __call__(self, packet):
        header = packet.header
        if header.src_id == 1 and header.msn == self.lost_msn:
            return True
        if header.src_id == 1 and header.msn == self.unanswered_msn and header.type == defs.DATA:
            if self.unanswered_data is None and not header.probe:
                self.unanswered_data = packet
            return False
        return header.dst_id == 1 and header.msn == self.unanswered_msn


@cocotb.test()
async def test_abort_past_window(dut):
    # Within the fabric's bounds no DATA copy of a given-up message arrives after its MSN enters the window, so
    # it cannot be delivered after its sender's TIMEOUT. This runs that part, then offers two copies that the
    # fabric held back far past its round trip.
    tb, monitor = await start_directed(dut, seed=5401, peer_count=1)
    tick = tb.config.tick_cycles
    hole_timeout = tb.config.hole_timeout
    peer = tb.peers[1]
    lost = LostAnswers(tb)
    tb.fabric.drop_filter = lost
    dropped_before = await tb.host.read("CTRL_DROPPED")

    # MSN 0 is lost whole and holds the base word
    lost.lost_msn = 0
    hole = tb.post_peer(1, 1)
    await wait_until(dut.clk, lambda: len(peer.sent_log) > 0, "the lost message sent", step=4)
    fillers = [tb.post_peer(1, 1) for _ in range(defs.WINDOW - 1)]
    fillers = set(fillers)
    await wait_until(dut.clk, lambda: len({c.cookie for c in peer.completions} & fillers) == len(fillers),
                     "the fillers delivered", max_cycles=300_000, step=64)

    # MSN 2048 lies at the window end, and every answer to it is lost until its sender gives up. The peer gives
    # up after 12 ticks from here on, so that it does so well within HOLE_TIMEOUT of the hole clock's start.
    peer.config = Config(probe_timeout=3, probe_limit=4)
    lost.unanswered_msn = defs.WINDOW
    late_length = 2000
    given_up = tb.post_peer(1, late_length)

    def abort_taken():
        return any(h.type == defs.ACK and h.code == defs.ACK_ABORTED and not h.receiver and h.msn == defs.WINDOW
                   for _, h in tb.rx.accept_log)

    await wait_until(dut.clk, abort_taken, "the sender's ACK ABORTED", max_cycles=100_000, step=16)
    abort_at = next(cycle for cycle, h in tb.rx.accept_log if h.type == defs.ACK and h.msn == defs.WINDOW)
    past_at = next(cycle for cycle, h in tb.rx.accept_log if h.type == defs.DATA and h.msn >= 64)
    await ClockCycles(dut.clk, 200)
    dropped_abort = await tb.host.read("CTRL_DROPPED") - dropped_before

    # a later message past the window end, once the hole has expired, skips the base word
    await ClockCycles(dut.clk, max(0, past_at + (hole_timeout + 4) * tick - tb.cycle))
    lost.unanswered_msn = None
    after = tb.post_peer(1, 1)
    cycles = await tb.drain(max_cycles=300_000)
    await ClockCycles(dut.clk, 300)
    tb.host.take_completions()

    errors = []
    if abort_at - past_at >= hole_timeout * tick:
        errors.append(f"the sender's ACK ABORTED arrived {abort_at - past_at} cycles after the hole clock started, "
                      f"past HOLE_TIMEOUT, so it did not meet the window end")
    if dropped_abort != 1 or dropped_abort != tb.shadow.counters["CTRL_DROPPED"]:
        errors.append(f"CTRL_DROPPED rose by {dropped_abort} up to the sender's ACK ABORTED past the window end, "
                      f"expected 1, model {tb.shadow.counters['CTRL_DROPPED']}")
    msns = {c.cookie: c.msn for c in peer.completions if c.kind == defs.CPL_KIND_TX}
    if msns.get(given_up) != defs.WINDOW or msns.get(after) != defs.WINDOW + 1:
        errors.append(f"MSNs {msns.get(given_up)} and {msns.get(after)}, expected {defs.WINDOW} and "
                      f"{defs.WINDOW + 1}, so the case did not run")
    expect = {(1, hole): (defs.ST_TIMEOUT, None), (1, given_up): (defs.ST_TIMEOUT, None)}
    errors += await tb.check_outcome(expect=expect)
    within = len(errors)

    # two late copies of the given-up message: delivered at most once, byte-exact
    copy = lost.unanswered_data
    for _ in range(2):
        if copy is not None:
            tb.rx.push(Packet(copy.header.copy(), copy.payload, duplicate=True))
            await wait_until(dut.clk, lambda: not (tb.rx.queue or tb.rx.offered), "the late copy taken", step=1)
    await ClockCycles(dut.clk, 600)
    tb.host.take_completions()
    payload = tb.peer_posted[(1, given_up)]["payload"]
    delivered = [p for src, msn, p, _ in tb.rx.delivered if src == 1 and msn == defs.WINDOW]
    completions = [c.status for c in tb.host.completions if c.kind == defs.CPL_KIND_RX and c.msn == defs.WINDOW]
    if copy is None:
        errors.append("no DATA of the given-up message was seen, so no late copy was offered")
    elif len(delivered) > 1 or any(p != payload for p in delivered):
        errors.append(f"given-up message delivered {len(delivered)} times, byte-exact "
                      f"{all(p == payload for p in delivered)}")
    # the window rule delivers the first copy of an unseen MSN and answers the second ACK OK
    if copy is not None and (len(delivered) != 1 or completions != [defs.ST_OK]):
        errors.append(f"late copies: {len(delivered)} deliveries and RX completions {completions}, expected the "
                      f"window rule's one delivery")
    errors += replay_errors(tb)
    errors += resend_errors(tb)[0]
    errors += grant_errors(tb)[0]
    flagged, sent_again, dropped = retransmission_figures(tb)
    if flagged > RETRANSMIT_BOUND * dropped:
        errors.append(f"the peer retransmitted {flagged} bytes for {dropped} dropped bytes")
    if tb.rx.outstanding:
        errors.append(f"{len(tb.rx.outstanding)} payload headers got no verdict")
    tb.log.info(f"sender ACK ABORTED past the window end: {tb.summary(cycles)}; hole clock started at {past_at}, "
                f"ACK ABORTED taken at {abort_at} ({ticks(tb, abort_at - past_at):.0f} ticks later), CTRL_DROPPED "
                f"+{dropped_abort}, errors within the fabric's bounds {within}, late copies delivered "
                f"{len(delivered)} times with RX completions {completions}, retransmitted {flagged} bytes for "
                f"{dropped} dropped")
    assert_clean(tb, errors)


# a backoff that runs into the give-up time


@cocotb.test()
async def test_backoff_into_give_up(dut):
    # BACKOFF 106 with PROBE_TIMEOUT 15 and PROBE_LIMIT 8, and HOLE_TIMEOUT and TOMBSTONE raised so that the sum of
    # the backoff, the give-up, one PROBE_TIMEOUT, the wheel lateness and a round trip stays below both, keep every
    # rule of the timer order. A one-way delay of 500 cycles keeps the round trip below 2 us, and the transmit port
    # takes about one header in 33 cycles, near the line rate of 4 KiB packets. One refusal, then the restarted
    # attempt is delivered.
    length = 96 * 1024
    registers = {"BACKOFF": 106, "PROBE_TIMEOUT": 15, "PROBE_LIMIT": 8, "HOLE_TIMEOUT": 350, "TOMBSTONE": 250}
    tb, monitor, _ = await start_sender(dut, seed=5501, registers=registers)
    tb.fabric.delay = 500
    tb.fabric.jitter = 0
    refuser = Refuser(tb, length, [defs.BUSY_NO_ROOM])
    tb.fabric.drop_filter = refuser
    tb.tx.hdr_ready.percent = 3
    cookie = tb.post_rtl(1, length)
    cycles = await tb.drain(max_cycles=400_000)
    await ClockCycles(dut.clk, 500)
    tb.host.take_completions()

    errors = []
    refused_at = accepted_at(tb, refuser.refusals[0][0], lambda h: h is refuser.refusals[0][1].header) \
        if refuser.refusals else None
    restarted = [cycle for cycle, h in engine_data(tb, length) if h.attempt == 1 and not h.probe]
    if refused_at is None or not restarted:
        errors.append(f"refusal taken at {refused_at}, restarted DATA at {restarted[:1]}, so the case did not run")
    ends = [c for c in tb.rtl_completions() if c.cookie == cookie]
    msn = refuser.attempts[0][1].msn if refuser.attempts else None
    delivered = [d for d in tb.peers[1].deliveries if d.src_id == tb.local_id and d.msn == msn]
    status = ends[0].status if len(ends) == 1 else None
    if len(delivered) > 1 or (status == defs.ST_OK) != bool(delivered):
        errors.append(f"TX completions {[c.describe() for c in ends]} while the peer delivered the message "
                      f"{len(delivered)} times")
    abort_at = next((cycle for cycle, h in tb.tx.log if h.type == defs.ACK and h.msg_len == length), None)
    acked_at = next((cycle for cycle, h in tb.rx.accept_log if h.type == defs.ACK and h.msg_len == length), None)
    engine_retransmission(tb, errors, "backoff into the give-up time")
    errors += await tb.check_outcome(expect_engine=None if delivered else {cookie: status})

    def since(cycle):
        return f"{ticks(tb, cycle - refused_at):.1f}" if cycle is not None and refused_at is not None else None

    first, last = (restarted[0], restarted[-1]) if restarted else (None, None)
    tb.log.info(f"backoff into the give-up time: {tb.summary(cycles)}; refusal taken at {refused_at}, then in ticks "
                f"restart {since(first)}, last packet {since(last)}, ACK ABORTED {since(abort_at)}, ACK OK taken "
                f"{since(acked_at)}; end {[c.describe() for c in ends]}, peer deliveries {len(delivered)}")
    assert_clean(tb, errors)
