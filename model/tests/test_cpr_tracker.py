import numpy as np

from cpr import channel, model, tables
from nyk import header

CONTROL = 0x004
HEADER_CONFIG = 0x014
STATUS = 0x01C


def write(t, address, value, strobe=0xF):
    return {"t": t, "kind": "W", "addr": address, "wdata": value, "wstrb": strobe}


def framed(seed, beats, rates=(8,), start_slot=0, words=None, headerless_from=None, gap=0.0,
           transfers=(), symbol_edit=None, **impairments):
    rng = np.random.default_rng(seed)
    bits, starts = channel.line_bits(beats, rates, rng, start_slot=start_slot, words=words)
    if headerless_from is not None:
        rest, _ = channel.line_bits(beats, rates, rng, headerless=True)
        cut = headerless_from * 16
        bits[cut:] = rest[cut:]
    symbols = channel.map_symbols(bits)
    impairments.setdefault("start_phase", 0.3)
    received = channel.apply_channel(symbols, rng, **impairments)
    if symbol_edit is not None:
        received = symbol_edit(received)
    i, q = channel.quantize(received)
    rst, valid, data = channel.place(model.join_beats(i, q), rng, gap=gap)
    result = model.run(rst, valid, data, list(transfers))
    cycles = np.flatnonzero(valid & (1 - rst))
    return result, bits, starts, rst, valid, cycles


def decisions(result):
    return [d for epoch in result.epochs for d in epoch.decisions]


def errors_after(result, bits, rst, valid, first_beat):
    out, beats = channel.output_bits(result, rst, valid)
    sent = bits.reshape(-1, 16)[:len(beats)]
    return int(np.sum(out[first_beat:] != sent[first_beat:len(out)]))


def test_clean_stream_acquires_at_the_second_header():
    for seed, slot, rate, gap in ((1, 0, 8, 0.0), (2, 2, 3, 0.2), (3, 2, 0, 0.0)):
        result, bits, starts, rst, valid, cycles = framed(seed, 6000, (rate,), slot, gap=gap,
                                                          static=(2.0, -1.0))
        found = decisions(result)
        assert found[0].kind == "candidate" and found[1].kind == "confirmed"
        for d, (beat, start_slot, _) in zip(found, starts):
            assert d.slot == 2 * (start_slot // 2) and d.beat_cycle == cycles[beat]
            last = beat + 7 + start_slot // 2
            assert d.cycle == cycles[last] + 40
        assert all(d.kind == "found" and d.word_accepted for d in found[2:])
        assert len(found) == len([s for s in starts if s[0] + 9 < len(cycles) - 60])
        assert result.state[found[1].cycle] == 2 and result.state[found[1].cycle - 1] == 1
        assert result.rate[found[0].cycle] == rate
        assert errors_after(result, bits, rst, valid, starts[1][0]) == 0
        marked = np.flatnonzero(result.out_user & 2)
        assert list(marked - 64) == [cycles[s[0]] for s in starts[:len(marked)]]
        acquired = np.flatnonzero(result.out_user & 1)
        assert acquired[0] - 64 == cycles[starts[1][0]]


def test_quarter_turn_slip_in_x_is_corrected_from_the_next_header():
    for pol, turn in ((0, 1), (1, 3), (0, 2)):
        step_symbol = 2 * 2500 + 37

        def edit(received):
            x, y = channel.polarizations(received)
            seq = [x, y]
            seq[pol] = seq[pol].copy()
            seq[pol][step_symbol:] *= 1j ** turn
            return channel.slots(*seq)

        result, bits, starts, rst, valid, cycles = framed(4, 6000, (5,), 0, symbol_edit=edit)
        found = decisions(result)
        slips = [d for d in found if d.slips]
        assert len(slips) == 1
        d = slips[0]
        assert d.slips == [(pol, turn, True)] and d.fix[pol] == (-turn) & 3
        next_header = min(s[0] for s in starts if s[0] > 2500)
        assert d.beat_cycle == cycles[next_header]
        assert result.out_user[d.beat_cycle + 64] & (8 << pol)
        assert errors_after(result, bits, rst, valid, next_header) == 0
        counter = 5 + pol
        assert d.increments[counter] == 1 and d.events == 4


def test_slip_counted_but_kept_with_correct_off():
    def edit(received):
        x, y = channel.polarizations(received)
        y = y.copy()
        y[2 * 2000:] *= 1j
        return channel.slots(x, y)

    result, *_ = framed(5, 4000, (2,), 2, symbol_edit=edit,
                        transfers=[write(10, CONTROL, 0x7)])
    slips = [d for d in decisions(result) if d.slips]
    assert slips[0].slips == [(1, 1, False)] and slips[0].fix == [0, 0]
    assert not np.any(result.out_user & 0x18)
    assert slips[-1].increments[6] == 1


def test_frame_less_stream_never_acquires():
    result, *_ = framed(6, 100000, headerless_from=0, linewidth=200e3, esn0_db=10)
    found = decisions(result)
    assert not any(d.kind.startswith("confirmed") for d in found)
    assert all(d.kind in ("candidate", "not_confirmed") for d in found)
    assert result.state.max() <= 1 and not np.any(result.out_user & 1)


def test_lock_lost_at_the_fifth_miss():
    result, bits, starts, rst, valid, cycles = framed(7, 8000, (4,), 0, headerless_from=2000)
    found = decisions(result)
    missed = [d for d in found if "missed" in d.kind]
    assert len(missed) == 5 and [d.misses for d in missed] == [1, 2, 3, 4, 0]
    lost = missed[-1]
    assert lost.kind.endswith("_lock_lost") and lost.events & 2 and lost.increments[7] == 1
    assert result.state[lost.cycle] == 0 and result.state[lost.cycle - 1] == 2
    assert not np.any(result.out_user[lost.cycle + 1:] & 1)


def test_rate_changes_are_followed():
    rates = [8, 8, 8, 8, 8, 2, 2, 2, 2, 2, 6, 6, 6, 6, 6, 6, 0, 0, 0, 0, 0, 0, 0, 0]
    result, bits, starts, rst, valid, cycles = framed(8, 12000, rates, 2, gap=0.1)
    found = decisions(result)
    assert all(d.word_accepted for d in found)
    assert sum(d.increments[4] for d in found) == 0
    seen = [int(result.rate[d.cycle]) for d in found]
    assert seen == [s[2] for s in starts[:len(found)]]


def test_failed_word_starts_a_search():
    words = [header.control_word(5, 5, 0, 5)] * 6 + [0xDEADBEEF] + [header.control_word(5, 5, 0, 5)] * 20
    result, bits, starts, rst, valid, cycles = framed(9, 10000, (5,), 0, words=words)
    found = decisions(result)
    bad = [d for d in found if d.beat_cycle == cycles[starts[6][0]]][0]
    assert bad.kind == "found" and not bad.word_accepted and bad.increments[4] == 1
    following = found[found.index(bad) + 1]
    assert following.kind == "search_found" and following.word_accepted
    assert following.beat_cycle == cycles[starts[7][0]]
    assert all("missed" not in d.kind for d in found)


def test_missed_header_counts_and_clears():
    def edit(received):
        out = received.copy()
        turns = np.random.default_rng(1).integers(0, 4, (4, 4))
        out[3 * 536:3 * 536 + 4] *= 1j ** turns
        return out

    result, bits, starts, rst, valid, cycles = framed(10, 6000, (5,), 0, symbol_edit=edit)
    found = decisions(result)
    missed = [d for d in found if "missed" in d.kind]
    assert len(missed) == 1 and missed[0].beat_cycle == cycles[3 * 536]
    assert missed[0].increments[3] == 1 and missed[0].events == 8
    after = found[found.index(missed[0]) + 1]
    assert after.kind in ("found", "search_found") and after.misses == 0


def test_no_search_while_hunt_is_off():
    transfers = [write(4, CONTROL, 0xB), write(3000, CONTROL, 0xF)]
    result, bits, starts, rst, valid, cycles = framed(11, 5000, (1,), 0, transfers=transfers)
    found = decisions(result)
    assert found[0].kind == "candidate" and found[0].cycle - 2 >= 3002
    assert all(d.cycle > 3002 for d in found)


def test_threshold_is_read_at_d_minus_2():
    result, bits, starts, rst, valid, cycles = framed(12, 2000, (8,), 0, esn0_db=13)
    first = decisions(result)[0]
    distance = max(m[2] for m in first.match)
    assert distance > 0
    transfers = [write(first.cycle - 4, HEADER_CONFIG, 0x400 | (distance - 1))]
    late = framed(12, 2000, (8,), 0, esn0_db=13, transfers=transfers)[0]
    assert decisions(late)[0].cycle != first.cycle
    transfers = [write(first.cycle - 3, HEADER_CONFIG, 0x400 | (distance - 1))]
    later = framed(12, 2000, (8,), 0, esn0_db=13, transfers=transfers)[0]
    assert decisions(later)[0].cycle == first.cycle


def test_header_patterns_match_the_sent_header():
    for fill in (False, True):
        bits = header.header_bits(header.control_word(3, 3, 0, 3), fill)
        codes = bits[:64].reshape(16, 4) @ (1 << np.arange(4))
        for p in range(2):
            for r in range(4):
                turned = [tables.code_turn(int(c), r) for c in codes[p::2]]
                distances = [tables.pattern_distance(turned, row) for row in tables.PATTERNS[p]]
                assert int(np.argmin(distances)) == int(fill) * 4 + r and min(distances) == 0


def test_long_gap_inside_a_header_leaves_its_first_beats():
    rng = np.random.default_rng(14)
    bits, starts = channel.line_bits(4000, [5], rng)
    x, y = channel.polarizations(channel.map_symbols(bits))
    x = x.copy()
    x[2 * 2000:] *= 1j
    i, q = channel.quantize(channel.apply_channel(channel.slots(x, y), rng, start_phase=0.3))
    beats = model.join_beats(i, q)
    header = min(s[0] for s in starts if s[0] > 2000)
    rst, valid, data = channel.place(beats)
    # push the header's beats after its first two 30 cycles later
    cycles = np.flatnonzero(valid)
    cycles[header + 2:] += 30
    length = cycles[-1] + 100
    valid = np.zeros(length, np.int64)
    valid[cycles] = 1
    moved = np.zeros(length, np.uint64)
    moved[cycles] = beats
    rst = np.zeros(length, np.int64)
    rst[:4] = 1
    result = model.run(rst, valid, moved, [])
    slip = [d for d in decisions(result) if d.slips][0]
    assert slip.beat_cycle == cycles[header] and slip.cycle == cycles[header + 7] + 40
    assert slip.beat_cycle + 63 < slip.cycle
    out, _ = channel.output_bits(result, rst, valid)
    sent = bits.reshape(-1, 16)
    late = [n for n in range(header, header + 8) if cycles[n] >= slip.cycle - 63]
    early = [n for n in range(header, header + 8) if cycles[n] < slip.cycle - 63]
    assert early == [header, header + 1] and late
    x_bits = np.r_[0:4, 8:12]
    assert np.array_equal(out[late][:, x_bits], sent[late][:, x_bits])
    assert np.any(out[early][:, x_bits] != sent[early][:, x_bits])
    assert result.out_user[cycles[header] + 64] & 0x1A == 0
    assert np.all(out[header + 8:header + 400] == sent[header + 8:header + 400])
