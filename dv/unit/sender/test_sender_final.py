import cocotb

from test_sender import check_probe, cycles, directed_env, field, new_data, pctl_for, unsched_prio, wait_for
from test_sender_give_up import ST_NO_ROOM, ST_TIMEOUT, SLACK, aborts, check_abort, probes, status, taken

GIVE_UP_CEILING = 1 << 15
BUSY_NO_ROOM, BUSY_WINDOW, BUSY_WAITING = 0, 1, 2
RESEND_UNSEEN = 1


def sent_after(env, cycle, handle):
    return [x for x in env.headers if x["cycle"] > cycle and x["handle"] == handle]


# give-up time saturates at 2^15 ticks


@cocotb.test()
async def test_give_up_saturates(dut):
    # 250 x 255 ticks is far above the ceiling, and a 250-tick spacing does not divide 2^15
    env = await directed_env(dut, unsched=8192, probe_timeout=250, probe_limit=255)
    limit = GIVE_UP_CEILING + env.probe_timeout + SLACK
    env.post(0x18000000, 20000, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    first = new_data(env)[0]
    await wait_for(env, lambda: env.cpls, "give-up", limit=env.tick * (limit + 100))
    assert status(env) == ST_TIMEOUT and field(env.cpls[0], 95, 64) == first["msn"]

    # the MSN assignment is the last answer, and the header is seen up to a tick after it
    gave_up = env.cpl_now[0] - first["now"]
    dut._log.info("give-up %d ticks after the last answer, window [%d, %d], %d probes",
                  gave_up, GIVE_UP_CEILING - 1, limit, len(probes(env)))
    assert GIVE_UP_CEILING - 1 <= gave_up <= limit, gave_up
    await cycles(env, 200)
    check_abort(env, first)
    assert len(new_data(env)) == 2
    for p in probes(env):
        check_probe(p, first)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


# final state


async def refuse_to_limit(env, busy_limit, length=20000, window_refusals=0):
    """Refuses every attempt, WINDOW first and then NO_ROOM up to the limit, and gives the tick of the last."""
    packets = -(-min(length, env.unsched) // 4096)
    plan = [BUSY_WINDOW] * window_refusals + [BUSY_NO_ROOM] * busy_limit
    for k, code in enumerate(plan):
        await wait_for(env, lambda: len(new_data(env)) == packets * (k + 1), f"attempt {k}")
        h = new_data(env)[packets * k]
        # the attempt wraps from 255 to 1
        assert h["offset"] == 0 and h["attempt"] == (k - 1) % 255 + 1 if k else h["attempt"] == 0, h
        env.pctl_q.append(pctl_for(h, 5, code))
    return h, await taken(env)


async def final_probe(env, after_cycle, handle):
    await wait_for(env, lambda: [x for x in probes(env, handle) if x["cycle"] > after_cycle], "final probe",
                   limit=env.tick * (env.backoff + 20))
    return [x for x in probes(env, handle) if x["cycle"] > after_cycle][0]


@cocotb.test()
async def test_final_probe_refused(dut):
    busy_limit = 2
    env = await directed_env(dut, unsched=8192, probe_timeout=30, probe_limit=8, backoff=5, busy_limit=busy_limit)
    env.post(0x19000000, 20000, 9, 1)
    h, refused_at = await refuse_to_limit(env, busy_limit)
    p = await final_probe(env, 0, h["handle"])
    check_probe(p, h)
    assert p["attempt"] == busy_limit

    # a BUSY WINDOW of the final PROBE, then a NO_ROOM of the next one, each of its own attempt
    for k, code in enumerate((BUSY_WINDOW, BUSY_NO_ROOM)):
        env.pctl_q.append(pctl_for(p, 5, code))
        refused_at = await taken(env)
        mark = env.headers[-1]["cycle"] if env.headers else 0
        again = await final_probe(env, p["cycle"], h["handle"])
        check_probe(again, h)
        assert again["attempt"] == p["attempt"] + 1, (again, p)
        assert env.backoff - 1 <= again["now"] - refused_at <= env.backoff + SLACK, (again["now"], refused_at)
        others = [x for x in sent_after(env, mark, h["handle"]) if x["cycle"] < again["cycle"]]
        assert others == [], others
        p = again
    assert env.dropped == 0 and env.cpls == []
    assert len(new_data(env)) == 2 * busy_limit, "DATA sent in the final state"

    # still in the final state: the answer to the last PROBE ends the message NO_ROOM
    env.pctl_q.append(pctl_for(p, 3, RESEND_UNSEEN, offset=0, length=8192, attempt=p["attempt"]))
    await wait_for(env, lambda: env.cpls, "completion")
    assert status(env) == ST_NO_ROOM and field(env.cpls[0], 95, 64) == h["msn"]
    await cycles(env, 100)
    check_abort(env, h)
    assert len(new_data(env)) == 2 * busy_limit and env.retransmitted == 0
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


async def answer_in_final_backoff(dut, answer):
    busy_limit = 2
    env = await directed_env(dut, unsched=8192, probe_timeout=60, probe_limit=8, backoff=20, busy_limit=busy_limit)
    length = 20000
    env.post(0x1A000000, length, 9, 1)
    h, refused_at = await refuse_to_limit(env, busy_limit, length)
    mark = env.headers[-1]["cycle"]

    # the answer lands well inside the backoff
    answer(env, h)
    answered_at = await taken(env)
    assert answered_at - refused_at < env.backoff - 5, (answered_at, refused_at)
    await wait_for(env, lambda: sent_after(env, mark, h["handle"]), "restart", limit=env.tick * (env.backoff + 20))
    restart = sent_after(env, mark, h["handle"])[0]
    assert not restart["flags"] & 2, f"a PROBE went out before the restart: {restart}"
    assert restart["type"] == 1 and restart["flags"] == 0 and restart["offset"] == 0, restart
    assert restart["attempt"] == busy_limit and restart["msn"] == h["msn"], restart
    assert env.backoff - 1 <= restart["now"] - refused_at <= env.backoff + SLACK, (restart["now"], refused_at)
    await wait_for(env, lambda: len(new_data(env)) >= 2 * busy_limit + 2, "second packet of the restart")
    assert new_data(env)[2 * busy_limit + 1]["offset"] == 4096
    assert env.dropped == 0 and env.cpls == []

    # sending again, so a RESEND of the current attempt is served rather than ending the message
    env.pctl_q.append(pctl_for(restart, 3, offset=0, length=4096, attempt=restart["attempt"]))
    await wait_for(env, lambda: env.retransmitted == 1, "retransmission")
    assert env.cpls == [] and aborts(env) == []
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: env.cpls, "completion")
    assert status(env) == 0 and aborts(env) == []
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_grant_in_final_backoff(dut):
    await answer_in_final_backoff(dut, lambda env, h: env.pctl_q.append(pctl_for(h, 2, offset=12288, gprio=3)))


@cocotb.test()
async def test_busy_waiting_in_final_backoff(dut):
    await answer_in_final_backoff(dut, lambda env, h: env.pctl_q.append(pctl_for(h, 5, BUSY_WAITING)))


# attempt wraps past 255 in the final state


@cocotb.test()
async def test_final_attempt_wraps(dut):
    # 254 WINDOW and 2 NO_ROOM refusals take the attempt past 255, where it wraps to 1 and never to 0
    busy_limit = 2
    window_refusals = 256 - busy_limit
    length = 6000
    env = await directed_env(dut, unsched=8192, probe_timeout=60, probe_limit=8, backoff=1, busy_limit=busy_limit)
    env.post(0x1B000000, length, 9, 1)
    h, refused_at = await refuse_to_limit(env, busy_limit, length, window_refusals)
    p = await final_probe(env, 0, h["handle"])
    check_probe(p, h)
    assert p["attempt"] == 1, p
    assert env.cpls == [] and env.dropped == 0

    # the receiver holds the message and its own pass asks for the second packet with attempt 0, which is
    # not the answer to the final PROBE
    env.pctl_q.append(pctl_for(p, 3, offset=4096, length=length - 4096, attempt=0))
    await cycles(env, env.tick * 10)
    assert env.cpls == [] and aborts(env) == [], env.cpls

    # the stateless answer to the final PROBE echoes its attempt and ends the message
    env.pctl_q.append(pctl_for(p, 3, RESEND_UNSEEN, offset=0, length=length, attempt=1))
    await wait_for(env, lambda: env.cpls, "completion", limit=env.tick * 40)
    assert status(env) == ST_NO_ROOM and field(env.cpls[0], 95, 64) == h["msn"]
    await cycles(env, 100)
    check_abort(env, h)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0
