#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cpr import channel, floating, model, tables  # noqa: E402
from cpr.tracker import LOCKED  # noqa: E402

TARGET_BER = 2e-2
LINEWIDTH = 200e3
OFFSETS = (-5e6, 0.0, 5e6)
POINTS_DB = (12.5, 13.0, 13.5, 14.0, 14.5)
RATE = 8
HEADER_BITS = 128
PENALTY_FLOAT_DB = 1.0
PENALTY_FIXED_DB = 0.2
FALSE_CORRECTION_DB = 10.0
THRESHOLD = 6
CLOCK = 600e6
# The corner of the grid turned by 45 degrees reaches 4.24 A, so A = 32 clips in 8 bits.
LEVEL = 24


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2))


def known_phase_ber(esn0_db):
    sigma = math.sqrt(channel.SYMBOL_ENERGY / 10 ** (esn0_db / 10) / 2)
    q1, q3, q5 = (q_function(k / sigma) for k in (1, 3, 5))
    return ((q1 + q3) / 2 + (2 * q1 + q3 - q5) / 2) / 2


def known_phase_required():
    low, high = 5.0, 20.0
    for _ in range(60):
        mid = (low + high) / 2
        low, high = (mid, high) if known_phase_ber(mid) > TARGET_BER else (low, mid)
    return (low + high) / 2


def crossing(points, bers):
    """Es/N0 at which the BER falls through the target, log-linear between points."""
    pairs = [(p, b) for p, b in zip(points, bers) if b > 0]
    for (p0, b0), (p1, b1) in zip(pairs, pairs[1:]):
        if b0 >= TARGET_BER > b1:
            t = (math.log10(b0) - math.log10(TARGET_BER)) / (math.log10(b0) - math.log10(b1))
            return p0 + t * (p1 - p0)
    return None


# STREAMS
def streams(seed, count, beats, esn0_db, offset, linewidth=LINEWIDTH):
    rng = np.random.default_rng(seed)
    received, sent, payload = [], [], []
    for _ in range(count):
        bits, starts = channel.line_bits(beats, [RATE], rng)
        mask = np.ones(len(bits), bool)
        for beat, slot, _ in starts:
            first = beat * 16 + slot * 4
            mask[first:first + HEADER_BITS] = False
        received.append(channel.apply_channel(channel.map_symbols(bits), rng, linewidth=linewidth,
                                              offset=offset, esn0_db=esn0_db))
        sent.append(bits.reshape(beats, 16))
        payload.append(mask.reshape(beats, 16))
    return np.array(received), sent, payload


def count_errors(decided, sent, payload, first):
    if first is None:
        return 0, 0
    wrong = (decided[first:] != sent[first:len(decided)]) & payload[first:len(decided)]
    return int(wrong.sum()), int(payload[first:len(decided)].sum())


def float_errors(received, sent, payload):
    """Bit errors and bits counted, and the errors left when every symbol takes the quadrant
    of the sent one (the slip bursts removed)."""
    _, outputs = floating.run(received)
    errors = bits = unslipped = 0
    for stream, out in enumerate(outputs):
        acquired = np.flatnonzero(out.acquired)
        first = int(acquired[0]) if len(acquired) else None
        decided = channel.symbol_bits(out.output).reshape(-1, 16)
        e, n = count_errors(decided, sent[stream], payload[stream], first)
        errors += e
        bits += n
        truth = channel.map_symbols(sent[stream].reshape(-1))
        quadrant = np.round(np.angle(out.output * np.conj(truth)) / (np.pi / 2)).astype(int)
        aligned = channel.symbol_bits(out.output * 1j ** (-quadrant)).reshape(-1, 16)
        unslipped += count_errors(aligned, sent[stream], payload[stream], first)[0]
    return errors, bits, unslipped


def fixed_errors_one(job):
    received, sent, payload, level = job
    i, q = channel.quantize(received, level)
    rst, valid, data = channel.place(model.join_beats(i, q))
    result = model.run(rst, valid, data, [level_write(level)])
    decided, beats = channel.output_bits(result, rst, valid, level)
    acquired = np.flatnonzero(result.out_user[beats + 64] & 1)
    first = int(acquired[0]) if len(acquired) else None
    return count_errors(decided, sent, payload, first)


def level_write(level):
    return {"t": 4, "kind": "W", "addr": 0x008, "wdata": level, "wstrb": 0xF}


def fixed_errors(received, sent, payload, pool, level):
    jobs = [(received[s], sent[s], payload[s], level) for s in range(len(received))]
    results = pool.map(fixed_errors_one, jobs) if pool else [fixed_errors_one(j) for j in jobs]
    return sum(r[0] for r in results), sum(r[1] for r in results)


def penalties(args, pool):
    """(a) and (b): BER against Es/N0 for the floating-point and the bit-exact model."""
    known = known_phase_required()
    print(f"known-phase detection: BER {TARGET_BER:g} at Es/N0 {known:.2f} dB; bit-exact model "
          f"at LEVEL {args.level}, {args.streams} streams of {args.beats} beats a point")
    worst_float = worst_fixed = -math.inf
    for k, offset in enumerate(OFFSETS):
        float_bers, fixed_bers, unslipped_bers = [], [], []
        for j, point in enumerate(POINTS_DB):
            received, sent, payload = streams(args.seed + 100 * k + j, args.streams, args.beats,
                                              point, offset)
            e, n, u = float_errors(received, sent, payload)
            float_bers.append(e / max(n, 1))
            unslipped_bers.append(u / max(n, 1))
            e, n = fixed_errors(received, sent, payload, pool, args.level)
            fixed_bers.append(e / max(n, 1))
            print(f"  offset {offset / 1e6:+.0f} MHz, Es/N0 {point:.1f} dB: "
                  f"BER floating {float_bers[-1]:.4f} ({unslipped_bers[-1]:.4f} without slip "
                  f"bursts), bit-exact {fixed_bers[-1]:.4f}, "
                  f"known phase {known_phase_ber(point):.4f} ({n} bits)", flush=True)
        need_float = crossing(POINTS_DB, float_bers)
        need_fixed = crossing(POINTS_DB, fixed_bers)
        pen_float = math.inf if need_float is None else need_float - known
        pen_fixed = math.inf if None in (need_float, need_fixed) else need_fixed - need_float
        print(f"  offset {offset / 1e6:+.0f} MHz: Es/N0 for BER {TARGET_BER:g} floating "
              f"{fmt(need_float)} dB ({fmt(crossing(POINTS_DB, unslipped_bers))} dB without "
              f"slip bursts), bit-exact {fmt(need_fixed)} dB")
        worst_float = max(worst_float, pen_float)
        worst_fixed = max(worst_fixed, pen_fixed)
    verdict("(a) phase-noise penalty, floating-point against known phase", worst_float,
            PENALTY_FLOAT_DB)
    verdict("(b) fixed-point penalty, bit-exact against floating-point", worst_fixed,
            PENALTY_FIXED_DB)
    return worst_float <= PENALTY_FLOAT_DB and worst_fixed <= PENALTY_FIXED_DB


def fmt(value):
    return "none in range" if value is None else f"{value:.2f}"


def verdict(label, value, target):
    ok = value <= target
    shown = "not found in the range run" if math.isinf(value) else f"{value:.2f} dB"
    print(f"{label}: {shown}, target at most {target} dB: {'PASS' if ok else 'FAIL'}")
    return ok


# FALSE CORRECTIONS
def pol_symbols(sent_bits, p):
    """Sent grid symbols of polarization p in symbol order."""
    symbols = channel.map_symbols(sent_bits.reshape(-1))
    return symbols[:, [p, p + 2]].reshape(-1)


def judge_corrections(tracker, decisions, sent_bits):
    """Each correction against the quadrant the rotated header really shows."""
    right = wrong = mixed = 0
    kinds = {}
    truth = [pol_symbols(sent_bits, p) for p in range(2)]
    for d in decisions:
        for p in range(2):
            if not d.fix[p]:
                continue
            i, q, _ = tracker.symbols(p, d.position, d.position + 8)
            offsets = np.round(np.angle((i + 1j * q) * np.conj(truth[p][d.position:d.position + 8]))
                               / (np.pi / 2)).astype(np.int64) & 3
            votes = np.bincount(offsets, minlength=4)
            offset = int(np.argmax(votes))
            if votes[offset] < 6:
                mixed += 1
            elif (offset + d.fix[p]) & 3:
                wrong += 1
                kinds[d.kind] = kinds.get(d.kind, 0) + 1
            else:
                right += 1
    return right, wrong, mixed, kinds


def false_corrections(args, pool):
    """(c): corrections over many frames at 10 dB, each checked against the sent symbols."""
    frame = tables.frame_beats(RATE)
    beats = args.correction_beats
    per_batch = args.correction_streams * (beats // frame)
    batches = max(1, math.ceil(args.frames / per_batch))
    totals = dict(frames=0, locked=0, right=0, wrong=0, mixed=0, losses=0)
    kinds = {}
    start = time.time()
    for batch in range(batches):
        received, sent, _ = streams(args.seed + 5000 + batch, args.correction_streams, beats,
                                    FALSE_CORRECTION_DB, 0.0)
        datapath, outputs = floating.run(received)
        for stream, out in enumerate(outputs):
            totals["frames"] += beats // frame
            totals["locked"] += sum(1 for d in out.decisions if d.state == LOCKED
                                    or d.kind.endswith("lock_lost"))
            totals["losses"] += sum(1 for d in out.decisions if d.kind.endswith("lock_lost"))
            r, w, m, k = judge_corrections(out.tracker, out.decisions, sent[stream])
            totals["right"] += r
            totals["wrong"] += w
            totals["mixed"] += m
            for name, count in k.items():
                kinds[name] = kinds.get(name, 0) + count
    print(f"  floating-point model, vectorized over {args.correction_streams} streams of "
          f"{beats} beats: {totals['frames']} frames, {totals['locked']} header decisions in "
          f"LOCKED, {totals['losses']} losses of lock, corrections right {totals['right']}, "
          f"wrong {totals['wrong']} {kinds or ''}, across a slip inside the header "
          f"{totals['mixed']} ({time.time() - start:.0f} s)")
    exact = dict(frames=0, right=0, wrong=0, mixed=0)
    jobs = [(args.seed + 9000 + s, args.exact_beats) for s in range(args.exact_streams)]
    results = pool.map(exact_corrections, jobs) if pool else [exact_corrections(j) for j in jobs]
    for result in results:
        for key in exact:
            exact[key] += result[key]
    print(f"  bit-exact model: {exact['frames']} frames, corrections right {exact['right']}, "
          f"wrong {exact['wrong']}, across a slip inside the header {exact['mixed']}")
    wrong = totals["wrong"] + exact["wrong"]
    enough = totals["frames"] >= args.frames
    ok = wrong == 0 and enough
    print(f"(c) false corrections at Es/N0 {FALSE_CORRECTION_DB:g} dB, {LINEWIDTH / 1e3:g} kHz: "
          f"{wrong} in {totals['frames'] + exact['frames']} frames, target none in "
          f"{args.frames} frames: {'PASS' if ok else 'FAIL'}")
    return ok


def exact_corrections(job):
    seed, beats = job
    received, sent, _ = streams(seed, 1, beats, FALSE_CORRECTION_DB, 0.0)
    i, q = channel.quantize(received[0], LEVEL)
    rst, valid, data = channel.place(model.join_beats(i, q))
    result = model.run(rst, valid, data, [level_write(LEVEL)])
    epoch = result.epochs[0]
    r, w, m, _ = judge_corrections(epoch.tracker, epoch.decisions, sent[0])
    return dict(frames=beats // tables.frame_beats(RATE), right=r, wrong=w, mixed=m)


# FALSE ACQUISITION
CRC_TABLE = np.array([tables.crc16(p) for p in range(1 << 16)], dtype=np.int64)


def words_valid(words):
    payload = words & 0xFFFF
    good = (words >> 16) == CRC_TABLE[payload]
    fields = [(payload >> s) & 0xF for s in (0, 4, 10)]
    return good & (fields[0] <= 8) & (fields[1] <= 8) & (fields[2] <= 8)


def random_symbols(rng, shape):
    """Random grid points, I and Q. Clean points give the readings their most even soft sums,
    which makes valid words commoner than with noise."""
    levels = np.array([-3, -1, 1, 3])
    return levels[rng.integers(0, 4, shape)], levels[rng.integers(0, 4, shape)]


def word_trials(rng, turns, count):
    """Candidate tests of the control word on fresh frame-less symbols under the rotations."""
    soft = []
    for p in range(2):
        i, q = random_symbols(rng, (count, 8))
        i, q = tables.quarter_turn(i, q, (-turns[p]) & 3)
        soft.append(np.stack([i, 2 - np.abs(i), q, 2 - np.abs(q)], axis=2))
    j = np.arange(32)
    m = j >> 2
    first = np.where((m & 1)[None, :] == 0, soft[0][:, m >> 1, j & 3], soft[1][:, m >> 1, j & 3])
    second = np.where((m & 1)[None, :] == 0, soft[0][:, 4 + (m >> 1), j & 3],
                      soft[1][:, 4 + (m >> 1), j & 3])
    weights = np.int64(1) << j.astype(np.int64)
    valid = np.zeros(count, bool)
    current = np.zeros(count, np.int64)
    for bits in ((first + second) < 0, first < 0, second < 0):
        words = (bits.astype(np.int64) * weights).sum(axis=1)
        new = words_valid(words) & ~valid
        current[new] = words[new] & 0xF
        valid |= new
    return valid, current


def confirm_trials(rng, count, threshold):
    """Confirmation tests on fresh frame-less symbols at the expected position."""
    codes = []
    for p in range(2):
        i, q = random_symbols(rng, (count, 8))
        codes.append((i < 0) | ((np.abs(i) > 2) << 1) | ((q < 0) << 2) | ((np.abs(q) > 2) << 3))
    match = []
    for p in range(2):
        distance = np.stack([tables.POPCOUNT[codes[p] ^ tables.PATTERNS[p][tau * 4]].sum(axis=1)
                             for tau in range(2)], axis=1)
        match.append(distance <= threshold)
    return (match[0] & match[1]).any(axis=1)


def candidate_odds():
    """Chance that a random position agrees, and that a random word is valid in one of
    three readings (taken as independent)."""
    within = sum(math.comb(32, k) for k in range(THRESHOLD + 1)) / 2 ** 32
    agree = 2 * (4 * within) ** 2
    word = 2.0 ** -16 * (9 / 16) ** 3
    return agree, 1 - (1 - word) ** 3


def false_acquisition(args):
    """(d): the hunt on a frame-less stream, directly and over redrawn control words."""
    rng = np.random.default_rng(args.seed + 7000)
    beats = args.frameless_beats
    bits, _ = channel.line_bits(beats, [RATE], rng, headerless=True)
    received = channel.apply_channel(channel.map_symbols(bits), rng, linewidth=LINEWIDTH,
                                     esn0_db=FALSE_CORRECTION_DB)
    i, q = channel.quantize(received, LEVEL)
    rst, valid, data = channel.place(model.join_beats(i, q))
    result = model.run(rst, valid, data, [level_write(LEVEL)])
    tracker = result.epochs[0].tracker
    decisions = result.epochs[0].decisions
    candidates = sum(1 for d in decisions if d.kind == "candidate")
    confirmed = sum(1 for d in decisions if d.kind == "confirmed")
    print(f"  bit-exact model, {beats} beats of a frame-less stream at T = {THRESHOLD}: "
          f"{tracker.hunted} positions, {tracker.agreements} with agreeing polarizations, "
          f"{candidates} candidates, {confirmed} confirmed")

    positions = agreements = trials = found = confirmations = 0
    chunk = 1 << 22
    shifts = np.arange(8, dtype=np.uint32) * np.uint32(4)
    patterns = [(tables.PATTERNS[p].astype(np.uint32) << shifts).sum(axis=1, dtype=np.uint32)
                for p in range(2)]
    while positions < args.scan_positions:
        best, distance = [], []
        for p in range(2):
            codes = rng.integers(0, 16, chunk + 7, dtype=np.uint32)
            words = np.zeros(chunk, np.uint32)
            for k in range(8):
                words |= codes[k:k + chunk] << shifts[k]
            total = np.stack([np.bitwise_count(words ^ pattern) for pattern in patterns[p]],
                             axis=1)
            best.append(np.argmin(total, axis=1))
            distance.append(total.min(axis=1))
        agree = ((distance[0] <= THRESHOLD) & (distance[1] <= THRESHOLD)
                 & ((best[0] >> 2) == (best[1] >> 2)))
        for offset in np.flatnonzero(agree):
            turns = [int(best[0][offset]) & 3, int(best[1][offset]) & 3]
            valid_words, _ = word_trials(rng, turns, args.word_draws)
            hits = int(valid_words.sum())
            found += hits
            confirmations += int(confirm_trials(rng, hits, THRESHOLD).sum()) if hits else 0
            trials += args.word_draws
        agreements += int(agree.sum())
        positions += chunk
    p_agree = agreements / positions
    p_word = found / max(trials, 1)
    agree_exact, word_exact = candidate_odds()
    interval = 1 / (2 * agree_exact * min(word_exact, p_word)) if p_word else math.inf
    equivalent = trials / agree_exact / 2
    print(f"  hunt rules on {positions} random positions: {agreements} agree "
          f"(P = {p_agree:.2e}, {agree_exact:.2e} expected); {trials} control words drawn at "
          f"them, {found} candidates (P = {p_word:.2e}, about {word_exact:.2e} expected), "
          f"{confirmations} confirmed")
    print(f"  one candidate every {interval:.2e} beats ({interval / CLOCK:.0f} s at 600 MHz); "
          f"the redrawn words stand for {equivalent:.2e} beats")
    ok = confirmations == 0 and confirmed == 0 and found >= 1 and equivalent > interval
    print(f"(d) false acquisition of a frame-less stream at T = {THRESHOLD}: {found + candidates} "
          f"candidates over {equivalent:.2e} beats, {confirmations + confirmed} confirmed, target "
          f"none confirmed over more than one candidate interval: {'PASS' if ok else 'FAIL'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--quick", action="store_true", help="small sizes, a smoke run only")
    parser.add_argument("--part", default="abcd", help="groups to run, from abcd")
    parser.add_argument("--level", type=int, default=LEVEL, help="A of the bit-exact runs")
    parser.add_argument("--streams", type=int, default=24)
    parser.add_argument("--beats", type=int, default=40000)
    parser.add_argument("--frames", type=int, default=100000)
    parser.add_argument("--correction-streams", type=int, default=64)
    parser.add_argument("--correction-beats", type=int, default=58400)
    parser.add_argument("--exact-streams", type=int, default=4)
    parser.add_argument("--exact-beats", type=int, default=292000)
    parser.add_argument("--frameless-beats", type=int, default=1000000)
    parser.add_argument("--scan-positions", type=int, default=1 << 26)
    parser.add_argument("--word-draws", type=int, default=100000)
    args = parser.parse_args()
    if args.quick:
        args.streams, args.beats, args.frames = 2, 8000, 400
        args.correction_streams, args.correction_beats = 4, 58400
        args.exact_streams, args.exact_beats = 1, 11680
        args.frameless_beats, args.scan_positions, args.word_draws = 20000, 1 << 22, 20000
    start = time.time()
    pool = Pool(args.jobs) if args.jobs > 1 else None
    results = []
    if "a" in args.part or "b" in args.part:
        results.append(penalties(args, pool))
    if "c" in args.part:
        results.append(false_corrections(args, pool))
    if "d" in args.part:
        results.append(false_acquisition(args))
    if pool:
        pool.close()
    print(f"cpr accuracy: {sum(results)} of {len(results)} groups pass "
          f"({time.time() - start:.0f} s)")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
