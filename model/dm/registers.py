import numpy as np

ID_VALUE = 0x4E594B20

REG_ID = 0x000
REG_CONTROL = 0x004
REG_TX_COMPOSITION = 0x008
REG_RX_COMPOSITION = 0x00C
REG_STATUS = 0x010
REG_IRQ_STATUS = 0x014
REG_IRQ_ENABLE = 0x018
REG_COUNTER_CONTROL = 0x01C
REG_COUNTER_BASE = 0x100

COUNTER_NAMES = ("TX_FRAMES", "TX_BLOCKS", "TX_UNDERRUNS", "RX_FRAMES", "RX_BLOCKS",
                 "RX_WEIGHT_ERRORS", "RX_FLAGGED", "RX_FRAMING_ERRORS")
COUNTERS = len(COUNTER_NAMES)
COUNTER = {name: index for index, name in enumerate(COUNTER_NAMES)}
COUNTER_MAX = 0xFFFFFFFF

OKAY = 0
SLVERR = 2

EVENT_WEIGHT_ERROR = 1
EVENT_FLAGGED = 2
EVENT_UNDERRUN = 4
EVENT_FRAMING_ERROR = 8
EVENTS_ALL = 0xF

# writable settings: address, field mask, reset value
SETTINGS = {
    "control": (REG_CONTROL, 0x3, 0x3),
    "tx_composition": (REG_TX_COMPOSITION, 0x7F, 0x000),
    "rx_composition": (REG_RX_COMPOSITION, 0xF7F, 0x800),
    "irq_enable": (REG_IRQ_ENABLE, EVENTS_ALL, 0),
}
SETTING_AT = {address: name for name, (address, _, _) in SETTINGS.items()}
READ_ONLY = {REG_ID, REG_STATUS} | {REG_COUNTER_BASE + 4 * k for k in range(COUNTERS)}
MAPPED = set(SETTING_AT) | READ_ONLY | {REG_IRQ_STATUS, REG_COUNTER_CONTROL}


def strobe_mask(wstrb):
    mask = 0
    for byte in range(4):
        if (wstrb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def merge(old, wdata, wstrb):
    mask = strobe_mask(wstrb)
    return (old & ~mask & 0xFFFFFFFF) | (wdata & mask)


def refused(name, value, block):
    if name in ("tx_composition", "rx_composition"):
        return (value & 0x7F) > block // 2
    return False


def step_array(length, cycles, values):
    """Per-cycle values from (cycle from which held, value) pairs in time order."""
    cycles = np.asarray(cycles, dtype=np.int64)
    values = np.asarray(values, dtype=np.int64)
    index = np.searchsorted(cycles, np.arange(length), side="right") - 1
    return values[np.maximum(index, 0)]


class Writes:
    """Register writes in time order with their responses, and the settings held per cycle."""

    def __init__(self, transfers, rst, block):
        self.length = len(rst)
        self.rst = np.asarray(rst, dtype=np.int64)
        self.resets_before = np.concatenate([[0], np.cumsum(self.rst)])
        self.responses = {}
        self.irq_clears = []     # (end-of-cycle, bits)
        self.counter_ops = []    # (end-of-cycle, snapshot, clear)
        events = []              # (cycle from which held, name, value)
        reset_values = {name: reset for name, (_, _, reset) in SETTINGS.items()}
        for r in np.flatnonzero(self.rst):
            for name, value in reset_values.items():
                events.append((int(r) + 1, name, value))
        values = dict(reset_values)
        last_effect = -1
        writes = sorted((t["t"], i) for i, t in enumerate(transfers) if t["kind"] == "W")
        for t, index in writes:
            transfer = transfers[index]
            if self.lost(t):
                self.responses[index] = None
                continue
            if self.resets_in(last_effect + 1, t + 1):
                values = dict(reset_values)
            last_effect = t + 1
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
                if refused(name, merged, block):
                    response = SLVERR
                else:
                    values[name] = merged & SETTINGS[name][1]
                    events.append((t + 2, name, values[name]))
            elif address == REG_IRQ_STATUS:
                bits = wdata & strobe_mask(wstrb) & EVENTS_ALL
                if bits:
                    self.irq_clears.append((t + 1, bits))
            elif address == REG_COUNTER_CONTROL:
                value = wdata & strobe_mask(wstrb)
                if value & 3:
                    self.counter_ops.append((t + 1, value & 1, (value >> 1) & 1))
            self.responses[index] = response
        events.sort(key=lambda e: e[0])
        self.settings = {}
        for name, (_, _, reset) in SETTINGS.items():
            cycles = [0] + [e[0] for e in events if e[1] == name]
            vals = [reset] + [e[2] for e in events if e[1] == name]
            self.settings[name] = step_array(self.length + 4, cycles, vals)
        control = self.settings["control"]
        rx = self.settings["rx_composition"]
        self.tx_enable = control & 1
        self.rx_enable = (control >> 1) & 1
        self.tx_weight = self.settings["tx_composition"] & 0x7F
        self.rx_weight = rx & 0x7F
        self.rx_guard = (rx >> 8) & 0xF
        self.irq_enable = self.settings["irq_enable"]

    def resets_in(self, first, last):
        """Whether rst is high in any cycle first..last."""
        first = max(first, 0)
        last = min(last, self.length - 1)
        if last < first:
            return False
        return bool(self.resets_before[last + 1] - self.resets_before[first])

    def lost(self, t):
        """A transfer whose effect or response falls in a reset cycle is lost."""
        return self.resets_in(t, t + 2)


def sweep_counters(increments, ops, resets, reads):
    """Live counters and snapshots; returns the (live, snapshot) held in each read cycle.

    increments: {end-of-cycle: vector}, ops: [(end-of-cycle, snapshot, clear)],
    resets: end-of-cycle list, reads: cycles at which the values are wanted.
    """
    events = {}

    def entry(x):
        return events.setdefault(x, [np.zeros(COUNTERS, np.int64), 0, 0, 0])

    for x, vector in increments.items():
        entry(x)[0] += vector
    for x, snapshot, clear in ops:
        entry(x)[1] |= snapshot
        entry(x)[2] |= clear
    for x in resets:
        entry(x)[3] = 1
    live = np.zeros(COUNTERS, np.int64)
    snap = np.zeros(COUNTERS, np.int64)
    history = []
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
        k = int(np.searchsorted(starts, cycle, side="right")) - 1
        if k < 0:
            out[cycle] = (np.zeros(COUNTERS, np.int64), np.zeros(COUNTERS, np.int64))
        else:
            out[cycle] = (history[k][1], history[k][2])
    return out, history


def sweep_irq(length, sets, clears, resets):
    """IRQ_STATUS per cycle; a set and a clear of one bit in one cycle leave it set."""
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
