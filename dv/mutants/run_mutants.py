#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of the tree and run the test that should catch it."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
WORK = os.path.join(ROOT, "build", "mutants")


def read_list(name):
    path = os.path.join(HERE, name)
    entries = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    key, _, reason = line.partition(" ")
                    entries[key] = reason.strip()
    return entries


def suite_commands():
    commands = {}
    folder = os.path.join(ROOT, "dv", "tests", "suite.d")
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".txt"):
            continue
        with open(os.path.join(folder, name)) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    test, command = [part.strip() for part in line.split("|", 1)]
                    commands[test] = command
    return commands


def copy_tree(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    files = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                           cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
    for rel in files:
        source = os.path.join(ROOT, rel)
        if not os.path.isfile(source):
            continue
        destination = os.path.join(target, rel)
        os.makedirs(os.path.dirname(destination), exist_ok=True)
        shutil.copy2(source, destination)


def run_one(row, command, timeout):
    target = os.path.join(WORK, row["id"])
    copy_tree(target)
    path = os.path.join(target, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "line-gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    if row["unit"].startswith("nyk_cpr_"):
        top, file_list = "nyk_cpr", "rtl/nyk_cpr.f"
    elif row["unit"].startswith("nyk_dm_"):
        top, file_list = "nyk_dm", "rtl/nyk_dm.f"
    else:
        top, file_list = "nyk_fec", "rtl/nyk_fec_z32.f"
    lint = subprocess.run(f"verilator --lint-only -Wno-fatal --top-module {top} -f {file_list}",
                          shell=True, cwd=target, capture_output=True, text=True)
    if lint.returncode != 0:
        return row["id"], "no-build", lint.stderr[-400:]

    # Elaborate as synthesis does. A loop that never ends or a select outside
    # its vector passes the simulator's lint but fails here, and its
    # simulation can run out of memory instead of failing a check.
    try:
        elaboration = subprocess.run(["yosys", "-p", f"read_slang --top {top} -f {file_list}"],
                                     cwd=target, capture_output=True, text=True, timeout=300)
    except subprocess.TimeoutExpired:
        return row["id"], "no-build", "elaboration did not finish"
    if elaboration.returncode != 0:
        errors = [line for line in (elaboration.stdout + elaboration.stderr).splitlines()
                  if "error" in line.lower()]
        return row["id"], "no-build", "\n".join(errors)[-400:]

    # Build in the copy, because a build folder named by the caller would be shared by every mutant.
    env = dict(os.environ, NYK_BUILD_DIR=os.path.join(target, "build"), TMPDIR="/tmp")
    # Stop the whole process group on a time-out, so that no simulation is left running.
    process = subprocess.Popen(command, shell=True, cwd=target, stdout=subprocess.PIPE,
                               stderr=subprocess.PIPE, text=True, env=env, start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return row["id"], "timeout", ""
    output = stdout + stderr
    with open(os.path.join(target, "mutant.log"), "w") as handle:
        handle.write(output)
    if process.returncode == 0:
        return row["id"], "survived", ""
    if "BUILD FAILED" in output or "%Error" in output and "Exiting due to" in output:
        return row["id"], "no-build", output[-400:]
    return row["id"], "killed", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--test", default="", help="run this suite test instead of each row's own")
    args = parser.parse_args()

    with open(os.path.join(HERE, "mutants.csv")) as handle:
        rows = list(csv.DictReader(handle))
    enabled = read_list("enabled_units.txt")
    survivors_listed = read_list("known_survivors.txt")
    commands = suite_commands()
    chosen = [row for row in rows if args.all or row["unit"] in enabled]
    if args.only:
        chosen = [row for row in chosen if row["id"] in args.only.split(",")]
    if args.test:
        chosen = [dict(row, test=args.test) for row in chosen]
    os.makedirs(WORK, exist_ok=True)

    failures = 0
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in chosen:
            if row["test"] not in commands:
                results[row["id"]] = ("no-test", f"test {row['test']!r} not registered")
                continue
            futures[pool.submit(run_one, row, commands[row["test"]], args.timeout)] = row
        for future in concurrent.futures.as_completed(futures):
            mutant, status, detail = future.result()
            results[mutant] = (status, detail)

    for row in chosen:
        status, detail = results[row["id"]]
        listed = row["id"] in survivors_listed
        bad = status != "killed" and not listed
        failures += bad
        note = " (listed)" if listed and status != "killed" else ""
        print(f"{row['id']} {row['unit']:9s} {status}{note}  {row['file']}:{row['line']}  [{row['test']}]")
        if bad and detail:
            print("    " + detail.replace("\n", "\n    "))
    killed = sum(1 for status, _ in results.values() if status == "killed")
    print(f"mutants: {killed} killed of {len(chosen)} run")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
