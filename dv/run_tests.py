#!/usr/bin/env python3
"""Run the test list on the simulator, one job per test and seed, in parallel."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

PASS_MARKER = "TEST PASSED"
WATCHDOG_MARKER = "WATCHDOG"
BUILD_ERROR_STATUS = 3


def parse_test_list(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 4:
            sys.exit(f"{path}:{number}: need name, file list, top and seeds")
        name, file_list, top, seeds = fields[:4]
        extra = fields[4:]
        plusargs = [f for f in extra if f.startswith("+")]
        options = [f for f in extra if f.startswith("random_init=")]
        c_sources = [f for f in extra if not f.startswith("+") and f not in options]
        bad = [f for f in c_sources if not re.search(r"\.(c|cc|cpp)$", f)]
        if bad:
            sys.exit(f"{path}:{number}: neither plusarg nor C source: {' '.join(bad)}")
        tests.append({
            "name": name,
            "file_list": file_list,
            "top": top,
            "seeds": [int(s) for s in seeds.split(",")],
            "plusargs": plusargs,
            "c_sources": c_sources,
            "options": options,
        })
    return tests


def parse_known_failures(path):
    known = {}
    if path and Path(path).exists():
        for raw in Path(path).read_text().splitlines():
            line = raw.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip() or "no reason given"
    return known


def run_timed(command, cwd, log, timeout=None):
    """Run a command into a log. Returns its status (None after the time-out), its wall-clock
    seconds and the processor seconds that it and its children used."""
    start = time.monotonic()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL)
    expired = threading.Event()

    def stop():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    _, wait_status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(wait_status)
    status = None if expired.is_set() else process.returncode
    return status, time.monotonic() - start, usage.ru_utime + usage.ru_stime


# Run times, so that the longest runs start first
def read_times(path, column=2):
    """Seconds per (name, seed) from a times file, or an empty table."""
    times = {}
    if path and Path(path).is_file():
        for raw in Path(path).read_text().splitlines():
            fields = raw.split("#", 1)[0].split()
            if len(fields) > column and fields[column] != "-":
                times[(fields[0], int(fields[1]))] = float(fields[column])
    return times


def expected_times(files):
    """The first file that has a run wins; the last run's own times come first."""
    expected = {}
    for path, column in reversed(files):
        expected.update(read_times(path, column))
    return expected


def longest_first(jobs, expected):
    """Runs by expected time, longest first. A run without a time goes ahead of all, because it
    may be a new long test."""
    unknown = max(expected.values(), default=0.0) + 1.0
    return sorted(jobs, key=lambda job: -expected.get((job[0]["name"], job[1]), unknown))


def save_times(path, measured):
    """Add this run's times to the folder's own times file. Runs keep their processor seconds,
    which a loaded machine changes less than the wall clock."""
    times = read_times(path)
    times.update(measured)
    lines = [f"{name} {seed} {seconds:.1f}\n" for (name, seed), seconds in sorted(times.items())]
    Path(path).write_text("".join(lines))


def missing_files(root, test):
    """File lists and C sources that do not exist, nested lists included."""
    missing = []
    pending = [test["file_list"]]
    while pending:
        current = pending.pop()
        path = root / current
        if not path.exists():
            missing.append(current)
            continue
        for raw in path.read_text().splitlines():
            entry = raw.split("//", 1)[0].strip()
            if entry.startswith("-f ") or entry.startswith("-F "):
                pending.append(entry[3:].strip())
            elif entry and not entry.startswith(("+", "-")) and not (root / entry).exists():
                missing.append(entry)
    missing += [c for c in test["c_sources"] if not (root / c).exists()]
    return missing


def run_one(args, root, test, seed):
    """Run one test and seed, return (status, detail, seconds, processor seconds, log)."""
    out_dir = Path(args.out).resolve() / f"{test['name']}.seed{seed}"
    out_dir.mkdir(parents=True, exist_ok=True)
    log_path = out_dir / "run.log"
    missing = missing_files(root, test)
    if missing:
        log_path.write_text("missing: " + " ".join(missing) + "\n")
        return "MISSING", "missing " + " ".join(missing), 0.0, 0.0, log_path

    command = [str(Path(args.hook).resolve()), str(out_dir), test["file_list"], test["top"],
               str(seed), " ".join(test["plusargs"]), " ".join(test["c_sources"]),
               " ".join(test["options"])]
    with open(log_path, "w") as log:
        status_code, seconds, cpu = run_timed(command, root, log, args.timeout)
    text = log_path.read_text(errors="replace")

    if status_code is None:
        return "TIMEOUT", f"no end after {args.timeout} s of wall clock", seconds, cpu, log_path
    if status_code == BUILD_ERROR_STATUS and "build failed" in text:
        return "BUILD-ERROR", "the build failed", seconds, cpu, log_path
    if status_code < 0 or status_code >= 128:
        return "CRASH", f"simulator ended by signal or crash (status {status_code})", seconds, cpu, log_path
    if WATCHDOG_MARKER in text:
        return "WATCHDOG", "cycle watchdog expired", seconds, cpu, log_path
    if status_code != 0:
        return "FAIL", f"exit status {status_code}", seconds, cpu, log_path
    if PASS_MARKER not in text:
        return "FAIL", f"no '{PASS_MARKER}' marker", seconds, cpu, log_path
    return "PASS", "", seconds, cpu, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--hook", required=True, help="simulator hook script")
    parser.add_argument("--root", default=".", help="tree the file lists are relative to")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--only", nargs="*", default=[], help="test names to run")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per run")
    parser.add_argument("--times", default="dv/run_times.txt",
                        help="expected seconds per run (simulator column), used when the output "
                             "folder has no times of its own")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    tests = parse_test_list(args.list)
    known = parse_known_failures(args.known)
    if args.only:
        unknown = set(args.only) - {t["name"] for t in tests}
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(sorted(unknown))}")
        tests = [t for t in tests if t["name"] in args.only]
    for name in sorted(set(known) - {t["name"] for t in parse_test_list(args.list)}):
        print(f"NOTE {name} is in the known failures but not in the test list")
    jobs = [(t, s) for t in tests for s in t["seeds"]]
    times_file = Path(args.out) / "times.txt"
    jobs = longest_first(jobs, expected_times([(times_file, 2), (args.times, 2)]))
    if not jobs:
        print("no test to run")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_failed = 0
    Path(args.out).mkdir(parents=True, exist_ok=True)
    measured = {}
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, args, root, t, s): (t, s) for t, s in jobs}
        for future in concurrent.futures.as_completed(futures):
            test, seed = futures[future]
            status, detail, seconds, cpu, log_path = future.result()
            label = f"{test['name']} seed={seed}"
            if status in ("PASS", "FAIL", "WATCHDOG"):
                measured[(test["name"], seed)] = cpu
                save_times(times_file, measured)
            if status == "PASS":
                passed += 1
                if test["name"] in known:
                    print(f"PASS {label} ({seconds:.1f} s, cpu {cpu:.1f} s), listed as a known failure: "
                          "take it off the list")
                else:
                    print(f"PASS {label} ({seconds:.1f} s, cpu {cpu:.1f} s)")
            elif test["name"] in known:
                known_failed += 1
                print(f"KNOWN-FAIL {label}: {status} {detail}; known: {known[test['name']]} [{log_path}]")
            else:
                failed += 1
                print(f"FAIL {label}: {status} {detail} [{log_path}]")
            sys.stdout.flush()

    print(f"wall time {time.monotonic() - started:.0f} s on {args.jobs} jobs")
    if known_failed:
        print(f"{known_failed} known failures, not counted below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
