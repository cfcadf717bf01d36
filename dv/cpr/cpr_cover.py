#!/usr/bin/env python3
"""Count the test plan's cover points of one carrier-phase recovery run."""
import argparse
import collections
import json
import os
import sys

POLARIZATIONS = ("x", "y")
CONTROL_BITS = ("enable", "loop", "hunt", "correct")
RESET_VALUES = {0x004: 0xF, 0x008: 32, 0x00C: 8, 0x010: 4, 0x014: 0x406, 0x018: 0}
REGISTER_NAMES = {0x004: "control", 0x008: "level", 0x00C: "window", 0x010: "loop_gain",
                  0x014: "header_config", 0x018: "frequency"}
TRAFFIC_SPAN = 64         # valid beats this close on both sides make a write one in traffic
LONG_GAP = 17             # one cycle past the longest gap allowed inside a header
DECISION_DELAY = 40       # decision cycle after the header's last beat
HEADER_SPAN_LIMIT = 23    # last header beat at most this many cycles after the first
FOUND_KINDS = ("candidate", "confirmed", "found", "search_found")


# TRACES
def read_inputs(folder):
    rst = []
    valid = []
    with open(os.path.join(folder, "cpr_in.trc")) as handle:
        for line in handle:
            fields = line.split()
            rst.append(int(fields[1]))
            valid.append(int(fields[2]))
    return rst, valid


def read_frame_types(folder):
    """Cycle of each frame's first beat and whether the frame is a fill frame."""
    beat_cycle = {}
    with open(os.path.join(folder, "cpr_line.trc")) as handle:
        for line in handle:
            fields = line.split()
            beat_cycle[int(fields[1])] = int(fields[0])
    types = {}
    with open(os.path.join(folder, "cpr_frames.trc")) as handle:
        for line in handle:
            fields = line.split()
            cycle = beat_cycle.get(int(fields[1]) // 4)
            if cycle is not None:
                types[cycle] = "fill" if int(fields[7]) else "data"
    return types


def read_writes(folder):
    writes = []
    with open(os.path.join(folder, "cpr_axi.trc")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) > 1 and fields[1] == "W":
                writes.append((int(fields[0]), int(fields[2], 16) & 0xFFC, int(fields[3], 16),
                               int(fields[4], 16), int(fields[5])))
    return writes


# COUNTS
def acquisitions(decisions, frame_types, counts):
    for index, decision in enumerate(decisions):
        if decision["kind"] != "candidate":
            continue
        following = [d for d in decisions[index + 1:] if d["kind"] not in ("slip", "correction")]
        if not following or following[0]["kind"] != "confirmed":
            continue
        fix = {p: 0 for p in POLARIZATIONS}
        for event in decisions[index + 1:]:
            if event["cycle"] != decision["cycle"] or event["kind"] != "correction":
                break
            fix[event["polarization"].lower()] = event["amount"]
        kind = frame_types.get(decision["header_cycle"], "unknown")
        turns = [(-fix[p]) & 3 for p in POLARIZATIONS]
        counts[f"acquire_{kind}_x{turns[0]}_y{turns[1]}"] += 1


def tracker_events(decisions, valid, counts):
    for decision in decisions:
        kind = decision["kind"]
        if kind == "slip":
            state = "corrected" if decision["corrected"] else "kept"
            counts[f"slip_{decision['polarization'].lower()}_{decision['amount']}"] += 1
            counts[f"slip_{state}"] += 1
            continue
        if kind.startswith("missed") or kind.startswith("search_missed"):
            counts["header_missed"] += 1
        if kind.endswith("_lock_lost"):
            counts["lock_lost"] += 1
        if kind.startswith("not_confirmed"):
            counts["not_confirmed"] += 1
        if kind.startswith("search_found"):
            counts["search_found"] += 1
        if kind.split("_lock_lost")[0] not in FOUND_KINDS:
            continue

        # Gap inside the header
        first = decision["header_cycle"]
        last = decision["cycle"] - DECISION_DELAY
        beats = 9 if decision["slot"] else 8
        gap = (last - first + 1) - beats
        if gap > 0 and last - first <= HEADER_SPAN_LIMIT:
            counts["header_gap_within"] += 1
        if last - first == HEADER_SPAN_LIMIT:
            counts["header_gap_at_limit"] += 1
        if last - first > HEADER_SPAN_LIMIT:
            counts["header_gap_beyond"] += 1
        if gap < 0 or sum(valid[first:last + 1]) != beats:
            raise ValueError(f"header at cycle {first}: {beats} beats not found before {last}")


def gaps(rst, valid, counts):
    last_valid = None
    for cycle, (reset, beat) in enumerate(zip(rst, valid)):
        if reset:
            last_valid = None
            continue
        if not beat:
            continue
        if last_valid is not None and cycle - last_valid > 1:
            length = cycle - last_valid - 1
            counts["gap"] += 1
            if length >= LONG_GAP:
                counts["gap_long"] += 1
        last_valid = cycle


def in_traffic(rst, valid, cycle):
    low = max(0, cycle - TRAFFIC_SPAN)
    high = min(len(valid), cycle + TRAFFIC_SPAN + 1)
    if any(rst[low:high]):
        return False
    return any(valid[low:cycle + 1]) and any(valid[cycle:high])


def register_writes(rst, valid, writes, counts):
    held = dict(RESET_VALUES)
    checked = 0
    for cycle, address, data, strobe, response in sorted(writes):
        if any(rst[checked:cycle]):
            held = dict(RESET_VALUES)
        checked = cycle
        if address not in RESET_VALUES or response != 0:
            continue
        mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        old = held[address]
        new = (old & ~mask) | (data & mask)
        held[address] = new
        if not in_traffic(rst, valid, cycle):
            continue
        name = REGISTER_NAMES[address]
        if address == 0x004:
            for bit, label in enumerate(CONTROL_BITS):
                if (old ^ new) >> bit & 1:
                    counts[f"write_control_{label}_{'set' if new >> bit & 1 else 'clear'}"] += 1
        elif address == 0x00C:
            if new > old:
                counts["write_window_up"] += 1
            elif new < old:
                counts["write_window_down"] += 1
        elif address == 0x018:
            counts["write_frequency"] += 1
        elif new != old:
            counts[f"write_{name}"] += 1


def count(folder):
    with open(os.path.join(folder, "model_events.json")) as handle:
        events = json.load(handle)
    rst, valid = read_inputs(folder)
    counts = collections.Counter()
    decisions = events["decisions"]
    acquisitions(decisions, read_frame_types(folder), counts)
    tracker_events(decisions, valid, counts)
    gaps(rst, valid, counts)
    register_writes(rst, valid, read_writes(folder), counts)
    return dict(sorted(counts.items()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="run folder with the traces and model_events.json")
    parser.add_argument("--out", help="file for the counts (default cover.json in the folder)")
    args = parser.parse_args()
    counts = count(args.folder)
    with open(args.out or os.path.join(args.folder, "cover.json"), "w") as handle:
        json.dump(counts, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
