import collections
import random

from model import defs
from model.checks import malformed_reason
from model.wire import Packet, decode_header, decode_rx_descriptor, decode_tx_descriptor, encode_header

F = defs.FIELDS
HANDLE_MOD = 1 << F["RX_TUSER_HANDLE"].width
TAG_MOD = 1 << F["TX_TUSER_TAG"].width
CONTROL_PRIORITY = 7
# a RESEND may have been decided this long before it leaves the engine
RESEND_SLACK_CYCLES = 256
# RESENDs of the receive timer depend on timing the replay does not follow, so those beyond the replay are
# checked by the RESEND rule instead
TIMER_ANSWERS = ("RESEND",)


# Completion entries that can stand between an RX completion and the ring once the ring has room: the writer's
# buffer (16) and the queues of the two other sources of the completion merge, plus the one entry whose write
# frees a place. A unit finds no completion room only within this many entries written after the ring was full.
CLASSIFIER_ROOM_ENTRIES = 16 + 8 + 8 + 1
INBOUND_ROOM_ENTRIES = 16 + 16 + 8 + 1


class Replay:
    """A header taken by the engine and waiting for the model replay."""

    def __init__(self, handle, packet, cycle, full, since_full):
        self.handle = handle
        self.packet = packet
        self.cycle = cycle
        self.full = full
        self.since_full = since_full
        self.ends = None
        self.verdict = None
        self.full_before_verdict = False
        self.end_status = None


def signal_int(handle):
    value = handle.value
    if not value.is_resolvable:
        raise AssertionError(f"{handle._name} is {value} out of reset")
    return int(value)


VERDICT_NAMES = {defs.RXD_STORE: "STORE", defs.RXD_DROP: "DROP", defs.RXD_END: "END", defs.RXD_STORE_END: "STORE_END"}


def answer_key(header):
    return (
        defs.TYPE_NAMES.get(header.type, header.type),
        header.code,
        header.dst_id,
        header.dst_inc,
        header.msn,
        header.handle,
        header.msg_len,
        header.offset,
        header.length,
        header.attempt,
        header.echo_inc,
    )


class ReadyPattern:
    def __init__(self, seed, percent=100):
        self.random = random.Random(seed)
        self.percent = percent

    def next(self):
        return 1 if self.percent >= 100 else int(self.random.randrange(100) < self.percent)


class RxNeighbour:
    def __init__(self, dut, seed, ready_percent=100):
        self.dut = dut
        self.ready = ReadyPattern(seed, ready_percent)
        self.queue = collections.deque()
        self.offered = None
        self.next_handle = 0
        self.outstanding = {}
        self.buffers = {}
        self.delivered = []
        self.errors = []
        self.stats = collections.Counter()
        self.verdict_log = []
        self.verdict_cycles = []
        self.store_log = []
        self.accepted_headers = []
        self.accept_log = []
        self.first_accept_cycle = None
        self.epoch = 0
        self.shadow = None
        self.expected_verdicts = {}
        self.expected_answers = collections.Counter()
        # answers the engine may give in more than one form, each a tuple of the keys it may take
        self.loose_answers = []
        self.verdict_mismatches = []
        self.field_errors = {}
        self.ends = []
        # the replay waits at a header that would end a message until the engine shows whether it had room
        self.ring = None
        self.replay = collections.deque()
        self.waiting_verdicts = {}
        self.ended = collections.defaultdict(list)
        self.room_drops = []
        self.cycle = 0

    def trace(self, cycle, text):
        if self.trace_file:
            self.trace_file.write(f"{cycle:8d} {text}\n")

    trace_file = None

    def push(self, packet):
        self.queue.append(packet)

    def reset(self):
        # verdicts for accepted packets and the rest of partial messages are lost with the engine state
        self.epoch += 1
        self.shadow = None
        self.expected_verdicts.clear()
        self.expected_answers.clear()
        self.loose_answers.clear()
        self.replay.clear()
        self.waiting_verdicts.clear()
        self.ended.clear()
        if self.ring is not None:
            self.ring.reset()
        self.stats["lost_at_reset"] += len(self.outstanding)
        self.outstanding.clear()
        self.buffers.clear()
        self.offered = None

    def _shadow_receive(self, handle, packet, cycle, without_room=False):
        shadow = self.shadow
        first_verdict = len(shadow.verdicts)
        if without_room:
            shadow.receive_without_room(packet, cycle)
        else:
            shadow.receive(packet, cycle)
        for verdict in shadow.verdicts[first_verdict:]:
            if verdict.kind != defs.RXD_END:
                self.expected_verdicts[handle] = (verdict.kind, packet.header)
        for answer in shadow.control_queue:
            others = shadow.answer_alternatives.pop(id(answer), None)
            if not answer.receiver:
                continue
            if others:
                self.loose_answers.append((answer_key(answer),) + tuple(answer_key(other) for other in others))
            else:
                self.expected_answers[answer_key(answer)] += 1
        shadow.control_queue.clear()

    # model replay

    def _queue_replay(self, handle, packet, cycle):
        ring = self.ring
        full = ring is not None and ring.full()
        since_full = ring.entries_since_full() if ring is not None else None
        entry = Replay(handle if packet.payload else None, packet, cycle, full, since_full)
        self.replay.append(entry)
        if entry.handle is not None:
            self.waiting_verdicts[entry.handle] = entry
        self._run_replay()

    def _room_short(self, entry, limit, until_verdict):
        # the ring full when the header was taken, or shortly before, or for a DATA before its verdict left
        if entry.full or (entry.since_full is not None and entry.since_full <= limit):
            return True
        return until_verdict and entry.full_before_verdict

    def _run_replay(self, finishing=False):
        while self.replay and self.shadow is not None:
            entry = self.replay[0]
            header = entry.packet.header
            if entry.ends is None:
                entry.ends = self.shadow.ends_message(entry.packet, entry.cycle)
            without_room = False
            if entry.ends and header.type == defs.DATA:
                if entry.verdict is None:
                    return
                single = header.offset == 0 and header.msg_len <= defs.MTU
                limit = CLASSIFIER_ROOM_ENTRIES if single else INBOUND_ROOM_ENTRIES
                without_room = entry.verdict == defs.RXD_DROP and self._room_short(entry, limit, True)
            elif entry.ends and self._room_short(entry, INBOUND_ROOM_ENTRIES, False):
                # a peer abort leaves no verdict, so its END, a later END of the message or the end of the run
                # tells whether the engine took it
                incarnation = header.src_inc if header.code == defs.ACK_ABORTED else header.echo_inc
                ends = [status for cycle, status in self.ended[(header.src_id, incarnation, header.msn)]
                        if cycle >= entry.cycle]
                if not ends and not finishing:
                    return
                without_room = not ends or ends[0] != defs.ST_PEER_ABORTED
            self.replay.popleft()
            if entry.handle is not None and self.waiting_verdicts.get(entry.handle) is entry:
                del self.waiting_verdicts[entry.handle]
            if without_room:
                self.stats["dropped_without_room"] += 1
                self.stats["most_entries_since_full"] = max(self.stats["most_entries_since_full"],
                                                            0 if entry.full else entry.since_full or 0)
                self.stats["taken_with_ring_full"] += entry.full
                self.room_drops.append((entry.cycle, header))
            self._shadow_receive(entry.handle, entry.packet, entry.cycle, without_room)
            if entry.verdict is not None:
                self._compare_verdict(entry.handle, entry.verdict, entry)

    def finish_replay(self):
        """Replays what is left once traffic has drained. A peer abort with no END by then was dropped."""
        self._run_replay(finishing=True)

    def _compare_verdict(self, handle, kind, entry=None):
        expected = self.expected_verdicts.pop(handle, None)
        self.stats["verdicts_compared"] += expected is not None
        if expected is None or expected[0] == kind:
            return
        text = f"{expected[1].describe()}: model verdict {VERDICT_NAMES[expected[0]]}, engine {VERDICT_NAMES.get(kind, kind)}"
        if entry is not None and entry.ends and kind == defs.RXD_DROP:
            last = self.ring.last_full_cycle if self.ring is not None else None
            text += (f", taken at cycle {entry.cycle} with the completion ring last full at cycle {last}, "
                     f"{entry.since_full} entries written since")
        self.verdict_mismatches.append(text)

    def field_error(self, rule, example):
        # one line per broken rule, with its count and first case, so that other errors stay visible
        if rule not in self.field_errors:
            self.field_errors[rule] = [0, example]
        self.field_errors[rule][0] += 1

    @property
    def errors_with_fields(self):
        return self.errors + [f"{rule}: {count} times, first {example}" for rule, (count, example) in self.field_errors.items()]

    def _allocate_handle(self):
        while self.next_handle in self.outstanding:
            self.next_handle = (self.next_handle + 1) % HANDLE_MOD
        handle = self.next_handle
        self.next_handle = (self.next_handle + 1) % HANDLE_MOD
        return handle

    # per cycle, right after the clock edge

    def sample(self, cycle):
        dut = self.dut
        progress = False
        self.cycle = cycle
        if self.ring is not None:
            self.ring.sample(cycle)
        if self.offered is not None and signal_int(dut.s_axis_rx_hdr_tready):
            handle, packet = self.offered
            self.stats["headers"] += 1
            self.accepted_headers.append(packet.header)
            self.accept_log.append((cycle, packet.header))
            self.trace(cycle, f"rx  h{handle} {packet.header.describe()}")
            if self.first_accept_cycle is None:
                self.first_accept_cycle = cycle
            if packet.payload:
                self.outstanding[handle] = packet
            if self.shadow is not None:
                self._queue_replay(handle, packet, cycle)
            self.offered = None
            progress = True
        if self.ready_driven and signal_int(dut.m_axis_rx_desc_tvalid):
            descriptor = decode_rx_descriptor(signal_int(dut.m_axis_rx_desc_tdata))
            self.trace(cycle, f"rxd {descriptor}")
            self.verdict_cycles.append(cycle)
            self._descriptor(descriptor, cycle)
            progress = True
        return progress

    def drive(self, offer=True):
        dut = self.dut
        if self.offered is None and self.queue and offer:
            packet = self.queue.popleft()
            handle = self._allocate_handle() if packet.payload else 0
            self.offered = (handle, packet)
            tuser = F["RX_TUSER_HANDLE"].put(0, handle)
            tuser = F["RX_TUSER_PAYLOAD"].put(tuser, len(packet.payload))
            dut.s_axis_rx_hdr_tdata.value = encode_header(packet.header)
            dut.s_axis_rx_hdr_tuser.value = tuser
        dut.s_axis_rx_hdr_tvalid.value = int(self.offered is not None)
        self.ready_driven = self.ready.next()
        dut.m_axis_rx_desc_tready.value = self.ready_driven

    ready_driven = 0

    # verdicts

    def _descriptor(self, descriptor, cycle=None):
        self.verdict_log.append(descriptor)
        kind = descriptor.kind
        self.stats[f"rxd_{kind}"] += 1
        if kind in (defs.RXD_STORE, defs.RXD_DROP, defs.RXD_STORE_END):
            entry = self.waiting_verdicts.pop(descriptor.handle, None)
            if entry is not None:
                entry.verdict = kind
                entry.full_before_verdict = (self.ring is not None and self.ring.last_full_cycle is not None
                                             and self.ring.last_full_cycle >= entry.cycle)
                self._run_replay()
            else:
                self._compare_verdict(descriptor.handle, kind)
            packet = self.outstanding.pop(descriptor.handle, None)
            if packet is None:
                self.errors.append(f"verdict kind {kind} for handle {descriptor.handle} with no packet waiting")
                return
            header = packet.header
            expected_identity = (header.src_id, header.src_inc, header.msn)
            if kind == defs.RXD_DROP and self.shadow is not None:
                if malformed_reason(header, len(packet.payload), self.shadow.endpoint_id) is not None:
                    expected_identity = (0, 0, 0)
            if (descriptor.src_id, descriptor.src_inc, descriptor.msn) != expected_identity:
                self.field_error(f"{VERDICT_NAMES.get(kind)} names src, incarnation and MSN other than expected "
                                 f"{expected_identity}", f"{descriptor} for {header.describe()}")
                if kind != defs.RXD_DROP:
                    return
            if kind == defs.RXD_DROP:
                if descriptor.status or descriptor.offset or descriptor.length:
                    self.field_error("DROP with status, offset or length set", f"{descriptor} for {header.describe()}")
                self.stats["dropped_packets"] += 1
            elif kind == defs.RXD_STORE:
                self._store(descriptor, packet)
                self.store_log.append((cycle, self.epoch, header.src_id, header.src_inc, header.msn, header.offset))
            else:
                self._store_end(descriptor, packet)
        elif kind == defs.RXD_END:
            if descriptor.handle or descriptor.offset:
                self.field_error("END with handle or offset set", str(descriptor))
            self._end(descriptor)
        else:
            self.errors.append(f"unknown rx descriptor kind {kind}")

    def _store(self, descriptor, packet):
        header = packet.header
        if descriptor.offset != header.offset or descriptor.length != len(packet.payload) or descriptor.status:
            self.errors.append(f"STORE offset {descriptor.offset} length {descriptor.length} for {header.describe()}")
            return
        # a restarted sender reuses MSNs, so its old and new messages can be live together
        key = (descriptor.src_id, descriptor.msn, descriptor.src_inc)
        entry = self.buffers.setdefault(key, {"data": bytearray(header.msg_len), "offsets": set()})
        if len(entry["data"]) != header.msg_len:
            self.errors.append(f"STORE for {key} with message length {header.msg_len}, buffer has {len(entry['data'])}")
            return
        if header.offset in entry["offsets"]:
            self.errors.append(f"second STORE at offset {header.offset} of {key}")
        entry["offsets"].add(header.offset)
        entry["data"][header.offset : header.offset + len(packet.payload)] = packet.payload

    def _store_end(self, descriptor, packet):
        header = packet.header
        if (
            descriptor.status != defs.ST_OK
            or descriptor.offset
            or descriptor.length != header.msg_len
            or len(packet.payload) != header.msg_len
        ):
            self.errors.append(f"STORE_END status {descriptor.status} length {descriptor.length} for {header.describe()}")
            return
        self.delivered.append((descriptor.src_id, descriptor.msn, bytes(packet.payload), self.epoch))

    def _end_buffer(self, descriptor):
        key = (descriptor.src_id, descriptor.msn, descriptor.src_inc)
        self.ends.append(key + (descriptor.status,))
        return self.buffers.pop(key, None)

    def _end(self, descriptor):
        self.ended[(descriptor.src_id, descriptor.src_inc, descriptor.msn)].append((self.cycle, descriptor.status))
        self._run_replay()
        key = (descriptor.src_id, descriptor.msn, descriptor.src_inc)
        entry = self._end_buffer(descriptor)
        if descriptor.status != defs.ST_OK:
            self.stats[f"end_status_{descriptor.status}"] += 1
            return
        if entry is None:
            self.errors.append(f"END OK for {key} with nothing stored")
            return
        expected = set(range(0, descriptor.length, defs.MTU))
        if len(entry["data"]) != descriptor.length or entry["offsets"] != expected:
            self.errors.append(f"END OK for {key} length {descriptor.length} with offsets {sorted(entry['offsets'])[:6]}")
            return
        self.delivered.append((descriptor.src_id, descriptor.msn, bytes(entry["data"]), self.epoch))


class TxNeighbour:
    def __init__(self, dut, host, seed, hdr_ready_percent=100, desc_ready_percent=100):
        self.dut = dut
        self.host = host
        self.hdr_ready = ReadyPattern(seed, hdr_ready_percent)
        self.desc_ready = ReadyPattern(seed + 1, desc_ready_percent)
        self.hdr_ready_driven = 0
        self.desc_ready_driven = 0
        self.headers = collections.OrderedDict()
        self.descriptors = collections.OrderedDict()
        self.out = []
        self.log = []
        self.errors = []
        self.stats = collections.Counter()
        self.local_id = None
        self.incarnation = None
        self.config = None
        self.trace_file = None
        self.next_tag = 0
        self.next_descriptor_tag = 0
        # headers the engine took from the receive side, to find the URGENT RESEND behind a retransmission
        self.received = None

    def sample(self, cycle):
        dut = self.dut
        progress = False
        if self.hdr_ready_driven and signal_int(dut.m_axis_tx_hdr_tvalid):
            word = signal_int(dut.m_axis_tx_hdr_tdata)
            tuser = signal_int(dut.m_axis_tx_hdr_tuser)
            self._header(decode_header(word), F["TX_TUSER_TAG"].get(tuser), F["TX_TUSER_HAS_PAYLOAD"].get(tuser), cycle)
            progress = True
        if self.desc_ready_driven and signal_int(dut.m_axis_tx_desc_tvalid):
            self._descriptor(decode_tx_descriptor(signal_int(dut.m_axis_tx_desc_tdata)))
            progress = True
        return progress

    def drive(self):
        self.hdr_ready_driven = self.hdr_ready.next()
        self.desc_ready_driven = self.desc_ready.next()
        self.dut.m_axis_tx_hdr_tready.value = self.hdr_ready_driven
        self.dut.m_axis_tx_desc_tready.value = self.desc_ready_driven

    def _expected_priority(self, header):
        if header.type != defs.DATA:
            return CONTROL_PRIORITY
        if header.probe or self.config is None or header.offset >= min(header.msg_len, self.config.unsched_bytes):
            return None
        split = self.config.prio_split
        over = sum(1 for index in range(0, 7 - split) if header.msg_len > self.config.cutoff[index])
        return max(split, 7 - over)

    def _urgent_copy(self, header):
        # a range asked for by an URGENT RESEND is retransmitted at the control priority
        if header.type != defs.DATA or not header.retransmit or header.priority != CONTROL_PRIORITY:
            return False
        return self.received is not None and any(
            r.type == defs.RESEND and r.urgent and r.src_id == header.dst_id and r.msn == header.msn
            and r.offset <= header.offset < r.offset + r.length for _, r in self.received)

    def _discard_other_incarnations(self, incarnation):
        for table in (self.headers, self.descriptors):
            for key in [key for key in table if key[1] != incarnation]:
                del table[key]
                self.stats["discarded_unpaired"] += 1

    def _header(self, header, tag, has_payload, cycle):
        self.stats["headers"] += 1
        if self.trace_file:
            self.trace_file.write(f"{cycle:8d} tx  t{tag if has_payload else '-'} {header.describe()}\n")
        self.log.append((cycle, header))
        if self.local_id is not None and (header.src_id != self.local_id or header.src_inc != self.incarnation):
            self.errors.append(f"header with wrong source identity: {header.describe()}")
        reason = malformed_reason(header, header.length if has_payload else 0, header.dst_id)
        if reason is not None:
            self.errors.append(f"engine sent a malformed header ({reason}): {header.describe()}")
        expected_priority = self._expected_priority(header)
        if expected_priority is not None and header.priority != expected_priority and not self._urgent_copy(header):
            self.errors.append(f"priority {header.priority}, expected {expected_priority}: {header.describe()}")
        refusal = header.type == defs.BUSY and header.code in (defs.BUSY_NO_ROOM, defs.BUSY_WINDOW)
        # the stateless answer to a PROBE of an unseen MSN echoes the PROBE's attempt, and always starts at 0
        probe_answer = header.type == defs.RESEND and header.offset == 0
        if header.attempt and not (header.type == defs.DATA or refusal or probe_answer):
            self.errors.append(f"attempt {header.attempt} on {header.describe()}")
        unknown_from_sender = header.type == defs.ACK and header.code == defs.ACK_UNKNOWN and not header.receiver
        if header.echo_inc and not unknown_from_sender:
            self.errors.append(f"echo incarnation {header.echo_inc} on {header.describe()}")
        if unknown_from_sender and not header.echo_inc:
            self.errors.append(f"ACK UNKNOWN with no echo incarnation: {header.describe()}")
        expects_payload = header.type == defs.DATA and not header.probe
        if bool(has_payload) != expects_payload:
            self.errors.append(f"has-payload {has_payload} on {header.describe()}")
        if not has_payload:
            self.out.append(Packet(header))
            return
        if self.next_tag is not None and tag != self.next_tag:
            self.errors.append(f"header tag {tag}, expected {self.next_tag}")
        self.next_tag = (tag + 1) % TAG_MOD
        self._discard_other_incarnations(header.src_inc)
        key = (tag, header.src_inc)
        if key in self.headers:
            self.errors.append(f"second header with tag {tag}")
        self.headers[key] = header
        self._pair(key)

    def _descriptor(self, descriptor):
        self.stats["descriptors"] += 1
        if self.incarnation is not None and descriptor.incarnation != self.incarnation:
            self.errors.append(f"descriptor tag {descriptor.tag} with incarnation {descriptor.incarnation}")
        if self.next_descriptor_tag is not None and descriptor.tag != self.next_descriptor_tag:
            self.errors.append(f"descriptor tag {descriptor.tag}, expected {self.next_descriptor_tag}")
        self.next_descriptor_tag = (descriptor.tag + 1) % TAG_MOD
        self._discard_other_incarnations(descriptor.incarnation)
        key = (descriptor.tag, descriptor.incarnation)
        if key in self.descriptors:
            self.errors.append(f"second descriptor with tag {descriptor.tag}")
        self.descriptors[key] = descriptor
        self._pair(key)

    def _pair(self, key):
        if key not in self.headers or key not in self.descriptors:
            return
        header = self.headers.pop(key)
        descriptor = self.descriptors.pop(key)
        if descriptor.length != header.length:
            self.errors.append(f"descriptor length {descriptor.length} for {header.describe()}")
        self.out.append(Packet(header, self.host.read_payload(descriptor.address, descriptor.length)))

    def unpaired(self):
        return len(self.headers) + len(self.descriptors)

    def reset(self):
        self.stats["discarded_at_reset"] += self.unpaired()
        self.headers.clear()
        self.descriptors.clear()
        self.next_tag = 0
        self.next_descriptor_tag = 0


def answer_errors(expected, sent, timer_answers=(), loose=()):
    """Compare answers with the replay. Types in timer_answers may also come from the receive timers, which the
    replay does not run, so only their shortfall counts here and the RESEND rule checks the rest. Each loose
    answer takes one sent answer of any of its keys."""
    missing = expected - sent
    left = sent - expected
    for keys in loose:
        key = next((key for key in keys if left[key] > 0), None)
        if key is None:
            missing[keys[0]] += 1
        else:
            left[key] -= 1
    left = +left
    extra = collections.Counter({key: count for key, count in left.items() if key[0] not in timer_answers})
    errors = [f"model answer not sent by the engine: {key}" for key in list(missing)[:5]]
    errors += [f"engine answer the model does not send: {key}" for key in list(extra)[:5]]
    return errors


def resend_rule_errors(rx, tx_log, epoch_of=None, slack=RESEND_SLACK_CYCLES):
    """Every range a RESEND names must be missing at the engine: no STORE of it may have left long before.

    epoch_of maps the engine's own incarnation to its reset epoch, for benches that reset the engine."""
    stored = {}
    for cycle, epoch, src_id, src_inc, msn, offset in rx.store_log:
        key = (src_id, src_inc, msn, epoch if epoch_of else None, offset)
        stored.setdefault(key, cycle)
    errors = []
    count = 0
    for cycle, header in tx_log:
        if header.type != defs.RESEND:
            continue
        count += 1
        epoch = epoch_of(header.src_inc) if epoch_of else None
        for offset in range(header.offset, header.offset + header.length, defs.MTU):
            first = stored.get((header.dst_id, header.dst_inc, header.msn, epoch, offset))
            if first is not None and first + slack < cycle:
                errors.append(f"RESEND at cycle {cycle} names offset {offset}, stored at cycle {first}: "
                              f"{header.describe()}")
    return errors, count
