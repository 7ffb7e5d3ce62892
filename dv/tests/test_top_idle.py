"""tk_top list after a long idle gap"""

import random

import numpy as np

import cocotb

from tk_env import CYCLE, TopEnv, small_slot

GAP = 20_000


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def idle_gap(dut):
    """A list after a long idle gap is admitted and decoded at once."""
    env = TopEnv(dut, symbol_cycles=100, seed=71)
    rng = random.Random(71)
    noise = np.random.default_rng(71)
    await env.reset()
    env.timebase.start()
    carrier = 3

    settings, region, sent = small_slot(rng, noise)
    settings.deadline = env.deadline_for(settings)
    slot = await env.commit(carrier, settings)
    await env.decode_slot(carrier, settings, region, slot, "list before the gap", sent)
    env.assert_clean()

    # Idle gap with the timebase stopped
    before = await env.read_ok(CYCLE)
    speed = await env.idle(GAP)
    after = await env.read_ok(CYCLE)
    dut._log.info("idle gap of %d cycles at %.0f cycles per second", after - before, speed)
    env.check(after - before >= GAP, f"CYCLE advanced by {after - before} over the gap")

    env.timebase.start()
    again, region, sent = small_slot(rng, noise, rntis=settings.rntis)
    again.deadline = settings.deadline
    assert again.words() == settings.words()
    slot = await env.wait_slot()
    await env.decode_slot(carrier, again, region, slot, "list after the gap", sent)
    env.assert_clean()
