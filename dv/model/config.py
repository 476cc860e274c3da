from dataclasses import dataclass, field

TIMER_MASK = 0x7FFF
GIVE_UP_CEILING = 1 << 15
TIMER_REGISTERS = ("resend_timeout", "probe_timeout", "backoff", "tombstone", "hole_timeout")


@dataclass
class Config:
    unsched_bytes: int = 98304
    grant_window: int = 98304
    grant_quantum: int = 16384
    prio_split: int = 4
    cutoff: list = field(default_factory=lambda: [1024, 8192, 65536, 1048576, 1048576, 1048576, 1048576])
    inbound_limit: int = 1024
    data_gap: int = 2
    tick_cycles: int = 107
    resend_timeout: int = 100
    resend_rounds: int = 8
    probe_timeout: int = 15
    probe_limit: int = 8
    backoff: int = 10
    busy_limit: int = 16
    tombstone: int = 368
    hole_timeout: int = 384

    # the timer registers hold 15 bits, and bit 15 of a write is ignored
    def __post_init__(self):
        for name in TIMER_REGISTERS:
            setattr(self, name, getattr(self, name) & TIMER_MASK)

    # saturated, so that an age checked at least every 2^15 ticks cannot wrap past it
    @property
    def give_up(self):
        return min(self.probe_limit * self.probe_timeout, GIVE_UP_CEILING)


# register map, byte addresses
REG = {
    "ID": 0x000,
    "CTRL": 0x004,
    "STATUS": 0x008,
    "ERROR": 0x00C,
    "LOCAL_ID": 0x010,
    "INCARNATION": 0x014,
    "UNSCHED_BYTES": 0x018,
    "GRANT_WINDOW": 0x01C,
    "GRANT_QUANTUM": 0x020,
    "PRIO_SPLIT": 0x024,
    "CUTOFF0": 0x028,
    "INBOUND_LIMIT": 0x044,
    "DATA_GAP": 0x048,
    "TICK_CYCLES": 0x04C,
    "RESEND_TIMEOUT": 0x050,
    "RESEND_ROUNDS": 0x054,
    "PROBE_TIMEOUT": 0x058,
    "PROBE_LIMIT": 0x05C,
    "BACKOFF": 0x060,
    "BUSY_LIMIT": 0x064,
    "TOMBSTONE": 0x068,
    "HOLE_TIMEOUT": 0x06C,
    "CMD_BASE_LO": 0x080,
    "CMD_BASE_HI": 0x084,
    "CMD_SIZE": 0x088,
    "CMD_PROD": 0x08C,
    "CMD_CONS": 0x090,
    "CPL_BASE_LO": 0x0A0,
    "CPL_BASE_HI": 0x0A4,
    "CPL_SIZE": 0x0A8,
    "CPL_PROD": 0x0AC,
    "CPL_CONS": 0x0B0,
    "IRQ_ENABLE": 0x0C0,
    "IRQ_STATUS": 0x0C4,
    "IRQ_THRESHOLD": 0x0C8,
}

COUNTERS = [
    "RX_HEADERS",
    "TX_HEADERS",
    "RX_DELIVERED",
    "TX_COMPLETED",
    "BUSY_SENT",
    "DATA_DROPPED",
    "CTRL_DROPPED",
    "RETRANSMITTED",
    "INC_MISMATCH",
    "STALE_INC",
    "BAD_COMMAND",
]
for _index, _name in enumerate(COUNTERS):
    REG[_name] = 0x100 + 4 * _index

MALFORMED_BASE = 0x140

ID_VALUE = 0x424C4E01
STATUS_INIT_DONE = 1 << 0
STATUS_IDLE = 1 << 1
CTRL_ENABLE = 1 << 0
ERROR_BAD_COMMAND = 1 << 2

# reset values of the read-write registers, as the register table gives them
RESET_VALUES = {
    "ID": ID_VALUE,
    "CTRL": 0,
    "ERROR": 0,
    "LOCAL_ID": 0,
    "INCARNATION": 0,
    "UNSCHED_BYTES": 98304,
    "GRANT_WINDOW": 98304,
    "GRANT_QUANTUM": 16384,
    "PRIO_SPLIT": 4,
    "INBOUND_LIMIT": 1024,
    "DATA_GAP": 2,
    "TICK_CYCLES": 107,
    "RESEND_TIMEOUT": 100,
    "RESEND_ROUNDS": 8,
    "PROBE_TIMEOUT": 15,
    "PROBE_LIMIT": 8,
    "BACKOFF": 10,
    "BUSY_LIMIT": 16,
    "TOMBSTONE": 368,
    "HOLE_TIMEOUT": 384,
    "CMD_SIZE": 0,
    "CMD_PROD": 0,
    "CMD_CONS": 0,
    "CPL_SIZE": 0,
    "CPL_PROD": 0,
    "CPL_CONS": 0,
    "IRQ_ENABLE": 0,
    "IRQ_STATUS": 0,
    "IRQ_THRESHOLD": 1,
}
