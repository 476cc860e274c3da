import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.testbench import wait_until
from env.traffic import payload_for
from model import Config, Endpoint, defs
from model.wire import Header, Packet
from tests.test_incast import (
    TIMER_ANSWERS,
    DropFirstCopy,
    assert_clean,
    finish_directed,
    refused_but_acknowledged,
    resend_errors,
    retransmission_figures,
    run_incast,
    start_directed,
)

warnings.filterwarnings("ignore", category=DeprecationWarning)



def completions_per_message(tb):
    counts = collections.Counter((c.peer_id, c.msn) for c in tb.host.completions if c.kind == defs.CPL_KIND_RX)
    deliveries = collections.Counter((src, msn) for src, msn, _, _ in tb.rx.delivered)
    errors = [f"message {key} completed {n} times at the engine" for key, n in counts.items() if n > 1]
    errors += [f"message {key} delivered {n} times" for key, n in deliveries.items() if n > 1]
    return errors


# use case 2


class TailDrop:
    def __init__(self, every):
        self.every = every
        self.count = 0
        self.dropped = set()

    def __call__(self, packet):
        header = packet.header
        if header.type != defs.DATA or header.probe or header.retransmit:
            return False
        if header.offset + header.length != header.msg_len:
            return False
        key = (header.src_id, header.msn)
        if key in self.dropped:
            return False
        self.count += 1
        if self.count % self.every:
            return False
        self.dropped.add(key)
        return True


async def incast_with_loss(dut, seed, load):
    tail = TailDrop(every=8)
    tb, errors, utilization = await run_incast(dut, seed, messages=112, load=load, drop_rate=0.01, duplicate_rate=0.01,
                                               drop_filter=tail)
    resends = resend_errors(tb)[1]
    errors += completions_per_message(tb)
    tb.log.info(f"incast with loss: fabric {tb.fabric.stats}, tail drops {len(tail.dropped)}, RESENDs {resends}, "
                f"utilization {utilization:.4f}")
    assert_clean(tb, errors)


@cocotb.test()
async def test_incast(dut):
    await incast_with_loss(dut, seed=1301, load=1.0)


@cocotb.test()
async def test_incast_light(dut):
    # the same losses at nine tenths of the line rate, where queueing stays below the probe timeout
    await incast_with_loss(dut, seed=1302, load=0.9)


# DR-3: 256-byte messages from one peer at line rate with drops


@cocotb.test()
async def test_line_rate_small(dut):
    rng = random.Random(1401)

    def drop(packet):
        return rng.random() < 0.01

    tb, monitor = await start_directed(dut, seed=1401, peer_count=1, drop_filter=drop)
    for _ in range(3000):
        tb.post_peer(1, 256)
    cycles = await tb.drain(max_cycles=1_000_000)
    errors = completions_per_message(tb)
    window = tb.count_headers(defs.BUSY, defs.BUSY_WINDOW, direction="from_engine")
    if window:
        errors.append(f"{window} BUSY WINDOW sent")
    await finish_directed(tb, monitor, "256-byte messages at line rate with drops", cycles, errors,
                          extra=f"BUSY WINDOW {window}", replay=False)


# DR-4: a message that never arrives and whose ACK ABORTED is lost


HOLE_LENGTH = 3 * 4096 + 17


@cocotb.test()
async def test_hole_timeout(dut):
    def drop(packet):
        header = packet.header
        return header.msg_len == HOLE_LENGTH and header.src_id == 1

    tb, monitor = await start_directed(dut, seed=1501, peer_count=1, drop_filter=drop)
    lost = tb.post_peer(1, HOLE_LENGTH)
    peer = tb.peers[1]
    await wait_until(dut.clk, lambda: any(h.msg_len == HOLE_LENGTH for h in peer.sent_log), "the lost message sent",
                     step=16)
    for _ in range(2150):
        tb.post_peer(1, 64)
    cycles = await tb.drain(max_cycles=2_000_000)
    window = tb.count_headers(defs.BUSY, defs.BUSY_WINDOW, direction="from_engine")
    errors = await tb.check_outcome(replay=False, expect={(1, lost): (defs.ST_TIMEOUT, None)})
    errors += completions_per_message(tb)
    tb.log.info(f"hole timeout: {tb.summary(cycles)}; BUSY WINDOW {window}")
    assert_clean(tb, errors)


# DR-7: single-packet messages whose first copy is lost


@cocotb.test()
async def test_single_packet_probe(dut):
    lost = DropFirstCopy(lambda header: header.msg_len <= 4096)
    tb, monitor = await start_directed(dut, seed=1601, peer_count=2, drop_filter=lost)
    rng = random.Random(1601)
    for index in range(40):
        tb.post_peer(1 + index % 2, rng.choice([1, 2, 255, 1000, 4095, 4096]))
    cycles = await tb.drain()
    resends = [h for _, h in tb.tx.log if h.type == defs.RESEND]
    errors = completions_per_message(tb)
    stateless = [h for h in resends if h.offset == 0 and h.length == h.msg_len]
    if len(stateless) < len(lost.dropped):
        errors.append(f"{len(stateless)} RESENDs of whole single-packet messages for {len(lost.dropped)} losses")
    await finish_directed(tb, monitor, "single-packet messages recovered by PROBE", cycles, errors,
                          extra=f"lost {len(lost.dropped)}, RESENDs {len(resends)}")


# DR-8: a granted message held back by the sender's own SRPT


@cocotb.test()
async def test_starved_grant(dut):
    tb, monitor = await start_directed(dut, seed=1701, peer_count=1)
    tb.post_peer(1, 1 << 20)
    await wait_until(dut.clk, lambda: any(h.type == defs.GRANT for _, h in tb.tx.log), "a GRANT", step=16)
    for _ in range(200):
        tb.post_peer(1, 4000)
    cycles = await tb.drain(max_cycles=2_000_000)
    flagged, sent_again, dropped = retransmission_figures(tb)
    not_sent = sum(1 for h in tb.peers[1].sent_log if h.type == defs.BUSY and h.code == defs.BUSY_NOT_SENT)
    errors = [] if flagged == 0 and sent_again == 0 else [f"{flagged} bytes retransmitted, {sent_again} sent again"]
    await finish_directed(tb, monitor, "granted message starved by sender SRPT", cycles, errors,
                          extra=f"BUSY NOT_SENT from the peer {not_sent}")


# use case 5


@cocotb.test()
async def test_peer_abort(dut):
    # the peer hears nothing back about this message after its first packets, gives up and sends ACK ABORTED
    length = 300 * 1024

    def drop(packet):
        header = packet.header
        if header.msg_len != length:
            return False
        if header.type == defs.DATA:
            return header.probe or header.offset >= 4 * 4096
        return header.receiver == 1

    tb, monitor = await start_directed(dut, seed=1801, peer_count=2, drop_filter=drop)
    aborted = tb.post_peer(1, length)
    tb.post_peer(2, 20000)
    await tb.drain(max_cycles=2_000_000)
    tb.post_peer(1, 5000)
    cycles = await tb.drain()
    errors = await tb.check_outcome(replay=False, expect={(1, aborted): (defs.ST_TIMEOUT, defs.ST_PEER_ABORTED)})
    ends = [d for d in tb.rx.verdict_log if d.kind == defs.RXD_END and d.status == defs.ST_PEER_ABORTED]
    if len(ends) != 1:
        errors.append(f"{len(ends)} END descriptors with status PEER_ABORTED, expected 1")
    tb.log.info(f"peer abort: {tb.summary(cycles)}")
    assert_clean(tb, errors)


@cocotb.test()
async def test_resend_timeout(dut):
    # everything the peer sends about the message after its first packet is lost, so the engine's resend
    # rounds run out before the peer's probes give up
    length = 5 * 4096
    registers = {"RESEND_TIMEOUT": 4, "RESEND_ROUNDS": 3, "TOMBSTONE": 150}

    def drop(packet):
        header = packet.header
        if header.msg_len != length or header.src_id != 1:
            return False
        return not (header.type == defs.DATA and header.offset == 0 and not header.probe and not header.retransmit)

    tb, monitor = await start_directed(dut, seed=1901, peer_count=1, registers=registers, drop_filter=drop)
    failed = tb.post_peer(1, length)
    cycles = await tb.drain(max_cycles=2_000_000)
    tb.post_peer(1, 3000)
    cycles += await tb.drain()
    errors = await tb.check_outcome(replay=False, expect={(1, failed): (defs.ST_PEER_ABORTED, defs.ST_TIMEOUT)})
    aborts = [h for _, h in tb.tx.log if h.type == defs.ACK and h.code == defs.ACK_ABORTED and h.receiver]
    ends = [d for d in tb.rx.verdict_log if d.kind == defs.RXD_END and d.status == defs.ST_TIMEOUT]
    if not aborts:
        errors.append("the engine sent no ACK ABORTED")
    if len(ends) != 1:
        errors.append(f"{len(ends)} END descriptors with status TIMEOUT, expected 1")
    tb.log.info(f"resend timeout: {tb.summary(cycles)}; ACK ABORTED from the engine {len(aborts)}")
    assert_clean(tb, errors)


@cocotb.test()
async def test_sender_restart(dut):
    # the peer restarts while its first message is live at the engine and sends a new message under the same
    # MSN. The engine's RESEND for the old message is answered ACK UNKNOWN by the restarted peer.
    old_length = 5 * 4096
    new_length = 60 * 4096

    def drop(packet):
        header = packet.header
        return header.type == defs.DATA and header.msg_len == old_length and header.offset != 0

    tb, monitor = await start_directed(dut, seed=2201, peer_count=1, registers={"RESEND_TIMEOUT": 4}, drop_filter=drop)
    tb.post_peer(1, old_length)
    await wait_until(dut.clk, lambda: any(d.kind == defs.RXD_STORE for d in tb.rx.verdict_log), "a STORE", step=16)
    restarted = Endpoint(1, incarnation=tb.peers[1].incarnation + 1, config=tb.config)
    restarted.destinations[tb.local_id].known_inc = tb.incarnation
    tb.peers[1] = restarted
    cookie = tb.post_peer(1, new_length)
    cycles = await tb.drain(max_cycles=2_000_000)

    errors = tb.rx.errors_with_fields + list(tb.tx.errors)
    unknown = [h for h in tb.rx.accepted_headers if h.type == defs.ACK and h.code == defs.ACK_UNKNOWN and not h.receiver]
    if not unknown:
        errors.append("the restarted peer sent no ACK UNKNOWN, so the case did not run")
    (completion,) = [c for c in restarted.completions if c.cookie == cookie]
    payload = tb.peer_posted[(1, cookie)]["payload"]
    delivered = [p for src, msn, p, _ in tb.rx.delivered if src == 1 and msn == completion.msn and len(p) == new_length]
    engine_ends = [c.describe() for c in tb.host.completions if c.kind == defs.CPL_KIND_RX]
    if delivered != ([payload] if completion.status == defs.ST_OK else []):
        errors.append(f"new message: {completion.describe()} at the peer, {len(delivered)} deliveries at the engine, "
                      f"engine RX completions {engine_ends}")
    tb.log.info(f"sender restart: {tb.summary(cycles)}; ACK UNKNOWN from the peer {len(unknown)}; "
                f"engine RX completions {engine_ends}")
    assert_clean(tb, errors)

@cocotb.test()
async def test_table_full_busy(dut):
    tb, monitor = await start_directed(dut, seed=2001, peer_count=1, registers={"INBOUND_LIMIT": 1})
    for _ in range(5):
        tb.post_peer(1, 3 * 4096)
    cycles = await tb.drain(max_cycles=2_000_000)
    errors = refused_but_acknowledged(tb)
    refused = {h.msn for _, h in tb.tx.log if h.type == defs.BUSY and h.code == defs.BUSY_NO_ROOM}
    completed = {c.msn for c in tb.peers[1].completions if c.status == defs.ST_OK}
    if not refused:
        errors.append("no BUSY NO_ROOM was sent")
    if not refused <= completed:
        errors.append(f"refused MSNs {sorted(refused)} did not all complete under the same MSN: {sorted(completed)}")
    await finish_directed(tb, monitor, "inbound table full", cycles, errors,
                          extra=f"refused MSNs {sorted(refused)}", replay=False)


# header lists


# an entry may add "inc" to the peer's incarnation, name an echo incarnation the same way ("echo") and set "probe"
def case_packets(case, tb, first_peer):
    packets = []
    for index, entry in enumerate(case["headers"]):
        peer = tb.peers[first_peer + entry["src"]]
        step = entry.get("inc", 0)
        header = Header(
            type=getattr(defs, entry["type"]),
            priority=7,
            receiver=entry.get("receiver", 0),
            probe=entry.get("probe", 0),
            src_id=peer.endpoint_id,
            dst_id=tb.local_id,
            src_inc=peer.incarnation + step,
            dst_inc=tb.incarnation,
            msn=entry["msn"],
            handle=0x40 + index % 8,
            msg_len=entry["msg_len"],
            offset=entry.get("offset", 0),
            echo_inc=peer.incarnation + entry["echo"] if "echo" in entry else 0,
        )
        payload = b""
        if header.type == defs.ACK:
            header.code = getattr(defs, "ACK_" + entry["code"])
        elif header.type == defs.BUSY:
            header.code = getattr(defs, "BUSY_" + entry["code"])
        elif header.type == defs.DATA and not header.probe:
            header.length = min(defs.MTU, header.msg_len - header.offset)
            seed = entry["msn"] + (step << 32)
            payload = payload_for(peer.endpoint_id, seed, header.msg_len)[header.offset:][:header.length]
        packets.append(Packet(header, payload))
    return packets


def offer(tb, entries, first_peer=1):
    # headers queued together reach the engine on consecutive cycles while it is ready
    for packet in case_packets({"headers": entries}, tb, first_peer):
        tb.rx.push(packet)


async def accepted(tb):
    await wait_until(tb.dut.clk, lambda: not (tb.rx.queue or tb.rx.offered), "the offered headers taken", step=1)


async def settle(tb):
    cycles = await tb.drain()
    await ClockCycles(tb.dut.clk, 500)
    tb.host.take_completions()
    return cycles


def engine_answers(tb, packet_type, code=None):
    return collections.Counter((h.dst_id, h.dst_inc, h.msn) for _, h in tb.tx.log
                               if h.type == packet_type and (code is None or h.code == code))


def rx_ends(tb):
    return sorted((c.peer_id, c.msn, c.peer_inc, c.status) for c in tb.host.completions if c.kind == defs.CPL_KIND_RX)


async def finish_headers(tb, name, cycles, errors):
    errors += await tb.check_outcome(epoch=0, timer_answers=TIMER_ANSWERS)
    if tb.enabled:
        seen = await tb.host.read("CTRL_DROPPED")
        if seen != tb.shadow.counters["CTRL_DROPPED"]:
            errors.append(f"CTRL_DROPPED = {seen}, model {tb.shadow.counters['CTRL_DROPPED']}")
    tb.log.info(f"{name}: {tb.summary(cycles)}; RX ends {rx_ends(tb)}")
    assert_clean(tb, errors)


# a DATA or PROBE between a peer abort and the release of the slot


@cocotb.test()
async def test_data_after_peer_abort(dut):
    length = 5 * 4096
    gaps = (0, 1, 2, 4, 8)
    tb, monitor = await start_directed(dut, seed=2301, peer_count=1)
    for msn, gap in enumerate(gaps):
        message = {"type": "DATA", "src": 0, "msn": msn, "msg_len": length}
        offer(tb, [message, dict(message, offset=4096)])
        await accepted(tb)
        offer(tb, [dict(message, type="ACK", code="ABORTED")])
        if gap:
            await accepted(tb)
            await ClockCycles(dut.clk, gap)
        offer(tb, [dict(message, offset=8192), dict(message, probe=1), dict(message, offset=12288)])
        await accepted(tb)

    cycles = await settle(tb)
    errors = []
    inc = tb.peers[1].incarnation
    expected_ends = [(1, msn, inc, defs.ST_PEER_ABORTED) for msn in range(len(gaps))]
    if rx_ends(tb) != expected_ends:
        errors.append(f"RX completions {rx_ends(tb)}, expected {expected_ends}")
    ends = sorted(tb.rx.ends)
    if ends != sorted((1, msn, inc, defs.ST_PEER_ABORTED) for msn in range(len(gaps))):
        errors.append(f"END descriptors {ends}")
    acks = engine_answers(tb, defs.ACK, defs.ACK_OK)
    for msn in range(len(gaps)):
        if acks[(1, inc, msn)] != 3:
            errors.append(f"MSN {msn}: {acks[(1, inc, msn)]} ACK OK for the three late headers")
    if tb.rx.delivered:
        errors.append(f"{len(tb.rx.delivered)} aborted messages delivered")
    await finish_headers(tb, "DATA after a peer abort", cycles, errors)


# the sender's ACK ABORTED meets the incarnation rule and the window


@cocotb.test()
async def test_abort_before_new_incarnation(dut):
    tb, monitor = await start_directed(dut, seed=2401, peer_count=3)
    two = 2 * 4096
    abort = {"type": "ACK", "code": "ABORTED", "msg_len": two}
    data = {"type": "DATA", "msg_len": two}
    headers = [
        # peer 1 known under its first incarnation, restarts, and its first message under the new one is aborted
        {"type": "DATA", "src": 0, "msn": 0, "msg_len": 100},
        dict(abort, src=0, inc=1, msn=0),
        dict(data, src=0, inc=1, msn=1),
        dict(data, src=0, inc=1, msn=0, offset=4096),
        dict(data, src=0, inc=1, msn=0),
        dict(data, src=0, inc=1, msn=1, offset=4096),
        dict(abort, src=0, inc=0, msn=7),
        # peer 2 unknown to the engine until its abort
        dict(abort, src=1, msn=0),
        dict(data, src=1, msn=1),
        dict(data, src=1, msn=0, offset=4096),
        dict(data, src=1, msn=1, offset=4096),
        # peer 3 aborts an MSN past the window end
        {"type": "DATA", "src": 2, "msn": 0, "msg_len": 100},
        dict(abort, src=2, msn=3000),
        {"type": "DATA", "src": 2, "msn": 3000, "msg_len": 100},
    ]
    offer(tb, headers)
    await accepted(tb)

    cycles = await settle(tb)
    errors = []
    delivered = sorted((src, msn, len(payload)) for src, msn, payload, _ in tb.rx.delivered)
    if delivered != [(1, 0, 100), (1, 1, two), (2, 1, two), (3, 0, 100)]:
        errors.append(f"delivered {delivered}")
    acks = engine_answers(tb, defs.ACK, defs.ACK_OK)
    late = {(1, tb.peers[1].incarnation + 1, 0): 2, (2, tb.peers[2].incarnation, 0): 1}
    for key, count in late.items():
        if acks[key] != count:
            errors.append(f"{acks[key]} ACK OK for the late packets of aborted message {key}, expected {count}")
    window = engine_answers(tb, defs.BUSY, defs.BUSY_WINDOW)
    if window[(3, tb.peers[3].incarnation, 3000)] != 1:
        errors.append("MSN 3000 of peer 3 not refused with BUSY WINDOW after its abort was dropped")
    if tb.shadow.counters["STALE_INC"] != 1:
        errors.append(f"model STALE_INC {tb.shadow.counters['STALE_INC']}, the test expects 1")
    await finish_headers(tb, "ACK ABORTED before a newer incarnation", cycles, errors)


# the hole clock of a peer row: started by the first header past the base word, refreshed only by unseen MSNs of
# the base word. Waits keep two ticks from every boundary, because the ticks between two headers can differ by one
# between the replay and the engine's own timebase.


HOLE_TICKS = 10


@cocotb.test()
async def test_hole_past_bit(dut):
    tb, monitor = await start_directed(dut, seed=2451, peer_count=1, registers={"HOLE_TIMEOUT": HOLE_TICKS})
    tick = tb.config.tick_cycles
    single = {"type": "DATA", "src": 0, "msg_len": 100}
    far = defs.WINDOW
    steps = [
        # MSN 0 is never sent, and its base word stays quiet for three hole times before anything passes it
        (0, [dict(single, msn=msn) for msn in (1, 2, 3)]),
        (3 * HOLE_TICKS, [dict(single, msn=far + 5)]),
        # a seen MSN of the base word leaves the clock alone, so the word is skipped one hole time after the
        # first header past it
        (3 * HOLE_TICKS + 5, [dict(single, msn=2)]),
        (4 * HOLE_TICKS + 2, [dict(single, msn=far + 5)]),
        # a PROBE about an unseen MSN of the new base word restarts the clock
        (4 * HOLE_TICKS + 7, [dict(single, msn=70, probe=1)]),
        (5 * HOLE_TICKS + 4, [dict(single, msn=far + 65)]),
        (6 * HOLE_TICKS + 0, [dict(single, msn=far + 65)]),
    ]
    start = tb.cycle
    for at, entries in steps:
        wait = start + at * tick - tb.cycle
        if wait > 0:
            await ClockCycles(dut.clk, wait)
        offer(tb, entries)
        await accepted(tb)

    cycles = await settle(tb)
    errors = []
    inc = tb.peers[1].incarnation
    answers = [(h.msn, defs.TYPE_NAMES[h.type], h.code) for _, h in tb.tx.log
               if h.dst_id == 1 and h.dst_inc == inc and h.msn in (far + 5, far + 65)]
    expected = [(far + 5, "BUSY", defs.BUSY_WINDOW), (far + 5, "ACK", defs.ACK_OK),
                (far + 65, "BUSY", defs.BUSY_WINDOW), (far + 65, "ACK", defs.ACK_OK)]
    if answers != expected:
        errors.append(f"answers past the window {answers}, expected {expected}")
    delivered = sorted(msn for _, msn, _, _ in tb.rx.delivered)
    if delivered != [1, 2, 3, far + 5, far + 65]:
        errors.append(f"delivered MSNs {delivered}")
    await finish_headers(tb, "hole clock and past bit", cycles, errors)


# RX ends paired by (src id, src incarnation, MSN)


@cocotb.test()
async def test_end_pairing(dut):
    tb, monitor = await start_directed(dut, seed=2501, peer_count=2)
    old = {"type": "DATA", "msn": 0, "msg_len": 3 * 4096}
    new = {"type": "DATA", "msn": 0, "msg_len": 2 * 4096, "inc": 1}
    unknown = {"type": "ACK", "code": "UNKNOWN", "msn": 0, "msg_len": 3 * 4096, "inc": 1, "echo": 0}
    headers = [
        dict(old, src=0), dict(new, src=0), dict(new, src=0, offset=4096), dict(unknown, src=0),
        dict(old, src=1), dict(new, src=1), dict(unknown, src=1), dict(new, src=1, offset=4096),
        dict(unknown, src=1), dict(unknown, src=1, echo=5),
    ]
    offer(tb, headers)
    await accepted(tb)

    cycles = await settle(tb)
    errors = []
    expected = []
    for peer_id in (1, 2):
        inc = tb.peers[peer_id].incarnation
        expected += [(peer_id, 0, inc, defs.ST_PEER_ABORTED), (peer_id, 0, inc + 1, defs.ST_OK)]
    if sorted(tb.rx.ends) != sorted(expected):
        errors.append(f"END descriptors {sorted(tb.rx.ends)}, expected {sorted(expected)}")
    if rx_ends(tb) != sorted(expected):
        errors.append(f"RX completions {rx_ends(tb)}, expected {sorted(expected)}")
    payloads = {src: payload for src, _, payload, _ in tb.rx.delivered}
    for peer_id in (1, 2):
        wanted = payload_for(peer_id, 1 << 32, 2 * 4096)
        if payloads.get(peer_id) != wanted:
            errors.append(f"peer {peer_id}: the new message was not delivered byte-exact")
    if len(tb.rx.delivered) != 2:
        errors.append(f"{len(tb.rx.delivered)} deliveries, expected 2")
    await finish_headers(tb, "RX END pairing by incarnation", cycles, errors)


# the engine as sender against refusals that the test answers itself


class Refuser:
    """Drops the engine's DATA and PROBEs of one message and refuses each attempt with the next code of a plan."""

    def __init__(self, tb, length, plan, final=False):
        self.tb = tb
        self.length = length
        self.plan = list(plan)
        self.final = final
        self.dropping = False
        self.refusals = []
        self.attempts = []
        self.finals = []

    def matches(self, header):
        return header.type == defs.DATA and header.src_id == self.tb.local_id and header.msg_len == self.length

    def refusal(self, data, code, attempt=None):
        peer = self.tb.peers[data.dst_id]
        header = Header(type=defs.BUSY, code=code, priority=7, receiver=1, src_id=data.dst_id, dst_id=data.src_id,
                        src_inc=peer.incarnation, dst_inc=data.src_inc, msn=data.msn, handle=data.handle,
                        msg_len=data.msg_len, attempt=data.attempt if attempt is None else attempt)
        return Packet(header)

    def final_answer(self, probe):
        # the receiver's answer to a PROBE of an MSN it never accepted, echoing the PROBE's attempt
        peer = self.tb.peers[probe.dst_id]
        header = Header(type=defs.RESEND, code=defs.RESEND_UNSEEN, priority=7, receiver=1, src_id=probe.dst_id,
                        dst_id=probe.src_id, src_inc=peer.incarnation, dst_inc=probe.src_inc, msn=probe.msn,
                        handle=probe.handle, msg_len=probe.msg_len, offset=0, length=min(probe.msg_len, defs.MTU),
                        attempt=probe.attempt)
        return Packet(header)

    def __call__(self, packet):
        header = packet.header
        if not self.matches(header):
            return False
        if header.probe and self.final and self.dropping and not self.plan:
            self.finals.append((self.tb.cycle, header))
            self.tb.rx.push(self.final_answer(header))
            return True
        if header.offset == 0 and not header.probe and not header.retransmit:
            self.attempts.append((self.tb.cycle, header))
            self.dropping = bool(self.plan)
            if self.plan:
                refusal = self.refusal(header, self.plan.pop(0))
                self.refusals.append((self.tb.cycle, refusal))
                self.tb.rx.push(refusal)
            self.started(header)
        return self.dropping

    def started(self, header):
        pass


async def start_sender(dut, seed, registers):
    tb, monitor = await start_directed(dut, seed=seed, peer_count=1, registers=registers)
    # first contact, so that the engine knows the peer's incarnation before the refusals
    tb.post_rtl(1, 100)
    await tb.drain()
    return tb, monitor, await tb.host.read("CTRL_DROPPED")


class OvertakenRefuser(Refuser):
    """Sends the first refusal again during the backoff, and with both refusal codes once the restart is seen."""

    def started(self, header):
        if len(self.attempts) == 2:
            first = self.attempts[0][1]
            for code in (defs.BUSY_NO_ROOM, defs.BUSY_WINDOW):
                self.tb.rx.push(self.refusal(first, code))

    def during_backoff(self, cycle):
        if len(self.refusals) == 1 and cycle == self.refusals[0][0] + BACKOFF_REPEAT_CYCLES:
            self.tb.rx.push(self.refusals[0][1])


BACKOFF_REPEAT_CYCLES = 700


@cocotb.test()
async def test_refusal_overtaken(dut):
    # BACKOFF of 20 ticks keeps the engine in backoff when the repeated refusal arrives
    length = 3 * 4096
    tb, monitor, dropped_before = await start_sender(dut, seed=2601, registers={"BACKOFF": 20})
    refuser = OvertakenRefuser(tb, length, [defs.BUSY_NO_ROOM])
    tb.fabric.drop_filter = refuser
    tb.cycle_hooks.append(refuser.during_backoff)
    cookie = tb.post_rtl(1, length)
    cycles = await tb.drain()
    await ClockCycles(dut.clk, 200)

    errors = []
    attempts = [h.attempt for _, h in refuser.attempts]
    if attempts != [0, 1]:
        errors.append(f"offset-0 DATA with attempts {attempts}, expected [0, 1]: a stale refusal restarted the message")
    restart = refuser.attempts[-1][0]
    later = [h.attempt for cycle, h in tb.tx.log if cycle > restart and refuser.matches(h) and h.attempt != 1]
    if later:
        errors.append(f"DATA of the restarted attempt with attempts {later}")
    dropped = await tb.host.read("CTRL_DROPPED") - dropped_before
    if dropped != 3:
        errors.append(f"CTRL_DROPPED rose by {dropped}, expected 3 (one refusal in the backoff, two stale ones)")
    errors += await tb.check_outcome()
    tb.log.info(f"refusal overtaken: {tb.summary(cycles)}; attempts {attempts}, refusals injected "
                f"{len(refuser.refusals) + 3}, CTRL_DROPPED +{dropped}, cookie {cookie:#x}")
    assert_clean(tb, errors)


@cocotb.test()
async def test_window_refusals(dut):
    limit = 4
    registers = {"BUSY_LIMIT": limit, "BACKOFF": 2}
    tb, monitor, _ = await start_sender(dut, seed=2701, registers=registers)
    window_first = Refuser(tb, 3 * 4096, [defs.BUSY_WINDOW] * (limit + 2) + [defs.BUSY_NO_ROOM] * (limit - 1))
    tb.fabric.drop_filter = window_first
    passed = tb.post_rtl(1, 3 * 4096)
    cycles = await tb.drain(max_cycles=1_000_000)
    no_room = Refuser(tb, 3 * 4096 + 1, [defs.BUSY_NO_ROOM] * limit, final=True)
    tb.fabric.drop_filter = no_room
    failed = tb.post_rtl(1, 3 * 4096 + 1)
    cycles += await tb.drain(max_cycles=1_000_000)
    await ClockCycles(dut.clk, 200)

    errors = []
    for refuser, count in ((window_first, 2 * limit + 2), (no_room, limit)):
        attempts = [h.attempt for _, h in refuser.attempts]
        if attempts != list(range(count)):
            errors.append(f"message of {refuser.length} bytes: attempts {attempts}, expected 0 to {count - 1}")
    if len(no_room.finals) != 1 or no_room.finals[0][1].attempt != limit:
        errors.append(f"final PROBEs {[h.attempt for _, h in no_room.finals]}, expected one of attempt {limit}")
    aborts = [h for _, h in tb.tx.log if h.type == defs.ACK and h.code == defs.ACK_ABORTED and not h.receiver]
    if [h.msg_len for h in aborts] != [no_room.length]:
        errors.append(f"ACK ABORTED from the engine for lengths {[h.msg_len for h in aborts]}, expected one for "
                      f"{no_room.length}")
    errors += await tb.check_outcome(expect_engine={failed: defs.ST_NO_ROOM})
    tb.log.info(f"WINDOW refusals beyond BUSY_LIMIT: {tb.summary(cycles)}; attempts "
                f"{len(window_first.attempts)} and {len(no_room.attempts)}, cookies {passed:#x} {failed:#x}")
    assert_clean(tb, errors)


# PM-4: a message held back by sender SRPT is probed


class HeldBack:
    """Drops the first copies of one message's packets sent before the first small message, and every RESEND and
    ACK ABORTED about another message."""

    def __init__(self, tb, lost_first, no_resend):
        self.tb = tb
        self.lost_first = lost_first
        self.no_resend = no_resend
        self.small_seen = False

    def __call__(self, packet):
        header = packet.header
        if header.msg_len == self.no_resend and (header.type == defs.RESEND or header.type == defs.ACK
                                                 and header.code == defs.ACK_ABORTED and header.receiver):
            return True
        if header.type != defs.DATA or header.src_id != self.tb.local_id:
            return False
        self.small_seen = self.small_seen or header.msg_len == SMALL
        return header.msg_len == self.lost_first and not (header.probe or header.retransmit or self.small_seen)


# Four packets each, so that the engine sends them more slowly than it fetches commands and a sendable one stays
# in the sender's heap. The outbound table holds at most 1,023 of them beside the large message, so the later
# ones are fetched while the earlier ones are sent.
SMALL = 4 * 4096


def held_back_ticks(tb, length):
    sent = [cycle for cycle, h in tb.tx.log
            if h.type == defs.DATA and h.msg_len == length and not (h.probe or h.retransmit)]
    return max(later - earlier for earlier, later in zip(sent, sent[1:])) // tb.config.tick_cycles


async def hold_back(tb, length, smalls):
    # With the transmit output stalled, the large message's first packet is decided alone and the small
    # messages reach the sender's heap behind it, so the rest of the large message waits while they last.
    ready = tb.tx.hdr_ready.percent
    tb.tx.hdr_ready.percent = 0
    tb.post_rtl(1, length)
    await ClockCycles(tb.dut.clk, 400)
    for _ in range(smalls):
        tb.post_rtl(1, SMALL)
    await ClockCycles(tb.dut.clk, 600)
    tb.tx.hdr_ready.percent = ready
    return await tb.drain(max_cycles=2_000_000)


@cocotb.test()
async def test_held_back_probe(dut):
    # Short timers with a short fabric delay keep the timer order of the specification: the engine probes every
    # 3 ticks and gives up after 4 probes, the peer skips a hole after 30 ticks, asks again every 2 ticks for 3
    # rounds and keeps a tombstone 30 ticks. Both large messages are held back behind smaller ones for longer.
    registers = {"PROBE_TIMEOUT": 3, "PROBE_LIMIT": 4}
    tb, monitor, _ = await start_sender(dut, seed=2801, registers=registers)
    tb.fabric.delay = 50
    tb.fabric.jitter = 50
    peer = tb.peers[1]
    peer.config = Config(hole_timeout=30, tombstone=30, resend_timeout=2, resend_rounds=3)
    hole, tombstone = 20 * 4096, 20 * 4096 + 1
    tb.fabric.drop_filter = HeldBack(tb, lost_first=hole, no_resend=tombstone)

    # the packets of one sent before the hold are lost, so its MSN holds the base word until MSNs past the window
    # end arrive
    cycles = await hold_back(tb, hole, 2600)
    # the other has a slot at the peer, whose resend rounds run out unless the message is probed
    cycles += await hold_back(tb, tombstone, 1500)

    errors = []
    held = {length: held_back_ticks(tb, length) for length in (hole, tombstone)}
    needed = {hole: peer.config.hole_timeout,
              tombstone: peer.config.resend_rounds * peer.config.resend_timeout + peer.config.tombstone}
    for length, ticks in held.items():
        if ticks <= needed[length]:
            errors.append(f"message of {length} bytes held back only {ticks} ticks, so the case did not run")
    probes = collections.Counter(h.msg_len for _, h in tb.tx.log if h.type == defs.DATA and h.probe)
    for length in (hole, tombstone):
        sends = [(cycle, h.offset, "RP"[h.probe] if h.retransmit or h.probe else "") for cycle, h in tb.tx.log
                 if h.type == defs.DATA and h.msg_len == length]
        tb.log.info(f"message of {length} bytes sent at (cycle, offset): {sends[:24]}")
    errors += await tb.check_outcome()
    tb.log.info(f"held back past hole and tombstone times: {tb.summary(cycles)}; held back ticks {held}, "
                f"probes {dict(probes)}, peer window base {peer.peers[tb.local_id].base}")
    assert_clean(tb, errors)
