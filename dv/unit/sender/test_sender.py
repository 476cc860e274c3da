import random
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, ReadOnly, Timer

MTU = 4096
LOCAL_ID = 5
OWN_INC = 0x1234
CUTOFFS = [1024, 8192, 65536, 1048576, 1048576, 1048576, 1048576]
PRIO_SPLIT = 4
# no transfer on any port for this long, with work left, is a stall (a probe goes out every
# PROBE_TIMEOUT ticks, 1,605 cycles at the defaults)
STALL_CYCLES = 8000
# a RESEND is served below the sent offset at the end of the guard epoch before last (epochs of 32 ticks)
GUARD_LOG2 = 5


def field(v, hi, lo):
    return (v >> lo) & ((1 << (hi - lo + 1)) - 1)


def put(hi, lo, x):
    assert 0 <= x < (1 << (hi - lo + 1)), (hi, lo, x)
    return x << lo


def make_cmd(addr, length, dst, cookie):
    return put(63, 0, addr) | put(95, 64, length) | put(111, 96, dst) | put(191, 128, cookie)


def make_pctl(ptype, code, src, src_inc, msn, handle, offset=0, length=0, gprio=0, msg_len=0, attempt=0):
    return (put(3, 0, ptype) | put(11, 4, code) | put(14, 12, gprio) | put(24, 15, src) |
            put(40, 25, src_inc) | put(72, 41, msn) | put(88, 73, handle) | put(109, 89, offset) |
            put(130, 110, length) | put(151, 131, msg_len) | put(159, 152, attempt))


def decode_hdr(v):
    return dict(version=field(v, 3, 0), type=field(v, 7, 4), prio=field(v, 10, 8),
                flags=field(v, 15, 11), src=field(v, 31, 16), dst=field(v, 47, 32),
                src_inc=field(v, 63, 48), dst_inc=field(v, 79, 64), msn=field(v, 111, 80),
                handle=field(v, 127, 112), msg_len=field(v, 159, 128), offset=field(v, 191, 160),
                length=field(v, 223, 192), code=field(v, 231, 224), gprio=field(v, 234, 232),
                attempt=field(v, 247, 240), echo_inc=field(v, 263, 248),
                rsvd=field(v, 239, 235) | field(v, 511, 264))


def unsched_prio(length):
    passed = sum(1 for i in range(7 - PRIO_SPLIT) if length > CUTOFFS[i])
    return max(7 - passed, PRIO_SPLIT)


def r_x(env):
    return env.xreq_rate > 0 and env.rng.random() < env.xreq_rate


class Env:
    def __init__(self, dut, unsched=98304, seed=1, bp=0.3, peers=None):
        self.dut = dut
        self.unsched = unsched
        self.rng = random.Random(seed)
        self.bp = bp
        self.cmd_q = []
        self.pctl_q = []
        self.headers = []
        self.descs = []
        self.cpls = []
        self.peer_inc = peers or {}
        self.known = {}
        self.msgs = {}
        self.rx = {}
        self.next_msn = {}
        self.cycle = 0
        self.last_transfer = 0
        self.dropped = 0
        self.grant_prio = 1
        self.auto_answer = True
        self.hdr_hold = False
        self.desc_hold = False
        self.cpl_hold = False
        self.rx_hold = False
        self.creq_hold = False
        self.pending = False
        self.xreq_rate = 0.0
        self.xreq_sent = 0
        self.xreq_cur = None
        self.tick = 107
        self.backoff = 10
        self.probe_timeout = 15
        self.probe_limit = 8
        self.retransmitted = 0
        self.cpl_now = []
        self.cpl_cycles = []
        self.desc_cycles = []

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 2, unit="ns").start())
        d.cfg_unsched_bytes.value = self.unsched
        d.cfg_busy_limit.value = 16
        d.cfg_local_id.value = LOCAL_ID
        d.cfg_incarnation.value = OWN_INC
        d.cfg_prio_split.value = PRIO_SPLIT
        cut = 0
        for i, c in enumerate(CUTOFFS):
            cut |= c << (21 * i)
        d.cfg_cutoff.value = cut
        d.cfg_data_gap.value = 2
        d.cfg_tick_cycles.value = self.tick
        d.cfg_backoff.value = self.backoff
        d.cfg_probe_timeout.value = self.probe_timeout
        d.cfg_probe_limit.value = self.probe_limit
        d.s_cmd_valid.value = 0
        d.s_cmd_data.value = 0
        d.s_pctl_valid.value = 0
        d.s_pctl_data.value = 0
        d.rx_hold.value = 0
        d.creq_hold.value = 0
        d.s_xreq_valid.value = 0
        d.s_xreq_data.value = 0
        d.m_cpl_ready.value = 0
        d.m_axis_tx_hdr_tready.value = 0
        d.m_axis_tx_desc_tready.value = 0
        await self.reset()
        cocotb.start_soon(self.run())

    async def reset(self, cycles=5):
        d = self.dut
        d.rst.value = 1
        for _ in range(cycles):
            await RisingEdge(d.clk)
        d.rst.value = 0
        n = 0
        while True:
            await RisingEdge(d.clk)
            n += 1
            if int(d.init_done.value):
                break
            assert n < 5000, "init never finished"

    def post(self, addr, length, dst, cookie):
        self.cmd_q.append((addr, length, dst, cookie))

    async def run(self):
        d = self.dut
        cmd_cur = None
        pctl_cur = None
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            if int(d.rst.value):
                cmd_cur = None
                pctl_cur = None
                d.s_cmd_valid.value = 0
                d.s_pctl_valid.value = 0
                continue
            if cmd_cur is None and self.cmd_q:
                cmd_cur = self.cmd_q.pop(0)
            if pctl_cur is None and self.pctl_q:
                pctl_cur = self.pctl_q.pop(0)
            d.s_cmd_valid.value = 1 if cmd_cur else 0
            if cmd_cur:
                d.s_cmd_data.value = make_cmd(*cmd_cur)
            if self.xreq_cur is None and r_x(self):
                self.xreq_cur = (put(3, 0, 4) | put(19, 19, 1) | put(29, 20, 3) | put(45, 30, 0x77) |
                                 put(77, 46, self.xreq_sent) | put(125, 94, 256) | put(14, 12, 7))
            d.s_xreq_valid.value = 1 if self.xreq_cur else 0
            if self.xreq_cur:
                d.s_xreq_data.value = self.xreq_cur
            d.s_pctl_valid.value = 1 if pctl_cur else 0
            if pctl_cur:
                d.s_pctl_data.value = pctl_cur
            r = self.rng
            d.rx_hold.value = 1 if self.rx_hold else 0
            d.creq_hold.value = 1 if self.creq_hold else 0
            d.m_cpl_ready.value = 0 if self.cpl_hold else int(r.random() >= self.bp)
            d.m_axis_tx_hdr_tready.value = 0 if self.hdr_hold else int(r.random() >= self.bp)
            d.m_axis_tx_desc_tready.value = 0 if self.desc_hold else int(r.random() >= self.bp)
            await ReadOnly()
            if int(d.rst.value):
                continue
            self.pending = cmd_cur is not None or pctl_cur is not None
            if cmd_cur and int(d.s_cmd_ready.value):
                self.on_cmd(cmd_cur)
                cmd_cur = None
                self.last_transfer = self.cycle
            if self.xreq_cur and int(d.s_xreq_ready.value):
                self.xreq_cur = None
                self.xreq_sent += 1
                self.last_transfer = self.cycle
            if pctl_cur and int(d.s_pctl_ready.value):
                pctl_cur = None
                self.last_transfer = self.cycle
            if int(d.ev_ctrl_dropped.value):
                self.dropped += 1
            if int(d.ev_retransmitted.value):
                self.retransmitted += 1
            if int(d.m_cpl_valid.value) and int(d.m_cpl_ready.value):
                self.last_transfer = self.cycle
                self.cpls.append(int(d.m_cpl_data.value))
                self.cpl_now.append(int(d.now.value))
                self.cpl_cycles.append(self.cycle)
            if int(d.m_axis_tx_desc_tvalid.value) and int(d.m_axis_tx_desc_tready.value):
                self.last_transfer = self.cycle
                self.descs.append(int(d.m_axis_tx_desc_tdata.value))
                self.desc_cycles.append(self.cycle)
            if int(d.m_axis_tx_hdr_tvalid.value) and int(d.m_axis_tx_hdr_tready.value):
                self.last_transfer = self.cycle
                h = decode_hdr(int(d.m_axis_tx_hdr_tdata.value))
                h["tuser"] = int(d.m_axis_tx_hdr_tuser.value)
                h["cycle"] = self.cycle
                h["now"] = int(d.now.value)
                self.headers.append(h)
                self.on_header(h)

    def on_cmd(self, cmd):
        self.arrivals = getattr(self, "arrivals", 0) + 1
        addr, length, dst, cookie = cmd
        self.msgs[cookie] = dict(addr=addr, len=length, dst=dst, cookie=cookie, done=0)

    def credit_ok(self, h):
        return True

    def on_header(self, h):
        # a probe of a message that is still being served needs no answer here
        if h["type"] != 1 or h["flags"] & FLAG_PROBE:
            return
        dst = h["dst"]
        inc = self.peer_inc.get(dst, 0x100 + dst)
        if not self.auto_answer:
            return
        key = (h["handle"], h["msn"], dst)
        if h["dst_inc"] != inc:
            self.pctl_q.append(make_pctl(4, 2, dst, inc, h["msn"], h["handle"], msg_len=h["msg_len"]))
            return
        st = self.rx.setdefault(key, dict(got=set(), granted=min(h["msg_len"], self.unsched), len=h["msg_len"]))
        st["got"].add(h["offset"])
        total = sum(min(MTU, st["len"] - o) for o in st["got"])
        if total == st["len"]:
            self.pctl_q.append(make_pctl(4, 0, dst, inc, h["msn"], h["handle"], msg_len=h["msg_len"]))
        elif total >= st["granted"] and st["granted"] < st["len"]:
            st["granted"] = st["len"]
            self.pctl_q.append(make_pctl(2, 0, dst, inc, h["msn"], h["handle"], offset=st["len"],
                                         gprio=self.grant_prio, msg_len=h["msg_len"]))

    async def wait_idle(self, limit=200000):
        d = self.dut
        quiet = 0
        self.last_transfer = max(self.last_transfer, self.cycle)
        for _ in range(limit):
            await RisingEdge(d.clk)
            if not self.cmd_q and not self.pctl_q and not self.pending and not int(d.busy.value):
                quiet += 1
                if quiet > 20:
                    return
            else:
                quiet = 0
            assert self.cycle - self.last_transfer <= STALL_CYCLES, (
                f"watchdog: no transfer on any port for {STALL_CYCLES} cycles at cycle {self.cycle}, "
                f"{len(self.cmd_q)} commands and {len(self.pctl_q)} control words waiting, "
                f"{len(self.cpls)} completions of {len(self.msgs)} messages")
        assert False, "watchdog: traffic never drained"


def check_traffic(env, expect_ok=True):
    """Independent checks of header, descriptor and completion streams."""
    data = [h for h in env.headers if h["type"] == 1 and not is_probe(h)]
    # descriptors pair with data headers in order
    assert len(env.descs) == len(data), (len(env.descs), len(data))
    last_msn = {}
    delivered = {}
    restarts = set()
    for i, (h, dsc) in enumerate(zip(data, env.descs)):
        assert h["version"] == 1 and h["src"] == LOCAL_ID and h["src_inc"] == OWN_INC
        assert h["rsvd"] == 0 and h["flags"] == 0 and h["code"] == 0 and h["echo_inc"] == 0
        assert h["attempt"] == 0, ("no refusal was sent, so every packet is of attempt 0", h)
        tag = h["tuser"] & 0xFFFF
        assert h["tuser"] >> 16 == 1
        assert field(dsc, 95, 80) == tag and field(dsc, 111, 96) == OWN_INC
        assert field(dsc, 76, 64) == h["length"]
        m = [m for m in env.msgs.values() if m["len"] == h["msg_len"] and m["dst"] == h["dst"]
             and field(dsc, 63, 0) - h["offset"] == m["addr"]]
        assert len(m) == 1, ("no unique command for header", h)
        m = m[0]
        assert h["offset"] % MTU == 0 and h["offset"] < m["len"]
        assert h["length"] == min(MTU, m["len"] - h["offset"])
        if h["offset"] < min(m["len"], env.unsched):
            assert h["prio"] == unsched_prio(m["len"]), (h, unsched_prio(m["len"]))
        else:
            assert h["prio"] == env.grant_prio
        inc = env.peer_inc.get(h["dst"], 0x100 + h["dst"])
        if h["offset"] == 0:
            # offset-0 packets of one destination carry consecutive MSNs per known incarnation
            k = (h["dst"], h["dst_inc"])
            exp = last_msn.get(k, -1) + 1
            assert h["msn"] == exp, ("MSN order", h, exp)
            last_msn[k] = h["msn"]
        if h["dst_inc"] == inc:
            delivered.setdefault(m["cookie"], set()).add((h["msn"], h["offset"]))
    tags = [h["tuser"] & 0xFFFF for h in data]
    assert tags == list(range(len(tags))), "tags not consecutive"
    env.slot_reuses = check_generations(env, data)
    # completions
    seen = {}
    for c in env.cpls:
        cookie = field(c, 63, 0)
        assert cookie not in seen, "second completion"
        seen[cookie] = c
        m = env.msgs[cookie]
        assert field(c, 167, 160) == 1
        if expect_ok:
            assert field(c, 175, 168) == 0, ("status", field(c, 175, 168))
        assert field(c, 159, 128) == m["len"] and field(c, 111, 96) == m["dst"]
        assert field(c, 191, 176) == env.peer_inc.get(m["dst"], 0x100 + m["dst"])
        offs = delivered[cookie]
        msns = {x[0] for x in offs}
        assert len(msns) == 1 and field(c, 95, 64) in msns
        assert sorted(x[1] for x in offs) == list(range(0, m["len"], MTU))
    if expect_ok:
        assert set(seen) == set(env.msgs), ("missing completions", set(env.msgs) - set(seen))


def check_generations(env, data):
    """Every packet of a message carries one handle, and a freed slot takes the next generation."""
    first = {}
    for h, dsc in zip(data, env.descs):
        key = (h["dst"], h["msg_len"], field(dsc, 63, 0) - h["offset"])
        cycle, handle = first.setdefault(key, (h["cycle"], h["handle"]))
        assert h["handle"] == handle, ("handle changed within a message", h, hex(handle))
    by_slot = {}
    for cycle, handle in sorted(first.values()):
        by_slot.setdefault(handle & 0x3FF, []).append(handle >> 10)
    reuses = 0
    for slot, generations in by_slot.items():
        steps = [(later - earlier) % 64 for earlier, later in zip(generations, generations[1:])]
        assert all(step == 1 for step in steps), ("slot generations", slot, generations)
        reuses += len(steps)
    return reuses


async def post_random(env, n, max_len, peers, cookie_base=0):
    for i in range(n):
        length = env.rng.choice([1, 255, 256, 4096, 4097, env.rng.randint(1, max_len)])
        env.post(0x10000000 * (i + 1) + env.rng.randint(0, 1 << 20), length, env.rng.choice(peers),
                 cookie_base + i + 1)


@cocotb.test()
async def test_traffic_with_grants(dut):
    env = Env(dut, unsched=8192, seed=11)
    await env.start()
    await post_random(env, 60, 40000, [1, 2, 3])
    await env.wait_idle()
    check_traffic(env)
    assert int(dut.live_count.value) == 0
    dut._log.info("headers %d data %d completions %d", len(env.headers), len(env.descs), len(env.cpls))


@cocotb.test()
async def test_srpt_order(dut):
    env = Env(dut, seed=3, bp=0.0)
    await env.start()
    env.post(0x1000, 100, 7, 1000)
    await env.wait_idle()
    env.hdr_hold = True
    lengths = env.rng.sample(range(1, 4096), 40)
    for i, length in enumerate(lengths):
        env.post(0x200000 * (i + 1), length, 7, i + 1)
    for _ in range(400):
        await RisingEdge(dut.clk)
    env.hdr_hold = False
    await env.wait_idle()
    check_traffic(env)
    data = [h for h in env.headers if h["type"] == 1][1:]
    # the first few were already in flight when the output stopped
    tail = [h["msg_len"] for h in data[16:]]
    assert tail == sorted(tail), tail


@cocotb.test()
async def test_control_answers(dut):
    env = Env(dut, seed=5, bp=0.0, unsched=8192)
    await env.start()
    env.auto_answer = False
    env.post(0x1000, 20000, 9, 77)
    for _ in range(300):
        await RisingEdge(dut.clk)
    data = [h for h in env.headers if h["type"] == 1]
    assert [h["offset"] for h in data] == [0, 4096], data
    h = data[0]
    await settle(env)
    # stale generation: GRANT answered ACK UNKNOWN, ACK dropped
    bad = h["handle"] ^ (1 << 10)
    env.pctl_q.append(make_pctl(2, 0, 9, 0x55, h["msn"], bad, offset=20000, msg_len=20000))
    env.pctl_q.append(make_pctl(4, 0, 9, 0x55, h["msn"], bad, msg_len=20000))
    # RESEND straddling the sent offset: the packet below it is retransmitted, BUSY NOT_SENT
    # answers the part at or past it
    env.pctl_q.append(make_pctl(3, 0, 9, 0x55, h["msn"], h["handle"], offset=4096, length=12288,
                                msg_len=20000))
    for _ in range(100):
        await RisingEdge(dut.clk)
    data = [x for x in env.headers if x["type"] == 1 and not is_probe(x)]
    assert [(x["offset"], x["flags"]) for x in data] == [(0, 0), (4096, 0), (4096, 1)], data
    assert env.retransmitted == 1
    ctl = [x for x in env.headers if x["type"] != 1]
    assert len(ctl) == 2, ctl
    a, b = ctl
    assert a["type"] == 4 and a["code"] == 2 and a["flags"] == 0 and a["handle"] == bad
    assert a["dst"] == 9 and a["dst_inc"] == 0x55 and a["msg_len"] == 20000 and a["prio"] == 7
    assert b["type"] == 5 and b["code"] == 3 and b["offset"] == 8192 and b["length"] == 8192
    assert b["handle"] == h["handle"] and b["msg_len"] == 20000
    assert env.dropped == 1
    # a real GRANT unblocks the rest
    env.pctl_q.append(make_pctl(2, 0, 9, 0x109, h["msn"], h["handle"], offset=20000, gprio=1,
                                msg_len=20000))
    for _ in range(200):
        await RisingEdge(dut.clk)
    data = [h for h in env.headers if h["type"] == 1 and not is_probe(h)]
    assert [h["offset"] for h in data] == [0, 4096, 4096, 8192, 12288, 16384], data


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = Env(dut, unsched=8192, seed=21)
    await env.start()
    await post_random(env, 40, 30000, [1, 2])
    for _ in range(600):
        await RisingEdge(dut.clk)
    env.cmd_q.clear()
    env.pctl_q.clear()
    await env.reset(3)
    assert int(dut.m_axis_tx_hdr_tvalid.value) == 0 and int(dut.m_cpl_valid.value) == 0
    assert int(dut.live_count.value) == 0
    env2 = Env(dut, unsched=8192, seed=22)
    env.run_task = None
    # fresh bookkeeping, same clock and monitor
    env.headers.clear(); env.descs.clear(); env.cpls.clear(); env.msgs.clear(); env.rx.clear()
    await post_random(env, 30, 30000, [1, 2], cookie_base=1000)
    await env.wait_idle()
    check_traffic(env)


@cocotb.test()
async def test_throughput_256(dut):
    env = Env(dut, seed=9, bp=0.0)
    await env.start()
    env.post(0x1000, 256, 4, 5000)
    await env.wait_idle()
    n = 600
    for i in range(n):
        env.post(0x100000 + 256 * i, 256, 4, i + 1)
    start = len(env.headers)
    await env.wait_idle()
    data = [h for h in env.headers[start:] if h["type"] == 1]
    first, last = data[100]["cycle"], data[-100]["cycle"]
    rate = (len(data) - 200) / (last - first)
    dut._log.info("256-byte DATA headers per cycle: %.3f (target 0.366)", rate)
    env.xreq_rate = 0.37
    for i in range(n):
        env.post(0x800000 + 256 * i, 256, 4, 10000 + i)
    start = len(env.headers)
    want = len(env.cpls) + n
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if len(env.cpls) >= want:
            break
    env.xreq_rate = 0.0
    await env.wait_idle()
    window = env.headers[start + 200:start + 800]
    span = window[-1]["cycle"] - window[0]["cycle"]
    drate = sum(1 for h in window if h["type"] == 1) / span
    crate = sum(1 for h in window if h["type"] == 4) / span
    dut._log.info("with inbound ACKs offered: DATA %.3f ACK %.3f headers per cycle (targets 0.366 and 0.366)", drate, crate)
    assert drate >= 1 / 2.73, drate
    check_traffic(env)
    assert rate >= 1 / 2.73, rate
    # 1,201 messages through 1,024 slots
    assert env.slot_reuses >= 100, f"only {env.slot_reuses} slot reuses seen"


async def wait_data(env, n, limit=2000):
    for _ in range(limit):
        data = [h for h in env.headers if h["type"] == 1]
        if len(data) >= n:
            return data
        await RisingEdge(env.dut.clk)
    assert False, f"watchdog: {n} data headers expected"


async def wait_cpls(env, n, limit=2000):
    for _ in range(limit):
        if len(env.cpls) >= n:
            return env.cpls
        await RisingEdge(env.dut.clk)
    assert False, f"watchdog: {n} completions expected"


@cocotb.test()
async def test_peer_outcomes(dut):
    env = Env(dut, seed=7, bp=0.2)
    await env.start()
    dut.cfg_busy_limit.value = 3
    env.auto_answer = False
    ack = lambda code, inc, h: make_pctl(4, code, 11, inc, h["msn"], h["handle"], msg_len=h["msg_len"])

    # first contact: restart under the new incarnation with MSN 0
    env.post(0xA000, 5000, 11, 1)
    d = await wait_data(env, 2)
    assert d[0]["dst_inc"] == 0 and d[0]["msn"] == 0 and d[0]["offset"] == 0
    env.pctl_q.append(ack(2, 0x10B, d[0]))
    d = await wait_data(env, 4)
    assert [(h["offset"], h["dst_inc"], h["msn"]) for h in d[2:4]] == [(0, 0x10B, 0), (4096, 0x10B, 0)], d
    env.pctl_q.append(ack(1, 0x10B, d[3]))
    c = await wait_cpls(env, 1)
    assert field(c[0], 63, 0) == 1 and field(c[0], 175, 168) == 2 and field(c[0], 191, 176) == 0x10B

    # a newer incarnation ends a message assigned under an older nonzero one
    env.post(0xB000, 100, 11, 2)
    d = await wait_data(env, 5)
    assert d[4]["dst_inc"] == 0x10B and d[4]["msn"] == 1
    env.pctl_q.append(ack(2, 0x20B, d[4]))
    c = await wait_cpls(env, 2)
    # PEER_RESET names the incarnation the message was numbered under
    assert field(c[1], 63, 0) == 2 and field(c[1], 175, 168) == 3 and field(c[1], 191, 176) == 0x10B

    # refusals: resent under the same MSN, then a final probe whose RESEND UNSEEN answer ends the
    # message with ACK ABORTED to the receiver
    env.post(0xC000, 100, 11, 3)
    for k in range(3):
        d = await wait_data(env, 6 + k)
        h = d[5 + k]
        assert h["dst_inc"] == 0x20B and h["msn"] == 0 and h["offset"] == 0, h
        env.pctl_q.append(make_pctl(5, 0, 11, 0x20B, h["msn"], h["handle"], msg_len=100, attempt=h["attempt"]))
    await wait_for(env, lambda: [x for x in env.headers if is_probe(x)], "final probe")
    p = [x for x in env.headers if is_probe(x)][0]
    assert p["attempt"] == 3 and p["msn"] == 0 and p["handle"] == h["handle"], p
    env.pctl_q.append(make_pctl(3, RESEND_UNSEEN, 11, 0x20B, 0, h["handle"], length=100, msg_len=100, attempt=3))
    c = await wait_cpls(env, 3)
    assert field(c[2], 63, 0) == 3 and field(c[2], 175, 168) == 4
    for _ in range(50):
        await RisingEdge(dut.clk)
    ab = [x for x in env.headers if x["type"] == 4]
    assert len(ab) == 1 and ab[0]["code"] == 1 and ab[0]["flags"] == 0 and ab[0]["dst_inc"] == 0x20B
    assert ab[0]["msn"] == 0 and ab[0]["handle"] == h["handle"] and ab[0]["msg_len"] == 100

    # the next message takes the next MSN and completes
    env.post(0xD000, 100, 11, 4)
    d = await wait_data(env, 10)
    assert d[9]["msn"] == 1 and d[9]["dst_inc"] == 0x20B
    # a stale echo (slot reused, old generation) is dropped
    env.pctl_q.append(ack(0, 0x20B, d[4]))
    env.pctl_q.append(ack(0, 0x20B, d[9]))
    c = await wait_cpls(env, 4)
    for _ in range(30):
        await RisingEdge(dut.clk)
    assert len(env.cpls) == 4 and field(c[3], 63, 0) == 4 and field(c[3], 175, 168) == 0
    assert field(c[3], 95, 64) == 1 and env.dropped == 1
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


# loss recovery

FLAG_RETRANSMIT = 1
FLAG_PROBE = 2
FLAG_RECEIVER = 4
RESEND_UNSEEN, RESEND_LOST = 1, 2


def is_probe(h):
    return h["type"] == 1 and (h["flags"] & FLAG_PROBE) != 0


def new_data(env):
    return [h for h in env.headers if h["type"] == 1 and h["flags"] == 0]


async def wait_for(env, cond, what, limit=4000):
    for _ in range(limit):
        if cond():
            return
        await RisingEdge(env.dut.clk)
    assert False, f"watchdog: {what}"


async def cycles(env, n):
    for _ in range(n):
        await RisingEdge(env.dut.clk)


async def directed_env(dut, unsched=8192, seed=31, bp=0.2, tick=8, probe_timeout=10, backoff=5,
                       probe_limit=8, busy_limit=16):
    env = Env(dut, unsched=unsched, seed=seed, bp=bp)
    env.tick, env.probe_timeout, env.backoff, env.probe_limit = tick, probe_timeout, backoff, probe_limit
    await env.start()
    dut.cfg_busy_limit.value = busy_limit
    env.auto_answer = False
    return env


def pctl_for(h, ptype, code=0, inc=0x300, **kw):
    # a refusal echoes the attempt of the packet it refuses
    if ptype == 5 and code in (0, 1):
        kw.setdefault("attempt", h["attempt"])
    return make_pctl(ptype, code, h["dst"], inc, h["msn"], h["handle"], msg_len=h["msg_len"], **kw)


def check_retransmission(env, h, addr, offset, length, unsched):
    """A retransmitted packet is the original packet again with the RETRANSMIT flag."""
    assert h["type"] == 1 and h["flags"] == FLAG_RETRANSMIT, h
    assert h["offset"] == offset and h["length"] == min(MTU, length - offset), h
    assert h["tuser"] >> 16 == 1
    data = [x for x in env.headers if x["type"] == 1 and not is_probe(x)]
    i = [j for j, x in enumerate(data) if x is h][0]
    dsc = env.descs[i]
    assert field(dsc, 63, 0) == addr + offset and field(dsc, 76, 64) == h["length"]
    assert field(dsc, 95, 80) == h["tuser"] & 0xFFFF
    if offset < min(length, unsched):
        assert h["prio"] == unsched_prio(length), h


def check_tags(env):
    payload = [h for h in env.headers if h["tuser"] >> 16]
    assert [h["tuser"] & 0xFFFF for h in payload] == list(range(len(payload)))
    assert len(env.descs) == len(payload)
    assert all(not is_probe(h) for h in payload)


def epoch(now):
    return now >> GUARD_LOG2


async def settle(env):
    # every packet sent so far lies two guard epochs back, so a RESEND may ask for any of them
    sent = [h["now"] for h in env.headers if h["type"] == 1 and not is_probe(h)]
    target = epoch(max(sent)) + 2
    await wait_for(env, lambda: epoch(int(env.dut.now.value)) >= target, "guard epochs", limit=80 * env.tick)


def settled_offset(data, now):
    """The sent offset of one attempt of a message at the end of the guard epoch before that of now, and at
    least its first packet once that is sent. Holds for tests that keep sends away from epoch edges."""
    if not data:
        return 0
    old = [h["offset"] + h["length"] for h in data if epoch(h["now"]) <= epoch(now) - 2]
    return max(old + [min(MTU, data[0]["msg_len"])])


async def epoch_middle(env, first):
    # away from the edges of an epoch, so that a send and its header fall in the same one
    def middle():
        now = int(env.dut.now.value)
        return epoch(now) >= first and 8 <= now % (1 << GUARD_LOG2) <= 20
    await wait_for(env, middle, "middle of an epoch", limit=80 * env.tick)


def retransmissions(env):
    return [x for x in env.headers if x["type"] == 1 and x["flags"] == FLAG_RETRANSMIT]


def not_sent(env):
    return [x for x in env.headers if x["type"] == 5 and x["code"] == 3]


@cocotb.test()
async def test_resend_straddles_sent(dut):
    env = await directed_env(dut)
    addr, length = 0x4000000, 20000
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    await cycles(env, 50)
    h = new_data(env)[0]
    assert [x["offset"] for x in new_data(env)] == [0, 4096]
    await settle(env)
    env.pctl_q.append(pctl_for(h, 3, offset=0, length=16384))
    await wait_for(env, lambda: env.retransmitted == 2, "two retransmissions")
    await cycles(env, 100)
    rt = [x for x in env.headers if x["type"] == 1 and x["flags"] == FLAG_RETRANSMIT]
    assert [x["offset"] for x in rt] == [0, 4096] and env.retransmitted == 2
    for x in rt:
        check_retransmission(env, x, addr, x["offset"], length, env.unsched)
        assert x["msn"] == h["msn"] and x["handle"] == h["handle"] and x["dst_inc"] == h["dst_inc"]
    busy = [x for x in env.headers if x["type"] == 5]
    assert len(busy) == 1, busy
    b = busy[0]
    assert b["code"] == 3 and b["flags"] == 0 and b["offset"] == 8192 and b["length"] == 8192
    assert b["msn"] == h["msn"] and b["handle"] == h["handle"] and b["msg_len"] == length
    # the incarnation recorded with the MSN, not the src incarnation of the RESEND
    assert b["dst_inc"] == h["dst_inc"] and b["prio"] == 7
    assert len(new_data(env)) == 2
    check_tags(env)


@cocotb.test()
async def test_resend_two_ranges(dut):
    env = await directed_env(dut, unsched=16384)
    addr, length = 0x5000000, 20000
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 4, "unscheduled packets")
    h = new_data(env)[0]
    await settle(env)
    # packets 1 and 3 were lost: two ranges around the received ones, back to back
    env.pctl_q.append(pctl_for(h, 3, offset=4096, length=4096))
    env.pctl_q.append(pctl_for(h, 3, offset=12288, length=4096))
    await wait_for(env, lambda: env.retransmitted == 2, "two retransmissions")
    await cycles(env, 100)
    rt = [x for x in env.headers if x["type"] == 1 and x["flags"] == FLAG_RETRANSMIT]
    assert [x["offset"] for x in rt] == [4096, 12288]
    for x in rt:
        check_retransmission(env, x, addr, x["offset"], length, env.unsched)
    assert not [x for x in env.headers if x["type"] != 1], "no answer expected"
    # then the rest is granted and the message completes
    env.pctl_q.append(pctl_for(h, 2, offset=length, gprio=2))
    await wait_for(env, lambda: len(new_data(env)) == 5, "granted packet")
    last = new_data(env)[4]
    assert last["offset"] == 16384 and last["length"] == length - 16384 and last["prio"] == 2
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    assert field(env.cpls[0], 175, 168) == 0
    check_tags(env)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_grant_crosses_retransmission(dut):
    env = await directed_env(dut, bp=0.3)
    addr, length = 0x6000000, 30000
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    h = new_data(env)[0]
    await settle(env)
    # the GRANT lands first, the RESEND right behind it while the granted packets go out
    env.pctl_q.append(pctl_for(h, 2, offset=length, gprio=1))
    env.pctl_q.append(pctl_for(h, 3, offset=0, length=12288))
    await wait_for(env, lambda: len(new_data(env)) == 8, "granted packets")
    await wait_for(env, lambda: env.retransmitted == 2, "two retransmissions")
    await cycles(env, 100)
    data = [x for x in env.headers if x["type"] == 1]
    rt = [x for x in data if x["flags"] == FLAG_RETRANSMIT]
    assert [x["offset"] for x in rt] == [0, 4096], rt
    for x in rt:
        check_retransmission(env, x, addr, x["offset"], length, env.unsched)
    assert sorted(x["offset"] for x in new_data(env)) == list(range(0, length, MTU))
    for x in new_data(env)[2:]:
        assert x["prio"] == 1, x
    # the granted packets are too recent to be asked for, so the third packet of the range is answered NOT_SENT
    busy = [x for x in env.headers if x["type"] == 5]
    assert len(busy) == 1 and busy[0]["offset"] == 8192 and busy[0]["length"] == 4096, busy
    # the retransmissions go ahead of the new data that was waiting, within the data share
    first_rt = data.index(rt[0])
    assert all(x["offset"] <= 8192 or x["flags"] for x in data[:first_rt]), data[:first_rt]
    check_tags(env)


@cocotb.test()
async def test_late_send_answered_not_sent(dut):
    env = await directed_env(dut, probe_timeout=40)
    addr, length = 0x8000000, 10 * MTU
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    h = new_data(env)[0]
    await settle(env)
    # the granted packets leave long after the unscheduled ones, and a RESEND of the whole granted range meets
    # them on their way
    env.pctl_q.append(pctl_for(h, 2, offset=length, gprio=1))
    await wait_for(env, lambda: len(new_data(env)) == 4, "granted packets")
    env.pctl_q.append(pctl_for(h, 3, offset=8192, length=length - 8192))
    await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "RESEND taken")
    taken = int(dut.now.value)
    await wait_for(env, lambda: len(new_data(env)) == 10, "rest of the message")
    await cycles(env, 100)
    assert settled_offset(new_data(env), taken) == 8192
    assert env.retransmitted == 0 and not retransmissions(env)
    busy = not_sent(env)
    assert len(busy) == 1 and busy[0]["offset"] == 8192 and busy[0]["length"] == length - 8192, busy
    assert busy[0]["handle"] == h["handle"] and busy[0]["msn"] == h["msn"] and busy[0]["prio"] == 7
    # two guard epochs later the packets are served
    await settle(env)
    env.pctl_q.append(pctl_for(h, 3, offset=8192, length=8192))
    await wait_for(env, lambda: env.retransmitted == 2, "two retransmissions")
    await cycles(env, 100)
    rt = retransmissions(env)
    assert [x["offset"] for x in rt] == [8192, 12288], rt
    for x in rt:
        check_retransmission(env, x, addr, x["offset"], length, env.unsched)
    assert len(not_sent(env)) == 1
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    assert field(env.cpls[0], 175, 168) == 0
    check_tags(env)


@cocotb.test()
async def test_resend_served_by_guard_epoch(dut):
    env = await directed_env(dut, unsched=MTU, probe_timeout=40)
    addr, length = 0x9000000, 6 * MTU
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 1, "first packet")
    h = new_data(env)[0]
    await settle(env)
    # one granted packet in each of two epochs
    await epoch_middle(env, epoch(int(dut.now.value)))
    env.pctl_q.append(pctl_for(h, 2, offset=2 * MTU, gprio=1))
    await wait_for(env, lambda: len(new_data(env)) == 2, "second packet")
    await epoch_middle(env, epoch(new_data(env)[1]["now"]) + 1)
    env.pctl_q.append(pctl_for(h, 2, offset=3 * MTU, gprio=1))
    await wait_for(env, lambda: len(new_data(env)) == 3, "third packet")
    last = epoch(new_data(env)[2]["now"])
    # the same RESEND in the epoch of the last send and in the two after it
    served = []
    for step in range(3):
        await epoch_middle(env, last + step)
        assert epoch(int(dut.now.value)) == last + step
        expected = settled_offset(new_data(env), int(dut.now.value))
        served.append(expected)
        retransmitted, answered = len(retransmissions(env)), len(not_sent(env))
        env.pctl_q.append(pctl_for(h, 3, offset=0, length=3 * MTU))
        await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "RESEND taken")
        await cycles(env, 150)
        rt = retransmissions(env)[retransmitted:]
        assert [x["offset"] for x in rt] == list(range(0, expected, MTU)), (step, rt)
        busy = not_sent(env)[answered:]
        if expected < 3 * MTU:
            assert len(busy) == 1 and busy[0]["offset"] == expected, (step, busy)
            assert busy[0]["length"] == 3 * MTU - expected
        else:
            assert not busy, (step, busy)
    assert served == [MTU, 2 * MTU, 3 * MTU], served
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    check_tags(env)


@cocotb.test()
async def test_restart_clears_settled(dut):
    env = await directed_env(dut, unsched=16384, probe_timeout=40)
    addr, length = 0xA000000, 12000
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 3, "first attempt")
    h = new_data(env)[0]
    await settle(env)
    env.pctl_q.append(pctl_for(h, 5, 0))
    await wait_for(env, lambda: len(new_data(env)) == 6, "restart after backoff")
    again = new_data(env)[3:]
    assert [x["attempt"] for x in again] == [1, 1, 1]
    # the restarted attempt was just sent, so only its first packet is served
    env.pctl_q.append(pctl_for(h, 3, offset=0, length=length))
    await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "RESEND taken")
    assert settled_offset(again, int(dut.now.value)) == MTU
    await cycles(env, 150)
    assert [x["offset"] for x in retransmissions(env)] == [0]
    busy = not_sent(env)
    assert len(busy) == 1 and busy[0]["offset"] == MTU and busy[0]["length"] == length - MTU, busy
    await settle(env)
    env.pctl_q.append(pctl_for(h, 3, offset=0, length=length))
    await wait_for(env, lambda: env.retransmitted == 4, "whole message retransmitted")
    await cycles(env, 150)
    rt = retransmissions(env)
    assert [x["offset"] for x in rt] == [0, 0, 4096, 8192], rt
    for x in rt:
        check_retransmission(env, x, addr, x["offset"], length, env.unsched)
        assert x["attempt"] == 1
    assert len(not_sent(env)) == 1
    check_tags(env)


@cocotb.test()
async def test_restart_in_the_epoch_of_its_refusal(dut):
    env = await directed_env(dut, unsched=16384, probe_timeout=40)
    addr, length = 0xB000000, 12000
    # the first attempt, its refusal and the restart all fall in one epoch
    await epoch_middle(env, 0)
    while int(dut.now.value) % (1 << GUARD_LOG2) > 10:
        await epoch_middle(env, epoch(int(dut.now.value)) + 1)
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 3, "first attempt")
    h = new_data(env)[0]
    env.pctl_q.append(pctl_for(h, 5, 0))
    await wait_for(env, lambda: len(new_data(env)) == 6, "restart after backoff")
    again = new_data(env)[3:]
    assert epoch(h["now"]) == epoch(again[-1]["now"]), (h["now"], again[-1]["now"])
    # a RESEND some 20 ticks later, as the answer to a PROBE of a lost packet 0 would come, still gets it
    await cycles(env, 20 * env.tick)
    taken_epoch = epoch(int(dut.now.value))
    env.pctl_q.append(pctl_for(h, 3, offset=0, length=length))
    await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "RESEND taken")
    assert epoch(int(dut.now.value)) == taken_epoch
    await cycles(env, 150)
    assert settled_offset(again, int(dut.now.value)) == MTU
    assert [x["offset"] for x in retransmissions(env)] == [0]
    busy = not_sent(env)
    assert len(busy) == 1 and busy[0]["offset"] == MTU and busy[0]["length"] == length - MTU, busy
    check_tags(env)


@cocotb.test()
async def test_busy_no_room_backoff(dut):
    env = await directed_env(dut, backoff=6, probe_timeout=40)
    addr, length = 0x7000000, 6000
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "first attempt")
    h = new_data(env)[0]
    env.pctl_q.append(pctl_for(h, 5, 0))
    await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "refusal taken")
    refused_at = int(dut.now.value)
    await wait_for(env, lambda: len(new_data(env)) == 4, "restart after backoff")
    again = new_data(env)[2:4]
    assert [x["offset"] for x in again] == [0, 4096]
    for x in again:
        assert x["msn"] == h["msn"] and x["handle"] == h["handle"] and x["dst_inc"] == h["dst_inc"]
    assert again[0]["now"] - refused_at >= env.backoff, (again[0]["now"], refused_at)
    assert again[0]["now"] - refused_at <= env.backoff + 3, (again[0]["now"], refused_at)
    # a second refusal, BUSY WINDOW this time, then the receiver takes it
    env.pctl_q.append(pctl_for(again[0], 5, 1))
    await wait_for(env, lambda: len(new_data(env)) == 6, "second restart")
    assert [x["offset"] for x in new_data(env)[4:6]] == [0, 4096]
    assert all(x["msn"] == h["msn"] for x in new_data(env))
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    c = env.cpls[0]
    assert field(c, 175, 168) == 0 and field(c, 95, 64) == h["msn"] and field(c, 63, 0) == 1
    assert not [x for x in env.headers if x["type"] != 1 or x["flags"]]
    check_tags(env)
    await env.wait_idle()


@cocotb.test()
async def test_busy_limit(dut):
    env = await directed_env(dut, backoff=3, busy_limit=4)
    env.post(0x8000000, 300, 9, 1)
    for k in range(4):
        await wait_for(env, lambda: len(new_data(env)) == k + 1, f"attempt {k}")
        h = new_data(env)[k]
        assert h["offset"] == 0 and h["msn"] == new_data(env)[0]["msn"]
        env.pctl_q.append(pctl_for(h, 5, 0))
    # the limit-th refusal is followed by one probe, whose RESEND UNSEEN answer ends it
    await wait_for(env, lambda: [x for x in env.headers if is_probe(x)], "final probe")
    p = [x for x in env.headers if is_probe(x)][0]
    check_probe(p, h)
    assert p["attempt"] == 4
    env.pctl_q.append(pctl_for(p, 3, RESEND_UNSEEN, offset=0, length=300, attempt=4))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    await cycles(env, 200)
    c = env.cpls[0]
    assert field(c, 175, 168) == 4 and field(c, 63, 0) == 1 and field(c, 95, 64) == h["msn"]
    ab = [x for x in env.headers if x["type"] == 4]
    assert len(ab) == 1, ab
    a = ab[0]
    assert a["code"] == 1 and a["flags"] == 0 and a["msn"] == h["msn"] and a["handle"] == h["handle"]
    assert a["dst_inc"] == h["dst_inc"] and a["msg_len"] == 300 and a["prio"] == 7
    assert len(new_data(env)) == 4
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_unseen_answers(dut):
    env = await directed_env(dut, probe_timeout=10, probe_limit=3)
    length = 20000
    env.post(0x8800000, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled data")
    h = new_data(env)[0]
    probes = lambda: [x for x in env.headers if is_probe(x)]

    async def next_probe():
        count = len(probes())
        await wait_for(env, lambda: len(probes()) > count, "probe", limit=env.tick * (env.probe_timeout + 10))
        p = probes()[-1]
        check_probe(p, h)
        assert p["gprio"] == unsched_prio(length), p
        return p

    async def answer(p, code, attempt=None, copies=1):
        for _ in range(copies):
            env.pctl_q.append(pctl_for(p, 3, code, offset=0, length=MTU,
                                       attempt=p["attempt"] if attempt is None else attempt))
        await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "answer taken")
        await cycles(env, 30)

    # an UNSEEN answer sends nothing again, and the next PROBE goes in line with the packets
    p = await next_probe()
    assert p["prio"] == 7, p
    await answer(p, RESEND_UNSEEN, copies=2)
    assert env.retransmitted == 0 and not not_sent(env) and len(probes()) == 1
    first = await next_probe()
    assert first["prio"] == unsched_prio(length) and first["attempt"] == 0, first

    # the PROBE after it is at priority 7 again, and an UNSEEN answer of another attempt changes nothing
    p = await next_probe()
    assert p["prio"] == 7, p
    await answer(p, RESEND_UNSEEN, attempt=5)
    await answer(p, RESEND_UNSEEN)
    second = await next_probe()
    assert second["prio"] == unsched_prio(length) and second["attempt"] == 0, second

    # LOST for the first PROBE in line sends packet 0 again and advances the attempt, so the LOST of the
    # second, now of an earlier attempt, sends nothing
    await answer(first, RESEND_LOST)
    await wait_for(env, lambda: env.retransmitted == 1, "packet 0 again")
    assert [x["offset"] for x in retransmissions(env)] == [0]
    await answer(second, RESEND_LOST)
    await cycles(env, 100)
    assert env.retransmitted == 1 and not not_sent(env) and len(new_data(env)) == 2

    # PROBEs carry the next attempt, and every UNSEEN answer counts as one, so no give-up came
    for _ in range(2):
        p = await next_probe()
        assert p["attempt"] == 1, p
        await answer(p, RESEND_UNSEEN)
    assert env.cpls == [] and not [x for x in env.headers if x["type"] == 4]
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    assert field(env.cpls[0], 175, 168) == 0
    check_tags(env)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


def check_probe(h, ref):
    assert is_probe(h) and h["flags"] == FLAG_PROBE, h
    assert h["offset"] == 0 and h["length"] == 0 and h["tuser"] == 0, h
    assert h["msn"] == ref["msn"] and h["handle"] == ref["handle"] and h["dst_inc"] == ref["dst_inc"]
    assert h["msg_len"] == ref["msg_len"] and h["dst"] == ref["dst"] and h["src_inc"] == OWN_INC


@cocotb.test()
async def test_probe_lost_ack(dut):
    env = await directed_env(dut, probe_timeout=10, probe_limit=4)
    env.post(0x9000000, 300, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 1, "data")
    h = new_data(env)[0]
    probes = lambda: [x for x in env.headers if is_probe(x)]
    await wait_for(env, lambda: len(probes()) == 2, "two probes")
    p = probes()
    for x in p:
        check_probe(x, h)
    assert p[0]["now"] - h["now"] >= env.probe_timeout and p[0]["now"] - h["now"] <= env.probe_timeout + 3
    assert p[1]["now"] - p[0]["now"] >= env.probe_timeout
    assert len(env.descs) == 1
    # the ACK was lost; the probe brings it again
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    assert field(env.cpls[0], 175, 168) == 0
    n = len(probes())
    await cycles(env, env.tick * env.probe_timeout * 3)
    assert len(probes()) == n <= 3
    check_tags(env)
    await env.wait_idle()


@cocotb.test()
async def test_probe_limit(dut):
    env = await directed_env(dut, probe_timeout=8, probe_limit=3)
    env.post(0xA000000, 5000, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "data")
    h = new_data(env)[0]
    await wait_for(env, lambda: len(env.cpls) == 1, "time-out", limit=20000)
    c = env.cpls[0]
    assert field(c, 175, 168) == 1 and field(c, 63, 0) == 1 and field(c, 95, 64) == h["msn"]
    assert field(c, 111, 96) == 9 and field(c, 159, 128) == 5000 and field(c, 191, 176) == h["dst_inc"]
    await cycles(env, 100)
    # without an answer the message ends PROBE_LIMIT x PROBE_TIMEOUT after its first packet,
    # with a probe at each expiry before
    p = [x for x in env.headers if is_probe(x)]
    assert len(p) == env.probe_limit - 1, p
    for x in p:
        check_probe(x, h)
    ab = [x for x in env.headers if x["type"] == 4]
    assert len(ab) == 1 and ab[0]["code"] == 1 and ab[0]["flags"] == 0, ab
    assert ab[0]["msn"] == h["msn"] and ab[0]["handle"] == h["handle"] and ab[0]["dst_inc"] == h["dst_inc"]
    gave_up = env.cpl_now[0] - h["now"]
    give_up = env.probe_limit * env.probe_timeout
    assert give_up - 1 <= gave_up <= give_up + 8, gave_up
    check_tags(env)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_busy_waiting_clears_probes(dut):
    env = await directed_env(dut, probe_timeout=8, probe_limit=2)
    env.post(0xB000000, 20000, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled data")
    h = new_data(env)[0]
    probes = lambda: [x for x in env.headers if is_probe(x)]
    # blocked for grants: every probe is answered BUSY WAITING, one timeout before the give-up
    for k in range(3):
        await wait_for(env, lambda: len(probes()) == k + 1, f"probe {k}")
        env.pctl_q.append(pctl_for(h, 5, 2))
    await cycles(env, 20)
    assert env.cpls == [] and env.dropped == 0
    for x in probes():
        check_probe(x, h)
    # a GRANT unblocks it, and the ACK ends it well
    env.pctl_q.append(pctl_for(h, 2, offset=20000, gprio=3))
    await wait_for(env, lambda: len(new_data(env)) == 5, "granted data")
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    assert field(env.cpls[0], 175, 168) == 0
    assert not [x for x in env.headers if x["type"] in (4, 5)]
    check_tags(env)
    await env.wait_idle()


@cocotb.test()
async def test_full_queue_answers_recent_range(dut):
    env = await directed_env(dut, unsched=131072, probe_timeout=400)
    old_addr, old_length = 0xD000000, 20 * MTU
    env.post(old_addr, old_length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 20, "packets of the older message")
    old = new_data(env)[0]
    await settle(env)
    recent_addr, recent_length = 0xE000000, 3 * MTU
    env.post(recent_addr, recent_length, 9, 2)
    await wait_for(env, lambda: len(new_data(env)) == 23, "packets of the recent message")
    recent = new_data(env)[20]
    # the output stops and the older message's retransmissions fill the resend queue
    env.hdr_hold = True
    for k in range(20):
        env.pctl_q.append(pctl_for(old, 3, offset=k * MTU, length=MTU))
    env.pctl_q.append(pctl_for(recent, 3, offset=MTU, length=2 * MTU))
    await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "RESENDs taken")
    await cycles(env, 50)
    dropped = env.dropped
    env.hdr_hold = False
    await cycles(env, 400)
    # the recent range needs no place in the queue, so it is answered rather than dropped
    assert dropped > 0 and env.dropped == dropped
    busy = not_sent(env)
    assert len(busy) == 1 and busy[0]["handle"] == recent["handle"], busy
    assert busy[0]["offset"] == MTU and busy[0]["length"] == 2 * MTU
    rt = retransmissions(env)
    assert all(x["handle"] == old["handle"] for x in rt) and dropped + len(rt) == 20, (dropped, len(rt))
    check_tags(env)


@cocotb.test()
async def test_resend_queue_full(dut):
    env = await directed_env(dut, unsched=131072, probe_timeout=400)
    addr, length = 0xC000000, 30 * MTU
    env.post(addr, length, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 30, "unscheduled packets")
    h = new_data(env)[0]
    await settle(env)
    # the output stops, so retransmissions back up and the queue fills
    env.hdr_hold = True
    for k in range(30):
        env.pctl_q.append(pctl_for(h, 3, offset=k * MTU, length=MTU))
    await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "RESENDs taken")
    await cycles(env, 50)
    env.hdr_hold = False
    await cycles(env, 300)
    rt = [x for x in env.headers if x["type"] == 1 and x["flags"] == FLAG_RETRANSMIT]
    assert env.dropped > 0 and env.dropped + len(rt) == 30, (env.dropped, len(rt))
    assert len(rt) >= 16 and env.retransmitted == len(rt)
    offsets = [x["offset"] for x in rt]
    assert offsets == sorted(set(offsets)), offsets
    for x in rt:
        check_retransmission(env, x, addr, x["offset"], length, env.unsched)
    assert not [x for x in env.headers if x["type"] != 1]
    dut._log.info("resend queue full: %d retransmitted, %d dropped", len(rt), env.dropped)
    check_tags(env)


# probe timer, attempts and echo incarnation


def other_echo_clear(env):
    """Every packet but an ACK UNKNOWN of the sender carries echo incarnation 0."""
    for h in env.headers:
        if not (h["type"] == 4 and h["code"] == 2):
            assert h["echo_inc"] == 0, h
        if h["type"] != 1:
            assert h["attempt"] == 0, h


@cocotb.test()
async def test_probe_held_back_by_srpt(dut):
    unsched = 1 << 20
    env = await directed_env(dut, unsched=unsched, bp=0.0, tick=8, probe_timeout=10, probe_limit=60)
    env.auto_answer = True
    # first contact with both peers, so that no restart comes in the way
    env.post(0xD100000, 100, 9, 1)
    env.post(0xD200000, 100, 3, 2)
    await wait_for(env, lambda: len(env.cpls) == 2, "first contact")
    long_len, short_len = 256 * MTU, 160 * MTU
    env.post(0x1000000, long_len, 9, 3)
    long_packets = lambda: [x for x in new_data(env) if x["msg_len"] == long_len]
    await wait_for(env, lambda: long_packets(), "first packet of the long message")
    first = long_packets()[0]
    # a shorter message arrives and sender SRPT keeps the long one back while it is served
    env.post(0x2000000, short_len, 3, 4)
    await wait_for(env, lambda: len(env.cpls) == 3, "shorter message", limit=20000)
    long_probes = [x for x in env.headers if is_probe(x) and x["handle"] == first["handle"]]
    assert long_probes, "no probe of the held-back message"
    for x in long_probes:
        check_probe(x, first)
        assert x["attempt"] == 0
    held = len(long_packets())
    assert held < 256, "the long message was not held back"
    await env.wait_idle(limit=400000)
    check_traffic(env)
    other_echo_clear(env)
    assert len(long_packets()) == 256
    # a probe goes out every PROBE_TIMEOUT from the first packet, whatever was sent meanwhile; a
    # header is seen at the output up to one 8-cycle tick after its send was decided
    long_probes = [x for x in env.headers if is_probe(x) and x["handle"] == first["handle"]]
    events = [first] + long_probes
    for earlier, later in zip(events, events[1:]):
        assert env.probe_timeout - 1 <= later["now"] - earlier["now"] <= env.probe_timeout + 3, (earlier, later)
    dut._log.info("long message: %d packets before the shorter one ended, %d probes", held, len(long_probes))
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_late_refusal_after_restart(dut):
    env = await directed_env(dut, backoff=4, probe_timeout=40)
    env.post(0xF000000, 300, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 1, "attempt 0")
    first = new_data(env)[0]
    assert first["attempt"] == 0
    env.pctl_q.append(pctl_for(first, 5, 0))
    await wait_for(env, lambda: len(new_data(env)) == 2, "restart after the backoff")
    second = new_data(env)[1]
    assert second["attempt"] == 1 and second["msn"] == first["msn"] and second["handle"] == first["handle"]
    # a late copy of the first refusal, BUSY WINDOW and NO_ROOM, is dropped and counted
    env.pctl_q.append(pctl_for(first, 5, 1))
    env.pctl_q.append(pctl_for(first, 5, 0))
    await cycles(env, env.tick * (env.backoff + 4))
    assert len(new_data(env)) == 2, new_data(env)
    assert env.dropped == 2, env.dropped
    # the refusal of the current attempt is taken
    env.pctl_q.append(pctl_for(second, 5, 0))
    await wait_for(env, lambda: len(new_data(env)) == 3, "second restart")
    third = new_data(env)[2]
    assert third["attempt"] == 2 and third["msn"] == first["msn"]
    # and the probe of the third attempt carries it
    await wait_for(env, lambda: [x for x in env.headers if is_probe(x)], "probe", limit=env.tick * 50)
    probe = [x for x in env.headers if is_probe(x)][0]
    check_probe(probe, third)
    assert probe["attempt"] == 2
    env.pctl_q.append(pctl_for(third, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    assert field(env.cpls[0], 175, 168) == 0
    other_echo_clear(env)
    check_tags(env)
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_refusal_during_backoff(dut):
    env = await directed_env(dut, backoff=20, probe_timeout=40)
    env.post(0xF100000, 300, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 1, "attempt 0")
    first = new_data(env)[0]
    env.pctl_q.append(pctl_for(first, 5, 0))
    await wait_for(env, lambda: env.pctl_q == [] and not env.pending, "refusal taken")
    refused_at = int(dut.now.value)
    await cycles(env, env.tick * 4)
    # refusals during the backoff, with the old and with the new attempt, are dropped and counted
    env.pctl_q.append(pctl_for(first, 5, 0))
    env.pctl_q.append(pctl_for(first, 5, 1, attempt=1))
    await wait_for(env, lambda: len(new_data(env)) == 2, "restart after the backoff", limit=env.tick * 40)
    again = new_data(env)[1]
    assert env.dropped == 2, env.dropped
    assert again["attempt"] == 1 and again["msn"] == first["msn"]
    assert env.backoff <= again["now"] - refused_at <= env.backoff + 3, (again["now"], refused_at)
    await cycles(env, env.tick * (env.backoff + 4))
    assert len(new_data(env)) == 2, new_data(env)
    env.pctl_q.append(pctl_for(again, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    assert field(env.cpls[0], 175, 168) == 0
    other_echo_clear(env)
    await env.wait_idle()


@cocotb.test()
async def test_window_refusals_past_busy_limit(dut):
    env = await directed_env(dut, backoff=3, busy_limit=3, probe_timeout=40)
    env.post(0xF200000, 6000, 9, 1)
    # five BUSY WINDOW refusals, more than BUSY_LIMIT, only back off and restart
    for k in range(5):
        await wait_for(env, lambda: len(new_data(env)) == 2 * (k + 1), f"attempt {k}")
        h = new_data(env)[2 * k]
        assert h["offset"] == 0 and h["attempt"] == k and h["msn"] == new_data(env)[0]["msn"], h
        assert new_data(env)[2 * k + 1]["attempt"] == k
        env.pctl_q.append(pctl_for(h, 5, 1))
    await wait_for(env, lambda: len(new_data(env)) == 12, "attempt 5")
    assert env.cpls == [], "a WINDOW refusal ended the message"
    # NO_ROOM refusals still count, and BUSY_LIMIT - 1 of them do not end it
    for k in range(5, 7):
        h = new_data(env)[2 * k]
        assert h["attempt"] == k
        env.pctl_q.append(pctl_for(h, 5, 0))
        await wait_for(env, lambda: len(new_data(env)) == 2 * (k + 2), f"attempt {k + 1}")
    assert env.cpls == [] and env.dropped == 0
    h = new_data(env)[14]
    assert h["attempt"] == 7
    env.pctl_q.append(pctl_for(h, 5, 0))
    await wait_for(env, lambda: [x for x in env.headers if is_probe(x)], "final probe")
    p = [x for x in env.headers if is_probe(x)][0]
    assert p["attempt"] == 8
    env.pctl_q.append(pctl_for(p, 3, RESEND_UNSEEN, offset=0, length=6000, attempt=8))
    await wait_for(env, lambda: len(env.cpls) == 1, "give-up")
    assert field(env.cpls[0], 175, 168) == 4
    await cycles(env, 100)
    ab = [x for x in env.headers if x["type"] == 4]
    assert len(ab) == 1 and ab[0]["code"] == 1 and ab[0]["attempt"] == 0 and ab[0]["echo_inc"] == 0, ab
    await env.wait_idle()
    assert int(dut.live_count.value) == 0


@cocotb.test()
async def test_unknown_answer_echo(dut):
    env = await directed_env(dut, probe_timeout=40)
    env.post(0xF300000, 20000, 9, 1)
    await wait_for(env, lambda: len(new_data(env)) == 2, "unscheduled packets")
    h = new_data(env)[0]
    stale = h["handle"] ^ (1 << 10)
    unknown_slot = (h["handle"] & 0x3FF) ^ 0x155
    env.pctl_q.append(make_pctl(2, 0, 9, 0x301, h["msn"], stale, offset=20000, msg_len=20000))
    env.pctl_q.append(make_pctl(3, 0, 9, 0x302, 77, unknown_slot, offset=0, length=4096, msg_len=8000))
    env.pctl_q.append(make_pctl(2, 0, 9, 0x303, h["msn"] ^ 1, h["handle"], offset=20000, msg_len=20000))
    await wait_for(env, lambda: len([x for x in env.headers if x["type"] == 4]) == 3, "three ACK UNKNOWN")
    acks = [x for x in env.headers if x["type"] == 4]
    for a, (inc, msn, handle, msg_len) in zip(acks, [(0x301, h["msn"], stale, 20000), (0x302, 77, unknown_slot, 8000),
                                                       (0x303, h["msn"] ^ 1, h["handle"], 20000)]):
        assert a["code"] == 2 and a["flags"] == 0 and a["prio"] == 7, a
        assert a["dst"] == 9 and a["dst_inc"] == inc and a["msn"] == msn and a["handle"] == handle, a
        assert a["msg_len"] == msg_len and a["attempt"] == 0, a
        # the answered GRANT or RESEND was addressed to the own incarnation
        assert a["echo_inc"] == OWN_INC, a
    assert env.dropped == 0
    env.pctl_q.append(pctl_for(h, 2, offset=20000, gprio=1))
    await wait_for(env, lambda: len(new_data(env)) == 5, "granted packets")
    env.pctl_q.append(pctl_for(h, 4, 0))
    await wait_for(env, lambda: len(env.cpls) == 1, "completion")
    other_echo_clear(env)
    check_tags(env)
    await env.wait_idle()


@cocotb.test()
async def test_srpt_preempted_by_stream(dut):
    env = Env(dut, seed=41, bp=0.0)
    await env.start()
    env.post(0x1000, 100, 1, 1)
    await env.wait_idle()

    # a 20-packet message decided alone, then a stream of 256-byte messages behind the stopped output
    env.hdr_hold = True
    large = 20 * MTU
    env.post(0x4000000, large, 1, 2)
    await cycles(env, 400)
    smalls = 60
    for i in range(smalls):
        env.post(0x8000000 + 0x1000 * i, 256, 1, 100 + i)
    await cycles(env, 1000)
    taken = len(env.msgs) - 2
    env.hdr_hold = False
    await env.wait_idle()
    check_traffic(env)

    # every smaller message taken before the release leaves before the large one goes on
    data = [h for h in env.headers if h["type"] == 1 and h["msg_len"] in (large, 256)]
    order = "".join("L" if h["msg_len"] == large else "s" for h in data)
    first_small = order.index("s")
    late = order[first_small:first_small + taken].count("L")
    dut._log.info("%d of %d commands taken with the output stopped, release order: %s", taken, smalls, order)
    assert taken == smalls, f"only {taken} of {smalls} commands taken while the output was stopped"
    assert late == 0, f"{late} packets of the large message left among the smaller ones: {order}"


@cocotb.test()
async def test_timer_share(dut):
    env = await directed_env(dut, bp=0.0, tick=8, probe_timeout=4, probe_limit=250)
    waiting = 48
    for i in range(waiting):
        env.post(0x1000000 * (i + 1), 100, 9, i + 1)
    await wait_for(env, lambda: len(new_data(env)) == waiting, "first packets")

    # peer control every cycle (ACK OK for slots that hold no message, dropped) while the
    # probe timers of the waiting messages keep expiring
    flood = 3000
    for i in range(flood):
        env.pctl_q.append(make_pctl(4, 0, 9, 0x300, i, 960 + i % 64))
    accepted = 0
    window = [None, None]
    for _ in range(4 * flood):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_pctl_valid.value):
            window[0] = window[0] or env.cycle
            window[1] = env.cycle
            accepted += int(dut.s_pctl_ready.value)
        elif not env.pctl_q:
            break
    assert not env.pctl_q, "watchdog: peer control not taken"
    await cycles(env, 40)

    # a probe leaves a few cycles after its expiry is admitted
    probes = len([h for h in env.headers if is_probe(h) and window[0] + 8 <= h["cycle"] < window[1] + 8])
    span = window[1] - window[0] + 1
    dut._log.info("%d cycles with control offered: %d control words and %d expiries admitted", span, accepted,
                  probes)
    # one expiry after every three control words, give or take the edges of the window
    assert abs(3 * probes - accepted) <= 36, f"{probes} expiries beside {accepted} control words, expected one in four"

    env.pctl_q.clear()
    for h in new_data(env):
        env.pctl_q.append(pctl_for(h, 4, inc=0x109))
    await env.wait_idle()
    assert len(env.cpls) == waiting


async def watch_give_back(env, seen):
    sched = env.dut.u_sched
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if str(sched.give_back_fire.value) == "1" and str(sched.ahead_valid_reg.value) == "111":
            seen.append(env.cycle)


@cocotb.test()
async def test_stop_with_three_taken_ahead(dut):
    env = Env(dut, seed=61, bp=0.0)
    await env.start()
    env.post(0x1000, 100, 1, 1)
    await env.wait_idle()
    seen = []
    cocotb.start_soon(watch_give_back(env, seen))

    # a heap of equal single-packet messages behind the stopped output
    env.hdr_hold = True
    for i in range(100):
        env.post(0x10000000 + 0x100000 * i, 4000, 1, 100 + i)
    await cycles(env, 400)

    # Open the output briefly and send two smaller messages just after it stops again, until a
    # current message is preempted twice with items taken ahead and the stop then hands an item
    # back with three in the queue. The state depends on exact cycles, so the scheduler's queue is
    # read here to show that it was reached.
    length = 3990
    attempt = 0
    for opening in range(2, 20):
        for delay in range(8):
            attempt += 1
            env.hdr_hold = False
            await cycles(env, opening)
            env.hdr_hold = True
            await cycles(env, delay)
            env.post(0x40000000 + 0x100000 * attempt, length, 1, 1000 + 2 * attempt)
            env.post(0x60000000 + 0x100000 * attempt, length - 5, 1, 1001 + 2 * attempt)
            length -= 10
            await cycles(env, 40)
            if seen:
                break
        if seen:
            break
    assert seen, "no item was handed back to the heap with three taken ahead"
    dut._log.info("handed back with three taken ahead at cycle %d, attempt %d", seen[0], attempt)

    # The stop lasts long enough for a message handed back more than once to fill the heap. The
    # heap then holds about 100 messages, far below the intake limit, so every command is taken.
    await cycles(env, 6000)
    late = [1000 - 100 * i for i in range(8)]
    taken_before = len(env.msgs)
    for i, late_length in enumerate(late):
        env.post(0x70000000 + 0x100000 * i, late_length, 1, 5000 + i)
    await wait_for(env, lambda: len(env.msgs) == taken_before + len(late), "intake with the output stopped", limit=400)
    await cycles(env, 400)

    env.hdr_hold = False
    await env.wait_idle()
    check_traffic(env)

    # every packet exactly once, apart from the first contact's restart under the peer's incarnation
    data = [h for h in env.headers if h["type"] == 1 and not is_probe(h)]
    packets = [(field(dsc, 63, 0), h["dst_inc"]) for h, dsc in zip(data, env.descs)]
    assert len(packets) == len(set(packets)), "a packet was sent twice"
    assert len([packet for packet in packets if packet[1] != 0]) == sum(-(-m["len"] // MTU) for m in env.msgs.values())

    # the late messages became sendable together and are smaller than all others
    order = [h["msg_len"] for h in data if h["msg_len"] in late]
    assert order == sorted(late), order
