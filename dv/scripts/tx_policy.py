"""Transmit rate policy: countdown rules and target following of the line frames."""

RATE_RESET = 8
REQUEST_UNLOCKED = 8


class Timeline:
    """A value that changes at times known only within [earliest, latest]."""

    def __init__(self, initial):
        self.initial = initial
        self.changes = []  # (earliest, latest, value)

    def add(self, earliest, latest, value):
        self.changes.append((earliest, latest, value))
        self.changes.sort()

    def value(self, time, late):
        value = self.initial
        for earliest, latest, new in self.changes:
            if (latest if late else earliest) <= time:
                value = new
        return value

    def possible(self, first, last):
        """Every value that may be in force at some time in [first, last]."""
        times = {first, last}
        for earliest, latest, _ in self.changes:
            times.update(t for t in (earliest, latest) if first <= t <= last)
        return {self.value(t, late) for t in times for late in (False, True)}


def target_timeline(csr_rows, events):
    """Target rate from CONFIG writes (forced mode) and the peer's accepted requests."""
    config = Timeline((0, RATE_RESET))
    value = (0, RATE_RESET)
    for row in csr_rows:
        if row[3] != "W" or int(row[4], 16) & ~3 != 0x004 or int(row[7]) != 0:
            continue
        data, strobe = int(row[5], 16), int(row[6], 16)
        if strobe & 1:
            value = (data & 1, (data >> 4) & 0xF)
            config.add(int(row[1]), int(row[2]), value)
    request = Timeline(RATE_RESET)
    for event in events:
        if event["kind"] == "peer_request":
            request.add(event["cycle"], event["cycle"] + 32, event["value"])
    return config, request


def lock_timeline(events):
    lock = Timeline(False)
    for event in events:
        if event["kind"] == "locked":
            lock.add(event["cycle"], event["cycle"] + 32, True)
        elif event["kind"] == "lock_lost":
            lock.add(event["cycle"], event["cycle"] + 32, False)
    return lock


def possible_targets(targets, first, last):
    config, request = targets
    out = set()
    for forced, rate in config.possible(first, last):
        if forced:
            out.add(rate)
        else:
            out |= request.possible(first, last)
    return out


def check(frames, targets, lock, window):
    """Messages for every broken rule, empty when the policy holds."""
    messages = []
    if frames[0]["rate"] != RATE_RESET:
        messages.append(f"first line frame at rate {frames[0]['rate']}, expected {RATE_RESET}")

    for frame in frames:
        pending = frame["next"] != frame["rate"]
        if not pending and frame["countdown"] != 0:
            messages.append(f"frame at {frame['start']}: COUNTDOWN {frame['countdown']} "
                            "with no change pending")

    previous = None
    for frame in frames:
        start = frame["start"]
        free = True
        if previous is not None:
            was_pending = previous["next"] != previous["rate"]
            if was_pending and previous["countdown"] > 0:
                free = False
                if (frame["rate"], frame["next"], frame["countdown"]) != (
                        previous["rate"], previous["next"], previous["countdown"] - 1):
                    messages.append(
                        f"frame at {start}: countdown broken (CURRENT {frame['rate']}, NEXT "
                        f"{frame['next']}, COUNTDOWN {frame['countdown']} after "
                        f"{previous['rate']}/{previous['next']}/{previous['countdown']})")
            elif was_pending:
                if frame["rate"] != previous["next"]:
                    messages.append(f"frame at {start}: rate {frame['rate']} after a countdown "
                                    f"to {previous['next']}")
            elif frame["rate"] != previous["rate"]:
                messages.append(f"frame at {start}: rate {frame['rate']} changed from "
                                f"{previous['rate']} without a countdown")

        if free:
            allowed = possible_targets(targets, start - window, start)
            announces = frame["next"] != frame["rate"]
            if announces:
                if frame["countdown"] != 3:
                    messages.append(f"frame at {start}: announcement with COUNTDOWN "
                                    f"{frame['countdown']}")
                if frame["next"] not in allowed:
                    messages.append(f"frame at {start}: announces {frame['next']}, target was "
                                    f"{sorted(allowed)}")
            elif len(allowed) == 1 and frame["rate"] not in allowed:
                messages.append(f"frame at {start}: target {sorted(allowed)[0]} differs from "
                                f"rate {frame['rate']} but no change is announced")

        locked = lock.possible(start - window, start)
        if locked == {False} and frame["request"] != REQUEST_UNLOCKED:
            messages.append(f"frame at {start}: REQUEST {frame['request']} while the receiver "
                            "is out of lock")
        if len(messages) > 12:
            messages.append("further policy errors not listed")
            break
        previous = frame
    return messages
