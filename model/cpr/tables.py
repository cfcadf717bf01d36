import math

import numpy as np

ACC_BITS = 22
ACC_MASK = (1 << ACC_BITS) - 1
SINE_SCALE = 511
SINE_ENTRIES = 257
ROT_SCALE = 256
TEST_PHASES = 16
SYM_MAX = 127

ALIGN_WORD = 0x4333BB8682D831EA
ALIGN_BITS = 64
PATTERN_SYMBOLS = 8


def round_half_away(value):
    magnitude = math.floor(abs(value) + 0.5)
    return int(magnitude if value >= 0 else -magnitude)


# OSCILLATOR
SINE = np.array([round_half_away(SINE_SCALE * math.sin(2 * math.pi * k / 1024))
                 for k in range(SINE_ENTRIES)], dtype=np.int64)


def cos_sin(alpha):
    """Table cosine and sine of 22-bit angles."""
    index = (np.asarray(alpha, dtype=np.int64) & ACC_MASK) >> 12
    quadrant = index >> 8
    k = index & 255
    low = SINE[k]
    high = SINE[256 - k]
    cos = np.choose(quadrant, [high, -low, -high, low])
    sin = np.choose(quadrant, [low, high, -low, -high])
    return cos, sin


def derotate(i, q, alpha):
    """Oscillator output (X, Y), 9-bit, of (I, Q) turned back by alpha."""
    cos, sin = cos_sin(alpha)
    x = (i * cos + q * sin + 256) >> 9
    y = (q * cos - i * sin + 256) >> 9
    return x, y


# ROTATION TABLE
ROT_COS = np.array([round_half_away(ROT_SCALE * math.cos(2 * math.pi * k / 64))
                    for k in range(16)], dtype=np.int64)
ROT_SIN = np.array([round_half_away(ROT_SCALE * math.sin(2 * math.pi * k / 64))
                    for k in range(16)], dtype=np.int64)

# test phase b is 2 pi (b - 8) / 64
TEST_COS = ROT_COS[np.abs(np.arange(TEST_PHASES) - 8)]
TEST_SIN = np.sign(np.arange(TEST_PHASES) - 8) * ROT_SIN[np.abs(np.arange(TEST_PHASES) - 8)]


def quarter_turn(i, q, turns):
    """(I, Q) times j^turns, elementwise."""
    turns = np.asarray(turns) & 3
    out_i = np.choose(turns, [i, -q, -i, q])
    out_q = np.choose(turns, [q, i, -q, -i])
    return out_i, out_q


def saturate(value):
    return np.clip(value, -SYM_MAX, SYM_MAX)


def fine_rotate(x, y, fine):
    """Rotation by 2 pi fine / 64 for fine = 0..15, saturated."""
    c = ROT_COS[fine]
    s = ROT_SIN[fine]
    i1 = saturate((x * c - y * s + 128) >> 8)
    q1 = saturate((x * s + y * c + 128) >> 8)
    return i1, q1


# HEADER PATTERNS
def code_turn(code, turns=1):
    """Bits (sI, aI, sQ, aQ) of a grid point after quarter turns."""
    for _ in range(turns % 4):
        s_i, a_i, s_q, a_q = code & 1, (code >> 1) & 1, (code >> 2) & 1, (code >> 3) & 1
        code = (1 - s_q) | (a_q << 1) | (s_i << 2) | (a_i << 3)
    return code


def header_patterns():
    """Codes [polarization][tau * 4 + r][symbol] of the eight patterns of each polarization."""
    patterns = np.zeros((2, 8, PATTERN_SYMBOLS), dtype=np.int64)
    for tau in range(2):
        word = ALIGN_WORD ^ ((1 << ALIGN_BITS) - 1) if tau else ALIGN_WORD
        for p in range(2):
            for i in range(PATTERN_SYMBOLS):
                m = 2 * i + p
                code = (word >> (4 * m)) & 0xF
                for r in range(4):
                    patterns[p, tau * 4 + r, i] = code_turn(code, r)
    return patterns


PATTERNS = header_patterns()
POPCOUNT = np.array([bin(v).count("1") for v in range(16)], dtype=np.int64)


def pattern_distance(a, b):
    return int(POPCOUNT[np.asarray(a) ^ np.asarray(b)].sum())


# CONTROL WORD
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
CRC_XOROUT = 0x5A5A
RATE_MAX = 8


def crc16(payload):
    register = CRC_INIT
    for j in range(16):
        feedback = ((payload >> j) & 1) ^ (register >> 15)
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= CRC_POLY
    return register ^ CRC_XOROUT


def word_fields(word):
    """(current, next, countdown, request) of a valid control word, None otherwise."""
    payload = word & 0xFFFF
    if word >> 16 != crc16(payload):
        return None
    current, next_rate = payload & 0xF, (payload >> 4) & 0xF
    countdown, request = (payload >> 8) & 3, (payload >> 10) & 0xF
    if max(current, next_rate, request) > RATE_MAX:
        return None
    return current, next_rate, countdown, request


def frame_beats(rate):
    return 456 + 16 * rate
