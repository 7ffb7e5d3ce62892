"""tk_top release windows taken at the trigger check"""

from tk_env import (CCE_BEATS, MODE_BCAST, MODE_BLIND, MODE_KNOWN, PLAN_LEAD, RECORD_BEATS,
                    Candidate, Expected, Planner, Probe, Settings, Trigger, blocks_region,
                    entry_case, expand, expect_list, input_error_count, list_work, plan_span,
                    predict, reject_count, rejection, run_round, saturate, small_slot, start_env)
from tkmodel import timing
from tkmodel.records import STATUS

LEAD = timing.ADMIT_LEAD
SHORT_SYMBOL = 20
REGION_AT = 200
SEND_AFTER = 20
STRAY_CARRIER = 1


case = entry_case("top_window_own_", 120)


def known_list(rntis, base, list_log=3):
    """One known-candidate attempt at A = 20 on CCE 0."""
    return Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=base, list_log=list_log,
                    mode=MODE_KNOWN, candidates=[Candidate(0, 0, 0b0001)])


def shortest_list(rntis, base):
    """Broadcast, A = 84, AL 1, L = 1: the shortest decode of any attempt."""
    return Settings(deadline=0, sizes=[84, 0, 0, 0], rntis=rntis, base=base, list_log=0,
                    mode=MODE_BCAST, rnti_enable=0, candidates=[Candidate(0, 0, 0b0001, 0x00)])


def one_attempt(rntis, base):
    return Settings(deadline=0, sizes=[30, 0, 0, 0], rntis=rntis, base=base, list_log=1,
                    candidates=[Candidate(0, 0, 0b0001)])


def invalid_list(rntis, base, candidates):
    """Four attempts per candidate at payload size 0, none decoded."""
    return Settings(deadline=0, sizes=[0, 0, 0, 0], rntis=rntis, base=base, list_log=0,
                    candidates=[Candidate(c, 0, 0b1111) for c in range(candidates)])


def full_list(rntis, base):
    """48 attempts: candidates 0 to 2 decode at A = 20, the rest have AL code 5."""
    return Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=base, list_log=1,
                    candidates=[Candidate(c, 0 if c < 3 else 5, 0b1111) for c in range(12)])


def cached_work(settings):
    return [(c, al, n, True) for c, al, n in list_work(settings)]


def cached_commit(settings, check):
    attempts = len(expand(settings))
    return timing.cached_commit(check, settings.mode, attempts, len(list_work(settings)))


def worst_end(settings, now):
    """Latest planned end plus RESULT_LATENCY of a list planned alone on cycle now with
    every set generated."""
    return plan_span(settings, now)


async def warm_known_list(env, rng, noise, rntis, carrier):
    """Run the carrier's known-candidate list once with a far deadline, so that its set is
    cached. Returns the list and its check cycle."""
    settings = known_list(rntis, carrier)
    check = REGION_AT + CCE_BEATS - 1 + timing.TRIGGER_CHECK
    settings.deadline = worst_end(settings, check + PLAN_LEAD) + 200
    region, sent = block_region(rng, noise, settings)
    await run_round(env, [Trigger(carrier, settings, region, check, "warm-up list", sent=sent)],
                    "cache warm-up")
    return settings, check


def cached_plan(settings, check):
    """Commit cycle of the cached list checked on check, and its plan without a deadline."""
    commit = cached_commit(settings, check)
    plan = timing.Plan().admit(commit + timing.DISPATCH_LEAD, 1 << 20, cached_work(settings), 1)
    return commit, plan


def commits_of(probe, slot, carrier, since):
    return [(now - slot.dut_cycle) & timing.MASK32 for _, who, now in probe.commits[since:]
            if who == carrier]


def block_region(rng, noise, settings, cce=0, bcast=False):
    """One CCE with a block for candidate 0 on it."""
    region, sent = blocks_region(rng, noise, settings, [(0, (cce, 0, 0, 0))], range(cce + 1),
                                 bcast=bcast)
    return region, sent


@case
async def stray_in_flight(dut):
    """A stray trigger of a carrier is rejected IN_FLIGHT while the carrier's list expands,
    plans, dispatches and waits for its release; the list is admitted every time and the
    stray's record follows the list's window."""
    env, rng, noise = await start_env(dut, 141, SHORT_SYMBOL, 80000, "stray triggers")
    probe = Probe(env)
    rntis = rng.sample(range(1, 1 << 16), 8)
    settings, _, _ = small_slot(rng, noise, rntis)
    settings.base = STRAY_CARRIER
    region_cces = 32
    check = REGION_AT + CCE_BEATS * region_cces - 1 + timing.TRIGGER_CHECK
    records_done = worst_end(settings, check + 3 * PLAN_LEAD)
    settings.deadline = records_done + 400
    commit = cached_commit(settings, check)
    dut._log.info("list checked at %d, D = %d, cached commit at %d", check, settings.deadline,
                  commit)

    # The first round is cold, so only its last phase has a known cycle. The others run on
    # the sets it leaves in the cache.
    phases = [("records wait", settings.deadline - 200),
              ("expands", check + CCE_BEATS),
              ("plans", commit - 2),
              ("dispatches", commit + 20)]
    assert records_done < settings.deadline - 200, "records not ready before the stray"
    for phase, stray_check in phases:
        _, region, sent = small_slot(rng, noise, rntis)
        listed = Trigger(STRAY_CARRIER, settings, region, check, f"list, stray {phase}",
                         sent=sent)
        stray = Trigger(STRAY_CARRIER, settings, env.noise_region(range(1)), stray_check,
                        f"stray while the list {phase}")
        commits, fired, dones = len(probe.commits), len(probe.triggers), len(probe.dones)
        slot, outcome = await run_round(env, [listed, stray], f"stray while the list {phase}")
        env.check(outcome[0].reason == "admitted" and outcome[1].reason == "IN_FLIGHT",
                  f"{phase}: model outcome {outcome}")
        env.check(outcome[1].release == settings.deadline + RECORD_BEATS * listed.count,
                  f"{phase}: model puts the stray at D{outcome[1].release - settings.deadline:+d}")

        # Check that the stray met the phase it was meant for
        seen = commits_of(probe, slot, STRAY_CARRIER, commits)
        bank = [b for _, who, b in probe.triggers[fired:] if who == STRAY_CARRIER][0]
        done = [cycle - slot.cycle for cycle, who, b in probe.dones[dones:]
                if who == STRAY_CARRIER and b == bank]
        dut._log.info("%s: commit at %s, list-done events at %s, stray checked at %d", phase,
                      seen, done, stray_check)
        if phase == "plans":
            env.check(seen == [commit], f"list committed at {seen}, model {commit}")
        if phase == "dispatches":
            env.check(seen == [commit] and max(done) > stray_check,
                      f"list committed at {seen} and done at {done}, stray at {stray_check}")
        if phase == "records wait":
            env.check(len(seen) == 1 and seen[0] < stray_check and max(done) < stray_check,
                      f"list committed at {seen} and done at {done}, stray at {stray_check}")
    env.assert_clean()


def packed_round(rntis, env, rng, noise, intruder, d0):
    """Carrier 0 owns [D0, D0 + 240), carrier 1 [D1, D1 + 240) and carrier 2 starts at
    D2, with D1 = D0 + 240 and D2 = D1 + 240. The intruder is checked before carrier 1."""
    first, second = full_list(rntis, 0), invalid_list(rntis, 1, 12)
    third, region2, sent2 = small_slot(rng, noise, rntis)
    third.base = 2
    region0, sent0 = blocks_region(rng, noise, first, [(0, (0, 0, 0, 1)), (2, (2, 0, 0, 3))],
                                   range(12))
    check0 = REGION_AT + CCE_BEATS * 12 - 1 + timing.TRIGGER_CHECK
    check2 = check0 + SEND_AFTER + CCE_BEATS * 32
    first.deadline, second.deadline, third.deadline = d0, d0 + 240, d0 + 480
    triggers = [Trigger(0, first, region0, check0, "carrier 0, 48 attempts", sent=sent0),
                Trigger(2, third, region2, check2, "carrier 2, three attempts", sent=sent2)]
    if intruder == "stray":
        triggers.append(Trigger(0, first, env.noise_region(range(1)), d0 - 140,
                                "stray of carrier 0"))
    else:
        other = one_attempt(rntis, 3)
        other.deadline = d0 if intruder == "late" else d0 + 50
        triggers.append(Trigger(3, other, env.noise_region(range(1)), d0 - 140,
                                f"carrier 3, {'late' if intruder == 'late' else 'in a window'}"))
    triggers.append(Trigger(1, second, env.noise_region(range(1)), d0 - 120,
                            "carrier 1, 48 attempts"))
    return triggers


@case
async def packed_deadlines(dut):
    """With deadlines packed back to back, a check rejection before carrier 1's check
    (an IN_FLIGHT stray, a late trigger or a window conflict) leaves carrier 1's deadline
    free, and its record goes after every list's window."""
    env, rng, noise = await start_env(dut, 142, SHORT_SYMBOL, 80000, "packed deadlines")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # D0 leaves room for carriers 0 and 2 planned one after the other with every set
    # generated, each from two planning leads after its check
    check0 = REGION_AT + CCE_BEATS * 12 - 1 + timing.TRIGGER_CHECK
    planner = Planner()
    d0 = planner.admit(check0 + 2 * PLAN_LEAD, full_list(rntis, 0), slack=200)
    check2 = check0 + SEND_AFTER + CCE_BEATS * 32
    d2 = planner.admit(check2 + 2 * PLAN_LEAD, small_slot(rng, noise, rntis)[0], slack=200)
    d0 = max(d0, d2 - 480)
    for intruder in ("stray", "late", "window"):
        triggers = packed_round(rntis, env, rng, noise, intruder, d0)
        c1 = triggers[-1]
        c1_commit = timing.cached_commit(c1.check, MODE_BLIND, 48, 0)
        assert c1_commit < timing.lead_cycle(c1.due), "carrier 1 cannot commit before its lead"

        # Under allocation at the decision the intruder's gap would be carrier 1's D
        intruder_item = triggers[2]
        earliest = timing.earliest_release(intruder_item.check, intruder_item.due)
        assert timing.first_free([(d0, d0 + 240)], earliest) == c1.due
        _, outcome = await run_round(env, triggers, f"packed deadlines, {intruder}")
        reasons = [o.reason for o in outcome]
        want = {"stray": "IN_FLIGHT", "late": "LATE_TRIGGER", "window": "WINDOW"}[intruder]
        env.check(reasons == ["admitted", "admitted", want, "admitted"],
                  f"{intruder}: model outcome {reasons}")
        env.check(outcome[2].release == d0 + 480 + RECORD_BEATS * triggers[1].count,
                  f"{intruder}: model puts the record at D0{outcome[2].release - d0:+d}")
    env.assert_clean()


@case
async def checks_at_the_lead(dut):
    """Checks at D - ADMIT_LEAD - 1, D - ADMIT_LEAD and D - 1: the first passes and is
    rejected UNDECIDED at the lead, the others are rejected LATE_TRIGGER."""
    env, rng, _ = await start_env(dut, 143, SHORT_SYMBOL, 40000, "checks at the lead")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # D = 10,000 for the check at D - 1, the others 300 and 600 cycles before
    triggers = []
    for carrier, (deadline, offset) in enumerate(((9400, -LEAD - 1), (9700, -LEAD),
                                                  (10000, -1))):
        settings = one_attempt(rntis, carrier)
        settings.candidates = [Candidate(0, 0, 0b0001), Candidate(0, 1, 0b0001)]
        settings.deadline = deadline
        triggers.append(Trigger(carrier, settings, env.noise_region(range(2)), deadline + offset,
                                f"carrier {carrier} checked at D{offset:+d}", plan="UNDECIDED"))
    first = triggers[0]
    assert timing.before(first.due - LEAD, timing.earliest_decision(
        first.check, [(MODE_BLIND, first.count)])), "the first list could be decided in time"
    _, outcome = await run_round(env, triggers, "checks at the lead")
    reasons = [o.reason for o in outcome]
    env.check(reasons == ["UNDECIDED", "LATE_TRIGGER", "LATE_TRIGGER"], f"model {reasons}")
    env.check([o.release - t.due for o, t in zip(outcome, triggers)] == [0, 0, 63],
              f"model releases {[o.release for o in outcome]}")
    env.assert_clean()


@case
async def result_latency(dut):
    """A one-attempt known-candidate list whose last planned end plus RESULT_LATENCY is
    exactly D is admitted and detects on D; with D one cycle earlier it is rejected
    DEADLINE and its record leaves on D."""
    env, rng, noise = await start_env(dut, 144, SHORT_SYMBOL, 40000, "result latency")
    probe = Probe(env)
    rntis = rng.sample(range(1, 1 << 16), 8)
    carrier = 2
    settings, check = await warm_known_list(env, rng, noise, rntis, carrier)

    # Take the exact deadline from the cached commit
    commit, plan = cached_plan(settings, check)
    exact = plan.last_end + timing.RESULT_LATENCY
    assert exact - 1 - LEAD >= commit, "one cycle less would leave the list undecided"
    dut._log.info("commit at %d, last end at %d, exact D = %d", commit, plan.last_end, exact)
    for deadline, outcome_wanted in ((exact, "admitted"), (exact - 1, "DEADLINE")):
        settings.deadline = deadline
        region, sent = block_region(rng, noise, settings)
        view = {c: saturate(v) for c, v in region.items()}
        model = expect_list(settings, view, carrier, 0, "model")
        assert [r.status for r in model] == [STATUS["DETECTED"]], "the model misses the block"
        item = Trigger(carrier, settings, region, check, f"list with D = {deadline}",
                       plan=outcome_wanted, decided=(commit, commit), sent=sent)
        commits = len(probe.commits)
        slot, outcome = await run_round(env, [item], f"D = last end + {deadline - plan.last_end}")
        env.check(outcome[0].reason == outcome_wanted and outcome[0].release == deadline,
                  f"model outcome {outcome}")
        seen = commits_of(probe, slot, carrier, commits)
        if outcome_wanted == "admitted":
            env.check(seen == [commit], f"list committed at {seen}, model {commit}")
    env.assert_clean()


@case
async def rejected_after_check(dut):
    """A list rejected DEADLINE by its plan and one rejected UNDECIDED by the lead each
    leave their record on D and give the rest of their window to a list checked after."""
    env, rng, noise = await start_env(dut, 145, SHORT_SYMBOL, 60000, "rejections after the check")
    rntis = rng.sample(range(1, 1 << 16), 8)
    takers = {1: shortest_list(rntis, 1), 3: shortest_list(rntis, 3)}

    # Warm the set cache with both takers
    warm = []
    for index, (carrier, settings) in enumerate(takers.items()):
        settings.deadline = 1200 + 100 * index
        region, sent = block_region(rng, noise, settings, bcast=True)
        warm.append(Trigger(carrier, settings, region, 300 + 40 * index,
                            f"warm-up carrier {carrier}", sent=sent))
    await run_round(env, warm, "cache warm-up")

    # Carrier 0: sixteen AL 2 attempts at K = 164, L = 8 on one set, checked 1000 before D
    missing = Settings(deadline=0, sizes=[140, 0, 0, 0], rntis=rntis, base=0, list_log=3,
                       candidates=[Candidate(2 * c, 1, 0b0001) for c in range(16)])
    held = invalid_list(rntis, 2, 3)
    d0 = 1400
    d2 = d0 + 400
    missing.deadline, held.deadline = d0, d2
    takers[1].deadline, takers[3].deadline = d0 + 50, d2 + 40
    check0 = d0 - 1000
    earliest = timing.earliest_decision(check0, [(MODE_BLIND, 16)])
    best = timing.Plan().admit(earliest + timing.DISPATCH_LEAD, d0, cached_work(missing), 16)
    assert not best.admitted, "carrier 0's plan could meet D"

    triggers = [Trigger(0, missing, env.noise_region(range(32)), check0, "carrier 0 missing D",
                        plan="DEADLINE", decided=(earliest, timing.lead_cycle(d0))),
                Trigger(2, held, env.noise_region(range(1)), d2 - LEAD - 1,
                        "carrier 2 checked at D - 145", plan="UNDECIDED")]
    for carrier, check, owner in ((1, d0 - LEAD + 6, triggers[0]), (3, d2 - LEAD + 6,
                                                                   triggers[1])):
        settings = takers[carrier]
        region, sent = block_region(rng, noise, settings, bcast=True)
        commit = cached_commit(settings, check)
        plan = timing.Plan().admit(commit + timing.DISPATCH_LEAD, settings.deadline,
                                   cached_work(settings), 1)
        assert plan.admitted and commit <= timing.lead_cycle(settings.deadline), (
            f"carrier {carrier} cannot be admitted")
        whole = timing.list_window(owner.due, owner.count)
        assert timing.overlap(whole, timing.list_window(settings.deadline, 1)), (
            f"carrier {carrier}'s window lies outside the freed part")
        triggers.append(Trigger(carrier, settings, region, check,
                                f"carrier {carrier} in the freed window", plan="admitted",
                                decided=(commit, commit), sent=sent))
    _, outcome = await run_round(env, triggers, "rejections after the check")
    reasons = [o.reason for o in outcome]
    env.check(reasons == ["DEADLINE", "UNDECIDED", "admitted", "admitted"], f"model {reasons}")
    env.check([o.release for o in outcome[:2]] == [d0, d2],
              f"model releases {[o.release for o in outcome]}")
    env.assert_clean()


@case
async def consecutive_checks(dut):
    """Triggers checked in consecutive cycles: the second overlaps the first's window and is
    rejected WINDOW, the third touches it and is admitted."""
    env, rng, noise = await start_env(dut, 146, SHORT_SYMBOL, 40000, "consecutive checks")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Carrier 0 sends a whole region; carriers 1 and 2 one beat each, right behind it
    first, region, sent = small_slot(rng, noise, rntis)
    check = REGION_AT + CCE_BEATS * 32 - 1 + timing.TRIGGER_CHECK
    first.deadline = worst_end(first, check + PLAN_LEAD) + 200
    second = one_attempt(rntis, 1)
    second.deadline = first.deadline + RECORD_BEATS
    third = Settings(deadline=first.deadline + RECORD_BEATS * len(expand(first)),
                     sizes=[20, 36, 0, 0], rntis=rntis, base=2, list_log=1,
                     candidates=[Candidate(0, 0, 0b0011)])
    triggers = [Trigger(0, first, region, check, "carrier 0", sent=sent),
                Trigger(1, second, env.noise_region(range(1)), check + 1,
                        "carrier 1 overlapping", beats=1),
                Trigger(2, third, env.noise_region(range(1)), check + 2, "carrier 2 touching",
                        beats=1, complete=set())]
    _, outcome = await run_round(env, triggers, "consecutive checks")
    reasons = [o.reason for o in outcome]
    env.check(reasons == ["admitted", "WINDOW", "admitted"], f"model {reasons}")
    errors = [await env.read_ok(input_error_count(c)) for c in range(3)]
    dut._log.info("INPUT_ERROR_COUNT of carriers 0 to 2: %s (carrier 1's beat is cut by "
                  "carrier 2's)", errors)
    env.assert_clean()


@case
async def meeting_cases(dut):
    """A trigger checked in the cycle in which its carrier's list is rejected UNDECIDED or
    DEADLINE is rejected IN_FLIGHT, and a check rejection in the cycle of another list's
    commit leaves that commit on its cycle."""
    env, rng, noise = await start_env(dut, 147, SHORT_SYMBOL, 40000, "meeting cases")
    probe = Probe(env)
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Carrier 0 left undecided at its lead, and its stray checked in that cycle
    undecided = one_attempt(rntis, 0)
    undecided.candidates = [Candidate(0, 0, 0b0001), Candidate(0, 1, 0b0001)]
    undecided.deadline = 1000
    triggers = [Trigger(0, undecided, env.noise_region(range(2)), 1000 - LEAD - 1,
                        "carrier 0 checked at D - 145", plan="UNDECIDED"),
                Trigger(0, undecided, env.noise_region(range(1)), 1000 - LEAD,
                        "stray of carrier 0 at its lead", beats=1)]
    _, outcome = await run_round(env, triggers, "stray at the lead rejection")
    env.check([(o.reason, o.release) for o in outcome] == [("UNDECIDED", 1000),
                                                           ("IN_FLIGHT", 1000 + RECORD_BEATS)],
              f"model outcome {outcome}")

    # Warm the set cache with carrier 2's known-candidate list
    carrier = 2
    settings, check = await warm_known_list(env, rng, noise, rntis, carrier)
    commit, plan = cached_plan(settings, check)
    exact = plan.last_end + timing.RESULT_LATENCY

    # Carrier 2 rejected DEADLINE in its commit cycle, and its stray checked in that cycle
    settings.deadline = exact - 1
    region, sent = block_region(rng, noise, settings)
    triggers = [Trigger(carrier, settings, region, check, "carrier 2 one cycle short",
                        plan="DEADLINE", decided=(commit, commit)),
                Trigger(carrier, settings, env.noise_region(range(1)), commit,
                        "stray of carrier 2 at its DEADLINE decision")]
    _, outcome = await run_round(env, triggers, "stray at the plan rejection")
    env.check([(o.reason, o.release) for o in outcome] == [
        ("DEADLINE", exact - 1), ("IN_FLIGHT", exact - 1 + RECORD_BEATS)],
        f"model outcome {outcome}")

    # Carrier 2 admitted, and carrier 3 rejected EMPTY in carrier 2's commit cycle
    settings.deadline = exact
    region, sent = block_region(rng, noise, settings)
    empty = invalid_list(rntis, 3, 0)
    empty.deadline = exact + 100
    triggers = [Trigger(carrier, settings, region, check, "carrier 2 exact", decided=(commit,
                                                                                        commit),
                        sent=sent),
                Trigger(3, empty, env.noise_region(range(1)), commit,
                        "carrier 3 empty at carrier 2's commit")]
    commits = len(probe.commits)
    slot, outcome = await run_round(env, triggers, "check rejection at a commit")
    env.check([o.reason for o in outcome] == ["admitted", "EMPTY"], f"model outcome {outcome}")
    seen = commits_of(probe, slot, carrier, commits)
    env.check(seen == [commit], f"carrier 2 committed at {seen}, model {commit}")
    env.assert_clean()


@case
async def rejections_in_one_cycle(dut):
    """A list rejection and a check rejection of one carrier in one cycle, with the carrier's
    waiting entry handed over in the next cycle: the list's record leaves on its D with no
    count, and the check rejection counts into the waiting entry."""
    env, rng, noise = await start_env(dut, 148, 30, 40000, "rejections in one cycle")
    rntis = rng.sample(range(1, 1 << 16), 8)
    carrier = 0
    settings, _ = await warm_known_list(env, rng, noise, rntis, carrier)

    # From a check at 0, the cached list commits on 19 and misses D by one cycle
    commit, plan = cached_plan(settings, 0)
    span = plan.last_end + timing.RESULT_LATENCY - 1

    # Region A starts late in slot n and is checked LATE_TRIGGER in slot n + 1, where list L
    # is checked and rejected DEADLINE in cycle r, in which the stray C is checked. A's entry
    # becomes ready in cycle r + 1.
    settings.deadline = 356
    await env.commit(carrier, settings)
    first = await env.wait_slot()
    period = first.cycle - env.timebase.slots[-2].cycle
    slot_n = first.cycle + period
    slot_next = slot_n + period
    deadline_l = slot_next + settings.deadline
    check_l = deadline_l - span
    decided = check_l + commit
    check_a = decided - 55
    beats = CCE_BEATS
    starts = {"A": check_a - timing.TRIGGER_CHECK - beats + 1,
              "L": check_l - timing.TRIGGER_CHECK - beats + 1,
              "C": decided - timing.TRIGGER_CHECK - beats + 1}
    assert slot_n < starts["A"] and starts["A"] + beats <= slot_next < starts["L"], (
        f"regions {starts} do not straddle the slot start {slot_next}")
    items = [Trigger(carrier, settings, env.noise_region(range(1)), check_a, "region A",
                     deadline=slot_n + settings.deadline),
             Trigger(carrier, settings, env.noise_region(range(1)), check_l, "list L",
                     plan="DEADLINE", decided=(decided, decided), deadline=deadline_l),
             Trigger(carrier, settings, env.noise_region(range(1)), decided, "stray C",
                     deadline=deadline_l)]
    outcome = predict(items)
    dut._log.info("slots at %d and %d; A checked at %d, L at %d, L rejected and C checked at "
                  "%d; model %s", slot_n, slot_next, check_a, check_l, decided, outcome)
    env.check([(o.reason, o.release, o.count) for o in outcome] == [
        ("LATE_TRIGGER", decided + 1 + timing.OUT_PREP, 1), ("DEADLINE", deadline_l, 0),
        ("IN_FLIGHT", None, 0)], f"model outcome {outcome}")

    start = len(env.records)
    for name, item in zip("ALC", items):
        await env.send_at(item.frame(env), starts[name])
    slots = [env.timebase.latched_at(starts[name] + 1) for name in "ALC"]
    assert [s.cycle for s in slots] == [slot_n, slot_next, slot_next], (
        f"regions latched slots {[s.cycle for s in slots]}")
    lasts = [cycle for cycle, _ in env.llr_lasts[-3:]]
    env.check(lasts == [t.check - timing.TRIGGER_CHECK for t in items],
              f"last beats on {lasts}")
    expected = []
    for item, result, slot in zip(items, outcome, slots):
        if result.release is not None:
            want = rejection(carrier, result.reason, slot.count, settings.list_log, result.count)
            expected.append(Expected(want, result.release, f"{item.label} {result.reason}"))
    await env.check_stream(start, expected, deadline_l - env.cycle + 300,
                           "rejections in one cycle")
    value = await env.read_ok(reject_count(carrier))
    env.check(value == 3, f"REJECT_COUNT[{carrier}] {value}, want 3")
    env.assert_clean()
