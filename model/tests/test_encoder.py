import numpy as np

from nyk import encoder, header
from nyk.code import CodeTable


def test_codewords_at_every_rate_and_lift():
    rng = np.random.default_rng(1)
    for lift in (32, 64, 128, 256):
        table = CodeTable(lift)
        for e in range(9):
            info = rng.integers(0, 2, (4, 24 * lift), dtype=np.uint8)
            word = encoder.encode(table, info, e)
            assert word.shape == (4, (28 + e) * lift)
            assert (word[:, :24 * lift] == info).all()
            assert not table.syndrome(word, e).any(), (lift, e)
            if lift == 32:
                dense = table.H(e).astype(np.int64) @ word.T.astype(np.int64)
                assert not (dense % 2).any(), e


def test_rates_nest():
    table = CodeTable(64)
    rng = np.random.default_rng(2)
    info = rng.integers(0, 2, 24 * 64, dtype=np.uint8)
    full = encoder.encode(table, info, 8)
    for e in range(8):
        assert (encoder.encode(table, info, e) == full[:(28 + e) * 64]).all()


def test_frame_layout():
    rng = np.random.default_rng(3)
    for lift in (256, 32):
        table = CodeTable(lift)
        for e in (0, 8):
            cw = header.control_word(e, e, 0, 3)
            info = rng.integers(0, 2, 24 * lift, dtype=np.uint8)
            bits = encoder.frame_bits(table, info, e, cw)
            n = (28 + e) * lift
            assert bits.shape == (128 + n,)
            align = sum(int(b) << j for j, b in enumerate(bits[:64]))
            assert align == header.ALIGN_WORD
            for start in (64, 96):
                assert sum(int(b) << j for j, b in enumerate(bits[start:start + 32])) == cw
            code = bits[128:] ^ header.scrambler_bits(n)
            assert (code[:24 * lift] == info).all()
            assert not table.syndrome(code, e).any()

            fill = encoder.frame_bits(table, None, e, cw)
            align = sum(int(b) << j for j, b in enumerate(fill[:64]))
            assert align == header.ALIGN_WORD ^ ((1 << 64) - 1)
            code = fill[128:] ^ header.scrambler_bits(n)
            assert (code[:24 * lift] == serial_fill(0x7FFFFF, 24 * lift)[0]).all()
            assert not table.syndrome(code, e).any()


def serial_fill(state, n):
    """Bit-serial LFSR x^23 + x^18 + 1 as the fill sequence states it."""
    out = np.zeros(n, dtype=np.uint8)
    for k in range(n):
        q = ((state >> 22) ^ (state >> 17)) & 1
        out[k] = q
        state = ((state << 1) | q) & 0x7FFFFF
    return out, state


def test_fill_first_beat():
    first = encoder.FillSequence().payload(256)[:64]
    assert sum(int(b) << j for j, b in enumerate(first)) == 0x07C03FF0007C0000


def test_fill_runs_on_across_fill_frames():
    lift = 32
    table = CodeTable(lift)
    cw = header.control_word(8, 8, 0, 8)
    n = 24 * lift
    expected, _ = serial_fill(0x7FFFFF, 3 * n)
    source = encoder.FillSequence()
    rng = np.random.default_rng(4)
    payloads = []
    for kind in ("fill", "data", "fill", "data", "data", "fill"):
        info = None if kind == "fill" else rng.integers(0, 2, n, dtype=np.uint8)
        bits = encoder.frame_bits(table, info, 8, cw, fill_source=source)
        if kind == "fill":
            code = bits[128:] ^ header.scrambler_bits(len(bits) - 128)
            payloads.append(code[:n])
    assert (np.concatenate(payloads) == expected).all()
    # Consecutive fill payloads differ
    assert not (payloads[0] == payloads[1]).all()
