"""tk_top admission at the trigger check and at the lead"""

import dataclasses
import random

import numpy as np

import cocotb

from tk_env import (CCE_BEATS, MODE_BCAST, RECORD_BEATS, Candidate, Expected, Probe, Settings,
                    TopEnv, blocks_region, expect_list, list_work, rejection, saturate)
from tkmodel import timing
from tkmodel.records import STATUS

LEAD = timing.ADMIT_LEAD
SHORT_SYMBOL = 20
SEND_GAP = 12
BLOCKER_STEPS = 48

# Far ahead of D for each kind of list, so that its own rule decides it
FAR = {"too_many": 600, "deadline": 1000, "held": LEAD + 400}


@dataclasses.dataclass
class Region:
    """One region of a carrier, placed by the check cycle of its trigger (from the slot)."""
    carrier: int
    settings: Settings
    region: dict
    check: int
    label: str
    kind: str = "plain"
    earliest: int = None     # model's earliest decision when the list passes its check
    admitted: bool = False

    @property
    def beats(self):
        return CCE_BEATS * len(self.region)

    @property
    def first(self):
        return self.check - timing.TRIGGER_CHECK - self.beats + 1


def too_many_table(rntis, base):
    """Thirteen candidates at four sizes, 52 attempts."""
    return Settings(deadline=0, sizes=[20, 36, 12, 40], rntis=rntis, base=base, list_log=2,
                    candidates=[Candidate(c, 0, 0b1111) for c in range(13)])


def long_decode_table(rntis, base):
    """One attempt at K = 164, E = 432 and L = 8, which no plan fits in 1000 cycles."""
    return Settings(deadline=0, sizes=[140, 0, 0, 0], rntis=rntis, base=base, list_log=3,
                    candidates=[Candidate(0, 2, 0b0001)])


def small_table(rntis, base, size=30, al_code=0):
    return Settings(deadline=0, sizes=[size, 0, 0, 0], rntis=rntis, base=base, list_log=1,
                    candidates=[Candidate(0, al_code, 0b0001)])


def invalid_table(rntis, base, candidates=12):
    """Four attempts per candidate at payload size 0, all invalid, so nothing is decoded."""
    return Settings(deadline=0, sizes=[0, 0, 0, 0], rntis=rntis, base=base, list_log=0,
                    candidates=[Candidate(c, 0, 0b1111) for c in range(candidates)])


def attempts_of(settings):
    return timing.attempt_count(settings.mode, [(c.valid, c.size_mask)
                                                for c in settings.candidates])


def predict(regions):
    """Model outcome of every region: {carrier: (reason, decision cycle, window start)}.

    An admitted list must come with its commit in earliest. A list that passes its check
    is decided by its plan (kind "deadline") or must be undecided at its lead.
    """
    decisions = []
    for item in regions:
        deadline = item.settings.deadline
        count = attempts_of(item.settings)
        if item.admitted:
            decisions.append((item.earliest, 0, item.carrier, "admitted", deadline, count))
            continue
        reason = timing.trigger_check(item.check, deadline, True, False, count)
        if reason is not None:
            decisions.append((item.check, 1, item.carrier, reason, deadline, count))
            continue
        earliest = item.earliest
        if earliest is None:
            earliest = timing.earliest_decision(item.check, [(item.settings.mode, count)])
        outcome, decided = timing.settle(deadline, earliest, "DEADLINE")
        assert outcome == "UNDECIDED" or item.kind == "deadline", (
            f"{item.label}: could be decided before its lead")
        decisions.append((decided, 1, item.carrier, outcome, deadline, count))

    # One allocation port: by decision cycle, a commit first, then by carrier. A plan
    # rejection of an uncached list is decided at some cycle up to D - REJECT_LATENCY, so
    # its gap search starts at D whatever that cycle.
    plan = timing.Plan()
    outcome = {}
    for decided, kind, carrier, reason, deadline, count in sorted(decisions,
                                                                  key=lambda d: d[:3]):
        if kind == 0:
            window = (deadline, deadline + RECORD_BEATS * count)
            assert not plan.overlaps(window), f"carrier {carrier}: admitted window is taken"
            plan.windows.append(window)
            outcome[carrier] = (reason, decided, deadline)
            continue
        if reason == "DEADLINE":
            assert timing.before(decided, deadline - timing.REJECT_LATENCY + 1)
        outcome[carrier] = (reason, decided, plan.reject_window(decided, deadline)[0])
    return outcome


async def run_round(env, regions, label):
    """Commit, send every region on its cycle and check every record on its cycle."""
    dut = env.dut
    carriers = {item.carrier: item.settings for item in regions}
    assert len(carriers) == len(regions), f"{label}: one region per carrier"
    ordered = sorted(regions, key=lambda r: r.first)
    groups = [[ordered[0]]]
    for one, two in zip(ordered, ordered[1:]):
        if one.first + one.beats == two.first:
            groups[-1].append(two)
            continue
        assert one.first + one.beats + SEND_GAP <= two.first, (
            f"{one.label} and {two.label} meet on the LLR stream")
        groups.append([two])
    assert ordered[0].first >= 150, f"{label}: first region too close to the slot start"
    end = max(s.deadline for s in carriers.values()) + BLOCKER_STEPS * RECORD_BEATS + 200
    outcome = predict(regions)

    slot = await env.commit_stretched(carriers, end // 14 + 1)
    expected = []
    for item in regions:
        deadline = item.settings.deadline
        reason, decided, window = outcome[item.carrier]
        if reason == "admitted":
            records = expect_list(item.settings,
                                  {c: saturate(v) for c, v in item.region.items()},
                                  item.carrier, slot.count, item.label)
            expected += [Expected(r, slot.cycle + deadline + RECORD_BEATS * j,
                                  f"{item.label} record {j}") for j, r in enumerate(records)]
            dut._log.info("%s: check at D%+d, admitted, %d records from D", item.label,
                          item.check - deadline, len(records))
            continue
        dut._log.info("%s: check at D%+d, model %s decided at D%+d, record at D%+d", item.label,
                      item.check - deadline, reason, decided - deadline, window - deadline)
        expected.append(Expected(rejection(item.carrier, reason, slot.count,
                                           item.settings.list_log),
                                 slot.cycle + window, f"{item.label} {reason}"))

    # Regions in the order of their first beats, back to back where they touch
    start = len(env.records)
    for group in groups:
        lasts = len(env.llr_lasts)
        await env.send_at([env.region_frame(item.carrier, item.region) for item in group],
                          slot.cycle + group[0].first)
        seen = [cycle - slot.cycle for cycle, _ in env.llr_lasts[lasts:]]
        want = [item.first + item.beats - 1 for item in group]
        env.check(seen == want, f"{group[0].label}: last beats on {seen}, want {want}")
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + 300, label)
    env.timebase.symbol_cycles = SHORT_SYMBOL
    env.assert_clean()
    return slot, outcome


def place(regions, base=300, spacing=300):
    """Give each region's carrier its own D so that no two regions or records meet.

    Each region's check is given relative to D on entry and from the slot on return.
    """
    for index, item in enumerate(regions):
        item.settings.deadline = base + spacing * index + max(0, -item.check)
        item.check += item.settings.deadline
    return regions


def boundary_regions(kind, make, rntis, region, offsets):
    """Regions checked at offsets from D: a number, "far", or "plan" followed by the cycles
    from the lead to the decision of a list whose set is cached."""
    regions = []
    for carrier, offset in enumerate(offsets):
        settings = make(rntis, carrier)
        decided = None
        if offset == "far":
            check = -FAR[kind]
        elif isinstance(offset, str):
            after = int(offset.split()[1])
            plan = timing.cached_commit(0, settings.mode, attempts_of(settings),
                                        len(list_work(settings)))
            check = -LEAD + after - plan
            decided = plan + check
        else:
            check = offset
        regions.append(Region(carrier, settings, region, check,
                              f"{kind} list checked at D{check:+d}", kind, decided))
    regions = place(regions)
    for item in regions:
        if item.earliest is not None:
            item.earliest += item.settings.deadline
    return regions


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def boundaries(dut):
    """TOO_MANY and DEADLINE lists checked on each side of the lead and of D, and far ahead."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=131)
    rng = random.Random(131)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "admission boundaries")
    rntis = rng.sample(range(1, 1 << 16), 8)
    one = env.noise_region(range(1))
    four = env.noise_region(range(4))

    # The far DEADLINE list runs first and leaves its set in the cache. With the set cached,
    # a plan that rejects its list in the lead cycle keeps its reason, and one a cycle later
    # is too late.
    rounds = [("too_many", too_many_table, one, [-LEAD - 1, -LEAD, -1, 0]),
              ("too_many", too_many_table, one, [1, "far"]),
              ("deadline", long_decode_table, four, ["far", 1]),
              ("deadline", long_decode_table, four, [-LEAD - 1, -LEAD, -1, 0]),
              ("deadline", long_decode_table, four, ["plan 0", "plan 1"])]
    for kind, make, region, offsets in rounds:
        regions = boundary_regions(kind, make, rntis, region, offsets)
        await run_round(env, regions, f"{kind} lists at {offsets}")


async def held_round(env, rntis, blockers, ahead, label):
    """Blind lists of 48 invalid attempts, then a list checked ahead cycles before its lead."""
    one = env.noise_region(range(1))
    regions = []
    for index in range(blockers):
        settings = invalid_table(rntis, index)
        settings.deadline = 1200 + BLOCKER_STEPS * RECORD_BEATS * index
        check = 200 + (CCE_BEATS + SEND_GAP) * index
        regions.append(Region(index, settings, one, check, f"blocker {index}", admitted=True))
    held = Region(3, small_table(rntis, 3), one, 200 + (CCE_BEATS + SEND_GAP) * blockers,
                  label, "held")
    held.settings.deadline = held.check + ahead + LEAD
    held.earliest = timing.earliest_decision(
        regions[0].check, [(0, BLOCKER_STEPS)] * blockers + [(0, attempts_of(held.settings))])
    for item in regions:
        item.earliest = held.earliest - 1
    await run_round(env, regions + [held], label)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def undecided_held(dut):
    """Lists held behind 48-step expansions are rejected UNDECIDED at the lead."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=132)
    rng = random.Random(132)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "undecided lists")
    rntis = rng.sample(range(1, 1 << 16), 8)
    one = env.noise_region(range(1))

    # Checks at and after the lead meet LATE_TRIGGER before anything can hold them
    late = [Region(c, small_table(rntis, c), one, offset, f"held list checked at D{offset:+d}",
                   "held") for c, offset in enumerate((-LEAD, -1, 0, 1))]
    await run_round(env, place(late), "held lists at and after the lead")

    await held_round(env, rntis, 1, 1, f"held list checked at D - {LEAD + 1}")
    await held_round(env, rntis, 3, FAR["held"] - LEAD, f"held list checked at D - {FAR['held']}")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def four_at_the_lead(dut):
    """Four lists with new sets reach the lead in one cycle and get windows in carrier order."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=133)
    rng = random.Random(133)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "four lists at the lead")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Carrier 0 expands 48 valid attempts on four new sets and holds the other three, whose
    # regions follow its own back to back
    first = Settings(deadline=0, sizes=[20, 36, 52, 68], rntis=rntis, base=0, list_log=3,
                     candidates=[Candidate(c, 0, 0b1111) for c in range(12)])
    regions = [Region(0, first, env.noise_region(range(12)), 250, "carrier 0, 48 attempts")]
    for carrier, size in ((1, 30), (2, 40), (3, 50)):
        regions.append(Region(carrier, small_table(rntis, carrier, size),
                              env.noise_region(range(1)), 250 + CCE_BEATS * carrier,
                              f"carrier {carrier}, one attempt"))
    lead = regions[-1].check + 2
    deadline = lead + LEAD
    for item in regions:
        item.settings.deadline = deadline
        item.earliest = timing.earliest_decision(regions[0].check, [(0, BLOCKER_STEPS)])
    _, outcome = await run_round(env, regions, "four lists at one lead")
    starts = [outcome[c][2] - deadline for c in range(4)]
    assert starts == [0, 5, 10, 15], f"model windows {starts}"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def window_taken(dut):
    """Rejections whose gap at D is taken by an admitted window or an earlier rejection."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=134)
    rng = random.Random(134)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "rejection windows taken")
    rntis = rng.sample(range(1, 1 << 16), 8)
    one = env.noise_region(range(1))

    # Carrier 0 owns [D0, D0 + 40) with eight invalid attempts, committed long before the rest
    owner = Region(0, invalid_table(rntis, 0, candidates=2), one, 200, "eight invalid attempts",
                   admitted=True)
    owner.settings.deadline = 1000
    owner.earliest = 500
    many = Region(1, too_many_table(rntis, 1), one, 520, "TOO_MANY inside the window")
    many.settings.deadline = owner.settings.deadline + 5
    empty = Region(2, invalid_table(rntis, 2, candidates=0), one, 560,
                   "EMPTY on the next record's gap")
    empty.settings.deadline = owner.settings.deadline + 40
    late = Region(3, small_table(rntis, 3), one, 0, "LATE_TRIGGER landing in the window")
    late.settings.deadline = 620
    late.check = owner.settings.deadline + 10 - timing.REJECT_LATENCY
    _, outcome = await run_round(env, [owner, many, empty, late], "windows taken")
    starts = {c: outcome[c][2] - owner.settings.deadline for c in (1, 2, 3)}
    assert starts == {1: 40, 2: 45, 3: 50}, f"model windows {starts}"


def shortest_list(env, rng, noise, rntis, base):
    """Broadcast, A = 84, AL 1, L = 1, the shortest decode, with a block on CCE 0."""
    settings = Settings(deadline=0, sizes=[84, 0, 0, 0], rntis=rntis, base=base, list_log=0,
                        mode=MODE_BCAST, rnti_enable=0,
                        candidates=[Candidate(0, 0, 0b0001, 0x00)])
    region, sent = blocks_region(rng, noise, settings, [(0, (0, 0, 0, 0))], range(1), bcast=True)
    (cycles, al, n), = list_work(settings)
    assert (cycles, al, n) == (60, 1, 128), f"shortest decode is {cycles} cycles at N = {n}"
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, base, 0,
                          "shortest list")
    assert [r.status for r in records] == [STATUS["DETECTED"]], "the model misses the block"
    return settings, region, sent


def list_work_cached(settings):
    return [(c, al, n, True) for c, al, n in list_work(settings)]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def commit_at_lead(dut):
    """The shortest list commits exactly at D - ADMIT_LEAD and leaves on D, while a list held
    behind it is rejected UNDECIDED in the same cycle; one cycle less leaves it undecided."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=135)
    rng = random.Random(135)
    noise = np.random.default_rng(135)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "commit at the lead")
    probe = Probe(env)
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Warm the set cache with the same list and a deadline far out
    settings, region, sent = shortest_list(env, rng, noise, rntis, 0)
    warm = Region(0, settings, region, 200, "warm-up list", admitted=True)
    warm.settings.deadline = 1000
    warm.earliest = warm.check
    await run_round(env, [warm], "cache warm-up")

    # Commit exactly at the lead, and a one-attempt list held behind it reaches the same lead
    settings, region, sent = shortest_list(env, rng, noise, rntis, 0)
    exact = Region(0, settings, region, 200, "shortest list", admitted=True)
    exact.earliest = timing.cached_commit(exact.check, MODE_BCAST, 1, 1)
    exact.settings.deadline = exact.earliest + LEAD
    plan = timing.Plan().admit(exact.earliest + timing.DISPATCH_LEAD, exact.settings.deadline,
                               list_work_cached(settings), 1)
    assert plan.admitted and plan.last_end == exact.settings.deadline - timing.RESULT_LATENCY
    held = Region(1, small_table(rntis, 1), env.noise_region(range(1)),
                  exact.check + CCE_BEATS, "list held behind it", "held")
    held.settings.deadline = exact.settings.deadline
    assert timing.before(held.check, exact.earliest), "the held list is checked after the commit"
    held.earliest = timing.earliest_decision(exact.earliest, [(0, 1)])
    commits = len(probe.commits)
    slot, outcome = await run_round(env, [exact, held], "commit at the lead")
    assert outcome[1] == ("UNDECIDED", exact.earliest, exact.settings.deadline + RECORD_BEATS)
    seen = [(now - slot.dut_cycle) & timing.MASK32 for _, carrier, now in probe.commits[commits:]
            if carrier == 0]
    env.check(seen == [exact.earliest], f"shortest list committed at {seen} from the slot start, "
                                        f"model {exact.earliest}")
    env.assert_clean()

    # A deadline one cycle earlier puts the commit one cycle past the lead
    settings, region, sent = shortest_list(env, rng, noise, rntis, 0)
    short = Region(0, settings, region, 200, "shortest list one cycle short", "deadline")
    commit = timing.cached_commit(short.check, MODE_BCAST, 1, 1)
    short.settings.deadline = commit + LEAD - 1
    short.earliest = commit
    _, outcome = await run_round(env, [short], "commit one cycle past the lead")
    assert outcome[0] == ("UNDECIDED", commit - 1, short.settings.deadline)

