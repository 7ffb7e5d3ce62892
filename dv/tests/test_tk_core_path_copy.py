"""Decoder core between registers, LLR copy select of each path"""

import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from test_tk_core import (CLOCK_NS, DONE_SLACK, GATE_WAKE_LEAD, JOB_FIELDS, MODE_BLIND,
                          RESULT_FIELDS, make_attempt, message_length, pack, report,
                          result_problems, unpack)
from tk_env import CCE_LLRS, LLR_SAT
from tkmodel.construction import construct
from tkmodel.encoder import build_dci
from tkmodel.rrec import rate_recover

AMPLITUDE = 8
SIGMA = 2.0
INPUT_LAG = 1
OUTPUT_LAG = 1
RESET_CYCLES = 4


def noisy_channel(rng, noise, size, rnti, e):
    """Rate-recovered channel of a block at a fixed amplitude with Gaussian noise, in LLR steps."""
    payload = [rng.getrandbits(1) for _ in range(size)]
    _, e_bits = build_dci(payload, rnti, e)
    clean = AMPLITUDE * (1 - 2 * np.asarray(e_bits))
    llrs = np.clip(np.rint(clean + noise.normal(0.0, SIGMA, clean.shape)), -LLR_SAT, LLR_SAT)
    return rate_recover(llrs.astype(int), construct(message_length(size, False), e))


class RegisteredBench:
    """Driver of tk_core_reg_tb, which delays every input and output of the core by a cycle.

    Inputs are driven and outputs read on the falling edge, and the start is offered for one
    cycle only, so the delays change nothing but the cycles at which the bench sees events.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.drive()
        dut.rst_n.value = 0

    def drive(self, start=0, job=0, row=None, word=None, pending=0):
        dut = self.dut
        dut.flush.value = 0
        dut.sched_core_start_valid.value = start
        dut.sched_core_job.value = job
        dut.rrec_core_wr_valid.value = row is not None
        dut.rrec_core_wr_row.value = row[0] if row else 0
        dut.rrec_core_wr_data.value = row[1] if row else 0
        dut.fset_core_wr_valid.value = word is not None
        dut.fset_core_wr_addr.value = word[0] if word else 0
        dut.fset_core_wr_data.value = word[1] if word else 0
        dut.sched_core_pending.value = pending
        dut.regs_core_gate_test.value = 0

    def read(self, name):
        raw = getattr(self.dut, name).value
        assert raw.is_resolvable, f"cycle {self.cycle}: {name} is {raw}"
        return int(raw)

    async def step(self, **values):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive(**values)

    async def reset(self):
        for _ in range(RESET_CYCLES):
            await self.step()
        self.dut.rst_n.value = 1
        for _ in range(INPUT_LAG + OUTPUT_LAG + 2):
            await self.step()

    async def fill(self, attempt):
        """Write the set image and channel rows, pending from the cycle after the first write."""
        pending = 0
        for index in range(max(len(attempt.words), len(attempt.rows))):
            entry = {}
            if index < len(attempt.words):
                entry["word"] = (index, attempt.words[index])
            if index < len(attempt.rows):
                entry["row"] = (index, attempt.rows[index])
            await self.step(pending=pending, **entry)
            pending = 1
        for _ in range(GATE_WAKE_LEAD):
            await self.step(pending=1)

    async def decode(self, attempt):
        """Fill, start and wait for done; the differences from the model."""
        label, expect, job = attempt.label, attempt.expect, attempt.job
        await self.fill(attempt)

        # Offer the start for one cycle to the idle core
        if not self.read("core_sched_start_ready") or self.read("core_sched_busy"):
            return [f"{label}: core not idle before the start"]
        await self.step(start=1, job=pack(JOB_FIELDS, job), pending=1)
        offered = self.cycle
        for _ in range(INPUT_LAG + OUTPUT_LAG + 1):
            await self.step()
        if not self.read("core_sched_busy"):
            return [f"{label}: core not busy after the start"]

        # Wait for done, counting from the core's own handshake
        start = offered + INPUT_LAG
        limit = start + OUTPUT_LAG + expect["cycles"] + DONE_SLACK
        while not self.read("core_out_done_valid"):
            if self.cycle > limit:
                raise AssertionError(f"{label}: no done {self.cycle - start} cycles after start "
                                     f"(model C = {expect['cycles']})")
            await self.step()
        result = unpack(RESULT_FIELDS, self.read("core_out_result"))
        elapsed = self.cycle - OUTPUT_LAG - start
        await self.step()

        # Compare with the model
        problems = result_problems(expect, job, result, elapsed)
        self.dut._log.info("%s %s: found=%d metric=%d cycles=%d", "FAIL" if problems else "ok",
                           label, result["found"], result["metric"], elapsed)
        return [f"{label}: {p}" for p in problems]


async def decode_cases(dut, seed, cases, repeats):
    """Decode each (list_log, AL, payload size) case on fresh noise, one after another."""
    rng = random.Random(seed)
    noise = np.random.default_rng(seed)
    bench = RegisteredBench(dut)
    await bench.reset()
    problems = []
    count = 0
    for list_log, al, size in cases:
        e = CCE_LLRS * al
        for repeat in range(repeats):
            rntis = rng.sample(range(1, 1 << 16), 8)
            channel = noisy_channel(rng, noise, size, rntis[rng.randrange(8)], e)
            label = f"L = {1 << list_log}, AL {al}, A = {size}, decode {repeat}"
            attempt = make_attempt(rng, label, size, e, mode=MODE_BLIND, list_log=list_log,
                                   rnti_mask=0xFF, rntis=rntis, carrier=0, attempt=count % 48,
                                   channel=channel)
            problems += await bench.decode(attempt)
            count += 1
    report(dut, problems, count)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def right_child_rep(dut):
    """L = 8, AL 8, A = 60 on noisy blocks: a REP right child followed by COMBINE."""
    await decode_cases(dut, 113, [(3, 8, 60)], 6)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def other_sizes(dut):
    """A = 58 and 61 at L = 4, and A = 40 at AL 4 with L = 8, on noisy blocks."""
    await decode_cases(dut, 114, [(2, 8, 58), (2, 8, 61), (3, 4, 40)], 3)
