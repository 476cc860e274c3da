import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from test_sender import cycles, directed_env, field, make_pctl, new_data, pctl_for, wait_for

ST_TIMEOUT = 1
TICK = 107
PROBE_TIMEOUT = 15
BACKOFF = 10
# expiry lateness of the outbound table under full load, from the timer order of the specification
WHEEL_LATENESS = 91
# every slot but the measured one holds a message whose backoff ends just before the measured one's
OTHERS = 1000
OTHER_PEERS = (1, 2, 3, 4)
TARGET_PEER = 9
TARGET_COOKIE = 1
# dropped peer control that keeps the live lane full while the backoffs end
FLOOD = 6000
# no message gives up while the first packets and the refusals go out
SETUP_PROBE_LIMIT = 8
# a backoff end less late than this would not move the first give-up check at PROBE_LIMIT 2
LATE_ENOUGH = 10


async def watch_control(env, word, seen):
    dut = env.dut
    while not seen:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_pctl_valid.value) and int(dut.s_pctl_ready.value) and int(dut.s_pctl_data.value) == word:
            seen.append(int(dut.now.value))


async def refused_without_answer(env, probe_limit):
    """Refuses every message at once, the measured one last, and gives its give-up time from the end of its
    backoff, with the lateness of that end."""
    dut = env.dut
    dut.cfg_probe_limit.value = SETUP_PROBE_LIMIT
    await cycles(env, 20)

    env.post(0x1000000, 100, TARGET_PEER, TARGET_COOKIE)
    for index in range(OTHERS):
        env.post(0x2000000 + 0x1000 * index, 100, OTHER_PEERS[index % len(OTHER_PEERS)], 100 + index)
    await wait_for(env, lambda: len(new_data(env)) == OTHERS + 1, "first packets", limit=40 * OTHERS)
    target = next(h for h in new_data(env) if h["dst"] == TARGET_PEER)
    others = [h for h in new_data(env) if h["dst"] != TARGET_PEER]

    for h in others:
        env.pctl_q.append(pctl_for(h, 5, 0))
    refusal = pctl_for(target, 5, 0)
    env.pctl_q.append(refusal)
    # a stale generation fails the slot check, so each word costs an admission and changes nothing
    for index in range(FLOOD):
        stale = others[index % len(others)]
        env.pctl_q.append(make_pctl(4, 0, stale["dst"], 0x300, stale["msn"], stale["handle"] ^ (1 << 10),
                                    msg_len=stale["msg_len"]))
    seen = []
    cocotb.start_soon(watch_control(env, refusal, seen))
    await wait_for(env, lambda: seen, "refusal of the measured message", limit=40 * (OTHERS + 100))
    deadline = seen[0] + BACKOFF
    # Sending the first packets takes longer than a give-up time of 30 ticks, so a short PROBE_LIMIT is written
    # only now. Every message is then in its backoff, and the product follows within 11 cycles.
    dut.cfg_probe_limit.value = probe_limit
    env.probe_limit = probe_limit

    give_up = probe_limit * PROBE_TIMEOUT
    limit = TICK * (BACKOFF + give_up + PROBE_TIMEOUT + 4 * WHEEL_LATENESS)
    await wait_for(env, lambda: [c for c in env.cpls if field(c, 63, 0) == TARGET_COOKIE], "give-up", limit=limit)
    index = next(i for i, c in enumerate(env.cpls) if field(c, 63, 0) == TARGET_COOKIE)
    status = field(env.cpls[index], 175, 168)
    restart = next((h for h in new_data(env) if h["handle"] == target["handle"] and h["attempt"] == 1), None)
    lateness = restart["now"] - deadline if restart else None
    after = env.cpl_now[index] - deadline
    await env.wait_idle(limit=TICK * 2000)
    dut._log.info("PROBE_LIMIT %d (give-up time %d ticks): backoff of the measured message due at tick %d, "
                  "restart DATA %s ticks after it, status %d, gave up %d ticks after the backoff deadline, %d ticks past "
                  "the intended deadline, bound %d ticks; %d control words dropped",
                  probe_limit, give_up, deadline, lateness, status, after, after - give_up,
                  give_up + PROBE_TIMEOUT + WHEEL_LATENESS, env.dropped)
    return dict(status=status, lateness=lateness, after=after, give_up=give_up)


async def clear(env):
    env.cmd_q.clear()
    env.pctl_q.clear()
    await env.reset()
    for name in ("headers", "descs", "cpls", "cpl_now"):
        getattr(env, name).clear()
    env.msgs.clear()
    env.dropped = 0


@cocotb.test()
async def test_give_up_after_late_backoff(dut):
    env = await directed_env(dut, bp=0.0, tick=TICK, probe_timeout=PROBE_TIMEOUT, backoff=BACKOFF, probe_limit=8)
    legal = await refused_without_answer(env, 8)
    await clear(env)
    short = await refused_without_answer(env, 2)

    errors = []
    for run in (legal, short):
        if run["status"] != ST_TIMEOUT:
            errors.append(f"give-up time {run['give_up']}: status {run['status']}, expected TIMEOUT")
        if run["lateness"] is None or run["lateness"] < LATE_ENOUGH:
            errors.append(f"give-up time {run['give_up']}: the backoff ended {run['lateness']} ticks late, below "
                          f"{LATE_ENOUGH}, so the load did not make the wheel late")
    bound = legal["give_up"] + PROBE_TIMEOUT + WHEEL_LATENESS
    if not legal["give_up"] - 1 <= legal["after"] <= bound:
        errors.append(f"gave up {legal['after']} ticks after the backoff deadline, expected {legal['give_up'] - 1} "
                      f"to {bound}")
    assert not errors, errors
