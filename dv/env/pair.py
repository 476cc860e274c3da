import collections
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from model import Config, Endpoint, Fabric, Network, defs
from model.config import STATUS_IDLE
from model.fabric import wire_cycles
from model.network import LINK_BYTES_PER_CYCLE
from model.wire import Command

from .host import CompletionRing, Host
from .neighbours import RxNeighbour, TxNeighbour, answer_errors, answer_key, resend_rule_errors
from .testbench import CLOCK_PERIOD_PS, WatchdogError, peer_sending
from .traffic import payload_for

ENGINE_IDS = {"a": 10, "b": 20}
FIRST_PEER_ID = 100


class PrefixedDut:
    """One engine of the two-engine wrapper, seen with the port names of bln_rdt."""

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix
        self._log = dut._log
        self._name = f"{dut._name}.{prefix.rstrip('_')}"
        self.clk = dut.clk
        self.rst = getattr(dut, f"{prefix}rst")

    def __getattr__(self, name):
        if name.startswith("__"):
            raise AttributeError(name)
        try:
            return getattr(self._dut, self._prefix + name)
        except AttributeError:
            raise AttributeError(name) from None

    def __dir__(self):
        return [name[len(self._prefix):] for name in dir(self._dut) if name.startswith(self._prefix)]


class PairingTxNeighbour(TxNeighbour):
    """Keeps every header and descriptor that the pairing rule joined."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.pairings = []

    def _pair(self, key):
        if key in self.headers and key in self.descriptors:
            self.pairings.append((self.headers[key], self.descriptors[key]))
        super()._pair(key)


class Engine:
    """Host, neighbours and bookkeeping of one RTL engine."""

    def __init__(self, dut, name, seed, incarnation, ready_percent, axi_ready_percent, cmd_size_log2, cpl_size_log2):
        self.name = name
        self.view = PrefixedDut(dut, f"{name}_")
        self.endpoint_id = ENGINE_IDS[name]
        self.incarnation = incarnation
        self.host = Host(self.view, cmd_size_log2=cmd_size_log2, cpl_size_log2=cpl_size_log2)
        self.host.set_backpressure(seed + 100, axi_ready_percent)
        self.rx = RxNeighbour(self.view, seed + 10, ready_percent)
        self.rx.ring = CompletionRing(self.view, self.host)
        self.offer_headers = True
        self.tx = PairingTxNeighbour(self.view, self.host, seed + 20, ready_percent, ready_percent)
        self.tx.received = self.rx.accept_log
        self.config = Config()

        self.in_reset = True
        self.enabled = False
        self.host_paused = False
        self.host_busy = False
        self.reset_remaining = 0
        self.reset_edges = 0
        self.release_hooks = []
        self.reset_violations = []
        self.epoch = 0
        self.next_cookie = (ord(name) << 24) | 0x1000
        self.posted = {}
        self.backlog = collections.deque()
        self.shadow = None
        self.answers_expected = 0
        self.answers_sent = 0
        self.pending_answers_peak = 0
        self.unpaired_at_reset = []
        self.completion_history = []
        self.ring_levels = []

    def epoch_of(self, incarnation):
        # the incarnation goes up by one at every reset
        epoch = incarnation - (self.incarnation - self.epoch)
        return epoch if 0 <= epoch <= self.epoch else None

    def completions(self, kind, history=False):
        everything = self.completion_history + self.host.completions if history else self.host.completions
        return [c for c in everything if c.kind == kind]


class PairTestbench:
    def __init__(
        self,
        dut,
        seed=1,
        peer_count=0,
        ready_percent=80,
        axi_ready_percent=80,
        delay=150,
        jitter=300,
        drop_rate=0.0,
        duplicate_rate=0.0,
        watchdog_cycles=30000,
        host_period=16,
        cmd_size_log2=8,
        cpl_size_log2=10,
    ):
        self.dut = dut
        self.log = dut._log
        self.seed = seed
        self.engines = {
            name: Engine(dut, name, seed + 1000 * index, 0x0A00 + 16 * index + 1, ready_percent, axi_ready_percent,
                         cmd_size_log2, cpl_size_log2)
            for index, name in enumerate(ENGINE_IDS)
        }
        self.by_id = {engine.endpoint_id: engine for engine in self.engines.values()}
        self.fabric = Fabric(seed, delay=delay, jitter=jitter, drop_rate=drop_rate, duplicate_rate=duplicate_rate)
        self.fabric_options = dict(delay=delay, jitter=jitter, drop_rate=drop_rate, duplicate_rate=duplicate_rate)
        self.peers = {
            peer_id: Endpoint(peer_id, incarnation=0x0300 + peer_id)
            for peer_id in range(FIRST_PEER_ID, FIRST_PEER_ID + peer_count)
        }
        self.peer_posted = {}
        self.link_free = {peer_id: 0 for peer_id in self.peers}
        self.stray_packets = []
        self.host_period = host_period

        self.cycle = 0
        self.last_progress = 0
        self.watchdog_cycles = watchdog_cycles
        self.watchdog_error = None
        self.cycle_hooks = []

        if os.environ.get("BLN_TRACE"):
            self.trace_file = open("trace.txt", "a")
            for engine in self.engines.values():
                engine.rx.trace_file = engine.tx.trace_file = self.trace_file
        else:
            self.trace_file = None

    # set-up

    async def start(self, registers=None):
        dut = self.dut
        dut.idle_window.value = 0
        for engine in self.engines.values():
            engine.view.rst.value = 1
            self._drive_idle(engine)
            # the bus models sample their own valids at the first edge
            for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready", "s_axil_rready",
                         "m_axi_bvalid", "m_axi_rvalid", "m_axi_awready", "m_axi_wready", "m_axi_arready"):
                getattr(engine.view, name).value = 0
        # the bus models wait out the first edges, where the engines' outputs are still unknown
        bus_models = [interface for engine in self.engines.values()
                      for interface in (engine.host.axil.write_if, engine.host.axil.read_if,
                                        engine.host.ram.write_if, engine.host.ram.read_if)]
        for interface in bus_models:
            interface.assert_reset(True)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await ClockCycles(dut.clk, 2)
        for interface in bus_models:
            interface.assert_reset(False)
        cocotb.start_soon(self._cycle_loop())
        for engine in self.engines.values():
            cocotb.start_soon(self._host_loop(engine))
        for engine in self.engines.values():
            cocotb.start_soon(self.pulse_reset(engine, 10))
        for engine in self.engines.values():
            while engine.in_reset:
                await RisingEdge(dut.clk)
        for engine in self.engines.values():
            await self.enable(engine, registers)

    def _drive_idle(self, engine):
        view = engine.view
        view.s_axis_rx_hdr_tvalid.value = 0
        view.s_axis_rx_hdr_tdata.value = 0
        view.s_axis_rx_hdr_tuser.value = 0
        view.m_axis_rx_desc_tready.value = 0
        view.m_axis_tx_hdr_tready.value = 0
        view.m_axis_tx_desc_tready.value = 0

    async def pulse_reset(self, engine, cycles, on_release=None):
        engine.in_reset = True
        engine.host.init_done_seen = False
        engine.view.rst.value = 1
        engine.release_hooks = [on_release] if on_release else []
        engine.reset_remaining = cycles
        while engine.reset_remaining:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        engine.in_reset = False

    async def enable(self, engine, registers=None):
        config = Config()
        for name, value in (registers or {}).items():
            if name.lower() in vars(config):
                setattr(config, name.lower(), value)

        def expect_enabled_engine():
            engine.config = config
            engine.shadow = Endpoint(engine.endpoint_id, engine.incarnation, config=config, name=f"shadow {engine.name}")
            engine.shadow.record_alternatives = True
            engine.rx.shadow = engine.shadow
            engine.tx.local_id = engine.endpoint_id
            engine.tx.incarnation = engine.incarnation
            engine.tx.config = config

        await engine.host.start(engine.endpoint_id, engine.incarnation, registers, before_enable=expect_enabled_engine)
        engine.enabled = True
        self.progress()

    async def reset_engine(self, engine, cycles=8, on_release=None, restart=True):
        # the m_axi interconnect model is reset with the engine, the DMA neighbour is not
        engine.host_paused = True
        while engine.host_busy:
            await RisingEdge(self.dut.clk)
        engine.enabled = False
        engine.epoch += 1
        engine.unpaired_at_reset.append((len(engine.tx.headers), len(engine.tx.descriptors)))

        engine.host.take_completions()
        engine.completion_history += engine.host.completions

        def forget_engine_state():
            engine.rx.reset()
            engine.tx.next_tag = 0
            engine.tx.next_descriptor_tag = 0
            engine.host.reset_state()
            for command in engine.backlog:
                engine.posted[command.cookie]["on_ring"] = False
            engine.backlog.clear()
            if on_release:
                on_release()

        await self.pulse_reset(engine, cycles, forget_engine_state)
        engine.host_paused = False
        engine.incarnation += 1
        if restart:
            await self.enable(engine)

    def progress(self):
        self.last_progress = self.cycle

    # traffic

    def post(self, name, dst_id, length, misalign=0):
        engine = self.engines[name]
        cookie = engine.next_cookie
        engine.next_cookie += 1
        payload = payload_for(engine.endpoint_id, cookie, length)
        address = engine.host.place_payload(payload, misalign)
        engine.posted[cookie] = {"dst": dst_id, "payload": payload, "address": address, "epoch": engine.epoch,
                                 "on_ring": True}
        engine.backlog.append(Command(address=address, length=length, dst_id=dst_id, cookie=cookie))
        return cookie

    def post_peer(self, peer_id, dst_id, length):
        peer = self.peers[peer_id]
        cookie = len(self.peer_posted)
        payload = payload_for(peer_id, cookie, length)
        peer.post(dst_id, payload, cookie)
        epoch = self.by_id[dst_id].epoch if dst_id in self.by_id else 0
        self.peer_posted[(peer_id, cookie)] = {"dst": dst_id, "payload": payload, "epoch": epoch}
        return cookie

    # the clocked loop

    async def _cycle_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            for engine in self.engines.values():
                self._engine_edge(engine)

            for packet in self.fabric.deliver(self.cycle):
                self.progress()
                destination = packet.header.dst_id
                if destination in self.peers:
                    self.peers[destination].receive(packet, self.cycle)
                elif destination in self.by_id:
                    self.by_id[destination].rx.push(packet)
                else:
                    self.stray_packets.append(packet)

            for peer_id, peer in self.peers.items():
                if self.link_free[peer_id] > self.cycle:
                    continue
                packet = peer.poll(self.cycle)
                if packet is None:
                    continue
                self.fabric.send(packet, self.cycle)
                self.link_free[peer_id] = self.cycle + wire_cycles(packet, LINK_BYTES_PER_CYCLE)

            for engine in self.engines.values():
                if not engine.in_reset:
                    engine.rx.drive(engine.offer_headers)
                    engine.tx.drive()
            for hook in self.cycle_hooks:
                hook(self.cycle)

            if self.cycle - self.last_progress > self.watchdog_cycles and self.outstanding_work():
                self.watchdog_error = f"no progress for {self.watchdog_cycles} cycles at cycle {self.cycle}"
                self.last_progress = self.cycle
                raise WatchdogError(self.watchdog_error)

    def _engine_edge(self, engine):
        view = engine.view
        if str(view.rst.value) != "0":
            engine.reset_edges += 1
            if engine.reset_edges > 1:
                self._check_quiet(engine, "in reset", ("s_axil_arready", "s_axil_awready", "s_axil_wready",
                                                       "s_axil_bvalid", "s_axil_rvalid"))
            engine.rx.ready_driven = 0
            engine.tx.hdr_ready_driven = 0
            engine.tx.desc_ready_driven = 0
            if engine.reset_remaining > 1:
                engine.reset_remaining -= 1
                self._drive_idle(engine)
                return
            engine.reset_remaining = 0
            view.rst.value = 0
            self._drive_idle(engine)
            for hook in engine.release_hooks:
                hook()
            engine.release_hooks = []
            return
        engine.reset_edges = 0
        if not engine.host.init_done_seen:
            self._check_quiet(engine, "during init", ())

        answers_before = sum(engine.rx.expected_answers.values()) + len(engine.rx.loose_answers)
        if engine.rx.sample(self.cycle):
            self.progress()
        sent_before = len(engine.tx.log)
        if engine.tx.sample(self.cycle):
            self.progress()
        engine.answers_expected += sum(engine.rx.expected_answers.values()) + len(engine.rx.loose_answers) - answers_before
        for _, header in engine.tx.log[sent_before:]:
            if header.receiver and header.src_inc == engine.incarnation:
                engine.answers_sent += 1
        pending = engine.answers_expected - engine.answers_sent
        engine.pending_answers_peak = max(engine.pending_answers_peak, pending)
        for packet in engine.tx.out:
            self.fabric.send(packet, self.cycle)
        engine.tx.out.clear()

    def _check_quiet(self, engine, when, extra):
        names = ("s_axis_rx_hdr_tready", "m_axis_rx_desc_tvalid", "m_axis_tx_hdr_tvalid", "m_axis_tx_desc_tvalid",
                 "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "irq") + extra
        for name in names:
            value = getattr(engine.view, name).value
            if str(value) != "0" and len(engine.reset_violations) < 20:
                engine.reset_violations.append(f"engine {engine.name}: {name}={value} {when} at cycle {self.cycle}")

    async def _host_loop(self, engine):
        clk = self.dut.clk
        while True:
            await ClockCycles(clk, self.host_period)
            if engine.in_reset or not engine.enabled or engine.host_paused:
                continue
            engine.host_busy = True
            taken = engine.host.take_completions()
            if taken:
                self.progress()
                if self.trace_file:
                    for completion in taken:
                        self.trace_file.write(f"{self.cycle:8d} cpl {engine.name} {completion.describe()}\n")
                await engine.host.release_completions()
            if engine.backlog and not engine.host_paused:
                cmd_cons = await engine.host.read("CMD_CONS")
                engine.ring_levels.append((self.cycle, (engine.host.cmd_prod - cmd_cons) & 0xFFFFFFFF))
                posted = False
                while engine.backlog and engine.host.ring_space(cmd_cons) > 0:
                    engine.host.write_command(engine.backlog.popleft())
                    posted = True
                if posted:
                    await engine.host.ring_doorbell()
                    self.progress()
            engine.host_busy = False

    # waiting

    def outstanding_work(self):
        if not self.fabric.empty() or any(peer_sending(peer) for peer in self.peers.values()):
            return True
        for engine in self.engines.values():
            if engine.backlog or engine.rx.queue or engine.rx.offered or engine.rx.outstanding:
                return True
            completed = {c.cookie for c in engine.completions(defs.CPL_KIND_TX)}
            for cookie, entry in engine.posted.items():
                if entry["epoch"] == engine.epoch and entry["on_ring"] and cookie not in completed:
                    return True
        return False

    async def drain(self, max_cycles=2_000_000, settle=300):
        start = self.cycle
        while self.outstanding_work():
            await ClockCycles(self.dut.clk, 64)
            if self.watchdog_error:
                raise WatchdogError(self.watchdog_error)
            if self.cycle - start > max_cycles:
                raise AssertionError(f"traffic did not drain in {max_cycles} cycles")
        await ClockCycles(self.dut.clk, settle)
        for engine in self.engines.values():
            engine.host.take_completions()
        return self.cycle - start

    async def wait_idle(self, engine, limit_cycles=200_000):
        start = self.cycle
        while self.cycle - start < limit_cycles:
            status = await engine.host.read("STATUS")
            if status & STATUS_IDLE:
                return self.cycle - start
            await ClockCycles(self.dut.clk, 64)
        raise AssertionError(f"engine {engine.name}: STATUS.IDLE not set within {limit_cycles} cycles")

    # the reference model, run alone on the same postings

    def model_outcome(self):
        endpoints = [Endpoint(engine.endpoint_id, engine.incarnation, config=engine.config)
                     for engine in self.engines.values()]
        endpoints += [Endpoint(peer_id, incarnation=peer.incarnation) for peer_id, peer in self.peers.items()]
        by_id = {endpoint.endpoint_id: endpoint for endpoint in endpoints}
        for engine in self.engines.values():
            for cookie, entry in engine.posted.items():
                by_id[engine.endpoint_id].post(entry["dst"], entry["payload"], cookie)
        for (peer_id, cookie), entry in self.peer_posted.items():
            by_id[peer_id].post(entry["dst"], entry["payload"], cookie)
        fabric = Fabric(self.seed + 7, **self.fabric_options)
        network = Network(fabric, endpoints)
        network.run(20_000_000)
        status = {}
        for endpoint in endpoints:
            for completion in endpoint.completions:
                if completion.kind == defs.CPL_KIND_TX:
                    status[(endpoint.endpoint_id, completion.cookie)] = completion.status
        return status

    # checks

    def deliveries_at(self, endpoint_id):
        """(src id, src incarnation or None, MSN) -> payloads delivered at an endpoint."""
        delivered = collections.defaultdict(list)
        if endpoint_id in self.by_id:
            for src_id, msn, payload, epoch in self.by_id[endpoint_id].rx.delivered:
                delivered[(src_id, msn, epoch)].append(payload)
        else:
            for delivery in self.peers[endpoint_id].deliveries:
                delivered[(delivery.src_id, delivery.msn, delivery.src_inc)].append(delivery.payload)
        return delivered

    def tx_completions_of(self, sender_id):
        if sender_id in self.by_id:
            return self.by_id[sender_id].completions(defs.CPL_KIND_TX)
        return [c for c in self.peers[sender_id].completions if c.kind == defs.CPL_KIND_TX]

    def incarnation_of(self, endpoint_id):
        return self.by_id[endpoint_id].incarnation if endpoint_id in self.by_id else self.peers[endpoint_id].incarnation

    def all_posted(self):
        for engine in self.engines.values():
            for cookie, entry in engine.posted.items():
                yield engine.endpoint_id, cookie, entry
        for (peer_id, cookie), entry in self.peer_posted.items():
            yield peer_id, cookie, entry

    def delivery_key(self, src_id, dst_id, msn, src_inc):
        # RTL receivers count deliveries by epoch of the receiver, the model peers by src incarnation
        if dst_id in self.by_id:
            return (src_id, msn, self.by_id[dst_id].epoch)
        return (src_id, msn, src_inc)

    async def check_lossless(self, model_status=None, timer_answers=(), failures_agree=False):
        """Every message completes once with the model's status and, when OK, is delivered once, byte-exact. With
        failures_agree, a message that does not end OK must be neither delivered nor completed OK at its receiver."""
        errors = []
        deliveries = {endpoint_id: self.deliveries_at(endpoint_id) for endpoint_id in list(self.by_id) + list(self.peers)}
        rx_completions = collections.defaultdict(list)
        for engine in self.engines.values():
            for completion in engine.completions(defs.CPL_KIND_RX):
                rx_completions[(engine.endpoint_id, completion.peer_id, completion.msn)].append(completion)
        tx_by_sender = collections.defaultdict(lambda: collections.defaultdict(list))
        for sender_id in list(self.by_id) + list(self.peers):
            for completion in self.tx_completions_of(sender_id):
                tx_by_sender[sender_id][completion.cookie].append(completion)

        statuses = collections.Counter()
        for sender_id, cookie, entry in self.all_posted():
            name = f"{sender_id}->{entry['dst']} cookie {cookie:#x} ({len(entry['payload'])} bytes)"
            completions = tx_by_sender[sender_id].pop(cookie, [])
            if len(completions) != 1:
                errors.append(f"message {name}: {len(completions)} TX completions")
                continue
            completion = completions[0]
            statuses[defs.STATUS_NAMES.get(completion.status, completion.status)] += 1
            if model_status is not None:
                expected_status = model_status.get((sender_id, cookie))
                if completion.status != expected_status:
                    errors.append(f"message {name}: status {completion.describe()}, model "
                                  f"{defs.STATUS_NAMES.get(expected_status, expected_status)}")
                    continue
            dst_id = entry["dst"]
            sender_inc = self.incarnation_of(sender_id)
            if completion.status != defs.ST_OK:
                if failures_agree:
                    errors += self._failure_errors(name, completion, deliveries, rx_completions, dst_id, sender_id,
                                                   sender_inc)
                continue
            expected = dict(peer_id=dst_id, length=len(entry["payload"]), peer_inc=self.incarnation_of(dst_id))
            seen = {key: getattr(completion, key) for key in expected}
            if seen != expected:
                errors.append(f"message {name}: completion {completion.describe()}, expected {expected}")
            key = self.delivery_key(sender_id, dst_id, completion.msn, sender_inc)
            payloads = deliveries[dst_id].pop(key, [])
            if len(payloads) != 1 or payloads[0] != entry["payload"]:
                errors.append(f"message {name} msn {completion.msn}: {len(payloads)} deliveries, byte-exact "
                              f"{bool(payloads) and payloads[0] == entry['payload']}")
            if dst_id in self.by_id:
                cpls = rx_completions.pop((dst_id, sender_id, completion.msn), [])
                expected_rx = dict(status=defs.ST_OK, length=len(entry["payload"]), peer_inc=sender_inc, cookie=0)
                if len(cpls) != 1 or {k: getattr(cpls[0], k) for k in expected_rx} != expected_rx:
                    errors.append(f"message {name} msn {completion.msn}: RX completions at the receiver "
                                  f"{[c.describe() for c in cpls]}, expected one with {expected_rx}")
        for sender_id, left in tx_by_sender.items():
            for cookie, completions in left.items():
                errors.append(f"TX completion at {sender_id} nobody expected: {[c.describe() for c in completions]}")
        for endpoint_id, left in deliveries.items():
            errors += [f"delivery at {endpoint_id} nobody posted: {key}" for key in left]
        for key, cpls in rx_completions.items():
            errors.append(f"RX completion at {key[0]} nobody expected: {[c.describe() for c in cpls]}")
        errors += await self.engine_checks(timer_answers)
        return errors, statuses

    def _failure_errors(self, name, completion, deliveries, rx_completions, dst_id, sender_id, sender_inc):
        # a message that ended without OK at its sender, taken off the delivery and RX completion lists
        errors = []
        key = self.delivery_key(sender_id, dst_id, completion.msn, sender_inc)
        payloads = deliveries[dst_id].pop(key, [])
        cpls = rx_completions.pop((dst_id, sender_id, completion.msn), [])
        if payloads:
            errors.append(f"message {name} msn {completion.msn}: {completion.describe()} at the sender, "
                          f"delivered {len(payloads)} times at the receiver")
        if len(cpls) > 1 or any(c.status == defs.ST_OK for c in cpls):
            errors.append(f"message {name} msn {completion.msn}: {completion.describe()} at the sender, RX "
                          f"completions {[c.describe() for c in cpls]}")
        return errors

    async def engine_checks(self, timer_answers=()):
        errors = []
        errors += [f"packet to unknown endpoint: {p.header.describe()}" for p in self.stray_packets[:5]]
        for peer in self.peers.values():
            if any(peer.malformed):
                errors.append(f"peer {peer.endpoint_id} malformed counts {peer.malformed}")
        for engine in self.engines.values():
            prefix = f"engine {engine.name}: "
            errors += [prefix + e for e in engine.rx.errors_with_fields + list(engine.tx.errors)]
            errors += engine.reset_violations
            if engine.rx.outstanding:
                errors.append(prefix + f"{len(engine.rx.outstanding)} payload headers got no verdict")
            engine.rx.finish_replay()
            errors += [prefix + e for e in engine.rx.verdict_mismatches[:10]]
            seen_answers = collections.Counter(
                answer_key(h) for _, h in engine.tx.log if h.receiver and h.src_inc == engine.incarnation
            )
            errors += [prefix + e for e in answer_errors(engine.rx.expected_answers, seen_answers, timer_answers,
                                                       engine.rx.loose_answers)]
            errors += [prefix + e for e in resend_rule_errors(engine.rx, engine.tx.log, engine.epoch_of)[0]]
            if engine.enabled and engine.shadow is not None:
                for name in ("RX_HEADERS", "RX_DELIVERED", "INC_MISMATCH", "STALE_INC", "DATA_DROPPED"):
                    seen = await engine.host.read(name)
                    if seen != engine.shadow.counters[name]:
                        errors.append(prefix + f"{name} = {seen}, model {engine.shadow.counters[name]}")
        return errors

    def summary(self):
        parts = []
        for engine in self.engines.values():
            parts.append(
                f"engine {engine.name}: posted {len(engine.posted)}, rx headers {engine.rx.stats['headers']}, "
                f"tx headers {engine.tx.stats['headers']}, verdicts compared {engine.rx.stats['verdicts_compared']}, "
                f"dropped without completion room {engine.rx.stats['dropped_without_room']} "
                f"({engine.rx.stats['taken_with_ring_full']} taken with the ring full, at most "
                f"{engine.rx.stats['most_entries_since_full']} entries written since it was), "
                f"answers {sum(engine.rx.expected_answers.values())}"
            )
        parts.append(f"fabric {self.fabric.stats}")
        return "; ".join(parts)
