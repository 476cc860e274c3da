import collections
import logging
import random

from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam

from model import defs
from model.config import MALFORMED_BASE, REG, STATUS_INIT_DONE
from model.wire import Command, decode_completion, encode_command

CMD_ENTRY_BYTES = 32
CPL_ENTRY_BYTES = 32
CMD_RING_BASE = 0x1000_0000
CPL_RING_BASE = 0x2000_0000
PAYLOAD_BASE = 0x4000_0000


def pause_generator(seed, ready_percent):
    rng = random.Random(seed)
    while True:
        yield rng.randrange(100) >= ready_percent


class Host:
    def __init__(self, dut, cmd_size_log2=8, cpl_size_log2=10):
        self.dut = dut
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst, size=2**32)
        for interface in (self.axil.write_if, self.axil.read_if, self.ram.write_if, self.ram.read_if):
            interface.log.setLevel(logging.WARNING)
        self.cmd_size_log2 = cmd_size_log2
        self.cpl_size_log2 = cpl_size_log2
        self.next_payload = PAYLOAD_BASE
        self.init_done_seen = False
        self.reset_state()

    def reset_state(self):
        self.cmd_prod = 0
        self.cpl_cons = 0
        self.completions = []
        self.bad_phase = 0

    def set_backpressure(self, seed, ready_percent):
        channels = [
            self.ram.write_if.aw_channel,
            self.ram.write_if.w_channel,
            self.ram.write_if.b_channel,
            self.ram.read_if.ar_channel,
            self.ram.read_if.r_channel,
        ]
        for index, channel in enumerate(channels):
            channel.set_pause_generator(pause_generator(seed + index, ready_percent))

    # registers

    async def read(self, name_or_address):
        address = REG[name_or_address] if isinstance(name_or_address, str) else name_or_address
        return await self.axil.read_dword(address)

    async def write(self, name_or_address, value):
        address = REG[name_or_address] if isinstance(name_or_address, str) else name_or_address
        await self.axil.write_dword(address, value)

    async def read_malformed(self):
        return [await self.read(MALFORMED_BASE + 4 * index) for index in range(defs.MALF_N)]

    async def wait_init_done(self, limit_cycles=20000):
        for _ in range(limit_cycles // 16):
            if (await self.read("STATUS")) & STATUS_INIT_DONE:
                self.init_done_seen = True
                return
            for _ in range(16):
                await RisingEdge(self.dut.clk)
        raise AssertionError(f"STATUS.INIT_DONE not set within {limit_cycles} cycles")

    async def start(self, local_id, incarnation, registers=None, before_enable=None):
        await self.wait_init_done()
        await self.write("LOCAL_ID", local_id)
        await self.write("INCARNATION", incarnation)
        await self.write("CMD_BASE_LO", CMD_RING_BASE & 0xFFFFFFFF)
        await self.write("CMD_BASE_HI", CMD_RING_BASE >> 32)
        await self.write("CMD_SIZE", self.cmd_size_log2)
        await self.write("CPL_BASE_LO", CPL_RING_BASE & 0xFFFFFFFF)
        await self.write("CPL_BASE_HI", CPL_RING_BASE >> 32)
        await self.write("CPL_SIZE", self.cpl_size_log2)
        for name, value in (registers or {}).items():
            await self.write(name, value)
        # stale entries of an earlier run would pass the phase check
        self.ram.write(CPL_RING_BASE, bytes(CPL_ENTRY_BYTES << self.cpl_size_log2))
        if before_enable:
            before_enable()
        await self.write("CTRL", 1)

    # payload buffers

    def place_payload(self, payload, misalign=0):
        address = self.next_payload + misalign
        self.ram.write(address, payload)
        self.next_payload = (address + len(payload) + 0x1000 + 63) & ~63
        return address

    def read_payload(self, address, length):
        return self.ram.read(address, length)

    # command ring

    def ring_space(self, cmd_cons):
        return (1 << self.cmd_size_log2) - ((self.cmd_prod - cmd_cons) & 0xFFFFFFFF)

    def write_command(self, command):
        index = self.cmd_prod & ((1 << self.cmd_size_log2) - 1)
        word = encode_command(command)
        self.ram.write(CMD_RING_BASE + index * CMD_ENTRY_BYTES, word.to_bytes(CMD_ENTRY_BYTES, "little"))
        self.cmd_prod = (self.cmd_prod + 1) & 0xFFFFFFFF

    async def ring_doorbell(self):
        await self.write("CMD_PROD", self.cmd_prod)

    # completion ring

    def take_completions(self):
        taken = []
        mask = (1 << self.cpl_size_log2) - 1
        while True:
            index = self.cpl_cons & mask
            word = int.from_bytes(self.ram.read(CPL_RING_BASE + index * CPL_ENTRY_BYTES, CPL_ENTRY_BYTES), "little")
            completion, phase = decode_completion(word)
            expected_phase = 1 - ((self.cpl_cons >> self.cpl_size_log2) & 1)
            if phase != expected_phase:
                break
            taken.append(completion)
            self.cpl_cons = (self.cpl_cons + 1) & 0xFFFFFFFF
        self.completions.extend(taken)
        return taken

    async def release_completions(self):
        await self.write("CPL_CONS", self.cpl_cons)


class CompletionRing:
    """The completion ring as the engine sees it, from its m_axi writes and the CPL_CONS writes on s_axil."""

    def __init__(self, dut, host):
        self.dut = dut
        self.host = host
        self.reset()

    def reset(self):
        self.bursts = {}
        self.lite_addresses = []
        self.lite_data = []
        self.written = 0
        self.prod = 0
        self.cons = 0
        self.last_full_cycle = None
        self.written_at_full = None

    def _handshake(self, valid, ready):
        return str(getattr(self.dut, valid).value) == "1" and str(getattr(self.dut, ready).value) == "1"

    def _value(self, name):
        value = getattr(self.dut, name).value
        return int(value) if value.is_resolvable else None

    def sample(self, cycle):
        if self._handshake("m_axi_awvalid", "m_axi_awready"):
            ident = self._value("m_axi_awid")
            self.bursts.setdefault(ident, collections.deque()).append(self._value("m_axi_awlen") + 1)
        if self._handshake("m_axi_wvalid", "m_axi_wready"):
            self.written += 1
        if self._handshake("m_axi_bvalid", "m_axi_bready"):
            waiting = self.bursts.get(self._value("m_axi_bid"))
            if waiting:
                self.prod += waiting.popleft()

        # CPL_CONS takes effect once both halves of its register write are in
        if self._handshake("s_axil_awvalid", "s_axil_awready"):
            self.lite_addresses.append(self._value("s_axil_awaddr"))
        if self._handshake("s_axil_wvalid", "s_axil_wready"):
            self.lite_data.append(self._value("s_axil_wdata"))
        while self.lite_addresses and self.lite_data:
            address, data = self.lite_addresses.pop(0), self.lite_data.pop(0)
            if address is not None and address & 0xFFF == REG["CPL_CONS"] and data is not None:
                self.cons = data

        if self.full():
            self.last_full_cycle = cycle
            self.written_at_full = self.written

    def full(self):
        return (self.prod - self.cons) & 0xFFFFFFFF >= 1 << self.host.cpl_size_log2

    def entries_since_full(self):
        """Completion entries written since the ring was last full, or None if it never was."""
        if self.written_at_full is None:
            return None
        return self.written - self.written_at_full
