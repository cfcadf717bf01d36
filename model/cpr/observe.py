from .registers import COUNTER_NAMES
from .tracker import STATE_NAMES

POLARIZATIONS = ("X", "Y")
SETTLE_BANDS = (16, 32, 64, 128, 256, 512, 1024, 2048)


def steps(values, start=0):
    """[[cycle, value], ...] at every change of a per-cycle sequence."""
    out = []
    last = None
    for cycle in range(start, len(values)):
        value = int(values[cycle])
        if value != last:
            out.append([cycle, value])
            last = value
    return out


def decision_events(result):
    """The tracker's decisions as flat records (cycle, kind, polarization, amount)."""
    events = []
    for epoch in result.epochs:
        for d in epoch.decisions:
            base = {"cycle": int(d.cycle), "header_cycle": int(d.beat_cycle), "slot": d.slot,
                    "state": STATE_NAMES[d.state], "misses": d.misses, "rate": int(d.rate[0])}
            events.append(dict(base, kind=d.kind, polarization=None, amount=None,
                               word=None if d.word is None else f"{d.word:08x}",
                               word_accepted=d.word_accepted))
            for p, turns, corrected in d.slips:
                events.append(dict(base, kind="slip", polarization=POLARIZATIONS[p],
                                   amount=int(turns), corrected=bool(corrected)))
            for p in range(2):
                if d.fix[p]:
                    events.append(dict(base, kind="correction", polarization=POLARIZATIONS[p],
                                       amount=int(d.fix[p])))
    return events


def settle_cycles(frequency, start, end, target):
    """First cycle from which |f - target| stays within each band up to end."""
    out = {}
    window = [int(v) for v in frequency[start:end]]
    for band in SETTLE_BANDS:
        settle = None
        for k in range(len(window) - 1, -1, -1):
            if abs(window[k] - target) > band:
                settle = start + k + 1
                break
        out[str(band)] = start if settle is None else (settle if settle < end else None)
    return out


def summary(result):
    acquired = [(int(v) & 1) if result.out_valid[c] else 0
                for c, v in enumerate(result.out_user)]
    decisions = decision_events(result)
    figures = {"epochs": [[e.start, e.end] for e in result.epochs]}
    if result.epochs:
        epoch = result.epochs[-1]
        final = int(result.frequency[epoch.end - 1])
        figures["frequency_final"] = final
        figures["frequency_settle"] = settle_cycles(result.frequency, epoch.start, epoch.end,
                                                    final)
        figures["loop_closes"] = [[c["cycle"], c["error"], c["update"]]
                                  for c in epoch.datapath.closes]
    first = [d["cycle"] for d in decisions if d["kind"] == "confirmed"]
    figures["first_confirmation"] = first[0] if first else None
    rises = [c for c in range(1, len(acquired)) if acquired[c] and not acquired[c - 1]]
    figures["first_acquired_output"] = rises[0] if rises else None
    figures["counters_live"] = dict(zip(
        COUNTER_NAMES,
        [int(v) for v in (result.counter_history[-1][1] if result.counter_history else [0] * 8)]))
    return {
        "decisions": decisions,
        "acquired": steps(acquired),
        "state": steps(result.state[:result.length]),
        "quadrant_x": steps(result.quadrant[0, :result.length]),
        "quadrant_y": steps(result.quadrant[1, :result.length]),
        "frequency": steps(result.frequency),
        "irq_status": steps(result.irq_status[:result.length]),
        "figures": figures,
    }
