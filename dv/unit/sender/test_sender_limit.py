import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from test_sender import (MTU, FLAG_RETRANSMIT, cycles, directed_env, field, is_probe, make_pctl, new_data,
                         pctl_for, settle, wait_for)

ST_OK, ST_TIMEOUT = 0, 1
BLOCKED_LENGTH = 20000
# the header leaves up to a tick after its decision, and the wheel adds a little lateness
SLACK = 3
# packets handed to the transmit path wait in the lists of packets in transit
DATA_IN_TRANSIT = 16
RETX_IN_TRANSIT = 8


def status(c):
    return field(c, 175, 168)


def give_up_time(env):
    return env.probe_limit * env.probe_timeout


def aborts(env, ref):
    return [h for h in env.headers if h["type"] == 4 and h["code"] == 1 and h["handle"] == ref["handle"]]


def own(env, ref, after=0):
    return [h for h in env.headers if h["handle"] == ref["handle"] and h["cycle"] > after]


def retransmissions(env, ref):
    return [h for h in own(env, ref) if h["type"] == 1 and h["flags"] == FLAG_RETRANSMIT]


def check_abort(env, ref):
    ab = aborts(env, ref)
    assert len(ab) == 1, ab
    assert ab[0]["msn"] == ref["msn"] and ab[0]["dst_inc"] == ref["dst_inc"], (ab[0], ref)


def now(env):
    return int(env.dut.now.value)


async def limit_env(dut, **kw):
    kw.setdefault("unsched", 8192)
    kw.setdefault("probe_limit", 4)
    env = await directed_env(dut, bp=0.0, probe_timeout=10, backoff=5, **kw)
    env.takes = []
    cocotb.start_soon(watch_takes(env))
    return env


async def until_tick(env, tick):
    await wait_for(env, lambda: now(env) >= tick, f"tick {tick}", limit=env.tick * (tick - now(env) + 20))


async def answer_at(env, word, tick):
    """Offers one control word at the start of tick and checks that the input takes it in that tick."""
    assert now(env) < tick, (now(env), tick)
    await until_tick(env, tick)
    count = len(env.takes)
    env.pctl_q.append(word)
    await wait_for(env, lambda: len(env.takes) > count, "control word taken", limit=env.tick)
    assert env.takes[count] == (word, tick), (env.takes[count][1], tick)
    return tick


async def hold_expiries(env, held):
    # Both sides are forced, because the table's ready does not wait for a valid. A force or release
    # at the rising edge races the flops that sample it, so it is made at the falling edge.
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.u_table.s_texp_valid.value = Force(0) if held else Release()
    dut.texp_ready.value = Force(0) if held else Release()


async def watch_takes(env):
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_pctl_valid.value) and int(dut.s_pctl_ready.value):
            env.takes.append((int(dut.s_pctl_data.value), int(dut.now.value)))


async def blocked_message(env, cookie=1):
    """A message that has sent its unscheduled packets and waits for a GRANT, with its answer tick set by
    a BUSY WAITING two ticks later."""
    env.post(0x20000000 * cookie, BLOCKED_LENGTH, 9, cookie)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    first = new_data(env)[0]
    base = await answer_at(env, pctl_for(first, 5, 2), now(env) + 2)
    return first, base


async def wait_give_up(env, count=1, ticks=400):
    await wait_for(env, lambda: len(env.cpls) >= count, "give-up", limit=env.tick * ticks)
    assert status(env.cpls[count - 1]) == ST_TIMEOUT, status(env.cpls[count - 1])
    return env.cpl_now[count - 1]


# answers one tick before the limit and at it

ANSWERS = {
    "grant": lambda h: pctl_for(h, 2, offset=BLOCKED_LENGTH, gprio=2),
    "resend": lambda h: pctl_for(h, 3, offset=0, length=MTU),
    "waiting": lambda h: pctl_for(h, 5, 2),
    "refusal": lambda h: pctl_for(h, 5, 0),
}


async def check_taken(env, first, kind, at, mark):
    """The answer acts as any other, and the give-up counts from it."""
    give_up = give_up_time(env)
    answer_tick = at + env.backoff if kind == "refusal" else at
    if kind == "grant":
        await wait_for(env, lambda: len(new_data(env)) == 5, "granted packets", limit=env.tick * 40)
        assert [h["offset"] for h in new_data(env)[2:]] == [8192, 12288, 16384]
    elif kind == "resend":
        await wait_for(env, lambda: retransmissions(env, first), "retransmission", limit=env.tick * 40)
        rt = retransmissions(env, first)
        assert len(rt) == 1 and rt[0]["offset"] == 0, rt
    elif kind == "refusal":
        await wait_for(env, lambda: len(new_data(env)) == 4, "restart", limit=env.tick * 40)
        again = new_data(env)[2]
        assert again["offset"] == 0 and again["attempt"] == 1 and again["msn"] == first["msn"], again
        assert again["now"] >= answer_tick, (again["now"], answer_tick)
    gave_up = await wait_give_up(env, ticks=give_up + 100)
    delay = gave_up - answer_tick
    env.dut._log.info("given up %d ticks after the answer tick %d", delay, answer_tick)
    assert give_up - 1 <= delay <= give_up + env.probe_timeout + SLACK, delay
    assert not [h for h in own(env, first, mark) if h["type"] in (4, 5) and h["code"] != 1]


async def check_dropped(env, first, released, mark, dropped):
    """The answer counts for nothing, so the expiry held past the limit ends the message."""
    assert env.dropped == dropped + 1, (env.dropped, dropped)
    gave_up = await wait_give_up(env, ticks=40)
    assert released <= gave_up <= released + SLACK, (gave_up, released)
    await cycles(env, 200)
    late = own(env, first, mark)
    assert not [h for h in late if h["type"] == 1 and not is_probe(h)], late
    assert not [h for h in late if h["type"] in (4, 5) and h["code"] != 1], late
    assert len(new_data(env)) == 2 and env.retransmitted == 0
    assert env.dropped == dropped + 1


@cocotb.parametrize(kind=list(ANSWERS), at_limit=[False, True], deferred=[False, True])
@cocotb.test()
async def test_answer_near_limit(dut, kind, at_limit, deferred):
    env = await limit_env(dut)
    give_up = give_up_time(env)
    first, base = await blocked_message(env)
    limit = base + 2 * give_up

    if deferred:
        # the held PROBE defers the give-up due at base + give_up, which moves the answer tick on by
        # the give-up time and leaves one give-up time to the limit
        env.hdr_hold = True
        await until_tick(env, limit - 4)
        assert env.cpls == [], "no deferral"
    await hold_expiries(env, True)
    mark = env.cycle
    dropped = env.dropped

    at = await answer_at(env, ANSWERS[kind](first), limit if at_limit else limit - 1)
    await cycles(env, 2 * env.tick)
    if at_limit:
        assert env.dropped == dropped + 1, "answer at the limit not dropped"
    else:
        assert env.dropped == dropped, "answer before the limit dropped"

    await until_tick(env, limit + 3)
    env.hdr_hold = False
    await until_tick(env, limit + env.backoff + 3)
    released = now(env)
    await hold_expiries(env, False)
    if at_limit:
        await check_dropped(env, first, released, mark, dropped)
    else:
        await check_taken(env, first, kind, at, mark)
        assert env.dropped == dropped
    await cycles(env, 200)
    check_abort(env, first)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


# expiries late past the limit


@cocotb.test()
async def test_late_expiry_gives_up_held(dut):
    env = await limit_env(dut)
    give_up = give_up_time(env)
    first, base = await blocked_message(env)
    limit = base + 2 * give_up

    # the first expiry sends a PROBE, which waits at the header output; the next one comes half a
    # give-up time past the limit
    env.hdr_hold = True
    await until_tick(env, base + env.probe_timeout + SLACK + 2)
    await hold_expiries(env, True)
    await until_tick(env, limit + give_up // 2)
    assert env.cpls == []
    released = now(env)
    await hold_expiries(env, False)

    # no deferral and no PROBE, although the PROBE is still held
    gave_up = await wait_give_up(env, ticks=40)
    assert released <= gave_up <= released + SLACK, (gave_up, released)
    await cycles(env, 100)
    assert not aborts(env, first)
    freed = env.cycle
    env.hdr_hold = False
    await wait_for(env, lambda: aborts(env, first), "ACK ABORTED")
    await cycles(env, 200)
    after = own(env, first, freed)
    assert len(after) == 2 and is_probe(after[0]) and after[1] is aborts(env, first)[0], after
    assert len([h for h in own(env, first) if is_probe(h)]) == 1
    check_abort(env, first)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


# sends past the limit


async def open_output(env, limit, past_limit):
    """Opens the held header output half a give-up time before the limit, or past it while the give-up is
    held back."""
    if past_limit:
        await until_tick(env, limit - 6)
        await hold_expiries(env, True)
        assert env.cpls == [], "no deferral"
        await until_tick(env, limit + 3)
    else:
        await until_tick(env, limit - give_up_time(env) // 2)
        assert env.cpls == [], "no deferral"
    env.hdr_hold = False
    # one message sends a packet every few cycles, since it has one send in flight at a time
    await cycles(env, 60 * env.tick)


async def close_out(env, limit, past_limit):
    if past_limit:
        # nothing more goes out, and the expiry held past the limit gives the message up
        released = now(env)
        await hold_expiries(env, False)
        gave_up = await wait_give_up(env, ticks=40)
        assert released <= gave_up <= released + SLACK, (gave_up, released)
    else:
        # the deferral was used, so the give-up comes at the first expiry at or past the limit
        gave_up = await wait_give_up(env, ticks=give_up_time(env))
        assert limit - 1 <= gave_up <= limit + env.probe_timeout + SLACK, (gave_up, limit)
    await cycles(env, 200)


@cocotb.parametrize(past_limit=[True, False])
@cocotb.test()
async def test_data_near_limit(dut, past_limit):
    # a give-up time long enough for the whole message to leave in the half before the limit
    env = await limit_env(dut, unsched=1 << 20, probe_limit=16)
    give_up = give_up_time(env)
    packets = 64

    # every packet waits at the header output from the start, so the held packets defer the give-up
    env.hdr_hold = True
    await until_tick(env, now(env) + 1)
    env.post(0x30000000, packets * MTU, 9, 1)
    await wait_for(env, lambda: len(env.msgs) == 1, "command taken")
    # the answer tick is the MSN assignment, within a tick of the command
    posted = now(env)
    limit = posted + 1 + 2 * give_up
    await open_output(env, limit, past_limit)
    left = len(new_data(env))
    dut._log.info("%d of %d packets left after the output opened", left, packets)
    if past_limit:
        # only packets handed to the transmit path before the limit leave
        assert 0 < left <= DATA_IN_TRANSIT, left
        await cycles(env, 30 * env.tick)
        assert len(new_data(env)) == left and env.cpls == []
    else:
        assert left == packets, left

    await close_out(env, limit, past_limit)
    assert len(new_data(env)) == left and len(env.descs) == left and env.retransmitted == 0
    check_abort(env, new_data(env)[0])
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.parametrize(past_limit=[True, False])
@cocotb.test()
async def test_resend_near_limit(dut, past_limit):
    # a give-up time longer than the wait for the send guard
    env = await limit_env(dut, unsched=1 << 20, probe_limit=16)
    give_up = give_up_time(env)
    packets = 12
    env.post(0x40000000, packets * MTU, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == packets, "packets")
    first = new_data(env)[0]
    await settle(env)

    # the whole message is asked for while the output is held, and the retransmissions wait there
    env.hdr_hold = True
    base = await answer_at(env, pctl_for(first, 3, offset=0, length=packets * MTU), now(env) + 1)
    limit = base + 2 * give_up
    dropped = env.dropped
    await open_output(env, limit, past_limit)
    sent = len(retransmissions(env, first))
    dut._log.info("%d of %d retransmissions left after the output opened", sent, packets)
    if past_limit:
        # only retransmissions handed to the transmit path before the limit leave
        assert 0 < sent <= RETX_IN_TRANSIT, sent
        await cycles(env, 30 * env.tick)
        assert len(retransmissions(env, first)) == sent and env.cpls == []
    else:
        assert sent == packets, sent
    assert not [h for h in own(env, first) if h["type"] == 5], "range answered BUSY NOT_SENT"

    await close_out(env, limit, past_limit)
    assert len(retransmissions(env, first)) == sent and len(new_data(env)) == packets
    assert env.dropped == dropped
    check_abort(env, first)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


# ACK OK around the give-up


@cocotb.test()
async def test_ack_ok_past_limit(dut):
    env = await limit_env(dut)
    give_up = give_up_time(env)
    first, base = await blocked_message(env)
    await hold_expiries(env, True)
    dropped = env.dropped

    # taken past the limit, before the held expiry reaches the table
    at = await answer_at(env, pctl_for(first, 4, 0), base + 2 * give_up + 5)
    await wait_for(env, lambda: env.cpls, "completion", limit=env.tick * 4)
    assert status(env.cpls[0]) == ST_OK and env.cpl_now[0] - at <= 1, (status(env.cpls[0]), env.cpl_now[0])

    await hold_expiries(env, False)
    await cycles(env, 4 * env.probe_timeout * env.tick)
    assert len(env.cpls) == 1 and not aborts(env, first) and env.dropped == dropped
    assert not [h for h in own(env, first) if is_probe(h)]
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_ack_ok_after_give_up(dut):
    env = await limit_env(dut)
    give_up = give_up_time(env)
    first, base = await blocked_message(env)
    gave_up = await wait_give_up(env, ticks=give_up + 40)
    assert give_up - 1 <= gave_up - base <= give_up + env.probe_timeout + SLACK

    # the slot is freed, so the ACK OK fails the slot check
    dropped = env.dropped
    await answer_at(env, pctl_for(first, 4, 0), now(env) + 2)
    await cycles(env, 4 * env.probe_timeout * env.tick)
    assert len(env.cpls) == 1 and env.dropped == dropped + 1
    check_abort(env, first)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_ack_ok_to_ended_slot(dut):
    env = await limit_env(dut)
    give_up = give_up_time(env)
    first, base = await blocked_message(env)

    # GRANTs to a slot that holds no message fill the held control request queue, so the give-up
    # keeps the slot ended with its ACK ABORTED owed
    env.creq_hold = True
    for _ in range(8):
        env.pctl_q.append(make_pctl(2, 0, 99, 0x77, 5, 0x3F0, offset=4096, msg_len=4096))
    await wait_for(env, lambda: not env.pctl_q and not env.pending, "GRANTs taken")
    await until_tick(env, base + 2 * give_up + 5)
    assert env.cpls == [] and int(dut.busy.value) == 1

    dropped = env.dropped
    await answer_at(env, pctl_for(first, 4, 0), now(env) + 2)
    await cycles(env, 2 * env.tick)
    assert env.dropped == dropped + 1 and env.cpls == []

    env.creq_hold = False
    await wait_give_up(env, ticks=4 * env.probe_timeout)
    await cycles(env, 200)
    assert len(env.cpls) == 1
    check_abort(env, first)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


# restarting ACK UNKNOWN


@cocotb.parametrize(at_limit=[False, True])
@cocotb.test()
async def test_restart_near_limit(dut, at_limit):
    env = await limit_env(dut)
    give_up = give_up_time(env)
    first, base = await blocked_message(env)
    assert first["dst_inc"] == 0
    limit = base + 2 * give_up
    await hold_expiries(env, True)
    dropped = env.dropped
    mark = env.cycle

    # first contact, so the ACK UNKNOWN restarts the message under the new incarnation
    word = pctl_for(first, 4, 2, inc=0x4400)
    at = await answer_at(env, word, limit if at_limit else limit - 1)
    await cycles(env, 4 * env.tick)
    restarted = [h for h in new_data(env) if h["dst_inc"] == 0x4400]
    if at_limit:
        assert env.dropped == dropped + 1 and restarted == [], (env.dropped, restarted)
    else:
        assert env.dropped == dropped and restarted, env.dropped

    await until_tick(env, at + 8)
    released = now(env)
    await hold_expiries(env, False)
    if at_limit:
        await check_dropped(env, first, released, mark, dropped)
        ref = first
    else:
        ref = restarted[0]
        assert ref["offset"] == 0 and ref["msn"] == 0, ref
        gave_up = await wait_give_up(env, ticks=give_up + 60)
        assert give_up - 1 <= gave_up - ref["now"] <= give_up + env.probe_timeout + SLACK, (gave_up, ref["now"])
        assert env.dropped == dropped
    await cycles(env, 200)
    check_abort(env, ref)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0
