import random
import re

TRACE_FIELDS = ("block_valid", "block_data", "block_weight", "store_valid", "store_buffer",
                "store_weight", "abort_valid", "abort_buffer", "abort_blocks", "frame_valid",
                "frame_weight", "frame_change", "frame_uncorrectable", "frame_rate", "frame_buffer",
                "raw_read_data", "rx_framing_error", "rx_frame_begin", "rx_begin_weight", "rx_busy")
# Fields compared only when their valid is high
QUALIFIED = {
    "block_valid": ("block_data", "block_weight"),
    "store_valid": ("store_buffer", "store_weight"),
    "abort_valid": ("abort_buffer", "abort_blocks"),
    "frame_valid": ("frame_weight", "frame_change", "frame_uncorrectable", "frame_rate",
                    "frame_buffer"),
    "rx_frame_begin": ("rx_begin_weight",),
}


class Shape:
    def __init__(self, lift):
        self.lift = lift
        self.n = lift // 2
        self.beats = 3 * lift // 8
        self.block_beats = 7 * lift // 32
        self.beat_w = (self.beats - 1).bit_length()


# STIMULUS

def frame_plan(rng, shape, count):
    """Frames as lists of beats, with their settings and faults."""
    plans = []
    weight = rng.randint(0, shape.n // 2)
    for index in range(count):
        kind = rng.choices(["good", "early", "missing", "single"], [70, 12, 12, 6])[0]
        if rng.random() < 0.3:
            weight = rng.choice([0, 1, shape.n // 2, rng.randint(0, shape.n // 2)])
        plan = {
            "kind": kind,
            "enable": rng.random() > 0.1,
            "weight": weight,
            "guard": rng.choice([0, 1, 2, 8, 15, rng.randint(0, 15)]),
            "spacing": rng.choice([0, 1, 40, 200, 456, rng.randint(1, 700)]),  # before the first beat
            "reset": index == count // 2,
        }
        if kind == "good":
            plan["length"], plan["last_at"] = shape.beats, shape.beats - 1
        elif kind == "early":
            plan["length"] = rng.randint(2, shape.beats - 1)
            plan["last_at"] = plan["length"] - 1
        elif kind == "single":
            plan["length"], plan["last_at"] = 1, 0
        else:
            plan["length"] = shape.beats + rng.randint(1, 20)
            plan["last_at"] = plan["length"] - 1
        # A gap splits the beats in two, each part a frame of its own
        plan["split"] = None
        if plan["length"] > 1 and not plan["reset"] and rng.random() < 0.25:
            plan["split"] = rng.randint(1, plan["length"] - 1)
        plans.append(plan)
    return plans


def gap_cases(rng, shape):
    """Directed gaps: frames whose beats stop, a discard cut by a gap, an ignored frame cut short.

    A case is a list of steps: ("settings", enable, weight), ("idle", cycles) and
    ("beats", count, tlast on the last). Whole frames follow every case.
    """
    beats, block_beats = shape.beats, shape.block_beats
    positions = sorted({1, 2, 3, block_beats - 1, block_beats, block_beats + 1, beats - 2, beats - 1})
    whole = [("idle", 1), ("beats", beats, True), ("idle", 1), ("beats", beats, True)]
    cases = []
    for count in positions:
        weight = rng.choice([0, 1, shape.n // 2, rng.randint(1, shape.n // 2)])
        settings = ("settings", 1, weight)
        # The rest of the frame after the gap is a frame of its own that ends early
        cases.append([settings, ("beats", count, False), ("idle", 1),
                      ("beats", beats - count, True)] + whole)
        # The beats stop, as when the codec is reset alone
        cases.append([settings, ("beats", count, False)] + whole)
    # A gap in the discard after a frame without tlast, and a frame from the next beat
    for weight in (0, rng.randint(1, shape.n // 2)):
        for tail in (1, 200):
            cases.append([("settings", 1, weight), ("beats", beats + tail, False), ("idle", 1),
                          ("beats", beats, True)] + whole)
    # An ignored frame cut short, then frames received whole
    for count in (1, block_beats, beats - 1):
        cases.append([("settings", 0, rng.randint(0, shape.n // 2)), ("beats", count, False),
                      ("idle", 1), ("settings", 1, rng.randint(0, shape.n // 2))] + whole)
    return cases


def build(lift, seed, frames=40):
    rng = random.Random(seed * 1000 + lift)
    shape = Shape(lift)
    plans = frame_plan(rng, shape, frames)
    cycles = []
    last_end = [-1000]

    def idle(count, settings):
        for _ in range(count):
            cycles.append(dict(settings, rst=0, valid=0, last=0, user=rng.getrandbits(9),
                               data=rng.getrandbits(64)))

    def beats(count, last_at, settings, least_idle, moving=False):
        """Beats in consecutive cycles after at least least_idle idle cycles.

        The codec keeps the last beats of two frames at least 200 cycles apart.
        The beats after a gap begin a frame, and it ends at the first of its
        tlast, its last beat and the next gap, so its last beat is at
        min(count, beats) - 1 when tlast is on the last beat or nowhere.
        """
        end = min(count, shape.beats) - 1
        idle(max(least_idle, last_end[0] + 200 - (len(cycles) + end)), settings)
        last_end[0] = len(cycles) + end
        for beat in range(count):
            current = dict(settings)
            # Settings move inside the frame, which must not matter
            if moving and beat > 0 and rng.random() < 0.1:
                current = {"enable": rng.getrandbits(1), "weight": rng.randint(0, shape.n // 2),
                           "guard": rng.getrandbits(4)}
            cycles.append(dict(current, rst=0, valid=1, last=int(beat == last_at),
                               user=rng.getrandbits(9), data=rng.getrandbits(64)))

    settings = {"enable": 1, "weight": 0, "guard": 8}
    for _ in range(3):
        cycles.append(dict(settings, rst=1, valid=0, last=0, user=0, data=0))
    for case in gap_cases(rng, shape):
        settings = {"enable": 1, "weight": 0, "guard": 0}
        # Far apart, so that both buffers are free again
        idle(700, settings)
        for step in case:
            if step[0] == "settings":
                settings = {"enable": step[1], "weight": step[2], "guard": 0}
            elif step[0] == "idle":
                idle(step[1], settings)
            else:
                beats(step[1], step[1] - 1 if step[2] else None, settings, 0)
    for plan in plans:
        settings = {"enable": int(plan["enable"]), "weight": plan["weight"], "guard": plan["guard"]}
        if plan["split"]:
            split = plan["split"]
            beats(split, None, settings, plan["spacing"], moving=True)
            beats(plan["length"] - split, plan["last_at"] - split, settings, 1, moving=True)
        elif plan["reset"]:
            # A reset inside the frame, with the rest of its beats after it
            cut = plan["length"] // 3 + 1
            beats(cut, None, settings, plan["spacing"], moving=True)
            for _ in range(rng.randint(1, 3)):
                cycles.append(dict(settings, rst=1, valid=rng.getrandbits(1), last=0, user=0,
                                   data=rng.getrandbits(64)))
            for beat in range(cut, plan["length"]):
                cycles.append(dict(settings, rst=0, valid=1, last=int(beat == plan["last_at"]),
                                   user=rng.getrandbits(9), data=rng.getrandbits(64)))
        else:
            beats(plan["length"], plan["last_at"], settings, plan["spacing"], moving=True)
    idle(600, settings)
    return shape, cycles, rng


# REFERENCE

class Reference:
    """Cycle by cycle deframer, written from the specification's receive rules."""

    def __init__(self, shape):
        self.shape = shape
        self.memory = {}
        self.stats = {"overflow": 0, "ignored": 0, "change": 0, "gap_errors": 0, "gap_aborts": 0,
                      "gap_ignored": 0, "gap_discards": 0}
        self.reset()

    def reset(self):
        self.in_frame = False
        self.discard = False
        self.held = [False, False]
        self.pending = [False, False]
        self.seen = False
        self.previous = 0
        self.guard_left = 0
        self.busy = False
        self.queue = []
        self.frame = None

    def step(self, c, inp, free, read, out):
        """Outputs of cycle c go to out[c], registered ones to out[c + 1]."""
        shape = self.shape
        now = out.setdefault(c, {})
        later = out.setdefault(c + 1, {})
        now["rx_busy"] = int((self.busy or any(self.pending)) and not inp["rst"])
        if inp["rst"]:
            # Every valid is low in a reset cycle
            for name in ("block_valid", "store_valid", "abort_valid", "frame_valid"):
                now.pop(name, None)
            self.reset()
            return
        if read is not None:
            later["raw_read_data"] = self.memory.get(read)
        if self.queue:
            data, weight = self.queue.pop(0)
            later.update(block_valid=1, block_data=data, block_weight=weight)
        held_before = list(self.held)
        if free is not None:
            self.held[free] = False
            self.pending[free] = False
        if not inp["valid"]:
            # A cycle without a beat ends the frame or the discard in progress
            if self.discard:
                self.stats["gap_discards"] += 1
                self.discard = False
            if self.in_frame:
                self.end_by_gap(now, later)
            return
        if self.discard:
            if inp["last"]:
                self.discard = False
            return
        first = not self.in_frame
        if first:
            enabled = bool(inp["enable"])
            stored = enabled and not all(held_before)
            buffer = 0 if not held_before[0] else 1
            frame = {"enabled": enabled, "stored": stored, "buffer": buffer,
                     "weight": inp["weight"], "index": 0, "blocks": 0, "low": 0, "change": 0}
            if enabled:
                now.update(rx_frame_begin=1, rx_begin_weight=inp["weight"])
                differs = self.seen and inp["weight"] != self.previous
                if differs:
                    self.guard_left = inp["guard"]
                frame["change"] = int(self.guard_left > 0)
                self.guard_left = max(0, self.guard_left - 1)
                self.seen = True
                self.previous = inp["weight"]
            self.stats["overflow"] += int(enabled and not stored)
            self.stats["ignored"] += int(not enabled)
            self.stats["change"] += frame["change"]
            if stored:
                self.held[buffer] = True
                later.update(store_valid=1, store_buffer=buffer, store_weight=inp["weight"])
            self.frame = frame
        frame = self.frame
        index = frame["index"]
        if frame["stored"]:
            self.memory[(frame["buffer"], index)] = inp["data"]
            if frame["weight"] and index < shape.block_beats:
                self.blocks(frame, index, inp["data"], later)
        at_last = index == shape.beats - 1
        good = at_last and inp["last"]
        ends = inp["last"] or at_last
        if not ends:
            self.in_frame = True
            frame["index"] = index + 1
            if frame["enabled"]:
                self.busy = True
            return
        self.in_frame = False
        self.busy = False
        self.discard = at_last and not inp["last"]
        if frame["enabled"] and not (good and frame["stored"]):
            now["rx_framing_error"] = 1
        if frame["stored"] and good:
            self.pending[frame["buffer"]] = True
            later.update(frame_valid=1, frame_weight=frame["weight"], frame_change=frame["change"],
                         frame_uncorrectable=inp["user"] >> 8, frame_rate=inp["user"] & 15,
                         frame_buffer=frame["buffer"])
        elif frame["stored"]:
            # A frame with a framing error gives its buffer back at its end
            self.held[frame["buffer"]] = False
            later.update(abort_valid=1, abort_buffer=frame["buffer"], abort_blocks=frame["blocks"])

    def end_by_gap(self, now, later):
        frame = self.frame
        self.in_frame = False
        self.busy = False
        if frame["enabled"]:
            now["rx_framing_error"] = 1
            self.stats["gap_errors"] += 1
        else:
            self.stats["gap_ignored"] += 1
        if frame["stored"]:
            self.held[frame["buffer"]] = False
            self.stats["gap_aborts"] += 1
            later.update(abort_valid=1, abort_buffer=frame["buffer"], abort_blocks=frame["blocks"])

    def blocks(self, frame, index, data, later):
        n = self.shape.n
        if n == 128:
            if index % 2 == 0:
                frame["low"] = data
            else:
                frame["blocks"] += 1
                later.update(block_valid=1, block_data=(data << 64) | frame["low"],
                             block_weight=frame["weight"])
        elif n == 64:
            frame["blocks"] += 1
            later.update(block_valid=1, block_data=data, block_weight=frame["weight"])
        else:
            for part in range(64 // n):
                self.queue.append(((data >> (part * n)) & ((1 << n) - 1), frame["weight"]))
                frame["blocks"] += 1


def schedule(shape, cycles, rng):
    """Run the reference while choosing the frees and reads, as the output unit would."""
    ref = Reference(shape)
    out = {}
    frees = {}
    lines = []
    pending_frees = []
    for c, inp in enumerate(cycles):
        if inp["rst"]:
            pending_frees = []
            frees = {k: v for k, v in frees.items() if k <= c}
        free = frees.get(c)
        read = None
        if rng.random() < 0.2:
            read = (rng.getrandbits(1), rng.randrange(shape.beats))
        ref.step(c, inp, free, read, out)
        if inp["rst"]:
            frees = {k: v for k, v in frees.items() if k <= c}
        later = out.get(c + 1, {})
        # A good frame is freed after its packet
        if later.get("frame_valid"):
            pending_frees.append((c + rng.choice([30, 200, 447, rng.randint(2, 600)]),
                                  later["frame_buffer"]))
        for when, buffer in list(pending_frees):
            slot = when
            while slot in frees:
                slot += 1
            frees[slot] = buffer
        pending_frees = []
        lines.append(" ".join("%x" % v for v in (
            inp["rst"], inp["valid"], inp["last"], inp["user"], inp["data"], inp["enable"],
            inp["weight"], inp["guard"], int(free is not None), free or 0,
            int(read is not None), read[0] if read else 0, read[1] if read else 0)))
    return lines, out, ref.stats


def generate(lift, seed):
    shape, cycles, rng = build(lift, seed)
    lines, out, stats = schedule(shape, cycles, rng)
    return lines, {"lift": lift, "cycles": len(cycles), "out": out, "stats": stats}


# CHECK

def known(text):
    """A traced value, or -1 when the simulator shows unknown bits, which match nothing."""
    if re.search(r"[xXzZ]", text):
        return -1
    return int(text, 16)


def check(trace_lines, expected):
    out = expected["out"]
    errors = []
    seen = {"blocks": 0, "frames": 0, "aborts": 0, "framing": 0, "reads": 0}
    rows = 0
    for line in trace_lines:
        parts = line.split()
        if len(parts) != len(TRACE_FIELDS) + 1:
            errors.append("unparsed trace line: " + line.strip())
            continue
        c = int(parts[0])
        got = {name: known(value) for name, value in zip(TRACE_FIELDS, parts[1:])}
        want = out.get(c, {})
        rows += 1
        for valid, fields in QUALIFIED.items():
            if got[valid] != want.get(valid, 0):
                errors.append(f"cycle {c}: {valid} {got[valid]}, expected {want.get(valid, 0)}")
                continue
            if got[valid]:
                for name in fields:
                    if got[name] != want[name]:
                        errors.append(f"cycle {c}: {name} {got[name]:x}, expected {want[name]:x}")
        for name in ("rx_framing_error", "rx_busy"):
            if got[name] != want.get(name, 0):
                errors.append(f"cycle {c}: {name} {got[name]}, expected {want.get(name, 0)}")
        if want.get("raw_read_data") is not None:
            seen["reads"] += 1
            if got["raw_read_data"] != want["raw_read_data"]:
                errors.append(f"cycle {c}: raw_read_data {got['raw_read_data']:x}, "
                              f"expected {want['raw_read_data']:x}")
        seen["blocks"] += got["block_valid"]
        seen["frames"] += got["frame_valid"]
        seen["aborts"] += got["abort_valid"]
        seen["framing"] += got["rx_framing_error"]
    seen.update({"expected_" + name: value for name, value in expected["stats"].items()})
    for name in ("gap_errors", "gap_aborts", "gap_ignored", "gap_discards"):
        if not expected["stats"][name]:
            errors.append(f"the stimulus has no case of {name}")
    if rows != expected["cycles"]:
        errors.append(f"trace has {rows} cycles, stimulus {expected['cycles']}")
    return errors, seen
