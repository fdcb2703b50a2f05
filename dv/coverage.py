#!/usr/bin/env python3
"""Run the test list with line, branch and user coverage, merge it and report the RTL's figures."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import expected_times, parse_known_failures, parse_test_list, run_timed, save_times  # noqa: E402

PASS_MARKER = "TEST PASSED"
WATCHDOG_MARKER = "WATCHDOG"


# Coverage database
def read_points(path):
    """Points of a coverage file as (fields, count)."""
    points = []
    for raw in Path(path).read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", raw)
        if not match:
            if raw.startswith("C "):
                sys.exit(f"ERROR: unparsed line in {path}: {raw[:80]}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    span = fields.get("S")
    if not span:
        return [int(fields["l"])]
    lines = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines += range(int(low), int(high or low) + 1)
    return lines


def read_waivers(path):
    """Waived lines per file, each waiver with its reason."""
    waived = defaultdict(set)
    entries = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"ERROR: {path}:{number}: need file, lines and a reason")
        name, lines, reason = fields
        low, _, high = lines.partition("-")
        if not Path(name).exists():
            sys.exit(f"ERROR: {path}:{number}: no such file {name}")
        waived[name].update(range(int(low), int(high or low) + 1))
        entries.append((name, lines, reason))
    return waived, entries


def rtl_figures(points, waivers):
    """Line and branch figures of the RTL, summed over instances and tests."""
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        for line in span_lines(fields):
            if line not in waivers.get(name, ()):
                line_hits[(name, line)] += count
        if kind == "branch" and int(fields["l"]) not in waivers.get(name, ()):
            branch_hits[(name, int(fields["l"]), fields.get("n"), fields.get("o"))] += count
    return line_hits, branch_hits


def group_missed(hits):
    """Missed lines per file as compact ranges."""
    per_file = defaultdict(list)
    for key, count in hits.items():
        if count == 0:
            per_file[key[0]].append(key[1])
    text = {}
    for name, lines in sorted(per_file.items()):
        lines = sorted(set(lines))
        ranges, start, last = [], lines[0], lines[0]
        for line in lines[1:]:
            if line != last + 1:
                ranges.append(f"{start}-{last}" if last != start else f"{start}")
                start = line
            last = line
        ranges.append(f"{start}-{last}" if last != start else f"{start}")
        text[name] = ", ".join(ranges)
    return text


def user_points(points):
    """Covergroup bins, summed over instances and tests."""
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        bins[fields["h"]] += count
    return bins


# Builds and runs
def build(args, root, key, out_dir, jobs):
    file_list, top, c_sources = key
    out_dir.mkdir(parents=True, exist_ok=True)
    # A precompiled header is used only as the first include, and the forced include of the
    # build command comes first, so every file includes the plain header instead.
    plain_header = f"-includeV{top}__pch.h"
    command = shlex.split(args.build) + [
        "-MAKEFLAGS", f"VK_PCH_I_FAST={plain_header}", "-MAKEFLAGS", f"VK_PCH_I_SLOW={plain_header}",
        "-j", str(jobs), "--Mdir", str(out_dir / "obj"), "-o", "sim",
        "--top-module", top, "-f", file_list] + list(c_sources)
    with open(out_dir / "build.log", "w") as log:
        status, seconds, cpu = run_timed(command, root, log)
    return status == 0, seconds, cpu


def run(args, root, binary, test, seed, out_dir):
    out_dir.mkdir(parents=True, exist_ok=True)
    data = out_dir / "coverage.dat"
    data.unlink(missing_ok=True)
    # A test that asks for a random start gets random values everywhere
    initial = 2 if any(o.startswith("random_init=") for o in test.get("options", [])) else args.initial
    command = [str(binary), f"+verilator+seed+{seed}", f"+verilator+rand+reset+{initial}",
               f"+verilator+coverage+file+{data}"] + test["plusargs"]
    with open(out_dir / "run.log", "w") as log:
        status, seconds, cpu = run_timed(command, root, log, args.timeout)
    text = (out_dir / "run.log").read_text(errors="replace")
    if status is None:
        return "TIMEOUT", seconds, cpu
    if WATCHDOG_MARKER in text:
        return "WATCHDOG", seconds, cpu
    if status != 0:
        return f"FAIL (status {status})", seconds, cpu
    if PASS_MARKER not in text:
        return f"FAIL (no '{PASS_MARKER}')", seconds, cpu
    if not data.exists():
        return "FAIL (no coverage file)", seconds, cpu
    return "PASS", seconds, cpu


def source_size(root, key):
    """Bytes of the sources that a build reads, nested file lists included."""
    size = sum((root / c).stat().st_size for c in key[2] if (root / c).is_file())
    pending = [key[0]]
    while pending:
        path = root / pending.pop()
        if not path.is_file():
            continue
        for raw in path.read_text().splitlines():
            entry = raw.split("//", 1)[0].strip()
            if entry.startswith(("-f ", "-F ")):
                pending.append(entry[3:].strip())
            elif entry and not entry.startswith(("+", "-")) and (root / entry).is_file():
                size += (root / entry).stat().st_size
    return size


def build_label(key):
    return f"build:{key[0]}:{key[1]}"


def job_limit(args):
    """The job slots of the moment. A jobs file, when given, can raise or lower them while the
    step runs, so that CI can start coverage beside the tests and widen it when they end."""
    if args.jobs_file:
        try:
            return max(1, int(Path(args.jobs_file).read_text().split()[0]))
        except (OSError, ValueError, IndexError):
            pass
    return args.jobs


def schedule(args, root, out, tests, keys, build_dirs):
    """Builds and runs on one pool of job slots. A run starts once its build is done, and the
    longest path starts first: a build with its longest run, or a run by itself."""
    # A run without a coverage time is ordered by its time in the simulator
    expected = expected_times([(out / "times.txt", 2), (args.times, 3), (args.times, 2)])
    unknown = max(expected.values(), default=0.0) + 1.0

    def run_time(test, seed):
        return expected.get((test["name"], seed), unknown)

    runs_of = {key: [(t, s) for t in tests if (t["file_list"], t["top"], tuple(t["c_sources"])) == key
                     for s in t["seeds"]] for key in keys}
    sizes = {key: source_size(root, key) for key in keys}
    # A build without a time counts as short, so that long runs of finished builds go first
    builds = [{"key": key, "priority": expected.get((build_label(key), 0), 0.0)
               + max((run_time(t, s) for t, s in runs_of[key]), default=0.0)} for key in keys]
    ready = []
    used = 0
    running = {}
    failures, results, measured = [], [], {}
    workers = max(args.jobs, len(os.sched_getaffinity(0))) * 2 + len(keys)

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        while builds or ready or running:
            limit = job_limit(args)
            args.peak_jobs = max(args.peak_jobs, limit)
            free = limit - used
            # Without times, the largest testbenches build first
            builds.sort(key=lambda b: (-b["priority"], -sizes[b["key"]]))
            ready.sort(key=lambda r: -r[2])
            while free > 0 and (builds or ready):
                if builds and (not ready or builds[0]["priority"] >= ready[0][2]):
                    key = builds.pop(0)["key"]
                    # A top-level testbench, at least half the size of the largest, builds
                    # longest, so it asks for half the jobs and never fewer than two, and it
                    # takes them even when fewer are free.
                    if sizes[key] > max(sizes.values()) / 2:
                        slots = max(2, limit // 2)
                    else:
                        slots = max(1, min(args.build_jobs, free))
                    future = pool.submit(build, args, root, key, build_dirs[key], slots)
                    running[future] = ("build", key, slots)
                else:
                    test, seed, _ = ready.pop(0)
                    run_dir = out / "runs" / f"{test['name']}.seed{seed}"
                    binary = build_dirs[(test["file_list"], test["top"], tuple(test["c_sources"]))] / "obj" / "sim"
                    future = pool.submit(run, args, root, binary, test, seed, run_dir)
                    running[future] = ("run", (test, seed, run_dir), 1)
                    slots = 1
                free -= slots
                used += slots

            # A jobs file is read again every few seconds
            done, _ = concurrent.futures.wait(running, timeout=5 if args.jobs_file else None,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item, slots = running.pop(future)
                used -= slots
                if kind == "build":
                    key = item
                    ok, seconds, cpu = future.result()
                    print(f"BUILD {key[1]} from {key[0]}: {'ok' if ok else 'FAILED'} "
                          f"({seconds:.0f} s on {slots} jobs, cpu {cpu:.0f} s)")
                    if not ok:
                        failures.append(f"build of {key[1]} from {key[0]} [{build_dirs[key] / 'build.log'}]")
                        continue
                    measured[(build_label(key), 0)] = cpu
                    save_times(out / "times.txt", measured)
                    ready += [(t, s, run_time(t, s)) for t, s in runs_of[key]]
                else:
                    test, seed, run_dir = item
                    status, seconds, cpu = future.result()
                    label = f"{test['name']} seed={seed}"
                    print(f"{'PASS' if status == 'PASS' else 'FAIL'} {label}: {status} "
                          f"({seconds:.1f} s, cpu {cpu:.1f} s)")
                    if status == "PASS":
                        results.append(run_dir / "coverage.dat")
                        measured[(test["name"], seed)] = cpu
                        save_times(out / "times.txt", measured)
                    else:
                        failures.append(f"{label}: {status} [{run_dir / 'run.log'}]")
                sys.stdout.flush()
    return failures, results, measured


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--build", required=True, help="build command with coverage options")
    parser.add_argument("--merge", required=True, help="coverage merge command")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--cover-points", default="dv/cover_points.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--jobs-file", help="file whose number, when readable, replaces --jobs "
                                             "while the step runs")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--initial", type=int, default=0, choices=(0, 1, 2),
                        help="initial state: zeros, ones or random")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per run")
    parser.add_argument("--skip", help="tests left out of coverage, a name and a reason a line")
    parser.add_argument("--first-seed", action="store_true",
                        help="run each test on the first of its listed seeds only")
    parser.add_argument("--times", default="dv/run_times.txt",
                        help="expected seconds per build and run (coverage column), used when the "
                             "output folder has no times of its own")
    args = parser.parse_args()
    args.build_jobs = min(2, args.jobs)
    args.peak_jobs = args.jobs

    root = Path(".").resolve()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()

    known = parse_known_failures(args.known)
    tests = [t for t in parse_test_list(args.list) if t["name"] not in known]
    for name in sorted(known):
        print(f"SKIP {name}: listed as a known failure ({known[name]})")
    if args.skip:
        if not Path(args.skip).is_file():
            sys.exit(f"ERROR: {args.skip} is missing")
        skipped = parse_known_failures(args.skip)
        if "no reason given" in skipped.values():
            sys.exit(f"ERROR: {args.skip}: every test left out needs its reason")
        names = {t["name"] for t in parse_test_list(args.list)}
        for name in sorted(skipped):
            if name not in names:
                sys.exit(f"ERROR: {args.skip}: {name} is not in {args.list}")
            print(f"SKIP {name}: left out of coverage ({skipped[name]})")
        tests = [t for t in tests if t["name"] not in skipped]
    if args.first_seed:
        dropped = sum(len(t["seeds"]) - 1 for t in tests)
        tests = [dict(t, seeds=t["seeds"][:1]) for t in tests]
        print(f"NOTE each test runs on its first seed only, {dropped} runs of later seeds left out")
    waivers, waiver_entries = read_waivers(args.waivers)

    # One build per testbench
    keys = []
    for test in tests:
        key = (test["file_list"], test["top"], tuple(test["c_sources"]))
        if key not in keys:
            keys.append(key)
    build_dirs = {key: out / "builds" / f"{key[1]}.{abs(hash(key)) % 10**6}" for key in keys}
    failures, results, measured = schedule(args, root, out, tests, keys, build_dirs)
    run_seconds = time.monotonic() - started

    # Merge
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    if not results:
        print("ERROR: no coverage data")
        return 1
    list_file = out / "runs.txt"
    list_file.write_text("".join(f"{path}\n" for path in results))
    command = shlex.split(args.merge) + ["--write", str(merged)] + [str(p) for p in results]
    if subprocess.run(command, cwd=root).returncode != 0 or not merged.exists():
        print("ERROR: the coverage merge failed")
        return 1
    subprocess.run(shlex.split(args.merge) + ["--annotate", str(out / "annotated"), str(merged)],
                   cwd=root, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # RTL figures
    line_hits, branch_hits = rtl_figures(points, waivers)
    if not line_hits or not branch_hits:
        print("ERROR: no RTL line or branch point in the coverage data")
        return 1
    lines_hit = sum(1 for c in line_hits.values() if c)
    branches_hit = sum(1 for c in branch_hits.values() if c)
    line_percent = 100.0 * lines_hit / len(line_hits)
    branch_percent = 100.0 * branches_hit / len(branch_hits)

    report = []
    report.append("Missed RTL lines (line and branch points), per file:")
    missed_lines = group_missed(line_hits)
    for name, ranges in missed_lines.items():
        report.append(f"  {name}: {ranges}")
    report.append("Missed RTL branch arms, per file (line:arm):")
    per_file = defaultdict(list)
    for (name, line, _, arm), count in sorted(branch_hits.items()):
        if count == 0:
            per_file[name].append(f"{line}:{arm}")
    for name, arms in sorted(per_file.items()):
        report.append(f"  {name}: {' '.join(arms)}")
    report.append(f"Waivers ({len(waiver_entries)} entries in {args.waivers}):")
    for name, lines, reason in waiver_entries:
        report.append(f"  {name} {lines}: {reason}")

    # Per file figures
    per_file_lines = defaultdict(lambda: [0, 0])
    for (name, _), count in line_hits.items():
        per_file_lines[name][1] += 1
        per_file_lines[name][0] += 1 if count else 0
    per_file_branches = defaultdict(lambda: [0, 0])
    for (name, *_), count in branch_hits.items():
        per_file_branches[name][1] += 1
        per_file_branches[name][0] += 1 if count else 0
    report.append("Per file: lines hit/total, branch arms hit/total")
    for name in sorted(per_file_lines):
        hit, total = per_file_lines[name]
        bhit, btotal = per_file_branches.get(name, [0, 0])
        report.append(f"  {name}: lines {hit}/{total}, branches {bhit}/{btotal}")

    # Cover points
    bins = user_points(points)
    required = []
    known_gaps = {}
    for raw in Path(args.cover_points).read_text().splitlines():
        fields = raw.split("#", 1)[0].split(None, 2)
        if not fields:
            continue
        required.append(fields[0])
        if len(fields) > 1:
            if fields[1] != "known-gap" or len(fields) < 3:
                sys.exit(f"ERROR: {args.cover_points}: '{raw}' is neither a bin nor a known gap with a reason")
            known_gaps[fields[0]] = fields[2]
    unhit = []
    report.append(f"Cover points ({len(bins)} bins in the database, {len(required)} required):")
    for name, count in sorted(bins.items()):
        report.append(f"  {name}: {count}{'  (required)' if name in required else ''}")
    for name in required:
        if name not in bins:
            report.append(f"  {name}: not in the database")
        if bins.get(name, 0) == 0 and name not in known_gaps:
            unhit.append(name)
        elif bins.get(name, 0) == 0:
            report.append(f"KNOWN-GAP {name}: not hit; known: {known_gaps[name]}")
        elif name in known_gaps:
            report.append(f"NOTE {name} is hit but listed as a known gap: take it off the list")

    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    jobs = f"{args.jobs}" if args.peak_jobs == args.jobs else f"{args.jobs} to {args.peak_jobs}"
    print(f"coverage: {len(results)} runs merged, wall time {time.monotonic() - started:.0f} s "
          f"(builds and runs {run_seconds:.0f} s) on {jobs} jobs")
    print(f"coverage: RTL lines {lines_hit}/{len(line_hits)} = {line_percent:.1f}%, "
          f"branches {branches_hit}/{len(branch_hits)} = {branch_percent:.1f}% (target {args.target:.0f}%)")
    hit = sum(1 for name in required if bins.get(name, 0))
    print(f"coverage: required cover points hit {hit}/{len(required)}, "
          f"{len(known_gaps)} listed as known gaps")

    status = 0
    for failure in failures:
        print(f"ERROR: {failure}")
        status = 1
    for name in unhit:
        print(f"ERROR: required cover point not hit: {name}")
        status = 1
    if line_percent < args.target or branch_percent < args.target:
        print(f"ERROR: RTL line or branch coverage under {args.target:.0f}%")
        status = 1
    print(f"{len(results)} passed, {len(failures)} failed")
    return status


if __name__ == "__main__":
    sys.exit(main())
