#!/usr/bin/env python3
"""Compare the recorded nyk_sync transactions with the receive model."""
import argparse
import json
import os
import sys

CLOSE_LATENCY_MAX = 160
DECISION_PIPELINE_MAX = 32
OPEN_AT_END_MAX = 2


def parse(path):
    sessions = []       # one per granted fill_start
    current = {}        # buffer -> session
    closes = []
    events = {"cw_failed": 0, "header_missed": 0, "lock_lost": 0, "rx_rate_change": 0}
    status = []
    summary = None
    problems = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "fill":
                cycle, buffer = int(fields[1]), int(fields[2])
                session = {"granted": cycle, "buffer": buffer, "columns": {}, "end": None}
                sessions.append(session)
                current[buffer] = session
            elif kind == "nogrant":
                problems.append(f"cycle {fields[1]}: fill_start found no free buffer")
            elif kind == "col":
                cycle, buffer, column = int(fields[1]), int(fields[2]), int(fields[3])
                if buffer in current:
                    current[buffer]["columns"][column] = int(fields[4], 16)
            elif kind == "close":
                cycle, buffer = int(fields[1]), int(fields[2])
                session = current.pop(buffer, None)
                if session is None:
                    continue
                session.update(end="close", cycle=cycle, rate=int(fields[3]), fill=int(fields[4]),
                               stamp=int(fields[5]))
                closes.append(session)
            elif kind == "abort":
                cycle, buffer = int(fields[1]), int(fields[2])
                session = current.pop(buffer, None)
                if session is None:
                    continue
                session.update(end="abort", cycle=cycle)
            elif kind == "event":
                events[fields[2]] += 1
            elif kind == "status":
                status.append(tuple(int(v) for v in fields[1:5]))
            elif kind == "summary":
                summary = {fields[i]: int(fields[i + 1]) for i in range(1, len(fields), 2)}
    return sessions, closes, events, status, summary, problems


def lock_sessions(status, closes):
    """Closes counted between consecutive rises of rx_locked."""
    rises = [cycle for (cycle, locked, _, _), previous in zip(status, [(0, 0, 0, 0)] + status)
             if locked and not previous[1]]
    falls = [cycle for (cycle, locked, _, _), previous in zip(status, [(0, 0, 0, 0)] + status)
             if not locked and previous[1]]
    counts = []
    for index, rise in enumerate(rises):
        following = rises[index + 1] if index + 1 < len(rises) else float("inf")
        counts.append(sum(1 for session in closes if rise <= session["cycle"] < following))
    return rises, falls, counts


def changes(values):
    result = []
    for value in values:
        if not result or result[-1] != value:
            result.append(value)
    return result


def check(expected, sessions, closes, events, status, summary, problems):
    failures = list(problems)
    if summary is None:
        return failures + ["the bench did not finish"]
    if summary["errors"]:
        failures.append(f"the bench reported {summary['errors']} protocol errors")
    model = expected["closed"]

    # CLOSED FRAMES
    if len(closes) != len(model):
        failures.append(f"{len(closes)} frames closed, model {len(model)}")
    for index, (seen, frame) in enumerate(zip(closes, model)):
        label = f"close {index} (model stamp {frame['stamp']})"
        if seen["stamp"] != frame["stamp"] % 65536:
            failures.append(f"{label}: stamp {seen['stamp']}")
        if seen["rate"] != frame["rate"]:
            failures.append(f"{label}: rate {seen['rate']}, model {frame['rate']}")
        if seen["fill"] != int(frame["fill"]):
            failures.append(f"{label}: fill {seen['fill']}, model {int(frame['fill'])}")
        # The close comes between the beat that decides the length and the beat by which
        # all nine lengths have been seen, plus the pipeline
        if not frame["decided"] <= seen["cycle"] <= frame["latest"] + DECISION_PIPELINE_MAX:
            failures.append(f"{label}: close at cycle {seen['cycle']}, outside "
                            f"{frame['decided']}..{frame['latest']} + {DECISION_PIPELINE_MAX}")
        if expected["lift"] == 256 and seen["cycle"] - frame["stamp"] > CLOSE_LATENCY_MAX:
            failures.append(f"{label}: close {seen['cycle'] - frame['stamp']} cycles after the stamp")
        if seen["granted"] < frame["start_cycle"]:
            failures.append(f"{label}: buffer taken at cycle {seen['granted']}, before the header "
                            f"began at {frame['start_cycle']}")
        wrong = []
        for column, value in enumerate(frame["columns"]):
            got = seen["columns"].get(column)
            if got is None or got != int(value, 16):
                wrong.append(column)
        if wrong:
            failures.append(f"{label}: columns {wrong[:6]} missing or different")
        if len(failures) > 40:
            break

    # ABORTS AND BUFFER BOOKKEEPING
    aborted = [s for s in sessions if s["end"] == "abort"]
    still_open = [s for s in sessions if s["end"] is None]
    if len(still_open) > OPEN_AT_END_MAX:
        failures.append(f"{len(still_open)} buffers left in FILL at the end")
    # A frame begun at the expected end of an unconfirmed frame of another length may
    # be aborted even where the model decided the length before that end
    candidates = list(expected["abortable"])
    for frame in model:
        if not frame["confirmed"] and frame["rate"] != frame["expected_rate"]:
            candidates.append({"start_cycle": frame["expected_end_cycle"],
                               "decided": frame["decided"], "latest": frame["latest"],
                               "reason": "possible", "columns": frame.get("second_columns")})
    second_written = 0
    for session in aborted:
        match = None
        for index, frame in enumerate(candidates):
            if frame["start_cycle"] <= session["granted"] and \
                    frame["decided"] <= session["cycle"] <= frame["latest"] + DECISION_PIPELINE_MAX:
                match = index
                break
        if match is None:
            failures.append(f"abort at cycle {session['cycle']} of the buffer taken at "
                            f"{session['granted']} matches no aborted frame of the model")
        else:
            # The losing copy must hold the stream from the expected end
            wanted = candidates.pop(match).get("columns")
            if expected.get("check_second") and wanted is not None:
                for column, value in sorted(session["columns"].items()):
                    second_written += 1
                    if column >= len(wanted) or value != int(wanted[column], 16):
                        failures.append(f"second buffer taken at {session['granted']}: column "
                                        f"{column} differs from the stream at the expected end")
    if expected.get("check_second") and second_written == 0:
        failures.append("no column was written to a losing second buffer")
    lost = [f for f in expected["abortable"] if f["reason"] == "lock_lost"]
    if events["lock_lost"] != len(lost):
        failures.append(f"{events['lock_lost']} lock_lost pulses, model {len(lost)}")

    # COUNTED EVENTS
    counts = expected["counts"]
    for name, key in (("cw_failed", "cw_failed"), ("header_missed", "headers_missed"),
                      ("rx_rate_change", "rx_rate_changes")):
        if events[name] != counts[key]:
            failures.append(f"{events[name]} {name} pulses, model {counts[key]}")

    # STATUS
    rises, falls, per_lock = lock_sessions(status, closes)
    model_locks = [e for e in expected["events"] if e["kind"] == "locked"]
    if len(rises) != len(model_locks):
        failures.append(f"rx_locked rose {len(rises)} times, model {len(model_locks)}")
    if len(falls) != counts["locks_lost"]:
        failures.append(f"rx_locked fell {len(falls)} times, model {counts['locks_lost']}")
    for name, kind, seen in (("rose", "locked", rises), ("fell", "lock_lost", falls)):
        want = [e["shown"] for e in expected["events"]
                if e["kind"] == kind and e["shown"] is not None]
        if seen != want:
            failures.append(f"rx_locked {name} at {seen[:6]}, the model's lock timing gives "
                            f"{want[:6]}")
    model_per_lock = []
    for index, event in enumerate(model_locks):
        following = model_locks[index + 1]["cycle"] if index + 1 < len(model_locks) else float("inf")
        model_per_lock.append(sum(1 for f in model if event["cycle"] <= f["decided"] < following))
    if per_lock != model_per_lock:
        failures.append(f"frames closed per lock {per_lock}, model {model_per_lock}")
    peer = changes([s[3] for s in status])
    model_peer = [8] + [e["value"] for e in expected["events"] if e["kind"] == "peer_request"]
    if peer != model_peer:
        failures.append(f"peer_request took {peer}, model {model_peer}")
    if "peer_sequence" in expected and peer != expected["peer_sequence"]:
        failures.append(f"peer_request took {peer}, the case is built for "
                        f"{expected['peer_sequence']}")
    rate = changes([s[2] for s in status])
    model_rate = [8] + [e["value"] for e in expected["events"] if e["kind"] == "rx_rate_change"]
    if rate != model_rate:
        failures.append(f"rx_rate took {rate}, model {model_rate}")
    if "sent" in expected:
        failures += check_sent(expected["sent"], closes)
    return failures


def check_sent(sent, closes):
    """Every transmitted frame from the first delivered one is closed once, at its own length."""
    failures = []
    by_stamp = {}
    for session in closes:
        by_stamp.setdefault(session["stamp"], []).append(session)
    first = sent[0]["stamp"] % 65536
    for frame in sent:
        seen = by_stamp.pop(frame["stamp"] % 65536, [])
        if len(seen) != 1:
            failures.append(f"sent frame with stamp {frame['stamp']} closed {len(seen)} times")
        elif (seen[0]["rate"], seen[0]["fill"]) != (frame["rate"], int(frame["fill"])):
            failures.append(f"sent frame with stamp {frame['stamp']} closed at rate "
                            f"{seen[0]['rate']} fill {seen[0]['fill']}, sent at rate "
                            f"{frame['rate']} fill {int(frame['fill'])}")
    for stamp, seen in sorted(by_stamp.items()):
        if stamp >= first:
            failures.append(f"close with stamp {stamp} matches no sent frame")
    return failures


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
    failures = check(expected, *parse(result))
    for line in failures[:40]:
        print("FAIL:", line)
    if failures:
        print(f"{expected['case']}: {len(failures)} failures")
        return 1
    print(f"{expected['case']}: {len(expected['closed'])} frames, events and status match the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
