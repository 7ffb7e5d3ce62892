"""Cycle counter deposits for wrap tests"""

from cocotb.triggers import FallingEdge

MASK32 = (1 << 32) - 1

# Package constants that the counter copies are built from
OUT_PREP = 8
RECORD_BEATS = 5
ADMIT_LEAD = 144
RESULT_LATENCY = 16
CORE_TURNAROUND = 4
COST_W = 14
CORES = 2
CARRIERS = 4

# Per-cycle copies of the counter in the scheduler, as offsets from the counter value N of
# the cycle in which they are read. Each is loaded from the counter of the cycle before.
SCHED_COPIES = (
    ("u_reject", "ahead_q", OUT_PREP + 1),
    ("u_release", "now_prep_q", OUT_PREP),
    ("u_release", "handover_low_q", OUT_PREP + 1),
    ("u_release", "handover_high_q", OUT_PREP + 1 + RECORD_BEATS),
    ("u_release", "near_edge_q", ADMIT_LEAD - RESULT_LATENCY),
)

# The output stream registers the counter once more, so its leads count from N - 2
STREAM_COPIES = (
    ("now_q", -1),
    ("now_ahead_q", 2),
    ("now_lead_q", 3),
)

# Planner resources with a stored free time and a busy flag
PLAN_RESOURCES = 6

# The scheduler checker forgets its last release cycle at these ages
FORGET_LOW = 1 << 30
FORGET_HIGH = 1 << 31


def _child(handle, name):
    try:
        return getattr(handle, name)
    except AttributeError:
        return None


def _sched(dut):
    subsys = _child(dut, "u_subsys")
    if subsys is not None:
        return subsys.u_sched
    return dut.dut


def _stream(dut):
    subsys = _child(dut, "u_subsys")
    if subsys is None:
        return None
    return subsys.u_out.u_stream


def _lanes(word, count):
    return [word >> (32 * i) & MASK32 for i in range(count)]


def _join(lanes):
    word = 0
    for i, lane in enumerate(lanes):
        word |= (lane & MASK32) << (32 * i)
    return word


def _passed(time, old, new):
    # The counter passes every value from old up to new - 1 when it runs from old to new
    return (time - old) & MASK32 < (new - old) & MASK32


def _clear_passed(flags, times, count, old, new, extra=0):
    # Clear each set flag whose stored time plus extra the counter passes from old to new
    busy = int(flags.value)
    stored = _lanes(int(times.value), count)
    for lane in range(count):
        if busy >> lane & 1 and _passed(stored[lane] + extra, old, new):
            busy &= ~(1 << lane)
    flags.value = busy


def _meets_band(age, distance, low, high):
    # Ages age to age + distance (modulo 2^32) meet [low, high)
    if low <= age < high:
        return True
    return (low - age) & MASK32 <= distance


def _fill_predicted(dispatch, core):
    # The predicted length sits above the pinned flag and the set cache entry
    word = int(dispatch.fill_q[core].value)
    return word >> 3 & ((1 << COST_W) - 1)


def read_cycle(dut):
    """Cycle counter value of the current cycle (tk_top or tk_sched_tb)"""
    return int(_sched(dut).u_base.now.value)


def busy_units(dut):
    """Names of the state that a deposit cannot carry over; empty when the block is idle"""
    sched = _sched(dut)
    busy = []
    checks = (
        (sched.u_list, "stage_valid_q", "trigger check pipeline"),
        (sched.u_list, "slot_valid_q", "list waiting for expansion or admission"),
        (sched.u_plan, "state_q", "planner"),
        (sched.u_reject, "waiting_q", "rejection entry"),
        (sched.u_reject, "pending_q", "list rejection note"),
        (sched.u_release, "held_q", "release window"),
        (sched.u_release, "fifo_count_q", "release queue"),
        (sched.u_dispatch, "fill_valid_q", "core fill slot"),
    )
    for unit, name, label in checks:
        if int(getattr(unit, name).value):
            busy.append(f"{label} ({name} = {int(getattr(unit, name).value):#x})")
    stream = _stream(dut)
    if stream is not None and int(stream.queue_count.value):
        busy.append(f"output record queue (queue_count = {int(stream.queue_count.value)})")
    return busy


def cycle_errors(dut):
    """Copies of the counter that disagree with it, as readable lines; empty when consistent"""
    sched = _sched(dut)
    now = read_cycle(dut)
    errors = []
    for unit, name, offset in SCHED_COPIES:
        seen = int(getattr(getattr(sched, unit), name).value)
        expected = (now + offset) & MASK32
        if seen != expected:
            errors.append(f"{unit}.{name} = {seen:#010x}, expected {expected:#010x}")
    dispatch = sched.u_dispatch
    turn_next = _lanes(int(dispatch.turn_next_q.value), CORES)
    for core in range(CORES):
        expected = (now - 1 + _fill_predicted(dispatch, core) + CORE_TURNAROUND + 1) & MASK32
        if turn_next[core] != expected:
            errors.append(f"u_dispatch.turn_next_q[{core}] = {turn_next[core]:#010x}, "
                          f"expected {expected:#010x}")
    stream = _stream(dut)
    if stream is not None:
        for name, offset in STREAM_COPIES:
            seen = int(getattr(stream, name).value)
            expected = (now + offset) & MASK32
            if seen != expected:
                errors.append(f"u_stream.{name} = {seen:#010x}, expected {expected:#010x}")
    return errors


async def _deposit(dut, value):
    sched = _sched(dut)
    value &= MASK32
    await FallingEdge(dut.clk)

    # Refuse state that holds times the counter would not pass on its own
    busy = busy_units(dut)
    if busy:
        raise RuntimeError(f"deposit_cycle({value:#010x}) while busy: " + ", ".join(busy))
    old = read_cycle(dut)

    # Write the counter and its per-cycle copies
    sched.u_base.now.value = value
    for unit, name, offset in SCHED_COPIES:
        getattr(getattr(sched, unit), name).value = (value + offset) & MASK32
    dispatch = sched.u_dispatch
    dispatch.turn_next_q.value = _join(
        [value - 1 + _fill_predicted(dispatch, core) + CORE_TURNAROUND + 1
         for core in range(CORES)])

    # Clear busy flags whose stored time the counter passes on the way
    _clear_passed(sched.u_plan.busy_q, sched.u_plan.time_q, PLAN_RESOURCES, old, value)
    _clear_passed(dispatch.turn_busy_q, dispatch.turn_time_q, CORES, old, value)

    # Clear checker flags that counting would have cleared
    check = _child(sched, "u_sched_check")
    if check is not None:
        _clear_passed(check.reject_held_q, check.reject_start_q, CARRIERS, old, value,
                      RECORD_BEATS)
        age = (old - int(check.release_last_q.value)) & MASK32
        if _meets_band(age, (value - old) & MASK32, FORGET_LOW, FORGET_HIGH):
            check.release_seen_q.value = 0

    # Copy into the output stream
    stream = _stream(dut)
    if stream is not None:
        for name, offset in STREAM_COPIES:
            getattr(stream, name).value = (value + offset) & MASK32
    dut._log.info(f"cycle counter deposited: {old:#010x} -> {value:#010x}")
    return old


async def deposit_cycle(dut, value):
    """Move the cycle counter of tk_top to value as if it had counted there while idle.

    Waits for the next falling clock edge and writes, in that cycle, the counter of the
    scheduler's timebase (u_subsys.u_sched.u_base.now = value) and every register loaded from
    it on each cycle, so that all of them agree with a counter that reached value by counting:

    ====================================  ============================================
    Register (under u_subsys)             Value written
    ====================================  ============================================
    u_sched.u_base.now                    value
    u_sched.u_reject.ahead_q              value + OUT_PREP + 1
    u_sched.u_release.now_prep_q          value + OUT_PREP
    u_sched.u_release.handover_low_q      value + OUT_PREP + 1
    u_sched.u_release.handover_high_q     value + OUT_PREP + 1 + RECORD_BEATS
    u_sched.u_release.near_edge_q         value + ADMIT_LEAD - RESULT_LATENCY
    u_sched.u_dispatch.turn_next_q[k]     value + predicted length of fill slot k
                                          + CORE_TURNAROUND
    u_out.u_stream.now_q                  value - 1
    u_out.u_stream.now_ahead_q            value + 2
    u_out.u_stream.now_lead_q             value + 3
    ====================================  ============================================

    All sums are modulo 2^32. A stored resource time of the planner (u_plan.time_q) or a
    core turnaround end (u_dispatch.turn_time_q) that the counter passes on its way from its
    old value to value has its busy flag cleared, as counting would have done. The output
    stream would reload its three copies within two cycles by itself, and writing them makes
    them agree from the deposit cycle on.

    The bound scheduler checker (u_sched.u_sched_check) is treated the same way. A rejection
    record window that the counter passes is dropped from reject_held_q, and the last release
    cycle is forgotten (release_seen_q = 0) when the counter would have moved 2^30 to 2^31
    cycles past it on the way.

    The planner's list time (u_plan.plan_now_q) and the trigger check stages are loaded from
    the counter only when a list is planned or checked, so they are left alone. The lead flags
    of waiting lists (u_list.slot_lead_q) are 0 while no list waits.

    Preconditions: reset has been released and the block is idle. No trigger is being checked,
    no list waits for expansion, planning or admission, no rejection entry or list rejection
    note waits, no release window is held, no release or record is queued and no fill slot of
    a core is valid. A RuntimeError lists the state that breaks this. Slot starts latched
    before the deposit keep their cycle, so send a slot start after the deposit before the
    first beat of a region that should use it.

    Returns the counter value before the deposit. After the call, the counter reads value
    until the next rising edge. The inputs keep their values over the falling edge that the
    call waits for, so drive idle inputs, with no pulse held, before calling it.
    """
    return await _deposit(dut, value)


async def deposit_cycle_sched_tb(dut, value):
    """Move the cycle counter of tk_sched_tb to value as if it had counted there while idle.

    Writes the same registers as deposit_cycle() under dut.dut (the tk_sched instance) and
    has the same preconditions. The testbench has no output unit, so no stream copy is
    written. Returns the counter value before the deposit.
    """
    return await _deposit(dut, value)
