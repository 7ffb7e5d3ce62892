"""Scheduler window rules under random triggers"""

import collections
import copy
import os
import random

import cocotb
from cocotb.triggers import Timer

from test_tk_sched import (CARRIERS, CHECK_DELAY, CHECK_REASONS, MODE_BCAST,
                           MODE_BLIND, MODE_KNOWN, OUT_PREP, cand, expand, start)
from tkmodel.timing import (ADMIT_LEAD, MASK32, RECORD_BEATS, Plan, before, cached_commit,
                            overlap)

# Seeds of the runs with the sink always ready, and of the runs with sink stalls
SEEDS = (2401, 2402, 2403)
STALL_SEEDS = (2411, 2412)

# Rounds of one slot each per seed, about 25 triggers a round
ROUNDS = int(os.environ.get("TK_RANDOM_ROUNDS", 15))

# Cycles after its last record's window in which a list may still leave
LEAVE_MARGIN = 8
STALL_LEAVE_MARGIN = 96

# Share of the triggers of a carrier with a list in flight that are sent
STRAY_P = 0.3

# Plan verdicts of lists with deadlines closer than this to their check may depend on when
# they are planned
FAR = 1200

# Cycles before a check by which every earlier list must be decided for a lone list
QUIET_BEFORE = 32

# Same-carrier checks closer than this would meet the previous one's in-flight flag update
CHECK_SPACING = 4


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
    entries = [cand(first_cce=4 * i, al_code=rng.choice([1, 2]), size_mask=1 << rng.randrange(2))
               for i in range(valid)]
    remaining = max(0, rng.choice([1, 2, 3, 4, 6, 8, 12, 20, 33, 47, 48]) - valid)
    while remaining:
        bits = min(4, remaining, rng.randint(1, 4))
        entries.append(cand(first_cce=rng.randrange(32), al_code=5, size_mask=(1 << bits) - 1))
        remaining -= bits
    return entries


class Stress:
    """Random triggers on top of the scheduler bench, with the window invariants."""

    def __init__(self, bench, stalls):
        self.bench = bench
        self.stalls = stalls
        self.margin = STALL_LEAVE_MARGIN if stalls else LEAVE_MARGIN
        self.last_check = [None] * CARRIERS
        self.triggers = 0
        self.records = 0
        self.outcomes = collections.Counter()
        self.kinds = collections.Counter()
        self.seen = collections.Counter()
        self.stall_left = 0
        self.base_ready = 1.0
        self.rng = random.Random(0)
        if stalls:
            step = bench.step

            async def stalled_step():
                self.stall_cycle()
                await step()

            bench.step = stalled_step

    # -- sink stalls

    def stall_cycle(self):
        bench = self.bench
        if self.stall_left:
            self.stall_left -= 1
            bench.release_ready_p = 0.0
            return
        bench.release_ready_p = self.base_ready
        if self.rng.random() < 1 / 250:
            self.stall_left = self.rng.randint(4, 40)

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
        last = self.last_check[carrier]
        if last is not None and (check - last) & MASK32 < CHECK_SPACING:
            return False

        # Keep the check clear of the cycles in which the running list may leave
        running = self.bench.open_list(carrier)
        if running is None:
            return True
        count = running.count or 1
        first = (running.deadline - 2) & MASK32
        last_end = (running.deadline + RECORD_BEATS * count + self.margin) & MASK32
        return before(check, first) or before(last_end, check)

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

        # A list without valid attempts commits a fixed time after its check when alone, so
        # its check is placed to commit just before, on or just after its lead
        if kind == "near":
            _, attempts = expand(cfg, self.bench.table[carrier])
            if 0 < len(attempts) <= 48 and all(a.get("key") is None for a in attempts):
                offset = (cached_commit(0, cfg["mode"], len(attempts), 0) + ADMIT_LEAD
                          + rng.choice([-1, 0, 0, 1]))
                return (check + offset) & MASK32, "lead commit"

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
        plan = Plan(keep_core_started=True)
        result = plan.admit((trigger + 4) & MASK32, deadline,
                            [(a["cycles"], a["al"], a["n_code"], True) for a in valid],
                            len(attempts))
        return None if result.admitted else deadline

    # -- stimulus

    async def burst(self, carriers, kinds):
        """Open the regions of the carriers, then trigger them in consecutive cycles."""
        bench = self.bench
        rng = self.rng
        picked = []
        for carrier in carriers:
            bank = self.free_bank(carrier)
            if bank is None:
                continue

            # Keep some stray triggers, so that the other rules still get checks
            if bench.open_list(carrier) is not None and rng.random() > STRAY_P:
                continue
            picked.append((carrier, bank))
        if not picked:
            await bench.step()
            return

        # Regions from the next cycle on, then the triggers back to back
        base = bench.now
        chosen = []
        for index, (carrier, bank) in enumerate(picked):
            trigger = (base + len(picked) + 1 + index) & MASK32
            check = (trigger + CHECK_DELAY) & MASK32
            if not self.check_allowed(carrier, check):
                continue
            chosen.append((carrier, bank))
        if not chosen:
            await bench.step()
            return
        for index, (carrier, bank) in enumerate(chosen):
            trigger = (base + len(chosen) + 1 + index) & MASK32
            check = (trigger + CHECK_DELAY) & MASK32
            stray = bench.open_list(carrier) is not None
            if self.settled(carrier) and bench.slot_seen:
                kind = rng.choice(kinds)
                mode = rng.choices([MODE_BLIND, MODE_KNOWN, MODE_BCAST], [7, 2, 1])[0]
                cfg = copy.deepcopy(bench.cfg[carrier])
                cfg["mode"] = mode
                deadline, kind = self.deadline_for(kind, carrier, cfg, trigger, check)
                bench.set_cfg(carrier, mode=mode,
                              deadline_offset=(deadline - bench.slot_cycle) & MASK32)
            elif not bench.slot_seen:
                kind = "no slot"
            else:
                kind = "same"
            self.kinds["stray" if stray else kind] += 1
            self.last_check[carrier] = check
        for carrier, _ in chosen:
            await bench.region(carrier)
        for carrier, bank in chosen:
            await bench.trigger(carrier, bank=bank)
            self.triggers += 1

    async def wander(self, cycles, kinds, burst_p, gap):
        bench = self.bench
        rng = self.rng
        stop = (bench.now + cycles) & MASK32
        while before(bench.now, stop):
            if rng.random() < burst_p:
                carriers = rng.sample(range(CARRIERS), rng.randint(2, CARRIERS))
            else:
                carriers = [rng.randrange(CARRIERS)]
            await self.burst(carriers, kinds)
            await bench.run(rng.randint(0, gap))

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
        self.last_check[carrier] = (bench.now + CHECK_DELAY) & MASK32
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

        # Lists that meet around one deadline, then checks near their own lead and the
        # cluster's lead
        early = (self.cluster - bench.now - 1300) & MASK32
        await self.wander(early, ["equal", "equal", "packed", "packed", "packed", "spread",
                                  "tight"], burst_p=0.35, gap=120)
        late = (self.cluster - bench.now + 40) & MASK32
        await self.wander(late, ["near", "near", "tight", "equal", "packed"], burst_p=0.3,
                          gap=90)
        await bench.drain(40000, f"the lists of round {number}")
        bench.log(f"round {number} done, {self.triggers} triggers so far, "
                  f"outcomes {dict(self.outcomes + self.tally())}")

    def tally(self):
        return collections.Counter(lst.resolved for lst in self.bench.lists if not lst.flushed)

    # -- invariants of the window rules

    def invariants(self):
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
            if lst.outcome is not None:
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
        if handed != issued:
            bench.error(f"entry records {issued[:8]}, the model hands over {handed[:8]}")
        for carrier in range(CARRIERS):
            rejected = sum(1 for lst in lists if lst.carrier == carrier and lst.checked
                           and lst.outcome in CHECK_REASONS)
            counted = sum(1 + r["count"] for r in entries if r["carrier"] == carrier)
            if rejected != counted:
                bench.error(f"carrier {carrier}: {rejected} check rejections, {counted} in its "
                            f"entry records")
        self.records += len(log)
        self.outcomes += self.tally()
        self.lone_lists(lists)
        self.cover(lists, log)

    def lone_lists(self, lists):
        """Lists without valid attempts that passed their check with every earlier list
        decided well before it, so their decision cycle is the one of the list sequence."""
        bench = self.bench
        passed = [lst for lst in lists if lst.checked and lst.outcome is None]
        for lst in passed:
            if lst.valid or not lst.attempts:
                continue
            commit = cached_commit(lst.check, lst.cfg["mode"], len(lst.attempts), 0)
            if not all(self.quiet(other, lst, commit) for other in passed if other is not lst):
                continue
            self.seen["lone list timed"] += 1
            if before(lst.lead, commit):
                if lst.resolved != "UNDECIDED":
                    bench.error(f"{lst.name()} {lst.resolved} at {lst.event}, expected "
                                f"UNDECIDED at its lead {lst.lead}, since it commits at "
                                f"{commit}")
                continue
            if commit == lst.lead:
                self.seen["commit in the lead cycle"] += 1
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

    def cut_cycle(self, lst):
        # Decision cycle of a list rejected after its check
        if lst.resolved == "UNDECIDED":
            return lst.lead
        if lst.resolved == "DEADLINE" and lst.event is not None:
            return (lst.event - 1) & MASK32
        return None


async def run_seeds(dut, name, seeds, stalls):
    bench = await start(dut, name, seeds[0], 1 << 30)
    stress = Stress(bench, stalls)
    for number, seed in enumerate(seeds):
        if number:
            await Timer(1, unit="ns")
            await bench.reset()
        stress.rng = random.Random(seed)
        stress.last_check = [None] * CARRIERS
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

    # A case that the seeds never reached is a failure, not a pass
    wanted = ["consecutive checks", "check at the lead", "check a cycle before the lead",
              "stray IN_FLIGHT", "list rejection record", "entry with a count",
              "entry moved past its earliest cycle", "entry behind a lower carrier",
              "window given back and taken", "lone list timed",
              "commit in the lead cycle"] + (["command taken late"] if stalls else [])
    for name in wanted:
        if not stress.seen[name]:
            bench.error(f"the seeds never reached: {name}")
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
