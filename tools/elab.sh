#!/usr/bin/env bash
# Elaboration lint of one build by gatesyn. Fails on an error, and on any
# warning that tools/elab_waivers.txt does not list with a reason.
# Usage: elab.sh TOP FILE_LIST
set -u

top=$1
list=$2
gatesyn=${GATESYN:-gatesyn}
waivers=${ELAB_WAIVERS:-tools/elab_waivers.txt}

log=$(mktemp)
messages=$(mktemp)
trap 'rm -f "$log" "$messages"' EXIT

"$gatesyn" lint --top "$top" --rules chip --no-latches --check-all -f "$list" >"$log" 2>&1
status=$?
cat "$log"
if [ "$status" -ne 0 ]; then
  echo "elab: gatesyn lint exited with $status"
  exit 1
fi

# Waiver lines are "MESSAGE | REASON"; a waiver without a reason is refused.
if [ ! -f "$waivers" ]; then
  echo "elab: waiver list $waivers not found"
  exit 1
fi
bad=$(grep -v -e '^#' -e '^[[:space:]]*$' "$waivers" | grep -v -E ' \| [^[:space:]]' || true)
if [ -n "$bad" ]; then
  echo "elab: waivers without a reason:"
  echo "$bad"
  exit 1
fi
grep -v -e '^#' -e '^[[:space:]]*$' "$waivers" | sed 's/ | .*$//' >"$messages"

unwaived=$(grep '^Warning:' "$log" | grep -v -x -F -f "$messages" || true)
if [ -n "$unwaived" ]; then
  echo "elab: warnings not in $waivers:"
  echo "$unwaived"
  exit 1
fi
waived=$(grep -c '^Warning:' "$log" || true)
echo "elab: $top passed, $waived warnings waived"
