"""Blind phase search of one polarization, cycle by cycle at the ports of nyk_cpr_bps."""
import math

import numpy as np

TEST_PHASES = 16
CENTRE_PHASE = 8
ERROR_MAX = 63
METRIC_MAX = 255
WINDOW_MAX = 8

# Cycles after the pair is held at the unit's input (cycle c + 6 of beat c)
LEVEL_DELAY = 2
WINDOW_DELAY = 14
ESTIMATE_DELAY = 21


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


COSINE = [round_half_away(256 * math.cos(2 * math.pi * k / 64)) for k in range(16)]
SINE = [round_half_away(256 * math.sin(2 * math.pi * k / 64)) for k in range(16)]


def test_rotation(phase):
    """(c, s) of test phase b."""
    step = phase - CENTRE_PHASE
    return COSINE[abs(step)], int(np.sign(step)) * SINE[abs(step)]


def signed(value, width):
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >= 1 << (width - 1), value - (1 << width), value)


def symbols(pair_data):
    """X and Y of the two symbols of every pair, each of shape (beats, 2)."""
    data = np.asarray(pair_data, dtype=np.int64)
    x = np.stack([signed(data >> 0, 9), signed(data >> 18, 9)], axis=1)
    y = np.stack([signed(data >> 9, 9), signed(data >> 27, 9)], axis=1)
    return x, y


def symbol_metric(u, v, level):
    """min((eu^2 + ev^2) >> 4, 255) for rotated coordinates and the grid step A."""
    errors = []
    for w in (u, v):
        decision = np.where(w < 0, -1, 1) * np.where(np.abs(w) > 2 * level, 3 * level, level)
        errors.append(np.minimum(np.abs(w - decision), ERROR_MAX))
    return np.minimum((errors[0] ** 2 + errors[1] ** 2) >> 4, METRIC_MAX)


def beat_metrics(pair_data, level):
    """M_b of every beat as if valid, shape (beats, 16), with A per beat."""
    x, y = symbols(pair_data)
    a = np.asarray(level, dtype=np.int64)[:, None]
    metrics = np.zeros((len(x), TEST_PHASES), dtype=np.int64)
    for phase in range(TEST_PHASES):
        c, s = test_rotation(phase)
        u = (x * c - y * s + 128) >> 8
        v = (x * s + y * c + 128) >> 8
        metrics[:, phase] = symbol_metric(u, v, a).sum(axis=1)
    return metrics


def run(rst, pair_valid, pair_data, level, window):
    """Expected outputs per cycle from the inputs per cycle.

    Returns (valid, estimate, checked): the expected estimate_valid and
    estimate held in every cycle, and whether the estimate is defined there.
    The valid is defined from cycle 1 on, as cycle 0 must carry a reset.
    """
    rst = np.asarray(rst, dtype=bool)
    pair_valid = np.asarray(pair_valid, dtype=bool)
    level = np.asarray(level, dtype=np.int64)
    window = np.asarray(window, dtype=np.int64)
    cycles = len(rst)
    if not rst[0]:
        raise ValueError("the first cycle must carry a reset")

    # Beat p is the pair held in cycle p, with A held in p + 2
    beat_level = np.zeros(cycles, dtype=np.int64)
    beat_level[: cycles - LEVEL_DELAY] = level[LEVEL_DELAY:]
    metrics = beat_metrics(pair_data, beat_level)

    # Last reset before every cycle: a beat held in that cycle or earlier
    # counts as invalid for every later output.
    last_reset = np.full(cycles, -1, dtype=np.int64)
    latest = -1
    for cycle in range(cycles):
        last_reset[cycle] = latest
        if rst[cycle]:
            latest = cycle

    expected_valid = np.zeros(cycles, dtype=np.int64)
    expected_estimate = np.zeros(cycles, dtype=np.int64)
    checked = np.zeros(cycles, dtype=bool)
    for cycle in range(1, cycles):
        centre = cycle - ESTIMATE_DELAY
        if centre <= last_reset[cycle]:
            continue
        half_width = window[centre + WINDOW_DELAY]
        sums = np.zeros(TEST_PHASES, dtype=np.int64)
        for offset in range(-half_width, half_width + 1):
            beat = centre + offset
            if beat <= last_reset[cycle] or not pair_valid[beat]:
                continue
            sums += metrics[beat]
        expected_valid[cycle] = int(pair_valid[centre])
        expected_estimate[cycle] = int(np.argmin(sums))
        checked[cycle] = True
    return expected_valid, expected_estimate, checked
