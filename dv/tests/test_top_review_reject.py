"""tk_top rejection windows and entries"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (ACTIVE, CCE_BEATS, CTRL, IRQ_REJECT, IRQ_STATUS, LATE_COUNT, MODE_OFF,
                    PLAN_LEAD, STATUS_REG, Candidate, Expected, Planner, Settings, TopEnv,
                    Trigger, blocks_region, carrier_base, check_sent, describe, expand,
                    expect_list, input_error_count, list_work, predict, reject_release,
                    rejection, reject_count, saturate, small_slot)
from tkmodel import timing
from tkmodel.records import Record


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def rejection_gaps(dut):
    """Rejections inside an admitted window go to the next gaps, then a list fits behind."""
    env = TopEnv(dut, symbol_cycles=20, seed=51)
    rng = random.Random(51)
    noise = np.random.default_rng(51)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "rejection gaps")
    rntis = rng.sample(range(1, 1 << 16), 8)

    admitted = Settings(deadline=0, sizes=[39, 64, 20, 12], rntis=rntis,
                        candidates=[Candidate(0, 4, 0b0001), Candidate(16, 3, 0b0010),
                                    Candidate(24, 2, 0b0100), Candidate(28, 2, 0b0100)])
    region0, sent0 = blocks_region(rng, noise, admitted,
                                   [(0, (0, 4, 0, 2)), (1, (16, 3, 1, 1)), (3, (28, 2, 2, 4))],
                                   range(32))
    invalid = Settings(deadline=0, sizes=[100, 0, 0, 0], rntis=rntis, base=1,
                       candidates=[Candidate(0, 0, 0b0001)])
    too_long = Settings(deadline=0, sizes=[39, 0, 0, 0], rntis=rntis, base=2,
                        candidates=[Candidate(0, 4, 0b0001)])
    behind = Settings(deadline=0, sizes=[12, 20, 0, 0], rntis=rntis, base=3,
                      candidates=[Candidate(0, 0, 0b0011), Candidate(1, 0, 0b0001, 0x00)])
    region3, sent3 = blocks_region(rng, noise, behind, [(0, (0, 0, 0, 6))], range(2))
    assert all(a.reason for a in expand(invalid))

    # Region starts and the triggers they give, from the slot start
    starts = {0: 100, 1: 400, 3: 1300}
    cces = {0: 32, 1: 1, 2: 16, 3: 2}
    triggers = {c: starts[c] + CCE_BEATS * cces[c] for c in starts}

    # Carrier 0 admitted with slack that carrier 3 can use
    count0 = len(expand(admitted))
    planner = Planner()
    deadline0 = planner.admit(triggers[0] + PLAN_LEAD, admitted, slack=900)
    reject1, reject2 = deadline0 + 5 * count0, deadline0 + 5 * count0 + 5
    invalid.deadline, too_long.deadline = deadline0 + 5, deadline0 + 10

    # Carrier 2 triggers so late that even its fastest plan would miss its deadline, but its
    # window lies inside carrier 0's, so its check rejects it WINDOW first
    triggers[2] = deadline0 - 510
    starts[2] = triggers[2] - CCE_BEATS * cces[2]
    (decode, al, n), = list_work(too_long)
    fastest = timing.cached_commit(triggers[2] + timing.TRIGGER_CHECK, too_long.mode, 1, 1)
    best = timing.Plan().admit(fastest + timing.DISPATCH_LEAD, too_long.deadline,
                               [(decode, al, n, True)], 1)
    assert not best.admitted, "carrier 2's list could meet its deadline"
    assert timing.before(fastest + timing.SET_GEN, too_long.deadline - timing.ADMIT_LEAD), (
        "carrier 2 triggers too late")
    planner.block(reject1)
    planner.block(reject2)
    behind.deadline = planner.admit(triggers[3] + PLAN_LEAD, behind, slack=50, earliest=reject2 + 5)
    assert behind.deadline == reject2 + 5, f"carrier 3 needs D {behind.deadline}"
    admitted.deadline = deadline0
    dut._log.info("D offsets %d, %d, %d, %d; rejection gaps at %d and %d", deadline0,
                  invalid.deadline, too_long.deadline, behind.deadline, reject1, reject2)

    slot = await env.commit_stretched({0: admitted, 1: invalid, 2: too_long, 3: behind}, 1000)
    expected = []
    for carrier, settings, region, sent in ((0, admitted, region0, sent0),
                                            (3, behind, region3, sent3)):
        records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier,
                              slot.count, f"carrier {carrier}")
        check_sent(settings, records, sent, f"carrier {carrier}")
        expected += [Expected(r, slot.cycle + settings.deadline + 5 * j,
                              f"carrier {carrier} record {j}") for j, r in enumerate(records)]

    start = len(env.records)
    regions = {0: region0, 1: env.noise_region(range(1)), 2: env.noise_region(range(16)),
               3: region3}
    tables = {0: admitted, 1: invalid, 2: too_long, 3: behind}
    items = {}
    for carrier in sorted(starts, key=starts.get):
        await env.wait_until(slot.cycle + starts[carrier])
        trigger = await env.write_region(carrier, regions[carrier])
        dut._log.info("carrier %d trigger on cycle %d", carrier, trigger)
        assert trigger <= slot.cycle + triggers[carrier] + 20, "region sent late"
        items[carrier] = Trigger(carrier, tables[carrier], regions[carrier],
                                 trigger - slot.cycle + timing.TRIGGER_CHECK,
                                 f"carrier {carrier}")

    # The model places both rejections in the gaps behind carrier 0's window
    outcome = dict(zip(items, predict(list(items.values()))))
    env.check([(outcome[c].reason, outcome[c].release) for c in (1, 2)]
              == [("WINDOW", reject1), ("WINDOW", reject2)],
              f"model outcome {outcome[1]}, {outcome[2]}")
    for carrier, table in ((1, invalid), (2, too_long)):
        want = rejection(carrier, outcome[carrier].reason, slot.count, table.list_log,
                         outcome[carrier].count)
        expected.append(Expected(want, slot.cycle + outcome[carrier].release,
                                 f"carrier {carrier} {outcome[carrier].reason} rejection"))
    await env.check_stream(start, expected, slot.cycle + reject2 - env.cycle + 400,
                           "admitted and rejected lists")
    for carrier, want in ((0, 0), (1, 1), (2, 1), (3, 0)):
        value = await env.read_ok(reject_count(carrier))
        env.check(value == want, f"REJECT_COUNT[{carrier}] {value}, want {want}")
    env.assert_clean()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def rejections_sink_stalled(dut):
    """Repeated rejections of one carrier while the sink stalls count in the waiting record."""
    env = TopEnv(dut, symbol_cycles=20, seed=52)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "rejections with the sink stalled")
    carrier = 1
    offset = 3000

    empty = Settings(deadline=offset, sizes=[20, 0, 0, 0], rntis=list(range(1, 9)), base=2,
                     list_log=1, candidates=[Candidate(0, 0, 0b0001, valid=0)])
    slot = await env.commit_stretched({carrier: empty}, 1000)
    deadline = slot.cycle + offset
    env.sink.pause = True
    start = len(env.records)

    # Four EMPTY rejections long before the first one's release
    for k in range(4):
        await env.wait_until(slot.cycle + 100 + 50 * k)
        trigger = await env.write_region(carrier, env.noise_region(range(1)))
        dut._log.info("trigger %d on cycle %d, D = %d", k, trigger, deadline)
    await env.wait_until(deadline + 40)
    env.check(env.bit(dut.res_tvalid) == 1, "no record presented after the release cycle")
    presented = env._presented
    env.check(presented == deadline,
              f"first rejection record presented on cycle {presented}, release {deadline}")

    # Three LATE_TRIGGER rejections while that record is stuck on the stream
    late = []
    for k in range(3):
        await env.wait_until(deadline + 100 + 50 * k)
        late.append(await env.write_region(carrier, env.noise_region(range(1))))
        dut._log.info("late trigger %d on cycle %d", k, late[-1])
    await ClockCycles(dut.clk, 200)
    env.check(len(env.records) == start, "a record was accepted while the sink stalled")
    env.sink.pause = False

    # Late rejections may each reach the output queue, so check that none is lost:
    # the first record counts the three early ones, the rest share the three late ones
    for _ in range(20):
        if sum(1 + Record.unpack(r.beats).reject_count for r in env.records[start:]) >= 7:
            break
        await ClockCycles(dut.clk, 50)
    await ClockCycles(dut.clk, 100)
    seen = env.records[start:]
    for got in seen:
        env.log.info("record presented on cycle %d, first beat accepted on %d: %s",
                     got.presented, got.accepted, describe(Record.unpack(got.beats)))
    env.check(len(seen) >= 2, f"{len(seen)} records after the stall, want at least 2")
    expected = [Expected(rejection(carrier, "EMPTY", slot.count, empty.list_log, 3), None,
                         "EMPTY rejection")]
    later = 0
    for index, got in enumerate(seen[1:], 1):
        count = Record.unpack(got.beats).reject_count
        later += 1 + count
        expected.append(Expected(rejection(carrier, "LATE_TRIGGER", slot.count,
                                           empty.list_log, count), None,
                                 f"LATE_TRIGGER rejection {index}"))
        env.check(got.presented == seen[index - 1].finished + 1,
                  f"record {index} presented on cycle {got.presented}, stream free on "
                  f"{seen[index - 1].finished + 1}")
    env.compare(seen, expected)
    env.check(later == 3, f"the late records account for {later} rejections, want 3")
    value = await env.read_ok(reject_count(carrier))
    env.check(value == 7, f"REJECT_COUNT[{carrier}] {value}, want 7")
    value = await env.read_ok(LATE_COUNT)
    env.check(value == len(seen), f"LATE_COUNT {value}, want {len(seen)}")
    value = await env.read_ok(IRQ_STATUS)
    env.check(value & IRQ_REJECT, f"IRQ_STATUS {value:#x} lacks REJECT")
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def commit_before_slot(dut):
    """A commit before the timebase runs copies at once, its trigger is rejected NO_SLOT."""
    env = TopEnv(dut, symbol_cycles=100, seed=53)
    rng = random.Random(53)
    noise = np.random.default_rng(53)
    await env.reset()
    env.start_watchdog(20000, "commit before the first slot start")
    carrier = 0

    settings, region, sent = small_slot(rng, noise)
    settings.deadline = env.deadline_for(settings)
    await env.program(carrier, settings)
    await env.write_ok(CTRL, 1 << (4 + carrier))
    ctrl = await env.read_ok(CTRL)
    env.check(not ctrl >> (4 + carrier) & 1, f"CTRL {ctrl:#x}: commit still pending")
    active = await env.read_ok(carrier_base(carrier) + ACTIVE + MODE_OFF)
    env.check(active == settings.words()[MODE_OFF],
              f"active MODE {active:#x} before the first slot start, want "
              f"{settings.words()[MODE_OFF]:#x}")
    status = await env.read_ok(STATUS_REG)
    env.check(not status & 4, f"STATUS {status:#x} shows a slot start")

    start = len(env.records)
    trigger = await env.write_region(carrier, region)
    dut._log.info("trigger on cycle %d before any slot start", trigger)
    await env.wait_records(start + 1, 300, "NO_SLOT rejection")
    await ClockCycles(dut.clk, 100)
    want = rejection(carrier, "NO_SLOT", 0, settings.list_log)
    env.compare(env.records[start:], [Expected(want, reject_release(trigger),
                                               "NO_SLOT rejection")])
    value = await env.read_ok(reject_count(carrier))
    env.check(value == 1, f"REJECT_COUNT[{carrier}] {value}, want 1")
    value = await env.read_ok(input_error_count(carrier))
    env.check(value == 0, f"INPUT_ERROR_COUNT[{carrier}] {value}, want 0")
    env.assert_clean()

    env.timebase.start()
    slot = await env.wait_slot()
    await env.decode_slot(carrier, settings, region, slot, "first slot", sent)
    env.assert_clean()
