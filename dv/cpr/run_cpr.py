#!/usr/bin/env python3
"""Build the carrier-phase recovery testbench, run one case and check it."""
import argparse
import fcntl
import hashlib
import json
import math
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
sys.path.insert(0, HERE)

import cpr_targets  # noqa: E402
from run_top import SECOND_SIM, file_list  # noqa: E402
from regs_header import RegisterHeader  # noqa: E402

BUILD_ROOT = os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build"))
COVERAGE = os.environ.get("NYK_COVERAGE")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
CHECKER_LIST = os.path.join(ROOT, "dv", "checkers", "nyk_cpr_checkers.f")
MODEL_CHECK = os.path.join(ROOT, "dv", "scripts", "cpr_check.py")
COUNTERS = ["CANDIDATES", "ACQUISITIONS", "HEADERS_FOUND", "HEADERS_MISSED",
            "CONTROL_WORDS_FAILED", "SLIPS_X", "SLIPS_Y", "LOCKS_LOST"]


# BUILD
def source_lists(system, rtl_list, log, checkers=True, check_sources=True):
    """The design, checker and testbench file lists, or None when one is missing."""
    if system:
        lists = [rtl_list, os.path.join(ROOT, "rtl", "nyk_fec_z256.f")]
        tb_list = os.path.join(HERE, "tb", "system_tb.f")
    else:
        lists = [rtl_list]
        tb_list = os.path.join(HERE, "tb", "tb.f")
    for item in lists:
        if not os.path.exists(item):
            log(f"missing file list {os.path.relpath(item, ROOT)}")
            return None
        if not check_sources:
            continue
        missing = [path for path in file_list(item) if not os.path.exists(path)]
        if missing:
            log("missing sources: " + ", ".join(os.path.relpath(p, ROOT) for p in missing))
            return None
    if not checkers:
        log("note: building without the bound checkers")
    elif os.path.exists(CHECKER_LIST):
        lists.append(CHECKER_LIST)
    else:
        log("note: no checker list for the block, building without bound checkers")
    lists.append(tb_list)
    return lists


def build(system, rtl_list, build_root, log):
    """Compile once per source hash and reuse the binary while nothing changed."""
    # The system bench keeps the build of the test suite even under coverage, because a
    # coverage build of the codec at full size takes many minutes and counts nothing new.
    coverage = COVERAGE and not system
    lists = source_lists(system, rtl_list, log)
    if lists is None:
        return None
    top = "nyk_cpr_system_tb" if system else "nyk_cpr_tb"
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
               "--timescale", "1ns/1ps",
               "--x-assign", "unique", "--x-initial", "unique",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", top]
    if coverage:
        # Coverage makes one evaluation function too large for the compiler at its
        # usual optimisation, so it is split and built at -O1.
        command += ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "2000",
                    "-MAKEFLAGS", "OPT_FAST=-O1"]
    for item in lists:
        command += ["-f", os.path.relpath(item, ROOT)]

    digest = hashlib.sha256(" ".join(command).encode())
    for item in lists:
        for source in [item] + file_list(item):
            digest.update(source.encode())
            with open(source, "rb") as handle:
                digest.update(handle.read())
    digest = digest.hexdigest()

    folder = "system" if system else "block"
    if not os.path.abspath(rtl_list).startswith(os.path.join(ROOT, "rtl")):
        folder += "_" + os.path.splitext(os.path.basename(rtl_list))[0]
    if coverage:
        folder += "_cov"
    folder = os.path.join(build_root, "cpr", folder)
    os.makedirs(folder, exist_ok=True)
    binary = os.path.join(folder, "obj", "sim")
    stamp = os.path.join(folder, "stamp")
    with open(os.path.join(folder, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(binary) and os.path.exists(stamp):
            with open(stamp) as handle:
                if handle.read().strip() == digest:
                    return binary
        start = time.time()
        log(f"building {top}")
        result = subprocess.run(command + ["-Mdir", os.path.join(folder, "obj"), "-o", "sim"],
                                cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, env=dict(os.environ, TMPDIR="/tmp"))
        with open(os.path.join(folder, "build.log"), "w") as handle:
            handle.write(result.stdout)
        if result.returncode != 0:
            log("build failed:\n" + "\n".join(result.stdout.splitlines()[-30:]))
            return None
        with open(stamp, "w") as handle:
            handle.write(digest + "\n")
        log(f"built in {time.time() - start:.0f} s")
    return binary


def second_command(system, rtl_list, seed, start, run_dir, log, checkers=True):
    """Command line of the second simulator, which compiles and runs in one step.

    The design starts from unknown values, or from values drawn by its own seed,
    and the testbench adds its checks that every control output is known.
    """
    # A list for the second simulator may hold its options, and the simulator
    # stops on a missing source itself.
    lists = source_lists(system, rtl_list, log, checkers, check_sources=False)
    if lists is None:
        return None
    top = "nyk_cpr_system_tb" if system else "nyk_cpr_tb"
    command = ["bash", SECOND_SIM, "--top", top, "--design", "nyk_cpr", "--lift", "",
               "--seed", str(seed),
               "--start", start, "--define", "NYK_TB_UNKNOWN_START"]
    for item in lists:
        command += ["--list", os.path.relpath(item, ROOT)]
    return command + ["--", f"+scenario={os.path.join(run_dir, 'scenario.txt')}",
                      f"+out={run_dir}"]


# SCENARIO
class Registers:
    """Register names of sw/nyk_cpr_regs.h, given without their NYK_CPR_ prefix."""

    def __init__(self):
        self.header = RegisterHeader(os.path.join(ROOT, "sw", "nyk_cpr_regs.h"))

    def resolve(self, token):
        token = str(token)
        value = 0
        for part in token.split("|"):
            if all(c in "0123456789abcdefABCDEF" for c in part):
                value |= int(part, 16)
            else:
                value |= self.header.value("NYK_CPR_" + part)
        return value


def positioned(section, key, value):
    """A channel setting is a number from the start or a list of [frame, offset, ...]."""
    if isinstance(value, list):
        return value
    return [[-1, 0, value]]


def firmware_operations(case, registers):
    operations = [list(item) for item in case.get("fw", [])]
    every = case.get("status_every")
    if every:
        for cycle in range(every, case["cycles"] - 100, every):
            for name in ("STATUS", "PHASE", "FREQUENCY"):
                operations.append([cycle, "read", name])
    for cycle in case.get("counters", []):
        operations.append([cycle, "write", "COUNTER_CONTROL", "COUNTER_SNAPSHOT"])
        for name in COUNTERS:
            operations.append([cycle + 1, "read", name])
    out = []
    for operation in operations:
        item = [operation[0], operation[1]]
        widths = [3, 8, 8 if operation[1] in ("read", "rx") else 1]
        for index, field in enumerate(operation[2:]):
            if index < 3:
                item.append(f"{registers.resolve(field):0{widths[index]}x}")
            else:
                item.append(field)
        out.append(item)
    out.sort(key=lambda op: op[0])
    return out


def scenario_lines(case, registers):
    lines = [f"seed {case.get('seed', 1)}", f"cycles {case['cycles']}",
             f"level {case.get('level', 32)}"]
    peer = dict(case.get("peer", {}))
    peer.setdefault("frames", math.ceil(case["cycles"] / 456) + 1)
    for key, value in peer.items():
        if isinstance(value, list):
            for item in value:
                lines.append(f"peer.{key} " + " ".join(str(f) for f in item))
        else:
            lines.append(f"peer.{key} {value}")
    for key, value in case.get("line", {}).items():
        if isinstance(value, list):
            for item in value:
                lines.append(f"line.{key} " + " ".join(str(f) for f in item))
        else:
            lines.append(f"line.{key} {value}")

    chan = case.get("chan", {})
    for key in ("esn0", "linewidth", "frequency", "level"):
        if key in chan:
            for frame, offset, value in positioned("chan", key, chan[key]):
                lines.append(f"chan.event {frame} {offset} {key} xy {value} 0")
    for key in ("phase", "step"):
        for frame, offset, polarization, value in chan.get(key, []):
            lines.append(f"chan.event {frame} {offset} {key} {polarization} {value} 0")
    for key in ("zero", "saturate"):
        for frame, offset, count in chan.get(key, []):
            lines.append(f"chan.event {frame} {offset} {key} xy 0 {count}")
    for frame, offset, axis, value in chan.get("force", []):
        lines.append(f"chan.force {frame} {offset} {axis} {value}")
    for frame, offset, length in chan.get("gap", []):
        lines.append(f"chan.gap {frame} {offset} {length}")
    for key in ("gap_probability", "gap_max"):
        if key in chan:
            lines.append(f"chan.{key} {chan[key]}")

    for key, value in case.get("firmware", {}).items():
        if key.endswith("address"):
            value = registers.resolve(value)
        elif key.endswith("data"):
            value = registers.resolve(value)
        lines.append(f"fw.{key} {value}")
    for operation in firmware_operations(case, registers):
        lines.append("fw " + " ".join(str(f) for f in operation))
    for cycle, length in case.get("rst", []):
        lines.append(f"rst {cycle} {length}")
    for key, value in case.get("system", {}).items():
        lines.append(f"system.{key} {value}")
    return lines


# RESULTS
class Checks:
    """The result line of every check of the run, in the format that
    dv/run_tests.py reads to scope a known failure to its checks."""

    def __init__(self, names):
        self.names = list(names)
        self.passed = {}
        print("CHECK-PLAN " + " ".join(self.names), flush=True)

    def report(self, name, passed, detail=""):
        self.passed[name] = passed
        line = f"CHECK {name} {'PASS' if passed else 'FAIL'}"
        if detail:
            line += " " + " ".join(str(detail).split())
        print(line, flush=True)

    def finish(self, reason):
        """Fail every check not reported yet, close the list and give the exit code."""
        for name in self.names:
            if name not in self.passed:
                self.report(name, False, reason)
        print("CHECK-END", flush=True)
        return 0 if all(self.passed.values()) else 1


def simulation_result(code, text, system):
    """Whether the simulation passed, and why not."""
    problems = []
    if code == 124:
        problems.append("time-out")
    elif code != 0:
        problems.append(f"exit {code}")
    for tag in ("TB_RESULT", "SYSTEM_RESULT") if system else ("TB_RESULT",):
        found = re.findall(rf"\b{tag} errors=(\d+)\b", text)
        if len(found) != 1:
            problems.append(f"{len(found)} {tag} lines")
        elif int(found[0]):
            problems.append(f"{tag} errors={found[0]}")
    return not problems, ", ".join(problems)


# MAIN
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="case name in dv/tests/cases or a path to a case file")
    parser.add_argument("--rtl-list", default=None,
                        help="design file list (default rtl/nyk_cpr.f, or rtl/nyk_cpr_units.f "
                             "beside the codec for a system case)")
    parser.add_argument("--build-dir", default=BUILD_ROOT)
    parser.add_argument("--simulator", choices=("verilator", "second"), default="verilator",
                        help="second: the four-state simulator, through tools/")
    parser.add_argument("--start", default="x",
                        help="start state of the design in the second simulator: x, random "
                             "or random:SEED")
    parser.add_argument("--no-checkers", action="store_true",
                        help="leave the bound checkers out (netlist runs)")
    parser.add_argument("--no-model", action="store_true",
                        help="leave out the comparison with the model (bring-up only, the "
                             "result is then never a pass)")
    args = parser.parse_args()

    path = args.case if os.path.exists(args.case) else os.path.join(CASES, args.case + ".json")
    with open(path) as handle:
        case = json.load(handle)
    name = os.path.splitext(os.path.basename(path))[0]
    system = "system" in case
    default_list = "nyk_cpr_units.f" if system else "nyk_cpr.f"
    rtl_list = os.path.abspath(args.rtl_list or os.path.join(ROOT, "rtl", default_list))
    build_root = os.path.abspath(args.build_dir)
    second = args.simulator == "second"
    # Runs of the second simulator on another design list keep their own folders.
    run_name = name
    if second and not rtl_list.startswith(os.path.join(ROOT, "rtl")):
        run_name += "_" + os.path.splitext(os.path.basename(rtl_list))[0]
    if second and args.start != "x":
        run_name += "_random"
    run_dir = os.path.join(build_root, "cpr", "runs_second" if second else "runs", run_name)
    if os.path.isdir(run_dir):
        shutil.rmtree(run_dir)
    os.makedirs(run_dir)

    def log(message):
        print(f"[{name}] {message}", flush=True)

    checks = Checks(["simulation", "model"] + (["cover"] if COVERAGE else [])
                    + cpr_targets.planned_checks(case))
    if second:
        command = second_command(system, rtl_list, case.get("seed", 1), args.start, run_dir, log,
                                 not args.no_checkers)
        if command is None:
            log("FAIL: no file list")
            return checks.finish("not run, no file list")
        log(f"second simulator, start state {args.start}")
    else:
        binary = build(system, rtl_list, build_root, log)
        if binary is None:
            log("FAIL: no simulator binary")
            return checks.finish("not run, no simulator binary")

    registers = Registers()
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "scripts", "code_table.py"),
                    os.path.join(ROOT, "model", "code_table.txt"),
                    os.path.join(run_dir, "code_table.txt")], check=True)
    lines = scenario_lines(case, registers)
    lines.append(f"code_table {os.path.join(run_dir, 'code_table.txt')}")
    with open(os.path.join(run_dir, "scenario.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(run_dir, "cpr_case.json"), "w") as handle:
        json.dump(case, handle, indent=1)

    if not second:
        command = [binary, f"+scenario={os.path.join(run_dir, 'scenario.txt')}",
                   f"+out={run_dir}", f"+verilator+seed+{case.get('seed', 1)}",
                   "+verilator+rand+reset+2"]
    if COVERAGE and system and not second:
        log("system bench run without line coverage, on the build of the test suite")
    elif COVERAGE and not second:
        os.makedirs(COVERAGE, exist_ok=True)
        command.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, 'cpr_' + name + '.dat')}")
    start = time.time()
    with open(os.path.join(run_dir, "sim.log"), "w") as sim_log:
        try:
            sim = subprocess.run(command, cwd=ROOT if second else run_dir, stdout=sim_log,
                                 stderr=subprocess.STDOUT, timeout=case.get("timeout", 300))
            sim_code = sim.returncode
        except subprocess.TimeoutExpired:
            sim_code = 124
    with open(os.path.join(run_dir, "sim.log")) as handle:
        sim_text = handle.read()
    errors = [l for l in sim_text.splitlines() if "ERROR" in l or "%Error" in l]
    for line in errors[:20]:
        log("sim: " + line)
    sim_ok, sim_detail = simulation_result(sim_code, sim_text, system)
    detail = "time-out" if sim_code == 124 else f"exit {sim_code}"
    log(f"simulation {'passed' if sim_ok else 'FAILED'} ({detail}, {time.time() - start:.0f} s)")
    checks.report("simulation", sim_ok, "; ".join([sim_detail] + errors[:1]) if not sim_ok else "")

    if args.no_model:
        log("model comparison left out")
        checks.report("model", False, "left out")
    elif not os.path.exists(MODEL_CHECK):
        log("FAILED: model comparison dv/scripts/cpr_check.py not found")
        checks.report("model", False, "dv/scripts/cpr_check.py not found")
    else:
        check = subprocess.run([sys.executable, MODEL_CHECK, run_dir], cwd=ROOT,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        print(check.stdout, end="", flush=True)
        model_ok = check.returncode == 0 and "cpr_check: PASS" in check.stdout.splitlines()
        log(f"model comparison {'passed' if model_ok else 'FAILED'}")
        summary = [l for l in check.stdout.splitlines() if l.startswith("cpr_check:")]
        checks.report("model", model_ok,
                      "" if model_ok else (summary[-1] if summary else f"exit {check.returncode}"))

    if COVERAGE:
        cover = subprocess.run([sys.executable, os.path.join(HERE, "cpr_cover.py"), run_dir,
                                "--out", os.path.join(COVERAGE, f"cpr_{name}.cover.json")],
                               cwd=ROOT)
        log(f"cover points {'counted' if cover.returncode == 0 else 'NOT counted'}")
        checks.report("cover", cover.returncode == 0)

    if sim_ok:
        failures = cpr_targets.check_run(run_dir, case, log)
        failed = [check for check, messages in failures.items() if messages]
        log(f"target checks {'FAILED: ' + ', '.join(failed) if failed else 'passed'}")
        for check, messages in failures.items():
            more = f" (and {len(messages) - 1} more)" if len(messages) > 1 else ""
            checks.report(check, not messages, messages[0] + more if messages else "")
    else:
        log("target checks not run")

    code = checks.finish("not run, the simulation failed")
    log("PASS" if code == 0 else "FAIL")
    return code


if __name__ == "__main__":
    sys.exit(main())
