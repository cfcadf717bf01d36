#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "model"))

from nyk import channel, encoder, estimator, header, shape  # noqa: E402
from nyk.code import CodeTable  # noqa: E402

LANES = 16
LIFT = 256
INFO_BITS = 24 * LIFT
BLOCK = LIFT // 2
TARGET_DB = 0.3

_table = None


def code_table():
    global _table
    if _table is None:
        _table = CodeTable(256)
    return _table


def line_frame(e, rng, fill=False, fill_source=None, weight=None):
    """Line bits of one frame as the encoder sends it.

    With a weight the frame is a shaped data frame whose information columns
    0..13 hold blocks of Z/2 bits with weight ones each.
    """
    cw = header.control_word(e, e, 0, 8)
    if fill:
        info = None
    elif weight is None:
        info = rng.integers(0, 2, size=INFO_BITS, dtype=np.uint8)
    else:
        amplitude = shape.composition(rng, 14 * LIFT // BLOCK, BLOCK, weight)
        info = np.concatenate([amplitude, rng.integers(0, 2, 10 * LIFT, dtype=np.uint8)])
    return encoder.frame_bits(code_table(), info, e, cw, fill_source, shaped=weight is not None)


def window(esn0_db, scale, e, rng, fill=False, fill_source=None, weight=None):
    """One frame of port beats, (beats, 16) signed LLRs, and the frame's own Es/N0.

    The channel's Es/N0 is that of the uniform grid, whose symbol energy is
    10. The frame's own value counts the energy that its symbols carry.
    """
    bits = line_frame(e, rng, fill, fill_source, weight)
    symbols = channel.qam16_modulate(bits)
    received = channel.awgn(symbols, esn0_db, rng)
    llr = channel.demap_llr(received, esn0_db, scale)
    energy = float(np.mean(np.abs(symbols) ** 2))
    return llr.reshape(-1, LANES), esn0_db + 10 * np.log10(energy / channel.SYMBOL_ENERGY)


def run(esn0_db, scale, e, frames, rng, fill=False, weight=None, reference="frame"):
    """Errors in dB of consecutive frames from reset, NaN for a skipped frame.

    In shaped mode the estimator subtracts the composition's offset, and the
    error is taken against the frame's own Es/N0 (reference "frame") or
    against that of a fully shaped signal ("shaped"). esn0_db is then the
    value of the uniform grid.
    """
    state = estimator.Estimator()
    source = encoder.FillSequence()
    errors = np.full(frames, np.nan)
    offset = None if weight is None else shape.energy_offset(weight, BLOCK)
    for index in range(frames):
        llr, own = window(esn0_db, scale, e, rng, fill, source, weight)
        value = state.frame(estimator.histogram_array(llr), offset)
        truth = esn0_db
        if weight is not None:
            truth = own if reference == "frame" else esn0_db - offset_db(weight)
        if value is not None:
            errors[index] = value / 256.0 - truth
    return errors


def offset_db(weight):
    p = weight / BLOCK
    return 10 * np.log10(5 / (1 + 8 * p))


def grid(args, rng, weight=None):
    start, stop, step = (float(v) for v in args.snr.split(":"))
    snrs = np.arange(start, stop + step / 2, step)
    scales = [float(v) for v in args.scales.split(",")]
    if weight is not None:
        print(f"shaped, W = {weight} of N = {BLOCK}, OFFSET = {shape.energy_offset(weight, BLOCK)}"
              f" ({offset_db(weight):.2f} dB), e = {args.rate}, against the "
              f"{'frame' + chr(39) + 's own' if args.reference == 'frame' else 'fully shaped'} "
              "Es/N0, listed at the true Es/N0 of a fully shaped signal")
    print("Es/N0  scale   bias    rms   max|err|  beyond 0.3 dB")
    total = misses = 0
    worst = 0.0
    for snr in snrs:
        # In shaped mode the point is given as a shaped signal's Es/N0
        channel_snr = snr if weight is None else snr + offset_db(weight)
        for scale in scales:
            errors = run(channel_snr, scale, args.rate, args.settle + args.frames, rng,
                         args.fill, weight, args.reference)[args.settle:]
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
    parser.add_argument("--shaped", metavar="W,...",
                        help="shaped data frames at these weights of N = 128, with SHAPE_OFFSET "
                             "set for each")
    parser.add_argument("--reference", choices=("frame", "shaped"), default="frame",
                        help="in shaped mode, score against the frame's own Es/N0 or a fully "
                             "shaped signal's")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    if args.settling:
        settling(args, rng)
    elif args.shaped:
        for weight in (int(v) for v in args.shaped.split(",")):
            grid(args, rng, weight)
    else:
        grid(args, rng)


if __name__ == "__main__":
    main()
