"""Targets of the carrier-phase recovery checked from a run folder's traces.

The transmitted line and the scripted channel give what the block must
achieve frame by frame: latency and throughput, acquisition, marks, slip
corrections, frequency settling and counters. The bit-exact comparison with
the model is a separate script.
"""
import json
import math
import os
import sys

LATENCY = 64
SYMBOL_RATE = 1.2e9
ALIGN_KEPT = ("normal", "cw_bad", "cw_first_bad", "cw_second_bad", "cw_old")
ACQUIRED, HEADER, HEADER_SLOT, SLIP_X, SLIP_Y = (1 << bit for bit in range(5))
COUNTER_NAMES = {0x100: "CANDIDATES", 0x104: "ACQUISITIONS", 0x108: "HEADERS_FOUND",
                 0x10C: "HEADERS_MISSED", 0x110: "CONTROL_WORDS_FAILED", 0x114: "SLIPS_X",
                 0x118: "SLIPS_Y", 0x11C: "LOCKS_LOST"}


def signed8(value):
    return value - 256 if value & 0x80 else value


def signed22(value):
    value &= 0x3FFFFF
    return value - (1 << 22) if value & 0x200000 else value


class Run:
    def __init__(self, folder):
        self.folder = folder
        self.rst = []
        self.in_valid = []
        with open(os.path.join(folder, "cpr_in.trc")) as handle:
            for line in handle:
                fields = line.split()
                self.rst.append(int(fields[1]))
                self.in_valid.append(int(fields[2]))
        self.out_valid = []
        self.out_data = []
        self.out_user = []
        with open(os.path.join(folder, "cpr_out.trc")) as handle:
            for line in handle:
                fields = line.split()
                self.out_valid.append(int(fields[1]))
                self.out_data.append(int(fields[2], 16))
                self.out_user.append(int(fields[3], 16))
        self.cycles = min(len(self.rst), len(self.out_valid))
        self.in_data = []
        with open(os.path.join(folder, "cpr_in.trc")) as handle:
            for line in handle:
                self.in_data.append(int(line.split()[3], 16))
        self.beat_cycle = {}
        self.beat_bits = {}
        self.beat_phase = {}
        with open(os.path.join(folder, "cpr_line.trc")) as handle:
            for line in handle:
                fields = line.split()
                self.beat_cycle[int(fields[1])] = int(fields[0])
                self.beat_bits[int(fields[1])] = int(fields[2], 16)
                self.beat_phase[int(fields[1])] = [float(f) for f in fields[3:7]]
        self.frames = []
        with open(os.path.join(folder, "cpr_frames.trc")) as handle:
            for line in handle:
                fields = line.split()
                self.frames.append({
                    "index": int(fields[0]), "start": int(fields[1]),
                    "symbols": int(fields[2]), "rate": int(fields[3]),
                    "fill": int(fields[7]), "mode": fields[8]})
        self.events = []
        with open(os.path.join(folder, "cpr_chan.trc")) as handle:
            for line in handle:
                fields = line.split()
                self.events.append({"cycle": int(fields[0]), "position": int(fields[1]),
                                    "kind": fields[2], "polarization": fields[3],
                                    "value": float(fields[4])})
        self.transfers = []
        self.strobes = []
        with open(os.path.join(folder, "cpr_axi.trc")) as handle:
            for line in handle:
                fields = line.split()
                self.transfers.append((int(fields[0]), fields[1], int(fields[2], 16),
                                       int(fields[3], 16), int(fields[-1])))
                if fields[1] == "W":
                    self.strobes.append((int(fields[0]), "W", int(fields[2], 16),
                                         int(fields[3], 16), int(fields[4], 16)))
        self.segments = self.find_segments()
        self.enabled = self.find_enable()

    def find_enable(self):
        """CONTROL.ENABLE as used by the beat of each cycle: the value held in
        the next cycle, a write taking effect two cycles after its handshake."""
        held = [1] * (self.cycles + 2)
        writes = sorted((t, data) for t, kind, address, data, response in self.transfers
                        if kind == "W" and address == 0x004 and response == 0
                        and self.strobe(t, address) & 1)
        value = 1
        changes = {t + 2: data & 1 for t, data in writes}
        for cycle in range(self.cycles + 2):
            if cycle < len(self.rst) and self.rst[cycle]:
                value = 1
            elif cycle in changes:
                value = changes[cycle]
            held[cycle] = value
        return [held[c + 1] for c in range(self.cycles)]

    def strobe(self, at, address):
        return next(s for t, kind, a, d, s in self.strobes if t == at and a == address)

    def find_segments(self):
        """(first cycle after a reset, first cycle of the next reset or the end)."""
        segments = []
        start = None
        for cycle in range(self.cycles):
            if self.rst[cycle]:
                if start is not None:
                    segments.append((start, cycle))
                    start = None
            elif start is None:
                start = cycle
        if start is not None:
            segments.append((start, self.cycles))
        return segments

    def segment_of(self, cycle):
        for index, (first, end) in enumerate(self.segments):
            if first <= cycle < end:
                return index
        return None

    def frame_first_cycle(self, frame):
        return self.beat_cycle.get(frame["start"] // 4)

    def frame_last_cycle(self, frame):
        return self.beat_cycle.get((frame["start"] + frame["symbols"] - 1) // 4)

    def frame_in_segment(self, frame, segment):
        """The whole frame enters after the reset and leaves before the next one."""
        first, end = self.segments[segment]
        begin = self.frame_first_cycle(frame)
        last = self.frame_last_cycle(frame)
        return (begin is not None and last is not None and begin >= first
                and last + LATENCY < end)

    def frame_in_any_segment(self, frame):
        return any(self.frame_in_segment(frame, s) for s in range(len(self.segments)))

    def symbol_errors(self, frame, level):
        """Hard-decision symbol errors of each polarization over a frame."""
        errors = [0, 0]
        total = [0, 0]
        for position in range(frame["start"], frame["start"] + frame["symbols"]):
            beat, slot = divmod(position, 4)
            cycle = self.beat_cycle[beat] + LATENCY
            if cycle >= self.cycles or not self.out_valid[cycle]:
                continue
            sent = (self.beat_bits[beat] >> (4 * slot)) & 0xF
            data = self.out_data[cycle] >> (16 * slot)
            i = signed8(data & 0xFF)
            q = signed8((data >> 8) & 0xFF)
            seen = (int(i < 0) | int(abs(i) > 2 * level) << 1 | int(q < 0) << 2
                    | int(abs(q) > 2 * level) << 3)
            polarization = (position - frame["start"]) % 2
            total[polarization] += 1
            errors[polarization] += int(seen != sent)
        return errors, total


def crc16(payload):
    register = 0xFFFF
    for bit in range(16):
        feedback = ((payload >> bit) & 1) ^ (register >> 15)
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= 0x1021
    return register ^ 0x5A5A


def word_valid(word):
    return (crc16(word & 0xFFFF) == word >> 16 and word & 0xF <= 8 and (word >> 4) & 0xF <= 8
            and (word >> 10) & 0xF <= 8)


def received_word(run, frame, level):
    """The control word of a header read from the block's input, turned back by
    the true channel phase, with the specification's soft values and order."""
    soft = []
    for offset in range(16, 32):
        position = frame["start"] + offset
        beat, slot = divmod(position, 4)
        if beat not in run.beat_cycle:
            return False
        data = run.in_data[run.beat_cycle[beat]] >> (16 * slot)
        i = signed8(data & 0xFF)
        q = signed8((data >> 8) & 0xFF)
        angle = -2 * math.pi * run.beat_phase[beat][slot]
        x = i * math.cos(angle) - q * math.sin(angle)
        y = i * math.sin(angle) + q * math.cos(angle)
        soft += [x, 2 * level - abs(x), y, 2 * level - abs(y)]
    first = soft[:32]
    second = soft[32:]
    combined = [a + b for a, b in zip(first, second)]
    for values in (combined, first, second):
        word = sum(1 << j for j, value in enumerate(values) if value < 0)
        if word_valid(word):
            return True
    return False


def slip_plan(run, level, acquire):
    """Quarter-turn steps after acquisition: the correcting header of each and the
    frames lost to it. A header corrects a slip when its position is known (the
    word before it was accepted) or when its own word is valid."""
    slips = {}
    lost = set()
    valid = {f["index"]: f["mode"] in ALIGN_KEPT and received_word(run, f, level)
             for f in run.frames}
    for event in run.events:
        if event["kind"] != "step":
            continue
        turns = event["value"] % 1.0
        if min(abs(turns - k) for k in (0.25, 0.5, 0.75)) > 1e-9:
            continue
        later = [f for f in run.frames if f["start"] >= event["position"]]
        if not later or later[0]["index"] < min(acquire, default=1 << 30) + 1:
            continue
        correcting = None
        for frame in later:
            index = frame["index"]
            if frame["mode"] in ALIGN_KEPT and (valid.get(index - 1) or valid[index]):
                correcting = index
                break
        if correcting is None:
            continue
        lost.update(range(later[0]["index"] - (later[0]["start"] > event["position"]),
                          correcting))
        for polarization in ("x", "y"):
            if event["polarization"] in (polarization, "xy"):
                slips.setdefault(correcting, set()).add(polarization)
    return slips, lost


def planned_checks(case):
    """Names of the target checks that apply to the case, in the order they run."""
    expect = case.get("expect", {})
    frames_checked = expect.get("frames", True) and not expect.get("no_acquire")
    checks = ["stream"]
    if "acquire_within" in expect:
        checks.append("acquisition")
    checks += ["marks", "slips"]
    if frames_checked:
        checks.append("frames")
    if (expect.get("no_acquire") or expect.get("frames", True) or "acquired_ranges" in expect
            or "acquire_within" in expect):
        checks.append("acquired")
    if expect.get("frequency"):
        checks.append("frequency")
    checks.append("registers")
    if "system" in case:
        checks.append("system")
    return checks


def check_run(folder, case, log):
    """Every target of the case, as failure lines under the name of their check."""
    run = Run(folder)
    expect = case.get("expect", {})
    failures = {check: [] for check in planned_checks(case)}

    def failer(check):
        def fail(message):
            failures.setdefault(check, []).append(message)
            log(f"target {check}: {message}")
        return fail

    check_stream(run, failer("stream"))
    frames_checked = expect.get("frames", True) and not expect.get("no_acquire")
    chan_level = case.get("chan", {}).get("level", 1.0)
    level = case.get("level", 32) * (chan_level if not isinstance(chan_level, list) else 1.0)

    # ACQUISITION FRAMES
    # The first header of each segment whose word is valid as received
    acquire = list(expect.get("acquire", []))
    if not acquire and not expect.get("no_acquire"):
        for segment in range(len(run.segments)):
            candidates = [f["index"] for f in run.frames
                          if run.frame_in_segment(f, segment) and f["mode"] in ALIGN_KEPT
                          and received_word(run, f, level)]
            if candidates:
                acquire.append(candidates[0])
    if "acquire_within" in expect:
        acquire = delayed_acquisition(run, acquire, expect["acquire_within"],
                                      failer("acquisition"), failer("acquired"))
    log(f"acquisition expected at frames {acquire}")
    planned_slips, planned_lost = slip_plan(run, level, acquire)
    free = set()
    for first, last in expect.get("free", []):
        free.update(range(first, last + 1))
    if "free_until" in expect:
        free.update(f["index"] for f in run.frames
                    if (run.frame_first_cycle(f) or 0) < expect["free_until"])

    # MARKS
    fail = failer("marks")
    marks = {c: u for c, u in enumerate(run.out_user[:run.cycles])
             if u & (HEADER | HEADER_SLOT | SLIP_X | SLIP_Y)}
    frame_at = {}
    for frame in run.frames:
        first = run.frame_first_cycle(frame)
        if first is not None:
            frame_at[first + LATENCY] = frame
    for cycle, user in sorted(marks.items()):
        frame = frame_at.get(cycle)
        if not user & HEADER:
            fail(f"cycle {cycle}: sideband {user:02x} without HEADER")
        elif frame is None:
            if not expect.get("stray_headers"):
                fail(f"cycle {cycle}: HEADER on a beat that starts no frame")
        elif bool(user & HEADER_SLOT) != (frame["start"] % 4 == 2):
            fail(f"cycle {cycle}: HEADER_SLOT wrong for frame {frame['index']}")
    seen_slips = {}
    for cycle, user in marks.items():
        frame = frame_at.get(cycle)
        for bit, polarization in ((SLIP_X, "x"), (SLIP_Y, "y")):
            if user & bit and frame is not None and frame["index"] not in free:
                seen_slips.setdefault(frame["index"], set()).add(polarization)
    fail = failer("slips")
    if expect.get("slips") == "any":
        quiet = expect.get("no_slip_after")
        late = [n for n in seen_slips if quiet is not None
                and run.frame_first_cycle(run.frames[n]) >= quiet]
        if late:
            fail(f"slip marks on frames {sorted(late)} after cycle {quiet}")
        log(f"slip marks: {format_slips(seen_slips)}")
        missing = {n: p - seen_slips.get(n, set()) for n, p in planned_slips.items()
                   if n not in free and p - seen_slips.get(n, set())}
        if missing:
            fail(f"scripted slips not corrected where planned: {format_slips(missing)}")
        # a slip inside a frame costs that frame, corrected from the next header
        lost_to_slips = {n - 1 for n in seen_slips}
    else:
        if "slips" in expect:
            slips = {int(k): set(v) for k, v in expect["slips"].items()}
        else:
            slips = planned_slips
        if seen_slips != slips:
            fail(f"slip marks {format_slips(seen_slips)}, expected {format_slips(slips)}")
        else:
            log(f"slip marks as expected: {format_slips(slips)}")
        lost_to_slips = set()
    fail = failer("marks")
    no_header = set(expect.get("no_header", []))
    if expect.get("header_marks", True) and frames_checked:
        for segment, first in enumerate(acquire):
            end = acquire[segment + 1] if segment + 1 < len(acquire) else 1 << 30
            for frame in run.frames:
                index = frame["index"]
                if not first <= index < end or index in no_header or index in free:
                    continue
                if frame["mode"] not in ALIGN_KEPT or not run.frame_in_any_segment(frame):
                    continue
                cycle = run.frame_first_cycle(frame) + LATENCY
                if not marks.get(cycle, 0) & HEADER:
                    fail(f"frame {index}: no HEADER mark in cycle {cycle}")
        for index in no_header:
            frame = run.frames[index]
            if marks.get(run.frame_first_cycle(frame) + LATENCY, 0) & HEADER:
                fail(f"frame {index}: HEADER mark where the header must pass unmarked")

    # FRAME BY FRAME
    fail = failer("frames")
    limit = expect.get("ser_limit", 0.1)
    lost = set(expect["lost"] if "lost" in expect else planned_lost) | free | lost_to_slips
    right = {}
    for frame in run.frames:
        if not run.frame_in_any_segment(frame):
            continue
        errors, total = run.symbol_errors(frame, level)
        if min(total) > 0:
            right[frame["index"]] = all(e <= limit * t for e, t in zip(errors, total))
    if frames_checked:
        for segment, first in enumerate(acquire):
            end = acquire[segment + 1] if segment + 1 < len(acquire) else 1 << 30
            checked = [n for n in sorted(right) if first <= n < end and n not in lost]
            wrong = [n for n in checked if not right[n]]
            if first not in right:
                fail(f"acquisition frame {first} is not complete in the run")
            if wrong:
                fail(f"frames {wrong} from acquisition at frame {first} leave with wrong "
                     "hard decisions")
            log(f"frames {first}..{max(checked, default=first)}: {len(checked) - len(wrong)} "
                f"of {len(checked)} right, not checked {sorted(lost & set(right))}")
        for index in expect.get("wrong", []):
            if right.get(index, True):
                fail(f"frame {index} leaves right, expected wrong")

    # ACQUIRED
    check_acquired(run, expect, acquire, failer("acquired"), log)

    # FREQUENCY
    if expect.get("frequency"):
        check_frequency(run, expect["frequency"], failer("frequency"), log)

    # REGISTERS
    fail = failer("registers")
    last = {}
    for cycle, kind, address, data, response in run.transfers:
        if kind == "R" and response == 0:
            last[address] = data
    for name, value in expect.get("counters", {}).items():
        address = next((a for a, n in COUNTER_NAMES.items() if n == name), None)
        if address not in last:
            fail(f"counter {name} never read")
        elif last[address] != value:
            fail(f"counter {name} read {last[address]}, expected {value}")
    if "final_state" in expect:
        if 0x01C not in last:
            fail("STATUS never read")
        elif last[0x01C] & 3 != expect["final_state"]:
            fail(f"STATE {last[0x01C] & 3} at the last read, expected {expect['final_state']}")
    if not any(t[1] == "R" for t in run.transfers):
        fail("no register read in the run")
    if "system" in case:
        check_system(run, case, acquire, lost, failer("system"), log)
    return failures


def check_system(run, case, acquire, lost, fail, log):
    """Frames through the demapper and the codec: each data frame from the codec's
    lock on is delivered at its release time with the information the peer
    sent, except the frames lost to slips."""
    info = {}
    with open(os.path.join(run.folder, "sys_peer_info.trc")) as handle:
        for line in handle:
            fields = line.split()
            info[int(fields[0])] = [int(f, 16) for f in fields[1:]]
    beats = []
    with open(os.path.join(run.folder, "sys_info.trc")) as handle:
        for line in handle:
            cycle, data, last, user = line.split()
            beats.append((int(cycle), int(data, 16), int(last), int(user, 16)))
    release = {}
    for frame in run.frames:
        last = run.frame_last_cycle(frame)
        if last is not None:
            release[last + LATENCY + 2 * (456 + 16 * frame["rate"]) + 128] = frame
    delivered = {}
    pending = []
    for cycle, data, last, user in beats:
        pending.append((cycle, data, user))
        if not last:
            continue
        frame = release.get(cycle)
        if frame is None:
            fail(f"cycle {cycle}: codec releases a frame at no frame's release time")
        elif [c for c, _, _ in pending] != list(range(cycle - len(pending) + 1, cycle + 1)):
            fail(f"frame {frame['index']}: delivered beats not in consecutive cycles")
        else:
            delivered[frame["index"]] = ([d for _, d, _ in pending], pending[-1][2])
        pending = []

    expect = case.get("expect", {})
    first = expect.get("system_first", acquire[0] + 2 if acquire else 0)
    allowed = set(expect.get("system_lost", sorted(lost)))
    end = run.cycles
    missing = []
    wrong = []
    lost_seen = []
    for cycle, frame in sorted(release.items()):
        index = frame["index"]
        if frame["fill"] or index < first or cycle >= end:
            if frame["fill"] and index in delivered:
                fail(f"fill frame {index} delivered")
            continue
        if index not in delivered:
            (lost_seen if index in allowed else missing).append(index)
        elif delivered[index][0] != info[index] or delivered[index][1] & 0x100:
            (lost_seen if index in allowed else wrong).append(index)
    checked = [f["index"] for c, f in release.items()
               if not f["fill"] and f["index"] >= first and c < end]
    if not checked:
        fail("no data frame released within the run")
    if missing:
        fail(f"data frames {missing} not delivered")
    if wrong:
        fail(f"data frames {wrong} delivered with wrong information or flagged uncorrectable")
    log(f"codec: {len(checked)} data frames from frame {first}, "
        f"{len(checked) - len(missing) - len(wrong) - len(lost_seen)} delivered right on time, "
        f"lost {sorted(lost_seen)} of allowed {sorted(allowed)}")
    if "system_lost_count" in expect and len(lost_seen) != expect["system_lost_count"]:
        fail(f"{len(lost_seen)} frames lost, expected {expect['system_lost_count']}")


def delayed_acquisition(run, acquire, allowed, fail_late, fail_never):
    """Acquisition may take up to `allowed` more headers than the first valid
    one, while the frequency loop pulls in. The frame before the first header
    that carries ACQUIRED is then the acquisition frame.

    A late acquisition fails through fail_late. ACQUIRED that never rises on a
    header fails through fail_never, so that an excused late acquisition does
    not excuse a missing one."""
    starts = {run.frame_first_cycle(f) + LATENCY: f["index"] for f in run.frames
              if run.frame_first_cycle(f) is not None}
    found = []
    for segment, first in enumerate(acquire):
        begin, end = run.segments[segment]
        rise = next((c for c in range(begin, end) if run.out_user[c] & ACQUIRED), None)
        if rise is None or rise not in starts:
            fail_never(f"segment {segment}: ACQUIRED never rises on a header")
            found.append(first)
        elif starts[rise] - 1 > first + allowed:
            fail_late(f"segment {segment}: acquired at frame {starts[rise] - 1}, more than "
                 f"{allowed} headers after frame {first}")
            found.append(starts[rise] - 1)
        else:
            found.append(starts[rise] - 1)
    return found


def check_stream(run, fail):
    """m_sym_valid is s_sym_valid 64 cycles earlier unless a reset came between."""
    mismatches = 0
    valid_out = 0
    for cycle in range(run.cycles):
        expected = (cycle >= LATENCY and run.in_valid[cycle - LATENCY]
                    and not any(run.rst[cycle - LATENCY:cycle + 1]))
        valid_out += int(expected)
        if bool(run.out_valid[cycle]) != bool(expected):
            mismatches += 1
            if mismatches <= 3:
                fail(f"cycle {cycle}: m_sym_valid {run.out_valid[cycle]}, expected {int(expected)}")
        if not run.out_valid[cycle] and (run.out_data[cycle] or run.out_user[cycle]):
            fail(f"cycle {cycle}: invalid beat with data or sideband")
    if mismatches:
        fail(f"{mismatches} cycles with m_sym_valid off the input by 64 cycles")
    if valid_out == 0:
        fail("no valid output beat")


def check_acquired(run, expect, acquire, fail, log):
    """ACQUIRED on exactly the valid beats from the confirming header on."""
    acquired = [c for c in range(run.cycles) if run.out_user[c] & ACQUIRED]
    if expect.get("no_acquire"):
        if acquired:
            fail(f"ACQUIRED set in cycle {acquired[0]} on a stream that must not lock")
        else:
            log("ACQUIRED never set")
        return
    if not expect.get("frames", True) and "acquired_ranges" not in expect:
        return
    ranges = expect.get("acquired_ranges", [[first + 1, None] for first in acquire])
    inside = [False] * run.cycles
    for first, until in ranges:
        frame = run.frames[first]
        if run.frame_first_cycle(frame) is None:
            fail(f"confirming frame {first} not in the run")
            continue
        rise = run.frame_first_cycle(frame) + LATENCY
        segment = run.segment_of(rise)
        if segment is None:
            fail(f"confirming frame {first} leaves outside every segment")
            continue
        end = run.segments[segment][1]
        if until is not None:
            end = min(end, run.frame_first_cycle(run.frames[until]) + LATENCY)
        for cycle in range(rise, end):
            inside[cycle] = True
        log(f"ACQUIRED expected from cycle {rise} (frame {first}) to cycle {end}")
    for cycle in range(LATENCY, run.cycles):
        if not run.enabled[cycle - LATENCY]:
            inside[cycle] = False
    wrong = [c for c in range(run.cycles) if run.out_valid[c]
             and bool(run.out_user[c] & ACQUIRED) != inside[c]]
    if wrong:
        fail(f"ACQUIRED differs from the expected lock in {len(wrong)} beats, first in cycle "
             f"{wrong[0]}")


def format_slips(slips):
    return ", ".join(f"frame {k} {''.join(sorted(v))}" for k, v in sorted(slips.items())) or "none"


def check_frequency(run, settle, fail, log):
    """FREQUENCY reads a settling time after each offset change are within the tolerance."""
    within = settle.get("within", 20000)
    tolerance = settle.get("tolerance_hz", 3e5)
    changes = [(e["cycle"], e["value"]) for e in run.events if e["kind"] == "frequency"]
    starts = [first for first, _ in run.segments]
    checked = 0
    worst = 0.0
    for cycle, kind, address, data, response in run.transfers:
        if kind != "R" or address != 0x018:
            continue
        truth = 0.0
        reference = 0
        for at, value in changes:
            if at <= cycle:
                truth = value
                reference = max(reference, at)
        reference = max([reference] + [s for s in starts if s <= cycle])
        if cycle - reference < within:
            continue
        seen = signed22(data) * SYMBOL_RATE / (1 << 22)
        checked += 1
        worst = max(worst, abs(seen - truth))
        if abs(seen - truth) > tolerance:
            fail(f"cycle {cycle}: FREQUENCY {seen / 1e3:.1f} kHz, channel {truth / 1e3:.1f} kHz, "
                 f"{cycle - reference} cycles after the change")
    if checked == 0:
        fail("no FREQUENCY read after the settling time")
    else:
        log(f"frequency settled: {checked} reads, worst error {worst / 1e3:.1f} kHz")


def main():
    folder = sys.argv[1]
    with open(os.path.join(folder, "cpr_case.json")) as handle:
        case = json.load(handle)
    failures = check_run(folder, case, print)
    failed = sum(len(messages) for messages in failures.values())
    print("targets " + ("passed" if not failed else f"FAILED ({failed})"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
