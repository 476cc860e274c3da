import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from env.host import CPL_ENTRY_BYTES, CPL_RING_BASE
from env.neighbours import TIMER_ANSWERS, ReadyPattern, signal_int
from env.pair import ENGINE_IDS, FIRST_PEER_ID, PairTestbench
from env.testbench import wait_until
from env.traffic import draw_size
from model import defs
from model.config import REG, STATUS_INIT_DONE
from model.wire import decode_completion

warnings.filterwarnings("ignore", category=DeprecationWarning)

PEER_COUNT = 2
SLOW_HOST_MESSAGES = 100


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


# slow software with 16-entry rings, and messages looped back to their own engine


# receive neighbour buffer, in headers, past which arrivals are dropped
NEIGHBOUR_DEPTH = 4


def completions_waiting(host):
    mask = (1 << host.cpl_size_log2) - 1
    waiting = []
    for step in range(1 << host.cpl_size_log2):
        index = (host.cpl_cons + step) & mask
        word = int.from_bytes(host.ram.read(CPL_RING_BASE + index * CPL_ENTRY_BYTES, CPL_ENTRY_BYTES), "little")
        completion, phase = decode_completion(word)
        if phase != 1 - (((host.cpl_cons + step) >> host.cpl_size_log2) & 1):
            break
        waiting.append(completion)
    return waiting


class SlowHostPair(PairTestbench):
    """Software that comes back to its rings after random gaps, some longer than the give-up time, and then takes
    only a few completions, so that the completion ring is often full."""

    def __init__(self, dut, seed, **options):
        super().__init__(dut, seed=seed, **options)
        self.host_rng = random.Random(seed + 77)
        self.slow = True
        self.visits = collections.Counter()
        self.full_visits = collections.Counter()
        self.dropped = collections.defaultdict(list)
        self.stalls = collections.defaultdict(list)
        self.stalled_since = {}
        for engine in self.engines.values():
            self._bound_neighbour(engine)
        self.cycle_hooks.append(self._watch_inputs)

    def _bound_neighbour(self, engine):
        push = engine.rx.push

        def push_or_drop(packet):
            if len(engine.rx.queue) >= NEIGHBOUR_DEPTH:
                self.dropped[engine.name].append((self.cycle, packet.header))
                return
            push(packet)

        engine.rx.push = push_or_drop

    def _watch_inputs(self, cycle):
        for engine in self.engines.values():
            view = engine.view
            held = str(view.s_axis_rx_hdr_tvalid.value) == "1" and str(view.s_axis_rx_hdr_tready.value) != "1"
            if held and engine.name not in self.stalled_since:
                self.stalled_since[engine.name] = cycle
            elif not held and engine.name in self.stalled_since:
                self.stalls[engine.name].append((self.stalled_since.pop(engine.name), cycle))

    def _visit_gap(self):
        if not self.slow:
            return self.host_period
        if self.host_rng.random() < 0.25:
            return self.host_rng.randint(8000, 30000)
        return self.host_rng.randint(100, 1200)

    async def _host_loop(self, engine):
        host = engine.host
        while True:
            await ClockCycles(self.dut.clk, self._visit_gap())
            if engine.in_reset or not engine.enabled or engine.host_paused:
                continue
            engine.host_busy = True
            waiting = completions_waiting(host)
            self.visits[engine.name] += 1
            self.full_visits[engine.name] += len(waiting) == 1 << host.cpl_size_log2
            taken = waiting[: self.host_rng.randint(1, 8)] if self.slow else waiting
            if taken:
                host.completions.extend(taken)
                host.cpl_cons = (host.cpl_cons + len(taken)) & 0xFFFFFFFF
                self.progress()
                await host.release_completions()
            if engine.backlog:
                cmd_cons = await host.read("CMD_CONS")
                posted = False
                while engine.backlog and host.ring_space(cmd_cons) > 0:
                    host.write_command(engine.backlog.popleft())
                    posted = True
                if posted:
                    await host.ring_doorbell()
                    self.progress()
            engine.host_busy = False

    def long_stalls(self, cycles):
        return {name: sum(1 for start, end in runs if end - start >= cycles) for name, runs in self.stalls.items()}


@cocotb.test()
async def test_pair_slow_host_loopback(dut):
    seed = 3601
    tb = SlowHostPair(dut, seed, ready_percent=80, axi_ready_percent=80, delay=150, jitter=300,
                      watchdog_cycles=60000, cmd_size_log2=4, cpl_size_log2=4)
    await tb.start()
    rng = random.Random(seed)
    for _ in range(SLOW_HOST_MESSAGES):
        for name, engine_id in ENGINE_IDS.items():
            other = next(other_id for other_id in ENGINE_IDS.values() if other_id != engine_id)
            dst_id = engine_id if rng.random() < 0.7 else other
            tb.post(name, dst_id, draw_size(rng), misalign=rng.randrange(32))
    cycles = await tb.drain(max_cycles=600_000)

    # software catches up, so that every completion the engines hold reaches the ring
    tb.slow = False
    last = None
    while last != sum(len(engine.host.completions) for engine in tb.engines.values()):
        last = sum(len(engine.host.completions) for engine in tb.engines.values())
        await ClockCycles(dut.clk, 2000)

    errors, statuses = await tb.check_lossless(timer_answers=TIMER_ANSWERS, failures_agree=True)
    tick = tb.engines["a"].config.tick_cycles
    long_stalls = tb.long_stalls(2 * tick)
    for name in ENGINE_IDS:
        if not tb.full_visits[name]:
            errors.append(f"engine {name}: ring never full at a visit of software, so the case did not run")
    tb.log.info(
        f"{cycles} cycles; completions by status {dict(statuses)}; host visits {dict(tb.visits)}, ring full at "
        f"{dict(tb.full_visits)}; input stalls of two ticks or more {long_stalls}, longest "
        f"{ {name: max((end - start for start, end in runs), default=0) for name, runs in tb.stalls.items()} } "
        f"cycles; headers dropped by the neighbours { {name: len(drops) for name, drops in tb.dropped.items()} }; "
        f"{tb.summary()}"
    )
    log_errors(tb, errors)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# the descriptor output of one engine held for three give-up times, with traffic both ways

HOLD_GIVE_UPS = 3


class HoldWatch:
    """Cycles of the postings, deliveries and TX completions taken by software at both engines."""

    def __init__(self, tb):
        self.tb = tb
        self.posted_at = {}
        self.delivered_at = {name: [] for name in tb.engines}
        self.completed_at = {}
        tb.cycle_hooks.append(self._stamp_deliveries)
        for engine in tb.engines.values():
            self._stamp_completions(engine)

    def post(self, name, dst_id, length):
        cookie = self.tb.post(name, dst_id, length)
        self.posted_at[(self.tb.engines[name].endpoint_id, cookie)] = self.tb.cycle
        return cookie

    def _stamp_deliveries(self, cycle):
        for engine in self.tb.engines.values():
            stamps = self.delivered_at[engine.name]
            stamps += [(cycle, src_id, msn) for src_id, msn, _, _ in engine.rx.delivered[len(stamps):]]

    def _stamp_completions(self, engine):
        take = engine.host.take_completions

        def take_and_stamp():
            taken = take()
            for completion in taken:
                if completion.kind == defs.CPL_KIND_TX:
                    self.completed_at[(engine.endpoint_id, completion.cookie)] = self.tb.cycle
            return taken

        engine.host.take_completions = take_and_stamp

    def delivery_cycle(self, receiver, src_id, msn):
        return next((cycle for cycle, src, number in self.delivered_at[receiver.name]
                     if src == src_id and number == msn), None)

    def sent(self, engine, dst_id, msn, kind, code, receiver):
        return [cycle for cycle, h in engine.tx.log
                if h.type == kind and h.code == code and h.receiver == receiver and h.dst_id == dst_id
                and h.msn == msn]


def disagreement_figures(watch, sender, receiver, cookie, completion):
    """Cycles at which a message that its receiver delivered and its sender did not end OK was posted, first sent,
    delivered, answered and given up."""
    msn = completion.msn
    first_sent = next((cycle for cycle, h in sender.tx.log if h.type == defs.DATA and not h.receiver
                       and h.dst_id == receiver.endpoint_id and h.msn == msn), None)
    acks = watch.sent(receiver, sender.endpoint_id, msn, defs.ACK, defs.ACK_OK, 1)
    aborts = watch.sent(sender, receiver.endpoint_id, msn, defs.ACK, defs.ACK_ABORTED, 0)
    gave_up = aborts[0] if aborts else None
    answers = [(cycle, h) for cycle, h in sender.rx.accept_log if h.receiver and h.src_id == receiver.endpoint_id
               and h.msn == msn]
    acks_taken = [cycle for cycle, h in answers if h.type == defs.ACK and h.code == defs.ACK_OK]
    return {
        "cookie": f"{cookie:#x}",
        "msn": msn,
        "bytes": completion.length,
        "status": defs.STATUS_NAMES[completion.status],
        "posted": watch.posted_at.get((sender.endpoint_id, cookie)),
        "first sent": first_sent,
        "delivered": watch.delivery_cycle(receiver, sender.endpoint_id, msn),
        "last answer taken before the give-up": max((c for c, _ in answers if gave_up is None or c < gave_up),
                                                     default=None),
        "gave up (ACK ABORTED left)": gave_up,
        "completion taken": watch.completed_at.get((sender.endpoint_id, cookie)),
        "first ACK OK left the receiver": acks[0] if acks else None,
        "first ACK OK taken": acks_taken[0] if acks_taken else None,
    }


@cocotb.test()
async def test_pair_descriptors_held(dut):
    # Engine a is X, whose TX descriptor output is held, and engine b is Y. Both have exchanged a 100-byte and a
    # 12,288-byte message first. Through the hold each engine posts a 100-byte message at every give-up time and
    # a 12,288-byte one at the first two.
    seed = 3701
    tb = PairTestbench(dut, seed=seed, watchdog_cycles=60000)
    await tb.start(registers={"TICK_CYCLES": 40})
    watch = HoldWatch(tb)
    held, other = tb.engines["a"], tb.engines["b"]
    destinations = {"a": other.endpoint_id, "b": held.endpoint_id}

    # first contact, then three packets each way
    for length in (100, 3 * defs.MTU):
        for name, dst_id in destinations.items():
            watch.post(name, dst_id, length)
        await tb.drain(max_cycles=100_000)
    before_hold = set(held.posted)

    # the hold
    give_up = held.config.give_up * held.config.tick_cycles
    held.tx.desc_ready.percent = 0
    held_at = tb.cycle
    for step in range(HOLD_GIVE_UPS):
        for name, dst_id in destinations.items():
            watch.post(name, dst_id, 100)
            if step < 2:
                watch.post(name, dst_id, 3 * defs.MTU)
        await ClockCycles(dut.clk, give_up)
    released_at = tb.cycle
    waiting_at_release = signal_int(held.view.m_axis_tx_desc_tvalid)
    held.tx.desc_ready.percent = 80
    cycles = await tb.drain(max_cycles=200_000)
    await ClockCycles(dut.clk, 2000)
    for engine in tb.engines.values():
        engine.host.take_completions()

    errors, statuses = await tb.check_lossless(timer_answers=TIMER_ANSWERS, failures_agree=True)

    # X's own messages: those held past their limit end TIMEOUT, which the agreement above keeps undelivered
    x_completions = {c.cookie: c for c in held.completions(defs.CPL_KIND_TX)}
    for cookie, entry in held.posted.items():
        completion = x_completions.get(cookie)
        expected = (defs.ST_OK,) if cookie in before_hold else (defs.ST_OK, defs.ST_TIMEOUT)
        if completion is None or completion.status not in expected:
            when = "before the hold" if cookie in before_hold else "during the hold"
            errors.append(f"message of X {cookie:#x} ({len(entry['payload'])} bytes, posted {when}): "
                          f"{completion.describe() if completion else 'no TX completion'}, expected "
                          f"{' or '.join(defs.STATUS_NAMES[status] for status in expected)}")

    # agreement on Y's messages, with the figures of every one that X delivered and Y did not end OK
    figures = []
    y_completions = {c.cookie: c for c in other.completions(defs.CPL_KIND_TX)}
    for cookie in other.posted:
        completion = y_completions.get(cookie)
        if completion is None or completion.status == defs.ST_OK:
            continue
        if watch.delivery_cycle(held, other.endpoint_id, completion.msn) is not None:
            figures.append(disagreement_figures(watch, other, held, cookie, completion))
    for figure in figures:
        errors.append(f"message of Y {figure['cookie']} ({figure['bytes']} bytes) to X, with X's descriptor output "
                      f"held from cycle {held_at} to {released_at}: Y ended it TX {figure['status']}, expected TX OK "
                      f"because X delivered it (cycles {figure})")

    # the case ran
    early = [(cycle, msn) for cycle, src, msn in watch.delivered_at["b"]
             if src == held.endpoint_id and held_at <= cycle < released_at]
    if not waiting_at_release or early:
        errors.append(f"descriptor valid {waiting_at_release} at the release and {len(early)} messages of X "
                      f"delivered at Y during the hold, expected X's descriptors still waiting and none delivered")

    # control leaves X through the hold
    acks_in_hold = [cycle for cycle, h in held.tx.log if h.type == defs.ACK and h.code == defs.ACK_OK and h.receiver
                    and held_at <= cycle < released_at]
    if not acks_in_hold:
        errors.append(f"no ACK OK left X between cycles {held_at} and {released_at}, expected X's answers to pass "
                      f"its held descriptors")
    x_statuses = collections.Counter(defs.STATUS_NAMES[c.status] for c in x_completions.values())

    held_acks = {}
    for cycle, h in held.tx.log:
        if h.type == defs.ACK and h.code == defs.ACK_OK and h.receiver and cycle >= released_at:
            held_acks.setdefault(h.msn, cycle)
    tb.log.info(
        f"descriptor output of X held from cycle {held_at} to {released_at} ({HOLD_GIVE_UPS} give-up times of "
        f"{give_up} cycles), drained {cycles} cycles after the release; completions by status {dict(statuses)}; "
        f"X's statuses {dict(x_statuses)}; ACK OKs of X in the hold {len(acks_in_hold)}; "
        f"first ACK OK of X by MSN after the release {held_acks}; Y's messages delivered at X and not ended OK "
        f"{len(figures)}; {tb.summary()}"
    )
    for figure in figures:
        tb.log.info(f"disagreement {figure}")
    log_errors(tb, errors)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
