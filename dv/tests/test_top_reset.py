"""tk_top soft reset and rst_n"""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from tk_env import (ACTIVE, CTRL, ID, ID_VALUE, IRQ_ENABLE, MODE_OFF, RECORD_COUNT, SLOT_START,
                    STATUS_REG, Expected, carrier_base, commit_small_slot, expect_list,
                    input_error_count, overrun_count, saturate, small_slot, start_env)


def accepted_beats(env, cycle):
    return [c for c, _ in env.llr_beats if c == cycle]


async def start_held_accesses(env):
    """Queue one AXI4-Lite read and one write with their channels paused."""
    for channel in env.axil_channels():
        channel.pause = True
    read = cocotb.start_soon(env.read(ID))
    write = cocotb.start_soon(env.write(IRQ_ENABLE, 0))
    return read, write


async def check_ports_after(env, end, read, write, what):
    """Every port is used on the first cycle after the soft reset, cycle end."""
    value, resp = await read
    env.check(value == ID_VALUE and resp == 0, f"{what}: ID read {value:#x} {resp}")
    resp = await write
    env.check(resp == 0, f"{what}: write {resp}")
    for name in ("arvalid", "awvalid", "wvalid"):
        env.check(end in env.axil_rises[name],
                  f"{what}: {name} not raised on cycle {end} ({env.axil_rises[name][-2:]})")
    env.check(accepted_beats(env, end), f"{what}: no LLR beat accepted on cycle {end}")
    env.check(env.bit(env.dut.res_tready) == 1, f"{what}: sink not ready")


def tready_edges(env, since):
    return [(c, level) for c, level in env.tready_log if c >= since]


async def decode_after_discard(env, carrier, settings, rng, noise):
    """No count from the discarded beats, then a normal slot with the settings kept."""
    for address in (input_error_count(carrier), overrun_count(carrier)):
        value = await env.read_ok(address)
        env.check(value == 0, f"register 0x{address:04x} is {value} after discarded beats")
    env.assert_clean()

    again, region, sent = small_slot(rng, noise, rntis=settings.rntis)
    again.deadline = settings.deadline
    slot = await env.wait_slot()
    await env.decode_slot(carrier, again, region, slot, "slot after the soft reset", sent)
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def soft_reset_mid_record(dut):
    """The record in flight finishes unchanged and nothing else of the list leaves."""
    env, rng, noise = await start_env(dut, 31, 250, 30000, "soft reset mid-record")
    carrier = 0

    settings, region, sent, slot = await commit_small_slot(env, carrier, rng, noise)
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier,
                          slot.count, "list")
    deadline = slot.cycle + settings.deadline
    start = len(env.records)
    trigger = await env.write_region(carrier, region)
    dut._log.info("trigger on cycle %d, D = %d", trigger, deadline)

    # Stall the sink after the first beat of record 0
    while env.in_record() < 1:
        if env.cycle > deadline + 50:
            raise AssertionError(f"no record beat by cycle {env.cycle}, D = {deadline}")
        await RisingEdge(dut.clk)
    env.sink.pause = True
    await ClockCycles(dut.clk, 4)
    held = env.in_record()
    assert 1 <= held <= 4, f"sink stalled after {held} beats, not inside a record"
    dut._log.info("sink stalled with %d beats of record 0 accepted", held)

    await env.write_ok(CTRL, 1)
    await RisingEdge(dut.clk)
    written = env.b_cycles[-1]
    ctrl = await env.read_ok(CTRL)
    env.check(ctrl & 1, f"CTRL {ctrl:#x}: soft reset not busy while the record waits")
    dut._log.info("soft reset written on cycle %d", written)

    # Beats and accesses waiting for the end of the reset
    read, write = await start_held_accesses(env)
    await env.llr.send(env.region_frame(carrier, env.noise_region(range(4))))
    await ClockCycles(dut.clk, 60)
    env.check(env.in_record() == held and len(env.records) == start,
              "results moved while the sink stalled")
    env.check(tready_edges(env, written) == [(written + 1, 0)],
              f"llr_tready edges {tready_edges(env, written)}, want low from {written + 1}")

    env.sink.pause = False
    await env.wait_records(start + 1, 100, "record in flight")
    finish = env.records[-1].finished
    end = finish + 2
    await env.hold_axil_until(end)
    await ClockCycles(dut.clk, 20)
    env.compare(env.records[start:start + 1], [Expected(records[0], deadline, "record 0")])
    env.check(tready_edges(env, written) == [(written + 1, 0), (end, 1)],
              f"llr_tready edges {tready_edges(env, written)}, want high again on {end}")
    await check_ports_after(env, end, read, write, "after the mid-record reset")
    ctrl = await env.read_ok(CTRL)
    env.check(ctrl & 1 == 0, f"CTRL {ctrl:#x} after the soft reset ended")

    # Nothing else of the list, and no trigger from the discarded region
    await env.llr.wait()
    await ClockCycles(dut.clk, max(deadline + 5 * len(records) + 200 - env.cycle, 200))
    env.check(len(env.records) == start + 1,
              f"{len(env.records) - start - 1} records left after the soft reset")
    await decode_after_discard(env, carrier, settings, rng, noise)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def soft_reset_mid_region(dut):
    """Beats up to the next TLAST are dropped, then the next region decodes."""
    env, rng, noise = await start_env(dut, 32, 250, 30000, "soft reset mid-region")
    carrier = 1

    settings, region, sent, slot = await commit_small_slot(env, carrier, rng, noise)
    start = len(env.records)
    await env.llr.send(env.region_frame(carrier, region))
    await ClockCycles(dut.clk, 60)

    await env.write_ok(CTRL, 1)
    dut._log.info("write returned on cycle %d", env.cycle)
    read, write = await start_held_accesses(env)
    await Timer(1, "ns")
    written = env.b_cycles[-1]
    end = written + 3
    dut._log.info("soft reset written on cycle %d, mid-region", written)
    await env.hold_axil_until(end)
    await ClockCycles(dut.clk, 20)
    env.check(tready_edges(env, written) == [(written + 1, 0), (end, 1)],
              f"llr_tready edges {tready_edges(env, written)}, want low on "
              f"{written + 1} and {written + 2}")
    await check_ports_after(env, end, read, write, "after the mid-region reset")

    await env.llr.wait()
    await ClockCycles(dut.clk, max(slot.cycle + settings.deadline + 200 - env.cycle, 200))
    env.check(len(env.records) == start, "a record left for the discarded region")
    await decode_after_discard(env, carrier, settings, rng, noise)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """rst_n while a list decodes and a region arrives, then a normal slot."""
    env, rng, noise = await start_env(dut, 33, 250, 40000, "rst_n mid-traffic")
    carrier = 3

    settings, region, sent, slot = await commit_small_slot(env, carrier, rng, noise)
    start = len(env.records)
    trigger = await env.write_region(carrier, region)
    deadline = slot.cycle + settings.deadline
    dut._log.info("trigger on cycle %d, D = %d", trigger, deadline)
    await ClockCycles(dut.clk, 400)
    await env.llr.send(env.region_frame(carrier, env.noise_region(range(8))))
    await ClockCycles(dut.clk, 20)
    left = deadline - env.cycle

    dut._log.info("rst_n asserted on cycle %d", env.cycle)
    await env.reset(5)
    await ClockCycles(dut.clk, 4)
    ready = [c for c, level in env.tready_log if level == 1]
    env.check(ready and ready[0] == 2,
              f"llr_tready first high on cycle {ready[0] if ready else None}, want 2")
    for address in (CTRL, STATUS_REG, RECORD_COUNT, SLOT_START, input_error_count(carrier),
                    carrier_base(carrier) + MODE_OFF,
                    carrier_base(carrier) + ACTIVE + MODE_OFF):
        value = await env.read_ok(address)
        env.check(value == 0, f"register 0x{address:04x} is {value:#x} after rst_n")
    await ClockCycles(dut.clk, max(left + 5 * 3 + 200, 200))
    env.check(len(env.records) == start, "a record of the list left after rst_n")
    env.assert_clean()

    settings, region, sent, slot = await commit_small_slot(env, carrier, rng, noise)
    await env.decode_slot(carrier, settings, region, slot, "slot after rst_n", sent)
    env.assert_clean()
