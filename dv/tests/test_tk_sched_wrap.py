"""tk_sched across the counter wrap"""

import cocotb
from cocotb.triggers import ReadOnly

from test_tk_sched import (CHECK_DELAY, MODE_KNOWN, OUT_PREP, cand, check_idle_starts,
                           commands, slot, slot_lists, start)
from tk_wrap import deposit_cycle_sched_tb, read_cycle
from tkmodel.timing import (DISPATCH_LEAD, MASK32, RECORD_BEATS, REJECT_LATENCY, TURNAROUND,
                            before, release_cycles)

# Invalid filler (AL_CODE 5) that lengthens a list's window without decoding
FILLER4 = cand(first_cce=0, al_code=5, size_mask=0b1111)
FILLER2 = cand(first_cce=1, al_code=5, size_mask=0b0011)
PAIR = cand(first_cce=0, al_code=2, size_mask=0b0011)


def cycle(offset):
    """Counter value offset cycles after the wrap (negative: before it)"""
    return offset & MASK32


async def jump(bench, target):
    """Deposit the idle counter and restart the bench's view of time from it."""
    target &= MASK32
    remaining = (bench.limit - bench.now) & MASK32
    old = await deposit_cycle_sched_tb(bench.dut, target)
    await ReadOnly()
    seen = read_cycle(bench.dut)
    if seen != target or bench.get("sched_all_now") != target:
        raise AssertionError(f"counter reads {seen} (port {bench.get('sched_all_now')}) after "
                             f"the deposit of {target}")

    # The output model's free cycle starts at 0, which lies ahead of a counter before the
    # wrap, so it moves with the counter
    bench.reset_state()
    bench.ready_history = {}
    bench.out_free = target
    bench.now = target
    bench.limit = (target + remaining) & MASK32
    bench.log(f"counter moved from {old} to {target}")


async def wrap_start(dut, name, seed, limit, before_wrap):
    """Reset, then move the idle counter to before_wrap cycles ahead of the wrap."""
    bench = await start(dut, name, seed, limit)
    await bench.run(4)
    await jump(bench, cycle(-before_wrap))
    return bench


def deadline_offset(bench, deadline):
    return (deadline - bench.slot_cycle) & MASK32


def expect(bench, lst, outcome):
    if lst.resolved != outcome:
        bench.error(f"{lst.name()} resolved {lst.resolved}, expected {outcome}")


def record_cycles(bench, lst):
    return [r["cycle"] for r in bench.release_log if r["list"] is lst]


def check_released(bench, lst):
    # Check that the list's records left on D + 5j and return their cycles
    released = record_cycles(bench, lst)
    want = release_cycles(lst.deadline, lst.count)
    if released != want:
        bench.error(f"records of {lst.name()} for {released}, expected {want}")
    return released


@cocotb.test()
async def test_idle_resource_across_wrap(dut):
    """Stored times that the counter wraps past while idle count as free now"""
    bench = await wrap_start(dut, "wrap-idle", 301, 400000, 4000)
    bench.load_table(0, [PAIR])
    await bench.settle_tables()

    # Plan a list that leaves every resource time a little before the wrap
    await slot(bench, 0x20)
    bench.set_cfg(0, deadline_offset=deadline_offset(bench, cycle(-50)))
    await bench.run(2)
    first = await bench.trigger(0, at=cycle(-1600))
    await bench.drain(8000)
    expect(bench, first, "admitted")
    ends = [item.planned.end for item in first.items]
    bench.log(f"{first.name()} planned ends {ends}, counter at {bench.now}")
    if not all(before(end, cycle(0)) and before(cycle(-1500), end) for end in ends):
        bench.error(f"scenario needs planned ends just before the wrap, got {ends}")

    # Let the counter pass the wrap with nothing to do
    gap = (cycle(3000) - bench.now) & MASK32
    bench.log(f"idle gap of {gap} cycles across the wrap")
    await bench.idle(gap)

    # Both cores, rate recovery and the set cache are free at once
    await slot(bench, 0x21)
    bench.set_cfg(0, deadline_offset=8000)
    await bench.run(2)
    second = await bench.trigger(0)
    await bench.drain(12000)
    check_idle_starts(bench, second)

    # Same again after a long gap, so the old times lie far behind the counter
    bench.log("idle gap of 300000 cycles")
    await bench.idle(300000)
    [third] = await slot_lists(bench, 0x22, [0], 12000)
    check_idle_starts(bench, third)

    # Stand in for seconds of idle time, which put the stored times 2^31 cycles behind
    bench.final_checks()
    await jump(bench, bench.now + (1 << 31) + 4000)
    [fourth] = await slot_lists(bench, 0x23, [0], 12000)
    check_idle_starts(bench, fourth)
    bench.finish()


@cocotb.test()
async def test_lists_across_wrap(dut):
    """Slot starts, checks, plans, deadlines and releases on both sides of the wrap"""
    bench = await wrap_start(dut, "wrap-lists", 302, 80000, 4000)
    bench.load_table(0, [PAIR, FILLER4, FILLER2])
    bench.load_table(1, [cand(first_cce=4, al_code=2, size_mask=0b0011)])
    bench.load_table(2, [PAIR])
    bench.load_table(3, [cand(first_cce=0, al_code=1, size_mask=0b0001)])
    await bench.settle_tables()

    # Slot start before the wrap, with deadlines on both sides of it
    await slot(bench, 0x30)
    before_slot = bench.slot_cycle
    deadlines = {0: cycle(-20), 1: cycle(10), 2: cycle(1500), 3: cycle(-25)}
    for carrier, deadline in deadlines.items():
        bench.set_cfg(carrier, deadline_offset=deadline_offset(bench, deadline))
    await bench.run(2)

    # Carrier 0 owns [-20, 20), carrier 3 touches it from below and carrier 1 overlaps it
    bench.log("window of eight records across the wrap, with neighbours")
    spanning = await bench.trigger(0)
    below = await bench.trigger(3)
    overlapping = await bench.trigger(1)

    # A plan whose attempts start before the wrap and end after it
    bench.log("list planned across the wrap")
    across = await bench.trigger(2, at=cycle(-500))

    # Check exactly on the wrap, past the lead of a deadline before it
    await bench.run_until(lambda: below.left is not None, 6000, "the record of carrier 3")
    late = await bench.trigger(3, at=cycle(-CHECK_DELAY))

    # Region opened before the wrap, next slot start after it, trigger after both
    bench.set_cfg(1, deadline_offset=deadline_offset(bench, cycle(3000)))
    await bench.region(1)
    await bench.run_until(lambda: not before(bench.now, cycle(10)), 2000, "the wrap")
    await slot(bench, 0x31)
    after_slot = bench.slot_cycle

    # Planned while the list planned before the wrap still holds a core
    held = await bench.trigger(1, at=cycle(40))
    bench.set_cfg(0, deadline_offset=4000)
    bench.set_cfg(3, deadline_offset=4100)
    await bench.run(2)
    await bench.run_until(lambda: spanning.left is not None and late.done, 2000,
                          "the spanning list to leave")
    await bench.run(8)
    after = [await bench.trigger(0), await bench.trigger(3)]
    await bench.drain(20000)

    bench.log(f"slot starts latched at {before_slot} and {after_slot}")
    expect(bench, spanning, "admitted")
    expect(bench, below, "admitted")
    expect(bench, overlapping, "WINDOW")
    expect(bench, across, "admitted")
    expect(bench, late, "LATE_TRIGGER")
    expect(bench, held, "admitted")
    for lst in after:
        expect(bench, lst, "admitted")

    # Records of the spanning window on both sides of the wrap
    want = [cycle(-20 + RECORD_BEATS * j) for j in range(8)]
    if record_cycles(bench, spanning) != want:
        bench.error(f"records of {spanning.name()} for {record_cycles(bench, spanning)}, "
                    f"expected {want}")
    starts = [item.planned.start for item in across.items]
    ends = [item.planned.end for item in across.items]
    bench.log(f"{across.name()} planned starts {starts} and ends {ends}")
    if not any(before(s, cycle(0)) and not before(e, cycle(0)) for s, e in zip(starts, ends)):
        bench.error(f"scenario needs an attempt of {across.name()} across the wrap")
    busy_until = max(((end + TURNAROUND) & MASK32 for end in ends),
                     key=lambda end: (end - across.check) & MASK32)
    if held.event is None or not before((held.event + DISPATCH_LEAD) & MASK32, busy_until):
        bench.error(f"scenario needs {held.name()} planned before {busy_until}, got {held.event}")

    # Rejection records: the overlapping one after both touching windows, the late one at
    # its check plus REJECT_LATENCY, not at its deadline before the wrap
    entries = [(r["carrier"], r["cycle"]) for r in bench.release_log if r["kind"] == "entry"]
    want = [(1, cycle(20)), (3, (late.check + REJECT_LATENCY) & MASK32)]
    bench.log(f"rejection records (carrier, cycle): {entries}")
    if sorted(entries) != sorted(want):
        bench.error(f"rejection records {entries}, expected {want}")
    if late.check != 0:
        bench.error(f"scenario needs a check on cycle 0, got {late.check}")
    if held.deadline != cycle(3000):
        bench.error(f"{held.name()}: D {held.deadline}, expected 3000 from the slot of its "
                    f"region's first beat")
    bench.finish()


@cocotb.test()
async def test_entry_across_wrap(dut):
    """A check rejection waits across the wrap and leaves on the first free gap after it"""
    bench = await wrap_start(dut, "wrap-entry", 303, 80000, 4000)
    bench.load_table(0, [PAIR] + [FILLER4] * 3 + [FILLER2])
    bench.load_table(1, [])
    bench.load_table(2, [cand(first_cce=0, al_code=2, size_mask=0b0001)])
    await bench.settle_tables()

    await slot(bench, 0x40)
    bench.set_cfg(0, deadline_offset=deadline_offset(bench, cycle(-60)))
    bench.set_cfg(1, deadline_offset=deadline_offset(bench, cycle(-58)))
    bench.set_cfg(2, deadline_offset=deadline_offset(bench, cycle(-100)))
    await bench.run(2)

    # Carrier 0 owns [-60, 20), which the entry of carrier 1 must wait for
    owner = await bench.trigger(0)
    bench.log("EMPTY rejection whose earliest release cycle lies inside the window")
    first = await bench.trigger(1)
    await bench.run_until(lambda: first.done, 400, "list-done of the first rejection")
    counted = [await bench.trigger(1, at=cycle(-500))]
    await bench.run_until(lambda: counted[-1].done, 400, "list-done of the second rejection")

    # Late trigger just before the wrap, whose earliest release lies after it
    late = await bench.trigger(2, at=cycle(-30 - CHECK_DELAY))

    # Third rejection after the wrap and its lead, before the hand-over, counts into the entry
    counted.append(await bench.trigger(1, at=cycle(2 - CHECK_DELAY)))
    await bench.drain(20000)

    expect(bench, owner, "admitted")
    for lst, outcome in zip([first] + counted, ["EMPTY", "EMPTY", "LATE_TRIGGER"]):
        expect(bench, lst, outcome)
    expect(bench, late, "LATE_TRIGGER")
    if owner.count != 16:
        bench.error(f"scenario needs 16 attempts in {owner.name()}, got {owner.count}")
    gap = cycle(-60 + RECORD_BEATS * 16)
    entries = [(r["at"], r["cycle"], r["count"]) for r in commands(bench, 1, "entry")]
    want = [((gap - OUT_PREP) & MASK32, gap, 2)]
    bench.log(f"carrier 1 rejection entries (handed over, cycle, count): {entries}")
    if entries != want:
        bench.error(f"carrier 1 rejection entries {entries}, expected {want}")
    release = (late.check + REJECT_LATENCY) & MASK32
    entries = [(r["at"], r["cycle"]) for r in commands(bench, 2, "entry")]
    if entries != [((release - OUT_PREP) & MASK32, release)]:
        bench.error(f"carrier 2 rejection entries {entries}, expected a record for {release}")
    bench.finish()


@cocotb.test()
async def test_deadline_across_wrap(dut):
    """A list rejected DEADLINE before the wrap leaves its record on D after it"""
    bench = await wrap_start(dut, "wrap-deadline", 304, 80000, 3000)
    heavy = [cand(first_cce=4 * i, al_code=2, size_mask=0b0111) for i in range(6)]
    bench.load_table(0, heavy)
    bench.load_table(1, [cand(first_cce=0, al_code=0, size_mask=0b0001)])
    bench.set_cfg(1, mode=MODE_KNOWN, list_log=0, sizes=[20, 0, 0, 0])
    await bench.settle_tables()

    await slot(bench, 0x50)
    deadline = cycle(200)
    bench.set_cfg(0, deadline_offset=deadline_offset(bench, deadline))
    bench.set_cfg(1, deadline_offset=deadline_offset(bench, cycle(205)))
    await bench.run(2)
    missed = await bench.trigger(0)
    await bench.run_until(lambda: missed.resolved, 4000, "the plan's decision")
    if not before(missed.event, cycle(0)):
        bench.error(f"scenario needs the decision before the wrap, got {missed.event}")

    # The part of the window given back takes a list of another carrier
    reuse = await bench.trigger(1)
    await bench.drain(20000)

    expect(bench, missed, "DEADLINE")
    expect(bench, reuse, "admitted")
    records = [r["cycle"] for r in commands(bench, 0, "list")]
    if records != [deadline]:
        bench.error(f"record of {missed.name()} for {records}, expected {deadline}")
    if record_cycles(bench, reuse) != [cycle(205)]:
        bench.error(f"record of {reuse.name()} for {record_cycles(bench, reuse)}, "
                    f"expected {cycle(205)}")
    bench.finish()


@cocotb.test()
async def test_release_after_long_gap(dut):
    """A release more than 2^31 cycles after the last one is in order"""
    bench = await start(dut, "wrap-gap", 305, 80000)
    bench.load_table(0, [PAIR, FILLER2])
    await bench.settle_tables()

    # Release every record of one list
    await slot(bench, 0x60)
    bench.set_cfg(0, deadline_offset=6000)
    await bench.run(2)
    first = await bench.trigger(0)
    await bench.drain(20000)
    expect(bench, first, "admitted")
    released = check_released(bench, first)
    last = released[-1] if released else bench.now
    bench.log(f"last release cycle {last}")
    bench.final_checks()
    await bench.idle(2000)

    # Count across the age of 2^30 cycles, at which the last release cycle is dropped, instead
    # of jumping over it. The deposit helper drops it for any jump that passes that age.
    await jump(bench, last + (1 << 30) - 200)
    bench.log("idle across 2^30 cycles after the last release")
    await bench.idle(400)

    # Move to just before the wrap, more than 2^31 cycles after the last release
    await jump(bench, cycle(-3000))
    age = (bench.now - last) & MASK32
    bench.log(f"counter {age} cycles after the last release")
    if age <= 1 << 31:
        bench.error(f"scenario needs more than 2^31 cycles since the last release, got {age}")

    # One list after the gap, released past the wrap
    [second] = await slot_lists(bench, 0x61, [0], 20000)
    expect(bench, second, "admitted")
    released = check_released(bench, second)
    if not before(released[0] if released else 0, last):
        bench.error(f"scenario needs a release cycle that compares before {last}, got {released}")
    bench.finish()
