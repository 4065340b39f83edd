#!/usr/bin/env python3
"""Run every row of the mutant table against its test, each on its own copy of rtl/."""

import argparse
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from mutant_lines import OPERATORS, TABLE_COLUMNS, read_table, table_fields

# Everything a test build reads from the repository
COPIED = ["Makefile", "rtl", "dv", "lint", "syn"]

# A failed check prints FAIL, an assertion %Error and the watchdog %Fatal
KILL_LINE = re.compile(r"^(%Error|%Fatal|\[[0-9]+\] %Error|(\[[0-9]+\] )?FAIL )", re.MULTILINE)
WALLTIME = re.compile(r"walltime ([0-9.]+) s")

# Each slot is one copy of the repository, reused by one mutant after another.
# Every slot builds at the same relative paths, so the generated C++ is the same
# text in every slot and ccache can share objects between them.


def binary_key(test):
    """Tests that share a simulator binary, built once per slot."""
    match = re.match(r"top_(protein|nucleotide)_", test)
    if match:
        return f"top_{match.group(1)}"
    return results_folder(test)


def results_folder(test):
    """A seed target (top_protein_search.first) records in its test's folder."""
    return test.split(".", 1)[0]


# Longest builds first, so that no slot starts a slow one at the end
BUILD_ORDER = ["test_array", "top_nucleotide", "top_protein", "traceback_nucleotide", "traceback_protein"]


def build_rank(test):
    key = binary_key(test)
    return BUILD_ORDER.index(key) if key in BUILD_ORDER else len(BUILD_ORDER)


def ccache_environment(work, use_ccache):
    environment = dict(os.environ)
    environment["TMPDIR"] = environment.get("TMPDIR", "/tmp")
    if use_ccache:
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_DIR"] = str(work / "ccache")
        environment["CCACHE_BASEDIR"] = str(work)
        environment["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
        environment["CCACHE_MAXSIZE"] = "4G"
    return environment


def copy_tree(root, destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for name in COPIED:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, destination / name)


def line_problem(rtl, row):
    source = rtl / row["file"]
    if not source.exists():
        return f"{row['file']} is not in rtl/"
    lines = source.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return f"{row['file']}:{number} no longer reads: {row['old']}"
    return None


def apply_row(slot, pristine, row):
    """Restore the slot's rtl/ and apply one row. Returns an error text or None."""
    for path in (slot / "rtl").rglob("*"):
        if path.is_file():
            original = pristine / "rtl" / path.relative_to(slot / "rtl")
            if original.read_bytes() != path.read_bytes():
                shutil.copy2(original, path)
    if not row:
        return None
    problem = line_problem(slot / "rtl", row)
    if problem:
        return problem
    target = slot / "rtl" / row["file"]
    lines = target.read_text().split("\n")
    number = int(row["line"])
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))
    return None


def run_make(slot, targets, environment, sim_limit, wall_limit, extra_flags, make_flags=()):
    """Build and run tests in a slot from scratch, giving make's status and seconds."""
    results = slot / "build" / "results"
    if results.exists():
        shutil.rmtree(results)
    for binary in (slot / "build").glob("*/V*"):
        if binary.is_file() and os.access(binary, os.X_OK) and binary.suffix == "":
            binary.unlink()
    command = ["make", *make_flags, "ROOT=.", "BUILD_DIR=build", f"TEST_TIMEOUT={sim_limit}",
               f"MUTANT_VL_FLAGS={extra_flags}", *targets]
    start = time.monotonic()
    with (slot / "make.log").open("w") as log:
        process = subprocess.Popen(command, cwd=slot, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=wall_limit)
        except subprocess.TimeoutExpired:
            # The whole group goes, or the simulator would outlive make
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, time.monotonic() - start
    return code, time.monotonic() - start


def test_outcome(slot, test, code):
    """Outcome of one test after run_make, from its results folder."""
    if code is None:
        return "timeout"
    folder = slot / "build" / "results" / results_folder(test)
    logs = sorted(folder.glob("*.log")) if folder.exists() else []
    failed = sorted(folder.glob("*.fail")) if folder.exists() else []
    if not logs:
        return "no build"
    if code == 0 and not failed:
        return "survived"

    # A run that failed with no such line was cut by its time limit or crashed
    for marker in failed:
        if KILL_LINE.search(marker.with_suffix(".log").read_text(errors="replace")):
            return "killed"
    return "no verdict"


def run_test(slot, test, environment, sim_limit, wall_limit, extra_flags):
    """Build and run one test in a slot, giving its outcome and seconds. Without
    -k make stops at the first failing seed, which is already a kill."""
    code, seconds = run_make(slot, [test], environment, sim_limit, wall_limit, extra_flags)
    return test_outcome(slot, test, code), seconds


def prove_equivalent(slot, row, environment):
    """Run the row's eqy file in the slot, with the fault still applied."""
    script = slot / "dv" / "mutants" / "eqy" / row["status"].split(":", 1)[1].strip()
    if not script.exists():
        return f"its eqy file {script.name} is missing"
    if shutil.which("eqy") is None:
        return "eqy is not on PATH"
    folder = slot / f"eqy_{row['id']}"
    with (slot / "eqy.log").open("w") as log:
        completed = subprocess.run(["eqy", "-f", "-d", str(folder), str(script)], cwd=slot,
                                   env=environment, stdout=log, stderr=subprocess.STDOUT)
    return None if completed.returncode == 0 else "eqy did not prove it equivalent"


def sim_seconds(slot, test):
    total = 0.0
    for log in (slot / "build" / "results" / results_folder(test)).glob("*.log"):
        match = WALLTIME.search(log.read_text(errors="replace"))
        if not match:
            return None
        total = max(total, float(match.group(1)))
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--table", required=True)
    parser.add_argument("--work", required=True, help="build folder for copies, logs and the cache")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--units", default="", help="comma-separated units, all when empty")
    parser.add_argument("--ids", default="", help="comma-separated row ids, all when empty")
    parser.add_argument("--build-limit", type=int, default=1200, help="seconds for one build and run")
    parser.add_argument("--vl-flags", default="--output-groups 0")
    parser.add_argument("--known", action="store_true",
                        help="run only the rows whose survival is a known issue")
    parser.add_argument("--ci-tests", default=None,
                        help="tests of make test; rows of other tests wait unless chosen with --ids")
    parser.add_argument("--baseline-jobs", type=int, default=3, help="make -j of a baseline run")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    work = Path(args.work).resolve()
    table = Path(args.table)

    # Table checks, before anything is built
    if not table.exists():
        sys.exit(f"error: no mutant table {table}")
    rows = read_table(table)
    if not rows:
        sys.exit(f"error: mutant table {table} has no rows")
    if table_fields(table) != TABLE_COLUMNS:
        sys.exit(f"error: {table} columns are not {' '.join(TABLE_COLUMNS)}")
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        sys.exit(f"error: {table} repeats a row id")
    waived = [row for row in rows if row["status"].startswith("waived:")]
    if len(waived) > 2:
        sys.exit(f"error: {len(waived)} rows are waived, two at most")
    for row in rows:
        if row["operator"] not in OPERATORS:
            sys.exit(f"error: {row['id']} names operator '{row['operator']}', which is not in the list")
        status = row["status"]
        if status and not re.match(r"(waived: \S.*|equivalent: \S+|known: \S.*)$", status):
            sys.exit(f"error: {row['id']} has status '{status}'")

    # The project table runs only as committed, so no row changes after its run
    in_git = shutil.which("git") and subprocess.run(
        ["git", "-C", str(root), "rev-parse", "--git-dir"], capture_output=True).returncode == 0
    if table.resolve() == root / "dv" / "mutants" / "mutants.tsv" and in_git:
        tracked = subprocess.run(["git", "-C", str(root), "ls-files", "--error-unmatch", str(table)],
                                 capture_output=True).returncode == 0
        changed = subprocess.run(["git", "-C", str(root), "status", "--porcelain", "--", str(table)],
                                 capture_output=True, text=True).stdout.strip()
        if not tracked or changed:
            sys.exit(f"error: commit {table} before running it")

    # A known survivor is a known issue, like a test in the known-fail list: it
    # stays in the table and runs on its own target until a test catches it
    known = [row for row in rows if row["status"].startswith("known:")]
    if args.known:
        rows = known
    else:
        for row in known:
            print(f"known      {row['id']} {row['unit']} {row['file']}:{row['line']} {row['status']}")
        rows = [row for row in rows if not row["status"].startswith("known:")]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]

    # A unit's rows join CI with its own test, once that test is in make test
    if args.ci_tests is not None and not args.ids:
        ci_tests = set(args.ci_tests.split())
        for row in rows:
            if results_folder(row["test"]) not in ci_tests:
                print(f"waiting    {row['id']} {row['unit']} {row['file']}:{row['line']} "
                      f"{row['test']} is not in make test yet")
        rows = [row for row in rows if results_folder(row["test"]) in ci_tests]
    if not rows:
        sys.exit("error: no rows selected")

    work.mkdir(parents=True, exist_ok=True)
    pristine = work / "pristine"
    copy_tree(root, pristine)
    for row in rows:
        problem = line_problem(pristine / "rtl", row)
        if problem:
            sys.exit(f"error: {row['id']}: {problem}. Move the row to removed.tsv with this reason.")

    use_ccache = shutil.which("ccache") is not None
    if not use_ccache:
        print("mutants: ccache not found, every mutant is a full build")
    environment = ccache_environment(work, use_ccache)

    slots = queue.Queue()
    for index in range(max(1, args.jobs)):
        slot = work / f"slot{index}"
        copy_tree(root, slot)
        slots.put(slot)
    logs = work / "logs"
    if logs.exists():
        shutil.rmtree(logs)
    logs.mkdir()
    print_lock = threading.Lock()

    def keep_logs(slot, name, since):
        destination = logs / name
        destination.mkdir(parents=True, exist_ok=True)
        shutil.copy2(slot / "make.log", destination / "make.log")

        # Build logs of this run only, the slot keeps older ones
        for log in (slot / "build").glob("*/build.log"):
            if log.stat().st_mtime >= since:
                shutil.copy2(log, destination / f"{log.parent.name}.build.log")
        results = slot / "build" / "results"
        if results.exists():
            for log in results.rglob("*.log"):
                shutil.copy2(log, destination / log.name)

    # Baselines: every test must pass on the unchanged copy, and its builds fill
    # the cache. The tests of one binary run in one make, their seeds in parallel.
    tests = sorted({row["test"] for row in rows})
    groups = {}
    for test in tests:
        groups.setdefault(binary_key(test), []).append(test)
    limits = {}
    baseline_failures = []

    def baseline(group):
        slot = slots.get()
        try:
            apply_row(slot, pristine, None)
            since = time.time() - 1
            code, seconds = run_make(slot, group, environment, 3600, args.build_limit * 2, args.vl_flags,
                                     ["-k", f"-j{max(1, args.baseline_jobs)}"])
            keep_logs(slot, f"baseline-{binary_key(group[0])}", since)
            for test in group:
                status = test_outcome(slot, test, code)
                with print_lock:
                    print(f"baseline {test}: {'passed' if status == 'survived' else status} ({seconds:.0f} s)")
                if status != "survived":
                    baseline_failures.append(test)
                    continue
                simulated = sim_seconds(slot, test)
                limits[test] = max(120, int(5 * simulated)) if simulated else 900
        finally:
            slots.put(slot)

    # Mutants, each once the baseline of its binary has passed
    outcomes = {}
    proofs = {}

    def mutant(row, ready):
        ready.result()
        if row["test"] not in limits:
            outcomes[row["id"]] = ("no baseline", 0.0)
            return
        slot = slots.get()
        try:
            problem = apply_row(slot, pristine, row)
            if problem:
                status, seconds = "no build", 0.0
            else:
                since = time.time() - 1
                status, seconds = run_test(slot, row["test"], environment, limits[row["test"]],
                                           args.build_limit, args.vl_flags)
                keep_logs(slot, row["id"], since)
            if status == "survived" and row["status"].startswith("equivalent:"):
                proofs[row["id"]] = prove_equivalent(slot, row, environment)
            outcomes[row["id"]] = (status, seconds)
            with print_lock:
                print(f"{status:10s} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                      f"{row['operator']} ({row['test']}, {seconds:.0f} s)")
        finally:
            apply_row(slot, pristine, None)
            slots.put(slot)

    # Baselines are queued first, so a waiting mutant never holds the slot it waits for
    started = time.monotonic()
    ordered = sorted(groups.values(), key=lambda group: build_rank(group[0]))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs) + len(ordered)) as pool:
        ready = {binary_key(group[0]): pool.submit(baseline, group) for group in ordered}
        jobs = [pool.submit(mutant, row, ready[binary_key(row["test"])])
                for row in sorted(rows, key=lambda row: build_rank(row["test"]))]
        for job in jobs:
            job.result()
    elapsed = time.monotonic() - started
    if baseline_failures:
        print(f"error: baseline fails for {' '.join(baseline_failures)}, its rows were not run")

    # Summary
    counts = {}
    for status, _ in outcomes.values():
        counts[status] = counts.get(status, 0) + 1
    accepted = []
    problems = []
    for row in rows:
        status = outcomes[row["id"]][0]
        if status == "killed":
            continue
        if status == "survived" and row["status"].startswith("waived:"):
            accepted.append(f"{row['id']} survived, {row['status']}")
        elif status == "survived" and row["status"] and proofs.get(row["id"]) is None:
            accepted.append(f"{row['id']} survived, proved equivalent by eqy")
        elif status == "survived" and row["status"]:
            problems.append(f"{row['id']} survived and {proofs[row['id']]}")
        elif status == "survived":
            problems.append(f"{row['id']} survived: {row['test']} misses {row['file']}:{row['line']} {row['new']}")
        elif status == "no build":
            problems.append(f"{row['id']} does not build, move it to removed.tsv with the reason")
        elif status == "no baseline":
            problems.append(f"{row['id']} not run, because {row['test']} fails on the unchanged copy")
        else:
            problems.append(f"{row['id']} {status}, which is no kill (log in {logs / row['id']})")
    for line in accepted + problems:
        print(line)
    timed = [seconds for _, seconds in outcomes.values() if seconds]
    if timed:
        print(f"mutant wall time: {sum(timed) / len(timed):.0f} s mean, {max(timed):.0f} s longest, "
              f"{elapsed:.0f} s for {len(rows)} on {args.jobs} slots")
    others = ", ".join(f"{counts[k]} {k}" for k in ("no build", "timeout", "no verdict", "no baseline")
                       if counts.get(k))
    closing = f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived"
    print(closing + (f", {others}" if others else ""))
    sys.exit(1 if problems or baseline_failures else 0)


if __name__ == "__main__":
    main()
