#!/usr/bin/env bash
# Equivalence proofs of the surviving mutants.
set -u

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
HERE="$ROOT/dv/mutants/equivalence"
WORK="$ROOT/build/equiv"
PARALLEL=1  # mutants proved at once

usage() {
  echo "usage: prove.sh [-j mutants at once] [mutant ...]" >&2
  exit 2
}
while getopts j: option; do
  case $option in
    j) PARALLEL=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ $PARALLEL =~ ^[1-9][0-9]*$ ]] || usage
MUTANTS="${*:-$(cd "$HERE" && ls -d M*)}"

# STAGING
# Every mutant gets the original RTL as gold and a mutated copy as gate. The
# gate copy renames the unit so that a miter can hold both.
stage() {
  local id=$1 dir=$WORK/$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$ROOT/rtl" "$dir/rtl_gold"
  cp -r "$ROOT/rtl" "$dir/rtl_gate"
  cp "$HERE/$id"/* "$dir/"
  # The buffer miters share one wrapper, and several miters the free-data RAM
  if grep -q buf_miter.sv "$HERE/$id"/*.sby 2>/dev/null; then
    cp "$HERE/buf_miter/buf_miter.sv" "$dir/"
  fi
  if grep -q ram_free.v "$HERE/$id"/*.sby 2>/dev/null; then
    cp "$ROOT/formal/ram_free.v" "$dir/"
  fi
  python3 - "$ROOT/dv/mutants/mutants.csv" "$id" "$dir/rtl_gate" <<'PY' || return 1
import csv, os, re, sys
table, wanted, tree = sys.argv[1:]
row = next(r for r in csv.DictReader(open(table)) if r["id"] == wanted)
path = os.path.join(tree, os.path.basename(row["file"]))
lines = open(path).readlines()
index = int(row["line"]) - 1
if index >= len(lines) or lines[index].strip() != row["old"]:
    found = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
    if len(found) != 1:
        sys.exit(f"{wanted}: line {row['line']} of {row['file']} no longer holds the old text")
    index = found[0]
    print(f"{wanted}: old text found at line {index + 1} instead of {row['line']}")
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + row["new"] + "\n"
unit = os.path.splitext(os.path.basename(row["file"]))[0]
text = re.sub(rf"^module {unit} ", f"module {unit}_mutant ", "".join(lines), flags=re.M)
open(path, "w").write(text)
PY
}

# RUNS
# One mutant: stage it, then run every proof file in its folder
prove() {
  local id=$1 dir=$WORK/$1 status=0 proofs=0 config name start
  if ! stage "$id"; then
    echo "$id FAIL (staging)"
    return 1
  fi
  for config in "$dir"/*.sby; do
    [ -e "$config" ] || continue
    name=$(basename "$config")
    proofs=$((proofs + 1))
    start=$SECONDS
    if (cd "$dir" && sby -f "$name") > "$dir/${name%.*}.log" 2>&1; then
      echo "$id ${name%.*} PASS ($((SECONDS - start)) s)"
    else
      echo "$id ${name%.*} FAIL (see build/equiv/$id/${name%.*}.log)"
      status=1
    fi
  done
  if [ "$proofs" -eq 0 ]; then
    echo "$id FAIL (no proof files)"
    status=1
  fi
  return $status
}

# Each mutant runs in the background with its result lines in a file of its
# own, which is printed whole when the mutant ends.
mkdir -p "$WORK"
status=0
declare -A running=()
collect() {
  local pid rc
  wait -n -p pid
  rc=$?
  cat "$WORK/${running[$pid]}.result"
  [ "$rc" -eq 0 ] || status=1
  unset "running[$pid]"
}
for id in $MUTANTS; do
  [ "${#running[@]}" -lt "$PARALLEL" ] || collect
  prove "$id" > "$WORK/$id.result" 2>&1 &
  running[$!]=$id
done
while [ "${#running[@]}" -gt 0 ]; do
  collect
done
exit $status
