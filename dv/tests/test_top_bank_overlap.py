"""tk_top next region written while the last attempt reads"""

import dataclasses
import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (CCE_BEATS, CTRL, RECORD_BEATS, STATUS_REG, SYMBOLS, Candidate, Expected,
                    Planner, Probe, Settings, TopEnv, blocks_region, check_sent, expand,
                    expect_list, list_work, saturate)
from tkmodel.records import STATUS_NAME

CARRIER = 0
SYMBOL_CYCLES = 40
SLOT_CYCLES = SYMBOLS * SYMBOL_CYCLES
REGION_AT = 150

# Six attempts, the last at AL 16 so that its soft-bit reads take 112 cycles
CANDIDATES = [Candidate(0, 2, 0b0001), Candidate(4, 2, 0b0001), Candidate(8, 1, 0b0001),
              Candidate(10, 1, 0b0001), Candidate(12, 0, 0b0001), Candidate(16, 4, 0b0001)]


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def region_during_last_reads(dut):
    """The next region goes into the other bank while the last attempt reads the first."""
    env = TopEnv(dut, symbol_cycles=SYMBOL_CYCLES, seed=100)
    rng = random.Random(100)
    noise = np.random.default_rng(100)
    await env.reset()
    probe = Probe(env)
    env.timebase.start()
    env.start_watchdog(80000, "region during the last reads")
    rntis = rng.sample(range(1, 1 << 16), 8)

    first = Settings(deadline=0, sizes=[12, 0, 0, 0], rntis=rntis, list_log=1,
                     candidates=CANDIDATES)
    blocks = [(0, (0, 2, 0, 1)), (2, (8, 1, 0, 2)), (4, (12, 0, 0, 3)), (5, (16, 4, 0, 4))]
    region1, sent1 = blocks_region(rng, noise, first, blocks, range(32))
    region2, sent2 = blocks_region(rng, noise, first, blocks, range(32))
    planner = Planner()
    first.deadline = planner.admit(REGION_AT + 32 * CCE_BEATS + 300, first, slack=200)
    attempts = expand(first)
    assert len(attempts) == len(list_work(first)) == len(CANDIDATES)
    earlier = sum(CCE_BEATS << a.al_code for a in attempts[:-1])
    last = CCE_BEATS << attempts[-1].al_code

    # The second list's slot starts after the first's records, so it gets a later deadline
    second = dataclasses.replace(first, deadline=first.deadline + 2 * SLOT_CYCLES
                                 + RECORD_BEATS * len(attempts) + first.deadline)
    slot1 = await env.commit(CARRIER, first)
    await env.program(CARRIER, second)
    await env.write_ok(CTRL, 1 << (4 + CARRIER))
    records1 = expect_list(first, {c: saturate(v) for c, v in region1.items()}, CARRIER,
                           slot1.count, "first list")
    check_sent(first, records1, sent1, "first list")
    dut._log.info("first list model: %s", " ".join(STATUS_NAME[r.status] for r in records1))
    start = len(env.records)
    await env.wait_until(slot1.cycle + REGION_AT)
    trigger1 = await env.write_region(CARRIER, region1)
    dut._log.info("first trigger on cycle %d, D = %d; the last attempt reads after %d words",
                  trigger1, slot1.cycle + first.deadline, earlier)

    # Start the next region on the last attempt's first soft-bit read
    while len([r for r in probe.reads if r[0] > trigger1]) < earlier + 1:
        await ClockCycles(dut.clk, 1)
    begin = [r for r in probe.reads if r[0] > trigger1][earlier][0]
    beats = 32 * CCE_BEATS
    frame = env.region_frame(CARRIER, region2)
    first_beat = await env.send_at(frame, env.cycle + 3, pause_after=beats - 1)
    slot2 = [s for s in env.timebase.slots if s.cycle <= first_beat][-1]
    env.check(slot2 is not slot1, "the last attempt read in the first list's slot")
    dut._log.info("last attempt reads from cycle %d, next region from cycle %d", begin,
                  first_beat)

    # Check that the reads of bank 0 and the writes of bank 1 overlap by cycle
    written = range(first_beat, first_beat + beats - 1)
    reads = [r for r in probe.reads if r[0] > trigger1][earlier:earlier + last]
    overlap = [r for r in reads if r[0] in written]
    dut._log.info("last attempt read %d words on cycles %s, %d of them during the writes",
                  len(reads), [r[0] for r in reads[:1] + reads[-1:]], len(overlap))
    env.check(len(reads) == last and all(r[1] == 0 for r in reads),
              f"last attempt read {len(reads)} words, banks {sorted({r[1] for r in reads})}")
    env.check(overlap, "no read of the last attempt fell while the next region was written")

    # Finish the region once the first list has left, then check both lists
    expected = [Expected(r, slot1.cycle + first.deadline + RECORD_BEATS * j, f"first record {j}")
                for j, r in enumerate(records1)]
    await env.check_stream(start, expected, slot1.cycle + first.deadline - env.cycle + 400,
                           "first list")
    status = await env.read_ok(STATUS_REG)
    env.check(not status >> (4 + CARRIER) & 1, f"STATUS {status:#x}: first list in flight")
    records2 = expect_list(second, {c: saturate(v) for c, v in region2.items()}, CARRIER,
                           slot2.count, "second list")
    check_sent(second, records2, sent2, "second list")
    start = len(env.records)
    env.llr.pause = False
    await env.llr.wait()
    await ClockCycles(dut.clk, 4)
    trigger2 = env.llr_lasts[-1][0]
    deadline2 = slot2.cycle + second.deadline
    dut._log.info("second trigger on cycle %d, D = %d", trigger2, deadline2)
    expected = [Expected(r, deadline2 + RECORD_BEATS * j, f"second record {j}")
                for j, r in enumerate(records2)]
    await env.check_stream(start, expected, deadline2 - env.cycle + trigger2 - slot2.cycle + 400,
                           "second list")
    banks = sorted({r[1] for r in probe.reads if r[0] > trigger2})
    env.check(banks == [1], f"second list read banks {banks}")
    env.assert_clean()
