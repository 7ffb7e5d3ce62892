"""tk_top counter write rules"""

import collections
import random
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from tk_env import (ACTIVE, CCE_BEATS, CTRL, DECODE_COUNT, DETECT_COUNT, LATE_COUNT, MASK32,
                    MODE_KNOWN, MODE_OFF, RECORD_COUNT, Candidate, Expected, Settings, TopEnv,
                    blocks_region, carrier_base, cce_beats, expect_list, input_error_count,
                    overrun_count, reject_count, saturate)
from tkmodel import timing
from tkmodel.records import STATUS
from tkmodel.registers import Counter, count_cycles, read_cycles

# A read accepted with a write of the same register returns the value before the write, and
# a read returns the value of the cycle after its acceptance, so the clear is in that cycle
CLEAR_LAG = 1

REJECTING = (1, 2)
# Offset of the first of two counts from the clearing cycle, and the read's delay after the
# write (a read one cycle later must already see the clear)
PAIR_ROUNDS = ((-2, 0), (-1, 0), (0, 0), (1, 0), (-2, 1))
ERRORED = (0, 3)
TRAIN_CCES = 2
TRAIN_CLEARS = (5, 7, 9)
LEAD = 40
ROUND_GAP = 120
FOLLOW_READS = 8
COUNTERS = {"RECORD_COUNT": RECORD_COUNT, "DETECT_COUNT": DETECT_COUNT,
            "LATE_COUNT": LATE_COUNT, "DECODE_COUNT": DECODE_COUNT}
COUNTERS.update({f"{name}[{c}]": counter(c) for c in range(4) for name, counter in (
    ("OVERRUN_COUNT", overrun_count), ("INPUT_ERROR_COUNT", input_error_count),
    ("REJECT_COUNT", reject_count))})


class ClearedCounter(Counter):
    """A counter that writes clear. An event in the cycle of a clear is lost, and the
    register shows the clear from the cycle after."""

    def __init__(self):
        super().__init__()
        self.clears = []

    def clear(self, cycle):
        self.clears.append(cycle)

    def bounds(self, cycle):
        cleared = max((c for c in self.clears if c < cycle), default=None)
        kept = [e for e in self.events if cleared is None or e.first > cleared]
        low = sum(1 for e in kept if e.last < cycle)
        high = sum(1 for e in kept if e.first < cycle)
        return low, high

    def allows(self, value, accepted):
        return any(low <= value <= high for low, high in
                   (self.bounds(c) for c in read_cycles(accepted, None)))


@dataclass
class Access:
    address: int
    accepted: int
    value: int = None


@dataclass
class AccessLog:
    """Acceptance cycle of every AXI4-Lite read and write, with the read data."""
    env: TopEnv
    reads: list = field(default_factory=list)
    writes: list = field(default_factory=list)

    def __post_init__(self):
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env, dut = self.env, self.env.dut
        pending, addresses, data = (collections.deque() for _ in range(3))
        while True:
            await RisingEdge(dut.clk)
            if env.zero_step is None or not dut.rst_n.value.is_resolvable \
                    or not int(dut.rst_n.value):
                for queue in (pending, addresses, data):
                    queue.clear()
                continue
            cycle = env.cycle
            if env.bit(dut.s_axil_arvalid) and env.bit(dut.s_axil_arready):
                pending.append(Access(int(dut.s_axil_araddr.value), cycle))
            if env.bit(dut.s_axil_rvalid) and env.bit(dut.s_axil_rready) and pending:
                read = pending.popleft()
                read.value = int(dut.s_axil_rdata.value)
                self.reads.append(read)
            if env.bit(dut.s_axil_awvalid) and env.bit(dut.s_axil_awready):
                addresses.append((int(dut.s_axil_awaddr.value), cycle))
            if env.bit(dut.s_axil_wvalid) and env.bit(dut.s_axil_wready):
                data.append(cycle)
            while addresses and data:
                (address, first), second = addresses.popleft(), data.popleft()
                self.writes.append(Access(address, max(first, second)))

    def reads_of(self, address, first):
        return [r for r in self.reads if r.address == address and r.accepted >= first]


async def write_and_read(env, log, address, cycle, delay=0):
    """Present a write of one register first valid on cycle, and a read of it delay cycles
    later. Returns the write's and the read's acceptance, as seen on the bus."""
    for channel in env.axil_channels():
        channel.pause = True
    writes, reads = len(log.writes), len(log.reads)
    write = cocotb.start_soon(env.write(address, MASK32))
    if not delay:
        read = cocotb.start_soon(env.read(address))
    await env.hold_axil_until(cycle)
    if delay:
        await ClockCycles(env.dut.clk, delay)
        read = cocotb.start_soon(env.read(address))
    resp = await write
    env.check(resp == AxiResp.OKAY, f"write 0x{address:04x} on cycle {cycle}: {resp}")
    _, resp = await read
    env.check(resp == AxiResp.OKAY, f"read 0x{address:04x} on cycle {cycle + delay}: {resp}")
    await ClockCycles(env.dut.clk, 2)
    return log.writes[writes], log.reads[reads]


async def read_follow(env, address, last):
    """Read one register back to back on two lanes until cycle last."""
    async def lane():
        while env.cycle <= last:
            await env.read_ok(address)

    lanes = [cocotb.start_soon(lane()) for _ in range(2)]
    for task in lanes:
        await task


def judge(env, log, counter, address, first, label):
    """Every read of address accepted from cycle first against the counter's model."""
    reads = log.reads_of(address, first)
    env.check(reads, f"{label}: no read of 0x{address:04x}")
    wrong = [r for r in reads if not counter.allows(r.value, r.accepted)]
    for read in wrong[:6]:
        model = [counter.bounds(c) for c in read_cycles(read.accepted, None)]
        env.error(f"{label}: read {read.value} (accepted on {read.accepted}), model {model}")
    return not wrong


async def probe_latency(env, log, address):
    """Cycles from first valid to acceptance of a write and a read presented together.

    The write clears the counter, which every round does before it starts anyway.
    """
    present = env.cycle + LEAD
    write, read = await write_and_read(env, log, address, present)
    env.log.info("write and read of 0x%04x presented on %d: accepted on %d and %d", address,
                 present, write.accepted, read.accepted)
    env.check(write.accepted == read.accepted,
              f"write and read of 0x{address:04x} accepted on {write.accepted} and "
              f"{read.accepted}, not in one cycle")
    return write.accepted - present


def carrier_settings(carrier):
    return Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=list(range(1, 9)),
                    candidates=[Candidate(0, 0, 0b0001)], base=carrier)


async def enable_before_slot(env, carriers):
    """Enable carriers before the first slot start, so every trigger is rejected NO_SLOT."""
    bits = 0
    for carrier in carriers:
        await env.program(carrier, carrier_settings(carrier))
        bits |= 1 << (4 + carrier)
    await env.write_ok(CTRL, bits)
    for carrier in carriers:
        mode = await env.read_ok(carrier_base(carrier) + ACTIVE + MODE_OFF)
        env.check(mode & 1, f"carrier {carrier} not enabled by its commit: MODE {mode:#x}")


def split_cce(env, carrier, tag):
    """A CCE cut into a region of six beats and a region of its seventh beat, so that the
    two triggers come on consecutive cycles and the beat counter ends at 0."""
    beats = cce_beats(carrier, tag, [env.rng.randint(-31, 31) for _ in range(108)])
    return [env.beats_frame(beats[:CCE_BEATS - 1]), env.beats_frame(beats[CCE_BEATS - 1:])]


async def rejection_pair_round(env, log, carrier, offset, delay, latency):
    """Two NO_SLOT rejections counted on x + offset and x + offset + 1, where x is the cycle
    in which a write clears REJECT_COUNT[carrier], and a read delay cycles after the write."""
    address = reject_count(carrier)
    counter = ClearedCounter()
    label = (f"REJECT_COUNT[{carrier}], counts on x{offset:+d} and x{offset + 1:+d}, read "
             f"{delay} cycles after the write")

    # Clear the counter at a quiet time
    start = env.cycle
    await env.write_ok(address, 0)
    counter.clear(log.writes[-1].accepted + CLEAR_LAG)

    # Place the triggers so that the first count falls on x + offset
    present = env.cycle + LEAD
    clear = present + latency + CLEAR_LAG
    count_lag = count_cycles("NO_SLOT", 0)[0]
    last_beat = clear + offset - count_lag - timing.TRIGGER_CHECK
    lasts = len(env.llr_lasts)
    sender = cocotb.start_soon(env.send_at(split_cce(env, carrier, 0),
                                           last_beat - (CCE_BEATS - 2)))
    write, read = await write_and_read(env, log, address, present, delay)
    await sender
    await read_follow(env, address, clear + FOLLOW_READS)

    # Feed the model with the cycles seen on the bus
    triggers = [c for c, who in env.llr_lasts[lasts:] if who == carrier]
    env.check(triggers == [last_beat, last_beat + 1],
              f"{label}: triggers on {triggers}, want {[last_beat, last_beat + 1]}")
    env.check(write.accepted + CLEAR_LAG == clear and read.accepted == write.accepted + delay,
              f"{label}: write accepted on {write.accepted} and read on {read.accepted}, "
              f"want {clear - CLEAR_LAG} and {clear - CLEAR_LAG + delay}")
    for trigger in triggers:
        counter.add(*count_cycles("NO_SLOT", trigger + timing.TRIGGER_CHECK))
    counter.clear(write.accepted + CLEAR_LAG)

    # Let the rejection record leave, then read the final value
    await ClockCycles(env.dut.clk, timing.REJECT_LATENCY + ROUND_GAP)
    final = await env.read_ok(address)
    lost = sum(1 for e in counter.events if e.first == clear)
    env.log.info("%s: read accepted on x%+d gives %d, final %d, model %d and %d, %d count "
                 "lost", label, read.accepted - clear, read.value, final,
                 counter.bounds(read.accepted + 1)[0], counter.bounds(env.cycle)[0], lost)
    return judge(env, log, counter, address, start, label)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def reject_count_meets_clear(dut):
    """REJECT_COUNT of two carriers cleared by a write in a cycle at, one or two cycles after,
    or one or two cycles before a count. Exactly the count in the clearing cycle is lost."""
    env = TopEnv(dut, seed=211)
    await env.reset()
    env.start_watchdog(200000, "REJECT_COUNT against clearing writes")
    log = AccessLog(env)
    await enable_before_slot(env, REJECTING)
    latency = await probe_latency(env, log, reject_count(REJECTING[0]))

    failed = []
    for carrier in REJECTING:
        for offset, delay in PAIR_ROUNDS:
            if not await rejection_pair_round(env, log, carrier, offset, delay, latency):
                failed.append((carrier, offset, delay))
    env.check(not failed, f"rounds (carrier, offset of the first count, read delay) off the "
                          f"model: {failed}")
    env.assert_clean()


async def error_train_round(env, log, carrier, position, latency):
    """Input errors on every cycle of a train of beats of a disabled carrier, with a write
    that clears INPUT_ERROR_COUNT[carrier] in the cycle position beats into the train.

    The specification gives no latency from a bad beat to its count, so the check needs
    none: the read accepted with the write holds every count before the clear and the final
    value every count after it, and together they miss exactly one.
    """
    address = input_error_count(carrier)
    label = f"INPUT_ERROR_COUNT[{carrier}], clear {position} beats into the train"
    beats = CCE_BEATS * TRAIN_CCES
    await env.write_ok(address, 0)

    # Send the train so that the clear falls position beats into it
    present = env.cycle + LEAD
    clear = present + latency + CLEAR_LAG
    first = clear - position
    train = []
    for tag in range(TRAIN_CCES):
        train += cce_beats(carrier, tag, [env.rng.randint(-31, 31) for _ in range(108)])
    sender = cocotb.start_soon(env.send_at(env.beats_frame(train), first))
    write, read = await write_and_read(env, log, address, present)
    await sender
    await ClockCycles(env.dut.clk, 16)
    final = await env.read_ok(address)

    # Check the placement, then the counts on both sides of the clear
    env.check(write.accepted + CLEAR_LAG == clear and read.accepted == write.accepted,
              f"{label}: write accepted on {write.accepted} and read on {read.accepted}, "
              f"want both on {clear - CLEAR_LAG}")
    accepted = [c for c, user in env.llr_beats if first <= c and user >> 7 == carrier]
    env.check(accepted == list(range(first, first + beats)),
              f"{label}: beats accepted on {accepted[:3]}..{accepted[-1:]}, want {beats} "
              f"from {first}")
    env.log.info("%s: read with the write %d, final %d, %d of %d counted", label, read.value,
                 final, read.value + final, beats)
    ok = env.check(read.value + final == beats - 1,
                   f"{label}: read with the write {read.value} and final {final} count "
                   f"{read.value + final} of {beats} input errors, want {beats - 1}")
    ok &= env.check(read.value >= 2 and final >= 2,
                    f"{label}: the clear missed the middle of the train (read with the write "
                    f"{read.value}, final {final})")
    return ok


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def input_error_count_meets_clear(dut):
    """INPUT_ERROR_COUNT of two disabled carriers cleared by a write in the middle of a
    train of bad beats, one on every cycle. Only the count in the clearing cycle is lost."""
    env = TopEnv(dut, seed=212)
    await env.reset()
    env.start_watchdog(200000, "INPUT_ERROR_COUNT against clearing writes")
    log = AccessLog(env)
    latency = await probe_latency(env, log, input_error_count(ERRORED[0]))

    failed = []
    for carrier in ERRORED:
        for position in TRAIN_CLEARS:
            if not await error_train_round(env, log, carrier, position, latency):
                failed.append((carrier, position))
            await ClockCycles(dut.clk, ROUND_GAP)
    env.check(not failed, f"rounds (carrier, clear position) off the rule: {failed}")
    env.assert_clean()


async def read_counters(env, label):
    values = {}
    for name, address in COUNTERS.items():
        values[name] = await env.read_ok(address)
    env.log.info("%s: %s", label, " ".join(f"{n}={v}" for n, v in values.items()))
    return values


async def raise_before_slot(env):
    """Input errors, overruns and NO_SLOT rejections, different on every carrier."""
    dut = env.dut

    # Send c + 1 whole CCEs to each disabled carrier
    beats = []
    for carrier in range(4):
        for tag in range(carrier + 1):
            beats += cce_beats(carrier, tag, [env.rng.randint(-31, 31) for _ in range(108)])
    await env.send_at(env.beats_frame(beats), env.cycle + 8)

    # Enable every carrier, then overrun both banks with c + 1 beats
    await enable_before_slot(env, range(4))
    for carrier in range(4):
        cut = split_cce(env, carrier, 0)
        tail = cce_beats(carrier, 1, [env.rng.randint(-31, 31) for _ in range(108)])
        dropped = env.beats_frame(tail[:carrier + 1])
        await env.send_at(cut + [dropped], env.cycle + 8)
        await ClockCycles(dut.clk, 2 * timing.TRIGGER_CHECK)

        # Close the cut CCE with a region that triggers once more, then c more regions, each
        # after the last one's check has freed its bank
        regions = [env.beats_frame(tail[carrier + 1:])]
        for tag in range(2, 2 + carrier):
            regions.append(env.beats_frame(cce_beats(carrier, tag, [0] * 108)))
        for region in regions:
            await env.send_at(region, env.cycle + 8)
            await ClockCycles(dut.clk, 2 * timing.TRIGGER_CHECK)
    await ClockCycles(dut.clk, timing.REJECT_LATENCY + ROUND_GAP)

    want = {}
    for carrier in range(4):
        want[f"INPUT_ERROR_COUNT[{carrier}]"] = CCE_BEATS * (carrier + 1)
        want[f"OVERRUN_COUNT[{carrier}]"] = carrier + 1
        want[f"REJECT_COUNT[{carrier}]"] = 3 + carrier
    return want


async def late_detection(env, rng, noise):
    """One known-candidate list on carrier 0 whose record the sink holds past its release."""
    dut = env.dut
    settings = Settings(deadline=0, sizes=[20, 0, 0, 0], rntis=rng.sample(range(1, 1 << 16), 8),
                        candidates=[Candidate(0, 0, 0b0001)], mode=MODE_KNOWN, base=0)
    region, _ = blocks_region(rng, noise, settings, [(0, (0, 0, 0, 0))], range(1))
    settings.deadline = env.deadline_for(settings)
    slot = await env.commit(0, settings)
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, 0, slot.count,
                          "late list")
    env.check(records[0].status == STATUS["DETECTED"], "the model does not detect the block")

    # Hold the sink from the trigger to past the release
    start = len(env.records)
    env.sink.pause = True
    await env.write_region(0, region)
    release = slot.cycle + settings.deadline
    await env.wait_until(release + 20)
    env.sink.pause = False

    # Check the record, now late
    await env.wait_records(start + 1, 200, "late record")
    env.compare(env.records[start:start + 1], [Expected(records[0], None, "late record")])
    env.check(env.records[start].accepted > release,
              f"record accepted on {env.records[start].accepted}, not after its release "
              f"{release}")
    return {"DETECT_COUNT": 1, "DECODE_COUNT": 1, "LATE_COUNT": 1}


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def counts_kept_over_soft_reset(dut):
    """Every counter raised, then a soft reset keeps all of them and rst_n clears them."""
    env = TopEnv(dut, seed=213)
    rng = random.Random(213)
    noise = np.random.default_rng(213)
    await env.reset()
    env.start_watchdog(400000, "counters over a soft reset")

    dut._log.info("input errors, overruns and rejections before the first slot start")
    want = await raise_before_slot(env)
    env.timebase.start()
    dut._log.info("a detected record held past its release")
    want.update(await late_detection(env, rng, noise))
    await ClockCycles(dut.clk, ROUND_GAP)
    want["RECORD_COUNT"] = len(env.records)
    before = await read_counters(env, "before the soft reset")
    wrong = {n: (v, want.get(n, 0)) for n, v in before.items() if v != want.get(n, 0)}
    env.check(not wrong, f"counters (seen, want) before the soft reset: {wrong}")

    dut._log.info("soft reset")
    await env.write_ok(CTRL, 1)
    for _ in range(64):
        if not await env.read_ok(CTRL) & 1:
            break
    env.check(not await env.read_ok(CTRL) & 1, "CTRL.SOFT_RESET still set")
    after = await read_counters(env, "after the soft reset")
    changed = {n: (before[n], v) for n, v in after.items() if v != before[n]}
    env.check(not changed, f"counters (before, after) changed by the soft reset: {changed}")

    dut._log.info("rst_n")
    await env.reset()
    cleared = await read_counters(env, "after rst_n")
    left = {n: v for n, v in cleared.items() if v}
    env.check(not left, f"counters not cleared by rst_n: {left}")
    env.assert_clean()

