import os
import random
import re

from dm import arith

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))


def receive_latency():
    """The receive latency as the shared definitions give it."""
    with open(os.path.join(ROOT, "rtl", "nyk_defs.vh")) as handle:
        found = re.search(r"`define NYK_DM_RX_LATENCY\s+(\d+)", handle.read())
    if not found:
        raise SystemExit("NYK_DM_RX_LATENCY not found in rtl/nyk_defs.vh")
    return int(found.group(1))


LATENCY = receive_latency()
BLOCKS = 28
TRACE_FIELDS = ("tvalid", "tlast", "tuser", "tdata", "done", "shaped", "bad", "errors", "free",
                "free_index", "raw_read_enable", "raw_read_buffer", "raw_read_addr")


class Shape:
    def __init__(self, lift):
        self.lift = lift
        self.n = lift // 2
        self.beats = 3 * lift // 8
        self.info_bits = 24 * lift
        self.raw_start = BLOCKS * self.n

    def size(self, weight):
        return arith.size(self.n, weight)

    def client_bits(self, weight):
        if weight == 0:
            return self.info_bits
        return BLOCKS * self.size(weight) + 10 * self.lift

    def packet_beats(self, weight):
        return -(-self.client_bits(weight) // 64)


# PACKET CONTENTS

def packet(shape, frame):
    """Beats and sideband of a frame's packet, as the Packets section lays them out."""
    info = []
    for word in frame["beats"]:
        info.extend((word >> i) & 1 for i in range(64))
    weight = frame["weight"]
    if weight == 0:
        bits = info
    else:
        k = shape.size(weight)
        bits = []
        for x in frame["x"]:
            bits.extend((x >> (k - 1 - i)) & 1 for i in range(k))
        bits.extend(info[shape.raw_start:])
    assert len(bits) == shape.client_bits(weight)
    beats = []
    for start in range(0, len(bits), 64):
        beats.append(sum(bit << i for i, bit in enumerate(bits[start:start + 64])))
    errors = sum(frame["errors"])
    weight_error = int(errors > 0)
    bad = int(frame["uncorrectable"] or weight_error or frame["change"])
    user = (frame["uncorrectable"] | weight_error << 1 | frame["change"] << 2 | bad << 3
            | frame["rate"] << 4)
    last_bits = len(bits) - 64 * (len(beats) - 1)
    return beats, user, last_bits, errors, bad


# STIMULUS

class Plan:
    def __init__(self, shape, rng):
        self.shape = shape
        self.rng = rng
        self.events = {}
        self.expect = {}
        self.frames = []

    def put(self, cycle, **fields):
        self.events.setdefault(cycle, {}).update(fields)

    def want(self, cycle, **fields):
        self.expect.setdefault(cycle, {}).update(fields)


def deadlines(shape, frame):
    """Latest cycle for each result: its first word is read five cycles later,
    and the weight errors are needed for the first beat's sideband."""
    t = frame["t"]
    beats = shape.packet_beats(frame["weight"])
    k = shape.size(frame["weight"])
    first_read = t + LATENCY - 3 - beats
    limits = [first_read + (j * k) // 64 - 5 for j in range(BLOCKS)]
    limits[-1] = min(limits[-1], t + LATENCY - beats)
    return limits


def result_times(shape, frame, cursor, count, rng):
    start = max(cursor + 1, frame["t0"] + 2)
    if frame["kind"] == "abort":
        # Late enough, at times, to come after the next frame took the buffer
        start = max(start, frame["abort_cycle"] + rng.choice([-40, 0, 120, 250]))
    if count == 0:
        return []
    if frame["mode"] == "deadline" and count == BLOCKS:
        limits = deadlines(shape, frame)
        times = [0] * BLOCKS
        times[-1] = limits[-1]
        for j in range(BLOCKS - 2, -1, -1):
            times[j] = min(limits[j], times[j + 1] - 1)
        if times[0] >= start:
            return times
    step = rng.choice([1, 1, 2, 3])
    base = start + rng.randint(0, 60)
    times = [base + step * j for j in range(count)]
    if frame["kind"] == "good":
        limits = deadlines(shape, frame)
        assert all(a <= b for a, b in zip(times, limits)), "results planned past their deadline"
    return times


def plan_frames(lift, seed):
    rng = random.Random(seed * 7919 + lift)
    shape = Shape(lift)
    plan = Plan(shape, rng)
    weights = list(range(shape.n // 2 + 1))
    rng.shuffle(weights)
    weights += [0, 1, shape.n // 2] + [rng.randint(0, shape.n // 2) for _ in range(6)]
    # Two unshaped frames back to back with no gap, so that their packets touch
    weights += [0, 0]
    touching = len(weights) - 1
    for c in range(3):
        plan.put(c, rst=1)
    free_at = [-1, -1]
    t_history = [-10 ** 6, -10 ** 6]
    last_gap = 0
    cursor = 0
    reset_at = None
    reset_index = len(weights) // 2
    for index, weight in enumerate(weights):
        gap = rng.choices([456, 200, rng.randint(457, 900)], [60, 15, 25])[0]
        if plan.frames and plan.frames[-1]["kind"] == "abort" and rng.random() < 0.5:
            gap = 200
        if last_gap == 200 and gap == 200:
            gap = 456
        t = max(t_history[-1] + gap, t_history[-2] + 656, shape.beats + 10)
        if index == touching:
            t = t_history[-1] + shape.beats
        t0 = t - (shape.beats - 1)
        while min(free_at) >= t0:
            t0 = min(free_at) + 1
            t = t0 + shape.beats - 1
        if reset_at is not None and t0 <= reset_at + 3:
            t0 = reset_at + 4 + rng.randint(0, 30)
            t = t0 + shape.beats - 1
        last_gap = t - t_history[-1]
        t_history = [t_history[-1], t]
        buffer = 0 if free_at[0] < t0 else 1
        kind = "abort" if rng.random() < 0.15 and index < touching - 1 else "good"
        frame = {
            "index": index, "t": t, "t0": t0, "buffer": buffer, "weight": weight, "kind": kind,
            "beats": [rng.getrandbits(64) for _ in range(shape.beats)],
            "change": rng.getrandbits(1), "uncorrectable": int(rng.random() < 0.2),
            "rate": rng.getrandbits(4),
            "mode": "deadline" if rng.random() < 0.35 else "early",
        }
        k = shape.size(weight)
        corner = rng.random()
        if corner < 0.1:
            frame["x"] = [0] * BLOCKS
        elif corner < 0.2:
            frame["x"] = [(1 << k) - 1] * BLOCKS
        else:
            frame["x"] = [rng.getrandbits(k) if k else 0 for _ in range(BLOCKS)]
        frame["errors"] = [int(rng.random() < 0.05) for _ in range(BLOCKS)] \
            if rng.random() < 0.5 else [0] * BLOCKS
        if kind == "abort":
            frame["errors"] = [int(rng.random() < 0.3) for _ in range(BLOCKS)]
        if frame["mode"] == "deadline" and rng.random() < 0.4:
            # Only the last block, taken as late as the first beat allows
            frame["errors"] = [0] * (BLOCKS - 1) + [1]
        if weight == 0:
            frame["errors"] = [0] * BLOCKS
        frame["garbage"] = rng.random() < 0.5
        for beat, word in enumerate(frame["beats"]):
            plan.put(t0 + beat, memory=(buffer, beat, word))
        plan.put(t0 + 1, store=(buffer, weight))
        if kind == "good":
            count = BLOCKS if weight else 0
            plan.put(t + 1, frame=(weight, frame["change"], frame["uncorrectable"], frame["rate"],
                                   buffer))
        else:
            count = rng.randint(0, BLOCKS) if weight else 0
            end = rng.randint(t0, t)
            frame["abort_cycle"] = end + 1
            plan.put(end + 1, abort=(buffer, count))
        times = result_times(shape, frame, cursor, count, rng)
        for j, when in enumerate(times):
            x = frame["x"][j]
            if frame["garbage"]:
                x |= rng.getrandbits(shape.n) & ~((1 << k) - 1)
            plan.put(when, result=(x, frame["errors"][j]))
        if times:
            cursor = times[-1]
        frame["times"] = times
        if kind == "good":
            free_at[buffer] = t + LATENCY
        else:
            free_at[buffer] = frame["abort_cycle"] - 1
        plan.frames.append(frame)
        if index == reset_index:
            # Reset five beats before this frame's packet ends
            reset_at = t + LATENCY - 5
            for c in range(reset_at, reset_at + 3):
                plan.put(c, rst=1)
            free_at = [reset_at + 3, reset_at + 3]
            cursor = reset_at + 3
            t_history = [reset_at - 10 ** 6, reset_at - 10 ** 5]
    plan.reset_at = reset_at
    return shape, plan


def expectations(shape, plan):
    reset_at = plan.reset_at
    for frame in plan.frames:
        before_reset = reset_at is None or frame["t0"] < reset_at
        if frame["kind"] == "abort":
            continue
        beats, user, last_bits, errors, bad = packet(shape, frame)
        last = frame["t"] + LATENCY
        first = last - len(beats) + 1
        for j, word in enumerate(beats):
            cycle = first + j
            if before_reset and reset_at is not None and cycle >= reset_at:
                break
            valid_bits = last_bits if cycle == last else 64
            plan.want(cycle, tvalid=1, tlast=int(cycle == last), tdata=word,
                      tuser=user | valid_bits << 8)
        if before_reset and reset_at is not None and last >= reset_at:
            continue
        plan.want(last, done=1, shaped=int(frame["weight"] > 0), bad=bad, errors=errors,
                  free=1, free_index=frame["buffer"])


def drop_after_reset(plan):
    """Events of frames begun before the reset stop at the reset."""
    reset_at = plan.reset_at
    if reset_at is None:
        return
    early = [frame for frame in plan.frames if frame["t0"] < reset_at]
    for cycle, event in plan.events.items():
        if cycle < reset_at:
            continue
        for name in ("memory", "store", "frame", "abort", "result"):
            if name in event and owner(early, plan.shape, cycle, name) is not None:
                del event[name]


def owner(frames, shape, cycle, name):
    for frame in frames:
        if name == "memory" and frame["t0"] <= cycle < frame["t0"] + shape.beats:
            return frame
        if name == "store" and cycle == frame["t0"] + 1:
            return frame
        if name == "frame" and frame["kind"] == "good" and cycle == frame["t"] + 1:
            return frame
        if name == "abort" and frame.get("abort_cycle") == cycle:
            return frame
        if name == "result" and cycle in frame["times"]:
            return frame
    return None


def generate(lift, seed):
    shape, plan = plan_frames(lift, seed)
    drop_after_reset(plan)
    expectations(shape, plan)
    length = max(max(plan.events), max(plan.expect)) + 20
    lines = []
    for c in range(length):
        event = plan.events.get(c, {})
        store = event.get("store", (0, 0))
        abort = event.get("abort", (0, 0))
        frame = event.get("frame", (0, 0, 0, 0, 0))
        result = event.get("result", (0, 0))
        memory = event.get("memory", (0, 0, 0))
        fields = [event.get("rst", 0),
                  int("store" in event), store[0], store[1],
                  int("abort" in event), abort[0], abort[1],
                  int("frame" in event), frame[0], frame[1], frame[2], frame[3], frame[4],
                  int("result" in event), result[0], result[1],
                  int("memory" in event), memory[0], memory[1], memory[2]]
        lines.append(" ".join("%x" % value for value in fields))
    stats = {"frames": len(plan.frames),
             "shaped": sum(1 for f in plan.frames if f["weight"] and f["kind"] == "good"),
             "aborted": sum(1 for f in plan.frames if f["kind"] == "abort"),
             "deadline": sum(1 for f in plan.frames if f["mode"] == "deadline"
                             and f["kind"] == "good" and f["weight"])}
    return lines, {"cycles": length, "expect": plan.expect, "stats": stats}


# CHECK

def known(text):
    """A traced value, or -1 when the simulator shows unknown bits, which match nothing."""
    if re.search(r"[xXzZ]", text):
        return -1
    return int(text, 16)


def check(trace_lines, expected):
    expect = expected["expect"]
    errors = []
    seen = {"beats": 0, "packets": 0}
    rows = 0
    for line in trace_lines:
        parts = line.split()
        if len(parts) != len(TRACE_FIELDS) + 1:
            errors.append("unparsed trace line: " + line.strip())
            continue
        rows += 1
        c = int(parts[0])
        got = {name: known(value) for name, value in zip(TRACE_FIELDS, parts[1:])}
        want = expect.get(c, {})
        if got["tvalid"] != want.get("tvalid", 0):
            errors.append(f"cycle {c}: m_data_tvalid {got['tvalid']}, expected {want.get('tvalid', 0)}")
        for name in ("tlast", "tuser", "tdata", "done", "shaped", "bad", "errors"):
            if got[name] != want.get(name, 0):
                errors.append(f"cycle {c}: {name} {got[name]:x}, expected {want.get(name, 0):x}")
        seen["beats"] += got["tvalid"]
        seen["packets"] += got["done"]
        want_free = (want.get("free", 0), want.get("free_index", 0))
        if (got["free"], got["free_index"] if got["free"] else 0) != want_free:
            errors.append(f"cycle {c}: buffer_free {got['free']} of buffer {got['free_index']}, "
                          f"expected {want_free[0]} of buffer {want_free[1]}")
    if rows != expected["cycles"]:
        errors.append(f"trace has {rows} cycles, stimulus {expected['cycles']}")
    seen.update({"expected_" + name: value for name, value in expected["stats"].items()})
    return errors, seen
