import bisect

TIME_MOD = 1 << 16
HALF = 1 << 15
BUCKETS = 256


def serial_diff(a, b):
    """a - b as a signed number of ticks in 16-bit serial order."""
    d = (a - b) % TIME_MOD
    return d - TIME_MOD if d >= HALF else d


class TimerWheelModel:
    """What a timer wheel owner may rely on, checked on observed handshakes.

    Events of one cycle are applied expiry first, then arm: an arm accepted in
    the same cycle as the expiry of its link is dropped (the link was still there).
    """

    def __init__(self):
        self.errors = []
        self.reset()

    def reset(self):
        self.linked = {}
        self.links_made = 0
        self.arms_dropped = 0
        self.expiries = 0
        self.early = 0
        self.max_late = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(text)

    def arm(self, link, deadline, now):
        if link in self.linked:
            self.arms_dropped += 1
            return False
        self.linked[link] = (deadline, now)
        self.links_made += 1
        return True

    def expire(self, link, bucket_time, now):
        """Check one expiry and tell whether the owner's deadline has passed."""
        self.expiries += 1
        if link not in self.linked:
            self.error(f"expiry of link {link:#x} at now {now} with no link")
            return True
        deadline, armed_now = self.linked.pop(link)
        if serial_diff(now, bucket_time) < 0:
            self.error(f"link {link:#x} expired at now {now} before its bucket time {bucket_time}")
        if (bucket_time - deadline) % BUCKETS == 0 and serial_diff(bucket_time, deadline) <= 0:
            pass
        elif serial_diff(bucket_time, deadline) > 0 and serial_diff(deadline, armed_now + 1) <= 0:
            # a deadline the wheel had passed at the arm goes out with the late list, stamped with the
            # last tick the wheel has taken
            pass
        else:
            self.error(f"link {link:#x} deadline {deadline} armed at {armed_now}: bucket time {bucket_time}")
        due = serial_diff(now, deadline) >= 0
        if not due:
            self.early += 1
        else:
            start = deadline if serial_diff(deadline, armed_now) >= 0 else armed_now
            self.max_late = max(self.max_late, serial_diff(now, start))
        return due


# a visit takes at least one step in every VISIT_SHARE_CYCLES cycles under any arm load, and
# every visited bucket costs at most BUCKET_CYCLES more (wait, drain, find and decide)
VISIT_SHARE_CYCLES = 3
BUCKET_CYCLES = 6
# the arm pipeline ahead of the bucket and the expiry queue behind the visit
PATH_CYCLES = 4
LINKS = 2048


def lateness_bound(entries, buckets, entry_cycles=VISIT_SHARE_CYCLES):
    """Cycles from the time a link is due to its expiry, with entries and buckets visited meanwhile."""
    return entry_cycles * entries + BUCKET_CYCLES * buckets + PATH_CYCLES


WORST_LATENESS = lateness_bound(LINKS, BUCKETS)


class LatenessCheck:
    """Expiries against the lateness bound.

    A link is due from the first cycle in which now equals its deadline, or from its arm if the
    deadline had already come. Every expiry taken in between, its own included, counts as a visit
    step, and every change of bucket time among them as one more bucket. An owner that takes each
    expiry when offered costs VISIT_SHARE_CYCLES a step, and one that holds each expiry off for
    three cycles costs four.
    """

    def __init__(self, entry_cycles=VISIT_SHARE_CYCLES):
        self.entry_cycles = entry_cycles
        self.records = []
        self.errors = []
        self.worst = 0
        self.worst_ticks = 0
        self.worst_ratio = 0.0
        self.broken = 0

    @property
    def worst_bound(self):
        return lateness_bound(LINKS, BUCKETS, self.entry_cycles)

    def record(self, cycle, bucket_time, due_cycle, late_ticks=0):
        self.records.append((cycle, bucket_time, due_cycle, late_ticks))

    def check(self):
        cycles = [record[0] for record in self.records]
        changes = [0]
        for earlier, later in zip(self.records, self.records[1:]):
            changes.append(changes[-1] + (earlier[1] != later[1]))
        for index, (cycle, bucket_time, due_cycle, late_ticks) in enumerate(self.records):
            if due_cycle is None:
                continue
            late = cycle - due_cycle
            if late < 0:
                continue
            first = bisect.bisect_left(cycles, due_cycle)
            entries = index - first + 1
            buckets = changes[index] - changes[first] + 1
            self.worst = max(self.worst, late)
            self.worst_ticks = max(self.worst_ticks, late_ticks)
            bound = min(lateness_bound(entries, buckets + 1, self.entry_cycles), self.worst_bound)
            self.worst_ratio = max(self.worst_ratio, late / bound)
            if late > bound:
                self.broken += 1
            if late > bound and len(self.errors) < 20:
                self.errors.append(f"expiry at cycle {cycle} (bucket {bucket_time}) {late} cycles after it was due, "
                                   f"bound {bound} for {entries} entries in {buckets} buckets")
        return self.errors
