import numpy as np

from .tables import (ACC_MASK, TEST_COS, TEST_SIN, TEST_PHASES, derotate, fine_rotate,
                     quarter_turn)

FREQ_BITS = 22
FREQ_MIN = -(1 << 21)
FREQ_MAX = (1 << 21) - 1
LOOP_INTERVAL = 64
WINDOW_MAX = 8
ERROR_MAX = 63
METRIC_MAX = 255

STAGE_LEVEL = 8
STAGE_WINDOW = 20
STAGE_PHASE = 28
STAGE_LOOP = 31


def signed22(value):
    value &= (1 << FREQ_BITS) - 1
    return value - (1 << FREQ_BITS) if value >> (FREQ_BITS - 1) else value


def wrap16(value):
    return ((value + 0x8000) & 0xFFFF) - 0x8000


# PHASE SEARCH
def decision_error(w, level):
    magnitude = np.where(np.abs(w) > 2 * level, 3 * level, level)
    decision = np.where(w < 0, -magnitude, magnitude)
    return np.minimum(np.abs(w - decision), ERROR_MAX)


def beat_metrics(x, y, level):
    """M_b of each beat for one polarization; x, y are (beats, 2), level is (beats,)."""
    u = (x[..., None] * TEST_COS - y[..., None] * TEST_SIN + 128) >> 8
    v = (x[..., None] * TEST_SIN + y[..., None] * TEST_COS + 128) >> 8
    a = level[:, None, None]
    eu = decision_error(u, a)
    ev = decision_error(v, a)
    metric = np.minimum((eu * eu + ev * ev) >> 4, METRIC_MAX)
    return metric.sum(axis=1)


# UNWRAP
def unwrap(estimates_in, previous, quadrants):
    """P of consecutive valid beats; previous is the last estimate or None after reset."""
    e = np.asarray(estimates_in, dtype=np.int64)
    if len(e) == 0:
        return np.zeros(0, np.int64), previous, quadrants
    before = np.empty_like(e)
    before[0] = e[0] if previous is None else previous
    before[1:] = e[:-1]
    step = np.where(e - before > 8, -1, np.where(e - before < -8, 1, 0))
    count = quadrants + np.cumsum(step)
    phase = (count * 16 + e) & 0xFFFF
    return phase, int(e[-1]), int(count[-1])


class FrequencyWord:
    """f held in each cycle of an epoch, built forward in time."""

    def __init__(self, start, end, writes):
        self.start = start
        self.values = np.zeros(end - start + 2, dtype=np.int64)
        self.filled = 1
        self.current = 0
        self.writes = [w for w in writes if start < w[0] <= end]
        self.update = None
        self.updates = []   # (cycle, value, applied)

    def fill(self, upto):
        """Make the values of cycles below upto final."""
        limit = min(upto - self.start, len(self.values))
        while self.filled < limit:
            cycle = self.start + self.filled
            next_write = self.writes[0][0] if self.writes else None
            next_update = self.update[0] if self.update else None
            events = [c for c in (next_write, next_update) if c is not None and c >= cycle]
            stop = min(events + [self.start + limit])
            self.values[self.filled:stop - self.start] = self.current
            self.filled = stop - self.start
            if self.filled >= limit:
                break
            if next_write == stop:
                _, wdata, wstrb = self.writes.pop(0)
                mask = 0
                for byte in range(4):
                    if (wstrb >> byte) & 1:
                        mask |= 0xFF << (8 * byte)
                old = int(self.values[self.filled - 1]) & ((1 << FREQ_BITS) - 1)
                self.current = signed22((old & ~mask) | (wdata & mask))
                if next_update == stop:
                    self.updates.append((stop, self.update[1], False))
                    self.update = None
            else:
                self.current = self.update[1]
                self.updates.append((stop, self.update[1], True))
                self.update = None
            self.values[self.filled] = self.current
            self.filled += 1

    def held(self, cycles):
        return self.values[np.asarray(cycles) - self.start]


class Datapath:
    """Oscillator, phase search, unwrap and loop of one epoch (cycles start..end-1)."""

    def __init__(self, start, end, valid, i, q, writes):
        self.start, self.end = start, end
        self.length = end - start
        self.valid = valid[start:end].astype(bool)
        self.i = i[start:end].astype(np.int64)
        self.q = q[start:end].astype(np.int64)
        self.writes = writes
        n = self.length
        self.x = np.zeros((n, 4), np.int64)
        self.y = np.zeros((n, 4), np.int64)
        self.theta = np.zeros(n, np.int64)
        self.frequency_used = np.zeros(n, np.int64)
        self.metrics = np.zeros((2, n, TEST_PHASES), np.int64)
        self.sums = np.zeros((2, n, TEST_PHASES), np.int64)
        self.estimate = np.zeros((2, n), np.int64)
        self.phase_beat = np.zeros((2, n), np.int64)   # P of each valid beat
        self.closes = []

    def run(self):
        setting = self.writes
        valid_cycles = np.flatnonzero(self.valid) + self.start
        self.valid_cycles = valid_cycles
        word = FrequencyWord(self.start, self.end, setting.frequency)
        closes = valid_cycles[LOOP_INTERVAL::LOOP_INTERVAL]
        theta_next = 0
        previous = [None, None]
        quadrants = [0, 0]
        references = None
        low = self.start
        estimated = self.start
        bounds = [int(c) + STAGE_LOOP - 1 for c in closes] + [self.end]
        for k, high in enumerate(bounds):
            high = min(high, self.end)
            if high > low:
                word.fill(high + 1)
                theta_next = self._oscillate(low, high, word, theta_next)
            top = high - WINDOW_MAX if high < self.end else self.end
            if top > estimated:
                self._estimate(estimated, top, previous, quadrants)
                if references is None and len(valid_cycles):
                    first = valid_cycles[0] - self.start
                    if first < top - self.start:
                        references = [int(self.phase_beat[p, first]) for p in range(2)]
                estimated = top
            low = max(low, high)
            if k < len(closes):
                close = int(closes[k])
                index = close - self.start
                phase = [int(self.phase_beat[p, index]) for p in range(2)]
                error = sum(wrap16(phase[p] - references[p]) for p in range(2))
                references = phase
                record = {"cycle": close, "error": error, "phase": phase, "update": None}
                cycle = close + STAGE_PHASE
                if cycle < self.end + 1 and setting.loop[cycle]:
                    word.fill(close + STAGE_LOOP)
                    before = int(word.values[close + STAGE_LOOP - 1 - self.start])
                    step = (error << 8) >> int(setting.gain[cycle])
                    value = max(FREQ_MIN, min(FREQ_MAX, before - step))
                    word.update = (close + STAGE_LOOP, value)
                    record["update"] = value
                self.closes.append(record)
        word.fill(self.end + 1)
        self.word = word
        self.frequency_held = word.values[:self.length + 1]
        self._phase_held()

    def _oscillate(self, low, high, word, theta_next):
        a, b = low - self.start, high - self.start
        beats = np.arange(low, high)
        valid = self.valid[a:b]
        f = word.held(beats + 1)
        self.frequency_used[a:b] = f
        step = np.where(valid, 2 * f, 0)
        before = np.cumsum(step) - step
        theta = (theta_next + before) & ACC_MASK
        self.theta[a:b] = theta
        theta_next = int((theta_next + step.sum()) & ACC_MASK)
        enable = self.writes.enable[beats + 1].astype(bool)
        alpha0 = np.where(enable, theta, 0)
        alpha1 = np.where(enable, (theta + f) & ACC_MASK, 0)
        alpha = np.stack([alpha0, alpha0, alpha1, alpha1], axis=1)
        x, y = derotate(self.i[a:b], self.q[a:b], alpha)
        x[~valid] = 0
        y[~valid] = 0
        self.x[a:b] = x
        self.y[a:b] = y
        level = self.writes.level[beats + STAGE_LEVEL]
        for p in range(2):
            metric = beat_metrics(x[:, [p, p + 2]], y[:, [p, p + 2]], level)
            metric[~valid] = 0
            self.metrics[p, a:b] = metric
        return theta_next

    def _estimate(self, low, high, previous, quadrants):
        a, b = low - self.start, high - self.start
        lo = max(0, a - WINDOW_MAX)
        hi = min(self.length, b + WINDOW_MAX)
        window = self.writes.window[np.arange(low, high) + STAGE_WINDOW]
        valid = self.valid[a:b]
        for p in range(2):
            padded = np.zeros((hi - lo + 2 * WINDOW_MAX, TEST_PHASES), np.int64)
            padded[WINDOW_MAX:WINDOW_MAX + hi - lo] = self.metrics[p, lo:hi]
            total = np.vstack([np.zeros((1, TEST_PHASES), np.int64), np.cumsum(padded, axis=0)])
            centre = np.arange(a, b) - lo + WINDOW_MAX
            sums = total[centre + window + 1] - total[centre - window]
            self.sums[p, a:b] = sums
            est = np.argmin(sums, axis=1)
            self.estimate[p, a:b] = est
            phase, previous[p], quadrants[p] = unwrap(est[valid], previous[p], quadrants[p])
            self.phase_beat[p, a:b][valid] = phase

    def _phase_held(self):
        """P used by each beat (held in c + 28) and the P held in each cycle."""
        n = self.length
        index = np.where(self.valid, np.arange(n), -1)
        last = np.maximum.accumulate(index)
        self.phase_used = np.where(last >= 0, self.phase_beat[:, np.maximum(last, 0)], 0)
        held = np.zeros((2, n + STAGE_PHASE), np.int64)
        held[:, STAGE_PHASE:] = self.phase_used
        self.phase_by_cycle = held[:, :n]

    def rotate_base(self):
        """Rotation by P with K = 0, and ENABLE per beat; returns I, Q (beats, 4)."""
        n = self.length
        enable = self.writes.enable[np.arange(self.start, self.end) + 1].astype(bool)
        self.enabled = enable
        out_i = np.zeros((n, 4), np.int64)
        out_q = np.zeros((n, 4), np.int64)
        for p in range(2):
            angle = np.where(enable, (self.phase_used[p] - 8) & 63, 0)
            fine, coarse = angle & 15, angle >> 4
            for slot in (p, p + 2):
                i1, q1 = fine_rotate(self.x[:, slot], self.y[:, slot], fine)
                out_i[:, slot], out_q[:, slot] = quarter_turn(i1, q1, coarse)
        return out_i, out_q
