import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from bln_fields import F
from classifier_model import *  # noqa: F401,F403
from classifier_model import ClassifierModel, Config, Hash, header_fields

OUTPUTS = {"iop": "IOP", "pctl": "PCTL", "creq": "CREQ", "rxd": "RXD", "cpl": "CPL"}
EVENTS = ["rx_header", "inc_mismatch", "stale_inc", "busy_sent", "ctrl_dropped", "data_dropped"]

# entries of the completion queue
CPL_DEPTH = 16
# cycles from a header's entry to the model's decision on it
DECIDE_DELAY = 2

# learned once per simulation, the hashes do not change with reset
HASHES = Hash()

# a drain that sees no transfer on any port for this long has stalled
STALL_CYCLES = 2000


def value_of(signal):
    try:
        return int(signal.value)
    except ValueError:
        return None


def single_data(word):
    h = header_fields(word)
    return h["type"] == DATA and h["offset"] == 0 and h["msg_len"] <= MTU


class TestFailure(Exception):
    pass


class InboundEmulator:
    """stands in for bln_inbound_state, releasing finished and aborted slots"""

    def __init__(self, bench):
        self.bench = bench
        self.slots = {}
        self.pending = []
        self.queue = collections.deque()
        self.auto = True
        self.delay = (0, 40)
        self.early_release = 0.0

    def reset(self):
        self.slots = {}
        self.pending = []
        self.queue.clear()

    def take(self, fields, entry):
        kind = fields["kind"]
        slot = entry.slot
        if kind == IOP_NEW:
            self.slots[slot] = dict(entry=entry, packets=set(), scheduled=False)
        record = self.slots.get(slot)
        if record is None:
            return
        if kind in (IOP_NEW, IOP_DATA) and fields["payload"]:
            record["packets"].add(fields["offset"] // MTU)
        finished = len(record["packets"]) == -(-entry.msg_len // MTU)
        aborted = kind in (IOP_PEER_ABORT, IOP_PEER_UNKNOWN)
        if self.auto and not record["scheduled"] and (finished or aborted):
            self.schedule(slot)

    def schedule(self, slot, delay=None):
        record = self.slots[slot]
        record["scheduled"] = True
        wait = delay if delay is not None else self.bench.rng.randint(*self.delay)
        self.pending.append((self.bench.cycle + wait, slot))

    def tick(self):
        if self.auto and self.early_release and self.slots and self.bench.rng.random() < self.early_release:
            slot = self.bench.rng.choice(list(self.slots))
            if not self.slots[slot]["scheduled"]:
                self.schedule(slot)
        keep = []
        for due, slot in self.pending:
            if slot not in self.slots:
                continue
            entry = self.slots[slot]["entry"]
            # a slot is released only after every lookup that hit it has reached this side
            if due <= self.bench.cycle and entry.seen_hits == entry.expected_hits:
                self.queue.append(entry)
                self.bench.model.finished.add((entry.src_id, entry.msn, entry.inc))
                del self.slots[slot]
            else:
                keep.append((due, slot))
        self.pending = keep

    def idle(self):
        return not self.pending and not self.queue

    def release(self, entry, delay=0):
        record = self.slots.setdefault(entry.slot, dict(entry=entry, packets=set(), scheduled=False))
        if not record["scheduled"]:
            self.schedule(entry.slot, delay)

    def word(self, entry):
        return (F("REL_SLOT").put(0, entry.slot) | F("REL_LOC").put(0, entry.loc) | F("REL_MSN").put(0, entry.msn))


class ClassifierBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        # probe priorities and attempts draw from their own generator, so the traffic draws stay as they were
        self.level_rng = random.Random(seed + 1)
        self.config = Config()
        self.model = ClassifierModel(self.config, HASHES)
        self.emulator = InboundEmulator(self)
        self.cycle = 0
        self.now = 0
        self.expected = {name: collections.deque() for name in OUTPUTS}
        self.ready_chance = {name: 0.7 for name in OUTPUTS}
        self.input_chance = 1.0
        self.inputs = collections.deque()
        # headers taken at the port and not yet into the pipeline, where a release may overtake them
        self.entering = collections.deque()
        self.sent = {}
        self.tag = 0
        self.errors = []
        self.events = {name: 0 for name in EVENTS}
        self.malformed_pulses = []
        self.malformed = [0] * MALF_N
        self.accepted = 0
        self.last_transfer = 0
        self.accept_cycles = []
        self.released_slots = []
        self.capture = None
        self.rel_word = None
        self.in_reset = False
        self.early_accept = []
        self.out_log = {name: [] for name in OUTPUTS}
        self.outcomes = {}
        self.previous_entry = None
        self.deciding = collections.deque()

    # set-up
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 1876, unit="ps").start())
        dut.rst.value = 1
        dut.s_axis_rx_hdr_tvalid.value = 0
        dut.s_axis_rx_hdr_tdata.value = 0
        dut.s_axis_rx_hdr_tuser.value = 0
        dut.s_rel_valid.value = 0
        dut.s_rel_data.value = 0
        for name in OUTPUTS:
            getattr(dut, f"m_{name}_ready").value = 0
        dut.now.value = 0
        self.apply_config()
        cocotb.start_soon(self.run())
        await self.reset()

    def apply_config(self):
        dut, config = self.dut, self.config
        dut.cfg_enable.value = config.enable
        dut.cfg_local_id.value = config.local_id
        dut.cfg_incarnation.value = config.incarnation
        dut.cfg_unsched_bytes.value = config.unsched_bytes
        dut.cfg_inbound_limit.value = config.inbound_limit
        dut.cfg_hole_timeout.value = config.hole_timeout

    def set_now(self, now):
        self.now = now & TIME_MASK
        self.dut.now.value = self.now

    async def reset(self, cycles=4):
        self.in_reset = True
        self.dut.rst.value = 1
        self.dut.s_axis_rx_hdr_tvalid.value = 0
        self.dut.s_rel_valid.value = 0
        self.rel_word = None
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.inputs.clear()
        self.entering.clear()
        self.previous_entry = None
        self.deciding.clear()
        self.emulator.reset()
        self.model.reset()
        for queue in self.expected.values():
            queue.clear()
        self.events = {name: 0 for name in EVENTS}
        self.malformed = [0] * MALF_N
        self.dut.rst.value = 0
        self.in_reset = False
        await self.wait_init()

    async def wait_init(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if value_of(self.dut.init_done) == 1:
                return
        raise TestFailure(f"init_done not seen within {limit} cycles of reset")

    # stimulus
    def send(self, word, tuser=0):
        self.tag += 1
        self.sent[self.tag] = (word, tuser)
        self.inputs.append((word, tuser, self.tag))
        return self.tag

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(self.errors[-1])

    def describe(self, tag):
        if tag not in self.sent:
            return f"header #{tag}"
        word, tuser = self.sent[tag]
        h = header_fields(word)
        short = {k: h[k] for k in ("type", "flag_receiver", "flag_probe", "src_id", "src_inc", "dst_inc", "msn",
                                   "msg_len", "offset", "length", "code")}
        return f"header #{tag} {short} payload {F('RX_TUSER_PAYLOAD').get(tuser)}"

    # checking
    def check(self, stream, word, model=None, expected_queue=None):
        model = model or self.model
        queue = expected_queue if expected_queue is not None else self.expected[stream]
        prefix = OUTPUTS[stream]
        if not queue:
            self.error(f"unexpected {stream} item {word:#x} {self.unpack_all(stream, word)}")
            return None
        item = queue.popleft()
        seen = {name: F(f"{prefix}_{name.upper()}").get(word) for name in item.fields}
        wrong = {name: (item.fields[name], seen[name]) for name in item.fields if item.fields[name] != seen[name]}
        if wrong:
            self.error(f"{stream} for {self.describe(item.tag)}: expected {item.fields}, "
                       f"wrong fields (expected, seen) {wrong}, after {model.last}")
            return item
        if stream == "creq" and item.fields["type"] == ACK and item.fields["code"] == ACK_OK:
            identity = (item.fields["dst_id"], item.fields["msn"], item.fields["dst_inc"])
            if identity not in model.finished:
                self.error(f"ACK OK for {self.describe(item.tag)}, a message neither delivered nor given up")
        if stream == "iop":
            slot = F("IOP_SLOT").get(word)
            loc = F("IOP_LOC").get(word)
            if item.new:
                problem = model.place_seen(item.entry, slot, loc)
                if problem:
                    self.error(f"NEW for {self.describe(item.tag)}: {problem}")
            else:
                item.entry.seen_hits += 1
                if (slot, loc) != (item.entry.slot, item.entry.loc):
                    self.error(f"iop for {self.describe(item.tag)} went to slot {slot} loc {loc:#x}, "
                               f"entry is slot {item.entry.slot} loc {item.entry.loc:#x}")
        return item

    def unpack_all(self, stream, word):
        prefix = OUTPUTS[stream] + "_"
        return {name[len(prefix):].lower(): field.get(word) for name, field in FIELDS.items()
                if name.startswith(prefix) and name != prefix + "W"}

    # one loop samples every handshake at the clock edge, then drives the next cycle
    async def run(self):
        dut = self.dut
        ev_signals = {name: getattr(dut, "ev_" + name) for name in EVENTS}
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            reset = self.in_reset or value_of(dut.rst) == 1
            init = value_of(dut.init_done) == 1
            hdr_fire = value_of(dut.s_axis_rx_hdr_tvalid) == 1 and value_of(dut.s_axis_rx_hdr_tready) == 1
            hdr_enter = value_of(dut.head_take) == 1
            if reset:
                self.entering.clear()
                self.deciding.clear()
                self.previous_entry = None
            rel_fire = value_of(dut.s_rel_valid) == 1 and value_of(dut.s_rel_ready) == 1
            fires = {}
            for name in OUTPUTS:
                if value_of(getattr(dut, f"m_{name}_valid")) == 1 and value_of(getattr(dut, f"m_{name}_ready")) == 1:
                    fires[name] = value_of(getattr(dut, f"m_{name}_data"))

            if hdr_fire or rel_fire or fires:
                self.last_transfer = self.cycle

            if not reset:
                if (hdr_fire or rel_fire) and not init:
                    self.error("a transfer was accepted before init_done")
                    self.early_accept.append(self.cycle)
                for name in EVENTS:
                    pulse = value_of(ev_signals[name])
                    if pulse is None:
                        self.error(f"ev_{name} unknown")
                    elif pulse:
                        self.events[name] += 1
                pulses = value_of(dut.ev_malformed)
                if pulses is None:
                    self.error("ev_malformed unknown")
                elif pulses:
                    self.malformed_pulses.append((self.cycle, pulses))
                    for bit in range(MALF_N):
                        if pulses >> bit & 1:
                            self.malformed[bit] += 1

                # pops of this cycle are left for later, as the completion room of the design leaves them
                while self.deciding and self.deciding[0][0] <= self.cycle:
                    self.decide(*self.deciding.popleft()[1:])

                if rel_fire:
                    word = value_of(dut.s_rel_data)
                    if self.capture is not None:
                        self.capture["events"].append(("rel", word, self.cycle))
                    else:
                        self.deciding.append((self.cycle + DECIDE_DELAY, "rel", self.cycle, word))
                    self.rel_word = None
                    self.released_slots.append(F("REL_SLOT").get(word))
                # The model takes releases and headers in the order they enter the pipeline, the order the design
                # decides in, two cycles late so that the completion pops up to the decision are known.
                if hdr_enter and self.entering:
                    word, tuser, tag, captured = self.entering.popleft()
                    if not captured:
                        self.deciding.append((self.cycle + DECIDE_DELAY, "hdr", self.cycle,
                                              (word, tuser, tag, self.now)))
                if hdr_fire:
                    word, tuser, tag = self.inputs.popleft()
                    self.accepted += 1
                    self.accept_cycles.append(self.cycle)
                    self.entering.append((word, tuser, tag, self.capture is not None))
                    if self.capture is not None:
                        self.capture["events"].append(("hdr", (word, tuser, tag, self.now), self.cycle))
                for name, word in fires.items():
                    self.out_log[name].append(word)
                    if self.capture is not None:
                        self.capture["out"][name].append(word)
                        continue
                    item = self.check(name, word)
                    if name == "iop" and item is not None and item.entry is not None and item.entry.slot is not None:
                        self.emulator.take(item.fields, item.entry)
                self.emulator.tick()

            # drive the next cycle
            if self.in_reset:
                continue
            if self.inputs and (hdr_fire or value_of(dut.s_axis_rx_hdr_tvalid) != 1):
                if self.rng.random() < self.input_chance:
                    word, tuser, _ = self.inputs[0]
                    dut.s_axis_rx_hdr_tdata.value = word
                    dut.s_axis_rx_hdr_tuser.value = tuser
                    dut.s_axis_rx_hdr_tvalid.value = 1
                else:
                    dut.s_axis_rx_hdr_tvalid.value = 0
            elif not self.inputs:
                dut.s_axis_rx_hdr_tvalid.value = 0
            if self.rel_word is None and self.emulator.queue:
                slot_entry = self.emulator.queue.popleft()
                self.rel_word = slot_entry
                dut.s_rel_data.value = self.emulator.word(slot_entry)
                dut.s_rel_valid.value = 1
            elif self.rel_word is None:
                dut.s_rel_valid.value = 0
            for name in OUTPUTS:
                getattr(dut, f"m_{name}_ready").value = int(self.rng.random() < self.ready_chance[name])

    def decide(self, kind, cycle, payload):
        self.model.cycle = cycle
        if kind == "rel":
            problem = self.model.release(F("REL_SLOT").get(payload), F("REL_LOC").get(payload),
                                         F("REL_MSN").get(payload))
            if problem:
                self.error(problem)
            return
        word, tuser, tag, now = payload
        previous, self.previous_entry = self.previous_entry, (cycle, word, tag)
        self.model.completion_room = self.completion_room(cycle, previous)
        for item in self.model.header(word, tuser, now, tag):
            self.expected[item.stream].append(item)
        self.outcomes[self.model.last] = self.outcomes.get(self.model.last, 0) + 1

    def completion_room(self, cycle, previous):
        """room for a completion of a header that entered in the given cycle, by the queue's room rule"""
        waiting = len(self.expected["cpl"])
        # a single-packet DATA that entered a cycle earlier books an entry whether or not it stores
        if previous is not None and previous[0] == cycle - 1 and single_data(previous[1]):
            stored = self.expected["cpl"] and self.expected["cpl"][-1].tag == previous[2]
            waiting += 0 if stored else 1
        return waiting < CPL_DEPTH

    # waiting
    def quiet(self):
        return (not self.inputs and not self.entering and not self.deciding
                and all(not queue for queue in self.expected.values())
                and self.emulator.idle() and self.rel_word is None)

    async def drain(self, limit=50000, settle=24):
        calm = 0
        start = self.cycle
        self.last_transfer = max(self.last_transfer, start)
        while True:
            await RisingEdge(self.dut.clk)
            busy = value_of(self.dut.busy)
            calm = calm + 1 if (self.quiet() and busy == 0) else 0
            # the first mismatch ends the drain, so a broken design fails in cycles, not minutes
            if calm >= settle or self.errors:
                break
            stalled = self.cycle - self.last_transfer > STALL_CYCLES
            if stalled or self.cycle - start > limit:
                left = {name: [self.describe(item.tag) + " " + str(item.fields) for item in list(queue)[:2]]
                        for name, queue in self.expected.items() if queue}
                reason = f"no transfer on any port for {STALL_CYCLES} cycles" if stalled else \
                    f"not drained within {limit} cycles"
                self.error(f"{reason} (busy {value_of(self.dut.busy)}), still expected {left}, "
                           f"inputs left {len(self.inputs)}, releases pending {len(self.emulator.pending)}")
                break
        self.compare_counts()
        self.raise_errors()

    def compare_counts(self):
        for name in EVENTS:
            if self.events[name] != self.model.events[name]:
                self.error(f"ev_{name} pulsed {self.events[name]} times, expected {self.model.events[name]}")
        if self.malformed != self.model.malformed:
            self.error(f"ev_malformed counts {self.malformed}, expected {self.model.malformed}")
        live = value_of(self.dut.live_count)
        if live != self.model.live():
            self.error(f"live_count {live}, expected {self.model.live()}")

    def raise_errors(self):
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
