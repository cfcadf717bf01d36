import random
import re

import numpy as np

from dm import model
from out_case import LATENCY

TRACE_FIELDS = ("tvalid", "tlast", "tuser", "tdata", "done", "shaped", "bad", "errors",
                "framing_error")


def frame_weights(rng, top):
    """The largest compositions first, where the budget is tightest, then the rest."""
    weights = list(range(top, max(top - 9, 0), -1)) + [0, 1]
    rest = [w for w in range(top + 1) if w not in weights]
    rng.shuffle(rest)
    return weights + rest[:12]


def build(lift, seed):
    rng = random.Random(seed * 104729 + lift)
    n = lift // 2
    beats = 3 * lift // 8
    cycles = []
    expected = {}
    settings = {"enable": 1, "weight": 0, "guard": 8}

    def idle(count):
        for _ in range(count):
            cycles.append(dict(settings, rst=0, valid=0, last=0, user=0, data=0))

    for _ in range(3):
        cycles.append(dict(settings, rst=1, valid=0, last=0, user=0, data=0))
    idle(20)
    history = [-10 ** 6, -10 ** 6]
    previous_weight = None
    guard_left = 0
    stats = {"frames": 0, "close_pairs": 0, "weight_errors": 0, "framing_errors": 0, "gap_ends": 0}

    def spaced(gap, end):
        """Idle cycles so that beat end of the next beats is a frame's last beat in the codec's spacing."""
        t_next = max(history[-1] + gap, history[-2] + 656)
        idle(max(0, t_next - end - len(cycles)))

    def begin(weight):
        """The guard of the specification, stepped by every frame begun with RX_ENABLE set."""
        nonlocal previous_weight, guard_left
        if previous_weight is not None and weight != previous_weight:
            guard_left = settings["guard"]
        change = int(guard_left > 0)
        guard_left = max(0, guard_left - 1)
        previous_weight = weight
        return change

    for index, weight in enumerate(frame_weights(rng, n // 2) * 2):
        # Back to back at 6/7, and now and then the second of two 200 apart
        gap = 200 if index % 3 == 1 else 456
        settings["weight"] = weight
        settings["guard"] = rng.choice([0, 2, 8])
        early = index % 11 == 5
        # A frame whose beats stop, and one split by a gap into two frames
        cut = index % 11 == 8
        split = index % 11 == 2
        size = model.payload_size(weight, lift)
        client = np.array([rng.getrandbits(1) for _ in range(size)], dtype=np.uint8)
        if rng.random() < 0.15:
            client[:] = rng.getrandbits(1)
        info = model.transmit_frame(client, weight, lift)
        if weight and rng.random() < 0.3:
            # One flipped bit gives its block one 1 too many or too few
            position = rng.randrange(28 * n)
            info[position] ^= 1
        words = model.bits_to_beats(info)
        user = rng.getrandbits(9)
        if early:
            length = rng.randint(beats // 3, beats - 1)
        elif cut:
            length = rng.randint(1, beats - 1)
        else:
            length = beats
        first_part = rng.randint(1, beats - 1) if split else length
        spaced(gap, first_part - 1)
        for beat in range(first_part):
            cycles.append(dict(settings, rst=0, valid=1, last=int(beat == length - 1 and not cut),
                               user=user, data=words[beat]))
        t = len(cycles) - 1
        history = [history[-1], t]
        stats["frames"] += 1
        stats["close_pairs"] += int(gap == 200)
        change = begin(weight)
        if cut or split:
            # The first cycle without a beat ends the frame
            expected.setdefault(t + 1, {})["framing_error"] = 1
            stats["framing_errors"] += 1
            stats["gap_ends"] += 1
        if split:
            spaced(200, length - first_part - 1)
            for beat in range(first_part, length):
                cycles.append(dict(settings, rst=0, valid=1, last=int(beat == length - 1), user=user,
                                   data=words[beat]))
            t = len(cycles) - 1
            history = [history[-1], t]
            begin(weight)
            expected.setdefault(t, {})["framing_error"] = 1
            stats["framing_errors"] += 1
        if cut or split:
            continue
        if early:
            expected.setdefault(t, {})["framing_error"] = 1
            stats["framing_errors"] += 1
            continue
        bits, errors = model.receive_packet(info, weight, lift)
        packet = model.bits_to_beats(bits)
        weight_errors = int(sum(errors))
        stats["weight_errors"] += weight_errors
        uncorrectable = user >> 8
        bad = int(uncorrectable or weight_errors > 0 or change)
        sideband = (uncorrectable | int(weight_errors > 0) << 1 | change << 2 | bad << 3
                    | (user & 15) << 4)
        last = t + LATENCY
        for j, word in enumerate(packet):
            cycle = last - len(packet) + 1 + j
            valid_bits = len(bits) - 64 * j if j == len(packet) - 1 else 64
            expected.setdefault(cycle, {}).update(tvalid=1, tlast=int(cycle == last), tdata=word,
                                                  tuser=sideband | valid_bits << 8)
        expected.setdefault(last, {}).update(done=1, shaped=int(weight > 0), bad=bad,
                                             errors=weight_errors)
    idle(LATENCY + 20)
    return cycles, expected, stats


def generate(lift, seed):
    cycles, expected, stats = build(lift, seed)
    lines = [" ".join("%x" % v for v in (c["rst"], c["valid"], c["last"], c["user"], c["data"],
                                         c["enable"], c["weight"], c["guard"])) for c in cycles]
    return lines, {"cycles": len(cycles), "expect": expected, "stats": stats}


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
        for name in TRACE_FIELDS:
            if got[name] != want.get(name, 0):
                errors.append(f"cycle {c}: {name} {got[name]:x}, expected {want.get(name, 0):x}")
        seen["beats"] += got["tvalid"]
        seen["packets"] += got["done"]
    if rows != expected["cycles"]:
        errors.append(f"trace has {rows} cycles, stimulus {expected['cycles']}")
    seen.update({"expected_" + name: value for name, value in expected["stats"].items()})
    if not expected["stats"]["gap_ends"]:
        errors.append("the stimulus has no frame that ends at a gap")
    return errors, seen
