from inbound_bench import Message
from inbound_model import MTU, SLOTS, code, get


class RandomTraffic:
    """Messages on free slots, packets in random order with duplicates, probes, NOT_SENT and aborts."""

    def __init__(self, bench, concurrency=4, slot_pool=None, same_rate=0.3, always_close=False, loss=0.0,
                 retransmit_delay=(60, 200), prio_rng=None):
        self.bench = bench
        self.rng = bench.rng
        self.concurrency = concurrency
        self.same_rate = same_rate
        self.always_close = always_close
        self.loss = loss
        self.retransmit_delay = retransmit_delay
        self.prio_rng = prio_rng
        self.pool = list(slot_pool) if slot_pool is not None else list(range(SLOTS))
        self.started = 0
        self.finished = 0
        self.stop = False
        self.reset()
        bench.listeners.append(self.observe)

    def reset(self):
        self.free = list(self.pool)
        self.rng.shuffle(self.free)
        self.live = []
        self.by_slot = {}
        self.by_msn = {}
        self.returning = []
        self.retransmits = []
        self.last = None

    def length(self):
        unsched = self.bench.cfg.unsched
        choice = self.rng.random()
        if choice < 0.4:
            return self.rng.randrange(MTU + 1, 6 * MTU)
        if choice < 0.8:
            return self.rng.randrange(max(MTU + 1, unsched - 3 * MTU), unsched + 3 * MTU)
        if choice < 0.95:
            return self.rng.randrange(unsched, 1 << 20)
        return 1 << 20

    def plan(self, message):
        rng = self.rng
        credit = min(message.length, self.bench.cfg.unsched)
        offsets = list(range(0, message.length, MTU))
        below = [offset for offset in offsets if offset < credit]
        above = [offset for offset in offsets if offset >= credit]
        rng.shuffle(below)
        plan = []
        for offset in below:
            if plan and rng.random() < self.loss:
                continue
            plan.append(("data", offset))
            roll = rng.random()
            if roll < 0.1:
                plan.append(("data", rng.choice(below)))
            elif roll < 0.18:
                plan.append(("probe", 0))
            elif roll < 0.22 and above:
                plan.append(("data", rng.choice(above)))
            elif roll < 0.25:
                plan.append(("not_sent", rng.choice(offsets)))
            elif roll < 0.27:
                plan.append(("handle", 0))
        if self.loss == 0.0:
            if rng.random() < 0.1:
                plan = plan[: rng.randrange(1, len(plan) + 1)]
                plan.append(("abort", 0))
            elif message.length > credit and (self.always_close or rng.random() < 0.6):
                plan.append(("probe", 0))
                plan.append(("abort", 0))
            for _ in range(rng.choice((0, 0, 1, 2))):
                plan.append(rng.choice((("data", rng.choice(offsets)), ("probe", 0))))
        return plan

    def start_message(self):
        slot = self.free.pop()
        message = Message(self.rng, slot, self.length())
        if self.prio_rng is not None:
            message.prio = self.prio_rng.randrange(8)
        message.plan = self.plan(message)
        self.live.append(message)
        self.by_slot[slot] = message
        self.by_msn[(message.src_id, message.msn)] = message
        self.started += 1

    def op_for(self, message, step, offset):
        if step == "data":
            prio = self.prio_rng.randrange(8) if self.prio_rng is not None else None
            return message.packet(offset, retransmit=self.rng.randrange(2), prio=prio)
        if not message.started:
            return message.packet(0)
        if step == "probe":
            return message.control("BLN_IOP_PROBE")
        if step == "not_sent":
            return message.not_sent(offset, min(MTU, message.length - offset), self.bench.cfg.unsched)
        return message.control(self.rng.choice(("BLN_IOP_PEER_ABORT", "BLN_IOP_PEER_UNKNOWN")))

    def __call__(self):
        bench = self.bench
        for item in list(self.returning):
            if item[0] <= bench.cycle:
                self.returning.remove(item)
                self.free.append(item[1])
        for item in list(self.retransmits):
            when, message, offset = item
            if when <= bench.cycle:
                self.retransmits.remove(item)
                if not message.released and self.rng.random() >= self.loss:
                    return message.packet(offset, retransmit=1)
        self.live = [message for message in self.live if message.plan and not message.released]
        while len(self.live) < self.concurrency and self.free and not self.stop:
            self.start_message()
        if not self.live:
            return None
        if self.last in self.live and self.rng.random() < self.same_rate:
            message = self.last
        else:
            message = self.rng.choice(self.live)
        self.last = message
        while message.plan:
            step, offset = message.plan.pop(0)
            if step == "handle":
                message.handle = (message.handle + (1 << 10)) & 0xFFFF
                continue
            if not message.plan:
                self.finished += 1
            return self.op_for(message, step, offset)
        self.finished += 1
        return None

    def observe(self, name, word):
        bench = self.bench
        if name == "rel":
            slot = get(word, "BLN_REL_SLOT")
            message = self.by_slot.pop(slot, None)
            if message is not None:
                message.released = True
            self.returning.append((bench.cycle + self.rng.randrange(0, 20), slot))
        elif name == "creq" and get(word, "BLN_CREQ_TYPE") == code("BLN_TYPE_RESEND") and self.loss > 0.0:
            message = self.by_msn.get((get(word, "BLN_CREQ_DST_ID"), get(word, "BLN_CREQ_MSN")))
            if message is None or message.released:
                return
            start = get(word, "BLN_CREQ_OFFSET")
            stop = start + get(word, "BLN_CREQ_LENGTH")
            when = bench.cycle + self.rng.randrange(*self.retransmit_delay)
            for offset in range(start, stop, MTU):
                self.retransmits.append((when, message, offset))
