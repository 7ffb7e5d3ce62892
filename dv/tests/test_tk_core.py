"""tk_core against the reference model"""

import inspect
import os
import pathlib
import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from list_cases import RNTI_INDEX, RNTIS, SATURATED_CASES, WINNER_CASES
from tkmodel.construction import SET_WORDS, construct
from tkmodel.encoder import bpsk_llrs, build_dci
from tkmodel.rrec import rate_recover
from tkmodel.scl import scl_decode

CLOCK_NS = 10
MODE_BLIND, MODE_KNOWN, MODE_BCAST = 0, 1, 2
ROWS_LANES = 16
DONE_SLACK = 64
TURNAROUND = 4
ATTEMPT_BUDGET = 1200
SET_ADDR_BITS = 6
GATE_WAKE_LEAD = 19
TRACE = "res_trace.txt"

# Packed layouts, most significant field first
JOB_FIELDS = [("carrier", 2), ("attempt", 6), ("mode", 2), ("list_log", 2), ("early_term", 1),
              ("rnti_mask", 8), ("rnti", 128), ("predicted", 14)]
RESULT_FIELDS = [("carrier", 2), ("attempt", 6), ("found", 1), ("rnti_index", 3),
                 ("metric", 16), ("measured", 14), ("bits", 164)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def gates_forced_open():
    """True when the run asks for every clock gate held open (TK_GATES=open)."""
    setting = os.environ.get("TK_GATES", "working")
    assert setting in ("working", "open"), f"TK_GATES={setting}, want working or open"
    return setting == "open"


def as_bits(seq):
    return [int(b) for b in np.asarray(seq).ravel()]


class Attempt:
    """One decode: its set, channel row words, job and the model's outcome."""

    def __init__(self, label, codeset, channel, job, expect):
        self.label, self.codeset, self.job, self.expect = label, codeset, job, expect
        self.words = [int(w) for w in codeset.set_image()]
        assert len(self.words) == SET_WORDS == 62, f"{label}: set image has {len(self.words)} words"
        channel = [int(v) for v in np.asarray(channel).ravel()]
        assert len(channel) == codeset.N
        self.rows = []
        for row in range(codeset.N // ROWS_LANES):
            word = 0
            for lane in range(ROWS_LANES):
                word |= (channel[ROWS_LANES * row + lane] & 0xFF) << (8 * lane)
            self.rows.append(word)
        self.start_cycle = None
        self.aborted = False
        self.features = node_features(codeset)
        self.pruned_at = expect.get("pruned_at")


def node_features(codeset):
    """Node cases of the walk: CRC-only REP and Rate-1 nodes, CRC leaves, mixed splits."""
    features = set()
    for op in codeset.ops():
        if op.op in ("REP", "RATE1", "SPC", "RATE0"):
            features.add(op.op + (" crc" if op.crc else ""))
        if op.op == "LEAF_INFO":
            features.add("crc leaf" if op.crc else "payload leaf")
        if op.op == "F" and op.stage <= 5:
            size = 1 << op.stage
            info = ~codeset.frozen[op.leaf:op.leaf + size]
            crc = codeset.crc_leaf[op.leaf:op.leaf + size]
            if crc.any() and (info & ~crc).any():
                features.add("mixed split")
    return features


def message_length(payload_size, bcast):
    return payload_size + 24 if bcast else max(payload_size, 12) + 24


def result_problems(expect, job, result, elapsed):
    """Differences of a core result, done elapsed cycles after its start, from the model."""
    problems = []
    if elapsed != expect["cycles"]:
        problems.append(f"done {elapsed} cycles after start, model C = {expect['cycles']}")
    if result["measured"] != expect["cycles"]:
        problems.append(f"measured {result['measured']}, model C = {expect['cycles']}")
    for name in ("carrier", "attempt"):
        if result[name] != job[name]:
            problems.append(f"{name} {result[name]}, job gave {job[name]}")
    if result["found"] != expect["found"]:
        problems.append(f"found {result['found']}, model {expect['found']}")
    elif expect["found"]:
        if result["rnti_index"] != expect["rnti_index"]:
            problems.append(f"rnti_index {result['rnti_index']}, model {expect['rnti_index']}")
        if result["metric"] != expect["metric"]:
            problems.append(f"metric {result['metric']}, model {expect['metric']}")
        bits = [result["bits"] >> i & 1 for i in range(len(expect["bits"]))]
        wrong = [i for i, (a, b) in enumerate(zip(bits, expect["bits"])) if a != b]
        if wrong:
            problems.append(f"{len(wrong)} message bits differ, first c_{wrong[0]}")
    return problems


def make_attempt(rng, label, payload_size, e, *, bcast=False, list_log=3, mode=None,
                 early_term=0, snr_db=None, scale=4.0, wrong_rnti=False, rnti_mask=None,
                 carrier=None, attempt=None, channel=None, rntis=None):
    """Build a block, or take a given channel, and ask the model for the outcome."""
    if mode is None:
        mode = MODE_BCAST if bcast else MODE_BLIND
    k = message_length(payload_size, bcast)
    codeset = construct(k, e, bcast=bcast)
    if rntis is None:
        rntis = rng.sample(range(1 << 16), 8)
    if rnti_mask is None:
        rnti_mask = rng.randrange(1, 256)
        if mode == MODE_KNOWN:
            rnti_mask = 1 << rng.randrange(8)
    chosen = [r for r in range(8) if rnti_mask >> r & 1]
    if wrong_rnti:
        tx_rnti = rng.randrange(1 << 16)
        while tx_rnti in [rntis[r] for r in chosen]:
            tx_rnti = rng.randrange(1 << 16)
    elif chosen:
        tx_rnti = rntis[rng.choice(chosen)]
    else:
        # An empty mask fails at its first masked CRC bit whatever was sent
        tx_rnti = rntis[rng.randrange(8)]
    payload = [rng.getrandbits(1) for _ in range(payload_size)]

    if channel is None:
        _, e_bits = build_dci(payload, 0 if bcast else tx_rnti, e, bcast=bcast)
        noise = np.random.default_rng(rng.getrandbits(32))
        llrs = bpsk_llrs(e_bits, 100.0 if snr_db is None else snr_db, noise, scale)
        channel = rate_recover(llrs, codeset)

    # Note where the last path dies, for the early-termination cases
    events = []
    trace = lambda op, stage, first, info, live, metric: events.append(bool(live.any()))
    result = scl_decode(channel, codeset, list_log, mode, rnti_mask, rntis, trace=trace)
    cycles = codeset.cycles(list_log)
    job = dict(carrier=rng.randrange(4) if carrier is None else carrier,
               attempt=rng.randrange(48) if attempt is None else attempt,
               mode=mode, list_log=list_log, early_term=early_term, rnti_mask=rnti_mask,
               rnti=sum(v << (16 * r) for r, v in enumerate(rntis)),
               predicted=cycles)
    expect = dict(found=int(bool(result.found)), rnti_index=int(result.rnti_index),
                  metric=int(result.metric), bits=as_bits(result.bits)[:k], cycles=cycles,
                  pruned_at=events.index(False) if False in events else None,
                  operations=len(events))
    assert result.cycles == cycles and codeset.header() >> 34 & 0x3FFF == codeset.cycles(3), (
        f"{label}: model disagrees with itself on the decode length")
    return Attempt(f"{label} N={codeset.N} K={k} E={e} L={1 << list_log} mode={mode}",
                   codeset, channel, job, expect)


class CoreBench:
    """Cycle-stepped driver and monitor, everything sampled on the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.limit = 0
        self.running = None
        self.done_seen = []
        self.errors = []
        self.last_valid = 0
        self.last_ready = 0
        self.idle_since = None
        self.test_name = None
        build = os.environ.get("TK_BUILD_DIR")
        self.trace = pathlib.Path(build) / TRACE if build else None
        self.pending_armed = False
        self.pending_rise = None
        self.pending = 0
        self.gates_open = gates_forced_open()
        self.has_pending = hasattr(dut, "sched_core_pending")
        self.has_gate_test = hasattr(dut, "regs_core_gate_test")
        if self.gates_open:
            assert self.has_gate_test, "gates forced open, but tk_core has no regs_core_gate_test"
        for port, there in (("sched_core_pending", self.has_pending),
                            ("regs_core_gate_test", self.has_gate_test)):
            if not there:
                dut._log.warning("tk_core has no %s, left undriven", port)
        dut._log.info("clock gates %s", "forced open" if self.gates_open else "working")
        for name, width in (("sched_core_job", JOB_FIELDS), ("core_out_result", RESULT_FIELDS)):
            size = sum(w for _, w in width)
            assert len(getattr(dut, name)) == size, (
                f"{name} is {len(getattr(dut, name))} bits, tk_pkg gives {size}")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.drive({})
        dut.rst_n.value = 0

    def drive(self, values):
        dut = self.dut
        dut.flush.value = values.get("flush", 0)
        dut.sched_core_start_valid.value = values.get("start", 0)
        dut.sched_core_job.value = values.get("job", 0)
        row = values.get("row")
        dut.rrec_core_wr_valid.value = row is not None
        dut.rrec_core_wr_row.value = row[0] if row else 0
        dut.rrec_core_wr_data.value = row[1] if row else 0
        word = values.get("word")
        dut.fset_core_wr_valid.value = word is not None
        dut.fset_core_wr_addr.value = word[0] if word else 0
        dut.fset_core_wr_data.value = word[1] if word else 0
        if self.has_pending:
            dut.sched_core_pending.value = self.pending
        if self.has_gate_test:
            dut.regs_core_gate_test.value = int(self.gates_open)

    def track_pending(self, values):
        """Raise the pending flag after an attempt's first write, drop it after the handshake."""
        if values.get("flush") or not int(self.dut.rst_n.value):
            self.pending_armed = False
        elif self.last_valid and self.last_ready:
            # A write in the handshake cycle still belongs to the attempt being started
            self.pending_armed = False
        elif ("row" in values or "word" in values) and not self.pending_armed:
            self.arm_pending()

    def arm_pending(self):
        """Raise the pending flag from the next cycle on."""
        self.pending_armed = True
        self.pending_rise = self.cycle + 1

    async def wake(self):
        """Hold the start until the pending flag has been high for GATE_WAKE_LEAD cycles."""
        if not self.pending_armed:
            self.arm_pending()
        while self.cycle + 1 - self.pending_rise < GATE_WAKE_LEAD:
            await self.step()

    def value(self, signal, name):
        raw = signal.value
        if not raw.is_resolvable:
            self.errors.append(f"cycle {self.cycle}: {name} is {raw}")
            return 0
        return int(raw)

    async def step(self, **values):
        """Advance one cycle, check the outputs, then drive this cycle's inputs."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.limit and self.cycle > self.limit:
            raise AssertionError(f"watchdog: cycle {self.cycle} passed the limit {self.limit}")
        if int(self.dut.rst_n.value):
            self.monitor()
        self.pending = int(self.pending_armed)
        self.drive(values)
        self.last_valid = values.get("start", 0)
        self.last_ready = (self.value(self.dut.core_sched_start_ready, "ready")
                           if int(self.dut.rst_n.value) else 0)
        self.track_pending(values)

    def monitor(self):
        dut = self.dut
        if self.last_valid and self.last_ready:
            attempt = self.pending_start
            attempt.start_cycle = self.cycle - 1
            self.running = attempt
            self.idle_since = None
        done = self.value(dut.core_out_done_valid, "core_out_done_valid")
        busy = self.value(dut.core_sched_busy, "core_sched_busy")
        ready = self.value(dut.core_sched_start_ready, "core_sched_start_ready")
        run = self.running
        if done:
            result = unpack(RESULT_FIELDS, self.value(dut.core_out_result, "core_out_result"))
            self.done_seen.append((self.cycle, run, result))
            if run is None or run.aborted:
                self.errors.append(f"cycle {self.cycle}: done with no attempt running")
            self.running = None
            self.idle_since = self.cycle
            return
        if run is not None and not run.aborted:
            elapsed = self.cycle - run.start_cycle
            if elapsed > 0 and (not busy or ready):
                self.errors.append(f"{run.label}: {elapsed} cycles after start busy={busy} "
                                   f"ready={ready}")
                run.aborted = True
            if elapsed > run.job["predicted"] + DONE_SLACK:
                raise AssertionError(f"{run.label}: no done {elapsed} cycles after start "
                                     f"(predicted {run.job['predicted']})")
        elif self.idle_since is not None and self.cycle > self.idle_since and (busy or not ready):
            self.errors.append(f"cycle {self.cycle}: idle core shows busy={busy} ready={ready}")
            self.idle_since = None

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.running = None
        self.pending_armed = False
        for _ in range(cycles):
            await self.step()
        self.dut.rst_n.value = 1
        await self.step()
        self.idle_since = self.cycle

    def fill_cycles(self, attempt):
        """Per-cycle writes of one attempt's set and rows, both ports at once."""
        writes = []
        for i in range(max(len(attempt.words), len(attempt.rows))):
            entry = {}
            if i < len(attempt.words):
                entry["word"] = (i, attempt.words[i])
            if i < len(attempt.rows):
                entry["row"] = (i, attempt.rows[i])
            writes.append(entry)
        return writes

    async def fill(self, attempt):
        for entry in self.fill_cycles(attempt):
            await self.step(**entry)

    def expect_start(self, attempt):
        """Take the next start handshake as attempt's, with the watchdog set for its decode."""
        self.pending_start = attempt
        attempt.done_index = len(self.done_seen)
        self.limit = self.cycle + attempt.job["predicted"] + 4 * DONE_SLACK + 200

    async def start(self, attempt, writes=()):
        """Offer the start until it is taken, writing the next fill after it."""
        self.expect_start(attempt)
        attempt.offered = self.cycle + 1
        job = pack(JOB_FIELDS, attempt.job)
        await self.wake()
        while True:
            await self.step(start=1, job=job)
            if self.last_ready:
                break
        # Step once past the handshake, so the start is seen even with no fill to write
        writes = list(writes)
        await self.step(**(writes.pop(0) if writes else {}))
        if attempt.start_cycle is None:
            raise AssertionError(f"{attempt.label}: start not taken with ready high")
        while writes:
            await self.step(**writes.pop(0))
        attempt.fill_end = self.cycle

    async def wait_done(self, attempt):
        self.limit = self.cycle + attempt.expect["cycles"] + 2 * DONE_SLACK
        while len(self.done_seen) <= attempt.done_index:
            await self.step()
        cycle, run, result = self.done_seen[attempt.done_index]
        attempt.done_cycle = cycle
        return self.check(attempt, cycle, result)

    def log_result(self, attempt, cycle, result):
        """Append the outcome with its cycles to the run's trace, which a gates-open run repeats."""
        if self.trace is None:
            return
        fields = " ".join(f"{name}={result[name]:x}" for name, _ in RESULT_FIELDS)
        with open(self.trace, "a") as trace:
            trace.write(f"{cycle} {attempt.start_cycle} {self.test_name} "
                        f"{attempt.label.replace(' ', '_')} {fields}\n")

    def check(self, attempt, cycle, result):
        expect, job, label = attempt.expect, attempt.job, attempt.label
        problems = list(self.errors)
        self.errors.clear()
        elapsed = cycle - attempt.start_cycle
        problems += result_problems(expect, job, result, elapsed)
        self.log_result(attempt, cycle, result)
        status = "ok" if not problems else "FAIL"
        self.dut._log.info("%s %s: found=%d metric=%d cycles=%d", status, label,
                           result["found"], result["metric"], elapsed)
        if problems:
            self.dut._log.info("  model found=%d rnti=%d metric=%d, seen rnti=%d metric=%d",
                               expect["found"], expect["rnti_index"], expect["metric"],
                               result["rnti_index"], result["metric"])
        return [f"{label}: {p}" for p in problems]


async def run_attempts(bench, attempts, label=""):
    """Run attempts back to back, each fill written while the previous one decodes."""
    problems = []
    await bench.fill(attempts[0])
    for index, attempt in enumerate(attempts):
        following = attempts[index + 1] if index + 1 < len(attempts) else None
        await bench.start(attempt, bench.fill_cycles(following) if following else ())
        if index:
            # The core takes a start at most TURNAROUND cycles after done
            previous = attempts[index - 1]
            ready_from = max(previous.done_cycle, previous.fill_end)
            if attempt.start_cycle - ready_from > TURNAROUND:
                problems.append(f"{attempt.label}: started {attempt.start_cycle - previous.done_cycle} "
                                f"cycles after the previous done")
        problems += await bench.wait_done(attempt)
    if label:
        bench.dut._log.info("%s: %d attempts, %d mismatches", label, len(attempts), len(problems))
    return problems


def report(dut, problems, count):
    for p in problems:
        dut._log.error(p)
    assert not problems, f"{len(problems)} mismatches in {count} attempts, first: {problems[0]}"


async def setup(dut):
    bench = CoreBench(dut)
    caller = inspect.currentframe().f_back
    bench.test_name = caller.f_code.co_name if caller else "?"
    assert len(dut.fset_core_wr_addr) == SET_ADDR_BITS, (
        f"fset_core_wr_addr is {len(dut.fset_core_wr_addr)} bits, the set image needs "
        f"{SET_ADDR_BITS}")
    await bench.reset()
    return bench


def find_code(rng, target_n, bcast, e_choices=None, tries=400, rm=None):
    """A random (payload size, E) whose code length is target_n."""
    for _ in range(tries):
        if e_choices:
            e = rng.choice(e_choices)
        else:
            e = rng.randint(25 if bcast else 36, min(1728, 4 * target_n))
        payload_size = rng.randint(1, min(140, e - 24))
        k = message_length(payload_size, bcast)
        if k > e:
            continue
        code = construct(k, e, bcast=bcast)
        if code.N == target_n and (rm is None or code.rm == rm):
            return payload_size, e
    raise AssertionError(f"no code of length {target_n} {rm or ''} found in {tries} tries")


def covered(attempts):
    features = set()
    for attempt in attempts:
        features |= attempt.features
    return features


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def small_codes(dut):
    """N = 32 and 64 at their smallest and largest K."""
    rng = random.Random(101)
    bench = await setup(dut)
    attempts = [
        make_attempt(rng, "N32 smallest K", 1, 32, bcast=True),
        make_attempt(rng, "N32 largest K", 8, 32, bcast=True),
        make_attempt(rng, "N32 K=25 E=27", 1, 27, bcast=True, list_log=0),
        make_attempt(rng, "N64 smallest blind K", 5, 64),
        make_attempt(rng, "N64 largest blind K", 40, 64),
        make_attempt(rng, "N64 largest bcast K", 40, 64, bcast=True, list_log=1),
        make_attempt(rng, "N64 K=36 E=72", 12, 72, list_log=2),
        make_attempt(rng, "N64 noisy", 20, 60, snr_db=2.0),
        make_attempt(rng, "N32 L=1", 4, 30, bcast=True, list_log=0),
    ]
    for a in attempts:
        assert a.codeset.N in (32, 64), f"{a.label}: model gives N={a.codeset.N}"
    report(dut, await run_attempts(bench, attempts, "small codes"), len(attempts))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def modes_and_rntis(dut):
    """Wrong RNTI, known candidate and broadcast, with and without early termination."""
    rng = random.Random(202)
    bench = await setup(dut)
    attempts = []
    for early_term in (0, 1):
        attempts += [
            make_attempt(rng, f"wrong rnti L=1 et={early_term}", 30, 216, wrong_rnti=True,
                         list_log=0, rnti_mask=0x10, early_term=early_term),
            make_attempt(rng, f"wrong rnti et={early_term}", 30, 216, wrong_rnti=True,
                         early_term=early_term),
            make_attempt(rng, f"known et={early_term}", 40, 108, mode=MODE_KNOWN,
                         early_term=early_term),
            make_attempt(rng, f"bcast et={early_term}", 20, 216, bcast=True,
                         early_term=early_term),
            make_attempt(rng, f"blind all rntis et={early_term}", 12, 108, rnti_mask=0xFF,
                         early_term=early_term),
            make_attempt(rng, f"empty mask et={early_term}", 12, 108, rnti_mask=0,
                         early_term=early_term),
        ]
    assert any(not a.expect["found"] for a in attempts), "no attempt exercises NOT_FOUND"
    assert any(a.expect["found"] and a.expect["rnti_index"] for a in attempts), (
        "no detection at an RNTI index above 0")
    report(dut, await run_attempts(bench, attempts, "modes"), len(attempts))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def list_sizes(dut):
    """The same blocks at every list size."""
    rng = random.Random(303)
    bench = await setup(dut)
    attempts = []
    for snr in (None, 1.0, 0.0, -1.0):
        seed = rng.getrandbits(32)
        for list_log in range(4):
            attempts.append(make_attempt(random.Random(seed), f"snr={snr}", 45, 216,
                                         list_log=list_log, snr_db=snr))
    report(dut, await run_attempts(bench, attempts, "list sizes"), len(attempts))


def noise_channel(rng, codeset, scale=31):
    llrs = [rng.randint(-scale, scale) for _ in range(codeset.E)]
    return rate_recover(np.array(llrs), codeset)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def early_termination(dut):
    """Early termination on and off give the same outcome on the same cycle."""
    rng = random.Random(404)
    bench = await setup(dut)
    attempts = []
    cases = [(16, 216, 0, 1.5), (33, 216, 2, None), (50, 432, 3, None), (100, 864, 3, None),
             (140, 1728, 1, None), (20, 108, 3, -2.0)]
    for case, (payload_size, e, list_log, snr) in enumerate(cases):
        seed = rng.getrandbits(32)
        for early_term in (0, 1):
            for noise in (False, True):
                local = random.Random(seed + noise)
                k = message_length(payload_size, False)
                channel = noise_channel(local, construct(k, e)) if noise else None
                attempts.append(make_attempt(local, f"case {case} noise={int(noise)} "
                                             f"et={early_term}", payload_size, e,
                                             wrong_rnti=case % 2 == 0, list_log=list_log,
                                             rnti_mask=0x24, early_term=early_term,
                                             snr_db=snr, channel=channel))
    midway = [a for a in attempts if a.pruned_at is not None and a.job["early_term"]]
    assert len(midway) >= 4, "too few attempts lose every path before the end of the walk"
    dut._log.info("%d attempts lose every path midway, earliest after %d of %d operations",
                  len(midway), min(a.pruned_at for a in midway),
                  min(a.expect["operations"] for a in midway))
    problems = await run_attempts(bench, attempts, "early termination")
    pairs = {}
    for attempt in attempts:
        key = attempt.label.rsplit(" et=", 1)[0]
        pairs.setdefault(key, []).append(attempt)
    for key, (off, on) in pairs.items():
        if off.expect != on.expect:
            problems.append(f"{key}: model outcome changes with early termination")
        if off.done_cycle - off.start_cycle != on.done_cycle - on.start_cycle:
            problems.append(f"{key}: done {off.done_cycle - off.start_cycle} cycles after start "
                            f"with early termination off, {on.done_cycle - on.start_cycle} on")
    report(dut, problems, len(attempts))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def noise_only(dut):
    """Noise-only inputs, so the CRC rejects and paths die on the way."""
    rng = random.Random(454)
    bench = await setup(dut)
    attempts = []
    for index in range(16):
        target = [64, 128, 256, 512][index % 4]
        bcast = index % 5 == 4
        payload_size, e = find_code(rng, target, bcast)
        k = message_length(payload_size, bcast)
        channel = noise_channel(rng, construct(k, e, bcast), rng.choice([4, 31]))
        attempts.append(make_attempt(rng, f"noise {index}", payload_size, e, bcast=bcast,
                                     list_log=index % 4, early_term=index % 2,
                                     rnti_mask=0xFF, channel=channel))
    rejected = sum(not a.expect["found"] for a in attempts)
    midway = sum(a.pruned_at is not None for a in attempts)
    dut._log.info("model: %d of %d rejected, %d lose every path midway", rejected,
                  len(attempts), midway)
    assert rejected >= len(attempts) - 2 and midway >= len(attempts) // 2
    report(dut, await run_attempts(bench, attempts, "noise only"), len(attempts))


def rm_boundary_keys():
    """(payload size, E, broadcast) on both sides of the rate-matching boundaries."""
    keys = [
        # 16K = 7E splits puncturing from shortening
        (11, 80, True), (12, 80, False), (46, 160, False), (47, 160, False),
        (81, 240, False), (82, 240, False), (109, 304, False), (110, 304, False),
        # E around N
        (1, 31, True), (1, 32, True), (1, 33, True), (12, 63, False), (12, 64, False),
        (12, 65, False), (16, 127, False), (16, 128, False), (16, 129, False),
        (76, 255, False), (76, 256, False), (76, 257, False), (126, 511, False),
        (126, 512, False), (126, 513, False),
        # first code-length rule at 9/8 and 9/16
        (137, 288, False), (138, 288, False), (12, 72, False), (16, 72, False),
    ]
    return keys


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def rate_matching_boundaries(dut):
    """Every rate-matching mode, on both sides of the puncturing and shortening boundary."""
    rng = random.Random(555)
    bench = await setup(dut)
    attempts = []
    for index, (payload_size, e, bcast) in enumerate(rm_boundary_keys()):
        attempts.append(make_attempt(rng, f"boundary {index}", payload_size, e, bcast=bcast,
                                     list_log=index % 4, snr_db=rng.choice([None, 2.0, 0.0]),
                                     early_term=rng.getrandbits(1)))
    modes = {a.codeset.rm for a in attempts}
    assert modes == {"repeat", "puncture", "shorten"}, modes
    sides = {(a.codeset.E, a.codeset.rm) for a in attempts}
    for e in (80, 160, 240, 304):
        assert {(e, "puncture"), (e, "shorten")} <= sides, f"E={e} misses a side"
    report(dut, await run_attempts(bench, attempts, "rate matching"), len(attempts))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def crc_nodes(dut):
    """Sets with CRC-only REP and Rate-1 nodes, CRC leaves and nodes split for a mix."""
    rng = random.Random(606)
    bench = await setup(dut)
    attempts = []
    want = {"REP crc", "RATE1 crc", "crc leaf", "mixed split", "SPC", "RATE1", "REP", "RATE0"}
    for index in range(12):
        target = [128, 256, 512][index % 3]
        payload_size, e = find_code(rng, target, False)
        snr = [None, 1.0, -1.0, 0.0][index % 4]
        attempts.append(make_attempt(rng, f"crc nodes {index}", payload_size, e,
                                     list_log=[3, 2, 1, 0][index % 4], snr_db=snr,
                                     rnti_mask=rng.randrange(1, 256),
                                     early_term=index % 2))
    missing = want - covered(attempts)
    assert not missing, f"no attempt has {sorted(missing)}"
    report(dut, await run_attempts(bench, attempts, "CRC nodes"), len(attempts))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def largest_code(dut):
    """N = 512, K = 164 at L = 8 within the attempt budget."""
    rng = random.Random(707)
    bench = await setup(dut)
    attempts = []
    for e in (432, 864, 1728):
        for snr in (None, -3.0 if e == 432 else -6.0 if e == 864 else -9.0):
            attempts.append(make_attempt(rng, f"largest E={e} snr={snr}", 140, e, list_log=3,
                                         snr_db=snr, rnti_mask=0xFF, early_term=int(snr is None)))
    for attempt in attempts:
        assert attempt.codeset.N == 512 and attempt.codeset.K == 164
        assert attempt.expect["cycles"] + TURNAROUND <= ATTEMPT_BUDGET, (
            f"{attempt.label}: model C = {attempt.expect['cycles']} misses the budget")
    problems = await run_attempts(bench, attempts, "largest code")
    for previous, attempt in zip(attempts, attempts[1:]):
        gap = attempt.start_cycle - previous.start_cycle
        if gap > ATTEMPT_BUDGET:
            problems.append(f"{attempt.label}: {gap} cycles from the previous start")
    report(dut, problems, len(attempts))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def saturated_ties(dut):
    """Candidates tied at the metric limit across the cut; the lower index survives."""
    rng = random.Random(909)
    bench = await setup(dut)
    attempts = []
    for index, case in enumerate(SATURATED_CASES):
        dut._log.info("model: %s", case.check())
        code, _, channel = case.channel()
        attempts.append(make_attempt(rng, case.label, case.size, case.e, list_log=case.list_log,
                                     rnti_mask=0xFF, rntis=RNTIS, early_term=index % 2,
                                     channel=channel))
        assert attempts[-1].codeset.N == code.N
    report(dut, await run_attempts(bench, attempts, "saturated ties"), len(attempts))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def winner_pick(dut):
    """Two blocks pass every CRC check; the smaller metric, then the lower slot, wins."""
    rng = random.Random(1010)
    bench = await setup(dut)
    attempts = []
    for index, case in enumerate(WINNER_CASES):
        dut._log.info("model: %s", case.check())
        _, _, llrs = case.llrs()
        code = construct(message_length(case.size, False), case.e)
        attempts.append(make_attempt(rng, case.label, case.size, case.e, list_log=case.list_log,
                                     rnti_mask=0xFF, rntis=RNTIS, early_term=index % 2,
                                     channel=rate_recover(llrs, code)))
    for attempt in attempts:
        assert attempt.expect["found"] and attempt.expect["rnti_index"] == RNTI_INDEX, (
            f"{attempt.label}: model gives no detection for RNTI {RNTI_INDEX}")
    report(dut, await run_attempts(bench, attempts, "winner pick"), len(attempts))


def random_attempts(rng, count, label):
    attempts = []
    targets = [32, 64, 128, 256, 512]
    for index in range(count):
        target = targets[index % len(targets)]
        bcast = target == 32 or rng.random() < 0.2
        if target == 512 and index % 2:
            e_choices = [1728]
        elif rng.random() < 0.5:
            e_choices = [108 * al for al in (1, 2, 4, 8, 16)]
        else:
            e_choices = None
        try:
            payload_size, e = find_code(rng, target, bcast, e_choices)
        except AssertionError:
            payload_size, e = find_code(rng, target, bcast, None)
        snr = rng.choice([None, None, 0.0, 1.0, 2.0, 3.0])
        channel = None
        if rng.random() < 0.1:
            channel = [rng.randint(-127, 127) for _ in range(target)]
        mode = MODE_BCAST if bcast else rng.choice([MODE_BLIND, MODE_BLIND, MODE_KNOWN])
        attempts.append(make_attempt(rng, f"{label} {index}", payload_size, e, bcast=bcast,
                                     mode=mode, list_log=rng.randrange(4), snr_db=snr,
                                     early_term=rng.getrandbits(1), channel=channel))
    return attempts


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def random_back_to_back(dut):
    """Random codes, each fill written during the previous decode."""
    rng = random.Random(808)
    bench = await setup(dut)
    attempts = random_attempts(rng, 30, "random")
    report(dut, await run_attempts(bench, attempts, "random"), len(attempts))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def reset_mid_attempt(dut):
    """rst_n and flush in the middle of a decode, each followed by a clean attempt."""
    rng = random.Random(909)
    bench = await setup(dut)
    problems = []
    for kind in ("rst_n", "flush"):
        victim = make_attempt(rng, f"{kind} victim", 60, 432)
        clean = make_attempt(rng, f"after {kind}", 30, 216, list_log=2)
        await bench.fill(victim)
        await bench.start(victim, bench.fill_cycles(clean))
        for _ in range(victim.expect["cycles"] // 2):
            await bench.step()
        victim.aborted = True
        if kind == "rst_n":
            await bench.reset(3)
        else:
            await bench.step(flush=1)
            bench.running = None
            bench.idle_since = bench.cycle
        dut._log.info("%s at cycle %d", kind, bench.cycle)

        # Watch for a stray done past the victim's planned end
        bench.limit = bench.cycle + victim.expect["cycles"] + 2 * DONE_SLACK
        for _ in range(victim.expect["cycles"] + DONE_SLACK):
            await bench.step()
        stray = [c for c, run, _ in bench.done_seen if run is victim]
        if stray:
            problems.append(f"{victim.label}: done at cycle {stray[0]} after {kind}")
        problems += [f"{kind}: {e}" for e in bench.errors]
        bench.errors.clear()

        # Refill, since the fill select is back at its reset state
        await bench.fill(clean)
        await bench.start(clean)
        problems += await bench.wait_done(clean)
    report(dut, problems, 4)


# Register the long sweep only when asked for, so the default run has no skipped test
if os.environ.get("TK_CORE_SWEEP"):
    @cocotb.test(timeout_time=5000, timeout_unit="ms")
    async def random_sweep(dut):
        """Long random sweep, TK_CORE_SWEEP attempts (run only when set)."""
        count = int(os.environ.get("TK_CORE_SWEEP", "0"))
        rng = random.Random(int(os.environ.get("TK_CORE_SEED", "707")))
        bench = await setup(dut)
        problems = []
        for batch in range(0, count, 20):
            attempts = random_attempts(rng, min(20, count - batch), f"sweep {batch}")
            problems += await run_attempts(bench, attempts)
            dut._log.info("sweep: %d of %d attempts, %d mismatches", batch + len(attempts), count,
                          len(problems))
        report(dut, problems, count)
