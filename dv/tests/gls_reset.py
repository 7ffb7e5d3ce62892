"""tk_top netlist, reset from unknown state"""

import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from tk_env import CTRL, GATES_OPEN

CLOCK_NS = 10
HOLD_CYCLES = 6
SYNC_CYCLES = 2
RUN_CYCLES = 300
CONTROL = ("llr_tready", "res_tvalid", "res_tlast", "irq", "s_axil_awready", "s_axil_wready",
           "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid")
DATA = ("res_tdata", "s_axil_rdata", "s_axil_rresp", "s_axil_bresp")
IDLE_INPUTS = {"llr_tvalid": 0, "llr_tdata": 0, "llr_tuser": 0, "llr_tlast": 0,
               "s_axil_awvalid": 0, "s_axil_awaddr": 0, "s_axil_awprot": 0,
               "s_axil_wvalid": 0, "s_axil_wdata": 0, "s_axil_wstrb": 0,
               "s_axil_bready": 1, "s_axil_arvalid": 0, "s_axil_araddr": 0,
               "s_axil_arprot": 0, "s_axil_rready": 1, "res_tready": 1,
               "tb_strobe": 0, "tb_count": 0}


async def read_register(dut, address, cycles=20):
    """Read one register through the AXI4-Lite port; return (data, resp) or None."""
    await FallingEdge(dut.clk)
    dut.s_axil_araddr.value = address
    dut.s_axil_arvalid.value = 1
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        ready = dut.s_axil_arready.value
        if ready.is_resolvable and int(ready):
            break
    else:
        return None
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        valid = dut.s_axil_rvalid.value
        if valid.is_resolvable and int(valid):
            return dut.s_axil_rdata.value, dut.s_axil_rresp.value
    return None


@cocotb.test(timeout_time=10, timeout_unit="us")
async def reset_from_unknown(dut):
    """Every control output known from the first edge under rst_n and low until tready,
    and CTRL.GATES_OPEN at 0 after reset."""
    wall = time.monotonic()
    errors = []

    # Drive idle inputs and hold rst_n low with the clock running
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    unknown_data = {}
    checked = 0
    for edge in range(HOLD_CYCLES + RUN_CYCLES):

        # Release rst_n between edges after the hold
        if edge == HOLD_CYCLES:
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
        await RisingEdge(dut.clk)

        # Skip an edge at time 0, before rst_n has reached the flops
        if get_sim_time("step") == 0:
            continue
        cycle = edge - HOLD_CYCLES
        phase = "rst_n low" if cycle < 0 else f"cycle {cycle} after release"

        # Check every control output, and its level up to the end of the synchronizer
        for name in CONTROL:
            value = getattr(dut, name).value
            if not value.is_resolvable:
                errors.append(f"{name} is {value} on {phase}")
            elif cycle < SYNC_CYCLES and int(value):
                errors.append(f"{name} is 1 on {phase}, want 0 under reset")
        for name in DATA:
            value = getattr(dut, name).value
            if not value.is_resolvable:
                unknown_data.setdefault(name, []).append(phase)
        checked += 1
        if cycle % 100 == 0:
            dut._log.info("%s: %d edges checked, %d faults", phase, checked, len(errors))

    level = dut.llr_tready.value
    dut._log.info("%d edges checked, llr_tready %s at the end", checked, level)

    # Read CTRL, whose GATES_OPEN must reset to 0 so that the gates work
    answer = await read_register(dut, CTRL)
    if answer is None:
        errors.append("CTRL read got no response")
    else:
        data, resp = answer
        dut._log.info("CTRL reads %s, response %s", data, resp)
        if not data.is_resolvable or not resp.is_resolvable or int(resp) != 0:
            errors.append(f"CTRL read returned {data} with response {resp}")
        elif int(data) & GATES_OPEN:
            errors.append(f"CTRL reads {int(data):#x} after reset, GATES_OPEN set")
    for name, phases in unknown_data.items():
        dut._log.info("data output %s holds x or z on %d edges, %s to %s (not judged)", name,
                      len(phases), phases[0], phases[-1])
    for text in errors[:20]:
        dut._log.error(text)
    dut._log.info("%.0f s of wall time", time.monotonic() - wall)
    assert not errors, f"{len(errors)} faults, first: {errors[0]}"
    assert level.is_resolvable and int(level) == 1, f"llr_tready is {level} at the end, want 1"
