"""Clock gates of the decoder core"""

import random
import re

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import ReadOnly, RisingEdge

from test_tk_core import (DONE_SLACK, GATE_WAKE_LEAD, JOB_FIELDS, find_code, make_attempt,
                          message_length, noise_channel, pack, report, setup)
from tkmodel.construction import construct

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
