import numpy as np

from . import arith
from . import registers as regs
from .registers import Writes, step_array, sweep_counters, sweep_irq

BLOCKS = 28
RX_LATENCY = 480
USER_UNCORRECTABLE = 1
USER_WEIGHT_ERROR = 2
USER_CHANGE = 4
USER_BAD = 8
USER_RATE_SHIFT = 4
USER_VALID_SHIFT = 8


# FRAME LAYOUT

def info_bits(lift):
    return 24 * lift


def beats_per_frame(lift):
    return info_bits(lift) // 64


def payload_size(weight, lift):
    if weight == 0:
        return info_bits(lift)
    return BLOCKS * arith.size(lift // 2, weight) + 10 * lift


def packet_beats(weight, lift):
    return -(-payload_size(weight, lift) // 64)


def _to_int(bits):
    value = 0
    for b in bits:
        value = (value << 1) | int(b)
    return value


def _from_int(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def transmit_frame(client_bits, weight, lift):
    """Information bits of one frame from its D(W) client bits in stream order."""
    client_bits = np.asarray(client_bits, dtype=np.uint8)
    if len(client_bits) != payload_size(weight, lift):
        raise ValueError(f"a frame at W = {weight} takes {payload_size(weight, lift)} bits")
    if weight == 0:
        return client_bits.copy()
    block = lift // 2
    k = arith.size(block, weight)
    out = np.zeros(info_bits(lift), dtype=np.uint8)
    for j in range(BLOCKS):
        x = _to_int(client_bits[j * k:(j + 1) * k])
        out[j * block:(j + 1) * block] = arith.match(x, k, weight, block)
    out[BLOCKS * block:] = client_bits[BLOCKS * k:]
    return out


def receive_packet(info, weight, lift):
    """Client bits of a packet and the weight-error flag of each block."""
    info = np.asarray(info, dtype=np.uint8)
    if weight == 0:
        return info.copy(), []
    block = lift // 2
    k = arith.size(block, weight)
    out = np.zeros(payload_size(weight, lift), dtype=np.uint8)
    errors = []
    for j in range(BLOCKS):
        x, error = arith.dematch(info[j * block:(j + 1) * block].tolist(), weight, block)
        out[j * k:(j + 1) * k] = _from_int(x, k)
        errors.append(error)
    out[BLOCKS * k:] = info[BLOCKS * block:]
    return out, errors


def beats_to_bits(words):
    words = np.asarray([int(w) for w in words], dtype=np.uint64)
    shifts = np.arange(64, dtype=np.uint64)
    return ((words[:, None] >> shifts) & np.uint64(1)).astype(np.uint8).reshape(-1)


def bits_to_beats(bits):
    bits = np.asarray(bits, dtype=np.uint64)
    pad = (-len(bits)) % 64
    bits = np.concatenate([bits, np.zeros(pad, np.uint64)]).reshape(-1, 64)
    return [int(v) for v in np.bitwise_or.reduce(bits << np.arange(64, dtype=np.uint64), axis=1)]


# EPOCHS

def epochs_of(rst):
    """Maximal runs [start, end) of cycles without reset."""
    rst = np.asarray(rst, dtype=bool)
    edges = np.flatnonzero(np.diff(np.concatenate([[True], rst, [True]]).astype(np.int8)))
    return [(int(edges[k]), int(edges[k + 1])) for k in range(0, len(edges), 2)]


class Result:
    pass


class Packet:
    pass


# RECEIVE

def receive(epoch, inputs, writes, lift):
    """Frames and packets of one epoch from the s_info beats."""
    start, end = epoch
    length = beats_per_frame(lift)
    frames = []
    frame = None
    discarding = None
    previous = None
    valid = np.flatnonzero(inputs["s_info_tvalid"][start:end]) + start
    for c in valid:
        c = int(c)
        last = bool(inputs["s_info_tlast"][c])

        # A cycle without a beat ends a frame early and ends a discard.
        if previous is not None and c > previous + 1:
            if frame is not None:
                frames.append(_cut(frame, previous + 1))
                frame = None
            if discarding is not None:
                discarding.discard_end = "gap"
                discarding = None
        previous = c

        if discarding is not None:
            if last:
                discarding.discard_end = "tlast"
                discarding = None
            continue
        if frame is None:
            frame = Packet()
            frame.first = c
            frame.enabled = bool(writes.rx_enable[c])
            frame.weight = int(writes.rx_weight[c])
            frame.guard = int(writes.rx_guard[c])
            frame.words = []
            held = [f for f in frames if f.enabled and not f.framing_error
                    and f.first <= c <= f.end + RX_LATENCY]
            frame.third = frame.enabled and len(held) >= 2
            frame.framing_error = False
            frame.gap = False
            frame.discard_end = None
        frame.words.append(int(inputs["s_info_tdata"][c]))
        count = len(frame.words)
        if last or count == length:
            frame.end = c
            frame.user = int(inputs["s_info_tuser"][c])
            if count < length or not last:
                frame.framing_error = True
                discarding = None if last else frame
            elif frame.third:
                frame.framing_error = True
            frames.append(frame)
            frame = None
    if frame is not None:
        if previous + 1 < end:
            frames.append(_cut(frame, previous + 1))
        else:
            frame.end = None
            frames.append(frame)
    return frames


def _cut(frame, cycle):
    """A frame whose beats stopped, ended in the first cycle without a beat."""
    frame.end = cycle
    frame.user = 0
    frame.framing_error = True
    frame.gap = True
    return frame


def deliver(frames, lift, end):
    """Guard flags, packet contents and timing of the received frames."""
    previous = None
    guard_left = 0
    for frame in frames:
        if not frame.enabled:
            continue
        change = False
        if previous is not None and frame.weight != previous:
            guard_left = frame.guard
        if guard_left > 0:
            change = True
            guard_left -= 1
        previous = frame.weight
        frame.change = change
        if frame.end is None or frame.framing_error:
            continue
        info = beats_to_bits(frame.words)
        bits, errors = receive_packet(info, frame.weight, lift)
        frame.bits = bits
        frame.block_errors = sum(errors)
        frame.uncorrectable = (frame.user >> 8) & 1
        frame.rate = frame.user & 0xF
        frame.weight_error = frame.block_errors > 0
        frame.bad = frame.uncorrectable or frame.weight_error or frame.change
        frame.last_cycle = frame.end + RX_LATENCY
        frame.beats = bits_to_beats(bits)
        frame.first_cycle = frame.last_cycle - len(frame.beats) + 1
        frame.delivered = frame.last_cycle < end


# TRANSMIT

def transmit(epoch, inputs, outputs, writes, lift):
    """Frames seen on m_info in one epoch, each checked against the client stream,
    the expected m_info_tuser of the epoch's cycles and the beats taken of a
    frame left unfinished at the epoch's end.

    A frame's W must be held by TX_COMPOSITION, with TX_ENABLE set, in a cycle
    no earlier than the take of its first client bit and than the previous
    frame's begin, and before its first beat is offered.
    """
    start, end = epoch
    errors = []
    taken = np.flatnonzero(outputs["s_data_tready"][start:end] & inputs["s_data_tvalid"][start:end]) + start
    stream = beats_to_bits([inputs["s_data_tdata"][c] for c in taken]) if len(taken) else np.zeros(0, np.uint8)
    take_cycle = np.repeat(taken, 64)
    valid = outputs["m_info_tvalid"][start:end].astype(bool)
    ready = inputs["m_info_tready"][start:end].astype(bool)
    shakes = np.flatnonzero(valid & ready) + start

    # Start mark on every cycle that offers a frame's first beat
    mark = np.zeros(end - start, np.int64)
    taken = 0
    for index in np.flatnonzero(valid):
        mark[index] = int(taken == 0)
        if ready[index]:
            taken += 1
            if outputs["m_info_tlast"][start + index] or taken == beats_per_frame(lift):
                taken = 0

    frames = []
    words, first_offer = [], None
    previous_end = start - 1
    for c in shakes:
        c = int(c)
        if first_offer is None:
            offered = np.flatnonzero(valid[previous_end + 1 - start:c + 1 - start])
            first_offer = previous_end + 1 + int(offered[0])
        words.append(int(outputs["m_info_tdata"][c]))
        if outputs["m_info_tlast"][c] or len(words) == beats_per_frame(lift):
            if not outputs["m_info_tlast"][c] or len(words) != beats_per_frame(lift):
                errors.append((c, f"m_info frame of {len(words)} beats, tlast {int(outputs['m_info_tlast'][c])}"))
            gaps = ~valid[first_offer - start:c - start + 1]
            if np.any(gaps):
                errors.append((c, "m_info_tvalid low inside a frame"))
            frame = Packet()
            frame.first_offer, frame.end, frame.words = first_offer, c, words
            frame.weight = None
            frames.append(frame)
            words, first_offer, previous_end = [], None, c
    position = 0
    earliest = start
    for frame in frames:
        info = beats_to_bits(frame.words)
        if position >= len(stream):
            errors.append((frame.end, "m_info frame without client bits"))
            break
        lower = max(int(take_cycle[position]), earliest)
        upper = frame.first_offer - 1
        window = np.arange(lower, upper + 1)
        window = window[writes.tx_enable[window] == 1]
        candidates = list(dict.fromkeys(int(w) for w in writes.tx_weight[window]))
        for weight in candidates:
            size = payload_size(weight, lift)
            if position + size > len(stream):
                continue
            if np.array_equal(transmit_frame(stream[position:position + size], weight, lift), info):
                frame.weight = weight
                break
        if frame.weight is None:
            errors.append((frame.end, f"m_info frame matches no W held in cycles {lower}..{upper} "
                           f"(candidates {candidates}) at stream bit {position}"))
            break
        size = payload_size(frame.weight, lift)
        if int(take_cycle[position + size - 1]) >= frame.first_offer:
            errors.append((frame.end, "m_info frame offered before all its client bits were taken"))
        earliest = int(window[writes.tx_weight[window] == frame.weight][0])
        frame.position = position
        position += size
    return frames, errors, mark, taken


# WHOLE BLOCK

def run(inputs, outputs, transfers=(), lift=256):
    """Expected m_data, irq, registers and counters over a traced run.

    inputs and outputs: dicts of per-cycle arrays named after the ports
    (outputs only for the transmit handshakes). transfers: dicts with t, kind
    ('W' or 'R'), addr and, for writes, wdata and wstrb.
    """
    rst = np.asarray(inputs["rst"], dtype=np.int64)
    length = len(rst)
    block = lift // 2
    inputs = {name: np.asarray(v) for name, v in inputs.items()}
    outputs = {name: np.asarray(v) for name, v in outputs.items()}
    for name in ("s_data_tvalid", "s_info_tvalid", "m_info_tready"):
        inputs[name] = inputs[name].astype(np.int64) & (1 - rst)
    for name in ("s_data_tready", "m_info_tvalid", "m_info_tlast"):
        outputs[name] = outputs[name].astype(np.int64)
    transfers = list(transfers)
    writes = Writes(transfers, rst, block)
    result = Result()
    result.length = length
    result.writes = writes
    result.m_data_tvalid = np.zeros(length, np.int64)
    result.m_data_tlast = np.zeros(length, np.int64)
    result.m_data_tuser = np.zeros(length, np.int64)
    result.m_data_tdata = np.zeros(length, np.uint64)
    result.m_info_tuser = np.zeros(length, np.int64)
    result.rx_frames, result.tx_frames, result.tx_errors = [], [], []
    result.tx_cut = []
    increments, event_sets = {}, []
    rx_w_steps, busy = [(0, 0)], np.zeros(length + 4, np.int64)

    def count(cycle, name, amount=1):
        vector = increments.setdefault(cycle, np.zeros(regs.COUNTERS, np.int64))
        vector[regs.COUNTER[name]] += amount

    for c in np.flatnonzero(rst):
        if outputs["s_data_tready"][c] or outputs["m_info_tvalid"][c]:
            result.tx_errors.append((int(c), "s_data_tready or m_info_tvalid high during reset"))

    epochs = epochs_of(rst)
    for start, end in epochs:
        rx_w_steps.append((start, 0))
        frames = receive((start, end), inputs, writes, lift)
        deliver(frames, lift, end)
        for frame in frames:
            if not frame.enabled:
                continue
            rx_w_steps.append((frame.first + 1, frame.weight))
            if frame.end is None:
                busy[frame.first + 1:end] = 1
                continue
            if frame.framing_error:
                busy[frame.first + 1:frame.end + 1] = 1
                count(frame.end, "RX_FRAMING_ERRORS")
                event_sets.append((frame.end, regs.EVENT_FRAMING_ERROR))
                continue
            busy[frame.first + 1:min(frame.last_cycle, end - 1) + 1] = 1
            result.rx_frames.append(frame)
            user = (frame.uncorrectable * USER_UNCORRECTABLE | frame.weight_error * USER_WEIGHT_ERROR
                    | frame.change * USER_CHANGE | frame.bad * USER_BAD
                    | frame.rate << USER_RATE_SHIFT)
            size = len(frame.bits)
            for j, word in enumerate(frame.beats):
                cycle = frame.first_cycle + j
                if cycle >= min(end, length):
                    break
                is_last = j == len(frame.beats) - 1
                valid_bits = size - 64 * j if is_last else 64
                result.m_data_tvalid[cycle] = 1
                result.m_data_tlast[cycle] = int(is_last)
                result.m_data_tuser[cycle] = user | valid_bits << USER_VALID_SHIFT
                result.m_data_tdata[cycle] = word
            if frame.delivered:
                cycle = frame.last_cycle
                count(cycle, "RX_FRAMES")
                if frame.weight:
                    count(cycle, "RX_BLOCKS", BLOCKS)
                count(cycle, "RX_WEIGHT_ERRORS", frame.block_errors)
                if frame.bad:
                    count(cycle, "RX_FLAGGED")
                    event_sets.append((cycle, regs.EVENT_FLAGGED))
                if frame.weight_error:
                    event_sets.append((cycle, regs.EVENT_WEIGHT_ERROR))

        tx_frames, tx_errors, mark, taken = transmit((start, end), inputs, outputs, writes, lift)
        result.m_info_tuser[start:end] = mark
        if taken and end < length:
            result.tx_cut.append((end, taken))
        result.tx_frames += tx_frames
        result.tx_errors += tx_errors
        for frame in tx_frames:
            count(frame.end, "TX_FRAMES")
            if frame.weight:
                count(frame.end, "TX_BLOCKS", BLOCKS)
        dry = outputs["s_data_tready"][start:end].astype(bool) & ~inputs["s_data_tvalid"][start:end].astype(bool)
        for c in np.flatnonzero(dry) + start:
            count(int(c), "TX_UNDERRUNS")
            event_sets.append((int(c), regs.EVENT_UNDERRUN))

    rx_w_steps.sort(key=lambda s: s[0])
    rx_w = step_array(length + 4, [s[0] for s in rx_w_steps], [s[1] for s in rx_w_steps])
    busy[:length][rst.astype(bool)] = 0
    result.status = rx_w | busy << 8

    resets = [int(r) for r in np.flatnonzero(rst)]
    result.irq_status = sweep_irq(length + 4, event_sets, writes.irq_clears, resets)
    pending = (result.irq_status & writes.irq_enable[:length + 4]) != 0
    irq = np.zeros(length, np.int64)
    irq[1:] = pending[:length - 1]
    irq[rst.astype(bool)] = 0
    irq[1:][rst[:-1].astype(bool)] = 0
    result.irq = irq

    reads = [tr["t"] + 1 for tr in transfers if tr["kind"] == "R"] + [length]
    counters, result.counter_history = sweep_counters(increments, writes.counter_ops, resets, reads)
    result.live_counters = counters[length][0]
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
    """(rdata, rresp) of a read that shows the fields held in cycle."""
    if address == regs.REG_ID:
        return regs.ID_VALUE, regs.OKAY
    if address in regs.SETTING_AT:
        return int(writes.settings[regs.SETTING_AT[address]][cycle]), regs.OKAY
    if address == regs.REG_STATUS:
        return int(result.status[cycle]), regs.OKAY
    if address == regs.REG_IRQ_STATUS:
        return int(result.irq_status[cycle]), regs.OKAY
    if address == regs.REG_COUNTER_CONTROL:
        return 0, regs.OKAY
    if regs.REG_COUNTER_BASE <= address < regs.REG_COUNTER_BASE + 4 * regs.COUNTERS:
        return int(counters[cycle][1][(address - regs.REG_COUNTER_BASE) >> 2]), regs.OKAY
    return 0, regs.SLVERR
