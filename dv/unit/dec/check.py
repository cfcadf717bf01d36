#!/usr/bin/env python3
"""Compare a nyk_dec unit run with the reference decoder, bit for bit."""
import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "model"))
sys.path.insert(0, HERE)

from nyk import code, decoder  # noqa: E402
from layered import Layered, partial_states  # noqa: E402


def signed8(values):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 128, values - 256, values)


def parse_result(path, lift):
    frames = {}
    columns = {}
    summary = None
    writes = []
    loads = []
    late = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "frame":
                record = {fields[i]: int(fields[i + 1]) for i in range(2, len(fields), 2)}
                frames.setdefault(int(fields[1]), []).append(record)
            elif fields[0] == "column":
                frame, column, rotation = int(fields[1]), int(fields[2]), int(fields[3])
                word = int(fields[4], 16)
                lanes = [(word >> (8 * i)) & 0xFF for i in range(lift)]
                columns.setdefault(frame, {})[column] = signed8(lanes)
            elif fields[0] == "write":
                word = int(fields[5], 16)
                lanes = [(word >> (8 * i)) & 0xFF for i in range(lift)]
                writes.append((int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4]),
                               signed8(lanes)))
            elif fields[0] == "load":
                loads.append((int(fields[1]), int(fields[2]), int(fields[3])))
            elif fields[0] == "late":
                late.append((int(fields[1]), int(fields[2]), int(fields[3])))
            elif fields[0] == "summary":
                summary = {fields[i]: int(fields[i + 1]) for i in range(1, len(fields), 2)}
    return frames, columns, summary, writes, loads, late


class Checker:
    def __init__(self, expected, frames, columns, summary, writes=(), loads=(), late=()):
        self.writes = writes
        self.loads = loads
        self.late = late
        self.expected = expected
        self.lift = expected["lift"]
        self.table = code.CodeTable(lift=self.lift)
        self.frames = frames
        self.columns = columns
        self.summary = summary
        self.failures = []
        self.diagnosed = set()
        self.iterations_seen = set()
        self.flags_seen = set()
        self.stopped_flags = set()

    def fail(self, frame, message):
        self.failures.append(f"frame {frame}: {message}")
        if frame not in self.diagnosed:
            self.diagnosed.add(frame)
            note = self.first_divergence(frame)
            if note:
                self.failures.append(f"frame {frame}: {note}")

    def first_divergence(self, index):
        """The first posterior write of a frame that differs from the row-by-row model."""
        item = next((f for f in self.expected["frames"] if f["index"] == index), None)
        load = [entry for entry in self.loads if entry[0] == index]
        if item is None or len(load) != 1:
            return None
        _, buffer, start = load[0]
        later = [entry[2] for entry in self.loads if entry[1] == buffer and entry[2] > start]
        end = min(later) if later else float("inf")
        e = item["rate"]
        by_column = {}
        for cycle, wbuffer, bank, word, values in self.writes:
            if wbuffer == buffer and start <= cycle < end:
                column = self.table.bank_columns[bank][word]
                by_column.setdefault(column, []).append((cycle, values))
        model = Layered(self.table, np.asarray(item["llr"]), e)
        model.writes = []
        model.decode(bool(self.expected["early_stop"]))
        expected_by_column = {}
        for iteration, row, column, values in model.writes:
            expected_by_column.setdefault(column, []).append((iteration, row, values))
        first = None
        for column in range(28 + e):
            seen = by_column.get(column, [])
            wanted = expected_by_column.get(column, [])
            for position, want in enumerate(wanted):
                if position >= len(seen):
                    candidate = (float("inf"), column, want[0], want[1], "missing")
                elif not np.array_equal(seen[position][1], want[2]):
                    lanes = int(np.count_nonzero(seen[position][1] != want[2]))
                    candidate = (seen[position][0], column, want[0], want[1], f"{lanes} lanes differ")
                else:
                    continue
                if first is None or candidate[0] < first[0]:
                    first = candidate
                break
            else:
                if len(seen) > len(wanted):
                    candidate = (seen[len(wanted)][0], column, -1, -1, "write after the last update")
                    if first is None or candidate[0] < first[0]:
                        first = candidate
        if first is None:
            return "every posterior write matches the row-by-row model"
        cycle, column, iteration, row, what = first
        return (f"first differing write: cycle {cycle}, column {column}, iteration {iteration + 1}, "
                f"row {row}: {what}")

    def posteriors(self, index, e):
        got = self.columns.get(index, {})
        missing = [c for c in range(28 + e) if c not in got]
        if missing:
            self.fail(index, f"columns {missing[:5]} not read back")
            return None
        return np.stack([got[c] for c in range(28 + e)])

    def check_frame(self, item):
        index, e = item["index"], item["rate"]
        records = self.frames.get(index, [])
        if item["in_flight"]:
            return
        if len(records) != 1:
            self.fail(index, f"{len(records)} check results, expected one")
            return
        seen = records[0]
        llr = np.asarray(item["llr"], dtype=np.int64)
        posterior = self.posteriors(index, e)
        if posterior is None:
            return
        bits = (posterior.reshape(-1) <= 0).astype(np.uint8)
        channel_hard = (llr <= 0).astype(np.uint8)
        sent = (28 + e) * self.lift
        self.iterations_seen.add(seen["iterations"])
        self.flags_seen.add(seen["uncorrectable"])

        # Invariants of every frame
        syndrome = self.table.syndrome(bits, e).any()
        if seen["uncorrectable"] != int(syndrome):
            self.fail(index, f"flag {seen['uncorrectable']} but final syndrome nonzero={syndrome}")
        corrected = int(np.count_nonzero(bits != channel_hard))
        if seen["corrected"] != corrected:
            self.fail(index, f"corrected {seen['corrected']}, read-back bits differ in {corrected}")
        if seen["bits"] != sent:
            self.fail(index, f"bits {seen['bits']}, expected {sent}")

        # An early-stopped frame was a codeword when it stopped
        if self.expected["early_stop"] and not seen["stopped"] and seen["iterations"] < 8 \
                and (syndrome or seen["uncorrectable"]):
            self.fail(index, f"stopped early after {seen['iterations']} iterations with a nonzero "
                             f"final syndrome (flag {seen['uncorrectable']})")
        if seen["stopped"]:
            self.stopped_flags.add(seen["uncorrectable"])

        if item["deadline"]:
            self.check_stopped(item, seen, llr, posterior)
            return

        reference = decoder.decode_fixed(self.table, llr, e,
                                         early_stop=bool(self.expected["early_stop"]))
        if seen["stopped"]:
            self.fail(index, "stopped by the deadline")
        if seen["iterations"] != reference.iterations:
            self.fail(index, f"iterations {seen['iterations']}, model {reference.iterations}")
        if seen["uncorrectable"] != int(bool(reference.uncorrectable)):
            self.fail(index, f"flag {seen['uncorrectable']}, model {int(bool(reference.uncorrectable))}")
        if seen["corrected"] != int(reference.corrected):
            self.fail(index, f"corrected {seen['corrected']}, model {int(reference.corrected)}")
        if not np.array_equal(bits, np.asarray(reference.bits, dtype=np.uint8)):
            wrong = np.nonzero(bits != reference.bits)[0]
            self.fail(index, f"{wrong.size} hard decisions differ from the model, first bit {wrong[0]} "
                             f"(column {wrong[0] // self.lift}, lane {wrong[0] % self.lift})")
        independent = Layered(self.table, llr, e).decode(bool(self.expected["early_stop"]))
        if not np.array_equal(independent.bits(), reference.bits) or \
                independent.iterations != reference.iterations:
            self.fail(index, "reference decoder and row-by-row decoder disagree")
        elif not np.array_equal(independent.post[:28 + e], posterior):
            wrong = np.argwhere(independent.post[:28 + e] != posterior)
            column, lane = wrong[0]
            self.fail(index, f"{len(wrong)} posteriors differ, first column {column} lane {lane}: "
                             f"{posterior[column, lane]} instead of {independent.post[column, lane]}")

    def check_stopped(self, item, seen, llr, posterior):
        """A stopped frame holds complete iterations plus a prefix of rows."""
        index, e = item["index"], item["rate"]
        if not seen["deadline"]:
            self.fail(index, "deadline never reached, the case is not covering a stop")
            return
        if not seen["stopped"]:
            self.fail(index, "decode_done_stopped low for a frame cut by its deadline")
        if seen["iterations"] >= 8:
            self.fail(index, f"{seen['iterations']} iterations reported for a stopped frame")
        match = None
        for complete, rows, state in partial_states(self.table, llr, e,
                                                    bool(self.expected["early_stop"])):
            if np.array_equal(state, posterior):
                match = (complete, rows)
                break
        if match is None:
            self.fail(index, "posteriors match no row boundary of the layered schedule")
        elif match[0] != seen["iterations"]:
            self.fail(index, f"iterations {seen['iterations']}, posteriors show {match[0]} complete "
                             f"iterations and {match[1]} rows")

    def run(self):
        if self.summary is None:
            self.failures.append("the bench did not finish")
            return self.failures
        if self.summary["errors"]:
            self.failures.append(f"the bench reported {self.summary['errors']} protocol errors")
        for item in self.expected["frames"]:
            self.check_frame(item)
        if self.summary["max_active"] < self.expected["min_active"]:
            self.failures.append(f"at most {self.summary['max_active']} frames in DECODE, the case "
                                 f"needs {self.expected['min_active']}")
        cover = self.expected["cover"]
        if "iterations" in cover and not self.iterations_seen <= set(cover["iterations"]):
            self.failures.append(f"iterations {sorted(self.iterations_seen)} outside {cover['iterations']}")
        if cover.get("uncorrectable") and self.flags_seen != {1}:
            self.failures.append("a frame of this case was not flagged")
        if "iterations_all" in cover and not set(cover["iterations_all"]) <= self.iterations_seen:
            self.failures.append(f"iterations {sorted(self.iterations_seen)} lack some of "
                                 f"{cover['iterations_all']}")
        if "stopped_flags" in cover and self.stopped_flags != set(cover["stopped_flags"]):
            self.failures.append(f"flags of stopped frames {sorted(self.stopped_flags)}, the case "
                                 f"needs {cover['stopped_flags']}")
        if cover.get("alone") and self.summary["max_active"] != 1:
            self.failures.append(f"{self.summary['max_active']} frames in DECODE at once, the case "
                                 "needs every frame alone")
        if "both_lanes" in cover:
            self.check_both_lanes(cover["both_lanes"])
        for older, younger in cover.get("slot_reuse", []):
            self.check_slot_reuse(older, younger)
        if "late_messages" in cover:
            self.check_late_messages(cover["late_messages"])
        return self.failures

    def check_late_messages(self, wanted):
        """Rows whose write-back took the message one cycle after its merge, in frames that
        were compared with the full decode."""
        compared = {f["index"] for f in self.expected["frames"]
                    if not f["deadline"] and not f["in_flight"]}
        count = 0
        for cycle, _, buffer in self.late:
            loaded = [(start, frame) for frame, held, start in self.loads
                      if held == buffer and start <= cycle]
            if loaded and max(loaded)[1] in compared:
                count += 1
        if count < wanted:
            self.failures.append(f"{count} rows took their message one cycle after the merge in "
                                 f"fully compared frames, the case needs {wanted}")

    def check_both_lanes(self, wanted):
        """Cycles in which the two write lanes wrote two different buffers."""
        buffers = {}
        for cycle, buffer, *_ in self.writes:
            buffers.setdefault(cycle, set()).add(buffer)
        both = sum(1 for seen in buffers.values() if len(seen) > 1)
        if both < wanted:
            self.failures.append(f"both write lanes busy in {both} cycles, the case needs {wanted}")

    def slots(self):
        """Decode slot of every loaded frame, allocated as the bench does it."""
        done = {index: records[0]["done"] for index, records in self.frames.items()
                if len(records) == 1}
        events = []
        for frame, _, cycle in self.loads:
            events.append((cycle, 1, frame))
            item = self.expected["frames"][frame]
            end = done.get(frame, item["release"] - 170)
            events.append((min(end + 1, item["release"] - 170), 0, frame))
        busy = {}
        slot_of = {}
        for _, kind, frame in sorted(events):
            if kind == 0:
                busy.pop(slot_of.get(frame), None)
            else:
                slot = min(s for s in range(3) if s not in busy)
                busy[slot] = frame
                slot_of[frame] = slot
        return slot_of

    def check_slot_reuse(self, first, second):
        """The second frame decodes in the first one's slot before the first one's check."""
        slot_of = self.slots()
        load = {frame: cycle for frame, _, cycle in self.loads}
        records = self.frames.get(first, [])
        if len(records) != 1 or first not in slot_of or second not in slot_of:
            self.failures.append(f"frames {first} and {second}: no slot record")
            return
        check_start = self.expected["frames"][first]["release"] - 170
        if slot_of[first] != slot_of[second] or not \
                records[0]["done"] < load[second] < check_start:
            self.failures.append(f"frame {second} does not reuse the slot of frame {first} "
                                 f"between its decode end {records[0]['done']} and its check "
                                 f"{check_start} (load {load[second]})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.json")) as handle:
        expected = json.load(handle)
    result = os.path.join(args.out, "result.txt")
    if not os.path.exists(result):
        print("FAIL: no result file")
        return 1
    failures = Checker(expected, *parse_result(result, expected["lift"])).run()
    checked = sum(1 for f in expected["frames"] if not f["in_flight"])
    for line in failures[:30]:
        print("FAIL:", line)
    if failures:
        print(f"{expected['case']}: {len(failures)} failures over {checked} frames")
        return 1
    print(f"{expected['case']}: {checked} frames match the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
