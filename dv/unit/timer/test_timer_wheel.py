import bisect
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from timer_model import TIME_MOD, WORST_LATENESS, LatenessCheck, TimerWheelModel, lateness_bound, serial_diff

LINKS = 2048
# the checker's wait limit for a watched timer once nothing holds it off
FREE_WAIT_LIMIT = LINKS + 16
WATCHDOG_CYCLES = 400_000
# an overdue link with no expiry for this long, or an arm left waiting as long, is a stall
STALL_CYCLES = 4000
STALL_TICKS = 16


class TimerBench:
    def __init__(self, dut, seed, tick_cycles, ready_probability, pool_size, hold_cycles=None, entry_cycles=3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tick_cycles = tick_cycles
        self.ready_probability = ready_probability
        self.pool = self.rng.sample(range(LINKS), pool_size)
        self.model = TimerWheelModel()
        self.cycle = 0
        self.reset_end_cycle = None
        self.pending = deque()
        self.arm_current = None
        self.owner_deadline = {}
        self.last_expiry = 0
        self.arm_offered = None
        self.errors = []
        self.flood = False
        self.lateness = LatenessCheck(entry_cycles)
        self.armed_at = {}
        self.mix = "default"
        self.script = deque()
        # an owner that takes each expiry only after holding it off for hold_cycles cycles
        self.hold_cycles = hold_cycles
        self.offered = 0
        self.held_off = []
        self.free_wait = 0
        self.expired_links = []
        # the bound counts from here for an owner that took nothing before
        self.resume_cycle = None

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(text)

    def start(self, clock=True):
        if clock:
            cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rst.value = 1
        self.dut.cfg_tick_cycles.value = self.tick_cycles
        self.dut.s_arm_valid.value = 0
        self.dut.s_arm_owner.value = 0
        self.dut.s_arm_slot.value = 0
        self.dut.s_arm_deadline.value = 0
        self.dut.m_exp_ready.value = 0

    def expected_now(self):
        # the first cycle after reset shows 0, then one step every tick_cycles cycles
        elapsed = self.cycle - self.reset_end_cycle
        return ((elapsed + self.tick_cycles - 1) // self.tick_cycles) % TIME_MOD

    def ticks_since_reset(self):
        return (self.cycle - self.reset_end_cycle + self.tick_cycles - 1) // self.tick_cycles

    def due_cycle(self, link):
        # first cycle in which now reaches the deadline, or the arm if it had already come
        arm_cycle, arm_ticks, lead = self.armed_at[link]
        if lead <= 0:
            return arm_cycle
        return self.reset_end_cycle + (arm_ticks + lead - 1) * self.tick_cycles + 1

    def tick_phase(self, cycle):
        """Cycles since now last stepped, 0 in the first cycle of a tick."""
        return (cycle - self.reset_end_cycle - 1) % self.tick_cycles

    def longest_free_run(self, first, last):
        """Most cycles in a row from first to last with neither an arm nor a held expiry."""
        start = bisect.bisect_left(self.held_off, first)
        end = bisect.bisect_left(self.held_off, last)
        longest = 0
        previous = first - 1
        for cycle in self.held_off[start:end]:
            longest = max(longest, cycle - previous - 1)
            previous = cycle
        return max(longest, last - previous - 1)

    def new_arm(self, now):
        if self.mix == "short":
            return (self.rng.choice(self.pool), (now + self.rng.randint(-2, 20)) % TIME_MOD)
        if self.mix == "far_behind":
            link = self.rng.choice(self.pool)
            pick = self.rng.random()
            if pick < 0.35:
                lead = self.rng.randint(-4, 0)
            elif pick < 0.45:
                lead = self.rng.randint(1, 3)
            elif pick < 0.75:
                lead = self.rng.randint(256, 1200)
            else:
                lead = self.rng.randint(4, 255)
            return (link, (now + lead) % TIME_MOD)
        if self.flood:
            # every arm takes a link that is not linked, so each one may need the RAM port
            free = [link for link in self.pool if link not in self.model.linked]
            link = self.rng.choice(free) if free else self.rng.choice(self.pool)
            return (link, (now + self.rng.randint(1, 30)) % TIME_MOD)
        link = self.rng.choice(self.pool)
        pick = self.rng.random()
        if pick < 0.75:
            lead = self.rng.randint(2, 250)
        elif pick < 0.9:
            lead = self.rng.randint(-40, 1)
        else:
            lead = self.rng.randint(256, 3000)
        return (link, (now + lead) % TIME_MOD)

    async def step(self, rst, arm_probability):
        """One clock edge: sample the handshakes of the cycle that ends, then drive the next one."""
        dut = self.dut
        await RisingEdge(dut.clk)
        in_reset = int(dut.rst.value)
        arm_valid = int(dut.s_arm_valid.value)
        exp_ready = int(dut.m_exp_ready.value)

        if in_reset:
            # the first edge comes before the first drive
            if self.cycle > 0 and (str(dut.s_arm_ready.value) != "0" or str(dut.m_exp_valid.value) != "0"):
                self.error(f"cycle {self.cycle}: handshake signal not low during reset")
        else:
            now = int(dut.now.value)
            arm_ready = int(dut.s_arm_ready.value)
            exp_valid = int(dut.m_exp_valid.value)
            if self.reset_end_cycle is None:
                self.reset_end_cycle = self.cycle
            if now != self.expected_now():
                self.error(f"cycle {self.cycle}: now {now}, expected {self.expected_now()}")
            if exp_valid and exp_ready:
                self.last_expiry = self.cycle
                link = (int(dut.m_exp_owner.value) << 10) | int(dut.m_exp_slot.value)
                bucket_time = int(dut.m_exp_time.value)
                entry = self.model.linked.get(link)
                due = self.model.expire(link, bucket_time, now)
                due_cycle = self.due_cycle(link) if due and link in self.armed_at else None
                if due_cycle is not None and self.resume_cycle is not None:
                    due_cycle = max(due_cycle, self.resume_cycle)
                late_ticks = 0
                if due_cycle is not None and entry is not None:
                    deadline, armed_now = entry
                    start = deadline if serial_diff(deadline, armed_now) >= 0 else armed_now
                    late_ticks = serial_diff(now, start)
                    self.free_wait = max(self.free_wait, self.longest_free_run(due_cycle, self.cycle))
                self.lateness.record(self.cycle, bucket_time, due_cycle, late_ticks)
                self.expired_links.append(link)
                self.armed_at.pop(link, None)
                if link in self.owner_deadline and serial_diff(now, self.owner_deadline[link]) < 0:
                    # the owner relinks a timer whose deadline lies beyond the bucket
                    self.pending.append(link)
            if (arm_valid and arm_ready) or (exp_valid and not exp_ready):
                self.held_off.append(self.cycle)
            if exp_valid and not exp_ready:
                self.offered += 1
            else:
                self.offered = 0
            if arm_valid and arm_ready:
                link, deadline = self.arm_current
                if self.model.arm(link, deadline, now):
                    self.armed_at[link] = (self.cycle, self.ticks_since_reset(), serial_diff(deadline, now))
                self.arm_current = None
                self.arm_offered = None
            self.check_stall(now, arm_valid)
        if self.errors or self.model.errors:
            raise AssertionError("\n".join(self.errors + self.model.errors))
        self.cycle += 1

        # drive
        now = self.expected_now() if self.reset_end_cycle is not None else 0
        dut.rst.value = rst
        if rst:
            self.reset_end_cycle = None
        if self.arm_current is None:
            if self.pending:
                link = self.pending.popleft()
                self.arm_current = (link, self.owner_deadline[link])
            elif self.script:
                self.arm_current = self.script.popleft()(now)
                link, deadline = self.arm_current
                self.owner_deadline[link] = deadline
            elif self.rng.random() < arm_probability:
                self.arm_current = self.new_arm(now)
                link, deadline = self.arm_current
                self.owner_deadline[link] = deadline
        if self.arm_current is None:
            dut.s_arm_valid.value = 0
        else:
            link, deadline = self.arm_current
            dut.s_arm_valid.value = 1
            dut.s_arm_owner.value = link >> 10
            dut.s_arm_slot.value = link & 0x3FF
            dut.s_arm_deadline.value = deadline
        if self.hold_cycles is not None:
            dut.m_exp_ready.value = 1 if self.offered >= self.hold_cycles else 0
        else:
            dut.m_exp_ready.value = 1 if self.rng.random() < self.ready_probability else 0

    def check_stall(self, now, arm_valid):
        if arm_valid and self.arm_current is not None:
            if self.arm_offered is None:
                self.arm_offered = self.cycle
            elif self.cycle - self.arm_offered > STALL_CYCLES:
                raise AssertionError(f"cycle watchdog: arm of link {self.arm_current[0]:#x} waited "
                                     f"{STALL_CYCLES} cycles at cycle {self.cycle}")
        window = max(STALL_CYCLES, STALL_TICKS * self.tick_cycles)
        if self.cycle - self.last_expiry <= window or not self.model.linked:
            return
        overdue = [link for link, (deadline, _) in self.model.linked.items() if serial_diff(now, deadline) > 2]
        if overdue:
            raise AssertionError(f"cycle watchdog: no expiry for {window} cycles at cycle {self.cycle} with "
                                 f"{len(overdue)} links past their deadline (now {now})")
        self.last_expiry = self.cycle

    async def run(self, cycles, arm_probability, rst=0):
        for _ in range(cycles):
            await self.step(rst, arm_probability)

    async def drain(self, limit):
        """Stop new arms and take every expiry until nothing is linked."""
        self.ready_probability = 1.0
        spent = 0
        while self.model.linked or self.pending or self.script or self.arm_current is not None:
            await self.step(0, 0.0)
            spent += 1
            if spent > limit:
                self.error(f"watchdog: {len(self.model.linked)} links never expired after {limit} cycles")
                return

    def check_errors(self):
        problems = self.errors + self.model.errors
        assert not problems, "\n".join(problems)

    def check(self):
        problems = self.errors + self.model.errors
        self.dut._log.info(
            "links %d, arms dropped %d, expiries %d, early %d, most ticks late %d",
            self.model.links_made, self.model.arms_dropped, self.model.expiries,
            self.model.early, self.model.max_late)
        assert not problems, "\n".join(problems)
        assert self.model.links_made > 100, "too few links made to mean anything"


async def bring_up(bench, clock=True):
    bench.start(clock)
    await bench.run(4, 0.0, rst=1)


@cocotb.test()
async def random_arms_with_backpressure(dut):
    bench = TimerBench(dut, seed=11, tick_cycles=3, ready_probability=0.6, pool_size=96)
    await bring_up(bench)
    await bench.run(30_000, 0.5)
    await bench.drain(WATCHDOG_CYCLES)
    bench.check()


@cocotb.test()
async def fast_ticks_and_wide_pool(dut):
    bench = TimerBench(dut, seed=23, tick_cycles=1, ready_probability=0.3, pool_size=1500)
    await bring_up(bench)
    await bench.run(20_000, 0.6)
    await bench.drain(WATCHDOG_CYCLES)
    bench.check()


@cocotb.test()
async def reset_in_mid_traffic(dut):
    bench = TimerBench(dut, seed=37, tick_cycles=2, ready_probability=0.5, pool_size=200)
    await bring_up(bench)
    for _ in range(4):
        await bench.run(3_000, 0.7)
        # an arm waits at the port through reset and in the first cycle after it
        await bench.run(3, 0.0, rst=1)
        bench.model.reset()
        bench.pending.clear()
        if bench.arm_current is None:
            bench.arm_current = bench.new_arm(0)
        link, deadline = bench.arm_current
        bench.owner_deadline[link] = deadline
    await bench.run(3_000, 0.7)
    await bench.drain(WATCHDOG_CYCLES)
    bench.check()


@cocotb.test()
async def idle_wheel_keeps_time(dut):
    bench = TimerBench(dut, seed=41, tick_cycles=107, ready_probability=1.0, pool_size=8)
    await bring_up(bench)
    await bench.run(200, 0.2)
    await bench.drain(WATCHDOG_CYCLES)
    await bench.run(10, 0.0)
    # only the timebase and the wheel pointer may move while nothing is linked
    still = ["state_reg", "nonempty", "linked", "arm_a_valid_reg", "arm_a_link_reg",
             "arm_a_deadline_reg", "arm_b_valid_reg", "arm_b_link_reg", "arm_b_bucket_reg", "arm_b_append_reg",
             "pick_found_reg", "pick_bucket_reg", "pick_distance_reg", "pick_due_reg", "visit_active_reg",
             "visit_from_ram_reg", "visit_cur_reg", "visit_last_reg", "visit_time_reg", "init_done_reg"]
    before = {name: str(getattr(dut, name).value) for name in still}
    start_time = int(dut.wheel_time_reg.value)
    for _ in range(2_000):
        await bench.step(0, 0.0)
        if int(dut.busy.value):
            bench.error(f"cycle {bench.cycle}: busy with nothing linked")
            break
    for name in still:
        if str(getattr(dut, name).value) != before[name]:
            bench.error(f"{name} changed while idle")
    if int(dut.wheel_time_reg.value) == start_time:
        bench.error("wheel pointer did not follow the timebase")
    problems = bench.errors + bench.model.errors
    assert not problems, "\n".join(problems)


@cocotb.test()
async def arm_flood_against_lateness_bound(dut):
    bench = TimerBench(dut, seed=53, tick_cycles=16, ready_probability=1.0, pool_size=LINKS)
    bench.flood = True
    await bring_up(bench)
    # an arm is offered in every cycle, and each one may append to a non-empty bucket
    await bench.run(24_000, 1.0)
    await bench.drain(WATCHDOG_CYCLES)
    bench.check()
    problems = bench.lateness.check()
    dut._log.info("flood: %d expiries checked, most cycles late %d (bound at most %d)",
                  len(bench.lateness.records), bench.lateness.worst, WORST_LATENESS)
    assert not problems, "\n".join(problems)
    assert len(bench.lateness.records) > 5000, "too few expiries to mean anything"


def report_lateness(bench, name, minimum_records):
    """Check every expiry against the lateness bound and log the worst one seen."""
    late = bench.lateness
    problems = late.check()
    tick = bench.tick_cycles
    bench.dut._log.info(
        "%s: %d expiries checked, worst %d cycles (%.1f ticks of %d cycles, %d ticks by now), "
        "worst %.2f of its bound, %d over the bound, longest free wait %d cycles (limit %d)",
        name, len(late.records), late.worst, late.worst / tick, tick, late.worst_ticks, late.worst_ratio,
        late.broken, bench.free_wait, FREE_WAIT_LIMIT)
    assert len(late.records) >= minimum_records, "too few expiries to mean anything"
    return problems


async def wait_for_phase(bench, phase):
    # the phase named is that of the next cycle driven
    while bench.tick_phase(bench.cycle) != phase:
        await bench.step(0, 0.0)


async def wait_for_expiry(bench, link, limit):
    spent = 0
    while link in bench.model.linked or bench.arm_current is not None:
        await bench.step(0, 0.0)
        spent += 1
        if spent > limit:
            raise AssertionError(f"cycle watchdog: link {link:#x} not expired {limit} cycles after its arm")


@cocotb.test()
async def passed_deadlines_at_every_phase(dut):
    tick = 107
    bench = TimerBench(dut, seed=61, tick_cycles=tick, ready_probability=1.0, pool_size=4)
    await bring_up(bench)
    await bench.run(2 * tick, 0.0)
    worst_by_phase = [None] * tick
    arms = 0
    # the second pass keeps a timer far ahead linked, so the wheel waits instead of following now
    for background in (False, True):
        if background:
            bench.script.append(lambda now: (0x7FF, (now + 250) % TIME_MOD))
            await bench.run(4, 0.0)
        for phase in range(tick):
            for behind in (0, bench.rng.randint(1, 4)):
                link = 0x123 + behind
                await wait_for_phase(bench, phase)
                bench.script.append(lambda now, link=link, behind=behind: (link, (now - behind) % TIME_MOD))
                while link not in bench.armed_at:
                    await bench.step(0, 0.0)
                arm_cycle = bench.armed_at[link][0]
                await wait_for_expiry(bench, link, 4 * tick)
                arm_phase = bench.tick_phase(arm_cycle)
                late = bench.lateness.records[-1][0] - arm_cycle
                worst_by_phase[arm_phase] = max(worst_by_phase[arm_phase] or 0, late)
                arms += 1
    await bench.drain(WATCHDOG_CYCLES)
    bench.check_errors()
    # a lone timer visits one entry in one bucket
    alone = lateness_bound(1, 1)
    reached = [late for late in worst_by_phase if late is not None]
    over = [phase for phase, late in enumerate(worst_by_phase) if late is not None and late > alone]
    dut._log.info("passed deadlines: %d arms at %d of %d phases, %d to %d cycles late, %d phases over %d cycles%s",
                  arms, len(reached), tick, min(reached), max(reached), len(over), alone,
                  f" ({over[0]} to {over[-1]})" if over else "")
    problems = report_lateness(bench, "passed deadlines", 4 * tick)
    if len(reached) != tick:
        problems.append(f"arms reached only {len(reached)} of {tick} phases of the tick")
    assert not problems, "\n".join(problems)


async def hold_off_flood(dut, seed, tick_cycles):
    # one admission in four, as the outbound live lane gives the wheel under full load
    bench = TimerBench(dut, seed=seed, tick_cycles=tick_cycles, ready_probability=1.0, pool_size=LINKS,
                       hold_cycles=3, entry_cycles=4)
    bench.flood = True
    await bring_up(bench)
    await bench.run(16_000, 1.0)
    await bench.drain(WATCHDOG_CYCLES)
    bench.check()
    problems = report_lateness(bench, f"owner holds off, tick {tick_cycles}", 2000)
    assert not problems, "\n".join(problems)


@cocotb.test()
async def owner_holds_expiries_off(dut):
    await hold_off_flood(dut, 67, 107)


# At a 16-cycle tick 2,048 links taken one in four cycles lap the wheel, and expiries come more than
# 9,732 cycles late. The test is expected to fail for that reason.
@cocotb.test(expect_fail=True)
async def owner_holds_expiries_off_short_tick(dut):
    await hold_off_flood(dut, 67, 16)


@cocotb.test()
async def near_now_with_slow_owner(dut):
    # 26 links at the default tick keep the checker's near-now environment, with each expiry held two cycles
    bench = TimerBench(dut, seed=71, tick_cycles=107, ready_probability=1.0, pool_size=26, hold_cycles=2)
    bench.mix = "short"
    await bring_up(bench)
    await bench.run(40_000, 0.3)
    await bench.drain(WATCHDOG_CYCLES)
    bench.check()
    problems = report_lateness(bench, "near now", 200)
    assert not problems, "\n".join(problems)


async def arm_all_links(bench, deadline_of):
    for link in range(LINKS):
        bench.script.append(lambda now, link=link: (link, deadline_of(link)))
    while bench.script or bench.arm_current is not None:
        await bench.step(0, 0.0)


@cocotb.test()
async def many_timers_due_at_once(dut):
    problems = []
    for round, (tick, spread) in enumerate(((107, 1), (16, 1), (16, 24))):
        bench = TimerBench(dut, seed=73 + round, tick_cycles=tick, ready_probability=1.0, pool_size=8)
        await bring_up(bench, clock=round == 0)
        await bench.run(8, 0.0)
        # every link armed within the next 2,048 cycles, due together or on every third tick
        lead = LINKS // tick + 40
        start = bench.expected_now()
        await arm_all_links(bench, lambda link: (start + lead + 3 * (link % spread)) % TIME_MOD)
        await bench.drain(WATCHDOG_CYCLES)
        bench.check_errors()
        if len(bench.expired_links) != LINKS or len(set(bench.expired_links)) != LINKS:
            problems.append(f"tick {tick}: {len(bench.expired_links)} expiries of {len(set(bench.expired_links))} links")
        problems += report_lateness(bench, f"many due, tick {tick}, {spread} buckets", LINKS)
    assert not problems, "\n".join(problems[:20])


@cocotb.test()
async def owner_stalls_then_takes(dut):
    # every link due while the owner takes nothing, then taken as offered with no arm in between
    bench = TimerBench(dut, seed=83, tick_cycles=16, ready_probability=0.0, pool_size=8)
    await bring_up(bench)
    await bench.run(8, 0.0)
    lead = LINKS // 16 + 8
    spread = 112
    start = bench.expected_now()
    await arm_all_links(bench, lambda link: (start + lead + link % spread) % TIME_MOD)
    while serial_diff(bench.expected_now(), start + lead + spread) < 0:
        await bench.step(0, 0.0)
    bench.ready_probability = 1.0
    bench.resume_cycle = bench.cycle
    await bench.drain(WATCHDOG_CYCLES)
    bench.check_errors()
    assert len(set(bench.expired_links)) == LINKS == len(bench.expired_links), "a link was lost or expired twice"
    problems = report_lateness(bench, "owner stalls then takes", LINKS)
    assert not problems, "\n".join(problems)


@cocotb.test()
async def arms_far_ahead_and_just_behind(dut):
    bench = TimerBench(dut, seed=79, tick_cycles=4, ready_probability=1.0, pool_size=300)
    bench.mix = "far_behind"
    await bring_up(bench)
    await bench.run(24_000, 0.5)
    await bench.drain(WATCHDOG_CYCLES)
    bench.check()
    problems = report_lateness(bench, "far ahead and just behind", 2000)
    assert not problems, "\n".join(problems)
