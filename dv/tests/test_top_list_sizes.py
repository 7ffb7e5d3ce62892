"""tk_top list sizes"""

import dataclasses
import random

import numpy as np

import cocotb

from tk_env import Candidate, Settings, TopEnv, blocks_region, plan_deadlines

CANDIDATES = [Candidate(0, 0, 0b0001), Candidate(1, 1, 0b0011), Candidate(4, 2, 0b0010),
              Candidate(3, 0, 0b0001, 0x00)]


def noisy_region(rng, noise, settings):
    """Blocks near the decoding threshold, so the list size can change the outcome."""
    return blocks_region(rng, noise, settings,
                         [(0, (0, 0, 0, 1)), (1, (1, 1, 1, 6)), (2, (4, 2, 1, 3))], range(8),
                         snr_db=0.5, scale=3.0)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def list_sizes(dut):
    """L = 1, 2, 4 and 8 on one carrier in turn, then all four across carriers in one slot."""
    env = TopEnv(dut, symbol_cycles=40, seed=98)
    rng = random.Random(98)
    noise = np.random.default_rng(98)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(80000, "list sizes")
    rntis = rng.sample(range(1, 1 << 16), 8)
    settings = Settings(deadline=0, sizes=[20, 36, 0, 0], rntis=rntis, base=1,
                        candidates=CANDIDATES)
    region, _ = noisy_region(rng, noise, settings)

    # One carrier, one list size per slot, the same soft bits each time
    outcomes = {}
    for list_log in range(4):
        sized = dataclasses.replace(settings, list_log=list_log)
        expected = await env.run_lists(plan_deadlines([(1, sized, region, [])]),
                                       f"L = {1 << list_log}", stretch=None)
        outcomes[list_log] = [(e.record.status, e.record.metric) for e in expected]
    dut._log.info("model outcomes per list size: %s", outcomes)

    # Four carriers with four list sizes in one slot
    lists = []
    for carrier in range(4):
        sized = dataclasses.replace(settings, base=carrier, list_log=3 - carrier)
        blocks, _ = noisy_region(rng, noise, sized)
        lists.append((carrier, sized, blocks, []))
    await env.run_lists(plan_deadlines(lists), "mixed list sizes", stretch=None)
    env.assert_clean()
