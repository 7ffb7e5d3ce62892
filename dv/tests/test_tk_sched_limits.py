"""Scheduler limits against the planning model"""

import cocotb

from test_tk_sched import CHECK_DELAY, MODE_BCAST, MODE_KNOWN, cand, slot, start
from tkmodel.timing import (ADMIT_LEAD, MASK32, OUT_PREP, RECORD_BEATS, REJECT_COUNT_MAX,
                            REJECT_LATENCY, before, first_free, list_window)

# Triggers are spaced as regions of one whole CCE each
REGION_BEATS = 7


def guard_bank(bench, carrier):
    # Keep at most one trigger per bank open, as the LLR buffer does
    bank = bench.next_bank[carrier]
    for lst in bench.lists:
        if lst.carrier == carrier and lst.bank == bank and not lst.done and not lst.flushed:
            bench.error(f"stimulus: trigger of carrier {carrier} on bank {bank} before the "
                        f"list-done of {lst.name()}")
            return


async def trigger(bench, carrier):
    guard_bank(bench, carrier)
    return await bench.trigger(carrier)


async def check_at(bench, carrier, cycle):
    """Trigger a region of the carrier so that its check falls on the given cycle."""
    at = (cycle - CHECK_DELAY) & MASK32
    if before(at, (bench.now + 2) & MASK32):
        raise AssertionError(f"check of carrier {carrier} at {cycle} can no longer be placed "
                             f"(now {bench.now})")
    while before((bench.now + 2) & MASK32, at):
        await bench.step()
    guard_bank(bench, carrier)
    return await bench.trigger(carrier, at=at)


def entries_of(bench, carrier):
    return [h for h in bench.release.handovers if h.carrier == carrier]


def commands_of(bench, carrier):
    return [r for r in bench.release_log if r["carrier"] == carrier and r["reject"]]


def expect_entry(bench, carrier, index, reason, count, release):
    """Compare one handed-over rejection entry of the model and its command at the ports."""
    label = f"rejection entry {index} of carrier {carrier}"
    handovers = entries_of(bench, carrier)
    commands = commands_of(bench, carrier)
    if index >= len(handovers) or index >= len(commands):
        bench.error(f"{label}: {len(handovers)} model hand-overs and {len(commands)} commands")
        return
    handover, command = handovers[index], commands[index]
    seen = (handover.entry.reason, handover.entry.count, handover.release)
    if seen != (reason, count, release):
        bench.error(f"{label}: model gives reason {seen[0]}, count {seen[1]}, release {seen[2]}, "
                    f"expected {reason}, {count}, {release}")
    if command["cycle"] != release or command["at"] != (release - OUT_PREP) & MASK32:
        bench.error(f"{label}: command for cycle {command['cycle']} taken at {command['at']}, "
                    f"expected cycle {release} taken at {(release - OUT_PREP) & MASK32}")
    if command["count"] != count:
        bench.error(f"{label}: {command['count']} rejections counted, expected {count}")
    bench.log(f"{label}: {reason}, count {handover.entry.count}, released on {command['cycle']}")


@cocotb.test()
async def test_reject_count_saturates(dut):
    """A waiting rejection record counts 255 further check rejections and no more"""
    bench = await start(dut, "saturate", 301, 60000)
    further = {1: 300, 2: 255, 3: 256}
    reasons = {1: "EMPTY", 2: "TOO_MANY", 3: "EMPTY"}
    early = dict(further)
    offset = {0: 6398, 1: 6400, 2: 6700, 3: 7000}

    # Empty table, oversized table and a broadcast candidate with no size
    bench.load_table(0, [cand(first_cce=0, al_code=2, size_mask=0b0011)])
    bench.load_table(1, [])
    bench.load_table(2, [cand(first_cce=i % 32, al_code=2, size_mask=0b1111)
                         for i in range(13)])
    bench.load_table(3, [cand(first_cce=0, al_code=2, size_mask=0b0000)])
    bench.set_cfg(3, mode=MODE_BCAST)
    for carrier, cycles in offset.items():
        bench.set_cfg(carrier, deadline_offset=cycles)
    await bench.settle_tables()
    await slot(bench, 0xC00)
    base = bench.slot_cycle
    deadline = {c: (base + cycles) & MASK32 for c, cycles in offset.items()}

    # Admit a list whose window covers carrier 1's deadline
    blocker = await trigger(bench, 0)
    await bench.run(REGION_BEATS - 2)

    bench.log("first rejection of each carrier, then further ones one region apart")
    lists = {c: [] for c in further}
    while any(early.values()):
        for carrier in further:
            if early[carrier]:
                lists[carrier].append(await trigger(bench, carrier))
                early[carrier] -= 1
                await bench.run(REGION_BEATS - 2)
        if len(lists[1]) % 50 == 0:
            bench.log(f"{sum(len(v) for v in lists.values())} check rejections so far")
    first_checks = {c: lists[c][0].check for c in further}
    if blocker.resolved != "admitted":
        bench.error(f"{blocker.name()} resolved {blocker.resolved}, expected admission")
        bench.finish()

    # Release cycles from the earliest cycle and the windows in the way
    windows = [list_window(deadline[0], len(blocker.attempts))]
    release = {c: first_free(windows, max(deadline[c], (first_checks[c] + REJECT_LATENCY)
                                          & MASK32)) for c in further}
    handover = {c: (release[c] - OUT_PREP) & MASK32 for c in further}
    bench.log(f"hand-overs expected at {handover}, releases on {release}")

    bench.log("last counted rejections just before each hand-over, new entries from it on")
    lists[1].append(await check_at(bench, 1, (handover[1] - REGION_BEATS) & MASK32))
    reopened = [await check_at(bench, 1, handover[1])]
    for k in (1, 2):
        reopened.append(await check_at(bench, 1, (handover[1] + k * REGION_BEATS) & MASK32))
    lists[2].append(await check_at(bench, 2, (handover[2] - 1) & MASK32))
    reopened.append(await check_at(bench, 2, (handover[2] + REGION_BEATS - 1) & MASK32))
    lists[3].append(await check_at(bench, 3, (handover[3] - 1) & MASK32))
    await bench.drain(4000)

    # Counts and cycles from the rules, against the model and the ports
    for carrier in further:
        counted = len(lists[carrier]) - 1
        if counted != further[carrier]:
            bench.error(f"carrier {carrier}: {counted} further rejections sent, "
                        f"expected {further[carrier]}")
        expect_entry(bench, carrier, 0, reasons[carrier], min(counted, REJECT_COUNT_MAX),
                     release[carrier])
    late = [(reopened[0].check + REJECT_LATENCY) & MASK32,
            (reopened[3].check + REJECT_LATENCY) & MASK32]
    expect_entry(bench, 1, 1, "LATE_TRIGGER", 2, late[0])
    expect_entry(bench, 2, 1, "LATE_TRIGGER", 0, late[1])
    for lst in reopened:
        if lst.resolved != "LATE_TRIGGER":
            bench.error(f"{lst.name()} resolved {lst.resolved}, expected LATE_TRIGGER")
    for carrier, count in ((1, 2), (2, 2), (3, 1)):
        if len(commands_of(bench, carrier)) != count:
            bench.error(f"carrier {carrier}: {len(commands_of(bench, carrier))} rejection "
                        f"records, expected {count}")
        bench.log(f"carrier {carrier}: {bench.reject_pulses[carrier]} rejection events for "
                  f"REJECT_COUNT[{carrier}]")
    bench.finish()


@cocotb.test()
async def test_deadline_without_pins(dut):
    """Lists rejected by their plans, whose predictions all missed with every set pinned"""
    bench = await start(dut, "unpinned", 302, 60000)

    # Four sets, each pinned twice, whose second loads wait for a long decode on each core
    pinning = []
    for first_cce in (0, 8):
        for al_code in (2, 3):
            for size in (0, 1):
                pinning.append(cand(first_cce=first_cce, al_code=al_code, size_mask=1 << size))
    bench.load_table(0, pinning)
    bench.set_cfg(0, sizes=[100, 140, 0, 0], deadline_offset=9000)

    # Sets that no list of carrier 0 uses, one attempt invalid
    bench.load_table(1, [cand(first_cce=0, al_code=1, size_mask=0b0011),
                         cand(first_cce=4, al_code=5, size_mask=0b0001),
                         cand(first_cce=8, al_code=4, size_mask=0b0001)])
    bench.set_cfg(1, sizes=[30, 50, 0, 0])
    bench.load_table(2, [cand(first_cce=16, al_code=0, size_mask=0b0110)])
    bench.set_cfg(2, mode=MODE_KNOWN, sizes=[0, 12, 40, 0])
    await bench.settle_tables()
    # Answer sets that are not stored after a full walk
    bench.pred_latency = lambda pinned: 6 if pinned else 100

    await slot(bench, 0xD00)
    base = bench.slot_cycle
    first = await trigger(bench, 0)
    await bench.run_until(lambda: first.resolved, 4000, "admission of the pinning list")
    bench.log(f"{first.name()} {first.resolved}, pins {bench.pins}")
    if first.resolved != "admitted" or not all(bench.pins):
        bench.error(f"scenario needs an admitted list pinning every cache entry, "
                    f"{first.resolved} with pins {bench.pins}")
        bench.finish()

    # Deadlines the checks meet and the plans miss behind the pinning list's decodes
    since = (bench.now - base) & MASK32
    bench.set_cfg(1, deadline_offset=since + 1300)
    bench.set_cfg(2, deadline_offset=since + 1400)
    await bench.run(2)
    missed = [await trigger(bench, 1)]
    await bench.run(REGION_BEATS - 2)
    missed.append(await trigger(bench, 2))
    await bench.run_until(lambda: all(lst.resolved for lst in missed), 4000,
                          "the plan rejections")
    for lst in missed:
        pins = [p["pinned"] for p in lst.predictions]
        bench.log(f"{lst.name()} {lst.resolved}, pinned flags {pins}, pins {bench.pins}")
        if lst.resolved != "DEADLINE" or len(pins) != len(lst.valid) or any(pins):
            bench.error(f"{lst.name()}: resolved {lst.resolved} with pinned flags {pins}, "
                        f"expected DEADLINE with {len(lst.valid)} unpinned predictions")
        if not before(lst.event, lst.lead):
            bench.error(f"{lst.name()} decided at {lst.event}, not before its lead {lst.lead}")

    taken = missed[1].predictions[0]["at"] if missed[1].predictions else None
    bench.log(f"{missed[1].name()} asked its first prediction at {taken}, "
              f"{missed[0].name()} was rejected at {missed[0].event}")
    if taken is None or before(taken, missed[0].event):
        bench.error(f"{missed[1].name()}: first prediction at {taken}, expected after the "
                    f"rejection of {missed[0].name()} at {missed[0].event}")

    bench.log("trigger of the first rejected list's carrier while its record waits")
    stray = await check_at(bench, 1, (missed[0].deadline - ADMIT_LEAD) & MASK32)
    await bench.drain(20000)
    if stray.resolved != "IN_FLIGHT":
        bench.error(f"{stray.name()} resolved {stray.resolved}, expected IN_FLIGHT")

    # Records on D, the waiting entry behind the kept first record
    for lst in missed:
        commands = [r for r in bench.release_log if r["list"] is lst]
        cycles = [r["cycle"] for r in commands]
        if cycles != [lst.deadline] or len(lst.done) != 1:
            bench.error(f"{lst.name()}: records for {cycles} and {len(lst.done)} list-done "
                        f"events, expected one record on {lst.deadline} and one list-done")
    expect_entry(bench, 1, 0, "IN_FLIGHT", 0, (missed[0].deadline + RECORD_BEATS) & MASK32)
    unpins = getattr(bench, "unpins", 0)
    if unpins:
        bench.error(f"{unpins} unpins, expected none from lists that pinned no set")
    bench.finish()


@cocotb.test()
async def test_deadline_far_ahead(dut):
    """A list due 2^24 + 5000 cycles after its slot start is admitted, and a flush clears it"""
    bench = await start(dut, "far", 303, 60000)
    offset = (1 << 24) + 5000
    bench.load_table(0, [cand(first_cce=0, al_code=2, size_mask=0b0011),
                         cand(first_cce=4, al_code=5, size_mask=0b0001)])
    bench.set_cfg(0, deadline_offset=offset)
    await bench.settle_tables()
    await slot(bench, 0xE00)

    # Decision, starts and list-done, with every record still 16.8 M cycles away
    far = await trigger(bench, 0)
    await bench.run_until(lambda: far.resolved, 4000, "the decision")
    bench.log(f"{far.name()} {far.resolved} at {far.event}, D = {far.deadline}")
    if far.resolved != "admitted":
        bench.error(f"{far.name()} resolved {far.resolved}, expected admission")
        bench.finish()
    if far.deadline != (bench.slot_cycle + offset) & MASK32:
        bench.error(f"{far.name()}: D {far.deadline}, expected the slot start plus {offset}")
    await bench.run_until(lambda: far.done and all(i.start is not None for i in far.items),
                          4000, "every start and the list-done")
    window = (far.deadline, (far.deadline + RECORD_BEATS * far.count) & MASK32)
    if bench.release.lists[0] != window or bench.release_log:
        bench.error(f"window {bench.release.lists[0]} and {len(bench.release_log)} release "
                    f"commands before the flush, expected {window} and none")
    await bench.run(40)
    await flush_and_check(bench)

    # Same carrier and deadline again, which needs the window and the in-flight state cleared
    again = await bench.trigger(0, bank=0)
    await bench.run_until(lambda: again.done and all(i.start is not None for i in again.items),
                          4000, "the second list's starts and list-done")
    if again.resolved != "admitted" or again.deadline != far.deadline:
        bench.error(f"{again.name()} resolved {again.resolved} for D {again.deadline}, "
                    f"expected admission for {far.deadline}")
    await bench.run(40)
    await flush_and_check(bench)
    bench.finish()


async def flush_and_check(bench):
    """Flush, then expect no list, window, record or list-done left."""
    await bench.flush()
    await bench.run(400)
    held = int(bench.dut.dut.u_release.held_q.value)
    flags = bench.get("sched_regs_in_flight")
    if held or flags:
        bench.error(f"after the flush: windows held {held:#x}, sched_regs_in_flight {flags:#x}, "
                    f"expected none")
    if bench.release_log or bench.get("sched_out_release_valid"):
        bench.error("release command after the flush")
    bench.log("flush cleared the list and its window")
