from . import defs

MTU = defs.MTU


def serial_newer(a, b):
    return a != b and ((a - b) % (1 << defs.INC_W)) < (1 << (defs.INC_W - 1))


def expected_receiver_flag(header):
    # None where either side may send it
    if header.type == defs.DATA:
        return 0
    if header.type in (defs.GRANT, defs.RESEND):
        return 1
    if header.type == defs.BUSY:
        if header.code in (defs.BUSY_NO_ROOM, defs.BUSY_WINDOW, defs.BUSY_WAITING):
            return 1
        if header.code == defs.BUSY_NOT_SENT:
            return 0
    if header.type == defs.ACK and header.code == defs.ACK_OK:
        return 1
    # ACK ABORTED and ACK UNKNOWN come from either side
    return None


def malformed_reason(header, payload_bytes, local_id):
    if header.version != defs.VERSION:
        return "VERSION"

    if header.type not in defs.TYPE_NAMES:
        return "TYPE"

    if header.src_id >= defs.N_EP or header.dst_id != local_id or header.src_inc == 0:
        return "ENDPOINT"

    if header.msg_len == 0 or header.msg_len > defs.MAX_MSG_BYTES:
        return "MSG_LEN"

    flags_bad = header.reserved_flags != 0
    if header.urgent and header.type != defs.RESEND:
        flags_bad = True
    if header.type != defs.DATA and (header.probe or header.retransmit):
        flags_bad = True
    if header.probe and header.retransmit:
        flags_bad = True
    receiver = expected_receiver_flag(header)
    if receiver is not None and header.receiver != receiver:
        flags_bad = True
    if flags_bad:
        return "FLAGS"

    code_limit = {defs.DATA: 0, defs.GRANT: 0, defs.RESEND: defs.RESEND_LOST, defs.ACK: 2, defs.BUSY: 3}[header.type]
    if header.code > code_limit:
        return "CODE"

    if header.type == defs.DATA and (header.offset % MTU != 0 or header.offset >= header.msg_len):
        return "OFFSET"

    if header.type == defs.DATA and not header.probe:
        if header.length != min(MTU, header.msg_len - header.offset) or payload_bytes != header.length:
            return "PAYLOAD_LEN"
    elif header.type == defs.DATA:
        if header.length != 0 or payload_bytes != 0:
            return "PAYLOAD_LEN"
    elif payload_bytes != 0:
        return "PAYLOAD_LEN"

    if header.type == defs.GRANT:
        offset = header.offset
        if offset == 0 or offset > header.msg_len or (offset % MTU != 0 and offset != header.msg_len):
            return "GRANT"

    if header.type == defs.RESEND:
        end = header.offset + header.length
        if (
            header.length == 0
            or header.offset % MTU != 0
            or end > header.msg_len
            or (end % MTU != 0 and end != header.msg_len)
        ):
            return "RANGE"

    return None
