#!/usr/bin/env python3
"""Layout figures of one block, judged against the pass criteria."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

STAGES = [
    "1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
    "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
    "5_3_fillcell", "6_1_fill", "6_report", "6_1_merge",
]
CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]
ELAPSED = re.compile(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec\.")
SLACK = re.compile(r"^slack (\w+) (setup|hold) worst (-?[0-9.]+) total (-?[0-9.]+)$")
PATH = re.compile(r"^path (\w+) (setup|hold) (-?[0-9.]+) (\S+) (\S+)$")
UNROUTED = re.compile(r"^unrouted_nets ([0-9]+)$")
DRC_FINAL = re.compile(r"^drc_final ([0-9]+)$")
INSERTION = re.compile(r"^insertion (\w+) early (-?[0-9.]+) late (-?[0-9.]+)$")
GATING = re.compile(r"^gating (\w+) (setup|hold) gates ([0-9]+) worst (?:none|(-?[0-9.]+) (\S+) (\S+))$")


class Missing(Exception):
    pass


def negative(slack):
    """True for a slack below zero, also for a small one printed as -0.0."""
    return math.copysign(1.0, slack) < 0


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def read_elapsed(logs):
    times = {}
    for stage in STAGES:
        log = logs / f"{stage}.log"
        if not log.is_file():
            raise Missing(f"no log {log}")
        found = [ELAPSED.match(line) for line in log.read_text(errors="replace").splitlines()]
        found = [m for m in found if m]
        if not found:
            raise Missing(f"no elapsed time in {log}")
        times[stage] = sum(seconds(m.group(1)) for m in found)
    return times


def read_metric(path, key):
    if not path.is_file():
        raise Missing(f"no metrics {path}")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise Missing(f"no '{key}' in {path}")
    return metrics[key]


def read_figures(path):
    if not path.is_file():
        raise Missing(f"no figures {path}")
    slack, paths, unrouted, drc_final, insertion, gating = {}, [], None, None, {}, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if m := SLACK.match(line):
            slack[m.group(1), m.group(2)] = (float(m.group(3)), float(m.group(4)))
        elif m := PATH.match(line):
            paths.append((m.group(1), m.group(2), float(m.group(3)), m.group(4), m.group(5)))
        elif m := UNROUTED.match(line):
            unrouted = int(m.group(1))
        elif m := DRC_FINAL.match(line):
            drc_final = int(m.group(1))
        elif m := INSERTION.match(line):
            insertion[m.group(1)] = (float(m.group(2)), float(m.group(3)))
        elif m := GATING.match(line):
            gates = int(m.group(3))
            if (gates == 0) != (m.group(4) is None):
                raise Missing(f"line {number} of {path} gives no check for {gates} gates: {line!r}")
            worst = None if m.group(4) is None else (float(m.group(4)), m.group(5), m.group(6))
            gating[m.group(1), m.group(2)] = (gates, worst)
        else:
            raise Missing(f"unparsed line {number} of {path}: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Missing(f"no {check} slack at {corner} in {path}")
        if corner not in insertion:
            raise Missing(f"no clock insertion delay at {corner} in {path}")
        for check in CHECKS:
            if (corner, check) not in gating:
                raise Missing(f"no clock-gating {check} checks at {corner} in {path}")
    if unrouted is None:
        raise Missing(f"no unrouted net count in {path}")
    if drc_final is None:
        raise Missing(f"no design rule count of the final layout in {path}")
    return slack, paths, unrouted, drc_final, insertion, gating


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("block")
    parser.add_argument("--work", default="build/pnr", help="folder of the layout runs")
    parser.add_argument("--gates", action="store_true", help="the block must hold clock gates")
    args = parser.parse_args()

    block = args.block
    work = Path(args.work) / block
    logs = work / "logs" / "asap7" / block / "base"
    reports = work / "reports" / "asap7" / block / "base"

    # Read the reports
    try:
        times = read_elapsed(logs)
        finish = logs / "6_report.json"
        area = read_metric(finish, "finish__design__instance__area")
        utilization = read_metric(finish, "finish__design__instance__utilization")
        cells = read_metric(finish, "finish__design__instance__count__stdcell")
        macros = read_metric(finish, "finish__design__instance__count__macros")
        die = read_metric(finish, "finish__design__die__area")
        drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
        slack, paths, unrouted, drc_final, insertion, gating = read_figures(reports / "6_figures.rpt")
        if args.gates and not gating["WC", "setup"][0]:
            raise Missing(f"no clock gate in {block}, which must hold them")
    except (Missing, ValueError) as error:
        print(f"FAIL pnr {block}: {error}")
        return 1

    # Print the figures
    print(f"{block} (clock 1667 ps)")
    print(f"  die area           {die:12.1f} um2")
    print(f"  cell area          {area:12.1f} um2  (macros included)")
    print(f"  utilization        {100 * utilization:12.1f} %")
    print(f"  standard cells     {cells:12d}  (taps included, fillers not)")
    print(f"  macros             {macros:12d}")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slack[corner, check]
            print(f"  {check:5} {corner}  WNS {min(worst, 0.0):9.1f} ps  TNS {total:11.1f} ps"
                  f"  (worst slack {worst:.1f} ps)")
    print(f"  clock gates        {gating['WC', 'setup'][0]:12d}")
    for corner in CORNERS:
        for check in CHECKS:
            worst = gating[corner, check][1]
            if worst:
                print(f"  gating {check:5} {corner}  worst slack {worst[0]:9.1f} ps  {worst[1]} -> {worst[2]}")
    for corner in CORNERS:
        early, late = insertion[corner]
        print(f"  clock insertion {corner}  {early:7.1f} to {late:7.1f} ps")
    print(f"  unrouted nets      {unrouted:12d}")
    print(f"  router DRC         {drc:12d}  (route step)")
    print(f"  router DRC         {drc_final:12d}  (final layout)")
    print(f"  run time           {sum(times.values()) / 60:12.1f} min")
    for stage, elapsed in times.items():
        print(f"    {stage:22} {elapsed:8.0f} s")

    # Judge the layout
    misses = []
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if drc:
        misses.append(f"{drc} router DRC violations")
    if drc_final:
        misses.append(f"{drc_final} router DRC violations in the final layout")
    for corner in CORNERS:
        for check in CHECKS:
            worst = slack[corner, check][0]
            if negative(worst):
                misses.append(f"{check} at {corner} misses by {-worst:.1f} ps")
    for corner in CORNERS:
        for check in CHECKS:
            worst = gating[corner, check][1]
            if worst and negative(worst[0]):
                misses.append(f"clock-gating {check} at {corner} misses by {-worst[0]:.1f} ps"
                              f" ({worst[1]} -> {worst[2]})")
    if paths:
        print("  failing paths (corner, check, slack ps, start -> end):")
        for corner, check, value, start, end in paths:
            print(f"    {corner} {check:5} {value:8.1f}  {start} -> {end}")
    if misses:
        print(f"FAIL pnr {block}: " + ", ".join(misses))
        return 1
    print(f"PASS pnr {block}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
