# Counter and interrupt registers cycle by cycle

from dataclasses import dataclass, field

from .timing import RECORD_BEATS, REJECT_LATENCY

IRQ_LIST_DONE, IRQ_REJECT, IRQ_OVERRUN, IRQ_INPUT_ERROR, IRQ_LATE, IRQ_DETECTION = (
    1, 2, 4, 8, 16, 32)
IRQ_MASK = 0x3F

# The irq output is registered from IRQ_STATUS and IRQ_ENABLE
IRQ_LAG = 1

# Cycles from a rejection decision to the cycle in which REJECT_COUNT counts it
CHECK_COUNT_LAG = 2
LIST_COUNT_LAG = 3
CHECK_REASONS = ("NO_SLOT", "IN_FLIGHT", "LATE_TRIGGER", "EMPTY", "TOO_MANY", "WINDOW")
LIST_REASONS = ("DEADLINE", "UNDECIDED")


def count_cycles(reason, decided, alone=True):
    """First and last cycle in which REJECT_COUNT counts a rejection decided on decided.

    The register shows the count from the cycle after. A check rejection, also one only
    counted into a waiting entry, is decided in its check cycle. A list rejected after its
    check is decided in the cycle that its commit would have taken, or on its lead, and it
    is alone when no other list was rejected after its check in that cycle or in the
    REJECT_LATENCY cycles before, and no trigger of its carrier is checked in the next.
    """
    if reason in CHECK_REASONS:
        return decided + CHECK_COUNT_LAG, decided + CHECK_COUNT_LAG
    if reason not in LIST_REASONS:
        raise ValueError(reason)
    first = decided + LIST_COUNT_LAG
    return first, first if alone else decided + REJECT_LATENCY - 1


def reject_cycles(reason, decided, alone=True):
    """First and last cycle in which IRQ_STATUS.REJECT is set by a rejection, one cycle
    ahead of its count."""
    first, last = count_cycles(reason, decided, alone)
    return first - 1, first - 1 if alone else last


def read_cycles(accepted, returned):
    """Cycles whose register value an AXI4-Lite read returns: the one after its address
    is accepted."""
    return range(accepted + 1, accepted + 2)


def list_done_cycles(kind, release):
    """First and last cycle in which IRQ_STATUS.LIST_DONE is set by a record that leaves on
    release with the sink ready, or None when that record never sets it.

    kind is "list" for the last record of an admitted list or the record of a list rejected
    after its check, and "entry" for the record of a trigger rejected at its check.
    """
    last_beat = release + RECORD_BEATS - 1
    if kind == "list":
        return last_beat, last_beat
    if kind == "entry":
        return None
    raise ValueError(kind)


@dataclass
class Event:
    first: int
    last: int


@dataclass
class Counter:
    """One counter register. An event adds one in a cycle from first to last, and the
    register shows it from the cycle after."""

    events: list = field(default_factory=list)

    def add(self, first, last=None):
        self.events.append(Event(first, first if last is None else last))

    def bounds(self, cycle):
        """Lowest and highest value that the register can show in cycle."""
        low = sum(1 for e in self.events if e.last < cycle)
        high = sum(1 for e in self.events if e.first < cycle)
        return low, high


class RejectCounts:
    """REJECT_COUNT[c] of every carrier, from the model's rejection decisions."""

    def __init__(self, carriers=4):
        self.counters = [Counter() for _ in range(carriers)]

    def reject(self, carrier, reason, decided, alone=True):
        self.counters[carrier].add(*count_cycles(reason, decided, alone))

    def bounds(self, carrier, cycle):
        return self.counters[carrier].bounds(cycle)

    def allows(self, carrier, value, accepted, returned):
        """Whether a read accepted and returned on these cycles may give value."""
        for cycle in read_cycles(accepted, returned):
            low, high = self.bounds(carrier, cycle)
            if low <= value <= high:
                return True
        return False


class IrqStatus:
    """IRQ_STATUS bits, set by events and cleared by writes of 1."""

    def __init__(self):
        self.sets = {1 << bit: [] for bit in range(6)}
        self.clears = []

    def set(self, mask, first, last=None):
        self.sets[mask].append(Event(first, first if last is None else last))

    def clear(self, mask, cycle):
        # An event in the cycle of the write keeps its bit set
        self.clears.append((cycle, mask))

    def bit_bounds(self, mask, cycle):
        """(surely set, possibly set) of one bit as shown in cycle."""
        cleared = max([c for c, m in self.clears if m & mask and c < cycle], default=None)
        events = [e for e in self.sets[mask] if e.first < cycle]
        if cleared is not None:
            events = [e for e in events if e.last >= cleared]
        surely = any(e.last < cycle and (cleared is None or e.first >= cleared) for e in events)
        return surely, bool(events)

    def bounds(self, cycle):
        """Bits surely set and bits possibly set in cycle."""
        low = high = 0
        for mask in self.sets:
            surely, possibly = self.bit_bounds(mask, cycle)
            low |= mask if surely else 0
            high |= mask if possibly else 0
        return low, high

    def allows(self, value, accepted, returned, care=IRQ_MASK):
        """Whether a read accepted and returned on these cycles may give value, judged on
        the bits of care."""
        for cycle in read_cycles(accepted, returned):
            low, high = self.bounds(cycle)
            if (value & care) & ~high == 0 and low & care & ~value == 0:
                return True
        return False


def irq_bounds(status, cycle, enable):
    """Lowest and highest level of the irq output in cycle."""
    low, high = status.bounds(cycle - IRQ_LAG)
    return int(bool(low & enable)), int(bool(high & enable))
