"""tk_top registers and blind search"""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from tk_env import (ACTIVE, CTRL, DECODE_COUNT, DETECT_COUNT, ID, ID_VALUE, IRQ_DETECTION,
                    IRQ_ENABLE, IRQ_LATE, IRQ_LIST_DONE, IRQ_STATUS, LATE_COUNT, MODE_OFF,
                    RECORD_COUNT, STATUS_REG, WINDOW_OFF, Candidate, Expected, Settings, TopEnv,
                    carrier_base, expand, expect_list, make_block, place_dci, saturate,
                    small_slot)
from tkmodel.records import STATUS


async def check_reset_outputs(env):
    """Ready and valid outputs during and right after rst_n."""
    dut = env.dut
    await ClockCycles(dut.clk, 2)
    low = ("llr_tready", "res_tvalid", "irq", "s_axil_awready", "s_axil_wready",
           "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid")
    for name in low:
        env.check(env.bit(getattr(dut, name)) == 0, f"{name} high while rst_n is low")
    await env.reset()
    await ClockCycles(dut.clk, 4)
    ready = [c for c, level in env.tready_log if level == 1]
    env.check(ready and ready[0] == 2,
              f"llr_tready first high on cycle {ready[0] if ready else None}, want 2")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def smoke(dut):
    """Reset values, unmapped and read-only accesses, field masks."""
    env = TopEnv(dut)
    await check_reset_outputs(env)
    env.start_watchdog(5000, "smoke")

    dut._log.info("reset values")
    value, resp = await env.read(ID)
    env.check(resp == AxiResp.OKAY and value == ID_VALUE, f"ID {value:#x} {resp}")
    value, resp = await env.read(CTRL)
    env.check(resp == AxiResp.OKAY and value == 0, f"CTRL {value:#x} {resp}")
    for address in (STATUS_REG, IRQ_STATUS, RECORD_COUNT, DETECT_COUNT, DECODE_COUNT):
        value = await env.read_ok(address)
        env.check(value == 0, f"register 0x{address:04x} is {value:#x} after reset")

    dut._log.info("unmapped addresses")
    for address in (0x0030, 0x0080, 0x0FFC, 0x1014, 0x1400 * 4, 0xFFFC):
        value, resp = await env.read(address)
        env.check(resp == AxiResp.SLVERR and value == 0,
                  f"read of unmapped 0x{address:04x}: {value:#x} {resp}")
    resp = await env.write(0x0030, 0x12345678)
    env.check(resp == AxiResp.SLVERR, f"write to unmapped 0x0030: {resp}")

    dut._log.info("read-only registers")
    resp = await env.write(ID, 0)
    env.check(resp == AxiResp.SLVERR, f"write to ID: {resp}")
    env.check(await env.read_ok(ID) == ID_VALUE, "ID changed by a write")
    mode = carrier_base(1) + MODE_OFF
    resp = await env.write(mode + ACTIVE, 1)
    env.check(resp == AxiResp.SLVERR, f"write to the active MODE copy: {resp}")

    dut._log.info("field masks and window limits")
    await env.write_ok(mode, 0xFFFFFFFF)
    value = await env.read_ok(mode)
    env.check(value == 0x77, f"MODE reads {value:#x} after writing all ones, want 0x77")
    value = await env.read_ok(mode + ACTIVE)
    env.check(value == 0, f"active MODE {value:#x} without a commit")
    window = carrier_base(1) + WINDOW_OFF
    await env.write_ok(window, 1 | 2 << 2)
    for bad in (5 << 2, 3 | 2 << 2):
        resp = await env.write(window, bad)
        env.check(resp == AxiResp.SLVERR, f"WINDOW write {bad:#x}: {resp}")
    value = await env.read_ok(window)
    env.check(value == 1 | 2 << 2, f"WINDOW {value:#x} after refused writes")
    env.assert_clean()


def slot_a(rng, noise, rntis, deadline_of):
    """Noiseless blocks at levels 16 and 8 (py3gpp) and 4, 2, 1 (model encoder)."""
    sizes = [39, 64, 20, 12]
    region = {c: np.array([rng.randint(-128, 127) for _ in range(108)]) for c in range(32)}
    sent = []
    blocks = [(0, 4, 0, 2), (16, 3, 1, 1), (24, 2, 2, 5), (28, 1, 3, 7), (30, 0, 2, 0)]
    for index, (cce, al_code, size_index, rnti) in enumerate(blocks):
        payload, llrs = make_block(rng, noise, sizes[size_index], rntis[rnti], 1 << al_code)
        place_dci(region, cce, llrs)
        sent.append((index, size_index, payload, rnti))
    candidates = [Candidate(0, 4, 0b0001), Candidate(16, 3, 0b0010, 0x0F),
                  Candidate(24, 2, 0b0101, 0xF0), Candidate(28, 1, 0b1000),
                  Candidate(30, 0, 0b0100), Candidate(31, 0, 0b0100),
                  Candidate(28, 1, 0b1000, 0x80), Candidate(31, 0, 0b0001, 0x00)]
    settings = Settings(deadline=0, sizes=sizes, rntis=rntis, candidates=candidates)
    settings.deadline = deadline_of(settings)
    return settings, region, sent


def slot_b(rng, noise, rntis, deadline_of):
    """Mildly noisy blocks whose lanes go past 31 before the block saturates them."""
    sizes = [140, 31, 60, 0]
    region = {c: np.array([rng.randint(-40, 40) for _ in range(108)]) for c in range(32)}
    sent = []
    blocks = [(0, 4, 0, 6), (16, 3, 1, 3), (24, 0, 2, 4), (28, 2, 1, 1)]
    for index, (cce, al_code, size_index, rnti) in enumerate(blocks):
        payload, llrs = make_block(rng, noise, sizes[size_index], rntis[rnti], 1 << al_code,
                                   snr_db=3.0, scale=4.0, clip=128)
        place_dci(region, cce, llrs)
        sent.append((index, size_index, payload, rnti))
    candidates = [Candidate(0, 4, 0b0001), Candidate(16, 3, 0b0010),
                  Candidate(24, 0, 0b0100), Candidate(28, 2, 0b0010)]
    settings = Settings(deadline=0, sizes=sizes, rntis=rntis, candidates=candidates)
    settings.deadline = deadline_of(settings)
    return settings, region, sent


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def blind_search(dut):
    """One carrier at L = 8: every record field, payload, cycle count and release cycle."""
    env = TopEnv(dut, symbol_cycles=100, seed=11)
    rng = random.Random(11)
    noise = np.random.default_rng(11)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "blind search")
    carrier = 2

    records = []
    for name, build in (("slot A", slot_a), ("slot B", slot_b)):
        rntis = rng.sample(range(1, 1 << 16), 8)
        settings, region, sent = build(rng, noise, rntis, env.deadline_for)

        # Screen every detection above the median metric of slot B
        if name == "slot B":
            trial = expect_list(settings, {c: saturate(v) for c, v in region.items()},
                                carrier, 0, name)
            metrics = sorted(r.metric for r in trial if r.status == STATUS["DETECTED"])
            settings.threshold = max(metrics[len(metrics) // 2] - 1, 0) if metrics else 0xFFFF
            dut._log.info("%s: metrics %s, threshold %d", name, metrics, settings.threshold)

        dut._log.info("%s: %d attempts, DEADLINE %d", name, len(expand(settings)),
                      settings.deadline)
        slot = await env.commit(carrier, settings)
        records += await env.decode_slot(carrier, settings, region, slot, name, sent)
        env.assert_clean()

    dut._log.info("counters and interrupt")
    detected = sum(r.status == STATUS["DETECTED"] for r in records)
    decoded = sum(r.predicted != 0 for r in records)
    for address, want, what in ((RECORD_COUNT, len(records), "RECORD_COUNT"),
                                (DETECT_COUNT, detected, "DETECT_COUNT"),
                                (DECODE_COUNT, decoded, "DECODE_COUNT")):
        value = await env.read_ok(address)
        env.check(value == want, f"{what} {value}, want {want}")
    irq_status = await env.read_ok(IRQ_STATUS)
    env.check(irq_status & (IRQ_LIST_DONE | IRQ_DETECTION) == IRQ_LIST_DONE | IRQ_DETECTION,
              f"IRQ_STATUS {irq_status:#x} lacks LIST_DONE or DETECTION")
    env.check(env.bit(dut.irq) == 0, "irq high with IRQ_ENABLE clear")
    await env.write_ok(IRQ_ENABLE, IRQ_LIST_DONE)
    await ClockCycles(dut.clk, 3)
    env.check(env.bit(dut.irq) == 1, "irq low with LIST_DONE pending and enabled")
    await env.write_ok(IRQ_STATUS, IRQ_LIST_DONE)
    await ClockCycles(dut.clk, 3)
    env.check(env.bit(dut.irq) == 0, "irq still high after LIST_DONE was cleared")
    env.assert_clean()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def backpressure(dut):
    """Random sink pauses: records late but complete and in order, LATE counted."""
    env = TopEnv(dut, symbol_cycles=150, seed=12)
    rng = random.Random(12)
    noise = np.random.default_rng(12)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(30000, "backpressure")
    carrier = 1

    settings, region, sent = small_slot(
        rng, noise, blocks=((0, 1, 1, 3), (4, 0, 0, 5), (6, 0, 2, 1), (8, 1, 0, 0)))
    settings.deadline = env.deadline_for(settings)
    slot = await env.commit(carrier, settings)
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier,
                          slot.count, "list")
    deadline = slot.cycle + settings.deadline

    pauses = random.Random(12)

    def pause_pattern():
        while True:
            yield pauses.random() < 0.7

    env.sink.set_pause_generator(pause_pattern())
    start = len(env.records)
    trigger = await env.write_region(carrier, region)
    dut._log.info("trigger on cycle %d, D = %d, sink paused 70 %% of cycles", trigger, deadline)
    await env.wait_records(start + len(records), deadline - env.cycle + 400, "records")
    env.sink.set_pause_generator(None)
    env.sink.pause = False
    seen = env.records[start:]

    late = 0
    for j, got in enumerate(seen):
        release = deadline + 5 * j
        free = seen[j - 1].finished + 1 if j else release
        env.check(got.presented == max(release, free),
                  f"record {j} presented on cycle {got.presented}, release {release}, stream "
                  f"free on {free}")
        late += got.accepted > release
        dut._log.info("record %d: release %d, presented %d, first beat %d, last %d", j, release,
                      got.presented, got.accepted, got.finished)
    env.compare(seen, [Expected(r, None, f"record {j}") for j, r in enumerate(records)])
    assert late, "no record was late, so the test did not exercise the LATE path"

    value = await env.read_ok(LATE_COUNT)
    env.check(value == late, f"LATE_COUNT {value}, want {late}")
    status = await env.read_ok(STATUS_REG)
    env.check(status & 2, f"STATUS {status:#x} without LATE")
    irq = await env.read_ok(IRQ_STATUS)
    env.check(irq & IRQ_LATE, f"IRQ_STATUS {irq:#x} without LATE")
    await env.write_ok(IRQ_STATUS, IRQ_LATE)
    status = await env.read_ok(STATUS_REG)
    env.check(not status & 2, f"STATUS {status:#x}: LATE not cleared through IRQ_STATUS")
    env.assert_clean()
