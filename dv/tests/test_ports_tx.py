import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from env.host import CPL_ENTRY_BYTES, CPL_RING_BASE
from env.neighbours import signal_int
from env.testbench import Testbench, wait_until
from env.traffic import payload_for
from model import Config, Endpoint, defs
from model.wire import Header, Packet, decode_completion

warnings.filterwarnings("ignore", category=DeprecationWarning)

F = defs.FIELDS
LOCAL_ID = 1
INCARNATION = 0x1234
TICK_CYCLES = 40
REGISTERS = {"TICK_CYCLES": TICK_CYCLES}
MTU = defs.MTU


def engine_config(registers):
    config = Config()
    for name, value in registers.items():
        setattr(config, name.lower(), value)
    return config


async def start_ports(dut, seed, peers, registers=None, scripted=(), cpl_size_log2=None, ready_percent=100,
                      axi_ready_percent=100, delay=100, jitter=0):
    """A testbench with the engine at LOCAL_ID, the model peers of `peers` (id to incarnation) and scripted peers,
    whose packets the test answers itself."""
    registers = dict(REGISTERS, **(registers or {}))
    config = engine_config(registers)
    tb = Testbench(dut, seed=seed, peer_count=0, incarnation=INCARNATION, ready_percent=ready_percent,
                   axi_ready_percent=axi_ready_percent, delay=delay, jitter=jitter, watchdog_cycles=60000,
                   config=config)
    tb.local_id = LOCAL_ID
    tb.peers = {peer_id: Endpoint(peer_id, incarnation=inc, config=config) for peer_id, inc in peers.items()}
    for peer in tb.peers.values():
        peer.destinations[LOCAL_ID].known_inc = INCARNATION
    tb.link_free = {peer_id: 0 for peer_id in tb.peers}
    if cpl_size_log2 is not None:
        tb.host.cpl_size_log2 = cpl_size_log2
    scripts = {peer_id: ScriptedPeer(tb, peer_id, inc) for peer_id, inc in dict(scripted).items()}
    watch = PortWatch(tb)
    await tb.start(registers=registers)
    cocotb.start_soon(watch.run())
    return tb, scripts, watch


def assert_clean(tb, errors):
    for error in errors[:20]:
        tb.log.error(error)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# the ports seen from outside


class PortWatch:
    """Times every TX descriptor, command beat and completion entry of the engine. The AXI beats are sampled at the
    falling edge, where valid and ready stand for the handshake of the next rising edge."""

    def __init__(self, tb):
        self.tb = tb
        self.descriptors = []
        self.headers = []
        self.command_beats = {}
        self.completions = []
        self.next_entry = 0
        tb.cycle_hooks.append(self.on_cycle)
        header_hook = tb.tx._header
        descriptor_hook = tb.tx._descriptor

        def header(decoded, tag, has_payload, cycle):
            self.headers.append((cycle, tag if has_payload else None, decoded))
            header_hook(decoded, tag, has_payload, cycle)

        def descriptor(decoded):
            self.descriptors.append((tb.cycle, decoded))
            descriptor_hook(decoded)

        tb.tx._header = header
        tb.tx._descriptor = descriptor

    async def run(self):
        dut = self.tb.dut
        while True:
            await FallingEdge(dut.clk)
            if str(dut.m_axi_rvalid.value) == "1" and str(dut.m_axi_rready.value) == "1":
                cookie = F["CMD_COOKIE"].get(signal_int(dut.m_axi_rdata))
                self.command_beats.setdefault(cookie, self.tb.cycle + 1)

    def on_cycle(self, cycle):
        # entries become visible to software when their beat lands in memory, whatever CPL_CONS says
        host = self.tb.host
        mask = (1 << host.cpl_size_log2) - 1
        while True:
            index = self.next_entry & mask
            word = int.from_bytes(host.ram.read(CPL_RING_BASE + index * CPL_ENTRY_BYTES, CPL_ENTRY_BYTES), "little")
            completion, phase = decode_completion(word)
            if phase != 1 - ((self.next_entry >> host.cpl_size_log2) & 1):
                return
            self.completions.append((cycle, completion))
            self.next_entry += 1

    def completion_of(self, cookie):
        return next(((cycle, c) for cycle, c in self.completions if c.cookie == cookie and c.kind == defs.CPL_KIND_TX),
                    (None, None))

    def descriptors_of(self, cookie):
        entry = self.tb.rtl_posted[cookie]
        start, stop = entry["address"], entry["address"] + len(entry["payload"])
        return [(cycle, d) for cycle, d in self.descriptors if start <= d.address < stop]

    def data(self):
        return [(cycle, h) for cycle, _, h in self.headers if h.type == defs.DATA]

    def data_of(self, length, dst_id=None):
        return [(cycle, h) for cycle, _, h in self.headers if h.type == defs.DATA and h.msg_len == length
                and (dst_id is None or h.dst_id == dst_id)]


def late_descriptor_errors(watch, cookies, name):
    errors = []
    for cookie in cookies:
        done, completion = watch.completion_of(cookie)
        if done is None:
            continue
        late = [(cycle, d.address) for cycle, d in watch.descriptors_of(cookie) if cycle >= done]
        if late:
            errors.append(f"{name}: {len(late)} TX descriptors of command {cookie:#x} left after its completion "
                          f"{completion.describe()} at cycle {done}, first at cycle {late[0][0]}")
    return errors


# a peer whose answers the test writes


class ScriptedPeer:
    """Takes the engine's packets to one peer off the fabric. DATA is answered by `policy`, which returns (delay,
    header) pairs, and answers are held while `hold` is set."""

    def __init__(self, tb, peer_id, incarnation):
        self.tb = tb
        self.peer_id = peer_id
        self.incarnation = incarnation
        self.packets = []
        self.received = collections.defaultdict(set)
        self.answered = set()
        self.hold = False
        self.held = []
        self.due = []
        self.policy = self.acknowledge
        self.previous = tb.fabric.drop_filter
        tb.fabric.drop_filter = self
        tb.cycle_hooks.append(self.on_cycle)

    def __call__(self, packet):
        header = packet.header
        if header.dst_id != self.peer_id:
            return self.previous(packet) if self.previous else False
        self.packets.append((self.tb.cycle, header))
        if header.type == defs.DATA:
            for delay, answer in self.policy(header):
                self.due.append((self.tb.cycle + delay, answer))
        return True

    def on_cycle(self, cycle):
        ready = [answer for at, answer in self.due if at <= cycle]
        self.due = [(at, answer) for at, answer in self.due if at > cycle]
        for answer in ready:
            self.send(answer)

    def send(self, header):
        if self.hold:
            self.held.append(header)
        else:
            self.tb.rx.push(Packet(header))

    def release(self):
        self.hold = False
        for header in self.held:
            self.tb.rx.push(Packet(header))
        self.held = []

    def answer(self, data, packet_type, code=0, src_inc=None, **fields):
        return Header(type=packet_type, code=code, priority=7, receiver=1, src_id=self.peer_id, dst_id=data.src_id,
                      src_inc=self.incarnation if src_inc is None else src_inc, dst_inc=data.src_inc, msn=data.msn,
                      handle=data.handle, msg_len=data.msg_len, **fields)

    def data(self, msn=None, length=None):
        return [(cycle, h) for cycle, h in self.packets if h.type == defs.DATA
                and (msn is None or h.msn == msn) and (length is None or h.msg_len == length)]

    def acknowledge(self, header, delay=0):
        # a receiver that knows the engine: ACK UNKNOWN for another incarnation, ACK OK once every packet is in
        if header.dst_inc != self.incarnation:
            return [(delay, self.answer(header, defs.ACK, defs.ACK_UNKNOWN))]
        key = (header.msn, header.dst_inc)
        if not header.probe:
            self.received[key].add(header.offset)
        if len(self.received[key]) * MTU >= header.msg_len and (key not in self.answered or header.probe):
            self.answered.add(key)
            return [(delay, self.answer(header, defs.ACK, defs.ACK_OK))]
        return []


async def first_contact(tb, peer_id, length=100):
    # the first DATA carries dst incarnation 0 and is answered ACK UNKNOWN, and the restart is answered ACK OK
    cookie = tb.post_rtl(peer_id, length)
    await wait_until(tb.dut.clk, lambda: any(c.cookie == cookie for c in tb.rtl_completions()), "first contact",
                     max_cycles=20000)
    return cookie


# TX completion PEER_RESET and the recorded incarnation


@cocotb.test()
async def test_peer_reset_incarnation(dut):
    # The receiver at peer 90 restarts between two messages and answers the second with ACK UNKNOWN from 0x4401.
    # Then a RESEND from yet another incarnation meets a message whose packets are still inside the send guard.
    tb, scripts, watch = await start_ports(dut, seed=8101, peers={}, scripted={90: 0x4400})
    peer = scripts[90]
    peer.policy = lambda h: peer.acknowledge(h, delay=100)
    errors = []

    first = await first_contact(tb, peer.peer_id)
    _, completion = watch.completion_of(first)
    if completion is None or completion.status != defs.ST_OK or completion.peer_inc != 0x4400 or completion.msn != 0:
        errors.append(f"first contact ended {completion.describe() if completion else None}, expected OK of MSN 0 "
                      f"with peer inc 0x4400")

    # a restarted receiver: ACK UNKNOWN from 0x4401 echoing MSN 1
    peer.policy = lambda h: [(100, peer.answer(h, defs.ACK, defs.ACK_UNKNOWN, src_inc=0x4401))]
    second = tb.post_rtl(90, 100)
    await wait_until(dut.clk, lambda: watch.completion_of(second)[0] is not None, "second completion",
                     max_cycles=20000)
    sent = [h for _, h in peer.data(length=100)][-1]
    if (sent.msn, sent.dst_inc) != (1, 0x4400):
        errors.append(f"second message sent as {sent.describe()}, expected MSN 1 under 0x4400")
    _, completion = watch.completion_of(second)
    expected = (defs.ST_PEER_RESET, 1, 90, 0x4400)
    seen = (completion.status, completion.msn, completion.peer_id, completion.peer_inc)
    if seen != expected:
        errors.append(f"TX completion {completion.describe()}, expected PEER_RESET of MSN 1 with peer inc 0x4400, "
                      f"the incarnation recorded with the MSN")

    # BUSY NOT_SENT for a RESEND of packets first sent within the send guard
    length = 3 * MTU
    resend_at = []

    def resend_last(header):
        if header.offset != 2 * MTU or resend_at:
            return []
        resend_at.append(tb.cycle)
        resend = peer.answer(header, defs.RESEND, src_inc=0x4402, offset=MTU, length=2 * MTU)
        return [(20, resend)]

    peer.incarnation = 0x4401
    peer.policy = resend_last
    third = tb.post_rtl(90, length)
    await wait_until(dut.clk, lambda: any(h.type == defs.BUSY and h.code == defs.BUSY_NOT_SENT
                                          for _, _, h in watch.headers), "BUSY NOT_SENT", max_cycles=20000)
    not_sent = [h for _, _, h in watch.headers if h.type == defs.BUSY and h.code == defs.BUSY_NOT_SENT]
    data = peer.data(length=length)
    recorded = data[0][1].dst_inc if data else None
    if recorded != 0x4401:
        errors.append(f"third message sent under {recorded}, expected 0x4401")
    for header in not_sent:
        if header.dst_inc != 0x4401 or header.receiver or header.msn != 0:
            errors.append(f"{header.describe()}: BUSY NOT_SENT must carry the recorded incarnation 0x4401 as dst "
                          f"incarnation, with RECEIVER 0 and MSN 0")
    peer.tb.rx.push(Packet(peer.answer(data[0][1], defs.ACK, defs.ACK_OK)))
    await wait_until(dut.clk, lambda: watch.completion_of(third)[0] is not None, "third completion", max_cycles=20000)
    _, completion = watch.completion_of(third)
    if (completion.status, completion.peer_inc) != (defs.ST_OK, 0x4401):
        errors.append(f"third message ended {completion.describe()}, expected OK with peer inc 0x4401")
    errors += list(tb.tx.errors)
    tb.log.info(f"peer reset incarnation: completions {[c.describe() for _, c in watch.completions]}; NOT_SENT "
                f"{[h.describe() for h in not_sent]}")
    assert_clean(tb, errors)


# no TX descriptor after the TX completion


@cocotb.test()
async def test_completion_order(dut):
    # Peer 93 refuses packet 0 of attempt 0 and keeps packets 1 and 2. It answers ACK OK as soon as the restarted
    # packet 0 has left, and the TX descriptor output is held from then on until 2,000 cycles later.
    tb, scripts, watch = await start_ports(dut, seed=8201, peers={}, scripted={93: 0x9300}, registers={"BACKOFF": 2})
    peer = scripts[93]
    peer.policy = lambda h: peer.acknowledge(h, delay=100)
    await first_contact(tb, peer.peer_id)

    length = 3 * MTU
    held_at = []

    def refuse_then_acknowledge(header):
        if header.probe or header.msg_len != length:
            return []
        if header.offset == 0 and header.attempt == 0:
            return [(200, peer.answer(header, defs.BUSY, defs.BUSY_NO_ROOM, attempt=0))]
        if header.offset == 0 and not held_at:
            held_at.append(tb.cycle)
            tb.tx.desc_ready.percent = 0
        return peer.acknowledge(header)

    peer.policy = refuse_then_acknowledge
    cookie = tb.post_rtl(93, length)
    await wait_until(dut.clk, lambda: held_at, "restarted packet 0", max_cycles=20000)
    await ClockCycles(dut.clk, 2000)
    tb.tx.desc_ready.percent = 100
    await wait_until(dut.clk, lambda: watch.completion_of(cookie)[0] is not None, "TX completion", max_cycles=20000)
    await ClockCycles(dut.clk, 500)

    errors = []
    done, completion = watch.completion_of(cookie)
    if completion.status != defs.ST_OK:
        errors.append(f"TX completion {completion.describe()}, expected OK")
    attempts = [(h.offset, h.attempt) for _, h in peer.data(length=length) if not h.probe]
    if attempts[:3] != [(0, 0), (MTU, 0), (2 * MTU, 0)] or (0, 1) not in attempts:
        errors.append(f"packets reaching the peer {attempts}, the case did not run as planned")
    errors += late_descriptor_errors(watch, [cookie], "descriptor held")
    errors += list(tb.tx.errors)
    sent = [(cycle, h.offset, h.attempt) for cycle, h in watch.data_of(length, 93)]
    tb.log.info(f"descriptor after completion: hold from cycle {held_at[0]}, completion at cycle {done}, headers "
                f"{sent}, descriptors {[(c, d.address - tb.rtl_posted[cookie]['address']) for c, d in watch.descriptors_of(cookie)]}")
    assert_clean(tb, errors)


# the give-up and time the engine held the message itself


def give_up_cycles(tb):
    return tb.config.give_up * tb.config.tick_cycles


def hold_completions(tb):
    take = tb.host.take_completions
    state = {"held": True}
    tb.host.take_completions = lambda: take() if not state["held"] else []
    return state


@cocotb.test()
async def test_give_up_ring_full(dut):
    # A 16-entry completion ring that software stops consuming. Peer 94 answers the first 16 commands at once,
    # which fills the ring, and holds its answers to the next 20 until six single-packet DATA from peer 95 are
    # queued. All of them reach the input back to back, and the ring stays full for three give-up times.
    tb, scripts, watch = await start_ports(dut, seed=9101, peers={}, scripted={94: 0x9400, 95: 0x9500},
                                           cpl_size_log2=4)
    peer = scripts[94]
    await first_contact(tb, peer.peer_id)
    await ClockCycles(dut.clk, 200)
    held = hold_completions(tb)

    filled = [tb.post_rtl(94, 100) for _ in range(16)]
    await wait_until(dut.clk, lambda: len(watch.completions) >= 17, "16 completions", max_cycles=20000)
    peer.hold = True
    waiting = [tb.post_rtl(94, 100) for _ in range(20)]
    await wait_until(dut.clk, lambda: len(peer.held) >= 20, "20 DATA at the peer", max_cycles=20000)

    pushed_at = tb.cycle
    for msn in range(6):
        header = Header(type=defs.DATA, priority=7, src_id=95, dst_id=LOCAL_ID, src_inc=0x9500, dst_inc=INCARNATION,
                        msn=msn, handle=msn, msg_len=100, offset=0, length=100)
        tb.rx.push(Packet(header, payload_for(95, msn, 100)))
    acks = list(peer.held)
    peer.release()
    await wait_until(dut.clk, lambda: all(any(h is ack for _, h in tb.rx.accept_log) for ack in acks),
                     "ACK OKs taken", max_cycles=20000)
    taken_by = max(cycle for cycle, h in tb.rx.accept_log if any(h is ack for ack in acks)) - pushed_at
    await ClockCycles(dut.clk, 3 * give_up_cycles(tb))
    held["held"] = False
    await wait_until(dut.clk, lambda: len(watch.completions) >= 1 + 36 + 6, "every completion", max_cycles=40000)
    await ClockCycles(dut.clk, 500)

    errors = []
    for cookie in filled + waiting:
        _, completion = watch.completion_of(cookie)
        if completion is None or completion.status != defs.ST_OK:
            errors.append(f"command {cookie:#x}: {completion.describe() if completion else 'no completion'}, "
                          f"expected OK because its ACK OK was taken {taken_by} cycles after the answers were queued")
    rx = [c for _, c in watch.completions if c.kind == defs.CPL_KIND_RX]
    if sorted((c.msn, c.status) for c in rx) != [(msn, defs.ST_OK) for msn in range(6)]:
        errors.append(f"RX completions {[c.describe() for c in rx]}, expected OK for MSNs 0 to 5 of peer 95")
    aborts = [h for cycle, h in peer.packets if h.type == defs.ACK and h.code == defs.ACK_ABORTED]
    if aborts:
        errors.append(f"{len(aborts)} ACK ABORTED to the peer that delivered, first {aborts[0].describe()}")
    errors += list(tb.tx.errors)
    statuses = collections.Counter(defs.STATUS_NAMES[c.status] for _, c in watch.completions)
    tb.log.info(f"give-up with the ring full: answers taken within {taken_by} cycles, give-up time "
                f"{give_up_cycles(tb)} cycles, completions {dict(statuses)}")
    assert_clean(tb, errors)


def outcome_errors(tb, watch, cookie, name):
    """A message ends OK once delivered, and none of its TX descriptors leaves after its completion."""
    entry = tb.rtl_posted[cookie]
    peer = tb.peers[entry["dst"]]
    _, completion = watch.completion_of(cookie)
    if completion is None:
        return [f"{name}: no completion"]
    delivered = [d for d in peer.deliveries if d.src_id == tb.local_id and d.msn == completion.msn]
    errors = []
    if completion.status == defs.ST_OK:
        if len(delivered) != 1 or delivered[0].payload != entry["payload"]:
            errors.append(f"{name}: {completion.describe()} with {len(delivered)} deliveries")
    elif delivered:
        errors.append(f"{name}: {completion.describe()} for a message the peer delivered")
    return errors + late_descriptor_errors(watch, [cookie], name)


# the give-up bound after the last answer: two give-up times, one probe interval, the wheel's lateness and the two
# ticks of the receive-path judge
WHEEL_LATENESS_TICKS = 91
JUDGE_TICKS = 2
SLACK_CYCLES = 2 * TICK_CYCLES


def bound_cycles(tb):
    config = tb.config
    return (2 * config.give_up + config.probe_timeout + WHEEL_LATENESS_TICKS + JUDGE_TICKS) * config.tick_cycles


def answers_taken(tb, peer_id, msn):
    return [(cycle, h) for cycle, h in tb.rx.accept_log if h.receiver and h.src_id == peer_id and h.msn == msn]


@cocotb.test()
async def test_give_up_descriptors_held(dut):
    # Message A leaves as three headers while the TX descriptor output is held, and message B fills the descriptor
    # queue behind it. The hold lasts three give-up times, so both messages reach their limit inside it.
    tb, scripts, watch = await start_ports(dut, seed=9201, peers={2: 0x0202})
    contact = await first_contact(tb, 2)
    peer = tb.peers[2]

    tb.tx.desc_ready.percent = 0
    held_at = tb.cycle
    first = tb.post_rtl(2, 3 * MTU)
    await wait_until(dut.clk, lambda: len(watch.data_of(3 * MTU, 2)) >= 3, "A's headers", max_cycles=20000)
    second = tb.post_rtl(2, 20 * MTU)
    await ClockCycles(dut.clk, 3 * give_up_cycles(tb))
    released_at = tb.cycle
    in_hold = [(cycle, h) for cycle, _, h in watch.headers if held_at <= cycle < released_at]
    tb.tx.desc_ready.percent = 100
    await tb.drain(max_cycles=200_000)
    await ClockCycles(dut.clk, 500)

    errors = []
    names = {3 * MTU: "A", 20 * MTU: "B"}
    messages = {"A": (first, 1, 3 * MTU), "B": (second, 2, 20 * MTU)}

    # the hold: payload headers stop once the descriptor queue is full, control goes on
    payload = [(cycle, h) for cycle, h in in_hold if h.type == defs.DATA and not h.probe]
    late = [(cycle, h) for cycle, h in payload if cycle >= held_at + give_up_cycles(tb)]
    if late:
        errors.append(f"{len(late)} DATA or retransmission headers left after the first give-up time of the hold "
                      f"(from cycle {held_at + give_up_cycles(tb)}), first {late[0][1].describe()} at cycle "
                      f"{late[0][0]}, expected none past a full descriptor queue")
    of_a = [h.offset for _, h in payload if h.msg_len == 3 * MTU and not h.retransmit]
    of_b = [h for _, h in payload if h.msg_len == 20 * MTU]
    if of_a != [0, MTU, 2 * MTU] or not of_b:
        errors.append(f"DATA of A at offsets {of_a} and {len(of_b)} DATA of B during the hold, expected A's three "
                      f"and some of B's: the case did not run as planned")
    for name, (cookie, msn, length) in messages.items():
        probes = [cycle for cycle, h in in_hold if h.type == defs.DATA and h.probe and h.msg_len == length]
        if len(probes) > 1:
            errors.append(f"PROBEs of {name} during the hold at cycles {probes}, expected at most one, because every "
                          f"expiry after the first finds {name}'s packets held")

    # each message is given up inside the hold, and its ACK ABORTED leaves ahead of its held descriptors
    for name, (cookie, msn, length) in messages.items():
        aborts = [cycle for cycle, _, h in watch.headers if h.type == defs.ACK and h.code == defs.ACK_ABORTED
                  and not h.receiver and h.msn == msn and h.dst_id == 2]
        descriptors = [cycle for cycle, _ in watch.descriptors_of(cookie)]
        answers = answers_taken(tb, 2, msn)
        last_answer = max((cycle for cycle, _ in answers if not aborts or cycle < aborts[0]), default=None)
        if len(aborts) != 1 or aborts[0] >= released_at:
            errors.append(f"{name}: ACK ABORTED at cycles {aborts}, expected exactly one inside the hold, which ends "
                          f"at cycle {released_at}")
            continue
        if descriptors and min(descriptors) <= aborts[0]:
            errors.append(f"{name}: descriptor at cycle {min(descriptors)}, not after its ACK ABORTED at cycle "
                          f"{aborts[0]}")
        if last_answer is not None:
            lowest = last_answer + 2 * give_up_cycles(tb) - SLACK_CYCLES
            highest = last_answer + bound_cycles(tb) + SLACK_CYCLES
            if not lowest <= aborts[0] <= highest:
                errors.append(f"{name}: ACK ABORTED at cycle {aborts[0]}, last answer taken at cycle {last_answer}, "
                              f"expected between cycles {lowest} and {highest}, one deferral and the limit after "
                              f"that answer")

    # completions, after the descriptors of their commands
    expected = {contact: (defs.ST_OK, 0, 100), first: (defs.ST_TIMEOUT, 1, 3 * MTU),
                second: (defs.ST_TIMEOUT, 2, 20 * MTU)}
    for cookie, (status, msn, length) in expected.items():
        _, completion = watch.completion_of(cookie)
        seen = None if completion is None else (completion.status, completion.msn, completion.peer_id,
                                                completion.length, completion.peer_inc)
        if seen != (status, msn, 2, length, 0x0202):
            errors.append(f"command {cookie:#x} of {length} bytes: "
                          f"{completion.describe() if completion else 'no completion'}, expected "
                          f"{defs.STATUS_NAMES[status]} of MSN {msn} from peer 2 with peer inc 0x202")
    errors += outcome_errors(tb, watch, first, "A") + outcome_errors(tb, watch, second, "B")
    for name, (cookie, msn, length) in messages.items():
        delivered = [d for d in peer.deliveries if d.src_id == tb.local_id and d.msn == msn]
        if delivered:
            errors.append(f"{name}: delivered {len(delivered)} times at peer 2, expected never after its give-up")
    errors += list(tb.tx.errors)

    done = {name: watch.completion_of(cookie)[0] for name, (cookie, _, _) in messages.items()}
    gave_up = {name: [cycle for cycle, _, h in watch.headers if h.type == defs.ACK and h.code == defs.ACK_ABORTED
                      and h.msn == msn] for name, (_, msn, _) in messages.items()}
    sequence = [f"{cycle} {names.get(h.msg_len, h.describe()[:12])} "
                f"{'PROBE' if h.type == defs.DATA and h.probe else h.offset // MTU if h.type == defs.DATA else ''}"
                for cycle, h in in_hold]
    tb.log.info(f"give-up with descriptors held: hold from cycle {held_at} to {released_at} "
                f"({released_at - held_at} cycles), ACK ABORTED at cycles {gave_up}, headers in the hold "
                f"({', '.join(sequence)}), completions at cycles {done}, "
                f"completions {[c.describe() for _, c in watch.completions[1:]]}")
    assert_clean(tb, errors)


@cocotb.test()
async def test_give_up_headers_held(dut):
    # The header output is held for three give-up times from before the command is posted, so A takes no answer
    # before its limit and every ACK OK of A comes after it.
    tb, scripts, watch = await start_ports(dut, seed=9301, peers={2: 0x0202})
    await first_contact(tb, 2)

    tb.tx.hdr_ready.percent = 0
    posted_at = tb.cycle
    cookie = tb.post_rtl(2, 3 * MTU)
    await ClockCycles(dut.clk, 3 * give_up_cycles(tb))
    released_at = tb.cycle
    tb.tx.hdr_ready.percent = 100
    await tb.drain(max_cycles=200_000)
    await ClockCycles(dut.clk, 500)

    errors = outcome_errors(tb, watch, cookie, "held message") + list(tb.tx.errors)
    done, completion = watch.completion_of(cookie)
    msn = None if completion is None else completion.msn
    answers = answers_taken(tb, 2, msn)
    # the MSN is assigned after the post, so the limit lies two give-up times after it at the earliest
    earliest_limit = posted_at + 2 * give_up_cycles(tb)
    acks = [cycle for cycle, h in answers if h.type == defs.ACK and h.code == defs.ACK_OK]
    if answers and answers[0][0] < earliest_limit:
        errors.append(f"answer of A taken at cycle {answers[0][0]}, before cycle {earliest_limit}: the case did not "
                      f"run as planned")
    elif completion is not None and completion.status != defs.ST_TIMEOUT:
        errors.append(f"A: {completion.describe()} at cycle {done}, expected TIMEOUT, because no answer came before "
                      f"its limit and its ACK OKs were taken at cycles {acks}, past it")
    aborts = [cycle for cycle, _, h in watch.headers if h.type == defs.ACK and h.code == defs.ACK_ABORTED
              and h.msn == msn and h.dst_id == 2]
    order = [(cycle, h.describe()) for cycle, _, h in watch.headers if released_at <= cycle and h.dst_id == 2][:8]
    tb.log.info(f"give-up with headers held: hold from cycle {posted_at} to {released_at}, ACK ABORTED at cycles "
                f"{aborts}, ACK OK of A taken at cycles {acks}, first headers after the release {order}, "
                f"deliveries of A at peer 2 "
                f"{len([d for d in tb.peers[2].deliveries if d.src_id == tb.local_id and d.msn == msn])}, "
                f"completions {[c.describe() for _, c in watch.completions[1:]]}")
    assert_clean(tb, errors)


# the give-up across a stall of the receive input


class InputWatch:
    """Follows s_axis_rx_hdr_tready, and makes the receive neighbour drop every packet that arrives while the input
    is not ready instead of queueing it."""

    def __init__(self, tb):
        self.tb = tb
        self.changes = []
        self.dropped = []
        tb.cycle_hooks.append(self.on_cycle)
        push = self.queue = tb.rx.push

        def arrive(packet):
            if self.ready():
                push(packet)
            else:
                self.dropped.append((tb.cycle, packet.header))

        tb.rx.push = arrive

    def ready(self):
        return signal_int(self.tb.dut.s_axis_rx_hdr_tready) == 1

    def on_cycle(self, cycle):
        ready = self.ready()
        if not self.changes or self.changes[-1][1] != ready:
            self.changes.append((cycle, ready))

    def low_for(self, cycle):
        # cycles for which the input has been not ready, 0 while it is ready
        if not self.changes or self.changes[-1][1]:
            return 0
        return cycle - self.changes[-1][0]

    def ready_cycles(self, start, stop):
        return [cycle for cycle, ready in self.changes if ready and start <= cycle < stop]

    def first_ready(self, start):
        return next((cycle for cycle, ready in self.changes if ready and cycle >= start), None)


def answers_recorded(tb, peer):
    """Makes the scripted peer acknowledge every packet, and records each answer by id with the cycle, the header it
    answers and itself."""
    answered = {}

    def acknowledge(header):
        answers = peer.acknowledge(header)
        for _, answer in answers:
            answered[id(answer)] = (tb.cycle, header, answer)
        return answers

    peer.policy = acknowledge
    return answered


def data_received(tb, peer):
    """The DATA that reach the peer through the fabric, as (MSN, dst incarnation, offset, payload)."""
    received = []
    chained = tb.fabric.drop_filter

    def capture(packet):
        header = packet.header
        if header.type == defs.DATA and header.dst_id == peer.peer_id and not header.probe:
            received.append((header.msn, header.dst_inc, header.offset, bytes(packet.payload)))
        return chained(packet)

    tb.fabric.drop_filter = capture
    return received


async def fill_ring(tb, watch, peer):
    # first contact, then a 16-entry ring with 16 entries that software does not consume
    contact = await first_contact(tb, peer.peer_id)
    await ClockCycles(tb.dut.clk, 200)
    held = hold_completions(tb)
    filled = [tb.post_rtl(peer.peer_id, 100) for _ in range(16)]
    await wait_until(tb.dut.clk, lambda: len(watch.completions) >= 17, "16 completions", max_cycles=20000)
    return contact, held, filled


async def settle(clk, condition, max_cycles, step=8):
    # as wait_until, but a condition not met is left to the test's own checks
    waited = 0
    while not condition() and waited < max_cycles:
        await ClockCycles(clk, step)
        waited += step
    return condition()


def verdicts_of(tb, src_id, kinds=(defs.RXD_STORE, defs.RXD_DROP, defs.RXD_STORE_END)):
    return [(cycle, d) for cycle, d in zip(tb.rx.verdict_cycles, tb.rx.verdict_log)
            if d.kind in kinds and d.src_id == src_id]


def single_packet(sender, msn, length=100):
    header = Header(type=defs.DATA, priority=7, src_id=sender.peer_id, dst_id=LOCAL_ID, src_inc=sender.incarnation,
                    dst_inc=INCARNATION, msn=msn, handle=msn, msg_len=length, offset=0, length=length)
    return Packet(header, payload_for(sender.peer_id, msn, length))


@cocotb.test()
async def test_give_up_input_stalled(dut):
    # The completion ring is full while peer 171 offers 24 single-packet DATA that each owe an RX completion, and
    # peer 170 answers every DATA and PROBE of A with ACK OK in the cycle its packet leaves. Software consumes again
    # two give-up times after A's DATA left, and the DATA of peer 171 that were dropped are then offered again.
    tb, scripts, watch = await start_ports(dut, seed=9401, peers={}, scripted={170: 0x9170, 171: 0x9171},
                                           cpl_size_log2=4)
    peer = scripts[170]
    sender = scripts[171]
    inputs = InputWatch(tb)
    answers_recorded(tb, peer)
    received = data_received(tb, peer)

    # first contact, then the ring is filled
    contact, held, filled = await fill_ring(tb, watch, peer)
    full_at = tb.cycle

    # peer 171's DATA meet the full ring
    count = 24
    for msn in range(count):
        inputs.queue(single_packet(sender, msn))
    await settle(dut.clk, lambda: len(verdicts_of(tb, sender.peer_id)) >= count, 20000)

    # A leaves with the ring full, and software consumes again two give-up times after A's DATA
    known = len(peer.packets)
    message = tb.post_rtl(peer.peer_id, 100)
    await wait_until(dut.clk, lambda: any(h.type == defs.DATA for _, h in peer.packets[known:]), "A's DATA",
                     max_cycles=20000)
    sent_at, first = next((cycle, h) for cycle, h in peer.packets[known:] if h.type == defs.DATA)
    message_msn = first.msn
    await ClockCycles(dut.clk, max(1, sent_at + 2 * give_up_cycles(tb) - tb.cycle))
    released_at = tb.cycle
    held["held"] = False
    await settle(dut.clk, lambda: watch.completion_of(message)[0] is not None, 20000)
    await ClockCycles(dut.clk, 1000)

    # the dropped DATA once more, with room in the ring
    dropped = sorted({d.msn for cycle, d in verdicts_of(tb, sender.peer_id, (defs.RXD_DROP,)) if cycle < released_at})
    offered_again_at = tb.cycle
    for msn in dropped:
        inputs.queue(single_packet(sender, msn))
    await settle(dut.clk, lambda: len(verdicts_of(tb, sender.peer_id)) >= count + len(dropped), 20000)
    await ClockCycles(dut.clk, 1000)

    errors = []

    # the input keeps taking headers while the ring is full
    first_offer = [h.msn for cycle, h in tb.rx.accept_log if h.src_id == sender.peer_id and h.type == defs.DATA
                   and cycle < offered_again_at]
    if sorted(first_offer) != list(range(count)):
        errors.append(f"the input took DATA of peer 171 with MSNs {sorted(first_offer)} while the ring was full, "
                      f"expected each of 0 to {count - 1} once")
    low = [(start, end) for start, end in low_stretches(inputs, released_at)
           if end > full_at and end - start >= 2 * TICK_CYCLES]
    if low:
        errors.append(f"input not ready for two ticks or more at {low[:4]}, expected the input never to wait on the "
                      f"completion ring")
    if not dropped:
        errors.append(f"no DATA of peer 171 got a DROP verdict with the ring full, expected some to find no "
                      f"completion room: the case did not run as planned")

    # the dropped DATA: unanswered, and their MSNs still unseen when offered again
    for msn in dropped:
        answers = [cycle for cycle, h in sender.packets if h.msn == msn and cycle < offered_again_at]
        if answers:
            errors.append(f"MSN {msn} of peer 171, dropped for lack of completion room: answered at cycles {answers}, "
                          f"expected no answer")
    per_msn = collections.defaultdict(list)
    for cycle, d in verdicts_of(tb, sender.peer_id):
        per_msn[d.msn].append((cycle, d.kind))
    for msn in dropped:
        again = [kind for cycle, kind in per_msn[msn] if cycle >= offered_again_at]
        if again != [defs.RXD_STORE_END]:
            errors.append(f"MSN {msn} of peer 171 offered again with room in the ring: verdicts {again}, expected "
                          f"one STORE_END, because a DATA dropped for lack of room leaves its MSN unseen")

    # every stored DATA of peer 171: one byte-exact STORE_END, one ACK OK and one RX completion OK
    taken = collections.Counter(h.msn for _, h in tb.rx.accept_log if h.src_id == sender.peer_id
                                and h.type == defs.DATA)
    wrong = [(msn, len(per_msn[msn]), taken[msn]) for msn in range(count) if len(per_msn[msn]) != taken[msn]]
    if wrong:
        errors.append(f"(MSN, verdicts, DATA taken) of peer 171 {wrong[:6]}, expected one verdict for each DATA")
    stored = collections.Counter(msn for src_id, msn, payload, _ in tb.rx.delivered if src_id == sender.peer_id
                                 and payload == payload_for(sender.peer_id, msn, 100))
    if sorted(stored) != list(range(count)) or any(n != 1 for n in stored.values()):
        errors.append(f"byte-exact STORE_END of peer 171 by MSN {dict(stored)}, expected exactly one for each of "
                      f"0 to {count - 1} by the end")
    rx = collections.Counter((c.msn, c.status, c.peer_id, c.length, c.peer_inc, c.cookie)
                             for _, c in watch.completions if c.kind == defs.CPL_KIND_RX)
    expected_rx = collections.Counter((msn, defs.ST_OK, sender.peer_id, 100, sender.incarnation, 0)
                                      for msn in stored)
    if rx != expected_rx:
        errors.append(f"RX completions {sorted(rx.items())[:6]} ({sum(rx.values())}), expected exactly one OK "
                      f"for each stored DATA of peer 171 ({sum(expected_rx.values())})")
    acks = collections.Counter(h.msn for _, h in sender.packets if h.type == defs.ACK and h.code == defs.ACK_OK
                               and h.receiver)
    if sorted(acks) != sorted(stored) or any(n != 1 for n in acks.values()):
        errors.append(f"ACK OK to peer 171 by MSN {dict(acks)}, expected one for each stored DATA")

    # A
    done, completion = watch.completion_of(message)
    expected = (defs.ST_OK, 17, peer.peer_id, 100, peer.incarnation)
    seen = None if completion is None else (completion.status, completion.msn, completion.peer_id, completion.length,
                                            completion.peer_inc)
    taken_acks = [cycle for cycle, h in tb.rx.accept_log if h.src_id == peer.peer_id and h.msn == message_msn
                  and h.type == defs.ACK and h.code == defs.ACK_OK]
    if not taken_acks or taken_acks[0] >= released_at:
        errors.append(f"ACK OK of A taken at cycles {taken_acks}, expected the first one taken with the ring full, "
                      f"before cycle {released_at}")
    if seen != expected:
        errors.append(f"A (100 bytes to peer 170, ACK OK for its DATA and every PROBE): TX completion "
                      f"{completion.describe() if completion else None} at cycle {done}, expected OK of MSN 17 with "
                      f"peer inc {peer.incarnation:#x}")
    elif done < released_at:
        errors.append(f"A's completion landed at cycle {done}, before software consumed at cycle {released_at}")
    payload = tb.rtl_posted[message]["payload"]
    delivered = [p for msn, inc, offset, p in received if (msn, inc, offset) == (message_msn, peer.incarnation, 0)]
    if not delivered or any(p != payload for p in delivered):
        errors.append(f"A reached the peer {len(delivered)} times, {sum(p == payload for p in delivered)} of them "
                      f"byte-exact, expected at least once and always byte-exact")
    probes = [cycle for cycle, h in peer.packets if h.type == defs.DATA and h.probe and h.msn == message_msn]
    after = [cycle for cycle in probes if taken_acks and cycle > taken_acks[0]]
    if after:
        errors.append(f"PROBEs of A at cycles {after}, after its ACK OK was taken at cycle {taken_acks[0]}")
    aborts = [(cycle, h) for cycle, h in peer.packets if h.type == defs.ACK and h.code == defs.ACK_ABORTED]
    if aborts:
        errors.append(f"{len(aborts)} ACK ABORTED to peer 170, which delivered every message, first at cycle "
                      f"{aborts[0][0]}: {aborts[0][1].describe()}")

    # the other completions
    _, completion = watch.completion_of(contact)
    seen = None if completion is None else (completion.status, completion.msn, completion.peer_id, completion.length,
                                            completion.peer_inc)
    if seen != (defs.ST_OK, 0, peer.peer_id, 100, peer.incarnation):
        errors.append(f"first contact ended {completion.describe() if completion else None}, expected OK of MSN 0 "
                      f"with peer inc {peer.incarnation:#x}")
    for msn, cookie in enumerate(filled, start=1):
        _, completion = watch.completion_of(cookie)
        seen = None if completion is None else (completion.status, completion.msn, completion.peer_id,
                                                completion.length, completion.peer_inc)
        if seen != (defs.ST_OK, msn, peer.peer_id, 100, peer.incarnation):
            errors.append(f"command {cookie:#x}: {completion.describe() if completion else 'no completion'}, "
                          f"expected OK of MSN {msn} with peer inc {peer.incarnation:#x}")
    errors += late_descriptor_errors(watch, [contact] + filled + [message], "peer 170")
    total = 1 + 16 + 1 + sum(expected_rx.values())
    if len(watch.completions) != total:
        errors.append(f"{len(watch.completions)} completion entries, expected {total}")
    if tb.rx.outstanding:
        errors.append(f"{len(tb.rx.outstanding)} DATA of peer 171 got no verdict")
    tb.rx.finish_replay()
    if tb.rx.stats["dropped_without_room"] != len(dropped):
        errors.append(f"model replay took {tb.rx.stats['dropped_without_room']} DATA as dropped without completion "
                      f"room, the engine dropped {len(dropped)}")
    errors += tb.rx.errors_with_fields + tb.rx.verdict_mismatches + list(tb.tx.errors)

    tb.log.info(f"ring full, input running: DROP verdicts for peer 171 MSNs {dropped} with the ring full, A's DATA "
                f"at cycle {sent_at}, ACK OK of A taken at cycles {taken_acks}, PROBEs of A at cycles {probes}, ring "
                f"released at cycle {released_at}, A's completion at cycle {done}, "
                f"{len(inputs.dropped)} packets dropped by the neighbour, input low for two ticks or more {low[:4]}")
    assert_clean(tb, errors)


def low_stretches(inputs, stop):
    # the stretches for which s_axis_rx_hdr_tready stayed low, the last one cut at stop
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
    return stretches


# sender SRPT


def srpt_order_errors(messages, sent):
    """Replays the DATA headers the engine sent against sender SRPT, with key length - sent offset - 1 and ties to
    the older command. From the time a message is taken until its last packet, every message whose key is larger
    when it sends may send one packet. Returns the errors and, for each pair of a message and a larger one, the
    packets the larger one sent in that time.

    messages maps a name to (length, order, taken cycle), and sent lists (cycle, name) in the order of the port."""
    offsets = {name: 0 for name in messages}
    inverted = collections.Counter()
    errors = []

    def key(name):
        length, order, _ = messages[name]
        return (length - offsets[name] - 1, order)

    for cycle, name in sent:
        for other, (length, _, taken) in messages.items():
            if other == name or taken is None or taken > cycle or offsets[other] >= length:
                continue
            if key(other) < key(name):
                inverted[(other, name)] += 1
                if inverted[(other, name)] == 2:
                    errors.append(f"{name} (key {key(name)[0]}) sent a second packet at cycle {cycle} while {other} "
                                  f"(key {key(other)[0]}, taken at cycle {taken}) was sendable")
        offsets[name] = min(offsets[name] + MTU, messages[name][0])
    return errors, inverted


def inversion_figure(inverted):
    if not inverted:
        return "no packet sent ahead of a smaller message"
    (smaller, larger), most = inverted.most_common(1)[0]
    return (f"{sum(inverted.values())} packets sent ahead of a smaller message, at most {most} of one message "
            f"({larger} ahead of {smaller})")


def packets_before(sent, name, taken):
    # packets of other messages between the taking of a message and its first packet
    first = next((cycle for cycle, other in sent if other == name), None)
    if first is None or taken is None:
        return None
    return sum(1 for cycle, other in sent if other != name and taken <= cycle < first)


def runs(names):
    sequence = []
    for name in names:
        if sequence and sequence[-1][0] == name:
            sequence[-1][1] += 1
        else:
            sequence.append([name, 1])
    return sequence


@cocotb.test()
async def test_sender_srpt_order(dut):
    # One destination with an allowance of 1 MiB that answers at once. A is posted first, B after A's 10th packet,
    # S after 20 packets, C after 30 and S2 after 35. A message counts as taken once its command beat has arrived
    # and the latency of the idle engine from command beat to first header has passed.
    registers = {"UNSCHED_BYTES": 1 << 20}
    tb, scripts, watch = await start_ports(dut, seed=5101, peers={2: 0x0202}, registers=registers, delay=20)
    first = await first_contact(tb, 2)
    latency = watch.data_of(100, 2)[0][0] - watch.command_beats[first]

    lengths = {"A": 200_000, "B": 250_000, "S": 3_000, "C": 260_000, "S2": 3_000}
    plan = [("B", lambda a, total: a >= 10), ("S", lambda a, total: total >= 20), ("C", lambda a, total: total >= 30),
            ("S2", lambda a, total: total >= 35)]
    cookies = {"A": tb.post_rtl(2, lengths["A"])}
    posted = {"A": (tb.cycle, 0)}

    def post_on_count(cycle):
        data = [h for _, h in watch.data() if not h.probe and not h.retransmit and h.msg_len in lengths.values()]
        total = len(data)
        count_a = sum(1 for h in data if h.msg_len == lengths["A"])
        while plan and plan[0][1](count_a, total):
            name = plan.pop(0)[0]
            cookies[name] = tb.post_rtl(2, lengths[name])
            posted[name] = (cycle, total)

    tb.cycle_hooks.append(post_on_count)
    await tb.drain(max_cycles=200_000)
    await ClockCycles(dut.clk, 300)

    # names by MSN, since S and S2 have one length
    by_msn = {}
    for name, cookie in cookies.items():
        _, completion = watch.completion_of(cookie)
        if completion is not None:
            by_msn[completion.msn] = name
    sent = [(cycle, by_msn.get(h.msn, f"msn {h.msn}")) for cycle, h in watch.data()
            if not h.probe and not h.retransmit and h.msn in by_msn]
    messages = {}
    for order, (name, cookie) in enumerate(cookies.items()):
        beat = watch.command_beats.get(cookie)
        messages[name] = (lengths[name], order, None if beat is None else beat + latency)

    errors, inverted = srpt_order_errors(messages, sent)
    waited = packets_before(sent, "S2", messages["S2"][2])
    if waited is None or waited > 1:
        errors.append(f"S2 left {waited} packets after it was taken, expected at most one")
    sequence = runs(name for _, name in sent)
    after = [name for name, _ in sequence[[name for name, _ in sequence].index("S2") + 1:]] if any(
        name == "S2" for name, _ in sequence) else None
    if after != ["A", "B", "C"]:
        errors.append(f"after S2 the engine sent {after}, expected the rest of A, then B, then C")
    for name, cookie in cookies.items():
        _, completion = watch.completion_of(cookie)
        if completion is None or completion.status != defs.ST_OK:
            errors.append(f"{name}: {completion.describe() if completion else 'no completion'}, expected OK")
    errors += list(tb.tx.errors)
    tb.log.info(f"sender SRPT: S2 left {waited} packets after it was taken, {inversion_figure(inverted)}, idle latency {latency} cycles, posted at (cycle, packets) {posted}, taken "
                f"{ {name: m[2] for name, m in messages.items()} }, sent {' '.join(f'{n}x{k}' for n, k in sequence)}")
    assert_clean(tb, errors)


@cocotb.test()
async def test_sender_srpt_random(dut):
    # 40 messages of random lengths to one destination, each posted after a random number of DATA headers
    rng = random.Random(5201)
    registers = {"UNSCHED_BYTES": 1 << 20}
    tb, scripts, watch = await start_ports(dut, seed=5201, peers={2: 0x0202}, registers=registers, delay=20)
    first = await first_contact(tb, 2)
    latency = watch.data_of(100, 2)[0][0] - watch.command_beats[first]
    start = len(watch.headers)

    plan = []
    count = 0
    for index in range(40):
        count += rng.choice((0, 1, 2, 3, 5, 8)) if index else 0
        plan.append((count, rng.choice((rng.randint(1, 4096), rng.randint(4097, 65536), rng.randint(65537, 300_000)))))
    cookies = []

    def post_on_count(cycle):
        sent = sum(1 for _, _, h in watch.headers[start:] if h.type == defs.DATA and not h.probe)
        idle = all(watch.completion_of(cookie)[0] is not None for cookie in cookies)
        while plan and (plan[0][0] <= sent or idle):
            cookies.append(tb.post_rtl(2, plan.pop(0)[1]))
            idle = False

    tb.cycle_hooks.append(post_on_count)
    await wait_until(dut.clk, lambda: not plan, "every command posted", max_cycles=400_000)
    await tb.drain(max_cycles=400_000)
    await ClockCycles(dut.clk, 300)

    names = {}
    messages = {}
    errors = []
    for order, cookie in enumerate(cookies):
        done, completion = watch.completion_of(cookie)
        if completion is None or completion.status != defs.ST_OK:
            errors.append(f"command {cookie:#x}: {completion.describe() if completion else 'no completion'}")
            continue
        beat = watch.command_beats.get(cookie)
        names[completion.msn] = f"{cookie:#x}"
        messages[f"{cookie:#x}"] = (completion.length, order, None if beat is None else beat + latency)
    sent = [(cycle, names[h.msn]) for cycle, h in watch.data() if not h.probe and not h.retransmit and h.msn in names]
    order_errors, inverted = srpt_order_errors(messages, sent)
    errors += order_errors
    if len(messages) != 40 or len(sent) < 40:
        errors.append(f"{len(messages)} messages completed with {len(sent)} DATA headers, expected 40 messages")
    errors += list(tb.tx.errors)
    tb.log.info(f"sender SRPT, random: {len(cookies)} messages, {len(sent)} DATA headers, "
                f"{inversion_figure(inverted)}, idle latency {latency} "
                f"cycles, sent {' '.join(f'{n[-2:]}x{k}' for n, k in runs(name for _, name in sent))}")
    assert_clean(tb, errors)
