import pathlib
import re

INCLUDE_FILE = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "include" / "bln_defs.vh"

_DEFINE = re.compile(r"^\s*`define\s+BLN_(\w+)\s+(\S+)")
_RANGE = re.compile(r"^(\d+):(\d+)$")
_SIZED = re.compile(r"^\d+'[dDhH]([0-9a-fA-F]+)$")

# single-bit fields are written as a bare bit number in the include file
_BIT_FIELDS = ("HDR_FLAG_", "IOP_RETRANSMIT", "LOC_WAY", "LOC_BANK", "LOC_CAM", "CREQ_FLAG_", "PCTL_FLAG_", "TX_TUSER_HAS", "CPL_PHASE")


class Field:
    def __init__(self, high, low):
        self.high = high
        self.low = low
        self.width = high - low + 1
        self.mask = (1 << self.width) - 1

    def get(self, word):
        return (word >> self.low) & self.mask

    def put(self, word, value):
        return (word & ~(self.mask << self.low)) | ((value & self.mask) << self.low)


def _parse(path):
    fields = {}
    values = {}
    for line in path.read_text().splitlines():
        match = _DEFINE.match(line)
        if not match or match.group(1).endswith("_VH"):
            continue
        name, text = match.group(1), match.group(2)
        bit_range = _RANGE.match(text)
        sized = _SIZED.match(text)
        if bit_range:
            fields[name] = Field(int(bit_range.group(1)), int(bit_range.group(2)))
        elif text.isdigit() and name.startswith(_BIT_FIELDS):
            fields[name] = Field(int(text), int(text))
        elif sized:
            base = 16 if "'h" in text.lower() else 10
            values[name] = int(sized.group(1), base)
        elif text.isdigit():
            values[name] = int(text)
    return fields, values


FIELDS, VALUES = _parse(INCLUDE_FILE)


def F(name):
    return FIELDS[name]


def V(name):
    return VALUES[name]


def pack(prefix, **items):
    word = 0
    for name, value in items.items():
        word = FIELDS[f"{prefix}_{name.upper()}"].put(word, value)
    return word


def unpack(prefix, word, names):
    return {name: FIELDS[f"{prefix}_{name.upper()}"].get(word) for name in names}


MTU = V("MTU")
MAX_MSG = V("MAX_MSG_BYTES")
N_EP = V("N_EP")
N_SLOTS = V("N_SLOTS")
WINDOW = V("WINDOW_BITS")
MSN_MASK = (1 << V("MSN_W")) - 1
INC_MASK = (1 << V("INC_W")) - 1
TIME_MASK = (1 << V("TIME_W")) - 1
KEY_W = V("KEY_W")
VERSION = V("VERSION")

DATA = V("TYPE_DATA")
GRANT = V("TYPE_GRANT")
RESEND = V("TYPE_RESEND")
ACK = V("TYPE_ACK")
BUSY = V("TYPE_BUSY")

ACK_OK = V("ACK_OK")
ACK_ABORTED = V("ACK_ABORTED")
ACK_UNKNOWN = V("ACK_UNKNOWN")
BUSY_NO_ROOM = V("BUSY_NO_ROOM")
BUSY_WINDOW = V("BUSY_WINDOW")
BUSY_WAITING = V("BUSY_WAITING")
BUSY_NOT_SENT = V("BUSY_NOT_SENT")
RESEND_RANGE = V("RESEND_RANGE")
RESEND_UNSEEN = V("RESEND_UNSEEN")
RESEND_LOST = V("RESEND_LOST")

RXD_STORE = V("RXD_STORE")
RXD_DROP = V("RXD_DROP")
RXD_END = V("RXD_END")
RXD_STORE_END = V("RXD_STORE_END")
ST_OK = V("ST_OK")
CPL_KIND_RX = V("CPL_KIND_RX")

IOP_NEW = V("IOP_NEW")
IOP_DATA = V("IOP_DATA")
IOP_PROBE = V("IOP_PROBE")
IOP_PEER_ABORT = V("IOP_PEER_ABORT")
IOP_PEER_UNKNOWN = V("IOP_PEER_UNKNOWN")
IOP_NOT_SENT = V("IOP_NOT_SENT")

MALF_N = V("MALF_N")
MALF_ORDER = ["VERSION", "TYPE", "ENDPOINT", "MSG_LEN", "FLAGS", "CODE", "OFFSET", "PAYLOAD_LEN", "GRANT", "RANGE"]
MALF_INDEX = {name: V("MALF_" + name) for name in MALF_ORDER}

# lookup geometry of the specification (two banks of 512 buckets by 2 ways, 16-entry CAM)
BUCKETS = 1 << F("LOC_INDEX").width
WAYS = 2
CAM_ENTRIES = 16
CONTROL_PRIORITY = 7
