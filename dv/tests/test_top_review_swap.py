"""tk_top table swap during a list"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (ACTIVE, CCE_BEATS, CTRL, PLAN_LEAD, STATUS_REG, Candidate, Expected,
                    Planner, Settings, TopEnv, blocks_region, carrier_base, check_sent,
                    expect_list, rnti_offset, saturate)
from tkmodel.records import STATUS


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def table_swap_during_list(dut):
    """RNTIs and threshold swapped at a slot start while a list runs: the list keeps its own."""
    env = TopEnv(dut, seed=42)
    rng = random.Random(42)
    noise = np.random.default_rng(42)
    await env.reset()
    env.start_watchdog(60000, "table swap during a list")
    carrier = 2

    rntis = rng.sample(range(1, 1 << 16), 8)
    old = Settings(deadline=0, sizes=[140, 31, 60, 40], rntis=rntis,
                   candidates=[Candidate(0, 4, 0b0001), Candidate(16, 3, 0b0010),
                               Candidate(24, 2, 0b0100), Candidate(28, 2, 0b1000)])
    region, sent = blocks_region(rng, noise, old,
                                 [(0, (0, 4, 0, 6)), (1, (16, 3, 1, 3)), (2, (24, 2, 2, 0)),
                                  (3, (28, 2, 3, 1))], range(32),
                                 snr_db=3.0, scale=4.0, clip=128)
    view = {c: saturate(v) for c, v in region.items()}

    # Screen about half of the detections with the old threshold
    trial = expect_list(old, view, carrier, 0, "old settings")
    check_sent(old, trial, sent, "old settings")
    metrics = sorted(r.metric for r in trial if r.status == STATUS["DETECTED"])
    assert len(set(metrics)) >= 2, f"metrics {metrics} cannot be split by a threshold"
    old.threshold = metrics[len(metrics) // 2] - 1
    planner = Planner()
    old.deadline = planner.admit(100 + 32 * CCE_BEATS + PLAN_LEAD, old, slack=300)

    # Size the slot so that the next slot start falls while the list still decodes
    env.timebase.symbol_cycles = (old.deadline - 600) // 14
    slot_cycles = 14 * env.timebase.symbol_cycles
    assert slot_cycles > 100 + 32 * CCE_BEATS + PLAN_LEAD, "the slot ends before the list starts"
    env.timebase.start()

    # New table: the same RNTIs rotated by three places, nothing screened
    new = Settings(**{**old.__dict__, "rntis": rntis[3:] + rntis[:3], "threshold": 0xFFFF})
    dut._log.info("old threshold %d of metrics %s, DEADLINE %d", old.threshold, metrics,
                  old.deadline)

    slot = await env.commit(carrier, old)
    records = expect_list(old, view, carrier, slot.count, "first list")
    screened = sum(r.status == STATUS["SCREENED"] for r in records)
    assert screened and screened < len(sent), "the old threshold screens all or nothing"
    start = len(env.records)
    await env.wait_until(slot.cycle + 100)
    trigger = await env.write_region(carrier, region)
    deadline = slot.cycle + old.deadline
    dut._log.info("trigger on cycle %d, D = %d", trigger, deadline)

    # Commit the new table, due at the next slot start
    await env.program(carrier, new)
    await env.write_ok(CTRL, 1 << (4 + carrier))
    swap = await env.wait_slot()
    await ClockCycles(dut.clk, 4)
    active = await env.read_ok(carrier_base(carrier) + ACTIVE + rnti_offset(0))
    status = await env.read_ok(STATUS_REG)
    dut._log.info("swap at cycle %d, active RNTI[0] %#x, STATUS %#x", swap.cycle, active,
                  status)
    env.check(active & 0xFFFF == new.rntis[0], f"active RNTI[0] {active:#x} after the swap")
    env.check(status >> (4 + carrier) & 1, f"STATUS {status:#x}: list no longer in flight")
    env.check(swap.cycle < deadline - 500, "swap came after the list's decoding")

    expected = [Expected(r, deadline + 5 * j, f"first list record {j}")
                for j, r in enumerate(records)]
    await env.check_stream(start, expected, deadline - env.cycle + 400, "first list")
    env.assert_clean()

    # The next list decodes under the new table
    while True:
        slot = await env.wait_slot()
        if slot.cycle > deadline + 5 * len(records) + 50:
            break
    records = expect_list(new, view, carrier, slot.count, "second list")
    detected = [r for r in records if r.status == STATUS["DETECTED"]]
    assert len(detected) == len(sent), "the new table should detect every block"
    start = len(env.records)
    await env.wait_until(slot.cycle + 100)
    trigger = await env.write_region(carrier, region)
    deadline = slot.cycle + new.deadline
    expected = [Expected(r, deadline + 5 * j, f"second list record {j}")
                for j, r in enumerate(records)]
    await env.check_stream(start, expected, deadline - env.cycle + 400, "second list")
    env.assert_clean()
