"""tk_top rejection counts"""

import collections
import random
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiResp

from tk_env import (CCE_BEATS, CTRL, DECODE_COUNT, DETECT_COUNT, IRQ_DETECTION, IRQ_ENABLE,
                    IRQ_INPUT_ERROR, IRQ_LATE, IRQ_OVERRUN, IRQ_REJECT, IRQ_STATUS, LATE_COUNT,
                    MODE_KNOWN, PLAN_LEAD, RECORD_COUNT, STATUS_REG, Candidate, Settings, TopEnv,
                    Trigger, blocks_region, expand, input_error_count, list_work, overrun_count,
                    plan_span, predict, reject_count, run_round)
from tkmodel import timing
from tkmodel.records import REASON_NAME, Record
from tkmodel.registers import (IRQ_MASK, IrqStatus, RejectCounts, count_cycles, read_cycles,
                               reject_cycles)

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


# Reads of REJECT_COUNT around each rejection
REGION_AT = 200
PHASES = 4
READ_LANES = 2
READ_BEFORE = 12
READ_AFTER = 24
LISTED, OPENER, WAITING = 3, 0, 1
OPENER_CHECK = 330
WAITING_CHECKS = (560, 670, 780)
WAITING_DEADLINE = 1100


@dataclass
class Read:
    address: int
    accepted: int
    returned: int
    value: int


@dataclass
class Write:
    address: int
    value: int
    accepted: int


class AxilWatch:
    """Handshake cycles of every AXI4-Lite read and write, reads paired in order."""

    def __init__(self, env):
        self.env = env
        self.reads, self.writes = [], []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env, dut = self.env, self.env.dut
        waiting, addresses, data = (collections.deque() for _ in range(3))
        while True:
            await RisingEdge(dut.clk)
            if env.zero_step is None:
                continue
            cycle = env.cycle
            if env.bit(dut.s_axil_arvalid) and env.bit(dut.s_axil_arready):
                waiting.append((int(dut.s_axil_araddr.value), cycle))
            if env.bit(dut.s_axil_rvalid) and env.bit(dut.s_axil_rready):
                if not waiting:
                    env.error(f"cycle {cycle}: read data with no read address accepted")
                else:
                    address, accepted = waiting.popleft()
                    self.reads.append(Read(address, accepted, cycle,
                                           int(dut.s_axil_rdata.value)))
            if env.bit(dut.s_axil_awvalid) and env.bit(dut.s_axil_awready):
                addresses.append((int(dut.s_axil_awaddr.value), cycle))
            if env.bit(dut.s_axil_wvalid) and env.bit(dut.s_axil_wready):
                data.append((int(dut.s_axil_wdata.value), cycle))
            while addresses and data:
                (address, first), (value, second) = addresses.popleft(), data.popleft()
                self.writes.append(Write(address, value, max(first, second)))

    def reads_of(self, address, first=None, last=None):
        return [r for r in self.reads if r.address == address
                and (first is None or r.accepted >= first)
                and (last is None or r.accepted <= last)]


async def read_loop(env, address, first, last):
    """Read one register back to back from cycle first until cycle last."""
    await env.wait_until(first)

    async def lane():
        while env.cycle <= last:
            await env.read_ok(address)

    lanes = [cocotb.start_soon(lane()) for _ in range(READ_LANES)]
    for task in lanes:
        await task


async def round_slot(env, beats):
    """The slot of a round, known from its first LLR beat after index beats."""
    while len(env.llr_beats) <= beats:
        await RisingEdge(env.dut.clk)
    return env.timebase.latched_at(env.llr_beats[beats][0])


async def read_spans(env, spans):
    """Run read loops of (address, first, last) one after another, cycles from the round's
    slot start, and return that slot."""
    slot = await round_slot(env, len(env.llr_beats))
    for address, first, last in sorted(spans, key=lambda span: span[1]):
        await read_loop(env, address, slot.cycle + first, slot.cycle + last)
    return slot


def known_list(rntis, base):
    """One known-candidate attempt at A = 20 on CCE 0."""
    return Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rntis, base=base, list_log=3,
                    mode=MODE_KNOWN, candidates=[Candidate(0, 0, 0b0001)])


def cached_commit(settings, check):
    return timing.cached_commit(check, settings.mode, len(expand(settings)),
                                len(list_work(settings)))


def missed_deadline(settings, commit):
    """A D that the list's cached plan misses by one cycle, and that is decided by the
    plan, not by the lead."""
    work = [(c, al, n, True) for c, al, n in list_work(settings)]
    plan = timing.Plan().admit(commit + timing.DISPATCH_LEAD, 1 << 20, work, len(work))
    deadline = plan.last_end + timing.RESULT_LATENCY - 1
    assert deadline - timing.ADMIT_LEAD >= commit, "the lead would decide the list"
    return deadline


async def warm_cache(env, rng, noise, settings, carrier):
    """Run the list once with a far D, so that its set is in the frozen-set cache."""
    check = REGION_AT + CCE_BEATS - 1 + timing.TRIGGER_CHECK
    deadline = settings.deadline
    settings.deadline = plan_span(settings, check + PLAN_LEAD) + 200
    region, sent = blocks_region(rng, noise, settings, [(0, (0, 0, 0, 0))], range(1))
    await run_round(env, [Trigger(carrier, settings, region, check, "warm-up list", sent=sent)],
                    "cache warm-up")
    settings.deadline = deadline


def judge_reads(env, watch, counts, carrier, first, last, label):
    """Every read of REJECT_COUNT[carrier] accepted from first to last against the model."""
    reads = watch.reads_of(reject_count(carrier), first, last)
    env.check(reads, f"{label}: no read of REJECT_COUNT[{carrier}]")
    wrong = [r for r in reads if not counts.allows(carrier, r.value, r.accepted, r.returned)]
    for read in wrong[:6]:
        model = [counts.bounds(carrier, c) for c in read_cycles(read.accepted, read.returned)]
        env.error(f"{label}: REJECT_COUNT[{carrier}] read {read.value} (accepted {read.accepted}, "
                  f"returned {read.returned}), model {model}")
    return reads


def seen_change(reads, old):
    """Accepted cycles of the last read that showed old and of the first that showed more."""
    before = [r.accepted for r in reads if r.value == old]
    after = [r.accepted for r in reads if r.value > old]
    if not before or not after:
        return None
    return before[-1], after[0]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reads_around_rejections(dut):
    """REJECT_COUNT read back to back around a list rejected DEADLINE after its check, a
    check rejection that opens an entry, and check rejections counted into a waiting entry.
    Every value must be one that the model allows within the read's span, and the reads move
    by one cycle against the rejections from one round to the next."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=182)
    rng = random.Random(182)
    noise = np.random.default_rng(182)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "REJECT_COUNT cycles")
    watch = AxilWatch(env)
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Warm the set cache with the known-candidate list of the DEADLINE rejections
    listed = known_list(rntis, LISTED)
    await warm_cache(env, rng, noise, listed, LISTED)
    check = REGION_AT + CCE_BEATS - 1 + timing.TRIGGER_CHECK
    commit = cached_commit(listed, check)
    listed.deadline = missed_deadline(listed, commit)
    opener = empty_table(OPENER, 100, 1)
    waiting = empty_table(WAITING, WAITING_DEADLINE, 2)
    dut._log.info("DEADLINE list checked on %d, decided on %d, D %d", check, commit,
                  listed.deadline)

    counts = RejectCounts()
    focus = []
    for phase in range(PHASES):
        triggers = [Trigger(LISTED, listed, env.noise_region(range(1)), check, "DEADLINE list",
                            plan="DEADLINE", decided=(commit, commit)),
                    region_trigger(env, OPENER, opener, OPENER_CHECK - CCE_BEATS + 1
                                   - timing.TRIGGER_CHECK, "opening check rejection")]
        for index, cycle in enumerate(WAITING_CHECKS):
            triggers.append(region_trigger(env, WAITING, waiting, cycle - CCE_BEATS + 1
                                           - timing.TRIGGER_CHECK, f"waiting entry {index}"))
        outcome = predict(triggers)
        want = [("DEADLINE", commit, listed.deadline, 0),
                ("LATE_TRIGGER", OPENER_CHECK, OPENER_CHECK + timing.REJECT_LATENCY, 0),
                ("EMPTY", WAITING_CHECKS[0], WAITING_DEADLINE, len(WAITING_CHECKS) - 1)]
        want += [("EMPTY", cycle, None, 0) for cycle in WAITING_CHECKS[1:]]
        got = [(o.reason, o.decided, o.release, o.count) for o in outcome]
        assert got == want, f"model outcome {got}, want {want}"

        spans = [(reject_count(t.carrier), o.decided - READ_BEFORE + phase,
                  o.decided + READ_AFTER) for t, o in zip(triggers, outcome)]
        reader = cocotb.start_soon(read_spans(env, spans))
        slot, _ = await run_round(env, triggers, f"round {phase}")
        await reader
        for item, result in zip(triggers, outcome):
            counts.reject(item.carrier, result.reason, slot.cycle + result.decided)
            focus.append((item, slot.cycle + result.decided, phase))
        dut._log.info("round %d: slot from %d, reads moved by %d, %d register reads so far",
                      phase, slot.cycle, phase, len(watch.reads))

    # Judge every read against the model and log where each count was first seen
    offsets = collections.defaultdict(set)
    for item, decided, phase in focus:
        label = f"{item.label}, round {phase}"
        reads = judge_reads(env, watch, counts, item.carrier, decided - READ_BEFORE,
                            decided + READ_AFTER, label)
        kind = item.label.rstrip("0123456789 ")
        offsets[kind] |= {cycle - decided for r in reads
                          for cycle in read_cycles(r.accepted, r.returned)}
        old = counts.bounds(item.carrier, decided)[0]
        change = seen_change(reads, old)
        env.check(change is not None, f"{label}: the reads never saw REJECT_COUNT"
                                      f"[{item.carrier}] go from {old} to {old + 1}")
        if change is not None:
            dut._log.info("%s: decided on %d, REJECT_COUNT[%d] read %d up to a read accepted "
                          "on %+d, %d from one accepted on %+d", label, decided, item.carrier,
                          old, change[0] - decided, old + 1, change[1] - decided)

    # Require the rounds together to read every cycle around each count
    for kind, seen in offsets.items():
        reason = "DEADLINE" if kind.startswith("DEADLINE") else "EMPTY"
        first, last = count_cycles(reason, 0)
        missing = sorted(set(range(first - 2, last + 4)) - seen)
        env.check(not missing, f"{kind}: no read returned the value of cycles {missing} "
                               f"from the decision")

    # Check the final values
    for carrier in range(4):
        value = await env.read_ok(reject_count(carrier))
        want = counts.bounds(carrier, env.cycle)
        env.check(want[0] == want[1] == value,
                  f"REJECT_COUNT[{carrier}] is {value} at the end, model {want}")
        dut._log.info("REJECT_COUNT[%d] = %d", carrier, value)
    env.assert_clean()


# A list rejection decided just before a soft reset
SOFT_DEADLINE = 1000
STEP3_OFFSETS = (1, 2, 3)


async def write_on(env, address, value, cycle):
    """Write with its address and data first valid on cycle; returns the cycle of the write
    response."""
    for channel in env.axil_channels():
        channel.pause = True
    responses = len(env.b_cycles)
    task = cocotb.start_soon(env.write(address, value))
    await env.hold_axil_until(cycle)
    resp = await task
    env.check(resp == AxiResp.OKAY, f"write 0x{address:04x} on cycle {cycle}: {resp}")
    return env.b_cycles[responses]


async def read_on(env, watch, address, cycle, after):
    """Read with its address first valid on cycle, queued once cycle after has passed so that
    an earlier held write is out; returns the read as the watch saw it."""
    await env.wait_until(after)
    channel = env.axil.read_if.ar_channel
    channel.pause = True
    task = cocotb.start_soon(env.read_ok(address))
    await FallingEdge(env.dut.clk)
    while env.cycle < cycle - 2:
        await FallingEdge(env.dut.clk)
    channel.pause = False
    await task
    read = watch.reads_of(address)[-1]
    env.check(read.accepted == cycle, f"read 0x{address:04x} for cycle {cycle} accepted on "
                                      f"{read.accepted}")
    return read


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def count_before_soft_reset(dut):
    """A list rejected UNDECIDED at its lead is counted and sets IRQ_STATUS.REJECT when step 3
    of a soft reset comes one, two or three cycles after the decision. Only its record is
    discarded. Each offset runs twice, with REJECT_COUNT or IRQ_STATUS read on the first
    cycle whose read must see the rejection."""
    env = TopEnv(dut, symbol_cycles=SHORT_SYMBOL, seed=183)
    rng = random.Random(183)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(60000, "rejection before a soft reset")
    watch = AxilWatch(env)
    rntis = rng.sample(range(1, 1 << 16), 8)
    carrier = 0
    settings = Settings(deadline=SOFT_DEADLINE, sizes=[30, 0, 0, 0], rntis=rntis, base=carrier,
                        list_log=1, candidates=[Candidate(0, 0, 0b0001)])
    item = Trigger(carrier, settings, env.noise_region(range(1)),
                   SOFT_DEADLINE - timing.ADMIT_LEAD - 1, "list checked at D - 145",
                   plan="UNDECIDED")
    outcome = predict([item])[0]
    assert (outcome.reason, outcome.decided) == ("UNDECIDED", timing.lead_cycle(SOFT_DEADLINE))
    first_count, _ = count_cycles(outcome.reason, 0)
    first_flag, _ = reject_cycles(outcome.reason, 0)

    # Measure the write latency to the response with the block idle
    probe = env.cycle + 20
    latency = await write_on(env, IRQ_ENABLE, 0, probe) - probe
    dut._log.info("write response %d cycles after the write is presented", latency)

    rounds = [(offset, name, address, first)
              for offset in STEP3_OFFSETS
              for name, address, first in (("REJECT_COUNT", reject_count(carrier), first_count),
                                           ("IRQ_STATUS", IRQ_STATUS, first_flag))]
    for offset, name, address, first in rounds:
        label = f"step 3 at r + {offset}, {name} timed"
        counts, status = RejectCounts(), IrqStatus()
        await env.write_ok(IRQ_STATUS, IRQ_MASK)
        before = await env.read_ok(reject_count(carrier))
        slot = await env.commit_stretched({carrier: settings}, 200)
        decided = slot.cycle + outcome.decided
        counts.reject(carrier, outcome.reason, decided)
        status.set(IRQ_REJECT, *reject_cycles(outcome.reason, decided))
        start = len(env.records)
        dut._log.info("%s: list decided on %d, soft reset step 3 due on %d", label, decided,
                      decided + offset)
        sender = cocotb.start_soon(env.send_at(item.frame(env), slot.cycle + item.first))

        # Step 3 comes two cycles after the write response when no record is in flight
        write_cycle = decided + offset - 2 - latency
        writer = cocotb.start_soon(write_on(env, CTRL, 1, write_cycle))

        # Read the register once, on the first cycle whose value must show the rejection
        read = await read_on(env, watch, address, decided + first, write_cycle - 1)
        if name == "REJECT_COUNT":
            low, high = counts.bounds(carrier, read_cycles(read.accepted, read.returned)[0])
            env.check(low <= read.value - before <= high,
                      f"{label}: REJECT_COUNT[{carrier}] read {read.value} (accepted "
                      f"{read.accepted}, r = {decided}), was {before}, model adds {low}")
        else:
            env.check(status.allows(read.value, read.accepted, read.returned, IRQ_REJECT),
                      f"{label}: IRQ_STATUS read {read.value:#x} (accepted {read.accepted}, "
                      f"r = {decided}) without REJECT")
        dut._log.info("%s: %s read %#x, accepted on r%+d", label, name, read.value,
                      read.accepted - decided)
        response = await writer
        await sender
        while (await env.read_ok(CTRL)) & 1:
            pass
        rises = [c for c, level in env.tready_log if level == 1 and c > response]
        step3 = rises[0] - 1 if rises else None
        env.check(step3 == decided + offset, f"{label}: soft reset step 3 on cycle {step3}, "
                                             f"want {decided + offset} (r = {decided})")

        # Check that nothing leaves and that the rejection is counted and flagged
        await env.wait_until(slot.cycle + SOFT_DEADLINE + 100)
        env.check(len(env.records) == start, f"{label}: {len(env.records) - start} records left")
        value = await env.read_ok(reject_count(carrier))
        low, high = counts.bounds(carrier, env.cycle)
        env.check(low == high == value - before, f"{label}: REJECT_COUNT[{carrier}] went from "
                                                 f"{before} to {value}, model counts {low}")
        irq = await env.read_ok(IRQ_STATUS)
        env.check(irq & IRQ_REJECT, f"{label}: IRQ_STATUS {irq:#x} without REJECT")
        dut._log.info("%s: REJECT_COUNT[%d] = %d, IRQ_STATUS %#x", label, carrier, value, irq)

        # End the discarding with one beat carrying TLAST
        await env.send_at(env.beats_frame([(carrier << 7, [0] * 16)]), env.cycle + 8)
    env.assert_clean()
