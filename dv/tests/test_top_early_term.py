"""tk_top early termination"""

import dataclasses
import random

import numpy as np

import cocotb

from tk_env import DECODE_COUNT, Candidate, Settings, TopEnv, blocks_region, plan_deadlines
from tkmodel.records import STATUS, Record


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def early_termination(dut):
    """Early termination on and off give the same records on the same cycles."""
    env = TopEnv(dut, symbol_cycles=40, seed=99)
    rng = random.Random(99)
    noise = np.random.default_rng(99)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(80000, "early termination")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Blocks, noise, an empty RNTI mask and a block for a disabled RNTI
    settings = Settings(deadline=0, sizes=[20, 40, 0, 0], rntis=rntis, base=2, list_log=2,
                        rnti_enable=0x7F,
                        candidates=[Candidate(0, 0, 0b0011), Candidate(1, 1, 0b0001),
                                    Candidate(3, 0, 0b0001, 0x00), Candidate(4, 0, 0b0010),
                                    Candidate(5, 2, 0b0001)])
    region, sent = blocks_region(rng, noise, settings,
                                 [(0, (0, 0, 1, 2)), (1, (1, 1, 0, 5)), (3, (4, 0, 1, 7))],
                                 range(9))
    sent = [s for s in sent if s[0] != 3]

    runs = []
    for early_term in (0, 1):
        timed = dataclasses.replace(settings, early_term=early_term)
        start = len(env.records)
        expected = await env.run_lists(plan_deadlines([(2, timed, region, sent)]),
                                       f"early termination {early_term}", stretch=None)
        slot = env.timebase.latched_at(env.llr_lasts[-1][0])
        seen = env.records[start:start + len(expected)]
        runs.append([(s.beats, s.presented - slot.cycle) for s in seen])
    statuses = [e.record.status for e in expected]
    dut._log.info("model outcomes %s", statuses)
    assert statuses.count(STATUS["NOT_FOUND"]) >= 2, "no attempt in which every path fails"

    # Same beats apart from the timestamp, presented on the same cycle of the slot
    for j, (off, on) in enumerate(zip(*runs)):
        first, second = Record.unpack(off[0]), Record.unpack(on[0])
        second.timestamp = first.timestamp
        env.check(first.same_fields(second), f"record {j} differs with early termination")
        env.check(off[1] == on[1], f"record {j} presented {off[1]} cycles after its slot "
                  f"start without early termination and {on[1]} with it")
    decoded = await env.read_ok(DECODE_COUNT)
    env.check(decoded == 2 * sum(e.record.predicted != 0 for e in expected),
              f"DECODE_COUNT {decoded}")
    env.assert_clean()
