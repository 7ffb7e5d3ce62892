"""Decoder core started with the last set word at N = 64"""

import random

import cocotb

from test_tk_core import make_attempt, report, setup
from test_tk_core_start import start_with_last_writes


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def last_word_at_start(dut):
    """N = 64, whose root step takes one cycle, so the first node's class is read at once."""
    rng = random.Random(1105)
    bench = await setup(dut)
    problems = []
    for payload, e, list_log in ((31, 56, 3), (32, 56, 3), (31, 56, 0), (35, 59, 2)):
        attempt = make_attempt(rng, "last word at start", payload, e, bcast=True,
                               list_log=list_log)
        dut._log.info("N = 64, A = %d, E = %d, L = %d: last word in the start cycle",
                      payload, e, 1 << list_log)
        problems += await start_with_last_writes(bench, attempt)

        # Repeat with every word written first
        again = make_attempt(rng, "written first", payload, e, bcast=True, list_log=list_log)
        await bench.fill(again)
        await bench.start(again)
        problems += await bench.wait_done(again)
    report(dut, problems, 8)
