#!/usr/bin/env python3
"""Draw one-line RTL faults across the units and append them to the table."""
import argparse
import csv
import glob
import os
import re
import subprocess
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

UNITS = ["nyk_enc", "nyk_sync", "nyk_buf", "nyk_dec", "nyk_out", "nyk_csr", "nyk_est"]
CPR_UNITS = ["nyk_cpr_nco", "nyk_cpr_bps", "nyk_cpr_phase", "nyk_cpr_rotate", "nyk_cpr_frame",
             "nyk_cpr_csr"]
DM_UNITS = ["nyk_dm_in", "nyk_dm_match", "nyk_dm_frame", "nyk_dm_deframe", "nyk_dm_dematch",
            "nyk_dm_out", "nyk_dm_csr"]
BLOCKS = {"fec": UNITS, "cpr": CPR_UNITS, "dm": DM_UNITS}

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " | "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"\(!", "("),
    (r" ~", " "),
]

CONTROL = re.compile(
    r"\b(if|case|state\w*|\w*valid\w*|\w*ready\w*|\w*start\w*|\w*done\w*|\w*last\w*|"
    r"\w*count\w*|\w*grant\w*|\w*abort\w*|\w*enable\w*|\w*pending\w*|\w*stall\w*|"
    r"\w*issue\w*|\w*lock\w*|\w*miss\w*|\w*owner\w*|\w*busy\w*)\b")
SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|`|assert|assume|cover|module|endmodule|\*)")


def unit_of(path, units=None):
    name = os.path.basename(path)
    if name.endswith("_table.v"):
        return None
    for unit in units or UNITS + CPR_UNITS + DM_UNITS:
        if name == unit + ".v" or name.startswith(unit + "_"):
            return unit
    return None


def candidates(units):
    lines = {"control": [], "data": []}
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "nyk_*.v"))):
        unit = unit_of(path, units)
        if unit is None:
            continue
        rel = os.path.relpath(path, ROOT)
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                body = text.split("//")[0]
                if SKIP.match(body) or not body.strip():
                    continue
                if not any(re.search(pattern, body) for pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(body) else "data"
                lines[kind].append(f"{rel}:{number}")
    return lines


def shuf(items, count, seed):
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((seed * 4096).encode())
        source_name = source.name
    try:
        result = subprocess.run(["shuf", "-n", str(count), "--random-source", source_name],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    finally:
        os.unlink(source_name)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text, number):
    body = text.split("//")[0]
    applicable = [(p, r) for p, r in OPERATORS if re.search(p, body)]
    pattern, replacement = applicable[number % len(applicable)]
    match = re.search(pattern, body)
    new = text[:match.start()] + replacement + text[match.end():]
    return text.rstrip("\n"), new.rstrip("\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="nanyuki")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="fec",
                        help="the units to draw from: the codec's, the carrier-phase recovery's "
                             "or the distribution matcher's")
    args = parser.parse_args()

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    pool = candidates(BLOCKS[args.block])
    drawn = []
    for kind in ("control", "data"):
        options = [item for item in pool[kind] if tuple(item.split(":")) not in taken]
        seed = args.seed + kind if args.block == "fec" else args.seed + args.block + kind
        drawn += [(kind, item) for item in shuf(options, args.count // 2, seed)]

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind, item in drawn:
        rel, number = item.split(":")
        with open(os.path.join(ROOT, rel)) as handle:
            text = handle.readlines()[int(number) - 1]
        old, new = mutate(text, int(number))
        rows.append({"id": f"M{next_id:02d}", "unit": unit_of(rel), "file": rel, "line": number,
                     "kind": kind, "old": old.strip(), "new": new.strip(), "test": ""})
        next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    main()
