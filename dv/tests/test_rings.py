import collections
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles

from env.host_rings import (
    ERROR_BAD_COMMAND,
    ERROR_CMD_READ_ERR,
    ERROR_CPL_WRITE_ERR,
    IRQ_CPL,
    IRQ_ERROR,
    RESP_DECERR,
    RESP_OKAY,
    RESP_SLVERR,
    IrqMonitor,
    read_int,
    ring_testbench,
    wait_for,
)
from env.traffic import payload_for
from model import defs
from model.config import MALFORMED_BASE, REG, STATUS_IDLE, STATUS_INIT_DONE
from model.wire import Command, Header, Packet

warnings.filterwarnings("ignore", category=DeprecationWarning)

BYTES_MASK = 0x1FFFFF
COUNT_MASK = 0xFF
TICKS_MASK = 0xFFFF
TIMER_MASK = 0x7FFF
MAX_MSG_BYTES = defs.MAX_MSG_BYTES

# name, address, access, reset value, writable bits
REGISTERS = [
    ("ID", 0x000, "RO", 0x424C4E01, 0),
    ("CTRL", 0x004, "RW", 0, 0x1),
    ("STATUS", 0x008, "RO", None, 0),
    ("ERROR", 0x00C, "W1C", 0, 0x7),
    ("LOCAL_ID", 0x010, "RW", 0, 0x3FF),
    ("INCARNATION", 0x014, "RW", 0, 0xFFFF),
    ("UNSCHED_BYTES", 0x018, "RW", 98304, BYTES_MASK),
    ("GRANT_WINDOW", 0x01C, "RW", 98304, BYTES_MASK),
    ("GRANT_QUANTUM", 0x020, "RW", 16384, BYTES_MASK),
    ("PRIO_SPLIT", 0x024, "RW", 4, 0x7),
    ("CUTOFF0", 0x028, "RW", 1024, BYTES_MASK),
    ("CUTOFF1", 0x02C, "RW", 8192, BYTES_MASK),
    ("CUTOFF2", 0x030, "RW", 65536, BYTES_MASK),
    ("CUTOFF3", 0x034, "RW", 1048576, BYTES_MASK),
    ("CUTOFF4", 0x038, "RW", 1048576, BYTES_MASK),
    ("CUTOFF5", 0x03C, "RW", 1048576, BYTES_MASK),
    ("CUTOFF6", 0x040, "RW", 1048576, BYTES_MASK),
    ("INBOUND_LIMIT", 0x044, "RW", 1024, 0x7FF),
    ("DATA_GAP", 0x048, "RW", 2, 0xF),
    ("TICK_CYCLES", 0x04C, "RW", 107, TICKS_MASK),
    ("RESEND_TIMEOUT", 0x050, "RW", 100, TIMER_MASK),
    ("RESEND_ROUNDS", 0x054, "RW", 8, COUNT_MASK),
    ("PROBE_TIMEOUT", 0x058, "RW", 15, TIMER_MASK),
    ("PROBE_LIMIT", 0x05C, "RW", 8, COUNT_MASK),
    ("BACKOFF", 0x060, "RW", 10, TIMER_MASK),
    ("BUSY_LIMIT", 0x064, "RW", 16, COUNT_MASK),
    ("TOMBSTONE", 0x068, "RW", 368, TIMER_MASK),
    ("HOLE_TIMEOUT", 0x06C, "RW", 384, TIMER_MASK),
    ("CMD_BASE_LO", 0x080, "RW", 0, 0xFFFFFFE0),
    ("CMD_BASE_HI", 0x084, "RW", 0, 0xFFFFFFFF),
    ("CMD_SIZE", 0x088, "RW", 0, 0x1F),
    ("CMD_PROD", 0x08C, "RW", 0, 0xFFFFFFFF),
    ("CMD_CONS", 0x090, "RO", 0, 0),
    ("CPL_BASE_LO", 0x0A0, "RW", 0, 0xFFFFFFE0),
    ("CPL_BASE_HI", 0x0A4, "RW", 0, 0xFFFFFFFF),
    ("CPL_SIZE", 0x0A8, "RW", 0, 0x1F),
    ("CPL_PROD", 0x0AC, "RO", 0, 0),
    ("CPL_CONS", 0x0B0, "RW", 0, 0xFFFFFFFF),
    ("IRQ_ENABLE", 0x0C0, "RW", 0, 0x3),
    ("IRQ_STATUS", 0x0C4, "W1C", 0, 0x3),
    ("IRQ_THRESHOLD", 0x0C8, "RW", 1, 0xFFFF),
]
COUNTER_NAMES = ["RX_HEADERS", "TX_HEADERS", "RX_DELIVERED", "TX_COMPLETED", "BUSY_SENT", "DATA_DROPPED",
                 "CTRL_DROPPED", "RETRANSMITTED", "INC_MISMATCH", "STALE_INC", "BAD_COMMAND"]
for _index, _name in enumerate(COUNTER_NAMES):
    REGISTERS.append((_name, 0x100 + 4 * _index, "RO", 0, 0))
for _index in range(defs.MALF_N):
    REGISTERS.append((f"MALFORMED{_index}", MALFORMED_BASE + 4 * _index, "RO", 0, 0))


def bad_command(rng, cookie):
    kind = rng.randrange(4)
    if kind == 0:
        return Command(address=rng.getrandbits(64), length=0, dst_id=rng.randrange(1024), cookie=cookie)
    if kind == 1:
        return Command(address=rng.getrandbits(64), length=MAX_MSG_BYTES + 1 + rng.randrange(1 << 20),
                       dst_id=rng.randrange(1024), cookie=cookie)
    if kind == 2:
        return Command(address=rng.getrandbits(64), length=0xFFFFFFFF, dst_id=rng.randrange(1024), cookie=cookie)
    return Command(address=rng.getrandbits(64), length=1 + rng.randrange(MAX_MSG_BYTES),
                   dst_id=1024 + rng.randrange(0xFC00), cookie=cookie)


def check_bad_completions(completions, commands):
    errors = []
    seen = collections.defaultdict(list)
    for completion in completions:
        seen[completion.cookie].append(completion)
    for command in commands:
        found = seen.pop(command.cookie, [])
        expected = (defs.CPL_KIND_TX, defs.ST_BAD_COMMAND, 0, command.dst_id, command.length)
        got = [(c.kind, c.status, c.msn, c.peer_id, c.length) for c in found]
        if got != [expected]:
            errors.append(f"command cookie {command.cookie:#x}: completions {got}, expected [{expected}]")
    for cookie, completions in seen.items():
        errors.append(f"completion nobody posted: {[c.describe() for c in completions]}")
    return errors


async def post_direct(tb, commands, doorbell=True):
    for command in commands:
        tb.host.write_command(command)
    if doorbell:
        await tb.host.ring_doorbell()


async def wait_taken(tb, count, limit=20000):
    async def enough():
        tb.host.take_completions()
        return len(tb.host.completions) >= count
    await wait_for(tb.dut, enough, limit, what=f"{count} completions")


async def settle_counters(tb, name, value, limit=4000):
    async def reached():
        return await tb.host.read(name) == value
    await wait_for(tb.dut, reached, limit, what=f"{name} = {value}")


def finish_checks(tb, errors, name, extra=""):
    errors = list(errors) + tb.host.checker.outcome()
    checker = tb.host.checker
    tb.log.info(f"{name}: completion entries written {checker.cpl_written}, ring passes {checker.stats['passes']}, "
                f"most entries pending {checker.stats['most_entries_pending']}, command entries fetched "
                f"{len(checker.fetched)}, slave {dict(tb.host.slave.stats)}{'; ' + extra if extra else ''}")
    for error in errors[:25]:
        tb.log.error(error)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def settle_posted(tb, limit):
    waited = 0
    while tb.outstanding_work() and waited < limit:
        await ClockCycles(tb.dut.clk, 64)
        waited += 64
    return {c.cookie for c in tb.rtl_completions()}


# command ring


@cocotb.test()
async def test_cmd_ring_wrap(dut):
    tb = ring_testbench(dut, dict(cmd_size_log2=4, seed=11), seed=1101, peer_count=4, axi_ready_percent=70)
    await tb.start()
    rng = random.Random(1101)
    count = 320
    for _ in range(count):
        tb.post_rtl(rng.randint(1, 4), rng.choice([1, 64, 200, 1500, 4096, 6000]), misalign=rng.randrange(32))
    cycles = await tb.drain(max_cycles=3_000_000)
    errors = await tb.check_outcome()
    cmd_cons = await tb.host.read("CMD_CONS")
    if cmd_cons != count:
        errors.append(f"CMD_CONS {cmd_cons}, expected {count}")
    repeated = [p for p, n in tb.host.checker.fetched.items() if n > 1]
    if repeated:
        errors.append(f"command entries fetched more than once: {repeated[:8]}")
    if len(tb.host.checker.fetched) != count:
        errors.append(f"{len(tb.host.checker.fetched)} command entries fetched, expected {count}")
    finish_checks(tb, errors, "command ring wrap",
                  f"{count} commands through 16 entries in {cycles} cycles, most pending seen by software "
                  f"{tb.host.most_commands_pending}")


@cocotb.test()
async def test_cmd_ring_empty(dut):
    tb = ring_testbench(dut, dict(cmd_size_log2=4, seed=12), seed=1201, peer_count=1)
    await tb.start()
    slave = tb.host.slave
    errors = []

    async def quiet(cycles, what):
        before = slave.stats["read_bursts"]
        await ClockCycles(dut.clk, cycles)
        if slave.stats["read_bursts"] != before:
            errors.append(f"{slave.stats['read_bursts'] - before} command reads {what}")
        cons = await tb.host.read("CMD_CONS")
        if cons != tb.host.cmd_prod:
            errors.append(f"CMD_CONS {cons} {what}, CMD_PROD {tb.host.cmd_prod}")

    # enabled with an empty ring
    await quiet(3000, "with the ring empty after enable")

    # doorbell with the value it already has
    await tb.host.ring_doorbell()
    await quiet(1000, "after a doorbell that adds nothing")

    # entries posted while disabled wait for ENABLE
    rng = random.Random(1201)
    commands = [bad_command(rng, 0x100 + index) for index in range(5)]
    await tb.host.write("CTRL", 0)
    await ClockCycles(dut.clk, 20)
    before = slave.stats["read_bursts"]
    await post_direct(tb, commands)
    await ClockCycles(dut.clk, 2000)
    if slave.stats["read_bursts"] != before:
        errors.append("command read while CTRL.ENABLE is 0")
    if await tb.host.read("CMD_CONS") != 0:
        errors.append("CMD_CONS moved while CTRL.ENABLE is 0")
    await tb.host.write("CTRL", 1)
    await wait_taken(tb, len(commands))
    await quiet(2000, "once the ring is empty again")

    # wrap to empty with the pointers at index 0 again
    more = [bad_command(rng, 0x200 + index) for index in range(11)]
    await post_direct(tb, more)
    await wait_taken(tb, len(commands) + len(more))
    await quiet(2000, "with both pointers at 16")
    errors += check_bad_completions(tb.host.completions, commands + more)
    finish_checks(tb, errors, "command ring empty")


@cocotb.test()
async def test_cmd_ring_full(dut):
    tb = ring_testbench(dut, dict(cmd_size_log2=4, seed=13), seed=1301, peer_count=1, axi_ready_percent=60)
    await tb.start()
    rng = random.Random(1301)
    size = 16
    errors = []
    posted = []
    cookie = 0x3000
    for round_index, lead in enumerate([0, 3, 7, 1, 15, 8, 0, 5, 12, 2]):
        # a few entries first so that each full ring starts at another index
        first = []
        for _ in range(lead):
            first.append(bad_command(rng, cookie))
            cookie += 1
        if first:
            await post_direct(tb, first)
            posted += first
            await wait_taken(tb, len(posted))
        cons = await tb.host.read("CMD_CONS")
        if cons != tb.host.cmd_prod:
            errors.append(f"round {round_index}: CMD_CONS {cons} before filling, CMD_PROD {tb.host.cmd_prod}")
        # PROD - CONS = size in a single doorbell
        batch = []
        for _ in range(size):
            batch.append(bad_command(rng, cookie))
            cookie += 1
        if round_index % 2:
            await tb.host.write("CTRL", 0)
        await post_direct(tb, batch)
        if round_index % 2:
            await ClockCycles(dut.clk, 50)
            await tb.host.write("CTRL", 1)
        posted += batch
        await wait_taken(tb, len(posted))
        await ClockCycles(dut.clk, 50)
        cons = await tb.host.read("CMD_CONS")
        if cons != tb.host.cmd_prod:
            errors.append(f"round {round_index}: CMD_CONS {cons} after a full ring, CMD_PROD {tb.host.cmd_prod}")
    await ClockCycles(dut.clk, 500)
    tb.host.take_completions()
    errors += check_bad_completions(tb.host.completions, posted)
    repeated = [p for p, n in tb.host.checker.fetched.items() if n > 1]
    if repeated:
        errors.append(f"command entries fetched more than once: {repeated[:8]}")
    counter = await tb.host.read("BAD_COMMAND")
    if counter != len(posted):
        errors.append(f"BAD_COMMAND {counter}, expected {len(posted)}")
    finish_checks(tb, errors, "command ring full", f"{len(posted)} commands in 10 full rings")


@cocotb.test()
async def test_doorbell_during_fetch(dut):
    tb = ring_testbench(dut, dict(cmd_size_log2=5, seed=14), seed=1401, peer_count=1)
    await tb.start()
    slave = tb.host.slave
    slave.reorder = False
    rng = random.Random(1401)
    errors = []
    posted = []
    cookie = 0x4000
    overlaps = collections.Counter()
    for latency in range(0, 40, 3):
        slave.read_latency = (latency, latency)
        slave.set_ready_percent(1401 + latency, 100 if latency % 2 else 50)
        first = []
        for _ in range(rng.randint(1, 9)):
            first.append(bad_command(rng, cookie))
            cookie += 1
        before = slave.stats["read_bursts"]
        await post_direct(tb, first)
        posted += first
        await wait_for(dut, _async_true(lambda: slave.stats["read_bursts"] > before), 2000, step=1,
                       what="the first command read")
        # the second doorbell lands while the first read is in flight
        second = []
        for _ in range(rng.randint(1, 12)):
            second.append(bad_command(rng, cookie))
            cookie += 1
        in_flight_before = slave.outstanding_reads()
        await post_direct(tb, second)
        overlaps["read in flight at the doorbell" if in_flight_before else "read already answered"] += 1
        posted += second
        await wait_taken(tb, len(posted))
        cons = await tb.host.read("CMD_CONS")
        if cons != tb.host.cmd_prod:
            errors.append(f"latency {latency}: CMD_CONS {cons}, CMD_PROD {tb.host.cmd_prod}")
    await ClockCycles(dut.clk, 300)
    tb.host.take_completions()
    errors += check_bad_completions(tb.host.completions, posted)
    repeated = [p for p, n in tb.host.checker.fetched.items() if n > 1]
    if repeated:
        errors.append(f"command entries fetched more than once: {repeated[:8]}")
    if not overlaps["read in flight at the doorbell"]:
        errors.append("no doorbell was written while a command read was in flight")
    finish_checks(tb, errors, "doorbell during fetch", f"doorbell timing {dict(overlaps)}")


def _async_true(predicate):
    async def condition():
        return predicate()
    return condition


# completion ring


@cocotb.test()
async def test_cpl_ring_wrap(dut):
    tb = ring_testbench(dut, dict(cpl_size_log2=4, seed=21), seed=2101, peer_count=6, axi_ready_percent=75)
    await tb.start()
    rng = random.Random(2101)
    for _ in range(160):
        tb.post_rtl(rng.randint(1, 6), rng.choice([1, 100, 3000, 4096, 9000]))
        tb.post_peer(rng.randint(1, 6), rng.choice([1, 100, 3000, 4096, 9000]))
    cycles = await tb.drain(max_cycles=3_000_000)
    errors = await tb.check_outcome()
    checker = tb.host.checker
    total = len(tb.host.completions)
    if checker.cpl_written != total:
        errors.append(f"{checker.cpl_written} completion entries written, software took {total}")
    if checker.stats["passes"] < 4:
        errors.append(f"only {checker.stats['passes']} passes through the ring")
    finish_checks(tb, errors, "completion ring wrap", f"{total} completions in {cycles} cycles")


@cocotb.test()
async def test_cpl_ring_full(dut):
    tb = ring_testbench(dut, dict(cpl_size_log2=4, seed=22), seed=2201, peer_count=6, axi_ready_percent=80)
    monitor = IrqMonitor(dut, tb.host.slave)
    monitor.watch_intake = True
    await tb.start()
    rng = random.Random(2201)
    errors = []
    full_reached = 0
    size = 16
    for pause in range(3):
        for _ in range(40):
            tb.post_rtl(rng.randint(1, 6), rng.choice([1, 64, 500, 4096, 8000]))
            tb.post_peer(rng.randint(1, 6), rng.choice([1, 64, 500, 4096, 8000]))
        await ClockCycles(dut.clk, 600)
        tb.host.consuming = False
        await ClockCycles(dut.clk, 16)
        cons = tb.host.cpl_cons_written

        async def full():
            return (await tb.host.read("CPL_PROD") - cons) & 0xFFFFFFFF >= size

        try:
            await wait_for(dut, full, 8000, step=32, what="a full completion ring")
            full_reached += 1
        except AssertionError as error:
            tb.log.info(f"pause {pause}: {error}")
        # stay full for a while with traffic still offered
        for _ in range(20):
            await ClockCycles(dut.clk, 200)
            prod = await tb.host.read("CPL_PROD")
            if (prod - cons) & 0xFFFFFFFF > size:
                errors.append(f"pause {pause}: CPL_PROD {prod} with CPL_CONS {cons}")
        tb.progress()
        tb.host.consuming = True
    cycles = await tb.drain(max_cycles=3_000_000)
    errors += await tb.check_outcome()
    if full_reached < 3:
        errors.append(f"the ring was full in {full_reached} of 3 pauses")
    finish_checks(tb, errors, "completion ring full",
                  f"ring full in {full_reached} of 3 pauses, longest receive intake stall "
                  f"{monitor.longest_intake_stall} cycles, drained {cycles} cycles after the last pause")


# AXI error responses


@cocotb.test()
async def test_cmd_read_error(dut):
    tb = ring_testbench(dut, dict(cmd_size_log2=4, seed=31), seed=3101, peer_count=1)
    monitor = IrqMonitor(dut, tb.host.slave)
    await tb.start(registers={"IRQ_ENABLE": IRQ_ERROR})
    # an entry that is never executed would trip the watchdog, so the rounds below bound their own waits
    tb.watchdog_cycles = 1 << 40
    slave = tb.host.slave
    checker = tb.host.checker
    errors = []
    injected = {}

    def read_response(burst, beat):
        pointer = checker.read_pointer.get(burst)
        if pointer is None:
            return RESP_OKAY
        entry = pointer + beat
        if entry in pending_faults and entry not in injected:
            injected[entry] = pending_faults[entry]
            return pending_faults[entry]
        return RESP_OKAY

    slave.read_response = read_response
    cookies = []
    pending_faults = {}
    for round_index, (count, fault_entry, resp) in enumerate([(12, 5, RESP_SLVERR), (10, 16, RESP_DECERR),
                                                              (9, 30, RESP_SLVERR)]):
        start = len(cookies)
        pending_faults[fault_entry] = resp
        cookies += [tb.post_rtl(1, 100 + index) for index in range(count)]

        async def flagged():
            return bool(await tb.host.read("ERROR") & ERROR_CMD_READ_ERR)

        await wait_for(dut, flagged, 20000, what=f"round {round_index}: ERROR.CMD_READ_ERR")
        await ClockCycles(dut.clk, 3000)
        error_register = await tb.host.read("ERROR")
        irq_status = await tb.host.read("IRQ_STATUS")
        cons = await tb.host.read("CMD_CONS")
        done_cookies = {c.cookie for c in tb.rtl_completions()}
        late = [index for index in range(fault_entry, len(cookies)) if cookies[index] in done_cookies]
        stopped = (f"round {round_index}: ERROR {error_register:#x}, IRQ_STATUS {irq_status:#x}, irq "
                   f"{int(monitor.level())}, CMD_CONS {cons}")
        tb.log.info(stopped)
        if error_register != ERROR_CMD_READ_ERR:
            errors.append(f"{stopped}: ERROR expected {ERROR_CMD_READ_ERR:#x}")
        if not irq_status & IRQ_ERROR or not monitor.level():
            errors.append(f"{stopped}: IRQ_STATUS.ERROR and irq expected")
        if cons != fault_entry:
            errors.append(f"{stopped}: CMD_CONS expected to stay at the failed entry {fault_entry}")
        if late:
            errors.append(f"round {round_index}: entries {late} at or after the failed entry completed before "
                          f"the error was cleared")

        # only writing 1 to the bit clears it
        await tb.host.write("ERROR", 0)
        await tb.host.write("ERROR", ERROR_CPL_WRITE_ERR | ERROR_BAD_COMMAND)
        if not await tb.host.read("ERROR") & ERROR_CMD_READ_ERR:
            errors.append(f"round {round_index}: ERROR.CMD_READ_ERR cleared by a write of 0 to it")
        await tb.host.write("IRQ_ENABLE", 0)
        await ClockCycles(dut.clk, 4)
        if monitor.level():
            errors.append(f"round {round_index}: irq high with IRQ_ENABLE 0")
        await tb.host.write("IRQ_ENABLE", IRQ_ERROR)
        await tb.host.write("IRQ_STATUS", IRQ_ERROR)
        await ClockCycles(dut.clk, 4)
        if monitor.level():
            errors.append(f"round {round_index}: irq high after IRQ_STATUS.ERROR was cleared")
        await tb.host.write("ERROR", ERROR_CMD_READ_ERR)
        if await tb.host.read("ERROR"):
            errors.append(f"round {round_index}: ERROR not 0 after the W1C write")
        completed = await settle_posted(tb, 8000)
        missing = [index for index, cookie in enumerate(cookies) if cookie not in completed and cookie in tb.rtl_posted]
        if missing:
            errors.append(f"round {round_index}: entries {missing} never completed after the error was cleared")
            # later rounds still run, without waiting for the lost entries
            for index in missing:
                tb.rtl_posted.pop(cookies[index], None)
        cons = await tb.host.read("CMD_CONS")
        if cons != len(cookies):
            errors.append(f"round {round_index}: CMD_CONS {cons} after the retry, expected {len(cookies)}")
        tb.log.info(f"round {round_index}: entries {start} to {len(cookies) - 1}, fault on {fault_entry}, "
                    f"resumed and drained")
    errors += await tb.check_outcome()
    missing = [entry for entry in pending_faults if entry not in injected]
    if missing:
        errors.append(f"faults never injected on entries {missing}")
    finish_checks(tb, errors, "command read error",
                  f"failed reads {checker.failed_reads}, refetches {checker.stats['refetches']}, in-order reads "
                  f"issued after a failure {checker.reads_after_error}")


@cocotb.test()
async def test_cpl_write_error(dut):
    tb = ring_testbench(dut, dict(cpl_size_log2=4, seed=32), seed=3201, peer_count=2)
    monitor = IrqMonitor(dut, tb.host.slave)
    await tb.start(registers={"IRQ_ENABLE": IRQ_ERROR})
    slave = tb.host.slave
    checker = tb.host.checker
    faults = {3: RESP_SLVERR, 7: RESP_DECERR, 17: RESP_SLVERR}
    injected = {}

    def write_response(burst):
        first = getattr(burst, "first_entry", None)
        if first is None:
            return RESP_OKAY
        for entry in range(first, first + burst.beats):
            if entry in faults and entry not in injected:
                injected[entry] = faults[entry]
                return faults[entry]
        return RESP_OKAY

    slave.write_response = write_response
    errors = []
    for index in range(24):
        tb.post_rtl(1 + index % 2, 50 + index)
        if index % 3 == 0:
            tb.post_peer(1 + index % 2, 70 + index)
    await tb.drain()
    await ClockCycles(dut.clk, 200)
    error_register = await tb.host.read("ERROR")
    irq_status = await tb.host.read("IRQ_STATUS")
    prod = await tb.host.read("CPL_PROD")
    written = checker.cpl_written
    tb.log.info(f"after the faults: ERROR {error_register:#x}, IRQ_STATUS {irq_status:#x}, irq "
                f"{int(monitor.level())}, CPL_PROD {prod}, entries written {written}")
    if error_register != ERROR_CPL_WRITE_ERR:
        errors.append(f"ERROR {error_register:#x}, expected {ERROR_CPL_WRITE_ERR:#x}")
    if not irq_status & IRQ_ERROR or not monitor.level():
        errors.append(f"IRQ_STATUS {irq_status:#x}, irq {int(monitor.level())}: ERROR interrupt expected")
    if prod != written or prod != len(tb.host.completions):
        errors.append(f"CPL_PROD {prod}, entries written {written}, completions taken {len(tb.host.completions)}")
    if sorted(injected) != sorted(faults):
        errors.append(f"faults injected on {sorted(injected)}, planned {sorted(faults)}")
    await tb.host.write("ERROR", ERROR_CMD_READ_ERR | ERROR_BAD_COMMAND)
    if not await tb.host.read("ERROR") & ERROR_CPL_WRITE_ERR:
        errors.append("ERROR.CPL_WRITE_ERR cleared by writing 1 to other bits")
    await tb.host.write("ERROR", ERROR_CPL_WRITE_ERR)
    await tb.host.write("IRQ_STATUS", IRQ_ERROR)
    await ClockCycles(dut.clk, 4)
    if await tb.host.read("ERROR") or monitor.level():
        errors.append("ERROR or irq still set after both W1C writes")
    errors += await tb.check_outcome()
    finish_checks(tb, errors, "completion write error", f"failed writes {checker.failed_writes}")


# interrupt


@cocotb.test()
async def test_irq_threshold(dut):
    tb = ring_testbench(dut, dict(cmd_size_log2=4, seed=41), seed=4101, peer_count=1)
    monitor = IrqMonitor(dut, tb.host.slave)
    await tb.start()
    rng = random.Random(4101)
    errors = []
    posted = []
    cookie = 0x5000

    async def completions(count):
        nonlocal cookie
        batch = []
        for _ in range(count):
            batch.append(bad_command(rng, cookie))
            cookie += 1
        posted.extend(batch)
        await post_direct(tb, batch)
        await settle_counters(tb, "CPL_PROD", len(posted))
        await ClockCycles(dut.clk, 20)

    async def status():
        return await tb.host.read("IRQ_STATUS")

    async def check_levels(step):
        value = await status()
        for enable in range(4):
            await tb.host.write("IRQ_ENABLE", enable)
            await ClockCycles(dut.clk, 4)
            expected = bool(value & enable)
            if monitor.level() != expected:
                errors.append(f"{step}: irq {int(monitor.level())} with IRQ_STATUS {value:#x} and IRQ_ENABLE "
                              f"{enable}")
        await tb.host.write("IRQ_ENABLE", 0)

    async def expect_cpl(step, expected):
        value = await status()
        if bool(value & IRQ_CPL) != expected:
            errors.append(f"{step}: IRQ_STATUS.CPL {value & IRQ_CPL}, expected {int(expected)}")

    await tb.host.write("IRQ_THRESHOLD", 4)
    for count in range(1, 7):
        await completions(1)
        await expect_cpl(f"threshold 4, {count} entries", count >= 4)
        if monitor.level():
            errors.append(f"irq high with IRQ_ENABLE 0 after {count} entries")
    await check_levels("CPL and ERROR set")

    await tb.host.write("IRQ_STATUS", IRQ_ERROR)
    value = await status()
    if value != IRQ_CPL:
        errors.append(f"IRQ_STATUS {value:#x} after clearing ERROR alone, expected CPL only")
    await check_levels("CPL alone")
    await tb.host.write("IRQ_STATUS", 0)
    await expect_cpl("after a write of 0", True)
    await tb.host.write("IRQ_STATUS", IRQ_CPL)
    value = await status()
    if value:
        errors.append(f"IRQ_STATUS {value:#x} after clearing both bits")
    await check_levels("nothing set")

    # the count restarts at the clear
    for count in range(1, 5):
        await completions(1)
        await expect_cpl(f"threshold 4 after a clear, {count} entries", count >= 4)

    # entries written while the bit was set do not count after the clear
    await tb.host.write("IRQ_THRESHOLD", 3)
    await tb.host.write("IRQ_STATUS", IRQ_CPL | IRQ_ERROR)
    await completions(3)
    await expect_cpl("threshold 3, 3 entries", True)
    await completions(2)
    await tb.host.write("IRQ_STATUS", IRQ_CPL)
    await completions(1)
    await expect_cpl("threshold 3, 1 entry after a clear", False)
    await completions(2)
    await expect_cpl("threshold 3, 3 entries after a clear", True)

    # several entries at once
    await tb.host.write("IRQ_THRESHOLD", 5)
    await tb.host.write("IRQ_STATUS", IRQ_CPL)
    await completions(12)
    await expect_cpl("threshold 5, 12 entries in one doorbell", True)

    # threshold 1 with the interrupt enabled
    await tb.host.write("IRQ_THRESHOLD", 1)
    await tb.host.write("IRQ_STATUS", IRQ_CPL | IRQ_ERROR)
    await tb.host.write("IRQ_ENABLE", IRQ_CPL)
    await ClockCycles(dut.clk, 4)
    if monitor.level():
        errors.append("irq high before the entry with threshold 1")
    mark = tb.host.slave.cycle
    await completions(1)
    if not monitor.level() or not monitor.high_since(mark):
        errors.append("irq low after one entry with threshold 1")

    error_register = await tb.host.read("ERROR")
    counter = await tb.host.read("BAD_COMMAND")
    completed = await tb.host.read("TX_COMPLETED")
    if error_register != ERROR_BAD_COMMAND or counter != len(posted) or completed != len(posted):
        errors.append(f"ERROR {error_register:#x}, BAD_COMMAND {counter}, TX_COMPLETED {completed}; "
                      f"{len(posted)} bad commands posted")
    await ClockCycles(dut.clk, 100)
    tb.host.take_completions()
    errors += check_bad_completions(tb.host.completions, posted)
    finish_checks(tb, errors, "interrupt threshold")


@cocotb.test()
async def test_irq_same_cycle(dut):
    tb = ring_testbench(dut, dict(cmd_size_log2=4, seed=42), seed=4201, peer_count=1)
    monitor = IrqMonitor(dut, tb.host.slave)
    await tb.start(registers={"IRQ_THRESHOLD": 1})
    slave = tb.host.slave
    checker = tb.host.checker
    rng = random.Random(4201)
    errors = []
    posted = []
    cookie = 0x6000
    responses = []
    slave.response_observers.append(lambda burst: responses.append(slave.cycle))

    async def sweep(bit, fault):
        nonlocal cookie
        outcomes = []
        await tb.host.write("IRQ_ENABLE", bit)
        slave.write_response = (lambda burst: RESP_SLVERR) if fault else None
        for offset in range(-14, 16):
            slave.hold_b = True
            written = checker.cpl_written
            command = bad_command(rng, cookie)
            cookie += 1
            posted.append(command)
            await post_direct(tb, [command])
            await wait_for(dut, _async_true(lambda: checker.cpl_written > written), 4000, step=1,
                           what="the completion write")
            await ClockCycles(dut.clk, 30)
            prod = await tb.host.read("CPL_PROD")
            if prod != written:
                errors.append(f"CPL_PROD {prod} before the write response of entry {written}")
            # the bad command itself sets IRQ_STATUS.ERROR, so both bits start from 0 here
            await tb.host.write("IRQ_STATUS", IRQ_CPL | IRQ_ERROR)
            await ClockCycles(dut.clk, 4)
            value = await tb.host.read("IRQ_STATUS")
            if value & bit or monitor.level():
                errors.append(f"IRQ_STATUS {value:#x}, irq {int(monitor.level())} before the write response "
                              f"(sweep {bit}, offset {offset})")
            lite_before = len(monitor.lite_writes)
            responses.clear()

            async def release():
                await ClockCycles(dut.clk, max(0, offset))
                slave.hold_b = False

            async def clear():
                await ClockCycles(dut.clk, max(0, -offset))
                await tb.host.write("IRQ_STATUS", bit)

            cocotb.start_soon(release())
            await clear()
            await wait_for(dut, _async_true(lambda: bool(responses)), 2000, step=1, what="the write response")
            await ClockCycles(dut.clk, 40)
            response_cycle = responses[0]
            clear_cycle = monitor.lite_writes[lite_before] if len(monitor.lite_writes) > lite_before else None
            final = bool(await tb.host.read("IRQ_STATUS") & bit)
            raised = monitor.high_since(response_cycle)
            outcomes.append((response_cycle - clear_cycle if clear_cycle else None, final, raised))
            if not raised:
                errors.append(f"sweep {bit}, offset {offset}: irq never rose after the write response at cycle "
                              f"{response_cycle} (W1C data at cycle {clear_cycle}); the event was lost")
            await tb.host.write("IRQ_STATUS", IRQ_CPL | IRQ_ERROR)
        slave.write_response = None
        ones = [gap for gap, final, _ in outcomes if final]
        zeros = [gap for gap, final, _ in outcomes if not final]
        tb.log.info(f"sweep of bit {bit}: response minus W1C cycle with the bit left set {sorted(ones)}, "
                    f"cleared {sorted(zeros)}")
        if not ones or not zeros:
            errors.append(f"sweep of bit {bit} did not cross the cycle of the W1C write: set {ones}, cleared {zeros}")
        elif max(zeros) >= min(ones):
            errors.append(f"sweep of bit {bit}: outcome not ordered by timing, set {sorted(ones)}, cleared "
                          f"{sorted(zeros)}")
        return outcomes

    await sweep(IRQ_CPL, fault=False)
    await sweep(IRQ_ERROR, fault=True)

    await ClockCycles(dut.clk, 100)
    tb.host.take_completions()
    errors += check_bad_completions(tb.host.completions, posted)
    finish_checks(tb, errors, "interrupt set and W1C in one cycle")


# registers


@cocotb.test()
async def test_registers(dut):
    tb = ring_testbench(dut, dict(seed=51), seed=5101, peer_count=1)
    await tb.start(enable=False)
    await tb.host.wait_init_done()
    host = tb.host
    errors = []
    known = {address for _, address, _, _, _ in REGISTERS}

    # reset values
    for name, address, access, reset, _ in REGISTERS:
        value = await host.read_checked(address)
        expected = STATUS_INIT_DONE | STATUS_IDLE if name == "STATUS" else reset
        if value != expected:
            errors.append(f"{name} reads {value:#x} after reset, expected {expected:#x}")

    # read-write fields, CTRL last so that the engine is never enabled with odd settings
    for name, address, access, reset, mask in REGISTERS:
        if access != "RW" or name == "CTRL":
            continue
        patterns = [0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5]
        if name != "IRQ_THRESHOLD":
            patterns.append(0)
        for pattern in patterns:
            await host.write_checked(address, pattern)
            value = await host.read_checked(address)
            if value != pattern & mask:
                errors.append(f"{name}: wrote {pattern:#x}, read {value:#x}, expected {pattern & mask:#x}")
        await host.write_checked(address, reset)
    await host.write_checked(REG["CTRL"], 0xFFFFFFFF)
    if await host.read_checked(REG["CTRL"]) != 1:
        errors.append("CTRL does not read 1 after writing all ones")
    await host.write_checked(REG["CTRL"], 0)
    if await host.read_checked(REG["CTRL"]) != 0:
        errors.append("CTRL does not read 0 after writing 0")

    # read-only and W1C registers ignore other writes
    for name, address, access, reset, _ in REGISTERS:
        if access == "RW":
            continue
        before = await host.read_checked(address)
        await host.write_checked(address, ~before & 0xFFFFFFFF)
        after = await host.read_checked(address)
        if after != before:
            errors.append(f"{name} ({access}) changed from {before:#x} to {after:#x} on a write")

    # unused addresses read 0 and ignore writes
    unused = [address for address in range(0, 0x1000, 4) if address not in known]
    for address in unused:
        if await host.read_checked(address):
            errors.append(f"unused address {address:#x} does not read 0")
    for address in unused:
        await host.write_checked(address, 0xFFFFFFFF)
    for address in unused:
        value = await host.read_checked(address)
        if value:
            errors.append(f"unused address {address:#x} reads {value:#x} after a write")
    for name, address, access, reset, _ in REGISTERS:
        value = await host.read_checked(address)
        expected = STATUS_INIT_DONE | STATUS_IDLE if name == "STATUS" else reset
        if value != expected:
            errors.append(f"{name} reads {value:#x} after the writes to unused addresses, expected {expected:#x}")

    # LOCAL_ID and INCARNATION are locked while enabled
    await tb.enable()
    await host.write_checked(REG["LOCAL_ID"], tb.local_id ^ 0x155)
    await host.write_checked(REG["INCARNATION"], tb.incarnation ^ 0x7777)
    local_id = await host.read_checked(REG["LOCAL_ID"])
    incarnation = await host.read_checked(REG["INCARNATION"])
    if (local_id, incarnation) != (tb.local_id, tb.incarnation):
        errors.append(f"LOCAL_ID {local_id}, INCARNATION {incarnation:#x} after writes while enabled, "
                      f"expected {tb.local_id}, {tb.incarnation:#x}")
    tb.post_rtl(1, 3000)
    tb.post_peer(1, 3000)
    await tb.drain()
    errors += await tb.check_outcome()
    await host.write_checked(REG["CTRL"], 0)
    await ClockCycles(dut.clk, 50)
    await host.write_checked(REG["LOCAL_ID"], 7)
    await host.write_checked(REG["INCARNATION"], 0x1234)
    if await host.read_checked(REG["LOCAL_ID"]) != 7 or await host.read_checked(REG["INCARNATION"]) != 0x1234:
        errors.append("LOCAL_ID or INCARNATION not written while ENABLE is 0")
    await host.write_checked(REG["LOCAL_ID"], tb.local_id)
    await host.write_checked(REG["INCARNATION"], tb.incarnation)

    # W1C after a hardware set
    host.write_command(Command(address=0, length=0, dst_id=1, cookie=0xBAD))
    await host.ring_doorbell()
    await host.write_checked(REG["CTRL"], 1)
    await settle_counters(tb, "BAD_COMMAND", 1)
    await ClockCycles(dut.clk, 20)
    for value, expected in ((0, ERROR_BAD_COMMAND), (ERROR_CMD_READ_ERR | ERROR_CPL_WRITE_ERR, ERROR_BAD_COMMAND),
                            (ERROR_BAD_COMMAND, 0)):
        await host.write_checked(REG["ERROR"], value)
        seen = await host.read_checked(REG["ERROR"])
        if seen != expected:
            errors.append(f"ERROR {seen:#x} after writing {value:#x}, expected {expected:#x}")
    for value, expected in ((0, IRQ_ERROR), (IRQ_CPL, IRQ_ERROR), (IRQ_ERROR, 0)):
        await host.write_checked(REG["IRQ_STATUS"], value)
        seen = await host.read_checked(REG["IRQ_STATUS"]) & IRQ_ERROR
        if seen != expected:
            errors.append(f"IRQ_STATUS.ERROR {seen:#x} after writing {value:#x}, expected {expected:#x}")

    # partial strobes are outside the register rules, so only the answer and the bus are checked
    address = REG["UNSCHED_BYTES"]
    await host.write_checked(REG["CTRL"], 0)
    before = await host.read_checked(address)
    result = await host.axil.write(address + 1, b"\x5a")
    after = await host.read_checked(address)
    await host.write_checked(address, before)
    await host.write_checked(REG["CTRL"], 1)
    tb.log.info(f"probe: UNSCHED_BYTES {before:#x}, byte 1 written with 0x5a and strobes 0b0010, reads "
                f"{after:#x}, response {result.resp}")
    if int(result.resp) != RESP_OKAY:
        errors.append(f"partial-strobe write answered {result.resp}")
    finish_checks(tb, errors, "registers", f"{len(REGISTERS)} registers, {len(unused)} unused addresses")


@cocotb.test()
async def test_counters(dut):
    tb = ring_testbench(dut, dict(cmd_size_log2=6, seed=52), seed=5201, peer_count=4, axi_ready_percent=70,
                        delay=100, jitter=400)
    await tb.start()
    rng = random.Random(5201)
    bad = []
    for index in range(60):
        tb.post_rtl(rng.randint(1, 4), rng.choice([1, 300, 4096, 5000, 20000]))
        tb.post_peer(rng.randint(1, 4), rng.choice([1, 300, 4096, 5000, 20000]))
        if index % 10 == 0:
            command = bad_command(rng, 0xB000 + index)
            bad.append(command)
            tb.post_raw_command(command)
    # a few malformed headers, counted by reason
    peer = tb.peers[1]
    for version, msg_len in ((2, 100), (1, 0), (3, 0)):
        header = Header(version=version, type=defs.DATA, priority=7, src_id=1, dst_id=tb.local_id,
                        src_inc=peer.incarnation, dst_inc=tb.incarnation, msn=0x7000, msg_len=msg_len, offset=0,
                        length=msg_len)
        tb.rx.push(Packet(header, payload_for(1, 0x7000, msg_len)))
    cycles = await tb.drain(max_cycles=3_000_000)
    await ClockCycles(dut.clk, 300)
    tb.host.take_completions()
    errors = await tb.check_outcome(epoch=0)
    bad_cookies = {command.cookie for command in bad}
    errors += check_bad_completions([c for c in tb.host.completions if c.cookie in bad_cookies], bad)

    sent = [header for _, header in tb.tx.log]
    tx_completions = [c for c in tb.host.completions if c.kind == defs.CPL_KIND_TX]
    expected = {
        "TX_HEADERS": len(sent),
        "RX_HEADERS": len(tb.rx.accepted_headers),
        "TX_COMPLETED": len(tx_completions),
        "RX_DELIVERED": sum(1 for c in tb.host.completions if c.kind == defs.CPL_KIND_RX and c.status == defs.ST_OK),
        "BAD_COMMAND": len(bad),
        "BUSY_SENT": sum(1 for h in sent if h.type == defs.BUSY and h.receiver),
        "RETRANSMITTED": sum(1 for h in sent if h.type == defs.DATA and h.retransmit),
        "CPL_PROD": tb.host.cpl_cons,
        "CMD_CONS": tb.host.cmd_prod,
    }
    seen = {name: await tb.host.read(name) for name in expected}
    for name in expected:
        if seen[name] != expected[name]:
            errors.append(f"{name} {seen[name]}, expected {expected[name]}")
    for name in COUNTER_NAMES:
        before = await tb.host.read(name)
        await tb.host.write(name, before + 12345)
        if await tb.host.read(name) != before:
            errors.append(f"counter {name} changed on a write")
    finish_checks(tb, errors, "counters", f"{cycles} cycles, counters {seen}")


# AXI4 master


@cocotb.test()
async def test_axi_master_rules(dut):
    # both rings straddle a 4 KiB boundary and sit above 4 GiB
    host_options = dict(cmd_size_log2=5, cpl_size_log2=4, cmd_base=0x12_3456_7F00, cpl_base=0xAB_CDEF_0F40, seed=61)
    tb = ring_testbench(dut, host_options, seed=6101, peer_count=8, axi_ready_percent=35, delay=100, jitter=300)
    await tb.start()
    slave = tb.host.slave
    slave.read_latency = (1, 80)
    slave.write_latency = (1, 60)
    rng = random.Random(6101)
    for _ in range(150):
        tb.post_rtl(rng.randint(1, 8), rng.choice([1, 64, 1000, 4096, 12000]), misalign=rng.randrange(32))
        tb.post_peer(rng.randint(1, 8), rng.choice([1, 64, 1000, 4096, 12000]))
    cycles = await tb.drain(max_cycles=3_000_000)
    errors = await tb.check_outcome()
    constants = {key: count for key, count in slave.stats.items() if "constants" in key}
    if len([key for key in constants if key.startswith("ar_")]) > 1 or len(
            [key for key in constants if key.startswith("aw_")]) > 1:
        tb.log.info(f"lock, cache and prot vary between bursts: {constants}")
    finish_checks(tb, errors, "AXI4 master rules",
                  f"{cycles} cycles, most read bursts in flight {slave.stats['most_reads_in_flight']}, {constants}")


# counters across the carry out of bit 15


CARRY = 1 << 16
# headers in one repeat of the stimulus, by the counter each one increments. The two malformed reasons take
# unequal shares so that their carries fall thousands of cycles apart.
CARRY_PATTERN = ["MALFORMED0", "MALFORMED1"] * 29 + ["MALFORMED0"] * 4 + ["INC_MISMATCH", "MALFORMED2"]
CARRY_REPEATS = 2270
# reads stay on a counter while its count is this close to a multiple of 2^16
CARRY_WINDOW = 64
CARRY_READERS = 4
# cycles from the release of the header stream to the handshake of the next header, with the input ready
RELEASE_TO_TAKE = 2


def carry_header(kind, index, tb):
    peer = tb.peers[1]
    header = Header(version=defs.VERSION, type=defs.ACK, code=defs.ACK_OK, receiver=1, src_id=1, dst_id=tb.local_id,
                    src_inc=peer.incarnation, dst_inc=tb.incarnation, msn=index, msg_len=1 + index % 4096)
    if kind == "MALFORMED0":
        return header.copy(version=(index >> 1) % 15 + 2 if index & 2 else 0)
    if kind == "MALFORMED1":
        return header.copy(type=0 if index & 2 else 6 + (index >> 1) % 10)
    if kind == "MALFORMED2":
        return header.copy(dst_id=tb.local_id + 1 + index % 900)
    # a well-formed ACK OK for an incarnation other than the own one is counted and dropped
    return header.copy(dst_inc=tb.incarnation ^ (1 + index % 0xFFFE))


def counter_address(name):
    return REG[name] if name in REG else MALFORMED_BASE + 4 * int(name[len("MALFORMED"):])


class CounterWatch:
    """Checks every AXI4-Lite read of a counter against the headers taken up to the cycle of its data, and
    times the header that carries each counter out of bit 15 against the reads."""

    def __init__(self, tb, names, kinds):
        self.tb = tb
        self.dut = tb.dut
        self.names = names
        self.name_at = {counter_address(name): name for name in names}
        self.kinds = kinds
        self.taken = 0
        self.offered = collections.Counter()
        self.last = {name: 0 for name in names}
        self.reads = collections.Counter()
        self.near_carry = collections.Counter()
        self.longest_lag = collections.Counter()
        self.in_flight = collections.deque()
        self.errors = []
        self.turn = 0
        self.read_cycles = []
        self.read_period = None

        # the header that takes each counter to a multiple of 2^16, each offered at another phase of the reads
        running = collections.Counter()
        self.crossings = {}
        for index, kind in enumerate(kinds):
            for name in (kind, "RX_HEADERS"):
                running[name] += 1
                if running[name] % CARRY == 0:
                    self.crossings[index] = (name, running[name])
        self.phase_wanted = {index: turn % 4 for turn, index in enumerate(sorted(self.crossings))}
        self.phase_seen = {}
        tb.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        dut = self.dut
        if str(dut.s_axil_arvalid.value) == "1" and str(dut.s_axil_arready.value) == "1":
            self.in_flight.append(int(dut.s_axil_araddr.value))
            if self.read_cycles:
                self.read_period = cycle - self.read_cycles[-1]
            self.read_cycles.append(cycle)
        accepted = len(self.tb.rx.accepted_headers)
        while self.taken < accepted:
            if self.taken in self.crossings and self.read_cycles:
                self.phase_seen[self.taken] = cycle - self.read_cycles[-1]
            self.offered[self.kinds[self.taken]] += 1
            self.offered["RX_HEADERS"] += 1
            self.taken += 1
        self._gate(cycle)
        if str(dut.s_axil_rvalid.value) == "1" and str(dut.s_axil_rready.value) == "1":
            self._check_read(cycle, self.name_at.get(self.in_flight.popleft()))

    def _gate(self, cycle):
        # the stream holds before a carrying header until its handshake falls at the wanted distance from a read
        rx = self.tb.rx
        following = self.taken + (rx.offered is not None)
        wanted = self.phase_wanted.get(following)
        if wanted is None or following in self.phase_seen or not self.read_period:
            self.tb.offer_headers = True
            return
        distance = (cycle + RELEASE_TO_TAKE - self.read_cycles[-1]) % self.read_period
        self.tb.offer_headers = distance == wanted % self.read_period

    def _check_read(self, cycle, name):
        dut = self.dut
        if name is None:
            return
        value = read_int(dut.s_axil_rdata)
        self.reads[name] += 1
        ceiling = self.offered[name]
        if value is None or int(dut.s_axil_rresp.value) != RESP_OKAY or not self.last[name] <= value <= ceiling:
            if len(self.errors) < 20:
                self.errors.append(f"cycle {cycle}: {name} read {value}, expected {self.last[name]} to {ceiling} "
                                   f"(last value read to events offered), rresp {dut.s_axil_rresp.value}")
            return
        self.last[name] = value
        self.longest_lag[name] = max(self.longest_lag[name], ceiling - value)
        nearest = round(value / CARRY)
        if nearest and abs(value - nearest * CARRY) <= CARRY_WINDOW // 4:
            self.near_carry[(name, nearest)] += 1

    def pick(self):
        # the counter closest to its carry is read alone, else every counter in turn
        distance = {name: abs(self.offered[name] - round(self.offered[name] / CARRY) * CARRY) for name in self.names
                    if self.offered[name] >= CARRY - CARRY_WINDOW}
        close = [name for name in distance if distance[name] <= CARRY_WINDOW]
        if close:
            return counter_address(min(close, key=lambda name: distance[name]))
        self.turn += 1
        return counter_address(self.names[self.turn % len(self.names)])


@cocotb.test()
async def test_counter_carry(dut):
    tb = ring_testbench(dut, dict(seed=53), seed=5301, peer_count=1, ready_percent=100, axi_ready_percent=100)
    await tb.start()
    names = COUNTER_NAMES + [f"MALFORMED{index}" for index in range(defs.MALF_N)]
    kinds = [CARRY_PATTERN[index % len(CARRY_PATTERN)] for index in range(CARRY_REPEATS * len(CARRY_PATTERN))]
    for index, kind in enumerate(kinds):
        tb.rx.push(Packet(carry_header(kind, index, tb), b""))
    watch = CounterWatch(tb, names, kinds)

    # reads back to back while the headers go in
    reading = True

    async def reader():
        while reading:
            await tb.host.axil.read(watch.pick(), 4)

    readers = [cocotb.start_soon(reader()) for _ in range(CARRY_READERS)]
    start = tb.cycle
    while (tb.rx.queue or tb.rx.offered) and tb.cycle - start < 2 * len(kinds):
        await ClockCycles(dut.clk, 256)
    intake_cycles = tb.cycle - start
    reading = False
    for task in readers:
        await task
    errors = list(watch.errors)
    if tb.rx.queue or tb.rx.offered:
        errors.append(f"{len(tb.rx.queue)} headers still waiting after {intake_cycles} cycles")

    # exact counts once idle
    async def idle():
        return bool(await tb.host.read("STATUS") & STATUS_IDLE)

    await wait_for(dut, idle, 4000, what="STATUS.IDLE")
    await ClockCycles(dut.clk, 50)
    expected = {name: watch.offered[name] for name in names}
    model = dict(tb.shadow.counters)
    model.update({f"MALFORMED{index}": count for index, count in enumerate(tb.shadow.malformed)})
    for name in names:
        if model.get(name, 0) != expected[name]:
            errors.append(f"{name}: the model counts {model.get(name, 0)}, the stimulus {expected[name]}")
        seen = await tb.host.read(counter_address(name))
        if seen != expected[name]:
            errors.append(f"{name} {seen} once idle, expected {expected[name]}")
    if tb.tx.log or tb.rx.verdict_log:
        errors.append(f"{len(tb.tx.log)} headers sent and {len(tb.rx.verdict_log)} verdicts for headers that have none")
    if expected["RX_HEADERS"] <= 2 * CARRY or min(expected["MALFORMED0"], expected["MALFORMED1"]) <= CARRY:
        errors.append(f"counters driven only to {expected}")
    for index, (name, value) in sorted(watch.crossings.items()):
        if not watch.near_carry[(name, value // CARRY)]:
            errors.append(f"{name} never read within {CARRY_WINDOW // 4} of {value}")
    errors += await tb.check_outcome()

    phases = {f"{name}@{value}": watch.phase_seen.get(index) for index, (name, value) in sorted(watch.crossings.items())}
    read_span = max(1, watch.read_cycles[-1] - watch.read_cycles[0])
    finish_checks(tb, errors, "counter carry",
                  f"{len(kinds)} headers in {intake_cycles} cycles, {len(watch.read_cycles)} reads in {read_span} "
                  f"cycles (one every {read_span / len(watch.read_cycles):.2f}), carrying header taken this many cycles after the last read "
                  f"address {phases}, reads within {CARRY_WINDOW // 4} of a carry {dict(watch.near_carry)}, final "
                  f"{expected}, largest lag behind the headers taken {dict(watch.longest_lag)}")
