import cocotb

from test_sender import (Env, cycles, directed_env, field, is_probe, make_pctl, new_data, pctl_for,
                         wait_cpls, wait_for)

ST_OK = 0
ST_TIMEOUT = 1
ST_PEER_RESET = 3


def status(c):
    return field(c, 175, 168)


def aborts(env):
    return [h for h in env.headers if h["type"] == 4 and h["code"] == 1]


# an idle wheel emits each expiry within a few ticks of its deadline
IDLE_LATENESS = 3


def give_up_cycles(env):
    return env.probe_limit * env.probe_timeout * env.tick


async def first_contact(env, dst, inc, cookie):
    """One message to dst, restarted under inc by an ACK UNKNOWN and then acknowledged."""
    env.post(0x100000 * cookie, 100, dst, cookie)
    await wait_for(env, lambda: len(new_data(env)) >= 1, "first contact packet")
    h = new_data(env)[-1]
    assert h["dst_inc"] == 0
    env.pctl_q.append(make_pctl(4, 2, dst, inc, h["msn"], h["handle"], msg_len=100))
    await wait_for(env, lambda: new_data(env)[-1]["dst_inc"] == inc, "restarted packet")
    h = new_data(env)[-1]
    env.pctl_q.append(pctl_for(h, 4, inc=inc))
    await wait_cpls(env, len(env.cpls) + 1)


@cocotb.test()
async def test_recorded_incarnation(dut):
    env = await directed_env(dut, unsched=8192, bp=0.0)
    await first_contact(env, 30, 0x4400, 1)
    c = env.cpls[-1]
    assert status(c) == ST_OK and field(c, 191, 176) == 0x4400, hex(field(c, 191, 176))

    # the next message is numbered under 0x4400, and a restarted receiver answers it
    env.post(0x9000000, 12288, 30, 2)
    await wait_for(env, lambda: len(new_data(env)) == 4, "two unscheduled packets")
    h = new_data(env)[2]
    assert h["msn"] == 1 and h["dst_inc"] == 0x4400
    await cycles(env, 20)
    env.pctl_q.append(pctl_for(h, 3, inc=0x4401, offset=8192, length=4096))
    await wait_for(env, lambda: [x for x in env.headers if x["type"] == 5], "BUSY NOT_SENT")
    busy = [x for x in env.headers if x["type"] == 5][0]
    assert busy["code"] == 3 and busy["dst_inc"] == 0x4400, busy
    env.pctl_q.append(pctl_for(h, 4, code=2, inc=0x4401))
    await wait_cpls(env, 2)
    c = env.cpls[-1]
    assert field(c, 63, 0) == 2 and status(c) == ST_PEER_RESET
    assert field(c, 191, 176) == 0x4400, hex(field(c, 191, 176))


@cocotb.test()
async def test_no_descriptor_after_completion(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0, backoff=2)
    await first_contact(env, 31, 0x5500, 1)

    # a message whose packet has left, answered only later
    env.post(0xE000000, 100, 31, 3)
    await wait_for(env, lambda: len(new_data(env)) == 3 and len(env.descs) == 3, "other message")
    other = new_data(env)[2]
    env.post(0xA000000, 12288, 31, 2)
    await wait_for(env, lambda: len(new_data(env)) == 6, "three packets")
    first = new_data(env)[3]
    assert first["attempt"] == 0 and first["offset"] == 0
    env.pctl_q.append(pctl_for(first, 5, code=0, inc=0x5500))

    # the restart from offset 0 with attempt 1; the receiver holds every byte once its packet 0
    # has left, and the descriptor output stops right then
    def restarted_descriptor():
        data = [x for x in env.headers if x["type"] == 1 and not is_probe(x)]
        return len(data) >= 7 and len(env.descs) >= 7 and data[6]["attempt"] == 1
    await wait_for(env, restarted_descriptor, "restarted packet 0", limit=4000)
    env.desc_hold = True
    restarted = new_data(env)[6]
    env.pctl_q.append(pctl_for(restarted, 4, inc=0x5500))
    await cycles(env, 20)

    # the completion of the other message passes the one that waits
    env.pctl_q.append(pctl_for(other, 4, inc=0x5500))
    await cycles(env, 400)
    own_left = [d for d in env.descs if 0xA000000 <= field(d, 63, 0) < 0xA000000 + 12288]
    assert len(own_left) < 6, "every descriptor left before the output stopped"
    assert [field(c, 63, 0) for c in env.cpls] == [1, 3], "completion order while descriptors were held"
    env.desc_hold = False
    await wait_cpls(env, 3)
    await cycles(env, 200)
    done = env.cpl_cycles[2]
    own = [cycle for cycle, d in zip(env.desc_cycles, env.descs)
           if 0xA000000 <= field(d, 63, 0) < 0xA000000 + 12288]
    assert own and max(own) < done, (own, done)
    assert field(env.cpls[2], 63, 0) == 2 and status(env.cpls[2]) == ST_OK


@cocotb.test()
async def test_held_descriptors_do_not_give_up(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0)
    await first_contact(env, 32, 0x6600, 1)

    # A's headers leave while its descriptors wait, then B fills the descriptor queue and
    # stops every header behind it
    env.desc_hold = True
    env.post(0xB000000, 12288, 32, 2)
    await wait_for(env, lambda: len(new_data(env)) == 5, "headers of A")
    env.post(0xC000000, 81920, 32, 3)
    await cycles(env, 3 * give_up_cycles(env) // 2)
    assert len(env.cpls) == 1, [status(c) for c in env.cpls]
    assert not aborts(env)

    env.desc_hold = False
    await wait_for(env, lambda: len([h for h in new_data(env) if h["msg_len"] == 81920]) == 20,
                   "packets of B", limit=4000)
    a = [h for h in new_data(env) if h["msg_len"] == 12288][0]
    b = [h for h in new_data(env) if h["msg_len"] == 81920][0]
    env.pctl_q.append(pctl_for(a, 4, inc=0x6600))
    env.pctl_q.append(pctl_for(b, 4, inc=0x6600))
    await wait_cpls(env, 3)
    await cycles(env, 100)
    assert [status(c) for c in env.cpls] == [ST_OK] * 3
    assert not aborts(env)


@cocotb.test()
async def test_held_probe_does_not_give_up(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0)
    await first_contact(env, 33, 0x7700, 1)
    env.post(0xD000000, 100, 33, 2)
    await wait_for(env, lambda: len(new_data(env)) == 3 and len(env.descs) == 3, "packet of A")

    # its first PROBE waits at the header output for one and a half give-up times
    env.hdr_hold = True
    await cycles(env, 3 * give_up_cycles(env) // 2)
    assert len(env.cpls) == 1, [status(c) for c in env.cpls]
    env.hdr_hold = False
    await wait_for(env, lambda: [h for h in env.headers if is_probe(h)], "held PROBE")
    await cycles(env, 50)
    assert not aborts(env)
    env.pctl_q.append(pctl_for(new_data(env)[2], 4, inc=0x7700))
    await wait_cpls(env, 2)
    assert status(env.cpls[1]) == ST_OK


@cocotb.test()
async def test_held_header_gives_up_after_release(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0)
    await first_contact(env, 36, 0xAB00, 1)
    env.post(0xF000000, 100, 36, 2)
    await wait_for(env, lambda: len(new_data(env)) == 3 and len(env.descs) == 3, "packet of A")
    a = new_data(env)[2]

    # no answer comes, and the header output stops for four give-up times
    env.hdr_hold = True
    give_up = env.probe_limit * env.probe_timeout
    await cycles(env, 4 * give_up_cycles(env))
    assert len(env.cpls) == 1, [status(c) for c in env.cpls]
    released, released_at = env.cycle, int(dut.now.value)
    env.hdr_hold = False

    # Every due expiry of the hold moves the answer tick on by one give-up time, so it reaches
    # the release within a probe interval, and the give-up comes a give-up time later.
    await wait_cpls(env, 2, limit=2 * give_up_cycles(env))
    c = env.cpls[1]
    assert field(c, 63, 0) == 2 and status(c) == ST_TIMEOUT
    after = env.cpl_now[1] - released_at
    dut._log.info("gave up %d ticks after the release, give-up time %d ticks", after, give_up)
    assert give_up - env.probe_timeout <= after <= give_up + 2 * env.probe_timeout + IDLE_LATENESS, after
    done = env.cpl_cycles[1]

    # the PROBE held at the output leaves first, then one at every expiry up to the give-up
    await wait_for(env, lambda: aborts(env), "ACK ABORTED")
    await cycles(env, 100)
    own = [h for h in env.headers if h["handle"] == a["handle"] and h["cycle"] > released]
    assert own and is_probe(own[0]), own
    sent = [h for h in own if is_probe(h) and h["cycle"] < done][1:]
    assert sent, "no PROBE after the release"
    assert sent[0]["now"] - released_at <= env.probe_timeout + IDLE_LATENESS, sent[0]
    for earlier, later in zip(sent, sent[1:]):
        assert env.probe_timeout - 1 <= later["now"] - earlier["now"] <= env.probe_timeout + IDLE_LATENESS
    assert env.probe_timeout - 1 <= env.cpl_now[1] - sent[-1]["now"] <= env.probe_timeout + IDLE_LATENESS
    assert all(is_probe(h) or (h["type"] == 4 and h["code"] == 1) for h in own if h["cycle"] > done), own
    assert len(aborts(env)) == 1 and len(env.descs) == 3
    assert max(env.desc_cycles) < done


def own_probes(env, ref):
    return [h for h in env.headers if h["handle"] == ref["handle"] and is_probe(h)]


async def until_tick(env, tick, limit):
    await wait_for(env, lambda: int(env.dut.now.value) >= tick, f"tick {tick}", limit=limit)


async def stall_past_give_up(env, dst, inc):
    """One packet that is never answered, and the receive path stalled from half a give-up time
    after it until two give-up times past its due give-up."""
    await first_contact(env, dst, inc, 1)
    env.post(0x3000000, 100, dst, 2)
    await wait_for(env, lambda: len(new_data(env)) == 3 and len(env.descs) == 3, "packet of A")
    a = new_data(env)[2]
    give_up = env.probe_limit * env.probe_timeout

    await until_tick(env, a["now"] + give_up // 2, give_up_cycles(env))
    env.rx_hold = True
    stalled, stalled_at = env.cycle, int(env.dut.now.value)
    await until_tick(env, a["now"] + 3 * give_up, 3 * give_up_cycles(env))

    # released right after a PROBE, so that the next one comes from an expiry past the stall
    count = len(own_probes(env, a))
    await wait_for(env, lambda: len(own_probes(env, a)) > count, "PROBE in the stall",
                   limit=2 * env.probe_timeout * env.tick)
    env.rx_hold = False
    released, released_at = env.cycle, int(env.dut.now.value)
    assert len(env.cpls) == 1 and not aborts(env), [status(c) for c in env.cpls]

    during = [h for h in own_probes(env, a) if stalled < h["cycle"] <= released]
    assert during and during[0]["now"] - stalled_at <= env.probe_timeout + IDLE_LATENESS, during
    for earlier, later in zip(during, during[1:]):
        assert env.probe_timeout - 1 <= later["now"] - earlier["now"] <= env.probe_timeout + IDLE_LATENESS
    env.dut._log.info("%d PROBEs in a stall of %d ticks", len(during), released_at - stalled_at)
    return a, released, released_at


@cocotb.test()
async def test_receive_stall_defers_give_up(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0)
    a, released, released_at = await stall_past_give_up(env, 37, 0xCD00)

    # the first PROBE after the stall is answered ACK OK
    await wait_for(env, lambda: [h for h in own_probes(env, a) if h["cycle"] > released], "PROBE after the stall",
                   limit=2 * env.probe_timeout * env.tick)
    p = [h for h in own_probes(env, a) if h["cycle"] > released][0]
    assert p["now"] - released_at <= env.probe_timeout + IDLE_LATENESS, (p["now"], released_at)
    env.pctl_q.append(pctl_for(p, 4, inc=0xCD00))
    await wait_cpls(env, 2)
    c = env.cpls[1]
    assert field(c, 63, 0) == 2 and status(c) == ST_OK, status(c)
    await cycles(env, 100)
    assert not aborts(env)
    assert len(env.descs) == 3


@cocotb.test()
async def test_receive_stall_gives_up_a_give_up_time_after(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0)
    a, released, released_at = await stall_past_give_up(env, 38, 0xEF00)
    give_up = env.probe_limit * env.probe_timeout

    # with no answer after the stall, PROBEs go on for a full give-up time before the give-up
    await wait_cpls(env, 2, limit=2 * give_up_cycles(env))
    c = env.cpls[1]
    assert field(c, 63, 0) == 2 and status(c) == ST_TIMEOUT, status(c)
    done = env.cpl_cycles[1]
    after = env.cpl_now[1] - released_at
    dut._log.info("gave up %d ticks after the stall, give-up time %d ticks", after, give_up)
    assert give_up - 1 <= after <= give_up + env.probe_timeout + IDLE_LATENESS, after

    sent = [h for h in own_probes(env, a) if released < h["cycle"] < done]
    assert sent and sent[0]["now"] - released_at <= env.probe_timeout + IDLE_LATENESS, sent
    for earlier, later in zip(sent, sent[1:]):
        assert env.probe_timeout - 1 <= later["now"] - earlier["now"] <= env.probe_timeout + IDLE_LATENESS
    assert env.cpl_now[1] - sent[0]["now"] >= env.probe_timeout - 1, (env.cpl_now[1], sent[0]["now"])
    assert env.probe_timeout - 1 <= env.cpl_now[1] - sent[-1]["now"] <= env.probe_timeout + IDLE_LATENESS
    await cycles(env, 100)
    ab = aborts(env)
    assert len(ab) == 1 and ab[0]["handle"] == a["handle"] and ab[0]["msn"] == a["msn"], ab
    assert len(env.descs) == 3 and max(env.desc_cycles) < done


@cocotb.test()
async def test_taken_answer_lands_before_give_up(dut):
    env = Env(dut, unsched=8192, seed=41, bp=0.0)
    env.tick, env.probe_timeout, env.backoff, env.probe_limit = 8, 10, 5, 8
    await env.start()
    env.auto_answer = False
    await first_contact(env, 34, 0x8800, 1)

    # eight messages whose probe expiries come first
    for i in range(8):
        env.post(0x1000000 * (i + 20), 100, 34, i + 20)
    await wait_for(env, lambda: len(new_data(env)) == 10, "first batch")
    waiting = new_data(env)[2:]

    # ten more, answered at once, fill the completion queue while software takes nothing
    env.cpl_hold = True
    for i in range(10):
        env.post(0x1000000 * (i + 2), 100, 34, i + 2)
    await wait_for(env, lambda: len(new_data(env)) == 20, "second batch")
    for h in new_data(env)[10:]:
        env.pctl_q.append(pctl_for(h, 4, inc=0x8800))

    # the first batch's ACK OKs are taken behind them, in the reverse order of the expiries
    for h in reversed(waiting):
        env.pctl_q.append(pctl_for(h, 4, inc=0x8800))
    await wait_for(env, lambda: not env.pctl_q, "answers taken")
    await cycles(env, 3 * give_up_cycles(env))
    env.cpl_hold = False
    await wait_cpls(env, 19, limit=4000)
    await cycles(env, 200)
    assert [field(c, 63, 0) for c in env.cpls if status(c) != ST_OK] == []
    assert not aborts(env)


@cocotb.test()
async def test_stale_answer_is_dropped(dut):
    env = Env(dut, unsched=8192, seed=43, bp=0.0)
    env.tick, env.probe_timeout, env.backoff, env.probe_limit = 8, 10, 5, 8
    await env.start()
    env.auto_answer = False
    await first_contact(env, 35, 0x9900, 1)

    # a message that waits for a GRANT after its unscheduled packets
    env.post(0x2000000, 20000, 35, 2)
    await wait_for(env, lambda: len(new_data(env)) == 4, "unscheduled packets")
    m = new_data(env)[2]

    # ten answered messages fill the completion queue while software takes nothing
    env.cpl_hold = True
    for i in range(10):
        env.post(0x1000000 * (i + 3), 100, 35, i + 3)
    await wait_for(env, lambda: len(new_data(env)) == 14, "answered batch")
    for h in new_data(env)[4:]:
        env.pctl_q.append(pctl_for(h, 4, inc=0x9900))

    # the receiver's RESEND is taken at once but reaches the lane three give-up times later
    env.pctl_q.append(pctl_for(m, 3, inc=0x9900, offset=0, length=4096))
    await wait_for(env, lambda: not env.pctl_q, "answers taken")
    taken_at = env.cycle
    await cycles(env, 3 * give_up_cycles(env))
    env.cpl_hold = False
    await wait_cpls(env, 12, limit=4000)
    await cycles(env, 400)
    late = [h for h in env.headers
            if h["handle"] == m["handle"] and h["type"] == 1 and not is_probe(h) and h["cycle"] > taken_at]
    assert late == [], late
    ends = [status(c) for c in env.cpls if field(c, 63, 0) == 2]
    assert ends == [ST_TIMEOUT], ends
    assert [h for h in aborts(env) if h["handle"] == m["handle"]]
