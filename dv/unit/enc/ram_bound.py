#!/usr/bin/env python3
"""Show that the RAM wrapper checker passes in-range accesses and stops on one past the end."""
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
SOURCES = ["dv/unit/enc/tb_ram.sv", "rtl/nyk_ram_1r1w.v", "dv/checkers/nyk_ram_checker.sv",
           "dv/checkers/nyk_ram_bind.sv"]
DEPTH = 48

# name, last read, last write, assertion that must stop the run (None: must pass)
CASES = [
    ("in_range", DEPTH - 1, DEPTH - 1, None),
    ("read_past_end", DEPTH, DEPTH - 1, "a_read_in_range"),
    ("write_past_end", DEPTH - 1, DEPTH, "a_write_in_range"),
]


def run(name, last_read, last_write):
    work = os.path.join(ROOT, "build", "enc", f"ram_{name}")
    os.makedirs(work, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--top-module", "tb_ram", "-I" + os.path.join(ROOT, "rtl"),
               "-Mdir", os.path.join(work, "obj"), "-o", "tb", f"-GDEPTH={DEPTH}",
               f"-GLAST_READ={last_read}", f"-GLAST_WRITE={last_write}"]
    command += [os.path.join(ROOT, source) for source in SOURCES]
    build = subprocess.run(command, capture_output=True, text=True)
    if build.returncode != 0:
        print(build.stdout[-2000:], build.stderr[-2000:])
        return None
    result = subprocess.run([os.path.join(work, "obj", "tb")], cwd=work, capture_output=True,
                            text=True)
    return result.returncode, result.stdout + result.stderr


def main():
    failures = 0
    for name, last_read, last_write, assertion in CASES:
        outcome = run(name, last_read, last_write)
        if outcome is None:
            print(f"FAIL {name}: build failed")
            failures += 1
            continue
        code, output = outcome
        stopped = code != 0 or "%Error" in output
        if assertion is None:
            good = not stopped and "DONE" in output
        else:
            good = stopped and assertion in output
        print(f"{'PASS' if good else 'FAIL'} {name}")
        if not good:
            print(output[-1500:])
            failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
