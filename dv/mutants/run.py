#!/usr/bin/env python3
"""Run the mutants of the enabled units, each on its own copy of the tree.

A mutant is killed when its test reports a failure in its results file,
which includes the testbench's cycle watchdog. A mutant that does not build
or leaves no results is not killed and fails the run, as does a survivor
that is not waived.
"""

import argparse
import concurrent.futures as cf
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
WORK = pathlib.Path(os.environ.get("TK_MUTANT_BUILD", ROOT / "build" / "mutants")).resolve()
COPIED = ["rtl", "dv", "tools", "Makefile"]

# Judge a run as the test runner does, simulator log included
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


def read_rows():
    lines = [line for line in (HERE / "mutants.tsv").read_text().splitlines()
             if not line.startswith("#")]
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_list(name):
    path = HERE / name
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


# Run times of the tests that the test runner has no figure for, in seconds on a loaded CI
# machine. Each is the run time on a quiet machine scaled as that of the core testbench.
EXTRA_SECONDS = {"core_gating": 400, "sched": 1200}


def estimate(rows, jobs):
    """Wall time of the simulated rows on jobs workers, each row taking its test's full time."""
    unknown = sorted({r["test"] for r in rows} - set(run_tests.LAST_SECONDS) - set(EXTRA_SECONDS))
    times = sorted((run_tests.LAST_SECONDS.get(r["test"], EXTRA_SECONDS.get(r["test"], 900))
                    for r in rows), reverse=True)
    workers = [0.0] * max(jobs, 1)
    for seconds in times:
        workers[workers.index(min(workers))] += seconds
    return max(workers), unknown


def run_one(row, python):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPIED:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item,
                            ignore=shutil.ignore_patterns("__pycache__", "mutants.tsv"))
        else:
            shutil.copy2(source, copy / item)

    # Apply the fault
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Follow a line that edits above it have moved, if it is still unique
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return row, "stale", "the table's line is no longer in the source"
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    (copy / "dv" / "known_issues.txt").write_text("")

    # Run its test
    # The copy's runner must write to the copy's own build folder, where the
    # results are read below, whatever folder the caller gave the test runner.
    env = dict(os.environ, PYTHON=python)
    env.pop("TK_TEST_BUILD", None)
    log = copy / "mutant.log"
    with log.open("w") as handle:
        subprocess.run([python, "dv/run_tests.py", "-j", "1", "--entry", row["test"]],
                       cwd=copy, env=env, stdout=handle, stderr=subprocess.STDOUT)
    folder = copy / "build" / "tests" / row["test"]
    job = run_tests.Job(row["test"], "cocotb", [], 0, folder / "results.xml")
    job.folder = folder
    run_tests.parse_junit(job)
    if job.error is not None:
        return row, "no-result", f"{job.error}, see {run_tests.shown(log)}"
    run_tests.check_sim_log(job)
    failed = sum(status == "fail" for _, status, _ in job.cases)
    if failed or job.error is not None:
        return row, "killed", f"{failed} failing case(s)" + (f", {job.error}" if job.error else "")
    return row, "survived", "every case passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--all", action="store_true", help="ignore enabled.txt")
    parser.add_argument("--id", action="append", help="run only these rows")
    parser.add_argument("--estimate", action="store_true",
                        help="print the expected wall time of the run and stop")
    args = parser.parse_args()
    python = os.environ.get("PYTHON", sys.executable)

    enabled = read_list("enabled.txt")
    waived = read_list("waivers.txt")
    equivalent = read_list("equivalent.txt")
    rows = [r for r in read_rows() if args.all or r["unit"] in enabled]
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    if not rows:
        print("mutants: no enabled unit has rows in the table")
        return 1
    print(f"mutants: running {len(rows)} of the table on units {sorted(enabled)}")

    # Rows proved equivalent by make mutant-proofs are not simulated
    for row in [r for r in rows if r["id"] in equivalent]:
        print(f"PASS {row['id']} {row['file']}:{row['line']} equivalent "
              f"({equivalent[row['id']]})", flush=True)
    # Start the mutants of the longest tests first
    simulated = run_tests.longest_first([r for r in rows if r["id"] not in equivalent],
                                        lambda r: r["test"])
    seconds, unknown = estimate(simulated, args.jobs)
    print(f"mutants: {len(simulated)} to simulate, about {seconds / 60:.0f} min on {args.jobs} jobs "
          f"if every test runs to its end" + (f" (taken as 900 s: {', '.join(unknown)})" if unknown else ""),
          flush=True)
    if args.estimate:
        return 0

    def timed(row):
        start = time.monotonic()
        return *run_one(row, python), time.monotonic() - start

    bad = 0
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for future in cf.as_completed([pool.submit(timed, r) for r in simulated]):
            row, verdict, detail, seconds = future.result()
            if verdict == "survived" and row["id"] in waived:
                verdict = "waived"
            ok = verdict in ("killed", "waived")
            bad += not ok
            print(f"{'PASS' if ok else 'FAIL'} {row['id']} {row['file']}:{row['line']} "
                  f"{verdict} ({detail}, {seconds:.0f} s)", flush=True)
    print(f"mutants: {len(rows) - bad} killed, proved equivalent or waived, {bad} not killed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
