"""tk_top winner among several paths that pass the CRC"""

import random

import numpy as np

import cocotb

from list_cases import RNTIS, WINNER_CASES
from tk_env import CCE_LLRS, Candidate, Settings, TopEnv, expand, place_dci, plan_deadlines
from tkmodel.records import STATUS

SIZES = [12, 20, 40, 0]
NOISE_CCES = range(8)


def winner_list(rng, carrier, list_log, cases):
    """Settings and region of one carrier with each case on a candidate of its own."""
    region = {c: np.array([rng.randint(-20, 20) for _ in range(CCE_LLRS)]) for c in NOISE_CCES}
    candidates = []
    first_cce = 0
    for case in cases:
        assert case.list_log == list_log, f"{case.label}: list size differs from the carrier's"
        _, _, llrs = case.llrs()
        al = case.e // CCE_LLRS
        place_dci(region, first_cce, llrs)
        candidates.append(Candidate(first_cce, al.bit_length() - 1, 1 << SIZES.index(case.size)))
        first_cce += al
    settings = Settings(deadline=0, sizes=SIZES, rntis=RNTIS, base=carrier,
                        list_log=list_log, candidates=candidates)
    assert len(expand(settings)) == len(cases)
    return settings, region


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def winner_pick(dut):
    """Two blocks pass every CRC check; the smaller metric, then the lower slot, wins."""
    env = TopEnv(dut, symbol_cycles=40, seed=102)
    rng = random.Random(102)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(80000, "winner pick")

    # Check in the model that every case ends with two survivors
    for case in WINNER_CASES:
        dut._log.info("model: %s", case.check())

    lists = []
    for carrier, list_log in ((0, 3), (1, 2)):
        cases = [case for case in WINNER_CASES if case.list_log == list_log]
        settings, region = winner_list(rng, carrier, list_log, cases)
        lists.append((carrier, settings, region, []))
    expected = await env.run_lists(plan_deadlines(lists), "winner pick", stretch=None)

    statuses = [e.record.status for e in expected]
    assert statuses == [STATUS["DETECTED"]] * len(WINNER_CASES), f"model records {statuses}"
    env.assert_clean()
