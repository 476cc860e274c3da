import pathlib
import re

INCLUDE = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "include" / "bln_defs.vh"
MTU = 4096
SLOTS = 1024
TIME_MOD = 1 << 16

# pipeline kinds that the include file does not name
KIND_GRANT = 7
KIND_PROMOTE = 8
KIND_TIMER = 9

EV_PROMOTED, EV_NEW, EV_DATA, EV_DONE = range(4)

# queues whose entries an op holds only if one was free when it entered
ENTRY_QUEUES = ("rxd", "creq", "gev", "cpl")

# states that answer DATA and PROBE with an ACK: ABORTED as a tombstone, OK from delivery, peer abort or the end of
# the tombstone until the slot is taken again
ANSWERING = ("DONE", "ABORTED", "TOMBSTONE")
GEV = dict(kind=(0, 2), slot=(2, 10), arrival=(12, 32), length=(44, 21), received=(65, 21), grant=(86, 21),
           match=(107, 1))


def load_defs():
    defs = {}
    for line in INCLUDE.read_text().splitlines():
        match = re.match(r"\s*`define\s+(\w+)\s+(\S+)", line)
        if not match:
            continue
        name, value = match.groups()
        if re.fullmatch(r"\d+:\d+", value):
            high, low = value.split(":")
            defs[name] = ("range", int(high), int(low))
        elif re.fullmatch(r"\d+'d\d+", value):
            defs[name] = ("code", int(value.split("'d")[1]))
        elif re.fullmatch(r"\d+", value):
            defs[name] = ("int", int(value))
    return defs


D = load_defs()
DRAIN_TICKS = D["BLN_DRAIN_TICKS"][1]


def code(name):
    return D[name][1]


def _span(name):
    entry = D[name]
    if entry[0] == "range":
        return entry[1], entry[2]
    return entry[1], entry[1]


def put(word, name, value):
    high, low = _span(name)
    assert 0 <= value < (1 << (high - low + 1)), (name, value)
    return word | (value << low)


def get(word, name):
    high, low = _span(name)
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def event_word(kind, slot, arrival, length, received, grant, match=0):
    word = 0
    for name, value in (("kind", kind), ("slot", slot), ("arrival", arrival), ("length", length),
                        ("received", received), ("grant", grant), ("match", match)):
        low, width = GEV[name]
        word |= (value & ((1 << width) - 1)) << low
    return word


def event_field(word, name):
    low, width = GEV[name]
    return (word >> low) & ((1 << width) - 1)


def due(now, deadline):
    return (now - deadline) % TIME_MOD < TIME_MOD // 2


def defer_bound(cfg):
    # a deferral this old forces the pass
    return min(2 * cfg.resend_timeout, TIME_MOD // 2)


def packets(length):
    return (length + MTU - 1) // MTU


class Config:
    def __init__(self, unsched=98304, resend_timeout=20, resend_rounds=8, tombstone=150):
        self.unsched = unsched
        self.resend_timeout = resend_timeout
        self.resend_rounds = resend_rounds
        self.tombstone = tombstone


class Row:
    def __init__(self, op, cfg, arrival):
        self.state = "ACTIVE"
        self.src_id = op["src_id"]
        self.src_inc = op["src_inc"]
        self.msn = op["msn"]
        self.handle = op["handle"]
        self.length = op["msg_len"]
        self.loc = op["loc"]
        self.received = 0
        self.grant = min(op["msg_len"], cfg.unsched)
        self.grant_prio = 0
        self.prio = op["prio"]
        self.bitmap = 0
        self.scheduled = op["msg_len"] > cfg.unsched
        self.arrival = arrival
        self.armed = False
        self.deadline = 0
        self.rounds = 0
        self.cursor = 0
        self.deferred = False
        self.defer_start = 0

    def allowance(self, cfg):
        return min(self.length, cfg.unsched)

    def credit(self, cfg):
        return max(self.grant, self.allowance(cfg))

    def missing(self, cfg):
        return any(not self.bitmap >> index & 1 for index in range(packets(self.credit(cfg))))

    def gap_from(self, cfg, cursor):
        # first run of missing packets at or after the cursor, whole packets below the credit
        count = packets(self.credit(cfg))
        for index in range(cursor, count):
            if self.bitmap >> index & 1:
                continue
            end = index
            while end < count and not self.bitmap >> end & 1:
                end += 1
            return index * MTU, min(end * MTU, self.length), end
        return None

    def next_range(self, cfg, single=False):
        # the first gap at or after the end of the range the last pass asked for, else the first gap. a forced
        # pass takes the gap's first packet only and ends there
        gap = self.gap_from(cfg, self.cursor) or self.gap_from(cfg, 0)
        start, stop, self.cursor = gap
        if single:
            stop = min(start + MTU, self.length)
            self.cursor = start // MTU + 1
        return start, stop


def verdict_record(op, store):
    word = put(0, "BLN_RXD_KIND", code("BLN_RXD_STORE") if store else code("BLN_RXD_DROP"))
    word = put(word, "BLN_RXD_HANDLE", op["pkt_handle"])
    word = put(word, "BLN_RXD_SRC_ID", op["src_id"])
    word = put(word, "BLN_RXD_SRC_INC", op["src_inc"])
    word = put(word, "BLN_RXD_MSN", op["msn"])
    if store:
        word = put(word, "BLN_RXD_OFFSET", op["offset"])
        word = put(word, "BLN_RXD_LENGTH", op["payload"])
    return word


def end_record(row, status):
    word = put(0, "BLN_RXD_KIND", code("BLN_RXD_END"))
    word = put(word, "BLN_RXD_STATUS", status)
    word = put(word, "BLN_RXD_SRC_ID", row.src_id)
    word = put(word, "BLN_RXD_SRC_INC", row.src_inc)
    word = put(word, "BLN_RXD_MSN", row.msn)
    return put(word, "BLN_RXD_LENGTH", row.length)


def cpl_record(row, status):
    word = put(0, "BLN_CPL_MSN", row.msn)
    word = put(word, "BLN_CPL_PEER_ID", row.src_id)
    word = put(word, "BLN_CPL_MSG_LEN", row.length)
    word = put(word, "BLN_CPL_KIND", code("BLN_CPL_KIND_RX"))
    word = put(word, "BLN_CPL_STATUS", status)
    return put(word, "BLN_CPL_PEER_INC", row.src_inc)


def rel_record(slot, row):
    word = put(0, "BLN_REL_SLOT", slot)
    word = put(word, "BLN_REL_LOC", row.loc)
    return put(word, "BLN_REL_MSN", row.msn)


def creq_record(row, handle, kind, code_value=0, offset=0, length=0, grant_prio=0, urgent=0):
    word = put(0, "BLN_CREQ_TYPE", kind)
    word = put(word, "BLN_CREQ_FLAG_URGENT", urgent)
    word = put(word, "BLN_CREQ_CODE", code_value)
    word = put(word, "BLN_CREQ_PRIO", 7)
    word = put(word, "BLN_CREQ_GRANT_PRIO", grant_prio)
    word = put(word, "BLN_CREQ_FLAG_RECEIVER", 1)
    word = put(word, "BLN_CREQ_DST_ID", row.src_id)
    word = put(word, "BLN_CREQ_DST_INC", row.src_inc)
    word = put(word, "BLN_CREQ_MSN", row.msn)
    word = put(word, "BLN_CREQ_HANDLE", handle)
    word = put(word, "BLN_CREQ_MSG_LEN", row.length)
    word = put(word, "BLN_CREQ_OFFSET", offset)
    return put(word, "BLN_CREQ_LENGTH", length)


def tarm_record(slot, deadline):
    return (slot, deadline % TIME_MOD)


class Model:
    """Receive-side rules of one inbound state, applied in the order ops enter it."""

    STREAMS = ("rxd", "creq", "cpl", "rel", "tarm", "gev")

    def __init__(self, cfg):
        self.cfg = cfg
        self.rows = {}
        self.arrivals = 0
        self.drops = 0
        self.ctrl_drops = 0
        self.drained = 0xFF
        self.expected = {name: [] for name in self.STREAMS}
        self.answers = {name: 0 for name in ("RESEND", "GRANT", "REGRANT", "WAITING", "ACK", "ACK_ABORTED",
                                             "END_OK", "END_ABORT", "END_TIMEOUT", "DROP", "SCAN",
                                             "TOMBSTONE_FREED", "DEFERRED", "FORCED", "LAST_DROPPED",
                                             "ABORT_DROPPED", "ABORT_WAITING", "PASS_WAITING")}

    def reset(self):
        drained = self.drained
        self.__init__(self.cfg)
        self.drained = drained

    def outstanding(self):
        return sum(len(queue) for queue in self.expected.values())

    # helpers
    def _creq(self, row, handle, *args, **kwargs):
        self.expected["creq"].append(creq_record(row, handle, *args, **kwargs))

    def _event(self, slot, row, kind):
        if row.scheduled:
            self.expected["gev"].append(event_word(kind, slot, row.arrival, row.length, row.received, row.grant))

    def _arm_if_needed(self, slot, row, now):
        if row.state == "ACTIVE" and not row.armed and row.missing(self.cfg):
            row.armed = True
            row.deadline = (now + self.cfg.resend_timeout) % TIME_MOD
            self.expected["tarm"].append(tarm_record(slot, row.deadline))

    def _progress(self, row, now):
        row.rounds = 0
        row.deferred = False
        row.deadline = (now + self.cfg.resend_timeout) % TIME_MOD

    def _close(self, slot, row, status, release=True):
        self.expected["rxd"].append(end_record(row, status))
        self.expected["cpl"].append(cpl_record(row, status))
        if release:
            self.expected["rel"].append(rel_record(slot, row))
        name = {code("BLN_ST_OK"): "END_OK", code("BLN_ST_TIMEOUT"): "END_TIMEOUT"}.get(status, "END_ABORT")
        self.answers[name] += 1

    def _ack(self, row, handle, aborted):
        self._creq(row, handle, code("BLN_TYPE_ACK"), code("BLN_ACK_ABORTED") if aborted else code("BLN_ACK_OK"))
        self.answers["ACK_ABORTED" if aborted else "ACK"] += 1

    def apply(self, op, now, held=ENTRY_QUEUES):
        """Applies one op. `held` names the queues in which it found a free entry at admission. An op without a
        completion entry cannot end its message."""
        room = "cpl" in held
        kind = op["kind"]
        slot = op["slot"]
        cfg = self.cfg
        if kind == code("BLN_IOP_NEW"):
            self.rows[slot] = Row(op, cfg, self.arrivals)
            if self.rows[slot].scheduled:
                self.arrivals = (self.arrivals + 1) % (1 << 32)
        row = self.rows.get(slot)
        state = row.state if row else "IDLE"
        if kind in (code("BLN_IOP_NEW"), code("BLN_IOP_DATA")):
            self._packet(op, slot, row, state, now, room)
        elif kind == code("BLN_IOP_PROBE"):
            if state == "ACTIVE":
                # a PROBE restarts the rounds and leaves the time of the next pass
                row.handle = op["handle"]
                row.rounds = 0
                self.expected["creq"].append(self.probe_answer(row))
                self._arm_if_needed(slot, row, now)
            elif state in ANSWERING:
                self._ack(row, op["handle"], state == "TOMBSTONE")
        elif kind == code("BLN_IOP_NOT_SENT"):
            if state in ("DONE", "ABORTED"):
                self.ctrl_drops += 1
            if state == "ACTIVE":
                self._progress(row, now)
                # a range that ends past the allowance means a sender blocked for grants, which may have lost its
                # GRANT. The classifier marks it in the op
                if op["past_allowance"]:
                    self._creq(row, row.handle, code("BLN_TYPE_GRANT"), 0, row.grant, 0, row.grant_prio)
                    self.answers["REGRANT"] += 1
                self._arm_if_needed(slot, row, now)
        elif kind in (code("BLN_IOP_PEER_ABORT"), code("BLN_IOP_PEER_UNKNOWN")):
            if kind == code("BLN_IOP_PEER_UNKNOWN") and state in ("DONE", "ABORTED"):
                self.ctrl_drops += 1
            if state == "ACTIVE" and not room:
                # dropped as if lost, and counted
                self.ctrl_drops += 1
                self.answers["ABORT_DROPPED"] += 1
            elif state == "ACTIVE":
                self._close(slot, row, code("BLN_ST_PEER_ABORTED"))
                self._event(slot, row, EV_DONE)
                # until the release lands, the slot answers as the window will once it is gone
                row.state = "ABORTED"
        elif kind == KIND_TIMER:
            self.expire(slot, now, held)
        else:
            raise ValueError(kind)

    def _packet(self, op, slot, row, state, now, room=True):
        cfg = self.cfg
        if state != "ACTIVE":
            self.expected["rxd"].append(verdict_record(op, False))
            self.answers["DROP"] += 1
            if state in ANSWERING:
                self._ack(row, op["handle"], state == "TOMBSTONE")
            return
        index = op["offset"] // MTU
        row.handle = op["handle"]
        row.prio = min(row.prio, op["prio"])
        self._progress(row, now)
        # DATA_DROPPED counts packets already received and packets past the credit
        if row.bitmap >> index & 1:
            self.expected["rxd"].append(verdict_record(op, False))
            self.drops += 1
            self.answers["DROP"] += 1
        elif op["offset"] >= row.credit(cfg):
            self.expected["rxd"].append(verdict_record(op, False))
            self.drops += 1
            self.answers["DROP"] += 1
        elif row.received + op["payload"] == row.length and not room:
            # the last packet without a completion entry is dropped unrecorded, though it still counted as progress
            self.expected["rxd"].append(verdict_record(op, False))
            self.drops += 1
            self.answers["DROP"] += 1
            self.answers["LAST_DROPPED"] += 1
        else:
            row.bitmap |= 1 << index
            row.received += op["payload"]
            self.expected["rxd"].append(verdict_record(op, True))
            if row.received == row.length:
                self._close(slot, row, code("BLN_ST_OK"))
                self._ack(row, op["handle"], False)
                self._event(slot, row, EV_DONE)
                row.state = "DONE"
                return
        if op["kind"] == code("BLN_IOP_NEW"):
            self._event(slot, row, EV_NEW)
        else:
            self._event(slot, row, EV_DATA)
        self._arm_if_needed(slot, row, now)

    def grant(self, slot, arrival, offset, prio, now):
        row = self.rows.get(slot)
        if row is None or row.state != "ACTIVE" or not row.scheduled or row.arrival != arrival:
            return
        if offset <= row.grant:
            return
        row.grant = offset
        row.grant_prio = prio
        row.prio = min(row.prio, prio)
        self._creq(row, row.handle, code("BLN_TYPE_GRANT"), 0, offset, 0, prio)
        self._arm_if_needed(slot, row, now)

    def expire(self, slot, now, held=ENTRY_QUEUES):
        """Applies one timer expiry, which `held` names the queues with an entry for."""
        cfg = self.cfg
        row = self.rows.get(slot)
        if row is None or not row.armed or row.state not in ("ACTIVE", "TOMBSTONE"):
            return
        if not due(now, row.deadline):
            self.expected["tarm"].append(tarm_record(slot, row.deadline))
            return
        if row.state == "TOMBSTONE":
            # the MSN stays seen, so from here on the slot answers as the window will once it is gone
            row.armed = False
            row.state = "DONE"
            self.expected["rel"].append(rel_record(slot, row))
            self.answers["TOMBSTONE_FREED"] += 1
            return
        if not row.missing(cfg):
            row.armed = False
            return
        # a level still starved may hold the packets back, so the pass waits without counting a round, up to the
        # bound, past which it goes ahead for one packet
        starved = not self.drained >> row.prio & 1
        overdue = row.deferred and (now - row.defer_start) % TIME_MOD >= defer_bound(cfg)
        if starved and not overdue:
            if not row.deferred:
                row.deferred = True
                row.defer_start = now
            row.deadline = (now + DRAIN_TICKS) % TIME_MOD
            self.expected["tarm"].append(tarm_record(slot, row.deadline))
            self.answers["DEFERRED"] += 1
            return
        # a pass needs a control request, an abort its END, completion, ACK ABORTED and, for a scheduled message,
        # its event. Without one it tries again after DRAIN_TICKS and changes nothing else
        ending = row.rounds >= cfg.resend_rounds
        if ending:
            needed = {"rxd", "creq", "cpl"} | ({"gev"} if row.scheduled else set())
        else:
            needed = {"creq"}
        if not needed <= set(held):
            row.deadline = (now + DRAIN_TICKS) % TIME_MOD
            self.expected["tarm"].append(tarm_record(slot, row.deadline))
            self.answers["ABORT_WAITING" if ending else "PASS_WAITING"] += 1
            return
        row.deferred = False
        if starved:
            self.answers["FORCED"] += 1
        if row.rounds >= cfg.resend_rounds:
            self._close(slot, row, code("BLN_ST_TIMEOUT"), release=False)
            self._ack(row, row.handle, True)
            self._event(slot, row, EV_DONE)
            row.state = "TOMBSTONE"
            row.deadline = (now + cfg.tombstone) % TIME_MOD
            self.expected["tarm"].append(tarm_record(slot, row.deadline))
            return
        row.rounds += 1
        row.deadline = (now + cfg.resend_timeout) % TIME_MOD
        self.expected["tarm"].append(tarm_record(slot, row.deadline))
        self.answers["SCAN"] += 1
        start, stop = row.next_range(cfg, single=starved)
        self._creq(row, row.handle, code("BLN_TYPE_RESEND"), 0, start, stop - start, urgent=int(starved))
        self.answers["RESEND"] += 1

    def probe_answer(self, row):
        # a PROBE never gets a RESEND
        cfg = self.cfg
        if row.grant > row.allowance(cfg):
            self.answers["GRANT"] += 1
            return creq_record(row, row.handle, code("BLN_TYPE_GRANT"), 0, row.grant, 0, row.grant_prio)
        self.answers["WAITING"] += 1
        return creq_record(row, row.handle, code("BLN_TYPE_BUSY"), code("BLN_BUSY_WAITING"))

    def take_creq(self, word):
        queue = self.expected["creq"]
        if queue and queue[0] == word:
            queue.pop(0)
            return True
        return False
