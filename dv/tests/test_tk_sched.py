"""tk_sched against the planning model"""

import copy
import functools
import os
import random
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from tkmodel.construction import RM_CODES, construct
from tkmodel.timing import (ADMIT_LEAD, MASK32, RECORD_BEATS, SET_GEN, SET_LOAD,
                            TRIGGER_CHECK, TURNAROUND, Plan, Release, attempt_count, before,
                            cached_commit, lead_cycle, rrec_cycles)

CLOCK_NS = 10
CARRIERS = 4
CANDIDATES = 48
OUT_PREP = 8
DISPATCH_LEAD = 4
ENTRIES = 4
LIST_LOGS = 4
COST_W = 14
BANKS = 2
WINDOW_CCES = 128
ALL_COMPLETE = (1 << WINDOW_CCES) - 1

# List-done of a list that needs no read, and after the last read otherwise
DONE_PROMPT = 4

# Cycles for the in-flight flag to follow a rejection or the output unit's list-done
FLAG_LAG = 2

# A trigger reaches the scheduler two cycles after its llr_tlast beat
CHECK_DELAY = TRIGGER_CHECK - 2

# Reasons decided at the check, whose records wait in the carrier's rejection entry
CHECK_REASONS = ("NO_SLOT", "IN_FLIGHT", "LATE_TRIGGER", "EMPTY", "TOO_MANY", "WINDOW")

# A list rejection note waits behind the notes of the other carriers and its own check notice
LIST_REJECT_LAG = CARRIERS + 1

# Only for diagnosis: lets later checks run past a start that is late by a few cycles
START_SLACK = int(os.environ.get("TK_START_SLACK", 0))

MODE_BLIND, MODE_KNOWN, MODE_BCAST = 0, 1, 2
REASONS = {"NO_SLOT": 1, "LATE_TRIGGER": 2, "DEADLINE": 3, "IN_FLIGHT": 4, "WINDOW": 5,
           "EMPTY": 6, "TOO_MANY": 7, "K_OVER_E": 8, "CCE_RANGE": 9, "AL": 10, "SIZE": 11,
           "INCOMPLETE": 12, "UNDECIDED": 13}
REASON_NAMES = {v: k for k, v in REASONS.items()}

# Packed layouts, most significant field first
CFG_FIELDS = [("enable", 1), ("mode", 2), ("list_log", 2), ("early_term", 1),
              ("window_base", 2), ("window_count", 3), ("deadline_offset", 32),
              ("threshold", 16), ("sizes", 32), ("rnti_enable", 8), ("rnti", 128)]
CTX_FIELDS = [("mode", 2), ("list_log", 2), ("early_term", 1), ("deadline", 32),
              ("threshold", 16), ("rnti_enable", 8), ("rnti", 128), ("timestamp", 32),
              ("attempt_count", 7), ("window_base", 2), ("window_count", 3)]
ATTEMPT_FIELDS = [("cand_index", 6), ("size_index", 2), ("first_cce", 7), ("al_code", 3),
                  ("payload_size", 8), ("rnti_mask", 8), ("invalid_reason", 4),
                  ("predicted", 14)]
KEY_FIELDS = [("bcast", 1), ("k", 8), ("e", 11)]
RREC_FIELDS = [("core", 1), ("bank", 1), ("window_base", 2), ("first_cce", 7), ("al_code", 3),
               ("code_log", 4), ("rm_mode", 2), ("e", 11)]
JOB_FIELDS = [("carrier", 2), ("attempt", 6), ("mode", 2), ("list_log", 2), ("early_term", 1),
              ("rnti_mask", 8), ("rnti", 128), ("predicted", 14)]
JOB_W = sum(w for _, w in JOB_FIELDS)


def width(fields):
    return sum(w for _, w in fields)


CFG_W = width(CFG_FIELDS)


def pack(fields, values):
    word = 0
    for name, w in fields:
        word = (word << w) | (int(values.get(name, 0)) & ((1 << w) - 1))
    return word


def unpack(fields, word):
    out = {}
    shift = width(fields)
    for name, w in fields:
        shift -= w
        out[name] = (word >> shift) & ((1 << w) - 1)
    return out


def cand(first_cce=0, al_code=0, size_mask=1, rnti_mask=0xFF, valid=1):
    return ((valid & 1) << 31) | ((rnti_mask & 0xFF) << 16) | ((size_mask & 0xF) << 12) \
        | ((al_code & 7) << 7) | (first_cce & 0x7F)


def cand_fields(word):
    return dict(valid=word >> 31 & 1, rnti_mask=word >> 16 & 0xFF, size_mask=word >> 12 & 0xF,
                al_code=word >> 7 & 7, first_cce=word & 0x7F)


def key_word(bcast, k, e):
    return (int(bcast) << 19) | ((k & 0xFF) << 11) | (e & 0x7FF)


@functools.lru_cache(maxsize=None)
def code_of(k, e, bcast):
    return construct(k, e, bcast=bcast)


def lowest_bit(mask):
    return mask & -mask


def default_cfg(carrier):
    return dict(enable=1, mode=MODE_BLIND, list_log=3, early_term=0, window_base=carrier,
                window_count=1, deadline_offset=20000, threshold=0x7FFF,
                sizes=[40, 60, 100, 0], rnti_enable=0x0F,
                rnti=[0x1000 + 0x111 * carrier + r for r in range(8)])


def cfg_word(cfg):
    values = dict(cfg)
    values["sizes"] = sum((s & 0xFF) << (8 * i) for i, s in enumerate(cfg["sizes"]))
    values["rnti"] = sum((r & 0xFFFF) << (16 * i) for i, r in enumerate(cfg["rnti"]))
    return pack(CFG_FIELDS, values)


def model_lengths(code):
    """Decode length of a set for each list size, from the model's walk."""
    return [code.cycles(log) for log in range(LIST_LOGS)]


def expand(cfg, table, window=None, complete=ALL_COMPLETE, lengths=model_lengths):
    """Attempts of one list in expansion order, or a rejection reason.

    window is the (base, count) copied at the trigger and complete the flags of the list's
    bank, bit 32 q + c for CCE c of quarter q.
    """
    base, count = window if window is not None else (cfg["window_base"], cfg["window_count"])
    mode = cfg["mode"]
    bcast = mode == MODE_BCAST
    picks = []
    if mode in (MODE_KNOWN, MODE_BCAST):
        entry = cand_fields(table[0])
        enabled = [s for s in range(4) if entry["size_mask"] >> s & 1]
        if entry["valid"] and enabled:
            mask = 0 if bcast else lowest_bit(entry["rnti_mask"] & cfg["rnti_enable"])
            picks.append((0, enabled[0], entry, mask))
    else:
        for index in range(CANDIDATES):
            entry = cand_fields(table[index])
            if not entry["valid"]:
                continue
            for s in range(4):
                if entry["size_mask"] >> s & 1:
                    picks.append((index, s, entry, entry["rnti_mask"] & cfg["rnti_enable"]))
    if not picks:
        return "EMPTY", []

    attempts = []
    for number, (index, s, entry, mask) in enumerate(picks):
        size = cfg["sizes"][s]
        al = 1 << entry["al_code"]
        e = 108 * al
        k = size + 24 if bcast else max(size, 12) + 24
        if size == 0 or size > 140:
            reason = "SIZE"
        elif entry["al_code"] > 4:
            reason = "AL"
        elif entry["first_cce"] + al > 32 * count:
            reason = "CCE_RANGE"
        elif k > e:
            reason = "K_OVER_E"
        elif any(not complete >> (32 * base + entry["first_cce"] + i) & 1 for i in range(al)):
            reason = "INCOMPLETE"
        else:
            reason = None
        attempt = dict(number=number, cand_index=index, size_index=s,
                       first_cce=entry["first_cce"], al_code=entry["al_code"], payload_size=size,
                       rnti_mask=mask, invalid=reason, al=al, k=k, e=e, bcast=bcast)
        if reason is None:
            code = code_of(k, e, bcast)
            cycles = int(lengths(code)[cfg["list_log"]])
            attempt.update(key=key_word(bcast, k, e), cycles=cycles, code_log=code.n,
                           rm=RM_CODES[code.rm], n_code=code.N)
        attempts.append(attempt)
    return None, attempts


def table_count(cfg, table):
    """Attempt count of the trigger check, from the table and size masks alone."""
    entries = [cand_fields(word) for word in table]
    return attempt_count(cfg["mode"], [(e["valid"], e["size_mask"]) for e in entries])


class List:
    """One trigger and everything expected of it."""

    def __init__(self, ident, carrier, bank, cycle):
        self.ident, self.carrier, self.bank, self.cycle = ident, carrier, bank, cycle
        self.cfg = self.table = None
        self.outcome = None          # expected trigger-check or expansion rejection
        self.attempts = []
        self.valid = []
        self.predictions = []        # fset answers in attempt order of the valid attempts
        self.resolved = None         # "admitted" or a reason
        self.event = None            # cycle of the ctx or reject event
        self.done = []               # list-done cycles
        self.flushed = False
        self.deadline = None
        self.left = None
        self.slot_count = 0
        self.window = None
        self.plan = None
        self.items = []
        self.expanding = 0
        self.walk_last = None        # candidate index of the last attempt the table walk takes
        self.cand_read = -1          # highest candidate index read for this list
        self.walked_at = None        # cycle of the walk's read of that last candidate
        self.check = None            # cycle of the trigger check
        self.checked = False
        self.lead = None             # D - ADMIT_LEAD
        self.lead_missed = False
        self.held_request = False
        self.count = 0               # attempt count of the trigger check
        self.shrunk = False          # window cut to the first record in the model
        self.cut = None              # cycle in which a DEADLINE list gave its window back
        self.flag_low = []           # cycles before the check with the in-flight flag low

    def name(self):
        return f"list {self.ident} (carrier {self.carrier}, trigger at {self.cycle})"


class Item:
    """One admitted valid attempt on its way through dispatch."""

    def __init__(self, lst, attempt, planned, prediction):
        self.list, self.attempt, self.planned, self.prediction = lst, attempt, planned, prediction
        self.rrec_at = self.rrec_done = self.load_at = self.load_done = None
        self.start = None


class Bench:
    """Scheduler with behavioural neighbours, stepped one cycle at a time."""

    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.errors = []
        self.limit = 0
        self.wall = time.monotonic()
        self.handles = {}
        self.written = {}
        self.cfg = [default_cfg(c) for c in range(CARRIERS)]
        self.table = [[None] * CANDIDATES for _ in range(CARRIERS)]
        self.written_table = [[0] * CANDIDATES for _ in range(CARRIERS)]
        self.cfg_dirty = True
        self.table_writes = []
        self.live = False
        self.verbose = bool(os.environ.get("TK_VERBOSE"))
        self.now = 0
        self.pending_trigger = None
        self.pending_strobe = None
        self.pending_flush = False

        # neighbour settings
        self.pred_latency = lambda hit: self.rng.randint(2, 12)
        self.load_latency = lambda pinned: SET_LOAD if pinned else SET_GEN + SET_LOAD
        self.rrec_latency = lambda attempt: rrec_cycles(attempt["al"], attempt["n_code"])
        self.release_ready_p = 1.0
        self.list_reject_ready_p = 1.0
        self.hold_ready = False
        self.sink_hold = False
        self.next_bank = [0] * CARRIERS
        self.complete = [ALL_COMPLETE] * BANKS
        self.lengths = model_lengths
        self.region_slot = [None] * CARRIERS
        self.region_open = [False] * CARRIERS
        self.pending_region = None
        self.reset_state()
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    def log(self, text):
        print(f"[{self.name} {time.monotonic() - self.wall:6.1f}s cycle {self.now}] {text}",
              flush=True)

    def error(self, text):
        if len(self.errors) < 200:
            self.errors.append(f"cycle {self.now}: {text}")
        if len(self.errors) <= 20:
            print(f"ERROR cycle {self.now}: {text}", flush=True)

    # -- signal access

    def h(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        return handle

    def get(self, name):
        raw = self.h(name).value
        if not raw.is_resolvable:
            self.error(f"{name} is {raw}")
            return 0
        return int(raw)

    def put(self, name, value):
        value = int(value)
        if self.written.get(name) != value:
            self.h(name).value = value
            self.written[name] = value

    # -- state

    def reset_state(self):
        self.plan = Plan(keep_core_started=True)
        self.release = Release(CARRIERS)
        self.handovers_seen = 0
        self.out_entries = [None] * CARRIERS
        self.lists = []
        self.slot_seen = False
        self.slot_cycle = 0
        self.slot_count = 0
        self.closed_at = [None] * CARRIERS
        self.items = []
        self.rrec_ptr = 0
        self.load_ptr = 0
        self.core_queue = [[], []]
        self.core_last = [None, None]
        self.releases = []
        self.release_last_handshake = None
        self.release_log = []
        self.started_plans = 0
        self.pending_core_plans = 0
        self.flag_wrong = [None] * CARRIERS
        self.ready_history = {}
        self.reject_pulses = [0] * CARRIERS
        self.reject_events = [0] * CARRIERS
        self.decode_pulses = [0, 0]
        self.starts = [0, 0]
        self.hold_first_low = {}
        self.table_seen = [None] * CARRIERS
        self.merge_meets = 0
        self.reset_neighbours()

    def reset_neighbours(self):
        self.cache_keys = [None] * ENTRIES
        self.pins = [0] * ENTRIES
        self.lru = []
        self.pred_pending = None
        self.load_pending = None
        self.rrec_pending = None
        self.core_done = [None, None]
        self.core_started_at = [None, None]
        self.out_queue = []
        self.out_free = 0
        self.out_done_at = {}
        self.drive_state = {}

    # -- stimulus

    def set_cfg(self, carrier, **fields):
        self.cfg[carrier].update(fields)
        self.cfg_dirty = True

    def load_table(self, carrier, entries):
        entries = list(entries) + [0] * (CANDIDATES - len(entries))
        for index, word in enumerate(entries):
            if self.table[carrier][index] != word:
                self.table_writes.append((carrier, index, word))
            self.table[carrier][index] = word

    async def settle_tables(self):
        while self.table_writes or self.cfg_dirty:
            await self.step()

    async def slot_start(self, count, symbol=0):
        self.pending_strobe = ((count << 4) | symbol) & MASK32
        await self.step()

    async def region(self, carrier):
        """First beat of a carrier's region, which fixes the region's slot."""
        self.pending_region = carrier
        self.region_open[carrier] = True
        await self.step()

    async def trigger(self, carrier, bank=None, at=None, window=None):
        """Last beat of a region. A region that was not opened opens the cycle before."""
        lead = 0 if self.region_open[carrier] else 1
        if at is not None:
            while before((self.now + 1 + lead) & MASK32, at):
                await self.step()
        if lead:
            await self.region(carrier)
        if bank is None:
            bank = self.next_bank[carrier]
        self.next_bank[carrier] = bank ^ 1
        if window is None:
            window = (self.cfg[carrier]["window_base"], self.cfg[carrier]["window_count"])
        self.pending_trigger = (carrier, bank, window)
        self.region_open[carrier] = False
        await self.step()
        return self.lists[-1]

    async def flush(self):
        self.pending_flush = True
        await self.step()

    # -- stepping

    async def reset(self, cycles=4):
        self.live = False
        self.put("rst_n", 0)
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.put("rst_n", 1)
        await FallingEdge(self.dut.clk)
        await ReadOnly()
        self.now = self.get("sched_all_now")
        if self.now > 1:
            self.error(f"cycle counter reads {self.now} in the first cycle after reset")
        self.reset_state()
        self.live = True

    def idle_inputs(self):
        for name in ["flush", "tb_strobe", "tb_count", "table_we", "table_carrier", "table_index",
                     "table_data", "llrbuf_sched_trigger_valid", "llrbuf_sched_trigger_carrier",
                     "llrbuf_sched_trigger_bank", "llrbuf_sched_trigger_window_base",
                     "llrbuf_sched_trigger_window_count", "llrbuf_sched_region_valid",
                     "llrbuf_sched_region_carrier", "fset_sched_pred_ready",
                     "fset_sched_pred_valid", "fset_sched_pred_code_log", "fset_sched_pred_rm",
                     "fset_sched_pred_cycles", "fset_sched_pred_entry", "fset_sched_pred_pinned",
                     "fset_sched_load_ready", "fset_sched_load_done", "rrec_sched_ready",
                     "rrec_sched_done", "core_sched_start_ready", "core_sched_busy",
                     "out_sched_release_ready", "out_sched_list_done_valid",
                     "out_sched_list_done_carrier", "out_sched_list_reject_ready"]:
            self.put(name, 0)
        self.put("llrbuf_sched_complete", self.complete_word())
        self.put("cfg_flat", sum(cfg_word(self.cfg[c]) << (CFG_W * c) for c in range(CARRIERS)))
        self.put_counts()
        self.cfg_dirty = False

    def put_counts(self):
        # Attempt counts of the tables and modes as driven, as the register block gives them
        counts = [table_count(self.cfg[c], self.written_table[c]) for c in range(CARRIERS)]
        self.put("attempt_count_flat", sum(n << (8 * c) for c, n in enumerate(counts)))

    def complete_word(self):
        return sum(flags << (WINDOW_CCES * bank) for bank, flags in enumerate(self.complete))

    async def step(self):
        await FallingEdge(self.dut.clk)
        cur = (self.now + 1) & MASK32
        if self.limit and not before(cur, self.limit):
            raise AssertionError(f"watchdog: cycle {cur} reached the limit {self.limit}")
        self.drive(cur)
        await ReadOnly()
        now = self.get("sched_all_now")
        if now != cur:
            self.error(f"cycle counter reads {now}, expected {cur}")
        self.now = cur
        self.monitor(cur)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, cycles, what):
        start = self.now
        while not condition():
            if (self.now - start) & MASK32 > cycles:
                self.dump()
                raise AssertionError(f"watchdog: {what} not seen within {cycles} cycles")
            await self.step()

    async def idle(self, cycles):
        """Let the clock run without stepping the testbench; everything must be quiet."""
        if not self.quiet():
            raise AssertionError("idle gap asked for while work is pending")
        # Readies stay low so that a stray request holds its valid and is seen afterwards
        await FallingEdge(self.dut.clk)
        for name in ["fset_sched_pred_ready", "fset_sched_load_ready", "rrec_sched_ready",
                     "core_sched_start_ready", "out_sched_release_ready"]:
            self.put(name, 0)
        pulses = self.get("tb_pulses")
        await Timer(CLOCK_NS * (cycles - 2) + 2, unit="ns")
        await FallingEdge(self.dut.clk)
        await ReadOnly()
        now = self.get("sched_all_now")
        expected = (self.now + cycles) & MASK32
        if now != expected:
            self.error(f"cycle counter reads {now} after an idle gap of {cycles}, "
                       f"expected {expected}")
        self.now = now
        if self.get("tb_pulses") != pulses:
            self.error(f"{self.get('tb_pulses') - pulses} event pulses during the idle gap")
        for name in ["sched_fset_pred_valid", "sched_fset_load_valid", "sched_rrec_valid",
                     "sched_core_start_valid", "sched_out_release_valid"]:
            if self.get(name):
                self.error(f"{name} high after an idle gap with nothing to do")

    def dump(self):
        names = ["sched_fset_pred_valid", "sched_fset_load_valid", "sched_rrec_valid",
                 "sched_core_start_valid", "sched_out_release_valid", "sched_regs_in_flight",
                 "sched_regs_expanding"]
        self.log("state: " + ", ".join(f"{n}={self.get(n)}" for n in names))
        for lst in self.lists:
            self.log(f"  {lst.name()}: outcome {lst.outcome}, resolved {lst.resolved}, "
                     f"predictions {len(lst.predictions)}/{len(lst.valid)}, done {lst.done}, "
                     f"left {lst.left}")
        self.log(f"  releases waiting {[(r['carrier'], r['attempt'], sorted(r['cycles'])[:2]) for r in self.releases]}")
        self.log(f"  items {[(i.attempt['number'], i.rrec_at, i.load_at, i.start) for i in self.items]}")

    def quiet(self):
        return (not self.pending_work() and self.pred_pending is None
                and self.load_pending is None and self.rrec_pending is None
                and not self.out_queue and self.quiet_cores())

    def quiet_cores(self):
        return all(c is None or not before(self.now, c) for c in self.core_done)

    def pending_work(self):
        for lst in self.lists:
            if lst.flushed:
                continue
            if lst.resolved is None or not lst.done:
                return True
        if any(item.start is None for item in self.items):
            return True
        if self.releases or self.out_queue:
            return True
        if any(entry is not None for entry in self.release.entries):
            return True
        return any(self.open_list(c) is not None for c in range(CARRIERS))

    def open_list(self, carrier, before_list=None):
        # A list that passed its check is in flight until its last record has left, its
        # rejection record included. A trigger rejected at its check never is.
        for lst in self.lists:
            if lst is before_list:
                return None
            if lst.carrier != carrier or lst.flushed or lst.left is not None:
                continue
            if lst.checked and lst.outcome is not None:
                continue
            if lst.resolved in (None, "admitted", "DEADLINE", "UNDECIDED"):
                return lst
        return None

    async def drain(self, cycles, what="the lists to finish"):
        await self.run_until(lambda: not self.pending_work() and not self.out_queue,
                             cycles, what)
        await self.run(8)

    # -- drive one cycle

    def drive(self, cur):
        rng = self.rng
        self.put("flush", self.pending_flush)
        flushing = self.pending_flush

        # timebase
        self.strobe_now = self.pulse(self.pending_strobe, "tb_strobe", "tb_count")
        self.pending_strobe = None

        # settings and table
        counts_due = self.cfg_dirty
        if self.cfg_dirty:
            self.put("cfg_flat", sum(cfg_word(self.cfg[c]) << (CFG_W * c)
                                     for c in range(CARRIERS)))
            self.cfg_dirty = False
        if self.table_writes:
            carrier, index, word = self.table_writes.pop(0)
            self.put("table_we", 1)
            self.put("table_carrier", carrier)
            self.put("table_index", index)
            self.put("table_data", word)
            self.written_table[carrier][index] = word
            counts_due = True
        else:
            self.put("table_we", 0)
        if counts_due:
            self.put_counts()

        # region, complete flags and trigger
        self.region_now = self.pulse(self.pending_region, "llrbuf_sched_region_valid",
                                     "llrbuf_sched_region_carrier")
        self.pending_region = None
        self.put("llrbuf_sched_complete", self.complete_word())
        if self.pending_trigger is not None:
            carrier, bank, window = self.pending_trigger
            self.put("llrbuf_sched_trigger_valid", 1)
            self.put("llrbuf_sched_trigger_carrier", carrier)
            self.put("llrbuf_sched_trigger_bank", bank)
            self.put("llrbuf_sched_trigger_window_base", window[0])
            self.put("llrbuf_sched_trigger_window_count", window[1])
            self.trigger_now = self.pending_trigger
            self.pending_trigger = None
        else:
            self.put("llrbuf_sched_trigger_valid", 0)
            self.trigger_now = None

        hold = self.hold_ready or flushing

        # frozen-set generator: prediction answers
        answer = self.pred_pending
        if answer is not None and answer["at"] == cur:
            self.put("fset_sched_pred_valid", 1)
            self.put("fset_sched_pred_code_log", answer["code_log"])
            self.put("fset_sched_pred_rm", answer["rm"])
            self.put("fset_sched_pred_cycles",
                     sum((c & ((1 << COST_W) - 1)) << (COST_W * log)
                         for log, c in enumerate(answer["cycles"])))
            self.put("fset_sched_pred_entry", answer["entry"])
            self.put("fset_sched_pred_pinned", answer["pinned"])
            self.pred_pending = None
            self.pred_ready = 0
        else:
            self.put("fset_sched_pred_valid", 0)
            self.pred_ready = int(self.pred_pending is None and not hold)
        self.put("fset_sched_pred_ready", self.pred_ready)

        # frozen-set generator: loads
        self.load_pending, self.load_ready = self.finish_job(
            self.load_pending, cur, hold, "fset_sched_load_done", "fset_sched_load_ready")

        # rate recovery
        self.rrec_pending, self.rrec_ready = self.finish_job(
            self.rrec_pending, cur, hold, "rrec_sched_done", "rrec_sched_ready")

        # cores
        ready = busy = 0
        for core in range(2):
            done = self.core_done[core]
            running = done is not None and not before(done, cur) \
                and before(self.core_started_at[core], cur)
            if running:
                busy |= 1 << core
            elif not hold and (done is None or before(done, cur)):
                ready |= 1 << core
        self.core_ready = ready
        self.put("core_sched_start_ready", ready)
        self.put("core_sched_busy", busy)

        # output unit
        out_ready = int(not hold and rng.random() < self.release_ready_p)
        self.release_ready = out_ready
        self.ready_history[cur] = out_ready
        self.put("out_sched_release_ready", out_ready)
        self.list_reject_ready = int(not hold and rng.random() < self.list_reject_ready_p)
        self.put("out_sched_list_reject_ready", self.list_reject_ready)
        done = self.out_done_at.pop(cur, None)
        self.put("out_sched_list_done_valid", done is not None)
        self.put("out_sched_list_done_carrier", done[0] if done else 0)
        self.out_done_now = done
        self.pending_flush = False

    def pulse(self, value, valid, data):
        # Drive a one-cycle valid with its data, and return the value driven or None
        self.put(valid, value is not None)
        if value is not None:
            self.put(data, value)
        return value

    def finish_job(self, pending, cur, hold, done, ready):
        # Pulse done on the job's end cycle, and be ready while no job runs and nothing holds
        finished = pending is not None and pending == cur
        self.put(done, finished)
        if finished:
            pending = None
        free = int(pending is None and not hold)
        self.put(ready, free)
        return pending, free

    # -- monitor one cycle

    def monitor(self, now):
        if self.written.get("flush"):
            self.apply_flush(now)
            return
        # The region report comes a cycle after the first beat, so a strobe in its own cycle
        # belongs to the next region
        if self.region_now is not None:
            self.region_slot[self.region_now] = (self.slot_seen, self.slot_cycle, self.slot_count)
        self.watch_timebase(now)
        if self.trigger_now is not None:
            self.on_trigger(now, *self.trigger_now)
        self.hand_over(now)
        self.shrink_at_lead(now)
        self.run_checks(now)
        self.watch_lead(now)
        self.watch_expanding(now)
        self.watch_cores(now)
        self.watch_fset(now)
        self.watch_rrec(now)
        self.watch_events(now)
        self.watch_release(now)
        self.watch_output(now)
        self.watch_in_flight(now)
        self.watch_table(now)

    def apply_flush(self, now):
        self.log("flush")
        for lst in self.lists:
            lst.flushed = True
        self.flushed_lists = list(self.lists)
        keep = (self.slot_seen, self.slot_cycle, self.slot_count)
        lists = self.lists
        self.reset_state()
        self.slot_seen, self.slot_cycle, self.slot_count = keep
        if self.region_now is not None:
            self.region_slot[self.region_now] = keep
        self.old_lists = lists
        self.flush_cycle = now

    def watch_timebase(self, now):
        if self.strobe_now is not None and self.strobe_now & 0xF == 0:
            self.slot_seen = True
            self.slot_cycle = now
            self.slot_count = self.strobe_now
            self.slot_expected = now
        pulse = self.get("sched_regs_slot_start")
        if pulse:
            expected = getattr(self, "slot_expected", None)
            if expected is None or (now - expected) & MASK32 > 2:
                self.error("sched_regs_slot_start without a slot start strobe")
            else:
                self.slot_expected = None
                if self.get("sched_regs_slot_cycle") != self.slot_cycle:
                    self.error(f"sched_regs_slot_cycle {self.get('sched_regs_slot_cycle')}, "
                               f"expected the counter at the strobe {self.slot_cycle}")
                if self.get("sched_regs_slot_count") != self.slot_count:
                    self.error(f"sched_regs_slot_count {self.get('sched_regs_slot_count'):#x}, "
                               f"expected {self.slot_count:#x}")
        elif getattr(self, "slot_expected", None) is not None \
                and (now - self.slot_expected) & MASK32 >= 2:
            self.error(f"no sched_regs_slot_start for the strobe at {self.slot_expected}")
            self.slot_expected = None
        seen = self.get("sched_regs_slot_seen")
        lag = getattr(self, "slot_expected", None) is not None
        if seen != int(self.slot_seen) and not lag:
            self.error(f"sched_regs_slot_seen {seen}, expected {int(self.slot_seen)}")

    def on_trigger(self, now, carrier, bank, window):
        lst = List(len(self.lists), carrier, bank, now)
        self.lists.append(lst)
        lst.cfg = copy.deepcopy(self.cfg[carrier])
        lst.table = list(self.table[carrier])
        lst.window = window
        seen, slot_cycle, slot_count = self.region_slot[carrier]
        lst.slot_seen = seen
        lst.slot_count = slot_count if seen else 0
        lst.deadline = (slot_cycle + lst.cfg["deadline_offset"]) & MASK32
        lst.lead = lead_cycle(lst.deadline)
        lst.check = (now + CHECK_DELAY) & MASK32

    def run_checks(self, now):
        self.cut_at_note(now)
        for lst in self.lists:
            if lst.checked or lst.flushed or lst.check != now:
                continue
            lst.checked = True
            carrier = lst.carrier
            running = self.open_list(carrier, before_list=lst)
            closed = self.closed_at[carrier]
            if running is None and closed is not None and (now - closed) & MASK32 <= FLAG_LAG:
                self.error(f"check of carrier {carrier} at {now}: test too close to the end of "
                           f"the carrier's previous list at {closed}")
            count = table_count(lst.cfg, lst.table)
            lst.outcome = self.release.check(carrier, now, lst.deadline, count, lst.slot_seen,
                                             running is not None)
            lst.count = count
            if lst.outcome is None and lst.flag_low:
                self.error(f"sched_regs_in_flight[{carrier}] low at {lst.flag_low[:4]} after the "
                           f"trigger of {lst.name()}, which passed its check")
            if lst.outcome is None:
                _, lst.attempts = expand(lst.cfg, lst.table, lst.window,
                                         self.complete[lst.bank], self.lengths)
                lst.valid = [a for a in lst.attempts if a.get("key") is not None]
                lst.walk_last = lst.attempts[-1]["cand_index"]
            self.log(f"check carrier {carrier} bank {lst.bank}: D={lst.deadline}, "
                     f"{count} attempts, {len(lst.valid)} valid, expect {lst.outcome or 'plan'}")

    def cut_at_note(self, now):
        # Give a DEADLINE window back in the cycle before its note shows, whether or not the
        # note is taken, because the checks of the note's first cycle already see it free
        if not self.get("sched_out_list_reject_valid") \
                or self.get("sched_out_list_reject_reason") != REASONS["DEADLINE"]:
            return
        carrier = self.get("sched_out_list_reject_carrier")
        lst = next((other for other in self.lists
                    if other.carrier == carrier and not other.flushed and other.checked
                    and other.resolved is None and other.outcome is None), None)
        if lst is None or lst.shrunk:
            return
        if self.release.lists[carrier] != (lst.deadline, (lst.deadline + RECORD_BEATS
                                                           * lst.count) & MASK32):
            self.error(f"{lst.name()}: the model holds no window of the list to cut")
            return
        lst.cut = (now - 1) & MASK32
        self.release.reject_after_check(carrier, lst.cut)
        lst.shrunk = True

    def hand_over(self, now):
        # A hand-over needs the output unit ready and no list command on the port
        due = any(r["kind"] != "entry" and not before(now, (min(r["cycles"]) - OUT_PREP) & MASK32)
                  for r in self.releases)
        self.release.step(now, port_free=bool(self.release_ready) and not due)
        self.expect_handovers()

    def shrink_at_lead(self, now):
        # A list neither admitted nor rejected by the end of its lead cycle was rejected in
        # it, so its window is cut before the checks of the next cycle, whatever its note's lag
        for lst in self.lists:
            if lst.flushed or not lst.checked or lst.outcome is not None \
                    or lst.resolved is not None or lst.shrunk \
                    or lst.lead != (now - 1) & MASK32:
                continue
            self.release.reject_after_check(lst.carrier, lst.lead)
            lst.shrunk = True

    def watch_lead(self, now):
        # A list that passed its check and is undecided after the lead was missed
        for lst in self.lists:
            if lst.flushed or not lst.checked or lst.outcome is not None \
                    or lst.resolved is not None or lst.lead_missed:
                continue
            if lst.cut is not None:
                if before(lst.lead, lst.cut):
                    lst.lead_missed = True
                    self.error(f"{lst.name()} gave its window back at {lst.cut}, past "
                               f"D - ADMIT_LEAD = {lst.lead}")
                continue
            if before((lst.lead + LIST_REJECT_LAG) & MASK32, now):
                lst.lead_missed = True
                self.error(f"{lst.name()} still undecided at {now}, past D - ADMIT_LEAD "
                           f"= {lst.lead}")

    def watch_expanding(self, now):
        expanding = self.get("sched_regs_expanding")
        if expanding:
            for lst in self.lists:
                if lst.resolved is None and lst.outcome is None \
                        and expanding >> lst.carrier & 1:
                    lst.expanding += 1
                    break

        for lst in self.lists:
            if lst.ident not in self.hold_first_low and not lst.flushed \
                    and not expanding >> lst.carrier & 1:
                self.hold_first_low[lst.ident] = now

        # Follow the table walk through the candidate read port
        read_carrier = self.get("sched_regs_cand_carrier")
        read_index = self.get("sched_regs_cand_index")
        walking = next((lst for lst in self.lists if lst.carrier == read_carrier
                        and not lst.flushed and lst.resolved is None
                        and lst.walk_last is not None), None)
        if walking is not None:
            walking.cand_read = max(walking.cand_read, read_index)
            if walking.walked_at is None and walking.cand_read >= walking.walk_last:
                walking.walked_at = now

        # Hold the swap from the trigger, with no gap while the list waits or its table is walked
        if self.trigger_now is not None and not expanding >> self.trigger_now[0] & 1:
            self.error(f"sched_regs_expanding[{self.trigger_now[0]}] low in the cycle of the "
                       f"carrier's trigger")
        for c in range(CARRIERS):
            lists = [lst for lst in self.lists if lst.carrier == c and not lst.flushed]
            expanding_list = next((lst for lst in lists if lst.resolved is None
                                   and lst.walk_last is not None and before(now, lst.lead)
                                   and lst.cand_read < lst.walk_last), None)
            if expanding_list is not None and not expanding >> c & 1:
                self.error(f"sched_regs_expanding[{c}] low while {expanding_list.name()} waits "
                           f"for its table walk (candidate {expanding_list.cand_read} of "
                           f"{expanding_list.walk_last} read)")
            settled = all(lst.event is not None and (now - lst.event) & MASK32 > FLAG_LAG
                          for lst in lists)
            if settled and expanding >> c & 1:
                self.error(f"sched_regs_expanding[{c}] high with every list of the carrier "
                           f"decided")

    # -- frozen-set generator

    def touch(self, entry):
        if entry in self.lru:
            self.lru.remove(entry)
        self.lru.append(entry)

    def watch_fset(self, now):
        if self.get("sched_fset_pred_valid") and self.pred_ready:
            key = self.get("sched_fset_pred_key")
            lst, attempt = self.owner_of_prediction(key)
            if key in self.cache_keys:
                entry, pinned = self.cache_keys.index(key), 1
            else:
                free = [e for e in range(ENTRIES) if self.cache_keys[e] is None]
                spare = [e for e in self.lru if self.pins[e] == 0]
                entry = free[0] if free else (spare[0] if spare else None)
                pinned = int(entry is not None)
                if entry is None:
                    entry = 0
                else:
                    self.cache_keys[entry] = key
                    self.pins[entry] = 0
            if pinned:
                self.pins[entry] += 1
                self.touch(entry)
            fields = unpack(KEY_FIELDS, key)
            code = code_of(fields["k"], fields["e"], bool(fields["bcast"]))
            latency = max(1, self.pred_latency(bool(pinned)))
            self.pred_pending = dict(at=(now + latency) & MASK32, code_log=code.n,
                                     rm=RM_CODES[code.rm],
                                     cycles=[int(c) for c in self.lengths(code)],
                                     entry=entry, pinned=pinned, key=key)
            if self.verbose:
                self.log(f"prediction {key:#x} taken, answer at {self.pred_pending['at']} "
                         f"entry {entry} pinned {pinned}")
            if lst is not None:
                lst.predictions.append(dict(entry=entry, pinned=pinned, key=key, at=now,
                                            answer=self.pred_pending["at"]))
        if self.get("sched_fset_unpin_valid"):
            entry = self.get("sched_fset_unpin_entry")
            if self.pins[entry] == 0:
                self.error(f"unpin of cache entry {entry}, which holds no pin")
            else:
                self.pins[entry] -= 1
                self.unpins = getattr(self, "unpins", 0) + 1
        if self.get("sched_fset_load_valid") and self.load_ready:
            core = self.get("sched_fset_load_core")
            key = self.get("sched_fset_load_key")
            entry = self.get("sched_fset_load_entry")
            pinned = self.get("sched_fset_load_pinned")
            if self.load_ptr >= len(self.items):
                self.error(f"set load (core {core}, key {key:#x}) with no admitted attempt left")
                self.load_pending = (now + SET_LOAD) & MASK32
                return
            item = self.items[self.load_ptr]
            self.load_ptr += 1
            want = item.prediction
            label = f"set load of {item.list.name()} attempt {item.attempt['number']}"
            if core != item.planned.core:
                self.error(f"{label}: core {core}, planned core {item.planned.core}")
            if key != item.attempt["key"]:
                self.error(f"{label}: key {key:#x}, expected {item.attempt['key']:#x}")
            if pinned != want["pinned"] or (pinned and entry != want["entry"]):
                self.error(f"{label}: entry {entry} pinned {pinned}, prediction answered "
                           f"entry {want['entry']} pinned {want['pinned']}")
            self.check_fill_order(item, now, "set load")
            if pinned:
                if self.pins[entry] == 0:
                    self.error(f"{label}: pinned load of entry {entry}, which holds no pin")
                else:
                    self.pins[entry] -= 1
                if self.cache_keys[entry] != key:
                    self.error(f"{label}: entry {entry} holds another set")
            latency = self.load_latency(bool(pinned))
            limit = SET_LOAD if pinned else SET_GEN + SET_LOAD
            latency = max(1, min(latency, limit))
            self.load_pending = (now + latency) & MASK32
            item.load_at = now
            item.load_done = self.load_pending

    def owner_of_prediction(self, key):
        for lst in self.lists:
            if lst.flushed or lst.resolved is not None:
                continue
            if lst.outcome is not None:
                continue
            if len(lst.predictions) >= len(lst.valid):
                continue
            want = lst.valid[len(lst.predictions)]
            if want["key"] != key:
                held = self.held_prediction(key)
                if held[0] is not None:
                    return held
                self.error(f"prediction key {key:#x} for {lst.name()} attempt {want['number']}, "
                           f"expected {want['key']:#x}")
            return lst, want
        held = self.held_prediction(key)
        if held[0] is None:
            self.error(f"prediction request {key:#x} with no list waiting for one")
        return held

    def held_prediction(self, key):
        # A request presented before its list's lead rejection is held until taken
        for lst in self.lists:
            if lst.flushed or lst.held_request \
                    or (lst.resolved != "UNDECIDED" and not lst.shrunk):
                continue
            if len(lst.predictions) < len(lst.valid) \
                    and lst.valid[len(lst.predictions)]["key"] == key:
                lst.held_request = True
                self.log(f"prediction request {key:#x} of {lst.name()} taken after its lead")
                return lst, lst.valid[len(lst.predictions)]
        return None, None

    # -- rate recovery

    def check_fill_order(self, item, now, what):
        earlier = [other for other in self.items
                   if other is not item and other.planned.core == item.planned.core
                   and self.items.index(other) < self.items.index(item)]
        if earlier and (earlier[-1].start is None or before(now, earlier[-1].start)):
            self.error(f"{what} for {item.list.name()} attempt {item.attempt['number']} on core "
                       f"{item.planned.core} before the core's previous attempt started")

    def watch_rrec(self, now):
        if not (self.get("sched_rrec_valid") and self.rrec_ready):
            return
        job = unpack(RREC_FIELDS, self.get("sched_rrec_job"))
        if self.rrec_ptr >= len(self.items):
            self.error(f"rate-recovery request {job} with no admitted attempt left")
            self.rrec_pending = (now + 20) & MASK32
            return
        item = self.items[self.rrec_ptr]
        self.rrec_ptr += 1
        a = item.attempt
        want = dict(core=item.planned.core, bank=item.list.bank,
                    window_base=item.list.window[0], first_cce=a["first_cce"],
                    al_code=a["al_code"], code_log=a["code_log"], rm_mode=a["rm"], e=a["e"])
        for name, value in want.items():
            if job[name] != value:
                self.error(f"rate-recovery job of {item.list.name()} attempt {a['number']}: "
                           f"{name} {job[name]}, expected {value}")
        self.check_fill_order(item, now, "rate recovery")
        self.rrec_pending = (now + max(1, self.rrec_latency(a))) & MASK32
        item.rrec_at = now
        item.rrec_done = self.rrec_pending

    # -- cores

    def watch_cores(self, now):
        valid = self.get("sched_core_start_valid")
        taken = valid & self.core_ready
        if not taken:
            return
        per_core = self.get("tb_job_per_core")
        if taken == 3 and not per_core:
            self.error("both cores started in one cycle with one job bus")
        jobs = self.get("sched_core_job")
        for core in range(2):
            if not taken >> core & 1:
                continue
            shift = JOB_W * core if per_core else 0
            job = unpack(JOB_FIELDS, (jobs >> shift) & ((1 << JOB_W) - 1))
            self.starts[core] += 1
            queue = self.core_queue[core]
            if not queue:
                self.error(f"core {core} started (carrier {job['carrier']} attempt "
                           f"{job['attempt']}) with nothing planned on it")
                self.core_done[core] = (now + max(job["predicted"], 1)) & MASK32
                self.core_started_at[core] = now
                continue
            item = queue.pop(0)
            lst, a = item.list, item.attempt
            label = f"{lst.name()} attempt {a['number']} on core {core}"
            want = dict(carrier=lst.carrier, attempt=a["number"], list_log=lst.cfg["list_log"],
                        early_term=lst.cfg["early_term"], rnti_mask=a["rnti_mask"],
                        rnti=sum(r << (16 * i) for i, r in enumerate(lst.cfg["rnti"])),
                        predicted=a["cycles"])
            for name, value in want.items():
                if job[name] != value:
                    self.error(f"core job of {label}: {name} {job[name]:#x}, expected {value:#x}")
            mode = lst.cfg["mode"]
            if job["mode"] != mode and not (mode == 3 and job["mode"] == MODE_BLIND):
                self.error(f"core job of {label}: mode {job['mode']}, expected {mode}")
            if self.verbose:
                self.log(f"{label} started, rate recovery {item.rrec_at}..{item.rrec_done}, "
                         f"set load {item.load_at}..{item.load_done}, planned {item.planned}")
            if START_SLACK and before(item.planned.start, now):
                self.late_starts = getattr(self, "late_starts", 0) + 1
                self.log(f"{label} late by {(now - item.planned.start) & MASK32}")
            if before((item.planned.start + START_SLACK) & MASK32, now):
                self.error(f"{label} started at {now}, after its planned start "
                           f"{item.planned.start} (late by {(now - item.planned.start) & MASK32})")
            if item.rrec_done is None or before(now, item.rrec_done):
                self.error(f"{label} started at {now} before its rate recovery was done "
                           f"({item.rrec_done})")
            if item.load_done is None or before(now, item.load_done):
                self.error(f"{label} started at {now} before its set load was done "
                           f"({item.load_done})")
            last = self.core_last[core]
            if last is not None and before(now, (last + TURNAROUND) & MASK32):
                self.error(f"{label} started at {now}, before the turnaround after {last}")
            item.start = now
            self.core_started_at[core] = now
            self.core_done[core] = (now + job["predicted"]) & MASK32
            self.core_last[core] = self.core_done[core]

    # -- context, rejections, list-done, events

    def watch_events(self, now):
        decode = self.get("sched_regs_decode")
        for core in range(2):
            self.decode_pulses[core] += decode >> core & 1
        rejects = self.get("sched_regs_reject")
        for c in range(CARRIERS):
            self.reject_pulses[c] += rejects >> c & 1
        if self.get("sched_out_ctx_valid"):
            self.on_ctx(now, self.get("sched_out_ctx_carrier"),
                        unpack(CTX_FIELDS, self.get("sched_out_ctx")))
        if self.get("sched_out_reject_valid"):
            self.on_reject(now, self.get("sched_out_reject_carrier"),
                           self.get("sched_out_reject_reason"),
                           self.get("sched_out_reject_timestamp"),
                           self.get("sched_out_reject_list_log"), at_check=True)
        if self.get("sched_out_list_reject_valid") and self.list_reject_ready:
            self.on_reject(now, self.get("sched_out_list_reject_carrier"),
                           self.get("sched_out_list_reject_reason"),
                           self.get("sched_out_list_reject_timestamp"),
                           self.get("sched_out_list_reject_list_log"), at_check=False)
        if self.get("sched_llrbuf_done_valid"):
            self.on_done(now, self.get("sched_llrbuf_done_carrier"),
                         self.get("sched_llrbuf_done_bank"))

    def oldest(self, carrier, planned_only):
        for lst in self.lists:
            if lst.carrier != carrier or lst.resolved is not None or lst.flushed:
                continue
            if planned_only and lst.outcome is not None:
                continue
            return lst
        return None

    def plan_inputs(self, lst):
        return [(a["cycles"], a["al"], a["n_code"], bool(p["pinned"]))
                for a, p in zip(lst.valid, lst.predictions)]

    def model_admission(self, lst, now):
        """Model verdicts at the trigger and at the event; they must agree."""
        if len(lst.predictions) != len(lst.valid):
            self.error(f"{lst.name()} planned after {len(lst.predictions)} predictions, "
                       f"expected {len(lst.valid)}")
            return None
        for p in lst.predictions:
            if before(now, p["answer"]):
                self.error(f"{lst.name()} planned at {now} before the prediction answer "
                           f"at {p['answer']}")
        # Plan from the commit cycle plus the dispatch lead
        verdicts = []
        for when in (lst.cycle, now):
            plan_at = (when + DISPATCH_LEAD) & MASK32
            plan = copy.deepcopy(self.plan)
            verdicts.append((plan, plan.admit(plan_at, lst.deadline, self.plan_inputs(lst),
                                              len(lst.attempts))))
        early, late = verdicts[0][1], verdicts[1][1]
        if (early.admitted, early.reason) != (late.admitted, late.reason):
            self.error(f"{lst.name()}: test too close to a boundary, the model admits "
                       f"{early.admitted}/{early.reason} at the trigger and "
                       f"{late.admitted}/{late.reason} at {now}")

        # Count the plans that the previous start on a core delays
        plain = copy.deepcopy(self.plan)
        plain.keep_core_started = False
        plan_at = (now + DISPATCH_LEAD) & MASK32
        other = plain.admit(plan_at, lst.deadline, self.plan_inputs(lst), len(lst.attempts))
        if [p.start for p in other.attempts] != [p.start for p in late.attempts]:
            self.started_plans += 1
        return verdicts[1]

    def on_ctx(self, now, carrier, ctx):
        lst = self.oldest(carrier, planned_only=False)
        if lst is None:
            self.error(f"list context of carrier {carrier} with no list waiting")
            return
        lst.event = now
        if lst.outcome is not None or not lst.checked:
            self.error(f"{lst.name()} admitted, expected {lst.outcome or 'its check'}")
            lst.resolved = "admitted"
            return
        if before(lst.lead, now):
            self.error(f"{lst.name()} committed at {now}, after D - ADMIT_LEAD = {lst.lead}")
        verdict = self.model_admission(lst, now)
        lst.resolved = "admitted"
        if verdict is None:
            return
        plan, result = verdict
        if not result.admitted:
            self.error(f"{lst.name()} admitted at {now}, model rejects it with {result.reason}")
            return
        plan_at = (now + DISPATCH_LEAD) & MASK32
        pending = [k for k, timer in enumerate(self.plan.core_started)
                   if timer.busy and before(plan_at, timer.time)]
        if any(p.core in pending for p in result.attempts):
            self.pending_core_plans += 1
        self.plan = plan
        cfg = lst.cfg
        want = dict(mode=cfg["mode"] if cfg["mode"] != 3 else ctx["mode"],
                    list_log=cfg["list_log"], early_term=cfg["early_term"],
                    deadline=lst.deadline, threshold=cfg["threshold"],
                    rnti_enable=cfg["rnti_enable"],
                    rnti=sum(r << (16 * i) for i, r in enumerate(cfg["rnti"])),
                    timestamp=lst.slot_count, attempt_count=len(lst.attempts),
                    window_base=lst.window[0], window_count=lst.window[1])
        for name, value in want.items():
            if ctx[name] != value:
                self.error(f"context of {lst.name()}: {name} {ctx[name]:#x}, expected {value:#x}")
        if lst.expanding == 0:
            self.error(f"{lst.name()}: sched_regs_expanding never high during its expansion")
        lst.plan = result
        self.log(f"{lst.name()} admitted at {now}: window {result.window}, "
                 f"starts {[p.start for p in result.attempts]}, "
                 f"cores {[p.core for p in result.attempts]}")
        for attempt, planned, prediction in zip(lst.valid, result.attempts, lst.predictions):
            item = Item(lst, attempt, planned, prediction)
            lst.items.append(item)
            self.items.append(item)
            self.core_queue[planned.core].append(item)
        for j, attempt in enumerate(lst.attempts):
            last = int(j == len(lst.attempts) - 1)
            self.releases.append(dict(list=lst, carrier=carrier, attempt=j, reject=0,
                                      last=last, cycles={(lst.deadline + RECORD_BEATS * j) & MASK32},
                                      fields=attempt, kind="attempt", ends_list=bool(last)))

    def on_reject(self, now, carrier, reason, timestamp, list_log, at_check):
        self.reject_events[carrier] += 1
        name = REASON_NAMES.get(reason, str(reason))
        port = "check rejection notice" if at_check else "list rejection note"
        if (name in CHECK_REASONS) != at_check:
            self.error(f"{name} of carrier {carrier} as a {port}")

        # A check rejection can come while an earlier list of the carrier is still open
        if at_check:
            lst = next((other for other in self.lists
                        if other.carrier == carrier and not other.flushed and other.checked
                        and other.resolved is None and other.outcome == name), None)
        else:
            lst = next((other for other in self.lists
                        if other.carrier == carrier and not other.flushed and other.checked
                        and other.resolved is None and other.outcome is None), None)
        if lst is None:
            lst = self.oldest(carrier, planned_only=False)
        if lst is None:
            self.error(f"rejection {name} of carrier {carrier} with no list waiting")
            return
        lst.event = now
        lst.resolved = name
        expected = lst.outcome
        lag = LIST_REJECT_LAG if self.list_reject_ready_p == 1.0 else 1 << 20
        lead_window = not before(now, lst.lead) and not before((lst.lead + lag) & MASK32, now)
        decided = None
        if not lst.checked:
            self.error(f"{lst.name()} rejected at {now}, before its check at {lst.check}")
        elif expected is not None:
            # Rejected at the check, noticed in the cycle after it
            if now != (lst.check + 1) & MASK32:
                self.error(f"{lst.name()}: {port} at {now}, checked at {lst.check}")
        elif name == "UNDECIDED" and lead_window:
            expected = name
            decided = lst.lead
        else:
            decided = (now - 1) & MASK32
            verdict = self.model_admission(lst, now)
            if verdict is not None:
                expected = verdict[1].reason or "admitted"
            if before(lst.lead, (now - lag) & MASK32):
                self.error(f"{lst.name()} rejected at {now} by its plan, after D - ADMIT_LEAD "
                           f"= {lst.lead}")
        if name != expected:
            self.error(f"{lst.name()} rejected with {name}, expected {expected}")
        if timestamp != lst.slot_count:
            self.error(f"rejection of {lst.name()}: timestamp {timestamp:#x}, "
                       f"expected {lst.slot_count:#x}")
        if list_log != lst.cfg["list_log"]:
            self.error(f"rejection of {lst.name()}: list size code {list_log}, "
                       f"expected {lst.cfg['list_log']}")
        self.log(f"{lst.name()} rejected at {now} with {name}")
        if lst.outcome is not None or not lst.checked:
            self.closed_at[carrier] = now
            self.count_into_entry(lst, now)
            return

        # A list rejected after its check keeps its first record's window and stays in flight
        # until that record has left
        if not lst.shrunk:
            if self.release.lists[carrier] != (lst.deadline, (lst.deadline + RECORD_BEATS
                                                               * lst.count) & MASK32):
                self.error(f"{lst.name()}: the model holds no window of the list to cut")
                return
            self.release.reject_after_check(carrier, decided)
            lst.shrunk = True
        release = lst.deadline
        self.releases.append(dict(list=lst, carrier=carrier, attempt=0, reject=0, list_reject=1,
                                  last=1, cycles={release}, fields=None, kind="list",
                                  ends_list=True, count=0))

    def count_into_entry(self, lst, now):
        # The output unit counts a notice into the waiting entry, or opens one
        entry = self.out_entries[lst.carrier]
        if entry is None:
            self.out_entries[lst.carrier] = dict(first=lst, opened=now, count=0)
        else:
            entry["count"] = min(entry["count"] + 1, 255)

    def expect_handovers(self):
        for handover in self.release.handovers[self.handovers_seen:]:
            entry = handover.entry
            lst = next((other for other in self.lists
                        if other.carrier == entry.carrier and other.check == entry.check
                        and other.outcome is not None and not other.flushed), None)
            self.releases.append(dict(list=lst, carrier=entry.carrier, attempt=0, reject=1,
                                      last=1, cycles={handover.release}, fields=None,
                                      kind="entry", ends_list=False, count=entry.count,
                                      handover=handover))
            if self.verbose:
                self.log(f"model hands carrier {entry.carrier}'s rejection entry over at "
                         f"{handover.cycle} for {handover.release}, count {entry.count}")
        self.handovers_seen = len(self.release.handovers)

    def on_done(self, now, carrier, bank):
        for lst in self.lists:
            if lst.carrier == carrier and lst.bank == bank and not lst.done:
                if lst.flushed:
                    self.error(f"list-done for {lst.name()} after the flush")
                lst.done.append(now)
                self.check_done_timing(lst, now)
                return
        self.error(f"list-done for carrier {carrier} bank {bank} with no list open")

    def check_done_timing(self, lst, now):
        if lst.resolved is None and lst.outcome is None and lst.cut is not None:
            if before(now, lst.cut) or (now - lst.cut) & MASK32 > DONE_PROMPT + 1:
                self.error(f"list-done for {lst.name()} at {now}, its window given back at "
                           f"{lst.cut}, expected at once")
            return
        if lst.resolved is None and lst.outcome is None:
            self.error(f"list-done for {lst.name()} at {now} before it was admitted or rejected")
            return
        reads = [item.rrec_done for item in lst.items]
        if lst.resolved == "admitted" and reads:
            if any(r is None for r in reads):
                self.error(f"list-done for {lst.name()} at {now} before every rate recovery "
                           f"was requested")
                return
            last = max(reads, key=lambda r: (r - lst.cycle) & MASK32)
            if before(now, last) or (now - last) & MASK32 > DONE_PROMPT:
                self.error(f"list-done for {lst.name()} at {now}, last rate recovery done at "
                           f"{last}")
        else:
            self.pending_prompt = getattr(self, "pending_prompt", []) + [lst]

    # -- release commands

    def watch_release(self, now):
        if not self.get("sched_out_release_valid"):
            return
        cycle = self.get("sched_out_release_cycle")
        carrier = self.get("sched_out_release_carrier")
        reject = self.get("sched_out_release_reject")
        list_reject = self.get("sched_out_release_list_reject")
        if before(now, (cycle - OUT_PREP) & MASK32):
            self.error(f"release command for cycle {cycle} (carrier {carrier}) offered at {now}, "
                       f"before {(cycle - OUT_PREP) & MASK32}")
        if not self.release_ready:
            return
        attempt = self.get("sched_out_release_attempt")
        last = self.get("sched_out_release_last")
        fields = unpack(ATTEMPT_FIELDS, self.get("sched_out_release_fields"))
        match = None
        for want in self.releases:
            if want["carrier"] == carrier and want["reject"] == reject \
                    and want.get("list_reject", 0) == list_reject \
                    and (want["kind"] != "attempt" or want["attempt"] == attempt) \
                    and (match is None or cycle in want["cycles"]):
                match = want
                if cycle in want["cycles"]:
                    break
        label = (f"release command carrier {carrier} attempt {attempt} reject {reject} "
                 f"list_reject {list_reject}")
        if match is None:
            self.error(f"{label} for cycle {cycle} with none expected")
            self.out_accept(now, cycle, carrier, last, reject, None)
            return
        head = min(self.releases, key=lambda w: min((c - now + (1 << 30)) & MASK32
                                                    for c in w["cycles"]))
        if head is not match:
            self.error(f"{label} for cycle {cycle} out of release order, "
                       f"{head['carrier']}/{head['attempt']} for {sorted(head['cycles'])} is due first")
        self.releases.remove(match)
        owner = match["list"].name() if match["list"] is not None else "a rejection entry"
        if cycle not in match["cycles"]:
            self.error(f"{label} of {owner}: release cycle {cycle}, expected "
                       f"{sorted(match['cycles'])[:4]}")
        if match["kind"] == "entry":
            self.hand_over_entry(match, now)
        if last != match["last"]:
            self.error(f"{label}: last {last}, expected {match['last']}")
        if match["fields"] is not None:
            a = match["fields"]
            want = dict(cand_index=a["cand_index"], size_index=a["size_index"],
                        first_cce=a["first_cce"], al_code=a["al_code"],
                        payload_size=a["payload_size"], rnti_mask=a["rnti_mask"],
                        invalid_reason=REASONS[a["invalid"]] if a["invalid"] else 0)
            if a["invalid"] is None:
                want["predicted"] = a["cycles"]
            for name, value in want.items():
                if fields[name] != value:
                    self.error(f"{label} of {match['list'].name()}: {name} {fields[name]}, "
                               f"expected {value}")

        # Issue at T - 8 or the first ready cycle after it
        lower = (cycle - OUT_PREP) & MASK32
        previous = self.release_last_handshake
        if previous is not None and before(lower, (previous + 1) & MASK32):
            lower = (previous + 1) & MASK32
        if not before(now, lower):
            waited = [c for c in range((now - lower) & MASK32)
                      if self.ready_history.get((lower + c) & MASK32)]
            if waited:
                self.error(f"{label} for cycle {cycle} taken at {now}, although the output unit "
                           f"was ready at {(lower + waited[0]) & MASK32}")
        self.release_last_handshake = now
        self.release_log.append(dict(at=now, carrier=carrier, attempt=attempt, reject=reject,
                                     cycle=cycle, list=match["list"], kind=match["kind"],
                                     count=match.get("count", 0)))
        if self.verbose:
            self.log(f"{label} for cycle {cycle} taken")
        self.out_accept(now, cycle, carrier, last, reject, match["list"], match["ends_list"])

    def hand_over_entry(self, match, now):
        # The count of the output unit's entry must be the model's
        carrier = match["carrier"]
        entry = self.out_entries[carrier]
        self.out_entries[carrier] = None
        count = entry["count"] if entry is not None else None
        if count != match["count"]:
            self.error(f"rejection entry of carrier {carrier} handed over at {now} with "
                       f"{count} rejection notices counted into it, the model counts "
                       f"{match['count']}")

    def out_accept(self, now, cycle, carrier, last, reject, lst, ends_list=False):
        self.out_queue.append(dict(cycle=cycle, carrier=carrier, last=last, reject=reject,
                                   list=lst, ends_list=ends_list))

    def watch_output(self, now):
        # Records leave from their release cycle once the stream is free
        if self.out_queue and not self.sink_hold:
            head = self.out_queue[0]
            start = head.get("start")
            if start is None and not before(now, head["cycle"]) \
                    and not before(now, self.out_free):
                head["start"] = start = now
            if start is not None and ((now - start) & MASK32) == RECORD_BEATS - 1:
                self.out_queue.pop(0)
                self.out_free = (now + 1) & MASK32
                # A list's last record ends the list, its own rejection record included
                if head["ends_list"]:
                    self.out_done_at[(now + 1) & MASK32] = (head["carrier"], head["list"])
        if self.out_done_now is not None:
            carrier, lst = self.out_done_now
            if self.verbose:
                self.log(f"output list-done carrier {carrier}")
            if lst is not None:
                lst.left = now
            self.closed_at[carrier] = now

    def watch_in_flight(self, now):
        flags = self.get("sched_regs_in_flight")
        for c in range(CARRIERS):
            lst = self.open_list(c)
            flag = flags >> c & 1
            closed = self.closed_at[c]
            settled = closed is None or (now - closed) & MASK32 > FLAG_LAG
            # Before its check a trigger is judged at the check, since only a list that passes
            # is in flight from its trigger
            unchecked = lst is not None and not lst.checked
            if unchecked and (now - lst.cycle) & MASK32 > FLAG_LAG and not flag:
                lst.flag_low.append(now)
            if unchecked:
                wrong = None
            elif lst is not None and (now - lst.cycle) & MASK32 > FLAG_LAG and not flag:
                wrong = f"low while {lst.name()} is in flight"
            elif lst is None and settled and flag and not self.rejecting(c):
                wrong = f"high with no list in flight since {closed}"
            else:
                wrong = None

            # Report each stretch of a wrong flag once, with its length
            stretch = self.flag_wrong[c]
            if wrong is not None and stretch is None:
                self.flag_wrong[c] = (now, wrong)
            elif wrong is None and stretch is not None:
                self.flag_wrong[c] = None
                self.error(f"sched_regs_in_flight[{c}] {stretch[1]}, from {stretch[0]} for "
                           f"{(now - stretch[0]) & MASK32} cycles")

    def rejecting(self, carrier):
        # A trigger rejected at its check whose notice has not come yet
        return any(lst.carrier == carrier and lst.checked and lst.outcome is not None
                   and lst.resolved is None and not lst.flushed for lst in self.lists)

    # -- window table and list-done merge, seen inside the scheduler

    def watch_table(self, now):
        # A list window stays in its carrier's entry until its end, cut to its first record
        # when the list is rejected after its check, and it is the one the model took
        release = self.dut.dut.u_release
        held = int(release.held_q.value)
        starts = int(release.start_q.value)
        ends = int(release.end_q.value)
        for slot in range(CARRIERS):
            window = (starts >> (32 * slot) & MASK32, ends >> (32 * slot) & MASK32)
            seen = self.table_seen[slot]
            if not held >> slot & 1:
                if seen is not None and before(now, seen[1]):
                    self.error(f"window {seen} of carrier {slot} left the table before its end")
                self.table_seen[slot] = None
                continue
            if seen is None:
                model = self.release.lists[slot]
                if window != model:
                    self.error(f"window {window} taken for carrier {slot}, the model took {model}")
            elif window != seen and window != (seen[0], (seen[0] + RECORD_BEATS) & MASK32):
                self.error(f"window {seen} of carrier {slot} replaced by {window} before its end")
            self.table_seen[slot] = window

        # Count list-done requests that wait for a dispatch done
        base = self.dut.dut.u_base
        if int(base.pending_q.value) and int(base.dispatch_top_done_valid.value):
            self.merge_meets += 1

    # -- end of test

    def final_checks(self):
        for c, stretch in enumerate(self.flag_wrong):
            if stretch is not None:
                self.error(f"sched_regs_in_flight[{c}] {stretch[1]}, from {stretch[0]} to the end")
        for lst in getattr(self, "pending_prompt", []):
            if lst.event is None or lst.flushed:
                continue
            first = lst.done[0]
            if lst.cut is not None:
                if before(first, lst.cut) or (first - lst.cut) & MASK32 > DONE_PROMPT + 1:
                    self.error(f"list-done for {lst.name()} at {first}, window given back at "
                               f"{lst.cut}, expected at once")
                continue
            early = before(first, lst.event)
            if before(first, lst.cycle) or (early and lst.outcome is None) \
                    or (not early and (first - lst.event) & MASK32 > DONE_PROMPT):
                self.error(f"list-done for {lst.name()} at {first}, "
                           f"resolved at {lst.event}, expected at once")
        for lst in self.lists:
            if lst.flushed:
                continue
            if lst.resolved is None:
                self.error(f"{lst.name()} never admitted or rejected")
            if len(lst.done) != 1:
                self.error(f"{lst.name()}: {len(lst.done)} list-done events, expected one")
        for item in self.items:
            if item.start is None:
                self.error(f"{item.list.name()} attempt {item.attempt['number']} never started")
        for release in self.releases:
            self.error(f"release of {release['list'].name()} attempt {release['attempt']} "
                       f"(reject {release['reject']}) never issued")
        if any(self.pins):
            self.error(f"pins left in the set cache: {self.pins}")
        lists = [l for l in self.lists if not l.flushed]
        for c in range(CARRIERS):
            rejected = sum(1 for l in lists if l.carrier == c and l.resolved not in
                           (None, "admitted"))
            if self.reject_events[c] != rejected or self.reject_pulses[c] != rejected:
                self.error(f"carrier {c}: {self.reject_events[c]} rejection events and "
                           f"{self.reject_pulses[c]} sched_regs_reject pulses, expected {rejected}")
        for core in range(2):
            if self.decode_pulses[core] != self.starts[core]:
                self.error(f"core {core}: {self.decode_pulses[core]} decode events for "
                           f"{self.starts[core]} starts")

    def finish(self):
        self.final_checks()
        self.log(f"{len(self.lists)} lists, {len(self.items)} dispatched attempts, "
                 f"{self.pending_core_plans} lists planned behind an earlier list's "
                 f"pending start, {self.started_plans} of them delayed by it, "
                 f"{len(self.errors)} errors")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: " + " | ".join(self.errors[:5]))


async def start(dut, name, seed, limit):
    bench = Bench(dut, seed, name)
    bench.put("rst_n", 0)
    await bench.reset()
    bench.limit = (bench.now + limit) & MASK32
    layout = "one per core" if bench.get("tb_job_per_core") else "one shared bus"
    bench.log(f"start, seed {seed}, watchdog at {limit} cycles, core jobs on {layout}")
    return bench


async def slot(bench, count):
    await bench.slot_start(count)
    await bench.run(2)


async def slot_lists(bench, count, carriers, cycles=40000, bank=None):
    """Trigger the carriers in order after a new slot start and let their lists finish."""
    await slot(bench, count)
    lists = [await bench.trigger(carrier, bank=bank) for carrier in carriers]
    await bench.drain(cycles)
    return lists


async def running_list(bench, second_cce, count):
    """Admit a list of three candidates on carrier 0, due 9000 cycles after a new slot start."""
    bench.load_table(0, [cand(first_cce=0, al_code=2, size_mask=0b0011),
                         cand(first_cce=second_cce, al_code=1, size_mask=0b0010),
                         cand(first_cce=0, al_code=5, size_mask=0b0001)])
    bench.set_cfg(0, deadline_offset=9000)
    await bench.settle_tables()
    await slot(bench, count)
    first = await bench.trigger(0)
    await bench.run_until(lambda: first.resolved, 2000, "admission of the first list")
    return first


# -- scenarios


def blind_table():
    return [
        cand(first_cce=0, al_code=2, size_mask=0b0011, rnti_mask=0xFF),
        cand(first_cce=4, al_code=2, size_mask=0b0011, valid=0),
        cand(first_cce=3, al_code=0, size_mask=0b0100, rnti_mask=0x01),
        cand(first_cce=0, al_code=5, size_mask=0b0001, rnti_mask=0x02),
        0,
        cand(first_cce=28, al_code=3, size_mask=0b0001, rnti_mask=0x04),
        cand(first_cce=4, al_code=1, size_mask=0b1000, rnti_mask=0x08),
        cand(first_cce=16, al_code=4, size_mask=0b0001, rnti_mask=0x05),
        cand(first_cce=2, al_code=6, size_mask=0b1000, rnti_mask=0x01),
        cand(first_cce=31, al_code=7, size_mask=0b0001, rnti_mask=0x01),
        cand(first_cce=40, al_code=0, size_mask=0b0100, rnti_mask=0x01),
    ] + [0] * 36 + [cand(first_cce=30, al_code=1, size_mask=0b0010, rnti_mask=0x32)]


def long_table():
    return [cand(first_cce=(4 * i) % 32, al_code=2 + i % 2, size_mask=0b0111) for i in range(10)]


@cocotb.test()
async def test_timebase_and_no_slot(dut):
    """Counter, slot start, a trigger before any slot start and a normal slot after it"""
    bench = await start(dut, "timebase", 101, 60000)
    bench.load_table(0, [cand(first_cce=0, al_code=2, size_mask=0b0001)])
    await bench.settle_tables()

    # Symbol strobes that are not slot starts latch nothing
    await bench.slot_start(0x35, symbol=3)
    await bench.run(4)
    await bench.trigger(0)
    await bench.run_until(lambda: bench.lists[-1].resolved, 200, "the NO_SLOT rejection")
    await bench.drain(400)

    await slot_lists(bench, 0x36, [0])
    bench.log(f"slot start latched at {bench.slot_cycle}")
    bench.finish()


@cocotb.test()
async def test_blind_expansion(dut):
    """Blind lists with every invalid reason, RNTI masks and reserved mode 3"""
    bench = await start(dut, "blind", 102, 80000)
    bench.load_table(0, blind_table())
    table = blind_table()
    table[0] = cand(first_cce=8, al_code=2, size_mask=0b1001, rnti_mask=0xF0)
    bench.load_table(1, table)
    bench.set_cfg(1, mode=3, sizes=[30, 60, 100, 150], rnti_enable=0xFF, list_log=1,
                  early_term=1, window_count=2, window_base=2, deadline_offset=24000)
    await bench.settle_tables()
    await slot_lists(bench, 0x100, [0, 1])
    bench.finish()


@cocotb.test()
async def test_known_and_broadcast(dut):
    """Known-candidate and broadcast lists take candidate 0 at its lowest size"""
    bench = await start(dut, "known", 103, 60000)
    bench.load_table(2, [cand(first_cce=4, al_code=2, size_mask=0b1100, rnti_mask=0x60),
                         cand(first_cce=8, al_code=2, size_mask=0b0001)])
    bench.set_cfg(2, mode=MODE_KNOWN, sizes=[40, 60, 8, 90], rnti_enable=0xE0)
    bench.load_table(3, [cand(first_cce=0, al_code=2, size_mask=0b0110, rnti_mask=0xFF),
                         cand(first_cce=8, al_code=2, size_mask=0b0001)])
    bench.set_cfg(3, mode=MODE_BCAST, sizes=[40, 8, 60, 90], deadline_offset=22000)
    bench.load_table(1, [cand(first_cce=0, al_code=0, size_mask=0b0001)])
    bench.set_cfg(1, mode=MODE_KNOWN, sizes=[100, 0, 0, 0], deadline_offset=26000)
    await bench.settle_tables()
    await slot_lists(bench, 0x200, [2, 3, 1])
    bench.finish()


@cocotb.test()
async def test_rejections(dut):
    """EMPTY, TOO_MANY, LATE_TRIGGER, UNDECIDED, DEADLINE and WINDOW, with their windows"""
    bench = await start(dut, "reject", 104, 200000)
    small = [cand(first_cce=0, al_code=2, size_mask=0b0001)]
    invalid48 = [cand(first_cce=i % 32, al_code=5, size_mask=0b1111) for i in range(12)]
    too_many = [cand(first_cce=i % 32, al_code=5, size_mask=0b1111) for i in range(13)]
    bench.load_table(0, [])
    bench.load_table(1, too_many)
    bench.load_table(2, invalid48)
    bench.load_table(3, small)
    bench.set_cfg(2, deadline_offset=3000)
    bench.set_cfg(3, deadline_offset=9000)
    await bench.settle_tables()

    bench.log("empty, oversized and exactly 48 invalid attempts")
    await slot_lists(bench, 0x300, [0, 1, 2])

    bench.log("check exactly at the lead, and after the deadline")
    await slot(bench, 0x301)
    deadline = (bench.slot_cycle + 9000) & MASK32
    at_lead = await bench.trigger(3, at=(deadline - ADMIT_LEAD - CHECK_DELAY) & MASK32)
    bench.load_table(0, [])
    await bench.settle_tables()
    bench.set_cfg(0, deadline_offset=9000)
    after = await bench.trigger(0, at=(deadline + 50) & MASK32)
    await bench.drain(40000)

    bench.log("check one cycle before the lead leaves the list undecided at the lead")
    await slot(bench, 0x302)
    deadline = (bench.slot_cycle + 9000) & MASK32
    undecided = await bench.trigger(3, at=(deadline - ADMIT_LEAD - CHECK_DELAY - 1) & MASK32)
    await bench.drain(40000)
    for lst, want in ((at_lead, "LATE_TRIGGER"), (after, "LATE_TRIGGER"),
                      (undecided, "UNDECIDED")):
        if lst.resolved != want:
            bench.error(f"{lst.name()} resolved {lst.resolved}, expected {want}")

    bench.log("deadline and window")
    bench.set_cfg(3, deadline_offset=1500)
    bench.set_cfg(0, deadline_offset=12000)
    bench.set_cfg(1, deadline_offset=12000)
    bench.set_cfg(2, deadline_offset=12000)
    bench.load_table(0, small)
    bench.load_table(1, small)
    bench.load_table(2, small)
    await bench.settle_tables()
    await slot(bench, 0x303)
    await bench.trigger(3)
    await bench.trigger(0)
    await bench.trigger(1)
    bench.set_cfg(2, deadline_offset=1500)
    await bench.run(2)
    await bench.trigger(2)
    await bench.drain(40000)
    bench.finish()


@cocotb.test()
async def test_in_flight(dut):
    """A second trigger while records are held back keeps the running list intact"""
    bench = await start(dut, "inflight", 105, 120000)
    first = await running_list(bench, 4, 0x400)

    # Stall the output past the list's release cycles
    bench.release_ready_p = 0.0
    bench.sink_hold = True
    await bench.run_until(lambda: bench.items and all(i.start is not None for i in first.items),
                          20000, "every start of the first list")
    # Each rejected trigger frees its bank before the next one, as the buffer needs
    late = await bench.trigger(0, bank=1, at=(first.deadline + 40) & MASK32)
    await bench.run_until(lambda: late.done, 400, "list-done of the rejected trigger")
    await slot(bench, 0x401)
    bench.log("trigger while the first list is held back, after a new slot start")
    for _ in range(2):
        again = await bench.trigger(0, bank=1)
        await bench.run_until(lambda: again.done, 400, "list-done of the rejected trigger")
    await bench.run(200)
    bench.release_ready_p = 0.7
    bench.sink_hold = False
    await bench.drain(40000)
    for lst in bench.lists[1:]:
        if lst.resolved != "IN_FLIGHT":
            bench.error(f"{lst.name()} resolved {lst.resolved}, expected IN_FLIGHT")

    bench.log("normal slot after the running list left")
    await slot_lists(bench, 0x402, [0])
    bench.finish()


@cocotb.test()
async def test_pinned_sets_not_delayed(dut):
    """A second list whose predictions miss with every entry pinned does not delay the first"""
    bench = await start(dut, "pinned", 106, 120000)
    first = []
    for al_code, sizes in ((2, 0b0011), (3, 0b0011)):
        first.append(cand(first_cce=0, al_code=al_code, size_mask=sizes))
        first.append(cand(first_cce=8, al_code=al_code, size_mask=sizes))
    bench.load_table(0, first)
    bench.set_cfg(0, deadline_offset=16000)
    bench.load_table(1, [cand(first_cce=0, al_code=1, size_mask=0b0011),
                         cand(first_cce=0, al_code=4, size_mask=0b0011)])
    bench.set_cfg(1, deadline_offset=30000, sizes=[30, 50, 0, 0])
    await bench.settle_tables()

    # Walks of missed sets take long, as the generator's would
    bench.pred_latency = lambda hit: 6 if hit else 240
    await slot(bench, 0x500)
    lst = await bench.trigger(0)
    await bench.run_until(lambda: lst.resolved, 4000, "admission of the first list")
    bench.log(f"pins after the first admission: {bench.pins}")
    if not all(bench.pins):
        bench.error(f"scenario needs every cache entry pinned by the first list, pins {bench.pins}")
    second = await bench.trigger(1)
    await bench.run_until(lambda: second.resolved, 8000, "admission of the second list")
    missed = [p["pinned"] for p in second.predictions]
    bench.log(f"second list pinned flags {missed}")
    await bench.drain(40000)
    bench.finish()


@cocotb.test()
async def test_idle_gap(dut):
    """After a long idle gap, stored times are in the past and idle cores are used at once"""
    bench = await start(dut, "idle", 107, 2000000)
    gap = int(os.environ.get("TK_IDLE_GAP", 300000))
    bench.load_table(0, [cand(first_cce=0, al_code=2, size_mask=0b0011)])
    bench.set_cfg(0, deadline_offset=8000)
    await bench.settle_tables()

    for count, after in ((0x600, "reset"), (0x601, "a list")):
        bench.log(f"idle gap of {gap} cycles after {after}")
        await bench.idle(gap)
        [lst] = await slot_lists(bench, count, [0])
        check_idle_starts(bench, lst)
    bench.log(f"counter at {bench.now}; the wrap at 2^32 cannot be reached from the ports")
    bench.finish()


def check_idle_starts(bench, lst):
    if lst.resolved != "admitted":
        bench.error(f"{lst.name()} after the idle gap: {lst.resolved}")
        return
    cores = [item.planned.core for item in lst.items]
    if cores[:2] != [0, 1]:
        bench.error(f"{lst.name()}: planned cores {cores}, expected both idle cores at once")
    first = lst.items[0]
    bound = (lst.event + SET_GEN + SET_LOAD) & MASK32
    if first.start is None or before(bound, first.start):
        bench.error(f"{lst.name()}: first start {first.start}, expected by {bound} on an idle core")


@cocotb.test()
async def test_flush_mid_list(dut):
    """A flush in the middle of a list clears it; the next slot runs normally"""
    bench = await start(dut, "flush", 108, 120000)
    bench.load_table(0, [cand(first_cce=0, al_code=2, size_mask=0b0011),
                         cand(first_cce=8, al_code=2, size_mask=0b0011),
                         cand(first_cce=16, al_code=3, size_mask=0b0001)])
    bench.load_table(1, [cand(first_cce=0, al_code=1, size_mask=0b0011)])
    bench.set_cfg(0, deadline_offset=20000)
    bench.set_cfg(1, deadline_offset=21000)
    await bench.settle_tables()
    await slot(bench, 0x700)
    lst = await bench.trigger(0)
    await bench.trigger(1)
    await bench.run_until(lambda: sum(i.start is not None for i in bench.items) >= 2, 20000,
                          "two starts")
    slot_cycle = bench.slot_cycle
    await bench.flush()
    await bench.run(3000)
    if not bench.get("sched_regs_slot_seen") or bench.get("sched_regs_slot_cycle") != slot_cycle:
        bench.error("the latched slot start did not survive the flush")
    if bench.get("sched_regs_in_flight"):
        bench.error(f"sched_regs_in_flight {bench.get('sched_regs_in_flight'):#x} after the flush")

    bench.log("next slot after the flush")
    await slot_lists(bench, 0x701, [0, 1], bank=0)
    bench.finish()


@cocotb.test()
async def test_random_lists(dut):
    """Random tables on four carriers with random neighbour latencies and output readiness"""
    seed = int(os.environ.get("TK_RANDOM_SEED", 1109))
    bench = await start(dut, "random", seed - 1000, 400000)
    rng = random.Random(seed)
    bench.pred_latency = lambda hit: rng.randint(1, 30 if hit else 120)
    bench.load_latency = lambda pinned: rng.randint(1, SET_LOAD if pinned else SET_GEN + SET_LOAD)
    bench.release_ready_p = 0.6
    for round_index in range(4):
        for c in range(CARRIERS):
            entries = []
            for index in range(rng.choice([2, 3, 4, 6])):
                entries.append(cand(first_cce=rng.randrange(0, 32), al_code=rng.choice([0, 1, 2, 3, 4, 5]),
                                    size_mask=rng.randrange(0, 16), rnti_mask=rng.randrange(256),
                                    valid=int(rng.random() < 0.85)))
            bench.load_table(c, entries)
            bench.set_cfg(c, mode=rng.choice([0, 0, 1, 2]), list_log=rng.randrange(4),
                          sizes=[rng.choice([0, 12, 20, 40, 64, 100, 140, 141]) for _ in range(4)],
                          rnti_enable=rng.randrange(256),
                          deadline_offset=rng.choice([6000, 12000, 18000, 24000]) + 37 * c)
        await bench.settle_tables()
        await slot(bench, 0x800 + round_index)
        for c in rng.sample(range(CARRIERS), CARRIERS):
            await bench.trigger(c)
            await bench.run(rng.randrange(0, 400))
        await bench.drain(80000)
        bench.log(f"round {round_index} done")
    bench.finish()


def release_commands(bench, lst):
    return [r for r in bench.release_log if r["list"] is lst]


def check_backlog(bench, resumed, count):
    # Held-back commands go out on consecutive cycles once the output unit is ready
    taken = [r["at"] for r in bench.release_log if not before(r["at"], resumed)][:count]
    want = [(resumed + i) & MASK32 for i in range(count)]
    bench.log(f"backlog of {count} release commands taken at {taken}")
    if taken != want:
        bench.error(f"backlog of {count} release commands after {resumed} taken at {taken}, "
                    f"expected {want}")


@cocotb.test()
async def test_in_flight_records_waiting(dut):
    """Triggers while the admitted list's records wait for release are rejected IN_FLIGHT"""
    bench = await start(dut, "recwait", 110, 60000)
    first = await running_list(bench, 8, 0x900)
    if first.resolved != "admitted":
        bench.error(f"{first.name()} resolved {first.resolved}, expected admission")
        bench.finish()
    deadline = first.deadline
    expected = [((deadline + RECORD_BEATS * j) & MASK32) for j in range(len(first.attempts))]

    # Trigger after every decode, while the records wait in the result store
    await bench.run_until(lambda: all(i.start is not None for i in first.items)
                          and bench.quiet_cores(), 20000, "the end of every decode")
    bench.log("trigger while every record of the first list waits for its release cycle")
    waiting = await bench.trigger(0, bank=1, at=(deadline - 40) & MASK32)
    await bench.run_until(lambda: waiting.done, 400, "list-done of the rejected trigger")

    # Trigger between two release commands of the running list
    await bench.run_until(lambda: release_commands(bench, first), 400,
                          "the first release command")
    bench.log("trigger while the first list is being released")
    during = await bench.trigger(0, bank=1, at=(deadline + 2) & MASK32)
    await bench.run_until(lambda: during.done, 400, "list-done of the rejected trigger")
    await bench.run_until(lambda: first.left is not None, 400, "the first list to leave")

    # Running list's commands keep their cycles and order
    commands = release_commands(bench, first)
    cycles = [r["cycle"] for r in commands]
    attempts = [r["attempt"] for r in commands]
    if cycles != expected or attempts != list(range(len(expected))):
        bench.error(f"release commands of {first.name()}: attempts {attempts} cycles {cycles}, "
                    f"expected cycles {expected}")
    for r in commands:
        if r["at"] != (r["cycle"] - OUT_PREP) & MASK32:
            bench.error(f"release command for cycle {r['cycle']} taken at {r['at']} with the "
                        f"output unit always ready")
    for lst in (waiting, during):
        if lst.resolved != "IN_FLIGHT":
            bench.error(f"{lst.name()} resolved {lst.resolved}, expected IN_FLIGHT")

    bench.log("normal slot after the running list left")
    await bench.run(20)
    [again] = await slot_lists(bench, 0x901, [0], bank=1)
    if again.resolved != "admitted":
        bench.error(f"{again.name()} resolved {again.resolved}, expected admission")
    bench.finish()


@cocotb.test()
async def test_reject_waiting(dut):
    """A waiting rejection record counts later rejections until its command leaves"""
    bench = await start(dut, "rejwait", 111, 80000)
    bench.load_table(1, [])
    bench.set_cfg(1, deadline_offset=3000)
    bench.load_table(2, [cand(first_cce=0, al_code=2, size_mask=0b0001)]
                     + [cand(first_cce=0, al_code=5, size_mask=0b0001)] * 3)
    bench.set_cfg(2, deadline_offset=3030)
    bench.load_table(3, [cand(first_cce=0, al_code=3, size_mask=0b0111),
                         cand(first_cce=8, al_code=3, size_mask=0b0111)])
    bench.set_cfg(3, deadline_offset=1500)
    await bench.settle_tables()
    await slot(bench, 0xA00)
    deadline = (bench.slot_cycle + 3000) & MASK32

    # Plan the short list of carrier 2 first, so that it meets its deadline
    await bench.trigger(2)

    # The rejected list is in flight until its record has left on D
    bench.log("deadline rejection, then a trigger of the same carrier that fits")
    missed = await bench.trigger(3)
    await bench.run_until(lambda: missed.resolved, 2000, "the deadline rejection")
    await bench.run_until(lambda: missed.left is not None, 4000, "the deadline record")
    await bench.run(2 * FLAG_LAG)
    bench.set_cfg(3, deadline_offset=30000)
    await bench.run(2)
    fits = await bench.trigger(3)

    bench.log("two rejections before the record's command share one record")
    first = await bench.trigger(1)
    await bench.run_until(lambda: first.resolved, 400, "the first rejection")
    await bench.run(20)
    second = await bench.trigger(1)
    await bench.run_until(lambda: second.resolved, 400, "the second rejection")
    handed = lambda: [r for r in bench.release_log if r["carrier"] == 1 and r["reject"]]
    await bench.run_until(lambda: handed(), 4000, "the rejection record's command")
    if handed()[0]["at"] != (deadline - OUT_PREP) & MASK32:
        bench.error(f"rejection command taken at {handed()[0]['at']}, expected "
                    f"{(deadline - OUT_PREP) & MASK32}")

    # Hold the output unit from here, so that the new record's command is late
    bench.log("a rejection after the command opens a new entry")
    await bench.run(10)
    bench.release_ready_p = 0.0
    third = await bench.trigger(1)
    await bench.run_until(lambda: third.resolved, 400, "the third rejection")

    bench.log("output unit not ready past the new record's command cycle")
    await bench.run(60)
    fourth = await bench.trigger(1)
    await bench.run_until(lambda: fourth.resolved, 400, "the fourth rejection")
    await bench.run(10)
    backlog = sum(1 for r in bench.releases
                  if not before(bench.now, (min(r["cycles"]) - OUT_PREP) & MASK32))
    bench.release_ready_p = 1.0
    resumed = (bench.now + 1) & MASK32
    await bench.run(backlog + 4)
    check_backlog(bench, resumed, backlog)
    if len(handed()) != 2:
        bench.error(f"{len(handed())} rejection commands of carrier 1 so far, expected 2")
    fifth = await bench.trigger(1)
    await bench.run_until(lambda: fifth.resolved, 400, "the fifth rejection")
    await bench.drain(40000)

    if len(handed()) != 3:
        bench.error(f"{len(handed())} rejection commands of carrier 1, expected 3")
    counts = [r["count"] for r in handed()]
    bench.log(f"rejections counted on each record: {counts}")
    for lst in (first, second, third, fourth, fifth):
        if lst.resolved in (None, "admitted", "IN_FLIGHT"):
            bench.error(f"{lst.name()} resolved {lst.resolved}, expected a rejection other "
                        f"than IN_FLIGHT")
    if missed.resolved != "DEADLINE" or fits.resolved != "admitted":
        bench.error(f"{missed.name()} resolved {missed.resolved} and {fits.name()} "
                    f"{fits.resolved}, expected DEADLINE then admission")
    bench.finish()


@cocotb.test()
async def test_region_slot(dut):
    """Trigger checks, deadline and timestamps follow the slot latched at the region's first beat"""
    bench = await start(dut, "region", 112, 120000)
    small = [cand(first_cce=0, al_code=2, size_mask=0b0001)]
    for c in range(CARRIERS):
        bench.load_table(c, small)
    bench.set_cfg(0, deadline_offset=9000)
    bench.set_cfg(1, deadline_offset=9000)
    bench.set_cfg(2, deadline_offset=300)
    bench.set_cfg(3, deadline_offset=12000)
    await bench.settle_tables()

    bench.log("region opened before the first slot start, trigger after it")
    await bench.region(0)
    await slot(bench, 0xB00)
    early = await bench.trigger(0)
    await bench.run_until(lambda: early.resolved, 400, "the rejection")

    bench.log("region in one slot, trigger after the next slot start")
    await bench.run(20)
    await bench.region(1)
    first_slot = bench.slot_cycle
    await bench.run(40)
    await slot(bench, 0xB01)
    old = await bench.trigger(1)

    bench.log("trigger late for its region's slot, in time for the current one")
    await bench.region(2)
    await bench.run(300 - ADMIT_LEAD)
    await slot(bench, 0xB02)
    late = await bench.trigger(2)
    await bench.drain(40000)

    bench.log("region reported in the cycle after a slot start, its first beat on the strobe")
    await bench.slot_start(0xB03)
    new_slot = bench.slot_cycle
    await bench.region(3)
    await bench.run(2)
    same = await bench.trigger(3)
    await bench.drain(40000)

    bench.log("region reported in the cycle of a slot start, its first beat the cycle before")
    bench.pending_region = 0
    bench.region_open[0] = True
    await bench.slot_start(0xB04)
    await bench.run(2)
    before_strobe = await bench.trigger(0)
    await bench.drain(40000)

    if early.resolved != "NO_SLOT":
        bench.error(f"{early.name()} resolved {early.resolved}, expected NO_SLOT")
    if old.slot_count != 0xB00 << 4 or old.deadline != (first_slot + 9000) & MASK32 \
            or old.resolved != "admitted":
        bench.error(f"{old.name()}: slot {old.slot_count:#x}, D {old.deadline}, resolved "
                    f"{old.resolved}, expected slot 0xb000 with D {first_slot + 9000}, admitted")
    if late.resolved != "LATE_TRIGGER":
        bench.error(f"{late.name()} resolved {late.resolved}, expected LATE_TRIGGER")
    if same.slot_count != 0xB03 << 4 or same.resolved != "admitted":
        bench.error(f"{same.name()}: slot {same.slot_count:#x}, resolved {same.resolved}, "
                    f"expected slot 0xb030, admitted")
    # Its deadline from the slot before has passed during the drain above
    if before_strobe.slot_count != 0xB03 << 4 \
            or before_strobe.deadline != (new_slot + 9000) & MASK32 \
            or before_strobe.resolved != "LATE_TRIGGER":
        bench.error(f"{before_strobe.name()}: slot {before_strobe.slot_count:#x}, D "
                    f"{before_strobe.deadline}, resolved {before_strobe.resolved}, expected slot "
                    f"0xb030 with D {new_slot + 9000}, LATE_TRIGGER")
    bench.finish()


@cocotb.test()
async def test_swap_hold(dut):
    """The swap hold runs without a gap from the trigger through the queue and the expansion"""
    bench = await start(dut, "hold", 113, 160000)
    bench.load_table(0, long_table())
    bench.set_cfg(0, deadline_offset=60000)
    bench.load_table(1, [cand(first_cce=0, al_code=2, size_mask=0b0011)])
    bench.set_cfg(1, deadline_offset=62000)
    bench.load_table(2, [])
    await bench.settle_tables()

    # Slow predictions keep the first list's table walk going while the others wait
    bench.pred_latency = lambda hit: 60
    await slot(bench, 0xC00)
    first = await bench.trigger(0)
    queued = await bench.trigger(1)
    empty = await bench.trigger(2)
    await bench.run(40)
    again = await bench.trigger(0, bank=1)
    await bench.drain(70000)

    # Carrier 0 stays held by the first list's walk after its IN_FLIGHT trigger is rejected
    for lst, decided in ((first, first.event), (queued, queued.event)):
        walked = lst.walked_at
        low = bench.hold_first_low.get(lst.ident)
        bench.log(f"{lst.name()}: hold from {lst.cycle} to {low}, last candidate read at "
                  f"{walked}, decided at {lst.event}")
        if walked is None or low is None or before(low, (walked + 1) & MASK32) \
                or before((decided + FLAG_LAG) & MASK32, low):
            bench.error(f"{lst.name()}: hold ended at {low}, expected after the table walk's "
                        f"last candidate read at {walked} and by {decided}")
    for lst, decided in ((empty, empty.event), (again, first.event)):
        low = bench.hold_first_low.get(lst.ident)
        if low is None or before(low, (lst.cycle + 1) & MASK32) \
                or before((decided + FLAG_LAG) & MASK32, low):
            bench.error(f"{lst.name()}: hold ended at {low}, expected after the trigger and by "
                        f"{decided}")
    if (queued.resolved, empty.resolved, again.resolved) != ("admitted", "EMPTY", "IN_FLIGHT"):
        bench.error(f"outcomes {queued.resolved}, {empty.resolved}, {again.resolved}, expected "
                    f"admitted, EMPTY and IN_FLIGHT")
    bench.finish()


@cocotb.test()
async def test_incomplete_and_window(dut):
    """INCOMPLETE after the other rules, on the list's bank and the window copied at the trigger"""
    bench = await start(dut, "incomplete", 114, 120000)
    table = [cand(first_cce=0, al_code=2, size_mask=0b0001),
             cand(first_cce=4, al_code=2, size_mask=0b0001),
             cand(first_cce=30, al_code=2, size_mask=0b0001),
             cand(first_cce=60, al_code=3, size_mask=0b0001),
             cand(first_cce=5, al_code=0, size_mask=0b0100),
             cand(first_cce=40, al_code=0, size_mask=0b0001),
             cand(first_cce=36, al_code=1, size_mask=0b0001)]
    bench.load_table(2, table)
    bench.set_cfg(2, window_base=2, window_count=1, deadline_offset=40000)
    await bench.settle_tables()

    # Clear CCE 5 and 33 of the window in bank 0, and flags that no attempt may read
    clear = [64 + 5, 64 + 33, 5, 40]
    bench.complete = [ALL_COMPLETE & ~sum(1 << b for b in clear), ALL_COMPLETE & ~(1 << 64)]
    await slot(bench, 0xD00)
    wide = await bench.trigger(2, bank=0, window=(2, 2))
    await bench.drain(60000)
    reasons = [a["invalid"] for a in wide.attempts]
    bench.log(f"{wide.name()} with window (2, 2): reasons {reasons}")
    if reasons.count("INCOMPLETE") != 2 or "CCE_RANGE" not in reasons \
            or "K_OVER_E" not in reasons:
        bench.error(f"scenario needs two INCOMPLETE, one CCE_RANGE and one K_OVER_E attempt, "
                    f"got {reasons}")

    bench.log("window moved at the trigger, bank 1")
    await slot(bench, 0xD01)
    bench.complete = [ALL_COMPLETE, ALL_COMPLETE & ~(1 << (96 + 5))]
    moved = await bench.trigger(2, bank=1, window=(3, 1))
    await bench.drain(60000)
    reasons = [a["invalid"] for a in moved.attempts]
    bench.log(f"{moved.name()} with window (3, 1): reasons {reasons}")
    if reasons.count("INCOMPLETE") != 1 or moved.resolved != "admitted":
        bench.error(f"{moved.name()}: reasons {reasons}, resolved {moved.resolved}")
    bench.finish()


@cocotb.test()
async def test_reject_window_kept(dut):
    """A rejection right after the last one's release command leaves that window in the table"""
    bench = await start(dut, "rejkeep", 115, 80000)
    bench.load_table(1, [])
    bench.set_cfg(1, deadline_offset=2000)
    await bench.settle_tables()
    await slot(bench, 0xE00)
    deadline = (bench.slot_cycle + 2000) & MASK32
    handed = lambda: [r for r in bench.release_log if r["carrier"] == 1 and r["reject"]]

    for offset in (0, 3, 6, 9, 12):
        first = await bench.trigger(1)
        await bench.run_until(lambda: handed() and handed()[-1]["list"] is first, 4000,
                              "the rejection record's command")
        fired = handed()[-1]["at"]
        cycle = handed()[-1]["cycle"]
        await bench.run(offset)
        bench.log(f"rejection {offset} cycles after the command for cycle {cycle}")
        second = await bench.trigger(1)
        await bench.run_until(lambda: second.resolved, 400, "the second rejection")
        await bench.run_until(lambda: handed() and handed()[-1]["list"] is second, 4000,
                              "the second record's command")
        bench.log(f"second rejection decided at {second.event}, command of the first at {fired}")
    await bench.drain(40000)
    bench.finish()


@cocotb.test()
async def test_done_merge(dut):
    """List-done requests of rejected lists wait while dispatch reports list-done"""
    bench = await start(dut, "merge", 116, 100000)
    one = [cand(first_cce=0, al_code=0, size_mask=0b0001)]
    for c in range(3):
        bench.load_table(c, one)
        bench.set_cfg(c, deadline_offset=2600 + 200 * c, sizes=[20, 0, 0, 0])
    bench.load_table(3, [])
    bench.set_cfg(3, deadline_offset=600)
    await bench.settle_tables()

    # Rate recoveries far faster than RREC bring list-done events of dispatch close together
    for index, latency in enumerate((1, 2, 3, 5, 8, 12)):
        bench.rrec_latency = lambda attempt, latency=latency: latency
        await slot(bench, 0xF00 + latency)
        lists = [await bench.trigger(0), await bench.trigger(1)]
        empty = await bench.trigger(3)
        lists.append(await bench.trigger(2))
        await bench.run(latency)
        await bench.trigger(3)

        # Time the empty lists of carrier 3, decided at their checks, onto the list-done of
        # the later lists, from the delays that the first ones showed
        first = lists[0]
        await bench.run_until(lambda: first.done and empty.done, 20000, "the first list-done")
        dispatch = (first.done[0] - first.event) & MASK32
        prompt = (empty.done[0] - empty.cycle) & MASK32
        for number, lst in enumerate(lists[1:]):
            await bench.run_until(lambda: lst.event is not None, 20000, "the next admission")
            target = (lst.event + dispatch - prompt + (index + number) % 3 - 1) & MASK32
            if before((bench.now + 2) & MASK32, target):
                await bench.trigger(3, at=target)
        await bench.drain(20000)
    bench.log(f"{bench.merge_meets} cycles with a waiting list-done request and a dispatch "
              f"list-done")
    if bench.merge_meets == 0:
        bench.error("no list-done request of a rejected list met a dispatch list-done")
    bench.finish()


@cocotb.test()
async def test_lead_rejections(dut):
    """Four lists undecided at their leads keep their first record's window and leave on D"""
    bench = await start(dut, "lead", 117, 80000)
    bench.load_table(0, long_table())
    for c in range(1, CARRIERS):
        bench.load_table(c, [cand(first_cce=0, al_code=c, size_mask=0b0001)])
    offsets = [600, 750, 760, 770]
    for c in range(CARRIERS):
        bench.set_cfg(c, deadline_offset=offsets[c])
    await bench.settle_tables()

    # Slow predictions hold carrier 0's expansion, and the others wait behind it
    bench.pred_latency = lambda hit: 60
    await slot(bench, 0x1000)
    deadlines = [(bench.slot_cycle + offset) & MASK32 for offset in offsets]
    lists = [await bench.trigger(c) for c in range(CARRIERS)]
    await bench.drain(20000)
    for lst in lists:
        if lst.resolved != "UNDECIDED" or lst.event is None \
                or (lst.event - lst.lead) & MASK32 > LIST_REJECT_LAG:
            bench.error(f"{lst.name()} resolved {lst.resolved} at {lst.event}, expected "
                        f"UNDECIDED from {lst.lead}")
    cycles = [r["cycle"] for r in bench.release_log if r["kind"] == "list"]
    bench.log(f"rejection records for cycles {cycles}")
    if cycles != deadlines:
        bench.error(f"rejection records for cycles {cycles}, expected {deadlines}")
    bench.finish()


def commands(bench, carrier, kind):
    return [r for r in bench.release_log if r["carrier"] == carrier and r["kind"] == kind]


@cocotb.test()
async def test_consecutive_checks(dut):
    """A check sees the window that the check in the cycle before took"""
    bench = await start(dut, "consecutive", 118, 60000)
    small = [cand(first_cce=0, al_code=2, size_mask=0b0011)]
    offsets = [9000, 9005, 9010]
    for c, offset in enumerate(offsets):
        bench.load_table(c, small)
        bench.set_cfg(c, deadline_offset=offset)
    await bench.settle_tables()
    await slot(bench, 0x1100)
    deadline = (bench.slot_cycle + offsets[0]) & MASK32
    for c in range(3):
        await bench.region(c)
    lists = [await bench.trigger(c) for c in range(3)]
    if [lst.check for lst in lists] != [(lists[0].check + c) & MASK32 for c in range(3)]:
        bench.error(f"scenario needs checks in consecutive cycles, got "
                    f"{[lst.check for lst in lists]}")
    await bench.drain(40000)

    # The record of the rejected list goes after both windows, [D, D + 10) and [D + 10, D + 20)
    outcomes = [lst.resolved for lst in lists]
    if outcomes != ["admitted", "WINDOW", "admitted"]:
        bench.error(f"outcomes {outcomes}, expected admitted, WINDOW and admitted")
    records = [r["cycle"] for r in commands(bench, 1, "entry")]
    if records != [(deadline + 20) & MASK32]:
        bench.error(f"carrier 1's rejection record for {records}, expected {deadline + 20}")
    bench.finish()


@cocotb.test()
async def test_shrunk_window_reused(dut):
    """A list rejected at its lead gives back all but its first record's window, from the
    next cycle on, and a trigger of its carrier checked in that cycle is IN_FLIGHT"""
    bench = await start(dut, "shrink", 119, 80000)
    small = [cand(first_cce=0, al_code=2, size_mask=0b0001)]
    bench.load_table(0, [cand(first_cce=i, al_code=0, size_mask=0b1111) for i in range(12)])
    bench.set_cfg(0, deadline_offset=600, sizes=[40, 60, 100, 0])
    bench.load_table(1, [cand(first_cce=0, al_code=0, size_mask=0b0001)])
    bench.set_cfg(1, mode=MODE_KNOWN, list_log=0, deadline_offset=800)
    bench.load_table(2, small)
    bench.set_cfg(2, deadline_offset=800)
    bench.load_table(3, small)
    bench.set_cfg(3, deadline_offset=604)
    await bench.settle_tables()

    # Slow predictions keep the long list undecided until its lead
    bench.pred_latency = lambda hit: 40
    await slot(bench, 0x1200)
    start_cycle = bench.slot_cycle
    long_list = await bench.trigger(0)
    lead = long_list.lead
    early = await bench.trigger(2, at=(start_cycle + 300) & MASK32)
    await bench.region(1)
    await bench.region(3)

    # Fast answers from here, so that the list checked after the lead is admitted
    await bench.run_until(lambda: not before(bench.now, (lead - 45) & MASK32), 1000,
                          "45 cycles before the lead")
    bench.pred_latency = lambda hit: 2
    same = await bench.trigger(0, at=(lead - CHECK_DELAY) & MASK32)
    reused = await bench.trigger(1, at=(lead + 1 - CHECK_DELAY) & MASK32)
    kept = await bench.trigger(3, at=(lead + 2 - CHECK_DELAY) & MASK32)
    await bench.drain(40000)

    if long_list.count != 48:
        bench.error(f"scenario needs 48 attempts, got {long_list.count}")
    want = [(long_list, "UNDECIDED"), (early, "WINDOW"), (same, "IN_FLIGHT"),
            (reused, "admitted"), (kept, "WINDOW")]
    for lst, outcome in want:
        if lst.resolved != outcome:
            bench.error(f"{lst.name()} resolved {lst.resolved}, expected {outcome}")
    if [lst.check for lst in (same, reused, kept)] != [lead, (lead + 1) & MASK32,
                                                        (lead + 2) & MASK32]:
        bench.error(f"scenario needs checks at {lead} to {lead + 2}")
    deadline = long_list.deadline
    records = [r["cycle"] for r in commands(bench, 0, "list")]
    if records != [deadline]:
        bench.error(f"record of {long_list.name()} for {records}, expected {deadline}")
    bench.finish()


@cocotb.test()
async def test_entry_after_list_rejection(dut):
    """A list rejection and a check rejection of one carrier in one cycle, with the carrier's
    waiting entry handed over in the next cycle carrying that check rejection's count"""
    bench = await start(dut, "meet", 120, 80000)
    bench.load_table(0, [cand(first_cce=0, al_code=0, size_mask=0b0001)])
    bench.set_cfg(0, mode=MODE_KNOWN, deadline_offset=600)
    await bench.settle_tables()

    # The only prediction is answered after the lead
    bench.pred_latency = lambda hit: 1000
    await slot(bench, 0x1300)
    start_cycle = bench.slot_cycle
    running = await bench.trigger(0)
    lead = running.lead
    await bench.run(40)

    # A table swap after the walk moves D of the next regions to lead + 9
    bench.set_cfg(0, deadline_offset=(lead + 9 - start_cycle) & MASK32)
    await bench.run(4)
    first = await bench.trigger(0, bank=1)
    await bench.run_until(lambda: first.done, 400, "list-done of the first rejected trigger")
    counted = await bench.trigger(0, bank=1, at=(lead - CHECK_DELAY) & MASK32)
    await bench.run_until(lambda: counted.done, 400, "list-done of the second rejected trigger")
    await bench.run(4)
    later_one = await bench.trigger(0, bank=1)

    # The held prediction is answered and unpinned after the lead
    await bench.run_until(lambda: bench.pred_pending is None, 2000, "the prediction answer")
    await bench.drain(40000)

    for lst, outcome in ((running, "UNDECIDED"), (first, "IN_FLIGHT"), (counted, "IN_FLIGHT"),
                         (later_one, "IN_FLIGHT")):
        if lst.resolved != outcome:
            bench.error(f"{lst.name()} resolved {lst.resolved}, expected {outcome}")
    if counted.check != lead:
        bench.error(f"scenario needs a check at the lead {lead}, got {counted.check}")
    entries = [(r["at"], r["cycle"], r["count"]) for r in commands(bench, 0, "entry")]
    want = [((lead + 1) & MASK32, (lead + 9) & MASK32, 1),
            ((later_one.check + 64 - OUT_PREP) & MASK32, (later_one.check + 64) & MASK32, 0)]
    bench.log(f"rejection entries handed over (at, cycle, count): {entries}")
    if entries != want:
        bench.error(f"rejection entries handed over {entries}, expected {want}")
    records = [r["cycle"] for r in commands(bench, 0, "list")]
    if records != [running.deadline]:
        bench.error(f"record of {running.name()} for {records}, expected {running.deadline}")
    bench.finish()


@cocotb.test()
async def test_reject_in_plan_done_cycle(dut):
    """A check rejection in the planner's done cycle leaves the commit where the list
    sequence puts it"""
    bench = await start(dut, "done", 121, 80000)
    one = [cand(first_cce=0, al_code=0, size_mask=0b0001)]
    for c, offset in ((0, 4000), (1, 4010), (3, 4020)):
        bench.load_table(c, one)
        bench.set_cfg(c, mode=MODE_KNOWN, list_log=0, deadline_offset=offset)
    bench.load_table(2, [])
    bench.set_cfg(2, deadline_offset=3000)
    await bench.settle_tables()

    # Cache hits are answered in two cycles
    bench.pred_latency = lambda hit: 2
    await slot(bench, 0x1400)
    rounds = [(0, None), (1, "opens the entry"), (3, "counts into the entry")]
    for carrier, rejection in rounds:
        lst = await bench.trigger(carrier)
        commit = cached_commit(lst.check, MODE_KNOWN, 1, 1)
        other = None
        if rejection is not None:
            other = await bench.trigger(2, at=(commit - 1 - CHECK_DELAY) & MASK32)
        await bench.run_until(lambda: lst.resolved, 400, "the decision")
        if lst.resolved != "admitted" or lst.event != commit:
            bench.error(f"{lst.name()} {lst.resolved} at {lst.event}, expected a commit at "
                        f"{commit}" + (f" with a rejection that {rejection} in the cycle "
                                       f"before" if rejection else " with nothing else to do"))
        if other is not None and (other.check != (commit - 1) & MASK32
                                  or other.outcome != "EMPTY"):
            bench.error(f"scenario needs an EMPTY check at {commit - 1}, got {other.outcome} "
                        f"at {other.check}")
        await bench.run(1000)
    await bench.drain(40000)
    counts = [r["count"] for r in commands(bench, 2, "entry")]
    if counts != [1]:
        bench.error(f"carrier 2's rejection entries with counts {counts}, expected one with 1")
    bench.finish()
