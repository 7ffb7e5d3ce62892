"""tk_top netlist, short blind search"""

import random
import time

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (CCE_BEATS, CTRL, DECODE_COUNT, DETECT_COUNT, GATES_OPEN, IRQ_DETECTION,
                    IRQ_ENABLE, IRQ_LIST_DONE, IRQ_REJECT, IRQ_STATUS, RECORD_COUNT, Expected,
                    TopEnv, carrier_base, expand, plan_span, reject_count, reject_release,
                    rejection, small_slot)
from tkmodel.records import STATUS

CARRIER = 1
MARGIN = 20


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def gate_level_search(dut):
    """A NO_SLOT rejection, then one list at L = 2 with two detections."""
    env = TopEnv(dut, symbol_cycles=100, seed=51)
    rng = random.Random(51)
    noise = np.random.default_rng(51)
    wall = time.monotonic()
    await env.reset()
    env.start_watchdog(4000, "gate-level search")

    # Build a list of two AL 1 attempts at N = 128, each with a block to detect
    settings, region, sent = small_slot(rng, noise, blocks=((0, 0, 1, 3), (4, 0, 0, 5)))
    settings.candidates = settings.candidates[:2]
    settings.list_log = 1
    cces = sorted({c.first_cce + k for c in settings.candidates for k in range(1 << c.al_code)})
    region = {cce: region[cce] for cce in cces}
    settings.deadline = plan_span(settings, 100 + CCE_BEATS * len(cces)) + MARGIN
    dut._log.info("list of %d attempts on CCEs %s, DEADLINE %d", len(expand(settings)), cces,
                  settings.deadline)

    # Write only the nonzero settings, since every shadow register resets to 0
    env.shadow = {carrier_base(CARRIER) + offset: 0 for offset in settings.words()}

    # Commit before the first slot start, which takes effect at once
    await env.program(CARRIER, settings)
    await env.write_ok(CTRL, 1 << (4 + CARRIER))
    await ClockCycles(dut.clk, 4)
    dut._log.info("settings committed on cycle %d", env.cycle)

    # Trigger with no slot start: rejected NO_SLOT
    start = len(env.records)
    trigger = await env.write_region(CARRIER, {cces[0]: region[cces[0]]})
    want = rejection(CARRIER, "NO_SLOT", 0, settings.list_log)
    await env.wait_records(start + 1, 400, "NO_SLOT rejection")
    env.compare(env.records[start:], [Expected(want, reject_release(trigger),
                                               "NO_SLOT rejection")])
    env.assert_clean()

    # Decode the list in the first slot
    env.timebase.start()
    slot = await env.wait_slot()
    records = await env.decode_slot(CARRIER, settings, region, slot, "first slot", sent)
    env.assert_clean()

    # Read the counters
    detected = sum(r.status == STATUS["DETECTED"] for r in records)
    env.check(detected == 2, f"{detected} detections in the model, want 2")
    for address, want_value, what in ((RECORD_COUNT, len(records) + 1, "RECORD_COUNT"),
                                      (DETECT_COUNT, detected, "DETECT_COUNT"),
                                      (DECODE_COUNT, sum(r.predicted != 0 for r in records),
                                       "DECODE_COUNT"),
                                      (reject_count(CARRIER), 1, "REJECT_COUNT")):
        value = await env.read_ok(address)
        env.check(value == want_value, f"{what} {value}, want {want_value}")

    # Raise and clear the interrupt
    status = await env.read_ok(IRQ_STATUS)
    pending = IRQ_LIST_DONE | IRQ_DETECTION | IRQ_REJECT
    env.check(status & pending == pending, f"IRQ_STATUS {status:#x} lacks {pending:#x}")
    await env.write_ok(IRQ_ENABLE, IRQ_LIST_DONE)
    await ClockCycles(dut.clk, 3)
    env.check(env.bit(dut.irq) == 1, "irq low with LIST_DONE pending and enabled")
    await env.write_ok(IRQ_STATUS, IRQ_LIST_DONE)
    await ClockCycles(dut.clk, 3)
    env.check(env.bit(dut.irq) == 0, "irq still high after LIST_DONE was cleared")

    # Check that the gates worked through the run
    ctrl = await env.read_ok(CTRL)
    dut._log.info("CTRL reads %#x at the end, GATES_OPEN %d", ctrl, ctrl >> 8 & 1)
    env.check(ctrl & GATES_OPEN == 0, f"CTRL {ctrl:#x} has GATES_OPEN set, want the gates working")

    seconds = time.monotonic() - wall
    dut._log.info("%d cycles in %.0f s of wall time, %.1f cycles per second", env.cycle,
                  seconds, env.cycle / max(seconds, 1e-6))
    env.assert_clean()
