"""Scheduler window rules at a plan's decision"""

import copy

import cocotb

from test_tk_sched import (CHECK_DELAY, LIST_REJECT_LAG, MODE_BLIND, MODE_KNOWN, OUT_PREP, cand,
                           commands, expand, slot, start)
from tkmodel.timing import (ADMIT_LEAD, DISPATCH_LEAD, MASK32, RECORD_BEATS, RESULT_LATENCY,
                            before, cached_commit)

ONE = [cand(first_cce=0, al_code=0, size_mask=0b0001)]

# One valid attempt at A = 40 and four invalid ones (AL code 5)
FIVE = ONE + [cand(first_cce=0, al_code=5, size_mask=0b1111)]


def work(bench, carrier):
    _, attempts = expand(bench.cfg[carrier], bench.table[carrier])
    valid = [(a["cycles"], a["al"], a["n_code"], True) for a in attempts
             if a.get("key") is not None]
    return valid, len(attempts)


def exact_deadline(bench, carrier, decided):
    """D on which the carrier's list, committed on cycle decided with its sets cached,
    ends its plan plus RESULT_LATENCY exactly."""
    valid, count = work(bench, carrier)
    plan = copy.deepcopy(bench.plan).admit((decided + DISPATCH_LEAD) & MASK32,
                                           (decided + (1 << 20)) & MASK32, valid, count)
    return (plan.last_end + RESULT_LATENCY) & MASK32


def decide_on(bench, lists):
    """Judge the plans of lists (list: decision cycle) from their decision cycle only.

    The bench also plans each list from its trigger and flags a verdict that differs as a
    test too close to a boundary, which a list that misses D by one cycle always is.
    """
    original = bench.model_admission

    def admission(lst, now):
        decided = lists.get(lst.ident)
        if decided is None:
            return original(lst, now)
        trigger, lst.cycle = lst.cycle, decided
        try:
            return original(lst, now)
        finally:
            lst.cycle = trigger

    bench.model_admission = admission


def cut_on(bench, lst, decided):
    """Cut the model's window of lst after cycle decided, before the checks of the next
    cycle, as the bench does for a list left undecided at its lead.

    The bench cuts a plan rejection only when its note arrives, which can be a cycle after
    a check that must already see the rest of the window free.
    """
    original = bench.shrink_at_lead

    def shrink(now):
        original(now)
        if now == (decided + 1) & MASK32 and not lst.shrunk and lst.resolved is None:
            bench.release.reject_after_check(lst.carrier, decided)
            lst.shrunk = True

    bench.shrink_at_lead = shrink


def expect(bench, lst, outcome, cycle=None, lag=0):
    """Check the outcome of lst and, with cycle, that its event came from cycle to
    cycle + lag."""
    if lst.resolved != outcome:
        bench.error(f"{lst.name()} resolved {lst.resolved}, expected {outcome}")
    if cycle is not None and (lst.event is None or before(lst.event, cycle)
                              or before((cycle + lag) & MASK32, lst.event)):
        bench.error(f"{lst.name()} {lst.resolved} at {lst.event}, expected at {cycle}"
                    + (f" to {(cycle + lag) & MASK32}" if lag else ""))


@cocotb.test()
async def test_lead_rejection_at_plan_end(dut):
    """A list waiting behind another is rejected UNDECIDED at its lead in the other list's
    plan-done cycle and in its commit cycle, and the commit keeps its cycle"""
    bench = await start(dut, "leadplan", 131, 40000)
    for carrier in (0, 1):
        bench.load_table(carrier, ONE)
        bench.set_cfg(carrier, mode=MODE_KNOWN, list_log=0, deadline_offset=1500)
    await bench.settle_tables()
    bench.pred_latency = lambda hit: 2

    for count, (gap, where) in enumerate(((1, "plan-done cycle"), (0, "commit cycle"))):
        await slot(bench, 0x1500 + count)
        bench.log(f"lead of carrier 1 in carrier 0's {where}")
        first = await bench.trigger(0)
        commit = cached_commit(first.check, MODE_KNOWN, 1, 1)
        lead = (commit - gap) & MASK32
        bench.set_cfg(1, deadline_offset=(lead + ADMIT_LEAD - bench.slot_cycle) & MASK32)
        await bench.run(2)
        waiting = await bench.trigger(1)
        if not before(waiting.check, lead) or waiting.lead != lead:
            bench.error(f"scenario needs carrier 1 checked before its lead {lead}, checked at "
                        f"{waiting.check} with its lead at {waiting.lead}")
        await bench.drain(6000)

        expect(bench, first, "admitted", commit)
        expect(bench, waiting, "UNDECIDED", lead, LIST_REJECT_LAG)
        records = [r["cycle"] for r in commands(bench, 1, "list")][-1:]
        if records != [waiting.deadline]:
            bench.error(f"record of {waiting.name()} for {records}, expected {waiting.deadline}")
    bench.finish()


@cocotb.test()
async def test_handover_at_commit(dut):
    """A waiting rejection entry is handed over in another list's plan-done cycle and in its
    commit cycle, and a list checked in the commit cycle next to the committed window passes"""
    bench = await start(dut, "handcommit", 132, 40000)
    for carrier in (0, 3):
        bench.load_table(carrier, ONE)
        bench.set_cfg(carrier, mode=MODE_KNOWN, list_log=0, deadline_offset=1500)
    bench.load_table(2, [])
    await bench.settle_tables()
    bench.pred_latency = lambda hit: 2

    for count, (gap, where) in enumerate(((1, "plan-done cycle"), (0, "commit cycle"))):
        await slot(bench, 0x1600 + count)
        base = bench.slot_cycle
        bench.log(f"carrier 2's entry handed over in carrier 0's {where}")

        # Place carrier 2's earliest release OUT_PREP cycles after the hand-over
        rejected_check = (base + 20) & MASK32
        check = (rejected_check + 40) & MASK32
        commit = cached_commit(check, MODE_KNOWN, 1, 1)
        handover = (commit - gap) & MASK32
        bench.set_cfg(2, deadline_offset=(handover + OUT_PREP - base) & MASK32)
        await bench.run(2)
        rejected = await bench.trigger(2, at=(rejected_check - CHECK_DELAY) & MASK32)
        first = await bench.trigger(0, at=(check - CHECK_DELAY) & MASK32)

        # Carrier 3 takes the record right after carrier 0's window
        bench.set_cfg(3, deadline_offset=(first.deadline + RECORD_BEATS - base) & MASK32)
        await bench.run(2)
        beside = await bench.trigger(3, at=(commit - CHECK_DELAY) & MASK32)
        await bench.drain(6000)

        if (rejected.check, first.check, beside.check) != (rejected_check, check, commit):
            bench.error(f"scenario needs checks at {rejected_check}, {check} and {commit}, got "
                        f"{rejected.check}, {first.check} and {beside.check}")
        if rejected.outcome is None:
            bench.error(f"{rejected.name()} passed its check")
        expect(bench, first, "admitted", commit)
        expect(bench, beside, "admitted")
        entries = [(r["at"], r["cycle"]) for r in commands(bench, 2, "entry")][-1:]
        want = [(handover, (handover + OUT_PREP) & MASK32)]
        bench.log(f"carrier 2's entry handed over (at, cycle): {entries}")
        if entries != want:
            bench.error(f"carrier 2's entry handed over {entries}, expected {want}")
    bench.finish()


@cocotb.test()
async def test_checks_at_deadline_rejection(dut):
    """A list of five attempts misses D by one cycle and is rejected DEADLINE on its commit
    cycle. A check in that cycle still sees the rest of its window, a check in the next cycle
    finds it free, and a trigger of its own carrier in that cycle is rejected IN_FLIGHT with
    its record after the list's"""
    bench = await start(dut, "deadcheck", 133, 40000)
    bench.load_table(0, FIVE)
    bench.set_cfg(0, mode=MODE_BLIND, list_log=3, deadline_offset=3000)
    for carrier in (2, 3):
        bench.load_table(carrier, ONE)
        bench.set_cfg(carrier, mode=MODE_KNOWN, list_log=0, deadline_offset=3000)
    await bench.settle_tables()
    bench.pred_latency = lambda hit: 2
    decided_at = {}
    decide_on(bench, decided_at)
    long_valid, _ = work(bench, 0)
    short_valid, _ = work(bench, 3)
    if short_valid[0][0] + RESULT_LATENCY > long_valid[0][0]:
        bench.error(f"scenario needs carrier 3's decode ({short_valid[0][0]} cycles) at least "
                    f"{RESULT_LATENCY} cycles shorter than carrier 0's ({long_valid[0][0]})")

    for count, case in enumerate(("other carriers", "own carrier")):
        await slot(bench, 0x1700 + count)
        base = bench.slot_cycle
        bench.log(f"checks of the {case} at carrier 0's DEADLINE rejection")

        # Place D one cycle before the exact end of the plan from the commit cycle
        check = (base + 20) & MASK32
        decided = cached_commit(check, MODE_BLIND, 5, 1)
        deadline = (exact_deadline(bench, 0, decided) - 1) & MASK32
        if before(deadline, (decided + ADMIT_LEAD) & MASK32):
            bench.error(f"scenario needs D {deadline} at least ADMIT_LEAD after {decided}")
        bench.set_cfg(0, deadline_offset=(deadline - base) & MASK32)
        for carrier in (2, 3):
            bench.set_cfg(carrier, deadline_offset=(deadline + RECORD_BEATS - base) & MASK32)
        await bench.run(2)
        if case == "other carriers":
            await bench.region(2)
            await bench.region(3)
        missing = await bench.trigger(0, at=(check - CHECK_DELAY) & MASK32)
        decided_at[missing.ident] = decided
        cut_on(bench, missing, decided)

        if case == "other carriers":
            taken = await bench.trigger(2, at=(decided - CHECK_DELAY) & MASK32)
            freed = await bench.trigger(3, at=(decided + 1 - CHECK_DELAY) & MASK32)
            checked = [(taken, decided), (freed, (decided + 1) & MASK32)]
        else:
            await bench.run(20)
            stray = await bench.trigger(0, at=(decided - CHECK_DELAY) & MASK32)
            checked = [(stray, decided)]
        await bench.drain(8000)

        if missing.check != check or any(lst.check != cycle for lst, cycle in checked):
            bench.error(f"scenario needs checks at {check} and "
                        f"{[cycle for _, cycle in checked]}, got {missing.check} and "
                        f"{[lst.check for lst, _ in checked]}")
        expect(bench, missing, "DEADLINE", (decided + 1) & MASK32, LIST_REJECT_LAG)
        records = [r["cycle"] for r in commands(bench, 0, "list")][-1:]
        if records != [deadline]:
            bench.error(f"record of {missing.name()} for {records}, expected {deadline}")
        if case == "other carriers":
            expect(bench, taken, "WINDOW")
            if freed.outcome is not None:
                bench.error(f"{freed.name()} rejected {freed.outcome} at its check, expected it "
                            f"to pass on the given-back window")
        else:
            expect(bench, stray, "IN_FLIGHT")
            entries = [r["cycle"] for r in commands(bench, 0, "entry")][-1:]
            if entries != [(deadline + RECORD_BEATS) & MASK32]:
                bench.error(f"record of {stray.name()} for {entries}, expected "
                            f"{(deadline + RECORD_BEATS) & MASK32}")
    bench.finish()


@cocotb.test()
async def test_deadline_and_check_rejection_before_handover(dut):
    """A DEADLINE rejection and an IN_FLIGHT rejection of one carrier in one cycle, with the
    carrier's waiting entry handed over in the next cycle: the list's record leaves on D and
    the entry carries the IN_FLIGHT rejection in its count"""
    bench = await start(dut, "deadmeet", 134, 40000)
    bench.load_table(0, ONE)
    bench.set_cfg(0, mode=MODE_KNOWN, list_log=3, deadline_offset=3000)
    await bench.settle_tables()
    bench.pred_latency = lambda hit: 2
    decided_at = {}
    decide_on(bench, decided_at)
    await slot(bench, 0x1800)
    base = bench.slot_cycle

    # Region A checked late, with its earliest release OUT_PREP after the list's decision
    late_check = (base + 20) & MASK32
    check = (late_check + 40) & MASK32
    decided = cached_commit(check, MODE_KNOWN, 1, 1)
    release = (decided + 1 + OUT_PREP) & MASK32
    bench.set_cfg(0, deadline_offset=(release - base) & MASK32)
    await bench.run(2)
    late = await bench.trigger(0, at=(late_check - CHECK_DELAY) & MASK32)

    # List L misses D by one cycle, and stray C is checked in its decision cycle
    await bench.run(10)
    deadline = (exact_deadline(bench, 0, decided) - 1) & MASK32
    bench.set_cfg(0, deadline_offset=(deadline - base) & MASK32)
    await bench.run(2)
    missing = await bench.trigger(0, at=(check - CHECK_DELAY) & MASK32)
    decided_at[missing.ident] = decided
    stray = await bench.trigger(0, at=(decided - CHECK_DELAY) & MASK32)
    await bench.drain(8000)

    if (late.check, missing.check, stray.check) != (late_check, check, decided):
        bench.error(f"scenario needs checks at {late_check}, {check} and {decided}, got "
                    f"{late.check}, {missing.check} and {stray.check}")
    if before(deadline, (decided + ADMIT_LEAD) & MASK32):
        bench.error(f"scenario needs D {deadline} at least ADMIT_LEAD after {decided}")
    expect(bench, late, "LATE_TRIGGER")
    expect(bench, missing, "DEADLINE", (decided + 1) & MASK32, LIST_REJECT_LAG)
    expect(bench, stray, "IN_FLIGHT")
    entries = [(r["at"], r["cycle"], r["count"]) for r in commands(bench, 0, "entry")]
    want = [((decided + 1) & MASK32, release, 1)]
    bench.log(f"rejection entries handed over (at, cycle, count): {entries}")
    if entries != want:
        bench.error(f"rejection entries handed over {entries}, expected {want}")
    records = [r["cycle"] for r in commands(bench, 0, "list")]
    if records != [deadline]:
        bench.error(f"record of {missing.name()} for {records}, expected {deadline}")
    bench.finish()
