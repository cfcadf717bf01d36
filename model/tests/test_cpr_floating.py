import math

import numpy as np

from cpr import channel, floating, model
import cpr_accuracy


def test_floating_and_bit_exact_decide_alike_on_a_clean_stream():
    rng = np.random.default_rng(60)
    bits, starts = channel.line_bits(6000, [4], rng, start_slot=2)
    received = channel.apply_channel(channel.map_symbols(bits), rng, start_phase=1.1,
                                     static=(0.0, 0.7))
    _, (stream,) = floating.run(received)
    i, q = channel.quantize(received, 24)
    rst, valid, data = channel.place(model.join_beats(i, q))
    exact = model.run(rst, valid, data, [{"t": 4, "kind": "W", "addr": 8, "wdata": 24,
                                          "wstrb": 0xF}])
    lead = int(np.flatnonzero(valid)[0])
    ours = [(d.kind, d.cycle, tuple(d.fix)) for d in stream.decisions]
    theirs = [(d.kind, d.cycle - lead, tuple(d.fix)) for d in exact.epochs[0].decisions]
    assert ours == theirs and len(ours) >= 8
    first = int(np.flatnonzero(stream.acquired)[0])
    decided = channel.symbol_bits(stream.output).reshape(-1, 16)
    assert np.array_equal(decided[first:], bits.reshape(-1, 16)[first:])


def test_floating_loop_settles_on_the_offset():
    rng = np.random.default_rng(61)
    bits, _ = channel.line_bits(20000, [8], rng)
    received = channel.apply_channel(channel.map_symbols(bits), rng, linewidth=200e3,
                                     offset=-4e6, esn0_db=16)
    datapath, _ = floating.run(received)
    word = datapath.frequency[0, 10000:] * (1 << 22)
    target = channel.frequency_word(-4e6)
    assert np.all(np.abs(word - target) < 0.06 * abs(target))


def test_known_phase_ber_matches_simulation():
    rng = np.random.default_rng(62)
    bits = rng.integers(0, 2, 4 * 400000)
    symbols = channel.map_symbols(bits)
    for esn0_db in (10.0, 12.7):
        noisy = channel.apply_channel(symbols, rng, esn0_db=esn0_db, start_phase=0.0)
        measured = np.mean(channel.symbol_bits(noisy).reshape(-1) != bits)
        expected = cpr_accuracy.known_phase_ber(esn0_db)
        assert abs(measured - expected) < 0.03 * expected, (esn0_db, measured, expected)
    assert abs(cpr_accuracy.known_phase_ber(cpr_accuracy.known_phase_required()) - 2e-2) < 1e-6
    assert math.isclose(cpr_accuracy.crossing([12, 13], [0.04, 0.01]), 12.5)


def test_correction_judge_tells_right_from_wrong():
    rng = np.random.default_rng(63)
    bits, _ = channel.line_bits(4000, [5], rng)
    symbols = channel.map_symbols(bits)
    x, y = channel.polarizations(symbols)
    y = y.copy()
    y[2 * 2300:] *= 1j
    _, (stream,) = floating.run(channel.apply_channel(channel.slots(x, y), rng, start_phase=2.0))
    decisions = stream.decisions
    right, wrong, mixed, _ = cpr_accuracy.judge_corrections(stream.tracker, decisions, bits)
    assert right == sum(1 for d in decisions for f in d.fix if f) >= 2
    assert wrong == 0 and mixed == 0
    slip = [d for d in decisions if d.slips][0]
    slip.fix = [slip.fix[0], (slip.fix[1] + 2) & 3]
    right, wrong, _, kinds = cpr_accuracy.judge_corrections(stream.tracker, decisions, bits)
    assert wrong == 1 and kinds == {slip.kind: 1}
