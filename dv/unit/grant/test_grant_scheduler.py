import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from grant_model import ACTIVE_ENTRIES, DATA, DONE, MTU, NEW, Answer, GrantReference, ModelMismatch

SLOTS = 1024
SLOT_W = 10
ARRIVAL_W = 32
LEN_W = 21
PRIO_W = 3
HEAP_CAPACITY = 2047

# event and operation words
GEV_KIND, GEV_SLOT, GEV_ARRIVAL = 0, 2, 12
GEV_LENGTH, GEV_RECEIVED, GEV_GRANT, GEV_MATCH = 44, 65, 86, 107
GOP_KIND, GOP_SLOT, GOP_ARRIVAL, GOP_GRANT, GOP_PRIO = 0, 2, 12, 44, 65
EVENT_CODE = {NEW: 1, DATA: 2, DONE: 3}
OP_GRANT, OP_PROMOTE_READ = 1, 2

QUEUE_LIMIT = 8

# no handshake on any port for this long is a stall
STALL_CYCLES = 5000


def field_of(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def event_word(kind, slot, arrival, length=0, received=0, grant=0, match=0):
    return (kind << GEV_KIND | slot << GEV_SLOT | arrival << GEV_ARRIVAL | length << GEV_LENGTH
            | received << GEV_RECEIVED | grant << GEV_GRANT | match << GEV_MATCH)


@dataclass
class Row:
    """Inbound row of one scheduled message as the testbench keeps it."""
    slot: int
    arrival: int
    length: int
    allowance: int
    received: int = 0
    grant: int = 0
    next_offset: int = 0
    live: bool = True
    issued: list = field(default_factory=list)

    def credit(self):
        return max(self.allowance, self.grant)


class GrantBench:
    def __init__(self, dut, seed, window=98304, quantum=16384, prio_split=4, unsched=98304,
                 ready_rate=0.5, answer_delay=(1, 6), first_arrival=0, budget=150_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.window = window
        self.quantum = quantum
        self.prio_split = prio_split
        self.unsched = unsched
        self.ready_rate = ready_rate
        self.answer_delay = answer_delay
        self.arrival = first_arrival
        self.budget = budget
        self.errors = []
        self.cycle = 0
        self.last_progress = 0
        self.reset_state()

    def reset_state(self):
        self.reference = GrantReference(self.window, self.quantum, self.prio_split)
        self.rows = {}
        self.messages = []
        self.free_slots = list(range(SLOTS))
        self.rng.shuffle(self.free_slots)
        self.queue = deque()
        self.consumed = deque()
        self.event_current = None
        self.event_fire = False
        self.answer_current = None
        self.answer_wait = 0
        self.answer_fire = False
        self.op_fire = False
        self.op_word = 0
        self.events_checked = 0
        self.grant_ops = []
        self.reads = 0
        self.completed = 0
        self.refused = 0
        self.room_low_seen = False
        self.max_heap_count = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # traffic, playing the classifier, the inbound rows and the senders

    def new_message(self, length, received=None):
        if not self.free_slots:
            return None
        slot = self.free_slots.pop()
        arrival = self.arrival
        self.arrival = (self.arrival + 1) % (1 << ARRIVAL_W)
        allowance = min(length, self.unsched)
        row = Row(slot, arrival, length, allowance)
        first = min(MTU, length) if received is None else received
        row.received = first
        row.next_offset = MTU if received is None else 0
        row.grant = allowance
        self.rows[slot] = row
        self.messages.append(row)
        self.queue.append((NEW, slot, arrival, length, row.received, allowance))
        return row

    def send_packet(self, row):
        size = min(MTU, row.length - row.next_offset)
        row.next_offset += size
        row.received += size
        if row.received == row.length:
            self.finish(row)
        else:
            self.queue.append((DATA, row.slot, row.arrival, 0, row.received, 0))

    def duplicate(self, row):
        self.queue.append((DATA, row.slot, row.arrival, 0, row.received, 0))

    def finish(self, row):
        row.live = False
        self.completed += 1
        del self.rows[row.slot]
        self.free_slots.insert(0, row.slot)
        self.queue.append((DONE, row.slot, row.arrival, 0, 0, 0))

    def sendable(self):
        return [row for row in self.rows.values() if row.next_offset < min(row.length, row.credit())]

    def random_length(self):
        pick = self.rng.random()
        if pick < 0.5:
            return self.unsched + self.rng.randint(1, 4 * MTU)
        if pick < 0.85:
            return self.unsched + self.rng.randint(1, 40 * MTU)
        return self.rng.randint(self.unsched + 1, 1 << 20)

    # the inbound side's answers

    def handle_op(self, word):
        kind = field_of(word, GOP_KIND, 2)
        slot = field_of(word, GOP_SLOT, SLOT_W)
        arrival = field_of(word, GOP_ARRIVAL, ARRIVAL_W)
        row = self.rows.get(slot)
        owned = row is not None and row.live and row.arrival == arrival
        if kind == OP_GRANT:
            offset = field_of(word, GOP_GRANT, LEN_W)
            priority = field_of(word, GOP_PRIO, PRIO_W)
            self.grant_ops.append((slot, arrival, offset, priority, self.cycle))
            record = self.find_message(slot, arrival)
            if record is None:
                self.error(f"grant for unknown slot {slot} arrival {arrival}")
                return
            if offset > record.length:
                self.error(f"grant {offset} past length {record.length} (slot {slot})")
            if offset % MTU and offset != record.length:
                self.error(f"grant {offset} neither a multiple of {MTU} nor the length {record.length}")
            if record.issued and offset < record.issued[-1]:
                self.error(f"grant for slot {slot} went back from {record.issued[-1]} to {offset}")
            record.issued.append(offset)
            if owned and offset > row.grant:
                row.grant = offset
        elif kind == OP_PROMOTE_READ:
            self.reads += 1
            if owned:
                answer = Answer(slot, arrival, True, row.length, row.received, row.grant)
            else:
                answer = Answer(slot, arrival, False, 0, 0, 0)
            self.reference.answers.append(answer)
            word = event_word(0, slot, arrival, answer.length, answer.received, answer.grant, int(answer.match))
            if self.answer_current is not None:
                self.error("a second promotion read before the first was answered")
            self.answer_current = word
            self.answer_wait = self.rng.randint(*self.answer_delay)
        else:
            self.error(f"unknown operation kind {kind}")

    def find_message(self, slot, arrival):
        row = self.rows.get(slot)
        if row is not None and row.arrival == arrival:
            return row
        for row in reversed(self.messages):
            if row.slot == slot and row.arrival == arrival:
                return row
        return None

    # checking

    def dut_active(self):
        dut = self.dut.u_active
        entries = []
        for index in range(ACTIVE_ENTRIES):
            if int(dut.active_valid_reg[index].value):
                entries.append((int(dut.active_slot_reg[index].value), int(dut.active_arrival_reg[index].value),
                                int(dut.active_length_reg[index].value),
                                int(dut.active_received_reg[index].value),
                                int(dut.active_grant_reg[index].value)))
        return entries

    def check_event(self):
        if not self.consumed:
            self.error("event_done without an event taken")
            return
        kind, slot, arrival, length, received, grant = self.consumed.popleft()
        try:
            self.reference.event(kind, slot, arrival, length, received, grant)
        except ModelMismatch as mismatch:
            self.error(f"event {kind} slot {slot}: {mismatch}")
            return
        self.events_checked += 1
        expected = self.reference.snapshot()
        seen = self.dut_active()
        if seen != expected:
            self.error(f"after event {self.events_checked} ({kind} slot {slot} arrival {arrival}) active set\n"
                       f"  design    {seen}\n  reference {expected}")

    def final_checks(self):
        for slot, arrival, offset, priority, cycle in self.grant_ops:
            decided = self.reference.decided.get((slot, arrival), set())
            if offset not in decided:
                self.error(f"grant {offset} for slot {slot} arrival {arrival} at cycle {cycle} was never "
                           f"decided by the reference (decided {sorted(decided)})")
            allowed = self.reference.priorities.get((slot, arrival), set())
            if priority not in allowed:
                self.error(f"grant priority {priority} for slot {slot} arrival {arrival} not among the "
                           f"rank priorities {sorted(allowed)}")
        if self.reference.answer_index != len(self.reference.answers):
            self.error(f"{len(self.reference.answers) - self.reference.answer_index} promotion reads "
                       "the reference did not ask for")
        for entry in self.reference.active:
            row = self.rows.get(entry.slot)
            if row is not None and row.arrival == entry.arrival and row.grant != entry.grant:
                self.error(f"active slot {entry.slot}: row grant {row.grant}, decided {entry.grant}")

    # clocking

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst.value = 1
        dut.cfg_grant_window.value = self.window
        dut.cfg_grant_quantum.value = self.quantum
        dut.cfg_prio_split.value = self.prio_split
        dut.s_gev_valid.value = 0
        dut.s_gev_data.value = 0
        dut.s_prom_valid.value = 0
        dut.s_prom_data.value = 0
        dut.m_gop_ready.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        await self.wait_init()

    async def wait_init(self):
        for _ in range(2000):
            await FallingEdge(self.dut.clk)
            if int(self.dut.init_done.value):
                return
        self.error("init_done never rose")

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst.value = 1
        dut.s_gev_valid.value = 0
        dut.s_prom_valid.value = 0
        dut.m_gop_ready.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.reset_state()
        dut.rst.value = 0
        await self.wait_init()

    def stall_report(self):
        return (f"{self.completed} messages done, {len(self.rows)} live, {len(self.queue)} events queued, "
                f"event offered {self.event_current is not None}, answer offered {self.answer_current is not None}, "
                f"state {int(self.dut.state_reg.value)}")

    async def tick(self, generate=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if self.event_fire or self.answer_fire or self.op_fire:
            self.last_progress = self.cycle
        if self.cycle - self.last_progress > STALL_CYCLES:
            raise AssertionError(f"cycle watchdog: no handshake for {STALL_CYCLES} cycles at cycle {self.cycle}, "
                                 + self.stall_report())
        if self.cycle > self.budget:
            raise AssertionError(f"cycle watchdog: test past its budget of {self.budget} cycles, "
                                 + self.stall_report())

        # transfers of the rising edge just past
        if self.event_fire:
            self.consumed.append(self.event_current)
            self.event_current = None
        if self.answer_fire:
            self.answer_current = None
        if self.op_fire:
            self.handle_op(self.op_word)

        if int(dut.event_done_reg.value):
            self.last_progress = self.cycle
            self.check_event()
        if self.errors:
            raise AssertionError("\n".join(self.errors))

        count = int(dut.u_heap.count.value)
        self.max_heap_count = max(self.max_heap_count, count)
        if not int(dut.sched_room.value):
            self.room_low_seen = True

        if generate is not None and len(self.queue) < QUEUE_LIMIT:
            generate(self)

        # drive
        if self.event_current is None and self.queue:
            self.event_current = self.queue.popleft()
        if self.event_current is not None:
            kind, slot, arrival, length, received, grant = self.event_current
            dut.s_gev_valid.value = 1
            dut.s_gev_data.value = event_word(EVENT_CODE[kind], slot, arrival, length, received, grant)
        else:
            dut.s_gev_valid.value = 0
        self.event_fire = self.event_current is not None and bool(int(dut.s_gev_ready.value))

        if self.answer_current is not None and self.answer_wait > 0:
            self.answer_wait -= 1
        offer = self.answer_current is not None and self.answer_wait == 0
        dut.s_prom_valid.value = int(offer)
        dut.s_prom_data.value = self.answer_current if offer else 0
        self.answer_fire = offer and bool(int(dut.s_prom_ready.value))

        ready = self.rng.random() < self.ready_rate
        dut.m_gop_ready.value = int(ready)
        self.op_fire = ready and bool(int(dut.m_gop_valid.value))
        self.op_word = int(dut.m_gop_data.value) if self.op_fire else 0

    def quiet(self):
        """Nothing left to take or send, although live messages may still wait in the heap."""
        dut = self.dut
        pending = any(int(dut.u_active.active_pending_reg[index].value) for index in range(ACTIVE_ENTRIES))
        return (not self.queue and self.event_current is None and not self.consumed
                and self.answer_current is None and int(dut.state_reg.value) == 0
                and int(dut.stage_reg.value) == 0 and not int(dut.m_gop_valid.value)
                and not int(dut.final_valid_reg.value) and not pending)

    async def run(self, generate, until):
        while not until(self):
            await self.tick(generate)

    async def drain(self):
        """Senders keep sending what they are granted until every message has finished."""
        await self.run(send_only, lambda bench: not bench.rows and bench.quiet())
        await self.expect_idle()

    async def expect_idle(self):
        for _ in range(50):
            await self.tick()
            if not int(self.dut.busy.value):
                return
        self.error(f"busy stays high with every message finished, heap count {int(self.dut.u_heap.count.value)}")

    def finish_test(self):
        self.final_checks()
        assert not self.errors, "\n".join(self.errors)


def send_only(bench):
    choices = bench.sendable()
    if choices:
        bench.send_packet(bench.rng.choice(choices))


def mixed_traffic(new_rate=0.25, abort_rate=0.01, duplicate_rate=0.03, live_limit=64):
    def generate(bench):
        rng = bench.rng
        pick = rng.random()
        if pick < new_rate and len(bench.rows) < live_limit and int(bench.dut.sched_room.value):
            bench.new_message(bench.random_length())
            return
        live = list(bench.rows.values())
        if live and pick < new_rate + abort_rate:
            bench.finish(rng.choice(live))
            return
        if live and pick < new_rate + abort_rate + duplicate_rate:
            bench.duplicate(rng.choice(live))
            return
        send_only(bench)
    return generate


@cocotb.test()
async def test_random_events(dut):
    bench = GrantBench(dut, seed=5, window=32768, quantum=8192, unsched=16384, ready_rate=0.5)
    await bench.start()
    total = 300

    def generate(bench):
        if bench.arrival < total:
            mixed_traffic(live_limit=48)(bench)
        else:
            send_only(bench)

    await bench.run(generate, lambda b: b.arrival >= total and not b.rows and b.quiet())
    await bench.expect_idle()
    bench.finish_test()
    dut._log.info(f"{bench.events_checked} events checked, {len(bench.grant_ops)} grants, "
                  f"{bench.reads} promotion reads")


@cocotb.test()
async def test_default_registers(dut):
    bench = GrantBench(dut, seed=9, ready_rate=0.7, answer_delay=(1, 3))
    await bench.start()
    total = 120

    def generate(bench):
        if bench.arrival < total:
            mixed_traffic(new_rate=0.2, live_limit=24)(bench)
        else:
            send_only(bench)

    await bench.run(generate, lambda b: b.arrival >= total and not b.rows and b.quiet())
    await bench.expect_idle()
    bench.finish_test()


@cocotb.test()
async def test_demotion_under_data(dut):
    bench = GrantBench(dut, seed=13, window=16384, quantum=4096, unsched=16384, ready_rate=0.3)
    await bench.start()

    # eight active messages, the largest with its allowance not yet received
    rows = [bench.new_message(16384 + 40 * MTU + 100 * index) for index in range(ACTIVE_ENTRIES)]
    await bench.run(None, lambda b: b.quiet())
    largest = rows[-1]

    # a smaller message demotes the largest while DATA for it stands right behind in the queue
    bench.new_message(16384 + 2 * MTU)
    bench.send_packet(largest)
    bench.send_packet(largest)
    bench.send_packet(largest)
    await bench.run(None, lambda b: b.quiet())
    if any(entry.slot == largest.slot for entry in bench.reference.active):
        bench.error("the demoted message is still active in the reference")
    await bench.drain()
    bench.finish_test()


@cocotb.test()
async def test_burst_of_1000(dut):
    bench = GrantBench(dut, seed=17, window=16384, quantum=8192, unsched=16384, ready_rate=0.2,
                       answer_delay=(2, 12), budget=400_000)
    await bench.start()
    total = 1000

    def generate(bench):
        if bench.arrival < total:
            bench.new_message(16384 + bench.rng.randint(1, 6 * MTU))
        else:
            send_only(bench)

    await bench.run(generate, lambda b: b.arrival >= total and not b.rows and b.quiet())
    await bench.expect_idle()
    bench.finish_test()
    dut._log.info(f"burst: {bench.completed} messages, {bench.events_checked} events, {bench.cycle} cycles")


@cocotb.test()
async def test_stale_entries_and_admission(dut):
    bench = GrantBench(dut, seed=19, window=16384, quantum=8192, unsched=16384, ready_rate=0.6,
                       budget=800_000)
    await bench.start()

    # every slot holds a scheduled message, eight active and the rest waiting
    for _ in range(SLOTS):
        bench.new_message(16384 + bench.rng.randint(2, 30) * MTU)
        while len(bench.queue) >= QUEUE_LIMIT:
            await bench.tick()
    await bench.run(None, lambda b: b.quiet())

    # every waiting message finishes, leaving stale heap entries
    active = {entry.slot for entry in bench.reference.active}
    waiting = [row for row in bench.rows.values() if row.slot not in active]
    bench.rng.shuffle(waiting)
    for row in waiting:
        bench.finish(row)
        while len(bench.queue) >= QUEUE_LIMIT:
            await bench.tick()
    await bench.run(None, lambda b: b.quiet())

    # new messages take the freed slots while admission allows
    offered = 0
    while offered < len(waiting):
        if int(dut.sched_room.value):
            bench.new_message(16384 + bench.rng.randint(2, 30) * MTU)
        else:
            bench.refused += 1
        offered += 1
        while len(bench.queue) >= QUEUE_LIMIT:
            await bench.tick()
        await bench.tick()
    await bench.run(None, lambda b: b.quiet())
    if not bench.room_low_seen or not bench.refused:
        bench.error(f"sched_room never refused a message, heap count reached {bench.max_heap_count}")
    if bench.max_heap_count > HEAP_CAPACITY - 2:
        bench.error(f"heap count reached {bench.max_heap_count}")

    await bench.drain()
    if int(dut.u_heap.count.value) != 0:
        bench.error(f"{int(dut.u_heap.count.value)} heap entries left after every message finished")
    bench.finish_test()
    dut._log.info(f"refused {bench.refused}, heap peak {bench.max_heap_count}, reads {bench.reads}")


@cocotb.test()
async def test_preempt_full_set(dut):
    bench = GrantBench(dut, seed=23, window=16384, quantum=8192, unsched=16384, ready_rate=0.5)
    await bench.start()

    for index in range(ACTIVE_ENTRIES + 6):
        bench.new_message(16384 + (20 + index) * MTU)
    await bench.run(None, lambda b: b.quiet())

    # smaller than every active one while the heap holds six
    bench.new_message(16384 + 3 * MTU)
    bench.new_message(16384 + 5 * MTU)
    await bench.run(None, lambda b: b.quiet())
    await bench.drain()
    bench.finish_test()


@cocotb.test()
async def test_equal_remaining(dut):
    bench = GrantBench(dut, seed=29, window=16384, quantum=8192, unsched=16384, ready_rate=0.5,
                       first_arrival=(1 << 32) - 6)
    await bench.start()

    # equal lengths, so ties go to the smaller arrival number, across the wrap as a plain compare
    for _ in range(ACTIVE_ENTRIES + 8):
        bench.new_message(16384 + 12 * MTU)
    await bench.run(None, lambda b: b.quiet())
    await bench.drain()
    bench.finish_test()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = GrantBench(dut, seed=31, window=16384, quantum=8192, unsched=16384, ready_rate=0.5)
    await bench.start()
    await bench.run(mixed_traffic(live_limit=40), lambda b: b.cycle > 3000)
    await bench.reset()
    total = bench.arrival + 80

    def generate(bench):
        if bench.arrival < total:
            mixed_traffic(live_limit=40)(bench)
        else:
            send_only(bench)

    await bench.run(generate, lambda b: b.arrival >= total and not b.rows and b.quiet())
    await bench.expect_idle()
    bench.finish_test()


# window and quantum pairs that once stopped grants (a quantum past the window, a window under one packet), then
# the largest values
STALLING_REGISTERS = [
    (8192, 16384, 8192, [40000]),
    (0, 16384, 8192, [40000, 3 * MTU + 1]),
    (0, 0, 16384, [70000]),
    (2048, 16384, 8192, [40000, 12 * MTU]),
    (6000, 16384, 8192, [60000, 38000]),
    (4096, (1 << 21) - 1, 4096, [9 * MTU + 7]),
    (12288, 12289, 8192, [80000]),
    ((1 << 21) - 1, (1 << 21) - 1, 8192, [1 << 20]),
]


@cocotb.test()
async def test_stalling_registers(dut):
    for seed, (window, quantum, unsched, lengths) in enumerate(STALLING_REGISTERS):
        bench = GrantBench(dut, seed=41 + seed, window=window, quantum=quantum, unsched=unsched, ready_rate=0.5,
                           budget=60_000)
        if seed == 0:
            await bench.start()
        else:
            dut.cfg_grant_window.value = window
            dut.cfg_grant_quantum.value = quantum
            await bench.reset()

        # the unscheduled part arrives in full before the senders wait for grants
        rows = [bench.new_message(length) for length in lengths]
        for row in rows:
            while row.next_offset < row.allowance:
                bench.send_packet(row)
        await bench.drain()
        bench.finish_test()
        for row in rows:
            if not row.issued or row.issued[-1] != row.length:
                bench.error(f"window {window} quantum {quantum}: message of {row.length} bytes granted "
                            f"{row.issued}")
        assert not bench.errors, "\n".join(bench.errors)
        dut._log.info(f"window {window} quantum {quantum}: {len(bench.grant_ops)} grants, {bench.cycle} cycles")


@cocotb.test()
async def test_quantum_past_window_random(dut):
    bench = GrantBench(dut, seed=53, window=6000, quantum=20000, unsched=8192, ready_rate=0.5, budget=300_000)
    await bench.start()
    total = 200

    def generate(bench):
        if bench.arrival < total:
            mixed_traffic(live_limit=32)(bench)
        else:
            send_only(bench)

    await bench.run(generate, lambda b: b.arrival >= total and not b.rows and b.quiet())
    await bench.expect_idle()
    bench.finish_test()
    dut._log.info(f"{bench.events_checked} events checked, {len(bench.grant_ops)} grants, {bench.cycle} cycles")


@cocotb.test()
async def test_registers_written_mid_message(dut):
    bench = GrantBench(dut, seed=61, ready_rate=0.5, unsched=16384)
    await bench.start()
    rows = [bench.new_message(length) for length in (300000, 200000, 150000)]

    # each write lands between two events of every live message, with the scheduler at rest
    for window, quantum in ((20000, 0), (0, 65536), (98304, 16384), (8192, 16384)):
        for _ in range(12):
            choices = bench.sendable()
            if choices:
                bench.send_packet(bench.rng.choice(choices))
        await bench.run(None, lambda b: b.quiet())
        dut.cfg_grant_window.value = window
        dut.cfg_grant_quantum.value = quantum
        bench.reference.window = window
        bench.reference.quantum = quantum
    await bench.drain()
    bench.finish_test()
    for row in rows:
        if not row.issued or row.issued[-1] != row.length:
            bench.error(f"message of {row.length} bytes granted {row.issued}")
    assert not bench.errors, "\n".join(bench.errors)
