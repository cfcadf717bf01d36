import math

import numpy as np

import dm_accuracy as accuracy
from nyk import channel


def test_dm_accuracy_shaped_order():
    order, amplitude = accuracy.shaped_order()
    lift = accuracy.LIFT
    assert sorted(order) == list(range(28 * lift))
    # odd lanes carry information columns 0..13, even lanes columns 14..27
    assert np.all(order[amplitude] < 14 * lift) and np.all(order[~amplitude] >= 14 * lift)
    assert np.array_equal(np.flatnonzero(amplitude) % 2, np.ones(14 * lift))
    assert list(order[:4]) == [14 * lift, 0, 14 * lift + 1, 1]
    assert list(order[16:18]) == [14 * lift + 8, 8]
    # a column of either stream completes every Z/8 beats
    assert order[16 * (lift // 8) - 1] == lift - 1


def test_dm_accuracy_constants_of_the_codec_specification():
    p = 37 / 128
    assert round(accuracy.energy_offset_db(37), 2) == 1.79
    assert round(channel.NOMINAL_GAIN * math.log((1 - p) / p)) == 2
    symbols = channel.qam16_modulate(np.array([0, 1, 1, 0]))
    assert symbols[0] == 3 - 1j


def test_dm_accuracy_rate_pairing():
    assert accuracy.frame_cycles(0) == 456
    assert accuracy.model.payload_size(37, 256) == 5528
    uniform = accuracy.closest_uniform(37, 0)
    assert uniform == 3
    assert abs(accuracy.net_rate(0, uniform) / accuracy.net_rate(37, 0) - 1) <= 0.03
