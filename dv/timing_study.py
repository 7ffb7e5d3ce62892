#!/usr/bin/env python3
# Decode-length study

import argparse
import collections
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent / "model"))

from tkmodel.construction import construct  # noqa: E402
from tkmodel.timing import (DISPATCH_LEAD, PLAN_CYCLES_PER_ATTEMPT, RESULT_LATENCY,  # noqa: E402
                            TURNAROUND, Plan, op_cycles)

TARGET = 1200
CARRIER_BUDGET = 32000
CARRIER_ATTEMPTS = 48
TRIGGER_CHECK = 8
AL_MAX = 16


def carrier_estimate(cycles):
    """Trigger to the last result of 48 uncached attempts on two idle cores."""
    expand = CARRIER_ATTEMPTS
    planning = PLAN_CYCLES_PER_ATTEMPT * CARRIER_ATTEMPTS
    now = TRIGGER_CHECK + expand + planning + DISPATCH_LEAD
    plan = Plan()
    attempts = [(cycles, AL_MAX, 512, False)] * CARRIER_ATTEMPTS
    result = plan.admit(now, 1 << 30, attempts, CARRIER_ATTEMPTS)
    assert result.admitted
    return now, result.last_end + RESULT_LATENCY


def main():
    parser = argparse.ArgumentParser(description="Decode length per list size against the budget")
    parser.add_argument("-K", type=int, default=164)
    parser.add_argument("-E", type=int, nargs="+", default=[432, 864, 1728])
    args = parser.parse_args()

    print(f"K={args.K}, decode length C per list size, start to next start is C + {TURNAROUND}")
    print(f"{'E':>6} {'N':>5} {'mode':>9} {'L=1':>6} {'L=2':>6} {'L=4':>6} {'L=8':>6} "
          f"{'next start':>11} {'target':>8}")
    worst = 0
    for E in args.E:
        code = construct(args.K, E)
        lengths = [code.cycles(list_log) for list_log in range(4)]
        start_to_start = lengths[3] + TURNAROUND
        worst = max(worst, lengths[3])
        verdict = "meets" if start_to_start <= TARGET else "misses"
        print(f"{E:>6} {code.N:>5} {code.rm:>9} " + " ".join(f"{c:>6}" for c in lengths)
              + f" {start_to_start:>11} {verdict:>8}")

        # Cycles by operation at L = 8
        spent = collections.Counter()
        for op in code.ops():
            spent[op.op] += op_cycles(op.op, op.stage, 8, op.crc)
        print(f"{'':>6} " + ", ".join(f"{name} {spent[name]}" for name in
                                      ("F", "G", "COMBINE", "LEAF_FROZEN", "LEAF_INFO", "RATE0",
                                       "REP", "RATE1", "SPC") if spent[name]))

    # Worst carrier, every set generated
    now, ready = carrier_estimate(worst)
    verdict = "meets" if ready <= CARRIER_BUDGET else "misses"
    print(f"carrier of {CARRIER_ATTEMPTS} attempts at C={worst}, AL {AL_MAX}, no cached set: "
          f"planned from cycle {now}, last result ready at {ready}, budget {CARRIER_BUDGET}, "
          f"{verdict}")
    ok = worst + TURNAROUND <= TARGET and ready <= CARRIER_BUDGET
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
