#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time
import traceback
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import est_accuracy  # noqa: E402

TARGET_DB = est_accuracy.TARGET_DB
CONFIDENCE = 0.95

# Edges of the range, the inner points that came nearest 0.3 dB in the
# 200-frame grid run, and the middle
SNRS = (6.0, 7.0, 8.0, 9.0, 10.0, 11.0, 12.0, 13.0, 14.0, 15.0, 16.0)
SCALES = (0.7, 0.85, 1.0, 1.2, 1.4)
INNER = ((7.0, 1.2), (8.0, 1.2), (15.0, 1.2), (11.0, 1.0))


def default_points():
    points = [(snr, scale) for snr in (SNRS[0], SNRS[-1]) for scale in SCALES]
    points += [(snr, scale) for snr in SNRS[1:-1] for scale in (SCALES[0], SCALES[-1])]
    points += list(INNER)
    return sorted(points)


def parse_points(text):
    points = []
    for item in text.split(","):
        snr, scale = item.split(":")
        points.append((float(snr), float(scale)))
    return points


def binomial_cdf(count, frames, rate):
    if rate <= 0.0:
        return 1.0
    if rate >= 1.0:
        return 0.0 if count < frames else 1.0
    total = 0.0
    for k in range(count + 1):
        log_term = (math.lgamma(frames + 1) - math.lgamma(k + 1) - math.lgamma(frames - k + 1)
                    + k * math.log(rate) + (frames - k) * math.log1p(-rate))
        total += math.exp(log_term)
    return total


def upper_bound(count, frames):
    """One-sided upper confidence bound on a binomial rate (Clopper-Pearson)."""
    if count == 0:
        return 3.0 / frames
    if count >= frames:
        return 1.0
    low, high = count / frames, 1.0
    for _ in range(100):
        middle = 0.5 * (low + high)
        if binomial_cdf(count, frames, middle) > 1.0 - CONFIDENCE:
            low = middle
        else:
            high = middle
    return high


def measure(job):
    snr, scale, rate, settle, frames, seed = job
    start = time.time()
    try:
        rng = np.random.default_rng([seed, round(snr * 100), round(scale * 100)])
        errors = est_accuracy.run(snr, scale, rate, settle + frames, rng)[settle:]
    except Exception:
        return {"snr": snr, "scale": scale, "failure": traceback.format_exc()}
    return {"snr": snr, "scale": scale, "errors": errors, "seconds": time.time() - start}


def summary(result, frames):
    errors = result["errors"]
    skipped = int(np.sum(np.isnan(errors)))
    # A skipped window gives no estimate, so it counts as a miss.
    beyond = int(np.sum(~(np.abs(errors) <= TARGET_DB)))
    scored = errors[~np.isnan(errors)]
    problem = None
    if len(errors) != frames:
        problem = f"{len(errors)} frames of {frames}"
    elif len(scored) == 0:
        problem = "no frame gave an estimate"
    return {"frames": len(errors), "skipped": skipped, "beyond": beyond,
            "rate": beyond / max(1, len(errors)), "bound": upper_bound(beyond, len(errors)),
            "worst": float(np.max(np.abs(scored))) if len(scored) else float("nan"),
            "mean": float(np.mean(scored)) if len(scored) else float("nan"),
            "spread": float(np.std(scored)) if len(scored) else float("nan"),
            "problem": problem}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--points", help="Es/N0:scale,... (default: the range's edges and "
                                         "the inner points nearest the bound)")
    parser.add_argument("--frames", type=int, default=20000, help="scored frames per point")
    parser.add_argument("--settle", type=int, default=64)
    parser.add_argument("--rate", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--output", help="also write the table to this file")
    args = parser.parse_args()

    points = parse_points(args.points) if args.points else default_points()
    jobs = [(snr, scale, args.rate, args.settle, args.frames, args.seed) for snr, scale in points]
    start = time.time()
    if args.jobs > 1:
        with Pool(args.jobs) as pool:
            results = pool.map(measure, jobs, chunksize=1)
    else:
        results = [measure(job) for job in jobs]

    lines = [f"e = {args.rate}, {args.settle} settling frames from reset, then {args.frames} "
             f"scored frames a point, seed {args.seed}",
             f"{'Es/N0':>5}  {'scale':>5}  {'frames':>6}  {'beyond':>6}  {'rate':>8}  "
             f"{'95% bound':>9}  {'worst':>6}  {'mean':>7}  {'spread':>6}  {'skipped':>7}  "
             f"{'seconds':>7}"]
    failed = []
    total_frames = total_beyond = 0
    worst = 0.0
    for result in results:
        label = f"{result['snr']:5.2f}  {result['scale']:5.2f}"
        if "failure" in result:
            lines.append(f"{label}  FAILED")
            failed.append((label, result["failure"]))
            continue
        row = summary(result, args.frames)
        if row["problem"]:
            lines.append(f"{label}  FAILED, {row['problem']}")
            failed.append((label, row["problem"]))
            continue
        total_frames += row["frames"]
        total_beyond += row["beyond"]
        worst = max(worst, row["worst"])
        lines.append(f"{label}  {row['frames']:6d}  {row['beyond']:6d}  {row['rate']:8.2e}  "
                     f"{row['bound']:9.2e}  {row['worst']:6.3f}  {row['mean']:7.3f}  "
                     f"{row['spread']:6.3f}  {row['skipped']:7d}  {result['seconds']:7.1f}")
    lines.append(f"frames beyond {TARGET_DB} dB: {total_beyond} of {total_frames}, "
                 f"worst {worst:.3f} dB, {time.time() - start:.0f} s with {args.jobs} processes")
    for label, reason in failed:
        lines.append(f"point {label.split()[0]} dB, scale {label.split()[1]} not computed: "
                     f"{reason.strip()}")
    text = "\n".join(lines)
    print(text)
    if args.output:
        os.makedirs(os.path.dirname(os.path.abspath(args.output)), exist_ok=True)
        with open(args.output, "w") as handle:
            handle.write(text + "\n")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
