"""tk_top two carriers sharing the dispatch"""

import random

import numpy as np

import cocotb

from tk_env import (CCE_BEATS, DECODE_COUNT, PLAN_LEAD, Candidate, Expected, Planner, Settings,
                    TopEnv, blocks_region, check_sent, expand, expect_list, list_work, saturate)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def dispatch_two_carriers(dut):
    """A second carrier's new sets during the first carrier's dispatch delay nothing."""
    env = TopEnv(dut, symbol_cycles=20, seed=41)
    rng = random.Random(41)
    noise = np.random.default_rng(41)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "two-carrier dispatch")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Carrier 0: five (K, E) sets at levels 16 down to 1, one set used twice
    first = Settings(deadline=0, sizes=[39, 64, 20, 12], rntis=rntis,
                     candidates=[Candidate(0, 4, 0b0001), Candidate(16, 3, 0b0010),
                                 Candidate(24, 2, 0b0100), Candidate(28, 1, 0b1000),
                                 Candidate(30, 0, 0b1000), Candidate(8, 3, 0b0010, 0x0F)])
    region0, sent0 = blocks_region(rng, noise, first,
                                   [(0, (0, 4, 0, 2)), (1, (16, 3, 1, 1)), (2, (24, 2, 2, 5)),
                                    (3, (28, 1, 3, 7))], range(32))

    # Carrier 1: six short attempts on six sets that carrier 0 does not use
    second = Settings(deadline=0, sizes=[16, 20, 28, 40], rntis=rntis, base=1,
                      candidates=[Candidate(0, 0, 0b1111), Candidate(2, 1, 0b0011),
                                  Candidate(5, 0, 0b0001, 0x00)])
    region1, sent1 = blocks_region(rng, noise, second, [(0, (0, 0, 1, 3)), (1, (2, 1, 0, 4))],
                                   range(6))
    keys0 = {(c, al) for c, al, _ in list_work(first)}
    keys1 = {(c, al) for c, al, _ in list_work(second)}
    assert len(keys0) >= 4 and len(keys1 - keys0) >= 4, "lists share too many sets"

    # Deadlines with the second list planned behind the first
    start0, start1 = 100, 100 + 32 * CCE_BEATS + 1200
    planner = Planner()
    deadline0 = planner.admit(start0 + 32 * CCE_BEATS + PLAN_LEAD, first, slack=150)
    deadline1 = planner.admit(start1 + 6 * CCE_BEATS + PLAN_LEAD, second, slack=150)
    first.deadline, second.deadline = deadline0, deadline1
    dut._log.info("DEADLINE %d and %d, %d and %d attempts", deadline0, deadline1,
                  len(expand(first)), len(expand(second)))

    slot = await env.commit_stretched({0: first, 1: second}, 1000)
    expected = []
    for carrier, settings, region, sent in ((0, first, region0, sent0),
                                            (1, second, region1, sent1)):
        records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier,
                              slot.count, f"carrier {carrier}")
        check_sent(settings, records, sent, f"carrier {carrier}")
        deadline = slot.cycle + settings.deadline
        expected += [Expected(r, deadline + 5 * j, f"carrier {carrier} record {j}")
                     for j, r in enumerate(records)]

    # Write carrier 1's region once carrier 0's attempts are running
    start = len(env.records)
    await env.wait_until(slot.cycle + start0)
    trigger0 = await env.write_region(0, region0)
    await env.wait_until(slot.cycle + start1)
    decoded = await env.read_ok(DECODE_COUNT)
    trigger1 = await env.write_region(1, region1)
    dut._log.info("triggers on cycles %d and %d, %d attempts decoded before the second",
                  trigger0, trigger1, decoded)
    assert trigger0 <= slot.cycle + start0 + 32 * CCE_BEATS + 20, "carrier 0's region sent late"
    assert trigger1 <= slot.cycle + start1 + 6 * CCE_BEATS + 20, "carrier 1's region sent late"
    env.check(decoded < len(list_work(first)),
              f"carrier 0 finished all {decoded} attempts before carrier 1 triggered")

    await env.check_stream(start, expected, slot.cycle + deadline1 - env.cycle + 600,
                           "both lists")
    decoded = await env.read_ok(DECODE_COUNT)
    want = len(list_work(first)) + len(list_work(second))
    env.check(decoded == want, f"DECODE_COUNT {decoded}, want {want}")
    env.assert_clean()
