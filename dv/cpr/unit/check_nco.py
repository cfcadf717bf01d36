#!/usr/bin/env python3
"""Check an oscillator trace against the specification's arithmetic."""
import argparse
import math
import sys

TURN = 1 << 22
LATENCY = 6


def sine_table():
    values = []
    for k in range(257):
        exact = 511 * math.sin(2 * math.pi * k / 1024)
        values.append(int(math.copysign(math.floor(abs(exact) + 0.5), exact)))
    return values


TABLE = sine_table()


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def cos_sin(alpha):
    i = alpha >> 12
    n, k = i >> 8, i % 256
    return {0: (TABLE[256 - k], TABLE[k]), 1: (-TABLE[k], TABLE[256 - k]),
            2: (-TABLE[256 - k], -TABLE[k]), 3: (TABLE[k], -TABLE[256 - k])}[n]


def derotate(i, q, alpha):
    cos, sin = cos_sin(alpha)
    return (i * cos + q * sin + 256) >> 9, (q * cos - i * sin + 256) >> 9


def read(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            f = line.split()
            rows.append(dict(rst=int(f[1]), valid=int(f[2]), data=int(f[3], 16), enable=int(f[4]),
                             frequency=int(f[5], 16), out_valid=int(f[6]), out_data=int(f[7], 16),
                             out_enable=int(f[8])))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--quarter", action="store_true",
                        help="also check the quarter-turn case by its known rotations")
    args = parser.parse_args()
    rows = read(args.trace)
    theta = 0
    errors = []
    symbols = 0
    for c in range(len(rows) - LATENCY - 1):
        beat = rows[c]
        out = rows[c + LATENCY]
        if beat["rst"]:
            theta = 0
        alive = beat["valid"] and not any(r["rst"] for r in rows[c:c + LATENCY])
        if out["out_valid"] != int(alive):
            errors.append(f"cycle {c + LATENCY}: nco_valid {out['out_valid']}, expected {int(alive)}")
        if not beat["valid"] or beat["rst"]:
            continue
        settings = rows[c + 1]
        f = settings["frequency"]
        enable = settings["enable"]
        angles = (theta, (theta + f) % TURN) if enable else (0, 0)
        theta = (theta + 2 * f) % TURN
        if not alive:
            continue
        if out["out_enable"] != enable:
            errors.append(f"cycle {c + LATENCY}: nco_enable {out['out_enable']}, expected {enable}")
        for slot in range(4):
            i = signed(beat["data"] >> 16 * slot & 0xFF, 8)
            q = signed(beat["data"] >> (16 * slot + 8) & 0xFF, 8)
            expected = derotate(i, q, angles[slot // 2])
            if args.quarter:
                # theta(c) makes half turns from the first beat, and slots 2 and 3 a quarter more
                turns = (2 * (c - 3) + slot // 2) % 4
                known = [(i, q), (q, -i), (-i, -q), (-q, i)][turns]
                if known != expected:
                    errors.append(f"beat {c} slot {slot}: arithmetic {expected}, rotation {known}")
            word = out["out_data"] >> 18 * slot
            seen = (signed(word & 0x1FF, 9), signed(word >> 9 & 0x1FF, 9))
            symbols += 1
            if seen != expected:
                errors.append(f"beat {c} slot {slot}: ({i}, {q}) at {angles[slot // 2]:#x}, "
                              f"expected {expected}, seen {seen}")
    for line in errors[:10]:
        print(line)
    print(f"{symbols} symbols compared, {len(errors)} mismatches")
    return 0 if symbols and not errors else 1


if __name__ == "__main__":
    sys.exit(main())
