#!/usr/bin/env python3
"""Cycle stimulus and expected estimates of one nyk_est unit case."""
import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "model"))

from nyk import channel, encoder, estimator, header  # noqa: E402
from nyk.code import CodeTable  # noqa: E402

LANES = 16
FRAME_LIFT = 256
INFO_BITS = 24 * FRAME_LIFT
LATENCY_MAX = 96
PULSE_SPACING_MIN = estimator.FRAME_END_SPACING
RESET_CYCLES = 8
TAIL_CYCLES = 200
DEFAULT_THRESHOLDS = (0x0D80, 0x0D12, 0x0CAC, 0x0C6F, 0x0C35, 0x0C00, 0x0BCD, 0x0B9E)
DEFAULT_HYSTERESIS = 0x0080
DEFAULT_LANE_CLASS = 0xAAAA

# Stimulus word fields, low bit first
FIELD_RST = 0
FIELD_VALID = 1
FIELD_FRAME_END = 2
FIELD_LOCKED = 3
FIELD_DATA = 4
FIELD_LANE_CLASS = 84
FIELD_THRESHOLD = 100
FIELD_HYSTERESIS = 228
STIMULUS_BITS = 244


class StimulusError(RuntimeError):
    pass


def pack(row):
    word = 0
    for lane, value in enumerate(row):
        word |= (int(value) & 0x1F) << (5 * lane)
    return word


class Source:
    """Real line frames through the channel and the demapper, as signed LLRs."""

    def __init__(self, rng):
        self.rng = rng
        self.table = CodeTable(FRAME_LIFT)

    def bits(self, e, fill=False):
        word = header.control_word(e, e, 0, 8)
        info = None if fill else self.rng.integers(0, 2, INFO_BITS, dtype=np.uint8)
        return np.asarray(encoder.frame_bits(self.table, info, e, word), dtype=np.uint8)

    def frame(self, esn0_db, scale, e, fill=False):
        """LLRs of one frame in line order."""
        symbols = channel.qam16_modulate(self.bits(e, fill))
        received = channel.awgn(symbols, esn0_db, self.rng)
        return channel.demap_llr(received, esn0_db, scale).astype(np.int64)


class Stimulus:
    """Per-cycle port values, built piece by piece."""

    def __init__(self, rng):
        self.rng = rng
        self.rst = []
        self.valid = []
        self.frame_end = []
        self.locked = []
        self.data = []          # signed LLR rows (16,)
        self.lane_class = []
        self.threshold = []
        self.hysteresis = []
        self.locked_level = 1
        self.config = (DEFAULT_LANE_CLASS, DEFAULT_THRESHOLDS, DEFAULT_HYSTERESIS)

    def __len__(self):
        return len(self.rst)

    def cycle(self, row=None, valid=0, frame_end=0, rst=0):
        if row is None:
            row = self.rng.integers(-16, 16, LANES)
        self.rst.append(rst)
        self.valid.append(valid)
        self.frame_end.append(frame_end)
        self.locked.append(self.locked_level)
        self.data.append(np.asarray(row, dtype=np.int64))
        self.lane_class.append(self.config[0])
        self.threshold.append(tuple(self.config[1]))
        self.hysteresis.append(self.config[2])

    def reset(self, cycles=RESET_CYCLES):
        for _ in range(cycles):
            valid, frame_end = (int(v) for v in self.rng.integers(0, 2, 2))
            self.cycle(rst=1, valid=valid, frame_end=frame_end)

    def idle(self, cycles):
        for _ in range(cycles):
            self.cycle()

    def set_config(self, lane_class=None, thresholds=None, hysteresis=None):
        old = self.config
        self.config = (old[0] if lane_class is None else lane_class,
                       old[1] if thresholds is None else tuple(thresholds),
                       old[2] if hysteresis is None else hysteresis)

    def window(self, rows, gap=0.0, pulse_delay=0, pulse=True):
        """Beats of one window with optional gaps, closed by a pulse."""
        rows = np.asarray(rows, dtype=np.int64).reshape(-1, LANES)
        for index, row in enumerate(rows):
            while gap and self.rng.random() < gap:
                self.cycle()
            last = index == len(rows) - 1
            self.cycle(row, valid=1, frame_end=int(pulse and last and pulse_delay == 0))
        if pulse and pulse_delay:
            self.idle(pulse_delay - 1)
            self.cycle(frame_end=1)

    def line(self, frames, offset=0, gap=0.0):
        """Consecutive frames on the line starting at lane offset, one pulse per frame.

        The pulse falls on the beat that holds the frame's last LLR, so that beat
        and the other frame's LLRs in it belong to the closing window.
        """
        stream = [self.rng.integers(-16, 16, offset)] + list(frames)
        flat = np.concatenate(stream)
        ends = np.cumsum([len(f) for f in stream])[1:] - 1
        pad = (-len(flat)) % LANES
        flat = np.concatenate([flat, self.rng.integers(-16, 16, pad)])
        rows = flat.reshape(-1, LANES)
        pulse_beats = set(int(e) // LANES for e in ends)
        for index, row in enumerate(rows):
            while gap and self.rng.random() < gap:
                self.cycle()
            self.cycle(row, valid=1, frame_end=int(index in pulse_beats))

    def words(self):
        lines = []
        for n in range(len(self)):
            word = self.rst[n] << FIELD_RST
            word |= self.valid[n] << FIELD_VALID
            word |= self.frame_end[n] << FIELD_FRAME_END
            word |= self.locked[n] << FIELD_LOCKED
            word |= pack(self.data[n]) << FIELD_DATA
            word |= self.lane_class[n] << FIELD_LANE_CLASS
            for e, value in enumerate(self.threshold[n]):
                word |= (value & 0xFFFF) << (FIELD_THRESHOLD + 16 * e)
            word |= self.hysteresis[n] << FIELD_HYSTERESIS
            lines.append(f"{word:061x}")
        return lines


def reference(stim, lift):
    """Expected estimate updates from the model, applying the port rules cycle by cycle.

    Each update is a dict with the closing pulse cycle, the model's estimate, the
    valid flag and recommendation it leaves, and whether a reset may cancel it.
    """
    model = estimator.Estimator(lift)
    recommender = estimator.Recommender(DEFAULT_THRESHOLDS, DEFAULT_HYSTERESIS)
    ends = estimator.FrameEnds()
    window = []
    updates = []
    skipped = []
    ignored = []
    segments = [[]]     # honoured windows since each reset, for estimate_frames
    cycles = len(stim)
    for n in range(cycles):
        if stim.rst[n]:
            if segments[-1]:
                segments.append([])
            model.reset()
            recommender.unlock()
            ends.reset()
            window = []
            for update in updates:
                if update["reset"] is None and update["pulse"] < n <= update["pulse"] + LATENCY_MAX:
                    update["reset"] = n
            continue
        if not stim.locked[n]:
            window = []
            recommender.unlock()
            continue
        if stim.valid[n]:
            window.append((stim.data[n], stim.lane_class[n]))
        if not stim.frame_end[n]:
            continue
        if not ends.honoured(n, stim.frame_end[n], stim.locked[n]):
            ignored.append(n)
            continue

        beats = len(window)
        rows_of_window = [row for row, _ in window]
        masks = {mask for _, mask in window}
        counts = [[0] * 16 for _ in range(2)]
        for lane_class in masks:
            rows = np.array([row for row, mask in window if mask == lane_class])
            part = estimator.histogram_array(rows, lane_class)
            for c in range(2):
                for k in range(16):
                    counts[c][k] += part[c][k]
        window = []
        outside = False
        features = estimator.frame_features(counts, lift)
        if features is not None:
            tracked = model.track >> estimator.TRACK_FRACTION
            outside = estimator.cell(tracked, features[0] - tracked)[3]
        result = None if beats >= estimator.BEAT_LIMIT else model.frame(counts)
        segments[-1].append((rows_of_window, masks, result))
        if result is None:
            skipped.append({"pulse": n, "beats": beats})
            continue

        # The result lands within the latency bound, so nothing it depends on
        # may change inside that span unless it changes for the whole span.
        span = range(n + 1, min(cycles, n + LATENCY_MAX + 2))
        locks = {stim.locked[m] for m in span if not stim.rst[m]}
        configs = {(stim.threshold[m], stim.hysteresis[m]) for m in span}
        if len(locks) > 1:
            raise StimulusError(f"lock changes within the latency of the pulse at {n}")
        if len(configs) > 1:
            raise StimulusError(f"table changes within the latency of the pulse at {n}")
        landing = n + LATENCY_MAX
        if landing >= cycles:
            raise StimulusError(f"pulse at {n} too close to the end")
        locked_at_landing = bool(locks.pop()) if locks else True
        recommender.thresholds = list(stim.threshold[landing])
        recommender.hysteresis = stim.hysteresis[landing]
        hysteresis_decides = False
        if locked_at_landing:
            plain = estimator.Recommender(recommender.thresholds, 0)
            plain.current = recommender.current
            hysteresis_decides = plain.update(result) != recommender.update(result)
        else:
            recommender.unlock()
        updates.append({"pulse": n, "estimate": result & 0xFFFF,
                        "valid": int(locked_at_landing), "request": recommender.current,
                        "beats": beats, "track": model.track, "count": model.track_count,
                        "reset": None, "hysteresis_decides": hysteresis_decides,
                        "outside": outside})
    cross_check(segments, lift)
    return updates, skipped, ignored


def cross_check(segments, lift):
    """The model's own window entry point gives the same estimates from packed beats."""
    for segment in segments:
        masks = set().union(*(m for _, m, _ in segment)) if segment else set()
        if len(masks) > 1:
            continue
        windows = [[pack(row) for row in rows] for rows, _, _ in segment]
        mask = masks.pop() if masks else DEFAULT_LANE_CLASS
        results = estimator.estimate_frames(windows, mask, lift)
        if results != [result for _, _, result in segment]:
            raise StimulusError("estimate_frames disagrees with the cycle reference")


# CASES
def steady(stim, source, snr, scale, frames, rates=None, gap=0.0, offset=0):
    rates = rates or [int(source.rng.integers(0, 9)) for _ in range(frames)]
    stim.line([source.frame(snr, scale, e) for e in rates], offset=offset, gap=gap)


def case_steady(stim, source, args, snr, scale):
    steady(stim, source, snr, scale, 48)


def case_trajectory(stim, source, args):
    profile = [12.0] * 24
    profile += list(np.linspace(12.0, 14.6, 20)) + list(np.linspace(14.6, 10.8, 36))
    profile += list(np.linspace(10.8, 13.6, 24)) + list(np.linspace(13.6, 11.2, 24))
    stim.line([source.frame(snr, 1.0, 8) for snr in profile])


def case_lock_loss(stim, source, args):
    steady(stim, source, 12.5, 1.0, 36)

    # Drop in the middle of a frame, pulses while out of lock are not honoured
    rows = source.frame(12.5, 1.0, 4).reshape(-1, LANES)
    stim.window(rows[:200], pulse=False)
    stim.locked_level = 0
    stim.window(rows[200:])
    steady(stim, source, 12.5, 1.0, 2)

    # Relock in the middle of a frame, the partial window is the first one
    rows = source.frame(12.5, 1.0, 8).reshape(-1, LANES)
    stim.window(rows[:150], pulse=False)
    stim.locked_level = 1
    stim.window(rows[150:])
    steady(stim, source, 12.5, 1.0, 6)

    # Drop right after a pulse, so the estimate lands out of lock
    stim.window(source.frame(13.8, 1.0, 0).reshape(-1, LANES))
    stim.locked_level = 0
    stim.idle(150)
    stim.locked_level = 1
    steady(stim, source, 13.8, 1.0, 6)

    # Short blip of one cycle in mid-frame
    rows = source.frame(11.9, 1.0, 2).reshape(-1, LANES)
    stim.window(rows[:300], pulse=False)
    stim.locked_level = 0
    stim.idle(1)
    stim.locked_level = 1
    stim.window(rows[300:])
    steady(stim, source, 11.9, 1.0, 6)


def case_skipped(stim, source, args):
    rng = source.rng
    steady(stim, source, 11.0, 1.0, 34)
    beats = 584
    zero = np.zeros((beats, LANES), dtype=np.int64)
    saturated = np.where(rng.integers(0, 2, (beats, LANES)) == 1, 15, -16)
    good = lambda e=8: source.frame(11.0, 1.0, e).reshape(-1, LANES)  # noqa: E731

    stim.window(zero)
    stim.window(good())
    stim.window(saturated)
    stim.window(good())

    # One class empty of information: amplitude lanes all zero, then all saturated
    rows = good()
    rows[:, 1::2] = 0
    stim.window(rows)
    rows = good()
    rows[:, 1::2] = np.where(rows[:, 1::2] >= 0, 15, -16)
    stim.window(rows)
    rows = good()
    rows[:, 0::2] = 0
    stim.window(rows)

    # Amplitude class of one magnitude has no variance
    rows = good()
    rows[:, 1::2] = np.where(rows[:, 1::2] >= 0, 6, -6)
    stim.window(rows)
    stim.window(good())

    # Fewer than 4 Z counts in a class, then at least 4 Z with the closest pulses
    minimum = 4 * args.lift // 8
    stim.window(good()[:minimum - 1], gap=0.0, pulse_delay=PULSE_SPACING_MIN)
    stim.window(good()[:PULSE_SPACING_MIN])
    stim.window(good())

    # Beat counter limit, 4094 beats count and 4095 do not
    long_rows = np.concatenate([good() for _ in range(8)])
    stim.window(long_rows[:4094])
    stim.window(good())
    stim.window(long_rows[:4095])
    stim.window(good())
    stim.window(np.concatenate([long_rows, good()])[:4700])
    stim.window(good())

    # The counter counts beats, not cycles
    stim.window(long_rows[:3000], gap=0.6)
    steady(stim, source, 11.0, 1.0, 3)


def case_short_windows(stim, source, args):
    steady(stim, source, 13.2, 0.9, 34)

    # Pulses at the closest allowed spacing, one beat every cycle
    rows = np.concatenate([source.frame(13.2, 0.9, 8).reshape(-1, LANES) for _ in range(6)])
    for start in range(0, len(rows) - PULSE_SPACING_MIN, PULSE_SPACING_MIN):
        stim.window(rows[start:start + PULSE_SPACING_MIN])
    steady(stim, source, 13.2, 0.9, 4)


def case_tracker_limits(stim, source, args):
    # Scale errors far outside the specified range drive the tracker to its limits
    steady(stim, source, 10.0, 2.2, 40)
    steady(stim, source, 10.0, 0.4, 48)
    steady(stim, source, 10.0, 1.0, 8)

    # A nearly constant amplitude class right after reset takes a full step
    stim.reset()
    rows = source.frame(10.0, 1.0, 8).reshape(-1, LANES)
    rows[:, 1::2] = 6
    rows[7, 1] = 7
    stim.window(rows)
    steady(stim, source, 10.0, 1.0, 8)


def case_threshold_change(stim, source, args):
    steady(stim, source, 12.3, 1.0, 34)
    tables = [
        ((0x0C80, 0x0C60, 0x0C40, 0x0C20, 0x0C00, 0x0BE0, 0x0BC0, 0x0BA0), 0x0010),
        ((0x0D00, 0x0C80, 0x0C00, 0x0B80, 0x0B00, 0x0A80, 0x0A00, 0x0980), 0x0000),
        ((0x7FFF, 0x7FFF, 0x0100, 0x8000, 0x8000, 0x8000, 0x8000, 0x8000), 0xFFFF),
        ((0x8000, 0x8001, 0x0000, 0x0C00, 0x0C00, 0x0C00, 0x0C00, 0x0C00), 0xFFFF),
        ((0x7FFF,) * 8, 0x0000),
        ((0x8000,) * 8, 0x8000),
        ((0x0C50, 0x0C48, 0x0C40, 0x0C38, 0x0C30, 0x0C28, 0x0C20, 0x0C18), 0x0004),
        (DEFAULT_THRESHOLDS, DEFAULT_HYSTERESIS),
    ]
    for thresholds, hysteresis in tables:
        rows = source.frame(12.3, 1.0, 8).reshape(-1, LANES)
        stim.window(rows[:250], pulse=False)
        stim.set_config(thresholds=thresholds, hysteresis=hysteresis)
        stim.window(rows[250:])
        steady(stim, source, 12.3, 1.0, 4)


def case_lane_class(stim, source, args):
    stim.set_config(lane_class=0x5555)
    steady(stim, source, 10.5, 1.2, 36)

    # Mask changes while no beats are valid
    for mask in (0xAAAA, 0x5555, 0x0F0F, 0xAAAA, 0x000A, 0xFFFA, 0xAAAA):
        stim.idle(3)
        stim.set_config(lane_class=mask)
        stim.idle(3)
        steady(stim, source, 10.5, 1.2, 3)


def case_lane_offset(stim, source, args):
    steady(stim, source, 13.0, 0.85, 40, offset=5)


def case_reset(stim, source, args):
    steady(stim, source, 12.8, 1.0, 36)

    # Reset in the middle of a frame
    rows = source.frame(12.8, 1.0, 8).reshape(-1, LANES)
    stim.window(rows[:300], pulse=False)
    stim.reset(3)
    stim.window(rows[300:])
    steady(stim, source, 12.8, 1.0, 6)

    # Reset of one cycle in the middle of a frame
    rows = source.frame(12.8, 1.0, 6).reshape(-1, LANES)
    stim.window(rows[:200], pulse=False)
    stim.reset(1)
    stim.window(rows[200:])
    steady(stim, source, 12.8, 1.0, 6)

    # Reset while an estimate is on its way
    rows = source.frame(12.8, 1.0, 8).reshape(-1, LANES)
    stim.window(rows)
    stim.reset(1)
    steady(stim, source, 12.8, 1.0, 6)

    # Long reset with pulses and beats inside
    stim.reset(40)
    steady(stim, source, 12.8, 1.0, 6)


def case_gaps(stim, source, args):
    rng = source.rng
    frames = []
    for index in range(40):
        fill = index % 5 == 3
        frames.append(source.frame(9.5, 1.1, int(rng.integers(0, 9)), fill=fill))
    for index, llr in enumerate(frames):
        delay = int(rng.integers(0, 4)) * (index % 2)
        stim.window(llr.reshape(-1, LANES), gap=0.3, pulse_delay=delay)


def case_outside(stim, source, args):
    steady(stim, source, 11.0, 1.0, 34)
    for snr in (19.0, 11.0, 2.0, 11.0, 22.0, 0.0, 11.0, 17.5, 4.0, 11.0):
        steady(stim, source, snr, 1.0, 2)


def case_close_ends(stim, source, args):
    steady(stim, source, 12.4, 1.0, 34)

    def window(rows, extra, idle=0, idle_extra=()):
        """Idle cycles, then beats, with pulses on the given cycles and the last beat."""
        rows = np.asarray(rows, dtype=np.int64).reshape(-1, LANES)
        for index in range(idle):
            stim.cycle(frame_end=int(index in idle_extra))
        for index, row in enumerate(rows):
            last = index == len(rows) - 1
            stim.cycle(row, valid=1, frame_end=int(last or idle + index in extra))

    def rows():
        return source.frame(12.4, 1.0, 8).reshape(-1, LANES)

    # Pulses 1, 2, 64 and 127 cycles after the last honoured one are ignored,
    # and the window runs on to its own end
    window(rows(), (0, 1, 63, 126))
    window(rows(), ())

    # Closest honoured spacing, then pulses in every cycle up to it
    window(rows()[:PULSE_SPACING_MIN], ())
    window(rows(), range(PULSE_SPACING_MIN - 1))
    window(rows(), ())

    # Ignored pulses while no beat is valid, and one 128 cycles on with no beat
    window(rows(), (), idle=60, idle_extra=(0, 30, 59))
    for index in range(PULSE_SPACING_MIN):
        stim.cycle(frame_end=int(index == PULSE_SPACING_MIN - 1))
    window(rows(), (5, 100))

    # A pulse out of lock does not restart the spacing, so a pulse 27 cycles
    # after it and 128 after the last honoured one closes a window
    window(rows(), ())
    stim.idle(LATENCY_MAX + 4)
    stim.locked_level = 0
    stim.cycle(frame_end=1)
    stim.locked_level = 1
    window(rows(), (PULSE_SPACING_MIN - LATENCY_MAX - 6,))
    steady(stim, source, 12.4, 1.0, 3)


CASES = {
    "steady_8db": lambda s, src, a: case_steady(s, src, a, 8.0, 1.0),
    "steady_12db": lambda s, src, a: case_steady(s, src, a, 12.0, 1.0),
    "steady_16db": lambda s, src, a: case_steady(s, src, a, 16.0, 1.0),
    "scale_low": lambda s, src, a: case_steady(s, src, a, 10.0, 0.7),
    "scale_high": lambda s, src, a: case_steady(s, src, a, 10.0, 1.4),
    "trajectory": case_trajectory,
    "lock_loss": case_lock_loss,
    "skipped": case_skipped,
    "threshold_change": case_threshold_change,
    "lane_class": case_lane_class,
    "lane_offset": case_lane_offset,
    "reset": case_reset,
    "short_windows": case_short_windows,
    "tracker_limits": case_tracker_limits,
    "gaps": case_gaps,
    "outside": case_outside,
    "close_ends": case_close_ends,
}


def coverage(updates, skipped, ignored):
    """How often the stimulus reaches the rules that a case is meant to exercise."""
    up = down = held = 0
    previous = 8
    for update in updates:
        if update["valid"] and update["reset"] is None:
            up += update["request"] < previous
            down += update["request"] > previous
            held += update["hysteresis_decides"]
        previous = update["request"]
    return {"up": up, "down": down, "hysteresis": held,
            "unlocked": sum(not u["valid"] for u in updates),
            "reset": sum(u["reset"] is not None for u in updates),
            "outside": sum(u["outside"] for u in updates),
            "skipped": len(skipped),
            "ignored": len(ignored),
            "beat_limit": sum(s["beats"] >= estimator.BEAT_LIMIT for s in skipped),
            "track_high": sum(u["track"] == estimator.TRACK_HIGH for u in updates),
            "track_low": sum(u["track"] == estimator.TRACK_LOW for u in updates)}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--lift", type=int, default=256)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng([args.seed, sorted(CASES).index(args.case)])
    stim = Stimulus(rng)
    source = Source(rng)
    stim.locked_level = 1
    stim.reset(RESET_CYCLES)
    stim.idle(4)
    CASES[args.case](stim, source, args)
    stim.idle(TAIL_CYCLES)

    updates, skipped, ignored = reference(stim, args.lift)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stimulus.hex"), "w") as handle:
        handle.write("\n".join(stim.words()) + "\n")
    with open(os.path.join(args.out, "params.txt"), "w") as handle:
        handle.write(f"{len(stim)}\n")
    expected = {
        "case": args.case,
        "lift": args.lift,
        "cycles": len(stim),
        "latency_max": LATENCY_MAX,
        "rst": [n for n in range(len(stim)) if stim.rst[n]],
        "unlocked": [n for n in range(len(stim)) if not stim.locked[n] and not stim.rst[n]],
        "updates": updates,
        "skipped": skipped,
        "ignored": ignored,
        "coverage": coverage(updates, skipped, ignored),
    }
    with open(os.path.join(args.out, "expected.json"), "w") as handle:
        json.dump(expected, handle)
    print(f"{args.case}: {len(stim)} cycles, {len(updates)} estimates, "
          f"{len(skipped)} skipped windows")


if __name__ == "__main__":
    main()
