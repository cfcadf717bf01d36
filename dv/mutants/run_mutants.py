#!/usr/bin/env python3
"""Run the mutant table: each fault against its test, and the proof of every row listed as proved."""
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
PROVE = os.path.join(HERE, "equivalence", "prove.sh")
BLOCKS = ("codec", "cpr", "dm")
WAIVED_PER_BLOCK = 2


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


def read_survivors():
    """Each line is an id, proved or waived, and the reason."""
    survivors = {}
    for mutant, text in read_list("known_survivors.txt").items():
        kind, _, reason = text.partition(" ")
        if kind not in ("proved", "waived") or not reason:
            sys.exit(f"known_survivors.txt: {mutant} must be 'proved' or 'waived' with a reason")
        survivors[mutant] = (kind, reason)
    return survivors


def block_of(unit):
    if unit.startswith("nyk_cpr_"):
        return "cpr"
    if unit.startswith("nyk_dm_"):
        return "dm"
    return "codec"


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


def run_group(command, cwd, timeout, env=None):
    """Run a command in its own process group; stop the whole group on a time-out."""
    process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, env=env, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, output


def run_one(row, command, timeout):
    target = os.path.join(WORK, row["id"])
    copy_tree(target)
    path = os.path.join(target, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line-gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    top, file_list = {"cpr": ("nyk_cpr", "rtl/nyk_cpr.f"), "dm": ("nyk_dm", "rtl/nyk_dm.f"),
                      "codec": ("nyk_fec", "rtl/nyk_fec_z32.f")}[block_of(row["unit"])]
    lint = subprocess.run(f"verilator --lint-only -Wno-fatal --top-module {top} -f {file_list}",
                          shell=True, cwd=target, capture_output=True, text=True)
    if lint.returncode != 0:
        return "no-build", lint.stderr[-400:]

    # Elaborate as synthesis does. A loop that never ends or a select outside
    # its vector passes the simulator's lint but fails here, and its
    # simulation can run out of memory instead of failing a check.
    try:
        elaboration = subprocess.run(["yosys", "-p", f"read_slang --top {top} -f {file_list}"],
                                     cwd=target, capture_output=True, text=True, timeout=300)
    except subprocess.TimeoutExpired:
        return "no-build", "elaboration did not finish"
    if elaboration.returncode != 0:
        errors = [line for line in (elaboration.stdout + elaboration.stderr).splitlines()
                  if "error" in line.lower()]
        return "no-build", "\n".join(errors)[-400:]

    # Build in the copy, because a build folder named by the caller would be shared by every mutant.
    env = dict(os.environ, NYK_BUILD_DIR=os.path.join(target, "build"), TMPDIR="/tmp")
    returncode, output = run_group(command, target, timeout, env)
    if returncode is None:
        return "timeout", ""
    with open(os.path.join(target, "mutant.log"), "w") as handle:
        handle.write(output)
    if returncode == 0:
        return "survived", ""
    if "BUILD FAILED" in output or "%Error" in output and "Exiting due to" in output:
        return "no-build", output[-400:]
    return "killed", ""


def prove_one(mutant, timeout):
    returncode, output = run_group(f"bash {PROVE} {mutant}", ROOT, timeout)
    if returncode is None:
        return "timeout", "proof did not finish"
    lines = [line for line in output.splitlines() if line.startswith(mutant + " ")]
    if returncode != 0 or not lines or any(line.split()[2:3] != ["PASS"] for line in lines):
        return "fail", "\n".join(lines) or output[-400:]
    return "pass", "\n".join(lines)


def verdict(row, result, proof, survivors):
    """The row's outcome, and whether it leaves the table unresolved."""
    status, detail = result
    listed = survivors.get(row["id"])
    if status == "killed":
        if listed:
            return "killed, but listed as " + listed[0], True
        return "killed", False
    if status != "survived":
        return status, True
    if listed is None:
        return "survived", True
    if listed[0] == "waived":
        return "waived", False
    proof_status, proof_detail = proof
    if proof_status == "pass":
        return "proved equivalent", False
    return f"survived, proof {proof_status}", True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--proof-timeout", type=int, default=1800)
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--test", default="", help="run this suite test instead of each row's own")
    parser.add_argument("--no-proofs", action="store_true", help="run the tests only")
    args = parser.parse_args()

    with open(os.path.join(HERE, "mutants.csv")) as handle:
        rows = list(csv.DictReader(handle))
    enabled = read_list("enabled_units.txt")
    survivors = read_survivors()
    unknown = sorted(set(survivors) - {row["id"] for row in rows})
    if unknown:
        sys.exit("known_survivors.txt lists rows that are not in the table: " + " ".join(unknown))
    commands = suite_commands()
    chosen = [row for row in rows if args.all or row["unit"] in enabled]
    skipped = len(rows) - len(chosen)
    if args.only:
        chosen = [row for row in chosen if row["id"] in args.only.split(",")]
    if args.test:
        chosen = [dict(row, test=args.test) for row in chosen]
    os.makedirs(WORK, exist_ok=True)

    # The proofs take longest, so they start first.
    results = {}
    proofs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        if not args.no_proofs:
            for row in chosen:
                if survivors.get(row["id"], ("",))[0] == "proved":
                    futures[pool.submit(prove_one, row["id"], args.proof_timeout)] = ("proof", row["id"])
        for row in chosen:
            if row["test"] not in commands:
                results[row["id"]] = ("no-test", f"test {row['test']!r} not registered")
                continue
            futures[pool.submit(run_one, row, commands[row["test"]], args.timeout)] = ("test", row["id"])
        for future in concurrent.futures.as_completed(futures):
            kind, mutant = futures[future]
            (proofs if kind == "proof" else results)[mutant] = future.result()

    counts = {block: {} for block in BLOCKS}
    unresolved = 0
    for row in chosen:
        proof = proofs.get(row["id"], ("not run", "proofs not run (--no-proofs)"))
        outcome, bad = verdict(row, results[row["id"]], proof, survivors)
        block = block_of(row["unit"])
        counts[block][outcome] = counts[block].get(outcome, 0) + 1
        unresolved += bad
        print(f"{row['id']} {row['unit']:15s} {outcome:20s} {row['file']}:{row['line']}  [{row['test']}]")
        detail = results[row["id"]][1] if results[row["id"]][0] != "survived" else proof[1]
        if bad and detail:
            print("    " + detail.replace("\n", "\n    "))

    print()
    for block in BLOCKS:
        tally = counts[block]
        total = sum(tally.values())
        if total == 0:
            continue
        waived = tally.get("waived", 0)
        if waived > WAIVED_PER_BLOCK:
            print(f"mutants {block}: {waived} rows waived, more than {WAIVED_PER_BLOCK}")
            unresolved += 1
        left = total - tally.get("killed", 0) - tally.get("proved equivalent", 0) - waived
        print(f"mutants {block}: {total} row{'s' if total != 1 else ''}, {tally.get('killed', 0)} killed, "
              f"{tally.get('proved equivalent', 0)} proved equivalent, {waived} waived, {left} unresolved")
    total = len(chosen)
    killed = sum(tally.get("killed", 0) for tally in counts.values())
    proved = sum(tally.get("proved equivalent", 0) for tally in counts.values())
    waived = sum(tally.get("waived", 0) for tally in counts.values())
    print(f"mutants: {total} rows run, {killed} killed, {proved} proved equivalent, {waived} waived, "
          f"{total - killed - proved - waived} unresolved; rows of units not enabled: {skipped}")
    return 1 if unresolved else 0


if __name__ == "__main__":
    sys.exit(main())
