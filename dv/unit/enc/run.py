#!/usr/bin/env python3
"""Build and run the encoder or register testbench in Verilator and check the result."""
import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
HERE = os.path.join(ROOT, "dv", "unit", "enc")
COVERAGE = os.environ.get("NYK_COVERAGE")

ENC_SOURCES = [
    "dv/unit/enc/tb_enc.sv",
    "dv/checkers/nyk_enc_checker.sv",
    "dv/checkers/nyk_ram_checker.sv",
    "dv/checkers/nyk_ram_bind.sv",
    "rtl/nyk_ram_1r1w.v",
    "rtl/nyk_crc16.v",
    "rtl/nyk_scrambler.v",
    "rtl/nyk_code_table.v",
    "rtl/nyk_enc_input.v",
    "rtl/nyk_enc_parity.v",
    "rtl/nyk_enc_fill_table.v",
    "rtl/nyk_enc_rotator.v",
    "rtl/nyk_enc_line.v",
    "rtl/nyk_enc.v",
]

CSR_SOURCES = [
    "dv/unit/enc/tb_csr.sv",
    "dv/checkers/nyk_csr_checker.sv",
    "rtl/nyk_csr_counter.v",
    "rtl/nyk_csr.v",
]


def build(top, sources, work, parameters):
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
               "--top-module", top, "-I" + os.path.join(ROOT, "rtl"),
               "-Mdir", os.path.join(work, "obj"), "-o", "tb"]
    command += [f"-G{name}={value}" for name, value in parameters.items()]
    if COVERAGE:
        command += ["--coverage-line", "--coverage-user"]
    command += [os.path.join(ROOT, source) for source in sources]
    with open(os.path.join(work, "build.log"), "w") as log:
        return subprocess.call(command, stdout=log, stderr=subprocess.STDOUT) == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("bench", choices=["enc", "csr"])
    parser.add_argument("--lift", type=int, default=256)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    name = f"{args.bench}_z{args.lift}_s{args.seed}"
    work = os.path.join(ROOT, "build", "enc", name + ("_cov" if COVERAGE else ""))
    os.makedirs(work, exist_ok=True)
    if args.bench == "enc":
        ok = build("tb_enc", ENC_SOURCES, work, {"LIFT": args.lift, "SEED": args.seed})
    else:
        ok = build("tb_csr", CSR_SOURCES, work, {"SEED": args.seed})
    if not ok:
        print(open(os.path.join(work, "build.log")).read()[-3000:])
        print("FAIL build")
        return 1

    # Every register starts from a random value.
    run_args = [os.path.join(work, "obj", "tb"), "+verilator+rand+reset+2",
                f"+verilator+seed+{args.seed}"]
    if COVERAGE:
        os.makedirs(COVERAGE, exist_ok=True)
        run_args.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, name + '.dat')}")
    run = subprocess.run(run_args, cwd=work, capture_output=True, text=True)
    print(run.stdout[-3000:], run.stderr[-3000:])
    if run.returncode != 0 or "%Error" in run.stdout + run.stderr:
        print("FAIL simulation")
        return 1
    if args.bench == "csr":
        return 0 if "PASS" in run.stdout and "FAIL" not in run.stdout else 1
    return subprocess.call([sys.executable, os.path.join(HERE, "check_enc.py"),
                            os.path.join(work, "enc_trace.txt"), "--lift", str(args.lift)])


if __name__ == "__main__":
    sys.exit(main())
