"""tk_ram_sp: random reads and writes against a Python dictionary.

Checks the access contract of both implementations (flip-flops and macro
model): a read returns the last word written to that address in the next
cycle. Inputs change on the falling edge; outputs are sampled there too.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


@cocotb.test()
async def random_access(dut):
    width, depth = int(dut.WIDTH.value), int(dut.DEPTH.value)
    assert len(dut.wdata) == width and len(dut.rdata) == width
    rng = random.Random(cocotb.RANDOM_SEED)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.en.value, dut.we.value, dut.addr.value, dut.wdata.value = 0, 0, 0, 0
    ref = {}
    ops = [("w", a) for a in range(depth)]  # fill every word first
    ops += [(rng.choice("rrrwwi"), rng.randrange(depth)) for _ in range(12 * depth)]
    ops += [("r", a) for a in range(depth)] + [("i", 0)]
    pending, reads = None, 0
    for op, a in ops:
        await FallingEdge(dut.clk)
        if pending is not None:
            got = dut.rdata.value
            assert got.is_resolvable, f"read of word {pending}: rdata is {got}"
            assert int(got) == ref[pending], (
                f"read of word {pending}: got {int(got):x}, want {ref[pending]:x}")
            reads += 1
        pending = None
        dut.addr.value = a
        if op == "w":
            ref[a] = rng.getrandbits(width)
            dut.en.value, dut.we.value, dut.wdata.value = 1, 1, ref[a]
        elif op == "r":
            dut.en.value, dut.we.value, dut.wdata.value = 1, 0, rng.getrandbits(width)
            pending = a
        else:
            dut.en.value, dut.we.value = 0, rng.getrandbits(1)
    assert reads >= depth
    dut._log.info("%d reads checked, %d x %d bits", reads, depth, width)
