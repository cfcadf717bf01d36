#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dm import arith, model  # noqa: E402
from nyk import channel, decoder, encoder, header  # noqa: E402
from nyk.code import CodeTable  # noqa: E402

LIFT = 256
BLOCK = LIFT // 2
HEADER_CYCLES = header.HEADER_BITS // 16
TARGET_FER = 1e-2
STEP_DB = 0.25
REFINE_DB = 0.06
BATCH = 100
CHUNK = 8
ENOUGH_ERRORS = 100
REQUIRED_GAIN_DB = 0.2
RATE_MATCH = 0.03

_table = None


def table():
    global _table
    if _table is None:
        _table = CodeTable(LIFT)
    return _table


# FRAME RATES

def frame_cycles(e):
    return (28 + e) * LIFT // 16 + HEADER_CYCLES


def net_rate(weight, e):
    """Client bits a cycle of a frame at composition W and rate index e."""
    return model.payload_size(weight, LIFT) / frame_cycles(e)


def closest_uniform(weight, e):
    target = net_rate(weight, e)
    return min(range(9), key=lambda u: abs(net_rate(0, u) - target))


def energy_offset_db(weight):
    """Grid-referenced Es/N0 minus the true Es/N0 of the shaped signal."""
    p = weight / BLOCK
    return 10 * math.log10(5 / (1 + 8 * p))


# SHAPED LINE ORDER

def shaped_order():
    """Codeword bit on each line position of the shaped part, and the amplitude-lane mask."""
    beats = 28 * LIFT // 16
    order = np.zeros(28 * LIFT, np.int64)
    amplitude = np.zeros(28 * LIFT, bool)
    j = np.arange(beats)[:, None]
    i = np.arange(8)[None, :]
    order[(16 * j + 2 * i + 1).ravel()] = (8 * j + i).ravel()
    order[(16 * j + 2 * i).ravel()] = (14 * LIFT + 8 * j + i).ravel()
    amplitude[(16 * j + 2 * i + 1).ravel()] = True
    return order, amplitude


def shaped_batch(job):
    """Frame errors of shaped frames: (frames, decoded-frame errors, client mismatches)."""
    weight, esn0_db, seed, frames = job
    rng = np.random.default_rng(seed)
    size = model.payload_size(weight, LIFT)
    k = arith.size(BLOCK, weight)
    p = weight / BLOCK
    clients = rng.integers(0, 2, (frames, size), dtype=np.uint8)
    info = np.stack([model.transmit_frame(c, weight, LIFT) for c in clients])
    word = encoder.encode(table(), info, 0)
    order, amplitude = shaped_order()
    pn = header.scrambler_bits(word.shape[-1]) & ~amplitude
    line = word[:, order] ^ pn
    grid_db = esn0_db + energy_offset_db(weight)
    received = channel.awgn(channel.qam16_modulate(line), grid_db, rng)
    llr_line = channel.maxlog_llr(received, grid_db) * (1.0 - 2.0 * pn)
    llr_line[:, amplitude] += math.log((1 - p) / p)
    llr = np.empty_like(llr_line)
    llr[:, order] = llr_line
    decoded = decoder.decode_float(table(), llr, 0)
    wrong = (decoded.info != info).any(axis=1)
    mismatches = 0
    for f in np.flatnonzero(~wrong):
        bits, errors = model.receive_packet(decoded.info[f], weight, LIFT)
        mismatches += int(any(errors) or not np.array_equal(bits, clients[f]))
    assert 28 * k + 10 * LIFT == size
    return frames, int(wrong.sum()), mismatches


def uniform_batch(job):
    e, esn0_db, seed, frames = job
    rng = np.random.default_rng(seed)
    info = rng.integers(0, 2, (frames, 24 * LIFT), dtype=np.uint8)
    word = encoder.encode(table(), info, e)
    pn = header.scrambler_bits(word.shape[-1])
    received = channel.awgn(channel.qam16_modulate(word ^ pn), esn0_db, rng)
    llr = channel.maxlog_llr(received, esn0_db) * (1.0 - 2.0 * pn)
    decoded = decoder.decode_float(table(), llr, e)
    return frames, int((decoded.info != info).any(axis=1).sum()), 0


# THRESHOLD SEARCH

def measure(pool, work, setting, esn0_db, frames, seed):
    jobs = [(setting, esn0_db, seed * 1000003 + int(round(esn0_db * 1000)) * 101 + k, BATCH)
            for k in range(frames // BATCH)]
    done = errors = mismatches = 0
    for start in range(0, len(jobs), CHUNK):
        for n, wrong, bad in pool.map(work, jobs[start:start + CHUNK]):
            done += n
            errors += wrong
            mismatches += bad
        if errors >= ENOUGH_ERRORS:
            break
    return done, errors, mismatches


def crossing(points):
    """Es/N0 where log FER falls through the target, interpolated in its bracket."""
    above = [x for x, (n, e) in points.items() if e / n > TARGET_FER]
    below = [x for x, (n, e) in points.items() if e / n <= TARGET_FER]
    if not above or not below:
        return None
    low = max(above)
    higher = [x for x in below if x > low]
    if not higher:
        return None
    high = min(higher)
    f0 = points[low][1] / points[low][0]
    f1 = max(points[high][1], 0.5) / points[high][0]
    t = (math.log10(f0) - math.log10(TARGET_FER)) / (math.log10(f0) - math.log10(f1))
    return low + t * (high - low), high - low


def fitted_crossing(points):
    """Target crossing of a weighted straight-line fit of log FER near the target.

    The bisection's last points each hold about 20 errors, so one of them can
    land on the wrong side of the target. A fit over every point from 2e-3 to
    5e-2, weighted by its error count, uses all of them.
    """
    near = [(x, n, e) for x, (n, e) in points.items() if e >= 5 and 2e-3 <= e / n <= 5e-2]
    if len({x for x, _, _ in near}) < 2:
        return None
    x = np.array([p[0] for p in near])
    y = np.log10([p[2] / p[1] for p in near])
    slope, intercept = np.polyfit(x, y, 1, w=np.sqrt([p[2] for p in near]))
    if slope >= 0:
        return None
    return (math.log10(TARGET_FER) - intercept) / slope


def search(pool, work, setting, start_db, frames, seed, log, label):
    points = {}
    mismatches = 0

    def visit(esn0):
        nonlocal mismatches
        if esn0 in points:
            return
        done, errors, bad = measure(pool, work, setting, esn0, frames, seed)
        points[esn0] = (done, errors)
        mismatches += bad
        log(f"{label:>10}  Es/N0 {esn0:7.3f} dB  frames {done:5d}  errors {errors:4d}  "
            f"FER {errors / done:.4f}")

    esn0 = start_db
    for _ in range(16):
        visit(esn0)
        fers = [e / n for n, e in points.values()]
        if not any(f > TARGET_FER for f in fers):
            esn0 = min(points) - STEP_DB
        elif not any(f <= TARGET_FER for f in fers) or crossing(points) is None:
            esn0 = max(points) + STEP_DB
        else:
            break
    for _ in range(6):
        found = crossing(points)
        if found is None or found[1] <= REFINE_DB:
            break
        above = max(x for x, (n, e) in points.items() if e / n > TARGET_FER)
        visit(round(above + found[1] / 2, 4))
    found = crossing(points)
    fitted = fitted_crossing(points)
    if found is not None:
        log(f"{label:>10}  crossing {found[0]:.3f} dB in its bracket, "
            f"{'none' if fitted is None else f'{fitted:.3f} dB'} by the fit")
    return (fitted if fitted is not None else (None if found is None else found[0])), points, mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--weight", type=int, default=37)
    parser.add_argument("--rate-index", type=int, default=0, help="rate index e of the shaped frames")
    parser.add_argument("--uniform-rate-index", type=int, default=None)
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--jobs", type=int, default=min(8, os.cpu_count() or 1))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--shaped-start", type=float, default=11.25)
    parser.add_argument("--uniform-start", type=float, default=12.0)
    parser.add_argument("--output", default=None)
    args = parser.parse_args()

    lines = []

    def log(text):
        print(text, flush=True)
        lines.append(text)

    start = time.time()
    weight, e = args.weight, args.rate_index
    uniform = closest_uniform(weight, e) if args.uniform_rate_index is None else args.uniform_rate_index
    shaped_rate, uniform_rate = net_rate(weight, e), net_rate(0, uniform)
    ratio = uniform_rate / shaped_rate - 1
    p = weight / BLOCK
    log(f"shaped W = {weight}, N = {BLOCK}, k = {arith.size(BLOCK, weight)}, e = {e}: "
        f"D = {model.payload_size(weight, LIFT)} bits in {frame_cycles(e)} cycles, "
        f"{shaped_rate:.3f} bits a cycle")
    log(f"uniform e = {uniform}: D = {24 * LIFT} bits in {frame_cycles(uniform)} cycles, "
        f"{uniform_rate:.3f} bits a cycle ({100 * ratio:+.2f}%)")
    log(f"prior ln((1-p)/p) = {math.log((1 - p) / p):.3f}, "
        f"estimator offset 10 log10(5/(1+8p)) = {energy_offset_db(weight):.3f} dB "
        f"({round(256 * energy_offset_db(weight))} in 1/256 dB)")
    log(f"floating-point decoder, {args.frames} frames a point, FER target {TARGET_FER}")

    with Pool(args.jobs) as pool:
        shaped, _, mismatches = search(pool, shaped_batch, weight, args.shaped_start, args.frames,
                                       args.seed, log, "shaped")
        flat, _, _ = search(pool, uniform_batch, uniform, args.uniform_start, args.frames,
                            args.seed + 1, log, "uniform")

    log("")
    failed = shaped is None or flat is None or abs(ratio) > RATE_MATCH or mismatches
    log(f"{mismatches} correctly decoded shaped frames failed to dematch to their client bits")
    if shaped is None or flat is None:
        log("threshold not bracketed")
    else:
        gain = flat - shaped
        verdict = "meets" if gain >= REQUIRED_GAIN_DB else "MISSES"
        failed |= gain < REQUIRED_GAIN_DB
        log(f"shaped {shaped:.2f} dB, uniform {flat:.2f} dB, gain {gain:.2f} dB: "
            f"{verdict} {REQUIRED_GAIN_DB} dB")
    log(f"wall time {time.time() - start:.0f} s")
    if args.output:
        with open(args.output, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
