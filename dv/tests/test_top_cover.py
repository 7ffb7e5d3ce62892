"""tk_top rare scheduler and input events"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tk_env import (CCE_BEATS, CCE_LLRS, IRQ_INPUT_ERROR, IRQ_REJECT, IRQ_STATUS, PLAN_LEAD,
                    RECORD_BEATS, STATUS_REG, Candidate, Expected, Planner, Probe, Settings,
                    TopEnv, before_lead, blocks_region, cce_beats, check_sent, decode_length,
                    expand, expect_list, input_error_count, list_work, message_length,
                    overrun_count, reject_count, reject_release, rejection, saturate, small_slot)
from test_top_latency import CoreWatch
from tkmodel import timing
from tkmodel.construction import construct
from tkmodel.records import REASON, STATUS_NAME

MAX_ATTEMPTS = 48


async def expect_counters(env, carrier, wants):
    for counter, name, want in wants:
        value = await env.read_ok(counter(carrier))
        env.check(value == want, f"{name}[{carrier}] {value}, want {want}")


class InputErrorWatch:
    """Per-cycle input error increments of one carrier, from the net inside tk_subsys."""

    def __init__(self, env, carrier):
        self.env = env
        self.carrier = carrier
        self.events = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut, env = self.env.dut, self.env
        while True:
            await RisingEdge(dut.clk)
            if env.zero_step is None:
                continue
            value = dut.u_subsys.llrbuf_regs_input_error.value
            if not value.is_resolvable:
                env.error(f"cycle {env.cycle}: llrbuf_regs_input_error is {value}")
                continue
            count = int(value) >> 2 * self.carrier & 3
            if count:
                self.events.append((env.cycle, count))


def crowded_table(rntis, deadline):
    """Thirteen valid candidates at all four sizes, 52 attempts in all."""
    settings = Settings(deadline=deadline, sizes=[20, 36, 12, 40], rntis=rntis, list_log=2,
                        candidates=[Candidate(c, 0, 0b1111) for c in range(13)])
    attempts = expand(settings)
    assert len(attempts) > MAX_ATTEMPTS and not any(a.reason for a in attempts), (
        f"the table expands into {len(attempts)} attempts")
    return settings


async def reject_crowded(env, probe, carrier, crowded):
    """Trigger a crowded list, check its TOO_MANY record and return the bank it freed."""
    dut = env.dut
    slot = await env.commit(carrier, crowded)
    deadline = slot.cycle + crowded.deadline
    start = len(env.records)
    trigger = await env.write_region(carrier, env.noise_region(range(13)))
    dut._log.info("trigger of %d attempts on cycle %d, D = %d", len(expand(crowded)), trigger,
                  deadline)

    # The attempt count rejects the list at its check, so its record leaves on D
    assert before_lead(trigger, deadline), "trigger too late for the test"
    release = reject_release(trigger, deadline)
    want = rejection(carrier, "TOO_MANY", slot.count, crowded.list_log)
    await env.wait_records(start + 1, release - env.cycle + 200, "TOO_MANY rejection")
    await ClockCycles(dut.clk, 50)
    env.compare(env.records[start:], [Expected(want, release, "TOO_MANY rejection")])

    # The rejected list's bank must be freed before its record leaves
    fired = [t for t in probe.triggers if t[0] >= trigger - 2 and t[1] == carrier]
    env.check(len(fired) == 1, f"{len(fired)} triggers of carrier {carrier}, want 1")
    bank = fired[0][2] if fired else None
    freed = [d for d in probe.dones if d[1] == carrier and d[2] == bank and d[0] >= trigger]
    env.check(len(freed) == 1 and freed[0][0] < deadline,
              f"list-done events of bank {bank}: {freed}, want one before cycle {deadline}")
    if freed:
        dut._log.info("bank %d freed on cycle %d, %d cycles after the trigger", bank,
                      freed[0][0], freed[0][0] - trigger)
    value = await env.read_ok(reject_count(carrier))
    env.check(value == 1, f"REJECT_COUNT[{carrier}] {value}, want 1")
    value = await env.read_ok(IRQ_STATUS)
    env.check(value & IRQ_REJECT, f"IRQ_STATUS {value:#x} lacks REJECT")
    value = await env.read_ok(STATUS_REG)
    env.check(not value >> (4 + carrier) & 1, f"STATUS {value:#x}: list still in flight")
    return bank


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def too_many_attempts(dut):
    """Thirteen candidates at four sizes are rejected TOO_MANY, and the freed bank decodes."""
    env = TopEnv(dut, symbol_cycles=100, seed=121)
    rng = random.Random(121)
    noise = np.random.default_rng(121)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "TOO_MANY rejection")
    probe = Probe(env)
    carrier = 2
    rntis = rng.sample(range(1, 1 << 16), 8)

    # D lies far enough out that the rejection meets it even if predictions hold the expansion
    bank = await reject_crowded(env, probe, carrier, crowded_table(rntis, 2500))
    env.assert_clean()

    # Two short lists, so that the second is written into the rejected list's bank
    settings, region, sent = small_slot(rng, noise, rntis=rntis)
    settings.deadline = env.deadline_for(settings)
    slot = await env.commit(carrier, settings)
    await env.decode_slot(carrier, settings, region, slot, "first list after TOO_MANY", sent)
    env.assert_clean()
    settings_b, region_b, sent_b = small_slot(rng, noise, rntis=rntis)
    settings_b.deadline = settings.deadline
    assert settings_b.words() == settings.words()
    slot = await env.wait_slot()
    began = env.cycle
    await env.decode_slot(carrier, settings, region_b, slot, "second list after TOO_MANY", sent_b)
    used = [t[2] for t in probe.triggers if t[0] >= began and t[1] == carrier]
    env.check(used == [bank], f"second list written into banks {used}, want [{bank}]")
    await expect_counters(env, carrier, [(reject_count, "REJECT_COUNT", 1),
                                         (input_error_count, "INPUT_ERROR_COUNT", 0),
                                         (overrun_count, "OVERRUN_COUNT", 0)])
    env.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def too_many_near_deadline(dut):
    """A TOO_MANY list with D a few hundred cycles after its trigger is released at D."""
    env = TopEnv(dut, symbol_cycles=100, seed=124)
    rng = random.Random(124)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(20000, "TOO_MANY rejection near D")
    probe = Probe(env)
    rntis = rng.sample(range(1, 1 << 16), 8)
    await reject_crowded(env, probe, 0, crowded_table(rntis, 600))
    env.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def cut_cce_outside_window(dut):
    """A CCE cut short by a beat outside the window counts two input errors in one cycle."""
    env = TopEnv(dut, symbol_cycles=100, seed=122)
    rng = random.Random(122)
    noise = np.random.default_rng(122)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "cut CCE outside the window")
    carrier, cut, kept, outside = 1, 2, 3, 40
    watch = InputErrorWatch(env, carrier)
    rntis = rng.sample(range(1, 1 << 16), 8)

    settings = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, list_log=2,
                        candidates=[Candidate(cut, 0, 0b0001), Candidate(4, 0, 0b0001),
                                    Candidate(0, 1, 0b0001), Candidate(6, 1, 0b0001)])
    settings.deadline = env.deadline_for(settings)
    region, sent = blocks_region(rng, noise, settings,
                                 [(0, (cut, 0, 0, 1)), (1, (4, 0, 0, 3)), (3, (6, 1, 0, 5))],
                                 range(8))
    assert outside >= 32 * settings.count, "the stray tag lies inside the window"

    # Expect the cut CCE's attempt to be INCOMPLETE and the others to decode
    view = {c: saturate(v) for c, v in region.items()}
    complete = set(range(8)) - {cut}
    slot = await env.commit(carrier, settings)
    records = expect_list(settings, view, carrier, slot.count, "cut CCE", complete=complete)
    env.check(records[0].reason == REASON["INCOMPLETE"], "the model decodes the cut CCE")
    check_sent(settings, records, sent[1:], "cut CCE")
    dut._log.info("model: %s", " ".join(STATUS_NAME[r.status] for r in records))

    # Cut the CCE after three beats with a full CCE under a tag outside the window
    beats = cce_beats(carrier, 0, region[0]) + cce_beats(carrier, 1, region[1])
    beats += cce_beats(carrier, cut, region[cut], range(kept))
    beats += cce_beats(carrier, outside, rng.choices(range(-31, 32), k=CCE_LLRS))
    for cce in range(cut + 1, 8):
        beats += cce_beats(carrier, cce, region[cce])
    stray = 2 * CCE_BEATS + kept
    start = len(env.records)
    first = await env.send_at(env.beats_frame(beats), env.cycle + 4, pause_after=stray + 1)
    dut._log.info("first beat on cycle %d, stray beat on cycle %d", first, first + stray)
    await ClockCycles(dut.clk, 4)
    errors = await env.read_ok(input_error_count(carrier))
    env.check(errors == 2, f"INPUT_ERROR_COUNT {errors} after the stray beat, want 2")
    doubles = [e for e in watch.events if e[1] == 2]
    env.check(len(doubles) == 1 and doubles[0][0] >= first + stray,
              f"double input errors on {doubles}, want one from cycle {first + stray}")

    # Send the rest and check the list on its release cycles
    env.llr.pause = False
    await env.llr.wait()
    await ClockCycles(dut.clk, 4)
    trigger = env.llr_lasts[-1][0]
    deadline = slot.cycle + settings.deadline
    assert env.timebase.latched_at(trigger) is slot and before_lead(trigger, deadline)
    dut._log.info("trigger on cycle %d, D = %d", trigger, deadline)
    expected = [Expected(r, deadline + RECORD_BEATS * j, f"record {j}")
                for j, r in enumerate(records)]
    await env.check_stream(start, expected, deadline - env.cycle + 400, "cut CCE")

    # One error for the cut CCE and one for each stray beat
    await expect_counters(env, carrier, [(input_error_count, "INPUT_ERROR_COUNT", 1 + CCE_BEATS),
                                         (overrun_count, "OVERRUN_COUNT", 0),
                                         (reject_count, "REJECT_COUNT", 0)])
    value = await env.read_ok(IRQ_STATUS)
    env.check(value & IRQ_INPUT_ERROR, f"IRQ_STATUS {value:#x} lacks INPUT_ERROR")
    env.assert_clean()


def coincident_plan(lists, lead):
    """Plan lists of (settings, trigger offset) as the block does with every set cached.

    Returns the planned attempts of each list.
    """
    plan = timing.Plan(keep_core_started=True)
    planned = []
    for settings, trigger in lists:
        work = [(c, al, n, True) for c, al, n in list_work(settings)]
        result = plan.admit(trigger + lead, settings.deadline, work, len(expand(settings)))
        assert result.admitted, f"model plan refuses a list at lead {lead}: {result.reason}"
        planned.append(result.attempts)
    return planned


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def cores_together(dut):
    """Two lists end on both cores in one cycle, and a third list starts on both in one cycle."""
    env = TopEnv(dut, symbol_cycles=100, seed=123)
    rng = random.Random(123)
    noise = np.random.default_rng(123)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "cores together")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # One code for every attempt (K = 164, E = 864), so that the set is cached for all lists
    size, al_code = 140, 3
    code = construct(message_length(size), CCE_LLRS << al_code)
    cces = 1 << al_code
    warm = Settings(deadline=0, sizes=[size, 0, 0, 0], rntis=rntis, base=3,
                    candidates=[Candidate(0, al_code, 0b0001)])
    long = Settings(deadline=0, sizes=[size, 0, 0, 0], rntis=rntis, base=0, list_log=3,
                    candidates=[Candidate(0, al_code, 0b0001)])
    short = Settings(deadline=0, sizes=[size, 0, 0, 0], rntis=rntis, base=1, list_log=0,
                     candidates=[Candidate(0, al_code, 0b0001)])
    pair = Settings(deadline=0, sizes=[size, 0, 0, 0], rntis=rntis, base=2, list_log=1,
                    candidates=[Candidate(0, al_code, 0b0001), Candidate(cces, al_code, 0b0001)])
    gap = decode_length(code, long.list_log) - decode_length(code, short.list_log)
    dut._log.info("decode lengths %d and %d, triggers %d cycles apart",
                  decode_length(code, long.list_log), decode_length(code, short.list_log), gap)

    # Triggers from the slot start: the short list trails the long one by their length difference
    lists = {0: long, 1: short, 2: pair}
    beats = {c: CCE_BEATS * cces * len(s.candidates) for c, s in lists.items()}
    firsts = {0: 100, 1: 100 + gap, 2: 100 + gap + beats[1] + 30}
    triggers = {c: firsts[c] + beats[c] - 1 for c in lists}
    planner = Planner()
    for carrier in (0, 1, 2):
        lists[carrier].deadline = planner.admit(triggers[carrier] + PLAN_LEAD, lists[carrier],
                                                slack=100)

    # Check that the model plan ends both lists together and starts the pair together
    for lead in range(4, 65):
        (x,), (y,), (z0, z1) = coincident_plan([(lists[c], triggers[c]) for c in (0, 1, 2)],
                                               lead)
        assert (x.core, y.core) == (0, 1) and x.end == y.end, (
            f"lead {lead}: planned ends {x.end} on core {x.core} and {y.end} on core {y.core}")
        assert {z0.core, z1.core} == {0, 1} and z0.start == z1.start == x.end + timing.TURNAROUND, (
            f"lead {lead}: pair planned at {z0.start} and {z1.start}, cores free at "
            f"{x.end + timing.TURNAROUND}")

    # Warm the set cache with the same code on carrier 3
    region, sent = blocks_region(rng, noise, warm, [(0, (0, al_code, 0, 2))], range(cces))
    warm.deadline = env.deadline_for(warm)
    slot = await env.commit(3, warm)
    await env.decode_slot(3, warm, region, slot, "cache warm-up", sent)
    env.assert_clean()

    # Regions and model records of the three lists
    blocks = {0: [(0, (0, al_code, 0, 4))], 1: [(0, (0, al_code, 0, 6))],
              2: [(1, (cces, al_code, 0, 1))]}
    regions, sents = {}, {}
    for carrier in (0, 1, 2):
        span = range(cces * len(lists[carrier].candidates))
        regions[carrier], sents[carrier] = blocks_region(rng, noise, lists[carrier],
                                                         blocks[carrier], span)
    watch = CoreWatch(env)
    slot = await env.commit_stretched(lists, 1000)
    expected = []
    for carrier in (0, 1, 2):
        settings = lists[carrier]
        records = expect_list(settings, {c: saturate(v) for c, v in regions[carrier].items()},
                              carrier, slot.count, f"carrier {carrier}")
        check_sent(settings, records, sents[carrier], f"carrier {carrier}")
        dut._log.info("carrier %d: D offset %d, model %s", carrier, settings.deadline,
                      " ".join(STATUS_NAME[r.status] for r in records))
        expected += [Expected(r, slot.cycle + settings.deadline + RECORD_BEATS * j,
                              f"carrier {carrier} record {j}") for j, r in enumerate(records)]

    # Send each region on its exact cycle
    start = len(env.records)
    began = env.cycle
    for carrier in (0, 1, 2):
        first = await env.send_at(env.region_frame(carrier, regions[carrier]),
                                  slot.cycle + firsts[carrier])
        trigger = env.llr_lasts[-1][0]
        dut._log.info("carrier %d: region from cycle %d, trigger on cycle %d", carrier, first,
                      trigger)
        assert trigger == slot.cycle + triggers[carrier], (
            f"carrier {carrier}: trigger on cycle {trigger}, want {slot.cycle + triggers[carrier]}")
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + 400, "cores together")
    watch.stop()

    # Ends and starts on both cores
    runs = [watch.runs(core, began)[0] for core in range(2)]
    for core in range(2):
        dut._log.info("core %d: (start, done) %s", core, runs[core])
        env.check(len(runs[core]) == 2, f"core {core}: {len(runs[core])} decodes, want 2")
    if all(len(r) == 2 for r in runs):
        (x, z0), (y, z1) = runs
        env.check(x[1] - x[0] == decode_length(code, long.list_log)
                  and y[1] - y[0] == decode_length(code, short.list_log),
                  f"decode lengths {x[1] - x[0]} and {y[1] - y[0]}")
        env.check(x[1] == y[1], f"cores done on cycles {x[1]} and {y[1]}, want one cycle")
        env.check(z0[0] == z1[0] == x[1] + timing.TURNAROUND,
                  f"pair started on cycles {z0[0]} and {z1[0]}, cores free on "
                  f"{x[1] + timing.TURNAROUND}")
    for carrier in (0, 1, 2):
        await expect_counters(env, carrier, [(reject_count, "REJECT_COUNT", 0),
                                             (input_error_count, "INPUT_ERROR_COUNT", 0)])
    env.assert_clean()
