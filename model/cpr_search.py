#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cpr import channel, floating  # noqa: E402
import cpr_accuracy as accuracy  # noqa: E402

SEARCHES = ("polarization", "joint")
BLOCK = 32          # beats a slip is judged over
SETTLE = 4000       # beats left out of the slip count while the loops settle
SLIP_POINT = 13.5


def quadrants(datapath, stream, sent):
    """Majority quadrant of the unwrap's output against the sent symbols, per block and
    polarization, (blocks, 2)."""
    base = datapath.base(stream)
    truth = channel.map_symbols(sent.reshape(-1))
    turn = np.round(np.angle(base * np.conj(truth)) / (np.pi / 2)).astype(np.int64) & 3
    blocks = len(turn) // BLOCK
    result = np.zeros((blocks, 2), np.int64)
    for pol in range(2):
        per_block = turn[:blocks * BLOCK, [pol, pol + 2]].reshape(blocks, -1)
        votes = np.stack([(per_block == q).sum(axis=1) for q in range(4)], axis=1)
        result[:, pol] = np.argmax(votes, axis=1)
    return result


def count_slips(datapath, sent):
    """Quadrant changes per polarization after the settling time, and those in both at once."""
    each = both = 0
    for stream in range(datapath.received.shape[0]):
        q = quadrants(datapath, stream, sent[stream])[SETTLE // BLOCK:]
        changed = q[1:] != q[:-1]
        each += int(changed.sum())
        both += int((changed[:, 0] & changed[:, 1]).sum())
    return each, both


def errors(datapath, outputs, sent, payload):
    total = bits = unslipped = 0
    for stream, out in enumerate(outputs):
        acquired = np.flatnonzero(out.acquired)
        first = int(acquired[0]) if len(acquired) else None
        decided = channel.symbol_bits(out.output).reshape(-1, 16)
        e, n = accuracy.count_errors(decided, sent[stream], payload[stream], first)
        total += e
        bits += n
        truth = channel.map_symbols(sent[stream].reshape(-1))
        quadrant = np.round(np.angle(out.output * np.conj(truth)) / (np.pi / 2)).astype(int)
        aligned = channel.symbol_bits(out.output * 1j ** (-quadrant)).reshape(-1, 16)
        unslipped += accuracy.count_errors(aligned, sent[stream], payload[stream], first)[0]
    return total, bits, unslipped


def point(job):
    """Both searches on the same streams of one offset and Es/N0."""
    seed, count, beats, esn0_db, offset, settings = job
    received, sent, payload = accuracy.streams(seed, count, beats, esn0_db, offset)
    result = {}
    for search in SEARCHES:
        datapath, outputs = floating.run(received, search=search, **settings.get(search, {}))
        e, n, u = errors(datapath, outputs, sent, payload)
        slips, common = count_slips(datapath, sent)
        result[search] = dict(errors=e, bits=n, unslipped=u, slips=slips, common=common,
                              beats=count * (beats - SETTLE))
    return result


# PENALTY AND SLIPS
def penalties(args, pool, settings):
    known = accuracy.known_phase_required()
    print(f"seed {args.seed}: {args.streams} streams of {args.beats} beats a point, "
          f"known phase {known:.2f} dB, settings {settings or 'default'}", flush=True)
    jobs = [(args.seed + 100 * k + j, args.streams, args.beats, p, offset, settings)
            for k, offset in enumerate(accuracy.OFFSETS) for j, p in enumerate(accuracy.POINTS_DB)]
    results = pool.map(point, jobs) if pool else [point(j) for j in jobs]
    worst = {s: -math.inf for s in SEARCHES}
    for k, offset in enumerate(accuracy.OFFSETS):
        rows = results[k * len(accuracy.POINTS_DB):(k + 1) * len(accuracy.POINTS_DB)]
        for search in SEARCHES:
            bers = [r[search]["errors"] / max(r[search]["bits"], 1) for r in rows]
            clean = [r[search]["unslipped"] / max(r[search]["bits"], 1) for r in rows]
            need = accuracy.crossing(accuracy.POINTS_DB, bers)
            penalty = math.inf if need is None else need - known
            worst[search] = max(worst[search], penalty)
            at = rows[accuracy.POINTS_DB.index(SLIP_POINT)][search]
            rate = at["slips"] / (2 * at["beats"])
            print(f"  offset {offset / 1e6:+.0f} MHz, {search:12s}: BER "
                  + " ".join(f"{b:.4f}" for b in bers)
                  + f"; Es/N0 {accuracy.fmt(need)} dB (without slip bursts "
                  f"{accuracy.fmt(accuracy.crossing(accuracy.POINTS_DB, clean))} dB), penalty "
                  f"{penalty:.2f} dB; at {SLIP_POINT} dB {at['slips']} slips "
                  f"({at['common']} in both at once) in {2 * at['beats']} polarization beats, "
                  f"one in {1 / rate if rate else math.inf:.0f}", flush=True)
    for search in SEARCHES:
        accuracy.verdict(f"worst penalty, {search} search", worst[search],
                         accuracy.PENALTY_FLOAT_DB)
    return worst


# FOLLOWING A STEP IN Y
def follow_one(job):
    seed, gain, degrees, esn0_db, count, beats, at = job
    rng = np.random.default_rng(seed)
    received = []
    for _ in range(count):
        bits, _ = channel.line_bits(beats, [accuracy.RATE], rng)
        received.append(channel.apply_channel(channel.map_symbols(bits), rng,
                                              linewidth=accuracy.LINEWIDTH, esn0_db=esn0_db,
                                              phase_steps=[(1, 2 * at, math.radians(degrees))]))
    datapath = floating.Datapath(np.array(received), search="joint", offset_gain=gain).run()
    step = -degrees / 360 * 64      # the estimate turns the step back
    before = datapath.offset[:, at - 1000:at].mean(axis=1)
    moved = datapath.offset[:, at:] - before[:, None]
    reached = np.flatnonzero(moved.mean(axis=0) / step >= 0.9)
    rise = int(reached[0]) + 1 if len(reached) else None
    jitter = float(datapath.offset[:, at - 4000:at].std(axis=1).mean())
    final = moved[:, -2000:].mean()
    return gain, degrees, esn0_db, rise, jitter, final, step


def following(args, pool):
    beats, at = 24000, 12000
    jobs = [(args.seed + 300 + g, g, d, e, 8, beats, at)
            for g in args.offset_gains for d in (10, 30) for e in (13.5, 20.0)]
    results = pool.map(follow_one, jobs) if pool else [follow_one(j) for j in jobs]
    for gain, degrees, esn0_db, rise, jitter, final, step in results:
        print(f"  offset gain 2^-{gain}, Y step {degrees} degrees ({-step:.2f}/64 turn) at "
              f"{esn0_db:g} dB: 90 % of the step after {rise} beats (mean of 8 streams, "
              f"2^G ln 10 = {2 ** gain * math.log(10):.0f}), settled on {-final:.2f}/64 turn, "
              f"offset jitter {jitter:.2f}/64 turn rms", flush=True)


# STEPS IN ONE OR BOTH POLARIZATIONS
STEP_CASES = (("Y +30", [(1, 30)]), ("X +15, Y -15", [(0, 15), (1, -15)]),
              ("X +25, Y -25", [(0, 25), (1, -25)]), ("X +50, Y +50", [(0, 50), (1, 50)]))
SPANS = ((-2000, 0), (0, 300), (300, 2000), (2000, 4000))


def steps_one(job):
    seed, steps, esn0_db, count, settings = job
    at, beats = 10000, 14000
    rng = np.random.default_rng(seed)
    received, sent = [], []
    for _ in range(count):
        bits, _ = channel.line_bits(beats, [accuracy.RATE], rng)
        received.append(channel.apply_channel(
            channel.map_symbols(bits), rng, linewidth=accuracy.LINEWIDTH, esn0_db=esn0_db,
            phase_steps=[(pol, 2 * at, math.radians(d)) for pol, d in steps]))
        sent.append(bits.reshape(beats, 16))
    result = {}
    for search in SEARCHES:
        _, outputs = floating.run(np.array(received), search=search, **settings.get(search, {}))
        wrong = np.array([channel.symbol_bits(o.output).reshape(-1, 16) != sent[k]
                          for k, o in enumerate(outputs)])
        rates = []
        for low, high in SPANS:
            span = wrong[:, at + low:at + high].reshape(count, high - low, 4, 4)
            rates.append((span[:, :, [0, 2]].mean(), span[:, :, [1, 3]].mean()))
        result[search] = rates
    return result


def steps(args, pool, settings):
    jobs = [(args.seed + 400 + k, case, 16.0, 16, settings)
            for k, (_, case) in enumerate(STEP_CASES)]
    results = pool.map(steps_one, jobs) if pool else [steps_one(j) for j in jobs]
    spans = ", ".join(f"{low} to {high}" for low, high in SPANS)
    print(f"  BER of X / Y at 16 dB over beats {spans} from a step (16 streams)")
    for (name, _), result in zip(STEP_CASES, results):
        for search in SEARCHES:
            shown = "  ".join(f"{x:.4f}/{y:.4f}" for x, y in result[search])
            print(f"  {name:14s} degrees, {search:12s}: {shown}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--streams", type=int, default=48)
    parser.add_argument("--beats", type=int, default=40000)
    parser.add_argument("--offset-gain", type=int, default=6)
    parser.add_argument("--offset-gains", type=int, nargs="+", default=[5, 6, 8])
    parser.add_argument("--part", default="pfs",
                        help="p: penalty and slips, f: following time, s: phase steps")
    parser.add_argument("--quick", action="store_true", help="small sizes, a smoke run only")
    args = parser.parse_args()
    if args.quick:
        args.streams, args.beats, args.offset_gains = 2, 8000, [6]
    settings = {"joint": {"offset_gain": args.offset_gain}}
    start = time.time()
    pool = Pool(args.jobs) if args.jobs > 1 else None
    worst = None
    if "p" in args.part:
        worst = penalties(args, pool, settings)
    if "f" in args.part:
        following(args, pool)
    if "s" in args.part:
        steps(args, pool, settings)
    if pool:
        pool.close()
    print(f"cpr search comparison ({time.time() - start:.0f} s)")
    return 0 if worst is None or all(math.isfinite(w) for w in worst.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
