#!/usr/bin/env bash
set -euo pipefail

top=$1
filelist=$2
outdir=$3
shift 3
units=("$@")

root=$(cd "$(dirname "$0")/.." && pwd)
cores=${PNR_CORES:-3}
time_limit=${PNR_TIME_LIMIT:-2400}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

# A layout is always rebuilt whole, so no report of an earlier run is read
rm -rf "$outdir"
mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)

# SYNTHESIS
# A top that holds the units keeps them as modules of their own, so that its
# layout has the same unit boundaries as the layouts of the units.
case " ${units[*]} " in
  *" $top "*) units=() ;;
esac
bash "$root/tools/synth.sh" "$top" "$filelist" "$outdir/synth" "${units[@]}"

# LAYOUT
# The flow takes the netlist as it is and runs every stage after synthesis
# with laypnr in place of openroad.
echo "layout of $top in $outdir"
start=$(date +%s)
status=0
timeout "$time_limit" make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME="$top" \
  WORK_HOME="$outdir" \
  SYNTH_NETLIST_FILES="$outdir/synth/$top.v" \
  OPENROAD_EXE="$(command -v "${LAYPNR:-laypnr}")" \
  NUM_CORES="$cores" \
  > "$outdir/flow.log" 2>&1 || status=$?
echo "layout time $(( $(date +%s) - start )) s" | tee "$outdir/time.txt"
if [ "$status" -eq 124 ]; then
  echo "layout of $top stopped after $time_limit s"
elif [ "$status" -ne 0 ]; then
  tail -20 "$outdir/flow.log"
fi
exit $status
