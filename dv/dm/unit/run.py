#!/usr/bin/env python3
"""Build the matcher and dematcher lane testbench, run one case and check it against the model."""
import argparse
import fcntl
import os
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))
from dm import arith  # noqa: E402

BENCH = os.path.join(HERE, "tb_nyk_dm_lanes.sv")
COVERAGE = os.environ.get("NYK_COVERAGE")
UNITS = ("nyk_dm_inverse_table", "nyk_dm_size_table", "nyk_dm_normalize", "nyk_dm_issue",
         "nyk_dm_match_lane", "nyk_dm_dematch_lane", "nyk_dm_dematch_index", "nyk_dm_match",
         "nyk_dm_dematch")
SIZING = {"tx_lanes": 10, "tx_interleave": 4, "rx_lanes": 20, "rx_interleave": 3}
WAIT_MAX = 3
BLOCKS_PER_FRAME = 28


# LATENCIES OF THE DESIGN, AS THE ARCHITECTURE NOTE GIVES THEM (LANE TIMING)

def match_latency(block, interleave):
    """Cycles from a block's start in a lane to match_valid."""
    return (block - 1) * interleave + 5


def dematch_latency(block, interleave):
    """Cycles from block_valid to result_valid."""
    return (block - 1) * interleave + 6 + WAIT_MAX


# BUILD

def sources(rtl):
    """The lane sources in the order of rtl/nyk_dm_units.f, taken from rtl."""
    with open(os.path.join(ROOT, "rtl", "nyk_dm_units.f")) as handle:
        listed = [line.split()[0] for line in handle if line.strip() and not line.startswith("//")]
    files = [os.path.join(rtl, os.path.basename(name)) for name in listed
             if os.path.splitext(os.path.basename(name))[0] in UNITS]
    if not all(os.path.exists(path) for path in files):
        raise SystemExit(f"FAIL: lane sources missing from {rtl}")
    if len(files) != len(UNITS):
        raise SystemExit("FAIL: rtl/nyk_dm_units.f does not list every lane source")
    with open(os.path.join(ROOT, "dv", "checkers", "nyk_dm_lanes_checkers.f")) as handle:
        checkers = [os.path.join(ROOT, line.split()[0]) for line in handle
                    if line.strip() and not line.startswith(("//", "+"))]
    return files + checkers + [BENCH]


def build(lift, sizing, folder, rtl):
    os.makedirs(folder, exist_ok=True)
    binary = os.path.join(folder, "obj", "Vtb_nyk_dm_lanes")
    files = sources(rtl)
    inputs = files + [os.path.join(ROOT, "rtl", "nyk_defs.vh"), os.path.abspath(__file__)]
    with open(os.path.join(folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(binary) and os.path.getmtime(binary) >= max(map(os.path.getmtime, inputs)):
            return binary
        defines = [f"-DNYK_LIFT={lift}", f"-DNYK_TB_TX_LANES={sizing['tx_lanes']}",
                   f"-DNYK_TB_TX_INTERLEAVE={sizing['tx_interleave']}",
                   f"-DNYK_TB_RX_LANES={sizing['rx_lanes']}",
                   f"-DNYK_TB_RX_INTERLEAVE={sizing['rx_interleave']}"]
        command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Wno-fatal",
                   "-Wno-lint", "-Wno-style", "--top-module", "tb_nyk_dm_lanes",
                   "-I" + os.path.join(ROOT, "rtl"), "--Mdir", os.path.join(folder, "obj"),
                   "-o", "Vtb_nyk_dm_lanes"] + defines + files
        if COVERAGE:
            command += ["--coverage-line", "--coverage-user"]
        log_path = os.path.join(folder, "build.log")
        try:
            with open(log_path, "w") as log:
                code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, timeout=900)
        except (OSError, subprocess.TimeoutExpired) as error:
            raise SystemExit(f"FAIL: build of tb_nyk_dm_lanes did not finish: {error}")
        if code != 0:
            with open(log_path) as log:
                print(log.read()[-4000:])
            raise SystemExit("FAIL: build of tb_nyk_dm_lanes failed")
    return binary


# STIMULUS

def to_int(bits):
    """Output bit i of a block at bit i of the integer."""
    return sum(int(bit) << index for index, bit in enumerate(bits))


def to_bits(value, block):
    return [(value >> index) & 1 for index in range(block)]


def left_aligned(x, k, block):
    """Input bits as the matcher takes them: the first at bit N-1, zeros below."""
    return x << (block - k) if k else 0


def random_value(rng, bits):
    """A uniform integer of the given width, which may pass 64 bits."""
    value = int.from_bytes(rng.bytes((bits + 7) // 8 + 1), "little")
    return value & ((1 << bits) - 1)


def random_inputs(rng, block, per_weight, weights):
    blocks = []
    for weight in weights:
        k = arith.size(block, weight)
        # Powers of two carry the round-up across many bits of the index
        values = [0, (1 << k) - 1, 1 << (k - 1), 1 << (k // 2), 1]
        values += [random_value(rng, k) for _ in range(per_weight)]
        blocks += [(weight, x) for x in values]
    return blocks


def exhaustive_inputs(block):
    return [(weight, x) for weight in range(1, block // 2 + 1)
            for x in range(1 << arith.size(block, weight))]


def received_variants(rng, block, weights, per_weight):
    """Received blocks: sent ones, one 1 too many, one too few, extreme paths, random weights."""
    top = block // 2
    extreme_weights = {1, 2, 3, top - 1, top} | set(range(5, top, 7))
    out = []
    for weight in weights:
        k = arith.size(block, weight)
        for _ in range(per_weight):
            sent = arith.match(random_value(rng, k), k, weight, block)
            ones = [i for i, bit in enumerate(sent) if bit]
            zeros = [i for i, bit in enumerate(sent) if not bit]
            more = list(sent)
            more[int(rng.choice(zeros))] = 1
            fewer = list(sent)
            fewer[int(rng.choice(ones))] = 0
            out += [(weight, sent), (weight, more), (weight, fewer)]
        out.append((weight, [0] * block))
        out.append((weight, [1] * block))
        out.append((weight, [int(b) for b in rng.integers(0, 2, block)]))
        if weight in extreme_weights:
            for path in arith.extreme_outputs(block, weight):
                out.append((weight, list(path)))
    return out


def frame_schedule(count, block, first, frame_gap):
    """Cycles of received blocks: each frame's blocks as the deframer hands them, frames frame_gap apart."""
    spacing = 2 if block == 128 else max(1, (2 * block) // 128)
    cycles = []
    for index in range(count):
        frame, position = divmod(index, BLOCKS_PER_FRAME)
        cycles.append(first + frame * frame_gap + position * spacing)
    return cycles


CASES = ("exhaustive", "random", "errors", "burst", "crowd", "reset", "quiet")
COUNT_MAX = 255  # positions left of a lane state, all ones


def make_case(name, block, seed, sizing):
    """Matcher blocks (earliest cycle, W, x), dematcher blocks (cycle, W, bits) and whether they loop."""
    rng = np.random.default_rng(seed)
    weights = list(range(1, block // 2 + 1))
    match_blocks, dematch_blocks, loop = [], [], False
    if name == "exhaustive":
        if block > 16:
            raise SystemExit("FAIL: the exhaustive case runs at LIFT 32 only")
        match_blocks = [(0, weight, x) for weight, x in exhaustive_inputs(block)]
        loop = True
    elif name == "random":
        match_blocks = [(0, weight, x) for weight, x in random_inputs(rng, block, 20, weights)]
        # Inputs of the fewest and the most doublings, where the shift count
        # reaches k - 1 and k + 2 at N = 128
        extremes = weights if block <= 16 else [1, 2, 3, 5, 8, 11, 16, 17, 20, 28, 31, 35, 38, 47, block // 2]
        for weight in extremes:
            match_blocks += [(0, weight, x) for x in arith.extreme_inputs(block, weight)]
        loop = True
    elif name == "errors":
        received = received_variants(rng, block, weights, 6)
        order = rng.permutation(len(received))
        # Frames at the deframer's pace, at random spacings of 200 cycles or more
        cycles, first = [], 10
        while len(cycles) < len(received):
            cycles += frame_schedule(BLOCKS_PER_FRAME, block, first, 0)
            first += 200 + int(rng.integers(0, 300))
        cycles = cycles[:len(received)]
        dematch_blocks = [(cycle, received[i][0], received[i][1]) for cycle, i in zip(cycles, order)]
        picks = random_inputs(rng, block, 2, weights)
        match_blocks = [(10 + int(rng.integers(0, 3000)), weight, x) for weight, x in picks]
        match_blocks.sort(key=lambda item: item[0])
    elif name == "burst":
        # Frames of 28 blocks at the deframer's pace, last beats 200 cycles
        # apart (the least the codec allows), then back to back at 456.
        inputs = random_inputs(rng, block, 1, weights)
        count = 12 * BLOCKS_PER_FRAME
        chosen = [inputs[int(i)] for i in rng.integers(0, len(inputs), count)]
        cycles = frame_schedule(8 * BLOCKS_PER_FRAME, block, 10, 200)
        cycles += frame_schedule(4 * BLOCKS_PER_FRAME, block, cycles[-1] + 600, 456)
        for cycle, (weight, x) in zip(cycles, chosen):
            bits = arith.match(x, arith.size(block, weight), weight, block)
            dematch_blocks.append((cycle, weight, bits))
        # The matcher is offered blocks in every cycle, so its queue stays full
        match_blocks = [(0, weight, x) for weight, x in random_inputs(rng, block, 4, weights)]
    elif name == "crowd":
        # Runs of 45 blocks three cycles apart meet one phase of the loop, so
        # after 20 blocks the rest wait one or two cycles for a slot.
        if block < 64:
            raise SystemExit("FAIL: blocks at LIFT 32 are too short to fill a phase")
        inputs = random_inputs(rng, block, 1, weights)
        for run in range(3):
            first = 10 + run * (4 * block * 3) + run
            for position in range(45):
                weight, x = inputs[int(rng.integers(0, len(inputs)))]
                bits = arith.match(x, arith.size(block, weight), weight, block)
                dematch_blocks.append((first + 3 * position, weight, bits))
        match_blocks = [(0, weight, x) for weight, x in random_inputs(rng, block, 0, weights)]
    elif name == "reset":
        # Blocks in every lane when the reset comes; both units take new
        # blocks from the first cycle after it.
        inputs = random_inputs(rng, block, 1, weights)
        start, stop = reset_window(block, sizing)
        cycles = frame_schedule(6 * BLOCKS_PER_FRAME, block, 10, 200)
        cycles = sorted({cycle for cycle in cycles if not start - 2 <= cycle < stop} | {stop, stop + 1})
        for cycle in cycles:
            weight, x = inputs[int(rng.integers(0, len(inputs)))]
            dematch_blocks.append((cycle, weight, arith.match(x, arith.size(block, weight), weight, block)))
        match_blocks = [(0, weight, x) for weight, x in random_inputs(rng, block, 2, weights)]
        match_blocks += [(stop, weight, x) for weight, x in random_inputs(rng, block, 0, weights)]
    elif name == "quiet":
        # One block in each unit just after reset and one received block after
        # a quiet spell. A lane state left over from the reset would count
        # down from COUNT_MAX steps in that spell and give a result of its own.
        weight = block // 4
        k = arith.size(block, weight)
        first, second = random_value(rng, k), random_value(rng, k)
        late = 10 + (COUNT_MAX + 50) * sizing["rx_interleave"]
        match_blocks = [(10, weight, first)]
        dematch_blocks = [(10, weight, arith.match(first, k, weight, block)),
                          (late, weight, arith.match(second, k, weight, block))]
    return match_blocks, dematch_blocks, loop


def reset_window(block, sizing):
    """Cycles of the reset in traffic: from the first, up to the second."""
    start = 2 * block * sizing["rx_interleave"] + 37
    return start, start + 3


def write_case(folder, block, match_blocks, dematch_blocks):
    with open(os.path.join(folder, "match.txt"), "w") as handle:
        for cycle, weight, x in match_blocks:
            data = left_aligned(x, arith.size(block, weight), block)
            handle.write(f"{cycle} {weight} {data:x}\n")
    with open(os.path.join(folder, "dematch.txt"), "w") as handle:
        for cycle, weight, bits in dematch_blocks:
            handle.write(f"{cycle} {weight} {to_int(bits):x}\n")


# CHECKS

def read_trace(path):
    records = {key: [] for key in "PHSMDTRX"}
    end = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "END":
                end = [int(value) for value in fields[1:]]
            elif fields[0] in records:
                records[fields[0]].append(fields[1:])
            else:
                raise SystemExit(f"FAIL: unparsed trace line {line.strip()}")
    if end is None:
        raise SystemExit("FAIL: the trace has no END line")
    return records


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def expect(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            if self.failed <= 20:
                print(f"MISMATCH {message}")


def check_match(checks, records, block, sizing, match_blocks):
    handshakes = [int(fields[0]) for fields in records["H"]]
    starts = [(int(fields[0]), int(fields[1])) for fields in records["S"]]
    outputs = [(int(fields[0]), int(fields[1], 16)) for fields in records["M"]]
    total = len(match_blocks)
    checks.expect(len(handshakes) == total, f"matcher took {len(handshakes)} blocks of {total}")
    checks.expect(len(starts) == total, f"matcher started {len(starts)} blocks of {total}")
    checks.expect(len(outputs) == total, f"matcher gave {len(outputs)} blocks of {total}")
    latency = match_latency(block, sizing["tx_interleave"])
    for index, (_, weight, x) in enumerate(match_blocks[:min(total, len(outputs))]):
        expected = to_int(arith.match(x, arith.size(block, weight), weight, block))
        cycle, seen = outputs[index]
        checks.expect(seen == expected,
                      f"matcher block {index} W={weight} x={x:x}: expected {expected:x} seen {seen:x}")
        if index < len(starts):
            checks.expect(cycle - starts[index][0] == latency,
                          f"matcher block {index}: {cycle - starts[index][0]} cycles from start, "
                          f"expected {latency}")
        if index < len(handshakes) and index < len(starts):
            checks.expect(starts[index][0] >= handshakes[index],
                          f"matcher block {index} started before it was taken")
    lanes = {lane for _, lane in starts}
    if total >= sizing["tx_lanes"] * sizing["tx_interleave"]:
        checks.expect(len(lanes) == sizing["tx_lanes"], f"matcher used lanes {sorted(lanes)}")
    return len(lanes)


def check_dematch(checks, records, block, sizing, dematch_blocks, every_lane):
    inputs = [(int(f[0]), int(f[1]), int(f[2], 16)) for f in records["D"]]
    results = [(int(f[0]), int(f[1]), int(f[2], 16)) for f in records["R"]]
    starts = [(int(f[0]), int(f[1]), int(f[2])) for f in records["T"]]
    checks.expect(not records["X"], f"dematcher queue refused {len(records['X'])} blocks")
    if dematch_blocks is not None:
        checks.expect(len(inputs) == len(dematch_blocks),
                      f"bench drove {len(inputs)} received blocks of {len(dematch_blocks)}")
    checks.expect(len(results) == len(inputs), f"dematcher gave {len(results)} results of {len(inputs)}")
    latency = dematch_latency(block, sizing["rx_interleave"])
    errors = 0
    for index, (cycle, weight, value) in enumerate(inputs[:len(results)]):
        expected_x, expected_error = arith.dematch(to_bits(value, block), weight, block)
        seen_cycle, seen_error, seen_x = results[index]
        errors += int(expected_error)
        if sum(to_bits(value, block)) != weight:
            checks.expect(expected_error, f"dematcher block {index} of the wrong weight has no weight error")
        checks.expect(seen_x == expected_x and seen_error == int(expected_error),
                      f"dematcher block {index} W={weight} bits={value:x}: expected x={expected_x:x} "
                      f"error={int(expected_error)} seen x={seen_x:x} error={seen_error}")
        checks.expect(seen_cycle - cycle == latency,
                      f"dematcher block {index}: result {seen_cycle - cycle} cycles after block_valid, "
                      f"expected {latency}")
    lanes = {lane for _, lane, _ in starts}
    waited = max((wait for _, _, wait in starts), default=0)
    if every_lane:
        checks.expect(len(lanes) == sizing["rx_lanes"], f"dematcher used lanes {sorted(lanes)}")
    return len(lanes), errors, waited


def check_reset(checks, records, block, sizing, match_blocks, start, stop):
    """Blocks taken before the reset may leave before it; after it only the blocks taken after it leave."""
    handshakes = [int(fields[0]) for fields in records["H"]]
    outputs = [(int(fields[0]), int(fields[1], 16)) for fields in records["M"]]
    expected = [to_int(arith.match(x, arith.size(block, weight), weight, block)) for _, weight, x in match_blocks]
    before = [value for cycle, value in outputs if cycle < start]
    after = [value for cycle, value in outputs if cycle >= stop]
    taken_after = [index for index, cycle in enumerate(handshakes) if cycle >= stop]
    checks.expect(len(before) + len(after) == len(outputs), "matcher output during the reset")
    checks.expect(before == expected[:len(before)], "matcher blocks before the reset differ from the model")
    checks.expect(len(taken_after) > 0, "the matcher took no block after the reset")
    checks.expect(after == [expected[index] for index in taken_after],
                  f"after the reset the matcher gave {len(after)} blocks, expected the {len(taken_after)} "
                  "taken after it, as the model gives them")

    inputs = [(int(f[0]), int(f[1]), int(f[2], 16)) for f in records["D"]]
    results = [(int(f[0]), int(f[1]), int(f[2], 16)) for f in records["R"]]
    latency = dematch_latency(block, sizing["rx_interleave"])
    late = [entry for entry in inputs if entry[0] >= stop]
    early = [entry for entry in inputs if entry[0] < start]
    checks.expect(len(late) + len(early) == len(inputs), "received block during the reset")
    expected_results = [(cycle + latency, *arith.dematch(to_bits(value, block), weight, block))
                        for cycle, weight, value in early if cycle + latency < start]
    expected_results += [(cycle + latency, *arith.dematch(to_bits(value, block), weight, block))
                         for cycle, weight, value in late]
    seen = [(cycle, x, error) for cycle, error, x in results]
    wanted = [(cycle, x, int(error)) for cycle, x, error in expected_results]
    checks.expect(seen == wanted, f"dematcher gave {len(seen)} results, expected {len(wanted)}: the blocks "
                  "that finish before the reset and every block after it, each at its fixed latency")


def check_loop(checks, records, block, match_blocks):
    """In the loop every result is the matcher's input again, with no weight error."""
    results = [(int(f[1]), int(f[2], 16)) for f in records["R"]]
    for index, (_, weight, x) in enumerate(match_blocks[:len(results)]):
        error, seen = results[index]
        checks.expect(seen == x and error == 0,
                      f"loop block {index} W={weight}: sent x={x:x}, got back {seen:x} error={error}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=CASES)
    parser.add_argument("--lift", type=int, default=256, choices=(32, 64, 128, 256))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"),
                        help="folder to take the lane sources from, for example a copy with a planted bug")
    parser.add_argument("--build", help="build and run folder")
    for key, value in SIZING.items():
        parser.add_argument("--" + key.replace("_", "-"), type=int, default=value)
    args = parser.parse_args()
    sizing = {key: getattr(args, key) for key in SIZING}
    block = args.lift // 2

    sizing_tag = f"z{args.lift}_tx{sizing['tx_lanes']}x{sizing['tx_interleave']}_rx{sizing['rx_lanes']}x{sizing['rx_interleave']}"
    tag = sizing_tag + ("_cov" if COVERAGE else "")
    build_folder = args.build or os.path.join(os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build")),
                                              "dm_unit", tag)
    build_folder = os.path.abspath(build_folder)
    binary = build(args.lift, sizing, build_folder, os.path.abspath(args.rtl))
    folder = os.path.join(build_folder, f"{args.case}_s{args.seed}")
    os.makedirs(folder, exist_ok=True)
    for stale in ("trace.txt", "sim.log"):
        if os.path.exists(os.path.join(folder, stale)):
            os.remove(os.path.join(folder, stale))

    match_blocks, dematch_blocks, loop = make_case(args.case, block, args.seed, sizing)
    write_case(folder, block, match_blocks, dematch_blocks)
    command = [binary, f"+data={folder}"] + (["+loop"] if loop else [])
    if args.case == "reset":
        start, stop = reset_window(block, sizing)
        command += [f"+reset_at={start}", f"+reset_length={stop - start}"]
    if COVERAGE:
        os.makedirs(COVERAGE, exist_ok=True)
        data = f"dm_unit_{args.case}_{sizing_tag}_s{args.seed}.dat"
        command.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, data)}")
    start = time.time()
    try:
        with open(os.path.join(folder, "sim.log"), "w") as log:
            code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        code = -1
    if code != 0:
        with open(os.path.join(folder, "sim.log")) as log:
            print(log.read()[-3000:])
        print(f"FAIL: simulation exit {code}")
        return 1

    records = read_trace(os.path.join(folder, "trace.txt"))
    checks = Checks()
    if args.case == "reset":
        check_reset(checks, records, block, sizing, match_blocks, *reset_window(block, sizing))
        tx_lanes = len({fields[1] for fields in records["S"]})
        rx_lanes = len({fields[1] for fields in records["T"]})
        errors = waited = 0
    else:
        tx_lanes = check_match(checks, records, block, sizing, match_blocks)
        rx_lanes, errors, waited = check_dematch(checks, records, block, sizing,
                                                 None if loop else dematch_blocks, args.case == "burst")
    if loop:
        check_loop(checks, records, block, match_blocks)
    received = len(records["D"])
    if args.case == "errors":
        checks.expect(errors > 0, "no received block had a weight error")
    if args.case == "crowd":
        checks.expect(waited == 2, f"the longest wait for a slot was {waited} cycles, where the case makes 2")
    if received == 0 or not match_blocks:
        checks.expect(False, "the case drove no block")
    print(f"{args.case} LIFT={args.lift}: {len(match_blocks)} matcher blocks on {tx_lanes} lanes, "
          f"{received} received blocks on {rx_lanes} lanes ({errors} with a weight error, "
          f"longest wait for a slot {waited} cycles), "
          f"{checks.passed} checks passed, {checks.failed} failed, {time.time() - start:.1f} s")
    return 0 if checks.failed == 0 and checks.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
