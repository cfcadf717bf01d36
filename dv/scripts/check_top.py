#!/usr/bin/env python3
"""Check the traces of one top-level run against the reference model and the line rules."""
import argparse
import json
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "model"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_firmware  # noqa: E402
import code_table  # noqa: E402
import est_check  # noqa: E402
import input_check  # noqa: E402
import loop_check  # noqa: E402
import shape_check  # noqa: E402
import tx_policy  # noqa: E402

ALIGN_WORD = 0x4333BB8682D831EA
ALIGN_MASK = (1 << 64) - 1
RATE_RESET = 8
REQUEST_UNLOCKED = 8
# Accepted requests this close to a decision of ours are counted as landing on it.
LANDING_SPAN = 16
# An information frame complete in cycle t goes into the first frame starting at t + 200 or later.
FILL_DECISION_LEAD = 200
# Frames still decoding this long before release are stopped, below full size.
STOP_LEAD = 200
FULL_LIFT = 256


def frame_period(e):
    return 456 + 16 * e


def latency(e):
    return 2 * frame_period(e) + 128


def frame_beats(e, lift):
    return 8 + (28 + e) * lift // 16


class Report:
    def __init__(self):
        self.failures = []
        self.notes = []

    def fail(self, message):
        self.failures.append(message)

    def note(self, message):
        self.notes.append(message)


# TRACES
def read_rows(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def by_segment(rows, segments):
    out = {s: [] for s in segments}
    for row in rows:
        out.setdefault(int(row[0]), []).append(row)
    return out


def load_run(run_dir):
    run = {"dir": run_dir}
    with open(os.path.join(run_dir, "case.json")) as handle:
        run["case"] = json.load(handle)
    run["lift"] = run["case"].get("lift", 32)
    rows = read_rows(os.path.join(run_dir, "segments.trc"))
    run["segments"] = {int(r[0]): int(r[1]) for r in rows if r[0].isdigit()}
    run["first_cycle"] = [[int(v) for v in r[2:]] for r in rows if r[0] == "first"]
    run["reset_length"] = {int(r[1]): int(r[2]) for r in rows if r[0] == "length"}
    run["reset_phase"] = {int(r[1]): r[3] for r in rows if r[0] == "length"}
    run["reset_edge"] = {int(r[1]): [int(v) for v in r[2:]] for r in rows if r[0] == "edge"}
    segments = sorted(run["segments"])
    run["llr"] = by_segment(read_rows(os.path.join(run_dir, "llr.trc")), segments)
    run["minfo"] = by_segment(read_rows(os.path.join(run_dir, "minfo.trc")), segments)
    run["mcode"] = by_segment(read_rows(os.path.join(run_dir, "mcode.trc")), segments)
    run["sinfo"] = by_segment(read_rows(os.path.join(run_dir, "sinfo.trc")), segments)
    run["csr"] = by_segment(read_rows(os.path.join(run_dir, "csr.trc")), segments)
    run["peer"] = [{"index": int(r[0]), "start": int(r[1]), "end": int(r[2]), "rate": int(r[3]),
                    "next": int(r[4]), "countdown": int(r[5]), "request": int(r[6]),
                    "fill": int(r[7]) != 0, "mode": r[8], "snr": float(r[9]),
                    "shaped": len(r) > 10 and int(r[10]) != 0}
                   for r in read_rows(os.path.join(run_dir, "peer.trc"))]
    run["peer_info"] = {int(r[0]): [int(w, 16) for w in r[1:]]
                        for r in read_rows(os.path.join(run_dir, "peer_info.trc"))}
    run["end"] = run["case"].get("cycles", 20000)
    return run


def segment_span(run, segment):
    """First and last global cycle of a segment (the last one is inclusive)."""
    bases = run["segments"]
    base = bases[segment]
    later = [bases[s] for s in bases if s > segment]
    if later:
        resets = [r for r in run["case"].get("rst", [])]
        next_base = min(later)
        length = [r[1] for r in resets if r[0] + r[1] + 1 == next_base]
        if segment + 1 in run.get("reset_length", {}):
            length = [run["reset_length"][segment + 1]]
        last = next_base - (length[0] if length else 1) - 1
    else:
        last = run["end"] - 1
    return base, last


def bits_of_words(words, width):
    out = np.zeros(len(words) * width, dtype=np.uint8)
    for k, word in enumerate(words):
        for j in range(width):
            out[k * width + j] = (word >> j) & 1
    return out


def words_of_bits(bits, width):
    bits = np.asarray(bits, dtype=np.uint64).reshape(-1, width)
    weights = np.left_shift(np.uint64(1), np.arange(width, dtype=np.uint64))
    return [int(v) for v in (bits * weights).sum(axis=1)]


# RECEIVE PATH
def segment_settings(run, segment, report):
    """HUNT_THRESHOLD and EARLY_STOP in force in a segment."""
    threshold = 6
    early_stop = True
    for row in run["csr"].get(segment, []):
        if row[3] != "W" or int(row[7]) != 0:
            continue
        address, data, strobe = int(row[4], 16) & ~3, int(row[5], 16), int(row[6], 16)
        if address == 0x008 and strobe & 1:
            threshold = data & 0x1F
            report.note(f"segment {segment}: HUNT_THRESHOLD {threshold} from cycle {row[2]}")
        if address == 0x004 and strobe & 2:
            early_stop = bool(data & 0x100)
    return threshold, early_stop


def info_frames_out(rows, lift, report, segment, last_cycle):
    """Group m_info beats into frames and check their shape."""
    per_frame = 24 * lift // 64
    frames = []
    current = []
    for row in rows:
        cycle, data, last, user = int(row[1]), int(row[2], 16), int(row[3]), int(row[4], 16)
        if current and cycle != current[-1][0] + 1:
            report.fail(f"seg {segment}: m_info frame broken at cycle {cycle}")
        current.append((cycle, data, user))
        if last:
            if len(current) != per_frame:
                report.fail(f"seg {segment}: m_info frame of {len(current)} beats ending at {cycle}")
            users = {u for _, _, u in current}
            if len(users) != 1:
                report.fail(f"seg {segment}: tuser changes within the frame ending at {cycle}")
            frames.append({"last": cycle, "first": current[0][0],
                           "words": [d for _, d, _ in current], "user": current[-1][2]})
            current = []
    # A frame may be cut by the end of the run or by a reset.
    if current and current[-1][0] < last_cycle - 1:
        report.fail(f"seg {segment}: m_info frame without tlast (from cycle {current[0][0]})")
    return frames


def stopped_decode(table, columns, want, seen, lift):
    """Outcome of a delivered frame that differs from the full decode, if a stop explains it.

    Below full size every locked frame waits for the next frame's header
    before its length is decided, so it can reach its deadline while
    decoding. It then carries the state after some whole row, so one row
    prefix with the delivered iterations must give the delivered bits and
    flag. Returns the iterations, the flag and the range of corrected bits
    over the matching prefixes, or None.
    """
    from nyk import decoder

    iterations = seen["user"] >> 4 & 15
    flag = bool(seen["user"] >> 8 & 1)
    if lift >= FULL_LIFT or columns is None:
        return None
    columns, channel = columns
    if seen["last"] != want["release"] or seen["user"] & 15 != want["rate"]:
        return None
    if iterations >= want["iterations"]:
        return None
    corrected = []
    for _, state in decoder.decode_prefixes(table, columns.reshape(-1), want["rate"],
                                            reference=channel.reshape(-1)):
        if state.iterations > iterations:
            break
        if state.iterations < iterations or state.uncorrectable != flag:
            continue
        if words_of_bits(state.info, 64) == seen["words"]:
            corrected.append(int(state.corrected))
    if not corrected:
        return None
    return {"iterations": iterations, "uncorrectable": flag, "words": seen["words"],
            "corrected": (min(corrected), max(corrected))}


def stopped_range(table, columns, want):
    """Iterations and corrected bits that a stopped frame can leave, or None."""
    from nyk import decoder

    iterations = set()
    corrected = set()
    columns, channel = columns
    for _, state in decoder.decode_prefixes(table, columns.reshape(-1), want["rate"],
                                            reference=channel.reshape(-1)):
        if state.iterations >= want["iterations"]:
            break
        iterations.add(int(state.iterations))
        corrected.add(int(state.corrected))
    if not iterations:
        return None
    return {"iterations": (min(iterations), max(iterations)),
            "corrected": (min(corrected), max(corrected))}


def delivery_problems(want, seen):
    """Differences of a delivered frame from the model's outcome."""
    user = want["rate"] | (want["iterations"] << 4) | (int(want["uncorrectable"]) << 8)
    words = words_of_bits(want["info_bits"], 64)
    problems = []
    if seen["last"] != want["release"]:
        problems.append(f"tlast at {seen['last']}, expected {want['release']}")
    if seen["user"] != user:
        problems.append(f"tuser {seen['user']:03x}, expected {user:03x} (rate "
                        f"{want['rate']}, {want['iterations']} iterations, "
                        f"uncorrectable {int(want['uncorrectable'])})")
    wrong = sum(1 for a, b in zip(words, seen["words"]) if a != b)
    if wrong:
        problems.append(f"{wrong} information beats differ")
    return problems


def check_receive(run, segment, report, summary):
    from nyk import code, receiver

    lift = run["lift"]
    base, last_global = segment_span(run, segment)
    last = last_global - base
    llr_trace = [(int(r[1]), [int(v) for v in r[2:18]]) for r in run["llr"][segment]]
    threshold, early_stop = segment_settings(run, segment, report)
    setting = shape_check.segment_setting(run, segment, report)
    if run["case"].get("firmware", {}).get("settings_timeline"):
        threshold, predicted = check_firmware.predict_with_settings(run, segment, llr_trace, report,
                                                                    summary, setting)
    else:
        predicted = receiver.predict(llr_trace, lift, hunt_threshold=threshold,
                                     early_stop=early_stop, setting=setting)
    if run["case"].get("shape", {}).get("prior_probe") and setting is not None:
        shape_check.prior_effect(llr_trace, lift, threshold, early_stop, setting, predicted,
                                 summary)
    delivered = [p for p in predicted if not p["fill"]]
    due = [p for p in delivered if p["release"] <= last]
    got = info_frames_out(run["minfo"][segment], lift, report, segment, last)
    transactions = receiver.frames(llr_trace, lift, hunt_threshold=threshold, setting=setting)
    run["test_cycles"] = [f.header_test for f in transactions.frames if f.header_test >= 0]
    columns = {f.stamp: (f.columns, f.channel) for f in transactions.closed()}
    variants = {f.stamp: f.variants for f in transactions.closed()}
    table = code.CodeTable(lift=lift)

    # STOPPED FRAMES
    # A stopped frame's outcome replaces the prediction in the counters and
    # the summary. Fill frames leave no beat, and neither does a data frame
    # released after the segment ends, so such a frame below full size that
    # may have been stopped only widens the counter and event ranges.
    for want in predicted:
        want["stopped"] = None
        want["may_stop"] = None
        if lift < FULL_LIFT and (want["fill"] or want["release"] > last):
            want["may_stop"] = stopped_range(table, columns[want["stamp"]], want)

    # ORDER, TIMING, CONTENT, SIDEBAND
    errors = 0
    for k in range(max(len(due), len(got))):
        if k >= len(due):
            report.fail(f"seg {segment}: extra m_info frame ending at {got[k]['last']}")
            errors += 1
        elif k >= len(got):
            report.fail(f"seg {segment}: frame with stamp {due[k]['stamp']} due at "
                        f"{due[k]['release']} was not delivered")
            errors += 1
        else:
            want, seen = due[k], got[k]
            problems = delivery_problems(want, seen)
            # A SHAPE write next to the header test leaves the frame's order open
            for other in want.get("alternatives", []) if problems else []:
                option = dict(want, **other)
                stopped = None
                if delivery_problems(option, seen):
                    stopped = stopped_decode(
                        table, variants[want["stamp"]][(other["shaped"], other["prior"])],
                        option, seen, lift)
                if stopped or not delivery_problems(option, seen):
                    want.update(other)
                    want["stopped"] = stopped
                    problems = []
                    summary["shape_open_frames"] = summary.get("shape_open_frames", 0) + 1
                    report.note(f"seg {segment}: frame with stamp {want['stamp']} taken with "
                                f"SHAPED {int(other['shaped'])} PRIOR {other['prior']}, which "
                                "the write timing allows")
                    break
            if problems:
                stopped = stopped_decode(table, columns.get(want["stamp"]), want, seen, lift)
                if stopped:
                    want["stopped"] = stopped
                    report.note(f"seg {segment}: frame {k} (stamp {want['stamp']}) stopped "
                                f"after {stopped['iterations']} of {want['iterations']} "
                                f"iterations, flag {int(stopped['uncorrectable'])}")
                    continue
                errors += 1
                report.fail(f"seg {segment}: frame {k} (stamp {want['stamp']}): " +
                            "; ".join(problems))
            elif want.get("stopped"):
                stopped = want["stopped"]
                report.note(f"seg {segment}: frame {k} (stamp {want['stamp']}) stopped "
                            f"after {stopped['iterations']} of {want['iterations']} "
                            f"iterations, flag {int(stopped['uncorrectable'])}")
        if errors >= 12:
            report.fail(f"seg {segment}: further receive mismatches not listed")
            break

    # END TO END AGAINST THE PEER
    peer_by_end = {p["end"] - base: p for p in run["peer"]}
    matched = 0
    for want in due:
        peer = peer_by_end.get(want["stamp"])
        if peer is None:
            continue
        if peer["mode"] in ("zero", "sat", "satneg") and not want["uncorrectable"]:
            report.fail(f"seg {segment}: model passes the {peer['mode']} frame with stamp "
                        f"{want['stamp']} as correctable")
        # A zero or saturated frame replaces the header too, so it is no fill frame on the line
        if peer["fill"] and peer["mode"] not in ("zero", "sat", "satneg"):
            report.fail(f"seg {segment}: peer fill frame {peer['index']} predicted as delivered")
        matched += 1
    for seen in got:
        for p in run["peer"]:
            stamp = p["end"] - base
            if p["mode"] in ("zero", "sat", "satneg") and seen["last"] == stamp + latency(p["rate"]):
                if not seen["user"] >> 8 & 1:
                    report.fail(f"seg {segment}: {p['mode']} frame delivered at {seen['last']} "
                                "without the uncorrectable flag")
    outcomes = [p["stopped"] or p for p in due]
    summary["delivered"] = summary.get("delivered", 0) + len(got)
    summary["due"] = summary.get("due", 0) + len(due)
    summary["flagged"] = summary.get("flagged", 0) + sum(1 for p in outcomes
                                                         if p["uncorrectable"])
    summary["iterations"] = summary.get("iterations", []) + [p["iterations"] for p in outcomes]
    summary["stopped"] = summary.get("stopped", 0) + sum(1 for p in due if p["stopped"])
    summary["rates_rx"] = sorted(set(summary.get("rates_rx", [])) | {p["rate"] for p in due})
    summary["shaped_delivered"] = summary.get("shaped_delivered", 0) + sum(
        1 for p in due if p["shaped"])
    summary["rates_rx_shaped"] = sorted(set(summary.get("rates_rx_shaped", [])) |
                                        {p["rate"] for p in due if p["shaped"]})
    summary["peer_matched"] = summary.get("peer_matched", 0) + matched
    summary["locks_lost"] = summary.get("locks_lost", 0) + sum(
        1 for e in transactions.events if e["kind"] == "lock_lost")
    summary["dropped"] = summary.get("dropped", 0) + sum(
        1 for e in transactions.events if e["kind"] == "frame_dropped")
    spaced = transactions.spaced()
    summary["spaced"] = summary.get("spaced", 0) + len(spaced)
    for frame in spaced:
        report.note(f"seg {segment}: frame with stamp {frame.stamp} at rate {frame.rate} is "
                    "dropped by the release spacing rule")
    for stamp in transactions.undecided:
        report.fail(f"seg {segment}: frame with stamp {stamp} closes near the release of the "
                    "frame before it, so the scenario cannot say whether it is dropped")
    return predicted, got, transactions


def check_sent_data(run, segment, predicted, sent_frames, report, summary):
    """Correctable frames must carry exactly what the far end sent."""
    base, _ = segment_span(run, segment)
    sent = {}
    if run["peer"]:
        for p in run["peer"]:
            if p["index"] in run["peer_info"] and not p["fill"]:
                sent[p["end"] - base] = run["peer_info"][p["index"]]
    else:
        delay = run["case"].get("loopback_delay", 1)
        for frame in sent_frames:
            if not frame["fill"]:
                sent[frame["end"] + delay] = frame["words"]
    bad = []
    checked = 0
    for want in predicted:
        if want["fill"] or want["uncorrectable"] or want["stamp"] not in sent:
            continue
        checked += 1
        if words_of_bits(want["info_bits"], 64) != sent[want["stamp"]]:
            bad.append(want["stamp"])
    # A stopped frame that is not flagged must carry the sent data too
    for want in predicted:
        stopped = want.get("stopped")
        if not stopped or stopped["uncorrectable"] or want["stamp"] not in sent:
            continue
        checked += 1
        if stopped["words"] != sent[want["stamp"]]:
            bad.append(want["stamp"])
    if bad:
        report.fail(f"seg {segment}: {len(bad)} frames predicted correctable differ from the "
                    f"data sent (stamps {bad[:5]})")
    summary["checked_against_sent"] = summary.get("checked_against_sent", 0) + checked


# TRANSMIT PATH
def framing(rows, lift):
    """Accepted s_info beats cut into frames by the model's framing rules."""
    from nyk.framing import frame_beats

    if any(len(row) != 5 for row in rows):
        raise ValueError("s_info trace row without its five fields (segment, cycle, data, "
                         "tlast, tuser)")
    beats = [(int(row[2], 16), int(row[3]), int(row[4])) for row in rows]
    found, errors = frame_beats(beats, lift)
    frames = [{"words": words, "complete": int(rows[index][1])} for index, words in found]
    return frames, len(errors), [int(rows[index][1]) for index in errors]


def parse_line(rows, lift, shifts, report, segment, setting=None):
    """Cut the m_code beats into frames and check each one on its own.

    A data frame is read in the order that SHAPE.SHAPED gives at its decision.
    """
    from nyk import encoder, header

    beats = [(int(r[1]), int(r[2], 16)) for r in rows]
    fill_source = encoder.FillSequence()
    frames = []
    k = 0
    while k < len(beats):
        start = beats[k][0]
        if k + 8 > len(beats):
            break
        head = bits_of_words([b for _, b in beats[k:k + 8]], 16)
        align = int(words_of_bits(head[:64], 64)[0])
        first = int(words_of_bits(head[64:96], 32)[0])
        second = int(words_of_bits(head[96:128], 32)[0])
        if align == ALIGN_WORD:
            fill = False
        elif align == ALIGN_WORD ^ ALIGN_MASK:
            fill = True
        else:
            report.fail(f"seg {segment}: no alignment word at line frame start {start} "
                        f"({align:016x})")
            return frames
        if first != second:
            report.fail(f"seg {segment}: control word copies differ at {start}")
        control = header.parse_control_word(first)
        if control is None or (first >> 14) & 3:
            report.fail(f"seg {segment}: invalid control word {first:08x} at {start}")
            return frames
        e = control["current"]
        count = frame_beats(e, lift)
        if k + count > len(beats):
            break
        cycles = [c for c, _ in beats[k:k + count]]
        if cycles != list(range(start, start + count)):
            report.fail(f"seg {segment}: line frame at {start} is not in consecutive cycles")
        line = bits_of_words([b for _, b in beats[k:k + count]], 16)
        shaped = not fill and setting is not None and setting.transmit(start)
        word = shape_check.unshaped_word(line, lift, e, shaped)
        weight = syndrome_weight(word, e, lift, shifts)
        if weight and not fill and \
                not syndrome_weight(shape_check.unshaped_word(line, lift, e, not shaped), e, lift,
                                    shifts):
            report.fail(f"seg {segment}: data frame at {start} (rate {e}) is sent in the "
                        f"{'standard' if shaped else 'shaped'} order, SHAPED at its decision "
                        f"is {int(shaped)}")
        elif weight:
            report.fail(f"seg {segment}: line frame at {start} (rate {e}) has syndrome weight "
                        f"{weight}" + (" in the shaped order" if shaped else ""))
        info = word[:24 * lift]
        if fill and not np.array_equal(info, fill_source.payload(lift)):
            report.fail(f"seg {segment}: fill frame at {start} does not carry the next "
                        "payload of the fill sequence")
        frames.append({"start": start, "rate": e, "next": control["next"],
                       "countdown": control["countdown"], "request": control["request"],
                       "fill": fill, "words": words_of_bits(info, 64),
                       "end": start + count - 1, "shaped": shaped, "checked": not weight})
        k += count
    return frames


def syndrome_weight(word, e, lift, shifts):
    lanes = np.arange(lift)
    weight = 0
    for r in range(4 + e):
        acc = np.zeros(lift, dtype=np.uint8)
        for c in range(28 + e):
            s = shifts[r][c]
            if s is not None:
                acc ^= word[c * lift + (lanes + s % lift) % lift]
        weight += int(acc.sum())
    return weight


def check_transmit(run, segment, report, summary, shifts, events):
    lift = run["lift"]
    base, last_global = segment_span(run, segment)
    last = last_global - base
    setting = shape_check.segment_setting(run, segment, report)
    frames = parse_line(run["mcode"][segment], lift, shifts, report, segment, setting)
    expected, framing_errors, _ = framing(run["sinfo"][segment], lift)
    summary["framing_errors"] = summary.get("framing_errors", 0) + framing_errors

    if not frames:
        report.fail(f"seg {segment}: no complete frame on m_code")
        return frames
    if frames[0]["start"] > 63:
        report.fail(f"seg {segment}: first line frame starts at {frames[0]['start']}")

    # FRAME TIMING
    for a, b in zip(frames, frames[1:]):
        if b["start"] - a["start"] != frame_period(a["rate"]):
            report.fail(f"seg {segment}: line frames at {a['start']} and {b['start']} are "
                        f"{b['start'] - a['start']} cycles apart, expected "
                        f"{frame_period(a['rate'])}")
            break

    # INFORMATION ORDER AND FILL
    sent = 0
    for frame in frames:
        if frame["fill"]:
            waiting = [f for f in expected[sent:sent + 1]
                       if f["complete"] < frame["start"] - FILL_DECISION_LEAD]
            if waiting:
                report.fail(f"seg {segment}: fill frame at {frame['start']} although the "
                            f"information frame completed at {waiting[0]['complete']} waits")
            continue
        if sent >= len(expected):
            report.fail(f"seg {segment}: data frame at {frame['start']} without an "
                        "information frame")
            break
        want = expected[sent]
        if frame["words"] != want["words"]:
            report.fail(f"seg {segment}: data frame at {frame['start']} does not carry "
                        f"information frame {sent}")
        if want["complete"] >= frame["start"]:
            report.fail(f"seg {segment}: data frame at {frame['start']} sent before its "
                        f"information completed at {want['complete']}")
        sent += 1
    line_end = frames[-1]["end"]
    for index, want in enumerate(expected[sent:], start=sent):
        if want["complete"] + 3 * frame_period(8) + FILL_DECISION_LEAD < line_end:
            report.fail(f"seg {segment}: information frame {index} (complete at "
                        f"{want['complete']}) was never sent")
            break
    summary["data_sent"] = summary.get("data_sent", 0) + sent
    if setting is not None and run.get("test_cycles") is not None:
        shape_check.write_positions(setting, run["test_cycles"], [f["start"] for f in frames],
                                    summary)
    summary["shaped_sent"] = summary.get("shaped_sent", 0) + sum(1 for f in frames if f["shaped"])
    summary["shaped_codewords"] = summary.get("shaped_codewords", 0) + sum(
        1 for f in frames if f["shaped"] and f["checked"])
    summary["rates_tx_shaped"] = sorted(set(summary.get("rates_tx_shaped", [])) |
                                        {f["rate"] for f in frames if f["shaped"]})
    summary["fill_sent"] = summary.get("fill_sent", 0) + sum(1 for f in frames if f["fill"])
    summary["rates_tx"] = sorted(set(summary.get("rates_tx", [])) | {f["rate"] for f in frames})
    summary.setdefault("rates_tx_by_segment", {})[str(segment)] = sorted({f["rate"] for f in frames})

    # RATE POLICY
    csr_rows = run["csr"].get(segment, [])
    cycles = tx_policy.handshakes(run["dir"], segment)
    if cycles is None:
        report.fail(f"seg {segment}: no AXI trace, so the rate policy cannot be checked")
        return frames
    effects, reads = cycles
    if len(effects) != sum(1 for row in csr_rows if row[3] == "W") or \
            len(reads) != sum(1 for row in csr_rows if row[3] == "R"):
        report.fail(f"seg {segment}: the AXI trace and the csr trace hold different accesses")
    accepted = tx_policy.accepted_requests(events)
    bounds = tx_policy.RequestBounds(accepted, tx_policy.status_requests(csr_rows, reads))
    for message in bounds.problems[:6]:
        report.fail(f"seg {segment}: {message}")
    targets = (tx_policy.config_timeline(csr_rows, effects), bounds.timeline())
    lock = tx_policy.lock_timeline(events)
    for message in tx_policy.check(frames, targets, lock, summary):
        report.fail(f"seg {segment}: {message}")
    spans, pinned = bounds.summary()
    summary["peer_requests_accepted"] = summary.get("peer_requests_accepted", 0) + len(accepted)
    summary["peer_requests_pinned"] = summary.get("peer_requests_pinned", 0) + pinned
    summary["peer_request_spans"] = summary.get("peer_request_spans", []) + spans
    landings = tx_policy.landings(frames, accepted, LANDING_SPAN)
    summary["request_landings"] = summary.get("request_landings", []) + landings
    summary["requests_at_decision"] = len(summary["request_landings"])
    summary["tx_changes"] = summary.get("tx_changes", 0) + sum(
        1 for a, b in zip(frames, frames[1:]) if a["rate"] != b["rate"])
    del last
    return frames


# RELEASE LATENCY
def check_latency(run, segment, predicted, info_out, report, summary):
    """Latency of every delivered frame from its last LLR, by rate.

    The stamp is that of the received frame (as the receive model cuts the
    line) whose latency lies nearest L(e). It is unique because frames are
    at least 456 cycles apart and L(e) spans 256.
    """
    ends = [p["stamp"] for p in predicted if not p["fill"]]
    seen = summary.setdefault("latency_by_rate", {})
    for frame in info_out:
        rate = frame["user"] & 15
        if rate > 8:
            report.fail(f"seg {segment}: frame ending at {frame['last']} carries rate {rate}")
            continue
        if not ends:
            report.fail(f"seg {segment}: frame ending at {frame['last']} has no line frame")
            continue
        stamp = min(ends, key=lambda end: abs(frame["last"] - end - latency(rate)))
        measured = frame["last"] - stamp
        if abs(measured - latency(rate)) > frame_period(0) // 2:
            report.fail(f"seg {segment}: frame ending at {frame['last']} matches no line frame "
                        f"at rate {rate}")
            continue
        values = seen.setdefault(str(rate), [])
        if measured not in values:
            values.append(measured)
            values.sort()
        if measured != latency(rate):
            report.fail(f"seg {segment}: frame at rate {rate} ending at {frame['last']} released "
                        f"{measured} cycles after its last LLR, L({rate}) is {latency(rate)}")


# DECODE COMPLETION AGAINST THE SCHEDULE MODEL
TIME_MASK = 0xFFFF
CHECK_LEAD = 170
# Latest close after the stamp at full size (an undecided length)
CLOSE_LIMIT = 160


def decode_records(run, segment, report):
    """Frames seen at the borders of the frame buffers: close, DECODE entry, done."""
    rows = [r for r in read_rows(os.path.join(run["dir"], "decode.trc")) if int(r[1]) == segment]
    frames = []
    open_by_buffer = {}
    events = {"active": [], "dropped": [], "stopped": [], "deadline": []}
    for row in rows:
        kind, cycle, now = row[0], int(row[2]), int(row[3])
        if kind == "close":
            buffer, rate, fill, stamp = int(row[4]), int(row[5]), int(row[6]) != 0, int(row[7])
            frame = {"buffer": buffer, "rate": rate, "fill": fill, "close": cycle,
                     "stamp": cycle - ((now - stamp) & TIME_MASK), "start": None, "done": None,
                     "stopped": False}
            frame["deadline"] = frame["stamp"] + latency(rate) - STOP_LEAD
            frames.append(frame)
            open_by_buffer[buffer] = frame
        elif kind == "start":
            frame = open_by_buffer.get(int(row[4]))
            if frame is None or frame["start"] is not None:
                report.fail(f"seg {segment}: buffer {row[4]} enters DECODE at {cycle} without a close")
            else:
                frame["start"] = cycle
        elif kind == "done":
            frame = open_by_buffer.pop(int(row[4]), None)
            if frame is None:
                report.fail(f"seg {segment}: decode_done at {cycle} for buffer {row[4]} not in DECODE")
            else:
                frame["done"] = cycle
                frame["stopped"] = int(row[5]) != 0
        elif kind in events:
            events[kind].append((cycle, [int(v) for v in row[4:]]))
    return frames, events


def check_decode_slack(run, segment, predicted, transactions, report, summary):
    """Every decoded frame's decode_done against its deadline and the schedule model's slack."""
    import schedule

    path = os.path.join(run["dir"], "decode.trc")
    if not os.path.exists(path) or not read_rows(path):
        report.fail("no decode trace from the frame buffer probe, slack not checked")
        return
    lift = run["lift"]
    _, last_global = segment_span(run, segment)
    last = last_global - run["segments"][segment]
    frames, events = decode_records(run, segment, report)
    model_by_stamp = {p["stamp"]: p for p in predicted}

    # FRAMES DROPPED AT THEIR CLOSE
    spaced = {f.stamp for f in transactions.spaced()}
    drops = [cycle for cycle, _ in events["dropped"]]
    for frame in [f for f in frames if f["stamp"] in spaced]:
        frames.remove(frame)
        if frame["start"] is not None:
            report.fail(f"seg {segment}: frame with stamp {frame['stamp']} enters DECODE, the "
                        "release spacing rule drops it")
        near = [cycle for cycle in drops if frame["close"] <= cycle <= frame["close"] + 2]
        if near:
            drops.remove(near[0])
        else:
            report.fail(f"seg {segment}: frame with stamp {frame['stamp']} closed at "
                        f"{frame['close']} without a frame drop")

    # FRAMES AGAINST THE RECEIVE MODEL
    for frame in frames:
        want = model_by_stamp.get(frame["stamp"])
        if want is None:
            report.fail(f"seg {segment}: frame closed at {frame['close']} with stamp "
                        f"{frame['stamp']} is not in the model")
            continue
        if (want["rate"], want["fill"]) != (frame["rate"], frame["fill"]):
            report.fail(f"seg {segment}: frame with stamp {frame['stamp']} closed at rate "
                        f"{frame['rate']} fill {int(frame['fill'])}, model {want['rate']} "
                        f"{int(want['fill'])}")
        frame["model"] = want
        if lift >= FULL_LIFT and frame["close"] - frame["stamp"] > CLOSE_LIMIT:
            report.fail(f"seg {segment}: frame with stamp {frame['stamp']} closed "
                        f"{frame['close'] - frame['stamp']} cycles after its stamp")
    closed = {f["stamp"] for f in frames}
    for want in predicted:
        if want["stamp"] + CLOSE_LIMIT + 64 < last and want["stamp"] not in closed:
            report.fail(f"seg {segment}: model frame with stamp {want['stamp']} never closed")
    for cycle in drops:
        report.fail(f"seg {segment}: frame dropped at {cycle}")
    for frame in frames:
        if frame["done"] is None:
            if frame["deadline"] < last and frame.get("model"):
                report.fail(f"seg {segment}: frame with stamp {frame['stamp']} has no decode_done")
            continue
        # A stopped frame completes its issued rows, which land before R - 170
        latest = frame["deadline"] + (STOP_LEAD - CHECK_LEAD if frame["stopped"] else 0)
        if frame["done"] > latest:
            report.fail(f"seg {segment}: frame with stamp {frame['stamp']} done at {frame['done']}, "
                        f"after its deadline {frame['deadline']}")
        if frame["stopped"] and lift >= FULL_LIFT:
            report.fail(f"seg {segment}: frame with stamp {frame['stamp']} stopped at its deadline")
    deadlines = {f["deadline"] for f in frames}
    for cycle, values in events["deadline"]:
        if cycle not in deadlines:
            report.fail(f"seg {segment}: decode_deadline of buffer {values[0]} at {cycle} is at "
                        "no frame's R - 200")
    if lift >= FULL_LIFT:
        for cycle, _ in events["stopped"]:
            report.fail(f"seg {segment}: frame stopped event at {cycle}")

    # SCHEDULE MODEL ON THE SAME TRAFFIC
    table = schedule.CodeTable(path=os.path.join(ROOT, "model", "code_table.txt"))
    decoded = [f for f in frames if f.get("model")]
    decoded.sort(key=lambda f: f["stamp"])
    jobs = []
    for index, frame in enumerate(decoded):
        want = frame["model"]
        iterations = want["iterations"]
        converge = iterations if iterations < schedule.ITERATIONS else None
        entry = schedule.ENTRY_DELAY
        if frame["start"] is not None:
            entry = max(entry, frame["start"] - frame["stamp"])
        jobs.append(schedule.Frame(index, frame["rate"], frame["stamp"], converge, entry))
    sim = schedule.Scheduler(table, jobs).run()
    compared = []
    for frame, job in zip(decoded, jobs):
        if frame["done"] is None:
            continue
        rtl = frame["deadline"] - frame["done"]
        if job.converge is None:
            model = job.slack()
            if model is None:
                report.fail(f"seg {segment}: the schedule model cannot finish the frame with "
                            f"stamp {frame['stamp']} in eight iterations")
                continue
            compared.append((rtl, model, frame["stamp"], frame["rate"]))
            if rtl < model:
                report.fail(f"seg {segment}: frame with stamp {frame['stamp']} (rate "
                            f"{frame['rate']}) done {rtl} cycles before its deadline, the schedule "
                            f"model leaves {model}")
    if sim.hazards:
        report.fail(f"seg {segment}: the schedule model reports {len(sim.hazards)} early reads")

    # FRAMES IN DECODE
    windows = []
    for frame in frames:
        windows += [(frame["close"] + 1, 1), (frame["deadline"], -1)]
    level = peak = 0
    for _, step in sorted(windows):
        level += step
        peak = max(peak, level)
    active = max((values[0] for _, values in events["active"]), default=0)

    def active_at(cycle):
        level = 0
        for when, values in events["active"]:
            if when <= cycle:
                level = values[0]
        return level

    base = run["segments"][segment]
    # Frames in DECODE from the slipped frame's start until its header is due
    slips = [max(active_at(cycle) for cycle in range(p["start"] - base, p["start"] - base + 32))
             for p in run["peer"] if p["mode"] == "slip"]
    if slips:
        summary["active_at_slip"] = min(summary.get("active_at_slip", 1 << 30), min(slips))

    summary["slack_frames"] = summary.get("slack_frames", 0) + len(compared)
    if compared:
        rtl_min = min(compared)
        model_min = min(compared, key=lambda c: c[1])
        margin_min = min(compared, key=lambda c: c[0] - c[1])
        summary["rtl_slack_min"] = min(summary.get("rtl_slack_min", rtl_min[0]), rtl_min[0])
        summary["model_slack_min"] = min(summary.get("model_slack_min", model_min[1]),
                                         model_min[1])
        summary["slack_margin_min"] = min(summary.get("slack_margin_min", 1 << 30),
                                          margin_min[0] - margin_min[1])
        by_rate = summary.setdefault("slack_by_rate", {})
        for rtl, model, _, rate in compared:
            low = by_rate.get(str(rate), [rtl, model])
            by_rate[str(rate)] = [min(low[0], rtl), min(low[1], model)]
    summary["decode_active_peak"] = max(summary.get("decode_active_peak", 0), active)
    summary["decode_windows_peak"] = max(summary.get("decode_windows_peak", 0), peak)
    summary["model_in_decode_peak"] = max(summary.get("model_in_decode_peak", 0),
                                          sim.peak_in_decode())
    entries = [f["start"] - f["stamp"] for f in frames if f["start"] is not None]
    if entries:
        summary["decode_entry_max"] = max(summary.get("decode_entry_max", 0), max(entries))
    summary["frames_stopped_seen"] = summary.get("frames_stopped_seen", 0) + sum(
        1 for f in frames if f["stopped"])


# COUNTERS
COUNTERS = {
    0x100: "frames_received", 0x104: "frames_delivered", 0x108: "frames_uncorrectable",
    0x10C: "fill_frames_in", 0x110: "frames_sent", 0x114: "fill_frames_sent",
    0x118: "corrected_bits", 0x11C: "checked_bits", 0x120: "iterations",
    0x124: "control_words_failed", 0x128: "headers_missed", 0x12C: "locks_lost",
    0x130: "frames_dropped", 0x134: "frames_stopped", 0x138: "framing_errors",
}
# Cycles between an event seen in the traces and its count in the block.
COUNTER_SLACK = 400


def counter_events(run, segment, transactions, predicted, line_frames, info_out):
    """(cycle, amount) of every counted event, by counter name."""
    lift = run["lift"]
    events = {name: [] for name in COUNTERS.values()}
    for item in transactions.transactions:
        if item["kind"] == "close" and not item.get("dropped"):
            events["frames_received"].append((item["cycle"], 1))
            if item["fill"]:
                events["fill_frames_in"].append((item["cycle"], 1))
    for item in transactions.events:
        name = {"cw_failed": "control_words_failed", "header_missed": "headers_missed",
                "lock_lost": "locks_lost", "frame_dropped": "frames_dropped"}.get(item["kind"])
        if name:
            events[name].append((item["cycle"], 1))
    for frame in predicted:
        events["checked_bits"].append((frame["release"], (28 + frame["rate"]) * lift))
        stopped, may_stop = frame.get("stopped"), frame.get("may_stop")
        if stopped:
            events["corrected_bits"].append((frame["release"], *stopped["corrected"]))
            events["iterations"].append((frame["release"], stopped["iterations"]))
            events["frames_stopped"].append((frame["release"] - STOP_LEAD, 1))
        elif may_stop:
            least, most = may_stop["corrected"]
            events["corrected_bits"].append((frame["release"], min(least, frame["corrected"]),
                                             max(most, frame["corrected"])))
            events["iterations"].append((frame["release"], may_stop["iterations"][0],
                                         frame["iterations"]))
            events["frames_stopped"].append((frame["release"] - STOP_LEAD, 0, 1))
        else:
            events["corrected_bits"].append((frame["release"], frame["corrected"]))
            events["iterations"].append((frame["release"], frame["iterations"]))
    for frame in info_out:
        events["frames_delivered"].append((frame["last"], 1))
        if frame["user"] >> 8 & 1:
            events["frames_uncorrectable"].append((frame["last"], 1))
    for frame in line_frames:
        events["fill_frames_sent" if frame["fill"] else "frames_sent"].append((frame["start"], 1))
    _, _, errors = framing(run["sinfo"][segment], lift)
    events["framing_errors"] = [(cycle, 1) for cycle in errors]
    return events


def check_counters(run, segment, events, report, summary):
    """Every counter read against its events, each event (cycle, amount) or (cycle, least, most)."""
    snapshot = None
    clear = None
    since_clear = None
    checked = 0
    for row in run["csr"].get(segment, []):
        kind, start, end, address = row[3], int(row[1]), int(row[2]), int(row[4], 16) & ~3
        if kind == "W" and address == 0x050 and int(row[7]) == 0:
            data = int(row[5], 16) if int(row[6], 16) & 1 else 0
            if data & 1:
                snapshot = (start, end)
                since_clear = clear
            if data & 2:
                clear = (start, end)
            continue
        if kind != "R" or address not in COUNTERS:
            continue
        value = int(row[5], 16)
        name = COUNTERS[address]
        if snapshot is None:
            if value != 0:
                report.fail(f"seg {segment}: {name} reads {value} before any snapshot")
            continue
        since = since_clear[1] if since_clear else -COUNTER_SLACK
        low = sum(item[1] for item in events[name]
                  if since + COUNTER_SLACK < item[0] < snapshot[0] - COUNTER_SLACK)
        high = sum(item[-1] for item in events[name]
                   if (since_clear[0] if since_clear else -COUNTER_SLACK) - COUNTER_SLACK <= item[0]
                   <= snapshot[1] + COUNTER_SLACK)
        checked += 1
        if not low <= value <= high:
            report.fail(f"seg {segment}: {name} snapshot at {snapshot[0]} reads {value}, "
                        f"expected {low}" + (f" to {high}" if high != low else ""))
    summary["counters_checked"] = summary.get("counters_checked", 0) + checked


# STATUS AND INTERRUPT
# A frame's TX_RATE, TX_NEXT and TX_PENDING show from this many cycles before its first beat.
TX_STATUS_LEAD = 3
IRQ_SLACK = 300
EVENT_BITS = {"lock_lost": 0, "frame_dropped": 1, "uncorrectable": 2, "framing_error": 3,
              "frame_stopped": 4, "rx_rate_change": 5}


def edge_reads(edges, cycles):
    """Reads accepted in the cycle before an edge and in the edge's own cycle."""
    taken = set(cycles)
    return sum(1 for e in edges if e - 1 in taken), sum(1 for e in edges if e in taken)


def check_status(run, segment, transactions, line_frames, report, summary):
    """Every STATUS read against the state of its handshake cycle."""
    model_events = transactions.events
    request = tx_policy.Timeline(RATE_RESET)
    for cycle, value in tx_policy.accepted_requests(model_events):
        request.add(cycle, cycle + 32, value)
    lock = tx_policy.lock_timeline(model_events)
    rx_rate = tx_policy.Timeline(RATE_RESET)
    for event in model_events:
        if event["kind"] == "rx_rate_change":
            rx_rate.add(event["cycle"] - frame_period(8), event["cycle"] + 200, event["value"])
    tx = tx_policy.Timeline((RATE_RESET, RATE_RESET, 0))
    tx_edges = []
    shown = (RATE_RESET, RATE_RESET, 0)
    for frame in line_frames:
        value = (frame["rate"], frame["next"], int(frame["next"] != frame["rate"]))
        tx.add(frame["start"] - TX_STATUS_LEAD, frame["start"] - TX_STATUS_LEAD, value)
        if value != shown:
            tx_edges.append(frame["start"] - TX_STATUS_LEAD)
            shown = value
    # The frame after the last whole one in the trace is decided but not seen
    tx_known = (line_frames[-1]["start"] + frame_period(line_frames[-1]["rate"]) - TX_STATUS_LEAD
                if line_frames else 0)
    lock_edges = [e["shown"] for e in model_events
                  if e["kind"] in ("locked", "lock_lost") and e["shown"] is not None]

    rows = [row for row in run["csr"].get(segment, []) if row[3] == "R"]
    cycles = tx_policy.handshakes(run["dir"], segment)
    if rows and (cycles is None or len(cycles[1]) != len(rows)):
        report.fail(f"seg {segment}: the AXI trace lacks the handshakes of the reads, so STATUS "
                    "cannot be checked")
        return
    read_cycles = cycles[1] if rows else []
    checked = 0
    status_cycles = []
    for row, t in zip(rows, read_cycles):
        if int(row[4], 16) & ~3 != 0x010 or int(row[7]) != 0:
            continue
        value = int(row[5], 16)
        status_cycles.append(t)
        fields = {"LOCKED": value & 1, "TX_PENDING": value >> 1 & 1, "RX_RATE": value >> 4 & 15,
                  "TX_RATE": value >> 8 & 15, "TX_NEXT": value >> 12 & 15,
                  "PEER_REQUEST": value >> 16 & 15, "OUR_REQUEST": value >> 20 & 15}
        allowed = {"LOCKED": {int(v) for v in lock.possible(t, t)},
                   "RX_RATE": rx_rate.possible(t, t),
                   "PEER_REQUEST": request.possible(t, t)}
        if t < tx_known:
            tx_values = tx.possible(t, t)
            allowed["TX_RATE"] = {v[0] for v in tx_values}
            allowed["TX_NEXT"] = {v[1] for v in tx_values}
            allowed["TX_PENDING"] = {v[2] for v in tx_values}
        allowed["OUR_REQUEST"] = {REQUEST_UNLOCKED} if allowed["LOCKED"] == {0} else set(range(9))
        wrong = [f"{k} {fields[k]} not in {sorted(v)}" for k, v in allowed.items()
                 if fields[k] not in v]
        checked += 1
        if wrong:
            report.fail(f"seg {segment}: STATUS {value:08x} read at {t}: " + ", ".join(wrong))
    summary["status_checked"] = summary.get("status_checked", 0) + checked

    # Reads next to an edge, which a one-cycle error would turn
    for name, edges in (("lock", lock_edges), ("tx", tx_edges)):
        before, at = edge_reads(edges, status_cycles)
        summary[f"{name}_reads_before"] = summary.get(f"{name}_reads_before", 0) + before
        summary[f"{name}_reads_at"] = summary.get(f"{name}_reads_at", 0) + at


def check_irq(run, segment, transactions, events, report, summary):
    rows = read_rows(os.path.join(run["dir"], "irq.trc"))
    level = [(int(r[1]), int(r[2])) for r in rows if int(r[0]) == segment]
    if not level:
        return
    enable_start = enable_end = None
    mask = 0
    for row in run["csr"].get(segment, []):
        if row[3] == "W" and int(row[4], 16) & ~3 == 0x048:
            report.note(f"seg {segment}: IRQ_STATUS cleared, irq level not checked")
            return
        if row[3] == "W" and int(row[4], 16) & ~3 == 0x04C and int(row[7]) == 0:
            if enable_start is not None:
                report.note(f"seg {segment}: IRQ_ENABLE written twice, irq level not checked")
                return
            enable_start, enable_end, mask = int(row[1]), int(row[2]), int(row[5], 16) & 0x3F
    if enable_start is None or mask == 0:
        if any(v for _, v in level):
            report.fail(f"seg {segment}: irq high with no event enabled")
        return
    if mask & (1 << EVENT_BITS["frame_stopped"] | 1 << EVENT_BITS["frame_dropped"]):
        report.note(f"seg {segment}: FRAME_STOPPED or FRAME_DROPPED enabled, irq level not checked")
        return
    times = []
    if mask >> EVENT_BITS["lock_lost"] & 1:
        times += [t for t, _ in events["locks_lost"]]
    if mask >> EVENT_BITS["uncorrectable"] & 1:
        times += [t for t, _ in events["frames_uncorrectable"]]
    if mask >> EVENT_BITS["framing_error"] & 1:
        times += [t for t, _ in events["framing_errors"]]
    if mask >> EVENT_BITS["rx_rate_change"] & 1:
        times += [e["cycle"] for e in transactions.events if e["kind"] == "rx_rate_change"]
    first = min(times) if times else None

    def irq_at(cycle):
        value = 0
        for t, v in level:
            if t <= cycle:
                value = v
        return value

    sure_low = max(first - IRQ_SLACK, enable_start) if first is not None else None
    sure_high = max(first + IRQ_SLACK, enable_end + 4) if first is not None else None
    for t, v in level:
        if v and (sure_low is None or t < sure_low):
            report.fail(f"seg {segment}: irq rises at {t} before any enabled event")
            break
    _, last_global = segment_span(run, segment)
    if sure_high is not None and sure_high <= last_global - run["segments"][segment]:
        later = [t for t, v in level if t >= sure_high and not v]
        if not irq_at(sure_high) or later:
            report.fail(f"seg {segment}: irq not held high after the event at {first}")
    summary["irq_checked"] = summary.get("irq_checked", 0) + 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir")
    args = parser.parse_args()
    report = Report()
    summary = {}
    try:
        from nyk import receiver  # noqa: F401
    except ImportError as error:
        print(f"FAIL: reference model not importable ({error})")
        return 1

    run = load_run(args.run_dir)
    undecided = []
    if run["case"].get("drops"):
        import drop_model
        from nyk import receiver
        drop_model.install(receiver, undecided)
    shifts = code_table.read_shifts(os.path.join(ROOT, "model", "code_table.txt"))
    expect = dict(run["case"].get("expect", {}))
    expect.setdefault("min_delivered", 1)
    for segment in sorted(run["segments"]):
        predicted, info_out, transactions = check_receive(run, segment, report, summary)
        line_frames = check_transmit(run, segment, report, summary, shifts,
                                     transactions.events) or []
        check_sent_data(run, segment, predicted, line_frames, report, summary)
        if run["case"].get("info_input"):
            input_check.check_info_input(run, segment, line_frames, report, summary)
        events = counter_events(run, segment, transactions, predicted, line_frames, info_out)
        if "firmware" in run["case"]:
            check_firmware.add_cut_frame(run, segment, line_frames, events)
        check_counters(run, segment, events, report, summary)
        check_status(run, segment, transactions, line_frames, report, summary)
        check_irq(run, segment, transactions, events, report, summary)
        check_latency(run, segment, predicted, info_out, report, summary)
        if run["case"].get("schedule_slack"):
            check_decode_slack(run, segment, predicted, transactions, report, summary)
        est_check.check_estimator(run, segment, segment_span(run, segment)[0], transactions,
                                  line_frames, report, summary)
        loop_check.check_follow(run, segment, line_frames, info_out, transactions, report,
                                  summary)
        loop_check.check_fill_payload(run, segment, line_frames, report, summary)
        if "firmware" in run["case"]:
            check_firmware.check_segment(run, segment, transactions, predicted, line_frames,
                                         info_out, events, report, summary)

    for start in sorted(set(undecided)):
        report.fail(f"a buffer is freed within reach of the frame start at {start}, so the "
                    "scenario cannot say whether that frame is dropped")

    # COVER POINTS
    summary["slverr"] = sum(1 for rows in run["csr"].values() for r in rows if int(r[7]) == 2)
    summary["first_cycle_ports"] = min((sum(f) for f in run["first_cycle"]), default=0)
    summary["eight_iterations"] = summary.get("iterations", []).count(8)

    # SCENARIO EXPECTATIONS
    for key, wanted in sorted(expect.items()):
        if key.startswith("min_"):
            if summary.get(key[4:], 0) < wanted:
                report.fail(f"{key[4:]} is {summary.get(key[4:], 0)}, the scenario needs at "
                            f"least {wanted}")
        elif key.startswith("max_"):
            if summary.get(key[4:], 0) > wanted:
                report.fail(f"{key[4:]} is {summary.get(key[4:], 0)}, the scenario allows at "
                            f"most {wanted}")
        elif key in ("rates_rx", "rates_tx", "reset_phases", "rates_rx_shaped", "rates_tx_shaped"):
            if not set(wanted) <= set(summary.get(key, [])):
                report.fail(f"{key} {summary.get(key)} lacks {wanted}")
        elif key == "rates_tx_by_segment":
            for segment, rates in sorted(wanted.items()):
                seen = summary.get(key, {}).get(segment, [])
                if not set(rates) <= set(seen):
                    report.fail(f"segment {segment} sent rates {seen}, the scenario needs {rates}")
        else:
            report.fail(f"unknown expectation {key}")

    iterations = summary.pop("iterations", [])
    if iterations:
        summary["iterations_histogram"] = {i: iterations.count(i) for i in sorted(set(iterations))}
    print("summary: " + json.dumps(summary, sort_keys=True))
    for note in report.notes:
        print("note: " + note)
    for failure in report.failures:
        print("FAIL: " + failure)
    with open(os.path.join(args.run_dir, "check.json"), "w") as handle:
        json.dump({"summary": summary, "failures": report.failures}, handle, indent=1)
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
