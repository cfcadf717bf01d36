#!/usr/bin/env python3
"""LLR line stimulus and expected transactions of one nyk_sync unit case."""
import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "model"))

from nyk import code, encoder, header, receiver  # noqa: E402

HEADER_BITS = 128
ALIGN_BITS = 64
TAIL_CYCLES = 400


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
    """Transmitted pieces (frames and noise) as clean LLRs, with error injection."""

    def __init__(self, table, rng):
        self.table = table
        self.lift = table.lift
        self.rng = rng
        self.pieces = []    # (kind, llr array, rate)
        self.frame_pieces = []
        self.fill_flags = []
        self.sent_from = None       # first frame to be delivered, for the sent-frame check
        self.peer_sequence = None   # peer requests the case is built to produce
        self.check_second = False   # compare the second-buffer copies with the stream
        self.forged = []            # frames whose forged word must confirm them

    def clean(self, bits):
        magnitude = self.rng.integers(1, 16, bits.size)
        llr = np.where(bits == 0, magnitude, -magnitude).astype(np.int64)
        llr[(bits == 1) & (self.rng.random(bits.size) < 0.05)] = -16
        return llr

    def noise(self, nbits):
        bits = self.rng.integers(0, 2, nbits).astype(np.uint8)
        self.pieces.append(["noise", self.clean(bits), 8])

    def noise_frames(self, count):
        beats = receiver.frame_beats(8, self.lift)
        for _ in range(count):
            self.noise(16 * beats)

    def align_to(self, lane):
        """Noise so that the next piece starts at this lane of a beat."""
        length = sum(piece[1].size for piece in self.pieces)
        self.noise(16 + (lane - length) % 16)

    def frames(self, rates, fills=None, requests=None, words=None):
        fills = fills or [False] * len(rates)
        words = words or rate_plan(rates, requests)
        first = len(self.frame_pieces)
        for e, fill, word in zip(rates, fills, words):
            info = None if fill else self.rng.integers(0, 2, 24 * self.lift).astype(np.uint8)
            bits = np.asarray(encoder.frame_bits(self.table, info, e, word), dtype=np.uint8)
            self.frame_pieces.append(len(self.pieces))
            self.fill_flags.append(bool(fill))
            self.pieces.append(["frame", self.clean(bits), e])
        return list(range(first, len(self.frame_pieces)))

    def llr(self, frame):
        return self.pieces[self.frame_pieces[frame]][1]

    def header_after(self):
        """A copy of the last frame's header, so that the line goes on past that frame."""
        last = self.pieces[self.frame_pieces[-1]]
        self.pieces.append(["header", last[1][:HEADER_BITS].copy(), last[2]])

    # ERROR INJECTION
    def plant_align(self, frame, rate):
        """A good alignment word inside a frame where a frame of this rate would end."""
        at = 16 * receiver.frame_beats(rate, self.lift)
        align = np.array([(header.ALIGN_WORD >> j) & 1 for j in range(ALIGN_BITS)], dtype=np.uint8)
        self.llr(frame)[at:at + ALIGN_BITS] = self.clean(align)

    def flip(self, frame, positions):
        llr = self.llr(frame)
        llr[positions] = -np.maximum(llr[positions], -15)

    def align_distance(self, frame, count):
        self.flip(frame, self.rng.choice(ALIGN_BITS, count, replace=False))

    def spoil_copy(self, frame, copy, bits=1, magnitude=None):
        chosen = self.rng.choice(32, bits, replace=False)
        positions = ALIGN_BITS + 32 * (copy - 1) + chosen
        self.flip(frame, positions)
        if magnitude is not None:
            llr = self.llr(frame)
            llr[positions] = np.sign(llr[positions]) * magnitude
        return chosen

    def fail_control(self, frame):
        bit = int(self.rng.integers(0, 32))
        self.flip(frame, [ALIGN_BITS + bit, ALIGN_BITS + 32 + bit])

    def zero(self, frame, first=0, last=None):
        llr = self.llr(frame)
        llr[first:last] = 0

    def slip(self, frame, at, count):
        piece = self.pieces[self.frame_pieces[frame]]
        if count > 0:
            extra = self.clean(self.rng.integers(0, 2, count).astype(np.uint8))
            piece[1] = np.concatenate([piece[1][:at], extra, piece[1][at:]])
        else:
            piece[1] = np.concatenate([piece[1][:at], piece[1][at - count:]])

    # TIMING
    def trace(self, gaps=0.0):
        """(cycle, lanes) of every valid beat; at a small Z each piece keeps a full frame period."""
        llr = np.concatenate([piece[1] for piece in self.pieces])
        beats = llr.size // 16
        lanes = llr[:16 * beats].reshape(beats, 16)
        owner = np.zeros(llr.size, dtype=np.int64)
        position = 0
        for index, piece in enumerate(self.pieces):
            owner[position:position + piece[1].size] = index
            position += piece[1].size
        trace = []
        if self.lift == 256:
            return [(b, lanes[b].tolist()) for b in range(beats)]
        period = 456 + 16 * 8 + 4
        b = 0
        last_end = None
        while b < beats:
            index = owner[16 * b]
            group = [b]
            while group[-1] + 1 < beats and owner[16 * (group[-1] + 1)] == index:
                group.append(group[-1] + 1)
            offsets = []
            cycle = 0
            for _ in group:
                offsets.append(cycle)
                cycle += 1 + (int(self.rng.random() < gaps) * int(self.rng.integers(1, 4)))
            if last_end is None:
                start = 0
            else:
                start = max(last_end + 1, last_end + period - offsets[-1])
            for beat, offset in zip(group, offsets):
                trace.append((start + offset, lanes[beat].tolist()))
            last_end = start + offsets[-1]
            b = group[-1] + 1
        return trace


def build_case(name, lift, rng):
    table = code.CodeTable(lift=lift)
    line = Line(table, rng)
    threshold = 6
    gaps = 0.0

    if name == "lock":
        line.noise(1000 + 5)
        rates = [8] * 5 + [0] * 5 + [4] * 5 + [2] * 4 + [6] * 5
        fills = [k % 4 == 2 for k in range(len(rates))]
        requests = [8] * 6 + [3] * 4 + [5, 5, 3, 3, 3, 3] + [7] * 8
        line.frames(rates, fills, requests)

    elif name == "offsets":
        for lane in range(16):
            line.align_to(lane)
            line.noise(16 * 7)
            line.frames([lane % 9] * 5, [False, True, False, False, True], [lane % 9] * 5)
            line.noise_frames(7)

    elif name == "align":
        line.noise(333)
        frames = line.frames([3] * 34, [k in (8, 9, 20) for k in range(34)])
        line.align_distance(frames[4], 6)
        line.align_distance(frames[5], 7)
        line.align_distance(frames[8], 6)
        line.align_distance(frames[9], 7)
        for k in (11, 12, 13, 14):
            line.align_distance(frames[k], 20 + k)
        for k in (18, 19, 20, 21, 22):
            line.align_distance(frames[k], 10 + 2 * k % 20)

    elif name == "control":
        line.noise(77)
        rates = [5] * 30
        words = rate_plan(rates)
        payload = 5 | (5 << 4) | (3 << 14) | (8 << 10)
        words[20] = payload | (header.crc16(payload) << 16)
        words[24] = header.control_word(7, 7, 0, 8)
        frames = line.frames(rates, [k == 16 for k in range(30)], words=words)
        line.spoil_copy(frames[4], 1, bits=3)
        line.spoil_copy(frames[5], 2, bits=3)
        line.fail_control(frames[7])
        line.spoil_copy(frames[9], 1, bits=1, magnitude=2)
        line.spoil_copy(frames[9], 2, bits=1, magnitude=2)
        line.spoil_copy(frames[11], 1, bits=2, magnitude=15)
        line.fail_control(frames[13])
        line.align_distance(frames[13], 15)
        line.fail_control(frames[16])
        line.fail_control(frames[26])
        line.fail_control(frames[27])

    elif name == "announce":
        line.noise(200)
        rates = [8] * 8 + [0] * 8 + [8] * 8 + [4] * 6 + [6] + [4] * 5 + [6] * 6 + [2] + [6] * 6
        words = rate_plan(rates)
        # Unannounced steps at frames 30 and 42, each frame carrying its own rate
        words[26:30] = [header.control_word(4, 4, 0, 8)] * 4
        words[30] = header.control_word(6, 6, 0, 8)
        words[38:42] = [header.control_word(6, 6, 0, 8)] * 4
        words[42] = header.control_word(2, 2, 0, 8)
        frames = line.frames(rates, words=words)
        # Every announcement and the first header of the new rate are lost
        for k in list(range(4, 9)) + list(range(12, 17)) + list(range(20, 25)):
            line.fail_control(frames[k])

    elif name == "slip":
        line.noise(500)
        frames = line.frames([8] * 34)
        line.slip(frames[5], 700, 16)
        # The early slip's first header after the loss is spoilt so that no
        # header sits between the fifth missed header and the loss decision.
        line.slip(frames[20], 900, -16)
        line.fail_control(frames[25])

    elif name == "fill":
        line.noise(901)
        rates = [1] * 24
        fills = [k % 3 != 0 for k in range(24)]
        frames = line.frames(rates, fills)
        for k in (5, 8, 12):
            line.fail_control(frames[k])
        line.align_distance(frames[10], 40)
        line.align_distance(frames[11], 30)
        line.fail_control(frames[11])

    elif name == "zero":
        line.noise(64)
        frames = line.frames([7] * 24)
        for k in range(6, 13):
            line.zero(frames[k])
        line.zero(frames[16], 600)
        line.zero(frames[17])

    elif name == "threshold_low":
        threshold = 2
        line.noise(48)
        frames = line.frames([0] * 20)
        for k, distance in ((4, 2), (5, 3), (7, 62), (8, 1), (12, 3), (13, 3)):
            line.align_distance(frames[k], distance if distance < 32 else 64 - distance)

    elif name == "threshold_high":
        threshold = 12
        line.noise(1111)
        frames = line.frames([2] * 20, [k == 9 for k in range(20)])
        for k, distance in ((0, 12), (4, 12), (5, 13), (9, 11), (10, 30)):
            line.align_distance(frames[k], distance)

    elif name == "gaps":
        gaps = 0.15
        line.noise(12)
        rates = [0] * 6 + [8] * 6 + [3] * 6
        frames = line.frames(rates, [k % 5 == 3 for k in range(18)])
        line.fail_control(frames[8])
        line.fail_control(frames[13])

    elif name == "announce_lost":
        # Every announcement of a step lost, then also the new frame's control word, then
        # also its alignment word
        line.noise(300)
        rates = [8] * 7 + [2] * 7 + [6] * 7 + [0] * 7 + [4] * 7
        words = rate_plan(rates)
        frames = line.frames(rates, [k in (9, 24) for k in range(len(rates))], words=words)
        for step, lose_new in ((7, None), (14, "control"), (21, "header"), (28, "header")):
            for k in range(step - 4, step):
                line.fail_control(frames[k])
            if lose_new is not None:
                line.fail_control(frames[step])
            if lose_new == "header":
                line.align_distance(frames[step], 20)
        line.header_after()
        line.noise(16 * 40)
        line.sent_from = 2

    elif name == "false_pass":
        # Control words with a valid CRC but an unexpected CURRENT or a stray REQUEST
        line.noise(150)
        rates = [5] * 48
        requests = [4] * 48
        for k in (16, 20, 21, 24, 25, 26, 30, 31, 33, 40, 41, 42):
            requests[k] = 7 if k < 30 else 6 if k < 40 else 3
        words = rate_plan(rates, requests)
        for k, current in ((8, 2), (12, 8), (36, 0), (42, 1)):
            words[k] = header.control_word(current, current, 0, requests[k])
        frames = line.frames(rates, [k == 12 for k in range(len(rates))], words=words)
        line.fail_control(frames[32])
        line.header_after()
        line.noise(16 * 40)
        line.sent_from = 2
        line.peer_sequence = [8, 4, 7, 4, 6, 4]

    elif name == "unconfirmed":
        # Unconfirmed frames that end earlier or later than expected, and ones that keep the
        # expected length because the next header is missed
        line.noise(90)
        rates = [4] * 6 + [3] * 5 + [8] * 5 + [1] * 5 + [2] * 12
        words = [header.control_word(e, e, 0, 8) for e in rates]
        fills = [k in (11, 22, 27) for k in range(len(rates))]
        frames = line.frames(rates, fills, words=words)
        for k in (6, 11, 16, 21, 24, 27, 28):
            line.fail_control(frames[k])
        for k in (25, 29):
            line.align_distance(frames[k], 20)
        line.header_after()
        line.noise(16 * 40)
        line.sent_from = 2
        line.check_second = True

    elif name in ("forged_shorter", "forged_longer"):
        # Every announcement of a step lost and the first frame at the new rate
        # carrying a valid word with the old rate as CURRENT. The longer step
        # runs at lane offset 0, which leaves the late start least time.
        line.noise(170 if name == "forged_shorter" else 160)
        old, new = (8, 0) if name == "forged_shorter" else (0, 8)
        step = 9
        rates = [old] * step + [new] * 7
        words = rate_plan(rates)
        words[step] = header.control_word(old, old, 0, 8)
        frames = line.frames(rates, [k == step + 2 for k in range(len(rates))], words=words)
        for k in range(step - 4, step):
            line.fail_control(frames[k])
        if name == "forged_shorter":
            # Confirmed frames with a good word at a shorter length keep their own.
            # At Z = 32 the nearer copy is dropped before its first column.
            line.plant_align(frames[3], old - 2)
            line.plant_align(frames[4], old - 4)
        line.header_after()
        line.noise(16 * 40)
        line.sent_from = 2
        line.forged = [step]
        line.check_second = True

    elif name == "late_copy":
        # A step from 2 to 6 with every announcement and the words of the first
        # two new frames lost. At Z = 32 each losing copy is aborted while both
        # lanes end columns in the same beat, once in each lane.
        line.noise(96)
        rates = [2] * 8 + [6] * 6
        frames = line.frames(rates)
        for k in range(4, 10):
            line.fail_control(frames[k])
        line.header_after()
        line.noise(16 * 40)
        line.sent_from = 2
        line.check_second = True

    else:
        raise SystemExit(f"unknown case {name}")

    return line, threshold, gaps


def stream_columns(stream, start):
    """Descrambled columns of a frame beginning at this stream bit, as far as the stream goes."""
    count = max(0, min(36, (stream.nbits - start - HEADER_BITS) // stream.lift))
    return [f"{pack(column, 5):x}" for column in stream.columns(start, count)]


def sent_frames(line, trace, lift):
    """Stamp, rate and type of every transmitted frame from the first one to be delivered."""
    sent = []
    position = 0
    frame = 0
    for kind, llr, e in line.pieces:
        if kind == "frame":
            if frame >= line.sent_from:
                sent.append({"stamp": trace_cycle(trace, position + llr.size - 1), "rate": e,
                             "fill": line.fill_flags[frame]})
            frame += 1
        position += llr.size
    return sent


def frame_start(line, frame):
    """Stream bit of the first header bit of a transmitted frame."""
    piece = line.frame_pieces[frame]
    return sum(line.pieces[k][1].size for k in range(piece))


def trace_cycle(trace, bit):
    return trace[min(bit // 16, len(trace) - 1)][0]


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * i)
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lift", type=int, default=32)
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    seed = args.seed * 1000 + sum(ord(ch) for ch in args.case) + args.lift
    rng = np.random.default_rng(seed)
    line, threshold, gaps = build_case(args.case, args.lift, rng)
    trace = line.trace(gaps)
    cycles = trace[-1][0] + 1
    assert all(a[0] < b[0] for a, b in zip(trace, trace[1:])) and trace[0][0] >= 0

    stimulus = [0] * cycles
    for cycle, lanes in trace:
        stimulus[cycle] = (1 << 80) | pack(lanes, 5)
    with open(os.path.join(args.out, "stimulus.hex"), "w") as handle:
        for value in stimulus:
            handle.write(f"{value:021x}\n")
    with open(os.path.join(args.out, "params.txt"), "w") as handle:
        handle.write(f"{cycles} {threshold}\n")

    # The release spacing rule belongs to the buffers, so sync closes every frame
    result = receiver.frames(trace, args.lift, threshold, guard=False)
    stream = receiver._Stream(trace, args.lift, threshold) if line.check_second else None
    expected = {
        "lift": args.lift,
        "case": args.case,
        "cycles": cycles,
        "closed": [],
        "abortable": [],
        "open": [],
        "counts": result.counts,
        "events": [{k: v for k, v in event.items()} for event in result.events],
    }
    for frame in result.frames:
        if frame.outcome == "closed":
            expected["closed"].append({
                "start_cycle": frame.start_cycle,
                "stamp": frame.stamp,
                "decided": frame.decided_cycle,
                "latest": frame.latest_cycle,
                "expected_rate": frame.expected_rate,
                "confirmed": frame.confirmed,
                "expected_end_cycle": trace_cycle(trace, frame.start + receiver.frame_bits(
                    frame.expected_rate, args.lift)),
                "rate": frame.rate,
                "fill": bool(frame.fill),
                "columns": [f"{pack(column, 5):x}" for column in frame.columns],
            })
            if line.check_second and not frame.confirmed and frame.rate != frame.expected_rate:
                expected["closed"][-1]["second_columns"] = stream_columns(
                    stream, frame.start + receiver.frame_bits(frame.expected_rate, args.lift))
        elif frame.outcome in ("lock_lost", "speculative"):
            expected["abortable"].append({"start_cycle": frame.start_cycle,
                                          "decided": frame.decided_cycle,
                                          "latest": frame.latest_cycle,
                                          "reason": frame.outcome})
            if line.check_second and frame.outcome == "speculative":
                expected["abortable"][-1]["columns"] = stream_columns(stream, frame.start)
        else:
            expected["open"].append({"start_cycle": frame.start_cycle})
    if line.sent_from is not None:
        expected["sent"] = sent_frames(line, trace, args.lift)
    for frame in line.forged:
        start = frame_start(line, frame)
        closed = [f for f in result.closed() if f.start == start]
        if len(closed) != 1 or not closed[0].confirmed or \
                closed[0].rate != line.pieces[line.frame_pieces[frame]][2]:
            raise SystemExit(f"FAIL: the model does not confirm frame {frame} at its sent rate")
    if line.peer_sequence is not None:
        expected["peer_sequence"] = line.peer_sequence
    expected["check_second"] = line.check_second
    with open(os.path.join(args.out, "expected.json"), "w") as handle:
        json.dump(expected, handle)
    counts = result.counts
    print(f"{args.case}: {cycles} cycles, {len(expected['closed'])} frames closed, "
          f"{len(expected['abortable'])} abortable, missed {counts['headers_missed']}, "
          f"failed words {counts['cw_failed']}, locks lost {counts['locks_lost']}")


if __name__ == "__main__":
    main()
