import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from test_sender import MTU, Env, check_traffic, cycles, field, is_probe, make_pctl

UNSCHED_ALL = 1 << 20


class SrptReference:
    """Sender SRPT order with the transmit scheduler's allowance.

    A message is sendable from the cycle its notification is taken until the send that uses up its
    credit, which its send result reports, or its last packet. Its key is length - sent offset - 1
    with ties to the older arrival. While a message is sendable, every message whose key is larger
    when it sends may issue one packet at most.
    """

    def __init__(self):
        self.waiting = {}
        self.last_send = {}
        self.inversions = []
        self.worst_pair = 0
        self.worst_total = 0
        self.notes = 0

    def note(self, cycle, slot, key, arrival):
        assert slot not in self.waiting, f"slot {slot} notified while still sendable"
        self.notes += 1
        self.waiting[slot] = dict(key=key, arrival=arrival, since=cycle, overtaken=[])

    def send(self, cycle, slot, key, arrival):
        assert slot in self.waiting, f"slot {slot} sent without a notification"
        message = self.waiting[slot]
        assert message["key"] == key, f"slot {slot} sent with key {key}, expected {message['key']}"
        for other_slot, other in self.waiting.items():
            if other_slot != slot and other["since"] < cycle and (other["key"], other["arrival"]) < (key, arrival):
                other["overtaken"].append((cycle, slot, key))
        self.last_send[slot] = cycle
        if key < MTU:
            self.close(slot, cycle)
        else:
            message["key"] = key - MTU

    def result(self, cycle, slot, void, more):
        # a void send left nothing, and a send without more ends the sendable time at that send
        sent_at = self.last_send.get(slot)
        if void:
            for other in self.waiting.values():
                other["overtaken"] = [event for event in other["overtaken"] if event[:2] != (sent_at, slot)]
        if (void or not more) and slot in self.waiting:
            self.close(slot, sent_at if sent_at is not None and sent_at >= self.waiting[slot]["since"] else cycle)

    def close(self, slot, end):
        message = self.waiting.pop(slot)
        counts = {}
        for cycle, other, key in message["overtaken"]:
            if cycle > end:
                continue
            counts[other] = counts.get(other, 0) + 1
            if counts[other] == 2:
                self.inversions.append((cycle, other, key, slot, message["since"]))
        self.worst_pair = max([self.worst_pair] + list(counts.values()))
        self.worst_total = max(self.worst_total, sum(counts.values()))


async def watch_scheduler(env, reference):
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.rst.value):
            continue
        if int(dut.sres_valid.value) and int(dut.sres_ready.value):
            word = int(dut.sres_data.value)
            reference.result(env.cycle, field(word, 15, 6), field(word, 0, 0), field(word, 1, 1))
        if int(dut.note_valid.value) and int(dut.note_ready.value):
            item = int(dut.note_data.value)
            reference.note(env.cycle, field(item, 9, 0), field(item, 29, 10), field(item, 61, 30))
        if int(dut.sop_valid.value) and int(dut.sop_ready.value):
            item = int(dut.sop_data.value)
            reference.send(env.cycle, field(item, 9, 0), field(item, 29, 10), field(item, 61, 30))


def data_headers(env):
    return [h for h in env.headers if h["type"] == 1 and not is_probe(h)]


async def after_packets(env, count, lengths, limit=20000):
    for _ in range(limit):
        if len([h for h in data_headers(env) if h["msg_len"] in lengths]) >= count:
            return
        await RisingEdge(env.dut.clk)
    assert False, f"watchdog: {count} packets never sent"


def check_reference(dut, reference):
    dut._log.info("most packets of one larger message while a smaller one waited: %d, of all larger ones: %d",
                  reference.worst_pair, reference.worst_total)
    assert not reference.inversions, f"larger messages overtook a waiting smaller one: {reference.inversions[:8]}"
    assert not reference.waiting, f"messages never finished: {reference.waiting}"


@cocotb.test()
async def test_order_after_taken_ahead(dut):
    env = Env(dut, unsched=UNSCHED_ALL, seed=71, bp=0.0)
    await env.start()
    env.post(0x1000, 100, 1, 1)
    await env.wait_idle()
    reference = SrptReference()
    cocotb.start_soon(watch_scheduler(env, reference))

    # A, then B, S, C and S2 posted after 10, 20, 30 and 35 packets
    sizes = dict(A=200000, B=250000, S=3000, C=260000, S2=3000)
    lengths = set(sizes.values())
    env.post(0x10000000, sizes["A"], 1, 10)
    for count, name, cookie in ((10, "B", 11), (20, "S", 12), (30, "C", 13), (35, "S2", 14)):
        await after_packets(env, count, lengths)
        env.post(0x10000000 * (cookie - 9), sizes[name], 1, cookie)
    await env.wait_idle()
    check_traffic(env)

    # S and S2 have one length, and S takes its MSN first
    names = {}
    runs = []
    for h in data_headers(env):
        if h["msg_len"] not in lengths:
            continue
        if (h["msg_len"], h["msn"]) not in names:
            same = [name for name, length in sizes.items() if length == h["msg_len"] and name not in names.values()]
            names[(h["msg_len"], h["msn"])] = same[0]
        name = names[(h["msg_len"], h["msn"])]
        if runs and runs[-1][0] == name:
            runs[-1][1] += 1
        else:
            runs.append([name, 1])
    order = ", ".join(f"{name} x{count}" for name, count in runs)
    dut._log.info("packet order: %s", order)
    check_reference(dut, reference)

    # after S2, the rest of A, then B, then C
    tail = [name for name, _ in runs[[name for name, _ in runs].index("S2") + 1:]]
    assert tail == ["A", "B", "C"], order


async def random_order(dut, seed, burst):
    # the peer model leaves PROBEs unanswered, and a long message can wait long behind smaller ones
    env = Env(dut, unsched=UNSCHED_ALL, seed=seed, bp=0.3)
    env.probe_limit = 250
    await env.start()
    env.post(0x1000, 100, 1, 1)
    await env.wait_idle()
    reference = SrptReference()
    cocotb.start_soon(watch_scheduler(env, reference))

    # single-packet and long messages posted at random times while others are being sent, and
    # the header output stopped now and then so that sends stall and items go back to the heap
    rng = env.rng
    for i in range(240):
        if rng.random() < 0.6:
            length = rng.randrange(1, MTU + 1)
        else:
            length = rng.randrange(MTU + 1, 160000)
        env.post(0x100000 * (i + 1), length, 1, 100 + i)
        if i % burst:
            continue
        if rng.random() < 0.05:
            env.hdr_hold = True
            await cycles(env, rng.randrange(10, 300))
            env.hdr_hold = False
        await cycles(env, rng.choice((0, 1, 2, 5, 20, 60, 150)))
    await env.wait_idle()
    check_traffic(env)
    check_reference(dut, reference)


@cocotb.test()
async def test_order_random(dut):
    await random_order(dut, 73, 1)


# notifications back to back while the current message sends
@cocotb.test()
async def test_order_random_bursts(dut):
    await random_order(dut, 79, 12)


async def count_heap_ops(env, counts):
    sched = env.dut.u_sched
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if str(sched.heap_op_fire.value) == "1":
            counts[int(sched.heap_op_code.value)] = counts.get(int(sched.heap_op_code.value), 0) + 1


# a stream of single-packet messages, partly behind a stopped output, costs one heap operation each
@cocotb.test()
async def test_single_packet_heap_ops(dut):
    env = Env(dut, unsched=UNSCHED_ALL, seed=83, bp=0.0)
    await env.start()
    env.post(0x1000, 100, 1, 1)
    await env.wait_idle()
    reference = SrptReference()
    cocotb.start_soon(watch_scheduler(env, reference))
    counts = {}
    cocotb.start_soon(count_heap_ops(env, counts))

    messages = 600
    for i in range(messages):
        env.post(0x100000 + 256 * i, 256 - i % 200, 1, 100 + i)
        if i % 150 == 0:
            env.hdr_hold = not env.hdr_hold
    env.hdr_hold = False
    await env.wait_idle()
    check_traffic(env)
    check_reference(dut, reference)
    dut._log.info("heap operations by code for %d messages: %s", messages, counts)
    assert sum(counts.values()) <= messages, counts


class LateGrantEnv(Env):
    """A peer that grants each message in steps of GRANT_STEP bytes, each some time after the bytes
    granted before have arrived, so that messages become sendable again and again."""

    GRANT_STEP = 16384

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.late = []

    def on_header(self, h):
        if h["type"] != 1 or is_probe(h) or not self.auto_answer:
            return super().on_header(h)
        dst = h["dst"]
        inc = self.peer_inc.get(dst, 0x100 + dst)
        if h["dst_inc"] != inc:
            return super().on_header(h)
        key = (h["handle"], h["msn"], dst)
        st = self.rx.setdefault(key, dict(got=set(), granted=min(h["msg_len"], self.unsched), len=h["msg_len"]))
        st["got"].add(h["offset"])
        total = sum(min(MTU, st["len"] - o) for o in st["got"])
        if total == st["len"]:
            self.pctl_q.append(make_pctl(4, 0, dst, inc, h["msn"], h["handle"], msg_len=h["msg_len"]))
        elif total >= st["granted"] and st["granted"] < st["len"]:
            st["granted"] = min(st["len"], st["granted"] + self.GRANT_STEP)
            word = make_pctl(2, 0, dst, inc, h["msn"], h["handle"], offset=st["granted"], gprio=self.grant_prio,
                             msg_len=h["msg_len"])
            self.late.append((self.cycle + self.rng.randrange(0, 400), word))

    async def release_grants(self):
        while True:
            await RisingEdge(self.dut.clk)
            due = [entry for entry in self.late if entry[0] <= self.cycle]
            for entry in due:
                self.late.remove(entry)
                self.pctl_q.append(entry[1])


# messages limited by their grants become sendable again after every late GRANT
@cocotb.test()
async def test_order_late_grants(dut):
    env = LateGrantEnv(dut, unsched=8192, seed=89, bp=0.3)
    env.probe_limit = 250
    await env.start()
    cocotb.start_soon(env.release_grants())
    env.post(0x1000, 100, 1, 1)
    await env.wait_idle()
    reference = SrptReference()
    cocotb.start_soon(watch_scheduler(env, reference))

    rng = env.rng
    messages = 160
    for i in range(messages):
        length = rng.randrange(1, MTU + 1) if rng.random() < 0.4 else rng.randrange(MTU + 1, 120000)
        env.post(0x100000 * (i + 1), length, 1, 100 + i)
        await cycles(env, rng.choice((0, 1, 2, 5, 20, 60, 150)))
    for _ in range(400000):
        if not env.late and len(env.cpls) == messages + 1:
            break
        await RisingEdge(dut.clk)
    await env.wait_idle()
    check_traffic(env)
    dut._log.info("%d notifications for %d messages", reference.notes, messages)
    assert reference.notes > messages + 100, "too few messages became sendable again after a GRANT"
    check_reference(dut, reference)


# a smaller message beats the current one, and larger ones that are still smaller than the
# current message arrive right behind it and preempt in turn
@cocotb.test()
async def test_order_preempt_chain(dut):
    env = Env(dut, unsched=UNSCHED_ALL, seed=97, bp=0.0)
    await env.start()
    env.post(0x1000, 100, 1, 1)
    await env.wait_idle()
    reference = SrptReference()
    cocotb.start_soon(watch_scheduler(env, reference))

    large = 500000
    small = 10000
    chain = [400000 - 40000 * i for i in range(6)]
    env.post(0x10000000, large, 1, 10)
    await after_packets(env, 5, {large})
    env.post(0x20000000, small, 1, 11)
    for i, length in enumerate(chain):
        env.post(0x30000000 + 0x1000000 * i, length, 1, 12 + i)
    await env.wait_idle()
    check_traffic(env)
    check_reference(dut, reference)

    lengths = [h["msg_len"] for h in data_headers(env) if h["msg_len"] in chain + [small]]
    dut._log.info("first packets after the small one was posted: %s", lengths[:12])
    assert lengths[0] == small, f"{lengths.index(small)} packets of the later larger messages left first"
