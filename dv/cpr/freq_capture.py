#!/usr/bin/env python3
"""Measure the carrier-phase recovery's frequency capture on the RTL over many seeds."""
import argparse
import json
import os
import re
import statistics
import subprocess
import sys
import time
from multiprocessing.pool import ThreadPool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)

import cpr_targets  # noqa: E402

FREQUENCY_ADDRESS = 0x018
READ_EVERY = 100             # cycles between reads
# At 200 kHz the channel's own mean frequency over 2,000 cycles lies up to
# about 460 kHz from the nominal offset, so the target averages 6,000 cycles.
WINDOW_READS = 60            # 6,000 cycles
SHORT_READS = 20             # 2,000 cycles, printed for comparison
SETTLE = 20000               # cycles after reset or the step
SPAN = 32000                 # reads are judged up to this many cycles after
TOLERANCE = 3e5              # Hz
ESN0_DB = 17.0
LINEWIDTH = 200e3
LEVEL = 24
SYMBOLS_PER_BEAT = 2         # symbol times per beat and polarization
LEAD = 40
FILL = 0.25                  # share of fill frames among the peer's frames
FRAME_SYMBOLS = 2336
RESET_CYCLES = 10            # the bench's reset at the start of a run
# The step comes 1,856 symbols into frame 54, 32,000 cycles after reset.
STEP_FRAME, STEP_OFFSET = 54, 1856
# Acquisition is a target of its own. Here it may come late, and the header
# that brought it is reported.
ACQUIRE_WITHIN = 8


def make_case(seed, sign, linewidth, esn0):
    cycles = (LEAD + STEP_FRAME * FRAME_SYMBOLS + STEP_OFFSET) // 4 + SPAN + 300
    assert (LEAD + STEP_FRAME * FRAME_SYMBOLS + STEP_OFFSET) // 4 == SPAN + RESET_CYCLES
    return {
        "seed": seed,
        "cycles": cycles,
        "level": LEVEL,
        "line": {"lead": LEAD},
        "peer": {"fill_probability": FILL},
        "chan": {"esn0": esn0, "linewidth": linewidth,
                 "frequency": [[-1, 0, sign * 5e6], [STEP_FRAME, STEP_OFFSET, sign * 4e6]]},
        "fw": [[4, "wx", "LEVEL", f"{LEVEL:x}"]],
        "status_every": READ_EVERY,
        "counters": [cycles - 100],
        "expect": {"slips": "any", "acquire_within": ACQUIRE_WITHIN},
    }


def run_one(job):
    name, case, build_dir, case_dir = job
    path = os.path.join(case_dir, name + ".json")
    with open(path, "w") as handle:
        json.dump(case, handle, indent=1)
    result = subprocess.run([sys.executable, os.path.join(HERE, "run_cpr.py"), path,
                             "--build-dir", build_dir],
                            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(case_dir, name + ".log"), "w") as handle:
        handle.write(result.stdout)
    return name, result.returncode, result.stdout, os.path.join(build_dir, "cpr", "runs", name)


def phases(run):
    """(label, reference cycle, offset in Hz, end cycle) for reset and the step."""
    changes = sorted((e["cycle"], e["value"]) for e in run.events if e["kind"] == "frequency")
    if len(run.segments) != 1:
        raise ValueError(f"{len(run.segments)} reset segments, expected 1")
    first, end = run.segments[0]
    steps = [(c, v) for c, v in changes if c > first]
    initial = [v for c, v in changes if c <= first]
    if len(steps) != 1 or not initial:
        raise ValueError(f"frequency events {changes}, expected one at reset and one step")
    if steps[0][0] - first != SPAN:
        raise ValueError(f"step {steps[0][0] - first} cycles after reset, expected {SPAN}")
    return [("reset", first, initial[-1], steps[0][0]), ("step", steps[0][0], steps[0][1], end)]


def channel_frequency(run):
    """The channel's mean frequency between two cycles, from the phase trace."""
    beats = sorted(run.beat_cycle)
    if not beats:
        raise ValueError("no line beats in the phase trace")
    cycles = np.array([run.beat_cycle[b] for b in beats], float)
    turns = np.unwrap(2 * np.pi * np.array([run.beat_phase[b][0] for b in beats])) / (2 * np.pi)
    index = np.array(beats, float)

    def mean(first, last):
        b0, b1 = np.interp([first, last], cycles, index)
        p0, p1 = np.interp([b0, b1], index, turns)
        seconds = (b1 - b0) * SYMBOLS_PER_BEAT / cpr_targets.SYMBOL_RATE
        return (p1 - p0) / seconds
    return mean


def window_means(own, count):
    """Means of `count` consecutive reads, by the relative cycle of their first read."""
    return [(own[i][0], own[i + count - 1][0], sum(e for _, e in own[i:i + count]) / count)
            for i in range(len(own) - count + 1)]


def measure(run_dir):
    run = cpr_targets.Run(run_dir)
    transfers = [t for t in run.transfers if t[1] == "R" and t[2] == FREQUENCY_ADDRESS]
    if any(response for _, _, _, _, response in transfers):
        raise ValueError("a FREQUENCY read with an error response")
    reads = [(cycle, cpr_targets.signed22(data) * cpr_targets.SYMBOL_RATE / (1 << 22))
             for cycle, _, _, data, _ in transfers]
    chan = channel_frequency(run)
    figures = []
    for label, reference, truth, end in phases(run):
        own = [(c - reference, f - truth) for c, f in reads if reference <= c < end]
        judged = [(t, e) for t, e in own if SETTLE <= t < SPAN]
        expected = (SPAN - SETTLE) // READ_EVERY
        if len(judged) < expected - 1:
            raise ValueError(f"{label}: {len(judged)} FREQUENCY reads from {SETTLE} to {SPAN} "
                             f"cycles, expected {expected}")
        long_means = window_means(own, WINDOW_READS)
        late = [(t0, t1, m) for t0, t1, m in long_means if t0 >= SETTLE and t1 < SPAN]
        short = [m for t0, t1, m in window_means(own, SHORT_READS) if t0 >= SETTLE and t1 < SPAN]
        if not late or not short:
            raise ValueError(f"{label}: no whole window from {SETTLE} to {SPAN} cycles")
        # Settling time
        bad = [t0 for t0, t1, m in long_means if t1 < SPAN and abs(m) > TOLERANCE]
        settled_from = max(bad) + READ_EVERY if bad else 0
        # Channel wander over the same windows
        wander_long = max(abs(chan(reference + t0, reference + t1 + READ_EVERY) - truth)
                          for t0, t1, _ in late)
        wander_short = max(
            abs(chan(reference + t0, reference + t1 + READ_EVERY) - truth)
            for t0, t1, _ in window_means(own, SHORT_READS) if t0 >= SETTLE and t1 < SPAN)
        figures.append({
            "phase": label,
            "offset": truth,
            "window_worst": max(abs(m) for _, _, m in late),
            "short_worst": max(abs(m) for m in short),
            "single_worst": max(abs(e) for _, e in judged),
            "single_over": sum(1 for _, e in judged if abs(e) > TOLERANCE),
            "short_over": sum(1 for m in short if abs(m) > TOLERANCE),
            "reads": len(judged),
            "settled_from": settled_from,
            "wander_long": wander_long,
            "wander_short": wander_short,
        })
    slip_bits = cpr_targets.SLIP_X | cpr_targets.SLIP_Y
    slips = sum(1 for u in run.out_user[:run.cycles] if u & slip_bits)
    # First header with a valid word as received
    first_valid = next((f["index"] for f in run.frames
                        if run.frame_in_segment(f, 0) and f["mode"] in cpr_targets.ALIGN_KEPT
                        and cpr_targets.received_word(run, f, LEVEL)), None)
    if first_valid is None:
        raise ValueError("no header with a valid control word")
    return figures, slips, first_valid


def spread(values):
    values = sorted(values)
    return (f"{values[0] / 1e3:.1f} to {values[-1] / 1e3:.1f} kHz "
            f"(median {statistics.median(values) / 1e3:.1f})")


def check_lines(out):
    """The planned checks of a run and the ones that failed, or None when incomplete."""
    planned = next((l.split()[1:] for l in out.splitlines() if l.startswith("CHECK-PLAN")), None)
    results = {}
    for line in out.splitlines():
        fields = line.split(maxsplit=3)
        if len(fields) >= 3 and fields[0] == "CHECK":
            results[fields[1]] = (fields[2], fields[3] if len(fields) > 3 else "")
    if planned is None or "CHECK-END" not in out.splitlines() or set(results) != set(planned):
        return None
    return {name: detail for name, (verdict, detail) in results.items() if verdict != "PASS"}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=250, help="runs per sign of the offset")
    parser.add_argument("--first-seed", type=int, default=5001)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--linewidth", type=float, default=LINEWIDTH)
    parser.add_argument("--esn0", type=float, default=ESN0_DB)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "cpr_freq_capture"))
    parser.add_argument("--output", default=None, help="also write the report here")
    args = parser.parse_args()

    build_dir = os.path.abspath(args.build_dir)
    case_dir = os.path.join(build_dir, "cases")
    os.makedirs(case_dir, exist_ok=True)
    jobs = []
    # One seed a run
    for group, (sign, tag) in enumerate(((1, "p"), (-1, "m"))):
        for index in range(args.seeds):
            seed = args.first_seed + group * args.seeds + index
            case = make_case(seed, sign, args.linewidth, args.esn0)
            jobs.append((f"freq_capture_{tag}{seed}", case, build_dir, case_dir))

    lines = []

    def say(text):
        print(text, flush=True)
        lines.append(text)

    say(f"frequency capture: {len(jobs)} runs, Es/N0 {args.esn0} dB, linewidth "
        f"{args.linewidth / 1e3:.0f} kHz, LEVEL {LEVEL}, seeds {args.first_seed} to "
        f"{args.first_seed + args.seeds - 1} for +5 -> +4 MHz and the next {args.seeds} for "
        f"-5 -> -4 MHz")
    say(f"target: from {SETTLE} cycles after reset or the step, every mean of {WINDOW_READS} "
        f"reads ({WINDOW_READS * READ_EVERY} cycles) within {TOLERANCE / 1e3:.0f} kHz, judged "
        f"up to {SPAN} cycles after")
    started = time.time()
    # First run builds the bench
    results = [run_one(jobs[0])]
    with ThreadPool(max(1, args.jobs)) as pool:
        results += pool.map(run_one, jobs[1:])

    failed = []
    lost = []
    rows = []
    total_slips = 0
    acquired_at = {}
    for name, code, out, run_dir in results:
        log = os.path.join(case_dir, name + ".log")
        failures = check_lines(out)
        # A frame left wrong is a miss of this target, and the run is still measured
        frames = (failures or {}).get("frames", "")
        wrong = "leave with wrong hard decisions" in frames and "more)" not in frames
        if (failures is None or (code != 0) != bool(failures) or set(failures) - {"frames"}
                or (failures and not wrong)):
            failed.append(name)
            detail = "; ".join(f"{k}: {v}" for k, v in (failures or {}).items())
            say(f"{name}: run FAILED (exit {code}{', ' + detail if detail else ''}), log in {log}")
            continue
        if failures:
            lost.append(name)
            say(f"{name}: frames left wrong ({failures['frames']})")
        found = re.search(r"acquisition expected at frames \[(\d+)\]", out)
        try:
            if not found:
                raise ValueError("no acquisition frame in the run's log")
            figures, slips, first_valid = measure(run_dir)
        except (OSError, ValueError) as error:
            failed.append(name)
            say(f"{name}: not measured ({error})")
            continue
        total_slips += slips
        frame = int(found.group(1))
        acquired_at[(first_valid, frame)] = acquired_at.get((first_valid, frame), 0) + 1
        for fig in figures:
            rows.append((name, fig))
            say(f"{name} {fig['phase']:5s} {fig['offset'] / 1e6:+.0f} MHz: worst "
                f"{WINDOW_READS}-read mean {fig['window_worst'] / 1e3:6.1f} kHz, "
                f"{SHORT_READS}-read {fig['short_worst'] / 1e3:6.1f} kHz, read "
                f"{fig['single_worst'] / 1e3:6.1f} kHz ({fig['single_over']} of {fig['reads']} "
                f"beyond), channel {fig['wander_long'] / 1e3:5.1f} / "
                f"{fig['wander_short'] / 1e3:5.1f} kHz, settled from {fig['settled_from']}, "
                f"acquired at frame {frame}, {slips} slip marks")

    say("")
    for phase in ("reset", "step"):
        own = [f for _, f in rows if f["phase"] == phase]
        if not own:
            continue
        say(f"{phase}: {len(own)} runs, from {SETTLE} to {SPAN} cycles after:")
        say(f"  worst {WINDOW_READS}-read mean per run (the target) "
            f"{spread(f['window_worst'] for f in own)}; every {WINDOW_READS}-read mean within "
            f"{TOLERANCE / 1e3:.0f} kHz from {max(f['settled_from'] for f in own)} cycles on "
            f"at the latest")
        say(f"  worst {SHORT_READS}-read mean per run {spread(f['short_worst'] for f in own)}, "
            f"{sum(1 for f in own if f['short_over'])} runs with one beyond "
            f"{TOLERANCE / 1e3:.0f} kHz")
        say(f"  worst single read per run {spread(f['single_worst'] for f in own)}, "
            f"{sum(1 for f in own if f['single_over'])} runs with one beyond "
            f"{TOLERANCE / 1e3:.0f} kHz")
        say(f"  channel's own mean frequency off the offset, worst per run: over "
            f"{WINDOW_READS * READ_EVERY} cycles {spread(f['wander_long'] for f in own)}, over "
            f"{SHORT_READS * READ_EVERY} cycles {spread(f['wander_short'] for f in own)}")
    if rows:
        say(f"slip marks (corrected slips) over all runs: {total_slips}")
        say("acquisition (first valid control word in frame j, phase right from the header "
            "of frame k, ACQUIRED from the next header on): " + ", ".join(
                f"j = {j}, k = {k} in {v} runs" for (j, k), v in sorted(acquired_at.items())))
    missed = sorted({n for n, f in rows if f["window_worst"] > TOLERANCE})
    verdict = "PASS" if not failed and not missed and not lost and rows else "FAIL"
    if failed:
        say(f"runs failed or not measured: {len(failed)} ({', '.join(failed[:8])})")
    say(f"runs with a 6,000-cycle mean beyond {TOLERANCE / 1e3:.0f} kHz: {len(missed)}"
        + (f" ({', '.join(missed[:8])})" if missed else ""))
    say(f"runs with a frame from acquisition on left wrong, not explained by a slip mark: "
        f"{len(lost)}" + (f" ({', '.join(lost)})" if lost else ""))
    say(f"frequency capture {verdict} ({len(jobs)} runs, {time.time() - started:.0f} s)")
    if args.output:
        with open(args.output, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
