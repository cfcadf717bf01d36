#!/usr/bin/env python3
"""Build the shaped loop bench of the codec in Verilator and run one case."""
import argparse
import fcntl
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
HERE = os.path.join(ROOT, "dv", "unit", "shape")
# The loop bench builds the whole codec at four sizes, so it runs without
# coverage even in a coverage run: the top-level shaped cases count the same
# lines at a fraction of the time.
COVERAGE = None


def file_list(path):
    """Source files of a file list, nested lists included, without its options."""
    out = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("+") or line.startswith("//"):
                continue
            if line.startswith("-f "):
                out += file_list(line[3:].strip())
            else:
                out.append(os.path.join(ROOT, line))
    return out


def build(lift):
    work = os.path.join(ROOT, "build", "shape", f"loop_z{lift}" + ("_cov" if COVERAGE else ""))
    os.makedirs(work, exist_ok=True)
    binary = os.path.join(work, "obj", "tb")
    sources = (file_list("rtl/nyk_fec.f") + file_list("dv/checkers/nyk_checkers.f")
               + [os.path.join(HERE, "tb_nyk_shape_loop.sv")])
    inputs = sources + [os.path.join(ROOT, "rtl", "nyk_defs.vh"), os.path.abspath(__file__)]
    with open(os.path.join(work, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = max(os.stat(path).st_mtime_ns for path in inputs)
        if os.path.exists(binary) and os.stat(binary).st_mtime_ns >= newest:
            return work
        command = ["verilator", "--binary", "--timing", "--assert", "-j", "4", "-Wno-fatal",
                   "-Wno-lint", "-Wno-style", "--top-module", "tb_nyk_shape_loop",
                   f"-GLIFT={lift}", f"+define+NYK_LIFT={lift}", "-I" + os.path.join(ROOT, "rtl"),
                   "--Mdir", os.path.join(work, "obj"), "-o", "tb"] + sources
        if COVERAGE:
            command += ["--coverage-line", "--coverage-user"]
        with open(os.path.join(work, "build.log"), "w") as log:
            if subprocess.call(command, stdout=log, stderr=subprocess.STDOUT) != 0:
                print(open(os.path.join(work, "build.log")).read()[-3000:])
                raise SystemExit("FAIL build")
        # The binary is dated by the sources it was built from, so an edit
        # made during the build is picked up by the next run.
        os.utime(binary, ns=(newest, newest))
    return work


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lift", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=40)
    parser.add_argument("--prior", type=int, default=3)
    parser.add_argument("--magnitude", type=int, default=7)
    parser.add_argument("--weak", type=int, default=16)
    parser.add_argument("--forced", type=int, default=-1)
    parser.add_argument("--switch", type=int, default=-1)
    parser.add_argument("--lose", type=int, default=0)
    parser.add_argument("--need-overlap", type=int, default=0)
    args = parser.parse_args()
    work = build(args.lift)
    command = [os.path.join(work, "obj", "tb"), f"+frames={args.frames}", f"+prior={args.prior}",
               f"+magnitude={args.magnitude}", f"+weak={args.weak}", f"+forced={args.forced}",
               f"+seed={args.seed}", f"+switch={args.switch}", f"+lose={args.lose}",
               f"+need_overlap={args.need_overlap}", "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
    if COVERAGE:
        os.makedirs(COVERAGE, exist_ok=True)
        name = f"shape_loop_z{args.lift}_s{args.seed}.dat"
        command.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, name)}")
    run = subprocess.run(command, cwd=work, capture_output=True, text=True)
    print(run.stdout[-4000:], run.stderr[-3000:])
    text = run.stdout + run.stderr
    if run.returncode != 0 or "%Error" in text or "PASS" not in run.stdout:
        print("FAIL")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
