#!/usr/bin/env python3
"""Build the top-level testbench, run one scenario and check its traces."""
import argparse
import fcntl
import hashlib
import json
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD_ROOT = os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build"))
BUILD = os.path.join(BUILD_ROOT, "top")
SECOND_BUILD = os.path.join(BUILD_ROOT, "top_second")
SECOND_SIM = os.environ.get("NYK_SECOND_SIM", os.path.join(ROOT, "tools", "sim_top.sh"))
COVERAGE = os.environ.get("NYK_COVERAGE")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
sys.path.insert(0, os.path.join(ROOT, "model"))


def file_list(path, seen=None):
    """Every source named by a .f file, following -f and include folders."""
    seen = [] if seen is None else seen
    with open(path) as handle:
        tokens = []
        for line in handle:
            tokens += line.split("//")[0].split("#")[0].split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F"):
            file_list(os.path.join(ROOT, tokens[index + 1]), seen)
            index += 2
            continue
        if token.startswith("+incdir+"):
            folder = os.path.join(ROOT, token[len("+incdir+"):])
            if os.path.isdir(folder):
                seen.extend(os.path.join(folder, name) for name in sorted(os.listdir(folder))
                            if name.endswith((".vh", ".svh")))
        elif not token.startswith(("+", "-")):
            seen.append(os.path.join(ROOT, token))
        index += 1
    return seen


def source_lists(lift, log, rtl_list=None, checkers=True):
    """The design, checker and testbench file lists, or None if the design list is missing."""
    rtl_list = rtl_list or os.path.join(ROOT, "rtl", f"nyk_fec_z{lift}.f")
    checker_list = os.path.join(ROOT, "dv", "checkers", "nyk_checkers.f")
    tb_list = os.path.join(ROOT, "dv", "tb", "tb.f")
    if not os.path.exists(rtl_list):
        log(f"missing file list {os.path.relpath(rtl_list, ROOT)}")
        return None
    lists = [rtl_list]
    if not checkers:
        log("note: building without the checkers")
    elif os.path.exists(checker_list):
        lists.append(checker_list)
    else:
        log("note: dv/checkers/nyk_checkers.f not present, building without the checkers")
    lists.append(tb_list)
    return lists


def build(lift, log, rtl_list=None, checkers=True):
    """Compile once per LIFT; later runs reuse the binary while the sources are unchanged."""
    rtl_list = rtl_list or os.path.join(ROOT, "rtl", f"nyk_fec_z{lift}.f")
    lists = source_lists(lift, log, rtl_list, checkers)
    if lists is None:
        return None

    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
               "--timescale", "1ns/1ps",
               "--x-assign", "unique", "--x-initial", "unique",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "nyk_fec_tb", f"-GLIFT={lift}"]
    if COVERAGE:
        command += ["--coverage-line", "--coverage-user"]
    for item in lists:
        command += ["-f", os.path.relpath(item, ROOT)]

    digest = hashlib.sha256(" ".join(command).encode())
    for item in lists:
        for source in [item] + file_list(item):
            digest.update(source.encode())
            if os.path.exists(source):
                with open(source, "rb") as handle:
                    digest.update(handle.read())
    digest = digest.hexdigest()

    folder = f"z{lift}"
    if not rtl_list.startswith(os.path.join(ROOT, "rtl")):
        folder += "_" + os.path.splitext(os.path.basename(rtl_list))[0]
    if not checkers:
        folder += "_bare"
    if COVERAGE:
        folder += "_cov"
    folder = os.path.join(BUILD, folder)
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
        log(f"building LIFT={lift}")
        result = subprocess.run(command + ["-Mdir", os.path.join(folder, "obj"), "-o", "sim"],
                                cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        with open(os.path.join(folder, "build.log"), "w") as handle:
            handle.write(result.stdout)
        if result.returncode != 0:
            log("build failed:\n" + "\n".join(result.stdout.splitlines()[-30:]))
            return None
        with open(stamp, "w") as handle:
            handle.write(digest + "\n")
        log(f"built in {time.time() - start:.0f} s")
    return binary


def second_command(lift, seed, start, run_dir, log, rtl_list=None, checkers=True):
    """Command line of the second simulator, which compiles and runs in one step.

    The design starts from unknown values, or from values drawn by its own seed,
    and the testbench adds its check that every control output is known after
    reset.
    """
    lists = source_lists(lift, log, rtl_list, checkers)
    if lists is None:
        return None
    command = ["bash", SECOND_SIM, "--top", "nyk_fec_tb", "--design", "nyk_fec",
               "--lift", str(lift), "--seed", str(seed), "--start", start,
               "--define", "NYK_TB_UNKNOWN_START"]
    for item in lists:
        command += ["--list", os.path.relpath(item, ROOT)]
    return command + ["--", f"+scenario={os.path.join(run_dir, 'scenario.txt')}",
                      f"+out={run_dir}"]


def scenario_lines(case):
    """Flatten a case into the one-directive-a-line form the testbench reads."""
    lines = []
    for key in ("lift", "seed", "cycles", "mode"):
        if key in case:
            lines.append(f"{key} {case[key]}")
    for section in ("peer", "chan", "src", "watchdog"):
        for key, value in case.get(section, {}).items():
            if isinstance(value, list):
                for item in value:
                    fields = item if isinstance(item, list) else [item]
                    lines.append(f"{section}.{key} " + " ".join(str(f) for f in fields))
            else:
                lines.append(f"{section}.{key} {value}")
    lines += shape_lines(case)
    firmware = list(case.get("fw", [])) + shape_writes(case)
    for cycle in case.get("counters", []):
        firmware.append([cycle, "write", "050", "00000001", "f", 0])
        for address in range(0x100, 0x13C, 4):
            firmware.append([cycle + 20, "read", f"{address:03x}"])
    every = case.get("status_every")
    if every:
        for cycle in range(every, case.get("cycles", 20000) - 100, every):
            firmware.append([cycle, "read", "010"])
    every = case.get("estimate_every")
    if every:
        for cycle in range(every // 2, case.get("cycles", 20000) - 100, every):
            firmware.append([cycle, "read", "014"])
    firmware += sweep_operations(case)
    header = header_names(case)
    firmware = [named_operation(item, header) for item in every_counter(firmware, header)]
    firmware.sort(key=lambda item: item[0])
    for item in firmware:
        lines.append("fw " + " ".join(str(f) for f in item))
    for key, value in case.get("firmware", {}).get("tb", {}).items():
        if isinstance(value, str):
            value = header.resolve(value)
        lines.append(f"fw.{key} {value}")
    for item in case.get("rst", []):
        item = list(item)
        if header is not None:
            item[3:] = [f"{header.resolve(f):x}" for f in item[3:]]
        lines.append("rst " + " ".join(str(f) for f in item))
    return lines


def shape_settings(case):
    """Weight, prior and offset of a shaped case, the prior and offset from the composition."""
    shaped = case.get("shape")
    if not shaped:
        return None
    from nyk import shape
    lift = case.get("lift", 32)
    weight = shaped["weight"]
    length = lift // 2
    prior = shaped.get("prior", shape.ideal_prior(weight, length))
    offset = shaped.get("offset", shape.energy_offset(weight, length))
    return weight, prior, offset


def shape_lines(case):
    """Constant-composition payloads of the peer and the source, and the peer's order."""
    settings = shape_settings(case)
    if settings is None:
        return []
    shaped = case["shape"]
    lines = [f"peer.shape_weight {settings[0]}"]
    if shaped.get("source", True):
        lines.append(f"src.shape_weight {settings[0]}")
    for frame, value in shaped.get("peer", [[0, 1]]):
        lines.append(f"peer.shaped {frame} {value}")
    return lines


def shape_writes(case):
    """SHAPE and SHAPE_OFFSET written through the firmware model.

    Each item of writes is [cycle, SHAPED] or [cycle, SHAPED, PRIOR, OFFSET].
    SHAPE is written at the cycle, and SHAPE_OFFSET 10 cycles before it by
    the first item and by every item that gives an offset. The default is
    [[20, 1]].
    """
    settings = shape_settings(case)
    if settings is None:
        return []
    _, prior, offset = settings
    kind = "wx" if case["shape"].get("exact") else "write"
    out = []
    for index, item in enumerate(case["shape"].get("writes", [[20, 1]])):
        cycle, shaped = item[0], item[1]
        value_prior = item[2] if len(item) > 2 else prior
        if index == 0 or len(item) > 3:
            value_offset = item[3] if len(item) > 3 else offset
            out.append([cycle - 10, kind, "058", f"{value_offset & 0xFFFF:08x}", "f", 0])
        out.append([cycle, kind, "054", f"{shaped & 1 | (value_prior & 0x1F) << 8:08x}", "f", 0])
    return out


def header_names(case):
    """The register header, read only when a case names registers."""
    if not case.get("firmware", {}).get("names", False):
        return None
    sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
    import regs_header
    return regs_header.RegisterHeader()


def named_operation(item, header):
    """Addresses, data, strobes and masks given by header names become hex."""
    item = list(item)
    if header is None or len(item) < 3:
        return item
    widths = {2: 3, 3: 8, 4: 8 if item[1] in ("read", "rx") else 1}
    for index, width in widths.items():
        if index < len(item):
            item[index] = f"{header.resolve(item[index]):0{width}x}"
    return item


def every_counter(operations, header):
    """The address COUNTERS stands for a read of every counter, lowest address first."""
    out = []
    for operation in operations:
        operation = list(operation)
        if len(operation) > 2 and operation[2] == "COUNTERS":
            first = header.resolve("COUNTER_FIRST") if header else 0x100
            count = header.resolve("COUNTER_COUNT") if header else 15
            for index in range(count):
                out.append(operation[:2] + [f"{first + 4 * index:03x}"] + operation[3:])
        else:
            out.append(operation)
    return out


def sweep_operations(case):
    """Operations repeated at start + k * step, each with its own offset."""
    out = []
    for sweep in case.get("fw_sweep", []):
        for k in range(sweep["count"]):
            base = sweep["start"] + k * sweep["step"]
            for operation in sweep["ops"]:
                out.append([base + operation[0]] + list(operation[1:]))
    return out


def nominal_gain(case, log):
    if "gain" in case.get("chan", {}):
        return case["chan"]["gain"]
    try:
        from nyk import channel
        return channel.NOMINAL_GAIN
    except (ImportError, AttributeError):
        log("note: nyk.channel.NOMINAL_GAIN not available, demapper gain 1.0")
        return 1.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="case name in dv/tests/cases or a path to a case file")
    parser.add_argument("--rtl-list", help="build against another design file list")
    parser.add_argument("--no-checkers", action="store_true",
                        help="leave the bound unit checkers out (debug only)")
    parser.add_argument("--simulator", choices=("verilator", "second"), default="verilator",
                        help="second: the team's four-state simulator, through tools/")
    parser.add_argument("--build-dir", default=BUILD_ROOT,
                        help="folder for the simulator builds and the run folders (default "
                             "build, or NYK_BUILD_DIR)")
    parser.add_argument("--start", default="x",
                        help="start state of the design in the second simulator: x, random "
                             "or random:SEED")
    args = parser.parse_args()
    global BUILD, SECOND_BUILD
    BUILD = os.path.join(os.path.abspath(args.build_dir), "top")
    SECOND_BUILD = os.path.join(os.path.abspath(args.build_dir), "top_second")
    if args.start != "x" and args.start != "random" and not args.start.startswith("random:"):
        parser.error(f"unknown start state {args.start}")

    path = args.case if os.path.exists(args.case) else os.path.join(CASES, args.case + ".json")
    with open(path) as handle:
        case = json.load(handle)
    name = os.path.splitext(os.path.basename(path))[0]
    lift = case.get("lift", 32)
    seed = case.get("seed", 1)
    rtl_list = os.path.abspath(args.rtl_list) if args.rtl_list else None
    second = args.simulator == "second"
    # Runs on another design list keep their own folders beside the RTL runs.
    run_name = name
    if rtl_list and not rtl_list.startswith(os.path.join(ROOT, "rtl")):
        run_name += "_" + os.path.splitext(os.path.basename(rtl_list))[0]
    if second:
        run_dir = os.path.join(SECOND_BUILD, run_name + ("" if args.start == "x" else "_random"))
    else:
        run_dir = os.path.join(BUILD, run_name)
    if os.path.isdir(run_dir):
        shutil.rmtree(run_dir)
    os.makedirs(run_dir)

    def log(message):
        print(f"[{name}] {message}", flush=True)

    if second:
        command = second_command(lift, seed, args.start, run_dir, log, rtl_list,
                                 not args.no_checkers)
        if command is None:
            log("FAIL: no file list")
            return 1
        log(f"second simulator, start state {args.start}")
    else:
        binary = build(lift, log, rtl_list, not args.no_checkers)
        if binary is None:
            log("FAIL: no simulator binary")
            return 1
        command = [binary, f"+scenario={os.path.join(run_dir, 'scenario.txt')}",
                   f"+out={run_dir}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        if COVERAGE:
            os.makedirs(COVERAGE, exist_ok=True)
            command.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, 'top_' + name + '.dat')}")

    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "scripts", "code_table.py"),
                    os.path.join(ROOT, "model", "code_table.txt"),
                    os.path.join(run_dir, "code_table.txt")], check=True)
    lines = scenario_lines(case)
    lines.append(f"code_table {os.path.join(run_dir, 'code_table.txt')}")
    lines.append(f"chan.gain {nominal_gain(case, log)}")
    with open(os.path.join(run_dir, "scenario.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(run_dir, "case.json"), "w") as handle:
        json.dump(case, handle, indent=1)

    start = time.time()
    with open(os.path.join(run_dir, "sim.log"), "w") as sim_log:
        try:
            sim = subprocess.run(command, cwd=ROOT if second else run_dir, stdout=sim_log,
                                 stderr=subprocess.STDOUT, timeout=case.get("timeout", 600))
            sim_code = sim.returncode
        except subprocess.TimeoutExpired:
            sim_code = 124
    with open(os.path.join(run_dir, "sim.log")) as handle:
        sim_text = handle.read()
    errors = [l for l in sim_text.splitlines() if "ERROR" in l or "%Error" in l]
    for line in errors[:20]:
        log("sim: " + line)
    sim_ok = sim_code == 0 and "TB_RESULT errors=0" in sim_text
    log(f"simulation {'passed' if sim_ok else 'FAILED'} (exit {sim_code}, "
        f"{time.time() - start:.0f} s)")

    check = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "scripts", "check_top.py"),
                            run_dir], cwd=ROOT)
    check_ok = check.returncode == 0
    log(f"trace checks {'passed' if check_ok else 'FAILED'}")
    if sim_ok and check_ok:
        log("PASS")
        return 0
    log("FAIL")
    return 1


if __name__ == "__main__":
    sys.exit(main())
