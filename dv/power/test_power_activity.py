"""Switching activity of tk_core for the power report"""

import json
import os
import pathlib
import random

import cocotb
from cocotb.utils import get_sim_time

from test_tk_core import find_code, make_attempt, report, run_attempts, setup

IDLE_CYCLES = 2000
ATTEMPTS = 3
LIST_LOGS = {"decode_l2": 1, "decode_l8": 3}


def scenario():
    name = os.environ.get("TK_POWER_SCENARIO", "")
    assert name == "idle" or name in LIST_LOGS, (
        f"TK_POWER_SCENARIO={name!r}, want idle, {', '.join(LIST_LOGS)}")
    return name


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def activity(dut):
    """Run one scenario and write the window whose switching the power report reads."""
    name = scenario()
    bench = await setup(dut)

    # Note the simulation time at the end of every cycle
    times = {}
    original_step = bench.step

    async def step(**values):
        await original_step(**values)
        times[bench.cycle] = get_sim_time("ns")

    bench.step = step

    if name == "idle":
        for _ in range(16):
            await bench.step()
        first = bench.cycle
        for _ in range(IDLE_CYCLES):
            await bench.step()
        last = bench.cycle
        label = f"idle core, {IDLE_CYCLES} cycles"
    else:
        # Decode the largest code back to back, each fill written while the one before decodes
        rng = random.Random(512)
        payload_size, e = find_code(rng, 512, False)
        attempts = [make_attempt(rng, f"{name} {index}", payload_size, e,
                                 list_log=LIST_LOGS[name]) for index in range(ATTEMPTS)]
        report(dut, await run_attempts(bench, attempts, name), len(attempts))
        first = attempts[0].start_cycle
        last = attempts[-1].done_cycle
        label = f"{ATTEMPTS} attempts, {attempts[0].label.split(' ', 2)[2]}"

    window = {
        "scenario": name,
        "gates": "open" if bench.gates_open else "working",
        "label": label,
        "begin_ns": times[first],
        "end_ns": times[last],
        "cycles": last - first,
    }
    dut._log.info("activity window %s: cycles %d to %d (%d cycles, %s)", name, first, last,
                  last - first, label)
    build = pathlib.Path(os.environ.get("TK_BUILD_DIR", "."))
    (build / "window.json").write_text(json.dumps(window, indent=1) + "\n")
