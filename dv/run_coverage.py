#!/usr/bin/env python3
"""Line and branch coverage on Verilator"""

import argparse
import concurrent.futures as cf
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict

import run_tests

ROOT = run_tests.ROOT
OUT = pathlib.Path(os.environ.get("TK_COVERAGE_BUILD", ROOT / "build" / "coverage")).resolve()
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
COVER_POINTS = ROOT / "dv" / "cover_points.txt"
UNREACHED = ROOT / "dv" / "coverage_unreached.txt"
SCRIPT = "dv/sim_verilator.sh"
TARGET = 90.0
BUILD_TIMEOUT = 3600
GROUPS = ("rtl/core", "rtl/units", "rtl/common")
ENTRY = "coverage"
CRITICAL_TOP = "tk_top"
# Files of a unit's submodules, counted with the unit
UNIT_FILES = (("rtl/core/", "tk_core"), ("rtl/units/tk_fset", "tk_fset"),
              ("rtl/units/tk_out", "tk_out"), ("rtl/units/tk_regs", "tk_regs"),
              ("rtl/units/tk_sched", "tk_sched"))


class ReportError(Exception):
    pass


class Run:
    def __init__(self, entry, model):
        self.entry, self.model = entry, model
        self.name = entry["name"]
        self.folder = OUT / "runs" / self.name
        self.job = run_tests.Job(self.name, "cocotb", [], int(entry.get("timeout", 600)),
                                 self.folder / "results.xml")
        self.job.folder = self.folder

    @property
    def coverage(self):
        return self.folder / "coverage.dat"


class Model:
    def __init__(self, folder, entry):
        self.folder, self.entry = folder, entry
        self.error = None
        self.seconds = 0.0


def model_key(entry):
    lists = entry["filelist"] if isinstance(entry["filelist"], list) else [entry["filelist"]]
    return (entry["toplevel"], tuple(lists),
            tuple(sorted((entry.get("defines") or {}).items())),
            tuple(sorted((entry.get("parameters") or {}).items())))


def script_args(entry, model_folder, build_folder):
    args = ["bash", SCRIPT, "-b", str(build_folder), "-t", entry["toplevel"],
            "-M", str(model_folder)]
    lists = entry["filelist"] if isinstance(entry["filelist"], list) else [entry["filelist"]]
    for f in lists:
        args += ["-f", f]
    for k, v in (entry.get("defines") or {}).items():
        args += ["-D", k if v is None else f"{k}={v}"]
    for k, v in (entry.get("parameters") or {}).items():
        args += ["-G", f"{k}={v}"]
    return args


def run_logged(cmd, log, timeout):
    """Run cmd into log in its own process group; the exit code, or None on time-out."""
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def background(entry):
    """Nice prefix for the work of a model off the critical path."""
    # tk_top takes the longest build and has the most entries, so its build and runs
    # decide the wall-clock time; every other model builds and runs on the idle cores.
    return [] if entry["toplevel"] == CRITICAL_TOP else ["nice", "-n", "10"]


def build_model(model, jobs):
    model.folder.mkdir(parents=True, exist_ok=True)
    cmd = background(model.entry) + script_args(model.entry, model.folder, model.folder) \
        + ["-B", "-j", str(jobs)]
    start = time.monotonic()
    rc = run_logged(cmd, model.folder / "run.log", BUILD_TIMEOUT)
    model.seconds = time.monotonic() - start
    if rc is None:
        model.error = f"build timed out after {BUILD_TIMEOUT} s"
    elif rc != 0:
        model.error = f"build failed, see {run_tests.shown(model.folder / 'build.log')}"
    return model


def simulator_errors(sim_log):
    """Lines of the model's own errors, warnings and failed assertions."""
    found = []
    with open(sim_log, errors="replace") as handle:
        for line in handle:
            if line.startswith(("%Error", "%Warning")) or "Assertion failed" in line:
                found.append(line.strip()[:160])
    return found


def run_entry(run):
    job, entry = run.job, run.entry
    shutil.rmtree(run.folder, ignore_errors=True)
    run.folder.mkdir(parents=True)
    cmd = background(entry) + script_args(entry, run.model.folder, run.folder) \
        + ["-m", entry["module"], "-R"]
    if entry.get("seed") is not None:
        cmd += ["-s", str(entry["seed"])]
    if entry.get("random_state") is not None:
        cmd += ["-r", str(entry["random_state"])]
    start = time.monotonic()
    rc = run_logged(cmd, run.folder / "run.log", job.timeout)
    job.seconds = time.monotonic() - start
    if rc is None:
        job.error = f"timed out after {job.timeout} s"
        return run
    run_tests.parse_junit(job)
    sim_log = run.folder / "sim.log"
    if job.error is None:
        if not sim_log.is_file():
            job.error = "no sim.log"
        elif errors := simulator_errors(sim_log):
            job.error = f"simulator error: {errors[0]}"
    if job.error is None and rc != 0:
        job.error = f"exit code {rc}"
    if not run.coverage.is_file():
        job.error = job.error or "no coverage.dat"
    return run


# Coverage data

def parse_points(path):
    """Coverage points of a .dat file as dicts of their keys plus 'count'."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            m = pattern.match(line.rstrip("\n"))
            if not m:
                continue
            fields = {}
            for item in m.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(m.group(2))
            points.append(fields)
    if not points:
        raise ReportError(f"{run_tests.shown(path)} holds no coverage point")
    return points


def span_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def load_exclusions():
    """[(file pattern, function or None, reason)] from dv/coverage_exclusions.txt."""
    if not EXCLUSIONS.is_file():
        raise ReportError(f"no {EXCLUSIONS.relative_to(ROOT)}")
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise ReportError(f"{EXCLUSIONS.relative_to(ROOT)}:{number}: '{text}' has no reason")
        target, _, function = parts[0].partition("@")
        rules.append((target, function or None, parts[1], number))
    return rules


def load_cover_points():
    """{label: what a hit shows} from dv/cover_points.txt, in file order."""
    if not COVER_POINTS.is_file():
        raise ReportError(f"no {COVER_POINTS.relative_to(ROOT)}")
    points = {}
    for number, line in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        where = f"{COVER_POINTS.relative_to(ROOT)}:{number}"
        if len(parts) < 2:
            raise ReportError(f"{where}: '{text}' says not what it shows")
        if parts[0] in points:
            raise ReportError(f"{where}: {parts[0]} is listed twice")
        points[parts[0]] = parts[1]
    if not points:
        raise ReportError(f"{COVER_POINTS.relative_to(ROOT)} lists no cover point")
    return points


def load_unreached():
    """{miss as missed.txt names it: (reason, line number)} from dv/coverage_unreached.txt."""
    name = UNREACHED.relative_to(ROOT)
    if not UNREACHED.is_file():
        raise ReportError(f"no {name}")
    pattern = re.compile(r"^(\S+?):(\d+)(?::(\d+))?$")
    entries = {}
    for number, line in enumerate(UNREACHED.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{name}:{number}"
        parts = text.split(None, 2)
        m = pattern.match(parts[0])
        if not m:
            raise ReportError(f"{where}: '{parts[0]}' is not FILE:LINE or FILE:LINE:COLUMN")
        if len(parts) < 3:
            raise ReportError(f"{where}: '{text}' has no kind or no reason")
        source, column, kind = m.group(1), m.group(3), parts[1]
        if (column is None) != (kind == "line"):
            raise ReportError(f"{where}: a line takes FILE:LINE and a branch FILE:LINE:COLUMN")
        if not (ROOT / source).is_file():
            raise ReportError(f"{where}: '{source}' names no file")
        key = f"{parts[0]} {kind}"
        if key in entries:
            raise ReportError(f"{where}: {key} is listed twice")
        entries[key] = (parts[2], number)
    return entries


def check_unreached(files, missed, unreached, complete):
    """Listed misses that the data shows hit, or that it does not hold; (problems, unjudged)."""
    missed = set(missed)
    problems, unjudged = [], []
    for key, (reason, number) in unreached.items():
        if key in missed:
            continue
        where = f"{UNREACHED.name}:{number}"
        target, kind = key.rsplit(" ", 1)
        name, line, *column = target.split(":")
        if name not in files:
            if complete:
                problems.append(f"{where}: {key} is not in the coverage data")
            else:
                unjudged.append(key)
            continue
        lines, branches = files[name]
        if kind == "line":
            count = lines.get(int(line))
        else:
            count = branches.get((int(line), int(column[0]), kind))
        if count is None:
            problems.append(f"{where}: {key} is not in the coverage data")
        else:
            problems.append(f"{where}: {key} is hit {count} times, so its reason is wrong")
    return problems, unjudged


def function_lines(path, name):
    """Lines from 'function ... name(' to its endfunction, or None."""
    lines = path.read_text().splitlines()
    start = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    for index, text in enumerate(lines):
        if start.search(text):
            for end in range(index, len(lines)):
                if re.match(r"^\s*endfunction\b", lines[end]):
                    return set(range(index + 1, end + 2))
    return None


def apply_exclusions(files, rules):
    """Drop excluded files and functions; return each rule with what it removed."""
    used = []
    for target, function, reason, number in rules:
        label = f"{target}@{function}" if function else target
        where = f"{EXCLUSIONS.relative_to(ROOT)}:{number}"
        sources = [str(p.relative_to(ROOT)) for p in sorted(ROOT.glob(target)) if p.is_file()]
        if not sources:
            raise ReportError(f"{where}: '{target}' names no file")
        hits = []
        for name in sources:
            span = None
            if function:
                span = function_lines(ROOT / name, function)
                if span is None:
                    raise ReportError(f"{where}: no function {function} in {name}")
            if name not in files:
                continue
            if span is None:
                del files[name]
            else:
                lines, branches = files[name]
                for line in span & lines.keys():
                    del lines[line]
                for key in [k for k in branches if k[0] in span]:
                    del branches[key]
            hits.append(name)
        used.append((label, reason, hits))
    return used


def source_figures(points):
    """{file: ({line: count}, {(line, column, kind): count})} over every test and instance,
    and {cover label: count}."""
    files = defaultdict(lambda: (defaultdict(int), defaultdict(int)))
    covers = defaultdict(int)
    for p in points:
        name, kind = p.get("f", ""), p.get("t", "")
        if kind == "user" or p.get("page", "").startswith("v_user"):
            # Count a cover property over every instance of its checker
            covers[p.get("o", "")] += p["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        lines, branches = files[name]
        for line in span_lines(p.get("S", "")):
            lines[line] = max(lines[line], p["count"])
        if kind == "branch":
            key = (int(p["l"]), int(p.get("n", 0)), p.get("o", ""))
            branches[key] += p["count"]
    return files, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{percent(hit, total):5.1f}% ({hit}/{total})" if total else "    -"


def unit_of(name):
    for prefix, unit in UNIT_FILES:
        if name.startswith(prefix):
            return unit
    return pathlib.Path(name).stem


def table(label, rows, width):
    """Lines of a figures table, one per row of (name, line hits, lines, branch hits, branches)."""
    out = [f"{label:{width}s}{'lines':>22s}{'branches':>22s}"]
    for name, lh, lt, bh, bt in rows:
        out.append(f"{name:{width}s}{figure(lh, lt):>22s}{figure(bh, bt):>22s}")
    return out


def report(points, rules, listed, unreached, complete):
    """Tables, the lines and branches not hit, and the results of the targets, cover points
    and reasons for misses."""
    files, covers = source_figures(points)
    used = apply_exclusions(files, rules)
    rows = []
    for name in sorted(files):
        lines, branches = files[name]
        rows.append((name, sum(c > 0 for c in lines.values()), len(lines),
                     sum(c > 0 for c in branches.values()), len(branches)))
    if not rows:
        raise ReportError("no RTL file is left in the coverage data after the exclusions")
    stray = [r[0] for r in rows if not r[0].startswith(GROUPS)]
    if stray:
        raise ReportError(f"coverage of files outside {', '.join(GROUPS)} and not excluded: "
                          f"{', '.join(stray)}")
    # Judge the cover properties of other checkers too, under their own labels
    listed = dict(listed)
    for label in sorted(set(covers) - set(listed)):
        listed[label] = f"cover property of another checker, not in {COVER_POINTS.name}"

    # Sum the files of each unit
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, *figures in rows:
        units[unit_of(name)] = [a + b for a, b in zip(units[unit_of(name)], figures)]
    totals = [sum(r[i] for r in rows) for i in range(1, 5)]
    if not totals[1] or not totals[3]:
        raise ReportError("the RTL left after the exclusions has no line or no branch")
    width = max(len(r[0]) for r in rows) + 2
    out = table("unit", [(u, *f) for u, f in sorted(units.items())], width)
    out.append(f"{'total':{width}s}{figure(totals[0], totals[1]):>22s}"
               f"{figure(totals[2], totals[3]):>22s}")
    out.append("")
    out += table("file", rows, width)

    # Judge the targets and the cover points
    results = []
    for kind, hit, total in (("lines", totals[0], totals[1]),
                             ("branches", totals[2], totals[3])):
        value = percent(hit, total)
        text = f"{value:.1f}% of {kind} ({hit}/{total}) against {TARGET:.0f}%"
        results.append((kind, "pass" if value >= TARGET else "fail", text))
    for label, what in listed.items():
        if label not in covers:
            results.append((label, "fail", f"not in the coverage data ({what})"))
        elif covers[label] == 0:
            results.append((label, "fail", f"not hit ({what})"))
        else:
            results.append((label, "pass", f"hit {covers[label]} times"))
    out.append("")
    out.append(f"cover points: {sum(covers.get(k, 0) > 0 for k in listed)} of {len(listed)} hit")
    for label, what in listed.items():
        state = "hit" if covers.get(label, 0) else "MISSED"
        out.append(f"  {state:6s} {label:32s} {covers.get(label, 0):>8d}  {what}")

    out.append("")
    out.append("excluded:")
    for target, reason, hits in used:
        out.append(f"  {target}: {reason}")

    missed = []
    for name in sorted(files):
        lines, branches = files[name]
        for line in sorted(k for k, c in lines.items() if c == 0):
            missed.append(f"{name}:{line} line")
        for (line, column, kind) in sorted(k for k, c in branches.items() if c == 0):
            missed.append(f"{name}:{line}:{column} {kind}")

    # Give each miss its reason, and flag a reason whose miss is gone
    explained = [m for m in missed if m in unreached]
    out.append("")
    out.append(f"missed: {len(missed)}, of which {len(explained)} have a reason in "
               f"{UNREACHED.name}")
    for key in missed:
        out.append(f"  {key}: {unreached[key][0] if key in unreached else 'NO REASON'}")
    problems, unjudged = check_unreached(files, missed, unreached, complete)
    if unjudged:
        out.append(f"listed misses not judged, because this run did not cover their files: "
                   f"{len(unjudged)}")
    for problem in problems:
        out.append(f"  STALE  {problem}")
    if problems:
        results.append(("unreached_list", "fail",
                        f"{len(problems)} stale entries, first: {problems[0]}"))
    else:
        results.append(("unreached_list", "pass",
                        f"{len(unreached) - len(unjudged)} listed misses still missed"))
    notes = [f"{m}  {unreached[m][0]}" if m in unreached else m for m in missed]
    return out, notes, results


def build_and_run(models, runs, jobs, build_jobs):
    # Build two models at a time, tk_top first, and run each entry once its model is built
    # The small models take a minute and tk_top several, so it must not start last.
    order = sorted(models.values(), key=lambda m: m.entry["toplevel"] != CRITICAL_TOP)
    print(f"building {len(models)} models for {len(runs)} entries, running on {jobs} jobs",
          flush=True)
    lock = threading.Lock()
    done = 0

    def finished(run):
        nonlocal done
        with lock:
            done += 1
            passed = sum(s == "pass" for _, s, _ in run.job.cases)
            failed = sum(s == "fail" for _, s, _ in run.job.cases)
            state = "FAIL" if (run.job.error or failed) else "ok"
            extra = f"; {run.job.error}" if run.job.error else ""
            print(f"[{done}/{len(runs)}] {state:4s} {run.name}: {passed} passed, "
                  f"{failed} failed{extra} ({run.job.seconds:.1f} s)", flush=True)

    with cf.ThreadPoolExecutor(max_workers=jobs) as run_pool, \
            cf.ThreadPoolExecutor(max_workers=min(len(models), 2)) as build_pool:
        pending = []
        builds = [build_pool.submit(build_model, m, build_jobs) for m in order]
        for model in (fut.result() for fut in cf.as_completed(builds)):
            with lock:
                state = f"FAIL {model.error}" if model.error else "ok"
                print(f"  model {model.folder.name}: {state} ({model.seconds:.0f} s)", flush=True)
            for run in run_tests.longest_first([r for r in runs if r.model is model],
                                               lambda r: r.name):
                if model.error:
                    run.job.error = f"model {model.folder.name}: {model.error}"
                    finished(run)
                else:
                    pending.append(run_pool.submit(run_entry, run))
                    pending[-1].add_done_callback(lambda fut: finished(fut.result()))
        cf.wait(pending)


def verilator_coverage(*args):
    tool = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    proc = subprocess.run([tool, *args], cwd=ROOT, capture_output=True, text=True)
    if proc.returncode != 0:
        raise ReportError(f"{tool} {args[0]} failed: {(proc.stderr or proc.stdout).strip()[:300]}")
    return proc.stdout


def main(argv=None):
    ap = argparse.ArgumentParser(description="Line and branch coverage on Verilator.")
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    ap.add_argument("--build-jobs", type=int, default=None,
                    help="compile jobs of each model build (default: -j)")
    ap.add_argument("--tests", default=os.environ.get("COV_TESTS", ""),
                    help="manifest entries to run, separated by spaces or commas "
                         "(default: $COV_TESTS, else all)")
    ap.add_argument("--python", default=os.environ.get("PYTHON") or sys.executable)
    ap.add_argument("--report-only", action="store_true",
                    help="merge and report the coverage of the last run again")
    args = ap.parse_args(argv)
    jobs = max(1, args.jobs)
    python = args.python
    if os.sep in python and not os.path.isabs(python):
        python = str(ROOT / python)
    os.environ["PYTHON"] = python
    start = time.monotonic()

    try:
        entries = run_tests.load_manifest()
        known = run_tests.load_known()
        rules = load_exclusions()
        unreached = load_unreached()
    except Exception as exc:
        print(f"ERROR: {exc}")
        print("0 passed, 1 failed, 0 known")
        return 1
    wanted = [n for n in re.split(r"[\s,]+", args.tests) if n]
    if wanted:
        unknown = sorted(set(wanted) - {e["name"] for e in entries})
        if unknown:
            print(f"ERROR: COV_TESTS names no manifest entry: {', '.join(unknown)}")
            print("0 passed, 1 failed, 0 known")
            return 1
        entries = [e for e in entries if e["name"] in wanted]

    # Leave out the entries that give a reason, and report each as skipped
    left_out = [e for e in entries if e.get("coverage")]
    entries = [e for e in entries if not e.get("coverage")]
    for e in left_out:
        print(f"not run under coverage: {e['name']} ({e['coverage']})")
    if not entries:
        print("ERROR: no cocotb entry to run")
        print("0 passed, 1 failed, 0 known")
        return 1
    refused = [e["name"] for e in entries if e.get("sim_args")]
    if refused:
        print(f"ERROR: simulator arguments of {', '.join(refused)} are for the other simulator")
        print("0 passed, 1 failed, 0 known")
        return 1

    # Group the entries by toplevel, file lists, defines and parameters
    models, runs = {}, []
    for e in entries:
        key = model_key(e)
        if key not in models:
            models[key] = Model(OUT / "models" / f"{e['toplevel']}-{len(models)}", e)
        runs.append(Run(e, models[key]))
    if args.report_only:
        for r in runs:
            run_tests.parse_junit(r.job)
            sim_log = r.folder / "sim.log"
            if r.job.error is None and (not sim_log.is_file() or simulator_errors(sim_log)):
                r.job.error = "no sim.log, or errors in it"
    else:
        shutil.rmtree(OUT, ignore_errors=True)
        OUT.mkdir(parents=True)
        build_and_run(models, runs, jobs, max(1, args.build_jobs or jobs))
    # Merge and report
    results = [(r.name, r.job, r.folder / "run.log") for r in runs]
    for e in left_out:
        job = run_tests.Job(e["name"], "cocotb", [], 0, None)
        job.cases = [("<run>", "skip", f"not run under coverage, because {e['coverage']}")]
        results.append((e["name"], job, ""))
    try:
        listed = load_cover_points()
        data = [r.coverage for r in runs if r.coverage.is_file()]
        if len(data) != len(runs):
            raise ReportError(f"{len(runs) - len(data)} of {len(runs)} runs left no coverage.dat")
        merged = OUT / "merged.dat"
        print(f"\nmerging {len(data)} coverage files", flush=True)
        verilator_coverage("--write", str(merged), *map(str, data))
        verilator_coverage("--annotate", str(OUT / "annotated"), "--annotate-min", "1",
                           str(merged))
        verilator_coverage("--write-info", str(OUT / "coverage.info"), str(merged))
        text, missed, targets = report(parse_points(merged), rules, listed, unreached,
                                       not wanted)
    except (ReportError, OSError) as exc:
        print(f"\nERROR: no coverage report: {exc}")
        text, missed, targets = None, [], [("report", "fail", f"no coverage report: {exc}")]
    summary = run_tests.Job(ENTRY, "coverage", [], 0, OUT / "summary.txt")
    summary.cases = targets
    results.append((ENTRY, summary, OUT / "summary.txt"))

    if text:
        (OUT / "summary.txt").write_text("\n".join(text) + "\n")
        (OUT / "missed.txt").write_text("\n".join(missed) + ("\n" if missed else ""))
        print()
        print("\n".join(text))
        print(f"\nannotated sources in {run_tests.shown(OUT / 'annotated')}, "
              f"lines and branches not hit in {run_tests.shown(OUT / 'missed.txt')}")
    return judge(results, known, time.monotonic() - start)


def judge(results, known, seconds):
    """Count every test case, target and cover point as the test runner does; the exit code."""
    passed = failed = known_failed = skipped = 0
    failures, known_hits, known_passing, skips = [], [], [], []
    for name, job, log in results:
        cases = list(job.cases)
        if job.error:
            cases.append(("<run>", "fail", job.error))
        for case, state, message in cases:
            full = f"{name}::{case}"
            key = next((k for k in (full, name) if k in known), None)
            if state == "pass":
                passed += 1
                if key == full:
                    known_passing.append(full)
            elif state == "skip":
                skipped += 1
                skips.append((full, message))
            elif key and case != "<run>":
                known_failed += 1
                known_hits.append((full, message, known[key]))
            else:
                failed += 1
                failures.append((full, message, log))

    if skips:
        print("\nskipped (not run, so neither passed nor failed):")
        for full, message in skips:
            print(f"  {full}: {message or 'no reason given'}")
    if known_hits:
        print("\nknown issues (listed in dv/known_issues.txt):")
        for full, message, reason in known_hits:
            print(f"  {full}: {message}. {reason}")
    if known_passing:
        print("\nlisted as known issues but PASSING now (trim dv/known_issues.txt):")
        for full in known_passing:
            print(f"  {full}")
    if failures:
        print("\nFAILED:")
        for full, message, log in failures:
            where = f" (see {run_tests.shown(log)})" if log.is_file() else ""
            print(f"  {full}: {message}{where}")
    line = f"{passed} passed, {failed} failed, {known_failed} known"
    if skipped:
        line += f", {skipped} skipped"
    print(f"\ncoverage run took {seconds:.0f} s")
    print(line)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
