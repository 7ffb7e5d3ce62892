"""Decoder core started with the last set writes"""

import random

import cocotb

from test_tk_core import (DONE_SLACK, GATE_WAKE_LEAD, JOB_FIELDS, MODE_BCAST, ROWS_LANES, as_bits,
                          make_attempt, message_length, noise_channel, pack, report, setup)
from tkmodel.construction import construct
from tkmodel.scl import scl_decode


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


def held_row_of(attempt, place):
    rows = len(attempt.rows)
    return {"first": 0, "second": 1, "half": rows // 2, "last": rows - 1}[place]


def row_order(current, following, order):
    """Row order of the fill that is written while current runs.

    The strided orders put row 2k, or row N/32 + 2k of the current code, at write k - 1. That
    row then sits in the write register, bound for the other buffer, in the cycle in which
    chunk k of the current attempt's root F reads the same row number of its own buffer.
    """
    rows = len(following.rows)
    if order == "natural":
        return list(range(rows))
    base = 0 if order == "operand a" else len(current.rows) // 2
    chunks = max(1, len(current.rows) // 4)
    early = [base + 2 * k for k in range(1, chunks) if base + 2 * k < rows]
    return early + [row for row in range(rows) if row not in early]


def fill_while_running(current, following, held_row, order):
    """Writes of the following fill, one word and one row a cycle, without the held row."""
    rows = [row for row in row_order(current, following, order) if row != held_row]
    writes = []
    for index, word in enumerate(following.words):
        entry = dict(word=(index, word))
        if index < len(rows):
            entry["row"] = (rows[index], following.rows[rows[index]])
        writes.append(entry)
    return writes


def model_outcome(attempt, words, job):
    """Model outcome of the attempt's code on channel row words under job."""
    channel = []
    for data in words:
        lanes = [data >> (8 * lane) & 0xFF for lane in range(ROWS_LANES)]
        channel += [value - 256 if value > 127 else value for value in lanes]
    rntis = [job["rnti"] >> (16 * r) & 0xFFFF for r in range(8)]
    result = scl_decode(channel, attempt.codeset, job["list_log"], job["mode"],
                        job["rnti_mask"], rntis)
    bits = as_bits(result.bits)[:len(attempt.expect["bits"])]
    return int(result.found), int(result.rnti_index), int(result.metric), bits


def outcome_with_row(attempt, row, word):
    """Model outcome of the attempt with one channel row replaced by word."""
    words = list(attempt.rows)
    words[row] = word
    return model_outcome(attempt, words, attempt.job)


async def start_after_done(bench, attempt, held, writes):
    """Offer the start with the held row in the cycle after done, then write the next fill."""
    assert bench.pending_armed and bench.cycle + 1 - bench.pending_rise >= GATE_WAKE_LEAD, (
        f"{attempt.label}: pending for fewer than {GATE_WAKE_LEAD} cycles at the start")
    bench.expect_start(attempt)
    job = pack(JOB_FIELDS, attempt.job)
    problems = []
    await bench.step(start=1, job=job, row=held)
    if not bench.last_ready:
        problems.append(f"{attempt.label}: start not taken in cycle {bench.cycle}, the cycle "
                        f"after the previous done")
        while not bench.last_ready:
            await bench.step(start=1, job=job)

    # Write the next fill from the cycle after the handshake
    writes = list(writes)
    await bench.step(**(writes.pop(0) if writes else {}))
    if attempt.start_cycle is None:
        raise AssertionError(f"{attempt.label}: start not taken with ready high")
    for entry in writes:
        await bench.step(**entry)
    return problems


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def row_at_start_after_done(dut):
    """Each start in the cycle after the previous done, one row of its fill in that cycle."""
    rng = random.Random(1109)
    bench = await setup(dut)
    natural, stride_a, stride_b = "natural", "operand a", "operand b"
    cases = ((30, 108, False, 1, None, None, None),
             (1, 32, True, 0, "last", 1.0, natural),
             (12, 72, False, 1, "first", 1.0, natural),
             (4, 30, True, 3, "first", 3.0, natural),
             (40, 64, False, 3, "last", 3.0, natural),
             (16, 128, False, 2, "last", 1.0, natural),
             (76, 256, False, 0, "first", 2.0, stride_b),
             (140, 300, False, 1, "first", 2.0, stride_a),
             (60, 128, False, 3, "first", 1.0, stride_a),
             (100, 864, False, 3, "half", -3.0, stride_b),
             (100, 216, False, 2, "last", 2.0, stride_a),
             (60, 432, False, 0, "first", 0.0, stride_b),
             (1, 32, True, 1, "first", 3.0, natural),
             (20, 60, False, 0, "last", 2.0, natural),
             (76, 256, False, 3, "half", 1.0, natural),
             (140, 1728, False, 2, "last", -6.0, stride_b),
             (4, 30, True, 2, "last", 3.0, natural),
             (12, 72, False, 2, "half", 1.0, natural),
             (60, 128, False, 0, "second", 1.0, natural),
             (90, 200, False, 1, "second", 2.0, natural),
             (16, 128, False, 1, "last", 2.0, stride_a),
             (30, 108, False, 2, "half", 1.0, stride_a),
             (8, 32, True, 3, "second", None, natural))
    chain = [make_attempt(rng, f"{place or 'lead'} row after done", payload, e, bcast=bcast,
                          list_log=list_log, snr_db=snr)
             for payload, e, bcast, list_log, place, snr, _ in cases]

    # Plan each fill, with a held row whose loss the model would see
    fills, helds = [None], [None]
    contents = [dict(enumerate(chain[0].rows)), {}]
    seen = set()
    for index in range(1, len(chain)):
        current, attempt = chain[index - 1], chain[index]
        place, order = cases[index][4], cases[index][6]
        row = held_row_of(attempt, place)
        writes = fill_while_running(current, attempt, row, order)
        assert len(writes) <= current.expect["cycles"], (
            f"{current.label}: C = {current.expect['cycles']} is too short for the next fill")
        buffer = contents[index % 2]
        expect = attempt.expect
        outcome = (expect["found"], expect["rnti_index"], expect["metric"], expect["bits"])
        assert outcome_with_row(attempt, row, buffer.get(row, 0)) != outcome, (
            f"{attempt.label}: the model gives the same outcome with row {row} left as its "
            f"buffer holds it")
        buffer.update(enumerate(attempt.rows))
        fills.append(writes)
        helds.append((row, attempt.rows[row]))
        seen |= {(attempt.codeset.N, place), (attempt.codeset.N, attempt.job["list_log"])}

    # Check every length with row 0, the last row and every list size
    wanted = {(n, item) for n in (32, 64, 128, 256, 512) for item in ("first", "last", 0, 1, 2, 3)}
    missing = wanted - seen
    assert not missing, f"no case for {sorted(missing, key=str)}"

    # Start the lead from idle, then every other attempt in the cycle after the previous done
    problems = []
    await bench.fill(chain[0])
    for index, attempt in enumerate(chain):
        writes = fills[index + 1] if index + 1 < len(chain) else ()
        if index == 0:
            await bench.start(attempt, writes)
        else:
            code = attempt.codeset
            dut._log.info("N = %d, E = %d (%s), L = %d: row %d of 0 to %d with the start, "
                          "its fill in %s order", code.N, code.E, code.rm,
                          1 << attempt.job["list_log"], helds[index][0], len(attempt.rows) - 1,
                          cases[index][6])
            problems += await start_after_done(bench, attempt, helds[index], writes)
            gap = attempt.start_cycle - chain[index - 1].done_cycle
            if gap != 1:
                problems.append(f"{attempt.label}: started {gap} cycles after the previous "
                                f"done, not 1")
        problems += await bench.wait_done(attempt)
    report(dut, problems, len(chain))


def stray_job(rng, jobs):
    """Random job word whose fields and RNTIs all differ from those of each job in jobs.

    A one-bit field that jobs hold at both values differs from the first job only.
    """
    values = {}
    for name, width in JOB_FIELDS:
        parts, size = (8, 16) if name == "rnti" else (1, width)
        value = 0
        for part in range(parts):
            taken = [job[name] >> (size * part) & ((1 << size) - 1) for job in jobs]
            if len(set(taken)) == 1 << size:
                taken = taken[:1]
            field = rng.getrandbits(size)
            while field in taken:
                field = rng.getrandbits(size)
            value |= field << (size * part)
        values[name] = value
    return pack(JOB_FIELDS, values)


class JobChurn:
    """Core bench stepper that drives a new stray job word in each cycle not given a job."""

    def __init__(self, bench, rng):
        self.bench, self.rng = bench, rng
        self.guard = []

    async def step(self, **values):
        if "job" not in values:
            values["job"] = stray_job(self.rng, self.guard)
        await self.bench.step(**values)

    async def start(self, attempt):
        """Drive the start with attempt's job in one cycle, in which the core must be ready."""
        bench = self.bench
        assert bench.pending_armed and bench.cycle + 1 - bench.pending_rise >= GATE_WAKE_LEAD, (
            f"{attempt.label}: pending for fewer than {GATE_WAKE_LEAD} cycles at the start")
        bench.expect_start(attempt)
        job = pack(JOB_FIELDS, attempt.job)
        await self.step(start=1, job=job)
        problems = []
        while not bench.last_ready:
            if not problems:
                problems.append(f"{attempt.label}: start not taken in cycle {bench.cycle}, "
                                f"ready low")
            await self.step(start=1, job=job)
        return problems

    async def wait_done(self, attempt, writes, offer=0):
        """Step to attempt's done while writing the next fill.

        With offer, start is also driven with stray job words from offer cycles before the
        model's done up to done. Ready must stay low in those cycles.
        """
        bench = self.bench
        bench.limit = bench.cycle + attempt.expect["cycles"] + 2 * DONE_SLACK
        while len(bench.done_seen) <= attempt.done_index:
            values = writes.pop(0) if writes else {}
            begun = attempt.start_cycle is not None
            if offer and begun and bench.cycle + 1 >= attempt.start_cycle + attempt.expect[
                    "cycles"] - offer:
                values["start"] = 1
            await self.step(**values)
            if values.get("start") and bench.last_ready:
                raise AssertionError(
                    f"{attempt.label}: start with a stray job word taken in cycle {bench.cycle}, "
                    f"{attempt.start_cycle + attempt.expect['cycles'] - bench.cycle} cycles "
                    f"before the model's done")
        cycle, _, result = bench.done_seen[attempt.done_index]
        attempt.done_cycle = cycle
        return bench.check(attempt, cycle, result)


def churn_chain(rng):
    """Attempts of the job churn test, each with the spacing of its start after the previous one.

    Each result field then depends on the job: the list size sets C, the RNTIs and mask decide
    the match, and noise blocks lose every path midway, with and without early termination.
    """
    cases = ((20, 108, False, 3, 0, "clean", "idle"),
             (60, 432, False, 2, 1, "clean", "back to back"),
             (140, 864, False, 3, 1, "noise", "early offer"),
             (12, 72, False, 1, 0, "wrong", "back to back"),
             (4, 30, True, 2, 1, "clean", "gap 3"),
             (40, 64, False, 0, 1, "clean", "late fill"),
             (76, 256, False, 3, 0, "weak", "back to back"),
             (30, 216, False, 0, 1, "noise", "back to back"),
             (100, 864, False, 1, 0, "wrong", "gap 1"),
             (8, 32, True, 3, 0, "clean", "back to back"),
             (16, 128, False, 2, 1, "clean", "gap 20"),
             (50, 432, False, 3, 1, "clean", "early offer"),
             (140, 1728, False, 2, 1, "noise", "back to back"),
             (1, 32, True, 0, 1, "clean", "late fill"),
             (45, 216, False, 3, 1, "wrong", "gap 7"),
             (90, 200, False, 2, 0, "weak", "back to back"),
             (35, 59, True, 1, 0, "clean", "early offer"),
             (60, 128, False, 3, 1, "noise", "back to back"),
             (140, 300, False, 0, 0, "clean", "gap 2"),
             (12, 108, False, 2, 1, "wrong", "late fill"),
             (100, 216, False, 1, 1, "weak", "back to back"),
             (20, 60, False, 3, 1, "noise", "back to back"),
             (76, 256, False, 2, 0, "weak", "early offer"),
             (16, 128, False, 0, 0, "clean", "back to back"),
             (40, 64, False, 1, 0, "noise", "late fill"))
    chain, spacings = [], []
    for payload, e, bcast, list_log, early_term, block, spacing in cases:
        channel, mask = None, None
        if block == "noise":
            channel = noise_channel(rng, construct(message_length(payload, bcast), e, bcast))
        if not bcast:
            mask = sum(1 << r for r in rng.sample(range(8), rng.randint(3, 6)))
        chain.append(make_attempt(rng, f"churn {block} {spacing}", payload, e, bcast=bcast,
                                  list_log=list_log, early_term=early_term, rnti_mask=mask,
                                  snr_db=1.0 if block == "weak" else None,
                                  wrong_rnti=block == "wrong", channel=channel))
        spacings.append(spacing)

    # Check that each fill fits in the decode that it overlaps
    for previous, attempt, spacing in zip(chain, chain[1:], spacings[1:]):
        fill = max(len(attempt.words), len(attempt.rows))
        if spacing in ("back to back", "early offer"):
            assert previous.expect["cycles"] >= max(fill, GATE_WAKE_LEAD + 1), (
                f"{previous.label}: C = {previous.expect['cycles']} is too short for the next "
                f"fill")

    # Check that a lost winner's RNTI changes the model's outcome
    for attempt in chain:
        expect = attempt.expect
        if expect["found"] and attempt.job["mode"] != MODE_BCAST:
            job = dict(attempt.job, rnti_mask=attempt.job["rnti_mask"] & ~(1 << expect[
                "rnti_index"]))
            outcome = (expect["found"], expect["rnti_index"], expect["metric"], expect["bits"])
            assert model_outcome(attempt, attempt.rows, job) != outcome, (
                f"{attempt.label}: the model gives the same outcome without RNTI "
                f"{expect['rnti_index']}")

    # Check the spread of lengths, list sizes, outcomes and spacings
    seen = {(attempt.codeset.N, attempt.job["list_log"]) for attempt in chain}
    assert {n for n, _ in seen} == {32, 64, 128, 256, 512}, sorted(seen)
    assert {size for _, size in seen} == {0, 1, 2, 3}, sorted(seen)
    found = [a for a in chain if a.expect["found"] and a.job["mode"] != MODE_BCAST]
    assert sum(a.expect["rnti_index"] > 0 for a in found) >= 4, "too few matches above RNTI 0"
    assert sum(not a.expect["found"] for a in chain) >= 6, "too few attempts without a match"
    for early_term in (0, 1):
        midway = [a for a in chain if a.pruned_at is not None
                  and a.job["early_term"] == early_term]
        assert len(midway) >= 2, f"too few attempts with early_term={early_term} lose every path"
    kinds = {spacing.split()[0] for spacing in spacings}
    assert kinds == {"idle", "back", "early", "gap", "late"}, kinds
    return chain, spacings


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def job_word_churn(dut):
    """Stray job words in every cycle but the start handshake, which must not reach a result."""
    rng = random.Random(1110)
    chain, spacings = churn_chain(rng)
    bench = await setup(dut)
    churn = JobChurn(bench, random.Random(1111))
    problems = []

    # Write the lead's fill from idle
    churn.guard = [chain[0].job]
    writes = bench.fill_cycles(chain[0])
    while writes or bench.cycle + 1 - bench.pending_rise < GATE_WAKE_LEAD:
        await churn.step(**(writes.pop(0) if writes else {}))

    for index, attempt in enumerate(chain):
        following = chain[index + 1] if index + 1 < len(chain) else None
        spacing = spacings[index + 1] if following else "last"
        code, job = attempt.codeset, attempt.job
        dut._log.info("N = %d, L = %d, early_term = %d, RNTI mask 0x%02x, started %s; "
                      "next start %s", code.N, 1 << job["list_log"], job["early_term"],
                      job["rnti_mask"], spacings[index], spacing)

        # Start, then write the next fill while the attempt runs
        churn.guard = [job, following.job] if following else [job]
        problems += await churn.start(attempt)
        overlap = following is not None and spacing != "late fill"
        writes = bench.fill_cycles(following) if overlap else []
        offer = 6 if spacing == "early offer" else 0
        problems += await churn.wait_done(attempt, writes, offer)
        if index and spacings[index] in ("back to back", "early offer"):
            gap = attempt.start_cycle - chain[index - 1].done_cycle
            if gap != 1:
                problems.append(f"{attempt.label}: started {gap} cycles after the previous "
                                f"done, not 1")
        if following is None:
            break

        # Leave the core idle with pending low, then raise pending ahead of a late fill
        churn.guard = [following.job, job]
        if spacing == "late fill":
            for _ in range(10):
                await churn.step()
            bench.arm_pending()
            for _ in range(8):
                await churn.step()
            writes = bench.fill_cycles(following)

        # Hold the next start for its gap, fill and wake lead
        gap = int(spacing.split()[1]) if spacing.startswith("gap") else 0
        idle = 0
        while writes or idle < gap or bench.cycle + 1 - bench.pending_rise < GATE_WAKE_LEAD:
            await churn.step(**(writes.pop(0) if writes else {}))
            idle += 1

    # Watch the idle core for a stray done
    churn.guard = [chain[-1].job]
    for _ in range(40):
        await churn.step()
    problems += [f"after the last attempt: {error}" for error in bench.errors]
    bench.errors.clear()
    stray = len(bench.done_seen) - len(chain)
    if stray:
        problems.append(f"{stray} done pulses more than the {len(chain)} attempts")
    report(dut, problems, len(chain))
