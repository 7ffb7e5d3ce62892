"""tk_top clock gates"""

import os
import pathlib
import random
import re
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from tk_env import (ACTIVE, CCE_LLRS, CTRL, GATE_MODE, GATES_OPEN, MODE_OFF, RECORD_BEATS,
                    STATUS_REG, Candidate, Expected, GateWatch, Settings, blocks_region,
                    carrier_base, check_sent, entry_case, expand, expect_list,
                    input_error_count, message_length, plan_deadlines, saturate, small_slot,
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


async def reset_stopped(env, seed, symbol_cycles):
    """rst_n with the timebase stopped and set back to slot 1."""
    if env.timebase.task is not None:
        env.timebase.task.cancel()
        env.timebase.task = None
    env.dut.tb_strobe.value = 0
    env.timebase.slot = 1
    env.timebase.symbol_cycles = symbol_cycles
    env.rng = random.Random(seed)
    await env.reset()


async def restart(env, seed, symbol_cycles):
    """rst_n with the timebase started again from slot 1, as at the start of a test."""
    await reset_stopped(env, seed, symbol_cycles)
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


def paired_case(timeout_ms):
    """entry_case for a test that also runs as an entry of its own with _gates_open added."""
    entry = pathlib.Path(os.environ.get("TK_BUILD_DIR", "")).name.removesuffix("_gates_open")

    def case(function):
        if entry.startswith(PREFIX) and entry[len(PREFIX):] != function.__name__:
            return function
        return cocotb.test(timeout_time=timeout_ms, timeout_unit="ms")(function)
    return case


class BeatLog:
    """Every accepted results beat as (cycle, data, last)."""

    def __init__(self, env):
        self.env = env
        self.beats = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env, dut = self.env, self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not dut.rst_n.value.is_resolvable or not int(dut.rst_n.value):
                continue
            if env.bit(dut.res_tvalid) and env.bit(dut.res_tready):
                self.beats.append((env.cycle, int(dut.res_tdata.value), env.bit(dut.res_tlast)))

    def stop(self):
        self.task.cancel()

    def since(self, origin):
        return [(cycle - origin, data, last) for cycle, data, last in self.beats]


@dataclass
class CoreEvents:
    """Start handshakes, dones and pending rises of one core, in cycles from a slot start."""
    starts: list
    dones: list
    rises: list

    def runs(self):
        """(start, done) of every attempt, each start paired with the next done."""
        pairs = []
        for start in self.starts:
            later = [done for done in self.dones if done > start]
            pairs.append((start, later[0] if later else None))
        return pairs


def core_events(samples, origin, before=None, cores=2):
    """CoreEvents of each core from a GateWatch's samples, up to the cycle before."""
    events = []
    for core in range(cores):
        flags = [(c, s >> core & 1, d >> core & 1, p >> core & 1, w >> core & 1)
                 for c, s, d, p, w in samples if before is None or c < before]
        rises, pending = [], 0
        for cycle, _, _, now, _ in flags:
            if now and not pending:
                rises.append(cycle - origin)
            pending = now
        events.append(CoreEvents([c - origin for c, s, *_ in flags if s],
                                 [c - origin for c, _, d, *_ in flags if d], rises))
    return events


def trace_events(env, events, what):
    for core, one in enumerate(events):
        env.trace_line(f"{what} core {core}: starts {one.starts} dones {one.dones} "
                       f"pending from {one.rises}")


async def fresh_start(env, seed, symbol_cycles, carriers):
    """rst_n, then the carriers committed before the timebase runs, so that the first slot
    start finds their tables active. Returns that slot start."""
    await reset_stopped(env, seed, symbol_cycles)

    # Hold the gates open again in the gates-open run, since rst_n clears the bit
    if GATE_MODE is not None:
        await env.set_gate_mode()

    # Commit every table, which copies at once before the first slot start
    bits = 0
    for carrier, settings in carriers.items():
        await env.program(carrier, settings)
        bits |= 1 << (4 + carrier)
    await env.write_ok(CTRL, bits)
    ctrl = await env.read_ok(CTRL)
    env.check(not ctrl & bits, f"CTRL {ctrl:#x}: commit bits {bits:#x} still set before the "
              "first slot start")
    env.timebase.start()
    return await env.wait_slot()


def slot_span(lists):
    """Cycles from a slot start to the last record of its lists."""
    return max(s.deadline + RECORD_BEATS * len(expand(s)) for _, s, *_ in lists)


def model_records(lists, slot_cycle, slot_count):
    """Expected records of (carrier, settings, region, sent, offset) lists in one slot."""
    expected = []
    for carrier, settings, region, sent, _ in lists:
        label = f"carrier {carrier}"
        records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier,
                              slot_count, label)
        check_sent(settings, records, sent, label)
        expected += [Expected(r, slot_cycle + settings.deadline + RECORD_BEATS * j,
                              f"{label} record {j}") for j, r in enumerate(records)]
    return expected


async def send_lists(env, lists, slot_cycle):
    for carrier, _, region, _, offset in lists:
        await env.send_at(env.region_frame(carrier, region), slot_cycle + offset)


def two_slot_lists(rng, noise):
    """Two slots of two lists each, every list size once, regions in a quarter of their own."""
    rntis = rng.sample(range(1, 1 << 16), 8)

    # First slot: L = 8 up to N = 512 with early termination, and L = 2
    wide, wide_region, wide_sent = toggle_list(rng, noise)
    narrow = Settings(deadline=0, sizes=[36, 24, 0, 0], rntis=rntis, list_log=1, base=2,
                      candidates=[Candidate(0, 2, 0b0011), Candidate(8, 3, 0b0001),
                                  Candidate(16, 1, 0b0010)])
    narrow_region, narrow_sent = blocks_region(rng, noise, narrow,
                                               [(0, (0, 2, 0, 3)), (2, (16, 1, 1, 5))],
                                               range(32))

    # Second slot: L = 4 with early termination, and L = 1
    four = Settings(deadline=0, sizes=[60, 100, 0, 0], rntis=rntis, list_log=2, early_term=1,
                    base=1, candidates=[Candidate(0, 3, 0b0001), Candidate(8, 4, 0b0010),
                                        Candidate(24, 2, 0b0001)])
    four_region, four_sent = blocks_region(rng, noise, four, [(1, (8, 4, 1, 2))], range(32))
    one = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, list_log=0, base=3,
                   candidates=[Candidate(0, 1, 0b0001), Candidate(2, 2, 0b0001),
                               Candidate(8, 3, 0b0001)])
    one_region, one_sent = blocks_region(rng, noise, one, [(0, (0, 1, 0, 1)), (2, (8, 3, 0, 4))],
                                         range(32))
    first = plan_deadlines([(0, wide, wide_region, wide_sent),
                            (2, narrow, narrow_region, narrow_sent)])
    second = plan_deadlines([(1, four, four_region, four_sent), (3, one, one_region, one_sent)])
    return first, second


def write_schedule(rng, events, end, spacing=9):
    """CTRL write cycles: one beside every start, done and pending rise of either core, its
    valids from 0 to 8 cycles before the event, and the rest a few dozen cycles apart."""
    targets = sorted({c for one in events for c in one.starts + one.dones + one.rises})
    near = []
    for index, target in enumerate(targets):
        cycle = target - index % spacing
        if not near or cycle - near[-1] >= spacing:
            near.append(cycle)
    writes, cycle = [], 60
    while cycle < end:
        if all(abs(cycle - other) >= spacing for other in near):
            writes.append(cycle)
        cycle += rng.randrange(spacing, 48)
    return sorted(writes + near)


async def slots_pass(env, seed, slots, symbol_cycles, writes, label):
    """One run of the two slots with CTRL written on the given (cycle, value) pairs, counted
    from the first slot start. Returns the records, beats and core events from there."""
    carriers = {carrier: settings for lists in slots for carrier, settings, *_ in lists}
    slot = await fresh_start(env, seed, symbol_cycles, carriers)
    origin = slot.cycle
    watch = GateWatch(env, gates=False)
    watch.start([])
    beats = BeatLog(env)
    start = len(env.records)
    env.log.info("%s: first slot start on cycle %d, %d CTRL writes", label, origin, len(writes))

    # Write CTRL beside the traffic
    async def writer():
        for cycle, value in writes:
            resp = await env.write_at(CTRL, value, origin + cycle)
            env.check(resp == 0, f"{label}: CTRL write on slot cycle {cycle}: {resp}")
    writing = cocotb.start_soon(writer())

    # Send the first slot's regions, then the second's after the next slot start
    await send_lists(env, slots[0], origin)
    expected = model_records(slots[0], origin, slot.count)
    second = await env.timebase.next_slot()
    env.check(second.count == slot.count + 16, f"{label}: second slot count {second.count:#x}")
    await send_lists(env, slots[1], second.cycle)
    expected += model_records(slots[1], second.cycle, second.count)
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + 400, label)
    await writing
    watch.stop()
    beats.stop()

    # Check the last write stuck, and keep what the pass saw
    ctrl = await env.read_ok(CTRL)
    env.check(not writes or ctrl == writes[-1][1], f"{label}: CTRL {ctrl:#x} after the last write")
    seen = [(tuple(s.beats), s.presented - origin, s.accepted - origin, s.finished - origin)
            for s in env.records[start:]]
    events = core_events(watch.cycles, origin)
    for core, one in enumerate(events):
        env.check(len(one.starts) >= 3, f"{label}: core {core} started {len(one.starts)} "
                  "attempts")
    return seen, beats.since(origin), events, second.cycle - origin


@entry_case(PREFIX, 120)
async def toggled_slots(dut):
    """GATES_OPEN toggled through two slots of lists on both cores, in the decodes and between
    them: the records, beats and core handshakes of the gates working and held open."""
    seed = 405
    env, rng, noise = await start_env(dut, seed, 80, 600000, "gate bit over two slots")
    slots = two_slot_lists(rng, noise)
    symbol_cycles = (max(slot_span(lists) for lists in slots) + 600) // 14 + 1
    dut._log.info("slot of %d cycles, deadlines %s", 14 * symbol_cycles,
                  [[s.deadline for _, s, *_ in lists] for lists in slots])

    # Find the handshakes with no write, then plan the writes around them
    reference = await slots_pass(env, seed, slots, symbol_cycles, [], "no writes")
    _, _, events, gap = reference
    for core, one in enumerate(events):
        dut._log.info("core %d: starts %s, dones %s, pending from %s", core, one.starts,
                      one.dones, one.rises)
    cycles = write_schedule(rng, events, gap + slot_span(slots[1]) + 400)
    quiet = max(d for one in events for d in one.dones if d < gap)
    idle = [c for c in cycles if quiet < c < gap]
    dut._log.info("%d CTRL writes from slot cycle %d to %d, %d of them before the second slot "
                  "with the cores done", len(cycles), cycles[0], cycles[-1], len(idle))

    # Run the same traffic with the bit held and toggled in both phases
    runs = {
        "gates working": [0] * len(cycles),
        "gates held open": [GATES_OPEN] * len(cycles),
        "bit toggled from 1": [GATES_OPEN * (j % 2 == 0) for j in range(len(cycles))],
        "bit toggled from 0": [GATES_OPEN * (j % 2 == 1) for j in range(len(cycles))],
    }
    names = ("records", "beats", "core events")
    for label, values in runs.items():
        seen = await slots_pass(env, seed, slots, symbol_cycles, list(zip(cycles, values)), label)
        for name, one, two in zip(names, reference[:3], seen[:3]):
            if one != two:
                first = next((j for j, (a, b) in enumerate(zip(one, two)) if a != b),
                             min(len(one), len(two)))
                env.error(f"{label}: {name} differ from the run with no writes at entry {first}"
                          f" ({len(two)} entries, want {len(one)})")
        dut._log.info("%s: %d records and %d beats as without writes", label, len(seen[0]),
                      len(seen[1]))
    env.assert_clean()


@dataclass
class ResetCase:
    """List A of carrier 0 that a reset cuts, and list B of carrier 2 decoded after it."""
    first: list
    second: list
    symbol_cycles: int

    @property
    def carriers(self):
        return {carrier: settings for carrier, settings, *_ in self.first + self.second}


def reset_case(rng, noise):
    """List A at L = 8 with early termination: noise that the model prunes at AL 4 and AL 8
    as attempts 0 and 2, blocks at AL 16 and AL 2 as attempts 1 and 3. List B at L = 8."""
    rntis = rng.sample(range(1, 1 << 16), 8)
    first = Settings(deadline=0, sizes=[40, 140, 24, 0], rntis=rntis, list_log=3, early_term=1,
                     candidates=[Candidate(4, 2, 0b0001), Candidate(16, 4, 0b0010),
                                 Candidate(8, 3, 0b0001), Candidate(0, 1, 0b0100)])
    region, sent = blocks_region(rng, noise, first, [(1, (16, 4, 1, 2)), (3, (0, 1, 2, 6))],
                                 range(32))

    # Draw the noise again until the model prunes every path of both noise attempts
    attempts = expand(first)
    for index in (0, 2):
        attempt = attempts[index]
        cces = range(attempt.first_cce, attempt.first_cce + (1 << attempt.al_code))
        for _ in range(50):
            if pruned(first, region, attempt):
                break
            for cce in cces:
                region[cce] = np.array([rng.randint(-20, 20) for _ in range(CCE_LLRS)])
        assert pruned(first, region, attempt), f"attempt {index}: noise never pruned"

    second = Settings(deadline=0, sizes=[36, 70, 0, 0], rntis=rntis, list_log=3, base=2,
                      candidates=[Candidate(0, 2, 0b0001), Candidate(8, 3, 0b0010),
                                  Candidate(4, 2, 0b0001, 0x00)])
    second_region, second_sent = blocks_region(rng, noise, second,
                                               [(0, (0, 2, 0, 1)), (1, (8, 3, 1, 5))],
                                               range(32))
    lists = (plan_deadlines([(0, first, region, sent)]),
             plan_deadlines([(2, second, second_region, second_sent)]))
    symbol_cycles = (max(slot_span(one) for one in lists) + 600) // 14 + 1
    return ResetCase(*lists, symbol_cycles)


def path_gate_keys(watch):
    return [key for key in watch.gates if key[1].endswith("u_gate_path")]


async def reset_reference(env, seed, case, watch):
    """Both lists with no reset, against the model. Returns the core samples and path-gate
    pulses of list A, in cycles from its slot start, and the CTRL write latency."""
    slot = await fresh_start(env, seed, case.symbol_cycles, case.carriers)
    origin = slot.cycle
    watch.start(path_gate_keys(watch))
    start = len(env.records)

    # Time a CTRL write that changes nothing
    written = origin + 40
    resp = await env.write_at(CTRL, 0, written)
    env.check(resp == 0, f"CTRL write for the latency: {resp}")
    latency = env.b_cycles[-1] - written

    # Decode list A, then list B in the next slot
    await send_lists(env, case.first, origin)
    expected = model_records(case.first, origin, slot.count)
    second = await env.timebase.next_slot()
    await send_lists(env, case.second, second.cycle)
    expected += model_records(case.second, second.cycle, second.count)
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + 400, "no reset")
    watch.stop()
    samples = [(c - origin, *flags) for c, *flags in watch.cycles if c < second.cycle]
    pulses = {core: sorted(c - origin for (k, _), cycles in watch.pulses.items() if k == core
                           for c in cycles) for core in range(watch.cores)}
    return samples, pulses, latency


def reset_points(env, samples, pulses):
    """(name, cycle from the slot start) of each point at which a reset is made to act."""
    events = core_events(samples, 0)
    runs = sorted((start, done, core) for core, one in enumerate(events)
                  for start, done in one.runs())
    env.log.info("list A runs (start, done, core): %s", runs)
    assert len(runs) == 4 and all(done is not None for _, done, _ in runs), (
        f"list A ran {runs}, want four attempts")

    # Both cores decoding
    overlaps = [(min(d0, d1) - max(s0, s1), (max(s0, s1) + min(d0, d1)) // 2)
                for s0, d0, c0 in runs for s1, d1, c1 in runs if (c0, c1) == (0, 1)]
    length, middle = max(overlaps)
    assert length > 40, f"the cores decode together for {length} cycles only"
    points = [("both cores decoding", middle)]

    # Pending before the first start, and pending beside a decode of the same core
    first = min(r for one in events for r in one.rises)
    assert first + 5 < runs[0][0], f"first pending rise {first}, first start {runs[0][0]}"
    points.append(("first attempt pending", first + 5))
    beside = [r for one in events for r in one.rises for s, d in one.runs() if s < r < d - 10]
    assert beside, "no attempt pending beside a decode of its core"
    points.append(("next attempt pending beside a decode", beside[0] + 5))

    # The last cycles of the longer pruned attempt, when no path is live
    start, done, core = max((runs[0], runs[2]), key=lambda run: run[1] - run[0])
    halted = done - 20
    if env.gates_bit == 0:
        clocked = [c for c in pulses[core] if halted - 20 <= c <= halted]
        env.check(not clocked, f"core {core}: path gates pulse on {clocked[:4]} near the end "
                  f"of the pruned attempt {start} to {done}")
    points.append(("pruned attempt halted", halted))

    # Around the done of the AL 16 block, and at the start of the last attempt
    done = runs[1][1]
    points += [(f"done {offset:+d}", done + offset) for offset in (-1, 0, 1)]
    start = runs[3][0]
    points += [(f"last start {offset:+d}", start + offset) for offset in (0, 1)]
    return points


def events_before(env, samples, reference, target, point):
    """The core events of a pass up to its reset equal those of the reference."""
    seen = core_events(samples, 0, before=target)
    want = core_events(reference, 0, before=target)
    trace_events(env, seen, point)
    env.check(seen == want, f"{point}: core events up to slot cycle {target} are {seen}, "
              f"want {want}")


async def decode_after_reset(env, case, slot, start, label):
    expected = model_records(case.second, slot.cycle, slot.count)
    await send_lists(env, case.second, slot.cycle)
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + 400, label)


@paired_case(400)
async def soft_reset(dut):
    """Soft reset while list A decodes with the gates working, at each point of its attempts:
    list B afterwards gives the model's records on the model's cycles."""
    seed = 406
    env, rng, noise = await start_env(dut, seed, 80, 2000000, "soft reset under gating")
    case = reset_case(rng, noise)
    watch = GateWatch(env)
    samples, pulses, latency = await reset_reference(env, seed, case, watch)
    points = reset_points(env, samples, pulses)
    dut._log.info("CTRL write response %d cycles after its valids, reset points %s", latency,
                  points)

    for point, target in points:
        slot = await fresh_start(env, seed, case.symbol_cycles, case.carriers)
        origin = slot.cycle
        watch.start([])
        start = len(env.records)
        sender = cocotb.start_soon(send_lists(env, case.first, origin))

        # Write the soft reset so that it flushes on the target cycle
        resp = await env.write_at(CTRL, 1, origin + target - 2 - latency)
        env.check(resp == 0, f"{point}: soft reset write {resp}")
        response = env.b_cycles[-1] - origin
        env.trace_line(f"{point}: soft reset response on slot cycle {response}")
        env.check(response == target - 2, f"{point}: write response on slot cycle {response}, "
                  f"want {target - 2}")
        ctrl = await wait_soft_reset(env, point)
        env.check(ctrl == env.gates_bit, f"{point}: CTRL {ctrl:#x} after the soft reset")
        env.check(sender.done(), f"{point}: list A still being sent at the soft reset")
        edges = [(c - origin, level) for c, level in env.tready_log if c - origin > response]
        env.check(edges[:2] == [(response + 1, 0), (response + 3, 1)],
                  f"{point}: llr_tready edges {edges[:3]} after the response")
        watch.stop()
        events_before(env, [(c - origin, *f) for c, *f in watch.cycles], samples, target,
                      point)

        # End the discarding of carrier 2, then decode list B in the next slot
        await env.send_at(env.region_frame(2, env.noise_region(range(1))), env.cycle + 4)
        second = await env.wait_slot()
        await decode_after_reset(env, case, second, start, f"list B after {point}")
        errors = await env.read_ok(input_error_count(2))
        env.check(errors == 0, f"{point}: {errors} input errors from the discarded beats")
        dut._log.info("%s: soft reset on slot cycle %d, list B as the model", point, target)
    env.assert_clean()


@paired_case(400)
async def rst_n(dut):
    """rst_n while list A decodes with the gates working, at each point of its attempts: list B
    afterwards gives the model's records on the model's cycles."""
    seed = 407
    env, rng, noise = await start_env(dut, seed, 80, 2000000, "rst_n under gating")
    case = reset_case(rng, noise)
    watch = GateWatch(env)
    samples, pulses, _ = await reset_reference(env, seed, case, watch)
    points = reset_points(env, samples, pulses)
    dut._log.info("reset points %s", points)

    for point, target in points:
        slot = await fresh_start(env, seed, case.symbol_cycles, case.carriers)
        origin = slot.cycle
        watch.start([])
        start = len(env.records)
        sender = cocotb.start_soon(send_lists(env, case.first, origin))

        # Pull rst_n low before the edge of the target cycle
        await env.wait_until(origin + target - 2)
        watch.stop()
        env.check(sender.done(), f"{point}: list A still being sent at rst_n")
        env.check(len(env.records) == start, f"{point}: a record of list A left before rst_n")
        events_before(env, [(c - origin, *f) for c, *f in watch.cycles], samples, target - 1,
                      point)
        env.trace_line(f"{point}: rst_n low from slot cycle {target}")
        again = await fresh_start(env, seed + 1, case.symbol_cycles, case.carriers)
        await decode_after_reset(env, case, again, start, f"list B after {point}")
        dut._log.info("%s: rst_n on slot cycle %d, list B as the model", point, target)
    env.assert_clean()
