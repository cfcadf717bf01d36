#!/usr/bin/env python3
"""Reference of the frame tracker at the ports of nyk_cpr_frame, cycle by cycle."""
import argparse
import sys
from collections import Counter

ALIGN_WORD = 0x4333BB8682D831EA
HUNT, PROVISIONAL, LOCKED = 0, 1, 2
RATE_MAX = 8
MISS_LIMIT = 5
AGE_MAX = 63
STAGES = 7  # rot_data of a position's last beat to its decision pulse

OUTPUTS = ("decision_valid", "fix_x", "fix_y", "header_age", "header_slot", "mark_header",
           "mark_slip_x", "mark_slip_y", "acquired_set", "acquired_clear", "event_candidate",
           "event_acquired", "event_found", "event_missed", "event_word_failed", "event_slip_x",
           "event_slip_y", "event_lock_lost", "state", "misses", "rate")


def frame_beats(rate):
    return 456 + 16 * rate


def crc16(payload):
    crc = 0xFFFF
    for j in range(16):
        feedback = ((payload >> j) & 1) ^ (crc >> 15)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x1021
    return crc ^ 0x5A5A


def word_is_valid(word):
    current, following, request = word & 0xF, (word >> 4) & 0xF, (word >> 10) & 0xF
    return (crc16(word & 0xFFFF) == word >> 16 and current <= RATE_MAX
            and following <= RATE_MAX and request <= RATE_MAX)


def quarter_turn_bits(nibble):
    """(sI, aI, sQ, aQ) -> (not sQ, aQ, sI, aI), bit 0 being sI."""
    s_i, a_i, s_q, a_q = [(nibble >> k) & 1 for k in range(4)]
    return (1 - s_q) | (a_q << 1) | (s_i << 2) | (a_i << 3)


def build_patterns():
    """patterns[p][(r, tau)]: 32 bits of polarization p, tau 0 data and 1 fill."""
    patterns = [{}, {}]
    for polarization in range(2):
        for tau in range(2):
            word = ALIGN_WORD ^ (0xFFFFFFFFFFFFFFFF if tau else 0)
            for turns in range(4):
                bits = 0
                for k in range(8):
                    nibble = (word >> (4 * (2 * k + polarization))) & 0xF
                    for _ in range(turns):
                        nibble = quarter_turn_bits(nibble)
                    bits |= nibble << (4 * k)
                patterns[polarization][(turns, tau)] = bits
    return patterns


PATTERNS = build_patterns()


def signed8(value):
    return value - 256 if value & 0x80 else value


class Beat:
    def __init__(self, cycle, data, level):
        self.cycle = cycle
        self.level = level
        self.symbols = []
        for slot in range(4):
            word = (data >> (16 * slot)) & 0xFFFF
            self.symbols.append((signed8(word & 0xFF), signed8(word >> 8)))

    def soft(self, slot, turns):
        """Soft values (sI, aI, sQ, aQ) of a symbol turned back by turns quarter turns."""
        value_i, value_q = self.symbols[slot]
        for _ in range(turns):
            value_i, value_q = value_q, -value_i
        double = 2 * self.level
        return (value_i, double - abs(value_i), value_q, double - abs(value_q))


def hard(values):
    return sum(1 << k for k, value in enumerate(values) if value < 0)


class Tracker:
    def __init__(self):
        self.coverage = Counter()
        self.reset()

    def reset(self):
        self.beats = []
        self.state = HUNT
        self.rate = (8, 8, 0)  # CURRENT, NEXT, COUNTDOWN
        self.misses = 0
        self.header = None  # (start beat, slot) of the last header
        self.searching = False
        self.pending = None  # word of a searched frame's header

    # POSITIONS
    def symbol(self, start, slot, m):
        """(beat, slot) of frame symbol m of a header starting at beat start, slot 0 or 2."""
        pair = 2 * start + slot // 2 + m // 2
        return self.beats[pair // 2], 2 * (pair % 2) + m % 2

    def evaluate(self, start, slot, threshold, read_always=False):
        result = {"start": start, "slot": slot, "match": [None, None], "near": [0, 0]}
        for polarization in range(2):
            bits = 0
            for k in range(8):
                beat, where = self.symbol(start, slot, 2 * k + polarization)
                bits |= hard(beat.soft(where, 0)) << (4 * k)
            found = []
            for key, pattern in PATTERNS[polarization].items():
                distance = bin(bits ^ pattern).count("1")
                if distance <= threshold:
                    found.append((key[0], key[1], distance))
                if distance <= 6:
                    result["near"][polarization] = key[0]
            if len(found) > 1:
                raise SystemExit(f"FAIL: two patterns match at beat {start}, slot {slot}")
            if found:
                result["match"][polarization] = found[0]
        match_x, match_y = result["match"]
        result["found"] = match_x is not None or match_y is not None
        result["agree"] = (match_x is not None and match_y is not None
                           and match_x[1] == match_y[1])
        result["turns"] = [m[0] if m is not None else 0 for m in result["match"]]
        # A polarization that did not match is read at rotation 0
        read = result["found"] or read_always
        result["word"] = self.read_word(start, slot, result["turns"]) if read else None
        return result

    def read_word(self, start, slot, turns):
        copies = []
        for base in (16, 24):
            values = []
            for j in range(32):
                m = base + j // 4
                beat, where = self.symbol(start, slot, m)
                values.append(beat.soft(where, turns[m % 2])[j % 4])
            copies.append(values)
        if any(value == 0 and turns[(16 + j // 4) % 2] for j, value in enumerate(copies[0])):
            self.coverage["word_boundary_turned"] += 1
        combined = [a + b for a, b in zip(*copies)]
        for values in (combined, copies[0], copies[1]):
            word = sum(1 << j for j, value in enumerate(values) if value < 0)
            if word_is_valid(word):
                return word
        return None

    # RATE STATE
    def expected(self, rate=None):
        current, following, countdown = rate or self.rate
        return following if countdown == 0 else current

    def advance(self):
        current, following, countdown = self.rate
        if countdown > 0:
            self.rate = (current, following, countdown - 1)
        else:
            self.rate = (following, following, 0)

    @staticmethod
    def fields(word):
        return (word & 0xF, (word >> 4) & 0xF, (word >> 8) & 0x3)

    # DECISION
    def decide(self, cycle, settings):
        """Decisions of the newest beat, its pulse held in cycle."""
        threshold, slip_threshold, hunt, correct = settings
        out = dict.fromkeys(OUTPUTS, 0)
        last = len(self.beats) - 1

        def age_of(start):
            return min(cycle - self.beats[start].cycle, AGE_MAX)

        if self.state == HUNT:
            for slot in (2, 0):
                start = last - 7 - slot // 2
                if start < 0:
                    continue
                result = self.evaluate(start, slot, threshold)
                if not (result["agree"] and result["word"] is not None):
                    continue
                if not hunt:
                    self.coverage["candidate_blocked"] += 1
                    return out
                self.coverage["candidate"] += 1
                self.coverage[f"candidate_fill{result['match'][0][1]}"] += 1
                self.coverage[f"candidate_turns_x{result['turns'][0]}"] += 1
                self.coverage[f"candidate_turns_y{result['turns'][1]}"] += 1
                self.coverage[f"candidate_slot{slot}"] += 1
                out.update(decision_valid=1, event_candidate=1, mark_header=1,
                           header_slot=slot // 2, header_age=age_of(start),
                           fix_x=(-result["turns"][0]) % 4, fix_y=(-result["turns"][1]) % 4)
                self.state = PROVISIONAL
                self.header = (start, slot)
                self.searching = False
                self.rate = self.fields(result["word"])
                return out
            return out

        start, slot = self.header
        tested = None
        if not self.searching:
            position = start + frame_beats(self.rate[0])
            if position + 7 + slot // 2 == last:
                tested = (position, None)
        elif self.state == LOCKED:
            for rate in range(RATE_MAX + 1):
                position = start + frame_beats(rate)
                if position + 7 + slot // 2 == last:
                    tested = (position, rate)
        if tested is None:
            return out
        position, search_rate = tested
        result = self.evaluate(position, slot, threshold, search_rate is None)

        if self.state == PROVISIONAL:
            out.update(decision_valid=1, header_slot=slot // 2, header_age=age_of(position))
            if result["agree"] and result["turns"] == [0, 0]:
                self.coverage["acquired"] += 1
                out.update(acquired_set=1, event_acquired=1)
                self.state = LOCKED
                self.found(out, result, False, correct, slip_threshold)
            else:
                self.coverage["confirmation_failed"] += 1
                self.state = HUNT
            return out

        if search_rate is None:
            out.update(decision_valid=1, header_slot=slot // 2, header_age=age_of(position))
            if result["found"]:
                if not result["agree"]:
                    self.coverage["found_one_polarization"] += 1
                self.found(out, result, False, correct, slip_threshold)
            else:
                self.coverage["missed_known"] += 1
                if result["near"] != [0, 0]:
                    self.coverage["missed_near_turns"] += 1
                self.missed(out, position, result)
            return out

        if result["agree"]:
            out.update(decision_valid=1, header_slot=slot // 2, header_age=age_of(position))
            self.coverage["search_found"] += 1
            if search_rate != self.expected():
                self.coverage["search_found_other_rate"] += 1
            if self.pending is not None and self.fields(self.pending)[0] == search_rate:
                self.coverage["pending_accepted"] += 1
                self.rate = self.fields(self.pending)
            else:
                self.advance()
            self.found(out, result, True, correct, slip_threshold)
        elif search_rate == RATE_MAX:
            missed_at = start + frame_beats(self.expected())
            out.update(decision_valid=1, header_slot=slot // 2, header_age=age_of(missed_at))
            self.coverage["missed_search"] += 1
            self.advance()
            self.missed(out, missed_at, None)
        return out

    def found(self, out, result, searched, correct, slip_threshold):
        out.update(event_found=1, mark_header=1)
        self.misses = 0
        word = result["word"]
        for polarization, name in ((0, "x"), (1, "y")):
            match = result["match"][polarization]
            if not (result["agree"] and match[0] != 0 and match[2] <= slip_threshold):
                continue
            out[f"event_slip_{name}"] = 1
            self.coverage[f"slip_{name}{match[0]}"] += 1
            if correct and (not searched or word is not None):
                out[f"fix_{name}"] = (-match[0]) % 4
                out[f"mark_slip_{name}"] = 1
            else:
                self.coverage["slip_uncorrected_disabled" if not correct
                              else "slip_uncorrected_word"] += 1
                if correct and self.other_reading_valid(result):
                    self.coverage["slip_uncorrected_other_reading"] += 1
        if out["event_slip_x"] and out["event_slip_y"]:
            self.coverage["slip_both"] += 1
        if self.take_word(out, word):
            self.coverage["word_accepted"] += 1
        else:
            self.coverage["word_failed"] += 1
        self.header = (result["start"], result["slot"])

    def other_reading_valid(self, result):
        """The word of a searched header is valid with a polarization at rotation 0."""
        turns = result["turns"]
        readings = ([turns[0], 0], [0, turns[1]], [0, 0])
        return any(self.read_word(result["start"], result["slot"], reading) is not None
                   for reading in readings if reading != turns)

    def take_word(self, out, word):
        """Accept a header's word, or count it as failed and search the next frame."""
        if word is not None and self.fields(word)[0] == self.expected():
            self.rate = self.fields(word)
            self.searching = False
            if self.rate[2] > 0:
                self.coverage["countdown"] += 1
            return True
        out["event_word_failed"] = 1
        self.searching = True
        self.pending = word
        return False

    def missed(self, out, position, result):
        """A missed header, with the word read at a known position (result) or none after a search."""
        out["event_missed"] = 1
        self.misses += 1
        if result is not None and self.take_word(out, result["word"]):
            self.coverage["missed_word_accepted"] += 1
        elif result is not None:
            self.coverage["missed_word_failed"] += 1
            if result["word"] is not None:
                self.coverage["missed_word_pending"] += 1
        else:
            self.take_word(out, None)
        if self.misses == MISS_LIMIT:
            self.coverage["lock_lost"] += 1
            out.update(event_lock_lost=1, acquired_clear=1)
            self.state = HUNT
            self.misses = 0
            return
        self.header = (position, self.header[1])


def read_inputs(path):
    cycles = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            cycles.append({
                "rst": int(fields[1]), "valid": int(fields[2]), "data": int(fields[3], 16),
                "level": int(fields[4]),
                "settings": (int(fields[5]), int(fields[6]), int(fields[7]), int(fields[8])),
            })
    return cycles


def run(cycles):
    """Expected outputs of every cycle, and the behaviours met."""
    tracker = Tracker()
    taken = {}  # beats on rot_data since the last reset, by cycle, until decided
    expected = []
    for cycle, inputs in enumerate(cycles):
        out = None
        beat_cycle = cycle - STAGES
        if beat_cycle in taken:
            tracker.beats.append(taken.pop(beat_cycle))
            settings = cycles[cycle - 1]["settings"]
            out = tracker.decide(cycle, settings)
        if out is None:
            out = dict.fromkeys(OUTPUTS, 0)
        out.update(state=tracker.state, misses=tracker.misses, rate=tracker.rate[0])
        if out["header_age"] > 15:
            tracker.coverage["header_age_long"] += 1
        if out["header_age"] == AGE_MAX:
            tracker.coverage["header_age_saturated"] += 1
        expected.append(out)
        if inputs["rst"]:
            tracker.reset()
            taken.clear()
        elif inputs["valid"]:
            taken[cycle] = Beat(cycle, inputs["data"], inputs["level"])
    return expected, tracker.coverage


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("inputs")
    parser.add_argument("--out", help="write the expected outputs in the trace format")
    args = parser.parse_args()
    expected, coverage = run(read_inputs(args.inputs))
    if args.out:
        with open(args.out, "w") as handle:
            for cycle, out in enumerate(expected):
                handle.write(" ".join([str(cycle)] + [str(out[name]) for name in OUTPUTS]) + "\n")
    for name in sorted(coverage):
        print(f"{name} {coverage[name]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
