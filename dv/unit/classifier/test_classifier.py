import collections
import itertools
import os
import pathlib

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from classifier_env import HASHES, ClassifierBench, TestFailure, value_of
from classifier_model import *  # noqa: F401,F403
from classifier_model import header_word, rx_tuser, specified_index

SOURCE_INC = 0x0101
MULTI = 3 * MTU
# entries of the completion queue
CPL_QUEUE = 16
RESULTS = pathlib.Path(os.environ.get("CLASSIFIER_RESULTS", "classifier_results.txt"))


def data(bench, src, msn, msg_len, offset=0, inc=SOURCE_INC, probe=0, retransmit=0, handle=0x155, dst_inc=None,
         pkt_handle=None, **override):
    length = 0 if probe else min(MTU, msg_len - offset)
    fields = dict(version=VERSION, type=DATA, prio=3, flag_probe=probe, flag_retransmit=retransmit, src_id=src,
                  dst_id=bench.config.local_id, src_inc=inc,
                  dst_inc=bench.config.incarnation if dst_inc is None else dst_inc, msn=msn, handle=handle,
                  msg_len=msg_len, offset=offset, length=length)
    payload = override.pop("payload", length)
    fields.update(override)
    tuser = rx_tuser(bench.tag & 0xFFFF if pkt_handle is None else pkt_handle, payload)
    return header_word(**fields), tuser


def control(bench, kind, code, receiver, src, msn, msg_len=MULTI, inc=SOURCE_INC, offset=0, length=0, grant_prio=0,
            dst_inc=None, handle=0x2A7, payload=0, **override):
    fields = dict(version=VERSION, type=kind, prio=7, flag_receiver=receiver, src_id=src, dst_id=bench.config.local_id,
                  src_inc=inc, dst_inc=bench.config.incarnation if dst_inc is None else dst_inc, msn=msn,
                  handle=handle, msg_len=msg_len, offset=offset, length=length, code=code, grant_prio=grant_prio)
    fields.update(override)
    return header_word(**fields), rx_tuser(bench.tag & 0xFFFF, payload)


def send(bench, pair):
    return bench.send(*pair)


async def setup(dut, seed, learn=True):
    bench = ClassifierBench(dut, seed)
    await bench.start()
    cocotb.start_soon(watchdog(bench))
    if learn and not (HASHES.known(0) and HASHES.known(1)):
        await learn_hashes(bench)
        await bench.reset()
    bench.errors.clear()
    return bench


# the longest test runs about 28,000 cycles
TEST_CYCLE_BUDGET = 90_000


async def watchdog(bench, limit=TEST_CYCLE_BUDGET):
    while bench.cycle < limit:
        await RisingEdge(bench.dut.clk)
    raise TestFailure(f"cycle watchdog: test still running after {limit} cycles, "
                      f"{len(bench.inputs)} headers not yet accepted")


def report(line):
    with RESULTS.open("a") as handle:
        handle.write(line + "\n")


def first_entry(bench, src, msn):
    for entry in bench.model.entries:
        if entry.src_id == src and entry.msn == msn:
            return entry
    raise TestFailure(f"no live entry for source {src} MSN {msn}")


async def allocate(bench, key, inc=SOURCE_INC, msg_len=MULTI):
    src, low = key >> 10, key & 0x3FF
    msn = bench.model.free_msn(src, low, inc)
    if msn is None:
        return None
    send(bench, data(bench, src, msn, msg_len, inc=inc))
    return src, msn


async def release_all(bench):
    for entry in list(bench.model.entries):
        bench.emulator.release(entry)
    await bench.drain()


async def learn_hashes(bench):
    """the bank hashes are learned from the locations the design gives, then held to the specification's"""
    bench.emulator.auto = False
    keys = [0] + [1 << bit for bit in range(KEY_W)]
    for key in keys:
        await allocate(bench, key)
        await bench.drain()
        await release_all(bench)
    if not HASHES.known(0):
        raise TestFailure("bank 0 hash not learned")
    kernel = [d for d in range(1, 1 << 12) if HASHES.index(0, d) == HASHES.index(0, 0)][:2]
    if len(kernel) < 2:
        kernel = [d for d in range(1, 1 << KEY_W) if HASHES.index(0, d) == HASHES.index(0, 0)][:2]
    await bench.reset()
    for key in keys:
        trio = [key ^ kernel[0], key ^ kernel[1], key]
        if any(bench.model.free_msn(k >> 10, k & 0x3FF) is None for k in trio):
            await bench.reset()
        for k in trio:
            await allocate(bench, k)
        await bench.drain()
        await release_all(bench)
    if not HASHES.known(1):
        raise TestFailure("bank 1 hash not learned")
    for bank in (0, 1):
        for key in keys:
            if HASHES.index(bank, key) != specified_index(bank, key):
                raise TestFailure(f"bank {bank} index of key {key:#07x} is {HASHES.index(bank, key)}, "
                                  f"the specification gives {specified_index(bank, key)}")
    sample = [(key, HASHES.index(0, key), HASHES.index(1, key)) for key in (0x12345, 0xABCDE)]
    bench.dut._log.info(f"learned bank hashes, samples (key, bank 0, bank 1): {sample}")
    bench.emulator.auto = True


@cocotb.test()
async def test_alias_keys(dut):
    """two live messages with aliasing keys, and one MSN under two source incarnations"""
    bench = await setup(dut, 11)
    bench.emulator.auto = False
    src = 3
    for first, second in [(5, 5 + 1024), (1030, 6)]:
        for packet in range(3):
            send(bench, data(bench, src, first, MULTI, packet * MTU, handle=0x111))
            send(bench, data(bench, src, second, MULTI, packet * MTU, handle=0x222))
        send(bench, data(bench, src, first, MULTI, MTU, retransmit=1))
        send(bench, data(bench, src, second, MULTI, 0, probe=1))
        await bench.drain()
        entries = [first_entry(bench, src, first), first_entry(bench, src, second)]
        if entries[0].slot == entries[1].slot:
            raise TestFailure("aliasing messages share a slot")
        bench.emulator.release(entries[1])
        await bench.drain()
        send(bench, data(bench, src, second, MULTI, 2 * MTU))
        send(bench, data(bench, src, first, MULTI, 2 * MTU))
        await bench.drain()
        bench.emulator.release(entries[0])
        await bench.drain()
        send(bench, data(bench, src, first, MULTI, 0))
        await bench.drain()

    # one MSN under two incarnations of the same source
    src = 4
    send(bench, data(bench, src, 7, MULTI, 0, inc=10))
    send(bench, data(bench, src, 7, MULTI, MTU, inc=10))
    await bench.drain()
    old = first_entry(bench, src, 7)
    send(bench, data(bench, src, 7, MULTI, 0, inc=11))
    send(bench, data(bench, src, 7, MULTI, MTU, inc=11))
    send(bench, data(bench, src, 7, MULTI, 2 * MTU, inc=10))
    send(bench, control(bench, ACK, ACK_ABORTED, 0, src, 7, inc=10))
    send(bench, data(bench, src, 7, MULTI, 2 * MTU, inc=11))
    await bench.drain()
    bench.emulator.release(old)
    await bench.drain()
    send(bench, data(bench, src, 7, MULTI, 2 * MTU, inc=11))
    send(bench, control(bench, BUSY, BUSY_NOT_SENT, 0, src, 7, inc=11, offset=MTU, length=MTU))
    await bench.drain()
    await release_all(bench)


def classes(bench):
    table = HASHES.table()
    by_bank0 = {}
    by_bank1 = {}
    for (b0, b1), keys in table.items():
        by_bank0.setdefault(b0, []).extend(keys)
        by_bank1.setdefault(b1, []).extend((b0, key) for key in keys)
    return table, by_bank0


def cam_plan(bench, groups):
    """keys that fill a bank 0 bucket and a bank 1 bucket, then go to the CAM"""
    table, by_bank0 = classes(bench)
    used = set()
    plan = []
    taken0, taken1 = set(), set()
    big = [pair for pair, keys in table.items() if len(keys) >= 4]
    bench.rng.shuffle(big)
    for b0, b1 in big:
        if len([p for p in plan if p[1] == "cam"]) >= groups * 4:
            break
        if b0 in taken0 or b1 in taken1:
            continue
        feeders = [pair for pair in table if pair[1] == b1 and pair[0] not in taken0 | {b0} and len(table[pair]) >= 2]
        if not feeders:
            continue
        x = feeders[0][0]
        fill0 = [k for k in by_bank0[b0] if k not in used and k not in table[(b0, b1)]][:2]
        fillx = [k for k in by_bank0[x] if k not in used and k not in table[(x, b1)]][:2]
        feed = [k for k in table[(x, b1)] if k not in used][:2]
        cam = [k for k in table[(b0, b1)] if k not in used][:4]
        if len(fill0) < 2 or len(fillx) < 2 or len(feed) < 2 or len(cam) < 4:
            continue
        if any(HASHES.index(1, k) in taken1 for k in fill0 + fillx):
            continue
        taken0.update((b0, x))
        taken1.add(b1)
        group = [(k, "fill") for k in fill0 + fillx + feed] + [(k, "cam") for k in cam]
        used.update(k for k, _ in group)
        plan += group
    return plan


@cocotb.test()
async def test_table_full(dut):
    """INBOUND_LIMIT, the CAM path and its overflow, then an empty free list; refused MSNs stay unseen"""
    bench = await setup(dut, 12)
    bench.emulator.auto = False

    # inbound limit
    bench.config.inbound_limit = 3
    bench.apply_config()
    for key in (0x00401, 0x00802, 0x00C03, 0x01004):
        await allocate(bench, key)
    await bench.drain()
    refused = (0x01004 >> 10, 0x01004 & 0x3FF)
    bench.emulator.release(bench.model.entries[0])
    await bench.drain()
    send(bench, data(bench, refused[0], refused[1], MULTI))
    await bench.drain()
    await release_all(bench)
    bench.config.inbound_limit = 1024
    bench.apply_config()

    # CAM path: 4 groups of 4 fill the 16 entries, the 17th CAM candidate is refused
    plan = cam_plan(bench, 5)
    if len([p for p in plan if p[1] == "cam"]) < 17:
        raise TestFailure("could not build a key set that reaches the CAM")
    cam_sent = []
    for key, role in plan:
        picked = await allocate(bench, key)
        if role == "cam":
            cam_sent.append(picked)
        if len(cam_sent) == 17:
            break
    await bench.drain()
    if bench.model.cam_count != CAM_ENTRIES:
        raise TestFailure(f"CAM holds {bench.model.cam_count} entries in the model, expected {CAM_ENTRIES}")
    for src, msn in cam_sent[:16]:
        send(bench, data(bench, src, msn, MULTI, MTU))
    overflow = cam_sent[16]
    await bench.drain()
    bench.emulator.release(first_entry(bench, *cam_sent[3]))
    await bench.drain()
    send(bench, data(bench, overflow[0], overflow[1], MULTI, 2 * MTU))
    await bench.drain()
    send(bench, data(bench, *cam_sent[3], MULTI, 2 * MTU))
    await bench.drain()
    await release_all(bench)

    # empty free list: two keys for every bank 0 bucket fill all 1,024 slots
    bench.config.inbound_limit = 2047
    bench.apply_config()
    _, by_bank0 = classes(bench)
    keys = []
    for bucket in range(BUCKETS):
        keys += by_bank0[bucket][-2:]
    for key in keys:
        if await allocate(bench, key) is None:
            raise TestFailure(f"no free MSN for key {key:#x}")
    extra = by_bank0[0][-3]
    await allocate(bench, extra)
    await bench.drain()
    if bench.model.live() != N_SLOTS:
        raise TestFailure(f"model holds {bench.model.live()} live slots")
    bench.emulator.release(bench.model.entries[100])
    await bench.drain()
    await allocate(bench, extra)
    await bench.drain()
    await release_all(bench)


@cocotb.test()
async def test_consecutive_peers_fill(dut):
    """peers numbered consecutively or at a stride, MSNs of every pair from 0: every set is allocated"""
    bench = await setup(dut, 27)
    bench.emulator.auto = False
    set_ready(bench, 1.0)
    results = []
    sets = [(peers, msns, base, 1) for peers, msns in ((16, 8), (16, 64), (32, 32), (64, 16)) for base in (0, 100)]
    sets += [(64, 16, 0, 16), (128, 8, 0, 8)]
    for peers, msns, base, stride in sets:
        await bench.reset()
        bench.outcomes = {}
        for msn in range(msns):
            for src in range(base, base + stride * peers, stride):
                send(bench, data(bench, src, msn, MULTI))
        await bench.drain()
        allocated = bench.outcomes.get("allocated", 0)
        refused = bench.outcomes.get("no room", 0)
        results.append(f"{peers} x {msns} from {base} step {stride}: {allocated} allocated, {refused} refused")
        if allocated != peers * msns or refused:
            report("test_consecutive_peers_fill: " + "; ".join(results))
            raise TestFailure(results[-1])
    report("test_consecutive_peers_fill: " + "; ".join(results))
    await bench.reset()


@cocotb.test()
async def test_inflight_allocation(dut):
    """back-to-back packets of one new message take one slot, and back-to-back new keys in one bucket"""
    bench = await setup(dut, 13)
    bench.emulator.auto = False
    table, by_bank0 = classes(bench)
    for step, ready in enumerate((1.0, 0.5)):
        for name in bench.ready_chance:
            bench.ready_chance[name] = ready
        for src, msn in ((20, 1 + 10 * step), (21, 2 + 10 * step), (20, 3 + 10 * step)):
            for packet in range(3):
                send(bench, data(bench, src, msn, MULTI, packet * MTU))
        await bench.drain()
        bucket = bench.rng.randrange(BUCKETS)
        for key in by_bank0[bucket][:4]:
            src, low = key >> 10, key & 0x3FF
            msn = bench.model.free_msn(src, low)
            send(bench, data(bench, src, msn, MULTI))
            send(bench, data(bench, src, msn, MULTI, MTU))
        await bench.drain()

        # four new keys of one bank 0 bucket in consecutive cycles: two take bank 0, two go to bank 1
        bucket = (bucket + 1) % BUCKETS
        picked = [(key >> 10, bench.model.free_msn(key >> 10, key & 0x3FF)) for key in by_bank0[bucket][4:8]]
        for src, msn in picked:
            send(bench, data(bench, src, msn, MULTI))
        for src, msn in picked:
            send(bench, data(bench, src, msn, MULTI, MTU))
        await bench.drain()
        await release_all(bench)


@cocotb.test()
async def test_window(dut):
    """window positions, base advance, hole timeout, probes, sender abort and the 32-bit serial compare"""
    bench = await setup(dut, 14, learn=False)
    small = 256
    src = 7
    for msn in range(10):
        send(bench, data(bench, src, msn, small))
    send(bench, data(bench, src, 5, small))
    send(bench, data(bench, src, 12, small))
    send(bench, data(bench, src, 12, small))
    send(bench, data(bench, src, 10 + WINDOW, small))
    send(bench, data(bench, src, 9 + WINDOW, small))
    send(bench, data(bench, src, 0xFFFFFFF0, small))
    send(bench, data(bench, src, (10 + (1 << 31) - 1) & MSN_MASK, small))
    send(bench, data(bench, src, 11, 300, probe=1))
    send(bench, data(bench, src, 20, 200000, probe=1))
    send(bench, data(bench, src, 21, 50000, probe=1))
    # in line with its packet 0 (wire priority equal to the priority field), and above it
    send(bench, data(bench, src, 22, 50000, probe=1, grant_prio=3))
    send(bench, data(bench, src, 22, 50000, probe=1, prio=7, grant_prio=3))
    send(bench, data(bench, src, 23, 300, probe=1, prio=7, grant_prio=7))
    send(bench, data(bench, src, 11, 300))
    send(bench, data(bench, src, 12, small, probe=1))
    send(bench, control(bench, ACK, ACK_ABORTED, 0, src, 13))
    send(bench, data(bench, src, 13, small))
    send(bench, data(bench, src, 10, small))
    send(bench, data(bench, src, 14, small))
    await bench.drain()
    row = bench.model.peers[src]
    if row.base != 0 or any(msn not in row.seen for msn in range(15)):
        raise TestFailure(f"model base {row.base}, test expects base 0 with MSNs 0 to 14 seen")

    # hole timeout: MSN 0 never arrives
    bench.ready_chance = {name: 1.0 for name in bench.ready_chance}
    start = 0xFFA0
    bench.set_now(start)
    src = 8
    for msn in range(1, WINDOW):
        send(bench, data(bench, src, msn, small))
    await bench.drain()
    send(bench, data(bench, src, WINDOW, small))
    await bench.drain()
    bench.set_now(start + bench.config.hole_timeout - 1)
    send(bench, data(bench, src, WINDOW, small))
    send(bench, data(bench, src, WINDOW + 1, small, probe=1))
    await bench.drain()
    bench.set_now(start + bench.config.hole_timeout)
    send(bench, data(bench, src, WINDOW + 1, small))
    send(bench, data(bench, src, 0, small))
    send(bench, data(bench, src, WINDOW + 2, small))
    await bench.drain()

    # a packet at the base restarts the hole time
    src = 9
    bench.set_now(100)
    for msn in range(1, WINDOW):
        send(bench, data(bench, src, msn, small))
    await bench.drain()
    bench.set_now(250)
    send(bench, data(bench, src, 0, 5000, probe=1))
    await bench.drain()
    for now in (400, 250 + bench.config.hole_timeout - 1, 250 + bench.config.hole_timeout):
        bench.set_now(now)
        send(bench, data(bench, src, WINDOW, small))
        await bench.drain()
    send(bench, data(bench, src, WINDOW + 5, small))
    await bench.drain()

    # out of window, no timeout, multi-packet and probe forms
    send(bench, data(bench, src, 3 * WINDOW, MULTI, MTU))
    send(bench, data(bench, src, 3 * WINDOW, MULTI, probe=1))
    await bench.drain()

    # the unscheduled allowance of a probe answer follows its register
    bench.config.unsched_bytes = 2 * MTU
    bench.apply_config()
    send(bench, data(bench, src, WINDOW + 6, 5 * MTU, probe=1))
    send(bench, data(bench, src, WINDOW + 7, MTU + 1, probe=1))
    await bench.drain()


@cocotb.test()
async def test_incarnations(dut):
    """destination incarnation mismatch of every type, newer source incarnation, stale source incarnation"""
    bench = await setup(dut, 15, learn=False)
    own = bench.config.incarnation
    src = 30
    for wrong in (0, own ^ 1, (own + 0x8000) & INC_MASK):
        send(bench, data(bench, src, 1, 256, dst_inc=wrong))
        send(bench, data(bench, src, 2, MULTI, MTU, dst_inc=wrong))
        send(bench, data(bench, src, 3, MULTI, probe=1, dst_inc=wrong))
        send(bench, control(bench, GRANT, 0, 1, src, 4, offset=2 * MTU, grant_prio=5, dst_inc=wrong))
        send(bench, control(bench, RESEND, 0, 1, src, 5, offset=MTU, length=MTU, dst_inc=wrong))
        for code in (ACK_OK, ACK_ABORTED, ACK_UNKNOWN):
            send(bench, control(bench, ACK, code, 1, src, 6, dst_inc=wrong))
        send(bench, control(bench, ACK, ACK_ABORTED, 0, src, 6, dst_inc=wrong))
        send(bench, control(bench, ACK, ACK_UNKNOWN, 0, src, 6, dst_inc=wrong))
        for code in (BUSY_NO_ROOM, BUSY_WINDOW, BUSY_WAITING):
            send(bench, control(bench, BUSY, code, 1, src, 7, dst_inc=wrong))
        send(bench, control(bench, BUSY, BUSY_NOT_SENT, 0, src, 7, offset=MTU, length=MTU, dst_inc=wrong))
    await bench.drain()

    # receiver-side packets with the right incarnation go to the outbound table
    send(bench, control(bench, GRANT, 0, 1, src, 4, offset=2 * MTU, grant_prio=5))
    send(bench, control(bench, GRANT, 0, 1, src, 4, msg_len=9000, offset=9000, grant_prio=2))
    send(bench, control(bench, RESEND, 0, 1, src, 5, offset=MTU, length=2 * MTU))
    for code in (ACK_OK, ACK_ABORTED, ACK_UNKNOWN):
        send(bench, control(bench, ACK, code, 1, src, 6))
    for code in (BUSY_NO_ROOM, BUSY_WINDOW, BUSY_WAITING):
        send(bench, control(bench, BUSY, code, 1, src, 7))
    await bench.drain()

    # source incarnations, serial order across the 16-bit wrap
    src = 31
    for inc, msns in ((0xFFF0, range(0, 5)), (0xFFF0, [9]), (0x0003, [2, 0]), (0xFFF0, [5]), (0x0003, [1]),
                      (0x0002, [3]), (0x0004, [0]), (0x0003, [0])):
        for msn in msns:
            send(bench, data(bench, src, msn, 256, inc=inc))
    send(bench, data(bench, src, 40, MULTI, MTU, inc=0x0004))
    send(bench, data(bench, src, 40, MULTI, 2 * MTU, inc=0x0003))
    send(bench, data(bench, src, 40, MULTI, 0, inc=0x0004, probe=1))
    await bench.drain()
    await release_all(bench)


def malformed_cases(bench):
    """(label, header pair); the model names the first failing reason of each"""
    local = bench.config.local_id
    cases = [
        ("version", data(bench, 1, 0, 256, version=2)),
        ("version and every later reason", data(bench, 2000, 0, 0, version=0, type=9, dst_id=local + 1, offset=3,
                                                  flags_rsvd=1)),
        ("type 0", data(bench, 1, 0, 256, type=0)),
        ("type 6 with bad endpoint", data(bench, 1024, 0, 256, type=6)),
        ("type 15", control(bench, 15, 0, 0, 1, 0)),
        ("source id 1024", data(bench, 1024, 0, 256)),
        ("destination id", data(bench, 1, 0, 256, dst_id=local ^ 0x3FF)),
        ("source incarnation 0", data(bench, 1, 0, 0, inc=0)),
        ("message length 0", data(bench, 1, 0, 0, length=0, payload=0)),
        ("message length over 1 MiB", data(bench, 1, 0, MAX_MSG + 1, offset=5)),
        ("reserved flag", data(bench, 1, 0, 256, flags_rsvd=1, code=1)),
        ("reserved flag on RESEND", control(bench, RESEND, 0, 1, 1, 0, length=MTU, flags_rsvd=1)),
        ("reserved flag on urgent RESEND", control(bench, RESEND, 0, 1, 1, 0, length=MTU, flag_urgent=1, flags_rsvd=1)),
        ("urgent on DATA", data(bench, 1, 0, 256, flag_urgent=1)),
        ("urgent on PROBE", data(bench, 1, 0, MULTI, probe=1, flag_urgent=1)),
        ("urgent on GRANT", control(bench, GRANT, 0, 1, 1, 0, offset=MTU, flag_urgent=1)),
        ("urgent on ACK ABORTED", control(bench, ACK, ACK_ABORTED, 0, 1, 0, flag_urgent=1)),
        ("urgent on BUSY NOT_SENT", control(bench, BUSY, BUSY_NOT_SENT, 0, 1, 0, flag_urgent=1)),
        ("urgent on BUSY WAITING with a bad code", control(bench, BUSY, 7, 1, 1, 0, flag_urgent=1)),
        ("probe on GRANT with a bad code", control(bench, GRANT, 4, 1, 1, 0, offset=MTU, flag_probe=1)),
        ("retransmit on ACK", control(bench, ACK, ACK_OK, 1, 1, 0, flag_retransmit=1)),
        ("probe and retransmit", data(bench, 1, 0, MULTI, probe=1, retransmit=1)),
        ("RECEIVER on DATA", data(bench, 1, 0, 256, flag_receiver=1)),
        ("RECEIVER clear on GRANT", control(bench, GRANT, 0, 0, 1, 0, offset=MTU)),
        ("RECEIVER clear on RESEND", control(bench, RESEND, 0, 0, 1, 0, length=MTU)),
        ("RECEIVER clear on ACK OK", control(bench, ACK, ACK_OK, 0, 1, 0)),
        ("RECEIVER set on BUSY NOT_SENT", control(bench, BUSY, BUSY_NOT_SENT, 1, 1, 0)),
        ("RECEIVER clear on BUSY NO_ROOM", control(bench, BUSY, BUSY_NO_ROOM, 0, 1, 0)),
        ("RECEIVER clear on BUSY WAITING", control(bench, BUSY, BUSY_WAITING, 0, 1, 0)),
        ("code on DATA", data(bench, 1, 0, 256, code=1, offset=7)),
        ("code on GRANT", control(bench, GRANT, 1, 1, 1, 0, offset=0)),
        ("code on RESEND", control(bench, RESEND, 3, 1, 1, 0, length=0)),
        ("code 3 on RESEND", control(bench, RESEND, 3, 1, 1, 0, offset=MTU, length=MTU)),
        ("offset unaligned", data(bench, 1, 0, MULTI, offset=100, payload=5)),
        ("offset at length", data(bench, 1, 0, 2 * MTU, offset=2 * MTU, length=0, payload=0)),
        ("length field", data(bench, 1, 0, MULTI, length=MTU - 1)),
        ("payload differs from length", data(bench, 1, 0, MULTI, 2 * MTU, payload=MTU - 1)),
        ("last packet length", data(bench, 1, 0, 2 * MTU + 10, 2 * MTU, length=MTU, payload=MTU)),
        ("probe with length", data(bench, 1, 0, MULTI, probe=1, length=MTU)),
        ("probe with payload", data(bench, 1, 0, MULTI, probe=1, payload=64)),
        ("payload on ACK", control(bench, ACK, ACK_OK, 1, 1, 0, payload=64)),
        ("payload on GRANT with bad offset", control(bench, GRANT, 0, 1, 1, 0, offset=0, payload=8)),
        ("grant offset 0", control(bench, GRANT, 0, 1, 1, 0, offset=0)),
        ("grant past length", control(bench, GRANT, 0, 1, 1, 0, offset=MULTI + MTU)),
        ("grant unaligned", control(bench, GRANT, 0, 1, 1, 0, offset=5000)),
        ("resend length 0", control(bench, RESEND, 0, 1, 1, 0, offset=MTU, length=0)),
        ("resend unaligned", control(bench, RESEND, 0, 1, 1, 0, offset=100, length=MTU)),
        ("resend past length", control(bench, RESEND, 0, 1, 1, 0, offset=2 * MTU, length=2 * MTU)),
        ("resend end unaligned", control(bench, RESEND, 0, 1, 1, 0, offset=0, length=5000)),
        ("resend end wraps 32 bits", control(bench, RESEND, 0, 1, 1, 0, offset=0xFFFFF000, length=0x2000)),
    ]
    return cases


@cocotb.test()
async def test_malformed(dut):
    """one header per reason and combinations, exactly one ev_malformed pulse of the first reason"""
    bench = await setup(dut, 16, learn=False)
    for label, pair in malformed_cases(bench):
        h = header_fields(pair[0])
        reason = malformed_reason(h, F("RX_TUSER_PAYLOAD").get(pair[1]), bench.config.local_id)
        before = len(bench.malformed_pulses)
        send(bench, pair)
        await bench.drain()
        pulses = bench.malformed_pulses[before:]
        expected = 1 << MALF_INDEX[reason]
        if [value for _, value in pulses] != [expected]:
            bench.error(f"malformed case '{label}' (reason {reason}): ev_malformed pulses {pulses}, "
                        f"expected one pulse {expected:#x}")
    # back to back, with valid headers between them
    for label, pair in malformed_cases(bench):
        send(bench, pair)
        send(bench, data(bench, 40, bench.model.peer(40).base, 256))
    await bench.drain()
    bench.raise_errors()


@cocotb.test()
async def test_single_packet_rate(dut):
    """single-packet DATA and receiver ACKs offered every cycle; the requirement is 0.73 headers a cycle"""
    bench = await setup(dut, 17, learn=False)
    rates = []
    for ready, label in ((1.0, "outputs always ready"), (0.9, "outputs ready 90% of cycles")):
        bench.ready_chance = {name: ready for name in bench.ready_chance}
        msn = {src: bench.model.peer(src).base for src in range(8)}
        count = 2000
        for index in range(count // 2):
            src = index % 8 if index % 64 < 32 else 3
            send(bench, data(bench, src, msn[src], 256))
            msn[src] += 1
            send(bench, control(bench, ACK, ACK_OK, 1, 100 + src, index))
        start = len(bench.accept_cycles)
        await bench.drain()
        cycles = bench.accept_cycles[start:]
        rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
        rates.append(rate)
        line = f"test_single_packet_rate: {rate:.3f} headers a cycle, {label} (requirement 0.73)"
        dut._log.info(line)
        report(line)
    if rates[0] < 0.73:
        raise TestFailure(f"sustained rate {rates[0]:.3f} headers a cycle is below 0.73")


def taken_rate(bench, start, kinds=None):
    cycles = bench.accept_cycles[start:]
    return (len(cycles) - 1) / (cycles[-1] - cycles[0])


@cocotb.test()
async def test_input_rate(dut):
    """DATA of many peers back to back, with and without table writes, and the 256-byte mix at its offered rate"""
    bench = await setup(dut, 28, learn=False)
    bench.config.unsched_bytes = 1 << 20
    bench.apply_config()
    set_ready(bench, 1.0)
    lines = []
    failures = []

    def measure(label, rate, floor, unit="headers a cycle"):
        lines.append(f"{rate:.3f} {unit}, {label} (floor {floor})")
        dut._log.info(lines[-1])
        if rate < floor:
            failures.append(lines[-1])

    # 800 DATA of 16-packet messages from 10 peers, interleaved, with allocations and releases
    length = 16 * MTU
    start = len(bench.accept_cycles)
    for round_index in range(5):
        for packet in range(16):
            for src in range(10):
                send(bench, data(bench, 200 + src, round_index, length, packet * MTU))
    await bench.drain()
    measure("800 DATA, 16-packet messages from 10 peers interleaved", taken_rate(bench, start), 0.9)

    # the same without table writes: every packet but the last of messages already allocated
    bench.emulator.auto = False
    for src in range(10):
        send(bench, data(bench, 200 + src, 5, length))
    await bench.drain()
    start = len(bench.accept_cycles)
    for packet in range(1, 16):
        for src in range(10):
            send(bench, data(bench, 200 + src, 5, length, packet * MTU))
    await bench.drain()
    measure("150 DATA hits from 10 peers, no table write", taken_rate(bench, start), 0.99)
    await release_all(bench)
    bench.emulator.auto = True

    # every header writes the row of another peer
    msn = {src: 0 for src in range(64)}
    start = len(bench.accept_cycles)
    for index in range(640):
        src = index % 64
        send(bench, data(bench, 400 + src, msn[src], 256))
        msn[src] += 1
    await bench.drain()
    measure("single-packet DATA from 64 peers in turn, each writes its row", taken_rate(bench, start), 0.8)

    # the worst case: every header writes the row of another peer in the same half of the tables
    start = len(bench.accept_cycles)
    for index in range(640):
        src = 2 * (index % 32)
        send(bench, data(bench, 400 + src, msn[src], 256))
        msn[src] += 1
    await bench.drain()
    measure("single-packet DATA from 32 even peers in turn, each writes its row", taken_rate(bench, start), 0.49)

    # 256-byte DATA from 64 peers in random order at 0.37 a cycle with the ACKs of the own sends, 90% ready;
    # the input keeps up when a header offered is rarely held waiting
    set_ready(bench, 0.9)
    bench.input_chance = 0.74
    order = [bench.rng.randrange(64) for _ in range(1000)]
    start = len(bench.accept_cycles)
    for index, src in enumerate(order):
        send(bench, data(bench, 400 + src, msn[src], 256))
        msn[src] += 1
        send(bench, control(bench, ACK, ACK_OK, 1, 900, index))
    held = [0]

    async def count_held():
        while bench.inputs:
            await RisingEdge(dut.clk)
            if value_of(dut.s_axis_rx_hdr_tvalid) == 1 and value_of(dut.s_axis_rx_hdr_tready) != 1:
                held[0] += 1

    cocotb.start_soon(count_held())
    await bench.drain()
    cycles = bench.accept_cycles[start:]
    measure("256-byte DATA from 64 random peers with ACKs offered at 0.74, DATA rate",
            (len(cycles) / 2 - 1) / (cycles[-1] - cycles[0]), 0.36)
    measure("the same mix", 1 - held[0] / len(cycles), 0.98, "of headers taken in the cycle offered")
    bench.input_chance = 1.0
    for line in lines:
        report("test_input_rate: " + line)
    if failures:
        raise TestFailure("; ".join(failures))


@cocotb.test()
async def test_release_race(dut):
    """a release and a header of the same key meet; either order is allowed, a header after the release misses"""
    bench = await setup(dut, 18)
    bench.emulator.auto = False
    bench.ready_chance = {name: 1.0 for name in bench.ready_chance}
    outcomes = {}
    for round_index, delta in enumerate(itertools.chain(range(-3, 4), range(-3, 4))):
        src, msn = 50 + round_index, 1
        send(bench, data(bench, src, msn, 4 * MTU))
        await bench.drain()
        entry = first_entry(bench, src, msn)
        if round_index >= 7:
            bench.ready_chance = {name: 0.4 for name in bench.ready_chance}
        bench.capture = dict(events=[], out={name: [] for name in bench.expected})
        bench.model.finished.add((src, msn, SOURCE_INC))
        header = data(bench, src, msn, 4 * MTU, MTU)
        if delta < 0:
            send(bench, header)
            await bench.cycles(-delta)
            bench.emulator.queue.append(entry)
        else:
            bench.emulator.queue.append(entry)
            await bench.cycles(delta)
            send(bench, header)
        send(bench, data(bench, src, msn, 4 * MTU, 2 * MTU))
        for _ in range(200):
            await RisingEdge(dut.clk)
        capture, bench.capture = bench.capture, None
        order = resolve(bench, capture)
        outcomes[delta] = outcomes.get(delta, []) + [order]
        bench.ready_chance = {name: 1.0 for name in bench.ready_chance}
        await bench.drain()
    dut._log.info(f"release race outcomes by header cycle minus release cycle: {outcomes}")
    report(f"test_release_race: orders seen {outcomes}")


def resolve(bench, capture):
    """an allowed order of the captured handshakes that explains the captured outputs"""
    events = capture["events"]
    release_cycles = [cycle for kind, _, cycle in events if kind == "rel"]
    headers = [event for event in events if event[0] == "hdr"]
    release = next(event for event in events if event[0] == "rel")
    candidates = []
    for split in range(len(headers) + 1):
        order = headers[:split] + [release] + headers[split:]
        # a header accepted after the release must see it
        if any(event[2] > release[2] for event in headers[:split]):
            continue
        candidates.append((split, order))
    problems = []
    for split, order in candidates:
        model = bench.model.clone()
        expected = {name: [] for name in bench.expected}
        for kind, payload, cycle in order:
            model.cycle = cycle
            if kind == "rel":
                word = payload
                model.release(F("REL_SLOT").get(word), F("REL_LOC").get(word), F("REL_MSN").get(word))
            else:
                word, tuser, tag, now = payload
                for item in model.header(word, tuser, now, tag):
                    expected[item.stream].append(item)
        mismatch = compare_capture(bench, model, expected, capture["out"])
        if mismatch is None:
            bench.model = model
            bench.expected = {name: __import__("collections").deque() for name in bench.expected}
            return f"{split} header(s) before the release (release cycle {release_cycles[0]})"
        problems.append(mismatch)
    bench.error(f"release race: no allowed order explains the outputs: {problems}")
    return "none"


def compare_capture(bench, model, expected, seen):
    import collections
    for name in expected:
        if len(expected[name]) != len(seen[name]):
            return f"{name}: expected {len(expected[name])} items, saw {len(seen[name])}"
    saved_errors = list(bench.errors)
    for name in expected:
        queue = collections.deque(expected[name])
        for word in seen[name]:
            bench.check(name, word, model=model, expected_queue=queue)
    new_errors = bench.errors[len(saved_errors):]
    bench.errors[:] = saved_errors
    return new_errors[0] if new_errors else None


class Sender:
    def __init__(self, src, inc):
        self.src = src
        self.inc = inc
        self.next_msn = 0
        self.live = []


def random_header(bench, senders, rng):
    sender = rng.choice(senders)
    src = sender.src
    roll = rng.random()
    if roll < 0.25 or not sender.live:
        msn = sender.next_msn
        jump = rng.random()
        if jump < 0.01:
            msn += 1024
        elif jump < 0.04:
            msn += rng.randint(2, 40)
        elif jump < 0.08 and sender.live:
            # a message that was refused or lost is sent again later under the same MSN
            msn, length, handle = sender.live[0]
            return data(bench, src, msn, length, inc=sender.inc, handle=handle)
        sender.next_msn = max(sender.next_msn, msn) + 1
        length = rng.choice([rng.randint(1, MTU), rng.randint(MTU + 1, 6 * MTU), 256])
        sender.live.append([msn & MSN_MASK, length, rng.randrange(1 << 16)])
        if len(sender.live) > 6:
            sender.live.pop(0)
        return data(bench, src, msn & MSN_MASK, length, inc=sender.inc, handle=sender.live[-1][2],
                    attempt=rng.randrange(256))
    msn, length, handle = rng.choice(sender.live)
    packets = -(-length // MTU)
    if roll < 0.65:
        return data(bench, src, msn, length, rng.randrange(packets) * MTU, inc=sender.inc, handle=handle,
                    retransmit=int(rng.random() < 0.2))
    if roll < 0.68:
        return data(bench, src, msn, length, rng.randrange(packets) * MTU, inc=sender.inc, probe=1, handle=handle,
                    grant_prio=bench.level_rng.randrange(8), attempt=bench.level_rng.randrange(256))
    if roll < 0.70:
        return data(bench, src, (sender.next_msn + rng.randint(0, 3)) & MSN_MASK, length, inc=sender.inc, probe=1,
                    grant_prio=bench.level_rng.randrange(8), attempt=bench.level_rng.randrange(256))
    if roll < 0.73:
        sender.live.remove([msn, length, handle])
        return control(bench, ACK, ACK_ABORTED, 0, src, msn, length, inc=sender.inc, handle=handle)
    if roll < 0.76:
        echo = rng.choice([sender.inc, (sender.inc - 1) & INC_MASK or 1])
        return control(bench, ACK, ACK_UNKNOWN, 0, src, msn, length, inc=sender.inc, handle=handle, echo_inc=echo)
    if roll < 0.79:
        return control(bench, BUSY, BUSY_NOT_SENT, 0, src, msn, length, inc=sender.inc, offset=0,
                       length=min(MTU, length), handle=handle)
    if roll < 0.86:
        kind = rng.choice([GRANT, RESEND, ACK, BUSY])
        if kind == GRANT:
            return control(bench, GRANT, 0, 1, src, msn, length, offset=length, grant_prio=rng.randrange(8))
        if kind == RESEND:
            return control(bench, RESEND, 0, 1, src, msn, length, offset=0, length=length)
        if kind == ACK:
            return control(bench, ACK, rng.randrange(3), 1, src, msn, length)
        return control(bench, BUSY, rng.randrange(3), 1, src, msn, length)
    if roll < 0.90:
        return data(bench, src, msn, length, inc=sender.inc, dst_inc=rng.choice([0, bench.config.incarnation ^ 4]))
    if roll < 0.93:
        label, pair = rng.choice(malformed_cases(bench))
        return pair
    if roll < 0.95:
        return data(bench, src, msn, length, inc=(sender.inc - rng.randint(1, 100)) & INC_MASK or 1)
    if roll < 0.96:
        sender.inc = (sender.inc + rng.randint(1, 5)) & INC_MASK or 1
        sender.next_msn = 0
        sender.live = []
        return data(bench, src, 0, 256, inc=sender.inc)
    return data(bench, src, msn, length, inc=sender.inc, handle=handle)


async def random_traffic(bench, seed, batches, per_batch, alias_sources=True):
    rng = __import__("random").Random(seed)
    senders = [Sender(src, 0x100 + src) for src in ([0, 1, 2, 1023, 512, 513] + list(range(600, 606)))]
    for batch in range(batches):
        bench.input_chance = rng.choice([1.0, 0.8, 0.5])
        bench.ready_chance = {name: rng.choice([1.0, 0.9, 0.6, 0.3]) for name in bench.ready_chance}
        bench.apply_config()
        for _ in range(per_batch):
            send(bench, random_header(bench, senders, rng))
        await bench.drain()
        if rng.random() < 0.3:
            bench.set_now(bench.now + rng.choice([1, 50, bench.config.hole_timeout]))


@cocotb.test()
async def test_random(dut):
    """mixed traffic from twelve peers with random backpressure, releases at random times"""
    bench = await setup(dut, 101)
    for seed in (101, 202, 303, 404):
        if seed != 101:
            await bench.reset()
        bench.emulator.early_release = 0.002
        await random_traffic(bench, seed, 12, 250)
        report(f"test_random seed {seed}: {bench.accepted} headers accepted so far, "
               f"{len(bench.released_slots)} releases")
    report(f"test_random outcomes: {dict(sorted(bench.outcomes.items()))}")


@cocotb.test()
async def test_reset_in_traffic(dut):
    """reset while traffic flows, then a header offered in the first cycle after reset"""
    bench = await setup(dut, 19)
    rng = __import__("random").Random(19)
    senders = [Sender(src, 0x200 + src) for src in range(4)]
    for round_index in range(3):
        for _ in range(150):
            send(bench, random_header(bench, senders, rng))
        await bench.cycles(rng.randint(20, 120))
        bench.in_reset = True
        dut.rst.value = 1
        dut.s_axis_rx_hdr_tvalid.value = 0
        await bench.cycles(rng.randint(1, 5))
        bench.inputs.clear()
        bench.emulator.reset()
        bench.model.reset()
        bench.expected = {name: __import__("collections").deque() for name in bench.expected}
        bench.events = {name: 0 for name in bench.events}
        bench.malformed = [0] * MALF_N
        bench.rel_word = None
        dut.s_rel_valid.value = 0
        # rst falls between clock edges, so that no assertion attempt starts at the edge where it falls
        await FallingEdge(dut.clk)
        senders = [Sender(src, 0x300 + 16 * round_index + src) for src in range(4)]
        first = data(bench, 0, 0, 256, inc=senders[0].inc)
        send(bench, first)
        senders[0].next_msn = 1
        dut.s_axis_rx_hdr_tdata.value = first[0]
        dut.s_axis_rx_hdr_tuser.value = first[1]
        dut.s_axis_rx_hdr_tvalid.value = 1
        dut.rst.value = 0
        bench.in_reset = False
        await RisingEdge(dut.clk)
        if value_of(dut.init_done) != 0 or value_of(dut.s_axis_rx_hdr_tready) != 0:
            bench.error("first cycle after reset: init_done or tready already high")
        await bench.wait_init()
        for _ in range(150):
            send(bench, random_header(bench, senders, rng))
        await bench.drain()

    # nothing is taken while the engine is disabled
    bench.config.enable = 0
    bench.apply_config()
    await bench.cycles(2)
    start = bench.accepted
    send(bench, data(bench, 3, senders[3].next_msn, 256, inc=senders[3].inc))
    await bench.cycles(100)
    if bench.accepted != start:
        bench.error("a header was accepted while cfg_enable was low")
    bench.config.enable = 1
    bench.apply_config()
    await bench.drain()


CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def case_header(bench, step, src):
    if step["type"] == "DATA":
        return data(bench, src, step["msn"], step["msg_len"], step.get("offset", 0), probe=step.get("probe", 0))
    kind = {"ACK": ACK, "BUSY": BUSY}[step["type"]]
    code = {"OK": ACK_OK, "ABORTED": ACK_ABORTED, "UNKNOWN": ACK_UNKNOWN, "NOT_SENT": BUSY_NOT_SENT}[step["code"]]
    return control(bench, kind, code, step.get("receiver", 0), src, step["msn"], step["msg_len"])


@cocotb.test()
async def test_pipeline_cases(dut):
    """counterexamples of the pipeline model, offered one header a cycle"""
    import json
    bench = await setup(dut, 20)
    files = sorted(CASES.glob("pipeline_*.json"))
    if not files:
        raise TestFailure(f"no pipeline cases in {CASES}")
    for ready in (1.0, 0.5):
        bench.ready_chance = {name: ready for name in bench.ready_chance}
        for number, path in enumerate(files):
            case = json.loads(path.read_text())
            await bench.reset()
            base = 200 + 4 * number
            # the header bursts of the case, offered back to back
            for step in (header for part in case["steps"] for header in part.get("burst", [])):
                send(bench, case_header(bench, step, base + step.get("src", 0)))
            await bench.drain()
            report(f"test_pipeline_cases {path.name} outputs ready {ready}: {bench.outcomes}")
            bench.outcomes = {}


def set_ready(bench, chance):
    bench.ready_chance = {name: chance for name in bench.ready_chance}


async def fill_window(bench, src, msns, inc=SOURCE_INC):
    msns = list(msns)
    for _ in range(20):
        for msn in msns:
            send(bench, data(bench, src, msn, 256, inc=inc))
        await bench.drain()
        # a DATA dropped for completion room is sent again, as its sender would after its PROBE
        msns = [msn for msn in msns if (src, msn, inc) in bench.model.room_drops and
                (src, msn, inc) not in bench.model.finished]
        if not msns:
            return
    raise TestFailure(f"source {src}: {len(msns)} MSNs still dropped for completion room after 20 rounds")


@cocotb.test()
async def test_abort_opens_newer_incarnation(dut):
    """a sender's ACK ABORTED arrives before the first DATA of its newer incarnation; the late DATA gets ACK OK"""
    bench = await setup(dut, 21, learn=False)
    for round_index, ready in enumerate((1.0, 0.4)):
        set_ready(bench, ready)
        src = 60 + 2 * round_index
        await fill_window(bench, src, range(5), inc=0x10)

        # back to back: the restarted sender gives up MSNs 0 and 1 before sending anything else
        send(bench, control(bench, ACK, ACK_ABORTED, 0, src, 0, msg_len=256, inc=0x11))
        send(bench, data(bench, src, 0, 256, inc=0x11))
        send(bench, control(bench, ACK, ACK_ABORTED, 0, src, 1, msg_len=MULTI, inc=0x11))
        send(bench, data(bench, src, 1, MULTI, MTU, inc=0x11))
        send(bench, data(bench, src, 1, MULTI, 0, inc=0x11))
        send(bench, data(bench, src, 2, 256, inc=0x11))
        send(bench, data(bench, src, 3, 256, inc=0x10))
        send(bench, control(bench, ACK, ACK_ABORTED, 0, src, 4, msg_len=256, inc=0x10))
        await bench.drain()

        # the same with the headers far apart
        src += 1
        await fill_window(bench, src, range(5), inc=0x20)
        for pair in (control(bench, ACK, ACK_ABORTED, 0, src, 0, msg_len=256, inc=0x21),
                     data(bench, src, 0, 256, inc=0x21), data(bench, src, 1, 256, inc=0x21)):
            send(bench, pair)
            await bench.drain()


@cocotb.test()
async def test_abort_outside_window(dut):
    """an ACK ABORTED at or past the window end takes the hole rule, and is dropped and counted if still out"""
    bench = await setup(dut, 22, learn=False)
    set_ready(bench, 1.0)
    timeout = bench.config.hole_timeout

    # hole not expired: dropped and counted, then a DATA after the timeout skips word 0 and is delivered
    src = 70
    bench.set_now(1000)
    await fill_window(bench, src, range(1, WINDOW))
    send(bench, control(bench, ACK, ACK_ABORTED, 0, src, WINDOW + 5, msg_len=256))
    await bench.drain()
    if bench.model.events["ctrl_dropped"] != 1:
        raise TestFailure("the model did not count the refused abort")
    bench.set_now(1000 + timeout)
    send(bench, data(bench, src, WINDOW + 5, 256))
    await bench.drain()

    # hole expired when the abort arrives: it skips the base word and marks its own MSN
    src = 71
    bench.set_now(3000)
    await fill_window(bench, src, list(range(0, 40)) + list(range(41, WINDOW)))
    bench.set_now(3000 + timeout)
    send(bench, control(bench, ACK, ACK_ABORTED, 0, src, WINDOW + 7, msg_len=256))
    send(bench, data(bench, src, WINDOW + 7, 256))
    send(bench, data(bench, src, 40, 256))
    send(bench, data(bench, src, WINDOW + 8, 256))
    send(bench, data(bench, src, 2 * WINDOW + 8, 256))
    await bench.drain()
    if bench.model.peers[src].base != WINDOW:
        raise TestFailure(f"model base {bench.model.peers[src].base}, test expects {WINDOW}")


@cocotb.test()
async def test_chained_window_moves(dut):
    """back-to-back headers of one peer, each in the window only after the base move of the one before"""
    bench = await setup(dut, 23, learn=False)
    chain = 10
    for round_index, ready in enumerate((1.0, 0.3, 1.0)):
        set_ready(bench, ready)
        src = 80 + round_index
        # every word of the window lacks its last MSN
        missing = [64 * word + 63 for word in range(WINDOW // 64)]
        await fill_window(bench, src, [msn for msn in range(WINDOW) if msn not in missing])
        if round_index == 2:
            bench.input_chance = 0.7
        for link in range(chain):
            send(bench, data(bench, src, missing[link], 256))
            send(bench, data(bench, src, WINDOW + missing[link], 256))
            send(bench, data(bench, src, WINDOW + missing[link] + 1, MULTI, probe=1))
            send(bench, control(bench, ACK, ACK_ABORTED, 0, src, WINDOW + 64 * link + 5, msg_len=256))
        send(bench, data(bench, src, WINDOW + 64 * chain + 3, MULTI, MTU))
        await bench.drain()
        bench.input_chance = 1.0
        if bench.model.peers[src].base != 64 * chain:
            raise TestFailure(f"model base {bench.model.peers[src].base}, test expects {64 * chain}")


@cocotb.test()
async def test_release_and_allocate_every_cycle(dut):
    """releases back to back meet allocations back to back; nothing is refused while a slot is free"""
    bench = await setup(dut, 24)
    bench.emulator.auto = False
    rng = __import__("random").Random(24)
    set_ready(bench, 1.0)
    next_msn = {}

    def new_message(src):
        msn = next_msn.get(src, 0)
        next_msn[src] = msn + 1
        send(bench, data(bench, src, msn, MULTI))

    for index in range(48):
        new_message(300 + index % 16)
    await bench.drain()
    for round_index in range(60):
        releases = rng.randint(1, 4)
        for entry in rng.sample(bench.model.entries, releases):
            bench.emulator.release(entry)
        for _ in range(rng.randint(1, 6)):
            new_message(300 + rng.randrange(16))
        await bench.drain()

    # a full table: each release is followed at once by an allocation that needs its slot
    bench.config.inbound_limit = len(bench.model.entries) + 2
    bench.apply_config()
    new_message(330)
    new_message(331)
    await bench.drain()
    for round_index in range(20):
        for entry in rng.sample(bench.model.entries, 2):
            bench.emulator.release(entry)
        new_message(332 + round_index % 4)
        new_message(336 + round_index % 4)
        await bench.drain()
    refused = bench.outcomes.get("no room", 0)
    report(f"test_release_and_allocate_every_cycle: {bench.outcomes.get('allocated', 0)} allocated, {refused} refused")
    if refused:
        raise TestFailure(f"{refused} allocations refused while slots were free")
    bench.config.inbound_limit = 1024
    bench.apply_config()
    await release_all(bench)


@cocotb.test()
async def test_word_boundary_back_to_back(dut):
    """back-to-back headers of one peer across the end of the base word"""
    bench = await setup(dut, 25)
    bench.emulator.auto = False
    for round_index, ready in enumerate((1.0, 0.4)):
        set_ready(bench, ready)
        src = 90 + round_index
        await fill_window(bench, src, range(62))
        for pair in (data(bench, src, 62, 256), data(bench, src, 63, 256), data(bench, src, 64, 256),
                     data(bench, src, WINDOW + 10, 256), data(bench, src, WINDOW + 70, MULTI, probe=1),
                     control(bench, ACK, ACK_ABORTED, 0, src, 65, msg_len=256), data(bench, src, 65, 256),
                     data(bench, src, 66, MULTI), data(bench, src, 66, MULTI, MTU), data(bench, src, 63, 256),
                     data(bench, src, WINDOW + 64 + 1, 256), data(bench, src, 127, 256),
                     control(bench, ACK, ACK_ABORTED, 0, src, 128, msg_len=256)):
            send(bench, pair)
        await bench.drain()

        # a word completed by an abort moves the base for the next header
        await fill_window(bench, src, range(67, 126))
        for pair in (control(bench, ACK, ACK_ABORTED, 0, src, 64 + 62, msg_len=256),
                     data(bench, src, WINDOW + 64 + 2, 256), data(bench, src, 64 + 60, 256),
                     data(bench, src, 2 * 64 + 1, 256)):
            send(bench, pair)
        await bench.drain()
    await release_all(bench)


@cocotb.test()
async def test_hole_timeout_by_word(dut):
    """the hole rule gives up the whole base word, and a header about an unseen MSN of it restarts the hole time"""
    bench = await setup(dut, 26, learn=False)
    set_ready(bench, 1.0)
    timeout = bench.config.hole_timeout
    src = 100
    start = 0xFF00
    bench.set_now(start)
    await fill_window(bench, src, [msn for msn in range(WINDOW) if not (10 <= msn < 20) and msn not in (130, 200)])

    bench.set_now(start + timeout - 1)
    send(bench, data(bench, src, WINDOW + 64 + 5, 256))
    await bench.drain()
    bench.set_now(start + timeout)
    send(bench, data(bench, src, WINDOW + 64 + 5, 256))
    send(bench, data(bench, src, 15, 256))
    send(bench, data(bench, src, 10, MULTI, probe=1))
    send(bench, data(bench, src, 130, 256))
    send(bench, data(bench, src, WINDOW + 3 * 64, 256))
    await bench.drain()
    if bench.model.peers[src].base != 3 * 64:
        raise TestFailure(f"model base {bench.model.peers[src].base}, test expects {3 * 64}")

    # a header about an unseen MSN of the base word restarts the hole time, one in a later word does not
    now = start + 2 * timeout
    bench.set_now(now)
    send(bench, data(bench, src, 200, MULTI, probe=1))
    await bench.drain()
    bench.set_now(now + 5)
    send(bench, data(bench, src, 4 * 64 + 2, 256))
    await bench.drain()
    for later, msn in ((timeout - 1, WINDOW + 4 * 64), (timeout, WINDOW + 4 * 64 + 1)):
        bench.set_now(now + later)
        send(bench, data(bench, src, msn, 256))
        await bench.drain()


@cocotb.test()
async def test_newer_incarnation_in_flight(dut):
    """a newer source incarnation resets the row between back-to-back headers of the old one"""
    bench = await setup(dut, 27)
    bench.emulator.auto = False
    for round_index, ready in enumerate((1.0, 0.4)):
        set_ready(bench, ready)
        src = 110 + round_index
        await fill_window(bench, src, range(71), inc=0x30)
        send(bench, data(bench, src, 71, MULTI, inc=0x30))
        await bench.drain()
        for pair in (data(bench, src, 72, 256, inc=0x30), data(bench, src, 0, 256, inc=0x31),
                     data(bench, src, 73, 256, inc=0x30), data(bench, src, 71, MULTI, MTU, inc=0x30),
                     control(bench, ACK, ACK_ABORTED, 0, src, 71, inc=0x30),
                     control(bench, ACK, ACK_UNKNOWN, 0, src, 71, inc=0x31, echo_inc=0x30),
                     control(bench, ACK, ACK_UNKNOWN, 0, src, 71, inc=0x31, echo_inc=0x31),
                     data(bench, src, 1, 256, inc=0x31),
                     control(bench, ACK, ACK_ABORTED, 0, src, 3, msg_len=256, inc=0x32),
                     data(bench, src, 3, 256, inc=0x32), data(bench, src, 2, 256, inc=0x32),
                     data(bench, src, 2, 256, inc=0x31)):
            send(bench, pair)
        await bench.drain()
        await release_all(bench)


@cocotb.test()
async def test_echo_fields(dut):
    """refusals echo the attempt, BUSY toward the outbound table carries it, a foreign dst incarnation is echoed"""
    bench = await setup(dut, 28, learn=False)
    set_ready(bench, 1.0)
    own = bench.config.incarnation
    src = 120
    await fill_window(bench, src, range(3))
    send(bench, data(bench, src, WINDOW + 9, 256, attempt=7))
    send(bench, data(bench, src, WINDOW + 10, MULTI, MTU, attempt=0xFE))
    for code in (BUSY_NO_ROOM, BUSY_WINDOW, BUSY_WAITING):
        send(bench, control(bench, BUSY, code, 1, src, 4, attempt=code + 3))
    send(bench, control(bench, GRANT, 0, 1, src, 4, offset=2 * MTU, dst_inc=own ^ 0x55))
    send(bench, control(bench, RESEND, 0, 1, src, 5, offset=MTU, length=MTU, dst_inc=(own + 3) & INC_MASK))
    await bench.drain()

    # no room: INBOUND_LIMIT 0 refuses every new message
    bench.config.inbound_limit = 0
    bench.apply_config()
    send(bench, data(bench, src, 3, MULTI, attempt=0x21))
    send(bench, data(bench, src, 4, MULTI, 2 * MTU, attempt=0x22))
    await bench.drain()
    bench.config.inbound_limit = 1024
    bench.apply_config()


@cocotb.test()
async def test_reset_window_state(dut):
    """reset with peer rows in flight, a header in the first cycle after it, then stale seen words stay unseen"""
    bench = await setup(dut, 29, learn=False)
    rng = __import__("random").Random(29)
    for round_index in range(3):
        set_ready(bench, rng.choice([1.0, 0.5]))
        peers = [130 + peer for peer in range(4)]
        for msn in range(300):
            for src in peers:
                send(bench, data(bench, src, msn, 256, inc=0x40 + round_index))
        await bench.cycles(rng.randint(200, 600))
        bench.in_reset = True
        dut.rst.value = 1
        dut.s_axis_rx_hdr_tvalid.value = 0
        await bench.cycles(rng.randint(1, 4))
        bench.inputs.clear()
        bench.emulator.reset()
        bench.model.reset()
        bench.expected = {name: __import__("collections").deque() for name in bench.expected}
        bench.events = {name: 0 for name in bench.events}
        bench.malformed = [0] * MALF_N
        bench.rel_word = None
        dut.s_rel_valid.value = 0
        # rst falls between clock edges, so that no assertion attempt starts at the edge where it falls
        await FallingEdge(dut.clk)

        # the restarted sender gives up MSN 0 first, so the header in the first cycle finds it seen
        first = control(bench, ACK, ACK_ABORTED, 0, peers[0], 0, msg_len=256, inc=0x50 + round_index)
        send(bench, first)
        dut.s_axis_rx_hdr_tdata.value = first[0]
        dut.s_axis_rx_hdr_tuser.value = first[1]
        dut.s_axis_rx_hdr_tvalid.value = 1
        dut.rst.value = 0
        bench.in_reset = False
        await RisingEdge(dut.clk)
        if value_of(dut.init_done) != 0 or value_of(dut.s_axis_rx_hdr_tready) != 0:
            bench.error("first cycle after reset: init_done or tready already high")
        await bench.wait_init()
        for msn in range(300):
            for src in peers:
                send(bench, data(bench, src, msn, 256, inc=0x50 + round_index))
        await bench.drain()
        if bench.outcomes.get("seen", 0) < round_index + 1:
            raise TestFailure(f"outcomes {bench.outcomes}: the MSN given up after reset was not answered ACK OK")


@cocotb.test()
async def test_hole_skips_back_to_back(dut):
    """several peers need the hole rule in consecutive cycles, under heavy output backpressure"""
    bench = await setup(dut, 30, learn=False)
    set_ready(bench, 1.0)
    timeout = bench.config.hole_timeout
    peers = [150 + peer for peer in range(6)]
    bench.set_now(500)
    for src in peers:
        for msn in range(1, WINDOW):
            send(bench, data(bench, src, msn, 256))
    await bench.drain()
    bench.set_now(500 + timeout)
    set_ready(bench, 0.1)
    for offset in (1, 2, 3):
        for src in peers:
            send(bench, data(bench, src, WINDOW + offset, 256))
            send(bench, data(bench, src, 2 * WINDOW + offset, 256))
    await bench.drain()
    skipped = bench.outcomes.get("hole skipped, delivered", 0)
    if skipped != len(peers):
        raise TestFailure(f"{skipped} hole skips delivered, expected one for each of {len(peers)} peers")


@cocotb.test()
async def test_hole_waits_for_later_word(dut):
    """the hole time starts only when a header past the base word shows that the whole base word was sent"""
    bench = await setup(dut, 31, learn=False)
    set_ready(bench, 1.0)
    timeout = bench.config.hole_timeout
    start = 1000
    later = start + 10 * timeout

    # an idle peer sends MSN 63 long after the rest of its base word, MSN 63 is lost, then many messages follow
    src = 160
    bench.set_now(start)
    await fill_window(bench, src, range(63))
    bench.set_now(later)
    await fill_window(bench, src, [msn for msn in range(64, WINDOW) if msn != 100])
    send(bench, data(bench, src, WINDOW, 256))
    send(bench, data(bench, src, 63, MULTI, probe=1))
    await bench.drain()
    if bench.outcomes.get("probe of unseen", 0) != 1:
        raise TestFailure(f"outcomes {bench.outcomes}: the probe of the lost MSN was not answered with a RESEND")
    bench.set_now(later + timeout - 1)
    send(bench, data(bench, src, WINDOW + 1, 256))
    await bench.drain()
    bench.set_now(later + timeout)
    send(bench, data(bench, src, WINDOW + 2, 256))
    send(bench, data(bench, src, 63, MULTI, probe=1))
    await bench.drain()
    if bench.model.peers[src].base != 64:
        raise TestFailure(f"model base {bench.model.peers[src].base}, test expects 64")

    # the first header past the base word is at the window end, or is followed at once by one there
    for round_index, ready in enumerate((1.0, 0.4)):
        set_ready(bench, ready)
        first, second = 161 + 2 * round_index, 162 + 2 * round_index
        bench.set_now(start)
        await fill_window(bench, first, range(63))
        await fill_window(bench, second, range(63))
        bench.set_now(later)
        send(bench, data(bench, first, WINDOW + 5, 256))
        send(bench, data(bench, second, 64, 256))
        send(bench, data(bench, second, WINDOW + 5, 256))
        send(bench, control(bench, ACK, ACK_ABORTED, 0, second, WINDOW + 6, msg_len=256))
        send(bench, data(bench, first, 63, MULTI, probe=1))
        await bench.drain()
        bench.set_now(later + timeout)
        for src in (first, second):
            send(bench, data(bench, src, WINDOW + 7, 256))
        await bench.drain()
        for src in (first, second):
            if bench.model.peers[src].base != 64:
                raise TestFailure(f"model base of peer {src} is {bench.model.peers[src].base}, test expects 64")

    # a skip of the whole window lands the header at the old window end in the new base word, which shows
    # nothing about the rest of that word, so the hole time starts with the next header past it
    set_ready(bench, 1.0)
    src = 165
    bench.set_now(start)
    await fill_window(bench, src, [msn for msn in range(WINDOW) if msn != 63])
    bench.set_now(start + timeout)
    send(bench, data(bench, src, WINDOW, 256))
    send(bench, data(bench, src, WINDOW + 60, MULTI, probe=1))
    await bench.drain()
    bench.set_now(start + 2 * timeout)
    send(bench, data(bench, src, 2 * WINDOW + 5, 256))
    await bench.drain()
    bench.set_now(start + 3 * timeout)
    send(bench, data(bench, src, 2 * WINDOW + 6, 256))
    await bench.drain()
    if bench.model.peers[src].base != WINDOW + 64:
        raise TestFailure(f"model base {bench.model.peers[src].base}, test expects {WINDOW + 64}")


@cocotb.test()
async def test_hole_ignores_seen_msns(dut):
    """headers about seen MSNs of the base word leave the hole time alone, so a live message holds no dead hole"""
    bench = await setup(dut, 32, learn=False)
    timeout = bench.config.hole_timeout
    dead, live = 10, 20
    for round_index, ready in enumerate((1.0, 0.4)):
        set_ready(bench, ready)
        src = 170 + 2 * round_index
        start = 2000 + 1000 * round_index
        bench.set_now(start)
        await fill_window(bench, src, [msn for msn in range(65) if msn not in (dead, live)])
        send(bench, data(bench, src, live, MULTI))
        await bench.drain()

        # the live message probes every 15 ticks, the last probe just ahead of a header past the window end
        for tick in range(15, timeout, 15):
            bench.set_now(start + tick)
            send(bench, data(bench, src, live, MULTI, probe=1))
            await bench.drain()
        bench.set_now(start + timeout)
        send(bench, data(bench, src, live, MULTI, probe=1))
        send(bench, data(bench, src, WINDOW + 5, 256))
        send(bench, data(bench, src, live, MULTI, MTU))
        send(bench, data(bench, src, dead, 256))
        send(bench, data(bench, src, live, MULTI, 2 * MTU))
        await bench.drain()
        if bench.model.peers[src].base != 64:
            raise TestFailure(f"model base {bench.model.peers[src].base}, test expects 64")

        # an unseen MSN of the base word still restarts the hole time
        src += 1
        bench.set_now(start)
        await fill_window(bench, src, [msn for msn in range(65) if msn != dead])
        bench.set_now(start + timeout - 1)
        send(bench, data(bench, src, dead, MULTI, probe=1))
        send(bench, data(bench, src, WINDOW + 5, 256))
        await bench.drain()
        bench.set_now(start + 2 * timeout - 1)
        send(bench, data(bench, src, WINDOW + 6, 256))
        await bench.drain()
        if bench.model.peers[src].base != 64:
            raise TestFailure(f"model base {bench.model.peers[src].base}, test expects 64")
    skipped = bench.outcomes.get("hole skipped, delivered", 0)
    if skipped != 4:
        raise TestFailure(f"outcomes {bench.outcomes}: {skipped} hole skips delivered, expected 4")


@cocotb.test()
async def test_stale_abort_hits(dut):
    """a sender's ACK ABORTED from an older incarnation still aborts its live message and marks no MSN"""
    bench = await setup(dut, 33, learn=False)
    old, new = 0x51, 0x52
    for round_index, ready in enumerate((1.0, 0.4)):
        set_ready(bench, ready)
        src = 180 + round_index
        send(bench, data(bench, src, 5, MULTI, inc=old))
        send(bench, data(bench, src, 7, 256, inc=old))
        await bench.drain()
        headers = (data(bench, src, 0, 256, inc=new), control(bench, ACK, ACK_ABORTED, 0, src, 5, inc=old),
                   control(bench, ACK, ACK_ABORTED, 0, src, 6, msg_len=256, inc=old),
                   data(bench, src, 5, 256, inc=new), data(bench, src, 6, 256, inc=new),
                   data(bench, src, 5, MULTI, MTU, inc=old))
        for pair in headers:
            send(bench, pair)
            if round_index == 0:
                await bench.drain()
        await bench.drain()
    hits = bench.outcomes.get("stale source incarnation, abort hit", 0)
    if hits != 2 or bench.model.events["stale_inc"] != 6:
        raise TestFailure(f"outcomes {bench.outcomes}, STALE_INC {bench.model.events['stale_inc']}: "
                          "expected two stale aborts that hit and six stale headers")


@cocotb.test()
async def test_window_all_words_full(dut):
    """with every other word full, the base word completes or is skipped and the base moves by the whole window"""
    bench = await setup(dut, 34, learn=False)
    timeout = bench.config.hole_timeout
    for round_index, ready in enumerate((1.0, 0.4)):
        set_ready(bench, ready)
        src = 190 + 2 * round_index
        start = 4000 * (round_index + 1)
        bench.set_now(start)

        # the last MSN of word 0 completes the window
        await fill_window(bench, src, [msn for msn in range(WINDOW) if msn != 63])
        for pair in (data(bench, src, 63, 256), data(bench, src, WINDOW, 256), data(bench, src, 62, 256),
                     data(bench, src, WINDOW + 63, MULTI, probe=1), data(bench, src, 2 * WINDOW - 1, 256),
                     data(bench, src, 2 * WINDOW, 256), data(bench, src, WINDOW + 1, 256),
                     control(bench, ACK, ACK_ABORTED, 0, src, WINDOW + 64 + 2, msg_len=256)):
            send(bench, pair)
        await bench.drain()
        if bench.model.peers[src].base != WINDOW:
            raise TestFailure(f"model base {bench.model.peers[src].base}, test expects {WINDOW}")

        # the hole rule skips word 0 and the header at the old window end lands in the new base word
        src += 1
        await fill_window(bench, src, [msn for msn in range(WINDOW) if msn != 63])
        bench.set_now(start + timeout)
        for pair in (data(bench, src, WINDOW, 256), data(bench, src, WINDOW + 1, 256), data(bench, src, 63, 256),
                     data(bench, src, WINDOW + 60, MULTI, probe=1)):
            send(bench, pair)
        await bench.drain()
        if bench.model.peers[src].base != WINDOW:
            raise TestFailure(f"model base {bench.model.peers[src].base}, test expects {WINDOW}")


def creq_fields(bench, start):
    return [unpack("CREQ", word, ("type", "offset", "length", "attempt", "msn"))
            for word in bench.out_log["creq"][start:]]


@cocotb.test()
async def test_probe_answer_by_level(dut):
    """a probe of an unseen multi-packet MSN asks for its first packet at every unscheduled level and every
    UNSCHED_BYTES, a single-packet probe for the whole message, and every answer echoes the attempt"""
    bench = await setup(dut, 35, learn=False)
    set_ready(bench, 1.0)
    src, msn = 200, 5
    # (message length, offset, answer)
    shapes = [(MTU + 1, 0, MTU), (MULTI, 0, MTU), (MULTI, 2 * MTU, MTU), (24 * MTU, 0, MTU), (200000, 0, MTU),
              (MAX_MSG, 0, MTU), (1, 0, 1), (256, 0, 256), (MTU, 0, MTU)]
    # UNSCHED_BYTES 0 is legal and leaves the answer as it is
    for unsched in (24 * MTU, MTU, 2 * MTU, 0):
        bench.config.unsched_bytes = unsched
        bench.apply_config()
        start = len(bench.out_log["creq"])
        wanted = []
        for level in range(8):
            for number, (msg_len, offset, length) in enumerate(shapes):
                attempt = (level * 31 + number * 7 + unsched // MTU) & 0xFF
                send(bench, data(bench, src, msn, msg_len, offset, probe=1, grant_prio=level, attempt=attempt))
                wanted.append(dict(type=RESEND, offset=0, length=length, attempt=attempt, msn=msn))
        await bench.drain()
        seen = creq_fields(bench, start)
        if seen != wanted:
            wrong = [(index, want, got) for index, (want, got) in enumerate(zip(wanted, seen)) if want != got]
            raise TestFailure(f"UNSCHED_BYTES {unsched}: {len(seen)} answers for {len(wanted)} probes, "
                              f"first differences (index, expected, seen) {wrong[:3]}")
    bench.config.unsched_bytes = Config().unsched_bytes
    bench.apply_config()

    # the probes stored nothing: the MSN still allocates, and a probe of it then goes to the inbound state
    send(bench, data(bench, src, msn, MULTI))
    send(bench, data(bench, src, msn, MULTI, probe=1, grant_prio=3))
    send(bench, data(bench, src, msn + 1, MULTI, probe=1, grant_prio=3, attempt=0x3C))
    await bench.drain()
    if bench.model.live() != 1 or bench.outcomes.get("hit", 0) != 1:
        raise TestFailure(f"outcomes {bench.outcomes}, {bench.model.live()} live: expected one allocation and one hit")
    await release_all(bench)


async def expect_flags_malformed(bench, label, pair):
    before = len(bench.malformed_pulses)
    send(bench, pair)
    await bench.drain()
    pulses = [value for _, value in bench.malformed_pulses[before:]]
    if pulses != [1 << MALF_INDEX["FLAGS"]]:
        bench.error(f"{label}: ev_malformed pulses {pulses}, expected one FLAGS pulse")


@cocotb.test()
async def test_urgent_flag(dut):
    """URGENT is taken on a RESEND and passed on to the outbound table, on any other type it is malformed (FLAGS),
    and the reserved flag bit 15 is malformed on every type"""
    bench = await setup(dut, 36, learn=False)
    set_ready(bench, 1.0)
    own = bench.config.incarnation
    src = 210
    start = len(bench.out_log["pctl"])
    send(bench, control(bench, RESEND, 0, 1, src, 5, offset=MTU, length=MTU, flag_urgent=1))
    send(bench, control(bench, RESEND, 0, 1, src, 6, offset=0, length=MTU))
    send(bench, control(bench, RESEND, 0, 1, src, 7, msg_len=9000, offset=2 * MTU, length=808, flag_urgent=1))
    send(bench, control(bench, RESEND, 0, 1, src, 8, offset=0, length=MTU, flag_urgent=1, dst_inc=own ^ 1))
    await bench.drain()
    urgent = [F("PCTL_FLAG_URGENT").get(word) for word in bench.out_log["pctl"][start:]]
    if urgent != [1, 0, 1] or any(bench.malformed):
        raise TestFailure(f"URGENT on RESEND: outbound table flags {urgent}, expected [1, 0, 1], "
                          f"malformed counts {bench.malformed}")

    others = [
        ("DATA", data(bench, src, 1, 256)),
        ("multi-packet DATA", data(bench, src, 2, MULTI, MTU)),
        ("PROBE", data(bench, src, 3, MULTI, probe=1)),
        ("GRANT", control(bench, GRANT, 0, 1, src, 4, offset=MTU)),
        ("ACK OK", control(bench, ACK, ACK_OK, 1, src, 4)),
        ("receiver ACK ABORTED", control(bench, ACK, ACK_ABORTED, 1, src, 4)),
        ("sender ACK ABORTED", control(bench, ACK, ACK_ABORTED, 0, src, 4)),
        ("sender ACK UNKNOWN", control(bench, ACK, ACK_UNKNOWN, 0, src, 4, echo_inc=SOURCE_INC)),
        ("BUSY NO_ROOM", control(bench, BUSY, BUSY_NO_ROOM, 1, src, 4)),
        ("BUSY WINDOW", control(bench, BUSY, BUSY_WINDOW, 1, src, 4)),
        ("BUSY WAITING", control(bench, BUSY, BUSY_WAITING, 1, src, 4)),
        ("BUSY NOT_SENT", control(bench, BUSY, BUSY_NOT_SENT, 0, src, 4, length=MTU)),
    ]
    for label, pair in others:
        word, tuser = pair
        await expect_flags_malformed(bench, f"URGENT on {label}", (F("HDR_FLAG_URGENT").put(word, 1), tuser))
        await expect_flags_malformed(bench, f"bit 15 on {label}", (F("HDR_FLAGS_RSVD").put(word, 1), tuser))
    resend = control(bench, RESEND, 0, 1, src, 5, offset=MTU, length=MTU)
    await expect_flags_malformed(bench, "bit 15 on RESEND", (F("HDR_FLAGS_RSVD").put(resend[0], 1), resend[1]))
    await expect_flags_malformed(bench, "bit 15 on URGENT RESEND",
                                 (F("HDR_FLAGS_RSVD").put(F("HDR_FLAG_URGENT").put(resend[0], 1), 1), resend[1]))
    bench.raise_errors()


@cocotb.test()
async def test_hole_age_past_half_range(dut):
    """a hole age of 2^15 or more counts as expired whatever HOLE_TIMEOUT holds, a hole time ahead of now as well"""
    bench = await setup(dut, 37, learn=False)
    set_ready(bench, 1.0)

    # a timeout above every age below 2^15, so only the age bit can expire the hole
    bench.config.hole_timeout = TIME_MASK
    bench.apply_config()
    start = 1000
    src = 220
    bench.set_now(start)
    await fill_window(bench, src, [64])
    for age, base in ((0x7FFF, 0), (0x8000, 64)):
        bench.set_now(start + age)
        send(bench, data(bench, src, WINDOW, 256))
        await bench.drain()
        if bench.model.peers[src].base != base:
            raise TestFailure(f"age {age:#x}: model base {bench.model.peers[src].base}, test expects {base}")

    # the timebase seen behind the hole time
    src = 221
    bench.set_now(start)
    await fill_window(bench, src, [64])
    bench.set_now(start - 100)
    send(bench, data(bench, src, WINDOW + 1, 256))
    send(bench, control(bench, ACK, ACK_ABORTED, 0, src, WINDOW + 64, msg_len=256))
    await bench.drain()
    if bench.model.peers[src].base != 64:
        raise TestFailure(f"hole time ahead of now: model base {bench.model.peers[src].base}, test expects 64")

    # the largest value the register holds
    bench.config.hole_timeout = 0x7FFF
    bench.apply_config()
    src = 222
    bench.set_now(start)
    await fill_window(bench, src, [64])
    for age, base in ((0x7FFE, 0), (0x7FFF, 64)):
        bench.set_now(start + age)
        send(bench, data(bench, src, WINDOW + 2, 256))
        await bench.drain()
        if bench.model.peers[src].base != base:
            raise TestFailure(f"HOLE_TIMEOUT 0x7FFF, age {age:#x}: model base {bench.model.peers[src].base}, "
                              f"test expects {base}")


async def wait_taken(bench, limit):
    start = bench.cycle
    while bench.inputs or bench.entering:
        if bench.cycle - start > limit:
            raise TestFailure(f"{len(bench.inputs)} headers still not taken {limit} cycles after they were offered")
        await RisingEdge(bench.dut.clk)
    # the last header leaves the pipeline
    await bench.cycles(8)


@cocotb.test()
async def test_completion_queue_held(dut):
    """with the completion output held, headers are still taken and single-packet DATA without room are dropped"""
    bench = await setup(dut, 38, learn=False)
    set_ready(bench, 1.0)
    bench.ready_chance["cpl"] = 0.0
    await bench.cycles(4)

    # 40 single-packet messages back to back: the first 16 fill the queue, the rest are dropped unanswered
    src = 230
    base = bench.model.peer(src).base
    msns = list(range(base, base + 40))
    first = len(bench.accept_cycles)
    for msn in msns:
        send(bench, data(bench, src, msn, 256))
    await wait_taken(bench, 60)
    cycles = bench.accept_cycles[first:]
    if cycles[-1] - cycles[0] > len(cycles) + 4:
        raise TestFailure(f"40 headers offered back to back took {cycles[-1] - cycles[0]} cycles with the "
                          f"completion output held")
    stored = [msn for msn in msns if (src, msn, SOURCE_INC) in bench.model.finished]
    if stored != msns[:CPL_QUEUE] or bench.model.events["data_dropped"] != len(msns) - CPL_QUEUE:
        raise TestFailure(f"model stored MSNs {stored} and dropped {bench.model.events['data_dropped']}, "
                          f"the test expects the first {CPL_QUEUE} stored")
    if bench.events["data_dropped"] != len(msns) - CPL_QUEUE:
        raise TestFailure(f"ev_data_dropped pulsed {bench.events['data_dropped']} times with the queue full, "
                          f"expected {len(msns) - CPL_QUEUE}")

    # still held: duplicates, PROBEs of dropped MSNs, receiver control and one more new message are taken
    first = len(bench.accept_cycles)
    for msn in msns[:4]:
        send(bench, data(bench, src, msn, 256, retransmit=1))
    for msn in msns[CPL_QUEUE:CPL_QUEUE + 4]:
        send(bench, data(bench, src, msn, 256, probe=1))
    for index in range(8):
        send(bench, control(bench, ACK, ACK_OK, 1, 300 + index, index))
    send(bench, data(bench, src, base + 40, 256))
    await wait_taken(bench, 40)
    if len(bench.accept_cycles) - first != 17:
        raise TestFailure(f"{len(bench.accept_cycles) - first} of 17 headers taken with the completion output held")
    if (src, base + 40, SOURCE_INC) in bench.model.finished:
        raise TestFailure("the model stored a new message while the completion queue was full")

    # room back: every dropped MSN and the last one are sent again and stored, stored ones answered ACK OK
    bench.ready_chance["cpl"] = 1.0
    await bench.drain()
    for msn in msns[CPL_QUEUE:] + [base + 40] + msns[:2]:
        send(bench, data(bench, src, msn, 256, retransmit=1))
    await bench.drain()

    completed = collections.Counter(F("CPL_MSN").get(word) for word in bench.out_log["cpl"])
    wrong = {msn: completed[msn] for msn in msns + [base + 40] if completed[msn] != 1}
    if wrong or sum(completed.values()) != len(msns) + 1:
        raise TestFailure(f"completions by MSN not exactly one each: {wrong}, {sum(completed.values())} in all")
    report(f"test_completion_queue_held: {bench.model.events['data_dropped']} single-packet DATA dropped for "
           f"completion room, {len(msns) + 1} messages completed once each")
