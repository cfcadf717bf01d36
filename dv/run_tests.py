#!/usr/bin/env python3
"""Run the registered tests and print one summary line."""
import argparse
import glob
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_BENCHES = ("dv/scripts/run_top.py", "dv/unit/run_unit.py", "dv/unit/enc/run.py",
                     "dv/cpr/run_cpr.py", "dv/dm/unit/run.py", "dv/dm/unit/run_rx.py",
                     "dv/dm/loop/run.py", "dv/dm/run_dm.py")


def load_suite(known_failures):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "suite.d", "*.txt"))):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                name, command = [part.strip() for part in line.split("|", 1)]
                tests.append((name, command, name in known_failures))
    return tests


def load_known_failures():
    names = set()
    path = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    names.add(line.split()[0])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-k", "--match", default="", help="run tests whose name contains this")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--coverage", metavar="DIR",
                        help="build the Verilator benches with coverage, write the data to DIR "
                             "and run only the tests that simulate in Verilator")
    parser.add_argument("--all", action="store_true",
                        help="with --coverage, run every test, the others as without coverage")
    args = parser.parse_args()

    known = load_known_failures()
    tests = [t for t in load_suite(known) if args.match in t[0]]
    if args.coverage:
        data = os.path.abspath(args.coverage)
        if os.path.isdir(data):
            shutil.rmtree(data)
        os.makedirs(data)
        os.environ["NYK_COVERAGE"] = data
        if not args.all:
            tests = [t for t in tests if any(bench in t[1] for bench in VERILATOR_BENCHES)
                     and "--simulator second" not in t[1]]
    if not tests:
        print("no test matched")
        return 1

    log_dir = os.path.join(os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build")), "test_logs")
    os.makedirs(log_dir, exist_ok=True)
    passed = failed = expected_fail = 0
    running = []
    pending = list(tests)
    results = []

    def launch(test):
        name, command, is_known = test
        log = open(os.path.join(log_dir, name + ".log"), "w")
        proc = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=log,
                                stderr=subprocess.STDOUT)
        return (test, proc, log, time.time())

    while pending or running:
        while pending and len(running) < args.jobs:
            running.append(launch(pending.pop(0)))
        time.sleep(0.2)
        for item in list(running):
            test, proc, log, start = item
            code = proc.poll()
            if code is None and time.time() - start > args.timeout:
                proc.kill()
                code = proc.wait()
                code = code if code else 124
            if code is None:
                continue
            log.close()
            running.remove(item)
            name, _, is_known = test
            elapsed = time.time() - start
            if code == 0:
                status = "PASS"
                passed += 1
            elif is_known:
                status = "KNOWN-FAIL"
                expected_fail += 1
            else:
                status = "FAIL"
                failed += 1
            results.append(name)
            print(f"{status:10s} {name} ({elapsed:.1f} s)", flush=True)
            if status == "FAIL":
                with open(os.path.join(log_dir, name + ".log")) as handle:
                    tail = handle.read().splitlines()[-25:]
                for line in tail:
                    print("    " + line)

    print(f"known failures listed: {expected_fail}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
