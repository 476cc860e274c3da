import copy

from bln_fields import *  # noqa: F401,F403
from bln_fields import F

HDR_NAMES = [
    "version", "type", "prio", "flag_retransmit", "flag_probe", "flag_receiver", "flag_urgent", "flags_rsvd",
    "src_id", "dst_id", "src_inc", "dst_inc", "msn", "handle", "msg_len", "offset", "length", "code", "grant_prio",
    "attempt", "echo_inc",
]


def header_word(**fields):
    word = 0
    for name, value in fields.items():
        word = F("HDR_" + name.upper()).put(word, value)
    return word


def header_fields(word):
    return {name: F("HDR_" + name.upper()).get(word) for name in HDR_NAMES}


def rx_tuser(handle, payload):
    return F("RX_TUSER_HANDLE").put(0, handle) | F("RX_TUSER_PAYLOAD").put(0, payload)


def newer(a, b):
    return 1 <= ((a - b) & INC_MASK) < (1 << 15)


def receiver_flag_ok(kind, code, receiver):
    # sender-side packets carry RECEIVER clear, receiver-side packets carry it set
    if kind == DATA:
        return receiver == 0
    if kind in (GRANT, RESEND):
        return receiver == 1
    if kind == ACK:
        if code == ACK_OK:
            return receiver == 1
        return True
    if kind == BUSY:
        if code == BUSY_NOT_SENT:
            return receiver == 0
        return receiver == 1
    return True


def malformed_reason(h, payload, local_id):
    kind = h["type"]
    if h["version"] != VERSION:
        return "VERSION"
    if kind not in (DATA, GRANT, RESEND, ACK, BUSY):
        return "TYPE"
    if h["src_id"] >= N_EP or h["dst_id"] != local_id or h["src_inc"] == 0:
        return "ENDPOINT"
    msg_len = h["msg_len"]
    if msg_len == 0 or msg_len > MAX_MSG:
        return "MSG_LEN"
    probe, retransmit = h["flag_probe"], h["flag_retransmit"]
    if h["flags_rsvd"] or (kind != DATA and (probe or retransmit)) or (probe and retransmit):
        return "FLAGS"
    if h["flag_urgent"] and kind != RESEND:
        return "FLAGS"
    if not receiver_flag_ok(kind, h["code"], h["flag_receiver"]):
        return "FLAGS"
    code_limit = {DATA: 0, GRANT: 0, RESEND: RESEND_LOST, ACK: 2, BUSY: 3}[kind]
    if h["code"] > code_limit:
        return "CODE"
    offset, length = h["offset"], h["length"]
    if kind == DATA and (offset % MTU or offset >= msg_len):
        return "OFFSET"
    if kind == DATA and not probe:
        if length != min(MTU, msg_len - offset) or payload != length:
            return "PAYLOAD_LEN"
    elif kind == DATA:
        if length != 0 or payload != 0:
            return "PAYLOAD_LEN"
    elif payload != 0:
        return "PAYLOAD_LEN"
    if kind == GRANT and (offset == 0 or offset > msg_len or (offset % MTU and offset != msg_len)):
        return "GRANT"
    if kind == RESEND:
        end = offset + length
        if length == 0 or offset % MTU or end > msg_len or (end % MTU and end != msg_len):
            return "RANGE"
    return None


class Config:
    def __init__(self):
        self.enable = 1
        self.local_id = 5
        self.incarnation = 0x4321
        self.unsched_bytes = 98304
        self.inbound_limit = 1024
        self.hole_timeout = 256


# the window moves by whole words of this many MSNs
WORD = 64


class PeerRow:
    def __init__(self):
        self.inc = 0
        self.base = 0
        self.seen = set()
        self.hole = 0
        self.past = False

    def reset(self, inc, now):
        self.inc = inc
        self.base = 0
        self.seen = set()
        self.hole = now
        self.past = False

    def position(self, msn):
        delta = (msn - self.base) & MSN_MASK
        if delta < WINDOW:
            return "seen" if msn in self.seen else "unseen"
        if delta >= 1 << 31:
            return "behind"
        return "ahead"

    def in_base_word(self, msn):
        return (msn - self.base) & MSN_MASK < WORD

    def base_word(self):
        return [(self.base + i) & MSN_MASK for i in range(WORD)]

    def past_base_word(self, msn):
        return not self.in_base_word(msn) and self.position(msn) != "behind"

    def touch(self, msn, now):
        """hole clock of a DATA, PROBE or ACK ABORTED header, before its window position is used"""
        if self.in_base_word(msn) and msn not in self.seen:
            self.hole = now
        if self.past_base_word(msn) and not self.past:
            # MSNs are numbered in order, so every MSN of the base word has been sent
            self.past = True
            self.hole = now

    def hole_expired(self, now, timeout):
        # an age of 2^15 or more puts the hole time ahead of now in serial order, which counts as expired
        age = (now - self.hole) & TIME_MASK
        return self.past and (age >= timeout or age >= 1 << 15)

    def mark(self, msn, now):
        self.seen.add(msn)
        moved = False
        while all(m in self.seen for m in self.base_word()):
            self.seen.difference_update(self.base_word())
            self.base = (self.base + WORD) & MSN_MASK
            moved = True
        if moved:
            self.hole = now
            self.past = False

    def skip(self, now):
        """the hole rule gives up every unseen MSN of the base word, returns them"""
        given_up = [m for m in self.base_word() if m not in self.seen]
        self.seen.update(given_up)
        self.mark(self.base, now)
        return given_up

    def skip_and_touch(self, msn, now):
        """the hole rule, after which the header is classified once more"""
        given_up = self.skip(now)
        self.touch(msn, now)
        return given_up


class Entry:
    def __init__(self, key, msn, inc, src_id, msg_len):
        self.key = key
        self.msn = msn
        self.inc = inc
        self.src_id = src_id
        self.msg_len = msg_len
        self.bank = None
        self.index = None
        self.slot = None
        self.loc = None
        self.expected_hits = 0
        self.seen_hits = 0
        self.released = False


def reversed9(value):
    return int(f"{value & 0x1FF:09b}"[::-1], 2)


def rotated9(value, count):
    value &= 0x1FF
    return ((value << count) | (value >> (9 - count))) & 0x1FF


def specified_index(bank, key):
    """bucket index by the specification's bank table"""
    src, msn = key >> 10, key & 0x3FF
    if bank == 0:
        reversed_src = reversed9(src)
        return ((msn & 0x1FF) ^ rotated9(reversed_src, 1) ^ rotated9(reversed_src, 5) ^ (msn >> 9 & 1) << 7
                ^ (src >> 9 & 1) << 8)
    return reversed9(msn) ^ rotated9(src, 2) ^ rotated9(src, 6) ^ (msn >> 9 & 1) << 4 ^ (src >> 9 & 1)


class Hash:
    """bank hashes, affine (XOR folds), learned from the locations of NEW operations"""

    def __init__(self):
        self.offset = [None, None]
        self.columns = [[None] * KEY_W, [None] * KEY_W]
        self.seen = [{}, {}]

    def known(self, bank):
        return self.offset[bank] is not None and None not in self.columns[bank]

    def index(self, bank, key):
        if key in self.seen[bank]:
            return self.seen[bank][key]
        if not self.known(bank):
            return None
        value = self.offset[bank]
        for bit in range(KEY_W):
            if key >> bit & 1:
                value ^= self.columns[bank][bit]
        return value

    def learn(self, bank, key, index):
        self.seen[bank][key] = index
        if key == 0:
            self.offset[bank] = index
        if self.offset[bank] is not None:
            for bit in range(KEY_W):
                if 1 << bit in self.seen[bank]:
                    self.columns[bank][bit] = self.seen[bank][1 << bit] ^ self.offset[bank]

    def all_indices(self, bank):
        half = KEY_W // 2
        low = [self.index(bank, key) ^ self.offset[bank] for key in range(1 << half)]
        high = [self.index(bank, key << half) for key in range(1 << (KEY_W - half))]
        return [upper ^ lower for upper in high for lower in low]

    def table(self):
        if getattr(self, "cached", None) is None:
            both = {}
            for key, pair in enumerate(zip(self.all_indices(0), self.all_indices(1))):
                both.setdefault(pair, []).append(key)
            self.cached = both
        return self.cached


class Expected:
    """one expected output item and the header it belongs to"""

    def __init__(self, stream, fields, tag, entry=None, new=False):
        self.stream = stream
        self.fields = fields
        self.tag = tag
        self.entry = entry
        self.new = new


class ClassifierModel:
    def __init__(self, config, hashes):
        self.config = config
        self.hashes = hashes
        self.reset()

    def reset(self):
        self.peers = {}
        self.entries = []
        self.bucket_count = [[0] * BUCKETS, [0] * BUCKETS]
        self.cam_count = 0
        self.used_locs = {}
        self.live_slots = set()
        self.pending_new = 0
        self.events = {name: 0 for name in ("rx_header", "inc_mismatch", "stale_inc", "busy_sent", "ctrl_dropped",
                                            "data_dropped")}
        # set by the bench before each header, from the completion queue as its port shows it
        self.completion_room = True
        self.room_drops = set()
        self.malformed = [0] * MALF_N
        self.last = None
        self.cycle = 0
        self.release_log = []
        self.finished = set()
        self.now = 0

    def clone(self):
        hashes, self.hashes = self.hashes, None
        other = copy.deepcopy(self)
        self.hashes = hashes
        other.hashes = hashes
        return other

    def live(self):
        return len(self.entries)

    def peer(self, src_id):
        return self.peers.setdefault(src_id, PeerRow())

    def lookup(self, key, msn, inc):
        for entry in self.entries:
            if entry.key == key and entry.msn == msn and entry.inc == inc:
                return entry
        return None

    # outputs
    def creq(self, h, kind, code, receiver, offset=0, length=0, attempt=0, echo_inc=0):
        return Expected("creq", dict(
            type=kind, code=code, prio=CONTROL_PRIORITY, grant_prio=0, flag_probe=0, flag_receiver=receiver,
            dst_id=h["src_id"], dst_inc=h["src_inc"], msn=h["msn"], handle=h["handle"], msg_len=h["msg_len"],
            offset=offset, length=length, attempt=attempt, echo_inc=echo_inc), h["tag"])

    def refuse(self, h, code):
        # a refusal echoes the attempt of the header it refuses
        self.events["busy_sent"] += 1
        return self.creq(h, BUSY, code, 1, attempt=h["attempt"])

    def drop(self, h, payload, pkt_handle, malformed=False):
        if payload == 0:
            return []
        fields = dict(kind=RXD_DROP, handle=pkt_handle, src_inc=0)
        if not malformed:
            fields.update(src_id=h["src_id"], msn=h["msn"], src_inc=h["src_inc"])
        return [Expected("rxd", fields, h["tag"])]

    def skip(self, row, src, msn):
        for given_up in row.skip_and_touch(msn, self.now):
            self.finished.add((src, given_up, row.inc))

    def incarnation(self, row, inc):
        """the incarnation rule of DATA and of a sender's ACK ABORTED, False for a stale header"""
        if row.inc == 0 or newer(inc, row.inc):
            row.reset(inc, self.now)
        elif inc != row.inc:
            self.events["stale_inc"] += 1
            self.last = "stale source incarnation"
            return False
        return True

    def iop(self, h, kind, entry, payload, pkt_handle, new=False):
        fields = dict(kind=kind, src_id=h["src_id"], src_inc=h["src_inc"], msn=h["msn"], handle=h["handle"])
        if kind in (IOP_NEW, IOP_DATA, IOP_PROBE):
            fields.update(msg_len=h["msg_len"], offset=h["offset"] & ((1 << 21) - 1), payload=payload,
                          pkt_handle=pkt_handle, retransmit=h["flag_retransmit"])
        return Expected("iop", fields, h["tag"], entry=entry, new=new)

    # allocation decision at admission, location checked when the NEW is seen
    def place(self, key):
        index0 = self.hashes.index(0, key)
        index1 = self.hashes.index(1, key)
        if index0 is None:
            return ("learn", 0, None)
        if self.bucket_count[0][index0] < WAYS:
            return ("bank", 0, index0)
        if index1 is None:
            return ("learn", 1, None)
        if self.bucket_count[1][index1] < WAYS:
            return ("bank", 1, index1)
        if self.cam_count < CAM_ENTRIES:
            return ("cam", None, None)
        return None

    def room(self, key):
        if self.live() >= self.config.inbound_limit or self.live() >= N_SLOTS:
            return None
        return self.place(key)

    def header(self, word, tuser, now, tag):
        """expected outputs of one accepted header"""
        h = header_fields(word)
        h["tag"] = tag
        payload = F("RX_TUSER_PAYLOAD").get(tuser)
        pkt_handle = F("RX_TUSER_HANDLE").get(tuser)
        config = self.config
        self.events["rx_header"] += 1
        out = []
        self.last = None

        reason = malformed_reason(h, payload, config.local_id)
        if reason:
            self.malformed[MALF_INDEX[reason]] += 1
            self.last = "malformed " + reason
            return self.drop(h, payload, pkt_handle, malformed=True)

        kind, code, receiver = h["type"], h["code"], h["flag_receiver"]
        if h["dst_inc"] != config.incarnation:
            self.events["inc_mismatch"] += 1
            self.last = "dst incarnation mismatch"
            if kind == DATA:
                out.append(self.creq(h, ACK, ACK_UNKNOWN, 1))
                out += self.drop(h, payload, pkt_handle)
            elif kind in (GRANT, RESEND):
                out.append(self.creq(h, ACK, ACK_UNKNOWN, 0, echo_inc=h["dst_inc"]))
            return out

        if receiver:
            self.last = "to outbound table"
            return [Expected("pctl", dict(
                type=kind, code=code, grant_prio=h["grant_prio"], flag_urgent=h["flag_urgent"], src_id=h["src_id"],
                src_inc=h["src_inc"], msn=h["msn"], handle=h["handle"], offset=h["offset"] & ((1 << 21) - 1),
                length=h["length"] & ((1 << 21) - 1), attempt=h["attempt"] if kind in (BUSY, RESEND) else 0), tag)]

        src, msn, inc = h["src_id"], h["msn"], h["src_inc"]
        key = (src & (N_EP - 1)) << 10 | (msn & 0x3FF)
        self.now = now

        if kind == ACK and code == ACK_ABORTED:
            # the lookup names one message exactly, the incarnation rule only guards the window
            entry = self.lookup(key, msn, inc)
            if entry:
                entry.expected_hits += 1
                out.append(self.iop(h, IOP_PEER_ABORT, entry, payload, pkt_handle))
            self.finished.add((src, msn, inc))
            row = self.peer(src)
            if not self.incarnation(row, inc):
                self.last += ", abort " + ("hit" if entry else "miss")
                return out
            self.last = "sender abort " + ("hit" if entry else "miss")
            row.touch(msn, now)
            position = row.position(msn)
            if position == "ahead" and row.hole_expired(now, config.hole_timeout):
                self.skip(row, src, msn)
                position = row.position(msn)
                self.last += ", hole skipped"
            if position == "unseen":
                row.mark(msn, now)
            elif position == "ahead":
                self.last += ", out of window"
                if not entry:
                    self.events["ctrl_dropped"] += 1
            return out

        if kind in (ACK, BUSY):
            # a sender's unknown answer is looked up with the incarnation the message was numbered under
            lookup_inc = h["echo_inc"] if kind == ACK else inc
            entry = self.lookup(key, msn, lookup_inc)
            if entry:
                entry.expected_hits += 1
                op = IOP_PEER_UNKNOWN if kind == ACK else IOP_NOT_SENT
                out.append(self.iop(h, op, entry, payload, pkt_handle))
                self.last = "sender control hit"
            else:
                self.last = "sender control miss"
                self.events["ctrl_dropped"] += 1
            return out

        # DATA
        row = self.peer(src)
        if not self.incarnation(row, inc):
            return self.drop(h, payload, pkt_handle)

        row.touch(msn, now)
        probe = h["flag_probe"]
        single = h["offset"] == 0 and h["msg_len"] <= MTU
        if not single:
            entry = self.lookup(key, msn, inc)
            if entry:
                entry.expected_hits += 1
                self.last = "hit"
                return [self.iop(h, IOP_PROBE if probe else IOP_DATA, entry, payload, pkt_handle)]

        position = row.position(msn)
        if position == "ahead" and row.hole_expired(now, config.hole_timeout):
            self.skip(row, src, msn)
            position = row.position(msn)
            self.last = "hole skipped, "
        else:
            self.last = ""
        if position == "ahead":
            self.last += "out of window"
            return [self.refuse(h, BUSY_WINDOW)] + self.drop(h, payload, pkt_handle)
        if position == "behind":
            # the specification answers ACK OK behind the base whether or not the MSN was delivered
            self.finished.add((src, msn, inc))
        if position in ("seen", "behind"):
            self.last += position
            return [self.creq(h, ACK, ACK_OK, 1)] + self.drop(h, payload, pkt_handle)
        if probe:
            # the first packet, and a single-packet message whole. A PROBE at the level of the message's
            # unscheduled data gets LOST, any other UNSEEN
            self.last += "probe of unseen"
            length = h["msg_len"] if single else MTU
            code = RESEND_LOST if h["prio"] == h["grant_prio"] else RESEND_UNSEEN
            return [self.creq(h, RESEND, code, 1, 0, length, attempt=h["attempt"])]
        if single and not self.completion_room:
            # handled as if lost: no answer, the MSN stays unseen
            self.events["data_dropped"] += 1
            self.room_drops.add((src, msn, inc))
            self.last += "no completion room"
            return self.drop(h, payload, pkt_handle)
        if single:
            row.mark(msn, now)
            self.finished.add((src, msn, inc))
            self.last += "delivered"
            return [
                Expected("rxd", dict(kind=RXD_STORE_END, status=ST_OK, handle=pkt_handle, src_id=src, src_inc=inc,
                                     msn=msn, offset=0, length=h["msg_len"]), tag),
                Expected("cpl", dict(kind=CPL_KIND_RX, status=ST_OK, msn=msn, peer_id=src, msg_len=h["msg_len"],
                                     peer_inc=inc), tag),
                self.creq(h, ACK, ACK_OK, 1),
            ]
        where = self.room(key)
        if where is None:
            self.last += "no room"
            return [self.refuse(h, BUSY_NO_ROOM)] + self.drop(h, payload, pkt_handle)
        entry = Entry(key, msn, inc, src, h["msg_len"])
        entry.placement = where
        entry.admitted = self.cycle
        self.entries.append(entry)
        self.pending_new += 1
        if where[0] == "bank":
            self.bucket_count[where[1]][where[2]] += 1
        elif where[0] == "cam":
            self.cam_count += 1
        row.mark(msn, now)
        self.last += "allocated"
        return [self.iop(h, IOP_NEW, entry, payload, pkt_handle, new=True)]

    def place_seen(self, entry, slot, loc):
        """checks the slot and location of a NEW, returns an error text or None"""
        cam = F("LOC_CAM").get(loc)
        bank = F("LOC_BANK").get(loc)
        way = F("LOC_WAY").get(loc)
        index = F("LOC_INDEX").get(loc)
        kind, want_bank, want_index = entry.placement
        self.pending_new -= 1
        if slot in self.live_slots:
            return f"slot {slot} given out while still live"
        if slot >= N_SLOTS:
            return f"slot {slot} out of range"
        if cam:
            ident = ("cam", index)
            if index >= CAM_ENTRIES:
                return f"CAM location {index} out of range"
        else:
            ident = (bank, index, way)
        if ident in self.used_locs:
            return f"location {ident} already holds a live entry"
        if kind in ("bank", "cam") and not cam and (bank, index) != (want_bank, want_index):
            # a release accepted after this header may have overtaken it and freed a way it could take
            late = [ident for cycle, ident in self.release_log if cycle >= entry.admitted]
            if (bank, index) == (0, self.hashes.index(0, entry.key)) and any(i[:2] == (0, index) for i in late) or \
               (bank, index) == (1, self.hashes.index(1, entry.key)) and kind == "cam" and \
               any(i[:2] == (1, index) for i in late):
                if kind == "cam":
                    self.cam_count -= 1
                else:
                    self.bucket_count[want_bank][want_index] -= 1
                self.bucket_count[bank][index] += 1
                kind, want_bank, want_index = "bank", bank, index
                entry.placement = (kind, bank, index)
        if kind == "learn":
            if cam or bank != want_bank:
                return f"expected bank {want_bank} while learning its hash, got loc {loc:#x}"
            self.hashes.learn(bank, entry.key, index)
            self.bucket_count[bank][index] += 1
        elif kind == "bank":
            if cam or bank != want_bank or index != want_index:
                return f"expected bank {want_bank} bucket {want_index}, got cam {cam} bank {bank} index {index}"
        elif kind == "cam" and not cam:
            return f"expected the CAM (both buckets full), got bank {bank} index {index}"
        entry.slot = slot
        entry.loc = loc
        entry.ident = ident
        self.used_locs[ident] = entry
        self.live_slots.add(slot)
        return None

    def release(self, slot, loc, msn):
        entry = None
        for candidate in self.entries:
            if candidate.slot == slot and candidate.loc == loc:
                entry = candidate
        if entry is None:
            return f"release of slot {slot} loc {loc:#x} matches no live entry"
        self.entries.remove(entry)
        self.release_log.append((self.cycle, entry.ident))
        entry.released = True
        del self.used_locs[entry.ident]
        self.live_slots.discard(slot)
        if entry.ident[0] == "cam":
            self.cam_count -= 1
        else:
            self.bucket_count[entry.ident[0]][entry.ident[1]] -= 1
        return None

    def free_msn(self, src_id, low_bits, inc=None):
        """an unseen in-window MSN of the peer with these low ten bits, or None"""
        row = self.peer(src_id)
        base = row.base if (inc is None or row.inc == inc) else 0
        seen = row.seen if (inc is None or row.inc == inc) else set()
        first = (base & ~0x3FF) | low_bits
        for step in range(4):
            msn = (first + step * 1024) & MSN_MASK
            delta = (msn - base) & MSN_MASK
            if delta < WINDOW and msn not in seen and not self.lookup(src_id << 10 | low_bits, msn, inc):
                return msn
        return None
