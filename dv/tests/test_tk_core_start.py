"""Decoder core started with the last set writes"""

import random

import cocotb

from test_tk_core import JOB_FIELDS, make_attempt, pack, report, setup


async def start_with_last_writes(bench, attempt, last_row=False, held=-1, held_row=None):
    """Write the set image and channel, and offer the start with the held word in its cycle.

    The held word is the last one unless held names another, which then comes after all others.
    The last row (last_row) or row held_row is written in the start cycle as well.
    """
    fills = bench.fill_cycles(attempt)
    word = fills[held].pop("word")
    if last_row:
        held_row = len(attempt.rows) - 1
    row = fills[held_row].pop("row") if held_row is not None else None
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


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def row_at_start_each_length(dut):
    """One channel row written after all others, in the start cycle, N = 32 to 512."""
    rng = random.Random(1108)
    bench = await setup(dut)
    problems = []
    cases = ((4, 30, True, 3, "last", 2.0), (8, 32, True, 0, "first", None),
             (20, 60, False, 2, "last", 1.0), (12, 72, False, 1, "first", 1.0),
             (16, 128, False, 1, "last", 2.0), (30, 108, False, 3, "first", 1.0),
             (76, 256, False, 0, "last", 2.0), (100, 216, False, 2, "first", 2.0),
             (100, 864, False, 3, "last", -3.0), (140, 300, False, 1, "first", 2.0),
             (35, 59, True, 3, "second", 3.0), (60, 128, False, 2, "half", 1.0),
             (90, 200, False, 3, "half", 2.0), (140, 1728, False, 0, "half", -6.0))
    seen = set()
    for payload, e, bcast, list_log, place, snr in cases:
        attempt = make_attempt(rng, f"{place} row at start", payload, e, bcast=bcast,
                               list_log=list_log, snr_db=snr)
        code = attempt.codeset
        seen.add((code.N, place))

        # Hold back row 0 or 1 (operand a of the first F's first chunk), row N/32 (its operand b)
        # or the last row, which from N = 128 up only a later chunk reads
        rows = len(attempt.rows)
        held_row = {"first": 0, "second": 1, "half": rows // 2, "last": rows - 1}[place]
        assert attempt.rows[held_row], f"{attempt.label}: row {held_row} holds only zeros"
        dut._log.info("N = %d, E = %d (%s), L = %d: row %d of 0 to %d in the start cycle",
                      code.N, e, code.rm, 1 << list_log, held_row, rows - 1)
        problems += await start_with_last_writes(bench, attempt, held_row=held_row)

    # Check every length with row 0 and the last row held
    missing = {(n, place) for n in (32, 64, 128, 256, 512) for place in ("last", "first")} - seen
    assert not missing, f"no case for {sorted(missing)}"
    report(dut, problems, len(cases))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def marks_last_at_start(dut):
    """One mark word written after all others, in the start cycle, N = 32 to 512."""
    rng = random.Random(1107)
    bench = await setup(dut)
    problems = []
    cases = ((1, 32, True, 0, "last"), (8, 32, True, 3, "middle"), (40, 64, False, 1, "last"),
             (20, 108, True, 2, "middle"), (60, 128, False, 3, "last"),
             (76, 256, False, 0, "last"), (45, 216, False, 2, "middle"),
             (140, 864, False, 3, "last"), (140, 1728, False, 1, "middle"))
    for payload, e, bcast, list_log, place in cases:
        attempt = make_attempt(rng, f"{place} mark at start", payload, e, bcast=bcast,
                               list_log=list_log)
        code = attempt.codeset

        # Hold the word of bit K - 1, or one halfway to it
        last = (code.K - 1) // 8
        held = 9 + (last if place == "last" else last // 2)
        assert attempt.words[held], f"{attempt.label}: mark word {held} is empty"
        dut._log.info("N = %d, K = %d, L = %d: mark word %d of 9 to %d in the start cycle",
                      code.N, code.K, 1 << list_log, held, 9 + last)
        problems += await start_with_last_writes(bench, attempt, held=held)
    report(dut, problems, len(cases))
