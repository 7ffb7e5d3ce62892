"""tk_top window moves while a list reads its bank"""

import random

import numpy as np

import cocotb
from cocotbext.axi import AxiResp

from tk_env import (ACTIVE, CCE_BEATS, CTRL, MODE_OFF, PLAN_LEAD, RECORD_BEATS, SYMBOLS,
                    WINDOW_OFF, Candidate, Expected, Planner, Probe, Settings, TopEnv,
                    blocks_region, carrier_base, check_overwrite_visible, check_sent, expand,
                    expect_list, saturate)
from tkmodel.records import STATUS_NAME

SYMBOL_CYCLES = 50
SLOT_CYCLES = SYMBOLS * SYMBOL_CYCLES
REGION_AT = 250
LATE = (4, 5)


def window_word(base, count):
    return base & 3 | (count & 7) << 2


async def refused(env, address, value, what):
    """A write that must get SLVERR and leave the register as it was."""
    before = await env.read_ok(address)
    resp = await env.write(address, value)
    after = await env.read_ok(address)
    env.dut._log.info("%s: write %#x to 0x%04x gets %s", what, value, address, resp)
    env.check(resp == AxiResp.SLVERR, f"{what}: write got {resp}, want SLVERR")
    env.check(after == before, f"{what}: register went from {before:#x} to {after:#x}")


async def window_is(env, carrier, copy, base, count, what):
    value = await env.read_ok(carrier_base(carrier) + copy + WINDOW_OFF)
    env.check(value == window_word(base, count),
              f"{what}: WINDOW of carrier {carrier} reads {value:#x}, want "
              f"{window_word(base, count):#x}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def window_move_during_list(dut):
    """Quarters move between carriers while carrier 0's list still reads quarter 0."""
    env = TopEnv(dut, symbol_cycles=SYMBOL_CYCLES, seed=92)
    rng = random.Random(92)
    noise = np.random.default_rng(92)
    await env.reset()
    probe = Probe(env)
    env.timebase.start()
    env.start_watchdog(60000, "window move")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Carrier 0: six decodes at N = 512 in quarter 0, the last two read late
    first = Settings(deadline=0, sizes=[12, 8, 4, 0], rntis=rntis, base=0,
                     candidates=[Candidate(0, 3, 0b0001), Candidate(8, 2, 0b0010),
                                 Candidate(12, 2, 0b0001), Candidate(16, 2, 0b0001),
                                 Candidate(20, 2, 0b0010), Candidate(24, 2, 0b0100)])
    region0, sent0 = blocks_region(rng, noise, first,
                                   [(0, (0, 3, 0, 1)), (1, (8, 2, 1, 2)), (4, (20, 2, 1, 4)),
                                    (5, (24, 2, 2, 5))], range(32))

    # Carrier 1: a short list in quarter 1, to move to quarter 0
    second = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=1, list_log=1,
                      candidates=[Candidate(0, 0, 0b0001), Candidate(1, 0, 0b0001),
                                  Candidate(2, 1, 0b0001)])
    region1, sent1 = blocks_region(rng, noise, second, [(0, (0, 0, 0, 3)), (2, (2, 1, 0, 6))],
                                   range(32))
    region2, sent2 = blocks_region(rng, noise, second, [(1, (1, 0, 0, 7)), (2, (2, 1, 0, 0))],
                                   range(32))
    check_overwrite_visible(first, region0, region1, LATE, "carrier 1 region")

    # Deadlines with carrier 1's list two slots later, behind carrier 0's
    region_end = REGION_AT + 32 * CCE_BEATS
    planner = Planner()
    first.deadline = planner.admit(region_end + PLAN_LEAD, first, slack=200)
    second.deadline = planner.admit(2 * SLOT_CYCLES + region_end + PLAN_LEAD, second,
                                    slack=200) - 2 * SLOT_CYCLES
    dut._log.info("DEADLINE %d and %d", first.deadline, second.deadline)
    slot0 = await env.commit_many({0: first, 1: second})

    # Refused while carrier 0 holds quarter 0 in both copies
    base1 = carrier_base(1)
    await refused(env, base1 + WINDOW_OFF, window_word(0, 1), "carrier 1 onto quarter 0")
    await refused(env, base1 + WINDOW_OFF, window_word(0, 2), "carrier 1 over quarters 0 and 1")
    base2 = carrier_base(2)
    await env.write_ok(base2 + WINDOW_OFF, window_word(1, 1))
    await refused(env, base2 + MODE_OFF, 1, "carrier 2 enabled on quarter 1")

    # Carrier 0's list starts reading quarter 0 of bank 0
    records0 = expect_list(first, {c: saturate(v) for c, v in region0.items()}, 0, slot0.count,
                           "carrier 0")
    check_sent(first, records0, sent0, "carrier 0")
    dut._log.info("carrier 0 model: %s", " ".join(STATUS_NAME[r.status] for r in records0))
    start = len(env.records)
    await env.wait_until(slot0.cycle + REGION_AT)
    trigger0 = await env.write_region(0, region0)
    deadline0 = slot0.cycle + first.deadline
    dut._log.info("carrier 0 trigger on cycle %d, D = %d", trigger0, deadline0)

    # Move carrier 0 to quarter 2 at the next slot start
    await env.write_ok(carrier_base(0) + WINDOW_OFF, window_word(2, 1))
    await refused(env, base1 + WINDOW_OFF, window_word(2, 1),
                  "carrier 1 onto carrier 0's shadow quarter")
    await env.write_ok(CTRL, 1 << 4)
    slot1 = await env.wait_slot()
    env.check(slot1.cycle == slot0.cycle + SLOT_CYCLES, "carrier 0's window write missed slot 1")
    await window_is(env, 0, ACTIVE, 2, 1, "after slot 1")
    await refused(env, base1 + WINDOW_OFF, window_word(2, 2),
                  "carrier 1 onto carrier 0's active quarter")

    # Move carrier 1 into quarter 0 at the slot start after
    await env.write_ok(base1 + WINDOW_OFF, window_word(0, 1))
    await env.write_ok(CTRL, 1 << 5)
    slot2 = await env.wait_slot()
    await window_is(env, 1, ACTIVE, 0, 1, "after slot 2")
    await window_is(env, 1, 0, 0, 1, "after slot 2")

    # Carrier 1's region must stay in quarter 1 while quarter 0 is searched
    records1 = expect_list(second, {c: saturate(v) for c, v in region1.items()}, 1,
                           slot2.count, "carrier 1")
    check_sent(second, records1, sent1, "carrier 1")
    await env.wait_until(slot2.cycle + REGION_AT)
    trigger1 = await env.write_region(1, region1)
    deadline1 = slot2.cycle + second.deadline
    dut._log.info("carrier 1 trigger on cycle %d, D = %d", trigger1, deadline1)
    expected = [Expected(r, deadline0 + RECORD_BEATS * j, f"carrier 0 record {j}")
                for j, r in enumerate(records0)]
    expected += [Expected(r, deadline1 + RECORD_BEATS * j, f"carrier 1 record {j}")
                 for j, r in enumerate(records1)]
    await env.check_stream(start, expected, max(deadline0, deadline1) - env.cycle + 600,
                           "both lists")

    # Check where the lists read: carrier 0 in quarter 0 after carrier 1's region
    reads = probe.reads_between(trigger0, env.cycle)
    places = sorted({(bank, quarter) for _, bank, quarter, _ in reads})
    late = [r for r in reads if r[1:3] == (0, 0) and r[0] > trigger1]
    dut._log.info("soft-bit reads in bank and quarter %s, %d of quarter 0 after cycle %d",
                  places, len(late), trigger1)
    env.check(places == [(0, 0), (0, 1)], f"lists read bank and quarter {places}, want "
              "(0, 0) for carrier 0 and (0, 1) for carrier 1")
    env.check(late, "carrier 0 read nothing after carrier 1's region, so the case did not occur")

    # Carrier 1's next region takes quarter 0 of bank 1 once both lists are done
    slot3 = await env.wait_slot()
    records2 = expect_list(second, {c: saturate(v) for c, v in region2.items()}, 1,
                           slot3.count, "carrier 1 in quarter 0")
    check_sent(second, records2, sent2, "carrier 1 in quarter 0")
    start = len(env.records)
    await env.wait_until(slot3.cycle + REGION_AT)
    trigger2 = await env.write_region(1, region2)
    deadline2 = slot3.cycle + second.deadline
    expected = [Expected(r, deadline2 + RECORD_BEATS * j, f"carrier 1 quarter 0 record {j}")
                for j, r in enumerate(records2)]
    await env.check_stream(start, expected, deadline2 - env.cycle + 600, "carrier 1 moved")
    places = sorted({(bank, quarter) for _, bank, quarter, _ in
                     probe.reads_between(trigger2, env.cycle)})
    dut._log.info("moved list read bank and quarter %s", places)
    env.check(places == [(1, 0)], f"moved list read bank and quarter {places}, want (1, 0)")
    env.check(len(expand(second)) == len(records2), "record count")
    env.assert_clean()
