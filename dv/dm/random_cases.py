#!/usr/bin/env python3
"""Write random distribution matcher cases on fixed seeds into dv/tests/cases."""
import argparse
import json
import os
import random

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")


def period(rate):
    return 456 + 16 * rate


def random_case(seed, gaps=False):
    rng = random.Random(seed)
    lift = rng.choice([32, 256, 256])
    top = lift // 4
    cycles = 9000
    tx = rng.randint(0, top)
    rx = rng.choice([tx, tx, rng.randint(0, top)])
    guard = rng.randint(0, 15)
    fw = [[20, "write", "TX_COMPOSITION", f"{tx:x}"],
          [20, "write", "RX_COMPOSITION", f"{rx | guard << 8:x}"],
          [30, "write", "IRQ_ENABLE", f"{rng.randint(0, 15):x}"]]

    # Frames keep the codec's spacing: the last beats of neighbours at least
    # 200 cycles apart and of frames two apart at least 656.
    frames = []
    rate = rng.randint(0, 8)
    before = 0
    kinds = ["good"] * 8 + ["plus_one", "minus_one", "random"]
    for index in range(12):
        if rng.random() < 0.2:
            rate = rng.randint(0, 8)
        spacing = period(rate)
        if rng.random() < 0.15:
            spacing = max(200, 656 - before)
        item = {"w": rng.choice([rx] * 5 + [tx, rng.randint(0, top)]), "rate": rate,
                "kind": rng.choice(kinds), "block": rng.randint(0, 27),
                "place": rng.randint(0, 40), "uncorrectable": int(rng.random() < 0.1)}
        if rng.random() < 0.1:
            item["framing"] = rng.choice(["early", "missing", "long"])
            item["position"] = rng.randint(0, 24 * lift // 64 - 2)
        if index == 0:
            item["at"] = 600
        else:
            item["spacing"] = spacing
        frames.append(item)
        before = spacing

    # Settings that change in traffic
    for _ in range(rng.randint(0, 3)):
        at = rng.randint(500, cycles - 1000)
        if rng.random() < 0.5:
            fw.append([at, "write", "TX_COMPOSITION", f"{rng.randint(0, top):x}"])
        else:
            fw.append([at, "write", "RX_COMPOSITION", f"{rng.randint(0, top) | guard << 8:x}"])
    if rng.random() < 0.3:
        at = rng.randint(500, cycles - 2000)
        fw += [[at, "write", "CONTROL", f"{rng.randint(0, 3):x}"],
               [at + rng.randint(100, 1500), "write", "CONTROL", "3"]]
    fw.sort(key=lambda op: op[0])

    case = {
        "generated_by": "dv/dm/random_cases.py",
        "seed": seed,
        "lift": lift,
        "cycles": cycles,
        "client": {"data": rng.choice(["random"] * 4 + ["zero", "one"]),
                   "gap": round(rng.uniform(0.0, 0.4), 2),
                   "idle": [[0, 150], sorted(rng.sample(range(1000, cycles), 2))]},
        "codec": {"ready": round(rng.uniform(0.3, 1.0), 2)},
        "fw": fw,
        "rx": frames,
        "counters": [rng.randint(2000, 6000), cycles - 300],
        "status_every": rng.randint(150, 900),
    }
    if rng.random() < 0.4:
        case["rst"] = [[rng.randint(2000, cycles - 1000), rng.randint(1, 4)]]
        case["firmware"] = {"first_access": 1}
    if gaps:
        add_gaps(case, random.Random(seed * 7 + 5))
    return case


def add_gaps(case, rng):
    """Valid gaps inside receive frames and discards, an ignored stretch and resets inside frames.

    The draws come from their own generator, so the rest of the case is the
    one written without gaps, apart from the spacing and length that the
    gaps need.
    """
    case["generated_by"] = "dv/dm/random_cases.py --gaps"
    beats = 24 * case["lift"] // 64
    added = 0
    for item in case["rx"]:
        framing = item.get("framing", "none")
        if framing == "none" and rng.random() < 0.15:
            item["framing"] = framing = rng.choice(["missing", "long"])
            if framing == "long":
                item["extra"] = rng.randint(1, 8)
                item["tlast"] = rng.choice([0, 1])
        count = {"early": item.get("position", 0) + 1,
                 "long": beats + item.get("extra", 5)}.get(framing, beats)

        # A long frame ends at its last beat, before its extra beats
        if framing == "long" and "spacing" in item:
            item["spacing"] += count - beats
        # Each part of a split burst is a frame of its own and must keep the
        # codec's spacing, so a gap lasts at least 656 cycles and the burst
        # moves away from the frame before it by as much.
        if count > 1 and rng.random() < 0.35:
            length = rng.randint(656, 700)
            item["gaps"] = [[rng.randint(1, count - 1), length]]
            if "spacing" in item:
                item["spacing"] += length + 656
                added += length + 656
    case["cycles"] += added

    # RX_ENABLE low over a stretch of frames
    cycles = case["cycles"]
    off = rng.randint(1500, cycles - 3000)
    case["fw"] += [[off, "write", "CONTROL", "1"],
                   [off + rng.randint(400, 1500), "write", "CONTROL", "3"]]
    case["fw"].sort(key=lambda op: op[0])

    # A reset at a cycle and one inside a frame on m_info, each followed by
    # the receiver's composition, because a frame matched at W >= 1 and
    # received at the reset value W = 0 cannot be flagged.
    case["rst"] = sorted([[rng.randint(2000, cycles - 2500), rng.randint(1, 4)],
                          [rng.randint(2000, cycles - 2500), rng.randint(1, 4),
                           rng.randint(1, beats - 2)]])
    receiver = next(op[3] for op in case["fw"] if op[2] == "RX_COMPOSITION")
    case["firmware"] = {"first_access": 1, "first_write_address": "RX_COMPOSITION",
                        "first_write_data": receiver, "first_read_address": "STATUS"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("seeds", nargs="+", type=int)
    parser.add_argument("--gaps", action="store_true",
                        help="add valid gaps in receive frames, an ignored stretch and resets "
                             "inside frames")
    args = parser.parse_args()
    for seed in args.seeds:
        path = os.path.join(CASES, f"dm_random_{seed}.json")
        with open(path, "w") as handle:
            json.dump(random_case(seed, args.gaps), handle, indent=1)
            handle.write("\n")
        print(path)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
