import collections
import random
import sys
import pathlib

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from model import Config, Endpoint, Fabric, Network, defs  # noqa: E402
from model.fabric import wire_cycles  # noqa: E402
from model.network import LINK_BYTES_PER_CYCLE  # noqa: E402
from model.checks import malformed_reason  # noqa: E402
from model.config import RESET_VALUES  # noqa: E402
from model.endpoint import REPEAT_SLACK_CYCLES  # noqa: E402
from model.wire import Header, Packet, decode_header, encode_header  # noqa: E402
from env.downlink import LINE_BYTES_PER_CYCLE, Downlink  # noqa: E402
from env.neighbours import answer_errors  # noqa: E402
from env.traffic import INCAST_MIX, draw_size, payload_for  # noqa: E402
from tests.cases import single_sizes, malformed  # noqa: E402


def build(peer_count, seed, **fabric_options):
    fabric = Fabric(seed, **fabric_options)
    endpoints = [Endpoint(endpoint_id, incarnation=0x100 + endpoint_id) for endpoint_id in range(peer_count + 1)]
    return fabric, endpoints, Network(fabric, endpoints)


def check_outcome(endpoints, posted):
    by_id = {endpoint.endpoint_id: endpoint for endpoint in endpoints}
    delivered = {}
    for endpoint in endpoints:
        for delivery in endpoint.deliveries:
            key = (delivery.src_id, endpoint.endpoint_id, delivery.msn)
            assert key not in delivered, f"delivered twice: {key}"
            delivered[key] = delivery.payload
    completions = {}
    for endpoint in endpoints:
        for completion in endpoint.completions:
            if completion.kind == defs.CPL_KIND_TX:
                assert completion.cookie not in completions.get(endpoint.endpoint_id, {}), "completed twice"
                completions.setdefault(endpoint.endpoint_id, {})[completion.cookie] = completion
    for src, dst, cookie, payload in posted:
        completion = completions[src][cookie]
        assert completion.status == defs.ST_OK, completion.describe()
        assert completion.peer_id == dst and completion.length == len(payload)
        assert completion.peer_inc == by_id[dst].incarnation
        assert delivered.pop((src, dst, completion.msn)) == payload
    assert not delivered, f"deliveries nobody posted: {list(delivered)[:4]}"


def test_header_round_trip():
    header = Header(type=defs.GRANT, priority=5, receiver=1, src_id=1023, dst_id=7, src_inc=0xFFFF, dst_inc=1,
                    msn=0xDEADBEEF, handle=0xABCD, msg_len=1 << 20, offset=8192, length=0, code=0, grant_priority=3)
    assert decode_header(encode_header(header)) == header
    word = encode_header(header)
    assert word & 0xF == 1 and (word >> 4) & 0xF == defs.GRANT and (word >> 80) & 0xFFFFFFFF == 0xDEADBEEF


def test_single_messages_both_ways():
    for length in single_sizes.SIZES:
        fabric, endpoints, network = build(1, seed=length)
        payload = payload_for(0, length, length)
        back = payload_for(1, length, length)
        endpoints[0].post(1, payload, cookie=length)
        endpoints[1].post(0, back, cookie=length)
        network.run(200_000)
        check_outcome(endpoints, [(0, 1, length, payload), (1, 0, length, back)])
        # first contact costs one ACK UNKNOWN per endpoint and restarts under MSN 0
        assert all(e.counters["INC_MISMATCH"] >= 1 for e in endpoints)
        assert all(c.msn == 0 for e in endpoints for c in e.completions)


def test_incast_and_outcast_reordered():
    rng = random.Random(11)
    fabric, endpoints, network = build(16, seed=3, delay=300, jitter=600)
    posted = []
    for index in range(400):
        peer = rng.randint(1, 16)
        src, dst = (peer, 0) if index % 2 == 0 else (0, peer)
        length = draw_size(rng)
        payload = payload_for(src, index, length)
        endpoints[src].post(dst, payload, cookie=index)
        posted.append((src, dst, index, payload))
    cycles = network.run(5_000_000)
    check_outcome(endpoints, posted)
    assert sum(e.counters["BUSY_SENT"] for e in endpoints) == 0
    print(f"model incast/outcast: {len(posted)} messages, {sum(len(p[3]) for p in posted)} bytes, {cycles} cycles")


def test_duplicates_complete_once():
    rng = random.Random(5)
    fabric, endpoints, network = build(4, seed=9, delay=100, jitter=400, duplicate_rate=0.2)
    posted = []
    for index in range(120):
        src = rng.randint(1, 4)
        length = draw_size(rng)
        payload = payload_for(src, index, length)
        endpoints[src].post(0, payload, cookie=index)
        posted.append((src, 0, index, payload))
    network.run(5_000_000)
    check_outcome(endpoints, posted)
    assert fabric.stats["duplicated"] > 0


def test_no_room_refusal_retries_same_msn():
    fabric, endpoints, network = build(1, seed=1)
    endpoints[0].config = Config(inbound_limit=1)
    payloads = [payload_for(1, index, 3 * defs.MTU) for index in range(4)]
    posted = []
    for index, payload in enumerate(payloads):
        endpoints[1].post(0, payload, cookie=index)
        posted.append((1, 0, index, payload))
    network.run(2_000_000)
    check_outcome(endpoints, posted)
    assert endpoints[0].counters["BUSY_SENT"] > 0


def test_lost_ack_recovered_by_probe():
    dropped = []

    def drop_first_ack(packet):
        if packet.header.type == defs.ACK and packet.header.code == defs.ACK_OK and not dropped:
            dropped.append(packet)
            return True
        return False

    fabric, endpoints, network = build(1, seed=2, drop_filter=drop_first_ack)
    endpoints[1].incarnation = 0x200
    # start the sender with the receiver's incarnation known, so the first ACK OK is the one dropped
    endpoints[1].destinations[0].known_inc = endpoints[0].incarnation
    payload = payload_for(1, 0, 100)
    endpoints[1].post(0, payload, cookie=0)
    network.run(2_000_000)
    check_outcome(endpoints, [(1, 0, 0, payload)])
    assert dropped and endpoints[0].counters["RX_DELIVERED"] == 1


def test_not_sent_past_allowance_repeats_grant():
    receiver = Endpoint(0, incarnation=0x100)
    length = 40 * defs.MTU
    data = Header(type=defs.DATA, priority=4, src_id=1, dst_id=0, src_inc=0x101, dst_inc=0x100, msn=0, handle=0x45,
                  msg_len=length, length=defs.MTU)
    receiver.receive(Packet(data, payload_for(1, 0, defs.MTU)), 0)
    (message,) = receiver.inbound.values()
    allowance = receiver.config.unsched_bytes
    message.grant = allowance + 4 * defs.MTU
    not_sent = data.copy(type=defs.BUSY, code=defs.BUSY_NOT_SENT, length=0)
    receiver.control_queue.clear()
    receiver.receive(Packet(not_sent.copy(offset=defs.MTU, length=defs.MTU)), 0)
    assert not receiver.control_queue
    receiver.receive(Packet(not_sent.copy(offset=allowance, length=4 * defs.MTU)), 0)
    (answer,) = receiver.control_queue
    assert (answer.type, answer.offset, answer.receiver) == (defs.GRANT, message.grant, 1)


def test_lost_tail_recovered_by_resend_timer():
    length = 10 * defs.MTU - 100
    dropped = []

    def drop_tail_once(packet):
        header = packet.header
        if header.type == defs.DATA and not header.probe and header.offset + header.length == length and not dropped:
            dropped.append(header)
            return True
        return False

    fabric, endpoints, network = build(1, seed=4, drop_filter=drop_tail_once)
    endpoints[1].destinations[0].known_inc = endpoints[0].incarnation
    payload = payload_for(1, 0, length)
    endpoints[1].post(0, payload, cookie=0)
    network.run(2_000_000)
    check_outcome(endpoints, [(1, 0, 0, payload)])
    # the sender's probes are answered BUSY WAITING, and the receive timer asks for the tail
    tail = (length - length % defs.MTU, length % defs.MTU)
    assert dropped and [(start, size) for _, _, _, start, size in endpoints[0].resend_log] == [tail]


def test_sender_restart_answer_names_old_message():
    # a sender restarts while its first message is still live at the receiver, then sends a new message that
    # takes the same MSN. The receiver's RESEND for the old message meets the restarted sender, whose ACK
    # UNKNOWN must not end the new message.
    old_length = 5 * defs.MTU
    new_length = 60 * defs.MTU

    def drop_old_tail(packet):
        header = packet.header
        return header.type == defs.DATA and header.msg_len == old_length and header.offset != 0

    receiver = Endpoint(0, incarnation=0x100, config=Config(resend_timeout=4))
    sender = Endpoint(1, incarnation=0x201)
    sender.destinations[0].known_inc = receiver.incarnation
    fabric = Fabric(1, delay=200, jitter=0, drop_filter=drop_old_tail)
    network = Network(fabric, [receiver, sender])
    sender.post(0, payload_for(1, 0, old_length), cookie=0)
    network.run(200_000, until=lambda: receiver.inbound)
    assert [m.msn for m in receiver.inbound.values()] == [0]

    restarted = Endpoint(1, incarnation=0x202)
    restarted.destinations[0].known_inc = receiver.incarnation
    network.endpoints[1] = restarted
    payload = payload_for(1, 1, new_length)
    restarted.post(0, payload, cookie=1)
    network.run(2_000_000)
    (completion,) = [c for c in restarted.completions if c.cookie == 1]
    delivered = [d.payload for d in receiver.deliveries if d.src_inc == restarted.incarnation and d.msn == completion.msn]
    receiver_ends = [c.describe() for c in receiver.completions]
    assert completion.status != defs.ST_OK or delivered == [payload], (
        f"{completion.describe()} at the sender, {len(delivered)} deliveries, receiver {receiver_ends}")


def test_malformed_table():
    for case in malformed.CASES:
        header, payload = malformed.build(case, local_id=0, peer_id=1, local_inc=0x100, peer_inc=0x101)
        assert malformed_reason(header, len(payload), 0) == case["reason"], case["name"]
        endpoint = Endpoint(0, incarnation=0x100)
        endpoint.receive(Packet(header, payload), 0)
        assert endpoint.malformed[defs.MALF_INDEX[case["reason"]]] == 1
        assert not endpoint.control_queue
        assert [v.kind for v in endpoint.verdicts] == ([defs.RXD_DROP] if payload else [])


def probe_answer(received, length=40 * defs.MTU):
    receiver = Endpoint(0, incarnation=0x100)
    base = Header(type=defs.DATA, priority=4, src_id=1, dst_id=0, src_inc=0x101, dst_inc=0x100, msn=0, handle=0x45,
                  msg_len=length)
    payload = payload_for(1, 0, length)
    for index in received:
        offset = index * defs.MTU
        chunk = payload[offset : offset + defs.MTU]
        receiver.receive(Packet(base.copy(offset=offset, length=len(chunk)), chunk), 0)
    grant = next((message.grant for message in receiver.inbound.values()), None)
    receiver.control_queue.clear()
    receiver.receive(Packet(base.copy(probe=1)), 0)
    (answer,) = receiver.control_queue
    return (defs.TYPE_NAMES[answer.type], answer.code, answer.offset, answer.length), grant


def test_probe_answers_live_message():
    mtu = defs.MTU
    # a live message never gets a RESEND for a PROBE, whatever its gaps
    assert probe_answer([0, 3, 4, 7], length=10 * mtu)[0] == ("BUSY", defs.BUSY_WAITING, 0, 0)
    assert probe_answer([2], length=3 * mtu + 17)[0] == ("BUSY", defs.BUSY_WAITING, 0, 0)
    answer, grant = probe_answer([0, 3, 4, 7])
    assert grant > Config().unsched_bytes and answer == ("GRANT", 0, grant, 0)
    # a probe of an unseen MSN that holds no slot asks for the first packet
    unseen = defs.RESEND_UNSEEN
    assert probe_answer([], length=3 * mtu + 17)[0] == ("RESEND", unseen, 0, mtu)
    assert probe_answer([], length=40 * mtu)[0] == ("RESEND", unseen, 0, mtu)
    assert probe_answer([], length=3000)[0] == ("RESEND", unseen, 0, 3000)


def stateless_answer(receiver, now, length, attempt=0, level=4):
    probe = data_header(3, length=length, probe=1, grant_priority=level, attempt=attempt)
    receiver.control_queue.clear()
    receiver.receive(Packet(probe), now)
    (answer,) = receiver.control_queue
    assert not receiver.inbound and 3 not in receiver.peers[1].seen
    assert answer.code == (defs.RESEND_LOST if probe.priority == level else defs.RESEND_UNSEEN)
    return defs.TYPE_NAMES[answer.type], answer.offset, answer.length, answer.attempt


def test_stateless_probe_answer_is_the_first_packet_at_any_drain_state():
    mtu = defs.MTU
    receiver = Endpoint(0, incarnation=0x100)
    tick = receiver.config.tick_cycles
    # an idle downlink, DATA above the PROBE's level, and DATA below it
    for now, priority in ((0, None), (10 * tick, 6), (11 * tick, 3)):
        if priority is not None:
            send_data(receiver, now, 100 + priority, src_id=2, priority=priority)
        for level in (4, 7):
            assert stateless_answer(receiver, now, 40 * mtu, attempt=5, level=level) == ("RESEND", 0, mtu, 5)
            assert stateless_answer(receiver, now, mtu + 1, level=level) == ("RESEND", 0, mtu, 0)
            assert stateless_answer(receiver, now, 3000, attempt=2, level=level) == ("RESEND", 0, 3000, 2)
            assert stateless_answer(receiver, now, mtu, level=level) == ("RESEND", 0, mtu, 0)


def test_probe_carries_the_unscheduled_priority():
    for length, level in ((3 * defs.MTU, 5), (40 * defs.MTU, 4), (2000, 6)):
        sender = Endpoint(1, incarnation=0x201, config=Config(probe_timeout=2))
        sender.destinations[0].known_inc = 0x100
        sender.post(0, payload_for(1, 0, length), cookie=0)
        first = sender.poll(0).header
        sent = [sender.poll(cycle * sender.config.tick_cycles) for cycle in range(1, 4)]
        probe = next(packet.header for packet in sent if packet is not None and packet.header.probe)
        assert (first.priority, probe.priority, probe.grant_priority) == (level, 7, level)
        assert malformed_reason(probe, 0, 0) is None


# window by words


def data_header(msn, src_inc=0x101, length=100, offset=0, **changes):
    header = Header(type=defs.DATA, priority=4, src_id=1, dst_id=0, src_inc=src_inc, dst_inc=0x100, msn=msn,
                    handle=0x45, msg_len=length, offset=offset, length=min(defs.MTU, length - offset))
    header = header.copy(**changes)
    return header.copy(length=0) if header.probe else header


def send_data(receiver, now, msn, **changes):
    header = data_header(msn, **changes)
    payload = b"" if header.probe else payload_for(1, msn, header.msg_len)[header.offset:][:header.length]
    receiver.control_queue.clear()
    receiver.receive(Packet(header, payload), now)
    return [(defs.TYPE_NAMES[a.type], a.code) for a in receiver.control_queue]


def abort_header(msn, src_inc=0x101, length=3 * defs.MTU):
    return Header(type=defs.ACK, code=defs.ACK_ABORTED, priority=7, src_id=1, dst_id=0, src_inc=src_inc,
                  dst_inc=0x100, msn=msn, handle=0x45, msg_len=length)


def test_window_advances_by_whole_words():
    receiver = Endpoint(0, incarnation=0x100)
    ok = [("ACK", defs.ACK_OK)]
    for msn in range(1, 64):
        assert send_data(receiver, 0, msn) == ok
    row = receiver.peers[1]
    assert row.base == 0 and len(row.seen) == 63
    assert send_data(receiver, 0, 0) == ok
    assert row.base == 64 and not row.seen
    # the base moves only when its whole word is seen
    assert send_data(receiver, 0, 65) == ok
    assert row.base == 64
    # behind the base and seen MSNs are answered ACK OK without a second delivery
    assert send_data(receiver, 0, 3) == ok and send_data(receiver, 0, 65) == ok
    assert receiver.counters["RX_DELIVERED"] == 65
    assert send_data(receiver, 0, 64 + defs.WINDOW) == [("BUSY", defs.BUSY_WINDOW)]


def test_hole_rule_skips_the_whole_base_word():
    receiver = Endpoint(0, incarnation=0x100)
    tick = receiver.config.tick_cycles
    timeout = receiver.config.hole_timeout
    send_data(receiver, 0, 5)
    row = receiver.peers[1]
    far = defs.WINDOW + 10
    # the hole clock starts with the first header past the base word, however long the base word was quiet
    start = 3 * timeout
    assert send_data(receiver, start * tick, far) == [("BUSY", defs.BUSY_WINDOW)]
    assert row.past and row.hole_time == start
    assert send_data(receiver, (start + timeout - 1) * tick, far) == [("BUSY", defs.BUSY_WINDOW)]
    # once expired, the base word is skipped whole and the header classified once more
    answers = send_data(receiver, (start + timeout) * tick, far)
    assert row.base == 64 and answers == [("ACK", defs.ACK_OK)]
    assert send_data(receiver, (start + timeout) * tick, 40) == [("ACK", defs.ACK_OK)]
    # a second skip waits for another full HOLE_TIMEOUT
    assert send_data(receiver, (start + timeout + 1) * tick, 64 + far) == [("BUSY", defs.BUSY_WINDOW)]


def test_hole_time_refreshed_only_by_unseen_msns_of_the_base_word():
    receiver = Endpoint(0, incarnation=0x100)
    tick = receiver.config.tick_cycles
    timeout = receiver.config.hole_timeout
    send_data(receiver, 0, 5)
    send_data(receiver, 0, 9, length=3 * defs.MTU)
    row = receiver.peers[1]
    far = defs.WINDOW + 10
    send_data(receiver, 0, 100)
    assert row.past and row.hole_time == 0
    # seen MSNs of the base word, a packet that hits the lookup and MSNs past the base word leave it alone
    send_data(receiver, 50 * tick, 5)
    send_data(receiver, 60 * tick, 9, length=3 * defs.MTU, offset=defs.MTU)
    send_data(receiver, 70 * tick, 9, length=3 * defs.MTU, probe=1)
    send_data(receiver, 80 * tick, 101)
    receiver.receive(Packet(abort_header(5)), 90 * tick)
    assert row.hole_time == 0
    # an unseen MSN of the base word restarts it, by DATA, PROBE or ACK ABORTED alike
    send_data(receiver, 100 * tick, 20, probe=1, length=3 * defs.MTU)
    assert row.hole_time == 100
    receiver.receive(Packet(abort_header(21)), 120 * tick)
    assert row.hole_time == 120 and 21 in row.seen
    assert send_data(receiver, (120 + timeout - 1) * tick, far) == [("BUSY", defs.BUSY_WINDOW)]
    # the header that skipped is past the new base word as well, so the new clock starts with it
    assert send_data(receiver, (120 + timeout) * tick, far) == [("ACK", defs.ACK_OK)]
    assert (row.base, row.past, row.hole_time) == (64, True, 120 + timeout)


def test_skip_takes_the_past_rule_again():
    receiver = Endpoint(0, incarnation=0x100)
    tick = receiver.config.tick_cycles
    timeout = receiver.config.hole_timeout
    send_data(receiver, 0, 5)
    row = receiver.peers[1]
    farther = defs.WINDOW + 64 + 10
    assert send_data(receiver, 0, farther) == [("BUSY", defs.BUSY_WINDOW)]
    # one skip leaves the header out, and it starts the clock of the new base word at once
    assert send_data(receiver, timeout * tick, farther) == [("BUSY", defs.BUSY_WINDOW)]
    assert (row.base, row.past, row.hole_time) == (64, True, timeout)
    assert send_data(receiver, (2 * timeout - 1) * tick, farther) == [("BUSY", defs.BUSY_WINDOW)]
    assert send_data(receiver, 2 * timeout * tick, farther) == [("ACK", defs.ACK_OK)]
    assert row.base == 128


def test_base_move_and_new_incarnation_clear_past():
    receiver = Endpoint(0, incarnation=0x100)
    tick = receiver.config.tick_cycles
    timeout = receiver.config.hole_timeout
    for msn in range(1, 64):
        send_data(receiver, 0, msn)
    row = receiver.peers[1]
    send_data(receiver, 0, 70)
    assert row.past
    # completing the base word moves the base and clears past, and the next header past it sets it again
    send_data(receiver, 10 * tick, 0)
    assert (row.base, row.past, row.hole_time) == (64, False, 10)
    send_data(receiver, (10 + timeout) * tick, 64 + defs.WINDOW)
    assert row.past and row.hole_time == 10 + timeout
    send_data(receiver, (10 + timeout) * tick, 0, src_inc=0x102)
    row = receiver.peers[1]
    assert (row.incarnation, row.base, row.past) == (0x102, 0, False)


def test_base_moves_by_the_whole_window_when_every_word_is_full():
    receiver = Endpoint(0, incarnation=0x100)
    for msn in range(64, defs.WINDOW):
        send_data(receiver, 0, msn)
    row = receiver.peers[1]
    assert row.base == 0 and len(row.seen) == defs.WINDOW - 64
    for msn in range(63):
        send_data(receiver, 0, msn)
    assert row.base == 0
    send_data(receiver, 0, 63)
    assert row.base == defs.WINDOW and not row.seen and not row.past
    assert send_data(receiver, 0, defs.WINDOW + 5) == [("ACK", defs.ACK_OK)]
    assert send_data(receiver, 0, 700) == [("ACK", defs.ACK_OK)]
    assert receiver.counters["RX_DELIVERED"] == defs.WINDOW + 1


# sender ACK ABORTED


def test_abort_before_first_data_of_newer_incarnation():
    receiver = Endpoint(0, incarnation=0x100)
    send_data(receiver, 0, 0)
    receiver.receive(Packet(abort_header(0, src_inc=0x102)), 0)
    row = receiver.peers[1]
    assert row.incarnation == 0x102 and 0 in row.seen
    assert send_data(receiver, 0, 1, src_inc=0x102, length=8192) == []
    # a late packet of the aborted message is answered ACK OK and stored nowhere
    assert send_data(receiver, 0, 0, src_inc=0x102, length=3 * defs.MTU, offset=defs.MTU) == [("ACK", defs.ACK_OK)]
    assert [v.kind for v in receiver.verdicts][-1] == defs.RXD_DROP
    assert send_data(receiver, 0, 1, src_inc=0x102, length=8192, offset=defs.MTU) == [("ACK", defs.ACK_OK)]
    assert [(d.src_inc, d.msn) for d in receiver.deliveries] == [(0x101, 0), (0x102, 1)]
    # an abort from the older incarnation is stale
    receiver.receive(Packet(abort_header(2, src_inc=0x101)), 0)
    assert receiver.counters["STALE_INC"] == 1 and 2 not in row.seen


def test_abort_outside_window_takes_the_hole_rule():
    receiver = Endpoint(0, incarnation=0x100)
    tick = receiver.config.tick_cycles
    timeout = receiver.config.hole_timeout
    send_data(receiver, 0, 5)
    far = defs.WINDOW + 3
    receiver.receive(Packet(abort_header(far)), tick)
    row = receiver.peers[1]
    assert receiver.counters["CTRL_DROPPED"] == 1 and far not in row.seen and row.hole_time == 1
    receiver.receive(Packet(abort_header(far)), timeout * tick)
    assert row.base == 0 and receiver.counters["CTRL_DROPPED"] == 2
    receiver.receive(Packet(abort_header(far)), (timeout + 1) * tick)
    assert row.base == 64 and far in row.seen and receiver.counters["CTRL_DROPPED"] == 2
    assert send_data(receiver, (timeout + 1) * tick, far) == [("ACK", defs.ACK_OK)]


def test_older_abort_is_looked_up_and_marks_nothing():
    receiver = Endpoint(0, incarnation=0x100)
    length = 3 * defs.MTU
    send_data(receiver, 0, 4, length=length)
    send_data(receiver, 0, 9, src_inc=0x102)
    row = receiver.peers[1]
    assert row.incarnation == 0x102 and len(receiver.inbound) == 1
    # the old incarnation's abort ends its live message, counts as stale and never as dropped control
    receiver.receive(Packet(abort_header(4, length=length)), 0)
    receiver.receive(Packet(abort_header(12)), 0)
    receiver.receive(Packet(abort_header(defs.WINDOW + 40)), 0)
    assert not receiver.inbound and receiver.counters["STALE_INC"] == 3 and receiver.counters["CTRL_DROPPED"] == 0
    assert row.seen == {9} and not row.past
    ends = [(v.status, v.src_inc, v.msn) for v in receiver.verdicts if v.kind == defs.RXD_END]
    assert ends == [(defs.ST_PEER_ABORTED, 0x101, 4)]


def test_data_after_peer_abort_is_acknowledged():
    receiver = Endpoint(0, incarnation=0x100)
    length = 5 * defs.MTU
    send_data(receiver, 0, 0, length=length)
    receiver.receive(Packet(abort_header(0, length=length)), 0)
    assert not receiver.inbound
    assert send_data(receiver, 0, 0, length=length, offset=defs.MTU) == [("ACK", defs.ACK_OK)]
    assert send_data(receiver, 0, 0, length=length, probe=1) == [("ACK", defs.ACK_OK)]
    ends = [(v.kind, v.status, v.src_inc) for v in receiver.verdicts if v.kind == defs.RXD_END]
    assert ends == [(defs.RXD_END, defs.ST_PEER_ABORTED, 0x101)]


# resend passes


def passes(receiver, first_tick, last_tick):
    tick = receiver.config.tick_cycles
    for now in range(first_tick, last_tick + 1):
        receiver.poll(now * tick)
    return [(start // defs.MTU, size // defs.MTU) for _, _, _, start, size in receiver.resend_log]


def test_resend_pass_waits_for_drain_evidence():
    receiver = Endpoint(0, incarnation=0x100)
    tick = receiver.config.tick_cycles
    timeout = receiver.config.resend_timeout
    length = 5 * defs.MTU
    for offset in (0, 2 * defs.MTU):
        send_data(receiver, 0, 0, length=length, offset=offset)
    (message,) = receiver.inbound.values()
    assert message.last_priority == 4
    # DATA at priority 6 every tick shows that levels 6 and 7 are served, not level 4
    for now in range(timeout - 6, timeout + 9):
        send_data(receiver, now * tick, 100 + now, src_id=2, priority=6)
        receiver.poll(now * tick)
    assert not receiver.resend_log and receiver.deferred_passes == 3 and message.resend_rounds == 0
    # a DATA at priority 4 or below shows level 4 served, and the deferred pass goes out
    send_data(receiver, (timeout + 9) * tick, 300, src_id=2, priority=2)
    assert passes(receiver, timeout + 9, timeout + 12) == [(1, 1)] and message.resend_rounds == 1
    # with no DATA at all for 4 ticks the downlink is idle, which counts as drained
    due = message.resend_due
    send_data(receiver, (due - 4) * tick, 301, src_id=2, priority=7)
    assert passes(receiver, due, due) == [(1, 1), (3, 2)]


def resends_sent(receiver):
    sent = []
    control = receiver._control

    def record(**fields):
        control(**fields)
        if fields["type"] == defs.RESEND:
            sent.append(receiver.control_queue[-1])

    receiver._control = record
    return sent


def busy_above(receiver, first_tick, last_tick, priority=6):
    # DATA of another peer every tick at a higher level keeps the message's level undrained
    tick = receiver.config.tick_cycles
    for now in range(first_tick, last_tick + 1):
        send_data(receiver, now * tick, 1000 + now, src_id=2, priority=priority)
        receiver.poll(now * tick)


def test_forced_pass_after_bounded_deferral():
    config = Config(resend_timeout=10, resend_rounds=4)
    receiver = Endpoint(0, incarnation=0x100, config=config)
    sent = resends_sent(receiver)
    length = 6 * defs.MTU
    for index in (0, 4):
        send_data(receiver, 0, 0, length=length, offset=index * defs.MTU)
    (message,) = receiver.inbound.values()

    # deferred from tick 10, forced at the first try 20 ticks later, for the first packet of the range only
    busy_above(receiver, 1, 29)
    assert not sent and message.deferred_since == 10
    busy_above(receiver, 30, 30)
    assert [(h.offset // defs.MTU, h.length // defs.MTU, h.urgent, h.priority) for h in sent] == [(1, 1, 1, 7)]
    assert message.resend_rounds == 1 and message.deferred_since is None and message.resend_due == 40

    # the next pass may defer again, and continues after the forced packet
    busy_above(receiver, 31, 59)
    assert len(sent) == 1 and message.deferred_since == 40
    busy_above(receiver, 60, 60)
    assert [(h.offset // defs.MTU, h.length // defs.MTU, h.urgent) for h in sent[1:]] == [(2, 1, 1)]

    # DATA of the message ends the deferral, and the forced pass waits for a new one
    busy_above(receiver, 61, 75)
    assert message.deferred_since == 70
    send_data(receiver, 76 * config.tick_cycles, 0, length=length, offset=0)
    assert message.deferred_since is None and message.resend_rounds == 0 and message.resend_due == 86
    busy_above(receiver, 77, 105)
    assert len(sent) == 2 and message.deferred_since == 86
    busy_above(receiver, 106, 106)
    assert len(sent) == 3 and sent[2].urgent

    # an issued pass with drain evidence is not urgent and asks for the whole range
    send_data(receiver, 116 * config.tick_cycles, 2000, src_id=2, priority=2)
    receiver.poll(116 * config.tick_cycles)
    assert (sent[3].urgent, sent[3].offset // defs.MTU, sent[3].length // defs.MTU) == (0, 5, 1)


def test_forced_pass_with_rounds_run_out_times_out():
    config = Config(resend_timeout=10, resend_rounds=1)
    receiver = Endpoint(0, incarnation=0x100, config=config)
    sent = resends_sent(receiver)
    length = 3 * defs.MTU
    send_data(receiver, 0, 0, length=length)
    (message,) = receiver.inbound.values()
    busy_above(receiver, 1, 30)
    assert len(sent) == 1 and sent[0].urgent and message.resend_rounds == 1
    busy_above(receiver, 31, 59)
    assert message.tombstone_until is None
    busy_above(receiver, 60, 60)
    assert len(sent) == 1 and message.tombstone_until is not None
    timeouts = [c for c in receiver.completions if c.peer_id == 1 and c.status == defs.ST_TIMEOUT]
    assert [(c.kind, c.msn) for c in timeouts] == [(defs.CPL_KIND_RX, 0)]


def test_urgent_range_is_retransmitted_at_priority_7():
    sender, first = started_sender()
    for cycle in (1, 2):
        sender.poll(cycle)
    (message,) = sender.outbound.values()
    assert message.sent == 3 * defs.MTU
    resend = Header(type=defs.RESEND, priority=7, receiver=1, src_id=0, dst_id=1, src_inc=0x100, dst_inc=0x201,
                    msn=first.msn, handle=first.handle, msg_len=first.msg_len)
    # the RESENDs come two guard epochs after the sends, so that the packets count as settled
    later = 64 * sender.config.tick_cycles
    sender.receive(Packet(resend.copy(offset=defs.MTU, length=defs.MTU, urgent=1)), later + 3)
    sender.receive(Packet(resend.copy(offset=2 * defs.MTU, length=defs.MTU)), later + 3)
    sent = [sender.poll(later + cycle).header for cycle in (4, 5)]
    assert [(h.offset // defs.MTU, h.retransmit, h.urgent, h.priority) for h in sent] == [
        (1, 1, 0, 7), (2, 1, 0, first.priority)]
    assert first.priority == 5 and all(malformed_reason(h, h.length, 0) is None for h in sent)


def test_resend_pass_cursor():
    config = Config(resend_timeout=4, resend_rounds=20)
    receiver = Endpoint(0, incarnation=0x100, config=config)
    for index in (0, 3, 4, 7):
        send_data(receiver, 0, 0, length=10 * defs.MTU, offset=index * defs.MTU)
    assert passes(receiver, 1, 16) == [(1, 2), (5, 2), (8, 2), (1, 2)]

    receiver = Endpoint(0, incarnation=0x100, config=config)
    for index in (0, 2):
        send_data(receiver, 0, 0, length=40 * defs.MTU, offset=index * defs.MTU)
    (message,) = receiver.inbound.values()
    assert passes(receiver, 1, 8) == [(1, 1), (3, 21)]
    # a pass starts at the end of the previous range even inside a run of missing packets
    message.grant = 28 * defs.MTU
    assert passes(receiver, 9, 16) == [(1, 1), (3, 21), (24, 4), (1, 1)]


def test_repeated_grant_may_precede_a_decision_in_flight():
    receiver = Endpoint(0, incarnation=0x100)
    receiver.record_alternatives = True
    length = 40 * defs.MTU
    for index in range(4):
        send_data(receiver, 1000, 0, length=length, offset=index * defs.MTU)
    (message,) = receiver.inbound.values()
    assert message.grant == 4 * defs.MTU + receiver.config.unsched_bytes and message.grant_priority == 3
    receiver.control_queue.clear()
    receiver.receive(Packet(data_header(0, length=length, probe=1)), 1000 + REPEAT_SLACK_CYCLES)
    (chosen,) = receiver.control_queue
    (other,) = receiver.answer_alternatives[id(chosen)]
    assert (chosen.type, chosen.offset, chosen.grant_priority) == (defs.GRANT, message.grant, 3)
    assert (other.type, other.code) == (defs.BUSY, defs.BUSY_WAITING)
    receiver.control_queue.clear()
    receiver.receive(Packet(data_header(0, length=length, probe=1)), 1001 + REPEAT_SLACK_CYCLES)
    assert id(receiver.control_queue[0]) not in receiver.answer_alternatives
    # the comparison takes either answer for a loose one, and each sent answer once
    expected = collections.Counter({("GRANT", 1): 1})
    loose = [(("GRANT", 2), ("BUSY", 2))]
    assert answer_errors(expected, collections.Counter({("GRANT", 1): 1, ("BUSY", 2): 1}), loose=loose) == []
    assert answer_errors(expected, collections.Counter({("GRANT", 1): 1, ("GRANT", 2): 1}), loose=loose) == []
    assert answer_errors(expected, collections.Counter({("GRANT", 1): 1}), loose=loose)


def test_tombstone_then_release_answers():
    config = Config(resend_timeout=2, resend_rounds=1, tombstone=5)
    receiver = Endpoint(0, incarnation=0x100, config=config)
    length = 3 * defs.MTU
    send_data(receiver, 0, 0, length=length)
    # the passes wait until the downlink has been quiet for DRAIN_TICKS, since nothing arrived below the
    # message's level
    passes(receiver, 1, 12)
    (message,) = receiver.inbound.values()
    assert message.tombstone_until is not None
    inside = message.tombstone_until - 1
    assert send_data(receiver, inside * receiver.config.tick_cycles, 0, length=length, offset=defs.MTU) == [
        ("ACK", defs.ACK_ABORTED)]
    passes(receiver, inside, message.tombstone_until + 1)
    assert not receiver.inbound
    later = message.tombstone_until + 10
    assert send_data(receiver, later * receiver.config.tick_cycles, 0, length=length, probe=1) == [("ACK", defs.ACK_OK)]


# incarnations


def test_ack_unknown_names_the_addressed_incarnation():
    receiver = Endpoint(0, incarnation=0x100)
    length = 5 * defs.MTU
    send_data(receiver, 0, 0, length=length)
    send_data(receiver, 0, 0, src_inc=0x102, length=length)
    assert len(receiver.inbound) == 2
    unknown = Header(type=defs.ACK, code=defs.ACK_UNKNOWN, priority=7, src_id=1, dst_id=0, src_inc=0x102,
                     dst_inc=0x100, msn=0, handle=0x45, msg_len=length, echo_inc=0x101)
    receiver.receive(Packet(unknown), 0)
    assert [key[2] for key in receiver.inbound] == [0x102]
    ends = [(v.status, v.src_inc) for v in receiver.verdicts if v.kind == defs.RXD_END]
    assert ends == [(defs.ST_PEER_ABORTED, 0x101)]
    # every descriptor names the incarnation of its message
    assert {(v.kind, v.src_inc) for v in receiver.verdicts} == {(defs.RXD_STORE, 0x101), (defs.RXD_STORE, 0x102),
                                                               (defs.RXD_END, 0x101)}


def test_receiver_check_answer_echoes_the_addressed_incarnation():
    sender = Endpoint(1, incarnation=0x202)
    grant = Header(type=defs.GRANT, priority=7, receiver=1, src_id=0, dst_id=1, src_inc=0x100, dst_inc=0x201, msn=4,
                   handle=0x45, msg_len=200000, offset=8 * defs.MTU)
    sender.receive(Packet(grant), 0)
    (answer,) = sender.control_queue
    assert (answer.type, answer.code, answer.receiver, answer.echo_inc, answer.attempt) == (
        defs.ACK, defs.ACK_UNKNOWN, 0, 0x201, 0)
    # an unknown handle under the own incarnation echoes the own incarnation
    sender.control_queue.clear()
    sender.receive(Packet(grant.copy(dst_inc=0x202)), 0)
    (answer,) = sender.control_queue
    assert answer.echo_inc == 0x202


# refusals


def refusal(message_header, code, attempt):
    return Header(type=defs.BUSY, code=code, priority=7, receiver=1, src_id=message_header.dst_id,
                  dst_id=message_header.src_id, src_inc=message_header.dst_inc, dst_inc=message_header.src_inc,
                  msn=message_header.msn, handle=message_header.handle, msg_len=message_header.msg_len,
                  attempt=attempt)


def started_sender(config=None):
    sender = Endpoint(1, incarnation=0x201, config=config or Config())
    sender.destinations[0].known_inc = 0x100
    sender.post(0, payload_for(1, 0, 3 * defs.MTU), cookie=0)
    first = sender.poll(0).header
    return sender, first


def data_attempts(sender):
    return [h.attempt for h in sender.sent_log if h.type == defs.DATA and h.offset == 0 and not h.probe]


def test_refusal_of_an_earlier_attempt_is_dropped():
    sender, first = started_sender()
    tick = sender.config.tick_cycles
    assert first.attempt == 0
    sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, 0)), 1)
    # during the backoff and after the restart the same refusal is dropped
    sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, 0)), 2)
    assert sender.counters["CTRL_DROPPED"] == 1
    now = (sender.config.backoff + 1) * tick
    restarted = sender.poll(now).header
    assert (restarted.offset, restarted.attempt) == (0, 1)
    sender.receive(Packet(refusal(first, defs.BUSY_WINDOW, 0)), now + 1)
    sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, 0)), now + 2)
    assert sender.counters["CTRL_DROPPED"] == 3
    (message,) = sender.outbound.values()
    assert message.backoff_until is None and message.sent == defs.MTU and message.attempt == 1
    # the refusal of the live attempt is taken
    sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, 1)), now + 3)
    assert message.backoff_until is not None and message.attempt == 2 and message.no_room_refusals == 2


def test_window_refusals_do_not_count_toward_the_limit():
    config = Config(busy_limit=3, backoff=1)
    sender, first = started_sender(config)
    tick = config.tick_cycles
    now = 0
    for attempt in range(2 * config.busy_limit):
        sender.receive(Packet(refusal(first, defs.BUSY_WINDOW, attempt)), now)
        now += (config.backoff + 1) * tick
        header = sender.poll(now).header
        assert (header.offset, header.attempt) == (0, attempt + 1)
    assert not sender.completions
    for attempt in range(2 * config.busy_limit, 3 * config.busy_limit):
        sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, attempt)), now)
        now += (config.backoff + 1) * tick
        sender.poll(now)
    (message,) = sender.outbound.values()
    assert message.final and not sender.completions
    assert data_attempts(sender) == list(range(3 * config.busy_limit))


def final_sender(config):
    # a message refused BUSY_LIMIT times, in its final state
    sender, first = started_sender(config)
    tick = config.tick_cycles
    now = 0
    for attempt in range(config.busy_limit):
        sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, attempt)), now)
        now += (config.backoff + 1) * tick
        packet = sender.poll(now)
        if attempt + 1 < config.busy_limit:
            assert (packet.header.offset, packet.header.probe, packet.header.attempt) == (0, 0, attempt + 1)
    (message,) = sender.outbound.values()
    return sender, first, message, now, packet


def answer_from_receiver(first, packet_type, **fields):
    return Header(type=packet_type, priority=7, receiver=1, src_id=0, dst_id=1, src_inc=0x100, dst_inc=0x201,
                  msn=first.msn, handle=first.handle, msg_len=first.msg_len, **fields)


def test_final_probe_answered_by_resend_ends_with_no_room():
    config = Config(busy_limit=3, backoff=2)
    sender, first, message, now, packet = final_sender(config)
    # no DATA in the final state, one PROBE after the backoff, carrying the new attempt
    assert message.final and message.attempt == 3 and message.no_room_refusals == 3
    assert packet.header.probe and packet.header.attempt == 3
    assert sender.poll(now + 1) is None and not sender.completions
    # a stateless answer to an earlier PROBE is handled as before and decides nothing
    resend = answer_from_receiver(first, defs.RESEND, code=defs.RESEND_UNSEEN, offset=0, length=first.msg_len)
    sender.receive(Packet(resend.copy(attempt=2)), now + 2)
    assert message.final and not sender.completions
    # a refusal of the final PROBE is taken, backs off and is followed by one more PROBE
    sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, 3)), now + 2)
    assert message.final and message.attempt == 4 and not sender.completions
    assert message.no_room_refusals == 3
    tick = config.tick_cycles
    later = now + (config.backoff + 1) * tick
    again = [sender.poll(step) for step in range(now + tick, later + 1, tick)]
    again = [packet.header for packet in again if packet is not None and packet.header.type == defs.DATA]
    assert [(h.probe, h.attempt) for h in again] == [(1, 4)]
    assert message.final and not sender.completions
    # the answer to the earlier final PROBE decides nothing now
    sender.receive(Packet(resend.copy(attempt=3)), later + 1)
    assert message.final and not sender.completions
    sender.control_queue.clear()
    sender.receive(Packet(resend.copy(attempt=4)), later + 2)
    (completion,) = sender.completions
    (abort,) = sender.control_queue
    assert completion.status == defs.ST_NO_ROOM and not sender.outbound
    assert (abort.type, abort.code, abort.receiver, abort.msn) == (defs.ACK, defs.ACK_ABORTED, 0, first.msn)


def test_final_probe_answer_needs_the_unseen_code():
    config = Config(busy_limit=3, backoff=2)
    sender, first, message, now, packet = final_sender(config)
    sender.control_queue.clear()
    # a plain RESEND of the final attempt finds nothing sent and is answered NOT_SENT for its whole range
    resend = answer_from_receiver(first, defs.RESEND, offset=0, length=first.msg_len, attempt=message.attempt)
    sender.receive(Packet(resend), now + 1)
    assert message.final and not sender.completions
    (answer,) = sender.control_queue
    assert (answer.type, answer.code, answer.offset, answer.length) == (defs.BUSY, defs.BUSY_NOT_SENT, 0,
                                                                        first.msg_len)
    # an UNSEEN answer of another attempt sends nothing
    sender.control_queue.clear()
    sender.receive(Packet(resend.copy(code=defs.RESEND_UNSEEN, attempt=message.attempt - 1)), now + 2)
    assert message.final and not sender.completions and not sender.control_queue
    sender.receive(Packet(resend.copy(code=defs.RESEND_UNSEEN)), now + 3)
    (completion,) = sender.completions
    assert completion.status == defs.ST_NO_ROOM


def stateless_resend(first, code, attempt=0):
    return Packet(answer_from_receiver(first, defs.RESEND, code=code, offset=0, length=defs.MTU, attempt=attempt))


def sent_after(sender, now, polls=4):
    first = len(sender.sent_log)
    for step in range(1, polls + 1):
        sender.poll(now + step)
    return sender.sent_log[first:]


def timer_probes(sender, message):
    now = (message.probe_due + 1) * sender.config.tick_cycles
    return now, [h for h in sent_after(sender, now) if h.probe]


def test_unseen_answer_puts_the_next_timer_probe_in_line():
    sender, first = started_sender()
    sent_after(sender, 0, 2)
    (message,) = sender.outbound.values()
    sender.receive(stateless_resend(first, defs.RESEND_UNSEEN), 10)
    assert message.in_line and not sent_after(sender, 10)
    now, (probe,) = timer_probes(sender, message)
    assert probe.priority == probe.grant_priority == first.priority == 5 and not message.in_line
    now, (probe,) = timer_probes(sender, message)
    assert probe.priority == 7
    # an answer of another attempt, or one that finds the message backing off, sets nothing
    sender.receive(stateless_resend(first, defs.RESEND_UNSEEN, attempt=3), now + 10)
    assert not message.in_line and not sent_after(sender, now + 10)
    sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, 0)), now + 20)
    sender.receive(stateless_resend(first, defs.RESEND_UNSEEN, attempt=1), now + 21)
    assert not message.in_line and message.backoff_until is not None


def test_lost_answer_sends_packet_0_again_and_advances_the_attempt():
    sender, first = started_sender()
    sent_after(sender, 0, 2)
    (message,) = sender.outbound.values()
    sender.receive(stateless_resend(first, defs.RESEND_UNSEEN), 10)
    lost = stateless_resend(first, defs.RESEND_LOST)
    sender.receive(lost, 20)
    assert message.attempt == 1 and message.sent == 3 * defs.MTU and not message.in_line
    again = [h for h in sent_after(sender, 20) if not h.probe]
    assert [(h.offset, h.attempt, h.retransmit) for h in again] == [(0, 1, 1)]
    # a second LOST of the old attempt, answering another PROBE in line, is stale
    sender.receive(lost, 30)
    assert message.attempt == 1 and not sent_after(sender, 30)


def test_final_probe_answered_lost_ends_with_no_room():
    config = Config(busy_limit=3, backoff=2)
    sender, first, message, now, packet = final_sender(config)
    sender.control_queue.clear()
    sender.receive(stateless_resend(first, defs.RESEND_LOST, attempt=message.attempt - 1), now + 1)
    assert message.final and not sender.completions and not sender.control_queue
    sender.receive(stateless_resend(first, defs.RESEND_LOST, attempt=message.attempt), now + 2)
    (completion,) = sender.completions
    assert completion.status == defs.ST_NO_ROOM


def test_probe_answer_code_follows_the_wire_priority():
    receiver = Endpoint(0, incarnation=0x100)
    for priority, field, code in ((7, 5, defs.RESEND_UNSEEN), (5, 5, defs.RESEND_LOST), (7, 7, defs.RESEND_LOST)):
        receiver.control_queue.clear()
        receiver.receive(Packet(data_header(9, length=3 * defs.MTU, probe=1, priority=priority, grant_priority=field,
                                            attempt=4)), 0)
        (answer,) = receiver.control_queue
        assert (answer.type, answer.code, answer.offset, answer.length, answer.attempt) == (
            defs.RESEND, code, 0, defs.MTU, 4)


def test_grant_pacing_reaches_the_end_for_every_register_value():
    length = 40_000
    for window, quantum in ((8192, 16384), (0, 16384), (2048, 16384), (6000, 16384), (4096, 0),
                            (4096, (1 << 21) - 1), ((1 << 21) - 1, 4096)):
        config = Config(unsched_bytes=8192, grant_window=window, grant_quantum=quantum)
        receiver = Endpoint(0, incarnation=0x100, config=config)
        payload = payload_for(1, 0, length)
        grants = []
        offset = 0
        while offset < length:
            chunk = payload[offset:offset + defs.MTU]
            receiver.control_queue.clear()
            receiver.receive(Packet(data_header(0, length=length, offset=offset), chunk), 0)
            grants += [a.offset for a in receiver.control_queue if a.type == defs.GRANT]
            offset += defs.MTU
            assert offset >= length or offset < max([config.unsched_bytes] + grants), (window, quantum, grants)
        assert grants and grants[-1] == length and grants == sorted(grants), (window, quantum, grants)
        assert receiver.deliveries and receiver.deliveries[0].payload == payload


def test_final_state_left_when_the_receiver_holds_the_message():
    config = Config(busy_limit=2, backoff=2)
    for answer in (answer_from_receiver(first_header := started_sender(config)[1], defs.GRANT, offset=3 * defs.MTU,
                                        grant_priority=2),
                   answer_from_receiver(first_header, defs.BUSY, code=defs.BUSY_WAITING)):
        sender, first, message, now, packet = final_sender(config)
        sender.receive(Packet(answer), now + 1)
        assert not message.final and message.no_room_refusals == 2
        header = sender.poll(now + 2).header
        assert (header.type, header.offset, header.probe, header.attempt) == (defs.DATA, 0, 0, 2)
        # the count stays at the limit, so the next NO_ROOM taken goes to the final state again
        sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, 2)), now + 3)
        assert message.final and message.attempt == 3 and not sender.completions


def test_final_state_gives_up_after_the_last_answer():
    config = Config(busy_limit=1, backoff=2, probe_timeout=5, probe_limit=3)
    sender, first, message, now, packet = final_sender(config)
    tick = config.tick_cycles
    probes = [now // tick] if packet.header.probe else []
    end = None
    for step in range(now // tick + 1, 40):
        packet = sender.poll(step * tick)
        if packet is not None and packet.header.probe:
            probes.append(step)
        if sender.completions and end is None:
            end = step
    (completion,) = sender.completions
    # The refusal at tick 0 counts as an answer at the end of its backoff (tick 2). The backoff is first
    # seen at tick 3, where the probe timer starts, so the give-up (15 ticks) falls at the expiry at tick 18.
    assert probes == [3, 8, 13] and completion.status == defs.ST_TIMEOUT
    assert end == 18
    assert [h.code for h in sender.sent_log if h.type == defs.ACK] == [defs.ACK_ABORTED]


def run_by_tick(config, answers, steps):
    """Runs a started sender a tick at a time, handing it the answers listed for each tick, and gives the
    headers it sent with their ticks and the tick of its completion."""
    sender, first = started_sender(config)
    (message,) = sender.outbound.values()
    tick = config.tick_cycles
    sent = [(0, first)]
    for step in range(1, steps):
        for answer in answers.get(step, ()):
            sender.receive(Packet(answer(first, message)), step * tick)
        sent += [(step, packet.header) for packet in flush(sender, step * tick)]
        if sender.completions:
            return sent, step, sender
    return sent, None, sender


def no_room(first, message):
    return refusal(first, defs.BUSY_NO_ROOM, message.attempt)


def window(first, message):
    return refusal(first, defs.BUSY_WINDOW, message.attempt)


def grant(first, message):
    return answer_from_receiver(first, defs.GRANT, offset=first.msg_len, grant_priority=2)


def busy_waiting(first, message):
    return answer_from_receiver(first, defs.BUSY, code=defs.BUSY_WAITING)


def message_headers(sent, first):
    return [(step, h) for step, h in sent if h.type == defs.DATA and h.msn == first.msn]


def test_give_up_counts_from_the_end_of_a_long_backoff():
    # a backoff far above PROBE_TIMEOUT, alone and with an answer one tick into it
    config = Config(backoff=106, probe_timeout=15, probe_limit=8)
    restart = 5 + config.backoff
    for answer in (None, grant, busy_waiting):
        answers = {5: [no_room]}
        if answer is not None:
            answers[6] = [answer]
        sent, end, sender = run_by_tick(config, answers, 400)
        first = sent[0][1]
        headers = message_headers(sent, first)
        assert [step for step, h in headers if 5 < step < restart] == [], "sent during the backoff"
        resumed = [(h.offset, h.probe, h.attempt) for step, h in headers if step == restart]
        assert resumed[0] == (0, 0, 1), resumed
        probes = [step for step, h in headers if h.probe and step > 5]
        assert probes == list(range(restart + config.probe_timeout, restart + config.give_up, config.probe_timeout))
        assert end == 5 + config.backoff + config.give_up, (answer, end)
        assert sender.completions[0].status == defs.ST_TIMEOUT
        assert [h.code for step, h in sent if h.type == defs.ACK] == [defs.ACK_ABORTED]


def test_final_backoff_left_by_an_answer_restarts_at_its_end():
    config = Config(busy_limit=1, backoff=20, probe_timeout=15, probe_limit=8)
    restart = 5 + config.backoff
    for answer in (grant, busy_waiting):
        sent, end, sender = run_by_tick(config, {5: [no_room], 6: [answer]}, 400)
        first = sent[0][1]
        headers = message_headers(sent, first)
        assert [step for step, h in headers if 5 < step < restart] == [], "sent during the backoff"
        resumed = [(h.offset, h.probe, h.attempt) for step, h in headers if step == restart]
        assert resumed == [(offset, 0, 1) for offset in range(0, first.msg_len, defs.MTU)], resumed
        # out of the final state, so no final PROBE, and the give-up counts from the end of the backoff
        probes = [step for step, h in headers if h.probe and step > 5]
        assert probes == list(range(restart + config.probe_timeout, restart + config.give_up, config.probe_timeout))
        assert end == restart + config.give_up and sender.completions[0].status == defs.ST_TIMEOUT


def test_window_refusal_out_of_the_final_state_does_not_return_to_it():
    config = Config(busy_limit=1, backoff=2)
    answers = {1: [no_room], 4: [grant], 5: [window], 8: [no_room]}
    sent, end, sender = run_by_tick(config, answers, 12)
    first = sent[0][1]
    heads = [(step, h.probe, h.attempt) for step, h in message_headers(sent, first) if h.offset == 0]
    # final PROBE at 3, restart at 4 on the GRANT, DATA after the WINDOW backoff at 7, final PROBE at 10
    assert heads == [(0, 0, 0), (3, 1, 1), (4, 0, 1), (7, 0, 2), (10, 1, 3)], heads
    (message,) = sender.outbound.values()
    assert message.final and message.no_room_refusals == 1 and end is None


def flush(endpoint, now):
    sent = []
    while (packet := endpoint.poll(now)) is not None:
        sent.append(packet)
    return sent


def hand_over(endpoint, packets, now):
    for packet in packets:
        endpoint.receive(packet, now)


def test_duplicate_first_packet_at_the_last_refusal_gives_matching_outcomes():
    # packet 0 of the BUSY_LIMIT-th attempt is duplicated, one copy is refused and the other allocates
    for second_lost in (False, True):
        config = Config(busy_limit=2, backoff=2, inbound_limit=1)
        tick = config.tick_cycles
        receiver = Endpoint(0, incarnation=0x100, config=config)
        sender = Endpoint(1, incarnation=0x201, config=config)
        sender.destinations[0].known_inc = 0x100
        send_data(receiver, 0, 0, src_id=2, length=3 * defs.MTU)
        payload = payload_for(1, 0, 2 * defs.MTU)
        sender.post(0, payload, cookie=0)

        hand_over(receiver, flush(sender, 0), 0)
        hand_over(sender, flush(receiver, 0), 0)
        now = (config.backoff + 1) * tick
        first, second = flush(sender, now)
        assert (first.header.attempt, second.header.offset) == (1, defs.MTU)
        copy = Packet(first.header.copy(), first.payload, duplicate=True)

        hand_over(receiver, [first], now)
        receiver.receive(Packet(abort_header(0).copy(src_id=2)), now)
        hand_over(receiver, [copy] if second_lost else [copy, second], now)
        answers = flush(receiver, now)
        assert answers[0].header.code == defs.BUSY_NO_ROOM and answers[0].header.attempt == 1
        hand_over(sender, answers, now)

        for step in range(now // tick + 1, now // tick + 40):
            hand_over(receiver, flush(sender, step * tick), step * tick)
            hand_over(sender, flush(receiver, step * tick), step * tick)
        (completion,) = sender.completions
        delivered = [d.payload for d in receiver.deliveries if d.src_id == 1]
        assert completion.status == defs.ST_OK and delivered == [payload], (second_lost, completion.describe())
        # without the second packet the final PROBE finds the slot, and the message starts again
        final_probes = [h.attempt for h in sender.sent_log if h.type == defs.DATA and h.probe]
        assert final_probes == ([2] if second_lost else [])


def test_final_state_takes_no_resend_of_a_slot_after_the_attempt_wraps():
    # the receiver's own RESENDs carry attempt 0, which a final attempt would reach after 256 refusals if it
    # wrapped to 0 rather than to 1
    config = Config(busy_limit=2, backoff=1)
    sender, first = started_sender(config)
    tick = config.tick_cycles
    now = 0
    for attempt in range(256):
        code = defs.BUSY_WINDOW if attempt < 254 else defs.BUSY_NO_ROOM
        sender.receive(Packet(refusal(first, code, attempt)), now)
        now += (config.backoff + 1) * tick
        sender.poll(now)
    (message,) = sender.outbound.values()
    assert message.final and message.attempt == 1
    resend = answer_from_receiver(first, defs.RESEND, offset=defs.MTU, length=defs.MTU)
    sender.receive(Packet(resend), now + 1)
    assert not sender.completions, sender.completions[0].describe()


def test_refusals_echo_the_attempt():
    receiver = Endpoint(0, incarnation=0x100, config=Config(inbound_limit=0))
    receiver.receive(Packet(data_header(7, length=3 * defs.MTU, attempt=9), payload_for(1, 7, defs.MTU)), 0)
    receiver.receive(Packet(data_header(defs.WINDOW + 1, attempt=4), payload_for(1, 0, 100)), 0)
    answers = [(a.code, a.attempt) for a in receiver.control_queue]
    assert answers == [(defs.BUSY_NO_ROOM, 9), (defs.BUSY_WINDOW, 4)]


# sender probes and timers


def test_held_back_message_is_probed():
    # a message that holds an MSN but is held back by sender SRPT behind smaller ones is probed like a blocked one
    config = Config(unsched_bytes=8192)
    sender = Endpoint(1, incarnation=0x201, config=config)
    sender.destinations[0].known_inc = 0x100
    sender.post(0, payload_for(1, 0, 3 * defs.MTU), cookie=0)
    sender.poll(0)
    for cookie in range(1, 1000):
        sender.post(0, payload_for(1, cookie, 256), cookie=cookie)
    tick = config.tick_cycles
    probes = []
    # one 256-byte packet every four cycles, about the line rate
    for cycle in range(4, (config.probe_timeout + 2) * tick, 4):
        header = sender.poll(cycle).header
        if header.msg_len == 3 * defs.MTU:
            assert header.probe, header.describe()
            probes.append(cycle // tick)
    assert probes and probes[0] <= config.probe_timeout + 1


def test_probe_and_give_up_run_from_the_last_answer():
    config = Config()
    tick = config.tick_cycles
    assert config.give_up == 120

    def run(answers):
        sender = Endpoint(1, incarnation=0x201, config=config)
        sender.destinations[0].known_inc = 0x100
        sender.post(0, payload_for(1, 0, 40 * defs.MTU), cookie=0)
        first = sender.poll(0).header
        probes = []
        for step in range(1, 400):
            if step in answers:
                sender.receive(Packet(answers[step](first)), step * tick)
            packet = sender.poll(step * tick)
            if packet is not None and packet.header.probe:
                probes.append(step)
            if sender.completions:
                return probes, step, sender
        return probes, None, sender

    # packets sent do not restart the probe timer: the message still sends its unscheduled bytes at tick 15
    probes, end, sender = run({})
    assert probes == list(range(15, 120, 15)) and end == 120
    assert sender.completions[0].status == defs.ST_TIMEOUT
    data_ticks = [tick for tick, h in enumerate(sender.sent_log) if h.type == defs.DATA and not h.probe]
    assert len(data_ticks) == 24 and data_ticks[-1] > probes[0]

    # an answer taken restarts both
    waiting = {50: lambda first: answer_from_receiver(first, defs.BUSY, code=defs.BUSY_WAITING)}
    probes, end, _ = run(waiting)
    assert probes == [15, 30, 45, 65, 80, 95, 110, 125, 140, 155] and end == 170

    # a refusal of another attempt and control that fails the slot check are not answers
    ignored = {50: lambda first: refusal(first, defs.BUSY_NO_ROOM, 1),
               60: lambda first: answer_from_receiver(first, defs.BUSY, code=defs.BUSY_WAITING).copy(msn=first.msn + 1)}
    probes, end, _ = run(ignored)
    assert end == 120


def queued_probe_run(backlog_length, answers=None):
    """A 100-byte message whose PROBEs wait behind a backlog of other headers, polled once a tick. Gives the ticks
    its PROBEs left, the tick it ended, its status and the sender."""
    config = Config()
    tick = config.tick_cycles
    sender = Endpoint(1, incarnation=0x201, config=config)
    sender.destinations[0].known_inc = 0x100
    sender.post(0, payload_for(1, 0, 100), cookie=0)
    first = sender.poll(0).header
    backlog = first.copy(type=defs.ACK, code=defs.ACK_OK, receiver=1, dst_id=9, length=0)
    sender.control_queue.extend(backlog for _ in range(backlog_length))
    probes = []
    for step in range(1, 600):
        for answer in (answers or {}).get(step, ()):
            sender.receive(Packet(answer(first)), step * tick)
        if sender.completions:
            return probes, step, sender.completions[0].status, sender
        packet = sender.poll(step * tick)
        if packet is not None and packet.header.probe:
            probes.append(step)
        if sender.completions:
            return probes, step, sender.completions[0].status, sender
    return probes, None, None, sender


def waiting_answer(first):
    return answer_from_receiver(first, defs.BUSY, code=defs.BUSY_WAITING)


def sent_aborts(sender):
    return [h for h in sender.sent_log if h.type == defs.ACK and h.code == defs.ACK_ABORTED]


def test_give_up_put_off_once_while_a_probe_is_queued():
    assert Config().give_up == 120
    # The expiry at tick 30 finds the first PROBE queued for less than an interval and sends a second one, and
    # later expiries send none while it waits. The give-up due at tick 120 is put off to 240, and after the two
    # PROBEs left at ticks 201 and 202 the expiries send PROBEs again.
    assert queued_probe_run(200)[:3] == ([201, 202, 210, 225], 240, defs.ST_TIMEOUT)
    # a backlog past the deferral holds nothing back a second time
    probes, end, status, sender = queued_probe_run(400)
    assert (probes, end, status) == ([], 240, defs.ST_TIMEOUT)
    assert len(sent_aborts(sender)) == 0 and sender.control_queue[-1].code == defs.ACK_ABORTED


def test_answer_grants_another_deferral():
    # the BUSY WAITING at tick 230 lies before the limit of 240, so it moves the answer tick and clears the
    # deferral, and the give-up due at 350 is put off again to 470
    probes, end, status, _ = queued_probe_run(400, {230: [waiting_answer]})
    assert (probes, end, status) == ([401, 402, 410, 425, 440, 455], 470, defs.ST_TIMEOUT)


def test_answer_at_the_limit_after_a_deferral_is_dropped():
    # deferred at 120, so the limit is 240
    probes, end, status, sender = queued_probe_run(400, {240: [waiting_answer]})
    assert (probes, end, status) == ([], 240, defs.ST_TIMEOUT)
    assert sender.counters["CTRL_DROPPED"] == 1
    # one tick earlier it counts, and the PROBEs still held at 359 put the give-up off once more, to 479
    probes, end, status, sender = queued_probe_run(400, {239: [waiting_answer]})
    assert sender.counters["CTRL_DROPPED"] == 0 and end == 479


def ack(first, code, **changes):
    return answer_from_receiver(first, defs.ACK, code=code).copy(**changes)


def test_ack_ok_after_the_give_up_finds_no_message():
    # the ACK OK of tick 239 is taken, and one at tick 241 comes after the give-up of tick 240
    probes, end, seen, sender = queued_probe_run(400, {239: [lambda first: ack(first, defs.ACK_OK)]})
    assert (end, seen) == (239, defs.ST_OK)
    (completion,) = sender.completions
    assert completion.peer_inc == 0x100 and completion.msn == 0
    assert not sent_aborts(sender) and not any(h.code == defs.ACK_ABORTED for h in sender.control_queue)
    probes, end, seen, sender = queued_probe_run(400, {241: [lambda first: ack(first, defs.ACK_OK)]})
    assert (end, seen) == (240, defs.ST_TIMEOUT) and len(sender.completions) == 1


def late_sender(length=40 * defs.MTU):
    # a message whose probe expiry is held back past its limit, as by a late timer wheel
    config = Config()
    sender = Endpoint(1, incarnation=0x201, config=config)
    sender.destinations[0].known_inc = 0x100
    sender.post(0, payload_for(1, 0, length), cookie=0)
    first = sender.poll(0).header
    (message,) = sender.outbound.values()
    message.probe_due = 300
    return sender, first, message, config.tick_cycles


def test_answers_past_the_limit_count_for_nothing():
    # no deferral, so the limit lies two give-up times after the MSN was assigned at tick 0
    limit = 2 * Config().give_up
    answers = {
        "GRANT": lambda first: answer_from_receiver(first, defs.GRANT, offset=first.msg_len, grant_priority=2),
        "RESEND": lambda first: answer_from_receiver(first, defs.RESEND, offset=0, length=defs.MTU),
        "RESEND UNSEEN": lambda first: answer_from_receiver(first, defs.RESEND, code=defs.RESEND_UNSEEN, offset=0,
                                                            length=defs.MTU),
        "BUSY WAITING": waiting_answer,
        "NO_ROOM": lambda first: refusal(first, defs.BUSY_NO_ROOM, 0),
        "WINDOW": lambda first: refusal(first, defs.BUSY_WINDOW, 0),
    }
    for name, answer in answers.items():
        for step, counts in ((limit - 1, True), (limit, False)):
            sender, first, message, tick = late_sender()
            sender.receive(Packet(answer(first)), step * tick)
            taken = message.answer_tick != 0 or message.backoff_until is not None
            assert taken == counts and sender.counters["CTRL_DROPPED"] == (0 if counts else 1), (name, step)
            if not counts:
                flush(sender, 300 * tick)
                (completion,) = sender.completions
                assert completion.status == defs.ST_TIMEOUT and len(sent_aborts(sender)) == 1, name


def test_first_contact_restart_past_the_limit_is_dropped():
    sender = Endpoint(1, incarnation=0x201, config=Config())
    sender.post(0, payload_for(1, 0, 3 * defs.MTU), cookie=0)
    first = sender.poll(0).header
    (message,) = sender.outbound.values()
    message.probe_due = 300
    tick = sender.config.tick_cycles
    sender.receive(Packet(ack(first, defs.ACK_UNKNOWN).copy(src_inc=0x100, dst_inc=0x201)), 240 * tick)
    assert message.msn == 0 and sender.counters["CTRL_DROPPED"] == 1
    assert sender.destinations[0].known_inc == 0


def test_answers_that_end_the_message_act_past_the_limit():
    ends = {
        defs.ST_PEER_ABORTED: lambda first: ack(first, defs.ACK_ABORTED),
        defs.ST_PEER_RESET: lambda first: ack(first, defs.ACK_UNKNOWN, src_inc=0x101),
        defs.ST_OK: lambda first: ack(first, defs.ACK_OK),
    }
    for status, answer in ends.items():
        sender, first, message, tick = late_sender()
        sender.receive(Packet(answer(first)), 240 * tick)
        (completion,) = sender.completions
        assert completion.status == status and not sent_aborts(sender)


def test_nothing_is_sent_past_the_limit():
    sender, first, message, tick = late_sender()
    packet = sender.poll(239 * tick)
    assert packet.header.type == defs.DATA and packet.header.offset == defs.MTU
    sender.resend_queue.append((message.slot, message.generation, 0, 0))
    assert sender.poll(240 * tick) is None and not sender.resend_queue and message.sent == 2 * defs.MTU
    # the late expiry gives the message up at once, with no PROBE
    sent = flush(sender, 300 * tick)
    assert [(p.header.type, p.header.code) for p in sent] == [(defs.ACK, defs.ACK_ABORTED)]
    assert sender.completions[0].status == defs.ST_TIMEOUT


def test_deferral_cleared_by_a_restart_and_packet_0():
    config = Config(backoff=2)
    sender, first = started_sender(config)
    (message,) = sender.outbound.values()
    message.deferred = True
    sender.receive(Packet(refusal(first, defs.BUSY_NO_ROOM, 0)), 1)
    assert not message.deferred
    message.deferred = True
    flush(sender, (config.backoff + 1) * config.tick_cycles)
    assert message.sent > 0 and not message.deferred

    # first contact: the ACK UNKNOWN restarts the message, which takes a new MSN at its next packet 0
    sender = Endpoint(1, incarnation=0x201, config=config)
    sender.post(0, payload_for(1, 0, 100), cookie=0)
    first = sender.poll(0).header
    (message,) = sender.outbound.values()
    message.deferred = True
    sender.receive(Packet(ack(first, defs.ACK_UNKNOWN).copy(src_inc=0x100, dst_inc=0x201)), 1)
    assert message.msn is None and not message.deferred


def test_give_up_saturates():
    config = Config(probe_timeout=250, probe_limit=255)
    assert config.give_up == 1 << 15
    sent, end, sender = run_by_tick(config, {}, 34000)
    first = sent[0][1]
    probes = [step for step, h in message_headers(sent, first) if h.probe]
    # the first expiry at or past 2^15 ticks
    assert probes == list(range(250, 33000, 250)) and end == 33000
    assert sender.completions[0].status == defs.ST_TIMEOUT


def test_resend_timeout_default():
    assert Config().resend_timeout == 100


def test_timer_registers_hold_15_bits():
    config = Config()
    assert (config.hole_timeout, config.tombstone) == (384, 368)
    assert (RESET_VALUES["HOLE_TIMEOUT"], RESET_VALUES["TOMBSTONE"]) == (384, 368)
    names = ("resend_timeout", "probe_timeout", "backoff", "tombstone", "hole_timeout")
    written = Config(**dict.fromkeys(names, 0xFFFF))
    assert all(getattr(written, name) == 0x7FFF for name in names)
    # the defaults keep the timer order with the wheel's lateness of 91 ticks, a 10-tick round trip and the
    # deferral by held packets
    order = 2 * config.give_up + config.probe_timeout + 91 + 10
    assert order < config.tombstone
    assert config.backoff + order < config.hole_timeout
    assert config.backoff + order < config.resend_timeout + config.tombstone


# incast through a strict-priority downlink, as the loss tests drive the engine


class TailDrop:
    def __init__(self, every):
        self.every = every
        self.count = 0
        self.dropped = set()

    def __call__(self, packet):
        header = packet.header
        if header.type != defs.DATA or header.probe or header.retransmit or header.offset + header.length != header.msg_len:
            return False
        key = (header.src_id, header.msn)
        if key in self.dropped:
            return False
        self.count += 1
        if self.count % self.every:
            return False
        self.dropped.add(key)
        return True


def incast(seed, load, messages=112, drop_rate=0.0, duplicate_rate=0.0, tail_drop=False):
    receiver = Endpoint(42, incarnation=0x0A01)
    peers = {peer_id: Endpoint(peer_id, incarnation=0x200 + peer_id) for peer_id in range(1, 17)}
    for peer in peers.values():
        peer.destinations[receiver.endpoint_id].known_inc = receiver.incarnation
    fabric = Fabric(seed, delay=300, jitter=200, drop_rate=drop_rate, duplicate_rate=duplicate_rate,
                    drop_filter=TailDrop(8) if tail_drop else None)
    downlink = Downlink()
    rng = random.Random(seed)
    arrivals = []
    time = 0.0
    for _ in range(messages):
        length = draw_size(rng, INCAST_MIX)
        arrivals.append((int(time), 1 + rng.randrange(len(peers)), length))
        time += (length + 64 * -(-length // defs.MTU)) / (load * LINE_BYTES_PER_CYCLE)
    arrivals.reverse()
    link_free = dict.fromkeys(peers, 0)
    posted = []
    cycle = 0
    while arrivals or not fabric.empty() or not downlink.empty() or any(p.outbound or p.control_queue
                                                                           for p in peers.values()):
        assert cycle < 5_000_000, "incast did not drain"
        while arrivals and arrivals[-1][0] <= cycle:
            _, peer_id, length = arrivals.pop()
            payload = payload_for(peer_id, len(posted), length)
            peers[peer_id].post(receiver.endpoint_id, payload, cookie=len(posted))
            posted.append((peer_id, receiver.endpoint_id, len(posted), payload))
        for packet in fabric.deliver(cycle):
            if packet.header.dst_id == receiver.endpoint_id:
                downlink.push(packet, cycle)
            else:
                peers[packet.header.dst_id].receive(packet, cycle)
        for packet in downlink.step(cycle):
            receiver.receive(packet, cycle)
        packet = receiver.poll(cycle)
        if packet is not None:
            fabric.send(packet, cycle)
        for peer_id, peer in peers.items():
            if link_free[peer_id] <= cycle:
                packet = peer.poll(cycle)
                if packet is not None:
                    fabric.send(packet, cycle)
                    link_free[peer_id] = cycle + wire_cycles(packet, LINK_BYTES_PER_CYCLE)
        cycle += 1
    check_outcome([receiver] + list(peers.values()), posted)
    retransmitted = sum(h.length for p in peers.values() for h in p.sent_log if h.type == defs.DATA and h.retransmit)
    return retransmitted, fabric.stats["dropped_bytes"]


def test_incast_retransmits_nothing_without_loss():
    assert incast(1101, 1.0) == (0, 0)


def test_incast_with_loss_meets_retransmission_bound():
    for seed, load in ((1301, 1.0), (1302, 0.9)):
        retransmitted, dropped = incast(seed, load, drop_rate=0.01, duplicate_rate=0.01, tail_drop=True)
        print(f"model incast seed {seed} load {load}: retransmitted {retransmitted} bytes, dropped {dropped}")
        assert dropped and retransmitted <= 1.25 * dropped, (seed, retransmitted, dropped)


if __name__ == "__main__":
    for name, function in list(globals().items()):
        if name.startswith("test_"):
            function()
            print(f"{name}: pass")
