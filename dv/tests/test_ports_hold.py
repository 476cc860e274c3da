import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.neighbours import signal_int
from env.testbench import wait_until
from env.traffic import payload_for
from model import defs
from model.wire import Header, Packet, decode_header
from tests.test_ports_tx import (INCARNATION, LOCAL_ID, MTU, TICK_CYCLES, assert_clean, first_contact, give_up_cycles,
                                 hold_completions, late_descriptor_errors, outcome_errors, start_ports)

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
        header = Header(type=defs.DATA, priority=7, src_id=sender.peer_id, dst_id=LOCAL_ID, src_inc=sender.incarnation,
                        dst_inc=INCARNATION, msn=msn, handle=msn, msg_len=length, offset=0, length=length)
        inputs.queue(Packet(header, payload_for(sender.peer_id, msn, length)))


async def fill_ring(tb, watch, peer):
    # a 16-entry ring with 16 entries that software does not consume
    await first_contact(tb, peer.peer_id)
    await ClockCycles(tb.dut.clk, 200)
    held = hold_completions(tb)
    filled = [tb.post_rtl(peer.peer_id, 100) for _ in range(16)]
    await wait_until(tb.dut.clk, lambda: len(watch.completions) >= 17, "16 completions", max_cycles=20000)
    return held, filled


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
    # input, so the retransmission's descriptor waits, for four give-up times.
    tb, scripts, watch = await start_ports(dut, seed=9501, peers={}, scripted={180: 0x9180})
    peer = scripts[180]
    await first_contact(tb, peer.peer_id)

    length = 3 * MTU
    lost_at = []
    resends = []
    hold = {}

    def lose_packet_one(header):
        if header.msg_len != length:
            return peer.acknowledge(header)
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
    expected = (defs.ST_OK, msn, peer.incarnation)
    seen = None if completion is None else (completion.status, completion.msn, completion.peer_inc)
    if seen != expected:
        errors.append(f"{stimulus}: TX completion {describe(watch.completion_of(cookie))}, expected OK of MSN {msn} "
                      f"after the retransmission reached the peer at cycle {arrived[0] if arrived else None}")
    for cycle, header in aborts_to(peer):
        errors.append(f"{stimulus}: ACK ABORTED to the peer at cycle {cycle}, expected none ({header.describe()})")
    errors += late_descriptor_errors(watch, [cookie], "held retransmission")
    errors += list(tb.tx.errors)
    tb.log.info(f"retransmission held: {stimulus}, give-up time {give_up_cycles(tb)} cycles, retransmission at the "
                f"peer at cycles {arrived}, completion {describe(watch.completion_of(cookie))}")
    assert_clean(tb, errors)


# the header output held with a DATA header on it


@cocotb.test()
async def test_header_held(dut):
    # The header output is held for five give-up times from the cycle A's only DATA header is offered on it. B, a
    # single-packet message to peer 181 which never answers, is posted behind A.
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
    first = tb.post_rtl(2, 300)
    await wait_until(dut.clk, lambda: offered(300), "A's DATA offered", max_cycles=20000, step=1)
    offered_at = tb.cycle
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

    # A
    done, _ = watch.completion_of(first)
    errors += outcome_errors(tb, watch, first, f"A (300 bytes to peer 2, {stimulus})")
    if done < released_at:
        errors.append(f"A: completed at cycle {done}, inside the hold")

    # B
    done, completion = watch.completion_of(second)
    name = f"B (200 bytes to silent peer 181, {stimulus})"
    if completion.status != defs.ST_TIMEOUT:
        errors.append(f"{name}: TX completion {describe((done, completion))}, expected TIMEOUT")
    aborts = aborts_to(silent)
    probes = [cycle for cycle, h in silent.packets if h.type == defs.DATA and h.probe and cycle >= released_at]
    given_up = aborts[0][0] if aborts else None
    lowest = released_at + probe_cycles(tb) - SLACK_CYCLES
    highest = released_at + worst_give_up_cycles(tb) + SLACK_CYCLES
    if given_up is None:
        errors.append(f"{name}: no ACK ABORTED to the peer, expected one at the give-up")
    elif not lowest <= given_up <= highest:
        errors.append(f"{name}: ACK ABORTED at cycle {given_up}, expected between cycles {lowest} and {highest}, "
                      f"one probe interval and the worst-case give-up after the release")
    elif not probes or given_up < probes[0] + probe_cycles(tb) - SLACK_CYCLES:
        errors.append(f"{name}: ACK ABORTED at cycle {given_up}, PROBEs after the release at cycles {probes}, "
                      f"expected a PROBE after the release that goes a probe interval unanswered first")
    if aborts and done < aborts[0][0]:
        errors.append(f"{name}: TX completion at cycle {done}, before the ACK ABORTED at cycle {aborts[0][0]}")
    errors += late_descriptor_errors(watch, [second], "B")
    errors += list(tb.tx.errors)
    after = None if given_up is None else given_up - released_at
    tb.log.info(f"header held: {stimulus}, give-up time {give_up_cycles(tb)} cycles, A "
                f"{describe(watch.completion_of(first))}, B {describe((done, completion))}, B's PROBEs after the "
                f"release at cycles {probes}, ACK ABORTED {after} cycles after the release")
    assert_clean(tb, errors)


# held TX completions that stall the receive input


@cocotb.test()
async def test_completion_stall(dut):
    # Peer 182 lacks packet 1 of X1 and X2 at first and asks for it in its answers to their PROBEs. The
    # descriptor output is held from the first RESEND for three give-up times, and ACK OK for both is sent once the
    # retransmission headers have left, so both completions wait for a held descriptor. Peer 183 holds its ACK OKs of
    # 40 single-packet messages and their PROBEs until then. The first 32 fill the completion queue and stall the
    # input, and the rest, with every later answer of peer 183, arrive 200 cycles into the stall.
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
    await wait_until(dut.clk, lambda: inputs.low_for() >= 200, "input not ready", max_cycles=5000)
    stalled_at = inputs.low_since
    late.release()
    await ClockCycles(dut.clk, max(1, start + 3 * give_up_cycles(tb) - tb.cycle))
    released_at = tb.cycle
    tb.tx.desc_ready.percent = 100
    cookies = overtaken + quick
    await wait_until(dut.clk, lambda: all(watch.completion_of(c)[0] is not None for c in cookies), "every completion",
                     max_cycles=40000)
    await ClockCycles(dut.clk, 1000)

    errors = []
    stall = inputs.stall_around(stalled_at)
    stimulus = (f"descriptor output held from cycle {start} to {released_at}, ACK OK of X1 and X2 at cycle "
                f"{acknowledged_at}, input stalled {stall}")
    dropped = [(cycle, h) for cycle, h in inputs.dropped if h.src_id == late.peer_id]
    if stall is None or stall[1] < start + 2 * give_up_cycles(tb) or not dropped:
        errors.append(f"{stimulus}, {len(dropped)} answers of peer 183 dropped: expected a stall of two give-up "
                      f"times or more with answers dropped in it, the case did not run as planned")
    waited = [watch.completion_of(c)[0] for c in overtaken]
    if any(cycle < released_at for cycle in waited):
        errors.append(f"{stimulus}: X1 and X2 completed at cycles {waited}, expected both to wait for the release "
                      f"of their retransmissions, the case did not run as planned")
    for index, cookie in enumerate(overtaken, start=1):
        errors += ok_errors(watch, cookie, f"X{index} ({stimulus})", early)
    for index, cookie in enumerate(quick, start=1):
        done, completion = watch.completion_of(cookie)
        if completion is None or completion.status != defs.ST_OK:
            msn = None if completion is None else completion.msn
            lost = [cycle for cycle, h in dropped if h.msn == msn]
            taken = [cycle for cycle, h in tb.rx.accept_log if h.src_id == late.peer_id and h.msn == msn]
            probes = [cycle for cycle, h in late.packets if h.type == defs.DATA and h.probe and h.msn == msn]
            aborted = [cycle for cycle, h in aborts_to(late) if h.msn == msn]
            errors.append(f"Y{index} (200 bytes to peer 183, delivered, {stimulus}): TX completion "
                          f"{describe((done, completion))}, ACK ABORTED at cycles {aborted}, expected OK; its ACK OKs "
                          f"dropped at cycles {lost[:4]}, taken at cycles {taken[-4:]}, its PROBEs at cycles "
                          f"{probes[-4:]}")
        elif completion.peer_inc != late.incarnation:
            errors.append(f"Y{index}: {completion.describe()}, expected peer inc {late.incarnation:#x}")
    for peer in (early, late):
        for cycle, header in aborts_to(peer):
            errors.append(f"{stimulus}: ACK ABORTED to peer {peer.peer_id}, which delivered, at cycle {cycle}: "
                          f"{header.describe()}")
    errors += late_descriptor_errors(watch, cookies, "stalled input")
    errors += list(tb.tx.errors)
    tb.log.info(f"completions stall the input: {stimulus}, {batch} ACK OK held at peer 183, {len(dropped)} answers "
                f"of peer 183 dropped, X completions at cycles {waited}, give-up time {give_up_cycles(tb)} cycles, "
                f"statuses {sorted(set(defs.STATUS_NAMES[watch.completion_of(c)[1].status] for c in cookies))}")
    assert_clean(tb, errors)


# a short stall of the receive input


@cocotb.test()
async def test_short_stall(dut):
    # Peer 185 receives M, but its answers are lost until the first PROBE sent after 104 ticks of M's give-up
    # time. That PROBE starts a burst of DATA from peer 189 that stalls the input behind the full completion ring,
    # and its ACK OK arrives in the stall. Software consumes again 300 cycles after the PROBE, so the stall ends
    # before the next probe expiry.
    tb, scripts, watch = await start_ports(dut, seed=9801, peers={}, scripted={185: 0x9185, 189: 0x9189},
                                           cpl_size_log2=4)
    peer, sender = scripts[185], scripts[189]
    inputs = StalledInput(tb)
    held, filled = await fill_ring(tb, watch, peer)

    length = 200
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
            push_burst(inputs, sender)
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
    drops = [at for at, h in inputs.dropped if id(h) in answer_ids]
    stall = inputs.stall_around(drops[0]) if drops else None
    next_expiry = cycle + probe_cycles(tb)
    stimulus = (f"M sent at cycle {sent_at[0]}, {len(lost)} answers lost, PROBE at cycle {cycle}, its ACK OK dropped "
                f"at cycles {drops}, input stalled {stall}, completions released at cycle {released_at}")
    if not drops or stall is None or stall[0] < cycle or stall[1] > next_expiry - TICK_CYCLES:
        errors.append(f"{stimulus}: expected the ACK OK dropped in a stall that starts after the PROBE and ends "
                      f"before cycle {next_expiry - TICK_CYCLES}, the case did not run as planned")
    done, completion = watch.completion_of(message)
    if completion is None or completion.status != defs.ST_OK:
        probes = [at for at, h in engine_headers(watch, peer.peer_id, cycle + 1, type=defs.DATA, probe=1)]
        aborts = [at for at, _ in aborts_to(peer)]
        errors.append(f"{stimulus}: TX completion {describe((done, completion))}, ACK ABORTED at cycles {aborts}, "
                      f"PROBEs after the stall at cycles {probes}, expected OK, because the answer was dropped in a "
                      f"stall and a PROBE sent after it is answered ACK OK")
    errors += late_descriptor_errors(watch, filled + [message], "short stall")
    errors += list(tb.tx.errors)
    tb.log.info(f"short stall: {stimulus}, give-up time {give_up_cycles(tb)} cycles, probe interval "
                f"{probe_cycles(tb)} cycles, completion {describe((done, completion))}")
    assert_clean(tb, errors)


# a long stall and a silent peer


@cocotb.test()
async def test_silent_peer_stall(dut):
    # M goes to peer 186, which never answers. A burst of DATA from peer 188 stalls the input behind the full
    # completion ring for three give-up times.
    tb, scripts, watch = await start_ports(dut, seed=9901, peers={}, scripted={186: 0x9186, 187: 0x9187,
                                                                            188: 0x9188}, cpl_size_log2=4)
    silent, peer, sender = scripts[186], scripts[187], scripts[188]
    silent.policy = lambda header: []
    inputs = StalledInput(tb)
    held, filled = await fill_ring(tb, watch, peer)

    message = tb.post_rtl(silent.peer_id, 200)
    await wait_until(dut.clk, lambda: silent.data(length=200), "M at the peer", max_cycles=20000)
    sent_at = silent.data(length=200)[0][0]
    push_burst(inputs, sender)
    await wait_until(dut.clk, lambda: inputs.low_for() >= 1000, "input not ready", max_cycles=20000)
    stalled_at = inputs.low_since
    await ClockCycles(dut.clk, max(1, stalled_at + 3 * give_up_cycles(tb) - tb.cycle))
    released_at = tb.cycle
    held["held"] = False
    await wait_until(dut.clk, lambda: watch.completion_of(message)[0] is not None, "M's completion", max_cycles=40000)
    await ClockCycles(dut.clk, 1000)

    errors = []
    stall = inputs.stall_around(stalled_at)
    ended = None if stall is None else stall[1]
    stimulus = f"M sent at cycle {sent_at}, input stalled {stall}, completions released at cycle {released_at}"
    if stall is None or ended < released_at:
        errors.append(f"{stimulus}: expected the stall to last until the release, the case did not run as planned")
    done, completion = watch.completion_of(message)
    if completion.status != defs.ST_TIMEOUT:
        errors.append(f"{stimulus}: TX completion {describe((done, completion))}, expected TIMEOUT")
    aborts = aborts_to(silent)
    given_up = aborts[0][0] if aborts else None
    probes = [cycle for cycle, h in silent.packets if h.type == defs.DATA and h.probe]
    after = [cycle for cycle in probes if ended is not None and cycle >= ended]
    if given_up is None:
        errors.append(f"{stimulus}: no ACK ABORTED to the peer, expected one at the give-up")
    elif ended is not None:
        lowest = ended + give_up_cycles(tb) - SLACK_CYCLES
        highest = (ended + (tb.config.give_up + tb.config.probe_timeout + WHEEL_LATENESS_TICKS) * TICK_CYCLES
                   + SLACK_CYCLES)
        if not lowest <= given_up <= highest:
            errors.append(f"{stimulus}: ACK ABORTED at cycle {given_up}, expected between cycles {lowest} and "
                          f"{highest}, one give-up time after the stall and one probe interval and the timer "
                          f"wheel's lateness past it")
        if not after or given_up < after[0] + probe_cycles(tb) - SLACK_CYCLES:
            errors.append(f"{stimulus}: ACK ABORTED at cycle {given_up}, PROBEs after the stall at cycles {after}, "
                          f"expected a PROBE after the stall that goes a probe interval unanswered first")
    errors += late_descriptor_errors(watch, filled + [message], "silent peer")
    errors += list(tb.tx.errors)
    tb.log.info(f"silent peer in a stall: {stimulus}, give-up time {give_up_cycles(tb)} cycles, PROBEs in the "
                f"stall {len([c for c in probes if stall and stall[0] <= c < stall[1]])}, after it at cycles {after}, "
                f"ACK ABORTED at cycle {given_up}, completion {describe((done, completion))}")
    assert_clean(tb, errors)
