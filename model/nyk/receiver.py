"""Receive-path transaction model: header search, lock, rate tracking and frames."""
from dataclasses import dataclass, field

import numpy as np

from nyk import header, shape

# TIMING AND SHAPE
HEADER_BITS = 128
ALIGN_BITS = 64
CW_BITS = 32
CW1_OFFSET = 64
CW2_OFFSET = 96
LANES = 16
RATE_MAX = 8
MISSES_TO_LOSE = 5
GOOD_TO_LOCK = 3
REQUEST_REPEATS = 3
REQUEST_RESET = 8
RX_RATE_RESET = 8
RELEASE_SPACING = 200
# Cycles from the beat that decides a length to the close, at most
CLOSE_REACH = 64
# A header is tested on the valid beat this many beats after the one holding
# its first bit, and LOCKED changes this many cycles after that test.
TEST_BEATS = 8
LOCK_DELAY = 7

HUNT = "HUNT"
CHECK = "CHECK"
LOCKED = "LOCKED"


def frame_period(e):
    return 456 + 16 * e


def latency(e):
    return 2 * frame_period(e) + 128


def frame_beats(e, lift):
    return 8 + (28 + e) * lift // 16


def frame_bits(e, lift):
    return 16 * frame_beats(e, lift)


@dataclass
class Frame:
    """One frame that reached a frame buffer."""

    index: int
    start: int            # stream bit of the first header bit
    start_cycle: int      # cycle of the beat holding that bit
    rate: int = -1
    fill: bool = False
    header_good: bool = True
    distance: int = 0
    control: dict = None  # accepted control word, None when it failed
    expected_rate: int = -1
    confirmed: bool = False
    stamp: int = -1       # cycle of the last LLR
    decided_cycle: int = -1   # earliest cycle at which the outcome is known
    tested_cycle: int = -1    # test of the header that decides the outcome, -1 past the trace
    latest_cycle: int = -1    # cycle by which all nine lengths have been seen
    outcome: str = ""     # closed, spaced, lock_lost, speculative, open
    columns: np.ndarray = None
    channel: np.ndarray = None    # columns without the prior, for the corrected bits
    header_test: int = -1     # test cycle of the frame's own header, -1 past the trace
    options: list = None  # (SHAPED, PRIOR) the frame can take, the first one modelled
    variants: dict = None  # columns and channel of each option

    @property
    def shaped(self):
        return self.options[0][0]


@dataclass
class Transactions:
    """Everything the receive side hands to the frame buffers and the CSRs."""

    lift: int
    frames: list = field(default_factory=list)   # every buffer taken, in start order
    transactions: list = field(default_factory=list)
    events: list = field(default_factory=list)
    counts: dict = field(default_factory=dict)
    undecided: list = field(default_factory=list)   # stamps the spacing rule cannot decide

    def closed(self):
        return [f for f in self.frames if f.outcome == "closed"]

    def spaced(self):
        return [f for f in self.frames if f.outcome == "spaced"]

    def ends(self):
        """Every frame that the receiver closed, kept or dropped by the buffers."""
        return [f for f in self.frames if f.outcome in ("closed", "spaced")]

    def aborted(self):
        return [f for f in self.frames if f.outcome in ("lock_lost", "speculative")]


class ReleaseGuard:
    """Release time of the last kept frame, as the frame buffers hold it."""

    def __init__(self):
        self.release = None
        self.undecided = []

    def keeps(self, frame):
        # Whole cycles stand in for the buffers' 16-bit times, because a held
        # frame leaves within L(8) of the next close.
        release = frame.stamp + latency(frame.rate)
        if self.release is not None and release - self.release < RELEASE_SPACING:
            if frame.latest_cycle + CLOSE_REACH < self.release:
                return False
            # The close may come before or after the earlier frame leaves
            if frame.decided_cycle <= self.release:
                self.undecided.append(frame.stamp)
        self.release = release
        return True


def drop_spaced(result, frame):
    """Turn a closed frame into one that the spacing rule drops at its close."""
    frame.outcome = "spaced"
    for item in result.transactions:
        if item["kind"] == "close" and item["frame"] == frame.index:
            item["dropped"] = True
    event = {"kind": "frame_dropped", "position": frame.start, "cycle": frame.decided_cycle,
             "stamp": frame.stamp, "reason": "spacing"}
    later = [k for k, e in enumerate(result.events) if e["cycle"] > event["cycle"]]
    result.events.insert(later[0] if later else len(result.events), event)
    if result.counts:
        result.counts["frames_received"] -= 1
        result.counts["frames_dropped"] += 1
        if frame.fill:
            result.counts["fill_frames_in"] -= 1


def guard_releases(result):
    """Apply the release spacing rule to every closed frame, in stream order."""
    guard = ReleaseGuard()
    for frame in sorted(result.closed(), key=lambda f: f.start):
        if not guard.keeps(frame):
            drop_spaced(result, frame)
    result.undecided = guard.undecided
    return result


class _Stream:
    """Hard decisions and header tests of the received stream."""

    def __init__(self, llr_trace, lift, threshold):
        cycles = []
        lanes = []
        for cycle, beat in llr_trace:
            cycles.append(int(cycle))
            lanes.append(np.asarray(beat, dtype=np.int64).reshape(LANES))
        self.cycles = np.asarray(cycles, dtype=np.int64)
        if lanes:
            raw = np.concatenate(lanes)
        else:
            raw = np.zeros(0, dtype=np.int64)
        if raw.size and (raw.min() < -16 or raw.max() > 15):
            raise ValueError("LLR outside -16..15")
        self.llr = np.maximum(raw, -15)
        self.hard = (self.llr <= 0).astype(np.int64)
        self.nbits = self.llr.size
        self.lift = lift
        self.threshold = threshold

        align = np.array([(header.ALIGN_WORD >> j) & 1 for j in range(ALIGN_BITS)], dtype=np.int64)
        positions = max(self.nbits - ALIGN_BITS + 1, 0)
        if positions:
            ones = np.concatenate(([0], np.cumsum(self.hard)))
            window_ones = ones[ALIGN_BITS:ALIGN_BITS + positions] - ones[:positions]
            matched = np.correlate(self.hard, align, mode="valid")[:positions]
            self.distance = window_ones + int(align.sum()) - 2 * matched
        else:
            self.distance = np.zeros(0, dtype=np.int64)
        good = (self.distance <= threshold) | (self.distance >= ALIGN_BITS - threshold)
        self.good_positions = np.nonzero(good)[0]
        self.good_mask = good
        self.pn = header.scrambler_bits(36 * lift).astype(np.int64)
        self._cw_cache = {}

    def has(self, first, count):
        return first >= 0 and first + count <= self.nbits

    def cycle_of(self, bit):
        return int(self.cycles[bit // LANES])

    def cycle_or_end(self, bit):
        """Cycle of a bit, or of the last beat when the trace ends before it."""
        return int(self.cycles[min(bit // LANES, self.cycles.size - 1)])

    def test_cycle(self, position):
        """Cycle of the beat on which the header at position is tested, None past the trace."""
        beat = position // LANES + TEST_BEATS
        return int(self.cycles[beat]) if beat < self.cycles.size else None

    def good(self, position):
        return bool(self.good_mask[position])

    def fill(self, position):
        return int(self.distance[position]) > ALIGN_BITS // 2

    def control_word(self, position):
        """Control word by soft sum, then copy 1, then copy 2; None when none is valid."""
        if position in self._cw_cache:
            return self._cw_cache[position]
        copy1 = self.llr[position + CW1_OFFSET:position + CW1_OFFSET + CW_BITS]
        copy2 = self.llr[position + CW2_OFFSET:position + CW2_OFFSET + CW_BITS]
        result = None
        for soft in (copy1 + copy2, copy1, copy2):
            word = 0
            for j, value in enumerate(soft):
                if value <= 0:
                    word |= 1 << j
            parsed = header.parse_control_word(word)
            if parsed is not None:
                result = dict(parsed)
                result["word"] = word
                break
        self._cw_cache[position] = result
        return result

    def columns(self, position, count, shaped=False, prior=0, channel=False):
        """Descrambled LLRs of the first count columns of the frame at position.

        A shaped frame's columns are sorted back from the shaped line order
        and its amplitude lanes take the prior, unless channel is set. Bits
        past the end of the trace read as zero there.
        """
        first = position + HEADER_BITS
        if not shaped:
            bits = count * self.lift
            values = self.llr[first:first + bits].copy()
            values[self.pn[:bits] == 1] *= -1
            return values.reshape(count, self.lift)
        e = max(count - shape.SHAPED_COLUMNS, 0)
        payload = np.zeros((shape.SHAPED_COLUMNS + e) * self.lift, dtype=np.int64)
        available = self.llr[first:first + payload.size]
        payload[:available.size] = available
        decoder_input, plain = shape.receive_llrs(payload, self.lift, e, True, prior)
        values = plain if channel else decoder_input
        return values[:count * self.lift].reshape(count, self.lift)


class _RateState:
    def __init__(self, control):
        self.current = control["current"]
        self.next = control["next"]
        self.countdown = control["countdown"]

    def expected(self):
        return self.next if self.countdown == 0 else self.current

    def accept(self, control):
        self.current = control["current"]
        self.next = control["next"]
        self.countdown = control["countdown"]

    def advance(self):
        if self.countdown > 0:
            self.countdown -= 1
        else:
            self.current = self.next


class _Receiver:
    def __init__(self, llr_trace, lift, threshold, guard=True, setting=None):
        self.stream = _Stream(llr_trace, lift, threshold)
        self.lift = lift
        self.guard = guard
        self.setting = setting
        self.out = Transactions(lift=lift)
        self.counts = {
            "frames_received": 0,
            "fill_frames_in": 0,
            "frames_dropped": 0,
            "cw_failed": 0,
            "headers_missed": 0,
            "locks_lost": 0,
            "rx_rate_changes": 0,
        }
        self.peer_request = REQUEST_RESET
        self.request_candidate = None
        self.request_repeats = 0
        self.rx_rate = RX_RATE_RESET
        self.rate = None

    # EVENTS
    def event(self, kind, bit, **extra):
        record = {"kind": kind, "position": bit, "cycle": self.stream.cycle_of(bit)}
        record.update(extra)
        self.out.events.append(record)

    def tested(self, decided_bit):
        """Test cycle of the header whose alignment word ends at decided_bit, -1 past the trace."""
        cycle = self.stream.test_cycle(decided_bit - ALIGN_BITS + 1)
        return -1 if cycle is None else cycle

    def lock_change(self, kind, decided_bit):
        """A lock event with the cycle from which LOCKED shows it, None past the trace."""
        tested = self.tested(decided_bit)
        self.event(kind, decided_bit, shown=None if tested < 0 else tested + LOCK_DELAY)

    def accept(self, control, bit):
        self.rate.accept(control)
        request = control["request"]
        if request == self.request_candidate:
            self.request_repeats += 1
        else:
            self.request_candidate = request
            self.request_repeats = 1
        if self.request_repeats >= REQUEST_REPEATS and request != self.peer_request:
            self.peer_request = request
            self.event("peer_request", bit, value=request)

    # BUFFER TRANSACTIONS
    def start_frame(self, position):
        frame = Frame(index=len(self.out.frames), start=position,
                      start_cycle=self.stream.cycle_of(position))
        frame.distance = int(self.stream.distance[position])
        frame.header_good = self.stream.good(position)
        frame.fill = self.stream.fill(position)
        frame.options = [(False, 0)]
        test = self.stream.test_cycle(position)
        frame.header_test = -1 if test is None else test
        if self.setting is not None and not frame.fill:
            if test is None:
                test = int(self.stream.cycles[-1])
            frame.options = self.setting.receive(test)
        self.out.frames.append(frame)
        self.out.transactions.append({"kind": "fill_start", "frame": frame.index,
                                      "cycle": frame.start_cycle})
        return frame

    def write_columns(self, frame, count, until_bit):
        """Column writes of the columns complete before until_bit."""
        available = (until_bit - frame.start - HEADER_BITS) // self.lift
        count = max(0, min(count, available, 36))
        shaped, prior = frame.options[0]
        values = self.stream.columns(frame.start, count, shaped, prior)
        for column in range(count):
            last_bit = frame.start + HEADER_BITS + (column + 1) * self.lift - 1
            self.out.transactions.append({"kind": "col", "frame": frame.index, "column": column,
                                          "llr": values[column],
                                          "cycle": self.stream.cycle_of(last_bit)})
        return values

    def close(self, frame, rate, decided_bit, latest_bit):
        frame.rate = rate
        frame.outcome = "closed"
        last_bit = frame.start + frame_bits(rate, self.lift) - 1
        frame.stamp = self.stream.cycle_of(last_bit)
        frame.decided_cycle = self.stream.cycle_of(decided_bit)
        frame.tested_cycle = self.tested(decided_bit)
        frame.latest_cycle = self.stream.cycle_or_end(latest_bit)
        frame.columns = self.write_columns(frame, 28 + rate, last_bit + 1)
        frame.variants = {}
        for option in frame.options:
            frame.variants[option] = (
                self.stream.columns(frame.start, 28 + rate, *option),
                self.stream.columns(frame.start, 28 + rate, *option, channel=True))
        frame.channel = frame.variants[frame.options[0]][1]
        self.out.transactions.append({"kind": "close", "frame": frame.index, "rate": rate,
                                      "fill": frame.fill, "stamp": frame.stamp,
                                      "cycle": frame.decided_cycle})
        self.counts["frames_received"] += 1
        if frame.fill:
            self.counts["fill_frames_in"] += 1
        if rate != self.rx_rate:
            self.rx_rate = rate
            self.counts["rx_rate_changes"] += 1
            self.event("rx_rate_change", decided_bit, value=rate)

    def abort(self, frame, reason, decided_bit, latest_bit):
        frame.outcome = reason
        frame.decided_cycle = self.stream.cycle_of(decided_bit)
        frame.tested_cycle = self.tested(decided_bit)
        frame.latest_cycle = self.stream.cycle_or_end(latest_bit)
        self.write_columns(frame, 36, decided_bit + 1)
        self.out.transactions.append({"kind": "abort", "frame": frame.index, "reason": reason,
                                      "cycle": frame.decided_cycle})

    # LENGTH OF A CONFIRMED FRAME
    def settle_confirmed(self, frame, expected):
        """Rate, decision bit and latest bit of a confirmed frame in LOCKED, None when open.

        The frame ends after N(expected) when a good alignment word follows
        there. Otherwise the first of the nine lengths with a good word wins,
        and N(expected) stands when there is none. A shorter length is only
        known to win once N(expected) has been tested, so the frame that
        begins at the first shorter good word holds a second buffer until
        then, and loses it when N(expected) holds a good word too.
        """
        stream = self.stream
        position = frame.start

        def at(rate):
            return position + frame_bits(rate, self.lift)

        end = at(expected)
        if not stream.has(end, ALIGN_BITS):
            return None
        shorter = next((r for r in range(expected) if stream.good(at(r))), None)
        rate = None
        speculative = None
        decided = end + ALIGN_BITS - 1
        if stream.good(end):
            rate = expected
            speculative = shorter
        elif shorter is not None:
            rate = shorter
        else:
            for length_rate in range(expected + 1, RATE_MAX + 1):
                if not stream.has(at(length_rate), ALIGN_BITS):
                    return None
                if stream.good(at(length_rate)):
                    rate = length_rate
                    decided = at(length_rate) + ALIGN_BITS - 1
                    speculative = expected
                    break
            if rate is None:
                rate = expected
                decided = at(RATE_MAX) + ALIGN_BITS - 1
        # The deciding header is read whole before the result leaves the hunter
        latest = decided + HEADER_BITS - ALIGN_BITS + LANES
        if speculative is not None:
            copy = self.start_frame(at(speculative))
            self.abort(copy, "speculative", decided, latest)
        return rate, decided, latest

    # STATE MACHINE
    def run(self):
        stream = self.stream
        state = HUNT
        search_from = 0
        position = 0
        good_headers = 0
        misses = 0
        # Bits by which the previous frame's length was known, earliest and latest
        previous_decided = previous_latest = 0
        while True:
            if state == HUNT:
                found = None
                first = np.searchsorted(stream.good_positions, search_from)
                for candidate in stream.good_positions[first:]:
                    candidate = int(candidate)
                    if not stream.has(candidate, HEADER_BITS):
                        break
                    control = stream.control_word(candidate)
                    if control is not None:
                        found = (candidate, control)
                        break
                if found is None:
                    break
                position, control = found
                self.rate = _RateState(control)
                self.accept(control, position + HEADER_BITS - 1)
                good_headers = 1
                position += frame_bits(control["current"], self.lift)
                state = CHECK
                continue

            if state == CHECK:
                if not stream.has(position, HEADER_BITS):
                    break
                if not stream.good(position):
                    state = HUNT
                    search_from = position + 1
                    continue
                good_headers += 1
                if good_headers == GOOD_TO_LOCK:
                    state = LOCKED
                    misses = 0
                    self.lock_change("locked", position + ALIGN_BITS - 1)
                    continue
                expected = self.rate.expected()
                control = stream.control_word(position)
                if control is not None and control["current"] == expected:
                    self.accept(control, position + HEADER_BITS - 1)
                else:
                    self.rate.advance()
                position += frame_bits(expected, self.lift)
                continue

            # LOCKED: one frame starting at position
            if not stream.has(position, HEADER_BITS):
                break
            frame = self.start_frame(position)
            if not frame.header_good:
                misses += 1
                self.counts["headers_missed"] += 1
                # The header's place is known only once the frame before it is decided
                self.event("header_missed", max(position + ALIGN_BITS - 1, previous_decided))
                if misses == MISSES_TO_LOSE:
                    self.counts["locks_lost"] += 1
                    decided = max(position + ALIGN_BITS - 1, previous_decided)
                    latest = max(position + ALIGN_BITS - 1, previous_latest)
                    self.abort(frame, "lock_lost", decided, latest)
                    self.lock_change("lock_lost", decided)
                    state = HUNT
                    search_from = position + 1
                    continue
            else:
                misses = 0

            expected = self.rate.expected()
            frame.expected_rate = expected
            control = stream.control_word(position)
            if control is not None and control["current"] == expected:
                frame.confirmed = True
                settled = self.settle_confirmed(frame, expected)
                if settled is None:
                    frame.outcome = "open"
                    break
                frame.control = control
                self.accept(control, position + HEADER_BITS - 1)
                rate, decided, latest = settled
                self.close(frame, rate, decided, latest)
                previous_decided, previous_latest = decided, latest
                position += frame_bits(rate, self.lift)
                continue

            # Unconfirmed: first of the nine lengths with a good alignment word
            rate = None
            decided = None
            complete = True
            for length_rate in range(RATE_MAX + 1):
                candidate = position + frame_bits(length_rate, self.lift)
                if not stream.has(candidate, ALIGN_BITS):
                    complete = False
                    break
                if stream.good(candidate):
                    rate = length_rate
                    decided = candidate + ALIGN_BITS - 1
                    break
            if not complete:
                frame.outcome = "open"
                break
            if rate is None:
                rate = expected
                decided = position + frame_bits(RATE_MAX, self.lift) + ALIGN_BITS - 1

            # The buffers allow the decision up to N(8) - N(0) beats after the expected end
            spread = frame_bits(RATE_MAX, self.lift) - frame_bits(0, self.lift)
            latest = max(decided, position + frame_bits(expected, self.lift) + spread + ALIGN_BITS - 1)
            speculative_start = position + frame_bits(expected, self.lift)
            if rate != expected and decided >= speculative_start:
                speculative = self.start_frame(speculative_start)
                self.abort(speculative, "speculative", decided, latest)

            if control is not None and control["current"] == rate:
                frame.control = control
                self.accept(control, decided)
            else:
                self.counts["cw_failed"] += 1
                self.event("cw_failed", decided)
                self.rate.advance()
            self.close(frame, rate, decided, latest)
            previous_decided, previous_latest = decided, latest
            position += frame_bits(rate, self.lift)

        self.out.counts = dict(self.counts)
        self.out.counts["peer_request"] = self.peer_request
        self.out.counts["rx_rate"] = self.rx_rate
        self.out.transactions.sort(key=lambda t: t["cycle"])
        if self.guard:
            guard_releases(self.out)
        return self.out


def frames(llr_trace, lift, hunt_threshold=6, guard=True, setting=None):
    """Buffer-level transactions and counted events of an LLR trace.

    llr_trace holds (cycle, lanes) for every valid beat, lanes being 16 LLRs
    in -16..15. The result lists every frame that took a buffer (closed or
    aborted), the fill_start, col, close and abort transactions in cycle
    order, the events and the counters. A frame that the release spacing
    rule drops keeps its close transaction, marked dropped, and is listed
    with outcome spaced. guard=False leaves the rule to the caller.
    setting (a shape.Setting) gives SHAPE over time, standard order when None.
    """
    return _Receiver(llr_trace, lift, hunt_threshold, guard, setting).run()


def _outcome(table, frame, option, early_stop):
    from nyk import decoder

    columns, channel = frame.variants[option]
    decoded = decoder.decode_fixed(table, columns.reshape(-1).astype(np.int64), frame.rate,
                                   early_stop=early_stop, max_iterations=8,
                                   reference=channel.reshape(-1))
    return {
        "info_bits": np.asarray(decoded.info, dtype=np.uint8),
        "iterations": int(decoded.iterations),
        "uncorrectable": bool(decoded.uncorrectable),
        "corrected": int(decoded.corrected),
        "checked": int(decoded.checked),
    }


def predict(llr_trace, lift, hunt_threshold=6, early_stop=True, guard=True, setting=None):
    """Every closed frame, decoded, in stamp order.

    Fill frames are listed with fill set and delivered clear, because they
    are decoded and checked but leave no beat on m_info. A frame is marked
    unconfirmed when its control word did not confirm its expected rate.
    Frames that the release spacing rule drops are left out. A frame whose
    SHAPE setting the write timing leaves open lists the outcome of every
    other setting in alternatives.
    """
    from nyk import code

    table = code.CodeTable(lift=lift)
    result = []
    for frame in frames(llr_trace, lift, hunt_threshold, guard=guard, setting=setting).closed():
        e = frame.rate
        item = {
            "stamp": frame.stamp,
            "release": frame.stamp + latency(e),
            "rate": e,
            "fill": frame.fill,
            "delivered": not frame.fill,
            "unconfirmed": not frame.confirmed,
            "shaped": frame.options[0][0],
            "prior": frame.options[0][1],
        }
        item.update(_outcome(table, frame, frame.options[0], early_stop))
        item["alternatives"] = [dict(_outcome(table, frame, option, early_stop),
                                     shaped=option[0], prior=option[1])
                                for option in frame.options[1:]]
        result.append(item)
    return result
