"""tk_top held table swap and refused shadow writes"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from tk_env import (ACTIVE, CTRL, PLAN_LEAD, RECORD_BEATS, SYMBOLS, THRESHOLD_OFF, Candidate,
                    Expected, Planner, Settings, TopEnv, blocks_region, cand_offset,
                    carrier_base, check_sent, expect_list, rnti_offset, saturate)
from tkmodel.records import STATUS_NAME

SYMBOL_CYCLES = 30
SLOT_CYCLES = SYMBOLS * SYMBOL_CYCLES
CARRIER = 0


async def write_at(env, address, value, cycle):
    """A write whose address and data valids are first seen on cycle; returns the response."""
    for channel in env.axil_channels():
        channel.pause = True
    task = cocotb.start_soon(env.write(address, value))
    await env.hold_axil_until(cycle)
    return await task


async def read_words(env, base, words):
    return {offset: await env.read_ok(base + offset) for offset in words}


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def held_swap(dut):
    """Shadow writes after a held slot start are refused and the swap takes the committed table."""
    env = TopEnv(dut, symbol_cycles=SYMBOL_CYCLES, seed=95)
    rng = random.Random(95)
    noise = np.random.default_rng(95)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "held swap")
    rntis = rng.sample(range(1, 1 << 16), 8)
    base = carrier_base(CARRIER)

    old = Settings(deadline=0, sizes=[24, 40, 0, 0], rntis=rntis, list_log=2,
                   candidates=[Candidate(0, 1, 0b0011), Candidate(4, 2, 0b0001)])
    region, sent = blocks_region(rng, noise, old, [(0, (0, 1, 1, 3)), (1, (4, 2, 0, 6))],
                                 range(32))
    old.deadline = Planner().admit(SLOT_CYCLES + 200 + PLAN_LEAD, old, slack=100)
    new = Settings(deadline=old.deadline + 100, sizes=[32, 48, 0, 0],
                   rntis=rng.sample(range(1, 1 << 16), 8), list_log=3, threshold=0x123,
                   candidates=[Candidate(8, 1, 0b0001), Candidate(0, 2, 0b0010, 0x3C)])
    refused = {THRESHOLD_OFF: 0x456, rnti_offset(3): 0x1ABCD, cand_offset(0): 0x8000_1100}

    slot0 = await env.commit(CARRIER, old)
    records = expect_list(old, {c: saturate(v) for c, v in region.items()}, CARRIER,
                          slot0.count, "held list")
    check_sent(old, records, sent, "held list")
    dut._log.info("model: %s", " ".join(STATUS_NAME[r.status] for r in records))
    await env.program(CARRIER, new)
    await env.write_ok(CTRL, 1 << (4 + CARRIER))

    # Region from 100 cycles before the strobe to 123 after, so the swap is held
    strobe = slot0.cycle + SLOT_CYCLES
    start = len(env.records)
    sender = cocotb.start_soon(env.send_at(env.region_frame(CARRIER, region), strobe - 100))

    # Shadow writes in the first cycle after the strobe and later in the hold
    responses = []
    for (offset, value), cycle in zip(refused.items(), (strobe + 1, strobe + 40, strobe + 80)):
        resp = await write_at(env, base + offset, value, cycle)
        dut._log.info("shadow write to 0x%03x seen from cycle %d: %s", offset, cycle, resp)
        responses.append((offset, cycle, resp))
    commit = (await env.read_ok(CTRL)) >> (4 + CARRIER) & 1
    active = await env.read_ok(base + ACTIVE + THRESHOLD_OFF)
    during = env.cycle
    first = await sender
    trigger = env.llr_lasts[-1][0]
    slot1 = env.timebase.slots[-1]
    dut._log.info("region on cycles %d to %d, slot start on cycle %d, checked on cycle %d",
                  first, trigger, slot1.cycle, during)
    env.check(first < slot1.cycle == strobe and during < trigger,
              "the writes did not fall inside the hold")
    await env.note_slot(slot1)
    for offset, cycle, resp in responses:
        env.check(resp == AxiResp.SLVERR,
                  f"shadow write to 0x{offset:03x} on cycle {cycle} got {resp}, want SLVERR")
    env.check(commit == 1, "CTRL.COMMIT cleared while the swap is held")
    env.check(active == old.threshold, f"active THRESHOLD {active:#x} during the hold")

    # The swap is taken after the expansion, with exactly the committed table
    for _ in range(50):
        if not (await env.read_ok(CTRL)) >> (4 + CARRIER) & 1:
            break
    words = new.words()
    active = await read_words(env, base + ACTIVE, words)
    shadow = await read_words(env, base, words)
    for name, seen in (("active", active), ("shadow", shadow)):
        wrong = [f"0x{o:03x} {seen[o]:#x} (want {w:#x})" for o, w in words.items()
                 if seen[o] != w]
        env.check(not wrong, f"{name} copy after the swap: " + "; ".join(wrong[:6]))

    # The list keeps the old table and slot
    expected = [Expected(r, slot0.cycle + old.deadline + RECORD_BEATS * j, f"record {j}")
                for j, r in enumerate(records)]
    await env.check_stream(start, expected,
                           expected[-1].release - env.cycle + SLOT_CYCLES + 400, "held list")

    # A shadow write is applied again once the bit is clear
    await env.write_ok(base + THRESHOLD_OFF, 0x456)
    value = await env.read_ok(base + THRESHOLD_OFF)
    env.check(value == 0x456, f"shadow THRESHOLD {value:#x} after the swap")
    await ClockCycles(dut.clk, 4)
    env.assert_clean()
