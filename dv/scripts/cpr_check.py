#!/usr/bin/env python3
"""Compare a run folder's port traces of nyk_cpr with the bit-exact model."""
import argparse
import json
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "model"))

from cpr import model, observe, traces  # noqa: E402

FIELDS = ("valid", "data", "user", "irq")


def compare(folder, shown):
    rst, valid, data = traces.read_inputs(os.path.join(folder, "cpr_in.trc"))
    outputs = traces.read_outputs(os.path.join(folder, "cpr_out.trc"))
    transfers = traces.read_transfers(os.path.join(folder, "cpr_axi.trc"))
    result = model.run(rst, valid, data, transfers)

    cases = []
    counts = {"cycles": 0, "beats": 0, "reads": 0, "writes": 0, "skipped": 0}
    mismatches = {name: 0 for name in FIELDS + ("rdata", "rresp", "bresp", "missing")}

    def mismatch(cycle, field, expected, seen):
        mismatches[field] += 1
        if len(cases) < shown:
            cases.append(f"cycle {cycle}: {field} expected {expected} seen {seen}")

    seen_cycles = set()
    for cycle, out_valid, out_data, out_user, irq in outputs:
        if cycle >= result.length:
            mismatch(cycle, "missing", "no input traced", "an output")
            continue
        seen_cycles.add(cycle)
        counts["cycles"] += 1
        expected = (int(result.out_valid[cycle]), int(result.out_data[cycle]),
                    int(result.out_user[cycle]), int(result.irq[cycle]))
        if expected[0] and out_valid:
            counts["beats"] += 1
        formats = ("{}", "{:016x}", "{:02x}", "{}")
        for field, form, want, got in zip(FIELDS, formats, expected,
                                          (out_valid, out_data, out_user, irq)):
            if want != got:
                mismatch(cycle, field, form.format(want), form.format(got))
    missing = result.length - len(seen_cycles)
    if missing:
        mismatch(min(set(range(result.length)) - seen_cycles), "missing", "an output",
                 f"{missing} cycles not traced")

    for transfer, response in zip(transfers, result.responses):
        t = transfer["t"]
        if response is None:
            counts["skipped"] += 1
            continue
        if transfer["kind"] == "W":
            counts["writes"] += 1
            if response != transfer["bresp"]:
                mismatch(t, "bresp", f"{response} (W {transfer['addr']:03x})", transfer["bresp"])
        else:
            counts["reads"] += 1
            rdata, rresp = response
            if rdata != transfer["rdata"]:
                mismatch(t, "rdata", f"{rdata:08x} (R {transfer['addr']:03x})",
                         f"{transfer['rdata']:08x}")
            if rresp != transfer["rresp"]:
                mismatch(t, "rresp", f"{rresp} (R {transfer['addr']:03x})", transfer["rresp"])

    with open(os.path.join(folder, "model_events.json"), "w") as handle:
        json.dump(observe.summary(result), handle, indent=1)
    return cases, counts, mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--show", type=int, default=20, help="mismatches printed")
    args = parser.parse_args()
    try:
        cases, counts, mismatches = compare(args.folder, args.show)
    except (OSError, ValueError, IndexError) as error:
        print(f"cpr_check: FAIL: {error}")
        return 1
    for case in cases:
        print(case)
    total = sum(mismatches.values())
    detail = ", ".join(f"{name} {count}" for name, count in mismatches.items() if count)
    print(f"cpr_check: {counts['cycles']} cycles ({counts['beats']} valid beats), "
          f"{counts['reads']} reads, {counts['writes']} writes compared, "
          f"{counts['skipped']} transfers lost to reset, {total} mismatches"
          + (f" ({detail})" if detail else ""))
    if total:
        return 1
    if not counts["beats"] or not counts["reads"]:
        print("cpr_check: FAIL: need at least one valid output beat and one read")
        return 1
    print("cpr_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
