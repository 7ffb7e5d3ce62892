"""Clock gates of the decoder core"""

import os
import random
import re

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import ReadOnly, RisingEdge

from test_tk_core import (DONE_SLACK, GATE_WAKE_LEAD, JOB_FIELDS, MODE_BCAST, MODE_BLIND,
                          MODE_KNOWN, find_code, make_attempt, message_length, noise_channel,
                          pack, report, setup)
from tkmodel.construction import SET_WORDS, construct

AGGREGATION = (1, 2, 4, 8, 16)
IDLE_CYCLES = 60

# The core gate may open in the done cycle to clear the result valid
DONE_GRACE = 1


def fill_schedule(attempt, last):
    """Per-cycle writes of a fill whose final cycle holds the last write of the given kind.

    last is "row" (channel rows end one cycle after the set image), "word" (set image ends
    last) or "both" (last row and last word in the same cycle).
    """
    words, rows = list(enumerate(attempt.words)), list(enumerate(attempt.rows))
    if last == "row":
        length = len(words) + 1
        row_from = length - len(rows)
        word_from = 0
    else:
        length = len(words)
        word_from = 0
        row_from = length - len(rows) if last == "both" else 0
    schedule = [{} for _ in range(length)]
    for index, word in words:
        schedule[word_from + index]["word"] = (index, word)
    for index, row in rows:
        schedule[row_from + index]["row"] = (index, row)
    return schedule


async def fill_and_start(bench, attempt, last, start_cycle=None):
    """Write a fill and offer the start in the cycle of its final write.

    With start_cycle, the fill is placed so that its final write falls in that cycle.
    Returns the problems seen on the way.
    """
    schedule = fill_schedule(attempt, last)
    bench.limit = 0
    if start_cycle is not None:
        first = start_cycle - len(schedule) + 1
        assert first > bench.cycle, f"{attempt.label}: fill would have to start in the past"
        while bench.cycle + 1 < first:
            await bench.step()
    for entry in schedule[:-1]:
        await bench.step(**entry)

    # Offer the start in the cycle of the last write
    assert bench.pending_armed and bench.cycle + 1 - bench.pending_rise >= GATE_WAKE_LEAD, (
        f"{attempt.label}: pending for fewer than {GATE_WAKE_LEAD} cycles at the start")
    bench.pending_start = attempt
    attempt.done_index = len(bench.done_seen)
    bench.limit = bench.cycle + attempt.job["predicted"] + 4 * DONE_SLACK + 200
    job = pack(JOB_FIELDS, attempt.job)
    planned = bench.cycle + 1
    await bench.step(start=1, job=job, **schedule[-1])
    problems = []
    if not bench.last_ready:
        problems.append(f"{attempt.label}: start not taken in cycle {planned}, the cycle of "
                        f"the last {last} write")
        while not bench.last_ready:
            await bench.step(start=1, job=job)
    await bench.step()
    attempt.fill_end = planned
    return problems


async def idle(bench, cycles):
    bench.limit = 0
    for _ in range(cycles):
        await bench.step()


async def quiet(bench, watch, cycles, what):
    """Idle with nothing pending or written, and no gate may clock after the done cycle."""
    await idle(bench, DONE_GRACE)
    watch.watch(lambda cycle, path, slot, kind: False, what)
    await idle(bench, cycles)
    return judge(bench, watch.stop(), what)


class GateWatch:
    """Every tk_clock_gate below the core, sampled just after each rising clock edge."""

    def __init__(self, bench):
        self.bench = bench
        self.gates = []
        self.inputs = {}
        self.find(bench.dut)
        self.active = False
        self.allowed = None
        self.pulses = {}
        self.noted = {}
        self.violations = []
        self.busy = set()
        assert self.gates, "no clock gate u_gate_* with clk_gated found below tk_core"
        shapes = {}
        for path, *_ in self.gates:
            shape = re.sub(r"\[\d+\]", "[*]", path)
            shapes[shape] = shapes.get(shape, 0) + 1
        for shape, count in sorted(shapes.items()):
            bench.dut._log.info("  %3d x %s", count, shape)
        bench.dut._log.info("%d clock gates below the core: %d channel, %d set, %d path",
                            len(self.gates), len(self.of_kind("chan")), len(self.of_kind("set")),
                            sum(1 for g in self.gates if g[2] is not None))
        cocotb.start_soon(self.sample())

    def find(self, handle):
        for child in handle:
            if isinstance(child, HierarchyArrayObject):
                for element in child:
                    self.find(element)
            elif isinstance(child, HierarchyObject):
                name = child._name
                if name.startswith("u_gate") and hasattr(child, "clk_gated"):
                    self.gates.append((child._path, child.clk_gated, self.slot(child._path),
                                       self.kind(name)))
                    self.inputs[child._path] = child.clk
                self.find(child)

    @staticmethod
    def slot(path):
        """Path slot of a gate, from the generate scope that holds the slot's state."""
        found = re.search(r"g_(?:path|state)\[(\d+)\]", path)
        return int(found.group(1)) if found else None

    @staticmethod
    def kind(name):
        for kind in ("chan", "set"):
            if name.startswith(f"u_gate_{kind}"):
                return kind
        return None

    def of_kind(self, kind):
        return [g for g in self.gates if g[3] == kind]

    async def sample(self):
        clk = self.bench.dut.clk
        while True:
            await RisingEdge(clk)
            if not self.active:
                continue
            await ReadOnly()
            cycle = self.bench.cycle
            if self.high(self.bench.dut.core_sched_busy):
                self.busy.add(cycle)
            open_paths = {slot for path, signal, slot, kind in self.gates
                          if path.endswith(".u_gate_path") and self.high(signal)}
            for path, signal, slot, kind in self.gates:
                if (slot is not None and not path.endswith(".u_gate_path")
                        and self.high(self.inputs[path]) and slot not in open_paths):
                    self.note(path, f"cycle {cycle}: {path} has a clock edge while the gate of "
                                    f"path {slot} is closed")
                raw = signal.value
                high = raw.is_resolvable and int(raw)
                if not raw.is_resolvable:
                    self.violations.append(f"cycle {cycle}: {path}.clk_gated is {raw}")
                if not high:
                    continue
                self.pulses[path] = self.pulses.get(path, 0) + 1
                if self.allowed is not None and not self.allowed(cycle, path, slot, kind):
                    self.note(path, f"cycle {cycle}: {path} clocks ({self.why})")

    def note(self, path, finding):
        """Keep the first few findings of each kind of gate."""
        shape = re.sub(r"\[\d+\]", "[*]", path)
        self.noted[shape] = self.noted.get(shape, 0) + 1
        if self.noted[shape] <= 5:
            self.violations.append(finding)

    @staticmethod
    def high(signal):
        raw = signal.value
        return raw.is_resolvable and int(raw) == 1

    def watch(self, allowed, why):
        self.allowed, self.why = allowed, why
        self.pulses = {}
        self.noted = {}
        self.active = True

    def stop(self):
        self.active = False
        problems = list(self.violations)
        self.violations.clear()
        return problems


class WriteLog:
    """Cycles in which the bench drives a channel row or a set word, with buffer and row."""

    def __init__(self, bench):
        self.rows, self.words = {}, {}
        self.select = 0
        step = bench.step

        async def logged(**values):
            cycle = bench.cycle + 1
            if "row" in values:
                self.rows[cycle] = (self.select, values["row"][0])
            if "word" in values:
                self.words[cycle] = self.select
            await step(**values)
            if bench.last_valid and bench.last_ready:
                self.select ^= 1

        bench.step = logged

    def row_written(self, cycle, path):
        """A channel group is clocked in the cycle of its row's write or in the one after.

        The cycle after is for a write that is registered in the core before it lands, and
        the row must land in the buffer that was selected when it was sent.
        """
        buffer = re.search(r"g_chan\[(\d+)\]", path)
        row = re.search(r"g_row\[(\d+)\]", path)
        group = (int(buffer.group(1)) if buffer else None, int(row.group(1)) if row else None)
        for sent in (cycle, cycle - 1):
            if sent in self.rows and all(g is None or g == w
                                         for g, w in zip(group, self.rows[sent])):
                return True
        return False

    def word_written(self, cycle, path):
        """A set group is clocked for a word sent to its slot in that cycle or the one before."""
        slot = re.search(r"g_slot\[(\d+)\]", path)
        return any(sent in self.words and (slot is None or int(slot.group(1)) == self.words[sent])
                   for sent in (cycle, cycle - 1))


def judge(bench, findings, what):
    """Problems of a gate check, which must find faults when every gate is held open."""
    if not bench.gates_open:
        return findings
    if not findings:
        return [f"{what}: no gate check fired with every gate held open"]
    bench.dut._log.info("%s: %d findings with every gate held open, as expected (first: %s)",
                        what, len(findings), findings[0])
    return []


def group_rule(writes, watch):
    """Channel and set groups clock only for their own writes, other gates freely.

    The CRC column banks are set groups whose read registers share their clock, so they
    also clock for the decoder's column reads while the core is busy.
    """
    def allowed(cycle, path, slot, kind):
        if kind == "chan":
            return writes.row_written(cycle, path)
        if kind == "set":
            return (writes.word_written(cycle, path)
                    or ("u_gate_set_column" in path and cycle in watch.busy))
        return True
    return allowed


def cg3_attempt(rng, label, e, list_log, last, stale):
    """An attempt at a moderate SNR whose last set word differs from the slot's stale one.

    A last word or row that lands in the wrong slot or buffer then changes the outcome.
    """
    for _ in range(40):
        size = rng.randint(12, min(140, e - 24))
        attempt = make_attempt(rng, label, size, e, list_log=list_log, snr_db=2.0,
                               early_term=rng.getrandbits(1))
        if last == "row" or stale is None or attempt.words[-1] != stale[-1]:
            return attempt, True
    return attempt, False


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def last_write_at_start(dut):
    """Starts in the cycle of the last channel row and of the last set word, AL 1 to 16."""
    rng = random.Random(1301)
    bench = await setup(dut)
    writes = WriteLog(bench)
    watch = GateWatch(bench)
    problems = []
    slots = [None, None]
    count = 0
    for al in AGGREGATION:
        e = 108 * al
        lasts = ["row", "word", "row", "both"]
        attempts = []
        for index, (last, list_log) in enumerate(zip(lasts, (rng.randrange(4), 3, 0, 2))):
            select = (count + index) % 2
            attempt, differs = cg3_attempt(rng, f"AL {al} last {last}", e, list_log, last,
                                           slots[select])
            if not differs:
                dut._log.info("%s: set word 61 is the same in both slots, so only the set "
                              "gates show where it lands", attempt.label)
            slots[select] = attempt.words
            attempts.append(attempt)
        dut._log.info("AL %d: E = %d, N = %d, K = %s", al, e, attempts[0].codeset.N,
                      [a.codeset.K for a in attempts])

        # First attempt on an idle core, then back to back from the cycle after each done
        problems += await quiet(bench, watch, IDLE_CYCLES, f"idle before AL {al}")
        watch.watch(group_rule(writes, watch), f"fills of AL {al}")
        problems += await fill_and_start(bench, attempts[0], lasts[0])
        for previous, attempt, last in zip(attempts, attempts[1:3], lasts[1:3]):
            ready = previous.start_cycle + previous.expect["cycles"] + 1
            problems += await fill_and_start(bench, attempt, last, start_cycle=ready)
            problems += await bench.wait_done(previous)
        problems += await bench.wait_done(attempts[2])
        problems += judge(bench, watch.stop(), f"fills of AL {al}")

        # Idle again, last row and word together
        problems += await quiet(bench, watch, IDLE_CYCLES, f"idle after the AL {al} attempts")
        watch.watch(group_rule(writes, watch), f"last fill of AL {al}")
        problems += await fill_and_start(bench, attempts[3], lasts[3])
        problems += await bench.wait_done(attempts[3])
        problems += judge(bench, watch.stop(), f"last fill of AL {al}")
        count += len(attempts)
    report(dut, problems, count)


def pruned_attempt(rng, label, list_log):
    """An attempt with early termination on that loses every path midway."""
    for _ in range(200):
        payload_size, e = find_code(rng, 512, False, [432, 864])
        k = message_length(payload_size, False)
        channel = noise_channel(rng, construct(k, e), rng.choice([8, 31]))
        attempt = make_attempt(rng, label, payload_size, e, list_log=list_log, early_term=1,
                               rnti_mask=rng.randrange(1, 256), channel=channel)
        if attempt.pruned_at is not None and not attempt.expect["found"]:
            return attempt
    raise AssertionError(f"{label}: the model prunes no path in 200 noise blocks")


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def detection_after_pruned(dut):
    """A detection started right after an attempt that lost every path."""
    rng = random.Random(1402)
    bench = await setup(dut)
    problems = []
    count = 0
    for index, (list_log, last) in enumerate([(3, "word"), (2, "row"), (1, "both"), (0, "word"),
                                              (3, "row"), (3, "both")]):
        first = pruned_attempt(rng, f"pruned {index}", list_log)
        mask = 1 << rng.randrange(1, 8)
        second = make_attempt(rng, f"detection {index}", rng.randint(12, 140),
                              rng.choice([216, 432, 864]), list_log=rng.randrange(4),
                              early_term=1,
                              rnti_mask=mask | rng.randrange(256) & ~first.job["rnti_mask"])
        assert second.expect["found"], f"{second.label}: the model finds nothing"
        dut._log.info("pruned after %d of %d operations at L = %d, then a detection at RNTI "
                      "%d with mask %02x", first.pruned_at, first.expect["operations"],
                      1 << list_log, second.expect["rnti_index"], second.job["rnti_mask"])

        await idle(bench, IDLE_CYCLES)
        problems += await fill_and_start(bench, first, "both")
        ready = first.start_cycle + first.expect["cycles"] + 1
        problems += await fill_and_start(bench, second, last, start_cycle=ready)
        problems += await bench.wait_done(first)
        problems += await bench.wait_done(second)
        count += 2
    report(dut, problems, count)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def idle_core_gates(dut):
    """An idle core with nothing pending clocks only the channel and set groups it writes."""
    rng = random.Random(1503)
    bench = await setup(dut)
    writes = WriteLog(bench)
    watch = GateWatch(bench)
    problems = []

    def idle_rule(cycle, path, slot, kind):
        return ((kind == "chan" and writes.row_written(cycle, path))
                or (kind == "set" and writes.word_written(cycle, path)))

    # Idle after reset
    watch.watch(idle_rule, "idle after reset")
    await idle(bench, IDLE_CYCLES)
    problems += judge(bench, watch.stop(), "idle after reset")

    # Idle after an L = 8 decode, whose job registers still name eight paths
    wide = make_attempt(rng, "L = 8", 100, 864, list_log=3, rnti_mask=0xFF)
    problems += await fill_and_start(bench, wide, "word")
    problems += await bench.wait_done(wide)
    idle_from = wide.done_cycle + DONE_GRACE
    await idle(bench, DONE_GRACE)
    watch.watch(idle_rule, f"idle after the done of cycle {wide.done_cycle}")
    await idle(bench, IDLE_CYCLES)
    problems += judge(bench, watch.stop(), "idle after an L = 8 decode")
    dut._log.info("idle watched from cycle %d to %d", idle_from, bench.cycle)

    # Writes with nothing pending open only their groups
    narrow = make_attempt(rng, "written while idle", 40, 216, list_log=1)
    watch.watch(idle_rule, "fill with nothing pending")
    for entry in fill_schedule(narrow, "word"):
        bench.pending_armed = False
        await bench.step(**entry)
    problems += judge(bench, watch.stop(), "fill with nothing pending")
    opened = {kind: sum(count for path, count in watch.pulses.items()
                        if any(g[0] == path and g[3] == kind for g in watch.gates))
              for kind in ("chan", "set")}
    dut._log.info("write groups clocked %d channel and %d set gate cycles in the fill",
                  opened["chan"], opened["set"])
    if not opened["chan"] or not opened["set"]:
        problems.append(f"fill with nothing pending: no pulse of the "
                        f"{'channel' if not opened['chan'] else 'set'} gates while written")

    # Raise pending for the wake lead, then decode what was written
    bench.pending_armed = True
    bench.pending_rise = bench.cycle + 1
    await idle(bench, GATE_WAKE_LEAD)
    bench.pending_start = narrow
    narrow.done_index = len(bench.done_seen)
    bench.limit = bench.cycle + narrow.job["predicted"] + 4 * DONE_SLACK + 200
    while True:
        await bench.step(start=1, job=pack(JOB_FIELDS, narrow.job))
        if bench.last_ready:
            break
    await bench.step()
    problems += await bench.wait_done(narrow)
    report(dut, problems, 2)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def narrow_after_wide(dut):
    """After an L = 8 decode, an L = 2 decode keeps the gates of paths 2 to 7 closed."""
    rng = random.Random(1604)
    bench = await setup(dut)
    watch = GateWatch(bench)
    per_slot = [sum(1 for g in watch.gates if g[2] == slot) for slot in range(8)]
    if len(set(per_slot)) != 1 or not per_slot[0]:
        report(dut, [f"gates per path slot {per_slot}, want the same number for slots 0 to 7"],
               0)
    dut._log.info("%d gates per path slot", per_slot[0])
    problems = []
    count = 0
    for index, back_to_back in enumerate((True, False, True)):
        wide = make_attempt(rng, f"wide {index}", rng.randint(60, 140), 864, list_log=3,
                            rnti_mask=0xFF, snr_db=1.0)
        narrow = make_attempt(rng, f"narrow {index}", rng.randint(12, 140),
                              rng.choice([216, 432]), list_log=1, snr_db=[None, 0.0, 2.0][index],
                              early_term=index % 2)

        await idle(bench, IDLE_CYCLES)
        problems += await fill_and_start(bench, wide, "row")
        watch.watch(None, "L = 8 decode")
        if back_to_back:
            ready = wide.start_cycle + wide.expect["cycles"] + 1
            problems += await fill_and_start(bench, narrow, "word", start_cycle=ready)
            problems += await bench.wait_done(wide)
        else:
            problems += await bench.wait_done(wide)
            await idle(bench, IDLE_CYCLES // 2)
            problems += await fill_and_start(bench, narrow, "word")

        problems += watch.stop()
        used = sorted({g[2] for g in watch.gates if g[2] is not None and watch.pulses.get(g[0])})
        if used != list(range(8)):
            problems.append(f"wide {index}: gates of path slots {used} clocked in an L = 8 decode")

        # Watch every gate of paths 2 to 7 from the cycle after the handshake to done
        start = narrow.start_cycle
        watch.watch(lambda cycle, path, slot, kind: slot is None or slot < 2 or cycle <= start,
                    f"L = 2 decode started in cycle {start}")
        problems += await bench.wait_done(narrow)
        findings = watch.stop()
        used = sorted({g[2] for g in watch.gates if g[2] is not None and watch.pulses.get(g[0])})
        dut._log.info("narrow %d: gates of path slots %s clocked in the decode", index, used)
        if used != [0, 1]:
            findings.append(f"narrow {index}: gates of path slots {used} clocked in an L = 2 "
                            f"decode")
        problems += judge(bench, findings, f"narrow {index}")
        count += 2
    report(dut, problems, count)


STRESS_SEED = 2718
CODE_LENGTHS = (32, 64, 128, 256, 512)
CHANNELS = ("clean", "snr", "noise", "wrong rnti", "empty mask")
WAIT_LIMIT = 2000
CHANNEL_ROWS = 32


def stress_attempt(rng, label):
    """A random code, list size, early termination and channel, with the model's outcome."""
    target = rng.choice(CODE_LENGTHS)
    bcast = target == 32 or rng.random() < 0.15
    mode = MODE_BCAST if bcast else rng.choice([MODE_BLIND, MODE_BLIND, MODE_KNOWN])
    payload_size, e = find_code(rng, target, bcast)
    channel = rng.choices(CHANNELS, [3, 3, 2, 1, 0.5])[0]
    keys = dict(bcast=bcast, mode=mode, list_log=rng.randrange(4),
                early_term=rng.getrandbits(1))
    if channel == "snr":
        keys["snr_db"] = rng.choice([0.0, 1.0, 2.0, 3.0])
    elif channel == "noise":
        code = construct(message_length(payload_size, bcast), e, bcast=bcast)
        keys["channel"] = noise_channel(rng, code, rng.choice([4, 12, 31]))
    elif channel == "wrong rnti":
        keys["wrong_rnti"] = True
    elif channel == "empty mask":
        keys["rnti_mask"] = 0
    return make_attempt(rng, f"{label} {channel} et={keys['early_term']}", payload_size, e,
                        **keys)


def draw_gap(rng):
    """Cycles from the first possible start to the offered one, mostly none."""
    kind = rng.random()
    if kind < 0.4:
        return 0
    if kind < 0.55:
        return rng.randint(1, 4)
    if kind < 0.7:
        return rng.randint(GATE_WAKE_LEAD - 2, GATE_WAKE_LEAD + 1)
    if kind < 0.9:
        return rng.randint(5, 80)
    return rng.randint(100, 300)


class StressChoice:
    """The random stimulus of one attempt, drawn before the run."""

    def __init__(self, rng):
        self.gap = draw_gap(rng)
        self.lead = rng.choice(["min", "min", "early"])
        self.early = rng.choice(["first write", "earliest", "random"])
        self.fill = rng.choice(["at start", "at start", "asap", "between"])
        self.last = rng.choice(["row", "word", "both"])
        self.holes = rng.choice([0, 0, 0, rng.randint(1, 40)])
        self.flush = rng.choices([None, "idle", "abandoned"], [6, 1, 1])[0]
        self.flush_delay = rng.choice([0, 0, rng.randint(1, 50)])
        self.abandon_length = rng.randint(1, 63)
        self.abandon_pending = rng.getrandbits(1)
        self.rng = random.Random(rng.getrandbits(32))

    def describe(self):
        lead = "19" if self.lead == "min" else f"early ({self.early})"
        fill = f"{self.fill}, last {self.last}" + (f", {self.holes} holes" if self.holes else "")
        flush = "none"
        if self.flush == "idle":
            flush = f"{self.flush_delay} cycles after done"
        elif self.flush:
            flush = (f"{self.flush_delay} cycles after done over an abandoned fill"
                     + (" with pending" if self.abandon_pending else ""))
        return f"gap {self.gap}, lead {lead}, fill {fill}, flush {flush}"


def decoy_write(rng, offset):
    """A set word and a channel row that a flush leaves behind, for the refill to replace."""
    lanes = [rng.randint(-127, 127) & 0xFF for _ in range(16)]
    return dict(word=(offset % SET_WORDS, rng.getrandbits(64)),
                row=(offset % CHANNEL_ROWS, sum(v << (8 * i) for i, v in enumerate(lanes))))


class StressPlan:
    """Inputs of one attempt by cycle, from the cycle after the previous start handshake.

    free_from is the first cycle that may carry a write of this attempt, pending_from the
    first in which its pending flag may be high, and ready_from the first in which the core
    is idle by the model.
    """

    def __init__(self, choice, attempt, free_from, pending_from, ready_from):
        rng = choice.rng
        self.entries, self.pending = {}, set()
        self.ready_from = ready_from
        self.flush = None

        # Flush between attempts, over part of a fill that is then given up
        if choice.flush:
            self.flush = max(free_from, ready_from) + choice.flush_delay
            room = self.flush - free_from
            length = min(choice.abandon_length, room)
            if choice.flush == "abandoned" and length:
                first = self.flush - length - rng.randint(0, room - length)
                for offset in range(length):
                    self.entries[first + offset] = decoy_write(rng, offset)
                if choice.abandon_pending:
                    self.pending.update(range(first + 1, self.flush + 1))
            self.entries[self.flush] = dict(flush=1)
            free_from = ready_from = self.flush + 1
            pending_from = self.flush + 2

        # Place the fill, the start and the final write
        schedule = fill_schedule(attempt, choice.last)
        for _ in range(choice.holes):
            schedule.insert(rng.randrange(1, len(schedule)), {})
        earliest = free_from + len(schedule) - 1
        self.start = max(ready_from, earliest) + choice.gap
        if choice.fill == "at start":
            end = self.start
        elif choice.fill == "asap":
            end = earliest
        else:
            end = rng.randint(earliest, self.start)
        self.fill_from = end - len(schedule) + 1
        for offset, entry in enumerate(schedule):
            self.entries[self.fill_from + offset] = dict(entry)
        self.entries.setdefault(self.start, {})["start"] = 1

        # Raise pending exactly GATE_WAKE_LEAD cycles ahead, or earlier
        latest = self.start - GATE_WAKE_LEAD
        if choice.lead == "min":
            self.rise = latest
        elif choice.early == "first write":
            self.rise = min(max(self.fill_from + 1, pending_from), latest - 1)
        elif choice.early == "earliest":
            self.rise = pending_from
        else:
            self.rise = rng.randint(pending_from, latest - 1)
        assert pending_from <= self.rise <= latest, (
            f"{attempt.label}: pending rise {self.rise} outside {pending_from}..{latest}")
        self.pending.update(range(self.rise, self.start + 1))


async def idle_until(bench, condition, what):
    for _ in range(WAIT_LIMIT):
        if condition():
            return
        await bench.step()
    raise AssertionError(f"{what}: not seen within {WAIT_LIMIT} cycles")


async def run_stress_plan(bench, plan, attempt, previous):
    """Drive one plan up to the start handshake and return the problems seen."""
    problems = []
    for planned in range(bench.cycle + 1, plan.start + 1):
        entry = dict(plan.entries.get(planned, {}))
        bench.pending_armed = planned in plan.pending

        # Flush only once the previous decode is done, however late it is
        if entry.get("flush") and previous is not None:
            await idle_until(bench, lambda: len(bench.done_seen) > previous.done_index,
                             f"{previous.label}: done before the flush")
        if not entry.get("start"):
            await bench.step(**entry)
            continue

        # Offer the start, which the model's idle core takes at once
        bench.pending_start = attempt
        entry["job"] = pack(JOB_FIELDS, attempt.job)
        await bench.step(**entry)
        offered = bench.cycle
        for _ in range(WAIT_LIMIT):
            if bench.last_ready:
                break
            await bench.step(start=1, job=entry["job"])
        else:
            raise AssertionError(f"{attempt.label}: start offered from cycle {offered} "
                                 f"never taken")
        if bench.cycle != offered:
            problems.append(f"start offered in cycle {offered}, idle by the model from cycle "
                            f"{plan.ready_from}, taken in cycle {bench.cycle}")
    attempt.done_index = len(bench.done_seen)
    return [f"{attempt.label}: {p}" for p in problems]


def check_done(bench, attempt):
    if attempt.done_index >= len(bench.done_seen):
        return [f"{attempt.label}: no done before the next start was taken"]
    cycle, _, result = bench.done_seen[attempt.done_index]
    attempt.done_cycle = cycle
    return bench.check(attempt, cycle, result)


def stress_coverage(records):
    """Stimulus cases that the run must have reached, with those it missed."""
    want = {f"L = {1 << log}" for log in range(4)} | {f"N = {n}" for n in CODE_LENGTHS}
    want |= {"early termination on", "early termination off", "gap 0", "lead 19",
             "early lead", "pending high in the previous done cycle",
             "lead 19 rising before the previous done", "flush", "flush over pending",
             "last write at start", "all paths lost"}
    seen = set()
    for attempt, plan, previous_done in records:
        seen.add(f"L = {1 << attempt.job['list_log']}")
        seen.add(f"N = {attempt.codeset.N}")
        seen.add(f"early termination {'on' if attempt.job['early_term'] else 'off'}")
        if attempt.pruned_at is not None:
            seen.add("all paths lost")
        if plan.start == plan.ready_from and previous_done is not None:
            seen.add("gap 0")
        lead = plan.start - plan.rise
        seen.add("lead 19" if lead == GATE_WAKE_LEAD else "early lead")
        if previous_done is not None and previous_done in plan.pending:
            seen.add("pending high in the previous done cycle")
            if lead == GATE_WAKE_LEAD and plan.flush is None:
                seen.add("lead 19 rising before the previous done")
        if plan.flush is not None:
            seen.add("flush")
            if plan.flush in plan.pending:
                seen.add("flush over pending")
        if plan.start in plan.entries and len(plan.entries[plan.start]) > 1:
            seen.add("last write at start")
    return seen, want - seen


# Registered only when asked for, so that the core_gating entries keep their own tests
if os.environ.get("TK_CORE_STRESS"):
    @cocotb.test(timeout_time=100, timeout_unit="ms")
    async def random_stress(dut):
        """Random attempts back to back with random gaps, flushes and pending leads."""
        count = int(os.environ["TK_CORE_STRESS"])
        seed = int(os.environ.get("TK_CORE_STRESS_SEED", STRESS_SEED))
        rng = random.Random(seed)
        dut._log.info("%d attempts from seed %d", count, seed)
        bench = await setup(dut)
        bench.limit = 0
        attempts = [stress_attempt(rng, f"stress {index}") for index in range(count)]
        choices = [StressChoice(rng) for _ in range(count)]
        problems, records = [], []
        previous = None
        for index, (attempt, choice) in enumerate(zip(attempts, choices)):
            # Plan from the previous start handshake, which is the current cycle
            if previous is None:
                free_from = ready_from = pending_from = bench.cycle + 1
                previous_done = None
            else:
                free_from, pending_from = bench.cycle + 1, bench.cycle + 2
                previous_done = bench.cycle + previous.expect["cycles"]
                ready_from = previous_done + 1
            plan = StressPlan(choice, attempt, free_from, pending_from, ready_from)
            attempt.label += f" ({choice.describe()}, pending {plan.start - plan.rise} cycles)"
            records.append((attempt, plan, previous_done))
            dut._log.info("%s: start planned in cycle %d, pending from %d, fill from %d%s",
                          attempt.label, plan.start, plan.rise, plan.fill_from,
                          f", flush in {plan.flush}" if plan.flush is not None else "")

            # Run it, then judge the previous attempt, whose done has passed
            problems += await run_stress_plan(bench, plan, attempt, previous)
            if previous is not None:
                problems += check_done(bench, previous)
            previous = attempt
            if (index + 1) % 10 == 0:
                dut._log.info("stress: %d of %d attempts started, %d problems", index + 1,
                              count, len(problems))

        # Judge the last attempt after an idle stretch
        bench.pending_armed = False
        await idle_until(bench, lambda: len(bench.done_seen) > previous.done_index,
                         f"{previous.label}: done")
        problems += check_done(bench, previous)
        for _ in range(IDLE_CYCLES):
            await bench.step()
        problems += [f"after the last attempt: {error}" for error in bench.errors]
        bench.errors.clear()

        seen, missed = stress_coverage(records)
        dut._log.info("stress reached: %s", ", ".join(sorted(seen)))
        if missed:
            problems.append(f"seed {seed}: the stimulus never reached {sorted(missed)}")
        report(dut, problems, count)
