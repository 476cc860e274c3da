import collections
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.testbench import wait_until
from env.traffic import payload_for
from model import defs
from tests.test_ports_hold import SLACK_CYCLES, WHEEL_LATENESS_TICKS, aborts_to, describe, worst_give_up_cycles
from tests.test_ports_tx import (LOCAL_ID, MTU, InputWatch, answers_recorded, assert_clean, data_received, fill_ring,
                                 first_contact, give_up_cycles, hold_completions, late_descriptor_errors, settle,
                                 single_packet, start_ports)

warnings.filterwarnings("ignore", category=DeprecationWarning)

# a host that drains the ring in bursts, and a steady sender
DRAIN_PERIOD_CYCLES = 2000
DRAIN_BURST_CYCLES = 300
OFFER_CYCLES = 40
# the descriptor output is released this long after the receiver frees its tombstone
RELEASE_AFTER_TOMBSTONE_CYCLES = 2000
VERDICT_KINDS = (defs.RXD_STORE, defs.RXD_DROP, defs.RXD_STORE_END)


class VerdictLog:
    """Records every descriptor of m_axis_rx_desc with its cycle, ahead of the receive neighbour's own checks."""

    def __init__(self, tb):
        self.entries = []
        record = tb.rx._descriptor

        def descriptor(decoded, cycle=None):
            self.entries.append((cycle, decoded))
            record(decoded, cycle)

        tb.rx._descriptor = descriptor

    def of(self, src_id, msn):
        return [d for _, d in self.entries if d.kind in VERDICT_KINDS and d.src_id == src_id and d.msn == msn]


def low_stretches(inputs, stop, shortest):
    # the stretches of at least `shortest` cycles for which s_axis_rx_hdr_tready stayed low
    stretches = []
    low_since = None
    for cycle, ready in inputs.changes:
        if not ready and low_since is None:
            low_since = cycle
        elif ready and low_since is not None:
            stretches.append((low_since, cycle))
            low_since = None
    if low_since is not None:
        stretches.append((low_since, stop))
    return [(start, end) for start, end in stretches if end - start >= shortest]


def stall_figure(stretches):
    if not stretches:
        return "input never stalled"
    longest = max(end - start for start, end in stretches)
    return (f"input stalled {len(stretches)} times for {sum(end - start for start, end in stretches)} cycles, "
            f"longest {longest} cycles")


def receive_errors(tb, watch, verdicts, sender, length):
    """Every DATA of `sender` taken at the input gets exactly one verdict and one answer, every STORE_END is
    byte-exact and has exactly one RX completion OK, and no other RX completion is written."""
    errors = []
    taken = [h.msn for _, h in tb.rx.accept_log if h.src_id == sender.peer_id and h.type == defs.DATA]
    repeated = [msn for msn, count in collections.Counter(taken).items() if count > 1]
    if repeated:
        errors.append(f"the input took DATA of peer {sender.peer_id} with MSNs {repeated[:6]} more than once, "
                      f"each was offered once")
    counts = {msn: len(verdicts.of(sender.peer_id, msn)) for msn in taken}
    wrong = [(msn, count) for msn, count in counts.items() if count != 1]
    if wrong:
        errors.append(f"{len(wrong)} DATA of peer {sender.peer_id} taken at the input got other than one verdict, "
                      f"first (MSN, verdicts) {wrong[:6]}")
    untaken = [d.msn for _, d in verdicts.entries if d.kind in VERDICT_KINDS and d.src_id == sender.peer_id
               and d.msn not in counts]
    if untaken:
        errors.append(f"verdicts for DATA of peer {sender.peer_id} never taken, MSNs {untaken[:6]}")

    stored = collections.Counter()
    for src_id, msn, payload, _ in tb.rx.delivered:
        if src_id != sender.peer_id:
            continue
        stored[msn] += 1
        if payload != payload_for(sender.peer_id, msn, length):
            errors.append(f"STORE_END of peer {sender.peer_id} MSN {msn} is not byte-exact")
    rx = collections.defaultdict(list)
    for _, completion in watch.completions:
        if completion.kind == defs.CPL_KIND_RX:
            rx[(completion.peer_id, completion.msn)].append(completion)
    expected = (defs.ST_OK, length, sender.incarnation, 0)
    for msn in stored:
        entries = rx.pop((sender.peer_id, msn), [])
        seen = [(c.status, c.length, c.peer_inc, c.cookie) for c in entries]
        if stored[msn] != 1 or seen != [expected]:
            errors.append(f"MSN {msn} of peer {sender.peer_id}: {stored[msn]} STORE_END and RX completions "
                          f"{[c.describe() for c in entries]}, expected one of each, the completion OK of "
                          f"{length} bytes with peer inc {sender.incarnation:#x} and cookie 0")
    for entries in rx.values():
        errors.append(f"RX completion for no stored DATA: {entries[0].describe()}")

    # a stored DATA is answered ACK OK, and one dropped for completion room is handled as lost, unanswered
    answers = collections.defaultdict(list)
    for _, _, header in watch.headers:
        if header.dst_id == sender.peer_id and header.receiver:
            answers[header.msn].append((defs.TYPE_NAMES.get(header.type), header.code))
    unanswered = []
    for msn in counts:
        expected = [("ACK", defs.ACK_OK)] if msn in stored else []
        if answers[msn] != expected:
            unanswered.append((msn, answers[msn], expected))
    if unanswered:
        msn, seen, expected = unanswered[0]
        errors.append(f"{len(unanswered)} DATA of peer {sender.peer_id} taken at the input not answered as "
                      f"expected, first MSN {msn} ({'stored' if msn in stored else 'not stored'}): answers (type, "
                      f"code) {seen}, expected {expected}")
    refused = sum(1 for msn in counts if msn not in stored)
    return errors, len(taken), sum(stored.values()), refused


# a message its receiver aborted, behind a long descriptor hold


@cocotb.test()
async def test_aborted_after_hold(dut):
    # Peer 162 is a model endpoint, so it keeps the receiver rules. Packet 2 of A is lost in the fabric and the
    # descriptor output is held from the cycle A's three descriptors have left. The receiver asks for packet 2 on
    # every pass, aborts A when its rounds run out, and that ACK ABORTED is lost. The hold ends 2,000 cycles after
    # the receiver frees its tombstone.
    registers = {"TICK_CYCLES": 107}
    tb, scripts, watch = await start_ports(dut, seed=27101, peers={162: 0x9162}, registers=registers, delay=20)
    peer = tb.peers[162]
    contact = await first_contact(tb, peer.endpoint_id)

    length = 3 * MTU
    lost = []
    aborted = []

    def fabric(packet):
        header = packet.header
        if (header.type == defs.DATA and header.dst_id == peer.endpoint_id and header.msg_len == length
                and header.offset == 2 * MTU and not header.retransmit and not header.probe and not lost):
            lost.append(tb.cycle)
            return True
        if (header.type == defs.ACK and header.code == defs.ACK_ABORTED and header.receiver
                and header.src_id == peer.endpoint_id and not aborted):
            aborted.append((tb.cycle, header))
            return True
        return False

    tb.fabric.drop_filter = fabric
    message = tb.post_rtl(peer.endpoint_id, length)
    hold = {}

    def hold_after_descriptors(cycle):
        if not hold and len(watch.descriptors_of(message)) >= 3:
            tb.tx.desc_ready.percent = 0
            hold["start"] = cycle

    tb.cycle_hooks.append(hold_after_descriptors)
    await wait_until(dut.clk, lambda: hold, "A's three descriptors", max_cycles=20000)
    msn = watch.data_of(length, peer.endpoint_id)[0][1].msn

    def tombstone():
        return any(m.src_id == LOCAL_ID and m.msn == msn for m in peer.inbound.values())

    await wait_until(dut.clk, lambda: aborted, "the receiver's ACK ABORTED", max_cycles=200_000)
    await wait_until(dut.clk, lambda: not tombstone(), "the tombstone's release", max_cycles=100_000)
    freed_at = tb.cycle
    await ClockCycles(dut.clk, RELEASE_AFTER_TOMBSTONE_CYCLES)
    released_at = tb.cycle
    tb.tx.desc_ready.percent = 100
    await settle(dut.clk, lambda: watch.completion_of(message)[0] is not None, 40000)
    await ClockCycles(dut.clk, 1000)

    errors = []
    start = hold["start"]
    answers = [(cycle, h) for cycle, h in tb.rx.accept_log if h.src_id == peer.endpoint_id and h.msn == msn
               and h.receiver and h.type != defs.DATA and cycle < released_at]
    resends = [cycle for cycle, h in answers if h.type == defs.RESEND]
    rx_timeout = [c for c in peer.completions if c.kind == defs.CPL_KIND_RX and c.msn == msn
                  and c.status == defs.ST_TIMEOUT]
    stimulus = (f"packet 2 lost at cycle {lost[0] if lost else None}, descriptor output held from cycle {start} to "
                f"{released_at}, {len(resends)} RESENDs taken, receiver's ACK ABORTED lost at cycle "
                f"{aborted[0][0]}, tombstone freed at cycle {freed_at}")
    if not lost or len(resends) < tb.config.resend_rounds or not rx_timeout:
        errors.append(f"{stimulus}, receiver's RX completions {[c.describe() for c in rx_timeout]}: expected packet "
                      f"2 lost, at least RESEND_ROUNDS RESENDs taken and the receiver's RX completion TIMEOUT, the "
                      f"case did not run as planned")

    # the give-up bound, counted from A's last answer
    last_answer = answers[-1][0] if answers else watch.data_of(length, peer.endpoint_id)[0][0]
    bound = last_answer + worst_give_up_cycles(tb) + SLACK_CYCLES
    given_up = [cycle for cycle, _, h in watch.headers if h.type == defs.ACK and h.code == defs.ACK_ABORTED
                and not h.receiver and h.dst_id == peer.endpoint_id and h.msn == msn]
    probes = [cycle for cycle, _, h in watch.headers if h.type == defs.DATA and h.probe
              and h.dst_id == peer.endpoint_id and h.msn == msn]
    if not given_up or given_up[0] > bound:
        errors.append(f"A (12,288 bytes to peer 162, {stimulus}): ACK ABORTED of the give-up at cycles "
                      f"{given_up[:3]}, expected one by cycle {bound}, 2 x PROBE_LIMIT x PROBE_TIMEOUT + "
                      f"PROBE_TIMEOUT + {WHEEL_LATENESS_TICKS} ticks after A's last answer at cycle {last_answer}")
    late = [cycle for cycle in probes if cycle > bound]
    if late:
        errors.append(f"A: PROBE at cycle {late[0]}, after the give-up bound at cycle {bound} ({len(late)} late)")

    done, completion = watch.completion_of(message)
    if completion is None or completion.status != defs.ST_TIMEOUT:
        errors.append(f"A ({stimulus}): TX completion {describe((done, completion))}, expected TIMEOUT, because "
                      f"the receiver aborted A and never delivered it")
    delivered = [d for d in peer.deliveries if d.src_id == LOCAL_ID and d.msn == msn]
    if delivered:
        errors.append(f"A delivered by peer 162 at cycle {delivered[0].time}, expected never")
    _, completion = watch.completion_of(contact)
    if completion is None or completion.status != defs.ST_OK:
        errors.append(f"first contact ended {describe(watch.completion_of(contact))}, expected OK")
    errors += late_descriptor_errors(watch, [message], "A")
    errors += list(tb.tx.errors)

    descriptors = [cycle for cycle, _ in watch.descriptors_of(message)]
    tb.log.info(f"aborted after hold: {stimulus}, last answer at cycle {last_answer}, bound at cycle {bound}, "
                f"give-up ACK ABORTED at cycle {given_up[0] if given_up else None}, last PROBE at cycle "
                f"{probes[-1] if probes else None}, {len(descriptors)} descriptors of A, last at cycle "
                f"{descriptors[-1] if descriptors else None}, completion {describe(watch.completion_of(message))}")
    assert_clean(tb, errors)


# a silent peer while a slow host drains a small ring


@cocotb.test()
async def test_silent_peer_slow_host(dut):
    # Single-packet DATA of peer 171 arrive one every 40 cycles throughout, each owing an RX completion, and
    # software drains the 16-entry ring for 300 cycles once every 2,000 cycles. D goes to peer 300, which never
    # answers.
    tb, scripts, watch = await start_ports(dut, seed=27201, peers={}, scripted={171: 0x9171, 300: 0x9300},
                                           cpl_size_log2=4)
    sender, silent = scripts[171], scripts[300]
    silent.policy = lambda header: []
    inputs = InputWatch(tb)
    verdicts = VerdictLog(tb)
    held = hold_completions(tb)
    traffic = {"on": True, "next": tb.cycle, "offered": 0}

    def slow_host(cycle):
        if traffic["on"]:
            held["held"] = cycle % DRAIN_PERIOD_CYCLES >= DRAIN_BURST_CYCLES
            if cycle >= traffic["next"]:
                tb.rx.push(single_packet(sender, traffic["offered"]))
                traffic["offered"] += 1
                traffic["next"] += OFFER_CYCLES

    tb.cycle_hooks.append(slow_host)
    await ClockCycles(dut.clk, max(1, 7000 - tb.cycle))
    message = tb.post_rtl(silent.peer_id, 100)
    await wait_until(dut.clk, lambda: watch.data_of(100, silent.peer_id), "D's DATA", max_cycles=20000)
    sent_at = watch.data_of(100, silent.peer_id)[0][0]
    probe_bound = sent_at + 2 * give_up_cycles(tb) + SLACK_CYCLES
    bound = sent_at + worst_give_up_cycles(tb) + SLACK_CYCLES
    await settle(dut.clk, lambda: watch.completion_of(message)[0] is not None,
                   max(1, sent_at + 6 * give_up_cycles(tb) - tb.cycle))
    stopped_at = tb.cycle
    traffic["on"] = False
    held["held"] = False
    await ClockCycles(dut.clk, 3000)

    errors = []
    stretches = low_stretches(inputs, stopped_at, 2 * tb.config.tick_cycles)
    stimulus = f"D's DATA at cycle {sent_at}, DATA of peer 171 offered until cycle {stopped_at}"

    # D
    done, completion = watch.completion_of(message)
    if completion is None or completion.status != defs.ST_TIMEOUT:
        errors.append(f"D (100 bytes to silent peer 300, {stimulus}): TX completion {describe((done, completion))}, "
                      f"expected TIMEOUT by cycle {bound}")
    elif done > bound:
        errors.append(f"D: TX completion {completion.describe()} at cycle {done}, expected by cycle {bound}, "
                      f"2 x PROBE_LIMIT x PROBE_TIMEOUT + PROBE_TIMEOUT + {WHEEL_LATENESS_TICKS} ticks after its "
                      f"MSN was assigned")
    probes = [cycle for cycle, _, h in watch.headers if h.type == defs.DATA and h.probe and h.dst_id == silent.peer_id]
    late = [cycle for cycle in probes if cycle > probe_bound]
    if late:
        errors.append(f"D ({stimulus}): PROBE at cycle {late[0]}, {(late[0] - sent_at) // tb.config.tick_cycles} "
                      f"ticks after its MSN was assigned, expected none after cycle {probe_bound}, twice the give-up "
                      f"time ({len(late)} late PROBEs)")
    aborts = [cycle for cycle, _ in aborts_to(silent)]
    errors += late_descriptor_errors(watch, [message], "D")

    # the receive side
    receive, taken, stored, refused = receive_errors(tb, watch, verdicts, sender, 100)
    errors += receive
    if tb.rx.outstanding:
        errors.append(f"{len(tb.rx.outstanding)} DATA of peer 171 taken at the input got no verdict")
    errors += tb.rx.errors_with_fields + list(tb.tx.errors)
    dropped = sum(1 for _, h in inputs.dropped if h.src_id == sender.peer_id)
    no_room = sum(1 for _, _, h in watch.headers if h.type == defs.BUSY and h.code == defs.BUSY_NO_ROOM
                  and h.dst_id == sender.peer_id)

    tb.log.info(f"silent peer, slow host: {stimulus}, give-up time {give_up_cycles(tb)} cycles, PROBE bound at "
                f"cycle {probe_bound}, completion bound at cycle {bound}, {len(probes)} PROBEs of D, last at cycle "
                f"{probes[-1] if probes else None}, ACK ABORTED at cycle {aborts[0] if aborts else None}, completion "
                f"{describe((done, completion))}, {stall_figure(stretches)}, peer 171: {traffic['offered']} DATA "
                f"offered, {dropped} dropped at the input, {taken} taken, {stored} stored, {refused} not stored, "
                f"{no_room} BUSY NO_ROOM")
    assert_clean(tb, errors)


# a delivered message across a long stall of the receive input


@cocotb.test()
async def test_long_stall(dut):
    # Sixteen messages to peer 172 answered ACK OK fill the 16-entry ring, which software then leaves full, and 24
    # single-packet DATA of peer 173 follow. Peer 172 delivers A and answers its DATA and every PROBE with ACK OK in
    # the cycle the packet leaves. Software consumes again six give-up times after A's DATA left.
    tb, scripts, watch = await start_ports(dut, seed=27301, peers={}, scripted={172: 0x9172, 173: 0x9173},
                                           cpl_size_log2=4)
    peer, sender = scripts[172], scripts[173]
    inputs = InputWatch(tb)
    verdicts = VerdictLog(tb)
    answered = answers_recorded(tb, peer)
    received = data_received(tb, peer)

    # first contact, then the ring is filled
    contact, held, filled = await fill_ring(tb, watch, peer)

    # DATA of peer 173 that each owe an RX completion, either refused or stalling the input
    offered = [single_packet(sender, msn) for msn in range(24)]
    for packet in offered:
        tb.rx.push(packet)
    await wait_until(dut.clk, lambda: inputs.low_for(tb.cycle) >= 1000 or not (tb.rx.queue or tb.rx.offered),
                     "the DATA of peer 173 taken or the input stalled", max_cycles=20000)

    # A, and the ring left full for six give-up times after its DATA
    known = len(peer.packets)
    known_copies = len(received)
    message = tb.post_rtl(peer.peer_id, 100)
    await wait_until(dut.clk, lambda: any(h.type == defs.DATA for _, h in peer.packets[known:]), "A's DATA",
                     max_cycles=20000)
    sent_at, first = next((cycle, h) for cycle, h in peer.packets[known:] if h.type == defs.DATA)
    message_msn = first.msn
    await ClockCycles(dut.clk, max(1, sent_at + 6 * give_up_cycles(tb) - tb.cycle))
    released_at = tb.cycle
    held["held"] = False
    await settle(dut.clk, lambda: watch.completion_of(message)[0] is not None, 20000)
    await ClockCycles(dut.clk, 3000)

    errors = []
    stretches = low_stretches(inputs, released_at, 2 * tb.config.tick_cycles)
    stimulus = f"A's DATA at cycle {sent_at}, ring full until cycle {released_at}"

    # A
    done, ended = watch.completion_of(message)
    expected = (defs.ST_OK, message_msn, peer.peer_id, 100, peer.incarnation)
    seen = None if ended is None else (ended.status, ended.msn, ended.peer_id, ended.length, ended.peer_inc)
    if seen != expected:
        errors.append(f"A (100 bytes to peer 172, delivered, {stimulus}): TX completion "
                      f"{describe((done, ended))}, expected OK of MSN {message_msn} with peer inc "
                      f"{peer.incarnation:#x}")
    payload = tb.rtl_posted[message]["payload"]
    # every DATA to peer 172 after A was posted is a copy of A, since the ring's messages had all ended
    copies = [(msn, inc, p) for msn, inc, _, p in received[known_copies:]]
    exact = [(msn, inc) for msn, inc, p in copies if p == payload]
    if not copies or len(exact) != len(copies) or len(set(exact)) != 1:
        errors.append(f"A reached peer 172 as {len(copies)} copies under (MSN, inc) {sorted(set(exact))}, "
                      f"{len(exact)} byte-exact, expected every copy byte-exact under one MSN, so that it is "
                      f"delivered exactly once")
    aborts = aborts_to(peer)
    if aborts:
        errors.append(f"{len(aborts)} ACK ABORTED to peer 172, which delivered every message, first at cycle "
                      f"{aborts[0][0]}: {aborts[0][1].describe()}")

    # no PROBE of A past twice the give-up time from its last answer
    taken_answers = {id(h): cycle for cycle, h in tb.rx.accept_log if id(h) in answered}
    dropped_answers = {id(h): cycle for cycle, h in inputs.dropped if id(h) in answered}
    answers_of_a = [key for key, (_, header, _) in answered.items() if header.msn == message_msn]
    probes = [cycle for cycle, h in peer.packets if h.type == defs.DATA and h.probe and h.msn == message_msn]
    late = []
    for cycle in probes:
        last = max([sent_at] + [taken_answers[key] for key in answers_of_a
                                if key in taken_answers and taken_answers[key] < cycle])
        if cycle > last + 2 * give_up_cycles(tb) + SLACK_CYCLES:
            late.append((cycle, last))
    if late:
        ticks = (late[0][0] - late[0][1]) // tb.config.tick_cycles
        errors.append(f"A ({stimulus}): PROBE at cycle {late[0][0]}, {ticks} ticks after its last answer at cycle "
                      f"{late[0][1]}, expected none past twice the give-up time ({len(late)} late PROBEs)")

    # every answer to A is taken or dropped at the input
    taken_a = sorted(taken_answers[key] for key in answers_of_a if key in taken_answers)
    dropped_a = sorted(dropped_answers[key] for key in answers_of_a if key in dropped_answers)
    lost = [answered[key][0] for key in answers_of_a if key not in taken_answers and key not in dropped_answers]
    if lost:
        errors.append(f"{len(lost)} answers of peer 172 to A, sent at cycles {lost[:4]}, were neither taken nor "
                      f"dropped at the input")

    # the other completions
    _, completion = watch.completion_of(contact)
    if completion is None or completion.status != defs.ST_OK or completion.peer_inc != peer.incarnation:
        errors.append(f"first contact ended {describe(watch.completion_of(contact))}, expected OK with peer inc "
                      f"{peer.incarnation:#x}")
    for msn, cookie in enumerate(filled, start=1):
        _, completion = watch.completion_of(cookie)
        seen = None if completion is None else (completion.status, completion.msn, completion.peer_inc)
        if seen != (defs.ST_OK, msn, peer.incarnation):
            errors.append(f"command {cookie:#x}: {describe(watch.completion_of(cookie))}, expected OK of MSN {msn} "
                          f"with peer inc {peer.incarnation:#x}")
    errors += late_descriptor_errors(watch, [contact] + filled + [message], "peer 172")

    # the receive side
    receive, taken, stored, refused = receive_errors(tb, watch, verdicts, sender, 100)
    errors += receive
    if tb.rx.outstanding:
        errors.append(f"{len(tb.rx.outstanding)} DATA of peer 173 taken at the input got no verdict")
    errors += tb.rx.errors_with_fields + list(tb.tx.errors)
    no_room = sum(1 for _, _, h in watch.headers if h.type == defs.BUSY and h.code == defs.BUSY_NO_ROOM
                  and h.dst_id == sender.peer_id)

    tb.log.info(f"long stall: {stimulus}, give-up time {give_up_cycles(tb)} cycles, {len(probes)} PROBEs of A, "
                f"last at cycle {probes[-1] if probes else None}, answers to A taken at cycles {taken_a[:4]} "
                f"({len(taken_a)}), dropped at cycles {dropped_a[:4]} ({len(dropped_a)}), completion "
                f"{describe((done, ended))}, {stall_figure(stretches)}, peer 173: {taken} of {len(offered)} "
                f"DATA taken, {stored} stored, {refused} not stored, {no_room} BUSY NO_ROOM")
    assert_clean(tb, errors)
