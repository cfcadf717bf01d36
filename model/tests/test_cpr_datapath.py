import numpy as np

from cpr import channel, model, tables

CONTROL = 0x004
LEVEL = 0x008
WINDOW = 0x00C
LOOP_GAIN = 0x010
FREQUENCY = 0x018
PHASE = 0x020


def write(t, address, value, strobe=0xF):
    return {"t": t, "kind": "W", "addr": address, "wdata": value & 0xFFFFFFFF, "wstrb": strobe}


def read(t, address):
    return {"t": t, "kind": "R", "addr": address}


class Settings:
    """Register values per cycle, straight from the write list."""

    def __init__(self, transfers):
        self.writes = [tr for tr in transfers if tr["kind"] == "W"]

    def at(self, address, cycle, reset):
        value = reset
        for tr in self.writes:
            if tr["addr"] == address and tr["t"] + 2 <= cycle and tr["wstrb"] & 1:
                value = tr["wdata"] & 0xFF
        return value


def reference(rst, valid, data, transfers):
    """Cycle-by-cycle oscillator, phase search, unwrap, loop and rotation with K = 0."""
    length = len(rst)
    settings = Settings(transfers)
    i, q = model.split_beats(data)
    frequency = [0] * (length + 2)
    x_out = np.zeros((length, 4), np.int64)
    y_out = np.zeros((length, 4), np.int64)
    metric = np.zeros((2, length, 16), np.int64)
    estimate = np.full((2, length), -1)
    phase = np.zeros((2, length), np.int64)
    pending = {}
    theta = 0
    previous = None
    count = 0
    references = None
    last_phase = [0, 0]
    enable = lambda c: settings.at(CONTROL, c, 0xF) & 1
    for x in range(length + 9):
        if x <= length:
            value = frequency[x - 1] if x else 0
            if x in pending:
                close, error = pending.pop(x)
                if (settings.at(CONTROL, close + 28, 0xF) >> 1) & 1:
                    gain = settings.at(LOOP_GAIN, close + 28, 4) & 0xF
                    value = min(max(frequency[x - 1] - ((error * 256) >> gain), -(1 << 21)),
                                (1 << 21) - 1)
            for tr in settings.writes:
                if tr["addr"] == FREQUENCY and tr["t"] + 2 == x:
                    old = frequency[x - 1] & 0x3FFFFF
                    mask = sum(0xFF << (8 * k) for k in range(4) if (tr["wstrb"] >> k) & 1)
                    merged = ((old & ~mask) | (tr["wdata"] & mask)) & 0x3FFFFF
                    value = merged - (1 << 22) if merged >> 21 else merged
            frequency[x] = value
        beat = x - 1
        if 0 <= beat < length and valid[beat] and not rst[beat]:
            f = frequency[beat + 1]
            on = enable(beat + 1)
            angles = [theta if on else 0, (theta + f) % (1 << 22) if on else 0]
            theta = (theta + 2 * f) % (1 << 22)
            level = settings.at(LEVEL, beat + 8, 32) & 0x3F
            for slot in range(4):
                alpha = angles[slot >> 1]
                index = alpha >> 12
                n, k = index >> 8, index & 255
                t_low, t_high = int(tables.SINE[k]), int(tables.SINE[256 - k])
                cos = (t_high, -t_low, -t_high, t_low)[n]
                sin = (t_low, t_high, -t_low, -t_high)[n]
                a, b = int(i[beat, slot]), int(q[beat, slot])
                x_out[beat, slot] = (a * cos + b * sin + 256) >> 9
                y_out[beat, slot] = (b * cos - a * sin + 256) >> 9
            for p in range(2):
                for test in range(16):
                    c = int(tables.ROT_COS[abs(test - 8)])
                    s = int(np.sign(test - 8)) * int(tables.ROT_SIN[abs(test - 8)])
                    total = 0
                    for slot in (p, p + 2):
                        xs, ys = int(x_out[beat, slot]), int(y_out[beat, slot])
                        errors = []
                        for w in ((xs * c - ys * s + 128) >> 8, (xs * s + ys * c + 128) >> 8):
                            target = 3 * level if abs(w) > 2 * level else level
                            target = -target if w < 0 else target
                            errors.append(min(abs(w - target), 63))
                        total += min((errors[0] ** 2 + errors[1] ** 2) >> 4, 255)
                    metric[p, beat, test] = total
        centre = x - 9
        if 0 <= centre < length and valid[centre] and not rst[centre]:
            w = settings.at(WINDOW, centre + 20, 8) & 0xF
            for p in range(2):
                low, high = max(0, centre - w), min(length, centre + w + 1)
                sums = metric[p, low:high].sum(axis=0)
                best = int(np.argmin(sums))
                estimate[p, centre] = best
                if previous is None:
                    phase[p, centre] = best
                else:
                    quadrants = last_phase[p] >> 4
                    step = best - previous[p]
                    quadrants += -1 if step > 8 else (1 if step < -8 else 0)
                    phase[p, centre] = (quadrants * 16 + best) & 0xFFFF
            current = [int(phase[0, centre]), int(phase[1, centre])]
            if references is None:
                references = current
            elif count % 64 == 0:
                error = sum(((current[p] - references[p] + 0x8000) & 0xFFFF) - 0x8000
                            for p in range(2))
                references = current
                pending[centre + 31] = (centre, error)
            count += 1
            previous = [int(estimate[0, centre]), int(estimate[1, centre])]
            last_phase = [(v if v < 0x8000 else v - 0x10000) for v in current]
    out = np.zeros((length, 4, 2), np.int64)
    held = [0, 0]
    for beat in range(length):
        if valid[beat] and not rst[beat]:
            held = [int(phase[0, beat]), int(phase[1, beat])]
            for slot in range(4):
                a = (held[slot & 1] - 8) % 64 if enable(beat + 1) else 0
                fine, coarse = a % 16, a // 16
                xs, ys = int(x_out[beat, slot]), int(y_out[beat, slot])
                c, s = int(tables.ROT_COS[fine]), int(tables.ROT_SIN[fine])
                value = complex(max(-127, min(127, (xs * c - ys * s + 128) >> 8)),
                                max(-127, min(127, (xs * s + ys * c + 128) >> 8))) * 1j ** coarse
                out[beat, slot] = (round(value.real), round(value.imag))
    return estimate, phase, frequency[:length], out


def random_run(seed, cycles, transfers, gap=0.1, **channel_settings):
    rng = np.random.default_rng(seed)
    beats, _, _ = channel.received_beats(cycles, rng, **channel_settings)
    rst, valid, data = channel.place(beats, rng, gap=gap)
    return rst, valid, data


def test_against_cycle_reference():
    transfers = [write(3, CONTROL, 0xB), write(400, WINDOW, 3), write(700, LEVEL, 28),
                 write(900, LOOP_GAIN, 2), write(1200, FREQUENCY, 0x3FF000, 0x7),
                 write(1500, CONTROL, 0xA), write(1540, CONTROL, 0xB), write(1800, WINDOW, 0),
                 write(1900, FREQUENCY, 0x12, 0x1), write(2200, WINDOW, 8),
                 write(2400, LOOP_GAIN, 6)]
    rst, valid, data = random_run(7, 2600, transfers, gap=0.15, linewidth=1e6, offset=4e6,
                                  esn0_db=15, level_error=-0.1)
    result = model.run(rst, valid, data, transfers)
    estimate, phase, frequency, out = reference(rst, valid, data, transfers)
    epoch = result.epochs[0]
    dp = epoch.datapath
    beats = np.flatnonzero(valid & (1 - rst))
    assert np.array_equal(np.asarray(frequency), result.frequency), \
        np.flatnonzero(np.asarray(frequency) != result.frequency)[:5]
    for p in range(2):
        assert np.array_equal(dp.estimate[p, beats - epoch.start], estimate[p, beats])
        assert np.array_equal(dp.phase_beat[p, beats - epoch.start], phase[p, beats])
    target = beats + 64
    keep = target < len(rst)
    i, q = model.split_beats(result.out_data[target[keep]])
    assert np.array_equal(i, out[beats[keep], :, 0])
    assert np.array_equal(q, out[beats[keep], :, 1])
    assert len(set(result.frequency)) > 20


def test_rotation_at_zero_is_identity():
    rng = np.random.default_rng(3)
    x = rng.integers(-127, 128, 5000)
    y = rng.integers(-127, 128, 5000)
    i1, q1 = tables.fine_rotate(x, y, np.zeros(5000, np.int64))
    assert np.array_equal(i1, x) and np.array_equal(q1, y)
    full = np.arange(-128, 128)
    xs, ys = tables.derotate(full, full[::-1], np.zeros(256, np.int64))
    assert np.array_equal(xs, full) and np.array_equal(ys, full[::-1])


def test_oscillator_turns_back_by_the_angle():
    rng = np.random.default_rng(4)
    i = rng.integers(-128, 128, 4000)
    q = rng.integers(-128, 128, 4000)
    alpha = rng.integers(0, 1 << 22, 4000)
    x, y = tables.derotate(i, q, alpha)
    exact = (i + 1j * q) * np.exp(-2j * np.pi * (alpha >> 12) / 1024)
    assert np.max(np.abs(x - exact.real)) < 1.6 and np.max(np.abs(y - exact.imag)) < 1.6
    assert x.min() >= -256 and x.max() <= 255


def test_all_zero_symbols_give_estimate_zero():
    length = 600
    rst = np.zeros(length, np.int64)
    rst[:3] = 1
    valid = np.ones(length, np.int64)
    valid[300:320] = 0
    result = model.run(rst, valid, np.zeros(length, np.uint64), [])
    dp = result.epochs[0].datapath
    assert np.all(dp.estimate == 0)
    assert np.all(dp.phase_beat == 0)
    assert np.all(dp.sums[:, :, 0] == dp.sums[:, :, 5])


def test_estimate_follows_a_static_phase():
    for offset in (-8, -3, 0, 5, 7):
        rng = np.random.default_rng(10 + offset)
        angle = -2 * np.pi * offset / 64
        beats, _, _ = channel.received_beats(1200, rng, static=(angle, angle), start_phase=0.0)
        rst, valid, data = channel.place(beats)
        result = model.run(rst, valid, data, [write(1, CONTROL, 0x9)])
        dp = result.epochs[0].datapath
        centre = dp.estimate[:, 200:1000]
        assert np.all(centre == offset + 8), (offset, np.unique(centre))


def test_window_sum_is_the_masked_sum_across_a_write():
    rst, valid, data = random_run(12, 1500, [], gap=0.3, linewidth=2e6, esn0_db=12)
    transfers = [write(500, WINDOW, 2), write(503, WINDOW, 7), write(900, WINDOW, 0),
                 write(1100, WINDOW, 8)]
    result = model.run(rst, valid, data, transfers)
    dp = result.epochs[0].datapath
    window = result.writes.window
    start = result.epochs[0].start
    beats = np.flatnonzero(dp.valid)
    assert set(window[beats + start + 20]) == {0, 2, 7, 8}
    for p in range(2):
        for b in beats:
            w = int(window[b + start + 20])
            mask = (np.arange(dp.length) >= b - w) & (np.arange(dp.length) <= b + w) & dp.valid
            assert np.array_equal(dp.sums[p, b], dp.metrics[p][mask].sum(axis=0)), (p, b, w)


def test_loop_settles_on_the_offset():
    for offset in (-5e6, 5e6):
        rst, valid, data = random_run(20, 20000, [], gap=0.05, linewidth=200e3,
                                      offset=offset, esn0_db=14)
        result = model.run(rst, valid, data, [])
        target = channel.frequency_word(offset)
        late = result.frequency[len(rst) // 2:]
        assert np.all(np.abs(late - target) < 0.06 * abs(target)), (offset, late.min(), late.max())


def test_frequency_write_wins_over_the_loop():
    rst, valid, data = random_run(21, 3000, [], gap=0.0, offset=3e6, esn0_db=20)
    probe = model.run(rst, valid, data, [])
    closes = [c for c in probe.epochs[0].datapath.closes if c["update"] is not None]
    close = closes[5]["cycle"]
    t = close + 31 - 2
    result = model.run(rst, valid, data, [write(t, FREQUENCY, 1234)])
    assert result.frequency[close + 31] == 1234
    assert result.frequency[close + 30] == probe.frequency[close + 30]
    later = model.run(rst, valid, data, [write(t - 1, FREQUENCY, 1234)])
    assert later.frequency[close + 30] == 1234
    assert later.frequency[close + 31] != 1234


def test_disabled_block_passes_symbols_through():
    rng = np.random.default_rng(30)
    length = 700
    i = rng.integers(-128, 128, (length, 4))
    q = rng.integers(-128, 128, (length, 4))
    i[:50] = -128
    data = model.join_beats(i, q)
    rst = np.zeros(length, np.int64)
    rst[:2] = 1
    valid = (rng.random(length) < 0.8).astype(np.int64)
    result = model.run(rst, valid, data, [write(2, CONTROL, 0xE), write(4, FREQUENCY, 0x1234)])
    beats = np.flatnonzero(valid & (1 - rst))
    beats = beats[(beats >= 3) & (beats + 64 < length)]
    out_i, out_q = model.split_beats(result.out_data[beats + 64])
    assert np.array_equal(out_i, np.maximum(i[beats], -127))
    assert np.array_equal(out_q, np.maximum(q[beats], -127))
    assert np.all(result.out_user[beats + 64] == 0)


def test_latency_and_invalid_beats():
    rst, valid, data = random_run(31, 2000, [], gap=0.4, esn0_db=14)
    result = model.run(rst, valid, data, [])
    expected = np.zeros(len(rst), np.int64)
    expected[64:] = (valid & (1 - rst))[:-64]
    assert np.array_equal(result.out_valid, expected)
    idle = result.out_valid == 0
    assert np.all(result.out_data[idle] == 0) and np.all(result.out_user[idle] == 0)


def test_reset_restarts_the_block():
    rst, valid, data = random_run(32, 4000, [], gap=0.1, offset=2e6, esn0_db=14)
    cut = 1700
    rst_mid = rst.copy()
    rst_mid[cut:cut + 3] = 1
    transfers = [write(100, LEVEL, 30), write(cut + 3, LOOP_GAIN, 5)]
    whole = model.run(rst_mid, valid, data, transfers)
    fresh = model.run(rst_mid[cut:], valid[cut:], data[cut:],
                      [dict(transfers[1], t=transfers[1]["t"] - cut)])
    assert np.all(whole.out_valid[cut:cut + 3 + 64] == 0)
    assert np.array_equal(whole.out_data[cut:], fresh.out_data)
    assert np.array_equal(whole.out_user[cut:], fresh.out_user)
    assert np.array_equal(whole.frequency[cut + 3:], fresh.frequency[3:])
    assert whole.writes.level[cut + 5] == 32


def test_phase_register_shows_p_from_c_plus_28():
    rst, valid, data = random_run(33, 800, [], gap=0.0, offset=4e6)
    reads = [read(t, PHASE) for t in range(100, 400)]
    result = model.run(rst, valid, data, reads)
    dp = result.epochs[0].datapath
    for tr, (value, _) in zip(reads, result.responses):
        beat = tr["t"] + 1 - 28 - dp.start
        assert value == dp.phase_beat[0, beat] | (dp.phase_beat[1, beat] << 16)
