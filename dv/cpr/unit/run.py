#!/usr/bin/env python3
"""Build the oscillator or rotator testbench in Verilator, run one case and check its trace."""
import argparse
import fcntl
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
BUILD = os.path.join(ROOT, "build", "cpr_unit")

UNITS = {
    "nco": ["rtl/nyk_cpr_sine_table.v", "rtl/nyk_cpr_nco.v"],
    "rotate": ["rtl/nyk_cpr_rotate_fix.v", "rtl/nyk_cpr_rotate.v"],
}
# Case: unit, mode of the testbench, options of the check
CASES = {
    "nco_random": ("nco", 0, []),
    "nco_ramp": ("nco", 1, []),
    "nco_quarter": ("nco", 2, ["--quarter"]),
    "rotate_random": ("rotate", 0, []),
    "rotate_tracker": ("rotate", 1, []),
    "rotate_fixed": ("rotate", 2, ["--fixed"]),
}


def build(unit):
    folder = os.path.join(BUILD, unit)
    os.makedirs(folder, exist_ok=True)
    top = f"tb_nyk_cpr_{unit}"
    sources = [os.path.join(ROOT, path) for path in UNITS[unit]]
    sources.append(os.path.join(HERE, f"{top}.sv"))
    binary = os.path.join(folder, "obj", top)
    inputs = sources + [os.path.join(ROOT, "rtl", "nyk_defs.vh"), os.path.abspath(__file__)]
    # Cases of one unit can run at once, so the build is done under a lock.
    with open(os.path.join(folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = max(os.path.getmtime(path) for path in inputs)
        if os.path.exists(binary) and os.path.getmtime(binary) >= newest:
            return binary
        command = ["verilator", "--binary", "--timing", "-j", "2",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", top,
                   "-I" + os.path.join(ROOT, "rtl"), "--Mdir", os.path.join(folder, "obj"),
                   "-o", top] + sources
        with open(os.path.join(folder, "build.log"), "w") as log:
            code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
        if code != 0:
            with open(os.path.join(folder, "build.log")) as log:
                print(log.read()[-4000:])
            raise SystemExit(f"FAIL: build of {top}")
    return binary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    unit, mode, options = CASES[args.case]
    binary = build(unit)
    out = os.path.join(BUILD, f"{args.case}_s{args.seed}")
    os.makedirs(out, exist_ok=True)
    trace = os.path.join(out, "trace.txt")
    if os.path.exists(trace):
        os.remove(trace)
    try:
        code = subprocess.call([binary, f"+mode={mode}", f"+trace={trace}",
                                f"+verilator+seed+{args.seed}"],
                               stdout=subprocess.DEVNULL, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        code = -1
    if code != 0 or not os.path.exists(trace):
        print(f"FAIL: simulation of {args.case} did not finish (exit {code})")
        return 1
    checked = subprocess.call([sys.executable, os.path.join(HERE, f"check_{unit}.py"), trace]
                              + options)
    print(("PASS" if checked == 0 else "FAIL") + f": {args.case} seed {args.seed}")
    return checked


if __name__ == "__main__":
    sys.exit(main())
