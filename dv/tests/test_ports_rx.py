import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.downlink import Downlink
from env.grant_monitor import GrantMonitor
from env.neighbours import TIMER_ANSWERS
from env.testbench import Testbench, WatchdogError
from env.traffic import payload_for
from model import Config, defs
from model.wire import Header, Packet
from tests.test_incast import assert_clean, finish_directed, grant_errors, learn_engine, resend_errors, \
    retransmission_figures, start_directed
from tests.test_loss import accepted, finish_headers, offer, settle
from tests.test_recovery import copies_by_message, early_probes_by_message

warnings.filterwarnings("ignore", category=DeprecationWarning)

WHOLE_MESSAGE_UNSCHEDULED = 1 << 20
# a local id outside every peer range of these tests
PORTS_LOCAL_ID = 1000
# requirements, throughput target: one DATA header each way every 2.73 cycles at 256 bytes
RATE_TARGET = 1 / 2.73


def peer_data(tb, src_id, src_inc, msn, msg_len, offset=0):
    header = Header(type=defs.DATA, priority=5, src_id=src_id, dst_id=tb.local_id, src_inc=src_inc,
                    dst_inc=tb.incarnation, msn=msn, handle=0x40 + msn % 64, msg_len=msg_len, offset=offset,
                    length=min(defs.MTU, msg_len - offset))
    payload = payload_for(src_id, msn, msg_len)[offset:offset + header.length]
    return Packet(header, payload)


def engine_headers(tb, packet_type, code=None, since=0):
    return [h for cycle, h in tb.tx.log
            if cycle >= since and h.type == packet_type and (code is None or h.code == code)]


def verdicts_for(tb, packets):
    # STORE names the offset and DROP does not
    seen = set()
    for descriptor in tb.rx.verdict_log:
        if descriptor.kind == defs.RXD_STORE:
            seen.add((descriptor.src_id, descriptor.msn, descriptor.offset, descriptor.kind))
        elif descriptor.kind == defs.RXD_DROP:
            seen.add((descriptor.src_id, descriptor.msn, None, descriptor.kind))
    stored = sum(1 for p in packets if (p.header.src_id, p.header.msn, p.header.offset, defs.RXD_STORE) in seen)
    dropped = sum(1 for p in packets if (p.header.src_id, p.header.msn, None, defs.RXD_DROP) in seen)
    return stored, dropped


# BUSY_SENT counts every BUSY the receiver sends


@cocotb.test()
async def test_busy_sent(dut):
    # one message waits for its second packet and is probed three times, a second one finds the table full, and
    # a single-packet message lies past the window end
    registers = {"UNSCHED_BYTES": WHOLE_MESSAGE_UNSCHEDULED, "INBOUND_LIMIT": 1}
    tb, monitor = await start_directed(dut, seed=7101, peer_count=1, registers=registers)
    two = 2 * defs.MTU
    first = {"type": "DATA", "src": 0, "msn": 0, "msg_len": two}
    offer(tb, [first, {"type": "DATA", "src": 0, "msn": 1, "msg_len": two}])
    await accepted(tb)
    for _ in range(3):
        await ClockCycles(dut.clk, 200)
        offer(tb, [dict(first, probe=1)])
        await accepted(tb)
    offer(tb, [{"type": "DATA", "src": 0, "msn": defs.WINDOW + 10, "msg_len": 100}, dict(first, offset=defs.MTU)])
    await accepted(tb)
    cycles = await settle(tb)

    errors = []
    codes = collections.Counter(h.code for h in engine_headers(tb, defs.BUSY) if h.receiver)
    expected_codes = {defs.BUSY_NO_ROOM: 1, defs.BUSY_WAITING: 3, defs.BUSY_WINDOW: 1}
    if dict(codes) != expected_codes:
        errors.append(f"BUSY sent by code {dict(codes)}, expected {expected_codes}")
    busy_sent = await tb.host.read("BUSY_SENT")
    expected = sum(expected_codes.values())
    if busy_sent != expected or tb.shadow.counters["BUSY_SENT"] != expected:
        errors.append(f"BUSY_SENT = {busy_sent}, model {tb.shadow.counters['BUSY_SENT']}, expected {expected} "
                      f"(NO_ROOM, WAITING and WINDOW)")
    await finish_headers(tb, "BUSY_SENT", cycles, errors)


# lookup: every message allocated while slots are free


async def start_ports(dut, seed, peer_count, registers=None, ready_percent=85, axi_ready_percent=80, delay=200,
                      jitter=200, config=None, downlink=False):
    tb = Testbench(dut, seed=seed, peer_count=peer_count, ready_percent=ready_percent,
                   axi_ready_percent=axi_ready_percent, delay=delay, jitter=jitter, watchdog_cycles=60000,
                   config=config)
    tb.local_id = PORTS_LOCAL_ID
    if downlink:
        tb.downlink = Downlink()
    monitor = GrantMonitor(dut)
    await tb.start(registers=registers)
    if monitor.available():
        cocotb.start_soon(monitor.run(lambda: tb.cycle))
    learn_engine(tb)
    return tb, monitor


async def lookup_set(dut, seed, peers, msns):
    # Peers 0 up to peers - 1 each send packet 0 of two-packet messages with MSNs from 0, all of them before any
    # second packet, so every message holds a slot and a lookup entry at once. The answers go nowhere.
    tb, monitor = await start_ports(dut, seed, peer_count=0, registers={"UNSCHED_BYTES": WHOLE_MESSAGE_UNSCHEDULED})
    tb.fabric.drop_filter = lambda packet: packet.header.src_id == tb.local_id
    length = 2 * defs.MTU
    incarnation = {peer: 0x0300 + peer for peer in range(peers)}
    firsts = [peer_data(tb, peer, incarnation[peer], msn, length) for msn in range(msns) for peer in range(peers)]
    for packet in firsts:
        tb.rx.push(packet)
    await accepted(tb)
    await ClockCycles(dut.clk, 600)

    errors = []
    refused = engine_headers(tb, defs.BUSY, defs.BUSY_NO_ROOM)
    stored, dropped = verdicts_for(tb, firsts)
    figures = f"{peers} peers x {msns} MSNs: {stored} of {len(firsts)} first packets stored, {dropped} dropped, " \
              f"{len(refused)} BUSY NO_ROOM"
    tb.log.info(figures)
    if refused or stored != len(firsts):
        errors.append(f"{figures}, expected every message allocated (1,024 slots, none live before)")

    seconds = [peer_data(tb, p.header.src_id, p.header.src_inc, p.header.msn, length, offset=defs.MTU) for p in firsts]
    for packet in seconds:
        tb.rx.push(packet)
    await accepted(tb)
    cycles = await settle(tb)
    delivered = collections.Counter((src, msn) for src, msn, payload, _ in tb.rx.delivered
                                    if payload == payload_for(src, msn, length))
    whole = sum(1 for p in firsts if delivered[(p.header.src_id, p.header.msn)] == 1)
    if whole != len(firsts):
        errors.append(f"{whole} of {len(firsts)} messages delivered once and byte-exact")
    await finish_headers(tb, f"lookup of {peers} x {msns}", cycles, errors)


@cocotb.test()
async def test_lookup_16x8(dut):
    await lookup_set(dut, seed=7201, peers=16, msns=8)


@cocotb.test()
async def test_lookup_16x64(dut):
    await lookup_set(dut, seed=7202, peers=16, msns=64)


@cocotb.test()
async def test_lookup_32x32(dut):
    await lookup_set(dut, seed=7203, peers=32, msns=32)


@cocotb.test()
async def test_lookup_64x16(dut):
    await lookup_set(dut, seed=7204, peers=64, msns=16)


# receive input rate


class InputWatch:
    """Counts the cycles in which a header is offered and the input is not ready."""

    def __init__(self, tb):
        self.tb = tb
        self.offered = 0
        self.refused = 0
        tb.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        dut = self.tb.dut
        if str(dut.s_axis_rx_hdr_tvalid.value) == "1":
            self.offered += 1
            self.refused += str(dut.s_axis_rx_hdr_tready.value) != "1"


@cocotb.test()
async def test_input_rate_a(dut):
    # 800 DATA headers of 16-packet messages from ten peers, interleaved, with every output always ready
    peers, rounds, packets = 10, 5, 16
    length = packets * defs.MTU
    tb, monitor = await start_ports(dut, seed=7301, peer_count=0, ready_percent=100, axi_ready_percent=100,
                                    registers={"UNSCHED_BYTES": WHOLE_MESSAGE_UNSCHEDULED})
    tb.fabric.drop_filter = lambda packet: packet.header.src_id == tb.local_id
    stream = [peer_data(tb, peer, 0x0300 + peer, msn, length, offset=index * defs.MTU)
              for msn in range(rounds) for index in range(packets) for peer in range(peers)]
    watch = InputWatch(tb)
    for packet in stream:
        tb.rx.push(packet)
    await accepted(tb)
    cycles = await settle(tb)

    cycles_taken = [cycle for cycle, h in tb.rx.accept_log]
    span = cycles_taken[-1] - cycles_taken[0] + 1
    rate = len(stream) / span
    # the classifier takes the release of a delivered message's slot ahead of headers
    messages = peers * rounds
    floor = len(stream) / (len(stream) + messages)
    figures = (f"{len(stream)} DATA headers taken in {span} cycles, {rate:.3f} a cycle, input not ready in "
               f"{watch.refused} of {watch.offered} offered cycles; expected at least {floor:.3f} (one a cycle, less "
               f"one cycle for each of {messages} releases)")
    tb.log.info(figures)
    errors = [] if rate >= floor else [figures]
    delivered = sum(1 for src, msn, payload, _ in tb.rx.delivered if payload == payload_for(src, msn, length))
    if delivered != messages:
        errors.append(f"{delivered} of {messages} messages delivered byte-exact")
    await finish_headers(tb, "receive input rate A", cycles, errors)


class PeerArrivals:
    """Posts a message from a random peer in each cycle with a fixed probability, so arrivals come in bursts as in
    full-rate random traffic."""

    def __init__(self, tb, seed, peer_ids, messages, rate, length):
        self.tb = tb
        self.random = random.Random(seed)
        self.peer_ids = peer_ids
        self.left = messages
        self.rate = rate
        self.length = length

    def __call__(self, cycle):
        if self.left and self.random.random() < self.rate:
            self.left -= 1
            self.tb.post_peer(self.random.choice(self.peer_ids), self.length)


class DroppingNeighbour:
    """The receive neighbour drops every packet that arrives while the input is not ready."""

    def __init__(self, tb):
        self.tb = tb
        self.dropped = collections.Counter()
        self._push = tb.rx.push
        tb.rx.push = self.push

    def push(self, packet):
        if str(self.tb.dut.s_axis_rx_hdr_tready.value) != "1":
            header = packet.header
            self.dropped["PROBE" if header.probe else defs.TYPE_NAMES.get(header.type, header.type)] += 1
            self.tb.fabric.stats["dropped"] += 1
            self.tb.fabric.stats["dropped_bytes"] += len(packet.payload)
            return
        self._push(packet)


@cocotb.test()
async def test_input_rate_b(dut):
    # 256-byte DATA from 64 peers at 0.37 a cycle in random order, and the engine's own 256-byte messages to one
    # more peer, whose ACKs share the fabric with that DATA; 90% ready on every output and AXI channel
    length = 256
    messages = 2400
    offered_rate = 0.37
    tb, monitor = await start_ports(dut, seed=7302, peer_count=65, ready_percent=90, axi_ready_percent=90,
                                    delay=100, jitter=50)
    tb.host_period = 4
    sources = list(range(1, 65))
    destination = 65
    tb.post_rtl(destination, length)
    await tb.drain()

    rx_data = []
    tx_data = []
    seen = {"rx": len(tb.rx.accept_log), "tx": len(tb.tx.log)}

    def count(cycle):
        for accept_cycle, header in tb.rx.accept_log[seen["rx"]:]:
            if header.type == defs.DATA and not header.probe:
                rx_data.append(accept_cycle)
        seen["rx"] = len(tb.rx.accept_log)
        for send_cycle, header in tb.tx.log[seen["tx"]:]:
            if header.type == defs.DATA and not header.probe:
                tx_data.append(send_cycle)
        seen["tx"] = len(tb.tx.log)

    tb.cycle_hooks.append(count)
    neighbour = DroppingNeighbour(tb)
    for _ in range(messages):
        tb.post_rtl(destination, length)
    arrivals = PeerArrivals(tb, 7303, sources, messages, offered_rate, length)
    tb.cycle_hooks.append(arrivals)
    start = tb.cycle
    cycles = await tb.drain(max_cycles=200_000)

    # steady state: from a tenth to nine tenths of the engine's own DATA sent
    first = tx_data[messages // 10]
    last = tx_data[messages * 9 // 10]
    span = last - first
    rx_rate = sum(1 for cycle in rx_data if first <= cycle < last) / span
    tx_rate = sum(1 for cycle in tx_data if first <= cycle < last) / span
    figures = (f"DATA taken {rx_rate:.3f} and sent {tx_rate:.3f} a cycle over cycles {first}..{last} (run of "
               f"{tb.cycle - start}), offered {offered_rate} a cycle from {len(sources)} peers; dropped at the input "
               f"{dict(neighbour.dropped)}; target {RATE_TARGET:.3f} each way")
    tb.log.info(figures)
    errors = [] if min(rx_rate, tx_rate) >= RATE_TARGET else [figures]
    errors += await tb.check_outcome(timer_answers=TIMER_ANSWERS)
    tb.log.info(f"receive input rate B: {tb.summary(cycles)}")
    assert_clean(tb, errors)


# grant pacing


GRANT_LENGTH = 40_000
# each case must grant to the message end: (UNSCHED_BYTES, GRANT_WINDOW, GRANT_QUANTUM)
PACING_CASE = (8192, 8192, 16384)
PACING_REGISTER_SETS = [
    (8192, 0, 16384),
    (8192, 2048, 16384),
    (8192, 6000, 16384),
    (8192, 4096, 0),
    (8192, 4096, (1 << 21) - 1),
    (4096, (1 << 21) - 1, 4096),
]
PACING_CYCLES = 60_000


async def grant_pacing(dut, seed, sets):
    errors = []
    for index, (unscheduled, window, quantum) in enumerate(sets):
        config = Config(unsched_bytes=unscheduled, grant_window=window, grant_quantum=quantum, tick_cycles=40)
        registers = {"UNSCHED_BYTES": unscheduled, "GRANT_WINDOW": window, "GRANT_QUANTUM": quantum,
                     "TICK_CYCLES": 40}
        name = f"UNSCHED_BYTES {unscheduled}, GRANT_WINDOW {window}, GRANT_QUANTUM {quantum}"
        if index:
            await tb.reset_engine(restart=False)
            tb.peers = {peer_id: type(peer)(peer_id, incarnation=peer.incarnation + 1, config=config)
                        for peer_id, peer in tb.peers.items()}
            tb.config = config
            tb.peer_posted.clear()
            tb.rx.delivered.clear()
            await tb.enable(registers)
            monitor = GrantMonitor(dut)
            if monitor.available():
                cocotb.start_soon(monitor.run(lambda: tb.cycle))
            learn_engine(tb)
        else:
            tb = Testbench(dut, seed=seed, peer_count=5, ready_percent=85, axi_ready_percent=80, delay=200,
                           jitter=200, watchdog_cycles=60000, config=config)
            monitor = GrantMonitor(dut)
            await tb.start(registers=registers)
            if monitor.available():
                cocotb.start_soon(monitor.run(lambda: tb.cycle))
            learn_engine(tb)
        since = tb.cycle
        tb.post_peer(5, GRANT_LENGTH)
        try:
            cycles = await tb.drain(max_cycles=PACING_CYCLES)
        except (AssertionError, WatchdogError) as failure:
            cycles = tb.cycle - since
            errors.append(f"{name}: {failure}")
        grants = [h.offset for h in engine_headers(tb, defs.GRANT, since=since)]
        waiting = len(engine_headers(tb, defs.BUSY, defs.BUSY_WAITING, since=since))
        tb.log.info(f"{name}: GRANT offsets {grants}, BUSY WAITING {waiting}, {cycles} cycles")
        if not grants or grants[-1] != GRANT_LENGTH:
            errors.append(f"{name}: GRANT offsets {grants} and {waiting} BUSY WAITING, expected GRANTs up to "
                          f"{GRANT_LENGTH}")
        errors += grant_errors(tb)[0]
        if not errors:
            errors += await tb.check_outcome(epoch=tb.epoch, timer_answers=TIMER_ANSWERS)
        if errors:
            break
    tb.log.info(f"grant pacing: {tb.summary(tb.cycle)}")
    assert_clean(tb, errors)


@cocotb.test()
async def test_grant_pacing(dut):
    await grant_pacing(dut, seed=7401, sets=[PACING_CASE])


@cocotb.test()
async def test_grant_pacing_registers(dut):
    await grant_pacing(dut, seed=7402, sets=PACING_REGISTER_SETS)


# a PROBE that overtakes its message's first packet


PROBE_LENGTH = 61_440
# 500 cycles each way, no jitter
PROBE_DELAY = 500


@cocotb.test()
async def test_probe_overtakes_first(dut):
    # seven senders start at once, an eighth 600 cycles later behind their queue of 105 packets at the downlink
    tb, monitor = await start_ports(dut, seed=7501, peer_count=8, delay=PROBE_DELAY, jitter=0, downlink=True)
    for peer_id in range(1, 8):
        tb.post_peer(peer_id, PROBE_LENGTH)
    await ClockCycles(dut.clk, 600)
    tb.post_peer(8, PROBE_LENGTH)
    cycles = await tb.drain(max_cycles=400_000)

    errors = []
    late = [(cycle, h) for cycle, h in tb.rx.accept_log if h.type == defs.DATA and h.src_id == 8]
    first_data = min((cycle for cycle, h in late if not h.probe), default=None)
    first_probe = min((cycle for cycle, h in late if h.probe), default=None)
    if first_probe is None or first_data is None or first_probe > first_data:
        errors.append(f"first PROBE of the eighth sender at cycle {first_probe}, its first DATA at {first_data}: the "
                      f"PROBE did not overtake, so the case did not run")
    flagged, sent_again, dropped = retransmission_figures(tb)
    copies = {key: extra for key, extra in copies_by_message(tb).items() if extra}
    answers = collections.Counter(f"{defs.TYPE_NAMES[h.type]} {h.code}" for _, h in tb.tx.log if h.dst_id == 8)
    figures = (f"retransmitted {flagged} bytes, sent again {sent_again} bytes, dropped {dropped} bytes; copies by "
               f"message {copies}; early PROBEs {early_probes_by_message(tb)}; answers to the eighth sender "
               f"{dict(answers)}")
    tb.log.info(figures)
    if dropped or flagged or sent_again:
        errors.append(f"{figures}; expected no byte sent again with nothing dropped")
    errors += resend_errors(tb)[0]
    await finish_directed(tb, monitor, "PROBE ahead of the first packet", cycles, errors, bound=False)
