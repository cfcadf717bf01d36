#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "model"))

from nyk import channel, encoder, estimator, header  # noqa: E402
from nyk.code import CodeTable  # noqa: E402

LANES = 16
INFO_BITS = 24 * 256
TARGET_DB = 0.3

_table = None


def code_table():
    global _table
    if _table is None:
        _table = CodeTable(256)
    return _table


def line_frame(e, rng, fill=False, fill_source=None):
    """Line bits of one frame as the encoder sends it."""
    cw = header.control_word(e, e, 0, 8)
    info = None if fill else rng.integers(0, 2, size=INFO_BITS, dtype=np.uint8)
    return encoder.frame_bits(code_table(), info, e, cw, fill_source)


def window(esn0_db, scale, e, rng, fill=False, fill_source=None):
    """One frame of port beats, (beats, 16) signed LLRs."""
    bits = line_frame(e, rng, fill, fill_source)
    received = channel.awgn(channel.qam16_modulate(bits), esn0_db, rng)
    llr = channel.demap_llr(received, esn0_db, scale)
    return llr.reshape(-1, LANES)


def run(esn0_db, scale, e, frames, rng, fill=False):
    """Errors in dB of consecutive frames from reset, NaN for a skipped frame."""
    state = estimator.Estimator()
    source = encoder.FillSequence()
    errors = np.full(frames, np.nan)
    for index in range(frames):
        counts = estimator.histogram_array(window(esn0_db, scale, e, rng, fill, source))
        value = state.frame(counts)
        if value is not None:
            errors[index] = value / 256.0 - esn0_db
    return errors


def grid(args, rng):
    start, stop, step = (float(v) for v in args.snr.split(":"))
    snrs = np.arange(start, stop + step / 2, step)
    scales = [float(v) for v in args.scales.split(",")]
    print("Es/N0  scale   bias    rms   max|err|  beyond 0.3 dB")
    total = misses = 0
    worst = 0.0
    for snr in snrs:
        for scale in scales:
            errors = run(snr, scale, args.rate, args.settle + args.frames, rng,
                         args.fill)[args.settle:]
            beyond = int(np.sum(~(np.abs(errors) <= TARGET_DB)))
            total += len(errors)
            misses += beyond
            worst = max(worst, float(np.nanmax(np.abs(errors))))
            print(f"{snr:5.2f}  {scale:4.2f}  {np.nanmean(errors):6.3f}  "
                  f"{np.sqrt(np.nanmean(errors ** 2)):5.3f}  {np.nanmax(np.abs(errors)):6.3f}"
                  f"   {beyond}/{len(errors)}")
    print(f"frames beyond {TARGET_DB} dB: {misses} of {total}, worst {worst:.3f} dB")


def settling(args, rng):
    points = [(6.0, 0.7), (6.0, 1.4), (11.0, 1.0), (16.0, 0.7), (16.0, 1.4)]
    marks = [0, 1, 2, 4, 8, 16, 24, 32, 48, 63]
    print("Es/N0  scale  fraction within 0.3 dB at frame " + " ".join(f"{m:>5}" for m in marks))
    for snr, scale in points:
        errors = np.array([run(snr, scale, args.rate, 64, rng) for _ in range(args.runs)])
        within = np.mean(np.abs(errors) <= TARGET_DB, axis=0)
        print(f"{snr:5.2f}  {scale:4.2f}  {' ' * 33}" + " ".join(f"{within[m]:5.2f}" for m in marks))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr", default="6:16:1", help="start:stop:step in dB")
    parser.add_argument("--scales", default="0.7,0.85,1.0,1.2,1.4")
    parser.add_argument("--rate", type=int, default=8)
    parser.add_argument("--settle", type=int, default=64)
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--fill", action="store_true", help="idle source, fill frames only")
    parser.add_argument("--settling", action="store_true",
                        help="fraction of runs within the bound against frames from reset")
    parser.add_argument("--runs", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    if args.settling:
        settling(args, rng)
    else:
        grid(args, rng)


if __name__ == "__main__":
    main()
