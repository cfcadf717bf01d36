import types

import numpy as np

from .datapath import LOOP_INTERVAL, STAGE_LOOP, WINDOW_MAX
from .model import lookahead
from .tracker import Tracker

TEST_ANGLES = 2 * np.pi * (np.arange(16) - 8) / 64
TEST_TURNS = np.exp(1j * TEST_ANGLES)


TEST_COS = TEST_TURNS.real.astype(np.float32)
TEST_SIN = TEST_TURNS.imag.astype(np.float32)


def decide(w):
    """Nearest grid level of each axis at A = 1."""
    return np.clip(2 * np.floor(w * 0.5) + 1, -3, 3)


def metrics(z):
    """Squared distance to the decisions, summed over a polarization's symbol pair.

    z is (streams, beats, 2 polarizations, 2 symbols); returns (streams, beats, 2, 16).
    """
    x = z.real.astype(np.float32)[..., None]
    y = z.imag.astype(np.float32)[..., None]
    u = x * TEST_COS - y * TEST_SIN
    v = x * TEST_SIN + y * TEST_COS
    u -= decide(u)
    v -= decide(v)
    return (u * u + v * v).sum(axis=3)


class Datapath:
    """Oscillator, phase search, unwrap and loop in floating point, many streams at once.

    received is (streams, beats, 4) complex in grid units, every beat valid.
    """

    def __init__(self, received, window=8, gain=4, loop=True, frequency=0.0, search="polarization",
                 offset_gain=6):
        self.received = np.asarray(received, dtype=complex)
        self.window = window
        self.gain = gain
        self.loop = loop
        self.initial_frequency = frequency
        self.search = search
        self.offset_gain = offset_gain

    def run(self):
        streams, beats, _ = self.received.shape
        self.oscillated = np.zeros((streams, beats, 4), complex)
        self.metrics = np.zeros((streams, beats, 2, 16))
        self.estimate = np.zeros((streams, beats, 2), np.int64)
        self.phase = np.zeros((streams, beats, 2), np.int64)
        self.frequency = np.zeros((streams, beats))
        self.offset = np.zeros((streams, beats))
        self.shift = np.zeros((streams, beats), np.int64)
        offset = np.zeros(streams)
        f = np.full(streams, float(self.initial_frequency))   # turns per symbol
        theta = np.zeros(streams)
        previous = None
        quadrants = np.zeros((streams, 2) if self.search != "joint" else streams, np.int64)
        references = None
        low = 0
        estimated = 0
        closes = list(range(LOOP_INTERVAL, beats, LOOP_INTERVAL))
        bounds = [c + STAGE_LOOP - 1 for c in closes] + [beats]
        for k, high in enumerate(bounds):
            high = min(high, beats)
            if high > low:
                count = np.arange(high - low)
                start = theta[:, None] + 2 * f[:, None] * count
                alpha = np.stack([start, start, start + f[:, None], start + f[:, None]], axis=2)
                rotated = self.received[:, low:high] * np.exp(-2j * np.pi * alpha)
                self.oscillated[:, low:high] = rotated
                self.frequency[:, low:high] = f[:, None]
                pairs = np.stack([rotated[..., [0, 2]], rotated[..., [1, 3]]], axis=2)
                self.metrics[:, low:high] = metrics(pairs)
                theta = theta + 2 * f * (high - low)
                low = high
            top = high - WINDOW_MAX if high < beats else beats
            if top > estimated:
                if self.search == "joint":
                    previous, quadrants, offset = self._joint(estimated, top, previous, quadrants,
                                                              offset)
                else:
                    previous, quadrants = self._estimate(estimated, top, previous, quadrants)
                if references is None:
                    references = self.phase[:, 0].copy()
                estimated = top
            if k < len(closes):
                close = closes[k]
                current = self.phase[:, close]
                error = (((current - references + 0x8000) & 0xFFFF) - 0x8000).sum(axis=1)
                references = current.copy()
                if self.loop:
                    f = f - error * 2.0 ** (8 - self.gain) / (1 << 22)
        return self

    def _sums(self, low, high):
        """Window sums of the beats low to high, (streams, beats, 2, 16)."""
        w = self.window
        lo, hi = max(0, low - w), min(self.metrics.shape[1], high + w)
        padded = np.zeros((self.metrics.shape[0], hi - lo + 2 * w + 1, 2, 16))
        padded[:, w + 1:w + 1 + hi - lo] = self.metrics[:, lo:hi]
        total = np.cumsum(padded, axis=1)
        centre = np.arange(low, high) - lo + w + 1
        return total[:, centre + w] - total[:, centre - w - 1]

    def _estimate(self, low, high, previous, quadrants):
        sums = self._sums(low, high)
        estimate = np.argmin(sums, axis=3)
        self.estimate[:, low:high] = estimate
        before = np.empty_like(estimate)
        before[:, 0] = estimate[:, 0] if previous is None else previous
        before[:, 1:] = estimate[:, :-1]
        step = np.where(estimate - before > 8, -1, np.where(estimate - before < -8, 1, 0))
        count = quadrants[:, None, :] + np.cumsum(step, axis=1)
        self.phase[:, low:high] = (count * 16 + estimate) & 0xFFFF
        return estimate[:, -1].copy(), count[:, -1].copy()

    def _joint(self, low, high, previous, quadrants, offset):
        """One phase for both polarizations, with Y shifted by its tracked offset from X.

        The offset is kept in 1/64 turns without wrapping. Its whole quarters go into Y's
        phase, so a wrap of the shift index never turns Y.
        """
        sums = self._sums(low, high)
        own = np.argmin(sums, axis=3)
        self.estimate[:, low:high] = own
        streams, count = own.shape[:2]

        # COMBINED SUMS FOR EVERY SHIFT
        shifted = np.stack([np.roll(sums[:, :, 1], -k, axis=2) for k in range(16)], axis=2)
        best = np.argmin(sums[:, :, 0, None, :] + shifted, axis=3)

        # OFFSET LOOP
        lanes = np.arange(streams)
        shift = np.empty((streams, count), np.int64)
        step = 2.0 ** -self.offset_gain
        for n in range(count):
            shift[:, n] = np.round(offset)
            error = (own[:, n, 1] - own[:, n, 0] - offset + 8) % 16 - 8
            offset = offset + error * step
            self.offset[:, low + n] = offset
        self.shift[:, low:high] = shift
        common = best[lanes[:, None], np.arange(count)[None, :], shift & 15]

        # COMMON UNWRAP
        before = np.empty_like(common)
        before[:, 0] = common[:, 0] if previous is None else previous
        before[:, 1:] = common[:, :-1]
        turn = np.where(common - before > 8, -1, np.where(common - before < -8, 1, 0))
        quarters = quadrants[:, None] + np.cumsum(turn, axis=1)
        phase = quarters * 16 + common
        self.phase[:, low:high, 0] = phase & 0xFFFF
        self.phase[:, low:high, 1] = (phase + shift) & 0xFFFF
        return common[:, -1].copy(), quarters[:, -1].copy(), offset

    def base(self, stream):
        """Rotation by P with K = 0 of one stream, (beats, 4) complex."""
        angle = ((self.phase[stream] - 8) & 63) * (2 * np.pi / 64)
        turn = np.exp(1j * angle)[:, [0, 1, 0, 1]]
        return self.oscillated[stream] * turn


def constant_settings(length, threshold=6, slip_threshold=4, hunt=1, correct=1):
    ones = np.ones(length + 256, np.int64)
    return types.SimpleNamespace(threshold=threshold * ones, slip_threshold=slip_threshold * ones,
                                 hunt=hunt * ones, correct=correct * ones)


class Stream:
    """The tracker and output of one stream of a floating-point datapath."""

    def __init__(self, datapath, stream, settings=None):
        beats = datapath.received.shape[1]
        base = datapath.base(stream)
        cycles = np.arange(beats, dtype=np.int64)
        settings = settings or constant_settings(beats)
        self.tracker = Tracker(cycles, base.real, base.imag, np.ones(beats, bool),
                               np.ones(beats), settings, beats + 64)
        self.decisions = self.tracker.run()
        fix, self.marks, self.acquired = lookahead(self.decisions, cycles)
        turns = np.stack([self.tracker.used[slot & 1] + fix[:, slot] for slot in range(4)], axis=1)
        self.output = base * (1j ** (turns & 3))


def run(received, **settings):
    """Floating-point model of one or more streams; returns the Stream of each."""
    received = np.asarray(received)
    if received.ndim == 2:
        received = received[None]
    tracker_settings = {k: settings.pop(k) for k in ("threshold", "slip_threshold", "hunt",
                                                     "correct") if k in settings}
    datapath = Datapath(received, **settings).run()
    length = received.shape[1]
    return datapath, [Stream(datapath, s, constant_settings(length, **tracker_settings))
                      for s in range(received.shape[0])]
