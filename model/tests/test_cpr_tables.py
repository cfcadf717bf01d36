import itertools
import math

import numpy as np

from cpr import channel, tables
from nyk import header


def test_sine_table():
    assert len(tables.SINE) == 257
    assert tables.SINE[0] == 0 and tables.SINE[256] == 511 and tables.SINE[128] == 361
    for k in range(257):
        exact = 511 * math.sin(math.pi * k / 512)
        assert abs(tables.SINE[k] - exact) <= 0.5, k
    assert np.all(np.diff(tables.SINE) >= 0)


def test_table_cosine_and_sine_follow_the_angle():
    alpha = np.arange(0, 1 << 22, 1 << 12)
    cos, sin = tables.cos_sin(alpha)
    angle = 2 * np.pi * alpha / (1 << 22)
    assert np.max(np.abs(cos - 511 * np.cos(angle))) <= 0.5
    assert np.max(np.abs(sin - 511 * np.sin(angle))) <= 0.5
    low = np.arange(1 << 12)
    assert np.all(tables.cos_sin(low)[0] == 511) and np.all(tables.cos_sin(low)[1] == 0)


def test_rotation_table():
    assert tables.ROT_COS[0] == 256 and tables.ROT_SIN[0] == 0
    for k in range(16):
        assert abs(tables.ROT_COS[k] - 256 * math.cos(math.pi * k / 32)) <= 0.5
        assert abs(tables.ROT_SIN[k] - 256 * math.sin(math.pi * k / 32)) <= 0.5
    for b in range(16):
        angle = 2 * math.pi * (b - 8) / 64
        assert abs(tables.TEST_COS[b] - 256 * math.cos(angle)) <= 0.5
        assert abs(tables.TEST_SIN[b] - 256 * math.sin(angle)) <= 0.5
    assert tables.TEST_SIN[8] == 0 and tables.TEST_COS[8] == 256


def test_header_patterns_fourteen_apart():
    for p in range(2):
        patterns = tables.PATTERNS[p]
        assert len({tuple(row) for row in patterns}) == 8
        distances = [tables.pattern_distance(patterns[a], patterns[b])
                     for a, b in itertools.combinations(range(8), 2)]
        assert min(distances) >= 14, (p, min(distances))


def test_patterns_are_the_alignment_word_halves():
    for tau, fill in ((0, False), (1, True)):
        bits = header.header_bits(0, fill)[:64]
        for p in range(2):
            for i in range(8):
                m = 2 * i + p
                code = int(sum(int(bits[4 * m + j]) << j for j in range(4)))
                assert tables.PATTERNS[p, tau * 4, i] == code


def test_quarter_turn_of_bits_is_multiplication_by_j():
    for code in range(16):
        bits = np.array([(code >> j) & 1 for j in range(4)])
        symbol = channel.map_symbols(np.tile(bits, 4))[0, 0]
        turned = channel.symbol_bits(np.array([symbol * 1j]))[0]
        assert tables.code_turn(code) == int(sum(int(turned[j]) << j for j in range(4)))
        assert tables.code_turn(code, 4) == code


def test_crc_equals_the_codec():
    for payload in range(1 << 16):
        assert tables.crc16(payload) == header.crc16(payload), hex(payload)


def test_control_word_validity_equals_the_codec():
    rng = np.random.default_rng(5)
    words = [header.control_word(c, n, d, r) for c in range(16) for n in (0, 8, 9)
             for d in range(4) for r in (3, 12)]
    words += [int(w) for w in rng.integers(0, 1 << 32, 20000, dtype=np.int64)]
    for word in words:
        fields = header.parse_control_word(word)
        ours = tables.word_fields(word)
        if fields is None:
            assert ours is None, hex(word)
        else:
            assert ours == (fields["current"], fields["next"], fields["countdown"],
                            fields["request"]), hex(word)


def test_quarter_turn_of_symbols():
    i = np.array([5, -127, 0, 100])
    q = np.array([-3, 127, 7, -100])
    for turns in range(4):
        ti, tq = tables.quarter_turn(i, q, turns)
        assert np.array_equal(ti + 1j * tq, (i + 1j * q) * (1j ** turns))
