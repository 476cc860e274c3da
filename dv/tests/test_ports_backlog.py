import collections
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.traffic import payload_for
from model import defs
from model.wire import Header, Packet
from tests.test_ports_hold import (ROUND_TRIP, SLACK_CYCLES, STALL_CYCLES, WHEEL_LATENESS_TICKS, StalledInput,
                                   aborts_to, describe, engine_headers)
from tests.test_ports_tx import (INCARNATION, LOCAL_ID, MTU, TICK_CYCLES, assert_clean, fill_ring, first_contact,
                                 give_up_cycles, late_descriptor_errors, settle, start_ports)

warnings.filterwarnings("ignore", category=DeprecationWarning)

# an answer to a header taken at the input leaves the header output within this many cycles
ANSWER_CYCLES = 400


def bound_cycles(tb, give_ups=2):
    return (give_ups * tb.config.give_up + tb.config.probe_timeout + WHEEL_LATENESS_TICKS) * tb.config.tick_cycles


def inbound_packet(peer, msn, length, offset=0, probe=0, retransmit=0, attempt=0, priority=7):
    size = 0 if probe else min(MTU, length - offset)
    header = Header(type=defs.DATA, priority=priority, probe=probe, retransmit=retransmit, src_id=peer.peer_id,
                    dst_id=LOCAL_ID, src_inc=peer.incarnation, dst_inc=INCARNATION, msn=msn, handle=msn,
                    msg_len=length, offset=offset, length=size, attempt=attempt)
    payload = b"" if probe else payload_for(peer.peer_id, msn, length)[offset:offset + size]
    return Packet(header, payload)


def stalls_between(inputs, start, stop):
    found = [(low, high) for low, high in inputs.stalls if low < stop and high > start]
    if inputs.low_since is not None and inputs.stalled() and inputs.low_since < stop:
        found.append((inputs.low_since, None))
    return found


def verdicts_of(tb, src_id, msn):
    return [d for d in tb.rx.verdict_log if d.src_id == src_id and d.msn == msn]


def taken(tb, src_id, msn=None, packet_type=None, code=None, since=0):
    return [(cycle, h) for cycle, h in tb.rx.accept_log if h.src_id == src_id and cycle >= since
            and (msn is None or h.msn == msn) and (packet_type is None or h.type == packet_type)
            and (code is None or h.code == code)]


def tx_completion_counts(watch):
    return collections.Counter(c.cookie for _, c in watch.completions if c.kind == defs.CPL_KIND_TX)


def ok_status_errors(watch, cookies, peer, name):
    errors = []
    counts = tx_completion_counts(watch)
    for cookie in cookies:
        done, completion = watch.completion_of(cookie)
        if completion is None or completion.status != defs.ST_OK or completion.peer_inc != peer.incarnation:
            errors.append(f"{name} {cookie:#x}: TX completion {describe((done, completion))}, expected OK with peer "
                          f"inc {peer.incarnation:#x}, because peer {peer.peer_id} received it and answered ACK OK")
        if counts[cookie] > 1:
            errors.append(f"{name} {cookie:#x}: {counts[cookie]} TX completions, expected one")
    return errors


# TX completions beyond the internal queue while the ring is full


@cocotb.test()
async def test_tx_completions(dut):
    # Peer 176 answers every message ACK OK once it holds all of its packets. Sixteen completions fill the ring,
    # 48 more messages end while software still consumes nothing, and then A follows. The ring stays full for
    # three give-up times after A's last packet reached the peer.
    tb, scripts, watch = await start_ports(dut, seed=10101, peers={}, scripted={176: 0x9176}, cpl_size_log2=4)
    peer = scripts[176]
    peer.policy = lambda header: peer.acknowledge(header, delay=ROUND_TRIP)
    inputs = StalledInput(tb)
    _, held, filled = await fill_ring(tb, watch, peer)
    full_at = tb.cycle

    backlog = [tb.post_rtl(peer.peer_id, 100) for _ in range(48)]
    await settle(dut.clk, lambda: len(peer.data(length=100)) >= 1 + 16 + len(backlog), 20000)
    await ClockCycles(dut.clk, 4 * ROUND_TRIP)

    length = 3 * MTU
    message = tb.post_rtl(peer.peer_id, length)
    await settle(dut.clk, lambda: len(peer.data(length=length)) >= 3, 20000)
    sent = peer.data(length=length)
    sent_at = sent[-1][0] if sent else tb.cycle
    await ClockCycles(dut.clk, max(1, sent_at + 3 * give_up_cycles(tb) - tb.cycle))
    released_at = tb.cycle
    held["held"] = False
    cookies = filled + backlog + [message]
    await settle(dut.clk, lambda: all(watch.completion_of(c)[0] is not None for c in cookies), 40000)
    await ClockCycles(dut.clk, 1000)

    errors = []
    msn = sent[0][1].msn if sent else None
    stimulus = (f"ring full from cycle {full_at}, {len(backlog)} more messages answered ACK OK, A's packets at the "
                f"peer by cycle {sent_at}, software consumes again at cycle {released_at}")
    if len(sent) < 3:
        errors.append(f"{stimulus}: {len(sent)} packets of A reached the peer, expected 3: the case did not run as "
                      f"planned")

    # the input
    stalls = stalls_between(inputs, full_at, released_at)
    if stalls:
        errors.append(f"{stimulus}: the input was not ready for {STALL_CYCLES} cycles or more in {stalls[:4]}, "
                      f"{len(inputs.dropped)} packets dropped by the neighbor, expected no stall on TX completions")

    # A
    acks = taken(tb, peer.peer_id, msn, defs.ACK, defs.ACK_OK)
    acks_in_hold = [cycle for cycle, _ in acks if cycle < released_at]
    if not acks_in_hold:
        dropped = [cycle for cycle, h in inputs.dropped if h.src_id == peer.peer_id and h.msn == msn]
        errors.append(f"{stimulus}: no ACK OK of A (MSN {msn}) taken at the input before the release, its answers "
                      f"dropped at cycles {dropped[:6]}, expected its ACK OK taken while the ring is full")
    else:
        probes = [cycle for cycle, h in engine_headers(watch, peer.peer_id, acks_in_hold[0] + SLACK_CYCLES,
                                                       type=defs.DATA, probe=1, msn=msn)]
        if probes:
            errors.append(f"{stimulus}: PROBEs of A at cycles {probes[:6]} after its ACK OK was taken at cycle "
                          f"{acks_in_hold[0]}, expected none")

    # completions
    errors += ok_status_errors(watch, filled, peer, "filling message")
    errors += ok_status_errors(watch, backlog, peer, "message ended with the ring full")
    errors += ok_status_errors(watch, [message], peer, "A")
    errors += late_descriptor_errors(watch, cookies, "ring full")
    aborts = aborts_to(peer)
    if aborts:
        errors.append(f"{stimulus}: {len(aborts)} ACK ABORTED to the peer, which delivered every message, first "
                      f"{aborts[0][1].describe()} at cycle {aborts[0][0]}")
    errors += list(tb.tx.errors)

    statuses = collections.Counter(defs.STATUS_NAMES[c.status] for _, c in watch.completions
                                   if c.kind == defs.CPL_KIND_TX and c.cookie in cookies)
    longest = max([high - low for low, high in inputs.stalls] + [0])
    tb.log.info(f"tx completions: {stimulus}, give-up time {give_up_cycles(tb)} cycles, stalls {len(stalls)} "
                f"(longest {longest} cycles), {len(inputs.dropped)} packets dropped, A's ACK OK taken at cycles "
                f"{[cycle for cycle, _ in acks]}, A {describe(watch.completion_of(message))}, statuses "
                f"{dict(statuses)}")
    assert_clean(tb, errors)


# the last packet of a message with no completion room


@cocotb.test()
async def test_rx_last_packet(dut):
    # With the ring full of TX completions, peer 178 sends 40 two-packet messages back to back, whose RX completions
    # use up the inbound state's completion room. Peer 174 follows with the three packets of a 12,288-byte message
    # and four PROBEs of it. Software consumes again 1,000 cycles after the last packet, before the first resend
    # pass, and both peers send again whatever the engine asks for.
    tb, scripts, watch = await start_ports(dut, seed=10201, peers={}, scripted={174: 0x9174, 177: 0x9177,
                                                                            178: 0x9178}, cpl_size_log2=4)
    sender, filler, crowd = scripts[174], scripts[177], scripts[178]
    inputs = StalledInput(tb)
    _, held, filled = await fill_ring(tb, watch, filler)
    full_at = tb.cycle

    length = 3 * MTU
    msn = 0
    crowd_count = 40
    crowd_length = 2 * MTU
    lengths = {sender.peer_id: length, crowd.peer_id: crowd_length}
    resent = []

    def serve_resends(cycle):
        for peer in (sender, crowd):
            for at, header in peer.packets:
                if header.type != defs.RESEND or (peer.peer_id, at, header.msn, header.offset) in resent:
                    continue
                resent.append((peer.peer_id, at, header.msn, header.offset))
                for offset in range(header.offset, header.offset + header.length, MTU):
                    inputs.arrive(inbound_packet(peer, header.msn, lengths[peer.peer_id], offset, retransmit=1,
                                                 priority=6))

    tb.cycle_hooks.append(serve_resends)
    dropped_before = await tb.host.read("DATA_DROPPED")
    for number in range(crowd_count):
        for offset in range(0, crowd_length, MTU):
            inputs.queue(inbound_packet(crowd, number, crowd_length, offset, priority=6))
    for offset in range(0, length, MTU):
        inputs.queue(inbound_packet(sender, msn, length, offset, priority=5))
    await settle(dut.clk, lambda: len(taken(tb, sender.peer_id, msn, defs.DATA)) >= 3, 4000)
    for _ in range(4):
        await ClockCycles(dut.clk, 200)
        inputs.arrive(inbound_packet(sender, msn, length, probe=1, priority=5))
    last_at = max([cycle for cycle, h in taken(tb, sender.peer_id, msn, defs.DATA) if not h.probe] + [full_at])
    await ClockCycles(dut.clk, max(1, last_at + 1000 - tb.cycle))
    verdicts_in_hold = list(verdicts_of(tb, sender.peer_id, msn))
    crowd_in_hold = [d for d in tb.rx.verdict_log if d.src_id == crowd.peer_id]
    released_at = tb.cycle
    held["held"] = False

    def delivered(peer_id, number):
        return [p for src, m, p, _ in tb.rx.delivered if (src, m) == (peer_id, number)]

    def all_delivered():
        return delivered(sender.peer_id, msn) and all(delivered(crowd.peer_id, n) for n in range(crowd_count))

    await settle(dut.clk, lambda: all_delivered() and all(watch.completion_of(c)[0] is not None for c in filled),
                 4 * tb.config.resend_timeout * TICK_CYCLES)
    await ClockCycles(dut.clk, 1000)
    dropped = await tb.host.read("DATA_DROPPED") - dropped_before

    errors = []
    names = {defs.RXD_STORE: "STORE", defs.RXD_DROP: "DROP", defs.RXD_END: "END", defs.RXD_STORE_END: "STORE_END"}
    data_taken = [cycle for cycle, h in taken(tb, sender.peer_id, msn, defs.DATA) if not h.probe]
    crowd_drops = [d.msn for d in crowd_in_hold if d.kind == defs.RXD_DROP]
    crowd_ends = [d.msn for d in crowd_in_hold if d.kind == defs.RXD_END]
    stimulus = (f"ring full from cycle {full_at}, {crowd_count} messages of peer 178 offered, packets of MSN {msn} "
                f"of peer 174 taken at cycles {data_taken[:3]}, software consumes again at cycle {released_at}")
    if not crowd_drops:
        errors.append(f"{stimulus}: no packet of peer 178 dropped before the release ({len(crowd_ends)} of its "
                      f"messages ended), expected the completion room used up ahead of peer 174's message")

    # the message of peer 174
    kinds_in_hold = [names.get(d.kind, d.kind) for d in verdicts_in_hold]
    if sorted(kinds_in_hold) != ["DROP", "STORE", "STORE"]:
        errors.append(f"{stimulus}: verdicts before the release {kinds_in_hold}, expected STORE, STORE and a DROP "
                      f"for the last packet, and no END")
    stalls = stalls_between(inputs, full_at, released_at)
    if stalls:
        errors.append(f"{stimulus}: the input was not ready for {STALL_CYCLES} cycles or more in {stalls[:4]}, "
                      f"expected no stall while the ring is full")
    resends = [(cycle, h) for cycle, h in sender.packets if h.type == defs.RESEND and h.msn == msn]
    asked = [(h.offset, h.length) for cycle, h in resends if cycle >= released_at]
    if (2 * MTU, MTU) not in asked:
        errors.append(f"{stimulus}: RESENDs after the release {asked}, at cycles {[c for c, _ in resends]}, "
                      f"expected one for [8192, 12288), the dropped last packet")
    payload = payload_for(sender.peer_id, msn, length)
    copies = delivered(sender.peer_id, msn)
    if len(copies) != 1 or copies[0] != payload:
        errors.append(f"{stimulus}: message delivered {len(copies)} times, {sum(p == payload for p in copies)} "
                      f"byte-exact, expected once")
    ends = [d for d in verdicts_of(tb, sender.peer_id, msn) if d.kind == defs.RXD_END]
    if [(d.status, d.length) for d in ends] != [(defs.ST_OK, length)]:
        errors.append(f"{stimulus}: END verdicts {[(d.status, d.length) for d in ends]}, expected one OK of "
                      f"{length} bytes")
    rx = [c for _, c in watch.completions if c.kind == defs.CPL_KIND_RX and c.peer_id == sender.peer_id]
    if [(c.status, c.msn, c.length, c.peer_inc) for c in rx] != [(defs.ST_OK, msn, length, sender.incarnation)]:
        errors.append(f"{stimulus}: RX completions {[c.describe() for c in rx]}, expected one OK of MSN {msn}, "
                      f"{length} bytes, peer inc {sender.incarnation:#x}")
    acks = [cycle for cycle, h in sender.packets if h.type == defs.ACK and h.code == defs.ACK_OK and h.msn == msn]
    if not acks:
        errors.append(f"{stimulus}: no ACK OK to peer 174, expected one after the message completed")

    # the messages of peer 178 and the counter
    crowd_rx = collections.Counter(c.msn for _, c in watch.completions if c.kind == defs.CPL_KIND_RX
                                   and c.peer_id == crowd.peer_id and c.status == defs.ST_OK)
    wrong = [n for n in range(crowd_count) if len(delivered(crowd.peer_id, n)) != 1 or crowd_rx[n] != 1]
    if wrong:
        errors.append(f"{stimulus}: messages of peer 178 {wrong[:8]} delivered "
                      f"{[len(delivered(crowd.peer_id, n)) for n in wrong[:8]]} times with "
                      f"{[crowd_rx[n] for n in wrong[:8]]} RX completions OK, expected each once")
    drops = [d for d in tb.rx.verdict_log if d.kind == defs.RXD_DROP and d.src_id in lengths]
    if dropped != len(drops) or not any(d.src_id == sender.peer_id for d in drops):
        errors.append(f"{stimulus}: DATA_DROPPED rose by {dropped} with {len(drops)} DROP verdicts for peers 174 "
                      f"and 178, expected one count for each, the last packet of peer 174 among them")

    errors += ok_status_errors(watch, filled, filler, "filling message")
    errors += late_descriptor_errors(watch, filled, "ring full")
    errors += tb.rx.errors_with_fields + list(tb.tx.errors)
    if tb.rx.outstanding:
        errors.append(f"{len(tb.rx.outstanding)} packets got no verdict")
    longest = max([high - low for low, high in inputs.stalls] + [0])
    tb.log.info(f"rx last packet: {stimulus}, peer 178 before the release {len(crowd_ends)} ended and "
                f"{len(crowd_drops)} dropped, peer 174 verdicts before the release {kinds_in_hold}, stalls "
                f"{len(stalls)} (longest {longest} cycles), RESENDs to peer 174 (cycle, offset, length) "
                f"{[(c, h.offset, h.length) for c, h in resends]}, END verdicts {len(ends)}, RX completions {len(rx)}, "
                f"delivered {len(copies)}, DATA_DROPPED +{dropped} for {len(drops)} DROP verdicts, ACK OK at cycles "
                f"{acks[:4]}")
    assert_clean(tb, errors)


# single-packet DATA with no completion room


@cocotb.test()
async def test_single_packet_dropped(dut):
    # Peer 175 offers 48 single-packet DATA back to back while the ring is full of TX completions. Software consumes
    # again 2,000 cycles later, and the peer then sends every message again with the next attempt.
    tb, scripts, watch = await start_ports(dut, seed=10301, peers={}, scripted={175: 0x9175, 177: 0x9177},
                                           cpl_size_log2=4)
    sender, filler = scripts[175], scripts[177]
    inputs = StalledInput(tb)
    _, held, filled = await fill_ring(tb, watch, filler)
    full_at = tb.cycle

    count = 48
    length = 100
    busy_before = await tb.host.read("BUSY_SENT")
    dropped_before = await tb.host.read("DATA_DROPPED")
    for msn in range(count):
        inputs.queue(inbound_packet(sender, msn, length))
    await settle(dut.clk, lambda: len(taken(tb, sender.peer_id, packet_type=defs.DATA)) >= count, 2000)
    await ClockCycles(dut.clk, 2000)
    released_at = tb.cycle
    first_verdicts = {msn: [d.kind for d in verdicts_of(tb, sender.peer_id, msn)] for msn in range(count)}
    first_taken = [h.msn for _, h in taken(tb, sender.peer_id, packet_type=defs.DATA)]
    refusals = [(cycle, h) for cycle, h in sender.packets if h.type == defs.BUSY]
    busy = await tb.host.read("BUSY_SENT") - busy_before
    data_dropped = await tb.host.read("DATA_DROPPED") - dropped_before
    held["held"] = False
    await settle(dut.clk, lambda: all(watch.completion_of(c)[0] is not None for c in filled), 20000)
    await ClockCycles(dut.clk, 500)

    copies_from = tb.cycle
    for msn in range(count):
        inputs.arrive(inbound_packet(sender, msn, length, attempt=1))
    await settle(dut.clk, lambda: len(taken(tb, sender.peer_id, packet_type=defs.DATA, since=copies_from)) >= count,
                 4000)
    await ClockCycles(dut.clk, 1000)

    errors = []
    stimulus = f"ring full from cycle {full_at}, {count} DATA of peer 175 offered, software consumes at {released_at}"
    stalls = stalls_between(inputs, full_at, released_at)
    if stalls:
        errors.append(f"{stimulus}: the input was not ready for {STALL_CYCLES} cycles or more in {stalls[:4]}, "
                      f"expected no stall while the ring is full")
    if len(first_taken) != count:
        errors.append(f"{stimulus}: {len(first_taken)} of {count} DATA taken before the release, expected all")

    # the first copies: stored while the classifier has completion room, dropped unanswered after
    dropped = [msn for msn in range(count) if first_verdicts[msn] == [defs.RXD_DROP]]
    stored = [msn for msn in range(count) if first_verdicts[msn] == [defs.RXD_STORE_END]]
    other = {msn: kinds for msn, kinds in first_verdicts.items() if msn not in dropped + stored and kinds}
    if not dropped:
        errors.append(f"{stimulus}: no DATA dropped before the release ({len(stored)} stored), expected a DROP "
                      f"verdict once the classifier has no completion room")
    if other:
        errors.append(f"{stimulus}: verdicts {dict(list(other.items())[:4])}, expected one STORE_END or one DROP")
    if dropped and any(msn > dropped[0] for msn in stored):
        errors.append(f"{stimulus}: MSNs {[m for m in stored if m > dropped[0]]} stored after MSN {dropped[0]} was "
                      f"dropped, while the ring stayed full")
    if refusals or busy:
        errors.append(f"{stimulus}: {len(refusals)} BUSY headers to peer 175 (first {refusals[0][1].describe()}) "
                      f"and BUSY_SENT +{busy}, expected none, because a dropped DATA is handled as lost"
                      if refusals else f"{stimulus}: BUSY_SENT +{busy}, expected no BUSY")
    if data_dropped != len(dropped):
        errors.append(f"{stimulus}: DATA_DROPPED rose by {data_dropped} with {len(dropped)} DATA dropped")
    early_acks = sorted(h.msn for cycle, h in sender.packets if h.type == defs.ACK and h.code == defs.ACK_OK
                        and cycle < copies_from)
    if early_acks != stored:
        errors.append(f"{stimulus}: ACK OK before the copies for MSNs {early_acks}, expected exactly the stored "
                      f"MSNs {stored}")

    # every message stored and completed once
    deliveries = collections.Counter(m for src, m, p, _ in tb.rx.delivered
                                     if src == sender.peer_id and p == payload_for(src, m, length))
    rx = collections.Counter(c.msn for _, c in watch.completions if c.kind == defs.CPL_KIND_RX
                             and c.peer_id == sender.peer_id and c.status == defs.ST_OK)
    wrong = [msn for msn in range(count) if deliveries[msn] != 1 or rx[msn] != 1]
    if wrong:
        errors.append(f"{stimulus}: MSNs {wrong[:8]} delivered {[deliveries[m] for m in wrong[:8]]} times with "
                      f"{[rx[m] for m in wrong[:8]]} RX completions OK, expected each once, the dropped ones from "
                      f"their later copy")
    late_acks = sorted(set(h.msn for cycle, h in sender.packets if h.type == defs.ACK and h.code == defs.ACK_OK
                           and cycle >= copies_from))
    if late_acks != list(range(count)):
        errors.append(f"{stimulus}: ACK OK after the copies for MSNs {late_acks[:8]}..., expected all {count}")

    errors += ok_status_errors(watch, filled, filler, "filling message")
    errors += late_descriptor_errors(watch, filled, "ring full")
    errors += tb.rx.errors_with_fields + list(tb.tx.errors)
    if tb.rx.outstanding:
        errors.append(f"{len(tb.rx.outstanding)} packets got no verdict")
    longest = max([high - low for low, high in inputs.stalls] + [0])
    tb.log.info(f"single packet dropped: {stimulus}, {len(first_taken)} taken before the release, {len(stored)} "
                f"stored and {len(dropped)} dropped (first dropped MSN {dropped[0] if dropped else None}), "
                f"{len(refusals)} BUSY, BUSY_SENT +{busy}, DATA_DROPPED +{data_dropped}, stalls {len(stalls)} "
                f"(longest {longest} cycles), "
                f"later copies stored {sum(1 for m in dropped if deliveries[m] == 1)} of {len(dropped)}")
    assert_clean(tb, errors)


# control headers during a hold of the descriptor output


@cocotb.test()
async def test_descriptors_held_control(dut):
    # D has left whole for peer 193, which answers its PROBEs BUSY WAITING until one give-up time into the hold and
    # ACK OK after that. Then the descriptor output is held and C goes to peer 192, which answers nothing, and B
    # (20 packets) to peer 2 fills the descriptor queue. During the first give-up time peer 2 sends the engine
    # messages of one, three and 30 packets, and peer 195 sends packet 0 of a two-packet message and probes it. The
    # hold ends three give-up times after C's first packet.
    tb, scripts, watch = await start_ports(dut, seed=10401, peers={2: 0x0202},
                                           scripted={192: 0x9192, 193: 0x9193, 195: 0x9195})
    remote = tb.peers[2]
    silent, slow, prober = scripts[192], scripts[193], scripts[195]
    silent.policy = lambda header: []
    await first_contact(tb, 2)
    await first_contact(tb, slow.peer_id)

    # D, sent whole before the hold
    length = 3 * MTU
    answer_from = {}

    def answer_probes(header):
        if header.msg_len != length:
            return slow.acknowledge(header)
        if not header.probe:
            return []
        if "cycle" in answer_from and tb.cycle >= answer_from["cycle"]:
            return [(ROUND_TRIP, slow.answer(header, defs.ACK, defs.ACK_OK))]
        return [(ROUND_TRIP, slow.answer(header, defs.BUSY, defs.BUSY_WAITING))]

    slow.policy = answer_probes
    last = tb.post_rtl(slow.peer_id, length)
    await settle(dut.clk, lambda: len(slow.data(length=length)) >= 3, 20000)

    # the hold, C and B
    tb.tx.desc_ready.percent = 0
    hold_start = tb.cycle
    answer_from["cycle"] = hold_start + give_up_cycles(tb)
    given_up = tb.post_rtl(silent.peer_id, length)
    await settle(dut.clk, lambda: len(watch.data_of(length, silent.peer_id)) >= 3, 20000)
    sent_c = watch.data_of(length, silent.peer_id)
    first_c = sent_c[0][0] if sent_c else tb.cycle
    filling = tb.post_rtl(2, 20 * MTU)

    # traffic into the engine
    inbound_length = 2 * MTU
    prober_msn = 0
    inbound = []
    lengths = [200, 3 * MTU - 100, 120_000]
    served = []
    tb.rx.push(inbound_packet(prober, prober_msn, inbound_length, 0, priority=6))

    def serve_resends(cycle):
        for at, header in prober.packets:
            if header.type == defs.RESEND and header.msn == prober_msn and (at, header.offset) not in served:
                served.append((at, header.offset))
                for offset in range(header.offset, header.offset + header.length, MTU):
                    tb.rx.push(inbound_packet(prober, prober_msn, inbound_length, offset, retransmit=1, priority=6))

    tb.cycle_hooks.append(serve_resends)
    probes_sent = []
    release_at = first_c + 3 * give_up_cycles(tb)
    index = 0
    while tb.cycle < release_at:
        if tb.cycle < hold_start + give_up_cycles(tb) and index % 2 == 0:
            size = lengths[(index // 2) % 3] + index
            inbound.append((tb.cycle, size, tb.post_peer(2, size)))
        if index % 3 == 0 and not any(h.type == defs.ACK for _, h in prober.packets):
            probes_sent.append(tb.cycle)
            tb.rx.push(inbound_packet(prober, prober_msn, inbound_length, probe=1, priority=6))
        index += 1
        await ClockCycles(dut.clk, min(200, max(1, release_at - tb.cycle)))
    released_at = tb.cycle
    tb.tx.desc_ready.percent = 100
    await settle(dut.clk, lambda: all(watch.completion_of(c)[0] is not None for c in (last, given_up, filling)), 60000)
    await settle(dut.clk, lambda: not tb.outstanding_work(), 100_000, step=64)
    await ClockCycles(dut.clk, 1000)

    errors = []
    give_up = give_up_cycles(tb)
    stimulus = f"descriptor output held from cycle {hold_start} to {released_at}, C's first DATA at cycle {first_c}"
    in_hold = [(cycle, h) for cycle, _, h in watch.headers if hold_start <= cycle < released_at]

    # no DATA once the descriptor queue is full
    data_late = [(cycle, h) for cycle, h in in_hold if h.type == defs.DATA and not h.probe
                 and cycle >= hold_start + give_up]
    if data_late:
        errors.append(f"{stimulus}: {len(data_late)} DATA headers left from cycle {hold_start + give_up}, first "
                      f"{data_late[0][1].describe()} at cycle {data_late[0][0]}, expected none behind the full "
                      f"descriptor queue")
    data_early = [cycle for cycle, h in in_hold if h.type == defs.DATA and not h.probe]

    # answers to peer 195's PROBEs
    unanswered = []
    for cycle, header in taken(tb, prober.peer_id, prober_msn, defs.DATA, since=hold_start):
        if not header.probe or cycle >= released_at - ANSWER_CYCLES:
            continue
        # a PROBE that meets the message just completed is answered ACK OK instead
        answers = [at for at, h in engine_headers(watch, prober.peer_id, cycle, cycle + ANSWER_CYCLES)
                   if h.msn == prober_msn and (h.type == defs.GRANT or (h.type, h.code) in
                                               ((defs.BUSY, defs.BUSY_WAITING), (defs.ACK, defs.ACK_OK)))]
        if not answers:
            unanswered.append(cycle)
    if unanswered:
        errors.append(f"{stimulus}: PROBEs of peer 195 taken at cycles {unanswered[:6]} got no BUSY WAITING within "
                      f"{ANSWER_CYCLES} cycles ({len(unanswered)} in all)")

    # ACK OK for the messages of peer 2
    completed = {c.cookie: c for c in remote.completions}
    late = []
    for posted_at, size, cookie in inbound:
        completion = completed.get(cookie)
        if completion is None or completion.status != defs.ST_OK:
            late.append((size, completion.describe() if completion else "no completion"))
            continue
        acks = [at for at, h in engine_headers(watch, 2, posted_at, type=defs.ACK, code=defs.ACK_OK, receiver=1)
                if h.msn == completion.msn]
        if not acks or acks[0] >= released_at:
            late.append((size, f"ACK OK at cycles {acks[:2]}"))
    if late:
        errors.append(f"{stimulus}: messages of peer 2 posted in the first give-up time of the hold {late[:4]}, "
                      f"expected each answered ACK OK before the release")
    grants = [cycle for cycle, h in in_hold if h.type == defs.GRANT and h.dst_id == 2]

    # D: PROBEs with no packet held, then ACK OK
    probes_d = [cycle for cycle, h in in_hold if h.type == defs.DATA and h.probe and h.dst_id == slow.peer_id
                and cycle >= hold_start + give_up // 2]
    done_d, completion_d = watch.completion_of(last)
    if not probes_d:
        errors.append(f"{stimulus}: no PROBE of D from cycle {hold_start + give_up // 2} to the release, expected "
                      f"D to probe until its ACK OK")
    if completion_d is None or completion_d.status != defs.ST_OK or done_d >= released_at:
        errors.append(f"{stimulus}: D {describe((done_d, completion_d))}, expected OK before the release, after "
                      f"the ACK OK to its PROBE from cycle {answer_from['cycle']}")

    # messages given up in the hold
    ended = []
    for name, cookie, peer_id in (("C", given_up, silent.peer_id), ("B", filling, 2)):
        done, completion = watch.completion_of(cookie)
        if completion is None or completion.status != defs.ST_TIMEOUT:
            continue
        aborts = [at for at, h in engine_headers(watch, peer_id, hold_start, type=defs.ACK, code=defs.ACK_ABORTED)
                  if h.msn == completion.msn]
        held_descriptors = [at for at, _ in watch.descriptors_of(cookie) if at >= hold_start]
        ended.append((name, aborts[0] if aborts else None))
        if not aborts:
            errors.append(f"{stimulus}: {name} ended {completion.describe()} with no ACK ABORTED")
        elif held_descriptors and aborts[0] >= held_descriptors[0]:
            errors.append(f"{stimulus}: {name} ended TIMEOUT, its ACK ABORTED left at cycle {aborts[0]}, after its "
                          f"held descriptor at cycle {held_descriptors[0]}")
        if name == "B":
            delivered = [d for d in remote.deliveries if d.src_id == LOCAL_ID and d.msn == completion.msn]
            if delivered:
                errors.append(f"{stimulus}: B ended TIMEOUT, and peer 2 delivered it")
    done_c, completion_c = watch.completion_of(given_up)
    aborts_c = [at for at, _ in aborts_to(silent)]
    highest = first_c + bound_cycles(tb) + SLACK_CYCLES
    if completion_c is None or completion_c.status != defs.ST_TIMEOUT:
        errors.append(f"{stimulus}: C (to silent peer 192) {describe((done_c, completion_c))}, expected TIMEOUT")
    if not aborts_c or aborts_c[0] > highest:
        errors.append(f"{stimulus}: C's ACK ABORTED at cycles {aborts_c[:2]}, expected by cycle {highest}, twice the "
                      f"give-up time, one probe interval and the timer wheel's lateness after its first DATA")
    arrived_c = sorted(set(h.offset for cycle, h in silent.packets if h.type == defs.DATA and not h.probe
                           and (not aborts_c or cycle < aborts_c[0])))
    if completion_c is not None and completion_c.status == defs.ST_TIMEOUT and len(arrived_c) == 3:
        errors.append(f"{stimulus}: C ended TIMEOUT, but every packet of it reached peer 192 before its ACK ABORTED")

    # completions and the rest
    counts = tx_completion_counts(watch)
    twice = [cookie for cookie, number in counts.items() if number > 1]
    if twice:
        errors.append(f"{stimulus}: commands {twice} completed more than once")
    rx = [c for _, c in watch.completions if c.kind == defs.CPL_KIND_RX and c.peer_id == prober.peer_id]
    if [(c.status, c.msn) for c in rx] != [(defs.ST_OK, prober_msn)]:
        errors.append(f"{stimulus}: RX completions for peer 195 {[c.describe() for c in rx]}, expected one OK")
    errors += late_descriptor_errors(watch, [last, given_up, filling], "descriptors held")
    errors += list(tb.tx.errors)

    control = collections.Counter(defs.TYPE_NAMES[h.type] + ("/P" if h.type == defs.DATA and h.probe else "")
                                  for cycle, h in in_hold if cycle >= hold_start + give_up)
    tb.log.info(f"descriptors held, control: {stimulus}, give-up time {give_up} cycles, {len(data_early)} DATA "
                f"headers in the hold (last at cycle {data_early[-1] if data_early else None}), headers after the "
                f"first give-up time {dict(control)}, GRANTs to peer 2 {len(grants)}, PROBEs of peer 195 "
                f"{len(probes_sent)} with {len(unanswered)} unanswered, peer 2 messages {len(inbound)} with "
                f"{len(late)} late, D {describe((done_d, completion_d))}, given up (name, ACK ABORTED) {ended}, "
                f"C {describe((done_c, completion_c))}, B {describe(watch.completion_of(filling))}")
    assert_clean(tb, errors)


# the bound under a hold of the header output


@cocotb.test()
async def test_header_held_bound(dut):
    # Peer 194 receives packets 0 and 1 of A, asks for packet 2 once 50 ticks later, and aborts A 50 ticks after
    # that. Its ACK ABORTED is lost, and after TOMBSTONE ticks it answers every header of A ACK OK. The header
    # output is held for four give-up times from A's last packet. The short resend timeout of the peer is a cost,
    # not a breach of the timer order, and lets its tombstone end inside the hold.
    tb, scripts, watch = await start_ports(dut, seed=10501, peers={}, scripted={194: 0x9194})
    peer = scripts[194]
    peer.policy = lambda header: peer.acknowledge(header, delay=ROUND_TRIP)
    await first_contact(tb, peer.peer_id)

    length = 3 * MTU
    pass_ticks = 50
    timeline = {}
    received = set()

    def receiver(header):
        if header.msg_len != length:
            return peer.acknowledge(header, delay=ROUND_TRIP)
        cycle = tb.cycle
        if "forget" in timeline and cycle >= timeline["forget"]:
            return [(ROUND_TRIP, peer.answer(header, defs.ACK, defs.ACK_OK))]
        if "abort" in timeline and cycle >= timeline["abort"]:
            return [(ROUND_TRIP, peer.answer(header, defs.ACK, defs.ACK_ABORTED))]
        if header.probe:
            return [(ROUND_TRIP, peer.answer(header, defs.BUSY, defs.BUSY_WAITING))]
        if header.offset == 2 * MTU and not header.retransmit:
            return []
        received.add(header.offset)
        timeline["last"] = cycle
        if len(received) == 3:
            timeline["delivered"] = cycle
            return [(ROUND_TRIP, peer.answer(header, defs.ACK, defs.ACK_OK))]
        return []

    def resend_pass(cycle):
        if "last" not in timeline or "delivered" in timeline or "resend" in timeline:
            return
        if cycle >= timeline["last"] + pass_ticks * TICK_CYCLES:
            timeline["resend"] = cycle
            timeline["abort"] = cycle + pass_ticks * TICK_CYCLES
            timeline["forget"] = timeline["abort"] + tb.config.tombstone * TICK_CYCLES
            data = peer.data(length=length)[0][1]
            peer.send(peer.answer(data, defs.RESEND, offset=2 * MTU, length=MTU))

    peer.policy = receiver
    tb.cycle_hooks.append(resend_pass)
    message = tb.post_rtl(peer.peer_id, length)
    await settle(dut.clk, lambda: len(peer.data(length=length)) >= 3, 20000)
    tb.tx.hdr_ready.percent = 0
    hold_start = tb.cycle
    await ClockCycles(dut.clk, 4 * give_up_cycles(tb))
    released_at = tb.cycle
    tb.tx.hdr_ready.percent = 100
    await settle(dut.clk, lambda: watch.completion_of(message)[0] is not None, 40000)
    await ClockCycles(dut.clk, 2000)

    errors = []
    msn = peer.data(length=length)[0][1].msn if peer.data(length=length) else None
    stimulus = (f"header output held from cycle {hold_start} to {released_at}, RESEND at cycle "
                f"{timeline.get('resend')}, A aborted by the peer at cycle {timeline.get('abort')}, forgotten at "
                f"cycle {timeline.get('forget')}")
    if "forget" not in timeline or timeline["forget"] > released_at:
        errors.append(f"{stimulus}: expected the peer to forget A inside the hold, the case did not run as planned")
    done, completion = watch.completion_of(message)
    delivered = "delivered" in timeline
    if completion is None:
        errors.append(f"{stimulus}: A has no completion")
    elif completion.status == defs.ST_OK and not delivered:
        errors.append(f"{stimulus}: A ended {describe((done, completion))}, but peer 194 aborted it and never "
                      f"delivered it")

    # answers taken for A
    answers = [(cycle, h) for cycle, h in taken(tb, peer.peer_id, msn) if h.receiver and not
               (h.type == defs.ACK)]
    acks = [cycle for cycle, h in taken(tb, peer.peer_id, msn, defs.ACK, defs.ACK_OK)]
    if completion is not None and completion.status == defs.ST_OK and acks:
        before = [cycle for cycle, _ in answers if cycle < acks[0]]
        start = before[-1] if before else (peer.data(length=length)[0][0] if peer.data(length=length) else 0)
        limit = start + 2 * give_up_cycles(tb) + TICK_CYCLES
        if acks[0] > limit:
            errors.append(f"{stimulus}: A ended OK by the ACK OK taken at cycle {acks[0]}, later than cycle {limit}, "
                          f"twice the give-up time after its last answer at cycle {start}")
    errors += late_descriptor_errors(watch, [message], "header held")
    errors += list(tb.tx.errors)
    tb.log.info(f"header held bound: {stimulus}, give-up time {give_up_cycles(tb)} cycles, answers of A taken at "
                f"cycles {[cycle for cycle, _ in answers]}, ACK OK taken at cycles {acks[:4]}, peer delivered "
                f"{delivered}, A {describe((done, completion))}")
    assert_clean(tb, errors)
