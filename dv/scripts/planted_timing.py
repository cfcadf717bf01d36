#!/usr/bin/env python3
"""Run a timing test on the RTL and on a copy with one planted fault, which it must catch."""
import argparse
import csv
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "tests", "cases", "planted_timing.csv")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
RUN_TOP = os.path.join(ROOT, "dv", "scripts", "run_top.py")


def read_table():
    with open(TABLE) as handle:
        lines = [line for line in handle if line.strip() and not line.startswith("#")]
    return {row["name"]: row for row in csv.DictReader(lines)}


def design_files():
    """RTL sources of the design file list, relative to the tree."""
    files = []
    with open(os.path.join(ROOT, "rtl", "nyk_fec.f")) as handle:
        for token in handle.read().split():
            if token.endswith(".v"):
                files.append(token)
    return files


def planted_copy(row, folder, lift):
    """Copy rtl/ into folder, plant the row's fault and write a file list for the copy."""
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        text = handle.read()
    if text.count(row["old"]) != 1:
        return None
    with open(path, "w") as handle:
        handle.write(text.replace(row["old"], row["new"]))

    rtl = os.path.join(folder, "rtl")
    listing = os.path.join(folder, f"{row['name']}_z{lift}.f")
    with open(listing, "w") as handle:
        handle.write(f"+define+NYK_LIFT={lift}\n+incdir+{rtl}\n")
        for name in design_files():
            handle.write(os.path.join(folder, name) + "\n")
    return listing


def run_case(case, extra, log):
    command = [sys.executable, RUN_TOP] + extra + [case]
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    with open(log, "w") as handle:
        handle.write(result.stdout)
    return result.returncode, result.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", help="row of dv/tests/cases/planted_timing.csv")
    args = parser.parse_args()
    table = read_table()
    if args.name not in table:
        print(f"FAIL: no planted fault {args.name}")
        return 1
    row = table[args.name]
    with open(os.path.join(CASES, row["case"] + ".json")) as handle:
        case = json.load(handle)
    lift = case.get("lift", 32)
    build = os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build"))
    folder = os.path.join(build, "planted", row["name"])
    os.makedirs(folder, exist_ok=True)

    # UNMODIFIED DESIGN
    # Both runs leave the bound checkers out. Some of them see a planted
    # fault inside its unit and stop the run, and the point is that the port
    # checks catch it alone. The case runs under its own name here, so that
    # this run and the test of the same case can go on at once.
    reference = os.path.join(folder, f"{row['case']}_unplanted.json")
    with open(reference, "w") as handle:
        json.dump(case, handle, indent=1)
    code, _ = run_case(reference, ["--no-checkers"], os.path.join(folder, "unplanted.log"))
    if code != 0:
        print(f"FAIL: {row['case']} fails on the unmodified design "
              f"(see {os.path.join(folder, 'unplanted.log')})")
        return 1
    print(f"{row['case']} passes on the unmodified design")

    # PLANTED COPY
    listing = planted_copy(row, os.path.join(folder, "copy"), lift)
    if listing is None:
        print(f"FAIL: the text to replace is not found once in {row['file']}")
        return 1
    code, output = run_case(row["case"], ["--no-checkers", "--rtl-list", listing],
                            os.path.join(folder, "planted.log"))
    if "simulation passed" not in output and "simulation FAILED" not in output:
        print("FAIL: the planted copy did not simulate")
        return 1
    caught = [line for line in output.splitlines() if re.search(row["caught_by"], line)]
    if code == 0:
        print(f"FAIL: {row['case']} passes with {row['name']} planted in {row['file']}")
        return 1
    if not caught:
        print(f"FAIL: {row['case']} fails with {row['name']} planted, but not in the timing "
              f"check ({row['caught_by']})")
        return 1
    print(f"{row['case']} fails with {row['name']} planted, {len(caught)} reports such as")
    print("    " + caught[0])
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
