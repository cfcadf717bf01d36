import math

import numpy as np

from cpr import channel, floating
import cpr_search


def framed(seed, beats, rate, count=1, **impairments):
    rng = np.random.default_rng(seed)
    received, sent, starts = [], [], []
    for _ in range(count):
        bits, frames = channel.line_bits(beats, [rate], rng)
        received.append(channel.apply_channel(channel.map_symbols(bits), rng, **impairments))
        sent.append(bits.reshape(beats, 16))
        starts.append(frames)
    return np.array(received), sent, starts


def units(radians):
    """The offset the loop should settle on, in 1/64 turn within a quarter."""
    return (-radians / (2 * math.pi) * 64 + 8) % 16 - 8


def test_joint_offset_loop_settles_on_a_static_y_offset():
    for radians in (0.5, -1.2):
        received, _, _ = framed(70, 12000, 8, count=4, linewidth=200e3, offset=3e6,
                                esn0_db=13.5, static=(0.0, radians))
        datapath = floating.Datapath(received, search="joint", offset_gain=6).run()
        settled = datapath.offset[:, 6000:].mean(axis=1)
        assert np.all(np.abs(settled - units(radians)) < 0.3), (radians, settled)
        assert np.mean(datapath.shift[:, 6000:] == round(units(radians))) > 0.8


def test_joint_offset_loop_follows_a_step_in_y():
    at = 6000
    received, sent, _ = framed(71, 9000, 8, count=4, linewidth=200e3, esn0_db=20,
                               phase_steps=[(1, 2 * at, math.radians(30))])
    datapath = floating.Datapath(received, search="joint", offset_gain=6).run()
    before = datapath.offset[:, at - 2000:at].mean(axis=1)
    after = datapath.offset[:, at + 600:].mean(axis=1)
    assert np.all(np.abs(before) < 0.3) and np.all(np.abs(after - units(math.radians(30))) < 0.3)
    moved = datapath.offset[:, at:at + 400].mean(axis=0) / units(math.radians(30))
    reached = int(np.flatnonzero(moved >= 0.9)[0])
    assert 100 < reached < 250, reached
    for stream in range(4):
        changes = np.diff(cpr_search.quadrants(datapath, stream, sent[stream])[2:], axis=0)
        assert not np.any(changes), stream


def test_joint_offset_wrap_keeps_y_turned_with_x():
    received, sent, _ = framed(72, 16000, 8, count=4, linewidth=200e3, esn0_db=13.5,
                               static=(0.0, 2 * math.pi * 0.5 / 64))
    datapath = floating.Datapath(received, search="joint", offset_gain=6).run()
    shifts = datapath.shift[:, 2000:]
    assert np.any(shifts == 0) and np.any(shifts == -1)
    for stream in range(4):
        q = cpr_search.quadrants(datapath, stream, sent[stream])[2000 // cpr_search.BLOCK:]
        changed = q[1:] != q[:-1]
        assert np.array_equal(changed[:, 0], changed[:, 1]), stream


def test_common_slip_is_corrected_in_both_polarizations():
    at = 2 * 2500 + 37
    received, sent, starts = framed(73, 6000, 5, start_phase=0.4)
    x, y = channel.polarizations(received[0])
    x, y = x.copy(), y.copy()
    x[at:] *= 1j
    y[at:] *= 1j
    datapath, (stream,) = floating.run(channel.slots(x, y)[None], search="joint")
    assert np.all(datapath.estimate[0, 2480:2490] == datapath.estimate[0, 2520:2530])
    slips = [d for d in stream.decisions if d.slips]
    assert len(slips) == 1 and sorted(p for p, _, _ in slips[0].slips) == [0, 1]
    assert slips[0].fix == [3, 3]
    next_header = min(s[0] for s in starts[0] if s[0] > 2500)
    decided = channel.symbol_bits(stream.output).reshape(-1, 16)
    wrong = np.any(decided != sent[0], axis=1)
    assert np.all(wrong[at // 2 + 1:at // 2 + 40]) and not np.any(wrong[next_header:])


def test_quarter_turn_in_y_alone_is_corrected_in_y():
    received, sent, starts = framed(74, 6000, 5, start_phase=-0.9)
    x, y = channel.polarizations(received[0])
    y = y.copy()
    y[2 * 2300:] *= 1j
    datapath, (stream,) = floating.run(channel.slots(x, y)[None], search="joint")
    slips = [d for d in stream.decisions if d.slips]
    assert len(slips) == 1 and slips[0].slips == [(1, 1, True)] and slips[0].fix == [0, 3]
    assert np.all(np.abs(datapath.offset[0, 2400:]) < 0.01)
    next_header = min(s[0] for s in starts[0] if s[0] > 2300)
    decided = channel.symbol_bits(stream.output).reshape(-1, 16)
    assert np.array_equal(decided[next_header:], sent[0][next_header:])

