#!/usr/bin/env python3
"""Build a unit testbench once per lifting size, then prepare, simulate and check one case."""
import argparse
import fcntl
import glob
import os
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
BUILD = os.path.join(ROOT, "build", "unit")
SHARED_RTL = ["nyk_code_table.v", "nyk_ram_1r1w.v", "nyk_crc16.v", "nyk_scrambler.v"]
UNIT_SHARED_RTL = {"est": []}
COVERAGE = os.environ.get("NYK_COVERAGE")


def sources(unit):
    rtl = os.path.join(ROOT, "rtl")
    unit_files = sorted(glob.glob(os.path.join(rtl, f"nyk_{unit}*.v")))
    if not unit_files:
        raise SystemExit(f"FAIL: no RTL for nyk_{unit} in rtl/")
    shared = UNIT_SHARED_RTL.get(unit, SHARED_RTL)
    files = unit_files + [os.path.join(rtl, name) for name in shared]
    checker = os.path.join(ROOT, "dv", "checkers", f"nyk_{unit}_checker.sv")
    needs_bind = False
    if os.path.exists(checker):
        files.append(checker)
        with open(checker) as handle:
            needs_bind = f"bind nyk_{unit} " not in handle.read()
    if any("nyk_ram_1r1w " in open(path).read() for path in unit_files):
        files.append(os.path.join(ROOT, "dv", "checkers", "nyk_ram_checker.sv"))
        files.append(os.path.join(ROOT, "dv", "checkers", "nyk_ram_bind.sv"))
    files.append(os.path.join(HERE, unit, f"tb_nyk_{unit}.sv"))
    return files, needs_bind


def bind_file(unit, folder):
    """The unit checker bound into the unit, as the top-level bind file does."""
    path = os.path.join(folder, f"nyk_{unit}_bind.sv")
    text = f"bind nyk_{unit} nyk_{unit}_checker #(.LIFT(LIFT)) u_nyk_{unit}_checker (.*);\n"
    if not os.path.exists(path) or open(path).read() != text:
        with open(path, "w") as handle:
            handle.write(text)
    return path


def build(unit, lift):
    folder = os.path.join(BUILD, f"{unit}_z{lift}" + ("_cov" if COVERAGE else ""))
    os.makedirs(folder, exist_ok=True)
    binary = os.path.join(folder, "obj", f"Vtb_nyk_{unit}")
    files, needs_bind = sources(unit)
    if needs_bind:
        files.append(bind_file(unit, folder))
    inputs = files + [os.path.join(ROOT, "rtl", "nyk_defs.vh"), os.path.abspath(__file__)]
    with open(os.path.join(folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = max(os.path.getmtime(path) for path in inputs)
        if os.path.exists(binary) and os.path.getmtime(binary) >= newest:
            return binary
        command = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--top-module", f"tb_nyk_{unit}", f"-GLIFT={lift}", f"+define+NYK_LIFT={lift}",
                   "-I" + os.path.join(ROOT, "rtl"), "--Mdir", os.path.join(folder, "obj"),
                   "-o", f"Vtb_nyk_{unit}"] + files
        if COVERAGE:
            command += ["--coverage-line", "--coverage-user"]
        start = time.time()
        with open(os.path.join(folder, "build.log"), "w") as log:
            code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
        if code != 0:
            with open(os.path.join(folder, "build.log")) as log:
                print(log.read()[-4000:])
            raise SystemExit(f"FAIL: build of tb_nyk_{unit} at LIFT={lift} failed")
        print(f"built tb_nyk_{unit} at LIFT={lift} in {time.time() - start:.0f} s")
    return binary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", choices=["dec", "sync", "est"])
    parser.add_argument("case")
    parser.add_argument("--lift", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    binary = build(args.unit, args.lift)
    out = os.path.join(BUILD, f"{args.unit}_z{args.lift}" + ("_cov" if COVERAGE else ""), args.case)
    os.makedirs(out, exist_ok=True)
    for stale in ("result.txt", "sim.log"):
        if os.path.exists(os.path.join(out, stale)):
            os.remove(os.path.join(out, stale))
    unit_dir = os.path.join(HERE, args.unit)
    python = sys.executable
    subprocess.check_call([python, os.path.join(unit_dir, "prep.py"), "--lift", str(args.lift),
                           "--case", args.case, "--out", out, "--seed", str(args.seed)])
    run_args = [binary, f"+data={out}", f"+verilator+seed+{args.seed}"]
    if COVERAGE:
        os.makedirs(COVERAGE, exist_ok=True)
        data = f"{args.unit}_z{args.lift}_{args.case}_s{args.seed}.dat"
        run_args.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, data)}")
    start = time.time()
    with open(os.path.join(out, "sim.log"), "w") as log:
        try:
            code = subprocess.call(run_args, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=args.timeout)
        except subprocess.TimeoutExpired:
            code = -1
    with open(os.path.join(out, "sim.log")) as log:
        text = log.read()
    print(text[-3000:])
    print(f"simulation {time.time() - start:.1f} s, exit {code}")
    if code != 0:
        print("FAIL: simulation did not finish cleanly")
    checked = subprocess.call([python, os.path.join(unit_dir, "check.py"), "--out", out])
    return 0 if code == 0 and checked == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
