#!/usr/bin/env python3
"""Run every test of the project and report one closing line.

Runs, each in its own folder under build/tests/ and up to -j at a time:
  * every plain pytest module dv/tests/test_*.py that the manifest does not
    name as a cocotb test module, and
  * every cocotb test of dv/tests/manifest.py, through tools/sim_cocotb.sh.

Results are read from pytest's JUnit report and cocotb's results.xml. A
missing or unparsable report, a crash, a non-zero exit or a time-out is a
failure, never a pass; a module that runs no test case is a failure too.

An entry with compare runs with the entry it names, and a case
ENTRY::results_trace compares the two runs' results-stream traces (every beat
with its cycle) line by line. A missing or empty trace is a failure.

Test names are ENTRY::CASE (ENTRY is the pytest module's stem or the manifest
entry's name). dv/known_issues.txt lists names (ENTRY or ENTRY::CASE) with a
one-line reason each: a listed failure is reported and counted as known; a
listed test that passes is flagged so the list can be trimmed. Any other
failure makes the run exit 1.

The last line printed is 'N passed, N failed, N known', followed by
', N skipped' when a test case was skipped.
"""

import argparse
import concurrent.futures as cf
import importlib.util
import math
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[1]
TESTS = ROOT / "dv" / "tests"
MANIFEST = TESTS / "manifest.py"
KNOWN = ROOT / "dv" / "known_issues.txt"
BUILD = pathlib.Path(os.environ.get("TK_TEST_BUILD", ROOT / "build" / "tests")).resolve()
PYTEST_TIMEOUT = 900
ENTRY_KEYS = {"name", "toplevel", "filelist", "module", "parameters", "defines",
              "timeout", "seed", "random_state", "sim_args", "coverage", "env", "compare"}
TRACE = "res_trace.txt"
REQUIRED_KEYS = {"name", "toplevel", "filelist", "module"}

# Run time of each entry in whole seconds, as printed by make test on three
# jobs while other work ran on the machine. The longest start first, so that
# none of them is left to run alone at the end. An entry not listed is taken
# as the longest.
LAST_SECONDS = {
    "sched": 181, "sched_random": 154, "top_latency_gates_open": 106,
    "top_gating_soft_reset_gates_open": 104, "top_gating_rst_n_gates_open": 98,
    "core_gates_open": 73, "core": 59, "top_latency": 55, "core_gating_gates_open": 48,
    "top_gating_soft_reset": 43, "top_gating_rst_n": 42, "core_gating_random_gates_open": 40,
    "fset": 39, "top_list_sizes_gates_open": 35, "top_reset_gates_open": 34, "core_gating": 33,
    "sched_wrap": 28, "top_full_lists": 23, "top_path_copy": 23, "core_gating_random": 23,
    "top_gating_in_traffic": 21, "core_start_gates_open": 20, "top": 17, "top_banks": 17,
    "top_blind_gates_open": 16, "top_corner": 16, "top_errors": 16, "top_cover": 15,
    "top_list_sizes": 15, "core_start": 14, "top_window_move": 14, "top_modes_gates_open": 14,
    "top_region_edge": 14, "core_path_copy": 13, "test_accuracy_smoke": 12,
    "top_review_dup": 12, "top_wrap": 12, "top_review_reject": 12,
    "top_early_term_gates_open": 11, "top_reset": 11, "top_reject_count": 10,
    "test_model_scl": 10, "top_lost_cce": 10, "top_random_state": 9,
    "top_window_own_packed_deadlines": 9, "top_gating_idle": 9, "top_review": 9,
    "sched_limits": 9, "top_idle": 9, "top_admission": 9, "top_window_own_stray_in_flight": 9,
    "top_gating_toggled_slots": 8, "top_slot_edge": 8, "top_blind": 8, "top_review_swap": 8,
    "top_margin": 8, "top_modes": 8, "top_bank_overlap": 7, "top_gating_path_gates": 7,
    "top_irq": 7, "top_window_own_checks_at_the_lead": 7, "top_early_term": 6,
    "top_review_carriers": 6, "top_cut_region": 5, "top_counters": 5, "top_held_swap": 5,
    "top_winner": 5, "top_attempt_count": 5, "top_window_own_result_latency": 5,
    "core_small_start_gates_open": 5, "top_window_own_rejected_after_check": 5,
    "top_window_own_meeting_cases": 4, "top_window_cover": 4,
    "top_window_own_consecutive_checks": 4, "core_small_start": 4, "sched_dispatch": 4,
    "top_gating_registers": 4, "top_window_own_rejections_in_one_cycle": 3, "sched_window": 3,
    "test_model_construction": 2, "ram_sp_256x128": 1, "ram_sp_256x256": 1,
    "test_model_list_cases": 1, "out_wrap": 1, "ram_1r1w": 1, "ram_sp_256x64": 1,
    "test_model_encoder": 1, "ram_sp_flops": 1, "rst_sync": 1, "test_tables": 1,
    "test_model_timing": 1, "test_regs_header": 1, "test_model_records": 1,
}


def longest_first(items, name):
    """items in the order to start them, by the last known run time of name(item)."""
    return sorted(items, key=lambda item: -LAST_SECONDS.get(name(item), math.inf))


class ConfigError(Exception):
    pass


def shown(path):
    """A path relative to the repository root where it lies inside it."""
    path = pathlib.Path(path)
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def load_manifest():
    """The cocotb entries of dv/tests/manifest.py, checked."""
    if not MANIFEST.exists():
        return []
    spec = importlib.util.spec_from_file_location("tk_manifest", MANIFEST)
    mod = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mod)
    entries = getattr(mod, "COCOTB_TESTS", None)
    if not isinstance(entries, list):
        raise ConfigError(f"{MANIFEST.relative_to(ROOT)}: COCOTB_TESTS must be a list")
    names = set()
    for e in entries:
        if not isinstance(e, dict):
            raise ConfigError(f"manifest entry is not a dict: {e!r}")
        missing, unknown = REQUIRED_KEYS - e.keys(), e.keys() - ENTRY_KEYS
        if missing or unknown:
            raise ConfigError(f"manifest entry {e.get('name')!r}: missing {sorted(missing)}, "
                              f"unknown {sorted(unknown)}")
        if e["name"] in names:
            raise ConfigError(f"manifest entry {e['name']!r} appears twice")
        names.add(e["name"])
        lists = e["filelist"] if isinstance(e["filelist"], list) else [e["filelist"]]
        for f in lists:
            if not (ROOT / f).is_file():
                raise ConfigError(f"manifest entry {e['name']!r}: no file list {f}")
        if not (TESTS / f"{e['module']}.py").is_file():
            raise ConfigError(f"manifest entry {e['name']!r}: no test module "
                              f"dv/tests/{e['module']}.py")
    return entries


def load_known():
    """{name: reason} from dv/known_issues.txt; a line that does not parse is an error."""
    known = {}
    if not KNOWN.exists():
        return known
    for n, line in enumerate(KNOWN.read_text().splitlines(), 1):
        s = line.strip()
        if not s or s.startswith("#"):
            continue
        parts = s.split(None, 1)
        if len(parts) < 2:
            raise ConfigError(f"dv/known_issues.txt:{n}: '{s}' has no reason")
        known[parts[0]] = parts[1]
    return known


class Job:
    def __init__(self, name, kind, cmd, timeout, report, env=None, tags=()):
        self.name, self.kind, self.cmd, self.timeout = name, kind, cmd, timeout
        self.tags = (name, *tags)  # what -k matches
        self.report, self.env = report, env
        self.folder = BUILD / name
        self.compare = None  # entry whose results trace must match this one's
        self.cases = []      # (case name, 'pass' | 'fail' | 'skip', message)
        self.error = None    # why the run as a whole failed
        self.seconds = 0.0


def pytest_jobs(cocotb_modules, python):
    jobs = []
    for path in sorted(TESTS.glob("test_*.py")):
        if path.stem in cocotb_modules:
            continue
        folder = BUILD / path.stem
        report = folder / "junit.xml"
        cmd = [python, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               f"--junitxml={report}", "-o", "junit_family=xunit2",
               str(path.relative_to(ROOT))]
        jobs.append(Job(path.stem, "pytest", cmd, PYTEST_TIMEOUT, report))
    return jobs


def cocotb_jobs(entries, python):
    jobs = []
    for e in entries:
        folder = BUILD / e["name"]
        cmd = ["bash", "tools/sim_cocotb.sh", "-b", str(folder), "-t", e["toplevel"],
               "-m", e["module"]]
        lists = e["filelist"] if isinstance(e["filelist"], list) else [e["filelist"]]
        for f in lists:
            cmd += ["-f", f]
        for k, v in (e.get("defines") or {}).items():
            cmd += ["-D", k if v is None else f"{k}={v}"]
        for k, v in (e.get("parameters") or {}).items():
            cmd += ["-G", f"{k}={v}"]
        if e.get("seed") is not None:
            cmd += ["-s", str(e["seed"])]
        if e.get("random_state") is not None:
            cmd += ["-r", str(e["random_state"])]
        if e.get("sim_args"):
            cmd += ["--", *e["sim_args"]]
        env = dict(os.environ, PYTHON=python, **(e.get("env") or {}))
        job = Job(e["name"], "cocotb", cmd, int(e.get("timeout", 600)), folder / "results.xml",
                  env, tags=(e["module"], e["toplevel"]))
        job.compare = e.get("compare")
        jobs.append(job)
    return jobs


def compare_traces(job, partner):
    """Add the case results_trace: both runs' traces exist and match line by line."""
    case = "results_trace"
    if partner is None:
        job.cases.append((case, "fail", f"no entry {job.compare} to compare with"))
        return
    texts = []
    for run in (partner, job):
        path = run.folder / TRACE
        if not path.is_file() or not path.stat().st_size:
            job.cases.append((case, "fail", f"no results trace {shown(path)}"))
            return
        texts.append(path.read_text().splitlines())
    want, seen = texts
    for number, (one, two) in enumerate(zip(want, seen), 1):
        if one != two:
            job.cases.append((case, "fail", f"line {number} differs from {partner.name}: "
                              f"'{two}', want '{one}'"))
            return
    if len(want) != len(seen):
        job.cases.append((case, "fail", f"{len(seen)} lines, {partner.name} has {len(want)}"))
        return
    beats = sum(1 for line in want if line[:1].isdigit())
    if not beats:
        job.cases.append((case, "fail", "the traces hold no results beat"))
        return
    job.cases.append((case, "pass", ""))


def parse_junit(job):
    """Fill job.cases from a JUnit report; any problem sets job.error."""
    if not job.report.is_file():
        job.error = f"no report {shown(job.report)}"
        return
    try:
        tree = ET.parse(job.report)
    except ET.ParseError as exc:
        job.error = f"report does not parse: {exc}"
        return
    for tc in tree.iter("testcase"):
        case = tc.get("name", "?")
        if tc.find("failure") is not None or tc.find("error") is not None:
            el = tc.find("failure") if tc.find("failure") is not None else tc.find("error")
            msg = (el.get("message") or el.text or "").strip().splitlines()
            job.cases.append((case, "fail", msg[0] if msg else ""))
        elif tc.find("skipped") is not None:
            job.cases.append((case, "skip", (tc.find("skipped").get("message") or "")))
        else:
            job.cases.append((case, "pass", ""))
    if not job.cases:
        job.error = "ran no test case"


def check_sim_log(job):
    """Fail a simulation whose log shows a failed assertion or $error."""
    # The simulator reports these on lines of its own while cocotb can still
    # pass every test case, so the log is read as well as the report.
    sim_log = job.folder / "sim.log"
    if not sim_log.is_file():
        job.error = "no sim.log"
        return
    with open(sim_log, errors="replace") as handle:
        for line in handle:
            if line.startswith("ERROR: ") or "[ProcAssertFail]" in line:
                job.error = f"simulator error: {line.strip()[:160]}"
                return


def run_job(job):
    shutil.rmtree(job.folder, ignore_errors=True)
    job.folder.mkdir(parents=True)
    log = job.folder / "run.log"
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen(job.cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                env=job.env, start_new_session=True)
        try:
            rc = proc.wait(timeout=job.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            rc = None
    job.seconds = time.monotonic() - start
    if rc is None:
        job.error = f"timed out after {job.timeout} s"
        return job
    parse_junit(job)
    if job.kind == "cocotb" and job.error is None:
        check_sim_log(job)
    if job.error is None and rc != 0:
        if not any(s == "fail" for _, s, _ in job.cases):
            job.error = f"exit code {rc}"
        elif job.kind == "cocotb":
            job.error = f"simulator exit code {rc}"
    return job


def main(argv=None):
    ap = argparse.ArgumentParser(description="Run the project's tests.")
    ap.add_argument("-k", dest="filter", default=None,
                    help="run only the entries whose name, module or toplevel contains this")
    ap.add_argument("--entry", default=None, help="run only the entry of exactly this name")
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    ap.add_argument("--python", default=os.environ.get("PYTHON") or sys.executable,
                    help="Python for pytest and cocotb (default: $PYTHON, else this one)")
    ap.add_argument("--list", action="store_true", help="list the entries and stop")
    args = ap.parse_args(argv)

    try:
        entries = load_manifest()
        known = load_known()
    except Exception as exc:  # a broken manifest or list is a failed run
        print(f"ERROR: {exc}")
        print("0 passed, 1 failed, 0 known")
        return 1

    python = args.python
    if os.sep in python and not os.path.isabs(python):
        python = str(ROOT / python)
    cocotb_modules = {e["module"] for e in entries}
    jobs = pytest_jobs(cocotb_modules, python) + cocotb_jobs(entries, python)

    # A plain module that imports cocotb but is not in the manifest would never run.
    unlisted = [j.name for j in jobs if j.kind == "pytest"
                and "import cocotb" in (TESTS / f"{j.name}.py").read_text()]

    everything = {j.name: j for j in jobs}
    if args.filter:
        jobs = [j for j in jobs if any(args.filter in t for t in j.tags)]
    if args.entry:
        jobs = [j for j in jobs if j.name == args.entry]

    # Take along the entry that each chosen entry compares its trace with
    chosen = {j.name for j in jobs}
    for j in list(jobs):
        if j.compare in everything and j.compare not in chosen:
            jobs.append(everything[j.compare])
            chosen.add(j.compare)
    if args.list:
        for j in jobs:
            print(f"{j.kind:7s} {j.name}")
        return 0

    print(f"running {len(jobs)} test entries on {max(1, args.jobs)} jobs "
          f"(python: {python})", flush=True)
    lock = threading.Lock()
    done = 0
    with cf.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_job, j) for j in longest_first(jobs, lambda j: j.name)]
        for fut in cf.as_completed(futures):
            j = fut.result()
            with lock:
                done += 1
                np = sum(s == "pass" for _, s, _ in j.cases)
                nf = sum(s == "fail" for _, s, _ in j.cases)
                state = "FAIL" if (j.error or nf) else "ok"
                extra = f"; {j.error}" if j.error else ""
                print(f"[{done}/{len(jobs)}] {state:4s} {j.kind} {j.name}: {np} passed, "
                      f"{nf} failed{extra} ({j.seconds:.1f} s)", flush=True)

    by_name = {j.name: j for j in jobs}
    for j in jobs:
        if j.compare is not None:
            compare_traces(j, by_name.get(j.compare))
            case, state, msg = j.cases[-1]
            print(f"{'ok' if state == 'pass' else 'FAIL':4s} trace {j.name} against "
                  f"{j.compare}{': ' + msg if msg else ''}", flush=True)

    passed = failed = known_failed = skipped = 0
    failures, known_hits, known_passing, skips = [], [], [], []
    seen_names = set()

    def is_known(entry, case):
        for key in (f"{entry}::{case}", entry):
            if key in known:
                return key
        return None

    for j in jobs:
        seen_names.add(j.name)
        results = list(j.cases)
        if j.error:
            results.append(("<run>", "fail", j.error))
        for case, state, msg in results:
            full = f"{j.name}::{case}"
            seen_names.add(full)
            key = is_known(j.name, case)
            if state == "pass":
                passed += 1
                if key == full or (key and not any(s == "fail" for _, s, _ in results)):
                    known_passing.append((full if key == full else j.name, key))
            elif state == "skip":
                skipped += 1
                skips.append((full, msg))
            else:
                if key:
                    known_failed += 1
                    known_hits.append((full, known[key]))
                else:
                    failed += 1
                    failures.append((full, msg, j.folder / "run.log"))

    for name in unlisted:
        failed += 1
        failures.append((name, "imports cocotb but is not in dv/tests/manifest.py", ""))

    if skips:
        print("\nskipped (not run, so neither passed nor failed):")
        for full, msg in skips:
            print(f"  {full}: {msg or 'no reason given'}")
    if known_hits:
        print("\nknown issues (listed in dv/known_issues.txt):")
        for full, reason in known_hits:
            print(f"  {full}: {reason}")
    if known_passing:
        print("\nlisted as known issues but PASSING now (trim dv/known_issues.txt):")
        for full, key in sorted(set(known_passing)):
            print(f"  {full} (listed as {key})")
    if not args.filter:
        stale = [k for k in known if k not in seen_names and not k.startswith("coverage::")]
        if stale:
            print("\nknown issues that name no test (trim dv/known_issues.txt):")
            for k in stale:
                print(f"  {k}")
    if failures:
        print("\nFAILED:")
        for full, msg, log in failures:
            where = f" (log: {shown(log)})" if log else ""
            print(f"  {full}: {msg}{where}")
    if passed + failed + known_failed + skipped == 0:
        print("\nERROR: no test ran")
        failed += 1

    line = f"{passed} passed, {failed} failed, {known_failed} known"
    if skipped:
        line += f", {skipped} skipped"
    print()
    print(line)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
