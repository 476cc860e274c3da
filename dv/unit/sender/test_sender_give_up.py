import cocotb

from test_sender import (MTU, FLAG_RETRANSMIT, check_probe, check_retransmission, cycles, directed_env,
                         field, is_probe, new_data, pctl_for, settle, unsched_prio, wait_for)

PCTL_URGENT = 1 << 160
RESEND_UNSEEN = 1
ST_OK, ST_TIMEOUT, ST_NO_ROOM = 0, 1, 4
# the header leaves up to a tick after its decision, and the wheel adds a little lateness
SLACK = 3
# under output backpressure a header can wait a few more ticks before it is seen
OUTPUT_WAIT = 3


def probes(env, handle=None):
    return [x for x in env.headers if is_probe(x) and (handle is None or x["handle"] == handle)]


def aborts(env):
    return [x for x in env.headers if x["type"] == 4 and x["code"] == 1]


def status(env, index=0):
    return field(env.cpls[index], 175, 168)


async def taken(env):
    """Waits until the queued control words are in, and gives the tick."""
    await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "control taken")
    await cycles(env, 8)
    return int(env.dut.now.value)


async def until_tick(env, tick):
    await wait_for(env, lambda: int(env.dut.now.value) >= tick, f"tick {tick}", limit=env.tick * 200)


def check_abort(env, ref):
    ab = aborts(env)
    assert len(ab) == 1, ab
    a = ab[0]
    assert a["flags"] == 0 and a["prio"] == 7 and a["attempt"] == 0 and a["gprio"] == 0, a
    assert a["msn"] == ref["msn"] and a["handle"] == ref["handle"] and a["dst_inc"] == ref["dst_inc"], a


# give-up from the last answer


@cocotb.test()
async def test_give_up_while_sending(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.6, probe_timeout=10, probe_limit=4)
    give_up = env.probe_limit * env.probe_timeout
    length = 256 * MTU
    env.post(0x10000000, length, 9, 1)
    await wait_for(env, lambda: new_data(env), "first packet")
    first = new_data(env)[0]
    await wait_for(env, lambda: env.cpls, "give-up", limit=env.tick * (give_up + 40))
    assert status(env) == ST_TIMEOUT and field(env.cpls[0], 63, 0) == 1
    assert len(new_data(env)) < 256, "the message ended before the give-up"
    # every expiry arms the next one from its own tick, so the give-up comes at the first expiry
    # at or past GIVE_UP
    gave_up = env.cpl_now[0] - first["now"]
    assert give_up - 1 <= gave_up <= give_up + env.probe_timeout + SLACK, gave_up
    await cycles(env, 200)
    check_abort(env, first)

    # a probe at every expiry, each after packets that did not restart the timer
    p = probes(env)
    assert len(p) == env.probe_limit - 1, p
    events = [first] + p
    for earlier, later in zip(events, events[1:]):
        check_probe(later, first)
        assert later["gprio"] == unsched_prio(length) and later["attempt"] == 0, later
        spacing = later["now"] - earlier["now"]
        assert env.probe_timeout - OUTPUT_WAIT <= spacing <= env.probe_timeout + SLACK + OUTPUT_WAIT, spacing
        between = [x for x in new_data(env) if earlier["cycle"] < x["cycle"] < later["cycle"]]
        assert between, "no packet was sent between two probes"
    assert p[-1]["now"] - first["now"] < give_up + OUTPUT_WAIT, "a probe went out after GIVE_UP"

    # packets decided before the abort may still wait in the send result queue (8) and the
    # formatter (3), and no more than those leave after it
    abort_cycle = aborts(env)[0]["cycle"]
    late = [x for x in new_data(env) if x["cycle"] > abort_cycle]
    assert len(late) <= 11, late
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_probe_answers_keep_sending(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.6, probe_timeout=10, probe_limit=2)
    length = 256 * MTU
    env.post(0x11000000, length, 9, 1)
    await wait_for(env, lambda: new_data(env), "first packet")
    first = new_data(env)[0]

    # every probe is answered with BUSY WAITING, which restarts the timer, so the message lasts
    # for several give-up times
    answers = [first["now"]]
    while len(new_data(env)) < 256:
        await wait_for(env, lambda: len(probes(env)) >= len(answers) or len(new_data(env)) == 256, "probe",
                       limit=env.tick * 40)
        if len(probes(env)) >= len(answers):
            env.pctl_q.append(pctl_for(first, 5, 2))
            answers.append(await taken(env))
    assert env.cpls == [], env.cpls
    assert len(answers) >= 4, answers
    for answered_at, probe in zip(answers, probes(env)):
        check_probe(probe, first)
        spacing = probe["now"] - answered_at
        assert env.probe_timeout - 1 <= spacing <= env.probe_timeout + SLACK + OUTPUT_WAIT, spacing

    env.pctl_q.append(pctl_for(first, 4, 0))
    await wait_for(env, lambda: env.cpls, "completion")
    assert status(env) == ST_OK and aborts(env) == [] and env.dropped == 0
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


async def answer_restarts(dut, answer):
    """A blocked message takes one answer between its probes; the give-up moves with it."""
    env = await directed_env(dut, unsched=8192, probe_timeout=10, probe_limit=4, backoff=5)
    give_up = env.probe_limit * env.probe_timeout
    length = 20000
    env.post(0x12000000, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    first = new_data(env)[0]
    await until_tick(env, first["now"] + 25)
    probes_before = len(probes(env))
    assert probes_before == 2, probes(env)

    refusal = answer(env, first)
    answered_at = await taken(env)
    await wait_for(env, lambda: env.cpls, "give-up", limit=env.tick * (give_up + 60))
    assert status(env) == ST_TIMEOUT
    delay = env.cpl_now[0] - answered_at
    if refusal:
        # the backoff ends, the message starts again, and its probe timer runs from there
        restarted = [x for x in new_data(env) if x["cycle"] > probes(env)[probes_before - 1]["cycle"]]
        assert [x["offset"] for x in restarted] == [0, 4096] and restarted[0]["attempt"] == 1, restarted
        assert env.backoff + give_up - 1 <= delay <= env.backoff + give_up + env.probe_timeout + SLACK, delay
        next_probe = probes(env)[probes_before]
        assert env.backoff + env.probe_timeout - 1 <= next_probe["now"] - answered_at
        assert next_probe["now"] - answered_at <= env.backoff + env.probe_timeout + SLACK
    else:
        assert give_up - 1 <= delay <= give_up + SLACK, delay
        next_probe = probes(env)[probes_before]
        assert env.probe_timeout - 1 <= next_probe["now"] - answered_at <= env.probe_timeout + SLACK
    await cycles(env, 200)
    check_abort(env, first)
    assert env.dropped == 0
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_busy_waiting_restarts(dut):
    await answer_restarts(dut, lambda env, h: env.pctl_q.append(pctl_for(h, 5, 2)))


@cocotb.test()
async def test_grant_restarts(dut):
    # a GRANT that adds nothing to the credit still counts as an answer
    await answer_restarts(dut, lambda env, h: env.pctl_q.append(pctl_for(h, 2, offset=8192, gprio=2)))


@cocotb.test()
async def test_resend_restarts(dut):
    await answer_restarts(dut, lambda env, h: env.pctl_q.append(pctl_for(h, 3, offset=4096, length=4096)))


def refuse(code):
    def answer(env, h):
        env.pctl_q.append(pctl_for(h, 5, code))
        return True
    return answer


@cocotb.test()
async def test_no_room_taken_restarts(dut):
    await answer_restarts(dut, refuse(0))


@cocotb.test()
async def test_window_taken_restarts(dut):
    await answer_restarts(dut, refuse(1))


# give-up from the end of a backoff


async def give_up_after_backoff(dut, answer=None, final=False):
    """Refuses a message NO_ROOM once, or twice into the final state, optionally answers it inside the
    last backoff, and checks that the give-up counts from the end of that backoff."""
    busy_limit = 2 if final else 16
    env = await directed_env(dut, unsched=8192, probe_timeout=15, probe_limit=8, backoff=106,
                             busy_limit=busy_limit)
    give_up = env.probe_limit * env.probe_timeout
    env.post(0x1C000000, 20000, 9, 1)
    for k in range(busy_limit if final else 1):
        await wait_for(env, lambda: len(new_data(env)) == 2 * (k + 1), f"attempt {k}")
        h = new_data(env)[2 * k]
        env.pctl_q.append(pctl_for(h, 5, 0))
        refused_at = await taken(env)
        mark = env.headers[-1]["cycle"]
    if answer is not None:
        answer(env, h)
        answered_at = await taken(env)
        assert answered_at - refused_at <= 2, (answered_at, refused_at)

    # nothing leaves during the backoff, then DATA from offset 0 or the final PROBE
    await wait_for(env, lambda: [x for x in env.headers if x["cycle"] > mark], "end of the backoff",
                   limit=env.tick * (env.backoff + 20))
    resumed = [x for x in env.headers if x["cycle"] > mark][0]
    assert env.backoff - 1 <= resumed["now"] - refused_at <= env.backoff + SLACK, (resumed["now"], refused_at)
    if final and answer is None:
        check_probe(resumed, h)
    else:
        assert resumed["type"] == 1 and resumed["flags"] == 0 and resumed["offset"] == 0, resumed

    await wait_for(env, lambda: env.cpls, "give-up", limit=env.tick * (env.backoff + give_up + 80))
    assert status(env) == ST_TIMEOUT
    delay = env.cpl_now[0] - refused_at
    dut._log.info("give-up %d ticks after the refusal", delay)
    assert env.backoff + give_up - 1 <= delay <= env.backoff + give_up + env.probe_timeout + SLACK, delay
    ps = [x for x in probes(env) if x["cycle"] > mark]
    assert len(ps) >= env.probe_limit - 1, ps
    for earlier, later in zip(ps, ps[1:]):
        assert env.probe_timeout - 1 <= later["now"] - earlier["now"] <= env.probe_timeout + SLACK
    await cycles(env, 200)
    check_abort(env, h)
    assert env.dropped == 0
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_refusal_gives_up_after_backoff(dut):
    await give_up_after_backoff(dut)


@cocotb.test()
async def test_grant_in_backoff_keeps_give_up(dut):
    # a GRANT one tick after the refusal must not move the give-up back before the end of the backoff
    await give_up_after_backoff(dut, lambda env, h: env.pctl_q.append(pctl_for(h, 2, offset=8192, gprio=2)))


@cocotb.test()
async def test_busy_waiting_in_backoff_keeps_give_up(dut):
    await give_up_after_backoff(dut, lambda env, h: env.pctl_q.append(pctl_for(h, 5, 2)))


@cocotb.test()
async def test_final_backoff_gives_up_after_backoff(dut):
    await give_up_after_backoff(dut, final=True)


@cocotb.test()
async def test_grant_in_final_backoff_keeps_give_up(dut):
    await give_up_after_backoff(dut, lambda env, h: env.pctl_q.append(pctl_for(h, 2, offset=8192, gprio=2)),
                                final=True)


@cocotb.test()
async def test_unknown_restart_sets_answer(dut):
    env = await directed_env(dut, unsched=8192, probe_timeout=10, probe_limit=4)
    give_up = env.probe_limit * env.probe_timeout
    env.post(0x13000000, 20000, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    first = new_data(env)[0]
    assert first["dst_inc"] == 0
    await until_tick(env, first["now"] + 25)
    # first contact: the ACK UNKNOWN moves the known incarnation and restarts the message under a
    # new MSN, whose assignment starts the give-up time again
    env.pctl_q.append(pctl_for(first, 4, 2, inc=0x300))
    await wait_for(env, lambda: len(new_data(env)) == 4, "restart")
    again = new_data(env)[2]
    assert again["offset"] == 0 and again["dst_inc"] == 0x300, again
    await wait_for(env, lambda: env.cpls, "give-up", limit=env.tick * (give_up + 60))
    assert status(env) == ST_TIMEOUT
    assert give_up - 1 <= env.cpl_now[0] - again["now"] <= give_up + SLACK, (env.cpl_now[0], again["now"])
    await cycles(env, 200)
    check_abort(env, again)
    await env.wait_idle()


@cocotb.test()
async def test_refusal_not_taken_keeps_give_up(dut):
    env = await directed_env(dut, unsched=8192, probe_timeout=10, probe_limit=4)
    give_up = env.probe_limit * env.probe_timeout
    env.post(0x14000000, 20000, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    first = new_data(env)[0]
    await until_tick(env, first["now"] + 25)
    # a refusal of another attempt, and control that fails the slot check
    env.pctl_q.append(pctl_for(first, 5, 0, attempt=5))
    env.pctl_q.append(pctl_for(first, 5, 1, attempt=7))
    stale = dict(first, handle=first["handle"] ^ (1 << 10))
    env.pctl_q.append(pctl_for(stale, 5, 2))
    env.pctl_q.append(pctl_for(stale, 2, offset=20000, gprio=1))
    await taken(env)
    await wait_for(env, lambda: env.cpls, "give-up", limit=env.tick * (give_up + 60))
    assert status(env) == ST_TIMEOUT
    assert give_up - 1 <= env.cpl_now[0] - first["now"] <= give_up + SLACK, (env.cpl_now[0], first["now"])
    assert env.dropped == 3, env.dropped
    unknown = [x for x in env.headers if x["type"] == 4 and x["code"] == 2]
    assert len(unknown) == 1 and unknown[0]["handle"] == stale["handle"], unknown
    assert len(new_data(env)) == 2
    await cycles(env, 200)
    check_abort(env, first)
    await env.wait_idle()


# final state after the refusal limit


async def final_state(dut, busy_limit=2, **kw):
    """Refuses a message BUSY_LIMIT times and returns it at its final probe."""
    env = await directed_env(dut, unsched=8192, probe_timeout=10, probe_limit=4, backoff=5,
                             busy_limit=busy_limit, **kw)
    env.post(0x15000000, 20000, 9, 1)
    for k in range(busy_limit):
        await wait_for(env, lambda: len(new_data(env)) == 2 * (k + 1), f"attempt {k}")
        h = new_data(env)[2 * k]
        assert h["offset"] == 0 and h["attempt"] == k, h
        env.pctl_q.append(pctl_for(h, 5, 0))
    refused_at = await taken(env)
    await wait_for(env, lambda: probes(env), "final probe", limit=env.tick * 40)
    p = probes(env)[0]
    check_probe(p, h)
    assert p["attempt"] == busy_limit and p["gprio"] == unsched_prio(20000), p
    assert env.backoff - 1 <= p["now"] - refused_at <= env.backoff + SLACK, (p["now"], refused_at)
    assert len(new_data(env)) == 2 * busy_limit, "DATA sent in the final state"
    return env, h, p, refused_at


@cocotb.test()
async def test_final_resend_ends_no_room(dut):
    env, h, p, _ = await final_state(dut)
    # a RESEND of another attempt is handled as before: nothing is below the sent offset
    env.pctl_q.append(pctl_for(p, 3, offset=0, length=8192, attempt=0))
    await wait_for(env, lambda: [x for x in env.headers if x["type"] == 5], "NOT_SENT")
    busy = [x for x in env.headers if x["type"] == 5][0]
    assert busy["code"] == 3 and busy["offset"] == 0 and busy["length"] == 8192, busy
    await cycles(env, 50)
    assert env.cpls == [] and len(new_data(env)) == 4 and env.retransmitted == 0
    # a RESEND UNSEEN of another attempt sends nothing
    env.pctl_q.append(pctl_for(p, 3, RESEND_UNSEEN, offset=0, length=8192, attempt=0))
    await taken(env)
    await cycles(env, 50)
    assert env.cpls == [] and len([x for x in env.headers if x["type"] == 5]) == 1 and env.retransmitted == 0
    # the answer to the final probe ends the message
    env.pctl_q.append(pctl_for(p, 3, RESEND_UNSEEN, offset=0, length=8192, attempt=p["attempt"]))
    await wait_for(env, lambda: env.cpls, "completion")
    c = env.cpls[0]
    assert status(env) == ST_NO_ROOM and field(c, 63, 0) == 1 and field(c, 95, 64) == h["msn"]
    await cycles(env, 100)
    check_abort(env, h)
    assert len(new_data(env)) == 4 and env.retransmitted == 0
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


async def leave_final(dut, answer):
    env, h, p, _ = await final_state(dut)
    answer(env, p)
    await wait_for(env, lambda: len(new_data(env)) == 6, "restart from offset 0")
    again = new_data(env)[4:6]
    assert [x["offset"] for x in again] == [0, 4096], again
    assert all(x["attempt"] == 2 and x["msn"] == h["msn"] and x["handle"] == h["handle"] for x in again)
    # out of the final state, a RESEND of the current attempt is served as any other
    env.pctl_q.append(pctl_for(p, 3, offset=0, length=4096, attempt=p["attempt"]))
    await wait_for(env, lambda: env.retransmitted == 1, "retransmission")
    assert env.cpls == [] and aborts(env) == []
    # the refusal count stays at the limit, so one more NO_ROOM goes to the final state again
    env.pctl_q.append(pctl_for(again[0], 5, 0))
    await wait_for(env, lambda: len(probes(env)) == 2, "second final probe", limit=env.tick * 40)
    assert probes(env)[1]["attempt"] == 3
    await cycles(env, 50)
    assert len(new_data(env)) == 6 and env.cpls == []
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: env.cpls, "completion")
    assert status(env) == ST_OK and aborts(env) == [] and env.dropped == 0
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_final_grant_restarts(dut):
    await leave_final(dut, lambda env, p: env.pctl_q.append(pctl_for(p, 2, offset=8192, gprio=3)))


@cocotb.test()
async def test_final_busy_waiting_restarts(dut):
    await leave_final(dut, lambda env, p: env.pctl_q.append(pctl_for(p, 5, 2)))


@cocotb.test()
async def test_window_out_of_final_sends_again(dut):
    env, h, p, _ = await final_state(dut)
    env.pctl_q.append(pctl_for(p, 2, offset=8192, gprio=3))
    await wait_for(env, lambda: len(new_data(env)) == 6, "restart from offset 0")
    again = new_data(env)[4]
    # a WINDOW refusal does not count toward the limit, so after its backoff the message sends DATA, not a PROBE
    env.pctl_q.append(pctl_for(again, 5, 1))
    refused_at = await taken(env)
    await wait_for(env, lambda: len(new_data(env)) == 8, "restart after the backoff", limit=env.tick * 40)
    third = new_data(env)[6]
    assert third["offset"] == 0 and third["attempt"] == 3 and third["msn"] == h["msn"], third
    assert env.backoff - 1 <= third["now"] - refused_at <= env.backoff + SLACK, (third["now"], refused_at)
    assert [x for x in probes(env) if x["attempt"] == 3 and x["cycle"] < third["cycle"]] == []
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: env.cpls, "completion")
    assert status(env) == ST_OK and aborts(env) == [] and env.dropped == 0
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_final_ack_ok(dut):
    env, h, p, _ = await final_state(dut)
    env.pctl_q.append(pctl_for(p, 4, 0))
    await wait_for(env, lambda: env.cpls, "completion")
    assert status(env) == ST_OK and field(env.cpls[0], 95, 64) == h["msn"]
    await cycles(env, 100)
    assert aborts(env) == [] and len(new_data(env)) == 4
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_final_no_answer_gives_up(dut):
    env, h, p, refused_at = await final_state(dut)
    give_up = env.probe_limit * env.probe_timeout
    await wait_for(env, lambda: env.cpls, "give-up", limit=env.tick * (give_up + 60))
    assert status(env) == ST_TIMEOUT
    delay = env.cpl_now[0] - refused_at
    assert env.backoff + give_up - 1 <= delay <= env.backoff + give_up + env.probe_timeout + SLACK, delay
    await cycles(env, 100)
    # probes follow the final one every PROBE_TIMEOUT, and no DATA goes out
    ps = probes(env)
    assert len(ps) >= 3, ps
    for earlier, later in zip(ps, ps[1:]):
        assert env.probe_timeout - 1 <= later["now"] - earlier["now"] <= env.probe_timeout + SLACK
        assert later["attempt"] == p["attempt"]
    assert len(new_data(env)) == 4
    check_abort(env, h)
    await env.wait_idle()


# priorities


@cocotb.test()
async def test_urgent_retransmission(dut):
    env = await directed_env(dut, unsched=8192)
    addr, length = 0x16000000, 20000
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    h = new_data(env)[0]
    env.pctl_q.append(pctl_for(h, 2, offset=length, gprio=1))
    await wait_for(env, lambda: len(new_data(env)) == 5, "granted packets")
    assert [x["prio"] for x in new_data(env)] == [unsched_prio(length)] * 2 + [1] * 3
    await settle(env)
    # scheduled and unscheduled ranges, each asked for with and without URGENT
    asks = [(12288, True, 7), (12288, False, 1), (0, True, 7), (0, False, unsched_prio(length))]
    for k, (offset, urgent, prio) in enumerate(asks):
        word = pctl_for(h, 3, offset=offset, length=4096)
        env.pctl_q.append(word | PCTL_URGENT if urgent else word)
        await wait_for(env, lambda: env.retransmitted == k + 1, f"retransmission {k}")
        await cycles(env, 20)
        rt = [x for x in env.headers if x["type"] == 1 and x["flags"] == FLAG_RETRANSMIT][k]
        assert rt["offset"] == offset and rt["prio"] == prio, (rt, prio)
        if not urgent:
            check_retransmission(env, rt, addr, offset, length, env.unsched)
    assert not [x for x in env.headers if x["type"] != 1]
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: env.cpls, "completion")
    assert status(env) == ST_OK
    await env.wait_idle()


@cocotb.test()
async def test_probe_priority_field(dut):
    env = await directed_env(dut, unsched=1 << 20, probe_timeout=10, probe_limit=50)
    # lengths on both sides of the cutoffs that the priority split leaves in use
    lengths = [500, 1024, 1025, 5000, 8193, 65536, 65537, 300000]
    for k, length in enumerate(lengths):
        env.post(0x17000000 + k * 0x100000, length, 9, k + 1)
    await wait_for(env, lambda: len({x["handle"] for x in probes(env)}) == len(lengths), "probes",
                   limit=env.tick * 60)
    for x in probes(env):
        assert x["gprio"] == unsched_prio(x["msg_len"]), x
    assert sorted({unsched_prio(n) for n in lengths}) == [4, 5, 6, 7]
    # other control headers of the sender keep the field at 0
    ref = new_data(env)[0]
    stale = dict(ref, handle=ref["handle"] ^ (1 << 10))
    env.pctl_q.append(pctl_for(stale, 3, offset=0, length=100))
    await wait_for(env, lambda: [x for x in env.headers if x["type"] == 4], "ACK UNKNOWN")
    assert [(x["code"], x["gprio"]) for x in env.headers if x["type"] != 1] == [(2, 0)]
    for x in new_data(env):
        assert x["gprio"] == 0 and x["prio"] == unsched_prio(x["msg_len"]), x


# the limit at its largest


@cocotb.test()
async def test_give_up_time_saturated(dut):
    # PROBE_LIMIT x PROBE_TIMEOUT is 2^15 ticks, so both the give-up time and twice it stay at
    # 32,768, and an unanswered message ends there instead of wrapping past 2^16
    env = await directed_env(dut, unsched=8192, bp=0.0, probe_timeout=4096, probe_limit=8)
    span = 1 << 15
    env.post(0x13000000, 100, 9, 1)
    await wait_for(env, lambda: new_data(env), "packet")
    first = new_data(env)[0]
    await wait_for(env, lambda: env.cpls, "give-up", limit=env.tick * (span + env.probe_timeout + 200))
    assert status(env) == ST_TIMEOUT and field(env.cpls[0], 63, 0) == 1
    # a probe deadline this far ahead is reached through links BACKOFF ticks apart
    gave_up = (env.cpl_now[0] - first["now"]) & 0xFFFF
    assert span - 1 <= gave_up <= span + env.backoff + SLACK, gave_up
    await cycles(env, 200)
    check_abort(env, first)
    p = probes(env)
    assert len(p) == env.probe_limit - 1, [x["now"] - first["now"] for x in p]
    for n, x in enumerate(p, 1):
        assert n * env.probe_timeout - 1 <= x["now"] - first["now"] <= n * env.probe_timeout + env.backoff + SLACK, x
    await env.wait_idle()
    assert int(dut.live_count.value) == 0
