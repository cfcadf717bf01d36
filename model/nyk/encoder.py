import numpy as np

from .code import CORE_COLS, CORE_ROWS, INFO_COLS
from .header import header_bits
from .shape import scrambler_mask, to_line

FILL_WIDTH = 23
FILL_TAPS = (23, 18)
FILL_SEED = (1 << FILL_WIDTH) - 1


class FillSequence:
    """Information bits of fill frames, from the LFSR x^23 + x^18 + 1.

    One object follows one transmitter from reset. The state runs on from one
    fill frame to the next and is left alone by data frames.
    """

    def __init__(self, state=FILL_SEED):
        self.state = state

    def bits(self, n):
        # Stream x with the state as its first 23 bits, oldest (t[22]) first,
        # and x[k] = x[k-23] ^ x[k-18] after them.
        far, near = FILL_TAPS
        stream = np.zeros(FILL_WIDTH + n, dtype=np.uint8)
        stream[:FILL_WIDTH] = [(self.state >> (FILL_WIDTH - 1 - j)) & 1
                               for j in range(FILL_WIDTH)]
        step = far - near
        for k in range(FILL_WIDTH, FILL_WIDTH + n, step):
            stop = min(k + step, FILL_WIDTH + n)
            stream[k:stop] = stream[k - far:stop - far] ^ stream[k - near:stop - near]
        tail = stream[-FILL_WIDTH:]
        self.state = sum(int(b) << (FILL_WIDTH - 1 - j) for j, b in enumerate(tail))
        return stream[FILL_WIDTH:].copy()

    def payload(self, lift):
        """Information bits of the next fill frame."""
        return self.bits(INFO_COLS * lift)


def _rotate(block, shift, lift):
    """Lane i of the result is bit (i + shift) mod Z of the block."""
    return block[..., (np.arange(lift) + shift) % lift]


def _unrotate(block, shift, lift):
    """Inverse of _rotate: lane (i + shift) mod Z of the result is lane i of the block."""
    return block[..., (np.arange(lift) - shift) % lift]


def encode(ct, info_bits, e):
    """Codeword of (28+e)Z bits (info, core parity, extension parity), unscrambled.

    info_bits may be one word of 24Z bits or a batch with the word on the last axis.
    """
    z = ct.lift
    info = np.asarray(info_bits, dtype=np.uint8)
    if info.shape[-1] != INFO_COLS * z:
        raise ValueError(f"need {INFO_COLS * z} information bits")
    n_columns = ct.n_columns(e)
    word = np.zeros(info.shape[:-1] + (n_columns, z), dtype=np.uint8)
    word[..., :INFO_COLS, :] = info.reshape(info.shape[:-1] + (INFO_COLS, z)) & 1

    # Core rows: sum the information part of each row
    partial = np.zeros(info.shape[:-1] + (CORE_ROWS, z), dtype=np.uint8)
    for r in range(CORE_ROWS):
        for c, s in ct.edges(r):
            if c < INFO_COLS:
                partial[..., r, :] ^= _rotate(word[..., c, :], s, z)

    # First parity column from the sum of the core rows, where the staircase
    # cancels and the two equal outer shifts of column 24 cancel
    first = INFO_COLS
    rows_24 = [r for r in range(CORE_ROWS) if ct.shift[r][first] >= 0]
    middle = [r for r in rows_24 if r not in (0, CORE_ROWS - 1)][0]
    total = np.bitwise_xor.reduce(partial, axis=-2)
    word[..., first, :] = _unrotate(total, ct.shift[middle][first], z)

    # Staircase by back substitution
    for r in range(CORE_ROWS - 1):
        target = first + 1 + r
        acc = partial[..., r, :].copy()
        for c, s in ct.edges(r):
            if INFO_COLS <= c < CORE_COLS and c != target:
                acc ^= _rotate(word[..., c, :], s, z)
        word[..., target, :] = _unrotate(acc, ct.shift[r][target], z)

    # Extension parity, one row each
    for j in range(e):
        r = CORE_ROWS + j
        acc = np.zeros(info.shape[:-1] + (z,), dtype=np.uint8)
        for c, s in ct.edges(r):
            if c != CORE_COLS + j:
                acc ^= _rotate(word[..., c, :], s, z)
        word[..., CORE_COLS + j, :] = _unrotate(acc, ct.shift[r][CORE_COLS + j], z)

    return word.reshape(info.shape[:-1] + (n_columns * z,))


def frame_bits(ct, info_bits_or_none, e, cw, fill_source=None, shaped=False):
    """Line bits of one frame: header, then the scrambled codeword.

    A fill frame (no information bits) takes its payload from fill_source, or
    is the first fill frame after reset when none is given. A shaped data
    frame sends its codeword in the shaped line order. Fill frames are never
    shaped.
    """
    fill = info_bits_or_none is None
    if fill:
        source = FillSequence() if fill_source is None else fill_source
        info = source.payload(ct.lift)
    else:
        info = np.asarray(info_bits_or_none, dtype=np.uint8)
    shaped = shaped and not fill
    code = to_line(encode(ct, info, e), ct.lift, e, shaped)
    code = code ^ scrambler_mask(ct.lift, e, shaped)
    return np.concatenate([header_bits(cw, fill), code])
