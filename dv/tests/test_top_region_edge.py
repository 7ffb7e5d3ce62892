"""tk_top regions around a slot start"""

import dataclasses
import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (ACTIVE, CCE_BEATS, CTRL, MODE_OFF, PLAN_LEAD, RECORD_BEATS, STATUS_REG,
                    SYMBOLS, THRESHOLD_OFF, Candidate, Expected, Planner, Settings, TopEnv,
                    blocks_region, carrier_base, check_sent, expect_list, input_error_count,
                    make_block, place_dci, reject_release, rejection, saturate, start_env)
from test_top_slot_edge import active_settings
from tkmodel import timing
from tkmodel.records import STATUS_NAME

SYMBOL_CYCLES = 30
SLOT_CYCLES = SYMBOLS * SYMBOL_CYCLES
CARRIER = 2

# A copy at a slot start is made in the cycle after the strobe, it governs ENABLE for beats
# from the cycle after the copy, and the effective window can follow one cycle later.
COPY_DELAY = 1
ENABLE_DELAY = 1
WINDOW_DELAY = 2


def deadline_after(settings, trigger):
    """DEADLINE of a list whose trigger comes trigger cycles after its slot start."""
    return Planner().admit(trigger + PLAN_LEAD, settings, slack=60)


def view(region):
    return {c: saturate(v) for c, v in region.items()}


def releases(records, deadline, label):
    return [Expected(r, deadline + RECORD_BEATS * j, f"{label} record {j}")
            for j, r in enumerate(records)]


def names(records):
    return " ".join(STATUS_NAME[r.status] for r in records)


def two_tables(rng, noise):
    """An old and a new table over four CCEs, each with a block that only it detects."""
    old = Settings(deadline=0, sizes=[24, 40, 0, 0], rntis=rng.sample(range(1, 1 << 16), 8),
                   base=CARRIER, list_log=2,
                   candidates=[Candidate(0, 1, 0b0011), Candidate(2, 1, 0b0001)])
    new = Settings(deadline=0, sizes=[32, 0, 0, 0], rntis=rng.sample(range(1, 1 << 16), 8),
                   base=CARRIER, list_log=1, threshold=0x7FF,
                   candidates=[Candidate(0, 1, 0b0001), Candidate(2, 1, 0b0001)])
    region, old_sent = blocks_region(rng, noise, old, [(0, (0, 1, 1, 3))], range(4))
    payload, llrs = make_block(rng, noise, new.sizes[0], new.rntis[5], 2)
    place_dci(region, 2, llrs)
    new_sent = [(1, 0, payload, 5)]

    # Check that each table finds its own block
    check_sent(old, expect_list(old, view(region), CARRIER, 0, "old table"), old_sent,
               "old table")
    check_sent(new, expect_list(new, view(region), CARRIER, 0, "new table"), new_sent,
               "new table")
    return old, new, region


async def region_at_strobe(dut, offset, seed):
    """Region whose first beat is offset cycles from the strobe of a slot start with a swap due."""
    label = f"first beat {offset:+d}"
    env, rng, noise = await start_env(dut, seed, SYMBOL_CYCLES, 20000, label)
    old, new, region = two_tables(rng, noise)
    length = CCE_BEATS * len(region)
    old.deadline = deadline_after(old, SLOT_CYCLES + offset + length)
    new.deadline = deadline_after(new, offset + length) + 40
    dut._log.info("%s: old DEADLINE %d, new DEADLINE %d", label, old.deadline, new.deadline)

    # Commit the old table, then the new one for the next slot start
    slot0 = await env.commit(CARRIER, old)
    await env.program(CARRIER, new)
    await env.write_ok(CTRL, 1 << (4 + CARRIER))

    # Send the region around the strobe and read CTRL before its expansion can end
    strobe = slot0.cycle + SLOT_CYCLES
    start = len(env.records)
    first = await env.send_at(env.region_frame(CARRIER, region), strobe + offset)
    commit = (await env.read_ok(CTRL)) >> (4 + CARRIER) & 1
    threshold = await env.read_ok(carrier_base(CARRIER) + ACTIVE + THRESHOLD_OFF)
    read = env.cycle
    trigger = env.llr_lasts[-1][0]
    slot1 = env.timebase.slots[-1]
    dut._log.info("%s: region on cycles %d to %d, slot start on cycle %d, CTRL read by %d",
                  label, first, trigger, slot1.cycle, read)
    assert slot1.cycle == strobe and first == strobe + offset, "region placed off the strobe"

    # Blind expansion walks 48 candidates, so the hold lasts at least that long past the check
    assert read < trigger + timing.TRIGGER_CHECK + 48, "CTRL read after the hold could end"
    await env.note_slot(slot1)

    # Check the hold: a region of the slot before holds the swap, one of the new slot does not
    held = offset < 0
    env.check(commit == held, f"{label}: CTRL.COMMIT[{CARRIER}] {commit} after the trigger, "
              f"want {int(held)}")
    want = old.threshold if held else new.threshold
    env.check(threshold == want, f"{label}: active THRESHOLD {threshold:#x} after the trigger, "
              f"want {want:#x}")

    # Wait for the copy and compare the active settings
    for _ in range(100):
        if not (await env.read_ok(CTRL)) >> (4 + CARRIER) & 1:
            break
    await active_settings(env, CARRIER, new, f"{label}: after the swap")

    # Check the records of the table and slot that the region belongs to
    table, slot = (old, slot0) if held else (new, slot1)
    records = expect_list(table, view(region), CARRIER, slot.count, label)
    dut._log.info("%s: %s table, TIMESTAMP %#x, model %s", label, "old" if held else "new",
                  slot.count, names(records))
    expected = releases(records, slot.cycle + table.deadline, label)
    await env.check_stream(start, expected, expected[-1].release - env.cycle + 400, label)
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def first_beat_before_strobe(dut):
    """First beat one cycle before a slot start: the slot before, the swap held."""
    await region_at_strobe(dut, -1, 2231)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def first_beat_on_strobe(dut):
    """First beat on the strobe cycle: the new slot and the new table."""
    await region_at_strobe(dut, 0, 2232)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def first_beat_after_strobe(dut):
    """First beat one cycle after the strobe: the new slot and the new table."""
    await region_at_strobe(dut, 1, 2233)


async def region_at_first_strobe(dut, offset, seed):
    """Region whose first beat is offset cycles from the first slot start after reset."""
    label = f"first beat {offset:+d} from the first slot start"
    env = TopEnv(dut, symbol_cycles=SYMBOL_CYCLES, seed=seed)
    rng = random.Random(seed)
    noise = np.random.default_rng(seed)
    await env.reset()
    env.start_watchdog(8000, label)
    settings, _, region = two_tables(rng, noise)
    settings.deadline = deadline_after(settings, offset + CCE_BEATS * len(region))

    # Enable the carrier before the timebase runs, so that the copy follows the write
    await env.program(CARRIER, settings)
    await env.write_ok(CTRL, 1 << (4 + CARRIER))
    await ClockCycles(dut.clk, 2)
    mode = await env.read_ok(carrier_base(CARRIER) + ACTIVE + MODE_OFF)
    env.check(mode == settings.words()[MODE_OFF], f"{label}: active MODE {mode:#x}")

    # Start the timebase so that its first strobe falls offset cycles before the first beat
    begin = env.cycle + 12
    start = len(env.records)
    sender = cocotb.start_soon(env.send_at(env.region_frame(CARRIER, region), begin))
    await env.wait_until(begin - offset - 1)
    env.timebase.start()
    first = await sender
    trigger = env.llr_lasts[-1][0]
    slot = env.timebase.slots[0]
    dut._log.info("%s: region on cycles %d to %d, first slot start on cycle %d", label, first,
                  trigger, slot.cycle)
    assert first - slot.cycle == offset, "region placed off the first strobe"
    await env.note_slot(slot)

    # Check a NO_SLOT rejection before the slot start, the slot's records from it on
    if offset < 0:
        expected = [Expected(rejection(CARRIER, "NO_SLOT", 0, settings.list_log),
                             reject_release(trigger), f"{label} rejection")]
    else:
        records = expect_list(settings, view(region), CARRIER, slot.count, label)
        dut._log.info("%s: model %s", label, names(records))
        expected = releases(records, slot.cycle + settings.deadline, label)
    await env.check_stream(start, expected, expected[-1].release - env.cycle + 400, label)
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def first_beat_before_first_strobe(dut):
    """First beat one cycle before the first slot start: rejected NO_SLOT."""
    await region_at_first_strobe(dut, -1, 2234)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def first_beat_on_first_strobe(dut):
    """First beat on the first slot start's strobe: the region belongs to that slot."""
    await region_at_first_strobe(dut, 0, 2235)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def first_beat_after_first_strobe(dut):
    """First beat one cycle after the first slot start's strobe: that slot."""
    await region_at_first_strobe(dut, 1, 2236)


async def disable_in_write(env, owner, label):
    """Disable carrier 0 at the slot start whose strobe meets its region's first beat.

    Returns the record count before the region, the slot start and the input errors.
    """
    dut = env.dut
    slot0 = await env.commit(0, owner)
    await env.program(0, dataclasses.replace(owner, enable=0))
    await env.write_ok(CTRL, 1 << 4)

    # Send a region whose first beat falls on the strobe
    strobe = slot0.cycle + SLOT_CYCLES
    region = env.noise_region(range(2))
    start = len(env.records)
    first = await env.send_at(env.region_frame(0, region), strobe)
    slot1 = env.timebase.slots[-1]
    assert slot1.cycle == strobe == first, "region placed off the strobe"
    await env.note_slot(slot1)

    # Count the beats from the cycle after the copy as a disabled carrier's
    copy = strobe + COPY_DELAY
    errors = CCE_BEATS * len(region) - (copy + ENABLE_DELAY - first)
    seen = await env.read_ok(input_error_count(0))
    dut._log.info("%s: region from cycle %d, copy on %d, INPUT_ERROR_COUNT[0] %d", label,
                  first, copy, seen)
    env.check(seen == errors, f"{label}: INPUT_ERROR_COUNT[0] {seen}, want {errors}")

    # Check that the swap was taken and nothing was triggered
    ctrl = await env.read_ok(CTRL)
    status = await env.read_ok(STATUS_REG)
    env.check(not ctrl >> 4 & 1, f"{label}: CTRL {ctrl:#x} keeps COMMIT[0]")
    env.check(not status >> 4 & 1 and not status >> 8 & 1,
              f"{label}: STATUS {status:#x}, carrier 0 in flight or write bank flipped")
    return start, slot1, errors


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def disabled_quarter_taken(dut):
    """A carrier disabled with its bank in WRITE gives its quarter to another carrier."""
    label = "quarter taken over"
    env, rng, noise = await start_env(dut, 2237, SYMBOL_CYCLES, 20000, label)
    rntis = rng.sample(range(1, 1 << 16), 8)
    owner = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, list_log=1,
                     candidates=[Candidate(0, 0, 0b0001)])
    owner.deadline = deadline_after(owner, 200)
    mover = Settings(deadline=0, sizes=[20, 36, 0, 0], rntis=rntis, base=0, list_log=2,
                     candidates=[Candidate(0, 0, 0b0001), Candidate(2, 1, 0b0011)])
    region, sent = blocks_region(rng, noise, mover, [(0, (0, 0, 0, 2)), (1, (2, 1, 1, 6))],
                                 range(4))
    mover.deadline = deadline_after(mover, 200)
    start, _, errors = await disable_in_write(env, owner, label)

    # Enable carrier 1 on quarter 0 at a later slot start and decode two of its regions
    slot = await env.commit(1, mover)
    env.check(len(env.records) == start, f"{label}: a record left for the abandoned region")
    records = []
    for n in range(2):
        records += await env.decode_slot(1, mover, region, slot, f"carrier 1 region {n}", sent)
        if n == 0:
            slot = await env.wait_slot()
    await ClockCycles(dut.clk, 100)
    env.check(len(env.records) == start + len(records),
              f"{label}: {len(env.records) - start} records, want {len(records)}")

    # Check that no beat of carrier 1 was counted and carrier 0's count stayed
    seen = [await env.read_ok(input_error_count(c)) for c in (0, 1)]
    dut._log.info("%s: INPUT_ERROR_COUNT[0..1] %s", label, seen)
    env.check(seen == [errors, 0], f"{label}: INPUT_ERROR_COUNT[0..1] {seen}, "
              f"want {[errors, 0]}")
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def disabled_carrier_enabled_again(dut):
    """A carrier disabled with its bank in WRITE starts a new region once enabled again."""
    label = "enabled again"
    env, rng, noise = await start_env(dut, 2238, SYMBOL_CYCLES, 20000, label)
    owner = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rng.sample(range(1, 1 << 16), 8),
                     list_log=1, candidates=[Candidate(0, 0, 0b0001), Candidate(1, 0, 0b0001),
                                             Candidate(2, 0, 0b0001)])
    owner.deadline = deadline_after(owner, 200)

    # The new region writes CCEs 2 and 3 only, so CCEs 0 and 1 must read as incomplete
    region, sent = blocks_region(rng, noise, owner, [(2, (2, 0, 0, 4))], range(2, 4))
    start, disabled, errors = await disable_in_write(env, owner, label)
    slot = await env.commit(0, owner)
    env.check(len(env.records) == start, f"{label}: a record left for the abandoned region")
    env.check(slot.count != disabled.count, f"{label}: no slot start between disable and enable")
    records = await env.decode_slot(0, owner, region, slot, label, sent)
    await ClockCycles(dut.clk, 100)
    env.check(len(env.records) == start + len(records),
              f"{label}: {len(env.records) - start} records, want {len(records)}")
    seen = await env.read_ok(input_error_count(0))
    env.check(seen == errors, f"{label}: INPUT_ERROR_COUNT[0] {seen}, want {errors}")
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def enabled_at_slot_start(dut):
    """Carriers enabled at a slot start with their first beat 3, 2, 1 and 0 cycles after it."""
    env, rng, noise = await start_env(dut, 2239, SYMBOL_CYCLES, 30000, "enabled at a slot start")
    rntis = rng.sample(range(1, 1 << 16), 8)
    for carrier, delay in enumerate((3, 2, 1, 0)):
        label = f"carrier {carrier} from strobe {delay:+d}"
        settings = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=carrier,
                            list_log=1, candidates=[Candidate(0, 0, 0b0001),
                                                    Candidate(2, 1, 0b0001)])
        region, sent = blocks_region(rng, noise, settings, [(0, (0, 0, 0, 1)),
                                                            (1, (2, 1, 0, 4))], range(4))
        settings.deadline = deadline_after(settings, delay + CCE_BEATS * len(region))

        # Commit the enabled settings for the next slot start at least a few cycles away
        await env.program(carrier, settings)
        await env.write_ok(CTRL, 1 << (4 + carrier))
        strobe = env.timebase.slots[-1].cycle + SLOT_CYCLES
        if strobe < env.cycle + 8:
            strobe += SLOT_CYCLES

        # Send the region delay cycles after the strobe
        start = len(env.records)
        first = await env.send_at(env.region_frame(carrier, region), strobe + delay)
        slot = env.timebase.slots[-1]
        assert slot.cycle == strobe, "region placed off the strobe"
        await env.note_slot(slot)

        # Count the beats before the window follows the copy
        taken = strobe + COPY_DELAY + WINDOW_DELAY
        lost = max(0, taken - first)
        complete = set(region) - ({0} if lost else set())
        records = expect_list(settings, view(region), carrier, slot.count, label, complete)
        if not lost:
            check_sent(settings, records, sent, label)
        dut._log.info("%s: first beat on cycle %d, %d beats lost, model %s", label, first, lost,
                      names(records))
        expected = releases(records, slot.cycle + settings.deadline, label)
        await env.check_stream(start, expected, expected[-1].release - env.cycle + 400, label)
        seen = await env.read_ok(input_error_count(carrier))
        env.check(seen == lost, f"{label}: INPUT_ERROR_COUNT[{carrier}] {seen}, want {lost}")
    env.assert_clean()
