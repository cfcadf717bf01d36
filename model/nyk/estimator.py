"""Bit-exact model of the Es/N0 estimator and the rate recommender."""
import numpy as np

from nyk import est_table

# SHAPES AND WIDTHS
LANES = 16
LLR_BITS = 5
MAGNITUDES = 16
BEAT_LIMIT = 4095          # a window that reaches this many beats is discarded
MIN_COUNT_PER_LIFT = 4     # LLRs each class needs in one window, per unit of Z
LOG_FRACTION = est_table.LOG_FRACTION
LOG_INDEX_BITS = est_table.LOG_INDEX_BITS
TRACK_FRACTION = 8         # extra fraction bits of the scale tracker
TRACK_SHIFT_MAX = 5        # averaging constant 1/32 once settled
TRACK_COUNT_MAX = 31
FRAME_END_SPACING = 128    # cycles from one honoured frame end to the next
ERROR_LIMIT = 32767
TRACK_LOW = est_table.ROW_BASE << TRACK_FRACTION
TRACK_HIGH = (est_table.ROW_BASE + ((est_table.ROWS - 1) << est_table.ROW_SHIFT)) << TRACK_FRACTION
RATE_LOWEST = 8


class FrameEnds:
    """Which frame_end pulses close a window, cycle by cycle.

    A pulse is honoured while locked unless another one was honoured in the
    127 cycles before it. Reset forgets the last one.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.last = None

    def honoured(self, cycle, frame_end, locked):
        if not (frame_end and locked):
            return False
        if self.last is not None and cycle - self.last < FRAME_END_SPACING:
            return False
        self.last = cycle
        return True


def magnitude(value):
    """|LLR| of a 5-bit two's complement value, with -16 read as 15."""
    value = int(value)
    if value >= 16:
        value -= 32
    return min(abs(value), 15)


def log2_fixed(value):
    """Leading-one position and table fraction, in 1/1024 octave."""
    value = int(value)
    if value < 1:
        raise ValueError("log of a non-positive value")
    position = value.bit_length() - 1
    index = ((value << LOG_INDEX_BITS) >> position) & ((1 << LOG_INDEX_BITS) - 1)
    return (position << LOG_FRACTION) + est_table.LOG_TABLE[index]


def histogram(beats, lane_class=0xAAAA):
    """Histogram of a window of 80-bit beats, indexed [class][magnitude]."""
    counts = [[0] * MAGNITUDES for _ in range(2)]
    for beat in beats:
        beat = int(beat)
        for lane in range(LANES):
            value = (beat >> (LLR_BITS * lane)) & 0x1F
            counts[(lane_class >> lane) & 1][magnitude(value)] += 1
    return counts


def histogram_array(llr, lane_class=0xAAAA):
    """Same as histogram() for a (beats, 16) array of signed LLRs."""
    llr = np.asarray(llr, dtype=np.int64).reshape(-1, LANES)
    mag = np.minimum(np.abs(llr), 15)
    classes = (lane_class >> np.arange(LANES)) & 1
    counts = []
    for c in range(2):
        counts.append(np.bincount(mag[:, classes == c].ravel(),
                                  minlength=MAGNITUDES).tolist())
    return counts


def moments(bins):
    n = sum(bins)
    s1 = sum(k * h for k, h in enumerate(bins))
    s2 = sum(k * k * h for k, h in enumerate(bins))
    return n, s1, s2


def clamp(value, low, high):
    return max(low, min(high, value))


def _split(value, base, shift, count):
    """Cell, fraction and clamp flag of a value on a table axis."""
    offset = value - base
    limited = clamp(offset, 0, ((count - 1) << shift) - 1)
    return limited >> shift, limited & ((1 << shift) - 1), limited != offset


def _blend(low, high, fraction, shift):
    return low + (((high - low) * fraction + (1 << (shift - 1))) >> shift)


def cell(log_scale, unscaled):
    """Grid cell, fractions and the interpolated Es/N0 and log variance."""
    t = est_table
    row, row_fraction, _ = _split(log_scale, t.ROW_BASE, t.ROW_SHIFT, t.ROWS)
    column, column_fraction, outside = _split(unscaled, t.COLUMN_BASE, t.COLUMN_SHIFT,
                                              t.COLUMNS)
    index = row * t.COLUMNS + column
    corners = (index, index + 1, index + t.COLUMNS, index + t.COLUMNS + 1)

    def bilinear(table):
        near = _blend(table[corners[0]], table[corners[1]], column_fraction, t.COLUMN_SHIFT)
        far = _blend(table[corners[2]], table[corners[3]], column_fraction, t.COLUMN_SHIFT)
        return _blend(near, far, row_fraction, t.ROW_SHIFT)

    return bilinear(t.SNR_TABLE), bilinear(t.VARIANCE_TABLE), t.GAIN_TABLE[index], outside


def frame_features(counts, lift=256):
    """Log odds and log normalized variance of the amplitude class, or None."""
    stats = [moments(counts[c]) for c in range(2)]
    if min(s[0] for s in stats) < MIN_COUNT_PER_LIFT * lift:
        return None
    deficits = [15 * n - s1 for n, s1, _ in stats]
    if min(s[1] for s in stats) == 0 or min(deficits) == 0:
        return None
    log_odds = [log2_fixed(s[1]) - log2_fixed(d) for s, d in zip(stats, deficits)]
    amplitude = 1 if log_odds[1] <= log_odds[0] else 0
    n, s1, s2 = stats[amplitude]
    variance = n * s2 - s1 * s1
    if variance <= 0:
        return None
    log_variance = log2_fixed(variance) - 2 * log2_fixed(s1)
    return log_odds[amplitude], log_variance


class Estimator:
    """Per-frame processing after the histogram: features, tracker, tables."""

    def __init__(self, lift=256):
        self.lift = lift
        self.reset()

    def reset(self):
        self.track = 0
        self.track_count = 0
        self.estimate = 0
        self.valid = False

    def unlock(self):
        self.valid = False

    def frame(self, counts, offset=None):
        """Process one window; returns the new estimate or None when skipped.

        offset is SHAPE_OFFSET.OFFSET while SHAPE.SHAPED is 1, else None. The
        estimate is then sat16(x - offset), and the tracker still works on x.
        """
        features = frame_features(counts, self.lift)
        if features is None:
            return None
        log_odds, log_variance = features
        tracked = self.track >> TRACK_FRACTION
        snr, expected, gain, outside = cell(tracked, log_odds - tracked)

        if not outside:
            shift = min(TRACK_SHIFT_MAX, (self.track_count + 1).bit_length() - 1)
            error = clamp(log_variance - expected, -ERROR_LIMIT, ERROR_LIMIT)
            step = (error * gain) >> shift
            self.track = clamp(self.track + step, TRACK_LOW, TRACK_HIGH)
            self.track_count = min(TRACK_COUNT_MAX, self.track_count + 1)
        self.estimate = snr if offset is None else saturate16(snr - offset)
        self.valid = True
        return self.estimate


class Recommender:
    """Threshold table with hysteresis against the current recommendation."""

    def __init__(self, thresholds, hysteresis=0x0080):
        self.thresholds = list(thresholds)
        self.hysteresis = hysteresis
        self.current = RATE_LOWEST

    def unlock(self):
        self.current = RATE_LOWEST

    def update(self, estimate):
        estimate = to_signed16(estimate)
        choice = RATE_LOWEST
        for e in range(8):
            threshold = to_signed16(self.thresholds[e])
            if e < self.current:
                threshold += int(self.hysteresis) & 0xFFFF
            if estimate >= threshold:
                choice = e
                break
        self.current = choice
        return choice


def saturate16(value):
    return clamp(int(value), -(1 << 15), (1 << 15) - 1)


def to_signed16(value):
    value = int(value) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def estimate_frames(llr_beats_per_frame, lane_class=0xAAAA, lift=256, offset=None):
    """Estimates of consecutive locked windows from reset, None for a skipped one.

    Each window is a list of 80-bit beat integers or a (beats, 16) array of
    signed LLRs. offset is SHAPE_OFFSET.OFFSET in shaped mode.
    """
    estimator = Estimator(lift)
    results = []
    for window in llr_beats_per_frame:
        if isinstance(window, np.ndarray) and window.ndim == 2:
            beats = len(window)
            counts = histogram_array(window, lane_class)
        else:
            window = list(window)
            beats = len(window)
            counts = histogram(window, lane_class)
        results.append(None if beats >= BEAT_LIMIT else estimator.frame(counts, offset))
    return results
