#!/usr/bin/env python3
"""Check sw/nyk_fec_regs.h (or the header given) against the register tables of doc/interface.rst."""
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
SPEC = os.path.join(ROOT, "doc", "interface.rst")
HEADER = os.path.join(ROOT, "sw", "nyk_fec_regs.h")
THRESHOLDS = 8


def section(text, title, level):
    """Body of a section, up to the next heading of the same or a higher level."""
    start = text.index(f"\n{title}\n{level * len(title)}\n") + len(title) + 2 * len(title) + 3
    heading = re.compile(r"\n[^\n]+\n([-~=^])\1+\n")
    for match in heading.finditer(text, start):
        if match.group(1) in ("=", "-") or match.group(1) == level:
            return text[start:match.start()]
    return text[start:]


def table_rows(body):
    """Rows of the first list-table in body, each a list of cell texts."""
    rows = []
    for line in body.splitlines():
        cell = re.match(r"^   (\*| ) - (.*)$", line)
        if cell:
            if cell.group(1) == "*":
                rows.append([])
            rows[-1].append(cell.group(2).strip())
        elif rows and line.startswith("       ") and line.strip():
            rows[-1][-1] += " " + line.strip()
        elif rows and line.strip() and not line.startswith(" "):
            break
    return rows


def bits(text):
    high, _, low = text.partition(":")
    return int(high), int(low or high)


def spec_map():
    text = open(SPEC).read()
    registers = section(text, "Registers", "-")
    events = section(registers, "Events and interrupt", "~")
    counters = section(registers, "Counters", "~")
    expect = {}

    # Register map and fields
    for address, name, _access, fields in table_rows(registers.split("\n.. list-table::")[1])[1:]:
        if name.startswith("THRESHOLD["):
            for e in range(THRESHOLDS):
                expect[f"NYK_THRESHOLD({e})"] = 0x020 + 4 * e
            continue
        if name == "counters":
            continue
        expect[f"NYK_{name}"] = int(address, 16)
        if name == "ID":
            expect["NYK_ID_VALUE"] = int(fields.split()[1], 16)
            continue
        reset = 0
        named = False
        for field in fields.split(","):
            found = re.match(r"^\s*(\d+(?::\d+)?) ([A-Z][A-Z0-9_]+)(?: \((0x[0-9A-Fa-f]+|\d+)\))?",
                             field)
            if not found:
                continue
            high, low = bits(found.group(1))
            mask = ((1 << (high - low + 1)) - 1) << low
            field_name = found.group(2)
            if name in ("TABLE_COMMIT", "COUNTER_CONTROL"):
                expect[f"NYK_{name}_{field_name}"] = mask
                continue
            named = True
            expect[f"NYK_{name}_{field_name}_SHIFT"] = low
            expect[f"NYK_{name}_{field_name}_MASK"] = mask
            if found.group(3) is not None:
                reset |= int(found.group(3), 0) << low
        if named and name not in ("STATUS", "ESTIMATE"):
            expect[f"NYK_{name}_RESET"] = reset
        if name == "HYSTERESIS":
            expect["NYK_HYSTERESIS_RESET"] = int(re.search(r"\((0x[0-9A-Fa-f]+)", fields).group(1), 16)
        if name in ("IRQ_STATUS", "IRQ_ENABLE"):
            expect[f"NYK_{name}_RESET"] = 0

    # Threshold resets, given in a sentence below the map
    sentence = re.search(r"Reset values of THRESHOLD\[0\.\.7\] are (.*?)\(", registers, re.S).group(1)
    values = re.findall(r"0x[0-9A-Fa-f]+", sentence)
    if len(values) != THRESHOLDS:
        raise SystemExit(f"FAIL: found {len(values)} threshold reset values in the specification")
    for e, value in enumerate(values):
        expect[f"NYK_THRESHOLD{e}_RESET"] = int(value, 16)
        expect[f"NYK_THRESHOLD_RESET({e})"] = int(value, 16)
    expect["NYK_THRESHOLD_COUNT"] = THRESHOLDS

    # Events
    all_events = 0
    for bit, event in table_rows(events)[1:]:
        name = event.split()[0]
        expect[f"NYK_IRQ_{name}"] = 1 << int(bit)
        all_events |= 1 << int(bit)
    expect["NYK_IRQ_ALL"] = all_events

    # Counters
    rows = table_rows(counters)[1:]
    for address, counter in rows:
        expect[f"NYK_{counter.split()[0]}"] = int(address, 16)
    expect["NYK_COUNTER_FIRST"] = int(rows[0][0], 16)
    expect["NYK_COUNTER_COUNT"] = len(rows)
    expect["NYK_COUNTER_MAX"] = 0xFFFFFFFF
    return expect


def header_values(names):
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        raise SystemExit("FAIL: no C compiler to evaluate the header")
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "map.c")
        with open(source, "w") as handle:
            handle.write(f'#include <stdio.h>\n#include "{HEADER}"\nint main(void) {{\n')
            for name in names:
                handle.write(f'#ifdef {name.split("(")[0]}\n'
                             f'  printf("%s %lu\\n", "{name}", (unsigned long)({name}));\n'
                             "#endif\n")
            handle.write("  return 0;\n}\n")
        binary = os.path.join(folder, "map")
        build = subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", source, "-o", binary],
                               capture_output=True, text=True)
        if build.returncode != 0:
            raise SystemExit("FAIL: header does not compile\n" + build.stderr[-2000:])
        output = subprocess.run([binary], capture_output=True, text=True, check=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.rsplit(" ", 1)
        values[name] = int(value)
    return values


def main():
    global HEADER
    if len(sys.argv) > 1:
        HEADER = os.path.abspath(sys.argv[1])
    expect = spec_map()
    seen = header_values(sorted(expect))
    errors = 0
    for name in sorted(expect):
        if name not in seen:
            print(f"ERROR {name} is missing from the header")
            errors += 1
        elif seen[name] != expect[name]:
            print(f"ERROR {name} is 0x{seen[name]:X}, the specification gives 0x{expect[name]:X}")
            errors += 1
    print(f"{len(expect)} values checked")
    if len(expect) < 80:
        print("FAIL too few values taken from the specification")
        return 1
    if errors:
        print(f"FAIL {errors} errors")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
