import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nyk import code, encoder, header, receiver  # noqa: E402

LIFT = 32
ALIGN_BITS = 64
HEADER_BITS = 128


def rate_plan(rates, requests=None):
    """Control words of a frame sequence, announcing each change four frames ahead."""
    words = []
    for k, current in enumerate(rates):
        following = next((j for j in range(k + 1, len(rates)) if rates[j] != current), None)
        if following is not None and following - k <= 4:
            nxt, countdown = rates[following], following - k - 1
        else:
            nxt, countdown = current, 0
        request = 8 if requests is None else requests[k]
        words.append(header.control_word(current, nxt, countdown, request))
    return words


class Line:
    """A line of frames turned into clean LLRs, with error injection."""

    def __init__(self, table, rates, fills=None, requests=None, offset=5, tail=40, seed=1,
                 words=None):
        self.rng = np.random.default_rng(seed)
        self.lift = table.lift
        fills = fills or [False] * len(rates)
        words = words or rate_plan(rates, requests)
        self.starts = []
        self.rates = list(rates)
        self.fills = list(fills)
        self.words = list(words)
        self.codewords = []
        pieces = [self.rng.integers(0, 2, offset).astype(np.uint8)]
        position = offset
        for e, fill, word in zip(rates, fills, words):
            info = None if fill else self.rng.integers(0, 2, 24 * self.lift).astype(np.uint8)
            bits = np.asarray(encoder.frame_bits(table, info, e, word), dtype=np.uint8)
            self.starts.append(position)
            scrambler = header.scrambler_bits(bits.size - HEADER_BITS)
            self.codewords.append(bits[HEADER_BITS:] ^ scrambler)
            pieces.append(bits)
            position += bits.size
        # The line goes on with one more header, so that the last frame's end is seen
        pieces.append(bits[:HEADER_BITS])
        pieces.append(self.rng.integers(0, 2, tail).astype(np.uint8))
        self.bits = np.concatenate(pieces)
        magnitude = self.rng.integers(1, 16, self.bits.size)
        self.llr = np.where(self.bits == 0, magnitude, -magnitude).astype(np.int64)
        saturated = (self.bits == 1) & (self.rng.random(self.bits.size) < 0.05)
        self.llr[saturated] = -16

    # ERROR INJECTION
    def flip_align(self, frame, count):
        """Flip count alignment bits, so the distance becomes count."""
        chosen = self.starts[frame] + self.rng.choice(ALIGN_BITS, count, replace=False)
        self.llr[chosen] = -np.maximum(self.llr[chosen], -15)

    def fail_control(self, frame):
        """Spoil both copies at the same bit, so the sum and both copies fail."""
        bit = int(self.rng.integers(0, 32))
        for copy in (64, 96):
            where = self.starts[frame] + copy + bit
            self.llr[where] = -max(self.llr[where], -15)

    def slip(self, bit, count):
        """Insert (count > 0) or delete (count < 0) line bits at a stream bit."""
        if count > 0:
            extra = self.rng.integers(1, 16, count) * self.rng.choice([-1, 1], count)
            self.llr = np.concatenate([self.llr[:bit], extra, self.llr[bit:]])
        else:
            self.llr = np.concatenate([self.llr[:bit], self.llr[bit - count:]])

    def trace(self, gaps=False):
        beats = self.llr.size // 16
        lanes = self.llr[:beats * 16].reshape(beats, 16)
        cycle = 3
        result = []
        for beat in range(beats):
            result.append((cycle, lanes[beat].tolist()))
            cycle += 1 + (int(self.rng.integers(0, 3)) if gaps else 0)
        return result

    def cycle_of_bit(self, trace, bit):
        return trace[bit // 16][0]


def equal(seen, expected):
    assert seen == expected, f"{seen!r} != {expected!r}"


TABLE = code.CodeTable(lift=LIFT)


# Lines run back to back, closer than the buffers allow, so the spacing rule is left out
def run_line(line, gaps=False, threshold=6):
    trace = line.trace(gaps)
    return trace, receiver.frames(trace, LIFT, threshold, guard=False)

def check_frame(line, trace, frame, k):
    """A closed frame matches transmitted frame k exactly."""
    equal(frame.start, line.starts[k])
    equal(frame.rate, line.rates[k])
    equal(frame.fill, line.fills[k])
    last = line.starts[k] + receiver.frame_bits(line.rates[k], LIFT) - 1
    equal(frame.stamp, line.cycle_of_bit(trace, last))
    equal(frame.columns.shape, (28 + line.rates[k], LIFT))
    hard = (frame.columns.reshape(-1) <= 0).astype(np.uint8)
    np.testing.assert_array_equal(hard, line.codewords[k])

def closed_indices(line, result):
    lookup = {start: k for k, start in enumerate(line.starts)}
    return [lookup.get(frame.start) for frame in result.closed()]

# LOCK
def test_lock_after_three_good_headers():
    line = Line(TABLE, [8] * 9)
    trace, result = run_line(line, gaps=True)
    equal(closed_indices(line, result), list(range(2, 9)))
    for frame, k in zip(result.closed(), range(2, 9)):
        check_frame(line, trace, frame, k)
    equal([e["kind"] for e in result.events], ["locked"])
    equal(result.counts["frames_received"], 7)
    equal(result.counts["headers_missed"], 0)
    equal(result.aborted(), [])

def test_lock_timing():
    """LOCKED changes 7 cycles after the test beat, 8 beats after the header's first bit."""
    for offset in (0, 5):
        line = Line(TABLE, [8] * 12, offset=offset)
        for k in range(4, 9):
            line.flip_align(k, 20)
        trace, result = run_line(line, gaps=True)

        def test_beat(k):
            return trace[line.starts[k] // 16 + 8][0]

        changes = [(e["kind"], e["shown"]) for e in result.events
                   if e["kind"] in ("locked", "lock_lost")]
        equal(changes, [("locked", test_beat(2) + 7), ("lock_lost", test_beat(8) + 7),
                        ("locked", test_beat(11) + 7)])

def test_check_miss_restarts_hunt():
    line = Line(TABLE, [4] * 9)
    line.flip_align(1, 20)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(4, 9)))
    equal(result.counts["headers_missed"], 0)

def test_hunt_needs_valid_control_word():
    line = Line(TABLE, [2] * 9)
    line.fail_control(0)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(3, 9)))

def test_threshold():
    line = Line(TABLE, [0] * 8)
    line.flip_align(3, 4)
    line.flip_align(4, 5)
    trace, result = run_line(line, threshold=4)
    equal(closed_indices(line, result), list(range(2, 8)))
    equal(result.counts["headers_missed"], 1)

# LOSS
def test_loss_after_five_misses():
    rates = [8] * 16
    line = Line(TABLE, rates)
    for k in range(4, 9):
        line.flip_align(k, 20)
    trace, result = run_line(line)
    closed = closed_indices(line, result)
    equal(closed, [2, 3, 4, 5, 6, 7, 11, 12, 13, 14, 15])
    for frame, k in zip(result.closed(), closed):
        check_frame(line, trace, frame, k)
    aborted = result.aborted()
    equal(len(aborted), 1)
    equal(aborted[0].start, line.starts[8])
    equal(aborted[0].outcome, "lock_lost")
    equal(result.counts["headers_missed"], 5)
    equal(result.counts["locks_lost"], 1)
    equal(result.counts["cw_failed"], 0)
    kinds = [e["kind"] for e in result.events]
    equal(kinds, ["locked"] + ["header_missed"] * 5 + ["lock_lost", "locked"])

def test_four_misses_keep_lock():
    line = Line(TABLE, [6] * 14)
    for k in (4, 5, 6, 7, 9, 10, 11, 12):
        line.flip_align(k, 30)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 14)))
    equal(result.counts["headers_missed"], 8)
    equal(result.counts["locks_lost"], 0)

def test_missed_headers_delivered():
    rates = [3] * 10
    fills = [False] * 10
    fills[6] = True
    line = Line(TABLE, rates, fills)
    line.flip_align(5, 12)
    line.flip_align(6, 12)
    line.fail_control(6)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 10)))
    for frame, k in zip(result.closed(), range(2, 10)):
        check_frame(line, trace, frame, k)
    by_start = {f.start: f for f in result.closed()}
    assert not by_start[line.starts[5]].header_good
    # A missed fill header still reads as fill by its distance (64 - 12)
    assert by_start[line.starts[6]].fill
    equal(result.counts["headers_missed"], 2)
    equal(result.counts["cw_failed"], 1)

# FILL FRAMES
def test_fill_frames():
    rates = [5] * 10
    fills = [k % 3 == 1 for k in range(10)]
    line = Line(TABLE, rates, fills)
    line.fail_control(4)
    trace, result = run_line(line)
    for frame, k in zip(result.closed(), range(2, 10)):
        check_frame(line, trace, frame, k)
    equal(result.counts["fill_frames_in"], sum(fills[2:]))
    equal(result.counts["cw_failed"], 1)

# RATE TRACKING
def test_announced_change():
    rates = [8] * 6 + [0] * 8
    line = Line(TABLE, rates)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 14)))
    for frame, k in zip(result.closed(), range(2, 14)):
        check_frame(line, trace, frame, k)
    equal(result.counts["cw_failed"], 0)
    equal(result.counts["rx_rate_changes"], 1)
    equal(result.counts["rx_rate"], 0)

def lost_announcements(old, new):
    rates = [old] * 7 + [new] * 7
    line = Line(TABLE, rates, seed=old * 10 + new)
    for k in range(3, 8):
        line.fail_control(k)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 14)))
    for frame, k in zip(result.closed(), range(2, 14)):
        check_frame(line, trace, frame, k)
    equal(result.counts["cw_failed"], 5)
    equal(result.counts["headers_missed"], 0)
    return result

def test_lost_announcements_to_shorter():
    result = lost_announcements(8, 0)
    equal(result.aborted(), [])

def test_lost_announcements_to_longer():
    result = lost_announcements(0, 8)
    # The frame that would begin at the expected end is dropped silently
    equal([f.outcome for f in result.aborted()], ["speculative"] * 2)

def test_unexpected_rate_resolved_each_side():
    for actual in (2, 6):
        rates = [4] * 6 + [actual] + [4] * 5
        words = rate_plan([4] * 12)
        words[6] = header.control_word(actual, actual, 0, 8)
        words[7] = header.control_word(4, 4, 0, 8)
        line = Line(TABLE, rates, words=words, seed=actual)
        trace, result = run_line(line)
        equal(closed_indices(line, result), list(range(2, 12)))
        for frame, k in zip(result.closed(), range(2, 12)):
            check_frame(line, trace, frame, k)
        # Its own word names the rate found, so it is accepted
        equal(result.counts["cw_failed"], 0)
        # The frame after the longer one also ends late, against its expected rate
        equal([f.outcome for f in result.aborted()], ["speculative"])

def test_forged_old_rate_settled_by_next_header():
    # Every announcement of 8 to 0 lost, then the first 6/7 frame claims 2/3
    rates = [8] * 7 + [0] * 7
    words = rate_plan(rates)
    words[7] = header.control_word(8, 8, 0, 8)
    line = Line(TABLE, rates, words=words, seed=81)
    for k in range(3, 7):
        line.fail_control(k)
    trace = line.trace()
    result = receiver.frames(trace, LIFT, guard=False)
    closed = result.closed()
    # The last frame has no alignment word after it, so it keeps its predicted length
    equal(closed_indices(line, result), list(range(2, 14)))
    for frame, k in zip(closed, range(2, 14)):
        check_frame(line, trace, frame, k)
    equal(result.counts["cw_failed"], 4)

def test_unconfirmed_without_next_header():
    line = Line(TABLE, [7] * 10)
    line.fail_control(4)
    line.flip_align(5, 25)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 10)))
    for frame, k in zip(result.closed(), range(2, 10)):
        check_frame(line, trace, frame, k)
    equal(result.counts["cw_failed"], 1)
    equal(result.counts["headers_missed"], 1)

def test_wrong_rate_word_is_failed():
    rates = [4] * 10
    words = rate_plan(rates)
    words[5] = header.control_word(6, 6, 0, 8)
    line = Line(TABLE, rates, words=words)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 10)))
    equal(result.counts["cw_failed"], 1)

def forged_step(old, new):
    """A step whose four announcements are lost and whose first new frame claims the old rate."""
    rates = [old] * 7 + [new] * 7
    words = rate_plan(rates)
    words[7] = header.control_word(old, old, 0, 8)
    line = Line(TABLE, rates, words=words, seed=old * 10 + new + 100)
    for k in range(3, 7):
        line.fail_control(k)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 14)))
    for frame, k in zip(result.closed(), range(2, 14)):
        check_frame(line, trace, frame, k)
    forged = result.closed()[5]
    assert forged.confirmed and forged.control["current"] == old
    # The forged word stays accepted, so only the four lost words count
    equal(result.counts["cw_failed"], 4)
    equal(result.counts["headers_missed"], 0)
    equal(result.counts["rx_rate"], new)
    return result

def test_forged_current_to_shorter():
    result = forged_step(8, 0)
    equal(result.aborted(), [])

def test_forged_current_to_longer():
    result = forged_step(0, 8)
    # The copies at N(0) of the forged frame and of the frame after it
    equal([f.outcome for f in result.aborted()], ["speculative"] * 2)

def test_confirmed_end_beats_shorter_word():
    rates = [6] * 10
    line = Line(TABLE, rates, seed=66)
    # An alignment word inside frame 5 at N(2) loses to the one at N(6)
    inside = line.starts[5] + receiver.frame_bits(2, LIFT)
    align = np.array([(header.ALIGN_WORD >> j) & 1 for j in range(ALIGN_BITS)])
    line.llr[inside:inside + ALIGN_BITS] = np.where(align == 0, 9, -9)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 10)))
    equal([f.start for f in result.aborted()], [inside])
    equal(result.counts["headers_missed"], 0)
    equal(result.counts["cw_failed"], 0)

def test_confirmed_frame_without_next_header():
    line = Line(TABLE, [3] * 10, seed=33)
    line.flip_align(6, 25)
    trace, result = run_line(line)
    equal(closed_indices(line, result), list(range(2, 10)))
    for frame, k in zip(result.closed(), range(2, 10)):
        check_frame(line, trace, frame, k)
    # Frame 5 is confirmed, searched all nine lengths and kept N(3)
    frame = result.closed()[3]
    assert frame.confirmed
    equal(frame.decided_cycle, line.cycle_of_bit(
        trace, line.starts[5] + receiver.frame_bits(8, LIFT) + ALIGN_BITS - 1))
    equal(result.aborted(), [])
    equal(result.counts["headers_missed"], 1)

# SLIPS
def slip(count):
    line = Line(TABLE, [8] * 16, seed=20 + count)
    line.slip(line.starts[5] + 300, count)
    trace, result = run_line(line)
    closed = result.closed()
    equal([f.start for f in closed[:4]], line.starts[2:6])
    equal(result.counts["headers_missed"], 5)
    equal(result.counts["locks_lost"], 1)
    equal(result.counts["cw_failed"], 4)
    relocked = [f for f in closed if f.start > line.starts[10]]
    return line, relocked

def test_slip_one_beat_late():
    line, relocked = slip(16)
    # The hunt resumes one bit after the fifth missed header, 16 bits early
    equal(relocked[0].start, line.starts[12] + 16)
    equal(len(relocked), 4)

def test_slip_one_beat_early():
    line, relocked = slip(-16)
    equal(relocked[0].start, line.starts[13] - 16)
    equal(len(relocked), 3)

# CONTROL WORDS
def header_stream(first, second, first_magnitude, second_magnitude):
    llr = np.zeros(HEADER_BITS, dtype=np.int64)
    for j in range(32):
        llr[64 + j] = -first_magnitude[j] if (first >> j) & 1 else first_magnitude[j]
        llr[96 + j] = -second_magnitude[j] if (second >> j) & 1 else second_magnitude[j]
    trace = [(k, llr[16 * k:16 * k + 16]) for k in range(8)]
    return receiver._Stream(trace, LIFT, 6)

def test_control_word_order():
    first = header.control_word(3, 3, 0, 1)
    second = header.control_word(5, 5, 0, 2)
    weak, strong = [2] * 32, [9] * 32
    # The sum comes first and follows the stronger copy
    equal(header_stream(first, second, weak, strong).control_word(0)["current"], 5)
    equal(header_stream(first, second, strong, weak).control_word(0)["current"], 3)
    # A sum one bit away from copy 2 fails, and copy 1 is tried before copy 2
    differ = [j for j in range(32) if ((first ^ second) >> j) & 1]
    first_magnitude = [15 if j == differ[0] else 1 for j in range(32)]
    second_magnitude = [1 if j == differ[0] else 15 for j in range(32)]
    stream = header_stream(first, second, first_magnitude, second_magnitude)
    equal(stream.control_word(0)["current"], 3)

def test_control_word_copy_fallback():
    word = header.control_word(2, 2, 0, 8)
    spoilt = word ^ (1 << 7)
    magnitude = [3] * 32
    strong = [3] * 7 + [15] + [3] * 24
    equal(header_stream(word, spoilt, magnitude, strong).control_word(0)["current"], 2)
    equal(header_stream(spoilt, word, strong, magnitude).control_word(0)["current"], 2)
    assert header_stream(spoilt, spoilt, magnitude, magnitude).control_word(0) is None
    assert header_stream(0, 0, magnitude, magnitude).control_word(0) is None
    assert header_stream(0xFFFFFFFF, 0xFFFFFFFF, magnitude, magnitude).control_word(0) is None

def test_peer_request_after_three():
    rates = [1] * 12
    requests = [8] * 4 + [3, 3, 3, 3, 3, 5, 5, 5]
    line = Line(TABLE, rates, requests=requests)
    line.fail_control(5)
    trace, result = run_line(line)
    changes = [(e["value"], e["position"]) for e in result.events if e["kind"] == "peer_request"]
    equal([value for value, _ in changes], [3, 5])
    equal(changes[0][1] // 16, (line.starts[7] + HEADER_BITS - 1) // 16)
    equal(result.counts["peer_request"], 5)

# ZERO LLRS
def test_zero_llrs_lose_lock():
    line = Line(TABLE, [8] * 12)
    line.llr[line.starts[4]:line.starts[11]] = 0
    trace, result = run_line(line)
    equal(result.counts["locks_lost"], 1)
    equal(result.counts["headers_missed"], 5)
    zero = [f for f in result.closed() if f.start >= line.starts[4]]
    equal(len(zero), 4)
    for frame in zero:
        assert frame.fill
        assert not frame.columns.any()


def test_predict_matches_decoder():
    from nyk import decoder
    rates = [2] * 8
    fills = [False] * 8
    fills[4] = True
    line = Line(TABLE, rates, fills)
    trace = line.trace()
    result = receiver.predict(trace, LIFT, guard=False)
    equal(len(result), 6)
    for item, k in zip(result, range(2, 8)):
        equal(item["rate"], 2)
        equal(item["fill"], fills[k])
        equal(item["delivered"], not fills[k])
        equal(item["release"], item["stamp"] + receiver.latency(2))
        equal(item["iterations"], 1)
        assert not item["uncorrectable"]
        np.testing.assert_array_equal(item["info_bits"], line.codewords[k][:24 * LIFT])
    frame = receiver.frames(trace, LIFT, guard=False).closed()[0]
    again = decoder.decode_fixed(TABLE, frame.columns.reshape(-1), 2)
    np.testing.assert_array_equal(again.info, result[0]["info_bits"])


def test_predict_marks_unconfirmed():
    rates = [4] * 10
    words = rate_plan(rates)
    # Frame 7 names an unexpected rate, and its length is still found by frame 8
    words[7] = header.control_word(6, 6, 0, 8)
    line = Line(TABLE, rates, words=words, seed=4)
    line.fail_control(5)
    trace = line.trace(gaps=True)
    closed = receiver.frames(trace, LIFT, guard=False).closed()
    result = receiver.predict(trace, LIFT, guard=False)
    equal([item["stamp"] for item in result], [frame.stamp for frame in closed])
    equal(closed_indices(line, receiver.frames(trace, LIFT, guard=False)), list(range(2, 10)))
    equal([item["unconfirmed"] for item in result],
          [k in (5, 7) for k in range(2, 10)])
    for item in result:
        equal(item["iterations"], 1)
        assert not item["uncorrectable"]


if __name__ == "__main__":
    failed = 0
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            try:
                function()
                print(f"PASS  {name}")
            except Exception as error:
                failed += 1
                print(f"FAIL  {name}: {error!r}")
    sys.exit(1 if failed else 0)


def test_predict_noisy_stream():
    from nyk import channel, decoder
    rates = [4] * 9
    fills = [k == 5 for k in range(9)]
    line = Line(TABLE, rates, fills, offset=4, seed=9)
    rng = np.random.default_rng(3)
    received = channel.awgn(channel.qam16_modulate(line.bits), 12.0, rng)
    line.llr = channel.demap_llr(received, 12.0).astype(np.int64)
    # Keep the headers clean so that framing does not depend on the noise
    for start in line.starts:
        line.llr[start:start + HEADER_BITS] = np.where(line.bits[start:start + HEADER_BITS] == 0, 9, -9)
    trace = line.trace()
    for early_stop in (True, False):
        result = receiver.predict(trace, LIFT, early_stop=early_stop, guard=False)
        equal(len(result), 7)
        for item, k in zip(result, range(2, 9)):
            start = line.starts[k] + HEADER_BITS
            llr = np.maximum(line.llr[start:start + 32 * LIFT], -15)
            llr = np.where(header.scrambler_bits(32 * LIFT) == 1, -llr, llr)
            direct = decoder.decode_fixed(TABLE, llr, 4, early_stop=early_stop)
            equal(item["iterations"], direct.iterations)
            equal(item["uncorrectable"], bool(direct.uncorrectable))
            equal(item["corrected"], int(direct.corrected))
            np.testing.assert_array_equal(item["info_bits"], direct.info)
            if not early_stop:
                equal(item["iterations"], 8)
        iterations = [item["iterations"] for item in result]
        if early_stop:
            assert max(iterations) > 1, iterations
            delivered = [item for item in result if not item["uncorrectable"]]
            for item in delivered:
                k = 2 + result.index(item)
                np.testing.assert_array_equal(item["info_bits"], line.codewords[k][:24 * LIFT])
