"""Frames dropped for want of a free buffer, for traffic that breaks the input spacing rule.

The receive model takes a buffer for every frame. Here a frame is dropped
when the four buffers are all held at its start: a closed frame holds its
buffer until its release time R, an aborted one until its decision, and one
that the release spacing rule drops until its close. The block takes the
buffer some cycles after the header's first beat, so a buffer freed within
that reach of a start makes the outcome undecidable, and the scenario must
avoid it.
"""
BUFFERS = 4
# Cycles from the header's first beat to the block's own frame start, at most.
START_REACH = 64


def latency(e):
    return 2 * (456 + 16 * e) + 128


def mark_drops(result, receiver):
    """Turn frames without a buffer into drop events. Returns the undecidable starts.

    The spacing rule runs in the same pass, because a frame that never got a
    buffer is not kept, and a frame that the rule drops frees its buffer early.
    """
    held = []   # (earliest, latest) cycle at which each held buffer is freed
    undecided = []
    guard = receiver.ReleaseGuard()
    for frame in sorted(result.frames, key=lambda f: f.start_cycle):
        start = frame.start_cycle
        held = [free for free in held if free[1] > start]
        if any(low <= start + START_REACH and high >= start for low, high in held):
            undecided.append(start)
        if len(held) >= BUFFERS:
            if frame.outcome == "closed":
                result.transactions = [t for t in result.transactions
                                       if not (t.get("frame") == frame.index)]
            frame.outcome = "dropped"
            result.events.append({"kind": "frame_dropped", "cycle": start,
                                  "position": frame.start})
            continue
        if frame.outcome == "closed" and not guard.keeps(frame):
            receiver.drop_spaced(result, frame)
            held.append((frame.decided_cycle + 1, frame.latest_cycle + receiver.CLOSE_REACH))
        elif frame.outcome == "closed":
            release = frame.stamp + latency(frame.rate)
            held.append((release, release))
        elif frame.decided_cycle >= 0:
            held.append((frame.decided_cycle + 1, frame.decided_cycle + 1))
        else:
            held.append((1 << 60, 1 << 60))
    result.events.sort(key=lambda e: e["cycle"])
    result.undecided = guard.undecided
    return undecided


def install(receiver, notes):
    """Wrap the model's frame list so that every later use sees the drops."""
    original = receiver.frames

    def frames(llr_trace, lift, hunt_threshold=6, guard=True, setting=None):
        result = original(llr_trace, lift, hunt_threshold, guard=False, setting=setting)
        if guard:
            notes.extend(mark_drops(result, receiver))
        return result

    receiver.frames = frames
