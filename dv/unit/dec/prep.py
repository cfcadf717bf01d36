#!/usr/bin/env python3
"""Frames, schedule and expected results of one nyk_dec unit case."""
import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "model"))

from nyk import channel, code, decoder, encoder, header  # noqa: E402

COLUMNS = 36
HEADER_BITS = 128
CLOSE_DELAY = 20


def frame_period(e):
    return 456 + 16 * e


def latency(e):
    return 2 * frame_period(e) + 128


class Maker:
    """Descrambled channel LLRs of frames, as sync leaves them in a buffer."""

    def __init__(self, table, rng):
        self.table = table
        self.lift = table.lift
        self.rng = rng
        self.scrambler = header.scrambler_bits(COLUMNS * self.lift).astype(np.int64)

    def line(self, e, fill=False):
        info = None if fill else self.rng.integers(0, 2, 24 * self.lift).astype(np.uint8)
        word = header.control_word(e, e, 0, 8)
        return np.asarray(encoder.frame_bits(self.table, info, e, word), dtype=np.uint8)

    def descramble(self, raw):
        raw = np.maximum(np.asarray(raw, dtype=np.int64), -15)
        return np.where(self.scrambler[:raw.size] == 1, -raw, raw)

    def clean(self, e):
        bits = self.line(e)[HEADER_BITS:]
        magnitude = self.rng.integers(1, 17, bits.size)
        raw = np.where(bits == 0, np.minimum(magnitude, 15), -magnitude)
        return self.descramble(raw)

    def noisy(self, e, esn0_db):
        bits = self.line(e)
        received = channel.awgn(channel.qam16_modulate(bits), esn0_db, self.rng)
        raw = channel.demap_llr(received, esn0_db)
        return self.descramble(raw[HEADER_BITS:])

    def select(self, e, esn0_db, accept, tries=400):
        for _ in range(tries):
            llr = self.noisy(e, esn0_db)
            if accept(decoder.decode_fixed(self.table, llr, e)):
                return llr
        raise RuntimeError(f"no frame at e={e}, {esn0_db} dB met the condition")


def convergent(result):
    return 2 <= result.iterations <= 7 and not result.uncorrectable


def failing(result):
    return result.iterations == 8 and bool(result.uncorrectable)


# SNR OF EACH KIND AND RATE AT THE SMALL LIFTING SIZES
NOISY_DB = {0: 13.0, 1: 12.5, 2: 12.5, 3: 12.0, 4: 12.0, 5: 11.5, 6: 11.5, 7: 11.0, 8: 11.0}
FAILING_DB = {e: 8.0 for e in range(9)}


# SNR LADDER FOR A FRAME THAT STOPS AFTER A GIVEN ITERATION
CONVERGE_DB = {2: (14.5, 14.0), 3: (13.0, 13.5), 4: (12.5, 12.0), 5: (12.0, 12.5),
               6: (12.0, 11.5), 7: (12.0, 11.5)}


def converging_at(maker, e, iterations):
    """A frame that early-stops after exactly this many iterations."""
    if iterations == 1:
        return maker.clean(e)
    offset = 1.0 if e >= 6 else 0.0
    for db in CONVERGE_DB[iterations] * 4:
        try:
            return maker.select(e, db - offset, lambda r: r.iterations == iterations and
                                not r.uncorrectable, tries=100)
        except RuntimeError:
            continue
    raise RuntimeError(f"no frame at e={e} stopping after {iterations} iterations")


def spaced_schedule(closes):
    """Releases at the natural latency, held at least 200 cycles apart in close order."""
    schedule = []
    for close, e in closes:
        release = close + latency(e) - CLOSE_DELAY
        if schedule:
            release = max(release, schedule[-1][1] + 200)
        schedule.append((close, release))
    return schedule


def line_schedule(rates, start=40, delays=None):
    """Frames back to back on the line: stamps F(e) apart, closes shortly after."""
    schedule = []
    stamp = start
    for k, e in enumerate(rates):
        stamp += frame_period(e)
        delay = CLOSE_DELAY if delays is None else delays[k]
        schedule.append((stamp + delay, stamp + latency(e)))
    return schedule


def build_case(name, lift, rng):
    table = code.CodeTable(lift=lift)
    maker = Maker(table, rng)
    case = {"early_stop": 1, "reset": (-1, 0), "min_active": 1, "deadline": [], "cover": {}}
    frames = []

    if name == "clean":
        rates = [0, 2, 4, 8, 1, 3, 5, 6, 7]
        frames = [(e, maker.clean(e)) for e in rates]
        schedule = line_schedule(rates)
        case["cover"]["iterations"] = [1]

    elif name.startswith("noisy_e"):
        e = int(name[len("noisy_e"):])
        rates = [e] * 6
        frames = [(e, maker.select(e, NOISY_DB[e], convergent)) for e in rates]
        schedule = line_schedule(rates)

    elif name == "failing":
        rates = [0, 4, 8, 2, 6, 0]
        frames = [(e, maker.select(e, FAILING_DB[e], failing)) for e in rates]
        schedule = line_schedule(rates)
        case["cover"]["uncorrectable"] = True

    elif name == "zero":
        rates = [0, 8, 3, 0, 8]
        frames = [(0, np.zeros(28 * lift, dtype=np.int64)),
                  (8, np.zeros(36 * lift, dtype=np.int64)),
                  (3, maker.descramble(np.full(31 * lift, 15))),
                  (0, maker.descramble(np.full(28 * lift, -16))),
                  (8, maker.descramble(np.where(np.arange(36 * lift) % 2 == 0, 15, -16)))]
        schedule = line_schedule(rates)
        case["cover"]["uncorrectable"] = True

    elif name == "concurrent2":
        rates = [8, 0, 4, 2]
        frames = [(e, maker.select(e, FAILING_DB[e], failing)) for e in rates[:2]]
        frames += [(e, maker.select(e, NOISY_DB[e], convergent)) for e in rates[2:]]
        schedule = [(20, 1300), (40, 1550), (1320, 2600), (1330, 2850)]
        case["min_active"] = 2

    elif name == "concurrent3":
        rates = [8, 0, 4, 0, 8, 6]
        frames = [(e, maker.select(e, FAILING_DB[e], failing)) for e in rates[:3]]
        frames += [(0, maker.select(0, NOISY_DB[0], convergent)),
                   (8, maker.select(8, FAILING_DB[8], failing)),
                   (6, maker.select(6, NOISY_DB[6], convergent))]
        schedule = [(20, 1500), (30, 1750), (45, 2000),
                    (2010, 3400), (2020, 3650), (2030, 3900)]
        case["min_active"] = 3

    elif name == "overlap":
        # A frame stops early while a second one is decoding, at several offsets
        schedule = []
        start = 30
        for offset, later in ((40, "failing"), (150, "failing"), (250, "noisy"), (120, "noisy")):
            frames.append((0, maker.select(0, NOISY_DB[0], convergent)))
            kind = failing if later == "failing" else convergent
            db = FAILING_DB[4] if later == "failing" else NOISY_DB[4]
            frames.append((4, maker.select(4, db, kind)))
            schedule.append((start, start + 1100))
            schedule.append((start + offset, start + 1350))
            start += 1500
        case["min_active"] = 2

    elif name == "stop_sweep":
        # The second frame arrives at every point of the first one's last iterations
        first = maker.select(0, NOISY_DB[0], lambda r: r.iterations == 3 and not r.uncorrectable)
        second = maker.select(4, FAILING_DB[4], failing)
        schedule = []
        start = 30
        for offset in range(120, 330, 15):
            frames += [(0, first), (4, second)]
            schedule += [(start, start + 1100), (start + offset, start + 1350)]
            start += 1500
        case["min_active"] = 2

    elif name == "pairing":
        # Buffers meet decode slots in changing pairs
        rates = [0] * 6
        frames = [(e, maker.select(e, NOISY_DB[e], convergent)) for e in rates]
        schedule = [(30, 1100), (60, 1300), (1400, 2500), (1700, 2800), (1710, 3000),
                    (3100, 4200)]
        case["min_active"] = 2

    elif name == "step":
        # A 2/3 frame then 6/7 frames at line timing, every frame needing eight iterations
        rates = [8, 0, 0, 0, 0, 0]
        frames = [(e, maker.select(e, FAILING_DB[e], failing)) for e in rates]
        schedule = line_schedule(rates, delays=[150] + [CLOSE_DELAY] * 5)

    elif name == "no_early_stop":
        rates = [0, 4, 8, 2]
        frames = [(0, maker.clean(0)), (4, maker.select(4, NOISY_DB[4], convergent)),
                  (8, maker.clean(8)), (2, maker.select(2, NOISY_DB[2], convergent))]
        schedule = line_schedule(rates)
        case["early_stop"] = 0
        case["cover"]["iterations"] = [8]

    elif name == "deadline":
        rates = [0, 8, 4, 2, 0]
        windows = [4, 60, 180, 300, 120]
        frames = [(e, maker.select(e, FAILING_DB[e], failing)) for e in rates]
        schedule = []
        close = 30
        for e, window in zip(rates, windows):
            release = close + window + 200
            schedule.append((close, release))
            close = release + 10
        case["deadline"] = list(range(len(rates)))

    elif name == "mixed":
        rates = [int(e) for e in rng.integers(0, 9, 16)]
        frames = []
        for e in rates:
            kind = rng.integers(0, 3)
            if kind == 0:
                frames.append((e, maker.clean(e)))
            else:
                frames.append((e, maker.noisy(e, NOISY_DB[e] - 1.0 * (kind - 1))))
        schedule = line_schedule(rates)

    elif name == "reset":
        rates = [8, 0, 4, 2, 8, 0, 6]
        frames = [(e, maker.select(e, FAILING_DB[e], failing)) for e in rates[:4]]
        frames += [(e, maker.select(e, NOISY_DB[e], convergent)) for e in rates[4:]]
        schedule = line_schedule(rates[:4])
        # Reset while the later frames decode, then a fresh stream
        reset_start = schedule[2][0] + 60
        case["reset"] = (reset_start, 6)
        restart = reset_start + 20
        schedule += line_schedule(rates[4:], start=restart)

    elif name == "early_behind":
        # An early-stopping frame right behind one that runs eight iterations, at line timing
        pairs = [(8, 0), (4, 4), (0, 2), (2, 8), (6, 1)]
        rates = []
        for older, younger in pairs:
            frames.append((older, maker.select(older, FAILING_DB[older], failing)))
            frames.append((younger, converging_at(maker, younger, 1 + len(rates) // 2 % 3)))
            rates += [older, younger]
        schedule = line_schedule(rates)
        case["min_active"] = 2
        case["cover"]["iterations_all"] = [1, 2, 3, 8]

    elif name == "converge_sweep":
        # Frames stopping after each of iterations 1..7 while a partner frame is interleaved,
        # the partner older in the first round and younger in the second
        closes = []
        start = 30
        for round_index, (e, partner_rate) in enumerate(((0, 8), (4, 2))):
            for iterations in range(1, 8):
                frame = (e, converging_at(maker, e, iterations))
                partner = (partner_rate, maker.select(partner_rate, FAILING_DB[partner_rate],
                                                      failing))
                pair = [partner, frame] if round_index == 0 else [frame, partner]
                frames += pair
                for offset, (rate, _) in zip((0, 25 + 10 * iterations), pair):
                    closes.append((start + offset, rate))
                start += 1800
        schedule = spaced_schedule(closes)
        case["min_active"] = 2
        case["cover"]["iterations_all"] = [1, 2, 3, 4, 5, 6, 7, 8]

    elif name == "deadline_flag":
        # Stopped frames whose final syndrome is zero as well as nonzero
        kinds = [(0, "clean"), (8, "failing"), (4, "noisy"), (2, "clean"), (8, "noisy"),
                 (0, "failing")]
        windows = [60, 120, 200, 300, 90, 400]
        schedule = []
        close = 30
        for (e, kind), window in zip(kinds, windows):
            if kind == "clean":
                frames.append((e, maker.clean(e)))
            elif kind == "noisy":
                frames.append((e, maker.select(e, NOISY_DB[e], convergent)))
            else:
                frames.append((e, maker.select(e, FAILING_DB[e], failing)))
            release = close + window + 200
            schedule.append((close, release))
            close = release + 10
        case["early_stop"] = 0
        case["deadline"] = list(range(len(kinds)))
        case["cover"]["stopped_flags"] = [0, 1]

    elif name == "slot_reuse":
        # Frame A stops early, frame B of another rate takes its decode slot before A's
        # check and read-back
        schedule = []
        start = 30
        for rate_a, rate_b, gap in ((0, 8, 250), (6, 2, 400), (2, 7, 600), (0, 4, 300)):
            frames.append((rate_a, converging_at(maker, rate_a, 1 + rate_a % 3)))
            frames.append((rate_b, maker.select(rate_b, FAILING_DB[rate_b], failing)))
            schedule.append((start, start + latency(rate_a) - CLOSE_DELAY))
            schedule.append((start + gap, start + gap + latency(rate_b) - CLOSE_DELAY))
            case["cover"].setdefault("slot_reuse", []).append([len(frames) - 2, len(frames) - 1])
            start += 2200

    elif name == "lone_e1":
        # Single e = 1 frames with nothing else decoding
        kinds = ["noisy", "failing", "clean", "noisy", "failing", "noisy"]
        schedule = []
        close = 30
        for kind in kinds:
            if kind == "clean":
                frames.append((1, maker.clean(1)))
            elif kind == "noisy":
                frames.append((1, maker.select(1, NOISY_DB[1] - 0.5, convergent)))
            else:
                frames.append((1, maker.select(1, FAILING_DB[1], failing)))
            release = close + latency(1) - CLOSE_DELAY
            schedule.append((close, release))
            close = release + 20
        case["cover"]["alone"] = True
        case["cover"]["iterations_all"] = [1, 8]

    elif name == "dual_lane":
        # Two frames of eight iterations each, so both write lanes are busy together
        closes = []
        start = 30
        for first, second, offset in ((0, 8, 5), (1, 1, 12), (4, 2, 3), (8, 8, 20), (3, 0, 9)):
            for e, delay in ((first, 0), (second, offset)):
                frames.append((e, maker.select(e, FAILING_DB[e], failing)))
                closes.append((start + delay, e))
            start += 1800
        schedule = spaced_schedule(closes)
        case["min_active"] = 2
        case["cover"]["both_lanes"] = 100

    elif name == "late_message":
        # Three failing frames close together. The first is cut by its deadline, after which
        # the other two share one write lane and alternate rows, so that a 10-pair row of one
        # frame is followed by a 9-pair row of the other. That row's first write-back then
        # comes one cycle after its merge.
        schedule = []
        start = 30
        for rates, offset_b, offset_c, window in (((0, 0, 0), 0, 10, 250),
                                                  ((0, 0, 0), 20, 65, 400),
                                                  ((8, 0, 0), 20, 50, 250),
                                                  ((0, 0, 0), 30, 70, 250)):
            frames += [(e, maker.select(e, FAILING_DB[e], failing)) for e in rates]
            schedule.append((start, start + window + 200))
            for e, offset in zip(rates[1:], (offset_b, offset_c)):
                close = start + offset
                schedule.append((close, max(close + latency(e) - CLOSE_DELAY, schedule[-1][1] + 200)))
            case["deadline"].append(len(frames) - 3)
            start = schedule[-1][1] + 20
        case["min_active"] = 3
        case["cover"]["late_messages"] = 20

    else:
        raise SystemExit(f"unknown case {name}")

    return table, case, frames, schedule


def in_flight(case, close, release):
    start, cycles = case["reset"]
    if start < 0:
        return False
    return close < start + cycles and release >= start


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * i)
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lift", type=int, default=32)
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    seed = args.seed * 1000 + sum(ord(ch) for ch in args.case) + args.lift
    rng = np.random.default_rng(seed)
    table, case, frames, schedule = build_case(args.case, args.lift, rng)
    lift = args.lift
    digits = (5 * lift + 3) // 4

    end = max(release for _, release in schedule) + 40
    with open(os.path.join(args.out, "frames.txt"), "w") as handle:
        handle.write(f"{len(frames)} {case['early_stop']} {case['reset'][0]} {case['reset'][1]} {end}\n")
        for (e, _), (close, release) in zip(frames, schedule):
            handle.write(f"{close} {release} {e}\n")
    with open(os.path.join(args.out, "llr.hex"), "w") as handle:
        for e, llr in frames:
            blocks = np.asarray(llr, dtype=np.int64).reshape(28 + e, lift)
            for column in range(COLUMNS):
                word = pack(blocks[column], 5) if column < 28 + e else 0
                handle.write(f"{word:0{digits}x}\n")
    with open(os.path.join(args.out, "columns.hex"), "w") as handle:
        for column in range(COLUMNS):
            handle.write(f"{(table.bank[column] << 5) | table.word[column]:02x}\n")

    expected = {
        "lift": lift,
        "case": args.case,
        "early_stop": case["early_stop"],
        "min_active": case["min_active"],
        "cover": case["cover"],
        "frames": [],
    }
    for index, ((e, llr), (close, release)) in enumerate(zip(frames, schedule)):
        expected["frames"].append({
            "index": index,
            "rate": e,
            "close": close,
            "release": release,
            "deadline": index in case["deadline"],
            "in_flight": in_flight(case, close, release),
            "llr": [int(v) for v in llr],
        })
    with open(os.path.join(args.out, "expected.json"), "w") as handle:
        json.dump(expected, handle)
    print(f"{args.case}: {len(frames)} frames, run to cycle {end}")


if __name__ == "__main__":
    main()
