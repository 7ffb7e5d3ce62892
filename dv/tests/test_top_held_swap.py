"""tk_top held table swap and refused shadow writes"""

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from tk_env import (ACTIVE, CTRL, SYMBOLS, THRESHOLD_OFF, HeldSwap, TopEnv, carrier_base,
                    start_env)

SYMBOL_CYCLES = 30
SLOT_CYCLES = SYMBOLS * SYMBOL_CYCLES
CARRIER = 0


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def held_swap(dut):
    """Shadow writes after a held slot start are refused and the swap takes the committed table."""
    env, rng, noise = await start_env(dut, 95, SYMBOL_CYCLES, 30000, "held swap")
    base = carrier_base(CARRIER)
    swap = HeldSwap(rng, noise, SLOT_CYCLES)
    swap.new.deadline = swap.old.deadline + 100

    slot0 = await env.commit(CARRIER, swap.old)
    await env.program(CARRIER, swap.new)
    await env.write_ok(CTRL, 1 << (4 + CARRIER))

    # Write in the first cycle after the strobe and later in the hold
    await swap.run(env, CARRIER, slot0, (1, 40, 80), env.note_slot)

    # A shadow write is applied again once the bit is clear
    await env.write_ok(base + THRESHOLD_OFF, 0x456)
    value = await env.read_ok(base + THRESHOLD_OFF)
    env.check(value == 0x456, f"shadow THRESHOLD {value:#x} after the swap")
    await ClockCycles(dut.clk, 4)
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def writes_around_copy(dut):
    """Shadow writes around the copying slot start: refused until the copy, never copied."""
    env = TopEnv(dut, symbol_cycles=SYMBOL_CYCLES, seed=96)
    await env.reset()

    # Start the timebase after the reset synchronizer, so the block latches its first strobe
    await ClockCycles(dut.clk, 4)
    env.timebase.start()
    env.start_watchdog(30000, "writes around the copy")
    carrier = 1
    address = carrier_base(carrier) + THRESHOLD_OFF
    slot = await env.wait_slot()

    # One slot per write offset from the strobe, each with its own committed value
    outcomes = []
    for n, offset in enumerate(range(-3, 6)):
        committed, written = 0x100 + n, 0x200 + n
        await env.write_ok(address, committed)
        await env.write_ok(CTRL, 1 << (4 + carrier))
        strobe = slot.cycle + SLOT_CYCLES
        resp = await env.write_at(address, written, strobe + offset)
        await env.wait_until(strobe + 8)
        slot = env.timebase.slots[-1]
        assert slot.cycle == strobe, f"slot start on cycle {slot.cycle}, want {strobe}"
        ctrl = await env.read_ok(CTRL)
        active = await env.read_ok(address + ACTIVE)
        shadow = await env.read_ok(address)
        dut._log.info("write seen from %+d cycles: %s, shadow %#x, active %#x", offset, resp,
                      shadow, active)
        what = f"write {offset:+d} cycles from the slot start"
        env.check(not ctrl >> (4 + carrier) & 1, f"{what}: CTRL {ctrl:#x} after the slot start")
        env.check(active == committed, f"{what}: active THRESHOLD {active:#x}, want the "
                  f"committed {committed:#x}")
        want = written if resp == AxiResp.OKAY else committed
        env.check(resp in (AxiResp.OKAY, AxiResp.SLVERR) and shadow == want,
                  f"{what}: {resp}, shadow THRESHOLD {shadow:#x}, want {want:#x}")
        outcomes.append(resp == AxiResp.OKAY)

    # Refused while the bit is set, taken once the copy has cleared it
    env.check(outcomes == sorted(outcomes) and not outcomes[0] and outcomes[-1],
              f"writes taken by offset {dict(zip(range(-3, 6), outcomes))}")
    env.assert_clean()
