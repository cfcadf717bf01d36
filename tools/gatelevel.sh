#!/usr/bin/env bash
set -euo pipefail

top=$1
filelist=$2
outdir=$3
cases=$4
shift 4
units=("$@")

root=$(cd "$(dirname "$0")/.." && pwd)
python=${PYTHON:-python3}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
stdcells=${GATE_STDCELLS:-$FLOW_HOME/platforms/asap7/verilog/stdcell}

mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)
cd "$root"

# The carrier-phase recovery has its own runner and no LIFT
runner=dv/scripts/run_top.py
lift=""
if [ "$top" = nyk_cpr ]; then
  runner=dv/cpr/run_cpr.py
else
  lift=$(sed -n 's/^+define+NYK_LIFT=\([0-9]*\).*/\1/p' "$filelist" | head -n 1)
  for case_name in $cases; do
    case_lift=$("$python" -c 'import json, sys; print(json.load(open(sys.argv[1])).get("lift", 32))' \
      "dv/tests/cases/$case_name.json")
    if [ -z "$lift" ] || [ "$lift" != "$case_lift" ]; then
      echo "gatelevel.sh: $filelist builds LIFT=${lift:-?}, $case_name runs LIFT=$case_lift" >&2
      exit 2
    fi
  done
fi

# SYNTHESIS
start=$(date +%s)
bash tools/synth.sh "$top" "$filelist" "$outdir/synth" "${units[@]}"
echo "synthesis took $(( $(date +%s) - start )) s"
netlist=$outdir/synth/$top.v

# FILE LISTS
# The kit's RVT cell models are read where they lie. Its register-file models
# do not match the macro view's pins and behaviour, so ours stand in.
{
  [ -z "$lift" ] || echo "+define+NYK_LIFT=$lift"
  echo "+define+NYK_TB_NETLIST"
  echo "+incdir+$root/rtl"
  echo "$netlist"
  echo "$root/syn/regfile_models_asap7.v"
  ls "$stdcells"/*RVT*.v
  echo "$stdcells/empty.v"
} > "$outdir/netlist.f"

# poppy reads the cell models without their specify blocks, on at most three
# threads beside the other jobs of the machine.
{
  echo "-nospecify"
  echo "--threads ${GATE_THREADS:-1}"
  echo "--build-threads ${GATE_BUILD_THREADS:-3}"
  echo "-f $outdir/netlist.f"
} > "$outdir/netlist_second.f"

# TOP-LEVEL RUNS
# The bound checkers look inside the RTL units, so the runs leave them out.
# Verilator had not built this netlist after 35 minutes, so the cases run in
# poppy alone, from unknown values.
status=0
for case_name in $cases; do
  start=$(date +%s)
  POPPY=${POPPY:-poppy} "$python" "$runner" --simulator second --start x \
    --rtl-list "$outdir/netlist_second.f" --no-checkers "$case_name" || status=1
  echo "$case_name took $(( $(date +%s) - start )) s"
done

exit $status
