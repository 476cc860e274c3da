import collections
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.neighbours import signal_int
from env.testbench import wait_until
from model import defs
from model.wire import Packet, decode_header
from tests.test_ports_tx import (MTU, TICK_CYCLES, answers_taken, assert_clean, bound_cycles, fill_ring, first_contact,
                                 give_up_cycles, late_descriptor_errors, outcome_errors, single_packet, start_ports,
                                 verdicts_of)

warnings.filterwarnings("ignore", category=DeprecationWarning)

ROUND_TRIP = 100
# a RESEND is served for sure once packet 1 was first sent two 32-tick epochs ago
SETTLE_CYCLES = 70 * TICK_CYCLES
# the timer wheel's share of the worst-case give-up, 346 - (2 x 120 + 15) ticks with the default registers
WHEEL_LATENESS_TICKS = 91
# expiry to header output and give-up to ACK ABORTED, against the tick the rule is written in
SLACK_CYCLES = 2 * TICK_CYCLES
# the neighbour keeps what arrives in a short stall, and drops what arrives in a longer one
STALL_CYCLES = 16


def probe_cycles(tb):
    return tb.config.probe_timeout * tb.config.tick_cycles


def worst_give_up_cycles(tb):
    return (2 * tb.config.give_up + tb.config.probe_timeout + WHEEL_LATENESS_TICKS) * tb.config.tick_cycles


class StalledInput:
    """Records the stretches for which s_axis_rx_hdr_tready stays low, and makes the receive neighbour drop every
    packet that arrives once the input has been not ready for STALL_CYCLES."""

    def __init__(self, tb):
        self.tb = tb
        self.low_since = None
        self.stalls = []
        self.dropped = []
        self.queue = tb.rx.push
        tb.rx.push = self.arrive
        tb.cycle_hooks.append(self.on_cycle)

    def stalled(self):
        return self.low_since is not None and self.tb.cycle - self.low_since >= STALL_CYCLES

    def low_for(self):
        return 0 if self.low_since is None else self.tb.cycle - self.low_since

    def arrive(self, packet):
        if self.stalled():
            self.dropped.append((self.tb.cycle, packet.header))
        else:
            self.queue(packet)

    def on_cycle(self, cycle):
        ready = signal_int(self.tb.dut.s_axis_rx_hdr_tready) == 1
        if not ready and self.low_since is None:
            self.low_since = cycle
        elif ready and self.low_since is not None:
            if cycle - self.low_since >= STALL_CYCLES:
                self.stalls.append((self.low_since, cycle))
            self.low_since = None

    def stall_around(self, cycle):
        return next(((start, end) for start, end in self.stalls if start <= cycle < end), None)


def push_burst(inputs, sender, count=24, length=100):
    # single-packet DATA that each owe an RX completion, queued whatever the input does
    for msn in range(count):
        inputs.queue(single_packet(sender, msn, length))


def engine_headers(watch, dst_id, start=0, stop=None, **fields):
    return [(cycle, h) for cycle, _, h in watch.headers if h.dst_id == dst_id and start <= cycle
            and (stop is None or cycle < stop) and all(getattr(h, name) == value for name, value in fields.items())]


def aborts_to(peer):
    return [(cycle, h) for cycle, h in peer.packets if h.type == defs.ACK and h.code == defs.ACK_ABORTED]


def describe(entry):
    done, completion = entry
    return "no completion" if completion is None else f"{completion.describe()} at cycle {done}"


def hold_descriptors_after(tb, hold, answer):
    # holds the descriptor output, and notes the cycle in hold, once the input has taken the header answer() names
    def on_cycle(cycle):
        taken = answer()
        if hold or taken is None:
            return
        if any(h is taken for _, h in tb.rx.accept_log[-4:]):
            tb.tx.desc_ready.percent = 0
            hold["start"] = cycle

    tb.cycle_hooks.append(on_cycle)


def burst_errors(tb, watch, sender, count, length=100):
    """Every DATA of the burst is taken once and gets one verdict. A stored one has one ACK OK and one RX completion
    OK, and a dropped one neither."""
    errors = []
    taken = collections.Counter(h.msn for _, h in tb.rx.accept_log if h.src_id == sender.peer_id
                                and h.type == defs.DATA)
    if sorted(taken.elements()) != list(range(count)):
        errors.append(f"the input took DATA of peer {sender.peer_id} with MSNs {sorted(taken.elements())}, expected "
                      f"each of 0 to {count - 1} once")
    kinds = collections.defaultdict(list)
    for _, d in verdicts_of(tb, sender.peer_id):
        kinds[d.msn].append(d.kind)
    acks = collections.Counter(h.msn for _, h in sender.packets if h.type == defs.ACK and h.code == defs.ACK_OK)
    rx = collections.Counter(c.msn for _, c in watch.completions if c.kind == defs.CPL_KIND_RX
                             and c.peer_id == sender.peer_id and c.status == defs.ST_OK and c.length == length
                             and c.peer_inc == sender.incarnation)
    others = [h for _, h in sender.packets if not (h.type == defs.ACK and h.code == defs.ACK_OK)]
    for msn in range(count):
        seen = (kinds[msn], acks[msn], rx[msn])
        if seen not in (([defs.RXD_STORE_END], 1, 1), ([defs.RXD_DROP], 0, 0)):
            errors.append(f"MSN {msn} of peer {sender.peer_id}: verdicts {kinds[msn]}, {acks[msn]} ACK OK and "
                          f"{rx[msn]} RX completions OK, expected STORE_END with one of each, or DROP with none")
    if others:
        errors.append(f"{len(others)} other headers to peer {sender.peer_id}, first {others[0].describe()}")
    dropped = sum(1 for msn in range(count) if kinds[msn] == [defs.RXD_DROP])
    return errors, dropped


def long_stalls(inputs, start, stop):
    # stretches of two ticks or more in which the input was not ready
    stalls = [(begin, end) for begin, end in inputs.stalls if end > start and begin < stop]
    if inputs.low_since is not None and inputs.low_since < stop:
        stalls.append((inputs.low_since, inputs.tb.cycle))
    return [(begin, end) for begin, end in stalls if end - begin >= 2 * TICK_CYCLES]


def give_up_window_errors(name, gave_up, last_answer, tb, deferred):
    # the give-up lies one give-up time after the last answer, or two with a deferral, and within the limit's bound
    lowest = last_answer + (2 if deferred else 1) * give_up_cycles(tb) - SLACK_CYCLES
    highest = last_answer + bound_cycles(tb) + SLACK_CYCLES
    if gave_up is None:
        return [f"{name}: no ACK ABORTED, expected one at the give-up"]
    if not lowest <= gave_up <= highest:
        return [f"{name}: ACK ABORTED at cycle {gave_up}, last answer at cycle {last_answer}, expected between "
                f"cycles {lowest} and {highest}"]
    return []


def ok_errors(watch, cookie, name, peer):
    done, completion = watch.completion_of(cookie)
    if completion is None or completion.status != defs.ST_OK or completion.peer_inc != peer.incarnation:
        return [f"{name}: TX completion {describe((done, completion))}, expected OK with peer inc "
                f"{peer.incarnation:#x}, because peer {peer.peer_id} received every packet and answered ACK OK"]
    return []


# a retransmission held at the descriptor output


@cocotb.test()
async def test_retransmission_held(dut):
    # Peer 180 loses packet 1 of a three-packet message and asks for it with a RESEND in its answer to the first
    # PROBE after packet 1 has settled. The descriptor output is held from the cycle that RESEND is taken at the
    # input, so the retransmission's descriptor waits, for four give-up times. Peer 180 keeps the receiver rules:
    # once the sender's ACK ABORTED has arrived, later packets of the message are answered ACK OK and not stored.
    tb, scripts, watch = await start_ports(dut, seed=9501, peers={}, scripted={180: 0x9180})
    peer = scripts[180]
    await first_contact(tb, peer.peer_id)

    length = 3 * MTU
    lost_at = []
    resends = []
    hold = {}

    def aborted(header):
        return any(h.type == defs.ACK and h.code == defs.ACK_ABORTED and h.msn == header.msn
                   for _, h in peer.packets)

    def lose_packet_one(header):
        if header.msg_len != length:
            return peer.acknowledge(header)
        if aborted(header):
            return [(ROUND_TRIP, peer.answer(header, defs.ACK, defs.ACK_OK))]
        if not header.probe and not header.retransmit and header.offset == MTU:
            lost_at.append(tb.cycle)
            return []
        key = (header.msn, header.dst_inc)
        if header.probe and MTU not in peer.received[key]:
            if not lost_at or tb.cycle < lost_at[0] + SETTLE_CYCLES:
                return []
            answer = peer.answer(header, defs.RESEND, offset=MTU, length=MTU)
            resends.append((tb.cycle, answer))
            return [(ROUND_TRIP, answer)]
        return peer.acknowledge(header)

    peer.policy = lose_packet_one
    hold_descriptors_after(tb, hold, lambda: resends[0][1] if resends else None)
    cookie = tb.post_rtl(peer.peer_id, length)
    await wait_until(dut.clk, lambda: hold, "RESEND taken", max_cycles=20000)
    await ClockCycles(dut.clk, 4 * give_up_cycles(tb))
    released_at = tb.cycle
    tb.tx.desc_ready.percent = 100
    await wait_until(dut.clk, lambda: watch.completion_of(cookie)[0] is not None, "TX completion", max_cycles=40000)
    await ClockCycles(dut.clk, 500)

    errors = []
    start = hold["start"]
    _, completion = watch.completion_of(cookie)
    msn = peer.data(length=length)[0][1].msn
    retransmitted = engine_headers(watch, peer.peer_id, start, type=defs.DATA, retransmit=1, msn=msn)
    arrived = [cycle for cycle, h in peer.data(msn=msn, length=length) if h.retransmit and h.offset == MTU]
    stimulus = (f"packet 1 lost at cycle {lost_at[0] if lost_at else None}, RESEND at cycle {resends[0][0]}, "
                f"descriptor output held from cycle {start} to {released_at}")
    if not retransmitted or not arrived or arrived[0] < released_at:
        errors.append(f"{stimulus}: retransmission header at cycles {[c for c, _ in retransmitted]}, at the peer at "
                      f"cycles {arrived}, expected its descriptor to wait for the release: the case did not run as "
                      f"planned")
    else:
        # the first expiry after the retransmission was issued may still send a PROBE, later ones find it held
        held_from = retransmitted[0][0] + probe_cycles(tb) + SLACK_CYCLES
        probes = engine_headers(watch, peer.peer_id, held_from, released_at, type=defs.DATA, probe=1, msn=msn)
        if probes:
            errors.append(f"{stimulus}: PROBE at cycle {probes[0][0]} while the retransmission of cycle "
                          f"{retransmitted[0][0]} was held at the descriptor output, expected none after cycle "
                          f"{held_from}")

    # given up inside the hold, ahead of the held descriptors, and never delivered
    aborts = aborts_to(peer)
    gave_up = aborts[0][0] if aborts else None
    answers = [cycle for cycle, _ in answers_taken(tb, peer.peer_id, msn) if gave_up is None or cycle < gave_up]
    if len(aborts) != 1 or gave_up >= released_at:
        errors.append(f"{stimulus}: ACK ABORTED at cycles {[c for c, _ in aborts]}, expected exactly one inside the "
                      f"hold")
    elif answers:
        errors += give_up_window_errors(stimulus, gave_up, answers[-1], tb, deferred=True)
    descriptors = [cycle for cycle, _ in watch.descriptors_of(cookie) if cycle >= start]
    if gave_up is not None and descriptors and descriptors[0] <= gave_up:
        errors.append(f"{stimulus}: held descriptor left at cycle {descriptors[0]}, not after the ACK ABORTED at "
                      f"cycle {gave_up}")
    expected = (defs.ST_TIMEOUT, msn, peer.incarnation)
    seen = None if completion is None else (completion.status, completion.msn, completion.peer_inc)
    if seen != expected:
        errors.append(f"{stimulus}: TX completion {describe(watch.completion_of(cookie))}, expected TIMEOUT of MSN "
                      f"{msn} with peer inc {peer.incarnation:#x}")
    if (msn, peer.incarnation) in peer.answered:
        errors.append(f"{stimulus}: peer 180 had every packet before the ACK ABORTED arrived, expected the message "
                      f"never delivered")
    errors += late_descriptor_errors(watch, [cookie], "held retransmission")
    errors += list(tb.tx.errors)
    tb.log.info(f"retransmission held: {stimulus}, give-up time {give_up_cycles(tb)} cycles, answers taken at "
                f"cycles {answers}, ACK ABORTED at cycle {gave_up}, descriptors after the hold at cycles "
                f"{descriptors}, retransmission at the peer at cycles {arrived}, completion "
                f"{describe(watch.completion_of(cookie))}")
    assert_clean(tb, errors)


# the header output held with a DATA header on it


@cocotb.test()
async def test_header_held(dut):
    # The header output is held for five give-up times from the cycle A's only DATA header is offered on it. B, a
    # single-packet message to peer 181 which never answers, is posted behind A. Peer 2 is a model receiver.
    tb, scripts, watch = await start_ports(dut, seed=9601, peers={2: 0x0202}, scripted={181: 0x9181})
    silent = scripts[181]
    silent.policy = lambda header: []
    await first_contact(tb, 2)

    def offered(length):
        if signal_int(dut.m_axis_tx_hdr_tvalid) != 1:
            return False
        header = decode_header(signal_int(dut.m_axis_tx_hdr_tdata))
        return header.type == defs.DATA and header.msg_len == length

    tb.tx.hdr_ready.percent = 0
    posted_at = tb.cycle
    first = tb.post_rtl(2, 300)
    await wait_until(dut.clk, lambda: offered(300), "A's DATA offered", max_cycles=20000, step=1)
    offered_at = tb.cycle
    second_posted_at = tb.cycle
    second = tb.post_rtl(silent.peer_id, 200)
    await ClockCycles(dut.clk, 5 * give_up_cycles(tb))
    released_at = tb.cycle
    tb.tx.hdr_ready.percent = 100
    await wait_until(dut.clk, lambda: all(watch.completion_of(c)[0] is not None for c in (first, second)),
                     "both completions", max_cycles=40000)
    await ClockCycles(dut.clk, 500)

    errors = []
    stimulus = f"header output held from cycle {offered_at} to {released_at}"
    leaked = [(cycle, h) for cycle, _, h in watch.headers if offered_at <= cycle < released_at]
    if leaked:
        errors.append(f"{stimulus}: header {leaked[0][1].describe()} left at cycle {leaked[0][0]}: the case did not "
                      f"run as planned")

    # Each message takes its MSN between its post and the first of its headers and descriptors to leave, and no
    # answer reaches it in the hold, so it is given up from there within the limit's bound. Its completion also
    # waits until its DATA header has left the transmit path.
    cases = (("A", first, 2, posted_at, f"A (300 bytes to peer 2, {stimulus})"),
             ("B", second, silent.peer_id, second_posted_at, f"B (200 bytes to silent peer 181, {stimulus})"))
    for label, cookie, peer_id, posted, name in cases:
        done, completion = watch.completion_of(cookie)
        if completion is None or completion.status != defs.ST_TIMEOUT:
            errors.append(f"{name}: TX completion {describe((done, completion))}, expected TIMEOUT")
            continue
        out = [cycle for cycle, _ in watch.descriptors_of(cookie)]
        out += [cycle for cycle, _, h in watch.headers if h.type == defs.DATA and h.dst_id == peer_id
                and h.msn == completion.msn and h.msg_len == completion.length]
        taken = [cycle for cycle, _ in answers_taken(tb, peer_id, completion.msn) if cycle < done]
        latest = max([min(out, default=done)] + taken)
        lowest = posted + give_up_cycles(tb) - SLACK_CYCLES
        highest = max(latest + bound_cycles(tb), max(out, default=done)) + SLACK_CYCLES
        if not lowest <= done <= highest:
            errors.append(f"{name}: TX TIMEOUT at cycle {done}, expected between cycles {lowest} and {highest}, one "
                          f"give-up time after the post and within the limit's bound of its MSN or last answer")
        aborts = [cycle for cycle, _, h in watch.headers if h.type == defs.ACK and h.code == defs.ACK_ABORTED
                  and h.dst_id == peer_id and h.msn == completion.msn]
        if len(aborts) != 1:
            errors.append(f"{name}: ACK ABORTED at cycles {aborts}, expected exactly one")
    errors += outcome_errors(tb, watch, first, f"A (300 bytes to peer 2, {stimulus})")
    errors += late_descriptor_errors(watch, [second], "B")
    errors += list(tb.tx.errors)
    delivered = [d.time for d in tb.peers[2].deliveries if d.src_id == tb.local_id and d.msn == 1]
    tb.log.info(f"header held: {stimulus}, give-up time {give_up_cycles(tb)} cycles, A "
                f"{describe(watch.completion_of(first))}, delivered at peer 2 at cycles {delivered}, B "
                f"{describe(watch.completion_of(second))}, headers after the release "
                f"{[(c, h.describe()) for c, _, h in watch.headers if c >= released_at][:6]}")
    assert_clean(tb, errors)


# held TX completions behind which the live lane used to stop


@cocotb.test()
async def test_completion_stall(dut):
    # Peer 182 lacks packet 1 of X1 and X2 at first and asks for it in its answers to their PROBEs. The
    # descriptor output is held from the first RESEND for three give-up times, and ACK OK for both is sent once the
    # retransmission headers have left, so both completions wait for a held descriptor and fill the completion queue's
    # head. Peer 183 holds its ACK OKs of 40 single-packet messages and their PROBEs until then, sends 32 of them at
    # once and the rest 200 cycles later. The messages that end meanwhile keep their slots, and the input goes on.
    tb, scripts, watch = await start_ports(dut, seed=9701, peers={}, scripted={182: 0x9182, 183: 0x9183})
    early, late = scripts[182], scripts[183]
    inputs = StalledInput(tb)
    await first_contact(tb, early.peer_id)
    await first_contact(tb, late.peer_id)

    length = 3 * MTU
    lost_at = {}
    resends = []
    hold = {}

    def lose_packet_one(header):
        if header.msg_len != length:
            return early.acknowledge(header)
        key = (header.msn, header.dst_inc)
        if not header.probe and not header.retransmit and header.offset == MTU:
            lost_at[key] = tb.cycle
            return []
        if header.probe and key in lost_at and MTU not in early.received[key]:
            if tb.cycle < lost_at[key] + SETTLE_CYCLES or key in (k for _, k, _, _ in resends):
                return []
            answer = early.answer(header, defs.RESEND, offset=MTU, length=MTU)
            resends.append((tb.cycle, key, answer, header))
            return [(ROUND_TRIP, answer)]
        if header.retransmit:
            early.received[key].add(header.offset)
            return []
        return early.acknowledge(header)

    early.policy = lose_packet_one
    hold_descriptors_after(tb, hold, lambda: resends[0][2] if resends else None)
    overtaken = [tb.post_rtl(early.peer_id, length) for _ in range(2)]
    await wait_until(dut.clk, lambda: len(early.data(length=length)) >= 6, "X1 and X2 at the peer", max_cycles=20000)
    await ClockCycles(dut.clk, 2000)
    late.hold = True
    quick = [tb.post_rtl(late.peer_id, 200) for _ in range(40)]
    await wait_until(dut.clk, lambda: len(late.held) >= 40, "40 ACK OK held", max_cycles=20000)
    await wait_until(dut.clk, lambda: hold, "RESEND taken", max_cycles=20000)
    start = hold["start"]
    await wait_until(dut.clk, lambda: len(resends) >= 2 and len(engine_headers(watch, early.peer_id, start,
                                                                                 type=defs.DATA, retransmit=1)) >= 2,
                     "both retransmission headers", max_cycles=20000)

    # the late packets 1 complete X1 and X2 while their retransmissions wait
    for _, key, _, probe in resends:
        early.received[key].add(MTU)
        inputs.queue(Packet(early.answer(probe, defs.ACK, defs.ACK_OK)))
    acknowledged_at = tb.cycle
    batch = len(late.held)
    for header in late.held[:32]:
        inputs.queue(Packet(header))
    late.held = late.held[32:]
    await ClockCycles(dut.clk, 200)
    late.release()
    await ClockCycles(dut.clk, max(1, start + 3 * give_up_cycles(tb) - tb.cycle))
    released_at = tb.cycle
    tb.tx.desc_ready.percent = 100
    cookies = overtaken + quick
    await wait_until(dut.clk, lambda: all(watch.completion_of(c)[0] is not None for c in cookies), "every completion",
                     max_cycles=40000)
    await ClockCycles(dut.clk, 1000)

    errors = []
    stalls = long_stalls(inputs, acknowledged_at, released_at)
    stimulus = (f"descriptor output held from cycle {start} to {released_at}, ACK OK of X1 and X2 at cycle "
                f"{acknowledged_at}")
    dropped = [(cycle, h) for cycle, h in inputs.dropped if h.src_id == late.peer_id]
    if stalls or dropped:
        errors.append(f"{stimulus}: input not ready for two ticks or more at {stalls[:4]}, {len(dropped)} answers of "
                      f"peer 183 dropped, expected the input to go on taking headers while completions wait")
    waited = [watch.completion_of(c)[0] for c in overtaken]
    if any(cycle < released_at for cycle in waited):
        errors.append(f"{stimulus}: X1 and X2 completed at cycles {waited}, expected both to wait for the release "
                      f"of their retransmissions, the case did not run as planned")

    # both ends agree: every message was delivered and its ACK OK taken before its limit
    for index, cookie in enumerate(overtaken, start=1):
        errors += ok_errors(watch, cookie, f"X{index} ({stimulus})", early)
    for index, cookie in enumerate(quick, start=1):
        done, completion = watch.completion_of(cookie)
        if completion is None or completion.status != defs.ST_OK:
            msn = None if completion is None else completion.msn
            taken = [cycle for cycle, h in tb.rx.accept_log if h.src_id == late.peer_id and h.msn == msn]
            aborted = [cycle for cycle, h in aborts_to(late) if h.msn == msn]
            errors.append(f"Y{index} (200 bytes to peer 183, delivered, {stimulus}): TX completion "
                          f"{describe((done, completion))}, ACK ABORTED at cycles {aborted}, expected OK; its ACK OKs "
                          f"taken at cycles {taken[-4:]}")
        elif completion.peer_inc != late.incarnation:
            errors.append(f"Y{index}: {completion.describe()}, expected peer inc {late.incarnation:#x}")
    for peer in (early, late):
        for cycle, header in aborts_to(peer):
            errors.append(f"{stimulus}: ACK ABORTED to peer {peer.peer_id}, which delivered, at cycle {cycle}: "
                          f"{header.describe()}")
    errors += late_descriptor_errors(watch, cookies, "completions waiting")
    errors += list(tb.tx.errors)
    tb.log.info(f"completions waiting: {stimulus}, {batch} ACK OK held at peer 183, {len(dropped)} answers of peer "
                f"183 dropped, input stalls of two ticks or more {stalls[:4]}, X completions at cycles {waited}, "
                f"give-up time {give_up_cycles(tb)} cycles, statuses "
                f"{sorted(set(defs.STATUS_NAMES[watch.completion_of(c)[1].status] for c in cookies))}")
    assert_clean(tb, errors)


# an answer that arrives while the ring is full


@cocotb.test()
async def test_short_stall(dut):
    # Peer 185 receives M, but its answers are lost until the first PROBE sent after 104 ticks of M's give-up
    # time. That PROBE starts a burst of DATA from peer 189 that meets the full completion ring, and its ACK OK
    # arrives during the burst. Software consumes again 300 cycles after the PROBE.
    tb, scripts, watch = await start_ports(dut, seed=9801, peers={}, scripted={185: 0x9185, 189: 0x9189},
                                           cpl_size_log2=4)
    peer, sender = scripts[185], scripts[189]
    inputs = StalledInput(tb)
    _, held, filled = await fill_ring(tb, watch, peer)

    length = 200
    count = 24
    sent_at = []
    probe = {}
    lost = []

    def answer_late(header):
        if header.msg_len != length:
            return peer.acknowledge(header)
        if not header.probe:
            sent_at.append(tb.cycle)
        answers = peer.acknowledge(header, delay=2 * ROUND_TRIP)
        threshold = sent_at[0] + give_up_cycles(tb) - probe_cycles(tb) - TICK_CYCLES
        if header.probe and not probe and tb.cycle >= threshold:
            probe["cycle"] = tb.cycle
            probe["answers"] = [answer for _, answer in answers]
            push_burst(inputs, sender, count)
        if not probe:
            lost.extend((tb.cycle, answer) for _, answer in answers)
            return []
        return answers

    peer.policy = answer_late
    message = tb.post_rtl(peer.peer_id, length)
    await wait_until(dut.clk, lambda: probe, "the PROBE before the give-up", max_cycles=20000)
    await ClockCycles(dut.clk, max(1, probe["cycle"] + 3 * ROUND_TRIP - tb.cycle))
    released_at = tb.cycle
    held["held"] = False
    await wait_until(dut.clk, lambda: watch.completion_of(message)[0] is not None, "M's completion", max_cycles=20000)
    await ClockCycles(dut.clk, 1000)

    errors = []
    cycle = probe["cycle"]
    answer_ids = {id(h) for h in probe["answers"]}
    taken = [at for at, h in tb.rx.accept_log if id(h) in answer_ids]
    drops = [at for at, h in inputs.dropped if id(h) in answer_ids]
    stalls = long_stalls(inputs, cycle, released_at)
    next_expiry = cycle + probe_cycles(tb)
    stimulus = (f"M sent at cycle {sent_at[0]}, {len(lost)} answers lost, PROBE at cycle {cycle}, its ACK OK taken "
                f"at cycles {taken}, completions released at cycle {released_at}")
    if drops or stalls or not taken or taken[0] >= next_expiry - TICK_CYCLES:
        errors.append(f"{stimulus}: ACK OK dropped at cycles {drops}, input stalls of two ticks or more "
                      f"{stalls[:4]}, expected the input to take the ACK OK before cycle {next_expiry - TICK_CYCLES} "
                      f"with the ring full")
    burst, refused = burst_errors(tb, watch, sender, count)
    errors += burst
    if not refused:
        errors.append(f"{stimulus}: no DATA of peer 189 dropped, expected some to find the ring full: the case did "
                      f"not run as planned")
    done, completion = watch.completion_of(message)
    if completion is None or completion.status != defs.ST_OK or completion.peer_inc != peer.incarnation:
        aborts = [at for at, _ in aborts_to(peer)]
        errors.append(f"{stimulus}: TX completion {describe((done, completion))}, ACK ABORTED at cycles {aborts}, "
                      f"expected OK with peer inc {peer.incarnation:#x}, because its ACK OK was taken before the "
                      f"give-up")
    elif done < released_at:
        errors.append(f"{stimulus}: M's completion landed at cycle {done}, in the full ring")
    errors += late_descriptor_errors(watch, filled + [message], "short stall")
    errors += list(tb.tx.errors)
    tb.log.info(f"answer with the ring full: {stimulus}, give-up time {give_up_cycles(tb)} cycles, probe interval "
                f"{probe_cycles(tb)} cycles, {refused} of {count} DATA of peer 189 dropped, input stalls {stalls[:4]}, "
                f"completion {describe((done, completion))}")
    assert_clean(tb, errors)


# a silent peer while the ring is full


@cocotb.test()
async def test_silent_peer_stall(dut):
    # M goes to peer 186, which never answers. A burst of DATA from peer 188 meets the full completion ring, which
    # software leaves full for three give-up times.
    tb, scripts, watch = await start_ports(dut, seed=9901, peers={}, scripted={186: 0x9186, 187: 0x9187,
                                                                            188: 0x9188}, cpl_size_log2=4)
    silent, peer, sender = scripts[186], scripts[187], scripts[188]
    silent.policy = lambda header: []
    inputs = StalledInput(tb)
    _, held, filled = await fill_ring(tb, watch, peer)

    count = 24
    posted_at = tb.cycle
    message = tb.post_rtl(silent.peer_id, 200)
    await wait_until(dut.clk, lambda: silent.data(length=200), "M at the peer", max_cycles=20000)
    sent_at = silent.data(length=200)[0][0]
    burst_at = tb.cycle
    push_burst(inputs, sender, count)
    await ClockCycles(dut.clk, 3 * give_up_cycles(tb))
    released_at = tb.cycle
    held["held"] = False
    await wait_until(dut.clk, lambda: watch.completion_of(message)[0] is not None, "M's completion", max_cycles=40000)
    await ClockCycles(dut.clk, 1000)

    errors = []
    stalls = long_stalls(inputs, burst_at, released_at)
    stimulus = f"M sent at cycle {sent_at}, burst at cycle {burst_at}, completions released at cycle {released_at}"
    if stalls or inputs.dropped:
        errors.append(f"{stimulus}: input stalls of two ticks or more {stalls[:4]}, {len(inputs.dropped)} packets "
                      f"dropped, expected the input to go on taking headers with the ring full")
    burst, refused = burst_errors(tb, watch, sender, count)
    errors += burst
    if not refused:
        errors.append(f"{stimulus}: no DATA of peer 188 dropped, expected some to find the ring full: the case did "
                      f"not run as planned")

    # nothing is held, so M is given up one give-up time after its MSN, with no deferral
    done, completion = watch.completion_of(message)
    if completion is None or completion.status != defs.ST_TIMEOUT:
        errors.append(f"{stimulus}: TX completion {describe((done, completion))}, expected TIMEOUT")
    elif done < released_at:
        errors.append(f"{stimulus}: M's completion landed at cycle {done}, in the full ring")
    aborts = aborts_to(silent)
    given_up = aborts[0][0] if aborts else None
    probes = [cycle for cycle, h in silent.packets if h.type == defs.DATA and h.probe]
    lowest = posted_at + give_up_cycles(tb) - SLACK_CYCLES
    highest = (sent_at + (tb.config.give_up + tb.config.probe_timeout + WHEEL_LATENESS_TICKS) * TICK_CYCLES
               + SLACK_CYCLES)
    if len(aborts) != 1:
        errors.append(f"{stimulus}: ACK ABORTED at cycles {[c for c, _ in aborts]}, expected exactly one")
    elif not lowest <= given_up <= highest:
        errors.append(f"{stimulus}: ACK ABORTED at cycle {given_up}, expected between cycles {lowest} and {highest}, "
                      f"one give-up time after the MSN and one probe interval and the timer wheel's lateness past it")
    elif not probes or given_up < probes[-1] + probe_cycles(tb) - SLACK_CYCLES:
        errors.append(f"{stimulus}: ACK ABORTED at cycle {given_up}, PROBEs at cycles {probes}, expected the last "
                      f"PROBE to go a probe interval unanswered first")
    errors += late_descriptor_errors(watch, filled + [message], "silent peer")
    errors += list(tb.tx.errors)
    tb.log.info(f"silent peer with the ring full: {stimulus}, give-up time {give_up_cycles(tb)} cycles, PROBEs at "
                f"cycles {probes}, ACK ABORTED at cycle {given_up}, {refused} of {count} DATA of peer 188 dropped, "
                f"input stalls {stalls[:4]}, completion {describe((done, completion))}")
    assert_clean(tb, errors)
