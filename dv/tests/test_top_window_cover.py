"""tk_top window table corner cases"""

import random

import numpy as np

import cocotb

from tk_env import (CCE_BEATS, MODE_KNOWN, PLAN_LEAD, RECORD_BEATS, Candidate, Probe, Settings,
                    TopEnv, Trigger, blocks_region, expand, list_work, plan_span, run_round)
from tkmodel import timing

LEAD = timing.ADMIT_LEAD
SHORT_SYMBOL = 20
REGION_AT = 200


def two_attempts(rntis, base):
    return Settings(deadline=0, sizes=[30, 0, 0, 0], rntis=rntis, base=base, list_log=1,
                    candidates=[Candidate(0, 0, 0b0001), Candidate(0, 1, 0b0001)])


def one_attempt(rntis, base):
    return Settings(deadline=0, sizes=[30, 0, 0, 0], rntis=rntis, base=base, list_log=1,
                    candidates=[Candidate(0, 0, 0b0001)])


def known_list(rntis, base):
    return Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=base, list_log=3,
                    mode=MODE_KNOWN, candidates=[Candidate(0, 0, 0b0001)])


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def given_back_window(dut):
    """Carrier 0's list is checked at D - 145 and rejected UNDECIDED at its lead, where it
    gives back the second record of its window. Carrier 1 is checked in that cycle and
    carrier 2 in the next, both on the given-back record: carrier 1 still meets the window
    and is rejected WINDOW, carrier 2 takes the record. Carrier 1's entry then waits for
    carrier 2's window, and a second check rejection of carrier 1 counts into it."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=151)
    rng = random.Random(151)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "given-back window")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Three checks in consecutive cycles, one-beat regions right behind carrier 0's region
    deadline = 1000
    owner = two_attempts(rntis, 0)
    owner.deadline = deadline
    late = one_attempt(rntis, 1)
    late.deadline = deadline + RECORD_BEATS
    taker = one_attempt(rntis, 2)
    taker.deadline = deadline + RECORD_BEATS
    triggers = [Trigger(0, owner, env.noise_region(range(2)), deadline - LEAD - 1,
                        "carrier 0 checked at D - 145", plan="UNDECIDED"),
                Trigger(1, late, env.noise_region(range(1)), deadline - LEAD,
                        "carrier 1 at carrier 0's lead", beats=1,
                        plan="UNDECIDED"),
                Trigger(2, taker, env.noise_region(range(1)), deadline - LEAD + 1,
                        "carrier 2 a cycle after carrier 0's lead", beats=1,
                        plan="UNDECIDED"),
                Trigger(1, late, env.noise_region(range(1)), deadline - LEAD + 30,
                        "carrier 1 again while its entry waits", beats=1,
                        plan="UNDECIDED")]
    _, outcome = await run_round(env, triggers, "given-back window")
    reasons = [o.reason for o in outcome]
    dut._log.info("model outcome %s", outcome)
    env.check(reasons == ["UNDECIDED", "WINDOW", "UNDECIDED", "LATE_TRIGGER"],
              f"model {reasons}")
    env.check(outcome[2].release == deadline + RECORD_BEATS,
              f"model puts carrier 2's record at D{outcome[2].release - deadline:+d}")
    env.check(outcome[1].count == 1 and outcome[3].release is None,
              f"model counts {outcome[1].count} into carrier 1's entry")
    env.assert_clean()


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def check_at_plan_done(dut):
    """Carrier 3 is rejected EMPTY in the cycle before carrier 2's commit, in which carrier 2's
    plan is done. Carrier 2 still commits on the cycle of the model and both records leave on
    their cycles."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=152)
    rng = random.Random(152)
    noise = np.random.default_rng(152)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "check at plan done")
    probe = Probe(env)
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Warm the set cache with carrier 2's known-candidate list
    carrier = 2
    settings = known_list(rntis, carrier)
    check = REGION_AT + CCE_BEATS - 1 + timing.TRIGGER_CHECK
    settings.deadline = plan_span(settings, check + PLAN_LEAD) + 200
    region, sent = blocks_region(rng, noise, settings, [(0, (0, 0, 0, 0))], range(1))
    await run_round(env, [Trigger(carrier, settings, region, check, "warm-up list", sent=sent)],
                    "cache warm-up")

    # Check carrier 3 a cycle before carrier 2's cached commit
    commit = timing.cached_commit(check, settings.mode, len(expand(settings)),
                                  len(list_work(settings)))
    region, sent = blocks_region(rng, noise, settings, [(0, (0, 0, 0, 0))], range(1))
    empty = Settings(deadline=settings.deadline + 100, sizes=[0, 0, 0, 0], rntis=rntis, base=3,
                     list_log=0, candidates=[])
    triggers = [Trigger(carrier, settings, region, check, "carrier 2", decided=(commit, commit),
                        sent=sent),
                Trigger(3, empty, env.noise_region(range(1)), commit - 1,
                        "carrier 3 empty a cycle before carrier 2's commit", beats=1)]
    commits = len(probe.commits)
    slot, outcome = await run_round(env, triggers, "check rejection at a plan's end")
    env.check([o.reason for o in outcome] == ["admitted", "EMPTY"], f"model outcome {outcome}")
    seen = [(now - slot.dut_cycle) & timing.MASK32 for _, who, now in probe.commits[commits:]
            if who == carrier]
    env.check(seen == [commit], f"carrier 2 committed at {seen}, model {commit}")
    env.assert_clean()
