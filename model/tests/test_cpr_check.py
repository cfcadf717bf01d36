import json
import os
import subprocess
import sys
import tempfile

import numpy as np

from cpr import channel, model, traces

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SCRIPT = os.path.join(ROOT, "dv", "scripts", "cpr_check.py")


def make_run(folder, with_reads=True):
    rng = np.random.default_rng(50)
    beats, _, _ = channel.received_beats(3000, rng, rates=(7,), linewidth=200e3, offset=1e6,
                                         esn0_db=16)
    rst, valid, data = channel.place(beats, rng, gap=0.1)
    transfers = [{"t": 9, "kind": "W", "addr": 0x028, "wdata": 0xF, "wstrb": 0xF},
                 {"t": 40, "kind": "W", "addr": 0x00C, "wdata": 12, "wstrb": 0x1}]
    if with_reads:
        transfers += [{"t": t, "kind": "R", "addr": a}
                      for t, a in ((20, 0x000), (2000, 0x01C), (2004, 0x018), (2008, 0x024))]
    result = model.run(rst, valid, data, transfers)
    traces.write_inputs(os.path.join(folder, "cpr_in.trc"), rst, valid, data)
    traces.write_outputs(os.path.join(folder, "cpr_out.trc"), result)
    traces.write_transfers(os.path.join(folder, "cpr_axi.trc"), transfers, result)
    return result


def check(folder):
    run = subprocess.run([sys.executable, SCRIPT, folder], capture_output=True, text=True)
    return run.returncode, run.stdout


def edit_line(path, index, change):
    with open(path) as handle:
        lines = handle.readlines()
    lines[index] = change(lines[index])
    with open(path, "w") as handle:
        handle.writelines(lines)


def test_matching_traces_pass():
    with tempfile.TemporaryDirectory() as folder:
        result = make_run(folder)
        code, out = check(folder)
        assert code == 0, out
        assert "0 mismatches" in out and "4 reads" in out
        events = json.load(open(os.path.join(folder, "model_events.json")))
        kinds = [e["kind"] for e in events["decisions"]]
        assert kinds[0] == "candidate"
        assert "confirmed" in kinds
        assert events["acquired"][0] == [0, 0] and any(v == 1 for _, v in events["acquired"])
        assert events["figures"]["frequency_final"] == int(result.frequency[-1])


def test_planted_differences_fail():
    with tempfile.TemporaryDirectory() as folder:
        result = make_run(folder)
        beat = int(np.flatnonzero(result.out_valid)[500])
        out = os.path.join(folder, "cpr_out.trc")
        edit_line(out, beat, lambda line: line.replace(line.split()[2],
                                                       f"{int(line.split()[2], 16) ^ 1:016x}"))
        code, text = check(folder)
        assert code == 1 and f"cycle {beat}: data expected" in text
    with tempfile.TemporaryDirectory() as folder:
        make_run(folder)
        axi = os.path.join(folder, "cpr_axi.trc")
        edit_line(axi, 3, lambda line: line[:-2] + "2\n")
        code, text = check(folder)
        assert code == 1 and "rresp expected" in text
    with tempfile.TemporaryDirectory() as folder:
        make_run(folder)
        out = os.path.join(folder, "cpr_out.trc")
        edit_line(out, 30, lambda line: line[:-2] + "1\n")
        code, text = check(folder)
        assert code == 1 and "cycle 30: irq expected 0 seen 1" in text


def test_nothing_compared_fails():
    with tempfile.TemporaryDirectory() as folder:
        make_run(folder, with_reads=False)
        code, text = check(folder)
        assert code == 1 and "one read" in text
    with tempfile.TemporaryDirectory() as folder:
        make_run(folder)
        os.remove(os.path.join(folder, "cpr_out.trc"))
        code, text = check(folder)
        assert code == 1 and "FAIL" in text
