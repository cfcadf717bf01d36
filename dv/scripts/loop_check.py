"""The peer in follow mode, its accepted requests and rate policy, and our delivery."""
import os

REQUEST_RESET = 8
REQUEST_REPEATS = 3
HEADER_BEATS = 8


def latency(e):
    return 2 * (456 + 16 * e) + 128


def model_accepts(line_frames):
    """Requests the far end takes from our headers, with the cycle of the completing beat."""
    accepted = REQUEST_RESET
    candidate, repeats = None, 0
    out = []
    for frame in line_frames:
        request = frame["request"]
        repeats = repeats + 1 if request == candidate else 1
        candidate = request
        if repeats >= REQUEST_REPEATS and request != accepted:
            accepted = request
            out.append((frame["start"] + HEADER_BEATS - 1, request))
    return out


def peer_policy(targets, start_rate):
    """CURRENT, NEXT and COUNTDOWN of consecutive peer frames for the given targets."""
    current = next_rate = start_rate
    countdown = 0
    pending = False
    out = []
    for target in targets:
        if pending:
            if countdown == 0:
                current = next_rate
                pending = False
            else:
                countdown -= 1
        if not pending and target != current:
            next_rate, countdown, pending = target, 3, True
        if not pending:
            next_rate, countdown = current, 0
        out.append((current, next_rate, countdown))
    return out


def read_follow(run_dir):
    path = os.path.join(run_dir, "follow.trc")
    accepts, decisions = [], []
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "A":
                accepts.append((int(fields[1]), int(fields[2]), int(fields[3])))
            elif fields and fields[0] == "D":
                decisions.append((int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4])))
    return accepts, decisions


def cut_header(run, segment, line_frames):
    """Our header that a reset cut off behind its eighth beat, which the far end still reads."""
    from check_top import ALIGN_WORD, ALIGN_MASK
    from nyk import header
    if segment + 1 not in run["segments"]:
        return None
    after = line_frames[-1]["end"] if line_frames else -1
    rows = [r for r in run["mcode"].get(segment, []) if int(r[1]) > after]
    if len(rows) < HEADER_BEATS:
        return None
    beats = [int(r[2], 16) for r in rows[:HEADER_BEATS]]
    align = sum(word << (16 * k) for k, word in enumerate(beats[:4]))
    first = beats[4] | beats[5] << 16
    second = beats[6] | beats[7] << 16
    if align not in (ALIGN_WORD, ALIGN_WORD ^ ALIGN_MASK) or first != second:
        return None
    control = header.parse_control_word(first)
    if control is None:
        return None
    return {"start": int(rows[0][1]), "request": control["request"]}


def check_follow(run, segment, line_frames, info_out, transactions, report, summary):
    """Delivery of the far end's frames in one segment. The rest waits for the last segment."""
    from check_top import segment_span
    case = run["case"]
    if not case.get("peer", {}).get("follow"):
        return
    headers = run.setdefault("follow_headers", {})
    base, last_global = segment_span(run, segment)
    headers[segment] = [(base + f["start"], f["request"]) for f in line_frames]
    cut = cut_header(run, segment, line_frames)
    if cut is not None:
        headers[segment].append((base + cut["start"], cut["request"]))

    # EVERY PEER DATA FRAME AFTER LOCK DELIVERED ON TIME AT ITS RATE
    locked = [e["cycle"] for e in transactions.events if e["kind"] == "locked"]
    lost_lock = any(e["kind"] == "lock_lost" for e in transactions.events)
    if not locked:
        report.fail(f"follow mode: seg {segment}: the receiver never locked")
    else:
        if lost_lock:
            report.fail(f"follow mode: seg {segment}: the receiver lost lock")
        end = last_global - base
        by_last = {f["last"]: f for f in info_out}
        due = lost = 0
        changes_followed = set(summary.get("peer_rates_delivered", []))
        peer_frames = sorted(run["peer"], key=lambda p: p["index"])
        # A frame is only closed by the header after it, so a frame is due
        # only when the next one has been sent in full within the segment.
        for frame, following in zip(peer_frames, peer_frames[1:]):
            stamp = frame["end"] - base
            if frame["fill"] or frame["start"] - base <= locked[0]:
                continue
            release = stamp + latency(frame["rate"])
            if release >= end or following["end"] > last_global:
                continue
            due += 1
            got = by_last.get(release)
            if got is None or got["user"] & 15 != frame["rate"]:
                lost += 1
                if lost <= 5:
                    report.fail(f"follow mode: seg {segment}: peer frame {frame['index']} (rate "
                                f"{frame['rate']}, last beat {stamp}) not delivered at {release}")
            else:
                changes_followed.add(frame["rate"])
        summary["peer_frames_due"] = summary.get("peer_frames_due", 0) + due
        summary["peer_frames_lost"] = summary.get("peer_frames_lost", 0) + lost
        summary["peer_rates_delivered"] = sorted(changes_followed)

    if segment == max(run["segments"]):
        check_follow_run(run, report, summary)


def check_follow_run(run, report, summary):
    """The far end's accepted requests, targets and rate policy over the whole run.

    The far end is not reset with the block, so its receiver runs on across
    our resets, and every cycle here is global.
    """
    case = run["case"]
    traces = read_follow(run["dir"])
    if traces is None:
        report.fail("follow mode: no follow.trc written")
        return
    accepts, decisions = traces
    bases = run["segments"]
    headers = [h for s in sorted(run.get("follow_headers", {})) for h in run["follow_headers"][s]]

    # REQUESTS THE PEER TAKES
    model = model_accepts([{"start": start, "request": request} for start, request in headers])
    last_header = headers[-1][0] + HEADER_BEATS - 1 if headers else -1
    seen = [(bases[s] + cycle, value) for s, cycle, value in accepts
            if bases[s] + cycle <= last_header]
    if seen != model:
        report.fail(f"follow mode: peer took requests {seen[:8]}, model {model[:8]}")
    summary["peer_accepts"] = len(model)

    # TARGET AT EACH DECISION
    wrong = 0
    for s, index, cycle, target in decisions:
        cycle += bases[s]
        want = REQUEST_RESET
        for accepted_cycle, value in model:
            if accepted_cycle < cycle:
                want = value
        if cycle <= last_header and target != want:
            wrong += 1
            if wrong <= 5:
                report.fail(f"follow mode: peer frame {index} decided at {cycle} with target "
                            f"{target}, model {want}")

    # PEER RATE POLICY
    targets = [target for _, _, _, target in sorted(decisions, key=lambda d: d[1])]
    policy = peer_policy(targets, case.get("peer", {}).get("start_rate", 8))
    peer_frames = sorted(run["peer"], key=lambda p: p["index"])
    if len(peer_frames) != len(policy):
        report.fail(f"follow mode: {len(peer_frames)} peer frames for {len(policy)} decisions")
    for frame, want in zip(peer_frames, policy):
        have = (frame["rate"], frame["next"], frame["countdown"])
        if have != want:
            report.fail(f"follow mode: peer frame {frame['index']} sent CURRENT/NEXT/COUNTDOWN "
                        f"{have}, model {want}")
            break
    summary["peer_rate_changes"] = sum(1 for a, b in zip(peer_frames, peer_frames[1:])
                                       if a["rate"] != b["rate"])
    summary["peer_rates"] = sorted({p["rate"] for p in peer_frames})


# FILL SEQUENCE
def fill_words(state, lift):
    """The next 24Z fill bits as 64-bit words, and the state after them."""
    words = []
    for _ in range(24 * lift // 64):
        word = 0
        for n in range(64):
            q = (state >> 22 ^ state >> 17) & 1
            state = (state << 1 | q) & 0x7FFFFF
            word |= q << n
        words.append(word)
    return words, state


def check_fill_payload(run, segment, line_frames, report, summary):
    """Every fill frame on m_code carries the next bits of the fill sequence."""
    if not run["case"].get("fill_sequence"):
        return
    state = 0x7FFFFF
    checked = wrong = 0
    for frame in line_frames:
        if not frame["fill"]:
            continue
        want, state = fill_words(state, run["lift"])
        checked += 1
        if frame["words"] != want:
            wrong += 1
            if wrong <= 3:
                report.fail(f"seg {segment}: fill frame at {frame['start']} carries "
                            f"{frame['words'][0]:016x} first, the fill sequence gives "
                            f"{want[0]:016x}")
    if not checked:
        report.fail(f"seg {segment}: no fill frame to check against the fill sequence")
    summary["fill_frames_checked"] = summary.get("fill_frames_checked", 0) + checked
    summary["fill_frames_wrong"] = summary.get("fill_frames_wrong", 0) + wrong
