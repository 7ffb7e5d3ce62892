#!/usr/bin/env python3
"""Mutated sources for an equivalence proof."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
OUT = pathlib.Path("build") / "formal" / "mutants"
SUFFIX = "_mutant"


def read_row(ident):
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    keys = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(keys, line.split("\t")))
        if row.get("id") == ident:
            return row
    return None


def find_source(name):
    found = sorted((ROOT / "rtl").rglob(name))
    return found[0] if len(found) == 1 else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("proof", type=pathlib.Path, help="formal/mutants/<id>.sby or .eqy")
    args = parser.parse_args()

    ident = args.proof.stem
    row = read_row(ident)
    if row is None:
        print(f"FAIL apply {ident}: no such row in {TABLE.relative_to(ROOT)}")
        return 1
    outdir = ROOT / OUT / ident
    wanted = set(re.findall(re.escape(f"{OUT.as_posix()}/{ident}/") + r"(\w+)" + SUFFIX + r"\.sv",
                            args.proof.read_text()))
    source = ROOT / row["file"]
    if source.stem not in wanted:
        print(f"FAIL apply {ident}: {args.proof} does not read "
              f"{OUT / ident / (source.stem + SUFFIX + '.sv')}")
        return 1

    # Apply the fault as the mutant runner does
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Follow a line that edits above it have moved, if it is still unique
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            print(f"FAIL apply {ident}: {row['file']}:{row['line']} no longer holds the table's line")
            return 1
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    texts = {source.stem: "".join(lines)}

    # Copy the parents unchanged
    for name in sorted(wanted - {source.stem}):
        parent = find_source(name + ".sv")
        if parent is None:
            print(f"FAIL apply {ident}: {name}.sv is not exactly one file under rtl/")
            return 1
        texts[name] = parent.read_text()

    # Rename the copied modules and their instances
    declared = set()
    for text in texts.values():
        declared.update(re.findall(r"^\s*module\s+(\w+)", text, flags=re.MULTILINE))
    pattern = re.compile(r"\b(" + "|".join(sorted(declared)) + r")\b")
    texts = {name: pattern.sub(lambda m: m.group(1) + SUFFIX, text) for name, text in texts.items()}

    # Write the copies
    outdir.mkdir(parents=True, exist_ok=True)
    for name, text in texts.items():
        (outdir / (name + SUFFIX + ".sv")).write_text(text)
    print(f"apply {ident}: {row['file']}:{number + 1} mutated, "
          f"{', '.join(sorted(m + SUFFIX for m in declared))} written to {OUT / ident}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
