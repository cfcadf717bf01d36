import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nyk import code, decoder, encoder, estimator, header, receiver, shape  # noqa: E402

HEADER_BITS = 128
LIFTS = (32, 256)


def shaped_info(rng, lift, weight):
    """Columns 0..13 in blocks of Z/2 bits with weight ones each, columns 14..23 uniform."""
    length = lift // 2
    amplitude = shape.composition(rng, 14 * lift // length, length, weight)
    sign = rng.integers(0, 2, 10 * lift, dtype=np.uint8)
    return np.concatenate([amplitude, sign])


def unshape(bits, lift, e):
    """Codeword of a shaped frame's line bits."""
    payload = bits[HEADER_BITS:] ^ shape.scrambler_mask(lift, e, True)
    return shape.from_line(payload, lift, e, True)


def rate_words(rates):
    words = []
    for k, current in enumerate(rates):
        following = next((j for j in range(k + 1, len(rates)) if rates[j] != current), None)
        if following is not None and following - k <= 4:
            words.append(header.control_word(current, rates[following], following - k - 1, 8))
        else:
            words.append(header.control_word(current, current, 0, 8))
    return words


# TRANSMIT ORDER
def test_codewords_after_unshaping_at_every_rate():
    rng = np.random.default_rng(11)
    for lift in LIFTS:
        table = code.CodeTable(lift)
        for e in range(9):
            for _ in range(3):
                info = shaped_info(rng, lift, lift * 37 // 256)
                cw = header.control_word(e, e, 0, 8)
                bits = encoder.frame_bits(table, info, e, cw, shaped=True)
                assert bits.size == 16 * receiver.frame_beats(e, lift)
                plain = encoder.frame_bits(table, info, e, cw)
                np.testing.assert_array_equal(bits[:HEADER_BITS], plain[:HEADER_BITS])
                word = unshape(bits, lift, e)
                assert not table.syndrome(word, e).any(), (lift, e)
                np.testing.assert_array_equal(word[:24 * lift], info)
                np.testing.assert_array_equal(word, encoder.encode(table, info, e))
                # The shaped order really differs from the standard one
                assert (bits != plain).any()


def test_lane_assignment():
    rng = np.random.default_rng(12)
    for lift in LIFTS:
        table = code.CodeTable(lift)
        e = 3
        info = shaped_info(rng, lift, lift // 4)
        word = encoder.encode(table, info, e)
        bits = encoder.frame_bits(table, info, e, header.control_word(e, e, 0, 8), shaped=True)
        payload = bits[HEADER_BITS:]
        p = header.scrambler_bits(payload.size)
        beats = 28 * lift // 16
        for j in (0, 1, beats // 2, beats - 1):
            for i in range(8):
                # amplitude lane carries information bit 8j + i unscrambled
                assert payload[16 * j + 2 * i + 1] == info[8 * j + i]
                # sign lane carries column 14 on, scrambled with n = 16j + lane
                n = 16 * j + 2 * i
                assert payload[n] == word[14 * lift + 8 * j + i] ^ p[n]
        # extension columns in the standard order on all lanes
        tail = np.arange(28 * lift, (28 + e) * lift)
        np.testing.assert_array_equal(payload[tail], word[tail] ^ p[tail])
        # each stream completes a column every Z/8 beats
        for column in range(14):
            last = (column + 1) * lift // 8 - 1
            assert payload[16 * last + 15] == info[column * lift + lift - 1]


def test_layout_does_not_depend_on_rate():
    rng = np.random.default_rng(13)
    for lift in LIFTS:
        table = code.CodeTable(lift)
        info = shaped_info(rng, lift, lift * 46 // 256)
        head = 16 * 28 * lift // 16
        first = None
        for e in range(9):
            bits = encoder.frame_bits(table, info, e, header.control_word(e, e, 0, 8), shaped=True)
            payload = bits[HEADER_BITS:HEADER_BITS + head]
            if first is None:
                first = payload
            np.testing.assert_array_equal(payload, first)
            amplitude = payload[1::2]
            np.testing.assert_array_equal(amplitude, info[:14 * lift])


def test_fill_frames_keep_the_standard_order():
    for lift in LIFTS:
        table = code.CodeTable(lift)
        cw = header.control_word(8, 8, 0, 8)
        shaped = encoder.frame_bits(table, None, 8, cw, encoder.FillSequence(), shaped=True)
        plain = encoder.frame_bits(table, None, 8, cw, encoder.FillSequence())
        np.testing.assert_array_equal(shaped, plain)


def test_composition_blocks():
    rng = np.random.default_rng(14)
    bits = shape.composition(rng, 28, 128, 37)
    assert (bits.reshape(28, 128).sum(axis=1) == 37).all()


def test_offset_and_prior_values():
    assert shape.energy_offset(37, 128) == round(256 * 10 * np.log10(5 / (1 + 8 * 37 / 128)))
    assert abs(shape.energy_offset(37, 128) / 256 - 1.79) < 0.01
    assert shape.ideal_prior(37, 128) == 2
    assert shape.prior_value(0x10) == -15
    assert shape.prior_value(0x0F) == 15
    assert shape.prior_value(0x1E) == -2


# RECEIVE ORDER
class ShapedLine:
    """Back-to-back frames, data frames shaped, as clean LLRs of random magnitude."""

    def __init__(self, lift, rates, fills, weight, seed=1, start=3):
        rng = np.random.default_rng(seed)
        table = code.CodeTable(lift)
        self.lift = lift
        self.rates, self.fills = list(rates), list(fills)
        self.starts, self.infos, self.codewords = [], [], []
        fill_source = encoder.FillSequence()
        pieces = [rng.integers(0, 2, 16 * start).astype(np.uint8)]
        position = 16 * start
        for e, fill, word in zip(rates, fills, rate_words(rates)):
            info = None if fill else shaped_info(rng, lift, weight)
            bits = encoder.frame_bits(table, info, e, word, fill_source, shaped=True)
            self.starts.append(position)
            self.infos.append(info)
            self.codewords.append(encoder.encode(table, info, e) if info is not None else None)
            pieces.append(bits)
            position += bits.size
        pieces.append(bits[:HEADER_BITS])
        pieces.append(rng.integers(0, 2, 16 * 16).astype(np.uint8))
        bits = np.concatenate(pieces)
        magnitude = rng.integers(1, 16, bits.size)
        magnitude[rng.random(bits.size) < 0.02] = 0
        for start in self.starts:
            magnitude[start:start + HEADER_BITS] = np.maximum(magnitude[start:start + HEADER_BITS], 1)
        self.llr = np.where(bits == 0, magnitude, -magnitude).astype(np.int64)
        self.llr[(bits == 1) & (rng.random(bits.size) < 0.05)] = -16
        beats = self.llr.size // 16
        self.trace = [(100 + k, self.llr[16 * k:16 * k + 16].tolist()) for k in range(beats)]

    def test_cycle(self, k):
        return 100 + self.starts[k] // 16 + 8


def test_receiver_sorts_columns_back_with_the_prior():
    for lift in LIFTS:
        rates = [8, 8, 8, 8, 5, 5, 5, 5, 0, 0, 3]
        fills = [False, True, False, False, True, False, False, False, False, True, False]
        line = ShapedLine(lift, rates, fills, lift * 37 // 256, seed=lift)
        for prior in (0, 2, 0x1D, 0x10):
            setting = shape.Setting(shape=1 | prior << 8)
            result = receiver.frames(line.trace, lift, guard=False, setting=setting)
            closed = {f.start: f for f in result.closed()}
            checked = 0
            for k, start in enumerate(line.starts):
                frame = closed.get(start)
                if frame is None:
                    continue
                e = rates[k]
                assert frame.rate == e and frame.fill == fills[k]
                assert frame.shaped == (not fills[k])
                payload = line.llr[start + HEADER_BITS:start + receiver.frame_bits(e, lift)]
                payload = np.maximum(payload, -15)
                if fills[k]:
                    expected = np.where(header.scrambler_bits(payload.size) == 1, -payload, payload)
                    np.testing.assert_array_equal(frame.columns.reshape(-1), expected)
                    np.testing.assert_array_equal(frame.channel.reshape(-1), expected)
                    continue
                mask = shape.scrambler_mask(lift, e, True)
                plain = np.where(mask == 1, -payload, payload)
                amplitude = shape.amplitude_lanes(lift, e)
                with_prior = plain.copy()
                with_prior[amplitude] = np.clip(plain[amplitude] + shape.prior_value(prior), -15, 15)
                order = shape.line_order(lift, e)
                np.testing.assert_array_equal(frame.channel.reshape(-1)[order], plain)
                np.testing.assert_array_equal(frame.columns.reshape(-1)[order], with_prior)
                # clean channel: every nonzero LLR has the sign of the codeword bit
                hard = (frame.channel.reshape(-1) < 0).astype(np.uint8)
                nonzero = frame.channel.reshape(-1) != 0
                np.testing.assert_array_equal(hard[nonzero], line.codewords[k][nonzero])
                # the prior reaches columns 0..13 and nothing else
                delta = frame.columns - frame.channel
                assert not delta[14:].any()
                checked += 1
            assert checked >= 6, checked


def test_prediction_decodes_shaped_frames():
    lift = 32
    rates = [8] * 4 + [2] * 5 + [6] * 4
    fills = [False] * 13
    fills[6] = True
    line = ShapedLine(lift, rates, fills, 5, seed=5)
    setting = shape.Setting(shape=1 | 2 << 8)
    predicted = receiver.predict(line.trace, lift, guard=False, setting=setting)
    by_stamp = {}
    for k, start in enumerate(line.starts):
        stamp = 100 + (start + receiver.frame_bits(rates[k], lift) - 1) // 16
        by_stamp[stamp] = k
    seen = 0
    for item in predicted:
        k = by_stamp[item["stamp"]]
        assert item["fill"] == fills[k]
        if fills[k]:
            assert not item["shaped"]
            continue
        assert item["shaped"] and item["prior"] == 2
        assert not item["uncorrectable"]
        np.testing.assert_array_equal(item["info_bits"], line.infos[k])
        seen += 1
    assert seen >= 8
    # Read in the standard order the same line fails
    plain = receiver.predict(line.trace, lift, guard=False)
    assert sum(1 for p in plain if not p["fill"] and p["uncorrectable"]) >= 8


def test_corrected_bits_do_not_see_the_prior():
    lift = 32
    table = code.CodeTable(lift)
    rng = np.random.default_rng(21)
    info = shaped_info(rng, lift, 4)
    e = 8
    word = encoder.encode(table, info, e)
    channel = np.where(word == 0, 6, -6).astype(np.int64)
    # zero LLRs on amplitude bits whose value is 0: the prior alone decides them
    zeros = np.nonzero(word[:14 * lift] == 0)[0][:20]
    channel[zeros] = 0
    with_prior = channel.copy()
    with_prior[:14 * lift] = np.clip(with_prior[:14 * lift] + 3, -15, 15)
    own = decoder.decode_fixed(table, with_prior, e)
    shaped = decoder.decode_fixed(table, with_prior, e, reference=channel)
    assert not shaped.uncorrectable
    # a zero LLR is a hard 1, so the 20 bits count as corrected only against the LLR without prior
    assert shaped.corrected == own.corrected + 20
    assert own.corrected == 0


# SELECTION PER FRAME
def test_receive_setting_at_the_header_test():
    test = 5000
    for effect, options in ((test - 17, [(True, 2)]), (test - 16, [(True, 2)]),
                            (test - 15, [(False, 0), (True, 2)]), (test, [(False, 0), (True, 2)]),
                            (test + 1, [(False, 0)])):
        setting = shape.Setting()
        setting.write(effect, False, 1 | 2 << 8)
        assert setting.receive(test) == options, (effect, setting.receive(test))


def test_receiver_takes_the_setting_of_each_header():
    lift = 32
    rates = [8] * 10
    fills = [False] * 10
    line = ShapedLine(lift, rates, fills, 5, seed=7)
    switch = line.test_cycle(6) - 16
    setting = shape.Setting()
    setting.write(switch, False, 1)
    result = receiver.frames(line.trace, lift, guard=False, setting=setting)
    by_start = {f.start: f for f in result.closed()}
    for k in range(2, 9):
        frame = by_start[line.starts[k]]
        assert frame.options == ([(True, 0)] if k >= 6 else [(False, 0)]), (k, frame.options)
    late = shape.Setting()
    late.write(switch + 1, False, 1)
    result = receiver.frames(line.trace, lift, guard=False, setting=late)
    frame = {f.start: f for f in result.closed()}[line.starts[6]]
    assert frame.options == [(False, 0), (True, 0)]
    predicted = receiver.predict(line.trace, lift, guard=False, setting=late)
    open_frames = [p for p in predicted if p["alternatives"]]
    assert len(open_frames) == 1
    assert open_frames[0]["uncorrectable"] and not open_frames[0]["alternatives"][0]["uncorrectable"]


def test_transmit_setting_at_the_frame_decision():
    start = 9000
    setting = shape.Setting()
    setting.write(start - 5, False, 1)
    assert setting.transmit(start)
    setting = shape.Setting()
    setting.write(start - 4, False, 1)
    assert not setting.transmit(start)
    assert setting.transmit(start + 456)


# ESTIMATOR OFFSET
def test_estimator_offset_while_shaped():
    rng = np.random.default_rng(31)
    counts = []
    for _ in range(12):
        sign = np.bincount(np.minimum(rng.poisson(11, 4000), 15), minlength=16)
        amplitude = np.bincount(np.minimum(rng.poisson(5, 4000), 15), minlength=16)
        counts.append([sign.tolist(), amplitude.tolist()])
    plain = estimator.Estimator(256)
    shaped = estimator.Estimator(256)
    offset = shape.energy_offset(37, 128)
    for window in counts:
        x = plain.frame(window)
        y = shaped.frame(window, offset)
        assert y == x - offset
        assert shaped.track == plain.track and shaped.track_count == plain.track_count
    low = estimator.Estimator(256)
    assert low.frame(counts[0], 0x7FFF) == max(-32768, plain_first(counts[0]) - 0x7FFF)
    high = estimator.Estimator(256)
    assert high.frame(counts[0], -0x8000) == min(32767, plain_first(counts[0]) + 0x8000)


def plain_first(window):
    return estimator.Estimator(256).frame(window)


def test_setting_offset_follows_shaped():
    setting = shape.Setting(offset=0xFE00)
    assert setting.estimate_offset(100) is None
    setting.write(200, False, 1)
    assert setting.estimate_offset(200) is None
    assert setting.estimate_offset(201) == -512
    setting.write(300, True, 0x01CA)
    assert setting.estimate_offset(301) == 0x01CA
