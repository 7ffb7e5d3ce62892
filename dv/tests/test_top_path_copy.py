"""tk_top LLR copy select of each path"""

import random

import numpy as np

import cocotb

from tk_env import (CCE_BEATS, CCE_LLRS, LLR_SAT, QUARTER_CCES, Candidate, Settings, TopEnv,
                    place_dci, plan_span)
from tkmodel.encoder import build_dci

AMPLITUDE = 8
SIGMA = 2.0
DEADLINE = 3000
REGION_LEAD = 100 + CCE_BEATS * QUARTER_CCES


def noisy_block(rng, noise, size, rnti, al):
    """A block's LLRs at a fixed amplitude with Gaussian noise, in LLR steps."""
    payload = [rng.getrandbits(1) for _ in range(size)]
    _, e_bits = build_dci(payload, rnti, CCE_LLRS * al)
    clean = AMPLITUDE * (1 - 2 * np.asarray(e_bits))
    llrs = np.rint(clean + noise.normal(0.0, SIGMA, clean.shape))
    return payload, np.clip(llrs, -LLR_SAT, LLR_SAT).astype(int)


def one_candidate(rng, noise, list_log, al_code, size):
    """One blind candidate at CCE 0 holding a block for one of the carrier's RNTIs."""
    rntis = rng.sample(range(1, 1 << 16), 8)
    rnti_index = rng.randrange(8)
    region = {c: np.array([rng.randint(-20, 20) for _ in range(CCE_LLRS)])
              for c in range(QUARTER_CCES)}
    payload, llrs = noisy_block(rng, noise, size, rntis[rnti_index], 1 << al_code)
    place_dci(region, 0, llrs)
    settings = Settings(deadline=DEADLINE, sizes=[size, 0, 0, 0], rntis=rntis,
                        list_log=list_log, candidates=[Candidate(0, al_code, 0b0001)])
    span = plan_span(settings, REGION_LEAD)
    assert span <= DEADLINE, f"the plan needs {span} cycles, more than DEADLINE {DEADLINE}"
    return settings, region, [(0, 0, payload, rnti_index)]


async def decode_cases(dut, seed, cases, repeats):
    env = TopEnv(dut, symbol_cycles=40, seed=seed)
    rng = random.Random(seed)
    noise = np.random.default_rng(seed)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(len(cases) * repeats * 6000, "path copy decodes")

    # Decode each case on fresh noise, one list per slot
    carrier = 0
    for list_log, al_code, size in cases:
        for repeat in range(repeats):
            label = f"L = {1 << list_log}, AL {1 << al_code}, A = {size}, decode {repeat}"
            settings, region, sent = one_candidate(rng, noise, list_log, al_code, size)
            slot = await env.commit(carrier, settings)
            await env.decode_slot(carrier, settings, region, slot, label, sent)
            env.assert_clean()
            dut._log.info("%s: records match the model", label)
    env.assert_clean()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def right_child_rep(dut):
    """L = 8, AL 8, A = 60 on noisy blocks: a REP right child followed by COMBINE."""
    await decode_cases(dut, 113, [(3, 3, 60)], 6)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def other_sizes(dut):
    """A = 58 and 61 at L = 4, and A = 40 at AL 4 with L = 8, on noisy blocks."""
    await decode_cases(dut, 114, [(2, 3, 58), (2, 3, 61), (3, 2, 40)], 3)
