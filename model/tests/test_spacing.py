import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from nyk import receiver  # noqa: E402
from test_receiver import LIFT, TABLE, Line, equal  # noqa: E402

# Idle cycles between frames, enough for legal spacing at every rate
GAP = 500


def spaced_trace(line, gaps, first=3):
    """Beats of a line with GAP idle cycles before each frame, or gaps[k] before frame k."""
    beats = line.llr.size // 16
    lanes = line.llr[:beats * 16].reshape(beats, 16)
    starts = {start // 16: k for k, start in enumerate(line.starts)}
    trace = []
    cycle = first
    for beat in range(beats):
        if beat in starts and starts[beat] > 0:
            cycle += gaps.get(starts[beat], GAP)
        trace.append((cycle, lanes[beat].tolist()))
        cycle += 1
    return trace


def frame_at(line, result, k):
    found = [f for f in result.frames if f.start == line.starts[k]
             and f.outcome in ("closed", "spaced")]
    equal(len(found), 1)
    return found[0]


def release(frame):
    return frame.stamp + receiver.latency(frame.rate)


def drops(result):
    return [e for e in result.events if e["kind"] == "frame_dropped"]


# CLOSES ONE FRAME APART
def test_two_closes_one_frame_apart():
    line = Line(TABLE, [0] * 9, offset=16, seed=21)
    trace = spaced_trace(line, {5: 0})
    result = receiver.frames(trace, LIFT)
    kept, late = frame_at(line, result, 4), frame_at(line, result, 5)
    equal(late.stamp - kept.stamp, receiver.frame_beats(0, LIFT))
    equal(release(late) - release(kept), 64)
    equal(kept.outcome, "closed")
    equal(late.outcome, "spaced")
    equal(frame_at(line, result, 6).outcome, "closed")
    equal(result.counts["frames_received"], 6)
    equal(result.counts["fill_frames_in"], 0)
    equal(result.counts["frames_dropped"], 1)
    equal([(e["stamp"], e["cycle"]) for e in drops(result)], [(late.stamp, late.decided_cycle)])
    closes = [t for t in result.transactions if t["kind"] == "close"]
    equal([t["frame"] for t in closes if t.get("dropped")], [late.index])
    equal(result.undecided, [])

    predicted = receiver.predict(trace, LIFT)
    equal([p["stamp"] for p in predicted], [f.stamp for f in result.closed()])
    assert late.stamp not in [p["stamp"] for p in predicted]
    assert kept.stamp in [p["stamp"] for p in predicted]

    # Sync still closes the frame, only the buffers drop it
    whole = receiver.frames(trace, LIFT, guard=False)
    equal(len(whole.closed()), 7)
    equal(whole.counts["frames_dropped"], 0)


def test_legal_spacing_keeps_every_frame():
    line = Line(TABLE, [0] * 9, offset=16, seed=22)
    result = receiver.frames(spaced_trace(line, {}), LIFT)
    equal(len(result.closed()), 7)
    equal(result.spaced(), [])
    equal(drops(result), [])


def test_spacing_limit_is_200():
    # A gap of 135 puts the releases 199 apart, one more makes them 200
    for gap, outcome in ((135, "spaced"), (136, "closed")):
        line = Line(TABLE, [0] * 9, offset=16, seed=23)
        result = receiver.frames(spaced_trace(line, {5: gap}), LIFT)
        kept, late = frame_at(line, result, 4), frame_at(line, result, 5)
        equal(release(late) - release(kept), 64 + gap)
        equal(late.outcome, outcome)


# CLOSE AFTER THE HELD FRAME LEAVES
def test_close_after_release_keeps_frame():
    line = Line(TABLE, [0] * 9, offset=16, seed=24)
    result = receiver.frames(spaced_trace(line, {5: 0, 6: 1200}), LIFT)
    kept, late = frame_at(line, result, 4), frame_at(line, result, 5)
    equal(release(late) - release(kept), 64)
    assert late.decided_cycle > release(kept)
    equal(late.outcome, "closed")
    equal(drops(result), [])
    equal(result.counts["frames_received"], 7)


def test_dropped_frame_is_no_reference():
    # Frame 6 comes 64 after the dropped frame 5 and 128 after the kept frame 4
    line = Line(TABLE, [0] * 9, offset=16, seed=25)
    result = receiver.frames(spaced_trace(line, {5: 0, 6: 0}), LIFT)
    equal([frame_at(line, result, k).outcome for k in (4, 5, 6, 7)],
          ["closed", "spaced", "spaced", "closed"])
    equal(result.counts["frames_dropped"], 2)


def test_drop_then_normal_frame():
    line = Line(TABLE, [0] * 9, offset=16, seed=26)
    result = receiver.frames(spaced_trace(line, {5: 0, 6: 136}), LIFT)
    equal([frame_at(line, result, k).outcome for k in (4, 5, 6)],
          ["closed", "spaced", "closed"])
    equal(release(frame_at(line, result, 6)) - release(frame_at(line, result, 4)), 264)


# NEGATIVE DIFFERENCE
def test_release_before_the_held_one():
    # Rate 8 then rate 0 right behind it: L(0) is 256 below L(8)
    rates = [8] * 5 + [0] * 4
    line = Line(TABLE, rates, offset=16, seed=27)
    result = receiver.frames(spaced_trace(line, {5: 0}), LIFT)
    kept, late = frame_at(line, result, 4), frame_at(line, result, 5)
    equal((kept.rate, late.rate), (8, 0))
    equal(release(late) - release(kept), 64 - 256)
    equal(late.outcome, "spaced")
    equal(result.counts["frames_dropped"], 1)


def test_releases_across_timer_wrap():
    # The buffers compare times modulo 2^16, the model compares whole cycles
    line = Line(TABLE, [0] * 9, offset=16, seed=28)
    plain = receiver.frames(spaced_trace(line, {5: 0}), LIFT)
    shift = (1 << 16) - 30 - release(frame_at(line, plain, 4))
    result = receiver.frames(spaced_trace(line, {5: 0}, first=3 + shift), LIFT)
    kept, late = frame_at(line, result, 4), frame_at(line, result, 5)
    assert release(kept) < 1 << 16 <= release(late)
    equal(late.outcome, "spaced")


# FILL FRAMES
def test_fill_frame_dropped():
    fills = [k == 5 for k in range(9)]
    line = Line(TABLE, [0] * 9, fills=fills, offset=16, seed=29)
    trace = spaced_trace(line, {5: 0})
    result = receiver.frames(trace, LIFT)
    late = frame_at(line, result, 5)
    assert late.fill
    equal(late.outcome, "spaced")
    equal(result.counts["fill_frames_in"], 0)
    equal(result.counts["frames_received"], 6)
    equal(result.counts["frames_dropped"], 1)
    equal(receiver.frames(trace, LIFT, guard=False).counts["fill_frames_in"], 1)


def test_fill_frame_is_a_reference():
    fills = [k == 4 for k in range(9)]
    line = Line(TABLE, [0] * 9, fills=fills, offset=16, seed=30)
    result = receiver.frames(spaced_trace(line, {5: 0}), LIFT)
    equal(frame_at(line, result, 4).outcome, "closed")
    equal(frame_at(line, result, 5).outcome, "spaced")
    equal(result.counts["fill_frames_in"], 1)
    predicted = receiver.predict(spaced_trace(line, {5: 0}), LIFT)
    equal(sum(1 for p in predicted if p["delivered"]), 5)


# UNDECIDABLE CLOSE
def test_close_near_release_is_undecided():
    guard = receiver.ReleaseGuard()
    first = receiver.Frame(index=0, start=0, start_cycle=0, rate=0, stamp=1000,
                           decided_cycle=1400, latest_cycle=1410)
    second = receiver.Frame(index=1, start=1, start_cycle=1, rate=0, stamp=1100,
                            decided_cycle=2030, latest_cycle=2030)
    assert guard.keeps(first)
    assert guard.keeps(second)
    equal(guard.undecided, [1100])
    third = receiver.Frame(index=2, start=2, start_cycle=2, rate=0, stamp=1150,
                           decided_cycle=2070, latest_cycle=2075)
    assert not guard.keeps(third)
