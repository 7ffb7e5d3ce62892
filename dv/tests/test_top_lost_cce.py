"""tk_top lost and partial CCEs"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (CCE_BEATS, IRQ_INPUT_ERROR, IRQ_OVERRUN, IRQ_REJECT, IRQ_STATUS,
                    RECORD_BEATS, STATUS_REG, Candidate, Expected, Settings, TopEnv, Trigger,
                    blocks_region, cce_beats, check_sent, describe, expect_list,
                    input_error_count, overrun_count, predict, reject_count, rejection,
                    saturate)
from tkmodel import timing
from tkmodel.records import REASON, STATUS, STATUS_NAME

CARRIER = 1
OVERRUN_CCE = 5
BAD_TAG_CCE = 12
REPEATED_CCE = 9
OUTSIDE = 32

# One candidate per CCE under test, one AL 2 candidate over the overrun CCE, one control
CANDIDATES = [Candidate(OVERRUN_CCE, 0, 0b0001), Candidate(BAD_TAG_CCE, 0, 0b0001),
              Candidate(REPEATED_CCE, 0, 0b0001), Candidate(REPEATED_CCE + 1, 0, 0b0001),
              Candidate(OVERRUN_CCE - 1, 1, 0b0001), Candidate(20, 0, 0b0001)]
LOST = (0, 1, 2, 4)


def stray_rejection(settings, region, trigger, stray, deadline, slot):
    """Model record of the stray trigger rejected IN_FLIGHT behind the running list."""
    check = timing.TRIGGER_CHECK
    listed = Trigger(CARRIER, settings, region, trigger + check, "slot A list", deadline=deadline)
    rejected = Trigger(CARRIER, settings, {0: region[0]}, stray + check, "slot A stray",
                       deadline=deadline)
    outcome = predict([listed, rejected])
    assert [o.reason for o in outcome] == ["admitted", "IN_FLIGHT"], f"model: {outcome}"
    want = rejection(CARRIER, "IN_FLIGHT", slot.count, settings.list_log, outcome[1].count)
    return Expected(want, outcome[1].release, "slot A rejection")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def lost_cces(dut):
    """CCEs lost to an overrun, a bad tag and a partial rewrite give INCOMPLETE, not old data."""
    env = TopEnv(dut, symbol_cycles=100, seed=91)
    rng = random.Random(91)
    noise = np.random.default_rng(91)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "lost CCEs")
    rntis = rng.sample(range(1, 1 << 16), 8)
    settings = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, list_log=2,
                        candidates=CANDIDATES)
    settings.deadline = env.deadline_for(settings)

    # Blocks in both regions: the old one on every CCE under test, the new one on two
    old, old_sent = blocks_region(rng, noise, settings,
                                  [(0, (OVERRUN_CCE, 0, 0, 1)), (1, (BAD_TAG_CCE, 0, 0, 2)),
                                   (2, (REPEATED_CCE, 0, 0, 3)), (3, (REPEATED_CCE + 1, 0, 0, 4)),
                                   (5, (20, 0, 0, 5))], range(32))
    new, new_sent = blocks_region(rng, noise, settings,
                                  [(2, (REPEATED_CCE, 0, 0, 6)), (3, (REPEATED_CCE + 1, 0, 0, 7)),
                                   (5, (20, 0, 0, 0))], range(32))
    old_view = {c: saturate(v) for c, v in old.items()}
    new_view = {c: saturate(v) for c, v in new.items()}

    # Check that a bank without complete flags would detect on every lost CCE
    stale = dict(new_view)
    stale[OVERRUN_CCE], stale[BAD_TAG_CCE] = old_view[OVERRUN_CCE], old_view[BAD_TAG_CCE]
    unflagged = expect_list(settings, stale, CARRIER, 0, "without flags")
    for j in (0, 1, 2):
        assert unflagged[j].status == STATUS["DETECTED"], (
            f"attempt {j} would not detect without flags: {describe(unflagged[j])}")
    complete = set(range(32)) - {OVERRUN_CCE, BAD_TAG_CCE, REPEATED_CCE}

    # Slot A: the old region decodes from bank 0
    slot_a = await env.commit(CARRIER, settings)
    records_a = expect_list(settings, old_view, CARRIER, slot_a.count, "slot A")
    check_sent(settings, records_a, old_sent, "slot A")
    dut._log.info("slot A model: %s", " ".join(STATUS_NAME[r.status] for r in records_a))
    start = len(env.records)
    trigger_a = await env.write_region(CARRIER, old)
    deadline_a = slot_a.cycle + settings.deadline
    dut._log.info("slot A trigger on cycle %d, D = %d", trigger_a, deadline_a)

    # A one-CCE region into bank 1 is rejected in flight and hands bank 0 back
    stray = await env.write_region(CARRIER, {0: new[0]})
    assert env.timebase.latched_at(stray) is slot_a, "the stray trigger fell in another slot"

    # The new region's first CCE meets bank 0 in search and is dropped
    beats = cce_beats(CARRIER, OVERRUN_CCE, new[OVERRUN_CCE])
    for cce in range(32):
        if cce == OVERRUN_CCE:
            continue
        tag = cce + OUTSIDE if cce == BAD_TAG_CCE else cce
        beats += cce_beats(CARRIER, tag, new[cce])
    beats += cce_beats(CARRIER, REPEATED_CCE, new[REPEATED_CCE], range(3))
    beats += cce_beats(CARRIER, REPEATED_CCE + 1, new[REPEATED_CCE + 1])
    first = await env.send_at(env.beats_frame(beats), env.cycle + 4, pause_after=CCE_BEATS)
    dut._log.info("overrun CCE %d sent on cycles %d to %d", OVERRUN_CCE, first,
                  first + CCE_BEATS - 1)
    await ClockCycles(dut.clk, 4)
    overruns = await env.read_ok(overrun_count(CARRIER))
    env.check(overruns == CCE_BEATS, f"OVERRUN_COUNT {overruns} after the dropped CCE")

    # Check slot A's records and the rejection, then wait for a fresh slot
    expected = [Expected(r, deadline_a + RECORD_BEATS * j, f"slot A record {j}")
                for j, r in enumerate(records_a)]
    expected.append(stray_rejection(settings, old, trigger_a, stray, deadline_a, slot_a))
    await env.check_stream(start, expected, deadline_a - env.cycle + 600, "slot A")
    slot_b = await env.wait_slot()

    # Slot B: the rest of the region, with a bad tag and a repeated partial CCE
    records_b = expect_list(settings, new_view, CARRIER, slot_b.count, "slot B",
                            complete=complete)
    for j in LOST:
        assert records_b[j].reason == REASON["INCOMPLETE"], describe(records_b[j])
    check_sent(settings, records_b, [s for s in new_sent if s[0] != 2], "slot B")
    dut._log.info("slot B model: %s", " ".join(STATUS_NAME[r.status] for r in records_b))
    start = len(env.records)
    lasts = len(env.llr_lasts)
    env.llr.pause = False
    await env.llr.wait()
    await ClockCycles(dut.clk, 4)
    assert len(env.llr_lasts) == lasts + 1, "slot B region's last beat was not seen"
    trigger_b = env.llr_lasts[-1][0]
    deadline_b = slot_b.cycle + settings.deadline
    dut._log.info("slot B trigger on cycle %d, D = %d", trigger_b, deadline_b)
    expected = [Expected(r, deadline_b + RECORD_BEATS * j, f"slot B record {j}")
                for j, r in enumerate(records_b)]
    await env.check_stream(start, expected, deadline_b - env.cycle + 600, "slot B")

    # Seven bad-tag beats and one cut CCE are input errors, seven beats overruns
    errors = await env.read_ok(input_error_count(CARRIER))
    overruns = await env.read_ok(overrun_count(CARRIER))
    rejects = await env.read_ok(reject_count(CARRIER))
    irq = await env.read_ok(IRQ_STATUS)
    status = await env.read_ok(STATUS_REG)
    dut._log.info("INPUT_ERROR_COUNT %d, OVERRUN_COUNT %d, REJECT_COUNT %d, IRQ_STATUS %#x",
                  errors, overruns, rejects, irq)
    env.check(errors == CCE_BEATS + 1, f"INPUT_ERROR_COUNT {errors}, want {CCE_BEATS + 1}")
    env.check(overruns == CCE_BEATS, f"OVERRUN_COUNT {overruns}, want {CCE_BEATS}")
    env.check(rejects == 1, f"REJECT_COUNT {rejects}, want 1")
    want = IRQ_INPUT_ERROR | IRQ_OVERRUN | IRQ_REJECT
    env.check(irq & want == want, f"IRQ_STATUS {irq:#x}, want {want:#x} set")
    env.check(not status >> (4 + CARRIER) & 1, f"STATUS {status:#x}: list still in flight")
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def cce_split_by_overrun(dut):
    """A CCE whose first beats meet the bank in search keeps its flag clear after its seventh."""
    env = TopEnv(dut, symbol_cycles=100, seed=94)
    rng = random.Random(94)
    noise = np.random.default_rng(94)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "CCE split by an overrun")
    rntis = rng.sample(range(1, 1 << 16), 8)
    split, dropped = 6, 3
    settings = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, list_log=2,
                        candidates=[Candidate(0, 1, 0b0001), Candidate(4, 1, 0b0001),
                                    Candidate(split, 0, 0b0001), Candidate(split - 1, 1, 0b0001),
                                    Candidate(12, 2, 0b0001), Candidate(20, 0, 0b0001)])
    settings.deadline = env.deadline_for(settings)
    old, old_sent = blocks_region(rng, noise, settings, [(2, (split, 0, 0, 1)),
                                                         (5, (20, 0, 0, 2))], range(32))
    new, new_sent = blocks_region(rng, noise, settings, [(2, (split, 0, 0, 3)),
                                                         (5, (20, 0, 0, 4))], range(32))
    new_view = {c: saturate(v) for c, v in new.items()}

    # Slot A decodes from bank 0, and a one-CCE region into bank 1 is rejected in flight
    slot_a = await env.commit(CARRIER, settings)
    records_a = expect_list(settings, {c: saturate(v) for c, v in old.items()}, CARRIER,
                            slot_a.count, "slot A")
    check_sent(settings, records_a, old_sent, "slot A")
    start = len(env.records)
    trigger_a = await env.write_region(CARRIER, old)
    deadline_a = slot_a.cycle + settings.deadline
    dut._log.info("slot A trigger on cycle %d, D = %d", trigger_a, deadline_a)
    stray = await env.write_region(CARRIER, {0: new[0]})
    assert env.timebase.latched_at(stray) is slot_a, "the stray trigger fell in another slot"

    # The split CCE's first beats meet bank 0 in search and are dropped
    beats = cce_beats(CARRIER, split, new[split])
    for cce in range(32):
        if cce != split:
            beats += cce_beats(CARRIER, cce, new[cce])
    first = await env.send_at(env.beats_frame(beats), env.cycle + 4, pause_after=dropped)
    await ClockCycles(dut.clk, 4)
    overruns = await env.read_ok(overrun_count(CARRIER))
    dut._log.info("first %d beats of CCE %d sent from cycle %d", dropped, split, first)
    assert overruns == dropped, f"OVERRUN_COUNT {overruns}: the bank was free before the beats"

    # Check slot A, then write the split CCE's last beats and the rest in slot B
    expected = [Expected(r, deadline_a + RECORD_BEATS * j, f"slot A record {j}")
                for j, r in enumerate(records_a)]
    expected.append(stray_rejection(settings, old, trigger_a, stray, deadline_a, slot_a))
    await env.check_stream(start, expected, deadline_a - env.cycle + 600, "slot A")
    slot_b = await env.wait_slot()
    records_b = expect_list(settings, new_view, CARRIER, slot_b.count, "slot B",
                            complete=set(range(32)) - {split})
    for j in (2, 3):
        assert records_b[j].reason == REASON["INCOMPLETE"], describe(records_b[j])
    check_sent(settings, records_b, [s for s in new_sent if s[0] != 2], "slot B")
    dut._log.info("slot B model: %s", " ".join(STATUS_NAME[r.status] for r in records_b))
    start = len(env.records)
    env.llr.pause = False
    await env.llr.wait()
    await ClockCycles(dut.clk, 4)
    trigger_b = env.llr_lasts[-1][0]
    deadline_b = slot_b.cycle + settings.deadline
    dut._log.info("slot B trigger on cycle %d, D = %d", trigger_b, deadline_b)
    expected = [Expected(r, deadline_b + RECORD_BEATS * j, f"slot B record {j}")
                for j, r in enumerate(records_b)]
    await env.check_stream(start, expected, deadline_b - env.cycle + 600, "slot B")

    errors = await env.read_ok(input_error_count(CARRIER))
    overruns = await env.read_ok(overrun_count(CARRIER))
    env.check(errors == 0, f"INPUT_ERROR_COUNT {errors}, want 0")
    env.check(overruns == dropped, f"OVERRUN_COUNT {overruns}, want {dropped}")
    env.assert_clean()
