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
async def test_held_header_gives_up_at_limit(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0)
    await first_contact(env, 36, 0xAB00, 1)
    env.post(0xF000000, 100, 36, 2)
    await wait_for(env, lambda: len(new_data(env)) == 3 and len(env.descs) == 3, "packet of A")
    a = new_data(env)[2]

    # no answer comes, and the header output stops for four give-up times
    env.hdr_hold = True
    give_up = env.probe_limit * env.probe_timeout
    await cycles(env, 4 * give_up_cycles(env))
    released = env.cycle

    # The held PROBE defers the give-up once, by one give-up time, and the message ends at the
    # first expiry at or past twice the give-up time, inside the hold.
    assert len(env.cpls) == 2, [status(c) for c in env.cpls]
    c = env.cpls[1]
    assert field(c, 63, 0) == 2 and status(c) == ST_TIMEOUT
    after = env.cpl_now[1] - a["now"]
    dut._log.info("gave up %d ticks after the last answer, give-up time %d ticks", after, give_up)
    assert 2 * give_up - 1 <= after <= 2 * give_up + env.probe_timeout + IDLE_LATENESS, after
    assert env.cpl_cycles[1] < released

    # the PROBEs held at the output (the header output keeps two) leave first, then the ACK
    # ABORTED, and nothing else of A
    env.hdr_hold = False
    await wait_for(env, lambda: aborts(env), "ACK ABORTED")
    await cycles(env, 100)
    own = [h for h in env.headers if h["handle"] == a["handle"] and h["cycle"] > released]
    assert 2 <= len(own) <= 3 and all(is_probe(h) for h in own[:-1]), own
    assert own[-1]["type"] == 4 and own[-1]["code"] == 1, own
    assert len(aborts(env)) == 1 and len(env.descs) == 3


def own_probes(env, ref):
    return [h for h in env.headers if h["handle"] == ref["handle"] and is_probe(h)]


async def until_tick(env, tick, limit):
    await wait_for(env, lambda: int(env.dut.now.value) >= tick, f"tick {tick}", limit=limit)


async def stall_past_give_up(env, dst, inc):
    """One packet that is never answered, and the receive path stalled from half a give-up time
    after it until three give-up times after it."""
    await first_contact(env, dst, inc, 1)
    env.post(0x3000000, 100, dst, 2)
    await wait_for(env, lambda: len(new_data(env)) == 3 and len(env.descs) == 3, "packet of A")
    a = new_data(env)[2]
    give_up = env.probe_limit * env.probe_timeout

    await until_tick(env, a["now"] + give_up // 2, give_up_cycles(env))
    env.rx_hold = True
    stalled = env.cycle
    await until_tick(env, a["now"] + 3 * give_up, 3 * give_up_cycles(env))
    env.rx_hold = False
    released = env.cycle
    return a, stalled, released


@cocotb.test()
async def test_receive_stall_does_not_defer_give_up(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0)
    a, stalled, released = await stall_past_give_up(env, 37, 0xCD00)
    give_up = env.probe_limit * env.probe_timeout

    # a header kept in the receive path for two ticks or more no longer holds the give-up back
    assert len(env.cpls) == 2, [status(c) for c in env.cpls]
    c = env.cpls[1]
    assert field(c, 63, 0) == 2 and status(c) == ST_TIMEOUT, status(c)
    after = env.cpl_now[1] - a["now"]
    dut._log.info("gave up %d ticks after the last answer, give-up time %d ticks", after, give_up)
    assert give_up - 1 <= after <= give_up + env.probe_timeout + IDLE_LATENESS, after
    done = env.cpl_cycles[1]
    assert stalled < done < released

    # PROBEs up to the give-up, one per probe interval, and none after it
    sent = [h for h in own_probes(env, a) if h["cycle"] < done]
    assert len(sent) == env.probe_limit - 1, sent
    for earlier, later in zip(sent, sent[1:]):
        assert env.probe_timeout - 1 <= later["now"] - earlier["now"] <= env.probe_timeout + IDLE_LATENESS
    assert not [h for h in own_probes(env, a) if h["cycle"] > done]
    ab = aborts(env)
    assert len(ab) == 1 and ab[0]["handle"] == a["handle"] and ab[0]["msn"] == a["msn"], ab
    assert len(env.descs) == 3 and max(env.desc_cycles) < done


@cocotb.test()
async def test_answer_after_stall_finds_no_message(dut):
    env = await directed_env(dut, unsched=1 << 20, bp=0.0)
    a, stalled, released = await stall_past_give_up(env, 38, 0xEF00)
    assert len(env.cpls) == 2 and status(env.cpls[1]) == ST_TIMEOUT

    # an ACK OK that arrives after the stall meets a freed slot and is dropped
    dropped = env.dropped
    env.pctl_q.append(pctl_for(a, 4, inc=0xEF00))
    await wait_for(env, lambda: not env.pctl_q, "ACK OK taken")
    await cycles(env, 100)
    assert len(env.cpls) == 2 and env.dropped == dropped + 1, (len(env.cpls), env.dropped)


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


def fill_control(env, count=8):
    """GRANTs to a slot that holds no message, each answered ACK UNKNOWN into the held control
    request queue until it is full."""
    for _ in range(count):
        env.pctl_q.append(make_pctl(2, 0, 99, 0x77, 5, 0x3F0, offset=4096, msg_len=4096))


def unknowns(env, handle):
    return [h for h in env.headers if h["type"] == 4 and h["code"] == 2 and h["handle"] == handle]


@cocotb.test()
async def test_answer_behind_held_control(dut):
    env = Env(dut, unsched=8192, seed=43, bp=0.0)
    env.tick, env.probe_timeout, env.backoff, env.probe_limit = 8, 10, 5, 8
    await env.start()
    env.auto_answer = False
    await first_contact(env, 35, 0x9900, 1)

    # a message that waits for a GRANT after its unscheduled packets
    env.post(0x2000000, 20000, 35, 2)
    await wait_for(env, lambda: len(new_data(env)) == 4, "unscheduled packets")
    m = new_data(env)[2]

    # the control request output is held and full, so the receiver's RESEND is taken at once but
    # reaches the lane only after the hold, three give-up times later
    env.creq_hold = True
    fill_control(env)
    env.pctl_q.append(pctl_for(m, 3, inc=0x9900, offset=0, length=4096))
    await wait_for(env, lambda: not env.pctl_q and not env.pending, "answers taken")
    taken_at = env.cycle
    await cycles(env, 3 * give_up_cycles(env))
    assert len(env.cpls) == 1 and not aborts(env), [status(c) for c in env.cpls]
    env.creq_hold = False
    await wait_cpls(env, 2, limit=4000)
    await cycles(env, 400)

    # the message was given up meanwhile, so the RESEND finds no message and nothing is resent
    late = [h for h in env.headers
            if h["handle"] == m["handle"] and h["type"] == 1 and not is_probe(h) and h["cycle"] > taken_at]
    assert late == [], late
    ends = [status(c) for c in env.cpls if field(c, 63, 0) == 2]
    assert ends == [ST_TIMEOUT], ends
    assert len([h for h in aborts(env) if h["handle"] == m["handle"]]) == 1
    assert len(unknowns(env, m["handle"])) == 1, unknowns(env, m["handle"])


ST_PEER_ABORTED = 2


def check_cpl(c, cookie, st, msn, length, peer, inc):
    got = dict(cookie=field(c, 63, 0), status=status(c), msn=field(c, 95, 64), length=field(c, 159, 128),
               peer=field(c, 111, 96), inc=field(c, 191, 176), kind=field(c, 167, 160))
    want = dict(cookie=cookie, status=st, msn=msn, length=length, peer=peer, inc=inc, kind=1)
    assert got == want, (got, want)


@cocotb.test()
async def test_held_completions_keep_control_taken(dut):
    env = await directed_env(dut, unsched=8192, bp=0.0)
    await first_contact(env, 40, 0xA100, 1)
    give_up = env.probe_limit * env.probe_timeout

    # twenty messages while software takes no completion
    env.cpl_hold = True
    for i in range(20):
        env.post(0x1000000 * (i + 2), 100 + i, 40, i + 2)
    await wait_for(env, lambda: len(new_data(env)) == 22, "twenty packets")
    sent = {h["handle"]: h for h in new_data(env)[2:]}
    by_cookie = dict(zip(range(2, 22), new_data(env)[2:]))

    # ACK OK (one with a src incarnation of its own), ACK ABORTED, an ACK UNKNOWN under a newer
    # incarnation, and four left unanswered
    expect = {}
    for cookie, h in by_cookie.items():
        kind = (cookie - 2) % 5
        if kind in (0, 1):
            inc = 0xA1F0 if cookie == 7 else 0xA100
            env.pctl_q.append(pctl_for(h, 4, inc=inc))
            expect[cookie] = (ST_OK, inc)
        elif kind == 2:
            env.pctl_q.append(pctl_for(h, 4, code=1, inc=0xA100))
            expect[cookie] = (ST_PEER_ABORTED, 0xA100)
        elif kind == 3:
            env.pctl_q.append(pctl_for(h, 4, code=2, inc=0xA101))
            expect[cookie] = (ST_PEER_RESET, 0xA100)
        else:
            expect[cookie] = (ST_TIMEOUT, 0xA100)

    # every answer is taken although the completion queue is full
    await wait_for(env, lambda: not env.pctl_q and not env.pending, "answers taken", limit=400)
    answered_at = env.cycle
    assert len(env.cpls) == 1

    # the unanswered ones still probe and give up, and send their ACK ABORTED during the hold
    silent = [h for c, h in by_cookie.items() if expect[c][0] == ST_TIMEOUT]
    await wait_for(env, lambda: len(aborts(env)) == len(silent), "ACK ABORTED of every give-up",
                   limit=2 * give_up_cycles(env))
    for h in silent:
        own = [x for x in env.headers if x["handle"] == h["handle"]]
        assert [x for x in own if is_probe(x)], own
        ab = [x for x in aborts(env) if x["handle"] == h["handle"]]
        assert len(ab) == 1 and ab[0]["msn"] == h["msn"] and ab[0]["dst_inc"] == 0xA100, ab
        assert give_up - 1 <= ab[0]["now"] - h["now"] <= give_up + env.probe_timeout + IDLE_LATENESS + 1, ab
        assert not [x for x in own if x["cycle"] > ab[0]["cycle"]], own

    # nothing of an answered message leaves after its answer, and the unit stays busy
    await cycles(env, 2 * give_up_cycles(env))
    for c, h in by_cookie.items():
        if expect[c][0] != ST_TIMEOUT:
            after = [x for x in env.headers if x["handle"] == h["handle"] and x["cycle"] > answered_at + 100]
            assert after == [], after
    assert int(dut.busy.value) == 1
    assert len(env.cpls) == 1

    # every message ends once, with its own record
    env.cpl_hold = False
    await wait_cpls(env, 21, limit=2 * env.probe_timeout * env.tick + 2000)
    await cycles(env, 4 * env.probe_timeout * env.tick)
    assert len(env.cpls) == 21
    seen = {}
    for c in env.cpls[1:]:
        cookie = field(c, 63, 0)
        assert cookie not in seen, cookie
        seen[cookie] = c
        h = by_cookie[cookie]
        st, inc = expect[cookie]
        check_cpl(c, cookie, st, h["msn"], 100 + cookie - 2, 40, inc)
    assert sorted(seen) == list(range(2, 22))
    assert len(sent) == 20
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_held_control_owes_abort(dut):
    env = await directed_env(dut, unsched=8192, bp=0.0)
    await first_contact(env, 41, 0xB200, 1)
    give_up = env.probe_limit * env.probe_timeout

    # A is never answered; the control request output is held and full from right after its packet
    env.post(0x2000000, 100, 41, 2)
    await wait_for(env, lambda: len(new_data(env)) == 3 and len(env.descs) == 3, "packet of A")
    a = new_data(env)[2]
    env.creq_hold = True
    env.cpl_hold = True
    fill_control(env)
    await wait_for(env, lambda: not env.pctl_q and not env.pending, "GRANTs taken")

    # B is answered during the hold and ends as usual once completions are taken
    env.post(0x3000000, 200, 41, 3)
    await wait_for(env, lambda: len(new_data(env)) == 4, "packet of B")
    b = new_data(env)[3]
    env.pctl_q.append(pctl_for(b, 4, inc=0xB200))

    # A gives up without a control request entry: no PROBE, no ACK ABORTED and no completion
    # while it owes the ACK ABORTED
    await until_tick(env, a["now"] + 3 * give_up, 4 * give_up_cycles(env))
    assert int(dut.busy.value) == 1
    env.cpl_hold = False
    await cycles(env, 2 * env.probe_timeout * env.tick)
    assert [field(c, 63, 0) for c in env.cpls] == [1, 3], [field(c, 63, 0) for c in env.cpls]
    check_cpl(env.cpls[1], 3, ST_OK, b["msn"], 200, 41, 0xB200)
    assert not [h for h in env.headers if h["handle"] == a["handle"] and h["cycle"] > a["cycle"]]

    # once control requests leave again, the owed ACK ABORTED goes out at the next expiry, which
    # also completes A
    env.creq_hold = False
    released, released_at = env.cycle, int(dut.now.value)
    await wait_for(env, lambda: aborts(env), "owed ACK ABORTED", limit=2 * env.probe_timeout * env.tick + 400)
    await wait_cpls(env, 3, limit=400)
    await cycles(env, 4 * env.probe_timeout * env.tick)
    ab = aborts(env)
    assert len(ab) == 1 and ab[0]["handle"] == a["handle"] and ab[0]["msn"] == a["msn"], ab
    assert ab[0]["dst_inc"] == 0xB200 and ab[0]["now"] - released_at <= env.probe_timeout + IDLE_LATENESS, ab
    assert len(env.cpls) == 3
    check_cpl(env.cpls[2], 2, ST_TIMEOUT, a["msn"], 100, 41, 0xB200)
    own = [h for h in env.headers if h["handle"] == a["handle"] and h["cycle"] > released]
    assert own == ab, own
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_owed_abort_before_completion_room(dut):
    env = await directed_env(dut, unsched=8192, bp=0.0)
    await first_contact(env, 42, 0xB300, 1)
    give_up = env.probe_limit * env.probe_timeout

    # twelve messages answered ACK OK while software takes no completion, more than the table's
    # completion queue holds, then A, which is never answered
    env.cpl_hold = True
    for i in range(12):
        env.post(0x1000000 * (i + 3), 100 + i, 42, i + 3)
    env.post(0x2000000, 99, 42, 2)
    await wait_for(env, lambda: len(new_data(env)) == 15, "thirteen packets")
    packets = new_data(env)[2:]
    a = next(h for h in packets if h["msg_len"] == 99)
    others = [h for h in packets if h is not a]
    for h in others:
        env.pctl_q.append(pctl_for(h, 4, inc=0xB300))
    await wait_for(env, lambda: not env.pctl_q and not env.pending, "ACK OKs taken", limit=400)

    # A gives up with the control request output held and full as well, so it owes its ACK
    # ABORTED and its completion
    env.creq_hold = True
    fill_control(env)
    await wait_for(env, lambda: not env.pctl_q and not env.pending, "GRANTs taken")
    await until_tick(env, a["now"] + 3 * give_up, 4 * give_up_cycles(env))
    assert int(dut.busy.value) == 1
    assert not aborts(env)

    # control leaves again while completions stay held: the ACK ABORTED goes out alone, and the
    # slot stays ended with its completion owed
    env.creq_hold = False
    released_at = int(dut.now.value)
    await wait_for(env, lambda: aborts(env), "owed ACK ABORTED", limit=2 * env.probe_timeout * env.tick + 400)
    await cycles(env, 3 * env.probe_timeout * env.tick)
    ab = aborts(env)
    assert len(ab) == 1 and ab[0]["handle"] == a["handle"] and ab[0]["msn"] == a["msn"], ab
    assert ab[0]["now"] - released_at <= env.probe_timeout + IDLE_LATENESS, ab
    assert [field(c, 63, 0) for c in env.cpls] == [1], [field(c, 63, 0) for c in env.cpls]
    assert int(dut.busy.value) == 1

    # every completion follows once completions are taken, A's TIMEOUT among them, and nothing
    # else of A is sent
    env.cpl_hold = False
    await wait_cpls(env, 14, limit=4 * env.probe_timeout * env.tick + 2000)
    await cycles(env, 4 * env.probe_timeout * env.tick)
    assert len(env.cpls) == 14
    by_cookie = {field(c, 63, 0): c for c in env.cpls}
    assert sorted(by_cookie) == list(range(1, 15)), sorted(by_cookie)
    check_cpl(by_cookie[2], 2, ST_TIMEOUT, a["msn"], 99, 42, 0xB300)
    for c in by_cookie.values():
        if field(c, 63, 0) > 2:
            assert status(c) == ST_OK, c
    own = [h for h in env.headers if h["handle"] == a["handle"] and h["cycle"] > a["cycle"]]
    assert own == ab, own
    await env.wait_idle()
    assert int(dut.live_count.value) == 0
