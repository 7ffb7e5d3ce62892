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
    """Planning state shared by every carrier."""

    core_free: list = field(default_factory=lambda: [Timer(), Timer()])
    rrec_free: Timer = field(default_factory=Timer)
    set_free: Timer = field(default_factory=Timer)
    windows: list = field(default_factory=list)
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
        """Plan a list; total_attempts counts valid and invalid attempts."""
        planned, core_free, rrec_free, set_free, started = self.plan(now, deadline, attempts)
        window = (deadline, (deadline + RECORD_BEATS * total_attempts) & MASK32)
        last_end = None
        for item in planned:
            if last_end is None or before(last_end, item.end):
                last_end = item.end
        if last_end is not None and before(deadline, (last_end + RESULT_LATENCY) & MASK32):
            return PlanResult(False, "DEADLINE", planned, window, last_end)
        if self.overlaps(window):
            return PlanResult(False, "WINDOW", planned, window, last_end)

        # Commit times only on admission
        if planned:
            for core in range(2):
                self.core_free[core] = Timer(core_free[core], True)
                self.core_started[core] = Timer(started[core], True)
            self.rrec_free = Timer(rrec_free, True)
            self.set_free = Timer(set_free, True)
            self.tick(now)
        self.windows.append(window)
        return PlanResult(True, "", planned, window, last_end)

    def overlaps(self, window):
        start, end = window
        for other_start, other_end in self.windows:
            if before(start, other_end) and before(other_start, end):
                return True
        return False

    def reject_window(self, decided, deadline=None):
        """One-record window of a list rejected on cycle decided, at the first free gap.

        deadline is None when the list's region has no slot start.
        """
        earliest = (decided + REJECT_LATENCY) & MASK32
        if deadline is not None:
            earliest = later(deadline, earliest)
        start = earliest
        moved = True
        while moved:
            moved = False
            for other_start, other_end in self.windows:
                if before(start, other_end) and before(other_start, (start + RECORD_BEATS) & MASK32):
                    start = other_end
                    moved = True
        window = (start, (start + RECORD_BEATS) & MASK32)
        self.windows.append(window)
        return window

    def allocate(self, rejections):
        """Windows of the rejections decided in one cycle, after that cycle's commit.

        rejections holds (carrier, decision cycle, deadline or None); the port takes them
        in ascending carrier order. Returns {carrier: window}.
        """
        windows = {}
        for carrier, decided, deadline in sorted(rejections, key=lambda r: r[0]):
            windows[carrier] = self.reject_window(decided, deadline)
        return windows

    def retire(self, now):
        # Drop windows that have ended
        self.windows = [w for w in self.windows if before(now, w[1])]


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


def trigger_check(check, deadline, slot_seen, in_flight, count):
    """Rejection reason of a trigger checked on cycle check, or None when it passes."""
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
    would), and outcome "admitted", "DEADLINE" or "WINDOW". A list still undecided at the
    lead is rejected UNDECIDED on the lead cycle, and a decision on that cycle stands.
    """
    lead = lead_cycle(deadline)
    if decided is None or before(lead, decided):
        return "UNDECIDED", lead
    return outcome, decided


def release_cycles(deadline, count):
    return [(deadline + RECORD_BEATS * j) & MASK32 for j in range(count)]
