#!/usr/bin/env python3
"""Build a carrier-phase recovery unit bench, then prepare, simulate and check one case."""
import argparse
import fcntl
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
BUILD = os.path.join(ROOT, "build", "cpr_unit")
UNITS = {"phase": ["nyk_cpr_phase.v"]}


def build(unit):
    folder = os.path.join(BUILD, unit)
    os.makedirs(folder, exist_ok=True)
    files = [os.path.join(ROOT, "rtl", name) for name in UNITS[unit]]
    files.append(os.path.join(HERE, unit, f"tb_nyk_cpr_{unit}.sv"))
    binary = os.path.join(folder, "obj", f"Vtb_nyk_cpr_{unit}")
    inputs = files + [os.path.join(ROOT, "rtl", "nyk_defs.vh"), os.path.abspath(__file__)]
    with open(os.path.join(folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = max(os.path.getmtime(path) for path in inputs)
        if not os.path.exists(binary) or os.path.getmtime(binary) < newest:
            compile_bench(unit, folder, files)
    return binary


def compile_bench(unit, folder, files):
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "--top-module", f"tb_nyk_cpr_{unit}",
               "-I" + os.path.join(ROOT, "rtl"), "--Mdir", os.path.join(folder, "obj"),
               "-o", f"Vtb_nyk_cpr_{unit}"] + files
    with open(os.path.join(folder, "build.log"), "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    if code != 0:
        with open(os.path.join(folder, "build.log")) as log:
            print(log.read()[-4000:])
        raise SystemExit(f"FAIL: build of tb_nyk_cpr_{unit} failed")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", choices=sorted(UNITS))
    parser.add_argument("case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    binary = build(args.unit)
    out = os.path.join(BUILD, args.unit, f"{args.case}_s{args.seed}")
    os.makedirs(out, exist_ok=True)
    for stale in ("result.txt", "sim.log"):
        if os.path.exists(os.path.join(out, stale)):
            os.remove(os.path.join(out, stale))
    unit_dir = os.path.join(HERE, args.unit)
    subprocess.check_call([sys.executable, os.path.join(unit_dir, "prep.py"), "--case",
                           args.case, "--out", out, "--seed", str(args.seed)])
    with open(os.path.join(out, "sim.log"), "w") as log:
        try:
            code = subprocess.call([binary, f"+data={out}"], stdout=log,
                                   stderr=subprocess.STDOUT, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            code = -1
    if code != 0:
        with open(os.path.join(out, "sim.log")) as log:
            print(log.read()[-3000:])
        print(f"FAIL: simulation exit {code}")
        return 1
    return subprocess.call([sys.executable, os.path.join(unit_dir, "check.py"), "--out", out])


if __name__ == "__main__":
    sys.exit(main())
