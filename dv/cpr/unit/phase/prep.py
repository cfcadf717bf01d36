#!/usr/bin/env python3
"""Write a random stimulus for nyk_cpr_phase and the outputs expected from the reference."""
import argparse
import os
import random

import phase_reference as reference

CASES = ["random", "gaps", "clamp"]


def draw(rng, case, cycles):
    stimulus = []
    walk = 0
    loop_enable = 1
    loop_gain = 4
    gap = 0
    for cycle in range(cycles):
        rst = 1 if cycle < 3 else 0
        if cycle in (cycles // 2, cycles // 2 + 1) or cycle == (3 * cycles) // 4:
            rst = 1
        if gap > 0:
            gap -= 1
            valid = 0
        else:
            valid = 1
            if rng.random() < (0.05 if case == "gaps" else 0.01):
                gap = rng.randint(1, 40 if case == "gaps" else 5)
        # A drifting phase with noise, and now and then an arbitrary estimate
        walk += rng.choice([-1, 0, 0, 1]) + (1 if rng.random() < 0.05 else 0)
        if rng.random() < 0.1:
            estimate_x = rng.randrange(16)
        else:
            estimate_x = walk % 16
        if rng.random() < 0.1:
            estimate_y = (estimate_x + rng.choice([8, 9, 7, -8, -9, -7])) % 16
        else:
            estimate_y = (walk + 3) % 16
        if rng.random() < 0.003:
            loop_enable ^= 1
        if rng.random() < 0.01:
            loop_gain = rng.randrange(4) if case == "clamp" else rng.randrange(16)
        write = rng.random() < 0.002
        if case == "clamp":
            data = rng.choice([0x1FFFFF, 0x200000, 0x1FFF00, 0x2000FF, rng.randrange(1 << 22)])
        else:
            data = rng.randrange(1 << 22)
        correction = rng.random() < 0.01
        stimulus.append({
            "rst": rst, "valid": valid, "estimate_x": estimate_x, "estimate_y": estimate_y,
            "correction_valid": int(correction), "correction_x": rng.randrange(4),
            "correction_y": rng.randrange(4), "loop_enable": loop_enable,
            "loop_gain": loop_gain, "frequency_write": int(write), "frequency_write_data": data,
        })
    return stimulus


def add_collisions(rng, stimulus, closes):
    """Writes at, just before and just after the loop's update of some closes."""
    for close in closes:
        if rng.random() < 0.3:
            for offset in (2, 3, 4):
                index = close + offset
                if index < len(stimulus) and rng.random() < 0.6:
                    stimulus[index]["frequency_write"] = 1
                    stimulus[index]["frequency_write_data"] = rng.randrange(1 << 22)


def pack(inputs):
    word = 0
    position = 0
    widths = [1, 1, 4, 4, 1, 2, 2, 1, 4, 1, 22]
    for name, width in zip(reference.FIELDS, widths):
        word |= (inputs[name] & ((1 << width) - 1)) << position
        position += width
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=CASES, default="random")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=40000)
    args = parser.parse_args()

    rng = random.Random(args.seed * 7919 + CASES.index(args.case))
    stimulus = draw(rng, args.case, args.cycles)
    _, closes = reference.run(stimulus)
    add_collisions(rng, stimulus, closes)
    held, closes = reference.run(stimulus)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "params.txt"), "w") as handle:
        handle.write(f"{len(stimulus)}\n")
    with open(os.path.join(args.out, "stimulus.hex"), "w") as handle:
        for inputs in stimulus:
            handle.write(f"{pack(inputs):011x}\n")
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for cycle, (phase_x, phase_y, quadrant_x, quadrant_y, frequency) in enumerate(held):
            handle.write(f"{cycle} {phase_x:04x} {phase_y:04x} {quadrant_x} {quadrant_y} "
                         f"{frequency & 0x3FFFFF:06x}\n")
    with open(os.path.join(args.out, "closes.txt"), "w") as handle:
        handle.write(" ".join(str(close) for close in closes) + "\n")


if __name__ == "__main__":
    main()
