#!/usr/bin/env python3
"""Merge the Verilator coverage of the test suite and check it against the targets."""
import argparse
import glob
import json
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
GENERATED = ("rtl/nyk_code_table.v", "rtl/nyk_est_table.v", "rtl/nyk_enc_fill_table.v",
             "rtl/nyk_cpr_sine_table.v", "rtl/nyk_dm_inverse_table.v", "rtl/nyk_dm_size_table.v")
TARGET = 90.0
BLOCKS = ("codec", "cpr", "dm")
# The distribution matcher's coverage is reported but not yet held to the
# target, because its closure work (cover points, exclusions) has not landed.
REPORTED_ONLY = ("dm",)


def block_of(source):
    name = os.path.basename(source)
    if name.startswith("nyk_cpr"):
        return "cpr"
    if name.startswith("nyk_dm"):
        return "dm"
    return "codec"


def parse_point(text):
    """Fields of one coverage point key (\\x01 name \\x02 value ...)."""
    fields = {}
    for item in text.split("\x01")[1:]:
        if "\x02" not in item:
            raise ValueError(f"malformed field {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_data(folder):
    """Points of every data file, merged over instances, builds and runs."""
    files = sorted(glob.glob(os.path.join(folder, "*.dat")))
    if not files:
        raise SystemExit(f"FAIL: no coverage data in {os.path.relpath(folder, ROOT)}")
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for path in files:
        with open(path, encoding="latin-1") as handle:
            for number, line in enumerate(handle, 1):
                line = line.rstrip("\n")
                if not line or line.startswith("#"):
                    continue
                match = pattern.match(line)
                if not match:
                    raise SystemExit(f"FAIL: unparsed line {number} of {path}")
                fields = parse_point(match.group(1))
                source = fields.get("f", "")
                source = os.path.relpath(os.path.join(ROOT, source), ROOT)
                kind = fields.get("t", "")
                if kind == "user":
                    key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind,
                           fields.get("o", ""), fields.get("h", ""))
                else:
                    key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind,
                           fields.get("o", ""), "")
                points[key] = points.get(key, 0) + int(match.group(2))
    return points, len(files)


def read_exclusions(path):
    """Excluded lines: 'rtl/file.v:LINE[-LINE] reason', every one with its reason."""
    excluded = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 1)
            match = re.match(r"^(rtl/[\w.]+):(\d+)(?:-(\d+))?$", parts[0])
            if not match or len(parts) < 2 or not parts[1].strip():
                raise SystemExit(f"FAIL: exclusion line {number} needs 'file:line reason'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            for source_line in range(first, last + 1):
                excluded[(match.group(1), source_line)] = parts[1].strip()
    return excluded


def read_cover_points(path):
    """Cover points of the test plan: 'key test minimum description'."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 3)
            if len(parts) < 4 or not parts[2].isdigit():
                raise SystemExit(f"FAIL: cover point line {number} needs 'key test minimum text'")
            rows.append((parts[0], parts[1], int(parts[2]), parts[3]))
    return rows


def read_run_cover_points(path):
    """Cover points counted over the suite: 'key minimum description'."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3 or not parts[1].isdigit():
                raise SystemExit(f"FAIL: cover point line {number} needs 'key minimum text'")
            rows.append((parts[0], int(parts[1]), parts[2]))
    return rows


def read_run_counts(folder):
    """Cover counts of the runs written beside the coverage data, summed."""
    totals = {}
    files = sorted(glob.glob(os.path.join(folder, "*.cover.json")))
    for path in files:
        with open(path) as handle:
            for key, value in json.load(handle).items():
                totals[key] = totals.get(key, 0) + value
    return totals, len(files)


def summary_value(summary, key):
    value = summary.get(key, 0)
    if isinstance(value, list):
        return len(value)
    if isinstance(value, dict):
        return sum(value.values())
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default=os.path.join(ROOT, "build", "coverage", "data"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage",
                                                             "exclusions.txt"))
    parser.add_argument("--cover-points", default=os.path.join(ROOT, "dv", "coverage",
                                                               "cover_points.txt"))
    parser.add_argument("--cpr-cover-points", default=os.path.join(ROOT, "dv", "coverage",
                                                                   "cpr_cover_points.txt"))
    parser.add_argument("--report", default=os.path.join(ROOT, "build", "coverage"))
    args = parser.parse_args()

    points, runs = read_data(args.data)
    excluded = read_exclusions(args.exclusions)
    failures = []

    # RTL LINES AND BRANCHES
    per_file = {}
    missed = []
    used_exclusions = set()
    for (source, line, column, kind, label, _), count in sorted(points.items()):
        if not source.startswith("rtl/") or source in GENERATED or kind not in ("line", "branch"):
            continue
        if (source, line) in excluded:
            used_exclusions.add((source, line))
            continue
        totals = per_file.setdefault(source, {"line": [0, 0], "branch": [0, 0]})
        totals[kind][1] += 1
        if count:
            totals[kind][0] += 1
        else:
            missed.append(f"{source}:{line} {kind} {label} (column {column})")
    if not per_file:
        failures.append("no RTL coverage points in the data")

    rows = []
    grand = {block: {"line": [0, 0], "branch": [0, 0]} for block in BLOCKS}
    for source in sorted(per_file, key=lambda name: (block_of(name), name)):
        totals = per_file[source]
        for kind in ("line", "branch"):
            grand[block_of(source)][kind][0] += totals[kind][0]
            grand[block_of(source)][kind][1] += totals[kind][1]
        rows.append(f"{source:32s} lines {totals['line'][0]:5d}/{totals['line'][1]:<5d} "
                    f"branches {totals['branch'][0]:5d}/{totals['branch'][1]:<5d}")
    figures = {block: {kind: (100.0 * hit / total if total else 0.0)
                       for kind, (hit, total) in grand[block].items()}
               for block in BLOCKS}

    # TEST PLAN COVER POINTS
    cover_rows = []
    for key, test, minimum, text in read_cover_points(args.cover_points):
        check = os.path.join(ROOT, "build", "top", test, "check.json")
        if not os.path.exists(check):
            failures.append(f"cover point '{text}': no run summary of {test}")
            cover_rows.append(f"MISSED {text} ({test}: no summary)")
            continue
        with open(check) as handle:
            summary = json.load(handle).get("summary", {})
        value = summary_value(summary, key)
        status = "hit" if value >= minimum else "MISSED"
        if value < minimum:
            failures.append(f"cover point '{text}': {key} is {value} in {test}, "
                            f"at least {minimum} needed")
        cover_rows.append(f"{status:6s} {text} ({test}: {key} = {value})")

    # CARRIER-PHASE RECOVERY COVER POINTS, over every run of the suite
    counts, summaries = read_run_counts(args.data)
    if not summaries:
        failures.append("no cover counts of the carrier-phase recovery runs")
    for key, minimum, text in read_run_cover_points(args.cpr_cover_points):
        value = counts.get(key, 0)
        status = "hit" if value >= minimum else "MISSED"
        if value < minimum:
            failures.append(f"cover point '{text}': {key} is {value} over {summaries} runs, "
                            f"at least {minimum} needed")
        cover_rows.append(f"{status:6s} {text} ({key} = {value})")

    # CHECKER COVER PROPERTIES
    user_hit = {}
    for (source, line, _, kind, _, _), count in points.items():
        if kind == "user":
            user_hit[(source, line)] = user_hit.get((source, line), 0) + count
    for (source, line), count in sorted(user_hit.items()):
        status = "hit" if count else "MISSED"
        if not count:
            failures.append(f"cover property {source}:{line} never hit")
        cover_rows.append(f"{status:6s} cover property {source}:{line} ({count})")

    unused = sorted(set(excluded) - used_exclusions)
    for source, line in unused:
        failures.append(f"exclusion {source}:{line} matches no coverage point")

    for block in BLOCKS:
        if block in REPORTED_ONLY:
            continue
        if not grand[block]["line"][1]:
            failures.append(f"no {block} RTL in the data")
        for kind in ("line", "branch"):
            if figures[block][kind] < TARGET:
                failures.append(f"{block} {kind} coverage {figures[block][kind]:.1f}% is below "
                                f"{TARGET:.0f}%")

    os.makedirs(args.report, exist_ok=True)
    with open(os.path.join(args.report, "report.txt"), "w") as handle:
        handle.write("\n".join(rows + [""] + cover_rows + [""]))
    with open(os.path.join(args.report, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")

    print("\n".join(rows))
    print("\n".join(cover_rows))
    print(f"runs merged: {runs}, exclusions applied: {len(used_exclusions)}")
    for block in BLOCKS:
        lines = grand[block]["line"]
        branches = grand[block]["branch"]
        note = " (reported only, no target yet)" if block in REPORTED_ONLY else ""
        print(f"{block}: line coverage {figures[block]['line']:.1f}% ({lines[0]}/{lines[1]}), "
              f"branch coverage {figures[block]['branch']:.1f}% ({branches[0]}/{branches[1]})"
              f"{note}")
    for failure in failures:
        print("FAIL: " + failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
