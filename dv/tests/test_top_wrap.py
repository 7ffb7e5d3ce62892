"""tk_top across the cycle counter wrap"""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from tk_env import (CCE_BEATS, CTRL, CYCLE, DECODE_COUNT, DETECT_COUNT, FIRST_BEAT_MIN,
                    IRQ_LATE, IRQ_STATUS, LATE_COUNT, PLAN_LEAD, RECORD_BEATS, RECORD_COUNT,
                    SEND_GAP, STATUS_REG, SYMBOLS, Candidate, HeldSwap, Planner, Settings,
                    Trigger, blocks_region, entry_case, expand, list_work, predict, predict_at,
                    region_groups, reject_count, round_carriers, round_end, round_records,
                    send_groups, small_slot, start_env)
from tk_wrap import deposit_cycle
from tkmodel import timing
from tkmodel.records import STATUS

MASK32 = timing.MASK32
SHORT_SYMBOL = 20
SWAP_SYMBOL = 30
DEPOSIT_MARGIN = 40
DEPOSIT_AHEAD = 2500
STATUS_LATE = 2

case = entry_case("top_wrap_", 200)


@dataclass
class Counter:
    """The block's cycle counter after value was deposited in testbench cycle cycle.
    SLOT_START takes the counter latch cycles after the edge that samples the strobe."""
    cycle: int
    value: int
    latch: int = 0

    def at(self, cycle):
        # A rising edge samples the counter of the cycle before it
        return (self.value + cycle - 1 - self.cycle) & MASK32


def wrapped(value):
    """A counter value as a signed distance from the wrap, for the log."""
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def slot_ahead(env, wrap_at):
    """Env cycle of the first short slot start that leaves room for a deposit at least
    DEPOSIT_AHEAD cycles before the wrap, which falls wrap_at cycles after that slot start."""
    period = SYMBOLS * env.timebase.symbol_cycles
    slot_cycle = env.timebase.slots[-1].cycle + period
    while slot_cycle < env.cycle + 2 * DEPOSIT_MARGIN \
            or slot_cycle + wrap_at < env.cycle + DEPOSIT_AHEAD:
        slot_cycle += period
    return slot_cycle


async def slot_at(env, cycle):
    slot = await env.timebase.next_slot()
    while slot.cycle < cycle:
        slot = await env.timebase.next_slot()
    assert slot.cycle == cycle, f"slot start on cycle {slot.cycle}, want {cycle}"
    return slot


async def move_counter(env, slot_cycle, slot_value):
    """Deposit the counter so that the slot start on env cycle slot_cycle latches slot_value."""
    dut = env.dut

    # Keep two cycles from every symbol strobe, because inputs hold over the deposit edge
    symbol = env.timebase.symbol_cycles
    while True:
        await RisingEdge(dut.clk)
        if 2 <= (env.cycle - env.timebase.slots[-1].cycle) % symbol <= symbol - 3:
            break
    cycle = env.cycle
    assert cycle + DEPOSIT_MARGIN <= slot_cycle, (
        f"deposit on cycle {cycle} too close to the slot start on {slot_cycle}")
    value = (slot_value - (slot_cycle - 1 - cycle)) & MASK32
    old = await deposit_cycle(dut, value)
    assert env.cycle == cycle, f"deposit made on cycle {env.cycle}, computed for {cycle}"

    # Keep the latch delay of SLOT_START that the slot starts before the deposit showed
    latch = ((cycle + 1 - old) - env.offset) & MASK32
    env.check(latch < 4, f"SLOT_START latched {wrapped(latch)} cycles after the strobe")
    env.offset = (env.offset + old - value) & MASK32
    dut._log.info("counter moved from %d to %#010x on cycle %d, %d cycles before the wrap; "
                  "SLOT_START latched %d cycles after the strobe", old, value, cycle,
                  (1 << 32) - value, latch)
    return Counter(cycle, value, latch)


async def check_cycle(env, counter, what):
    """Read CYCLE and check it against the counter over the read."""
    issued = env.cycle
    value = await env.read_ok(CYCLE)
    done = env.cycle
    low, high = counter.at(issued), counter.at(done)
    env.check((value - low) & MASK32 <= done - issued,
              f"{what}: CYCLE reads {value:#010x}, counter {low:#010x} to {high:#010x} over "
              f"the read")
    env.log.info("%s: CYCLE reads %#010x (wrap%+d)", what, value, wrapped(value))
    return value


async def check_slot(env, slot, counter, what):
    await env.note_slot(slot)
    want = counter.at(slot.cycle + counter.latch)
    env.check(slot.dut_cycle == want,
              f"{what}: SLOT_START {slot.dut_cycle:#010x}, counter {want:#010x} at the strobe")
    env.log.info("%s: SLOT_START %#010x (wrap%+d), slot count %#x", what, slot.dut_cycle,
                 wrapped(slot.dut_cycle), slot.count)


async def cross_round(env, triggers, wrap_at, label, tasks=()):
    """Commit the carriers, move the counter so that it wraps wrap_at cycles after the next
    slot start, and send every region of the round in that slot on its cycle.

    tasks are functions of the slot whose coroutines run beside the round. Returns the slot,
    the counter, the model outcomes, the expected records and the index of the first record.
    """
    dut = env.dut
    carriers = round_carriers(triggers, label)
    groups = region_groups(triggers, label)

    # Model outcomes from the slot start, and again on counter values across the wrap
    outcomes = predict(triggers)
    slot_value = -wrap_at & MASK32
    for bound in (0, 1):
        across = [(o.reason, o.decided, o.release, o.count)
                  for o in predict_at(triggers, bound, origin=slot_value)]
        plain = [(o.reason, o.decided, o.release, o.count) for o in predict_at(triggers, bound)]
        assert across == plain, (
            f"{label}: the model gives {across} across the wrap, {plain} from the slot start")
    for item, outcome in zip(triggers, outcomes):
        where = "none of its own" if outcome.release is None else \
            f"from wrap{outcome.release - wrap_at:+d}"
        dut._log.info("%s: check at wrap%+d, D at wrap%+d, model %s decided at wrap%+d, "
                      "records %s", item.label, item.check - wrap_at, item.due - wrap_at,
                      outcome.reason, outcome.decided - wrap_at, where)
    end = round_end(triggers, outcomes)

    # Commit on a short slot, then move the counter a few slots ahead of the round
    short = env.timebase.symbol_cycles
    await env.commit_many(carriers)
    slot_cycle = slot_ahead(env, wrap_at)
    counter = await move_counter(env, slot_cycle, slot_value)
    await check_cycle(env, counter, "after the deposit")
    assert env.cycle < slot_cycle, f"{label}: slot start on cycle {slot_cycle} missed"

    # Stretch the round's slot from its first symbol
    slot = await slot_at(env, slot_cycle)
    env.timebase.symbol_cycles = end // SYMBOLS + 1
    await check_slot(env, slot, counter, f"{label} slot start")
    expected = round_records(triggers, outcomes, slot)
    for task in tasks:
        cocotb.start_soon(task(slot))
    cocotb.start_soon(cycle_reads(env, counter, slot.cycle + wrap_at))

    start = len(env.records)
    await send_groups(env, groups, slot)
    env.timebase.symbol_cycles = short
    return slot, counter, outcomes, expected, start


async def cycle_reads(env, counter, wrap_cycle):
    """CYCLE reads issued just before the wrap and after it."""
    for offset in (-3, 20):
        await env.wait_until(wrap_cycle + offset)
        await check_cycle(env, counter, f"read issued at wrap{offset:+d}")


async def after_round(env, counter, label):
    """The first slot start after the round, and CYCLE, on the far side of the wrap."""
    slot = await env.timebase.next_slot()
    await check_slot(env, slot, counter, f"slot start after {label}")
    value = await check_cycle(env, counter, f"after {label}")
    env.check(not value >> 31, f"after {label}: CYCLE {value:#010x} has not wrapped")


class CoreStarts:
    """Attempt starts of both cores, read from tk_top's own nets."""

    def __init__(self, env):
        self.env = env
        self.starts = [[], []]
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.env.bit(dut.rst_n):
                continue
            started = self.env.bit(dut.sched_core_start_valid) \
                & self.env.bit(dut.core_sched_start_ready)
            for core in range(2):
                if started >> core & 1:
                    self.starts[core].append(self.env.cycle)

    def report(self, wrap_cycle):
        for core in range(2):
            sides = [sum(1 for c in self.starts[core] if c < wrap_cycle),
                     sum(1 for c in self.starts[core] if c >= wrap_cycle)]
            self.env.log.info("core %d: %d attempts started before the wrap, %d after", core,
                              *sides)
        return self.starts


def plan_cores(settings):
    """Core of each valid attempt when the list is planned on idle cores."""
    work = [(c, al, n, False) for c, al, n in list_work(settings)]
    planned, *_ = timing.Plan().plan(0, None, work)
    valid = [a for a in expand(settings) if not a.reason]
    return {att.index: p.core for att, p in zip(valid, planned)}


def straddle_round(env, rng, noise, rntis):
    """Lists whose checks, plans, deadlines and records fall on both sides of the wrap.

    Carrier 0's records straddle the wrap, carrier 2 misses a deadline after the wrap and is
    then checked late after it, carrier 1 is checked before the wrap with its lead after it, a
    stray of carrier 0 is handed over on the wrap and carrier 3 is checked and planned after it.
    """
    first, region0, sent0 = small_slot(rng, noise, rntis)
    missing = Settings(deadline=0, sizes=[140, 0, 0, 0], rntis=rntis, base=2, list_log=3,
                       candidates=[Candidate(2 * c, 1, 0b0001) for c in range(4)])
    second, region1, sent1 = small_slot(rng, noise, rntis, blocks=((8, 2, 0, 1), (2, 0, 1, 6)))
    second.base = 1
    third, region3, sent3 = small_slot(rng, noise, rntis, blocks=((16, 1, 0, 2), (6, 0, 1, 7)))
    third.base = 3

    # Carrier 0, then carrier 2's eight CCEs and carrier 1
    check0 = FIRST_BEAT_MIN + CCE_BEATS * 32 - 1 + timing.TRIGGER_CHECK
    check2 = check0 + CCE_BEATS * 8 + SEND_GAP
    check1 = check2 + CCE_BEATS * 32 + SEND_GAP
    planner = Planner()
    first.deadline = planner.admit(check0 + PLAN_LEAD, first, slack=50)
    wrap_at = first.deadline + 7
    stray_release = first.deadline + RECORD_BEATS * len(expand(first))
    assert stray_release - timing.OUT_PREP == wrap_at
    planner.block(stray_release)

    # Carrier 2's lead before the wrap and D after it, with four decodes of 722 cycles.
    # Its one set is stored at its first prediction, because carrier 0 pins only two of the
    # four cache entries, so the list is decided long before its lead.
    count = len(expand(missing))
    missing.deadline = planner.place(max(check2 + 1300, wrap_at + 12), count)
    assert timing.lead_cycle(missing.deadline) < wrap_at
    earliest = timing.earliest_decision(check2, [(missing.mode, count)])
    cached = [(c, al, n, True) for c, al, n in list_work(missing)]
    best = timing.Plan().admit(earliest + timing.DISPATCH_LEAD, missing.deadline, cached, count)
    assert not best.admitted, "carrier 2's plan could meet D"
    planner.block(missing.deadline)

    # Carrier 1 waits behind carrier 2's decision, so it plans with a wide margin
    second.deadline = planner.admit(check1 + PLAN_LEAD, second, slack=300)

    # Stray of carrier 0 while its list waits, handed over at the wrap behind its records
    stray_check = wrap_at - 436

    # Carrier 2 again after its rejection record has left, past its lead
    late_check = missing.deadline + 20
    planner.block(max(missing.deadline, late_check + timing.REJECT_LATENCY))
    check3 = late_check + SEND_GAP + CCE_BEATS * 32 + timing.TRIGGER_CHECK
    third.deadline = planner.admit(check3 + PLAN_LEAD, third, slack=100)

    triggers = [
        Trigger(0, first, region0, check0, "carrier 0, records across the wrap", sent=sent0),
        Trigger(2, missing, env.noise_region(range(8)), check2, "carrier 2 missing D",
                plan="DEADLINE", decided=(earliest, timing.lead_cycle(missing.deadline))),
        Trigger(1, second, region1, check1, "carrier 1, lead after the wrap", sent=sent1),
        Trigger(0, first, env.noise_region(range(1)), stray_check, "stray of carrier 0"),
        Trigger(2, missing, env.noise_region(range(1)), late_check, "carrier 2 checked late"),
        Trigger(3, third, region3, check3, "carrier 3 after the wrap", sent=sent3),
    ]
    return triggers, wrap_at


@case
async def lists_across_the_wrap(dut):
    """Checks, plans, deadlines and records on both sides of the wrap: detections on both
    cores, a DEADLINE rejection, check rejections handed over across it."""
    env, rng, noise = await start_env(dut, 171, SHORT_SYMBOL, 60000, "lists across the wrap")
    rntis = rng.sample(range(1, 1 << 16), 8)
    triggers, wrap_at = straddle_round(env, rng, noise, rntis)
    cores = plan_cores(triggers[0].settings)
    dut._log.info("carrier 0 on idle cores: attempts on cores %s", cores)
    assert cores[0] != cores[1], "carrier 0's detections share a core"

    watch = CoreStarts(env)
    slot, counter, outcomes, expected, start = await cross_round(
        env, triggers, wrap_at, "lists across the wrap")
    reasons = [o.reason for o in outcomes]
    env.check(reasons == ["admitted", "DEADLINE", "admitted", "IN_FLIGHT", "LATE_TRIGGER",
                          "admitted"], f"model outcome {reasons}")
    detections = [e for e in expected[:3] if e.record.status == STATUS["DETECTED"]]
    assert [e.record.attempt for e in detections] == [0, 1], "carrier 0 lacks its detections"
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + 300, "lists across the wrap")

    # Which side of the wrap each record left on
    wrap_cycle = slot.cycle + wrap_at
    sides = [sum(1 for e in expected if e.release < wrap_cycle),
             sum(1 for e in expected if e.release >= wrap_cycle)]
    dut._log.info("%d records released before the wrap and %d after", *sides)
    starts = watch.report(wrap_cycle)
    env.check(all(starts), f"core starts {starts}")

    # Counters and flags
    statuses = [e.record.status for e in expected]
    decoded = sum(1 for s in statuses if s not in (STATUS["INVALID"], STATUS["REJECTED"]))
    for name, address, want in (("RECORD_COUNT", RECORD_COUNT, len(expected)),
                                ("DETECT_COUNT", DETECT_COUNT, statuses.count(STATUS["DETECTED"])),
                                ("DECODE_COUNT", DECODE_COUNT, decoded)):
        value = await env.read_ok(address)
        env.check(value == want, f"{name} {value}, want {want}")
    for carrier, want in ((0, 1), (1, 0), (2, 2), (3, 0)):
        value = await env.read_ok(reject_count(carrier))
        env.check(value == want, f"REJECT_COUNT[{carrier}] {value}, want {want}")
    value = await env.read_ok(LATE_COUNT)
    env.check(value == 0, f"LATE_COUNT {value} with the sink always ready")
    status = await env.read_ok(STATUS_REG)
    env.check(not status & STATUS_LATE, f"STATUS {status:#x} shows LATE")
    await after_round(env, counter, "the lists")
    env.assert_clean()


@case
async def held_swap_across_the_wrap(dut):
    """A region from the last slot before the wrap into the first after it holds the swap due
    at that slot start; the swap is taken after the expansion and the next list uses it."""
    env, rng, noise = await start_env(dut, 172, SWAP_SYMBOL, 60000, "held swap across the wrap")
    carrier = 0
    slot_cycles = SYMBOLS * SWAP_SYMBOL
    swap = HeldSwap(rng, noise, slot_cycles)
    new = swap.new
    new.deadline = env.deadline_for(new)
    region_new, sent_new = blocks_region(rng, noise, new, [(0, (8, 1, 0, 2)), (1, (0, 2, 1, 3))],
                                         range(32))

    # Old table active and the new one in the shadow copy before the deposit
    await env.commit(carrier, swap.old)
    await env.program(carrier, new)

    # The wrap falls 50 cycles before the slot start that the swap waits for
    wrap_before = 50
    slot_cycle = slot_ahead(env, slot_cycles - wrap_before)
    counter = await move_counter(env, slot_cycle, (wrap_before - slot_cycles) & MASK32)
    await check_cycle(env, counter, "after the deposit")
    slot0 = await slot_at(env, slot_cycle)
    await check_slot(env, slot0, counter, "last slot start before the wrap")
    await env.write_ok(CTRL, 1 << (4 + carrier))

    # Hold the swap across the wrap, with writes on both sides of it
    strobe = slot0.cycle + slot_cycles
    dut._log.info("region from wrap%+d, slot start at wrap%+d, D at wrap%+d",
                  strobe - 100 - (strobe - wrap_before), wrap_before,
                  slot0.cycle + swap.old.deadline - (strobe - wrap_before))
    await swap.run(env, carrier, slot0, (-60, 1, 80),
                   lambda slot: check_slot(env, slot, counter, "first slot start after the wrap"))
    await check_cycle(env, counter, "after the held list")

    # The next list after the wrap decodes with the new table
    slot2 = await env.timebase.next_slot()
    await check_slot(env, slot2, counter, "slot start of the new table")
    await env.decode_slot(carrier, new, region_new, slot2, "new table", sent_new)
    env.assert_clean()


def late_round(env, rng, noise, rntis):
    """Carrier 1's records around the wrap, and carrier 2's after the stall."""
    stalled, region1, sent1 = small_slot(rng, noise, rntis)
    stalled.base = 1
    stalled.candidates.insert(2, Candidate(12, 0, 0b0001, 0x00))
    on_time, region2, sent2 = small_slot(rng, noise, rntis, blocks=((8, 1, 1, 4), (2, 0, 0, 0)))
    on_time.base = 2
    check1 = FIRST_BEAT_MIN + CCE_BEATS * 32 - 1 + timing.TRIGGER_CHECK
    check2 = check1 + CCE_BEATS * 32 + SEND_GAP
    planner = Planner()
    stalled.deadline = planner.admit(check1 + PLAN_LEAD, stalled, slack=50)
    on_time.deadline = planner.admit(check2 + PLAN_LEAD, on_time, slack=50,
                                     earliest=stalled.deadline + 400)
    triggers = [Trigger(1, stalled, region1, check1, "carrier 1, stalled", sent=sent1),
                Trigger(2, on_time, region2, check2, "carrier 2, on time", sent=sent2)]
    return triggers, stalled.deadline + 7


async def stall(env, first, last):
    """Hold res_tready low from env cycle first to last."""
    await env.wait_until(first)
    env.sink.pause = True
    await env.wait_until(last)
    env.sink.pause = False


@case
async def late_records_across_the_wrap(dut):
    """The sink stalls past release cycles on both sides of the wrap: the records leave in
    order as soon as the stream is free, are counted late and set LATE, and a later record
    leaves on its cycle."""
    env, rng, noise = await start_env(dut, 173, SHORT_SYMBOL, 60000, "late records across the wrap")
    rntis = rng.sample(range(1, 1 << 16), 8)
    triggers, wrap_at = late_round(env, rng, noise, rntis)
    deadline = triggers[0].due
    stall_from, stall_to = deadline - 30, wrap_at + 50

    slot, counter, outcomes, expected, start = await cross_round(
        env, triggers, wrap_at, "late records",
        tasks=[lambda slot: stall(env, slot.cycle + stall_from, slot.cycle + stall_to)])
    env.check([o.reason for o in outcomes] == ["admitted", "admitted"],
              f"model outcome {outcomes}")
    stalled = [e for e in expected if e.record.carrier == 1]
    later = [e for e in expected if e.record.carrier == 2]
    assert stalled[0].release < slot.cycle + wrap_at <= stalled[-1].release
    assert later[0].release > slot.cycle + stall_to + RECORD_BEATS * len(stalled)

    # Held records leave in release order as soon as the stream is free
    await env.wait_records(start + len(stalled), slot.cycle + stall_to - env.cycle + 400,
                           "held records")
    seen = env.records[start:start + len(stalled)]
    free = None
    late = 0
    for got, want in zip(seen, stalled):
        first = want.release if free is None else max(want.release, free)
        env.check(got.presented == first,
                  f"{want.label}: presented on cycle {got.presented}, want {first} (release "
                  f"{want.release})")
        late += got.accepted > want.release
        free = got.finished + 1
        dut._log.info("%s: released at wrap%+d, accepted at wrap%+d", want.label,
                      want.release - slot.cycle - wrap_at, got.accepted - slot.cycle - wrap_at)
    for want in stalled:
        want.release = None
    env.compare(seen, stalled)
    await env.check_stream(start + len(stalled), later,
                           later[-1].release - env.cycle + 300, "record after the stall")

    # Late count and flags
    value = await env.read_ok(LATE_COUNT)
    env.check(value == late == len(stalled), f"LATE_COUNT {value}, {late} late records")
    value = await env.read_ok(RECORD_COUNT)
    env.check(value == len(expected), f"RECORD_COUNT {value}, want {len(expected)}")
    status = await env.read_ok(STATUS_REG)
    env.check(status & STATUS_LATE, f"STATUS {status:#x} without LATE")
    irq = await env.read_ok(IRQ_STATUS)
    env.check(irq & IRQ_LATE, f"IRQ_STATUS {irq:#x} without LATE")
    await env.write_ok(IRQ_STATUS, IRQ_LATE)
    status = await env.read_ok(STATUS_REG)
    env.check(not status & STATUS_LATE, f"STATUS {status:#x} keeps LATE after its clear")
    await after_round(env, counter, "the late records")
    env.assert_clean()
