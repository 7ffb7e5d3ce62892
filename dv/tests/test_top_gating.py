"""tk_top clock gates"""

import random
import re

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from tk_env import (ACTIVE, CCE_LLRS, CTRL, GATES_OPEN, MODE_OFF, RECORD_BEATS, STATUS_REG,
                    Candidate, Expected, GateWatch, Settings, blocks_region, carrier_base,
                    entry_case, expand, expect_list, message_length, saturate, small_slot,
                    start_env)
from tkmodel.construction import construct
from tkmodel.records import STATUS, STATUS_NAME
from tkmodel.rrec import rate_recover
from tkmodel.scl import scl_decode

PREFIX = "top_gating_"
IDLE_CYCLES = 300
LIST_MAX = 8


def path_index(name):
    """Path slot of a gate's state from its name, or None for state shared by every path.

    The path gates, the LLR and partial-sum copies and the CRC state sit in scopes g_path[l]
    and g_state[l]. The set slots (g_slot) and channel buffers (g_chan) belong to no path.
    """
    found = re.findall(r"(?:^|\.)g_(?:path|state)\[(\d+)\]", name)
    return int(found[0]) if found else None


def pruned(settings, region, attempt):
    """True when the model ends the attempt with no live path."""
    code = construct(message_length(attempt.size), CCE_LLRS << attempt.al_code)
    llrs = np.concatenate([saturate(region[attempt.first_cce + k])
                           for k in range(1 << attempt.al_code)])
    result = scl_decode(rate_recover(llrs, code), code, settings.list_log, settings.mode,
                        attempt.rnti_mask, settings.rntis)
    return not result.found and not any(result.live)


async def read_ctrl(env, want, what):
    ctrl = await env.read_ok(CTRL)
    env.check(ctrl == want, f"{what}: CTRL reads {ctrl:#x}, want {want:#x}")
    return ctrl


async def wait_soft_reset(env, what, limit=200):
    for _ in range(limit):
        ctrl = await env.read_ok(CTRL)
        if not ctrl & 1:
            return ctrl
    raise AssertionError(f"{what}: soft reset still busy")


@entry_case(PREFIX, 10)
async def registers(dut):
    """CTRL.GATES_OPEN: reset value, read back, kept over a soft reset, apart from the other bits."""
    env, rng, noise = await start_env(dut, 401, 60, 40000, "gate bit registers")
    carrier = 0

    # Read the reset value and the bit back
    await read_ctrl(env, 0, "after rst_n")
    await env.write_ok(CTRL, GATES_OPEN)
    written = env.cycle
    await read_ctrl(env, GATES_OPEN, "after writing 1")
    status = await env.read_ok(STATUS_REG)
    env.check(status & 1 == 0, f"STATUS {status:#x}: the gate bit started a soft reset")
    lows = [c for c, level in env.tready_log if c >= written and level == 0]
    env.check(not lows, f"llr_tready low on cycles {lows[:4]} after the gate bit was written")
    await env.write_ok(CTRL, 0)
    await read_ctrl(env, 0, "after writing 0")
    await env.write_ok(CTRL, GATES_OPEN)
    await read_ctrl(env, GATES_OPEN, "after writing 1 again")

    # Commit with the gate bit set
    settings, _, _ = small_slot(rng, noise)
    settings.deadline = 5000
    await env.program(carrier, settings)
    await env.write_ok(CTRL, GATES_OPEN | 1 << (4 + carrier))
    ctrl = await env.read_ok(CTRL)
    env.check(ctrl & ~(1 << (4 + carrier)) == GATES_OPEN,
              f"CTRL {ctrl:#x} after a commit written with the gate bit")
    slot = await env.timebase.next_slot()
    for _ in range(8):
        ctrl = await env.read_ok(CTRL)
        if not ctrl >> (4 + carrier) & 1:
            break
    env.check(ctrl == GATES_OPEN, f"CTRL {ctrl:#x} after the swap at cycle {slot.cycle}")
    active = await env.read_ok(carrier_base(carrier) + ACTIVE + MODE_OFF)
    env.check(active == settings.words()[MODE_OFF], f"active MODE {active:#x} after the commit")

    # Keep the bit over a soft reset
    await env.write_ok(CTRL, GATES_OPEN | 1)
    written = env.cycle
    ctrl = await wait_soft_reset(env, "gate bit set")
    await ClockCycles(dut.clk, 4)
    edges = [level for c, level in env.tready_log if c >= written - 4]
    env.check(edges[:2] == [0, 1], f"llr_tready edges {edges} around the soft reset")
    env.check(ctrl == GATES_OPEN, f"CTRL {ctrl:#x} after a soft reset with the gate bit set")
    await ClockCycles(dut.clk, 50)
    await read_ctrl(env, GATES_OPEN, "50 cycles after the soft reset")

    # Clear the bit with a soft reset written without it
    await env.write_ok(CTRL, 1)
    ctrl = await wait_soft_reset(env, "gate bit clear")
    env.check(ctrl == 0, f"CTRL {ctrl:#x} after a soft reset written without the gate bit")

    # Clear the bit with rst_n
    await env.write_ok(CTRL, GATES_OPEN)
    await read_ctrl(env, GATES_OPEN, "before rst_n")
    await env.reset(5)
    await read_ctrl(env, 0, "after a second rst_n")
    env.assert_clean()


def toggle_list(rng, noise):
    """L = 8 list with early termination on: AL 16 at N = 512, small codes, noise and blocks."""
    rntis = rng.sample(range(1, 1 << 16), 8)
    settings = Settings(deadline=0, sizes=[40, 140, 12, 0], rntis=rntis, list_log=3,
                        early_term=1, candidates=[
                            Candidate(16, 4, 0b0010), Candidate(0, 0, 0b0101),
                            Candidate(2, 1, 0b0001), Candidate(4, 2, 0b0011),
                            Candidate(8, 3, 0b0001), Candidate(1, 0, 0b0001, 0x00)])
    region, sent = blocks_region(rng, noise, settings,
                                 [(0, (16, 4, 1, 4)), (1, (0, 0, 2, 1)), (3, (4, 2, 0, 6)),
                                  (4, (8, 3, 0, 2))], range(32))
    return settings, region, sent


async def restart(env, seed, symbol_cycles):
    """rst_n with the timebase started again from slot 1, as at the start of a test."""
    if env.timebase.task is not None:
        env.timebase.task.cancel()
        env.timebase.task = None
    env.dut.tb_strobe.value = 0
    env.timebase.slot = 1
    env.timebase.symbol_cycles = symbol_cycles
    env.rng = random.Random(seed)
    await env.reset()
    env.timebase.start()


async def toggled_pass(env, seed, toggles, values, label):
    """One run of the toggle list; returns its records as (beats, cycles from reset)."""
    rng = random.Random(seed)
    noise = np.random.default_rng(seed)
    await restart(env, seed, 80)
    settings, region, sent = toggle_list(rng, noise)
    settings.deadline = env.deadline_for(settings, margin=300)
    slot = await env.commit(1, settings)
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, 1, slot.count,
                          label)
    env.log.info("%s: model %s", label, " ".join(STATUS_NAME[r.status] for r in records))

    # Send the region and write CTRL on the given cycles of the slot
    start = len(env.records)
    watch = GateWatch(env, gates=False)
    watch.start([])
    sender = cocotb.start_soon(env.send_at(env.region_frame(1, region), slot.cycle + 100))
    for offset, value in zip(toggles, values):
        resp = await env.write_at(CTRL, value, slot.cycle + offset)
        env.check(resp == 0, f"{label}: CTRL write at slot cycle {offset}: {resp}")
    await sender
    expected = [Expected(r, slot.cycle + settings.deadline + RECORD_BEATS * j,
                         f"{label} record {j}") for j, r in enumerate(records)]
    await env.check_stream(start, expected, expected[-1].release - env.cycle + 400, label)
    watch.stop()
    ctrl = await env.read_ok(CTRL)
    env.check(not toggles or ctrl == values[-1], f"{label}: CTRL {ctrl:#x} after the last write")
    starts = [c - slot.cycle for c, start, *_ in watch.cycles if start]
    seen = [(tuple(s.beats), s.presented, s.accepted, s.finished)
            for s in env.records[start:start + len(expected)]]
    return seen, starts


def toggle_cycles(rng, starts):
    """Write cycles a few dozen apart, and one whose valids come on each start handshake or up
    to six cycles before it, so that the bit changes beside each start."""
    near = []
    for index, start in enumerate(sorted(starts)):
        cycle = start - index % 7
        if not near or cycle - near[-1] >= 9:
            near.append(cycle)
    toggles, cycle = [], 60
    while cycle < max(starts) + 400:
        if all(abs(cycle - other) >= 9 for other in near):
            toggles.append(cycle)
        cycle += rng.randrange(9, 48)
    return sorted(toggles + near)


@entry_case(PREFIX, 40)
async def in_traffic(dut):
    """GATES_OPEN toggled through a decoding list: the same records on the same cycles."""
    seed = 402
    env, rng, _ = await start_env(dut, seed, 80, 200000, "gate bit in traffic")

    # Find the start handshakes, then write CTRL beside them and in between
    _, starts = await toggled_pass(env, seed, [], [], "no writes")
    dut._log.info("start handshakes on slot cycles %s", starts)
    env.check(len(starts) >= 4, f"only {len(starts)} start handshakes")
    toggles = toggle_cycles(rng, starts)
    flips = [GATES_OPEN * (j % 2 == 0) for j in range(len(toggles))]
    dut._log.info("%d CTRL writes from slot cycle %d to %d", len(toggles), toggles[0],
                  toggles[-1])

    steady, moved = await toggled_pass(env, seed, toggles, [0] * len(toggles), "gates working")
    env.check(moved == starts, f"starts moved with CTRL writes: {moved}, want {starts}")
    toggled, moved = await toggled_pass(env, seed, toggles, flips, "gates toggled")
    env.check(moved == starts, f"starts moved with the bit toggled: {moved}, want {starts}")
    env.check(len(steady) == len(toggled) > 0,
              f"{len(steady)} records with the gates working, {len(toggled)} toggled")
    for j, (one, two) in enumerate(zip(steady, toggled)):
        env.check(one == two, f"record {j}: beats or cycles differ with the bit toggled "
                  f"(cycles {one[1:]} and {two[1:]})")
    env.assert_clean()


def check_idle(env, watch, what, cycles):
    """No gate of either core pulsed, with no attempt pending and no write."""
    flags = watch.cycles
    env.check(len(flags) >= cycles, f"{what}: only {len(flags)} cycles sampled")
    for core in range(watch.cores):
        busy = [c for c, start, done, pending, written in watch.busy_cycles(core)
                if start or done or pending or written]
        env.check(not busy, f"{what}: core {core} not idle on cycles {busy[:4]}")
    pulsed = sorted((core, path, len(p)) for (core, path), p in watch.pulses.items() if p)
    env.log.info("%s: %d of %d gates pulsed over %d cycles", what, len(pulsed),
                 len(watch.pulses), len(flags))
    env.check(not pulsed, f"{what}: {len(pulsed)} gates pulsed, first "
              + ", ".join(f"core {c} {p} ({n} edges)" for c, p, n in pulsed[:4]))


def check_open(env, watch, what):
    """Every gate pulsed on every sampled cycle."""
    cycles = [c for c, *_ in watch.cycles]
    short = sorted((core, path, len(p)) for (core, path), p in watch.pulses.items()
                   if sorted(p) != cycles)
    env.log.info("%s: %d of %d gates missed an edge over %d cycles", what, len(short),
                 len(watch.pulses), len(cycles))
    env.check(not short, f"{what}: {len(short)} gates missed edges, first "
              + ", ".join(f"core {c} {p} ({n} of {len(cycles)} edges)" for c, p, n in short[:4]))


async def watch_for(env, watch, cycles, keys=None):
    await FallingEdge(env.dut.clk)
    watch.start(keys)
    await ClockCycles(env.dut.clk, cycles)
    await FallingEdge(env.dut.clk)
    watch.stop()


def gate_names_check(env, watch):
    """Both cores hold the core gate, eight path gates and channel and set groups."""
    for core in range(watch.cores):
        names = watch.names(core)
        env.log.info("core %d gates: %s", core, ", ".join(names))
        env.check(names, f"core {core}: no clock gate u_gate_* found")
        wrong = [n for n in names if not n.split(".")[-1].startswith("u_gate_")]
        env.check(not wrong, f"core {core}: clock gates not named u_gate_*: {wrong[:4]}")
        for kind in ("u_gate_chan", "u_gate_set"):
            env.check(any(n.split(".")[-1].startswith(kind) for n in names),
                      f"core {core}: no {kind}* gate")
        for slot in range(LIST_MAX):
            env.check(f"g_path[{slot}].u_gate_path" in names,
                      f"core {core}: no g_path[{slot}].u_gate_path")


def prune_then_detect(rng, noise):
    """Two attempts that the model ends with every path pruned, then two detections."""
    rntis = rng.sample(range(1, 1 << 16), 8)
    settings = Settings(deadline=0, sizes=[24, 0, 0, 0], rntis=rntis, list_log=3, early_term=1,
                        candidates=[])
    region, sent = blocks_region(rng, noise, settings, [(2, (0, 1, 0, 2)), (3, (4, 2, 0, 5))],
                                 range(32))
    noise_cces = []
    for cce in range(16, 32):
        trial = Settings(deadline=0, sizes=settings.sizes, rntis=rntis, list_log=3,
                         early_term=1, candidates=[Candidate(cce, 0, 0b0001)])
        if pruned(trial, region, expand(trial)[0]):
            noise_cces.append(cce)
        if len(noise_cces) == 2:
            break
    assert len(noise_cces) == 2, f"the model prunes every path on CCEs {noise_cces} only"
    settings.candidates = [Candidate(noise_cces[0], 0, 0b0001), Candidate(noise_cces[1], 0, 0b0001),
                           Candidate(0, 1, 0b0001), Candidate(4, 2, 0b0001)]
    return settings, region, sent


@entry_case(PREFIX, 30)
async def idle(dut):
    """An idle core clocks no gate before and after traffic, and every gate with GATES_OPEN."""
    env, rng, noise = await start_env(dut, 403, 60, 120000, "idle gates")
    watch = GateWatch(env)
    gate_names_check(env, watch)

    # Watch the gates before any traffic
    await ClockCycles(dut.clk, 50)
    await watch_for(env, watch, IDLE_CYCLES)
    check_idle(env, watch, "before traffic", IDLE_CYCLES)

    # Run attempts that end with every path pruned, then detections on the same cores
    carrier = 0
    settings, region, sent = prune_then_detect(rng, noise)
    settings.deadline = env.deadline_for(settings)
    slot = await env.commit(carrier, settings)
    watch.start([])
    records = await env.decode_slot(carrier, settings, region, slot, "pruned then detected", sent)
    watch.stop()
    statuses = [r.status for r in records]
    env.check(statuses[2:] == [STATUS["DETECTED"]] * 2, f"statuses {statuses}")
    for core in range(watch.cores):
        starts = sum(s for _, s, *_ in watch.busy_cycles(core))
        env.check(starts == 2, f"core {core}: {starts} starts, want a pruned attempt and a "
                  "detection back to back")

    # Watch the gates after traffic
    await ClockCycles(dut.clk, 100)
    await watch_for(env, watch, IDLE_CYCLES)
    check_idle(env, watch, "after traffic", IDLE_CYCLES)

    # Force the gates open, then let them work again
    await env.write_ok(CTRL, GATES_OPEN)
    await ClockCycles(dut.clk, 5)
    await watch_for(env, watch, IDLE_CYCLES)
    check_open(env, watch, "GATES_OPEN = 1")
    await env.write_ok(CTRL, 0)
    await ClockCycles(dut.clk, 5)
    await watch_for(env, watch, IDLE_CYCLES)
    check_idle(env, watch, "GATES_OPEN back to 0", IDLE_CYCLES)

    # Watch the gates after a soft reset
    await env.write_ok(CTRL, 1)
    await wait_soft_reset(env, "idle")
    await ClockCycles(dut.clk, 20)
    await watch_for(env, watch, IDLE_CYCLES)
    check_idle(env, watch, "after a soft reset", IDLE_CYCLES)
    env.assert_clean()


def path_lists(rng, noise):
    """An L = 8 list and an L = 2 list of two attempts each, blocks and noise."""
    rntis = rng.sample(range(1, 1 << 16), 8)
    wide = Settings(deadline=0, sizes=[36, 0, 0, 0], rntis=rntis, list_log=3,
                    candidates=[Candidate(0, 2, 0b0001), Candidate(8, 3, 0b0001)])
    wide_region, wide_sent = blocks_region(rng, noise, wide, [(0, (0, 2, 0, 3))], range(32))
    narrow = Settings(deadline=0, sizes=[36, 0, 0, 0], rntis=rntis, list_log=1,
                      candidates=[Candidate(0, 2, 0b0001), Candidate(8, 3, 0b0001)])
    narrow_region, narrow_sent = blocks_region(rng, noise, narrow, [(1, (8, 3, 0, 6))],
                                               range(32))
    return (wide, wide_region, wide_sent), (narrow, narrow_region, narrow_sent)


@entry_case(PREFIX, 40)
async def path_gates(dut):
    """At L = 2 after an L = 8 decode, paths 2 to 7 and every gate below them stay closed."""
    env, rng, noise = await start_env(dut, 404, 60, 200000, "path gates")
    watch = GateWatch(env)
    gate_names_check(env, watch)
    carrier = 1
    (wide, wide_region, wide_sent), (narrow, narrow_region, narrow_sent) = path_lists(rng, noise)

    # Decode at L = 8 on both cores
    wide.deadline = env.deadline_for(wide)
    slot = await env.commit(carrier, wide)
    watch.start([])
    await env.decode_slot(carrier, wide, wide_region, slot, "L = 8", wide_sent)
    watch.stop()
    for core in range(watch.cores):
        starts = sum(s for _, s, *_ in watch.busy_cycles(core))
        env.check(starts >= 1, f"core {core} ran no attempt at L = 8")

    # Decode at L = 2 on both cores, watching every gate and its clock input
    narrow.deadline = env.deadline_for(narrow)
    slot = await env.commit(carrier, narrow)
    watch.start()
    inputs = PathInputs(env, watch)
    await env.decode_slot(carrier, narrow, narrow_region, slot, "L = 2", narrow_sent)
    await ClockCycles(dut.clk, 50)
    watch.stop()
    inputs.stop()

    for core in range(watch.cores):
        flags = watch.busy_cycles(core)
        pending = {c for c, _, _, p, _ in flags if p}
        starts = [c for c, s, *_ in flags if s]
        dones = [c for c, _, d, *_ in flags if d]
        env.check(len(starts) == len(dones) >= 1,
                  f"core {core}: {len(starts)} starts and {len(dones)} dones at L = 2")
        decoding = sum(1 for s, d in zip(starts, dones) for c in range(s + 1, d + 1)
                       if c not in pending)
        env.log.info("core %d: starts %s, dones %s, %d decode cycles with no attempt pending",
                     core, starts, dones, decoding)
        env.check(decoding > 100, f"core {core}: only {decoding} decode cycles checked")
        for (gate_core, path), cycles in sorted(watch.pulses.items()):
            slot_index = path_index(path)
            if gate_core != core or slot_index is None or slot_index < 2:
                continue
            wrong = [c for c in cycles if c not in pending]
            env.check(not wrong, f"core {core} {path}: clk_gated pulsed on {len(wrong)} cycles "
                      f"with no attempt pending at L = 2, first {wrong[:4]}")
            wrong = [c for c in inputs.pulses.get((gate_core, path), []) if c not in pending]
            env.check(not wrong, f"core {core} {path}: clock input pulsed on {len(wrong)} "
                      f"cycles with no attempt pending at L = 2, first {wrong[:4]}")
    checked = [p for c, p in watch.gates if path_index(p) is not None and path_index(p) >= 2]
    env.log.info("%d gates of paths 2 to 7 checked", len(checked))
    env.check(len(checked) >= 2 * 6, f"only {len(checked)} gates of paths 2 to 7 found")
    env.assert_clean()


class PathInputs:
    """Rising edges of the clock input of every path gate of slots 2 to 7 and below."""

    def __init__(self, env, watch):
        self.env = env
        # The path gate itself takes clk_core, so only the gates below it are watched here
        self.pulses = {key: [] for key in watch.gates
                       if path_index(key[1]) is not None and path_index(key[1]) >= 2
                       and not key[1].endswith("u_gate_path")}
        self.tasks = [cocotb.start_soon(self.count(key, watch.gates[key].clk))
                      for key in self.pulses]

    async def count(self, key, clock):
        while True:
            await RisingEdge(clock)
            self.pulses[key].append(self.env.cycle)

    def stop(self):
        for task in self.tasks:
            task.cancel()
