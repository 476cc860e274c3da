import collections
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from model import Config, Endpoint, Fabric, defs
from model.fabric import wire_cycles
from model.network import LINK_BYTES_PER_CYCLE
from model.wire import Command

from .host import CompletionRing, Host
from .neighbours import RxNeighbour, TxNeighbour, answer_errors, answer_key
from .traffic import payload_for

CLOCK_PERIOD_PS = 1876
LOCAL_ID = 42
FIRST_PEER_ID = 1
# a register access with no AXI-Lite handshake for this long has stalled
REGISTER_STALL_CYCLES = 2000
AXIL_CHANNELS = (("arvalid", "arready"), ("rvalid", "rready"), ("awvalid", "awready"), ("wvalid", "wready"),
                 ("bvalid", "bready"))


class WatchdogError(AssertionError):
    pass


async def wait_until(clk, condition, what, max_cycles=200_000, step=8):
    # a wait on the design's progress that fails in cycles, so a stuck case never reaches the wall-clock limit
    waited = 0
    while not condition():
        if waited >= max_cycles:
            raise WatchdogError(f"{what} not seen within {max_cycles} cycles")
        await ClockCycles(clk, step)
        waited += step


class Testbench:
    def __init__(
        self,
        dut,
        seed=1,
        peer_count=16,
        incarnation=0x0A01,
        ready_percent=80,
        axi_ready_percent=80,
        delay=150,
        jitter=300,
        watchdog_cycles=30000,
        config=None,
    ):
        self.dut = dut
        self.log = dut._log
        self.config = config or Config()
        self.local_id = LOCAL_ID
        self.incarnation = incarnation

        self.host = Host(dut)
        self.host.set_backpressure(seed + 100, axi_ready_percent)
        self.rx = RxNeighbour(dut, seed + 10, ready_percent)
        self.rx.ring = CompletionRing(dut, self.host)
        self.tx = TxNeighbour(dut, self.host, seed + 20, ready_percent, ready_percent)
        self.tx.received = self.rx.accept_log
        self.fabric = Fabric(seed, delay=delay, jitter=jitter)
        self.peers = {
            peer_id: Endpoint(peer_id, incarnation=0x0200 + peer_id, config=self.config)
            for peer_id in range(FIRST_PEER_ID, FIRST_PEER_ID + peer_count)
        }
        self.link_free = {peer_id: 0 for peer_id in self.peers}

        self.cycle = 0
        self.last_progress = 0
        self.watchdog_cycles = watchdog_cycles
        self.watchdog_error = None
        self.register_progress = 0
        self.in_reset = True
        self.enabled = False
        self.host_paused = False
        self.host_busy = False
        self.host_period = 16
        self.offer_headers = True
        self.reset_violations = []
        self.reset_remaining = 0
        self.reset_edges = 0
        self.release_hooks = []

        self.epoch = 0
        self.rtl_cookie = 0x1000
        self.rtl_posted = {}
        self.peer_posted = {}
        self.command_backlog = collections.deque()
        self.stray_packets = []
        self.shadow = None
        self.downlink = None
        self.cycle_hooks = []

        # BLN_TRACE=1 writes every header, verdict and completion to trace.txt in the run folder
        if os.environ.get("BLN_TRACE"):
            self.trace_file = open("trace.txt", "a")
            self.trace_file.write(f"# testbench seed {seed}\n")
            self.rx.trace_file = self.trace_file
            self.tx.trace_file = self.trace_file
        else:
            self.trace_file = None

    # set-up

    async def start(self, reset_cycles=10, registers=None, enable=True, on_release=None):
        self.dut.rst.value = 1
        self._drive_idle()
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._host_loop())
        await self.pulse_reset(reset_cycles, on_release)
        if enable:
            await self.enable(registers)

    async def pulse_reset(self, cycles, on_release=None):
        # the clocked loop releases reset, so on_release drives the first cycle after it
        self.in_reset = True
        self.host.init_done_seen = False
        self.dut.rst.value = 1
        self.release_hooks = [on_release] if on_release else []
        self.reset_remaining = cycles
        while self.reset_remaining:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        self.in_reset = False

    def _drive_idle(self):
        dut = self.dut
        dut.s_axis_rx_hdr_tvalid.value = 0
        dut.s_axis_rx_hdr_tdata.value = 0
        dut.s_axis_rx_hdr_tuser.value = 0
        dut.m_axis_rx_desc_tready.value = 0
        dut.m_axis_tx_hdr_tready.value = 0
        dut.m_axis_tx_desc_tready.value = 0

    async def enable(self, registers=None):
        engine_config = Config()
        for name, value in (registers or {}).items():
            if name.lower() in vars(engine_config):
                setattr(engine_config, name.lower(), value)

        def expect_enabled_engine():
            # the engine's receive side, replayed by the model in the order headers were accepted
            self.shadow = Endpoint(self.local_id, self.incarnation, config=engine_config, name="shadow")
            self.shadow.record_alternatives = True
            self.rx.shadow = self.shadow
            self.tx.local_id = self.local_id
            self.tx.incarnation = self.incarnation
            self.tx.config = engine_config

        await self.host.start(self.local_id, self.incarnation, registers, before_enable=expect_enabled_engine)
        self.enabled = True
        self.progress()

    async def reset_engine(self, cycles=8, new_incarnation=None, restart=True):
        # the m_axi interconnect model is reset with the engine
        self.host_paused = True
        while self.host_busy:
            await RisingEdge(self.dut.clk)
        self.enabled = False
        self.epoch += 1

        def forget_engine_state():
            self.rx.reset()
            self.tx.reset()
            self.host.reset_state()
            self.command_backlog.clear()

        await self.pulse_reset(cycles, forget_engine_state)
        self.host_paused = False
        # the start sequence wants an incarnation other than the one before the reset
        self.incarnation = new_incarnation if new_incarnation is not None else self.incarnation + 1
        if restart:
            await self.enable()

    def progress(self):
        self.last_progress = self.cycle

    # traffic

    def post_rtl(self, dst_id, length, misalign=0, payload=None):
        cookie = self.rtl_cookie
        self.rtl_cookie += 1
        payload = payload_for(self.local_id, cookie, length) if payload is None else payload
        address = self.host.place_payload(payload, misalign)
        self.rtl_posted[cookie] = {"dst": dst_id, "payload": payload, "address": address, "epoch": self.epoch}
        self.command_backlog.append(Command(address=address, length=length, dst_id=dst_id, cookie=cookie))
        return cookie

    def post_raw_command(self, command):
        self.command_backlog.append(command)

    def post_peer(self, peer_id, length, cookie=None):
        peer = self.peers[peer_id]
        cookie = len(self.peer_posted) if cookie is None else cookie
        payload = payload_for(peer_id, cookie, length)
        peer.post(self.local_id, payload, cookie)
        self.peer_posted[(peer_id, cookie)] = {"payload": payload, "epoch": self.epoch}
        return cookie

    # the clocked loop

    async def _cycle_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle == 1:
                self.power_up_outputs = {
                    name: str(getattr(dut, name).value)[:32]
                    for name in ("m_axis_tx_hdr_tvalid", "m_axis_rx_desc_tvalid", "m_axis_tx_desc_tdata", "irq")
                }
            if str(dut.rst.value) != "0":
                # outputs hold reset values only from the second edge of a reset pulse
                self.reset_edges += 1
                self.register_progress = self.cycle
                if self.reset_edges > 1:
                    self._check_quiet_in_reset()
                self.rx.ready_driven = 0
                self.tx.hdr_ready_driven = 0
                self.tx.desc_ready_driven = 0
                if self.reset_remaining > 1:
                    self.reset_remaining -= 1
                    self._drive_idle()
                    continue
                self.reset_remaining = 0
                dut.rst.value = 0
                self._drive_idle()
                for hook in self.release_hooks:
                    hook()
                self.release_hooks = []
                continue
            self.reset_edges = 0
            if not self.host.init_done_seen:
                self._check_quiet_in_init()

            if self.rx.sample(self.cycle):
                self.progress()
            if self.tx.sample(self.cycle):
                self.progress()
            for packet in self.tx.out:
                self.fabric.send(packet, self.cycle)
            self.tx.out.clear()

            for packet in self.fabric.deliver(self.cycle):
                self.progress()
                destination = packet.header.dst_id
                if destination in self.peers:
                    self.peers[destination].receive(packet, self.cycle)
                elif destination == self.local_id:
                    if self.downlink is not None:
                        self.downlink.push(packet, self.cycle)
                    else:
                        self.rx.push(packet)
                else:
                    self.stray_packets.append(packet)
            if self.downlink is not None:
                for packet in self.downlink.step(self.cycle):
                    self.rx.push(packet)

            for peer_id, peer in self.peers.items():
                if self.link_free[peer_id] > self.cycle:
                    continue
                packet = peer.poll(self.cycle)
                if packet is None:
                    continue
                self.fabric.send(packet, self.cycle)
                self.link_free[peer_id] = self.cycle + wire_cycles(packet, LINK_BYTES_PER_CYCLE)

            self.rx.drive(self.offer_headers)
            self.tx.drive()
            for hook in self.cycle_hooks:
                hook(self.cycle)

            if self.cycle - self.last_progress > self.watchdog_cycles and self.outstanding_work():
                self.watchdog_error = f"no progress for {self.watchdog_cycles} cycles at cycle {self.cycle}"
                self.last_progress = self.cycle
                raise WatchdogError(self.watchdog_error)
            self._check_register_access()

    def _check_register_access(self):
        # the traffic watchdog sleeps while no message is outstanding, so register accesses have their own
        axil = self.host.axil
        if axil.read_if.idle() and axil.write_if.idle():
            self.register_progress = self.cycle
            return
        dut = self.dut
        for valid, ready in AXIL_CHANNELS:
            if str(getattr(dut, "s_axil_" + valid).value) == "1" and str(getattr(dut, "s_axil_" + ready).value) == "1":
                self.register_progress = self.cycle
                return
        if self.cycle - self.register_progress > REGISTER_STALL_CYCLES:
            self.watchdog_error = (f"register access with no AXI-Lite handshake for {REGISTER_STALL_CYCLES} cycles "
                                   f"at cycle {self.cycle}")
            self.register_progress = self.cycle
            raise WatchdogError(self.watchdog_error)

    def _check_quiet_in_reset(self):
        dut = self.dut
        for name in ("s_axis_rx_hdr_tready", "m_axis_rx_desc_tvalid", "m_axis_tx_hdr_tvalid", "m_axis_tx_desc_tvalid",
                     "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "s_axil_arready", "s_axil_awready",
                     "s_axil_wready", "s_axil_bvalid", "s_axil_rvalid", "irq"):
            value = getattr(dut, name).value
            if str(value) != "0":
                if len(self.reset_violations) < 20:
                    self.reset_violations.append(f"{name}={value} in reset at cycle {self.cycle}")

    def _check_quiet_in_init(self):
        dut = self.dut
        for name in ("s_axis_rx_hdr_tready", "m_axis_rx_desc_tvalid", "m_axis_tx_hdr_tvalid", "m_axis_tx_desc_tvalid",
                     "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "irq"):
            if str(getattr(dut, name).value) != "0" and len(self.reset_violations) < 20:
                self.reset_violations.append(f"{name}={getattr(dut, name).value} during init at cycle {self.cycle}")

    async def _host_loop(self):
        clk = self.dut.clk
        while True:
            await ClockCycles(clk, self.host_period)
            if self.in_reset or not self.enabled or self.host_paused:
                continue
            self.host_busy = True
            taken = self.host.take_completions()
            if taken:
                self.progress()
                if self.trace_file:
                    for completion in taken:
                        self.trace_file.write(f"{self.cycle:8d} cpl {completion.describe()}\n")
                await self.host.release_completions()
            if self.command_backlog and not self.host_paused:
                cmd_cons = await self.host.read("CMD_CONS")
                posted = False
                while self.command_backlog and self.host.ring_space(cmd_cons) > 0:
                    self.host.write_command(self.command_backlog.popleft())
                    posted = True
                if posted:
                    await self.host.ring_doorbell()
                    self.progress()
            self.host_busy = False

    # waiting

    def outstanding_work(self):
        if self.command_backlog or not self.fabric.empty() or self.rx.queue or self.rx.offered:
            return True
        if self.downlink is not None and not self.downlink.empty():
            return True
        if self.rx.outstanding or any(peer_sending(peer) for peer in self.peers.values()):
            return True
        current = [cookie for cookie, entry in self.rtl_posted.items() if entry["epoch"] == self.epoch]
        completed = {c.cookie for c in self.rtl_completions()}
        return any(cookie not in completed for cookie in current)

    def rtl_completions(self):
        return [c for c in self.host.completions if c.kind == defs.CPL_KIND_TX]

    async def drain(self, max_cycles=2_000_000, settle=200):
        start = self.cycle
        while self.outstanding_work():
            await ClockCycles(self.dut.clk, 64)
            if self.watchdog_error:
                raise WatchdogError(self.watchdog_error)
            if self.cycle - start > max_cycles:
                raise AssertionError(f"traffic did not drain in {max_cycles} cycles")
        await ClockCycles(self.dut.clk, settle)
        self.host.take_completions()
        return self.cycle - start

    # checks

    async def check_outcome(self, epoch=None, allow_peer_reset=False, replay=True, timer_answers=(), expect=None,
                            expect_engine=None):
        errors = self.rx.errors_with_fields + list(self.tx.errors) + list(self.reset_violations)
        errors += [f"packet to unknown endpoint: {p.header.describe()}" for p in self.stray_packets[:5]]
        if self.rx.outstanding:
            errors.append(f"{len(self.rx.outstanding)} payload headers got no verdict")
        if self.tx.unpaired():
            errors.append(f"{self.tx.unpaired()} headers or descriptors with no partner")
        for peer in self.peers.values():
            errors += [f"peer {peer.endpoint_id} malformed counts {peer.malformed}"] if any(peer.malformed) else []

        # engine as sender
        rtl_by_cookie = collections.defaultdict(list)
        for completion in self.rtl_completions():
            rtl_by_cookie[completion.cookie].append(completion)
        peer_deliveries = collections.defaultdict(list)
        for peer in self.peers.values():
            for delivery in peer.deliveries:
                if delivery.src_id == self.local_id:
                    peer_deliveries[(peer.endpoint_id, delivery.src_inc, delivery.msn)].append(delivery)
        for cookie, entry in self.rtl_posted.items():
            if epoch is not None and entry["epoch"] != epoch:
                continue
            completions = rtl_by_cookie.pop(cookie, [])
            if len(completions) != 1:
                errors.append(f"engine message {cookie:#x}: {len(completions)} completions")
                continue
            completion = completions[0]
            peer = self.peers[entry["dst"]]
            # expect_engine maps a cookie to a failed TX status, and such a message is never delivered
            failed = (expect_engine or {}).get(cookie)
            if failed is not None:
                deliveries = peer_deliveries.pop((entry["dst"], self.incarnation, completion.msn), [])
                if completion.status != failed or deliveries:
                    errors.append(f"engine message {cookie:#x}: {completion.describe()}, {len(deliveries)} "
                                  f"deliveries, expected status {failed} and none")
                continue
            expected = dict(status=defs.ST_OK, peer_id=entry["dst"], length=len(entry["payload"]),
                            peer_inc=peer.incarnation)
            seen = {key: getattr(completion, key) for key in expected}
            if seen != expected:
                errors.append(f"engine message {cookie:#x}: completion {completion.describe()}, expected {expected}")
                continue
            deliveries = peer_deliveries.pop((entry["dst"], self.incarnation, completion.msn), [])
            if len(deliveries) != 1 or deliveries[0].payload != entry["payload"]:
                errors.append(f"engine message {cookie:#x} msn {completion.msn}: {len(deliveries)} deliveries "
                              f"at peer {entry['dst']}, byte-exact {bool(deliveries) and deliveries[0].payload == entry['payload']}")
        for cookie, completions in rtl_by_cookie.items():
            if epoch is None or self.rtl_posted.get(cookie, {}).get("epoch") == epoch:
                errors.append(f"engine completion nobody expected: {[c.describe() for c in completions]}")
        if epoch is None:
            errors += [f"peer delivered a message the host never posted: {key}" for key in peer_deliveries]

        # engine as receiver
        rx_by_key = collections.defaultdict(list)
        for completion in self.host.completions:
            if completion.kind == defs.CPL_KIND_RX:
                rx_by_key[(completion.peer_id, completion.msn)].append(completion)
        delivered = collections.defaultdict(list)
        for src_id, msn, payload, rx_epoch in self.rx.delivered:
            if epoch is None or rx_epoch == epoch:
                delivered[(src_id, msn)].append(payload)
        for (peer_id, cookie), entry in self.peer_posted.items():
            if epoch is not None and entry["epoch"] != epoch:
                continue
            peer = self.peers[peer_id]
            peer_completions = [c for c in peer.completions if c.kind == defs.CPL_KIND_TX and c.cookie == cookie]
            if len(peer_completions) != 1:
                errors.append(f"peer {peer_id} message {cookie}: {len(peer_completions)} completions at the peer")
                continue
            completion = peer_completions[0]
            # expect maps (peer, cookie) to the peer's TX status and the engine's RX status (None: no RX completion)
            expected_end = (expect or {}).get((peer_id, cookie))
            if expected_end is not None and expected_end[0] != defs.ST_OK:
                payloads = delivered.pop((peer_id, completion.msn), [])
                cpls = rx_by_key.pop((peer_id, completion.msn), [])
                engine_statuses = [c.status for c in cpls]
                wanted = [] if expected_end[1] is None else [expected_end[1]]
                if completion.status != expected_end[0] or payloads or engine_statuses != wanted:
                    errors.append(f"peer {peer_id} message {cookie}: {completion.describe()}, {len(payloads)} "
                                  f"deliveries, engine RX statuses {engine_statuses}; expected peer status "
                                  f"{expected_end[0]} and engine {wanted}")
                continue
            if completion.status != defs.ST_OK:
                if not (allow_peer_reset and completion.status == defs.ST_PEER_RESET):
                    errors.append(f"peer {peer_id} message {cookie}: {completion.describe()}")
                continue
            payloads = delivered.pop((peer_id, completion.msn), [])
            if len(payloads) != 1 or payloads[0] != entry["payload"]:
                errors.append(f"peer {peer_id} message {cookie} msn {completion.msn}: {len(payloads)} deliveries, "
                              f"byte-exact {bool(payloads) and payloads[0] == entry['payload']}")
            cpls = rx_by_key.pop((peer_id, completion.msn), [])
            expected = dict(status=defs.ST_OK, length=len(entry["payload"]), peer_inc=peer.incarnation, cookie=0)
            if len(cpls) != 1 or {key: getattr(cpls[0], key) for key in expected} != expected:
                errors.append(f"peer {peer_id} message {cookie} msn {completion.msn}: engine RX completions "
                              f"{[c.describe() for c in cpls]}, expected one with {expected}")
        if epoch is None:
            errors += [f"engine delivered a message nobody posted: {key}" for key in delivered]
            errors += [f"engine RX completion nobody expected: {[c.describe() for c in cpls]}" for cpls in rx_by_key.values()]

        # receiver answers and counters against the model replay. Tests whose outcome hangs on the time a slot
        # is released or a timer fires turn the replay off, because the replay cannot follow that timing.
        if replay and self.rx.shadow is not None:
            self.rx.finish_replay()
            errors += self.rx.verdict_mismatches[:10]
            seen_answers = collections.Counter(
                answer_key(h) for _, h in self.tx.log if h.receiver and h.src_inc == self.incarnation
            )
            errors += answer_errors(self.rx.expected_answers, seen_answers, timer_answers, self.rx.loose_answers)
            if self.enabled:
                for name in ("RX_HEADERS", "RX_DELIVERED", "INC_MISMATCH", "STALE_INC", "DATA_DROPPED"):
                    seen = await self.host.read(name)
                    if seen != self.shadow.counters[name]:
                        errors.append(f"{name} = {seen}, model {self.shadow.counters[name]}")
                malformed = await self.host.read_malformed()
                if malformed != self.shadow.malformed:
                    errors.append(f"MALFORMED = {malformed}, model {self.shadow.malformed}")

        # counters and ring pointers
        if epoch is None and self.enabled:
            rx_ok = sum(1 for c in self.host.completions if c.kind == defs.CPL_KIND_RX and c.status == defs.ST_OK)
            counters = {name: await self.host.read(name) for name in ("RX_DELIVERED", "TX_COMPLETED", "CPL_PROD")}
            expected = {"RX_DELIVERED": rx_ok, "TX_COMPLETED": len(self.rtl_completions()), "CPL_PROD": self.host.cpl_cons}
            if counters != expected:
                errors.append(f"registers {counters}, expected {expected}")
        return errors

    def summary(self, cycles):
        rtl_bytes = sum(len(e["payload"]) for e in self.rtl_posted.values())
        peer_bytes = sum(len(e["payload"]) for e in self.peer_posted.values())
        return (
            f"engine sent {len(self.rtl_posted)} messages ({rtl_bytes} bytes), received {len(self.peer_posted)} "
            f"messages ({peer_bytes} bytes) in {cycles} cycles; rx headers {self.rx.stats['headers']}, "
            f"tx headers {self.tx.stats['headers']}, drops {self.rx.stats['dropped_packets']} "
            f"({self.rx.stats['dropped_without_room']} without completion room); model replay compared "
            f"{self.rx.stats['verdicts_compared']} verdicts and "
            f"{sum(self.rx.expected_answers.values()) + len(self.rx.loose_answers)} answers"
        )

    def count_headers(self, packet_type, code=None, direction="to_engine", flag=None):
        headers = self.rx.accepted_headers if direction == "to_engine" else [h for _, h in self.tx.log]
        return sum(
            1
            for header in headers
            if header.type == packet_type
            and (code is None or header.code == code)
            and (flag is None or getattr(header, flag))
        )


def peer_sending(peer):
    return bool(peer.outbound or peer.pending_commands or peer.control_queue or peer.resend_queue)
