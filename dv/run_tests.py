#!/usr/bin/env python3
"""Run the registered tests and print one summary line."""
import argparse
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN_FAILURES = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
DURATIONS = os.path.join(ROOT, "dv", "tests", "durations.txt")
DEFAULT_DURATION = 60.0  # seconds, for a test with no recorded time
VERILATOR_BENCHES = ("dv/scripts/run_top.py", "dv/unit/run_unit.py", "dv/unit/enc/run.py",
                     "dv/cpr/run_cpr.py", "dv/dm/unit/run.py", "dv/dm/unit/run_rx.py",
                     "dv/dm/loop/run.py", "dv/dm/run_dm.py")
CHECK_NAME = r"[a-z][a-z0-9_]*"
PLAN_LINE = re.compile(rf"CHECK-PLAN((?: {CHECK_NAME})+)")
RESULT_LINE = re.compile(rf"CHECK ({CHECK_NAME}) (PASS|FAIL)(?: (.*))?")
END_LINE = "CHECK-END"
EXCUSED = re.compile(rf"{CHECK_NAME}(?:,{CHECK_NAME})*")


class KnownFailure:
    def __init__(self, checks, reason, error=None):
        self.checks = checks
        self.reason = reason
        self.error = error


def load_suite(known_failures):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "suite.d", "*.txt"))):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                name, command = [part.strip() for part in line.split("|", 1)]
                tests.append((name, command, known_failures.get(name)))
    return tests


def parse_known_failures(lines):
    """Entries by test name. A malformed or repeated entry is kept with its error,
    so that its test fails instead of being excused."""
    entries = {}
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        name = fields[0]
        if name in entries:
            entries[name] = KnownFailure(set(), "", f"listed twice in known_failures.txt "
                                                     f"(line {number})")
        elif len(fields) < 3 or not EXCUSED.fullmatch(fields[1]):
            entries[name] = KnownFailure(set(), "", f"known_failures.txt line {number} does not "
                                                     "give the excused checks and a reason")
        else:
            entries[name] = KnownFailure(set(fields[1].split(",")), fields[2])
    return entries


def load_known_failures():
    if not os.path.exists(KNOWN_FAILURES):
        return {}
    with open(KNOWN_FAILURES) as handle:
        return parse_known_failures(handle.readlines())


def read_checks(text):
    """The planned checks, the reported results and every breach of the format."""
    plan = None
    results = {}
    ended = False
    problems = []
    for line in text.splitlines():
        if not (line.startswith("CHECK ") or line.startswith("CHECK-")):
            continue
        plan_match = PLAN_LINE.fullmatch(line)
        result_match = RESULT_LINE.fullmatch(line)
        if ended:
            problems.append(f"result line after {END_LINE}: {line}")
        elif plan_match:
            if plan is not None:
                problems.append("more than one CHECK-PLAN line")
            plan = plan_match.group(1).split()
        elif result_match:
            name, outcome, detail = result_match.groups()
            if plan is None:
                problems.append(f"check {name} reported before CHECK-PLAN")
            elif name not in plan:
                problems.append(f"check {name} reported but not planned")
            if name in results:
                problems.append(f"check {name} reported twice")
            results[name] = (outcome, detail or "")
        elif line == END_LINE:
            ended = True
        else:
            problems.append(f"unparsable result line: {line}")
    if plan is None:
        problems.append("no CHECK-PLAN line")
    else:
        missing = [name for name in plan if name not in results]
        if missing:
            problems.append("checks not reported: " + ", ".join(missing))
    if not ended:
        problems.append(f"no {END_LINE} line, the run did not complete")
    return plan or [], results, problems


def classify(code, timed_out, text, entry):
    """Status of a listed test and the lines that explain it.

    The test is a known failure only when it ran to its end with exit code 1,
    reported every planned check in the format of read_checks, and the failed
    checks are exactly the excused ones. Everything else is a FAIL, an excused
    check that passed included, so that the list is mended."""
    if entry.error:
        return "FAIL", [entry.error]
    if timed_out:
        return "FAIL", ["time-out"]
    reasons = []
    plan, results, problems = read_checks(text)
    reasons += problems
    if code not in (0, 1):
        reasons.append(f"exit code {code}, the run did not complete")
    unknown = sorted(entry.checks - set(plan))
    if plan and unknown:
        reasons.append("excused checks not planned by the run: " + ", ".join(unknown))
    failed = [name for name, (outcome, _) in results.items() if outcome == "FAIL"]
    for name in failed:
        if name not in entry.checks:
            detail = results[name][1]
            reasons.append(f"check {name} failed" + (f": {detail}" if detail else ""))
    for name in sorted(entry.checks & set(plan)):
        if name in results and results[name][0] == "PASS":
            reasons.append(f"excused check {name} passed, so the entry in "
                           "dv/tests/known_failures.txt must be removed or narrowed")
    if code == 0 and failed:
        reasons.append("exit code 0 although checks failed")
    if reasons:
        return "FAIL", reasons
    notes = [f"excused {name}: {results[name][1]}" for name in sorted(entry.checks)]
    notes.append("passed: " + " ".join(name for name in plan if name not in entry.checks))
    return "KNOWN-FAIL", notes


def load_durations():
    durations = {}
    if os.path.exists(DURATIONS):
        with open(DURATIONS) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, seconds = line.split()
                    durations[name] = float(seconds)
    return durations


def stop(proc):
    """Kill a test with its whole process group, so no simulator keeps running."""
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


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
    suite = load_suite(known)
    stale = sorted(set(known) - {t[0] for t in suite})
    tests = [t for t in suite if args.match in t[0]]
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
    # The longest tests start first, so that no long test is left to run
    # alone at the end.
    durations = load_durations()
    pending = sorted(tests, key=lambda test: -durations.get(test[0], DEFAULT_DURATION))

    def launch(test):
        name, command, entry = test
        log = open(os.path.join(log_dir, name + ".log"), "w")
        proc = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=log,
                                stderr=subprocess.STDOUT, start_new_session=True)
        return (test, proc, log, time.time())

    try:
        while pending or running:
            while pending and len(running) < args.jobs:
                running.append(launch(pending.pop(0)))
            time.sleep(0.2)
            for item in list(running):
                test, proc, log, start = item
                code = proc.poll()
                timed_out = False
                if code is None and time.time() - start > args.timeout:
                    stop(proc)
                    code = proc.wait()
                    timed_out = True
                if code is None:
                    continue
                log.close()
                running.remove(item)
                name, _, entry = test
                elapsed = time.time() - start
                with open(os.path.join(log_dir, name + ".log"), errors="replace") as handle:
                    text = handle.read()
                notes = []
                if entry is not None:
                    status, notes = classify(code, timed_out, text, entry)
                elif code == 0 and not timed_out:
                    status = "PASS"
                else:
                    status = "FAIL"
                    if timed_out:
                        notes = ["time-out"]
                if status == "PASS":
                    passed += 1
                elif status == "KNOWN-FAIL":
                    expected_fail += 1
                else:
                    failed += 1
                print(f"{status:10s} {name} ({elapsed:.1f} s)", flush=True)
                for line in notes:
                    print("    " + line)
                if status == "FAIL":
                    for line in text.splitlines()[-25:]:
                        print("    " + line)
    except KeyboardInterrupt:
        # The tests run in sessions of their own, so an interrupt does not reach them.
        for _, proc, _, _ in running:
            stop(proc)
        raise

    for name in stale:
        print(f"known failure listed for no test in the suite: {name}")
    print(f"known failures listed: {expected_fail}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
