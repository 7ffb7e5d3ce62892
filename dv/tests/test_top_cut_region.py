"""tk_top region cut off before its last beat"""

import dataclasses

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from tk_env import (ACTIVE, CCE_BEATS, CTRL, MODE_OFF, SYMBOLS, THRESHOLD_OFF, WINDOW_OFF,
                    Candidate, Probe, Settings, attempt_record, blocks_region, carrier_base,
                    cce_beats, expand, input_error_count, saturate, start_env)
from tkmodel.records import REASON, STATUS

SYMBOL_CYCLES = 40
SLOT_CYCLES = SYMBOLS * SYMBOL_CYCLES
FIRST_BEAT = 10
CUT_CCES = (0, 1, 2)
CUT_BEATS = CCE_BEATS * len(CUT_CCES)
WRITE_AFTER = 20
THRESHOLDS = (0x111, 0x222, 0x333)


def window_word(base, count):
    return base & 3 | (count & 7) << 2


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def disabled_with_open_region(dut):
    """Carrier disabled while its region has no last beat: the swap is taken, the bank freed."""
    env, rng, noise = await start_env(dut, 107, SYMBOL_CYCLES, 40000, "cut region")
    probe = Probe(env)
    rntis = rng.sample(range(1, 1 << 16), 8)
    base0, base1 = carrier_base(0), carrier_base(1)

    # Carrier 0 on quarter 1, carrier 1 on quarter 2
    owner = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=1, list_log=1,
                     candidates=[Candidate(0, 0, 0b0001), Candidate(2, 1, 0b0001)])
    mover = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=2, list_log=1,
                     candidates=[Candidate(0, 1, 0b0001), Candidate(4, 2, 0b0001)])
    owner.deadline = env.deadline_for(owner)
    mover.deadline = env.deadline_for(mover)
    disabled = dataclasses.replace(owner, enable=0)

    # Put carrier 1's block into the cut region, so that a complete flag left set would decode
    cut, _ = blocks_region(rng, noise, mover, [(0, (0, 1, 0, 2))], CUT_CCES)
    region1, sent1 = blocks_region(rng, noise, mover, [(1, (4, 2, 0, 5))], range(3, 32))
    stale = {c: saturate(v) for c, v in {**region1, **cut}.items()}
    record = attempt_record(mover, stale, expand(mover)[0])
    assert record.status == STATUS["DETECTED"], "the cut region's block does not decode"

    slot0 = await env.commit_many({0: owner, 1: mover})
    strobe = slot0.cycle + SLOT_CYCLES

    # Send CCEs 0 to 2 without llr_tlast and hold back the region's next beat
    beats = [beat for c in CUT_CCES for beat in cce_beats(0, c, cut[c])]
    beats += cce_beats(0, 3, cut[0], range(1))
    first = await env.send_at(env.beats_frame(beats), strobe + FIRST_BEAT, pause_after=CUT_BEATS)
    assert env.timebase.slots[-1].cycle == strobe, "the cut region missed its slot start"
    dut._log.info("slot start on cycle %d, %d beats of carrier 0 from cycle %d, no llr_tlast",
                  strobe, CUT_BEATS, first)

    # Disable carrier 0 and commit it
    await env.program(0, disabled)
    await env.write_ok(CTRL, 1 << 4)

    # Three slot starts, each followed by a shadow write
    address = base0 + THRESHOLD_OFF
    for n, value in enumerate(THRESHOLDS, 1):
        slot = strobe + n * SLOT_CYCLES
        resp = await env.write_at(address, value, slot + WRITE_AFTER)
        assert env.timebase.slots[-1].cycle == slot, f"slot start {n} not on cycle {slot}"
        ctrl = await env.read_ok(CTRL)
        active = await env.read_ok(base0 + ACTIVE + MODE_OFF)
        shadow = await env.read_ok(address)
        dut._log.info("slot start %d on cycle %d: CTRL %#x, active MODE %#x, THRESHOLD write "
                      "%s, shadow %#x", n, slot, ctrl, active, resp.name, shadow)
        what = f"slot start {n} (cycle {slot})"
        env.check(not ctrl >> 4 & 1, f"{what}: CTRL {ctrl:#x}, COMMIT[0] still set")
        env.check(active == disabled.words()[MODE_OFF],
                  f"{what}: active MODE of carrier 0 is {active:#x}, want ENABLE = 0")
        env.check(resp == AxiResp.OKAY and shadow == value,
                  f"{what}: THRESHOLD write on cycle {slot + WRITE_AFTER} got {resp.name}, shadow "
                  f"{shadow:#x}, want OKAY and {value:#x}")
        if resp == AxiResp.OKAY:
            env.shadow[address] = value

    # Move carrier 1 onto the quarter that carrier 0 gave up
    word = window_word(1, 1)
    resp = await env.write(base1 + WINDOW_OFF, word)
    shadow = await env.read_ok(base1 + WINDOW_OFF)
    dut._log.info("carrier 1 WINDOW write %#x: %s, shadow reads %#x", word, resp.name, shadow)
    env.check(resp == AxiResp.OKAY and shadow == word,
              f"carrier 1 WINDOW write got {resp.name}, shadow {shadow:#x}, want OKAY and "
              f"{word:#x}")
    env.assert_clean()
    env.shadow[base1 + WINDOW_OFF] = word

    # Release the held beat, which a disabled carrier drops as an input error
    lasts = len(env.llr_lasts)
    env.llr.pause = False
    await env.llr.wait()
    await ClockCycles(dut.clk, 4)
    assert len(env.llr_lasts) == lasts + 1, "the held beat was not accepted"
    errors = await env.read_ok(input_error_count(0))
    dut._log.info("held beat on cycle %d, INPUT_ERROR_COUNT[0] %d", env.llr_lasts[-1][0], errors)
    env.check(errors == 1, f"INPUT_ERROR_COUNT[0] is {errors} after the held beat, want 1")

    # Carrier 1 decodes in quarter 1, where the cut region's flags must be clear
    moved = dataclasses.replace(mover, base=1)
    slot = await env.commit(1, moved)
    active = await env.read_ok(base1 + ACTIVE + WINDOW_OFF)
    env.check(active == word, f"active WINDOW of carrier 1 is {active:#x}, want {word:#x}")
    trigger = env.cycle
    records = await env.decode_slot(1, moved, region1, slot, "carrier 1 in quarter 1", sent1)
    assert records[0].reason == REASON["INCOMPLETE"], "the model decodes the cut CCEs"
    places = sorted({r[1:3] for r in probe.reads_between(trigger, env.cycle)})
    dut._log.info("carrier 1 read bank and quarter %s", places)
    env.check(places == [(0, 1)], f"carrier 1 read bank and quarter {places}, want (0, 1)")

    # Enable carrier 0 again on quarter 2, with a fresh slot for its next region
    again = dataclasses.replace(owner, base=2)
    await env.write_ok(base0 + WINDOW_OFF, window_word(2, 1))
    env.shadow[base0 + WINDOW_OFF] = window_word(2, 1)
    region0, sent0 = blocks_region(rng, noise, again, [(0, (0, 0, 0, 1)), (1, (2, 1, 0, 4))],
                                   range(4))
    slot = await env.commit(0, again)
    dut._log.info("carrier 0 enabled again at the slot start on cycle %d, count %#x",
                  slot.cycle, slot.count)
    trigger = env.cycle
    await env.decode_slot(0, again, region0, slot, "carrier 0 enabled again", sent0)
    places = sorted({r[2] for r in probe.reads_between(trigger, env.cycle)})
    dut._log.info("carrier 0 read quarters %s", places)
    env.check(places == [2], f"carrier 0 read quarters {places}, want 2")
    env.assert_clean()
