import cocotb

from test_timer_wheel import LINKS, TimerBench, bring_up
from timer_model import BUCKETS, TIME_MOD, TimerWheelModel, serial_diff

WATCHED = 0x5A5
FAR_LEAD = 32_767


class FarLeadModel(TimerWheelModel):
    """Counts the expiries of the watched link instead of failing on them. Every other link is checked as
    before."""

    def __init__(self, bench):
        self.bench = bench
        self.watched = []
        super().__init__()

    def expire(self, link, bucket_time, now):
        if link != WATCHED or link not in self.linked:
            return super().expire(link, bucket_time, now)
        self.expiries += 1
        deadline, armed_now = self.linked.pop(link)
        now_ticks = self.bench.ticks_since_reset()
        arm_ticks, lead = self.bench.far_arms[-1]
        deadline_ticks = arm_ticks + lead
        # the expiry time is never ahead of now, so it unwraps to the tick at or below now
        time_ticks = now_ticks - (now - bucket_time) % TIME_MOD
        self.watched.append((self.bench.cycle, now_ticks, time_ticks, deadline_ticks, deadline, bucket_time))
        return now_ticks >= deadline_ticks


class FarLeadBench(TimerBench):
    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.model = FarLeadModel(self)
        self.pool = [link for link in range(LINKS) if link != WATCHED]
        self.far_arms = []
        self.lag_at_arm = None

    def lag(self):
        """Ticks between now and the time of the last expiry taken."""
        records = self.lateness.records
        if not records:
            return 0
        return serial_diff(self.expected_now(), records[-1][1])


@cocotb.test()
async def far_deadline_while_the_wheel_lags(dut):
    tick = 16
    bench = FarLeadBench(dut, seed=89, tick_cycles=tick, ready_probability=1.0, pool_size=LINKS - 1,
                         hold_cycles=3, entry_cycles=4)
    bench.flood = True
    await bring_up(bench)

    # an owner that takes one expiry in four cycles under a flood of arms lets the wheel fall behind
    spent = 0
    while bench.lag() < 8 and spent < 40_000:
        await bench.step(0, 1.0)
        spent += 1
    bench.lag_at_arm = bench.lag()

    # the far deadline, linked again by the owner after every expiry that comes before it
    def far_arm(now):
        bench.far_arms.append((bench.ticks_since_reset(), FAR_LEAD))
        return (WATCHED, (now + FAR_LEAD) % TIME_MOD)

    bench.script.append(far_arm)
    await bench.run(4_000, 1.0)
    bench.flood = False
    await bench.drain((FAR_LEAD + 4_000) * tick)
    bench.check_errors()

    watched = bench.model.watched
    early = [entry for entry in watched if entry[1] < entry[3]]
    time_before = [entry for entry in watched if entry[2] < entry[3]]
    relinks = len(watched) - 1
    last = watched[-1] if watched else None
    # an expiry off the deadline's bucket came from the late list, and one on it from a lap of the wheel
    late_list = [entry for entry in early if (entry[5] - entry[4]) % BUCKETS]
    laps = [entry for entry in early if not (entry[5] - entry[4]) % BUCKETS]
    dut._log.info(
        "far deadline: lag at the arm %d ticks, %d expiries of the watched link, %d before its deadline as the "
        "owner sees it, %d with an expiry time before the deadline, %d links again, last expiry at cycle %s "
        "(now %s, time %s, deadline %s ticks since reset)", bench.lag_at_arm, len(watched), len(early),
        len(time_before), relinks, last and last[0], last and last[1], last and last[2], last and last[3])
    for kind, entries in (("late list", late_list), ("lap", laps)):
        if entries:
            first, final = entries[0], entries[-1]
            dut._log.info("%d early expiries from the %s, from cycle %d (now %d, time %d) to cycle %d (now %d, time "
                          "%d), deadline %d ticks", len(entries), kind, first[0], first[1], first[2], final[0], final[1],
                          final[2], first[3])

    problems = []
    if bench.lag_at_arm < 2:
        problems.append(f"the wheel lagged only {bench.lag_at_arm} ticks at the arm, so the case did not run")
    if not watched or last[1] < last[3]:
        problems.append("the watched link never expired at or after its deadline")
    if early:
        problems.append(f"{len(early)} expiries of the watched link came before its deadline as the owner sees it "
                        f"({len(late_list)} from the late list, {len(laps)} on laps of the wheel), and it was linked "
                        f"again {relinks} times")
    if time_before:
        problems.append(f"{len(time_before)} expiries of the watched link carried a time before its deadline")
    assert not problems, "\n".join(problems)
