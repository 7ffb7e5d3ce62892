# Cycle costs, planning and release

from dataclasses import dataclass, field

TURNAROUND = 4
OVERHEAD = 4
SET_LOAD = 64
SET_GEN = 256
RESULT_LATENCY = 16
DISPATCH_LEAD = 4
TRIGGER_CHECK = 8
ADMIT_LEAD = 144
REJECT_LATENCY = 64
ATTEMPT_MAX = 48
CANDIDATES = 48
EXPAND_ATTEMPT = 2
COMMIT_BASE = 12
PLAN_CYCLES_PER_ATTEMPT = 4
RECORD_BEATS = 5
OUT_PREP = 8
CARRIERS = 4
REJECT_COUNT_MAX = 255
FAST_STAGE_MAX = 5
LIST_LOGS = 4
MASK32 = (1 << 32) - 1

OPERATIONS = ("F", "G", "COMBINE", "LEAF_FROZEN", "LEAF_INFO", "RATE0", "REP", "RATE1", "SPC")


def cost_fg(stage):
    return 1 if stage <= 6 else 1 << (stage - 6)


def rate0_reads(stage):
    return max(1, 1 << max(stage - 5, 0))


def fast_steps(op, stage, L, crc=False):
    # Selection steps of a Rate-1 or SPC node
    size = 1 << stage
    if op == "RATE1":
        return 0 if crc else min(L - 1, size)
    if op == "SPC":
        return min(L, size)
    return 0


def op_cycles(op, stage, L, crc=False):
    """Length of one operation of the walk by type, stage and list size."""
    if op in ("F", "G"):
        return cost_fg(stage)
    if op in ("COMBINE", "LEAF_FROZEN"):
        return 1
    if op == "LEAF_INFO":
        return 4
    if op == "RATE0":
        return rate0_reads(stage) + 1
    if op == "REP":
        return 5
    if op in ("RATE1", "SPC"):
        return 3 + 4 * fast_steps(op, stage, L, crc)
    raise ValueError(op)


def rrec_cycles(al, N):
    return 7 * al + N // 16 + 4


def before(a, b):
    # True when cycle a is before cycle b, modulo 2^32
    diff = (a - b) & MASK32
    return diff >= 1 << 31


def later(a, b):
    return b if before(a, b) else a


@dataclass
class Timer:
    time: int = 0
    busy: bool = False

    def value(self, now):
        if self.busy and before(now, self.time):
            return self.time
        return now


@dataclass
class PlanAttempt:
    core: int
    rrec_end: int
    set_end: int
    start: int
    end: int


@dataclass
class PlanResult:
    admitted: bool
    reason: str
    attempts: list
    window: tuple
    last_end: int = None


@dataclass
class Plan:
    """Resource times shared by every carrier. The plan decides only the deadline."""

    core_free: list = field(default_factory=lambda: [Timer(), Timer()])
    rrec_free: Timer = field(default_factory=Timer)
    set_free: Timer = field(default_factory=Timer)
    keep_core_started: bool = True
    core_started: list = field(default_factory=lambda: [Timer(), Timer()])

    def tick(self, now):
        # Clear every flag whose time has been reached
        for timer in self.core_free + [self.rrec_free, self.set_free] + self.core_started:
            if timer.busy and not before(now, timer.time):
                timer.busy = False

    def plan(self, now, deadline, attempts):
        """attempts: (C, AL, N, cached) of each valid attempt in attempt order."""
        self.tick(now)
        core_free = [t.value(now) for t in self.core_free]
        rrec_free = self.rrec_free.value(now)
        set_free = self.set_free.value(now)
        if self.keep_core_started:
            started = [t.value(now) for t in self.core_started]
        else:
            started = [now, now]
        planned = []
        for cycles, al, N, cached in attempts:
            core = 1 if before(core_free[1], core_free[0]) else 0
            rrec_end = (later(rrec_free, started[core]) + rrec_cycles(al, N)) & MASK32
            set_cost = SET_LOAD if cached else SET_GEN + SET_LOAD
            set_end = (later(set_free, started[core]) + set_cost) & MASK32
            start = later(later(core_free[core], rrec_end), set_end)
            end = (start + cycles) & MASK32
            planned.append(PlanAttempt(core, rrec_end, set_end, start, end))
            core_free[core] = (end + TURNAROUND) & MASK32
            started[core] = start
            rrec_free = rrec_end
            set_free = set_end
        return planned, core_free, rrec_free, set_free, started

    def admit(self, now, deadline, attempts, total_attempts):
        """Plan a list on cycle now (commit plus DISPATCH_LEAD).

        total_attempts counts valid and invalid attempts and gives the window that the
        list has owned since its check, which the plan neither checks nor takes.
        """
        planned, core_free, rrec_free, set_free, started = self.plan(now, deadline, attempts)
        window = list_window(deadline, total_attempts)
        last_end = None
        for item in planned:
            if last_end is None or before(last_end, item.end):
                last_end = item.end
        if last_end is not None and before(deadline, (last_end + RESULT_LATENCY) & MASK32):
            return PlanResult(False, "DEADLINE", planned, window, last_end)

        # Commit times only on admission
        if planned:
            for core in range(2):
                self.core_free[core] = Timer(core_free[core], True)
                self.core_started[core] = Timer(started[core], True)
            self.rrec_free = Timer(rrec_free, True)
            self.set_free = Timer(set_free, True)
            self.tick(now)
        return PlanResult(True, "", planned, window, last_end)

    def flushed(self):
        """Stored times after a soft reset, which clears every busy flag."""
        return Plan(keep_core_started=self.keep_core_started)


def list_window(deadline, count):
    return (deadline, (deadline + RECORD_BEATS * count) & MASK32)


def overlap(first, second):
    # Half-open windows, modulo 2^32
    return before(first[0], second[1]) and before(second[0], first[1])


def first_free(windows, earliest, length=RECORD_BEATS):
    """First start at or after earliest of a window of length cycles that overlaps none."""
    start = earliest
    moved = True
    while moved:
        moved = False
        for window in windows:
            if overlap((start, (start + length) & MASK32), window):
                start = window[1]
                moved = True
    return start


def earliest_release(check, deadline=None):
    """Earliest release cycle of a check rejection; deadline is None without a slot start."""
    earliest = (check + REJECT_LATENCY) & MASK32
    return earliest if deadline is None else later(deadline, earliest)


@dataclass
class RejectEntry:
    carrier: int
    reason: str
    check: int
    earliest: int
    count: int = 0


@dataclass
class Handover:
    carrier: int
    cycle: int
    release: int
    entry: RejectEntry


class Release:
    """Window table and the carriers' rejection entries.

    Feed it the events of each cycle in cycle order (check, reject_after_check,
    list_left). Hand-overs happen in advance(now), which every event calls
    first, so a check rejection in the cycle of its entry's hand-over opens a
    new entry.
    """

    def __init__(self, carriers=CARRIERS):
        self.windows = []            # (start, end) taken
        self.giving_back = []        # (cycle given back, window), still taken in that cycle
        self.entries = [None] * carriers
        self.lists = [None] * carriers
        self.handovers = []
        self.cursor = None           # next cycle without a hand-over decision

    def taken(self, now):
        return self.windows + [w for cycle, w in self.giving_back if not before(cycle, now)]

    def free(self, window, now):
        return not any(overlap(window, other) for other in self.taken(now))

    def check(self, carrier, now, deadline, count, slot_seen=True, in_flight=None):
        """Trigger check on cycle now. A list that passes takes [D, D + 5n) and None is
        returned. A check rejection goes into the carrier's rejection entry."""
        self.advance(now)
        if in_flight is None:
            in_flight = self.lists[carrier] is not None
        window = list_window(deadline, count)
        reason = trigger_check(now, deadline, slot_seen, in_flight, count,
                               not self.free(window, now))
        if reason is None:
            self.windows.append(window)
            self.lists[carrier] = window
            return None
        self.reject_at_check(carrier, now, reason, deadline if slot_seen else None)
        return reason

    def reject_at_check(self, carrier, now, reason, deadline=None):
        """Count into the waiting entry, or open one with its earliest release cycle."""
        self.advance(now)
        entry = self.entries[carrier]
        if entry is not None:
            entry.count = min(entry.count + 1, REJECT_COUNT_MAX)
            return entry
        entry = RejectEntry(carrier, reason, now, earliest_release(now, deadline))
        self.entries[carrier] = entry
        return entry

    def reject_after_check(self, carrier, now):
        """DEADLINE or UNDECIDED on cycle now: keep [D, D + 5) and give the rest back.
        Returns the release cycle D. The list stays in flight until list_left.

        now is the decision cycle, the lead for UNDECIDED and for DEADLINE the cycle in
        which an admitted plan would have committed (settle with cached_commit for a list
        that meets nothing else). A check in that cycle still sees the whole window, and
        one from the next cycle on sees only the kept record."""
        self.advance(now)
        window = self.lists[carrier]
        start, end = window
        kept = (start, (start + RECORD_BEATS) & MASK32)
        self.windows.remove(window)
        self.windows.append(kept)
        if kept[1] != end:
            self.giving_back.append((now, (kept[1], end)))
        self.lists[carrier] = kept
        return start

    def list_left(self, carrier):
        # The list's last record has left, so the carrier has no list in flight
        self.lists[carrier] = None

    def ready(self, entry, cycle):
        release = (cycle + OUT_PREP) & MASK32
        return not before(release, entry.earliest) \
            and self.free((release, (release + RECORD_BEATS) & MASK32), cycle)

    def step(self, now, port_free=True):
        """Hand-over decision of cycle now: the lowest carrier whose entry is ready."""
        self.retire(now)
        self.cursor = (now + 1) & MASK32
        if not port_free:
            return None
        for entry in self.entries:
            if entry is not None and self.ready(entry, now):
                release = (now + OUT_PREP) & MASK32
                self.windows.append((release, (release + RECORD_BEATS) & MASK32))
                self.entries[entry.carrier] = None
                handover = Handover(entry.carrier, now, release, entry)
                self.handovers.append(handover)
                return handover
        return None

    def advance(self, now):
        """Make every hand-over up to and including cycle now; returns the new ones."""
        made = []
        if self.cursor is None:
            self.cursor = now
        while not before(now, self.cursor):
            cycle = self.next_ready(now)
            if cycle is None:
                self.cursor = (now + 1) & MASK32
                break
            handover = self.step(cycle)
            if handover is not None:
                made.append(handover)
        return made

    def next_ready(self, now):
        # Jump to the first cycle from the cursor at which some entry could be handed over
        best = None
        for entry in self.entries:
            if entry is None:
                continue
            cycle = later(self.cursor, (entry.earliest - OUT_PREP) & MASK32)
            while not before(now, cycle):
                if self.ready(entry, cycle):
                    break
                release = (cycle + OUT_PREP) & MASK32
                blocking = [w for w in self.taken(cycle)
                            if overlap((release, (release + RECORD_BEATS) & MASK32), w)]
                cycle = (first_free(blocking, release) - OUT_PREP) & MASK32
            else:
                continue
            if best is None or before(cycle, best):
                best = cycle
        return best

    def retire(self, now):
        # Windows that ended before now can no longer meet a check or a hand-over
        self.windows = [w for w in self.windows if before(now, w[1])]
        self.giving_back = [(c, w) for c, w in self.giving_back if not before(c, now)]


def attempt_count(mode, candidates):
    """Attempts that a table expands into, from (valid, size mask) of each candidate."""
    candidates = list(candidates)
    if mode in (1, 2):
        if not candidates:
            return 0
        valid, size_mask = candidates[0]
        return int(bool(valid) and bool(size_mask & 0xF))
    return sum(bin(size_mask & 0xF).count("1") for valid, size_mask in candidates if valid)


def lead_cycle(deadline):
    return (deadline - ADMIT_LEAD) & MASK32


def trigger_check(check, deadline, slot_seen, in_flight, count, window_taken=False):
    """Rejection reason of a trigger checked on cycle check, or None when it passes.

    window_taken tells whether [D, D + 5 count) overlaps a window in the table.
    """
    if not slot_seen:
        return "NO_SLOT"
    if in_flight:
        return "IN_FLIGHT"
    if not before(check, lead_cycle(deadline)):
        return "LATE_TRIGGER"
    if count == 0:
        return "EMPTY"
    if count > ATTEMPT_MAX:
        return "TOO_MANY"
    if window_taken:
        return "WINDOW"
    return None


def walked_candidates(mode):
    """Candidates that the expansion walks: the whole table in blind mode, else candidate 0."""
    return 1 if mode in (1, 2) else CANDIDATES


def expansion_cycles(mode, attempts):
    """Shortest expansion: two cycles per attempt and one per candidate walked."""
    return EXPAND_ATTEMPT * attempts + walked_candidates(mode)


def cached_commit(check, mode, attempts, valid):
    """Commit cycle of a list whose sets are all cached and that meets nothing else."""
    return (check + COMMIT_BASE + expansion_cycles(mode, attempts)
            + PLAN_CYCLES_PER_ATTEMPT * valid) & MASK32


def earliest_decision(start, lists):
    """Earliest cycle in which a list that passed its check can be decided.

    Lists are expanded one at a time, none faster than expansion_cycles, and a list is
    decided at least a cycle after its expansion ends. start is the check cycle of the
    first list expanded ahead of this one (its own check when none is), and lists holds
    (mode, attempt count) of those lists and then of this one.
    """
    cycles = sum(expansion_cycles(mode, attempts) + 1 for mode, attempts in lists)
    return (start + cycles) & MASK32


def settle(deadline, decided, outcome):
    """Outcome and decision cycle of a list that passed its checks.

    decided is the cycle in which its plan would commit or reject it (None when it never
    would), and outcome "admitted" or "DEADLINE". A list still undecided at the
    lead is rejected UNDECIDED on the lead cycle, and a decision on that cycle stands.
    """
    lead = lead_cycle(deadline)
    if decided is None or before(lead, decided):
        return "UNDECIDED", lead
    return outcome, decided


def release_cycles(deadline, count):
    return [(deadline + RECORD_BEATS * j) & MASK32 for j in range(count)]
