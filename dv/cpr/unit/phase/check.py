#!/usr/bin/env python3
"""Compare the recorded nyk_cpr_phase outputs with the reference, cycle by cycle."""
import argparse
import os
import sys

import phase_reference as reference

NAMES = ["phase_x", "phase_y", "quadrant_x", "quadrant_y", "frequency"]
MAX_REPORTED = 10


def read(path):
    rows = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0].isdigit():
                rows[int(fields[0])] = fields[1:6]
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    expected = read(os.path.join(args.out, "expected.txt"))
    seen = read(os.path.join(args.out, "result.txt"))
    with open(os.path.join(args.out, "closes.txt")) as handle:
        closes = [int(value) for value in handle.read().split()]
    with open(os.path.join(args.out, "stimulus.hex")) as handle:
        words = [int(line, 16) for line in handle if line.strip()]

    # Outputs are defined from the cycle after the first reset cycle
    first = 1
    mismatches = 0
    compared = 0
    for cycle in range(first, len(words)):
        if cycle not in seen:
            print(f"FAIL: cycle {cycle} not recorded")
            return 1
        compared += 1
        for name, want, got in zip(NAMES, expected[cycle], seen[cycle]):
            if int(want, 16) != int(got, 16):
                mismatches += 1
                if mismatches <= MAX_REPORTED:
                    print(f"cycle {cycle} {name}: expected {want}, seen {got}")

    # The case must have exercised the loop and its collisions with writes
    changes = sum(1 for cycle in range(first + 1, len(words))
                  if expected[cycle][4] != expected[cycle - 1][4])
    corrections = sum(1 for word in words if (word >> 10) & 1)
    steps = sum(1 for cycle in range(first + 1, len(words))
                if (int(expected[cycle][0], 16) >> 4) != (int(expected[cycle - 1][0], 16) >> 4))
    print(f"compared {compared} cycles, {len(closes)} interval closes, {changes} changes of f, "
          f"{corrections} corrections, {steps} quadrant steps of X, {mismatches} mismatches")
    if compared == 0 or len(closes) < 10 or changes < 10 or corrections < 10 or steps < 10:
        print("FAIL: the case exercised too little")
        return 1
    if mismatches:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
