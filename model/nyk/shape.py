"""Shaped line order of data frames, its scrambling mask, prior and register timing."""
import numpy as np

from .header import scrambler_bits

# LAYOUT
LANES = 16
AMPLITUDE_COLUMNS = 14
SHAPED_COLUMNS = 28
LLR_MAX = 15
PRIOR_BITS = 5
OFFSET_BITS = 16

# REGISTER TIMING
# The encoder decides a frame this many cycles before its first beat.
DECISION_LEAD = 4
# A write that takes effect this many cycles before a header's test beat or
# earlier applies to that frame.
TEST_LEAD = 16


def shaped_beats(lift):
    """Payload beats that carry the amplitude and sign streams."""
    return SHAPED_COLUMNS * lift // LANES


def line_order(lift, e):
    """Codeword index carried by each payload position of a shaped data frame.

    Lane 2i+1 of payload beat j carries bit 8j+i of the amplitude stream
    (columns 0..13) and lane 2i bit 8j+i of the sign stream (columns
    14..27). The extension columns follow in the standard order.
    """
    order = np.arange((SHAPED_COLUMNS + e) * lift)
    beats = shaped_beats(lift)
    stream = 8 * np.arange(beats)[:, None] + np.arange(8)[None, :]
    head = np.empty((beats, LANES), dtype=order.dtype)
    head[:, 1::2] = stream
    head[:, 0::2] = AMPLITUDE_COLUMNS * lift + stream
    order[:beats * LANES] = head.reshape(-1)
    return order


def amplitude_lanes(lift, e):
    """Payload positions on the amplitude lanes of the first 28Z/16 beats."""
    mask = np.zeros((SHAPED_COLUMNS + e) * lift, dtype=bool)
    head = shaped_beats(lift) * LANES
    mask[1:head:2] = True
    return mask


def scrambler_mask(lift, e, shaped):
    """Scrambler bits applied to each payload position."""
    p = scrambler_bits((SHAPED_COLUMNS + e) * lift)
    if shaped:
        p[amplitude_lanes(lift, e)] = 0
    return p


def to_line(codeword, lift, e, shaped):
    """Payload bits, before scrambling, in line order."""
    codeword = np.asarray(codeword)
    if not shaped:
        return codeword.copy()
    return codeword[..., line_order(lift, e)]


def from_line(payload, lift, e, shaped):
    """Inverse of to_line: codeword order from line order."""
    payload = np.asarray(payload)
    if not shaped:
        return payload.copy()
    out = np.empty_like(payload)
    out[..., line_order(lift, e)] = payload
    return out


def prior_value(field):
    """SHAPE.PRIOR as a signed value, with -16 read as -15."""
    field = int(field) & ((1 << PRIOR_BITS) - 1)
    value = field - (1 << PRIOR_BITS) if field >> (PRIOR_BITS - 1) else field
    return max(value, -LLR_MAX)


def receive_llrs(payload_llr, lift, e, shaped, prior=0):
    """Decoder and channel LLRs in codeword order from the payload LLRs of a frame.

    The channel LLRs are descrambled and read -16 as -15. The decoder LLRs
    add the prior to the amplitude lanes of a shaped frame and saturate.
    The estimator and the count of corrected bits see the channel LLRs.
    """
    values = np.maximum(np.asarray(payload_llr, dtype=np.int64), -LLR_MAX)
    values = np.where(scrambler_mask(lift, e, shaped) == 1, -values, values)
    decoder_input = values.copy()
    if shaped:
        amplitude = amplitude_lanes(lift, e)
        decoder_input[amplitude] = np.clip(values[amplitude] + prior_value(prior),
                                           -LLR_MAX, LLR_MAX)
    return (from_line(decoder_input, lift, e, shaped), from_line(values, lift, e, shaped))


def ideal_prior(weight, length, gain=1.75):
    """round(gain ln((1 - p)/p)) for p = weight/length, the prior of the reference demapper."""
    p = weight / length
    return int(np.floor(gain * np.log((1 - p) / p) + 0.5))


def energy_offset(weight, length):
    """SHAPE_OFFSET.OFFSET for a composition: round(256 * 10 log10(5 / (1 + 8p)))."""
    p = weight / length
    return int(np.floor(256 * 10 * np.log10(5 / (1 + 8 * p)) + 0.5))


def saturate16(value):
    return max(-(1 << 15), min((1 << 15) - 1, int(value)))


def composition(rng, blocks, length, weight):
    """Blocks of length bits with exactly weight ones each, in random positions."""
    keys = rng.random((blocks, length))
    ranks = np.argsort(np.argsort(keys, axis=1), axis=1)
    return (ranks < weight).astype(np.uint8).reshape(-1)


class Setting:
    """SHAPE and SHAPE_OFFSET over time, from the effect cycles of the writes.

    A register holds a written value from the cycle after the write's effect
    cycle on.
    """

    def __init__(self, shape=0, offset=0):
        self.shape = [(-10 ** 9, shape)]
        self.offset = [(-10 ** 9, offset)]

    def write(self, effect, address_is_offset, value):
        (self.offset if address_is_offset else self.shape).append((effect, value))

    @staticmethod
    def _at(history, cycle):
        value = history[0][1]
        for effect, new in history:
            if effect < cycle:
                value = new
        return value

    def shaped_at(self, cycle):
        return bool(self._at(self.shape, cycle) & 1)

    def transmit(self, frame_start):
        """SHAPED of a frame sent from frame_start, sampled at its decision."""
        return self.shaped_at(frame_start - DECISION_LEAD)

    def receive(self, test_cycle):
        """Every (SHAPED, PRIOR) that a frame whose header is tested in test_cycle can take.

        A write in the TEST_LEAD cycles before the test may reach this frame
        or the next.
        """
        firm = [(effect, value) for effect, value in self.shape if effect <= test_cycle - TEST_LEAD]
        options = {self._split(firm[-1][1])}
        for effect, value in self.shape:
            if test_cycle - TEST_LEAD < effect <= test_cycle:
                options.add(self._split(value))
        return sorted(options)

    @staticmethod
    def _split(value):
        return (bool(value & 1), (value >> 8) & ((1 << PRIOR_BITS) - 1))

    def estimate_offset(self, cycle):
        """Offset subtracted from an estimate formed in cycle, None while not shaped."""
        if not self.shaped_at(cycle):
            return None
        value = self._at(self.offset, cycle) & 0xFFFF
        return value - 0x10000 if value & 0x8000 else value
