"""tk_top interrupt bits of rejection records"""

import collections
import random

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

from tk_env import (CCE_BEATS, IRQ_ENABLE, IRQ_LIST_DONE, IRQ_REJECT, IRQ_STATUS, PLAN_LEAD,
                    RECORD_BEATS, TopEnv, Trigger, blocks_region, plan_span, predict,
                    run_round)
from test_top_reject_count import (AxilWatch, cached_commit, empty_table, known_list,
                                   missed_deadline, read_spans)
from tkmodel import timing
from tkmodel.registers import (CHECK_REASONS, IRQ_MASK, IrqStatus, irq_bounds, list_done_cycles,
                               read_cycles, reject_cycles)

SHORT_SYMBOL = 20
REGION_AT = 200
PHASES = 4
LISTED, REJECTED = 3, 1
READ_BEFORE = 12
READ_AFTER = 24
CARE = IRQ_LIST_DONE | IRQ_REJECT


class IrqWatch:
    """The irq output in every cycle."""

    def __init__(self, env):
        self.env = env
        self.levels = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        while True:
            await RisingEdge(env.dut.clk)
            if env.zero_step is not None:
                self.levels[env.cycle] = env.bit(env.dut.irq)


def judge(env, watch, irq, status, enable, first, last, label):
    """IRQ_STATUS reads and the irq output from cycle first to cycle last against the
    model; returns the reads."""
    reads = [r for r in watch.reads if r.address == IRQ_STATUS and first <= r.accepted <= last]
    env.check(reads, f"{label}: no read of IRQ_STATUS")
    wrong = [r for r in reads if not status.allows(r.value, r.accepted, r.returned, CARE)]
    for read in wrong[:6]:
        model = [status.bounds(c) for c in read_cycles(read.accepted, read.returned)]
        env.error(f"{label}: IRQ_STATUS read {read.value:#x} (accepted {read.accepted}, "
                  f"returned {read.returned}), model (surely, possibly set) {model} on bits "
                  f"{CARE:#x}")
    bad = []
    for cycle in range(first, last + 1):
        level = irq.levels.get(cycle)
        low, high = irq_bounds(status, cycle, enable)
        if level is None or not low <= level <= high:
            bad.append((cycle, level, (low, high)))
    for cycle, level, allowed in bad[:6]:
        env.error(f"{label}: irq {level} on cycle {cycle}, model {allowed} with IRQ_ENABLE "
                  f"{enable:#x}")
    return reads


def bit_seen(reads, mask):
    """Accepted cycles of the last read without the bit and of the first with it."""
    lacking = [r.accepted for r in reads if not r.value & mask]
    having = [r.accepted for r in reads if r.value & mask]
    return (lacking[-1] if lacking else None), (having[0] if having else None)


async def clear_status(env, watch, status, enable):
    """Write IRQ_ENABLE and clear every IRQ_STATUS bit, at a quiet time."""
    await env.write_ok(IRQ_ENABLE, enable)
    await env.write_ok(IRQ_STATUS, IRQ_MASK)
    write = next(w for w in reversed(watch.writes) if w.address == IRQ_STATUS)
    status.clear(IRQ_MASK, write.accepted)
    return write.accepted


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def rejection_records(dut):
    """IRQ_STATUS read back to back and the irq line in every cycle around an admitted list's
    last record, the record of a trigger rejected at its check while no list of its carrier
    runs, and the record of a list rejected DEADLINE after its check. Each of the three runs
    four times, with the reads moved by one cycle each time and, for the rejections,
    LIST_DONE or REJECT alone enabled on irq in turn."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=191)
    rng = random.Random(191)
    noise = np.random.default_rng(191)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "interrupt bits of rejection records")
    watch = AxilWatch(env)
    irq = IrqWatch(env)
    status = IrqStatus()
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Admit a list in every phase, the first of which warms the set cache
    listed = known_list(rntis, LISTED)
    check = REGION_AT + CCE_BEATS - 1 + timing.TRIGGER_CHECK
    listed.deadline = plan_span(listed, check + PLAN_LEAD) + 200
    region, sent = blocks_region(rng, noise, listed, [(0, (0, 0, 0, 0))], range(1))

    # Add a check rejection of a carrier with no list and a DEADLINE list to every phase
    rejected = empty_table(REJECTED, check + timing.ADMIT_LEAD + 40, 2)
    late = known_list(rntis, LISTED)
    commit = cached_commit(late, check)
    late.deadline = missed_deadline(late, commit)
    rounds = []
    for phase in range(PHASES):
        enable = (IRQ_LIST_DONE, IRQ_REJECT)[phase % 2]
        rounds.append(("admitted list", IRQ_LIST_DONE, phase,
                       Trigger(LISTED, listed, region, check, "admitted list", sent=sent)))
        rounds.append(("check rejection", enable, phase,
                       Trigger(REJECTED, rejected, env.noise_region(range(1)), check,
                               "check rejection")))
        rounds.append(("DEADLINE list", enable, phase,
                       Trigger(LISTED, late, env.noise_region(range(1)), check,
                               "DEADLINE list", plan="DEADLINE", decided=(commit, commit))))

    offsets = collections.defaultdict(set)
    for kind, enable, phase, item in rounds:
        label = f"{kind} with IRQ_ENABLE {enable:#x}, reads moved by {phase}"
        cleared = await clear_status(env, watch, status, enable)
        outcome = predict([item])[0]
        record = RECORD_BEATS * (item.count if outcome.reason == "admitted" else 1)
        first = outcome.decided - READ_BEFORE + phase
        last = outcome.release + record + READ_AFTER
        dut._log.info("%s: decided on %+d, record from %+d, model %s", label, outcome.decided,
                      outcome.release, outcome.reason)
        reader = cocotb.start_soon(read_spans(env, [(IRQ_STATUS, first, last)]))
        slot, _ = await run_round(env, [item], label)
        await reader
        assert slot.cycle + first > cleared + 16, f"{label}: IRQ_STATUS cleared too late"

        # Set the model bits of this round
        events = []
        if outcome.reason != "admitted":
            events.append(("REJECT", IRQ_REJECT, reject_cycles(outcome.reason,
                                                               slot.cycle + outcome.decided)))
        tail = slot.cycle + outcome.release + record - RECORD_BEATS
        done = list_done_cycles("entry" if outcome.reason in CHECK_REASONS else "list", tail)
        if done is not None:
            events.append(("LIST_DONE", IRQ_LIST_DONE, done))
        for _, mask, cycles in events:
            status.set(mask, *cycles)
        reads = judge(env, watch, irq, status, enable, slot.cycle + first, slot.cycle + last,
                      label)
        for name, _, (event, _) in events:
            offsets[kind, name] |= {cycle - event - 1 for r in reads
                                    for cycle in read_cycles(r.accepted, r.returned)}

        # Log where each bit was first seen
        for name, mask in (("LIST_DONE", IRQ_LIST_DONE), ("REJECT", IRQ_REJECT)):
            lacking, having = bit_seen(reads, mask)
            dut._log.info("%s: %s read clear up to %s and set from %s (accepted), record left "
                          "on %d", label, name, lacking, having, tail + RECORD_BEATS - 1)
        levels = [c for c in range(slot.cycle + first, slot.cycle + last + 1)
                  if irq.levels.get(c)]
        dut._log.info("%s: irq high from %s", label, levels[0] if levels else None)

    # Require the rounds of each kind together to read every cycle around each bit's first cycle
    for (kind, name), seen in offsets.items():
        missing = sorted(set(range(-2, 3)) - seen)
        env.check(not missing, f"{kind}: no IRQ_STATUS read returned cycles {missing} from the "
                               f"first cycle of {name}")
    env.assert_clean()

