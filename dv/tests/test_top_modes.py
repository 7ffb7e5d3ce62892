"""tk_top broadcast, known-candidate and blind modes"""

import random

import numpy as np

import cocotb

from tk_env import (MODE_BCAST, MODE_KNOWN, Candidate, Settings, TopEnv,
                    blocks_region, expand, plan_deadlines)
from tkmodel.construction import construct


def check_expansion(settings, want, label):
    """Attempts as (candidate, size index, RNTI mask)."""
    seen = [(a.candidate, a.size_index, a.rnti_mask) for a in expand(settings)]
    assert seen == want, f"{label}: expansion {seen}, want {want}"


def repetition(settings, al_code, size_index, bcast=False):
    size = settings.sizes[size_index]
    K = size + 24 if bcast else max(size, 12) + 24
    return construct(K, 108 << al_code, bcast).rm == "repeat"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def run_time_modes(dut):
    """Broadcast, known candidate and blind search with one, several and all RNTIs."""
    env = TopEnv(dut, symbol_cycles=60, seed=97)
    rng = random.Random(97)
    noise = np.random.default_rng(97)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(80000, "run-time modes")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Broadcast: candidate 0 at its lowest size, no RNTI, the others ignored
    bcast = Settings(deadline=0, sizes=[0, 32, 20, 0], rntis=rntis, base=0, mode=MODE_BCAST,
                     rnti_enable=0, candidates=[Candidate(0, 3, 0b0110, 0x00),
                                                Candidate(8, 0, 0b0100)])
    check_expansion(bcast, [(0, 1, 0)], "broadcast")
    assert repetition(bcast, 3, 1, bcast=True)
    region0, sent0 = blocks_region(rng, noise, bcast, [(0, (0, 3, 1, 0))], range(9), bcast=True)

    # Known candidate: the lowest RNTI of candidate 0's mask and enables
    known = Settings(deadline=0, sizes=[24, 40, 0, 0], rntis=rntis, base=1, mode=MODE_KNOWN,
                     rnti_enable=0xEF, candidates=[Candidate(0, 2, 0b0011, 0xB0),
                                                   Candidate(0, 0, 0b0001)])
    check_expansion(known, [(0, 0, 0x20)], "known candidate")
    region1, sent1 = blocks_region(rng, noise, known, [(0, (0, 2, 0, 5))], range(4))

    # Blind with RNTI 3 alone: a block for RNTI 4 is not found
    single = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=2, list_log=2,
                      rnti_enable=0x08, candidates=[Candidate(0, 0, 0b0001),
                                                    Candidate(1, 0, 0b0001),
                                                    Candidate(16, 4, 0b0001)])
    assert repetition(single, 4, 0)
    region2, sent2 = blocks_region(rng, noise, single, [(0, (0, 0, 0, 3)), (1, (1, 0, 0, 4)),
                                                        (2, (16, 4, 0, 3))], range(32))
    sent2 = [s for s in sent2 if s[0] != 1]

    # Blind with four RNTIs enabled and candidate masks that cut them further
    several = Settings(deadline=0, sizes=[16, 28, 0, 0], rntis=rntis, base=3,
                       rnti_enable=0b1010_0110,
                       candidates=[Candidate(0, 0, 0b0001, 0xFF), Candidate(1, 0, 0b0010, 0x0F),
                                   Candidate(2, 0, 0b0001, 0xF0), Candidate(8, 3, 0b0010)])
    assert repetition(several, 3, 1)
    region3, sent3 = blocks_region(rng, noise, several,
                                   [(0, (0, 0, 0, 5)), (1, (1, 0, 1, 2)), (2, (2, 0, 0, 6)),
                                    (3, (8, 3, 1, 7))], range(16))
    sent3 = [s for s in sent3 if s[0] != 2]

    runs = plan_deadlines([(0, bcast, region0, sent0), (1, known, region1, sent1),
                           (2, single, region2, sent2), (3, several, region3, sent3)])
    await env.run_lists(runs, "four modes", stretch=None)

    # Blind with every RNTI enabled
    every = Settings(deadline=0, sizes=[12, 44, 0, 0], rntis=rntis, base=2, list_log=3,
                     candidates=[Candidate(0, 0, 0b0011), Candidate(1, 1, 0b0001),
                                 Candidate(8, 3, 0b0010)])
    region4, sent4 = blocks_region(rng, noise, every,
                                   [(0, (0, 0, 1, 0)), (1, (1, 1, 0, 7)), (2, (8, 3, 1, 4))],
                                   range(16))
    await env.run_lists(plan_deadlines([(2, every, region4, sent4)]), "all RNTIs",
                        stretch=None)
    env.assert_clean()
