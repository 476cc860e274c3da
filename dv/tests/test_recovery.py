import collections
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.stall import InputStall
from env.testbench import wait_until
from env.traffic import payload_for
from model import Config, Endpoint, defs
from tests.test_incast import (
    RETRANSMIT_BOUND,
    DropFirstCopy,
    assert_clean,
    finish_directed,
    refused_but_acknowledged,
    retransmission_figures,
    run_incast,
    sent_by_peers,
    start_directed,
)
from tests.test_loss import Refuser, TailDrop, completions_per_message, start_sender

warnings.filterwarnings("ignore", category=DeprecationWarning)

CONTROL_PRIORITY = 7
# fabric round trip of the directed benches (delay and jitter of 200 cycles each way), in ticks
ROUND_TRIP_TICKS = 10
# longest expiry lateness of the timer wheel under full load, from the specification
WHEEL_LATENESS_TICKS = 72
# a deferred pass is tried again after this many ticks
RETRY_TICKS = 4
SIDE_COOKIE = 1 << 20


def ticks(tb, cycles):
    return cycles / tb.config.tick_cycles


def unscheduled_priority(config, length):
    over = sum(1 for index in range(0, 7 - config.prio_split) if length > config.cutoff[index])
    return max(config.prio_split, 7 - over)


def data_headers(headers, src_id=None, length=None):
    return [h for h in headers if h.type == defs.DATA and not h.probe
            and (src_id is None or h.src_id == src_id) and (length is None or h.msg_len == length)]


def accepted_data(tb, src_id, length):
    return [(cycle, h) for cycle, h in tb.rx.accept_log
            if h.type == defs.DATA and not h.probe and h.src_id == src_id and h.msg_len == length]


def delivery_cycle(tb, src_id, length):
    for index, descriptor in enumerate(tb.rx.verdict_log):
        if descriptor.src_id != src_id or descriptor.status != defs.ST_OK:
            continue
        if descriptor.kind in (defs.RXD_END, defs.RXD_STORE_END) and descriptor.length == length:
            return tb.rx.verdict_cycles[index]
    return None


def zero_retransmission(tb, errors, name):
    flagged, sent_again, dropped = retransmission_figures(tb)
    if dropped == 0 and (flagged or sent_again):
        errors.append(f"{name}: {flagged} bytes retransmitted and {sent_again} bytes sent again with nothing dropped")


def engine_retransmission(tb, errors, name):
    flagged = sum(h.length for _, h in tb.tx.log if h.type == defs.DATA and h.retransmit and not h.probe)
    dropped = tb.fabric.stats["dropped_bytes"]
    tb.log.info(f"{name}: engine retransmitted {flagged} bytes, fabric dropped {dropped} bytes")
    if flagged > RETRANSMIT_BOUND * dropped:
        errors.append(f"the engine retransmitted {flagged} bytes for {dropped} dropped bytes")


# priorities at the transmit header port


def priority_errors(tb):
    config = tb.tx.config
    grants = collections.defaultdict(list)
    for cycle, header in tb.rx.accept_log:
        if header.type == defs.GRANT and header.receiver:
            grants[(header.src_id, header.msn, header.msg_len)].append((cycle, header.offset, header.grant_priority))
    errors = []
    seen = collections.Counter()
    for cycle, header in tb.tx.log:
        if header.type != defs.DATA:
            seen[defs.TYPE_NAMES[header.type]] += 1
            expected = {CONTROL_PRIORITY}
        elif header.probe:
            seen["PROBE"] += 1
            # a PROBE in line travels at its message's unscheduled priority
            expected = {CONTROL_PRIORITY, unscheduled_priority(config, header.msg_len)}
        elif header.offset < min(header.msg_len, config.unsched_bytes):
            seen["unscheduled DATA"] += 1
            expected = {unscheduled_priority(config, header.msg_len)}
        else:
            seen["scheduled DATA"] += 1
            # any GRANT taken before the packet left whose offset covers it
            expected = {priority for grant_cycle, offset, priority in grants[(header.dst_id, header.msn, header.msg_len)]
                        if grant_cycle < cycle and offset > header.offset}
        if header.priority not in expected:
            taken = grants.get((header.dst_id, header.msn, header.msg_len), []) if header.type == defs.DATA else []
            errors.append(f"priority {header.priority} at cycle {cycle}, expected one of {sorted(expected)}: "
                          f"{header.describe()}; GRANTs taken (cycle, offset, priority) {taken[:8]}")
    return errors, seen


@cocotb.test()
async def test_probe_priority(dut):
    # the engine sends scheduled messages to one peer, more than its overcommit, so waiting ones probe, and takes
    # messages from three peers into a table of four slots with one packet of each lost
    lost = DropFirstCopy(lambda h: h.offset == 4096 and h.msg_len in (5 * 4096, 150 * 1024))
    tb, monitor = await start_directed(dut, seed=3101, peer_count=4, registers={"INBOUND_LIMIT": 4},
                                       drop_filter=lost)
    for _ in range(12):
        tb.post_rtl(1, 150 * 1024)
    for index in range(18):
        tb.post_peer(2 + index % 3, (5 * 4096, 20000, 3000, 150 * 1024)[index % 4])
    cycles = await tb.drain(max_cycles=3_000_000)

    errors, seen = priority_errors(tb)
    engine_retransmission(tb, errors, "priorities at the transmit port")
    for kind in ("PROBE", "GRANT", "RESEND", "ACK", "BUSY", "unscheduled DATA", "scheduled DATA"):
        if not seen[kind]:
            errors.append(f"no {kind} left the engine, so its priority was not checked")
    await finish_directed(tb, monitor, "priorities at the transmit port", cycles, errors, replay=False,
                          extra=f"headers by kind {dict(seen)}, lost {len(lost.dropped)}")


# a lost packet at grant priority 0 under a downlink that never idles


class SteadyStream:
    """Posts one single-packet message every period cycles, in turn from the given peers, until stopped."""

    def __init__(self, tb, peers, length, period):
        self.tb = tb
        self.peers = peers
        self.length = length
        self.period = period
        self.running = False
        self.count = 0
        self.next = 0

    def __call__(self, cycle):
        if not self.running or cycle < self.next:
            return
        self.next = cycle + self.period
        self.tb.post_peer(self.peers[self.count % len(self.peers)], self.length)
        self.count += 1


def sent_offsets(peer, length):
    return {h.offset for h in data_headers(peer.sent_log, length=length)}


def longest_gap(cycles, first, last):
    marks = [first] + [c for c in cycles if first < c < last] + [last]
    return max(later - earlier for earlier, later in zip(marks, marks[1:]))


@cocotb.test()
async def test_level0_backlog(dut):
    # PRIO_SPLIT 1 grants every message at priority 0. Two messages with one granted packet lost each fill a table
    # of two, and single-packet messages at priority 6 keep the downlink from idling for 4 ticks.
    held = 160 * 1024
    new = 3 * 4096
    registers = {"PRIO_SPLIT": 1, "INBOUND_LIMIT": 2}
    lost = DropFirstCopy(lambda h: h.msg_len == held and h.offset == 30 * 4096)
    tb, monitor = await start_directed(dut, seed=3201, peer_count=9, registers=registers, drop_filter=lost,
                                       downlink=True)
    tick = tb.config.tick_cycles
    resend_timeout = tb.config.resend_timeout
    for peer_id in (6, 7, 8, 9):
        tb.peers[peer_id].config = Config(busy_limit=4)

    stream = SteadyStream(tb, (3, 4, 5), 2000, 120)
    tb.cycle_hooks.append(stream)
    tb.post_peer(1, held)
    tb.post_peer(2, held)
    await wait_until(dut.clk, lambda: len(lost.dropped) == 2, "both granted packets lost", step=16)
    stream.running = True
    await wait_until(dut.clk, lambda: all(len(sent_offsets(tb.peers[p], held)) == held // 4096 for p in (1, 2)),
                     "the held messages sent", step=16)
    await ClockCycles(dut.clk, 1000)
    last_data = max(cycle for peer_id in (1, 2) for cycle, _ in accepted_data(tb, peer_id, held))
    bound_ticks = resend_timeout + 2 * resend_timeout + WHEEL_LATENESS_TICKS + RETRY_TICKS + ROUND_TRIP_TICKS
    deadline = last_data + bound_ticks * tick

    # new messages while the held ones fill the table, and more once they should have left it
    for peer_id in (6, 7):
        tb.post_peer(peer_id, new)
    await ClockCycles(dut.clk, max(0, deadline - tb.cycle) + 5 * tick)
    late = [(peer_id, tb.post_peer(peer_id, new)) for peer_id in (8, 9)]
    await ClockCycles(dut.clk, 80 * tick)
    stream.running = False
    stop = tb.cycle
    cycles = await tb.drain(max_cycles=3_000_000)

    errors = []
    data_cycles = [cycle for cycle, h in tb.rx.accept_log if h.type == defs.DATA and not h.probe]
    gap = longest_gap(data_cycles, last_data, stop)
    if gap >= RETRY_TICKS * tick:
        errors.append(f"the downlink idled for {gap} cycles before cycle {stop}, so the case did not run")
    for peer_id in (1, 2):
        delivered = delivery_cycle(tb, peer_id, held)
        if delivered is None or delivered > deadline:
            errors.append(f"peer {peer_id}: message with a lost priority-0 packet delivered at cycle {delivered}, "
                          f"bound {deadline} ({bound_ticks} ticks after its last DATA at cycle {last_data})")
    expect = {}
    for peer_id, cookie in late:
        completions = [c for c in tb.peers[peer_id].completions if c.cookie == cookie]
        if [c.status for c in completions] != [defs.ST_OK]:
            errors.append(f"peer {peer_id}: message posted after the bound ended {[c.describe() for c in completions]}")
    for (peer_id, cookie), entry in tb.peer_posted.items():
        ends = [c for c in tb.peers[peer_id].completions if c.cookie == cookie]
        if peer_id in (6, 7) and ends and ends[0].status == defs.ST_NO_ROOM:
            expect[(peer_id, cookie)] = (defs.ST_NO_ROOM, None)
    refusals = tb.count_headers(defs.BUSY, defs.BUSY_NO_ROOM, direction="from_engine")
    if not refusals:
        errors.append("no BUSY NO_ROOM was sent, so the table never filled")
    errors += await tb.check_outcome(replay=False, expect=expect)
    flagged, sent_again, dropped = retransmission_figures(tb)
    if flagged > RETRANSMIT_BOUND * dropped:
        errors.append(f"retransmitted {flagged} bytes for {dropped} dropped bytes")
    tb.log.info(f"level-0 backlog: {tb.summary(cycles)}; last held DATA {last_data}, bound {deadline}, delivered "
                f"{[delivery_cycle(tb, p, held) for p in (1, 2)]}, stream stopped {stop}, longest DATA gap {gap}, "
                f"NO_ROOM {refusals}, retransmitted {flagged} of {dropped} dropped")
    assert_clean(tb, errors)


# a stalled receive input while a packet of a silent message is queued


def queued_data(tb, src_id, msn, first, last):
    """Offsets of the message in [first, last) that are still in the fabric, the downlink or the neighbour."""
    packets = [entry[2] for entry in tb.fabric.queue]
    packets += [packet for queue in tb.downlink.queues for packet in queue]
    packets += [packet for _, packet in tb.downlink.in_flight]
    packets += list(tb.rx.queue) + ([tb.rx.offered[1]] if tb.rx.offered else [])
    return sorted({p.header.offset for p in packets if p.header.type == defs.DATA and not p.header.probe
                   and p.header.src_id == src_id and p.header.msn == msn and first <= p.header.offset < last})


class QueuedResendCheck:
    def __init__(self, tb):
        self.tb = tb
        self.seen = 0
        self.errors = []

    def __call__(self, cycle):
        log = self.tb.tx.log
        for sent, header in log[self.seen:]:
            if header.type != defs.RESEND:
                continue
            queued = queued_data(self.tb, header.dst_id, header.msn, header.offset, header.offset + header.length)
            if queued:
                self.errors.append(f"RESEND at cycle {sent} names offsets {queued} still queued: {header.describe()}")
        self.seen = len(log)


@cocotb.test()
async def test_stalled_input(dut):
    silent = 20 * 4096
    burst = 2000
    tb, monitor = await start_directed(dut, seed=3301, peer_count=5, downlink=True)
    tb.rx.ready.percent = 100
    tb.tx.hdr_ready.percent = 100
    tb.tx.desc_ready.percent = 100
    tick = tb.config.tick_cycles
    stall = InputStall(tb)
    check = QueuedResendCheck(tb)
    tb.cycle_hooks.append(check)

    # the burst peers probe rarely, so that their PROBEs do not overtake their own queued packets, which is the
    # case of the overtaking PROBE test
    for peer_id in list(tb.peers):
        config = tb.config if peer_id == 1 else Config(probe_timeout=400)
        peer = ControlPriorityProbes(peer_id, incarnation=tb.peers[peer_id].incarnation, config=config)
        peer.destinations[tb.local_id].known_inc = tb.incarnation
        tb.peers[peer_id] = peer

    # the silent message at priority 4 is overtaken by 1.6 MB of single-packet messages at priority 6, below the
    # PROBEs and answers
    tb.post_peer(1, silent)
    await ClockCycles(dut.clk, 300)
    for _ in range(200):
        for peer_id in (2, 3, 4, 5):
            tb.post_peer(peer_id, burst)
    await wait_until(dut.clk, lambda: tb.downlink.queues[unscheduled_priority(tb.config, silent)],
                     "the silent message queued", step=4)
    msn = data_headers(tb.peers[1].sent_log, length=silent)[0].msn

    def last_arrival():
        return max((cycle for cycle, _ in accepted_data(tb, 1, silent)), default=0)

    await ClockCycles(dut.clk, 2000)
    start = last_arrival() + (tb.config.resend_timeout + 6) * tick
    await ClockCycles(dut.clk, max(0, start - tb.cycle))
    still_queued = queued_data(tb, 1, msn, 0, silent)

    # hold the outputs until the input is not ready, then 7 ticks more
    stall.start()
    await wait_until(dut.clk, lambda: stall.low_since is not None, "the receive input not ready", max_cycles=60 * tick,
                     step=1)
    await ClockCycles(dut.clk, 7 * tick)
    stall.stop()
    cycles = await tb.drain(max_cycles=3_000_000)

    errors = list(check.errors)
    if not still_queued:
        errors.append("no packet of the silent message was queued when the input stalled, so the case did not run")
    if stall.longest_low() < 5 * tick:
        errors.append(f"the receive input was not ready for only {stall.longest_low()} cycles, so the case did not run")
    silent_lost = [h for h in stall.dropped_data() if h.src_id == 1 and not h.probe]
    silent_sent = sum(h.length for h in data_headers(tb.peers[1].sent_log, length=silent) if h.retransmit)
    if not silent_lost and silent_sent:
        errors.append(f"the silent message lost nothing and {silent_sent} of its bytes were retransmitted")
    flagged, sent_again, fabric_dropped = retransmission_figures(tb)
    lost = fabric_dropped + stall.dropped_bytes()
    if flagged > RETRANSMIT_BOUND * lost:
        errors.append(f"retransmitted {flagged} bytes for {lost} bytes dropped by the fabric and the neighbour")
    resends = [h for _, h in tb.tx.log if h.type == defs.RESEND and h.dst_id == 1]
    errors += await tb.check_outcome(replay=False)
    tb.log.info(f"stalled input: {tb.summary(cycles)}; queued at the stall {still_queued}, input low "
                f"{stall.low_runs[:4]}, neighbour drops {len(stall.dropped)} ({stall.dropped_bytes()} bytes), "
                f"RESENDs to the silent message's peer {[(h.offset, h.length) for h in resends]}, retransmitted "
                f"{flagged}")
    assert_clean(tb, errors)


# a PROBE at priority 7 overtakes its message's unscheduled packets


class ControlPriorityProbes(Endpoint):
    """A peer that sends its PROBEs at priority 7. The reference model sends them at the message's data priority."""

    def _data_header(self, message, offset, retransmit=False, probe=False, urgent=False):
        header = super()._data_header(message, offset, retransmit, probe, urgent)
        if probe:
            header.priority = CONTROL_PRIORITY
        return header


def copies_by_message(tb):
    sent = collections.Counter()
    lengths = {}
    for h in sent_by_peers(tb):
        sent[(h.src_id, h.msn)] += h.length
        lengths[(h.src_id, h.msn)] = h.msg_len
    return {key: sent[key] - lengths[key] for key in sent}


def early_probes_by_message(tb):
    first_data = {}
    probes = collections.defaultdict(list)
    for cycle, h in tb.rx.accept_log:
        if h.type != defs.DATA:
            continue
        if h.probe:
            probes[(h.src_id, h.msn)].append(cycle)
        else:
            first_data.setdefault((h.src_id, h.msn), cycle)
    return {key: sum(1 for cycle in cycles if key not in first_data or cycle < first_data[key])
            for key, cycles in probes.items()}


def probe_copy_errors(tb, errors, name):
    """With nothing dropped, a message is sent again by at most one packet for each PROBE that came before its
    first packet."""
    early = early_probes_by_message(tb)
    copies = copies_by_message(tb)
    if tb.fabric.stats["dropped_bytes"]:
        errors.append(f"{name}: the fabric dropped {tb.fabric.stats['dropped_bytes']} bytes, so the case did not run")
        return early, copies
    for key, extra in sorted(copies.items()):
        if extra > defs.MTU * early.get(key, 0):
            errors.append(f"{name}: message {key} sent {extra} bytes again with nothing dropped, above one packet for "
                          f"each of its {early.get(key, 0)} early PROBEs")
    return early, copies


OVERTAKEN_LENGTH = 200 * 1024


async def run_probe_overtakes(dut, seed, drop_rate=None):
    """Peer 1's 200 KiB message queues behind three 64 KiB bursts of each other peer, so its PROBEs come first."""
    tb, monitor = await start_directed(dut, seed=seed, peer_count=5, downlink=True)
    if drop_rate is not None:
        tb.fabric.drop_rate = drop_rate
    sender = ControlPriorityProbes(1, incarnation=tb.peers[1].incarnation, config=tb.config)
    sender.destinations[tb.local_id].known_inc = tb.incarnation
    tb.peers[1] = sender
    for _ in range(3):
        for peer_id in (2, 3, 4, 5):
            tb.post_peer(peer_id, 64 * 1024)
    await ClockCycles(dut.clk, 150)
    tb.post_peer(1, OVERTAKEN_LENGTH)
    cycles = await tb.drain(max_cycles=3_000_000)
    return tb, monitor, cycles


def overtake_reached(tb, errors):
    arrivals = [(cycle, h) for cycle, h in tb.rx.accept_log if h.src_id == 1 and h.msg_len == OVERTAKEN_LENGTH
                and h.type == defs.DATA]
    first_data = min((cycle for cycle, h in arrivals if not h.probe), default=None)
    first_probe = min((cycle for cycle, h in arrivals if h.probe), default=None)
    if first_probe is None or first_data is None or first_probe > first_data:
        errors.append(f"first PROBE at cycle {first_probe}, first DATA at cycle {first_data}: the PROBE did not "
                      f"overtake, so the case did not run")
    return first_probe, first_data


@cocotb.test()
async def test_probe_overtakes(dut):
    length = OVERTAKEN_LENGTH
    tb, monitor, cycles = await run_probe_overtakes(dut, seed=3401)

    errors = []
    first_probe, first_data = overtake_reached(tb, errors)
    # the other peers' 64 KiB messages are probed ahead of their packets too, so the bound is taken per message
    early, copies = probe_copy_errors(tb, errors, "PROBE ahead of its packets")
    answers = collections.Counter(
        f"{defs.TYPE_NAMES[h.type]} {h.code}" for _, h in tb.tx.log if h.dst_id == 1 and h.msg_len == length)
    await finish_directed(tb, monitor, "PROBE ahead of its packets", cycles, errors, replay=False, bound=False,
                          extra=f"first PROBE {first_probe}, first DATA {first_data}, early PROBEs by message "
                                f"{dict(sorted(early.items()))}, bytes sent again by message "
                                f"{dict(sorted(copies.items()))}, answers {dict(answers)}")


# the packets wait upstream of the downlink, so the drain monitor reads their level as drained


@cocotb.test()
async def test_probe_held_upstream(dut):
    length = 200 * 1024
    hold = 6000
    tb, monitor = await start_directed(dut, seed=3401, peer_count=2, downlink=True)
    send = tb.fabric.send

    def held_send(packet, now):
        h = packet.header
        if h.type == defs.DATA and h.src_id == 1 and not h.probe and not h.retransmit:
            return send(packet, now + hold)
        return send(packet, now)

    tb.fabric.send = held_send
    tb.post_peer(1, length)
    cycles = await tb.drain(max_cycles=400_000)

    errors = []
    early, copies = probe_copy_errors(tb, errors, "packets held upstream")
    if not any(count for (src, _), count in early.items() if src == 1):
        errors.append("no PROBE came before the first packet, so the case did not run")
    answers = collections.Counter(
        f"{defs.TYPE_NAMES[h.type]} {h.code}" for _, h in tb.tx.log if h.dst_id == 1 and h.msg_len == length)
    await finish_directed(tb, monitor, "packets held upstream", cycles, errors, replay=False, bound=False,
                          extra=f"early PROBEs by message {dict(sorted(early.items()))}, bytes sent again by message "
                                f"{dict(sorted(copies.items()))}, answers {dict(answers)}")


# a granted message held back by its sender beyond RESEND_TIMEOUT


class HoldBySmaller:
    """Keeps the peer busy with smaller messages to another peer until released or a RESEND of the message leaves."""

    def __init__(self, tb, sender, other, length, until):
        self.tb = tb
        self.sender = tb.peers[sender]
        self.other = other
        self.length = length
        self.until = until
        self.active = False
        self.posted = 0
        self.released_at = None
        self.seen = 0

    def __call__(self, cycle):
        if not self.active:
            return
        for _, header in self.tb.tx.log[self.seen:]:
            if header.type == defs.RESEND and header.msg_len == self.length:
                self.release(cycle)
        self.seen = len(self.tb.tx.log)
        if cycle >= self.until:
            self.release(cycle)
        if not self.active:
            return
        waiting = sum(1 for message in self.sender.outbound.values()
                      if message.dst_id == self.other and message.sent < len(message.payload))
        waiting += len(self.sender.pending_commands)
        while waiting < 3:
            cookie = SIDE_COOKIE + self.posted
            self.sender.post(self.other, payload_for(self.sender.endpoint_id, cookie, 4000), cookie)
            self.posted += 1
            waiting += 1

    def release(self, cycle):
        if self.active:
            self.active = False
            self.released_at = cycle


@cocotb.test()
async def test_late_send(dut):
    length = 400 * 1024
    tb, monitor = await start_directed(dut, seed=3501, peer_count=2)
    tick = tb.config.tick_cycles
    tb.post_peer(1, length)
    await wait_until(dut.clk, lambda: any(h.type == defs.GRANT for _, h in tb.tx.log), "a GRANT", step=4)
    hold = HoldBySmaller(tb, 1, 2, length, tb.cycle + (tb.config.resend_timeout + 40) * tick)
    hold.active = True
    tb.cycle_hooks.append(hold)
    cycles = await tb.drain(max_cycles=3_000_000)

    errors = []
    sent = [cycle for cycle, h in tb.rx.accept_log if h.type == defs.DATA and h.msg_len == length and not h.probe]
    gap = max(later - earlier for earlier, later in zip(sent, sent[1:]))
    if gap <= tb.config.resend_timeout * tick:
        errors.append(f"the message was held back only {gap} cycles, so the case did not run")
    zero_retransmission(tb, errors, "late send")
    resends = [(cycle, h.offset, h.length) for cycle, h in tb.tx.log if h.type == defs.RESEND]
    not_sent = sum(1 for h in tb.peers[1].sent_log if h.type == defs.BUSY and h.code == defs.BUSY_NOT_SENT)
    await finish_directed(tb, monitor, "granted message sent late", cycles, errors, replay=False,
                          extra=f"held back {gap} cycles ({ticks(tb, gap):.0f} ticks), released at cycle "
                                f"{hold.released_at}, smaller messages {hold.posted}, RESENDs {resends[:6]}, "
                                f"BUSY NOT_SENT {not_sent}")


# every packet of a slowly sent message is lost


FETCH_CYCLES = 300


class SlowSender:
    """Keeps smaller messages to the peer waiting at the engine for a feed period, then lets the slow message send
    until one of its packets leaves, so that sender SRPT spaces its packets by about one feed period."""

    def __init__(self, tb, length, feed, until):
        self.tb = tb
        self.length = length
        self.feed = feed
        self.until = until
        self.seen = 0
        self.posted = 0
        self.sent = 0
        self.feed_end = 0
        self.gap_start = None
        self.ready = tb.tx.hdr_ready.percent
        self.hold_until = None

    def __call__(self, cycle):
        if self.hold_until is not None and cycle >= self.hold_until:
            self.tb.tx.hdr_ready.percent = self.ready
            self.hold_until = None
        log = self.tb.tx.log
        slow_sent = False
        for _, header in log[self.seen:]:
            if header.type != defs.DATA or header.src_id != self.tb.local_id:
                continue
            if header.msg_len == self.length:
                slow_sent = True
            elif header.offset == 0 and not (header.probe or header.retransmit):
                self.sent += 1
        self.seen = len(log)
        if cycle >= self.until:
            return
        if self.gap_start is not None:
            if not (slow_sent or cycle - self.gap_start >= self.feed):
                return
            # the transmit output waits while the next smaller messages are fetched, or the slow message would
            # send several packets in one gap
            if slow_sent:
                self.tb.tx.hdr_ready.percent = 0
                self.hold_until = cycle + FETCH_CYCLES
            self.gap_start = None
            self.feed_end = cycle + self.feed
        if cycle >= self.feed_end:
            self.gap_start = cycle
            return
        while self.posted - self.sent < 40:
            self.tb.post_rtl(1, 2000 if self.posted % 4 == 3 else 1)
            self.posted += 1


class SkipWatch:
    def __init__(self, tb, peer, msn):
        self.tb = tb
        self.peer = peer
        self.msn = msn
        self.skipped_at = None

    def __call__(self, cycle):
        row = self.peer.peers.get(self.tb.local_id)
        if self.skipped_at is None and row is not None and row.base > self.msn:
            self.skipped_at = cycle


@cocotb.test()
async def test_slow_sender_dropped(dut):
    # 90 unscheduled packets, so that the message still sends after PROBE_LIMIT probe times even though a gap
    # between smaller messages can take up to three of its packets
    length = 90 * 4096
    unscheduled = 96 * 4096
    tb, monitor, _ = await start_sender(dut, seed=3601, registers={"UNSCHED_BYTES": unscheduled})
    tick = tb.config.tick_cycles
    peer = tb.peers[1]
    peer.config = Config(unsched_bytes=unscheduled)
    # both transmit outputs are slowed so that command fetch runs ahead of sending, else the slow message finds
    # the transmit heap empty between two smaller messages
    tb.tx.hdr_ready.percent = 15
    tb.tx.desc_ready.percent = 15

    def drop(packet):
        header = packet.header
        return header.src_id == tb.local_id and header.msg_len == length

    tb.fabric.drop_filter = drop
    run_until = tb.cycle + (peer.config.hole_timeout + 150) * tick
    slow = SlowSender(tb, length, 9 * tick, run_until)
    slow.feed_end = tb.cycle + slow.feed
    tb.cycle_hooks.append(slow)
    await wait_until(dut.clk, lambda: slow.sent > 0, "the first smaller message", step=4)
    cookie = tb.post_rtl(1, length)
    await wait_until(dut.clk, lambda: any(h.msg_len == length for _, h in tb.tx.log), "the first packet", step=4)
    first_sent, first = next((cycle, h) for cycle, h in tb.tx.log if h.msg_len == length)
    skip = SkipWatch(tb, peer, first.msn)
    tb.cycle_hooks.append(skip)
    await ClockCycles(dut.clk, max(0, run_until - tb.cycle))
    cycles = await tb.drain(max_cycles=3_000_000)

    errors = []
    ends = [c for c in tb.rtl_completions() if c.cookie == cookie]
    delivered = [d for d in peer.deliveries if d.src_id == tb.local_id and d.msn == first.msn]
    status = ends[0].status if ends else None
    if status == defs.ST_OK and not delivered:
        errors.append(f"TX completion OK for MSN {first.msn}, which the peer never delivered")
    elif status not in (defs.ST_OK, defs.ST_TIMEOUT):
        errors.append(f"slow message ended {[c.describe() for c in ends]}, expected TIMEOUT")
    sends = [cycle for cycle, h in tb.tx.log if h.msg_len == length and h.type == defs.DATA and not h.probe]
    probes = [cycle for cycle, h in tb.tx.log if h.msg_len == length and h.type == defs.DATA and h.probe]
    gap = max((later - earlier for earlier, later in zip(sends, sends[1:])), default=0)
    span = sends[-1] - sends[0] if sends else 0
    probe_time = tb.config.probe_timeout * tick
    # the give-up ends the sends, so the message only has to be still sending, spaced, when its time runs out
    if len(sends) >= length // 4096 or span < probe_time:
        errors.append(f"the slow message sent {len(sends)} packets over {span} cycles with gaps up to {gap} cycles, "
                      f"so the case did not run")
    if skip.skipped_at is None:
        errors.append("the peer never skipped the slow message's MSN, so the case did not reach the hole timeout")
    # the give-up must precede the hole skip, which the timer order of the specification is there to ensure
    give_up = [cycle for cycle, h in tb.tx.log if h.msg_len == length and h.type == defs.ACK]
    if skip.skipped_at is not None and (not give_up or give_up[0] > skip.skipped_at):
        errors.append(f"the peer skipped MSN {first.msn} at cycle {skip.skipped_at}, before the engine gave the "
                      f"message up (ACK ABORTED at {give_up[:1]})")
    engine_retransmission(tb, errors, "slow sender")
    errors += await tb.check_outcome(expect_engine={cookie: defs.ST_TIMEOUT} if status != defs.ST_OK else None)
    tb.log.info(f"slow sender, every packet lost: {tb.summary(cycles)}; first packet {first_sent}, packets "
                f"{len(sends)} over {span} cycles (largest gap {gap}), PROBEs at {probes}, ACK ABORTED "
                f"{give_up[:1]}, hole skipped {skip.skipped_at}, end {[c.describe() for c in ends]}, smaller messages "
                f"{slow.posted}")
    assert_clean(tb, errors)


# a duplicated packet 0 at the last refusal


class DuplicateAtLimit(Refuser):
    """Refuses BUSY_LIMIT - 1 attempts. The last attempt's packet is duplicated: one copy is refused at once and
    the other goes on to the peer, which completes the message."""

    def __init__(self, tb, length, limit):
        super().__init__(tb, length, [defs.BUSY_NO_ROOM] * limit)

    def __call__(self, packet):
        header = packet.header
        if not self.matches(header):
            return False
        if header.offset == 0 and not header.probe and not header.retransmit:
            self.attempts.append((self.tb.cycle, header))
            refusal = self.refusal(header, self.plan.pop(0)) if self.plan else None
            if refusal is not None:
                self.refusals.append((self.tb.cycle, refusal))
                self.tb.rx.push(refusal)
            return bool(self.plan)
        return False


@cocotb.test()
async def test_duplicate_at_busy_limit(dut):
    limit = 4
    length = 3000
    tb, monitor, _ = await start_sender(dut, seed=3701, registers={"BUSY_LIMIT": limit, "BACKOFF": 2})
    refuser = DuplicateAtLimit(tb, length, limit)
    tb.fabric.drop_filter = refuser
    cookie = tb.post_rtl(1, length)
    cycles = await tb.drain(max_cycles=1_000_000)
    await ClockCycles(dut.clk, 500)
    tb.host.take_completions()

    errors = []
    attempts = [h.attempt for _, h in refuser.attempts]
    if attempts[:limit] != list(range(limit)):
        errors.append(f"attempts {attempts}, expected 0 to {limit - 1}, so the case did not run")
    ends = [c for c in tb.rtl_completions() if c.cookie == cookie]
    msn = refuser.attempts[-1][1].msn if refuser.attempts else None
    delivered = [d for d in tb.peers[1].deliveries if d.src_id == tb.local_id and d.msn == msn]
    status = ends[0].status if len(ends) == 1 else None
    if (status == defs.ST_OK) != bool(delivered):
        errors.append(f"TX completion {[c.describe() for c in ends]} while the peer delivered the message "
                      f"{len(delivered)} times")
    engine_retransmission(tb, errors, "duplicate at the last refusal")
    errors += await tb.check_outcome(expect_engine=None if delivered else {cookie: status})
    tb.log.info(f"duplicate at the last refusal: {tb.summary(cycles)}; attempts {attempts}, refusals "
                f"{len(refuser.refusals)}, end {[c.describe() for c in ends]}, peer deliveries {len(delivered)}")
    assert_clean(tb, errors)


# timer registers hold 15 bits


TIMER_REGISTERS = ("RESEND_TIMEOUT", "PROBE_TIMEOUT", "BACKOFF", "TOMBSTONE", "HOLE_TIMEOUT")


@cocotb.test()
async def test_timer_registers(dut):
    tb, monitor = await start_directed(dut, seed=3801, peer_count=1)
    errors = []
    readings = {}
    for name in TIMER_REGISTERS:
        before = await tb.host.read(name)
        await tb.host.write(name, 0xFFFF)
        readings[name] = await tb.host.read(name)
        if readings[name] != 0x7FFF:
            errors.append(f"{name} reads {readings[name]:#06x} after a write of 0xffff, expected 0x7fff")
        await tb.host.write(name, before)
    tb.post_peer(1, 5000)
    cycles = await tb.drain()
    await finish_directed(tb, monitor, "timer registers", cycles, errors,
                          extra=f"read back {({k: hex(v) for k, v in readings.items()})}")


# forced passes under a backlog with nothing dropped


class UrgentRetransmit(ControlPriorityProbes):
    """A peer that also retransmits the range of an URGENT RESEND at priority 7, where the reference model keeps
    the data priority. Its PROBEs must overtake the backlog too, or it gives up long before a pass is forced."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.urgent = set()

    def _sender_control(self, header):
        if header.type == defs.RESEND and header.urgent:
            message = self._echo_match(header)
            if message is not None:
                for offset in range(header.offset, header.offset + header.length, defs.MTU):
                    self.urgent.add((message.slot, message.generation, offset))
        super()._sender_control(header)

    def _data_header(self, message, offset, retransmit=False, probe=False, urgent=False):
        header = super()._data_header(message, offset, retransmit, probe, urgent)
        key = (message.slot, message.generation, offset)
        if retransmit and key in self.urgent:
            self.urgent.discard(key)
            header.priority = CONTROL_PRIORITY
        return header


def urgent_peers(tb):
    for peer_id in list(tb.peers):
        peer = UrgentRetransmit(peer_id, incarnation=tb.peers[peer_id].incarnation, config=tb.peers[peer_id].config)
        peer.destinations[tb.local_id].known_inc = tb.incarnation
        tb.peers[peer_id] = peer


class IssuedResendCheck(QueuedResendCheck):
    """An issued pass may not name a queued packet. A forced pass may, and so may the window's answer to a PROBE
    that overtook the message's first packet."""

    def __init__(self, tb):
        super().__init__(tb)
        self.accepted = set()
        self.seen_accepts = 0

    def __call__(self, cycle):
        for _, header in self.tb.rx.accept_log[self.seen_accepts:]:
            if header.type == defs.DATA and not header.probe:
                self.accepted.add((header.src_id, header.msn))
        self.seen_accepts = len(self.tb.rx.accept_log)
        log = self.tb.tx.log
        for sent, header in log[self.seen:]:
            if header.type != defs.RESEND or header.urgent or (header.dst_id, header.msn) not in self.accepted:
                continue
            queued = queued_data(self.tb, header.dst_id, header.msn, header.offset, header.offset + header.length)
            if queued:
                self.errors.append(f"issued RESEND at cycle {sent} names offsets {queued} still queued: "
                                   f"{header.describe()}")
        self.seen = len(log)


def resend_kinds(tb):
    """Splits the engine's RESENDs into forced passes, issued passes and answers to PROBEs of unseen MSNs."""
    first_data = {}
    for cycle, h in tb.rx.accept_log:
        if h.type == defs.DATA and not h.probe:
            first_data.setdefault((h.src_id, h.msn), cycle)
    kinds = collections.defaultdict(list)
    for cycle, h in tb.tx.log:
        if h.type != defs.RESEND:
            continue
        if h.urgent:
            kinds["forced"].append((cycle, h))
        elif first_data.get((h.dst_id, h.msn), cycle) < cycle:
            kinds["issued"].append((cycle, h))
        else:
            kinds["probe"].append((cycle, h))
    return kinds


def forced_resends(tb):
    return [(cycle, h) for cycle, h in tb.tx.log if h.type == defs.RESEND and h.urgent]


def forced_cost_errors(tb):
    """One packet for each forced pass, each pass at least 3 x RESEND_TIMEOUT after the message's last DATA or
    RESEND, and its retransmission at priority 7."""
    tick = tb.config.tick_cycles
    spacing = (3 * tb.config.resend_timeout - 1) * tick
    events = collections.defaultdict(list)
    for cycle, h in tb.rx.accept_log:
        if h.type == defs.DATA and not h.probe:
            events[(h.src_id, h.msn)].append(cycle)
    errors = []
    last_resend = {}
    for cycle, h in [(c, h) for c, h in tb.tx.log if h.type == defs.RESEND]:
        key = (h.dst_id, h.msn)
        if h.urgent:
            packet = min(defs.MTU, h.msg_len - h.offset)
            if h.length != packet or h.offset % defs.MTU:
                errors.append(f"forced RESEND at cycle {cycle} asks for more than one packet: {h.describe()}")
            before = [c for c in events[key] if c < cycle] + ([last_resend[key]] if key in last_resend else [])
            if before and cycle - max(before) < spacing:
                errors.append(f"forced RESEND at cycle {cycle}, {cycle - max(before)} cycles after the message's "
                              f"last DATA or RESEND, below {spacing}: {h.describe()}")
            again = [s for s in tb.peers[h.dst_id].sent_log if s.type == defs.DATA and s.retransmit
                     and s.msn == h.msn and s.offset == h.offset]
            if not any(s.priority == CONTROL_PRIORITY for s in again):
                errors.append(f"no retransmission at priority 7 for the forced RESEND at cycle {cycle}: "
                              f"{[s.describe() for s in again[:2]]}")
        last_resend[key] = cycle
    return errors


def sent_again_by_message(tb):
    sent = collections.Counter()
    for peer in tb.peers.values():
        for h in data_headers(peer.sent_log):
            sent[(peer.endpoint_id, h.msn)] += h.length
    lengths = {}
    for peer in tb.peers.values():
        for c in peer.completions:
            if c.kind == defs.CPL_KIND_TX:
                lengths[(peer.endpoint_id, c.msn)] = c.length
    return {key: sent[key] - length for key, length in lengths.items() if sent[key] > length}


@cocotb.test()
async def test_forced_cost(dut):
    # PRIO_SPLIT 1 grants every message at priority 0. Sixteen peers start four messages each of 96 KiB unscheduled
    # and two granted packets, 6 MiB at priority 4 that holds the granted packets back for about 120 us
    length = 96 * 1024 + 2 * 4096
    tb, monitor = await start_directed(dut, seed=3901, peer_count=16, registers={"PRIO_SPLIT": 1}, downlink=True)
    urgent_peers(tb)
    tick = tb.config.tick_cycles
    resend_timeout = tb.config.resend_timeout
    check = IssuedResendCheck(tb)
    tb.cycle_hooks.append(check)
    for _ in range(4):
        for peer_id in tb.peers:
            tb.post_peer(peer_id, length)
    cycles = await tb.drain(max_cycles=3_000_000)

    errors = []
    forced = forced_resends(tb)
    if not forced:
        errors.append("no URGENT RESEND left the engine, so no pass was forced and the case did not run")
    errors += forced_cost_errors(tb)
    errors += check.errors
    flagged, sent_again, dropped = retransmission_figures(tb)
    if dropped:
        errors.append(f"the fabric dropped {dropped} bytes, so the case is not the one with nothing dropped")
    per_message = sent_again_by_message(tb)
    kinds = resend_kinds(tb)
    asked = collections.Counter()
    for _, h in kinds["probe"] + kinds["issued"]:
        asked[(h.dst_id, h.msn)] += h.length
    forced_by_message = collections.Counter((h.dst_id, h.msn) for _, h in forced)
    for key, extra in per_message.items():
        if extra > defs.MTU * forced_by_message[key] + asked[key]:
            errors.append(f"message {key} sent {extra} bytes again for {forced_by_message[key]} forced passes and "
                          f"{asked[key]} bytes asked by other RESENDs")
    totals = {kind: (len(kinds[kind]), sum(h.length for _, h in kinds[kind])) for kind in ("forced", "issued", "probe")}
    errors += await tb.check_outcome(replay=False)
    tb.log.info(f"forced passes with nothing dropped: {tb.summary(cycles)}; forced RESENDs {len(forced)} to "
                f"{len(forced_by_message)} messages (most to one {max(forced_by_message.values(), default=0)}), "
                f"RESENDs (count, bytes asked) by kind {totals}, bytes sent again {sent_again} ({flagged} flagged "
                f"RETRANSMIT) by {len(per_message)} messages, 3 x RESEND_TIMEOUT {3 * resend_timeout * tick} cycles, downlink max "
                f"depth {tb.downlink.stats['max_depth']}")
    assert_clean(tb, errors)


# packet 0 refused, a later packet of the same attempt allocates


def record_verdicts(tb):
    log = []
    original = tb.rx._descriptor

    def recording(descriptor, cycle=None):
        packet = tb.rx.outstanding.get(descriptor.handle)
        if descriptor.kind in (defs.RXD_STORE, defs.RXD_DROP, defs.RXD_STORE_END) and packet is not None:
            log.append((cycle, descriptor.kind, packet.header))
        original(descriptor, cycle)

    tb.rx._descriptor = recording
    return log


def refused_then_allocated(tb, verdicts):
    refusals = {(h.dst_id, h.msn, h.attempt) for _, h in tb.tx.log
                if h.type == defs.BUSY and h.code == defs.BUSY_NO_ROOM}
    cases = set()
    for index, (cycle, kind, h) in enumerate(verdicts):
        if kind != defs.RXD_DROP or h.offset or h.retransmit or (h.src_id, h.msn, h.attempt) not in refusals:
            continue
        later = [x for _, k, x in verdicts[index + 1:] if k == defs.RXD_STORE and x.offset
                 and (x.src_id, x.src_inc, x.msn, x.attempt) == (h.src_id, h.src_inc, h.msn, h.attempt)]
        restarted = [x for x in data_headers(tb.peers[h.src_id].sent_log)
                     if x.msn == h.msn and x.offset == 0 and x.attempt == h.attempt + 1]
        if later and restarted:
            cases.add((h.src_id, h.msn, h.attempt))
    return sorted(cases)


@cocotb.test()
async def test_refusal_after_allocation(dut):
    # INBOUND_LIMIT 4 against sixteen ten-packet messages, each sent whole without a GRANT
    length = 10 * 4096
    tb, monitor = await start_directed(dut, seed=4001, peer_count=16, registers={"INBOUND_LIMIT": 4})
    verdicts = record_verdicts(tb)
    for _ in range(2):
        for peer_id in tb.peers:
            tb.post_peer(peer_id, length)
    cycles = await tb.drain(max_cycles=3_000_000)

    errors = []
    cases = refused_then_allocated(tb, verdicts)
    if not cases:
        errors.append("no message had packet 0 refused and a later packet of that attempt stored, so the case did "
                      "not run")
    errors += refused_but_acknowledged(tb)
    expect = {}
    ended = collections.Counter()
    for (peer_id, cookie) in tb.peer_posted:
        ends = [c for c in tb.peers[peer_id].completions if c.kind == defs.CPL_KIND_TX and c.cookie == cookie]
        ended.update(defs.STATUS_NAMES.get(c.status, c.status) for c in ends)
        if ends and ends[0].status == defs.ST_NO_ROOM:
            expect[(peer_id, cookie)] = (defs.ST_NO_ROOM, None)
    errors += await tb.check_outcome(replay=False, expect=expect)

    # the bytes sent again are the cost the specification lists, reported and not checked
    flagged, sent_again, dropped = retransmission_figures(tb)
    per_message = sent_again_by_message(tb)
    case_bytes = sum(per_message.get((src_id, msn), 0) for src_id, msn, _ in cases)
    refusals = tb.count_headers(defs.BUSY, defs.BUSY_NO_ROOM, direction="from_engine")
    tb.log.info(f"refusal after allocation: {tb.summary(cycles)}; cases (peer, MSN, attempt) {cases}, NO_ROOM "
                f"{refusals}, peer outcomes {dict(ended)}, bytes sent again {sent_again} ({case_bytes} by the "
                f"cases, {flagged} flagged RETRANSMIT), dropped {dropped}")
    assert_clean(tb, errors)


# a random loss run reaches a forced pass


@cocotb.test()
async def test_forced_under_loss(dut):
    tail = TailDrop(every=8)
    tb, errors, utilization = await run_incast(dut, seed=4101, messages=112, load=1.0, drop_rate=0.01,
                                               duplicate_rate=0.01, drop_filter=tail)
    errors += completions_per_message(tb)
    forced = forced_resends(tb)
    if not forced:
        errors.append("no URGENT RESEND left the engine, so the run forced no pass")
    issued = sum(1 for _, h in tb.tx.log if h.type == defs.RESEND and not h.urgent)
    tb.log.info(f"forced passes under random loss: fabric {tb.fabric.stats}, tail drops {len(tail.dropped)}, forced "
                f"RESENDs {len(forced)}, issued RESENDs {issued}, utilization {utilization:.4f}")
    assert_clean(tb, errors)
