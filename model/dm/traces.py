import numpy as np

INPUT_FIELDS = (("rst", 10), ("s_data_tvalid", 10), ("s_data_tdata", 16), ("m_info_tready", 10),
                ("s_info_tvalid", 10), ("s_info_tlast", 10), ("s_info_tuser", 16),
                ("s_info_tdata", 16))
OUTPUT_FIELDS = (("s_data_tready", 10), ("m_info_tvalid", 10), ("m_info_tlast", 10),
                 ("m_info_tuser", 10), ("m_info_tdata", 16), ("m_data_tvalid", 10), ("m_data_tlast", 10),
                 ("m_data_tuser", 16), ("m_data_tdata", 16), ("irq", 10))
WIDE = ("s_data_tdata", "s_info_tdata", "m_info_tdata", "m_data_tdata")


def _read(path, fields):
    columns = {name: [] for name, _ in fields}
    cycles = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            if len(parts) != len(fields) + 1:
                raise ValueError(f"{path}: expected {len(fields) + 1} fields in '{line.strip()}'")
            cycles.append(int(parts[0]))
            for (name, base), text in zip(fields, parts[1:]):
                columns[name].append(int(text, base))
    if not np.array_equal(np.asarray(cycles), np.arange(len(cycles))):
        raise ValueError(f"{path}: cycles are not consecutive from 0")
    return {name: np.asarray(values, dtype=np.uint64 if name in WIDE else np.int64)
            for name, values in columns.items()}


def read_inputs(path):
    return _read(path, INPUT_FIELDS)


def read_outputs(path):
    return _read(path, OUTPUT_FIELDS)


def _write(path, fields, columns, length):
    with open(path, "w") as handle:
        for c in range(length):
            parts = [str(c)]
            for name, base in fields:
                value = int(columns[name][c])
                parts.append(f"{value:016x}" if name in WIDE else (f"{value:x}" if base == 16 else str(value)))
            handle.write(" ".join(parts) + "\n")


def write_inputs(path, inputs):
    _write(path, INPUT_FIELDS, inputs, len(inputs["rst"]))


def write_outputs(path, outputs):
    _write(path, OUTPUT_FIELDS, outputs, len(outputs["s_data_tready"]))
