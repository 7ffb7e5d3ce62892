"""tk_top blind search from a random initial state"""

import cocotb
from cocotb.triggers import Timer

import test_top


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def blind_search_random_state(dut):
    """The blind search with every flop and memory of tk_top starting at a random value."""
    # Hold rst_n high for the first nanosecond and low for the next, so that the reset starts
    # with a falling edge whatever value the input was drawn at, and before the clock's first
    # rising edge rather than in the same time step.
    dut.rst_n.value = 1
    await Timer(1, "ns")
    dut.rst_n.value = 0
    await Timer(1, "ns")
    await test_top.blind_search.func(dut)
