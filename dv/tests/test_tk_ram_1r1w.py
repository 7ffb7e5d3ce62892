"""tk_ram_1r1w: random reads and writes against a Python dictionary.

A read returns, in the next cycle, the word as it was before any write of
the same cycle.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


@cocotb.test()
async def random_access(dut):
    width, depth = int(dut.WIDTH.value), int(dut.DEPTH.value)
    rng = random.Random(cocotb.RANDOM_SEED)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.we.value, dut.re.value, dut.waddr.value, dut.raddr.value, dut.wdata.value = 0, 0, 0, 0, 0
    ref = {}
    for a in range(depth):
        await FallingEdge(dut.clk)
        ref[a] = rng.getrandbits(width)
        dut.we.value, dut.waddr.value, dut.wdata.value = 1, a, ref[a]
    held, want, reads = None, None, 0
    for _ in range(20 * depth):
        await FallingEdge(dut.clk)
        if want is not None:
            held = want
        if held is not None:  # rdata holds the last read until the next one
            got = dut.rdata.value
            assert got.is_resolvable and int(got) == held, f"got {got}, want {held:x}"
            reads += 1
        ra, wa = rng.randrange(depth), rng.randrange(depth)
        re, we = rng.random() < 0.6, rng.random() < 0.5
        want = ref[ra] if re else None  # the old word, even if written now
        dut.re.value, dut.raddr.value = int(re), ra
        dut.we.value, dut.waddr.value = int(we), wa
        if we:
            ref[wa] = rng.getrandbits(width)
            dut.wdata.value = ref[wa]
    assert reads > 10 * depth
