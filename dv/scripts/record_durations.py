#!/usr/bin/env python3
"""Write dv/tests/durations.txt from the output of a run of dv/run_tests.py."""
import argparse
import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
RESULT = re.compile(r"^(PASS|FAIL|KNOWN-FAIL)\s+(\S+) \(([0-9.]+) s\)$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log", help="output of run_tests.py, for example a CI log")
    parser.add_argument("--note", default="make test with coverage builds, 8 cores",
                        help="the run the times come from")
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "durations.txt"))
    args = parser.parse_args()

    durations = {}
    with open(args.log, errors="replace") as handle:
        for line in handle:
            match = RESULT.match(line.rstrip())
            if match:
                durations[match.group(2)] = float(match.group(3))
    if not durations:
        raise SystemExit(f"{args.log}: no test result lines")

    with open(args.out, "w") as handle:
        handle.write("# Written by dv/scripts/record_durations.py from the output of\n")
        handle.write(f"# {args.note}. run_tests.py starts the longest tests first.\n")
        for name in sorted(durations):
            handle.write(f"{name} {durations[name]:.0f}\n")
    print(f"{len(durations)} test times written to {args.out}")


if __name__ == "__main__":
    main()
