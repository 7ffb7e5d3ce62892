"""tk_top attempt counts of the trigger check"""

import random

import cocotb

from tk_env import (MODE_BCAST, MODE_BLIND, MODE_KNOWN, PLAN_LEAD, Candidate, Settings, TopEnv,
                    Trigger, plan_span, reject_count, run_round)
from tkmodel import timing

SHORT_SYMBOL = 20
MODE_RESERVED = 3
FIRST_CHECK = 300
CHECK_SPACING = 40
REJECTED_AFTER = 500
ADMITTED_SLACK = 1000

# Thirteen candidates at four sizes, 52 attempts in blind mode. Only candidate 0 can be
# decoded, so that a one-CCE region is enough and no attempt is INCOMPLETE.
WIDE = [Candidate(0, 0, 0b1111)] + [Candidate(c, 5, 0b1111) for c in range(1, 13)]


def settings_for(mode, candidates, rntis, base):
    return Settings(deadline=0, sizes=[20, 36, 12, 40], rntis=rntis, base=base, list_log=1,
                    mode=mode, rnti_enable=0 if mode == MODE_BCAST else 0xFF,
                    candidates=candidates)


def count_of(settings):
    return timing.attempt_count(settings.mode, [(c.valid, c.size_mask)
                                                for c in settings.candidates])


async def count_round(env, tables, label):
    """One region per carrier, checked in carrier order, each with a D of its own: a list
    that passes gets room for every set generated, a rejected one a D well ahead."""
    triggers = []
    for index, (carrier, settings, want) in enumerate(tables):
        check = FIRST_CHECK + CHECK_SPACING * index
        if want == "admitted":
            settings.deadline = plan_span(settings, check + PLAN_LEAD) + ADMITTED_SLACK
        else:
            settings.deadline = check + REJECTED_AFTER + 10 * index
        triggers.append(Trigger(carrier, settings, env.noise_region(range(1)), check,
                                f"carrier {carrier} {label[index]}, {count_of(settings)} "
                                f"attempts counted"))
    _, outcome = await run_round(env, triggers, "attempt counts")
    reasons = [o.reason for o in outcome]
    wanted = [want for _, _, want in tables]
    env.check(reasons == wanted, f"model outcome {reasons}, want {wanted}")
    return outcome


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def counts_by_mode(dut):
    """The check counts candidate 0 alone in known-candidate and broadcast modes and every
    valid candidate's sizes in blind and reserved modes, so EMPTY and TOO_MANY follow the
    mode and not the table's size."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=161)
    rng = random.Random(161)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "attempt counts")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Check a wide table per mode, and known-candidate tables whose candidate 0 gives nothing
    first = [(0, settings_for(MODE_BCAST, list(WIDE), rntis, 0), "admitted"),
             (1, settings_for(MODE_KNOWN, [Candidate(0, 0, 0b0001, valid=0)] + WIDE[1:4],
                              rntis, 1), "EMPTY"),
             (2, settings_for(MODE_KNOWN, [Candidate(0, 0, 0b0000)] + WIDE[1:4], rntis, 2),
              "EMPTY"),
             (3, settings_for(MODE_RESERVED, list(WIDE), rntis, 3), "TOO_MANY")]
    assert [count_of(s) for _, s, _ in first] == [1, 0, 0, 52]
    dut._log.info("broadcast, known candidate and reserved mode")
    await count_round(env, first, ["broadcast, 13 candidates", "known, candidate 0 off",
                                   "known, candidate 0 without sizes", "reserved mode"])

    # Check the other wide tables, and a broadcast table whose candidate 0 is off
    second = [(0, settings_for(MODE_BCAST, [Candidate(0, 0, 0b0001, valid=0)] + WIDE[1:4],
                               rntis, 0), "EMPTY"),
              (1, settings_for(MODE_KNOWN, list(WIDE), rntis, 1), "admitted"),
              (2, settings_for(MODE_BLIND, WIDE[:12], rntis, 2), "admitted"),
              (3, settings_for(MODE_BLIND, [Candidate(0, 0, 0b0001)] + WIDE[:12], rntis, 3),
               "TOO_MANY")]
    assert [count_of(s) for _, s, _ in second] == [0, 1, 48, 49]
    dut._log.info("broadcast without candidate 0, known candidate and blind at 48 and 49")
    await count_round(env, second, ["broadcast, candidate 0 off", "known, 13 candidates",
                                    "blind, 48 attempts", "blind, 49 attempts"])

    # Every rejection counts once
    counts = [await env.read_ok(reject_count(c)) for c in range(4)]
    env.check(counts == [1, 1, 1, 2], f"REJECT_COUNT of carriers 0 to 3: {counts}, want "
                                      f"[1, 1, 1, 2]")
    env.assert_clean()
