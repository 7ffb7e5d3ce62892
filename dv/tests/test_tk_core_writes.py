"""Decoder core beside the other core's channel writes"""

import random

import cocotb

from test_tk_core import JOB_FIELDS, find_code, make_attempt, pack, report, setup
from test_tk_core_start import held_row_of, outcome_with_row, start_after_done

LENGTHS = (32, 64, 128, 256, 512)
SPARE_CYCLES = 8
ROW_VALUES = 32


class BusChurn:
    """Random data on the shared write bus in every cycle without this core's valid.

    The row is random too, except in a start handshake, where it is one that the first F reads.
    """

    def __init__(self, bench, rng):
        self.bench, self.rng = bench, rng
        self.width = len(bench.dut.rrec_core_wr_data)
        self.plain_drive = bench.drive
        bench.drive = self.drive
        self.wrote = False
        self.counts = dict(churned=0, after_write=0, handshake=0, decoding=0)
        self.operands = dict(a=0, b=0)

    def handshake(self, values):
        """True when this cycle's start is taken, ready being a register output."""
        ready = self.bench.dut.core_sched_start_ready.value
        return bool(values.get("start")) and ready.is_resolvable and int(ready) == 1

    def first_row(self, attempt):
        """Random row of operand a or b of the first F's first chunk (row 0, 1, N/32 or N/32+1)."""
        rows = len(attempt.rows)
        half = rows // 2
        row = self.rng.choice(sorted({0, 1, half, half + 1} & set(range(rows))))
        self.operands["a" if row < half else "b"] += 1
        return row

    def drive(self, values):
        bench = self.bench
        self.plain_drive(values)
        wrote, self.wrote = self.wrote, values.get("row") is not None
        if self.wrote:
            return

        # Leave the valid low on a row that a forwarding flag formed without it would take
        if self.handshake(values):
            row = self.first_row(bench.pending_start)
            self.counts["handshake"] += 1
        else:
            row = self.rng.randrange(ROW_VALUES)
        bench.dut.rrec_core_wr_row.value = row
        bench.dut.rrec_core_wr_data.value = self.rng.getrandbits(self.width)
        self.counts["churned"] += 1
        self.counts["after_write"] += wrote
        self.counts["decoding"] += bench.running is not None

    def check(self, dut, both_operands=False):
        counts = self.counts
        dut._log.info("bus noise in %d cycles: %d right after a write, %d in a start handshake "
                      "(%d on operand a, %d on operand b of the first F), %d while decoding",
                      counts["churned"], counts["after_write"], counts["handshake"],
                      self.operands["a"], self.operands["b"], counts["decoding"])
        missing = [name for name, count in counts.items() if not count]
        if both_operands:
            missing += [f"handshake on operand {name}" for name, count in self.operands.items()
                        if not count]
        assert not missing, f"no bus noise in the cycles {missing}"


def spread_fill(rng, attempt, held_row, longest_gap, budget=None, shuffle=False):
    """Per-cycle writes of one fill, a set word a cycle and the rows after random gaps."""
    rows = [row for row in range(len(attempt.rows)) if row != held_row]
    if shuffle:
        rng.shuffle(rows)
    gaps = [rng.randint(0, longest_gap) for _ in rows]

    # Trim the longest gaps until the rows fit the budget
    if budget is not None:
        assert max(len(attempt.words), len(rows)) <= budget, (
            f"{attempt.label}: no room for the fill in {budget} cycles")
        while len(rows) + sum(gaps) > budget:
            gaps[gaps.index(max(gaps))] -= 1

    writes = [dict(word=(index, word)) for index, word in enumerate(attempt.words)]
    cycle = -1
    for row, gap in zip(rows, gaps):
        cycle += gap + 1
        while len(writes) <= cycle:
            writes.append({})
        writes[cycle]["row"] = (row, attempt.rows[row])
    return writes


def weak_held_row(rng, attempt, row, stale):
    """Name the stand-in for the held row that the model would not notice, if any."""
    expect = attempt.expect
    outcome = (expect["found"], expect["rnti_index"], expect["metric"], expect["bits"])
    for name, word in (("the row the buffer held", stale),
                       ("random data", rng.getrandbits(8 * 16))):
        if outcome_with_row(attempt, row, word) == outcome:
            return name
    return None


def fits(previous, attempt, start):
    """True when the fill can be written while previous decodes, before a start at its done."""
    if start not in ("done", "early"):
        return True
    need = max(len(attempt.words), len(attempt.rows)) + SPARE_CYCLES
    return previous.expect["cycles"] >= need


def plan_chain(rng, chain, places, starts, gaps, strict):
    """Held row, per-cycle fill and start of every attempt, each fill bound for the idle buffer."""
    plans = []
    contents = [{}, {}]
    for index, attempt in enumerate(chain):
        place, start = places[index], starts[index]
        held_row = None if place is None else held_row_of(attempt, place)
        buffer = contents[index % 2]

        # Keep a held row only where the model tells its loss
        if held_row is not None:
            weak = weak_held_row(rng, attempt, held_row, buffer.get(held_row, 0))
            if weak and strict:
                raise AssertionError(f"{attempt.label}: the model gives the same outcome with "
                                     f"row {held_row} replaced by {weak}")
            if weak:
                place = held_row = None
        buffer.update(enumerate(attempt.rows))

        budget = None
        if index:
            previous = chain[index - 1]
            if not fits(previous, attempt, start):
                assert not strict, (f"{attempt.label}: C = {previous.expect['cycles']} before it "
                                    f"is too short for its fill")
                start = rng.randint(0, 12)
            if start in ("done", "early"):
                budget = previous.expect["cycles"] - SPARE_CYCLES
        writes = spread_fill(rng, attempt, held_row, gaps[index], budget,
                             shuffle=not strict and rng.random() < 0.5)
        held = None if held_row is None else (held_row, attempt.rows[held_row])
        plans.append(dict(place=place, held=held, writes=writes, start=start, gap=gaps[index]))
    return plans


async def reach_start(bench, previous, attempt, start):
    """Run the attempt before to its done, offering the next start early or idling after it."""
    if start == "early":
        job = pack(JOB_FIELDS, attempt.job)
        while len(bench.done_seen) <= previous.done_index:
            await bench.step(start=1, job=job)
    problems = await bench.wait_done(previous)
    if isinstance(start, int):
        for _ in range(start):
            await bench.step()
    return problems


async def run_chain(bench, chain, plans):
    """Fill and start the lead from idle, then each attempt as planned."""
    dut = bench.dut
    problems = []
    for entry in plans[0]["writes"]:
        await bench.step(**entry)
    await bench.wake()

    for index, attempt in enumerate(chain):
        plan = plans[index]
        following = plans[index + 1]["writes"] if index + 1 < len(chain) else ()
        if index:
            problems += await reach_start(bench, chain[index - 1], attempt, plan["start"])

        code = attempt.codeset
        held = "no row" if plan["held"] is None else f"row {plan['held'][0]} ({plan['place']})"
        start = plan["start"] if index else "from idle"
        if isinstance(start, int):
            start = f"{start} cycles after done or fill"
        dut._log.info("N = %d, E = %d (%s), L = %d: %s of 0 to %d with the start, gaps up to "
                      "%d, start %s", code.N, code.E, code.rm, 1 << attempt.job["list_log"],
                      held, len(attempt.rows) - 1, plan["gap"], start)
        problems += await start_after_done(bench, attempt, plan["held"], following)

        # Check a start offered at done is taken in the cycle after it
        if index and plan["start"] in ("done", "early"):
            gap = attempt.start_cycle - chain[index - 1].done_cycle
            if gap != 1:
                problems.append(f"{attempt.label}: started {gap} cycles after the previous "
                                f"done, not 1")
    problems += await bench.wait_done(chain[-1])
    return problems


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def rows_at_start_with_bus_noise(dut):
    """Last row, row 0 or row N/32 in the start cycle, random bus data around every write."""
    rng = random.Random(1121)
    bench = await setup(dut)
    churn = BusChurn(bench, random.Random(1122))
    cases = ((76, 256, False, 3, None, 1.0, None, 2),
             (1, 32, True, 1, "last", -1.0, "done", 0),
             (12, 72, False, 1, "first", 1.0, 3, 3),
             (4, 30, True, 3, "first", 5.0, "done", 0),
             (40, 64, False, 3, "last", 6.0, 0, 2),
             (16, 128, False, 2, "last", 1.0, "early", 0),
             (60, 128, False, 3, "first", 1.0, "done", 3),
             (100, 864, False, 3, "half", -3.0, "early", 0),
             (76, 256, False, 0, "first", 2.0, "done", 4),
             (100, 216, False, 2, "last", 2.0, "early", 2),
             (140, 1728, False, 2, "first", -6.0, 5, 0),
             (140, 300, False, 1, "last", 2.0, "done", 5),
             (20, 60, False, 0, "half", 2.0, "early", 1),
             (8, 32, True, 3, "half", None, "done", 0),
             (30, 108, False, 2, "last", 1.0, 2, 3),
             (90, 200, False, 3, "half", 1.0, "done", 0),
             (35, 59, True, 2, "last", 3.0, "early", 2))
    chain = [make_attempt(rng, f"{place or 'lead'} row with noise", payload, e, bcast=bcast,
                          list_log=list_log, snr_db=snr)
             for payload, e, bcast, list_log, place, snr, _, _ in cases]
    places = [case[4] for case in cases]
    plans = plan_chain(rng, chain, places, [case[6] for case in cases],
                       [case[7] for case in cases], strict=True)

    # Check every length with row 0 and the last row held
    seen = {(attempt.codeset.N, place) for attempt, place in zip(chain, places)}
    missing = {(n, place) for n in LENGTHS for place in ("first", "last")} - seen
    assert not missing, f"no case for {sorted(missing)}"

    problems = await run_chain(bench, chain, plans)
    churn.check(dut)
    report(dut, problems, len(chain))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def rows_with_gaps(dut):
    """Rows after random gaps with random bus data between them, at N = 32 to 512."""
    rng = random.Random(1123)
    bench = await setup(dut)
    churn = BusChurn(bench, random.Random(1124))
    count = 20
    chain, places, starts, gaps = [], [], [], []
    for index in range(count):
        target = LENGTHS[index % len(LENGTHS)]
        bcast = target == 32 or rng.random() < 0.2

        # Draw again a few times for a block that the model decodes
        for _ in range(4):
            payload, e = find_code(rng, target, bcast)
            attempt = make_attempt(rng, f"gapped {index}", payload, e, bcast=bcast,
                                   list_log=index % 4, early_term=rng.getrandbits(1),
                                   snr_db=rng.choice([None, 3.0, 2.0, 1.0, 0.0]))
            if attempt.expect["found"]:
                break
        chain.append(attempt)
        places.append(rng.choice([None, None, "first", "half", "last"]))
        starts.append(rng.choice(["done", "early", rng.randint(0, 40)]))
        gaps.append(rng.choice([1, 2, 4, 8, 16]))
    plans = plan_chain(rng, chain, places, starts, gaps, strict=False)

    # Check every length and list size
    seen = {(attempt.codeset.N, attempt.job["list_log"]) for attempt in chain}
    assert {n for n, _ in seen} == set(LENGTHS) and {log for _, log in seen} == set(range(4)), (
        f"lengths and list sizes seen: {sorted(seen)}")
    held = sum(plan["held"] is not None for plan in plans)
    dut._log.info("%d of %d attempts with a row in the start cycle", held, count)

    problems = await run_chain(bench, chain, plans)

    # Check that start handshakes met noise on rows of both operands of the first F
    churn.check(dut, both_operands=True)
    report(dut, problems, count)
