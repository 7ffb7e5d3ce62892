"""Table of the power runs, with the checks on their annotation"""

import argparse
import re
import sys

# At least this share of the flip-flops of the netlist must take their activity
# from a register bit of the RTL. The rest of the nets get theirs from the
# cell functions, so a lower share would leave the estimate resting on guesses.
FLOP_SHARE_MIN = 0.98
NET_SHARE_MIN = 0.10

LINE = re.compile(r"POWER (\S+) (\S+) dynamic (\S+) leakage (\S+) total (\S+) annotated (\S+) "
                  r"flops (\d+)/(\d+) gates (\d+)/(\d+) inputs (\d+)/(\d+)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", help="power.txt of the power analysis")
    parser.add_argument("runs", nargs="+", help="SCENARIO:GATES of every run expected")
    args = parser.parse_args()

    found = {}
    missing = {}
    with open(args.results) as text:
        for line in text:
            match = LINE.match(line)
            if match:
                found[(match.group(1), match.group(2))] = match.groups()
            elif line.startswith("MISSING"):
                _, scenario, gates, name = line.split(maxsplit=3)
                missing.setdefault((scenario, gates), []).append(name.strip())

    problems = []
    rows = []
    for run in args.runs:
        scenario, gates = run.split(":")
        if (scenario, gates) not in found:
            problems.append(f"{scenario}, gates {gates}: no result")
            continue
        values = found[(scenario, gates)]
        dynamic, leakage, total, share = (float(v) for v in values[2:6])
        flops, flop_count, gate_hits, gate_count, input_hits, input_count = (
            int(v) for v in values[6:12])
        rows.append((scenario, gates, dynamic, leakage, total, share))
        label = f"{scenario}, gates {gates}"
        if flop_count == 0 or flops / flop_count < FLOP_SHARE_MIN:
            problems.append(f"{label}: {flops} of {flop_count} flip-flops annotated, "
                            f"below {FLOP_SHARE_MIN:.0%}")
        if gate_hits != gate_count:
            problems.append(f"{label}: {gate_hits} of {gate_count} clock gates annotated")
        if input_hits != input_count:
            problems.append(f"{label}: {input_hits} of {input_count} inputs annotated")
        if share < NET_SHARE_MIN:
            problems.append(f"{label}: {share:.1%} of the nets annotated, below "
                            f"{NET_SHARE_MIN:.0%}")
        for name in missing.get((scenario, gates), [])[:5]:
            print(f"     {label}: no activity for {name}")

    print(f"{'Scenario':<12} {'Gates':<8} {'Dynamic mW':>11} {'Leakage mW':>11} "
          f"{'Total mW':>10} {'Annotated':>10}")
    for scenario, gates, dynamic, leakage, total, share in rows:
        print(f"{scenario:<12} {gates:<8} {dynamic * 1e3:>11.3f} {leakage * 1e3:>11.4f} "
              f"{total * 1e3:>10.3f} {share:>10.1%}")
    for problem in problems:
        print(f"FAIL power {problem}")
    if problems:
        return 1
    print(f"PASS power: {len(rows)} runs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
