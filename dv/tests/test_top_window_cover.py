"""tk_top window table corner cases"""

import random

import cocotb

from tk_env import RECORD_BEATS, Candidate, Settings, TopEnv, Trigger, run_round
from tkmodel import timing

LEAD = timing.ADMIT_LEAD
SHORT_SYMBOL = 20


def two_attempts(rntis, base):
    return Settings(deadline=0, sizes=[30, 0, 0, 0], rntis=rntis, base=base, list_log=1,
                    candidates=[Candidate(0, 0, 0b0001), Candidate(0, 1, 0b0001)])


def one_attempt(rntis, base):
    return Settings(deadline=0, sizes=[30, 0, 0, 0], rntis=rntis, base=base, list_log=1,
                    candidates=[Candidate(0, 0, 0b0001)])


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
