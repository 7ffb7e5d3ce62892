"""tk_top regions at a slot boundary"""

import random

import numpy as np

import cocotb

from tk_env import (ACTIVE, CCE_BEATS, CTRL, PLAN_LEAD, RECORD_BEATS, SYMBOLS, Candidate,
                    Expected, Planner, Settings, TopEnv, blocks_region, carrier_base, check_sent,
                    expand, expect_list, saturate)
from tkmodel.records import STATUS_NAME

SYMBOL_CYCLES = 30
SLOT_CYCLES = SYMBOLS * SYMBOL_CYCLES


async def active_settings(env, carrier, settings, what):
    """Every active word of the carrier must equal the settings' word."""
    base = carrier_base(carrier) + ACTIVE
    wrong = []
    for offset, word in settings.words().items():
        value = await env.read_ok(base + offset)
        if value != word:
            wrong.append(f"0x{offset:03x} reads {value:#x}, want {word:#x}")
    env.check(not wrong, f"{what}: active settings of carrier {carrier} differ: "
              + "; ".join(wrong[:6]))


async def commit_bit(env, carrier):
    return (await env.read_ok(CTRL)) >> (4 + carrier) & 1


async def after_swap(env, carrier, settings, what):
    """Wait for a held swap to be taken and check the active copy."""
    for _ in range(100):
        if not await commit_bit(env, carrier):
            break
    env.check(not await commit_bit(env, carrier), f"{what}: CTRL.COMMIT still set")
    await active_settings(env, carrier, settings, what)


def swapped(settings, rng, **changes):
    """Other sizes, RNTIs, list size, threshold and candidates, same window."""
    fields = dict(settings.__dict__)
    fields.update(sizes=[s + 8 if s else 0 for s in settings.sizes],
                  rntis=rng.sample(range(1, 1 << 16), 8), list_log=3 - settings.list_log,
                  threshold=0x7FF, rnti_enable=0x7E)
    fields.update(changes)
    return Settings(**fields)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def trigger_behind_expansion(dut):
    """Carrier 1's trigger waits behind carrier 0's expansion while its swap falls due."""
    env = TopEnv(dut, symbol_cycles=SYMBOL_CYCLES, seed=93)
    rng = random.Random(93)
    noise = np.random.default_rng(93)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "trigger behind expansion")
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Carrier 0: 48 attempts, two decoded and the rest outside the window
    candidates = [Candidate(0, 0, 0b0001), Candidate(1, 0, 0b0001)]
    candidates += [Candidate(31, 1, 0b0001)] * 46
    wide = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, list_log=1,
                    candidates=candidates)
    region0, sent0 = blocks_region(rng, noise, wide, [(0, (0, 0, 0, 1))], range(2))

    # Carrier 1: one CCE under the old table, a different table committed for the next slot
    old = Settings(deadline=0, sizes=[20, 36, 0, 0], rntis=rntis, base=1, list_log=1,
                   candidates=[Candidate(0, 0, 0b0011), Candidate(0, 0, 0b0001, 0x0F)])
    region1, sent1 = blocks_region(rng, noise, old, [(0, (0, 0, 0, 2))], range(1))
    lead = SLOT_CYCLES - 20 + PLAN_LEAD
    planner = Planner()
    wide.deadline = planner.admit(lead, wide, slack=100)
    old.deadline = planner.admit(lead, old, slack=100)
    new = swapped(old, rng, deadline=env.deadline_for(old) + 50)
    assert len(expand(wide)) == 48
    dut._log.info("DEADLINE %d and %d, new table's %d", wide.deadline, old.deadline,
                  new.deadline)

    slot0 = await env.commit_many({0: wide, 1: old})
    records0 = expect_list(wide, {c: saturate(v) for c, v in region0.items()}, 0, slot0.count,
                           "carrier 0")
    records1 = expect_list(old, {c: saturate(v) for c, v in region1.items()}, 1, slot0.count,
                           "carrier 1")
    check_sent(wide, records0, sent0, "carrier 0")
    check_sent(old, records1, sent1, "carrier 1")
    dut._log.info("carrier 1 model: %s", " ".join(STATUS_NAME[r.status] for r in records1))
    await env.program(1, new)
    await env.write_ok(CTRL, 1 << 5)

    # Carrier 0's last beat 20 cycles before the strobe, carrier 1's region right behind it
    strobe = slot0.cycle + SLOT_CYCLES
    start = len(env.records)
    await env.send_at([env.region_frame(0, region0), env.region_frame(1, region1)],
                      strobe - 20 - 2 * CCE_BEATS + 1)
    slot1 = await env.timebase.next_slot()
    held = await commit_bit(env, 1)
    trigger0, trigger1 = [c for c, _ in env.llr_lasts[-2:]]
    dut._log.info("triggers on cycles %d and %d, slot start on cycle %d", trigger0, trigger1,
                  slot1.cycle)
    env.check(slot1.cycle == strobe, f"slot start on cycle {slot1.cycle}, planned {strobe}")
    env.check(held, "CTRL.COMMIT[1] clear before carrier 1's expansion could end")
    await env.note_slot(slot1)

    # Both lists keep the old slot, carrier 1 its old table
    expected = [Expected(r, slot0.cycle + wide.deadline + RECORD_BEATS * j,
                         f"carrier 0 record {j}") for j, r in enumerate(records0)]
    expected += [Expected(r, slot0.cycle + old.deadline + RECORD_BEATS * j,
                          f"carrier 1 record {j}") for j, r in enumerate(records1)]
    await after_swap(env, 1, new, "after carrier 1's expansion")
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + SLOT_CYCLES + new.deadline,
                           "slot edge")

    # The next list takes the new table
    region2, sent2 = blocks_region(rng, noise, new, [(0, (0, 0, 1, 5))], range(1))
    slot2 = await env.wait_slot()
    records2 = expect_list(new, {c: saturate(v) for c, v in region2.items()}, 1, slot2.count,
                           "new table")
    check_sent(new, records2, sent2, "new table")
    await env.decode_slot(1, new, region2, slot2, "new table", sent2)
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def region_across_strobe(dut):
    """A region whose last beat follows the next slot start keeps the slot of its first beat."""
    env = TopEnv(dut, symbol_cycles=SYMBOL_CYCLES, seed=94)
    rng = random.Random(94)
    noise = np.random.default_rng(94)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "region across a slot start")
    rntis = rng.sample(range(1, 1 << 16), 8)
    carrier = 2

    old = Settings(deadline=0, sizes=[24, 40, 0, 0], rntis=rntis, base=2, list_log=2,
                   candidates=[Candidate(0, 1, 0b0011), Candidate(4, 2, 0b0001),
                               Candidate(30, 0, 0b0010)])
    region, sent = blocks_region(rng, noise, old, [(0, (0, 1, 0, 3)), (1, (4, 2, 0, 4))],
                                 range(32))
    old.deadline = Planner().admit(SLOT_CYCLES + 200 + PLAN_LEAD, old, slack=100)
    new = swapped(old, rng, deadline=old.deadline + 333)

    slot0 = await env.commit(carrier, old)
    records = expect_list(old, {c: saturate(v) for c, v in region.items()}, carrier,
                          slot0.count, "old slot")
    check_sent(old, records, sent, "old slot")
    dut._log.info("model: %s", " ".join(STATUS_NAME[r.status] for r in records))
    await env.program(carrier, new)
    await env.write_ok(CTRL, 1 << (4 + carrier))

    # First beat 100 cycles before the strobe, last beat 123 after
    strobe = slot0.cycle + SLOT_CYCLES
    start = len(env.records)
    first = await env.send_at(env.region_frame(carrier, region), strobe - 100)
    trigger = env.llr_lasts[-1][0]
    slot1 = env.timebase.slots[-1]
    dut._log.info("region on cycles %d to %d, slot start on cycle %d", first, trigger,
                  slot1.cycle)
    env.check(first < slot1.cycle == strobe < trigger, "region does not straddle the slot start")
    await env.note_slot(slot1)
    expected = [Expected(r, slot0.cycle + old.deadline + RECORD_BEATS * j, f"record {j}")
                for j, r in enumerate(records)]
    await after_swap(env, carrier, new, "after the expansion")
    await env.check_stream(start, expected,
                           expected[-1].release - env.cycle + SLOT_CYCLES + new.deadline,
                           "region across the slot start")
    env.assert_clean()
