from dataclasses import dataclass, replace

from . import defs

F = defs.FIELDS


@dataclass
class Header:
    version: int = defs.VERSION
    type: int = defs.DATA
    priority: int = 0
    retransmit: int = 0
    probe: int = 0
    receiver: int = 0
    urgent: int = 0
    reserved_flags: int = 0
    src_id: int = 0
    dst_id: int = 0
    src_inc: int = 0
    dst_inc: int = 0
    msn: int = 0
    handle: int = 0
    msg_len: int = 0
    offset: int = 0
    length: int = 0
    code: int = 0
    grant_priority: int = 0
    attempt: int = 0
    echo_inc: int = 0
    reserved: int = 0
    reserved_high: int = 0

    def copy(self, **changes):
        return replace(self, **changes)

    @property
    def handle_slot(self):
        return F["HDR_HANDLE_SLOT"].get(self.handle << F["HDR_HANDLE"].low)

    @property
    def handle_gen(self):
        return F["HDR_HANDLE_GEN"].get(self.handle << F["HDR_HANDLE"].low)

    def describe(self):
        name = defs.TYPE_NAMES.get(self.type, f"type{self.type}")
        if self.version != defs.VERSION:
            name = f"v{self.version} {name}"
        if self.reserved_flags:
            name = f"{name} rsvd{self.reserved_flags}"
        flags = "".join(letter for letter, bit in (("R", self.retransmit), ("P", self.probe), ("V", self.receiver), ("U", self.urgent)) if bit)
        return (
            f"{name}{'/' + flags if flags else ''} {self.src_id}->{self.dst_id} inc {self.src_inc}->{self.dst_inc} "
            f"msn {self.msn} h {self.handle:#x} len {self.msg_len} off {self.offset} n {self.length} code {self.code}"
            f"{f' att {self.attempt}' if self.attempt else ''}{f' echo {self.echo_inc}' if self.echo_inc else ''}"
        )


_HEADER_FIELDS = [
    ("version", "HDR_VERSION"),
    ("type", "HDR_TYPE"),
    ("priority", "HDR_PRIO"),
    ("retransmit", "HDR_FLAG_RETRANSMIT"),
    ("probe", "HDR_FLAG_PROBE"),
    ("receiver", "HDR_FLAG_RECEIVER"),
    ("urgent", "HDR_FLAG_URGENT"),
    ("reserved_flags", "HDR_FLAGS_RSVD"),
    ("src_id", "HDR_SRC_ID"),
    ("dst_id", "HDR_DST_ID"),
    ("src_inc", "HDR_SRC_INC"),
    ("dst_inc", "HDR_DST_INC"),
    ("msn", "HDR_MSN"),
    ("handle", "HDR_HANDLE"),
    ("msg_len", "HDR_MSG_LEN"),
    ("offset", "HDR_OFFSET"),
    ("length", "HDR_LENGTH"),
    ("code", "HDR_CODE"),
    ("grant_priority", "HDR_GRANT_PRIO"),
    ("attempt", "HDR_ATTEMPT"),
    ("echo_inc", "HDR_ECHO_INC"),
    ("reserved", "HDR_RSVD_LO"),
    ("reserved_high", "HDR_RSVD_HI"),
]


def encode_header(header):
    word = 0
    for attribute, name in _HEADER_FIELDS:
        word = F[name].put(word, getattr(header, attribute))
    return word


def decode_header(word):
    return Header(**{attribute: F[name].get(word) for attribute, name in _HEADER_FIELDS})


@dataclass
class Packet:
    header: Header
    payload: bytes = b""
    # fabric bookkeeping
    serial: int = 0
    duplicate: bool = False


# rx descriptor
@dataclass
class RxDescriptor:
    kind: int
    status: int
    handle: int
    src_id: int
    src_inc: int
    msn: int
    offset: int
    length: int


_RXD_FIELDS = [
    ("kind", "RXD_KIND"),
    ("status", "RXD_STATUS"),
    ("handle", "RXD_HANDLE"),
    ("src_id", "RXD_SRC_ID"),
    ("src_inc", "RXD_SRC_INC"),
    ("msn", "RXD_MSN"),
    ("offset", "RXD_OFFSET"),
    ("length", "RXD_LENGTH"),
]


def decode_rx_descriptor(word):
    return RxDescriptor(**{attribute: F[name].get(word) for attribute, name in _RXD_FIELDS})


def encode_rx_descriptor(descriptor):
    word = 0
    for attribute, name in _RXD_FIELDS:
        word = F[name].put(word, getattr(descriptor, attribute))
    return word


# tx payload descriptor
@dataclass
class TxDescriptor:
    address: int
    length: int
    tag: int
    incarnation: int


def decode_tx_descriptor(word):
    return TxDescriptor(
        address=F["TXD_ADDR"].get(word),
        length=F["TXD_LENGTH"].get(word),
        tag=F["TXD_TAG"].get(word),
        incarnation=F["TXD_INC"].get(word),
    )


# command ring entry
@dataclass
class Command:
    address: int
    length: int
    dst_id: int
    cookie: int
    flags: int = 0


def encode_command(command):
    word = 0
    word = F["CMD_ADDR"].put(word, command.address)
    word = F["CMD_LENGTH"].put(word, command.length)
    word = F["CMD_DST_ID"].put(word, command.dst_id)
    word = F["CMD_FLAGS"].put(word, command.flags)
    word = F["CMD_COOKIE"].put(word, command.cookie)
    return word


# completion, as the model produces it and as the ring holds it
@dataclass(frozen=True)
class Completion:
    kind: int
    status: int
    cookie: int = 0
    msn: int = 0
    peer_id: int = 0
    length: int = 0
    peer_inc: int = 0

    def describe(self):
        kind = {defs.CPL_KIND_TX: "TX", defs.CPL_KIND_RX: "RX"}.get(self.kind, f"kind{self.kind}")
        status = defs.STATUS_NAMES.get(self.status, f"status{self.status}")
        return (
            f"{kind} {status} cookie {self.cookie:#x} msn {self.msn} peer {self.peer_id} "
            f"len {self.length} peer_inc {self.peer_inc}"
        )


def decode_completion(word):
    return (
        Completion(
            kind=F["CPL_KIND"].get(word),
            status=F["CPL_STATUS"].get(word),
            cookie=F["CPL_COOKIE"].get(word),
            msn=F["CPL_MSN"].get(word),
            peer_id=F["CPL_PEER_ID"].get(word),
            length=F["CPL_MSG_LEN"].get(word),
            peer_inc=F["CPL_PEER_INC"].get(word),
        ),
        (word >> defs.value("CPL_PHASE")) & 1,
    )
