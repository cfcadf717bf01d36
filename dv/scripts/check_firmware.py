"""Register-level checks of a top-level run: register file, policy, recommender, counters, irq."""
import bisect
import os
import re

import numpy as np

import regs_header

RATE_MAX = 8
FIRST_LINE_BEAT = 4
DECISION_LEAD = 4           # the encoder samples target and request this long before a frame
WIDE = 400                  # latency allowed to a counted event without a known time
ESTIMATE_LATENCY = 2500     # from a frame's close to the recommendation that its estimate gives
LOCK_SLACK = 64
DEADLINE_LEAD = 200          # a frame's decoding ends by its release less this
EVENT_SLACK = 64


# REGISTER MAP
class RegisterMap:
    """Addresses, access and writable bits, all by the header's names."""

    def __init__(self, header):
        value = header.value
        self.header = header
        self.id_address = value("NYK_ID")
        self.id_value = value("NYK_ID_VALUE")
        self.thresholds = [header.call("NYK_THRESHOLD", e) for e in range(value("NYK_THRESHOLD_COUNT"))]
        self.counters = [value("NYK_COUNTER_FIRST") + 4 * k for k in range(value("NYK_COUNTER_COUNT"))]
        self.names = {}
        for name in ("ID", "CONFIG", "SYNC_CONFIG", "EST_CONFIG", "STATUS", "ESTIMATE",
                     "HYSTERESIS", "TABLE_COMMIT", "IRQ_STATUS", "IRQ_ENABLE", "COUNTER_CONTROL",
                     "SHAPE", "SHAPE_OFFSET"):
            self.names[value("NYK_" + name)] = name
        self.config = value("NYK_CONFIG")
        self.rw_mask = {
            value("NYK_CONFIG"): value("NYK_CONFIG_FORCED_MASK") | value("NYK_CONFIG_FORCED_RATE_MASK")
            | value("NYK_CONFIG_EARLY_STOP_MASK"),
            value("NYK_SYNC_CONFIG"): value("NYK_SYNC_CONFIG_HUNT_THRESHOLD_MASK"),
            value("NYK_EST_CONFIG"): value("NYK_EST_CONFIG_LANE_CLASS_MASK"),
            value("NYK_HYSTERESIS"): value("NYK_HYSTERESIS_VALUE_MASK"),
            value("NYK_IRQ_ENABLE"): value("NYK_IRQ_ALL"),
            value("NYK_SHAPE"): value("NYK_SHAPE_SHAPED_MASK") | value("NYK_SHAPE_PRIOR_MASK"),
            value("NYK_SHAPE_OFFSET"): value("NYK_SHAPE_OFFSET_OFFSET_MASK"),
        }
        for address in self.thresholds:
            self.rw_mask[address] = value("NYK_THRESHOLD_VALUE_MASK")
        self.reset = {
            value("NYK_CONFIG"): value("NYK_CONFIG_RESET"),
            value("NYK_SYNC_CONFIG"): value("NYK_SYNC_CONFIG_RESET"),
            value("NYK_EST_CONFIG"): value("NYK_EST_CONFIG_RESET"),
            value("NYK_HYSTERESIS"): value("NYK_HYSTERESIS_RESET"),
            value("NYK_IRQ_ENABLE"): value("NYK_IRQ_ENABLE_RESET"),
            value("NYK_SHAPE"): value("NYK_SHAPE_RESET"),
            value("NYK_SHAPE_OFFSET"): value("NYK_SHAPE_OFFSET_RESET"),
        }
        for e, address in enumerate(self.thresholds):
            self.reset[address] = value(f"NYK_THRESHOLD{e}_RESET")
        self.read_only = {value("NYK_ID"), value("NYK_STATUS"), value("NYK_ESTIMATE")} | set(self.counters)
        self.write_only = {value("NYK_TABLE_COMMIT"), value("NYK_COUNTER_CONTROL")}
        self.irq_status = value("NYK_IRQ_STATUS")
        self.irq_enable = value("NYK_IRQ_ENABLE")
        self.irq_all = value("NYK_IRQ_ALL")
        self.table_commit = value("NYK_TABLE_COMMIT")
        self.commit_bit = value("NYK_TABLE_COMMIT_COMMIT")
        self.counter_control = value("NYK_COUNTER_CONTROL")
        self.snapshot_bit = value("NYK_COUNTER_CONTROL_SNAPSHOT")
        self.clear_bit = value("NYK_COUNTER_CONTROL_CLEAR")
        self.rate_shift = value("NYK_CONFIG_FORCED_RATE_SHIFT")
        self.rate_mask = value("NYK_CONFIG_FORCED_RATE_MASK")
        self.forced_mask = value("NYK_CONFIG_FORCED_MASK")
        self.early_stop_mask = value("NYK_CONFIG_EARLY_STOP_MASK")
        self.sync_config = value("NYK_SYNC_CONFIG")
        self.hunt_mask = value("NYK_SYNC_CONFIG_HUNT_THRESHOLD_MASK")
        self.est_config = value("NYK_EST_CONFIG")
        self.estimate = value("NYK_ESTIMATE")
        self.estimate_valid = value("NYK_ESTIMATE_VALID_MASK")
        self.hysteresis = value("NYK_HYSTERESIS")
        self.mapped = (set(self.rw_mask) | self.read_only | self.write_only | {self.irq_status})

    def kind(self, address):
        if address not in self.mapped:
            return "unmapped"
        if address in self.read_only:
            return "ro"
        if address in self.write_only:
            return "wo"
        if address == self.irq_status:
            return "w1c"
        return "rw"


def byte_mask(strobe):
    return sum(0xFF << (8 * k) for k in range(4) if strobe >> k & 1)


# HANDSHAKES
def read_axi(run_dir):
    rows = []
    path = os.path.join(run_dir, "axi.trc")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        rows = [line.split() for line in handle if line.strip()]
    out = {}
    for row in rows:
        out.setdefault(int(row[0]), []).append(row)
    return out


def accesses(run, segment, axi_rows, report):
    """Writes and reads of a segment with their exact cycles, paired with the csr trace."""
    rows = axi_rows.get(segment, [])
    channel = {kind: [r for r in rows if r[2] == kind] for kind in ("AW", "W", "B", "BV", "AR", "R", "RV")}
    csr = run["csr"].get(segment, [])
    csr_writes = [r for r in csr if r[3] == "W"]
    csr_reads = [r for r in csr if r[3] == "R"]
    writes = []
    for k, row in enumerate(csr_writes):
        if k >= len(channel["B"]) or k >= len(channel["AW"]) or k >= len(channel["W"]):
            report.fail(f"seg {segment}: write {k} has no handshake in the AXI trace")
            break
        aw, w, b = channel["AW"][k], channel["W"][k], channel["B"][k]
        t = max(int(aw[1]), int(w[1]))
        item = {"address": int(aw[3], 16) & ~3, "data": int(w[3], 16), "strobe": int(w[4], 16),
                "t": t, "effect": t + 1, "b": int(b[1]), "response": int(b[3]),
                "bvalid": int(channel["BV"][k][1]) if k < len(channel["BV"]) else None}
        if item["address"] != int(row[4], 16) & ~3 or item["data"] != int(row[5], 16) or \
                item["response"] != int(row[7]):
            report.fail(f"seg {segment}: write {k} in the AXI trace differs from the csr trace")
        if item["bvalid"] != t + 2:
            report.fail(f"seg {segment}: write to {item['address']:03x} with its later handshake "
                        f"at {t} raised bvalid at {item['bvalid']}, expected {t + 2}")
        writes.append(item)
    reads = []
    for k, row in enumerate(csr_reads):
        if k >= len(channel["AR"]) or k >= len(channel["R"]):
            report.fail(f"seg {segment}: read {k} has no handshake in the AXI trace")
            break
        ar, r = channel["AR"][k], channel["R"][k]
        t = int(ar[1])
        item = {"address": int(ar[3], 16) & ~3, "t": t, "data": int(r[3], 16),
                "response": int(r[4]), "rvalid": int(channel["RV"][k][1]) if k < len(channel["RV"]) else None}
        if item["address"] != int(row[4], 16) & ~3 or item["data"] != int(row[5], 16):
            report.fail(f"seg {segment}: read {k} in the AXI trace differs from the csr trace")
        if item["rvalid"] != t + 2:
            report.fail(f"seg {segment}: read of {item['address']:03x} accepted at {t} raised "
                        f"rvalid at {item['rvalid']}, expected {t + 2}")
        reads.append(item)
    return writes, reads


# REGISTER FILE
class RegisterFile:
    """Expected contents after every write, and the timeline of the fields that act."""

    def __init__(self, regmap):
        self.map = regmap
        self.values = dict(regmap.reset)
        self.committed = (tuple(self.values[a] for a in regmap.thresholds),
                          self.values[regmap.hysteresis])
        self.history = {a: [(-10 ** 9, v)] for a, v in self.values.items()}
        self.commits = [(-10 ** 9, self.committed)]
        self.clears = []          # (effect cycle, bits)
        self.counter_writes = []  # (effect cycle, snapshot, clear)

    def write(self, item):
        """Expected response of a write, applied at its effect cycle."""
        regmap = self.map
        address, data, strobe = item["address"], item["data"], item["strobe"]
        kind = regmap.kind(address)
        mask = byte_mask(strobe)
        if kind in ("unmapped", "ro"):
            return {2} if strobe else {0, 2}
        if strobe == 0:
            return {0}
        if kind == "rw":
            merged = (self.values[address] & ~mask) | (data & mask)
            if address == regmap.config and (merged & regmap.rate_mask) >> regmap.rate_shift > RATE_MAX:
                return {2}
            self.values[address] = merged & regmap.rw_mask[address]
            self.history[address].append((item["effect"], self.values[address]))
            return {0}
        if address == regmap.irq_status:
            bits = data & mask & regmap.irq_all
            if bits:
                self.clears.append((item["effect"], bits))
            return {0}
        if address == regmap.table_commit:
            if data & mask & regmap.commit_bit:
                self.committed = (tuple(self.values[a] for a in regmap.thresholds),
                                  self.values[regmap.hysteresis])
                self.commits.append((item["effect"], self.committed))
            return {0}
        if address == regmap.counter_control:
            bits = data & mask
            snapshot, clear = bool(bits & regmap.snapshot_bit), bool(bits & regmap.clear_bit)
            if snapshot or clear:
                self.counter_writes.append((item["effect"], snapshot, clear))
            return {0}
        return {0}

    def at(self, address, cycle):
        """Value of a RW register in a cycle (a write is seen from effect + 1 on)."""
        value = None
        for effect, new in self.history[address]:
            if effect < cycle:
                value = new
        return value

    def changes(self, address):
        return self.history[address]


def check_registers(run, segment, writes, reads, regmap, report, summary):
    registers = RegisterFile(regmap)
    events = sorted([("w", w["effect"], w) for w in writes] + [("r", r["t"], r) for r in reads],
                    key=lambda e: (e[1], e[0] == "r"))
    compared = refused = 0
    for kind, _, item in events:
        if kind == "w":
            allowed = registers.write(item)
            if item["response"] not in allowed:
                report.fail(f"seg {segment}: write {item['data']:08x} strobe {item['strobe']:x} to "
                            f"{item['address']:03x} at {item['t']} answered {item['response']}, "
                            f"expected {sorted(allowed)}")
            refused += item["response"] == 2
            continue
        address = item["address"]
        access = regmap.kind(address)
        want = None
        response = 0
        if access == "unmapped":
            want, response = 0, 2
        elif access == "wo":
            want = 0
        elif access == "rw":
            want = registers.values[address]
        elif address == regmap.id_address:
            want = regmap.id_value
        if item["response"] != response:
            report.fail(f"seg {segment}: read of {address:03x} at {item['t']} answered "
                        f"{item['response']}, expected {response}")
        if want is not None:
            mask = regmap.rw_mask.get(address, 0xFFFFFFFF)
            compared += 1
            if item["data"] & mask != want:
                report.fail(f"seg {segment}: read of {regmap.names.get(address, hex(address))} "
                            f"at {item['t']} gave {item['data']:08x}, the register model holds "
                            f"{want:08x} under mask {mask:08x}")
    summary["registers_compared"] = summary.get("registers_compared", 0) + compared
    summary["writes_refused"] = summary.get("writes_refused", 0) + refused
    return registers


# TIME-VARYING RECEIVE SETTINGS
def hunt_threshold_by_position(llr_trace, registers, regmap):
    """Per stream position, the threshold in force at the cycle of the word's last bit."""
    changes = registers.changes(regmap.sync_config)
    cycles = np.repeat(np.asarray([c for c, _ in llr_trace], dtype=np.int64), 16)
    if cycles.size < 64:
        return changes[-1][1] & regmap.hunt_mask
    last = cycles[63:]
    out = np.zeros(last.size, dtype=np.int64)
    for effect, value in changes:
        out[last > effect] = value & regmap.hunt_mask
    return out


def segment_registers(run, segment, report):
    header = regs_header.RegisterHeader()
    regmap = RegisterMap(header)
    axi_rows = read_axi(run["dir"])
    if axi_rows is None:
        report.fail("axi.trc missing, the register checks cannot run")
        return regmap, None, [], []
    writes, reads = accesses(run, segment, axi_rows, report)
    registers = RegisterFile(regmap)
    for item in sorted(writes, key=lambda w: w["effect"]):
        registers.write(item)
    return regmap, registers, writes, reads


def predict_with_settings(run, segment, llr_trace, report, summary, setting=None):
    """Receive prediction with HUNT_THRESHOLD and EARLY_STOP as they were written in time.

    EARLY_STOP is sampled when a frame's decoding starts, which is after the
    decision on its length and before its deadline. A frame whose window
    holds an EARLY_STOP change is given the outcome that matches its
    delivery, since the specification allows both.
    """
    from nyk import receiver
    lift = run["lift"]
    regmap, registers, _, _ = segment_registers(run, segment, report)
    if registers is None:
        return 6, receiver.predict(llr_trace, lift, setting=setting)
    threshold = hunt_threshold_by_position(llr_trace, registers, regmap)
    config = registers.changes(regmap.config)
    values = {bool(v & regmap.early_stop_mask) for _, v in config}
    runs = {value: receiver.predict(llr_trace, lift, hunt_threshold=threshold, early_stop=value,
                                    setting=setting)
            for value in values}
    decided = {f.stamp: f.decided_cycle
               for f in receiver.frames(llr_trace, lift, threshold).closed()}
    delivered = {}
    for row in run["minfo"].get(segment, []):
        if int(row[3]):
            delivered[int(row[1])] = int(row[4], 16)
    some = next(iter(runs.values()))
    merged = []
    ambiguous = 0
    for index, frame in enumerate(some):
        first = decided[frame["stamp"]]
        last = frame["release"] - DEADLINE_LEAD
        possible = {bool(registers.at(regmap.config, first) & regmap.early_stop_mask)}
        for effect, value in config:
            if first <= effect < last:
                possible.add(bool(value & regmap.early_stop_mask))
        choice = runs[min(possible)] if len(possible) == 1 else None
        if choice is None:
            # A frame that matches neither was stopped, which only a frame
            # still decoding can be, so it is taken with early stop off.
            ambiguous += 1
            seen = delivered.get(frame["release"])
            choice = runs[False]
            for value in (True, False):
                want = runs[value][index]
                user = want["rate"] | want["iterations"] << 4 | int(want["uncorrectable"]) << 8
                if seen == user:
                    choice = runs[value]
                    break
        merged.append(choice[index])
    summary["early_stop_ambiguous"] = summary.get("early_stop_ambiguous", 0) + ambiguous
    summary["early_stop_off_frames"] = summary.get("early_stop_off_frames", 0) + sum(
        1 for k, f in enumerate(merged) if False in runs and f is runs[False][k])
    return threshold, merged


# TRANSMIT POLICY, EXACT IN FORCED MODE
def check_forced_policy(segment, frames, registers, regmap, report, summary):
    checked = 0
    previous = None
    for frame in frames:
        free = previous is None or not (previous["next"] != previous["rate"] and previous["countdown"] > 0)
        if previous is not None and previous["next"] != previous["rate"] and previous["countdown"] == 0:
            current = previous["next"]
        else:
            current = frame["rate"]
        previous = frame
        if not free:
            continue
        config = registers.at(regmap.config, frame["start"] - DECISION_LEAD)
        if not config & regmap.forced_mask:
            continue
        target = (config & regmap.rate_mask) >> regmap.rate_shift
        checked += 1
        want = (current, target, 3) if target != current else (current, current, 0)
        seen = (frame["rate"], frame["next"], frame["countdown"])
        if seen != want:
            report.fail(f"seg {segment}: frame at {frame['start']} in forced mode with FORCED_RATE "
                        f"{target} carries CURRENT/NEXT/COUNTDOWN {seen}, expected {want}")
    summary["forced_frames_checked"] = summary.get("forced_frames_checked", 0) + checked


# RECOMMENDER
def recommend(table, previous, estimate):
    thresholds, hysteresis = table
    for e in range(8):
        value = thresholds[e] - 0x10000 if thresholds[e] & 0x8000 else thresholds[e]
        if e < previous:
            value += hysteresis
        if estimate >= value:
            return e
    return RATE_MAX


def estimate_points(table, low, high):
    points = {low, high}
    for threshold in table[0]:
        value = threshold - 0x10000 if threshold & 0x8000 else threshold
        for shift in (0, table[1]):
            for step in (-1, 0):
                if low <= value + shift + step <= high:
                    points.add(value + shift + step)
    return points


def check_recommender(run, segment, frames, reads, transactions, registers, option, report, summary):
    """REQUEST of our frames against the committed tables over the estimate range."""
    low, high = (int(round(v * 256)) for v in option["estimate_db"])
    closes = sorted(t["cycle"] for t in transactions.transactions if t["kind"] == "close")
    lock = sorted((e["cycle"], e["kind"] == "locked") for e in transactions.events
                  if e["kind"] in ("locked", "lock_lost"))

    def tables_between(first, last):
        tables = set()
        for k, (effect, table) in enumerate(registers.commits):
            until = registers.commits[k + 1][0] if k + 1 < len(registers.commits) else None
            if effect < last + 1 and (until is None or until + 1 > first - 1):
                tables.add(table)
        return tables

    def possible(sample):
        lost = [cycle for cycle, on in lock if not on and cycle < sample]
        since = lost[-1] if lost else None
        state = {RATE_MAX}
        for close in closes:
            if close >= sample or (since is not None and close <= since + LOCK_SLACK):
                continue
            latest = min(sample, close + ESTIMATE_LATENCY)
            updated = set()
            for table in tables_between(close - 600, latest):
                for previous in state:
                    for estimate in estimate_points(table, low, high):
                        updated.add(recommend(table, previous, estimate))
            state = updated if close + ESTIMATE_LATENCY < sample else state | updated
        return state

    checked = exact = 0
    for frame in frames:
        sample = frame["start"] - DECISION_LEAD
        earlier = [on for cycle, on in lock if cycle < sample - LOCK_SLACK]
        if any(abs(cycle - sample) <= LOCK_SLACK for cycle, _ in lock) or not earlier or not earlier[-1]:
            continue
        allowed = possible(sample)
        checked += 1
        exact += len(allowed) == 1
        if frame["request"] not in allowed:
            report.fail(f"seg {segment}: frame at {frame['start']} requests {frame['request']}, "
                        f"the committed tables allow {sorted(allowed)}")
    status = regs_header.RegisterHeader()
    shift = status.value("NYK_STATUS_OUR_REQUEST_SHIFT")
    mask = status.value("NYK_STATUS_OUR_REQUEST_MASK")
    for read in reads:
        if read["address"] != status.value("NYK_STATUS"):
            continue
        earlier = [on for cycle, on in lock if cycle < read["t"] - LOCK_SLACK]
        if any(abs(cycle - read["t"]) <= LOCK_SLACK for cycle, _ in lock) or not earlier:
            continue
        allowed = possible(read["t"]) if earlier[-1] else {RATE_MAX}
        checked += 1
        exact += len(allowed) == 1
        if (read["data"] & mask) >> shift not in allowed:
            report.fail(f"seg {segment}: STATUS read at {read['t']} shows OUR_REQUEST "
                        f"{(read['data'] & mask) >> shift}, the committed tables allow {sorted(allowed)}")
    summary["requests_checked"] = summary.get("requests_checked", 0) + checked
    summary["requests_exact"] = summary.get("requests_exact", 0) + exact


# COUNTERS
def event_windows(name, events, lift):
    """(earliest, latest, least, most) of each counted event."""
    out = []
    for item in events:
        cycle, least, most = item[0], item[1], item[-1]
        if name in ("corrected_bits", "checked_bits", "iterations"):
            out.append((cycle - 1400, cycle + 16, least, most))
        elif name == "frames_stopped":
            out.append((cycle - 16, cycle + 16, least, most))
        elif name in ("frames_delivered", "frames_uncorrectable"):
            out.append((cycle - 16, cycle + 16, least, most))
        elif name in ("frames_sent", "fill_frames_sent"):
            out.append((cycle - 64, cycle + 8, least, most))
        elif name == "framing_errors":
            out.append((cycle, cycle + 32, least, most))
        else:
            out.append((cycle - 16, cycle + WIDE, least, most))
    return out


def check_counter_chain(run, segment, registers, reads, events, regmap, report, summary):
    """Snapshots summed across every SNAPSHOT and CLEAR since the last plain CLEAR.

    An increment in the cycle of a snapshot or a clear must be counted exactly
    once, so the chain of snapshots adds up to the events seen, wherever the
    writes fell.
    """
    from check_top import COUNTERS
    windows = {name: event_windows(name, items, run["lift"]) for name, items in events.items()}
    control = registers.counter_writes
    anchor = -10 ** 9
    carried = {name: 0 for name in COUNTERS.values()}
    compared = exact = 0
    for k, (effect, snapshot, clear) in enumerate(control):
        following = control[k + 1][0] if k + 1 < len(control) else None
        if snapshot:
            taken = {}
            for read in reads:
                if read["address"] not in COUNTERS or read["t"] <= effect:
                    continue
                if following is not None and read["t"] > following:
                    continue
                taken.setdefault(COUNTERS[read["address"]], read["data"])
            for name, data in taken.items():
                total = carried[name] + data
                low = sum(w[2] for w in windows[name] if w[0] >= anchor and w[1] < effect)
                high = sum(w[3] for w in windows[name] if w[1] >= anchor and w[0] < effect)
                compared += 1
                exact += low == high
                if not low <= total <= high:
                    report.fail(f"seg {segment}: {name} snapshot at {effect} reads {data}, with "
                                f"{carried[name]} taken by earlier snapshots and clears the count "
                                f"is {total}, expected {low}" + (f" to {high}" if high != low else ""))
            if clear:
                if len(taken) != len(COUNTERS):
                    report.fail(f"seg {segment}: SNAPSHOT and CLEAR at {effect} without a read "
                                "of every counter, the chain cannot go on")
                    break
                for name, data in taken.items():
                    carried[name] += data
        elif clear:
            anchor = effect
            carried = {name: 0 for name in COUNTERS.values()}
    summary["counter_chain_compared"] = summary.get("counter_chain_compared", 0) + compared
    summary["counter_chain_exact"] = summary.get("counter_chain_exact", 0) + exact


# SNAPSHOT AND CLEAR AGAINST ONE INCREMENT
STEP_REACH = 16


def counter_steps(run, segment, registers, reads, line_frames, info_out, report, summary):
    """Where a snapshot and a clear swept across one periodic increment stop counting it.

    A snapshot in the cycle of an increment leaves it out and a clear in that
    cycle keeps it, so the first snapshot offset that counts the increment is
    exactly one more than the last clear offset that keeps it. The increment's
    own latency cancels out.
    """
    from check_top import COUNTERS
    names = {"frames_delivered": ["frames_delivered"],
             "frames_sent": ["frames_sent", "fill_frames_sent"]}
    times = {"frames_delivered": sorted(f["last"] for f in info_out),
             "frames_sent": sorted(f["start"] for f in line_frames)}
    control = registers.counter_writes
    for counter, parts in names.items():
        events = times[counter]

        def value(read_after, before):
            got = {}
            for read in reads:
                if read_after < read["t"] and (before is None or read["t"] <= before) and \
                        read["address"] in COUNTERS and COUNTERS[read["address"]] in parts:
                    got.setdefault(COUNTERS[read["address"]], read["data"])
            return sum(got.values()) if len(got) == len(parts) else None

        def nearest(cycle):
            close = [e for e in events if abs(e - cycle) <= STEP_REACH]
            return close[0] if len(close) == 1 else None

        def near(cycle):
            return any(abs(e - cycle) <= STEP_REACH for e in events)

        snapshots, clears = {}, {}
        last_clear = None
        fresh = False
        for k, (effect, snapshot, clear) in enumerate(control):
            if clear and not snapshot:
                last_clear, fresh = effect, True
                continue
            if not snapshot or clear:
                last_clear = None
                continue
            following = control[k + 1][0] if k + 1 < len(control) else None
            seen = value(effect, following)
            if seen is None or last_clear is None:
                continue
            event = nearest(effect)
            if event is not None and not near(last_clear):
                before = sum(1 for e in events if last_clear <= e < effect - STEP_REACH)
                snapshots.setdefault(effect - event, set()).add(seen - before)
            event = nearest(last_clear)
            if event is not None and fresh and not near(effect):
                others = sum(1 for e in events if last_clear + STEP_REACH < e < effect)
                clears.setdefault(last_clear - event, set()).add(seen - others)
            fresh = False

        def step(outcomes, rising):
            if any(len(v) != 1 or not v <= {0, 1} for v in outcomes.values()):
                report.fail(f"seg {segment}: {counter} around one increment counts "
                            f"{sorted((k, sorted(v)) for k, v in outcomes.items())}")
                return None
            offsets = sorted(outcomes)
            flags = [next(iter(outcomes[k])) for k in offsets]
            if flags != sorted(flags, reverse=not rising) or len(set(flags)) != 2:
                report.fail(f"seg {segment}: {counter} sweep does not show one step "
                            f"({list(zip(offsets, flags))})")
                return None
            return offsets, flags

        taken = step(snapshots, True)
        kept = step(clears, False)
        if taken is None or kept is None:
            continue
        first_taken = min(k for k, f in zip(*taken) if f)
        last_kept = max(k for k, f in zip(*kept) if f)
        summary[f"step_{counter}"] = [first_taken, last_kept]
        if first_taken - last_kept != 1:
            report.fail(f"seg {segment}: {counter} is first in a snapshot {first_taken} cycles "
                        f"after the event and last kept by a clear {last_kept} cycles after it, "
                        "so a snapshot and a clear in one cycle do not split the increment as "
                        "the spec says")


# INTERRUPT
def sticky_windows(run, segment, transactions, predicted, info_out, events):
    """(earliest, latest, sure) of every event of each IRQ_STATUS bit."""
    bits = {b: [] for b in range(6)}
    for event in transactions.events:
        if event["kind"] == "lock_lost":
            bits[0].append((event["cycle"] - 16, event["cycle"] + WIDE, True))
        if event["kind"] == "frame_dropped":
            bits[1].append((event["cycle"] - 16, event["cycle"] + WIDE, True))
        if event["kind"] == "rx_rate_change":
            early = event["cycle"] - (8 + 36 * run["lift"] // 16) - 16
            bits[5].append((early, event["cycle"] + WIDE, True))
    for frame in info_out:
        if frame["user"] >> 8 & 1:
            bits[2].append((frame["first"] - 1400, frame["last"] + EVENT_SLACK, True))
    for cycle, _ in events["framing_errors"]:
        bits[3].append((cycle, cycle + EVENT_SLACK, True))
    for frame in predicted:
        if frame.get("stopped"):
            at = frame["release"] - 200
            bits[4].append((at - 16, at + 16, True))
        elif frame.get("may_stop"):
            at = frame["release"] - 200
            bits[4].append((at - 16, at + 16, False))
    return bits


def calibrate(bits, clears, enable_at, enable_changes, level, segment, report, summary, option,
              info_out):
    """Fix the latency of UNCORRECTABLE from irq rises that only it can explain."""
    if not option.get("calibrate_uncorrectable"):
        return bits
    flagged = [f for f in info_out if f["user"] >> 8 & 1]
    delays = set()
    for index, (value_cycle, value) in enumerate(level):
        if not value or index == 0:
            continue
        rise = value_cycle
        if any(rise - 4 <= effect <= rise for effect, _ in enable_changes):
            continue
        others = [w for b, items in bits.items() if b != 2 for w in items
                  if enable_at(rise - 2) >> b & 1 and w[0] <= rise - 2 <= w[1]]
        if others:
            continue
        near = [f for f in flagged if f["first"] - 1400 <= rise - 2 <= f["last"] + EVENT_SLACK]
        if len(near) == 1:
            delays.add(rise - 2 - near[0]["last"])
    if len(delays) != 1:
        report.fail(f"seg {segment}: UNCORRECTABLE latency not fixed by the irq rises "
                    f"(delays {sorted(delays)})")
        return bits
    delay = delays.pop()
    report.note(f"seg {segment}: UNCORRECTABLE is set {delay} cycles after the flagged frame's tlast")
    bits = dict(bits)
    bits[2] = [(f["last"] + delay, f["last"] + delay, True) for f in flagged]
    hits = sum(1 for effect, mask in clears if mask & 4 and
               any(w[0] == effect for w in bits[2]))
    summary["irq_same_cycle_clears"] = summary.get("irq_same_cycle_clears", 0) + hits
    return bits


def check_irq_exact(run, segment, registers, reads, transactions, predicted, info_out, events,
                    regmap, option, report, summary):
    """IRQ_STATUS reads and the irq level against a three-valued sticky model."""
    path = os.path.join(run["dir"], "irq.trc")
    with open(path) as handle:
        level = [(int(r[1]), int(r[2])) for r in (line.split() for line in handle)
                 if r and int(r[0]) == segment]
    from check_top import segment_span
    base, last_global = segment_span(run, segment)
    end = last_global - base
    clears = registers.clears

    def enable_at(cycle):
        return registers.at(regmap.irq_enable, cycle) or 0

    bits = sticky_windows(run, segment, transactions, predicted, info_out, events)
    bits = calibrate(bits, clears, enable_at, registers.changes(regmap.irq_enable), level, segment,
                     report, summary, option, info_out)

    # bit value in every cycle: 0, 1 or None for unknown
    value = {}
    for b, items in bits.items():
        clear_at = sorted(effect for effect, mask in clears if mask >> b & 1)
        clear_set = set(clear_at)
        cover = np.zeros(end + 3, dtype=np.int64)
        ends = {}
        exact_at = set()
        for first, last, sure in items:
            first, last = max(first, 0), min(last, end + 1)
            if first > last:
                continue
            cover[first] += 1
            cover[last + 1] -= 1
            if sure:
                ends.setdefault(last, []).append(first)
                if first == last:
                    exact_at.add(last)
        cover = np.cumsum(cover)
        series = [0] * (end + 2)
        state = 0
        for cycle in range(end + 1):
            series[cycle] = state
            if cycle in clear_set:
                state = 1 if cycle in exact_at else (None if cover[cycle] else 0)
                continue
            if cycle in ends:
                cut = any(bisect.bisect_left(clear_at, first) < bisect.bisect_right(clear_at, cycle)
                          for first in ends[cycle])
                state = 1 if (not cut or state == 1) else None
            elif cover[cycle] and state != 1:
                state = None
        series[end + 1] = state
        value[b] = series

    def irq_expected(cycle):
        enable = enable_at(cycle)
        states = [value[b][cycle] for b in bits if enable >> b & 1]
        if any(s == 1 for s in states):
            return 1
        if all(s == 0 for s in states):
            return 0
        return None

    level_cycles = [t for t, _ in level]

    def irq_seen(cycle):
        index = bisect.bisect_right(level_cycles, cycle) - 1
        return level[index][1] if index >= 0 else 0

    compared = 0
    wrong = 0
    changes = sorted({t for t, _ in level} | {e + 1 for e, _ in clears} | {e + 2 for e, _ in clears}
                     | {e + 1 for e, _ in registers.changes(regmap.irq_enable)}
                     | {e + 2 for e, _ in registers.changes(regmap.irq_enable)})
    points = sorted(set(range(1, end + 1, 7)) | {c for c in changes if 1 <= c <= end}
                    | {c + 1 for c in changes if 1 <= c + 1 <= end})
    for cycle in points:
        want = irq_expected(cycle - 1)
        if want is None:
            continue
        compared += 1
        if irq_seen(cycle) != want and wrong < 5:
            wrong += 1
            report.fail(f"seg {segment}: irq is {irq_seen(cycle)} at {cycle}, IRQ_STATUS and "
                        f"IRQ_ENABLE in the cycle before give {want}")

    status_compared = 0
    for read in reads:
        if read["address"] != regmap.irq_status:
            continue
        for b in bits:
            states = {value[b][c] for c in (read["t"], read["t"] + 1) if c <= end + 1}
            if None in states or len(states) != 1:
                continue
            status_compared += 1
            if (read["data"] >> b & 1) != states.pop():
                report.fail(f"seg {segment}: IRQ_STATUS read at {read['t']} gives "
                            f"{read['data']:02x}, bit {b} should be {1 - (read['data'] >> b & 1)}")
        if read["data"] & ~regmap.irq_all:
            report.fail(f"seg {segment}: IRQ_STATUS read at {read['t']} sets bits outside the events")
    summary["irq_cycles_compared"] = summary.get("irq_cycles_compared", 0) + compared
    summary["irq_status_bits_compared"] = summary.get("irq_status_bits_compared", 0) + status_compared


# ESTIMATE WITH SKIPPED WINDOWS
def check_estimate_hold(run, segment, reads, registers, regmap, report, summary):
    """ESTIMATE holds while the model's estimator skips every window for want of one class."""
    from nyk import estimator
    beats = [(int(r[1]), [int(v) for v in r[2:18]]) for r in run["llr"].get(segment, [])]
    estimates = [r for r in reads if r["address"] == regmap.estimate]
    held = 0
    for first, second in zip(estimates, estimates[1:]):
        span = [lanes for cycle, lanes in beats if first["t"] - 3000 <= cycle <= second["t"]]
        if not span:
            continue
        classes = {registers.at(regmap.est_config, c)
                   for c in range(first["t"] - 3000, second["t"] + 1)}
        counts = [estimator.histogram_array(np.asarray(span, dtype=np.int64), c) for c in classes]
        if any(estimator.frame_features(c, run["lift"]) is not None for c in counts):
            continue
        held += 1
        if first["data"] != second["data"]:
            report.fail(f"seg {segment}: ESTIMATE moved from {first['data']:08x} to "
                        f"{second['data']:08x} while every window lacks a lane class "
                        f"(LANE_CLASS {sorted(hex(c) for c in classes)})")
    summary["estimate_holds"] = summary.get("estimate_holds", 0) + held


# FILL SEQUENCE
FILL_SEED = 0x7FFFFF


def fill_words(state, bits):
    """The next bits of the fill sequence as 64-bit words, and the state after them."""
    words = []
    word = 0
    for n in range(bits):
        q = (state >> 22 ^ state >> 17) & 1
        state = (state << 1 & FILL_SEED) | q
        word |= q << (n % 64)
        if n % 64 == 63:
            words.append(word)
            word = 0
    return words, state


def check_fill_sequence(run, segment, line_frames, report, summary):
    """Fill frames carry the fill sequence, restarted by reset and run on across fill frames."""
    with open(os.path.join(regs_header.ROOT, "doc", "interface.rst")) as handle:
        stated = re.search(r"first information beat of the first fill frame after reset is "
                           r"(0x[0-9A-Fa-f]+)", " ".join(handle.read().split()))
    if stated is None or fill_words(FILL_SEED, 64)[0][0] != int(stated.group(1), 16):
        report.fail("the fill sequence generator does not give the first beat the spec states")
        return
    state = FILL_SEED
    checked = 0
    for frame in line_frames:
        if not frame["fill"]:
            continue
        want, state = fill_words(state, 24 * run["lift"])
        checked += 1
        if frame["words"] != want:
            wrong = sum(1 for a, b in zip(frame["words"], want) if a != b)
            report.fail(f"seg {segment}: fill frame {checked} at {frame['start']} carries "
                        f"{frame['words'][0]:016x} first, the fill sequence gives {want[0]:016x} "
                        f"({wrong} of {len(want)} words differ)")
            break
    summary["fill_frames_compared"] = summary.get("fill_frames_compared", 0) + checked


# LINE FRAME CUT BY A RESET
def add_cut_frame(run, segment, line_frames, events):
    """A line frame that a reset cuts short may or may not have been counted as sent."""
    if segment + 1 not in run["segments"] or not line_frames:
        return
    rows = [r for r in run["mcode"].get(segment, []) if int(r[1]) > line_frames[-1]["end"]]
    if len(rows) < 4:
        return
    words = [int(r[2], 16) for r in rows[:4]]
    align = sum(word << (16 * k) for k, word in enumerate(words))
    from check_top import ALIGN_WORD
    name = "frames_sent" if align == ALIGN_WORD else "fill_frames_sent"
    events[name].append((int(rows[0][1]), 0, 1))


# RESET
def reset_cover(run, segment, transactions, line_frames, report, summary):
    """What was in flight when the reset that ends this segment came."""
    from check_top import segment_span, framing, latency
    from est_check import CLOSE_DELAY
    if segment + 1 not in run["segments"]:
        return
    base, last_global = segment_span(run, segment)
    last = last_global - base
    in_decode = [f for f in transactions.closed() if f.tested_cycle >= 0
                 and f.tested_cycle + CLOSE_DELAY <= last < f.stamp + latency(f.rate)]
    peer_mid = [p for p in run["peer"] if p["start"] <= last_global < p["end"]]
    rows = run["sinfo"].get(segment, [])
    per_frame = 24 * run["lift"] // 64
    frames, _, _ = framing(rows, run["lift"])
    whole = sum(per_frame for _ in frames)
    partial = len(rows) > 0 and int(rows[-1][3]) == 0
    summary["reset_frames_in_decode"] = min(summary.get("reset_frames_in_decode", 99), len(in_decode))
    summary["reset_llr_mid_frame"] = summary.get("reset_llr_mid_frame", 0) + int(bool(peer_mid))
    summary["reset_info_mid_frame"] = summary.get("reset_info_mid_frame", 0) + int(partial)
    report.note(f"seg {segment}: reset with {len(in_decode)} frames in decode, peer "
                f"{'in' if peer_mid else 'between'} frames, s_info "
                f"{'in mid-frame' if partial else 'between frames'} ({len(rows) - whole} loose beats)")

    # PHASE THAT THE RESET HIT
    phase = run.get("reset_phase", {}).get(segment + 1, "plain")
    summary["reset_phases"] = sorted(set(summary.get("reset_phases", [])) | {phase})
    edge = run.get("reset_edge", {}).get(segment + 1)
    if edge is None:
        report.fail(f"seg {segment}: the first reset cycle was not logged")
        return
    info_valid, info_last, write_taken, read_taken = edge[:4]
    beats = run["minfo"].get(segment, [])
    closed = max((k for k, r in enumerate(beats) if int(r[3])), default=-1)
    trailing = len(beats) - closed - 1
    per_info = 24 * run["lift"] // 64
    # The tlast beat, or the one before it, was due in the first reset cycle.
    if trailing == per_info - 1:
        summary["reset_in_tlast_beat"] = summary.get("reset_in_tlast_beat", 0) + 1
    if trailing == per_info - 2:
        summary["reset_before_tlast_beat"] = summary.get("reset_before_tlast_beat", 0) + 1
    if write_taken or read_taken:
        summary["reset_on_response"] = summary.get("reset_on_response", 0) + 1

    # RATE CHANGES RUNNING AT THE RESET
    sent = [f for f in line_frames if f["start"] <= last]
    if sent and sent[-1]["next"] != sent[-1]["rate"]:
        summary["reset_tx_pending"] = summary.get("reset_tx_pending", 0) + 1
    heard = [p for p in run["peer"] if p["start"] <= last_global]
    if heard and heard[-1]["next"] != heard[-1]["rate"]:
        summary["reset_peer_pending"] = summary.get("reset_peer_pending", 0) + 1
    report.note(f"seg {segment}: reset phase {phase}, m_info valid/last {info_valid}/{info_last} "
                f"in its first cycle after {trailing} beats of an open frame, our line "
                f"{'in a countdown' if sent and sent[-1]['next'] != sent[-1]['rate'] else 'steady'}, "
                f"peer {'in a countdown' if heard and heard[-1]['next'] != heard[-1]['rate'] else 'steady'}")


def check_segment(run, segment, transactions, predicted, line_frames, info_out, events, report,
                  summary):
    option = run["case"].get("firmware", {})
    regmap, registers, writes, reads = segment_registers(run, segment, report)
    if registers is None:
        return
    check_registers(run, segment, writes, reads, regmap, report, summary)
    if option.get("exact_policy"):
        check_forced_policy(segment, line_frames, registers, regmap, report, summary)
    if option.get("recommender"):
        check_recommender(run, segment, line_frames, reads, transactions, registers,
                          option["recommender"], report, summary)
    if option.get("counter_steps"):
        counter_steps(run, segment, registers, reads, line_frames, info_out, report, summary)
    if option.get("counter_chain"):
        check_counter_chain(run, segment, registers, reads, events, regmap, report, summary)
    if option.get("irq_model"):
        check_irq_exact(run, segment, registers, reads, transactions, predicted, info_out, events,
                        regmap, option, report, summary)
    if option.get("estimate_hold"):
        check_estimate_hold(run, segment, reads, registers, regmap, report, summary)
    if option.get("fill_first"):
        if not line_frames or not line_frames[0]["fill"] or line_frames[0]["rate"] != RATE_MAX:
            report.fail(f"seg {segment}: the first line frame is not a fill frame at rate {RATE_MAX}")
        else:
            summary["fill_first_checked"] = summary.get("fill_first_checked", 0) + 1
        rows = run["mcode"].get(segment, [])
        if rows and int(rows[0][1]) != FIRST_LINE_BEAT:
            report.fail(f"seg {segment}: first m_code beat at {rows[0][1]}, expected "
                        f"{FIRST_LINE_BEAT} cycles after rst falls")
    if option.get("fill_sequence"):
        check_fill_sequence(run, segment, line_frames, report, summary)
    if option.get("reset_cover"):
        reset_cover(run, segment, transactions, line_frames, report, summary)
        if segment > 0:
            summary["delivered_after_reset"] = min(summary.get("delivered_after_reset", 1 << 30),
                                                   len(info_out))
