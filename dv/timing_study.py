#!/usr/bin/env python3
# Fast-node timing study

import argparse
import collections
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent / "model"))

from tkmodel.construction import construct  # noqa: E402
from tkmodel.timing import TURNAROUND, fast_walk_cycles, walk_cycles  # noqa: E402

TARGET = 1200


def main():
    parser = argparse.ArgumentParser(description="Decode length with planned fast nodes")
    parser.add_argument("-K", type=int, default=164)
    parser.add_argument("-L", type=int, default=8)
    parser.add_argument("-E", type=int, nargs="+", default=[432, 864, 1728])
    args = parser.parse_args()

    print(f"K={args.K} L={args.L}, start to next start = C + {TURNAROUND}, target {TARGET}")
    print(f"{'E':>6} {'N':>5} {'mode':>9} {'node by node':>13} {'fast nodes':>11} {'target':>8}")
    worst = 0
    for E in args.E:
        code = construct(args.K, E)
        nodes = []
        plain = walk_cycles(code.frozen, args.L) + TURNAROUND
        fast = fast_walk_cycles(code.frozen, args.L, nodes) + TURNAROUND
        worst = max(worst, fast)
        verdict = "meets" if fast <= TARGET else "misses"
        print(f"{E:>6} {code.N:>5} {code.rm:>9} {plain:>13} {fast:>11} {verdict:>8}")

        # Node mix of the fast walk
        mix = collections.Counter()
        for kind, stage, _, cost in nodes:
            mix[kind] += cost
        counts = collections.Counter(kind for kind, _, _, _ in nodes)
        summary = ", ".join(f"{kind} {counts[kind]} nodes {mix[kind]} cycles"
                            for kind in ("rate0", "rate1", "rep", "spc") if counts[kind])
        print(f"{'':>6} {summary}")
    print(f"worst fast-node figure {worst} cycles against {TARGET}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
