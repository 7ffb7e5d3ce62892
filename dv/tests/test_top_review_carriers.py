"""tk_top four carriers at once"""

import random

import numpy as np

import cocotb

from tk_env import (CCE_BEATS, MODE_KNOWN, PLAN_LEAD, Candidate, Planner, Settings, TopEnv,
                    blocks_region, expand)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def four_carriers(dut):
    """Four carriers in four windows, triggered together, released out of trigger order."""
    env = TopEnv(dut, symbol_cycles=20, seed=63)
    rng = random.Random(63)
    noise = np.random.default_rng(63)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "four carriers")
    rntis = rng.sample(range(1, 1 << 16), 8)

    lists = [
        Settings(deadline=0, sizes=[20, 40, 12, 0], rntis=rntis, base=0,
                 candidates=[Candidate(0, 2, 0b0001), Candidate(4, 1, 0b0010),
                             Candidate(6, 0, 0b0100), Candidate(7, 0, 0b0001, 0x00)]),
        Settings(deadline=0, sizes=[30, 12, 0, 0], rntis=rntis, base=1, list_log=2,
                 candidates=[Candidate(0, 3, 0b0001), Candidate(0, 0, 0b0010)]),
        Settings(deadline=0, sizes=[16, 24, 0, 0], rntis=rntis, base=2, list_log=1,
                 candidates=[Candidate(0, 1, 0b0011), Candidate(2, 2, 0b0001),
                             Candidate(6, 1, 0b0001, 0x00)]),
        Settings(deadline=0, sizes=[44, 20, 0, 0], rntis=rntis, base=3, mode=MODE_KNOWN,
                 candidates=[Candidate(0, 2, 0b0011, 0xC0), Candidate(4, 2, 0b0001)]),
    ]
    blocks = [[(0, (0, 2, 0, 0)), (1, (4, 1, 1, 1)), (2, (6, 0, 2, 2))],
              [(0, (0, 3, 0, 3))],
              [(0, (0, 1, 1, 4)), (1, (2, 2, 0, 5))],
              [(0, (0, 2, 0, 6))]]

    # Carrier 0 plans first but releases last, so its results wait while the others leave
    offsets = [100 + 60 * c for c in range(4)]
    regions = [blocks_region(rng, noise, s, blocks[c], range(8)) for c, s in enumerate(lists)]
    for attempt in range(2):
        planner = Planner()
        for carrier, settings in enumerate(lists):
            earliest = latest if attempt and not carrier else None
            settings.deadline = planner.admit(offsets[carrier] + 8 * CCE_BEATS + PLAN_LEAD,
                                              settings, slack=100, earliest=earliest)
        latest = max(s.deadline + 5 * len(expand(s)) for s in lists[1:]) + 20
    runs = []
    for carrier, settings in enumerate(lists):
        region, sent = regions[carrier]
        runs.append((carrier, settings, region, sent, offsets[carrier]))
        dut._log.info("carrier %d: %d attempts, D offset %d", carrier, len(expand(settings)),
                      settings.deadline)
    assert lists[0].deadline > max(s.deadline for s in lists[1:]), "windows not interleaved"
    await env.run_lists(runs, "four carriers")
    env.assert_clean()
