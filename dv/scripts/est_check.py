"""Estimator, recommender and our REQUEST against the model, from the port traces."""
import bisect
import os

import numpy as np

import shape_check
import tx_policy
from nyk import estimator

LANES = 16
MAGNITUDES = 16
LANE_CLASS_RESET = 0xAAAA
THRESHOLD_RESET = (0x0D80, 0x0D12, 0x0CAC, 0x0C6F, 0x0C35, 0x0C00, 0x0BCD, 0x0B9E)
HYSTERESIS_RESET = 0x0080
REQUEST_UNLOCKED = 8
CLOSE_SPACING = 128
# The estimate and its valid flag land at most this long after the pulse.
LANDING_MAX = 96
# The update cycle in the design note, whose committed table the recommender uses
UPDATE_DELAY = 55
# The encoder samples our request this long before a frame's first beat.
REQUEST_LEAD = 4

# Cycles from the test of the header that decides a frame's length to its
# close pulse, from the design note.
CLOSE_DELAY = 10

# Windows that the specification leaves open, each taken as wide as it
# allows rather than narrowed to what the design does:
# * an estimate lands 1 to 96 cycles after its pulse and our request in the
#   same cycle or the next, so both may hold either value in that span,
# * an estimate is taken as locked when its pulse was honoured; a lock loss
#   within its landing span is not modelled,
# * the recommender uses the table committed by the update cycle, taken
#   from the design note since the specification bounds it only.


class Sequence:
    """Ordered value changes, each known to fall within [earliest, latest]."""

    def __init__(self, initial):
        self.values = [initial]
        self.earliest = []
        self.latest = []

    def add(self, earliest, latest, value):
        # Keep the latest times in order so that a binary search can be used.
        if self.latest:
            latest = max(latest, self.latest[-1])
        self.values.append(value)
        self.earliest.append(earliest)
        self.latest.append(latest)

    def possible(self, first, last):
        """Values that may be in force at some cycle of [first, last]."""
        newest = bisect.bisect_right(self.earliest, last)
        oldest = bisect.bisect_right(self.latest, first)
        return set(self.values[min(oldest, newest):newest + 1])


# REGISTER HISTORY
def write_effects(run_dir, segment, count):
    """Cycle at whose end each write of a segment takes effect, in write order, or None.

    It is the cycle after the later of the address and data handshakes, which
    the csr trace does not hold, so it is read from the AXI trace.
    """
    path = os.path.join(run_dir, "axi.trc")
    if not os.path.exists(path):
        return None
    handshakes = {"AW": [], "W": []}
    with open(path) as handle:
        for line in handle:
            row = line.split()
            if row and int(row[0]) == segment and row[2] in handshakes:
                handshakes[row[2]].append(int(row[1]))
    if min(len(handshakes["AW"]), len(handshakes["W"])) < count:
        return None
    return [max(aw, w) + 1 for aw, w in zip(handshakes["AW"], handshakes["W"])]


def register_history(csr_rows, effects):
    """LANE_CLASS writes and committed threshold tables, each from its effect cycle."""
    lane_class = [(-1, LANE_CLASS_RESET)]
    shadow = list(THRESHOLD_RESET) + [HYSTERESIS_RESET]
    committed = [(-1, tuple(shadow))]
    writes = [row for row in csr_rows if row[3] == "W"]
    for row, effect in zip(writes, effects):
        if int(row[7]) != 0:
            continue
        address, data, strobe = int(row[4], 16) & ~3, int(row[5], 16), int(row[6], 16)
        mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        if address == 0x00C:
            value = (lane_class[-1][1] & ~mask | data & mask) & 0xFFFF
            lane_class.append((effect, value))
        elif 0x020 <= address <= 0x03C or address == 0x040:
            index = 8 if address == 0x040 else (address - 0x020) // 4
            shadow[index] = (shadow[index] & ~mask | data & mask) & 0xFFFF
        elif address == 0x044 and data & strobe & 1:
            committed.append((effect, tuple(shadow)))
    return lane_class, committed


def table_at(committed, cycle):
    table = committed[0][1]
    for effect, value in committed:
        if effect < cycle:
            table = value
    return table


def beat_histograms(cycles, llr, lane_class):
    """Running sum of the 32 bins over the beats, row k holding beats 0..k-1."""
    masks = np.zeros(len(cycles), dtype=np.int64)
    for effect, value in lane_class:
        masks[cycles > effect] = value
    classes = (masks[:, None] >> np.arange(LANES)[None, :]) & 1
    bins = classes * MAGNITUDES + np.minimum(np.abs(llr), 15)
    counts = np.zeros((len(cycles), 2 * MAGNITUDES), dtype=np.int64)
    rows = np.repeat(np.arange(len(cycles)), LANES)
    np.add.at(counts, (rows, bins.reshape(-1)), 1)
    running = np.zeros((len(cycles) + 1, 2 * MAGNITUDES), dtype=np.int64)
    np.cumsum(counts, axis=0, out=running[1:])
    return running


# WINDOWS
def close_pulses(transactions):
    """Close pulse of every frame that the receiver closed, in order.

    Sync closes a frame that the release spacing rule drops like any other.
    """
    return sorted(frame.tested_cycle + CLOSE_DELAY for frame in transactions.ends()
                  if frame.tested_cycle >= 0)


def lock_periods(events):
    """[first, end) of every locked span, end None while still locked."""
    periods = []
    for event in events:
        if event["kind"] not in ("locked", "lock_lost") or event["shown"] is None:
            continue
        if event["kind"] == "locked":
            periods.append([event["shown"], None])
        elif event["kind"] == "lock_lost" and periods and periods[-1][1] is None:
            periods[-1][1] = event["shown"]
    return periods


def estimate_windows(pulses, periods, cycles):
    """Honoured pulses with the beat range of each window, and the count of pulses
    ignored for their spacing."""
    windows = []
    ignored = 0
    last = None
    for pulse in pulses:
        period = next((p for p in periods if p[0] <= pulse and (p[1] is None or pulse < p[1])),
                      None)
        if period is None:
            continue
        if last is not None and pulse - last < CLOSE_SPACING:
            ignored += 1
            continue
        first_cycle = period[0] if last is None else max(period[0], last + 1)
        low = int(np.searchsorted(cycles, first_cycle, side="left"))
        high = int(np.searchsorted(cycles, pulse, side="right"))
        windows.append((low, max(low, high), pulse))
        last = pulse
    return windows, ignored


# OBSERVATIONS
def observations(csr_rows, read_cycles, line_frames):
    """STATUS and ESTIMATE reads with their handshake cycles, and our frames' requests."""
    reads = []
    for row, cycle in zip((row for row in csr_rows if row[3] == "R"), read_cycles):
        if int(row[7]) != 0:
            continue
        address = int(row[4], 16) & ~3
        if address in (0x010, 0x014):
            reads.append((address, cycle, int(row[5], 16)))
    requests = [(f["start"], f["request"]) for f in line_frames]
    return reads, requests


class Observer:
    """ESTIMATE (value, valid) and our request, built as far as needed."""

    def __init__(self, windows, falls, running, lift, committed, setting=None):
        self.running = running
        self.committed = committed
        self.setting = setting
        self.offsets = []
        self.model = estimator.Estimator(lift)
        self.estimate = Sequence((0, 0))
        self.request = Sequence(REQUEST_UNLOCKED)
        self.current = (0, REQUEST_UNLOCKED)
        self.estimates = []
        changes = [(pulse + 1, pulse + LANDING_MAX, "estimate", (low, high))
                   for low, high, pulse in windows]
        changes += [(fall, fall, "fall", None) for fall in falls]
        self.changes = sorted(changes, key=lambda c: (c[0], c[1]))
        self.next = 0

    def advance(self, cycle):
        """Take in every change that can have happened by cycle."""
        while self.next < len(self.changes) and self.changes[self.next][0] <= cycle:
            earliest, latest, kind, window = self.changes[self.next]
            self.next += 1
            value, request = self.current
            if kind == "fall":
                self.estimate.add(earliest, latest, (value, 0))
                self.request.add(earliest, latest, REQUEST_UNLOCKED)
                self.current = (value, REQUEST_UNLOCKED)
                continue
            low, high = window
            counts = self.running[high] - self.running[low]
            histogram = [counts[:MAGNITUDES].tolist(), counts[MAGNITUDES:].tolist()]
            result = None
            # SHAPED and OFFSET are sampled when the estimate is formed
            offset = None
            if self.setting is not None:
                offset = self.setting.estimate_offset(earliest - 1 + UPDATE_DELAY)
            if high - low < estimator.BEAT_LIMIT:
                result = self.model.frame(histogram, offset)
            self.estimates.append(result)
            self.offsets.append(offset)
            if result is None:
                continue
            table = table_at(self.committed, earliest - 1 + UPDATE_DELAY)
            chooser = estimator.Recommender(table[:8], table[8])
            chooser.current = request
            request = chooser.update(result)
            self.current = (result & 0xFFFF, request)
            self.estimate.add(earliest, latest + 1, (result & 0xFFFF, 1))
            self.request.add(earliest, latest + 1, request)

    def finish(self):
        self.advance(float("inf"))
        return self.estimates


def compare(observer, reads, requests):
    """Mismatches of the observations against the model, in time order.

    A read shows the cycle of its handshake and a frame carries the request
    of its decision cycle.
    """
    items = [(cycle, "read", address, data) for address, cycle, data in reads]
    items += [(start - REQUEST_LEAD, "request", start, seen) for start, seen in requests]
    items.sort(key=lambda item: item[0])
    mismatches = []
    counts = {"estimate_reads": 0, "request_reads": 0, "requests": 0}
    for cycle, kind, address, data in items:
        observer.advance(cycle)
        if kind == "request":
            allowed = observer.request.possible(cycle, cycle)
            counts["requests"] += 1
            if data not in allowed:
                mismatches.append(f"REQUEST {data} in our frame at {address}, model "
                                  f"{sorted(allowed)}")
        elif address == 0x014:
            seen = (data & 0xFFFF, data >> 31 & 1)
            allowed = observer.estimate.possible(cycle, cycle)
            counts["estimate_reads"] += 1
            if seen not in allowed:
                mismatches.append(f"ESTIMATE read at {cycle} gave {seen[0]:04x} valid {seen[1]}, "
                                  "model " + ", ".join(f"{v:04x} valid {k}"
                                                       for v, k in sorted(allowed)))
        else:
            seen = data >> 20 & 15
            allowed = observer.request.possible(cycle, cycle)
            counts["request_reads"] += 1
            if seen not in allowed:
                mismatches.append(f"STATUS.OUR_REQUEST read at {cycle} gave {seen}, model "
                                  f"{sorted(allowed)}")
    return mismatches, counts


def true_snr(run, segment_base, windows):
    """Es/N0 of the frame whose last beat closes each window, None when unknown, and
    whether that frame was shaped.

    A shaped frame's Es/N0 is the mean energy of its own symbols over the
    noise density, below the channel's, which is that of the uniform grid.
    """
    if run["case"].get("mode") == "loopback":
        value = run["case"].get("chan", {}).get("loopback_snr")
        if run["case"].get("shape"):
            value = None
        return [value for _ in windows], [False for _ in windows]
    truth = []
    shaped = []
    for low_cycle, high_cycle in windows:
        found = [p for p in run["peer"] if low_cycle <= p["end"] - segment_base <= high_cycle]
        if len(found) != 1 or found[0]["mode"] != "normal":
            truth.append(None)
            shaped.append(False)
            continue
        snr = found[0]["snr"]
        if found[0]["shaped"]:
            snr += 10 * np.log10(shape_check.frame_energy(run["case"], found[0]) / 10)
        truth.append(snr)
        shaped.append(found[0]["shaped"])
    return truth, shaped


def check_estimator(run, segment, segment_base, transactions, line_frames, report, summary):
    lift = run["lift"]
    llr_rows = run["llr"][segment]
    csr_rows = run["csr"].get(segment, [])
    cycles = tx_policy.handshakes(run["dir"], segment)
    read_count = sum(1 for row in csr_rows if row[3] == "R")
    if cycles is None or len(cycles[1]) != read_count:
        report.fail(f"seg {segment}: the AXI trace lacks the handshakes of the {read_count} "
                    "reads, so the estimator cannot be checked")
        return
    reads, requests = observations(csr_rows, cycles[1], line_frames)
    if not llr_rows:
        # Nothing received, so the receiver never locks and every REQUEST is 8.
        for start, seen in requests:
            if seen != REQUEST_UNLOCKED:
                report.fail(f"seg {segment}: REQUEST {seen} in our frame at {start} with "
                            "nothing received")
        summary["requests_compared"] = summary.get("requests_compared", 0) + len(requests)
        return
    beat_cycles = np.asarray([int(r[1]) for r in llr_rows], dtype=np.int64)
    llr = np.asarray([[int(v) for v in r[2:18]] for r in llr_rows], dtype=np.int64)
    writes = sum(1 for row in csr_rows if row[3] == "W")
    effects = write_effects(run["dir"], segment, writes)
    if effects is None:
        report.fail(f"seg {segment}: the AXI trace lacks handshakes of the {writes} writes, "
                    "so the estimator cannot be modelled")
        return
    lane_class, committed = register_history(csr_rows, effects)
    setting = shape_check.segment_setting(run, segment, report)
    running = beat_histograms(beat_cycles, llr, lane_class)

    # WINDOWS AND COMPARISON
    periods = lock_periods(transactions.events)
    windows, ignored = estimate_windows(close_pulses(transactions), periods, beat_cycles)
    falls = [end for _, end in periods if end is not None]
    observer = Observer(windows, falls, running, lift, committed, setting)
    mismatches, counts = compare(observer, reads, requests)
    estimates = observer.finish()
    if mismatches:
        report.fail(f"seg {segment}: estimator differs from the model in {len(mismatches)} "
                    "observations")
        for message in mismatches[:10]:
            report.fail(f"seg {segment}: {message}")

    # ACCURACY AGAINST THE TRUE ES/N0
    settle = run["case"].get("estimate_settle", 32)
    spans = [(int(beat_cycles[low]) if low < len(beat_cycles) else 0,
              int(beat_cycles[high - 1]) if high > low else 0) for low, high, _ in windows]
    truth, shaped = true_snr(run, segment_base, spans)
    # A shaped frame is scored only with the offset applied, and a uniform one only without
    errors = [abs(estimator.to_signed16(value) / 256.0 - snr)
              for k, (value, snr) in enumerate(zip(estimates, truth))
              if k >= settle and value is not None and snr is not None
              and (observer.offsets[k] is not None) == bool(shaped[k])]
    summary["estimates_modelled"] = summary.get("estimates_modelled", 0) + sum(
        1 for v in estimates if v is not None)
    summary["pulses_ignored"] = summary.get("pulses_ignored", 0) + ignored
    summary["estimate_reads"] = summary.get("estimate_reads", 0) + counts["estimate_reads"]
    summary["request_reads"] = summary.get("request_reads", 0) + counts["request_reads"]
    summary["requests_compared"] = summary.get("requests_compared", 0) + counts["requests"]
    summary["requests_seen"] = sorted(set(summary.get("requests_seen", [])) |
                                      {r for _, r in requests})
    if errors:
        summary["estimate_error_db"] = round(max(summary.get("estimate_error_db", 0.0),
                                                 max(errors)), 3)
        summary["estimates_scored"] = summary.get("estimates_scored", 0) + len(errors)
