"""SHAPE and SHAPE_OFFSET of a top-level run, and the checks of the shaped line order."""
import numpy as np

import tx_policy
from nyk import receiver, shape

SHAPE_ADDRESS = 0x054
OFFSET_ADDRESS = 0x058
SHAPE_MASK = 0x00001F01
OFFSET_MASK = 0x0000FFFF


def byte_mask(strobe):
    return sum(0xFF << (8 * k) for k in range(4) if strobe >> k & 1)


def segment_setting(run, segment, report):
    """shape.Setting of a segment from the accepted writes, None when the AXI trace lacks them."""
    csr_rows = run["csr"].get(segment, [])
    writes = [row for row in csr_rows if row[3] == "W"]
    setting = shape.Setting()
    if not any(int(row[4], 16) & ~3 in (SHAPE_ADDRESS, OFFSET_ADDRESS) for row in writes):
        return setting
    cycles = tx_policy.handshakes(run["dir"], segment)
    if cycles is None or len(cycles[0]) < len(writes):
        report.fail(f"seg {segment}: the AXI trace lacks the handshakes of the writes, so the "
                    "SHAPE writes cannot be placed")
        return None
    values = {SHAPE_ADDRESS: 0, OFFSET_ADDRESS: 0}
    masks = {SHAPE_ADDRESS: SHAPE_MASK, OFFSET_ADDRESS: OFFSET_MASK}
    for row, effect in zip(writes, cycles[0]):
        address = int(row[4], 16) & ~3
        if address not in values or int(row[7]) != 0:
            continue
        mask = byte_mask(int(row[6], 16))
        values[address] = (values[address] & ~mask | int(row[5], 16) & mask) & masks[address]
        setting.write(effect, address == OFFSET_ADDRESS, values[address])
    return setting


def without_prior(setting):
    """The same SHAPED history with PRIOR at zero."""
    plain = shape.Setting()
    plain.shape = [(effect, value & 1) for effect, value in setting.shape]
    plain.offset = list(setting.offset)
    return plain


def prior_effect(llr_trace, lift, threshold, early_stop, setting, predicted, summary):
    """Frames whose decoding the prior changes, counted against a run without it."""
    plain = receiver.predict(llr_trace, lift, hunt_threshold=threshold, early_stop=early_stop,
                             setting=without_prior(setting))
    by_stamp = {p["stamp"]: p for p in plain}
    changed = 0
    for want in predicted:
        other = by_stamp.get(want["stamp"])
        if other is None or not want["shaped"] or want["prior"] == 0:
            continue
        if (want["iterations"], want["corrected"], want["uncorrectable"]) != \
                (other["iterations"], other["corrected"], other["uncorrectable"]) or \
                not np.array_equal(want["info_bits"], other["info_bits"]):
            changed += 1
    summary["prior_changes_outcome"] = summary.get("prior_changes_outcome", 0) + changed
    summary["shaped_frames_received"] = summary.get("shaped_frames_received", 0) + sum(
        1 for p in predicted if p["shaped"])


def unshaped_word(line, lift, e, shaped):
    """Codeword of a line frame's bits read in the given order."""
    payload = line[128:] ^ shape.scrambler_mask(lift, e, shaped)
    return shape.from_line(payload, lift, e, shaped)


def offset_db(case):
    """Energy of a shaped signal below the uniform one, for the case's composition."""
    weight = case["shape"]["weight"]
    p = weight / (case.get("lift", 32) // 2)
    return 10 * np.log10(5 / (1 + 8 * p))


def write_positions(setting, test_cycles, frame_starts, summary):
    """Where the SHAPE writes fall against the header tests and our frame decisions."""
    effects = [effect for effect, _ in setting.shape[1:]]
    decisions = [start - shape.DECISION_LEAD for start in frame_starts]
    counts = {
        "shape_writes_at_test_lead": sum(1 for e in effects for t in test_cycles
                                         if e == t - shape.TEST_LEAD),
        "shape_writes_in_test_window": sum(1 for e in effects for t in test_cycles
                                           if t - shape.TEST_LEAD < e <= t),
        "shape_writes_after_test": sum(1 for e in effects for t in test_cycles if e == t + 1),
        "shape_writes_before_decision": sum(1 for e in effects for d in decisions if e == d - 1),
        "shape_writes_at_decision": sum(1 for e in effects for d in decisions if e == d),
    }
    for key, value in counts.items():
        summary[key] = summary.get(key, 0) + value


def frame_energy(case, peer_frame):
    """Mean symbol energy of a shaped peer frame, on the grid whose uniform energy is 10.

    The header is counted from its own bits, the amplitude lanes of the
    shaped beats carry exactly W ones per N, and the extension columns are
    taken as uniform.
    """
    from nyk import channel, header
    lift = case.get("lift", 32)
    p = case["shape"]["weight"] / (lift // 2)
    e = peer_frame["rate"]
    word = header.control_word(e, peer_frame["next"], peer_frame["countdown"],
                               peer_frame["request"])
    head = header.header_bits(word, peer_frame["fill"])
    head_energy = float(np.sum(np.abs(channel.qam16_modulate(head)) ** 2))
    shaped_symbols = shape.shaped_beats(lift) * 4
    extension_symbols = e * lift // 4
    total = head_energy + shaped_symbols * 2 * (1 + 8 * p) + extension_symbols * 10.0
    return total / (head.size // 4 + shaped_symbols + extension_symbols)
