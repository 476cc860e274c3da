import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from env.neighbours import TIMER_ANSWERS, ReadyPattern
from env.pair import ENGINE_IDS, FIRST_PEER_ID, PairTestbench
from env.testbench import wait_until
from env.traffic import draw_size
from model import defs
from model.config import REG, STATUS_INIT_DONE

warnings.filterwarnings("ignore", category=DeprecationWarning)

PEER_COUNT = 2


def log_errors(tb, errors):
    for error in errors[:25]:
        tb.log.error(error)


def post_random(tb, rng, count, sizes=None, peers=True):
    """Each engine posts to the other engine and to the model peers, the peers post to both engines."""
    targets = {name: [ENGINE_IDS[other] for other in ENGINE_IDS if other != name] for name in ENGINE_IDS}
    peer_ids = list(tb.peers) if peers else []
    for _ in range(count):
        for name in ENGINE_IDS:
            choices = targets[name] * 3 + peer_ids
            tb.post(name, rng.choice(choices), sizes(rng) if sizes else draw_size(rng), misalign=rng.randrange(32))
        for peer_id in peer_ids:
            if rng.random() < 0.5:
                tb.post_peer(peer_id, rng.choice(list(ENGINE_IDS.values())), sizes(rng) if sizes else draw_size(rng))


async def engines_and_model_agree(dut, seed, drop_rate=0.0, duplicate_rate=0.0, messages=150):
    tb = PairTestbench(dut, seed=seed, peer_count=PEER_COUNT, ready_percent=80, axi_ready_percent=80, delay=200,
                       jitter=400, drop_rate=drop_rate, duplicate_rate=duplicate_rate, watchdog_cycles=60000)
    await tb.start()
    rng = random.Random(seed)
    post_random(tb, rng, messages)
    cycles = await tb.drain(max_cycles=4_000_000)
    model_status = tb.model_outcome()
    errors, statuses = await tb.check_lossless(model_status, TIMER_ANSWERS)
    tb.log.info(f"{cycles} cycles; completions by status {dict(statuses)}; {tb.summary()}")
    log_errors(tb, errors)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


# use case 3, two engines through the fabric model


@cocotb.test()
async def test_pair_both_ways(dut):
    await engines_and_model_agree(dut, seed=3101)


@cocotb.test()
async def test_pair_lossy(dut):
    await engines_and_model_agree(dut, seed=3201, drop_rate=0.01, duplicate_rate=0.005)


# reset of one engine alone between the two


def incarnation_epochs(tb, engine):
    first = engine.incarnation - engine.epoch
    return {first + epoch: epoch for epoch in range(engine.epoch + 1)}


def check_after_reset(tb, reset_engine):
    """Every message ends delivered once or failed at its sender, never lost silently or delivered twice."""
    errors = []
    outcomes = collections.Counter()
    delivered_payloads = collections.Counter()
    for engine in tb.engines.values():
        for src_id, _, payload, _ in engine.rx.delivered:
            delivered_payloads[(src_id, engine.endpoint_id, payload)] += 1
    for peer in tb.peers.values():
        for delivery in peer.deliveries:
            delivered_payloads[(delivery.src_id, peer.endpoint_id, delivery.payload)] += 1
    posted_payloads = collections.Counter(
        (sender_id, entry["dst"], entry["payload"]) for sender_id, _, entry in tb.all_posted()
    )
    for key, copies in delivered_payloads.items():
        if copies > posted_payloads[key]:
            errors.append(f"{len(key[2])} bytes {key[0]}->{key[1]} delivered {copies} times, posted {posted_payloads[key]}")

    # MSNs restart with a new sender incarnation, so a delivery is known by its payload too
    rtl_delivered = {
        engine.endpoint_id: collections.Counter(
            (src, msn, epoch, payload) for src, msn, payload, epoch in engine.rx.delivered
        )
        for engine in tb.engines.values()
    }
    peer_delivered = {
        peer.endpoint_id: collections.Counter((d.src_id, d.msn, d.src_inc, d.payload) for d in peer.deliveries)
        for peer in tb.peers.values()
    }
    tx_completions = collections.defaultdict(list)
    for sender_id in list(tb.by_id) + list(tb.peers):
        if sender_id in tb.by_id:
            completions = tb.by_id[sender_id].completions(defs.CPL_KIND_TX, history=True)
        else:
            completions = tb.tx_completions_of(sender_id)
        for completion in completions:
            tx_completions[(sender_id, completion.cookie)].append(completion)

    for sender_id, cookie, entry in tb.all_posted():
        name = f"{sender_id}->{entry['dst']} cookie {cookie:#x}"
        completions = tx_completions.pop((sender_id, cookie), [])
        sender = tb.by_id.get(sender_id)
        lost_with_sender = sender is reset_engine and (entry["epoch"] < sender.epoch or not entry["on_ring"])
        if lost_with_sender and not completions:
            # the reset loses the sender's own messages without a completion
            outcomes["lost with their sender"] += 1
            continue
        if len(completions) != 1:
            errors.append(f"message {name}: {len(completions)} completions")
            continue
        completion = completions[0]
        outcomes[defs.STATUS_NAMES.get(completion.status, completion.status)] += 1
        if completion.status == defs.ST_OK:
            dst_id = entry["dst"]
            if dst_id in tb.by_id:
                epoch = incarnation_epochs(tb, tb.by_id[dst_id]).get(completion.peer_inc)
                count = rtl_delivered[dst_id][(sender_id, completion.msn, epoch, entry["payload"])]
            else:
                sender_inc = sender.incarnation - sender.epoch + entry["epoch"] if sender else tb.peers[sender_id].incarnation
                count = peer_delivered[dst_id][(sender_id, completion.msn, sender_inc, entry["payload"])]
            if count != 1:
                errors.append(f"message {name}: OK with {count} deliveries under incarnation {completion.peer_inc}")
        elif completion.status not in (defs.ST_PEER_RESET, defs.ST_TIMEOUT):
            errors.append(f"message {name}: {completion.describe()}")
    for key, completions in tx_completions.items():
        errors.append(f"completion nobody expected at {key[0]}: {[c.describe() for c in completions]}")
    return errors, outcomes


def check_pairings(engine, tb):
    """A header is only joined with the descriptor of its own packet."""
    errors = []
    ranges = sorted((entry["address"], len(entry["payload"]), cookie) for cookie, entry in engine.posted.items())
    starts = [address for address, _, _ in ranges]
    handles = collections.defaultdict(set)
    import bisect

    for header, descriptor in engine.tx.pairings:
        index = bisect.bisect_right(starts, descriptor.address) - 1
        if index < 0:
            errors.append(f"descriptor at {descriptor.address:#x} outside every payload")
            continue
        address, length, cookie = ranges[index]
        offset = descriptor.address - address
        if offset >= length or header.msg_len != length or header.offset != offset or header.src_inc != descriptor.incarnation:
            errors.append(f"engine {engine.name}: header {header.describe()} joined with the payload of cookie "
                          f"{cookie:#x} at offset {offset} (descriptor incarnation {descriptor.incarnation})")
        handles[(cookie, header.src_inc)].add(header.handle)
    for key, seen in handles.items():
        if len(seen) > 1:
            errors.append(f"engine {engine.name}: cookie {key[0]:#x} sent under handles {sorted(seen)}")
    return errors


async def reset_one_engine(dut, name, seed):
    tb = PairTestbench(dut, seed=seed, peer_count=PEER_COUNT, ready_percent=80, axi_ready_percent=80, delay=150,
                       jitter=300, watchdog_cycles=60000)
    await tb.start()
    engine = tb.engines[name]
    other = tb.engines["b" if name == "a" else "a"]
    rng = random.Random(seed)
    post_random(tb, rng, 60)

    # reset once the other engine has taken a quarter of this engine's messages
    await wait_until(dut.clk, lambda: sum(1 for src, *_ in other.rx.delivered if src == engine.endpoint_id) >= 10,
                     "ten deliveries at the other engine")

    # hold the payload descriptors back so headers wait for partners when the reset hits, and hold received
    # headers so that one is offered in the first cycle after the reset
    engine.tx.desc_ready = ReadyPattern(seed + 5, 0)
    engine.offer_headers = False
    await ClockCycles(dut.clk, 300)
    await wait_until(dut.clk, lambda: engine.rx.queue, "a received header waiting", step=1)
    waiting = (len(engine.tx.headers), len(engine.tx.descriptors))

    first_cycle = {}
    header_offered = []

    def access_in_first_cycle():
        engine.offer_headers = True
        engine.rx.drive(True)
        header_offered.append(engine.rx.offered is not None)
        cocotb.start_soon(read_status_by_hand(tb, engine, first_cycle))

    await tb.reset_engine(engine, on_release=access_in_first_cycle, restart=False)
    engine.tx.desc_ready = ReadyPattern(seed + 6, 80)
    while "done" not in first_cycle:
        await RisingEdge(dut.clk)
    await engine.host.wait_init_done()
    await ClockCycles(dut.clk, 50)
    taken_before_enable = engine.rx.stats["headers"] - first_cycle["headers_at_release"]
    await tb.enable(engine)

    post_random(tb, rng, 40)
    cycles = await tb.drain(max_cycles=4_000_000)

    errors, outcomes = check_after_reset(tb, engine)
    errors += check_pairings(engine, tb) + check_pairings(other, tb)
    errors += await tb.engine_checks(TIMER_ANSWERS)
    if not waiting[0]:
        errors.append("no header was waiting for its descriptor when the reset hit, the pairing case did not run")
    if "status" not in first_cycle:
        errors.append("the STATUS read offered in the first cycle after reset got no answer")
    if not header_offered or not header_offered[0]:
        errors.append("no header was offered in the first cycle after reset")
    if taken_before_enable:
        errors.append(f"{taken_before_enable} headers accepted after the reset before ENABLE")
    tb.log.info(
        f"reset of engine {name} alone: {cycles} cycles after it; outcomes {dict(outcomes)}; headers and descriptors "
        f"waiting for partners at the reset {waiting}; discarded unpaired halves {engine.tx.stats['discarded_unpaired']}; "
        f"first-cycle STATUS read {first_cycle.get('status', 'none')} (address accepted at cycle "
        f"{first_cycle.get('address_cycle')}, reset released at {first_cycle.get('release_cycle')}); {tb.summary()}"
    )
    log_errors(tb, errors)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def read_status_by_hand(tb, engine, result):
    view = engine.view
    result["release_cycle"] = tb.cycle
    result["headers_at_release"] = engine.rx.stats["headers"]
    view.s_axil_araddr.value = REG["STATUS"]
    view.s_axil_arprot.value = 0
    view.s_axil_arvalid.value = 1
    view.s_axil_rready.value = 1
    for _ in range(20000):
        await RisingEdge(tb.dut.clk)
        if str(view.s_axil_arvalid.value) == "1" and str(view.s_axil_arready.value) == "1":
            result["address_cycle"] = tb.cycle
            view.s_axil_arvalid.value = 0
        if str(view.s_axil_rvalid.value) == "1":
            result["status"] = int(view.s_axil_rdata.value)
            break
    await RisingEdge(tb.dut.clk)
    engine.host.axil.read_if.r_channel.clear()
    result["done"] = True


@cocotb.test()
async def test_pair_reset_a(dut):
    await reset_one_engine(dut, "a", seed=3301)


@cocotb.test()
async def test_pair_reset_b(dut):
    await reset_one_engine(dut, "b", seed=3401)
