import numpy as np

from . import registers
from .datapath import Datapath
from .registers import Writes, step_array, sweep_counters, sweep_irq
from .tables import quarter_turn
from .tracker import Tracker

STAGE_FIX = 63
STAGE_ROTATED = 32
USER_HEADER = 2
USER_HEADER_SLOT = 4
USER_SLIP = (8, 16)


def split_beats(data):
    """Signed I and Q of the four slots of 64-bit beats, each (cycles, 4)."""
    data = np.asarray(data, dtype=np.uint64)
    shifts = np.arange(4, dtype=np.uint64) * np.uint64(16)
    slots = (data[:, None] >> shifts) & np.uint64(0xFFFF)
    i = (slots & np.uint64(0xFF)).astype(np.int64)
    q = (slots >> np.uint64(8)).astype(np.int64)
    return np.where(i > 127, i - 256, i), np.where(q > 127, q - 256, q)


def join_beats(i, q):
    i = np.asarray(i, dtype=np.int64) & 0xFF
    q = np.asarray(q, dtype=np.int64) & 0xFF
    slots = (i | (q << 8)).astype(np.uint64)
    shifts = np.arange(4, dtype=np.uint64) * np.uint64(16)
    return np.bitwise_or.reduce(slots << shifts, axis=-1)


def epochs_of(rst):
    """Maximal runs [start, end) of cycles without reset."""
    rst = np.asarray(rst, dtype=bool)
    edges = np.flatnonzero(np.diff(np.concatenate([[True], rst, [True]]).astype(np.int8)))
    return [(int(edges[k]), int(edges[k + 1])) for k in range(0, len(edges), 2)]


class Epoch:
    def __init__(self, start, end, datapath, tracker):
        self.start, self.end = start, end
        self.datapath = datapath
        self.tracker = tracker
        self.decisions = [d for d in tracker.decisions if d.cycle < end]


class Result:
    pass


def run(rst, valid, data, transfers=()):
    """Run the block over per-cycle inputs and a list of AXI4-Lite transfers.

    transfers: dicts with t, kind ('W' or 'R'), addr and, for writes, wdata and wstrb.
    """
    rst = np.asarray(rst, dtype=np.int64)
    valid = np.asarray(valid, dtype=np.int64) & (1 - rst)
    length = len(rst)
    i, q = split_beats(data)
    transfers = list(transfers)
    epochs = epochs_of(rst)
    writes = Writes(transfers, rst, epochs)

    result = Result()
    result.length = length
    result.writes = writes
    result.epochs = []
    out_valid = np.zeros(length, np.int64)
    out_data = np.zeros(length, np.uint64)
    out_user = np.zeros(length, np.int64)
    frequency = np.zeros(length, np.int64)
    phase = np.zeros((2, length), np.int64)
    state_steps, counter_increments, event_sets = [(0, (0, 0, 8, 0, 0))], {}, []

    for start, end in epochs:
        datapath = Datapath(start, end, valid, i, q, writes)
        datapath.run()
        frequency[start:end] = datapath.frequency_held[:end - start]
        phase[:, start:end] = datapath.phase_by_cycle
        base_i, base_q = datapath.rotate_base()
        offsets = datapath.valid_cycles - start
        level = writes.level[datapath.valid_cycles + STAGE_ROTATED]
        tracker = Tracker(datapath.valid_cycles, base_i[offsets], base_q[offsets],
                          datapath.enabled[offsets], level, writes, end)
        tracker.run()
        epoch = Epoch(start, end, datapath, tracker)
        result.epochs.append(epoch)
        state_steps.append((start, (0, 0, 8, 0, 0)))
        for d in epoch.decisions:
            state_steps.append((d.cycle, (d.state, d.misses, d.rate[0]) + d.quadrant))
            if d.increments.any():
                counter_increments[d.cycle - 1] = (counter_increments.get(d.cycle - 1, 0)
                                                   + d.increments)
            if d.events:
                event_sets.append((d.cycle - 1, d.events))
        assemble(epoch, base_i[offsets], base_q[offsets], out_valid, out_data, out_user)

    result.out_valid = out_valid
    result.out_data = out_data
    result.out_user = out_user
    result.frequency = frequency
    result.phase = phase
    cycles = [s[0] for s in state_steps]
    fields = np.array([s[1] for s in state_steps], np.int64)
    order = np.argsort(cycles, kind="stable")
    status = [step_array(length + 2, np.asarray(cycles)[order], fields[order, k]) for k in range(5)]
    result.state, result.misses, result.rate, kx, ky = status
    result.quadrant = np.stack([kx, ky])

    resets = [start - 1 for start, _ in epochs if start > 0]
    result.irq_status = sweep_irq(length + 2, event_sets, writes.irq_clears, resets)
    enabled = writes.irq_enable[:length + 2]
    pending = (result.irq_status & enabled) != 0
    irq = np.zeros(length, np.int64)
    irq[1:] = pending[:length - 1]
    irq[rst.astype(bool)] = 0
    irq[1:][rst[:-1].astype(bool)] = 0
    result.irq = irq

    reads = [tr["t"] + 1 for tr in transfers if tr["kind"] == "R"]
    counters, result.counter_history = sweep_counters(length, counter_increments,
                                                      writes.counter_ops, resets, reads)
    result.responses = []
    for index, transfer in enumerate(transfers):
        if transfer["kind"] == "W":
            result.responses.append(writes.responses.get(index))
        elif writes.lost(transfer["t"]):
            result.responses.append(None)
        else:
            result.responses.append(read(result, writes, transfer["addr"] & 0xFFC,
                                         transfer["t"] + 1, counters))
    return result


def read(result, writes, address, cycle, counters):
    """(rdata, rresp) of a read showing the fields held in cycle."""
    r = registers
    if address == r.REG_ID:
        return r.ID_VALUE, r.OKAY
    if address in r.SETTING_AT:
        return int(writes.settings[r.SETTING_AT[address]][cycle]), r.OKAY
    if address == r.REG_FREQUENCY:
        return int(result.frequency[cycle]) & 0xFFFFFFFF, r.OKAY
    if address == r.REG_STATUS:
        value = (int(result.state[cycle]) | (int(result.misses[cycle]) << 4)
                 | (int(result.quadrant[0, cycle]) << 8) | (int(result.quadrant[1, cycle]) << 10)
                 | (int(result.rate[cycle]) << 12))
        return value, r.OKAY
    if address == r.REG_PHASE:
        return int(result.phase[0, cycle]) | (int(result.phase[1, cycle]) << 16), r.OKAY
    if address == r.REG_IRQ_STATUS:
        return int(result.irq_status[cycle]), r.OKAY
    if address == r.REG_COUNTER_CONTROL:
        return 0, r.OKAY
    if r.REG_COUNTER_BASE <= address < r.REG_COUNTER_BASE + 4 * r.COUNTERS:
        return int(counters[cycle][1][(address - r.REG_COUNTER_BASE) >> 2]), r.OKAY
    return 0, r.SLVERR


def lookahead(decisions, cycles):
    """Quarter-turn fix per valid beat and slot, sideband marks and ACQUIRED per valid beat."""
    beats = len(cycles)
    fix = np.zeros((beats, 4), np.int64)
    marks = np.zeros(beats, np.int64)
    acquired_cycles, acquired_values = [-1], [0]
    for d in decisions:
        first = max(d.beat_cycle, d.cycle - STAGE_FIX)
        low = np.searchsorted(cycles, first, side="left")
        high = np.searchsorted(cycles, d.cycle - 29, side="right")
        header = d.position >> 1
        for p in range(2):
            if d.fix[p]:
                fix[low:high, p] += d.fix[p]
                fix[low:high, p + 2] += d.fix[p]
                if d.slot == 2 and low <= header < high:
                    fix[header, p] -= d.fix[p]
        if d.beat_cycle + STAGE_FIX >= d.cycle:
            if d.header_mark:
                marks[header] |= USER_HEADER | (USER_HEADER_SLOT if d.slot == 2 else 0)
            for p in range(2):
                if d.slip_mark[p]:
                    marks[header] |= USER_SLIP[p]
        if d.acquired is not None:
            acquired_cycles.append(first)
            acquired_values.append(d.acquired)
    index = np.searchsorted(np.asarray(acquired_cycles), cycles, side="right") - 1
    acquired = np.asarray(acquired_values)[index]
    return fix & 3, marks, acquired


def assemble(epoch, base_i, base_q, out_valid, out_data, out_user):
    """Lookahead fix, marks and ACQUIRED on the valid beats of an epoch, into the outputs."""
    tracker = epoch.tracker
    cycles = tracker.valid_cycles
    beats = len(cycles)
    fix, marks, acquired = lookahead(epoch.decisions, cycles)
    enabled = tracker.enabled.astype(bool)
    out_i = np.zeros((beats, 4), np.int64)
    out_q = np.zeros((beats, 4), np.int64)
    for slot in range(4):
        p = slot & 1
        turn = tracker.used[p] + np.where(enabled, fix[:, slot], 0)
        out_i[:, slot], out_q[:, slot] = quarter_turn(base_i[:, slot], base_q[:, slot], turn)
    user = np.where(enabled, acquired | marks, 0)
    keep = cycles + 64 < epoch.end
    target = cycles[keep] + 64
    out_valid[target] = 1
    out_data[target] = join_beats(out_i[keep], out_q[keep])
    out_user[target] = user[keep]
    epoch.fix = fix
    epoch.marks = marks
    epoch.acquired = acquired
