import os
import re

import numpy as np

from dm import arith, model
from dm import registers as regs

LIFT = 32
BEATS = model.beats_per_frame(LIFT)


def _blank(length):
    inputs = {name: np.zeros(length, np.int64) for name in
              ("rst", "s_data_tvalid", "m_info_tready", "s_info_tvalid", "s_info_tlast", "s_info_tuser")}
    inputs["s_data_tdata"] = np.zeros(length, np.uint64)
    inputs["s_info_tdata"] = np.zeros(length, np.uint64)
    outputs = {name: np.zeros(length, np.int64) for name in
               ("s_data_tready", "m_info_tvalid", "m_info_tlast")}
    outputs["m_info_tdata"] = np.zeros(length, np.uint64)
    inputs["rst"][:3] = 1
    return inputs, outputs


def _send(inputs, cycle, info, user=0, last_at=None, beats=None, gaps=None):
    """Beats of one frame from cycle on, with gaps[j] cycles without valid before beat j."""
    words = model.bits_to_beats(info)
    beats = len(words) if beats is None else beats
    last_at = beats - 1 if last_at is None else last_at
    gaps = gaps or {}
    c = cycle
    for j in range(beats):
        c += gaps.get(j, 0)
        inputs["s_info_tvalid"][c] = 1
        inputs["s_info_tdata"][c] = words[j % len(words)]
        inputs["s_info_tlast"][c] = int(j == last_at)
        inputs["s_info_tuser"][c] = user
        c += 1
    return c - 1


def _write(t, addr, data, strb=0xF):
    return {"t": t, "kind": "W", "addr": addr, "wdata": data, "wstrb": strb}


def _read(t, addr):
    return {"t": t, "kind": "R", "addr": addr}


def _packet(result, last_cycle):
    cycles = np.flatnonzero(result.m_data_tvalid)
    cycles = cycles[cycles <= last_cycle]
    bits = []
    for c in cycles:
        valid = (int(result.m_data_tuser[c]) >> 8) & 0x7F
        word = int(result.m_data_tdata[c])
        bits += [(word >> i) & 1 for i in range(valid)]
    return bits


# FRAME LAYOUT

def test_dm_model_frame_layout_and_round_trip():
    rng = np.random.default_rng(1)
    for lift in (32, 256):
        block = lift // 2
        for weight in (0, 1, block // 4, block // 2):
            size = model.payload_size(weight, lift)
            k = arith.size(block, weight)
            assert size == (24 * lift if weight == 0 else 28 * k + 10 * lift)
            client = rng.integers(0, 2, size).astype(np.uint8)
            info = model.transmit_frame(client, weight, lift)
            assert len(info) == 24 * lift
            if weight:
                assert all(info[j * block:(j + 1) * block].sum() == weight for j in range(28))
                assert np.array_equal(info[28 * block:], client[28 * k:])
                x = int("".join(str(b) for b in client[:k]), 2)
                assert list(info[:block]) == arith.match(x, k, weight, block)
            else:
                assert np.array_equal(info, client)
            bits, errors = model.receive_packet(info, weight, lift)
            assert np.array_equal(bits, client) and not any(errors)


def test_dm_model_latency_is_the_specified_one():
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    defines = open(os.path.join(root, "rtl", "nyk_defs.vh")).read()
    assert int(re.search(r"`define NYK_DM_RX_LATENCY (\d+)", defines).group(1)) == model.RX_LATENCY
    spec = " ".join(open(os.path.join(root, "doc", "dm_interface.rst")).read().split())
    stated = re.search(r"on the port in cycle t \+ (\d+), where t is", spec).group(1)
    assert int(stated) == model.RX_LATENCY


def test_dm_model_beat_bit_order():
    bits = np.zeros(128, np.uint8)
    bits[0] = bits[65] = bits[127] = 1
    words = model.bits_to_beats(bits)
    assert words == [1, (1 << 1) | (1 << 63)]
    assert np.array_equal(model.beats_to_bits(words), bits)


# RECEIVE

def _shaped_frames(rng, weight, count):
    clients = [rng.integers(0, 2, model.payload_size(weight, LIFT)).astype(np.uint8) for _ in range(count)]
    return clients, [model.transmit_frame(c, weight, LIFT) for c in clients]


def test_dm_model_packets_timing_and_sideband():
    rng = np.random.default_rng(2)
    weight = 5
    clients, infos = _shaped_frames(rng, weight, 3)
    inputs, outputs = _blank(2000)
    transfers = [_write(5, regs.REG_RX_COMPOSITION, (8 << 8) | weight)]
    ends = []
    for n, start in enumerate((100, 310, 600)):
        user = (n * 3) | ((1 << 8) if n == 1 else 0) | (5 << 4)
        ends.append(_send(inputs, start, infos[n], user=user))
    result = model.run(inputs, outputs, transfers, LIFT)
    beats = -(-model.payload_size(weight, LIFT) // 64)
    for n, end in enumerate(ends):
        last = end + model.RX_LATENCY
        assert result.m_data_tlast[last] == 1 and result.m_data_tlast[last - 1] == 0
        assert np.all(result.m_data_tvalid[last - beats + 1:last + 1] == 1)
        assert result.m_data_tvalid[last - beats] == 0 and result.m_data_tvalid[last + 1] == 0
        assert _packet(result, last)[-len(clients[n]):] == list(clients[n])
        user = int(result.m_data_tuser[last])
        assert user & 0xF0 == (n * 3) << 4
        assert (user & 1) == (n == 1) and (user >> 3 & 1) == (n == 1)
        assert (user >> 8) == model.payload_size(weight, LIFT) - 64 * (beats - 1)
        assert int(result.m_data_tuser[last - 1]) >> 8 == 64
        tail = int(result.m_data_tdata[last]) >> (user >> 8)
        assert tail == 0
    # First frame after reset starts no guard though W moved from 0.
    assert all(int(result.m_data_tuser[e + model.RX_LATENCY]) & model.USER_CHANGE == 0 for e in ends)
    assert int(result.live_counters[regs.COUNTER["RX_FRAMES"]]) == 3
    assert int(result.live_counters[regs.COUNTER["RX_BLOCKS"]]) == 84
    assert int(result.live_counters[regs.COUNTER["RX_FLAGGED"]]) == 1
    assert np.all(result.m_data_tuser[result.m_data_tvalid == 0] == 0)


def test_dm_model_weight_errors_and_mismatched_composition():
    rng = np.random.default_rng(3)
    clients, infos = _shaped_frames(rng, 4, 2)
    corrupt = infos[1].copy()
    corrupt[np.flatnonzero(corrupt[:16] == 0)[0]] = 1     # block 0 one 1 too many
    inputs, outputs = _blank(1500)
    transfers = [_write(5, regs.REG_RX_COMPOSITION, (0 << 8) | 4), _write(6, regs.REG_IRQ_ENABLE, 1)]
    end0 = _send(inputs, 100, infos[0])
    end1 = _send(inputs, 400, corrupt)
    result = model.run(inputs, outputs, transfers, LIFT)
    assert int(result.m_data_tuser[end0 + model.RX_LATENCY]) & 0xF == 0
    assert int(result.m_data_tuser[end1 + model.RX_LATENCY]) & 0xF == model.USER_WEIGHT_ERROR | model.USER_BAD
    assert int(result.live_counters[regs.COUNTER["RX_WEIGHT_ERRORS"]]) == 1
    last = end1 + model.RX_LATENCY
    assert list(result.irq[last:last + 3]) == [0, 0, 1]
    assert result.irq_status[last + 1] == regs.EVENT_WEIGHT_ERROR | regs.EVENT_FLAGGED


def test_dm_model_framing_errors():
    rng = np.random.default_rng(4)
    _, infos = _shaped_frames(rng, 0, 4)
    inputs, outputs = _blank(3000)
    transfers = [_write(6, regs.REG_IRQ_ENABLE, regs.EVENT_FRAMING_ERROR)]
    short = _send(inputs, 100, infos[0], last_at=BEATS - 3, beats=BEATS - 2)
    long_end = _send(inputs, 400, infos[1], last_at=BEATS + 2, beats=BEATS + 3)
    good = _send(inputs, 700, infos[2])
    result = model.run(inputs, outputs, transfers, LIFT)
    tlast = np.flatnonzero(result.m_data_tlast)
    assert list(tlast) == [good + model.RX_LATENCY]
    assert _packet(result, good + model.RX_LATENCY) == list(infos[2])
    history = {h[0] - 1: h[1][regs.COUNTER["RX_FRAMING_ERRORS"]] for h in result.counter_history}
    assert history[short] == 1 and history[400 + BEATS - 1] == 2
    assert long_end not in history
    assert result.irq[short + 2] == 1 and result.irq[short + 1] == 0
    busy = (result.status >> 8) & 1
    assert busy[100] == 0 and busy[101] == 1 and busy[short] == 1 and busy[short + 1] == 0
    last = good + model.RX_LATENCY
    assert busy[700] == 0 and busy[701] == 1 and busy[last] == 1 and busy[last + 1] == 0


def _framing_cycles(result):
    cycles, before = [], 0
    for held_from, live, _ in result.counter_history:
        value = int(live[regs.COUNTER["RX_FRAMING_ERRORS"]])
        if value > before:
            cycles.append(held_from - 1)
        before = value
    return cycles


def test_dm_model_gaps_end_frames():
    rng = np.random.default_rng(10)
    _, infos = _shaped_frames(rng, 0, 4)
    inputs, outputs = _blank(2000)
    transfers = [_write(6, regs.REG_IRQ_ENABLE, regs.EVENT_FRAMING_ERROR)]
    after_first = _send(inputs, 100, infos[0], gaps={1: 3})
    middle = _send(inputs, 400, infos[1], gaps={6: 1})
    before_last = _send(inputs, 700, infos[2], gaps={BEATS - 1: 2})
    good = _send(inputs, 1000, infos[3])
    result = model.run(inputs, outputs, transfers, LIFT)
    assert (after_first, middle, before_last) == (114, 412, 713)

    # Each gap ends its frame, and the beats after it end early at tlast.
    assert _framing_cycles(result) == [101, 114, 406, 412, 711, 713]
    assert list(np.flatnonzero(result.m_data_tlast)) == [good + model.RX_LATENCY]
    assert _packet(result, good + model.RX_LATENCY) == list(infos[3])

    # Event and interrupt follow the gap cycle
    assert result.irq_status[101] == 0 and result.irq_status[102] == regs.EVENT_FRAMING_ERROR
    assert result.irq[102] == 0 and result.irq[103] == 1

    busy = (result.status >> 8) & 1
    assert list(busy[100:106]) == [0, 1, 0, 0, 0, 1]
    assert busy[114] == 1 and busy[115] == 0
    assert busy[406] == 1 and busy[407] == 0 and busy[408] == 1


def test_dm_model_discard_ends_at_gap():
    rng = np.random.default_rng(11)
    _, infos = _shaped_frames(rng, 0, 5)
    inputs, outputs = _blank(2500)
    missing = _send(inputs, 100, infos[0], last_at=-1)
    after_missing = _send(inputs, 320, infos[1])
    _send(inputs, 600, infos[2], beats=BEATS + 3, last_at=BEATS + 2)
    _send(inputs, 900, infos[3], beats=BEATS + 2, last_at=BEATS + 1, gaps={BEATS + 1: 2})
    good = _send(inputs, 1300, infos[4])
    result = model.run(inputs, outputs, [], LIFT)

    # The discard after a frame without tlast stops at a gap or at tlast.
    assert missing == 111
    assert _framing_cycles(result) == [111, 611, 911, 915]
    ends = [after_missing + model.RX_LATENCY, good + model.RX_LATENCY]
    assert list(np.flatnonzero(result.m_data_tlast)) == ends
    assert _packet(result, ends[0]) == list(infos[1])
    assert int(result.live_counters[regs.COUNTER["RX_FRAMES"]]) == 2


def test_dm_model_ignored_frames_follow_gap_rules():
    rng = np.random.default_rng(12)
    _, infos = _shaped_frames(rng, 3, 5)
    inputs, outputs = _blank(2500)
    transfers = [_write(4, regs.REG_RX_COMPOSITION, (1 << 8) | 3),
                 _write(5, regs.REG_CONTROL, 1),
                 _write(6, regs.REG_IRQ_ENABLE, regs.EVENT_FRAMING_ERROR),
                 _write(600, regs.REG_CONTROL, 3),
                 _write(1000, regs.REG_CONTROL, 1),
                 _write(1103, regs.REG_CONTROL, 3)]
    _send(inputs, 100, infos[0], gaps={6: 2})
    _send(inputs, 400, infos[1], last_at=-1)
    received = _send(inputs, 700, infos[2])
    split = _send(inputs, 1100, infos[3], gaps={6: 10})
    good = _send(inputs, 1500, infos[4])
    result = model.run(inputs, outputs, transfers, LIFT)

    # Only the part that begins with RX_ENABLE set counts.
    assert split == 1121
    assert _framing_cycles(result) == [1121]
    assert result.irq_status[1121] == 0 and result.irq_status[1122] == regs.EVENT_FRAMING_ERROR
    ends = [received + model.RX_LATENCY, good + model.RX_LATENCY]
    assert list(np.flatnonzero(result.m_data_tlast)) == ends
    assert all(int(result.m_data_tuser[e]) & model.USER_CHANGE == 0 for e in ends)

    status = result.status
    assert np.all(status[100:700] == 0)
    assert status[701] == 3 | 1 << 8 and status[1191] == 3 | 1 << 8 and status[1192] == 3


def test_dm_model_reset_inside_a_received_frame():
    rng = np.random.default_rng(13)
    _, infos = _shaped_frames(rng, 0, 2)
    inputs, outputs = _blank(1500)
    cut = _send(inputs, 100, infos[0])
    good = _send(inputs, 400, infos[1])
    inputs["rst"][105:108] = 1
    transfers = [_write(108, regs.REG_IRQ_ENABLE, regs.EVENT_FRAMING_ERROR)]
    result = model.run(inputs, outputs, transfers, LIFT)

    # The frame in flight is lost, and its remaining beats end early at tlast.
    assert _framing_cycles(result) == [cut]
    assert list(np.flatnonzero(result.m_data_tlast)) == [good + model.RX_LATENCY]
    busy = (result.status >> 8) & 1
    assert list(busy[104:113]) == [1, 0, 0, 0, 0, 1, 1, 1, 0]
    assert result.responses == [regs.OKAY]
    assert result.irq[cut + 2] == 1


def test_dm_model_guard_and_enable():
    rng = np.random.default_rng(5)
    _, at3 = _shaped_frames(rng, 3, 4)
    _, at0 = _shaped_frames(rng, 0, 1)
    inputs, outputs = _blank(4000)
    starts = [100, 400, 700, 1000, 1300, 1600]
    transfers = [_write(5, regs.REG_RX_COMPOSITION, (2 << 8) | 3),
                 _write(350, regs.REG_RX_COMPOSITION, (2 << 8) | 0),
                 _write(650, regs.REG_RX_COMPOSITION, (2 << 8) | 3),
                 _write(1250, regs.REG_CONTROL, 1),
                 _write(1550, regs.REG_CONTROL, 3)]
    frames = [at3[0], at0[0], at3[1], at3[2], at3[3], at3[3]]
    ends = [_send(inputs, s, f) for s, f in zip(starts, frames)]
    result = model.run(inputs, outputs, transfers, LIFT)
    flags = [int(result.m_data_tuser[e + model.RX_LATENCY]) & model.USER_CHANGE for e in ends]
    # W 3, 0 (change), 3 (change), 3 (guard's second), ignored, 3
    assert flags[0] == 0 and flags[1] and flags[2] and flags[3] and flags[5] == 0
    assert result.m_data_tlast[ends[4] + model.RX_LATENCY] == 0
    assert int(result.live_counters[regs.COUNTER["RX_FRAMES"]]) == 5
    assert int(result.live_counters[regs.COUNTER["RX_FLAGGED"]]) == 3
    rx_w = result.status & 0x7F
    assert rx_w[400] == 3 and rx_w[401] == 0 and rx_w[701] == 3


# REGISTERS

def test_dm_model_register_access():
    inputs, outputs = _blank(200)
    transfers = [_read(10, regs.REG_ID), _write(20, regs.REG_TX_COMPOSITION, 9),
                 _write(24, regs.REG_TX_COMPOSITION, 0x108), _read(30, regs.REG_TX_COMPOSITION),
                 _write(40, regs.REG_RX_COMPOSITION, 0x300 | 5, 0x1), _read(45, regs.REG_RX_COMPOSITION),
                 _write(50, regs.REG_RX_COMPOSITION, 0x400 | 99), _read(55, regs.REG_RX_COMPOSITION),
                 _write(60, regs.REG_STATUS, 1), _write(64, 0x020, 1), _read(66, 0x020),
                 _write(70, regs.REG_CONTROL, 0, 0), _read(74, regs.REG_CONTROL),
                 _read(80, regs.REG_COUNTER_CONTROL), _write(84, 0x124, 0),
                 _write(90, regs.REG_IRQ_ENABLE, 0xFFFFFFFF), _read(90, regs.REG_IRQ_ENABLE),
                 _read(91, regs.REG_IRQ_ENABLE)]
    result = model.run(inputs, outputs, transfers, LIFT)
    assert result.responses == [
        (0x4E594B20, 0), 2, 0, (8, 0), 0, (0x805, 0), 2, (0x805, 0), 2, 2, (0, 2), 0,
        (3, 0), (0, 0), 2, 0, (0, 0), (0xF, 0)]


def test_dm_model_counters_snapshot_and_clear():
    inputs, outputs = _blank(300)
    outputs["s_data_tready"][50:60] = 1
    inputs["s_data_tvalid"][55:60] = 1
    transfers = [_write(100, regs.REG_COUNTER_CONTROL, 1), _read(110, regs.REG_COUNTER_BASE + 8),
                 _write(120, regs.REG_COUNTER_CONTROL, 3), _write(130, regs.REG_COUNTER_CONTROL, 1),
                 _read(140, regs.REG_COUNTER_BASE + 8)]
    # underruns at 50..54, then one more dry cycle in the cycle of the clear
    outputs["s_data_tready"][121] = 1
    result = model.run(inputs, outputs, transfers, LIFT)
    assert result.responses[1] == (5, 0) and result.responses[4] == (1, 0)
    assert result.irq_status[55] == regs.EVENT_UNDERRUN and result.irq_status[50] == 0


def test_dm_model_reset_loses_transfers_and_packets():
    rng = np.random.default_rng(6)
    _, infos = _shaped_frames(rng, 0, 1)
    inputs, outputs = _blank(1200)
    end = _send(inputs, 100, infos[0])
    inputs["rst"][end + 300:end + 305] = 1
    transfers = [_write(end + 299, regs.REG_TX_COMPOSITION, 3), _read(end + 310, regs.REG_TX_COMPOSITION)]
    result = model.run(inputs, outputs, transfers, LIFT)
    assert not np.any(result.m_data_tvalid)
    assert result.responses == [None, (0, 0)]
    assert int(result.live_counters[regs.COUNTER["RX_FRAMES"]]) == 0


# TRANSMIT

def test_dm_model_transmit_check_finds_weights_and_faults():
    rng = np.random.default_rng(7)
    lift = LIFT
    weights = [0, 0, 6, 6, 6]
    length = 3000
    inputs, outputs = _blank(length)
    inputs["m_info_tready"][:] = 1
    sizes = [model.payload_size(w, lift) for w in weights]
    total = -(-sum(sizes) // 64) * 64
    stream = rng.integers(0, 2, total).astype(np.uint8)
    words = model.bits_to_beats(stream)
    for j, word in enumerate(words):
        inputs["s_data_tvalid"][20 + j] = 1
        outputs["s_data_tready"][20 + j] = 1
        inputs["s_data_tdata"][20 + j] = word
    outputs["s_data_tready"][20 + len(words)] = 1
    transfers = [_write(40, regs.REG_TX_COMPOSITION, 6)]
    cycle, position = 400, 0
    for w, size in zip(weights, sizes):
        info = model.transmit_frame(stream[position:position + size], w, lift)
        position += size
        for j, word in enumerate(model.bits_to_beats(info)):
            outputs["m_info_tvalid"][cycle] = 1
            outputs["m_info_tdata"][cycle] = word
            outputs["m_info_tlast"][cycle] = int(j == BEATS - 1)
            cycle += 1
        cycle += 50
    result = model.run(inputs, outputs, transfers, lift)
    assert result.tx_errors == [], result.tx_errors
    assert [f.weight for f in result.tx_frames] == weights
    counters = result.live_counters
    assert counters[regs.COUNTER["TX_FRAMES"]] == 5 and counters[regs.COUNTER["TX_BLOCKS"]] == 84
    assert counters[regs.COUNTER["TX_UNDERRUNS"]] == 1
    # A frame at W = 6 offered before the write took effect cannot be explained.
    late = dict(transfers[0], t=600)
    assert model.run(inputs, outputs, [late], lift).tx_errors
    # One flipped information bit is caught.
    flipped = {k: v.copy() for k, v in outputs.items()}
    index = np.flatnonzero(flipped["m_info_tvalid"])[BEATS * 3 + 1]
    flipped["m_info_tdata"][index] ^= np.uint64(1 << 9)
    assert model.run(inputs, flipped, transfers, lift).tx_errors
    # A frame one beat short is caught.
    short = {k: v.copy() for k, v in outputs.items()}
    index = np.flatnonzero(short["m_info_tvalid"])[BEATS - 2]
    short["m_info_tlast"][index] = 1
    assert model.run(inputs, short, transfers, lift).tx_errors


def test_dm_model_start_mark():
    inputs, outputs = _blank(400)
    inputs["m_info_tready"][:] = 1
    inputs["m_info_tready"][100:102] = 0
    inputs["m_info_tready"][118] = 0
    outputs["m_info_tvalid"][100:114] = 1
    outputs["m_info_tlast"][113] = 1
    outputs["m_info_tvalid"][114:120] = 1
    inputs["rst"][120:122] = 1
    outputs["m_info_tvalid"][130:142] = 1
    outputs["m_info_tlast"][141] = 1
    outputs["m_info_tvalid"][150:152] = 1
    result = model.run(inputs, outputs, [], LIFT)

    # First beat offered, held while not taken, and again after reset
    assert list(np.flatnonzero(result.m_info_tuser)) == [100, 101, 102, 114, 130, 150]


def test_dm_model_third_frame_in_flight():
    rng = np.random.default_rng(8)
    _, infos = _shaped_frames(rng, 0, 4)
    inputs, outputs = _blank(2000)
    ends = [_send(inputs, s, f) for s, f in zip((100, 300, 500, 800), infos)]
    result = model.run(inputs, outputs, [], LIFT)
    assert list(np.flatnonzero(result.m_data_tlast)) == [ends[0] + model.RX_LATENCY, ends[1] + model.RX_LATENCY, ends[3] + model.RX_LATENCY]
    history = {h[0] - 1: h[1] for h in result.counter_history}
    assert history[ends[2]][regs.COUNTER["RX_FRAMING_ERRORS"]] == 1
    assert result.live_counters[regs.COUNTER["RX_FRAMES"]] == 3
    assert result.live_counters[regs.COUNTER["RX_FRAMING_ERRORS"]] == 1
    # the first frame is released in the cycle of its packet's last beat, and one beginning then is still a third
    inputs, outputs = _blank(2000)
    first = _send(inputs, 100, infos[0])
    _send(inputs, 300, infos[1])
    late = _send(inputs, first + model.RX_LATENCY, infos[2])
    result = model.run(inputs, outputs, [], LIFT)
    assert result.m_data_tlast[late + model.RX_LATENCY] == 0
    inputs, outputs = _blank(2000)
    first = _send(inputs, 100, infos[0])
    _send(inputs, 300, infos[1])
    late = _send(inputs, first + model.RX_LATENCY + 1, infos[2])
    result = model.run(inputs, outputs, [], LIFT)
    assert result.m_data_tlast[late + model.RX_LATENCY] == 1


def test_dm_model_packets_z256():
    rng = np.random.default_rng(9)
    lift = 256
    inputs, outputs = _blank(3000)
    transfers = [_write(5, regs.REG_RX_COMPOSITION, (1 << 8) | 37),
                 _write(400, regs.REG_RX_COMPOSITION, (1 << 8) | 64)]
    sent = []
    for start, weight in ((100, 37), (500, 64), (900, 64)):
        client = rng.integers(0, 2, model.payload_size(weight, lift)).astype(np.uint8)
        end = _send(inputs, start, model.transmit_frame(client, weight, lift))
        sent.append((end, weight, client))
    result = model.run(inputs, outputs, transfers, lift)
    for n, (end, weight, client) in enumerate(sent):
        size = 28 * arith.size(128, weight) + 2560
        beats = -(-size // 64)
        last = end + model.RX_LATENCY
        assert end - (100 + 400 * n) == 95
        assert np.all(result.m_data_tvalid[last - beats + 1:last + 1] == 1)
        assert result.m_data_tvalid[last - beats] == 0 and result.m_data_tlast[last] == 1
        assert _packet(result, last)[-size:] == list(client)
        user = int(result.m_data_tuser[last])
        assert user >> 8 == size - 64 * (beats - 1)
        assert (user >> 2 & 1) == (n == 1)
    assert result.live_counters[regs.COUNTER["RX_BLOCKS"]] == 84
