"""tk_top four full lists in one slot"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (CCE_BEATS, IRQ_LATE, IRQ_STATUS, LATE_COUNT, MODE_BLIND, PLAN_LEAD,
                    RECORD_BEATS, STATUS_REG, Candidate, Expected, Planner, Settings, TopEnv,
                    Trigger, blocks_region, check_sent, expand, expect_list, list_work, predict,
                    reject_count, rejection, saturate)
from tkmodel import timing
from tkmodel.records import STATUS_NAME

FIRST_AT = 100
CCES = 12
STATUS_LATE = 2

# Twelve candidates at four sizes: 48 attempts, the two larger sizes invalid
SIZES = [12, 20, 140, 0]
FULL = [Candidate(c, 0, 0b1111) for c in range(CCES)]


def best_end(now, settings, plan):
    """Last planned end with every set cached, from a copy of the plan state."""
    work = [(c, al, n, True) for c, al, n in list_work(settings)]
    planned, *_ = plan.plan(now, None, work)
    return max(p.end for p in planned)


def copy_plan(plan):
    copy = timing.Plan(keep_core_started=True)
    copy.core_free = [timing.Timer(t.time, t.busy) for t in plan.core_free]
    copy.core_started = [timing.Timer(t.time, t.busy) for t in plan.core_started]
    copy.rrec_free = timing.Timer(plan.rrec_free.time, plan.rrec_free.busy)
    copy.set_free = timing.Timer(plan.set_free.time, plan.set_free.busy)
    return copy


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def four_full_lists(dut):
    """Four 48-attempt lists in one slot: two admitted, one late for its deadline, one in a
    taken window; then records held by the sink are late and counted."""
    env = TopEnv(dut, symbol_cycles=40, seed=101)
    rng = random.Random(101)
    noise = np.random.default_rng(101)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(120000, "four full lists")
    rntis = rng.sample(range(1, 1 << 16), 8)

    lists = []
    for carrier in range(4):
        settings = Settings(deadline=0, sizes=list(SIZES), rntis=rntis, base=carrier,
                            list_log=carrier % 4, candidates=FULL)
        if carrier == 3:
            settings.sizes = [140, 0, 140, 0]
        blocks = [(0, (0, 0, 0, carrier)), (5, (5, 0, 1, 7 - carrier))] if carrier < 3 else []
        region, sent = blocks_region(rng, noise, settings, blocks, range(CCES))
        lists.append((carrier, settings, region, sent))
        assert len(expand(settings)) == 48
    assert not list_work(lists[3][1])

    # Carriers 0 and 1 admitted in the worst case, carrier 2 short of its plan in the best.
    # Carrier 2 is rejected only after three expansions, so its deadline leaves room for
    # them, and its rejection record goes out on D.
    triggers = [FIRST_AT + CCE_BEATS * CCES * (k + 1) for k in range(4)]
    planner = Planner()
    lists[0][1].deadline = planner.admit(triggers[0] + PLAN_LEAD, lists[0][1], slack=100)
    lists[1][1].deadline = planner.admit(triggers[1] + 2 * PLAN_LEAD, lists[1][1], slack=100)
    lists[2][1].deadline = triggers[2] + 2000
    assert best_end(triggers[2], lists[2][1], copy_plan(planner.plan)) \
        + timing.RESULT_LATENCY > lists[2][1].deadline + 8

    # Carrier 3 has no valid attempt and asks for a window inside carrier 0's
    lists[3][1].deadline = lists[0][1].deadline + 50
    checks = [t - 1 + timing.TRIGGER_CHECK for t in triggers]
    decided = (timing.earliest_decision(checks[0], [(MODE_BLIND, 48)] * 3),
               timing.lead_cycle(lists[2][1].deadline))
    items = [Trigger(carrier, settings, region, checks[carrier], f"carrier {carrier}",
                     plan="DEADLINE" if carrier == 2 else "admitted",
                     decided=decided if carrier == 2 else None)
             for carrier, settings, region, _ in lists]
    outcome = predict(items)
    assert [o.reason for o in outcome] == ["admitted", "admitted", "DEADLINE", "WINDOW"], (
        f"model outcome {outcome}")
    for carrier, settings, _, _ in lists:
        dut._log.info("carrier %d: %d attempts, %d decoded, DEADLINE %d", carrier,
                      len(expand(settings)), len(list_work(settings)), settings.deadline)

    slot = await env.commit_many({c: s for c, s, *_ in lists})
    expected = []
    for carrier, settings, region, sent in lists[:2]:
        records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier,
                              slot.count, f"carrier {carrier}")
        check_sent(settings, records, sent, f"carrier {carrier}")
        dut._log.info("carrier %d model: %s", carrier,
                      " ".join(STATUS_NAME[r.status] for r in records[:12]))
        expected += [Expected(r, slot.cycle + settings.deadline + RECORD_BEATS * j,
                              f"carrier {carrier} record {j}") for j, r in enumerate(records)]
    for carrier in (2, 3):
        want = rejection(carrier, outcome[carrier].reason, slot.count,
                         lists[carrier][1].list_log, outcome[carrier].count)
        expected.append(Expected(want, slot.cycle + outcome[carrier].release,
                                 f"carrier {carrier} rejection"))

    # Regions back to back from FIRST_AT, lower carrier first
    start = len(env.records)
    frames = [env.region_frame(c, region) for c, _, region, _ in lists]
    await env.send_at(frames, slot.cycle + FIRST_AT)
    seen = [c - slot.cycle for c, _ in env.llr_lasts[-4:]]
    env.check(seen == [t - 1 for t in triggers], f"triggers on {seen}, planned {triggers}")
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + 400, "four full lists")
    late = await env.read_ok(LATE_COUNT)
    status = await env.read_ok(STATUS_REG)
    rejects = [await env.read_ok(reject_count(c)) for c in range(4)]
    env.check(late == 0 and not status & STATUS_LATE,
              f"LATE_COUNT {late}, STATUS {status:#x} with the sink always ready")
    env.check(rejects == [0, 0, 1, 1], f"REJECT_COUNT {rejects}")

    # Hold the sink from one cycle before carrier 1's next list releases
    settings, region = lists[1][1], lists[1][2]
    slot = await env.commit_many({1: settings})
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, 1, slot.count,
                          "held list")
    deadline = slot.cycle + settings.deadline
    expected = [Expected(r, deadline + RECORD_BEATS * j, f"held record {j}",
                         release_max=deadline + RECORD_BEATS * j + 400)
                for j, r in enumerate(records)]
    start = len(env.records)
    await env.wait_until(slot.cycle + FIRST_AT)
    await env.write_region(1, region)
    await env.wait_until(deadline - 1)
    env.sink.pause = True
    await ClockCycles(dut.clk, 60)
    env.sink.pause = False
    await env.check_stream(start, expected, deadline - env.cycle + 48 * RECORD_BEATS + 400,
                           "held list")
    releases = [e.release for e in expected]
    late_records = sum(s.accepted > r for s, r in zip(env.records[start:], releases))
    late = await env.read_ok(LATE_COUNT)
    status = await env.read_ok(STATUS_REG)
    irq = await env.read_ok(IRQ_STATUS)
    dut._log.info("%d records late, LATE_COUNT %d, STATUS %#x, IRQ_STATUS %#x", late_records,
                  late, status, irq)
    env.check(late_records >= 12, f"only {late_records} records late under backpressure")
    env.check(late == late_records, f"LATE_COUNT {late}, want {late_records}")
    env.check(status & STATUS_LATE and irq & IRQ_LATE,
              f"STATUS {status:#x}, IRQ_STATUS {irq:#x}: LATE not set")
    env.assert_clean()
