"""Decoder core started with the last set word at N = 32 and 64"""

import random

import cocotb

from test_tk_core import make_attempt, report, setup
from test_tk_core_start import start_with_last_writes


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def last_word_at_start(dut):
    """N = 32 and 64, whose root step is short, so the first node's class is read at once."""
    rng = random.Random(1105)
    bench = await setup(dut)
    problems = []
    cases = ((31, 56, 3, False), (32, 56, 3, False), (31, 56, 0, True), (35, 59, 2, False),
             (1, 32, 3, False), (8, 32, 1, True), (1, 27, 0, False), (4, 30, 2, False))
    for payload, e, list_log, last_row in cases:
        attempt = make_attempt(rng, "last word at start", payload, e, bcast=True,
                               list_log=list_log)
        n = attempt.codeset.N
        assert n in (32, 64), f"{attempt.label}: model gives N = {n}"
        dut._log.info("N = %d, A = %d, E = %d, L = %d: last word%s in the start cycle", n,
                      payload, e, 1 << list_log, " and row" if last_row else "")
        problems += await start_with_last_writes(bench, attempt, last_row=last_row)

        # Repeat with every word written first
        again = make_attempt(rng, "written first", payload, e, bcast=True, list_log=list_log)
        await bench.fill(again)
        await bench.start(again)
        problems += await bench.wait_done(again)
    report(dut, problems, 2 * len(cases))
