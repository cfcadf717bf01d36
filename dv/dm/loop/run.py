#!/usr/bin/env python3
"""Build the loopback or register bench of nyk_dm and run one case."""
import argparse
import fcntl
import hashlib
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
BUILD_ROOT = os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build"))
COVERAGE = os.environ.get("NYK_COVERAGE")
BENCHES = {"loop": "tb_nyk_dm_loop", "registers": "tb_nyk_dm_registers"}
LISTS = ("rtl/nyk_dm.f", "dv/checkers/nyk_dm_checkers.f")


def listed_files(path):
    """Every source a file list names, nested lists included."""
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("//") or words[0].startswith("+"):
                continue
            if words[0] == "-f":
                files += listed_files(words[1])
            else:
                files.append(words[0])
    return files


def build(bench, lift):
    top = BENCHES[bench]
    sources = [f for path in LISTS for f in listed_files(path)]
    sources += ["rtl/nyk_defs.vh", os.path.relpath(os.path.join(HERE, top + ".sv"), ROOT)]
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
               "--x-assign", "unique", "--x-initial", "unique",
               "-Wno-fatal", "-Wno-lint", "-Wno-style", f"-DNYK_LIFT={lift}",
               "--top-module", top]
    if COVERAGE:
        command += ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "2000",
                    "-MAKEFLAGS", "OPT_FAST=-O1"]
    for path in LISTS:
        command += ["-f", path]
    command.append(sources[-1])

    digest = hashlib.sha256(" ".join(command).encode())
    for source in sources + [os.path.relpath(__file__, ROOT)]:
        with open(os.path.join(ROOT, source), "rb") as handle:
            digest.update(handle.read())
    folder = os.path.join(BUILD_ROOT, "dm_loop", f"{bench}_z{lift}_{digest.hexdigest()[:12]}")
    binary = os.path.join(folder, "obj", top)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(binary):
            return binary, folder
        command += ["--Mdir", os.path.join(folder, "obj"), "-o", top]
        log_path = os.path.join(folder, "build.log")
        try:
            with open(log_path, "w") as log:
                code = subprocess.call(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       timeout=900)
        except (OSError, subprocess.TimeoutExpired) as error:
            raise SystemExit(f"FAIL: build of {top} did not finish: {error}")
        if code != 0 or not os.path.exists(binary):
            with open(log_path) as log:
                print(log.read()[-4000:])
            raise SystemExit(f"FAIL: build of {top} failed")
    return binary, folder


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("bench", choices=sorted(BENCHES))
    parser.add_argument("--lift", type=int, default=256)
    parser.add_argument("--name", required=True, help="case name, for the run folder and coverage")
    parser.add_argument("plusargs", nargs="*", help="settings of the bench, as name=value")
    args = parser.parse_intermixed_args()

    binary, folder = build(args.bench, args.lift)
    run_dir = os.path.join(folder, "runs", args.name)
    os.makedirs(run_dir, exist_ok=True)
    command = [binary] + ["+" + item for item in args.plusargs]
    if COVERAGE:
        os.makedirs(COVERAGE, exist_ok=True)
        command.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, 'dm_' + args.name + '.dat')}")
    try:
        result = subprocess.run(command, cwd=run_dir, capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        raise SystemExit(f"FAIL: {args.name} timed out")
    output = result.stdout + result.stderr
    with open(os.path.join(run_dir, "sim.log"), "w") as log:
        log.write(output)
    lines = output.splitlines()
    print("\n".join(lines[-15:]))
    passed = result.returncode == 0 and "PASS" in lines and "%Error" not in output
    print(f"{'PASS' if passed else 'FAIL'}: {args.name}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
