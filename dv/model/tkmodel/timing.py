# Cycle costs, planning and release

from dataclasses import dataclass, field

TURNAROUND = 4
OVERHEAD = 4
SET_LOAD = 32
SET_GEN = 256
RESULT_LATENCY = 16
RELEASE_LEAD = 16
RECORD_BEATS = 5
MASK32 = (1 << 32) - 1


def cost_fg(stage):
    return 1 if stage <= 6 else 1 << (stage - 6)


def decode_cycles(n, K, L=8):
    # Split nodes at stages 1..n, combines below the root, then the leaves
    N = 1 << n
    total = OVERHEAD
    for stage in range(1, n + 1):
        nodes = N >> stage
        total += nodes * 2 * cost_fg(stage)
        if stage < n:
            total += nodes
    total += (N - K) * 1 + K * 3
    return total


def walk_cycles(frozen, L=8):
    # Node-by-node walk of an explicit frozen map, same result as decode_cycles
    N = len(frozen)
    n = N.bit_length() - 1
    return OVERHEAD + _walk(frozen, 0, n, n, L, fast=False)


def fast_walk_cycles(frozen, L=8, nodes=None):
    N = len(frozen)
    n = N.bit_length() - 1
    return OVERHEAD + _walk(frozen, 0, n, n, L, fast=True, nodes=nodes)


def fast_node_cost(kind, stage, L):
    size = 1 << stage
    if kind == "rate0":
        return 1 if size <= 32 else (1 << (stage - 5)) + 1
    if size > 32:
        return None
    if kind == "rate1":
        return 1 + 2 * min(L - 1, size)
    if kind == "rep":
        return 3
    if kind == "spc":
        return 2 + 2 * min(L, size)
    raise ValueError(kind)


def classify(frozen_slice):
    info = [not f for f in frozen_slice]
    kinds = []
    if not any(info):
        kinds.append("rate0")
    if all(info):
        kinds.append("rate1")
    if len(info) > 1 and not any(info[:-1]) and info[-1]:
        kinds.append("rep")
    if len(info) > 1 and not info[0] and all(info[1:]):
        kinds.append("spc")
    return kinds


def _walk(frozen, first, stage, n, L, fast, nodes=None):
    size = 1 << stage
    if fast:
        # Take the cheapest fast node that applies
        best = None
        for kind in classify(frozen[first:first + size]):
            cost = fast_node_cost(kind, stage, L)
            if cost is not None and (best is None or cost < best[1]):
                best = (kind, cost)
        if best is not None:
            if nodes is not None:
                nodes.append((best[0], stage, first, best[1]))
            return best[1]
    if stage == 0:
        return 1 if frozen[first] else 3
    half = size // 2
    total = 2 * cost_fg(stage)
    total += _walk(frozen, first, stage - 1, n, L, fast, nodes)
    total += _walk(frozen, first + half, stage - 1, n, L, fast, nodes)
    if stage < n:
        total += 1
    return total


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
    keep_core_started: bool = False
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

    def reject_window(self, now, deadline=None):
        """One-record window of a rejected list at the first free gap."""
        earliest = (now + RELEASE_LEAD) & MASK32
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

    def retire(self, now):
        # Drop windows that have ended
        self.windows = [w for w in self.windows if before(now, w[1])]


def release_cycles(deadline, count):
    return [(deadline + RECORD_BEATS * j) & MASK32 for j in range(count)]
