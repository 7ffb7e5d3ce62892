#!/usr/bin/env python3
"""Timing of tk_top from the routed blocks, judged against the pass criteria."""

import argparse
import re
import sys
from pathlib import Path

from figures import negative

CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]
CROSSING_CHECKS = [("WC", "setup"), ("BC", "hold")]
DIRECTIONS = ["core0-subsys", "subsys-core0", "reset-core0", "pending-core0", "gatetest-core0",
              "core1-subsys", "subsys-core1", "reset-core1", "pending-core1", "gatetest-core1"]
CORES = ["core0", "core1"]
WHOLE_REPORTS = ["setup_WC.rpt", "hold_BC.rpt"]
SLACK = re.compile(r"^slack (\w+) (setup|hold) worst (-?[0-9.]+) total (-?[0-9.]+)$")
CROSSING = re.compile(r"^crossing (\S+) (\w+) (setup|hold) (-?[0-9.]+) (\S+) (\S+)$")
GATING = re.compile(r"^gating (core\d) (\w+) (setup|hold) (?:(in_model)|gates ([0-9]+) worst (-?[0-9.]+) (\S+) (\S+))$")
RESOURCES = re.compile(r"^run_time_s (\d+) peak_memory_gb ([0-9.]+)$")
UNANNOTATED = re.compile(r"^Found (\d+) unannotated drivers\.$")
REPORT_SLACK = re.compile(r"^\s*-?[0-9.]+\s+slack \((MET|VIOLATED)\)$")


class Missing(Exception):
    pass


def read_figures(path, models):
    if not path.is_file():
        raise Missing(f"no figures {path}")
    slack, crossings, resources, gating = {}, {}, None, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if m := SLACK.match(line):
            slack[m.group(1), m.group(2)] = (float(m.group(3)), float(m.group(4)))
        elif m := CROSSING.match(line):
            key = (m.group(1), m.group(2), m.group(3))
            crossings.setdefault(key, []).append((float(m.group(4)), m.group(5), m.group(6)))
        elif m := GATING.match(line):
            if bool(m.group(4)) != models:
                raise Missing(f"line {number} of {path} does not fit the run: {line!r}")
            gating[m.group(1), m.group(2), m.group(3)] = None if models else (
                int(m.group(5)), float(m.group(6)), m.group(7), m.group(8))
        elif m := RESOURCES.match(line):
            resources = (int(m.group(1)), float(m.group(2)))
        else:
            raise Missing(f"unparsed line {number} of {path}: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Missing(f"no {check} slack at {corner} in {path}")
    for direction in DIRECTIONS:
        for corner, check in CROSSING_CHECKS:
            if (direction, corner, check) not in crossings:
                raise Missing(f"no {check} crossing {direction} at {corner} in {path}")
    for core in CORES:
        for corner in CORNERS:
            for check in CHECKS:
                if (core, corner, check) not in gating:
                    raise Missing(f"no clock-gating {check} checks of {core} at {corner} in {path}")
    if resources is None:
        raise Missing(f"no run time and memory in {path}")
    return slack, crossings, resources, gating


def check_reports(reports, models):
    names = [f"{direction}.{corner}.{check}.rpt"
             for direction in DIRECTIONS for corner, check in CROSSING_CHECKS] + WHOLE_REPORTS
    if not models:
        names += [f"gating-{core}.{corner}.{check}.rpt"
                  for core in CORES for corner in CORNERS for check in CHECKS]
    for name in names:
        path = reports / name
        if not path.is_file():
            raise Missing(f"no report {path}")
        if not any(REPORT_SLACK.match(line) for line in path.read_text().splitlines()):
            raise Missing(f"no slack line in {path}")


def read_annotation(path):
    if not path.is_file():
        raise Missing(f"no annotation report {path}")
    counts = [int(m.group(1)) for line in path.read_text().splitlines()
              if (m := UNANNOTATED.match(line.strip()))]
    if len(counts) != 1:
        raise Missing(f"no count of unannotated drivers in {path}")
    return counts[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", default="build/pnr/tk_top", help="folder of the top timing")
    parser.add_argument("--models", action="store_true", help="the blocks were timing models")
    args = parser.parse_args()
    reports = Path(args.reports)
    name = "pnr tk_top from models" if args.models else "pnr tk_top"

    # Read the reports
    try:
        slack, crossings, resources, gating = read_figures(reports / "top_figures.rpt", args.models)
        unannotated = read_annotation(reports / "annotation.rpt")
        check_reports(reports, args.models)
    except (Missing, ValueError) as error:
        print(f"FAIL {name}: {error}")
        return 1

    # Print the figures
    source = "timing models of the routed blocks" if args.models else "the routed blocks"
    print(f"tk_top from {source} (clock 1667 ps)")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slack[corner, check]
            print(f"  {check:5} {corner}  WNS {min(worst, 0.0):9.1f} ps  TNS {total:11.1f} ps"
                  f"  (worst slack {worst:.1f} ps)")
    print(f"  drivers without parasitics  {unannotated}  (top-level nets, covered by the wire allowance)")
    print(f"  timer run time {resources[0]} s, peak memory {resources[1]:.2f} GB")
    if args.models:
        print("  clock-gating checks: inside the models, judged in the layout of each block")
    else:
        print("  clock-gating checks (core, corner, check, gates, worst slack ps, start -> end):")
        for core in CORES:
            for corner in CORNERS:
                for check in CHECKS:
                    gates, worst, start, end = gating[core, corner, check]
                    print(f"    {core} {corner} {check:5} {gates:4d} {worst:8.1f}"
                          f"  {start} -> {end}")
    print("  worst crossings (direction, corner, check, slack ps, start -> end):")
    for direction in DIRECTIONS:
        for corner, check in CROSSING_CHECKS:
            for value, start, end in crossings[direction, corner, check]:
                print(f"    {direction:13} {corner} {check:5} {value:8.1f}  {start} -> {end}")

    # Judge the timing
    misses = []
    for corner in CORNERS:
        for check in CHECKS:
            worst = slack[corner, check][0]
            if negative(worst):
                misses.append(f"{check} at {corner} misses by {-worst:.1f} ps")
    if not args.models:
        for core in CORES:
            for corner in CORNERS:
                for check in CHECKS:
                    gates, worst, start, end = gating[core, corner, check]
                    if negative(worst):
                        misses.append(f"clock-gating {check} of {core} at {corner} misses by"
                                      f" {-worst:.1f} ps ({start} -> {end})")
    if misses:
        print(f"FAIL {name}: " + ", ".join(misses))
        return 1

    # A model's clock-to-output delay is its latest path, so its hold slack is
    # only an upper bound: a miss is real, but a pass is not a hold sign-off.
    if args.models:
        print(f"PASS {name}: setup at WC and BC; hold at WC and BC not contradicted, but the"
              " models overstate hold slack, which rests on the blocks' port budgets")
        return 0
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
