import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from env.testbench import Testbench, wait_until
from env.traffic import draw_size, payload_for
from model import Config, defs
from model.checks import malformed_reason
from model.config import ERROR_BAD_COMMAND, REG, RESET_VALUES, STATUS_IDLE, STATUS_INIT_DONE
from model.wire import Command, Header, Packet
from tests.cases import malformed, single_sizes

# cocotbext-axi reads a field that cocotb 2 deprecates, once per transfer
warnings.filterwarnings("ignore", category=DeprecationWarning)


def report(tb, name, cycles, extra=""):
    tb.log.info(f"{name}: {tb.summary(cycles)}{'; ' + extra if extra else ''}")


async def finish(tb, name, cycles, epoch=None, allow_peer_reset=False, extra=""):
    errors = await tb.check_outcome(epoch=epoch, allow_peer_reset=allow_peer_reset)
    report(tb, name, cycles, extra)
    for error in errors[:20]:
        tb.log.error(error)
    assert not errors, f"{len(errors)} mismatches against the model, first: {errors[0]}"


# single messages


@cocotb.test()
async def test_single_engine_to_peer(dut):
    tb = Testbench(dut, seed=101, peer_count=1)
    await tb.start()
    total = 0
    for length in single_sizes.SIZES:
        tb.post_rtl(1, length, misalign=length % 7)
        cycles = await tb.drain()
        total += cycles
        tb.log.info(f"engine -> peer {length} bytes: {cycles} cycles")
    await finish(tb, "single engine to peer", total)


@cocotb.test()
async def test_single_peer_to_engine(dut):
    tb = Testbench(dut, seed=102, peer_count=1)
    await tb.start()
    total = 0
    for length in single_sizes.SIZES:
        tb.post_peer(1, length)
        cycles = await tb.drain()
        total += cycles
        tb.log.info(f"peer -> engine {length} bytes: {cycles} cycles")
    await finish(tb, "single peer to engine", total)


# many peers at once


async def both_ways(tb, seed, messages_each_way, peer_count=16):
    rng = random.Random(seed)
    for index in range(messages_each_way):
        tb.post_peer(rng.randint(1, peer_count), draw_size(rng))
        tb.post_rtl(rng.randint(1, peer_count), draw_size(rng), misalign=rng.randrange(32))
    return await tb.drain(max_cycles=3_000_000)


async def overlapped_writes(tb, leading, values):
    """Two register writes driven by hand. The leading channel offers both of its beats before the other
    channel starts, so the second beat waits at the port while the first is held for its partner."""
    dut = tb.dut
    channels = {
        "aw": dict(valid=dut.s_axil_awvalid, ready=dut.s_axil_awready, data=dut.s_axil_awaddr,
                   beats=[REG["CMD_BASE_HI"], REG["CPL_BASE_HI"]]),
        "w": dict(valid=dut.s_axil_wvalid, ready=dut.s_axil_wready, data=dut.s_axil_wdata, beats=list(values)),
    }
    first_cycle = {"aw": 0, "w": 0}
    first_cycle["w" if leading == "aw" else "aw"] = 6
    dut.s_axil_awprot.value = 0
    dut.s_axil_wstrb.value = 0xF
    responses = 0
    for cycle in range(200):
        offered = {}
        for name, channel in channels.items():
            offered[name] = bool(channel["beats"]) and cycle >= first_cycle[name]
            channel["valid"].value = int(offered[name])
            if offered[name]:
                channel["data"].value = channel["beats"][0]
        await RisingEdge(dut.clk)
        for name, channel in channels.items():
            if offered[name] and str(channel["ready"].value) == "1":
                channel["beats"].pop(0)
        if str(dut.s_axil_bvalid.value) == "1" and str(dut.s_axil_bready.value) == "1":
            responses += 1
        if responses == 2 and not channels["aw"]["beats"] and not channels["w"]["beats"]:
            break
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    await ClockCycles(dut.clk, 4)
    # the AXI-Lite master did not issue these writes, so their responses are dropped from its queue
    tb.host.axil.write_if.b_channel.clear()
    assert responses == 2, f"{leading} first: {responses} write responses in 200 cycles"
    seen = [await tb.host.read("CMD_BASE_HI"), await tb.host.read("CPL_BASE_HI")]
    assert seen == list(values), (f"{leading} first: CMD_BASE_HI, CPL_BASE_HI read {[hex(v) for v in seen]}, "
                                  f"written {[hex(v) for v in values]}")


@cocotb.test()
async def test_many_peers_both_ways(dut):
    tb = Testbench(dut, seed=201, peer_count=16, delay=200, jitter=800)
    await tb.start(enable=False)
    # a write address or data beat waiting behind a held one must not replace it
    await tb.host.wait_init_done()
    await overlapped_writes(tb, "aw", (0x5A5A0001, 0x0A0B0C0D))
    await overlapped_writes(tb, "w", (0x13579BDF, 0x2468ACE0))
    await tb.enable()
    cycles = await both_ways(tb, 201, messages_each_way=400)
    busy = tb.count_headers(defs.BUSY)
    await finish(tb, "sixteen peers both ways", cycles, extra=f"BUSY to engine {busy}")


# DR-2: a large message, then many small ones to the same peer


@cocotb.test()
async def test_large_then_small_one_peer(dut):
    tb = Testbench(dut, seed=301, peer_count=1, delay=100, jitter=200)
    await tb.start()

    # learn the peer's incarnation first, so the burst is not restarted by first contact
    tb.post_rtl(1, 64)
    await tb.drain()
    first_tx = len(tb.tx.log)
    tb.post_rtl(1, 96 * 1024)
    for _ in range(300):
        tb.post_rtl(1, 64)
    cycles = await tb.drain(max_cycles=3_000_000)

    peer = tb.peers[1]
    busy_sent = peer.counters["BUSY_SENT"]
    retransmitted = sum(1 for _, header in tb.tx.log[first_tx:] if header.type == defs.DATA and header.retransmit)
    retransmitted_register = await tb.host.read("RETRANSMITTED")
    msns = [h.msn for _, h in tb.tx.log[first_tx:] if h.type == defs.DATA and h.offset == 0 and not h.probe]
    in_order = all(b == a + 1 for a, b in zip(msns, msns[1:]))
    extra = f"BUSY from peer {busy_sent}, retransmitted packets {retransmitted}, offset-0 MSNs in order {in_order}"
    await finish(tb, "large then small to one peer", cycles, extra=extra)
    assert busy_sent == 0, "the peer refused a message"
    assert retransmitted == 0 and retransmitted_register == 0, "bytes were retransmitted"
    assert in_order, f"offset-0 packets left out of MSN order: {msns[:12]}"


# first contact


@cocotb.test()
async def test_first_contact(dut):
    tb = Testbench(dut, seed=401, peer_count=2, delay=300, jitter=100)
    await tb.start()
    # several messages in flight under known incarnation 0, each way
    for length in (5000, 300, 20000, 1, 4096):
        tb.post_rtl(1, length)
        tb.post_peer(2, length)
    cycles = await tb.drain()

    unknown_from_peer = tb.count_headers(defs.ACK, defs.ACK_UNKNOWN)
    unknown_from_engine = tb.count_headers(defs.ACK, defs.ACK_UNKNOWN, direction="from_engine")
    mismatches = await tb.host.read("INC_MISMATCH")
    tx_msns = sorted(c.msn for c in tb.rtl_completions())
    extra = (f"ACK UNKNOWN to engine {unknown_from_peer}, from engine {unknown_from_engine}, "
             f"INC_MISMATCH {mismatches}, completion MSNs {tx_msns}")
    await finish(tb, "first contact", cycles, extra=extra)
    assert unknown_from_peer >= 1 and unknown_from_engine >= 1 and mismatches >= 1
    assert tx_msns == list(range(len(tx_msns))), "MSNs under the learned incarnation do not restart at 0"


@cocotb.test()
async def test_first_contact_reordered(dut):
    tb = Testbench(dut, seed=402, peer_count=1, delay=100, jitter=600)
    await tb.start()
    # one multi-packet message as the first contact: its ACK UNKNOWN answers come back out of order
    tb.post_rtl(1, 4 * 4096)
    cycles = await tb.drain()
    unknown = tb.count_headers(defs.ACK, defs.ACK_UNKNOWN)
    await finish(tb, "first contact, reordered", cycles, extra=f"ACK UNKNOWN to engine {unknown}")


@cocotb.test()
async def test_first_contact_long_message(dut):
    tb = Testbench(dut, seed=403, peer_count=1, ready_percent=10, delay=60, jitter=0)
    await tb.start()
    # the peer's incarnation is learned while the long message is still being sent, then new messages follow
    tb.post_rtl(1, 1)
    tb.post_rtl(1, 96 * 1024)
    await wait_until(dut.clk, lambda: tb.count_headers(defs.ACK, defs.ACK_UNKNOWN), "ACK UNKNOWN", step=4)
    sent_before = sum(1 for _, h in tb.tx.log if h.type == defs.DATA and h.msg_len == 96 * 1024)
    tb.post_rtl(1, 20000)
    tb.post_rtl(1, 1)
    cycles = await tb.drain()
    await finish(tb, "first contact during a long message", cycles,
                 extra=f"long message packets sent before the first ACK UNKNOWN {sent_before}")


# malformed headers


@cocotb.test()
async def test_malformed_headers(dut):
    tb = Testbench(dut, seed=501, peer_count=1)
    await tb.start()
    peer = tb.peers[1]
    before = await tb.host.read_malformed()
    rx_before = await tb.host.read("RX_HEADERS")
    tx_before = len(tb.tx.log)

    expected = [0] * defs.MALF_N
    with_payload = 0
    for case in malformed.CASES:
        header, payload = malformed.build(case, tb.local_id, peer.endpoint_id, tb.incarnation, peer.incarnation)
        assert malformed_reason(header, len(payload), tb.local_id) == case["reason"], case["name"]
        expected[defs.MALF_INDEX[case["reason"]]] += 1
        with_payload += bool(payload)
        tb.rx.push(Packet(header, payload))
    await tb.drain()
    await ClockCycles(dut.clk, 500)

    after = await tb.host.read_malformed()
    seen = [a - b for a, b in zip(after, before)]
    rx_headers = await tb.host.read("RX_HEADERS") - rx_before
    drops = tb.rx.stats["dropped_packets"]
    answers = len(tb.tx.log) - tx_before
    tb.log.info(f"malformed: {len(malformed.CASES)} headers, counters {seen}, expected {expected}, "
                f"DROP verdicts {drops} of {with_payload}, answers {answers}, RX_HEADERS +{rx_headers}")
    errors = tb.rx.errors_with_fields
    if seen != expected:
        errors.append(f"MALFORMED counters {seen}, expected {expected}")
    if drops != with_payload or tb.rx.outstanding:
        errors.append(f"DROP verdicts {drops}, expected {with_payload}; {len(tb.rx.outstanding)} without verdict")
    if answers:
        errors.append(f"engine answered malformed headers: {[h.describe() for _, h in tb.tx.log[tx_before:]][:4]}")
    if tb.rx.delivered or tb.host.completions:
        errors.append("a malformed header delivered or completed something")
    for error in errors:
        tb.log.error(error)
    assert not errors, errors[0]

    # the engine still works afterwards
    tb.post_peer(1, 3000)
    tb.post_rtl(1, 3000)
    cycles = await tb.drain()
    await finish(tb, "after malformed headers", cycles)


@cocotb.test()
async def test_bad_command(dut):
    tb = Testbench(dut, seed=502, peer_count=1)
    await tb.start()
    bad = [
        Command(address=0, length=0, dst_id=1, cookie=0xBAD0),
        Command(address=0, length=(1 << 20) + 1, dst_id=1, cookie=0xBAD1),
        Command(address=0, length=100, dst_id=1024, cookie=0xBAD2),
    ]
    for command in bad:
        tb.post_raw_command(command)
    good = tb.post_rtl(1, 100)
    await tb.drain()
    completions = {c.cookie: c for c in tb.rtl_completions()}
    errors = []
    for command in bad:
        completion = completions.pop(command.cookie, None)
        expected = (defs.CPL_KIND_TX, defs.ST_BAD_COMMAND, 0, command.dst_id, command.length)
        seen = completion and (completion.kind, completion.status, completion.msn, completion.peer_id, completion.length)
        if seen != expected:
            errors.append(f"command {command} completed as {completion and completion.describe()}")
    counter = await tb.host.read("BAD_COMMAND")
    error_register = await tb.host.read("ERROR")
    tb.log.info(f"bad commands: BAD_COMMAND {counter}, ERROR {error_register:#x}")
    if counter != len(bad) or not error_register & ERROR_BAD_COMMAND:
        errors.append(f"BAD_COMMAND counter {counter}, ERROR {error_register:#x}")
    await tb.host.write("ERROR", ERROR_BAD_COMMAND)
    if (await tb.host.read("ERROR")) & ERROR_BAD_COMMAND:
        errors.append("ERROR.BAD_COMMAND not cleared by writing 1")
    good_completion = completions.pop(good, None)
    if good_completion is None or good_completion.status != defs.ST_OK:
        errors.append(f"good command completed as {good_completion and good_completion.describe()}")
    for error in errors:
        tb.log.error(error)
    assert not errors, errors[0]


# backpressure and random start


@cocotb.test()
async def test_backpressure_everywhere(dut):
    tb = Testbench(dut, seed=601, peer_count=16, ready_percent=35, axi_ready_percent=40, delay=100, jitter=400)
    await tb.start()
    cycles = await both_ways(tb, 601, messages_each_way=160)
    await finish(tb, "backpressure on every output", cycles)


@cocotb.test()
async def test_random_start(dut):
    tb = Testbench(dut, seed=701, peer_count=8, ready_percent=70, axi_ready_percent=70)
    await tb.start()
    tb.log.info(f"outputs before the first reset edge: {tb.power_up_outputs}")
    cycles = await both_ways(tb, 701, messages_each_way=40, peer_count=8)
    await finish(tb, "start from random state", cycles)


# resets


async def check_reset_values(tb):
    errors = []
    for name, value in RESET_VALUES.items():
        seen = await tb.host.read(name)
        if seen != value:
            errors.append(f"{name} = {seen:#x} after reset, expected {value:#x}")
    for index, expected in enumerate(Config().cutoff):
        seen = await tb.host.read(REG["CUTOFF0"] + 4 * index)
        if seen != expected:
            errors.append(f"CUTOFF[{index}] = {seen} after reset, expected {expected}")
    for name in ("RX_HEADERS", "TX_HEADERS", "RX_DELIVERED", "TX_COMPLETED", "BUSY_SENT", "DATA_DROPPED",
                 "CTRL_DROPPED", "RETRANSMITTED", "INC_MISMATCH", "STALE_INC", "BAD_COMMAND"):
        seen = await tb.host.read(name)
        if seen:
            errors.append(f"{name} = {seen} after reset")
    if any(await tb.host.read_malformed()):
        errors.append("MALFORMED counters not 0 after reset")
    return errors


@cocotb.test()
async def test_reset_alone(dut):
    tb = Testbench(dut, seed=801, peer_count=1)
    await tb.start(enable=False)
    await tb.host.wait_init_done()
    errors = await check_reset_values(tb)
    status = await tb.host.read("STATUS")
    tb.log.info(f"after the first reset: STATUS {status:#x}")

    # change settings, run one message, then reset again with nothing in flight
    await tb.enable({"DATA_GAP": 5, "PRIO_SPLIT": 3})
    tb.post_rtl(1, 700)
    tb.post_peer(1, 700)
    cycles = await tb.drain()
    await finish(tb, "before the second reset", cycles)
    await tb.reset_engine(new_incarnation=tb.incarnation + 1, restart=False)
    await tb.host.wait_init_done()
    errors += await check_reset_values(tb)
    status = await tb.host.read("STATUS")
    if status != STATUS_INIT_DONE | STATUS_IDLE:
        errors.append(f"STATUS {status:#x} after the second reset, expected INIT_DONE and IDLE")
    for error in errors:
        tb.log.error(error)
    assert not errors, errors[0]

    await tb.enable()
    tb.post_rtl(1, 5000)
    tb.post_peer(1, 5000)
    cycles = await tb.drain()
    # the peer still knows the old incarnation, so its first message can end PEER_RESET
    await finish(tb, "after reset alone", cycles, epoch=1, allow_peer_reset=True)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    tb = Testbench(dut, seed=901, peer_count=8, delay=150, jitter=300)
    await tb.start()
    rng = random.Random(901)
    for _ in range(40):
        tb.post_peer(rng.randint(1, 8), draw_size(rng))
        tb.post_rtl(rng.randint(1, 8), draw_size(rng))
    # reset once a quarter of the messages into the engine are delivered
    await wait_until(dut.clk, lambda: len(tb.rx.delivered) >= 10, "ten deliveries at the engine")
    delivered_before = len(tb.rx.delivered)
    in_flight = len(tb.rx.outstanding) + len(tb.rx.queue) + len(tb.fabric.queue)
    old_incarnation = tb.incarnation
    await tb.reset_engine(new_incarnation=tb.incarnation + 7)

    for _ in range(30):
        tb.post_peer(rng.randint(1, 8), draw_size(rng))
        tb.post_rtl(rng.randint(1, 8), draw_size(rng))
    cycles = await tb.drain(max_cycles=3_000_000)

    # every peer message ends once at its peer: OK when delivered exactly once under the incarnation its
    # completion names, PEER_RESET when delivered at most once
    errors = []
    epoch_of_incarnation = {old_incarnation: 0, tb.incarnation: 1}
    delivered = collections.Counter((src_id, msn, rx_epoch) for src_id, msn, _, rx_epoch in tb.rx.delivered)
    delivered_payloads = collections.Counter((src_id, payload) for src_id, _, payload, _ in tb.rx.delivered)
    posted_payloads = collections.Counter((peer_id, entry["payload"]) for (peer_id, _), entry in tb.peer_posted.items())
    outcomes = collections.Counter()
    for (peer_id, cookie), entry in tb.peer_posted.items():
        completions = [c for c in tb.peers[peer_id].completions if c.kind == defs.CPL_KIND_TX and c.cookie == cookie]
        if len(completions) != 1:
            errors.append(f"peer {peer_id} message {cookie}: {len(completions)} completions")
            continue
        completion = completions[0]
        outcomes[defs.STATUS_NAMES.get(completion.status, completion.status)] += 1
        if completion.status == defs.ST_OK:
            key = (peer_id, completion.msn, epoch_of_incarnation.get(completion.peer_inc))
            if delivered[key] != 1:
                errors.append(f"peer {peer_id} message {cookie}: OK with {delivered[key]} deliveries")
        elif completion.status != defs.ST_PEER_RESET:
            errors.append(f"peer {peer_id} message {cookie}: {completion.describe()}")
    for key, copies in delivered_payloads.items():
        if copies > posted_payloads[key]:
            errors.append(f"message of {len(key[1])} bytes from peer {key[0]} delivered {copies} times, "
                          f"posted {posted_payloads[key]} times")

    # engine messages: never delivered more often than posted (short payloads can repeat)
    posted_copies = collections.Counter((entry["dst"], entry["payload"]) for entry in tb.rtl_posted.values())
    delivered_copies = collections.Counter(
        (peer.endpoint_id, d.payload) for peer in tb.peers.values() for d in peer.deliveries if d.src_id == tb.local_id
    )
    for key, copies in delivered_copies.items():
        if copies > posted_copies[key]:
            errors.append(f"engine message of {len(key[1])} bytes to peer {key[0]} delivered {copies} times, "
                          f"posted {posted_copies[key]} times")
    for error in errors[:20]:
        tb.log.error(error)
    tb.log.info(f"reset in mid-traffic: {delivered_before} delivered and {in_flight} packets in flight at the reset, "
                f"peer outcomes {dict(outcomes)}, "
                f"rx packets lost at reset {tb.rx.stats['lost_at_reset']}, "
                f"tx halves discarded {tb.tx.stats['discarded_at_reset'] + tb.tx.stats['discarded_unpaired']}")
    assert not errors, errors[0]
    await finish(tb, "after reset in mid-traffic", cycles, epoch=1, allow_peer_reset=True)


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    tb = Testbench(dut, seed=1001, peer_count=1)
    peer = tb.peers[1]
    payload = payload_for(1, 77, 200)
    header = Header(type=defs.DATA, priority=7, src_id=1, dst_id=tb.local_id, src_inc=peer.incarnation,
                    dst_inc=tb.incarnation, msn=0, handle=0x21, msg_len=200, offset=0, length=200)
    read_result = {}

    async def read_status_by_hand():
        # the AXI-Lite master is idle and leaves the read channel alone meanwhile
        dut.s_axil_araddr.value = REG["STATUS"]
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
        for _ in range(20000):
            await RisingEdge(dut.clk)
            if str(dut.s_axil_arvalid.value) == "1" and str(dut.s_axil_arready.value) == "1":
                read_result["address_cycle"] = tb.cycle
                dut.s_axil_arvalid.value = 0
            if str(dut.s_axil_rvalid.value) == "1":
                read_result["status"] = int(dut.s_axil_rdata.value)
                read_result["data_cycle"] = tb.cycle
                break
        read_result["done"] = True

    def offer_in_first_cycle():
        # header and STATUS read both valid at the first edge after reset
        tb.rx.queue.append(Packet(header, payload))
        tb.rx.drive(True)
        cocotb.start_soon(read_status_by_hand())

    release_cycle = []
    await tb.start(enable=False, on_release=lambda: (release_cycle.append(tb.cycle), offer_in_first_cycle()))
    while "done" not in read_result:
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    tb.host.axil.read_if.r_channel.clear()
    assert "status" in read_result, "the STATUS read offered in the first cycle after reset got no answer"
    tb.log.info(f"first cycle after reset: STATUS read {read_result['status']:#x}, reset released after cycle "
                f"{release_cycle[0]}, address accepted at cycle {read_result.get('address_cycle')}, data at cycle "
                f"{read_result['data_cycle']}")
    errors = []
    # registers answer during the init sequence, which lasts over a thousand cycles, so INIT_DONE still reads 0
    if read_result["status"] & STATUS_INIT_DONE:
        errors.append(f"STATUS read in the first cycle after reset showed INIT_DONE {read_result['status']:#x} "
                      f"(address accepted at cycle {read_result.get('address_cycle')})")

    accepted_early = tb.rx.first_accept_cycle
    await tb.host.wait_init_done()
    await ClockCycles(dut.clk, 50)
    assert tb.rx.first_accept_cycle is None, f"header accepted at cycle {accepted_early} before ENABLE"
    enable_cycle = tb.cycle
    await tb.enable()
    cycles = await tb.drain()
    assert tb.rx.first_accept_cycle is not None and tb.rx.first_accept_cycle > enable_cycle
    tb.log.info(f"header offered in the first cycle accepted at cycle {tb.rx.first_accept_cycle}, ENABLE written "
                f"from cycle {enable_cycle}")
    errors += tb.rx.errors_with_fields + tb.reset_violations
    if len(tb.rx.delivered) != 1 or tb.rx.delivered[0][2] != payload:
        errors.append(f"header offered in the first cycle: {len(tb.rx.delivered)} deliveries")
    acks = [h for _, h in tb.tx.log if h.type == defs.ACK and h.code == defs.ACK_OK and h.dst_id == 1 and h.msn == 0]
    if len(acks) != 1:
        errors.append(f"engine sent {len(acks)} ACK OK for the header offered in the first cycle")
    tb.log.info(f"first cycle after reset: delivered and acknowledged in {cycles} cycles")
    for error in errors:
        tb.log.error(error)
    assert not errors, errors[0]
