import collections
from dataclasses import dataclass, field

from . import defs
from .checks import malformed_reason, serial_newer
from .config import GIVE_UP_CEILING, Config
from .grants import GrantScheduler
from .wire import Completion, Header, Packet

MTU = defs.MTU
MSN_MOD = 1 << defs.MSN_W
GEN_MOD = 1 << defs.GEN_W
CONTROL_PRIORITY = 7
ECHO_MSN_MASK = 0xFF
SLOT_BITS = defs.FIELDS["HDR_HANDLE_SLOT"].width
ATTEMPT_MOD = 1 << defs.value("ATTEMPT_W")
WORD_BITS = 64
PRIORITY_LEVELS = 8
DRAIN_TICKS = 4
# a repeated GRANT may read the grant offset from before a decision this many cycles old
REPEAT_SLACK_CYCLES = 256
TICK_MOD = 1 << 16
AGE_EXPIRED = 1 << 15
FORCED_PASS_LIMIT = 32768
URGENT_PRIORITY = 7
# a RESEND is served only below the sent offset at the end of the guard epoch before last
GUARD_LOG2 = defs.value("SEND_GUARD_LOG2")
EPOCH_MOD = TICK_MOD >> GUARD_LOG2


def packet_count(length):
    return (length + MTU - 1) // MTU


def make_handle(slot, generation):
    return (generation << SLOT_BITS) | slot


@dataclass
class Delivery:
    src_id: int
    src_inc: int
    msn: int
    payload: bytes
    time: int


@dataclass
class Verdict:
    kind: int
    status: int = 0
    src_id: int = 0
    src_inc: int = 0
    msn: int = 0
    offset: int = 0
    length: int = 0


# sender side


@dataclass
class OutboundMessage:
    slot: int
    generation: int
    cookie: int
    dst_id: int
    payload: bytes
    arrival: int
    address: int = 0
    msn: int = None
    msn_inc: int = 0
    sent: int = 0
    grant: int = 0
    grant_priority: int = 0
    backoff_until: int = None
    attempt: int = 0
    no_room_refusals: int = 0
    final: bool = False
    answer_tick: int = 0
    probe_due: int = None
    # PROBEs and retransmissions of the message still queued at its last probe expiry, whether that expiry found
    # one queued since the expiry before, and whether held packets put the give-up off since the last answer
    queued_at_expiry: list = field(default_factory=list)
    held: bool = False
    deferred: bool = False
    # the next PROBE goes in line with the unscheduled packets
    in_line: bool = False
    # sent offset in packets at the end of the two guard epochs before that of the last send
    newer_sent: int = 0
    older_sent: int = 0
    send_epoch: int = None

    @property
    def length(self):
        return len(self.payload)

    @property
    def handle(self):
        return make_handle(self.slot, self.generation)


@dataclass
class DestinationState:
    known_inc: int = 0
    next_msn: int = 0


# receiver side


# the base is always a multiple of WORD_BITS, and seen holds the in-window MSNs marked so far
@dataclass
class PeerRow:
    incarnation: int = 0
    base: int = 0
    seen: set = field(default_factory=set)
    hole_time: int = 0
    past: bool = False

    def distance(self, msn):
        return (msn - self.base) % MSN_MOD


@dataclass
class InboundMessage:
    slot: int
    src_id: int
    src_inc: int
    msn: int
    handle: int
    length: int
    grant: int
    buffer: bytearray
    received: int = 0
    bitmap: set = field(default_factory=set)
    arrival: int = None
    grant_priority: int = 0
    resend_due: int = 0
    resend_rounds: int = 0
    resend_cursor: int = 0
    deferred_since: int = None
    tombstone_until: int = None
    last_priority: int = 0
    previous_grant: int = 0
    previous_priority: int = 0
    decisions: list = field(default_factory=list)


class Endpoint:
    def __init__(self, endpoint_id, incarnation, config=None, name=None):
        self.endpoint_id = endpoint_id
        self.incarnation = incarnation
        self.config = config or Config()
        self.name = name or f"ep{endpoint_id}"
        self.now = 0

        self.counters = collections.Counter()
        self.malformed = [0] * defs.MALF_N
        self.completions = []
        self.deliveries = []
        self.verdicts = []
        self.sent_log = []

        # sender
        self.pending_commands = collections.deque()
        self.free_slots = collections.deque(range(defs.N_SLOTS))
        self.generations = [0] * defs.N_SLOTS
        self.outbound = {}
        self.destinations = collections.defaultdict(DestinationState)
        self.arrivals = 0
        self.resend_queue = collections.deque()
        self.control_queue = collections.deque()
        self.non_data_run = 0
        self.timer_tick = None

        # receiver
        self.peers = collections.defaultdict(PeerRow)
        self.inbound = {}
        self.free_inbound = collections.deque(range(defs.N_SLOTS))
        self.grants = GrantScheduler(lambda: self.config, self._send_grant)
        self.resend_log = []
        self.drain_stamps = [None] * (PRIORITY_LEVELS + 1)
        self.deferred_passes = 0
        self.forced_passes = 0
        # set by a replay of the engine, which may order a repeated GRANT before a decision in flight
        self.record_alternatives = False
        self.answer_alternatives = {}

    # time

    def ticks(self):
        return self.now // self.config.tick_cycles

    def _unsched(self, length):
        return min(length, self.config.unsched_bytes)

    # host side

    def post(self, dst_id, payload, cookie, address=0):
        self.pending_commands.append((dst_id, bytes(payload), cookie, address))
        self._admit_commands()

    def _admit_commands(self):
        while self.pending_commands and self.free_slots:
            dst_id, payload, cookie, address = self.pending_commands.popleft()
            if not 1 <= len(payload) <= defs.MAX_MSG_BYTES or dst_id >= defs.N_EP:
                self.counters["BAD_COMMAND"] += 1
                self._complete_tx(None, defs.ST_BAD_COMMAND, cookie=cookie)
                continue
            slot = self.free_slots.popleft()
            self.outbound[slot] = OutboundMessage(
                slot=slot,
                generation=self.generations[slot],
                cookie=cookie,
                dst_id=dst_id,
                payload=payload,
                arrival=self.arrivals,
                address=address,
            )
            self.arrivals += 1

    def _complete_tx(self, message, status, cookie=None, peer_inc=None):
        if message is None:
            self.completions.append(Completion(kind=defs.CPL_KIND_TX, status=status, cookie=cookie))
            return
        self.completions.append(
            Completion(
                kind=defs.CPL_KIND_TX,
                status=status,
                cookie=message.cookie,
                msn=message.msn or 0,
                peer_id=message.dst_id,
                length=message.length,
                peer_inc=message.msn_inc if peer_inc is None else peer_inc,
            )
        )
        self.counters["TX_COMPLETED"] += 1
        del self.outbound[message.slot]
        self.generations[message.slot] = (self.generations[message.slot] + 1) % GEN_MOD
        self.free_slots.append(message.slot)
        self._admit_commands()

    def idle(self):
        return not (self.outbound or self.pending_commands or self.inbound or self.control_queue or self.resend_queue)

    # output

    def _credit(self, message):
        return max(self._unsched(message.length), message.grant)

    def _sendable(self, message):
        if message.backoff_until is not None or message.final or self._past_limit(message):
            return False
        return message.sent < min(self._credit(message), message.length)

    def _pick_data(self):
        best = None
        for message in self.outbound.values():
            if not self._sendable(message):
                continue
            key = (message.length - message.sent - 1, message.arrival)
            if best is None or key < best[0]:
                best = (key, message)
        return best[1] if best else None

    def _data_priority(self, message, offset):
        if offset >= self._unsched(message.length):
            return message.grant_priority
        split = self.config.prio_split
        over = sum(1 for index in range(0, 7 - split) if message.length > self.config.cutoff[index])
        return max(split, 7 - over)

    def _data_header(self, message, offset, retransmit=False, probe=False, urgent=False):
        # every packet of a message carries the incarnation its MSN was assigned under. With the
        # current known incarnation instead, the rest of a message numbered before a first-contact
        # restart would be accepted under the new numbering and mixed with another message.
        if probe:
            priority = CONTROL_PRIORITY
        elif urgent:
            priority = URGENT_PRIORITY
        else:
            priority = self._data_priority(message, offset)
        return Header(
            type=defs.DATA,
            priority=priority,
            retransmit=int(retransmit),
            probe=int(probe),
            src_id=self.endpoint_id,
            dst_id=message.dst_id,
            src_inc=self.incarnation,
            dst_inc=message.msn_inc,
            msn=message.msn,
            handle=message.handle,
            msg_len=message.length,
            offset=offset,
            length=0 if probe else min(MTU, message.length - offset),
            grant_priority=self._data_priority(message, 0) if probe else 0,
            attempt=message.attempt,
        )

    def _send_new_data(self):
        message = self._pick_data()
        if message is None:
            return None
        if message.msn is None:
            destination = self.destinations[message.dst_id]
            message.msn = destination.next_msn
            message.msn_inc = destination.known_inc
            destination.next_msn = (destination.next_msn + 1) % MSN_MOD
            self._answered(message)
        offset = message.sent
        if offset == 0:
            # a PROBE in line leaves at least a PROBE_TIMEOUT after packet 0
            message.in_line = False
            message.deferred = False
        self._note_send(message)
        message.sent = min(message.length, offset + MTU)
        header = self._data_header(message, offset)
        return Packet(header, message.payload[offset : offset + header.length])

    def _epoch(self):
        return (self.ticks() % TICK_MOD) >> GUARD_LOG2

    def _note_send(self, message):
        # packet 0 counts as settled once sent, so the answer to a PROBE always gets it
        epoch = self._epoch()
        step = None if message.send_epoch is None else (epoch - message.send_epoch) % EPOCH_MOD
        if step == 0:
            message.older_sent = max(message.older_sent, 1)
            message.newer_sent = max(message.newer_sent, 1)
            return
        floor = max(message.sent // MTU, 1)
        message.older_sent = max(message.newer_sent, 1) if step == 1 else floor
        message.newer_sent = floor
        message.send_epoch = epoch

    def _settled(self, message):
        if message.send_epoch is None:
            return message.sent
        step = (self._epoch() - message.send_epoch) % EPOCH_MOD
        if step == 0:
            return min(message.older_sent * MTU, message.sent)
        if step == 1:
            return min(message.newer_sent * MTU, message.sent)
        return message.sent

    def _send_retransmit(self):
        while self.resend_queue:
            slot, generation, offset, urgent = self.resend_queue.popleft()
            message = self.outbound.get(slot)
            if message is None or message.generation != generation or message.msn is None or offset >= message.sent:
                continue
            if self._past_limit(message):
                continue
            self.counters["RETRANSMITTED"] += 1
            header = self._data_header(message, offset, retransmit=True, urgent=urgent)
            return Packet(header, message.payload[offset : offset + header.length])
        return None

    def poll(self, now):
        self.now = now
        self._run_timers()
        data_waiting = any(self._sendable(message) for message in self.outbound.values())
        packet = None
        if not (data_waiting and self.non_data_run >= self.config.data_gap):
            if self.control_queue:
                packet = Packet(self.control_queue.popleft())
            else:
                packet = self._send_retransmit()
            if packet is not None:
                self.non_data_run += 1
        if packet is None:
            packet = self._send_new_data()
            self.non_data_run = 0
            if packet is None and self.control_queue:
                packet = Packet(self.control_queue.popleft())
        if packet is not None:
            self.counters["TX_HEADERS"] += 1
            self.sent_log.append(packet.header)
        return packet

    def _control(self, **fields):
        header = Header(priority=CONTROL_PRIORITY, src_id=self.endpoint_id, src_inc=self.incarnation, **fields)
        self.control_queue.append(header)

    def _answer(self, request, packet_type, code, receiver, offset=0, length=0, dst_inc=None, grant_priority=0,
                attempt=0, echo_inc=0):
        self._control(
            grant_priority=grant_priority,
            attempt=attempt,
            echo_inc=echo_inc,
            type=packet_type,
            code=code,
            receiver=receiver,
            dst_id=request.src_id,
            dst_inc=request.src_inc if dst_inc is None else dst_inc,
            msn=request.msn,
            handle=request.handle,
            msg_len=request.msg_len,
            offset=offset,
            length=length,
        )
        if packet_type == defs.BUSY and receiver:
            self.counters["BUSY_SENT"] += 1

    # sender timers

    def _run_timers(self):
        now = self.ticks()
        if now == self.timer_tick:
            return
        self.timer_tick = now
        for message in list(self.inbound.values()):
            self._inbound_timer(message, now)
        for message in list(self.outbound.values()):
            if message.backoff_until is not None:
                if now < message.backoff_until:
                    continue
                message.backoff_until = None
                message.probe_due = now + self.config.probe_timeout
                # a message in the final state sends one PROBE after its backoff, and no DATA
                if message.final:
                    self._probe(message)
                continue
            if message.msn is None or message.probe_due is None or now < message.probe_due:
                continue
            message.probe_due = now + self.config.probe_timeout
            # a packet held in the endpoint's own queues since the previous expiry is no silence of the receiver,
            # so it puts a due give-up off by a give-up time once per answer
            queued = self._waiting_to_leave(message)
            held = any(packet is earlier for packet in queued for earlier in message.queued_at_expiry)
            held_before = message.held
            message.queued_at_expiry = queued
            message.held = held
            age = self._answer_age(message, now)
            if age >= self.config.give_up:
                if (held or held_before) and not message.deferred and age < self._limit_span(deferred=False):
                    message.deferred = True
                    message.answer_tick = (message.answer_tick + self.config.give_up) % TICK_MOD
                else:
                    self._abort_to_receiver(message)
                    self._complete_tx(message, defs.ST_TIMEOUT)
                    continue
            if not held:
                self._probe(message, in_line=message.in_line and message.sent > 0)
                message.in_line = False

    def _answer_age(self, message, now):
        return (now - message.answer_tick) % TICK_MOD

    def _limit_span(self, deferred):
        return self.config.give_up if deferred else min(2 * self.config.give_up, GIVE_UP_CEILING)

    def _past_limit(self, message):
        # the limit stands still while a backoff runs, because the answer tick then lies ahead of now
        if message.msn is None or message.backoff_until is not None:
            return False
        return self._answer_age(message, self.ticks()) >= self._limit_span(message.deferred)

    def _waiting_to_leave(self, message):
        queued = [entry for entry in self.resend_queue if entry[0] == message.slot and entry[1] == message.generation]
        return queued + [header for header in self.control_queue if header.type == defs.DATA and header.probe
                         and header.dst_id == message.dst_id and header.handle == message.handle
                         and header.msn == message.msn]

    def _probe(self, message, in_line=False):
        header = self._data_header(message, 0, probe=True)
        if in_line:
            header.priority = header.grant_priority
        self.control_queue.append(header)

    def _answered(self, message):
        # The probe timer stops during a backoff, and an answer taken before the backoff ends counts
        # from its end, so that the give-up never falls inside the backoff or soon after it.
        now = self.ticks()
        message.deferred = False
        if message.backoff_until is None:
            message.answer_tick = now % TICK_MOD
            message.probe_due = now + self.config.probe_timeout
        else:
            message.answer_tick = max(now, message.backoff_until) % TICK_MOD

    # receiver timers

    def _next_range(self, message):
        # the first missing packet at or after the end of the previous pass's range, else from offset 0
        credit = packet_count(max(message.grant, self._unsched(message.length)))
        missing = [index for index in range(credit) if index not in message.bitmap]
        if not missing:
            return None
        cursor = message.resend_cursor // MTU
        start = next((index for index in missing if index >= cursor), missing[0])
        end = start
        while end < credit and end not in message.bitmap:
            end += 1
        return start * MTU, min(end * MTU, message.length)

    def _drained(self, priority):
        # strict priority serves level q only while every level above it is empty, so a DATA arrival below p
        # shows that p was empty then. An arrival at p itself does not, because p may be served only part of
        # the time. With no DATA at all lately the downlink holds nothing.
        now = self.ticks()
        latest = self.drain_stamps[PRIORITY_LEVELS]
        if latest is None or now - latest >= DRAIN_TICKS:
            return True
        stamp = self.drain_stamps[priority]
        return stamp is not None and now - stamp < DRAIN_TICKS

    def _stamp_arrival(self, header):
        if header.type != defs.DATA or header.probe:
            return
        for level in range(header.priority + 1, PRIORITY_LEVELS):
            self.drain_stamps[level] = self.ticks()
        self.drain_stamps[PRIORITY_LEVELS] = self.ticks()

    def _inbound_timer(self, message, now):
        if message.tombstone_until is not None:
            if now >= message.tombstone_until:
                self._release(message)
            return
        span = self._next_range(message)
        if span is None or now < message.resend_due:
            return
        forced = False
        if not self._drained(message.last_priority):
            if message.deferred_since is None:
                message.deferred_since = now % TICK_MOD
            age = (now - message.deferred_since) % TICK_MOD
            forced = age >= min(2 * self.config.resend_timeout, FORCED_PASS_LIMIT)
            if not forced:
                # tried again without a round counted, since the missing packets may still sit in the downlink
                self.deferred_passes += 1
                message.resend_due = now + DRAIN_TICKS
                return
        message.deferred_since = None
        if message.resend_rounds >= self.config.resend_rounds:
            self._timeout_inbound(message, now)
            return
        start, stop = span
        # a forced pass asks for one packet, which the sender sends at priority 7 past a level never served
        if forced:
            stop = min(stop, start + MTU)
            self.forced_passes += 1
        message.resend_cursor = stop
        message.resend_rounds += 1
        message.resend_due = now + self.config.resend_timeout
        self.resend_log.append((self.now, message.src_id, message.msn, start, stop - start))
        self._to_sender(message, defs.RESEND, 0, offset=start, length=stop - start, urgent=int(forced))

    def _timeout_inbound(self, message, now):
        self._end(message, defs.ST_TIMEOUT)
        self.completions.append(
            Completion(
                kind=defs.CPL_KIND_RX,
                status=defs.ST_TIMEOUT,
                msn=message.msn,
                peer_id=message.src_id,
                length=message.length,
                peer_inc=message.src_inc,
            )
        )
        self._to_sender(message, defs.ACK, defs.ACK_ABORTED)
        if message.arrival is not None:
            self.grants.done(message)
        message.tombstone_until = now + self.config.tombstone

    def _abort_to_receiver(self, message):
        self._control(
            type=defs.ACK,
            code=defs.ACK_ABORTED,
            receiver=0,
            dst_id=message.dst_id,
            dst_inc=message.msn_inc,
            msn=message.msn,
            handle=message.handle,
            msg_len=message.length,
        )

    def _restart(self, message, backoff):
        message.sent = 0
        message.newer_sent = 0
        message.older_sent = 0
        message.grant = 0
        message.final = False
        message.deferred = False
        message.backoff_until = self.ticks() + self.config.backoff if backoff else None
        self.resend_queue = collections.deque(entry for entry in self.resend_queue if entry[0] != message.slot)

    # input

    def receive(self, packet, now):
        self.now = now
        header = packet.header
        self.counters["RX_HEADERS"] += 1
        self._stamp_arrival(header)

        reason = malformed_reason(header, len(packet.payload), self.endpoint_id)
        if reason is not None:
            self.malformed[defs.MALF_INDEX[reason]] += 1
            if packet.payload:
                self.verdicts.append(Verdict(defs.RXD_DROP))
            return

        if header.dst_inc != self.incarnation:
            self.counters["INC_MISMATCH"] += 1
            if header.type == defs.DATA:
                if packet.payload:
                    self._verdict(defs.RXD_DROP, header)
                self._answer(header, defs.ACK, defs.ACK_UNKNOWN, receiver=1)
            elif header.type in (defs.GRANT, defs.RESEND):
                self._answer(header, defs.ACK, defs.ACK_UNKNOWN, receiver=0, echo_inc=header.dst_inc)
            return

        if header.type == defs.DATA:
            self._receive_data(header, packet.payload)
        elif header.receiver:
            self._sender_control(header)
        else:
            self._receiver_control(header)

    def _verdict(self, kind, header, status=0):
        if kind == defs.RXD_STORE_END:
            verdict = Verdict(kind, status, header.src_id, header.src_inc, header.msn, 0, header.msg_len)
        elif kind == defs.RXD_STORE:
            verdict = Verdict(kind, status, header.src_id, header.src_inc, header.msn, header.offset, header.length)
        else:
            verdict = Verdict(kind, status, header.src_id, header.src_inc, header.msn)
        self.verdicts.append(verdict)

    def _end(self, message, status):
        self.verdicts.append(Verdict(defs.RXD_END, status, message.src_id, message.src_inc, message.msn, 0,
                                     message.length))

    # sender: control from receivers

    def _echo_match(self, header):
        message = self.outbound.get(header.handle_slot)
        if message is None or message.generation != header.handle_gen or message.msn is None:
            return None
        if (message.msn & ECHO_MSN_MASK) != (header.msn & ECHO_MSN_MASK):
            return None
        return message

    def _sender_control(self, header):
        message = self._echo_match(header)
        if message is None:
            if header.type in (defs.GRANT, defs.RESEND):
                self._answer(header, defs.ACK, defs.ACK_UNKNOWN, receiver=0, echo_inc=header.dst_inc)
            else:
                self.counters["CTRL_DROPPED"] += 1
            return

        if self._past_limit(message):
            # the receiver may have ended the message by now, so only an ACK that ends it is taken
            reset = message.msn_inc != 0 and serial_newer(header.src_inc, message.msn_inc)
            if not (header.type == defs.ACK and (header.code in (defs.ACK_OK, defs.ACK_ABORTED) or reset)):
                self.counters["CTRL_DROPPED"] += 1
                return

        refusal = header.type == defs.BUSY and header.code in (defs.BUSY_NO_ROOM, defs.BUSY_WINDOW)
        if refusal and (message.backoff_until is not None or header.attempt != message.attempt):
            # a refusal of an earlier attempt must not stop the restarted one
            self.counters["CTRL_DROPPED"] += 1
            return

        if header.type == defs.GRANT or header.type == defs.RESEND or refusal or (
                header.type == defs.BUSY and header.code == defs.BUSY_WAITING):
            self._answered(message)

        stateless = header.type == defs.RESEND and header.code in (defs.RESEND_UNSEEN, defs.RESEND_LOST)
        if message.final and stateless and header.attempt == message.attempt:
            # the stateless answer to the final PROBE, so the receiver never took the message
            self._abort_to_receiver(message)
            self._complete_tx(message, defs.ST_NO_ROOM)
            return
        if message.final and (header.type == defs.GRANT or (header.type == defs.BUSY and header.code == defs.BUSY_WAITING)):
            # The receiver holds the message after all, so it starts again and the refusal count stays. Inside
            # the final backoff the restart waits for the backoff to end.
            if message.backoff_until is None:
                self._restart(message, backoff=False)
            else:
                message.final = False

        if stateless:
            sending = header.attempt == message.attempt and message.backoff_until is None and not message.final
            if not sending:
                return
            if header.code == defs.RESEND_UNSEEN:
                # the PROBE may have passed the packets, so the next one goes in line with them
                message.in_line = True
                return
            # Packet 0 was lost and is served as any RESEND. The attempt advances, so the LOST answers of
            # other PROBEs in line still on their way are of an earlier attempt.
            message.attempt = message.attempt % (ATTEMPT_MOD - 1) + 1
            message.in_line = False

        if header.type == defs.ACK:
            if header.code == defs.ACK_OK:
                self._complete_tx(message, defs.ST_OK)
            elif header.code == defs.ACK_ABORTED:
                self._complete_tx(message, defs.ST_PEER_ABORTED)
            else:
                self._ack_unknown(message, header)
        elif refusal:
            # the attempt wraps to 1, because a receiver's own RESEND carries attempt 0
            message.attempt = message.attempt % (ATTEMPT_MOD - 1) + 1
            # a WINDOW refusal waits for the hole rule at the receiver, so only NO_ROOM counts toward the limit
            final = message.final
            if header.code == defs.BUSY_NO_ROOM:
                message.no_room_refusals = min(message.no_room_refusals + 1, self.config.busy_limit)
                final = final or message.no_room_refusals >= self.config.busy_limit
            self._restart(message, backoff=True)
            message.final = final
            message.probe_due = None
            self._answered(message)
        elif header.type == defs.GRANT:
            if header.offset > message.grant:
                message.grant = header.offset
            message.grant_priority = header.grant_priority
        elif header.type == defs.RESEND:
            # packets first sent within the guard time may still be on their way, so they are answered NOT_SENT
            end = header.offset + header.length
            settled = self._settled(message)
            for offset in range(header.offset, min(end, settled), MTU):
                self.resend_queue.append((message.slot, message.generation, offset, header.urgent))
            if end > settled:
                start = max(header.offset, settled)
                self._answer(
                    header,
                    defs.BUSY,
                    defs.BUSY_NOT_SENT,
                    receiver=0,
                    offset=start,
                    length=end - start,
                    dst_inc=message.msn_inc,
                )

    def _ack_unknown(self, message, header):
        destination = self.destinations[message.dst_id]
        answer_inc = header.src_inc
        if destination.known_inc == 0 or serial_newer(answer_inc, destination.known_inc):
            destination.known_inc = answer_inc
            destination.next_msn = 0
            self._answered(message)
        if message.msn_inc == 0:
            self._answered(message)
            message.msn = None
            message.probe_due = None
            message.send_epoch = None
            self._restart(message, backoff=False)
        elif serial_newer(answer_inc, message.msn_inc):
            self._complete_tx(message, defs.ST_PEER_RESET)
        else:
            # an answer to a packet sent before the current MSN was assigned
            self.counters["CTRL_DROPPED"] += 1

    # receiver: replay of an engine that had no room for the completion

    def ends_message(self, packet, now):
        """True if receive() would end a message with this header: a single-packet DATA stored, the last missing
        packet of a message, or a sender's ACK ABORTED or ACK UNKNOWN for a live message. Leaves no trace."""
        header = packet.header
        if malformed_reason(header, len(packet.payload), self.endpoint_id) is not None:
            return False
        if header.dst_inc != self.incarnation:
            return False
        if header.type != defs.DATA:
            if header.receiver or header.type != defs.ACK:
                return False
            incarnation = header.src_inc if header.code == defs.ACK_ABORTED else header.echo_inc
            message = self.inbound.get((header.src_id, header.msn, incarnation))
            return message is not None and message.tombstone_until is None
        if header.probe or not packet.payload:
            return False
        row = self.peers.get(header.src_id)
        if row is not None and row.incarnation != 0 and not serial_newer(header.src_inc, row.incarnation):
            if header.src_inc != row.incarnation:
                return False
        if header.offset != 0 or header.msg_len > MTU:
            message = self.inbound.get((header.src_id, header.msn, header.src_inc))
            if message is None or message.tombstone_until is not None:
                return False
            index = header.offset // MTU
            if index in message.bitmap or header.offset >= max(message.grant, self._unsched(message.length)):
                return False
            return message.received + len(packet.payload) == message.length
        saved = self.now
        self.now = now
        if row is None or row.incarnation == 0 or serial_newer(header.src_inc, row.incarnation):
            row = PeerRow(incarnation=header.src_inc, hole_time=self.ticks())
        else:
            row = PeerRow(row.incarnation, row.base, set(row.seen), row.hole_time, row.past)
        state = self._window(row, header.msn)
        self.now = saved
        return state == "unseen"

    def receive_without_room(self, packet, now):
        """The header as the engine handles it with no room for an RX completion: as if it had been lost, except
        that it is counted, a DATA of a live message still counts as progress, and a single-packet DATA still
        counts for the peer row and the hole rule, which see every arriving header."""
        self.now = now
        header = packet.header
        self.counters["RX_HEADERS"] += 1
        self._stamp_arrival(header)
        if header.type != defs.DATA:
            self.counters["CTRL_DROPPED"] += 1
            return
        self.counters["DATA_DROPPED"] += 1
        self._verdict(defs.RXD_DROP, header)
        message = self.inbound.get((header.src_id, header.msn, header.src_inc))
        if message is not None:
            self._progress(message)
            message.last_priority = min(message.last_priority, header.priority)
            return
        row = self._peer_row(header)
        if row is not None:
            self._window(row, header.msn)

    # receiver: peer window

    def _peer_row(self, header):
        # None for a header from an older incarnation of the peer
        row = self.peers[header.src_id]
        if row.incarnation == 0 or serial_newer(header.src_inc, row.incarnation):
            self.peers[header.src_id] = row = PeerRow(incarnation=header.src_inc, hole_time=self.ticks())
        elif header.src_inc != row.incarnation:
            self.counters["STALE_INC"] += 1
            return None
        return row

    def _hole_clock(self, row, msn, seen):
        distance = row.distance(msn)
        if distance >= MSN_MOD // 2:
            return
        if distance < WORD_BITS:
            if not seen:
                row.hole_time = self.ticks()
        elif not row.past:
            # MSNs are numbered in send order, so a header past the base word shows the whole word was sent
            row.past = True
            row.hole_time = self.ticks()

    def _window(self, row, msn):
        # the header's own effect on the hole clock comes first, then a header past the window end may skip
        # one base word whose hole has expired and is classified again
        for again in (False, True):
            distance = row.distance(msn)
            if distance >= MSN_MOD // 2:
                return "seen"
            if distance < defs.WINDOW:
                state = "seen" if msn in row.seen else "unseen"
            else:
                state = "out"
            self._hole_clock(row, msn, state == "seen")
            age = (self.ticks() - row.hole_time) % TICK_MOD
            expired = row.past and (age >= self.config.hole_timeout or age & AGE_EXPIRED)
            if state != "out" or again or not expired:
                return state
            row.seen.update((row.base + bit) % MSN_MOD for bit in range(WORD_BITS))
            self._advance(row)

    def _mark_seen(self, row, msn):
        row.seen.add(msn)
        self._advance(row)

    def _advance(self, row):
        # seen holds only in-window MSNs, so the base moves at most the 32 words of the window
        moved = False
        while all((row.base + bit) % MSN_MOD in row.seen for bit in range(WORD_BITS)):
            row.seen.difference_update((row.base + bit) % MSN_MOD for bit in range(WORD_BITS))
            row.base = (row.base + WORD_BITS) % MSN_MOD
            moved = True
        if moved:
            row.hole_time = self.ticks()
            row.past = False

    # receiver: DATA

    def _receive_data(self, header, payload):
        row = self._peer_row(header)
        if row is None:
            if payload:
                self._verdict(defs.RXD_DROP, header)
            return

        single = header.offset == 0 and header.msg_len <= MTU
        if not single:
            message = self.inbound.get((header.src_id, header.msn, header.src_inc))
            if message is not None:
                self._hole_clock(row, header.msn, seen=True)
                self._inbound_data(message, header, payload)
                return

        state = self._window(row, header.msn)
        if state == "seen":
            if payload:
                self._verdict(defs.RXD_DROP, header)
            self._answer(header, defs.ACK, defs.ACK_OK, receiver=1)
        elif state == "unseen":
            self._receive_unseen(row, header, payload, single)
        else:
            if payload:
                self._verdict(defs.RXD_DROP, header)
            self._answer(header, defs.BUSY, defs.BUSY_WINDOW, receiver=1, attempt=header.attempt)

    def _receive_unseen(self, row, header, payload, single):
        if header.probe:
            # A PROBE in line travels behind its message's unscheduled packets, so an unseen MSN shows they were
            # all lost. One at priority 7 may have overtaken them, and its sender decides.
            in_line = header.priority == header.grant_priority
            code = defs.RESEND_LOST if in_line else defs.RESEND_UNSEEN
            length = min(header.msg_len, MTU)
            self._answer(header, defs.RESEND, code, receiver=1, offset=0, length=length, attempt=header.attempt)
            return

        if single:
            self._verdict(defs.RXD_STORE_END, header, status=defs.ST_OK)
            self._deliver(header, bytes(payload))
            self._answer(header, defs.ACK, defs.ACK_OK, receiver=1)
            self._mark_seen(row, header.msn)
            return

        if not self.free_inbound or len(self.inbound) >= self.config.inbound_limit:
            self._verdict(defs.RXD_DROP, header)
            self._answer(header, defs.BUSY, defs.BUSY_NO_ROOM, receiver=1, attempt=header.attempt)
            return

        message = InboundMessage(
            slot=self.free_inbound.popleft(),
            src_id=header.src_id,
            src_inc=header.src_inc,
            msn=header.msn,
            handle=header.handle,
            length=header.msg_len,
            grant=self._unsched(header.msg_len),
            buffer=bytearray(header.msg_len),
        )
        message.resend_due = self.ticks() + self.config.resend_timeout
        self.inbound[(header.src_id, header.msn, header.src_inc)] = message
        self._mark_seen(row, header.msn)
        self._inbound_data(message, header, payload, new=True)

    def _inbound_data(self, message, header, payload, new=False):
        if message.tombstone_until is not None:
            if payload:
                self._verdict(defs.RXD_DROP, header)
            self._answer(header, defs.ACK, defs.ACK_ABORTED, receiver=1)
            return
        message.handle = header.handle
        if header.probe:
            # a PROBE restarts the rounds but not the pass time: the sender probes more often than the timer
            # runs, and the timer alone recovers a lost tail
            message.resend_rounds = 0
            self._inbound_probe(message, header)
            return
        self._progress(message)
        # the lowest level any packet of the message was sent at, since a pass waits for that level to drain
        message.last_priority = header.priority if new else min(message.last_priority, header.priority)

        index = header.offset // MTU
        if index in message.bitmap or header.offset >= max(message.grant, self._unsched(message.length)):
            self.counters["DATA_DROPPED"] += 1
            self._verdict(defs.RXD_DROP, header)
            if new and self.grants.scheduled(message.length):
                self.grants.new(message)
            return

        message.bitmap.add(index)
        message.received += len(payload)
        message.buffer[header.offset : header.offset + len(payload)] = payload
        self._verdict(defs.RXD_STORE, header)
        if message.received == message.length:
            self._end(message, defs.ST_OK)
            self._deliver(header, bytes(message.buffer))
            self._answer(header, defs.ACK, defs.ACK_OK, receiver=1)
            self._release(message)
        elif self.grants.scheduled(message.length):
            if new:
                self.grants.new(message)
            else:
                self.grants.data(message)

    def _progress(self, message):
        message.resend_rounds = 0
        message.resend_due = self.ticks() + self.config.resend_timeout
        message.deferred_since = None

    def _send_grant(self, message):
        if self.record_alternatives:
            message.decisions = [entry for entry in message.decisions if self.now - entry[0] <= REPEAT_SLACK_CYCLES]
            message.decisions.append((self.now, message.previous_grant, message.previous_priority))
        message.last_priority = min(message.last_priority, message.grant_priority)
        self._to_sender(message, defs.GRANT, 0, offset=message.grant, grant_priority=message.grant_priority)

    def _to_sender(self, message, packet_type, code, **fields):
        # a receiver's packet about an inbound message echoes the message's identity from its row
        self._control(
            type=packet_type,
            code=code,
            receiver=1,
            dst_id=message.src_id,
            dst_inc=message.src_inc,
            msn=message.msn,
            handle=message.handle,
            msg_len=message.length,
            **fields,
        )

    def _inbound_probe(self, message, header):
        # ranges are asked for by the resend timer alone, because packets below the highest one received may
        # only be overtaken or queued at the downlink
        self._repeat(message, header, probe=True)

    def _repeat(self, message, header, probe):
        def answer(grant, priority):
            if probe and grant <= self._unsched(message.length):
                self._answer(header, defs.BUSY, defs.BUSY_WAITING, receiver=1)
            else:
                self._answer(header, defs.GRANT, 0, receiver=1, offset=grant, dst_inc=message.src_inc,
                             grant_priority=priority)
            return self.control_queue.pop()

        chosen = answer(message.grant, message.grant_priority)
        if self.record_alternatives:
            recent = [entry for entry in message.decisions if self.now - entry[0] <= REPEAT_SLACK_CYCLES]
            others = [answer(grant, priority) for _, grant, priority in recent]
            if probe and others:
                self.counters["BUSY_SENT"] -= sum(1 for other in others if other.type == defs.BUSY)
            if others:
                self.answer_alternatives[id(chosen)] = others
        self.control_queue.append(chosen)

    def _deliver(self, header, payload):
        self.deliveries.append(Delivery(header.src_id, header.src_inc, header.msn, payload, self.now))
        self.completions.append(
            Completion(
                kind=defs.CPL_KIND_RX,
                status=defs.ST_OK,
                msn=header.msn,
                peer_id=header.src_id,
                length=header.msg_len,
                peer_inc=header.src_inc,
            )
        )
        self.counters["RX_DELIVERED"] += 1

    def _release(self, message):
        if message.arrival is not None and message.tombstone_until is None:
            self.grants.done(message)
        del self.inbound[(message.src_id, message.msn, message.src_inc)]
        self.free_inbound.append(message.slot)

    # receiver: control from senders

    def _receiver_control(self, header):
        if header.type == defs.ACK and header.code == defs.ACK_ABORTED:
            self._sender_abort(header)
            return

        # an ACK UNKNOWN answers a GRANT or RESEND, so it names the message by the incarnation that was addressed
        incarnation = header.echo_inc if header.type == defs.ACK else header.src_inc
        message = self.inbound.get((header.src_id, header.msn, incarnation))
        if message is None:
            self.counters["CTRL_DROPPED"] += 1
            return
        if message.tombstone_until is not None:
            return
        self._progress(message)
        if header.type == defs.BUSY:
            if header.offset + header.length > self._unsched(message.length):
                # the sender may have lost the GRANT, and without it the timer would ask for this range for ever
                self._repeat(message, header, probe=False)
            return
        self._peer_abort(message)

    def _sender_abort(self, header):
        # looked up whatever its incarnation. The incarnation rule decides only the marking, and an older abort
        # marks nothing and is never counted as dropped control.
        row = self._peer_row(header)
        if row is not None:
            state = self._window(row, header.msn)
            if state == "out":
                self.counters["CTRL_DROPPED"] += 1
            elif state == "unseen":
                self._mark_seen(row, header.msn)
        message = self.inbound.get((header.src_id, header.msn, header.src_inc))
        if message is not None and message.tombstone_until is None:
            self._peer_abort(message)

    def _peer_abort(self, message):
        self._end(message, defs.ST_PEER_ABORTED)
        self.completions.append(
            Completion(
                kind=defs.CPL_KIND_RX,
                status=defs.ST_PEER_ABORTED,
                msn=message.msn,
                peer_id=message.src_id,
                length=message.length,
                peer_inc=message.src_inc,
            )
        )
        self._release(message)
