"""tk_fset against the reference model"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from tkmodel.construction import RM_CODES, SET_WORDS, construct

CLOCK_NS = 10
ENTRIES = 4
SET_LOAD = 64
SET_GEN = 256
LIST_LOGS = 4
COST_BITS = 14
SET_ADDR_BITS = 6
ANSWER_LIMIT = 2000
QUIET = SET_GEN + SET_LOAD + 64
MISS_MIN = 16
SWEEP_EDGE = 10
SWEEP_STEP = 5
FLUSH_KEY = (120, 1728)
WARM_KEY = (50, 216)


def key_word(k, e, bcast):
    return (int(bcast) << 19) | (k << 11) | e


def payload_k(payload_size, bcast):
    return payload_size + 24 if bcast else max(payload_size, 12) + 24


class CacheModel:
    """Four entries with pin counts and least-recently-used order."""

    def __init__(self):
        self.keys = [None] * ENTRIES
        self.pins = [0] * ENTRIES
        self.order = []

    def touch(self, entry):
        if entry in self.order:
            self.order.remove(entry)
        self.order.append(entry)

    def predict(self, key, answer):
        """Check one prediction's entry and pinned flag; return a problem or None."""
        entry, pinned = answer["entry"], answer["pinned"]
        if key in self.keys:
            want = self.keys.index(key)
            if not pinned or entry != want:
                return f"hit on entry {want} answered entry={entry} pinned={pinned}"
        else:
            empty = [e for e in range(ENTRIES) if self.keys[e] is None]
            unpinned = [e for e in self.order if self.pins[e] == 0]
            if empty:
                if not pinned or entry not in empty:
                    return f"miss with free entries {empty} answered entry={entry} pinned={pinned}"
            elif unpinned:
                want = unpinned[0]
                if not pinned or entry != want:
                    return (f"miss with least recently used unpinned entry {want} answered "
                            f"entry={entry} pinned={pinned}")
            else:
                return None if not pinned else f"miss with all entries pinned answered pinned=1"
            self.keys[entry] = key
            self.pins[entry] = 0
        self.pins[entry] += 1
        self.touch(entry)
        return None

    def unpin(self, entry):
        assert self.pins[entry] > 0, f"testbench unpins entry {entry} with no pin"
        self.pins[entry] -= 1

    def clear(self):
        self.__init__()


class FsetBench:
    """Cycle-stepped driver and monitor, everything sampled on the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.limit = 0
        self.pred_req = None
        self.load_req = None
        self.unpin_entry = None
        self.flush = 0
        self.pred_offered = self.load_offered = False
        self.pred_ready = self.load_ready = 0
        self.pred_taken = []
        self.load_taken = []
        self.answers = []
        self.writes = []
        self.dones = []
        self.errors = []
        self.cache = CacheModel()
        self.live = False
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.drive()
        dut.rst_n.value = 0

    def cycles_of(self, word):
        # One decode length per list size, list size 0 in the low bits
        mask = (1 << COST_BITS) - 1
        return [(word >> (COST_BITS * list_log)) & mask for list_log in range(LIST_LOGS)]

    def value(self, signal, name):
        raw = signal.value
        if not raw.is_resolvable:
            self.errors.append(f"cycle {self.cycle}: {name} is {raw}")
            return 0
        return int(raw)

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.limit and self.cycle > self.limit:
            raise AssertionError(f"watchdog: cycle {self.cycle} passed the limit {self.limit}")
        if self.live:
            self.monitor()
        self.drive()

    def monitor(self):
        dut, now = self.dut, self.cycle
        if self.pred_offered and self.pred_ready:
            self.pred_taken.append((now - 1, self.pred_req))
            self.pred_req = None
        if self.load_offered and self.load_ready:
            self.load_taken.append((now - 1, self.load_req))
            self.load_req = None
        if self.value(dut.fset_sched_pred_valid, "fset_sched_pred_valid"):
            self.answers.append(dict(
                cycle=now,
                code_log=self.value(dut.fset_sched_pred_code_log, "pred_code_log"),
                rm=self.value(dut.fset_sched_pred_rm, "pred_rm"),
                cycles=self.cycles_of(self.value(dut.fset_sched_pred_cycles, "pred_cycles")),
                entry=self.value(dut.fset_sched_pred_entry, "pred_entry"),
                pinned=self.value(dut.fset_sched_pred_pinned, "pred_pinned")))
        cores = self.value(dut.fset_core_wr_valid, "fset_core_wr_valid")
        if cores:
            self.writes.append((now, cores, self.value(dut.fset_core_wr_addr, "wr_addr"),
                                self.value(dut.fset_core_wr_data, "wr_data")))
        if self.value(dut.fset_sched_load_done, "fset_sched_load_done"):
            self.dones.append(now)

    def drive(self):
        dut = self.dut
        dut.flush.value = self.flush
        self.flush = 0
        dut.sched_fset_pred_valid.value = self.pred_req is not None
        dut.sched_fset_pred_key.value = self.pred_req or 0
        load = self.load_req or {}
        dut.sched_fset_load_valid.value = self.load_req is not None
        dut.sched_fset_load_core.value = load.get("core", 0)
        dut.sched_fset_load_key.value = load.get("key", 0)
        dut.sched_fset_load_entry.value = load.get("entry", 0)
        dut.sched_fset_load_pinned.value = load.get("pinned", 0)
        dut.sched_fset_unpin_valid.value = self.unpin_entry is not None
        dut.sched_fset_unpin_entry.value = self.unpin_entry or 0
        self.unpin_entry = None
        self.pred_offered = self.pred_req is not None
        self.load_offered = self.load_req is not None
        live = self.live
        self.pred_ready = live and self.value(dut.fset_sched_pred_ready, "fset_sched_pred_ready")
        self.load_ready = live and self.value(dut.fset_sched_load_ready, "fset_sched_load_ready")

    async def reset(self):
        self.dut.rst_n.value = 0
        self.live = False
        for _ in range(4):
            await self.step()
        self.dut.rst_n.value = 1
        await self.step()
        self.live = True
        self.cache.clear()

    async def wait_for(self, condition, cycles, what):
        self.limit = self.cycle + cycles + 10
        start = self.cycle
        while not condition():
            if self.cycle - start > cycles:
                raise AssertionError(f"watchdog: {what} not seen within {cycles} cycles")
            await self.step()

    async def predict(self, k, e, bcast=False, label=""):
        """One prediction, checked against the model and the cache model."""
        codeset = construct(k, e, bcast=bcast)
        key = key_word(k, e, bcast)
        count = len(self.answers)
        self.pred_req = key
        await self.wait_for(lambda: len(self.answers) > count, ANSWER_LIMIT,
                            f"answer to K={k} E={e} bcast={int(bcast)}")
        answer = self.answers[-1]
        taken = self.pred_taken[-1][0] if self.pred_taken else None
        answer["latency"] = answer["cycle"] - taken if taken is not None else None
        problems = []
        if taken is None or self.pred_req is not None:
            problems.append("answer before the request was taken")
        want = dict(code_log=codeset.n, rm=RM_CODES[codeset.rm],
                    cycles=[codeset.cycles(list_log) for list_log in range(LIST_LOGS)])
        for name, value in want.items():
            if answer[name] != value:
                problems.append(f"{name} {answer[name]}, model {value}")
        if answer["latency"] is not None and answer["latency"] > SET_GEN:
            problems.append(f"answered {answer['latency']} cycles after the request, "
                            f"over {SET_GEN}")
        cache_problem = self.cache.predict(key, answer)
        if cache_problem:
            problems.append(cache_problem)
        name = f"predict {label} K={k} E={e} bcast={int(bcast)} N={codeset.N} {codeset.rm}"
        self.dut._log.info("%s %s: entry=%d pinned=%d cycles=%s latency=%s",
                           "FAIL" if problems else "ok", name, answer["entry"], answer["pinned"],
                           answer["cycles"], answer["latency"])
        self.errors += [f"{name}: {p}" for p in problems]
        return answer

    async def unpin(self, entry):
        self.cache.unpin(entry)
        self.unpin_entry = entry
        await self.step()

    def start_load(self, core, k, e, bcast=False, entry=0, pinned=0):
        self.load_req = dict(core=core, key=key_word(k, e, bcast), entry=entry, pinned=pinned)
        self.load_req_entry = entry
        self.load_issue = self.cycle + 1
        self.load_info = (core, k, e, bcast, pinned)
        self.load_writes_from = len(self.writes)
        self.load_dones_from = len(self.dones)

    async def finish_load(self, label=""):
        """Wait for the load started last and check its image and its time."""
        core, k, e, bcast, pinned = self.load_info
        bound = SET_LOAD if pinned else SET_GEN + SET_LOAD
        await self.wait_for(lambda: len(self.dones) > self.load_dones_from, bound + 64,
                            f"done of load K={k} E={e}")
        done = self.dones[self.load_dones_from]
        if pinned:
            self.cache.unpin(self.load_req_entry)
        image = [int(w) for w in construct(k, e, bcast=bcast).set_image()]
        name = f"load {label} core={core} K={k} E={e} bcast={int(bcast)} pinned={pinned}"
        problems = []
        if done - self.load_issue > bound:
            problems.append(f"done {done - self.load_issue} cycles after the request, over {bound}")
        seen = {}
        order = []
        for cycle, cores, addr, data in self.writes[self.load_writes_from:]:
            if cycle > done:
                problems.append(f"word {addr} written {cycle - done} cycles after done")
                continue
            if cores != 1 << core:
                problems.append(f"word {addr} written with core mask {cores:02b}")
            if addr in seen:
                problems.append(f"word {addr} written twice")
            seen[addr] = data
            order.append(addr)
        if order != sorted(order):
            problems.append(f"words written out of order: {order[:8]}...")
        for addr in range(SET_WORDS):
            if addr not in seen:
                problems.append(f"word {addr} never written")
            elif seen[addr] != image[addr]:
                problems.append(f"word {addr} {seen[addr]:016x}, model {image[addr]:016x}")
        extra = sorted(set(seen) - set(range(SET_WORDS)))
        if extra:
            problems.append(f"words {extra} outside the image")
        self.dut._log.info("%s %s: done after %d cycles", "FAIL" if problems else "ok", name,
                           done - self.load_issue)
        self.errors += [f"{name}: {p}" for p in problems]

    async def load(self, core, k, e, bcast=False, entry=0, pinned=0, label=""):
        self.start_load(core, k, e, bcast, entry, pinned)
        await self.finish_load(label)

    async def idle(self, cycles):
        self.limit = self.cycle + cycles + 10
        for _ in range(cycles):
            await self.step()

    def report(self):
        for p in self.errors:
            self.dut._log.error(p)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


async def setup(dut):
    bench = FsetBench(dut)
    widths = {"fset_core_wr_addr": SET_ADDR_BITS, "fset_sched_pred_cycles": LIST_LOGS * COST_BITS}
    for name, width in widths.items():
        assert len(getattr(dut, name)) == width, (
            f"{name} is {len(getattr(dut, name))} bits, the interface needs {width}")
    await bench.reset()
    return bench


def boundary_keys():
    """(K, E, bcast) around the rate-matching and code-length boundaries."""
    keys = [
        # 16K = 7E splits puncturing from shortening
        (35, 80, True), (36, 80, False), (70, 160, False), (71, 160, False),
        (105, 240, False), (106, 240, False), (133, 304, False), (134, 304, False),
        # E around N
        (25, 31, True), (25, 32, True), (25, 33, True), (36, 63, False), (36, 64, False),
        (36, 65, False), (40, 127, False), (40, 128, False), (40, 129, False),
        (100, 255, False), (100, 256, False), (100, 257, False), (150, 511, False),
        (150, 512, False), (150, 513, False),
        # first code-length rule at 9/8 and 9/16
        (161, 288, False), (162, 288, False), (36, 72, False), (40, 72, False),
        (80, 144, False), (81, 144, False),
        # rate one and the largest blocks
        (32, 32, True), (164, 164, False), (164, 1728, False), (164, 1728, True),
        (25, 1728, True), (36, 108, False), (164, 216, False),
    ]
    for al in (1, 2, 4, 8, 16):
        for payload_size in (1, 12, 13, 60, 140):
            for bcast in (False, True):
                k = payload_k(payload_size, bcast)
                if k <= 108 * al:
                    keys.append((k, 108 * al, bcast))
    return keys


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def boundary_predictions(dut):
    """Predictions at the boundaries, each followed by a pinned load."""
    bench = await setup(dut)
    keys = boundary_keys()
    for index, (k, e, bcast) in enumerate(keys):
        answer = await bench.predict(k, e, bcast, label=f"{index + 1}/{len(keys)}")
        if answer["pinned"]:
            await bench.load(index % 2, k, e, bcast, entry=answer["entry"], pinned=1,
                             label="pinned")
    bench.report()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def random_predictions(dut):
    """Random keys, loaded pinned or generated, onto both cores."""
    rng = random.Random(11)
    bench = await setup(dut)
    for index in range(60):
        bcast = rng.random() < 0.25
        while True:
            e = 108 * rng.choice([1, 2, 4, 8, 16]) if rng.random() < 0.6 else rng.randint(25, 1728)
            k = payload_k(rng.randint(1, 140), bcast)
            if k <= e:
                break
        answer = await bench.predict(k, e, bcast, label=str(index))
        if rng.random() < 0.5 and answer["pinned"]:
            await bench.load(rng.getrandbits(1), k, e, bcast, entry=answer["entry"], pinned=1,
                             label="pinned")
            continue
        if answer["pinned"]:
            await bench.unpin(answer["entry"])
        if rng.random() < 0.3:
            await bench.load(rng.getrandbits(1), k, e, bcast, label="generated")

            # Flush, because whether a generated set is kept is not specified
            bench.flush = 1
            await bench.idle(2)
            bench.cache.clear()
    bench.report()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def random_images(dut):
    """Generated loads of random keys, every word of the image against the model."""
    rng = random.Random(12)
    bench = await setup(dut)
    seen = set()
    for index in range(40):
        bcast = index % 4 == 3
        while True:
            e = rng.randint(25, 1728) if index % 2 else 108 * rng.choice([1, 2, 4, 8, 16])
            k = payload_k(rng.randint(1, 140), bcast)
            if k <= e:
                break
        code = construct(k, e, bcast=bcast)
        seen.add((code.N, code.rm))
        await bench.load(index % 2, k, e, bcast, label=f"{index + 1}/40 N={code.N} {code.rm}")
        await flush_idle(bench)
    dut._log.info("codes seen: %s", sorted(seen))
    assert {rm for _, rm in seen} == {"repeat", "puncture", "shorten"}, seen
    bench.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def cache_order(dut):
    """Hit after miss and least-recently-used replacement."""
    bench = await setup(dut)
    keys = [(36, 108), (50, 216), (70, 432), (100, 864), (120, 1728), (40, 216)]
    answers = {}
    for k, e in keys[:4]:
        answers[(k, e)] = await bench.predict(k, e, label="fill")
    for k, e in keys[:4]:
        await bench.unpin(answers[(k, e)]["entry"])

    # Hit on the first, then a miss replaces the second
    hit = await bench.predict(*keys[0], label="hit")
    await bench.unpin(hit["entry"])
    fresh = await bench.predict(*keys[4], label="evicts second")
    await bench.unpin(fresh["entry"])
    hit = await bench.predict(*keys[2], label="hit third")
    await bench.unpin(hit["entry"])
    again = await bench.predict(*keys[1], label="second again")
    await bench.unpin(again["entry"])
    fresh = await bench.predict(*keys[5], label="evicts first")
    await bench.unpin(fresh["entry"])
    dut._log.info("latencies: %s", [a.get("latency") for a in bench.answers])
    bench.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def pinning(dut):
    """All entries pinned, unpin, and a pinned load dropping its pin."""
    bench = await setup(dut)
    keys = [(36, 108), (50, 216), (70, 432), (100, 864)]
    answers = [await bench.predict(k, e, label="pin") for k, e in keys]

    # Every entry pinned, so a miss is answered unpinned and evicts nothing
    spare = await bench.predict(120, 1728, label="all pinned")
    hit = await bench.predict(*keys[0], label="still cached")
    await bench.unpin(hit["entry"])

    # One unpin frees the entry of the second key
    await bench.unpin(answers[1]["entry"])
    fresh = await bench.predict(120, 1728, label="after unpin")

    # A pinned load drops the last pin of the third key
    await bench.load(1, *keys[2], entry=answers[2]["entry"], pinned=1, label="drops pin")
    fresh = await bench.predict(40, 216, label="after pinned load")
    await bench.load(0, 40, 216, entry=fresh["entry"], pinned=1, label="new entry")
    dut._log.info("spare answer pinned=%d", spare["pinned"])
    bench.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def load_during_walk(dut):
    """A load issued during a prediction walk keeps its bound."""
    bench = await setup(dut)
    walks = [(2, 1, (164, 1723)), (24, 1, (164, 1608)), (8, 0, (150, 640))]
    for index, (delay, pinned, key) in enumerate(walks):
        first = await bench.predict(60, 432, label="to load") if pinned else None
        count, taken = len(bench.answers), len(bench.pred_taken)
        bench.pred_req = key_word(*key, False)
        await bench.wait_for(lambda: len(bench.pred_taken) > taken, 64, "walk request taken")
        await bench.idle(delay)
        if len(bench.answers) > count:
            bench.errors.append(f"walk for K={key[0]} E={key[1]} answered within {delay} "
                                f"cycles, so the load did not overlap it")
        bench.start_load(index % 2, 60, 432, entry=first["entry"] if first else 0,
                         pinned=pinned)
        await bench.finish_load(label=f"{delay} cycles into a walk")

        # The walk resumes and its answer is still right
        await bench.wait_for(lambda: len(bench.answers) > count, ANSWER_LIMIT, "walk answer")
        codeset = construct(*key)
        answer = bench.answers[count]
        for name, value in (("code_log", codeset.n), ("rm", RM_CODES[codeset.rm]),
                            ("cycles", [codeset.cycles(list_log) for list_log in range(LIST_LOGS)])):
            if answer[name] != value:
                bench.errors.append(f"walk under a load K={key[0]} E={key[1]}: {name} "
                                    f"{answer[name]}, model {value}")
        if pinned:
            problem = bench.cache.predict(key_word(*key, False), answer)
            if problem:
                bench.errors.append(f"walk under a load: {problem}")
        if answer["pinned"]:
            bench.unpin_entry = answer["entry"]
            await bench.step()
    bench.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def flush_mid_walk(dut):
    """Flush during a walk drops the answer and empties the cache."""
    bench = await setup(dut)
    for k, e in [(36, 108), (50, 216), (70, 432)]:
        await bench.predict(k, e, label="pin")
    count, taken, written = len(bench.answers), len(bench.pred_taken), len(bench.writes)
    bench.pred_req = key_word(164, 1728, False)
    await bench.wait_for(lambda: len(bench.pred_taken) > taken, 64, "walk request taken")
    await bench.idle(30)
    if len(bench.answers) > count:
        bench.errors.append("walk ended within 30 cycles, so the flush did not meet it")
    bench.flush = 1
    flush_cycle = bench.cycle + 1
    dut._log.info("flush in cycle %d, walk taken in cycle %d", flush_cycle, bench.pred_taken[-1][0])
    await bench.idle(SET_GEN + SET_LOAD + 32)
    if len(bench.answers) > count:
        bench.errors.append(f"answer {bench.answers[count]} after the flush in cycle {flush_cycle}")
    if len(bench.writes) > written:
        bench.errors.append(f"{len(bench.writes) - written} set writes after the flush")
    bench.cache.clear()

    # Pins do not survive the flush, so four fresh sets are pinned and the fifth is refused
    for k, e in [(164, 1728), (40, 216), (80, 432), (90, 864), (36, 108)]:
        await bench.predict(k, e, label="after flush")
    bench.report()


def sweep_offsets(length):
    """Every offset near the start and the end of an operation, a coarser step between."""
    near = set(range(SWEEP_EDGE)) | set(range(max(length - SWEEP_EDGE, 0), length + 3))
    return sorted(near | set(range(SWEEP_EDGE, length, SWEEP_STEP)))


def quiet_problems(bench, marks, since, what):
    """Pulses on the outputs after the marks taken on cycle since."""
    answers, dones, writes = marks
    problems = [f"{what}: prediction answer on cycle {a['cycle']}, {a['cycle'] - since} cycles "
                f"after" for a in bench.answers[answers:]]
    problems += [f"{what}: load done on cycle {c}, {c - since} cycles after"
                 for c in bench.dones[dones:]]
    problems += [f"{what}: set word {addr} written on cycle {c} to cores {cores:02b}"
                 for c, cores, addr, _ in bench.writes[writes:]]
    return problems


def marks_of(bench):
    return len(bench.answers), len(bench.dones), len(bench.writes)


async def flush_idle(bench):
    bench.flush = 1
    await bench.idle(2)
    bench.cache.clear()


async def prepare(bench, kind, core):
    """Warm the cache with another key and, for a pinned load, pin the flushed key."""
    warm = await bench.predict(*WARM_KEY, label="warm")
    if warm["pinned"]:
        await bench.unpin(warm["entry"])
    if kind == "pinned load":
        answer = await bench.predict(*FLUSH_KEY, label="to load")
        assert answer["pinned"], "the key to load was not pinned in a cache with free entries"
        return answer["entry"]
    return 0


def offer(bench, kind, core, entry):
    if kind == "miss":
        bench.pred_req = key_word(*FLUSH_KEY, False)
    else:
        bench.start_load(core, *FLUSH_KEY, entry=entry, pinned=int(kind == "pinned load"))


def taken(bench, kind):
    return bench.pred_ready if kind == "miss" else bench.load_ready


async def operation_length(bench, kind, core):
    """Cycles from the request handshake to the answer or the load's done, without a flush."""
    entry = await prepare(bench, kind, core)
    if kind == "miss":
        answer = await bench.predict(*FLUSH_KEY, label="length")
        length = answer["latency"]
        if answer["pinned"]:
            await bench.unpin(answer["entry"])
    else:
        bench.start_load(core, *FLUSH_KEY, entry=entry, pinned=int(kind == "pinned load"))
        await bench.finish_load(label="length")
        length = bench.dones[-1] - bench.load_taken[-1][0]
    await flush_idle(bench)
    return length


async def flush_case(bench, kind, core, offset):
    """Flush offset cycles after the request's handshake, then check the unit starts afresh."""
    what = f"{kind} flushed {offset} cycles after its handshake"
    entry = await prepare(bench, kind, core)
    await bench.wait_for(lambda: bench.value(bench.dut.fset_sched_pred_ready, "pred_ready")
                         and bench.value(bench.dut.fset_sched_load_ready, "load_ready"), 64,
                         "ready before the flushed request")

    # Offer the request, and the flush on the same or a later edge
    bench.limit = bench.cycle + offset + 16
    offer(bench, kind, core, entry)
    bench.flush = int(offset == 0)
    await bench.step()
    if not taken(bench, kind):
        bench.errors.append(f"{what}: request not taken on its first edge, offset not reached")
    for _ in range(offset - 1):
        await bench.step()
    if offset:
        bench.flush = 1
        await bench.step()
    flushed = bench.cycle
    bench.pred_req = bench.load_req = None
    marks = marks_of(bench)
    await bench.idle(QUIET)
    bench.errors += quiet_problems(bench, marks, flushed, what)
    bench.cache.clear()

    # Both keys miss, with the model's answers, and a load gives the model's image
    again = await bench.predict(*FLUSH_KEY, label=f"after {what}")
    warm = await bench.predict(*WARM_KEY, label=f"warm after {what}")
    for answer, key in ((again, FLUSH_KEY), (warm, WARM_KEY)):
        if answer["latency"] is not None and answer["latency"] < MISS_MIN:
            bench.errors.append(f"{what}: K={key[0]} E={key[1]} answered in "
                                f"{answer['latency']} cycles, a hit in a flushed cache")
    if again["pinned"]:
        await bench.load(core, *FLUSH_KEY, entry=again["entry"], pinned=1, label=f"after {what}")
    if warm["pinned"]:
        await bench.unpin(warm["entry"])
    bench.start_load(1 - core, *FLUSH_KEY)
    await bench.finish_load(label=f"generated after {what}")
    await flush_idle(bench)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def flush_sweep(dut):
    """Flush at every offset of a prediction miss, a generated load and a pinned load."""
    bench = await setup(dut)
    for index, kind in enumerate(("miss", "generated load", "pinned load")):
        core = index % 2
        length = await operation_length(bench, kind, core)
        offsets = sweep_offsets(length)
        dut._log.info("%s: %d cycles from handshake to its end, flushed at %d offsets", kind,
                      length, len(offsets))
        for offset in offsets:
            await flush_case(bench, kind, core, offset)
        bench.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def quiet_after_reset(dut):
    """No output pulse after rst_n or a flush until a request is made."""
    bench = await setup(dut)
    marks = marks_of(bench)
    await bench.idle(QUIET + 100)
    bench.errors += quiet_problems(bench, marks, 0, "after rst_n")

    # rst_n in the middle of a walk and in the middle of a generated load
    for label in ("walk", "load"):
        if label == "walk":
            bench.pred_req = key_word(*FLUSH_KEY, False)
        else:
            bench.start_load(0, *FLUSH_KEY)
        await bench.idle(40)
        bench.pred_req = bench.load_req = None
        await bench.reset()
        marks = marks_of(bench)
        since = bench.cycle
        await bench.idle(QUIET + 100)
        bench.errors += quiet_problems(bench, marks, since, f"after rst_n during a {label}")

    # A flush of an idle unit that holds cached and pinned sets
    first = await bench.predict(*WARM_KEY, label="cached")
    await bench.predict(*FLUSH_KEY, label="pinned")
    if first["pinned"]:
        await bench.unpin(first["entry"])
    bench.flush = 1
    await bench.step()
    marks, since = marks_of(bench), bench.cycle
    await bench.idle(QUIET + 100)
    bench.errors += quiet_problems(bench, marks, since, "after a flush of an idle unit")
    bench.cache.clear()

    # The unit still answers and loads as the model says
    answer = await bench.predict(*FLUSH_KEY, label="after the quiet checks")
    if answer["pinned"]:
        await bench.load(1, *FLUSH_KEY, entry=answer["entry"], pinned=1, label="after the quiet checks")
    bench.report()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def load_during_store(dut):
    """Generated and pinned loads that meet a prediction while it stores its set."""
    bench = await setup(dut)
    key, load_key = (150, 640), (60, 432)

    # Time the miss alone, so that the loads can be aimed at its store
    first = await bench.predict(*key, label="timing")
    length = first["latency"]
    if not first["pinned"] or length is None or length <= SET_WORDS + 8:
        bench.errors.append(f"timing miss answered pinned={first['pinned']} after {length} "
                            f"cycles, so no store phase can be aimed at")
        bench.report()
    await flush_idle(bench)

    # Offer the load inside the last SET_WORDS cycles before the answer
    for before, pinned in ((SET_WORDS - 4, 0), (SET_WORDS // 2, 0), (6, 0), (SET_WORDS // 2, 1)):
        what = f"{'pinned' if pinned else 'generated'} load {before} cycles before the answer"
        entry = 0
        if pinned:
            entry = (await bench.predict(*load_key, label="to load"))["entry"]
        count, taken = len(bench.answers), len(bench.pred_taken)
        bench.pred_req = key_word(*key, False)
        await bench.wait_for(lambda: len(bench.pred_taken) > taken, 64, "miss request taken")
        await bench.idle(length - before - 2)
        if len(bench.answers) > count:
            bench.errors.append(f"{what}: answered before the load was offered")
        bench.start_load(0, *load_key, entry=entry, pinned=pinned)
        await bench.finish_load(label=what)
        done = bench.dones[-1]

        # A generated load restarts the miss and a pinned one holds its store, and either
        # way the answer is still the model's
        await bench.wait_for(lambda: len(bench.answers) > count, ANSWER_LIMIT, "miss answer")
        answer = bench.answers[count]
        if not pinned and answer["cycle"] <= done:
            bench.errors.append(f"{what}: answered on cycle {answer['cycle']}, not after the "
                                f"load's done on cycle {done}")
        codeset = construct(*key)
        want = dict(code_log=codeset.n, rm=RM_CODES[codeset.rm],
                    cycles=[codeset.cycles(list_log) for list_log in range(LIST_LOGS)])
        for name, value in want.items():
            if answer[name] != value:
                bench.errors.append(f"{what}: {name} {answer[name]}, model {value}")
        problem = bench.cache.predict(key_word(*key, False), answer)
        if problem:
            bench.errors.append(f"{what}: {problem}")
        dut._log.info("%s: load done on cycle %d, answer on cycle %d entry=%d pinned=%d", what,
                      done, answer["cycle"], answer["entry"], answer["pinned"])

        # The stored set is whole, as a pinned load of it shows
        if answer["pinned"]:
            await bench.load(1, *key, entry=answer["entry"], pinned=1, label=f"after {what}")
        await flush_idle(bench)
    bench.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def unpin_at_load_done(dut):
    """An unpin and a pinned load's done drop two pins of one entry in the same cycle."""
    bench = await setup(dut)
    keys = [(36, 108), (50, 216), (70, 432), (100, 864)]

    # Time a pinned load from its handshake to its done
    answer = await bench.predict(*WARM_KEY, label="timing")
    await bench.load(0, *WARM_KEY, entry=answer["entry"], pinned=1, label="timing")
    length = bench.dones[-1] - bench.load_taken[-1][0]
    await flush_idle(bench)

    # Pin every entry once and the first twice
    answers = [await bench.predict(k, e, label="pin") for k, e in keys]
    again = await bench.predict(*keys[0], label="second pin")
    entry = again["entry"]
    if entry != answers[0]["entry"] or not again["pinned"]:
        bench.errors.append(f"second prediction of K={keys[0][0]} E={keys[0][1]} did not hit "
                            f"entry {answers[0]['entry']}")
        bench.report()

    # Drive the unpin so that it reaches the entry with the load's done
    taken = len(bench.load_taken)
    bench.start_load(1, *keys[0], entry=entry, pinned=1)
    await bench.wait_for(lambda: len(bench.load_taken) > taken, 64, "pinned load taken")
    done_due = bench.load_taken[-1][0] + length
    bench.limit = done_due + 10
    while bench.cycle < done_due - 2:
        await bench.step()
    bench.cache.unpin(entry)
    bench.unpin_entry = entry
    await bench.finish_load(label="with an unpin of its entry")
    done = bench.dones[bench.load_dones_from]
    if done != done_due:
        bench.errors.append(f"load done on cycle {done}, not on {done_due}, so the unpin "
                            f"missed it")
    dut._log.info("pinned load done and unpin of entry %d in cycle %d", entry, done)

    # With both pins gone, a new key must take that entry while the others stay pinned
    fresh = await bench.predict(120, 1728, label="takes the freed entry")
    if fresh["entry"] != entry or not fresh["pinned"]:
        bench.errors.append(f"new key answered entry={fresh['entry']} pinned={fresh['pinned']}, "
                            f"the freed entry is {entry}")
    bench.report()
