"""tk_top admission at the trigger check and at the lead"""

import cocotb

from tk_env import (CCE_BEATS, MODE_BCAST, RECORD_BEATS, SEND_GAP, Candidate, Probe, Settings,
                    Trigger, blocks_region, expect_list, list_work, run_round, saturate, start_env)
from tkmodel import timing
from tkmodel.records import STATUS

LEAD = timing.ADMIT_LEAD
SHORT_SYMBOL = 20
BLOCKER_STEPS = 48

# Far ahead of D for each kind of list, so that its own rule decides it
FAR = {"too_many": 600, "deadline": 1000, "held": LEAD + 400}


def region_trigger(carrier, settings, region, check, label, kind="plain", earliest=None,
                   admitted=False):
    """A trigger whose list, when it passes its check, is admitted (with its commit in
    earliest), decided by its plan (kind "deadline") or left undecided at its lead."""
    if admitted:
        decided = None if earliest is None else (earliest, earliest)
        return Trigger(carrier, settings, region, check, label, "admitted", decided)
    if earliest is None:
        earliest = timing.earliest_decision(check, [(settings.mode, attempts_of(settings))])
    if kind == "deadline":
        # A plan of an uncached list decides at some cycle up to the lead
        latest = timing.lead_cycle(settings.deadline)
        latest = earliest if timing.before(latest, earliest) else latest
        return Trigger(carrier, settings, region, check, label, "DEADLINE", (earliest, latest))
    return Trigger(carrier, settings, region, check, label, "UNDECIDED", (earliest, earliest))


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


def place(regions, base=300, spacing=300):
    """Give each region's carrier its own D so that no two regions or records meet.

    regions holds (carrier, settings, region, check from D, label, kind) on entry, and the
    triggers come back with their checks from the slot.
    """
    triggers = []
    for index, (carrier, settings, region, check, label, kind, earliest) in enumerate(regions):
        settings.deadline = base + spacing * index + max(0, -check)
        if earliest is not None:
            earliest += settings.deadline
        triggers.append(region_trigger(carrier, settings, region, check + settings.deadline,
                                       label, kind, earliest))
    return triggers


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
        regions.append((carrier, settings, region, check, f"{kind} list checked at D{check:+d}",
                        kind, decided))
    return place(regions)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def boundaries(dut):
    """TOO_MANY and DEADLINE lists checked on each side of the lead and of D, and far ahead."""
    env, rng, _ = await start_env(dut, 131, SHORT_SYMBOL, 60000, "admission boundaries")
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
    triggers = []
    check = 200 + (CCE_BEATS + SEND_GAP) * blockers
    held = small_table(rntis, 3)
    held.deadline = check + ahead + LEAD
    earliest = timing.earliest_decision(
        200, [(0, BLOCKER_STEPS)] * blockers + [(0, attempts_of(held))])
    for index in range(blockers):
        settings = invalid_table(rntis, index)
        settings.deadline = 1200 + BLOCKER_STEPS * RECORD_BEATS * index
        triggers.append(region_trigger(index, settings, one, 200 + (CCE_BEATS + SEND_GAP) * index,
                                       f"blocker {index}", earliest=earliest - 1, admitted=True))
    triggers.append(region_trigger(3, held, one, check, label, "held", earliest))
    await run_round(env, triggers, label)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def undecided_held(dut):
    """Lists held behind 48-step expansions are rejected UNDECIDED at the lead."""
    env, rng, _ = await start_env(dut, 132, SHORT_SYMBOL, 60000, "undecided lists")
    rntis = rng.sample(range(1, 1 << 16), 8)
    one = env.noise_region(range(1))

    # Checks at and after the lead meet LATE_TRIGGER before anything can hold them
    late = [(c, small_table(rntis, c), one, offset, f"held list checked at D{offset:+d}", "held",
             None) for c, offset in enumerate((-LEAD, -1, 0, 1))]
    await run_round(env, place(late), "held lists at and after the lead")

    await held_round(env, rntis, 1, 1, f"held list checked at D - {LEAD + 1}")
    await held_round(env, rntis, 3, FAR["held"] - LEAD, f"held list checked at D - {FAR['held']}")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def four_at_the_lead(dut):
    """A 48-attempt list left undecided at its lead keeps its first record's window, and
    three lists with the same D, rejected WINDOW at their checks, are handed over behind it
    one a cycle in carrier order."""
    env, rng, _ = await start_env(dut, 133, SHORT_SYMBOL, 40000, "four lists at the lead")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Carrier 0 expands 48 valid attempts on four new sets, and the other three regions
    # follow its own back to back
    first = Settings(deadline=0, sizes=[20, 36, 52, 68], rntis=rntis, base=0, list_log=3,
                     candidates=[Candidate(c, 0, 0b1111) for c in range(12)])
    tables = [(0, first, env.noise_region(range(12)), 250, "carrier 0, 48 attempts")]
    for carrier, size in ((1, 30), (2, 40), (3, 50)):
        tables.append((carrier, small_table(rntis, carrier, size), env.noise_region(range(1)),
                       250 + CCE_BEATS * carrier, f"carrier {carrier}, one attempt"))
    deadline = tables[-1][3] + 2 + LEAD
    earliest = timing.earliest_decision(250, [(0, BLOCKER_STEPS)])
    triggers = []
    for carrier, settings, region, check, label in tables:
        settings.deadline = deadline
        triggers.append(region_trigger(carrier, settings, region, check, label, "held",
                                       earliest))
    _, outcome = await run_round(env, triggers, "four lists at one lead")
    reasons = [o.reason for o in outcome]
    starts = [o.release - deadline for o in outcome]
    assert reasons == ["UNDECIDED"] + ["WINDOW"] * 3, f"model outcome {reasons}"
    assert starts == [0, 5, 10, 15], f"model windows {starts}"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def window_taken(dut):
    """Rejections whose gap at D is taken by an admitted window or an earlier rejection."""
    env, rng, _ = await start_env(dut, 134, SHORT_SYMBOL, 40000, "rejection windows taken")
    rntis = rng.sample(range(1, 1 << 16), 8)
    one = env.noise_region(range(1))

    # Carrier 0 owns [D0, D0 + 40) with eight invalid attempts from its check on
    owner = invalid_table(rntis, 0, candidates=2)
    owner.deadline = 1000
    many = too_many_table(rntis, 1)
    many.deadline = owner.deadline + 5
    empty = invalid_table(rntis, 2, candidates=0)
    empty.deadline = owner.deadline + 40
    late = small_table(rntis, 3)
    late.deadline = 620
    triggers = [region_trigger(0, owner, one, 200, "eight invalid attempts", earliest=500,
                               admitted=True),
                region_trigger(1, many, one, 520, "TOO_MANY inside the window"),
                region_trigger(2, empty, one, 560, "EMPTY on the next record's gap"),
                region_trigger(3, late, one, owner.deadline + 10 - timing.REJECT_LATENCY,
                               "LATE_TRIGGER landing in the window")]
    _, outcome = await run_round(env, triggers, "windows taken")
    starts = {c: outcome[c].release - owner.deadline for c in (1, 2, 3)}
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
    """The shortest list commits exactly at D - ADMIT_LEAD and leaves on D, while a list of
    the same D checked behind it is rejected WINDOW; one cycle less leaves it undecided."""
    env, rng, noise = await start_env(dut, 135, SHORT_SYMBOL, 40000, "commit at the lead")
    probe = Probe(env)
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Warm the set cache with the same list and a deadline far out
    settings, region, sent = shortest_list(env, rng, noise, rntis, 0)
    settings.deadline = 1000
    await run_round(env, [region_trigger(0, settings, region, 200, "warm-up list", earliest=200,
                                         admitted=True)], "cache warm-up")

    # Commit exactly at the lead, and a one-attempt list with the same D checked behind it
    settings, region, sent = shortest_list(env, rng, noise, rntis, 0)
    commit = timing.cached_commit(200, MODE_BCAST, 1, 1)
    settings.deadline = commit + LEAD
    plan = timing.Plan().admit(commit + timing.DISPATCH_LEAD, settings.deadline,
                               list_work_cached(settings), 1)
    assert plan.admitted and plan.last_end == settings.deadline - timing.RESULT_LATENCY
    other = small_table(rntis, 1)
    other.deadline = settings.deadline
    exact = region_trigger(0, settings, region, 200, "shortest list", earliest=commit,
                           admitted=True)
    held = region_trigger(1, other, env.noise_region(range(1)), 200 + CCE_BEATS,
                          "list with the same D", "held")
    commits = len(probe.commits)
    slot, outcome = await run_round(env, [exact, held], "commit at the lead")
    assert (outcome[1].reason, outcome[1].release) == ("WINDOW",
                                                       settings.deadline + RECORD_BEATS)
    seen = [(now - slot.dut_cycle) & timing.MASK32 for _, carrier, now in probe.commits[commits:]
            if carrier == 0]
    env.check(seen == [commit], f"shortest list committed at {seen} from the slot start, "
                                f"model {commit}")
    env.assert_clean()

    # A deadline one cycle earlier puts the commit one cycle past the lead
    settings, region, sent = shortest_list(env, rng, noise, rntis, 0)
    commit = timing.cached_commit(200, MODE_BCAST, 1, 1)
    settings.deadline = commit + LEAD - 1
    short = region_trigger(0, settings, region, 200, "shortest list one cycle short",
                           "deadline", commit)
    _, outcome = await run_round(env, [short], "commit one cycle past the lead")
    assert (outcome[0].reason, outcome[0].decided, outcome[0].release) == (
        "UNDECIDED", commit - 1, settings.deadline)
