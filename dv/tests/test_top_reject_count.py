"""tk_top waiting rejection counts"""

import cocotb
from cocotb.triggers import ClockCycles

from tk_env import (CCE_BEATS, IRQ_DETECTION, IRQ_INPUT_ERROR, IRQ_LATE, IRQ_OVERRUN,
                    IRQ_REJECT, IRQ_STATUS, DECODE_COUNT, DETECT_COUNT, LATE_COUNT,
                    RECORD_COUNT, STATUS_REG, Candidate, Settings, TopEnv, Trigger,
                    input_error_count, overrun_count, predict, reject_count, run_round)
from tkmodel import timing
from tkmodel.records import REASON_NAME, Record

SHORT_SYMBOL = 20
FIRST_BEAT = 150
SATURATED = 1
EXACT = 2
AFTER_HANDOVER = 20
EXACT_LATER = 40
GAP = 15


def empty_table(carrier, deadline, list_log):
    """Carrier with no valid candidate, so every trigger is rejected at its check."""
    return Settings(deadline=deadline, sizes=[20, 0, 0, 0], rntis=list(range(1, 9)),
                    base=carrier, list_log=list_log,
                    candidates=[Candidate(0, 0, 0b0001, valid=0)])


def region_trigger(env, carrier, settings, first, label, beats=CCE_BEATS):
    """One region of CCE 0 whose first beat is on first (from the slot start)."""
    check = first + beats - 1 + timing.TRIGGER_CHECK
    return Trigger(carrier, settings, env.noise_region(range(1)), check, label,
                   beats=None if beats == CCE_BEATS else beats)


async def read_counters(env, reads, label):
    """Read (address, name, expected) counters and compare."""
    for address, name, want in reads:
        value = await env.read_ok(address)
        env.check(value == want, f"{label}: {name} is {value}, want {want}")
        env.log.info("%s: %s = %d", label, name, value)


async def counters_while_waiting(env, regions, read_at, limit, reads):
    """After the block's last region, read the counters while both records still wait."""
    base = len(env.llr_lasts)
    while len(env.llr_lasts) < base + regions:
        await ClockCycles(env.dut.clk, 16)
    last, _ = env.llr_lasts[base + regions - 1]
    slot = env.timebase.latched_at(last)
    await env.wait_until(slot.cycle + read_at)
    await read_counters(env, reads, "entries waiting")
    env.check(env.cycle < slot.cycle + limit,
              f"counters read too late, on cycle {env.cycle - slot.cycle} of the slot")


def saturation_round(env):
    """Regions of both carriers, their deadlines and the index of each reopening trigger."""

    # Interleave whole CCEs of both carriers, so that the beat counter is at 0 on every
    # change of tag; each carrier then triggers every second region, once per bank
    block = {SATURATED: timing.REJECT_COUNT_MAX + 2, EXACT: timing.REJECT_COUNT_MAX}
    order = [SATURATED, EXACT] * (block[EXACT] - 1) + [SATURATED, EXACT, SATURATED, SATURATED]
    assert all(order.count(c) == count for c, count in block.items())
    block_end = FIRST_BEAT + CCE_BEATS * len(order)
    last_check = block_end - 1 + timing.TRIGGER_CHECK

    # Deadlines just past the block, so every region of the block is rejected EMPTY
    deadline = {SATURATED: last_check + timing.ADMIT_LEAD + GAP}
    deadline[EXACT] = deadline[SATURATED] + EXACT_LATER
    tables = {SATURATED: empty_table(SATURATED, deadline[SATURATED], 2),
              EXACT: empty_table(EXACT, deadline[EXACT], 1)}
    handover = {c: d - timing.OUT_PREP for c, d in deadline.items()}

    triggers, seen = [], {c: 0 for c in block}
    for index, carrier in enumerate(order):
        triggers.append(region_trigger(env, carrier, tables[carrier],
                                       FIRST_BEAT + CCE_BEATS * index,
                                       f"carrier {carrier} region {seen[carrier]}"))
        seen[carrier] += 1

    # Saturating carrier: one region checked on its hand-over cycle and one counted behind it
    opened = {SATURATED: len(triggers)}
    first = handover[SATURATED] - timing.TRIGGER_CHECK - CCE_BEATS + 1
    triggers.append(region_trigger(env, SATURATED, tables[SATURATED], first,
                                   f"carrier {SATURATED} at its hand-over"))
    triggers.append(region_trigger(env, SATURATED, tables[SATURATED], first + CCE_BEATS,
                                   f"carrier {SATURATED} after its hand-over"))

    # Exact carrier: a CCE split over two regions, checked one cycle before its hand-over
    # and on it, then one region counted into the new entry
    first = handover[EXACT] - 1 - timing.TRIGGER_CHECK - (CCE_BEATS - 1) + 1
    triggers.append(region_trigger(env, EXACT, tables[EXACT], first,
                                   f"carrier {EXACT} before its hand-over", beats=CCE_BEATS - 1))
    opened[EXACT] = len(triggers)
    triggers.append(region_trigger(env, EXACT, tables[EXACT], first + CCE_BEATS - 1,
                                   f"carrier {EXACT} at its hand-over", beats=1))
    triggers.append(region_trigger(env, EXACT, tables[EXACT], handover[EXACT] + AFTER_HANDOVER,
                                   f"carrier {EXACT} after its hand-over"))
    for carrier in block:
        assert triggers[opened[carrier]].check == handover[carrier]
    return triggers, order, deadline, opened


def check_outcome(triggers, order, deadline, opened):
    """The model must give both first entries their D and REJECT_COUNT 255, and reopen."""
    outcome = predict(triggers)
    for carrier in set(order):
        got = outcome[order.index(carrier)]
        want = ("EMPTY", deadline[carrier], timing.REJECT_COUNT_MAX)
        assert (got.reason, got.release, got.count) == want, (
            f"carrier {carrier}: model gives {got}, want {want}")
        reopened = outcome[opened[carrier]]
        assert (reopened.reason, reopened.count) == ("LATE_TRIGGER", 1), (
            f"carrier {carrier}: model reopens with {reopened}")
    assert all(o.reason == "EMPTY" for o in outcome[:len(order)])
    assert sum(1 for o in outcome if o.release is not None) == 2 * len(opened)
    return outcome


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def count_saturates(dut):
    """Carrier 1's rejection entry waits while 256 further check rejections count into it
    and leaves with REJECT_COUNT 255, carrier 2's counts exactly 255, the last one in the
    cycle before its hand-over. Rejections from the hand-over on open new entries."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=181)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(40000, "waiting rejection counts")

    triggers, order, deadline, opened = saturation_round(env)
    outcome = check_outcome(triggers, order, deadline, opened)
    carriers = sorted(set(order))
    last_check = max(t.check for t in triggers[:len(order)])
    dut._log.info("%d regions checked up to cycle %d, D %s, first entries released on %s",
                  len(order), last_check, deadline,
                  [outcome[order.index(c)].release for c in carriers])

    # Counters while the first entries wait, between the block's last check and the next
    waiting = [(RECORD_COUNT, "RECORD_COUNT", 0)]
    waiting += [(reject_count(c), f"REJECT_COUNT[{c}]", order.count(c)) for c in carriers]
    watcher = cocotb.start_soon(counters_while_waiting(
        env, len(order), last_check + timing.REJECT_LATENCY, triggers[len(order)].check,
        waiting))

    start = len(env.records)
    slot, _ = await run_round(env, triggers, "waiting rejection counts")
    await watcher
    for seen in env.records[start:]:
        record = Record.unpack(seen.beats)
        dut._log.info("carrier %d %s record on cycle %d of the slot, REJECT_COUNT %d",
                      record.carrier, REASON_NAME[record.reason], seen.presented - slot.cycle,
                      record.reject_count)

    # Counters after every record has left
    records = sum(1 for o in outcome if o.release is not None)
    reads = [(RECORD_COUNT, "RECORD_COUNT", records), (DETECT_COUNT, "DETECT_COUNT", 0),
             (LATE_COUNT, "LATE_COUNT", 0), (DECODE_COUNT, "DECODE_COUNT", 0)]
    for carrier in carriers:
        rejected = sum(1 for t, o in zip(triggers, outcome)
                       if t.carrier == carrier and o.reason != "admitted")
        reads += [(reject_count(carrier), f"REJECT_COUNT[{carrier}]", rejected),
                  (overrun_count(carrier), f"OVERRUN_COUNT[{carrier}]", 0),
                  (input_error_count(carrier), f"INPUT_ERROR_COUNT[{carrier}]", 0)]
    await read_counters(env, reads, "after the round")
    irq = await env.read_ok(IRQ_STATUS)
    quiet = IRQ_OVERRUN | IRQ_INPUT_ERROR | IRQ_LATE | IRQ_DETECTION
    env.check(irq & IRQ_REJECT and not irq & quiet,
              f"IRQ_STATUS {irq:#x}, want REJECT without OVERRUN, INPUT_ERROR, LATE or "
              f"DETECTION")
    status = await env.read_ok(STATUS_REG)
    env.check(not status & 0xF2, f"STATUS {status:#x} shows LATE or a list in flight")
    env.assert_clean()
