#!/usr/bin/env python3
"""Write dv/run_times.txt from the run times of the last make test and make coverage."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import read_times  # noqa: E402

HEADER = """\
# Seconds per run, written by dv/run_times.py from the last make test and make coverage; do not
# edit by hand. The test runner and coverage start the longest runs and builds first with these
# processor seconds when their output folder has no times of its own. Coverage orders a run
# without a coverage time by its simulator time, and a run missing here starts first.
# name  seed  simulator  coverage
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", default="build/test/times.txt")
    parser.add_argument("--coverage", default="build/coverage/times.txt")
    parser.add_argument("--out", default="dv/run_times.txt")
    args = parser.parse_args()

    if not Path(args.test).is_file():
        sys.exit(f"ERROR: {args.test} is missing, run make test first")
    if not Path(args.coverage).is_file():
        print(f"NOTE {args.coverage} is missing, so the coverage column stays empty")
    simulator = read_times(args.test)
    coverage = read_times(args.coverage)

    rows = []
    for name, seed in sorted(set(simulator) | set(coverage)):
        columns = [simulator.get((name, seed)), coverage.get((name, seed))]
        text = ["-" if value is None else f"{value:.0f}" for value in columns]
        rows.append(f"{name} {seed} {text[0]} {text[1]}\n")
    Path(args.out).write_text(HEADER + "".join(rows))
    print(f"{args.out}: {len(rows)} rows")


if __name__ == "__main__":
    main()
