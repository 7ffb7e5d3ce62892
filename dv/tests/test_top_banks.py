"""tk_top bank ownership"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (CCE_BEATS, DECODE_COUNT, DETECT_COUNT, IRQ_DETECTION, IRQ_INPUT_ERROR,
                    IRQ_LATE, IRQ_LIST_DONE, IRQ_OVERRUN, IRQ_REJECT, IRQ_STATUS, LATE_COUNT,
                    RECORD_BEATS, RECORD_COUNT, STATUS_REG, Candidate, Expected, Settings,
                    TopEnv, blocks_region, check_overwrite_visible, check_sent, expect_list,
                    input_error_count, list_work, overrun_count, plan_span, reject_count,
                    rejection, saturate)
from tkmodel import timing
from tkmodel.records import STATUS, STATUS_NAME

CARRIER = 1
SYMBOL_CYCLES = 50
TRIGGER_LEAD = 400
PLAN_CYCLES = 64
CHECK_CYCLES = 40

# Eight attempts at N = 512, all with K = 36, so every decode takes the same time
CANDIDATES = [Candidate(0, 3, 0b0001), Candidate(8, 2, 0b0010), Candidate(12, 2, 0b0001),
              Candidate(0, 4, 0b0100), Candidate(16, 2, 0b0001), Candidate(20, 2, 0b0010),
              Candidate(24, 2, 0b0100), Candidate(28, 2, 0b0001)]
SIZES = [12, 8, 4, 0]
LATE = range(4, 8)
EARLY_BLOCKS = ((0, (0, 3, 0, 1)), (1, (8, 2, 1, 2)))
LATE_BLOCKS = ((4, (16, 2, 0, 3)), (5, (20, 2, 1, 4)), (6, (24, 2, 2, 5)), (7, (28, 2, 0, 6)))


async def bank_state(env, what, bank, in_flight):
    status = await env.read_ok(STATUS_REG)
    env.check(status >> (8 + CARRIER) & 1 == bank,
              f"{what}: STATUS {status:#x}, write bank {status >> (8 + CARRIER) & 1}, want {bank}")
    env.check(status >> (4 + CARRIER) & 1 == in_flight,
              f"{what}: STATUS {status:#x}, list in flight {status >> (4 + CARRIER) & 1}, "
              f"want {in_flight}")


async def expect_counts(env, what, want):
    for address, name, value in want:
        seen = await env.read_ok(address)
        env.check(seen == value, f"{what}: {name} {seen}, want {value}")


async def expect_irq(env, what, present, absent):
    value = await env.read_ok(IRQ_STATUS)
    env.check(value & present == present and not value & absent,
              f"{what}: IRQ_STATUS {value:#x}, want {present:#x} set and {absent:#x} clear")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def search_bank_overrun(dut):
    """A region for the bank still in search is dropped while the late attempts read it."""
    env = TopEnv(dut, symbol_cycles=SYMBOL_CYCLES, seed=81)
    rng = random.Random(81)
    noise = np.random.default_rng(81)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "search bank overrun")
    rntis = rng.sample(range(1, 1 << 16), 8)

    settings = Settings(deadline=0, sizes=SIZES, rntis=rntis, candidates=CANDIDATES)
    work = list_work(settings)
    decode = work[0][0]
    assert len(work) == len(CANDIDATES), work
    assert all(c == decode and n == 512 for c, _, n in work), work
    settings.deadline = plan_span(settings, TRIGGER_LEAD) + 200

    # Draw the four regions, each with its own blocks
    first, first_sent = blocks_region(rng, noise, settings, EARLY_BLOCKS + LATE_BLOCKS, range(32))
    second, _ = blocks_region(rng, noise, settings, EARLY_BLOCKS + LATE_BLOCKS, range(32))
    third, _ = blocks_region(rng, noise, settings, LATE_BLOCKS, range(32))
    fourth, fourth_sent = blocks_region(rng, noise, settings, EARLY_BLOCKS + LATE_BLOCKS,
                                        range(32))
    check_overwrite_visible(settings, first, third, LATE, "slot 3 region")
    check_overwrite_visible(settings, first, second, LATE, "slot 2 region")
    dut._log.info("%d attempts of %d cycles, DEADLINE %d, late attempts %s", len(work), decode,
                  settings.deadline, list(LATE))

    # Slot 1 list on bank 0
    slot1 = await env.commit(CARRIER, settings)
    records1 = expect_list(settings, {c: saturate(v) for c, v in first.items()}, CARRIER,
                           slot1.count, "slot 1")
    check_sent(settings, records1, first_sent, "slot 1")
    dut._log.info("slot 1 model: %s", " ".join(STATUS_NAME[r.status] for r in records1))
    start = len(env.records)
    trigger1 = await env.write_region(CARRIER, first)
    deadline1 = slot1.cycle + settings.deadline
    dut._log.info("slot 1 trigger on cycle %d, D = %d", trigger1, deadline1)
    assert trigger1 + PLAN_CYCLES <= slot1.cycle + TRIGGER_LEAD, "slot 1 region sent late"
    await ClockCycles(dut.clk, CHECK_CYCLES)
    await bank_state(env, "after slot 1", bank=1, in_flight=1)
    env.assert_clean()

    # Slot 2 on bank 1, rejected in flight, frees bank 1 at once
    slot2 = await env.wait_slot()
    trigger2 = await env.write_region(CARRIER, second)
    deadline2 = slot2.cycle + settings.deadline
    dut._log.info("slot 2 trigger on cycle %d, D = %d", trigger2, deadline2)
    assert deadline2 >= deadline1 + RECORD_BEATS * len(records1)
    await ClockCycles(dut.clk, CHECK_CYCLES)
    await bank_state(env, "after slot 2", bank=0, in_flight=1)
    await expect_counts(env, "after slot 2", [
        (overrun_count(CARRIER), "OVERRUN_COUNT", 0),
        (input_error_count(CARRIER), "INPUT_ERROR_COUNT", 0)])
    await expect_irq(env, "after slot 2", 0, IRQ_OVERRUN | IRQ_INPUT_ERROR)
    env.assert_clean()

    # Slot 3 meets bank 0 in search, so every beat is dropped
    slot3 = await env.wait_slot()
    beats = len(env.llr_beats)
    trigger3 = await env.write_region(CARRIER, third)
    dropped = len(env.llr_beats) - beats
    dut._log.info("slot 3 region of %d beats ended on cycle %d", dropped, trigger3)
    assert dropped == CCE_BEATS * len(third)

    # Check that every late attempt had yet to read its CCEs. With equal decode
    # lengths the attempts alternate between the cores, and attempt j fills its
    # channel buffer only after attempt j - 2 has started on the same core.
    for j in LATE:
        earliest = trigger1 + (j // 2 - 1) * (decode + timing.TURNAROUND)
        assert trigger3 < earliest, (
            f"slot 3 region ended on cycle {trigger3}, attempt {j} may read from {earliest}")
    await ClockCycles(dut.clk, CHECK_CYCLES)
    await bank_state(env, "after slot 3", bank=0, in_flight=1)
    await expect_counts(env, "after slot 3", [
        (overrun_count(CARRIER), "OVERRUN_COUNT", dropped),
        (input_error_count(CARRIER), "INPUT_ERROR_COUNT", 0)])
    await expect_irq(env, "after slot 3", IRQ_OVERRUN, IRQ_INPUT_ERROR)
    env.assert_clean()

    # Check slot 1's records and the rejection
    expected = [Expected(r, deadline1 + RECORD_BEATS * j, f"slot 1 record {j}")
                for j, r in enumerate(records1)]
    expected.append(Expected(rejection(CARRIER, "IN_FLIGHT", slot2.count, settings.list_log),
                             deadline2, "slot 2 rejection"))
    await env.check_stream(start, expected, deadline2 - env.cycle + 400, "slots 1 to 3")
    await bank_state(env, "after slot 1's records", bank=0, in_flight=0)
    await expect_counts(env, "after the rejection", [
        (reject_count(CARRIER), "REJECT_COUNT", 1),
        (overrun_count(CARRIER), "OVERRUN_COUNT", dropped)])
    await expect_irq(env, "after the rejection", IRQ_REJECT | IRQ_OVERRUN, IRQ_INPUT_ERROR)
    env.assert_clean()

    # Slot 4 is written into bank 0 again and decodes
    slot4 = await env.wait_slot()
    records4 = expect_list(settings, {c: saturate(v) for c, v in fourth.items()}, CARRIER,
                           slot4.count, "slot 4")
    check_sent(settings, records4, fourth_sent, "slot 4")
    dut._log.info("slot 4 model: %s", " ".join(STATUS_NAME[r.status] for r in records4))
    start = len(env.records)
    trigger4 = await env.write_region(CARRIER, fourth)
    deadline4 = slot4.cycle + settings.deadline
    dut._log.info("slot 4 trigger on cycle %d, D = %d", trigger4, deadline4)
    assert trigger4 + PLAN_CYCLES <= slot4.cycle + TRIGGER_LEAD, "slot 4 region sent late"
    await ClockCycles(dut.clk, CHECK_CYCLES)
    await bank_state(env, "after slot 4", bank=1, in_flight=1)

    # Slot 5 needs bank 1, which slot 2's rejection freed
    slot5 = await env.wait_slot()
    trigger5 = await env.write_region(CARRIER, env.noise_region(range(32)))
    deadline5 = slot5.cycle + settings.deadline
    dut._log.info("slot 5 trigger on cycle %d, D = %d", trigger5, deadline5)
    assert deadline5 >= deadline4 + RECORD_BEATS * len(records4)
    await ClockCycles(dut.clk, CHECK_CYCLES)
    await bank_state(env, "after slot 5", bank=0, in_flight=1)
    await expect_counts(env, "after slot 5", [(overrun_count(CARRIER), "OVERRUN_COUNT", dropped)])

    # Check slot 4's records and the second rejection
    expected = [Expected(r, deadline4 + RECORD_BEATS * j, f"slot 4 record {j}")
                for j, r in enumerate(records4)]
    expected.append(Expected(rejection(CARRIER, "IN_FLIGHT", slot5.count, settings.list_log),
                             deadline5, "slot 5 rejection"))
    await env.check_stream(start, expected, deadline5 - env.cycle + 400, "slots 4 and 5")
    await bank_state(env, "after the last records", bank=0, in_flight=0)

    # Check the counters and interrupt bits of the whole run
    records = records1 + records4
    detected = sum(r.status == STATUS["DETECTED"] for r in records)
    await expect_counts(env, "at the end", [
        (RECORD_COUNT, "RECORD_COUNT", len(records) + 2),
        (DECODE_COUNT, "DECODE_COUNT", sum(r.predicted != 0 for r in records)),
        (DETECT_COUNT, "DETECT_COUNT", detected), (LATE_COUNT, "LATE_COUNT", 0),
        (reject_count(CARRIER), "REJECT_COUNT", 2),
        (overrun_count(CARRIER), "OVERRUN_COUNT", dropped)])
    await expect_counts(env, "at the end", [
        (counter(c), f"{name}[{c}]", 0) for c in range(4)
        for counter, name in ((overrun_count, "OVERRUN_COUNT"), (reject_count, "REJECT_COUNT"),
                              (input_error_count, "INPUT_ERROR_COUNT")) if c != CARRIER
    ] + [(input_error_count(CARRIER), "INPUT_ERROR_COUNT", 0)])
    await expect_irq(env, "at the end",
                     IRQ_LIST_DONE | IRQ_REJECT | IRQ_OVERRUN | (IRQ_DETECTION if detected else 0),
                     IRQ_INPUT_ERROR | IRQ_LATE)
    env.assert_clean()
