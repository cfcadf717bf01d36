#!/usr/bin/env python3
"""Compare a run folder's port traces of nyk_dm with the model, cycle by cycle."""
import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "model"))

from cpr.traces import read_transfers  # noqa: E402
from dm import model, traces  # noqa: E402

USER_BAD = 8


def bits_of(word):
    return [(int(word) >> j) & 1 for j in range(64)]


def seen_packets(outputs, start, end):
    """Packets on m_data in one epoch: (last cycle, client bits, tuser of the last beat)."""
    packets = []
    bits = []
    for cycle in np.flatnonzero(outputs["m_data_tvalid"][start:end]) + start:
        user = int(outputs["m_data_tuser"][cycle])
        bits += bits_of(outputs["m_data_tdata"][cycle])[:(user >> 8) & 0x7F]
        if outputs["m_data_tlast"][cycle]:
            packets.append((int(cycle), bits, user))
            bits = []
    return packets


class Report:
    def __init__(self, shown):
        self.shown = shown
        self.lines = []
        self.counts = {}

    def __call__(self, field, cycle, expected, seen):
        self.counts[field] = self.counts.get(field, 0) + 1
        if len(self.lines) < self.shown:
            self.lines.append(f"cycle {cycle}: {field} expected {expected} seen {seen}")


# PORTS AND REGISTERS
def compare_ports(result, outputs, transfers, report):
    fields = ("m_data_tvalid", "m_data_tlast", "m_data_tuser", "m_data_tdata")
    length = result.length
    differ = np.zeros(length, bool)
    for name in fields:
        differ |= np.asarray(outputs[name][:length], np.uint64) != \
            np.asarray(getattr(result, name)[:length], np.uint64)
    for cycle in np.flatnonzero(differ):
        wanted = [int(getattr(result, name)[cycle]) for name in fields]
        seen = [int(outputs[name][cycle]) for name in fields]
        report("m_data", int(cycle),
               "valid {} last {} user {:04x} data {:016x}".format(*wanted),
               "valid {} last {} user {:04x} data {:016x}".format(*seen))
    offered = (outputs["m_info_tvalid"][:length] == 1) & (result.writes.rst[:length] == 0)
    wrong = outputs["m_info_tuser"][:length] != result.m_info_tuser[:length]
    for cycle in np.flatnonzero(offered & wrong):
        report("m_info_tuser", int(cycle), int(result.m_info_tuser[cycle]),
               int(outputs["m_info_tuser"][cycle]))
    for cycle in np.flatnonzero(outputs["irq"][:length] != result.irq[:length]):
        report("irq", int(cycle), int(result.irq[cycle]), int(outputs["irq"][cycle]))
    for cycle, text in result.tx_errors:
        report("m_info", cycle, "a frame the specification allows", text)

    reads = writes = lost = 0
    for transfer, response in zip(transfers, result.responses):
        t = transfer["t"]
        if response is None:
            lost += 1
            continue
        if transfer["kind"] == "W":
            writes += 1
            if response != transfer["bresp"]:
                report("bresp", t, f"{response} (W {transfer['addr']:03x} {transfer['wdata']:08x} "
                       f"strobes {transfer['wstrb']:x})", transfer["bresp"])
        else:
            reads += 1
            rdata, rresp = response
            if rdata != transfer["rdata"]:
                report("rdata", t, f"{rdata:08x} (R {transfer['addr']:03x})",
                       f"{transfer['rdata']:08x}")
            if rresp != transfer["rresp"]:
                report("rresp", t, f"{rresp} (R {transfer['addr']:03x})", transfer["rresp"])
    return reads, writes, lost


# FIGURES
def latency_and_integrity(result, outputs, meta, report, summary):
    """Latency of every packet on the port, paired in order with the frames that give one.

    The pairing is by order, so a packet that comes early or late still gives
    its measured figure. A frame matched at another W than the receiver's must
    leave flagged on the port, whatever the model says.
    """
    frames = [f for f in result.rx_frames if f.delivered]
    rst = np.asarray(result.writes.rst, bool)
    ends = [int(c) for c in np.flatnonzero(outputs["m_data_tvalid"][:result.length]
                                           & outputs["m_data_tlast"][:result.length])
            if not rst[c]]
    if len(ends) != len(frames):
        report("packets", result.length - 1, f"{len(frames)} packets", f"{len(ends)}")
    latencies = []
    mismatched = unflagged = 0
    for frame, cycle in zip(frames, ends):
        latencies.append(cycle - frame.end)
        source = meta.get(frame.first)
        if source is None or source["w"] == frame.weight:
            continue
        mismatched += 1
        if not outputs["m_data_tuser"][cycle] & USER_BAD:
            unflagged += 1
            report("integrity", cycle, f"BAD on the packet of a frame matched at W = "
                   f"{source['w']} and received at W = {frame.weight}", "BAD low")
    summary["packets"] = len(frames)
    summary["packets_seen"] = len(ends)
    summary["latency"] = sorted(set(latencies))
    summary["latency_off_spec"] = sum(1 for value in latencies if value != model.RX_LATENCY)
    summary["flagged"] = sum(1 for f in frames if f.bad)
    summary["flagged_seen"] = sum(1 for c in ends if outputs["m_data_tuser"][c] & USER_BAD)
    summary["weight_error_blocks"] = sum(f.block_errors for f in frames)
    summary["mismatched_frames"] = mismatched
    summary["mismatched_unflagged"] = unflagged
    spacing = [b.end - a.end for a, b in zip(frames, frames[1:])]
    summary["closest_frames"] = min(spacing) if spacing else None


def receive_bursts(inputs, epoch, beats):
    """s_info bursts of one epoch as (first cycle, last cycle, whole).

    The codec sends every frame as one burst of consecutive beats and never
    leaves a gap inside it, so a burst is whole when it has a frame's beats
    and tlast on its last beat alone.
    """
    start, end = epoch
    valid = np.asarray(inputs["s_info_tvalid"][start:end], bool)
    bursts = []
    cycle = 0
    while cycle < len(valid):
        if not valid[cycle]:
            cycle += 1
            continue
        first = cycle
        while cycle < len(valid) and valid[cycle]:
            cycle += 1
        lasts = np.flatnonzero(inputs["s_info_tlast"][start + first:start + cycle])
        whole = cycle - first == beats and list(lasts) == [beats - 1]
        bursts.append((start + first, start + cycle - 1, whole))
    return bursts


def last_read(transfers, address):
    """(cycle, value) of the last register read of address, or None."""
    reads = [t for t in transfers if t["kind"] == "R" and t["addr"] & 0xFFC == address]
    return (reads[-1]["t"], reads[-1]["rdata"]) if reads else None


def reset_checks(folder, result, inputs, outputs, transfers, report, summary):
    """Framing across resets of one block alone, from the traces and the specification.

    On s_info every whole burst gives a packet and every cut burst one framing
    error. On m_info a reset of the matcher that cuts a frame costs the codec
    one framing error and no other frame.
    """
    length = result.length
    rst = np.asarray(inputs["rst"], bool)
    epochs = model.epochs_of(rst)
    beats = model.beats_per_frame(result.lift)
    rx_enable = result.writes.rx_enable
    snapshot = [t["t"] for t in transfers if t["kind"] == "W" and t["addr"] == 0x01C
                and t["wdata"] & 1]
    counted = snapshot[-1] if snapshot else length
    expected_packets = 0
    expected_errors = 0
    whole_frames = 0
    for start, end in epochs:
        for first, last, whole in receive_bursts(inputs, (start, end), beats):
            if not rx_enable[first]:
                continue
            if whole:
                whole_frames += 1
                if last + model.RX_LATENCY < min(end, length):
                    expected_packets += 1
            elif start <= counted < end and (last if last + 1 == end else last + 1) <= counted:
                expected_errors += 1
    summary["rx_whole_frames"] = whole_frames
    summary["packets_expected"] = expected_packets
    if expected_packets != summary["packets_seen"]:
        report("packets", length - 1, f"{expected_packets} packets, one for every whole frame "
               "on s_info", summary["packets_seen"])
    seen = last_read(transfers, 0x11C)
    summary["rx_framing_errors_expected"] = expected_errors
    summary["rx_framing_errors"] = seen[1] if seen else None
    if seen and seen[1] != expected_errors:
        report("RX_FRAMING_ERRORS", seen[0], f"{expected_errors}, one for every cut frame "
               "on s_info", seen[1])

    # Beats of the frame on m_info that the codec had taken when each later
    # reset of the matcher rose.
    taken = outputs["m_info_tvalid"].astype(bool) & inputs["m_info_tready"].astype(bool) & ~rst
    cut = []
    for start, end in epochs[1:]:
        previous = [e for e in epochs if e[1] <= start][-1]
        count = 0
        for cycle in np.flatnonzero(taken[previous[0]:previous[1]]) + previous[0]:
            count = 0 if outputs["m_info_tlast"][cycle] else count + 1
        cut.append(count)
    summary["cut_beats"] = cut
    summary["codec_framing_errors_expected"] = sum(1 for count in cut if count > 0)
    summary["codec_framing_errors"] = summary["codec_reads"].get("codec0_138")

    # Beats of the frame on s_info that the receiving codec had delivered when
    # each of its resets rose, and the packets after it.
    codec_cut = []
    after = 0
    path = os.path.join(folder, "sys_resets.trc")
    with open(path) as handle:
        resets = [[int(p) for p in line.split()] for line in handle if line.split()]
    valid = inputs["s_info_tvalid"].astype(bool) & ~rst
    for codec, at, _ in resets:
        if codec != 1:
            continue
        count = 0
        cycle = at - 1
        while cycle >= 0 and valid[cycle]:
            count += 1
            cycle -= 1
        codec_cut.append(count)
        after = at
    ends = np.flatnonzero(outputs["m_data_tvalid"] & outputs["m_data_tlast"] & ~rst)
    summary["codec_cut_beats"] = codec_cut
    summary["packets_after_codec_reset"] = int(np.sum(ends > after)) if codec_cut else None


def system_check(folder, result, inputs, outputs, report, summary):
    """Every unflagged packet holds the client bits of a sent frame, in the order sent.

    The client stream of every epoch of the matcher follows the one before, so
    a frame sent before a reset of the matcher alone can still be delivered
    after it.
    """
    delivered = 0
    skipped = 0
    flagged = 0
    unflagged = 0
    unflagged_mismatched = 0
    received_weight = {f.last_cycle: f.weight for f in result.rx_frames}
    epochs = model.epochs_of(result.writes.rst)
    stream = []
    sent = []
    packets = []
    for number, (start, end) in enumerate(epochs):
        taken = np.flatnonzero(outputs["s_data_tready"][start:end]
                               & inputs["s_data_tvalid"][start:end]) + start
        base = len(stream)
        for cycle in taken:
            stream += bits_of(inputs["s_data_tdata"][cycle])
        for frame in result.tx_frames:
            if start <= frame.end < end and frame.weight is not None and hasattr(frame, "position"):
                sent.append((base + frame.position, frame, number))
        packets += seen_packets(outputs, start, end)

    # Each unflagged packet must be the next sent frame or a later one, so
    # a frame the codec loses is skipped, and order and content are kept.
    index = 0
    trip = 0
    done = [False] * len(sent)
    for cycle, bits, user in packets:
        if user & USER_BAD:
            flagged += 1
            continue
        unflagged += 1
        found = None
        for number in range(index, len(sent)):
            position, frame, _ = sent[number]
            size = model.payload_size(frame.weight, result.lift)
            if len(bits) == size and bits == stream[position:position + size]:
                found = number
                break
        if found is None:
            report("system", cycle, f"an unflagged packet equal to a sent frame from frame "
                   f"{index} on", f"{len(bits)} bits that match none")
            continue
        if sent[found][1].weight != received_weight.get(cycle, sent[found][1].weight):
            unflagged_mismatched += 1
        skipped += found - index
        index = found + 1
        done[found] = True
        delivered += len(bits)
        trip = max(trip, cycle - sent[found][1].end)

    # A frame with time to come back before the end of its epoch, which the
    # run takes as 4000 cycles at 6/7, must come back unflagged. Later frames
    # can be held in the dematcher when the matcher is reset.
    drain = 4000
    due = [number for number, (_, frame, epoch) in enumerate(sent)
           if frame.end + drain < min(epochs[epoch][1], result.length)]
    summary["frames_checked"] = len(due)
    summary["frames_unchecked_after_reset"] = sum(
        1 for number, (_, _, epoch) in enumerate(sent) if epoch > 0 and number not in due)
    summary["longest_round_trip"] = trip
    summary["frames_lost"] = sum(1 for number in due if not done[number])

    headers = []
    with open(os.path.join(folder, "sys_headers.trc")) as handle:
        for line in handle:
            parts = [int(p) for p in line.split()]
            if parts:
                headers.append(parts)
    first_data = next((h[0] for h in headers if not h[1]), None)
    summary["delivered_bits"] = delivered
    summary["system_flagged"] = flagged
    summary["system_unflagged"] = unflagged
    summary["frames_skipped"] = skipped
    summary["system_unflagged_mismatched"] = unflagged_mismatched
    summary["data_headers"] = sum(1 for h in headers if not h[1])
    summary["frames_not_encoded"] = summary["tx_frames"] - summary["data_headers"]
    summary["fill_after_data"] = sum(1 for h in headers if h[1] and first_data is not None
                                     and h[0] > first_data)
    summary["fill_before_data"] = sum(1 for h in headers if h[1] and (first_data is None
                                                                      or h[0] < first_data))
    summary["announcements_lost"] = sum(1 for h in headers if h[5])
    summary["rates_sent"] = sorted(set(h[2] for h in headers if not h[1]))
    codec_reads = {}
    with open(os.path.join(folder, "sys_axi.trc")) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) == 6 and parts[2] == "R":
                codec_reads[f"codec{parts[1]}_{parts[3]}"] = int(parts[4], 16)
    summary["codec_reads"] = codec_reads


def known_traces(folder, report):
    """Copies of the traces with the unknown bits that the specification allows read as 0.

    A four-state run leaves m_info's data, tlast and tuser unknown while
    m_info_tvalid is low. Any other unknown value is reported.
    """
    names = {}
    for trace, free in (("dm_in.trc", {}), ("dm_out.trc", {3: 2, 4: 2, 5: 2})):
        source = os.path.join(folder, trace)
        with open(source) as handle:
            text = handle.read()
        if "x" not in text and "z" not in text:
            names[trace] = source
            continue
        lines = []
        for line in text.splitlines():
            parts = line.split()
            for index, field in enumerate(parts):
                if "x" in field or "z" in field:
                    valid = free.get(index)
                    if valid is None or parts[valid] != "0":
                        report("unknown", int(parts[0]), f"a known value in {trace} field {index}",
                               field)
                    parts[index] = field.replace("x", "0").replace("z", "0")
            lines.append(" ".join(parts))
        names[trace] = os.path.join(folder, "known_" + trace)
        with open(names[trace], "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return names["dm_in.trc"], names["dm_out.trc"]


def compare(folder, shown):
    with open(os.path.join(folder, "dm_case.json")) as handle:
        case = json.load(handle)
    lift = case.get("lift", 256)
    report = Report(shown)
    input_path, output_path = known_traces(folder, report)
    inputs = traces.read_inputs(input_path)
    outputs = traces.read_outputs(output_path)
    transfers = read_transfers(os.path.join(folder, "dm_axi.trc"))
    length = min(len(inputs["rst"]), len(outputs["irq"]))
    if length < 2:
        raise ValueError("the traces hold no cycles, the simulation stopped before its first edge")
    inputs = {name: value[:length] for name, value in inputs.items()}
    outputs = {name: value[:length] for name, value in outputs.items()}
    meta = {}
    meta_path = os.path.join(folder, "rx_frames.json")
    if os.path.exists(meta_path):
        with open(meta_path) as handle:
            meta = {int(k): v for k, v in json.load(handle).items()}

    result = model.run(inputs, outputs, transfers, lift)
    result.lift = lift
    summary = {"cycles": length}
    summary["reads"], summary["writes"], summary["lost_transfers"] = \
        compare_ports(result, outputs, transfers, report)
    summary["tx_frames"] = sum(1 for f in result.tx_frames if f.weight is not None)
    weights = {}
    for frame in result.tx_frames:
        if frame.weight is not None:
            weights[str(frame.weight)] = weights.get(str(frame.weight), 0) + 1
    summary["tx_frames_by_w"] = weights
    masked = dict(inputs)
    masked["s_info_tvalid"] = inputs["s_info_tvalid"] & (1 - inputs["rst"])
    received = []
    cut = 0
    for epoch in model.epochs_of(inputs["rst"]):
        frames = model.receive(epoch, masked, result.writes, lift)
        cut += sum(1 for f in frames if f.end is None and epoch[1] < length)
        received += frames
    summary["framing_errors"] = sum(1 for f in received if f.enabled and f.framing_error)
    summary["ignored_frames"] = sum(1 for f in received if not f.enabled)
    summary["gap_framing_errors"] = sum(1 for f in received if f.enabled and f.gap)
    summary["ignored_gap_frames"] = sum(1 for f in received if not f.enabled and f.gap)
    summary["discards_ended_by_gap"] = sum(1 for f in received if f.discard_end == "gap")
    summary["rx_frames_cut_by_reset"] = cut
    summary["tx_frames_cut_by_reset"] = len(result.tx_cut)
    summary["tx_beats_taken_at_cut"] = [taken for _, taken in result.tx_cut]
    summary["underrun_cycles"] = int(np.sum(outputs["s_data_tready"] & (1 - inputs["s_data_tvalid"])
                                            & (1 - inputs["rst"])))
    summary["client_beats"] = int(np.sum(outputs["s_data_tready"] & inputs["s_data_tvalid"]
                                         & (1 - inputs["rst"])))
    latency_and_integrity(result, outputs, meta, report, summary)
    if os.path.exists(os.path.join(folder, "sys_headers.trc")):
        system_check(folder, result, inputs, outputs, report, summary)
        reset_checks(folder, result, inputs, outputs, transfers, report, summary)
        wanted = summary["codec_framing_errors_expected"]
        if summary["codec_framing_errors"] != wanted:
            report("FRAMING_ERRORS", result.length - 1, f"{wanted} in the near codec, one for "
                   "every frame cut on m_info", summary["codec_framing_errors"])
    return case, report, summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--show", type=int, default=12, help="differences printed")
    args = parser.parse_args()
    try:
        case, report, summary = compare(args.folder, args.show)
    except (OSError, ValueError, IndexError, KeyError) as error:
        print(f"dm_check: FAIL: {type(error).__name__}: {error}")
        return 1
    for line in report.lines:
        print(line)
    with open(os.path.join(args.folder, "dm_summary.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    total = sum(report.counts.values())
    detail = ", ".join(f"{name} {count}" for name, count in report.counts.items())
    print(f"dm_check: {summary['cycles']} cycles, {summary['tx_frames']} transmit frames, "
          f"{summary['packets']} packets ({summary['flagged']} flagged), "
          f"{summary['reads']} reads, {summary['writes']} writes, receive latency "
          f"{summary['latency']}, {total} differences" + (f" ({detail})" if detail else ""))
    if "delivered_bits" in summary:
        print(f"dm_check: through the codec {summary['delivered_bits']} client bits delivered, "
              f"{summary['system_flagged']} packets flagged, {summary['data_headers']} data "
              f"frames sent at rates {summary['rates_sent']}, {summary['fill_after_data']} fill "
              f"frames after the first data frame, {summary['announcements_lost']} "
              f"announcements corrupted")

    # The case states what it must exercise, so that a run that does nothing
    # cannot pass.
    failed = total > 0
    for key, wanted in case.get("expect", {}).items():
        if key.endswith("_min"):
            name = key[:-4]
            if (summary.get(name) or 0) < wanted:
                print(f"dm_check: FAIL: {name} is {summary.get(name)}, the case needs at "
                      f"least {wanted}")
                failed = True
        elif summary.get(key) != wanted:
            print(f"dm_check: FAIL: {key} is {summary.get(key)}, the case expects {wanted}")
            failed = True
    if not summary["reads"]:
        print("dm_check: FAIL: the case reads no register")
        failed = True
    if failed:
        return 1
    print("dm_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
