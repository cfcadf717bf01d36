"""Transmit rate policy: countdown rules and the target of every frame decision."""
import os

RATE_RESET = 8
REQUEST_UNLOCKED = 8
# The encoder decides a frame and samples its target this long before the first beat.
DECISION_LEAD = 4
# A new peer request is in force at most this long after the beat that
# completes it. STATUS reads may bound it more tightly.
REQUEST_SETTLE = 16
# A change whose bounds lie at most this far apart counts as pinned.
PIN_WIDTH = 8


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


# HANDSHAKES
def handshakes(run_dir, segment):
    """Effect cycle of every write and handshake cycle of every read, in order, or None."""
    path = os.path.join(run_dir, "axi.trc")
    if not os.path.exists(path):
        return None
    cycles = {"AW": [], "W": [], "AR": [], "B": [], "R": []}
    with open(path) as handle:
        for line in handle:
            row = line.split()
            if row and int(row[0]) == segment and row[2] in cycles:
                cycles[row[2]].append(int(row[1]))

    # An access cut by the reset that ends the segment has no response
    effects = [max(aw, w) + 1 for aw, w in zip(cycles["AW"], cycles["W"])]
    return effects[:len(cycles["B"])], cycles["AR"][:len(cycles["R"])]


def config_timeline(csr_rows, effects):
    """(FORCED, FORCED_RATE) in force from the cycle after each write's effect cycle."""
    config = Timeline((0, RATE_RESET))
    writes = [row for row in csr_rows if row[3] == "W"]
    for row, effect in zip(writes, effects):
        if int(row[4], 16) & ~3 != 0x004 or int(row[7]) != 0:
            continue
        data, strobe = int(row[5], 16), int(row[6], 16)
        if strobe & 1:
            config.add(effect + 1, effect + 1, (data & 1, (data >> 4) & 0xF))
    return config


# PEER REQUEST
def accepted_requests(events):
    """Cycle of the LLR that completes each new peer request in the model, and its value."""
    return [(e["cycle"], e["value"]) for e in events if e["kind"] == "peer_request"]


def status_requests(csr_rows, reads):
    """Handshake cycle and PEER_REQUEST field of every STATUS read."""
    rows = [row for row in csr_rows if row[3] == "R"]
    out = []
    for row, cycle in zip(rows, reads):
        if int(row[4], 16) & ~3 == 0x010 and int(row[7]) == 0:
            out.append((cycle, int(row[5], 16) >> 16 & 0xF))
    return out


class RequestBounds:
    """When each accepted request came into force, bounded by the model and by STATUS reads.

    A change cannot be in force before the model accepts it. A STATUS read
    accepted in cycle t shows cycle t, so one that already shows the change
    puts it at t or earlier, and one that still shows the previous value puts
    it after t.
    """

    def __init__(self, accepted, reads):
        self.accepted = accepted
        self.values = [RATE_RESET] + [value for _, value in accepted]
        count = len(accepted)
        self.earliest = [cycle for cycle, _ in accepted]
        self.latest = [None] * count
        self.problems = []
        index = 0
        for cycle, shown in reads:
            reachable = sum(1 for c, _ in accepted if c <= cycle)
            match = next((i for i in range(reachable, index - 1, -1)
                          if self.values[i] == shown), None)
            if match is None:
                self.problems.append(f"STATUS read at {cycle} shows PEER_REQUEST {shown}, the "
                                     f"model holds {self.values[index:reachable + 1]} by then")
                continue
            index = match
            if match > 0:
                if self.latest[match - 1] is None or cycle < self.latest[match - 1]:
                    self.latest[match - 1] = cycle
            if match < count:
                self.earliest[match] = max(self.earliest[match], cycle + 1)

        # Changes come into force in order.
        self.read_bound = [value is not None for value in self.latest]
        for k in range(count):
            if self.latest[k] is None:
                self.latest[k] = accepted[k][0] + REQUEST_SETTLE
        for k in range(count - 2, -1, -1):
            self.latest[k] = min(self.latest[k], self.latest[k + 1])
        for k in range(1, count):
            self.earliest[k] = max(self.earliest[k], self.earliest[k - 1])
        for k in range(count):
            if self.earliest[k] > self.latest[k]:
                self.problems.append(
                    f"peer request {self.values[k + 1]} accepted at {accepted[k][0]}: STATUS "
                    f"shows it in force by {self.latest[k]} but not before {self.earliest[k]}")

    def timeline(self):
        request = Timeline(RATE_RESET)
        for k, (_, value) in enumerate(self.accepted):
            request.add(self.earliest[k], max(self.earliest[k], self.latest[k]), value)
        return request

    def summary(self):
        """Bounds of each change relative to the model's acceptance, and how many are pinned."""
        spans = [(self.earliest[k] - cycle, self.latest[k] - cycle)
                 for k, (cycle, _) in enumerate(self.accepted) if self.read_bound[k]]
        pinned = sum(1 for low, high in spans if high - low <= PIN_WIDTH)
        return spans, pinned


def lock_timeline(events):
    """rx_locked from the cycle in which the model shows each lock change."""
    lock = Timeline(False)
    for event in events:
        if event["kind"] in ("locked", "lock_lost") and event["shown"] is not None:
            lock.add(event["shown"], event["shown"], event["kind"] == "locked")
    return lock


def possible_targets(targets, cycle):
    config, request = targets
    out = set()
    for forced, rate in config.possible(cycle, cycle):
        if forced:
            out.add(rate)
        else:
            out |= request.possible(cycle, cycle)
    return out


# POLICY
def check(frames, targets, lock, stats=None):
    """Messages for every broken rule, empty when the policy holds.

    Every frame outside a countdown must announce exactly the target that
    its decision cycle saw. Where that cycle falls inside the bounds of a
    change, either value is accepted and the frame is counted as open.
    """
    stats = {} if stats is None else stats
    stats.setdefault("decisions_exact", 0)
    stats.setdefault("decisions_open", 0)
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
            decision = start - DECISION_LEAD
            allowed = possible_targets(targets, decision)
            if len(allowed) == 1:
                stats["decisions_exact"] += 1
                target = next(iter(allowed))
                want = (target, 3) if target != frame["rate"] else (frame["rate"], 0)
                if (frame["next"], frame["countdown"]) != want:
                    messages.append(f"frame at {start}: NEXT {frame['next']} COUNTDOWN "
                                    f"{frame['countdown']} at rate {frame['rate']}, the target "
                                    f"at its decision ({decision}) was {target}")
            else:
                stats["decisions_open"] += 1
                announces = frame["next"] != frame["rate"]
                if announces and (frame["countdown"] != 3 or frame["next"] not in allowed):
                    messages.append(f"frame at {start}: announces {frame['next']} with COUNTDOWN "
                                    f"{frame['countdown']}, the target at its decision "
                                    f"({decision}) was one of {sorted(allowed)}")
                if not announces and frame["rate"] not in allowed:
                    messages.append(f"frame at {start}: no change announced, the target at its "
                                    f"decision ({decision}) was one of {sorted(allowed)}")

        locked = lock.possible(start - DECISION_LEAD, start - DECISION_LEAD)
        if locked == {False} and frame["request"] != REQUEST_UNLOCKED:
            messages.append(f"frame at {start}: REQUEST {frame['request']} while the receiver "
                            "is out of lock")
        if len(messages) > 12:
            messages.append("further policy errors not listed")
            break
        previous = frame
    return messages


def landings(frames, accepted, span):
    """Offset of each accepted request from the nearest decision of a free frame."""
    decisions = []
    previous = None
    for frame in frames:
        if previous is None or not (previous["next"] != previous["rate"]
                                    and previous["countdown"] > 0):
            decisions.append(frame["start"] - DECISION_LEAD)
        previous = frame
    out = []
    for cycle, _ in accepted:
        near = [cycle - d for d in decisions if abs(cycle - d) <= span]
        if near:
            out.append(min(near, key=abs))
    return out
