#!/usr/bin/env python3
"""Write a random top-level case: peer rates, requests, fill, header faults, source gaps and errors."""
import argparse
import json
import random

# Lowest SNR per rate at which the peer's frames are sent, about 0.3 dB above
# the reset thresholds, so that almost every frame is corrected and the data
# check against the sent frame has something to compare.
SNR_FLOOR = {0: 13.8, 1: 13.4, 2: 13.0, 3: 12.8, 4: 12.6, 5: 12.4, 6: 12.2, 7: 12.0, 8: 11.8}
HEADER_FAULTS = ["cw_bad", "cw_bad", "align_bad", "cw_old", "zero", "sat", "satneg", "slip"]


def frame_period(e):
    return 456 + 16 * e


def start_marks(rng, lift, info_frames, errors):
    """Source restarts and start marks on frames without another error.

    A restart cuts its frame after 1 to all but one beat and marks the first
    beat of the next. Other marks fall on first beats, in mid-frame, on the
    tlast beat, and on the frame after a missing tlast, where they end the
    discard.
    """
    size = 24 * lift // 64
    kinds = {item[0]: item[1] for item in errors}
    taken = set(kinds)
    restarts = []
    marks = []
    for frame in range(2, info_frames - 2):
        if frame in taken or frame + 1 in taken or rng.random() > 0.12:
            continue
        restarts.append([frame, rng.randint(1, size - 1)])
        taken |= {frame, frame + 1}
    for frame in range(info_frames):
        if kinds.get(frame - 1) == "missing" and frame not in taken:
            marks.append([frame, rng.choice([0, rng.randint(1, size - 1)])])
            taken.add(frame)
        elif frame not in taken and rng.random() < 0.25:
            marks.append([frame, rng.choice([0, 0, size - 1, rng.randint(1, size - 2)])])
    return restarts, sorted(marks)


def build(lift, seed, frames, marks=False):
    rng = random.Random(seed)
    rate = 8
    rates = []
    schedule = []
    k = 0
    # Nothing changes in the last frames: the last frame stays open in the
    # receive model, so a request or rate it carries is never accepted there.
    while k < frames - 24:
        rates.append((k, rate))
        step = rng.randint(6, 16)
        k += step
        rate = rng.randint(0, 8)
        schedule.append([k, rate])

    def rate_at(frame):
        value = 8
        for first, e in rates:
            if first <= frame:
                value = e
        return value

    # Frames near a rate change carry the countdown, so the SNR follows the higher floor.
    snr = [[f, round(max(SNR_FLOOR[rate_at(f)], SNR_FLOOR[rate_at(f + 5)]) + rng.uniform(0.2, 2.0), 2)]
           for f in range(0, frames, 4)]
    requests = [[rng.randint(0, frames - 12), rng.randint(0, 8)] for _ in range(frames // 12)]
    # Faults at least 12 frames apart, so that no two of them add up to a hunt
    # longer than the receive watchdog
    modes = []
    faults = []
    for frame in sorted(rng.sample(range(20, frames - 4), frames // 25)):
        if faults and frame - faults[-1] < 12:
            continue
        faults.append(frame)
        mode = rng.choice(HEADER_FAULTS)
        count = rng.randint(1, 6) if mode in ("zero", "sat", "satneg", "cw_bad") else 1
        modes.append([frame, count, mode])

    cycles = 600 + sum(frame_period(8) for _ in range(frames))
    info_frames = cycles // 400
    errors = []
    for frame in sorted(rng.sample(range(3, info_frames - 2), max(2, info_frames // 40))):
        kind = rng.choice(["early", "missing"])
        errors.append([frame, kind, rng.randint(0, 24 * lift // 64 - 2)] if kind == "early"
                      else [frame, kind])
    idle = []
    for _ in range(cycles // 20000):
        start = rng.randint(1000, cycles - 6000)
        idle.append([start, start + rng.randint(600, 4000)])

    step = 4987
    case = {
        "lift": lift,
        "seed": seed,
        "cycles": cycles,
        "mode": "peer",
        "peer": {"frames": frames, "start_rate": 8, "start_request": 8, "start": 4,
                 "fill_probability": round(rng.uniform(0.0, 0.3), 2), "rate": schedule,
                 "request": sorted(requests)},
        "chan": {"snr": snr, "scale": round(rng.uniform(0.85, 1.15), 2), "mode": modes},
        "src": {"frames": info_frames, "gap": round(rng.uniform(0.02, 0.5), 2), "idle": idle,
                "error": errors},
        "firmware": {"names": True, "counter_chain": True, "irq_model": True,
                     "tb": {"strict_axi": 1}},
        "fw": [[200, "wx", "IRQ_ENABLE", "IRQ_ALL"],
               [260, "wx", "COUNTER_CONTROL", "COUNTER_CONTROL_CLEAR"]],
        "fw_sweep": [{"start": 1000, "step": step, "count": (cycles - 1500) // step,
                      "ops": [[0, "wx", "COUNTER_CONTROL", "COUNTER_CONTROL_SNAPSHOT"],
                              [0, "rx", "COUNTERS"], [0, "rx", "STATUS"], [0, "rx", "IRQ_STATUS"],
                              [0, "wx", "IRQ_STATUS", "IRQ_UNCORRECTABLE|IRQ_LOCK_LOST|"
                                                      "IRQ_FRAMING_ERROR|IRQ_RX_RATE_CHANGE"]]}],
        "info_input": "stall",
        "watchdog": {"rx": 12000},
        "timeout": 3000,
        "expect": {"min_delivered": frames // 2, "min_data_sent": info_frames // 4},
    }
    if marks:
        source = case["src"]
        source["restart"], source["mark"] = start_marks(rng, lift, info_frames, errors)
        source["idle_user"] = rng.randint(0, 1)
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lift", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--marks", action="store_true",
                        help="add source restarts and start marks")
    parser.add_argument("output")
    args = parser.parse_args()
    case = build(args.lift, args.seed, args.frames, args.marks)
    with open(args.output, "w") as handle:
        handle.write("{\n" + ",\n".join(f' "{key}": {json.dumps(value)}'
                                         for key, value in case.items()) + "\n}\n")


if __name__ == "__main__":
    main()
