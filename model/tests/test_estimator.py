import math
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.dirname(HERE)
sys.path.insert(0, MODEL)

import est_accuracy  # noqa: E402
import gen_est_table  # noqa: E402
from nyk import est_table, estimator  # noqa: E402

DEFAULT_THRESHOLDS = [0x0D80, 0x0D12, 0x0CAC, 0x0C6F, 0x0C35, 0x0C00, 0x0BCD, 0x0B9E]


def pack(llr):
    """(beats, 16) signed LLRs to 80-bit port beats."""
    beats = []
    for row in np.asarray(llr):
        word = 0
        for lane, value in enumerate(row):
            word |= (int(value) & 0x1F) << (5 * lane)
        beats.append(word)
    return beats


def test_generated_files_current():
    result = subprocess.run([sys.executable, os.path.join(MODEL, "gen_est_table.py"), "--check"],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr


def test_verilog_table_matches_model():
    import re
    with open(os.path.join(os.path.dirname(MODEL), "rtl", "nyk_est_table.v")) as handle:
        text = handle.read()
    logs = {int(i): int(v) for i, v in re.findall(r"7'd(\d+): log_value = 10'd(\d+);", text)}
    assert [logs[i] for i in range(128)] == list(est_table.LOG_TABLE)
    cells = re.findall(r"10'd(\d+):\s+cell_word = 48'h(\w{4})_(\w{4})_(\w{4});", text)
    assert len(cells) == est_table.ROWS * est_table.COLUMNS

    def signed(word):
        value = int(word, 16)
        return value - 0x10000 if value & 0x8000 else value

    for index, gain, variance, snr in cells:
        index = int(index)
        assert signed(snr) == est_table.SNR_TABLE[index]
        assert signed(variance) == est_table.VARIANCE_TABLE[index]
        assert signed(gain) == est_table.GAIN_TABLE[index]


def test_log():
    assert est_table.LOG_TABLE[:4] == (6, 17, 29, 40)
    assert est_table.LOG_TABLE[-1] == 1021
    for p in range(41):
        assert estimator.log2_fixed(1 << p) == 1024 * p + 6
    rng = np.random.default_rng(7)
    for value in rng.integers(128, 1 << 40, size=2000, dtype=np.int64):
        error = estimator.log2_fixed(int(value)) / 1024.0 - math.log2(int(value))
        # half a table step at the steepest point, plus the entry rounding
        assert abs(error) < 0.5 / 128 / math.log(2) + 0.5 / 1024, (value, error)


def test_magnitude_and_histogram():
    assert [estimator.magnitude(v & 0x1F) for v in (-16, -15, -1, 0, 1, 15)] == [15, 15, 1, 0, 1, 15]
    rng = np.random.default_rng(3)
    llr = rng.integers(-16, 16, size=(40, 16))
    for mask in (0xAAAA, 0x5555, 0x0F0F):
        from_beats = estimator.histogram(pack(llr), mask)
        from_array = estimator.histogram_array(llr, mask)
        assert from_beats == from_array
        assert sum(map(sum, from_beats)) == llr.size
        assert sum(from_beats[1]) == 40 * bin(mask).count("1")


def test_table_against_population():
    # Es/N0 from the table at the true scale, and the tracker's rest point
    worst_snr = worst_scale = 0.0
    for snr in np.arange(6.0, 16.01, 0.5):
        for scale in (0.7, 0.85, 1.0, 1.2, 1.4):
            log_scale = math.log2(scale)
            odds, variance, _ = gen_est_table.features(snr, log_scale)
            z, r, u = (round(1024 * float(v)) for v in (odds, variance, log_scale))
            value, expected, gain, outside = estimator.cell(u, z - u)
            assert not outside
            worst_snr = max(worst_snr, abs(value / 256.0 - snr))
            worst_scale = max(worst_scale, abs((r - expected) * gain) / 2 ** 18)
    assert worst_snr < 0.03, worst_snr
    assert worst_scale < 0.035, worst_scale


def test_one_frame_after_settling():
    rng = np.random.default_rng(11)
    for snr, scale in ((6.0, 0.7), (6.0, 1.4), (11.0, 1.0), (16.0, 0.7), (16.0, 1.4)):
        errors = est_accuracy.run(snr, scale, 8, 72, rng)[40:]
        assert np.all(np.abs(errors) <= est_accuracy.TARGET_DB), (snr, scale, errors)


def test_idle_source():
    rng = np.random.default_rng(12)
    for snr in (7.0, 11.0, 15.0):
        errors = est_accuracy.run(snr, 1.0, 8, 56, rng, fill=True)[40:]
        assert np.all(np.abs(errors) <= est_accuracy.TARGET_DB), (snr, errors)


def test_lane_roles_follow_the_data():
    rng = np.random.default_rng(13)
    frames = [est_accuracy.window(9.0, 1.2, 0, rng) for _ in range(6)]
    normal = estimator.estimate_frames(frames, 0xAAAA)
    swapped = estimator.estimate_frames(frames, 0x5555)
    assert normal == swapped
    assert all(v is not None for v in normal)


def test_beats_and_arrays_agree():
    rng = np.random.default_rng(14)
    frames = [est_accuracy.window(12.0, 0.9, 4, rng) for _ in range(3)]
    assert estimator.estimate_frames([pack(f) for f in frames]) == estimator.estimate_frames(frames)


def test_skipped_windows():
    rng = np.random.default_rng(15)
    good = est_accuracy.window(10.0, 1.0, 8, rng)
    zero = np.zeros((584, 16), dtype=int)
    saturated = np.where(rng.integers(0, 2, size=(584, 16)) == 1, 15, -16)
    short = good[:100]
    long = np.concatenate([good] * 8)[:estimator.BEAT_LIMIT]
    results = estimator.estimate_frames([zero, saturated, short, long, good])
    assert results[:4] == [None] * 4
    assert results[4] is not None

    # A skipped window leaves the tracker as it was
    state = estimator.Estimator()
    state.frame(estimator.histogram_array(good))
    track = state.track
    assert state.frame(estimator.histogram_array(zero)) is None
    assert state.track == track


def test_frame_end_spacing():
    # Pulses 1, 127 and 128 cycles after an honoured one, with lock and reset
    ends = estimator.FrameEnds()
    assert ends.honoured(1000, True, True)
    assert not ends.honoured(1001, True, True)
    assert not ends.honoured(1127, True, True)
    assert ends.honoured(1128, True, True)
    assert not ends.honoured(1300, True, False)
    assert not ends.honoured(1400, False, True)
    assert ends.honoured(1500, True, True)
    ends.reset()
    assert ends.honoured(1501, True, True)


def test_outside_leaves_tracker():
    rng = np.random.default_rng(16)
    state = estimator.Estimator()
    state.frame(estimator.histogram_array(est_accuracy.window(12.0, 1.0, 8, rng)))
    track, count = state.track, state.track_count
    value = state.frame(estimator.histogram_array(est_accuracy.window(18.5, 0.8, 8, rng)))
    assert value is not None
    assert (state.track, state.track_count) == (track, count)


def test_recommender():
    # Expected values worked by hand from the threshold rule
    rec = estimator.Recommender(DEFAULT_THRESHOLDS, 0x0080)
    steps = [(round(12.5 * 256), 5), (round(12.5 * 256), 5), (0x0C35 + 0x0080, 4),
             (0x0C35 + 0x0080, 4), (0x0BCD, 6), (round(11.7 * 256), 7), (round(11.0 * 256), 8),
             (0x0D80 + 0x0080, 0), (0x0D80 - 1, 1), (-300, 8)]
    for x, expected in steps:
        assert rec.update(x) == expected, (x, expected, rec.current)
    rec.update(0x0D80 + 0x0080)
    rec.unlock()
    assert rec.current == 8
    assert rec.update(0x0D80) == 2
