#!/usr/bin/env python3
"""Check a transmit encoder trace against the reference model and the framing rules."""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

RATE_MAX = 8
RATE_RESET = 8
VALID_RISE_LIMIT = 64


def frame_period(rate):
    return 456 + 16 * rate


def frame_beats(rate, lift):
    return 8 + (28 + rate) * lift // 16


class Trace:
    def __init__(self, path):
        self.rows = []
        with open(path) as handle:
            for line in handle:
                if line.startswith("#"):
                    continue
                f = line.split()
                self.rows.append(dict(
                    cycle=int(f[0]), rst=int(f[1]), tvalid=int(f[2]), tready=int(f[3]),
                    tlast=int(f[4]), tdata=int(f[5], 16), valid=int(f[6]), data=int(f[7], 16),
                    tx_rate=int(f[8]), tx_next=int(f[9]), tx_pending=int(f[10]),
                    ev_sent=int(f[11]), ev_fill=int(f[12]), ev_error=int(f[13]),
                    forced=int(f[14]), forced_rate=int(f[15]), peer=int(f[16]),
                    our_request=int(f[17]), tuser=int(f[18]) if len(f) > 18 else 0))

    def segments(self):
        """Yield row lists between resets, starting at the first cycle after rst falls."""
        current = None
        for row in self.rows:
            if row["rst"]:
                if current:
                    yield current
                current = []
            elif current is not None:
                current.append(row)
        if current:
            yield current


class Checker:
    def __init__(self, lift, nyk):
        self.lift = lift
        self.nyk = nyk
        self.table = nyk.code.CodeTable(lift)
        self.errors = []
        self.stats = dict(data=0, fill=0, framing_errors=0, rate_changes=0, segments=0)
        self.marks = dict(marks=0, cuts=0, mid_word_cuts=0, discard_ends=0, with_tlast=0)

    def error(self, text):
        if len(self.errors) < 30:
            print("ERROR", text)
        self.errors.append(text)

    # INPUT FRAMING
    def info_frames(self, rows):
        """Apply the tlast and start-mark rules to the accepted beats.

        Returns the complete frames and the cycles of the beats that count a
        framing error.
        """
        beats_per_frame = 24 * self.lift // 64
        beats_per_word = max(self.lift, 64) // 64
        frames = []
        error_beats = []
        beats = []
        discarding = False
        for row in rows:
            if not (row["tvalid"] and row["tready"]):
                continue
            error = False
            if row["tuser"]:
                self.marks["marks"] += 1
                if discarding:
                    self.marks["discard_ends"] += 1
                    discarding = False
                elif beats:
                    self.marks["cuts"] += 1
                    if len(beats) % beats_per_word:
                        self.marks["mid_word_cuts"] += 1
                    error = True
                if row["tlast"]:
                    self.marks["with_tlast"] += 1
                beats = []
            if discarding:
                if row["tlast"]:
                    discarding = False
                continue
            beats.append(row["tdata"])
            if len(beats) == beats_per_frame:
                if row["tlast"]:
                    bits = np.array([(word >> j) & 1 for word in beats for j in range(64)],
                                    dtype=np.uint8)
                    frames.append((row["cycle"], bits))
                else:
                    error = True
                    discarding = True
                beats = []
            elif row["tlast"]:
                error = True
                beats = []
            if error:
                error_beats.append(row["cycle"])
        return frames, error_beats

    # LINE FRAMES
    def line_frames(self, rows):
        by_cycle = {row["cycle"]: row for row in rows}
        first = rows[0]["cycle"]
        valid_cycles = [row["cycle"] for row in rows if row["valid"]]
        if not valid_cycles:
            self.error("m_code_valid never rose")
            return []
        if valid_cycles[0] - first >= VALID_RISE_LIMIT:
            self.error(f"m_code_valid rose {valid_cycles[0] - first} cycles after reset")
        frames = []
        start = valid_cycles[0]
        last = rows[-1]["cycle"]
        while True:
            if start + 8 > last:
                break
            header = 0
            for k in range(8):
                row = by_cycle[start + k]
                if not row["valid"]:
                    self.error(f"header beat {k} of frame at {start} not valid")
                header |= row["data"] << (16 * k)
            align = header & ((1 << 64) - 1)
            if align == self.nyk.header.ALIGN_WORD:
                fill = False
            elif align == self.nyk.header.ALIGN_WORD ^ ((1 << 64) - 1):
                fill = True
            else:
                self.error(f"frame at {start}: bad alignment word {align:016x}")
                break
            word1 = (header >> 64) & 0xFFFFFFFF
            word2 = (header >> 96) & 0xFFFFFFFF
            if word1 != word2:
                self.error(f"frame at {start}: control word copies differ")
            control = self.nyk.header.parse_control_word(word1)
            if control is None:
                self.error(f"frame at {start}: invalid control word {word1:08x}")
                break
            rate = control["current"]
            beats = frame_beats(rate, self.lift)
            period = frame_period(rate)
            if start + period > last:
                break
            code = []
            for k in range(beats):
                row = by_cycle[start + k]
                if not row["valid"]:
                    self.error(f"frame at {start}: beat {k} not valid")
                code.append(row["data"])
            for k in range(beats, period):
                if by_cycle[start + k]["valid"]:
                    self.error(f"frame at {start}: valid high in idle beat {k}")
                    break
            line_bits = np.array([(word >> j) & 1 for word in code[8:] for j in range(16)],
                                 dtype=np.uint8)
            bits = line_bits ^ self.nyk.header.scrambler_bits(len(line_bits))
            frames.append(dict(start=start, fill=fill, control=control, bits=bits))
            start += period
        return frames

    # RATE POLICY
    def check_rates(self, frames, rows, decision_of):
        by_cycle = {row["cycle"]: row for row in rows}
        state = dict(current=RATE_RESET, next=RATE_RESET, countdown=0, pending=False)
        for frame in frames:
            control = frame["control"]
            decision = by_cycle.get(decision_of(frame))
            if decision is None:
                continue
            target = decision["forced_rate"] if decision["forced"] else decision["peer"]
            current = state["next"] if state["pending"] and state["countdown"] == 0 else \
                state["current"]
            if state["pending"] and state["countdown"] > 0:
                expect = (current, state["next"], state["countdown"] - 1, True)
            elif target != current and target <= RATE_MAX:
                expect = (current, target, 3, True)
                self.stats["rate_changes"] += 1
            else:
                expect = (current, current, 0, False)
            seen = (control["current"], control["next"], control["countdown"],
                    control["next"] != control["current"])
            if seen != expect:
                self.error(f"frame at {frame['start']}: control {seen} expected {expect}")
            if control["request"] != decision["our_request"]:
                self.error(f"frame at {frame['start']}: request {control['request']} "
                           f"expected {decision['our_request']}")
            status = by_cycle.get(frame["start"])
            if status and (status["tx_rate"], status["tx_next"], status["tx_pending"]) != \
                    (seen[0], seen[1], int(seen[3])):
                self.error(f"frame at {frame['start']}: status pins disagree with the header")
            state = dict(current=seen[0], next=seen[1], countdown=seen[2], pending=seen[3])

    def run_segment(self, rows):
        self.stats["segments"] += 1
        for row in rows:
            if row["tready"] and row["rst"]:
                self.error(f"tready high in reset at {row['cycle']}")
        infos, error_beats = self.info_frames(rows)
        framing_errors = len(error_beats)
        frames = self.line_frames(rows)
        events = [row["cycle"] for row in rows if row["ev_sent"] or row["ev_fill"]]
        if len(frames) == 0 or not events:
            self.error("no frame in segment")
            return
        lead = frames[0]["start"] - events[0]
        for frame, event in zip(frames, events):
            if frame["start"] - event != lead:
                self.error(f"frame at {frame['start']}: event pulse not at its fixed lead")
                break
        kinds = [row["ev_fill"] for row in rows if row["ev_sent"] or row["ev_fill"]]
        for frame, fill_event in zip(frames, kinds):
            if frame["fill"] != bool(fill_event):
                self.error(f"frame at {frame['start']}: event kind disagrees with the header")

        seen_errors = sum(row["ev_error"] for row in rows)
        if seen_errors != framing_errors:
            self.error(f"framing errors: counted {seen_errors}, expected {framing_errors}")
        # Each error pulse follows the beat that counts it by one cycle
        error_cycles = [row["cycle"] for row in rows if row["ev_error"]]
        expected_cycles = [cycle + ERROR_DELAY for cycle in error_beats]
        for seen, expected in zip(error_cycles, expected_cycles):
            if seen != expected:
                self.error(f"framing error pulse at {seen}, expected at {expected}")
                break
        self.stats["framing_errors"] += framing_errors

        # An information frame can open a frame whose first line beat comes
        # READY_DELAY cycles after its tlast, and at most one frame is made ready
        # every ENCODE_SPACING cycles.
        ready = []
        for completed, _ in infos:
            earliest = completed + READY_DELAY
            if ready:
                earliest = max(earliest, ready[-1] + ENCODE_SPACING)
            ready.append(earliest)

        # The first frame after reset is a fill frame that opens the fill sequence
        first = frames[0]
        first_beat = sum(int(b) << j for j, b in enumerate(first["bits"][:64]))
        if not first["fill"] or first_beat != FIRST_FILL_BEAT:
            self.error(f"first frame at {first['start']}: fill {first['fill']}, first "
                       f"information beat {first_beat:016x}, expected {FIRST_FILL_BEAT:016x}")

        # Code bits
        next_info = 0
        fill_source = self.nyk.encoder.FillSequence()
        for frame in frames:
            rate = frame["control"]["current"]
            syndrome = self.table.syndrome(frame["bits"], rate)
            if np.any(syndrome):
                self.error(f"frame at {frame['start']}: nonzero syndrome, weight "
                           f"{int(syndrome.sum())}")
            info = frame["bits"][:24 * self.lift]
            if frame["fill"]:
                self.stats["fill"] += 1
                payload = fill_source.payload(self.lift)
                if not np.array_equal(info, payload):
                    self.error(f"fill frame at {frame['start']}: information bits differ "
                               "from the fill sequence")
                elif not np.array_equal(frame["bits"],
                                        self.nyk.encoder.encode(self.table, payload, rate)):
                    self.error(f"fill frame at {frame['start']}: parity differs from the model")
                if next_info < len(infos) and ready[next_info] <= frame["start"]:
                    self.error(f"fill frame at {frame['start']} while the frame completed at "
                               f"{infos[next_info][0]} was ready at {ready[next_info]}")
                continue
            self.stats["data"] += 1
            if next_info >= len(infos):
                self.error(f"data frame at {frame['start']} without an information frame")
                continue
            completed, expected = infos[next_info]
            next_info += 1
            if ready[next_info - 1] > frame["start"]:
                self.error(f"data frame at {frame['start']} sent before its ready time "
                           f"{ready[next_info - 1]} (tlast at {completed})")
            if not np.array_equal(info, expected):
                self.error(f"data frame at {frame['start']}: information bits differ")
            elif not np.array_equal(frame["bits"], self.nyk.encoder.encode(self.table, expected, rate)):
                self.error(f"data frame at {frame['start']}: parity differs from the model")
        self.check_rates(frames, rows, lambda frame: frame["start"] - lead - 1)


READY_DELAY = 200
ERROR_DELAY = 1
FIRST_FILL_BEAT = 0x07C03FF0007C0000
ENCODE_SPACING = 193


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--lift", type=int, default=256)
    parser.add_argument("--model", default=os.path.join(ROOT, "model"))
    args = parser.parse_args()
    sys.path.insert(0, args.model)
    import nyk.code  # noqa: E402
    import nyk.encoder  # noqa: E402
    import nyk.header  # noqa: E402

    checker = Checker(args.lift, nyk)
    trace = Trace(args.trace)
    for rows in trace.segments():
        checker.run_segment(rows)
    print("stats", checker.stats)
    print("start marks", checker.marks)
    if checker.stats["data"] < 10 or checker.stats["fill"] < 3:
        checker.error("too few frames of each kind to mean anything")
    cases = ["cuts", "discard_ends", "with_tlast"] + (["mid_word_cuts"] if args.lift > 64 else [])
    if any(checker.marks[case] < 2 for case in cases):
        checker.error(f"start-mark cases not reached twice each: {checker.marks}")
    if checker.errors:
        print(f"FAIL {len(checker.errors)} errors")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
