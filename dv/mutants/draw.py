#!/usr/bin/env python3
"""Draw one-line RTL faults and add them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control
lines and half from datapath lines, and each drawn line gets the first
operator of the fixed list that applies to it. A gate draw (--gate) takes
only the lines that compute a clock-gate enable, of either class. Existing
rows are kept, so a later draw only adds rows.
"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
NOTE = ("# Deliberate test bugs. Each row is a one-line fault that make mutants applies to a "
        "copy of the tree, never to the product, and runs against the named test.\n")
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"

# Fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
    # Gate connections, reached only by a gate draw
    (r"(\.enable\s*\()", r"\g<1>!"),
]

CONTROL = re.compile(r"valid|ready|state|count|busy|done|live|pin|flag|start|"
                     r"last|first|hold|flush|enable|_en\b|pending|full|empty")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|localparam|parameter|input|"
                  r"output|logic|typedef|function|endfunction|`|assert|cover|for\b)")
# Gate control: the gate enables of the core and its paths, the job's used paths, the
# attempt-pending flag and the gate test bit, plus the signals that tk_clock_gate instances take
# as enable, found in each file
GATE = re.compile(r"\b(core_gate_en|core_path_gate_en|core_path_used|sched_core_pending|"
                  r"regs_core_gate_test)\b")
GATE_ENABLE = re.compile(r"\.enable\s*\(\s*(\w+)")
# Reset branches are left alone, since a fault there only stops the reset
RESET = re.compile(r"rst_n")
# A non-blocking assignment: only its right-hand side is mutated
ASSIGN = re.compile(r"^(\s*(?:if\s*\(.*\)\s*)?[A-Za-z_][\w\[\]\.:+*' -]*?\s<=\s)(.*)$")


def unit_files(unit):
    folders = [ROOT / "rtl" / "core", ROOT / "rtl" / "units"]
    return sorted(p for f in folders for p in f.glob(f"{unit}*.sv"))


def gate_lines(lines):
    """Numbers of the lines that compute a gate enable, continuations included."""
    names = {m.group(1) for text in lines for m in GATE_ENABLE.finditer(text.split("//")[0])}
    # Follow an enable or flag that is a plain copy of another signal
    for text in lines:
        copy = re.match(r"\s*assign\s+(\w+)(?:\[[^=]*\])?\s*=\s*(\w+)\s*;", text)
        if copy and (copy.group(1) in names or GATE.search(copy.group(1))):
            names.add(copy.group(2))
    target = re.compile(r"^\s*(?:assign\s+)?(" + "|".join(sorted(names) or ["$^"]) + r")\b[^=]*?<?=[^=]")
    found, open_statement = set(), False
    for number, text in enumerate(lines, 1):
        body = text.split("//")[0]
        if open_statement or GATE.search(body) or target.match(body) or GATE_ENABLE.search(body):
            found.add(number)
            open_statement = ";" not in body and (open_statement or "=" in body)
    return found


def candidates(unit, gate=False):
    rows = []
    for path in unit_files(unit):
        lines = path.read_text().splitlines()
        wanted = gate_lines(lines) if gate else None
        for number, text in enumerate(lines, 1):
            body = text.split("//")[0]
            if gate and number not in wanted:
                continue
            # A gate draw takes continuation lines and gate connections too, but only a line whose
            # text is unique in its file, so the runner can follow it when the file changes
            if gate and sum(line.strip() == text.strip() for line in lines) > 1:
                continue
            if not body.strip() or SKIP.match(text) or RESET.search(body) or "<=" not in body and "=" not in body \
                    and "if" not in body and not gate:
                continue
            match = ASSIGN.match(body)
            head, tail = (match.group(1), match.group(2)) if match else ("", body)
            for pattern, replacement in OPERATORS:
                if re.search(pattern, tail):
                    new = head + re.sub(pattern, replacement, tail, count=1)
                    if new != body:
                        kind = "control" if CONTROL.search(body) else "data"
                        rows.append((kind, path.relative_to(ROOT).as_posix(), number,
                                     text, new + text[len(body):]))
                    break
    return rows


def shuffle(items, seed):
    # Draw with shuf and a fixed random source so the draw can be repeated
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=lines,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True,
                        help="unit prefix, its test and its number of rows, as UNIT=TEST:COUNT")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gate", action="store_true",
                        help="draw only from the lines that compute a clock-gate enable")
    args = parser.parse_args()

    rows = TABLE.read_text().splitlines(keepends=True) if TABLE.exists() else [NOTE, HEADER]
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in rows[2:]}
    next_id = max((int(r.split("\t")[0][1:]) for r in rows[2:]), default=0) + 1

    for spec in args.unit:
        unit, rest = spec.split("=")
        test, count = rest.split(":")
        count = int(count)
        pool = [c for c in candidates(unit, args.gate) if (c[1], str(c[2])) not in taken]
        drawn = []
        if args.gate:
            # Draw gate lines from both classes, since almost all of them are control
            drawn = shuffle(pool, args.seed)[:count]
        else:
            for kind in ("control", "data"):
                want = (count + (kind == "control")) // 2
                drawn += shuffle([c for c in pool if c[0] == kind], args.seed)[:want]
        if len(drawn) < count:
            print(f"{unit}: only {len(drawn)} lines could be drawn", file=sys.stderr)
        for kind, path, number, old, new in drawn:
            rows.append(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t"
                        f"{old.strip()}\t{new.strip()}\t{test}\n")
            print(f"drew M{next_id:02d} {path}:{number} ({kind})")
            next_id += 1

    TABLE.write_text("".join(rows))


if __name__ == "__main__":
    main()
