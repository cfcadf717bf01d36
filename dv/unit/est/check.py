#!/usr/bin/env python3
"""Compare the recorded nyk_est outputs with the model's expected estimates."""
import argparse
import json
import os
import sys

RESET_REQUEST = 8
MAX_REPORTED = 20
# Least stimulus coverage a case must reach to mean anything
COVERAGE_NEEDED = {
    "trajectory": {"up": 4, "down": 4, "hysteresis": 2},
    "threshold_change": {"up": 3, "down": 3},
    "lock_loss": {"unlocked": 1, "up": 2},
    "reset": {"reset": 2},
    "skipped": {"skipped": 9, "beat_limit": 2},
    "outside": {"outside": 8},
    "lane_class": {"skipped": 1},
    "tracker_limits": {"track_high": 1, "track_low": 2},
    "close_ends": {"ignored": 136},
}


def parse(path):
    """Output values per cycle from the change records, and the update cycles."""
    records = {}
    summary = None
    unknown = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "o":
                cycle = int(fields[1])
                records[cycle] = tuple(int(v) for v in fields[2:6])
            elif fields[0] == "unknown":
                unknown.append(int(fields[1]))
            elif fields[0] == "summary":
                summary = int(fields[2])
    return records, summary, unknown


def timeline(records, cycles):
    """Per-cycle (update, valid, request, estimate), holding values between records."""
    rows = [None] * cycles
    current = None
    for n in range(1, cycles):
        if n in records:
            update, valid, request, value = records[n]
            current = (valid, request, value)
            rows[n] = (update, valid, request, value)
        elif current is not None:
            rows[n] = (0,) + current
    return rows


class Expectation:
    """Allowed values of one output per cycle: the settled value, plus the new value
    one cycle early where the specification lets the change land in either cycle."""

    def __init__(self, cycles, initial):
        self.events = []
        self.cycles = cycles
        self.initial = initial

    def change(self, cycle, value, early=False):
        self.events.append((cycle, value, early))

    def allowed(self):
        settled = [None] * (self.cycles + 1)
        early = [set() for _ in range(self.cycles + 1)]
        changes = {}
        for order, (cycle, value, is_early) in enumerate(self.events):
            if cycle <= self.cycles:
                changes.setdefault(cycle, []).append((order, value, is_early))
        value = self.initial
        for n in range(self.cycles + 1):
            for _, new, _ in sorted(changes.get(n, [])):
                value = new
            settled[n] = value
            for _, new, is_early in changes.get(n + 1, []):
                if is_early:
                    early[n].add(new)
        return settled, early


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(os.path.join(args.out, "expected.json")) as handle:
        expected = json.load(handle)
    cycles = expected["cycles"]
    latency_max = expected["latency_max"]
    path = os.path.join(args.out, "result.txt")
    if not os.path.exists(path):
        print("FAIL: no result.txt")
        return 1
    records, summary, unknown = parse(path)
    errors = []

    def error(message):
        errors.append(message)

    if summary != cycles:
        error(f"bench ran {summary} of {cycles} cycles")
    for n in unknown[:MAX_REPORTED]:
        error(f"cycle {n}: unknown output bits")
    rows = timeline(records, cycles)
    rst = set(expected["rst"])
    unlocked = set(expected["unlocked"])
    first = min(rst) + 1

    # MATCH UPDATE PULSES TO EXPECTED ESTIMATES
    seen = [n for n in range(first, cycles) if rows[n] is not None and rows[n][0]]
    if any(n - 1 in rst for n in seen):
        error(f"update pulse right after a reset cycle at {[n for n in seen if n - 1 in rst][:5]}")
    matched = []
    position = 0
    for index, want in enumerate(expected["updates"]):
        pulse = want["pulse"]
        if want["reset"] is not None:
            if position < len(seen) and pulse < seen[position] <= want["reset"]:
                matched.append((seen[position], want))
                position += 1
            continue
        if position >= len(seen):
            error(f"estimate {index} of the pulse at {pulse}: no update "
                  f"(expected {want['estimate']})")
            continue
        landed = seen[position]
        if not pulse < landed <= pulse + latency_max:
            error(f"estimate {index} of the pulse at {pulse}: update at {landed}, "
                  f"outside {pulse + 1}..{pulse + latency_max}")
        matched.append((landed, want))
        position += 1
    for landed in seen[position:]:
        error(f"cycle {landed}: update pulse with no estimate due")

    # EXPECTED OUTPUT TRACES
    estimate = Expectation(cycles, None)
    valid = Expectation(cycles, None)
    request = Expectation(cycles, None)
    for n in sorted(rst):
        estimate.change(n + 1, 0, early=True)
        valid.change(n + 1, 0, early=True)
        request.change(n + 1, RESET_REQUEST, early=True)
    for n in sorted(unlocked):
        valid.change(n + 1, 0, early=True)
        request.change(n + 1, RESET_REQUEST, early=True)
    for landed, want in matched:
        estimate.change(landed, want["estimate"])
        if want["valid"]:
            valid.change(landed, 1)
        request.change(landed + 1, want["request"], early=True)

    names = ("valid", "request", "estimate")
    for name, trace in zip(names, (valid, request, estimate)):
        settled, early = trace.allowed()
        column = names.index(name) + 1
        runs = []       # [first, last, seen, allowed] of each run of equal mismatches
        for n in range(first, cycles):
            if rows[n] is None:
                error(f"cycle {n}: no output record")
                break
            seen_value = rows[n][column]
            if settled[n] is None or seen_value == settled[n] or seen_value in early[n]:
                continue
            allowed = sorted({settled[n]} | early[n])
            if runs and runs[-1][1] == n - 1 and runs[-1][2:] == [seen_value, allowed]:
                runs[-1][1] = n
            else:
                runs.append([n, n, seen_value, allowed])
        for start, end, seen_value, allowed in runs[:MAX_REPORTED]:
            span = f"cycle {start}" if start == end else f"cycles {start}..{end}"
            error(f"{span}: {name} {seen_value}, expected {allowed}")
        if len(runs) > MAX_REPORTED:
            error(f"{name}: {len(runs) - MAX_REPORTED} more mismatching spans")

    # STIMULUS COVERAGE
    for key, least in COVERAGE_NEEDED.get(expected["case"], {}).items():
        if expected["coverage"][key] < least:
            error(f"stimulus covers {key} {expected['coverage'][key]} times, needs {least}")

    latencies = [landed - want["pulse"] for landed, want in matched]
    print(f"{expected['case']}: {len(expected['updates'])} estimates expected, {len(seen)} seen, "
          f"{len(expected['skipped'])} skipped windows, latency "
          f"{min(latencies) if latencies else '-'}..{max(latencies) if latencies else '-'}, "
          f"coverage {expected['coverage']}")
    for message in errors[:3 * MAX_REPORTED]:
        print("ERROR", message)
    if errors:
        print(f"FAIL: {len(errors)} errors")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
