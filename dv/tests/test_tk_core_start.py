"""Decoder core started with the last set writes"""

import random

import cocotb

from test_tk_core import JOB_FIELDS, make_attempt, pack, report, setup


async def start_with_last_writes(bench, attempt, last_row=False):
    """Write the set image and channel, and offer the start with the last word in its cycle."""
    fills = bench.fill_cycles(attempt)
    word = fills[-1].pop("word")
    row = fills[len(attempt.rows) - 1].pop("row") if last_row else None
    for entry in fills:
        await bench.step(**entry)

    # Start in the cycle of the last writes
    await bench.wake()
    bench.expect_start(attempt)
    writes = dict(word=word) if row is None else dict(word=word, row=row)
    await bench.step(start=1, job=pack(JOB_FIELDS, attempt.job), **writes)
    await bench.step()
    return await bench.wait_done(attempt)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def last_writes_at_start(dut):
    """Last set word and last channel row in the start cycle, N = 128 to 512."""
    rng = random.Random(1106)
    bench = await setup(dut)
    problems = []
    for payload, e, bcast, list_log in ((20, 108, True, 3), (30, 216, False, 3),
                                        (60, 432, False, 1), (140, 864, False, 2),
                                        (12, 108, False, 0)):
        attempt = make_attempt(rng, "last writes at start", payload, e, bcast=bcast,
                               list_log=list_log)
        dut._log.info("A = %d, E = %d, L = %d: last word and row in the start cycle",
                      payload, e, 1 << list_log)
        problems += await start_with_last_writes(bench, attempt, last_row=True)
    report(dut, problems, 5)
