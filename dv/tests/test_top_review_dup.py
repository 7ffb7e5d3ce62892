"""tk_top duplicate suppression"""

import random

import numpy as np

import cocotb

from tk_env import (CCE_BEATS, CCE_LLRS, PLAN_LEAD, Candidate, Planner, Settings, TopEnv,
                    blocks_region, expect_list, saturate)
from tkmodel.encoder import build_dci
from tkmodel.records import STATUS


def statuses(records):
    names = {v: k for k, v in STATUS.items()}
    return [names[r.status] for r in records]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def overlapping_levels(dut):
    """One DCI found by a level-8 and an overlapping level-4 candidate."""
    env = TopEnv(dut, symbol_cycles=20, seed=61)
    rng = random.Random(61)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "overlapping levels")
    carrier = 1

    # The level-8 codeword at full scale, its first half overwritten by the level-4
    # codeword of the same DCI at a low scale; repetition keeps the level-8 decode.
    rntis = rng.sample(range(1, 1 << 16), 8)
    payload = [rng.getrandbits(1) for _ in range(20)]
    region = {c: np.array([rng.randint(-20, 20) for _ in range(CCE_LLRS)]) for c in range(16)}
    _, wide = build_dci(payload, rntis[2], CCE_LLRS * 8)
    _, narrow = build_dci(payload, rntis[2], CCE_LLRS * 4)
    wide, narrow = 31 * (1 - 2 * np.asarray(wide)), 6 * (1 - 2 * np.asarray(narrow))
    for k in range(8):
        region[8 + k] = wide[CCE_LLRS * k:CCE_LLRS * (k + 1)]
    for k in range(4):
        region[8 + k] = narrow[CCE_LLRS * k:CCE_LLRS * (k + 1)]

    settings = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=1,
                        candidates=[Candidate(0, 0, 0b0001, 0x00), Candidate(8, 3, 0b0001),
                                    Candidate(8, 2, 0b0001), Candidate(12, 2, 0b0001)])
    planner = Planner()
    settings.deadline = planner.admit(100 + 16 * CCE_BEATS + PLAN_LEAD, settings, slack=300)
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier, 0,
                          "model")
    assert statuses(records)[1:3] == ["DETECTED", "DUPLICATE"] \
        and records[2].duplicate_of == 1, f"model gives {statuses(records)}"
    await env.run_lists([(carrier, settings, region, [(1, 0, payload, 2)], 100)],
                    "overlapping levels")
    env.assert_clean()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def many_detections(dut):
    """More than twenty kept detections and duplicates of six of them in one list."""
    env = TopEnv(dut, symbol_cycles=20, seed=62)
    rng = random.Random(62)
    noise = np.random.default_rng(62)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "many detections")
    carrier = 0

    rntis = rng.sample(range(1, 1 << 16), 8)
    settings = Settings(deadline=0, sizes=[12, 12, 24, 0], rntis=rntis, candidates=[])
    blocks = [(i, (i, 0, 0, i % 8)) for i in range(19)]
    blocks += [(20, (20, 1, 2, 1)), (21, (22, 1, 2, 6))]
    settings.candidates = [Candidate(i, 0, 0b0001) for i in range(20)]
    settings.candidates += [Candidate(20, 1, 0b0100), Candidate(22, 1, 0b0100)]

    # Second size entries of the same length on kept CCEs are duplicates of them
    settings.candidates += [Candidate(c, 0, 0b0010) for c in (0, 3, 19, 7, 12)]
    settings.candidates += [Candidate(20, 1, 0b0100), Candidate(21, 0, 0b0001),
                            Candidate(5, 0, 0b0010, 0xFF & ~(1 << 5)),
                            Candidate(24, 0, 0b0001, 0x00)]
    region, sent = blocks_region(rng, noise, settings, blocks, range(25))

    # CCE 19 repeats the block of CCE 3: same DCI, no overlap, so both are kept
    region[19] = region[3].copy()
    sent.append((19, 0, sent[3][2], sent[3][3]))

    planner = Planner()
    settings.deadline = planner.admit(100 + 25 * CCE_BEATS + PLAN_LEAD, settings, slack=300)
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier, 0,
                          "model")
    kept = [r for r in records if r.status == STATUS["DETECTED"]]
    dups = [(r.attempt, r.duplicate_of) for r in records if r.status == STATUS["DUPLICATE"]]
    assert len(kept) >= 22 and dups == [(22, 0), (23, 3), (24, 19), (25, 7), (26, 12),
                                         (27, 20)], f"model gives {statuses(records)} {dups}"
    dut._log.info("%d attempts, %d kept, duplicates %s", len(records), len(kept), dups)
    await env.run_lists([(carrier, settings, region, sent, 100)], "many detections")
    env.assert_clean()
