#!/usr/bin/env bash
set -euo pipefail

POPPY=${POPPY:-poppy}
top=""
lift=32
seed=1
start=x
design=""
lists=()
defines=()

while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    --lift) lift=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --start) start=$2; shift 2 ;;
    --design) design=$2; shift 2 ;;
    --list) lists+=(-f "$2"); shift 2 ;;
    --define) defines+=("+define+$2"); shift 2 ;;
    --) shift; break ;;
    *) echo "sim_top.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ -z "$top" ] || [ ${#lists[@]} -eq 0 ]; then
  echo "sim_top.sh: --top and at least one --list are needed" >&2
  exit 2
fi

# START STATE
# Four states leave every register and memory of the design unknown until it
# is written. The random start draws them once from their own seed and runs
# that part in two states.
# A testbench without a size (the carrier-phase recovery's) takes --lift ""
options=(--timescale 1ns/1ps --seed "$seed")
[ -z "$lift" ] || options+=("-GLIFT=$lift")
case "$start" in
  x) ;;
  random | random:*)
    if [ -z "$design" ]; then
      echo "sim_top.sh: a random start needs --design" >&2
      exit 2
    fi
    draw=${start#random}
    draw=${draw#:}
    options+=("--two-state=random:${draw:-$seed}" --two-state-module "$design")
    ;;
  *) echo "sim_top.sh: unknown start state $start" >&2; exit 2 ;;
esac

echo "$POPPY sim ${lists[*]} ${defines[*]} --top $top ${options[*]} $*"
exec "$POPPY" sim "${lists[@]}" "${defines[@]}" --top "$top" "${options[@]}" "$@"
