#!/usr/bin/env python3
"""Plant deliberate test bugs in a copy of the tree and check that the suite
runner of the copy fails a listed known failure on each of them."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.environ.get("NYK_BUILD_DIR", os.path.join(ROOT, "build"))
LISTED = "cpr_corner_200k_plus5"
UNLISTED = "cpr_corner_200k_0"

# name: (what the deliberate test bug is, edits of the copy as (file, old, new),
#        test run, extra runner options, status expected, words expected in the reasons)
PLANTS = {
    "baseline": (
        "no bug, the listed corner fails its acquisition check only",
        [], LISTED, [], "KNOWN-FAIL", "excused acquisition"),
    "model": (
        "the model's frequency loop closes every 65 valid cycles instead of 64",
        [("model/cpr/datapath.py", "LOOP_INTERVAL = 64\n", "LOOP_INTERVAL = 65\n")],
        LISTED, [], "FAIL", "check model failed"),
    "assertion": (
        "the fixed-latency assertion of the bound checker is inverted",
        [("dv/checkers/nyk_cpr_checker.sv", "m_sym_valid == valid_line[LATENCY-1])",
          "m_sym_valid != valid_line[LATENCY-1])")],
        LISTED, [], "FAIL", "check simulation failed"),
    "tb_result": (
        "the testbench starts its error count at 1, so TB_RESULT reports an error",
        [("dv/cpr/tb/nyk_cpr_tb.sv", "int              errors = 0;",
          "int              errors = 1;")],
        LISTED, [], "FAIL", "check simulation failed"),
    "sim_timeout": (
        "the case gives the simulation 1 s and a hundred times its length, so it needs "
        "far more",
        [("dv/tests/cases/cpr_corner_200k_plus5.json", '"seed": 302,',
          '"seed": 302,\n "timeout": 1,'),
         ("dv/tests/cases/cpr_corner_200k_plus5.json", '"cycles": 30000,',
          '"cycles": 3000000,')],
        LISTED, [], "FAIL", "check simulation failed: time-out"),
    "runner_timeout": (
        "the suite runner gives the test 2 s, and the case is a hundred times its length",
        [("dv/tests/cases/cpr_corner_200k_plus5.json", '"cycles": 30000,',
          '"cycles": 3000000,')],
        LISTED, ["--timeout", "2"], "FAIL", "time-out"),
    "crash": (
        "the target checks read a run folder that does not exist, so the runner crashes",
        [("dv/cpr/cpr_targets.py", "    run = Run(folder)\n", "    run = Run(folder + '.gone')\n")],
        LISTED, [], "FAIL", "the run did not complete"),
    "excused_passes": (
        "the corner at 0 MHz, which acquires in time, is listed for its acquisition",
        [("dv/tests/known_failures.txt", None,
          f"{UNLISTED} acquisition deliberate test entry for a check that passes\n")],
        UNLISTED, [], "FAIL", "excused check acquisition passed"),
}


def tracked_files():
    """Files of the tree, from git where there is one."""
    result = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode == 0 and result.stdout.strip():
        return [name for name in result.stdout.split("\n") if name]
    files = []
    for folder, subfolders, names in os.walk(ROOT):
        subfolders[:] = [s for s in subfolders if s not in (".git", "build")]
        files += [os.path.relpath(os.path.join(folder, n), ROOT) for n in names]
    return files


def copy_tree(target):
    if os.path.isdir(target):
        shutil.rmtree(target)
    for name in tracked_files():
        source = os.path.join(ROOT, name)
        if not os.path.isfile(source):
            continue
        destination = os.path.join(target, name)
        os.makedirs(os.path.dirname(destination), exist_ok=True)
        shutil.copy2(source, destination)


def plant(tree, edits):
    """Apply the edits to the copy, or give why one does not apply."""
    for name, old, new in edits:
        path = os.path.join(tree, name)
        with open(path) as handle:
            text = handle.read()
        if old is None:
            text += new
        elif text.count(old) != 1:
            return f"{name}: the text to change is found {text.count(old)} times"
        else:
            text = text.replace(old, new)
        with open(path, "w") as handle:
            handle.write(text)
    return None


def restore(tree, edits):
    for name, _, _ in edits:
        shutil.copy2(os.path.join(ROOT, name), os.path.join(tree, name))


def run_suite(tree, build, test, options):
    """The copy's suite runner on one test, with the copy's own build folder and
    without coverage, so that no planted run adds to the project's data."""
    env = dict(os.environ, NYK_BUILD_DIR=build, TMPDIR="/tmp")
    env.pop("NYK_COVERAGE", None)
    command = [sys.executable, os.path.join(tree, "dv", "run_tests.py"), "-k", test] + options
    result = subprocess.run(command, cwd=tree, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    return result.returncode, result.stdout


def judge(test, code, output, status, words):
    """Whether the copy's runner printed the expected status, reason and summary."""
    lines = output.splitlines()
    found = [line.split()[0] for line in lines if re.match(rf"\S+ +{re.escape(test)} \(", line)]
    summary = "0 passed, 0 failed" if status == "KNOWN-FAIL" else "0 passed, 1 failed"
    problems = []
    if found != [status]:
        problems.append(f"status {found}, expected {status}")
    if not any(words in line for line in lines):
        problems.append(f"no line with '{words}'")
    if summary not in lines:
        problems.append(f"no summary line '{summary}'")
    if code != (0 if status == "KNOWN-FAIL" else 1):
        problems.append(f"runner exit code {code}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("plants", nargs="+", choices=sorted(PLANTS))
    args = parser.parse_args()

    # The planted runs lean on a real entry, so a mended corner needs a new listed test here.
    with open(os.path.join(ROOT, "dv", "tests", "known_failures.txt")) as handle:
        listed = [line.split()[:2] for line in handle if line.strip() and line[0] != "#"]
    if [LISTED, "acquisition"] not in listed:
        print(f"FAIL: {LISTED} is not listed for its acquisition check")
        return 1

    folder = os.path.join(BUILD, "planted_known_failure", "_".join(args.plants))
    tree = os.path.join(folder, "tree")
    build = os.path.join(folder, "build")
    copy_tree(tree)
    missed = []
    for name in args.plants:
        description, edits, test, options, status, words = PLANTS[name]
        print(f"== {name}: {description}", flush=True)
        problem = plant(tree, edits)
        if problem:
            print(f"   FAIL: deliberate test bug not applied, {problem}")
            missed.append(name)
            restore(tree, edits)
            continue
        start = time.time()
        code, output = run_suite(tree, build, test, options)
        restore(tree, edits)
        for line in output.splitlines():
            print("   | " + line)
        problems = judge(test, code, output, status, words)
        if problems:
            print(f"   FAIL: {'; '.join(problems)}")
            missed.append(name)
        else:
            print(f"   as expected: {status} ({time.time() - start:.0f} s)")
        sys.stdout.flush()

    if missed:
        print("FAIL: not judged as expected: " + ", ".join(missed))
        return 1
    print(f"PASS: {len(args.plants)} planted runs judged as expected")
    return 0


if __name__ == "__main__":
    sys.exit(main())
