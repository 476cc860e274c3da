import pathlib
import re

INCLUDE_FILE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "include" / "bln_defs.vh"

_DEFINE = re.compile(r"^\s*`define\s+BLN_(\w+)\s+(.+?)\s*(//.*)?$")
_RANGE = re.compile(r"^(\d+):(\d+)$")
_SIZED = re.compile(r"^\d+'[dD](\d+)$")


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

    def __repr__(self):
        return f"[{self.high}:{self.low}]"


def _parse(path):
    fields = {}
    values = {}
    for line in path.read_text().splitlines():
        match = _DEFINE.match(line)
        if not match:
            continue
        name, text = match.group(1), match.group(2).strip()
        if name.endswith("_VH"):
            continue
        bit_range = _RANGE.match(text)
        sized = _SIZED.match(text)
        if bit_range:
            fields[name] = Field(int(bit_range.group(1)), int(bit_range.group(2)))
        elif sized:
            values[name] = int(sized.group(1))
        elif text.isdigit():
            values[name] = int(text)
            if name.startswith(("HDR_FLAG_", "TX_TUSER_HAS")):
                fields[name] = Field(int(text), int(text))
    return fields, values


FIELDS, VALUES = _parse(INCLUDE_FILE)


def field(name):
    return FIELDS[name]


def value(name):
    return VALUES[name]


# sizes
MTU = value("MTU")
MAX_MSG_BYTES = value("MAX_MSG_BYTES")
PKTS_PER_MSG = value("PKTS_PER_MSG")
N_EP = value("N_EP")
N_SLOTS = value("N_SLOTS")
GEN_W = value("GEN_W")
MSN_W = value("MSN_W")
INC_W = value("INC_W")
WINDOW = value("WINDOW_BITS")
VERSION = value("VERSION")

# packet types
DATA = value("TYPE_DATA")
GRANT = value("TYPE_GRANT")
RESEND = value("TYPE_RESEND")
ACK = value("TYPE_ACK")
BUSY = value("TYPE_BUSY")
TYPE_NAMES = {DATA: "DATA", GRANT: "GRANT", RESEND: "RESEND", ACK: "ACK", BUSY: "BUSY"}

# codes
ACK_OK = value("ACK_OK")
ACK_ABORTED = value("ACK_ABORTED")
ACK_UNKNOWN = value("ACK_UNKNOWN")
BUSY_NO_ROOM = value("BUSY_NO_ROOM")
BUSY_WINDOW = value("BUSY_WINDOW")
BUSY_WAITING = value("BUSY_WAITING")
BUSY_NOT_SENT = value("BUSY_NOT_SENT")
RESEND_UNSEEN = value("RESEND_UNSEEN")
RESEND_LOST = value("RESEND_LOST")

# rx descriptor kinds
RXD_STORE = value("RXD_STORE")
RXD_DROP = value("RXD_DROP")
RXD_END = value("RXD_END")
RXD_STORE_END = value("RXD_STORE_END")

# completion status and kind
ST_OK = value("ST_OK")
ST_TIMEOUT = value("ST_TIMEOUT")
ST_PEER_ABORTED = value("ST_PEER_ABORTED")
ST_PEER_RESET = value("ST_PEER_RESET")
ST_NO_ROOM = value("ST_NO_ROOM")
ST_BAD_COMMAND = value("ST_BAD_COMMAND")
STATUS_NAMES = {
    ST_OK: "OK",
    ST_TIMEOUT: "TIMEOUT",
    ST_PEER_ABORTED: "PEER_ABORTED",
    ST_PEER_RESET: "PEER_RESET",
    ST_NO_ROOM: "NO_ROOM",
    ST_BAD_COMMAND: "BAD_COMMAND",
}
CPL_KIND_TX = value("CPL_KIND_TX")
CPL_KIND_RX = value("CPL_KIND_RX")

# malformed reasons, in checking order
MALF_ORDER = ["VERSION", "TYPE", "ENDPOINT", "MSG_LEN", "FLAGS", "CODE", "OFFSET", "PAYLOAD_LEN", "GRANT", "RANGE"]
MALF_INDEX = {name: value("MALF_" + name) for name in MALF_ORDER}
MALF_N = value("MALF_N")
