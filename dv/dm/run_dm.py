#!/usr/bin/env python3
"""Build the distribution matcher testbench, run one case and check it against the model."""
import argparse
import fcntl
import hashlib
import json
import math
import os
import random
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
sys.path.insert(0, os.path.join(ROOT, "model"))
sys.path.insert(0, HERE)

from dm import arith  # noqa: E402
from dm import model as dm_model  # noqa: E402
from run_top import SECOND_SIM, file_list  # noqa: E402
from regs_header import RegisterHeader  # noqa: E402

BUILD_ROOT = os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build"))
COVERAGE = os.environ.get("NYK_COVERAGE")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
CHECKER_LIST = os.path.join(ROOT, "dv", "checkers", "nyk_dm_checkers.f")
CHECK = os.path.join(HERE, "dm_check.py")
COUNTERS = ["TX_FRAMES", "TX_BLOCKS", "TX_UNDERRUNS", "RX_FRAMES", "RX_BLOCKS",
            "RX_WEIGHT_ERRORS", "RX_FLAGGED", "RX_FRAMING_ERRORS"]


# BUILD
def source_lists(system, rtl_list, log, checkers=True):
    """The design, checker and testbench file lists, or None when one is missing."""
    lists = [rtl_list]
    if system:
        lists.append(os.path.join(ROOT, "rtl", "nyk_fec_z256.f"))
    for item in lists:
        if not os.path.exists(item):
            log(f"missing file list {os.path.relpath(item, ROOT)}")
            return None
        missing = [path for path in file_list(item) if not os.path.exists(path)]
        if missing:
            log("missing sources: " + ", ".join(os.path.relpath(p, ROOT) for p in missing))
            return None
    if not checkers:
        log("note: building without the bound checkers")
    elif os.path.exists(CHECKER_LIST):
        lists.append(CHECKER_LIST)
    else:
        log("note: no checker list dv/checkers/nyk_dm_checkers.f, building without bound checkers")
    lists.append(os.path.join(HERE, "tb", "system_tb.f" if system else "tb.f"))
    return lists


def build(system, lift, rtl_list, build_root, log, checkers=True):
    """Compile once per source hash and LIFT, and reuse the binary while nothing changed."""
    coverage = COVERAGE and not system
    lists = source_lists(system, rtl_list, log, checkers)
    if lists is None:
        return None
    # The system build holds two codecs and is the suite's longest step, so it
    # takes every core while the block cases run.
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "8" if system else "2",
               "--timescale", "1ns/1ps",
               "--x-assign", "unique", "--x-initial", "unique",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "nyk_dm_tb", f"-GLIFT={lift}"]
    if system:
        command.append("+define+NYK_DM_SYSTEM")
    if coverage:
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

    folder = ("system" if system else "block") + f"_z{lift}"
    if not os.path.abspath(rtl_list).startswith(os.path.join(ROOT, "rtl")):
        folder += "_" + os.path.splitext(os.path.basename(rtl_list))[0]
    if coverage:
        folder += "_cov"
    if not checkers:
        folder += "_bare"
    folder = os.path.join(build_root, "dm", folder)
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
        log(f"building {folder}")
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


def second_command(system, lift, rtl_list, seed, start, run_dir, log, checkers=True):
    """Command line of the second simulator, which compiles and runs in one step.

    The design starts from unknown values, or from values drawn by its own seed.
    """
    lists = source_lists(system, rtl_list, log, checkers)
    if lists is None:
        return None
    command = ["bash", SECOND_SIM, "--top", "nyk_dm_tb", "--design", "nyk_dm",
               "--lift", str(lift), "--seed", str(seed), "--start", start]
    if system:
        command += ["--define", "NYK_DM_SYSTEM"]
    for item in lists:
        command += ["--list", os.path.relpath(item, ROOT)]
    return command + ["--", f"+scenario={os.path.join(run_dir, 'scenario.txt')}",
                      f"+out={run_dir}"]


# REGISTERS
class Registers:
    """Register names of sw/nyk_dm_regs.h, given without their NYK_DM_ prefix."""

    def __init__(self):
        self.header = RegisterHeader(os.path.join(ROOT, "sw", "nyk_dm_regs.h"))

    def resolve(self, token):
        value = 0
        for part in str(token).split("|"):
            if all(c in "0123456789abcdefABCDEF" for c in part):
                value |= int(part, 16)
            else:
                value |= self.header.value("NYK_DM_" + part)
        return value


def firmware_operations(case, registers):
    operations = [list(item) for item in case.get("fw", [])]
    for cycle in case.get("counters", []):
        operations.append([cycle, "write", "COUNTER_CONTROL", "COUNTER_SNAPSHOT"])
        for name in COUNTERS:
            operations.append([cycle + 1, "read", name])
    every = case.get("status_every")
    if every:
        for cycle in range(every, case["cycles"] - 100, every):
            for name in ("STATUS", "IRQ_STATUS"):
                operations.append([cycle, "read", name])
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


# RECEIVE SCHEDULE
def receive_frames(case):
    """The case's receive frames, with repeated groups expanded."""
    frames = []
    for item in case.get("rx", []):
        count = item.get("repeat", 1)
        for _ in range(count):
            frames.append({key: value for key, value in item.items() if key != "repeat"})
    return frames


def extreme_frame(weight, lift, rng):
    """Client bits of one frame whose blocks take the fewest and the most doublings in turn."""
    block = lift // 2
    k = arith.size(block, weight)
    fewest, most = arith.extreme_inputs(block, weight)
    bits = []
    for j in range(dm_model.BLOCKS):
        x = fewest if j % 2 == 0 else most
        bits += [(x >> (k - 1 - i)) & 1 for i in range(k)]
    return bits + [rng.getrandbits(1) for _ in range(10 * lift)]


def client_file(case, lift, path):
    """Client beats for a case whose every frame at one W has corner blocks."""
    rng = random.Random(case.get("seed", 1) * 7919 + 29)
    weight = case["client"]["w"]
    bits = []
    for _ in range(case["cycles"] // 200 + 2):
        bits += extreme_frame(weight, lift, rng)
    with open(path, "w") as handle:
        for start in range(0, len(bits) - 63, 64):
            word = 0
            for j in range(64):
                word |= bits[start + j] << j
            handle.write(f"{word:016x}\n")


def frame_info_bits(item, lift, rng):
    """Information bits of one receive frame as the far end's matcher would send them."""
    block = lift // 2
    weight = item.get("w", 0)
    kind = item.get("kind", "good")
    info_size = 24 * lift
    if kind == "random":
        return [rng.getrandbits(1) for _ in range(info_size)]
    data = item.get("data", "random")
    need = dm_model.payload_size(weight, lift)
    if data == "zero":
        client = [0] * need
    elif data == "one":
        client = [1] * need
    elif data == "extreme":
        client = extreme_frame(weight, lift, rng)
    else:
        client = [rng.getrandbits(1) for _ in range(need)]
    bits = [int(b) for b in dm_model.transmit_frame(client, weight, lift)]
    # A block with one 1 too many or one too few, at the block and place given.
    if kind in ("plus_one", "minus_one"):
        index = item.get("block", 0)
        start = index * block
        wanted = 0 if kind == "plus_one" else 1
        places = [i for i in range(block) if bits[start + i] == wanted]
        place = places[item.get("place", 0) % len(places)]
        bits[start + place] ^= 1
    for position in item.get("flip", []):
        bits[position] ^= 1
    return bits


def receive_schedule(case, lift, path):
    """One line a valid beat: cycle, data, tlast, tuser."""
    rng = random.Random(case.get("seed", 1) * 7919 + 17)
    beats = 24 * lift // 64
    lines = []
    meta = {}
    previous_last = None
    for item in receive_frames(case):
        bits = frame_info_bits(item, lift, rng)
        words = []
        for k in range(beats):
            word = 0
            for j in range(64):
                word |= bits[64 * k + j] << j
            words.append(word)
        count = beats
        error = item.get("framing", "none")
        if error in ("early", "cut"):
            count = item.get("position", beats // 2) + 1
        elif error == "long":
            count = beats + item.get("extra", 5)
            words += [rng.getrandbits(64) for _ in range(count - beats)]
        gaps = item.get("gaps", [])
        if any(not 0 < k < count or length < 1 for k, length in gaps):
            raise ValueError(f"gaps {gaps} fall outside a frame of {count} beats")
        span = count + sum(length for _, length in gaps)
        if "at" in item:
            first = item["at"]
        else:
            spacing = item.get("spacing", 456)
            first = previous_last + spacing - (span - 1)
        if previous_last is not None and first <= previous_last:
            raise ValueError(f"receive frame at {first} overlaps the one before")
        rate = item.get("rate", 0)
        meta[first] = {"w": item.get("w", 0), "kind": item.get("kind", "good")}
        cycle = first
        gap_at = dict(gaps)
        for k in range(count):
            cycle += gap_at.get(k, 0)
            if error in ("missing", "cut") or (error == "long" and not item.get("tlast", 1)):
                last = 0
            else:
                last = int(k == count - 1)
            user = ((item.get("uncorrectable", 0) & 1) << 8) | ((k * 5 + 3) % 16) << 4 | rate
            lines.append(f"{cycle} {words[k]:016x} {last} {user:03x}")
            cycle += 1
        previous_last = cycle - 1
    check_spacing(lines, beats)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + ("\n" if lines else ""))
    with open(os.path.join(os.path.dirname(path), "rx_frames.json"), "w") as handle:
        json.dump(meta, handle)


def check_spacing(lines, beats):
    """Refuse a schedule whose frames, as the block sees them, break the codec's spacing.

    A gap splits a burst into two frames, so each part must keep 200 cycles to
    its neighbours and 656 to the frames two away, as whole frames do.
    """
    ends = []
    count = 0
    discarding = False
    previous = None
    for line in lines:
        cycle, _, last, _ = line.split()
        cycle, last = int(cycle), last == "1"
        if previous is not None and cycle > previous + 1:
            if count:
                ends.append(previous)
            count = 0
            discarding = False
        previous = cycle
        if discarding:
            discarding = not last
            continue
        count += 1
        if last or count == beats:
            ends.append(cycle)
            discarding = not last
            count = 0
    if count:
        ends.append(previous)
    for first, second in zip(ends, ends[1:]):
        if second - first < 200:
            raise ValueError(f"receive frames end in {first} and {second}, closer than 200 cycles")
    for first, third in zip(ends, ends[2:]):
        if third - first < 656:
            raise ValueError(f"receive frames end in {first} and two frames later in {third}, "
                             f"closer than 656 cycles")


# SCENARIO
def scenario_lines(case, registers, run_dir, lift):
    lines = [f"seed {case.get('seed', 1)}", f"cycles {case['cycles']}", f"lift {lift}"]
    client = case.get("client", {})
    lines.append(f"client.data {client.get('data', 'random')}")
    if client.get("data") == "file":
        path = os.path.join(run_dir, "client.txt")
        client_file(case, lift, path)
        lines.append(f"client.file {path}")
    lines.append(f"client.gap {client.get('gap', 0.0)}")
    for start, stop in client.get("idle", []):
        lines.append(f"client.idle {start} {stop}")
    codec = case.get("codec", {})
    lines.append(f"ready.probability {codec.get('ready', 1.0)}")
    for start, stop in codec.get("ready_low", []):
        lines.append(f"ready.low {start} {stop}")
    if "system" not in case:
        path = os.path.join(run_dir, "info.txt")
        receive_schedule(case, lift, path)
        lines.append(f"info {path}")
    lines.append(f"watchdog.stall {case.get('watchdog', 0)}")
    for key, value in case.get("firmware", {}).items():
        if key.endswith(("address", "data")):
            value = registers.resolve(value)
        lines.append(f"fw.{key} {value}")
    for operation in firmware_operations(case, registers):
        lines.append("fw " + " ".join(str(f) for f in operation))
    for item in case.get("rst", []):
        lines.append("rst " + " ".join(str(value) for value in item))
    if "system" in case:
        lines += system_lines(case, lift)
    return lines


# CODEC SETTINGS
CODEC_CONFIG = 0x004
CODEC_COUNTER_CONTROL = 0x050
CODEC_SHAPE = 0x054
CODEC_SHAPE_OFFSET = 0x058
CODEC_FRAMES_SENT = 0x110
CODEC_FILL_FRAMES_SENT = 0x114
CODEC_FRAMES_DELIVERED = 0x104
CODEC_FRAMES_UNCORRECTABLE = 0x108
CODEC_STATUS = 0x010
CODEC_FRAMING_ERRORS = 0x138


def shaping_settings(weight, lift):
    """SHAPE and SHAPE_OFFSET for a composition, by the codec's stated formulas."""
    if weight == 0:
        return 0, 0
    p = weight / (lift // 2)
    prior = round(1.75 * math.log((1 - p) / p))
    prior = max(-15, min(15, prior))
    offset = round(256 * 10 * math.log10(5 / (1 + 8 * p)))
    return (prior & 0x1F) << 8, offset & 0xFFFF


def system_lines(case, lift):
    system = case["system"]
    lines = [f"system.esn0 {system.get('esn0', 20.0)}"]
    if "lose_announcements" in system:
        lines.append(f"system.lose_from {system.get('lose_from', 0)}")
        lines.append(f"system.lose_announcements {system['lose_announcements']}")
    prior, offset = shaping_settings(system.get("prior_w", 0), lift)
    ops = []
    for codec, shaped in enumerate(system.get("shaped", [0, 0])):
        at = system.get("setup", 20)
        ops.append((codec, at, "write", CODEC_SHAPE, (prior if shaped else 0) | int(shaped)))
        ops.append((codec, at, "write", CODEC_SHAPE_OFFSET, offset if shaped else 0))
    for item in system.get("shape_writes", []):
        codec, at, shaped = item
        ops.append((codec, at, "write", CODEC_SHAPE, (prior if shaped else 0) | int(shaped)))
    for at, rate in system.get("rates", []):
        for codec in (0, 1):
            ops.append((codec, at, "write", CODEC_CONFIG, 1 | rate << 4 | 1 << 8))

    # A codec reset alone writes SHAPE in its first cycle after reset, and the
    # script then restores SHAPE_OFFSET and the rate held before it.
    for codec, at, length in system.get("resets", []):
        shaped = system.get("shaped", [0, 0])[codec]
        lines.append(f"system.rst {codec} {at} {length} {CODEC_SHAPE:03x} "
                     f"{(prior if shaped else 0) | int(shaped):08x} {CODEC_STATUS:03x}")
        after = at + length + 8
        ops.append((codec, after, "write", CODEC_SHAPE_OFFSET, offset if shaped else 0))
        held = [rate for step, rate in system.get("rates", []) if step < at]
        if held:
            ops.append((codec, after, "write", CODEC_CONFIG, 1 | held[-1] << 4 | 1 << 8))
    end = case["cycles"] - 200
    ops.append((0, end, "write", CODEC_COUNTER_CONTROL, 1))
    ops.append((0, end + 1, "read", CODEC_FRAMES_SENT, 0))
    ops.append((0, end + 1, "read", CODEC_FILL_FRAMES_SENT, 0))
    ops.append((0, end + 1, "read", CODEC_FRAMING_ERRORS, 0))
    ops.append((1, end, "write", CODEC_COUNTER_CONTROL, 1))
    ops.append((1, end + 1, "read", CODEC_FRAMES_DELIVERED, 0))
    ops.append((1, end + 1, "read", CODEC_FRAMES_UNCORRECTABLE, 0))
    ops.sort(key=lambda op: (op[0], op[1]))
    for codec, at, kind, address, data in ops:
        lines.append(f"system.fw {codec} {at} {kind} {address:03x} {data:08x}")
    return lines


# MAIN
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="case name in dv/tests/cases or a path to a case file")
    parser.add_argument("--rtl-list", default=None, help="design file list (default rtl/nyk_dm.f)")
    parser.add_argument("--build-dir", default=BUILD_ROOT)
    parser.add_argument("--simulator", choices=("verilator", "second"), default="verilator",
                        help="second: the four-state simulator, through tools/")
    parser.add_argument("--start", default="random",
                        help="initial state of the design: random or zero in Verilator (the "
                             "suite runs random), x, random or random:SEED in the second simulator")
    parser.add_argument("--no-checkers", action="store_true",
                        help="leave the bound checkers out (netlist runs)")
    args = parser.parse_args()

    path = args.case if os.path.exists(args.case) else os.path.join(CASES, args.case + ".json")
    with open(path) as handle:
        case = json.load(handle)
    name = os.path.splitext(os.path.basename(path))[0]
    system = "system" in case
    lift = case.get("lift", 256)
    rtl_list = os.path.abspath(args.rtl_list or os.path.join(ROOT, "rtl", "nyk_dm.f"))
    build_root = os.path.abspath(args.build_dir)
    second = args.simulator == "second"
    run_dir = os.path.join(build_root, "dm", "runs_second" if second else "runs", name)
    if os.path.isdir(run_dir):
        shutil.rmtree(run_dir)
    os.makedirs(run_dir)

    def log(message):
        print(f"[{name}] {message}", flush=True)

    if not second:
        binary = build(system, lift, rtl_list, build_root, log, not args.no_checkers)
        if binary is None:
            log("FAIL: no simulator binary")
            return 1

    registers = Registers()
    lines = scenario_lines(case, registers, run_dir, lift)
    with open(os.path.join(run_dir, "scenario.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(run_dir, "dm_case.json"), "w") as handle:
        json.dump(case, handle, indent=1)

    if second:
        command = second_command(system, lift, rtl_list, case.get("seed", 1), args.start, run_dir,
                                 log, not args.no_checkers)
        if command is None:
            log("FAIL: no file list")
            return 1
        log(f"second simulator, start state {args.start}")
    else:
        command = [binary, f"+scenario={os.path.join(run_dir, 'scenario.txt')}",
                   f"+out={run_dir}", f"+verilator+seed+{case.get('seed', 1)}",
                   "+verilator+rand+reset+" + ("0" if args.start == "zero" else "2")]
    if COVERAGE and not system and not second:
        os.makedirs(COVERAGE, exist_ok=True)
        command.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, 'dm_' + name + '.dat')}")
    start = time.time()
    with open(os.path.join(run_dir, "sim.log"), "w") as sim_log:
        try:
            sim = subprocess.run(command, cwd=ROOT if second else run_dir, stdout=sim_log,
                                 stderr=subprocess.STDOUT,
                                 timeout=case.get("timeout", 300))
            sim_code = sim.returncode
        except subprocess.TimeoutExpired:
            sim_code = 124
    with open(os.path.join(run_dir, "sim.log")) as handle:
        sim_text = handle.read()
    for line in [l for l in sim_text.splitlines() if "ERROR" in l or "%Error" in l][:20]:
        log("sim: " + line)
    sim_ok = sim_code == 0 and "TB_RESULT errors=0" in sim_text
    if system:
        sim_ok = sim_ok and "SYSTEM_RESULT errors=0" in sim_text
    detail = "time-out" if sim_code == 124 else f"exit {sim_code}"
    log(f"simulation {'passed' if sim_ok else 'FAILED'} ({detail}, {time.time() - start:.0f} s)")

    check = subprocess.run([sys.executable, CHECK, run_dir], cwd=ROOT)
    check_ok = check.returncode == 0
    log(f"model comparison {'passed' if check_ok else 'FAILED'}")
    if sim_ok and check_ok:
        log("PASS")
        return 0
    log("FAIL")
    return 1


if __name__ == "__main__":
    sys.exit(main())
