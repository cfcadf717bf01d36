import numpy as np

from .tables import PATTERNS, POPCOUNT, frame_beats, quarter_turn, word_fields

HUNT = 0
PROVISIONAL = 1
LOCKED = 2
STATE_NAMES = ("HUNT", "PROVISIONAL", "LOCKED")

DECISION_DELAY = 40
STAGE_PHASE = 28
STAGE_FIX = 63
MISS_LIMIT = 5
RATE_RESET = (8, 8, 0)
SCAN_CHUNK = 8192

# counter order of the register map
CANDIDATES, ACQUISITIONS, FOUND, MISSED, WORD_FAILED, SLIPS_X, SLIPS_Y, LOCKS_LOST = range(8)
EVENT_ACQUIRED, EVENT_LOCK_LOST, EVENT_SLIP, EVENT_HEADER_MISSED = 1, 2, 4, 8


def expected_rate(rate):
    current, next_rate, countdown = rate
    return next_rate if countdown == 0 else current


def advance(rate):
    current, next_rate, countdown = rate
    if countdown > 0:
        return current, next_rate, countdown - 1
    return next_rate, next_rate, 0


class Decision:
    def __init__(self, cycle, kind, position, beat_cycle):
        self.cycle = cycle
        self.kind = kind
        self.position = position        # symbol index of frame symbol 0 in each polarization
        self.beat_cycle = beat_cycle    # cycle of the header's first beat
        self.slot = 2 * (position & 1)
        self.fix = [0, 0]
        self.header_mark = False
        self.slip_mark = [False, False]
        self.acquired = None
        self.events = 0
        self.increments = np.zeros(8, np.int64)
        self.slips = []                 # (polarization, quarter turns, corrected)
        self.word = None
        self.word_accepted = None
        self.match = None
        self.state = None
        self.misses = None
        self.rate = None
        self.quadrant = None


class Tracker:
    """Frame tracker of one epoch over the rotated symbols of its valid beats."""

    def __init__(self, valid_cycles, base_i, base_q, enabled, level, settings, end):
        self.valid_cycles = np.asarray(valid_cycles, np.int64)
        self.base_i = base_i
        self.base_q = base_q
        self.enabled = enabled
        self.level = level
        self.settings = settings
        self.end = end
        beats = len(self.valid_cycles)
        self.positions = max(0, 2 * beats - 15)
        last = (np.arange(self.positions) + 15) >> 1
        self.decision_cycle = self.valid_cycles[last] + DECISION_DELAY if beats else np.zeros(0)
        self.quadrant = [0, 0]
        self.quadrant_steps = [(0, 0, 0)]   # (cycle from, K of X, K of Y)
        self.used = np.zeros((2, beats), np.int64)
        self.decisions = []
        self.agreements = 0             # agreeing positions tested in HUNT
        self.hunted = 0                 # positions tested in HUNT

    # SYMBOLS
    def symbols(self, p, low, high):
        k = np.arange(low, high)
        n = k >> 1
        slot = p + 2 * (k & 1)
        i, q = quarter_turn(self.base_i[n, slot], self.base_q[n, slot], self.used[p, n])
        return i, q, self.level[n]

    def codes(self, p, low, high):
        i, q, a = self.symbols(p, low, high)
        return ((i < 0).astype(np.int64) | ((np.abs(i) > 2 * a).astype(np.int64) << 1)
                | ((q < 0).astype(np.int64) << 2) | ((np.abs(q) > 2 * a).astype(np.int64) << 3))

    def distances(self, p, low, high):
        """Best pattern (tau * 4 + r) and its distance for positions low..high-1."""
        codes = self.codes(p, low, high + 7)
        total = np.zeros((high - low, 8), np.int64)
        for s in range(8):
            total += POPCOUNT[codes[s:s + high - low, None] ^ PATTERNS[p][None, :, s]]
        best = np.argmin(total, axis=1)
        return best, total[np.arange(high - low), best]

    def read_word(self, position, turns):
        soft = []
        for p in range(2):
            i, q, a = self.symbols(p, position + 8, position + 16)
            i, q = quarter_turn(i, q, (-turns[p]) & 3)
            soft.append(np.stack([i, 2 * a - np.abs(i), q, 2 * a - np.abs(q)], axis=1))
        first = np.zeros(32, soft[0].dtype)
        second = np.zeros(32, soft[0].dtype)
        for j in range(32):
            m = j >> 2
            first[j] = soft[m & 1][(m >> 1), j & 3]
            second[j] = soft[m & 1][4 + (m >> 1), j & 3]
        weights = 1 << np.arange(32, dtype=np.int64)
        for bits in ((first + second) < 0, first < 0, second < 0):
            word = int((bits.astype(np.int64) * weights).sum())
            fields = word_fields(word)
            if fields is not None:
                return word, fields
        return None, None

    def examine(self, position):
        cycle = int(self.decision_cycle[position])
        threshold = int(self.settings.threshold[cycle - 2])
        match = []
        for p in range(2):
            best, distance = self.distances(p, position, position + 1)
            pattern, distance = int(best[0]), int(distance[0])
            match.append((pattern >> 2, pattern & 3, distance, distance <= threshold))
        return cycle, match

    # CORRECTIONS
    def correct(self, cycle, amounts):
        if not any(a & 3 for a in amounts):
            return
        self.quadrant = [(self.quadrant[p] + amounts[p]) & 3 for p in range(2)]
        self.quadrant_steps.append((cycle, self.quadrant[0], self.quadrant[1]))
        first = np.searchsorted(self.valid_cycles + STAGE_PHASE, cycle, side="left")
        for p in range(2):
            self.used[p, first:] = np.where(self.enabled[first:], self.quadrant[p], 0)

    # DECISIONS
    def new_decision(self, cycle, kind, position):
        beat = int(self.valid_cycles[position >> 1])
        decision = Decision(cycle, kind, position, beat)
        self.decisions.append(decision)
        return decision

    def finish(self, decision):
        decision.state = self.state
        decision.misses = self.misses
        decision.rate = self.rate
        decision.quadrant = tuple(self.quadrant)

    def hunt(self, after):
        start = int(np.searchsorted(self.decision_cycle, after, side="right"))
        while start < self.positions:
            stop = min(self.positions, start + SCAN_CHUNK)
            cycles = self.decision_cycle[start:stop]
            if cycles[0] >= self.end:
                return None
            best = []
            distance = []
            for p in range(2):
                b, d = self.distances(p, start, stop)
                best.append(b)
                distance.append(d)
            threshold = self.settings.threshold[cycles - 2]
            enabled = self.settings.hunt[cycles - 2].astype(bool)
            agree = (enabled & (distance[0] <= threshold) & (distance[1] <= threshold)
                     & ((best[0] >> 2) == (best[1] >> 2)) & (cycles < self.end))
            for offset in np.flatnonzero(agree):
                self.agreements += 1
                position = start + int(offset)
                turns = [int(best[p][offset]) & 3 for p in range(2)]
                word, fields = self.read_word(position, turns)
                if fields is not None:
                    self.hunted += int(np.sum((enabled & (cycles < self.end))[:offset + 1]))
                    tau = int(best[0][offset]) >> 2
                    match = [(tau, turns[p], int(distance[p][offset]), True) for p in range(2)]
                    return position, int(cycles[offset]), match, word, fields
            self.hunted += int(np.sum(enabled & (cycles < self.end)))
            start = stop
        return None

    def run(self):
        self.state = HUNT
        self.rate = RATE_RESET
        self.misses = 0
        self.after = -1
        plan = None
        while True:
            if self.state == HUNT:
                found = self.hunt(self.after)
                if found is None:
                    break
                position, cycle, match, word, fields = found
                decision = self.new_decision(cycle, "candidate", position)
                decision.match = match
                decision.word = word
                decision.word_accepted = True
                amounts = [(-match[p][1]) & 3 for p in range(2)]
                decision.fix = amounts
                self.correct(cycle, amounts)
                decision.header_mark = True
                decision.increments[CANDIDATES] += 1
                self.rate = fields[:3]
                self.state = PROVISIONAL
                self.misses = 0
                plan = ("known", position + 2 * frame_beats(fields[0]), None, None)
                self.finish(decision)
                continue
            kind, position, pending, rate_index = plan
            if position >= self.positions:
                break
            cycle, match = self.examine(position)
            if cycle >= self.end:
                break
            if self.state == PROVISIONAL:
                confirmed = (match[0][3] and match[1][3] and match[0][1] == 0
                             and match[1][1] == 0 and match[0][0] == match[1][0])
                if not confirmed:
                    decision = self.new_decision(cycle, "not_confirmed", position)
                    decision.match = match
                    self.state = HUNT
                    self.after = cycle
                    self.finish(decision)
                    continue
                decision = self.new_decision(cycle, "confirmed", position)
                decision.match = match
                decision.increments[ACQUISITIONS] += 1
                decision.events |= EVENT_ACQUIRED
                decision.acquired = 1
                self.state = LOCKED
                plan = self.locked_header(decision, position, match, True, False)
                continue
            if kind == "known":
                found = match[0][3] or match[1][3]
                decision = self.new_decision(cycle, "found" if found else "missed", position)
                decision.match = match
                plan = self.locked_header(decision, position, match, found, False)
                continue
            base = pending[0]
            agree = match[0][3] and match[1][3] and match[0][0] == match[1][0]
            if agree:
                word = pending[1]
                if word is not None and word[0] == rate_index:
                    self.rate = word[:3]
                else:
                    self.rate = advance(self.rate)
                decision = self.new_decision(cycle, "search_found", position)
                decision.match = match
                plan = self.locked_header(decision, position, match, True, True)
                continue
            if rate_index < 8:
                plan = ("search", base + 2 * frame_beats(rate_index + 1), pending, rate_index + 1)
                continue
            expected = expected_rate(self.rate)
            self.rate = advance(self.rate)
            missed = base + 2 * frame_beats(expected)
            decision = self.new_decision(cycle, "search_missed", missed)
            plan = self.locked_header(decision, missed, None, False, False)
        return self.decisions

    def locked_header(self, decision, position, match, found, searched):
        """A header in LOCKED: counts, slips, its word and the next position."""
        if found:
            decision.increments[FOUND] += 1
            decision.header_mark = True
            self.misses = 0
        else:
            decision.increments[MISSED] += 1
            decision.events |= EVENT_HEADER_MISSED
            self.misses += 1
        fields = None
        if match is not None:
            turns = [match[p][1] if match[p][3] else 0 for p in range(2)]
            word, fields = self.read_word(position, turns)
            decision.word = word
        agree = (match is not None and match[0][3] and match[1][3]
                 and match[0][0] == match[1][0])
        amounts = [0, 0]
        if agree:
            slip_threshold = int(self.settings.slip_threshold[decision.cycle - 2])
            correct = bool(self.settings.correct[decision.cycle - 2])
            if searched and fields is None:
                correct = False
            for p in range(2):
                turns_p, distance = match[p][1], match[p][2]
                if turns_p and distance <= slip_threshold:
                    decision.increments[SLIPS_X + p] += 1
                    decision.events |= EVENT_SLIP
                    decision.slips.append((p, turns_p, correct))
                    if correct:
                        amounts[p] = (-turns_p) & 3
                        decision.slip_mark[p] = True
        decision.fix = amounts
        self.correct(decision.cycle, amounts)
        if fields is not None and fields[0] == expected_rate(self.rate):
            decision.word_accepted = True
            self.rate = fields[:3]
            plan = ("known", position + 2 * frame_beats(fields[0]), None, None)
        else:
            decision.word_accepted = False
            decision.increments[WORD_FAILED] += 1
            plan = ("search", position + 2 * frame_beats(0), (position, fields), 0)
        if self.misses >= MISS_LIMIT:
            decision.increments[LOCKS_LOST] += 1
            decision.events |= EVENT_LOCK_LOST
            decision.acquired = 0
            decision.kind += "_lock_lost"
            self.state = HUNT
            self.misses = 0
            self.after = decision.cycle
        self.finish(decision)
        return plan
