import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from inbound_bench import COMPLETION_DEPTH, QUEUE_DEPTH, Bench, Message, gop_word, set_unsched, start
from inbound_model import (DRAIN_TICKS, EV_DATA, EV_DONE, EV_NEW, MTU, SLOTS, TIME_MOD, Config, code, defer_bound,
                           event_field, get)
from inbound_traffic import RandomTraffic

RESEND = code("BLN_TYPE_RESEND")
ACK = code("BLN_TYPE_ACK")


def ranges(bench, message, since=0, urgent=False):
    """RESEND ranges of one message that left after cycle `since`, with the tick they left at, and with the URGENT
    flag when asked."""
    out = []
    for now, cycle, word in bench.log["creq"]:
        if cycle < since or get(word, "BLN_CREQ_TYPE") != RESEND or get(word, "BLN_CREQ_MSN") != message.msn:
            continue
        start = get(word, "BLN_CREQ_OFFSET")
        item = (now, start, start + get(word, "BLN_CREQ_LENGTH"))
        out.append(item + (get(word, "BLN_CREQ_FLAG_URGENT"),) if urgent else item)
    return out


def ticks_after(later, earlier):
    return (later - earlier) % TIME_MOD


async def send(bench, ops):
    bench.script += ops
    await bench.run_until(lambda: not bench.script and bench.pending is None)
    await bench.settle()


def report(dut, bench, name):
    dut._log.info(f"{name}: admitted {bench.admitted} ops, {bench.expiries} expiries, checked {bench.checked} "
                  f"records, answers {bench.model.answers}, cycles {bench.cycle}")


async def run_traffic(bench, traffic, messages, limit=400000):
    bench.generator = traffic
    await bench.run_until(lambda: traffic.finished >= messages, limit)
    traffic.stop = True
    bench.generator = None
    await bench.settle()
    assert bench.model.outstanding() == 0
    assert bench.events == bench.model.drops, f"ev_data_dropped {bench.events}, model {bench.model.drops}"
    check_busy_events(bench)


def check_busy_events(bench):
    waiting = bench.model.answers["WAITING"]
    assert bench.busy_events == waiting, f"ev_busy_sent {bench.busy_events}, BUSY WAITING answers {waiting}"


# random traffic without loss, timers running


@cocotb.test()
async def test_random_messages(dut):
    bench = Bench(dut, seed=11, ready_rate=0.6)
    await start(dut, bench)
    await run_traffic(bench, RandomTraffic(bench, concurrency=6), 150)
    report(dut, bench, "random_messages")


@cocotb.test()
async def test_small_allowance_unaligned(dut):
    bench = Bench(dut, seed=23, cfg=Config(unsched=10000), ready_rate=0.5)
    await start(dut, bench)
    await run_traffic(bench, RandomTraffic(bench, concurrency=3), 150)
    report(dut, bench, "small_allowance")


@cocotb.test()
async def test_one_slot_back_to_back(dut):
    # one message at a time on two slots, offered every cycle with outputs always ready
    bench = Bench(dut, seed=37, cfg=Config(unsched=65536), ready_rate=1.0)
    await start(dut, bench)
    traffic = RandomTraffic(bench, concurrency=1, slot_pool=[5, 6], same_rate=1.0, always_close=True)
    await run_traffic(bench, traffic, 60)
    gaps = [later - earlier for earlier, later in zip(bench.admit_cycles, bench.admit_cycles[1:])]
    share = sum(1 for gap in gaps if gap == 2) / max(1, len(gaps))
    dut._log.info(f"back_to_back: {share:.2f} of admissions two cycles apart")
    assert share > 0.8, f"admission rate too low: {share:.2f}"
    report(dut, bench, "one_slot")


async def admission_rate(dut, seed, slots, packets=16):
    """Offers the packets of one message on each slot in turn, every cycle with every output ready, and returns the
    ops admitted per cycle from the first admission to the last."""
    bench = Bench(dut, seed=seed, cfg=Config(unsched=packets * MTU), ready_rate=1.0)
    await start(dut, bench)
    messages = [Message(bench.rng, slot, packets * MTU) for slot in slots]
    ops = [message.packet(index * MTU) for index in range(packets) for message in messages]
    first = len(bench.admit_cycles)
    await send(bench, ops)
    taken = bench.admit_cycles[first:]
    assert len(taken) == len(ops)
    assert bench.model.outstanding() == 0
    return len(ops) / (taken[-1] - taken[0] + 1)


@cocotb.test()
async def test_admission_rate(dut):
    # slots of both halves of each RAM, so every buffered write finds a cycle that no read needs
    rate = await admission_rate(dut, 71, range(10))
    dut._log.info(f"admission_rate: {rate:.3f} ops a cycle on slots 0 to 9")
    assert rate >= 0.99, f"admission rate {rate:.3f} on slots 0 to 9"


@cocotb.test()
async def test_admission_rate_one_half(dut):
    # even slots only: each RAM half is read in every cycle that admits an op, so writes drain in refused cycles
    rate = await admission_rate(dut, 73, range(0, 20, 2))
    dut._log.info(f"admission_rate_one_half: {rate:.3f} ops a cycle on ten even slots")
    assert rate >= 0.49, f"admission rate {rate:.3f} on ten even slots"


@cocotb.test()
async def test_heavy_backpressure(dut):
    bench = Bench(dut, seed=41, ready_rate=0.1)
    await start(dut, bench)
    await run_traffic(bench, RandomTraffic(bench, concurrency=4, slot_pool=range(8), always_close=True), 60)
    report(dut, bench, "backpressure")


@cocotb.test()
async def test_probe_answers(dut):
    bench = Bench(dut, seed=53)
    await start(dut, bench)
    rng = bench.rng

    # a hole below received packets, then every packet below the credit held
    message = Message(rng, 1, 100000)
    await send(bench, [message.packet(offset) for offset in (0, 4096, 20480, 24576)] +
               [message.control("BLN_IOP_PROBE"), message.packet(94208), message.control("BLN_IOP_PROBE")])
    await send(bench, [message.packet(offset) for offset in range(0, 98304, 4096)])
    await send(bench, [message.control("BLN_IOP_PROBE"), message.packet(98304), message.control("BLN_IOP_PROBE")])
    # message ending inside its second packet, its first packet missing
    other = Message(rng, 2, 4097)
    await send(bench, [other.packet(4096), other.control("BLN_IOP_PROBE"), other.packet(0)])
    # only the last, short packet is missing and nothing above it arrived
    short = Message(rng, 3, 10000)
    await send(bench, [short.packet(4096), short.packet(0), short.control("BLN_IOP_PROBE"), short.packet(8192)])

    # the allowance shrinks below a grant offset given earlier: a PROBE gets the GRANT again
    big = Message(rng, 4, 300000)
    await send(bench, [big.packet(offset) for offset in range(0, 98304, 4096)])
    set_unsched(bench, 16384)
    await send(bench, [big.control("BLN_IOP_PROBE"), big.packet(98304), big.control("BLN_IOP_PEER_ABORT")])
    # an unaligned allowance: the packet that holds the credit arrives first
    set_unsched(bench, 10000)
    fresh = Message(rng, 5, 50000)
    await send(bench, [fresh.packet(8192), fresh.control("BLN_IOP_PROBE"), fresh.packet(0),
                       fresh.control("BLN_IOP_PROBE"), fresh.packet(4096), fresh.control("BLN_IOP_PROBE"),
                       fresh.control("BLN_IOP_PEER_ABORT")])
    answers = bench.model.answers
    report(dut, bench, "probe_answers")
    assert answers["WAITING"] >= 8 and answers["GRANT"] >= 1
    check_busy_events(bench)


async def probe_answer(bench, message):
    """The one control request that a PROBE on a quiet slot draws, as (type, code, offset, length, priority)."""
    mark = bench.cycle
    await send(bench, [message.control("BLN_IOP_PROBE")])
    words = [word for _, cycle, word in bench.log["creq"] if cycle >= mark]
    assert len(words) == 1, [bench.describe_creq(word) for word in words]
    return tuple(get(words[0], f"BLN_CREQ_{name}") for name in ("TYPE", "CODE", "OFFSET", "LENGTH", "GRANT_PRIO"))


WAITING = (code("BLN_TYPE_BUSY"), code("BLN_BUSY_WAITING"), 0, 0, 0)


@cocotb.test()
async def test_probe_never_resends(dut):
    # the resend timer is held off, so every control request here answers the PROBE before it
    # the resend timer is held off, so every control request here answers the PROBE before it
    bench = Bench(dut, seed=59, cfg=Config(unsched=65536, resend_timeout=1000))
    await start(dut, bench)
    rng = bench.rng

    # tail missing, nothing above it
    tail = Message(rng, 9, 8 * MTU)
    await send(bench, [tail.packet(offset) for offset in range(0, 5 * MTU, MTU)])
    assert await probe_answer(bench, tail) == WAITING

    # tail missing past a grant over the allowance: the GRANT again at its priority
    granted = Message(rng, 10, 30 * MTU)
    await send(bench, [granted.packet(offset) for offset in range(0, 16 * MTU, MTU)])
    bench.gop_script.append((1, 10, 0, 24 * MTU, 2))
    await bench.settle()
    await send(bench, [granted.packet(16 * MTU), granted.packet(17 * MTU)])
    assert await probe_answer(bench, granted) == (code("BLN_TYPE_GRANT"), 0, 24 * MTU, 0, 2)

    # holes below the highest packet received, inside the allowance and then inside the grant
    holes = Message(rng, 11, 8 * MTU)
    await send(bench, [holes.packet(index * MTU) for index in (0, 1, 4, 5)])
    assert await probe_answer(bench, holes) == WAITING
    await send(bench, [holes.packet(7 * MTU)])
    assert await probe_answer(bench, holes) == WAITING
    await send(bench, [granted.packet(20 * MTU)])
    assert await probe_answer(bench, granted) == (code("BLN_TYPE_GRANT"), 0, 24 * MTU, 0, 2)
    for index in (2, 3, 6):
        await send(bench, [holes.packet(index * MTU, retransmit=1)])
    assert bench.model.answers["END_OK"] == 1
    assert not ranges(bench, holes) and not ranges(bench, granted)
    assert bench.busy_events == 3
    check_busy_events(bench)
    report(dut, bench, "probe_never_resends")


async def answers_to(bench, ops):
    mark = bench.cycle
    await send(bench, ops)
    return [word for _, cycle, word in bench.log["creq"] if cycle >= mark]


@cocotb.test()
async def test_not_sent_past_allowance_regrants(dut):
    # the resend timer is held off, so every control request here answers a NOT_SENT
    allowance = 8 * MTU
    bench = Bench(dut, seed=61, cfg=Config(unsched=allowance, resend_timeout=1000))
    await start(dut, bench)
    message = Message(bench.rng, 12, 40 * MTU)
    await send(bench, [message.packet(offset) for offset in range(0, allowance, MTU)])
    bench.gop_script.append((1, 12, 0, 20 * MTU, 3))
    await bench.settle()

    # a range that starts at or past the allowance: the GRANT again at the decided priority
    for offset in (allowance, 12 * MTU):
        words = await answers_to(bench, [message.not_sent(offset, MTU, allowance)])
        got = [tuple(get(w, f"BLN_CREQ_{name}") for name in ("TYPE", "OFFSET", "GRANT_PRIO", "FLAG_RECEIVER"))
               for w in words]
        assert got == [(code("BLN_TYPE_GRANT"), 20 * MTU, 3, 1)], got

    # a later decision moves offset and priority, and the repeat follows it
    bench.gop_script.append((1, 12, 0, 28 * MTU, 1))
    await bench.settle()
    words = await answers_to(bench, [message.not_sent(20 * MTU, 2 * MTU, allowance)])
    assert [(get(w, "BLN_CREQ_OFFSET"), get(w, "BLN_CREQ_GRANT_PRIO")) for w in words] == [(28 * MTU, 1)]

    # a range inside the allowance draws no answer
    assert await answers_to(bench, [message.not_sent(2 * MTU, MTU, allowance)]) == []

    # a message within its allowance never needs a grant, so nothing past it can be unsent
    small = Message(bench.rng, 13, 6 * MTU)
    await send(bench, [small.packet(0)])
    assert await answers_to(bench, [small.not_sent(3 * MTU, 3 * MTU, allowance)]) == []
    await send(bench, [small.control("BLN_IOP_PEER_ABORT"), message.control("BLN_IOP_PEER_ABORT")])
    assert bench.model.answers["REGRANT"] == 3
    report(dut, bench, "not_sent_regrants")


@cocotb.test()
async def test_data_after_peer_abort(dut):
    bench = Bench(dut, seed=63, cfg=Config(unsched=16 * MTU, resend_timeout=1000))
    await start(dut, bench)
    message = Message(bench.rng, 14, 10 * MTU)
    await send(bench, [message.packet(0), message.packet(MTU)])

    # DATA, PROBE and NOT_SENT between the peer abort and the slot's reuse, in consecutive cycles
    mark = bench.cycle
    rxd_mark = len(bench.log["rxd"])
    await send(bench, [message.control("BLN_IOP_PEER_ABORT"), message.packet(2 * MTU, retransmit=1),
                       message.control("BLN_IOP_PROBE"), message.packet(MTU, retransmit=1),
                       message.control("BLN_IOP_NOT_SENT", 4 * MTU), message.control("BLN_IOP_PEER_ABORT")])
    words = [word for _, cycle, word in bench.log["creq"] if cycle >= mark]
    got = [(get(w, "BLN_CREQ_TYPE"), get(w, "BLN_CREQ_CODE"), get(w, "BLN_CREQ_FLAG_RECEIVER")) for w in words]
    assert got == [(ACK, code("BLN_ACK_OK"), 1)] * 3, got
    kinds = [get(w, "BLN_RXD_KIND") for _, _, w in bench.log["rxd"][rxd_mark:]]
    assert kinds == [code("BLN_RXD_END"), code("BLN_RXD_DROP"), code("BLN_RXD_DROP")], kinds
    assert bench.model.answers["END_ABORT"] == 1 and len(bench.log["rel"]) == 1
    assert bench.events == bench.model.drops == 0, "a DROP after the abort is not a DATA_DROPPED"

    # the slot is taken again by a new message
    again = Message(bench.rng, 14, 2 * MTU)
    await send(bench, [again.packet(0), again.packet(MTU)])
    assert bench.model.answers["END_OK"] == 1
    report(dut, bench, "data_after_peer_abort")


@cocotb.test()
async def test_descriptors_carry_incarnation(dut):
    bench = Bench(dut, seed=65, cfg=Config(unsched=16 * MTU, resend_timeout=2, resend_rounds=0, tombstone=4))
    await start(dut, bench)
    rng = bench.rng
    # two messages of one sender with the same MSN under two incarnations, on two slots
    old = Message(rng, 20, 3 * MTU, src_id=77, msn=5)
    new = Message(rng, 21, 2 * MTU + 1, src_id=77, msn=5)
    new.src_inc = (old.src_inc + 1) % (1 << 16) or 1
    aborted = Message(rng, 22, 4 * MTU, src_id=78)
    timed_out = Message(rng, 23, 4 * MTU, src_id=79)
    await send(bench, [old.packet(0), new.packet(0), old.packet(MTU), new.packet(MTU), new.packet(MTU),
                       new.packet(2 * MTU), aborted.packet(0), aborted.control("BLN_IOP_PEER_ABORT"),
                       aborted.packet(MTU), timed_out.packet(0), old.packet(2 * MTU)])
    await bench.run_until(lambda: bench.model.answers["END_TIMEOUT"] == 1, 40000)
    await send(bench, [timed_out.packet(MTU)])
    await bench.settle()

    owner = {(m.src_id, m.msn, m.src_inc): m for m in (old, new, aborted, timed_out)}
    kinds = set()
    for _, _, word in bench.log["rxd"]:
        key = (get(word, "BLN_RXD_SRC_ID"), get(word, "BLN_RXD_MSN"), get(word, "BLN_RXD_SRC_INC"))
        assert key in owner, f"RX descriptor {word:#x} names no message: {key}"
        kinds.add(get(word, "BLN_RXD_KIND"))
        assert get(word, "BLN_RXD_RSVD") == 0
    assert kinds == {code("BLN_RXD_STORE"), code("BLN_RXD_DROP"), code("BLN_RXD_END")}, kinds
    ends = [(get(w, "BLN_RXD_SRC_INC"), get(w, "BLN_RXD_STATUS")) for _, _, w in bench.log["rxd"]
            if get(w, "BLN_RXD_KIND") == code("BLN_RXD_END") and get(w, "BLN_RXD_SRC_ID") == 77]
    assert sorted(ends) == sorted([(old.src_inc, 0), (new.src_inc, 0)]), ends
    report(dut, bench, "descriptors_carry_incarnation")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = Bench(dut, seed=67, cfg=Config(resend_timeout=4, resend_rounds=2, tombstone=8), ready_rate=0.5)
    await start(dut, bench)
    traffic = RandomTraffic(bench, concurrency=5, slot_pool=range(16))
    bench.generator = traffic
    for round_number in range(3):
        target = bench.cycle + 300 + bench.rng.randrange(400)
        await bench.run_until(lambda: bench.cycle >= target)
        # reset with an op on offer, records queued and timers linked
        bench.reset_request = 2 + round_number
        bench.in_reset = True
        await bench.run_until(lambda: bench.reset_request == 0)
        bench.reset_model()
        traffic.reset()
        bench.linked.clear()
        bench.pending = None
        bench.texp_pending = None
        bench.in_reset = False
        bench.events = 0
        bench.busy_events = 0
        offered_at = bench.cycle
        await bench.run_cycle()
        await bench.run_until(lambda: bench.admit_cycles[-1] > offered_at)
        assert bench.admit_cycles[-1] - offered_at >= SLOTS, "op taken before init finished"
    await run_traffic(bench, traffic, traffic.finished + 40)
    report(dut, bench, "reset_mid_traffic")


# loss recovery, directed


def short_timers():
    return Config(resend_timeout=3, resend_rounds=2, tombstone=12)


@cocotb.test()
async def test_lost_middle_packet(dut):
    bench = Bench(dut, seed=101, cfg=short_timers())
    await start(dut, bench)
    message = Message(bench.rng, 17, 5 * MTU)
    await send(bench, [message.packet(offset) for offset in (0, 4096, 12288, 16384)])
    last = bench.now_at(bench.admit_cycles[-1] + 1)
    await bench.run_until(lambda: ranges(bench, message), 20000)
    await bench.settle()
    got = ranges(bench, message)
    assert [item[1:] for item in got] == [(8192, 12288)], got
    assert ticks_after(got[0][0], last) == 3, f"RESEND {ticks_after(got[0][0], last)} ticks after the last packet"
    await send(bench, [message.packet(8192, retransmit=1)])
    assert bench.model.answers["END_OK"] == 1
    assert get(bench.log["rxd"][-1][2], "BLN_RXD_KIND") == code("BLN_RXD_END")
    report(dut, bench, "lost_middle_packet")


@cocotb.test()
async def test_probes_keep_pass_time(dut):
    bench = Bench(dut, seed=113, cfg=Config(resend_timeout=6, resend_rounds=2, tombstone=12))
    await start(dut, bench)
    message = Message(bench.rng, 23, 4 * MTU)
    await send(bench, [message.packet(0), message.packet(MTU)])
    last = bench.now_at(bench.admit_cycles[-1] + 1)

    # a PROBE every tick gets BUSY WAITING and leaves the lost tail to the timer
    for _ in range(20):
        if ranges(bench, message):
            break
        await send(bench, [message.control("BLN_IOP_PROBE")])
        await bench.wait_ticks(1)
    await bench.settle()
    got = ranges(bench, message)
    assert [item[1:] for item in got] == [(2 * MTU, 4 * MTU)], got
    assert ticks_after(got[0][0], last) == 6, f"RESEND {ticks_after(got[0][0], last)} ticks after the last packet"
    assert bench.model.answers["WAITING"] >= 5
    check_busy_events(bench)
    report(dut, bench, "probes_keep_pass_time")


@cocotb.test()
async def test_two_gaps_two_passes(dut):
    bench = Bench(dut, seed=103, cfg=short_timers(), ready_rate=0.7)
    await start(dut, bench)
    message = Message(bench.rng, 300, 6 * MTU)
    await send(bench, [message.packet(offset) for offset in (0, 8192, 12288, 20480)])
    mark = bench.cycle
    await bench.run_until(lambda: len(ranges(bench, message, mark)) >= 2, 20000)
    await bench.settle()
    got = ranges(bench, message, mark)
    assert [item[1:] for item in got] == [(4096, 8192), (16384, 20480)], got
    assert ticks_after(got[1][0], got[0][0]) == 3, "one range a pass, passes RESEND_TIMEOUT apart"
    report(dut, bench, "two_gaps")


@cocotb.test()
async def test_range_straddles_received_packets(dut):
    bench = Bench(dut, seed=107, cfg=Config(resend_timeout=3, resend_rounds=4, tombstone=12))
    await start(dut, bench)
    # packets 0, 4 and 7 of nine held, the short last packet missing, one range a pass
    message = Message(bench.rng, 42, 8 * MTU + 100)
    await send(bench, [message.packet(offset) for offset in (0, 16384, 28672)])
    mark = bench.cycle
    await bench.run_until(lambda: len(ranges(bench, message, mark)) >= 3, 20000)
    await bench.settle()
    got = [item[1:] for item in ranges(bench, message, mark)]
    assert got == [(4096, 16384), (20480, 28672), (32768, 32868)], got
    # refill part of the first range: the passes start again from the first gap and name only what is missing
    await send(bench, [message.packet(8192, retransmit=1), message.packet(32768, retransmit=1)])
    mark = bench.cycle
    await bench.run_until(lambda: len(ranges(bench, message, mark)) >= 3, 20000)
    await bench.settle()
    got = [item[1:] for item in ranges(bench, message, mark)]
    assert got == [(4096, 8192), (12288, 16384), (20480, 28672)], got
    report(dut, bench, "straddle")


@cocotb.test()
async def test_not_sent_delays_abort(dut):
    cfg = short_timers()
    bench = Bench(dut, seed=109, cfg=cfg)
    await start(dut, bench)
    message = Message(bench.rng, 900, 4 * MTU)
    await send(bench, [message.packet(0)])
    first = bench.now_at(bench.admit_cycles[-1] + 1)
    # NOT_SENT after every RESEND keeps the rounds at zero
    for _ in range(4):
        count = len(ranges(bench, message))
        await bench.run_until(lambda: len(ranges(bench, message)) > count, 20000)
        await bench.wait_ticks(1)
        await send(bench, [message.control("BLN_IOP_NOT_SENT")])
    last = bench.now_at(bench.admit_cycles[-1] + 1)
    assert bench.model.answers["END_TIMEOUT"] == 0
    assert ticks_after(last, first) > (cfg.resend_rounds + 1) * cfg.resend_timeout
    await bench.run_until(lambda: bench.model.answers["END_TIMEOUT"] == 1, 40000)
    await bench.settle()
    ends = [entry for entry in bench.log["rxd"] if get(entry[2], "BLN_RXD_KIND") == code("BLN_RXD_END")]
    assert get(ends[-1][2], "BLN_RXD_STATUS") == code("BLN_ST_TIMEOUT")
    waited = ticks_after(ends[-1][0], last)
    assert waited == (cfg.resend_rounds + 1) * cfg.resend_timeout, f"abort {waited} ticks after the NOT_SENT"
    report(dut, bench, "not_sent")


async def run_to_abort(bench, message):
    await bench.run_until(lambda: bench.model.answers["END_TIMEOUT"] == 1, 40000)
    await bench.settle()


@cocotb.test()
async def test_rounds_exhausted_tombstone(dut):
    cfg = short_timers()
    bench = Bench(dut, seed=113, cfg=cfg, ready_rate=0.8)
    await start(dut, bench)
    message = Message(bench.rng, 511, 3 * MTU + 7)
    await send(bench, [message.packet(0), message.packet(8192)])
    last = bench.now_at(bench.admit_cycles[-1] + 1)
    await run_to_abort(bench, message)
    # two passes, naming packet 1 and then the short last packet
    rounds = ranges(bench, message)
    assert [ticks_after(now, last) for now, _, _ in rounds] == [3, 6], rounds
    assert [item[1:] for item in rounds] == [(4096, 8192), (12288, 12295)], rounds
    ends = [entry for entry in bench.log["rxd"] if get(entry[2], "BLN_RXD_KIND") == code("BLN_RXD_END")]
    aborted_at = ends[-1][0]
    assert ticks_after(aborted_at, last) == 9
    cpl = bench.log["cpl"][-1][2]
    assert get(cpl, "BLN_CPL_STATUS") == code("BLN_ST_TIMEOUT") and get(cpl, "BLN_CPL_MSN") == message.msn
    acks = [word for _, _, word in bench.log["creq"] if get(word, "BLN_CREQ_TYPE") == ACK]
    assert get(acks[-1], "BLN_CREQ_CODE") == code("BLN_ACK_ABORTED") and get(acks[-1], "BLN_CREQ_FLAG_RECEIVER")
    assert not bench.log["rel"], "slot released before the tombstone time"

    # the tombstone answers DATA and PROBE with ACK ABORTED and drops the rest
    await send(bench, [message.packet(4096, retransmit=1), message.control("BLN_IOP_PROBE"),
                       message.control("BLN_IOP_NOT_SENT"), message.control("BLN_IOP_PEER_ABORT")])
    assert bench.model.answers["ACK_ABORTED"] == 3
    verdict = bench.log["rxd"][-1][2]
    assert get(verdict, "BLN_RXD_KIND") == code("BLN_RXD_DROP")

    await bench.run_until(lambda: bench.log["rel"], 40000)
    await bench.settle()
    freed = bench.log["rel"][0]
    assert get(freed[2], "BLN_REL_SLOT") == message.slot
    assert ticks_after(freed[0], aborted_at) == cfg.tombstone
    # until the slot is taken again its MSN counts as seen: DROP and ACK OK
    mark = bench.cycle
    await send(bench, [message.packet(4096, retransmit=1), message.control("BLN_IOP_PROBE")])
    acks = [get(w, "BLN_CREQ_CODE") for _, cycle, w in bench.log["creq"] if cycle >= mark]
    assert acks == [code("BLN_ACK_OK")] * 2, acks
    # the slot is taken again by a new message
    again = Message(bench.rng, 511, 2 * MTU)
    await send(bench, [again.packet(0), again.packet(4096)])
    assert bench.model.answers["END_OK"] == 1
    report(dut, bench, "tombstone")


@cocotb.test()
async def test_scheduled_abort_sends_done(dut):
    cfg = Config(unsched=16384, resend_timeout=3, resend_rounds=2, tombstone=6)
    bench = Bench(dut, seed=127, cfg=cfg)
    await start(dut, bench)
    message = Message(bench.rng, 77, 40960)
    await send(bench, [message.packet(0), message.packet(8192)])
    # a grant raises the credit, so the bytes it covers count as missing too
    bench.gop_script.append((1, 77, 0, 24576, 3))
    await bench.settle()
    await run_to_abort(bench, message)
    kinds = [(event_field(w, "kind"), event_field(w, "slot")) for _, _, w in bench.log["gev"]]
    assert kinds[0] == (EV_NEW, 77) and kinds[-1] == (EV_DONE, 77), kinds
    got = [item[1:] for item in ranges(bench, message)]
    assert got == [(4096, 8192), (12288, 24576)], got
    report(dut, bench, "scheduled_abort")


def starved_below(level):
    """Drained levels while every level below `level` is starved."""
    return (0xFF << level) & 0xFF


def ends(bench):
    return [entry for entry in bench.log["rxd"] if get(entry[2], "BLN_RXD_KIND") == code("BLN_RXD_END")]


@cocotb.test()
async def test_pass_deferred_until_drained(dut):
    # the starved spells stay below the deferral bound, so no pass is forced
    cfg = Config(resend_timeout=20, resend_rounds=4, tombstone=12)
    bench = Bench(dut, seed=141, cfg=cfg)
    await start(dut, bench)
    message = Message(bench.rng, 31, 4 * MTU)
    message.prio = 2
    bench.drained = starved_below(3)
    await send(bench, [message.packet(offset) for offset in (0, 2 * MTU, 3 * MTU)])

    # level 2 starved: passes come every DRAIN_TICKS and ask for nothing
    await bench.wait_ticks(cfg.resend_timeout + 4 * DRAIN_TICKS)
    await bench.settle()
    assert not ranges(bench, message), ranges(bench, message)
    assert bench.model.answers["DEFERRED"] >= 3, bench.model.answers
    assert 4 * DRAIN_TICKS < defer_bound(cfg)

    # the level drains: the pass asks for the hole within DRAIN_TICKS
    drained_at = bench.now
    bench.drained = 0xFF
    await bench.run_until(lambda: ranges(bench, message), 20000)
    await bench.settle()
    got = ranges(bench, message)
    assert [item[1:] for item in got] == [(MTU, 2 * MTU)], got
    assert ticks_after(got[0][0], drained_at) <= DRAIN_TICKS, f"RESEND {ticks_after(got[0][0], drained_at)} ticks late"
    await send(bench, [message.packet(MTU, retransmit=1)])
    assert bench.model.answers["END_OK"] == 1

    # the row keeps the lowest priority of its DATA, here the later one
    moved = Message(bench.rng, 32, 4 * MTU)
    moved.prio = 5
    await send(bench, [moved.packet(0), moved.packet(3 * MTU, prio=1)])
    bench.drained = starved_below(2)
    mark = bench.cycle
    deferred = bench.model.answers["DEFERRED"]
    await bench.wait_ticks(cfg.resend_timeout + 3 * DRAIN_TICKS)
    await bench.settle()
    assert not ranges(bench, moved, mark) and bench.model.answers["DEFERRED"] > deferred
    bench.drained = 0xFF
    await bench.run_until(lambda: ranges(bench, moved, mark), 20000)
    await send(bench, [moved.control("BLN_IOP_PEER_ABORT")])
    report(dut, bench, "pass_deferred")


@cocotb.test()
async def test_deferred_pass_counts_no_round(dut):
    cfg = Config(resend_timeout=20, resend_rounds=1, tombstone=12)
    bench = Bench(dut, seed=143, cfg=cfg, ready_rate=0.7)
    await start(dut, bench)
    message = Message(bench.rng, 33, 3 * MTU)
    message.prio = 3
    bench.drained = starved_below(4)
    await send(bench, [message.packet(0), message.packet(2 * MTU)])
    last = bench.now_at(bench.admit_cycles[-1] + 1)

    # starved past the time the rounds would take, and short of the deferral bound: no RESEND and no abort
    rounds_time = (cfg.resend_rounds + 1) * cfg.resend_timeout
    await bench.wait_ticks(rounds_time + cfg.resend_timeout // 2)
    await bench.settle()
    assert rounds_time < ticks_after(bench.now, last) < cfg.resend_timeout + defer_bound(cfg)
    assert not ranges(bench, message) and bench.model.answers["END_TIMEOUT"] == 0, bench.model.answers

    # once drained, the message gets its full rounds
    bench.drained = 0xFF
    await bench.run_until(lambda: bench.model.answers["END_TIMEOUT"] == 1, 40000)
    await bench.settle()
    got = ranges(bench, message)
    assert [item[1:] for item in got] == [(MTU, 2 * MTU)] * cfg.resend_rounds, got
    assert ticks_after(ends(bench)[-1][0], got[0][0]) == cfg.resend_rounds * cfg.resend_timeout
    report(dut, bench, "deferred_counts_no_round")


@cocotb.test()
async def test_not_sent_range_ends_past_allowance(dut):
    # the resend timer is held off, so every control request here answers a NOT_SENT
    allowance = 8 * MTU
    bench = Bench(dut, seed=145, cfg=Config(unsched=allowance, resend_timeout=1000))
    await start(dut, bench)
    message = Message(bench.rng, 34, 40 * MTU)
    await send(bench, [message.packet(offset) for offset in range(0, allowance, MTU)])
    bench.gop_script.append((1, 34, 0, 20 * MTU, 3))
    await bench.settle()

    # starts below the allowance and ends past it: the GRANT again
    words = await answers_to(bench, [message.not_sent(6 * MTU, 4 * MTU, allowance)])
    got = [tuple(get(w, f"BLN_CREQ_{name}") for name in ("TYPE", "OFFSET", "GRANT_PRIO")) for w in words]
    assert got == [(code("BLN_TYPE_GRANT"), 20 * MTU, 3)], got

    # ends exactly at the allowance: no answer
    assert await answers_to(bench, [message.not_sent(6 * MTU, 2 * MTU, allowance)]) == []
    # a message shorter than the allowance, range ending at its length
    small = Message(bench.rng, 35, 5 * MTU + 9)
    await send(bench, [small.packet(0)])
    assert await answers_to(bench, [small.not_sent(4 * MTU, MTU + 9, allowance)]) == []
    await send(bench, [small.control("BLN_IOP_PEER_ABORT"), message.control("BLN_IOP_PEER_ABORT")])
    assert bench.model.answers["REGRANT"] == 1
    report(dut, bench, "not_sent_range_end")


def ends_with(bench, status):
    return [entry for entry in ends(bench) if get(entry[2], "BLN_RXD_STATUS") == code(status)]


@cocotb.test()
async def test_deferral_forces_one_packet(dut):
    cfg = Config(resend_timeout=10, resend_rounds=5, tombstone=40)
    bench = Bench(dut, seed=151, cfg=cfg, ready_rate=0.8)
    await start(dut, bench)
    bound = defer_bound(cfg)
    # packets 0, 3 and 5 of eight held, the last one short, and the level starved throughout
    message = Message(bench.rng, 36, 7 * MTU + 100)
    message.prio = 2
    bench.drained = starved_below(3)
    await send(bench, [message.packet(index * MTU) for index in (0, 3, 5)])
    last = bench.now_at(bench.admit_cycles[-1] + 1)

    # every pass is deferred and then forced for the first packet of its range, URGENT, and counts a round
    await bench.run_until(lambda: bench.model.answers["END_TIMEOUT"] == 1, 60000)
    await bench.settle()
    got = ranges(bench, message, urgent=True)
    want = [(MTU, 2 * MTU), (2 * MTU, 3 * MTU), (4 * MTU, 5 * MTU), (6 * MTU, 7 * MTU), (7 * MTU, 7 * MTU + 100)]
    assert [item[1:] for item in got] == [item + (1,) for item in want], got
    period = cfg.resend_timeout + bound
    times = [last] + [item[0] for item in got] + [ends_with(bench, "BLN_ST_TIMEOUT")[0][0]]
    spacing = [ticks_after(later, earlier) for earlier, later in zip(times, times[1:])]
    # the sixth try is forced with no round left and ends the message
    assert all(period <= gap <= period + 1 for gap in spacing), spacing
    acks = [word for _, _, word in bench.log["creq"] if get(word, "BLN_CREQ_TYPE") == ACK]
    assert get(acks[-1], "BLN_CREQ_CODE") == code("BLN_ACK_ABORTED")
    assert bench.model.answers["FORCED"] == 6 and bench.model.answers["SCAN"] == 5
    report(dut, bench, "deferral_forces_one_packet")


@cocotb.test()
async def test_forced_pass_after_drained_one(dut):
    cfg = Config(resend_timeout=10, resend_rounds=4, tombstone=40)
    bench = Bench(dut, seed=153, cfg=cfg)
    await start(dut, bench)
    message = Message(bench.rng, 37, 6 * MTU)
    message.prio = 1
    bench.drained = starved_below(2)
    await send(bench, [message.packet(0), message.packet(5 * MTU)])

    # forced for packet 1, then the level drains and the next pass asks for the rest of the range, not urgent
    await bench.run_until(lambda: ranges(bench, message), 20000)
    bench.drained = 0xFF
    await bench.run_until(lambda: len(ranges(bench, message)) == 2, 20000)
    await bench.settle()
    got = ranges(bench, message, urgent=True)
    assert [item[1:] for item in got] == [(MTU, 2 * MTU, 1), (2 * MTU, 5 * MTU, 0)], got
    assert ticks_after(got[1][0], got[0][0]) == cfg.resend_timeout
    await send(bench, [message.packet(index * MTU, retransmit=1) for index in range(1, 5)])
    assert bench.model.answers["END_OK"] == 1
    report(dut, bench, "forced_then_drained")


@cocotb.test()
async def test_progress_restarts_deferral(dut):
    cfg = Config(resend_timeout=10, resend_rounds=4, tombstone=40)
    bench = Bench(dut, seed=157, cfg=cfg)
    await start(dut, bench)
    bound = defer_bound(cfg)
    message = Message(bench.rng, 38, 4 * MTU)
    message.prio = 4
    bench.drained = starved_below(5)
    await send(bench, [message.packet(0), message.packet(2 * MTU)])
    last = bench.now_at(bench.admit_cycles[-1] + 1)

    # a duplicate DATA during the deferral ends it, PROBEs do not
    await bench.wait_ticks(cfg.resend_timeout + bound - 6)
    assert bench.model.answers["DEFERRED"] >= 2 and not ranges(bench, message)
    await send(bench, [message.packet(0, retransmit=1)])
    data_at = bench.now_at(bench.admit_cycles[-1] + 1)
    assert ticks_after(data_at, last) < cfg.resend_timeout + bound
    await bench.wait_ticks(cfg.resend_timeout + 2)
    await send(bench, [message.control("BLN_IOP_PROBE")])
    await bench.wait_ticks(bound - 4)
    await send(bench, [message.control("BLN_IOP_PROBE")])
    await bench.run_until(lambda: ranges(bench, message), 20000)
    await bench.settle()
    got = ranges(bench, message, urgent=True)
    assert [item[1:] for item in got] == [(MTU, 2 * MTU, 1)], got
    late = ticks_after(got[0][0], data_at) - (cfg.resend_timeout + bound)
    assert 0 <= late <= 1, f"forced RESEND {late} ticks off after the DATA"

    # a NOT_SENT ends the next deferral as well
    forced_at = got[0][0]
    await bench.wait_ticks(cfg.resend_timeout + bound - 6)
    assert len(ranges(bench, message)) == 1
    await send(bench, [message.control("BLN_IOP_NOT_SENT", MTU)])
    not_sent_at = bench.now_at(bench.admit_cycles[-1] + 1)
    await bench.run_until(lambda: len(ranges(bench, message)) == 2, 20000)
    await bench.settle()
    got = ranges(bench, message, urgent=True)
    assert got[1][1:] == (3 * MTU, 4 * MTU, 1), got
    late = ticks_after(got[1][0], not_sent_at) - (cfg.resend_timeout + bound)
    assert 0 <= late <= 1 and ticks_after(got[1][0], forced_at) > cfg.resend_timeout + bound, got
    await send(bench, [message.control("BLN_IOP_PEER_ABORT")])
    report(dut, bench, "progress_restarts_deferral")


@cocotb.test()
async def test_deferral_bound_capped(dut):
    # one tick a cycle, and a RESEND_TIMEOUT whose double passes 2^15: the bound is 2^15 ticks
    cfg = Config(resend_timeout=0x6000, resend_rounds=0, tombstone=64)
    bench = Bench(dut, seed=159, cfg=cfg, tick=1)
    await start(dut, bench)
    assert defer_bound(cfg) == TIME_MOD // 2
    message = Message(bench.rng, 39, 2 * MTU)
    message.prio = 0
    bench.drained = starved_below(1)
    await send(bench, [message.packet(MTU)])
    last = bench.now_at(bench.admit_cycles[-1] + 1)
    await bench.run_until(lambda: bench.model.answers["END_TIMEOUT"] == 1, 80000)
    await bench.settle()
    waited = ticks_after(ends(bench)[-1][0], last)
    assert cfg.resend_timeout + TIME_MOD // 2 <= waited < cfg.resend_timeout + TIME_MOD // 2 + 20, waited
    assert not ranges(bench, message) and bench.model.answers["FORCED"] == 1
    report(dut, bench, "deferral_bound_capped")


# loss recovery, random


@cocotb.test()
async def test_random_loss(dut):
    # two rounds, so that some messages run out of them
    cfg = Config(unsched=1 << 20, resend_timeout=8, resend_rounds=2, tombstone=20)
    bench = Bench(dut, seed=131, cfg=cfg, ready_rate=0.7)
    await start(dut, bench)
    traffic = RandomTraffic(bench, concurrency=6, slot_pool=range(64), loss=0.3, retransmit_delay=(40, 120))
    traffic.length = lambda: bench.rng.choice((bench.rng.randrange(MTU + 1, 8 * MTU),
                                                bench.rng.randrange(8 * MTU, 40 * MTU)))
    bench.generator = traffic
    await bench.run_until(lambda: traffic.finished >= 120, 600000)
    traffic.stop = True
    await bench.run_until(lambda: not traffic.by_slot, 600000)
    bench.generator = None
    await bench.settle()
    answers = bench.model.answers
    report(dut, bench, "random_loss")
    assert answers["SCAN"] > 20 and answers["END_OK"] > 60 and answers["END_TIMEOUT"] > 0
    assert bench.model.outstanding() == 0


@cocotb.test()
async def test_random_loss_starved_levels(dut):
    # the drained levels change every 150 cycles, DATA arrives at random priorities
    cfg = Config(unsched=1 << 20, resend_timeout=8, resend_rounds=2, tombstone=20)
    bench = Bench(dut, seed=149, cfg=cfg, ready_rate=0.7)
    await start(dut, bench)

    def drained(cycle):
        level = random.Random(cycle // 150 * 7919 + 149).choice((0, 0, 0, 1, 3, 5, 7))
        return starved_below(level)

    bench.drained_source = drained
    traffic = RandomTraffic(bench, concurrency=6, slot_pool=range(64), loss=0.3, retransmit_delay=(40, 120),
                            prio_rng=random.Random(151))
    traffic.length = lambda: bench.rng.choice((bench.rng.randrange(MTU + 1, 8 * MTU),
                                                bench.rng.randrange(8 * MTU, 40 * MTU)))
    bench.generator = traffic
    await bench.run_until(lambda: traffic.finished >= 100, 600000)
    traffic.stop = True
    await bench.run_until(lambda: not traffic.by_slot, 600000)
    bench.generator = None
    await bench.settle()
    answers = bench.model.answers
    report(dut, bench, "random_loss_starved")
    assert answers["DEFERRED"] > 20 and answers["SCAN"] > 20 and answers["END_OK"] > 50
    assert bench.model.outstanding() == 0


# completion output held


def owed_but_completions(bench):
    return sum(len(queue) for name, queue in bench.model.expected.items() if name != "cpl")


def owed_but_held(bench):
    return sum(len(queue) for name, queue in bench.model.expected.items() if name not in bench.held)


async def send_held(bench, ops):
    """Offers the ops and runs until every record has left but those that the held outputs keep."""
    bench.script += ops
    await bench.run_until(lambda: not bench.script and bench.pending is None and owed_but_held(bench) == 0)
    target = bench.cycle + 20
    await bench.run_until(lambda: bench.cycle >= target)


async def fill_completions(bench, first_slot=200):
    # single-packet messages, each owing one completion, until the held queue is full
    fill = [Message(bench.rng, first_slot + index, 100) for index in range(COMPLETION_DEPTH)]
    await send_held(bench, [message.packet(0) for message in fill])
    assert len(bench.model.expected["cpl"]) == COMPLETION_DEPTH
    assert not bench.log["cpl"]


def ends_of(bench, message):
    return [get(word, "BLN_RXD_STATUS") for _, _, word in bench.log["rxd"]
            if get(word, "BLN_RXD_KIND") == code("BLN_RXD_END") and get(word, "BLN_RXD_MSN") == message.msn]


def completions_of(bench, message):
    return [get(word, "BLN_CPL_STATUS") for _, _, word in bench.log["cpl"] if get(word, "BLN_CPL_MSN") == message.msn]


def acks_of(bench, message):
    return [get(word, "BLN_CREQ_CODE") for _, _, word in bench.log["creq"]
            if get(word, "BLN_CREQ_TYPE") == ACK and get(word, "BLN_CREQ_MSN") == message.msn]


@cocotb.test()
async def test_last_packet_without_completion_room(dut):
    cfg = Config(resend_timeout=10)
    bench = Bench(dut, seed=157, cfg=cfg)
    await start(dut, bench)
    bench.held.add("cpl")
    await fill_completions(bench)

    # the input is still taken, and the last packet is dropped unrecorded and unanswered
    message = Message(bench.rng, 40, 3 * MTU)
    taken = bench.admitted
    await send_held(bench, [message.packet(0), message.packet(MTU)])
    await bench.wait_ticks(5)
    drops = bench.events
    await send_held(bench, [message.packet(2 * MTU)])
    dropped_at = bench.now_at(bench.admit_cycles[-1] + 1)
    assert bench.admitted == taken + 3, "input not taken while the completion output was held"
    assert bench.events == drops + 1, "last packet not counted in DATA_DROPPED"
    assert bench.model.answers["LAST_DROPPED"] == 1
    verdict = bench.log["rxd"][-1][2]
    assert get(verdict, "BLN_RXD_KIND") == code("BLN_RXD_DROP") and get(verdict, "BLN_RXD_MSN") == message.msn
    assert not ends_of(bench, message) and not acks_of(bench, message)

    # room back: the dropped packet counted as progress, so the pass comes one RESEND_TIMEOUT after it
    bench.held.clear()
    await bench.run_until(lambda: ranges(bench, message), 20000)
    await bench.settle()
    got = ranges(bench, message)
    assert [item[1:] for item in got] == [(2 * MTU, 3 * MTU)], got
    assert ticks_after(got[0][0], dropped_at) == cfg.resend_timeout, \
        f"RESEND {ticks_after(got[0][0], dropped_at)} ticks after the dropped packet"

    await send(bench, [message.packet(2 * MTU, retransmit=1)])
    assert ends_of(bench, message) == [code("BLN_ST_OK")]
    assert completions_of(bench, message) == [code("BLN_ST_OK")]
    assert acks_of(bench, message) == [code("BLN_ACK_OK")]
    assert len(bench.log["cpl"]) == COMPLETION_DEPTH + 1
    assert bench.events == bench.model.drops
    report(dut, bench, "last_packet_without_completion_room")


@cocotb.test()
async def test_peer_abort_without_completion_room(dut):
    bench = Bench(dut, seed=163)
    await start(dut, bench)
    bench.held.add("cpl")
    await fill_completions(bench)

    # an ACK ABORTED and an ACK UNKNOWN from the senders are dropped and counted
    aborted = Message(bench.rng, 41, 3 * MTU)
    unknown = Message(bench.rng, 42, 3 * MTU)
    await send_held(bench, [aborted.packet(0), unknown.packet(0)])
    ctrl = bench.ctrl_events
    await send_held(bench, [aborted.control("BLN_IOP_PEER_ABORT"), unknown.control("BLN_IOP_PEER_UNKNOWN")])
    assert bench.ctrl_events == ctrl + 2, f"CTRL_DROPPED counted {bench.ctrl_events - ctrl}"
    assert bench.model.answers["ABORT_DROPPED"] == 2
    assert not ends_of(bench, aborted) and not ends_of(bench, unknown)
    assert not [word for _, _, word in bench.log["rel"] if get(word, "BLN_REL_SLOT") in (41, 42)]

    # room back: the messages are still live and the next abort ends each once
    bench.held.clear()
    await bench.settle()
    await send(bench, [aborted.control("BLN_IOP_PEER_ABORT"), unknown.control("BLN_IOP_PEER_UNKNOWN")])
    for message in (aborted, unknown):
        assert ends_of(bench, message) == [code("BLN_ST_PEER_ABORTED")]
        assert completions_of(bench, message) == [code("BLN_ST_PEER_ABORTED")]
        assert not acks_of(bench, message)
    freed = sorted(get(word, "BLN_REL_SLOT") for _, _, word in bench.log["rel"])
    assert freed == sorted(list(range(200, 200 + COMPLETION_DEPTH)) + [41, 42]), freed
    assert bench.ctrl_events == ctrl + 2 == bench.model.ctrl_drops
    report(dut, bench, "peer_abort_without_completion_room")


@cocotb.test()
async def test_abort_waits_for_completion_room(dut):
    cfg = Config(resend_timeout=3, resend_rounds=1, tombstone=12)
    bench = Bench(dut, seed=167, cfg=cfg)
    await start(dut, bench)
    bench.held.add("cpl")
    await fill_completions(bench)

    # one pass asks for the hole, then the abort finds no completion entry and waits
    message = Message(bench.rng, 43, 3 * MTU)
    await send_held(bench, [message.packet(0), message.packet(2 * MTU)])
    await bench.run_until(lambda: bench.model.answers["ABORT_WAITING"] >= 5, 40000)
    await bench.run_until(lambda: owed_but_completions(bench) == 0)
    assert [item[1:] for item in ranges(bench, message)] == [(MTU, 2 * MTU)]
    assert not ends_of(bench, message) and not acks_of(bench, message)
    # each wait links the slot DRAIN_TICKS after the try, starting from the deadline the pass set
    waits = bench.model.answers["ABORT_WAITING"]
    arms = [deadline for _, _, (slot, deadline) in bench.log["tarm"] if slot == message.slot][-waits - 1:]
    steps = [ticks_after(later, earlier) for earlier, later in zip(arms, arms[1:])]
    assert steps == [DRAIN_TICKS] * waits, f"deadlines {arms}"

    # room back: the next try ends the message, once
    bench.held.clear()
    await run_to_abort(bench, message)
    assert ends_of(bench, message) == [code("BLN_ST_TIMEOUT")]
    assert completions_of(bench, message) == [code("BLN_ST_TIMEOUT")]
    assert acks_of(bench, message) == [code("BLN_ACK_ABORTED")]
    assert len(ranges(bench, message)) == 1, "a postponed abort counted a round"
    report(dut, bench, "abort_waits_for_completion_room")


# expiries while an output is held


EXPIRY_WAIT = 8


def arm_steps(bench, message, count):
    # ticks between the last `count` links of the slot and the link before each
    arms = [deadline for _, _, (slot, deadline) in bench.log["tarm"] if slot == message.slot][-count - 1:]
    return [ticks_after(later, earlier) for earlier, later in zip(arms, arms[1:])]


def events_of(bench, message):
    return [event_field(word, "kind") for _, _, word in bench.log["gev"] if event_field(word, "slot") == message.slot]


async def hold_through_tries(bench, name, tries):
    """Runs until the model has put off `tries` expiries of the kind named, and checks that every expiry offered
    meanwhile was taken at once and that each try linked the slot DRAIN_TICKS after the one before."""
    bench.texp_wait_max = 0
    taken = bench.expiries
    start_count = bench.model.answers[name]
    await bench.run_until(lambda: bench.model.answers[name] >= start_count + tries, 40000)
    await bench.run_until(lambda: owed_but_held(bench) == 0)
    assert bench.expiries - taken >= tries, "expiries not taken while the output was held"
    # every expiry reserves a cursor record entry until its last stage, so a burst of them can wait a few cycles
    assert bench.texp_wait_max <= EXPIRY_WAIT, f"an expiry waited {bench.texp_wait_max} cycles"


@cocotb.test()
async def test_pass_waits_for_control_room(dut):
    cfg = Config(resend_timeout=10, resend_rounds=2, tombstone=12)
    bench = Bench(dut, seed=173, cfg=cfg)
    await start(dut, bench)
    message = Message(bench.rng, 44, 3 * MTU)
    finished = Message(bench.rng, 45, 100)
    await send(bench, [message.packet(0), message.packet(2 * MTU), finished.packet(0)])

    # a finished message answers each PROBE with ACK OK, which fills the held queue before the pass is due
    bench.held.add("creq")
    await send_held(bench, [finished.control("BLN_IOP_PROBE") for _ in range(QUEUE_DEPTH["creq"])])
    assert len(bench.model.expected["creq"]) == QUEUE_DEPTH["creq"]
    assert not bench.model.answers["SCAN"]
    await hold_through_tries(bench, "PASS_WAITING", 5)
    waits = bench.model.answers["PASS_WAITING"]
    assert arm_steps(bench, message, waits) == [DRAIN_TICKS] * waits
    assert not bench.model.answers["SCAN"], "a put-off pass counted a round"

    # output back: one pass at the next try, then the second round and the abort each a RESEND_TIMEOUT later
    bench.held.clear()
    released = bench.now
    await bench.run_until(lambda: ranges(bench, message), 20000)
    first = ranges(bench, message)
    assert [item[1:] for item in first] == [(MTU, 2 * MTU)], first
    assert ticks_after(first[0][0], released) <= DRAIN_TICKS + 1
    await run_to_abort(bench, message)
    got = ranges(bench, message)
    assert len(got) == cfg.resend_rounds, f"RESENDs {got}"
    assert ticks_after(got[1][0], got[0][0]) == cfg.resend_timeout
    assert ends_of(bench, message) == [code("BLN_ST_TIMEOUT")]
    assert completions_of(bench, message) == [code("BLN_ST_TIMEOUT")]
    assert acks_of(bench, message) == [code("BLN_ACK_ABORTED")]
    report(dut, bench, "pass_waits_for_control_room")


@cocotb.test()
async def test_deferral_kept_while_control_held(dut):
    cfg = Config(resend_timeout=10, resend_rounds=2, tombstone=12)
    bench = Bench(dut, seed=191, cfg=cfg)
    await start(dut, bench)
    message = Message(bench.rng, 49, 3 * MTU)
    finished = Message(bench.rng, 50, 100)
    await send(bench, [message.packet(0), message.packet(2 * MTU), finished.packet(0)])

    # the level stays starved, so the pass waits for drain first and is forced once that wait is old enough
    bench.drained = 0
    await bench.run_until(lambda: bench.model.answers["DEFERRED"] >= 2, 20000)
    row = bench.model.rows[message.slot]
    first_deferral = row.defer_start
    bench.held.add("creq")
    await send_held(bench, [finished.control("BLN_IOP_PROBE") for _ in range(QUEUE_DEPTH["creq"])])
    await hold_through_tries(bench, "PASS_WAITING", 3)
    assert ticks_after(bench.now, first_deferral) >= defer_bound(cfg)
    assert row.deferred and row.defer_start == first_deferral
    assert not bench.model.answers["SCAN"]

    # output back: the forced pass goes at the next try, urgent and for one packet
    bench.held.clear()
    released = bench.now
    await bench.run_until(lambda: ranges(bench, message), 20000)
    got = ranges(bench, message, urgent=True)
    assert [item[1:] for item in got] == [(MTU, 2 * MTU, 1)], got
    assert ticks_after(got[0][0], released) <= DRAIN_TICKS + 1
    bench.drained = 0xFF
    await bench.settle()
    report(dut, bench, "deferral_kept_while_control_held")


@cocotb.test()
async def test_abort_waits_for_descriptor_room(dut):
    cfg = Config(resend_timeout=6, resend_rounds=1, tombstone=12)
    bench = Bench(dut, seed=179, cfg=cfg)
    await start(dut, bench)
    message = Message(bench.rng, 46, 3 * MTU)
    await send(bench, [message.packet(0), message.packet(2 * MTU)])
    await bench.run_until(lambda: ranges(bench, message), 20000)

    # single-packet messages fill the held queue, one entry each for the verdict and the END
    bench.held.add("rxd")
    fill = [Message(bench.rng, 200 + index, 100) for index in range(QUEUE_DEPTH["rxd"])]
    await send_held(bench, [item.packet(0) for item in fill])
    assert bench.model.answers["END_TIMEOUT"] == 0
    await hold_through_tries(bench, "ABORT_WAITING", 5)
    waits = bench.model.answers["ABORT_WAITING"]
    assert arm_steps(bench, message, waits) == [DRAIN_TICKS] * waits
    # control and completion outputs run, so an abort written in the hold would show there
    assert not acks_of(bench, message) and not completions_of(bench, message)
    assert len(ranges(bench, message)) == 1, "a put-off abort counted a round"

    # output back: the next try ends the message, once
    bench.held.clear()
    await run_to_abort(bench, message)
    assert ends_of(bench, message) == [code("BLN_ST_TIMEOUT")]
    assert completions_of(bench, message) == [code("BLN_ST_TIMEOUT")]
    assert acks_of(bench, message) == [code("BLN_ACK_ABORTED")]
    assert len(ranges(bench, message)) == 1
    report(dut, bench, "abort_waits_for_descriptor_room")


@cocotb.test()
async def test_abort_waits_for_event_room(dut):
    cfg = Config(unsched=2 * MTU, resend_timeout=6, resend_rounds=1, tombstone=12)
    bench = Bench(dut, seed=181, cfg=cfg)
    await start(dut, bench)
    scheduled = Message(bench.rng, 47, 4 * MTU)
    plain = Message(bench.rng, 48, 2 * MTU)
    await send(bench, [scheduled.packet(0), plain.packet(0)])
    await bench.run_until(lambda: ranges(bench, scheduled) and ranges(bench, plain), 20000)
    assert events_of(bench, scheduled) == [EV_NEW]

    # scheduled messages with every packet below their credit fill the held queue with two events each and arm
    # no timer
    bench.held.add("gev")
    fill = [Message(bench.rng, 220 + index, 4 * MTU) for index in range(QUEUE_DEPTH["gev"] // 2)]
    await send_held(bench, [item.packet(offset) for item in fill for offset in (0, MTU)])
    assert len(bench.model.expected["gev"]) == QUEUE_DEPTH["gev"]
    await hold_through_tries(bench, "ABORT_WAITING", 5)
    waits = bench.model.answers["ABORT_WAITING"]
    assert arm_steps(bench, scheduled, waits) == [DRAIN_TICKS] * waits
    assert not ends_of(bench, scheduled) and not acks_of(bench, scheduled)
    assert not completions_of(bench, scheduled)
    # a message the grant scheduler does not track needs no event and ends on time
    assert ends_of(bench, plain) == [code("BLN_ST_TIMEOUT")]
    assert acks_of(bench, plain) == [code("BLN_ACK_ABORTED")]

    # output back: the next try ends the scheduled message once and tells the scheduler once
    bench.held.clear()
    await bench.run_until(lambda: bench.model.answers["END_TIMEOUT"] == 2, 40000)
    await bench.settle()
    assert ends_of(bench, scheduled) == [code("BLN_ST_TIMEOUT")]
    assert completions_of(bench, scheduled) == [code("BLN_ST_TIMEOUT")]
    assert acks_of(bench, scheduled) == [code("BLN_ACK_ABORTED")]
    assert events_of(bench, scheduled) == [EV_NEW, EV_DONE]
    assert len(ranges(bench, scheduled)) == 1
    report(dut, bench, "abort_waits_for_event_room")


# grant scheduler operations


@cocotb.test()
async def test_grant_path(dut):
    bench = Bench(dut, seed=5, cfg=Config(unsched=16384))
    await start(dut, bench)
    answers = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.m_prom_valid.value):
                answers.append(int(dut.m_prom_data.value))
    cocotb.start_soon(watch())

    scheduled = Message(bench.rng, 4, 40960)
    plain = Message(bench.rng, 5, 12288)
    await send(bench, [scheduled.packet(0), plain.packet(0), scheduled.packet(4096), plain.packet(4096)])
    # a grant whose arrival matches raises the offset and sends a GRANT, a stale one does nothing
    bench.gop_script += [(1, 4, 0, 32768, 2), (1, 4, 7, 40960, 2)]
    await bench.settle()
    await send(bench, [scheduled.packet(20480)])
    bench.gop_script += [(2, 4, 0, 0, 0), (2, 4, 3, 0, 0)]
    await bench.settle()
    await Timer(10, unit="ns")
    got = [(event_field(w, "match"), event_field(w, "slot"), event_field(w, "arrival"), event_field(w, "received"),
            event_field(w, "length"), event_field(w, "grant")) for w in answers]
    assert got == [(1, 4, 0, 12288, 40960, 32768), (0, 4, 3, 12288, 40960, 32768)], got
    await send(bench, [scheduled.control("BLN_IOP_PEER_ABORT")])
    assert event_field(bench.log["gev"][-1][2], "kind") == EV_DONE
    report(dut, bench, "grant_path")


# grant decisions while an output is held


GRANT = code("BLN_TYPE_GRANT")
ARM_DEPTH = 8


def log_grants(bench):
    # the cycle, slot and offset of every grant decision the inbound state takes
    taken = []
    decide = bench.model.grant

    def grant(slot, arrival, offset, prio, now):
        # links still owed sit in the arm queue or on their way to it
        assert len(bench.model.expected["tarm"]) < ARM_DEPTH, f"grant decision taken at cycle {bench.cycle} " \
            "with the arm queue full"
        taken.append((bench.cycle, slot, offset))
        decide(slot, arrival, offset, prio, now)

    bench.model.grant = grant
    return taken


def grants_of(bench, message):
    return [(get(word, "BLN_CREQ_OFFSET"), get(word, "BLN_CREQ_GRANT_PRIO")) for _, _, word in bench.log["creq"]
            if get(word, "BLN_CREQ_TYPE") == GRANT and get(word, "BLN_CREQ_MSN") == message.msn]


def decisions(bench, plan):
    """Grant operations for (message, offset, priority) in the order given."""
    return [(1, message.slot, bench.model.rows[message.slot].arrival, offset, prio) for message, offset, prio in plan]


async def run_for(bench, cycles):
    target = bench.cycle + cycles
    await bench.run_until(lambda: bench.cycle >= target)


async def trickle(bench, name, done, gap=30, limit=60):
    """Lets the held output take for one cycle every `gap` cycles until `done` holds, and returns how often."""
    for count in range(limit):
        if done():
            return count
        bench.held.discard(name)
        await bench.run_cycle()
        bench.held.add(name)
        await run_for(bench, gap)
    assert done(), f"{name} let go {limit} times and still not done"
    return limit


async def quiet_timer(bench, message):
    # with every packet below the allowance received, the next expiry finds nothing missing and unlinks the slot
    await bench.run_until(lambda: not bench.model.rows[message.slot].armed, 40000)
    await bench.settle()


@cocotb.test()
async def test_grant_waits_for_control_room(dut):
    allowance = 4 * MTU
    cfg = Config(unsched=allowance, resend_timeout=10, resend_rounds=8, tombstone=12)
    bench = Bench(dut, seed=193, cfg=cfg)
    await start(dut, bench)
    holed = Message(bench.rng, 60, 16 * MTU)
    full = Message(bench.rng, 61, 16 * MTU)
    finished = Message(bench.rng, 62, 100)
    await send(bench, [holed.packet(0), holed.packet(2 * MTU), finished.packet(0)] +
               [full.packet(offset) for offset in range(0, allowance, MTU)])
    await quiet_timer(bench, full)
    taken = log_grants(bench)

    # ACK OK answers fill the held queue, then decisions for both messages wait with it
    bench.held.add("creq")
    await send_held(bench, [finished.control("BLN_IOP_PROBE") for _ in range(QUEUE_DEPTH["creq"])])
    assert len(bench.model.expected["creq"]) == QUEUE_DEPTH["creq"]
    plan = [(holed, 6 * MTU, 2), (full, 6 * MTU, 3), (holed, 8 * MTU, 1), (full, 10 * MTU, 2),
            (holed, 12 * MTU, 0), (full, 14 * MTU, 4)]
    bench.gop_script += decisions(bench, plan)
    arms = len(bench.log["tarm"])
    await hold_through_tries(bench, "PASS_WAITING", 4)
    assert not taken, f"grant decisions taken with the control queue full: {taken}"
    assert bench.gop_pending is not None and len(bench.gop_script) == len(plan) - 1
    assert len(bench.log["tarm"]) > arms, "timer links stopped with the control queue"

    # one entry freed at a time: each decision enters only with that entry, and its link still leaves
    freed = await trickle(bench, "creq", lambda: len(taken) == len(plan))
    assert freed >= len(plan)
    granted_at = min(cycle for cycle, slot, _ in taken if slot == full.slot)
    await bench.run_until(lambda: not bench.model.expected["tarm"])
    assert [slot for _, cycle, (slot, _) in bench.log["tarm"] if cycle > granted_at and slot == full.slot], \
        "the link of a granted message did not leave while the control output was held"

    # output back: every GRANT once, as decided and in order per message
    bench.held.clear()
    await bench.settle()
    for message in (holed, full):
        want = [(offset, prio) for owner, offset, prio in plan if owner is message]
        assert grants_of(bench, message) == want, f"slot {message.slot}: {grants_of(bench, message)}"
    assert [offset for _, _, offset in taken] == [offset for _, offset, _ in plan]
    report(dut, bench, "grant_waits_for_control_room")


@cocotb.test()
async def test_grant_waits_for_arm_room(dut):
    allowance = 4 * MTU
    cfg = Config(unsched=allowance, resend_timeout=50, resend_rounds=8, tombstone=12)
    bench = Bench(dut, seed=197, cfg=cfg)
    await start(dut, bench)
    first = Message(bench.rng, 70, 16 * MTU)
    second = Message(bench.rng, 71, 16 * MTU)
    await send(bench, [message.packet(offset) for message in (first, second) for offset in range(0, allowance, MTU)])
    await quiet_timer(bench, first)
    await quiet_timer(bench, second)
    assert not bench.linked
    taken = log_grants(bench)

    # short messages with a hole fill the held queue with one link each
    bench.held.add("tarm")
    held_from = bench.cycle
    fill = [Message(bench.rng, 240 + index, 2 * MTU) for index in range(ARM_DEPTH)]
    await send_held(bench, [item.packet(0) for item in fill])
    assert len(bench.model.expected["tarm"]) == ARM_DEPTH

    # each decision would link its message again, so none enters, though the control queue is empty
    plan = [(first, 8 * MTU, 2), (second, 6 * MTU, 5), (first, 12 * MTU, 1), (second, 16 * MTU, 3)]
    bench.gop_script += decisions(bench, plan)
    await run_for(bench, 600)
    assert not bench.model.expected["creq"]
    assert not taken, f"grant decisions taken with the arm queue full: {taken}"

    # one link leaves at a time. the two decisions that link hold an entry each, and the other two need a free
    # entry only while they pass
    freed = await trickle(bench, "tarm", lambda: len(taken) == len(plan))
    assert freed == 3, f"arm output let go {freed} times"

    # output back: every GRANT once, as decided, and each granted message linked again once
    bench.held.clear()
    await bench.settle()
    for message in (first, second):
        want = [(offset, prio) for owner, offset, prio in plan if owner is message]
        assert grants_of(bench, message) == want, f"slot {message.slot}: {grants_of(bench, message)}"
        links = [slot for _, cycle, (slot, _) in bench.log["tarm"] if cycle > held_from and slot == message.slot]
        assert len(links) == 1, f"slot {message.slot} linked {len(links)} times"
    report(dut, bench, "grant_waits_for_arm_room")
