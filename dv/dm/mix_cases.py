#!/usr/bin/env python3
import argparse
import itertools
import json
import os
import random

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
GENERATOR = "dv/dm/mix_cases.py"

NEIGHBOUR = 200      # least distance of the last beats of neighbouring frames
TWO_APART = 656      # the same for frames two apart
PACKET_LATENCY = 480


def beats_of(lift):
    return 24 * lift // 64


def block_beats_of(lift):
    return 28 * (lift // 2) // 64


def frame_ends(item, beats):
    """Ends of the frames that one burst gives, as offsets from its first beat, and its length.

    A gap or a full count of beats ends a frame, as does tlast. After a
    frame of full length that has no tlast the block discards up to the
    next tlast or gap.
    """
    framing = item.get("framing", "none")
    count = beats
    if framing in ("early", "cut"):
        count = item["position"] + 1
    elif framing == "long":
        count = beats + item["extra"]
    gaps = dict(item.get("gaps", []))
    lines = []
    cycle = 0
    for index in range(count):
        cycle += gaps.get(index, 0)
        if framing in ("missing", "cut") or (framing == "long" and not item.get("tlast", 1)):
            last = False
        else:
            last = index == count - 1
        lines.append((cycle, last))
        cycle += 1

    ends = []
    number = 0
    discarding = False
    previous = None
    for cycle, last in lines:
        if previous is not None and cycle > previous + 1:
            if number:
                ends.append(previous)
            number = 0
            discarding = False
        previous = cycle
        if discarding:
            discarding = not last
            continue
        number += 1
        if last or number == beats:
            ends.append(cycle)
            discarding = not last
            number = 0
    if number:
        ends.append(previous)
    return ends, cycle


def earliest_start(start, offsets, ends):
    """First cycle from start at which a burst keeps the codec's spacing to the frames before it."""
    before = ends[-2:]
    for number, offset in enumerate(offsets):
        if number == 0:
            start = max(start, before[1] + NEIGHBOUR - offset, before[0] + TWO_APART - offset)
        elif number == 1:
            start = max(start, before[1] + TWO_APART - offset)
    return start


def counter_snapshots(packet_ends, ends):
    snapshots = []
    for cycle in sorted(packet_ends + [end + 3 for end in ends]):
        if not snapshots or cycle - snapshots[-1] > 70:
            snapshots.append(cycle + 2)
    return snapshots


def write_composition(cycle, guard, weight):
    return [cycle, "wx", "RX_COMPOSITION", format(guard << 8 | weight, "x")]


# RECEIVE, RANDOM MIX

def rx_kinds(lift, seed, slots):
    rng = random.Random(seed)
    beats = beats_of(lift)
    block_beats = block_beats_of(lift)
    weights = [0, 1, 11, 37, 64] if lift == 256 else [0, 1, 3, 8]
    resets = []
    rx = []
    fw = [[20, "write", "IRQ_ENABLE", "f"]]
    ends = [-1000, -1000]
    start = 600
    previous_last = None
    good = 0
    packet_ends = []

    for slot in range(slots):
        weight = rng.choice(weights)
        item = {"w": weight, "rate": rng.randint(0, 15)}

        # framing
        draw = rng.random()
        if draw < 0.12:
            item["framing"] = "early"
            item["position"] = rng.choice([0, 1, 2, block_beats - 1, block_beats, beats - 2,
                                           rng.randint(3, beats - 3)])
        elif draw < 0.22:
            item["framing"] = "cut"
            item["position"] = rng.choice([0, 1, block_beats - 2, block_beats + 1, beats - 3,
                                           rng.randint(2, beats - 3)])
        elif draw < 0.30:
            item["framing"] = "missing"
        elif draw < 0.36:
            item["framing"] = "long"
            item["extra"] = rng.choice([1, 3, 20])
            item["tlast"] = rng.choice([0, 1])
        elif draw < 0.46:
            place = rng.choice([1, 2, 3, block_beats - 1, block_beats, rng.randint(4, beats - 2)])
            item["gaps"] = [[place, 200 + rng.choice([0, 1, 7, 40])]]
        whole = draw >= 0.46
        enabled = rng.random() >= 0.12
        reset_here = whole and enabled and slot % 9 == 4

        # content of a whole frame
        if whole:
            kind = rng.random()
            if kind < 0.1:
                item["kind"] = "plus_one"
                item["block"] = rng.randint(0, 27)
            elif kind < 0.18:
                item["kind"] = "minus_one"
                item["block"] = rng.randint(0, 27)
            elif kind < 0.22:
                item["kind"] = "random"
            if rng.random() < 0.1:
                item["uncorrectable"] = 1
        receive_weight = weight if rng.random() < 0.85 else rng.choice(weights[1:])
        guard = rng.choice([0, 0, 0, 1, 2])

        # placement
        offsets, span = frame_ends(item, beats)
        first = earliest_start(start, offsets, ends)
        for number in range(1, len(offsets)):
            assert offsets[number] - offsets[number - 1] >= NEIGHBOUR
            if number >= 2:
                assert offsets[number] - offsets[number - 2] >= TWO_APART
        first += rng.choice([0, 0, 0, 1, 3, 50, 300])
        item["at"] = first
        ends += [first + offset for offset in offsets]
        last = first + span - 1

        # settings after the last beat of the burst before
        setting_at = max(previous_last + 2 if previous_last is not None else 40, 40)
        fw.append(write_composition(setting_at, guard, receive_weight))
        if not enabled:
            fw.append([setting_at + 8, "wx", "CONTROL", "1"])
            fw.append([first + rng.choice([1, 3, 20]), "wx", "CONTROL", "3"])
        elif reset_here:
            resets.append([first + rng.randint(3, beats - 4), rng.choice([1, 2, 3])])
        elif whole:
            good += 1
            packet_ends.append(last + PACKET_LATENCY)
        previous_last = last
        rx.append(item)
        start = last + 1

    # A reset before a packet's last beat loses the packet
    lost = [end for end in packet_ends
            if any(end - PACKET_LATENCY < reset[0] <= end for reset in resets)]
    good -= len(lost)
    packet_ends = [end for end in packet_ends if end not in lost]

    # Keep the bus free before each reset, because a reset waits for a running access
    counters = counter_snapshots(packet_ends, ends[2:])
    counters = [cycle for cycle in counters
                if not any(cycle - 5 <= reset[0] <= cycle + 70 for reset in resets)]

    return {"generated_by": GENERATOR, "seed": seed, "lift": lift,
            "cycles": max(ends[-1] + 700, start + 700),
            "client": {"idle": [[0, 150]], "gap": 0.2},
            "codec": {"ready": 0.6},
            "fw": fw, "rx": rx, "counters": counters, "status_every": 97,
            "rst": resets,
            "expect": {"packets": good, "latency_off_spec": 0,
                       "rx_frames_cut_by_reset": len(resets)}}


# RECEIVE, LISTED FRAMES

def rx_listed(lift, seed, specs):
    """A case from a list of bursts, each with the receiver's settings around it.

    A spec holds the burst, receive_w, guard, enabled and good, and can add
    slack (cycles after the earliest start), edge (the cycle after the first
    beat at which RX_COMPOSITION changes) or enable_edge (the same for
    RX_ENABLE).
    """
    beats = beats_of(lift)
    rx = []
    fw = [[20, "write", "IRQ_ENABLE", "f"]]
    ends = [-1000, -1000]
    start = 600
    good = 0
    packet_ends = []
    previous_last = None
    for spec in specs:
        item = dict(spec["item"])
        offsets, span = frame_ends(item, beats)
        first = earliest_start(start, offsets, ends) + spec.get("slack", 0)
        item["at"] = first
        ends += [first + offset for offset in offsets]
        last = first + span - 1

        # A frame samples an exact write if its first beat is three or more cycles later
        setting_at = previous_last + 2 if previous_last is not None else 40
        if "edge" in spec:
            setting_at = first + spec["edge"] - 3
        fw.append(write_composition(setting_at, spec["guard"], spec["receive_w"]))
        if "enable_edge" in spec:
            fw.append([previous_last + 2, "wx", "CONTROL", "1"])
            fw.append([first + spec["enable_edge"] - 3, "wx", "CONTROL", "3"])
        elif not spec["enabled"]:
            fw.append([setting_at + 8, "wx", "CONTROL", "1"])
            fw.append([first + spec.get("enable_after", 3), "wx", "CONTROL", "3"])
        elif spec["good"]:
            good += 1
            packet_ends.append(last + PACKET_LATENCY)
        previous_last = last
        rx.append(item)
        start = last + 1

    return {"generated_by": GENERATOR, "seed": seed, "lift": lift,
            "cycles": max(ends[-1], start) + 700,
            "client": {"idle": [[0, 150]], "gap": 0.2},
            "codec": {"ready": 0.6},
            "fw": fw, "rx": rx, "counters": counter_snapshots(packet_ends, ends[2:]),
            "status_every": 97,
            "expect": {"packets": good, "latency_off_spec": 0}}


def shaped_weights(lift):
    return {256: [1, 37, 64], 32: [1, 3, 8]}.get(lift, [1, 7, 16])


def rx_abort(lift, seed):
    rng = random.Random(seed)
    beats = beats_of(lift)
    block_beats = block_beats_of(lift)
    shaped = shaped_weights(lift)
    endings = [("early", 0), ("early", 1), ("early", block_beats - 1), ("early", block_beats + 2),
               ("cut", 0), ("cut", 1), ("cut", block_beats // 2), ("cut", beats - 3),
               ("missing", None), ("long", 1), ("gap", 1), ("gap", 3), ("gap", block_beats - 1),
               ("gap", block_beats), ("ignored", None)]

    # Each ending at W = 0 and shaped, then whole frames at both kinds in both orders
    specs = []
    combinations = itertools.product(endings, (0, 1), ((0, 1), (1, 0)))
    for number, ((kind, position), error_shaped, order) in enumerate(combinations):
        error_weight = rng.choice(shaped) if error_shaped else 0
        item = {"w": error_weight, "rate": rng.randint(0, 15)}
        if kind in ("early", "cut"):
            item["framing"] = kind
            item["position"] = position
        elif kind == "missing":
            item["framing"] = "missing"
        elif kind == "long":
            item["framing"] = "long"
            item["extra"] = 3
            item["tlast"] = number % 2
        elif kind == "gap":
            item["gaps"] = [[position, 200 + rng.choice([0, 1, 5])]]
        specs.append({"item": item, "receive_w": error_weight, "guard": 0, "good": False,
                      "enabled": kind != "ignored", "slack": rng.choice([0, 0, 1, 2])})

        for shaped_frame in order:
            weight = rng.choice(shaped) if shaped_frame else 0
            item = {"w": weight, "rate": rng.randint(0, 15)}
            if rng.random() < 0.2:
                item["kind"] = rng.choice(["plus_one", "minus_one"])
                item["block"] = rng.randint(0, 27)
            guard = rng.choice([0, 0, 1])
            specs.append({"item": item, "receive_w": weight, "guard": guard, "good": True,
                          "enabled": True, "slack": rng.choice([0, 0, 0, 3])})
    return rx_listed(lift, seed, specs)


def rx_edges(lift, seed):
    rng = random.Random(seed)
    shaped = shaped_weights(lift)
    edges = (-1, 0, 1, 2)
    specs = []
    held = 0
    for number in range(48):
        weight = rng.choice(shaped) if number % 3 != 1 else 0
        edge = edges[number % 4]
        enable_frame = number % 6 == 4

        # A change after the first beat leaves the frame at the W held before, so
        # the frame is sent at that W.
        sent = held if edge >= 1 and not enable_frame else weight
        item = {"w": sent, "rate": rng.randint(0, 15)}
        if number % 8 == 5:
            item["framing"] = "early"
            item["position"] = rng.randint(0, 40)
        spec = {"item": item, "receive_w": weight, "guard": rng.choice([0, 1, 2]),
                "enabled": True, "good": number % 8 != 5, "slack": rng.choice([0, 0, 5, 100])}
        if enable_frame:
            spec["enable_edge"] = edges[(number // 6) % 4]
            spec["good"] = spec["good"] and spec["enable_edge"] <= 0
        else:
            spec["edge"] = edge
        specs.append(spec)
        if edge <= 0 or enable_frame:
            held = weight

    # No packet count, and no snapshot near an exact write, which would move it
    case = rx_listed(lift, seed, specs)
    del case["expect"]["packets"]
    del case["status_every"]
    exact = [operation[0] for operation in case["fw"] if operation[1] == "wx"]
    case["counters"] = [cycle for cycle in case["counters"]
                        if not any(cycle - 5 <= at <= cycle + 90 for at in exact)]
    return case


# TRANSMIT

def tx_issue(lift, seed):
    beats = beats_of(lift)
    shaped = 37 if lift == 256 else 3
    hex_weight = {0: "0", shaped: format(shaped, "x")}

    # Cycles from the CONTROL write to the frame's first beat on m_info, read
    # from a trace of the block. They only place the ready-low windows. A
    # change of the block's latency moves the windows off the last beats
    # without failing the case, so check the overlap again after one.
    offered_after = {0: 198, shaped: 593} if lift == 256 else {0: 30, shaped: 102}

    fw = [[20, "write", "RX_COMPOSITION", "0"], [22, "write", "IRQ_ENABLE", "f"],
          [24, "wx", "CONTROL", "2"]]
    ready_low = []
    counters = []
    low_length = 40
    pairs = [(0, shaped), (shaped, 0), (shaped, shaped), (0, 0)]
    episodes = []
    for number, waiting in enumerate([1, 2, 3, 4, 5, 6, 8, beats // 2, beats]):
        for second, delay in enumerate([0, 3]):
            episodes.append((pairs[(number * 2 + second) % 4], waiting, delay))

    # Each episode holds back the last beats of one frame and begins the next
    # while they wait, every second one followed by a frame alone.
    frames = 0
    enable_at = 400
    for number, ((first_weight, second_weight), waiting, delay) in enumerate(episodes):
        fw.append([enable_at - 100, "wx", "TX_COMPOSITION", hex_weight[first_weight]])
        fw.append([enable_at, "wx", "CONTROL", "3"])
        fw.append([enable_at + 8, "wx", "CONTROL", "2"])
        low = enable_at + offered_after[first_weight] + beats - waiting
        ready_low.append([low, low + low_length])
        fw.append([enable_at + 14, "wx", "TX_COMPOSITION", hex_weight[second_weight]])
        second_at = low + delay - 2
        fw.append([second_at, "wx", "CONTROL", "3"])
        fw.append([second_at + 8, "wx", "CONTROL", "2"])
        frames += 2
        enable_at = second_at + offered_after[second_weight] + beats + 200
        if number % 2:
            fw.append([enable_at - 100, "wx", "TX_COMPOSITION", hex_weight[second_weight]])
            fw.append([enable_at, "wx", "CONTROL", "3"])
            fw.append([enable_at + 8, "wx", "CONTROL", "2"])
            frames += 1
            enable_at += offered_after[second_weight] + beats + 200
        counters.append(enable_at - 150)
        enable_at += 100

    return {"generated_by": GENERATOR, "seed": seed, "lift": lift, "cycles": enable_at + 200,
            "client": {"idle": [[0, 150]]}, "codec": {"ready": 1.0, "ready_low": ready_low},
            "fw": fw, "rx": [], "counters": counters, "watchdog": 3000,
            "expect": {"tx_frames": frames}}


def tx_random(lift, seed, cycles):
    rng = random.Random(seed)
    weights = [0, rng.choice([1, 3, 8] if lift == 32 else [1, 37, 64])]
    fw = [[20, "write", "RX_COMPOSITION", "0"], [22, "write", "IRQ_ENABLE", "f"]]
    ready_low = []
    idle = [[0, 150]]

    # Events
    at = 300
    while at < cycles - 600:
        at += rng.randint(20, 400)
        draw = rng.random()
        if draw < 0.35:
            fw.append([at, rng.choice(["wx", "write"]), "TX_COMPOSITION",
                       format(rng.choice(weights), "x")])
        elif draw < 0.55:
            fw.append([at, "wx", "CONTROL", "2"])
            at += rng.choice([3, 6, 10, 40, 150, 600])
            fw.append([at, "wx", "CONTROL", "3"])
        elif draw < 0.8:
            ready_low.append([at, at + rng.choice([1, 2, 3, 5, 9, 30, 100, 250])])
        else:
            idle.append([at, at + rng.choice([1, 2, 4, 20, 80, 300])])
    fw.append([cycles - 500, "wx", "CONTROL", "3"])

    # Resets, every second one inside a frame on m_info
    beats = beats_of(lift)
    resets = []
    for number in range(4):
        reset = [(number + 1) * cycles // 5 + rng.randint(-300, 300), rng.choice([1, 2, 3])]
        if number % 2 == 0:
            reset.append(rng.randint(1, beats - 2))
        resets.append(reset)

    gap = round(rng.uniform(0.05, 0.4), 2)
    ready = round(rng.uniform(0.3, 0.9), 2)
    return {"generated_by": GENERATOR, "seed": seed, "lift": lift, "cycles": cycles,
            "client": {"idle": idle, "gap": gap},
            "codec": {"ready": ready, "ready_low": ready_low},
            "fw": fw, "rx": [], "counters": list(range(1000, cycles - 300, 1500)),
            "watchdog": 3000, "rst": resets,
            "firmware": {"first_access": 1, "first_write_address": "TX_COMPOSITION",
                         "first_write_data": format(weights[1], "x"),
                         "first_read_address": "STATUS"}}


MIX_CASES = {
    "dm_mix_rx_kinds_z256": lambda: rx_kinds(256, 701, 120),
    "dm_mix_rx_kinds_z32": lambda: rx_kinds(32, 702, 150),
    "dm_mix_rx_abort_z256": lambda: rx_abort(256, 801),
    "dm_mix_rx_abort_z64": lambda: rx_abort(64, 803),
    "dm_mix_rx_abort_z32": lambda: rx_abort(32, 802),
    "dm_mix_rx_edges_z256": lambda: rx_edges(256, 811),
    "dm_mix_tx_issue_z256": lambda: tx_issue(256, 211),
    "dm_mix_tx_issue_z32": lambda: tx_issue(32, 212),
    "dm_mix_tx_random_z256": lambda: tx_random(256, 601, 80000),
    "dm_mix_tx_random_z32": lambda: tx_random(32, 501, 60000),
}


def main():
    parser = argparse.ArgumentParser(
        description="Write the distribution matcher's dm_mix_ cases on their fixed seeds.")
    parser.add_argument("names", nargs="*", help="cases to write, all by default")
    parser.add_argument("--out", default=CASES, help="folder to write into")
    args = parser.parse_args()
    unknown = [name for name in args.names if name not in MIX_CASES]
    if unknown:
        parser.error(f"no case {', '.join(unknown)}, only {', '.join(MIX_CASES)}")
    for name in args.names or MIX_CASES:
        path = os.path.join(args.out, name + ".json")
        with open(path, "w") as handle:
            json.dump(MIX_CASES[name](), handle, indent=1)
            handle.write("\n")
        print(path)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
