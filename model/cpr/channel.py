import numpy as np

from nyk import header
from .tables import frame_beats

SYMBOL_RATE = 1.2e9      # per polarization
SYMBOL_ENERGY = 10.0     # grid {-3, -1, 1, 3} in each dimension
LINE_BITS = 16
SLOT_BITS = 4


# FRAMES
def frame_words(rates):
    """Control words of consecutive frames at the given rates, each change announced 3, 2, 1, 0."""
    words = []
    for k, rate in enumerate(rates):
        upcoming = [r for r in rates[k + 1:k + 5] if r != rate]
        if upcoming:
            change = next(j for j, r in enumerate(rates[k + 1:k + 5], 1) if r != rate)
            countdown = min(3, change - 1)
            words.append(header.control_word(rate, rates[k + change], countdown, rate))
        else:
            words.append(header.control_word(rate, rate, 0, rate))
    return words


def line_bits(beats, rates, rng, start_slot=0, fill=None, words=None, headerless=False):
    """Line bits of a framed stream and the frame starts (beat, slot, rate).

    The stream starts with frame 0 in slot start_slot of beat 0; rates repeat the last
    entry when the stream is longer.
    """
    total = beats * LINE_BITS
    bits = rng.integers(0, 2, total + 2 * LINE_BITS, dtype=np.int8)
    starts = []
    position = start_slot * SLOT_BITS
    k = 0
    rates = list(rates)
    while position < total:
        rate = rates[min(k, len(rates) - 1)]
        rates_ahead = [rates[min(j, len(rates) - 1)] for j in range(k, k + 6)]
        word = words[k] if words is not None and k < len(words) else frame_words(rates_ahead)[0]
        is_fill = bool(fill[k % len(fill)]) if fill is not None else False
        if not headerless:
            head = header.header_bits(word, is_fill)
            end = min(position + len(head), total)
            bits[position:end] = head[:end - position]
        starts.append((position // LINE_BITS, (position % LINE_BITS) // SLOT_BITS, rate))
        position += frame_beats(rate) * LINE_BITS
        k += 1
    return bits[:total], starts


def map_symbols(bits):
    """Line bits to grid symbols, (beats, 4) complex, slot m from bits 4m..4m+3."""
    b = np.asarray(bits, dtype=np.int64).reshape(-1, 4, 4)
    i = (1 - 2 * b[..., 0]) * (1 + 2 * b[..., 1])
    q = (1 - 2 * b[..., 2]) * (1 + 2 * b[..., 3])
    return i + 1j * q


def symbol_bits(symbols):
    """Hard decisions (sI, aI, sQ, aQ) of grid-scaled symbols, (..., 4)."""
    i, q = np.real(symbols), np.imag(symbols)
    return np.stack([i < 0, np.abs(i) > 2, q < 0, np.abs(q) > 2], axis=-1).astype(np.int8)


# IMPAIRMENTS
def polarizations(symbols):
    """(beats, 4) slots to two symbol-rate sequences X and Y."""
    x = symbols[:, [0, 2]].reshape(-1)
    y = symbols[:, [1, 3]].reshape(-1)
    return x, y


def slots(x, y):
    beats = len(x) // 2
    out = np.empty((beats, 4), dtype=complex)
    out[:, 0], out[:, 2] = x[0::2], x[1::2]
    out[:, 1], out[:, 3] = y[0::2], y[1::2]
    return out


def carrier_phase(count, rng, linewidth=0.0, offset=0.0, frequency_steps=(), start_phase=0.0):
    """Common carrier phase in radians per symbol time.

    linewidth and offset in Hz; frequency_steps as (symbol, new offset in Hz).
    """
    phase = np.full(count, float(start_phase))
    if linewidth > 0:
        sigma = np.sqrt(2 * np.pi * linewidth / SYMBOL_RATE)
        phase += np.cumsum(rng.standard_normal(count) * sigma)
    frequency = np.full(count, float(offset))
    for symbol, value in frequency_steps:
        frequency[symbol:] = value
    phase += np.cumsum(2 * np.pi * frequency / SYMBOL_RATE) - 2 * np.pi * frequency[0] / SYMBOL_RATE
    return phase


def apply_channel(symbols, rng, linewidth=0.0, offset=0.0, frequency_steps=(), static=(0.0, 0.0),
                  phase_steps=(), esn0_db=None, start_phase=None):
    """Received symbols in grid units, (beats, 4) complex.

    static: phase of X and Y in radians; phase_steps: (polarization, symbol, radians) added
    from that symbol on; esn0_db None for no noise.
    """
    x, y = polarizations(symbols)
    count = len(x)
    if start_phase is None:
        start_phase = rng.uniform(-np.pi, np.pi)
    common = carrier_phase(count, rng, linewidth, offset, frequency_steps, start_phase)
    extra = [np.full(count, float(static[0])), np.full(count, float(static[1]))]
    for pol, symbol, radians in phase_steps:
        extra[pol][symbol:] += radians
    x = x * np.exp(1j * (common + extra[0]))
    y = y * np.exp(1j * (common + extra[1]))
    if esn0_db is not None:
        sigma = np.sqrt(SYMBOL_ENERGY / 10 ** (esn0_db / 10) / 2)
        x = x + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        y = y + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return slots(x, y)


def quantize(received, level=32, level_error=0.0):
    """8-bit I and Q at A = level (1 + level_error) per grid unit."""
    scale = level * (1 + level_error)
    i = np.clip(np.round(np.real(received) * scale), -128, 127).astype(np.int64)
    q = np.clip(np.round(np.imag(received) * scale), -128, 127).astype(np.int64)
    return i, q


def frequency_word(offset):
    """The oscillator word for a frequency offset in Hz, rounded."""
    return int(round(offset / SYMBOL_RATE * (1 << 22)))


# CYCLES
def place(beat_data, rng=None, lead=4, gap=0.0, tail=80):
    """rst, valid and data per cycle: reset for lead cycles, then the beats with random gaps."""
    beat_data = np.asarray(beat_data, dtype=np.uint64)
    count = len(beat_data)
    if gap > 0:
        keep = rng.random(int(count / (1 - gap)) + 64) >= gap
        while keep.sum() < count:
            keep = np.concatenate([keep, rng.random(count) >= gap])
        keep = keep[:np.flatnonzero(keep)[count - 1] + 1]
    else:
        keep = np.ones(count, dtype=bool)
    length = lead + len(keep) + tail
    rst = np.zeros(length, np.int64)
    rst[:lead] = 1
    valid = np.zeros(length, np.int64)
    valid[lead:lead + len(keep)] = keep
    data = np.zeros(length, np.uint64)
    data[np.flatnonzero(valid)] = beat_data
    return rst, valid, data


def received_beats(beats, rng, rates=(8,), start_slot=0, level=32, level_error=0.0, **channel):
    """Framed line bits through the channel, as 64-bit beats; returns beats, bits, frame starts."""
    from .model import join_beats
    bits, starts = line_bits(beats, rates, rng, start_slot=start_slot)
    received = apply_channel(map_symbols(bits), rng, **channel)
    i, q = quantize(received, level, level_error)
    return join_beats(i, q), bits, starts


def output_bits(result, rst, valid, level=32):
    """Hard decisions of the output beats, one row of 16 line bits per valid input beat."""
    from .model import split_beats
    beats = np.flatnonzero(np.asarray(valid) & (1 - np.asarray(rst)))
    beats = beats[beats + 64 < result.length]
    i, q = split_beats(result.out_data[beats + 64])
    bits = np.stack([i < 0, np.abs(i) > 2 * level, q < 0, np.abs(q) > 2 * level], axis=-1)
    return bits.reshape(len(beats), 16).astype(np.int8), beats
