"""tk_top testbench environment"""

import dataclasses
import heapq
import logging
import os
import pathlib
import random
import time
import warnings
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_steps, get_sim_time
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiResp, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSink, AxiStreamSource)

from tkmodel import timing
from tkmodel.construction import construct
from tkmodel.encoder import bpsk_llrs, build_dci
from tkmodel.records import REASON, STATUS, STATUS_NAME, Record, apply_duplicates
from tkmodel.rrec import rate_recover
from tkmodel.scl import scl_decode

CLOCK_NS = 10
LANES = 16
CCE_LLRS = 108
CCE_BEATS = 7
QUARTER_CCES = 32
LLR_SAT = 31
SYMBOLS = 14
RECORD_BEATS = 5
PLAN_LEAD = 300
DISPATCH_LEAD = 4
MASK32 = (1 << 32) - 1
MODE_BLIND, MODE_KNOWN, MODE_BCAST = 0, 1, 2

# Register map
ID, CTRL, STATUS_REG, IRQ_STATUS, IRQ_ENABLE = 0x0000, 0x0004, 0x0008, 0x000C, 0x0010
CYCLE, SLOT_START, SLOT_COUNT = 0x0014, 0x0018, 0x001C
RECORD_COUNT, DETECT_COUNT, LATE_COUNT, DECODE_COUNT = 0x0020, 0x0024, 0x0028, 0x002C
ID_VALUE = 0x544B0100
GATES_OPEN = 1 << 8
ACTIVE = 0x200
MODE_OFF, WINDOW_OFF, DEADLINE_OFF, THRESHOLD_OFF, SIZES_OFF = 0x000, 0x004, 0x008, 0x00C, 0x010
IRQ_LIST_DONE, IRQ_REJECT, IRQ_OVERRUN, IRQ_INPUT_ERROR, IRQ_LATE, IRQ_DETECTION = (
    1, 2, 4, 8, 16, 32)


# Gate runs: TK_GATES=working or open writes CTRL.GATES_OPEN after the first reset of each
# test and traces every results beat into TK_BUILD_DIR, so that two runs can be compared.
GATE_MODES = {"working": 0, "open": GATES_OPEN}
GATE_MODE = os.environ.get("TK_GATES") or None
if GATE_MODE is not None and GATE_MODE not in GATE_MODES:
    raise ValueError(f"TK_GATES={GATE_MODE!r}, want one of {sorted(GATE_MODES)}")
TRACE_NAME = "res_trace.txt"


def overrun_count(c):
    return 0x0040 + 4 * c


def input_error_count(c):
    return 0x0050 + 4 * c


def reject_count(c):
    return 0x0060 + 4 * c


def carrier_base(c):
    return 0x1000 + 0x400 * c


def rnti_offset(r):
    return 0x020 + 4 * r


def cand_offset(i):
    return 0x100 + 4 * i


def saturate(llrs):
    return np.clip(np.asarray(llrs, dtype=np.int64), -LLR_SAT, LLR_SAT)


def message_length(size, bcast=False):
    return size + 24 if bcast else max(size, 12) + 24


@dataclass
class Candidate:
    first_cce: int
    al_code: int
    size_mask: int
    rnti_mask: int = 0xFF
    valid: int = 1

    def word(self):
        return (self.first_cce & 0x7F | (self.al_code & 7) << 7 | (self.size_mask & 0xF) << 12
                | (self.rnti_mask & 0xFF) << 16 | (self.valid & 1) << 31)


@dataclass
class Settings:
    """One carrier's settings as the shadow copy holds them."""
    deadline: int
    sizes: list
    rntis: list
    candidates: list
    enable: int = 1
    mode: int = MODE_BLIND
    list_log: int = 3
    early_term: int = 0
    base: int = 0
    count: int = 1
    threshold: int = 0xFFFF
    rnti_enable: int = 0xFF

    def words(self):
        mode = (self.enable & 1 | (self.mode & 3) << 1 | (self.list_log & 3) << 4
                | (self.early_term & 1) << 6)
        sizes = sum((a & 0xFF) << (8 * s) for s, a in enumerate(self.sizes))
        regs = {MODE_OFF: mode, WINDOW_OFF: self.base & 3 | (self.count & 7) << 2,
                DEADLINE_OFF: self.deadline & MASK32, THRESHOLD_OFF: self.threshold & 0xFFFF,
                SIZES_OFF: sizes}
        for r in range(8):
            regs[rnti_offset(r)] = self.rntis[r] & 0xFFFF | (self.rnti_enable >> r & 1) << 16
        for i in range(48):
            regs[cand_offset(i)] = self.candidates[i].word() if i < len(self.candidates) else 0
        return regs


@dataclass
class SlotStart:
    cycle: int
    count: int
    dut_cycle: int = None


@dataclass
class Expected:
    record: Record
    release: int
    label: str
    release_max: int = None


@dataclass
class Seen:
    beats: list
    presented: int
    accepted: int
    finished: int


@dataclass
class Attempt:
    index: int
    candidate: int
    size_index: int
    first_cce: int
    al_code: int
    size: int
    rnti_mask: int
    reason: int = 0


def decode_length(code, list_log):
    """Predicted decode cycles C of a code set at list size 2^list_log."""
    return int(code.cycles(list_log))


def expand(settings, complete=None):
    """Attempts of the settings' candidate table, as the job list expands them.

    complete is the set of CCEs whose complete flag is set in the list's bank, or
    None to leave the INCOMPLETE rule out.
    """
    attempts = []
    enables = settings.rnti_enable & 0xFF
    mode = MODE_BLIND if settings.mode == 3 else settings.mode
    for index, cand in enumerate(settings.candidates):
        if not cand.valid:
            continue
        sizes = [s for s in range(4) if cand.size_mask >> s & 1]
        if mode != MODE_BLIND:
            if index != 0 or not sizes:
                break
            sizes = sizes[:1]
        for s in sizes:
            mask = cand.rnti_mask & enables
            if mode == MODE_KNOWN:
                mask &= -mask
            attempts.append(Attempt(len(attempts), index, s, cand.first_cce, cand.al_code,
                                    settings.sizes[s], mask))
        if mode != MODE_BLIND:
            break

    # Validity, first matching rule wins
    for att in attempts:
        al = 1 << att.al_code
        K = message_length(att.size, mode == MODE_BCAST)
        if att.size == 0 or att.size > 140:
            att.reason = REASON["SIZE"]
        elif att.al_code > 4:
            att.reason = REASON["AL"]
        elif att.first_cce + al > QUARTER_CCES * settings.count:
            att.reason = REASON["CCE_RANGE"]
        elif K > CCE_LLRS * al:
            att.reason = REASON["K_OVER_E"]
        elif complete is not None and not set(range(att.first_cce, att.first_cce + al)) <= \
                set(complete):
            att.reason = REASON["INCOMPLETE"]
    return attempts


def plan_span(settings, lead, complete=None):
    """Cycles from a trigger to the latest planned end, every set generated."""
    plan = timing.Plan(keep_core_started=True)
    work = [(c, al, n, False) for c, al, n in list_work(settings, complete)]
    if not work:
        return lead
    planned, *_ = plan.plan(lead, None, work)
    return max(p.end for p in planned) + timing.RESULT_LATENCY


def list_work(settings, complete=None):
    """(C, AL, N) of each valid attempt, in attempt order."""
    bcast = settings.mode == MODE_BCAST
    work = []
    for att in expand(settings, complete):
        if att.reason:
            continue
        al = 1 << att.al_code
        code = construct(message_length(att.size, bcast), CCE_LLRS * al, bcast)
        work.append((decode_length(code, settings.list_log), al, code.N))
    return work


class Planner:
    """Deadlines for lists admitted one after another on the shared cores.

    Every set is charged a full generation, so the block's own plan ends no later
    than this one as long as its planning starts by the given cycle.
    """

    def __init__(self):
        self.plan = timing.Plan(keep_core_started=True)
        self.windows = []

    def end(self, now, settings, cached=False):
        work = [(c, al, n, cached) for c, al, n in list_work(settings)]
        if not work:
            return None
        planned, *_ = self.plan.plan(now, None, work)
        return max(p.end for p in planned)

    def place(self, start, count):
        """The first window start at or after start that overlaps no window."""
        moved = True
        while moved:
            moved = False
            for low, high in self.windows:
                if start < high and low < start + RECORD_BEATS * count:
                    start, moved = high, True
        return start

    def admit(self, now, settings, slack, earliest=None):
        """Admit a list planned at now; return its deadline cycle."""
        count = len(expand(settings))
        end = self.end(now, settings)
        deadline = (now if end is None else end) + timing.RESULT_LATENCY + slack
        if earliest is not None:
            deadline = max(deadline, earliest)
        deadline = self.place(deadline, count)
        work = [(c, al, n, False) for c, al, n in list_work(settings)]
        result = self.plan.admit(now, deadline, work, count)
        assert result.admitted, f"planner refused its own list: {result.reason}"
        self.windows.append(result.window)
        return deadline

    def block(self, start, count=1):
        self.windows.append((start, start + RECORD_BEATS * count))


def expect_list(settings, region, carrier, timestamp, label, complete=None):
    """Model records of one admitted list, in attempt order.

    Every CCE of region counts as complete unless complete names the complete ones.
    """
    attempts = expand(settings, set(region) if complete is None else complete)
    bcast = settings.mode == MODE_BCAST
    mode = MODE_BLIND if settings.mode == 3 else settings.mode
    records = []
    for att in attempts:
        rec = Record(carrier=carrier, attempt=att.index, candidate=att.candidate,
                     size_index=att.size_index, first_cce=att.first_cce, al_code=att.al_code,
                     size=att.size, list_log=settings.list_log, timestamp=timestamp,
                     payload=[0] * 140)
        if att.reason:
            rec.status, rec.reason = STATUS["INVALID"], att.reason
            records.append(rec)
            continue
        al = 1 << att.al_code
        K = message_length(att.size, bcast)
        code = construct(K, CCE_LLRS * al, bcast)
        llrs = np.concatenate([region[att.first_cce + k] for k in range(al)])
        channel = rate_recover(llrs, code)
        result = scl_decode(channel, code, settings.list_log, mode, att.rnti_mask,
                            settings.rntis)
        cycles = decode_length(code, settings.list_log)
        assert result.cycles == cycles, (
            f"{label}: model cycle counts disagree ({cycles}, {result.cycles})")
        rec.predicted = rec.measured = cycles
        if result.found:
            rec.status = STATUS["SCREENED"] if result.metric > settings.threshold \
                else STATUS["DETECTED"]
            rec.rnti_index = int(result.rnti_index)
            rec.metric = int(result.metric)
            rec.payload = [int(b) for b in result.bits[:att.size]] + [0] * (140 - att.size)
        else:
            rec.status = STATUS["NOT_FOUND"]
        records.append(rec)
    apply_duplicates(records)
    if records:
        records[-1].last = 1
    return records


def outcome(record):
    return (record.status, record.rnti_index, record.metric, tuple(record.payload))


def attempt_record(settings, region, attempt):
    """Model record of one attempt alone, decoded from region."""
    cand = settings.candidates[attempt.candidate]
    alone = dataclasses.replace(settings, candidates=[
        Candidate(attempt.first_cce, attempt.al_code, 1 << attempt.size_index, cand.rnti_mask)])
    return expect_list(alone, region, 0, 0, f"attempt {attempt.index}")[0]


def check_overwrite_visible(settings, original, other, late, label):
    """Every CCE of other must change the record of every late attempt that reads it."""
    base = {c: saturate(v) for c, v in original.items()}
    view = {c: saturate(v) for c, v in other.items()}
    attempts = expand(settings)
    for j in late:
        att = attempts[j]
        want = outcome(attempt_record(settings, base, att))
        cces = range(att.first_cce, att.first_cce + (1 << att.al_code))
        for cce in cces:
            assert not np.array_equal(base[cce], view[cce]), f"{label}: CCE {cce} is unchanged"
            mixed = dict(base)
            mixed[cce] = view[cce]
            assert outcome(attempt_record(settings, mixed, att)) != want, (
                f"{label}: CCE {cce} leaves attempt {j}'s record unchanged")
        mixed = dict(base)
        mixed.update({cce: view[cce] for cce in cces})
        assert outcome(attempt_record(settings, mixed, att)) != want, (
            f"{label}: its CCEs leave attempt {j}'s record unchanged")


def plan_deadlines(lists, first=100, gap=10, slack=100):
    """Give lists of (carrier, settings, region, sent) back to back region offsets and
    deadlines admitted in that order; return them with their offsets appended."""
    planner = Planner()
    runs, offset = [], first
    for carrier, settings, region, sent in lists:
        end = offset + CCE_BEATS * len(region)
        settings.deadline = planner.admit(end + PLAN_LEAD, settings, slack)
        runs.append((carrier, settings, region, sent, offset))
        offset = end + gap
    return runs


def before_lead(trigger, deadline):
    """True when a trigger on this cycle is checked before the admission lead of D."""
    return trigger + timing.TRIGGER_CHECK < deadline - timing.ADMIT_LEAD


def reject_release(trigger, deadline=None, windows=()):
    """Release cycle of a list rejected at its check, windows being those taken before."""
    check = trigger + timing.TRIGGER_CHECK
    return timing.first_free(list(windows), timing.earliest_release(check, deadline))


def rejection(carrier, reason, timestamp, list_log, count=0):
    return Record(status=STATUS["REJECTED"], reason=REASON[reason], carrier=carrier, last=1,
                  timestamp=timestamp, list_log=list_log, reject_count=count, payload=[0] * 140)


def describe(record):
    status = {v: k for k, v in STATUS.items()}.get(record.status, record.status)
    reason = {v: k for k, v in REASON.items()}.get(record.reason, record.reason)
    return (f"{status}/{reason} c{record.carrier} att{record.attempt} cand{record.candidate} "
            f"s{record.size_index} cce{record.first_cce} al{record.al_code} A={record.size} "
            f"r{record.rnti_index} dup{record.duplicate_of} last{record.last} "
            f"ts={record.timestamp} m={record.metric} C={record.predicted}/{record.measured}")


def differences(seen, want):
    out = []
    for name in ("status", "reason", "carrier", "attempt", "candidate", "size_index",
                 "first_cce", "last", "al_code", "size", "rnti_index", "duplicate_of",
                 "list_log", "reject_count", "timestamp", "metric", "predicted", "measured"):
        a, b = getattr(seen, name), getattr(want, name)
        if a != b:
            out.append(f"{name} {a} (want {b})")
    if list(seen.payload[:140]) != list(want.payload[:140]):
        bad = [i for i in range(140) if seen.payload[i] != want.payload[i]]
        out.append(f"payload differs at bits {bad[:12]}")
    return out


class Timebase:
    """Symbol strobes with tb_count, a slot every fourteen symbols."""

    def __init__(self, env, symbol_cycles):
        self.env = env
        self.symbol_cycles = symbol_cycles
        self.slots = []
        self.slot_event = Event()
        self.task = None
        self.slot = 1
        env.dut.tb_strobe.value = 0
        env.dut.tb_count.value = 0

    def start(self):
        if self.task is None:
            self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        symbol = 0
        while True:
            await FallingEdge(dut.clk)
            count = (self.slot << 4 | symbol) & MASK32
            dut.tb_strobe.value = 1
            dut.tb_count.value = count
            await RisingEdge(dut.clk)
            if symbol == 0:
                self.slots.append(SlotStart(self.env.cycle, count))
                self.slot_event.set()
                self.slot_event = Event()
            await FallingEdge(dut.clk)
            dut.tb_strobe.value = 0
            await ClockCycles(dut.clk, self.symbol_cycles - 1)
            symbol += 1
            if symbol == SYMBOLS:
                symbol = 0
                self.slot += 1

    async def next_slot(self):
        await self.slot_event.wait()
        return self.slots[-1]

    def latched_at(self, cycle):
        """The slot start in force at a trigger on this cycle."""
        earlier = [s for s in self.slots if s.cycle < cycle]
        return earlier[-1] if earlier else None

    def cycles_to_next(self):
        if not self.slots:
            return None
        return self.slots[-1].cycle + SYMBOLS * self.symbol_cycles - self.env.cycle


class TopEnv:
    # Environments traced in this run
    traces = 0

    def __init__(self, dut, symbol_cycles=200, seed=1):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.zero_step = None
        self.errors = []
        self.shadow = {}
        self.offset = None

        # Monitor state
        self.llr_lasts = []
        self.llr_beats = []
        self.tready_log = []
        self.b_cycles = []
        self.axil_rises = {"awvalid": [], "wvalid": [], "arvalid": []}
        self._axil_valid = {}
        self.records = []
        self.record_event = Event()
        self.beat_event = Event()
        self._beats = []
        self._presented = None
        self._first = None
        self._last_valid = 0
        self._last_data = None
        self._last_tready = None

        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.period_steps = get_sim_steps(CLOCK_NS, "ns")
        dut.rst_n.value = 0

        # Quiet the per-transfer logs and notices of the bus models
        for name in ("llr", "res", "s_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")
        self.timebase = Timebase(self, symbol_cycles)
        self.llr = AxiStreamSource(AxiStreamBus.from_prefix(dut, "llr"), dut.clk, dut.rst_n,
                                   reset_active_level=False)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "res"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.monitor_task = cocotb.start_soon(self.monitor())

        # Set up the gate mode and the results trace
        self.gates_bit = GATE_MODES.get(GATE_MODE, 0)
        self.resets = 0
        self.trace = None
        if GATE_MODE is not None:
            TopEnv.traces += 1
            folder = pathlib.Path(os.environ.get("TK_BUILD_DIR", "."))
            self.trace = open(folder / TRACE_NAME, "a")
            self.trace_line(f"env {TopEnv.traces} seed {seed} symbol {symbol_cycles}")

    def trace_line(self, text):
        if self.trace is not None:
            self.trace.write(text + "\n")
            self.trace.flush()

    # Cycle counter: cycle 0 is the first rising edge with rst_n high
    @property
    def cycle(self):
        if self.zero_step is None:
            return -1
        return (get_sim_time("step") - self.zero_step) // self.period_steps

    async def reset(self, cycles=8):
        dut = self.dut
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        # Anchor cycle 0 on a real edge, since the clock of a new test may start off phase
        await RisingEdge(dut.clk)
        self.zero_step = get_sim_time("step")
        self.offset = None
        self.shadow = {}
        self.timebase.slots.clear()
        self.tready_log.clear()
        self._last_tready = None
        self._beats, self._presented, self._first = [], None, None
        self.log.info("reset released, cycle %d", self.cycle)
        self.trace_line("reset")
        self.resets += 1
        if GATE_MODE is not None and self.resets == 1:
            await self.set_gate_mode()

    async def set_gate_mode(self):
        """Write CTRL.GATES_OPEN for the gate run and read it back."""
        await self.write_ok(CTRL, 0)
        ctrl = await self.read_ok(CTRL)
        self.log.info("gates %s: CTRL reads %#x on cycle %d", GATE_MODE, ctrl, self.cycle)
        self.trace_line(f"gate bit written, cycle {self.cycle}")
        self.check(ctrl & GATES_OPEN == self.gates_bit,
                   f"CTRL.GATES_OPEN reads {ctrl >> 8 & 1} in the gates-{GATE_MODE} run")

    def start_watchdog(self, cycles, what):
        async def watch():
            await ClockCycles(self.dut.clk, cycles)
            raise AssertionError(f"watchdog: {what} still running after {cycles} cycles "
                                 f"(cycle {self.cycle})")
        return cocotb.start_soon(watch())

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    def check(self, condition, text):
        if not condition:
            self.error(text)
        return bool(condition)

    def assert_clean(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # Monitor of both streams and the write responses, sampled at each rising edge
    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not dut.rst_n.value.is_resolvable or not int(dut.rst_n.value):
                self._beats, self._presented, self._first, self._last_valid = [], None, None, 0
                continue
            cycle = self.cycle

            tready = self.bit(dut.llr_tready)
            if tready != self._last_tready:
                self.tready_log.append((cycle, tready))
                self._last_tready = tready
            if tready and self.bit(dut.llr_tvalid):
                user = int(dut.llr_tuser.value)
                self.llr_beats.append((cycle, user))
                if self.bit(dut.llr_tlast):
                    self.llr_lasts.append((cycle, user >> 7))
            if self.bit(dut.s_axil_bvalid) and self.bit(dut.s_axil_bready):
                self.b_cycles.append(cycle)
            for name in ("awvalid", "wvalid", "arvalid"):
                level = self.bit(getattr(dut, f"s_axil_{name}"))
                if level and not self._axil_valid.get(name):
                    self.axil_rises[name].append(cycle)
                self._axil_valid[name] = level

            valid = self.bit(dut.res_tvalid)
            ready = self.bit(dut.res_tready)
            if self._last_valid and self._last_data is not None:
                if not valid:
                    self.error(f"cycle {cycle}: res_tvalid dropped before its beat was accepted")
                elif int(dut.res_tdata.value) != self._last_data:
                    self.error(f"cycle {cycle}: res_tdata changed while waiting for tready")
            if valid and self._presented is None:
                self._presented = cycle
            if valid and ready:
                data = int(dut.res_tdata.value)
                if not self._beats:
                    self._first = cycle
                self._beats.append(data)
                last = self.bit(dut.res_tlast)
                if last != (len(self._beats) == RECORD_BEATS):
                    self.error(f"cycle {cycle}: res_tlast={last} on beat {len(self._beats) - 1}")
                self.beat_event.set()
                self.trace_line(f"{cycle} {data:016x} {last}")
                if len(self._beats) == RECORD_BEATS or last:
                    self.records.append(Seen(self._beats, self._presented, self._first, cycle))
                    self._beats, self._presented, self._first = [], None, None
                    self.record_event.set()
                self._last_valid, self._last_data = 0, None
            else:
                self._last_valid = valid
                self._last_data = int(dut.res_tdata.value) if valid else None

    def bit(self, signal):
        value = signal.value
        if not value.is_resolvable:
            self.error(f"cycle {self.cycle}: {signal._name} is {value}")
            return 0
        return int(value)

    def in_record(self):
        return len(self._beats)

    async def wait_records(self, count, cycles, what="records"):
        """Wait until count records have arrived in all, at most cycles cycles."""
        limit = self.cycle + cycles
        while len(self.records) < count:
            if self.cycle >= limit:
                await self.dump()
                raise AssertionError(f"{what}: {len(self.records)} of {count} records after "
                                     f"{cycles} cycles")
            self.record_event.clear()
            await cocotb.triggers.First(self.record_event.wait(), ClockCycles(self.dut.clk, 64))

    async def dump(self):
        """Log the status registers and counters, to help read a failure."""
        names = [("STATUS", STATUS_REG), ("IRQ_STATUS", IRQ_STATUS), ("CTRL", CTRL),
                 ("RECORD_COUNT", RECORD_COUNT), ("DECODE_COUNT", DECODE_COUNT),
                 ("LATE_COUNT", LATE_COUNT)]
        for c in range(4):
            names += [(f"OVERRUN[{c}]", overrun_count(c)), (f"INPUT_ERROR[{c}]",
                      input_error_count(c)), (f"REJECT[{c}]", reject_count(c))]
        values = []
        for name, address in names:
            value, _ = await self.read(address)
            values.append(f"{name}={value:#x}")
        self.log.info("cycle %d: %s", self.cycle, " ".join(values))

    # AXI4-Lite access
    async def read(self, address):
        resp = await self.axil.read(address, 4)
        return int.from_bytes(resp.data, "little"), resp.resp

    async def write(self, address, value):
        # Keep the gate bit, since every CTRL write sets GATES_OPEN too
        if address == CTRL:
            value |= self.gates_bit
        resp = await self.axil.write(address, (value & MASK32).to_bytes(4, "little"))
        return resp.resp

    async def read_ok(self, address):
        value, resp = await self.read(address)
        self.check(resp == AxiResp.OKAY, f"read 0x{address:04x}: {resp}")
        return value

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        self.check(resp == AxiResp.OKAY, f"write 0x{address:04x}: {resp}")

    def axil_channels(self):
        return (self.axil.write_if.aw_channel, self.axil.write_if.w_channel,
                self.axil.read_if.ar_channel)

    async def hold_axil_until(self, cycle):
        """Release paused AXI4-Lite requests so that their valids are first seen on cycle."""
        await FallingEdge(self.dut.clk)
        while self.cycle < cycle - 2:
            await FallingEdge(self.dut.clk)
        self.log.info("AXI4-Lite requests released on cycle %d for cycle %d", self.cycle, cycle)
        self.check(self.cycle == cycle - 2,
                   f"AXI4-Lite requests for cycle {cycle} released late, at {self.cycle}")
        for channel in self.axil_channels():
            channel.pause = False

    async def write_at(self, address, value, cycle):
        """A write whose address and data valids are first seen on cycle; returns the response."""
        for channel in self.axil_channels():
            channel.pause = True
        task = cocotb.start_soon(self.write(address, value))
        await self.hold_axil_until(cycle)
        return await task

    async def read_words(self, base, offsets):
        return {offset: await self.read_ok(base + offset) for offset in offsets}

    # Carrier settings
    async def program(self, carrier, settings):
        base = carrier_base(carrier)
        for offset, value in settings.words().items():
            if self.shadow.get(base + offset) != value:
                await self.write_ok(base + offset, value)
                self.shadow[base + offset] = value

    async def commit(self, carrier, settings):
        """Program the shadow copy, commit it and wait for the slot start that copies it."""
        await self.program(carrier, settings)
        await self.write_ok(CTRL, 1 << (4 + carrier))
        slot = await self.timebase.next_slot()
        for _ in range(8):
            ctrl = await self.read_ok(CTRL)
            if not ctrl >> (4 + carrier) & 1:
                break
        self.check(not ctrl >> (4 + carrier) & 1, f"CTRL.COMMIT[{carrier}] still set: {ctrl:#x}")
        active = await self.read_ok(carrier_base(carrier) + ACTIVE + MODE_OFF)
        self.check(active == settings.words()[MODE_OFF],
                   f"active MODE of carrier {carrier} is {active:#x} after commit")
        await self.note_slot(slot)
        return slot

    async def note_slot(self, slot):
        """Read SLOT_START for a slot start and check the counter offset."""
        start = await self.read_ok(SLOT_START)
        count = await self.read_ok(SLOT_COUNT)
        slot.dut_cycle = start
        self.check(count == slot.count, f"SLOT_COUNT {count:#x}, strobe gave {slot.count:#x}")
        offset = (slot.cycle - start) & MASK32
        if self.offset is None:
            self.offset = offset
            self.log.info("slot start at cycle %d reads SLOT_START %d", slot.cycle, start)
            self.check(offset < 4, f"SLOT_START {start} is {offset} cycles off the strobe")
        self.check(offset == self.offset,
                   f"SLOT_START {start} at strobe cycle {slot.cycle}: offset {offset}, "
                   f"earlier {self.offset}")

    async def wait_slot(self):
        slot = await self.timebase.next_slot()
        await self.note_slot(slot)
        return slot

    # LLR regions
    def region_frame(self, carrier, region, cces=None, tlast=True):
        """One frame of seven beats per CCE; tlast only on the frame's last beat."""
        data = bytearray()
        users = []
        for cce in (sorted(region) if cces is None else cces):
            llrs = [int(v) for v in region[cce]]
            assert len(llrs) == CCE_LLRS
            padded = llrs + [self.rng.randrange(-128, 128) for _ in range(4)]
            for b in range(CCE_BEATS):
                for lane in range(LANES):
                    data.append(padded[LANES * b + lane] & 0xFF)
                users += [carrier << 7 | cce] * LANES
        return AxiStreamFrame(bytes(data), tuser=users)

    def beats_frame(self, beats):
        """One frame from (tuser, LLRs) beats, LLRs padded to sixteen lanes at random."""
        data = bytearray()
        users = []
        for user, llrs in beats:
            lanes = [int(v) for v in llrs] + [self.rng.randrange(-128, 128)
                                               for _ in range(LANES - len(llrs))]
            data += bytes(v & 0xFF for v in lanes)
            users += [user] * LANES
        return AxiStreamFrame(bytes(data), tuser=users)

    async def send_at(self, frame, cycle, pause_after=None):
        """Queue a frame, or frames back to back, so that the first beat is accepted on
        cycle; return that cycle.

        With pause_after the source stops after that many beats and the call returns
        at once; clearing self.llr.pause sends the rest.
        """
        before = len(self.llr_beats)
        await FallingEdge(self.dut.clk)
        assert self.cycle <= cycle - 2, f"frame for cycle {cycle} queued late, at {self.cycle}"
        while self.cycle < cycle - 2:
            await FallingEdge(self.dut.clk)
        for part in frame if isinstance(frame, list) else [frame]:
            self.llr.send_nowait(part)

        # Pause between the edges that take the last wanted beat and the one after
        if pause_after is not None:
            while self.cycle < cycle + pause_after - 2:
                await FallingEdge(self.dut.clk)
            self.llr.pause = True
            await ClockCycles(self.dut.clk, 4)
            taken = [c for c, _ in self.llr_beats[before:]]
            assert taken == list(range(cycle, cycle + pause_after)), (
                f"paused frame took beats on cycles {taken}")
            return cycle
        await self.llr.wait()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        first = self.llr_beats[before][0]
        assert first == cycle, f"frame for cycle {cycle} started on cycle {first}"
        return first

    async def write_region(self, carrier, region, cces=None):
        """Send a region and return the cycle its last beat was accepted."""
        before = len(self.llr_lasts)
        await self.llr.send(self.region_frame(carrier, region, cces))
        await self.llr.wait()
        for _ in range(8):
            if len(self.llr_lasts) > before:
                break
            await RisingEdge(self.dut.clk)
        assert len(self.llr_lasts) > before, "region's last beat was never accepted"
        cycle, who = self.llr_lasts[-1]
        assert who == carrier
        return cycle

    def noise_region(self, cces, scale=6):
        return {c: np.array([self.rng.randint(-scale, scale) for _ in range(CCE_LLRS)])
                for c in cces}

    # Scoreboard
    async def decode_slot(self, carrier, settings, region, slot, label, sent=()):
        """Write a region in this slot, then check the list's records and their release.

        sent holds (candidate, size index, payload, RNTI index) of the blocks placed in
        the region; each such attempt must detect exactly that payload.
        """
        view = {c: saturate(v) for c, v in region.items()}
        records = expect_list(settings, view, carrier, slot.count, label)
        attempts = expand(settings)
        for cand, size_index, payload, rnti_index in sent:
            hits = [r for a, r in zip(attempts, records)
                    if a.candidate == cand and a.size_index == size_index]
            assert hits, f"{label}: no attempt decodes candidate {cand} size {size_index}"
            for r in hits:
                assert r.status in (STATUS["DETECTED"], STATUS["DUPLICATE"],
                                    STATUS["SCREENED"]) and r.payload[:r.size] == payload \
                    and r.rnti_index == rnti_index, (
                        f"{label}: the model misses the block sent on candidate {cand}: "
                        f"{describe(r)}")
        self.log.info("%s: %d attempts, model: %s", label, len(records),
                      ", ".join({v: k for k, v in STATUS.items()}[r.status] for r in records))

        start = len(self.records)
        trigger = await self.write_region(carrier, region)
        latched = self.timebase.latched_at(trigger)
        assert latched is slot, f"{label}: trigger on cycle {trigger} fell in another slot"
        deadline = slot.cycle + settings.deadline
        assert before_lead(trigger, deadline), f"{label}: trigger too late for the test"
        self.log.info("%s: trigger on cycle %d, D = %d", label, trigger, deadline)
        expected = [Expected(r, deadline + RECORD_BEATS * j, f"{label} record {j}")
                    for j, r in enumerate(records)]
        await self.wait_records(start + len(expected),
                                deadline - self.cycle + RECORD_BEATS * len(expected) + 200, label)
        self.compare(self.records[start:start + len(expected)], expected)
        return records

    def deadline_for(self, settings, margin=600):
        """A DEADLINE that the plan meets with margin when the region follows the slot start."""
        lead = 100 + CCE_BEATS * QUARTER_CCES * settings.count
        valid = sum(1 for a in expand(settings) if not a.reason)
        return plan_span(settings, lead) + margin + 100 * valid

    def compare(self, seen, expected):
        """Check received records against expected ones, in order."""
        ok = self.check(len(seen) == len(expected),
                        f"{len(seen)} records, expected {len(expected)}")
        for got, want in zip(seen, expected):
            record = Record.unpack(got.beats)
            diff = differences(record, want.record)
            if diff:
                self.error(f"{want.label}: {'; '.join(diff)}")
                self.log.info("    seen %s", describe(record))
                self.log.info("    want %s", describe(want.record))
                ok = False
            else:
                self.log.info("  %s ok: %s", want.label, describe(record))
            if want.release is not None:
                high = want.release if want.release_max is None else want.release_max
                if not self.check(want.release <= got.presented <= high,
                                  f"{want.label}: first beat presented on cycle {got.presented}, "
                                  f"release {want.release}"
                                  + (f" to {high}" if high != want.release else "")):
                    ok = False
        return ok


    async def commit_many(self, carriers):
        """Commit several carriers' settings at one slot start."""
        bits = 0
        for carrier, settings in carriers.items():
            await self.program(carrier, settings)
            bits |= 1 << (4 + carrier)
        await self.write_ok(CTRL, bits)
        slot = await self.timebase.next_slot()
        ctrl = await self.read_ok(CTRL)
        self.check(not ctrl & bits, f"CTRL {ctrl:#x}: commit bits {bits:#x} still set")
        for carrier, settings in carriers.items():
            active = await self.read_ok(carrier_base(carrier) + ACTIVE + MODE_OFF)
            self.check(active == settings.words()[MODE_OFF],
                       f"active MODE of carrier {carrier} is {active:#x} after commit")
        await self.note_slot(slot)
        return slot

    async def commit_stretched(self, carriers, symbol_cycles):
        """Commit at the next start of a short slot, then stretch that slot's symbols.

        The timebase runs short symbols until the commit so that the wait is short,
        and the slot that copies the settings then lasts about 14 symbol_cycles.
        """
        slot = await self.commit_many(carriers)
        self.timebase.symbol_cycles = symbol_cycles
        return slot

    async def wait_until(self, cycle):
        if cycle > self.cycle:
            await ClockCycles(self.dut.clk, cycle - self.cycle)

    async def check_stream(self, start, expected, cycles, what, settle=100):
        """Wait for the expected records after index start, in release order, and compare."""
        expected = sorted(expected, key=lambda e: e.release)
        try:
            await self.wait_records(start + len(expected), cycles, what)
        except AssertionError:
            # Show what did arrive before failing
            self.compare(self.records[start:], expected)
            raise
        await ClockCycles(self.dut.clk, settle)
        self.check(len(self.records) == start + len(expected),
                   f"{what}: {len(self.records) - start} records, expected {len(expected)}")
        return self.compare(self.records[start:start + len(expected)], expected)

    async def run_lists(self, lists, label, stretch=1000):
        """Commit, send and check lists of (carrier, settings, region, sent, start offset).

        With stretch None the slot keeps the timebase's symbol length.
        """
        carriers = {c: s for c, s, *_ in lists}
        if stretch is None:
            slot = await self.commit_many(carriers)
        else:
            slot = await self.commit_stretched(carriers, stretch)
        expected = []
        for carrier, settings, region, sent, _ in lists:
            records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier,
                                  slot.count, f"carrier {carrier}")
            check_sent(settings, records, sent, f"carrier {carrier}")
            self.log.info("%s carrier %d: %s", label, carrier,
                          " ".join(STATUS_NAME[r.status] for r in records))
            expected += [Expected(r, slot.cycle + settings.deadline + 5 * j,
                                  f"carrier {carrier} record {j}") for j, r in enumerate(records)]
        start = len(self.records)
        for carrier, settings, region, _, offset in lists:
            await self.wait_until(slot.cycle + offset)
            trigger = await self.write_region(carrier, region)
            self.log.info("carrier %d trigger on cycle %d, D = %d", carrier, trigger,
                         slot.cycle + settings.deadline)
            assert trigger <= slot.cycle + offset + CCE_BEATS * len(region) + 20, \
                f"carrier {carrier}: region sent late"
        last = max(e.release for e in expected)
        await self.check_stream(start, expected, last - self.cycle + 400, label)
        return expected

    async def idle(self, cycles):
        """Let the block run for cycles with the per-cycle monitor and timebase stopped.

        The results stream is still watched through its valid, so a record in the
        gap is reported. Returns the simulator speed in cycles per second.
        """
        dut = self.dut
        self.monitor_task.cancel()
        if self.timebase.task is not None:
            self.timebase.task.cancel()
            self.timebase.task = None
            self.timebase.slot += 1
        dut.tb_strobe.value = 0
        await FallingEdge(dut.clk)
        began, wall = self.cycle, time.monotonic()
        gap = Timer(cycles * CLOCK_NS, "ns")
        fired = await First(gap, RisingEdge(dut.res_tvalid))
        if fired is not gap:
            self.error(f"cycle {self.cycle}: res_tvalid rose during the idle gap")
            await gap
        speed = (self.cycle - began) / max(time.monotonic() - wall, 1e-6)
        await FallingEdge(dut.clk)
        self._beats, self._presented, self._first, self._last_valid = [], None, None, 0
        self._last_data = None
        self.monitor_task = cocotb.start_soon(self.monitor())
        return speed

class Probe:
    """Read-only watch of the shared-unit signals inside tk_subsys.

    reads holds (cycle, bank, quarter, address) of every soft-bit read, commits
    (cycle, carrier, block cycle counter) of every list context handed to the
    output unit, triggers
    (cycle, carrier, bank) and dones (cycle, carrier, bank).
    """

    def __init__(self, env):
        self.env = env
        self.reads, self.commits, self.triggers, self.dones = [], [], [], []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        dut, subsys = env.dut, env.dut.u_subsys
        while True:
            await RisingEdge(dut.clk)
            if env.zero_step is None:
                continue
            cycle = env.cycle
            if env.bit(subsys.rrec_llrbuf_rd_valid):
                self.reads.append((cycle, int(subsys.rrec_llrbuf_rd_bank.value),
                                   int(subsys.rrec_llrbuf_rd_quarter.value),
                                   int(subsys.rrec_llrbuf_rd_addr.value)))
            if env.bit(subsys.sched_out_ctx_valid):
                self.commits.append((cycle, int(subsys.sched_out_ctx_carrier.value),
                                     int(subsys.sched_all_now.value)))
            if env.bit(subsys.llrbuf_sched_trigger_valid):
                self.triggers.append((cycle, int(subsys.llrbuf_sched_trigger_carrier.value),
                                      int(subsys.llrbuf_sched_trigger_bank.value)))
            if env.bit(subsys.sched_llrbuf_done_valid):
                self.dones.append((cycle, int(subsys.sched_llrbuf_done_carrier.value),
                                   int(subsys.sched_llrbuf_done_bank.value)))

    def reads_between(self, first, last):
        return [r for r in self.reads if first <= r[0] <= last]


def cce_beats(carrier, tag, llrs, beats=range(CCE_BEATS)):
    """(tuser, LLRs) beats of one CCE's LLRs under the CCE index tag."""
    llrs = [int(v) for v in llrs]
    return [(carrier << 7 | tag & 0x7F, llrs[LANES * b:LANES * b + LANES]) for b in beats]


def blocks_region(rng, noise, settings, blocks, cces, **noisy):
    """Noise over cces with DCI blocks on top.

    blocks holds (candidate, (first CCE, AL code, size index, RNTI index)); the
    result's sent list is what decode_slot takes.
    """
    region = {c: np.array([rng.randint(-20, 20) for _ in range(CCE_LLRS)]) for c in cces}
    sent = []
    for index, (cce, al_code, size_index, rnti) in blocks:
        payload, llrs = make_block(rng, noise, settings.sizes[size_index],
                                   settings.rntis[rnti], 1 << al_code, **noisy)
        place_dci(region, cce, llrs)
        sent.append((index, size_index, payload, rnti))
    return region, sent


def check_sent(settings, records, sent, label):
    """Every block placed in the region must be found by the model."""
    attempts = expand(settings)
    for cand, size_index, payload, rnti in sent:
        hits = [r for a, r in zip(attempts, records)
                if a.candidate == cand and a.size_index == size_index]
        assert hits, f"{label}: no attempt decodes candidate {cand} size {size_index}"
        for r in hits:
            assert r.status != STATUS["NOT_FOUND"] and r.payload[:r.size] == payload \
                and r.rnti_index == rnti, f"{label}: the model misses candidate {cand}"

def place_dci(region, first_cce, e_llrs):
    """Write a block's LLRs over CCEs first_cce onward."""
    al = len(e_llrs) // CCE_LLRS
    for k in range(al):
        region[first_cce + k] = np.asarray(e_llrs[CCE_LLRS * k:CCE_LLRS * (k + 1)])


def make_block(rng, noise, size, rnti, al, snr_db=None, scale=2.0, clip=LLR_SAT, bcast=False):
    """A DCI block's channel LLRs: noiseless at full scale, or BPSK over AWGN.

    With clip above 31 the noisy LLRs are only limited to the lane's 8 bits, so the
    block's own saturation is exercised.
    """
    payload = [rng.getrandbits(1) for _ in range(size)]
    _, e_bits = build_dci(payload, rnti, CCE_LLRS * al, bcast)
    if snr_db is None:
        llrs = clip * (1 - 2 * np.asarray(e_bits))
        return payload, np.clip(llrs, -128, 127)
    _, natural = bpsk_llrs(e_bits, snr_db, noise, scale, soft=True)
    return payload, np.clip(np.rint(scale * natural), -min(clip, 128), min(clip, 127)).astype(int)


def small_slot(rng, noise, rntis=None, sizes=(20, 36, 12, 0),
               blocks=((0, 1, 1, 3), (4, 0, 0, 5))):
    """A short list: blocks (first CCE, AL code, size index, RNTI index) on noise.

    Each block gets one candidate, and one more candidate looks at noise with no
    RNTI enabled, so it decodes to NOT_FOUND.
    """
    if rntis is None:
        rntis = rng.sample(range(1, 1 << 16), 8)
    region = {c: np.array([rng.randint(-20, 20) for _ in range(CCE_LLRS)]) for c in range(32)}
    sent, candidates = [], []
    for index, (cce, al_code, size_index, rnti) in enumerate(blocks):
        payload, llrs = make_block(rng, noise, sizes[size_index], rntis[rnti], 1 << al_code)
        place_dci(region, cce, llrs)
        sent.append((index, size_index, payload, rnti))
        candidates.append(Candidate(cce, al_code, 1 << size_index))
    candidates.append(Candidate(31, 0, 0b0001, 0x00))
    settings = Settings(deadline=0, sizes=list(sizes), rntis=rntis, candidates=candidates)
    return settings, region, sent


# Rounds of triggers against the window model
FIRST_BEAT_MIN = 150
SEND_GAP = 12
LEFT, CHECK, DECIDED = 0, 1, 2


@dataclass
class Trigger:
    """One region of a round, placed by the check cycle of its trigger.

    Cycles count from the round's slot start. plan is what the plan makes of the list
    when it passes its check ("admitted", "DEADLINE" or "UNDECIDED"), and decided gives
    the first and last cycle in which the plan can decide it. A list whose first
    possible decision is past its lead is rejected UNDECIDED by the lead.
    """
    carrier: int
    settings: Settings
    region: dict
    check: int
    label: str
    plan: str = "admitted"
    decided: tuple = None
    beats: int = None
    complete: set = None
    sent: list = ()
    deadline: int = None

    @property
    def length(self):
        return CCE_BEATS * len(self.region) if self.beats is None else self.beats

    @property
    def first(self):
        return self.check - timing.TRIGGER_CHECK - self.length + 1

    @property
    def due(self):
        return self.settings.deadline if self.deadline is None else self.deadline

    @property
    def count(self):
        return timing.attempt_count(self.settings.mode, [(c.valid, c.size_mask)
                                                         for c in self.settings.candidates])

    def frame(self, env):
        if self.beats is None:
            return env.region_frame(self.carrier, self.region)
        beats = []
        for cce in sorted(self.region):
            beats += cce_beats(self.carrier, cce, self.region[cce])
        return env.beats_frame(beats[:self.beats])


@dataclass
class Outcome:
    """Model result of one trigger. release is None for a check rejection that only
    counts into the carrier's waiting record."""
    reason: str
    decided: int
    release: int
    count: int = 0


def predict(triggers):
    """Model outcome of each trigger, in the order given.

    A plan decision known only to lie between two cycles is worked out at both, and the
    round must come out the same.
    """
    early = predict_at(triggers, 0)
    late = predict_at(triggers, 1)
    assert [(o.reason, o.release, o.count) for o in early] == \
        [(o.reason, o.release, o.count) for o in late], (
            f"the outcome depends on the plan's decision cycle: {early}, {late}")
    return early


def predict_at(triggers, bound, origin=0):
    """Model outcome of each trigger with the plan decisions taken at bound 0 or 1.

    The model runs on counter values origin + cycle modulo 2^32, and its cycles are given
    back from the slot start. Events stay ordered by their cycle from the slot start,
    because counter values do not sort across the wrap.
    """
    def counter(cycle):
        return (origin + cycle) & MASK32

    def relative(value):
        return (value - origin) & MASK32

    checks = [item.check for item in triggers]
    assert len(set(checks)) == len(checks), "two triggers checked in one cycle"
    release = timing.Release()
    events = [(item.check, CHECK, index) for index, item in enumerate(triggers)]
    heapq.heapify(events)
    outcomes = [None] * len(triggers)
    opened = {}
    last = 0
    while events:
        cycle, kind, index = heapq.heappop(events)
        last = max(last, cycle)
        item = triggers[index]
        deadline = counter(item.due)
        if kind == LEFT:
            release.advance(counter(cycle))
            release.list_left(item.carrier)
            continue
        if kind == DECIDED:
            assert release.reject_after_check(item.carrier, counter(cycle)) == deadline
            heapq.heappush(events, (item.due + RECORD_BEATS, LEFT, index))
            continue

        # Trigger check
        reason = release.check(item.carrier, counter(cycle), deadline, item.count)
        if reason is not None:
            outcomes[index] = Outcome(reason, cycle, None)
            if release.entries[item.carrier].check == counter(cycle):
                opened[item.carrier, counter(cycle)] = index
            continue
        plan, decided = item.plan, None
        if plan == "UNDECIDED":
            decided = timing.lead_cycle(deadline)
            assert item.decided is None or timing.before(decided, counter(item.decided[0])), (
                f"{item.label}: could be decided before its lead")
        elif item.decided is not None:
            plan, decided = timing.settle(deadline, counter(item.decided[bound]), item.plan)
        assert plan == "admitted" or decided is not None, f"{item.label}: no decision cycle"
        decided = cycle if decided is None else relative(decided)
        outcomes[index] = Outcome(plan, decided, item.due)
        if plan == "admitted":
            heapq.heappush(events, (item.due + RECORD_BEATS * item.count, LEFT, index))
        else:
            heapq.heappush(events, (decided, DECIDED, index))

    # Hand every waiting entry over
    release.advance(counter(last + (1 << 20)))
    for handover in release.handovers:
        index = opened.pop((handover.carrier, handover.entry.check))
        outcomes[index].release = relative(handover.release)
        outcomes[index].count = handover.entry.count
    assert not opened, f"entries never handed over: {opened}"
    return outcomes


def round_carriers(triggers, label):
    """{carrier: settings} of a round, one table per carrier."""
    carriers = {}
    for item in triggers:
        assert carriers.setdefault(item.carrier, item.settings) is item.settings, (
            f"{label}: carrier {item.carrier} has two tables")
    return carriers


def region_groups(triggers, label):
    """Regions in the order of their first beats, back to back where they touch."""
    ordered = sorted(triggers, key=lambda t: t.first)
    groups = [[ordered[0]]]
    for one, two in zip(ordered, ordered[1:]):
        if one.first + one.length == two.first:
            groups[-1].append(two)
            continue
        assert one.first + one.length + SEND_GAP <= two.first, (
            f"{one.label} and {two.label} meet on the LLR stream")
        groups.append([two])
    assert ordered[0].first >= FIRST_BEAT_MIN, f"{label}: first region too close to the slot"
    return groups


def round_end(triggers, outcomes):
    """Cycle from the slot start by which every region and record of a round is done."""
    ends = [o.release + RECORD_BEATS * (t.count if o.reason == "admitted" else 1)
            for t, o in zip(triggers, outcomes) if o.release is not None]
    return max(ends + [t.first for t in triggers]) + 200


async def send_groups(env, groups, slot):
    """Send each group of regions back to back from its first beat cycle in slot, and check
    the cycles of their last beats."""
    for group in groups:
        lasts = len(env.llr_lasts)
        await env.send_at([item.frame(env) for item in group], slot.cycle + group[0].first)
        seen = [cycle - slot.cycle for cycle, _ in env.llr_lasts[lasts:]]
        want = [item.check - timing.TRIGGER_CHECK for item in group]
        env.check(seen == want, f"{group[0].label}: last beats on {seen}, want {want}")
        assert env.timebase.latched_at(slot.cycle + group[-1].first) is slot, (
            f"{group[-1].label}: region falls in a later slot")


def round_records(triggers, outcomes, slot):
    """Expected records of a round, from its model outcomes."""
    expected = []
    for item, outcome in zip(triggers, outcomes):
        if outcome.release is None:
            continue
        if outcome.reason != "admitted":
            want = rejection(item.carrier, outcome.reason, slot.count, item.settings.list_log,
                             outcome.count)
            expected.append(Expected(want, slot.cycle + outcome.release,
                                     f"{item.label} {outcome.reason}"))
            continue
        view = {c: saturate(v) for c, v in item.region.items()}
        records = expect_list(item.settings, view, item.carrier, slot.count, item.label,
                              item.complete)
        check_sent(item.settings, records, item.sent, item.label)
        expected += [Expected(r, slot.cycle + outcome.release + RECORD_BEATS * j,
                              f"{item.label} record {j}") for j, r in enumerate(records)]
    return expected


async def run_round(env, triggers, label):
    """Commit the carriers, send every region on its cycle and check every record on its
    cycle. Returns the slot and the model outcomes."""
    dut = env.dut
    carriers = round_carriers(triggers, label)
    groups = region_groups(triggers, label)

    outcomes = predict(triggers)
    for item, outcome in zip(triggers, outcomes):
        where = "none of its own" if outcome.release is None else \
            f"from D{outcome.release - item.due:+d}"
        dut._log.info("%s: check at D%+d, model %s decided at D%+d, records %s", item.label,
                      item.check - item.due, outcome.reason, outcome.decided - item.due, where)
    end = round_end(triggers, outcomes)
    # The commit's reads take a few short symbols, so the stretch counts on half a slot
    short = env.timebase.symbol_cycles
    slot = await env.commit_stretched(carriers, end // (SYMBOLS // 2) + 1)
    expected = round_records(triggers, outcomes, slot)

    start = len(env.records)
    await send_groups(env, groups, slot)
    last = max(e.release for e in expected)
    await env.check_stream(start, expected, last - env.cycle + 300, label)
    env.timebase.symbol_cycles = short
    env.assert_clean()
    return slot, outcomes


def entry_case(prefix, timeout_ms):
    """Decorator that registers a test, unless the run is a manifest entry named prefix plus
    the name of another test. The manifest can give each test of a module its own entry, so
    that the tests run side by side."""
    entry = pathlib.Path(os.environ.get("TK_BUILD_DIR", "")).name

    def case(function):
        if entry.startswith(prefix) and entry[len(prefix):] != function.__name__:
            return function
        return cocotb.test(timeout_time=timeout_ms, timeout_unit="ms")(function)
    return case


async def start_env(dut, seed, symbol_cycles, watchdog, what):
    """A reset TopEnv with its timebase and watchdog running, and the test's random sources."""
    env = TopEnv(dut, symbol_cycles=symbol_cycles, seed=seed)
    await env.reset()
    env.timebase.start()
    env.start_watchdog(watchdog, what)
    return env, random.Random(seed), np.random.default_rng(seed)


async def commit_small_slot(env, carrier, rng, noise):
    """Commit a short list with a deadline that its plan meets; returns it with its slot."""
    settings, region, sent = small_slot(rng, noise)
    settings.deadline = env.deadline_for(settings)
    slot = await env.commit(carrier, settings)
    return settings, region, sent, slot


class HeldSwap:
    """A list whose region spans the slot start at which a commit of new settings is due."""

    REFUSED = {THRESHOLD_OFF: 0x456, rnti_offset(3): 0x1ABCD, cand_offset(0): 0x8000_1100}

    def __init__(self, rng, noise, slot_cycles):
        self.slot_cycles = slot_cycles
        rntis = rng.sample(range(1, 1 << 16), 8)
        self.old = Settings(deadline=0, sizes=[24, 40, 0, 0], rntis=rntis, list_log=2,
                            candidates=[Candidate(0, 1, 0b0011), Candidate(4, 2, 0b0001)])
        self.region, self.sent = blocks_region(rng, noise, self.old,
                                               [(0, (0, 1, 1, 3)), (1, (4, 2, 0, 6))], range(32))
        self.old.deadline = Planner().admit(slot_cycles + 200 + PLAN_LEAD, self.old, slack=100)
        self.new = Settings(deadline=0, sizes=[32, 48, 0, 0],
                            rntis=rng.sample(range(1, 1 << 16), 8), list_log=3, threshold=0x123,
                            candidates=[Candidate(8, 1, 0b0001), Candidate(0, 2, 0b0010, 0x3C)])

    async def run(self, env, carrier, slot0, delays, note_slot):
        """Send the old list's region from 100 cycles before the strobe that ends slot0 to 123
        after it, so that the committed swap is held, with a refused shadow write delays[i]
        cycles after the strobe. note_slot(slot) checks the held slot start."""
        dut = env.dut
        old, new = self.old, self.new
        base = carrier_base(carrier)
        records = expect_list(old, {c: saturate(v) for c, v in self.region.items()}, carrier,
                              slot0.count, "held list")
        check_sent(old, records, self.sent, "held list")
        dut._log.info("model: %s", " ".join(STATUS_NAME[r.status] for r in records))

        # Start the region before the strobe
        strobe = slot0.cycle + self.slot_cycles
        start = len(env.records)
        sender = cocotb.start_soon(env.send_at(env.region_frame(carrier, self.region),
                                               strobe - 100))

        # Write the shadow copy inside the hold
        responses = []
        for (offset, value), delay in zip(self.REFUSED.items(), delays):
            cycle = strobe + delay
            resp = await env.write_at(base + offset, value, cycle)
            dut._log.info("shadow write to 0x%03x seen from cycle %d: %s", offset, cycle, resp)
            responses.append((offset, cycle, resp))
        commit = (await env.read_ok(CTRL)) >> (4 + carrier) & 1
        active = await env.read_ok(base + ACTIVE + THRESHOLD_OFF)
        during = env.cycle
        first = await sender
        trigger = env.llr_lasts[-1][0]
        slot1 = env.timebase.slots[-1]
        dut._log.info("region on cycles %d to %d, slot start on cycle %d, checked on cycle %d",
                      first, trigger, slot1.cycle, during)
        env.check(first < slot1.cycle == strobe and during < trigger,
                  "the writes did not fall inside the hold")
        await note_slot(slot1)
        for offset, cycle, resp in responses:
            env.check(resp == AxiResp.SLVERR,
                      f"shadow write to 0x{offset:03x} on cycle {cycle} got {resp}, want SLVERR")
        env.check(commit == 1, "CTRL.COMMIT cleared while the swap is held")
        env.check(active == old.threshold, f"active THRESHOLD {active:#x} during the hold")

        # Wait for the swap after the expansion, then compare both copies
        for _ in range(50):
            if not (await env.read_ok(CTRL)) >> (4 + carrier) & 1:
                break
        words = new.words()
        active = await env.read_words(base + ACTIVE, words)
        shadow = await env.read_words(base, words)
        for name, seen in (("active", active), ("shadow", shadow)):
            wrong = [f"0x{o:03x} {seen[o]:#x} (want {w:#x})" for o, w in words.items()
                     if seen[o] != w]
            env.check(not wrong, f"{name} copy after the swap: " + "; ".join(wrong[:6]))

        # Check that the held list keeps the old table and slot
        expected = [Expected(r, slot0.cycle + old.deadline + RECORD_BEATS * j, f"record {j}")
                    for j, r in enumerate(records)]
        await env.check_stream(start, expected,
                               expected[-1].release - env.cycle + self.slot_cycles + 400,
                               "held list")


def find_gates(scope, path=""):
    """{path: handle} of every clock-gate instance u_gate_* below scope."""
    gates = {}
    for child in scope:
        name = child._name
        if isinstance(child, HierarchyArrayObject):
            for element in child:
                gates.update(find_gates(element, f"{path}{element._name}."))
        elif isinstance(child, HierarchyObject):
            # Take a gate by its ports too, so that a misnamed one is still seen
            if name.startswith("u_gate_") or (hasattr(child, "clk_gated")
                                              and hasattr(child, "test_enable")):
                gates[f"{path}{name}"] = child
            else:
                gates.update(find_gates(child, f"{path}{name}."))
    return gates


def core_scope(dut, core):
    return dut.g_core[core].u_core


class GateWatch:
    """Pulses of every gated clock below each core, with the core's handshakes.

    Between start() and stop() it collects the cycle of every rising edge of each
    watched gate's clk_gated, and per cycle the start handshake, done, attempt-pending
    flag and channel and set writes of each core, sampled before the edge.
    """

    def __init__(self, env, cores=2, gates=True):
        self.env = env
        self.cores = cores
        self.gates = {}
        for core in range(cores if gates else 0):
            found = find_gates(core_scope(env.dut, core))
            env.log.info("core %d: %d clock gates", core, len(found))
            for path, handle in found.items():
                self.gates[core, path] = handle
        self.pulses = {}
        self.cycles = []
        self.tasks = []

    def names(self, core, match=None):
        return sorted(p for c, p in self.gates if c == core and (match is None or match(p)))

    def net(self, name):
        dut = self.env.dut
        for scope in (dut, dut.u_subsys):
            if hasattr(scope, name):
                return getattr(scope, name)
        raise AssertionError(f"no net {name} in tk_top or tk_subsys")

    async def count(self, key, handle):
        while True:
            await RisingEdge(handle.clk_gated)
            self.pulses[key].append(self.env.cycle)

    async def sample(self):
        env = self.env
        nets = {name: self.net(name) for name in (
            "sched_core_start_valid", "core_sched_start_ready", "core_out_done_valid",
            "sched_core_pending", "rrec_core_wr_valid", "fset_core_wr_valid")}
        while True:
            await RisingEdge(env.dut.clk)
            values = {name: env.bit(net) for name, net in nets.items()}
            start = values["sched_core_start_valid"] & values["core_sched_start_ready"]
            self.cycles.append((env.cycle, start, values["core_out_done_valid"],
                                values["sched_core_pending"],
                                values["rrec_core_wr_valid"] | values["fset_core_wr_valid"]))

    def start(self, keys=None):
        """Watch the gates of keys (every gate by default) from the next edge on."""
        self.stop()
        self.pulses = {key: [] for key in (self.gates if keys is None else keys)}
        self.cycles = []
        self.tasks = [cocotb.start_soon(self.count(key, self.gates[key])) for key in self.pulses]
        self.tasks.append(cocotb.start_soon(self.sample()))

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    def busy_cycles(self, core, since=None):
        """Cycles of this core's flags: (cycle, start, done, pending, written)."""
        return [(c, s >> core & 1, d >> core & 1, p >> core & 1, w >> core & 1)
                for c, s, d, p, w in self.cycles if since is None or c >= since]
