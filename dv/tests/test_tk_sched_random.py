"""Scheduler window rules under random triggers"""

import collections
import copy
import os
import random

import cocotb
from cocotb.triggers import Timer

from test_tk_sched import (CARRIERS, CHECK_DELAY, CHECK_REASONS, DISPATCH_LEAD, DONE_PROMPT,
                           FLAG_LAG, LIST_REJECT_LAG, MODE_BCAST, MODE_BLIND, MODE_KNOWN,
                           OUT_PREP, REASONS, cand, expand, start)
from tkmodel.timing import (ADMIT_LEAD, MASK32, RECORD_BEATS, Plan, before, cached_commit,
                            lead_cycle, overlap, settle)

# Seeds of the runs with the sink always ready, and of the runs with sink stalls
SEEDS = (2401, 2402, 2403)
STALL_SEEDS = (2411, 2412)

# Rounds of one slot each per seed, about 45 triggers a round
ROUNDS = int(os.environ.get("TK_RANDOM_ROUNDS", 24))

# Cycles after its window in which a record may still be released under sink stalls
STALL_LEAVE_MARGIN = 96

# Share of the triggers of a carrier with a list in flight that are sent
STRAY_P = 0.3

# Plan verdicts of lists with deadlines closer than this to their check may depend on when
# they are planned
FAR = 1200

# Cycles before a check by which every earlier list must be decided for a lone list
QUIET_BEFORE = 32

# Cycles in which a cache hit's prediction is answered, as the fixed commit cycle of a lone
# list assumes
CACHED_ANSWER = 2

# Share of bursts that send a carrier's triggers in consecutive cycles, of those that move the
# second trigger behind one or two other carriers, of lists timed at the lead that get a
# check of another carrier in their give-back cycle or the one after, of rounds with a flush
# in their midst or at their end, and of rounds that end with a list timed at its lead on
# its own
REPEAT_P = 0.25
SPLIT_P = 0.5
PROBE_P = 1.0
FLUSH_P = 0.35
FLUSH_END_P = 0.25
GIVE_BACK_P = 0.6

# Offsets of the lead of a list timed at its lead from its commit, which is fixed when all
# its sets are cached and it meets nothing. A list whose lead comes before its commit is
# UNDECIDED, so the list timed on its own at the end of a round draws that half of the time.
LEAD_OFFSETS = (-1, 0, 0, 1)
LONE_LEAD_OFFSETS = (-1, -1, 0, 1)

# Cycles from the commit of a list admitted ahead of a flush to the flush, and from a flush
# to the trigger behind it, short enough for the stored times to reach past the plan behind
# the flush
FLUSH_AFTER_COMMIT = (1, 6)
TRIGGER_AFTER_FLUSH = (2, 6)

# Share of steps that aim a stray trigger at a list whose records are about to leave
LEAVING_P = 0.2

# Chance per cycle that the list-rejection note's ready goes low, and the longest run of low
# cycles. The output unit writes a held note within 8 cycles, so a run is followed by a
# ready cycle.
NOTE_LOW_P = (0.0, 0.2, 0.5)
NOTE_LOW_RUN = 7

# Kept below 1.0, so that the bench allows a list-rejection note taken late
NOTE_READY = 0.999999


def later_cycle(first, second):
    return second if before(first, second) else first


def random_table(rng):
    """A candidate table with few valid attempts and a random attempt count."""
    pick = rng.random()
    if pick < 0.1:
        return []
    if pick < 0.25:
        # Over 48 attempts, all invalid except maybe candidate 0
        entries = [cand(first_cce=i % 32, al_code=5, size_mask=0xF)
                   for i in range(rng.randint(13, 15))]
        if rng.random() < 0.5:
            entries[0] = cand(first_cce=0, al_code=1, size_mask=0b0001)
        return entries
    valid = rng.choice([0, 1, 1, 2, 2, 3])
    return valid_entries(rng, valid) + invalid_entries(
        rng, max(0, rng.choice([1, 2, 3, 4, 6, 8, 12, 20, 33, 47, 48]) - valid))


def timed_table(rng):
    """A blind table with one or two valid attempts and at least two attempts."""
    valid = rng.randint(1, 2)
    return valid_entries(rng, valid) + invalid_entries(rng, rng.choice([1, 2, 3, 6, 12, 20]))


def valid_entries(rng, count):
    return [cand(first_cce=4 * i, al_code=rng.choice([1, 2]), size_mask=1 << rng.randrange(2))
            for i in range(count)]


def invalid_entries(rng, attempts):
    # Candidates at AL 32, one to four sizes each
    entries = []
    while attempts:
        bits = min(4, attempts, rng.randint(1, 4))
        entries.append(cand(first_cce=rng.randrange(32), al_code=5, size_mask=(1 << bits) - 1))
        attempts -= bits
    return entries


class Stress:
    """Random triggers on top of the scheduler bench, with the window invariants."""

    def __init__(self, bench, stalls):
        self.bench = bench
        self.stalls = stalls
        self.recent_checks = [[] for _ in range(CARRIERS)]
        self.triggers = 0
        self.records = 0
        self.outcomes = collections.Counter()
        self.kinds = collections.Counter()
        self.seen = collections.Counter()
        self.stall_left = 0
        self.release_hold = None
        self.base_ready = 1.0
        self.note_low_p = 0.0
        self.note_low_left = 0
        self.fast = False
        self.lead_offsets = LEAD_OFFSETS
        self.rng = random.Random(0)
        self.flush_rng = random.Random(1000)
        self.note_rng = random.Random(1)
        bench.pred_latency = lambda hit: CACHED_ANSWER if self.fast else bench.rng.randint(2, 12)
        step = bench.step
        run_checks = bench.run_checks

        async def stepped():
            if stalls:
                self.stall_cycle()
            self.note_cycle()
            await step()
            self.after_cycle(bench.now)

        def checked(now):
            self.cut_at_note(now)

            # Judge a check right behind a check rejection of its carrier too. The bench holds
            # back every check within FLAG_LAG cycles of the carrier's last closure, but a
            # trigger rejected at its check never puts a list in flight, so only a list that
            # has left counts here.
            closed = bench.closed_at
            bench.closed_at = list(self.left_at)
            try:
                run_checks(now)
            finally:
                bench.closed_at = closed

        bench.step = stepped
        bench.run_checks = checked
        bench.check_done_timing = self.done_timing(bench.check_done_timing)
        self.left_at = [None] * CARRIERS
        self.other_plan = None
        apply_flush = bench.apply_flush
        model_admission = bench.model_admission

        def flushed(now):
            cleared = bench.plan.flushed()
            self.other_plan = copy.deepcopy(bench.plan)
            apply_flush(now)
            bench.plan = cleared
            self.left_at = [None] * CARRIERS

        def admission(lst, now):
            verdict = model_admission(lst, now)
            self.first_after_flush(lst, now, verdict)
            return verdict

        bench.apply_flush = flushed
        bench.model_admission = admission

    # -- sink stalls

    def stall_cycle(self):
        bench = self.bench
        if self.release_hold is not None \
                and not before(self.release_hold, (bench.now + 1) & MASK32):
            bench.release_ready_p = 0.0
            return
        if self.stall_left:
            self.stall_left -= 1
            bench.release_ready_p = 0.0
            return
        bench.release_ready_p = self.base_ready
        if self.rng.random() < 1 / 250:
            self.stall_left = self.rng.randint(4, 40)

    # -- list-rejection notes

    def note_cycle(self):
        """Ready of the list-rejection note for the next cycle."""
        bench = self.bench
        cycle = (bench.now + 1) & MASK32
        ready = NOTE_READY
        if self.note_low_left:
            self.note_low_left -= 1
            ready = 0.0 if self.note_low_left else NOTE_READY
        elif self.note_rng.random() < self.note_low_p:
            self.note_low_left = self.note_rng.randint(1, NOTE_LOW_RUN)
            ready = 0.0

        # Keep it high from a lead on, because the bench wants the note of a list left
        # undecided at its lead within LIST_REJECT_LAG cycles
        if any(lst.checked and lst.outcome is None and lst.resolved is None
               and not lst.flushed and not before(cycle, lst.lead)
               and not before((lst.lead + LIST_REJECT_LAG) & MASK32, cycle)
               for lst in bench.lists):
            ready = NOTE_READY
        bench.list_reject_ready_p = ready

    def cut_at_note(self, now):
        """Give back the window of a DEADLINE list that met other work, whose decision is
        known only from its note, ahead of the checks of the note's first cycle."""
        bench = self.bench
        if not bench.get("sched_out_list_reject_valid"):
            return
        carrier = bench.get("sched_out_list_reject_carrier")
        lst = next((other for other in bench.lists
                    if other.carrier == carrier and not other.flushed and other.checked
                    and other.resolved is None and other.outcome is None), None)
        if lst is None:
            return
        if getattr(lst, "noted", None) is None:
            lst.noted = now
        if lst.shrunk or bench.get("sched_out_list_reject_reason") != REASONS["DEADLINE"]:
            return
        previous = getattr(self, "note_seen", None)
        if previous is not None and previous[0] == (now - 1) & MASK32 and previous[1] is not lst:
            self.seen["DEADLINE note behind another note"] += 1
        bench.release.reject_after_check(carrier, (now - 1) & MASK32)
        lst.shrunk = True
        lst.cut = (now - 1) & MASK32
        self.seen["DEADLINE window given back at its note"] += 1

    def done_timing(self, check_done_timing):
        """List-done of a list rejected after its check, judged against its decision,
        because its note may still be held when the list-done comes."""
        bench = self.bench

        def judged(lst, now):
            decided = self.cut_cycle(lst, pending=True)
            if lst.resolved is not None or lst.outcome is not None or decided is None:
                check_done_timing(lst, now)
                return
            self.seen["list-done ahead of a held note"] += 1
            if before(now, decided) or (now - decided) & MASK32 > DONE_PROMPT + 1:
                bench.error(f"list-done for {lst.name()} at {now}, its window given back at "
                            f"{decided}, expected at once")

        return judged

    def after_cycle(self, now):
        bench = self.bench
        if bench.out_done_now is not None and not bench.written.get("flush"):
            self.left_at[bench.out_done_now[0]] = now
        if bench.get("sched_out_list_reject_valid"):
            carrier = bench.get("sched_out_list_reject_carrier")
            self.note_seen = (now, next((lst for lst in bench.lists if lst.carrier == carrier
                                         and not lst.flushed and lst.resolved is None
                                         and lst.outcome is None and lst.checked), None))
            if not bench.list_reject_ready:
                self.seen["list rejection note held"] += 1
        self.cut_at_plan(now)

    def cut_at_plan(self, now):
        """Give back the window of a lone DEADLINE list in its commit cycle, so that the
        checks of the next cycle see the part given back."""
        bench = self.bench
        passed = [lst for lst in bench.lists
                  if lst.checked and lst.outcome is None and not lst.flushed]
        for lst in passed:
            if lst.resolved is not None or lst.shrunk or not lst.valid:
                continue
            commit = self.timed_commit(lst)
            if commit != now:
                continue
            if not all(self.quiet(other, lst, commit) for other in passed if other is not lst):
                continue
            plan = copy.deepcopy(bench.plan)
            result = plan.admit((commit + DISPATCH_LEAD) & MASK32, lst.deadline,
                                bench.plan_inputs(lst), len(lst.attempts))
            outcome, decided = settle(lst.deadline, commit, result.reason or "admitted")
            if outcome != "DEADLINE":
                continue
            bench.release.reject_after_check(lst.carrier, decided)
            lst.shrunk = True
            lst.cut = commit
            self.seen["DEADLINE window given back at its plan"] += 1

    def timed_commit(self, lst):
        """Commit cycle of a list whose sets were all answered as cache hits, or None while a
        prediction is missing or was answered later."""
        if len(lst.predictions) != len(lst.valid):
            return None
        if any((p["answer"] - p["at"]) & MASK32 != CACHED_ANSWER for p in lst.predictions):
            return None
        return cached_commit(lst.check, lst.cfg["mode"], len(lst.attempts), len(lst.valid))

    # -- carrier state

    def lists_of(self, carrier):
        return [lst for lst in self.bench.lists if lst.carrier == carrier and not lst.flushed]

    def settled(self, carrier):
        # Settings and table may change only with no trigger of the carrier unchecked or
        # undecided, because the expansion reads them after the check
        if any(w[0] == carrier for w in self.bench.table_writes):
            return False
        if self.bench.pending_trigger is not None and self.bench.pending_trigger[0] == carrier:
            return False
        return all(lst.checked and (lst.outcome is not None or lst.resolved is not None)
                   for lst in self.lists_of(carrier))

    def free_bank(self, carrier):
        for bank in (self.bench.next_bank[carrier], self.bench.next_bank[carrier] ^ 1):
            if all(lst.done for lst in self.lists_of(carrier) if lst.bank == bank):
                return bank
        return None

    def check_allowed(self, carrier, check):
        bench = self.bench
        running = bench.open_list(carrier)
        if check in self.recent_checks[carrier]:
            return False
        if running is None:
            return True
        return self.clear_of_leaving(running, check)

    def clear_of_leaving(self, running, check):
        """Whether a check of the running list's carrier stays off the cycle in which the
        list leaves and the FLAG_LAG cycles after it, which the bench does not judge. Under
        sink stalls the release commands are held back when that cycle is not known yet."""
        bench = self.bench
        left = None
        for cycle, (carrier, lst) in bench.out_done_at.items():
            if lst is running:
                left = cycle

        # Records taken by the output unit leave in order, each from its window or the end
        # of the one ahead
        free = bench.out_free
        for record in bench.out_queue:
            start = record.get("start")
            if start is None:
                start = later_cycle(later_cycle(record["cycle"], free), (bench.now + 1) & MASK32)
            free = (start + RECORD_BEATS) & MASK32
            if record["list"] is running and record["ends_list"]:
                left = free
        if left is not None:
            return before(check, left) or before((left + FLAG_LAG) & MASK32, check)

        # Not yet leaving: the last record starts on its window at the earliest
        records = len(running.attempts) if running.resolved == "admitted" else 1
        first = later_cycle((bench.now + 1) & MASK32,
                            (running.deadline + RECORD_BEATS * (records - 1)) & MASK32)
        if before(check, (first + RECORD_BEATS) & MASK32):
            return True
        if self.stalls:
            # Hold every release command back until the check, so that the list leaves after it
            hold = self.release_hold
            self.release_hold = check if hold is None else later_cycle(hold, check)
            return True

        # With the sink always ready every record leaves on its window
        count = max(running.count, 1)
        if running.resolved not in (None, "admitted"):
            count = 1
        last = (running.deadline + RECORD_BEATS * count) & MASK32
        short = (running.deadline + RECORD_BEATS) & MASK32
        if running.resolved is None and not before((short + FLAG_LAG) & MASK32, check):
            return False
        return before((last + FLAG_LAG) & MASK32, check)

    # -- deadlines

    def deadline_for(self, kind, carrier, cfg, trigger, check):
        """Deadline of a trigger of the given kind, and the kind actually used."""
        rng = self.rng
        deadline = None
        if kind == "equal":
            deadline = self.cluster
        elif kind == "packed":
            deadline = (self.cluster + RECORD_BEATS * rng.randint(-6, 14)
                        + rng.choice([0, 0, 0, 1, 2, 3, 4])) & MASK32
        elif kind == "spread":
            deadline = (check + rng.randint(1400, 2400)) & MASK32
        elif kind == "tight":
            deadline = self.tight(carrier, cfg, trigger, check)

        # A lone list commits a fixed time after its check when its sets are answered as
        # cached, so its check is placed to commit just before, on or just after its lead
        if kind == "near":
            _, attempts = expand(cfg, self.bench.table[carrier])
            valid = sum(1 for a in attempts if a.get("key") is not None)
            if 0 < len(attempts) <= 48 and (not valid or self.fast):
                offset = (cached_commit(0, cfg["mode"], len(attempts), valid) + ADMIT_LEAD
                          + rng.choice(self.lead_offsets))
                deadline = (check + offset) & MASK32
                if not valid:
                    return deadline, "lead commit"

                # As for tight deadlines, only one that an idle plan from the trigger misses
                if not self.admitted_idle(attempts, trigger, deadline):
                    return deadline, "lead plan"
                deadline = None

        # A plan verdict close to the deadline would depend on when the list is planned, so
        # such deadlines are moved next to the check's lead, where none is planned in time
        span = (deadline - check) & MASK32 if deadline is not None else None
        if deadline is None or (kind in ("equal", "packed")
                                and ADMIT_LEAD + 20 < span < FAR):
            kind = "near"
            deadline = (check + ADMIT_LEAD + rng.randint(-4, 20)) & MASK32
        return deadline, kind

    def tight(self, carrier, cfg, trigger, check):
        rng = self.rng
        # Only a deadline that even an idle plan from the trigger misses, so that the
        # verdict does not depend on when the list is planned
        deadline = (check + ADMIT_LEAD + rng.randint(20, 220)) & MASK32
        _, attempts = expand(cfg, self.bench.table[carrier])
        valid = [a for a in attempts if a.get("key") is not None]
        if not valid or len(attempts) > 48:
            return None
        return None if self.admitted_idle(attempts, trigger, deadline) else deadline

    def admitted_idle(self, attempts, trigger, deadline):
        # Verdict of an idle plan from the trigger with every set cached
        valid = [a for a in attempts if a.get("key") is not None]
        plan = Plan(keep_core_started=True)
        result = plan.admit((trigger + DISPATCH_LEAD) & MASK32, deadline,
                            [(a["cycles"], a["al"], a["n_code"], True) for a in valid],
                            len(attempts))
        return result.admitted

    # -- stimulus

    async def burst(self, carriers, kinds, stray_p=STRAY_P, modes=None):
        """Open the regions of the carriers, then trigger them in consecutive cycles."""
        bench = self.bench
        rng = self.rng
        picked = []
        for carrier in carriers:
            bank = self.free_bank(carrier)
            if bank is None:
                continue

            # Keep some stray triggers, so that the other rules still get checks
            if bench.open_list(carrier) is not None and rng.random() > stray_p:
                continue
            picked.append((carrier, bank))

            # Both banks free: sometimes trigger the carrier twice in a row
            other = [lst for lst in self.lists_of(carrier) if lst.bank == bank ^ 1]
            if all(lst.done for lst in other) and rng.random() < REPEAT_P:
                picked.append((carrier, bank ^ 1))

        # Sometimes send a carrier's second trigger behind one or two other carriers, so that
        # its check comes two or three cycles after the first
        for index in range(1, len(picked) - 1):
            if picked[index][0] == picked[index - 1][0] and rng.random() < SPLIT_P:
                picked.insert(min(len(picked) - 1, index + rng.randint(1, 2)), picked.pop(index))
                break

        # Drop triggers whose checks the bench cannot judge, until the rest fit back to back
        chosen = list(picked)
        while chosen:
            base = bench.now
            checks = [(base + len(chosen) + 1 + index + CHECK_DELAY) & MASK32
                      for index in range(len(chosen))]
            saved = [list(item) for item in self.recent_checks]
            bad = None
            for index, ((carrier, _), check) in enumerate(zip(chosen, checks)):
                if not self.check_allowed(carrier, check):
                    bad = index
                    break
                self.recent_checks[carrier] = (self.recent_checks[carrier] + [check])[-3:]
            self.recent_checks = saved
            if bad is None:
                break
            chosen.pop(bad)
        if not chosen:
            await bench.step()
            return

        base = bench.now
        timed = []
        for index, (carrier, bank) in enumerate(chosen):
            trigger = (base + len(chosen) + 1 + index) & MASK32
            check = (trigger + CHECK_DELAY) & MASK32
            stray = bench.open_list(carrier) is not None
            repeat = index and chosen[index - 1][0] == carrier
            if repeat:
                kind = "repeat"
            elif self.settled(carrier) and bench.slot_seen:
                kind = rng.choice(kinds)
                if modes is None:
                    mode = rng.choices([MODE_BLIND, MODE_KNOWN, MODE_BCAST], [7, 2, 1])[0]
                else:
                    mode = rng.choice(modes)
                cfg = copy.deepcopy(bench.cfg[carrier])
                cfg["mode"] = mode
                deadline, kind = self.deadline_for(kind, carrier, cfg, trigger, check)
                bench.set_cfg(carrier, mode=mode,
                              deadline_offset=(deadline - bench.slot_cycle) & MASK32)
                if kind == "lead plan" and not stray:
                    timed.append((carrier, check, deadline))
            elif not bench.slot_seen:
                kind = "no slot"
            else:
                kind = "same"
            if stray and self.leaving(bench.open_list(carrier), check):
                self.kinds["stray while records leave"] += 1
            self.kinds["stray" if stray and not repeat else kind] += 1
            self.recent_checks[carrier] = (self.recent_checks[carrier] + [check])[-3:]
        opened = set()
        for carrier, _ in chosen:
            if carrier in opened:
                await bench.step()
            else:
                await bench.region(carrier)
                opened.add(carrier)
        for index, (carrier, bank) in enumerate(chosen):
            # The second region of a carrier belongs to the same slot as the first
            bench.region_open[carrier] = True
            await bench.trigger(carrier, bank=bank)
            self.triggers += 1
        for carrier, check, deadline in timed:
            if rng.random() < PROBE_P and await self.probe(carrier, check, deadline):
                break

    def leaving(self, running, check):
        # The check falls in the running list's records
        return running is not None and not before(check, running.deadline)

    async def probe(self, carrier, check, deadline):
        """Check another carrier, whose window starts on the second record of a list timed
        at its lead, in the cycle in which that list gives back its window or the one after."""
        bench = self.bench
        rng = self.rng
        lst = next((other for other in reversed(bench.lists)
                    if other.carrier == carrier and other.check == check), None)
        if lst is None:
            return False
        _, attempts = expand(lst.cfg, lst.table, lst.window)
        valid = sum(1 for a in attempts if a.get("key") is not None)
        if len(attempts) < 2:
            return False
        commit = cached_commit(check, lst.cfg["mode"], len(attempts), valid)
        lead = lead_cycle(deadline)
        given_back = lead if before(lead, commit) else commit
        target = (given_back + rng.choice([0, 1])) & MASK32
        trigger = (target - CHECK_DELAY) & MASK32
        if not before((bench.now + 2) & MASK32, trigger):
            return False
        others = [c for c in range(CARRIERS) if c != carrier and self.settled(c)
                  and self.free_bank(c) is not None and bench.open_list(c) is None
                  and self.check_allowed(c, target)]
        counted = [c for c in others if 0 < self.count_of(c) <= 48]
        known = [c for c in others if self.count_of(c, MODE_KNOWN)]
        if not counted and not known:
            return False
        other = rng.choice(counted or known)
        if not counted:
            bench.set_cfg(other, mode=MODE_KNOWN)
        bench.set_cfg(other, deadline_offset=(deadline + RECORD_BEATS - bench.slot_cycle)
                      & MASK32)
        bank = self.free_bank(other)
        bench.log(f"carrier {other} checked at {target} against the window of carrier "
                  f"{carrier}, given back at {given_back}")
        await bench.trigger(other, bank=bank, at=trigger)
        self.triggers += 1
        self.recent_checks[other] = (self.recent_checks[other] + [target])[-3:]
        self.kinds["give-back probe"] += 1
        return True

    async def give_back(self):
        """A list alone, timed at its lead with cached sets, and a check of another carrier
        against its window in the cycle in which the list gives it back or the one after."""
        bench = self.bench
        rng = self.rng
        timed = rng.randrange(CARRIERS)
        bench.load_table(timed, timed_table(rng))
        others = [c for c in range(CARRIERS) if c != timed and (0 < self.count_of(c) <= 48
                                                                or self.count_of(c, MODE_KNOWN))]
        if not others:
            other = rng.choice([c for c in range(CARRIERS) if c != timed])
            bench.load_table(other, invalid_entries(rng, rng.randint(1, 8)))
        await bench.settle_tables()
        fast, self.fast = self.fast, True
        self.lead_offsets = LONE_LEAD_OFFSETS
        try:
            bench.log(f"carrier {timed} timed at its lead on its own")
            probes = self.kinds["give-back probe"]
            await self.burst([timed], ["near"], stray_p=0.0, modes=[MODE_BLIND])
            if self.kinds["give-back probe"] == probes:
                bench.log("no check against its window")
            await bench.drain(40000, "the list timed at its lead")
        finally:
            self.fast = fast
            self.lead_offsets = LEAD_OFFSETS

    def count_of(self, carrier, mode=None):
        bench = self.bench
        cfg = dict(bench.cfg[carrier])
        if mode is not None:
            cfg["mode"] = mode
        return len(expand(cfg, bench.table[carrier])[1])

    async def wander(self, cycles, kinds, burst_p, gap, flush_at=None):
        bench = self.bench
        rng = self.rng
        stop = (bench.now + cycles) & MASK32
        while before(bench.now, stop):
            if flush_at is not None and not before(bench.now, flush_at):
                flush_at = await self.flush()
            leaving = [c for c in range(CARRIERS) if bench.open_list(c) is not None
                       and before(bench.open_list(c).deadline, (bench.now + 40) & MASK32)]
            if leaving and rng.random() < LEAVING_P:
                await self.burst([rng.choice(leaving)], kinds, stray_p=1.0)
                await bench.run(rng.randint(0, 8))
                continue
            if rng.random() < burst_p:
                carriers = rng.sample(range(CARRIERS), rng.randint(2, CARRIERS))
            else:
                carriers = [rng.randrange(CARRIERS)]
            await self.burst(carriers, kinds)
            await bench.run(rng.randint(0, gap))

    async def flush(self):
        """Flush with lists under way; returns a later cycle to try again when none is."""
        bench = self.bench
        if not self.busy_lists():
            return (bench.now + 40) & MASK32

        # Draw from a generator of its own, so that the rest of the round draws the same
        # stimulus as without the flush
        main, self.rng = self.rng, self.flush_rng
        try:
            await self.flush_and_follow()
        finally:
            self.rng = main
        return None

    def busy_lists(self):
        bench = self.bench
        return [lst for lst in bench.lists if not lst.flushed
                and (lst.resolved is None or not lst.done or bench.open_list(lst.carrier) is lst)]

    async def flush_and_follow(self):
        """Flush, then trigger a list with valid attempts and a far deadline right behind it."""
        bench = self.bench
        self.invariants(final=False)
        busy = self.busy_lists()
        bench.log(f"flush with {len(busy)} lists under way")
        await bench.flush()
        self.kinds["flush"] += 1
        self.seen["lists cut by a flush"] += len(busy)
        bench.region_open = [False] * CARRIERS

        await bench.run(self.rng.randint(*TRIGGER_AFTER_FLUSH))
        if await self.trigger_planned(fast=True) is not None:
            self.kinds["list behind a flush"] += 1

    async def flush_behind_commit(self):
        """Admit a list, trigger other carriers behind it, and flush a few cycles after its
        commit, so that its stored times reach past the plan of the list behind the flush."""
        bench = self.bench
        rng = self.rng
        lst = await self.trigger_planned(fast=False)
        if lst is None:
            return
        others = [c for c in range(CARRIERS) if c != lst.carrier]
        await self.burst(rng.sample(others, rng.randint(0, 3)), ["spread", "near", "tight"])
        for _ in range(4000):
            if lst.resolved is not None or lst.outcome is not None:
                break
            await bench.step()
        if lst.resolved == "admitted":
            self.kinds["list admitted ahead of a flush"] += 1
            await bench.run(rng.randint(*FLUSH_AFTER_COMMIT))
            await self.flush_and_follow()
        else:
            bench.log(f"{lst.name()} ahead of the flush {lst.outcome or lst.resolved}")
        await bench.drain(40000, "the lists around the flush")

    async def trigger_planned(self, fast):
        """Trigger one carrier whose table gives valid attempts, with a far deadline, in
        known-candidate or broadcast mode when fast and the table allows it. Returns the
        list, or None when no carrier can take one."""
        bench = self.bench
        if not bench.slot_seen:
            return None
        choices = []
        for carrier in range(CARRIERS):
            if not self.settled(carrier) or self.free_bank(carrier) is None \
                    or bench.open_list(carrier) is not None:
                continue
            modes = [mode for mode in (MODE_BLIND, MODE_KNOWN, MODE_BCAST)
                     if self.valid_count(carrier, mode)]
            if fast and set(modes) - {MODE_BLIND}:
                modes = [mode for mode in modes if mode != MODE_BLIND]
            if modes:
                choices.append((carrier, modes))
        if not choices:
            return None
        carrier, modes = self.rng.choice(choices)
        count = len(bench.lists)
        await self.burst([carrier], ["spread"], stray_p=0.0, modes=modes)
        if len(bench.lists) == count:
            return None
        return bench.lists[count]

    def valid_count(self, carrier, mode=None):
        # Valid attempts of the carrier's table, when it passes the attempt count rules
        cfg = dict(self.bench.cfg[carrier])
        if mode is not None:
            cfg["mode"] = mode
        _, attempts = expand(cfg, self.bench.table[carrier])
        if not 0 < len(attempts) <= 48:
            return 0
        return sum(1 for a in attempts if a.get("key") is not None)

    def first_after_flush(self, lst, now, verdict):
        """The first plan after a flush, once more on the stored times as they were before
        it, to count the plans that the clearing decides."""
        other = self.other_plan
        if other is None or verdict is None or not lst.valid:
            return
        self.other_plan = None
        result = verdict[1]
        alternative = other.admit((now + DISPATCH_LEAD) & MASK32, lst.deadline,
                                  self.bench.plan_inputs(lst), len(lst.attempts))
        self.seen["first plan after a flush"] += 1
        if (alternative.admitted, [p.start for p in alternative.attempts]) != \
                (result.admitted, [p.start for p in result.attempts]):
            self.seen["first plan after a flush changed by its stored times"] += 1

    async def no_slot(self):
        """Triggers before the first slot start, one of them with its region opened then
        and its trigger after the slot start."""
        bench = self.bench
        rng = self.rng
        bench.log("triggers before the first slot start")
        for carrier in range(CARRIERS):
            bench.load_table(carrier, random_table(rng))
        await bench.settle_tables()
        await self.burst(rng.sample(range(CARRIERS), rng.randint(2, 3)), ["equal"])
        await bench.run(rng.randint(4, 30))
        await self.burst([rng.randrange(CARRIERS)], ["equal"])
        await bench.run(rng.randint(4, 30))
        carrier = rng.randrange(CARRIERS)
        while self.free_bank(carrier) is None or not self.check_allowed(
                carrier, (bench.now + 3 + CHECK_DELAY) & MASK32):
            await bench.step()
        bank = self.free_bank(carrier)
        await bench.region(carrier)
        await bench.slot_start(0x7F0)
        await bench.trigger(carrier, bank=bank)
        self.recent_checks[carrier] = [(bench.now + CHECK_DELAY) & MASK32]
        self.triggers += 1
        self.kinds["no slot"] += 1
        await bench.drain(20000, "the lists before the first slot")

    async def slot_round(self, number):
        bench = self.bench
        rng = self.rng
        for carrier in range(CARRIERS):
            bench.load_table(carrier, random_table(rng))
            bench.set_cfg(carrier, list_log=rng.choice([0, 0, 1, 2, 3]),
                          sizes=[rng.choice([12, 20, 32]), rng.choice([20, 40, 60]),
                                 rng.choice([0, 40]), 0],
                          rnti_enable=rng.choice([0x0F, 0xFF]))
        await bench.settle_tables()
        await bench.slot_start(0x800 + number)
        await bench.run(2)
        if self.stalls:
            self.base_ready = rng.choice([0.5, 0.7, 0.9, 1.0])
        self.cluster = (bench.slot_cycle + rng.randint(1700, 2400)) & MASK32
        self.fast = number % 2 == 1
        self.note_low_p = self.note_rng.choice(NOTE_LOW_P)
        flush_at = None
        if rng.random() < FLUSH_P:
            flush_at = (self.cluster - rng.randint(200, 1500)) & MASK32

        # Lists that meet around one deadline, then checks near their own lead and the
        # cluster's lead
        early = (self.cluster - bench.now - 1300) & MASK32
        await self.wander(early, ["equal", "equal", "packed", "packed", "packed", "spread",
                                  "tight"], burst_p=0.35, gap=120, flush_at=flush_at)
        late = (self.cluster - bench.now + 40) & MASK32
        await self.wander(late, ["near", "near", "tight", "equal", "packed"], burst_p=0.3,
                          gap=90, flush_at=flush_at)
        await bench.drain(40000, f"the lists of round {number}")
        if rng.random() < GIVE_BACK_P:
            await self.give_back()
        if rng.random() < FLUSH_END_P:
            await self.flush_behind_commit()
        bench.log(f"round {number} done, {self.triggers} triggers so far, "
                  f"outcomes {dict(self.outcomes + self.tally())}")

    def tally(self):
        return collections.Counter(lst.resolved for lst in self.bench.lists
                                   if not lst.flushed and lst.resolved is not None)

    # -- invariants of the window rules

    def invariants(self, final=True):
        """Window invariants over the lists of the bench. Ahead of a flush (final False)
        only what has already left is judged."""
        bench = self.bench
        log = bench.release_log
        lists = [lst for lst in bench.lists if not lst.flushed]

        # Record windows never meet
        windows = sorted(((r["cycle"], r) for r in log), key=lambda item: item[0])
        for (first, a), (second, b) in zip(windows, windows[1:]):
            if before(second, (first + RECORD_BEATS) & MASK32):
                bench.error(f"records for cycles {first} (carrier {a['carrier']}, {a['kind']}) "
                            f"and {second} (carrier {b['carrier']}, {b['kind']}) overlap")

        # Each list that passed its check has its records exactly once, on its window
        for lst in lists:
            if lst.outcome is not None or (not final and lst.left is None):
                continue
            mine = [r for r in log if r["list"] is lst and r["kind"] != "entry"]
            if lst.resolved == "admitted":
                want = [(j, (lst.deadline + RECORD_BEATS * j) & MASK32)
                        for j in range(len(lst.attempts))]
            else:
                want = [(0, lst.deadline)]
            seen = sorted((r["attempt"], r["cycle"]) for r in mine)
            if seen != want:
                bench.error(f"{lst.name()} {lst.resolved}: records {seen[:6]}, expected "
                            f"{want[:6]}")

        # Windows taken at the checks never meet, except in a part given back before
        passed = [lst for lst in lists if lst.checked and lst.outcome is None]
        for index, later in enumerate(passed):
            mine = (later.deadline, (later.deadline + RECORD_BEATS * later.count) & MASK32)
            for earlier in passed[:index]:
                theirs = (earlier.deadline,
                          (earlier.deadline + RECORD_BEATS * earlier.count) & MASK32)
                cut = self.cut_cycle(earlier)
                if cut is not None and before(cut, later.check):
                    theirs = (earlier.deadline, (earlier.deadline + RECORD_BEATS) & MASK32)
                if before(later.check, theirs[1]) and overlap(mine, theirs):
                    bench.error(f"{later.name()} took {mine} at {later.check}, which meets "
                                f"{theirs} of {earlier.name()}")

        # Every check rejection is in exactly one entry record, and each hand-over has one
        entries = [r for r in log if r["kind"] == "entry"]
        handed = sorted((h.carrier, h.release) for h in bench.release.handovers)
        issued = sorted((r["carrier"], r["cycle"]) for r in entries)
        if not final:
            # Commands still to come when the flush clears them are left out
            settled = (bench.now - STALL_LEAVE_MARGIN - OUT_PREP) & MASK32
            handed = [item for item in handed if before(item[1], settled)]
            issued = [item for item in issued if before(item[1], settled)]
        if handed != issued:
            bench.error(f"entry records {issued[:8]}, the model hands over {handed[:8]}")
        for carrier in range(CARRIERS) if final else ():
            rejected = sum(1 for lst in lists if lst.carrier == carrier and lst.checked
                           and lst.outcome in CHECK_REASONS)
            counted = sum(1 + r["count"] for r in entries if r["carrier"] == carrier)
            if rejected != counted:
                bench.error(f"carrier {carrier}: {rejected} check rejections, {counted} in its "
                            f"entry records")
        self.records += len(log)
        self.outcomes += self.tally()
        self.lone_lists([lst for lst in lists if final or lst.resolved is not None])
        self.cover(lists, log)

    def lone_lists(self, lists):
        """Lists that passed their check with every earlier list decided well before it and
        with every set answered as a cache hit, so their decision cycle is fixed."""
        bench = self.bench
        passed = [lst for lst in lists if lst.checked and lst.outcome is None]
        for lst in passed:
            if not lst.attempts:
                continue
            commit = self.timed_commit(lst) if lst.valid else \
                cached_commit(lst.check, lst.cfg["mode"], len(lst.attempts), 0)
            if commit is None and lst.valid and lst.resolved == "UNDECIDED" \
                    and len(lst.predictions) < len(lst.valid):
                # Predictions that the lead cut short were all answered as cached so far
                if all((p["answer"] - p["at"]) & MASK32 == CACHED_ANSWER
                       for p in lst.predictions):
                    commit = cached_commit(lst.check, lst.cfg["mode"], len(lst.attempts),
                                           len(lst.valid))
            if commit is None:
                continue
            if not all(self.quiet(other, lst, commit) for other in passed if other is not lst):
                continue
            label = "with valid attempts" if lst.valid else "without valid attempts"
            self.seen[f"lone list timed, {label}"] += 1
            if before(lst.lead, commit):
                if lst.resolved != "UNDECIDED":
                    bench.error(f"{lst.name()} {lst.resolved} at {lst.event}, expected "
                                f"UNDECIDED at its lead {lst.lead}, since it commits at "
                                f"{commit}")
                else:
                    self.seen[f"lone UNDECIDED, {label}"] += 1
                continue
            if commit == lst.lead:
                self.seen[f"commit in the lead cycle, {label}"] += 1
            if lst.resolved == "DEADLINE":
                noted = getattr(lst, "noted", None)
                if getattr(lst, "cut", None) != commit or noted is None \
                        or not before(commit, noted):
                    bench.error(f"{lst.name()} DEADLINE with its note at {noted}, window given "
                                f"back at {getattr(lst, 'cut', None)}, expected its plan to "
                                f"reject it at {commit} (lead {lst.lead})")
                else:
                    self.seen["lone DEADLINE"] += 1
                continue
            if lst.resolved != "admitted" or lst.event != commit:
                bench.error(f"{lst.name()} {lst.resolved} at {lst.event}, expected its commit "
                            f"at {commit} (lead {lst.lead})")

    def quiet(self, other, lst, commit):
        """Whether another list leaves the list sequence, dispatch and the release reads
        alone from the check of lst to its commit."""
        if before(lst.check, other.check):
            return True
        if other.event is None or before((lst.check - QUIET_BEFORE) & MASK32, other.event):
            return False
        if other.left is not None and before(other.left, lst.check):
            return True
        if any(item.start is None or not before(item.start, lst.check) for item in other.items):
            return False
        return before((commit + QUIET_BEFORE) & MASK32, (other.deadline - ADMIT_LEAD) & MASK32)

    def cover(self, lists, log):
        checks = sorted(lst.check for lst in lists if lst.checked)
        seen = self.seen
        seen["consecutive checks"] += sum(1 for a, b in zip(checks, checks[1:])
                                          if b == (a + 1) & MASK32)
        seen["check at the lead"] += sum(1 for lst in lists if lst.slot_seen
                                         and lst.check == lst.lead)
        seen["check a cycle before the lead"] += sum(
            1 for lst in lists if lst.slot_seen and lst.check == (lst.lead - 1) & MASK32)
        seen["stray IN_FLIGHT"] += sum(1 for lst in lists if lst.resolved == "IN_FLIGHT")
        for carrier in range(CARRIERS):
            own = [lst for lst in lists if lst.carrier == carrier and lst.checked]
            seen["check two or three cycles after a check rejection"] += sum(
                1 for first, second in zip(own, own[1:])
                if first.outcome in CHECK_REASONS
                and (second.check - first.check) & MASK32 in (2, 3))
        seen["list rejection record"] += sum(1 for r in log if r["kind"] == "list")
        seen["entry with a count"] += sum(1 for r in log if r["kind"] == "entry" and r["count"])
        seen["entry moved past its earliest cycle"] += sum(
            1 for h in self.bench.release.handovers if h.release != h.entry.earliest)
        handovers = self.bench.release.handovers
        seen["entry behind a lower carrier"] += sum(
            1 for h in handovers if any(other.carrier > h.carrier and other.cycle > h.cycle
                                        and not before(h.release, other.entry.earliest)
                                        for other in handovers))
        passed = [lst for lst in lists if lst.checked and lst.outcome is None]
        seen["window given back and taken"] += sum(
            1 for index, lst in enumerate(passed) for earlier in passed[:index]
            if self.cut_cycle(earlier) is not None and before(self.cut_cycle(earlier), lst.check)
            and before(lst.check, (earlier.deadline + RECORD_BEATS * earlier.count) & MASK32)
            and overlap((lst.deadline, (lst.deadline + RECORD_BEATS * lst.count) & MASK32),
                        (earlier.deadline, (earlier.deadline + RECORD_BEATS * earlier.count)
                         & MASK32)))
        seen["command taken late"] += sum(1 for r in log
                                          if before((r["cycle"] - OUT_PREP) & MASK32, r["at"]))

        # Checks against a window given back, in its cycle and the one after
        for earlier in passed:
            cut = self.cut_cycle(earlier)
            if cut is None or earlier.count < 2:
                continue
            tail = ((earlier.deadline + RECORD_BEATS) & MASK32,
                    (earlier.deadline + RECORD_BEATS * earlier.count) & MASK32)
            for lst in lists:
                if lst is earlier or lst.carrier == earlier.carrier or not lst.checked \
                        or lst.outcome not in (None, "WINDOW"):
                    continue
                window = (lst.deadline, (lst.deadline + RECORD_BEATS * lst.count) & MASK32)
                if not overlap(window, tail):
                    continue
                if lst.check == cut:
                    seen[f"check in the give-back cycle of {earlier.resolved}"] += 1
                elif lst.check == (cut + 1) & MASK32:
                    seen[f"check a cycle after the give-back of {earlier.resolved}"] += 1

    def cut_cycle(self, lst, pending=False):
        # Cycle in which a list rejected after its check gave back its window
        if lst.resolved not in ("DEADLINE", "UNDECIDED") and not pending:
            return None
        cut = getattr(lst, "cut", None)
        if cut is None and lst.shrunk:
            cut = lst.lead
        return cut


async def run_seeds(dut, name, seeds, stalls):
    bench = await start(dut, name, seeds[0], 1 << 30)
    stress = Stress(bench, stalls)
    for number, seed in enumerate(seeds):
        if number:
            await Timer(1, unit="ns")
            await bench.reset()
        stress.rng = random.Random(seed)
        stress.flush_rng = random.Random(seed + 1000)
        stress.recent_checks = [[] for _ in range(CARRIERS)]
        stress.left_at = [None] * CARRIERS
        stress.release_hold = None
        bench.log(f"seed {seed}: {ROUNDS} rounds")
        await stress.no_slot()
        for index in range(ROUNDS):
            await stress.slot_round(index)
        stress.invariants()
        if number + 1 < len(seeds):
            bench.final_checks()
        bench.log(f"seed {seed} done: {len(bench.lists)} triggers, "
                  f"{len(bench.release_log)} records, {len(bench.errors)} errors so far")
    bench.log(f"{stress.triggers} triggers, {stress.records} release commands checked, "
              f"outcomes {dict(stress.outcomes)}, stimulus {dict(stress.kinds)}, "
              f"seen {dict(stress.seen)}")

    new = {kind: stress.kinds[kind] for kind in ("repeat", "stray while records leave",
                                                 "flush", "give-back probe",
                                                 "list admitted ahead of a flush",
                                                 "list behind a flush")}
    new["list rejection note held"] = stress.seen["list rejection note held"]
    bench.log(f"new stimulus per run: {new}")

    # A case that the seeds never reached is a failure, not a pass
    wanted = ["consecutive checks", "check at the lead", "check a cycle before the lead",
              "stray IN_FLIGHT", "check two or three cycles after a check rejection",
              "list rejection record", "entry with a count",
              "entry moved past its earliest cycle", "entry behind a lower carrier",
              "window given back and taken", "lone list timed, without valid attempts",
              "lone list timed, with valid attempts", "lone UNDECIDED, with valid attempts",
              "lone DEADLINE", "commit in the lead cycle, without valid attempts",
              "DEADLINE window given back at its plan", "DEADLINE window given back at its note",
              "check in the give-back cycle of DEADLINE",
              "check in the give-back cycle of UNDECIDED",
              "check a cycle after the give-back of DEADLINE",
              "check a cycle after the give-back of UNDECIDED",
              "list rejection note held", "lists cut by a flush", "first plan after a flush",
              "first plan after a flush changed by its stored times"] + \
        (["command taken late"] if stalls else [])
    for name in wanted:
        if not stress.seen[name]:
            bench.error(f"the seeds never reached: {name}")
    for kind in new:
        if not new[kind]:
            bench.error(f"the seeds never sent: {kind}")
    for reason in CHECK_REASONS + ("DEADLINE", "UNDECIDED", "admitted"):
        if not stress.outcomes[reason]:
            bench.error(f"the seeds never reached the outcome {reason}")
    bench.finish()


@cocotb.test()
async def test_random_windows(dut):
    """Random triggers on four carriers with the sink always ready"""
    await run_seeds(dut, "windows", SEEDS, stalls=False)


@cocotb.test()
async def test_random_windows_stalls(dut):
    """Random triggers on four carriers with random sink stalls"""
    await run_seeds(dut, "stalls", STALL_SEEDS, stalls=True)
