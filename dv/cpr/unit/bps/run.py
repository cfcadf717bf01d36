#!/usr/bin/env python3
"""Build the nyk_cpr_bps unit testbench, run its cases and compare every estimate with the reference."""
import argparse
import fcntl
import os
import re
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", "..", ".."))
BUILD = os.path.join(ROOT, "build", "cpr_unit", "bps")
sys.path.insert(0, HERE)
import reference  # noqa: E402

PAIR_W = 36
NCO_MIN = -256
NCO_MAX = 255
LEVEL_MAX = 63

# Case name: cycles, seed, and the odds of each kind of segment
CASES = {
    "steady": dict(cycles=30000, seed=11, gaps=0.1, resets=0.0, fast=0.1, modes=(6, 1, 0, 1, 1)),
    "gaps": dict(cycles=30000, seed=12, gaps=0.7, resets=0.0, fast=0.3, modes=(4, 3, 1, 1, 1)),
    "reset": dict(cycles=30000, seed=13, gaps=0.4, resets=0.25, fast=0.3, modes=(4, 2, 1, 1, 1)),
    "ties": dict(cycles=10000, seed=14, gaps=0.4, resets=0.05, fast=0.2, modes=(1, 0, 4, 3, 1)),
}
MODES = ("constellation", "uniform", "zero", "grid", "extreme")


def bench_sources(rtl):
    """The phase-search files in the unit file list, in its order, taken from rtl."""
    with open(os.path.join(ROOT, "rtl", "nyk_cpr_units.f")) as handle:
        names = [line.split()[0] for line in handle if line.strip() and not line.startswith("//")]
    files = [os.path.join(rtl, os.path.basename(name)) for name in names
             if os.path.basename(name).startswith("nyk_cpr_bps")]
    if not files or not all(os.path.exists(path) for path in files):
        raise SystemExit("FAIL: phase-search sources missing from rtl/nyk_cpr_units.f")
    return files + [os.path.join(HERE, "tb_nyk_cpr_bps.sv")]


def build(rtl, folder):
    os.makedirs(folder, exist_ok=True)
    binary = os.path.join(folder, "obj", "Vtb_nyk_cpr_bps")
    files = bench_sources(rtl)
    inputs = files + [os.path.join(ROOT, "rtl", "nyk_defs.vh"), os.path.abspath(__file__)]
    with open(os.path.join(folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(binary) and os.path.getmtime(binary) >= max(map(os.path.getmtime, inputs)):
            return binary
        command = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "tb_nyk_cpr_bps",
                   "-I" + os.path.join(ROOT, "rtl"), "--Mdir", os.path.join(folder, "obj"),
                   "-o", "Vtb_nyk_cpr_bps"] + files
        start = time.time()
        log_path = os.path.join(folder, "build.log")
        try:
            with open(log_path, "w") as log:
                code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, timeout=600)
        except (OSError, subprocess.TimeoutExpired) as error:
            raise SystemExit(f"FAIL: build of tb_nyk_cpr_bps did not finish: {error}")
        if code != 0:
            with open(log_path) as log:
                print(log.read()[-4000:])
            raise SystemExit("FAIL: build of tb_nyk_cpr_bps failed")
        print(f"built tb_nyk_cpr_bps in {time.time() - start:.0f} s")
    return binary


# STIMULUS

def segment_lengths(rng, cycles, shortest, longest):
    start = 0
    while start < cycles:
        length = int(rng.integers(shortest, longest + 1))
        yield start, min(start + length, cycles)
        start += length


def pack(x, y):
    """Two symbols per beat into the pair layout, X in the low 9 bits of each."""
    x = np.asarray(x, dtype=np.int64) & 0x1FF
    y = np.asarray(y, dtype=np.int64) & 0x1FF
    return x[:, 0] | (y[:, 0] << 9) | (x[:, 1] << 18) | (y[:, 1] << 27)


def settings(rng, cycles, fast_odds, values, draw):
    """A setting that holds for a while, moves up and down, and in some stretches changes every cycle."""
    out = np.zeros(cycles, dtype=np.int64)
    value = draw()
    for start, end in segment_lengths(rng, cycles, 20, 1500):
        if rng.random() < fast_odds:
            out[start:end] = rng.integers(0, values, end - start)
        else:
            value = draw() if rng.random() < 0.5 else int(np.clip(value + rng.integers(-2, 3), 0, values - 1))
            out[start:end] = value
    return out


def stimulus(case):
    rng = np.random.default_rng(case["seed"])
    cycles = case["cycles"]

    def draw_level():
        return int(rng.choice([0, 1, 2, 63, *rng.integers(8, 56, 6)]))

    level = settings(rng, cycles, case["fast"], LEVEL_MAX + 1, draw_level)
    window = settings(rng, cycles, case["fast"], reference.WINDOW_MAX + 1,
                      lambda: int(rng.integers(0, reference.WINDOW_MAX + 1)))

    # Valid beats: runs without gaps, random gaps and long pauses
    valid = np.ones(cycles, dtype=np.int64)
    for start, end in segment_lengths(rng, cycles, 30, 800):
        if rng.random() < case["gaps"]:
            if rng.random() < 0.5:
                valid[start:end] = rng.random(end - start) < rng.uniform(0.2, 0.9)
            else:
                pause = int(rng.integers(5, 40))
                valid[start:min(end, start + pause)] = 0

    # Resets of one to thirty cycles, the first in cycle 0
    rst = np.zeros(cycles, dtype=np.int64)
    rst[: int(rng.integers(1, 6))] = 1
    if case["resets"]:
        for start, end in segment_lengths(rng, cycles, 100, 1500):
            if start > 0 and rng.random() < case["resets"] * 4:
                rst[start:start + int(rng.integers(1, 31))] = 1
    rst = rst[:cycles]

    # Symbols, by segment
    x = np.zeros((cycles, 2), dtype=np.int64)
    y = np.zeros((cycles, 2), dtype=np.int64)
    odds = np.asarray(case["modes"], dtype=float)
    odds /= odds.sum()
    angle = rng.uniform(0, 2 * np.pi)
    for start, end in segment_lengths(rng, cycles, 50, 2000):
        count = end - start
        mode = MODES[rng.choice(len(MODES), p=odds)]
        if mode in ("constellation", "grid"):
            step = level[min(start + reference.LEVEL_DELAY, cycles - 1)]
            step = max(int(step + rng.integers(-3, 4)), 1) if mode == "constellation" else step
            points = rng.choice([-3, -1, 1, 3], size=(count, 2, 2)) * step
            if mode == "constellation":
                drift = np.cumsum(rng.normal(0, rng.choice([0.002, 0.02, 0.1]), count))
                phase = (angle + drift)[:, None]
                noise = rng.normal(0, rng.uniform(0, 0.3) * max(step, 1), (count, 2, 2))
                turned_x = points[..., 0] * np.cos(phase) - points[..., 1] * np.sin(phase) + noise[..., 0]
                turned_y = points[..., 0] * np.sin(phase) + points[..., 1] * np.cos(phase) + noise[..., 1]
                angle = float(phase[-1, 0]) + (rng.uniform(0, 2 * np.pi) if rng.random() < 0.2 else 0)
                points = np.stack([np.rint(turned_x), np.rint(turned_y)], axis=-1).astype(np.int64)
            x[start:end] = np.clip(points[..., 0], NCO_MIN, NCO_MAX)
            y[start:end] = np.clip(points[..., 1], NCO_MIN, NCO_MAX)
        elif mode == "uniform":
            x[start:end] = rng.integers(NCO_MIN, NCO_MAX + 1, (count, 2))
            y[start:end] = rng.integers(NCO_MIN, NCO_MAX + 1, (count, 2))
        elif mode == "extreme":
            x[start:end] = rng.choice([NCO_MIN, NCO_MIN + 1, -1, 0, NCO_MAX - 1, NCO_MAX], (count, 2))
            y[start:end] = rng.choice([NCO_MIN, NCO_MIN + 1, -1, 0, NCO_MAX - 1, NCO_MAX], (count, 2))
    data = pack(x, y)

    # Invalid beats carry arbitrary symbols
    garbage = rng.integers(0, 1 << PAIR_W, cycles, dtype=np.int64)
    data = np.where(valid == 1, data, garbage)
    return rst, valid, data, level, window


def write_case(folder, case):
    rst, valid, data, level, window = stimulus(case)
    expected_valid, expected_estimate, checked = reference.run(rst, valid, data, level, window)
    path = os.path.join(folder, "stimulus.txt")
    with open(path, "w") as handle:
        for cycle in range(len(rst)):
            handle.write(f"{rst[cycle]} {valid[cycle]} {data[cycle]:09x} {level[cycle]:02x} "
                         f"{window[cycle]:x} {int(cycle > 0)} {expected_valid[cycle]} "
                         f"{int(checked[cycle])} {expected_estimate[cycle]:x}\n")
    shown = checked & (expected_valid == 1)
    return path, int(shown.sum()), len(set(expected_estimate[shown].tolist()))


def run_case(binary, build_folder, name, case, timeout):
    folder = os.path.join(build_folder, name)
    os.makedirs(folder, exist_ok=True)
    path, valid_estimates, phases_seen = write_case(folder, case)
    log_path = os.path.join(folder, "sim.log")
    start = time.time()
    try:
        with open(log_path, "w") as log:
            code = subprocess.call([binary, f"+stimulus={path}"], stdout=log,
                                   stderr=subprocess.STDOUT, timeout=timeout, cwd=folder)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(f"case {name}: FAIL, simulation did not finish: {error}")
        return 0, 1
    with open(log_path) as log:
        text = log.read()
    for line in text.splitlines():
        if line.startswith("MISMATCH"):
            print(f"case {name}: {line}")
    result = re.search(r"RESULT (\d+) passed, (\d+) failed", text)
    if code != 0 or result is None:
        print(text[-2000:])
        print(f"case {name}: FAIL, simulation exit {code} without a result")
        return 0, 1
    passed, failed = int(result.group(1)), int(result.group(2))
    problems = []
    cycles = re.search(r"RESULT cycles (\d+)", text)
    if cycles is None or int(cycles.group(1)) != case["cycles"]:
        problems.append("the bench did not run every cycle of the stimulus")
    if failed:
        problems.append(f"{failed} mismatches")
    if valid_estimates < case["cycles"] // 10:
        problems.append(f"only {valid_estimates} valid estimates compared")
    if name != "ties" and phases_seen < reference.TEST_PHASES:
        problems.append(f"estimates cover only {phases_seen} test phases")
    verdict = "FAIL, " + ", ".join(problems) if problems else "ok"
    print(f"case {name}: {passed} checks passed, {failed} failed, {valid_estimates} valid estimates "
          f"over {phases_seen} phases, {time.time() - start:.1f} s: {verdict}")
    return passed, failed + (1 if problems and not failed else 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="*", default=list(CASES), help="cases to run (all by default)")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"),
                        help="folder to take the phase-search sources from, for example a copy with a planted bug")
    parser.add_argument("--build", default=BUILD, help="build and run folder")
    args = parser.parse_args()
    unknown = [name for name in args.cases if name not in CASES]
    if unknown:
        raise SystemExit(f"FAIL: unknown case {unknown[0]}")

    binary = build(os.path.abspath(args.rtl), os.path.abspath(args.build))
    passed = failed = 0
    for name in args.cases:
        case_passed, case_failed = run_case(binary, os.path.abspath(args.build), name, CASES[name], args.timeout)
        passed += case_passed
        failed += case_failed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
