"""Information input of the transmit side: s_info_tready against the store and the send time."""
import os

# An information frame complete in cycle t is sent in the first frame starting at t + 200 or later.
SEND_LEAD = 200
# s_info_tready can rise this many cycles after the slot is freed.
RISE_DELAY = 2


def ready_levels(run, segment):
    """(cycle, level) of every change of s_info_tready, or None without the trace."""
    path = os.path.join(run["dir"], "ready.trc")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        rows = [line.split() for line in handle if line.strip()]
    return [(int(r[1]), int(r[2])) for r in rows if int(r[0]) == segment]


def expand(levels, last):
    out = [0] * (last + 1)
    for index, (cycle, value) in enumerate(levels):
        until = levels[index + 1][0] if index + 1 < len(levels) else last + 1
        for c in range(max(cycle, 0), min(until, last + 1)):
            out[c] = value
    return out


def check_info_input(run, segment, line_frames, report, summary):
    from check_top import framing, frame_period, segment_span

    lift = run["lift"]
    base, last_global = segment_span(run, segment)
    last = last_global - base
    levels = ready_levels(run, segment)
    if not levels:
        report.fail(f"seg {segment}: no s_info_tready trace, the input rules cannot be checked")
        return
    if levels[0][0] != 0:
        report.fail(f"seg {segment}: s_info_tready trace does not start at cycle 0")
        return
    ready = expand(levels, last)
    frames, _, _ = framing(run["sinfo"].get(segment, []), lift)
    data = [f for f in line_frames if not f["fill"]]

    # SEND TIME
    for k, (info, line) in enumerate(zip(frames, data)):
        due = info["complete"] + SEND_LEAD
        if line["start"] < due:
            report.fail(f"seg {segment}: information frame {k} complete at {info['complete']} "
                        f"sent in the frame at {line['start']}, before {due}")
        between = [f for f in line_frames if due <= f["start"] < line["start"] and f["fill"]]
        if between:
            report.fail(f"seg {segment}: information frame {k} complete at {info['complete']} "
                        f"waits behind the fill frame at {between[0]['start']}")
    leads = [line["start"] - info["complete"] for info, line in zip(frames, data)]

    # SLOTS
    # A slot is full from the cycle after the frame's last beat to the cycle
    # after the last cycle of the line frame that carries it. Below full size
    # the line frame is taken to end with its period F(e), which is the later
    # of the two readings of "the last cycle of its frame".
    held = [0] * (last + 3)
    freed_at = []
    for k, info in enumerate(frames):
        first = info["complete"] + 1
        if k < len(data):
            line = data[k]
            free = line["start"] + frame_period(line["rate"]) - 1
            freed_at.append((free, line["end"]))
            stop = free + RISE_DELAY - 1
        else:
            stop = last
        for c in range(max(first, 0), min(stop, last) + 1):
            held[c] += 1
    stalls = [c for c in range(last + 1) if held[c] < 2 and not ready[c]]
    if stalls:
        report.fail(f"seg {segment}: s_info_tready low in {len(stalls)} cycles with a free slot "
                    f"(first at {stalls[0]})")
    if run["case"]["info_input"] == "strict":
        open_full = [c for c in range(last + 1) if held[c] >= 2 and ready[c]]
        if open_full:
            report.fail(f"seg {segment}: s_info_tready high in {len(open_full)} cycles with both "
                        f"slots full (first at {open_full[0]})")

    # RISE AROUND A FREED SLOT
    rises = []
    for free, line_end in freed_at:
        if free - 16 < 0 or free + 64 > last or ready[free - 16]:
            continue
        after = [c for c in range(free - 16, free + 64) if ready[c]]
        if after:
            rises.append((after[0] - free, after[0] - line_end))
    summary["ready_cycles_checked"] = summary.get("ready_cycles_checked", 0) + last + 1
    summary["ready_full_cycles"] = summary.get("ready_full_cycles", 0) + sum(
        1 for c in range(last + 1) if held[c] >= 2)
    summary["ready_rises_after_free"] = summary.get("ready_rises_after_free", 0) + len(rises)
    if rises:
        summary["ready_rise_delay"] = sorted(set(summary.get("ready_rise_delay", [])) |
                                             {r[0] for r in rises})
        summary["ready_rise_after_last_beat"] = sorted(
            set(summary.get("ready_rise_after_last_beat", [])) | {r[1] for r in rises})
    if leads:
        summary["send_lead_min"] = min(summary.get("send_lead_min", 1 << 30), min(leads))
    summary["send_checked"] = summary.get("send_checked", 0) + len(leads)
