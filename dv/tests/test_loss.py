import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.traffic import payload_for
from model import Endpoint, defs
from model.wire import Header, Packet
from tests.test_incast import (
    TIMER_ANSWERS,
    DropFirstCopy,
    assert_clean,
    finish_directed,
    refused_but_acknowledged,
    resend_errors,
    retransmission_bound,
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
    while not any(h.msg_len == HOLE_LENGTH for h in peer.sent_log):
        await ClockCycles(dut.clk, 16)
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
    while not any(h.type == defs.GRANT for _, h in tb.tx.log):
        await ClockCycles(dut.clk, 16)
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
    while not any(d.kind == defs.RXD_STORE for d in tb.rx.verdict_log):
        await ClockCycles(dut.clk, 16)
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


def case_packets(case, tb, first_peer):
    packets = []
    for index, entry in enumerate(case["headers"]):
        peer = tb.peers[first_peer + entry["src"]]
        header = Header(
            type=getattr(defs, entry["type"]),
            priority=7,
            receiver=entry.get("receiver", 0),
            src_id=peer.endpoint_id,
            dst_id=tb.local_id,
            src_inc=peer.incarnation,
            dst_inc=tb.incarnation,
            msn=entry["msn"],
            handle=0x40 + index % 8,
            msg_len=entry["msg_len"],
            offset=entry.get("offset", 0),
        )
        payload = b""
        if header.type == defs.ACK:
            header.code = getattr(defs, "ACK_" + entry["code"])
        elif header.type == defs.BUSY:
            header.code = getattr(defs, "BUSY_" + entry["code"])
        elif header.type == defs.DATA:
            header.length = min(defs.MTU, header.msg_len - header.offset)
            payload = payload_for(peer.endpoint_id, entry["msn"], header.msg_len)[header.offset:][:header.length]
        packets.append(Packet(header, payload))
    return packets
