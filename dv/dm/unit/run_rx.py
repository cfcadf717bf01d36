#!/usr/bin/env python3
import argparse
import fcntl
import importlib
import os
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "model"))

UNITS = {
    "deframe": (["rtl/nyk_ram_1r1w.v", "rtl/nyk_dm_deframe.v"], "deframe_case"),
    "out": (["rtl/nyk_ram_1r1w.v", "rtl/nyk_dm_size_table.v", "rtl/nyk_dm_out_pack.v",
             "rtl/nyk_dm_out.v"], "out_case"),
    "rx": (["rtl/nyk_ram_1r1w.v", "rtl/nyk_dm_inverse_table.v", "rtl/nyk_dm_size_table.v",
            "rtl/nyk_dm_normalize.v", "rtl/nyk_dm_issue.v", "rtl/nyk_dm_dematch_lane.v",
            "rtl/nyk_dm_dematch_index.v", "rtl/nyk_dm_dematch.v", "rtl/nyk_dm_deframe.v",
            "rtl/nyk_dm_out_pack.v", "rtl/nyk_dm_out.v"], "rx_case"),
}
COVERAGE = os.environ.get("NYK_COVERAGE")
SECOND_SIM = os.environ.get("NYK_SECOND_SIM", os.path.join(ROOT, "tools", "sim_top.sh"))


def build_dir():
    base = os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build"))
    return os.path.join(base, "dm_unit")


def build(unit, lift):
    folder = os.path.join(build_dir(), f"{unit}_z{lift}" + ("_cov" if COVERAGE else ""))
    os.makedirs(folder, exist_ok=True)
    top = f"tb_nyk_dm_{unit}"
    sources = [os.path.join(ROOT, path) for path in UNITS[unit][0]]
    sources.append(os.path.join(HERE, f"{top}.sv"))
    binary = os.path.join(folder, "obj", top)
    inputs = sources + [os.path.join(ROOT, "rtl", "nyk_defs.vh"), os.path.abspath(__file__)]
    with open(os.path.join(folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = max(os.path.getmtime(path) for path in inputs)
        if os.path.exists(binary) and os.path.getmtime(binary) >= newest:
            return binary
        command = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", top,
                   f"-GLIFT={lift}", f"+define+NYK_LIFT={lift}",
                   "-I" + os.path.join(ROOT, "rtl"), "--Mdir", os.path.join(folder, "obj"),
                   "-o", top] + sources
        if COVERAGE:
            command += ["--coverage-line", "--coverage-user"]
        with open(os.path.join(folder, "build.log"), "w") as log:
            code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
        if code != 0:
            with open(os.path.join(folder, "build.log")) as log:
                print(log.read()[-4000:])
            raise SystemExit(f"FAIL: build of {top} at LIFT={lift}")
    return binary


def second_command(unit, lift, folder):
    """The second simulator compiles and runs in one step, from unknown values."""
    top = f"tb_nyk_dm_{unit}"
    sources = os.path.join(folder, "sources.f")
    with open(sources, "w") as handle:
        handle.write("+incdir+" + os.path.join(ROOT, "rtl") + "\n")
        for path in UNITS[unit][0]:
            handle.write(os.path.join(ROOT, path) + "\n")
        handle.write(os.path.join(HERE, f"{top}.sv") + "\n")
    return ["bash", SECOND_SIM, "--top", top, "--lift", str(lift), "--list", sources,
            "--define", f"NYK_LIFT={lift}", "--"]


def run_case(unit, lift, seed, timeout, second=False):
    case = importlib.import_module(UNITS[unit][1])
    folder = os.path.join(build_dir(), f"{unit}_z{lift}_s{seed}" + ("_second" if second else ""))
    os.makedirs(folder, exist_ok=True)
    if second:
        command = second_command(unit, lift, folder)
    else:
        command = [build(unit, lift)]
    stimulus = os.path.join(folder, "stimulus.txt")
    trace = os.path.join(folder, "trace.txt")
    lines, expected = case.generate(lift, seed)
    with open(stimulus, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    if os.path.exists(trace):
        os.remove(trace)
    command += [f"+stimulus={stimulus}", f"+trace={trace}"]
    if COVERAGE and not second:
        os.makedirs(COVERAGE, exist_ok=True)
        command.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, f'dm_{unit}_z{lift}_s{seed}.dat')}")
    try:
        with open(os.path.join(folder, "sim.log"), "w") as log:
            code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        code = -1
    if code != 0 or not os.path.exists(trace):
        return [f"simulation did not finish (exit {code})"], {}
    with open(trace) as handle:
        return case.check(handle.readlines(), expected)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", choices=sorted(UNITS))
    parser.add_argument("--lift", type=int, action="append", choices=(32, 64, 128, 256))
    parser.add_argument("--seed", type=int, action="append")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--simulator", choices=("verilator", "second"), default="verilator",
                        help="second: the team's four-state simulator, through tools/, from unknown values")
    args = parser.parse_args()

    failed = False
    for lift in args.lift or [256, 32]:
        for seed in args.seed or [1]:
            start = time.time()
            errors, seen = run_case(args.unit, lift, seed, args.timeout,
                                    args.simulator == "second")
            summary = " ".join(f"{name}={value}" for name, value in sorted(seen.items()))
            status = "FAIL" if errors else "PASS"
            print(f"{status}: {args.unit} LIFT={lift} seed {seed} {args.simulator} "
                  f"({time.time() - start:.0f} s) {summary}")
            for line in errors[:20]:
                print("  " + line)
            if len(errors) > 20:
                print(f"  ... {len(errors) - 20} more")
            failed |= bool(errors)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
