"""tk_top rejected and invalid lists"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (IRQ_INPUT_ERROR, IRQ_LATE, IRQ_REJECT, IRQ_STATUS, LATE_COUNT, STATUS_REG,
                    Candidate, Expected, Settings, TopEnv, commit_small_slot, expect_list,
                    input_error_count, overrun_count, reject_release, rejection, reject_count,
                    small_slot, start_env)
from tkmodel.timing import ADMIT_LEAD, REJECT_LATENCY, TRIGGER_CHECK


async def normal_slot(env, carrier, rng, noise, label, keep=None):
    """Commit a short list, or keep the active one, and check that it decodes."""
    settings, region, sent = small_slot(rng, noise, rntis=keep.rntis if keep else None)
    settings.deadline = env.deadline_for(settings)
    if keep is None:
        slot = await env.commit(carrier, settings)
    else:
        assert settings.words() == keep.words()
        slot = await env.wait_slot()
    await env.decode_slot(carrier, settings, region, slot, label, sent)
    env.assert_clean()
    return settings


async def counters_clean(env, carrier):
    for address, what in ((overrun_count(carrier), "OVERRUN_COUNT"),
                          (input_error_count(carrier), "INPUT_ERROR_COUNT")):
        value = await env.read_ok(address)
        env.check(value == 0, f"{what}[{carrier}] is {value}")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def empty_and_invalid(dut):
    """An empty table and an all-invalid list free their banks: two later slots decode."""
    env, rng, noise = await start_env(dut, 21, 100, 30000, "empty and invalid lists")
    carrier = 1

    dut._log.info("empty candidate table")
    settings = Settings(deadline=1000, sizes=[20, 0, 0, 0], rntis=list(range(1, 9)),
                        candidates=[Candidate(0, 0, 0b0001, valid=0)])
    slot = await env.commit(carrier, settings)
    region = env.noise_region(range(32))
    start = len(env.records)
    trigger = await env.write_region(carrier, region)
    deadline = slot.cycle + settings.deadline
    dut._log.info("trigger on cycle %d, D = %d", trigger, deadline)
    want = rejection(carrier, "EMPTY", slot.count, settings.list_log)
    await env.wait_records(start + 1, deadline - env.cycle + 200, "EMPTY rejection")
    env.compare(env.records[start:], [Expected(want, deadline, "EMPTY rejection")])
    value = await env.read_ok(reject_count(carrier))
    env.check(value == 1, f"REJECT_COUNT[{carrier}] {value}, want 1")
    value = await env.read_ok(IRQ_STATUS)
    env.check(value & IRQ_REJECT, f"IRQ_STATUS {value:#x} lacks REJECT")
    env.assert_clean()

    dut._log.info("list of invalid attempts only")
    settings = Settings(deadline=1000, sizes=[100, 0, 20, 150], rntis=list(range(1, 9)),
                        candidates=[Candidate(0, 0, 0b0001), Candidate(1, 0, 0b0010),
                                    Candidate(2, 5, 0b0100), Candidate(31, 1, 0b0100),
                                    Candidate(3, 0, 0b1000)])
    slot = await env.commit(carrier, settings)
    await env.decode_slot(carrier, settings, env.noise_region(range(32)), slot, "all invalid")
    env.assert_clean()

    # Both banks have now been used once by a list without a decode
    kept = await normal_slot(env, carrier, rng, noise, "normal slot 1")
    await normal_slot(env, carrier, rng, noise, "normal slot 2", keep=kept)
    await counters_clean(env, carrier)
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def late_trigger(dut):
    """A region checked after D - ADMIT_LEAD is rejected LATE_TRIGGER; the next slot decodes."""
    env, rng, noise = await start_env(dut, 22, 250, 30000, "late trigger")
    carrier = 3

    settings, region, _, slot = await commit_small_slot(env, carrier, rng, noise)
    deadline = slot.cycle + settings.deadline
    beats = 7 * len(region)
    assert settings.deadline < 14 * env.timebase.symbol_cycles - 200, "slot too short"
    await ClockCycles(dut.clk, deadline - 20 - beats - env.cycle)
    start = len(env.records)
    trigger = await env.write_region(carrier, region)
    dut._log.info("trigger on cycle %d, D = %d", trigger, deadline)
    assert trigger + TRIGGER_CHECK >= deadline - ADMIT_LEAD
    assert env.timebase.latched_at(trigger) is slot
    want = rejection(carrier, "LATE_TRIGGER", slot.count, settings.list_log)
    release = reject_release(trigger, deadline)
    dut._log.info("model: check on cycle %d, record on %d", trigger + TRIGGER_CHECK, release)
    await env.wait_records(start + 1, 400, "LATE_TRIGGER rejection")
    env.compare(env.records[start:], [Expected(want, release, "LATE_TRIGGER rejection")])
    env.assert_clean()

    await normal_slot(env, carrier, rng, noise, "slot after the late trigger", keep=settings)
    await counters_clean(env, carrier)
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def trigger_before_slot(dut):
    """A region before the first slot start, one across it, then a slot decodes."""
    env = TopEnv(dut, symbol_cycles=100, seed=23)
    rng = random.Random(23)
    noise = np.random.default_rng(23)
    await env.reset()
    env.start_watchdog(20000, "trigger before the first slot start")
    carrier = 0

    # Before the first slot start a commit takes effect at once, so the region
    # triggers a list that is rejected NO_SLOT with a record REJECT_LATENCY after its check.
    settings, region, sent = small_slot(rng, noise)
    settings.deadline = env.deadline_for(settings)
    await env.program(carrier, settings)
    await env.write_ok(0x0004, 1 << (4 + carrier))
    await ClockCycles(dut.clk, 4)
    start = len(env.records)
    trigger = await env.write_region(carrier, {0: region[0]})
    want = rejection(carrier, "NO_SLOT", 0, settings.list_log)
    await env.wait_records(start + 1, 400, "NO_SLOT rejection")
    env.compare(env.records[start:], [Expected(want, reject_release(trigger),
                                               "NO_SLOT rejection")])
    await counters_clean(env, carrier)
    value = await env.read_ok(reject_count(carrier))
    env.check(value == 1, f"REJECT_COUNT[{carrier}] {value}, want 1")
    value = await env.read_ok(IRQ_STATUS)
    env.check(value & IRQ_REJECT and not value & IRQ_INPUT_ERROR,
              f"IRQ_STATUS {value:#x}, want REJECT without INPUT_ERROR")
    value = await env.read_ok(STATUS_REG)
    env.check(not value & 4, f"STATUS {value:#x} shows a slot start")
    env.assert_clean()

    # Start the first slot ten beats into a region: the region keeps the slot of its first beat
    start = len(env.records)
    begin = env.cycle + 10
    frame = env.region_frame(carrier, {c: region[c] for c in range(4)})
    sender = cocotb.start_soon(env.send_at(frame, begin))
    await env.wait_until(begin + 8)
    env.timebase.start()
    first = await sender
    trigger = env.llr_lasts[-1][0]
    strobe = env.timebase.slots[0].cycle
    dut._log.info("region on cycles %d to %d, first slot start on cycle %d", first, trigger,
                  strobe)
    assert first < strobe < trigger, "the region does not span the first slot start"
    await env.wait_records(start + 1, 400, "NO_SLOT rejection across the slot start")
    env.compare(env.records[start:], [Expected(want, reject_release(trigger),
                                               "rejection across the slot start")])
    value = await env.read_ok(reject_count(carrier))
    env.check(value == 2, f"REJECT_COUNT[{carrier}] {value}, want 2")
    env.assert_clean()

    slot = await env.wait_slot()
    await env.decode_slot(carrier, settings, region, slot, "first whole slot", sent)
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def trigger_in_flight(dut):
    """A trigger while the list waits on a stalled sink is rejected IN_FLIGHT."""
    env, rng, noise = await start_env(dut, 24, 250, 30000, "trigger in flight")
    carrier = 2

    settings, region, sent, slot = await commit_small_slot(env, carrier, rng, noise)
    view = {c: np.clip(v, -31, 31) for c, v in region.items()}
    records = expect_list(settings, view, carrier, slot.count, "first list")
    deadline = slot.cycle + settings.deadline

    env.sink.pause = True
    start = len(env.records)
    trigger = await env.write_region(carrier, region)
    dut._log.info("first trigger on cycle %d, D = %d", trigger, deadline)
    await ClockCycles(dut.clk, deadline - 100 - env.cycle)
    second = await env.write_region(carrier, {5: region[5]})
    dut._log.info("second trigger on cycle %d", second)
    assert second + TRIGGER_CHECK + REJECT_LATENCY <= deadline
    assert env.timebase.latched_at(second) is slot

    # The rejection takes the first gap after the list's window
    gap = deadline + 5 * len(records)
    await ClockCycles(dut.clk, gap + 100 - env.cycle)
    env.check(env.bit(dut.res_tvalid) == 1, "res_tvalid low while records wait")
    env.sink.pause = False
    expected = [Expected(r, deadline + 5 * j, f"first list record {j}")
                for j, r in enumerate(records)]
    expected.append(Expected(rejection(carrier, "IN_FLIGHT", slot.count, settings.list_log),
                             gap, "IN_FLIGHT rejection"))
    await env.wait_records(start + len(expected), 400, "held records")
    seen = env.records[start:]
    env.check(seen[0].presented == deadline,
              f"first record presented on cycle {seen[0].presented}, release {deadline}")
    for j in range(1, len(seen)):
        env.check(seen[j].presented == seen[j - 1].finished + 1,
                  f"held record {j} presented on cycle {seen[j].presented}, stream free on "
                  f"{seen[j - 1].finished + 1}")
    for item in expected:
        item.release, item.release_max = None, None
    env.compare(seen, expected)

    late = await env.read_ok(LATE_COUNT)
    env.check(late == len(expected), f"LATE_COUNT {late}, want {len(expected)}")
    status = await env.read_ok(STATUS_REG)
    env.check(status & 2, f"STATUS {status:#x} without LATE")
    irq = await env.read_ok(IRQ_STATUS)
    env.check(irq & IRQ_LATE, f"IRQ_STATUS {irq:#x} without LATE")
    value = await env.read_ok(reject_count(carrier))
    env.check(value == 1, f"REJECT_COUNT[{carrier}] {value}, want 1")
    env.assert_clean()

    await normal_slot(env, carrier, rng, noise, "slot after the rejection", keep=settings)
    await counters_clean(env, carrier)
    env.assert_clean()
