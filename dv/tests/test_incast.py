import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.downlink import LINE_BYTES_PER_CYCLE, Downlink
from env.grant_monitor import GrantMonitor
from env.neighbours import TIMER_ANSWERS, resend_rule_errors
from env.testbench import Testbench
from env.traffic import INCAST_MIX, draw_size
from model import defs

warnings.filterwarnings("ignore", category=DeprecationWarning)

WARMUP_CYCLES = 3000
UTILIZATION_TARGET = 0.95
OFFERED_LOAD = 1.0
RETRANSMIT_BOUND = 1.25


def learn_engine(tb):
    # peers start with the engine's incarnation known, so no first-contact restart adds bytes
    for peer in tb.peers.values():
        peer.destinations[tb.local_id].known_inc = tb.incarnation


# each message is posted when the line, at the offered load, would have carried the one before it
class Arrivals:
    def __init__(self, tb, seed, messages, load, mix=INCAST_MIX):
        rng = random.Random(seed)
        self.tb = tb
        self.plan = collections.deque()
        time = 0.0
        for _ in range(messages):
            length = draw_size(rng, mix)
            self.plan.append((int(time), 1 + rng.randrange(len(tb.peers)), length))
            time += (length + 64 * -(-length // defs.MTU)) / (load * LINE_BYTES_PER_CYCLE)
        self.start = None
        self.last_post = None

    def __call__(self, cycle):
        if self.start is None:
            self.start = cycle
        while self.plan and self.plan[0][0] <= cycle - self.start:
            _, peer_id, length = self.plan.popleft()
            self.tb.post_peer(peer_id, length)
            self.last_post = cycle

    def done(self):
        return not self.plan


def grant_errors(tb):
    errors = []
    last = {}
    for cycle, header in tb.tx.log:
        if header.type != defs.GRANT:
            continue
        key = (header.dst_id, header.dst_inc, header.msn)
        if header.offset > header.msg_len:
            errors.append(f"GRANT past the length at cycle {cycle}: {header.describe()}")
        if header.offset % defs.MTU and header.offset != header.msg_len:
            errors.append(f"GRANT offset not on a packet boundary at cycle {cycle}: {header.describe()}")
        if key in last and header.offset < last[key]:
            errors.append(f"GRANT offset fell from {last[key]} at cycle {cycle}: {header.describe()}")
        last[key] = max(header.offset, last.get(key, 0))
    return errors, len(last)


def resend_errors(tb):
    return resend_rule_errors(tb.rx, tb.tx.log)


def data_to_engine(tb, header):
    return header.type == defs.DATA and header.dst_id == tb.local_id


def sent_by_peers(tb):
    return [h for peer in tb.peers.values() for h in peer.sent_log if data_to_engine(tb, h) and not h.probe]


def retransmission_figures(tb):
    headers = sent_by_peers(tb)
    flagged = sum(h.length for h in headers if h.retransmit)
    posted = sum(len(entry["payload"]) for entry in tb.peer_posted.values())
    sent_again = sum(h.length for h in headers) - posted
    dropped = tb.fabric.stats["dropped_bytes"]
    return flagged, sent_again, dropped


def retransmission_bound(tb, errors, name):
    flagged, sent_again, dropped = retransmission_figures(tb)
    tb.log.info(f"{name}: retransmitted bytes {flagged} (all bytes sent again {sent_again}), dropped bytes {dropped}, "
                f"bound {RETRANSMIT_BOUND} x dropped")
    if flagged > RETRANSMIT_BOUND * dropped:
        errors.append(f"retransmitted {flagged} bytes for {dropped} dropped bytes")


def traffic_figures(tb):
    peer_data = [h for peer in tb.peers.values() for h in peer.sent_log
                 if h.type == defs.DATA and h.dst_id == tb.local_id and not h.probe]
    retransmitted = sum(h.length for h in peer_data if h.retransmit)
    peer_status = collections.Counter(defs.STATUS_NAMES.get(c.status, c.status)
                                      for peer in tb.peers.values() for c in peer.completions if c.kind == defs.CPL_KIND_TX)
    engine_status = collections.Counter(defs.STATUS_NAMES.get(c.status, c.status)
                                        for c in tb.host.completions if c.kind == defs.CPL_KIND_RX)
    return (f"retransmitted bytes {retransmitted}, dropped bytes {tb.fabric.stats['dropped_bytes']}; completions by "
            f"status at the peers {dict(peer_status)}, at the engine {dict(engine_status)}")


def dedupe(sequence):
    out = []
    for item in sequence:
        if not out or out[-1] != item:
            out.append(item)
    return out


def granted_set_errors(monitor, model_history):
    if not monitor.available():
        return [monitor.error]
    seen = dedupe(tuple((e["arrival"], e["length"], e["grant"]) for e in entries) for _, entries in monitor.snapshots)
    expected = dedupe(model_history)
    errors = []
    for index, (rtl, model) in enumerate(zip(seen, expected)):
        if rtl != model:
            cycle = [c for c, entries in monitor.snapshots
                     if tuple((e["arrival"], e["length"], e["grant"]) for e in entries) == rtl][0]
            errors.append(f"granted set change {index} (cycle {cycle}): engine {rtl}, model {model}")
            break
    if len(seen) != len(expected) and not errors:
        errors.append(f"engine went through {len(seen)} granted sets, model {len(expected)}")
    return errors


async def run_incast(dut, seed, messages, load=OFFERED_LOAD, drop_rate=0.0, duplicate_rate=0.0, drop_filter=None):
    tb = Testbench(dut, seed=seed, peer_count=16, ready_percent=85, axi_ready_percent=80, delay=300, jitter=200,
                   watchdog_cycles=60000)
    tb.fabric.drop_rate = drop_rate
    tb.fabric.duplicate_rate = duplicate_rate
    tb.fabric.drop_filter = drop_filter
    tb.downlink = Downlink()
    monitor = GrantMonitor(dut)
    await tb.start()
    if monitor.available():
        cocotb.start_soon(monitor.run(lambda: tb.cycle))
    learn_engine(tb)

    arrivals = Arrivals(tb, seed, messages, load)
    tb.cycle_hooks.append(arrivals)
    while not arrivals.done():
        await ClockCycles(dut.clk, 256)
    await tb.drain(max_cycles=3_000_000)
    cycles = tb.cycle - arrivals.start

    errors = await tb.check_outcome(timer_answers=TIMER_ANSWERS)
    errors += resend_errors(tb)[0]
    errors += granted_set_errors(monitor, tb.shadow.grants.history)
    offset_errors, granted_messages = grant_errors(tb)
    errors += offset_errors
    retransmission_bound(tb, errors, "incast")

    first = arrivals.start + WARMUP_CYCLES
    utilization = tb.downlink.utilization(first, arrivals.last_post)
    sizes = collections.Counter(
        "scheduled" if len(e["payload"]) > tb.config.unsched_bytes else "unscheduled" for e in tb.peer_posted.values()
    )
    tb.log.info(
        f"incast: {messages} messages ({dict(sizes)}), {sum(len(e['payload']) for e in tb.peer_posted.values())} "
        f"bytes in {cycles} cycles at offered load {load}; downlink utilization {utilization:.4f} over cycles "
        f"{first}..{arrivals.last_post}; GRANTs {tb.count_headers(defs.GRANT, direction='from_engine')} to "
        f"{granted_messages} messages; grant events seen {len(monitor.snapshots)}, model {len(tb.shadow.grants.history)}, "
        f"granted set changes {len(dedupe(tb.shadow.grants.history))}; downlink max depth {tb.downlink.stats['max_depth']}"
    )
    tb.log.info(tb.summary(cycles))
    tb.log.info(f"incast: {traffic_figures(tb)}")
    return tb, errors, utilization


def assert_clean(tb, errors):
    for error in errors[:20]:
        tb.log.error(error)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def incast_with_utilization(dut, seed, messages):
    tb, errors, utilization = await run_incast(dut, seed, messages)
    tb.log.info(f"receiver downlink utilization after warmup {utilization:.4f}, target {UTILIZATION_TARGET}")
    if utilization < UTILIZATION_TARGET:
        errors.append(f"downlink utilization {utilization:.4f} below {UTILIZATION_TARGET}")
    assert_clean(tb, errors)


@cocotb.test()
async def test_srpt(dut):
    await incast_with_utilization(dut, seed=1101, messages=112)


@cocotb.test()
async def test_srpt_long(dut):
    await incast_with_utilization(dut, seed=1102, messages=480)


# corner cases


async def start_directed(dut, seed, peer_count, registers=None, drop_filter=None, downlink=False):
    tb = Testbench(dut, seed=seed, peer_count=peer_count, ready_percent=85, axi_ready_percent=80, delay=200,
                   jitter=200, watchdog_cycles=60000)
    if downlink:
        tb.downlink = Downlink()
    tb.fabric.drop_filter = drop_filter
    monitor = GrantMonitor(dut)
    await tb.start(registers=registers)
    if monitor.available():
        cocotb.start_soon(monitor.run(lambda: tb.cycle))
    learn_engine(tb)
    return tb, monitor


async def finish_directed(tb, monitor, name, cycles, extra_errors=(), extra="", replay=True, bound=True):
    errors = list(extra_errors)
    errors += await tb.check_outcome(replay=replay, timer_answers=TIMER_ANSWERS)
    errors += resend_errors(tb)[0]
    if bound:
        retransmission_bound(tb, errors, name)
    if replay:
        errors += granted_set_errors(monitor, tb.shadow.grants.history)
    offset_errors, granted_messages = grant_errors(tb)
    errors += offset_errors
    tb.log.info(f"{name}: {tb.summary(cycles)}; GRANTs to {granted_messages} messages, granted set changes "
                f"{len(dedupe(tb.shadow.grants.history))}{'; ' + extra if extra else ''}")
    for error in errors[:20]:
        tb.log.error(error)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def test_equal_remaining(dut):
    # ten scheduled messages of one length: every rank is decided by arrival
    tb, monitor = await start_directed(dut, seed=1201, peer_count=10, downlink=True)
    for peer_id in tb.peers:
        tb.post_peer(peer_id, 200 * 1024)
    cycles = await tb.drain()
    await finish_directed(tb, monitor, "equal remaining bytes", cycles, extra=traffic_figures(tb))


@cocotb.test()
async def test_one_byte(dut):
    tb, monitor = await start_directed(dut, seed=1202, peer_count=4, downlink=True)
    tb.post_peer(1, 300 * 1024)
    for round_index in range(6):
        for peer_id in tb.peers:
            tb.post_peer(peer_id, 1)
    cycles = await tb.drain()
    ones = [payload for _, _, payload, _ in tb.rx.delivered if len(payload) == 1]
    errors = [] if len(ones) == 24 else [f"{len(ones)} one-byte messages delivered, expected 24"]
    await finish_directed(tb, monitor, "one-byte messages", cycles, errors)


UNALIGNED = [4097, 8191, 12289, 98303, 98305, 98305 + 4096, 100001, 131071, 500001, 1048575, 1048576 - 4095]


@cocotb.test()
async def test_unaligned_lengths(dut):
    tb, monitor = await start_directed(dut, seed=1203, peer_count=len(UNALIGNED), downlink=True)
    for peer_id, length in zip(tb.peers, UNALIGNED):
        tb.post_peer(peer_id, length)
    cycles = await tb.drain(max_cycles=3_000_000)
    final = {}
    for _, header in tb.tx.log:
        if header.type == defs.GRANT:
            final[(header.dst_id, header.msn)] = (header.offset, header.msg_len)
    errors = [f"last GRANT for {key} at {offset} of {length}" for key, (offset, length) in final.items()
              if offset != length]
    scheduled = sum(1 for length in UNALIGNED if length > tb.config.unsched_bytes)
    if len(final) != scheduled:
        errors.append(f"{len(final)} messages granted, expected {scheduled}")
    await finish_directed(tb, monitor, "lengths off the packet size", cycles, errors)


class DropFirstCopy:
    def __init__(self, match):
        self.match = match
        self.dropped = []

    def __call__(self, packet):
        header = packet.header
        key = (header.src_id, header.msn, header.offset)
        if header.type == defs.DATA and not header.probe and self.match(header) and key not in self.dropped:
            self.dropped.append(key)
            return True
        return False


@cocotb.test()
async def test_grant_across_retransmit(dut):
    # one packet of each scheduled message is lost, so its retransmission meets later GRANTs
    lost = DropFirstCopy(lambda h: h.msg_len > 98304 and h.offset in (8 * 4096, 30 * 4096))
    tb, monitor = await start_directed(dut, seed=1204, peer_count=3, drop_filter=lost)
    for peer_id, length in zip(tb.peers, (400 * 1024, 250 * 1024, 180 * 1024)):
        tb.post_peer(peer_id, length)
    cycles = await tb.drain(max_cycles=3_000_000)
    retransmitted = [h for h in tb.rx.accepted_headers if h.type == defs.DATA and h.retransmit]
    errors = [] if retransmitted else ["no packet was retransmitted"]
    await finish_directed(tb, monitor, "grant across a retransmission", cycles, errors,
                          extra=f"dropped {lost.dropped}, retransmitted packets {len(retransmitted)}")


@cocotb.test()
async def test_table_full_burst(dut):
    # INBOUND_LIMIT 4 against sixteen three-packet messages arriving at once
    tb, monitor = await start_directed(dut, seed=1205, peer_count=16, registers={"INBOUND_LIMIT": 4})
    for peer_id in tb.peers:
        tb.post_peer(peer_id, 3 * 4096 - 100)
    for peer_id in tb.peers:
        tb.post_peer(peer_id, 2 * 4096)
    cycles = await tb.drain(max_cycles=3_000_000)
    errors = refused_but_acknowledged(tb)
    refusals = tb.count_headers(defs.BUSY, defs.BUSY_NO_ROOM, direction="from_engine")
    if not refusals:
        errors.append("no BUSY NO_ROOM was sent, so the table never filled")
    # which header finds room depends on when a release lands, so the replay is not compared here
    await finish_directed(tb, monitor, "table full during an unscheduled burst", cycles, errors,
                          extra=f"BUSY NO_ROOM sent {refusals}", replay=False)


def refused_but_acknowledged(tb, slack=200):
    # an ACK OK for a refused MSN must not leave before the message has ended at the engine
    ends = {}
    for index, descriptor in enumerate(tb.rx.verdict_log):
        if descriptor.kind in (defs.RXD_END, defs.RXD_STORE_END):
            ends.setdefault((descriptor.src_id, descriptor.msn), tb.rx.verdict_cycles[index])
    refused = set()
    errors = []
    for cycle, header in tb.tx.log:
        key = (header.dst_id, header.msn)
        if header.type == defs.BUSY and header.code == defs.BUSY_NO_ROOM:
            refused.add(key)
        elif header.type == defs.ACK and header.code == defs.ACK_OK and key in refused:
            end = ends.get(key)
            if end is None or cycle + slack < end:
                errors.append(f"ACK OK at cycle {cycle} for refused message {key}, which ended at cycle {end}")
    return errors
