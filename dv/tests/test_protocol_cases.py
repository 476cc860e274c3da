import collections
import json
import os
import pathlib
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.testbench import Testbench
from env.traffic import payload_for
from model import defs
from model.wire import Header, Packet

warnings.filterwarnings("ignore", category=DeprecationWarning)

CASES = pathlib.Path(__file__).resolve().parent / "cases"
F = defs.FIELDS
RESERVED_LOW = F["HDR_RSVD_LO"].low

# every case talks to its own block of endpoint ids, none of them a testbench peer, so the engine's answers
# stay in the transmit log and reach no model endpoint
FIRST_CASE_PEER = 100
PEERS_PER_CASE = 4
PEER_INCARNATION = 0x0300
HEADER_GAP = 24
WAIT_LIMIT = 60000
SETTLE_CYCLES = 400

RECEIVER_SENDS = {("GRANT", None), ("RESEND", None), ("RESEND", "UNSEEN"), ("RESEND", "LOST"), ("ACK", "OK"),
                  ("BUSY", "NO_ROOM"), ("BUSY", "WINDOW"), ("BUSY", "WAITING")}


def extra_field(header, name, value=None):
    # attempt and echo incarnation sit in the reserved bits of a header model that does not name them yet
    field = F["HDR_" + name.upper()]
    if value is None:
        if hasattr(header, name):
            return getattr(header, name)
        return field.get(header.reserved << RESERVED_LOW)
    if hasattr(header, name):
        setattr(header, name, value)
    else:
        header.reserved = field.put(header.reserved << RESERVED_LOW, value) >> RESERVED_LOW
    return value


def code_value(type_name, code_name):
    if code_name is None:
        return 0
    return getattr(defs, f"{type_name}_{code_name}")


class Replay:
    def __init__(self, tb, case, number):
        self.tb = tb
        self.case = case
        self.name = case["name"]
        self.engine_receives = case.get("engine", "receiver") == "receiver"
        self.first_peer = FIRST_CASE_PEER + PEERS_PER_CASE * number
        self.first_log = len(tb.tx.log)
        self.first_delivery = len(tb.rx.delivered)
        self.first_completion = len(tb.host.completions)
        self.posted = {}
        self.lengths = {}
        self.waited = 0
        self.errors = []

    # values named in a case

    def peer(self, offset):
        return self.first_peer + offset

    def incarnation(self, value):
        if value == "engine":
            return self.tb.incarnation
        return 0 if value == 0 else PEER_INCARNATION + value

    def sent(self):
        return [(cycle, h) for cycle, h in self.tb.tx.log[self.first_log:]
                if self.first_peer <= h.dst_id < self.first_peer + PEERS_PER_CASE]

    def latest_data(self, message):
        length = self.lengths[message]
        for _, header in reversed(self.sent()):
            if header.type == defs.DATA and header.msg_len == length:
                return header
        raise AssertionError(f"the engine sent no DATA of message {message} yet")

    def matches(self, header, pattern):
        for key, wanted in pattern.items():
            if key == "type":
                ok = defs.TYPE_NAMES.get(header.type) == wanted
            elif key == "code":
                ok = header.code == code_value(defs.TYPE_NAMES.get(header.type), wanted)
            elif key == "message":
                ok = header.msg_len == self.lengths[wanted]
            elif key == "to":
                ok = header.dst_id == self.peer(wanted)
            elif key in ("dst_inc", "echo_inc"):
                value = header.dst_inc if key == "dst_inc" else extra_field(header, key)
                ok = value == self.incarnation(wanted)
            elif key == "attempt":
                ok = extra_field(header, "attempt") == wanted
            else:
                ok = getattr(header, key) == wanted
            if not ok:
                return False
        return True

    def describe(self, header):
        return f"{header.describe()} attempt {extra_field(header, 'attempt')} echo {extra_field(header, 'echo_inc')}"

    # packets into the engine

    def header(self, entry):
        type_name = entry["type"]
        code_name = entry.get("code")
        from_receiver = (type_name, code_name) in RECEIVER_SENDS
        if type_name == "ACK" and code_name in ("ABORTED", "UNKNOWN"):
            from_receiver = not self.engine_receives
        header = Header(
            type=getattr(defs, type_name),
            priority=entry.get("priority", 7),
            grant_priority=entry.get("grant_priority", 0),
            receiver=entry.get("receiver", int(from_receiver)),
            probe=int(entry.get("probe", 0)),
            src_id=self.peer(entry.get("src", 0)),
            dst_id=self.tb.local_id,
            src_inc=self.incarnation(entry.get("src_inc", 1)),
            dst_inc=self.incarnation(entry.get("dst_inc", "engine")),
            code=code_value(type_name, code_name),
        )
        if "message" in entry:
            data = self.latest_data(entry["message"])
            header.msn = data.msn
            header.handle = data.handle
            header.msg_len = data.msg_len
            attempt = extra_field(data, "attempt") if entry.get("attempt") == "echo" else entry.get("attempt", 0)
        else:
            header.msn = entry["msn"]
            header.handle = entry.get("handle", 0x40 | entry["msn"] % 64)
            header.msg_len = entry["msg_len"]
            attempt = entry.get("attempt", 0)
        header.offset = entry.get("offset", 0)
        header.length = entry.get("length", 0)
        extra_field(header, "attempt", attempt if header.type in (defs.DATA, defs.BUSY, defs.RESEND) else 0)
        extra_field(header, "echo_inc", self.incarnation(entry["echo_inc"]) if "echo_inc" in entry else 0)
        payload = b""
        if header.type == defs.DATA and not header.probe:
            header.length = min(defs.MTU, header.msg_len - header.offset)
            payload = payload_for(header.src_id, header.msn, header.msg_len)[header.offset:][:header.length]
        return Packet(header, payload)

    async def accepted(self):
        rx = self.tb.rx
        while rx.queue or rx.offered is not None:
            await ClockCycles(self.tb.dut.clk, 1)

    async def wait_for(self, pattern, limit=WAIT_LIMIT):
        for _ in range(limit // 16):
            for index, (_, header) in enumerate(self.sent()):
                if index >= self.waited and self.matches(header, pattern):
                    self.waited = index + 1
                    return
            await ClockCycles(self.tb.dut.clk, 16)
        raise AssertionError(f"the engine sent nothing like {pattern} in {limit} cycles")

    async def step(self, step):
        tb = self.tb
        if "post" in step:
            self.lengths[step["post"]] = step["length"]
            self.posted[step["post"]] = tb.post_rtl(self.peer(step.get("to", 0)), step["length"])
        elif "wait" in step:
            await self.wait_for(step["wait"])
        elif "cycles" in step:
            await ClockCycles(tb.dut.clk, step["cycles"])
        elif "tx_ready" in step:
            tb.tx.hdr_ready.percent = step["tx_ready"]
        elif "burst" in step:
            # the receive neighbour offers one queued header a cycle
            for entry in step["burst"]:
                tb.rx.push(self.header(entry))
            await self.accepted()
            await ClockCycles(tb.dut.clk, HEADER_GAP)
        else:
            tb.rx.push(self.header(step))
            await self.accepted()
            await ClockCycles(tb.dut.clk, step.get("gap", HEADER_GAP))

    async def finish(self):
        tb = self.tb
        for _ in range(WAIT_LIMIT // 64):
            done = {c.cookie for c in tb.rtl_completions()}
            if all(cookie in done for cookie in self.posted.values()) and not tb.rx.outstanding:
                break
            await ClockCycles(tb.dut.clk, 64)
        await ClockCycles(tb.dut.clk, SETTLE_CYCLES)
        tb.host.take_completions()

    # outcome

    def check(self):
        expect = self.case["expect"]
        sent = [h for _, h in self.sent()]
        ignore = set(expect.get("ignore", []))

        if "answers" in expect:
            answers = [h for h in sent if h.receiver and defs.TYPE_NAMES.get(h.type) not in ignore]
            wanted = expect["answers"]
            if len(answers) != len(wanted) or not all(self.matches(h, p) for h, p in zip(answers, wanted)):
                self.errors.append(f"answers {[self.describe(h) for h in answers]}, expected {wanted}")
        for pattern in expect.get("sent", []):
            if not any(self.matches(h, pattern) for h in sent):
                self.errors.append(f"the engine sent nothing like {pattern}")
        for pattern in expect.get("never", []):
            for header in sent:
                if self.matches(header, pattern):
                    self.errors.append(f"the engine sent {self.describe(header)}, which matches {pattern}")
                    break
        for first, second in expect.get("before", []):
            one = next((i for i, h in enumerate(sent) if self.matches(h, first)), None)
            two = next((i for i, h in enumerate(sent) if self.matches(h, second)), None)
            if one is None or (two is not None and two < one):
                self.errors.append(f"{first} does not come before {second}")

        if "deliveries" in expect:
            delivered = collections.Counter(
                (src - self.first_peer, msn, len(payload))
                for src, msn, payload, _ in self.tb.rx.delivered[self.first_delivery:]
                if self.first_peer <= src < self.first_peer + PEERS_PER_CASE
            )
            wanted = collections.Counter((d.get("src", 0), d["msn"], d["length"]) for d in expect["deliveries"])
            if delivered != wanted:
                self.errors.append(f"deliveries (src, msn, length) {sorted(delivered.elements())}, "
                                   f"expected {sorted(wanted.elements())}")
            for src, msn, payload, _ in self.tb.rx.delivered[self.first_delivery:]:
                if self.first_peer <= src < self.first_peer + PEERS_PER_CASE:
                    if payload != payload_for(src, msn, len(payload)):
                        self.errors.append(f"delivery of {(src - self.first_peer, msn)} is not byte-exact")

        completions = self.tb.host.completions[self.first_completion:]
        for message, status in expect.get("completions", {}).items():
            seen = [defs.STATUS_NAMES.get(c.status, c.status) for c in completions
                    if c.kind == defs.CPL_KIND_TX and c.cookie == self.posted[message]]
            if seen != [status]:
                self.errors.append(f"message {message}: TX completions {seen}, expected [{status}]")
        if "rx_completions" in expect:
            seen = sorted((c.peer_id - self.first_peer, c.msn, defs.STATUS_NAMES.get(c.status, c.status))
                          for c in completions if c.kind == defs.CPL_KIND_RX
                          and self.first_peer <= c.peer_id < self.first_peer + PEERS_PER_CASE)
            wanted = sorted((d.get("src", 0), d["msn"], d["status"]) for d in expect["rx_completions"])
            if seen != wanted:
                self.errors.append(f"RX completions (src, msn, status) {seen}, expected {wanted}")
        return self.errors


async def replay_cases(dut, files, seed):
    # BLN_CASES=name,name replays only the named cases
    if os.environ.get("BLN_CASES"):
        files = [path for path in files if path.stem in os.environ["BLN_CASES"].split(",")]
    tb = Testbench(dut, seed=seed, peer_count=1, ready_percent=100, axi_ready_percent=100, delay=40, jitter=0,
                   watchdog_cycles=400000)
    await tb.start(enable=False)
    failed = []
    for number, path in enumerate(files):
        case = json.loads(path.read_text())
        case["name"] = path.stem
        # a fresh engine for every case, with the case's registers
        if number:
            await tb.reset_engine(restart=False)
        tb.tx.hdr_ready.percent = 100
        await tb.enable(case.get("registers"))
        tb.rx.shadow = None
        replay = Replay(tb, case, number)
        try:
            if "steps" not in case:
                raise AssertionError("no header list, so the case cannot be replayed")
            for step in case["steps"]:
                await replay.step(step)
            await replay.finish()
            errors = replay.check()
        except AssertionError as error:
            errors = [str(error)]
        errors = errors + list(tb.tx.errors) + tb.rx.errors_with_fields
        tb.tx.errors.clear()
        tb.rx.errors.clear()
        tb.rx.field_errors.clear()
        if errors:
            failed.append(case["name"])
            for error in errors[:10]:
                tb.log.error(f"{case['name']}: {error}")
            for cycle, header in replay.sent()[:40]:
                tb.log.info(f"{case['name']}: cycle {cycle} engine sent {replay.describe(header)}")
        else:
            tb.log.info(f"{case['name']}: pass ({case['title']})")
    tb.log.info(f"{len(files)} cases replayed, {len(files) - len(failed)} passed, failed: {failed}")
    assert files, "no case files"
    assert not failed, f"{len(failed)} of {len(files)} cases failed: {failed}"


# every counterexample of the protocol and pipeline models
@cocotb.test()
async def test_model_cases(dut):
    await replay_cases(dut, sorted(CASES.glob("pipeline_*.json")) + sorted(CASES.glob("protocol_*.json")), seed=2101)
