#!/usr/bin/env python3
"""Compare the register header with the register, event and counter tables of the interface spec."""
import argparse
import os
import re
import sys

import regs_header

ROOT = regs_header.ROOT
SPEC = os.path.join(ROOT, "doc", "interface.rst")


def list_tables(text):
    """Every list-table as rows of cells, the header row first."""
    tables = []
    lines = text.splitlines()
    k = 0
    while k < len(lines):
        if lines[k].strip().startswith(".. list-table::"):
            rows = []
            k += 1
            while k < len(lines) and (not lines[k].strip() or lines[k].startswith("   ")):
                line = lines[k]
                if line.startswith("   * - "):
                    rows.append([line[7:].strip()])
                elif line.startswith("     - ") and rows:
                    rows[-1].append(line[7:].strip())
                elif line.startswith("       ") and rows:
                    rows[-1][-1] += " " + line.strip()
                k += 1
            tables.append(rows)
        else:
            k += 1
    return tables


def table_with(tables, header):
    for rows in tables:
        if rows and rows[0] == header:
            return rows[1:]
    raise ValueError(f"no table with columns {header} in the spec")


def fields(cell):
    """(high, low, name, reset or None) of every named field in a Fields cell."""
    out = []
    for part in re.split(r",\s*(?=\d)", cell):
        match = re.match(r"(\d+)(?::(\d+))?\s+([A-Z][A-Z0-9_]*)(?=\s|\(|$)(?:\s*\((0x[0-9A-Fa-f]+|\d+)\))?",
                         part.strip())
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            reset = int(match.group(4), 0) if match.group(4) else None
            out.append((high, low, match.group(3), reset))
    return out


def whole_value(cell):
    """(high, low, reset or None) of a cell that gives one unnamed value such as 15:0 (0x0080)."""
    match = re.match(r"(\d+):(\d+)\s+(?:\((0x[0-9A-Fa-f]+)|(0x[0-9A-Fa-f]+))?", cell)
    if not match:
        return None
    reset = match.group(3) or match.group(4)
    return int(match.group(1)), int(match.group(2)), int(reset, 16) if reset else None


def compare(spec_text, header):
    problems = []

    def expect(name, wanted, argument=None):
        try:
            seen = header.call(name, argument) if argument is not None else header.value(name)
        except regs_header.HeaderError as error:
            problems.append(str(error))
            return
        if seen != wanted:
            label = f"{name}({argument})" if argument is not None else name
            problems.append(f"{label} is 0x{seen:X} in the header, the spec gives 0x{wanted:X}")

    tables = list_tables(spec_text)
    registers = table_with(tables, ["Address", "Name", "Access", "Fields (reset value)"])
    checked = 0
    for address, name, access, cell in registers:
        if name == "counters":
            continue
        indexed = re.fullmatch(r"(\w+)\[e\], e = 0\.\.(\d+)", name)
        if indexed:
            base = int(re.match(r"0x([0-9A-Fa-f]+)", address).group(1), 16)
            step = int(re.search(r"\+ (\d+)e", address).group(1))
            for e in range(int(indexed.group(2)) + 1):
                expect(f"NYK_{indexed.group(1)}", base + step * e, e)
            expect(f"NYK_{indexed.group(1)}_COUNT", int(indexed.group(2)) + 1)
            register = indexed.group(1)
        else:
            expect(f"NYK_{name}", int(address, 16))
            register = name
        named = fields(cell)
        if register == "ID":
            expect("NYK_ID_VALUE", int(re.search(r"0x[0-9A-Fa-f]+", cell).group(0), 16))
        elif register in ("IRQ_STATUS", "IRQ_ENABLE"):
            expect(f"NYK_{register}_RESET", int(re.search(r"\((\d+)\)", cell).group(1)))
        elif named:
            reset = 0
            for high, low, field, value in named:
                mask = ((1 << (high - low + 1)) - 1) << low
                if register in ("TABLE_COMMIT", "COUNTER_CONTROL"):
                    expect(f"NYK_{register}_{field}", mask)
                    continue
                expect(f"NYK_{register}_{field}_SHIFT", low)
                expect(f"NYK_{register}_{field}_MASK", mask)
                if value is not None:
                    reset |= value << low
            if access == "RW":
                expect(f"NYK_{register}_RESET", reset)
        else:
            whole = whole_value(cell)
            if whole is None:
                problems.append(f"spec fields of {register} not understood: {cell}")
                continue
            high, low, value = whole
            expect(f"NYK_{register}_VALUE_SHIFT", low)
            expect(f"NYK_{register}_VALUE_MASK", ((1 << (high - low + 1)) - 1) << low)
            if value is not None:
                expect(f"NYK_{register}_RESET", value)
        checked += 1

    # THRESHOLD RESET VALUES
    match = re.search(r"Reset values of THRESHOLD\[0\.\.7\] are ([^(]*)\(", spec_text)
    if not match:
        problems.append("spec sentence with the THRESHOLD reset values not found")
    else:
        values = [int(v, 16) for v in re.findall(r"0x[0-9A-Fa-f]+", match.group(1))]
        if len(values) != 8:
            problems.append(f"spec gives {len(values)} THRESHOLD reset values")
        for e, value in enumerate(values):
            expect(f"NYK_THRESHOLD{e}_RESET", value)

    # EVENTS
    events = table_with(tables, ["Bit", "Event"])
    every = 0
    for bit, event in events:
        name = event.split()[0]
        expect(f"NYK_IRQ_{name}", 1 << int(bit))
        every |= 1 << int(bit)
    expect("NYK_IRQ_ALL", every)

    # COUNTERS
    counters = table_with(tables, ["Address", "Counter"])
    addresses = []
    for address, counter in counters:
        expect(f"NYK_{counter.split()[0]}", int(address, 16))
        addresses.append(int(address, 16))
    expect("NYK_COUNTER_COUNT", len(addresses))
    expect("NYK_COUNTER_FIRST", min(addresses))
    if "saturates at 0xFFFFFFFF" in spec_text:
        expect("NYK_COUNTER_MAX", 0xFFFFFFFF)
    else:
        problems.append("spec sentence on counter saturation not found")

    # RATES
    match = re.search(r"The rate index e \(0\.\.(\d+)\)", spec_text)
    if match:
        expect("NYK_RATE_MAX", int(match.group(1)))
    else:
        problems.append("spec sentence with the rate range not found")
    match = re.search(r"The transmit rate after reset is e = (\d+)", spec_text)
    if match:
        expect("NYK_RATE_RESET", int(match.group(1)))
    else:
        problems.append("spec sentence with the reset rate not found")
    return problems, checked + len(events) + len(counters)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spec", default=SPEC)
    parser.add_argument("--header", default=regs_header.HEADER)
    args = parser.parse_args()
    with open(args.spec) as handle:
        spec_text = handle.read()
    header = regs_header.RegisterHeader(args.header)
    problems, checked = compare(spec_text, header)
    if checked < 30:
        problems.append(f"only {checked} spec rows compared, the tables were not read")
    for problem in problems:
        print("FAIL: " + problem)
    print(f"{checked} spec rows compared with {os.path.relpath(args.header, ROOT)}")
    if problems:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
