"""tk_rst_sync: reset asserts at once and deasserts on the second rising
clock edge after the asynchronous reset is released."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer


@cocotb.test()
async def assert_async_release_sync(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_ni.value = 0
    await Timer(23, unit="ns")
    assert int(dut.rst_no.value) == 0
    for trial in range(3):
        await FallingEdge(dut.clk)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert int(dut.rst_no.value) == 0, "released after one edge"
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert int(dut.rst_no.value) == 1, "not released after two edges"
        # asynchronous assertion, away from any clock edge
        await Timer(2 + trial, unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        assert int(dut.rst_no.value) == 0, "reset did not assert at once"
