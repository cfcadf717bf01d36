import os

import numpy as np


def read_inputs(path):
    cycles, rst, valid, data = [], [], [], []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            cycles.append(int(parts[0]))
            rst.append(int(parts[1]))
            valid.append(int(parts[2]))
            data.append(int(parts[3], 16))
    cycles = np.asarray(cycles, np.int64)
    if len(cycles) and not np.array_equal(cycles, np.arange(len(cycles))):
        raise ValueError(f"{path}: cycles are not consecutive from 0")
    return (np.asarray(rst, np.int64), np.asarray(valid, np.int64),
            np.asarray(data, np.uint64))


def read_outputs(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            rows.append((int(parts[0]), int(parts[1]), int(parts[2], 16), int(parts[3], 16),
                         int(parts[4])))
    return rows


def read_transfers(path):
    transfers = []
    if not os.path.exists(path):
        return transfers
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            if parts[1] == "W":
                transfers.append({"t": int(parts[0]), "kind": "W", "addr": int(parts[2], 16),
                                  "wdata": int(parts[3], 16), "wstrb": int(parts[4], 16),
                                  "bresp": int(parts[5])})
            elif parts[1] == "R":
                transfers.append({"t": int(parts[0]), "kind": "R", "addr": int(parts[2], 16),
                                  "rdata": int(parts[3], 16), "rresp": int(parts[4])})
            else:
                raise ValueError(f"{path}: unknown transfer {line.strip()}")
    return transfers


def write_inputs(path, rst, valid, data):
    with open(path, "w") as handle:
        for c in range(len(rst)):
            handle.write(f"{c} {int(rst[c])} {int(valid[c])} {int(data[c]):016x}\n")


def write_outputs(path, result):
    with open(path, "w") as handle:
        for c in range(result.length):
            handle.write(f"{c} {int(result.out_valid[c])} {int(result.out_data[c]):016x} "
                         f"{int(result.out_user[c]):02x} {int(result.irq[c])}\n")


def write_transfers(path, transfers, result):
    with open(path, "w") as handle:
        for transfer, response in zip(transfers, result.responses):
            if transfer["kind"] == "W":
                handle.write(f"{transfer['t']} W {transfer['addr']:03x} {transfer['wdata']:08x} "
                             f"{transfer['wstrb']:x} {0 if response is None else response}\n")
            else:
                rdata, rresp = response if response is not None else (0, 0)
                handle.write(f"{transfer['t']} R {transfer['addr']:03x} {rdata:08x} {rresp}\n")
