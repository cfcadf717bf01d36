#!/usr/bin/env python3
"""Build the frame tracker's unit testbench, run its cases and compare every cycle with the reference."""
import argparse
import os
import subprocess
import sys
import time

import reference

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(HERE))))
BUILD = os.path.join(ROOT, "build", "unit", "cpr_frame")
SOURCES = ["dv/tb/nyk_tb_pkg.sv", "rtl/nyk_crc16.v", "rtl/nyk_cpr_frame_match.v",
           "rtl/nyk_cpr_frame_word.v", "rtl/nyk_cpr_frame_track.v", "rtl/nyk_cpr_frame.v",
           "dv/cpr/unit/frame/tb_nyk_cpr_frame.sv"]
SHOWN = 10

TURNS = {f"candidate_turns_{axis}{turns}": 1 for axis in "xy" for turns in range(4)}

# Behaviours each case must reach, counted by the reference
CASES = {
    "acquire_data": dict(TURNS, acquired=16, candidate_fill0=16, candidate_slot0=1,
                         candidate_slot2=1, word_boundary_turned=8),
    "acquire_fill": dict(TURNS, acquired=16, candidate_fill1=16, word_boundary_turned=8),
    "confirm_fail": {"confirmation_failed": 3, "acquired": 3},
    "slip": {"slip_x1": 1, "slip_x2": 1, "slip_x3": 1, "slip_y1": 1, "slip_y2": 1, "slip_y3": 1,
             "slip_both": 1},
    "slip_word_failed": {"slip_uncorrected_word": 3, "word_failed": 3, "search_found": 3,
                         "slip_both": 1},
    "search": {"search_found": 4, "search_found_other_rate": 1, "pending_accepted": 1,
               "missed_search": 1, "countdown": 1, "word_failed": 4},
    "missed_word": {"missed_known": 5, "missed_near_turns": 3, "missed_word_accepted": 2,
                    "missed_word_failed": 3, "missed_word_pending": 1, "pending_accepted": 1,
                    "slip_uncorrected_other_reading": 3},
    "loss": {"lock_lost": 2, "missed_known": 2, "missed_search": 8, "acquired": 3},
    "hunt_correct": {"candidate_blocked": 1, "slip_uncorrected_disabled": 2, "lock_lost": 1,
                     "acquired": 2},
    "header_gaps": {"header_age_long": 4, "header_age_saturated": 1, "acquired": 2},
    "random": {"candidate": 2, "search_found": 1},
}


def build():
    """The wide unrolled logic compiles slowly, so the model is built without optimization.
    The cases still run in seconds."""
    binary = os.path.join(BUILD, "obj", "Vtb_nyk_cpr_frame")
    files = [os.path.join(ROOT, name) for name in SOURCES]
    inputs = files + [os.path.join(ROOT, "rtl", "nyk_defs.vh"), os.path.abspath(__file__)]
    newest = max(os.path.getmtime(path) for path in inputs)
    if os.path.exists(binary) and os.path.getmtime(binary) >= newest:
        return binary
    os.makedirs(BUILD, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "--top-module", "tb_nyk_cpr_frame",
               "-I" + os.path.join(ROOT, "rtl"), "--Mdir", os.path.join(BUILD, "obj"),
               "-o", "Vtb_nyk_cpr_frame", "--output-split", "3000", "--output-split-cfuncs", "3000",
               "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"] + files
    start = time.time()
    with open(os.path.join(BUILD, "build.log"), "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT,
                               env=dict(os.environ, TMPDIR="/tmp"))
    if code != 0:
        with open(os.path.join(BUILD, "build.log")) as log:
            print(log.read()[-4000:])
        raise SystemExit("FAIL: build of tb_nyk_cpr_frame failed")
    print(f"built tb_nyk_cpr_frame in {time.time() - start:.0f} s")
    return binary


def read_outputs(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                rows.append(dict(zip(reference.OUTPUTS, (int(value) for value in fields[1:]))))
    return rows


def run_case(binary, name, seed, timeout):
    folder = os.path.join(BUILD, f"{name}_s{seed}")
    os.makedirs(folder, exist_ok=True)
    for stale in ("frame_in.trc", "frame_out.trc"):
        if os.path.exists(os.path.join(folder, stale)):
            os.remove(os.path.join(folder, stale))
    with open(os.path.join(folder, "sim.log"), "w") as log:
        try:
            code = subprocess.call([binary, f"+case={name}", f"+seed={seed}", f"+out={folder}"],
                                   stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            code = -1
    if code != 0:
        with open(os.path.join(folder, "sim.log")) as log:
            print(log.read()[-2000:])
        return False, f"simulation exit {code}"
    cycles = reference.read_inputs(os.path.join(folder, "frame_in.trc"))
    seen = read_outputs(os.path.join(folder, "frame_out.trc"))
    expected, coverage = reference.run(cycles)
    if len(seen) != len(expected) or not seen:
        return False, f"{len(seen)} output cycles for {len(expected)} input cycles"

    mismatches = 0
    for cycle, (want, got) in enumerate(zip(expected, seen)):
        for field in reference.OUTPUTS:
            if want[field] != got[field]:
                mismatches += 1
                if mismatches <= SHOWN:
                    print(f"  {name}: cycle {cycle}, {field}: expected {want[field]}, seen {got[field]}")
    decisions = sum(out["decision_valid"] for out in expected)
    missing = [f"{key} {coverage.get(key, 0)} < {least}"
               for key, least in CASES[name].items() if coverage.get(key, 0) < least]
    summary = (f"{len(expected)} cycles, {decisions} decisions, "
               + ", ".join(f"{key} {coverage[key]}" for key in sorted(coverage)))
    print(f"  {name}: {summary}")
    if mismatches:
        return False, f"{mismatches} mismatched fields"
    if decisions == 0:
        return False, "no decision compared"
    if missing:
        return False, "not reached: " + "; ".join(missing)
    return True, "outputs match"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="*", help="cases to run, all by default")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=120)
    args = parser.parse_args()
    names = args.cases or list(CASES)
    unknown = [name for name in names if name not in CASES]
    if unknown:
        raise SystemExit(f"FAIL: unknown case {' '.join(unknown)}")

    binary = build()
    passed = failed = 0
    for name in names:
        start = time.time()
        ok, reason = run_case(binary, name, args.seed, args.timeout)
        print(f"{'PASS' if ok else 'FAIL'} {name} ({reason}, {time.time() - start:.1f} s)")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
