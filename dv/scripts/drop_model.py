"""Frames dropped for want of a free buffer, for traffic that breaks the input spacing rule.

The receive model takes a buffer for every frame. Here a frame is dropped
when the four buffers are all held at its start: a closed frame holds its
buffer until its release time R, an aborted one until its decision. The
block takes the buffer some cycles after the header's first beat, so a
buffer freed within that reach of a start makes the outcome undecidable, and
the scenario must avoid it.
"""
BUFFERS = 4
# Cycles from the header's first beat to the block's own frame start, at most.
START_REACH = 64


def latency(e):
    return 2 * (456 + 16 * e) + 128


def mark_drops(result):
    """Turn frames without a buffer into drop events. Returns the undecidable starts."""
    held = []
    undecided = []
    for frame in sorted(result.frames, key=lambda f: f.start_cycle):
        start = frame.start_cycle
        held = [free for free in held if free > start]
        if any(start <= free <= start + START_REACH for free in held):
            undecided.append(start)
        if len(held) >= BUFFERS:
            if frame.outcome == "closed":
                result.transactions = [t for t in result.transactions
                                       if not (t.get("frame") == frame.index)]
            frame.outcome = "dropped"
            result.events.append({"kind": "frame_dropped", "cycle": start,
                                  "position": frame.start})
            continue
        if frame.outcome == "closed":
            held.append(frame.stamp + latency(frame.rate))
        elif frame.decided_cycle >= 0:
            held.append(frame.decided_cycle + 1)
        else:
            held.append(1 << 60)
    result.events.sort(key=lambda e: e["cycle"])
    return undecided


def install(receiver, notes):
    """Wrap the model's frame list so that every later use sees the drops."""
    original = receiver.frames

    def frames(llr_trace, lift, hunt_threshold=6):
        result = original(llr_trace, lift, hunt_threshold)
        notes.extend(mark_drops(result))
        return result

    receiver.frames = frames
