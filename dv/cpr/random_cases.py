#!/usr/bin/env python3
"""Write random carrier-phase recovery cases on fixed seeds into dv/tests/cases."""
import argparse
import json
import os
import random

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")


def random_case(seed):
    rng = random.Random(seed)
    cycles = 12000
    frequency = round(rng.uniform(-2e6, 2e6), -3)
    chan = {
        "esn0": round(rng.uniform(15.0, 22.0), 1),
        "linewidth": round(rng.uniform(0.0, 200e3), -3),
        "frequency": frequency,
        "phase": [[-1, 0, "x", round(rng.random(), 3)], [-1, 0, "y", round(rng.random(), 3)]],
        "gap_probability": round(rng.uniform(0.0, 0.01), 4),
        "gap_max": rng.randint(1, 4),
    }

    # Quarter-turn steps, never two in neighbouring frames
    steps = []
    frame = 2
    while len(steps) < rng.randint(2, 4):
        frame += rng.randint(2, 4)
        polarization = rng.choice(["x", "y", "xy"])
        steps.append([frame, rng.randint(100, 2000), polarization,
                      rng.choice([0.25, 0.5, 0.75, -0.25])])
    chan["step"] = steps

    peer = {"fill_probability": round(rng.uniform(0.0, 0.3), 2),
            "start_rate": rng.randint(0, 8)}
    changes = sorted(rng.sample(range(3, 16), rng.randint(0, 2)))
    if changes:
        peer["rate"] = [[at, rng.randint(0, 8)] for at in changes]

    expect = {"slips": "any"}
    if abs(frequency) > 1e6:
        # The first frame may fall in the frequency loop's pull-in.
        expect.update({"free": [[0, 0]], "acquire_within": 1})
    case = {
        "generated_by": "dv/cpr/random_cases.py",
        "seed": seed,
        "cycles": cycles,
        "line": {"lead": rng.choice([40, 42, 100, 102])},
        "peer": peer,
        "chan": chan,
        "firmware": {"irq_service": rng.randint(0, 1)},
        "fw": [[20, "write", "IRQ_ENABLE", "f"]],
        "status_every": 600,
        "counters": [cycles - 100],
        "expect": expect,
    }
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("seeds", nargs="+", type=int)
    args = parser.parse_args()
    for seed in args.seeds:
        path = os.path.join(CASES, f"cpr_random_{seed}.json")
        with open(path, "w") as handle:
            json.dump(random_case(seed), handle, indent=1)
            handle.write("\n")
        print(path)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
