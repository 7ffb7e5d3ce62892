"""tk_top decode latency"""

import random

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge

from tk_env import (CCE_BEATS, CCE_LLRS, DECODE_COUNT, MODE_BCAST, MODE_BLIND, MODE_KNOWN,
                    QUARTER_CCES, RECORD_BEATS, Candidate, Expected, Settings, TopEnv,
                    blocks_region, expand, expect_list, make_block, message_length, place_dci,
                    plan_span, reject_count, saturate)
from tkmodel import timing
from tkmodel.construction import construct
from tkmodel.records import REASON_NAME, STATUS_NAME, Record

ATTEMPT_BUDGET = 1200
CARRIER_BUDGET = 32_000
WORST_SIZE = 140
WORST_LEVELS = (2, 3, 4)
REGION_OFFSET = 200


def model_cycles(size, al_code, list_log, bcast=False):
    code = construct(message_length(size, bcast), CCE_LLRS << al_code, bcast)
    return int(code.cycles(list_log))


class CoreWatch:
    """Start handshakes and done pulses of both cores, read from tk_top's own nets."""

    def __init__(self, env):
        self.env = env
        self.starts = [[], []]
        self.dones = [[], []]
        self.task = cocotb.start_soon(self.run())

    def sample(self, signal):
        value = signal.value
        if not value.is_resolvable:
            self.env.error(f"cycle {self.env.cycle}: {signal._name} is {value}")
            return 0
        return int(value)

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.sample(dut.rst_n):
                continue
            start = self.sample(dut.sched_core_start_valid) & self.sample(dut.core_sched_start_ready)
            done = self.sample(dut.core_out_done_valid)
            for core in range(2):
                if start >> core & 1:
                    self.starts[core].append(self.env.cycle)
                if done >> core & 1:
                    self.dones[core].append(self.env.cycle)

    def stop(self):
        self.task.cancel()

    def runs(self, core, begin=0):
        """(start, done) pairs of one core from cycle begin on."""
        starts = [c for c in self.starts[core] if c >= begin]
        dones = [c for c in self.dones[core] if c >= begin]
        return list(zip(starts, dones)), len(starts), len(dones)


def check_cycles(env, seen, settings, label):
    """MEASURED equals PREDICTED equals the model's decode length for every decoded record."""
    bcast = settings.mode == MODE_BCAST
    figures = []
    for att, got in zip(expand(settings), seen):
        record = Record.unpack(got.beats)
        if att.reason:
            env.check(record.measured == record.predicted == 0,
                      f"{label} attempt {att.index}: invalid but C={record.predicted}/"
                      f"{record.measured}")
            continue
        want = model_cycles(att.size, att.al_code, settings.list_log, bcast)
        env.check(record.measured == record.predicted == want,
                  f"{label} attempt {att.index}: PREDICTED {record.predicted}, MEASURED "
                  f"{record.measured}, model {want}")
        figures.append((att, record.measured))
    return figures


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def attempt_budget(dut):
    """N = 512, K = 164, L = 8 at E = 432, 864 and 1,728 decodes within 1,200 cycles per attempt."""
    env = TopEnv(dut, symbol_cycles=100, seed=301)
    rng = random.Random(301)
    noise = np.random.default_rng(301)
    await env.reset()
    env.timebase.start()
    watch = CoreWatch(env)
    carrier = 2
    rntis = rng.sample(range(1, 1 << 16), 8)

    # Walk lengths that the cost table gives for these sets
    for al_code, spec in zip(WORST_LEVELS, (956, 969, 969)):
        code = construct(message_length(WORST_SIZE), CCE_LLRS << al_code)
        assert (code.N, code.K) == (512, 164), f"AL {1 << al_code}: N={code.N} K={code.K}"
        want = model_cycles(WORST_SIZE, al_code, 3)
        assert want == spec, f"E={code.E}: the model walks {want} cycles, the table gives {spec}"

    # Core 0 runs AL 4 then AL 16, core 1 AL 8 then AL 4 on noise
    settings = Settings(deadline=0, sizes=[WORST_SIZE, 0, 0, 0], rntis=rntis, list_log=3,
                        candidates=[Candidate(0, 2, 0b0001), Candidate(8, 3, 0b0001),
                                    Candidate(16, 4, 0b0001), Candidate(4, 2, 0b0001)])
    region, sent = blocks_region(rng, noise, settings,
                                 [(0, (0, 2, 0, 1)), (1, (8, 3, 0, 4)), (2, (16, 4, 0, 6))],
                                 range(QUARTER_CCES))
    settings.deadline = env.deadline_for(settings, margin=200)
    slot = await env.commit(carrier, settings)
    start = len(env.records)
    begin = env.cycle
    await env.decode_slot(carrier, settings, region, slot, "K=164 list", sent)
    figures = check_cycles(env, env.records[start:], settings, "K=164 list")

    for att, measured in figures:
        E = CCE_LLRS << att.al_code
        total = measured + timing.TURNAROUND
        dut._log.info("E=%d: MEASURED %d + TURNAROUND %d = %d cycles (budget %d)", E, measured,
                      timing.TURNAROUND, total, ATTEMPT_BUDGET)
        env.check(total <= ATTEMPT_BUDGET,
                  f"E={E}: MEASURED {measured} + {timing.TURNAROUND} exceeds {ATTEMPT_BUDGET}")

    # Start to done on the core, and start to start of back-to-back attempts
    for core in range(2):
        runs, starts, dones = watch.runs(core, begin)
        env.check(starts == dones == 2, f"core {core}: {starts} starts and {dones} dones")
        for start_cycle, done_cycle in runs:
            env.check(done_cycle - start_cycle in [m for _, m in figures],
                      f"core {core}: done {done_cycle - start_cycle} cycles after its start")
        if len(runs) == 2:
            gap = runs[1][0] - runs[0][0]
            dut._log.info("core %d: starts %d cycles apart", core, gap)
            env.check(gap <= ATTEMPT_BUDGET, f"core {core}: starts {gap} cycles apart")

            # Both loads of the second attempt end long before the first attempt does
            env.check(runs[1][0] - runs[0][1] == timing.TURNAROUND,
                      f"core {core}: next start {runs[1][0] - runs[0][1]} cycles after done")
    watch.stop()
    env.assert_clean()


def worst_settings(rntis):
    """48 attempts at K = 164 over the whole window, AL 4, 8 and 16 in turn."""
    candidates = []
    for index in range(48):
        al_code = WORST_LEVELS[index % 3]
        al = 1 << al_code
        first = (index * 8) % (4 * QUARTER_CCES - al + 1) // al * al
        candidates.append(Candidate(first, al_code, 0b0001))
    return Settings(deadline=0, sizes=[WORST_SIZE, 0, 0, 0], rntis=rntis, candidates=candidates,
                    list_log=3, count=4)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def worst_case_carrier(dut):
    """48 attempts at K = 164 on idle cores end within 32,000 cycles of TLAST, on their cycles."""
    env = TopEnv(dut, symbol_cycles=100, seed=302)
    rng = random.Random(302)
    noise = np.random.default_rng(302)
    await env.reset()
    env.timebase.start()
    carrier = 1
    rntis = rng.sample(range(1, 1 << 16), 8)

    settings = worst_settings(rntis)
    attempts = expand(settings)
    assert len(attempts) == 48 and not any(a.reason for a in attempts)
    blocks = [(index, (att.first_cce, att.al_code, 0, index % 8))
              for index, att in enumerate(attempts) if index in (0, 4, 11, 30)]
    cces = range(4 * QUARTER_CCES)
    region, sent = blocks_region(rng, noise, settings, blocks, cces)
    beats = CCE_BEATS * len(cces)

    # D lies 32,000 cycles after TLAST when the first beat goes out at REGION_OFFSET
    settings.deadline = REGION_OFFSET + beats - 1 + CARRIER_BUDGET
    span = plan_span(settings, 0)
    dut._log.info("model plan of the list, every set generated: %d cycles from the trigger",
                  span)
    records = expect_list(settings, {c: saturate(v) for c, v in region.items()}, carrier, 0,
                          "worst case")
    dut._log.info("model: %s", " ".join(STATUS_NAME[r.status] for r in records))

    slot = await env.commit_stretched({carrier: settings}, 3000)
    for r in records:
        r.timestamp = slot.count
    watch = CoreWatch(env)
    deadline = slot.cycle + settings.deadline
    expected = [Expected(r, deadline + RECORD_BEATS * j, f"record {j}")
                for j, r in enumerate(records)]
    start = len(env.records)
    await env.wait_until(slot.cycle + REGION_OFFSET)
    tlast = await env.write_region(carrier, region)
    lead = deadline - tlast
    dut._log.info("TLAST on cycle %d, D = %d, %d cycles after TLAST", tlast, deadline, lead)
    assert CARRIER_BUDGET - 10 <= lead <= CARRIER_BUDGET, f"region sent off time: D - TLAST {lead}"

    # A rejection shows in its count long before its record at D gives the reason
    await env.wait_until(tlast + 2000)
    rejected = await env.read_ok(reject_count(carrier))
    if rejected:
        await env.wait_records(start + 1, deadline - env.cycle + 400, "rejection record")
        record = Record.unpack(env.records[start].beats)
        raise AssertionError(f"list rejected: {STATUS_NAME[record.status]}/"
                             f"{REASON_NAME.get(record.reason, record.reason)}")
    await env.check_stream(start, expected, expected[-1].release - env.cycle + 400, "worst case")
    check_cycles(env, env.records[start:], settings, "worst case")

    # Every decode ends within the budget from TLAST
    watch.stop()
    dones = sorted(watch.dones[0] + watch.dones[1])
    env.check(len(dones) == 48, f"{len(dones)} done pulses, want 48")
    if dones:
        last = dones[-1] - tlast
        dut._log.info("last decode done %d cycles after TLAST (budget %d), first start %d "
                      "cycles after TLAST", last, CARRIER_BUDGET,
                      min(watch.starts[0] + watch.starts[1]) - tlast)
        env.check(last <= CARRIER_BUDGET, f"last decode done {last} cycles after TLAST")
    decoded = await env.read_ok(DECODE_COUNT)
    env.check(decoded == 48, f"DECODE_COUNT {decoded}, want 48")
    env.assert_clean()


def random_list(rng, noise, rntis, carrier, mode, list_log, early_term, levels):
    """Settings and region of a short list, one candidate per AL code in levels."""
    bcast = mode == MODE_BCAST
    sizes = []
    while len(sizes) < 4:
        size = rng.randint(1, 8) if bcast and rng.random() < 0.5 else rng.randint(1, 140)
        if size not in sizes:
            sizes.append(size)
    candidates = []
    for al_code in levels:
        al = 1 << al_code
        fits = [s for s in range(4) if message_length(sizes[s], bcast) <= CCE_LLRS * al]
        if not fits:
            fits = [rng.randrange(4)]
            sizes[fits[0]] = rng.randint(1, CCE_LLRS * al - message_length(0, bcast))
        first = rng.randrange(QUARTER_CCES // al) * al
        candidates.append(Candidate(first, al_code, 1 << rng.choice(fits),
                                    rng.choice([0xFF, 0x0F, 0xF0, 0x81])))
    settings = Settings(deadline=0, sizes=sizes, rntis=rntis, candidates=candidates, mode=mode,
                        list_log=list_log, early_term=early_term, base=carrier)

    # Blocks on every other attempt, at full scale or noisy
    region = {c: np.array([rng.randint(-20, 20) for _ in range(CCE_LLRS)])
              for c in range(QUARTER_CCES)}
    used = set()
    for att in expand(settings):
        al = 1 << att.al_code
        cces = set(range(att.first_cce, att.first_cce + al))
        if att.reason or att.index % 2 or cces & used:
            continue
        used |= cces
        snr = None if rng.random() < 0.4 else 1.0 - 3.0 * att.al_code
        mask = att.rnti_mask or 1
        index = rng.choice([r for r in range(8) if mask >> r & 1])
        _, llrs = make_block(rng, noise, att.size, rntis[index], al, snr, bcast=bcast)
        place_dci(region, att.first_cce, llrs)
    return settings, region


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def exact_timing(dut):
    """Random codes, every mode, list size and early termination: MEASURED = PREDICTED = model."""
    env = TopEnv(dut, symbol_cycles=60, seed=303)
    rng = random.Random(303)
    noise = np.random.default_rng(303)
    await env.reset()
    env.timebase.start()
    rntis = rng.sample(range(1, 1 << 16), 8)

    # (mode, list size code, early termination, AL codes of the candidates)
    plans = [(MODE_BLIND, 3, 0, (0, 2, 4)), (MODE_BLIND, 2, 1, (1, 3)), (MODE_KNOWN, 1, 1, (0,)),
             (MODE_BCAST, 0, 0, (0,)), (MODE_BCAST, 3, 1, (4,)), (MODE_BLIND, 0, 1, (2, 0)),
             (MODE_KNOWN, 3, 0, (3,)), (MODE_BLIND, 1, 0, (1, 4))]
    lists = []
    codes = set()
    for number, (mode, list_log, early_term, levels) in enumerate(plans):
        carrier = number % 4
        settings, region = random_list(rng, noise, rntis, carrier, mode, list_log, early_term,
                                       levels)
        lists.append((carrier, settings, region))
        for att in expand(settings):
            bcast = mode == MODE_BCAST
            code = construct(message_length(att.size, bcast), CCE_LLRS << att.al_code, bcast)
            codes.add((code.N, code.K, code.E, code.rm))
    dut._log.info("%d codes over N in %s and %s", len(codes), sorted({c[0] for c in codes}),
                  sorted({c[3] for c in codes}))
    assert {c[0] for c in codes} == {128, 256, 512}, "code lengths not all covered"
    assert {c[3] for c in codes} == {"repeat", "puncture", "shorten"}, "rate matching not covered"

    for number, (carrier, settings, region) in enumerate(lists):
        settings.deadline = env.deadline_for(settings, margin=150)
        label = (f"list {number} mode {settings.mode} L={1 << settings.list_log} "
                 f"ET={settings.early_term}")
        slot = await env.commit(carrier, settings)
        start = len(env.records)
        await env.decode_slot(carrier, settings, region, slot, label)
        for att, measured in check_cycles(env, env.records[start:], settings, label):
            bcast = settings.mode == MODE_BCAST
            code = construct(message_length(att.size, bcast), CCE_LLRS << att.al_code, bcast)
            dut._log.info("%s: N=%d K=%d E=%d %s, %d cycles", label, code.N, code.K, code.E,
                          code.rm, measured)
    env.assert_clean()
