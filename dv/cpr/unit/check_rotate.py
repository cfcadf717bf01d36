#!/usr/bin/env python3
"""Check a rotator trace against the specification's rotation and lookahead rules."""
import argparse
import math
import sys

# Cycles after the beat is held on nco_data (stage 6)
TO_PHASE = 22
TO_ROTATED = 26
TO_OUTPUT = 58
FIX_STAGE = 63
PHASE_STAGE = 28
FIELDS = ("cycle rst valid enable data phase_x phase_y quadrant_x quadrant_y decision fix_x fix_y "
          "age slot mark_header mark_slip_x mark_slip_y set clear rot_valid rot_data out_valid "
          "out_data out_user").split()
HEX = {"data", "phase_x", "phase_y", "rot_data", "out_data", "out_user"}

COS = [round(256 * math.cos(2 * math.pi * k / 64)) for k in range(16)]
SIN = [round(256 * math.sin(2 * math.pi * k / 64)) for k in range(16)]


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def sat(value):
    return max(-127, min(127, value))


def turn(symbol, quarters):
    i, q = symbol
    for _ in range(quarters % 4):
        i, q = -q, i
    return i, q


def symbols(word, width, count=4):
    return [(signed(word >> 2 * width * m & ((1 << width) - 1), width),
             signed(word >> (2 * width * m + width) & ((1 << width) - 1), width))
            for m in range(count)]


def read(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            rows.append({name: int(text, 16 if name in HEX else 10)
                         for name, text in zip(FIELDS, line.split())})
    return rows


def rotate(beat, phase_row):
    out = []
    for slot, (x, y) in enumerate(symbols(beat["data"], 9)):
        pol = "x" if slot % 2 == 0 else "y"
        a = 0
        if beat["enable"]:
            a = (phase_row["phase_" + pol] + 16 * phase_row["quadrant_" + pol] - 8) % 64
        r, q = a % 16, a >> 4
        i1 = sat((x * COS[r] - y * SIN[r] + 128) >> 8)
        q1 = sat((x * SIN[r] + y * COS[r] + 128) >> 8)
        out.append(turn((i1, q1), q))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--fixed", action="store_true",
                        help="also check the fixed-angle case by hand-computed values")
    args = parser.parse_args()
    rows = read(args.trace)
    resets = [t for t, row in enumerate(rows) if row["rst"]]
    # A pulse held in d - 1 about header beat h, with h counted as the input cycle
    decisions = [dict(row, d=t + 1, h=t - row["age"] - 32)
                 for t, row in enumerate(rows) if row["decision"] and not row["rst"]]
    errors = []
    compared = 0
    counts = dict(fixed=0, marked=0, acquired=0)
    for t in range(len(rows) - TO_OUTPUT - 1):
        beat = rows[t]
        c = t - 6
        rotated_alive = beat["valid"] and not any(r["rst"] for r in rows[t:t + TO_ROTATED])
        alive = beat["valid"] and not any(r["rst"] for r in rows[t:t + TO_OUTPUT + 1])
        out = rows[t + TO_OUTPUT]
        if rows[t + TO_ROTATED]["rot_valid"] != int(rotated_alive):
            errors.append(f"cycle {t + TO_ROTATED}: rot_valid")
        if out["out_valid"] != int(alive):
            errors.append(f"cycle {t + TO_OUTPUT}: m_sym_valid {out['out_valid']}")
        if not alive:
            if not out["out_valid"] and (out["out_data"] or out["out_user"]):
                errors.append(f"cycle {t + TO_OUTPUT}: invalid beat carries data")
            continue
        rotated = rotate(beat, rows[t + TO_PHASE])
        seen = symbols(rows[t + TO_ROTATED]["rot_data"], 8)
        if seen != rotated:
            errors.append(f"beat {c}: rot_data {seen}, expected {rotated}")

        # Lookahead: every decision made since the last reset, in order
        last_reset = max([r for r in resets if r < t], default=-1)
        fix = [0] * 4
        user = 0
        acquired = 0
        for decision in decisions:
            d = decision["d"]
            if d - 1 <= last_reset or c < decision["h"] or c + FIX_STAGE < d:
                continue
            if decision["set"] or decision["clear"]:
                acquired = decision["set"]
            first = c == decision["h"]
            if first:
                user |= (decision["mark_header"] << 1
                         | (decision["mark_header"] & decision["slot"]) << 2
                         | decision["mark_slip_x"] << 3 | decision["mark_slip_y"] << 4)
                counts["marked"] += 1
            if c + PHASE_STAGE <= d - 1:
                counts["fixed"] += 1
                for slot in range(4):
                    if not (first and decision["slot"] and slot < 2):
                        fix[slot] += decision["fix_x"] if slot % 2 == 0 else decision["fix_y"]
        if not beat["enable"]:
            fix, user, acquired = [0] * 4, 0, 0
        user |= acquired
        counts["acquired"] += acquired
        expected = [turn(symbol, quarters) for symbol, quarters in zip(rotated, fix)]
        seen = symbols(out["out_data"], 8)
        compared += 4
        if seen != expected:
            errors.append(f"beat {c}: m_sym_data {seen}, expected {expected}, fix {fix}")
        if out["out_user"] != user:
            errors.append(f"beat {c}: m_sym_user {out['out_user']:#x}, expected {user:#x}")
        if args.fixed and t >= 3:
            # a = 0 passes X, with -128 given as -127, and a quarter turn swaps and
            # negates. 128 C[8] = 90.5 x 256 rounds to 91, and -90.5 x 256 to -90.
            known = ([(127, -127), (-1, -127), (100, 0), (-127, -100)] if t % 2 == 0
                     else [(91, 91), None, (-90, -90), None])
            for slot, value in enumerate(known):
                if value is not None and expected[slot] != value:
                    errors.append(f"beat {c} slot {slot}: model {expected[slot]}, by hand {value}")
    for t, row in enumerate(rows):
        if row["rst"] and (row["out_valid"] or row["out_data"] or row["out_user"]):
            errors.append(f"cycle {t}: output not cleared during reset")
    for line in errors[:10]:
        print(line)
    print(f"{compared} symbols compared ({counts['fixed']} fixes, {counts['marked']} marks, "
          f"{counts['acquired']} acquired beats), {len(errors)} mismatches")
    return 0 if compared and not errors else 1


if __name__ == "__main__":
    sys.exit(main())
