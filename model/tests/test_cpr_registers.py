import numpy as np

from cpr import channel, model

ID, CONTROL, LEVEL, WINDOW, LOOP_GAIN, HEADER_CONFIG = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014
FREQUENCY, STATUS, PHASE, IRQ_STATUS, IRQ_ENABLE = 0x018, 0x01C, 0x020, 0x024, 0x028
COUNTER_CONTROL = 0x02C
CANDIDATES, ACQUISITIONS, HEADERS_FOUND = 0x100, 0x104, 0x108


def write(t, address, value, strobe=0xF):
    return {"t": t, "kind": "W", "addr": address, "wdata": value, "wstrb": strobe}


def read(t, address):
    return {"t": t, "kind": "R", "addr": address}


def idle(length=400):
    rst = np.zeros(length, np.int64)
    rst[:2] = 1
    return rst, np.zeros(length, np.int64), np.zeros(length, np.uint64)


def test_reset_values_and_map():
    addresses = [ID, CONTROL, LEVEL, WINDOW, LOOP_GAIN, HEADER_CONFIG, FREQUENCY, STATUS, PHASE,
                 IRQ_STATUS, IRQ_ENABLE, COUNTER_CONTROL, 0x030, 0x0FC, 0x11C, 0x120, 0x7FC,
                 0x006]
    transfers = [read(10 + 4 * k, a) for k, a in enumerate(addresses)]
    result = model.run(*idle(), transfers)
    expected = [(0x4E594B10, 0), (0xF, 0), (32, 0), (8, 0), (4, 0), (0x406, 0), (0, 0),
                (0x8000, 0), (0, 0), (0, 0), (0, 0), (0, 0), (0, 2), (0, 2), (0, 0), (0, 2),
                (0, 2), (0xF, 0)]
    assert result.responses == expected


def test_write_rules():
    transfers = [
        write(10, WINDOW, 9), read(14, WINDOW),
        write(20, WINDOW, 0x105, 0x2), read(24, WINDOW),
        write(30, WINDOW, 0x103, 0x3), read(34, WINDOW),
        write(40, HEADER_CONFIG, 0x503), read(44, HEADER_CONFIG),
        write(50, HEADER_CONFIG, 0x207), read(54, HEADER_CONFIG),
        write(60, HEADER_CONFIG, 0x203, 0x1), read(64, HEADER_CONFIG),
        write(70, ID, 0), write(74, STATUS, 1), write(78, 0x104, 1), write(82, 0x044, 1),
        write(86, LEVEL, 0xFFFFFFFF, 0x0), read(90, LEVEL),
        write(94, LEVEL, 0xFFFFFF2A, 0xE), read(98, LEVEL),
        write(102, LEVEL, 0xFFFFFF2A), read(106, LEVEL),
        write(110, FREQUENCY, 0xFFEFFFFF), read(114, FREQUENCY),
        write(118, FREQUENCY, 0x00000055, 0x1), read(122, FREQUENCY),
        write(126, CONTROL, 0xFFFFFFF3), read(130, CONTROL),
    ]
    result = model.run(*idle(), transfers)
    got = dict(zip([(tr["t"], tr["kind"]) for tr in transfers], result.responses))
    assert got[(10, "W")] == 2 and got[(14, "R")] == (8, 0)
    assert got[(20, "W")] == 0 and got[(24, "R")] == (8, 0)
    assert got[(30, "W")] == 0 and got[(34, "R")] == (3, 0)
    assert got[(40, "W")] == 2 and got[(44, "R")] == (0x406, 0)
    assert got[(50, "W")] == 2 and got[(54, "R")] == (0x406, 0)
    assert got[(60, "W")] == 0 and got[(64, "R")] == (0x403, 0)
    assert [got[(t, "W")] for t in (70, 74, 78, 82)] == [2, 2, 2, 2]
    assert got[(86, "W")] == 0 and got[(90, "R")] == (32, 0)
    assert got[(94, "W")] == 0 and got[(98, "R")] == (32, 0)
    assert got[(102, "W")] == 0 and got[(106, "R")] == (0x2A, 0)
    assert got[(114, "R")] == (0xFFEFFFFF, 0)
    assert got[(122, "R")] == (0xFFEFFF55, 0)
    assert got[(130, "R")] == (0x3, 0)


def test_write_is_held_from_t_plus_2():
    transfers = [write(20, LEVEL, 17), read(19, LEVEL), read(20, LEVEL), read(21, LEVEL)]
    result = model.run(*idle(), transfers)
    assert [r[0] for r in result.responses[1:]] == [32, 32, 17]


def lock_run(transfers, beats=5000):
    rng = np.random.default_rng(40)
    data, _, _ = channel.received_beats(beats, rng, rates=(8,), start_phase=0.2)
    rst, valid, cycles_data = channel.place(data)
    return model.run(rst, valid, cycles_data, transfers)


def test_counters_snapshot_and_clear():
    probe = lock_run([])
    confirm = [d for d in probe.epochs[0].decisions if d.kind == "confirmed"][0]
    found = [d for d in probe.epochs[0].decisions if d.kind == "found"]
    d = confirm.cycle
    same = lock_run([write(d - 2, COUNTER_CONTROL, 1), read(d + 2, ACQUISITIONS)])
    assert same.responses[1] == (0, 0)
    after = lock_run([write(d - 1, COUNTER_CONTROL, 1), read(d + 2, ACQUISITIONS)])
    assert after.responses[1] == (1, 0)
    transfers = [
        write(d + 10, COUNTER_CONTROL, 3), read(d + 14, CANDIDATES), read(d + 16, HEADERS_FOUND),
        write(d + 20, COUNTER_CONTROL, 1), read(d + 24, CANDIDATES),
        write(found[0].cycle - 2, COUNTER_CONTROL, 2),
        write(found[0].cycle + 5, COUNTER_CONTROL, 1), read(found[0].cycle + 9, HEADERS_FOUND),
    ]
    result = lock_run(transfers)
    got = {(tr["t"], tr["addr"]): r for tr, r in zip(transfers, result.responses)
           if tr["kind"] == "R"}
    assert got[(d + 14, CANDIDATES)] == (1, 0) and got[(d + 16, HEADERS_FOUND)] == (1, 0)
    assert got[(d + 24, CANDIDATES)] == (0, 0)
    assert got[(found[0].cycle + 9, HEADERS_FOUND)] == (1, 0)


def test_events_irq_and_clear():
    probe = lock_run([])
    d = [x for x in probe.epochs[0].decisions if x.kind == "confirmed"][0].cycle
    transfers = [write(10, IRQ_ENABLE, 0x1), read(d - 2, IRQ_STATUS), read(d - 1, IRQ_STATUS),
                 write(d - 2, IRQ_STATUS, 1), write(d + 20, IRQ_STATUS, 1),
                 read(d + 24, IRQ_STATUS)]
    transfers.sort(key=lambda tr: tr["t"])
    result = lock_run(transfers)
    got = {(tr["t"], tr["kind"]): r for tr, r in zip(transfers, result.responses)}
    assert got[(d - 2, "R")] == (0, 0) and got[(d - 1, "R")] == (1, 0)
    assert result.irq_status[d] == 1 and result.irq_status[d - 1] == 0
    assert result.irq[d] == 0 and result.irq[d + 1] == 1
    assert result.irq_status[d + 22] == 0 and result.irq[d + 22] == 1 and result.irq[d + 23] == 0
    assert got[(d + 24, "R")] == (0, 0)
    silent = lock_run([])
    assert not silent.irq.any() and silent.irq_status[d] == 1


def test_status_shows_the_decision_from_d():
    probe = lock_run([])
    candidate = probe.epochs[0].decisions[0]
    d = candidate.cycle
    transfers = [read(d - 2, STATUS), read(d - 1, STATUS)]
    result = lock_run(transfers)
    before, after = (r[0] for r in result.responses)
    quadrant = candidate.quadrant
    assert before == 0x8000
    assert after == 1 | (quadrant[0] << 8) | (quadrant[1] << 10) | (8 << 12)
