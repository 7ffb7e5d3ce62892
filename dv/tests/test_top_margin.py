"""tk_top list planned to the last cycle of its deadline"""

import dataclasses
import random

import numpy as np

import cocotb

from tk_env import (CCE_BEATS, DISPATCH_LEAD, MODE_BLIND, RECORD_BEATS, SLOT_START, Candidate,
                    Expected, Probe, Settings, TopEnv, blocks_region, check_sent, expect_list,
                    list_work, rejection, saturate)
from tkmodel import timing
from tkmodel.records import STATUS_NAME

CARRIER = 3
REGION_AT = 200
REGION_CCES = 10

# Four attempts on two sets, so both stay in the frozen-set cache between lists
CANDIDATES = [Candidate(0, 0, 0b0001), Candidate(2, 1, 0b0001), Candidate(6, 0, 0b0001),
              Candidate(8, 1, 0b0001)]


def exact_span(settings, cached=True):
    """Cycles from the planning time to the last end, nothing busy."""
    work = [(c, al, n, cached) for c, al, n in list_work(settings)]
    planned, *_ = timing.Plan(keep_core_started=True).plan(0, None, work)
    return max(p.end for p in planned)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def smallest_margin(dut):
    """A deadline of last end plus RESULT_LATENCY is met exactly, one cycle less is rejected."""
    env = TopEnv(dut, symbol_cycles=100, seed=96)
    rng = random.Random(96)
    noise = np.random.default_rng(96)
    await env.reset()
    probe = Probe(env)
    env.timebase.start()
    env.start_watchdog(60000, "smallest margin")
    rntis = rng.sample(range(1, 1 << 16), 8)
    settings = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=3, list_log=2,
                        candidates=CANDIDATES)
    settings.deadline = env.deadline_for(settings)
    span = exact_span(settings)
    dut._log.info("planned span %d cycles from the planning time, %d with every set "
                  "generated, %d attempts", span, exact_span(settings, cached=False),
                  len(list_work(settings)))

    async def run_list(slot, label):
        """Send a fresh region at REGION_AT; return the model records and the commit."""
        region, sent = blocks_region(rng, noise, settings,
                                     [(0, (0, 0, 0, 1)), (1, (2, 1, 0, 4)), (3, (8, 1, 0, 6))],
                                     range(REGION_CCES))
        records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, CARRIER,
                              slot.count, label)
        check_sent(settings, records, sent, label)
        dut._log.info("%s model: %s", label, " ".join(STATUS_NAME[r.status] for r in records))
        start = len(env.records)
        commits = len(probe.commits)
        await env.send_at(env.region_frame(CARRIER, region), slot.cycle + REGION_AT)
        while len(probe.commits) == commits and env.cycle < slot.cycle + REGION_AT + 400:
            await env.wait_until(env.cycle + 8)
        commit = probe.commits[commits] if len(probe.commits) > commits else None
        return records, start, commit

    async def check_list(records, start, deadline, label):
        expected = [Expected(r, deadline + RECORD_BEATS * j, f"{label} record {j}")
                    for j, r in enumerate(records)]
        await env.check_stream(start, expected, expected[-1].release - env.cycle + 400, label)

    # Warm the set cache, then check the commit cycle of a warm list against the model
    check = REGION_AT + CCE_BEATS * REGION_CCES - 1 + timing.TRIGGER_CHECK
    attempts = len(CANDIDATES)
    offset = timing.cached_commit(check, MODE_BLIND, attempts, len(list_work(settings)))
    slot = await env.commit(CARRIER, settings)
    records, start, _ = await run_list(slot, "cold list")
    await check_list(records, start, slot.cycle + settings.deadline, "cold list")
    slot = await env.wait_slot()
    records, start, commit = await run_list(slot, "warm list")
    assert commit is not None, "no list context was handed to the output unit"
    slot_start = await env.read_ok(SLOT_START)
    seen = (commit[2] - slot_start) & timing.MASK32
    dut._log.info("warm list committed on cycle %d, %d cycles after the slot start, model %d",
                  commit[0], seen, offset)
    env.check(seen == offset, f"warm list committed {seen} cycles after the slot start, "
                              f"model {offset}")
    await check_list(records, start, slot.cycle + settings.deadline, "warm list")

    # Deadline exactly at the last planned end plus RESULT_LATENCY
    exact = offset + DISPATCH_LEAD + span + timing.RESULT_LATENCY
    tight = dataclasses.replace(settings, deadline=exact)
    slot = await env.commit(CARRIER, tight)
    records, start, commit = await run_list(slot, "exact list")
    slot_start = await env.read_ok(SLOT_START)
    env.check(commit is not None and (commit[2] - slot_start) & timing.MASK32 == offset,
              f"exact list committed at {commit}, not {offset} cycles after the slot start")
    dut._log.info("exact list: DEADLINE %d, D = %d", exact, slot.cycle + exact)
    await check_list(records, start, slot.cycle + exact, "exact list")

    # One cycle less misses the deadline
    short = dataclasses.replace(settings, deadline=exact - 1)
    slot = await env.commit(CARRIER, short)
    _, start, _ = await run_list(slot, "short list")
    want = rejection(CARRIER, "DEADLINE", slot.count, settings.list_log)
    await env.check_stream(start, [Expected(want, slot.cycle + exact - 1, "short list")],
                           exact + 400, "short list")
    env.assert_clean()
