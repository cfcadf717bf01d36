import numpy as np

ID_VALUE = 0x4E594B10

REG_ID = 0x000
REG_CONTROL = 0x004
REG_LEVEL = 0x008
REG_WINDOW = 0x00C
REG_LOOP_GAIN = 0x010
REG_HEADER_CONFIG = 0x014
REG_FREQUENCY = 0x018
REG_STATUS = 0x01C
REG_PHASE = 0x020
REG_IRQ_STATUS = 0x024
REG_IRQ_ENABLE = 0x028
REG_COUNTER_CONTROL = 0x02C
REG_COUNTER_BASE = 0x100
COUNTERS = 8
COUNTER_NAMES = ("CANDIDATES", "ACQUISITIONS", "HEADERS_FOUND", "HEADERS_MISSED",
                 "CONTROL_WORDS_FAILED", "SLIPS_X", "SLIPS_Y", "LOCKS_LOST")
COUNTER_MAX = 0xFFFFFFFF

OKAY = 0
SLVERR = 2

EVENT_ACQUIRED = 1
EVENT_LOCK_LOST = 2
EVENT_SLIP = 4
EVENT_HEADER_MISSED = 8

# writable settings: address, field masks, reset value
SETTINGS = {
    "control": (REG_CONTROL, 0xF, 0xF),
    "level": (REG_LEVEL, 0x3F, 32),
    "window": (REG_WINDOW, 0xF, 8),
    "gain": (REG_LOOP_GAIN, 0xF, 4),
    "header_config": (REG_HEADER_CONFIG, 0x707, 0x406),
    "irq_enable": (REG_IRQ_ENABLE, 0xF, 0),
}
SETTING_AT = {address: name for name, (address, _, _) in SETTINGS.items()}
READ_ONLY = {REG_ID, REG_STATUS, REG_PHASE} | {REG_COUNTER_BASE + 4 * k for k in range(COUNTERS)}
WRITE_ONLY = {REG_COUNTER_CONTROL}
MAPPED = (set(SETTING_AT) | READ_ONLY | WRITE_ONLY | {REG_FREQUENCY, REG_IRQ_STATUS})


def strobe_mask(wstrb):
    mask = 0
    for byte in range(4):
        if (wstrb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def merge(old, wdata, wstrb):
    mask = strobe_mask(wstrb)
    return (old & ~mask & 0xFFFFFFFF) | (wdata & mask)


def refused(name, value):
    if name == "window":
        return (value & 0xF) > 8
    if name == "header_config":
        return (value & 7) > 6 or ((value >> 8) & 7) > 4
    return False


def step_array(length, cycles, values):
    """Per-cycle array from (cycle from which the value holds, value) pairs in time order."""
    cycles = np.asarray(cycles, dtype=np.int64)
    values = np.asarray(values, dtype=np.int64)
    index = np.searchsorted(cycles, np.arange(length), side="right") - 1
    return values[np.maximum(index, 0)]


class Writes:
    """The register writes in time order, their responses and the settings per cycle."""

    def __init__(self, transfers, rst, epochs):
        self.length = len(rst)
        self.rst = rst
        self.epochs = epochs
        self.responses = {}
        self.frequency = []      # (cycle the new word is held from, wdata, wstrb)
        self.irq_clears = []     # (end-of-cycle, bits)
        self.counter_ops = []    # (end-of-cycle, snapshot, clear)
        steps = {name: ([0], [reset]) for name, (_, _, reset) in SETTINGS.items()}
        values = {name: reset for name, (_, _, reset) in SETTINGS.items()}
        for start, _ in epochs:
            if start > 0:
                for name, (_, _, reset) in SETTINGS.items():
                    steps[name][0].append(start)
                    steps[name][1].append(reset)
        pending = sorted(start for start, _ in epochs)
        for index, transfer in enumerate(transfers):
            if transfer["kind"] != "W":
                continue
            t = transfer["t"]
            while pending and pending[0] <= t + 1:
                start = pending.pop(0)
                values = {name: reset for name, (_, _, reset) in SETTINGS.items()}
            if self.lost(t):
                self.responses[index] = None
                continue
            address = transfer["addr"] & 0xFFC
            wdata, wstrb = transfer["wdata"], transfer["wstrb"]
            response = OKAY
            if address not in MAPPED or address in READ_ONLY:
                response = SLVERR
            elif wstrb == 0:
                pass
            elif address in SETTING_AT:
                name = SETTING_AT[address]
                merged = merge(values[name], wdata, wstrb)
                if refused(name, merged):
                    response = SLVERR
                else:
                    values[name] = merged & SETTINGS[name][1]
                    steps[name][0].append(t + 2)
                    steps[name][1].append(values[name])
            elif address == REG_FREQUENCY:
                self.frequency.append((t + 2, wdata, wstrb))
            elif address == REG_IRQ_STATUS:
                bits = wdata & strobe_mask(wstrb) & 0xF
                if bits:
                    self.irq_clears.append((t + 1, bits))
            elif address == REG_COUNTER_CONTROL:
                value = wdata & strobe_mask(wstrb)
                if value & 3:
                    self.counter_ops.append((t + 1, value & 1, (value >> 1) & 1))
            self.responses[index] = response
        self.settings = {}
        for name, (cycles, vals) in steps.items():
            order = np.argsort(np.asarray(cycles), kind="stable")
            self.settings[name] = step_array(self.length + 128, np.asarray(cycles)[order],
                                             np.asarray(vals)[order])
        control = self.settings["control"]
        header = self.settings["header_config"]
        self.enable = control & 1
        self.loop = (control >> 1) & 1
        self.hunt = (control >> 2) & 1
        self.correct = (control >> 3) & 1
        self.level = self.settings["level"]
        self.window = self.settings["window"]
        self.gain = self.settings["gain"]
        self.threshold = header & 7
        self.slip_threshold = (header >> 8) & 7
        self.irq_enable = self.settings["irq_enable"]

    def lost(self, t):
        """A transfer whose effect or response falls in a reset cycle is lost."""
        return any(self.rst[x] for x in (t, t + 1, t + 2) if x < self.length)


def sweep_counters(length, increments, ops, resets, reads):
    """Live counters and snapshots; returns the snapshot held in each requested cycle.

    increments: {end-of-cycle: vector of 8}, ops: [(end-of-cycle, snapshot, clear)],
    resets: end-of-cycle list, reads: cycles at which the snapshot is read.
    """
    events = {}
    for x, vector in increments.items():
        events.setdefault(x, [np.zeros(COUNTERS, np.int64), 0, 0, 0])[0] += vector
    for x, snapshot, clear in ops:
        entry = events.setdefault(x, [np.zeros(COUNTERS, np.int64), 0, 0, 0])
        entry[1] |= snapshot
        entry[2] |= clear
    for x in resets:
        events.setdefault(x, [np.zeros(COUNTERS, np.int64), 0, 0, 0])[3] = 1
    live = np.zeros(COUNTERS, np.int64)
    snap = np.zeros(COUNTERS, np.int64)
    history = []  # (cycle from which held, live, snap)
    for x in sorted(events):
        vector, snapshot, clear, reset = events[x]
        if reset:
            live = np.zeros(COUNTERS, np.int64)
            snap = np.zeros(COUNTERS, np.int64)
        else:
            if snapshot:
                snap = live.copy()
            live = np.minimum((0 if clear else live) + vector, COUNTER_MAX)
        history.append((x + 1, live.copy(), snap.copy()))
    starts = [h[0] for h in history]
    out = {}
    for cycle in reads:
        k = np.searchsorted(starts, cycle, side="right") - 1
        if k < 0:
            out[cycle] = (np.zeros(COUNTERS, np.int64), np.zeros(COUNTERS, np.int64))
        else:
            out[cycle] = (history[k][1], history[k][2])
    return out, history


def sweep_irq(length, sets, clears, resets):
    """IRQ_STATUS per cycle from event sets and W1C clears at the end of cycles."""
    events = {}
    for x, bits in sets:
        events.setdefault(x, [0, 0, 0])[0] |= bits
    for x, bits in clears:
        events.setdefault(x, [0, 0, 0])[1] |= bits
    for x in resets:
        events.setdefault(x, [0, 0, 0])[2] = 1
    value = 0
    cycles, values = [0], [0]
    for x in sorted(events):
        set_bits, clear_bits, reset = events[x]
        value = 0 if reset else (value & ~clear_bits) | set_bits
        cycles.append(x + 1)
        values.append(value)
    return step_array(length, cycles, values)
